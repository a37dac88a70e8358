// Formal harness of one phase scheduler with free rail control and settings.
module vgv_dpwm_phase_formal
  import vgv_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         run,
    input logic         enabled,
    input logic         active,
    input logic         crossing,
    input logic         skip,
    input logic         force_on,
    input logic         blank,
    input logic         blank_low,
    input logic         de_mode,
    input logic         fall_hold,
    input time_t        edge_time,
    input dead_t        dead_rise,
    input logic  [ 7:0] de_ratio,
    input logic  [13:0] off_need,
    input logic  [ 8:0] de_base,
    input logic         in_mask,
    input logic         safe,
    input logic         cut
);

  pwm_cmd_e state_q;
  fine_t    fine_q;
  logic     lead_q;
  logic     forced_q;
  logic     trail_q;
  logic     mid_on;
  logic     skipped_q;
  logic     fall_low_q;

  logic     started_q = 1'b0;
  logic     reset_seen_q = 1'b0;
  logic     crossing_q;
  logic     token_q;  // a crossing not yet taken by an unforced leading edge
  logic     sampled_q;  // the mid-on trigger has fired in this pulse
  logic     unforced_lead;
  logic     gate_cut_q;  // the gate's cut flag, by its own rule
  logic     flag_now;  // the gate's cut flag holds the pulse in this cycle
  logic     cut_now;
  logic     pulse_cut_q;  // the pulse has been cut before this cycle
  logic     pulse_cut;
  logic     killed_before;  // held off in an earlier cycle of the pulse
  logic     open_q;  // a leading edge whose trigger is still due
  logic     de_mode_q;  // DE mode of the cycle that decided the outputs
  logic     fall_hold_q;
  logic     run_q;
  logic     enabled_q;
  logic     fired;  // a leading edge since run rose, as of this cycle
  logic     fired_q;  // as of the cycle that decided the outputs
  pwm_cmd_e state_before_q;
  logic     ccm_skip;
  logic     rests_low;

  vgv_dpwm_phase u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .run       (run),
      .enabled   (enabled),
      .active    (active),
      .crossing  (crossing),
      .skip      (skip),
      .force_on  (force_on),
      .blank     (blank),
      .blank_low (blank_low),
      .de_mode   (de_mode),
      .fall_hold (fall_hold),
      .edge_time (edge_time),
      .dead_rise (dead_rise),
      .de_ratio  (de_ratio),
      .off_need  (off_need),
      .de_base   (de_base),
      .in_mask   (in_mask),
      .safe      (safe),
      .cut       (cut),
      .state_q   (state_q),
      .fine_q    (fine_q),
      .lead_q    (lead_q),
      .forced_q  (forced_q),
      .trail_q   (trail_q),
      .mid_on    (mid_on),
      .skipped_q (skipped_q),
      .fall_low_q(fall_low_q)
  );

  // ENVIRONMENT
  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // CROSSINGS AND TRIGGERS SEEN
  // The outputs are registered, so the crossing of the deciding cycle is
  // taken one cycle late to line up with them.
  assign unforced_lead = lead_q && !forced_q;
  assign flag_now = gate_cut_q && !unforced_lead;
  assign cut_now = safe || cut || flag_now;
  assign pulse_cut = (pulse_cut_q && !lead_q) || cut_now;
  assign killed_before = pulse_cut_q && !lead_q;

  // REST AT A SKIP
  assign fired = run_q && enabled_q && (fired_q || lead_q);
  assign ccm_skip = skipped_q && !de_mode_q;
  assign rests_low = ccm_skip && (fired_q || fall_hold_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen_q   <= 1'b1;
      crossing_q     <= 1'b0;
      token_q        <= 1'b0;
      sampled_q      <= 1'b0;
      gate_cut_q     <= 1'b0;
      pulse_cut_q    <= 1'b0;
      open_q         <= 1'b0;
      de_mode_q      <= 1'b0;
      fall_hold_q    <= 1'b0;
      run_q          <= 1'b0;
      enabled_q      <= 1'b0;
      fired_q        <= 1'b0;
      state_before_q <= PWM_TRI;
    end else begin
      crossing_q <= crossing;
      token_q <= !unforced_lead && (token_q || crossing_q);
      sampled_q <= lead_q ? mid_on : (sampled_q || mid_on);
      gate_cut_q <= cut || (gate_cut_q && !unforced_lead && !skipped_q
          && (in_mask || (state_q == PWM_HIGH)));
      pulse_cut_q <= pulse_cut;
      open_q <= (lead_q || open_q) && !mid_on && !cut_now && !trail_q;
      de_mode_q <= de_mode;
      fall_hold_q <= fall_hold;
      run_q <= run;
      enabled_q <= enabled;
      fired_q <= fired;
      state_before_q <= state_q;
    end
  end

  // PROPERTIES
  always_comb begin
    if (reset_seen_q && rst_n) begin
      p_lead_per_crossing : assert (!unforced_lead || token_q || crossing_q);
      p_one_sample : assert (!mid_on || lead_q || !sampled_q);
      p_cut_quiet : assert (!mid_on || (!killed_before && (cut || !flag_now)));
      p_cut_sample : assert (!((lead_q || open_q) && cut && !killed_before) || mid_on);
      p_sample_by_trail : assert (!trail_q || sampled_q || mid_on || pulse_cut);
      p_lead_state : assert (!lead_q || (state_q == PWM_HIGH));
      p_skip_rest : assert (!(skipped_q && de_mode_q) || (state_q == PWM_TRI));
      p_skip_low : assert (!rests_low || (state_q == PWM_LOW));
      p_skip_keep : assert (!(ccm_skip && !rests_low) || (state_q == state_before_q));
      p_fall_low : assert (fall_low_q == (ccm_skip && fall_hold_q && !fired_q));
    end
  end

endmodule
