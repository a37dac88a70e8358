// RESTART NEAR LIGHT LOAD AND KEEP PRELOADS IN TRANSIENT EVENTS
// Bounds that the notes do not give are derived in the test plan (Tests).
localparam real LIGHT_LOW_AMPS = 2.0;
localparam real LIGHT_RESTART_AMPS = 6.0;
localparam int LIGHT_ENTRY_LEVEL = 24;  // 3 A
localparam int LIGHT_EXIT_LEVEL = 120;  // 15 A
localparam int LIGHT_SS_SLEW = 50;
localparam int LIGHT_FAULT_AT = 4;  // cycles after a wrap
localparam int LIGHT_CLEAR_AT = 40;
localparam real LIGHT_PGOOD_US = 20.0;
localparam real LIGHT_FINAL_SETTLE_US = 26.0;  // from the apply of the one-phase table
localparam int KEEP_N_MIN = 3;
localparam real KEEP_BASE_AMPS = 20.0;
localparam real KEEP_STEP_AMPS = 270.0;
localparam int KEEP_STEP_LEAD = 40;  // step placed this many cycles before a wrap
localparam real KEEP_WINDOW_US = 60.0;
localparam real KEEP_SETTLE_US = 19.0;  // 1.5 time constants of the integral corner

// TABLE APPLIES OF RAIL 0
// Every apply is recorded, and one that changes the count or the light flag of
// a regulating rail is a preload request in the next cycle. It is DUTY at a
// light-load entry acked with active low whose requested light flag is still
// set in the request cycle, and KEEP otherwise. With keep_follow set the edge
// checker takes a DUTY at the next frame, frozen or not, and a KEEP at the next
// frame unless the request cycle falls in a transient event or has the
// event-request flag of the edge checker's model set, where the compensator
// ignores the KEEP.
longint table_ack_cycle = -1;
int table_count = 0;
bit table_light = 1'b0;
bit keep_follow = 1'b0;
longint keep_requests = 0;
longint keep_in_event_cycle = -1;  // last request that met an event

task automatic follow_keep(longint ack, bit light, bit applied_light, bit active);
  bit first;
  bit second;
  bit duty;
  @(posedge clk);
  first = atr_in_event[0];
  duty  = vgv_model_pkg::phm_preload_duty(light, applied_light, active, dut.u_phm.light_req[0]);
  @(posedge clk);
  second = atr_in_event[0];
  @(negedge clk);
  if (!duty && edges.keep_ignored_before(0)) return;
  if (!duty) begin
    if (first != second) begin
      tb_error($sformatf("KEEP request of cycle %0d is at the edge of a transient event", ack + 1));
      return;
    end
    if (first) begin
      keep_in_event_cycle = ack + 1;
      return;
    end
  end
  if (duty)
    edges.expect_preload(0, 1'b1, vgv_model_pkg::phm_entry_duty(
                         setup[0].min_on, setup[0].dead_rise, setup[0].period));
  else edges.expect_preload(0);
  repeat (16) @(posedge clk);
  edges.preload_done(0);
endtask

initial
  forever begin
    @(posedge clk);
    if (!rst_n) begin
      table_ack_cycle = -1;
      table_count = 0;
      table_light = 1'b0;
      continue;
    end
    if (dut.table_if.ack[0] && dut.table_if.req[0]) begin
      automatic int count = int'(dut.table_if.count[0]);
      automatic bit light = dut.table_if.light[0];
      automatic bit active = dut.atr_if.active[0];
      automatic bit applied_light = table_light;
      automatic bit keep = (count != table_count || light != table_light) && count != 0 &&
          table_count != 0 && dut.rail_if.ss_done[0];
      table_ack_cycle = ended_cycle();
      table_count = count;
      table_light = light;
      if (keep) keep_requests++;
      if (keep && keep_follow)
        fork
          follow_keep(table_ack_cycle, light, applied_light, active);
        join_none
    end
  end

// The period counter runs from reset and applies happen in wrap cycles, so
// with the period unchanged the wraps lie on the grid of the last apply.
function automatic longint next_wrap(longint from);
  longint period = longint'(setup[0].period);
  longint ahead = from - table_ack_cycle;
  if (table_ack_cycle < 0) return -1;
  return table_ack_cycle + ((ahead + period - 1) / period) * period;
endfunction

task automatic read_light_stat(output bit light, output int count);
  phm_status_t status;
  read_phm(0, status);
  light = status.light;
  count = status.count;
endtask

