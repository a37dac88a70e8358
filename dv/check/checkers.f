dv/check/vgv_afe_checker.sv
dv/check/vgv_bal_checker.sv
dv/check/vgv_comp_checker.sv
dv/check/vgv_comp_rail_checker.sv
dv/check/vgv_dpwm_checker.sv
dv/check/vgv_gate_checker.sv
dv/check/vgv_host_checker.sv
dv/check/vgv_host_rail_checker.sv
dv/check/vgv_phm_checker.sv
dv/check/vgv_ref_checker.sv
dv/check/vgv_tlm_avg_checker.sv
dv/check/vgv_tlm_energy_checker.sv
dv/check/vgv_host_serial_checker.sv
dv/check/vgv_host_i2c_checker.sv
dv/check/vgv_host_fvid_checker.sv
dv/check/vgv_prot_checker.sv
dv/check/vgv_prot_log_checker.sv
dv/check/vgv_prot_pgood_checker.sv
dv/check/vgv_atr_checker.sv
dv/check/vgv_afe_tag_fifo_checker.sv
dv/check/vgv_afe_iadc_checker.sv
dv/check/vgv_dpwm_phase_checker.sv
dv/check/vgv_afe_err_cover.sv
dv/check/vgv_afe_iadc_cover.sv
dv/check/vgv_atr_rail_cover.sv
dv/check/vgv_comp_fast_cover.sv
dv/check/vgv_comp_rail_cover.sv
dv/check/vgv_dpwm_cover.sv
dv/check/vgv_dpwm_phase_cover.sv
dv/check/vgv_host_cover.sv
dv/check/vgv_host_rail_cover.sv
dv/check/vgv_phm_rail_cover.sv
dv/check/vgv_prot_rail_cover.sv
dv/check/vgv_ref_cover.sv
dv/check/vgv_sample_checker.sv
