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
  end

  task automatic report();
    string missing = "";
    $display("cycles %0d, mismatching cycles %0d, resets in traffic %0d", cycle, mismatches,
             resets_in_traffic);
    for (int k = 1; k < 9; k++) $display("shutdowns with cause %0d: %0d", k, starts_by_cause[k]);
    $display("latches %0d, hiccup ends %0d, log drops %0d, pops %0d, low-side safe %0d cycles",
             latches, hiccup_ends, drops, pops, low_safe);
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