task automatic wait_light_stat(bit light, real timeout_us, string what);
  bit seen;
  int count;
  longint limit = ended_cycle() + longint'(timeout_us * CYCLES_PER_US);
  do begin
    cycles(200);
    read_light_stat(seen, count);
  end while (seen != light && ended_cycle() < limit);
  $display("%s: PHM_STAT light %0d, count %0d", what, seen, count);
  if (seen != light) tb_error($sformatf("%s: light flag %0d after %.0f us", what, seen, timeout_us));
endtask

task automatic wait_count_stat(int count, real timeout_us, string what);
  bit light;
  int seen;
  longint limit = ended_cycle() + longint'(timeout_us * CYCLES_PER_US);
  do begin
    cycles(320);
    read_light_stat(light, seen);
  end while (seen != count && ended_cycle() < limit);
  $display("%s: PHM_STAT count %0d", what, seen);
  if (seen != count) tb_error($sformatf("%s: count %0d, expected %0d", what, seen, count));
endtask

// PHM_STAT read over APB from the start of the restart, each read with the
// cycle in which it began
longint light_poll_start[$];
bit light_poll_value[$];
bit light_poll_stop = 1'b0;
bit light_poll_busy = 1'b0;

task automatic poll_light();
  light_poll_busy = 1'b1;
  light_poll_start.delete();
  light_poll_value.delete();
  while (!light_poll_stop) begin
    automatic longint start = ended_cycle();
    automatic bit light;
    automatic int count;
    read_light_stat(light, count);
    light_poll_start.push_back(start);
    light_poll_value.push_back(light);
  end
  light_poll_busy = 1'b0;
endtask

// Diode-emulation ends at the pins: a phase of the rail that goes from LOW to
// TRI and stays there longer than a dead time
int light_rests = 0;
bit light_rest_watch = 1'b0;
int light_tri_run[NUM_PHASES];
pwm_cmd_e light_last_cmd[NUM_PHASES];

always @(posedge clk)
  for (int p = 0; p < NUM_PHASES; p++) begin
    if (pwm_cmd[p] == PWM_TRI && light_last_cmd[p] == PWM_LOW) light_tri_run[p] = 0;
    else if (pwm_cmd[p] != PWM_TRI) light_tri_run[p] = -1;
    if (light_tri_run[p] >= 0) begin
      light_tri_run[p]++;
      if (light_tri_run[p] == 8 && light_rest_watch && setup[0].phases[p]) light_rests++;
    end
    light_last_cmd[p] = pwm_cmd[p];
  end

