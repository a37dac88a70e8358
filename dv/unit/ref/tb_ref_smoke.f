dv/unit/ref/tb_ref_smoke.sv
