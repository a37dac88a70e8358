// REGULATE ENTRY, RESTART NEAR TARGET AND SETTLING AFTER MOVES
// Bounds that the notes do not give are derived in the test plan (Tests).
localparam real ENTRY_BAND_MV = 6.0;  // regulation band of the reference note
localparam real ENTRY_SETTLE_US = 10.0;
localparam real ENTRY_WATCH_US = 30.0;
localparam int HOLD_R_LL = 154;  // 0.6 mOhm, 60 mV of droop for 100 A
localparam real HOLD_BASE_AMPS = 10.0;
localparam real HOLD_STEP_AMPS = 110.0;
localparam real HOLD_RAMP_US = 1.0;
localparam int HOLD_VID_STEP = 400;  // +200 mV
localparam int SS_FLOOR_STEP = 4096;  // s / 16 at ss_slew 20, the last 8 mV of soft start
localparam int HANDBACK_SAMPLES = 8;
localparam int HANDBACK_WINDOW = 26;
localparam real CUT_STAGE_LIMIT = 75.0;
localparam real CUT_PHASE_AMPS = 85.0;
localparam real CUT_SHORT_OHMS = 20.0e-6;

// COMMON START
// Reset and programming of rail 0 alone, with the engine armed at the end of
// soft start when asked. The rail is enabled by the caller.
task automatic entry_program(bit arm);
  rail_used = 2'b01;
  atr_settings[0] = default_atr_setup();
  for (int r = 0; r < NUM_RAILS; r++) slew_code[r] = SLEW_MAX;
  atr_bring_up();
  atr_mon.cfg[0] = atr_model_config(0, arm);
  arm_at_boot = arm ? 2'b01 : 2'b00;
  assign_phases();
  program_rail(0);
  program_prot_shadows(0);
  write_atr(0, arm);
  load_bank(0, 1, coefficients);
  wr(rail_reg(0, R_CMD), (32'b1 << CMD_COMMIT) | (32'b1 << CMD_SWAP));
  bank_active[0] = 1'b1;
  wait_not_pending(0);
  load_bank(0, 0, coefficients);
endtask

task automatic entry_enable();
  slew_code[0]  = (setup[0].ss_slew > setup[0].slew) ? setup[0].ss_slew : setup[0].slew;
  rail_timed[0] = 1'b1;
  enable_rail(0);
endtask

// First cycle of regulate: soft start ends with the update that lands the
// reference on the boot target.
task automatic wait_regulate_entry(real timeout_us, output longint entry);
  ref_t goal = ref_t'(setup[0].boot_target) << REF_FRAC_W;
  longint limit = ended_cycle() + longint'(timeout_us * CYCLES_PER_US);
  entry = -1;
  while (ended_cycle() < limit) begin
    @(posedge clk);
    if (dut.rail_if.run[0] && vref_probe[0] == goal) begin
      entry = ended_cycle();
      return;
    end
  end
  tb_error($sformatf("rail 0 not in regulate %.0f us after the enable", timeout_us));
endtask

function automatic longint atr_events();
  return atr_mon.insertions[0] + atr_mon.unloads[0];
endfunction

