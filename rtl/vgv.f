rtl/pkg/vgv_pkg.sv
rtl/if/vgv_sample_if.sv
rtl/if/vgv_meas_if.sv
rtl/if/vgv_rail_if.sv
rtl/if/vgv_ontime_if.sv
rtl/if/vgv_table_if.sv
rtl/if/vgv_trim_if.sv
rtl/if/vgv_atr_if.sv
rtl/if/vgv_preload_if.sv
rtl/if/vgv_pwm_if.sv
rtl/if/vgv_safe_if.sv
rtl/if/vgv_vid_if.sv
rtl/if/vgv_cfg_if.sv
rtl/if/vgv_stat_if.sv
rtl/common/vgv_sync.sv
rtl/common/vgv_mem_1r1w.sv
rtl/pkg/vgv_regs_pkg.sv
rtl/comp/vgv_comp_pkg.sv
rtl/afe/vgv_afe.sv
rtl/afe/vgv_afe_err.sv
rtl/afe/vgv_afe_iadc.sv
rtl/afe/vgv_afe_scale.sv
rtl/afe/vgv_afe_tag_fifo.sv
rtl/afe/vgv_afe_vt.sv
rtl/bal/vgv_bal.sv
rtl/comp/vgv_comp.sv
rtl/comp/vgv_comp_fast.sv
rtl/comp/vgv_comp_lane.sv
rtl/comp/vgv_comp_period.sv
rtl/comp/vgv_comp_rail.sv
rtl/dpwm/vgv_dpwm.sv
rtl/dpwm/vgv_dpwm_counter.sv
rtl/dpwm/vgv_dpwm_phase.sv
rtl/gate/vgv_gate.sv
rtl/gate/vgv_gate_phase.sv
rtl/host/vgv_host.sv
rtl/host/vgv_host_apb.sv
rtl/host/vgv_host_i2c.sv
rtl/host/vgv_host_fvid.sv
rtl/host/vgv_host_glb.sv
rtl/host/vgv_host_rail.sv
rtl/atr/vgv_atr_rail.sv
rtl/atr/vgv_atr.sv
rtl/phm/vgv_phm.sv
rtl/phm/vgv_phm_rail.sv
rtl/phm/vgv_phm_table.sv
rtl/prot/vgv_prot_log.sv
rtl/prot/vgv_prot_rail.sv
rtl/prot/vgv_prot.sv
rtl/ref/vgv_ref.sv
rtl/ref/vgv_ref_start.sv
rtl/tlm/vgv_tlm_pkg.sv
rtl/tlm/vgv_tlm_avg.sv
rtl/tlm/vgv_tlm_energy.sv
rtl/tlm/vgv_tlm.sv
rtl/top/vgv_top.sv
