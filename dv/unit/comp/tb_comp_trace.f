dv/model/vgv_model_pkg.sv
dv/unit/comp/tb_comp_trace.sv
