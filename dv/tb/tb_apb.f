dv/tb/vgv_tb_pkg.sv
dv/tb/vgv_apb_bfm.sv
dv/tb/tb_apb.sv
