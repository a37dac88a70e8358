// Slew invariant on the internal reference and sequence checks.
module vgv_ref_checker
  import vgv_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input ref_t        [NUM_RAILS-1:0] vref_q,
    input rail_state_e                 state_q     [NUM_RAILS],
    input ref_cfg_t    [NUM_RAILS-1:0] refc,
    input logic        [NUM_RAILS-1:0] target_valid,
    input logic        [NUM_RAILS-1:0] vid_valid,
    input logic        [NUM_RAILS-1:0] vid_fast,
    input logic        [NUM_RAILS-1:0] shutdown,
    input logic        [NUM_RAILS-1:0] run,
    input dac_t                        meas_q      [NUM_RAILS],
    input dac_t                        target_q    [NUM_RAILS],
    input dac_t        [NUM_RAILS-1:0] dac,
    input vt_t                         vin,
    input logic        [NUM_RAILS-1:0] start,
    input duty_t       [NUM_RAILS-1:0] start_duty,
    input logic signed [CUR_SUM_W:0]   droop_q     [NUM_RAILS],
    input logic        [NUM_RAILS-1:0] sample_valid,
    input err_t        [NUM_RAILS-1:0] sample_err,
    input logic        [NUM_RAILS-1:0] hold,
    input logic        [NUM_RAILS-1:0] event_preload,
    input logic        [NUM_RAILS-1:0] table_ack,
    input logic        [NUM_RAILS-1:0] table_light,
    input logic        [NUM_RAILS-1:0] atr_active,
    input logic        [          3:0] taper_q     [NUM_RAILS],
    input logic        [NUM_RAILS-1:0] ramp_busy,
    input logic        [NUM_RAILS-1:0] fall_hold
);

  localparam int STEP_MAX = SLEW_MAX * SLEW_UNIT;
  localparam int START_DELAY = 18;  // start request after the first cycle of soft start
  localparam int FLOOR_SHIFT = 4;
  localparam int TAPER_MAX = 8;
  localparam int START_MARGIN = 16;
  localparam int HOLD_CYCLES = 4096;
  localparam int HOLD_ABOVE_CYCLES = 8192;
  localparam int HOLD_DROOP = 8;
  localparam int HOLD_BAND = 4;
  localparam int HOLD_SAMPLES = 64;
  localparam int PAUSE_ERR = -129;  // a falling update waits at or below this error

  // Vout / Vin from the operands, by a divide that only the checker may use
  function automatic duty_t start_duty_of(input dac_t measured, input vt_t vin_code);
    longint quotient;
    if (vin_code == '0) return '0;
    if (longint'(measured) >= 20 * longint'(vin_code)) return '1;
    quotient = (longint'(measured) << 16) / (20 * longint'(vin_code));
    return duty_t'(quotient);
  endfunction

  function automatic int step_of(input logic [5:0] code);
    int clamped;
    clamped = (code < SLEW_MIN) ? SLEW_MIN : (code > SLEW_MAX) ? SLEW_MAX : int'(code);
    return clamped * SLEW_UNIT;
  endfunction

  // Update cycles, counted from reset as the unit does
  logic [2:0] div_q;

  always_ff @(posedge clk) begin
    if (!rst_n) div_q <= '0;
    else div_q <= div_q + 3'd1;
  end

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail
    ref_cfg_t          refc_q;
    logic              fast_q;
    int                bound;
    int                bound_q;
    longint            move;
    logic        [2:0] quiet_q;  // updates since the last move, saturating

    // Fast flag from the target writes, cleared on soft-start entry
    rail_state_e       prev_state_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        fast_q       <= 1'b0;
        prev_state_q <= RAIL_OFF;
      end else begin
        prev_state_q <= state_q[r];
        if (vid_valid[r]) fast_q <= vid_fast[r];
        else if (target_valid[r]) fast_q <= 1'b0;
        else if (state_q[r] == RAIL_SOFTSTART && prev_state_q != RAIL_SOFTSTART) fast_q <= 1'b0;
      end
    end

    always_comb begin
      unique case (state_q[r])
        RAIL_SOFTSTART, RAIL_STOP: bound = step_of(refc_q.ss_slew);
        RAIL_REGULATE: bound = fast_q ? STEP_MAX : step_of(refc_q.slew);
        default: bound = STEP_MAX;
      endcase
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        refc_q  <= '0;
        bound_q <= STEP_MAX;
      end else begin
        refc_q  <= refc[r];
        bound_q <= bound;
      end
    end

    ref_t prev_vref_q;

    always_ff @(posedge clk) begin
      if (!rst_n) prev_vref_q <= '0;
      else prev_vref_q <= vref_q[r];
    end

    assign move = longint'(vref_q[r]) - longint'(prev_vref_q);

    a_slew :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) |-> move <= longint'(bound_q) && move >= -longint'(bound_q))
    else $error("rail %0d: reference moved %0d, step limit %0d", r, move, bound_q);

    always_ff @(posedge clk) begin
      if (!rst_n) quiet_q <= '1;
      else if (move != 0) quiet_q <= '0;
      else if (quiet_q != '1) quiet_q <= quiet_q + 3'd1;
    end

    a_update_rate :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && move != 0 |-> quiet_q == '1)
    else $error("rail %0d: reference moved twice within 8 cycles", r);

    a_shutdown :
    assert property (@(posedge clk) disable iff (!rst_n) shutdown[r] |=> state_q[r] == RAIL_FAULT)
    else $error("rail %0d: shutdown did not reach the fault state", r);

    a_run :
    assert property (@(posedge clk) disable iff (!rst_n)
        run[r] == (state_q[r] inside {RAIL_SOFTSTART, RAIL_REGULATE, RAIL_STOP}))
    else $error("rail %0d: run does not match the state", r);

    // SHAPED SOFT START
    // A move that stays in soft start is never below the floor step, so the ramp ends.
    int floor_q;

    always_ff @(posedge clk) begin
      if (!rst_n) floor_q <= 0;
      else floor_q <= step_of(refc_q.ss_slew) >> FLOOR_SHIFT;
    end

    a_taper_floor :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && prev_state_q == RAIL_SOFTSTART && state_q[r] == RAIL_SOFTSTART && move != 0 |->
        move >= longint'(floor_q) || move <= -longint'(floor_q))
    else $error("rail %0d: soft-start move %0d below the floor %0d", r, move, floor_q);

    // A taper shift above 8 acts as 8 in the shaped states.
    int taper_shift;

    assign taper_shift = (state_q[r] == RAIL_REGULATE) ? int'(refc_q.vid_taper) :
        int'(refc_q.ss_taper);

    a_taper_limit :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && state_q[r] inside {RAIL_SOFTSTART, RAIL_REGULATE} |->
        int'(taper_q[r]) == ((taper_shift > TAPER_MAX) ? TAPER_MAX : taper_shift))
    else $error("rail %0d: taper shift %0d, configured %0d", r, taper_q[r], taper_shift);

    logic fall_expected_q;  // fall_hold of the cycle before, rebuilt below


    // START PRELOAD
    // A soft-start entry asks for the duty of the measured output when that is below the boot
    // target by more than the margin. A soft start that did not ask at its entry asks once the
    // output falls that far. A regulate entry asks for the target after the load line unless the
    // applied table has light load set. A cycle in regulate in which that flag has just cleared
    // asks for the DAC code of that cycle when it is the first after a regulate entry with the
    // flag set, which also starts the hold, or when the engine was active while the flag was set
    // and no event request was made. The first cycle of the engine in regulate with the flag set
    // makes that event request, for the DAC code as well.
    logic  entry_start;
    logic  entry_regulate;
    logic  entry_late;
    logic  light_exit;
    logic  event_asks;
    logic  exit_asks;
    logic  regulate_asks;
    logic  hold_starts;
    logic  light_q;  // applied light flag
    logic  light_seen_q;  // the same, one cycle before
    logic  light_older_q;  // and two cycles before
    logic  event_q;  // engine active since the flag rose
    logic  event_seen_q;  // the same, one cycle before
    logic  late_q;
    logic  entry_sag;
    logic  low;
    logic  asked_q;
    int    since_q;
    int    since;
    dac_t  measured_q;
    dac_t  target_level_q;
    dac_t  dac_level_q;
    longint droop_level_q;
    longint regulate_level;
    vt_t   vin_q;
    dac_t  start_measured_q;
    vt_t   start_vin_q;
    logic  start_wanted_q;
    logic  event_wanted_q;  // the last decision was an event request
    logic  event_asked_q;  // an event request since the flag rose, one cycle before
    logic  wanted;

    assign entry_start = state_q[r] == RAIL_SOFTSTART && prev_state_q != RAIL_SOFTSTART;
    assign entry_regulate = state_q[r] == RAIL_REGULATE && prev_state_q == RAIL_SOFTSTART;
    assign low = int'(measured_q) < int'(refc_q.boot_target) - START_MARGIN;
    assign entry_sag = state_q[r] == RAIL_SOFTSTART && prev_state_q == RAIL_SOFTSTART &&
        !asked_q && low;
    assign light_exit = light_older_q && !light_seen_q && state_q[r] == RAIL_REGULATE &&
        prev_state_q == RAIL_REGULATE;
    assign entry_late = late_q && light_exit;
    assign event_asks = event_q && !event_seen_q && state_q[r] == RAIL_REGULATE &&
        prev_state_q == RAIL_REGULATE;
    assign exit_asks = light_exit &&
        (late_q || fall_expected_q || (event_seen_q && !event_asked_q));
    assign regulate_asks = (entry_regulate && !light_seen_q) || exit_asks || event_asks;
    assign hold_starts = (entry_regulate && !light_seen_q) || entry_late;
    assign since = (entry_start || entry_regulate || entry_sag || exit_asks || event_asks) ? 0 :
        since_q + 1;
    assign wanted = (entry_regulate || exit_asks || event_asks) ? regulate_asks : low;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        light_q       <= 1'b0;
        light_seen_q  <= 1'b0;
        light_older_q <= 1'b0;
        event_q       <= 1'b0;
        event_seen_q  <= 1'b0;
        event_asked_q <= 1'b0;
        late_q        <= 1'b0;
      end else begin
        if (table_ack[r]) light_q <= table_light[r];
        light_seen_q  <= light_q;
        light_older_q <= light_seen_q;
        event_q       <= light_q && (event_q || atr_active[r]);
        event_seen_q  <= event_q;
        event_asked_q <= light_seen_q && (event_asked_q || event_asks);
        if (state_q[r] != RAIL_REGULATE || entry_late) late_q <= 1'b0;
        else if (entry_regulate) late_q <= light_seen_q;
      end
    end
    assign regulate_level = longint'(target_level_q) - droop_level_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        since_q          <= START_DELAY + 1;
        asked_q          <= 1'b0;
        measured_q       <= '0;
        target_level_q   <= '0;
        dac_level_q      <= '0;
        droop_level_q    <= 0;
        vin_q            <= '0;
        start_measured_q <= '0;
        start_vin_q      <= '0;
        start_wanted_q   <= 1'b0;
        event_wanted_q   <= 1'b0;
      end else begin
        since_q        <= (since > START_DELAY) ? START_DELAY + 1 : since;
        measured_q     <= meas_q[r];
        target_level_q <= target_q[r];
        dac_level_q    <= dac[r];
        droop_level_q  <= longint'(droop_q[r]);
        vin_q          <= vin;
        if (entry_start) asked_q <= low;
        else if (entry_sag) asked_q <= 1'b1;
        if (entry_start || entry_regulate || entry_sag || exit_asks || event_asks) begin
          start_measured_q <= (exit_asks || event_asks) ? dac_level_q :
              !entry_regulate ? measured_q : (regulate_level < 0) ? '0 :
              (regulate_level > 4095) ? '1 : dac_t'(regulate_level);
          start_vin_q      <= vin_q;
          start_wanted_q   <= wanted;
          event_wanted_q   <= event_asks;
        end
      end
    end

    a_start_time :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) |-> start[r] == (since == START_DELAY && start_wanted_q))
    else $error("rail %0d: start preload %0d, %0d cycles after soft start", r, start[r], since);

    a_start_duty :
    assert property (@(posedge clk) disable iff (!rst_n)
        start[r] |-> start_duty[r] == start_duty_of(start_measured_q, start_vin_q))
    else
      $error(
          "rail %0d: start duty %0d, Vout code %0d and Vin code %0d give %0d",
          r,
          start_duty[r],
          start_measured_q,
          start_vin_q,
          start_duty_of(
              start_measured_q, start_vin_q
          )
      );

    // An event request that no later decision replaces reaches the compensator as the
    // forced-CCM duty of the DAC code.
    a_event_request :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && event_wanted_q && since == START_DELAY |->
        start[r] && start_duty[r] == start_duty_of(start_measured_q, start_vin_q))
    else $error("rail %0d: no forced-CCM preload 19 cycles after the start of an event", r);

    // The compensator ignores the KEEP of the exit while this flag is high.
    a_event_preload :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) |-> $past(
        event_preload[r]
    ) == event_asked_q)
    else $error("rail %0d: event_preload %0b, an event request since light load rose %0b", r,
                $past(event_preload[r]), event_asked_q);

    // INTEGRATOR HOLD AFTER SOFT START
    // The hold is rebuilt a cycle late: entry_regulate marks the cycle after the entry decision,
    // and the write, droop and sample terms are registered copies of the cycle before.
    int     hold_left;
    int     hold_left_q;
    int     band_count;
    int     band_count_q;
    longint droop_entry;
    longint droop_entry_q;
    logic   write_q;
    logic   late_write_q;  // a write from the regulate entry to the cycle before
    logic   valid_q;
    err_t   err_q;
    logic   in_band;
    logic   moved;
    logic   settled;
    logic   above;  // soft start of this entry ended at a paused update
    logic   above_q;
    logic   came_down;

    assign in_band = int'(err_q) >= -HOLD_BAND && int'(err_q) <= HOLD_BAND;
    assign moved = droop_level_q - droop_entry_q > HOLD_DROOP ||
        droop_entry_q - droop_level_q > HOLD_DROOP;
    assign settled = valid_q && in_band && band_count_q == HOLD_SAMPLES - 1;
    assign above = entry_regulate ? vref_q[r] != {target_level_q, REF_FRAC_W'(0)} : above_q;
    assign came_down = above_q && valid_q && int'(err_q) >= 0;

    always_comb begin
      if (state_q[r] != RAIL_REGULATE) hold_left = 0;
      else if (hold_starts && (write_q || (entry_late && late_write_q))) hold_left = 0;
      else if (hold_starts) hold_left = above ? HOLD_ABOVE_CYCLES : HOLD_CYCLES;
      else if (write_q || moved || settled || came_down) hold_left = 0;
      else if (hold_left_q > 0) hold_left = hold_left_q - 1;
      else hold_left = 0;

      if (hold_starts) band_count = 0;
      else if (!valid_q) band_count = band_count_q;
      else if (!in_band) band_count = 0;
      else band_count = (band_count_q < HOLD_SAMPLES - 1) ? band_count_q + 1 : band_count_q;

      droop_entry = hold_starts ? droop_level_q : droop_entry_q;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        hold_left_q   <= 0;
        above_q       <= 1'b0;
        band_count_q  <= 0;
        droop_entry_q <= 0;
        write_q       <= 1'b0;
        late_write_q  <= 1'b0;
        valid_q       <= 1'b0;
        err_q         <= '0;
      end else begin
        hold_left_q   <= hold_left;
        above_q       <= above;
        band_count_q  <= band_count;
        droop_entry_q <= droop_entry;
        write_q       <= target_valid[r] || vid_valid[r];
        late_write_q  <= (!entry_regulate && late_write_q) || write_q;
        valid_q       <= sample_valid[r];
        err_q         <= sample_err[r];
      end
    end

    a_hold :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) |-> hold[r] == (hold_left > 0))
    else $error("rail %0d: integrator hold %0b, expected %0d cycles left", r, hold[r], hold_left);

    // PAUSED FALLING RAMP IN REGULATE
    // The flag rises in the cycle after an update in regulate that a low sample keeps from
    // moving the reference down, and stays while the rail is in regulate until the hold band
    // counts as settled in a cycle with ramp_busy low. The settled term above is that of the
    // cycle before, so ramp_busy is taken from there as well.
    logic paused;
    logic paused_q;
    logic busy_q;
    logic fall_expected;

    assign paused = div_q == 3'(SAMPLE_DIV - 1) && state_q[r] == RAIL_REGULATE &&
        {target_q[r], REF_FRAC_W'(0)} < vref_q[r] && int'(sample_err[r]) <= PAUSE_ERR;
    assign fall_expected = state_q[r] == RAIL_REGULATE &&
        ((paused_q && prev_state_q == RAIL_REGULATE) || (fall_expected_q && !(!busy_q && settled)));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        paused_q        <= 1'b0;
        busy_q          <= 1'b0;
        fall_expected_q <= 1'b0;
      end else begin
        paused_q        <= paused;
        busy_q          <= ramp_busy[r];
        fall_expected_q <= fall_expected;
      end
    end

    a_fall_hold :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) |-> fall_hold[r] == fall_expected)
    else $error("rail %0d: fall_hold %0b, a paused falling update in regulate gives %0b", r,
                fall_hold[r], fall_expected);

    // END OF SOFT START
    // Soft start ends at the update that lands on the target, or at a falling update that the
    // sample pauses, which leaves the reference where it was.
    a_softstart_end :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && prev_state_q == RAIL_SOFTSTART && state_q[r] == RAIL_REGULATE |->
        vref_q[r] == {target_level_q, REF_FRAC_W'(0)} || (move == 0 &&
        prev_vref_q > {target_level_q, REF_FRAC_W'(0)} && int'(err_q) <= PAUSE_ERR))
    else $error("rail %0d: soft start ended at %0h, target %0d, error %0d", r, vref_q[r],
                target_level_q, err_q);

  end

endmodule

bind vgv_ref vgv_ref_checker u_ref_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .vref_q      (vref_q),
    .state_q     (state_q),
    .refc        (cfg.refc),
    .target_valid(cfg.target_valid),
    .vid_valid   (vid.valid),
    .vid_fast    (vid.fast),
    .shutdown    (safe.shutdown),
    .run         (rail.run),
    .meas_q      (meas_q),
    .target_q    (target_q),
    .dac         (rail.dac),
    .vin         (meas.vin),
    .start       (rail.start),
    .start_duty  (rail.start_duty),
    .droop_q     (droop_q),
    .sample_valid(sample.valid),
    .sample_err  (sample.err),
    .hold        (rail.hold),
    .event_preload(rail.event_preload),
    .table_ack   (tbl.ack),
    .table_light (tbl.light),
    .atr_active  (atr.active),
    .taper_q     (taper_q),
    .ramp_busy   (rail.ramp_busy),
    .fall_hold   (rail.fall_hold)
);
