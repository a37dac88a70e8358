// OFF-STATE AND DIODE-EMULATION WATCH
// Per phase of the watched rail: a phase that comes back from an off period
// must go HIGH before it may go LOW, and while de_watch is set every low
// interval at the pins is held within the DE limit of its pulse.
bit de_watch = 1'b0;
bit off_watch = 1'b0;
int watch_rail = 0;
int de_ratio_limit = 8;  // register reset value, 2^-3
bit [NUM_PHASES-1:0] fired_since_off = '0;
longint low_start[NUM_PHASES];
longint trail_at[NUM_PHASES];
time_t trail_edge[NUM_PHASES];
time_t edge_history[2][NUM_PHASES];  // edge registers one and two cycles back
pwm_cmd_e watch_last[NUM_PHASES];
longint de_intervals = 0;
longint de_violations = 0;
longint early_lows = 0;
real lowest_phase_current = 0.0;
real phase_lowest[NUM_PHASES];  // per phase, counted as lowest_phase_current

function automatic int de_limit_cycles(int rail, time_t edge_value_seen);
  pwm_cfg_t pwm;
  pwm.period = coarse_t'(setup[rail].period);
  pwm.min_on = 8'(setup[rail].min_on);
  pwm.min_off = 8'(setup[rail].min_off);
  pwm.dead_rise = dead_t'(setup[rail].dead_rise);
  pwm.dead_fall = dead_t'(setup[rail].dead_fall);
  pwm.max_duty = 8'(setup[rail].max_duty);
  return int'(vgv_model_pkg::de_low_cycles(edge_value_seen, pwm, 8'(de_ratio_limit)));
endfunction

always @(posedge clk) begin
  automatic longint now = ended_cycle() * 32;
  for (int p = 0; p < NUM_PHASES; p++) begin
    automatic pwm_cmd_e command = pwm_cmd[p];
    if (!setup[watch_rail].phases[p]) continue;
    if (de_watch && trail_at[p] >= 0 && phase_current[p] < lowest_phase_current)
      lowest_phase_current = phase_current[p];
    if (de_watch && trail_at[p] >= 0 && phase_current[p] < phase_lowest[p])
      phase_lowest[p] = phase_current[p];
    if (command != watch_last[p]) begin
      automatic longint at = now + longint'(pwm_fine[p]);
      // The pins trail the modulator by a cycle and the limit uses the edge
      // register of the cycle before its trailing edge. Take the largest value
      // of the last three cycles, because a sample may rewrite it in between.
      if (watch_last[p] == PWM_HIGH) begin
        trail_at[p]   = at;
        trail_edge[p] = edge_probe[p];
        for (int k = 0; k < 2; k++)
        if (edge_history[k][p] > trail_edge[p]) trail_edge[p] = edge_history[k][p];
      end
      if (command == PWM_HIGH) fired_since_off[p] = 1'b1;
      if (command == PWM_LOW) begin
        low_start[p] = at;
        if (off_watch && !fired_since_off[p]) begin
          early_lows++;
          tb_error($sformatf("phase %0d went LOW after an off period before its first pulse", p));
        end
      end
      if (watch_last[p] == PWM_LOW && de_watch && trail_at[p] >= 0) begin
        automatic longint limit = 32 * longint'(de_limit_cycles(watch_rail, trail_edge[p]));
        de_intervals++;
        if (at - low_start[p] > limit) begin
          de_violations++;
          tb_error($sformatf(
                   "phase %0d low for %0d fine steps in DE mode, limit %0d (edge %0d)",
                   p,
                   at - low_start[p],
                   limit,
                   trail_edge[p]
                   ));
        end
      end
    end
    watch_last[p] = command;
  end
  edge_history[1] = edge_history[0];
  for (int p = 0; p < NUM_PHASES; p++) edge_history[0][p] = edge_probe[p];
end

task automatic start_off_watch(int rail);
  watch_rail = rail;
  fired_since_off = '0;
  off_watch = 1'b1;
endtask

