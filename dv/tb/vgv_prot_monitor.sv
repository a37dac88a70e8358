module vgv_prot_monitor
  import vgv_pkg::*;
  import vgv_tb_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input phase_mask_t                  stage_fault,
    input logic        [ NUM_RAILS-1:0] err_valid,
    input err_t        [ NUM_RAILS-1:0] err_data,
    input dac_t        [ NUM_RAILS-1:0] dac_code,
    input pwm_cmd_e    [NUM_PHASES-1:0] pwm_cmd,
    // settings programmed by the test
    input phase_mask_t [ NUM_RAILS-1:0] rail_phases,
    input int                           ovp_level   [NUM_RAILS],
    input logic        [ NUM_RAILS-1:0] ovp_low
);

  localparam int BOUND = 3;
  localparam int HOLD = 8;  // cycles a rail fault must keep its phases safe past the bound
  localparam int GIVE_UP = 64;  // an event still unsafe this late is reported and closed

  // OPEN EVENTS
  typedef struct {
    string       kind;
    string       detail;
    phase_mask_t phases;
    longint      start;  // cycle n, or the decision of an averaged fault
    int          bound;
    longint      finish;  // last cycle of the safe window
    bit          allow_low;
    int          stage_phase;  // phase whose flag extends the window, or -1
    longint      last_unsafe[NUM_PHASES];
  } event_t;

  event_t open_events[$];

  // RECORD
  int worst_latency = 0;
  string worst_kind = "";
  longint events_closed = 0;
  longint events_by_kind[string];
  longint late_events = 0;
  longint cycle = 0;
  bit enable = 1'b1;
  bit checks_low_state = 1'b1;  // a stage flag needs TRI, not only the high side off
  bit [NUM_RAILS-1:0] uvp_armed = '0;  // rail regulates: the next under-voltage sample is timed
  bit [NUM_RAILS-1:0] stopping = '0;  // rail may be in stop: -256 alone is no over-voltage
  int uvp_level[NUM_RAILS] = '{default: 1200};
  phase_mask_t flag_seen = '0;  // flag level sampled in the previous cycle
  bit reset_seen = 1'b1;

  // Vout in DAC LSB against the level, and the full-scale rule
  function automatic bit over_voltage(int rail);
    return vgv_model_pkg::ov_sample(dac_code[rail], err_data[rail], dac_t'(ovp_level[rail]),
                                    stopping[rail]);
  endfunction

  function automatic bit is_safe(pwm_cmd_e command, bit allow_low);
    if (command == PWM_TRI) return 1'b1;
    if (command == PWM_LOW) return allow_low;
    return 1'b0;
  endfunction

  task automatic open_event(string kind, string detail, phase_mask_t phases, bit allow_low,
                            int stage_phase);
    event_t entry;
    entry.kind = kind;
    entry.detail = detail;
    entry.phases = phases;
    entry.start = cycle;
    entry.bound = BOUND;
    entry.finish = cycle + BOUND + ((stage_phase >= 0) ? 0 : HOLD);
    entry.allow_low = allow_low;
    entry.stage_phase = stage_phase;
    for (int p = 0; p < NUM_PHASES; p++) entry.last_unsafe[p] = cycle - 1;
    open_events.push_back(entry);
  endtask

  // Starts a watch on a fault that the test times itself: an averaged fault,
  // OTP or UVLO from its decision cycle.
  function automatic void watch(string kind, phase_mask_t phases, longint start, int bound,
                                bit allow_low = 1'b0);
    event_t entry;
    entry.kind = kind;
    entry.detail = "";
    entry.phases = phases;
    entry.start = start;
    entry.bound = bound;
    entry.finish = start + bound + HOLD;
    entry.allow_low = allow_low;
    entry.stage_phase = -1;
    for (int p = 0; p < NUM_PHASES; p++) entry.last_unsafe[p] = start - 1;
    open_events.push_back(entry);
  endfunction

  function automatic void close_event(event_t entry, bit gave_up);
    int latency = 0;
    int worst_phase = -1;
    for (int p = 0; p < NUM_PHASES; p++) begin
      automatic int phase_latency = int'(entry.last_unsafe[p] - entry.start + 1);
      if (!entry.phases[p]) continue;
      if (phase_latency > latency) begin
        latency = phase_latency;
        worst_phase = p;
      end
    end
    events_closed++;
    if (!events_by_kind.exists(entry.kind)) events_by_kind[entry.kind] = 0;
    events_by_kind[entry.kind]++;
    if (latency > worst_latency) begin
      worst_latency = latency;
      worst_kind = entry.kind;
    end
    if (latency > entry.bound || gave_up) begin
      late_events++;
      tb_error($sformatf(
               "%s%s at cycle %0d: phase %0d not safe until n+%0d (bound %0d)%s",
               entry.kind,
               entry.detail,
               entry.start,
               worst_phase,
               latency,
               entry.bound,
               gave_up ? ", still unsafe" : ""
               ));
    end
  endfunction

  // PER CYCLE
  // Values sampled at an edge are those of the cycle that ends there.
  always @(posedge clk) begin
    if (!rst_n) begin
      open_events.delete();
      flag_seen  = '0;
      reset_seen = 1'b1;
    end else if (enable) begin
      // new events of this cycle
      for (int p = 0; p < NUM_PHASES; p++)
      if (stage_fault[p] && !flag_seen[p])
        open_event("stage flag", $sformatf(" %0d", p), phase_mask_t'(1) << p, !checks_low_state, p);
      for (int r = 0; r < NUM_RAILS; r++)
      if (err_valid[r] && over_voltage(r))
        open_event("over-voltage", $sformatf(" rail %0d", r), rail_phases[r], ovp_low[r], -1);
      else if (err_valid[r] && uvp_armed[r] &&
               vgv_model_pkg::uv_sample(dac_code[r], err_data[r], dac_t'(uvp_level[r]))) begin
        open_event("under-voltage", $sformatf(" rail %0d", r), rail_phases[r], 1'b0, -1);
        uvp_armed[r] = 1'b0;
      end

      // pins against every open window
      foreach (open_events[k]) begin
        if (open_events[k].stage_phase >= 0 && stage_fault[open_events[k].stage_phase])
          open_events[k].finish = cycle + BOUND;
        for (int p = 0; p < NUM_PHASES; p++)
        if (open_events[k].phases[p] && !is_safe(pwm_cmd[p], open_events[k].allow_low))
          open_events[k].last_unsafe[p] = cycle;
      end
      for (int k = open_events.size() - 1; k >= 0; k--) begin
        automatic bit gave_up = cycle - open_events[k].start >= GIVE_UP
            && open_events[k].stage_phase < 0;
        if (cycle >= open_events[k].finish || gave_up) begin
          close_event(open_events[k], gave_up);
          open_events.delete(k);
        end
      end
      flag_seen  = stage_fault;
      reset_seen = 1'b0;
    end
    cycle++;
  end

  // REPORT
  function automatic void report();
    foreach (open_events[k])
    if (cycle - open_events[k].start > BOUND) close_event(open_events[k], 1'b0);
    foreach (events_by_kind[kind])
    $display("protection monitor: %0d %s events", events_by_kind[kind], kind);
    if (events_closed == 0) $display("protection monitor: no fault event to time");
    else begin
      $display("protection monitor: worst %0d cycles (%s), %0d late of %0d", worst_latency,
               worst_kind, late_events, events_closed);
      $display("MEASURE protection_latency %0d cycles bound %0d", worst_latency, BOUND);
    end
  endfunction

endmodule
