module tb_prot
  import vgv_pkg::*;
  import vgv_tb_pkg::*;
  import vgv_model_pkg::*;
#(
    parameter bit RAIL1_EN = 1'b1,
    parameter bit ATR_EN = 1'b1,
    parameter bit LIGHT_LOAD_EN = 1'b1,
    parameter bit I2C_EN = 1'b1
);

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1562ps clk = !clk;

  // DUT
  phase_mask_t stage_fault;
  logic alert_oe;

  vgv_sample_if sample_if ();
  vgv_meas_if meas_if ();
  vgv_rail_if rail_if ();
  vgv_pwm_if pwm_if ();
  vgv_cfg_if cfg_if ();
  vgv_safe_if safe_if ();
  vgv_stat_if stat_if ();

  vgv_prot #(
      .RAIL1_EN(RAIL1_EN)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .stage_fault(stage_fault),
      .sample(sample_if.sink),
      .meas(meas_if.sink),
      .rail(rail_if.sink),
      .pwm(pwm_if.sink),
      .cfg(cfg_if.unit),
      .safe(safe_if.prot),
      .stat(stat_if.prot_out),
      .alert_oe(alert_oe)
  );

  // STIMULUS STATE
  prot_in_t in;
  prot_state_t model;
  int seed = 1;
  int cycles_to_run = 200_000;
  bit drive_enable = 1'b0;  // +enable drives CTRL.ENABLE, which the Vin wait needs
  longint cycle = 0;
  longint mismatches = 0;
  bit checking = 1'b0;

  // Rail behaviour seen by protection: run follows shutdown as the rail
  // state machine does, with soft start of a random length.
  int run_delay[NUM_RAILS];
  int ss_delay[NUM_RAILS];
  bit enabled[NUM_RAILS];
  int stop_left[NUM_RAILS];  // cycles of stop after a disable
  int lead_period[NUM_PHASES];
  int lead_count[NUM_PHASES];
  int sample_count[NUM_RAILS];

  // Stimulus mix, changed per segment
  int flag_percent;
  int over_percent;
  int under_seed;  // own generator, so the rest of the stimulus keeps its sequence
  int current_percent;
  int global_percent;
  int clear_percent;
  int pop_percent;

  // COVERAGE OF THE MODEL
  int unsigned starts_by_cause[9];
  int unsigned latches = 0;
  int unsigned latches_above = 0;  // count above a retries lowered under it
  int unsigned hiccup_ends = 0;
  int unsigned drops = 0;
  int unsigned pops = 0;
  int unsigned low_safe = 0;
  int unsigned pgood_rises = 0;
  int unsigned config_draws = 0;
  int unsigned pgood_holds = 0;  // samples outside the band that the filter absorbed
  int unsigned pgood_filter_drops = 0;
  int unsigned resets_in_traffic = 0;
  int unsigned flag_cuts = 0;
  int unsigned stop_full_scale = 0;
  int unsigned vin_waits = 0;

  // CONFIGURATION
  int segment = 0;

  // Every other segment pops nothing, so the log fills and drops.
  task automatic random_config();
    for (int r = 0; r < NUM_RAILS; r++) begin
      in.prot[r].ovp_level = dac_t'($urandom_range(1700, 2100));
      in.prot[r].uvp_level = dac_t'($urandom_range(1100, 1500));
      in.prot[r].ocp_level = 12'($urandom_range(200, 480));
      in.prot[r].tocp_level = 16'($urandom_range(1000, 3000));
      in.prot[r].cbc_count = 8'($urandom_range(0, 4));
      in.prot[r].latch_off = ($urandom_range(0, 3) == 0);
      in.prot[r].retries = 4'($urandom_range(0, 3));
      in.prot[r].hiccup_time = 16'($urandom_range(0, 2));
      in.prot[r].ovp_low = $urandom_range(0, 1);
      in.prot[r].pgood_band = 8'($urandom_range(10, 60));
      // Power-good settings step through their values without drawing from the
      // random stream, so that the traffic of each seed stays as it was.
      in.prot[r].pgood_delay = 12'((config_draws % 4 == 3) ? 1 + r : 0);
      in.prot[r].pgood_filter = 12'((config_draws + 4 * r) % 9);
    end
    config_draws++;
    in.glb.otp_level = vt_t'($urandom_range(900, 1000));
    in.glb.otp_clear = vt_t'($urandom_range(700, 850));
    in.glb.uvlo_on = vt_t'($urandom_range(1000, 1050));
    in.glb.uvlo_off = vt_t'($urandom_range(900, 980));
    for (int p = 0; p < NUM_PHASES; p++) begin
      in.phase[p] = '0;
      in.phase[p].enable = ($urandom_range(0, 7) != 0);
      in.phase[p].rail = RAIL1_EN ? 1'($urandom_range(0, 1)) : 1'b0;
      lead_period[p] = $urandom_range(24, 60);
      lead_count[p] = $urandom_range(0, lead_period[p] - 1);
    end
    flag_percent = $urandom_range(0, 3);
    over_percent = $urandom_range(0, 4);
    current_percent = $urandom_range(0, 4);
    global_percent = $urandom_range(0, 2);
    clear_percent = $urandom_range(0, 2);
    pop_percent = segment[0] ? 0 : $urandom_range(1, 10);
    segment++;
  endtask

  function automatic bit chance(int percent_tenths);
    return $urandom_range(0, 999) < percent_tenths;
  endfunction

  // An error that puts the rebuilt output just below the UVP level. The
  // random mix above rarely does, because it must land in regulate and beat
  // every other cause of the rail.
  function automatic int under_draw(int low, int high);
    return low + int'({$random(under_seed)} % (high - low + 1));
  endfunction

  function automatic err_t under_error(dac_t dac, dac_t level);
    int needed = (int'(dac) - int'(level)) / 2 + under_draw(1, 20);
    return err_t'((needed > 255) ? 255 : needed);
  endfunction

  // One cycle of inputs
  task automatic drive_cycle();
    prot_out_t expected = prot_outputs(model, in, RAIL1_EN);

    // pins, held for a few cycles when they change
    for (int p = 0; p < NUM_PHASES; p++)
      if (chance(flag_percent * 10)) in.pins[p] = !in.pins[p];

    // rail state; a disable of a running rail passes through stop
    for (int r = 0; r < NUM_RAILS; r++) begin
      if (!expected.shutdown[r] && !enabled[r] && in.run[r] && in.state[r] != RAIL_STOP) begin
        in.state[r] = RAIL_STOP;
        in.ss_done[r] = 1'b0;
        stop_left[r] = $urandom_range(20, 300);
      end else if (in.state[r] == RAIL_STOP && !expected.shutdown[r] && stop_left[r] > 0)
        stop_left[r]--;
      else if (expected.shutdown[r] || !enabled[r]) begin
        in.run[r] = 1'b0;
        in.ss_done[r] = 1'b0;
        in.state[r] = expected.shutdown[r] ? RAIL_FAULT : RAIL_OFF;
        run_delay[r] = $urandom_range(2, 40);
        ss_delay[r] = $urandom_range(10, 200);
      end else if (run_delay[r] > 0) run_delay[r]--;
      else begin
        in.run[r] = 1'b1;
        if (ss_delay[r] > 0) ss_delay[r]--;
        else in.ss_done[r] = 1'b1;
        in.state[r] = in.ss_done[r] ? RAIL_REGULATE : RAIL_SOFTSTART;
      end
      if (chance(1)) enabled[r] = !enabled[r];
      in.rail_enable[r] = drive_enable && enabled[r];
      if ($urandom_range(0, 7) == 0) in.dac[r] = dac_t'($urandom_range(1500, 1700));
    end

    // error samples every eighth cycle
    in.sample_valid = '0;
    for (int r = 0; r < NUM_RAILS; r++) begin
      sample_count[r]++;
      if (sample_count[r] >= 8 && !chance(20)) begin
        sample_count[r] = 0;
        in.sample_valid[r] = 1'b1;
        in.stale[r] = 1'b0;
        if (chance(over_percent * 10)) in.err[r] = err_t'($urandom_range(0, 3) == 0 ? -256 : -$urandom_range(20, 255));
        else if (chance(over_percent * 10) || (in.ss_done[r] && chance(3)))
          in.err[r] = err_t'($urandom_range(50, 255));
        else in.err[r] = err_t'($urandom_range(0, 120) - 60);
        if (in.ss_done[r] && under_draw(0, 99) < 15)
          in.err[r] = under_error(in.dac[r], in.prot[r].uvp_level);
        if (in.state[r] == RAIL_STOP && chance(300)) in.err[r] = err_t'(-256);
      end else if (sample_count[r] > 14) in.stale[r] = 1'b1;
      if (chance(2)) in.sense_fault[r] = !in.sense_fault[r];
    end

    // currents, Vin and temperature
    in.phase_valid = '0;
    for (int p = 0; p < NUM_PHASES; p++)
      if (chance(60)) begin
        in.phase_valid[p] = 1'b1;
        in.phase_cur[p] = cur_t'(chance(current_percent * 30) ? $urandom_range(200, 600) :
                                 $urandom_range(0, 300) - 100);
      end
    in.rail_valid = '0;
    for (int r = 0; r < NUM_RAILS; r++)
      if (chance(100)) begin
        in.rail_valid[r] = 1'b1;
        in.rail_cur[r] = cur_sum_t'(chance(current_percent * 30) ? $urandom_range(1000, 3500) :
                                    $urandom_range(0, 1500));
      end
    in.vin_valid = chance(20);
    if (in.vin_valid)
      in.vin = vt_t'(chance(global_percent * 50) ? $urandom_range(850, 1100) : $urandom_range(1100, 1300));
    in.temp_valid = chance(20);
    if (in.temp_valid)
      in.temp = VT_W'(chance(global_percent * 50) ? $urandom_range(650, 1100) : $urandom_range(0, 700) - 200);

    // without rail 1 its ports sit idle, as the top drives them
    if (!RAIL1_EN) begin
      in.run[1] = 1'b0;
      in.ss_done[1] = 1'b0;
      in.state[1] = RAIL_OFF;
      in.sample_valid[1] = 1'b0;
      in.rail_valid[1] = 1'b0;
      in.sense_fault[1] = 1'b0;
    end

    // leading edges
    in.lead = '0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      lead_count[p]++;
      if (lead_count[p] >= lead_period[p]) begin
        lead_count[p] = 0;
        in.lead[p] = 1'b1;
      end
    end

    // commands
    for (int r = 0; r < NUM_RAILS; r++) in.fault_clear[r] = chance(clear_percent);
    in.log_pop = chance(pop_percent);
  endtask

  // Drives the interfaces from the record
  task automatic apply_inputs();
    stage_fault = in.pins;
    for (int r = 0; r < NUM_RAILS; r++) begin
      sample_if.valid[r] = in.sample_valid[r];
      sample_if.err[r] = in.err[r];
      sample_if.stale[r] = in.stale[r];
      sample_if.sense_fault[r] = in.sense_fault[r];
      meas_if.rail_valid[r] = in.rail_valid[r];
      meas_if.rail_cur[r] = in.rail_cur[r];
      rail_if.run[r] = in.run[r];
      rail_if.ss_done[r] = in.ss_done[r];
      rail_if.dac[r] = in.dac[r];
      rail_if.state[r] = in.state[r];
      rail_if.ramp_busy[r] = 1'b0;
      rail_if.settled[r] = 1'b0;
      rail_if.vref[r] = in.dac[r];
      cfg_if.prot[r] = in.prot[r];
      cfg_if.fault_clear[r] = in.fault_clear[r];
      cfg_if.rail_enable[r] = in.rail_enable[r];
    end
    for (int p = 0; p < NUM_PHASES; p++) begin
      meas_if.phase_valid[p] = in.phase_valid[p];
      meas_if.phase_cur[p] = in.phase_cur[p];
      cfg_if.phase[p] = in.phase[p];
    end
    meas_if.vin_valid = in.vin_valid;
    meas_if.vin = in.vin;
    meas_if.temp_valid = in.temp_valid;
    meas_if.temp = in.temp;
    pwm_if.lead = in.lead;
    cfg_if.prot_glb = in.glb;
    stat_if.log_pop = in.log_pop;
  endtask

  function automatic void compare(prot_out_t expected);
    string what = "";
    if (safe_if.safe !== expected.safe)
      what = {what, $sformatf(" safe %04x/%04x", safe_if.safe, expected.safe)};
    if (safe_if.safe_low !== expected.safe_low)
      what = {what, $sformatf(" safe_low %04x/%04x", safe_if.safe_low, expected.safe_low)};
    if (safe_if.cut !== expected.cut)
      what = {what, $sformatf(" cut %04x/%04x", safe_if.cut, expected.cut)};
    if (safe_if.shutdown !== expected.shutdown)
      what = {what, $sformatf(" shutdown %b/%b", safe_if.shutdown, expected.shutdown)};
    if (safe_if.pgood !== expected.pgood)
      what = {what, $sformatf(" pgood %b/%b", safe_if.pgood, expected.pgood)};
    if (alert_oe !== expected.alert) what = {what, $sformatf(" alert %b/%b", alert_oe, expected.alert)};
    for (int r = 0; r < NUM_RAILS; r++)
      if (stat_if.prot[r] !== expected.stat[r])
        what = {what, $sformatf(" stat[%0d] %0x/%0x", r, stat_if.prot[r], expected.stat[r])};
    if (stat_if.stage_fault !== expected.stage_fault)
      what = {what, $sformatf(" stage_fault %04x/%04x", stat_if.stage_fault, expected.stage_fault)};
    if (stat_if.log_count !== 5'(expected.log_count))
      what = {what, $sformatf(" log_count %0d/%0d", stat_if.log_count, expected.log_count)};
    if (stat_if.log_dropped !== 16'(expected.log_dropped))
      what = {what, $sformatf(" log_dropped %0d/%0d", stat_if.log_dropped, expected.log_dropped)};
    if (stat_if.log_valid !== expected.log_valid)
      what = {what, $sformatf(" log_valid %b/%b", stat_if.log_valid, expected.log_valid)};
    if (expected.log_count != 0 && stat_if.log_head !== expected.log_head)
      what = {what, $sformatf(" log_head %016x/%016x", stat_if.log_head, expected.log_head)};
    if (what != "") begin
      mismatches++;
      tb_error($sformatf("cycle %0d (seed %0d): seen/expected%s", cycle, seed, what));
    end
  endfunction

  // Counts the cases that the run must reach
  function automatic void cover_cycle(prot_out_t expected, prot_state_t next);
    for (int r = 0; r < (RAIL1_EN ? 2 : 1); r++) begin
      if (rail_starts(model, in, r)) starts_by_cause[int'(start_cause(model, r))]++;
      if (next.latched[r] && !model.latched[r]) latches++;
      if (next.latched[r] && !model.latched[r] && in.prot[r].retries != 0 &&
          next.retry[r] > in.prot[r].retries)
        latches_above++;
      if (model.timer[r] == 1) hiccup_ends++;
      if (next.pgood[r] && !model.pgood[r]) pgood_rises++;
      if (model.pgood[r] && next.pgood[r] && next.out_count[r] > model.out_count[r]) pgood_holds++;
      if (model.pgood[r] && !next.pgood[r] && model.out_count[r] != 0 && next.out_count[r] == 0 &&
          in.ss_done[r] && !in.stale[r] && !expected.shutdown[r])
        pgood_filter_drops++;
    end
    if (next.log_dropped != model.log_dropped) drops++;
    if (in.log_pop && model.log_count != 0) pops++;
    if (expected.safe_low != '0) low_safe++;
    if (model.vin_wait && in.rail_enable != '0) vin_waits++;
    if ((model.sync2 & ~expected.shutdown[0]) != '0) flag_cuts++;
    for (int r = 0; r < NUM_RAILS; r++)
      if (in.state[r] == RAIL_STOP && in.sample_valid[r] && in.err[r] == err_t'(-256)) stop_full_scale++;
  endfunction

  // DIRECTED CASE: RETRY LIMIT LOWERED WHILE A RAIL HICCUPS
  // +retry_lower replaces the random traffic. Rail 0 hiccups on an over-voltage
  // that stays, and its active retries is changed at chosen points. The model is
  // compared in every cycle, and every shutdown is also checked against the
  // retry rules (Protection, Responses) with a count kept by the bench.
  localparam int RETRY_OFF = 256;  // hiccup_time 1
  localparam int LOG_ENTRIES = 16;

  event stepped;
  bit retry_fault = 1'b0;  // full-scale samples on rail 0
  longint first_cycle = 0;  // cycle 0 of the time counter
  int low_cycles[NUM_RAILS] = '{default: 0};  // cycles since the shutdown was last high
  int run_cycles[NUM_RAILS] = '{default: 0};
  bit rules_on = 1'b0;
  longint down_cycles[$];  // cycle d of every shutdown since the last clear
  longint down_start = -1;  // cycle d of the present shutdown
  bit latch_due = 1'b0;
  logic [3:0] own_count = '0;
  bit shutdown_before = 1'b1;  // the Vin wait holds the rail from reset
  bit clear_before = 1'b0;
  int unsigned dropped_total = 0;

  function automatic void check_retry_rules();
    prot_rail_stat_t stat = stat_if.prot[0];
    bit shutdown = safe_if.shutdown[0];
    string what = "";

    // count up by one as an off time ends, stopping at 15, and 0 after a clear
    if (clear_before) begin
      own_count = '0;
      down_start = -1;
      latch_due = 1'b0;
    end else if (down_start >= 0 && !latch_due && cycle == down_start + RETRY_OFF + 1 &&
                 own_count != 4'hf)
      own_count++;

    // a shutdown latches when the count is at or above a retries that is not 0
    if (shutdown && !shutdown_before) begin
      down_start = cycle;
      latch_due  = in.prot[0].retries != '0 && own_count >= in.prot[0].retries;
      down_cycles.push_back(cycle);
    end

    if (stat.retry_count !== own_count)
      what = {what, $sformatf(" RETRY_COUNT %0d, expected %0d", stat.retry_count, own_count)};
    if (down_start >= 0 && cycle > down_start) begin
      if (stat.latched !== latch_due)
        what = {what, $sformatf(" LATCHED %b, expected %b", stat.latched, latch_due)};
      if (stat.cause !== FAULT_OVP) what = {what, $sformatf(" CAUSE %0d", stat.cause)};
      if (!alert_oe) what = {what, " alert low"};
      if (latch_due && !shutdown) what = {what, " latched rail released"};
      if (!latch_due && cycle <= down_start + RETRY_OFF && !shutdown)
        what = {what, " off time ended early"};
      if (!latch_due && cycle == down_start + RETRY_OFF + 1 && shutdown)
        what = {what, " off time longer than 256 cycles"};
    end
    if (shutdown && safe_if.safe[7:0] !== 8'hff)
      what = {what, $sformatf(" safe %02x on a rail that is down", safe_if.safe[7:0])};
    if (what != "")
      tb_error($sformatf("cycle %0d, %0d cycles after the shutdown of cycle %0d:%s", cycle,
                         cycle - down_start, down_start, what));
    shutdown_before = shutdown;
    clear_before = in.fault_clear[0];
  endfunction

  // One cycle. Verilator inlines every call of the model functions, and a call
  // per scenario step kept the bench compiling for over ten minutes, so one
  // process steps and the scenario waits on stepped to set the next inputs.
  // Rail 0 goes from fault to off in the second cycle after its shutdown falls
  // and runs from the third, and soft start takes 64 cycles.
  task automatic directed_step();
    prot_out_t expected;
    @(negedge clk);
    rst_n = 1'b1;
    expected = prot_outputs(model, in, RAIL1_EN);
    for (int r = 0; r < NUM_RAILS; r++) begin
      if (expected.shutdown[r]) low_cycles[r] = 0;
      else if (low_cycles[r] < 3) low_cycles[r]++;
      in.run[r] = in.rail_enable[r] && (low_cycles[r] == 3);
      run_cycles[r] = in.run[r] ? run_cycles[r] + 1 : 0;
      in.ss_done[r] = (run_cycles[r] > 64);
      in.state[r] = (low_cycles[r] < 2) ? RAIL_FAULT : (low_cycles[r] == 2) ? RAIL_OFF :
          in.ss_done[r] ? RAIL_REGULATE : RAIL_SOFTSTART;
      sample_count[r]++;
      in.sample_valid[r] = in.rail_enable[r] && (sample_count[r] % 8 == 0);
    end
    in.err[0] = retry_fault ? err_t'(-256) : '0;

    apply_inputs();
    #1ps;
    expected = prot_outputs(model, in, RAIL1_EN);
    compare(expected);
    if (rules_on) check_retry_rules();
    model = prot_next(model, in, RAIL1_EN);
    cycle++;
    ->stepped;
  endtask

  task automatic directed_steps(int count);
    repeat (count) @(stepped);
  endtask

  task automatic retry_until_count(logic [3:0] count);
    longint limit = cycle + longint'(count + 1) * (RETRY_OFF + 64);
    while (stat_if.prot[0].retry_count != count && cycle < limit) @(stepped);
    if (stat_if.prot[0].retry_count != count)
      tb_error($sformatf("RETRY_COUNT never reached %0d", count));
  endtask

  task automatic retry_next_shutdown();
    longint limit = cycle + 2 * RETRY_OFF;
    longint last = down_start;
    while (down_start == last && cycle < limit) @(stepped);
    if (down_start == last) tb_error($sformatf("no shutdown after the one of cycle %0d", last));
  endtask

  // The latched state of the note after a fault that stays, then every log
  // entry in order with its decision cycle
  task automatic retry_expect_latched(int shutdowns, logic [3:0] count, string what);
    prot_rail_stat_t stat;
    logic [63:0] entry;
    int held = (shutdowns < LOG_ENTRIES) ? shutdowns : LOG_ENTRIES;
    directed_steps(8);
    stat = stat_if.prot[0];
    $display("%s: %0d shutdowns, LATCHED %b RETRY_COUNT %0d CAUSE %0d FLAGS %03x, log %0d dropped %0d",
             what, down_cycles.size(), stat.latched, stat.retry_count, stat.cause, stat.flags,
             stat_if.log_count, stat_if.log_dropped);
    if (!stat.latched || stat.retry_count != count || stat.cause != FAULT_OVP ||
        stat.flags != (9'(1) << (int'(FAULT_OVP) - 1)))
      tb_error($sformatf("%s: expected LATCHED 1, RETRY_COUNT %0d, CAUSE and FLAGS OVP", what,
                         count));
    if (!safe_if.shutdown[0] || safe_if.pgood[0] || !alert_oe)
      tb_error($sformatf("%s: shutdown %b pgood %b alert %b", what, safe_if.shutdown[0],
                         safe_if.pgood[0], alert_oe));
    if (down_cycles.size() != shutdowns)
      tb_error($sformatf("%s: %0d shutdowns, expected %0d", what, down_cycles.size(), shutdowns));
    dropped_total += shutdowns - held;
    if (stat_if.log_count != 5'(held) || stat_if.log_dropped != 16'(dropped_total))
      tb_error($sformatf("%s: LOG_COUNT %0d dropped %0d, expected %0d and %0d", what,
                         stat_if.log_count, stat_if.log_dropped, held, dropped_total));
    for (int k = 0; k < held && k < down_cycles.size(); k++) begin
      entry = {48'(down_cycles[k] - first_cycle), 7'd0, 1'b0, 4'd0, 4'(FAULT_OVP)};
      if (stat_if.log_head !== entry)
        tb_error($sformatf("%s: log entry %0d %016x, expected %016x", what, k, stat_if.log_head,
                           entry));
      in.log_pop = 1'b1;
      @(stepped);
      in.log_pop = 1'b0;
      @(stepped);
    end
    if (stat_if.log_count != 0) tb_error($sformatf("%s: log not empty after the pops", what));

    // the latch holds without a clear
    directed_steps(4 * RETRY_OFF);
  endtask

  task automatic retry_clear(logic [3:0] retries);
    prot_rail_stat_t stat;
    retry_fault = 1'b0;
    directed_steps(16);
    in.prot[0].retries = retries;
    in.fault_clear[0] = 1'b1;
    @(stepped);
    in.fault_clear[0] = 1'b0;
    directed_steps(300);
    stat = stat_if.prot[0];
    if (stat != '0 || safe_if.shutdown[0] || alert_oe)
      tb_error($sformatf("after the clear: PROT_STAT %0x shutdown %b alert %b", stat,
                         safe_if.shutdown[0], alert_oe));
    down_cycles.delete();
  endtask

  // Settings of both directed cases, reset, and the stepping process
  task automatic directed_start(logic [NUM_RAILS-1:0] rails);
    for (int r = 0; r < NUM_RAILS; r++) begin
      in.prot[r] = '0;
      in.prot[r].ovp_level = 12'd2000;
      in.prot[r].uvp_level = 12'd1200;
      in.prot[r].ocp_level = 12'd480;
      in.prot[r].tocp_level = 16'd3000;
      in.prot[r].cbc_count = 8'd4;
      in.prot[r].hiccup_time = 16'(RETRY_OFF / HICCUP_UNIT);
      in.prot[r].pgood_band = 8'd50;
    end
    in.glb.otp_level = vt_t'(900);
    in.glb.otp_clear = vt_t'(800);
    in.glb.uvlo_on = vt_t'(1000);
    in.glb.uvlo_off = vt_t'(950);
    for (int p = 0; p < NUM_PHASES; p++) begin
      in.phase[p] = '0;
      in.phase[p].enable = (p < 8) || rails[1];
      in.phase[p].rail = (p >= 8);
    end
    in.rail_enable = rails;
    apply_inputs();
    repeat (4) @(negedge clk);
    first_cycle = cycle;
    fork
      forever directed_step();
    join_none

    // a Vin result ends the wait, and the rails start and regulate
    in.vin_valid = 1'b1;
    in.vin = vt_t'(1200);
    @(stepped);
    in.vin_valid = 1'b0;
    directed_steps(300);
    for (int r = 0; r < NUM_RAILS; r++)
      if (rails[r] && (safe_if.shutdown[r] || !safe_if.pgood[r]))
        tb_error($sformatf("rail %0d not in power good before the fault", r));
  endtask

  task automatic run_retry_case();
    rules_on = 1'b1;
    directed_start(2'b01);

    // endless retries lowered to 2 in the off time of the sixth shutdown, at a
    // count of 5, so the seventh latches at 6
    retry_fault = 1'b1;
    retry_until_count(4'd5);
    retry_next_shutdown();
    directed_steps(100);
    in.prot[0].retries = 4'd2;
    retry_next_shutdown();
    retry_expect_latched(7, 4'd6, "lowered to 2 in an off time");

    // at the limit, as before the change
    retry_clear(4'd2);
    retry_fault = 1'b1;
    retry_until_count(4'd2);
    retry_next_shutdown();
    retry_expect_latched(3, 4'd2, "retries 2 from a count of 0");

    // lowered to 3 as the fifth off time ends, before the restart runs
    retry_clear(4'd0);
    retry_fault = 1'b1;
    retry_until_count(4'd5);
    in.prot[0].retries = 4'd3;
    retry_next_shutdown();
    retry_expect_latched(6, 4'd5, "lowered to 3 in a restart");

    // endless retries stop at 15, then 1 latches the seventeenth shutdown
    retry_clear(4'd0);
    retry_fault = 1'b1;
    retry_until_count(4'd15);
    retry_next_shutdown();
    directed_steps(100);
    in.prot[0].retries = 4'd1;
    retry_next_shutdown();
    retry_expect_latched(17, 4'd15, "lowered to 1 at a count of 15");

    retry_clear(4'd0);
    $display("cycles %0d, mismatching cycles %0d", cycle, mismatches);
    tb_finish();
  endtask

  // DIRECTED CASE: A START THAT FINDS ITS LOG SLOT TAKEN
  // +log_slot, default build. A Vin result below uvlo_off takes both rails
  // down in cycle d, so the entry of rail 1 waits through d+1. A fault_clear of
  // rail 1 in d+1 starts a new shutdown while that entry waits, and the new
  // entry must be dropped and counted (Protection, Fault log).
  task automatic run_slot_case();
    longint down_at;
    logic [63:0] entry;
    directed_start(2'b11);

    in.vin_valid = 1'b1;
    in.vin = vt_t'(900);
    @(stepped);
    in.vin_valid = 1'b0;
    @(stepped);
    down_at = cycle - 1;
    if (safe_if.shutdown !== 2'b11)
      tb_error($sformatf("shutdown %b at the UVLO decision", safe_if.shutdown));
    in.fault_clear[1] = 1'b1;
    @(stepped);
    in.fault_clear[1] = 1'b0;
    directed_steps(8);

    $display("UVLO with a clear of rail 1 in the next cycle: LOG_COUNT %0d dropped %0d, PROT_STAT %0x %0x",
             stat_if.log_count, stat_if.log_dropped, stat_if.prot[0], stat_if.prot[1]);
    if (stat_if.log_count != 5'd2 || stat_if.log_dropped != 16'd1)
      tb_error("expected two entries held and one dropped");
    if (stat_if.prot[1].cause != FAULT_UVLO ||
        stat_if.prot[1].flags != (9'(1) << (int'(FAULT_UVLO) - 1)))
      tb_error("rail 1 status after the second start, expected cause and flag UVLO");
    for (int r = 0; r < 2; r++) begin
      entry = {48'(down_at - first_cycle), 7'd0, 1'(r), 4'd0, 4'(FAULT_UVLO)};
      if (stat_if.log_head !== entry)
        tb_error($sformatf("log entry %0d %016x, expected %016x", r, stat_if.log_head, entry));
      in.log_pop = 1'b1;
      @(stepped);
      in.log_pop = 1'b0;
      @(stepped);
    end

    // Vin returns and both rails start again
    in.vin_valid = 1'b1;
    in.vin = vt_t'(1200);
    @(stepped);
    in.vin_valid = 1'b0;
    directed_steps(300);
    if (safe_if.shutdown != 2'b00) tb_error("rails still down after Vin returned");
    $display("cycles %0d, mismatching cycles %0d", cycle, mismatches);
    tb_finish();
  endtask

  // MAIN LOOP
  int reset_cycles = 0;

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", cycles_to_run));
    drive_enable = $test$plusargs("enable");
    void'($urandom(seed));
    under_seed = seed;
    in = '{state: '{default: RAIL_OFF}, default: '0};
    for (int r = 0; r < NUM_RAILS; r++) begin
      in.err[r] = '0;
      in.dac[r] = 12'd1600;
      in.rail_cur[r] = '0;
      in.state[r] = RAIL_OFF;
      stop_left[r] = 0;
      enabled[r] = 1'b1;
      run_delay[r] = 10;
      ss_delay[r] = 50;
      sample_count[r] = r * 3;
    end
    for (int p = 0; p < NUM_PHASES; p++) in.phase_cur[p] = '0;
    for (int k = 0; k < 9; k++) starts_by_cause[k] = 0;
    random_config();
    cfg_if.pwm = '0;
    cfg_if.refc = '0;
    cfg_if.afe_rail = '0;
    cfg_if.comp = '0;
    cfg_if.phm = '0;
    cfg_if.atr = '0;
    cfg_if.bank = '0;
    cfg_if.bank_sel = '0;
    cfg_if.afe = '0;
    cfg_if.bal = '0;
    cfg_if.tlm = '0;
    cfg_if.target_valid = '0;
    cfg_if.target = '0;
    cfg_if.tlm_clear = 1'b0;
    pwm_if.state = '0;
    pwm_if.fine = '0;
    pwm_if.trail = '0;
    pwm_if.mid_on = '0;
    pwm_if.skipped = '0;
    model = prot_reset();
    if ($test$plusargs("retry_lower")) run_retry_case();
    else if ($test$plusargs("log_slot")) run_slot_case();
    else run_random();
  end

  task automatic run_random();
    apply_inputs();
    reset_cycles = 4;

    while (cycle < cycles_to_run) begin
      prot_out_t expected;
      prot_state_t next;
      @(negedge clk);
      if (reset_cycles == 0 && cycle > 100 && $urandom_range(0, 39999) == 0) begin
        reset_cycles = $urandom_range(1, 5);
        resets_in_traffic++;
      end
      rst_n = (reset_cycles == 0);
      if (reset_cycles > 0) reset_cycles--;
      if (cycle % 20000 == 0) random_config();
      drive_cycle();
      apply_inputs();
      #1ps;
      expected = prot_outputs(model, in, RAIL1_EN);
      if (checking) compare(expected);
      next = rst_n ? prot_next(model, in, RAIL1_EN) : prot_reset();
      if (rst_n && checking) cover_cycle(expected, next);
      model = next;
      if (!rst_n) checking = 1'b1;
      cycle++;
    end
    report();
  endtask

  task automatic report();
    string missing = "";
    $display("cycles %0d, mismatching cycles %0d, resets in traffic %0d", cycle, mismatches,
             resets_in_traffic);
    for (int k = 1; k < 9; k++) $display("shutdowns with cause %0d: %0d", k, starts_by_cause[k]);
    $display("latches %0d (%0d above the limit), hiccup ends %0d, log drops %0d, pops %0d, low-side safe %0d cycles",
             latches, latches_above, hiccup_ends, drops, pops, low_safe);
    $display("pgood rises %0d, held samples %0d, drops by the filter %0d, cycles with a cut by a flag %0d",
             pgood_rises, pgood_holds, pgood_filter_drops, flag_cuts);
    $display("cycles with an enabled rail in the Vin wait %0d", vin_waits);
    for (int k = 1; k < 9; k++) if (starts_by_cause[k] == 0) missing = {missing, $sformatf(" cause %0d", k)};
    if (latches == 0) missing = {missing, " latch"};
    if (hiccup_ends == 0) missing = {missing, " hiccup end"};
    if (drops == 0) missing = {missing, " log drop"};
    if (pops == 0) missing = {missing, " pop"};
    if (low_safe == 0) missing = {missing, " low-side safe state"};
    if (pgood_rises == 0) missing = {missing, " pgood rise"};
    if (resets_in_traffic == 0) missing = {missing, " reset in traffic"};
    if (stop_full_scale == 0) missing = {missing, " full-scale sample in stop"};
    if (drive_enable && vin_waits == 0) missing = {missing, " Vin wait"};
    if (missing != "") tb_error({"cases never reached:", missing});
    tb_finish();
  endtask

  // WATCHDOG
  initial begin
    #1ps;
    repeat (2 * cycles_to_run + 1000) @(posedge clk);
    tb_error("watchdog expired");
    tb_finish();
  end

endmodule
