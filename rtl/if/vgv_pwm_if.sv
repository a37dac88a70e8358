// Requested phase states from the modulator to the gate stage, and the
// pulse events other units follow.
interface vgv_pwm_if;
  import vgv_pkg::*;

  pwm_cmd_e [NUM_PHASES-1:0] state;  // requested state
  fine_t [NUM_PHASES-1:0]    fine;  // fine position of the requested change
  phase_mask_t               lead;  // strobe at each leading edge
  phase_mask_t               forced;  // with lead, forced by the transient engine
  phase_mask_t               trail;  // strobe at each trailing edge
  phase_mask_t               mid_on;  // current-sample trigger, once per pulse
  phase_mask_t               skipped;  // strobe when a period's pulse is skipped
  phase_mask_t               active;  // in the applied mask of its rail
  phase_mask_t               fall_low;  // with skipped, an unfired phase rests LOW in a paused fall

  modport dpwm(output state, fine, lead, forced, trail, mid_on, skipped, active, fall_low);
  modport sink(input state, fine, lead, forced, trail, mid_on, skipped, active, fall_low);
endinterface
