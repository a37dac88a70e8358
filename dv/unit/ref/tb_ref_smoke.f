dv/model/vgv_model_pkg.sv
dv/unit/ref/tb_ref_smoke.sv
