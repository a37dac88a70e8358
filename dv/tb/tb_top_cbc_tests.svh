// CUT PHASES UNDER A FORCED TURN-ON
// Turn-ons at the pins, split by whether an insertion event of the rail runs.
// A turn-on well clear of an event comes from a scheduled leading edge, so the
// next one of the phase is a whole number of periods later.
longint cbc_scheduled_on[NUM_PHASES] = '{default: -1};  // fine steps
longint cbc_restart_on[NUM_PHASES] = '{default: -1};  // first turn-on after a flag
bit cbc_restart_forced[NUM_PHASES] = '{default: 1'b0};
bit cbc_watch[NUM_PHASES] = '{default: 1'b0};
pwm_cmd_e cbc_last_cmd[NUM_PHASES] = '{default: PWM_TRI};

function automatic phase_mask_t cbc_high();
  phase_mask_t high = '0;
  for (int p = 0; p < NUM_PHASES; p++) high[p] = pwm_cmd[p] == PWM_HIGH;
  return high;
endfunction

always @(posedge clk) begin
  for (int p = 0; p < NUM_PHASES; p++) begin
    automatic int rail = rail_of_phase(p);
    if (!rst_n) begin
      cbc_scheduled_on[p] = -1;
      cbc_watch[p] = 1'b0;
    end else if (pwm_cmd[p] == PWM_HIGH && cbc_last_cmd[p] != PWM_HIGH) begin
      automatic longint at = ended_cycle() * 32 + longint'(pwm_fine[p]);
      if (cbc_watch[p]) begin
        cbc_restart_on[p] = at;
        cbc_restart_forced[p] = inserting(rail);
        cbc_watch[p] = 1'b0;
      end
      if (ended_cycle() > insert_seen[rail] + INSERT_TAIL) cbc_scheduled_on[p] = at;
    end
    cbc_last_cmd[p] = pwm_cmd[p];
  end
end

// Flag one phase for three cycles and time its safe state at the pins
task automatic cbc_flag(int phase, output longint flag_cycle, output int latency);
  longint last_high;
  fork
    stage.pulse_fault(phase, 3);
  join_none
  do @(posedge clk); while (!stage_fault[phase]);
  flag_cycle = ended_cycle();
  cbc_restart_on[phase] = -1;
  cbc_watch[phase] = 1'b1;
  last_high  = flag_cycle - 1;
  repeat (8) begin
    if (pwm_cmd[phase] == PWM_HIGH) last_high = ended_cycle();
    @(posedge clk);
  end
  latency = int'(last_high - flag_cycle + 1);
  if (latency > 3)
    tb_error($sformatf("phase %0d HIGH at n+%0d after its stage flag, bound 3", phase, latency - 1));
endtask

// The restart of a cut phase must be its own scheduled leading edge
task automatic cbc_check_restart(int phase, longint reference, longint flag_cycle, int period);
  if (cbc_restart_on[phase] < 0) begin
    tb_error($sformatf("phase %0d never turned on again after its stage flag", phase));
    return;
  end
  if (!vgv_model_pkg::cut_restart_ok(
          cbc_restart_on[phase], cbc_restart_forced[phase], reference, flag_cycle * 32, period
      ))
    tb_error($sformatf(
             "phase %0d turned on again at %0d fine steps from its last scheduled turn-on%s, period %0d",
             phase,
             cbc_restart_on[phase] - reference,
             cbc_restart_forced[phase] ? " by a forced edge" : "",
             period
             ));
  $display("phase %0d restarted %0d fine steps after its last scheduled turn-on", phase,
           cbc_restart_on[phase] - reference);
endtask

