// TARGET WRITES IN THE LIGHT-LOAD WAIT AND KEEP REQUESTS AT AN EVENT EXIT
// Bounds that the notes do not give are derived in the test plan (Tests).
localparam int WAIT_TARGET = 2000;  // 1.0 V
localparam int WAIT_DWELL = 255;  // no drop while a case is watched
localparam int WAIT_LAND_LEAD = 24;  // fast-VID target this many cycles before the apply
localparam int FVID_EDGE23_CYCLES = 301;  // frame start to edge 23 at the pin, 25 MHz
localparam int FVID_TARGET_DELAY = 6;  // edge 23 at the pin to the reference
localparam int WAIT_RESTORE_DWELL = 4;
localparam int EXIT_DWELL = 1;
localparam real EXIT_STEP_AMPS = 200.0;
localparam real EXIT_HOLD_US = 2.0;
localparam real EXIT_RELEASE_US = 3.0;
localparam real EXIT_REST_US = 20.0;
localparam int EXIT_LENGTH_GUESS = 48;  // cycles from the entry sample to the exit sample
localparam int EXIT_READY_MIN = 32;  // entry sample to the wrap that can apply the table
localparam int EXIT_SHIFTS = 3;  // -1 to +1 samples around the predicted hit
localparam int EXIT_PASSES = 8;  // one per position of the sample grid against the wraps

// PRELOAD REQUESTS OF RAIL 0
// An apply that changes the count or the light flag of a regulating rail is a
// preload request q in the cycle after its ack. A light-load entry acked
// outside an event requests DUTY with the minimum-pulse duty, and the first
// frame that starts at or after q takes it unless that frame is frozen, because
// the start of the event clears such a DUTY. Every other request is KEEP. A
// KEEP is ignored in an event and from the exit up to the cycle in which the
// first frame after it starts, and otherwise the first frame that starts at
// or after q takes it, unless that frame is frozen. A KEEP in a cycle in which
// the event-request flag of the reference unit is set is ignored as well, and
// the bench takes that flag from the edge checker's model. The edge checker is
// given that one frame only, so a preload frame anywhere else is a mismatch.
typedef enum int {
  KEEP_TAKEN,
  KEEP_IN_EVENT,
  KEEP_AT_EXIT,
  KEEP_CLEARED,
  KEEP_EVENT_PRELOAD
} keep_fate_e;

typedef struct {
  longint ack;
  int count;
  bit light;
  bit duty;  // DUTY at a light-load entry
  keep_fate_e fate;
  longint exit_cycle;  // x of the last event, -1 before any
  longint take;  // port cycle of the frame that takes it
} keep_record_t;

bit request_follow = 1'b0;
int request_count = 0;
bit request_light = 1'b0;
longint request_fates[5] = '{default: 0};
longint request_entry_duties = 0;  // DUTY requests taken
longint request_duties_cleared = 0;  // DUTY requests cleared by an event
keep_record_t request_last = '{ack: -1, count: 0, light: 1'b0, duty: 1'b0, fate: KEEP_TAKEN,
                              exit_cycle: -1, take: -1};

// Accepted port samples of rail 0, with the frozen flag the edge checker uses
longint sample_ports[$];
bit sample_frozen[$];

always @(posedge clk)
  if (!rst_n) begin
    sample_ports.delete();
    sample_frozen.delete();
  end else if (err_valid[0] &&
               (sample_ports.size() == 0 || ended_cycle() - sample_ports[$] >= SAMPLE_DIV)) begin
    sample_ports.push_back(ended_cycle());
    sample_frozen.push_back(atr_frozen[0]);
    if (sample_ports.size() > 64) begin
      void'(sample_ports.pop_front());
      void'(sample_frozen.pop_front());
    end
  end

function automatic int first_port_from(longint from);
  foreach (sample_ports[k]) if (sample_ports[k] >= from) return k;
  return -1;
endfunction

