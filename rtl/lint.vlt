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
