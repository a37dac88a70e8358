// TRANSIENT ENGINE SET-UP
typedef struct {
  int  ins_level;
  int  ins_slope;
  int  unl_level;
  int  unl_slope;
  int  exit_band;
  int  max_time;
  int  lockout;
  bit  blank_low;
} atr_setup_t;

atr_setup_t atr_settings[NUM_RAILS];

function automatic atr_setup_t default_atr_setup();
  atr_setup_t a;
  a.ins_level = 40;
  a.ins_slope = 20;
  a.unl_level = 40;
  a.unl_slope = 20;
  a.exit_band = 10;
  a.max_time = 640;
  a.lockout = 320;
  a.blank_low = 1'b0;
  return a;
endfunction

function automatic atr_cfg_t atr_model_config(int rail, bit enable);
  atr_cfg_t c;
  c.enable = enable && ATR_EN;
  c.ins_level = 8'(atr_settings[rail].ins_level);
  c.ins_slope = 8'(atr_settings[rail].ins_slope);
  c.unl_level = 8'(atr_settings[rail].unl_level);
  c.unl_slope = 8'(atr_settings[rail].unl_slope);
  c.exit_band = 8'(atr_settings[rail].exit_band);
  c.max_time = 12'(atr_settings[rail].max_time);
  c.lockout = 12'(atr_settings[rail].lockout);
  c.blank_low = atr_settings[rail].blank_low;
  return c;
endfunction

function automatic pwm_cfg_t atr_pwm_config(int rail);
  pwm_cfg_t pwm;
  pwm.period = coarse_t'(setup[rail].period);
  pwm.min_on = 8'(setup[rail].min_on);
  pwm.min_off = 8'(setup[rail].min_off);
  pwm.dead_rise = dead_t'(setup[rail].dead_rise);
  pwm.dead_fall = dead_t'(setup[rail].dead_fall);
  pwm.max_duty = 8'(setup[rail].max_duty);
  return pwm;
endfunction

// Shadow writes of the engine settings; the caller commits
task automatic write_atr(int rail, bit enable);
  atr_setup_t a = atr_settings[rail];
  wr(rail_reg(rail, R_ATR_CTRL), 32'(enable) | (32'(a.blank_low) << 1) | (32'(a.exit_band) << 8));
  wr(rail_reg(rail, R_ATR_LEVEL), 32'(a.ins_level) | (32'(a.ins_slope) << 8) |
     (32'(a.unl_level) << 16) | (32'(a.unl_slope) << 24));
  wr(rail_reg(rail, R_ATR_TIME), 32'(a.max_time) | (32'(a.lockout) << 16));
endtask

