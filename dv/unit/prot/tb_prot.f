dv/tb/vgv_tb_pkg.sv
dv/model/vgv_model_pkg.sv
dv/unit/prot/tb_prot.sv
