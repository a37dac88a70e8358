// Leading edges of one phase scheduler against the crossings of its offset.
module vgv_dpwm_phase_checker
  import vgv_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     crossing,
    input logic     lead_q,
    input logic     forced_q,
    input logic     skipped_q,
    input logic     fall_low_q,
    input logic     de_mode,
    input logic     fall_hold,
    input logic     run,
    input logic     enabled,
    input pwm_cmd_e state_q
);

  logic     crossing_q;
  logic     token_q;  // a crossing not yet taken by an unforced leading edge
  logic     de_mode_q;  // DE mode of the cycle that decided the outputs
  logic     fall_hold_q;
  logic     run_q;
  logic     enabled_q;
  logic     unforced_lead;
  logic     fired;  // a leading edge since run rose, as of this cycle
  logic     fired_q;  // as of the cycle that decided the outputs
  pwm_cmd_e state_before_q;
  logic     ccm_skip;
  logic     rests_low;

  assign unforced_lead = lead_q && !forced_q;
  assign fired = run_q && enabled_q && (fired_q || lead_q);
  assign ccm_skip = skipped_q && !de_mode_q;
  assign rests_low = ccm_skip && (fired_q || fall_hold_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      crossing_q     <= 1'b0;
      token_q        <= 1'b0;
      de_mode_q      <= 1'b0;
      fall_hold_q    <= 1'b0;
      run_q          <= 1'b0;
      enabled_q      <= 1'b0;
      fired_q        <= 1'b0;
      state_before_q <= PWM_TRI;
    end else begin
      crossing_q     <= crossing;
      token_q        <= !unforced_lead && (token_q || crossing_q);
      de_mode_q      <= de_mode;
      fall_hold_q    <= fall_hold;
      run_q          <= run;
      enabled_q      <= enabled;
      fired_q        <= fired;
      state_before_q <= state_q;
    end
  end

  a_lead_per_crossing :
  assert property (@(posedge clk) disable iff (!rst_n) unforced_lead |-> token_q || crossing_q)
  else $error("second leading edge without a crossing of the offset");

  // REST AFTER A SKIP IN DE MODE
  a_skip_ends_rest :
  assert property (@(posedge clk) disable iff (!rst_n)
      skipped_q && de_mode_q |-> state_q == PWM_TRI)
  else $error("skipped leading edge in DE mode left the phase %s", state_q.name());

  // REST AFTER A SKIP IN FORCED CCM
  a_skip_rests_low :
  assert property (@(posedge clk) disable iff (!rst_n) rests_low |-> state_q == PWM_LOW)
  else
    $error(
        "skipped leading edge in forced CCM left the phase %s (fired %0b, fall_hold %0b)",
        state_q.name(),
        fired_q,
        fall_hold_q
    );
  a_skip_keeps_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      ccm_skip && !rests_low |-> state_q == state_before_q)
  else
    $error(
        "skipped leading edge before the first pulse moved the phase from %s to %s",
        state_before_q.name(),
        state_q.name()
    );

  // LOW REST OF AN UNFIRED PHASE IN A PAUSED FALL
  a_fall_low :
  assert property (@(posedge clk) disable iff (!rst_n)
      fall_low_q == (ccm_skip && fall_hold_q && !fired_q))
  else
    $error(
        "fall_low %0b at a skip %0b in forced CCM %0b, fall_hold %0b, fired %0b",
        fall_low_q,
        skipped_q,
        !de_mode_q,
        fall_hold_q,
        fired_q
    );
  a_fall_low_state :
  assert property (@(posedge clk) disable iff (!rst_n) fall_low_q |-> state_q == PWM_LOW)
  else $error("fall_low with the phase %s", state_q.name());

endmodule

bind vgv_dpwm_phase vgv_dpwm_phase_checker u_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .crossing  (crossing),
    .lead_q    (lead_q),
    .forced_q  (forced_q),
    .skipped_q (skipped_q),
    .fall_low_q(fall_low_q),
    .de_mode   (de_mode),
    .fall_hold (fall_hold),
    .run       (run),
    .enabled   (enabled),
    .state_q   (state_q)
);
