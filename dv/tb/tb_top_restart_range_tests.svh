// RANGE SET ON THE OTHER PATHS INTO REGULATE
// A restart after a hiccup, a restart after a fault clear and rail 1 after
// its sequencing wait each find their output charged to about 0.95 V, above
// the boot target of 0.8 V, with the range set on two phases and no load.
// Soft start ends at a paused falling update, and the range set then asks for
// no pulse while the output is far above the reference, so only the LOW rest
// at a skipped leading edge under fall_hold (Modulator and output stage, Off
// states) can take the output down.
localparam int RESTART_RANGE_SLEW = 10;
localparam int RESTART_RANGE_SS_SLEW = 5;  // reset value
localparam phase_mask_t RANGE_RAIL0_PHASES = 16'h0003;
localparam phase_mask_t RANGE_RAIL1_PHASES = 16'h0300;
localparam int RANGE_COUNT = 2;
localparam real RANGE_CLEAR_AFTER_US = 10.0;  // latched time before the fault clear
localparam real RANGE_HOLD_US = 20.0;  // checked after power good
localparam int RANGE_PAUSE_ERR = -129;
localparam real RANGE_RESUME_MV = 128.0;  // the converter reads -128 or above at this excess
localparam int RANGE_STATUS_PGOOD = 6;

// Soft start from 0 V runs at the reset SS_SLEW, because at the bench's
// 20 mV/us two phases charge 5 mF with 50 A each, near the OCP level.

// The range set of the compensator note (Coefficients and the phase count)
function automatic coefficients_t range_note_set();
  coefficients_t c;
  c.ki = 40;
  c.b0 = 100663;
  c.b1 = -100409;
  c.a1 = 64712;
  c.a2 = 0;
  return c;
endfunction

// WATCH OF ONE RAIL
// Cycles are those of the bench (ended_cycle). The sample register is formed
// from the error port as in the start-above watch.
bit restart_range_watch = 1'b0;
int range_rail = 0;
longint range_rises = 0;
longint range_falls = 0;
longint range_fall = -1;  // first fall of run
longint restart_range_pgood_fall = -1;
longint range_run = -1;  // first rise of run
real range_run_volts;
longint range_entry = -1;  // first cycle of soft start
ref_t range_entry_vref;
real range_entry_volts;
longint range_regulate = -1;
ref_t range_regulate_vref;
real range_regulate_volts;
err_t range_end_sample;  // sample register of the update that ended soft start
longint range_fall_hold = -1;  // first cycle of fall_hold in regulate
longint restart_range_settled = -1;
longint range_settled_count = 0;
longint range_busy_early = 0;  // regulate cycles before settled with ramp_busy low
longint range_busy_late = 0;  // cycles after settled with ramp_busy high
ref_t range_settled_vref;
longint range_pgood = -1;
real range_pgood_volts;
dac_t range_pgood_dac;
longint range_pgood_losses = 0;  // falls of pgood after its rise
longint range_driven = 0;  // cycles with a phase not TRI while the rail is down
phase_mask_t range_first_low = '0;  // first command in regulate was LOW
phase_mask_t range_first_high = '0;  // first command in regulate was HIGH
longint range_low_at = -1;  // first LOW of the rail in regulate
real range_lowest = 1.0e9;  // from regulate to settled
real range_lowest_phase = 0.0;
err_t range_sample;
longint range_accepted = -100;
err_t range_update_sample;
longint range_pgood0 = -1;  // first cycle of pgood[0], rail 1 case
bit range_run_before = 1'b0;
bit range_pgood_before = 1'b0;
bit range_pgood0_before = 1'b0;
rail_state_e range_state_before = RAIL_OFF;
bit range_waiting = 1'b0;  // rail 1 has reached wait
longint range_wait_breaks = 0;  // rail 1 outside wait before its soft start

task automatic range_arm(int rail);
  range_rail = rail;
  range_run_before = dut.rail_if.run[rail];
  range_pgood_before = pgood[rail];
  range_pgood0_before = pgood[0];
  range_state_before = dut.rail_if.state[rail];
  restart_range_watch = 1'b1;
endtask

