// Pulse scheduler of one phase.
module vgv_dpwm_phase
  import vgv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // RAIL AND PHASE CONTROL
    input logic         run,
    input logic         enabled,
    input logic         active,     // in the mask of the next cycle
    input logic         crossing,   // next cycle is the phase's offset
    input logic         skip,
    input logic         force_on,
    input logic         blank,
    input logic         blank_low,
    input logic         de_mode,    // soft start, stop or light load
    input logic         fall_hold,  // falling ramp of the rail paused in regulate
    input time_t        edge_time,
    input dead_t        dead_rise,
    input logic  [ 7:0] de_ratio,
    input logic  [13:0] off_need,   // min_off * 32 + dead_fall + 31
    input logic  [ 8:0] de_base,    // dead_fall + 63

    // PROTECTION SEEN AT THE GATE
    input logic in_mask,  // mask bit of this cycle, as the gate sees it
    input logic safe,
    input logic cut,

    // REQUESTED STATE AND EVENTS
    output pwm_cmd_e state_q,
    output fine_t    fine_q,
    output logic     lead_q,
    output logic     forced_q,
    output logic     trail_q,
    output logic     mid_on,
    output logic     skipped_q,
    output logic     fall_low_q,
    output time_t    overrun_q   // fine steps the last pulse ran past its edge
);

  localparam int unsigned WaitW = 9;
  localparam int unsigned DeCountW = 16;
  localparam int unsigned MidW = TIME_W + 3;  // local * 64 + offset - edge, signed

  // The trigger leads the centre of the on-time by the three cycles to the
  // conversion. Counted twice over: 2 * 96 less 2 * 32 from the leading edge
  // to the turn-on at the gate, plus 32 to round to the nearest clock edge.
  localparam logic signed [DT_W:0] MidLead = 160;

  coarse_t                    local_q;  // cycles since the leading edge
  logic                       pend_q;  // leading edge waiting to fire
  logic                       armed_q;  // mid-on trigger armed
  logic                       rise_wait_q;  // high side not yet on at the gate
  logic signed [      DT_W:0] mid_offset_q;  // MidLead less the turn-on delay of the pulse
  logic                       cut_q;  // copy of the gate's cut flag
  logic                       blank_q;
  logic        [   WaitW-1:0] off_wait_q;  // cycles until min off has passed
  time_t                      on_q;  // edge less dead_rise, for diode emulation
  logic                       de_run_q;
  logic        [DeCountW-1:0] de_count_q;  // cycles since the trailing edge
  logic        [DeCountW-1:0] de_limit_q;
  logic        [         3:0] de_min_q;
  logic                       fired_q;  // a pulse since run rose

  pwm_cmd_e                   state_next;
  fine_t                      fine_next;
  logic                       high;
  logic                       can_lead;
  logic                       pend_any;
  logic                       lead_next;
  logic                       skip_event;
  logic                       skip_low;
  logic                       trail_next;
  logic                       reach;
  logic                       exact;
  logic                       edge_end;
  logic                       de_start;
  logic                       de_end;
  logic                       blank_fall;
  logic        [  COARSE_W:0] local_inc;
  logic        [        13:0] off_exact;
  logic        [         8:0] de_min_exact;
  logic        [  DeCountW:0] de_count_inc;
  logic        [DeCountW-1:0] de_limit_next;
  pwm_cmd_e                   rest_state;
  pwm_cmd_e                   blank_state;
  logic        [    MidW-1:0] mid_sum;
  time_t                      overrun_next;
  logic                       mid_reach;
  logic                       scheduled;
  logic                       flag_held;  // cut flag set and no scheduled leading edge
  logic                       killed;
  logic                       rise_turn;
  dead_t                      rise_next;

  // EDGE COMPARES
  assign high = (state_q == PWM_HIGH);
  assign local_inc = {1'b0, local_q} + 1'b1;
  assign reach = ({1'b0, edge_time[TIME_W-1:FINE_W]} <= local_inc);
  assign exact = ({1'b0, edge_time[TIME_W-1:FINE_W]} == local_inc);

  // TURN-ON AT THE GATE
  // The gate turns the high side on max(dead_rise, 32 * local) after the cycle
  // that follows the leading edge, in the first cycle with local >= 1 and
  // dead_rise < 32 * (local + 1), using dead_rise of that cycle. The delay is
  // frozen there, so a dead-time commit later in the pulse leaves its trigger
  // on the centre that the stage sees.
  assign rise_turn = rise_wait_q && high && (local_q != '0)
      && (COARSE_W'(dead_rise[DT_W-1:FINE_W]) <= local_q);
  assign rise_next = (rise_turn && (COARSE_W'(dead_rise[DT_W-1:FINE_W]) < local_q))
      ? {local_q[DT_W-FINE_W-1:0], {FINE_W{1'b0}}} : dead_rise;

  // MID-ON TRIGGER
  // Fires three cycles ahead of the centre of the high interval at the stage,
  // which is the latency from the trigger to the conversion in the front end.
  assign mid_sum = $signed(
      {2'b00, local_q, {(FINE_W + 1) {1'b0}}}
  ) + MidW'(mid_offset_q) - $signed(
      {3'b000, edge_time}
  );
  assign mid_reach = high && !mid_sum[MidW-1];

  // The gate holds a pulse off while safe, cut or its cut flag is set, and a
  // scheduled leading edge clears the flag. A pulse cut by its own stage flag is
  // sampled in the cycle of the flag instead, because the flag means the current
  // is at the stage's limit. A pulse held for any other reason gives no trigger.
  // Safe is left out of the trigger itself to keep it off the path from
  // protection to the front end, which refuses a trigger under safe without cut.
  assign scheduled = lead_q && !forced_q;
  assign flag_held = cut_q && !scheduled;
  assign killed = safe || cut || flag_held;
  assign mid_on = armed_q && (cut || (!flag_held && (mid_reach || trail_q)));

  // LEADING EDGE
  assign pend_any = pend_q || crossing;
  assign can_lead = run && enabled && !blank && !high && (off_wait_q <= 1);
  assign lead_next = can_lead && (force_on || (pend_any && active && !skip));
  assign skip_event = can_lead && !force_on && pend_any && active && skip;
  assign skip_low = skip_event && !de_mode && (fired_q || fall_hold);

  // DIODE EMULATION
  assign de_count_inc = {1'b0, de_count_q} + 1'b1;
  assign de_end = de_run_q && (de_count_inc >= {1'b0, de_limit_q})
      && (de_count_inc >= {{(DeCountW - 3) {1'b0}}, de_min_q});
  assign de_limit_next = DeCountW'(({8'b0, on_q} * {16'b0, de_ratio}) >> 8);
  assign blank_fall = blank_q && !blank;

  // NEXT STATE
  assign rest_state = active ? PWM_LOW : PWM_TRI;
  assign blank_state = blank_low ? PWM_LOW : PWM_TRI;
  assign edge_end = high && run && enabled && !blank && !force_on && reach;
  assign de_start = edge_end && de_mode && active;

  always_comb begin
    state_next = state_q;
    fine_next  = '0;

    if (!run || !enabled) begin
      state_next = PWM_TRI;
    end else if (blank) begin
      state_next = blank_state;
    end else if (high) begin
      if (edge_end) begin
        state_next = rest_state;
        if (exact) fine_next = edge_time[FINE_W-1:0];
      end
    end else if (lead_next) begin
      state_next = PWM_HIGH;
    end else if (skip_low) begin
      // In forced CCM a skipped period rests LOW, so that the low side takes an output above
      // its reference down, also for a phase that left diode emulation resting TRI. Before the
      // first pulse after run rose the phase stays TRI to leave a pre-biased output alone,
      // unless the falling ramp is paused, because the output is then far above its reference.
      state_next = PWM_LOW;
    end else if (!active || de_end || (blank_fall && de_mode) || (skip_event && de_mode)) begin
      // A phase that last fired in forced CCM would keep its low side on through the
      // skipped periods of a light-load entry or a stop and sink current, so a skip ends it.
      state_next = PWM_TRI;
    end
  end

  assign trail_next = high && (state_next != PWM_HIGH);

  // Both min-off and DE-minimum sums are formed beside the compare that
  // picks the trailing fine code, so the mux comes last.
  assign off_exact = off_need + 14'(edge_time[FINE_W-1:0]);
  assign de_min_exact = de_base + 9'(edge_time[FINE_W-1:0]);

  // An edge register moved below the local count ends the pulse at once, so
  // the pulse runs longer than the register says.
  assign overrun_next = {local_inc[COARSE_W-1:0], {FINE_W{1'b0}}} - edge_time;

  // REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q      <= PWM_TRI;
      fine_q       <= '0;
      lead_q       <= 1'b0;
      forced_q     <= 1'b0;
      trail_q      <= 1'b0;
      skipped_q    <= 1'b0;
      fall_low_q   <= 1'b0;
      overrun_q    <= '0;
      local_q      <= '0;
      pend_q       <= 1'b0;
      armed_q      <= 1'b0;
      rise_wait_q  <= 1'b0;
      mid_offset_q <= '0;
      cut_q        <= 1'b0;
      blank_q      <= 1'b0;
      off_wait_q   <= '0;
      on_q         <= '0;
      de_run_q     <= 1'b0;
      de_count_q   <= '0;
      de_limit_q   <= '0;
      de_min_q     <= '0;
      fired_q      <= 1'b0;
    end else begin
      state_q   <= state_next;
      fine_q    <= (state_next != state_q) ? fine_next : '0;
      lead_q    <= lead_next;
      forced_q  <= lead_next && force_on;
      trail_q   <= trail_next;
      skipped_q <= skip_event;
      fall_low_q <= skip_low && !fired_q;
      blank_q   <= blank;
      fired_q   <= run && enabled && (fired_q || lead_next);
      // A crossing under force or blank is dropped, so the phases of a rail come back
      // at their own offsets after an event instead of firing together.
      pend_q    <= run && enabled && active && pend_any && !can_lead && !force_on && !blank;
      armed_q   <= lead_next || (armed_q && !mid_on && !killed);
      rise_wait_q <= lead_next || (rise_wait_q && high && !rise_turn);
      if (lead_next || rise_wait_q) mid_offset_q <= MidLead - $signed({1'b0, rise_next});
      cut_q <= cut || (cut_q && !scheduled && !skipped_q && (in_mask || high));
      on_q  <= (edge_time > TIME_W'(dead_rise)) ? edge_time - TIME_W'(dead_rise) : '0;

      if (lead_next) overrun_q <= '0;
      else if (edge_end && !exact) overrun_q <= overrun_next;

      // local count
      if (lead_next) local_q <= '0;
      else if (!local_inc[COARSE_W]) local_q <= local_inc[COARSE_W-1:0];

      // min off
      if (trail_next) begin
        if (edge_end && exact) off_wait_q <= WaitW'(off_exact >> FINE_W);
        else off_wait_q <= WaitW'(off_need >> FINE_W);
      end else if (off_wait_q != 0) begin
        off_wait_q <= off_wait_q - 1'b1;
      end

      // diode emulation
      de_run_q <= de_start || (de_run_q && !blank && (state_q == PWM_LOW)
          && (state_next == PWM_LOW));
      if (de_start) begin
        de_count_q <= '0;
        de_min_q   <= exact ? 4'(de_min_exact >> FINE_W) : 4'(de_base >> FINE_W);
      end else if (!de_count_inc[DeCountW]) begin
        de_count_q <= de_count_inc[DeCountW-1:0];
      end
      if (de_run_q && (de_count_q == 0)) de_limit_q <= de_limit_next;
    end
  end

endmodule
