`verilator_config

// Read by the transient engine, phase add and drop, balance, protection and
// telemetry, which are not yet built
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/vgv_atr_if.sv" -match "*'full_phases'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/vgv_sample_if.sv" -match "*'sense_fault'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/vgv_meas_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/vgv_pwm_if.sv" -match "*'skipped'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/vgv_cfg_if.sv" -match "*'tlm_clear'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/vgv_cfg_if.sv" -match "*'bal'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/vgv_cfg_if.sv" -match "*'prot_glb'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/vgv_cfg_if.sv" -match "*'tlm'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/vgv_cfg_if.sv" -match "*'atr'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/vgv_cfg_if.sv" -match "*'prot'*"

// The compensator decides skips itself and follows the apply strobe, so the
// modulator's wrap and skip copies on this interface serve monitors only
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/vgv_ontime_if.sv" -match "*'wrap'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/vgv_ontime_if.sv" -match "*'skip'*"

// With RAIL1_EN at 0 the rail-1 halves of the shared interfaces have no reader
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*.sv" -match "*Bits of signal are not used*"
