// REST AT A SKIPPED PULSE IN FORCED CCM
// Rail 0 alone on its eight phases. Bounds that the notes do not give are
// derived in the test plan (Tests).
localparam int SKIP_LOW_TARGET = 1200;  // 0.6 V
localparam int SKIP_HIGH_TARGET = 2000;  // 1.0 V
localparam int SKIP_MIN_ON = 36;  // cycles
localparam int SKIP_SLEW = 50;  // mV/us, the highest code
localparam int SKIP_OVP_LEVEL = 2400;  // 1.2 V
localparam int SKIP_UVP_LEVEL = 800;  // 0.4 V
localparam real SKIP_MARGIN_US = 20.0;
localparam real SKIP_SETTLE_US = 30.0;  // power good or settled to the next write
localparam real SKIP_OFFSET_AT_US = 20.0;
localparam real SKIP_WINDOW_US = 10.0;
localparam real SKIP_AFTER_PGOOD_US = 20.0;
localparam real SKIP_REGULATE_US = 100.0;
localparam int SKIP_SLOT_SLACK = 4;  // cycles a leading edge may wait past its slot

// PIN MONITOR
// The rail state comes from the probes and is delayed by two cycles, the
// requested state and the gate register, so that it lines up with the pins.
// A rest is the time between two HIGH runs of a phase. The rules it is held
// to are in Modulator and output stage (Off states, Output stage).
bit skip_watch = 1'b0;

// Figures of the run
longint skip_ccm_periods;  // skipped periods in forced CCM of phases that have fired
longint skip_rests;  // rests of fired phases checked in forced CCM
longint skip_low_cycles;  // LOW cycles inside them
longint skip_tri_to_low;  // TRI rests from before forced CCM that a skip turned LOW
longint skip_violations;
longint skip_ccm_start;  // first pin cycle of the last stretch of forced CCM, -1 outside it
longint skip_first_ccm;  // first pin cycle of forced CCM after reset
int skip_fired_early;  // phases whose first pulse came before forced CCM

// Per phase
bit skip_fired[NUM_PHASES];  // HIGH seen since run rose
longint skip_first_high[NUM_PHASES];
pwm_cmd_e skip_command[NUM_PHASES];
longint skip_since[NUM_PHASES];  // first cycle of the present command
bit skip_after_high[NUM_PHASES];  // the present run follows a HIGH run
bit skip_flagged[NUM_PHASES];  // the present run has been reported
longint skip_rest_start[NUM_PHASES];  // first cycle after the last HIGH run
longint skip_rest_low[NUM_PHASES];
longint skip_lead[NUM_PHASES];  // leading edge at the modulator of the last pulse
int skip_slots[NUM_PHASES];  // periods after it with no pulse

function automatic void skip_report(string message);
  skip_violations++;
  tb_error(message);
endfunction

function automatic void skip_clear_phase(int phase);
  skip_fired[phase] = 1'b0;
  skip_first_high[phase] = -1;
  skip_command[phase] = PWM_TRI;
  skip_since[phase] = 0;
  skip_after_high[phase] = 1'b0;
  skip_flagged[phase] = 1'b0;
  skip_rest_start[phase] = -1;
  skip_rest_low[phase] = 0;
  skip_lead[phase] = -1;
  skip_slots[phase] = 0;
endfunction

function automatic void skip_clear();
  skip_ccm_periods = 0;
  skip_rests = 0;
  skip_low_cycles = 0;
  skip_tri_to_low = 0;
  skip_violations = 0;
  skip_ccm_start = -1;
  skip_first_ccm = -1;
  skip_fired_early = 0;
  for (int p = 0; p < NUM_PHASES; p++) skip_clear_phase(p);
endfunction

// TRI cycles at the pins around a HIGH run (Output stage, Normal operation).
// The low side follows the turn-off of the high side within
// ceil(dead_fall / 32) cycles, and the high side follows the TRI of a leading
// edge after ceil((dead_rise - 31) / 32) cycles, at least one.
function automatic int skip_fall_cycles();
  return (setup[0].dead_fall + 31) / 32;
endfunction

