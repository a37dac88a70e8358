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
rtl/top/vgv_top.sv
