// PROTECTION BRING-UP HELPERS

localparam int PROT_BOUND = 3;
localparam int FAULT_CODE_CBC = 1;
localparam int FAULT_CODE_OVP = 4;
localparam int FAULT_CODE_OTP = 6;
localparam int FAULT_CODE_UVLO = 7;
localparam int RAIL_STATE_FAULT = 5;

// Stage pin to the pins of its phase: cycle n is the cycle the pin is first sampled high.
longint stage_rise_cycle[NUM_PHASES];
int stage_latency_max = -1;
int stage_latency_count = 0;

always @(posedge clk) begin
  for (int p = 0; p < NUM_PHASES; p++) begin
    if (!rst_n || !stage_fault[p]) begin
      stage_rise_cycle[p] = -1;
    end else if (stage_rise_cycle[p] < 0) begin
      stage_rise_cycle[p] = ended_cycle();
    end else if (ended_cycle() - stage_rise_cycle[p] == PROT_BOUND) begin
      if (pwm_cmd[p] != PWM_TRI)
        tb_error($sformatf("phase %0d is %s %0d cycles after its stage flag", p,
                           pwm_cmd[p].name(), PROT_BOUND));
    end
  end
end

// Over-voltage sample to every phase of the rail, one measurement per armed rail.
logic [NUM_RAILS-1:0] ovp_armed = '0;
longint ovp_sample_cycle[NUM_RAILS] = '{default: -1};
int ovp_latency[NUM_RAILS] = '{default: -1};

