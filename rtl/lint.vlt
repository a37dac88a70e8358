`verilator_config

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

// With ATR_EN at 0 the transient settings have no reader
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/vgv_cfg_if.sv" -match "*Signal is not used: 'atr'*"

// With RAIL1_EN at 0 the rail-1 phase masks of protection have no reader
lint_off -rule UNUSEDSIGNAL -file "*rtl/prot/vgv_prot.sv" -match "*'on_rail'[31:16]*"

// With LIGHT_LOAD_EN at 0 the diode-emulation scaling is not built, so its
// inputs have no reader
lint_off -rule UNUSEDSIGNAL -file "*rtl/afe/vgv_afe_scale.sv" -match "*Signal is not used*"

// With RAIL1_EN at 0 the rail-1 light request is tied off and only the bound
// checker reads it
lint_off -rule UNUSEDSIGNAL -file "*rtl/phm/vgv_phm.sv" -match "*'light_req'[1]*"
