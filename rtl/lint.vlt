`verilator_config

// I2C and fast-VID pins are read by the host's serial targets, not yet built
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/vgv_top.sv" -match "*'scl'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/vgv_top.sv" -match "*'sda_in'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/vgv_top.sv" -match "*'fvid_clk'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/vgv_top.sv" -match "*'fvid_data_in'*"

// Read by the transient engine, protection and telemetry, which are not yet
// built
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/vgv_sample_if.sv" -match "*'sense_fault'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/vgv_meas_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/vgv_cfg_if.sv" -match "*'tlm_clear'*"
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

// Pipeline tags of the balance carry every field through every stage
lint_off -rule UNUSEDSIGNAL -file "*rtl/bal/vgv_bal.sv" -match "*'tag_*"

// The diode-emulation ratio of the phase manager record is read by the
// modulator and the front end
lint_off -rule UNUSEDSIGNAL -file "*rtl/phm/vgv_phm_rail.sv" -match "*'cfg'*"