function automatic int skip_rise_cycles();
  return (setup[0].dead_rise < 64) ? 1 : setup[0].dead_rise / 32;
endfunction

// Last TRI cycle allowed in forced CCM for the present run of a fired phase.
// A run that began before forced CCM is a diode-emulation rest, which lasts
// until the first crossing in forced CCM, at most a period later, fires or
// is skipped. Any other run is a dead time.
function automatic longint skip_tri_deadline(int phase);
  if (skip_since[phase] < skip_ccm_start)
    return skip_ccm_start + longint'(setup[0].period) + skip_rise_cycles() + SKIP_SLOT_SLACK;
  return skip_since[phase] - 1 + (skip_after_high[phase] ? skip_fall_cycles() + skip_rise_cycles() :
                                  skip_rise_cycles());
endfunction

// End of a run of the old command in cycle now - 1, with the next command in now
function automatic void skip_close_run(int phase, pwm_cmd_e next, longint now);
  longint length = now - skip_since[phase];
  bit in_ccm = skip_ccm_start >= 0;
  bit began_in_ccm = in_ccm && skip_since[phase] >= skip_ccm_start;

  if (skip_command[phase] == PWM_TRI && skip_fired[phase] && began_in_ccm && !skip_flagged[phase]) begin
    automatic int allowed = 0;
    if (skip_after_high[phase])
      allowed = (next == PWM_LOW) ? skip_fall_cycles() : skip_fall_cycles() + skip_rise_cycles();
    else if (next == PWM_HIGH) allowed = skip_rise_cycles();
    if (length > longint'(allowed))
      skip_report($sformatf(
                  "phase %0d TRI for %0d cycles before %s in forced CCM from cycle %0d, at most %0d allowed",
                  phase,
                  length,
                  next.name(),
                  skip_since[phase],
                  allowed
                  ));
  end
  if (skip_command[phase] == PWM_TRI && skip_fired[phase] && in_ccm && !began_in_ccm &&
      !skip_after_high[phase] && next == PWM_LOW)
    skip_tri_to_low++;

  // a rest of a fired phase ends at the next HIGH
  if (next == PWM_HIGH && skip_rest_start[phase] >= 0 && in_ccm &&
      skip_rest_start[phase] >= skip_ccm_start) begin
    skip_rests++;
    skip_low_cycles += skip_rest_low[phase];
  end
endfunction

initial begin
  logic [1:0] ccm_delay = '0;
  logic [1:0] run_delay = '0;
  logic [1:0] de_delay = '0;
  bit light_applied = 1'b0;
  longint de_start = -1;
  skip_clear();
  forever begin
    automatic longint now;
    automatic logic   ccm;
    automatic logic   run;
    automatic logic   de;
    automatic logic   regulating;
    @(posedge clk);
    now = ended_cycle();
    if (!rst_n || !skip_watch) begin
      skip_clear();
      ccm_delay = '0;
      run_delay = '0;
      de_delay = '0;
      light_applied = 1'b0;
      de_start = -1;
      continue;
    end

    // rail state at the pins
    ccm = ccm_delay[1];
    run = run_delay[1];
    de = de_delay[1];
    regulating = dut.rail_if.run[0] && dut.rail_if.state[0] == RAIL_REGULATE;
    ccm_delay = {ccm_delay[0], regulating && dut.rail_if.ss_done[0] && !light_applied};
    run_delay = {run_delay[0], dut.rail_if.run[0]};
    de_delay = {de_delay[0], dut.rail_if.run[0] && (!dut.rail_if.ss_done[0] || light_applied)};
    if (dut.table_if.ack[0] && dut.table_if.req[0]) light_applied = dut.table_if.light[0];
    if (!ccm) skip_ccm_start = -1;
    else if (skip_ccm_start < 0) begin
      skip_ccm_start = now;
      if (skip_first_ccm < 0) skip_first_ccm = now;
    end
    if (!de) de_start = -1;
    else if (de_start < 0) de_start = now;

    for (int p = 0; p < NUM_PHASES; p++) begin
      automatic pwm_cmd_e command = pwm_cmd[p];
      if (!setup[0].phases[p]) continue;

      // rail off, every phase TRI (Run and enable)
      if (!run) begin
        if (command != PWM_TRI)
          skip_report($sformatf(
                      "phase %0d %s in cycle %0d with the rail off", p, command.name(), now));
        skip_clear_phase(p);
        skip_command[p] = command;
        skip_since[p]   = now;
        continue;
      end

      if (command != skip_command[p]) begin
        skip_close_run(p, command, now);
        skip_after_high[p] = skip_command[p] == PWM_HIGH;
        if (skip_command[p] == PWM_HIGH) begin
          skip_rest_start[p] = now;
          skip_rest_low[p]   = 0;
        end
        skip_command[p] = command;
        skip_since[p]   = now;
        skip_flagged[p] = 1'b0;
        if (command == PWM_HIGH) begin
          if (!skip_fired[p]) begin
            skip_first_high[p] = now;
            if (!ccm) skip_fired_early++;
          end
          skip_fired[p] = 1'b1;
          skip_lead[p] = now - 1 - skip_rise_cycles();
          skip_slots[p] = 0;
          skip_rest_start[p] = -1;
        end
      end
      if (command == PWM_LOW) skip_rest_low[p]++;

      // Before its first pulse a phase rests TRI, in soft start because
      // diode emulation holds it there and in forced CCM because only a
      // phase that has fired rests LOW at a skip (Off states).
      if (!skip_fired[p] && command == PWM_LOW && !skip_flagged[p]) begin
        skip_report($sformatf(
                    "phase %0d LOW in cycle %0d before its first pulse (%s)",
                    p,
                    now,
                    ccm ? "forced CCM" : "diode emulation"
                    ));
        skip_flagged[p] = 1'b1;
      end

      // A fired phase rests LOW in forced CCM, through skipped periods too
      // (Off states), so TRI is only a dead time or a rest carried over from
      // diode emulation up to its first crossing in forced CCM.
      if (ccm && skip_fired[p] && command == PWM_TRI && !skip_flagged[p] && now > skip_tri_deadline(
              p
          )) begin
        skip_report($sformatf(
                    "phase %0d rests TRI in forced CCM from cycle %0d to %0d", p, skip_since[p], now
                    ));
        skip_flagged[p] = 1'b1;
      end

      // In diode emulation a LOW rest ends at T + D or at the next skipped
      // leading edge, and a LOW rest carried in from forced CCM ends at the
      // next leading edge, so none outlasts a period.
      if (de && command == PWM_LOW && !skip_flagged[p] &&
          now > ((skip_since[p] > de_start) ? skip_since[p] : de_start) +
          longint'(setup[0].period) + SKIP_SLOT_SLACK) begin
        skip_report($sformatf(
                    "phase %0d LOW in diode emulation from cycle %0d to %0d", p, skip_since[p], now
                    ));
        skip_flagged[p] = 1'b1;
      end

      // skipped periods
      if (skip_lead[p] >= 0 && command != PWM_HIGH) begin
        automatic
        longint
        slot = skip_lead[p] + longint'(setup[0].period) * longint'(skip_slots[p] + 1);
        if (now > slot + 1 + skip_rise_cycles() + SKIP_SLOT_SLACK) begin
          if (ccm && skip_ccm_start >= 0 && slot + 2 >= skip_ccm_start) skip_ccm_periods++;
          skip_slots[p]++;
        end
      end
    end
  end
end

// Phases with no pulse in the first period of forced CCM, which stayed TRI
// through a skipped crossing there before their first pulse
function automatic int skip_late_phases();
  int count = 0;
  if (skip_first_ccm < 0) return 0;
  for (int p = 0; p < NUM_PHASES; p++) begin
    if (!setup[0].phases[p]) continue;
    if (skip_first_high[p] < 0 || skip_first_high[p] > skip_first_ccm + longint'(setup[0].period) +
        skip_rise_cycles() + SKIP_SLOT_SLACK)
      count++;
  end
  return count;
endfunction

function automatic void skip_print(string what);
  $display(
      "%s: %0d skipped periods in forced CCM, %0d rests checked with %0d LOW cycles, %0d diode-emulation rests turned LOW at a skip, %0d phases fired before forced CCM, %0d phases TRI through a skip before their first pulse, %0d pin violations",
      what, skip_ccm_periods, skip_rests, skip_low_cycles, skip_tri_to_low, skip_fired_early,
      skip_late_phases(), skip_violations);
endfunction

// FALLING TARGET IN FORCED CCM
// Rail events while a ramp is watched
bit skip_ramp_watch = 1'b0;
longint skip_shutdown;
longint skip_left_regulate;
longint skip_pgood_fall;
real skip_lowest;

always @(posedge clk)
  if (skip_ramp_watch) begin
    if (dut.safe_if.shutdown[0] && skip_shutdown < 0) skip_shutdown = ended_cycle();
    if (dut.rail_if.state[0] != RAIL_REGULATE && skip_left_regulate < 0)
      skip_left_regulate = ended_cycle();
    if (!pgood[0] && skip_pgood_fall < 0) skip_pgood_fall = ended_cycle();
    if (vout[0] < skip_lowest) skip_lowest = vout[0];
  end

// TARGET write from one level to another, and the cycles from the write to
// settled (the cycle before fvid_alert_oe rises), or -1
task automatic skip_ramp(string what, int from, int target, output longint settled);
  longint bound = longint'((real'((from > target) ? from - target : target - from) * 0.5 /
                            real'(SKIP_SLEW) + SKIP_MARGIN_US) * CYCLES_PER_US);
  longint write;
  longint limit;
  logic [15:0] data;

  // release the alert of the last ramp
  fvid_frame(0, FVID_CLEAR_ALERT, 16'h0, FVID_ACK, data);
  cycles(4);
  if (fvid_alert_oe) tb_error({what, ": fast-VID alert still pulled after CLEAR_ALERT"});

  write   = ended_cycle();
  settled = -1;
  wr(rail_reg(0, R_TARGET), 32'(target));
  limit = write + 2 * bound;
  while (ended_cycle() < limit && settled < 0) begin
    @(posedge clk);
    if (fvid_alert_oe) settled = ended_cycle() - 1 - write;
  end
  $display("%s: settled %.2f us after the write of %0d (bound %.2f us), DAC %0d", what,
           (settled < 0) ? -1.0 : real'(settled) / CYCLES_PER_US, target,
           real'(bound) / CYCLES_PER_US, dac_code[0]);
  if (settled < 0 || settled > bound)
    tb_error($sformatf(
             "%s: settled not seen within %.2f us of the TARGET write of %0d (DAC %0d, reference %0d, vout %.4f V)",
             what,
             real'(bound) / CYCLES_PER_US,
             target,
             dac_code[0],
             vref_probe[0] >> REF_FRAC_W,
             vout[0]
             ));
  else if (int'(dac_code[0]) != target)
    tb_error($sformatf("%s: DAC code %0d at settled, expected %0d", what, dac_code[0], target));
endtask

// MIN_ON is raised to 36 cycles, so the shortest pulse puts 12 V on the
// switch node for 36 of 640 cycles, 0.675 V on average. That is above 0.6 V
// and below 1.0 V, so the rail skips pulses in forced CCM at 0.6 V and at
// the end of a fall to it, and not at 1.0 V. The rail starts at 0.6 V, where
// the regulate preload (the duty 0.6 / 12, 32 cycles) is below the minimum
// too, so the first crossing of each phase in forced CCM is skipped while
// it still rests TRI from diode emulation.
task automatic test_ccm_skip_low();
  string what = "falling target in forced CCM";
  real bound_us = real'(SKIP_HIGH_TARGET - SKIP_LOW_TARGET) * 0.5 / real'(SKIP_SLEW) +
      SKIP_MARGIN_US;
  longint up_settled;
  longint settled;
  longint periods_before;
  longint rests_before;
  longint low_before;
  longint start;
  real window_low_mv = 1.0e9;
  real window_high_mv = -1.0e9;
  logic [31:0] word;
  bit seen;

  rail_used = 2'b01;
  setup[0].boot_target = SKIP_LOW_TARGET;
  setup[0].min_on = SKIP_MIN_ON;
  setup[0].slew = SKIP_SLEW;
  prot_setup[0].ovp_level = SKIP_OVP_LEVEL;
  prot_setup[0].uvp_level = SKIP_UVP_LEVEL;
  skip_watch = 1'b1;
  bring_up();
  wait_pgood(0, 20.0, seen);
  if (!seen) begin
    tb_error({what, ": pgood[0] did not rise after regulate entry"});
    return;
  end
  pins.allow_skips[0] = 1'b1;
  order_enable[0] = 1'b1;
  run_us(SKIP_SETTLE_US);
  skip_print({what, ", at 0.6 V after soft start"});
  if (skip_tri_to_low == 0)
    tb_error({what, ": no rest from diode emulation turned LOW at a skip after soft start"});

  // up to 1.0 V
  skip_shutdown = -1;
  skip_left_regulate = -1;
  skip_pgood_fall = -1;
  skip_lowest = vout[0];
  skip_ramp_watch = 1'b1;
  skip_ramp({what, ", rise"}, SKIP_LOW_TARGET, SKIP_HIGH_TARGET, up_settled);
  run_us(SKIP_SETTLE_US);

  // the fall, then 20 us after settled and a window
  periods_before = skip_ccm_periods;
  rests_before = skip_rests;
  low_before = skip_low_cycles;
  slew.largest_step[0] = 0;
  skip_lowest = vout[0];
  start = ended_cycle();
  skip_ramp(what, SKIP_HIGH_TARGET, SKIP_LOW_TARGET, settled);
  if (settled >= 0) begin
    while (ended_cycle() < start + settled + longint'(SKIP_OFFSET_AT_US * CYCLES_PER_US))
    @(posedge clk);
    repeat (int'(SKIP_WINDOW_US * CYCLES_PER_US)) begin
      automatic real off_mv;
      @(posedge clk);
      off_mv = (vout[0] - real'(dac_code[0]) * 0.5e-3) * 1000.0;
      if (off_mv < window_low_mv) window_low_mv = off_mv;
      if (off_mv > window_high_mv) window_high_mv = off_mv;
    end
  end
  skip_ramp_watch = 1'b0;

  // figures
  skip_print(what);
  $display(
      "%s: lowest output %.4f V after the fall, %.2f to %.2f mV from the DAC code from settled + %.0f us, pgood fell %s",
      what, skip_lowest, window_low_mv, window_high_mv, SKIP_OFFSET_AT_US,
      (skip_pgood_fall < 0) ? string'("never") : $sformatf("in cycle %0d (fall written in %0d)",
                                                           skip_pgood_fall, start));
  $display(
      "MEASURE ccm skip low: %0d skipped periods after the write, %0d rests checked LOW (%0d LOW cycles), settled %.2f us (bound %.2f), lowest vout %.4f V, %.2f to %.2f mV from the DAC code at settled + %.0f us, %0d diode-emulation rests turned LOW at a skip",
      skip_ccm_periods - periods_before, skip_rests - rests_before, skip_low_cycles - low_before,
      (settled < 0) ? -1.0 : real'(settled) / CYCLES_PER_US, bound_us, skip_lowest, window_low_mv,
      window_high_mv, SKIP_OFFSET_AT_US, skip_tri_to_low);

  // the case was made
  if (skip_ccm_periods - periods_before == 0)
    tb_error({
             what,
             ": no skipped period in forced CCM after the write, so the rest at a skip was not exercised"
             });
  if (skip_rests - rests_before == 0)
    tb_error({what, ": no rest checked in forced CCM after the write"});

  // the end of the ramp
  if (int'(dac_code[0]) != SKIP_LOW_TARGET)
    tb_error($sformatf(
             "%s: DAC code %0d at the end, expected %0d", what, dac_code[0], SKIP_LOW_TARGET));
  if (settled >= 0 && (window_low_mv < -real'(pgood_band[0]) ||
                       window_high_mv > real'(pgood_band[0])))
    tb_error($sformatf(
             "%s: output %.2f to %.2f mV from the DAC code from %.0f us after settled, band %0d mV",
             what,
             window_low_mv,
             window_high_mv,
             SKIP_OFFSET_AT_US,
             pgood_band[0]
             ));
  if (slew.largest_step[0] > longint'(SKIP_SLEW) * SLEW_UNIT)
    tb_error($sformatf(
             "%s: reference step %0d above one slew step of %0d",
             what,
             slew.largest_step[0],
             SKIP_SLEW * SLEW_UNIT
             ));

  // protection and power good, over both ramps
  read_prot_stat(0, word);
  if (word != '0) tb_error($sformatf("%s: PROT_STAT 0x%08x after the fall", what, word));
  if (skip_shutdown >= 0)
    tb_error($sformatf("%s: rail 0 shut down in cycle %0d", what, skip_shutdown));
  if (skip_left_regulate >= 0)
    tb_error($sformatf("%s: rail 0 left regulate in cycle %0d", what, skip_left_regulate));
  if (!pgood[0]) tb_error({what, ": pgood[0] low at the end"});
  skip_watch = 1'b0;
endtask

// START ABOVE THE BOOT TARGET, AT THE PINS
// The start of top_start_above_boot. Soft start ends on a paused update,
// after which the PD answer keeps every on-time below the minimum for about
// 2.2 us, more than a period, so every phase meets a skipped crossing in
// forced CCM. A phase that has not fired must stay TRI there, and one that
// pulsed in soft start and rests TRI must turn LOW.
task automatic test_ccm_skip_prebias();
  string what = "forced CCM after a start above boot";
  longint limit;
  longint pgood_bound;
  logic [31:0] stat;

  skip_watch = 1'b1;
  above_start(1'b0, what);

  // regulate on a paused update
  limit = ended_cycle() + longint'(SKIP_REGULATE_US * CYCLES_PER_US);
  while (above_regulate < 0 && ended_cycle() < limit) @(posedge clk);
  if (above_regulate < 0) begin
    tb_error($sformatf("%s: rail 0 not in regulate %.0f us after the enable", what, SKIP_REGULATE_US
             ));
    return;
  end
  edges.started(0);
  if (!above_end_paused)
    tb_error({what, ": soft start ended at the target, so no skip followed the regulate entry"});

  // power good, within the bound of top_start_above_boot
  pgood_bound = above_pgood_bound(above_regulate_vref, dac_t'(setup[0].boot_target), above_cfg);
  limit = above_regulate + pgood_bound;
  while (!pgood[0] && ended_cycle() < limit) @(posedge clk);
  if (!pgood[0]) begin
    tb_error($sformatf("%s: no power good within %0d cycles of regulate", what, pgood_bound));
    return;
  end
  $display("%s: power good %0d cycles after regulate (bound %0d), vout %.4f V", what,
           ended_cycle() - above_regulate, pgood_bound, vout[0]);
  run_us(SKIP_AFTER_PGOOD_US);

  // figures
  skip_print(what);
  $display(
      "MEASURE ccm skip prebias: %0d phases fired in soft start, %0d rests turned LOW at a skip, %0d phases TRI through a skip before their first pulse, %0d skipped periods in forced CCM, %0d rests checked LOW",
      skip_fired_early, skip_tri_to_low, skip_late_phases(), skip_ccm_periods, skip_rests);

  // the case was made
  if (skip_late_phases() + skip_tri_to_low == 0)
    tb_error({what, ": no phase met a skipped crossing in forced CCM in TRI"});
  if (skip_rests == 0) tb_error({what, ": no rest checked in forced CCM"});

  // protection and power good
  read_prot_stat(0, stat);
  if (stat != '0) tb_error($sformatf("%s: PROT_STAT 0x%08x", what, stat));
  if (above_shutdowns != 0)
    tb_error($sformatf("%s: rail 0 shut down in %0d cycles", what, above_shutdowns));
  if (!pgood[0]) tb_error({what, ": pgood[0] low at the end"});
  skip_watch = 1'b0;
endtask

`VGV_TEST(ccm_skip_low)
`VGV_TEST(ccm_skip_prebias)
