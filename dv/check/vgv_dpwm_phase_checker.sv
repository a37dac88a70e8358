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
    input logic     de_mode,
    input logic     run,
    input logic     enabled,
    input pwm_cmd_e state_q
);

  logic crossing_q;
  logic token_q;  // a crossing not yet taken by an unforced leading edge
  logic de_mode_q;  // DE mode of the cycle that decided the outputs
  logic unforced_lead;
  logic fired_q;  // a leading edge since run rose, a cycle late
  logic fired_before_q;

  assign unforced_lead = lead_q && !forced_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      crossing_q <= 1'b0;
      token_q    <= 1'b0;
      de_mode_q  <= 1'b0;
      fired_q    <= 1'b0;
      fired_before_q <= 1'b0;
    end else begin
      crossing_q <= crossing;
      token_q    <= !unforced_lead && (token_q || crossing_q);
      de_mode_q  <= de_mode;
      fired_q    <= run && enabled && (fired_q || lead_q);
      fired_before_q <= fired_q;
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
  assert property (@(posedge clk) disable iff (!rst_n)
      skipped_q && !de_mode_q && fired_before_q |-> state_q == PWM_LOW)
  else $error("skipped leading edge in forced CCM left the phase %s", state_q.name());

endmodule

bind vgv_dpwm_phase vgv_dpwm_phase_checker u_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .crossing (crossing),
    .lead_q   (lead_q),
    .forced_q (forced_q),
    .skipped_q(skipped_q),
    .de_mode  (de_mode),
    .run      (run),
    .enabled  (enabled),
    .state_q  (state_q)
);
