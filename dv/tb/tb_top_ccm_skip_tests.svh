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
localparam int SKIP_UPDATE_CYCLES = 8;  // reference updates, one per error sample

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
int skip_fired_early;  // phases whose first pulse came before forced CCM
int skip_tri_skips;  // phases TRI through a skip in forced CCM before their first pulse
int skip_hold_lows;  // phases that had not fired, rested LOW at a skip under fall_hold
longint skip_hold_delay_min;  // cycles from such a skip to LOW at the pins
longint skip_hold_delay_max;
longint skip_ccm_rise;  // first cycle of forced CCM at the modulator
longint skip_hold_rise;  // first cycle of fall_hold at the modulator

// Per phase
bit skip_fired[NUM_PHASES];  // HIGH seen since run rose
pwm_cmd_e skip_command[NUM_PHASES];
longint skip_since[NUM_PHASES];  // first cycle of the present command
bit skip_after_high[NUM_PHASES];  // the present run follows a HIGH run
bit skip_after_low[NUM_PHASES];  // the present run follows a LOW run
bit skip_flagged[NUM_PHASES];  // the present run has been reported
longint skip_rest_start[NUM_PHASES];  // first cycle after the last HIGH run
longint skip_rest_low[NUM_PHASES];
longint skip_lead[NUM_PHASES];  // leading edge at the modulator of the last pulse
int skip_slots[NUM_PHASES];  // periods after it with no pulse
longint skip_turn_off[NUM_PHASES];  // last turn-off at the pins in fine steps, -1 since reset
bit skip_tri_seen[NUM_PHASES];  // counted in skip_tri_skips

// Crossing of a phase that has not fired, TRI at the pins, in forced CCM
longint skip_cross[NUM_PHASES];  // modulator cycle X, -1 for none
bit skip_cross_hold[NUM_PHASES];  // fall_hold in cycle X
longint skip_cross_low[NUM_PHASES];  // pin cycle of the LOW under fall_hold
fine_t skip_cross_fine[NUM_PHASES];
longint skip_cross_end[NUM_PHASES];  // pin cycle by which a crossing that fires shows HIGH
bit skip_cross_held[NUM_PHASES];  // safe or cut seen since X

// Period counter and phase table of rail 0, followed from the wrap and apply
int skip_count;  // -1 until the first wrap
bit skip_wrapped;  // wrap in the last cycle
int skip_period;
int skip_offset[NUM_PHASES];
phase_mask_t skip_mask;

function automatic void skip_report(string message);
  skip_violations++;
  tb_error(message);
endfunction

function automatic void skip_clear_phase(int phase);
  skip_fired[phase] = 1'b0;
  skip_command[phase] = PWM_TRI;
  skip_since[phase] = 0;
  skip_after_high[phase] = 1'b0;
  skip_after_low[phase] = 1'b0;
  skip_flagged[phase] = 1'b0;
  skip_rest_start[phase] = -1;
  skip_rest_low[phase] = 0;
  skip_lead[phase] = -1;
  skip_slots[phase] = 0;
  skip_tri_seen[phase] = 1'b0;
  skip_cross[phase] = -1;
endfunction

function automatic void skip_clear();
  skip_ccm_periods = 0;
  skip_rests = 0;
  skip_low_cycles = 0;
  skip_tri_to_low = 0;
  skip_violations = 0;
  skip_ccm_start = -1;
  skip_fired_early = 0;
  skip_tri_skips = 0;
  skip_hold_lows = 0;
  skip_hold_delay_min = -1;
  skip_hold_delay_max = -1;
  skip_ccm_rise = -1;
  skip_hold_rise = -1;
  skip_count = -1;
  skip_wrapped = 1'b0;
  skip_period = 640;
  skip_mask = '0;
  for (int p = 0; p < NUM_PHASES; p++) begin
    skip_clear_phase(p);
    skip_turn_off[p] = -1;
    skip_offset[p]   = -1;
  end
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