// Time after which the output stays within the band of the DAC code, over a
// window that starts now
task automatic settle_time(real window_us, output real settle_us, output real worst_mv);
  longint start = ended_cycle();
  longint last_out = start;
  worst_mv = 0.0;
  repeat (int'(window_us * CYCLES_PER_US)) begin
    automatic real off_mv;
    @(posedge clk);
    off_mv = (vout[0] - real'(dac_code[0]) * 0.5e-3) * 1000.0;
    if (off_mv < 0.0) off_mv = -off_mv;
    if (off_mv > ENTRY_BAND_MV) last_out = ended_cycle();
    if (off_mv > worst_mv) worst_mv = off_mv;
  end
  settle_us = real'(last_out - start) / CYCLES_PER_US;
endtask

// A target move must not fire the engine, and the output must be back in the
// band within the settle time.
task automatic judge_move(string what, longint events_before, real window_us);
  real settle_us;
  real worst_mv;
  settle_time(window_us, settle_us, worst_mv);
  $display("%s: settled within %.1f mV after %.2f us (bound %.1f us), largest offset %.1f mV, %0d engine events",
           what, ENTRY_BAND_MV, settle_us, ENTRY_SETTLE_US, worst_mv,
           atr_events() - events_before);
  if (ATR_EN && atr_events() != events_before)
    tb_error($sformatf("%s: the transient engine fired %0d times on a slew-limited move", what,
                       atr_events() - events_before));
  if (settle_us > ENTRY_SETTLE_US)
    tb_error($sformatf("%s: output outside %.1f mV of the DAC code until %.2f us after the move, bound %.1f us",
                       what, ENTRY_BAND_MV, settle_us, ENTRY_SETTLE_US));
endtask

// LOAD-LINE AND FAST-VID STEPS IN THE INTEGRATOR HOLD
task automatic load_line_step(string what);
  longint events = atr_events();
  int dac_before = int'(dac_code[0]);
  plant.set_load(0, HOLD_STEP_AMPS, HOLD_RAMP_US);
  run_us(HOLD_RAMP_US + 0.5);
  judge_move(what, events, ENTRY_WATCH_US);
  $display("%s: DAC code moved by %.1f mV", what, real'(int'(dac_code[0]) - dac_before) * 0.5);
  check_load_line(0);
endtask

task automatic fast_vid_step(string what, int target);
  logic [15:0] data;
  longint events = atr_events();
  ref_t goal = ref_t'(target) << REF_FRAC_W;
  longint limit;
  slew_code[0] = SLEW_MAX;
  fvid_frame(0, 2, 16'(target), FVID_ACK, data);
  limit = ended_cycle() + longint'(20.0 * CYCLES_PER_US);
  while (vref_probe[0] != goal && ended_cycle() < limit) @(posedge clk);
  if (vref_probe[0] != goal) tb_error($sformatf("%s: the reference did not reach %0d", what, target));
  judge_move(what, events, ENTRY_WATCH_US);
endtask

task automatic restart_rail();
  bit reached;
  atr_mon.armed[0] = 1'b0;
  order_enable[0] = 1'b0;
  rail_timed[0] = 1'b0;
  strict_changes = 1'b0;
  slew_code[0] = SLEW_MAX;
  disable_rail(0);
  wait_state(0, RAIL_OFF, 200.0, reached);
  if (!reached) tb_error("rail 0 did not stop");
  arm_at_boot[0] = 1'b1;
  rail_timed[0] = 1'b1;
  enable_rail(0);
endtask

task automatic test_move_settle();
  longint entry;
  logic [15:0] data;
  bit seen;
  setup[0].r_ll = HOLD_R_LL;
  entry_program(1'b1);
  plant.set_load(0, HOLD_BASE_AMPS);
  entry_enable();

  // load-line step 0.5 us after regulate entry, then the same step after the hold
  wait_regulate_entry(300.0, entry);
  slew_code[0] = setup[0].slew;
  while (ended_cycle() < entry + longint'(0.5 * CYCLES_PER_US)) @(posedge clk);
  load_line_step("load-line step 0.5 us after regulate");
  edges.started(0);
  order_enable[0] = 1'b1;
  plant.set_load(0, HOLD_BASE_AMPS, HOLD_RAMP_US);
  run_us(40.0);
  load_line_step("load-line step after the hold");
  plant.set_load(0, HOLD_BASE_AMPS, HOLD_RAMP_US);
  run_us(40.0);

  // fast-VID step at power good after a restart, then the same step after the hold
  restart_rail();
  wait_regulate_entry(300.0, entry);
  slew_code[0] = setup[0].slew;
  wait_pgood(0, 20.0, seen);
  if (!seen) tb_error("pgood[0] did not rise after the restart");
  $display("power good %.2f us after regulate entry",
           real'(ended_cycle() - entry) / CYCLES_PER_US);
  fast_vid_step("fast-VID +200 mV at power good", setup[0].boot_target + HOLD_VID_STEP);
  edges.started(0);
  fvid_frame(0, 2, 16'(setup[0].boot_target), FVID_ACK, data);
  run_us(40.0);
  fast_vid_step("fast-VID +200 mV after the hold", setup[0].boot_target + HOLD_VID_STEP);
  slew_code[0] = setup[0].slew;
  run_us(20.0);
  check_regulation(2'b01, 10.0, ENTRY_BAND_MV, "after the steps");
  check_atr_counters();
endtask

// RESTART NEAR THE BOOT TARGET UNDER LOAD
// The note gives the sag bound at 0, 60 and 120 A; between them it is
// interpolated linearly.
function automatic real near_target_bound(real amps);
  if (amps <= 60.0) return 10.0 + 30.0 * amps / 60.0;
  return 40.0 + 30.0 * (amps - 60.0) / 60.0;
endfunction

// Measured output of the rail in the cycle before run rises after the off
// time, as the soft-start request flag sees it
task automatic watch_restart_output(output int measured);
  dac_t history[3] = '{default: '0};
  err_t sample = '0;
  measured = -1;
  wait (!dut.rail_if.run[0]);
  forever begin
    @(posedge clk);
    if (dut.rail_if.run[0]) break;
    if (err_valid[0]) sample = err_data[0];
    history[2] = history[1];
    history[1] = history[0];
    history[0] = vgv_model_pkg::vout_code(dac_code[0], sample);
  end
  measured = int'(history[1]);
endtask

task automatic test_restart_near_target();
  real loads[3] = '{20.0, 8.0, 4.0};
  int measured;
  int near = 0;
  bring_up();
  order_enable   = rail_used;
  strict_changes = 1'b1;
  prot_setup[0].hiccup_time = RESTART_HICCUP;
  program_prot(0);
  for (int r = 0; r < NUM_RAILS; r++) if (rail_used[r]) plant.set_load(r, 30.0, 2.0);
  run_us(20.0);
  for (int k = 0; k < 3; k++) begin
    fork
      restart_case(0, loads[k], near_target_bound(loads[k]), k);
      watch_restart_output(measured);
    join
    $display("restart at %.0f A: output %0d codes at run, boot target %0d, sag bound %.0f mV",
             loads[k], measured, setup[0].boot_target, near_target_bound(loads[k]));
    if (measured + 16 >= setup[0].boot_target) near++;
  end
  if (near == 0)
    tb_error("no restart found its output within 16 codes of the boot target, so the case was not run");
  plant.set_load(0, 30.0, 2.0);
  run_us(40.0);
  check_regulation(rail_used, 10.0, RESTART_BAND_MV, "after the restarts");
endtask

// SOFT START INTO A SHORT WITH THE CBC SHUTDOWN OFF
// The short holds every phase current above the stage limit, so the stage flag
// is high at every leading edge and no pulse reaches the pins.
task automatic test_start_into_short();
  longint run_cycle;
  longint down_cycle = -1;
  longint limit;
  longint bound;
  logic [31:0] stat;
  int cause;
  fault_e cause_code;
  prot_setup[0].cbc_count = 0;
  prot_setup[0].latch_off = 1'b1;
  entry_program(1'b0);
  wait_vin_known();
  faults_expected = 1'b1;
  exempt |= setup[0].phases;
  for (int p = 0; p < NUM_PHASES; p++)
    if (setup[0].phases[p]) stage.limit_amps[p] = CUT_STAGE_LIMIT;
  plant.preset(0, 0.0, CUT_PHASE_AMPS * real'($countones(setup[0].phases)));
  short_rail(0, CUT_SHORT_OHMS, 0.0);
  protection.stopping[0] = 1'b0;
  rail_timed[0] = 1'b1;
  slew_code[0] = setup[0].ss_slew;
  wr(rail_reg(0, R_CTRL), 32'b1);

  limit = ended_cycle() + longint'(20.0 * CYCLES_PER_US);
  while (!dut.rail_if.run[0] && ended_cycle() < limit) @(posedge clk);
  if (!dut.rail_if.run[0]) begin
    tb_error("rail 0 did not start");
    return;
  end
  run_cycle = ended_cycle();
  bound = 2 * longint'(setup[0].period) + 64;

  limit = run_cycle + longint'(200.0 * CYCLES_PER_US);
  while (dut.rail_if.run[0] && ended_cycle() < limit) @(posedge clk);
  if (!dut.rail_if.run[0]) down_cycle = ended_cycle();
  rail_timed[0] = 1'b0;
  slew_code[0] = SLEW_MAX;
  read_prot_stat(0, stat);
  cause = int'(stat[3:0]);
  cause_code = fault_e'(stat[3:0]);
  $display("soft start into a short: rail down %0d cycles after run rose (bound %0d), cause %s, phase 0 at %.1f A",
           (down_cycle < 0) ? -1 : down_cycle - run_cycle, bound, cause_code.name(),
           phase_current[0]);
  if (down_cycle < 0) tb_error("rail 0 ran into the short for 200 us without a shutdown");
  else if (down_cycle - run_cycle > bound)
    tb_error($sformatf("rail 0 went down %0d cycles after run rose, bound %0d", down_cycle - run_cycle,
                       bound));
  if (cause != int'(FAULT_OCP) && cause != int'(FAULT_TOCP))
    tb_error($sformatf("shutdown cause %0d, expected averaged or total OCP", cause));

  // latched: every phase stays off
  run_us(10.0);
  for (int p = 0; p < NUM_PHASES; p++)
    if (setup[0].phases[p] && pwm_cmd[p] != PWM_TRI) tb_error($sformatf("phase %0d switches while latched", p));
endtask

// TRANSIENT EVENT RIGHT AFTER REGULATE ENTRY
// Readings of the compensator after the event: the state that the edge
// checker holds after the last frozen frame, and the same with the integrator
// at the start preload duty.
typedef struct {
  vgv_model_pkg::comp_state_t state;
  time_t ontime;
} handback_step_t;

function automatic handback_step_t handback_frame(vgv_model_pkg::comp_state_t state, err_t err,
                                                  rail_cfg_t cfg);
  coef_bank_t bank = cfg.bank[cfg.bank_sel];
  vgv_model_pkg::comp_fast_t fast;
  vgv_model_pkg::comp_frame_t frame;
  handback_step_t step;
  fast = vgv_model_pkg::comp_fast(state, err, bank, cfg.pwm.period, cfg.pwm);
  frame = vgv_model_pkg::comp_frame(state, err, bank, vgv_model_pkg::FRAME_NORMAL, fast.flag_hi,
                                    fast.flag_lo, '0, cfg.limits, 1'b1);
  step.state = frame.next;
  step.ontime = vgv_model_pkg::edge_value(fast.ontime, '0, fast.max_on,
                                          vgv_model_pkg::edge_min(cfg.pwm));
  return step;
endfunction

function automatic real magnitude(real value);
  return (value < 0.0) ? -value : value;
endfunction

function automatic vgv_model_pkg::comp_state_t with_integrator(vgv_model_pkg::comp_state_t state,
                                                               duty_t duty, rail_cfg_t cfg);
  vgv_model_pkg::int_decision_e decision;
  state.integ = vgv_model_pkg::int_bound(vgv_model_pkg::wide_t'(duty) <<< 16, cfg.limits,
                                         decision);
  state.sum = vgv_model_pkg::sat_bits(state.integ + state.pd_rest, vgv_model_pkg::INT_W);
  return state;
endfunction

task automatic check_handback(longint entry, output real worst_excess);
  rail_cfg_t cfg = edge_config(0);
  vgv_model_pkg::comp_state_t readings[$];
  longint limit = entry + 4000;
  longint last_port = -100;
  longint event_port;
  bit frozen_seen = 1'b0;
  real tolerance = 1.0;
  real excess[];
  int phase = 0;
  worst_excess = 0.0;
  while (!setup[0].phases[phase]) phase++;

  // the event, within the window after the entry
  while (atr_mon.last_entry[0] < entry - 8 && ended_cycle() < entry + 64) @(posedge clk);
  event_port = atr_mon.last_entry[0];
  if (event_port < entry - 8 || event_port + 2 - entry > HANDBACK_WINDOW) begin
    tb_error($sformatf("no transient event within %0d cycles of regulate entry (last entry at %0d, regulate %0d)",
                       HANDBACK_WINDOW, event_port, entry));
    return;
  end
  $display("insertion begins %0d cycles after regulate entry", event_port + 2 - entry);

  // first sample after the event
  forever begin
    @(posedge clk);
    if (ended_cycle() > limit) begin
      tb_error("the event did not end");
      return;
    end
    if (!err_valid[0] || ended_cycle() - last_port < SAMPLE_DIV) continue;
    last_port = ended_cycle();
    if (atr_frozen[0]) frozen_seen = 1'b1;
    else if (frozen_seen) break;
  end
  for (int k = 0; k < edges.candidates[0].size(); k++)
  if (edges.candidates[0][k].running) begin
    readings.push_back(edges.candidates[0][k].state);
    readings.push_back(with_integrator(edges.candidates[0][k].state, edges.start_value[0], cfg));
  end
  if (readings.size() == 0) begin
    worst_excess = 1.0e9;
    tb_error("the edge checker holds no running reading at the handback");
    return;
  end

  // every on-time against each reading, with the integral steps as slack; one
  // reading must hold for the whole sequence
  excess = new[readings.size()];
  foreach (excess[j]) excess[j] = 0.0;
  for (int k = 0; k < HANDBACK_SAMPLES; k++) begin
    automatic err_t err = err_data[0];
    automatic longint port = ended_cycle();
    automatic time_t expected[$];
    if (k > 0) begin
      do @(posedge clk); while (!err_valid[0] || ended_cycle() - last_port < SAMPLE_DIV);
      last_port = ended_cycle();
      port = last_port;
      err = err_data[0];
      if (atr_frozen[0]) break;
    end
    foreach (readings[j]) begin
      automatic handback_step_t step = handback_frame(readings[j], err, cfg);
      readings[j] = step.state;
      expected.push_back(step.ontime);
    end
    tolerance += real'(setup[0].period) * magnitude(real'(cfg.bank[cfg.bank_sel].ki) * real'(err)) /
        524288.0;
    while (ended_cycle() < port + 4) @(posedge clk);
    foreach (expected[j]) begin
      automatic real distance = magnitude(real'(edge_probe[phase]) - real'(expected[j]));
      if (distance - tolerance > excess[j]) excess[j] = distance - tolerance;
    end
    $display("handback sample %0d (error %0d mV): edge %0d, integrator of entry %0d, of the preload %0d, slack %.1f",
             k, int'(err), edge_probe[phase], expected[0], expected[1], tolerance);
  end
  worst_excess = excess[0];
  foreach (excess[j]) if (excess[j] < worst_excess) worst_excess = excess[j];
endtask

task automatic test_atr_regulate_entry();
  ref_t goal;
  longint entry;
  longint insertions;
  longint unloads;
  real excess;
  entry_program(1'b1);
  plant.set_load(0, 20.0);
  entry_enable();
  goal = ref_t'(setup[0].boot_target) << REF_FRAC_W;

  // step four updates ahead of the regulate entry, so that the first armed
  // sample is already past the insertion level
  forever begin
    @(posedge clk);
    if (dut.rail_if.run[0] && vref_probe[0] < goal &&
        goal - vref_probe[0] <= ref_t'(4 * SS_FLOOR_STEP))
      break;
  end
  insertions = atr_mon.insertions[0];
  unloads = atr_mon.unloads[0];
  plant.set_load(0, 270.0);
  wait_regulate_entry(5.0, entry);
  check_handback(entry, excess);
  $display("handback after an event %0d cycles into regulate: largest excess %.1f fine steps",
           atr_mon.last_entry[0] + 2 - entry, excess);
  if (excess > 0.0)
    tb_error($sformatf("handback bump of %.1f fine steps beyond the handback rule", excess));
  edges.started(0);
  slew_code[0] = setup[0].slew;
  order_enable[0] = 1'b1;
  run_us(40.0);
  if (atr_mon.insertions[0] - insertions != 1 || atr_mon.unloads[0] != unloads)
    tb_error($sformatf("%0d insertions and %0d unloads after the step, expected one insertion",
                       atr_mon.insertions[0] - insertions, atr_mon.unloads[0] - unloads));
  run_us(20.0);
  check_regulation(2'b01, 10.0, 8.0, "after the step");
  check_atr_counters();
endtask

`VGV_TEST(move_settle)
`VGV_TEST(restart_near_target)
`VGV_TEST(start_into_short)
`VGV_TEST(atr_regulate_entry)
