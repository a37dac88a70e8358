// Formal harness of one gate phase with free requests, overrides and dead times.
module vgv_gate_phase_formal
  import vgv_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input pwm_cmd_e req,
    input fine_t    req_fine,
    input logic     lead,
    input logic     forced,
    input logic     safe,
    input logic     safe_low,
    input logic     enable,
    input dead_t    dead_rise,
    input dead_t    dead_fall,
    input logic     skipped,
    input logic     fall_low,
    input logic     active,
    input logic     cut
);

  // Sixteen cycles exceed the longest dead time, so the gap count saturates there.
  localparam int unsigned GapW = 5;
  localparam logic [GapW-1:0] GapMax = 5'd16;

  pwm_cmd_e               cmd_q;
  fine_t                  fine_q;
  logic                   started_q = 1'b0;
  logic                   reset_seen_q = 1'b0;
  pwm_cmd_e               prev_q;
  logic                   safe_q;
  logic                   safe_low_q;
  logic                   enable_q;
  dead_t                  dead_rise_q;  // settings of the cycle that decided the change
  dead_t                  dead_fall_q;
  logic        [GapW-1:0] gap_q;  // whole cycles since the last turn-off, saturated
  fine_t                  off_fine_q;  // fine code of that turn-off
  logic        [GapW+5:0] since_off;  // fine steps from the turn-off to the change now
  logic                   rise;
  logic                   fall;
  logic                   cut_held_q;  // cut by the stage flag, no scheduled edge since

  logic                   held_q;  // off since reset, safe or disable, until a release
  logic                   overridden;  // safe, disable or cut decides the next command
  logic                   restart;  // a leading edge that counts as a turn-off
  logic                   off_shown;  // a turn-off at the pins in this cycle
  logic signed [    10:0] elapsed_q;  // fine steps from the last turn-off to this cycle
  logic signed [    10:0] elapsed;  // the same, with a turn-off shown in this cycle
  logic signed [    10:0] low_wait;  // dead_fall still to run into the next cycle
  fine_t                  low_fine;
  logic                   low_ready;  // fall_low that must turn the low side on next cycle
  logic                   low_ready_q;
  fine_t                  low_fine_q;
  logic                   kept_tri_q;  // held with no release, decided this cycle
  logic                   kept_off_q;  // held with no fall_low, decided this cycle

  vgv_gate_phase u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (req),
      .req_fine (req_fine),
      .lead     (lead),
      .forced   (forced),
      .skipped  (skipped),
      .fall_low (fall_low),
      .active   (active),
      .safe     (safe),
      .safe_low (safe_low),
      .cut      (cut),
      .enable   (enable),
      .dead_rise(dead_rise),
      .dead_fall(dead_fall),
      .cmd_q    (cmd_q),
      .fine_q   (fine_q)
  );

  // ENVIRONMENT
  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
    assume (req != pwm_cmd_e'(2'b11));
    assume (dead_rise >= dead_t'(DEAD_TIME_MIN));
    assume (dead_fall >= dead_t'(DEAD_TIME_MIN));
    assume (!cut || safe);  // the flag that cuts a phase also requests its safe state
  end

  // REFERENCE TIMING
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen_q <= 1'b1;
      prev_q       <= PWM_TRI;
      safe_q       <= 1'b0;
      safe_low_q   <= 1'b0;
      enable_q     <= 1'b0;
      dead_rise_q  <= '0;
      dead_fall_q  <= '0;
      gap_q        <= GapMax;
      off_fine_q   <= '0;
    end else begin
      prev_q      <= cmd_q;
      safe_q      <= safe;
      safe_low_q  <= safe_low;
      enable_q    <= enable;
      dead_rise_q <= dead_rise;
      dead_fall_q <= dead_fall;
      if ((prev_q != PWM_TRI) && (cmd_q == PWM_TRI)) begin
        gap_q      <= 5'd1;
        off_fine_q <= fine_q;
      end else if (gap_q != GapMax) begin
        gap_q <= gap_q + 1'b1;
      end
    end
  end

  assign since_off = {1'b0, gap_q, 5'b0} - {6'b0, off_fine_q} + {6'b0, fine_q};
  assign rise = (prev_q == PWM_TRI) && (cmd_q == PWM_HIGH);
  assign fall = (prev_q == PWM_TRI) && (cmd_q == PWM_LOW);

  // CUT HOLD
  // The cut ends at a scheduled leading edge or a skipped period, and for a
  // phase outside the mask once the forced pulse is no longer requested.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cut_held_q <= 1'b0;
    end else begin
      cut_held_q <= cut || (cut_held_q && !(lead && !forced) && !skipped
          && (active || (req == PWM_HIGH)));
    end
  end

  // HOLD AND ITS RELEASE
  // Reset, safe or a low enable hold the phase, and a leading edge or a fall_low releases
  // it. The cut flag holds it as well, which p_cut_hold covers. A leading edge that is not a
  // forced one from TRI counts as a turn-off at the start of the next cycle.
  assign overridden = safe || !enable || (cut_held_q && !(lead && !forced));
  assign restart = lead && !overridden && !(forced && (cmd_q == PWM_TRI));
  assign off_shown = (prev_q != PWM_TRI) && (cmd_q == PWM_TRI);
  assign elapsed = off_shown ? -$signed({6'b0, fine_q}) : elapsed_q;
  assign low_wait = $signed({3'b0, dead_fall}) - elapsed - 11'sd32;

  always_comb begin
    low_fine = req_fine;
    if (!low_wait[10] && (low_wait < 11'sd32) && (fine_t'(low_wait) > req_fine))
      low_fine = fine_t'(low_wait);
  end

  assign low_ready = fall_low && !overridden && !lead && (req == PWM_LOW) && (cmd_q == PWM_TRI)
      && (low_wait < 11'sd32);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q      <= 1'b1;
      elapsed_q   <= 11'sd600;
      low_ready_q <= 1'b0;
      low_fine_q  <= '0;
      kept_tri_q  <= 1'b0;
      kept_off_q  <= 1'b0;
    end else begin
      if (safe || !enable) held_q <= 1'b1;
      else if (lead || fall_low) held_q <= 1'b0;
      if (restart) elapsed_q <= '0;
      else if (elapsed > 11'sd568) elapsed_q <= 11'sd600;
      else elapsed_q <= elapsed + 11'sd32;
      low_ready_q <= low_ready;
      low_fine_q  <= low_fine;
      kept_tri_q  <= held_q && !safe && !lead && !fall_low;
      kept_off_q  <= held_q && !safe && !fall_low;
    end
  end

  // PROPERTIES
  always_comb begin
    if (reset_seen_q && rst_n) begin
      p_legal : assert (cmd_q != pwm_cmd_e'(2'b11));
      p_through_tri :
      assert (!((prev_q == PWM_HIGH) && (cmd_q == PWM_LOW))
          && !((prev_q == PWM_LOW) && (cmd_q == PWM_HIGH)));
      p_dead_rise : assert (!rise || (gap_q == GapMax) || (since_off >= {3'b0, dead_rise_q}));
      p_dead_fall : assert (!fall || (gap_q == GapMax) || (since_off >= {3'b0, dead_fall_q}));
      p_safe_off : assert (!safe_q || (cmd_q != PWM_HIGH));
      p_safe_tri : assert (!(safe_q && !safe_low_q) || (cmd_q == PWM_TRI));
      p_disabled_tri : assert (!(!safe_q && !enable_q) || (cmd_q == PWM_TRI));
      p_cut_hold : assert (!cut_held_q || (cmd_q != PWM_HIGH));
      p_cut_state : assert (cut_held_q == u_dut.cut_q);
      p_hold_state : assert (!held_q || u_dut.hold_q);
      p_since_state :
      assert ((elapsed == 11'(u_dut.since_q))
          || ((elapsed >= 11'sd480) && (u_dut.since_q >= 10'sd480)));
      p_hold_tri : assert (!kept_tri_q || (cmd_q == PWM_TRI));
      p_hold_low : assert (!kept_off_q || (cmd_q != PWM_LOW));
      p_fall_low_on : assert (!low_ready_q || ((cmd_q == PWM_LOW) && (fine_q == low_fine_q)));
    end
  end

endmodule
