// STALE FLAG DURING AN EVENT, SEEN AT THE PINS
// The samples stop after the entry sample until the pins have been judged,
// so only the stale flag can end the event in that time. The sense fault is
// off because the gap spans many stale windows.
task automatic stale_exit_case(real injected, string what);
  longint port_cycle;
  longint exit_cycle;
  longint resume_cycle;
  longint window_end;
  longint stale_before = atr_mon.stale_exits[0];
  phase_mask_t phases = setup[0].phases;
  phase_mask_t left_high = '0;
  phase_mask_t went_high = '0;
  time_t [NUM_PHASES-1:0] held;
  int moved = 0;
  int longest = 0;
  int window;
  int gap;
  int min_edge = 32 * setup[0].min_on + setup[0].dead_rise;
  bit insertion = injected > 0.0;

  // An insertion is judged until the forced pulses have ended on their
  // held edges, and an unload for a period, so the gap is no longer than
  // that and the output stays far from the protection levels.
  inject_sample(0, injected, port_cycle);
  cycles(6);
  held = edge_probe;
  for (int p = 0; p < NUM_PHASES; p++)
  if (phases[p] && int'(held[p]) > longest) longest = int'(held[p]);
  window = insertion ? longest / 32 + 64 : setup[0].period + 64;
  gap = (window + 48) / SAMPLE_DIV;
  err_adc.drop_samples[0] = gap;
  resume_cycle = port_cycle + longint'(SAMPLE_DIV) * (gap + 1);
  if (!ATR_EN) begin
    while (ended_cycle() < resume_cycle) @(posedge clk);
    return;
  end
  if (atr_mon.last_entry[0] != port_cycle || atr_mon.last_kind[0] !=
      (insertion ? vgv_model_pkg::ATR_INSERT : vgv_model_pkg::ATR_UNLOAD)) begin
    tb_error($sformatf("%s: no event predicted for the sample of cycle %0d", what, port_cycle));
    while (ended_cycle() < resume_cycle) @(posedge clk);
    return;
  end

  // The held on-time must leave a pulse, or a rail that stayed blanked
  // could not be told from one that resumed.
  if (!insertion)
    for (int p = 0; p < NUM_PHASES; p++)
    if (phases[p] && int'(held[p]) < min_edge + 32)
      tb_error($sformatf("%s: held edge %0d of phase %0d leaves no pulse to see", what, held[p],
                         p));

  // model exit by the stale flag
  while (atr_mon.stale_exits[0] == stale_before && ended_cycle() < port_cycle + 64) @(posedge clk);
  if (atr_mon.stale_exits[0] == stale_before) begin
    tb_error($sformatf("%s: the model saw no stale exit", what));
    while (ended_cycle() < resume_cycle) @(posedge clk);
    return;
  end
  exit_cycle = atr_mon.last_exit[0];
  window_end = exit_cycle + window;
  if (window_end >= resume_cycle) tb_error($sformatf("%s: samples return inside the window", what));

  // every forced pulse ends, or every blanked phase fires again, before
  // any sample returns
  while (ended_cycle() < window_end) begin
    @(posedge clk);
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (!phases[p]) continue;
      if (pwm_cmd[p] == PWM_HIGH) went_high[p] = 1'b1;
      else left_high[p] = 1'b1;
      if (edge_probe[p] != held[p]) moved++;
    end
  end
  $display("%s: event %0d to %0d, pins judged to %0d, samples back at %0d", what, port_cycle,
           exit_cycle, window_end, resume_cycle);
  if (insertion && left_high != phases)
    tb_error($sformatf("%s: phases %04x still HIGH after the stale exit", what,
                       phases & ~left_high));
  if (!insertion && went_high != phases)
    tb_error($sformatf("%s: phases %04x not fired a period after the stale exit", what,
                       phases & ~went_high));
  if (moved != 0) tb_error($sformatf("%s: edges moved %0d times with no sample", what, moved));
  while (ended_cycle() < resume_cycle) @(posedge clk);
  report_rail_fault(what);
endtask

// A rail fault in a test that injects none is reported with its record
task automatic report_rail_fault(string what);
  logic [31:0] stat;
  logic [31:0] entry;
  if (!alert_oe) return;
  read_prot_stat(0, stat);
  rd(REG_LOG_LO, entry);
  tb_error($sformatf("%s: rail 0 PROT_STAT 0x%08x, first log entry 0x%08x", what, stat, entry));
endtask

task automatic test_atr_stale_pins();
  // With no sample to end the event, each forced pulse runs its held edge
  // and the next pulse follows on the same edge, so a phase passes the
  // 60 A reset level of OCP. The level is raised to 100 A for this case.
  prot_setup[0].ocp_level = 800;
  atr_settings[0] = default_atr_setup();
  atr_settings[0].unl_level = 20;  // a small unload sample keeps a held pulse
  atr_settings[0].max_time = 4000;
  bring_up();
  strict_changes = 1'b1;
  order_enable   = rail_used;
  wr(rail_reg(0, R_AFE), 32'd12 << 8);  // SENSE_COUNT 0
  arm_atr(0);
  plant.set_load(0, 60.0, 2.0);
  run_us(40.0);

  stale_exit_case(45.0, "insertion");
  run_us(60.0);
  check_regulation(2'b01, 10.0, 8.0, "after the insertion");
  stale_exit_case(-25.0, "unload");
  run_us(60.0);
  check_regulation(2'b01, 10.0, 8.0, "after the unload");
  atr_settings[0].blank_low = 1'b1;
  arm_atr(0);
  run_us(5.0);
  stale_exit_case(-25.0, "unload, low side on");
  run_us(60.0);
  check_regulation(2'b01, 10.0, 8.0, "after the unload with the low side on");
  check_atr_counters();
  check_atr_absent();
endtask

// FAULTS INSIDE A TRANSIENT EVENT
// Protection overrides force-on: a stage flag in a forced pulse and an
// over-voltage sample while the rail is forced on are timed by the
// protection monitor, and the engine must fire again after the restart.
task automatic test_prot_atr_event();
  int flagged[3] = '{0, 3, 6};
  longint port_cycle;
  longint ov_cycle;
  bit seen;
  atr_settings[0] = default_atr_setup();
  bring_up();
  order_enable = rail_used;
  arm_atr(0);
  plant.set_load(0, 60.0, 2.0);
  run_us(40.0);
  faults_expected = 1'b1;

  // Stage flag in a pulse that the engine holds on. The phase is caught in
  // its own pulse before the entry, so the cut-pulse rule still counts the
  // period from a scheduled leading edge.
  foreach (flagged[k]) begin
    while (pwm_cmd[flagged[k]] == PWM_HIGH) @(posedge clk);
    wait_command(flagged[k], PWM_HIGH, 4 * 1067, seen);
    if (!seen) tb_error($sformatf("phase %0d never went high", flagged[k]));
    inject_sample(0, 70.0, port_cycle);
    while (ended_cycle() < port_cycle + 5) @(posedge clk);
    if (ATR_EN && atr_mon.last_entry[0] != port_cycle)
      tb_error($sformatf("no insertion predicted for the sample of cycle %0d", port_cycle));
    if (ATR_EN && pwm_cmd[flagged[k]] != PWM_HIGH)
      tb_error($sformatf("phase %0d not HIGH at n+5 of the insertion", flagged[k]));
    exempt[flagged[k]] = 1'b1;  // the modulator still samples the pulse cut at the pins
    stage.pulse_fault(flagged[k], 6);
    run_us(30.0);
    exempt[flagged[k]] = 1'b0;
  end

  // over-voltage sample two samples into an insertion
  release_loop_checks(0);
  exempt |= setup[0].phases;
  prot_setup[0].hiccup_time = 8;
  prot_setup[0].retries = 0;
  program_prot(0);
  do @(posedge clk); while (!err_valid[0]);
  err_adc.offset_mv[0] = 70.0;
  do @(posedge clk); while (!err_valid[0]);
  port_cycle = ended_cycle();
  do @(posedge clk); while (!err_valid[0]);
  err_adc.offset_mv[0] = -400.0;
  do @(posedge clk); while (!err_valid[0]);
  ov_cycle = ended_cycle();
  err_adc.offset_mv[0] = 0.0;
  cycles(1);
  atr_mon.armed[0] = 1'b0;
  if (ATR_EN && (atr_mon.last_entry[0] != port_cycle ||
                 (atr_mon.last_exit[0] > port_cycle && atr_mon.last_exit[0] <= ov_cycle + 1)))
    tb_error($sformatf("the over-voltage sample of cycle %0d is not inside the event of %0d",
                       ov_cycle, port_cycle));
  cycles(16);
  if (pgood[0]) tb_error("pgood[0] high after the over-voltage");
  if (!alert_oe) tb_error("alert_oe low after the over-voltage");
  expect_prot_stat(0, int'(FAULT_OVP), 1'b0, int'(FAULT_OVP), "over-voltage in an event");

  // Hiccup restart, then the engine again. The engine model is armed where
  // the reference reaches the boot target, once the output has sagged below
  // it in the off time.
  cycles(320);
  arm_at_boot[0] = 1'b1;
  wait_pgood(0, 300.0, seen);
  if (!seen || !atr_mon.armed[0]) tb_error("rail 0 did not finish soft start after the hiccup");
  clear_faults(0);
  expect_log('{int'(FAULT_OVP)}, '{0}, "over-voltage in an event");
  exempt &= ~setup[0].phases;
  run_us(20.0);
  inject_sample(0, 70.0, port_cycle);
  cycles(2);
  if (ATR_EN && atr_mon.last_entry[0] != port_cycle)
    tb_error($sformatf("no insertion predicted for %0d after the restart (armed %0d, %s at %0d)",
                       port_cycle, atr_mon.armed[0], atr_mon.last_kind[0].name(),
                       atr_mon.last_entry[0]));
  run_us(60.0);
  check_regulation(2'b01, 10.0, 8.0, "after the faults in events");
  check_atr_counters();
  check_atr_absent();
endtask

// FAULT LOG DEPTH AND OVERFLOW
// Eighteen over-voltage shutdowns of rail 0: the log keeps the first
// sixteen with their decision cycles as time stamps and counts two dropped.
task automatic test_prot_log_overflow();
  localparam int SHUTDOWNS = 18;
  localparam int DEPTH = 16;
  longint decision[$];
  logic [31:0] count;
  logic [31:0] low;
  logic [31:0] high;
  logic [31:0] status;
  int state;
  bit seen;
  bring_up();
  plant.set_load(0, 20.0, 1.0);
  run_us(20.0);
  faults_expected = 1'b1;
  release_loop_checks(0);
  exempt |= setup[0].phases;
  prot_setup[0].hiccup_time = 1;
  prot_setup[0].retries = 0;
  program_prot(0);
  rd(REG_LOG_COUNT, count);
  if (count != 0) tb_error($sformatf("LOG_COUNT 0x%08x before any fault", count));

  for (int k = 0; k < SHUTDOWNS; k++) begin
    automatic longint limit = ended_cycle() + 320 * 200;
    automatic longint port_cycle;
    do begin
      cycles(16);
      read_state(0, state, status);
    end while (state != int'(RAIL_SOFTSTART) && state != int'(RAIL_REGULATE) &&
               ended_cycle() < limit);
    if (ended_cycle() >= limit) begin
      tb_error($sformatf("rail 0 not running again before shutdown %0d", k));
      break;
    end
    inject_sample(0, -400.0, port_cycle);
    decision.push_back(port_cycle + 2);
    do begin
      cycles(8);
      read_state(0, state, status);
    end while (state != int'(RAIL_FAULT) && ended_cycle() < limit);
    if (state != int'(RAIL_FAULT)) tb_error($sformatf("no shutdown after the sample of cycle %0d",
                                                      port_cycle));
  end

  // sixteen oldest entries held, two dropped
  cycles(8);
  rd(REG_LOG_COUNT, count);
  $display("LOG_COUNT after %0d shutdowns: %0d held, %0d dropped", decision.size(), count[4:0],
           count[31:16]);
  if (int'(count[4:0]) != DEPTH || int'(count[31:16]) != decision.size() - DEPTH)
    tb_error($sformatf("LOG_COUNT 0x%08x after %0d shutdowns", count, decision.size()));
  for (int k = 0; k < DEPTH && k < decision.size(); k++) begin
    automatic longint stamp;
    automatic longint expected = decision[k] - reset_end_cycle;
    rd(REG_LOG_LO, low);
    rd(REG_LOG_HI, high);
    stamp = longint'({high[31:0], low[31:16]});
    if (low[15:0] != 16'(FAULT_OVP) || stamp != expected)
      tb_error($sformatf("log entry %0d: 0x%08x_%08x, expected OVP of rail 0 phase 0 at %0d", k,
                         high, low, expected));
    wr(REG_CMD, 32'b10);
  end
  rd(REG_LOG_COUNT, count);
  if (int'(count[4:0]) != 0 || int'(count[31:16]) != decision.size() - DEPTH)
    tb_error($sformatf("LOG_COUNT 0x%08x after the pops", count));

  // an empty log reads 0 and ignores a pop
  wr(REG_CMD, 32'b10);
  rd(REG_LOG_LO, low);
  rd(REG_LOG_HI, high);
  rd(REG_LOG_COUNT, count);
  if (low != 0 || high != 0 || int'(count[4:0]) != 0 ||
      int'(count[31:16]) != decision.size() - DEPTH)
    tb_error($sformatf("empty log reads 0x%08x_%08x, LOG_COUNT 0x%08x", high, low, count));

  clear_faults(0);
  wait_pgood(0, 300.0, seen);
  if (!seen) tb_error("rail 0 did not come back after the last shutdown");
  cycles(4);
  if (alert_oe) tb_error("alert_oe still asserted after the fault clear");
  exempt &= ~setup[0].phases;
  run_us(40.0);
  check_regulation(2'b01, 10.0, 8.0, "after the log test");
endtask

// SHORTED HIGH SIDE DURING A VID STEP DOWN AT LIGHT LOAD
// The current limits are set past full scale so that the over-voltage is
// the fault that stops the rail. After the latch the stage is taken to
// fail open, the output is bled to 0.65 V and the rail is restarted into
// it. The reduced build has no light load, and there the low side of the
// shorted phase conducts through most of each period, so the case runs in
// the default build only.
task automatic test_ovp_high_side_short();
  phm_status_t status;
  logic [31:0] data;
  longint limit;
  int state;
  bit seen;
  bit tripped = 1'b0;
  real prebias;
  setup[0].boot_target = 2000;
  setup[0].slew = 50;
  prot_setup[0].ovp_level = 2400;
  prot_setup[0].uvp_level = 800;
  prot_setup[0].ocp_level = 4000;
  prot_setup[0].tocp_level = 40000;
  prot_setup[0].latch_off = 1'b1;
  phm_settings[0] = default_phm_setup();
  phm_settings[0].dwell = 2;
  phm_settings[0].light_en = 1'b1;
  bring_up();
  plant.set_load(0, 2.0, 1.0);
  start_auto(0);
  pins.allow_skips[0] = 1'b1;
  run_us(120.0);
  read_phm(0, status);
  if (status.light != LIGHT_LOAD_EN) tb_error($sformatf("light flag %0d at 2 A", status.light));

  // 1.5 us into the ramp to 0.5 V the high side of phase 0 shorts. The error is
  // then near -75 mV, so the ramp has not paused, and a paused ramp would have
  // ended light load and grounded the shorted node through its low side.
  slew_code[0] = 50;
  wr(rail_reg(0, R_TARGET), 32'd1000);
  run_us(1.5);
  faults_expected = 1'b1;
  release_loop_checks(0);
  pins.learn[0] = 1'b0;
  exempt |= setup[0].phases;
  plant.high_side_short[0] = 1'b1;
  limit = ended_cycle() + 320 * 40;
  while (ended_cycle() < limit) begin
    cycles(16);
    read_state(0, state, data);
    if (state == int'(RAIL_FAULT)) begin
      tripped = 1'b1;
      break;
    end
  end
  plant.high_side_short[0] = 1'b0;
  if (!tripped) tb_error("rail 0 did not stop within 40 us of the short");
  cycles(16);
  if (!protection.events_by_kind.exists("over-voltage"))
    tb_error("no over-voltage sample reached the port");
  expect_prot_stat(0, int'(FAULT_OVP), 1'b1, int'(FAULT_OVP), "shorted high side");
  if (pgood[0]) tb_error("pgood[0] high after the short");
  if (!alert_oe) tb_error("alert_oe low after the short");
  $display("shorted high side: output %.4f V, DAC %0d at the latch", vout[0], dac_code[0]);

  // latched: no phase switches, then a restart into the charged output
  plant.set_load(0, 40.0);
  limit = ended_cycle() + 320 * 300;
  while (vout[0] > 0.65 && ended_cycle() < limit) begin
    @(posedge clk);
    for (int p = 0; p < NUM_PHASES; p++)
    if (setup[0].phases[p] && pwm_cmd[p] != PWM_TRI) begin
      tb_error($sformatf("phase %0d drives %s while latched", p, pwm_cmd[p].name()));
      limit = 0;
    end
  end
  plant.set_load(0, 2.0);
  prebias = vout[0];
  $display("restart from %.4f V", prebias);
  restart_window(0);
  clear_faults(0);
  wait_pgood(0, 400.0, seen);
  if (!seen) tb_error("rail 0 did not come back after the fault clear");
  if (vout_min[0] < prebias - 0.010)
    tb_error($sformatf("the restart pulled the charged output from %.4f to %.4f V", prebias,
                       vout_min[0]));
  expect_log('{int'(FAULT_OVP)}, '{0}, "shorted high side");
  exempt &= ~setup[0].phases;

  // The restarted rail runs at light load with the phase manager on, whose
  // regulation band is not this test's concern, so it is held to the
  // power-good band.
  run_us(40.0);
  check_regulation(2'b01, 20.0, real'(pgood_band[0]), "after the restart");
endtask

// LATE CURRENT RESULTS
// Stretches of iadc_req_ready low keep a request at the port past the
// trailing edge of its pulse. Each accepted request is classed from the
// pins: late when a trailing edge of its phase falls well inside its wait,
// not late when none is near, and undecided within the few cycles between
// the modulator's edge and the pins.
localparam logic [11:0] REG_AFE_LATE = 12'h034;
localparam int LATE_SLACK = 3;  // cycles from the modulator's trailing edge to the pins

typedef struct {
  int     phase;
  longint first;     // cycle the request was first presented
  longint accepted;
} late_request_t;

bit late_watch = 1'b0;
int late_sure = 0;
int late_unsure = 0;
int late_never = 0;
late_request_t late_open[$];
longint late_trails[NUM_PHASES][$];
pwm_cmd_e late_pins[NUM_PHASES] = '{default: PWM_TRI};
logic late_valid = 1'b0;
logic late_ready = 1'b0;
late_request_t late_request;

function automatic void class_request(late_request_t request);
  bit sure = 1'b0;
  bit near = 1'b0;
  for (int k = 0; k < late_trails[request.phase].size(); k++) begin
    automatic longint trail = late_trails[request.phase][k];
    if (trail >= request.first + LATE_SLACK - 1 && trail <= request.accepted - 1) sure = 1'b1;
    if (trail >= request.first - 1 && trail <= request.accepted - 1 + LATE_SLACK) near = 1'b1;
  end
  if (sure) late_sure++;
  else if (near) late_unsure++;
  else late_never++;
endfunction

always @(posedge clk) begin
  automatic longint now = ended_cycle();
  for (int p = 0; p < NUM_PHASES; p++) begin
    if (late_pins[p] == PWM_HIGH && pwm_cmd[p] != PWM_HIGH) begin
      late_trails[p].push_back(now);
      if (late_trails[p].size() > 8) void'(late_trails[p].pop_front());
    end
    late_pins[p] = pwm_cmd[p];
  end
  if (rst_n && iadc_req_valid && !(late_valid && !late_ready)) begin
    late_request.phase = int'(iadc_req_chan);
    late_request.first = now;
  end
  if (rst_n && late_watch && iadc_req_valid && iadc_req_ready) begin
    late_request.accepted = now;
    late_open.push_back(late_request);
  end
  while (late_open.size() > 0 && late_open[0].accepted + LATE_SLACK + 1 <= now)
    class_request(late_open.pop_front());
  late_valid = iadc_req_valid;
  late_ready = iadc_req_ready;
end

task automatic test_afe_late();
  logic [31:0] first_count;
  logic [31:0] last_count;
  int counted;
  bring_up();
  order_enable = rail_used;
  for (int r = 0; r < NUM_RAILS; r++) plant.set_load(r, rail_used[r] ? 40.0 : 0.0, 1.0);
  run_us(30.0);
  rd(REG_AFE_LATE, first_count);
  late_watch = 1'b1;
  for (int k = 0; k < 24; k++) begin
    cycles($urandom_range(100, 700));
    iadc.ready_percent = 0;
    cycles($urandom_range(20, 900));
    iadc.ready_percent = 100;
  end
  cycles(200);
  late_watch = 1'b0;
  cycles(LATE_SLACK + 2);
  rd(REG_AFE_LATE, last_count);
  counted = int'(last_count[15:0]) - int'(first_count[15:0]);
  $display("late results: LATE_COUNT %0d to %0d, %0d late, %0d undecided, %0d on time",
           first_count[15:0], last_count[15:0], late_sure, late_unsure, late_never);
  if (late_sure < 8) tb_error($sformatf("only %0d requests were made late", late_sure));
  if (counted < late_sure || counted > late_sure + late_unsure)
    tb_error($sformatf("LATE_COUNT rose by %0d for %0d late and %0d undecided requests", counted,
                       late_sure, late_unsure));
  run_us(30.0);
  check_regulation(rail_used, 10.0, 8.0, "after the late results");
endtask

// RAIL FAULTS FROM THE SENSE PATH, TIMED FROM THEIR DECISIONS
// The trimmed current of every result is formed here from the code at the
// port and the trim that assign_phases wrote, so the OCP decision (n+5) and
// the TOCP decision (n+7) are known from the ports alone. The sense fault is
// decided one cycle after the stale window that completes its count.
int traced_current[NUM_PHASES];
bit [NUM_RAILS-1:0] ocp_watch = '0;
bit [NUM_RAILS-1:0] tocp_watch = '0;
int traced_ocp_level[NUM_RAILS] = '{default: 480};
int traced_tocp_level[NUM_RAILS] = '{default: 6400};
longint traced_decision[NUM_RAILS] = '{default: -1};

function automatic int traced_trim(int phase, int code);
  int offset = 128 + round_to_int(offset_error[phase]);
  int gain = round_to_int(2048.0 / (1.0 + gain_error[phase]));
  int value = ((code - offset) * gain) >>> 10;
  return (value > 2047) ? 2047 : (value < -2048) ? -2048 : value;
endfunction

always @(posedge clk)
  if (!rst_n) traced_current = '{default: 0};
  else if (iadc_rsp_valid) begin
    automatic int phase = int'(iadc_rsp_chan);
    traced_current[phase] = traced_trim(phase, int'(iadc_rsp_data));
    for (int r = 0; r < NUM_RAILS; r++) begin
      automatic int sum = 0;
      if (!rail_used[r] || !setup[r].phases[phase]) continue;
      for (int p = 0; p < NUM_PHASES; p++) if (setup[r].phases[p]) sum += traced_current[p];
      if (ocp_watch[r] && traced_current[phase] > traced_ocp_level[r]) begin
        traced_decision[r] = ended_cycle() + 5;
        protection.watch("phase over-current", prot_phases[r], traced_decision[r], 3);
        ocp_watch[r] = 1'b0;
      end
      if (tocp_watch[r] && sum > traced_tocp_level[r]) begin
        traced_decision[r] = ended_cycle() + 7;
        protection.watch("rail over-current", prot_phases[r], traced_decision[r], 3);
        tocp_watch[r] = 1'b0;
      end
    end
  end

task automatic wait_rail_fault(int rail, real timeout_us, output bit seen);
  logic [31:0] status;
  int state;
  longint limit = ended_cycle() + longint'(timeout_us * CYCLES_PER_US);
  seen = 1'b0;
  while (ended_cycle() < limit && !seen) begin
    cycles(8);
    read_state(rail, state, status);
    seen = state == int'(RAIL_FAULT);
  end
endtask

// Cause, phase and rail of the first log entry, then the return to
// regulation. A rail over-current may trip again on the first results after
// the restart, because every phase current holds its last result until the
// phase reports again, so only that case may log more than one entry.
task automatic close_rail_fault(int rail, int cause, int phase, bit only_one, string what);
  logic [31:0] count;
  logic [31:0] low;
  bit seen;
  expect_prot_stat(rail, cause, 1'b0, cause, what);
  rd(REG_LOG_COUNT, count);
  rd(REG_LOG_LO, low);
  if (int'(count[4:0]) == 0 || (only_one && int'(count[4:0]) != 1) || int'(low[3:0]) != cause ||
      int'(low[7:4]) != phase || int'(low[8]) != rail)
    tb_error($sformatf("%s: LOG_COUNT 0x%08x, entry 0x%08x, expected cause %0d phase %0d rail %0d",
                       what, count, low, cause, phase, rail));
  // A restart begins at duty 0, so under 40 A the output sags for about
  // 25 us and power good may fall again before it settles.
  for (int attempt = 0; attempt < 4; attempt++) begin
    logic [31:0] stat;
    clear_faults(rail);
    wait_pgood(rail, 300.0, seen);
    run_us(40.0);
    read_prot_stat(rail, stat);
    if (stat[24:16] == '0) break;
    if (only_one)
      tb_error($sformatf("%s: rail %0d tripped again, PROT_STAT 0x%08x", what, rail, stat));
  end
  wait_pgood(rail, 300.0, seen);
  if (!seen) tb_error($sformatf("%s: rail %0d did not come back", what, rail));
  do begin
    wr(REG_CMD, 32'b10);
    rd(REG_LOG_COUNT, count);
  end while (count[4:0] != 0);
  clear_faults(rail);
  run_us(10.0);
endtask

task automatic test_prot_fault_each();
  bit seen;
  longint last_sample;
  bring_up();
  for (int r = 0; r < NUM_RAILS; r++) begin
    if (!rail_used[r]) continue;
    prot_setup[r].hiccup_time = 1;
    prot_setup[r].retries = 0;
    prot_setup[r].tocp_level = 1600;  // 200 A, so eight phases trip it below their own level
    traced_tocp_level[r] = 1600;
    program_prot(r);
    release_loop_checks(r);
    plant.set_load(r, 40.0, 1.0);
  end
  faults_expected = 1'b1;
  exempt = '1;
  run_us(30.0);

  for (int r = 0; r < NUM_RAILS; r++) begin
    if (!rail_used[r]) continue;

    // per-phase over-current on every phase of the rail
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (!setup[r].phases[p]) continue;
      traced_decision[r] = -1;
      ocp_watch[r] = 1'b1;
      iadc.offset[p] += 400.0;
      wait_rail_fault(r, 20.0, seen);
      iadc.offset[p] -= 400.0;
      ocp_watch[r] = 1'b0;
      if (!seen || traced_decision[r] < 0)
        tb_error($sformatf("phase %0d over-current: fault %0d, decision %0d", p, seen,
                           traced_decision[r]));
      close_rail_fault(r, int'(FAULT_OCP), p, 1'b1, $sformatf("phase %0d over-current", p));
    end

    // rail over-current from eight phases each below their own level
    traced_decision[r] = -1;
    tocp_watch[r] = 1'b1;
    for (int p = 0; p < NUM_PHASES; p++) if (setup[r].phases[p]) iadc.offset[p] += 100.0;
    wait_rail_fault(r, 20.0, seen);
    for (int p = 0; p < NUM_PHASES; p++) if (setup[r].phases[p]) iadc.offset[p] -= 100.0;
    tocp_watch[r] = 1'b0;
    if (!seen || traced_decision[r] < 0)
      tb_error($sformatf("rail %0d over-current: fault %0d, decision %0d", r, seen,
                         traced_decision[r]));
    close_rail_fault(r, int'(FAULT_TOCP), 0, 1'b0, $sformatf("rail %0d over-current", r));

    // sense fault: eight stale windows of 12 cycles (register reset values)
    do @(posedge clk); while (!err_valid[r]);
    last_sample = ended_cycle();
    err_adc.drop_samples[r] = 20;
    protection.watch("sense fault", prot_phases[r], last_sample + 8 * 12 + 2, 3);
    wait_rail_fault(r, 20.0, seen);
    if (!seen) tb_error($sformatf("rail %0d: no shutdown after eight stale windows", r));
    while (err_adc.drop_samples[r] > 0) @(posedge clk);
    close_rail_fault(r, int'(FAULT_SENSE), 0, 1'b1, $sformatf("rail %0d sense fault", r));
  end
  exempt = '0;
  run_us(40.0);
  check_regulation(rail_used, 10.0, 8.0, "after the sense-path faults");
endtask

// BALANCE TRIMS ACROSS A TRANSIENT EVENT AND A PHASE DROP
// Thirteen members with twelve active leave phase 12 outside the mask, so
// its edge is the bare on-time and every other edge less it is a trim.
// Rounds snapshot every 256 cycles from the end of reset and write their
// trims 72 cycles later. An unload event is placed so that exactly one
// snapshot falls inside it and no other round writes before the first
// on-time after the exit, so the trims must come back unchanged.
function automatic int edge_trim(int phase);
  return int'(edge_probe[phase]) - int'(edge_probe[12]);
endfunction

task automatic test_bal_hold_drop();
  int held_trim[12];
  int earlier[12];
  int moving = 0;
  int changed = 0;
  int largest = 0;
  int mismatches = 0;
  longint write_cycle;
  longint port_cycle;
  longint resume_port;
  rail_used = 2'b01;
  setup[0].phases = 16'h1fff;
  use_balance_ocp(0);
  atr_settings[0] = default_atr_setup();
  atr_settings[0].max_time = 4000;
  bring_up();
  plant.set_mismatch(0, 0.2e-3, 0.10, 100.0e-9, 0.05);
  edges.forget(0);
  rail_timed[0] = 1'b0;
  strict_changes = 1'b0;

  // The window of the last timed sample counted its edges against the mask of
  // eight, so it must close before the loop mask grows to twelve.
  cycles(16);

  setup[0].n_max = 12;
  update_checker_settings();
  wr(rail_reg(0, R_PHM_CTRL), (32'd12 << 8) | (32'd1 << 16) | (32'd16 << 24));
  commit(0);
  wr(REG_BAL_TEMP, 32'd800);
  wr(REG_BAL_CTRL, 32'b1 | (32'd4 << 4) | (32'd64 << 16));
  arm_atr(0);
  plant.set_load(0, 400.0, 5.0);
  run_us(40.0);

  // trims of the round before, then entry just after a round write
  write_cycle = reset_end_cycle + ((ended_cycle() - reset_end_cycle) / 256 + 1) * 256 + 72;
  while (ended_cycle() < write_cycle + 12) @(posedge clk);
  for (int p = 0; p < 12; p++) earlier[p] = edge_trim(p);
  write_cycle += 256;
  while (ended_cycle() < write_cycle + 24) @(posedge clk);
  err_adc.offset_mv[0] = -70.0;
  do @(posedge clk); while (!err_valid[0]);
  port_cycle = ended_cycle();

  // The entry sample drives its on-time to min_edge, where the trims do not
  // show, so they are read from the sample before it.
  for (int p = 0; p < 12; p++) begin
    held_trim[p] = edge_trim(p);
    if (held_trim[p] != earlier[p]) moving++;
  end
  repeat (33) do @(posedge clk); while (!err_valid[0]);
  err_adc.offset_mv[0] = 0.0;
  do @(posedge clk); while (!err_valid[0]);
  do @(posedge clk); while (!err_valid[0]);
  resume_port = ended_cycle();
  cycles(6);
  if (ATR_EN) begin
    if (atr_mon.last_entry[0] != port_cycle || atr_mon.last_kind[0] != vgv_model_pkg::ATR_UNLOAD)
      tb_error($sformatf("no unload predicted for the sample of cycle %0d", port_cycle));
    if (atr_mon.last_exit[0] < write_cycle + 256 - 72 + 8 || atr_mon.last_exit[0] > resume_port)
      tb_error($sformatf("event %0d to %0d does not hold the snapshot of cycle %0d", port_cycle,
                         atr_mon.last_exit[0], write_cycle + 256 - 72));
    if (resume_port + 4 >= write_cycle + 512 - 4)
      tb_error("a second round writes before the first on-time after the exit");
    if (int'(edge_probe[12]) <= 32 * setup[0].min_on + setup[0].dead_rise + 64)
      tb_error($sformatf("on-time %0d after the exit too near min_edge to show the trims",
                         edge_probe[12]));
    for (int p = 0; p < 12; p++)
    if (edge_trim(p) != held_trim[p]) begin
      mismatches++;
      $display("phase %0d trim %0d before the event, %0d after", p, held_trim[p], edge_trim(p));
    end
    $display("trims across the event of %0d to %0d: %0d moved in the round before, %0d changed",
             port_cycle, atr_mon.last_exit[0], moving, mismatches);
    if (moving == 0) tb_error("the trims had settled, so the hold is not shown");
    if (mismatches != 0) tb_error($sformatf("%0d trims changed across the event", mismatches));
  end
  run_us(40.0);

  // drop to eight: phases 8 to 11 lose their trims
  for (int p = 8; p < 12; p++) if (edge_trim(p) > largest || -edge_trim(p) > largest)
    largest = (edge_trim(p) > 0) ? edge_trim(p) : -edge_trim(p);
  if (largest < 2)
    tb_error($sformatf("trims of phases 8 to 11 at most %0d before the drop", largest));
  setup[0].n_max = 8;
  wr(rail_reg(0, R_PHM_CTRL), (32'd8 << 8) | (32'd1 << 16) | (32'd16 << 24));
  commit(0);
  cycles(3 * 256 + 100);
  repeat (int'(20.0 * CYCLES_PER_US)) begin
    @(posedge clk);
    for (int p = 8; p < 12; p++) if (edge_probe[p] != edge_probe[12]) changed++;
  end
  $display("after the drop: largest trim %0d before, %0d cycles with a dropped phase trimmed",
           largest, changed);
  if (changed != 0) tb_error("a dropped phase keeps a trim");
  setup[0].n_max = 12;
  wr(rail_reg(0, R_PHM_CTRL), (32'd12 << 8) | (32'd1 << 16) | (32'd16 << 24));
  commit(0);
  run_us(40.0);
  check_regulation(2'b01, 10.0, 8.0, "after the phase add");
  check_atr_counters();
endtask

// REGISTRATION
`VGV_TEST(atr_stale_pins)
`VGV_TEST(prot_atr_event)
`VGV_TEST(prot_log_overflow)
`VGV_TEST(ovp_high_side_short)
`VGV_TEST(afe_late)
`VGV_TEST(prot_fault_each)
`VGV_TEST(bal_hold_drop)
