dv/unit/phm/tb_phm_offsets.sv
