dv/tb/vgv_tb_pkg.sv
dv/tb/vgv_plant.sv
dv/tb/tb_plant.sv