// A skip in cycle X rests the phase LOW from X + 1 and clears the gate hold
// with fall_low there, so the gate takes the LOW request into the command of
// X + 2, or of the first later cycle whose need, dead_fall less the fine
// steps since the last turn-off, is at most 31. The fine code is the need.
// A leading edge in X instead shows TRI at X + 2 and HIGH after dead_rise.
function automatic void skip_open_crossing(int phase, longint cycle, bit hold);
  longint need;
  skip_cross[phase] = cycle;
  skip_cross_hold[phase] = hold;
  skip_cross_held[phase] = 1'b0;
  skip_cross_low[phase] = cycle + 2;
  if (skip_turn_off[phase] >= 0) begin
    automatic longint earliest = (skip_turn_off[phase] + longint'(setup[0].dead_fall)) / 32;
    if (earliest > skip_cross_low[phase]) skip_cross_low[phase] = earliest;
  end
  need = (skip_turn_off[phase] < 0) ? 0 : longint'(setup[0].dead_fall) -
      (skip_cross_low[phase] * 32 - skip_turn_off[phase]);
  skip_cross_fine[phase] = fine_t'((need > 0) ? need : 0);
  skip_cross_end[phase] = cycle + 2 + skip_rise_cycles();
  if (skip_cross_end[phase] < skip_cross_low[phase]) skip_cross_end[phase] = skip_cross_low[phase];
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

  // a LOW rest of a phase that has not fired ends only at its first leading edge
  if (skip_command[phase] == PWM_TRI && !skip_fired[phase] && skip_after_low[phase] &&
      began_in_ccm && !skip_flagged[phase] && next != PWM_HIGH)
    skip_report($sformatf(
                "phase %0d TRI from cycle %0d to %0d in forced CCM between a LOW rest and %s before its first pulse",
                phase,
                skip_since[phase],
                now - 1,
                next.name()
                ));

  // a rest of a fired phase ends at the next HIGH
  if (next == PWM_HIGH && skip_rest_start[phase] >= 0 && in_ccm &&
      skip_rest_start[phase] >= skip_ccm_start) begin
    skip_rests++;
    skip_low_cycles += skip_rest_low[phase];
  end
endfunction

// A turn to LOW before the first pulse, at the pins in cycle now. Returns
// whether it was reported.
function automatic bit skip_unfired_low(int phase, longint now, bit ccm);
  bit reported = 1'b1;
  if (skip_cross[phase] >= 0 && skip_cross_hold[phase] && now == skip_cross_low[phase]) begin
    if (pwm_fine[phase] != skip_cross_fine[phase])
      skip_report($sformatf(
                  "phase %0d LOW in cycle %0d after its skip under fall_hold in cycle %0d with fine code %0d, expected %0d",
                  phase,
                  now,
                  skip_cross[phase],
                  pwm_fine[phase],
                  skip_cross_fine[phase]
                  ));
    skip_hold_lows++;
    if (skip_hold_delay_min < 0 || now - skip_cross[phase] < skip_hold_delay_min)
      skip_hold_delay_min = now - skip_cross[phase];
    if (now - skip_cross[phase] > skip_hold_delay_max)
      skip_hold_delay_max = now - skip_cross[phase];
    reported = 1'b0;
  end else if (skip_cross[phase] >= 0 && skip_cross_hold[phase])
    skip_report($sformatf(
                "phase %0d LOW in cycle %0d before its first pulse, its skip under fall_hold in cycle %0d gives LOW in cycle %0d",
                phase,
                now,
                skip_cross[phase],
                skip_cross_low[phase]
                ));
  else
    skip_report($sformatf(
                "phase %0d LOW in cycle %0d before its first pulse (%s)",
                phase,
                now,
                ccm ? "forced CCM, no skip under fall_hold" : "diode emulation"
                ));
  skip_cross[phase] = -1;
  return reported;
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
    automatic logic   ccm_now;
    automatic logic   hold_now;
    automatic logic   event_now;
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
    ccm_now = regulating && dut.rail_if.ss_done[0] && !light_applied;
    hold_now = dut.rail_if.fall_hold[0];
    event_now = dut.atr_if.force_on[0] || dut.atr_if.blank[0];
    if (ccm_now && skip_ccm_rise < 0) skip_ccm_rise = now;
    if (hold_now && skip_hold_rise < 0) skip_hold_rise = now;
    ccm_delay = {ccm_delay[0], ccm_now};
    run_delay = {run_delay[0], dut.rail_if.run[0]};
    de_delay  = {de_delay[0], dut.rail_if.run[0] && (!dut.rail_if.ss_done[0] || light_applied)};
    if (!ccm) skip_ccm_start = -1;
    else if (skip_ccm_start < 0) skip_ccm_start = now;
    if (!de) de_start = -1;
    else if (de_start < 0) de_start = now;

    // Crossings at the modulator (Period counter, Leading edge). The pulse
    // example puts the state HIGH in the cycle whose count is the offset, so
    // the leading edge fires or is skipped in the cycle before it, with the
    // mask and offsets of the next cycle.
    if (skip_wrapped) skip_count = 0;
    else if (skip_count >= 0) skip_count++;
    skip_wrapped = dut.ontime_if.wrap[0];
    if (skip_wrapped) begin
      if (skip_count >= 0 && skip_count != skip_period - 1)
        skip_report($sformatf(
                    "rail 0 wraps in cycle %0d at count %0d of a period of %0d",
                    now,
                    skip_count,
                    skip_period
                    ));
      if (dut.table_if.ack[0] && dut.table_if.req[0]) begin
        skip_period = int'(dut.table_if.period[0]);
        skip_mask   = dut.table_if.mask[0];
        for (int p = 0; p < NUM_PHASES; p++)
        if (dut.table_if.mask[0][p]) skip_offset[p] = int'(dut.table_if.offset[p]);
      end
    end
    for (int p = 0; p < NUM_PHASES; p++) begin
      automatic int next = skip_wrapped ? 0 : (skip_count < 0) ? -1 : skip_count + 1;
      if (!setup[0].phases[p] || !skip_mask[p] || next < 0 || next != skip_offset[p]) continue;
      if (!dut.rail_if.run[0] || !ccm_now || event_now || skip_fired[p]) continue;
      if (pwm_cmd[p] != PWM_TRI) continue;
      skip_open_crossing(p, now, hold_now);
    end
    if (dut.table_if.ack[0] && dut.table_if.req[0]) light_applied = dut.table_if.light[0];

    for (int p = 0; p < NUM_PHASES; p++) begin
      automatic pwm_cmd_e command = pwm_cmd[p];
      if (!setup[0].phases[p]) continue;
      if (skip_cross[p] >= 0 && (dut.safe_if.safe[p] || dut.safe_if.cut[p]))
        skip_cross_held[p] = 1'b1;

      // rail off, every phase TRI (Run and enable)
      if (!run) begin
        if (command != PWM_TRI)
          skip_report($sformatf(
                      "phase %0d %s in cycle %0d with the rail off", p, command.name(), now));
        if (skip_command[p] != PWM_TRI && command == PWM_TRI)
          skip_turn_off[p] = now * 32 + longint'(pwm_fine[p]);
        skip_clear_phase(p);
        skip_command[p] = command;
        skip_since[p]   = now;
        continue;
      end

      if (command != skip_command[p]) begin
        skip_close_run(p, command, now);
        if (command == PWM_TRI) skip_turn_off[p] = now * 32 + longint'(pwm_fine[p]);
        skip_after_high[p] = skip_command[p] == PWM_HIGH;
        skip_after_low[p]  = skip_command[p] == PWM_LOW;
        if (skip_command[p] == PWM_HIGH) begin
          skip_rest_start[p] = now;
          skip_rest_low[p]   = 0;
        end
        skip_command[p] = command;
        skip_since[p]   = now;
        skip_flagged[p] = 1'b0;
        if (command == PWM_HIGH) begin
          if (!skip_fired[p] && !ccm) skip_fired_early++;
          skip_fired[p] = 1'b1;
          skip_lead[p] = now - 1 - skip_rise_cycles();
          skip_slots[p] = 0;
          skip_rest_start[p] = -1;
          skip_cross[p] = -1;
        end

        // Before its first pulse a phase rests TRI, in soft start because
        // diode emulation holds it there and in forced CCM because only a
        // skip under fall_hold rests a phase that has not fired LOW (Off
        // states).
        if (command == PWM_LOW && !skip_fired[p]) skip_flagged[p] = skip_unfired_low(p, now, ccm);
      end
      if (command == PWM_LOW) skip_rest_low[p]++;

      // The skip of a crossing seen at the modulator shows at the pins as
      // LOW under fall_hold and TRI otherwise. A crossing that fires shows
      // HIGH by the end cycle.
      if (skip_cross[p] >= 0 && skip_cross_hold[p] && now == skip_cross_end[p] &&
          command == PWM_TRI && !skip_cross_held[p]) begin
        skip_report($sformatf(
                    "phase %0d TRI in cycle %0d after its skip under fall_hold in cycle %0d, LOW due in cycle %0d",
                    p,
                    now,
                    skip_cross[p],
                    skip_cross_low[p]
                    ));
        skip_cross[p] = -1;
      end
      if (skip_cross[p] >= 0 && now >= skip_cross_end[p]) begin
        if (!skip_cross_hold[p] && !skip_cross_held[p] && command == PWM_TRI && !skip_tri_seen[p]) begin
          skip_tri_seen[p] = 1'b1;
          skip_tri_skips++;
        end
        skip_cross[p] = -1;
      end

      // A fired phase rests LOW in forced CCM, through skipped periods too
      // (Off states), so TRI is only a dead time or a rest carried over from
      // diode emulation up to its first crossing in forced CCM. A phase
      // rested LOW before its first pulse leaves LOW only for a leading edge.
      if (ccm && skip_fired[p] && command == PWM_TRI && !skip_flagged[p] && now > skip_tri_deadline(
              p
          )) begin
        skip_report($sformatf(
                    "phase %0d rests TRI in forced CCM from cycle %0d to %0d", p, skip_since[p], now
                    ));
        skip_flagged[p] = 1'b1;
      end
      if (ccm && !skip_fired[p] && skip_after_low[p] && command == PWM_TRI && !skip_flagged[p] &&
          skip_since[p] >= skip_ccm_start && now > skip_since[p] - 1 + skip_rise_cycles()) begin
        skip_report($sformatf(
                    "phase %0d TRI in forced CCM from cycle %0d to %0d after a LOW rest before its first pulse",
                    p,
                    skip_since[p],
                    now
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

function automatic void skip_print(string what);
  $display(
      "%s: %0d skipped periods in forced CCM, %0d rests checked with %0d LOW cycles, %0d diode-emulation rests turned LOW at a skip, %0d phases fired before forced CCM, %0d phases TRI through a skip before their first pulse, %0d rested LOW under fall_hold, %0d pin violations",
      what, skip_ccm_periods, skip_rests, skip_low_cycles, skip_tri_to_low, skip_fired_early,
      skip_tri_skips, skip_hold_lows, skip_violations);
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
// forced CCM. fall_hold rises at the first update in regulate, 8 cycles into
// forced CCM, and from then a phase that has not fired turns LOW at its skip.
// Only a crossing in those 8 cycles leaves such a phase TRI. With offsets 80
// cycles apart at most one phase can meet one, so that case is checked where
// it happens and not required.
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
      "MEASURE ccm skip prebias: %0d phases fired in soft start, %0d rests turned LOW at a skip, %0d phases TRI through a skip before their first pulse, %0d rested LOW under fall_hold %0d to %0d cycles after the skip, fall_hold %0d cycles after forced CCM, %0d skipped periods in forced CCM, %0d rests checked LOW",
      skip_fired_early, skip_tri_to_low, skip_tri_skips, skip_hold_lows, skip_hold_delay_min,
      skip_hold_delay_max,
      (skip_hold_rise < 0 || skip_ccm_rise < 0) ? -1 : skip_hold_rise - skip_ccm_rise,
      skip_ccm_periods, skip_rests);

  // fall_hold from the first update in regulate
  if (skip_ccm_rise < 0 || skip_hold_rise != skip_ccm_rise + SKIP_UPDATE_CYCLES)
    tb_error($sformatf(
             "%s: fall_hold first high in cycle %0d, forced CCM from cycle %0d, expected %0d cycles later",
             what,
             skip_hold_rise,
             skip_ccm_rise,
             SKIP_UPDATE_CYCLES
             ));

  // the case was made
  if (skip_hold_lows == 0)
    tb_error({what, ": no phase that had not fired was rested LOW at a skip under fall_hold"});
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
