// RESTART UNDER LOAD AFTER A HICCUP
// The sag bound of a loaded restart, from the reference note (Restart under
// load): below V0 by at most S from the first cycle of run until 40 us after
// regulate, and within 6 mV of the DAC code from 20 to 30 us after regulate.
localparam real RESTART_HOLD_US = 40.0;
localparam real RESTART_BAND_FROM_US = 20.0;
localparam real RESTART_BAND_TO_US = 30.0;
localparam real RESTART_BAND_MV = 6.0;
localparam int RESTART_HICCUP = 4;  // off time in 256 cycles

real restart_worst_sag_mv[3] = '{default: 0.0};
real restart_worst_band_mv = 0.0;

task automatic restart_case(int rail, real load_amps, real bound_mv, int slot);
  bit seen;
  bit regulating = 1'b0;
  logic [31:0] stat;
  real v0;
  real lowest;
  real band_worst = 0.0;
  longint run_cycle;
  longint regulate_cycle = -1;
  longint limit;
  string what = $sformatf("rail %0d restart at %.0f A", rail, load_amps);

  plant.set_load(rail, load_amps, 2.0);
  run_us(40.0);
  check_regulation(2'b01 << rail, 10.0, RESTART_BAND_MV, {what, ", before the hiccup"});

  // hiccup from a full-scale over-voltage sample, every phase TRI
  release_loop_checks(rail);
  faults_expected = 1'b1;
  exempt |= setup[rail].phases;
  err_adc.offset_mv[rail] = -400.0;
  cycles(20);
  err_adc.offset_mv[rail] = 0.0;
  limit = ended_cycle() + 200;
  while (dut.rail_if.run[rail] && ended_cycle() < limit) @(posedge clk);
  if (dut.rail_if.run[rail]) begin
    tb_error({what, ": the over-voltage sample did not stop the rail"});
    return;
  end
  cycles(8);
  for (int p = 0; p < NUM_PHASES; p++)
    if (setup[rail].phases[p] && pwm_cmd[p] != PWM_TRI)
      tb_error($sformatf("%s: phase %0d %s in the off time", what, p, pwm_cmd[p].name()));
  exempt &= ~setup[rail].phases;
  edges.start(rail, edge_config(rail));

  // first cycle of run after the off time
  limit = ended_cycle() + longint'(RESTART_HICCUP) * 256 + 4000;
  while (!dut.rail_if.run[rail] && ended_cycle() < limit) @(posedge clk);
  if (!dut.rail_if.run[rail]) begin
    tb_error({what, ": the rail did not restart after the off time"});
    return;
  end
  run_cycle = ended_cycle();
  v0 = vout[rail];
  if (v0 > real'(setup[rail].boot_target) * 0.5e-3) v0 = real'(setup[rail].boot_target) * 0.5e-3;
  lowest = vout[rail];
  slew_code[rail] = setup[rail].ss_slew;
  rail_timed[rail] = 1'b1;

  // sag until 40 us after regulate, and the band from 20 to 30 us
  limit = ended_cycle() + longint'(300.0 * CYCLES_PER_US);
  forever begin
    @(posedge clk);
    if (vout[rail] < lowest) lowest = vout[rail];
    if (!regulating && dut.u_ref.state_q[rail] == RAIL_REGULATE) begin
      regulating = 1'b1;
      regulate_cycle = ended_cycle();
      slew_code[rail] = setup[rail].slew;
    end
    if (regulating) begin
      automatic real after_us = real'(ended_cycle() - regulate_cycle) / CYCLES_PER_US;
      automatic real off_mv = (vout[rail] - real'(dac_code[rail]) * 0.5e-3) * 1000.0;
      if (off_mv < 0.0) off_mv = -off_mv;
      if (after_us >= RESTART_BAND_FROM_US && after_us <= RESTART_BAND_TO_US &&
          off_mv > band_worst)
        band_worst = off_mv;
      if (after_us >= RESTART_HOLD_US) break;
    end
    if (ended_cycle() > limit) begin
      tb_error($sformatf("%s: not in regulate 300 us after run rose", what));
      return;
    end
  end

  $display("%s: V0 %.4f V, lowest %.4f V, sag %.1f mV (bound %.0f), soft start %.1f us, band %.2f mV",
           what, v0, lowest, (v0 - lowest) * 1000.0, bound_mv,
           real'(regulate_cycle - run_cycle) / CYCLES_PER_US, band_worst);
  if ((v0 - lowest) * 1000.0 > restart_worst_sag_mv[slot])
    restart_worst_sag_mv[slot] = (v0 - lowest) * 1000.0;
  if (band_worst > restart_worst_band_mv) restart_worst_band_mv = band_worst;
  if (lowest < v0 - bound_mv * 1.0e-3)
    tb_error($sformatf("%s: output fell to %.4f V, more than %.0f mV below V0 %.4f V", what,
                       lowest, bound_mv, v0));
  if (band_worst > RESTART_BAND_MV)
    tb_error($sformatf("%s: output %.2f mV from the DAC code between %.0f and %.0f us after regulate",
                       what, band_worst, RESTART_BAND_FROM_US, RESTART_BAND_TO_US));

  // normal start: power good, one log entry, every check back on the rail
  wait_pgood(rail, 20.0, seen);
  if (!seen) tb_error({what, ": pgood did not return"});
  edges.started(rail);
  order_enable[rail] = 1'b1;
  strict_changes = 1'b1;
  expect_prot_stat(rail, int'(FAULT_OVP), 1'b0, int'(FAULT_OVP), what);
  read_prot_stat(rail, stat);
  if (stat[11:8] != 4'd0) tb_error($sformatf("%s: retry count %0d after pgood", what, stat[11:8]));
  clear_faults(rail);
  cycles(4);
  if (alert_oe) tb_error({what, ": alert_oe still asserted after the fault clear"});
  expect_log('{int'(FAULT_OVP)}, '{rail}, what);
endtask

task automatic test_restart_loaded();
  real loads[3] = '{0.0, 60.0, 120.0};
  real bounds[3] = '{10.0, 40.0, 70.0};
  bring_up();
  order_enable   = rail_used;
  strict_changes = 1'b1;
  for (int r = 0; r < NUM_RAILS; r++) begin
    if (!rail_used[r]) continue;
    prot_setup[r].hiccup_time = RESTART_HICCUP;
    program_prot(r);
    plant.set_load(r, 30.0, 2.0);
  end
  run_us(20.0);
  for (int r = 0; r < NUM_RAILS; r++) begin
    if (!rail_used[r]) continue;
    for (int k = 0; k < 3; k++) restart_case(r, loads[k], bounds[k], k);

    // A release from 120 A leaves a slow integrator tail, so the final check
    // waits as long as the other tests do after a load step.
    plant.set_load(r, 30.0, 2.0);
    run_us(60.0);
  end
  for (int k = 0; k < 3; k++)
    $display("MEASURE restart sag at %.0f A: %.1f mV, bound %.0f", loads[k],
             restart_worst_sag_mv[k], bounds[k]);
  $display("MEASURE restart band 20 to 30 us after regulate: %.2f mV, bound %.0f",
           restart_worst_band_mv, RESTART_BAND_MV);
  if (edges.start_preloads[0] == 0) tb_error("no start preload was checked on rail 0");
  check_regulation(rail_used, 10.0, RESTART_BAND_MV, "after the restarts");
endtask

`VGV_TEST(restart_loaded)
