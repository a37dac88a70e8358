dv/tb/vgv_tb_pkg.sv
dv/unit/tlm/tb_tlm_avg.sv
