dv/tb/vgv_tb_pkg.sv
dv/tb/vgv_adc_model.sv
dv/tb/vgv_err_adc_model.sv
dv/tb/tb_adc.sv
