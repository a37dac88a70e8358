// Reference ramps, load line and power-up order of both rails.
module vgv_ref
  import vgv_pkg::*;
#(
    parameter bit RAIL1_EN = 1'b1
) (
    input logic               clk,
    input logic               rst_n,
          vgv_sample_if.sink  sample,
          vgv_meas_if.sink    meas,
          vgv_vid_if.ref_in   vid,
          vgv_safe_if.sink    safe,
          vgv_cfg_if.unit     cfg,
          vgv_table_if.mon    tbl,
          vgv_atr_if.sink     atr,
          vgv_rail_if.ref_out rail
);

  localparam int unsigned STEP_W = 18;
  localparam int unsigned DIFF_W = REF_W + 2;  // target minus reference, plus a step
  localparam int unsigned FILT_W = CUR_SUM_W + 16;  // filtered current, 16 fraction bits
  localparam int unsigned DROOP_W = CUR_SUM_W + 1;
  localparam int unsigned MEAS_W = DAC_W + 2;
  localparam int unsigned WAIT_W = 24;
  localparam logic [5:0] SLEW_FAST = 6'(SLEW_MAX);
  localparam logic [STEP_W-1:0] STEP_FAST = STEP_W'(SLEW_MAX * SLEW_UNIT);
  localparam err_t FALL_PAUSE = -err_t'(128);  // a falling ramp waits below this error
  localparam int unsigned FLOOR_SHIFT = 4;  // last stretch of soft start at s / 16
  localparam int unsigned START_MARGIN = 16;  // codes below the boot target for a start preload
  localparam int unsigned HOLD_CYCLES = 4096;  // integrator hold after soft start, 12.8 us
  localparam int unsigned HOLD_ABOVE_CYCLES = 8192;  // the same after a paused end, 25.6 us
  localparam int unsigned HOLD_W = 14;
  localparam int unsigned HOLD_DROOP = 8;  // droop codes that end the hold
  localparam int unsigned HOLD_BAND = 4;  // mV, error band that ends the hold
  localparam int unsigned HOLD_SAMPLES = 64;  // consecutive samples inside the band
  localparam int unsigned BAND_W = 6;
  localparam logic [3:0] TAPER_MAX = 4'd8;

  typedef logic [STEP_W-1:0] step_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [FILT_W-1:0] filt_t;
  typedef logic signed [DROOP_W-1:0] droop_t;
  typedef logic signed [DROOP_W:0] move_t;
  typedef logic [HOLD_W-1:0] hold_t;
  typedef logic [BAND_W-1:0] band_t;

  // A shift above 8 only slows the end of a ramp, up to 16 times over.
  function automatic logic [3:0] taper_limit(input logic [3:0] shift);
    taper_limit = (shift > TAPER_MAX) ? TAPER_MAX : shift;
  endfunction

  function automatic step_t slew_step(input logic [5:0] slew);
    logic [5:0] code;
    code = (slew < 6'(SLEW_MIN)) ? 6'(SLEW_MIN) : (slew > SLEW_FAST) ? SLEW_FAST : slew;
    slew_step = STEP_W'(code * STEP_W'(SLEW_UNIT));
  endfunction

  // ---------------------------------------------------------------------
  // UPDATE DIVIDER
  // ---------------------------------------------------------------------
  logic [2:0] div_q;
  logic       tick;

  assign tick = (div_q == 3'(SAMPLE_DIV - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) div_q <= '0;
    else div_q <= div_q + 3'd1;
  end

  // ---------------------------------------------------------------------
  // PER-RAIL STATE
  // ---------------------------------------------------------------------
  rail_state_e                 state_q       [NUM_RAILS];
  ref_t        [NUM_RAILS-1:0] vref_q;
  dac_t                        target_q      [NUM_RAILS];
  logic                        fast_q        [NUM_RAILS];
  logic                        busy_q        [NUM_RAILS];
  logic                        settled_q     [NUM_RAILS];
  logic                        run_q         [NUM_RAILS];  // state of the next cycle decoded ahead
  logic                        ss_done_q     [NUM_RAILS];
  step_t                       step_ss_q     [NUM_RAILS];
  step_t                       step_reg_q    [NUM_RAILS];
  logic        [          3:0] taper_q       [NUM_RAILS];  // shift of the state in this cycle
  dac_t                        meas_q        [NUM_RAILS];  // measured output in DAC codes
  filt_t                       filt_q        [NUM_RAILS];
  droop_t                      droop_q       [NUM_RAILS];
  dac_t                        dac_q         [NUM_RAILS];
  logic                        start_q       [NUM_RAILS];
  duty_t                       start_duty_q  [NUM_RAILS];
  logic                        asked_q       [NUM_RAILS];  // soft-start preload requested
  hold_t                       hold_q        [NUM_RAILS];
  logic                        above_q       [NUM_RAILS];  // soft start ended at a paused update
  band_t                       band_q        [NUM_RAILS];  // samples inside the band in a row
  droop_t                      droop_entry_q [NUM_RAILS];
  logic                        light_q       [NUM_RAILS];  // applied table in light load
  logic                        light_last_q  [NUM_RAILS];  // the same, one cycle before
  logic                        event_q       [NUM_RAILS];  // transient event since light load rose
  logic                        event_asked_q [NUM_RAILS];  // event request since light load rose
  logic                        late_q        [NUM_RAILS];  // regulate preload waits for CCM
  logic                        late_write_q  [NUM_RAILS];  // target write in that wait
  logic                        fall_hold_q   [NUM_RAILS];  // paused falling ramp in regulate

  // ---------------------------------------------------------------------
  // ORDERING BETWEEN RAILS
  // ---------------------------------------------------------------------
  logic                        seq_after;
  logic                        rail1_running;

  assign seq_after = RAIL1_EN && cfg.refc[1].seq_after;
  assign rail1_running = RAIL1_EN && (state_q[1] inside {RAIL_SOFTSTART, RAIL_REGULATE, RAIL_STOP});

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail
    if (r == 0 || RAIL1_EN) begin : g_on
      rail_state_e                  state_next;
      logic                         tracking;
      logic                         ll_on;
      ref_t                         ramp_target;
      step_t                        step;
      diff_t                        diff;
      diff_t                        over_up;
      diff_t                        over_dn;
      logic                         rising;
      logic                         falling;
      logic                         shaped;
      ref_t                         target_part;
      ref_t                         vref_part;
      step_t                        floor_step;
      ref_t                         taper_move;
      diff_t                        taper_up_full;
      diff_t                        taper_dn_full;
      diff_t                        taper_up_floor;
      diff_t                        taper_dn_floor;
      diff_t                        floor_up;
      diff_t                        floor_dn;
      logic                         hold;
      logic                         reach;
      ref_t                         vref_next;
      logic                         write;
      logic                         settle;
      logic                         fall_pause;
      logic                         fall_end;
      logic                         stop_cond;
      logic                         wait_done;
      logic                         entry_start;
      logic                         entry_regulate;
      logic                         entry_late;
      logic                         light_exit;
      logic                         event_ask;
      logic                         exit_ask;
      logic                         hold_start;
      logic                         regulate_now;
      logic                         regulate_ask;
      logic                         entry_sag;
      logic                         entry;
      logic                         start_allow;
      dac_t                         start_level;
      dac_t                         regulate_level;
      logic signed [    MEAS_W-1:0] start_room;
      logic signed [   DROOP_W+1:0] regulate_diff;
      move_t                        droop_move;
      logic                         droop_moved;
      logic                         in_band;
      logic                         band_done;
      logic                         above;
      logic                         came_down;
      logic signed [    MEAS_W-1:0] measured;
      logic signed [   DROOP_W+1:0] dac_diff;
      logic signed [CUR_SUM_W+10:0] droop_product;
      filt_t                        filt_decay;
      filt_t                        filt_input;

      // RAMP STEP
      always_comb begin
        tracking = state_q[r] inside {RAIL_OFF, RAIL_WAIT, RAIL_FAULT};
        ramp_target = '0;
        step = step_ss_q[r];
        unique case (state_q[r])
          RAIL_SOFTSTART: ramp_target = {target_q[r], REF_FRAC_W'(0)};
          RAIL_REGULATE: begin
            ramp_target = {target_q[r], REF_FRAC_W'(0)};
            step = fast_q[r] ? STEP_FAST : step_reg_q[r];
          end
          RAIL_STOP: ramp_target = '0;
          default: begin
            ramp_target = {meas_q[r], REF_FRAC_W'(0)};
            step = STEP_FAST;
          end
        endcase
      end

      // The limit compares are formed beside the adds, not after them.
      assign diff = diff_t'({1'b0, ramp_target}) - diff_t'({1'b0, vref_q[r]});
      assign over_up = diff - diff_t'({1'b0, step});
      assign over_dn = diff + diff_t'({1'b0, step});
      assign rising = (diff > 0);
      assign falling = (diff < 0);

      assign hold = tracking ? sample.stale[r] : (falling && ($signed(sample.err[r]) < FALL_PAUSE));

      // RAMP TAPER
      // The taper is the difference of the shifted values, so the move and every compare are
      // three-operand sums beside the distance instead of a shift after it.
      assign shaped = state_q[r] inside {RAIL_SOFTSTART, RAIL_REGULATE};
      assign target_part = ramp_target >> taper_q[r];
      assign vref_part = vref_q[r] >> taper_q[r];
      assign floor_step = step >> FLOOR_SHIFT;
      assign taper_move = vref_q[r] + target_part - vref_part;
      assign taper_up_full = diff_t'({1'b0, target_part}) - diff_t'({1'b0, vref_part})
          - diff_t'({1'b0, step});
      assign taper_dn_full = diff_t'({1'b0, target_part}) - diff_t'({1'b0, vref_part})
          + diff_t'({1'b0, step});
      assign taper_up_floor = diff_t'({1'b0, target_part}) - diff_t'({1'b0, vref_part})
          - diff_t'({1'b0, floor_step});
      assign taper_dn_floor = diff_t'({1'b0, target_part}) - diff_t'({1'b0, vref_part})
          + diff_t'({1'b0, floor_step});
      assign floor_up = diff - diff_t'({1'b0, floor_step});
      assign floor_dn = diff + diff_t'({1'b0, floor_step});

      // Between the floor and the full step the taper is far from the target, so that move
      // lands on it only with a shift of 0.
      always_comb begin
        vref_next = vref_q[r];
        reach = (diff == 0);
        if (rising && !hold) begin
          if (!shaped || taper_up_full >= 0) begin
            reach = (over_up <= 0);
            vref_next = reach ? ramp_target : vref_q[r] + REF_W'(step);
          end else if (taper_up_floor <= 0) begin
            reach = (floor_up <= 0);
            vref_next = reach ? ramp_target : vref_q[r] + REF_W'(floor_step);
          end else begin
            reach = (taper_q[r] == '0);
            vref_next = taper_move;
          end
        end else if (falling && !hold) begin
          if (!shaped || taper_dn_full <= 0) begin
            reach = (over_dn >= 0);
            vref_next = reach ? ramp_target : vref_q[r] - REF_W'(step);
          end else if (taper_dn_floor >= 0) begin
            reach = (floor_dn >= 0);
            vref_next = reach ? ramp_target : vref_q[r] - REF_W'(floor_step);
          end else begin
            reach = (taper_q[r] == '0);
            vref_next = taper_move;
          end
        end
      end

      // SEQUENCE
      if (r == 0) begin : g_lead
        assign stop_cond = !cfg.rail_enable[0] && !(seq_after && rail1_running);
        assign wait_done = 1'b0;
      end else begin : g_follow
        logic [WAIT_W-1:0] wait_q;

        assign stop_cond = !cfg.rail_enable[1] || (seq_after && !cfg.rail_enable[0]);
        assign wait_done = safe.pgood[0] && (wait_q == {cfg.refc[r].seq_delay, 8'h00});

        always_ff @(posedge clk) begin
          if (!rst_n) wait_q <= '0;
          else if (state_q[r] != RAIL_WAIT || !safe.pgood[0] || wait_done) wait_q <= '0;
          else wait_q <= wait_q + 1'b1;
        end
      end

      always_comb begin
        state_next = state_q[r];
        if (safe.shutdown[r]) begin
          state_next = RAIL_FAULT;
        end else begin
          unique case (state_q[r])
            RAIL_OFF: begin
              if (cfg.rail_enable[r])
                state_next = (r == 1 && seq_after) ? RAIL_WAIT : RAIL_SOFTSTART;
            end
            RAIL_WAIT: begin
              if (!cfg.rail_enable[r]) state_next = RAIL_OFF;
              else if (wait_done) state_next = RAIL_SOFTSTART;
            end
            // Diode emulation cannot pull an output above the boot target down, so a soft
            // start that pauses a falling update ends there and forced CCM takes over.
            RAIL_SOFTSTART: begin
              if (stop_cond) state_next = RAIL_STOP;
              else if (tick && (reach || hold)) state_next = RAIL_REGULATE;
            end
            RAIL_REGULATE: begin
              if (stop_cond) state_next = RAIL_STOP;
            end
            // An unloaded output cannot follow the stop ramp, so a stop that
            // pauses ends there and pre-bias tracking starts near the output.
            RAIL_STOP: begin
              if (tick && (reach || hold)) state_next = RAIL_OFF;
            end
            RAIL_FAULT: state_next = RAIL_OFF;
            default: state_next = RAIL_FAULT;
          endcase
        end
      end

      // TARGET AND RAMP STATUS
      assign write = cfg.target_valid[r] || vid.valid[r];
      assign settle = tick && reach && busy_q[r] &&
          (state_q[r] inside {RAIL_SOFTSTART, RAIL_REGULATE}) &&
          (state_next inside {RAIL_SOFTSTART, RAIL_REGULATE});

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          state_q[r]   <= RAIL_OFF;
          vref_q[r]    <= '0;
          target_q[r]  <= '0;
          fast_q[r]    <= 1'b0;
          busy_q[r]    <= 1'b0;
          settled_q[r] <= 1'b0;
          run_q[r]     <= 1'b0;
          ss_done_q[r] <= 1'b0;
        end else begin
          state_q[r] <= state_next;
          run_q[r]   <= state_next inside {RAIL_SOFTSTART, RAIL_REGULATE, RAIL_STOP};
          ss_done_q[r] <= (state_next == RAIL_REGULATE);
          if (tick) vref_q[r] <= vref_next;

          if (state_next == RAIL_SOFTSTART && state_q[r] != RAIL_SOFTSTART) begin
            target_q[r] <= cfg.refc[r].boot_target;
            fast_q[r]   <= 1'b0;
          end else if (vid.valid[r]) begin
            target_q[r] <= vid.target[r];
            fast_q[r]   <= vid.fast[r];
          end else if (cfg.target_valid[r]) begin
            target_q[r] <= cfg.target[r];
            fast_q[r]   <= 1'b0;
          end

          if (state_next inside {RAIL_OFF, RAIL_WAIT, RAIL_FAULT}) busy_q[r] <= 1'b0;
          else if (state_next != state_q[r] && state_next inside {RAIL_SOFTSTART, RAIL_STOP})
            busy_q[r] <= 1'b1;
          else if (write && state_q[r] inside {RAIL_SOFTSTART, RAIL_REGULATE}) busy_q[r] <= 1'b1;
          else if (settle) busy_q[r] <= 1'b0;

          settled_q[r] <= settle;
        end
      end

      // FALLING RAMP IN REGULATE
      // Diode emulation cannot sink current, so a falling ramp that pauses in regulate would wait
      // for good on an unloaded output in light load. The flag takes light load away from the
      // paused update until the ramp has ended and the error has settled in the hold band, because
      // the output passes through the band on its way down and undershoots after the ramp.
      assign fall_pause = tick && falling && hold && (state_q[r] == RAIL_REGULATE) &&
          (state_next == RAIL_REGULATE);
      assign fall_end = !busy_q[r] && band_done;

      always_ff @(posedge clk) begin
        if (!rst_n) fall_hold_q[r] <= 1'b0;
        else
          fall_hold_q[r] <= (state_next == RAIL_REGULATE) &&
              (fall_pause || (fall_hold_q[r] && !fall_end));
      end

      // STEPS AND MEASURED OUTPUT
      assign measured = MEAS_W'({1'b0, dac_q[r]}) - (MEAS_W'($signed(sample.err[r])) <<< 1);

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          step_ss_q[r]  <= '0;
          step_reg_q[r] <= '0;
          taper_q[r]    <= '0;
          meas_q[r]     <= '0;
        end else begin
          step_ss_q[r]  <= slew_step(cfg.refc[r].ss_slew);
          step_reg_q[r] <= slew_step(cfg.refc[r].slew);
          taper_q[r]    <= taper_limit((state_next == RAIL_REGULATE) ? cfg.refc[r].vid_taper :
              cfg.refc[r].ss_taper);
          if (measured < 0) meas_q[r] <= '0;
          else if (measured > MEAS_W'(2 ** DAC_W - 1)) meas_q[r] <= '1;
          else meas_q[r] <= measured[DAC_W-1:0];
        end
      end

      // START PRELOAD
      // In diode emulation a light load needs far less than Vout / Vin, so a start that finds
      // the output near its boot target asks for the duty only once a load has pulled the
      // output below the margin, instead of pumping an unloaded output up.
      assign entry_start = (state_next == RAIL_SOFTSTART) && (state_q[r] != RAIL_SOFTSTART);
      assign entry_regulate = (state_next == RAIL_REGULATE) && (state_q[r] == RAIL_SOFTSTART);
      assign start_room = MEAS_W'({1'b0, cfg.refc[r].boot_target}) - MEAS_W'({1'b0, meas_q[r]})
          - MEAS_W'(START_MARGIN);
      assign entry_sag = (state_q[r] == RAIL_SOFTSTART) && (state_next == RAIL_SOFTSTART) &&
          !asked_q[r] && (start_room > 0);
      // The regulate preload is the duty of forced CCM. While the applied table still has light
      // load set the phases stay in diode emulation, where that duty pumps the output up, so the
      // request waits for the first cycle in regulate with the flag clear. An event in light load
      // asks for it in its first cycle, so that the frozen frames take it before the handback.
      // Its exit then asks for nothing and the compensator drops the KEEP there, because either
      // preload would upset the PD history that the handback runs on. Other exits keep the KEEP,
      // because a DUTY frame clears the PD history and overshoots into averaged OCP.
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          light_q[r]       <= 1'b0;
          light_last_q[r]  <= 1'b0;
          event_q[r]       <= 1'b0;
          event_asked_q[r] <= 1'b0;
        end else begin
          if (tbl.ack[r]) light_q[r] <= tbl.light[r];
          light_last_q[r]  <= light_q[r];
          event_q[r]       <= light_q[r] && (event_q[r] || atr.active[r]);
          event_asked_q[r] <= light_q[r] && (event_asked_q[r] || event_ask);
        end
      end

      assign light_exit = light_last_q[r] && !light_q[r] && (state_q[r] == RAIL_REGULATE) &&
          (state_next == RAIL_REGULATE);
      assign event_ask = light_q[r] && !event_q[r] && atr.active[r] &&
          (state_q[r] == RAIL_REGULATE) && (state_next == RAIL_REGULATE);
      assign entry_late = late_q[r] && light_exit;
      assign exit_ask = light_exit &&
          (late_q[r] || fall_hold_q[r] || (event_q[r] && !event_asked_q[r]));
      assign regulate_now = entry_regulate || exit_ask || event_ask;
      assign regulate_ask = (entry_regulate && !light_q[r]) || exit_ask || event_ask;
      assign hold_start = (entry_regulate && !light_q[r]) || entry_late;

      always_ff @(posedge clk) begin
        if (!rst_n) late_q[r] <= 1'b0;
        else if (state_next != RAIL_REGULATE || entry_late) late_q[r] <= 1'b0;
        else if (entry_regulate) late_q[r] <= light_q[r];
      end

      assign entry = entry_start || regulate_now || entry_sag;
      assign start_allow = regulate_now ? regulate_ask : (start_room > 0);

      // The regulate preload is the duty of the DAC code after the load line. A late request
      // takes the DAC code itself, because the reference may still be ramping to a target
      // written in the wait.
      assign regulate_diff = (DROOP_W + 2)'({1'b0, target_q[r]}) - (DROOP_W + 2)'(droop_q[r]);
      assign regulate_level = (regulate_diff < 0) ? '0 :
          (regulate_diff > (DROOP_W + 2)'(2 ** DAC_W - 1)) ? '1 : regulate_diff[DAC_W-1:0];
      assign start_level = (exit_ask || event_ask) ? dac_q[r] : entry_regulate ? regulate_level :
          meas_q[r];

      always_ff @(posedge clk) begin
        if (!rst_n) asked_q[r] <= 1'b0;
        else if (entry_start) asked_q[r] <= start_room > 0;
        else if (entry_sag) asked_q[r] <= 1'b1;
      end

      vgv_ref_start u_start (
          .clk     (clk),
          .rst_n   (rst_n),
          .enter   (entry),
          .allow   (start_allow),
          .measured(start_level),
          .vin     (meas.vin),
          .start_q (start_q[r]),
          .duty_q  (start_duty_q[r])
      );

      // INTEGRATOR HOLD AFTER SOFT START
      // The hold starts with the regulate preload and ends early on a new target, a load-line
      // move or an error that has settled, because the PD terms alone leave a large error after
      // a step. After a soft start that ended at a paused falling update the output is far above
      // the DAC code, and the hold lasts until the output first comes down to it, because an
      // integrator released on the way down winds below the duty of the target.
      assign droop_move = move_t'(droop_q[r]) - move_t'(droop_entry_q[r]);
      assign droop_moved = (droop_move > move_t'(HOLD_DROOP)) ||
          (droop_move < -move_t'(HOLD_DROOP));
      assign in_band = ($signed(sample.err[r]) <= err_t'(HOLD_BAND)) &&
          ($signed(sample.err[r]) >= -err_t'(HOLD_BAND));
      assign band_done = sample.valid[r] && in_band && (band_q[r] == band_t'(HOLD_SAMPLES - 1));
      assign above = entry_regulate ? !reach : above_q[r];
      assign came_down = above_q[r] && sample.valid[r] && ($signed(sample.err[r]) >= 0);

      always_ff @(posedge clk) begin
        if (!rst_n) late_write_q[r] <= 1'b0;
        else if (entry_regulate) late_write_q[r] <= write;
        else if (late_q[r]) late_write_q[r] <= late_write_q[r] || write;
      end

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          hold_q[r]        <= '0;
          band_q[r]        <= '0;
          droop_entry_q[r] <= '0;
          above_q[r]       <= 1'b0;
        end else begin
          if (hold_start) begin
            band_q[r]        <= '0;
            droop_entry_q[r] <= droop_q[r];
          end else if (sample.valid[r]) begin
            if (!in_band) band_q[r] <= '0;
            else if (band_q[r] != band_t'(HOLD_SAMPLES - 1)) band_q[r] <= band_q[r] + 1'b1;
          end

          above_q[r] <= above;

          if (state_next != RAIL_REGULATE) hold_q[r] <= '0;
          else if (hold_start && (write || (entry_late && late_write_q[r]))) hold_q[r] <= '0;
          else if (hold_start) hold_q[r] <= hold_t'(above ? HOLD_ABOVE_CYCLES : HOLD_CYCLES);
          else if (write || droop_moved || band_done || came_down) hold_q[r] <= '0;
          else if (hold_q[r] != '0) hold_q[r] <= hold_q[r] - 1'b1;
        end
      end

      // LOAD LINE AND DAC
      assign filt_decay = filt_q[r] >>> cfg.refc[r].ll_filter;
      assign filt_input = (filt_t'($signed(meas.rail_cur[r])) <<< 16) >>> cfg.refc[r].ll_filter;
      assign droop_product = $signed(filt_q[r][FILT_W-1:16]) * $signed({1'b0, cfg.refc[r].r_ll});
      assign ll_on = state_q[r] inside {RAIL_REGULATE, RAIL_STOP};
      assign dac_diff = (DROOP_W + 2)'({1'b0, vref_q[r][REF_W-1:REF_FRAC_W]}) -
          (ll_on ? (DROOP_W + 2)'(droop_q[r]) : '0);

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          filt_q[r]  <= '0;
          droop_q[r] <= '0;
          dac_q[r]   <= '0;
        end else begin
          if (meas.rail_valid[r]) begin
            filt_q[r] <= filt_q[r] - filt_decay + filt_input;
          end
          droop_q[r] <= DROOP_W'(droop_product >>> 10);
          if (dac_diff < 0) dac_q[r] <= '0;
          else if (dac_diff > (DROOP_W + 2)'(2 ** DAC_W - 1)) dac_q[r] <= '1;
          else dac_q[r] <= dac_diff[DAC_W-1:0];
        end
      end

    end else begin : g_off
      always_ff @(posedge clk) begin
        state_q[r]    <= RAIL_OFF;
        vref_q[r]     <= '0;
        target_q[r]   <= '0;
        fast_q[r]     <= 1'b0;
        busy_q[r]     <= 1'b0;
        settled_q[r]  <= 1'b0;
        run_q[r]      <= 1'b0;
        ss_done_q[r]  <= 1'b0;
        step_ss_q[r]  <= '0;
        step_reg_q[r] <= '0;
        taper_q[r]    <= '0;
        meas_q[r]     <= '0;
        filt_q[r]     <= '0;
        droop_q[r]    <= '0;
        dac_q[r]      <= '0;
        start_q[r]      <= 1'b0;
        start_duty_q[r] <= '0;
        asked_q[r]      <= 1'b0;
        hold_q[r]       <= '0;
        band_q[r]       <= '0;
        droop_entry_q[r] <= '0;
        above_q[r]       <= 1'b0;
        light_q[r]       <= 1'b0;
        light_last_q[r]  <= 1'b0;
        event_q[r]       <= 1'b0;
        event_asked_q[r] <= 1'b0;
        late_q[r]        <= 1'b0;
        late_write_q[r]  <= 1'b0;
        fall_hold_q[r]   <= 1'b0;
      end
    end

    // OUTPUTS
    // Run and ss_done leave from their own flops, because the compensator gates
    // its lane operands with run in the same cycle.
    assign rail.state[r]     = state_q[r];
    assign rail.run[r]       = run_q[r];
    assign rail.ss_done[r]   = ss_done_q[r];
    assign rail.ramp_busy[r] = busy_q[r];
    assign rail.settled[r]   = settled_q[r];
    assign rail.dac[r]       = dac_q[r];
    assign rail.vref[r]      = vref_q[r][REF_W-1:REF_FRAC_W];
    assign rail.start[r]     = start_q[r];
    assign rail.start_duty[r]    = start_duty_q[r];
    assign rail.hold[r]          = (hold_q[r] != '0);
    assign rail.event_preload[r] = event_asked_q[r];
    assign rail.fall_hold[r]     = fall_hold_q[r];
  end

endmodule