always @(posedge clk) begin
  if (rst_n && restart_range_watch) begin
    automatic int r = range_rail;
    automatic longint now = ended_cycle();
    automatic longint since = now - reset_end_cycle;
    automatic bit update = since % SAMPLE_DIV == SAMPLE_DIV - 1;
    automatic bit running = dut.rail_if.run[r];
    automatic rail_state_e state = dut.rail_if.state[r];

    // run and power good
    if (running && !range_run_before) begin
      range_rises++;
      if (range_run < 0) begin
        range_run = now;
        range_run_volts = vout[r];
      end
    end
    if (!running && range_run_before) begin
      range_falls++;
      if (range_fall < 0) range_fall = now;
    end
    if (!pgood[r] && range_pgood_before) begin
      if (restart_range_pgood_fall < 0) restart_range_pgood_fall = now;
      if (range_pgood >= 0) range_pgood_losses++;
    end
    if (pgood[r] && !range_pgood_before && range_run >= 0 && range_pgood < 0) begin
      range_pgood = now;
      range_pgood_volts = vout[r];
      range_pgood_dac = dac_code[r];
    end
    if (range_fall >= 0 && range_run < 0)
      for (int p = 0; p < NUM_PHASES; p++)
      if (setup[r].phases[p] && pwm_cmd[p] != PWM_TRI) begin
        range_driven++;
        break;
      end

    // soft start and its end
    if (state == RAIL_SOFTSTART && range_state_before != RAIL_SOFTSTART && range_entry < 0 &&
        (range_fall >= 0 || r == 1)) begin
      range_entry = now;
      range_entry_vref = vref_probe[r];
      range_entry_volts = vout[r];
      if (r == 1) begin
        edges.phases[1] = setup[1].phases;
        edges.start(1, edge_config(1));
      end
    end
    if (update && state == RAIL_SOFTSTART) range_update_sample = range_sample;
    if (state == RAIL_REGULATE && range_state_before == RAIL_SOFTSTART && range_entry >= 0 &&
        range_regulate < 0) begin
      range_regulate = now;
      range_regulate_vref = vref_probe[r];
      range_regulate_volts = vout[r];
      range_end_sample = range_update_sample;
    end
    if (r == 1 && state == RAIL_WAIT) range_waiting = 1'b1;
    if (r == 1 && range_waiting && range_entry < 0 && state != RAIL_WAIT) range_wait_breaks++;
    if (r == 1 && pgood[0] && !range_pgood0_before && range_pgood0 < 0) range_pgood0 = now;

    // regulate up to the end of the ramp
    if (range_regulate >= 0 && state == RAIL_REGULATE) begin
      if (dut.rail_if.fall_hold[r] && range_fall_hold < 0) range_fall_hold = now;
      if (dut.rail_if.settled[r]) begin
        range_settled_count++;
        if (restart_range_settled < 0) begin
          restart_range_settled = now;
          range_settled_vref = vref_probe[r];
        end
      end
      if (restart_range_settled < 0) begin
        if (!dut.rail_if.ramp_busy[r]) range_busy_early++;
        if (vout[r] < range_lowest) range_lowest = vout[r];
        for (int p = 0; p < NUM_PHASES; p++) begin
          if (!setup[r].phases[p]) continue;
          if (phase_current[p] < range_lowest_phase) range_lowest_phase = phase_current[p];
          if (range_first_low[p] || range_first_high[p]) continue;
          if (pwm_cmd[p] == PWM_LOW) begin
            range_first_low[p] = 1'b1;
            if (range_low_at < 0) range_low_at = now;
          end
          if (pwm_cmd[p] == PWM_HIGH) range_first_high[p] = 1'b1;
        end
      end else if (dut.rail_if.ramp_busy[r]) range_busy_late++;
    end

    // sample register for the next cycle
    if (err_valid[r] && now - range_accepted >= SAMPLE_DIV) begin
      range_accepted = now;
      range_sample = err_data[r];
    end
  end
  range_run_before = dut.rail_if.run[range_rail];
  range_pgood_before = pgood[range_rail];
  range_pgood0_before = pgood[0];
  range_state_before = dut.rail_if.state[range_rail];
end

// BOUNDS
// Cycles for the output of a rail to fall from volts to limit with every
// active phase LOW from the start and no load. The plant's own step is used,
// with the highest inductance and DCR of the rail's phases on every phase,
// which gives the slowest fall.
function automatic longint range_fall_cycles(int rail, real volts, real limit);
  int count = 0;
  real inductance = 0.0;
  real resistance = 0.0;
  real current = 0.0;
  real cap = volts;
  real output_volts = volts;
  phase_mask_t mask = expected_mask(rail);
  for (int p = 0; p < NUM_PHASES; p++) begin
    if (!mask[p]) continue;
    count++;
    if (plant.inductance[p] > inductance) inductance = plant.inductance[p];
    if (plant.dcr[p] > resistance) resistance = plant.dcr[p];
  end
  if (count == 0) return 0;
  for (longint n = 1; n < 1_000_000; n++) begin
    automatic real next = current - (output_volts + current * resistance) / inductance * CLK_PERIOD_S;
    cap += real'(count) * 0.5 * (current + next) * CLK_PERIOD_S / plant.capacitance[rail];
    current = next;
    output_volts = cap + plant.esr[rail] * real'(count) * current;
    if (output_volts <= limit) return n;
  end
  return 1_000_000;