// Engine on and armed for a regulating rail; the model follows from the commit
task automatic arm_atr(int rail);
  write_atr(rail, 1'b1);
  commit(rail);
  atr_mon.pwm[rail] = atr_pwm_config(rail);
  atr_mon.phases[rail] = setup[rail].phases;
  atr_mon.cfg[rail] = atr_model_config(rail, 1'b1);
  atr_mon.armed[rail] = 1'b1;
endtask

// Model arming follows ss_done, which rises with the reference reaching the
// boot target in soft start.
bit [NUM_RAILS-1:0] arm_at_boot = '0;

always @(posedge clk)
  for (int r = 0; r < NUM_RAILS; r++)
  if (arm_at_boot[r] && vref_probe[r] == ref_t'(setup[r].boot_target) << REF_FRAC_W) begin
    atr_mon.armed[r] = 1'b1;
    arm_at_boot[r]   = 1'b0;
  end

// Settings for every rail before it is enabled, the model armed at ss_done
task automatic atr_bring_up();
  configure_plant();
  update_checker_settings();
  apply_reset(20);
  for (int r = 0; r < NUM_RAILS; r++) begin
    atr_mon.armed[r] = 1'b0;
    if (!rail_used[r]) continue;
    atr_mon.pwm[r] = atr_pwm_config(r);
    atr_mon.phases[r] = setup[r].phases;
    atr_mon.cfg[r] = atr_model_config(r, 1'b1);
  end
  arm_at_boot = rail_used;
endtask

// PORT-SIDE STIMULUS
// The converter offset moves exactly one sample, so an event can be placed
// on a chosen port cycle whatever the plant does.
task automatic inject_sample(int rail, real millivolts, output longint port_cycle);
  do @(posedge clk); while (!err_valid[rail]);
  err_adc.offset_mv[rail] = millivolts;
  do @(posedge clk); while (!err_valid[rail]);
  port_cycle = ended_cycle();
  err_adc.offset_mv[rail] = 0.0;
endtask

// Next port sample of a rail after a given cycle, from the converter grid
function automatic longint sample_after(int rail, longint from_cycle, longint grid_cycle);
  longint offset = (from_cycle - grid_cycle) % longint'(err_adc.sample_period[rail]);
  if (offset < 0) offset += err_adc.sample_period[rail];
  return (offset == 0) ? from_cycle : from_cycle + err_adc.sample_period[rail] - offset;
endfunction

// COUNTERS AGAINST THE MODEL
task automatic check_atr_counters();
  for (int r = 0; r < NUM_RAILS; r++) begin
    automatic logic [31:0] stat;
    automatic longint ins = ATR_EN ? atr_mon.insertions[r] : 0;
    automatic longint unl = ATR_EN ? atr_mon.unloads[r] : 0;
    if (!rail_used[r]) continue;
    rd(rail_reg(r, R_ATR_STAT), stat);
    if (ins > 255) ins = 255;
    if (unl > 255) unl = 255;
    $display("rail %0d ATR_STAT insertions %0d unloads %0d, model %0d %0d", r, stat[7:0],
             stat[15:8], ins, unl);
    if (longint'(stat[7:0]) != ins || longint'(stat[15:8]) != unl)
      tb_error($sformatf(
               "rail %0d ATR_STAT 0x%04x, model %0d insertions and %0d unloads",
               r,
               stat[15:0],
               ins,
               unl
               ));
  end
endtask

logic [11:0] atr_absent_regs[4] = '{R_ATR_CTRL, R_ATR_LEVEL, R_ATR_TIME, R_ATR_STAT};

// Cycles in which every enabled phase of a running rail is HIGH. Without the
// engine only a forced turn-on could do this, because max duty is below 7/8
// on eight interleaved phases. With it, the crossings held during a long
// blank also fire together, so the count is only reported there. A rail of
// one phase is all HIGH at every pulse and is left out.
longint forced_rounds = 0;
bit [NUM_RAILS-1:0] all_high_last = '0;

always @(posedge clk)
  for (int r = 0; r < NUM_RAILS; r++) begin
    automatic bit all_high = rail_used[r] && $countones(setup[r].phases) > 1;
    for (int p = 0; p < NUM_PHASES; p++)
    if (setup[r].phases[p] && pwm_cmd[p] != PWM_HIGH) all_high = 1'b0;
    if (all_high && !all_high_last[r]) begin
      forced_rounds++;
      if (!ATR_EN) tb_error($sformatf("rail %0d: every phase HIGH without the engine", r));
    end
    all_high_last[r] = all_high;
  end

// Without the engine the registers read 0 and nothing is forced
task automatic check_atr_absent();
  logic [31:0] data;
  if (ATR_EN) return;
  for (int r = 0; r < NUM_RAILS; r++) begin
    if (!rail_used[r]) continue;
    foreach (atr_absent_regs[k]) begin
      rd(rail_reg(r, atr_absent_regs[k]), data);
      if (data != 0) tb_error($sformatf("rail %0d ATR register 0x%02x reads 0x%08x without the engine",
                                        r, atr_absent_regs[k], data));
    end
  end
  if (ATR_EN) $display("every phase of a rail HIGH together %0d times", forced_rounds);
endtask

// Pins of a rail during blanking: no HIGH, and LOW or TRI as programmed
task automatic check_blank_pins(int rail, bit low);
  int misses = 0;
  for (int p = 0; p < NUM_PHASES; p++) begin
    if (!setup[rail].phases[p]) continue;
    if (pwm_cmd[p] == PWM_HIGH || (low && pwm_cmd[p] != PWM_LOW) || (!low && pwm_cmd[p] != PWM_TRI))
      misses++;
  end
  if (misses != 0)
    tb_error($sformatf("rail %0d: %0d phases not %s during blanking", rail, misses,
                       low ? "LOW" : "TRI"));
endtask

// LOAD INSERTION AND RELEASE ON EACH RAIL
task automatic test_atr_steps();
  real steps[3] = '{150.0, 250.0, 320.0};
  real ramps[3] = '{0.0, 0.3, 1.5};
  for (int r = 0; r < NUM_RAILS; r++) atr_settings[r] = default_atr_setup();
  bring_up();
  use_backpressure();
  strict_changes = 1'b1;
  order_enable   = rail_used;
  for (int r = 0; r < NUM_RAILS; r++) if (rail_used[r]) arm_atr(r);
  for (int r = 0; r < NUM_RAILS; r++) plant.set_load(r, rail_used[r] ? 20.0 : 0.0, 2.0);
  run_us(40.0);

  for (int r = 0; r < NUM_RAILS; r++) begin
    if (!rail_used[r]) continue;
    foreach (steps[k]) begin
      automatic longint before_ins = atr_mon.insertions[r];
      automatic longint before_unl = atr_mon.unloads[r];
      plant.set_load(r, steps[k], ramps[k]);
      run_us(60.0);
      $display("rail %0d step to %.0f A in %.1f us: %0d insertions", r, steps[k], ramps[k],
               atr_mon.insertions[r] - before_ins);
      if (ATR_EN && atr_mon.insertions[r] == before_ins)
        tb_error($sformatf("rail %0d: no insertion for a %.0f A step", r, steps[k]));
      check_regulation(2'(1 << r), 10.0, 8.0, $sformatf("rail %0d at %.0f A", r, steps[k]));
      plant.set_load(r, 20.0, ramps[k]);
      run_us(60.0);
      if (ATR_EN && atr_mon.unloads[r] == before_unl)
        tb_error($sformatf("rail %0d: no unload for a %.0f A release", r, steps[k]));
      check_regulation(2'(1 << r), 10.0, 8.0, $sformatf("rail %0d released", r));
    end
  end
  check_atr_counters();
  check_atr_absent();
endtask

// BOTH RAILS AT ONCE, SAMPLES IN THE SAME CYCLE
task automatic test_atr_both_rails();
  for (int r = 0; r < NUM_RAILS; r++) atr_settings[r] = default_atr_setup();
  err_adc.sample_phase[1] = err_adc.sample_phase[0];
  bring_up();
  strict_changes = 1'b1;
  order_enable   = rail_used;
  for (int r = 0; r < NUM_RAILS; r++) if (rail_used[r]) arm_atr(r);
  for (int r = 0; r < NUM_RAILS; r++) plant.set_load(r, rail_used[r] ? 20.0 : 0.0, 2.0);
  run_us(40.0);
  for (int round = 0; round < 3; round++) begin
    for (int r = 0; r < NUM_RAILS; r++) if (rail_used[r]) plant.set_load(r, 260.0);
    run_us(60.0);
    check_regulation(rail_used, 10.0, 8.0, "both rails loaded");
    for (int r = 0; r < NUM_RAILS; r++) if (rail_used[r]) plant.set_load(r, 20.0);
    run_us(60.0);
    check_regulation(rail_used, 10.0, 8.0, "both rails released");
  end
  if (ATR_EN && RAIL1_EN && (atr_mon.insertions[0] == 0 || atr_mon.insertions[1] == 0))
    tb_error("an engine did not fire on the common step");
  check_atr_counters();
  check_atr_absent();
endtask

// UNLOAD WITH THE BLANKED PHASES TRI, THEN LOW
task automatic unload_case(bit low);
  longint port_cycle;
  for (int r = 0; r < NUM_RAILS; r++) begin
    atr_settings[r] = default_atr_setup();
    atr_settings[r].blank_low = low;
    atr_settings[r].max_time = 1200;
  end
  bring_up();
  strict_changes = 1'b1;
  order_enable   = rail_used;
  arm_atr(0);
  plant.set_load(0, 40.0, 2.0);
  run_us(40.0);

  // one sample far below the reference blanks the rail until a later sample
  // is back in the band; the pins are read in the middle of the event
  for (int k = 0; k < 4; k++) begin
    inject_sample(0, -60.0, port_cycle);
    cycles(4 + (setup[0].dead_fall + 31) / 32 + 1);
    if (ATR_EN) begin
      if (atr_mon.last_entry[0] != port_cycle || atr_mon.last_kind[0] != vgv_model_pkg::ATR_UNLOAD)
        tb_error($sformatf("no unload predicted for the sample of cycle %0d", port_cycle));
      else if (atr_in_event[0]) check_blank_pins(0, low);
    end
    run_us(20.0);
  end
  plant.set_load(0, 200.0);
  run_us(30.0);
  plant.set_load(0, 10.0);
  run_us(60.0);
  if (ATR_EN && atr_mon.unloads[0] < 5) tb_error("the released load did not blank the rail");
  check_regulation(2'b01, 10.0, 8.0, "after the unloads");
  check_atr_counters();
  check_atr_absent();
endtask

task automatic test_atr_unload_tri();
  unload_case(1'b0);
endtask

task automatic test_atr_unload_low();
  unload_case(1'b1);
endtask

// BANK SWAP ON THE WRAP OF THE ENTRY
// The swap is written so that its wrap is the cycle in which the event
// starts (n+2), and the edge checker follows the frozen frames and the
// handback on the new bank bit for bit.
task automatic test_atr_bank_swap();
  coefficients_t next_set = '{ki: 10, b0: 24000, b1: -23925, a1: 63992, a2: 0};
  longint grid;
  longint wrap;
  longint sample;
  longint write_cycle;
  longint port_cycle;
  logic [31:0] status;
  int spare;
  atr_settings[0] = default_atr_setup();
  bring_up();
  strict_changes = 1'b1;
  order_enable   = rail_used;
  arm_atr(0);
  plant.set_load(0, 60.0, 2.0);
  run_us(40.0);

  for (int offset = 1; offset <= 3; offset++) begin
    spare = bank_active[0] ? 0 : 1;
    load_bank(0, spare, (offset == 2) ? default_coefficients() : next_set);

    // wraps of rail 0 fall at reset end + k P - 1 while the period stays at P
    do @(posedge clk); while (!err_valid[0]);
    grid = ended_cycle();
    wrap = reset_end_cycle + ((ended_cycle() - reset_end_cycle) / setup[0].period + 2) *
        setup[0].period - 1;
    sample = sample_after(0, wrap - offset, grid);
    if (sample != wrap - offset) begin
      // move the converter grid by at most four cycles per sample so that no
      // stale window ends on the way
      automatic int shift = int'((wrap - offset - grid) % 8);
      while (shift > 0) begin
        automatic int move = (shift > 4) ? 4 : shift;
        do @(posedge clk); while (!err_valid[0]);
        err_adc.sample_phase[0] = (err_adc.sample_phase[0] + move) % 8;
        shift -= move;
      end
      do @(posedge clk); while (!err_valid[0]);
      grid = ended_cycle();
      wrap = reset_end_cycle + ((ended_cycle() - reset_end_cycle) / setup[0].period + 2) *
          setup[0].period - 1;
    end
    if (sample_after(0, wrap - offset, grid) != wrap - offset) begin
      tb_error("cannot place a sample before the wrap");
      return;
    end

    // swap written a few hundred cycles before the wrap
    while (ended_cycle() < wrap - 300) @(posedge clk);
    bank_active[0] = !bank_active[0];
    wr(rail_reg(0, R_CMD), 32'b1 << CMD_SWAP);
    write_cycle = ended_cycle();
    edges.expect_change(0, edge_config(0), write_cycle);
    while (ended_cycle() < wrap - offset - 9) @(posedge clk);
    inject_sample(0, 70.0, port_cycle);
    cycles(2);
    if (port_cycle != wrap - offset)
      tb_error($sformatf("entry sample at %0d, wanted %0d", port_cycle, wrap - offset));
    if (ATR_EN && atr_mon.last_entry[0] != port_cycle)
      tb_error($sformatf("no insertion predicted for the sample of cycle %0d", port_cycle));
    wait_not_pending(0);
    edges.change_done(0);
    rd(rail_reg(0, R_STATUS), status);
    if (status[STATUS_BANK_SEL] != bank_active[0])
      tb_error($sformatf("BANK_SEL %0d after the swap at entry", status[STATUS_BANK_SEL]));
    $display("swap with entry at wrap - %0d: event %0d to %0d", offset, atr_mon.last_entry[0],
             atr_mon.last_exit[0]);
    run_us(60.0);
    check_regulation(2'b01, 10.0, 8.0, $sformatf("after the swap at wrap - %0d", offset));
  end
  if (ATR_EN && edges.frozen_checked[0] == 0) tb_error("no frozen sample was checked");
  check_atr_counters();
  check_atr_absent();
endtask

// LOST SAMPLES DURING EVENTS
int setup_stale_window = 12;  // register reset value

// The samples after the entry are dropped, so only the stale flag can end
// the event; the edges then hold until samples return.
task automatic lost_during_event(real injected, string what);
  longint port_cycle;
  longint stale_before = atr_mon.stale_exits[0];
  time_t [NUM_PHASES-1:0] held;
  int moved = 0;
  inject_sample(0, injected, port_cycle);
  err_adc.drop_samples[0] = 4;
  cycles(6);
  held = edge_probe;
  repeat (8 * 4) begin
    @(posedge clk);
    for (int p = 0; p < NUM_PHASES; p++) if (setup[0].phases[p] && edge_probe[p] != held[p]) moved++;
  end
  if (moved != 0) tb_error($sformatf("%s: edges moved %0d times while no sample came", what, moved));
  if (ATR_EN) begin
    if (atr_mon.stale_exits[0] != stale_before + 1)
      tb_error($sformatf("%s: the model saw no stale exit", what));
    if (atr_mon.last_exit[0] - port_cycle > 2 + 8 + setup_stale_window + 2)
      tb_error($sformatf("%s: event lasted %0d cycles", what, atr_mon.last_exit[0] - port_cycle));
    $display("%s: event from %0d to %0d", what, port_cycle, atr_mon.last_exit[0]);
  end
  run_us(60.0);
  check_regulation(2'b01, 10.0, 8.0, what);
endtask

task automatic test_atr_lost_sample();
  atr_settings[0] = default_atr_setup();
  atr_settings[0].max_time = 4000;  // only the stale flag may end the event
  bring_up();
  strict_changes = 1'b1;
  order_enable   = rail_used;
  arm_atr(0);
  plant.set_load(0, 60.0, 2.0);
  run_us(40.0);
  lost_during_event(70.0, "insertion");
  lost_during_event(-70.0, "unload");
  atr_settings[0].blank_low = 1'b1;
  arm_atr(0);
  run_us(5.0);
  lost_during_event(-70.0, "unload, low side on");
  check_atr_counters();
  check_atr_absent();
endtask

// SOFT START AND RESTART
// A sample past the thresholds during soft start must not fire; once the
// rail regulates the same sample must.
task automatic soft_start_pokes(string what);
  longint port_cycle;
  longint insertions_before = atr_mon.insertions[0];
  for (int k = 0; k < 6; k++) begin
    inject_sample(0, 70.0, port_cycle);
    if (atr_mon.armed[0]) break;
    run_us(3.0);
  end
  if (atr_mon.insertions[0] != insertions_before)
    tb_error($sformatf("%s: model armed during soft start", what));
endtask

task automatic test_atr_soft_start();
  longint port_cycle;
  bit reached;
  atr_settings[0] = default_atr_setup();
  setup[0].ss_slew = 5;
  atr_bring_up();
  arm_at_boot = 2'b01;
  assign_phases();
  program_rail(0);
  write_atr(0, 1'b1);
  load_bank(0, 1, coefficients);
  wr(rail_reg(0, R_CMD), (32'b1 << CMD_COMMIT) | (32'b1 << CMD_SWAP));
  bank_active[0] = 1'b1;
  wait_not_pending(0);
  load_bank(0, 0, coefficients);
  rail_timed[0] = 1'b1;
  plant.set_load(0, 20.0);
  enable_rail(0);
  run_us(20.0);
  soft_start_pokes("first soft start");
  wait_regulate(0, 400.0);
  edges.started(0);
  run_us(30.0);
  inject_sample(0, 70.0, port_cycle);
  run_us(20.0);
  if (ATR_EN && atr_mon.last_entry[0] < port_cycle) tb_error("no insertion after soft start");

  // restart: disable, off, enable again
  atr_mon.armed[0] = 1'b0;
  order_enable[0] = 1'b0;
  rail_timed[0] = 1'b0;
  strict_changes = 1'b0;
  disable_rail(0);
  wait_state(0, RAIL_OFF, 200.0, reached);
  if (!reached) begin
    plant.set_load(0, 40.0);
    wait_state(0, RAIL_OFF, 200.0, reached);
    plant.set_load(0, 0.0);
  end
  if (!reached) tb_error("rail 0 did not stop");
  rail_timed[0] = 1'b1;
  arm_at_boot[0] = 1'b1;
  enable_rail(0);
  run_us(10.0);
  soft_start_pokes("soft start after the restart");
  wait_regulate(0, 400.0);
  edges.started(0);
  order_enable[0] = 1'b1;
  run_us(30.0);
  inject_sample(0, 70.0, port_cycle);
  run_us(20.0);
  if (ATR_EN && atr_mon.last_entry[0] < port_cycle) tb_error("no insertion after the restart");
  run_us(30.0);
  check_regulation(2'b01, 10.0, 8.0, "after the restart");
  check_atr_counters();
  check_atr_absent();
endtask

// FORCED PULSE ENDING JUST AFTER ITS TURN-ON
// MAX_TIME 1 ends the event one cycle after it starts, so every forced
// pulse ends by its edge register and min on must hold at the pins.
task automatic test_atr_short_force();
  longint port_cycle;
  longint pulses_before[NUM_PHASES];
  longint lapsed_before;
  setup[0].min_on = 8;
  setup[0].min_off = 6;
  atr_settings[0] = default_atr_setup();
  atr_settings[0].max_time = 1;
  atr_settings[0].lockout = 40;
  bring_up();

  // the period reaches the compensator through a table, so it is changed
  // after bring-up where the edge checker can follow it
  setup[0].period = 160;
  wr(rail_reg(0, R_PWM_PERIOD), pwm_period_word(0));
  commit_tracked(0, 1'b0);
  run_us(20.0);
  edges.change_done(0);
  update_checker_settings();
  order_enable = rail_used;
  strict_changes = 1'b1;
  arm_atr(0);
  plant.set_load(0, 30.0, 2.0);
  run_us(40.0);
  for (int k = 0; k < 12; k++) begin
    lapsed_before = atr_mon.lapsed[0];
    inject_sample(0, 70.0, port_cycle);
    for (int p = 0; p < NUM_PHASES; p++) pulses_before[p] = pins.pulses[p] - (pwm_cmd[p] == PWM_HIGH);
    cycles(40);
    if (ATR_EN) begin
      if (atr_mon.last_exit[0] != port_cycle + 3)
        tb_error($sformatf("event of cycle %0d ended at %0d", port_cycle, atr_mon.last_exit[0]));
      if (atr_mon.lapsed[0] == lapsed_before)
        for (int p = 0; p < NUM_PHASES; p++)
        if (setup[0].phases[p] && pins.pulses[p] == pulses_before[p])
          tb_error($sformatf("phase %0d not forced by the sample of cycle %0d", p, port_cycle));
    end
    cycles($urandom_range(200, 600));
  end
  if (pins.violations.exists("DR-7")) tb_error("min on or min off broken by a forced pulse");
  run_us(60.0);
  check_regulation(2'b01, 10.0, 8.0, "after the short events");
  check_atr_counters();
  check_atr_absent();
endtask

// REGISTRATION
`VGV_TEST(atr_steps)
`VGV_TEST(atr_both_rails)
`VGV_TEST(atr_unload_tri)
`VGV_TEST(atr_unload_low)
`VGV_TEST(atr_bank_swap)
`VGV_TEST(atr_lost_sample)
`VGV_TEST(atr_soft_start)
`VGV_TEST(atr_short_force)