task automatic test_cbc_force_cut();
  int early = 2;  // cut in its last scheduled pulse before the event
  int late = 1;  // cut inside the event
  int period;
  int latency[2];
  longint flag_cycle[2];
  longint reference[2];
  longint limit;
  longint held_before;
  longint port_cycle;
  phase_mask_t others;
  phase_mask_t forced;
  bit seen;
  atr_settings[0] = default_atr_setup();
  bring_up();
  if (ATR_EN) arm_atr(0);
  plant.set_load(0, 60.0, 2.0);
  run_us(40.0);
  faults_expected = 1'b1;
  prot_quiet_monitors(0);
  period = setup[0].period;
  for (int p = 0; p < NUM_PHASES; p++) if (setup[0].phases[p]) cut_period[p] = period;
  others = setup[0].phases & ~(phase_mask_t'(1) << early) & ~(phase_mask_t'(1) << late);
  forced = others | (phase_mask_t'(1) << late);
  held_before = atr_mon.held[0];

  // flag in a scheduled pulse
  while (pwm_cmd[early] == PWM_HIGH) @(posedge clk);
  wait_command(early, PWM_HIGH, 2 * period, seen);
  if (!seen) tb_error($sformatf("phase %0d never went high", early));
  cycles(2);
  reference[0] = cbc_scheduled_on[early];
  cbc_flag(early, flag_cycle[0], latency[0]);

  // An insertion after the cut pulse has ended at the modulator but before the
  // next offset of the phase. Three samples keep the event open past the flag.
  if (ATR_EN) begin
    while (ended_cycle() * 32 < reference[0] + 32 * longint'(period / 4)) @(posedge clk);
    do @(posedge clk); while (!err_valid[0]);
    err_adc.offset_mv[0] = 70.0;
    do @(posedge clk); while (!err_valid[0]);
    port_cycle = ended_cycle();
    fork
      begin
        repeat (2) do @(posedge clk); while (!err_valid[0]);
        err_adc.offset_mv[0] = 0.0;
      end
    join_none
    limit = port_cycle + 16;
    while (!(inserting(0) && (cbc_high() & forced) == forced) && ended_cycle() < limit)
      @(posedge clk);
    if (ended_cycle() >= limit)
      tb_error($sformatf("the sample of cycle %0d did not force every phase", port_cycle));
    if (pwm_cmd[early] == PWM_HIGH) tb_error($sformatf("cut phase %0d forced on", early));
  end else begin
    while (pwm_cmd[late] == PWM_HIGH) @(posedge clk);
    wait_command(late, PWM_HIGH, 2 * period, seen);
    if (!seen) tb_error($sformatf("phase %0d never went high", late));
    cycles(2);
  end

  // flag on a forced phase
  reference[1] = cbc_scheduled_on[late];
  if (ATR_EN && !inserting(0)) tb_error("the event ended before the flag");
  cbc_flag(late, flag_cycle[1], latency[1]);

  // the other phases stay forced while the event runs
  // A phase that its own stage flags is cut rightly and leaves the check.
  while (ATR_EN && inserting(0)) begin
    others &= ~stage_fault;
    for (int p = 0; p < NUM_PHASES; p++)
    if (others[p] && pwm_cmd[p] != PWM_HIGH) begin
      tb_error($sformatf("phase %0d is %s inside the event", p, pwm_cmd[p].name()));
      others[p] = 1'b0;
    end
    @(posedge clk);
  end

  // both cut phases come back at their own scheduled edges
  limit = ended_cycle() + 4 * period;
  while ((cbc_restart_on[early] < 0 || cbc_restart_on[late] < 0) && ended_cycle() < limit)
    @(posedge clk);
  cbc_check_restart(early, reference[0], flag_cycle[0], period);
  cbc_check_restart(late, reference[1], flag_cycle[1], period);
  if (ATR_EN && atr_mon.held[0] == held_before)
    tb_error("no forced edge met the phase cut before the event");

  $display("MEASURE cbc_force_cut_latency %0d cycles bound 3",
           (latency[0] > latency[1]) ? latency[0] : latency[1]);
  run_us(60.0);
  check_regulation(2'b01, 10.0, 8.0, "after the cut phases");
endtask

// Insertion on rail 0 from a sample of 70 mV for three samples, returns the port cycle
task automatic cbc_insertion(output longint port_cycle);
  do @(posedge clk); while (!err_valid[0]);
  err_adc.offset_mv[0] = 70.0;
  do @(posedge clk); while (!err_valid[0]);
  port_cycle = ended_cycle();
  fork
    begin
      repeat (2) do @(posedge clk); while (!err_valid[0]);
      err_adc.offset_mv[0] = 0.0;
    end
  join_none
endtask

// First cycle from start in which the phase is HIGH at the pins, -1 past the limit
task automatic cbc_first_high(int phase, longint start, int limit, output longint on_cycle);
  on_cycle = -1;
  while (ended_cycle() < start + limit) begin
    if (pwm_cmd[phase] == PWM_HIGH) begin
      on_cycle = ended_cycle();
      return;
    end
    @(posedge clk);
  end
endtask

task automatic test_cbc_shed_cut();
  int shed = 12;  // enabled, outside a fixed count of 12
  int latency;
  int forced_latency;
  longint flag_cycle;
  longint port_cycle;
  longint on_cycle;
  longint quiet_end;
  rail_used = 2'b01;
  setup[0].phases = 16'h1fff;
  atr_settings[0] = default_atr_setup();
  bring_up();
  edges.forget(0);
  rail_timed[0] = 1'b0;
  strict_changes = 1'b0;
  setup[0].n_max = 12;
  update_checker_settings();
  wr(rail_reg(0, R_PHM_CTRL), (32'd12 << 8) | (32'd1 << 16) | (32'd16 << 24));
  commit(0);
  arm_atr(0);
  plant.set_load(0, 120.0, 2.0);
  run_us(40.0);
  faults_expected = 1'b1;
  prot_quiet_monitors(0);

  // the shed phase is forced like the others, then flagged inside the event
  cbc_insertion(port_cycle);
  cbc_first_high(shed, port_cycle, 16, on_cycle);
  if (on_cycle < 0) tb_error($sformatf("shed phase %0d not forced by the first event", shed));
  cycles(4);
  if (!inserting(0)) tb_error("the first event ended before the flag");
  cbc_flag(shed, flag_cycle, latency);

  // off for the rest of the event and until the next one
  quiet_end = ended_cycle() + 6 * setup[0].period;
  while (ended_cycle() < quiet_end) begin
    if (pwm_cmd[shed] == PWM_HIGH) begin
      tb_error($sformatf("cut shed phase %0d HIGH again in cycle %0d, %0d after its flag", shed,
                         ended_cycle(), ended_cycle() - flag_cycle));
      break;
    end
    @(posedge clk);
  end
  if (inserting(0)) tb_error("the first event still runs before the second");

  // A later event forces it again with the rest of the rail. It has been TRI
  // far longer than min off and the dead time, so no extension applies.
  cbc_insertion(port_cycle);
  cbc_first_high(shed, port_cycle, 16, on_cycle);
  forced_latency = (on_cycle < 0) ? 99 : int'(on_cycle - port_cycle);
  if (forced_latency > 4)
    tb_error($sformatf("shed phase %0d HIGH at n+%0d in the event after its cut, bound n+4", shed,
                       forced_latency));

  $display("MEASURE cbc_shed_cut_latency %0d cycles bound 3", latency);
  $display("MEASURE cbc_shed_forced_again %0d cycles bound 4", forced_latency);
  run_us(60.0);
  check_regulation(2'b01, 10.0, 8.0, "after the shed cut");
  check_atr_counters();
endtask

`VGV_TEST(cbc_force_cut)
`VGV_TEST(cbc_shed_cut)
