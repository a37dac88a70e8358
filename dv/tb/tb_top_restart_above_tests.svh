// RESTART ABOVE THE BOOT TARGET AFTER A HICCUP
// Rail 0 alone regulates at 0.95 V, above its boot target of 0.8 V, when one
// full-scale over-voltage sample starts a hiccup of 4 x 256 cycles. The
// restart finds the output still charged, so soft start runs down to the boot
// target from the tracked output, and the rail must meet the sag and band of
// a restart under load with V0 at the boot target.
localparam int RESTART_ABOVE_TARGET = 1900;  // 0.95 V
localparam int RESTART_ABOVE_RETRIES = 15;
localparam real RESTART_ABOVE_SAMPLE_MV = -400.0;  // saturates the converter at -256 mV
localparam real RESTART_ABOVE_SETTLE_US = 60.0;  // after the move to 0.95 V
localparam int RESTART_ABOVE_FLAGS = 1 << (int'(FAULT_OVP) - 1);

// Off time of the protection note (Retry into a fault): shutdown falls at
// d+T+1 and the rail runs in soft start from d+T+3.
localparam int RESTART_ABOVE_RUN_AFTER = 256 * RESTART_HICCUP + 3;

// WATCH OF THE RESTART
// Cycles are those of the bench (ended_cycle), sampled at the edge that ends
// them. The window of the sag closes 40 us after the regulate entry.
bit restart_above_watch = 1'b0;
longint restart_above_sample = -1;  // port cycle n of the over-voltage sample
longint restart_above_rises = 0;  // run rising
longint restart_above_falls = 0;  // run falling
longint restart_above_fall = -1;
longint restart_above_pgood_fall = -1;
longint restart_above_run = -1;  // first cycle of run after the off time
longint restart_above_entry = -1;  // first cycle of soft start
longint restart_above_regulate = -1;
longint restart_above_pgood = -1;
longint restart_above_driven = 0;  // cycles with a phase not TRI in the off time
longint restart_above_off_target = 0;  // DAC code off the boot target in the band window
bit restart_above_closed = 1'b0;
ref_t restart_above_entry_vref;
ref_t restart_above_regulate_vref;
real restart_above_run_volts;
real restart_above_entry_volts;
real restart_above_pgood_volts;
real restart_above_lowest = 1.0e9;
real restart_above_band = 0.0;
bit restart_above_run_before = 1'b0;
bit restart_above_pgood_before = 1'b0;
rail_state_e restart_above_state_before = RAIL_OFF;

always @(posedge clk) begin
  if (rst_n && restart_above_watch) begin
    automatic longint now = ended_cycle();
    automatic bit running = dut.rail_if.run[0];
    automatic rail_state_e state = dut.rail_if.state[0];

    // run and power good
    if (running && !restart_above_run_before) begin
      restart_above_rises++;
      if (restart_above_run < 0) begin
        restart_above_run = now;
        restart_above_run_volts = vout[0];
      end
    end
    if (!running && restart_above_run_before) begin
      restart_above_falls++;
      if (restart_above_fall < 0) restart_above_fall = now;
    end
    if (!pgood[0] && restart_above_pgood_before && restart_above_pgood_fall < 0)
      restart_above_pgood_fall = now;
    if (pgood[0] && !restart_above_pgood_before && restart_above_run >= 0 &&
        restart_above_pgood < 0) begin
      restart_above_pgood = now;
      restart_above_pgood_volts = vout[0];
    end

    // phases in the off time
    if (restart_above_fall >= 0 && restart_above_run < 0)
      for (int p = 0; p < NUM_PHASES; p++)
      if (setup[0].phases[p] && pwm_cmd[p] != PWM_TRI) begin
        restart_above_driven++;
        break;
      end

    // soft start and regulate entries
    if (state == RAIL_SOFTSTART && restart_above_state_before != RAIL_SOFTSTART &&
        restart_above_fall >= 0 && restart_above_entry < 0) begin
      restart_above_entry = now;
      restart_above_entry_vref = vref_probe[0];
      restart_above_entry_volts = vout[0];
    end
    if (state == RAIL_REGULATE && restart_above_state_before == RAIL_SOFTSTART &&
        restart_above_entry >= 0 && restart_above_regulate < 0) begin
      restart_above_regulate = now;
      restart_above_regulate_vref = vref_probe[0];
    end

    // sag from the first cycle of run, band from 20 to 30 us after regulate
    if (!restart_above_closed) begin
      if (restart_above_run >= 0 && vout[0] < restart_above_lowest)
        restart_above_lowest = vout[0];
      if (restart_above_regulate >= 0) begin
        automatic real after_us = real'(now - restart_above_regulate) / CYCLES_PER_US;
        if (after_us >= RESTART_BAND_FROM_US && after_us <= RESTART_BAND_TO_US) begin
          automatic real off_mv = (vout[0] - real'(dac_code[0]) * 0.5e-3) * 1000.0;
          if (off_mv < 0.0) off_mv = -off_mv;
          if (off_mv > restart_above_band) restart_above_band = off_mv;
          if (int'(dac_code[0]) != setup[0].boot_target) restart_above_off_target++;
        end
        if (after_us >= RESTART_HOLD_US) restart_above_closed = 1'b1;
      end
    end
  end
  restart_above_run_before = dut.rail_if.run[0];
  restart_above_pgood_before = pgood[0];
  restart_above_state_before = dut.rail_if.state[0];
end

// Updates of a soft start over the last 128 mV before the boot target, with
// the shaped step, plus the two updates of the sample delay (Sense, reference
// and phase table, Reference and updates)
function automatic int restart_above_note_updates(dac_t target, ref_cfg_t cfg);
  vgv_model_pkg::ramp_in_t in;
  ref_t vref = {target + dac_t'(256), REF_FRAC_W'(0)};
  ref_t goal = {target, REF_FRAC_W'(0)};
  in.state = RAIL_SOFTSTART;
  in.target = target;
  in.fast = 1'b0;
  in.measured = '0;
  in.err = '0;
  in.stale = 1'b0;
  for (int updates = 1; updates < 1_000_000; updates++) begin
    vref = vgv_model_pkg::ramp_update(vref, in, cfg);
    if (vref == goal) return updates + ABOVE_SAMPLE_UPDATES;
  end
  return 1_000_000;
endfunction

// PROT_STAT against one OVP shutdown
task automatic restart_above_stat(int retries, string what);
  logic [31:0] stat;
  read_prot_stat(0, stat);
  $display("%s: PROT_STAT 0x%08x", what, stat);
  if (int'(stat[3:0]) != int'(FAULT_OVP) || stat[4] || int'(stat[11:8]) != retries ||
      int'(stat[24:16]) != RESTART_ABOVE_FLAGS)
    tb_error($sformatf("%s: PROT_STAT 0x%08x, expected cause OVP, not latched, %0d retries, flags 0x%03x",
                       what, stat, retries, RESTART_ABOVE_FLAGS));
endtask

task automatic restart_above_case(real amps);
  string what = (amps > 0.0) ? $sformatf("restart above boot at %.0f A", amps) :
      "restart above boot";
  real sag_mv = near_target_bound(amps);
  real v0;
  longint port_cycle;
  longint decision;
  longint limit;
  longint derived_bound;
  longint note_bound;
  longint pgood_bound;
  ref_cfg_t cfg;
  logic [31:0] status;
  logic [31:0] stat;
  logic [31:0] count;
  logic [31:0] low;
  logic [31:0] high;

  rail_used = 2'b01;
  prot_setup[0].latch_off = 1'b0;
  prot_setup[0].ovp_low = 1'b0;
  prot_setup[0].retries = RESTART_ABOVE_RETRIES;
  prot_setup[0].hiccup_time = RESTART_HICCUP;
  bring_up();
  order_enable   = rail_used;
  strict_changes = 1'b1;

  // regulation at 0.95 V with the load
  plant.set_load(0, amps, 2.0);
  run_us(5.0);
  wr(rail_reg(0, R_TARGET), 32'(RESTART_ABOVE_TARGET));
  limit = ended_cycle() + longint'(100.0 * CYCLES_PER_US);
  do begin
    run_us(2.0);
    rd(rail_reg(0, R_STATUS), status);
  end while (status[STATUS_RAMP_BUSY] && ended_cycle() < limit);
  if (status[STATUS_RAMP_BUSY]) tb_error({what, ": the move to 0.95 V did not end"});
  run_us(RESTART_ABOVE_SETTLE_US);
  if (int'(dac_code[0]) != RESTART_ABOVE_TARGET)
    tb_error($sformatf("%s: DAC code %0d before the hiccup, target %0d", what, dac_code[0],
                       RESTART_ABOVE_TARGET));
  check_regulation(2'b01, 10.0, RESTART_BAND_MV, {what, ", before the hiccup"});
  read_prot_stat(0, stat);
  if (stat != '0) tb_error($sformatf("%s: PROT_STAT 0x%08x before the hiccup", what, stat));
  if (!pgood[0]) tb_error({what, ": no power good before the hiccup"});

  // one full-scale sample
  release_loop_checks(0);
  slew_from_state[0] = 1'b1;
  faults_expected = 1'b1;
  exempt |= setup[0].phases;
  restart_above_watch = 1'b1;
  inject_sample(0, RESTART_ABOVE_SAMPLE_MV, port_cycle);
  if (int'(err_data[0]) != -256)
    tb_error($sformatf("%s: injected sample %0d mV, expected -256", what, int'(err_data[0])));
  restart_above_sample = port_cycle;
  decision = port_cycle + 2;

  // run falls at d+1 and the phases stay TRI until the restart
  limit = ended_cycle() + 64;
  while (restart_above_fall < 0 && ended_cycle() < limit) @(posedge clk);
  if (restart_above_fall != decision + 1)
    tb_error($sformatf("%s: run fell in cycle %0d, the sample at %0d gives %0d", what,
                       restart_above_fall, port_cycle, decision + 1));
  if (restart_above_pgood_fall != port_cycle + 3)
    tb_error($sformatf("%s: pgood fell in cycle %0d, expected %0d", what, restart_above_pgood_fall,
                       port_cycle + 3));
  cycles(8);
  if (!alert_oe) tb_error({what, ": alert_oe low in the off time"});
  exempt &= ~setup[0].phases;
  edges.start(0, edge_config(0));

  // restart
  limit = decision + RESTART_ABOVE_RUN_AFTER + 64;
  while (restart_above_run < 0 && ended_cycle() < limit) @(posedge clk);
  if (restart_above_run < 0) begin
    tb_error({what, ": the rail did not restart after the off time"});
    return;
  end
  rail_timed[0] = 1'b1;
  if (restart_above_run != decision + RESTART_ABOVE_RUN_AFTER)
    tb_error($sformatf("%s: run rose in cycle %0d, the decision at %0d gives %0d", what,
                       restart_above_run, decision, decision + RESTART_ABOVE_RUN_AFTER));
  if (restart_above_entry != restart_above_run)
    tb_error($sformatf("%s: soft start from cycle %0d, run from %0d", what, restart_above_entry,
                       restart_above_run));
  if (restart_above_driven != 0)
    tb_error($sformatf("%s: a phase of rail 0 left TRI in %0d cycles of the off time", what,
                       restart_above_driven));
  v0 = real'(setup[0].boot_target) * 0.5e-3;
  if (restart_above_run_volts < v0) v0 = restart_above_run_volts;
  restart_above_stat(1, {what, ", in soft start"});
  if (!alert_oe) tb_error({what, ": alert_oe low in soft start"});

  // end of soft start against both bounds
  cfg = dut.cfg_if.refc[0];
  derived_bound = longint'(SAMPLE_DIV) *
      longint'(above_end_updates(restart_above_entry_vref, dac_t'(setup[0].boot_target),
                                 restart_above_entry_volts, amps, cfg));
  note_bound = longint'(SAMPLE_DIV) *
      longint'(restart_above_note_updates(dac_t'(setup[0].boot_target), cfg));
  $display("%s: output %.4f V at run, soft start from reference %0d, end due within %0d cycles (%0d by the note)",
           what, restart_above_run_volts, restart_above_entry_vref >> REF_FRAC_W, derived_bound,
           note_bound);
  limit = restart_above_entry + 2 * note_bound + 64;
  while (restart_above_regulate < 0 && ended_cycle() < limit) @(posedge clk);
  if (restart_above_regulate < 0) begin
    tb_error($sformatf("%s: no regulate entry within %0d cycles of soft start", what,
                       limit - restart_above_entry));
    return;
  end
  edges.started(0);
  $display("%s: regulate %0d cycles after the entry, reference %0d, vout %.4f V", what,
           restart_above_regulate - restart_above_entry,
           restart_above_regulate_vref >> REF_FRAC_W, vout[0]);
  if (restart_above_regulate - restart_above_entry > derived_bound)
    tb_error($sformatf("%s: soft start took %0d cycles, derived bound %0d", what,
                       restart_above_regulate - restart_above_entry, derived_bound));
  if (restart_above_regulate - restart_above_entry > note_bound)
    tb_error($sformatf("%s: soft start took %0d cycles, bound of the note %0d", what,
                       restart_above_regulate - restart_above_entry, note_bound));

  // power good
  pgood_bound = above_pgood_bound(restart_above_regulate_vref, dac_t'(setup[0].boot_target), cfg);
  limit = restart_above_regulate + 2 * pgood_bound;
  while (restart_above_pgood < 0 && ended_cycle() < limit) @(posedge clk);
  if (restart_above_pgood < 0) begin
    tb_error($sformatf("%s: no power good within %0d cycles of regulate (bound %0d), vout %.4f V",
                       what, limit - restart_above_regulate, pgood_bound, vout[0]));
    return;
  end
  if (restart_above_pgood - restart_above_regulate > pgood_bound)
    tb_error($sformatf("%s: power good %0d cycles after regulate, bound %0d", what,
                       restart_above_pgood - restart_above_regulate, pgood_bound));
  if (restart_above_pgood_volts * 1000.0 > real'(dac_code[0]) * 0.5 + real'(pgood_band[0]) ||
      restart_above_pgood_volts * 1000.0 < real'(dac_code[0]) * 0.5 - real'(pgood_band[0]))
    tb_error($sformatf("%s: output %.4f V at power good, outside %0d mV of DAC code %0d", what,
                       restart_above_pgood_volts, pgood_band[0], dac_code[0]));
  restart_above_stat(0, {what, ", after power good"});
  order_enable[0] = 1'b1;
  strict_changes = 1'b1;

  // sag and band until 40 us after regulate
  while (!restart_above_closed) @(posedge clk);
  $display("%s: V0 %.4f V, lowest %.4f V, sag %.1f mV (bound %.0f), band %.2f mV from %.0f to %.0f us after regulate",
           what, v0, restart_above_lowest, (v0 - restart_above_lowest) * 1000.0, sag_mv,
           restart_above_band, RESTART_BAND_FROM_US, RESTART_BAND_TO_US);
  if (restart_above_lowest < v0 - sag_mv * 1.0e-3)
    tb_error($sformatf("%s: output fell to %.4f V, more than %.0f mV below V0 %.4f V", what,
                       restart_above_lowest, sag_mv, v0));
  if (restart_above_band > RESTART_BAND_MV)
    tb_error($sformatf("%s: output %.2f mV from the DAC code between %.0f and %.0f us after regulate",
                       what, restart_above_band, RESTART_BAND_FROM_US, RESTART_BAND_TO_US));
  if (restart_above_off_target != 0)
    tb_error($sformatf("%s: DAC code off the boot target in %0d cycles from %.0f to %.0f us after regulate",
                       what, restart_above_off_target, RESTART_BAND_FROM_US, RESTART_BAND_TO_US));

  // one log entry stamped with the decision cycle
  rd(REG_LOG_COUNT, count);
  rd(REG_LOG_LO, low);
  rd(REG_LOG_HI, high);
  if (int'(count[4:0]) == 1 &&
      ({high, low[31:16]} != 48'(decision - reset_end_cycle) || low[15:4] != '0))
    tb_error($sformatf("%s: log entry 0x%08x%08x, expected OVP of rail 0 at time %0d", what, high,
                       low, decision - reset_end_cycle));
  expect_log('{int'(FAULT_OVP)}, '{0}, what);
  clear_faults(0);
  cycles(4);
  if (alert_oe) tb_error({what, ": alert_oe still asserted after the fault clear"});
  read_prot_stat(0, stat);
  if (stat != '0) tb_error($sformatf("%s: PROT_STAT 0x%08x after the fault clear", what, stat));

  // settled at the boot target, with no further shutdown
  run_us(20.0);
  check_regulation(2'b01, 10.0, RESTART_BAND_MV, {what, ", after the restart"});
  if (restart_above_rises != 1 || restart_above_falls != 1)
    tb_error($sformatf("%s: run fell %0d and rose %0d times, one hiccup expected", what,
                       restart_above_falls, restart_above_rises));

  $display("MEASURE %s: V0 %.4f V, lowest %.4f V (bound %.4f), band %.2f mV (bound %.0f), soft start %.2f us (bound %.2f), power good %.2f us after regulate (bound %.2f), %.2f us after run",
           what, v0, restart_above_lowest, v0 - sag_mv * 1.0e-3, restart_above_band,
           RESTART_BAND_MV, real'(restart_above_regulate - restart_above_entry) / CYCLES_PER_US,
           real'((derived_bound < note_bound) ? derived_bound : note_bound) / CYCLES_PER_US,
           real'(restart_above_pgood - restart_above_regulate) / CYCLES_PER_US,
           real'(pgood_bound) / CYCLES_PER_US,
           real'(restart_above_pgood - restart_above_run) / CYCLES_PER_US);
endtask

task automatic test_restart_above();
  restart_above_case(0.0);
endtask

task automatic test_restart_above_loaded();
  restart_above_case(60.0);
endtask

`VGV_TEST(restart_above)
`VGV_TEST(restart_above_loaded)
