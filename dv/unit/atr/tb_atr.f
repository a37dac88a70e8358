dv/tb/vgv_tb_pkg.sv
dv/unit/atr/tb_atr.sv
