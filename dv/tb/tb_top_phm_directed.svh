// PHASE MANAGER AND BALANCE HELPERS

// Balance gains within both gain rules of the balance note on this plant
localparam int BAL_GAIN_SHIFT = 5;
localparam int BAL_TRIM_LIMIT = 64;

// Auto-mode levels, 0.125 A per phase
localparam int ADD_LEVEL = 240;  // 30 A
localparam int DROP_LEVEL = 160;  // 20 A
localparam real BAL_SPREAD_BOUND = 4.0;  // percent of the mean

task automatic program_balance(bit enable, int gain_shift, int trim_limit);
  wr(REG_BAL_CTRL, 32'(enable) | (32'(gain_shift) << 4) | (32'(trim_limit) << 16));
endtask

task automatic program_derate(int knee, int slope);
  wr(REG_BAL_TEMP, 32'(knee) | (32'(slope) << 16));
endtask

// DCR spread from -spread to +spread across the rail's phases, in index order
task automatic spread_dcr(int rail, real spread);
  int count = 0;
  int index = 0;
  for (int p = 0; p < NUM_PHASES; p++) if (setup[rail].phases[p]) count++;
  for (int p = 0; p < NUM_PHASES; p++) begin
    if (!setup[rail].phases[p]) continue;
    plant.dcr[p] = 0.2e-3 * (1.0 - spread + 2.0 * spread * real'(index) / real'(count - 1));
    index++;
  end
endtask

// Phase currents averaged over the given number of cycles
task automatic average_currents(int rail, int length, output real average[NUM_PHASES]);
  for (int p = 0; p < NUM_PHASES; p++) average[p] = 0.0;
  repeat (length) begin
    @(posedge clk);
    for (int p = 0; p < NUM_PHASES; p++)
    if (setup[rail].phases[p]) average[p] += phase_current[p] / real'(length);
  end
endtask

