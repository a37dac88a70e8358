dv/tb/tb_dpwm_smoke.sv
