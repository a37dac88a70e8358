[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang vgv_pkg.sv vgv_sample_if.sv vgv_meas_if.sv vgv_rail_if.sv vgv_pwm_if.sv vgv_safe_if.sv vgv_cfg_if.sv vgv_stat_if.sv vgv_sync.sv vgv_mem_1r1w.sv vgv_prot_log.sv vgv_prot_rail.sv vgv_prot.sv vgv_gate_phase.sv vgv_gate.sv vgv_prot_gate_formal.sv --top vgv_prot_gate_formal
prep -top vgv_prot_gate_formal

[files]
rtl/pkg/vgv_pkg.sv
rtl/if/vgv_sample_if.sv
rtl/if/vgv_meas_if.sv
rtl/if/vgv_rail_if.sv
rtl/if/vgv_pwm_if.sv
rtl/if/vgv_safe_if.sv
rtl/if/vgv_cfg_if.sv
rtl/if/vgv_stat_if.sv
rtl/common/vgv_sync.sv
rtl/common/vgv_mem_1r1w.sv
rtl/prot/vgv_prot_log.sv
rtl/prot/vgv_prot_rail.sv
rtl/prot/vgv_prot.sv
rtl/gate/vgv_gate_phase.sv
rtl/gate/vgv_gate.sv
dv/formal/vgv_prot_gate_formal.sv
