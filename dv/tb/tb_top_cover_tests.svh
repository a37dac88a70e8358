// PHASE MANAGER PROBES
// Ports of the bound cover module of rail 0, which give the wrap grid and the
// cycle of every applied table.
logic       phm_wrap;
logic       phm_table_ack;
phase_cnt_t phm_table_count;
phase_cnt_t phm_count;
logic       phm_atr_active;

assign phm_wrap        = dut.u_phm.g_rail[0].g_on.u_rail.u_rail_cover.wrap;
assign phm_table_ack   = dut.u_phm.g_rail[0].g_on.u_rail.u_rail_cover.table_ack;
assign phm_table_count = dut.u_phm.g_rail[0].g_on.u_rail.u_rail_cover.table_count;
assign phm_count       = dut.u_phm.g_rail[0].g_on.u_rail.u_rail_cover.count_q;
assign phm_atr_active  = dut.u_phm.g_rail[0].g_on.u_rail.u_rail_cover.atr_active;

bit     phm_watch = 1'b0;
longint phm_wraps            [$];
longint phm_drops            [$];  // cycles of applied tables that lower the count
int     phm_active_wraps = 0;

always @(posedge clk)
  if (phm_watch) begin
    if (phm_wrap) phm_wraps.push_back(ended_cycle());
    if (phm_wrap && phm_atr_active) phm_active_wraps++;
    if (phm_table_ack && phm_table_count < phm_count) phm_drops.push_back(ended_cycle());
  end

function automatic longint wrap_after(longint cycle, int skip = 0);
  foreach (phm_wraps[k])
  if (phm_wraps[k] > cycle) return (k + skip < phm_wraps.size()) ? phm_wraps[k+skip] : -1;
  return -1;
endfunction

function automatic longint drop_after(longint cycle);
  foreach (phm_drops[k]) if (phm_drops[k] > cycle) return phm_drops[k];
  return -1;
endfunction

// DROP DUE DURING AN UNLOAD EVENT
// The rail holds 150 A on eight phases with a drop level of 27.5 A, so the
// drops to seven and six phases are due. The release to 5 A follows the
// first applied drop at once. The dwell of two wraps then completes inside
// the unload event, and the drop must wait for the first wrap after the event
// and apply at the wrap after that. Without the engine it applies at the wrap
// after the dwell.
localparam int DROP_DWELL = 2;