// Largest deviation of a phase from its weighted share of the rail current, in percent
function automatic real share_spread(int rail, real average[NUM_PHASES], int weight[NUM_PHASES],
                                     bit verbose = 1'b1);
  real total = 0.0;
  real weights = 0.0;
  real worst = 0.0;
  for (int p = 0; p < NUM_PHASES; p++) begin
    if (!setup[rail].phases[p]) continue;
    total += average[p];
    weights += real'(weight[p]);
  end
  for (int p = 0; p < NUM_PHASES; p++) begin
    automatic real share;
    automatic real deviation;
    if (!setup[rail].phases[p]) continue;
    share = total * real'(weight[p]) / weights;
    deviation = 100.0 * (average[p] - share) / share;
    if (deviation < 0.0) deviation = -deviation;
    if (deviation > worst) worst = deviation;
    if (verbose)
      $display("phase %2d: %7.2f A, share %7.2f A, %6.2f %%, trim %0d", p, average[p], share,
               100.0 * (average[p] - share) / share, int'(dut.trim_if.trim[p]));
  end
  return worst;
endfunction

// One rail of 12 phases at 600 A with a DCR spread of plus and minus 10%,
// measured 400 us after reset. The rail's edges differ by their trims, so the
// edge checker, which follows one edge per rail, leaves this rail alone, and
// the loop is timed on phase 0, because a new trim can leave one edge where it
// was while the others move.
task automatic balance_run(string what, int weight[NUM_PHASES], int knee, int slope,
                           real temperature, output real spread,
                           input int gain_shift = BAL_GAIN_SHIFT);
  real average[NUM_PHASES];
  longint measure_at;
  rail_used = 2'b01;
  setup[0].phases = 16'h0fff;
  setup[0].n_max = 12;
  use_balance_ocp(0);
  fork
    bring_up();
    begin
      @(posedge clk);
      spread_dcr(0, 0.10);
      vt_value[1] = temperature;
    end
  join
  edges.phases[0] = '0;

  // Switch the mask one cycle after a sample opens its window, before any edge
  // moves for it, so no open window sees the mask change.
  @(posedge clk iff err_valid[0]);
  @(posedge clk);
  loop_mask[0] = 16'h0001;
  for (int p = 0; p < NUM_PHASES; p++)
  if (setup[0].phases[p]) wr(phase_reg(p, P_BAL), 32'(weight[p]) | (32'd512 << 16));
  program_derate(knee, slope);
  program_balance(1'b1, gain_shift, BAL_TRIM_LIMIT);
  plant.set_load(0, 600.0, 20.0);
  measure_at = reset_end_cycle + longint'(400.0 * CYCLES_PER_US) - longint'(setup[0].period);
  while (ended_cycle() < measure_at) @(posedge clk);
  average_currents(0, setup[0].period, average);
  spread = share_spread(0, average, weight);
  $display("%s: worst phase %.2f %% from its share at %.1f us", what, spread,
           real'(ended_cycle() - reset_end_cycle) / CYCLES_PER_US);
  if (spread > BAL_SPREAD_BOUND)
    tb_error($sformatf("%s: a phase is %.2f %% from its share (bound %.1f %%)", what, spread,
                       BAL_SPREAD_BOUND));
endtask

// PHASE TABLE FOLLOWER
// The pin checker's order and spacing check follows every applied table. It
// is off from an apply until two full periods have passed, which is the
// settled rule, and the mask of each new table must be the lowest members.
// The loop monitor keeps every phase of the rail, because the modulator
// writes the edges of dropped phases too.
bit follow_tables = 1'b0;
int tables_applied[NUM_RAILS];
longint settle_until[NUM_RAILS];

function automatic phase_mask_t first_members(int rail, int count);
  phase_mask_t mask = '0;
  int taken = 0;
  for (int p = 0; p < NUM_PHASES; p++) begin
    if (setup[rail].phases[p] && taken < count) begin
      mask[p] = 1'b1;
      taken++;
    end
  end
  return mask;
endfunction

for (genvar r = 0; r < NUM_RAILS; r++) begin : g_follow
  initial begin
    tables_applied[r] = 0;
    settle_until[r] = 0;
    forever begin
      @(posedge clk);
      if (!follow_tables || !rst_n) continue;
      if (dut.table_if.ack[r] && dut.table_if.req[r]) begin
        automatic phase_mask_t mask = dut.table_if.mask[r];
        automatic int count = int'(dut.table_if.count[r]);
        automatic int period = int'(dut.table_if.period[r]);
        tables_applied[r]++;
        if (mask != first_members(r, count))
          tb_error($sformatf("rail %0d: table mask %04h is not the lowest %0d members", r, mask,
                             count));
        order_enable[r] = 1'b0;
        active_mask[r] = mask;
        order_period[r] = period;
        settle_until[r] = ended_cycle() + 2 * longint'(period) + 2;
      end else if ((dut.pwm_if.skipped & setup[r].phases) != '0) begin
        // a skipped pulse ends the settled state, as an apply does
        order_enable[r]  = 1'b0;
        settle_until[r]  = ended_cycle() + 2 * longint'(order_period[r]) + 2;
      end else if (!order_enable[r] && ended_cycle() >= settle_until[r] && active_mask[r] != '0) begin
        order_enable[r] = 1'b1;
      end
    end
  end
end

task automatic program_phm(int rail, bit auto_en, int n_max, int n_min, int dwell, int add_level,
                           int drop_level);
  wr(rail_reg(rail, R_PHM_CTRL), 32'(auto_en) | (32'(n_max) << 8) | (32'(n_min) << 16) |
     (32'(dwell) << 24));
  wr(rail_reg(rail, R_PHM_LEVEL), 32'(add_level) | (32'(drop_level) << 16));
endtask

task automatic program_light(int rail, bit light_en, int de_ratio, int entry, int exit_level);
  wr(rail_reg(rail, R_PHM_LIGHT), 32'(light_en) | (32'(de_ratio) << 8));
  wr(rail_reg(rail, R_PHM_LIGHT_LEVEL), 32'(entry) | (32'(exit_level) << 16));
endtask

task automatic read_phm_fields(int rail, output int count, output bit light, output int adds,
                        output int drops);
  logic [31:0] word;
  rd(rail_reg(rail, R_PHM_STAT), word);
  count = int'(word[4:0]);
  light = word[8];
  adds = int'(word[23:16]);
  drops = int'(word[31:24]);
endtask

// Expected phase count for a steady current, from the add and drop rule.
// Adding stops at the lowest n with I <= n * add_level, dropping at the
// highest n with I >= (n - 1) * drop_level.
function automatic int count_after_rise(real amps, int n_full, int n_min = 1);
  int code = int'(amps * 8.0);
  int n = n_min;
  while (n < n_full && code > n * ADD_LEVEL) n++;
  return n;
endfunction

function automatic int count_after_fall(real amps, int n_full, int n_min = 1);
  int code = int'(amps * 8.0);
  int n = code / DROP_LEVEL + 1;
  if (n < n_min) n = n_min;
  return (n > n_full) ? n_full : n;
endfunction

// Waits until the applied count of a rail reaches a value, with a time-out
task automatic wait_count(int rail, int count, real timeout_us, string what);
  longint limit = ended_cycle() + longint'(timeout_us * CYCLES_PER_US);
  while (int'(dut.stat_if.phm[rail].count) != count) begin
    @(posedge clk);
    if (ended_cycle() > limit) begin
      tb_error($sformatf("%s: rail %0d count %0d, expected %0d after %.0f us", what, rail,
                         dut.stat_if.phm[rail].count, count, timeout_us));
      $display("%s: table req %b ready %b, rail current %0d, skipped %04h", what,
               dut.table_if.req[rail], dut.table_if.ready[rail], dut.meas_if.rail_cur[rail],
               dut.pwm_if.skipped);
      return;
    end
  end
  $display("%s: rail %0d at %0d phases, %.1f us", what, rail, count,
           real'(ended_cycle() - reset_end_cycle) / CYCLES_PER_US);
endtask

// Rail with auto mode
task automatic auto_bring_up(bit [NUM_RAILS-1:0] rails, phase_mask_t phases[NUM_RAILS]);
  rail_used = rails;
  for (int r = 0; r < NUM_RAILS; r++) begin
    setup[r].phases = phases[r];
    setup[r].n_max = 16;
  end
  follow_tables = 1'b1;
  bring_up();
  for (int r = 0; r < NUM_RAILS; r++) begin
    if (!rails[r]) continue;
    edges.phases[r] = '0;  // count changes preload the compensator
    program_phm(r, 1'b1, 16, 1, 4, ADD_LEVEL, DROP_LEVEL);
    commit(r);
  end
endtask

// Ramps the load and checks that the count follows the add and drop rule.
// The load points keep clear of the thresholds by more than the sense error.
task automatic ramp_and_check(int rail, real amps, real ramp_us, int n_full, string what,
                              int n_min = 1);
  int expected;
  bit rising = amps > plant.load[rail];
  plant.set_load(rail, amps, ramp_us);
  run_us(ramp_us);
  expected = rising ? count_after_rise(amps, n_full, n_min) :
      count_after_fall(amps, n_full, n_min);
  wait_count(rail, expected, 200.0, what);
endtask

// A step faster than any add leaves the count anywhere the rule holds once
// the load is steady: an insertion takes it to N_FULL, and the rail sum of
// the recovery, which runs above the load, can add past the lowest count.
task automatic step_and_check(int rail, real amps, real ramp_us, int n_full, string what,
                              int n_min);
  int lowest = count_after_rise(amps, n_full, n_min);
  int highest = count_after_fall(amps, n_full, n_min);
  int count;
  plant.set_load(rail, amps, ramp_us);
  run_us(ramp_us + 200.0);
  count = int'(dut.stat_if.phm[rail].count);
  $display("%s: rail %0d at %0d phases, steady from %0d to %0d", what, rail, count, lowest,
           highest);
  if (count < lowest || count > highest)
    tb_error($sformatf("%s: rail %0d count %0d outside %0d to %0d", what, rail, count, lowest,
                       highest));
endtask

// TESTS

task automatic test_phm_balance();
  int weight[NUM_PHASES] = '{default: 128};
  real spread;
  balance_run("balance", weight, 2047, 0, 40.0, spread);
  $display("MEASURE balance_spread %.2f %% bound %.1f", spread, BAL_SPREAD_BOUND);
endtask
`VGV_TEST(phm_balance)

// Uniform derate above the knee: at 60 degC (code 480) and a knee of 440
// every weight falls by 40, so the shares stay equal.
task automatic test_phm_balance_derate();
  int weight[NUM_PHASES] = '{default: 128};
  real spread;
  balance_run("balance, uniform derate", weight, 440, 16, 60.0, spread);
endtask
`VGV_TEST(phm_balance_derate)

// One phase at half weight carries half a share.
task automatic test_phm_balance_weight();
  int weight[NUM_PHASES] = '{default: 128};
  real spread;
  weight[5] = 64;
  balance_run("balance, one half weight", weight, 2047, 0, 40.0, spread);
endtask
`VGV_TEST(phm_balance_weight)

// Balance run that is also checked over every period from 400 us to 1 ms,
// because the trims of a slow integrator swing over about 160 us.
task automatic balance_window_run(string what, int gain_shift);
  int weight[NUM_PHASES] = '{default: 128};
  real average[NUM_PHASES];
  real spread;
  real window;
  real worst;
  longint worst_at;
  longint window_end = reset_end_cycle + longint'(1000.0 * CYCLES_PER_US);

  balance_run(what, weight, 2047, 0, 40.0, spread, gain_shift);
  worst = spread;
  worst_at = ended_cycle();

  while (ended_cycle() + longint'(setup[0].period) <= window_end) begin
    average_currents(0, setup[0].period, average);
    window = share_spread(0, average, weight, 1'b0);
    if (window > worst) begin
      worst = window;
      worst_at = ended_cycle();
    end
  end

  $display("%s: worst phase %.2f %% from its share up to %.1f us, at %.1f us", what, worst,
           real'(ended_cycle() - reset_end_cycle) / CYCLES_PER_US,
           real'(worst_at - reset_end_cycle) / CYCLES_PER_US);
  if (worst > BAL_SPREAD_BOUND)
    tb_error($sformatf("%s: a phase is %.2f %% from its share (bound %.1f %%)", what, worst,
                       BAL_SPREAD_BOUND));
endtask

// Default set with its second pole placed at pole_hz, which the default set
// leaves at zero. The PD gains are scaled by 1 - pole, so the loop gain below
// the pole is kept and the step of one error LSB shrinks by the same factor.
function automatic coefficients_t ripple_filtered(coefficients_t c, real pole_hz);
  localparam real TWO_PI = 6.283185307179586;
  real pole = $exp(-TWO_PI * pole_hz * real'(SAMPLE_DIV) * CLK_PERIOD_S);
  real first = real'(c.a1) / 65536.0;
  c.b0 = int'(real'(c.b0) * (1.0 - pole));
  c.b1 = int'(real'(c.b1) * (1.0 - pole));
  c.a1 = int'((first + pole) * 65536.0);
  c.a2 = int'(-first * pole * 65536.0);
  return c;
endfunction

// Gain shift 7 with the default set, where the proportional term alone holds
// a phase hit by the on-time step of the voltage loop several amperes from
// its share.
task automatic test_phm_balance_gain7();
  balance_window_run("balance, gain shift 7", 7);
endtask
`VGV_TEST(phm_balance_gain7)

// The same with the second pole of the default set at 1 MHz, below the
// error pattern that the phase offsets lock to the samples.
task automatic test_phm_balance_gain7_filtered();
  coefficients = ripple_filtered(default_coefficients(), 1.0e6);
  $display("filtered set %0d %0d %0d %0d %0d", coefficients.ki, coefficients.b0, coefficients.b1,
           coefficients.a1, coefficients.a2);
  balance_window_run("balance, gain shift 7, filtered set", 7);
endtask
`VGV_TEST(phm_balance_gain7_filtered)

// Slow ramps over the full range on one rail of 16 phases, then fast ones.
// The slow ramps rise at most 2 A/us, which the adds follow from one phase.
// The 5 us ramps rise 79 A/us, faster than any add. The default build arms
// the engine for them, and the build without it raises N_MIN before them to
// 400 A / 48 A rounded up, 9 phases.
task automatic test_phm_add_drop();
  phase_mask_t phases[NUM_RAILS] = '{16'hffff, 16'h0000};
  int count;
  bit light;
  int adds;
  int drops;
  int fast_n_min = fast_ramp_n_min(400.0);
  setup[1].phases = '0;
  ramp_user_setup(0);
  auto_bring_up(2'b01, phases);
  ramp_user_start();
  ramp_user_arm(0);
  wait_count(0, 1, 200.0, "unloaded");
  ramp_and_check(0, 170.0, 100.0, 16, "slow ramp to 170 A");
  ramp_and_check(0, 470.0, 150.0, 16, "slow ramp to 470 A");
  ramp_and_check(0, 110.0, 150.0, 16, "slow ramp to 110 A");
  ramp_and_check(0, 5.0, 150.0, 16, "slow ramp to 5 A");
  if (fast_n_min > 1) begin
    program_phm(0, 1'b1, 16, fast_n_min, 4, ADD_LEVEL, DROP_LEVEL);
    commit(0);
    wait_count(0, fast_n_min, 200.0, "N_MIN raised");
  end
  step_and_check(0, 400.0, 5.0, 16, "fast ramp to 400 A", fast_n_min);
  ramp_and_check(0, 10.0, 5.0, 16, "fast ramp to 10 A", fast_n_min);
  check_regulation(2'b01, 20.0, 30.0, "after the ramps");
  read_phm_fields(0, count, light, adds, drops);
  $display("add and drop: %0d adds, %0d drops, %0d tables", adds, drops, tables_applied[0]);
  // A drop takes one phase: 15 on the slow ramps, then at least from 14 to
  // N_MIN. An add can take several, so only one per rise is certain.
  if (adds < 3 || drops < 29 - fast_n_min)
    tb_error($sformatf("only %0d adds and %0d drops over the full range", adds, drops));
endtask
`VGV_TEST(phm_add_drop)

// Eight and eight across two rails, ramped in opposite directions. Rail 0
// rises at 3.8 A/us from one phase. The add to two applies 4 to 6 us after
// the 30 A level, with phase 0 near 40 A, and the sag recovery then raises
// the rail sum faster than the load, so the rail relies on the engine.
task automatic test_phm_two_rails();
  phase_mask_t phases[NUM_RAILS] = '{16'h00ff, 16'hff00};
  if (!RAIL1_EN) return;
  ramp_user_setup(0);
  ramp_user_setup(1);
  auto_bring_up(2'b11, phases);
  ramp_user_start();
  ramp_user_arm(0);
  ramp_user_arm(1);
  wait_count(0, 1, 200.0, "rail 0 unloaded");
  wait_count(1, 1, 200.0, "rail 1 unloaded");
  plant.set_load(1, 230.0, 60.0);
  ramp_and_check(0, 230.0, 60.0, 8, "rail 0 up");
  wait_count(1, 8, 200.0, "rail 1 up");
  plant.set_load(1, 15.0, 60.0);
  ramp_and_check(0, 70.0, 60.0, 8, "rail 0 down");
  wait_count(1, 1, 200.0, "rail 1 down");
  check_regulation(2'b11, 20.0, 30.0, "two rails after the ramps");
  check_atr_counters();
endtask
`VGV_TEST(phm_two_rails)

// A period change committed so that it lands on the wrap at which the rail
// decides to add a phase: both must arrive in one table at one wrap. An add
// needs no dwell, so the commit is written as soon as the add pipeline asks
// for more phases, which it does before the deciding wrap. A request that
// comes too close to the wrap for the commit is reported, not skipped.
task automatic test_phm_add_period();
  phase_mask_t phases[NUM_RAILS] = '{16'h00ff, 16'h0000};
  bit seen = 1'b0;
  setup[1].phases = '0;
  // The rail runs two and three phases, below the range of the default set
  coefficients = range_coefficients(0, 8);
  auto_bring_up(2'b01, phases);
  // Two phases at 40 A is the count of a rise, so the drops from eight must
  // end before the load comes. From three, 40 A is inside the hysteresis.
  wait_count(0, 1, 200.0, "unloaded");
  plant.set_load(0, 40.0, 40.0);
  wait_count(0, 2, 200.0, "at 40 A");
  setup[0].period = 480;
  wr(rail_reg(0, R_PWM_PERIOD), pwm_period_word(0));
  plant.set_load(0, 70.0, 10.0);
  fork
    begin
      longint limit = ended_cycle() + longint'(100.0 * CYCLES_PER_US);
      int left;
      while (!(dut.u_phm.g_rail[0].g_on.u_rail.need_q > dut.u_phm.g_rail[0].g_on.u_rail.count_q)
             && ended_cycle() < limit)
        @(posedge clk);
      left = int'(dut.u_dpwm.g_rail[0].u_counter.period_q) -
          int'(dut.u_dpwm.g_rail[0].u_counter.count_q) - 1;
      if (left < COMMIT_SETUP + 24)
        tb_error($sformatf("the add was asked for %0d cycles before its wrap, too late to commit",
                           left));
      wr(rail_reg(0, R_CMD), 32'b1 << CMD_COMMIT);
    end
    begin
      longint limit = ended_cycle() + longint'(200.0 * CYCLES_PER_US);
      while (!seen && ended_cycle() < limit) begin
        @(posedge clk);
        if (dut.table_if.ack[0] && dut.table_if.req[0] && dut.table_if.count[0] == 5'd3 &&
            dut.stat_if.phm[0].count == 5'd2) begin
          seen = 1'b1;
          $display("the add to 3 applied at period %0d", dut.table_if.period[0]);
          if (dut.table_if.period[0] != 11'd480)
            tb_error($sformatf("the add to 3 applied at period %0d, without the period change",
                               dut.table_if.period[0]));
        end
      end
      if (!seen) tb_error("the add to 3 never applied");
    end
  join
  wait_not_pending(0);
  wait_count(0, 3, 200.0, "at 70 A");
  check_regulation(2'b01, 20.0, 30.0, "after the period change");
endtask
`VGV_TEST(phm_add_period)

// Light load: entry at one phase below the entry level, diode emulation and
// skipped pulses at the pins, exit on a load step. Without LIGHT_LOAD_EN the
// rail must stay in normal mode.
task automatic watch_phase_pins(int phase, real microseconds, output int pulses,
                                output int low_to_tri, output int idle_periods);
  pwm_cmd_e last = pwm_cmd[phase];
  int since_high = 0;
  int tri_run = -1;  // cycles in TRI after a low interval, -1 outside one
  pulses = 0;
  low_to_tri = 0;
  idle_periods = 0;
  repeat (int'(microseconds * CYCLES_PER_US)) begin
    @(posedge clk);
    if (pwm_cmd[phase] == PWM_HIGH && last != PWM_HIGH) begin
      pulses++;
      since_high = 0;
    end
    // A turn-on passes through TRI for the dead time, so only a longer stay
    // in TRI after LOW is the end of a diode-emulation interval.
    if (pwm_cmd[phase] == PWM_TRI && last == PWM_LOW) tri_run = 0;
    else if (pwm_cmd[phase] != PWM_TRI) tri_run = -1;
    if (tri_run >= 0) begin
      tri_run++;
      if (tri_run == 8) low_to_tri++;
    end
    since_high++;
    if (since_high % setup[0].period == 0) idle_periods++;
    last = pwm_cmd[phase];
  end
endtask

task automatic test_phm_light_load();
  phase_mask_t phases[NUM_RAILS] = '{16'h00ff, 16'h0000};
  int pulses;
  int low_to_tri;
  int idle_periods;
  longint limit;
  longint exits;
  longint starts;
  setup[1].phases = '0;
  // One phase in and out of light load needs a set for one to eight phases,
  // and the current scaling needs DE_RATIO matched to the plant.
  coefficients = range_coefficients(0, 8);
  auto_bring_up(2'b01, phases);
  program_light(0, 1'b1, matched_de_ratio(0), 40, 120);
  commit(0);
  plant.set_load(0, 2.0, 5.0);
  wait_count(0, 1, 200.0, "light load");
  limit = ended_cycle() + longint'(100.0 * CYCLES_PER_US);
  while (!dut.stat_if.phm[0].light && ended_cycle() < limit) @(posedge clk);
  if (LIGHT_LOAD_EN != dut.stat_if.phm[0].light)
    tb_error($sformatf("light-load flag %0b at 2 A with LIGHT_LOAD_EN %0b",
                       dut.stat_if.phm[0].light, LIGHT_LOAD_EN));

  // Diode emulation: low intervals that end in tri-state
  watch_phase_pins(0, 60.0, pulses, low_to_tri, idle_periods);
  $display("2 A: %0d pulses, %0d low-to-tri ends, %0d periods without a pulse", pulses,
           low_to_tri, idle_periods);
  if (LIGHT_LOAD_EN && low_to_tri == 0) tb_error("no diode-emulation end at the pins");
  if (!LIGHT_LOAD_EN && low_to_tri != 0) tb_error("diode emulation without LIGHT_LOAD_EN");
  check_regulation(2'b01, 20.0, 30.0, "2 A");

  // Pulse skipping with no load
  plant.set_load(0, 0.0, 0.0);
  run_us(40.0);
  watch_phase_pins(0, 100.0, pulses, low_to_tri, idle_periods);
  $display("0 A: %0d pulses, %0d low-to-tri ends, %0d periods without a pulse", pulses,
           low_to_tri, idle_periods);
  if (LIGHT_LOAD_EN && idle_periods == 0) tb_error("no skipped period at the pins with no load");
  check_regulation(2'b01, 20.0, 30.0, "0 A");

  // Ramp out
  exits = edges.exit_requests[0] + edges.event_requests[0];
  starts = edges.regulate_starts[0];
  plant.set_load(0, 40.0, 20.0);
  limit = ended_cycle() + longint'(100.0 * CYCLES_PER_US);
  while (dut.stat_if.phm[0].light && ended_cycle() < limit) @(posedge clk);
  if (dut.stat_if.phm[0].light) tb_error("rail 0 did not leave light load at 40 A");
  // An exit from light load asks for every member, so the count comes down to
  // the load. Without light load the count rises to it.
  wait_count(0, LIGHT_LOAD_EN ? count_after_fall(40.0, 8) : count_after_rise(40.0, 8), 200.0,
             "after the light-load exit");
  run_us(100.0);
  if (edges.exit_requests[0] + edges.event_requests[0] != exits)
    tb_error("the engine fired in light load, so the exit on current was not one");
  if (edges.regulate_starts[0] != starts)
    tb_error($sformatf("%0d start preloads at the exit on current, expected none",
                       edges.regulate_starts[0] - starts));
  check_regulation(2'b01, 20.0, 30.0, "after light load");
endtask
`VGV_TEST(phm_light_load)
