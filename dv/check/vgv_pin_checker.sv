// Pin-level checks of the power-stage commands and the current requests.
module vgv_pin_checker
  import vgv_pkg::*;
  import vgv_tb_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input pwm_cmd_e    [ NUM_PHASES-1:0] pwm_cmd,
    input fine_t       [ NUM_PHASES-1:0] pwm_fine,
    input logic                          iadc_req_valid,
    input logic                          iadc_req_ready,
    input logic        [PHASE_IDX_W-1:0] iadc_req_chan,
    input phase_mask_t                   fall_low,  // probe of the modulator's strobe
    // settings programmed by the test
    input int                            dead_rise          [NUM_PHASES],
    input int                            dead_fall          [NUM_PHASES],
    input int                            min_on             [NUM_PHASES],
    input int                            min_off            [NUM_PHASES],
    input phase_mask_t                   exempt,
    input phase_mask_t [  NUM_RAILS-1:0] order_mask,
    input int                            order_period       [ NUM_RAILS],
    input logic        [  NUM_RAILS-1:0] order_enable,
    input logic                          request_every_pulse
);

  localparam int REQUEST_LEAD = 3;  // cycles before the high side turns on
  localparam int REQUEST_TAIL = 6;  // cycles after it turns off

  // RECORD
  int unsigned violations[string];
  longint pulses[NUM_PHASES];
  longint requests[NUM_PHASES];
  int max_spacing_error[NUM_RAILS];
  longint skipped_slots[NUM_RAILS];  // leading edges missing from the firing order

  // STAGE STATE PER PHASE
  longint cycle;
  pwm_cmd_e last_cmd[NUM_PHASES];
  longint last_change[NUM_PHASES];  // stage time, fine steps
  longint high_start[NUM_PHASES];
  longint high_end[NUM_PHASES];
  bit seen_pulse[NUM_PHASES];
  bit first_after_reset[NUM_PHASES];
  bit fall_low_seen[NUM_PHASES];  // the modulator rested the phase LOW at a skip

  // REQUEST ATTRIBUTION PER PHASE
  int pulse_requests[NUM_PHASES];
  longint window_close[NUM_PHASES];  // cycle at which the pulse window ends
  bit window_open[NUM_PHASES];
  longint loose_request[NUM_PHASES];  // cycle of a request not yet in a pulse, or -1
  logic last_valid;
  logic last_ready;
  bit reset_held = 1'b0;  // reset was sampled at the previous edge too

  // PHASE ORDER PER RAIL
  int last_leader[NUM_RAILS];
  longint last_lead_time[NUM_RAILS];

  // Learned firing set per rail. With learn set, order_mask holds every
  // phase the rail may fire, and the active set and period are taken from
  // the rounds seen at the pins, so adds, drops and period changes need no
  // notice from the test. A round starts at each return to a lower index.
  bit learn[NUM_RAILS] = '{default: 1'b0};
  bit allow_skips[NUM_RAILS] = '{default: 1'b0};  // pulse skipping may start a round late
  longint hold_until[NUM_RAILS] = '{default: 0};  // order unchecked before this cycle
  phase_mask_t live_mask[NUM_RAILS];
  phase_mask_t round_set[NUM_RAILS];
  longint round_start[NUM_RAILS];
  longint round_length[NUM_RAILS];
  int stable_rounds[NUM_RAILS];
  longint set_changes[NUM_RAILS];
  longint checked_spacings[NUM_RAILS];
  longint held_edges[NUM_RAILS];
  longint round_times[NUM_RAILS][NUM_PHASES];  // leading edges of the open round
  int round_phases[NUM_RAILS][NUM_PHASES];
  int round_edges[NUM_RAILS];

  // Completed rounds of a learning rail, oldest first
  typedef struct {
    phase_mask_t set;
    longint      length;  // fine steps from its first leading edge to the next round's
    longint      ended;   // cycle of the next round's first leading edge
  } round_t;
  round_t round_log[NUM_RAILS][$];

  // A round that starts above the lowest member after a skipped pulse
  phase_mask_t late_owed[NUM_RAILS];  // members the late round must still fire
  bit late_open[NUM_RAILS];
  bit round_whole[NUM_RAILS];  // the open round began at a wrap
  longint late_rounds[NUM_RAILS];

  function automatic void flag(string rule, string message);
    if (!violations.exists(rule)) violations[rule] = 0;
    violations[rule]++;
    tb_error($sformatf("%s: %s", rule, message));
  endfunction

  // Mask positions from one phase forward to another, a full turn when equal
  function automatic int slots_between(phase_mask_t mask, int from, int to);
    int slots = 0;
    for (int step = 1; step <= NUM_PHASES; step++) begin
      automatic int candidate = (from + step) % NUM_PHASES;
      if (mask[candidate]) slots++;
      if (candidate == to) return slots;
    end
    return slots;
  endfunction

  function automatic int popcount(phase_mask_t mask);
    int count = 0;
    for (int p = 0; p < NUM_PHASES; p++) count += int'(mask[p]);
    return count;
  endfunction

  task automatic clear();
    for (int p = 0; p < NUM_PHASES; p++) begin
      last_cmd[p] = PWM_TRI;
      last_change[p] = -1_000_000;
      high_start[p] = -1_000_000;
      high_end[p] = -1_000_000;
      seen_pulse[p] = 1'b0;
      first_after_reset[p] = 1'b1;
      fall_low_seen[p] = 1'b0;
      pulse_requests[p] = 0;
      window_open[p] = 1'b0;
      window_close[p] = 0;
      loose_request[p] = -1;
    end
    for (int r = 0; r < NUM_RAILS; r++) begin
      last_leader[r] = -1;
      last_lead_time[r] = 0;
      forget_rounds(r);
    end
  endtask

  function automatic void forget_rounds(int rail);
    live_mask[rail] = '0;
    round_set[rail] = '0;
    round_edges[rail] = 0;
    round_start[rail] = 0;
    round_length[rail] = 0;
    stable_rounds[rail] = 0;
    late_open[rail] = 1'b0;
    late_owed[rail] = '0;
    round_whole[rail] = 1'b0;
  endfunction

  // Transient events fire every phase at once; the order restarts after them.
  function automatic void hold_order(int rail, int hold_cycles);
    if (cycle + hold_cycles > hold_until[rail]) hold_until[rail] = cycle + hold_cycles;
  endfunction

  function automatic int lowest(phase_mask_t mask);
    for (int p = 0; p < NUM_PHASES; p++) if (mask[p]) return p;
    return -1;
  endfunction

  function automatic int live_count(int rail);
    return popcount(live_mask[rail]);
  endfunction

  initial begin
    cycle = 0;
    last_valid = 1'b0;
    last_ready = 1'b0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      pulses[p]   = 0;
      requests[p] = 0;
    end
    for (int r = 0; r < NUM_RAILS; r++) begin
      max_spacing_error[r] = 0;
      skipped_slots[r] = 0;
      set_changes[r] = 0;
      checked_spacings[r] = 0;
      held_edges[r] = 0;
      late_rounds[r] = 0;
    end
    clear();
  end

  // CLOSE A PULSE WINDOW
  task automatic close_window(int phase);
    if (request_every_pulse && pulse_requests[phase] == 0)
      flag("DR-6", $sformatf(
           "phase %0d pulse at %0d without a current request", phase, high_start[phase]));
    window_open[phase] = 1'b0;
    pulse_requests[phase] = 0;
  endtask

  // STAGE TRANSITION
  task automatic stage_change(int phase, pwm_cmd_e next, longint at);
    pwm_cmd_e previous = last_cmd[phase];
    if (at <= last_change[phase])
      flag("ORDER", $sformatf("phase %0d changes out of order at the stage", phase));

    // Shoot-through and dead time
    if ((previous == PWM_HIGH && next == PWM_LOW) || (previous == PWM_LOW && next == PWM_HIGH))
      flag("DEAD", $sformatf(
           "phase %0d %s to %s without TRI at %0d", phase, previous.name(), next.name(), at));
    if (next == PWM_LOW && previous == PWM_TRI && high_end[phase] == last_change[phase]
        && at - last_change[phase] < dead_fall[phase])
      flag("DEAD", $sformatf(
           "phase %0d low side on %0d fine steps after high side off (%0d)",
           phase,
           at - last_change[phase],
           dead_fall[phase]
           ));
    if (next == PWM_HIGH && previous == PWM_TRI && seen_pulse[phase]
        && last_change[phase] != high_end[phase] && at - last_change[phase] < dead_rise[phase])
      flag("DEAD", $sformatf(
           "phase %0d high side on %0d fine steps after low side off (%0d)",
           phase,
           at - last_change[phase],
           dead_rise[phase]
           ));

    // First command after reset is a real pulse, or the LOW rest of a skip under a paused
    // falling ramp
    if (first_after_reset[phase] && next == PWM_LOW && !fall_low_seen[phase])
      flag("OFF-STATE", $sformatf("phase %0d leaves reset TRI to LOW", phase));
    first_after_reset[phase] = 1'b0;

    // Min on and min off at the stage
    if (previous == PWM_HIGH) begin
      high_end[phase] = at;
      if (!exempt[phase] && at - high_start[phase] < 32 * min_on[phase])
        flag("DR-7", $sformatf(
             "phase %0d high for %0d fine steps, min on %0d cycles",
             phase,
             at - high_start[phase],
             min_on[phase]
             ));
    end
    if (next == PWM_HIGH) begin
      if (!exempt[phase] && seen_pulse[phase] && at - high_end[phase] < 32 * min_off[phase])
        flag("DR-7", $sformatf(
             "phase %0d off for %0d fine steps, min off %0d cycles",
             phase,
             at - high_end[phase],
             min_off[phase]
             ));
      high_start[phase] = at;
      seen_pulse[phase] = 1'b1;
      pulses[phase]++;
      leading_edge(phase, at);
    end
    last_cmd[phase] = next;
    last_change[phase] = at;
  endtask

  // LEARNED ORDER AND SPACING
  // A round is judged when it closes, so a table applied inside it is seen
  // before any of its spacings is. It is settled when it and the two rounds
  // before it have the same set and length.

  task automatic check_round(int rail, longint length, longint next_start);
    int count = round_edges[rail];
    real ideal = real'(length) / real'(count);
    for (int k = 0; k < count; k++) begin
      automatic longint next_time = (k + 1 < count) ? round_times[rail][k+1] : next_start;
      automatic real spacing = real'(next_time - round_times[rail][k]);
      automatic int error = int'((spacing > ideal) ? spacing - ideal : ideal - spacing);
      checked_spacings[rail]++;
      if (error > max_spacing_error[rail]) max_spacing_error[rail] = error;
      if (error > 32)
        flag("PHASE-ORDER", $sformatf(
             "rail %0d phase %0d leads %0.0f fine steps before the next, %0.1f expected for %0d phases",
             rail,
             round_phases[rail][k],
             spacing,
             ideal,
             count
             ));
    end
  endtask

  task automatic learned_edge(int rail, int phase, longint at);
    bit wrapped = last_leader[rail] >= 0 && phase <= last_leader[rail];
    if (last_leader[rail] < 0) begin
      round_set[rail] = '0;
      round_start[rail] = at;
      round_edges[rail] = 0;
    end else if (wrapped) begin
      automatic longint length = at - round_start[rail];
      automatic phase_mask_t below = (phase_mask_t'(1) << phase) - phase_mask_t'(1);
      if (late_open[rail] && (round_set[rail] & late_owed[rail]) != late_owed[rail])
        flag("PHASE-ORDER", $sformatf(
             "rail %0d round from phase %0d lacks phases %04x of the round before",
             rail,
             round_phases[rail][0],
             late_owed[rail] & ~round_set[rail]
             ));
      late_open[rail] = 1'b0;

      // A round may start late only because the pulses of the members below
      // it were skipped, so those members fired in the round before, unless
      // that round was cut short by the start of learning, and every member
      // above the start must still fire before the next round.
      if (order_enable[rail] && !allow_skips[rail] && phase != lowest(order_mask[rail])) begin
        if (round_whole[rail] && (round_set[rail] & below) == '0)
          flag("PHASE-ORDER", $sformatf(
               "rail %0d round starts at phase %0d after phase %0d, lowest is %0d",
               rail,
               phase,
               last_leader[rail],
               lowest(order_mask[rail])
               ));
        late_open[rail] = 1'b1;
        late_owed[rail] = round_set[rail] & ~below;
        late_rounds[rail]++;
      end
      if (round_set[rail] == live_mask[rail] && length >= round_length[rail] - 32 &&
          length <= round_length[rail] + 32)
        stable_rounds[rail]++;
      else begin
        if (live_mask[rail] != '0 && round_set[rail] != live_mask[rail]) set_changes[rail]++;
        stable_rounds[rail] = 0;
      end
      if (order_enable[rail] && stable_rounds[rail] >= 2) check_round(rail, length, at);
      round_log[rail].push_back('{round_set[rail], length, cycle});
      if (round_log[rail].size() > 4096) void'(round_log[rail].pop_front());
      live_mask[rail] = round_set[rail];
      round_length[rail] = length;
      round_set[rail] = '0;
      round_start[rail] = at;
      round_edges[rail] = 0;
      round_whole[rail] = 1'b1;
    end
    if (round_edges[rail] < NUM_PHASES) begin
      round_times[rail][round_edges[rail]]  = at;
      round_phases[rail][round_edges[rail]] = phase;
      round_edges[rail]++;
    end
    round_set[rail][phase] = 1'b1;
    last_leader[rail] = phase;
    last_lead_time[rail] = at;
  endtask

  // LEADING EDGE: ORDER, SPACING AND REQUEST WINDOW
  task automatic leading_edge(int phase, longint at);
    if (window_open[phase]) close_window(phase);
    window_open[phase] = 1'b1;
    window_close[phase] = -1;
    pulse_requests[phase] = 0;
    if (loose_request[phase] >= 0) begin
      // The modulator still samples a pulse that protection cut at the pins.
      if (cycle - loose_request[phase] <= REQUEST_LEAD + dead_rise[phase] / 32)
        pulse_requests[phase] = 1;
      else if (!exempt[phase])
        flag("DR-6", $sformatf(
             "phase %0d request at %0d outside any pulse", phase, loose_request[phase]));
      loose_request[phase] = -1;
    end

    // A phase may follow a later one when the pulses between them were
    // skipped, and then the spacing spans the skipped slots too.
    for (int r = 0; r < NUM_RAILS; r++) begin
      if (!order_mask[r][phase]) continue;
      if (cycle < hold_until[r]) begin
        held_edges[r]++;
        last_leader[r] = -1;
        forget_rounds(r);
        continue;
      end
      if (learn[r]) begin
        learned_edge(r, phase, at);
        continue;
      end
      if (order_enable[r] && last_leader[r] >= 0) begin
        automatic int slots = slots_between(order_mask[r], last_leader[r], phase);
        automatic
        real
        ideal = 32.0 * real'(order_period[r]) * real'(slots) / real'(popcount(
            order_mask[r]
        ));
        automatic real spacing = real'(at - last_lead_time[r]);
        automatic int error = int'((spacing > ideal) ? spacing - ideal : ideal - spacing);
        if (slots > 1) skipped_slots[r] += slots - 1;

        // a gap longer than a period skipped whole rounds, which no slot count
        // describes; such a period is not settled
        if (spacing > 32.0 * real'(order_period[r])) error = 0;
        if (error > max_spacing_error[r]) max_spacing_error[r] = error;
        if (error > 32)
          flag("PHASE-ORDER", $sformatf(
               "rail %0d phase %0d %0.0f fine steps after phase %0d, %0d slots of %0.1f expected",
               r,
               phase,
               spacing,
               last_leader[r],
               slots,
               ideal / real'(slots)
               ));
      end
      last_leader[r] = phase;
      last_lead_time[r] = at;
    end
  endtask

  // CURRENT REQUEST ATTRIBUTION
  task automatic request_issued(int phase);
    requests[phase]++;
    if (window_open[phase]) begin
      pulse_requests[phase]++;
      if (pulse_requests[phase] > 1)
        flag("DR-6", $sformatf(
             "phase %0d: %0d current requests in one pulse", phase, pulse_requests[phase]));
    end else begin
      if (loose_request[phase] >= 0 && !exempt[phase])
        flag("DR-6", $sformatf("phase %0d: two current requests between pulses", phase));
      loose_request[phase] = cycle;
    end
  endtask

  // PER CYCLE
  always @(posedge clk) begin
    if (!rst_n) begin
      if (reset_held)
        for (int p = 0; p < NUM_PHASES; p++)
        if (pwm_cmd[p] != PWM_TRI || pwm_fine[p] != '0)
          flag("RESET", $sformatf(
               "phase %0d shows %s fine %0d in reset", p, pwm_cmd[p].name(), pwm_fine[p]));
      clear();
      last_valid = 1'b0;
      last_ready = 1'b0;
    end else begin
      // the pins show what was registered at the edge that started this cycle
      // The loop stays rolled, because unrolled it copies the inlined
      // per-phase tasks sixteen times and the bench compiles slowly.
      /*verilator unroll_disable*/
      for (int p = 0; p < NUM_PHASES; p++) begin
        if (!(pwm_cmd[p] inside {PWM_TRI, PWM_LOW, PWM_HIGH}))
          flag("ENCODING", $sformatf("phase %0d drives code 11", p));
        else if (pwm_cmd[p] != last_cmd[p])
          stage_change(p, pwm_cmd[p], (cycle - 1) * 32 + longint'(pwm_fine[p]));
        if (fall_low[p]) fall_low_seen[p] = 1'b1;
        if (window_open[p] && last_cmd[p] != PWM_HIGH) begin
          if (window_close[p] < 0) window_close[p] = cycle + REQUEST_TAIL;
          else if (cycle >= window_close[p]) close_window(p);
        end
      end

      // a request is new when no earlier one is held against a low ready
      if (iadc_req_valid && !(last_valid && !last_ready)) request_issued(int'(iadc_req_chan));
      last_valid = iadc_req_valid;
      last_ready = iadc_req_ready;
    end
    reset_held = !rst_n;
    cycle++;
  end

  // REPORT
  function automatic void report();
    longint total_pulses = 0;
    longint total_requests = 0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      total_pulses += pulses[p];
      total_requests += requests[p];
    end
    $display("pin checker: %0d pulses, %0d current requests, spacing error %0d/%0d fine steps",
             total_pulses, total_requests, max_spacing_error[0], max_spacing_error[1]);
    $display("pin checker: %0d/%0d skipped slots in the firing order", skipped_slots[0],
             skipped_slots[1]);
    for (int r = 0; r < NUM_RAILS; r++)
    if (learn[r])
      $display(
          "pin checker: rail %0d learned %0d phases, %0d set changes, %0d spacings checked, %0d late rounds",
          r, live_count(r), set_changes[r], checked_spacings[r], late_rounds[r]);
    for (int r = 0; r < NUM_RAILS; r++)
    if (held_edges[r] > 0)
      $display("pin checker: rail %0d %0d leading edges inside transient holds", r, held_edges[r]);
    foreach (violations[rule]) $display("pin checker: %0d %s violations", violations[rule], rule);
  endfunction

endmodule