always @(posedge clk) begin
  for (int r = 0; r < NUM_RAILS; r++) begin
    if (ovp_armed[r] && ovp_sample_cycle[r] < 0 && err_valid[r] &&
        err_data[r] == err_t'(-256)) begin
      ovp_sample_cycle[r] = ended_cycle();
    end else if (ovp_sample_cycle[r] >= 0 && ovp_latency[r] < 0) begin
      automatic bit all_safe = 1'b1;
      for (int p = 0; p < NUM_PHASES; p++)
      if (setup[r].phases[p] && assigned[p] && pwm_cmd[p] == PWM_HIGH) all_safe = 1'b0;
      if (all_safe) begin
        ovp_latency[r] = int'(ended_cycle() - ovp_sample_cycle[r]);
        ovp_armed[r]   = 1'b0;
      end else if (ended_cycle() - ovp_sample_cycle[r] > 16) begin
        tb_error($sformatf("rail %0d phases still high 16 cycles after an over-voltage", r));
        ovp_armed[r] = 1'b0;
      end
    end
  end
end

// Last rise of pgood[0] before rail 1 enters soft start, and that entry
longint pgood_rise_cycle = -1;
longint rail1_start_cycle = -1;
logic pgood_last = 1'b0;
rail_state_e rail1_state_last = RAIL_OFF;

always @(posedge clk) begin
  if (rail1_start_cycle < 0 && pgood[0] && !pgood_last) pgood_rise_cycle = ended_cycle();
  pgood_last = rst_n && pgood[0];
  if (dut.rail_if.state[1] == RAIL_SOFTSTART && rail1_state_last != RAIL_SOFTSTART)
    rail1_start_cycle = ended_cycle();
  rail1_state_last = dut.rail_if.state[1];
end

task automatic prot_quiet_monitors(int rail);
  edges.stop(rail);
  rail_timed[rail] = 1'b0;
  order_enable[rail] = 1'b0;
  strict_changes = 1'b0;
  slew_code[rail] = SLEW_MAX;
  for (int p = 0; p < NUM_PHASES; p++) if (setup[rail].phases[p]) exempt[p] = 1'b1;
endtask

task automatic prot_expect_status(int rail, int cause, bit latched, int flags_bit, string what);
  logic [31:0] status;
  rd(rail_reg(rail, R_PROT_STAT), status);
  if (int'(status[3:0]) != cause || status[4] != latched ||
      (flags_bit >= 0 && !status[16+flags_bit]))
    tb_error($sformatf(
             "%s: rail %0d PROT_STAT 0x%08x, expected cause %0d latched %0d flag bit %0d",
             what,
             rail,
             status,
             cause,
             latched,
             flags_bit
             ));
endtask

task automatic prot_expect_state(int rail, int state, string what);
  int seen;
  logic [31:0] status;
  read_state(rail, seen, status);
  if (seen != state) tb_error($sformatf("%s: rail %0d state %0d, expected %0d", what, rail, seen,
                                        state));
endtask

task automatic prot_expect_log(int count, string what);
  logic [31:0] value;
  rd(REG_LOG_COUNT, value);
  if (int'(value[4:0]) != count)
    tb_error($sformatf("%s: LOG_COUNT %0d, expected %0d", what, value[4:0], count));
endtask

// Pops the oldest entry and checks its cause, rail and phase.
task automatic prot_pop_log(int cause, int rail, int phase, string what);
  logic [31:0] low;
  logic [31:0] high;
  rd(REG_LOG_LO, low);
  rd(REG_LOG_HI, high);
  if (int'(low[3:0]) != cause || int'(low[8]) != rail || int'(low[7:4]) != phase ||
      low[15:9] != '0)
    tb_error($sformatf("%s: log entry 0x%08x_%08x, expected cause %0d rail %0d phase %0d", what,
                       high, low, cause, rail, phase));
  if ({high, low[31:16]} == '0) tb_error($sformatf("%s: log entry has no time stamp", what));
  wr(REG_CMD, 32'h2);
endtask

task automatic prot_wait_pgood(int rail, real timeout_us, string what);
  longint limit = ended_cycle() + longint'(timeout_us * CYCLES_PER_US);
  while (!pgood[rail] && ended_cycle() < limit) @(posedge clk);
  if (!pgood[rail])
    tb_error($sformatf("%s: pgood[%0d] low %.0f us after regulation (vout %.4f V, DAC %0d, err %0d)",
                       what, rail, timeout_us, vout[rail], dac_code[rail], err_data[rail]));
endtask

task automatic prot_clear(int rail);
  wr(rail_reg(rail, R_CMD), 32'b1 << CMD_FAULT_CLEAR);
endtask

// Wait for a state by status polling, failing on a time-out
task automatic prot_wait_state(int rail, rail_state_e wanted, real timeout_us, string what);
  bit reached;
  wait_state(rail, wanted, timeout_us, reached);
  if (!reached) tb_error($sformatf("%s: rail %0d never reached %s", what, rail, wanted.name()));
endtask

// STAGE FLAG PULSED IN MID ON-TIME
task automatic test_prot_stage_cut();
  longint lead_cycle;
  longint next_high;
  logic [31:0] value;
  faults_expected = 1'b1;
  bring_up();
  run_us(20.0);
  prot_quiet_monitors(0);

  // a flag of three cycles in the middle of a pulse of phase 0
  wait (pwm_cmd[0] == PWM_HIGH);
  @(posedge clk);
  lead_cycle = ended_cycle();
  cycles(6);
  stage.set_fault(0, 1'b1);
  cycles(3);
  stage.set_fault(0, 1'b0);

  // no restart in the period that was cut
  next_high = -1;
  while (next_high < 0 && ended_cycle() < lead_cycle + 2 * setup[0].period) begin
    @(posedge clk);
    if (pwm_cmd[0] == PWM_HIGH) next_high = ended_cycle();
  end
  if (next_high < 0) tb_error("phase 0 never turned on again after the stage flag");
  else if (next_high < lead_cycle + setup[0].period - 2)
    tb_error($sformatf("phase 0 restarted %0d cycles after its cut leading edge, period %0d",
                       next_high - lead_cycle, setup[0].period));

  // one flagged period is below cbc_count, so the rail keeps running
  run_us(10.0);
  prot_expect_state(0, int'(RAIL_REGULATE), "single stage flag");
  prot_expect_status(0, 0, 1'b0, -1, "single stage flag");
  rd(REG_STAGE_SEEN, value);
  if (!value[0]) tb_error("STAGE_SEEN bit 0 not set");
  if (alert_oe) tb_error("alert for a cycle-by-cycle limit alone");
  prot_expect_log(0, "single stage flag");
  $display("MEASURE prot_stage_restart %0d cycles bound %0d", next_high - lead_cycle,
           setup[0].period - 2);
endtask

// STAGE FLAG HELD UNTIL LATCH-OFF, THEN A FAULT CLEAR
task automatic test_prot_cbc_latch();
  logic [31:0] value;
  faults_expected = 1'b1;
  bring_up();
  run_us(20.0);
  wr(rail_reg(0, R_PROT_RESP), 32'h1 | (32'd3 << 4) | (32'd4 << 16));
  commit(0);
  prot_quiet_monitors(0);

  stage.set_fault(3, 1'b1);
  run_us(4.0 * real'(setup[0].period) / CYCLES_PER_US + 2.0);
  for (int p = 0; p < NUM_PHASES; p++)
  if (setup[0].phases[p] && pwm_cmd[p] != PWM_TRI)
    tb_error($sformatf("phase %0d is %s after the CBC shutdown", p, pwm_cmd[p].name()));
  if (pgood[0]) tb_error("pgood[0] high after the CBC shutdown");
  if (!alert_oe) tb_error("alert not asserted after the CBC shutdown");
  prot_expect_state(0, RAIL_STATE_FAULT, "CBC latch");
  prot_expect_status(0, FAULT_CODE_CBC, 1'b1, FAULT_CODE_CBC - 1, "CBC latch");
  rd(REG_EVENT, value);
  if (!value[8]) tb_error("EVENT.LOG not set");
  prot_expect_log(1, "CBC latch");

  // the flag goes away, the latch holds until the clear
  stage.set_fault(3, 1'b0);
  run_us(20.0);
  prot_expect_state(0, RAIL_STATE_FAULT, "CBC latch without clear");
  prot_pop_log(FAULT_CODE_CBC, 0, 3, "CBC latch");
  prot_expect_log(0, "after the pop");
  prot_clear(0);
  cycles(4);
  if (alert_oe) tb_error("alert still asserted after the fault clear");
  wait_regulate(0, 200.0);
  prot_wait_pgood(0, 50.0, "restart after the clear");
  if (RAIL1_EN && !pgood[1]) tb_error("pgood[1] dropped during the rail 0 fault");
  prot_expect_status(0, 0, 1'b0, -1, "after the clear");
endtask

// OVER-VOLTAGE: A SHORT THAT CLEARS AFTER THE FIRST RETRY, THEN ONE THAT STAYS
task automatic test_prot_hiccup();
  logic [31:0] value;
  faults_expected = 1'b1;
  bring_up();
  run_us(20.0);
  wr(rail_reg(0, R_PROT_RESP), (32'd2 << 4) | (32'd8 << 16));
  commit(0);
  prot_quiet_monitors(0);

  ovp_armed[0] = 1'b1;
  err_adc.offset_mv[0] = -400.0;
  run_us(2.0);
  err_adc.offset_mv[0] = 0.0;
  if (ovp_latency[0] < 0) tb_error("no over-voltage shutdown seen");
  else if (ovp_latency[0] > PROT_BOUND)
    tb_error($sformatf("over-voltage to safe state in %0d cycles", ovp_latency[0]));
  $display("MEASURE prot_ovp_latency %0d cycles bound %0d", ovp_latency[0], PROT_BOUND);
  prot_expect_state(0, RAIL_STATE_FAULT, "hiccup off time");
  if (pgood[0]) tb_error("pgood[0] high in the hiccup off time");

  // 8 x 256 cycles off, then a normal soft start
  wait_regulate(0, 300.0);
  prot_wait_pgood(0, 50.0, "hiccup restart");
  rd(rail_reg(0, R_PROT_STAT), value);
  if (value[4] || int'(value[3:0]) != FAULT_CODE_OVP || value[11:8] != 4'd0)
    tb_error($sformatf("PROT_STAT 0x%08x after the restart, expected cause OVP, retries 0", value));
  prot_expect_log(1, "one hiccup");
  prot_pop_log(FAULT_CODE_OVP, 0, 0, "one hiccup");

  // a short that stays: two retries, then the third fault latches
  err_adc.offset_mv[0] = -400.0;
  run_us(40.0);
  prot_expect_state(0, RAIL_STATE_FAULT, "retries used up");
  rd(rail_reg(0, R_PROT_STAT), value);
  if (!value[4] || value[11:8] != 4'd2)
    tb_error($sformatf("PROT_STAT 0x%08x, expected latched after 2 retries", value));
  prot_expect_log(3, "retries used up");
  for (int k = 0; k < 3; k++) prot_pop_log(FAULT_CODE_OVP, 0, 0, "retries used up");

  // The DAC followed the false reading up while the rail was off. A restart
  // starts from the tracked reference, so it waits until tracking has caught up.
  err_adc.offset_mv[0] = 0.0;
  run_us(60.0);
  prot_clear(0);
  wait_regulate(0, 300.0);
  prot_wait_pgood(0, 50.0, "restart after the latch");
endtask

// RETRY LIMIT LOWERED BELOW THE COUNT OF A HICCUPING RAIL
// A false over-voltage that stays keeps rail 0 in hiccup with endless retries
// until RETRY_COUNT reads 5 or more. Retries 2 is then committed inside an off
// time, and the shutdown after that off time must latch.
localparam int LOWER_HICCUP = 8;
localparam int LOWER_OFF = LOWER_HICCUP * 256;

bit lower_watch = 1'b0;
longint lower_rises[$];  // cycle d of every shutdown of rail 0
longint lower_falls[$];
logic lower_down_last = 1'b0;

always @(posedge clk) begin
  if (lower_watch && dut.safe_if.shutdown[0] && !lower_down_last)
    lower_rises.push_back(ended_cycle());
  if (lower_watch && !dut.safe_if.shutdown[0] && lower_down_last)
    lower_falls.push_back(ended_cycle());
  lower_down_last = lower_watch && dut.safe_if.shutdown[0];
end

task automatic test_prot_retry_lower();
  logic [31:0] value;
  int count = 0;
  int rises_seen;
  int shutdowns;
  longint limit;
  faults_expected = 1'b1;
  bring_up();
  run_us(20.0);
  prot_setup[0].retries = 0;
  prot_setup[0].hiccup_time = LOWER_HICCUP;
  program_prot(0);
  prot_quiet_monitors(0);
  lower_watch = 1'b1;

  // endless retries into the fault until the count reads 5 or more
  err_adc.offset_mv[0] = -400.0;
  limit = ended_cycle() + 10 * (LOWER_OFF + 320);
  while (count < 5 && ended_cycle() < limit) begin
    cycles(64);
    rd(rail_reg(0, R_PROT_STAT), value);
    if (value[4]) tb_error($sformatf("PROT_STAT 0x%08x, latched with endless retries", value));
    count = int'(value[11:8]);
  end
  if (count < 5) tb_error($sformatf("RETRY_COUNT %0d after ten off times", count));

  // retries 2 committed inside the next off time
  rises_seen = lower_rises.size();
  limit = ended_cycle() + 2 * LOWER_OFF;
  while (lower_rises.size() == rises_seen && ended_cycle() < limit) @(posedge clk);
  cycles(32);
  rd(rail_reg(0, R_PROT_STAT), value);
  count = int'(value[11:8]);
  prot_setup[0].retries = 2;
  program_prot(0);
  rd(rail_reg(0, R_PROT_STAT), value);
  if (lower_falls.size() > rises_seen || value[4] || int'(value[11:8]) != count)
    tb_error($sformatf("commit not inside the off time of shutdown %0d (PROT_STAT 0x%08x)",
                       rises_seen + 1, value));

  // the off time raises the count once more, and the restart trips and latches
  limit = ended_cycle() + 2 * LOWER_OFF;
  while (lower_rises.size() <= rises_seen + 1 && ended_cycle() < limit) @(posedge clk);
  cycles(16);
  shutdowns = lower_rises.size();
  $display("retries 2 committed at RETRY_COUNT %0d after %0d shutdowns, latched after %0d",
           count, rises_seen + 1, shutdowns);
  rd(rail_reg(0, R_PROT_STAT), value);
  if (!value[4] || int'(value[3:0]) != FAULT_CODE_OVP || int'(value[11:8]) != count + 1 ||
      value[24:16] != (9'(1) << (FAULT_CODE_OVP - 1)))
    tb_error($sformatf("PROT_STAT 0x%08x, expected latched with cause OVP, RETRY_COUNT %0d", value,
                       count + 1));
  if (shutdowns != rises_seen + 2 || count + 1 != shutdowns - 1)
    tb_error($sformatf("%0d shutdowns for a count of %0d before the last off time", shutdowns,
                       count));
  if (!alert_oe || pgood[0]) tb_error($sformatf("alert %b pgood %b when latched", alert_oe, pgood[0]));

  // every off time 256 x hiccup_time + 1 cycles long, then one entry per shutdown
  for (int k = 0; k < lower_falls.size(); k++)
  if (lower_falls[k] - lower_rises[k] != LOWER_OFF + 1)
    tb_error($sformatf("off time %0d from cycle %0d lasted %0d cycles", k, lower_rises[k],
                       lower_falls[k] - lower_rises[k]));
  if (lower_falls.size() != shutdowns - 1)
    tb_error($sformatf("%0d off times for %0d shutdowns", lower_falls.size(), shutdowns));
  prot_expect_log(shutdowns, "retries lowered");
  for (int k = 0; k < shutdowns; k++) begin
    logic [31:0] low;
    logic [31:0] high;
    rd(REG_LOG_LO, low);
    rd(REG_LOG_HI, high);
    if (low[15:0] != 16'(FAULT_CODE_OVP) ||
        longint'({high, low[31:16]}) != lower_rises[k] - reset_end_cycle)
      tb_error($sformatf("log entry %0d 0x%08x_%08x, expected OVP of rail 0 phase 0 at %0d", k,
                         high, low, lower_rises[k] - reset_end_cycle));
    wr(REG_CMD, 32'h2);
  end

  // the latch holds through three off times
  run_us(3.0 * real'(LOWER_OFF) / CYCLES_PER_US);
  if (lower_falls.size() != shutdowns - 1) tb_error("latched rail released without a fault clear");
  prot_expect_state(0, RAIL_STATE_FAULT, "latched after the lowered limit");
  for (int p = 0; p < NUM_PHASES; p++)
  if (setup[0].phases[p] && pwm_cmd[p] != PWM_TRI)
    tb_error($sformatf("phase %0d is %s while latched", p, pwm_cmd[p].name()));

  // as in the hiccup test, the restart waits for tracking to come back down
  lower_watch = 1'b0;
  err_adc.offset_mv[0] = 0.0;
  run_us(60.0);
  prot_clear(0);
  wait_regulate(0, 300.0);
  prot_wait_pgood(0, 50.0, "restart after the latch");
  rd(rail_reg(0, R_PROT_STAT), value);
  if (value != 32'd0) tb_error($sformatf("PROT_STAT 0x%08x after the fault clear", value));
  if (alert_oe) tb_error("alert after the fault clear");
endtask

// OTP AND UVLO TAKE BOTH RAILS DOWN; RAIL 1 RESTARTS AFTER RAIL 0 POWER GOOD
localparam int SEQ_DELAY = 2;

task automatic prot_check_order(string what);
  longint expected;
  if (!RAIL1_EN) return;
  expected = pgood_rise_cycle + SEQ_DELAY * 256 + 1;
  if (pgood_rise_cycle < 0 || rail1_start_cycle != expected)
    tb_error($sformatf("%s: rail 1 soft start in cycle %0d, expected %0d (pgood[0] at %0d)",
                       what, rail1_start_cycle, expected, pgood_rise_cycle));
endtask

task automatic prot_bring_up_ordered();
  configure_plant();
  update_checker_settings();
  for (int r = 0; r < NUM_RAILS; r++) slew_code[r] = SLEW_MAX;
  apply_reset(20);
  assign_phases();
  wr(REG_AFE_VT, 32'd400);
  for (int r = 0; r < NUM_RAILS; r++) begin
    if (!rail_used[r]) continue;
    program_rail(r);
    if (r == 1) wr(rail_reg(1, R_REF_SEQ), (32'b1 << 16) | 32'(SEQ_DELAY));
    load_bank(r, 1, coefficients);
    wr(rail_reg(r, R_CMD), (32'b1 << CMD_COMMIT) | (32'b1 << CMD_SWAP));
    bank_active[r] = 1'b1;
  end
  for (int r = 0; r < NUM_RAILS; r++) begin
    if (!rail_used[r]) continue;
    wait_not_pending(r);
    load_bank(r, 0, coefficients);
  end
  for (int r = 0; r < NUM_RAILS; r++) begin
    if (!rail_used[r]) continue;
    slew_code[r] = (setup[r].ss_slew > setup[r].slew) ? setup[r].ss_slew : setup[r].slew;
    wr(rail_reg(r, R_CTRL), 32'b1);
  end
  for (int r = 0; r < NUM_RAILS; r++) if (rail_used[r]) wait_regulate(r, 300.0);
  for (int r = 0; r < NUM_RAILS; r++) if (rail_used[r]) slew_code[r] = setup[r].slew;
endtask

task automatic prot_global_fault(int cause, string what);
  int rails = RAIL1_EN ? 2 : 1;
  pgood_rise_cycle  = -1;
  rail1_start_cycle = -1;
  if (cause == FAULT_CODE_OTP) vt_value[1] = 130.0;
  else vt_value[0] = 8.0;
  run_us(10.0);
  for (int r = 0; r < rails; r++) begin
    prot_expect_state(r, RAIL_STATE_FAULT, what);
    prot_expect_status(r, cause, 1'b0, cause - 1, what);
    if (pgood[r]) tb_error($sformatf("%s: pgood[%0d] high", what, r));
  end
  for (int p = 0; p < NUM_PHASES; p++)
  if (pwm_cmd[p] != PWM_TRI) tb_error($sformatf("%s: phase %0d not TRI", what, p));
  if (!alert_oe) tb_error($sformatf("%s: alert not asserted", what));
  prot_expect_log(rails, what);
  for (int r = 0; r < rails; r++) prot_pop_log(cause, r, 0, what);

  // the fault goes away and the rails come back in order without a clear
  if (cause == FAULT_CODE_OTP) vt_value[1] = 40.0;
  else vt_value[0] = plant.vin;
  for (int r = 0; r < rails; r++) wait_regulate(r, 300.0);
  prot_check_order(what);
  for (int r = 0; r < rails; r++) prot_clear(r);
  cycles(4);
  if (alert_oe) tb_error($sformatf("%s: alert after the clears", what));
endtask

task automatic test_prot_global();
  faults_expected = 1'b1;
  rail_used = {RAIL1_EN, 1'b1};
  prot_bring_up_ordered();
  prot_check_order("ordered start");
  if (RAIL1_EN)
    $display("MEASURE prot_order_start %0d cycles bound %0d",
             rail1_start_cycle - pgood_rise_cycle, SEQ_DELAY * 256 + 1);
  for (int r = 0; r < NUM_RAILS; r++) if (rail_used[r]) prot_quiet_monitors(r);
  run_us(10.0);
  prot_global_fault(FAULT_CODE_OTP, "OTP");
  run_us(10.0);
  prot_global_fault(FAULT_CODE_UVLO, "UVLO");

  // ordered stop: rail 0 may leave regulation only after rail 1 is off
  if (RAIL1_EN) begin
    bit rail1_was_off = 1'b0;
    bit early = 1'b0;
    wr(rail_reg(0, R_CTRL), 32'h0);
    for (int k = 0; k < 200 * 320; k++) begin
      @(posedge clk);
      if (dut.rail_if.state[1] == RAIL_OFF) rail1_was_off = 1'b1;
      if (dut.rail_if.state[0] != RAIL_REGULATE && !rail1_was_off) early = 1'b1;
      if (dut.rail_if.state[0] == RAIL_OFF) break;
    end
    if (early) tb_error("rail 0 left regulation before rail 1 was off");
    if (dut.rail_if.state[0] != RAIL_OFF) tb_error("rail 0 did not stop after rail 1");
  end
endtask

`VGV_TEST(prot_stage_cut)
`VGV_TEST(prot_cbc_latch)
`VGV_TEST(prot_hiccup)
`VGV_TEST(prot_retry_lower)
`VGV_TEST(prot_global)
