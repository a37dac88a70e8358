[gold]
read_slang GOLD/rtl/pkg/vgv_pkg.sv GOLD/rtl/if/vgv_sample_if.sv GOLD/rtl/if/vgv_meas_if.sv GOLD/rtl/if/vgv_table_if.sv GOLD/rtl/if/vgv_ontime_if.sv GOLD/rtl/if/vgv_pwm_if.sv GOLD/rtl/if/vgv_rail_if.sv GOLD/rtl/if/vgv_safe_if.sv GOLD/rtl/if/vgv_cfg_if.sv GOLD/rtl/if/vgv_stat_if.sv GOLD/rtl/afe/vgv_afe.sv GOLD/rtl/afe/vgv_afe_err.sv GOLD/rtl/afe/vgv_afe_scale.sv GOLD/rtl/afe/vgv_afe_iadc.sv GOLD/rtl/afe/vgv_afe_tag_fifo.sv GOLD/rtl/afe/vgv_afe_vt.sv --top vgv_afe --allow-toplevel-iface-ports --blackboxed-module vgv_afe_err --blackboxed-module vgv_afe_scale --blackboxed-module vgv_afe_iadc --blackboxed-module vgv_afe_vt
prep -top vgv_afe
opt -full

[gate]
read_slang GATE/rtl/pkg/vgv_pkg.sv GATE/rtl/if/vgv_sample_if.sv GATE/rtl/if/vgv_meas_if.sv GATE/rtl/if/vgv_table_if.sv GATE/rtl/if/vgv_ontime_if.sv GATE/rtl/if/vgv_pwm_if.sv GATE/rtl/if/vgv_rail_if.sv GATE/rtl/if/vgv_safe_if.sv GATE/rtl/if/vgv_cfg_if.sv GATE/rtl/if/vgv_stat_if.sv GATE/rtl/afe/vgv_afe.sv GATE/rtl/afe/vgv_afe_err.sv GATE/rtl/afe/vgv_afe_scale.sv GATE/rtl/afe/vgv_afe_iadc.sv GATE/rtl/afe/vgv_afe_tag_fifo.sv GATE/rtl/afe/vgv_afe_vt.sv --top vgv_afe --allow-toplevel-iface-ports --blackboxed-module vgv_afe_err --blackboxed-module vgv_afe_scale --blackboxed-module vgv_afe_iadc --blackboxed-module vgv_afe_vt
prep -top vgv_afe
opt -full

[strategy sat]
use sat
depth 2
timeout 5

[strategy pdr]
use sby
depth 2
engine abc pdr
