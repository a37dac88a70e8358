dv/unit/bal/tb_bal.sv
