// PROTECTION AT START AND RESTART

localparam int VT_SLOW = 16000;  // first Vin poll about 50 us after reset

// First Vin result at the port, first gate command off TRI and first soft
// start, all since the last reset
longint first_vin_cycle = -1;
longint first_switch_cycle = -1;
longint first_soft_start_cycle = -1;
int fault_entries[NUM_RAILS] = '{default: 0};
rail_state_e start_state_last[NUM_RAILS] = '{default: RAIL_OFF};

always @(posedge clk) begin
  if (!rst_n) begin
    first_vin_cycle = -1;
    first_switch_cycle = -1;
    first_soft_start_cycle = -1;
  end else begin
    if (first_vin_cycle < 0 && vt_rsp_valid && vt_rsp_chan == 1'b0) first_vin_cycle = ended_cycle();
    for (int p = 0; p < NUM_PHASES; p++)
    if (first_switch_cycle < 0 && pwm_cmd[p] != PWM_TRI) first_switch_cycle = ended_cycle();
    if (first_soft_start_cycle < 0 && dut.rail_if.state[0] == RAIL_SOFTSTART)
      first_soft_start_cycle = ended_cycle();
  end
  for (int r = 0; r < NUM_RAILS; r++) begin
    if (dut.rail_if.state[r] == RAIL_FAULT && start_state_last[r] != RAIL_FAULT)
      fault_entries[r]++;
    start_state_last[r] = dut.rail_if.state[r];
  end
end

// MODEL OF THE FIRST VIN RESULT
// Protection inputs of a cycle in which the rails do not run and nothing
// arrives, with the settings that the tests program
function automatic vgv_model_pkg::prot_in_t start_model_input();
  vgv_model_pkg::prot_in_t in;
  in.pins = '0;
  in.sample_valid = '0;
  in.stale = '0;
  in.sense_fault = '0;
  in.phase_valid = '0;
  in.rail_valid = '0;
  in.vin_valid = 1'b0;
  in.vin = '0;
  in.temp_valid = 1'b0;
  in.temp = '0;
  in.run = '0;
  in.ss_done = '0;
  in.lead = '0;
  in.fault_clear = '0;
  in.rail_enable = rail_used;
  in.log_pop = 1'b0;
  in.glb = '0;
  in.glb.otp_level = 12'd1000;
  in.glb.otp_clear = 12'd840;
  in.glb.uvlo_on = 12'd1000;
  in.glb.uvlo_off = 12'd900;
  for (int r = 0; r < NUM_RAILS; r++) begin
    in.err[r] = '0;
    in.rail_cur[r] = '0;
    in.state[r] = RAIL_FAULT;
    in.dac[r] = '0;
    in.prot[r] = '0;
    in.prot[r].ovp_level = dac_t'(prot_setup[r].ovp_level);
    in.prot[r].uvp_level = dac_t'(prot_setup[r].uvp_level);
    in.prot[r].ocp_level = 12'(prot_setup[r].ocp_level);
    in.prot[r].tocp_level = 16'(prot_setup[r].tocp_level);
    in.prot[r].cbc_count = 8'(prot_setup[r].cbc_count);
    in.prot[r].latch_off = prot_setup[r].latch_off;
    in.prot[r].retries = 4'(prot_setup[r].retries);
    in.prot[r].hiccup_time = 16'(prot_setup[r].hiccup_time);
    in.prot[r].ovp_low = prot_setup[r].ovp_low;
    in.prot[r].pgood_band = 8'(prot_setup[r].pgood_band);
  end
  for (int p = 0; p < NUM_PHASES; p++) begin
    in.phase_cur[p] = '0;
    in.phase[p] = '0;
    in.phase[p].enable = assigned[p];
    in.phase[p].rail = RAIL1_EN && rail_used[1] && setup[1].phases[p];
  end
  return in;
endfunction

// Outputs of the model before any Vin result, or a few cycles after a first
// result with the given code, when its log entries are counted
function automatic vgv_model_pkg::prot_out_t start_model(bit with_vin, vt_t vin);
  vgv_model_pkg::prot_in_t in = start_model_input();
  vgv_model_pkg::prot_state_t state = vgv_model_pkg::prot_reset();
  if (with_vin) begin
    in.vin_valid = 1'b1;
    in.vin = vin;
    state = vgv_model_pkg::prot_next(state, in, RAIL1_EN);
    in.vin_valid = 1'b0;
    repeat (6) state = vgv_model_pkg::prot_next(state, in, RAIL1_EN);
  end
  return vgv_model_pkg::prot_outputs(state, in, RAIL1_EN);
endfunction

// Vin code of the ADC model with the reset trim
function automatic vt_t start_vin_code();
  return vt_t'(round_to_int(vt_value[0] * vtadc.scale[0]));
endfunction

// Reset, then enable the rails right after the phase assignment, which is
// refused while a rail is on, and program the rest after
task automatic start_after_reset(real vin_volts, int vt_interval);
  configure_plant();
  update_checker_settings();
  vt_value[0] = vin_volts;
  for (int r = 0; r < NUM_RAILS; r++) slew_code[r] = SLEW_MAX;
  apply_reset(20);
  if (vt_interval != 0) wr(REG_AFE_VT, 32'(vt_interval));
  assign_phases();
  for (int r = 0; r < NUM_RAILS; r++) if (rail_used[r]) wr(rail_reg(r, R_CTRL), 32'b1);
  for (int r = 0; r < NUM_RAILS; r++) begin
    if (!rail_used[r]) continue;
    program_rail(r);
    program_prot_shadows(r);
    load_bank(r, 1, coefficients);
    wr(rail_reg(r, R_CMD), (32'b1 << CMD_COMMIT) | (32'b1 << CMD_SWAP));
    bank_active[r] = 1'b1;
  end
  for (int r = 0; r < NUM_RAILS; r++) begin
    if (!rail_used[r]) continue;
    wait_not_pending(r);
    load_bank(r, 0, coefficients);
  end
  for (int r = 0; r < NUM_RAILS; r++) if (rail_used[r]) prot_quiet_monitors(r);
endtask

// Waits for the first Vin result and checks that no gate left TRI before its
// UVLO decision, which is shown at n+5.
task automatic start_check_held(string what);
  vgv_model_pkg::prot_out_t held = start_model(1'b0, '0);
  longint limit = ended_cycle() + 2 * VT_SLOW;
  for (int r = 0; r < NUM_RAILS; r++) begin
    if (!rail_used[r]) continue;
    if (!held.shutdown[r]) tb_error($sformatf("%s: model does not hold rail %0d", what, r));
    prot_expect_state(r, RAIL_STATE_FAULT, {what, ", before the first Vin result"});
    if (pgood[r]) tb_error($sformatf("%s: pgood[%0d] before the first Vin result", what, r));
  end
  while (first_vin_cycle < 0 && ended_cycle() < limit) @(posedge clk);
  if (first_vin_cycle < 0) begin
    tb_error($sformatf("%s: no Vin result", what));
    return;
  end
  cycles(8);
  if (first_switch_cycle >= 0 && first_switch_cycle < first_vin_cycle + 6)
    tb_error($sformatf("%s: a gate left TRI in cycle %0d, first Vin result in cycle %0d", what,
                       first_switch_cycle, first_vin_cycle));
  $display("%s: first Vin result at the port in cycle %0d", what, first_vin_cycle);
endtask

// Status, flags, alert and log of every built rail against the model
task automatic start_check_status(vgv_model_pkg::prot_out_t expected, string what);
  logic [31:0] value;
  for (int r = 0; r < NUM_RAILS; r++) begin
    if (!rail_used[r]) continue;
    rd(rail_reg(r, R_PROT_STAT), value);
    if (value[3:0] != 4'(expected.stat[r].cause) || value[24:16] != expected.stat[r].flags ||
        value[4] != expected.stat[r].latched)
      tb_error($sformatf("%s: rail %0d PROT_STAT 0x%08x, model cause %0d flags 0x%03x", what, r,
                         value, expected.stat[r].cause, expected.stat[r].flags));
  end
  if (alert_oe != expected.alert)
    tb_error($sformatf("%s: alert %0d, model %0d", what, alert_oe, expected.alert));
  prot_expect_log(expected.log_count, what);
endtask

// A RAIL ENABLED AT ONCE WAITS FOR THE FIRST VIN RESULT
task automatic test_prot_start_vin();
  vgv_model_pkg::prot_out_t expected;
  int rails = RAIL1_EN ? 2 : 1;
  faults_expected = 1'b1;
  rail_used = {RAIL1_EN, 1'b1};

  // good Vin, slow polling: held, then a normal soft start
  start_after_reset(plant.vin, VT_SLOW);
  start_check_held("good Vin");
  expected = start_model(1'b1, start_vin_code());
  for (int r = 0; r < rails; r++)
  if (expected.shutdown[r]) tb_error($sformatf("model holds rail %0d after a good Vin", r));
  for (int r = 0; r < rails; r++) wait_regulate(r, 300.0);
  if (first_soft_start_cycle < first_vin_cycle + 6)
    tb_error($sformatf("soft start in cycle %0d, first Vin result in cycle %0d",
                       first_soft_start_cycle, first_vin_cycle));
  for (int r = 0; r < rails; r++) prot_wait_pgood(r, 50.0, "good Vin");
  start_check_status(expected, "good Vin");
  $display("good Vin: first gate command off TRI %0d cycles after the first Vin result",
           first_switch_cycle - first_vin_cycle);

  // Vin below uvlo_off at the first result: the rails stay down
  start_after_reset(8.0, 0);
  start_check_held("low Vin");
  expected = start_model(1'b1, start_vin_code());
  for (int r = 0; r < rails; r++) begin
    if (!expected.shutdown[r]) tb_error($sformatf("model releases rail %0d on a low Vin", r));
    prot_expect_state(r, RAIL_STATE_FAULT, "low Vin");
  end
  start_check_status(expected, "low Vin");
  for (int r = 0; r < rails; r++) prot_pop_log(FAULT_CODE_UVLO, r, 0, "low Vin");
  if (first_switch_cycle >= 0) tb_error("a gate left TRI with Vin below uvlo_off");

  // Vin recovers: the rails start on the next Vin poll without a clear
  vt_value[0] = plant.vin;
  for (int r = 0; r < rails; r++) wait_regulate(r, 300.0);
  for (int r = 0; r < rails; r++) prot_wait_pgood(r, 50.0, "Vin recovered");
  for (int r = 0; r < rails; r++) prot_clear(r);
  cycles(4);
  if (alert_oe) tb_error("alert after the clears");
  prot_expect_log(0, "Vin recovered");
endtask

// TOTAL OCP WITH HICCUP, LOAD REDUCED DURING THE OFF TIME
// Waits for the shutdown that the overload started, lets the overload go in
// the off time, and checks that the restart reaches power good with no second
// shutdown.
task automatic start_tocp_restart(string what, bit reading);
  longint limit;
  logic [31:0] value;
  int entries = fault_entries[0];
  int phase = $clog2(active_mask[0] & -active_mask[0]);
  prot_wait_pgood(0, 300.0, what);
  prot_expect_log(0, {what, ", before the overload"});

  if (reading) iadc.offset[phase] = 4096.0;
  else plant.set_load(0, 200.0, 1.0);
  limit = ended_cycle() + longint'(40.0 * CYCLES_PER_US);
  while (dut.rail_if.state[0] != RAIL_FAULT && ended_cycle() < limit) @(posedge clk);
  if (reading) iadc.offset[phase] = 128.0 + offset_error[phase];
  else plant.set_load(0, 5.0);
  if (dut.rail_if.state[0] != RAIL_FAULT) begin
    tb_error($sformatf("%s: no total-OCP shutdown", what));
    return;
  end

  wait_regulate(0, 300.0);
  prot_wait_pgood(0, 50.0, what);
  run_us(40.0);
  if (fault_entries[0] - entries != 1)
    tb_error($sformatf("%s: rail 0 shut down %0d times, expected once", what,
                       fault_entries[0] - entries));
  prot_expect_state(0, int'(RAIL_REGULATE), what);
  rd(rail_reg(0, R_PROT_STAT), value);
  if (value[3:0] != 4'(FAULT_TOCP) || value[4] || value[11:8] != 4'd0 ||
      value[24:16] != 9'd1 << (int'(FAULT_TOCP) - 1))
    tb_error($sformatf("%s: PROT_STAT 0x%08x, expected cause and flag TOCP, retries 0", what,
                       value));
  prot_expect_log(1, what);
  prot_pop_log(int'(FAULT_TOCP), 0, 0, what);
  prot_clear(0);
  cycles(4);
  if (alert_oe) tb_error($sformatf("%s: alert after the clear", what));
endtask

// The overload is a load step first, then a full-scale reading of one phase,
// whose stale value alone is above the level. The level is well above the
// current that recharges the output after a restart from duty 0.
task automatic test_prot_start_tocp();
  faults_expected = 1'b1;
  bring_up();
  plant.set_load(0, 5.0, 2.0);
  run_us(20.0);
  prot_quiet_monitors(0);
  prot_setup[0].ocp_level = 4095;
  prot_setup[0].tocp_level = 1200;  // 150 A
  prot_setup[0].latch_off = 1'b0;
  prot_setup[0].retries = 3;
  prot_setup[0].hiccup_time = 8;
  program_prot(0);
  start_tocp_restart("load step", 1'b0);
  start_tocp_restart("full-scale reading", 1'b1);
endtask

`VGV_TEST(prot_start_vin)
`VGV_TEST(prot_start_tocp)