endfunction

// Cycles from the first cycle of regulate to the settled pulse at the latest,
// the sum of
// - the first update in regulate, which meets the same sample as the end of
//   soft start and raises fall_hold in the cycle after it (8 cycles);
// - one period and the dead time, within which every phase meets a leading
//   edge. The range set has a PD gain of 0.0012 duty per mV at DC and
//   0.0060 at high frequency, so against a preload of Vout / Vin (under 0.08)
//   it asks for no pulse while the error is below -66 mV. Each leading edge
//   is then skipped and rests the phase LOW;
// - the fall of the output with the phases LOW from its value at the entry
//   to the boot target plus 128 mV. Below that no update can be paused again,
//   because the reference is never below the target;
// - the regulate ramp from the reference at the entry to the target, plus
//   the two updates of the sample delay.
function automatic longint restart_range_ramp_bound(int rail, ref_t start, real volts, ref_cfg_t cfg);
  vgv_model_pkg::ramp_in_t in;
  ref_t vref = start;
  ref_t goal = {dac_t'(setup[rail].boot_target), REF_FRAC_W'(0)};
  int updates = 0;
  real limit = (real'(setup[rail].boot_target) * 0.5 + RANGE_RESUME_MV) * 1.0e-3;
  in.state = RAIL_REGULATE;
  in.target = dac_t'(setup[rail].boot_target);
  in.fast = 1'b0;
  in.measured = '0;
  in.err = '0;
  in.stale = 1'b0;
  while (vref != goal && updates < 1_000_000) begin
    vref = vgv_model_pkg::ramp_update(vref, in, cfg);
    updates++;
  end
  return longint'(SAMPLE_DIV) + longint'(setup[rail].period) + 2 +
      range_fall_cycles(rail, volts, limit) +
      longint'(SAMPLE_DIV) * longint'(updates + ABOVE_SAMPLE_UPDATES);
endfunction

// Power good after the regulate entry: the ramp bound, the settle time that
// the test plan takes for a slew-limited move (top_move_settle), the
// assertion delay and the sample that qualifies with its n+2
function automatic longint restart_range_pgood_bound(longint ramp_bound, int rail);
  return ramp_bound + longint'(ABOVE_SETTLE_US * CYCLES_PER_US) +
      256 * longint'(pgood_delay[rail]) + SAMPLE_DIV + 2;
endfunction

// CHECKS
task automatic range_stat(int rail, int cause, bit latched, int retries, int flags, string what);
  logic [31:0] stat;
  read_prot_stat(rail, stat);
  $display("%s: rail %0d PROT_STAT 0x%08x", what, rail, stat);
  if (int'(stat[3:0]) != cause || stat[4] != latched || int'(stat[11:8]) != retries ||
      int'(stat[24:16]) != flags)
    tb_error($sformatf("%s: rail %0d PROT_STAT 0x%08x, expected cause %0d, latched %0b, %0d retries, flags 0x%03x",
                       what, rail, stat, cause, latched, retries, flags));
endtask

task automatic range_show(int rail, string what);
  logic [31:0] status;
  int state;
  string commands = "";
  read_state(rail, state, status);
  for (int p = 0; p < NUM_PHASES; p++)
    if (setup[rail].phases[p]) commands = {commands, $sformatf(" %0d %s", p, pwm_cmd[p].name())};
  $display("%s: rail %0d state %0d, RAMP_BUSY %0b, PGOOD %0b, vout %.4f V, reference %0d, DAC %0d, fall_hold %0b, phases%s",
           what, rail, state, status[STATUS_RAMP_BUSY], status[RANGE_STATUS_PGOOD], vout[rail],
           vref_probe[rail] >> REF_FRAC_W, dac_code[rail], dut.rail_if.fall_hold[rail], commands);
endtask

// From the soft-start entry to power good and the hold after it. Returns 0
// when a stage did not come, after reporting it.
task automatic range_to_pgood(int rail, real amps, string what, output bit reached,
                              output longint ss_bound, output longint ramp_bound,
                              output longint pgood_bound);
  ref_cfg_t cfg = dut.cfg_if.refc[rail];
  longint derived_bound;
  longint note_bound;
  longint limit;
  real band_worst = 0.0;
  longint off_target = 0;
  logic [31:0] status;
  int state;
  reached = 1'b0;

  // end of soft start against both bounds, on a paused update
  derived_bound = longint'(SAMPLE_DIV) *
      longint'(above_end_updates(range_entry_vref, dac_t'(setup[rail].boot_target),
                                 range_entry_volts, amps, cfg));
  note_bound = longint'(SAMPLE_DIV) *
      longint'(restart_above_note_updates(dac_t'(setup[rail].boot_target), cfg));
  ss_bound = (derived_bound < note_bound) ? derived_bound : note_bound;
  $display("%s: output %.4f V at the soft-start entry, reference %0d, end due within %0d cycles (%0d by the note)",
           what, range_entry_volts, range_entry_vref >> REF_FRAC_W, derived_bound, note_bound);
  limit = range_entry + 2 * note_bound + 64;
  while (range_regulate < 0 && ended_cycle() < limit) @(posedge clk);
  if (range_regulate < 0) begin
    range_show(rail, what);
    tb_error($sformatf("%s: no regulate entry within %0d cycles of soft start", what,
                       limit - range_entry));
    return;
  end
  edges.started(rail);
  $display("%s: regulate %0d cycles (%.2f us) after the entry, reference %0d + %0d/65536, sample %0d mV, vout %.4f V",
           what, range_regulate - range_entry,
           real'(range_regulate - range_entry) / CYCLES_PER_US, range_regulate_vref >> REF_FRAC_W,
           range_regulate_vref[REF_FRAC_W-1:0], int'(range_end_sample), range_regulate_volts);
  if (range_regulate - range_entry > ss_bound)
    tb_error($sformatf("%s: soft start took %0d cycles, bound %0d", what,
                       range_regulate - range_entry, ss_bound));
  if (range_regulate_vref == {dac_t'(setup[rail].boot_target), REF_FRAC_W'(0)} ||
      int'(range_end_sample) > RANGE_PAUSE_ERR)
    tb_error($sformatf("%s: soft start ended at reference %0d with sample %0d mV, not on a paused update",
                       what, range_regulate_vref >> REF_FRAC_W, int'(range_end_sample)));

  // ramp in regulate
  read_state(rail, state, status);
  if (!status[STATUS_RAMP_BUSY]) tb_error({what, ": RAMP_BUSY clear after the regulate entry"});
  ramp_bound = restart_range_ramp_bound(rail, range_regulate_vref, range_regulate_volts,
                                dut.cfg_if.refc[rail]);
  pgood_bound = restart_range_pgood_bound(ramp_bound, rail);
  $display("%s: ramp end due within %0d cycles (%.2f us) of regulate, power good within %0d (%.2f us)",
           what, ramp_bound, real'(ramp_bound) / CYCLES_PER_US, pgood_bound,
           real'(pgood_bound) / CYCLES_PER_US);
  while (restart_range_settled < 0 && ended_cycle() < range_regulate + ramp_bound) @(posedge clk);
  if (range_fall_hold != range_regulate + SAMPLE_DIV)
    tb_error($sformatf("%s: fall_hold rose %0d cycles after the regulate entry, expected %0d", what,
                       (range_fall_hold < 0) ? -1 : range_fall_hold - range_regulate, SAMPLE_DIV));
  if (restart_range_settled < 0) begin
    range_show(rail, $sformatf("%s, %.2f us after regulate", what,
                               real'(ended_cycle() - range_regulate) / CYCLES_PER_US));
    tb_error($sformatf("%s: the ramp did not end within %0d cycles of regulate (state %s, ramp_busy %0b, pgood %0b, vout %.4f V, phases LOW 0x%04x)",
                       what, ramp_bound, dut.rail_if.state[rail].name(),
                       dut.rail_if.ramp_busy[rail], pgood[rail], vout[rail], range_first_low));
    limit = range_regulate + pgood_bound;
    while (restart_range_settled < 0 && ended_cycle() < limit) @(posedge clk);
    range_show(rail, $sformatf("%s, %.2f us after regulate", what,
                               real'(ended_cycle() - range_regulate) / CYCLES_PER_US));
    if (restart_range_settled < 0) return;
  end
  $display("%s: settled %0d cycles (%.2f us) after regulate, reference %0d, lowest output %.4f V and phase current %.1f A before it, first LOW %0d cycles after regulate",
           what, restart_range_settled - range_regulate,
           real'(restart_range_settled - range_regulate) / CYCLES_PER_US, range_settled_vref >> REF_FRAC_W,
           range_lowest, range_lowest_phase,
           (range_low_at < 0) ? -1 : range_low_at - range_regulate);
  if (range_settled_vref != {dac_t'(setup[rail].boot_target), REF_FRAC_W'(0)})
    tb_error($sformatf("%s: settled with the reference at %0d, target %0d", what,
                       range_settled_vref >> REF_FRAC_W, setup[rail].boot_target));
  if (range_busy_early != 0)
    tb_error($sformatf("%s: ramp_busy low in %0d cycles before settled", what, range_busy_early));
  if (range_first_high != '0)
    tb_error($sformatf("%s: phases 0x%04x fired before resting LOW in regulate", what,
                       range_first_high));
  if (range_first_low == '0) tb_error({what, ": no phase rested LOW before the ramp ended"});

  // power good
  limit = range_regulate + 2 * pgood_bound;
  while (range_pgood < 0 && ended_cycle() < limit) @(posedge clk);
  if (range_pgood < 0) begin
    range_show(rail, what);
    tb_error($sformatf("%s: no power good within %0d cycles of regulate (bound %0d)", what,
                       limit - range_regulate, pgood_bound));
    return;
  end
  $display("%s: power good %0d cycles (%.2f us) after regulate, vout %.4f V, DAC %0d", what,
           range_pgood - range_regulate, real'(range_pgood - range_regulate) / CYCLES_PER_US,
           range_pgood_volts, range_pgood_dac);
  if (range_pgood - range_regulate > pgood_bound)
    tb_error($sformatf("%s: power good %0d cycles after regulate, bound %0d", what,
                       range_pgood - range_regulate, pgood_bound));
  if (range_pgood_volts * 1000.0 > real'(setup[rail].boot_target) * 0.5 + real'(pgood_band[rail]) ||
      range_pgood_volts * 1000.0 < real'(setup[rail].boot_target) * 0.5 - real'(pgood_band[rail]))
    tb_error($sformatf("%s: output %.4f V at power good, outside %0d mV of the boot target", what,
                       range_pgood_volts, pgood_band[rail]));

  // held from power good on
  limit = range_pgood + longint'(RANGE_HOLD_US * CYCLES_PER_US);
  while (ended_cycle() < limit) begin
    automatic real off_mv;
    @(posedge clk);
    off_mv = vout[rail] * 1000.0 - real'(setup[rail].boot_target) * 0.5;
    if (off_mv < 0.0) off_mv = -off_mv;
    if (off_mv > band_worst) band_worst = off_mv;
    if (int'(dac_code[rail]) != setup[rail].boot_target) off_target++;
  end
  $display("%s: output within %.2f mV of the boot target for %.0f us after power good", what,
           band_worst, RANGE_HOLD_US);
  if (band_worst > real'(pgood_band[rail]))
    tb_error($sformatf("%s: output %.2f mV from the boot target after power good, band %0d mV",
                       what, band_worst, pgood_band[rail]));
  if (off_target != 0)
    tb_error($sformatf("%s: DAC code off the boot target in %0d cycles after the ramp", what,
                       off_target));
  if (range_pgood_losses != 0 || !pgood[rail])
    tb_error($sformatf("%s: power good fell %0d times after its rise", what, range_pgood_losses));
  if (range_settled_count != 1 || range_busy_late != 0)
    tb_error($sformatf("%s: %0d settled pulses, ramp_busy high in %0d cycles after the first",
                       what, range_settled_count, range_busy_late));
  read_state(rail, state, status);
  if (state != int'(RAIL_REGULATE) || status[STATUS_RAMP_BUSY] || !status[RANGE_STATUS_PGOOD])
    tb_error($sformatf("%s: STATUS 0x%08x after power good, expected regulate with RAMP_BUSY clear and PGOOD set",
                       what, status));
  reached = 1'b1;
endtask

task automatic range_measure(string what, longint ss_bound, longint ramp_bound,
                             longint pgood_bound);
  $display("MEASURE %s: soft start %.2f us (bound %.2f), ramp end %.2f us after regulate (bound %.2f), power good %.2f us after regulate (bound %.2f), output %.4f V at power good",
           what, real'(range_regulate - range_entry) / CYCLES_PER_US,
           real'(ss_bound) / CYCLES_PER_US,
           real'(restart_range_settled - range_regulate) / CYCLES_PER_US,
           real'(ramp_bound) / CYCLES_PER_US,
           real'(range_pgood - range_regulate) / CYCLES_PER_US,
           real'(pgood_bound) / CYCLES_PER_US, range_pgood_volts);
endtask

// RESTART ON RAIL 0
// As top_restart_above at no load, on two phases with the range set. With
// latched set the over-voltage latches the rail, and a fault clear after
// 10 us restarts it.
task automatic range_restart_case(bit latched);
  string what = latched ? "range restart after a clear" : "range restart after a hiccup";
  longint port_cycle;
  longint decision;
  longint limit;
  longint cleared;
  longint ss_bound;
  longint ramp_bound;
  longint pgood_bound;
  logic [31:0] status;
  logic [31:0] stat;
  logic [31:0] count;
  logic [31:0] low;
  logic [31:0] high;
  bit reached;

  rail_used = 2'b01;
  setup[0].phases = RANGE_RAIL0_PHASES;
  setup[0].n_max = RANGE_COUNT;
  setup[0].slew = RESTART_RANGE_SLEW;
  setup[0].ss_slew = RESTART_RANGE_SS_SLEW;
  coefficients = range_note_set();
  prot_setup[0].latch_off = latched;
  prot_setup[0].ovp_low = 1'b0;
  prot_setup[0].retries = RESTART_ABOVE_RETRIES;
  prot_setup[0].hiccup_time = RESTART_HICCUP;
  bring_up(400.0);
  order_enable   = rail_used;
  strict_changes = 1'b1;

  // regulation at 0.95 V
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
    tb_error($sformatf("%s: DAC code %0d before the fault, target %0d", what, dac_code[0],
                       RESTART_ABOVE_TARGET));
  check_regulation(2'b01, 10.0, RESTART_BAND_MV, {what, ", before the fault"});
  range_stat(0, 0, 1'b0, 0, 0, {what, ", before the fault"});
  if (!pgood[0]) tb_error({what, ": no power good before the fault"});

  // one full-scale sample
  release_loop_checks(0);
  slew_from_state[0] = 1'b1;
  faults_expected = 1'b1;
  exempt |= setup[0].phases;
  range_arm(0);
  inject_sample(0, RESTART_ABOVE_SAMPLE_MV, port_cycle);
  if (int'(err_data[0]) != -256)
    tb_error($sformatf("%s: injected sample %0d mV, expected -256", what, int'(err_data[0])));
  decision = port_cycle + 2;
  limit = ended_cycle() + 64;
  while (range_fall < 0 && ended_cycle() < limit) @(posedge clk);
  if (range_fall != decision + 1)
    tb_error($sformatf("%s: run fell in cycle %0d, the sample at %0d gives %0d", what, range_fall,
                       port_cycle, decision + 1));
  if (restart_range_pgood_fall != port_cycle + 3)
    tb_error($sformatf("%s: pgood fell in cycle %0d, expected %0d", what, restart_range_pgood_fall,
                       port_cycle + 3));
  cycles(8);
  if (!alert_oe) tb_error({what, ": alert_oe low after the shutdown"});
  exempt &= ~setup[0].phases;

  // restart by the hiccup timer or by a clear of the latch
  if (latched) begin
    range_stat(0, int'(FAULT_OVP), 1'b1, 0, RESTART_ABOVE_FLAGS, {what, ", latched"});
    run_us(RANGE_CLEAR_AFTER_US);
    if (range_run >= 0) tb_error({what, ": the latched rail ran again before the clear"});
    edges.start(0, edge_config(0));
    clear_faults(0);
    cleared = (apb.completion_ps - CLOCK_OFFSET_PS) / CLOCK_PERIOD_PS - 1;
    limit = cleared + 64;
    while (range_run < 0 && ended_cycle() < limit) @(posedge clk);
    if (range_run < 0) begin
      range_show(0, what);
      tb_error({what, ": the rail did not restart after the fault clear"});
      return;
    end

    // The clear strobe is high in the access cycle or in the completion cycle
    // c of the write, and the rail then runs three cycles later, as after the
    // fall of shutdown at the end of an off time.
    $display("%s: run rose %0d cycles after the completion of the clear", what,
             range_run - cleared);
    if (range_run < cleared + 2 || range_run > cleared + 3)
      tb_error($sformatf("%s: run rose %0d cycles after the clear completed, expected 2 or 3",
                         what, range_run - cleared));
  end else begin
    edges.start(0, edge_config(0));
    limit = decision + RESTART_ABOVE_RUN_AFTER + 64;
    while (range_run < 0 && ended_cycle() < limit) @(posedge clk);
    if (range_run < 0) begin
      tb_error({what, ": the rail did not restart after the off time"});
      return;
    end
    if (range_run != decision + RESTART_ABOVE_RUN_AFTER)
      tb_error($sformatf("%s: run rose in cycle %0d, the decision at %0d gives %0d", what,
                         range_run, decision, decision + RESTART_ABOVE_RUN_AFTER));
  end
  rail_timed[0] = 1'b1;
  if (range_entry != range_run)
    tb_error($sformatf("%s: soft start from cycle %0d, run from %0d", what, range_entry, range_run));
  if (range_driven != 0)
    tb_error($sformatf("%s: a phase of rail 0 left TRI in %0d cycles while the rail was down", what,
                       range_driven));
  if (latched) begin
    range_stat(0, 0, 1'b0, 0, 0, {what, ", in soft start"});
    if (alert_oe) tb_error({what, ": alert_oe still asserted after the fault clear"});
  end else begin
    range_stat(0, int'(FAULT_OVP), 1'b0, 1, RESTART_ABOVE_FLAGS, {what, ", in soft start"});
    if (!alert_oe) tb_error({what, ": alert_oe low in soft start"});
  end
  $display("%s: output %.4f V at run", what, range_run_volts);
  if (range_run_volts * 1000.0 < real'(setup[0].boot_target) * 0.5 + RANGE_RESUME_MV + 1.0)
    tb_error($sformatf("%s: output %.4f V at run, too close to the boot target for a paused end",
                       what, range_run_volts));

  range_to_pgood(0, 0.0, what, reached, ss_bound, ramp_bound, pgood_bound);
  if (!reached) return;
  order_enable[0] = 1'b1;
  strict_changes = 1'b1;

  // status, log and clear
  if (latched) range_stat(0, 0, 1'b0, 0, 0, {what, ", after power good"});
  else range_stat(0, int'(FAULT_OVP), 1'b0, 0, RESTART_ABOVE_FLAGS, {what, ", after power good"});
  rd(REG_LOG_COUNT, count);
  rd(REG_LOG_LO, low);
  rd(REG_LOG_HI, high);
  if (int'(count[4:0]) == 1 &&
      ({high, low[31:16]} != 48'(decision - reset_end_cycle) || low[15:4] != '0))
    tb_error($sformatf("%s: log entry 0x%08x%08x, expected OVP of rail 0 at time %0d", what, high,
                       low, decision - reset_end_cycle));
  expect_log('{int'(FAULT_OVP)}, '{0}, what);
  if (!latched) begin
    clear_faults(0);
    cycles(4);
    if (alert_oe) tb_error({what, ": alert_oe still asserted after the fault clear"});
  end

  // nothing after the restart
  run_us(10.0);
  range_stat(0, 0, 1'b0, 0, 0, {what, ", at the end"});
  check_regulation(2'b01, 10.0, real'(pgood_band[0]), {what, ", after the restart"});
  if (range_rises != 1 || range_falls != 1)
    tb_error($sformatf("%s: run fell %0d and rose %0d times, one shutdown expected", what,
                       range_falls, range_rises));
  range_measure(what, ss_bound, ramp_bound, pgood_bound);
endtask

task automatic test_restart_range_hiccup();
  range_restart_case(1'b0);
endtask

task automatic test_restart_range_clear();
  range_restart_case(1'b1);
endtask

// RAIL 1 AFTER ITS WAIT
// Rail 0 starts from 0 V on eight phases with the eight-phase set. Rail 1,
// charged to 0.95 V, is enabled first with seq_after set and the range set on
// two phases, and leaves wait seq_delay x 256 + 1 cycles after the first
// cycle of pgood[0] (Sense, reference and phase table, Sequencing).
task automatic test_start_range_rail1();
  string what = "rail 1 range start above boot";
  longint due;
  longint limit;
  longint ss_bound;
  longint ramp_bound;
  longint pgood_bound;
  logic [31:0] status;
  logic [31:0] count;
  int state;
  bit reached;

  if (!RAIL1_EN) begin
    tb_error({what, ": the build has no rail 1"});
    return;
  end
  rail_used = 2'b11;
  setup[1].phases = RANGE_RAIL1_PHASES;
  setup[1].n_max = RANGE_COUNT;
  setup[1].slew = RESTART_RANGE_SLEW;
  setup[1].ss_slew = RESTART_RANGE_SS_SLEW;
  configure_plant();
  update_checker_settings();
  for (int r = 0; r < NUM_RAILS; r++) slew_code[r] = SLEW_MAX;
  plant.preset(1, ABOVE_VOLTS, 0.0);
  apply_reset(20);
  range_arm(1);
  assign_phases();
  for (int r = 0; r < NUM_RAILS; r++) begin
    automatic coefficients_t bank_set = (r == 1) ? range_note_set() : coefficients;
    program_rail(r);
    if (r == 1) wr(rail_reg(1, R_REF_SEQ), 32'(ABOVE_SEQ_DELAY) | (32'b1 << 16) | (32'd8 << 20));
    load_bank(r, 1, bank_set);
    wr(rail_reg(r, R_CMD), (32'b1 << CMD_COMMIT) | (32'b1 << CMD_SWAP));
    bank_active[r] = 1'b1;
  end
  for (int r = 0; r < NUM_RAILS; r++) begin
    wait_not_pending(r);
    load_bank(r, 0, (r == 1) ? range_note_set() : coefficients);
  end

  // tracking of the charged output
  while (ended_cycle() < reset_end_cycle + ABOVE_TRACK_CYCLES) @(posedge clk);
  if (!vin_known) tb_error({what, ": Vin not known at the enable"});
  $display("%s: vout %.4f V, DAC %0d before the enable", what, vout[1], dac_code[1]);
  if (real'(dac_code[1]) * 0.5 < vout[1] * 1000.0 - ABOVE_TRACK_MV ||
      real'(dac_code[1]) * 0.5 > vout[1] * 1000.0 + ABOVE_TRACK_MV)
    tb_error($sformatf("%s: DAC code %0d does not track the output %.4f V", what, dac_code[1],
                       vout[1]));

  // rail 1 waits, rail 0 starts
  slew_from_state = 2'b11;
  protection.stopping[1] = 1'b0;
  rail_timed[1] = 1'b1;
  wr(rail_reg(1, R_CTRL), 32'b1);
  cycles(16);
  read_state(1, state, status);
  if (state != int'(RAIL_WAIT))
    tb_error($sformatf("%s: rail 1 in state %0d after its enable, expected wait", what, state));
  rail_timed[0] = 1'b1;
  enable_rail(0);
  wait_regulate(0, 300.0);
  edges.started(0);
  order_enable[0] = 1'b1;

  // rail 1 leaves wait on time
  limit = ended_cycle() + longint'(100.0 * CYCLES_PER_US);
  while ((range_pgood0 < 0 || range_entry < 0) && ended_cycle() < limit) @(posedge clk);
  if (range_entry < 0) begin
    range_show(1, what);
    tb_error($sformatf("%s: rail 1 did not enter soft start (pgood[0] from cycle %0d)", what,
                       range_pgood0));
    return;
  end
  due = range_pgood0 + 256 * ABOVE_SEQ_DELAY + 1;
  $display("%s: rail 1 soft start in cycle %0d, due %0d (pgood[0] at %0d), output %.4f V", what,
           range_entry, due, range_pgood0, range_entry_volts);
  if (range_entry != due)
    tb_error($sformatf("%s: rail 1 soft start in cycle %0d, expected %0d", what, range_entry, due));
  if (range_wait_breaks != 0)
    tb_error($sformatf("%s: rail 1 left wait in %0d cycles before its soft start", what,
                       range_wait_breaks));
  if (range_run != range_entry)
    tb_error($sformatf("%s: rail 1 run from cycle %0d, soft start from %0d", what, range_run,
                       range_entry));

  range_to_pgood(1, 0.0, what, reached, ss_bound, ramp_bound, pgood_bound);
  if (!reached) return;
  order_enable[1] = 1'b1;
  strict_changes  = 1'b1;

  // no fault on either rail
  run_us(10.0);
  for (int r = 0; r < NUM_RAILS; r++) begin
    range_stat(r, 0, 1'b0, 0, 0, {what, ", at the end"});
    if (!pgood[r]) tb_error($sformatf("%s: pgood[%0d] low at the end", what, r));
  end
  rd(REG_LOG_COUNT, count);
  if (count[4:0] != 5'd0) tb_error($sformatf("%s: %0d log entries", what, count[4:0]));
  check_regulation(2'b11, 10.0, real'(pgood_band[1]), {what, ", at the end"});
  if (range_rises != 1 || range_falls != 0)
    tb_error($sformatf("%s: rail 1 run rose %0d and fell %0d times", what, range_rises,
                       range_falls));
  range_measure(what, ss_bound, ramp_bound, pgood_bound);
endtask

`VGV_TEST(restart_range_hiccup)
`VGV_TEST(restart_range_clear)
`VGV_TEST(start_range_rail1)
