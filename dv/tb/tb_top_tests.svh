// TEST HELPERS

// Pin-observed wraps of rail 0: its first active phase has offset 0, so in
// continuous conduction its LOW to TRI change shows two cycles after the wrap.
longint wrap_seen[8];
int wrap_count = 0;
pwm_cmd_e wrap_phase_last = PWM_TRI;

always @(posedge clk) begin
  if (pwm_cmd[0] == PWM_TRI && wrap_phase_last == PWM_LOW) begin
    wrap_seen[wrap_count%8] = ended_cycle() - 2;
    wrap_count++;
  end
  wrap_phase_last = pwm_cmd[0];
end

// Per-pulse duty of phase 0 at the stage, for the period-change checks
bit duty_watch = 1'b0;
real duty_expected = 0.0;
real duty_tolerance = 0.35;
longint duty_checked = 0;
longint duty_high_start = -1;
longint duty_high_fine = 0;
pwm_cmd_e duty_last = PWM_TRI;
real duty_last_value = 0.0;
longint duty_last_period = 0;

always @(posedge clk) begin
  automatic longint at = ended_cycle() * 32 + longint'(pwm_fine[0]);
  if (rst_n && pwm_cmd[0] != duty_last) begin
    if (duty_last == PWM_HIGH) duty_high_fine = at - duty_high_start;
    if (pwm_cmd[0] == PWM_HIGH) begin
      if (duty_high_start >= 0) begin
        duty_last_period = at - duty_high_start;
        duty_last_value  = real'(duty_high_fine) / real'(duty_last_period);
        if (duty_watch) begin
          duty_checked++;
          if (duty_last_value < duty_expected * (1.0 - duty_tolerance) ||
              duty_last_value > duty_expected * (1.0 + duty_tolerance))
            tb_error($sformatf(
                     "DR-2 phase 0 pulse duty %.4f over %0d fine steps, expected %.4f",
                     duty_last_value,
                     duty_last_period,
                     duty_expected
                     ));
        end
      end
      duty_high_start = at;
    end
  end
  if (!rst_n) duty_high_start = -1;
  duty_last = pwm_cmd[0];
end

