dv/unit/afe/tb_afe_smoke.sv
