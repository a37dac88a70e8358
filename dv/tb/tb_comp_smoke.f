dv/tb/tb_comp_smoke.sv