task automatic expect_cause(logic [11:0] address, int cause);
  logic [31:0] info;
  rd(REG_ERR_INFO, info);
  if (int'(info[18:16]) != cause || info[11:0] != address)
    tb_error($sformatf(
             "ERR_INFO cause %0d address 0x%03x, expected cause %0d address 0x%03x",
             info[18:16],
             info[11:0],
             cause,
             address
             ));
endtask

task automatic refused_write(logic [11:0] address, logic [31:0] data, int cause,
                             logic [3:0] strobe = 4'hf);
  apb.write_expect_error(address, data, strobe);
  expect_cause(address, cause);
endtask

// Rail 1 absent: assignment refused, registers read 0 and take writes quietly.
// With a rail on the assignment is refused as RAIL_ON, which ranks first.
task automatic check_rail1_absent(bit rails_off);
  logic [31:0] data;
  bit error;
  refused_write(phase_reg(15, P_CTRL), 32'h3, rails_off ? CAUSE_RANGE : CAUSE_RAIL_ON);
  apb.write_status(rail_reg(1, R_CTRL), 32'h1, error);
  if (error) tb_error("write to the rail 1 block refused without rail 1");
  apb.write_status(rail_reg(1, R_PWM_PERIOD), 32'h0000_0300, error);
  if (error) tb_error("shadow write to the rail 1 block refused without rail 1");
  apb.read_expect(rail_reg(1, R_CTRL), 32'h0);
  apb.read_expect(rail_reg(1, R_PWM_PERIOD), 32'h0);
  apb.read_expect(rail_reg(1, R_STATUS), 32'h0);
endtask

// Every pulse ends in one current request or one counted drop; pulses still
// waiting for their mid-on trigger account for the difference.
task automatic check_request_accounting();
  logic [31:0] stat;
  longint pulses = 0;
  longint requests = 0;
  longint dropped;
  rd(REG_AFE_STAT, stat);
  dropped = longint'(stat[31:16]);
  for (int p = 0; p < NUM_PHASES; p++) begin
    pulses += pins.pulses[p];
    requests += pins.requests[p];
  end
  $display("current requests: %0d pulses, %0d issued, %0d dropped, %0d busy cycles", pulses,
           requests, dropped, iadc.busy_cycles);
  if (pulses - requests - dropped > NUM_PHASES || pulses - requests - dropped < 0)
    tb_error($sformatf("%0d pulses against %0d requests and %0d drops", pulses, requests, dropped));
  if (iadc.busy_cycles == 0) tb_error("the current ADC never pushed back");
endtask

task automatic use_backpressure();
  iadc.ready_percent  = 70;
  vtadc.ready_percent = 50;
endtask

// CLOSED LOOP FROM SOFT START
task automatic test_closed_loop();
  setup[1].dead_rise = 48;
  setup[1].dead_fall = 80;
  setup[1].min_on = 6;
  setup[1].min_off = 10;
  setup[1].boot_target = 1800;
  request_every_pulse = 1'b1;
  if (!RAIL1_EN) begin
    apply_reset(20);
    check_rail1_absent(1'b1);
  end
  bring_up();
  strict_changes = 1'b1;
  order_enable   = rail_used;
  run_us(60.0);
  check_regulation(rail_used, 20.0, 4.0, "no load");

  for (int r = 0; r < NUM_RAILS; r++) plant.set_load(r, rail_used[r] ? 60.0 : 0.0, 2.0);
  run_us(120.0);
  check_regulation(rail_used, 20.0, 4.0, "60 A");
  if (!RAIL1_EN) check_rail1_absent(1'b0);
  for (int p = 0; p < NUM_PHASES; p++)
    if (active_mask[0][p] || active_mask[1][p])
      if (pins.pulses[p] == 0) tb_error($sformatf("active phase %0d never fired", p));
endtask

// LOAD STEPS FROM A PROFILE
task automatic test_load_step();
  real deviation[NUM_RAILS];
  for (int r = 0; r < NUM_RAILS; r++) deviation[r] = 0.0;
  bring_up();
  use_backpressure();
  strict_changes = 1'b1;
  order_enable   = rail_used;
  plant.load_profile(
      RAIL1_EN ? "dv/tests/cases/load_steps.txt" : "dv/tests/cases/load_steps_rail0.txt");

  // each segment holds one event at its start and must recover by its end
  for (int segment = 0; segment < 4; segment++) begin
    for (int r = 0; r < NUM_RAILS; r++) restart_window(r);
    run_us(80.0);
    for (int r = 0; r < NUM_RAILS; r++) begin
      automatic real target = real'(dac_code[r]) * 0.5e-3;
      if (!rail_used[r]) continue;
      if (target - vout_min[r] > deviation[r]) deviation[r] = target - vout_min[r];
      if (vout_max[r] - target > deviation[r]) deviation[r] = vout_max[r] - target;
    end
    check_regulation(rail_used, 20.0, 5.0, $sformatf("segment %0d", segment));
  end
  for (int r = 0; r < NUM_RAILS; r++)
    if (rail_used[r])
      $display("MEASURE load step rail %0d peak deviation %.1f mV", r, deviation[r] * 1000.0);
  if (!plant.profile_done()) tb_error("load profile did not finish");
  check_request_accounting();
endtask

// VID STEPS AND REVERSALS WITH THE LOAD LINE
task automatic ramp_and_reverse(int rail, int slew_rate, int first_target, int second_target,
                                real reverse_us);
  ref_t start_value;
  longint step = longint'(slew_rate) * SLEW_UNIT;
  logic [31:0] status;
  setup[rail].slew = slew_rate;
  wr(rail_reg(rail, R_REF_TARGET),
     32'(setup[rail].boot_target) | (32'(slew_rate) << 16) | (32'(setup[rail].ss_slew) << 24));
  commit(rail);
  slew_code[rail] = slew_rate;
  slew.largest_step[rail] = 0;
  wr(rail_reg(rail, R_TARGET), 32'(first_target));
  run_us(reverse_us);
  start_value = vref_probe[rail];
  wr(rail_reg(rail, R_TARGET), 32'(second_target));
  cycles(24);

  // direction follows the new target within two updates
  if ((second_target < first_target) != (vref_probe[rail] < start_value))
    tb_error($sformatf(
             "rail %0d ramp did not reverse: %0h then %0h", rail, start_value, vref_probe[rail]));
  do begin
    run_us(2.0);
    rd(rail_reg(rail, R_STATUS), status);
  end while (status[STATUS_RAMP_BUSY]);
  if (vref_probe[rail] != ref_t'(second_target) << REF_FRAC_W)
    tb_error($sformatf(
             "rail %0d reference %0h after the ramp, target %0h",
             rail,
             vref_probe[rail],
             ref_t'(second_target) << REF_FRAC_W
             ));
  run_us(40.0);
  if (slew.largest_step[rail] != step)
    tb_error(
        $sformatf(
        "rail %0d ramp step %0d, slew %0d gives %0d", rail, slew.largest_step[rail], slew_rate, step
        ));
endtask

task automatic check_load_line(int rail);
  real amps = plant.rail_current(rail);
  real droop = real'(setup[rail].r_ll) * amps * 8.0 / 1024.0;
  real seen = real'(vref_probe[rail] >> REF_FRAC_W) - real'(dac_code[rail]);
  $display("load line rail %0d: %.1f A, droop %.1f LSB expected, %.1f seen", rail, amps, droop,
           seen);
  if (seen < droop * 0.94 - 2.0 || seen > droop * 1.06 + 2.0)
    tb_error($sformatf("rail %0d droop %.1f LSB, expected %.1f at %.1f A", rail, seen, droop, amps
             ));
endtask

task automatic test_vid();
  setup[0].r_ll = 64;
  setup[1].r_ll = 32;
  bring_up();
  use_backpressure();
  order_enable = rail_used;
  for (int r = 0; r < NUM_RAILS; r++) plant.set_load(r, rail_used[r] ? 100.0 : 0.0, 1.0);
  run_us(100.0);
  for (int r = 0; r < NUM_RAILS; r++) if (rail_used[r]) check_load_line(r);

  ramp_and_reverse(0, 10, 1800, 1400, 5.0);
  check_regulation(2'b01, 20.0, 5.0, "after 10 mV/us reversal");
  check_load_line(0);
  ramp_and_reverse(0, 50, 1900, 1500, 2.0);
  check_regulation(2'b01, 20.0, 5.0, "after 50 mV/us reversal");
  ramp_and_reverse(0, 1, 1520, 1500, 4.0);
  check_load_line(0);
  if (rail_used[1]) begin
    ramp_and_reverse(1, 25, 1400, 1700, 3.0);
    check_regulation(2'b10, 20.0, 5.0, "rail 1 after reversal");
    check_load_line(1);
  end
endtask

// LOST ERROR SAMPLES

// Drops samples of rail 0 after the next one and records when the reference
// moves; returns the moves inside the stale interval and the last move.
task automatic drop_and_watch(int drops, output int moves_inside, output longint last_move);
  longint last_sample;
  moves_inside = 0;
  last_move = -1;
  do @(posedge clk); while (!err_valid[0]);
  last_sample = ended_cycle();
  err_adc.drop_samples[0] = drops;
  for (int k = 0; k < 8 * (drops + 1) + 24; k++) begin
    automatic ref_t seen = vref_probe[0];
    @(posedge clk);
    if (vref_probe[0] != seen) begin
      automatic longint at = ended_cycle() - last_sample;
      if (at > 12 + 2 && at <= 8 * (drops + 1)) moves_inside++;
      last_move = at;
    end
  end
endtask

task automatic test_lost_sample();
  logic [31:0] stat_before, stat_after, status;
  int drops = 5;
  int windows = (8 * (drops + 1) - 1) / 12;
  int moves_inside;
  longint last_move;
  longint updates_before;
  bring_up();
  strict_changes = 1'b1;
  order_enable   = rail_used;
  plant.set_load(0, 60.0, 1.0);
  run_us(60.0);
  rd(rail_reg(0, R_AFE_STAT), stat_before);

  // regulating with a ramp in progress: the loop and the edges hold
  wr(rail_reg(0, R_TARGET), 32'd1700);
  run_us(2.0);
  drop_and_watch(drops, moves_inside, last_move);
  $display("ramp while stale: %0d reference moves inside the stale interval", moves_inside);
  if (last_move <= 8 * (drops + 1)) tb_error("ramp did not continue after the samples returned");
  rd(rail_reg(0, R_AFE_STAT), stat_after);
  if (stat_after[15:0] - stat_before[15:0] != 16'(windows))
    tb_error($sformatf(
             "stale count moved by %0d, expected %0d", stat_after[15:0] - stat_before[15:0], windows
             ));
  run_us(30.0);
  check_regulation(2'b01, 20.0, 5.0, "after lost samples");
  if (err_adc.dropped_count[0] != longint'(drops)) tb_error("error ADC model lost the wrong count");

  // rail off: pre-bias tracking holds while stale
  strict_changes = 1'b0;
  order_enable[0] = 1'b0;
  rail_timed[0] = 1'b0;
  slew_code[0] = SLEW_MAX;
  disable_rail(0);
  do begin
    run_us(5.0);
    rd(rail_reg(0, R_STATUS), status);
  end while (status[2:0] != 3'(RAIL_OFF));

  // an outside source charges the idle output, and the reference climbs after it
  plant.set_load(0, 0.0);
  run_us(5.0);
  plant.cap_voltage[0] = 0.6;
  updates_before = slew.updates[0];
  run_us(2.0);
  if (slew.updates[0] == updates_before) tb_error("pre-bias tracking did not move the reference");
  drop_and_watch(drops, moves_inside, last_move);
  if (moves_inside != 0)
    tb_error($sformatf("pre-bias tracking moved the reference %0d times while stale", moves_inside
             ));
  if (last_move <= 8 * (drops + 1)) tb_error("pre-bias tracking did not resume");
endtask

// COINCIDENT SAMPLES OF BOTH RAILS
task automatic test_coincident();
  err_adc.sample_phase[0] = 5;
  err_adc.sample_phase[1] = 5;
  bring_up();
  strict_changes = 1'b1;
  order_enable   = rail_used;
  for (int r = 0; r < NUM_RAILS; r++) plant.set_load(r, rail_used[r] ? 80.0 : 0.0, 1.0);
  run_us(100.0);
  check_regulation(rail_used, 20.0, 5.0, "coincident");
  if (loop.timed[0] == 0 || (rail_used[1] && loop.timed[1] == 0))
    tb_error("no sample of a running rail could be timed");
endtask

// COEFFICIENT-BANK SWAP AT THE WRAP
task automatic test_bank_swap();
  coefficients_t spare;
  logic [31:0] status, events;
  longint commit_cycle, sample_cycle, wrap = -1;
  bit pending;
  spare.ki = 10;
  spare.b0 = 24000;
  spare.b1 = -23925;
  spare.a1 = 63992;
  spare.a2 = 0;
  bring_up();
  strict_changes = 1'b1;
  order_enable   = rail_used;
  plant.set_load(0, 100.0, 1.0);
  run_us(40.0);
  load_bank(0, 0, spare);
  wr(REG_EVENT, 32'hffff_ffff);

  wr(rail_reg(0, R_CMD), 32'b1 << CMD_SWAP);
  commit_cycle   = ended_cycle();
  bank_active[0] = 1'b0;
  edges.expect_change(0, edge_config(0), commit_cycle);
  refused_write(bank_reg(0, 0, 1), 32'd100, CAUSE_PENDING);
  refused_write(bank_reg(0, 1, 1), 32'd100, CAUSE_ACTIVE_BANK);
  refused_write(rail_reg(0, R_CMD), 32'b1 << CMD_SWAP, CAUSE_PENDING);

  // pending until the first wrap at least COMMIT_SETUP after the write
  do begin
    rd(rail_reg(0, R_STATUS), status);
    sample_cycle = ended_cycle() - 1;
    pending = status[STATUS_SWAP_PENDING];
    if (wrap < 0)
      for (int k = 0; k < 8; k++)
      if (k < wrap_count && wrap_seen[k] >= commit_cycle + COMMIT_SETUP &&
          (wrap < 0 || wrap_seen[k] < wrap))
        wrap = wrap_seen[k];
    if (wrap >= 0 && sample_cycle > wrap && pending)
      tb_error($sformatf("swap still pending in cycle %0d after the wrap in %0d", sample_cycle, wrap
               ));
    if ((wrap < 0 || sample_cycle <= wrap) && !pending)
      tb_error($sformatf(
               "swap done in cycle %0d, commit %0d, next wrap %0d", sample_cycle, commit_cycle, wrap
               ));
  end while (pending && sample_cycle < commit_cycle + 2 * setup[0].period);
  if (wrap < 0) tb_error("no wrap of rail 0 seen at the pins");
  edges.change_done(0);
  $display("swap written in cycle %0d, wrap %0d, pending cleared by %0d", commit_cycle, wrap,
           sample_cycle);
  if (status[STATUS_BANK_SEL] != 1'b0) tb_error("BANK_SEL did not flip to bank 0");
  rd(REG_EVENT, events);
  if (!events[2]) tb_error("EVENT.SWAP_DONE of rail 0 not set");
  load_bank(0, 1, spare);
  run_us(60.0);
  check_regulation(2'b01, 20.0, 5.0, "after the swap");
endtask

// SWITCHING-FREQUENCY CHANGE BOTH WAYS
task automatic test_freq_change();
  int periods[3] = '{160, 1067, 640};
  bring_up();
  use_backpressure();
  order_enable = rail_used;
  for (int r = 0; r < NUM_RAILS; r++) plant.set_load(r, rail_used[r] ? 100.0 : 0.0, 1.0);
  run_us(80.0);
  foreach (periods[k]) begin
    duty_expected = duty_last_value;
    duty_watch = 1'b1;
    order_enable[0] = 1'b0;
    restart_window(0);
    setup[0].period = periods[k];
    wr(rail_reg(0, R_PWM_PERIOD), pwm_period_word(0));
    commit_tracked(0, 1'b0);
    run_us(40.0);
    edges.change_done(0);
    $display("period %0d: vout %.4f to %.4f V, last duty %.4f (before %.4f)", periods[k],
             vout_min[0], vout_max[0], duty_last_value, duty_expected);
    if (vout_max[0] - vout_min[0] > 0.06)
      tb_error($sformatf(
               "period change to %0d moved the output %.1f mV",
               periods[k],
               (vout_max[0] - vout_min[0]) * 1000.0
               ));
    if (duty_last_period > 32 * periods[k] + 32 || duty_last_period < 32 * periods[k] - 32)
      tb_error($sformatf(
               "phase 0 period %0d fine steps, expected %0d cycles", duty_last_period, periods[k]));
    duty_watch = 1'b0;
    update_checker_settings();
    order_enable[0] = 1'b1;
    check_regulation(2'b01, 20.0, 5.0, $sformatf("period %0d", periods[k]));
  end
  if (duty_checked == 0) tb_error("no pulse duty was checked");
  check_request_accounting();
endtask

// RESET IN MID TRAFFIC
task automatic test_reset();
  logic [31:0] data;
  bit error;
  int waits_before;
  int outstanding;
  real prebias;
  real lowest_current;
  bring_up();
  order_enable = rail_used;
  plant.set_load(0, 30.0, 1.0);
  run_us(40.0);
  plant.set_load(0, 0.0, 1.0);
  run_us(20.0);

  // mid ramp, mid pulse and mid APB transfer
  wr(rail_reg(0, R_TARGET), 32'd1700);
  run_us(3.0);
  do @(posedge clk); while (pwm_cmd[0] != PWM_HIGH);
  fork
    apb.write_status(rail_reg(0, R_PWM_PERIOD), 32'h00C0_0200, error);
    begin
      do @(posedge clk); while (!(psel && penable));
      rst_n <= 1'b0;
    end
  join
  if (!apb.aborted) tb_error("APB write was not cut by reset");
  outstanding = iadc.pending_count + vtadc.pending_count;
  for (int r = 0; r < NUM_RAILS; r++) slew_code[r] = SLEW_MAX;
  order_enable = '0;
  rail_timed   = '0;
  cycles(10);

  // an APB access in the first cycle after reset
  rst_n <= 1'b1;
  waits_before = apb.wait_states;
  apb.read_status(REG_ID, data, error);
  if (error || data != 32'h5647_0001 || apb.wait_states - waits_before != 1)
    tb_error($sformatf(
             "first APB read after reset: 0x%08x error %0d with %0d wait states",
             data,
             error,
             apb.wait_states - waits_before
             ));
  apb.read_expect(rail_reg(0, R_PWM_PERIOD), 32'h00C0_0280);
  apb.read_expect(rail_reg(0, R_CTRL), 32'h0);
  apb.read_expect(rail_reg(0, R_TARGET), 32'h0);
  apb.read_expect(rail_reg(0, R_STATUS), 32'h0, 32'h0000_07ff);
  rd(REG_AFE_STAT, data);
  if (int'(data[15:0]) > 2 * outstanding)
    tb_error(
        $sformatf(
        "%0d tag mismatches after reset, %0d conversions were in flight", data[15:0], outstanding));

  // pre-bias tracking follows the charged output
  run_us(40.0);
  prebias = vout[0];
  $display("pre-bias: vout %.4f V, DAC %0d", prebias, dac_code[0]);
  if (real'(dac_code[0]) * 0.5e-3 < prebias - 0.004 ||
      real'(dac_code[0]) * 0.5e-3 > prebias + 0.004)
    tb_error($sformatf("DAC %0d does not track the pre-biased output %.4f V", dac_code[0], prebias
             ));

  // restart from the pre-biased output without a fresh reset
  restart_window(0);
  lowest_current = 0.0;
  rail_used = 2'b01;
  assign_phases();
  program_rail(0);
  load_bank(0, 1, coefficients);
  commit(0, 1'b1);
  bank_active[0] = 1'b1;
  load_bank(0, 0, coefficients);
  rail_timed[0] = 1'b1;
  slew_code[0]  = setup[0].ss_slew;
  enable_rail(0);
  fork
    wait_regulate(0, 200.0);
    begin
      repeat (20000) begin
        @(posedge clk);
        for (int p = 0; p < NUM_PHASES; p++)
        if (phase_current[p] < lowest_current) lowest_current = phase_current[p];
      end
    end
  join_any
  disable fork;
  edges.started(0);
  $display("restart from %.4f V: lowest output %.4f V, lowest phase current %.2f A", prebias,
           vout_min[0], lowest_current);
  if (vout_min[0] < prebias - 0.010) tb_error("soft start pulled the pre-biased output down");
  if (lowest_current < -2.0) tb_error("a phase sank current during soft start");
  slew_code[0] = setup[0].slew;
  order_enable[0] = 1'b1;
  plant.set_load(0, 50.0, 1.0);
  run_us(60.0);
  check_regulation(2'b01, 20.0, 5.0, "after reset");
endtask

// REGISTER MAP AT THE TOP LEVEL
typedef struct {
  logic [11:0] address;
  logic [31:0] value;
} reset_value_t;

task automatic test_regs();
  reset_value_t global_values[$];
  reset_value_t rail_values  [$];
  logic [31:0] data, info;
  bit error;
  longint commit_cycle;
  logic [11:0] unmapped[10] = '{
      12'h01C,
      12'h030,
      12'h100,
      12'h3FC,
      12'h414,
      12'h4F4,
      12'h600,
      12'h80C,
      12'h900,
      12'hFFC
  };
  apply_reset(20);

  // RESET VALUES
  global_values = '{
      '{REG_ID, 32'h5647_0001},
      '{REG_BUILD, 32'h0000_1000 | {28'd0, I2C_EN, LIGHT_LOAD_EN, ATR_EN, RAIL1_EN}},
      '{REG_CMD, 32'h0},
      '{REG_EVENT, 32'h0},
      '{REG_STAGE_SEEN, 32'h0},
      '{REG_STAGE_FAULT, 32'h0},
      '{REG_ERR_INFO, 32'h0},
      '{REG_LOG_COUNT, 32'h0},
      '{REG_LOG_LO, 32'h0},
      '{REG_LOG_HI, 32'h0},
      '{REG_AFE_VT, 32'd3200},
      '{REG_AFE_VIN, 32'd1024},
      '{REG_AFE_TEMP, 32'h0},
      '{REG_BAL_CTRL, 32'h0040_0040},
      '{REG_BAL_TEMP, 32'd800},
      '{REG_PROT_OTP, 32'h0348_03E8},
      '{REG_PROT_UVLO, 32'h0384_03E8},
      '{REG_TLM_CFG, 32'h0000_0666},
      '{REG_I2C_CFG, I2C_EN ? 32'h7A12_0060 : 32'h0},
      '{REG_I2C_STAT, 32'h0},
      '{REG_FVID_CFG, 32'd320},
      '{REG_FVID_STAT, 32'h0}
  };
  foreach (global_values[k]) apb.read_expect(global_values[k].address, global_values[k].value);
  rail_values = '{
      '{R_CTRL, 32'h0},
      '{R_CMD, 32'h0},
      '{R_TARGET, 32'h0},
      '{R_PWM_PERIOD, 32'h00C0_0280},
      '{R_PWM_MIN, 32'h0000_0404},
      '{R_PWM_DEAD, 32'h0000_2020},
      '{R_REF_TARGET, 32'h050A_0640},
      '{R_REF_LL, 32'h0003_0000},
      '{R_REF_SEQ, 32'h0080_0000},
      '{R_AFE, 32'h0008_0C00},
      '{R_COMP_INT, 32'h3000_0000},
      '{R_PHM_CTRL, 32'h1001_0800},
      '{R_PHM_LEVEL, 32'h00A0_00F0},
      '{R_PHM_LIGHT, LIGHT_LOAD_EN ? 32'h0000_0800 : 32'h0},
      '{R_PHM_LIGHT_LEVEL, LIGHT_LOAD_EN ? 32'h00A0_0050 : 32'h0},
      '{R_ATR_CTRL, ATR_EN ? 32'h0000_0A00 : 32'h0},
      '{R_ATR_LEVEL, ATR_EN ? 32'h1428_1428 : 32'h0},
      '{R_ATR_TIME, ATR_EN ? 32'h0140_0280 : 32'h0},
      '{R_PROT_VOLT, 32'h04B0_07D0},
      '{R_PROT_OCP, 32'h0004_01E0},
      '{R_PROT_TOCP, 32'h0032_1900},
      '{R_PROT_RESP, 32'h04E2_0030},
      '{R_COMP_STAT, 32'h0},
      '{R_PHM_STAT, 32'h0},
      '{R_PROT_STAT, 32'h0}
  };
  for (int r = 0; r < NUM_RAILS; r++) begin
    foreach (rail_values[k])
    apb.read_expect(rail_reg(r, rail_values[k].address),
                    (r == 1 && !RAIL1_EN) ? 32'h0 : rail_values[k].value);
    for (int index = 0; index < 5; index++) begin
      apb.read_expect(bank_reg(r, 0, index), 32'h0);
      apb.read_expect(bank_reg(r, 1, index), 32'h0);
    end
  end
  for (int p = 0; p < NUM_PHASES; p++) begin
    apb.read_expect(phase_reg(p, P_CTRL), 32'h0);
    apb.read_expect(phase_reg(p, P_IADC), 32'h0800_0080);
    apb.read_expect(phase_reg(p, P_BAL), 32'h0200_0080);
  end

  // UNMAPPED AND READ-ONLY
  foreach (unmapped[k]) begin
    automatic logic [11:0] address = unmapped[k];
    apb.read_status(address, data, error);
    if (!error || data != 32'h0)
      tb_error($sformatf("read of unmapped 0x%03x: error %0d data 0x%08x", address, error, data));
    expect_cause(address, CAUSE_UNMAPPED);
    refused_write(address, 32'h1, CAUSE_UNMAPPED);
  end
  refused_write(REG_ID, 32'h0, CAUSE_READ_ONLY);
  refused_write(REG_BUILD, 32'h0, CAUSE_READ_ONLY);
  refused_write(REG_ERR_INFO, 32'h0, CAUSE_READ_ONLY);
  refused_write(rail_reg(0, R_STATUS), 32'h0, CAUSE_READ_ONLY);
  refused_write(rail_reg(0, R_DAC), 32'h0, CAUSE_READ_ONLY);
  refused_write(rail_reg(0, R_COMP_STAT), 32'h0, CAUSE_READ_ONLY);
  rd(REG_ERR_INFO, info);
  if (info[31:24] == 8'd0) tb_error("ERR_INFO.COUNT did not count refused accesses");
  rd(REG_EVENT, data);
  if (!data[EVENT_ACCESS_ERR]) tb_error("EVENT.ACCESS_ERR not set after a refused access");
  wr(REG_EVENT, 32'b1 << EVENT_ACCESS_ERR);
  apb.read_expect(REG_EVENT, 32'h0, 32'b1 << EVENT_ACCESS_ERR);

  // READ-WRITE, STROBES AND RESERVED BITS
  wr(REG_AFE_VT, 32'h0000_1234);
  apb.read_expect(REG_AFE_VT, 32'h0000_1234);
  apb.write(REG_AFE_VT, 32'hAABB_CCDD, 4'b0010);
  apb.read_expect(REG_AFE_VT, 32'h0000_CC34);
  wr(REG_TLM_CFG, 32'hFFFF_FFFF);
  apb.read_expect(REG_TLM_CFG, 32'h0000_0FFF);
  apb.write(rail_reg(0, R_PWM_PERIOD), 32'h0000_0010, 4'b0001);
  apb.read_expect(rail_reg(0, R_PWM_PERIOD), 32'h00C0_0210);
  apb.write(rail_reg(0, R_PWM_PERIOD), 32'hFFFF_FFFF, 4'b0000);
  apb.read_expect(rail_reg(0, R_PWM_PERIOD), 32'h00C0_0210);
  apb.read_expect(REG_CMD, 32'h0);

  // RANGE CHECKS ON THE MERGED VALUE
  refused_write(rail_reg(0, R_PWM_PERIOD), 32'h0000_0000, CAUSE_RANGE, 4'b0011);
  refused_write(rail_reg(0, R_PWM_PERIOD), 32'h00C0_009F, CAUSE_RANGE);
  refused_write(rail_reg(0, R_PWM_PERIOD), 32'h00C0_042C, CAUSE_RANGE);
  apb.read_expect(rail_reg(0, R_PWM_PERIOD), 32'h00C0_0210);
  wr(rail_reg(0, R_PWM_PERIOD), 32'h00C0_00A0);
  wr(rail_reg(0, R_PWM_PERIOD), 32'h00C0_042B);
  refused_write(rail_reg(0, R_PWM_DEAD), 32'h0000_201F, CAUSE_RANGE);
  refused_write(rail_reg(0, R_PWM_DEAD), 32'h0000_1F20, CAUSE_RANGE);
  wr(rail_reg(0, R_PWM_DEAD), 32'h0000_FF20);
  refused_write(rail_reg(0, R_REF_TARGET), 32'h0500_0640, CAUSE_RANGE);
  refused_write(rail_reg(0, R_REF_TARGET), 32'h0533_0640, CAUSE_RANGE);
  refused_write(rail_reg(0, R_REF_TARGET), 32'h000A_0640, CAUSE_RANGE);
  wr(rail_reg(0, R_REF_TARGET), 32'h3232_0640);
  wr(rail_reg(0, R_REF_TARGET), 32'h0101_0640);
  refused_write(rail_reg(0, R_AFE), 32'h0008_0700, CAUSE_RANGE);
  refused_write(rail_reg(0, R_PHM_CTRL), 32'h1001_0000, CAUSE_RANGE);
  refused_write(rail_reg(0, R_PHM_CTRL), 32'h1001_1100, CAUSE_RANGE);
  refused_write(rail_reg(0, R_PHM_CTRL), 32'h1005_0400, CAUSE_RANGE);
  refused_write(rail_reg(0, R_COMP_INT), 32'h0010_0020, CAUSE_RANGE);
  refused_write(rail_reg(0, R_PHM_LEVEL), 32'h0100_00F0, CAUSE_RANGE);
  refused_write(rail_reg(0, R_PROT_VOLT), 32'h07D1_07D0, CAUSE_RANGE);
  refused_write(REG_BAL_CTRL, 32'h0800_0040, CAUSE_RANGE);
  refused_write(REG_PROT_OTP, 32'h03E9_03E8, CAUSE_RANGE);
  refused_write(REG_PROT_UVLO, 32'h03E9_03E8, CAUSE_RANGE);
  apb.read_expect(REG_PROT_UVLO, 32'h0384_03E8);

  // BANKS AND COMMIT
  refused_write(bank_reg(0, 0, 0), 32'd5, CAUSE_ACTIVE_BANK);
  wr(bank_reg(0, 1, 0), 32'h3_FFF0);
  apb.read_expect(bank_reg(0, 1, 0), 32'h3_FFF0);
  wr(rail_reg(0, R_PWM_PERIOD), 32'h00C0_0320);
  wr(rail_reg(0, R_CMD), 32'b1 << CMD_COMMIT);
  commit_cycle = ended_cycle();
  for (int k = 0; k < 3; k++) begin
    rd(rail_reg(0, R_STATUS), data);
    if (ended_cycle() - 1 <= commit_cycle + COMMIT_SETUP && !data[STATUS_COMMIT_PENDING])
      tb_error($sformatf("commit done %0d cycles after the write", ended_cycle() - 1 - commit_cycle
               ));
  end
  refused_write(rail_reg(0, R_PWM_MIN), 32'h0000_0505, CAUSE_PENDING);
  refused_write(rail_reg(0, R_CMD), 32'b1 << CMD_COMMIT, CAUSE_PENDING);
  wait_not_pending(0);
  if (ended_cycle() - commit_cycle > COMMIT_SETUP + 640 + 8)
    tb_error($sformatf("commit took %0d cycles", ended_cycle() - commit_cycle));
  apb.read_expect(rail_reg(0, R_PWM_PERIOD), 32'h00C0_0320);
  apb.read_expect(REG_EVENT, 32'b1, 32'b1);
  wr(rail_reg(0, R_CMD), 32'b1 << CMD_SWAP);
  refused_write(bank_reg(0, 1, 1), 32'd5, CAUSE_PENDING);
  refused_write(bank_reg(0, 0, 1), 32'd5, CAUSE_ACTIVE_BANK);
  wait_not_pending(0);
  apb.read_expect(rail_reg(0, R_STATUS), 32'b1 << STATUS_BANK_SEL, 32'b1 << STATUS_BANK_SEL);
  wr(bank_reg(0, 0, 1), 32'd5);

  // PHASE ASSIGNMENT WHILE A RAIL IS ON
  wr(phase_reg(0, P_CTRL), 32'h1);
  if (!RAIL1_EN) check_rail1_absent(1'b1);
  else begin
    wr(phase_reg(15, P_CTRL), 32'h3);
    apb.read_expect(phase_reg(15, P_CTRL), 32'h3);
    wr(phase_reg(15, P_CTRL), 32'h0);
  end
  wr(rail_reg(0, R_CTRL), 32'h1);
  refused_write(phase_reg(1, P_CTRL), 32'h1, CAUSE_RAIL_ON);
  apb.read_expect(phase_reg(1, P_CTRL), 32'h0);
  assigned = 16'h0001;
  wr(rail_reg(0, R_CTRL), 32'h0);
endtask

// REGISTRATION
`VGV_TEST(closed_loop)
`VGV_TEST(load_step)
`VGV_TEST(vid)
`VGV_TEST(lost_sample)
`VGV_TEST(coincident)
`VGV_TEST(bank_swap)
`VGV_TEST(freq_change)
`VGV_TEST(reset)
`VGV_TEST(regs)
`VGV_TEST(restart_charged)
`VGV_TEST(stop_fast)
`VGV_TEST(vid_down_light)
`VGV_TEST(random)
