module tb_ref_smoke
  import vgv_pkg::*;
  import vgv_model_pkg::*;
#(
    parameter bit RAIL1_EN = 1'b1,
    parameter bit ATR_EN = 1'b1,
    parameter bit LIGHT_LOAD_EN = 1'b1,
    parameter bit I2C_EN = 1'b1
);

  localparam longint WATCHDOG = 600_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;

  always #5 clk = ~clk;

  vgv_sample_if sample ();
  vgv_meas_if meas ();
  vgv_vid_if vid ();
  vgv_safe_if safe ();
  vgv_cfg_if cfg ();
  vgv_rail_if rail ();
  vgv_table_if tbl ();
  vgv_atr_if atr ();

  vgv_ref #(
      .RAIL1_EN(RAIL1_EN)
  ) u_ref (
      .clk   (clk),
      .rst_n (rst_n),
      .sample(sample.sink),
      .meas  (meas.sink),
      .vid   (vid.ref_in),
      .safe  (safe.sink),
      .cfg   (cfg.unit),
      .tbl   (tbl.mon),
      .atr   (atr.sink),
      .rail  (rail.ref_out)
  );

  function automatic void fail(input string msg);
    if (errors < 20) $display("ERROR cycle %0d: %s", cycle, msg);
    errors++;
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) begin
      $display("ERROR watchdog");
      $display("TEST FAILED");
      $fatal(1);
    end
  end

  // ---------------------------------------------------------------------
  // PLANT: output follows the DAC while the rail runs, holds while off
  // ---------------------------------------------------------------------
  real vout[NUM_RAILS];
  bit err_override[NUM_RAILS];
  int err_forced[NUM_RAILS];
  bit no_sink[NUM_RAILS];  // soft start cannot pull the output down, as in diode emulation
  int frame = 0;

  always @(negedge clk) begin
    sample.valid = '0;
    frame = (frame + 1) % 8;
    for (int r = 0; r < NUM_RAILS; r++) begin
      int e;
      real move;
      move = (real'(rail.dac[r]) * 0.5 - vout[r]) * 0.004;
      if (no_sink[r] && rail.state[r] == RAIL_SOFTSTART && move < 0.0) move = 0.0;
      if (rail.run[r]) vout[r] += move;
      e = int'(real'(rail.dac[r]) * 0.5 - vout[r]);
      if (e > 255) e = 255;
      if (e < -256) e = -256;
      if (err_override[r]) e = err_forced[r];
      if (frame == 0) begin
        sample.valid[r] = 1'b1;
        sample.err[r]   = err_t'(e);
      end
    end
  end

  // ---------------------------------------------------------------------
  // LOAD CURRENT, rail 0
  // ---------------------------------------------------------------------
  int load_current = 0;  // 0.125 A, driven on rail 0 every 16 cycles

  always @(negedge clk) begin
    meas.rail_valid  = '0;
    meas.rail_cur[0] = cur_sum_t'(load_current);
    if (cycle % 16 == 3) meas.rail_valid[0] = 1'b1;
  end

  // ---------------------------------------------------------------------
  // REFERENCE MODEL
  // ---------------------------------------------------------------------
  // The ramp, the measured output, the load-line filter, the droop and the
  // DAC code of both rails follow vgv_model_pkg. The rail state is taken from
  // the port, and its transitions are checked against the model's ramp below.
  ref_t               model_vref         [NUM_RAILS];
  dac_t               model_target       [NUM_RAILS];
  logic               model_fast         [NUM_RAILS];
  dac_t               model_measured     [NUM_RAILS];
  logic signed [31:0] model_filter       [NUM_RAILS];
  wide_t              model_droop        [NUM_RAILS];
  dac_t               model_dac          [NUM_RAILS];
  ref_cfg_t           model_cfg          [NUM_RAILS];  // configuration of the previous cycle
  logic               model_reached      [NUM_RAILS];  // last update landed on the goal
  logic               model_paused       [NUM_RAILS];  // soft start ended at a paused update
  rail_state_e        last_state         [NUM_RAILS];
  logic               write_vid          [NUM_RAILS];
  logic               write_reg          [NUM_RAILS];
  dac_t               write_vid_target   [NUM_RAILS];
  logic               write_vid_fast     [NUM_RAILS];
  dac_t               write_reg_target   [NUM_RAILS];
  dac_t               write_boot         [NUM_RAILS];
  int unsigned        model_divider = 0;
  bit                 model_checking = 0;
  int                 ref_checks = 0;
  int                 dac_checks = 0;
  int                 droop_checks = 0;
  int                 pause_checks = 0;
  int                 softstart_pauses = 0;  // paused updates that end a soft start

  // Start preload: a request 18 cycles after a soft-start entry that finds the
  // measured output more than 16 codes below the boot target, with the duty
  // from that output, after the first cycle of a soft start without such a
  // request in which the output is that low, and after every entry into
  // regulate from soft start, with the duty from the target after the load
  // line. Operands are those of the cycle before. While the applied table
  // has light load set, the regulate request waits for the first cycle in
  // regulate with the flag clear, takes the DAC code of that cycle, and the
  // hold starts with it unless a target was written since the regulate entry.
  // The first cycle of active with the flag set and the event flag clear, in
  // regulate, requests the duty of the DAC code of its cycle and sets the
  // event-request flag until the applied flag clears, and it leaves the hold
  // alone. A later exit from light load in regulate requests the duty of the
  // DAC code in the same way, and starts no hold, when the engine was active in
  // a cycle with the flag set since the flag last rose and the event-request
  // flag is clear. Other exits request nothing. Any later decision within 18
  // cycles cancels a request still in division.
  dac_t               model_measured_before[NUM_RAILS];  // register of the previous cycle
  dac_t               target_before      [NUM_RAILS];
  dac_t               boot_before        [NUM_RAILS];
  wide_t              droop_before       [NUM_RAILS];
  dac_t               dac_before         [NUM_RAILS];
  bit                 late_written       [NUM_RAILS];  // a write in the wait for the late request
  bit                 asked              [NUM_RAILS];  // soft start has made its request
  int                 starts_sag = 0;
  int                 starts_droop = 0;  // regulate preloads below the target
  bit                 light_applied      [NUM_RAILS];  // flag of the last table acknowledged
  bit                 light_before       [NUM_RAILS];  // the same, one cycle earlier
  bit                 light_older        [NUM_RAILS];  // and two cycles earlier
  bit                 event_applied      [NUM_RAILS];  // engine active since the flag rose
  bit                 event_before       [NUM_RAILS];  // the same, one cycle earlier
  bit                 regulate_late      [NUM_RAILS];
  int                 starts_late = 0;  // regulate preloads made after light load cleared
  int                 starts_withheld = 0;  // regulate entries with light load applied
  int                 starts_late_written = 0;  // late preloads after a write in the wait
  int                 starts_late_ramping = 0;  // late preloads below or above the target
  int                 starts_exit = 0;  // exits in regulate after an event in light load
  int                 starts_fall = 0;  // exits in regulate under fall_hold
  int                 exits_preloaded = 0;  // exits after an event request, no request
  int                 exits_quiet = 0;  // exits in regulate without an event, no request

  // Event requests in light load
  typedef enum int {
    REQUEST_NONE,
    REQUEST_SOFTSTART,
    REQUEST_REGULATE,
    REQUEST_LATE,
    REQUEST_EXIT,
    REQUEST_EVENT
  } request_e;
  request_e           start_kind         [NUM_RAILS];  // decision of the request in division
  bit                 active_before      [NUM_RAILS];  // active of the cycle before
  bit                 preload_flag       [NUM_RAILS];  // event request since the flag rose
  dac_t               dac_older          [NUM_RAILS];  // DAC code two cycles before
  logic [11:0]        vin_older = '0;
  int                 starts_event = 0;  // event requests decided
  int                 events_moving = 0;  // DAC code or Vin differs a cycle before or after
  int                 events_left = 0;  // event starts with the rail leaving regulate, no request
  int                 events_cancelled = 0;  // event requests cancelled by a later decision
  int                 exits_cancelled = 0;  // exit and late requests cancelled by an event request
  int                 events_made = 0;  // event requests that reached their strobe

  // Paused falling ramp in regulate
  bit                 model_fall         [NUM_RAILS];
  bit                 fall_paused        [NUM_RAILS];  // paused update in regulate, cycle before
  int                 fall_checks = 0;  // cycles with the flag expected high

  // Integrator hold after soft start, stepped a cycle late from the operands of the cycle before
  hold_state_t        model_hold         [NUM_RAILS];
  logic               valid_before       [NUM_RAILS];
  err_t               err_before         [NUM_RAILS];
  logic               busy_before        [NUM_RAILS];
  logic               fall_before        [NUM_RAILS];
  int                 hold_checks = 0;
  int                 hold_ends          [hold_end_e];
  logic [11:0]        vin_before = '0;
  longint             start_at           [NUM_RAILS];
  duty_t              start_expected     [NUM_RAILS];
  duty_t              start_shown        [NUM_RAILS];  // duty of the last request
  bit                 start_made         [NUM_RAILS];  // a request since reset
  int                 start_checks = 0;
  int                 starts_full = 0;
  int                 starts_zero = 0;
  int                 starts_exact = 0;
  int                 starts_replaced = 0;

  always @(posedge clk) begin
    logic tick;
    tick = (model_divider == SAMPLE_DIV - 1);

    for (int r = 0; r < NUM_RAILS; r++) begin
      ramp_in_t in;
      ref_t next;
      ref_t goal;
      bit late_entry;
      bit band_settled;
      bit event_now;

      if (!rst_n) begin
        model_vref[r] = '0;
        model_target[r] = '0;
        model_fast[r] = 1'b0;
        model_measured[r] = '0;
        model_filter[r] = '0;
        model_droop[r] = 0;
        model_dac[r] = '0;
        model_reached[r] = 1'b0;
        model_paused[r] = 1'b0;
        last_state[r] = RAIL_OFF;
        write_vid[r] = 1'b0;
        write_reg[r] = 1'b0;
        model_cfg[r] = cfg.refc[r];
        model_measured_before[r] = '0;
        target_before[r] = '0;
        boot_before[r] = '0;
        start_at[r] = -1;
        start_made[r] = 1'b0;
        droop_before[r] = 0;
        dac_before[r] = '0;
        late_written[r] = 1'b0;
        asked[r] = 1'b0;
        model_hold[r] = '{left: 0, band: 0, droop: 0, above: 0, ended: HOLD_RUNS};
        valid_before[r] = 1'b0;
        model_fall[r] = 1'b0;
        fall_paused[r] = 1'b0;
        err_before[r] = '0;
        busy_before[r] = 1'b0;
        fall_before[r] = 1'b0;
        light_applied[r] = 1'b0;
        light_before[r] = 1'b0;
        light_older[r] = 1'b0;
        event_applied[r] = 1'b0;
        event_before[r] = 1'b0;
        regulate_late[r] = 1'b0;
        start_kind[r] = REQUEST_NONE;
        active_before[r] = 1'b0;
        preload_flag[r] = 1'b0;
        dac_older[r] = '0;
        continue;
      end

      // Cancellation of a request in division, counted by kind. A decision in the cycle of the
      // strobe still cancels it.
      event_now = event_decided(r);
      if (start_at[r] >= cycle && start_decided(r)) begin
        if (start_kind[r] == REQUEST_EVENT) events_cancelled++;
        if (start_kind[r] inside {REQUEST_EXIT, REQUEST_LATE} && event_now) exits_cancelled++;
      end
      if (last_state[r] == RAIL_REGULATE && rail.state[r] != RAIL_REGULATE && light_before[r] &&
          !event_before[r] && active_before[r])
        events_left++;

      // Start request of the latest entry, and the duty it carries
      if (rail.state[r] == RAIL_SOFTSTART && last_state[r] != RAIL_SOFTSTART) begin
        if (start_at[r] > cycle) starts_replaced++;
        asked[r] = start_wanted(model_measured_before[r], boot_before[r]);
        start_at[r] = asked[r] ? cycle + START_DELAY : -1;
        start_expected[r] = start_duty(model_measured_before[r], vin_before);
        start_kind[r] = asked[r] ? REQUEST_SOFTSTART : REQUEST_NONE;
      end else if (rail.state[r] == RAIL_SOFTSTART && last_state[r] == RAIL_SOFTSTART &&
                   !asked[r] && start_wanted(model_measured_before[r], boot_before[r])) begin
        asked[r] = 1'b1;
        start_at[r] = cycle + START_DELAY;
        start_expected[r] = start_duty(model_measured_before[r], vin_before);
        start_kind[r] = REQUEST_SOFTSTART;
        starts_sag++;
      end else if (rail.state[r] == RAIL_REGULATE && last_state[r] == RAIL_SOFTSTART &&
                   light_before[r]) begin
        if (start_at[r] > cycle) starts_replaced++;
        start_at[r] = -1;
        start_kind[r] = REQUEST_NONE;
        starts_withheld++;
      end else if (rail.state[r] == RAIL_REGULATE && last_state[r] == RAIL_SOFTSTART) begin
        if (start_at[r] > cycle) starts_replaced++;
        start_at[r] = cycle + START_DELAY;
        start_expected[r] = start_duty(regulate_level(target_before[r], droop_before[r]),
                                       vin_before);
        start_kind[r] = REQUEST_REGULATE;
        if (droop_before[r] > 0) starts_droop++;
      end else if (event_now) begin
        start_at[r] = cycle + START_DELAY;
        start_expected[r] = start_duty(dac_before[r], vin_before);
        start_kind[r] = REQUEST_EVENT;
        starts_event++;
        if (dac_before[r] != dac_older[r] || dac_before[r] != model_dac[r] ||
            vin_before != vin_older || vin_before != meas.vin)
          events_moving++;
      end else if (rail.state[r] == RAIL_REGULATE && last_state[r] == RAIL_REGULATE &&
                   light_older[r] && !light_before[r] && !regulate_late[r] && !fall_before[r] &&
                   !(event_before[r] && !preload_flag[r])) begin
        if (event_before[r]) exits_preloaded++;
        else exits_quiet++;
      end else if (rail.state[r] == RAIL_REGULATE && last_state[r] == RAIL_REGULATE &&
                   light_older[r] && !light_before[r]) begin
        if (start_at[r] > cycle) starts_replaced++;
        start_at[r] = cycle + START_DELAY;
        start_expected[r] = start_duty(dac_before[r], vin_before);
        start_kind[r] = regulate_late[r] ? REQUEST_LATE : REQUEST_EXIT;
        if (fall_before[r]) starts_fall++;
        if (!regulate_late[r]) begin
          starts_exit++;
        end else begin
          starts_late++;
          if (late_written[r] || write_vid[r] || write_reg[r]) starts_late_written++;
          if (dac_before[r] != regulate_level(target_before[r], droop_before[r]))
            starts_late_ramping++;
        end
      end

      preload_flag[r] = event_preload_next(preload_flag[r], light_before[r], event_now);
      if (model_checking && (r == 0 || RAIL1_EN) && rail.event_preload[r] != preload_flag[r])
        fail($sformatf("rail %0d event_preload %0b, model %0b", r, rail.event_preload[r],
                       preload_flag[r]));
      if (r == 1 && !RAIL1_EN && rail.event_preload[1]) fail("absent rail 1 shows event_preload");

      // Integrator hold
      band_settled = valid_before[r] && int'(err_before[r]) >= -HOLD_BAND &&
          int'(err_before[r]) <= HOLD_BAND && model_hold[r].band == HOLD_SAMPLES - 1;
      late_entry = rail.state[r] == RAIL_REGULATE && last_state[r] == RAIL_REGULATE &&
          regulate_late[r] && !light_before[r];
      model_hold[r] = hold_step(model_hold[r],
                                rail.state[r] == RAIL_REGULATE && !light_before[r] &&
                                (last_state[r] == RAIL_SOFTSTART || late_entry), model_paused[r],
                                rail.state[r] == RAIL_REGULATE,
                                write_vid[r] || write_reg[r] || (late_entry && late_written[r]),
                                droop_before[r], valid_before[r], err_before[r]);
      if (rail.state[r] == RAIL_REGULATE && last_state[r] == RAIL_SOFTSTART)
        late_written[r] = write_vid[r] || write_reg[r];
      else if (regulate_late[r]) late_written[r] = late_written[r] || write_vid[r] || write_reg[r];
      if (rail.state[r] != RAIL_REGULATE || (last_state[r] == RAIL_REGULATE && !light_before[r]))
        regulate_late[r] = 1'b0;
      else if (last_state[r] == RAIL_SOFTSTART) regulate_late[r] = light_before[r];
      if (model_hold[r].ended != HOLD_RUNS) begin
        if (!hold_ends.exists(model_hold[r].ended)) hold_ends[model_hold[r].ended] = 0;
        hold_ends[model_hold[r].ended]++;
      end
      if (model_checking && (r == 0 || RAIL1_EN)) begin
        if (rail.hold[r] != (model_hold[r].left > 0))
          fail($sformatf("rail %0d hold %0b, model %0d cycles", r, rail.hold[r],
                         model_hold[r].left));
        hold_checks++;
      end
      if (r == 1 && !RAIL1_EN && rail.hold[1]) fail("absent rail 1 shows a hold");

      model_fall[r] = fall_hold_next(model_fall[r], fall_paused[r] && last_state[r] == RAIL_REGULATE,
                                     rail.state[r], busy_before[r], band_settled);
      if (model_checking && (r == 0 || RAIL1_EN)) begin
        if (rail.fall_hold[r] != model_fall[r])
          fail($sformatf("rail %0d fall_hold %0b, model %0b", r, rail.fall_hold[r], model_fall[r]));
        if (model_fall[r]) fall_checks++;
      end
      if (r == 1 && !RAIL1_EN && rail.fall_hold[1]) fail("absent rail 1 shows fall_hold");
      if (model_checking && (r == 0 || RAIL1_EN)) begin
        if (rail.start[r] != (cycle == start_at[r]))
          fail($sformatf("rail %0d start %0b, model %0b", r, rail.start[r], cycle == start_at[r]));
        if (cycle == start_at[r]) begin
          if (start_kind[r] == REQUEST_EVENT) events_made++;
          start_made[r] = 1'b1;
          start_shown[r] = start_expected[r];
          start_checks++;
          if (start_expected[r] == '1) starts_full++;
          else if (start_expected[r] == '0) starts_zero++;
          else starts_exact++;
        end
        if (start_made[r] && rail.start_duty[r] != start_shown[r])
          fail($sformatf("rail %0d start duty %0d, model %0d", r, rail.start_duty[r], start_shown[r]
               ));
      end
      if (r == 1 && !RAIL1_EN && (rail.start[1] || rail.start_duty[1] != '0))
        fail("absent rail 1 shows a start request");

      // Target register: soft-start entry first, then fast-VID, then registers
      if (rail.state[r] == RAIL_SOFTSTART && last_state[r] != RAIL_SOFTSTART) begin
        model_target[r] = write_boot[r];
        model_fast[r]   = 1'b0;
      end else if (write_vid[r]) begin
        model_target[r] = write_vid_target[r];
        model_fast[r]   = write_vid_fast[r];
      end else if (write_reg[r]) begin
        model_target[r] = write_reg_target[r];
        model_fast[r]   = 1'b0;
      end

      // Compare the registers of this cycle
      if (model_checking && (r == 0 || RAIL1_EN)) begin
        if (u_ref.vref_q[r] != model_vref[r])
          fail($sformatf("rail %0d reference %0h, model %0h", r, u_ref.vref_q[r], model_vref[r]));
        if (rail.dac[r] != model_dac[r])
          fail($sformatf("rail %0d DAC %0d, model %0d", r, rail.dac[r], model_dac[r]));
        ref_checks++;
        dac_checks++;
        if (model_droop[r] != 0 && rail.state[r] == RAIL_REGULATE) droop_checks++;
        if (rail.state[r] == RAIL_REGULATE && last_state[r] == RAIL_SOFTSTART && !model_reached[r])
          fail($sformatf("rail %0d left soft start before the reference reached the target or paused", r));
        if (rail.state[r] == RAIL_OFF && last_state[r] == RAIL_STOP && !model_reached[r])
          fail($sformatf("rail %0d left stop before the reference reached 0 or paused", r));
        if (last_state[r] == RAIL_SOFTSTART && rail.state[r] == RAIL_SOFTSTART && model_reached[r])
          fail($sformatf("rail %0d stayed in soft start at the target or a paused update", r));
      end

      // Next values
      in.state = rail.state[r];
      in.target = model_target[r];
      in.fast = model_fast[r];
      in.measured = model_measured[r];
      in.err = sample.err[r];
      in.stale = sample.stale[r];
      next = model_vref[r];
      model_reached[r] = 1'b0;
      fall_paused[r] = tick && in.state == RAIL_REGULATE &&
          ramp_paused(model_vref[r], ramp_move(model_vref[r], in, model_cfg[r]), in);
      if (tick) begin
        next = ramp_update(model_vref[r], in, model_cfg[r]);
        goal = (in.state == RAIL_STOP) ? '0 : {model_target[r], REF_FRAC_W'(0)};
        // A paused falling update ends a stop and a soft start as landing on the goal does.
        model_reached[r] = (next == goal) ||
            (in.state == RAIL_STOP && next == model_vref[r] && model_vref[r] != '0) ||
            (in.state == RAIL_SOFTSTART && next == model_vref[r] && goal < model_vref[r]);
        if (in.state inside {RAIL_SOFTSTART, RAIL_REGULATE} && next == model_vref[r] &&
            goal < model_vref[r])
          pause_checks++;
        if (in.state == RAIL_SOFTSTART && next == model_vref[r] && goal < model_vref[r])
          softstart_pauses++;
        if (in.state == RAIL_SOFTSTART)
          model_paused[r] = next == model_vref[r] && goal < model_vref[r] && next != goal;
      end
      dac_older[r]   = dac_before[r];
      dac_before[r]  = model_dac[r];
      model_dac[r]   = dac_from_ref(model_vref[r], model_droop[r], in.state);
      droop_before[r] = model_droop[r];
      model_droop[r] = droop_code(cfg.refc[r].r_ll, model_filter[r]);
      if (meas.rail_valid[r])
        model_filter[r] = ll_filter_step(model_filter[r], cfg.refc[r].ll_filter, meas.rail_cur[r]);
      model_measured_before[r] = model_measured[r];
      model_measured[r] = vout_code(rail.dac[r], sample.err[r]);
      target_before[r] = model_target[r];
      boot_before[r] = cfg.refc[r].boot_target;
      model_vref[r] = next;
      model_cfg[r] = cfg.refc[r];

      // Writes of this cycle take effect at the next edge
      last_state[r] = rail.state[r];
      write_vid[r] = vid.valid[r];
      write_vid_target[r] = vid.target[r];
      write_vid_fast[r] = vid.fast[r];
      write_reg[r] = cfg.target_valid[r];
      write_reg_target[r] = cfg.target[r];
      write_boot[r] = cfg.refc[r].boot_target;
      valid_before[r] = sample.valid[r];
      err_before[r] = sample.err[r];
      busy_before[r] = rail.ramp_busy[r];
      fall_before[r] = rail.fall_hold[r];
      event_before[r] = event_applied[r];
      active_before[r] = atr.active[r];
      event_applied[r] = light_applied[r] && (event_applied[r] || atr.active[r]);
      light_older[r] = light_before[r];
      light_before[r] = light_applied[r];
      if (tbl.ack[r]) light_applied[r] = tbl.light[r];
    end

    model_divider = rst_n ? (model_divider + 1) % SAMPLE_DIV : 0;
    vin_older  = vin_before;
    vin_before = meas.vin;
  end

  // Vin result as the front end presents it, held between results
  task automatic set_vin(input int code);
    meas.vin = 12'(code);
    meas.vin_valid = 1'b1;
    step(1);
    meas.vin_valid = 1'b0;
  endtask

  // ---------------------------------------------------------------------
  // SCENARIO HELPERS (inputs change just after a rising edge)
  // ---------------------------------------------------------------------
  task automatic step(input int cycles);
    repeat (cycles) begin
      @(posedge clk);
      #1;
    end
  endtask

  // Cycles until a condition on rail r, or a failure after the limit
  task automatic wait_state(input int r, input rail_state_e state, input int limit);
    int waited = 0;
    while (rail.state[r] != state) begin
      step(1);
      waited++;
      if (waited > limit) begin
        fail($sformatf("rail %0d did not reach state %s", r, state.name()));
        return;
      end
    end
  endtask

  // Write a target and count reference moves until the settled strobe
  task automatic ramp_to(input int r, input int target, input bit use_vid, input bit fast,
                         input int slew_code, input int taper = 0);
    longint distance;
    longint expected_moves;
    int moves = 0;
    int waited = 0;
    ref_t last;
    ref_t walk;
    ref_t goal;
    distance = longint'(target) * 65536 - longint'(u_ref.vref_q[r]);
    if (distance < 0) distance = -distance;
    expected_moves = (distance + longint'(slew_code) * SLEW_UNIT - 1) /
        (longint'(slew_code) * SLEW_UNIT);
    if (taper != 0) begin
      walk = u_ref.vref_q[r];
      goal = {dac_t'(target), REF_FRAC_W'(0)};
      expected_moves = 0;
      while (walk != goal) begin
        walk = ramp_toward(walk, goal, taper_step(walk, goal, longint'(slew_code) * SLEW_UNIT,
                                                  4'(taper)));
        expected_moves++;
      end
    end
    if (use_vid) begin
      vid.valid[r]  = 1'b1;
      vid.target[r] = dac_t'(target);
      vid.fast[r]   = fast;
    end else begin
      cfg.target_valid[r] = 1'b1;
      cfg.target[r] = dac_t'(target);
    end
    last = u_ref.vref_q[r];
    step(1);
    vid.valid[r] = 1'b0;
    cfg.target_valid[r] = 1'b0;
    if (!rail.ramp_busy[r]) fail($sformatf("rail %0d ramp_busy low after a write", r));
    while (!rail.settled[r]) begin
      if (u_ref.vref_q[r] != last) moves++;
      last = u_ref.vref_q[r];
      step(1);
      waited++;
      if (waited > 200_000) begin
        fail($sformatf("rail %0d ramp to %0d never settled", r, target));
        return;
      end
    end
    if (u_ref.vref_q[r] != last) moves++;
    if (moves != expected_moves)
      fail($sformatf(
           "rail %0d ramp to %0d took %0d updates, expected %0d", r, target, moves, expected_moves
           ));
    if (int'(rail.vref[r]) != target)
      fail($sformatf("rail %0d settled at %0d, expected %0d", r, rail.vref[r], target));
  endtask

  // ---------------------------------------------------------------------
  // SCENARIO
  // ---------------------------------------------------------------------
  initial begin
    cfg.refc = '{default: REF_CFG_RESET};
    cfg.rail_enable = '0;
    cfg.target_valid = '0;
    cfg.target = '0;
    cfg.fault_clear = '0;
    vid.valid = '0;
    vid.target = '0;
    vid.fast = '0;
    safe.shutdown = '0;
    safe.pgood = '0;
    tbl.req = '0;
    tbl.ack = '0;
    tbl.light = '0;
    tbl.ready = '0;
    atr.force_on = '0;
    atr.blank = '0;
    atr.blank_low = '0;
    atr.active = '0;
    atr.full_phases = '0;
    atr.settle = '0;
    safe.safe = '0;
    safe.safe_low = '0;
    sample.stale = '0;
    sample.sense_fault = '0;
    sample.err = '0;
    meas.phase_valid = '0;
    meas.phase_cur = '0;
    meas.vin_valid = 1'b0;
    meas.vin = '0;
    meas.temp_valid = 1'b0;
    meas.temp = '0;
    vout[0] = 300.0;  // pre-biased output
    vout[1] = 0.0;
    err_override = '{default: 0};
    err_forced = '{default: 0};
    no_sink = '{default: 0};

    step(4);
    if (rail.dac[0] != 0 || rail.run[0]) fail("DAC or run not cleared in reset");
    rst_n = 1'b1;
    model_checking = 1;
    set_vin(1200);

    // PRE-BIAS TRACKING
    step(3000);
    if (rail.state[0] != RAIL_OFF || rail.run[0]) fail("rail 0 not off");
    if (rail.dac[0] < 596 || rail.dac[0] > 604)
      fail($sformatf("tracked DAC %0d, expected near 600 for 300 mV", rail.dac[0]));

    // SOFT START FROM THE MEASURED OUTPUT
    begin
      longint start;
      longint step_size;
      longint expected_updates;
      longint begin_cycle;
      ref_t walk;
      ref_t goal;
      start = longint'(u_ref.vref_q[0]);
      step_size = 5 * longint'(SLEW_UNIT);
      goal = {REF_CFG_RESET.boot_target, REF_FRAC_W'(0)};
      walk = ref_t'(start);
      expected_updates = 0;
      while (walk != goal) begin
        walk = ramp_toward(walk, goal, taper_step(walk, goal, step_size, REF_CFG_RESET.ss_taper));
        expected_updates++;
      end
      cfg.rail_enable[0] = 1'b1;
      step(1);
      if (rail.state[0] != RAIL_SOFTSTART || !rail.run[0]) fail("soft start did not begin");
      begin_cycle = cycle;
      wait_state(0, RAIL_REGULATE, 400_000);
      if (cycle - begin_cycle > expected_updates * 8 + 8 ||
          cycle - begin_cycle < expected_updates * 8 - 8)
        fail($sformatf(
             "soft start took %0d cycles, expected %0d updates",
             cycle - begin_cycle,
             expected_updates
             ));
      if (!rail.ss_done[0] || rail.vref[0] != REF_CFG_RESET.boot_target)
        fail("soft start did not end at the boot target");
    end

    // RAMPS: register, fast-VID slow and fast
    ramp_to(0, 1800, 0, 0, REF_CFG_RESET.slew);
    ramp_to(0, 1700, 1, 1, SLEW_MAX);
    ramp_to(0, 1750, 1, 0, REF_CFG_RESET.slew);
    if ($test$plusargs("vid_taper")) taper_cases();

    // SAME-CYCLE WRITES: fast-VID wins
    cfg.target_valid[0] = 1'b1;
    cfg.target[0] = 12'd1500;
    vid.valid[0] = 1'b1;
    vid.target[0] = 12'd1760;
    vid.fast[0] = 1'b0;
    step(1);
    cfg.target_valid[0] = 1'b0;
    vid.valid[0] = 1'b0;
    step(30 * 8);
    if (rail.vref[0] != 12'd1760) fail($sformatf("same-cycle writes gave %0d", rail.vref[0]));

    // VID REVERSAL MID-RAMP WITH THE LOAD LINE
    cfg.refc[0].r_ll = 10'd200;
    cfg.refc[0].ll_filter = 4'd2;
    load_current = 2400;
    step(400);
    vid.valid[0]  = 1'b1;
    vid.target[0] = 12'd2200;
    step(1);
    vid.valid[0] = 1'b0;
    step(8 * 60);
    load_current = -800;
    step(300);
    load_current = 1200;
    ramp_to(0, 1650, 0, 0, REF_CFG_RESET.slew);
    load_current = 0;
    cfg.refc[0].r_ll = 10'd0;
    step(200);

    // SHAPED REGULATE RAMPS
    // Fast and register ramps with the regulate taper, then a write that reverses a shaped
    // ramp inside its taper
    cfg.refc[0].vid_taper = 4'd6;
    step(1);
    ramp_to(0, 2000, 1, 1, SLEW_MAX, 6);
    ramp_to(0, 1700, 0, 0, REF_CFG_RESET.slew, 6);
    vid.valid[0]  = 1'b1;
    vid.target[0] = 12'd1900;
    vid.fast[0]   = 1'b1;
    step(1);
    vid.valid[0] = 1'b0;
    vid.fast[0]  = 1'b0;
    step(8 * 120);
    ramp_to(0, 1800, 1, 1, SLEW_MAX, 6);
    cfg.refc[0].vid_taper = 4'd0;
    step(1);

    // FALLING RAMP PAUSES BELOW -128 mV
    err_forced[0]   = -200;
    err_override[0] = 1;
    step(16);
    cfg.target_valid[0] = 1'b1;
    cfg.target[0] = 12'd1500;
    step(1);
    cfg.target_valid[0] = 1'b0;
    begin
      ref_t held;
      held = u_ref.vref_q[0];
      step(8 * 20);
      if (u_ref.vref_q[0] != held) fail("falling ramp moved while the error was below -128 mV");
      if (!rail.fall_hold[0]) fail("fall_hold low while a falling ramp is paused in regulate");
      err_forced[0] = -128;
      step(8 * 4);
      if (u_ref.vref_q[0] >= held) fail("falling ramp did not resume at -128 mV");
      if (!rail.fall_hold[0]) fail("fall_hold fell when the paused ramp resumed");
    end
    err_override[0] = 0;
    while (!rail.settled[0] && rail.ramp_busy[0]) begin
      if (!rail.fall_hold[0]) fail("fall_hold fell before the ramp ended");
      step(1);
    end
    if (!rail.settled[0]) fail("ramp ended without settled");
    // The flag stays after the ramp until a sample finds the error inside the hold band.
    err_forced[0]   = -20;
    err_override[0] = 1;
    step(3 * SAMPLE_DIV);
    if (!rail.fall_hold[0]) fail("fall_hold fell after the ramp with the error outside the band");
    err_forced[0] = -3;
    step(8 * SAMPLE_DIV);
    if (!rail.fall_hold[0]) fail("fall_hold fell before the error settled in the hold band");
    step((HOLD_SAMPLES - 6) * SAMPLE_DIV);
    if (rail.fall_hold[0]) fail("fall_hold still set after the error settled in the hold band");
    err_override[0] = 0;

    // An exit from light load under the flag asks for the DAC code
    begin
      int offset;
      int seen;
      apply_light(0, 1'b1);
      step(100);
      err_forced[0]   = -200;
      err_override[0] = 1;
      step(16);
      cfg.target_valid[0] = 1'b1;
      cfg.target[0] = 12'd1450;
      step(1);
      cfg.target_valid[0] = 1'b0;
      step(3 * SAMPLE_DIV);
      if (!rail.fall_hold[0]) fail("fall_hold low after a paused falling update in light load");
      apply_light(0, 1'b0);
      event_window(0, 0, offset, seen);
      if (seen != 1) fail($sformatf("light-load exit under fall_hold made %0d start requests", seen));
      err_override[0] = 0;
      while (rail.ramp_busy[0]) step(1);
    end

    // A paused falling ramp that a stop ends
    err_forced[0]   = -200;
    err_override[0] = 1;
    step(16);
    cfg.target_valid[0] = 1'b1;
    cfg.target[0] = 12'd1400;
    step(1);
    cfg.target_valid[0] = 1'b0;
    step(3 * SAMPLE_DIV);
    if (!rail.fall_hold[0]) fail("fall_hold low after a second paused falling update");

    // STOP INTO AN UNLOADED OUTPUT ENDS AT THE PAUSE
    err_forced[0]   = -200;
    err_override[0] = 1;
    cfg.rail_enable[0] = 1'b0;
    step(1);
    if (rail.state[0] != RAIL_STOP) fail("disable did not start a stop");
    if (rail.fall_hold[0]) fail("fall_hold still set in stop");
    wait_state(0, RAIL_OFF, 2 * SAMPLE_DIV);
    if (int'(rail.vref[0]) < 1400) fail("paused stop left the reference below the output");
    err_override[0] = 0;
    cfg.rail_enable[0] = 1'b1;
    wait_state(0, RAIL_REGULATE, 400_000);

    // SOFT START INTO AN OUTPUT ABOVE ITS BOOT TARGET
    // From 950 mV the falling ramp pauses 128 mV below the output and ends soft start there.
    // From 900 mV it reaches the boot target first.
    soft_start_above(950.2);
    soft_start_above(900.2);

    // INTEGRATOR HOLD AFTER SOFT START
    // Each restart runs with the error held 10 mV out, so the output reads 20 codes low, the
    // soft start asks for its preload only once the ramp brings the reference near the boot
    // target, and the hold after it runs until the cause under test ends it.
    for (int k = 0; k < 5; k++) begin
      err_forced[0]   = 10;
      err_override[0] = 1;
      if (k == 1) begin
        cfg.refc[0].r_ll = 10'd10;
        load_current = 2400;
      end
      safe.shutdown[0] = 1'b1;
      step(1);
      safe.shutdown[0] = 1'b0;
      wait_state(0, RAIL_REGULATE, 400_000);
      step(300);
      if (!rail.hold[0]) fail($sformatf("hold case %0d: no hold 300 cycles into regulate", k));
      case (k)
        0: begin
          cfg.target_valid[0] = 1'b1;
          cfg.target[0] = 12'd1620;
          step(1);
          cfg.target_valid[0] = 1'b0;
        end
        1: load_current = 0;
        2: err_forced[0] = -3;
        3: step(4200);
        default: begin
          cfg.rail_enable[0] = 1'b0;
          wait_state(0, RAIL_OFF, 400_000);
          cfg.rail_enable[0] = 1'b1;
        end
      endcase
      step(HOLD_SAMPLES * SAMPLE_DIV + 100);
      if (rail.hold[0]) fail($sformatf("hold case %0d: the hold did not end", k));
      load_current = 0;
      cfg.refc[0].r_ll = 10'd0;
      err_override[0] = 0;
      wait_state(0, RAIL_REGULATE, 400_000);
      step(200);
    end

    // HOLD AFTER A PAUSED END OF SOFT START
    // The first two restarts have the boot target 50 codes below the reference and read the
    // output 130 mV above the DAC code, so soft start ends at its first falling update, which
    // the sample pauses, and the hold takes the longer length.
    // The output then reads 20 mV above. In the first pass it stays up past the ordinary
    // length, reads 1 mV above for a few samples and then comes down, and the hold ends at the
    // first sample at the code. In the second it stays up and the hold ends at its length. The
    // third restart, back to the reset boot target, reads 20 mV above throughout, so soft start
    // lands on its target and the hold keeps the ordinary length, although the output is above
    // the band.
    for (int k = 0; k < 3; k++) begin
      longint entered;
      int came_down;
      int timed_out;
      int length;
      came_down = hold_count(HOLD_CAME_DOWN);
      timed_out = hold_count(HOLD_TIME);
      length = (k == 2) ? HOLD_CYCLES : HOLD_ABOVE_CYCLES;
      err_forced[0]   = (k == 2) ? -20 : -130;
      err_override[0] = 1;
      cfg.refc[0].boot_target = (k == 2) ? REF_CFG_RESET.boot_target :
          REF_CFG_RESET.boot_target - 12'(50 * (k + 1));
      safe.shutdown[0] = 1'b1;
      step(1);
      safe.shutdown[0] = 1'b0;
      wait_state(0, RAIL_REGULATE, 400_000);
      entered = cycle;
      err_forced[0] = -20;
      step(HOLD_CYCLES - 100);
      if (!rail.hold[0])
        fail($sformatf("paused case %0d: hold ended %0d cycles into regulate", k, cycle - entered));
      if (k == 0) begin
        step(200);
        if (!rail.hold[0]) fail("paused case 0: hold ended by the ordinary length");
        err_forced[0] = -1;
        step(10 * SAMPLE_DIV);
        if (!rail.hold[0]) fail("paused case 0: hold ended with the output still above the code");
        err_forced[0] = 0;
        step(SAMPLE_DIV + 1);
        if (rail.hold[0]) fail("paused case 0: hold still on a sample after the output came down");
      end else begin
        while (rail.hold[0] && cycle < entered + 2 * HOLD_ABOVE_CYCLES) step(1);
        if (cycle - entered != length)
          fail($sformatf("paused case %0d: hold ended %0d cycles into regulate, expected %0d", k,
                         cycle - entered, length));
      end
      err_override[0] = 0;
      step(200);
      if (hold_count(HOLD_CAME_DOWN) != came_down + (k == 0) ||
          hold_count(HOLD_TIME) != timed_out + (k != 0))
        fail($sformatf("paused case %0d: %0d holds ended on the way down and %0d by time", k,
                       hold_count(HOLD_CAME_DOWN) - came_down, hold_count(HOLD_TIME) - timed_out));
    end

    // LIGHT LOAD STILL APPLIED WHEN SOFT START ENDS
    // A restart at the boot target ends soft start at the first update. In the first pass the
    // light table is replaced 300 cycles into regulate, which is when the preload and the hold
    // may come. In the second the rail stops before that and must make no request, and the
    // restart after it, with the flag clear, preloads at its regulate entry as usual. The last
    // two passes write a target 200 mV up in the wait, by register and by fast-VID, so the late
    // preload comes while the reference ramps and must start no hold.
    for (int k = 0; k < 4; k++) begin
      longint entered;
      int starts_seen;
      apply_light(0, 1'b1);
      safe.shutdown[0] = 1'b1;
      step(1);
      safe.shutdown[0] = 1'b0;
      wait_state(0, RAIL_REGULATE, 2000);
      entered = cycle;
      starts_seen = 0;
      while (cycle < entered + 300) begin
        starts_seen += rail.start[0];
        if (rail.hold[0]) fail("light case: hold before the light table was replaced");
        if (k >= 2 && cycle == entered + 150) begin
          if (k == 2) begin
            cfg.target_valid[0] = 1'b1;
            cfg.target[0] = REF_CFG_RESET.boot_target + 12'd400;
          end else begin
            vid.valid[0] = 1'b1;
            vid.target[0] = REF_CFG_RESET.boot_target + 12'd400;
            vid.fast[0] = 1'b0;
          end
          step(1);
          cfg.target_valid[0] = 1'b0;
          vid.valid[0] = 1'b0;
        end else begin
          step(1);
        end
      end
      if (starts_seen != 0) fail("light case: regulate preload with the light table applied");
      if (k == 1) begin
        safe.shutdown[0] = 1'b1;
        step(1);
        apply_light(0, 1'b0);
        safe.shutdown[0] = 1'b0;
        wait_state(0, RAIL_REGULATE, 2000);
        step(START_DELAY + 2);
        if (!rail.hold[0]) fail("light case: no hold after a start with the flag clear");
      end else begin
        apply_light(0, 1'b0);
        entered = cycle;
        while (cycle < entered + START_DELAY + 4) begin
          starts_seen += rail.start[0];
          step(1);
        end
        if (starts_seen != 1 || rail.hold[0] != (k < 2))
          fail($sformatf("light case %0d: %0d preloads and hold %0b after the light table left",
                         k, starts_seen, rail.hold[0]));
        if (k >= 2) begin
          cfg.target_valid[0] = 1'b1;
          cfg.target[0] = REF_CFG_RESET.boot_target;
          step(1);
          cfg.target_valid[0] = 1'b0;
          wait_settled(0);
        end
      end
      step(200);
    end

    // LIGHT-LOAD EXITS IN REGULATE
    // Cases 0 to 2 raise active for 8 cycles in light load, and the first of those cycles asks
    // for the duty of the DAC code 19 cycles later. The exit after that event request asks for
    // nothing. In case 1 a second entry 6 cycles after the exit has its own event, whose
    // request the exit 4 cycles later leaves in division, so it comes 15 cycles after that
    // exit. In case 2 a stop in the cycle after the exit ack leaves no request. That stop runs
    // with the error held low, so that it ends at the falling-ramp pause and makes no other
    // request for a while. Case 3 has no event, and in case 4 active is high up to the entry ack
    // and from the cycle after the exit ack, where it must not count. No exit may start a hold.
    for (int k = 0; k < 5; k++) begin
      int offset;
      int seen;
      if (k == 2) begin
        err_forced[0]   = -200;
        err_override[0] = 1;
      end
      if (k == 4) begin
        atr.active[0] = 1'b1;
        step(20);
      end
      apply_light(0, 1'b1);
      atr.active[0] = 1'b0;
      start_offset(0, 150, offset, seen);
      if (seen != 0)
        fail($sformatf("light exit case %0d: preload in light load before an event", k));
      if (k < 3) begin
        atr.active[0] = 1'b1;
        step(8);
        atr.active[0] = 1'b0;
      end
      start_offset(0, 150, offset, seen);
      if (k < 3 && (seen != 1 || offset != START_DELAY + 1 - 8))
        fail($sformatf("light exit case %0d: %0d preloads in light load, first %0d cycles after the event start",
                       k, seen, (offset < 0) ? -1 : offset + 8));
      if (k >= 3 && seen != 0)
        fail($sformatf("light exit case %0d: %0d preloads in light load without an event", k, seen));
      apply_light(0, 1'b0);
      if (k == 1) begin
        step(5);
        apply_light(0, 1'b1);
        atr.active[0] = 1'b1;
        step(1);
        atr.active[0] = 1'b0;
        step(2);
        apply_light(0, 1'b0);
      end
      if (k == 2) cfg.rail_enable[0] = 1'b0;
      if (k == 4) atr.active[0] = 1'b1;
      start_offset(0, 40, offset, seen);
      atr.active[0] = 1'b0;
      if (k == 1 && (seen != 1 || offset != START_DELAY + 1 - 4))
        fail($sformatf("light exit case 1: %0d preloads, first %0d cycles after the exit", seen,
                       offset));
      if (k != 1 && k != 2 && seen != 0)
        fail($sformatf("light exit case %0d: %0d preloads after the exit", k, seen));
      if (k == 2) begin
        if (seen != 0 || rail.state[0] != RAIL_OFF)
          fail($sformatf("light exit case 2: %0d preloads after a stop at the exit, state %s",
                         seen, rail.state[0].name()));
        err_override[0] = 0;
        cfg.rail_enable[0] = 1'b1;
        wait_state(0, RAIL_REGULATE, 400_000);
        while (rail.hold[0]) step(1);
      end
      step(200);
    end

    light_event_cases();
    light_event_random();

    // TAPER SHIFTS ABOVE 8
    // A shift of 15 ramps exactly as a shift of 8, in regulate and in soft start.
    cfg.refc[0].vid_taper = 4'd15;
    step(1);
    ramp_to(0, 1900, 0, 0, REF_CFG_RESET.slew, 8);
    ramp_to(0, 1600, 1, 1, SLEW_MAX, 8);
    cfg.refc[0].vid_taper = 4'd0;
    cfg.refc[0].ss_taper = 4'd15;
    cfg.refc[0].boot_target = 12'd1800;
    step(1);
    safe.shutdown[0] = 1'b1;
    step(1);
    safe.shutdown[0] = 1'b0;
    wait_state(0, RAIL_SOFTSTART, 10);
    begin
      ref_t last;
      int moves = 0;
      int expected;
      last = u_ref.vref_q[0];
      expected = shaped_updates(last, 12'd1800, int'(REF_CFG_RESET.ss_slew), 4'd8);
      while (rail.state[0] == RAIL_SOFTSTART) begin
        step(1);
        if (u_ref.vref_q[0] != last) moves++;
        last = u_ref.vref_q[0];
      end
      if (moves != expected)
        fail($sformatf("soft start at ss_taper 15 took %0d updates, expected %0d as at 8", moves,
                       expected));
    end
    cfg.refc[0].ss_taper = REF_CFG_RESET.ss_taper;
    cfg.refc[0].boot_target = REF_CFG_RESET.boot_target;
    ramp_to(0, int'(REF_CFG_RESET.boot_target), 0, 0, REF_CFG_RESET.slew);
    step(200);

    // SHUTDOWN AND RESTART, with Vin low enough to saturate the start duty and
    // a second shutdown before the first request. The error holds the measured
    // output 50 codes below the reference, so the soft-start entry asks for a
    // preload.
    set_vin(25);
    err_forced[0]   = 25;
    err_override[0] = 1;
    safe.shutdown[0] = 1'b1;
    step(1);
    if (rail.state[0] != RAIL_FAULT || rail.run[0]) fail("shutdown did not reach fault");
    step(50);
    safe.shutdown[0] = 1'b0;
    step(1);
    if (rail.state[0] != RAIL_OFF) fail("fault did not release to off");
    step(1);
    if (rail.state[0] != RAIL_SOFTSTART) fail("enabled rail did not restart");
    step(6);
    safe.shutdown[0] = 1'b1;
    step(1);
    safe.shutdown[0] = 1'b0;
    wait_state(0, RAIL_SOFTSTART, 10);
    err_override[0] = 0;
    wait_state(0, RAIL_REGULATE, 400_000);
    set_vin(1200);
    safe.pgood[0] = 1'b1;

    // RAIL 1 AFTER RAIL 0 POWER-GOOD, STOPS FIRST
    if (RAIL1_EN) begin
      longint good_cycle;
      safe.pgood[0] = 1'b0;
      cfg.refc[1].seq_after = 1'b1;
      cfg.refc[1].seq_delay = 16'd2;
      cfg.refc[1].boot_target = 12'd1000;
      cfg.refc[1].ss_slew = 6'd50;
      cfg.rail_enable[1] = 1'b1;
      step(1);
      if (rail.state[1] != RAIL_WAIT) fail("rail 1 did not wait for rail 0");
      step(100);
      safe.pgood[0] = 1'b1;
      good_cycle = cycle;
      step(1);
      while (rail.state[1] == RAIL_WAIT && cycle < good_cycle + 2000) step(1);
      if (cycle - good_cycle != 2 * 256 + 1)
        fail($sformatf(
             "rail 1 started %0d cycles after power-good, expected %0d",
             cycle - good_cycle,
             2 * 256 + 1
             ));
      wait_state(1, RAIL_REGULATE, 100_000);
      cfg.rail_enable[0] = 1'b0;
      step(1);
      if (rail.state[1] != RAIL_STOP || rail.state[0] != RAIL_REGULATE)
        fail("rail 1 did not stop ahead of rail 0");
      while (rail.state[1] != RAIL_OFF) begin
        if (rail.state[0] != RAIL_REGULATE) fail("rail 0 left regulate before rail 1 was off");
        step(1);
      end
      if (int'(rail.vref[1]) != 0) fail("rail 1 stopped above 0");
      step(1);
      if (rail.state[0] != RAIL_STOP) fail("rail 0 did not stop after rail 1");
      safe.pgood[0] = 1'b0;
      wait_state(0, RAIL_OFF, 400_000);
      if (rail.state[1] != RAIL_WAIT) fail("enabled rail 1 is not waiting again");
    end else begin
      cfg.rail_enable[1] = 1'b1;
      step(100);
      if (rail.state[1] != RAIL_OFF || rail.run[1] || rail.dac[1] != 0)
        fail("absent rail 1 is not held off");
      cfg.rail_enable[0] = 1'b0;
      wait_state(0, RAIL_OFF, 400_000);
    end

    // RESET DURING SOFT START, ENABLE IN THE FIRST CYCLE AFTER IT, Vin unknown
    cfg.rail_enable[0] = 1'b1;
    step(2000);
    if (rail.state[0] != RAIL_SOFTSTART) fail("rail 0 not in soft start before the reset");
    rst_n = 1'b0;
    meas.vin = '0;
    step(1);
    repeat (3) begin
      if (rail.dac[0] != 0 || u_ref.vref_q[0] != 0 || rail.state[0] != RAIL_OFF || rail.run[0] ||
          rail.ramp_busy[0] || rail.settled[0])
        fail("rail 0 not cleared in reset");
      step(1);
    end
    rst_n = 1'b1;
    step(1);
    if (rail.state[0] != RAIL_SOFTSTART || !rail.run[0])
      fail("enable in the first cycle after reset did not start the rail");
    step(7);
    if (u_ref.vref_q[0] == 0) fail("reference did not move at the first update after reset");
    step(START_DELAY);

    $display("model checks: %0d reference, %0d DAC, %0d with droop, %0d paused updates, %0d ending soft start",
             ref_checks, dac_checks, droop_checks, pause_checks, softstart_pauses);
    $display("start requests: %0d checked, %0d full, %0d zero, %0d exact, %0d replaced by a new entry, %0d on a sag, %0d with droop",
             start_checks, starts_full, starts_zero, starts_exact, starts_replaced, starts_sag,
             starts_droop);
    $display("regulate entries with light load applied %0d, preloads after it cleared %0d, %0d of them after a write in the wait, %0d off the target",
             starts_withheld, starts_late, starts_late_written, starts_late_ramping);
    $display("later exits from light load %0d requesting after an event, %0d after an event request, %0d without an event",
             starts_exit, exits_preloaded, exits_quiet);
    $display("light-load exits under fall_hold requesting the DAC code %0d", starts_fall);
    if (LIGHT_LOAD_EN && starts_fall == 0) fail("no light-load exit under fall_hold");
    $display("event requests in light load %0d, %0d made, %0d cancelled, %0d exit or late requests cancelled by one, %0d with a moving operand, %0d event starts leaving regulate",
             starts_event, events_made, events_cancelled, exits_cancelled, events_moving,
             events_left);
    if (starts_full == 0 || starts_zero == 0 || starts_exact == 0 || starts_replaced == 0 ||
        starts_sag == 0 || starts_droop == 0 || starts_withheld < 4 || starts_late < 3 ||
        starts_late_written < 2 || starts_late_ramping < 2 || exits_quiet < 2)
      fail("a start case was not reached");
    if (events_made < 20 || events_cancelled < 5 || exits_cancelled < 1 || events_moving < 5 ||
        events_left < 2 || exits_preloaded < 3)
      fail("a light-load event case was not reached");
    $display("hold checks %0d, ended by a write %0d, a droop move %0d, a settled error %0d, the output coming down %0d, time %0d, leaving regulate %0d",
             hold_checks, hold_count(HOLD_WRITE), hold_count(HOLD_DROOP_MOVE),
             hold_count(HOLD_SETTLED), hold_count(HOLD_CAME_DOWN), hold_count(HOLD_TIME),
             hold_count(HOLD_LEFT_REGULATE));
    if (hold_count(HOLD_WRITE) == 0 || hold_count(HOLD_DROOP_MOVE) == 0 ||
        hold_count(HOLD_SETTLED) == 0 || hold_count(HOLD_CAME_DOWN) == 0 ||
        hold_count(HOLD_TIME) == 0 || hold_count(HOLD_LEFT_REGULATE) == 0)
      fail("a hold case was not reached");
    $display("paused falling ramps in regulate: fall_hold expected high in %0d cycles",
             fall_checks);
    if (errors == 0 && dac_checks > 100_000 && droop_checks > 1000 && pause_checks >= 20 &&
        softstart_pauses >= 1 && fall_checks >= 200) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("errors %0d", errors);
      $display("TEST FAILED");
      $fatal(1);
    end
  end

  // ---------------------------------------------------------------------
  // SOFT START ABOVE THE BOOT TARGET
  // ---------------------------------------------------------------------
  // Restart rail 0 from a fault into an output charged to level (mV) that soft start cannot
  // pull down. The walk of the shaped ramp stops at the boot target or at the first DAC code
  // whose sample reads -129 or below. The sample after each update sees its DAC code, so a
  // paused end comes one update after the walk stops, with the reference where the walk left it.
  task automatic soft_start_above(input real level);
    string label;
    dac_t pause_code;
    ref_t walk;
    ref_t goal;
    wide_t size;
    int expected;
    int updates = 0;
    int waited = 0;
    bit paused;
    duty_t duty;
    label = $sformatf("soft start into %0.1f mV", level);

    // Charged output, tracked while the rail is down
    no_sink[0] = 1'b1;
    safe.shutdown[0] = 1'b1;
    step(1);
    vout[0] = level;
    step(3000);
    safe.shutdown[0] = 1'b0;
    wait_state(0, RAIL_SOFTSTART, 10);

    // Expected end
    pause_code = '0;
    for (int code = (1 << DAC_W) - 1; code >= 0; code--) begin
      if (int'(real'(code) * 0.5 - level) <= -129) begin
        pause_code = dac_t'(code);
        break;
      end
    end
    walk = u_ref.vref_q[0];
    goal = {cfg.refc[0].boot_target, REF_FRAC_W'(0)};
    size = ramp_step_size(cfg.refc[0].ss_slew);
    expected = 0;
    while (walk != goal && walk[REF_W-1:REF_FRAC_W] > pause_code) begin
      walk = ramp_toward(walk, goal, taper_step(walk, goal, size, cfg.refc[0].ss_taper));
      expected++;
    end
    paused = (walk != goal);
    if (paused) expected++;

    while (rail.state[0] == RAIL_SOFTSTART && updates < 100_000) begin
      if (!rail.ramp_busy[0]) fail($sformatf("%s: ramp_busy low in soft start", label));
      step(1);
      if (model_divider == 0) updates++;
    end
    if (rail.state[0] != RAIL_REGULATE || !rail.ss_done[0] || updates != expected ||
        u_ref.vref_q[0] != walk)
      fail($sformatf("%s: soft start ended in %s at %0h after %0d updates, expected regulate at %0h after %0d",
                     label, rail.state[0].name(), u_ref.vref_q[0], updates, walk, expected));
    if (rail.ramp_busy[0] != paused || rail.settled[0] == paused)
      fail($sformatf("%s: ramp_busy %0b and settled %0b at the end of soft start", label,
                     rail.ramp_busy[0], rail.settled[0]));
    $display("%s: soft start ended %0s at DAC code %0d after %0d updates, expected %0d", label,
             paused ? "paused" : "at the target", rail.vref[0], updates, expected);

    // Regulate preload for the boot target, and the hold with it
    duty = start_duty(cfg.refc[0].boot_target, meas.vin);
    step(START_DELAY);
    if (!rail.start[0] || rail.start_duty[0] != duty || !rail.hold[0])
      fail($sformatf("%s: start %0b with duty %0d and hold %0b, expected a request for %0d",
                     label, rail.start[0], rail.start_duty[0], rail.hold[0], duty));

    // The plant follows in regulate, so the paused ramp resumes and settles at the target.
    if (paused) begin
      while (!rail.settled[0] && waited < 200_000) begin
        if (!rail.ramp_busy[0]) fail($sformatf("%s: ramp_busy low before the target", label));
        step(1);
        waited++;
      end
      if (rail.vref[0] != cfg.refc[0].boot_target || rail.ramp_busy[0])
        fail($sformatf("%s: settled at %0d with ramp_busy %0b", label, rail.vref[0],
                       rail.ramp_busy[0]));
    end
    no_sink[0] = 1'b0;
    step(3000);
  endtask

  // ---------------------------------------------------------------------
  // EVENTS IN LIGHT LOAD
  // ---------------------------------------------------------------------
  localparam int EVENT_WINDOW = 60;
  localparam int EVENT_RANDOM_CYCLES = 8000;
  localparam int REQUEST_AT = START_DELAY + 1;  // window offset of a request decided at offset 0

  // Active high in the first cycles of a window, with the start requests seen in it. Offset 0
  // is the present cycle, so a request decided in it comes at offset 19.
  task automatic event_window(input int r, input int high, output int offset, output int seen);
    offset = -1;
    seen = 0;
    for (int k = 0; k < EVENT_WINDOW; k++) begin
      atr.active[r] = k < high;
      if (rail.start[r]) begin
        if (offset < 0) offset = k;
        seen++;
      end
      step(1);
    end
    atr.active[r] = 1'b0;
  endtask

  // Printed past the limit of fail, because a missed request floods the per-cycle duty check.
  task automatic expect_requests(input string label, input int offset, input int seen,
                                 input int wanted);
    if (seen != ((wanted < 0) ? 0 : 1) || (wanted >= 0 && offset != wanted)) begin
      $display("ERROR cycle %0d: %s: %0d start requests, first at %0d, expected %0s", cycle, label,
               seen, offset, (wanted < 0) ? "none" : $sformatf("one at %0d", wanted));
      errors++;
    end
  endtask

  // Rail 0 regulates at the boot target with light load clear on entry and on return.
  task automatic light_event_cases();
    int offset;
    int seen;
    int errors_before = errors;

    // Event in light load, a second one in the same light load, and the exit
    apply_light(0, 1'b1);
    step(100);
    event_window(0, 8, offset, seen);
    expect_requests("event in light load", offset, seen, REQUEST_AT);
    event_window(0, 3, offset, seen);
    expect_requests("second event in the same light load", offset, seen, -1);
    apply_light(0, 1'b0);
    event_window(0, 0, offset, seen);
    expect_requests("exit after the event request", offset, seen, -1);

    // Event with light load clear
    step(100);
    event_window(0, 8, offset, seen);
    expect_requests("event without light load", offset, seen, -1);

    // Event still running when the light table applies
    atr.active[0] = 1'b1;
    step(5);
    apply_light(0, 1'b1);
    event_window(0, 4, offset, seen);
    expect_requests("event running when light load applies", offset, seen, REQUEST_AT);
    step(100);
    apply_light(0, 1'b0);
    event_window(0, 0, offset, seen);
    expect_requests("exit after the running event", offset, seen, -1);

    // Event from the ack cycle of the exit. The exit in the next cycle decides nothing, so the
    // request of the ack cycle stands.
    apply_light(0, 1'b1);
    step(100);
    tbl.light[0] = 1'b0;
    tbl.ack[0] = 1'b1;
    atr.active[0] = 1'b1;
    step(1);
    tbl.ack[0] = 1'b0;
    atr.active[0] = 1'b0;
    event_window(0, 0, offset, seen);
    expect_requests("event in the exit ack cycle", offset, seen, REQUEST_AT - 1);

    // A one-cycle event, its exit in the next cycle and a new entry with its own event 3 cycles
    // after the first. The second event request cancels the first.
    apply_light(0, 1'b1);
    step(100);
    atr.active[0] = 1'b1;
    step(1);
    atr.active[0] = 1'b0;
    apply_light(0, 1'b0);
    apply_light(0, 1'b1);
    event_window(0, 1, offset, seen);
    expect_requests("event 3 cycles after another in division", offset, seen, REQUEST_AT);
    apply_light(0, 1'b0);
    event_window(0, 0, offset, seen);
    expect_requests("exit after the second event request", offset, seen, -1);

    // Stop in the cycle after the event start. The error is held low, so the stop ends at
    // the falling-ramp pause.
    err_forced[0]   = -200;
    err_override[0] = 1;
    apply_light(0, 1'b1);
    step(100);
    atr.active[0] = 1'b1;
    cfg.rail_enable[0] = 1'b0;
    event_window(0, 1, offset, seen);
    expect_requests("event with a stop in the next cycle", offset, seen, -1);
    if (rail.state[0] != RAIL_OFF)
      fail($sformatf("event with a stop: state %s", rail.state[0].name()));

    // The restart enters regulate with light load still applied, and its first exit is the
    // late regulate preload with a hold. A new entry acked in the cycle after the exit ack, with
    // an event in its first cycle, cancels that request, and the hold stands.
    // The sample register must show the released error before the enable, or the first
    // update of soft start pauses on the forced one.
    err_override[0] = 0;
    step(2 * SAMPLE_DIV);
    cfg.rail_enable[0] = 1'b1;
    wait_state(0, RAIL_REGULATE, 400_000);
    step(100);
    apply_light(0, 1'b0);
    apply_light(0, 1'b1);
    event_window(0, 1, offset, seen);
    expect_requests("event in the cycle after the late regulate request", offset, seen, REQUEST_AT);
    if (!rail.hold[0]) fail("event after the late regulate request: hold low");
    apply_light(0, 1'b0);
    event_window(0, 0, offset, seen);
    expect_requests("exit after that event request", offset, seen, -1);
    while (rail.hold[0]) step(1);

    // Fault in the cycle after the event start, then the same restart and its first exit
    apply_light(0, 1'b1);
    step(100);
    atr.active[0] = 1'b1;
    safe.shutdown[0] = 1'b1;
    event_window(0, 1, offset, seen);
    expect_requests("event with a fault in the next cycle", offset, seen, -1);
    if (rail.state[0] != RAIL_FAULT)
      fail($sformatf("event with a fault: state %s", rail.state[0].name()));
    safe.shutdown[0] = 1'b0;
    wait_state(0, RAIL_REGULATE, 400_000);
    step(100);
    apply_light(0, 1'b0);
    event_window(0, 0, offset, seen);
    expect_requests("first exit after the fault", offset, seen, REQUEST_AT);
    if (!rail.hold[0]) fail("first exit after the fault: hold low");
    while (rail.hold[0]) step(1);
    step(200);
    $display("light-load event cases: %0d errors", errors - errors_before);
  endtask

  // Light applies, active, Vin results and target writes at random on rail 0 in regulate, so
  // that requests meet in every order and the operands move near their cycle.
  task automatic light_event_random();
    bit light = 1'b0;
    int errors_before = errors;
    for (int k = 0; k < EVENT_RANDOM_CYCLES; k++) begin
      tbl.ack[0] = $urandom_range(0, 11) == 0;
      if (tbl.ack[0]) light = !light;
      tbl.light[0] = light;
      if ($urandom_range(0, 5) == 0) atr.active[0] = !atr.active[0];
      meas.vin_valid = $urandom_range(0, 39) == 0;
      if (meas.vin_valid) meas.vin = 12'($urandom_range(1000, 1300));
      cfg.target_valid[0] = $urandom_range(0, 399) == 0;
      if (cfg.target_valid[0]) cfg.target[0] = 12'($urandom_range(1500, 1900));
      step(1);
    end
    tbl.ack[0] = 1'b0;
    atr.active[0] = 1'b0;
    meas.vin_valid = 1'b0;
    cfg.target_valid[0] = 1'b0;
    apply_light(0, 1'b0);
    set_vin(1200);
    write_target(0, REF_CFG_RESET.boot_target, 0, 0);
    wait_settled(0);
    step(200);
    $display("light-load random: %0d errors", errors - errors_before);
  endtask

  // Cycles from now until the next start request of rail r, -1 if none comes within the limit
  task automatic start_offset(input int r, input int limit, output int offset, output int seen);
    offset = -1;
    seen = 0;
    for (int k = 0; k < limit; k++) begin
      if (rail.start[r]) begin
        if (offset < 0) offset = k;
        seen++;
      end
      if (rail.hold[r]) fail("light exit: hold after an exit from light load");
      step(1);
    end
  endtask

  // ---------------------------------------------------------------------
  // SHAPED RAMPS AT EVERY SHIFT (+vid_taper)
  // ---------------------------------------------------------------------
  localparam int VID_TAPERS[6] = '{0, 1, 6, 8, 9, 15};
  localparam int SS_TAPERS[3] = '{0, 8, 15};

  int taper_ramps = 0;  // timed ramps and soft starts of this mode
  int taper_updates = 0;

  // Updates from a reference to a target under the model's shaped step
  function automatic int shaped_updates(input ref_t from, input dac_t target, input int slew_code,
                                        input logic [3:0] shift);
    ref_t walk;
    ref_t goal;
    wide_t size;
    int count = 0;
    walk = from;
    goal = {target, REF_FRAC_W'(0)};
    size = ramp_step_size(slew_code);
    while (walk != goal) begin
      walk = ramp_toward(walk, goal, taper_step(walk, goal, size, shift));
      count++;
    end
    return count;
  endfunction

  task automatic write_target(input int r, input dac_t target, input bit use_vid, input bit fast);
    if (use_vid) begin
      vid.valid[r]  = 1'b1;
      vid.target[r] = target;
      vid.fast[r]   = fast;
    end else begin
      cfg.target_valid[r] = 1'b1;
      cfg.target[r] = target;
    end
    step(1);
    vid.valid[r] = 1'b0;
    vid.fast[r] = 1'b0;
    cfg.target_valid[r] = 1'b0;
  endtask

  // Count updates from the cycle after a write to the settled strobe of rail 0. The write edge
  // may itself be an update toward the old target, so the walk starts from the reference after it.
  task automatic timed_ramp(input string label, input dac_t target, input int slew_code,
                            input logic [3:0] shift);
    int expected;
    int updates = 0;
    int waited = 0;
    expected = shaped_updates(u_ref.vref_q[0], target, slew_code, shift);
    while (!rail.settled[0]) begin
      if (!rail.ramp_busy[0]) fail($sformatf("%s: ramp_busy low before the target", label));
      step(1);
      if (model_divider == 0) updates++;
      if (++waited > 200_000) break;
    end
    if (updates != expected || rail.vref[0] != target || model_divider != 0 || rail.ramp_busy[0])
      fail($sformatf(
           "%s: settled at %0d after %0d updates, model %0d", label, rail.vref[0], updates, expected
           ));
    step(1);
    if (rail.settled[0]) fail($sformatf("%s: settled longer than one cycle", label));
    $display("%s: %0d updates, model %0d", label, updates, expected);
    taper_ramps++;
    taper_updates += updates;
  endtask

  // Rising and falling ramps by register and fast-VID, and a register ramp that a fast-VID write
  // reverses once the shaped step has taken over. Rail 0 starts and ends settled at 1750.
  task automatic regulate_tapers(input logic [3:0] shift);
    string label;
    int errors_before;
    ref_t goal;
    wide_t size;
    int shaped;
    bit tapered;
    errors_before = errors;
    label = $sformatf("vid_taper %0d", shift);
    cfg.refc[0].vid_taper = shift;
    step(2);

    write_target(0, 12'd1850, 0, 0);
    timed_ramp({label, ", register up"}, 12'd1850, cfg.refc[0].slew, shift);
    write_target(0, 12'd1700, 1, 1);
    timed_ramp({label, ", fast-VID down"}, 12'd1700, SLEW_MAX, shift);
    write_target(0, 12'd1800, 1, 0);
    timed_ramp({label, ", fast-VID up at slew"}, 12'd1800, cfg.refc[0].slew, shift);
    write_target(0, 12'd1750, 0, 0);
    timed_ramp({label, ", register down"}, 12'd1750, cfg.refc[0].slew, shift);

    // Reversal four updates into the taper, or half way with no taper
    write_target(0, 12'd1950, 0, 0);
    goal   = {12'd1950, REF_FRAC_W'(0)};
    size   = ramp_step_size(cfg.refc[0].slew);
    shaped = 0;
    while (shaped < 4 && u_ref.vref_q[0] < goal) begin
      step(1);
      tapered = (shift == 0) ? u_ref.vref_q[0] > {12'd1850, REF_FRAC_W'(0)} :
          taper_step(u_ref.vref_q[0], goal, size, shift) < size;
      if (model_divider == 0 && tapered) shaped++;
    end
    write_target(0, 12'd1750, 1, 1);
    timed_ramp({label, ", reversed by fast-VID"}, 12'd1750, SLEW_MAX, shift);

    $display("%s: %0d errors", label, errors - errors_before);
  endtask

  // Count updates from the first cycle of a soft start to regulate on rail 0
  task automatic timed_soft_start(input string label);
    int expected;
    int updates = 0;
    expected = shaped_updates(u_ref.vref_q[0], cfg.refc[0].boot_target, cfg.refc[0].ss_slew,
                              cfg.refc[0].ss_taper);
    while (rail.state[0] == RAIL_SOFTSTART && updates < 100_000) begin
      if (!rail.ramp_busy[0]) fail($sformatf("%s: ramp_busy low in soft start", label));
      step(1);
      if (model_divider == 0) updates++;
    end
    if (rail.state[0] != RAIL_REGULATE || !rail.settled[0] || updates != expected ||
        rail.vref[0] != cfg.refc[0].boot_target)
      fail($sformatf(
           "%s: soft start ended in %s at %0d after %0d updates, model %0d",
           label,
           rail.state[0].name(),
           rail.vref[0],
           updates,
           expected
           ));
    $display("%s, soft start: %0d updates, model %0d", label, updates, expected);
    taper_ramps++;
    taper_updates += updates;
  endtask

  // Restart from a fault with the output held at 1750 and the boot target 100 codes above it
  task automatic soft_start_taper(input logic [3:0] shift);
    string label;
    int errors_before;
    errors_before = errors;
    label = $sformatf("ss_taper %0d", shift);
    cfg.refc[0].ss_taper = shift;
    cfg.refc[0].ss_slew = 6'd20;
    cfg.refc[0].boot_target = 12'd1850;
    safe.shutdown[0] = 1'b1;
    step(200);
    safe.shutdown[0] = 1'b0;
    wait_state(0, RAIL_SOFTSTART, 10);
    timed_soft_start(label);

    cfg.refc[0].ss_taper = REF_CFG_RESET.ss_taper;
    cfg.refc[0].ss_slew = REF_CFG_RESET.ss_slew;
    cfg.refc[0].boot_target = REF_CFG_RESET.boot_target;
    step(2);
    write_target(0, 12'd1750, 0, 0);
    timed_ramp({label, ", back to 1750"}, 12'd1750, cfg.refc[0].slew, cfg.refc[0].vid_taper);
    $display("%s: %0d errors", label, errors - errors_before);
  endtask

  // Shift writes next to an update, then a stop and a restart with the regulate shift set
  task automatic taper_timing();
    int errors_before;
    int expected;
    int updates = 0;
    errors_before = errors;

    // SHIFT WRITES AROUND AN UPDATE
    // The shift of an update is the one of the cycle before it, so a write in the update cycle
    // is used one update later than a write a cycle earlier. The model checks every cycle.
    cfg.refc[0].vid_taper = 4'd6;
    write_target(0, 12'd1950, 0, 0);
    step(8 * 150);
    while (model_divider != SAMPLE_DIV - 1) step(1);
    cfg.refc[0].vid_taper = 4'd8;
    step(8 * 20);
    while (model_divider != SAMPLE_DIV - 2) step(1);
    cfg.refc[0].vid_taper = 4'd1;
    wait_settled(0);
    if (rail.vref[0] != 12'd1950) fail($sformatf("shift writes: settled at %0d", rail.vref[0]));

    // STOP AT THE PLAIN STEP
    cfg.refc[0].vid_taper = 4'd8;
    cfg.refc[0].ss_slew = 6'd50;
    cfg.rail_enable[0] = 1'b0;
    step(1);
    if (rail.state[0] != RAIL_STOP) fail("disable did not start a stop");
    expected = shaped_updates(u_ref.vref_q[0], '0, cfg.refc[0].ss_slew, 4'd0);
    while (rail.state[0] == RAIL_STOP && updates < 100_000) begin
      step(1);
      if (model_divider == 0) updates++;
    end
    if (rail.state[0] != RAIL_OFF || u_ref.vref_q[0] != '0 || updates != expected)
      fail($sformatf("stop with vid_taper 8 took %0d updates, model %0d", updates, expected));
    $display("stop with vid_taper 8: %0d updates, model %0d", updates, expected);
    taper_ramps++;
    taper_updates += updates;

    // SOFT START FROM A LOW OUTPUT
    step(200);
    cfg.rail_enable[0] = 1'b1;
    wait_state(0, RAIL_SOFTSTART, 10);
    timed_soft_start("ss_taper 8 after a stop");
    cfg.refc[0].ss_slew = REF_CFG_RESET.ss_slew;
    step(2);
    write_target(0, 12'd1750, 0, 0);
    timed_ramp("vid_taper 8, back to 1750", 12'd1750, cfg.refc[0].slew, 4'd8);
    $display("shift timing and stop: %0d errors", errors - errors_before);
  endtask

  // Shifts above 8 run last, because a model mismatch there leaves the model off the reference
  // for the rest of the test. Soft starts run with a regulate shift of 6, so that the state of
  // the update must select the shift.
  task automatic taper_cases();
    longint begin_cycle;
    begin_cycle = cycle;
    for (int k = 0; k < 6; k++) if (VID_TAPERS[k] <= TAPER_MAX) regulate_tapers(4'(VID_TAPERS[k]));
    cfg.refc[0].vid_taper = 4'd6;
    for (int k = 0; k < 3; k++) if (SS_TAPERS[k] <= TAPER_MAX) soft_start_taper(4'(SS_TAPERS[k]));
    taper_timing();
    for (int k = 0; k < 6; k++) if (VID_TAPERS[k] > TAPER_MAX) regulate_tapers(4'(VID_TAPERS[k]));
    cfg.refc[0].vid_taper = 4'd6;
    for (int k = 0; k < 3; k++) if (SS_TAPERS[k] > TAPER_MAX) soft_start_taper(4'(SS_TAPERS[k]));
    cfg.refc[0].vid_taper = REF_CFG_RESET.vid_taper;
    step(2);
    $display("taper cases: %0d ramps, %0d updates timed, %0d cycles", taper_ramps, taper_updates,
             cycle - begin_cycle);
    if (taper_ramps != 5 * 6 + 2 * 3 + 3) fail("a taper case was not reached");
  endtask

  // Decisions of the cycle before, from the registers of the model step. An exit decides only
  // after a regulate entry with light load applied, or after an event that made no event
  // request.
  function automatic bit event_decided(int r);
    return event_request(last_state[r], rail.state[r], light_before[r], event_before[r],
                         active_before[r]);
  endfunction

  function automatic bit start_decided(int r);
    bit entry = (rail.state[r] == RAIL_SOFTSTART && last_state[r] != RAIL_SOFTSTART) ||
        (rail.state[r] == RAIL_REGULATE && last_state[r] == RAIL_SOFTSTART);
    bit sag = rail.state[r] == RAIL_SOFTSTART && last_state[r] == RAIL_SOFTSTART && !asked[r] &&
        start_wanted(model_measured_before[r], boot_before[r]);
    bit exit = rail.state[r] == RAIL_REGULATE && last_state[r] == RAIL_REGULATE &&
        light_older[r] && !light_before[r] &&
        (regulate_late[r] || (event_before[r] && !preload_flag[r]));
    return entry || sag || exit || event_decided(r);
  endfunction

  // A table applied at a wrap, with or without light load
  task automatic apply_light(input int r, input bit light);
    tbl.light[r] = light;
    tbl.ack[r] = 1'b1;
    step(1);
    tbl.ack[r] = 1'b0;
  endtask

  function automatic int hold_count(hold_end_e cause);
    return hold_ends.exists(cause) ? hold_ends[cause] : 0;
  endfunction

  task automatic wait_settled(input int r);
    int waited = 0;
    while (!rail.settled[r]) begin
      step(1);
      waited++;
      if (waited > 200_000) begin
        fail("ramp never settled");
        return;
      end
    end
  endtask

endmodule