// RESTART CLOSE TO LIGHT LOAD
// A full-scale over-voltage sample latches rail 0 just after a wrap, and a
// fault clear restarts it 40 cycles after that wrap. Leaving regulate ends
// light load at once, and the new table applies at the next wrap, so a
// restart with the light table applied must end soft start inside that
// period.
task automatic light_restart_case(string what, bit near);
  ref_t goal = ref_t'(setup[0].boot_target) << REF_FRAC_W;
  bit ramping;
  longint reached = -1;
  longint wrap;
  longint fault_cycle;
  longint run_cycle;
  longint entry = -1;
  longint apply = -1;
  longint hold_rise = -1;
  longint start_pulse = -1;
  longint pgood_rise = -1;
  longint late;
  longint limit;
  int start_pulses = 0;
  int rests_inside = 0;
  int poll_index = -1;
  bit light_entry_table;
  bit pgood_lost = 1'b0;
  bit regulating = 1'b0;
  real v0;
  real lowest;
  real highest = -1.0e9;
  real band_worst = 0.0;
  real bound_mv = near_target_bound(LIGHT_RESTART_AMPS);

  // fault just after a wrap
  wrap = next_wrap(ended_cycle() + 64);
  while (ended_cycle() < wrap + LIGHT_FAULT_AT - 1) @(posedge clk);
  release_loop_checks(0);
  faults_expected = 1'b1;
  exempt |= setup[0].phases;
  err_adc.offset_mv[0] = -400.0;
  limit = ended_cycle() + 200;
  while (dut.rail_if.run[0] && ended_cycle() < limit) @(posedge clk);
  err_adc.offset_mv[0] = 0.0;
  if (dut.rail_if.run[0]) begin
    tb_error({what, ": the over-voltage sample did not stop the rail"});
    return;
  end
  fault_cycle = ended_cycle();
  cycles(8);
  for (int p = 0; p < NUM_PHASES; p++)
    if (setup[0].phases[p] && pwm_cmd[p] != PWM_TRI)
      tb_error($sformatf("%s: phase %0d %s while latched", what, p, pwm_cmd[p].name()));
  exempt &= ~setup[0].phases;
  edges.start(0, edge_config(0));

  // clear and restart
  while (ended_cycle() < wrap + LIGHT_CLEAR_AT) @(posedge clk);
  clear_faults(0);
  limit = ended_cycle() + 2000;
  while (!dut.rail_if.run[0] && ended_cycle() < limit) @(posedge clk);
  if (!dut.rail_if.run[0]) begin
    tb_error({what, ": the rail did not restart after the fault clear"});
    return;
  end
  run_cycle = ended_cycle();
  ramping = vref_probe[0] != goal;
  v0 = vout[0];
  if (v0 > real'(setup[0].boot_target) * 0.5e-3) v0 = real'(setup[0].boot_target) * 0.5e-3;
  lowest = vout[0];
  slew_code[0] = setup[0].ss_slew;
  rail_timed[0] = 1'b1;
  light_poll_stop = 1'b0;
  fork
    poll_light();
  join_none

  // regulate entry, table apply, hold and start request, and the output
  limit = run_cycle + longint'(300.0 * CYCLES_PER_US);
  forever begin
    @(posedge clk);
    if (vout[0] < lowest) lowest = vout[0];
    if (dut.rail_if.start[0] && ended_cycle() > run_cycle) begin
      start_pulses++;
      if (entry >= 0 && start_pulse < 0) start_pulse = ended_cycle();
    end
    if (ramping && reached < 0 && vref_probe[0] == goal) reached = ended_cycle();
    if (!regulating && dut.rail_if.state[0] == RAIL_REGULATE) begin
      regulating = 1'b1;
      entry = ended_cycle();
      light_entry_table = table_light;
      slew_code[0] = setup[0].slew;
      light_rests = 0;
      light_rest_watch = 1'b1;
    end
    if (table_ack_cycle > run_cycle && apply < 0) begin
      apply = table_ack_cycle;
      if (regulating) rests_inside = light_rests;
    end
    if (regulating && hold_rise < 0 && dut.rail_if.hold[0]) hold_rise = ended_cycle();
    if (regulating && pgood[0] && pgood_rise < 0) pgood_rise = ended_cycle();
    if (pgood_rise >= 0 && !pgood[0]) pgood_lost = 1'b1;
    if (regulating) begin
      automatic real after_us = real'(ended_cycle() - entry) / CYCLES_PER_US;
      automatic real off_mv = (vout[0] - real'(dac_code[0]) * 0.5e-3) * 1000.0;
      if (off_mv > highest) highest = off_mv;
      if (off_mv < 0.0) off_mv = -off_mv;
      if (after_us >= RESTART_BAND_FROM_US && after_us <= RESTART_BAND_TO_US &&
          off_mv > band_worst)
        band_worst = off_mv;
      if (apply >= 0 && ended_cycle() > apply + 64) light_poll_stop = 1'b1;
      if (after_us >= RESTART_HOLD_US) break;
    end
    if (ended_cycle() > limit) begin
      tb_error($sformatf("%s: not in regulate 300 us after the restart", what));
      light_poll_stop = 1'b1;
      wait (!light_poll_busy);
      return;
    end
  end
  light_poll_stop  = 1'b1;
  light_rest_watch = 1'b0;
  wait (!light_poll_busy);

  // The first PHM_STAT read that began in regulate shows the applied flag of
  // soft start's end, since no table with light load can follow the restart.
  foreach (light_poll_start[k])
    if (light_poll_start[k] >= entry) begin
      poll_index = k;
      break;
    end
  $display("%s: fault %0d cycles after the wrap, run %0d, regulate entry %0d (%.2f periods after the wrap), table apply %0d, soft start %.2f us",
           what, fault_cycle - wrap, run_cycle - wrap, entry - wrap,
           real'(entry - wrap) / real'(setup[0].period), apply - wrap,
           real'(entry - run_cycle) / CYCLES_PER_US);
  $display("%s: light flag of the applied table at regulate entry %0d, PHM_STAT read %0d cycles after the entry shows %0d, %0d diode-emulation rests at the pins between the entry and the apply",
           what, light_entry_table, (poll_index < 0) ? -1 : light_poll_start[poll_index] - entry,
           (poll_index < 0) ? -1 : light_poll_value[poll_index], rests_inside);
  // Soft start ends at the update that lands the reference on the target, so
  // the probe and the state agree unless the reference started there.
  if (ramping && reached != entry)
    tb_error($sformatf("%s: the reference reached the boot target at entry + %0d", what,
                       (reached < 0) ? -1 : reached - entry));
  if (poll_index < 0) tb_error({what, ": no PHM_STAT read began in regulate"});
  else if (light_poll_value[poll_index] != near || light_entry_table != near)
    tb_error($sformatf("%s: soft start ended with light flag %0d (PHM_STAT %0d), the case needs %0d",
                       what, light_entry_table, light_poll_value[poll_index], near));
  if (near && (apply < entry || apply - wrap != longint'(setup[0].period)))
    tb_error($sformatf("%s: the table without light load applied %0d cycles after the wrap, expected at the next wrap after the entry",
                       what, apply - wrap));

  // Start request and hold: decided in the last cycle of soft start, or in the
  // first cycle in regulate with the applied flag clear, which follows the
  // apply by one cycle.
  late = near ? apply + 1 : entry - 1;
  $display("%s: decision cycle %0d after the entry, start request %0d, hold from %0d, %0d start requests since run",
           what, late - entry, (start_pulse < 0) ? -1 : start_pulse - entry,
           (hold_rise < 0) ? -1 : hold_rise - entry, start_pulses);
  if (start_pulse != late + 1 + longint'(vgv_model_pkg::START_DELAY))
    tb_error($sformatf("%s: regulate start request at entry + %0d, expected entry + %0d", what,
                       (start_pulse < 0) ? -1 : start_pulse - entry,
                       late + 1 + longint'(vgv_model_pkg::START_DELAY) - entry));
  if (hold_rise != late + 1)
    tb_error($sformatf("%s: integrator hold from entry + %0d, expected entry + %0d", what,
                       (hold_rise < 0) ? -1 : hold_rise - entry, late + 1 - entry));

  // output bounds of the reference note
  $display("%s: V0 %.4f V, lowest %.4f V, sag %.1f mV (bound %.0f), highest %.1f mV above the DAC code, band %.2f mV (bound %.0f), pgood %.2f us after the entry",
           what, v0, lowest, (v0 - lowest) * 1000.0, bound_mv, highest, band_worst,
           RESTART_BAND_MV, (pgood_rise < 0) ? -1.0 : real'(pgood_rise - entry) / CYCLES_PER_US);
  $display("MEASURE light restart %s: sag %.1f mV (bound %.0f), band %.2f mV (bound %.0f), hold from entry + %0d",
           near ? string'("near") : string'("far"), (v0 - lowest) * 1000.0, bound_mv, band_worst,
           RESTART_BAND_MV, (hold_rise < 0) ? -1 : hold_rise - entry);
  if (lowest < v0 - bound_mv * 1.0e-3)
    tb_error($sformatf("%s: output fell to %.4f V, more than %.0f mV below V0 %.4f V", what, lowest,
                       bound_mv, v0));
  if (band_worst > RESTART_BAND_MV)
    tb_error($sformatf("%s: output %.2f mV from the DAC code between %.0f and %.0f us after regulate",
                       what, band_worst, RESTART_BAND_FROM_US, RESTART_BAND_TO_US));
  if (pgood_rise < 0 || real'(pgood_rise - entry) / CYCLES_PER_US > LIGHT_PGOOD_US)
    tb_error($sformatf("%s: pgood not up within %.0f us of regulate entry", what, LIGHT_PGOOD_US));
  if (pgood_lost) tb_error({what, ": pgood fell again after it rose"});

  edges.started(0);
  order_enable[0] = 1'b1;
endtask

task automatic test_light_restart();
  longint final_apply;
  bit final_light;
  int final_count;
  rail_used = 2'b01;
  setup[0].ss_slew = LIGHT_SS_SLEW;
  prot_setup[0].latch_off = 1'b1;
  coefficients = range_coefficients(0, 8);
  bring_up();
  order_enable[0] = 1'b1;
  active_mask[0] = setup[0].phases;
  pins.learn[0] = 1'b1;
  pins.allow_skips[0] = 1'b1;
  keep_follow = 1'b1;
  program_phm(0, 1'b1, setup[0].n_max, 1, 4, ADD_LEVEL, DROP_LEVEL);
  program_light(0, 1'b1, matched_de_ratio(0), LIGHT_ENTRY_LEVEL, LIGHT_EXIT_LEVEL);
  commit(0);

  // control: the same restart after forced CCM at the same load
  plant.set_load(0, LIGHT_RESTART_AMPS, 2.0);
  wait_count_stat(1, 200.0, "at 6 A");
  run_us(20.0);
  wait_light_stat(1'b0, 1.0, "at 6 A before light load");
  light_restart_case("restart far from light load", 1'b0);

  // light load at 2 A, then 6 A inside the hysteresis, then the restart
  plant.set_load(0, LIGHT_LOW_AMPS, 2.0);
  wait_light_stat(1'b1, 200.0, "at 2 A");
  run_us(40.0);
  light_rests = 0;
  light_rest_watch = 1'b1;
  run_us(10.0);
  light_rest_watch = 1'b0;
  $display("light load at 2 A: %0d diode-emulation rests at the pins in 10 us, vout %.4f V",
           light_rests, vout[0]);
  if (light_rests == 0) tb_error("no diode-emulation rest at the pins in light load");
  plant.set_load(0, LIGHT_RESTART_AMPS, 2.0);
  run_us(40.0);
  $display("at 6 A in light load: vout %.4f V, DAC %.4f V", vout[0], real'(dac_code[0]) * 0.5e-3);
  wait_light_stat(1'b1, 1.0, "at 6 A in light load");
  light_restart_case("restart within a period of leaving light load", 1'b1);

  // final window on one phase in forced CCM
  // Each drop is a KEEP, which moves the PD answer to the output ripple into
  // the integrator, and only the slow integral mode removes it. The window
  // therefore waits the settle time of the test plan after the last apply.
  wait_count_stat(1, 200.0, "after the restarts");
  final_apply = table_ack_cycle;
  while (ended_cycle() < final_apply + longint'(LIGHT_FINAL_SETTLE_US * CYCLES_PER_US))
    @(posedge clk);
  read_light_stat(final_light, final_count);
  $display("after the restarts: one-phase table applied %.2f us ago, PHM_STAT light %0d, count %0d",
           real'(ended_cycle() - final_apply) / CYCLES_PER_US, final_light, final_count);
  if (final_light || final_count != 1)
    tb_error($sformatf("after the restarts: light flag %0d and count %0d before the final window",
                       final_light, final_count));
  check_regulation(2'b01, 10.0, RESTART_BAND_MV, "after the restarts");
  if (table_ack_cycle != final_apply) tb_error("a table applied after the one-phase table");
  $display("KEEP requests of table applies: %0d", keep_requests);
endtask

// KEEP PRELOAD INSIDE A TRANSIENT EVENT
// Rail 0 runs three phases at 20 A in automatic mode. A step to 270 A placed
// just before a wrap fires the engine, the phase manager asks for every
// member, and the table applies at that wrap inside the event. The KEEP
// request of that apply must be dropped, so the edge checker follows the
// handback with no preload. The control repeats the event at full count.
task automatic keep_event_case(string what, bit count_change);
  longint wrap;
  longint entry;
  longint exit_cycle;
  longint watch_from;
  longint apply_before = table_ack_cycle;
  longint insertions = atr_mon.insertions[0];
  longint unloads = atr_mon.unloads[0];
  longint keeps_before = keep_requests;
  longint limit;
  longint settle_limit = 4 * longint'(atr_settings[0].max_time);
  int max_on = (setup[0].period * setup[0].max_duty) >> 3;
  int largest_edge = 0;
  int saturated = 0;
  int count_after;
  bit light;
  real settle_us;
  real worst_mv;
  real bound_us;

  wrap = next_wrap(ended_cycle() + 2 * longint'(setup[0].period));
  while (ended_cycle() < wrap - KEEP_STEP_LEAD) @(posedge clk);
  keep_in_event_cycle = -1;
  plant.set_load(0, KEEP_STEP_AMPS);

  // the event and its exit
  limit = ended_cycle() + 4000;
  while (atr_mon.insertions[0] == insertions && ended_cycle() < limit) @(posedge clk);
  entry = atr_mon.last_entry[0];
  while (atr_mon.last_exit[0] <= entry && ended_cycle() < limit) @(posedge clk);
  exit_cycle = atr_mon.last_exit[0];
  if (atr_mon.insertions[0] == insertions || exit_cycle <= entry) begin
    tb_error({what, ": no insertion, or it did not end"});
    return;
  end
  cycles(64);
  read_light_stat(light, count_after);
  $display("%s: event from port cycle wrap %0d to exit wrap + %0d, table apply at wrap %0d, KEEP requests %0d, one inside the event at wrap + %0d, PHM_STAT count %0d",
           what, entry - wrap, exit_cycle - wrap, table_ack_cycle - wrap,
           keep_requests - keeps_before, (keep_in_event_cycle < 0) ? -1 : keep_in_event_cycle - wrap,
           count_after);
  if (count_change) begin
    if (table_ack_cycle == apply_before || keep_requests == keeps_before)
      tb_error({what, ": no count change was applied"});
    else if (keep_in_event_cycle != table_ack_cycle + 1 || table_ack_cycle + 1 < entry + 2 ||
             table_ack_cycle + 1 >= exit_cycle)
      tb_error($sformatf("%s: the count change (KEEP request at %0d) is not inside the event (%0d to %0d)",
                         what, table_ack_cycle + 1, entry + 2, exit_cycle - 1));
    if (count_after != member_count(0))
      tb_error($sformatf("%s: count %0d after the event, expected every member", what, count_after));
  end else if (keep_requests != keeps_before)
    tb_error({what, ": the control changed the count"});

  // edges after the settle limit, and the output band
  bound_us = real'(settle_limit) / CYCLES_PER_US + KEEP_SETTLE_US;
  watch_from = ended_cycle();
  fork
    settle_time(KEEP_WINDOW_US, settle_us, worst_mv);
    begin
      repeat (int'(KEEP_WINDOW_US * CYCLES_PER_US)) begin
        @(posedge clk);
        if (ended_cycle() < exit_cycle + settle_limit) continue;
        if (int'(edge_probe[0]) > largest_edge) largest_edge = int'(edge_probe[0]);
        if (int'(edge_probe[0]) >= max_on) saturated++;
      end
    end
  join
  settle_us += real'(watch_from - exit_cycle) / CYCLES_PER_US;
  $display("%s: in %.1f mV of the DAC code %.2f us after the exit (bound %.2f), largest offset %.1f mV, largest edge %0d fine steps after the settle limit (max on %0d)",
           what, ENTRY_BAND_MV, settle_us, bound_us, worst_mv, largest_edge, max_on);
  $display("MEASURE keep %s: settle %.2f us (bound %.2f), largest edge %0d",
           count_change ? string'("in event") : string'("control"), settle_us, bound_us,
           largest_edge);
  if (settle_us > bound_us)
    tb_error($sformatf("%s: output outside %.1f mV of the DAC code until %.2f us after the exit, bound %.2f us",
                       what, ENTRY_BAND_MV, settle_us, bound_us));
  if (saturated != 0)
    tb_error($sformatf("%s: edge at max on in %0d cycles after the settle limit", what, saturated));
  if (atr_mon.insertions[0] - insertions != 1 || atr_mon.unloads[0] != unloads)
    tb_error($sformatf("%s: %0d insertions and %0d unloads, expected one insertion", what,
                       atr_mon.insertions[0] - insertions, atr_mon.unloads[0] - unloads));
endtask

task automatic test_light_keep_event();
  rail_used = 2'b01;
  coefficients = range_coefficients(0, 8);
  // The three phases that ran before the add keep their surplus with the
  // balance off, which the edge checker needs, so OCP is set as in the
  // balance runs. The level is not what is tested.
  use_balance_ocp(0);
  atr_settings[0] = default_atr_setup();
  bring_up();
  order_enable[0] = 1'b1;
  arm_atr(0);
  keep_follow = 1'b1;
  plant.set_load(0, KEEP_BASE_AMPS, 2.0);
  run_us(20.0);

  // automatic mode down to the lowest count
  active_mask[0] = setup[0].phases;
  pins.learn[0] = 1'b1;
  program_phm(0, 1'b1, setup[0].n_max, KEEP_N_MIN, 4, ADD_LEVEL, DROP_LEVEL);
  commit(0);
  wait_count_stat(KEEP_N_MIN, 200.0, "automatic mode at 20 A");
  run_us(20.0);
  keep_event_case("step with a count change", 1'b1);

  // control at full count
  plant.set_load(0, KEEP_BASE_AMPS, 2.0);
  program_phm(0, 1'b1, setup[0].n_max, setup[0].n_max, 4, ADD_LEVEL, DROP_LEVEL);
  commit(0);
  run_us(60.0);
  wait_count_stat(setup[0].n_max, 1.0, "full count at 20 A");
  keep_event_case("step at full count", 1'b0);

  plant.set_load(0, KEEP_BASE_AMPS, 2.0);
  run_us(60.0);
  check_regulation(2'b01, 10.0, ENTRY_BAND_MV, "after the steps");
  check_atr_counters();
endtask

`VGV_TEST(light_restart)
`VGV_TEST(light_keep_event)