task automatic wait_state(int rail, rail_state_e wanted, real timeout_us, output bit reached);
  int state;
  logic [31:0] status;
  longint limit = ended_cycle() + longint'(timeout_us * CYCLES_PER_US);
  reached = 1'b0;
  while (ended_cycle() < limit) begin
    read_state(rail, state, status);
    if (state == int'(wanted)) begin
      reached = 1'b1;
      return;
    end
    cycles(64);
  end
endtask

// RESTART WITH THE OUTPUT STILL CHARGED
// The lowest current of a phase from its first trailing edge in the stop is
// bounded by its forced-CCM trough at the entry, or by zero where that trough
// is positive, as derived in the test plan (Tests) from the plant and the
// current the phase carried.
localparam real CHARGED_JITTER_AMPS = 1.0;  // last forced on-time against its mean

function automatic real forced_ccm_trough(int phase, real average, real volts);
  real duty = (volts + average * plant.dcr[phase]) / plant.vin;
  real ripple = (plant.vin - volts) * duty * real'(setup[0].period) * CLK_PERIOD_S /
      plant.inductance[phase];
  return average - ripple / 2.0;
endfunction

task automatic test_restart_charged();
  bit  reached;
  real prebias;
  int  prebias_code;
  int  lowest_reference;
  bit  softstart_done;
  real entry_vout;
  real average[NUM_PHASES];
  int  lowest_phase = -1;
  real lowest_bound = 0.0;
  bring_up();
  order_enable = rail_used;
  run_us(40.0);
  plant.restart_averages();
  check_regulation(2'b01, 10.0, 4.0, "before the stop");
  for (int p = 0; p < NUM_PHASES; p++) average[p] = plant.average_current(p);

  // stop with no load: the phases may not sink the output down
  // A phase keeps its forced-CCM ripple until its first crossing in the stop,
  // so the watch starts in stop and a phase current counts from its first
  // trailing edge there.
  watch_rail = 0;
  order_enable[0] = 1'b0;
  rail_timed[0] = 1'b0;
  strict_changes = 1'b0;
  slew_code[0] = SLEW_MAX;
  disable_rail(0);
  for (int k = 0; k < 64 && dut.u_ref.state_q[0] != RAIL_STOP; k++) @(posedge clk);
  if (dut.u_ref.state_q[0] != RAIL_STOP) tb_error("rail 0 did not enter stop after the disable");
  entry_vout = vout[0];
  lowest_phase_current = 0.0;
  for (int p = 0; p < NUM_PHASES; p++) begin
    trail_at[p] = -1;
    phase_lowest[p] = 0.0;
  end
  de_watch = 1'b1;
  wait_state(0, RAIL_OFF, 60.0, reached);
  if (!reached) begin
    tb_error($sformatf(
             "rail 0 did not reach off 60 us after the disable (vout %.4f V, vref %0d, DAC %0d)",
             vout[0],
             vref_probe[0] >> REF_FRAC_W,
             dac_code[0]
             ));

    // bleed the output so that the restart can still be exercised
    plant.set_load(0, 40.0);
    wait_state(0, RAIL_OFF, 200.0, reached);
    plant.set_load(0, 0.0);
    if (!reached) begin
      tb_error("rail 0 did not reach off with a 40 A bleed");
      return;
    end
  end
  start_off_watch(0);
  run_us(3.0);
  prebias = vout[0];
  prebias_code = int'(dac_code[0]);
  $display("off: vout %.4f V, DAC %0d, vref %0d", prebias, dac_code[0],
           vref_probe[0] >> REF_FRAC_W);
  if (real'(dac_code[0]) * 0.5e-3 < prebias - 0.004 ||
      real'(dac_code[0]) * 0.5e-3 > prebias + 0.004)
    tb_error($sformatf("DAC %0d does not track the charged output %.4f V", dac_code[0], prebias));
  for (int p = 0; p < NUM_PHASES; p++)
    if (setup[0].phases[p] && pwm_cmd[p] != PWM_TRI)
      tb_error($sformatf("phase %0d drives %s while the rail is off", p, pwm_cmd[p].name()));

  // restart soon after; soft start must begin from the measured output
  restart_window(0);
  rail_timed[0] = 1'b1;
  slew_code[0]  = setup[0].ss_slew;
  enable_rail(0);
  lowest_reference = 1 << DAC_W;
  softstart_done   = 1'b0;
  fork
    wait_regulate(0, 200.0);
    forever begin
      @(posedge clk);
      if (int'(vref_probe[0] >> REF_FRAC_W) < lowest_reference)
        lowest_reference = int'(vref_probe[0] >> REF_FRAC_W);
      if (vref_probe[0] == ref_t'(setup[0].boot_target) << REF_FRAC_W) begin
        softstart_done = 1'b1;
        de_watch = 1'b0;
      end
    end
  join_any
  disable fork;
  edges.started(0);
  de_watch = 1'b0;
  $display("restart from %.4f V: lowest output %.4f V, lowest reference %0d, lowest phase %.2f A",
           prebias, vout_min[0], lowest_reference, lowest_phase_current);
  $display("DE intervals checked %0d, violations %0d, early lows %0d", de_intervals, de_violations,
           early_lows);
  if (!softstart_done) tb_error("soft start did not reach the boot target");
  if (lowest_reference < prebias_code - 8)
    tb_error(
        $sformatf(
        "soft start reference fell to %0d, the output was at %0d", lowest_reference, prebias_code));
  if (vout_min[0] < prebias - 0.010) tb_error("soft start pulled the charged output down");
  if (de_intervals == 0) tb_error("no low interval was checked in DE mode");

  // each phase stays above its own forced-CCM trough at the entry
  for (int p = 0; p < NUM_PHASES; p++) begin
    automatic real bound;
    if (!setup[0].phases[p]) continue;
    bound = forced_ccm_trough(p, average[p], entry_vout);
    if (bound > 0.0) bound = 0.0;
    bound -= CHARGED_JITTER_AMPS;
    if (lowest_phase < 0 || phase_lowest[p] < phase_lowest[lowest_phase]) begin
      lowest_phase = p;
      lowest_bound = bound;
    end
    $display("phase %0d: L %.1f nH, average %.2f A before the stop, lowest %.2f A, bound %.2f A", p,
             plant.inductance[p] * 1.0e9, average[p], phase_lowest[p], bound);
    if (phase_lowest[p] < bound)
      tb_error($sformatf(
               "phase %0d reached %.2f A from its first pulse of the stop, bound %.2f A",
               p,
               phase_lowest[p],
               bound
               ));
  end
  $display("MEASURE restart charged: lowest phase current %.2f A (phase %0d, bound %.2f A)",
           lowest_phase_current, lowest_phase, lowest_bound);

  // The restart lands on the boot target with no load, so the phases may
  // skip every pulse until a load asks for current.
  plant.set_load(0, 20.0);
  run_us(10.0);
  for (int p = 0; p < NUM_PHASES; p++)
    if (active_mask[0][p] && !fired_since_off[p])
      tb_error($sformatf("phase %0d never fired after the restart", p));
  off_watch = 1'b0;
  order_enable[0] = 1'b1;
  strict_changes = 1'b1;
  run_us(60.0);
  check_regulation(rail_used, 10.0, 4.0, "after the restart");
endtask

// STOP AT THE FASTEST SOFT-START SLEW
// The bounds follow the modulator note (Off states) and are derived in the
// test plan (Tests) from each phase's own forced-CCM trough before the stop.
localparam int STOP_FAST_SLEW = 50;
localparam real STOP_FAST_TROUGH_MARGIN = 1.0;  // A
localparam real STOP_FAST_DUTY_MARGIN = 1.25;
localparam int STOP_FAST_LOW_SLACK = 8;  // min off, dead time and the pin register
localparam real STOP_FAST_ENTRY_MV = 1.0;  // ESR share of the summed ripple at the entry

bit stop_watch = 1'b0;
bit stop_trough_watch = 1'b0;
longint stop_low_from[NUM_PHASES];
phase_mask_t stop_skip_seen = '0;
int stop_skips = 0;
int stop_skips_low = 0;  // skipped leading edges that met a phase LOW at the pins
longint stop_longest_low = 0;
real stop_trough[NUM_PHASES];  // lowest current in regulate before the stop
real stop_lowest[NUM_PHASES];
real stop_lowest_vout = 0.0;

always @(posedge clk) begin
  automatic longint now = ended_cycle();
  for (int p = 0; p < NUM_PHASES; p++) begin
    if (!setup[0].phases[p]) continue;
    if (pwm_cmd[p] != PWM_LOW) stop_low_from[p] = -1;
    else if (stop_low_from[p] < 0) stop_low_from[p] = now;
    if (stop_trough_watch && phase_current[p] < stop_trough[p]) stop_trough[p] = phase_current[p];
    if (!stop_watch) begin
      stop_skip_seen[p] = 1'b0;
      continue;
    end

    // a skipped leading edge in the stop ends a LOW rest
    if (stop_skip_seen[p] && pwm_cmd[p] == PWM_LOW)
      tb_error($sformatf("phase %0d still LOW after a skipped leading edge in the stop", p));
    stop_skip_seen[p] = dut.pwm_if.skipped[p];
    if (dut.pwm_if.skipped[p]) begin
      stop_skips++;
      if (pwm_cmd[p] == PWM_LOW) stop_skips_low++;
    end

    // no LOW interval outlasts one period
    if (stop_low_from[p] >= 0) begin
      automatic longint length = now - stop_low_from[p];
      if (length > stop_longest_low) stop_longest_low = length;
      if (length == longint'(setup[0].period + STOP_FAST_LOW_SLACK) + 1)
        tb_error($sformatf("phase %0d LOW for more than one period in the stop", p));
    end
    if (phase_current[p] < stop_lowest[p]) stop_lowest[p] = phase_current[p];
  end
  if (stop_watch && vout[0] < stop_lowest_vout) stop_lowest_vout = vout[0];
end

// Largest fall of the output that the phases can still cause in the stop
function automatic real stop_fall_bound(real entry_vout);
  real on_time = STOP_FAST_DUTY_MARGIN * entry_vout / plant.vin * real'(setup[0].period) *
      CLK_PERIOD_S;
  real charge = 0.0;
  real sum = 0.0;
  for (int p = 0; p < NUM_PHASES; p++) begin
    automatic real amps;
    if (!setup[0].phases[p]) continue;
    amps = STOP_FAST_TROUGH_MARGIN - stop_trough[p];
    if (amps < 0.0) amps = 0.0;
    charge += amps * amps * plant.inductance[p] / 2.0 *
        (1.0 / entry_vout + 1.0 / (plant.vin + entry_vout));
    charge += amps * (2.0 * on_time + 3.0 * CLK_PERIOD_S);
    sum += amps;
  end
  return charge / plant.capacitance[0] + plant.esr[0] * sum + STOP_FAST_ENTRY_MV * 1.0e-3;
endfunction

task automatic test_stop_fast();
  bit reached;
  real entry_vout;
  real fall_bound;
  real lowest_current = 0.0;
  longint limit;
  setup[0].ss_slew = STOP_FAST_SLEW;
  bring_up();
  order_enable   = rail_used;
  strict_changes = 1'b1;
  run_us(30.0);
  for (int p = 0; p < NUM_PHASES; p++) stop_trough[p] = 0.0;
  stop_trough_watch = 1'b1;
  check_regulation(rail_used, 10.0, 4.0, "before the stop");
  stop_trough_watch = 1'b0;

  // stop rail 0 at no load from forced CCM
  order_enable[0] = 1'b0;
  strict_changes = 1'b0;
  slew_code[0] = SLEW_MAX;
  disable_rail(0);
  limit = ended_cycle() + 64;
  while (dut.u_ref.state_q[0] != RAIL_STOP && ended_cycle() < limit) @(posedge clk);
  if (dut.u_ref.state_q[0] != RAIL_STOP) begin
    tb_error("rail 0 did not enter stop after the disable");
    return;
  end
  entry_vout = vout[0];
  fall_bound = stop_fall_bound(entry_vout);
  stop_lowest_vout = vout[0];
  for (int p = 0; p < NUM_PHASES; p++) stop_lowest[p] = 0.0;
  stop_watch = 1'b1;
  wait_state(0, RAIL_OFF, 60.0, reached);
  if (!reached) tb_error("rail 0 did not reach off 60 us after the disable");
  run_us(1.0);
  stop_watch = 1'b0;
  for (int p = 0; p < NUM_PHASES; p++)
    if (setup[0].phases[p] && pwm_cmd[p] != PWM_TRI)
      tb_error($sformatf("phase %0d drives %s while the rail is off", p, pwm_cmd[p].name()));

  // each phase stays above its own trough, and the output above the bound
  for (int p = 0; p < NUM_PHASES; p++) begin
    if (!setup[0].phases[p]) continue;
    $display("phase %0d: trough before the stop %.2f A, lowest in the stop %.2f A", p,
             stop_trough[p], stop_lowest[p]);
    if (stop_lowest[p] < lowest_current) lowest_current = stop_lowest[p];
    if (stop_lowest[p] < stop_trough[p] - STOP_FAST_TROUGH_MARGIN)
      tb_error($sformatf(
               "phase %0d reached %.2f A in the stop, trough %.2f A, margin %.1f A",
               p,
               stop_lowest[p],
               stop_trough[p],
               STOP_FAST_TROUGH_MARGIN
               ));
  end
  $display(
      "stop at ss_slew %0d from %.4f V: lowest output %.4f V, bound %.4f V, lowest phase %.2f A",
      STOP_FAST_SLEW, entry_vout, stop_lowest_vout, entry_vout - fall_bound, lowest_current);
  $display("skipped leading edges %0d, on a LOW phase %0d, longest LOW %0d cycles", stop_skips,
           stop_skips_low, stop_longest_low);
  if (stop_skips_low == 0) tb_error("no skipped leading edge met a LOW phase in the stop");
  if (stop_lowest_vout < entry_vout - fall_bound)
    tb_error($sformatf(
             "output fell to %.4f V in the stop, %.1f mV below %.4f V (bound %.1f mV)",
             stop_lowest_vout,
             (entry_vout - stop_lowest_vout) * 1.0e3,
             entry_vout,
             fall_bound * 1.0e3
             ));

  // the other rail keeps regulating
  if (rail_used[1]) check_regulation(2'b10, 10.0, 4.0, "after the stop of rail 0");
endtask

// VID STEP DOWN AT LIGHT LOAD
task automatic test_vid_down_light();
  ref_t step = ref_t'(50 * SLEW_UNIT);
  ref_t target;
  ref_t previous;
  err_t held_error = '0;  // sample register as the next update reads it
  err_t port_error = '0;
  bit port_fresh = 1'b0;
  int pauses = 0;
  int resumes = 0;
  int updates = 0;
  int full_scale_run = 0;
  int longest_full_scale = 0;
  int lowest_error = 255;
  bit was_paused = 1'b0;
  longint limit;
  setup[0].boot_target = 2000;
  setup[0].slew = 50;

  // The levels are absolute, so both must clear the 1.0 V start and the
  // 0.5 V target with the output lagging the ramp.
  prot_setup[0].ovp_level = 2400;
  prot_setup[0].uvp_level = 800;
  bring_up();
  order_enable   = rail_used;
  strict_changes = 1'b1;
  plant.set_load(0, 2.0);
  run_us(40.0);
  check_regulation(2'b01, 10.0, 4.0, "at 1.0 V");

  // In light load the phases cannot sink current, so at 2 A the output falls at
  // about 0.4 mV/us and the 50 mV/us ramp has to pause. A larger capacitance
  // stood in for this before light load was built, but the phases then sank
  // about -115 A each, far from any plant the coefficients are set for, and the
  // output fell to the UVP level after the ramp. The build without light load
  // runs the same step in forced CCM, where pausing is not required.
  if (LIGHT_LOAD_EN) begin
    automatic logic [31:0] phm_status = '0;
    edges.forget(0);
    rail_timed[0] = 1'b0;
    strict_changes = 1'b0;
    pins.allow_skips[0] = 1'b1;
    wr(rail_reg(0, R_PHM_CTRL), (32'(setup[0].n_max) << 8) | (32'd1 << 16) | (32'd2 << 24));
    wr(rail_reg(0, R_PHM_LIGHT), 32'b1 | (32'd8 << 8));
    wr(rail_reg(0, R_PHM_LIGHT_LEVEL), 32'd80 | (32'd160 << 16));
    commit(0);
    for (int k = 0; k < 50 && !phm_status[8]; k++) begin
      run_us(2.0);
      rd(rail_reg(0, R_PHM_STAT), phm_status);
    end
    if (!phm_status[8]) tb_error("rail 0 did not enter light load at 2 A");
  end
  target = ref_t'(1000) << REF_FRAC_W;
  slew_code[0] = 50;
  slew.largest_step[0] = 0;
  wr(rail_reg(0, R_TARGET), 32'd1000);

  // A write that completes in an update cycle reaches the ramp only at the
  // next update, so the reference is taken two cycles after the write.
  cycles(2);
  previous = vref_probe[0];
  limit = ended_cycle() + (LIGHT_LOAD_EN ? 1600 : 40) * 320;
  while (ended_cycle() < limit) begin
    @(posedge clk);

    // an update reads the sample register of its own cycle, which holds
    // samples taken at the port up to two cycles before the new value shows
    if ((ended_cycle() - reset_end_cycle) % SAMPLE_DIV == 0) begin
      automatic bit paused = (held_error <= -129) && (previous > target);
      automatic
      ref_t
      expected = paused ? previous : vgv_model_pkg::ramp_toward(
          previous, target, vgv_model_pkg::wide_t'(step)
      );
      updates++;
      if (vref_probe[0] != expected)
        tb_error($sformatf(
                 "update %0d: reference %0d, expected %0d (error register %0d, before %0d)",
                 updates,
                 vref_probe[0],
                 expected,
                 held_error,
                 previous
                 ));
      if (paused && !was_paused) pauses++;
      if (!paused && was_paused) resumes++;
      was_paused = paused;
      previous   = vref_probe[0];
    end
    if (port_fresh) held_error = port_error;
    port_fresh = 1'b0;
    if (err_valid[0]) begin
      port_error = err_data[0];
      port_fresh = 1'b1;
      if (int'(err_data[0]) < lowest_error) lowest_error = int'(err_data[0]);
      full_scale_run = (err_data[0] == err_t'(-256)) ? full_scale_run + 1 : 0;
      if (full_scale_run > longest_full_scale) longest_full_scale = full_scale_run;
    end
    if (vref_probe[0] == target && vout[0] < 0.505) break;
  end
  $display("MEASURE vid down: %0d pauses, %0d resumes, lowest error %0d mV", pauses, resumes,
           lowest_error);
  if (LIGHT_LOAD_EN && pauses == 0) tb_error("the falling ramp never paused");
  if (LIGHT_LOAD_EN && resumes == 0) tb_error("the falling ramp never resumed");
  if (longest_full_scale > 1)
    tb_error($sformatf("error sample at -256 for %0d samples in a row", longest_full_scale));
  if (vref_probe[0] != target) tb_error("the reference did not reach 0.5 V");
  if (slew.largest_step[0] > longint'(step))
    tb_error($sformatf("reference step %0d above one slew step", slew.largest_step[0]));
  run_us(60.0);
  check_regulation(2'b01, 10.0, 5.0, "at 0.5 V");
endtask

// RANDOM TRAFFIC ON A FIXED SEED
// The coefficient sets of the random tests live in a case file, so that
// loop_margin checks the same lines that the tests load.
localparam string RANDOM_SETS_FILE = "dv/tests/cases/random_coefficients.txt";
coefficients_t random_sets[3];

task automatic load_random_sets();
  int handle;
  int count = 0;
  string line;
  coefficients_t c;
  handle = $fopen(RANDOM_SETS_FILE, "r");
  if (handle == 0) begin
    tb_error({"cannot open ", RANDOM_SETS_FILE});
    return;
  end
  while (!$feof(handle)) begin
    line = "";
    void'($fgets(line, handle));
    if (line.len() == 0 || line.substr(0, 0) == "#") continue;
    if ($sscanf(line, "%d %d %d %d %d", c.ki, c.b0, c.b1, c.a1, c.a2) != 5) continue;
    if (count < 3) random_sets[count] = c;
    count++;
  end
  $fclose(handle);
  if (count != 3) tb_error($sformatf("%s holds %0d sets, not 3", RANDOM_SETS_FILE, count));
  for (int k = 0; k < 3; k++)
    $display("random set %0d: %0d %0d %0d %0d %0d", k, random_sets[k].ki, random_sets[k].b0,
             random_sets[k].b1, random_sets[k].a1, random_sets[k].a2);
  coefficients = random_sets[0];
endtask

task automatic swap_random_bank(int rail);
  int spare = bank_active[rail] ? 0 : 1;
  coefficients_t chosen = random_sets[$urandom_range(0, 2)];
  longint write_cycle;
  load_bank(rail, spare, chosen);
  bank_active[rail] = !bank_active[rail];
  wr(rail_reg(rail, R_CMD), 32'b1 << CMD_SWAP);
  write_cycle = ended_cycle();
  edges.expect_change(rail, edge_config(rail), write_cycle);
  wait_not_pending(rail);
  edges.change_done(rail);
endtask

task automatic read_random_status(int rail);
  logic [11:0] rail_status[5] = '{R_STATUS, R_COMP_STAT, R_PHM_STAT, R_AFE_STAT, R_DAC};
  logic [11:0] address;
  logic [31:0] data;
  bit error;
  address = ($urandom_range(0, 4) == 0) ? REG_AFE_STAT :
      rail_reg(rail, rail_status[$urandom_range(0, 4)]);
  apb.read_status(address, data, error);
  if (error) tb_error($sformatf("status read of 0x%03x refused", address));
  if (address == rail_reg(rail, R_STATUS) && !data[STATUS_RUN])
    tb_error($sformatf("rail %0d STATUS 0x%08x without RUN", rail, data));
endtask

task automatic random_traffic(int seed);
  int events;
  int kind;
  int rail;
  int counts[6] = '{default: 0};
  longint stop_cycle;
  // A $urandom(seed) call does not reseed the calling process in Verilator, so
  // the process is seeded by srandom.
  process::self().srandom(seed);
  load_random_sets();
  err_adc.sample_phase[1] = ($urandom_range(0, 2) == 0) ? 0 : $urandom_range(1, 7);
  for (int r = 0; r < NUM_RAILS; r++) begin
    setup[r].r_ll = $urandom_range(16, 64);
    setup[r].slew = $urandom_range(5, 50);
  end
  $display("seed %0d: rail 1 sample phase %0d, r_ll %0d/%0d, slew %0d/%0d", seed,
           err_adc.sample_phase[1], setup[0].r_ll, setup[1].r_ll, setup[0].slew, setup[1].slew);
  bring_up();
  use_backpressure();
  strict_changes = 1'b1;
  order_enable   = rail_used;
  for (int r = 0; r < NUM_RAILS; r++) plant.set_load(r, rail_used[r] ? 40.0 : 0.0, 2.0);
  run_us(30.0);

  stop_cycle = ended_cycle() + 320 * 300;
  events = 0;
  while (ended_cycle() < stop_cycle) begin
    kind = $urandom_range(0, 5);
    rail = (rail_used[1] && $urandom_range(0, 1) == 1) ? 1 : 0;
    counts[kind]++;
    events++;
    case (kind)
      0: plant.set_load(rail, real'($urandom_range(0, 150)), real'($urandom_range(0, 50)) / 10.0);
      1: begin
        wr(rail_reg(rail, R_TARGET), 32'($urandom_range(1300, 2000)));
        run_us(real'($urandom_range(5, 40)) / 10.0);
        wr(rail_reg(rail, R_TARGET), 32'($urandom_range(1300, 2000)));
      end
      2: swap_random_bank(rail);
      3: err_adc.drop_samples[rail] = $urandom_range(1, 3);
      default: read_random_status(rail);
    endcase
    cycles($urandom_range(16, 2400));
  end

  // settle at a fixed point and check regulation
  for (int r = 0; r < NUM_RAILS; r++) begin
    if (!rail_used[r]) continue;
    plant.set_load(r, 50.0, 1.0);
    wr(rail_reg(r, R_TARGET), 32'd1600);
  end
  for (int r = 0; r < NUM_RAILS; r++) begin
    automatic logic [31:0] status;
    automatic int polls = 0;
    if (!rail_used[r]) continue;
    do begin
      run_us(2.0);
      rd(rail_reg(r, R_STATUS), status);
      polls++;
    end while (status[STATUS_RAMP_BUSY] && polls < 100);
    if (status[STATUS_RAMP_BUSY]) tb_error($sformatf("rail %0d ramp still busy", r));
  end
  run_us(40.0);
  check_regulation(rail_used, 10.0, 5.0, "random settled");
  $display("random: %0d events (load %0d, VID %0d, swap %0d, drop %0d, read %0d)", events,
           counts[0], counts[1], counts[2], counts[3], counts[4] + counts[5]);
  if (counts[1] == 0 || counts[2] == 0 || counts[3] == 0) tb_error("an event kind never ran");
endtask

task automatic test_random();
  int seed;
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  random_traffic(seed);
endtask
