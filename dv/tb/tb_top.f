dv/tb/vgv_tb_pkg.sv
dv/model/vgv_model_pkg.sv
dv/tb/vgv_regs_tb_pkg.sv
dv/tb/vgv_plant.sv
dv/tb/vgv_err_adc_model.sv
dv/tb/vgv_adc_model.sv
dv/tb/vgv_stage_model.sv
dv/tb/vgv_apb_bfm.sv
dv/tb/vgv_i2c_bfm.sv
dv/tb/vgv_i2c_hold_monitor.sv
dv/tb/vgv_fvid_bfm.sv
dv/tb/vgv_loop_monitor.sv
dv/tb/vgv_slew_monitor.sv
dv/tb/vgv_atr_monitor.sv
dv/tb/vgv_edge_checker.sv
dv/tb/vgv_prot_monitor.sv
dv/check/vgv_pin_checker.sv
+incdir+dv/tb
dv/tb/tb_top.sv