task automatic test_cover_drop_in_unload();
  vgv_model_pkg::phm_limits_t limits;
  phm_status_t status;
  longint first_drop;
  longint entry = -1;
  longint finish = -1;
  longint dwell_wrap;
  longint decision;
  longint expected;
  longint seen;
  int active_before;
  int period = setup[0].period;

  phm_settings[0] = default_phm_setup();
  phm_settings[0].dwell = DROP_DWELL;
  phm_settings[0].drop_level = 220;
  ramp_user_setup(0);
  atr_settings[0].max_time  = 4000;
  atr_settings[0].exit_band = 2;
  bring_up();
  ramp_user_start();
  plant.set_load(0, 150.0, 2.0);
  if (ATR_EN) arm_atr(0);
  run_us(30.0);

  // the stimulus must hold a drop at seven phases with the trim residue
  limits = vgv_model_pkg::phm_limits(setup[0].n_max, phm_settings[0].n_min, member_count(0));
  if (!vgv_model_pkg::phm_drop_due(
          int'(150.0 * 1.03 / 0.125), 7, phm_settings[0].drop_level, limits
      ))
    tb_error("150 A is not a due drop at seven phases");

  // first drop, then the release
  phm_watch = 1'b1;
  start_auto(0);
  for (int k = 0; k < 40 * 320 && phm_drops.size() == 0; k++) @(posedge clk);
  if (phm_drops.size() == 0) begin
    tb_error("no drop applied within 40 us of automatic mode at 150 A");
    return;
  end
  first_drop = phm_drops[0];
  plant.set_load(0, 5.0);
  active_before = phm_active_wraps;

  if (ATR_EN) begin
    for (int k = 0; k < 640 && !atr_in_event[0]; k++) @(posedge clk);
    if (!atr_in_event[0] || atr_mon.last_kind[0] != vgv_model_pkg::ATR_UNLOAD) begin
      tb_error("the release did not start an unload event");
      return;
    end
    entry = ended_cycle();
    while (atr_in_event[0]) @(posedge clk);
    finish = ended_cycle();
  end
  cycles(4 * period);

  // apply wrap from the dwell rule and the event window
  dwell_wrap = wrap_after(first_drop + 2, DROP_DWELL - 1);
  decision   = dwell_wrap;
  if (ATR_EN && dwell_wrap >= entry && dwell_wrap < finish) decision = wrap_after(finish - 1);
  expected = wrap_after(decision);
  seen = drop_after(first_drop);
  $display("drop in unload: first drop %0d, event %0d to %0d, dwell wrap %0d, decision %0d",
           first_drop, entry, finish, dwell_wrap, decision);
  $display(
      "drop in unload: next drop expected at %0d, seen at %0d, %0d wraps with the engine active",
      expected, seen, phm_active_wraps - active_before);
  if (ATR_EN && !(dwell_wrap >= entry && dwell_wrap < finish))
    tb_error("the dwell did not complete inside the unload event");
  if (ATR_EN && seen >= entry && seen < finish)
    tb_error($sformatf("a drop applied at %0d inside the unload event", seen));
  if (expected < 0 || seen < 0 || seen < expected - 2 || seen > expected + 2)
    tb_error($sformatf("second drop at %0d, expected at the wrap of %0d", seen, expected));
  read_phm(0, status);
  if (status.count != member_count(0) - 2 && status.count != member_count(0) - 3)
    tb_error($sformatf("%0d phases after the second drop and at most one more", status.count));

  // the rail settles at the lowest count with the firing order intact
  run_us(100.0);
  phm_watch = 1'b0;
  check_count(0, 5.0, "after the unload");
  check_regulation(2'b01, 10.0, 8.0, "after the unload");
  if (ATR_EN) check_atr_counters();
endtask

// STOP FROM SOFT START
// A rail disabled halfway through its soft start enters stop, and the
// reference falls from where it is at ss_slew, one step every eighth cycle,
// until it reaches 0 or a falling update pauses. The rail is then off and
// its phases are tri-stated.
task automatic softstart_stop(int rail);
  bit reached;
  ref_t previous;
  longint last_update;
  int updates = 0;
  int waited = 0;
  logic [31:0] status;
  int state;
  int half = setup[rail].boot_target / 2;
  int samples[2] = '{0, 0};  // last two error samples, newest first
  vgv_model_pkg::wide_t step = vgv_model_pkg::ramp_step_size(setup[rail].ss_slew);

  // normal stop from regulate
  order_enable[rail] = 1'b0;
  rail_timed[rail] = 1'b0;
  strict_changes = 1'b0;
  slew_code[rail] = SLEW_MAX;
  plant.set_load(rail, 20.0, 1.0);
  disable_rail(rail);
  wait_state(rail, RAIL_OFF, 200.0, reached);
  if (!reached) begin
    tb_error($sformatf("rail %0d not off 200 us after the first disable", rail));
    return;
  end
  run_us(5.0);

  // restart, then disable at half the boot target
  enable_rail(rail);
  while (waited < 200 * 320 &&
         !(dut.u_ref.state_q[rail] == RAIL_SOFTSTART && vref_probe[rail] >= ref_t'(half) << REF_FRAC_W)) begin
    @(posedge clk);
    waited++;
  end
  if (dut.u_ref.state_q[rail] != RAIL_SOFTSTART) begin
    tb_error($sformatf("rail %0d not in soft start at half its boot target", rail));
    return;
  end
  disable_rail(rail);
  for (int k = 0; k < 64 && dut.u_ref.state_q[rail] == RAIL_SOFTSTART; k++) @(posedge clk);
  if (dut.u_ref.state_q[rail] != RAIL_STOP) begin
    tb_error($sformatf(
             "rail %0d left soft start for state %s, not stop", rail, dut.u_ref.state_q[rail].name()
             ));
    return;
  end

  // reference ramp of the stop against the model step
  previous = vref_probe[rail];
  last_update = -1;
  while (dut.u_ref.state_q[rail] == RAIL_STOP && waited < 400 * 320) begin
    @(posedge clk);
    waited++;
    if (err_valid[rail]) begin
      samples[1] = samples[0];
      samples[0] = int'($signed(err_data[rail]));
    end
    if (vref_probe[rail] == previous) continue;
    if (vref_probe[rail] != vgv_model_pkg::ramp_toward(previous, '0, step))
      tb_error($sformatf(
               "rail %0d stop moved the reference from %0d to %0d, step %0d",
               rail,
               previous,
               vref_probe[rail],
               step
               ));
    if (last_update >= 0 && ended_cycle() - last_update != 8)
      tb_error($sformatf("rail %0d stop updates %0d cycles apart", rail, ended_cycle() - last_update
               ));
    last_update = ended_cycle();
    previous = vref_probe[rail];
    updates++;
  end
  $display(
      "rail %0d stop from soft start: %0d updates, reference left at %0d, vout %.4f V, errors %0d %0d mV",
      rail, updates, vref_probe[rail] >> REF_FRAC_W, vout[rail], samples[0], samples[1]);
  if (dut.u_ref.state_q[rail] != RAIL_OFF)
    tb_error($sformatf("rail %0d in state %s after its stop", rail, dut.u_ref.state_q[rail].name()
             ));
  if (updates == 0) tb_error($sformatf("rail %0d stop never moved the reference", rail));
  // the sample register may hold either of the last two samples
  if (vref_probe[rail] != '0 && samples[0] > vgv_model_pkg::PAUSE_ERR &&
      samples[1] > vgv_model_pkg::PAUSE_ERR)
    tb_error($sformatf(
             "rail %0d stop ended at reference %0d with errors %0d and %0d mV",
             rail,
             vref_probe[rail] >> REF_FRAC_W,
             samples[0],
             samples[1]
             ));

  // gates safe once off
  run_us(3.0);
  read_state(rail, state, status);
  if (state != int'(RAIL_OFF))
    tb_error($sformatf("rail %0d STATUS state %0d, not off", rail, state));
  for (int p = 0; p < NUM_PHASES; p++)
    if (setup[rail].phases[p] && pwm_cmd[p] != PWM_TRI)
      tb_error($sformatf("phase %0d drives %s while rail %0d is off", p, pwm_cmd[p].name(), rail));

  // a later enable still reaches regulation
  enable_rail(rail);
  wait_regulate(rail, 200.0);
  slew_code[rail] = setup[rail].slew;
  edges.started(rail);
  run_us(80.0);
  check_regulation(rail_used, 10.0, 8.0, $sformatf("rail %0d after the restart", rail));
endtask

task automatic test_cover_softstart_stop();
  bring_up();
  for (int r = 0; r < NUM_RAILS; r++) if (rail_used[r]) softstart_stop(r);
endtask

// FAULT DURING AN ORDERED STOP
// A full-scale sample early in the stop, with OVP_LEVEL at 0.9 V, trips OVP
// through the level compare on the lower bound of the output (DAC code plus
// 512). The rail goes to fault with one log entry, and because it is no longer
// enabled it goes to off after the hiccup off time and stays there.
task automatic stop_fault(int rail);
  bit reached;
  logic [31:0] status;
  int state;
  int waited = 0;
  int high_phases = 0;

  plant.set_load(rail, 20.0, 1.0);
  run_us(20.0);
  release_loop_checks(rail);
  faults_expected = 1'b1;
  exempt |= setup[rail].phases;
  prot_setup[rail].ovp_level   = 1800;
  prot_setup[rail].hiccup_time = 40;
  program_prot(rail);
  empty_log();
  clear_faults(rail);

  disable_rail(rail);
  for (int k = 0; k < 64 && dut.u_ref.state_q[rail] != RAIL_STOP; k++) @(posedge clk);
  if (dut.u_ref.state_q[rail] != RAIL_STOP) begin
    tb_error($sformatf("rail %0d did not enter stop after the disable", rail));
    return;
  end
  run_us(1.0);
  if (dut.u_ref.state_q[rail] != RAIL_STOP || dac_code[rail] <= 1800 - 512)
    tb_error(
        $sformatf(
        "rail %0d left stop or DAC %0d too low for the lower bound to trip", rail, dac_code[rail]));

  // full-scale sample in stop
  err_adc.offset_mv[rail] = -400.0;
  while (waited < 64 && dut.u_ref.state_q[rail] == RAIL_STOP) begin
    @(posedge clk);
    waited++;
  end
  err_adc.offset_mv[rail] = 0.0;
  if (dut.u_ref.state_q[rail] != RAIL_FAULT) begin
    tb_error($sformatf(
             "rail %0d in state %s after a full-scale sample in stop",
             rail,
             dut.u_ref.state_q[rail].name()
             ));
    return;
  end
  cycles(16);
  if (pgood[rail]) tb_error($sformatf("pgood[%0d] high after the fault in stop", rail));
  if (!alert_oe) tb_error("alert_oe not asserted after the fault in stop");
  for (int p = 0; p < NUM_PHASES; p++)
    if (setup[rail].phases[p] && pwm_cmd[p] != PWM_TRI)
      tb_error($sformatf("phase %0d drives %s after OVP in stop", p, pwm_cmd[p].name()));
  expect_prot_stat(rail, int'(FAULT_OVP), 1'b0, int'(FAULT_OVP), "fault in stop");

  // off after the hiccup, no restart while disabled
  wait_state(rail, RAIL_OFF, 300.0, reached);
  if (!reached) tb_error($sformatf("rail %0d did not reach off after the hiccup", rail));
  run_us(20.0);
  read_state(rail, state, status);
  if (state != int'(RAIL_OFF))
    tb_error($sformatf("disabled rail %0d left off for state %0d", rail, state));
  for (int p = 0; p < NUM_PHASES; p++)
    if (setup[rail].phases[p] && pwm_cmd[p] == PWM_HIGH) high_phases++;
  if (high_phases != 0)
    tb_error($sformatf("%0d phases high on the disabled rail %0d", high_phases, rail));
  clear_faults(rail);
  cycles(4);
  expect_log('{int'(FAULT_OVP)}, '{rail}, "fault in stop");

  // restore and restart
  exempt &= ~setup[rail].phases;
  prot_setup[rail] = default_prot_setup();
  program_prot(rail);
  enable_rail(rail);
  wait_regulate(rail, 200.0);
  slew_code[rail] = setup[rail].slew;
  edges.started(rail);
  run_us(80.0);
  check_regulation(rail_used, 10.0, 8.0, $sformatf("rail %0d after the fault in stop", rail));
endtask

task automatic test_cover_stop_fault();
  bring_up();
  for (int r = 0; r < NUM_RAILS; r++) if (rail_used[r]) stop_fault(r);
endtask

// COMMIT WRITE PLACED AROUND THE SETUP TIME
// A commit of rail 0 completes d cycles before a wrap, for d from 5 to 12.
// It must apply at that wrap when d is at least COMMIT_SETUP and at the next
// one otherwise.
logic host_wrap;
logic host_apply_commit;

assign host_wrap         = dut.u_host.g_rail[0].u_rail.u_rail_cover.wrap;
assign host_apply_commit = dut.u_host.g_rail[0].u_rail.u_rail_cover.apply_commit;

longint host_wraps  [$];
longint host_applies[$];
longint pready_cycle = -1;  // last cycle with PREADY high

// The completion cycle is taken from PREADY as sampled here, in the same way
// as the wrap. The bus model returns one cycle after that, so its return
// cycle would place every commit one cycle late.
always @(posedge clk) begin
  if (host_wrap) host_wraps.push_back(ended_cycle());
  if (host_apply_commit) host_applies.push_back(ended_cycle());
  if (pready) pready_cycle = ended_cycle();
end

task automatic test_cover_commit_setup();
  logic   [31:0] status;
  longint        start;
  longint        latency;
  longint        target;
  longint        written;
  longint        next_wrap;
  longint        expected;
  longint        applied;
  int            period = setup[0].period;
  bit            placed                   [int];

  bring_up();
  strict_changes = 1'b1;
  order_enable   = rail_used;
  plant.set_load(0, 60.0, 1.0);
  run_us(20.0);

  // write latency of the bus model
  start = ended_cycle();
  wr(rail_reg(0, R_CMD), 32'b1 << CMD_COMMIT);
  latency = ended_cycle() - start;
  wait_not_pending(0);

  for (int distance = 5; distance <= 12; distance++) begin
    host_wraps.delete();
    while (host_wraps.size() == 0) @(posedge clk);
    target = host_wraps[$] + period - distance - latency;
    while (ended_cycle() < target) @(posedge clk);
    wr(rail_reg(0, R_CMD), 32'b1 << CMD_COMMIT);
    written = pready_cycle;
    host_applies.delete();
    cycles(3 * period);
    next_wrap = -1;
    foreach (host_wraps[k]) if (next_wrap < 0 && host_wraps[k] > written) next_wrap = host_wraps[k];
    expected = next_wrap;
    if (next_wrap - written < COMMIT_SETUP) begin
      expected = -1;
      foreach (host_wraps[k])
      if (expected < 0 && host_wraps[k] > next_wrap) expected = host_wraps[k];
    end
    applied = (host_applies.size() > 0) ? host_applies[0] : -1;
    placed[int'(next_wrap-written)] = 1'b1;
    $display("commit %0d cycles before a wrap: written %0d, wrap %0d, applied %0d, expected %0d",
             next_wrap - written, written, next_wrap, applied, expected);
    if (applied != expected || host_applies.size() != 1)
      tb_error($sformatf(
               "commit %0d cycles before the wrap applied at %0d (%0d applies), expected %0d",
               next_wrap - written,
               applied,
               host_applies.size(),
               expected
               ));
    rd(rail_reg(0, R_STATUS), status);
    if (status[STATUS_COMMIT_PENDING]) tb_error("commit still pending after its wrap");
  end
  for (int distance = COMMIT_SETUP - 1; distance <= COMMIT_SETUP + 2; distance++)
    if (!placed.exists(distance))
      tb_error($sformatf("no commit placed %0d cycles before a wrap", distance));
  check_regulation(2'b01, 10.0, 6.0, "after the commits");
endtask

// SAMPLE ACCEPTED AT AGE 8
// The converter of each rail is moved one cycle later right after a sample,
// eight times in a row, so each following sample comes 9 cycles after the
// last accepted one. Every such sample must be accepted: it is past the
// 8-cycle spacing and inside the 12-cycle stale window, so neither the drop
// count nor the stale count may move. The edge checker applies the same rule
// to every sample, so a dropped sample also shows as a wrong on-time.
localparam int AGE_SHIFTS = 8;

longint age_last_sample[NUM_RAILS] = '{default: -1};
int age_gaps_nine[NUM_RAILS] = '{default: 0};

always @(posedge clk)
  for (int r = 0; r < NUM_RAILS; r++)
  if (rst_n && err_valid[r]) begin
    if (age_last_sample[r] >= 0 && ended_cycle() - age_last_sample[r] == 9) age_gaps_nine[r]++;
    age_last_sample[r] = ended_cycle();
  end

task automatic accept_age(int rail);
  logic [31:0] counts_before;
  logic [31:0] counts_after;
  int gaps_before = age_gaps_nine[rail];

  rd(rail_reg(rail, R_AFE_STAT), counts_before);
  repeat (AGE_SHIFTS) begin
    @(posedge clk iff err_valid[rail]);
    cycles(2);
    err_adc.sample_phase[rail] = (err_adc.sample_phase[rail] + 1) % SAMPLE_DIV;
    cycles(3 * SAMPLE_DIV);
  end
  cycles(64);
  rd(rail_reg(rail, R_AFE_STAT), counts_after);
  $display("rail %0d: %0d gaps of 9 cycles, stale count %0d to %0d, drop count %0d to %0d", rail,
           age_gaps_nine[rail] - gaps_before, counts_before[15:0], counts_after[15:0], counts_before[31:16],
           counts_after[31:16]);
  if (age_gaps_nine[rail] - gaps_before != AGE_SHIFTS)
    tb_error($sformatf("rail %0d: %0d gaps of 9 cycles at the port, expected %0d", rail,
                       age_gaps_nine[rail] - gaps_before, AGE_SHIFTS));
  if (counts_after[31:16] != counts_before[31:16])
    tb_error($sformatf("rail %0d: %0d samples 9 cycles counts_after the last one were dropped", rail,
                       counts_after[31:16] - counts_before[31:16]));
  if (counts_after[15:0] != counts_before[15:0])
    tb_error($sformatf("rail %0d: %0d stale windows ended with a sample every 9 cycles", rail,
                       counts_after[15:0] - counts_before[15:0]));
endtask

task automatic test_cover_accept_age();
  bring_up();
  for (int r = 0; r < NUM_RAILS; r++) if (rail_used[r]) plant.set_load(r, 40.0, 1.0);
  run_us(30.0);
  for (int r = 0; r < NUM_RAILS; r++) if (rail_used[r]) accept_age(r);
  run_us(20.0);
  check_regulation(rail_used, 10.0, 8.0, "after the shifted samples");
endtask

// SIXTEEN CURRENT REQUESTS OUTSTANDING
// The current ADC answers 2000 cycles after each request, longer than 16
// trigger intervals in either build, so every tag is in use and further
// triggers wait or are dropped. Counted at the ports, the requests accepted
// and not yet answered, plus one presented on the port, may never exceed 16.
// A result retires its tag in the next cycle, so a request presented two
// cycles after a result may use it. The count must reach 16, because a
// pending request is issued whenever a tag is free.
localparam int FULL_LATENCY = 2000;
localparam int TAGS = 16;

bit full_watch = 1'b0;
longint full_accepted = 0;
longint full_answered[2] = '{default: 0};  // through the last cycle and the one before
int full_peak = 0;
longint full_cycles_at_peak = 0;

always @(posedge clk) begin
  if (!rst_n) begin
    full_accepted = 0;
    full_answered = '{default: 0};
  end else begin
    automatic int in_use = int'(full_accepted - full_answered[1]) + int'(iadc_req_valid);
    if (full_watch && in_use > TAGS)
      tb_error($sformatf("%0d current requests issued and not retired", in_use));
    if (full_watch && in_use > full_peak) full_peak = in_use;
    if (full_watch && in_use == TAGS) full_cycles_at_peak++;
    full_answered[1] = full_answered[0];
    if (iadc_rsp_valid) full_answered[0]++;
    if (iadc_req_valid && iadc_req_ready) full_accepted++;
  end
end

task automatic test_cover_iadc_full();
  logic [31:0] afe_before;
  logic [31:0] afe_after;
  int dropped;

  bring_up();
  for (int r = 0; r < NUM_RAILS; r++) if (rail_used[r]) plant.set_load(r, 40.0, 1.0);
  run_us(30.0);
  rd(REG_AFE_STAT, afe_before);

  // slow converter with every tag in use
  full_watch = 1'b1;
  iadc.latency_min = FULL_LATENCY;
  iadc.latency_max = FULL_LATENCY;
  run_us(40.0);
  iadc.latency_min = 3;
  iadc.latency_max = 12;
  run_us(20.0);
  full_watch = 1'b0;
  rd(REG_AFE_STAT, afe_after);
  dropped = int'(afe_after[31:16]) - int'(afe_before[31:16]);
  $display("slow current ADC: peak of %0d requests in use, %0d cycles at %0d, %0d drops", full_peak,
           full_cycles_at_peak, TAGS, dropped);
  if (full_peak != TAGS)
    tb_error($sformatf("at most %0d current requests in use with a converter latency of %0d",
                       full_peak, FULL_LATENCY));
  if (dropped <= 0) tb_error("no trigger dropped while every tag was in use");
  if (afe_after[15:0] != afe_before[15:0])
    tb_error($sformatf("%0d tag mismatches from an in-order converter",
                       afe_after[15:0] - afe_before[15:0]));

  // every pulse ends in one request or one counted drop
  begin
    longint pulses = 0;
    longint requests = 0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      pulses += pins.pulses[p];
      requests += pins.requests[p];
    end
    $display("current requests: %0d pulses, %0d issued, %0d dropped", pulses, requests,
             afe_after[31:16]);
    if (pulses - requests - longint'(afe_after[31:16]) > NUM_PHASES ||
        pulses - requests - longint'(afe_after[31:16]) < 0)
      tb_error($sformatf("%0d pulses against %0d requests and %0d drops", pulses, requests,
                         afe_after[31:16]));
  end
  check_regulation(rail_used, 10.0, 8.0, "after the slow converter");
endtask

`VGV_TEST(cover_drop_in_unload)
`VGV_TEST(cover_softstart_stop)
`VGV_TEST(cover_stop_fault)
`VGV_TEST(cover_commit_setup)
`VGV_TEST(cover_accept_age)
`VGV_TEST(cover_iadc_full)
