dv/model/vgv_model_pkg.sv
dv/unit/dpwm/tb_dpwm_dead.sv
