// AVERAGED FAULTS TIMED FROM THE CURRENT-ADC PORT
// A phase response at full scale decides OCP at n+5 and, with the phase
// levels out of reach, TOCP at n+7 through the rail sum. The monitor then
// allows the bound from the decision.
int ocp_watch_phase = -1;
int ocp_watch_rail = 0;
int ocp_watch_delay = 5;
string ocp_watch_kind = "";

always @(posedge clk)
  if (rst_n && ocp_watch_phase >= 0 && iadc_rsp_valid && int'(iadc_rsp_chan) == ocp_watch_phase &&
      int'(iadc_rsp_data) >= (1 << IADC_W) - 8) begin
    protection.watch(ocp_watch_kind, prot_phases[ocp_watch_rail], ended_cycle() + ocp_watch_delay,
                     3);
    ocp_watch_phase = -1;
  end

task automatic empty_log();
  for (int k = 0; k < 16; k++) wr(REG_CMD, 32'b10);
endtask

// Waits for a shutdown of the rail and checks cause and phase in the status
// and in the single log entry.
task automatic expect_trip(int rail, int cause, int phase, bit latched, string what);
  bit seen;
  logic [31:0] count, low, high;
  wait_shutdown(rail, 40.0, seen);
  if (!seen) begin
    tb_error($sformatf("%s: rail %0d did not shut down", what, rail));
    return;
  end
  expect_prot_stat(rail, cause, latched, cause, what);
  rd(REG_LOG_COUNT, count);
  if (count[4:0] != 5'd1) tb_error($sformatf("%s: %0d log entries, expected one", what, count[4:0]));
  rd(REG_LOG_LO, low);
  rd(REG_LOG_HI, high);
  if (int'(low[3:0]) != cause || int'(low[7:4]) != phase || int'(low[8]) != rail)
    tb_error($sformatf(
             "%s: log entry 0x%08x%08x, expected cause %0d phase %0d rail %0d",
             what,
             high,
             low,
             cause,
             phase,
             rail
             ));
  empty_log();
endtask

// EVERY RAIL FAULT ALONE ON EACH RAIL AND PHASE
// Each fault is raised alone on a rail in regulation, timed at the pins,
// read back from PROT_STAT and the log, and cleared, and the rail must come
// back to power good before the next one.
task automatic test_prot_each_fault();
  bit seen;
  int trips = 0;
  bring_up();
  order_enable = '0;
  faults_expected = 1'b1;
  for (int r = 0; r < NUM_RAILS; r++) begin
    if (!rail_used[r]) continue;
    prot_setup[r].hiccup_time = 1;
    prot_setup[r].retries = 0;
    program_prot(r);
    release_loop_checks(r);
    plant.set_load(r, 30.0, 1.0);
  end
  exempt = '1;
  run_us(30.0);

  for (int r = 0; r < NUM_RAILS; r++) begin
    if (!rail_used[r]) continue;

    // averaged OCP on every phase of the rail
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (!active_mask[r][p]) continue;
      wait_pgood(r, 300.0, seen);
      if (!seen) tb_error($sformatf("rail %0d not in power good before the OCP of phase %0d", r, p));
      empty_log();
      ocp_watch_rail  = r;
      ocp_watch_delay = 5;
      ocp_watch_kind  = "over-current";
      ocp_watch_phase = p;
      iadc.offset[p]  = 4096.0;
      expect_trip(r, int'(FAULT_OCP), p, 1'b0, $sformatf("OCP on phase %0d", p));
      iadc.offset[p] = 128.0 + offset_error[p];
      if (ocp_watch_phase >= 0) tb_error($sformatf("no full-scale response of phase %0d", p));
      ocp_watch_phase = -1;
      clear_faults(r);
      trips++;
    end

    // total OCP with the phase level out of reach
    // The rail latches here and returns only after the level is back at its
    // reset value.
    wait_pgood(r, 300.0, seen);
    empty_log();
    prot_setup[r].ocp_level = 4095;
    prot_setup[r].tocp_level = 1200;  // 150 A, above the 30 A load
    prot_setup[r].latch_off = 1'b1;
    program_prot(r);
    begin
      automatic int p = $clog2(active_mask[r] & -active_mask[r]);
      ocp_watch_rail  = r;
      ocp_watch_delay = 7;
      ocp_watch_kind  = "total over-current";
      ocp_watch_phase = p;
      iadc.offset[p]  = 4096.0;
      expect_trip(r, int'(FAULT_TOCP), 0, 1'b1, "total OCP");
      iadc.offset[p]  = 128.0 + offset_error[p];
      ocp_watch_phase = -1;
    end
    prot_setup[r] = default_prot_setup();
    prot_setup[r].hiccup_time = 1;
    prot_setup[r].retries = 0;
    program_prot(r);
    clear_faults(r);
    trips++;

    // UVP from error samples that read the output 15 mV under the level
    wait_pgood(r, 300.0, seen);
    run_us(5.0);
    empty_log();
    protection.uvp_level[r] = prot_setup[r].uvp_level;
    protection.uvp_armed[r] = 1'b1;
    err_adc.offset_mv[r] = real'(int'(dac_code[r]) - prot_setup[r].uvp_level) * 0.5 + 15.0;
    cycles(24);
    err_adc.offset_mv[r] = 0.0;
    expect_trip(r, int'(FAULT_UVP), 0, 1'b0, "UVP");
    protection.uvp_armed[r] = 1'b0;
    clear_faults(r);
    trips++;
  end

  for (int r = 0; r < NUM_RAILS; r++) begin
    if (!rail_used[r]) continue;
    wait_pgood(r, 300.0, seen);
    if (!seen) tb_error($sformatf("rail %0d did not return after the faults", r));
  end
  exempt = '0;
  $display("single faults tripped and timed: %0d", trips);
  run_us(60.0);
  check_regulation(rail_used, 10.0, 6.0, "after the single faults");
endtask

`VGV_TEST(prot_each_fault)