// The checker compares a sample at the posedge that ends n+4, so the window is
// opened and closed at falling edges to stay clear of that evaluation.
task automatic judge_keep(keep_record_t record, bit light_entry);
  longint request = record.ack + 1;
  longint entry;
  longint exit_cycle;
  int take;
  int after_exit;
  bit flagged;
  while (ended_cycle() < request + 1) @(posedge clk);
  @(negedge clk);
  flagged = edges.keep_ignored_before(0);
  entry = atr_mon.last_entry[0];
  exit_cycle = atr_mon.last_exit[0];
  record.exit_cycle = (exit_cycle > entry) ? exit_cycle : -1;
  after_exit = (record.exit_cycle >= 0) ? first_port_from(record.exit_cycle - 1) : -1;
  record.duty = light_entry &&
      !(entry >= 0 && record.ack >= entry + 2 && (exit_cycle <= entry || record.ack < exit_cycle));

  // entry DUTY
  if (record.duty) begin
    automatic duty_t duty = vgv_model_pkg::phm_entry_duty(setup[0].min_on, setup[0].dead_rise,
                                                          setup[0].period);
    do begin
      take = first_port_from(request - 1);
      if (take < 0) @(negedge clk);
    end while (take < 0);
    record.take = sample_ports[take];
    request_last = record;
    if (vgv_model_pkg::phm_duty_mode(sample_frozen[take]) == vgv_model_pkg::FRAME_FROZEN) begin
      request_duties_cleared++;
      return;
    end
    request_entry_duties++;
    while (ended_cycle() < record.take + 1) @(posedge clk);
    @(negedge clk);
    edges.expect_preload(0, 1'b1, duty);
    while (ended_cycle() < record.take + 4) @(posedge clk);
    @(negedge clk);
    edges.preload_done(0);
    return;
  end

  // KEEP
  if (entry >= 0 && request >= entry + 2 && (exit_cycle <= entry || request < exit_cycle))
    record.fate = KEEP_IN_EVENT;
  else if (record.exit_cycle >= 0 && request >= record.exit_cycle &&
           (after_exit < 0 || sample_ports[after_exit] >= request - 1))
    record.fate = KEEP_AT_EXIT;
  else if (flagged) record.fate = KEEP_EVENT_PRELOAD;
  else begin
    do begin
      take = first_port_from(request - 1);
      if (take < 0) @(negedge clk);
    end while (take < 0);
    record.take = sample_ports[take];
    record.fate = sample_frozen[take] ? KEEP_CLEARED : KEEP_TAKEN;
  end
  request_fates[int'(record.fate)]++;
  request_last = record;
  if (record.fate != KEEP_TAKEN) return;
  while (ended_cycle() < record.take + 1) @(posedge clk);
  @(negedge clk);
  edges.expect_preload(0);
  while (ended_cycle() < record.take + 4) @(posedge clk);
  @(negedge clk);
  edges.preload_done(0);
endtask

initial
  forever begin
    @(posedge clk);
    if (!rst_n) begin
      request_count = 0;
      request_light = 1'b0;
      continue;
    end
    if (dut.table_if.ack[0] && dut.table_if.req[0]) begin
      automatic keep_record_t record;
      automatic bit keep;
      automatic bit light_entry;
      record.ack = ended_cycle();
      record.count = int'(dut.table_if.count[0]);
      record.light = dut.table_if.light[0];
      record.duty = 1'b0;
      record.fate = KEEP_TAKEN;
      record.exit_cycle = -1;
      record.take = -1;
      keep = (record.count != request_count || record.light != request_light) &&
          record.count != 0 && request_count != 0 && dut.rail_if.ss_done[0];
      light_entry = record.light && !request_light;
      request_count = record.count;
      request_light = record.light;
      if (keep && request_follow)
        fork
          judge_keep(record, light_entry);
        join_none
    end
  end

function automatic string signed_text(longint value);
  return (value < 0) ? $sformatf("- %0d", -value) : $sformatf("+ %0d", value);
endfunction

function automatic string fate_name(keep_fate_e fate);
  case (fate)
    KEEP_TAKEN: return "taken";
    KEEP_IN_EVENT: return "in the event";
    KEEP_AT_EXIT: return "at the exit";
    KEEP_EVENT_PRELOAD: return "after an event request";
    default: return "cleared";
  endcase
endfunction

// COMMON SET-UP
// Rail 0 alone in automatic mode down to one phase with the range set, light
// load as in the restart test and the engine armed.
task automatic wait_program(int dwell);
  rail_used = 2'b01;
  setup[0].ss_slew = LIGHT_SS_SLEW;
  prot_setup[0].latch_off = 1'b1;
  coefficients = range_coefficients(0, 8);
  atr_settings[0] = default_atr_setup();
  bring_up();
  arm_atr(0);
  order_enable[0] = 1'b1;
  active_mask[0] = setup[0].phases;
  pins.learn[0] = 1'b1;
  pins.allow_skips[0] = 1'b1;
  request_follow = 1'b1;
  program_phm(0, 1'b1, setup[0].n_max, 1, dwell, ADD_LEVEL, DROP_LEVEL);
  program_light(0, 1'b1, matched_de_ratio(0), LIGHT_ENTRY_LEVEL, LIGHT_EXIT_LEVEL);
  commit(0);
endtask

// TARGET WRITE IN THE WAIT FOR THE TABLE WITHOUT LIGHT LOAD
// The restart of the light-load restart test ends soft start with the light
// table applied, and 1.0 V is written between the regulate entry and the
// late preload request, by register or by fast-VID.
longint wait_edge23 = -1;

task automatic wait_target_frame();
  logic [15:0] data;
  wait_edge23 = -1;
  fork
    fvid_frame(0, 1, 16'(WAIT_TARGET), FVID_ACK, data);
    begin
      @(fvid.parity_edge);
      @(posedge clk);
      wait_edge23 = ended_cycle();
    end
  join
endtask

task automatic target_wait_case(string what, bit by_fvid);
  ref_t goal = ref_t'(WAIT_TARGET) << REF_FRAC_W;
  ref_t last_vref;
  longint step = longint'(setup[0].slew) * SLEW_UNIT;
  longint updates_expected;
  longint wrap;
  longint apply_expected;
  longint run_cycle;
  longint entry = -1;
  longint apply = -1;
  longint request;
  longint write_cycle = -1;
  longint arrival = -1;
  longint first_move = -1;
  longint reached = -1;
  longint start_pulse = -1;
  longint pgood_rise = -1;
  longint frame_start;
  longint limit;
  longint events_before;
  longint preloads_before = edges.start_preloads[0];
  int moves = 0;
  int odd_moves = 0;
  int hold_cycles = 0;
  int out_of_band = 0;
  int worst_error = 0;
  bit entry_light = 1'b0;
  bit frame_sent = 1'b0;
  bit regulating = 1'b0;
  bit pgood_lost = 1'b0;
  real v0;
  real lowest;
  real band_worst = 0.0;
  real sag_bound = near_target_bound(LIGHT_RESTART_AMPS);

  program_phm(0, 1'b1, setup[0].n_max, 1, WAIT_DWELL, ADD_LEVEL, DROP_LEVEL);
  commit(0);

  // fault just after a wrap, with the engine model armed for the OVP sample
  wrap = next_wrap(ended_cycle() + 64);
  apply_expected = wrap + longint'(setup[0].period);
  while (ended_cycle() < wrap + LIGHT_FAULT_AT - 1) @(posedge clk);
  release_loop_checks(0);
  faults_expected = 1'b1;
  exempt |= setup[0].phases;
  err_adc.offset_mv[0] = -400.0;
  limit = ended_cycle() + 200;
  while (dut.rail_if.run[0] && ended_cycle() < limit) @(posedge clk);
  err_adc.offset_mv[0] = 0.0;
  atr_mon.armed[0] = 1'b0;
  if (dut.rail_if.run[0]) begin
    tb_error({what, ": the over-voltage sample did not stop the rail"});
    return;
  end
  cycles(8);
  exempt &= ~setup[0].phases;
  edges.start(0, edge_config(0));

  // clear and restart
  while (ended_cycle() < wrap + LIGHT_CLEAR_AT) @(posedge clk);
  clear_faults(0);
  limit = ended_cycle() + 2000;
  while (!dut.rail_if.run[0] && ended_cycle() < limit) @(posedge clk);
  if (!dut.rail_if.run[0]) begin
    tb_error({what, ": the rail did not restart after the fault clear"});
    return;
  end
  run_cycle = ended_cycle();
  arm_at_boot[0] = 1'b1;
  events_before = atr_events();
  v0 = vout[0];
  if (v0 > real'(setup[0].boot_target) * 0.5e-3) v0 = real'(setup[0].boot_target) * 0.5e-3;
  lowest = vout[0];
  last_vref = vref_probe[0];
  slew_code[0] = setup[0].ss_slew;
  rail_timed[0] = 1'b1;
  frame_start = apply_expected - WAIT_LAND_LEAD - FVID_TARGET_DELAY - FVID_EDGE23_CYCLES;

  // watch until 30 us after the reference reaches the new target
  limit = run_cycle + longint'(300.0 * CYCLES_PER_US);
  forever begin
    automatic longint now;
    @(posedge clk);
    now = ended_cycle();
    if (by_fvid && !frame_sent && now >= frame_start) begin
      frame_sent = 1'b1;
      fork
        wait_target_frame();
      join_none
    end
    if (by_fvid && arrival < 0 && wait_edge23 >= 0) begin
      write_cycle = wait_edge23 + FVID_TARGET_DELAY - 1;
      arrival = wait_edge23 + FVID_TARGET_DELAY;
    end
    if (!by_fvid && write_cycle < 0 && psel && penable && pwrite &&
        paddr == rail_reg(0, R_TARGET)) begin
      write_cycle = now;
      arrival = now + 1;
    end
    if (!regulating && dut.rail_if.state[0] == RAIL_REGULATE) begin
      regulating = 1'b1;
      entry = now;
      entry_light = request_light;
      slew_code[0] = setup[0].slew;
      if (!by_fvid)
        fork
          wr(rail_reg(0, R_TARGET), 32'(WAIT_TARGET));
        join_none
    end
    if (apply < 0 && now > run_cycle && dut.table_if.ack[0] && dut.table_if.req[0]) apply = now;
    if (regulating && dut.rail_if.start[0] && start_pulse < 0) start_pulse = now;
    if (regulating && dut.rail_if.hold[0]) hold_cycles++;

    // reference moves after the write
    if (vref_probe[0] != last_vref) begin
      automatic longint move = longint'(vref_probe[0]) - longint'(last_vref);
      if (arrival >= 0 && now >= arrival) begin
        moves++;
        if (first_move < 0) first_move = now;
        if (vref_probe[0] == goal) begin
          if (reached < 0) reached = now;
          if (move > step || move <= 0) odd_moves++;
        end else if (move != step) odd_moves++;
      end
      last_vref = vref_probe[0];
    end

    // output and error samples
    if (regulating && err_valid[0]) begin
      automatic int size = int'(err_data[0]);
      if (size < 0) size = -size;
      if (size > worst_error) worst_error = size;
      if (size > pgood_band[0]) out_of_band++;
    end
    if (regulating && pgood[0] && pgood_rise < 0) pgood_rise = now;
    if (pgood_rise >= 0 && !pgood[0]) pgood_lost = 1'b1;
    if (!regulating || now <= entry + longint'(RESTART_HOLD_US * CYCLES_PER_US))
      if (vout[0] < lowest) lowest = vout[0];
    if (reached >= 0) begin
      automatic real after_us = real'(now - reached) / CYCLES_PER_US;
      automatic real off_mv = (vout[0] - real'(dac_code[0]) * 0.5e-3) * 1000.0;
      if (off_mv < 0.0) off_mv = -off_mv;
      if (after_us >= RESTART_BAND_FROM_US && off_mv > band_worst) band_worst = off_mv;
      if (after_us >= RESTART_BAND_TO_US) break;
    end
    if (now > limit) begin
      tb_error($sformatf("%s: the reference did not reach %0d within 300 us of the restart", what,
                         WAIT_TARGET));
      return;
    end
  end

  // the case: light table at the entry, the write between the entry and the request
  request = apply + 1;
  updates_expected = ((longint'(WAIT_TARGET - setup[0].boot_target) << REF_FRAC_W) + step - 1) / step;
  $display("%s: run wrap + %0d, regulate entry wrap + %0d with light flag %0d, table apply wrap + %0d, target write in wrap + %0d, late request wrap + %0d",
           what, run_cycle - wrap, entry - wrap, entry_light, apply - wrap, write_cycle - wrap,
           request - wrap);
  if (!entry_light) tb_error({what, ": soft start ended without the light table, so there was no wait"});
  if (apply != apply_expected || apply <= entry)
    tb_error($sformatf("%s: the table without light load applied at wrap + %0d, expected wrap + %0d after the entry",
                       what, apply - wrap, apply_expected - wrap));
  if (write_cycle < entry || arrival > request)
    tb_error($sformatf("%s: the target write (cycles %0d and %0d) is not in the wait from %0d to %0d",
                       what, write_cycle - wrap, arrival - wrap, entry - wrap, request - wrap));

  // late request, no hold, and the ramp at the programmed slew
  $display("%s: start request at request + %0d, hold high in %0d cycles, reference moved %0d cycles after the write (%0d moves, %0d off the step, %0d expected), reached the target %.2f us after it",
           what, start_pulse - request, hold_cycles, first_move - arrival, moves, odd_moves,
           updates_expected, real'(reached - arrival) / CYCLES_PER_US);
  if (start_pulse != request + 1 + longint'(vgv_model_pkg::START_DELAY))
    tb_error($sformatf("%s: late start request at request + %0d, expected + %0d", what,
                       start_pulse - request, 1 + vgv_model_pkg::START_DELAY));
  if (edges.start_preloads[0] == preloads_before)
    tb_error({what, ": the edge checker saw no start preload taken"});
  if (hold_cycles != 0)
    tb_error($sformatf("%s: integrator hold high in %0d cycles after a write in the wait", what,
                       hold_cycles));
  // The target register takes the write at the end of its arrival cycle, and
  // an update shows its move a cycle after it reads the register.
  if (first_move < arrival + 2 || first_move > arrival + 1 + SAMPLE_DIV)
    tb_error($sformatf("%s: the reference first moved %0d cycles after the write", what,
                       first_move - arrival));
  if (odd_moves != 0 || longint'(moves) != updates_expected)
    tb_error($sformatf("%s: %0d moves with %0d not one slew step, expected %0d steps of %0d",
                       what, moves, odd_moves, updates_expected, step));

  // engine, power good and output bounds
  $display("%s: largest error %0d mV (power-good band %0d), %0d samples outside, pgood %.2f us after the entry, %0d engine events, sag %.1f mV (bound %.0f), band %.2f mV from 20 to 30 us after the target",
           what, worst_error, pgood_band[0], out_of_band,
           (pgood_rise < 0) ? -1.0 : real'(pgood_rise - entry) / CYCLES_PER_US,
           atr_events() - events_before, (v0 - lowest) * 1000.0, sag_bound, band_worst);
  $display("MEASURE target in the light wait %s: error %0d mV (bound %0d), band %.2f mV (bound %.0f), engine events %0d",
           by_fvid ? string'("fast-VID") : string'("register"), worst_error, pgood_band[0],
           band_worst, RESTART_BAND_MV, atr_events() - events_before);
  if (ATR_EN && atr_events() != events_before)
    tb_error($sformatf("%s: the transient engine fired %0d times", what,
                       atr_events() - events_before));
  if (out_of_band != 0)
    tb_error($sformatf("%s: %0d error samples outside the power-good band, largest %0d mV", what,
                       out_of_band, worst_error));
  if (pgood_rise < 0 || real'(pgood_rise - entry) / CYCLES_PER_US > LIGHT_PGOOD_US)
    tb_error($sformatf("%s: pgood not up within %.0f us of regulate entry", what, LIGHT_PGOOD_US));
  if (pgood_lost) tb_error({what, ": pgood fell after it rose"});
  if (lowest < v0 - sag_bound * 1.0e-3)
    tb_error($sformatf("%s: output fell to %.4f V, more than %.0f mV below V0 %.4f V", what,
                       lowest, sag_bound, v0));
  if (band_worst > RESTART_BAND_MV)
    tb_error($sformatf("%s: output %.2f mV from the DAC code from 20 to 30 us after the target",
                       what, band_worst));

  edges.started(0);
  order_enable[0] = 1'b1;

  // back to light load at 6 A for the next case
  wr(rail_reg(0, R_TARGET), 32'(setup[0].boot_target));
  program_phm(0, 1'b1, setup[0].n_max, 1, WAIT_RESTORE_DWELL, ADD_LEVEL, DROP_LEVEL);
  commit(0);
  run_us(30.0);
  plant.set_load(0, LIGHT_LOW_AMPS, 2.0);
  wait_light_stat(1'b1, 300.0, {what, ", back at 2 A"});
  run_us(40.0);
  plant.set_load(0, LIGHT_RESTART_AMPS, 2.0);
  run_us(40.0);
endtask

task automatic test_light_target_wait();
  wait_program(WAIT_RESTORE_DWELL);
  plant.set_load(0, LIGHT_LOW_AMPS, 2.0);
  wait_light_stat(1'b1, 300.0, "at 2 A");
  run_us(40.0);
  plant.set_load(0, LIGHT_RESTART_AMPS, 2.0);
  run_us(40.0);
  wait_light_stat(1'b1, 1.0, "at 6 A in light load");
  target_wait_case("register write in the wait", 1'b0);
  wait_light_stat(1'b1, 1.0, "at 6 A in light load");
  target_wait_case("fast-VID write in the wait", 1'b1);
  check_atr_counters();
  $display("KEEP requests: %0d taken, %0d in an event, %0d at an exit, %0d cleared, %0d after an event request",
           request_fates[KEEP_TAKEN], request_fates[KEEP_IN_EVENT], request_fates[KEEP_AT_EXIT],
           request_fates[KEEP_CLEARED], request_fates[KEEP_EVENT_PRELOAD]);
  $display("DUTY requests at a light-load entry: %0d taken, %0d cleared by an event, duty %0d",
           request_entry_duties, request_duties_cleared,
           vgv_model_pkg::phm_entry_duty(setup[0].min_on, setup[0].dead_rise, setup[0].period));
  if (request_entry_duties == 0) tb_error("no light-load entry in regulate made a DUTY request");
endtask

// KEEP REQUEST AT THE END OF AN EVENT
// A step in light load fires the engine, which asks for the full count
// without light load, and that table applies at the first wrap at which it is
// ready. Error samples and wraps lie on fixed grids, so the table meets the
// window from the last cycle of the event to the first frame after it when
// the exit sample is the last one before the wrap. The entry sample is placed
// by whole samples around that point, from the event length of the last run,
// and each pass moves the sample grid by one cycle, so that the apply meets
// another cycle of the window.
task automatic keep_exit_run(string what, int shift, inout longint length, output bit hit,
                             output bit made, output longint position);
  longint wrap;
  longint last_grid;
  longint entry_target;
  longint entry;
  longint exit_cycle;
  longint limit;
  longint insertions = atr_mon.insertions[0];
  longint unloads = atr_mon.unloads[0];
  longint ack_before = request_last.ack;
  keep_record_t record;

  hit  = 1'b0;
  made = 1'b0;
  position = 0;
  wrap = next_wrap(ended_cycle() + 2 * longint'(setup[0].period));
  last_grid = sample_ports[$] + ((wrap - 1 - sample_ports[$]) / SAMPLE_DIV) * SAMPLE_DIV;
  entry_target = last_grid - length + longint'(shift) * SAMPLE_DIV;
  if (wrap - entry_target < EXIT_READY_MIN) begin
    $display("%s: shift %0d skipped, the entry would be %0d cycles before the wrap", what, shift,
             wrap - entry_target);
    return;
  end
  while (ended_cycle() < entry_target - 4) @(posedge clk);
  plant.set_load(0, EXIT_STEP_AMPS);

  // the event, and the fate of the KEEP request of the full-count table
  limit = ended_cycle() + 4000;
  while (atr_mon.insertions[0] == insertions && ended_cycle() < limit) @(posedge clk);
  entry = atr_mon.last_entry[0];
  while (atr_mon.last_exit[0] <= entry && ended_cycle() < limit) @(posedge clk);
  exit_cycle = atr_mon.last_exit[0];
  while ((request_last.ack == ack_before || request_last.ack < entry) && ended_cycle() < limit)
    @(posedge clk);
  record = request_last;
  if (atr_mon.insertions[0] == insertions || exit_cycle <= entry || record.ack < entry) begin
    tb_error({what, ": no insertion, no exit or no table after it"});
    plant.set_load(0, LIGHT_LOW_AMPS, EXIT_RELEASE_US);
    return;
  end
  made = 1'b1;
  hit = record.fate == KEEP_AT_EXIT;
  while (ended_cycle() < exit_cycle + SAMPLE_DIV) @(posedge clk);
  $display("%s: shift %0d, entry sample at wrap %s (placed at wrap %s), exit x at wrap %s, table of %0d phases with light flag %0d applied at x %s, first sample after the exit at x %s, KEEP %s",
           what, shift, signed_text(entry - wrap), signed_text(entry_target - wrap),
           signed_text(exit_cycle - wrap), record.count, record.light,
           signed_text(record.ack - exit_cycle),
           signed_text(sample_ports[first_port_from(exit_cycle - 1)] - exit_cycle),
           fate_name(record.fate));
  position = record.ack - exit_cycle;
  if (entry != entry_target)
    $display("%s: the entry came %0d cycles after the placed sample", what, entry - entry_target);
  if (record.count != member_count(0) || record.light)
    tb_error($sformatf("%s: the table after the insertion has %0d phases and light flag %0d",
                       what, record.count, record.light));
  length = exit_cycle - 2 - entry;

  // release after the handback has been checked, then back to light load
  while (ended_cycle() < entry + longint'(EXIT_HOLD_US * CYCLES_PER_US)) @(posedge clk);
  if (atr_mon.insertions[0] - insertions != 1 || atr_mon.unloads[0] != unloads)
    tb_error($sformatf("%s: %0d insertions and %0d unloads under the step, expected one insertion",
                       what, atr_mon.insertions[0] - insertions, atr_mon.unloads[0] - unloads));
  plant.set_load(0, LIGHT_LOW_AMPS, EXIT_RELEASE_US);
  run_us(EXIT_RELEASE_US + 1.0);
  wait_light_stat(1'b1, 300.0, {what, ", back in light load"});
  run_us(EXIT_REST_US);
endtask

// A sample one cycle late moves the grid without a stale window. The phase is
// changed at a falling edge, because at the rising edge that shows a sample the
// converter may already test the next cycle against it.
task automatic delay_sample_grid();
  do @(posedge clk); while (!err_valid[0]);
  @(negedge clk);
  err_adc.sample_phase[0] = (err_adc.sample_phase[0] + 1) % err_adc.sample_period[0];
  do @(posedge clk); while (!err_valid[0]);
  @(posedge clk);
endtask

task automatic test_light_keep_exit();
  longint length = EXIT_LENGTH_GUESS;
  longint position;
  int hits = 0;
  int runs = 0;
  int hit_at[int];
  string hit_list = "";
  bit hit;
  bit made;
  wait_program(EXIT_DWELL);
  plant.set_load(0, LIGHT_LOW_AMPS, 2.0);
  wait_light_stat(1'b1, 300.0, "at 2 A");
  run_us(EXIT_REST_US);

  // a first run, with the wrap two samples before the guessed exit, gives the length
  keep_exit_run("first step", 2, length, hit, made, position);
  for (int pass = 0; pass < EXIT_PASSES; pass++) begin
    if (pass > 0) delay_sample_grid();
    for (int k = 0; k < EXIT_SHIFTS; k++) begin
      automatic int shift = k - EXIT_SHIFTS / 2;
      keep_exit_run($sformatf("step %0d", pass * EXIT_SHIFTS + k + 1), shift, length, hit, made,
                    position);
      runs += int'(made);
      hits += int'(hit);
      if (hit) hit_at[int'(position)] = 1;
    end
  end
  for (int p = -1; p < int'(SAMPLE_DIV) - 1; p++)
    if (hit_at.exists(p)) hit_list = {hit_list, " ", signed_text(p)};
  $display("KEEP requests: %0d taken, %0d in an event, %0d at an exit, %0d cleared, %0d after an event request",
           request_fates[KEEP_TAKEN], request_fates[KEEP_IN_EVENT], request_fates[KEEP_AT_EXIT],
           request_fates[KEEP_CLEARED], request_fates[KEEP_EVENT_PRELOAD]);
  $display("DUTY requests at a light-load entry: %0d taken, %0d cleared by an event, duty %0d",
           request_entry_duties, request_duties_cleared,
           vgv_model_pkg::phm_entry_duty(setup[0].min_on, setup[0].dead_rise, setup[0].period));
  if (request_entry_duties == 0) tb_error("no light-load entry in regulate made a DUTY request");
  $display("MEASURE keep at an event exit: %0d of %0d steps applied the table from the last cycle of the event to the first frame after it",
           hits, runs);
  $display("applies at the exit, at x%s", hit_list);
  if (hits == 0)
    tb_error($sformatf("no step of %0d applied the full-count table at the end of its event", runs));

  plant.set_load(0, KEEP_BASE_AMPS, 2.0);
  run_us(60.0);
  check_regulation(2'b01, 10.0, ENTRY_BAND_MV, "after the steps");
  check_atr_counters();
endtask

`VGV_TEST(light_target_wait)
`VGV_TEST(light_keep_exit)
