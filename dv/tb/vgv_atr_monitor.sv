// Transient-engine events predicted from the port samples and timed at the pins.
module vgv_atr_monitor
  import vgv_pkg::*;
  import vgv_tb_pkg::*;
  import vgv_model_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic     [  NUM_RAILS-1:0] err_valid,
    input  err_t     [  NUM_RAILS-1:0] err_data,
    input  pwm_cmd_e [ NUM_PHASES-1:0] pwm_cmd,
    input  fine_t    [ NUM_PHASES-1:0] pwm_fine,
    input  logic     [ NUM_PHASES-1:0] stage_fault,
    output logic     [  NUM_RAILS-1:0] frozen,    // a port sample now runs a frozen frame
    output logic     [  NUM_RAILS-1:0] settle,    // a port sample now holds the integrator
    output logic     [  NUM_RAILS-1:0] in_event   // from the entry sample to the exit
);

  localparam int TARGET = 4;
  localparam int INSERT_TIMEOUT = 64;  // cycles past the extended bound before giving up

  // SETTINGS FROM THE TESTBENCH
  atr_cfg_t    cfg         [NUM_RAILS];
  pwm_cfg_t    pwm         [NUM_RAILS];
  int          stale_window[NUM_RAILS] = '{default: 12};
  phase_mask_t phases      [NUM_RAILS] = '{default: '0};  // enabled phases of the rail
  bit          armed       [NUM_RAILS] = '{default: 1'b0};  // enable, run and ss_done

  // MODEL STATE PER RAIL
  atr_state_t  state       [NUM_RAILS];
  longint      last_accept [NUM_RAILS] = '{default: -1_000_000};  // port cycle
  longint      cycle = -1;  // counts as the testbench's ended_cycle()

  // RECORD
  int          worst = 0;
  int          worst_raw = 0;
  longint      insertions  [NUM_RAILS] = '{default: 0};
  longint      unloads     [NUM_RAILS] = '{default: 0};
  longint      exits       [NUM_RAILS] = '{default: 0};
  longint      stale_exits [NUM_RAILS] = '{default: 0};
  longint      frozen_samples[NUM_RAILS] = '{default: 0};
  longint      lapsed      [NUM_RAILS] = '{default: 0};  // forced edges lost to min off
  longint      held        [NUM_RAILS] = '{default: 0};  // forced edges refused to a cut phase
  longint      last_entry  [NUM_RAILS] = '{default: -1};  // port cycle n of the last entry
  longint      last_exit   [NUM_RAILS] = '{default: -1};  // first cycle with the outputs low
  atr_kind_e   last_kind   [NUM_RAILS] = '{default: ATR_NONE};
  int          entry_error [NUM_RAILS] = '{default: 0};  // sample that started the last event

  // PIN HISTORY PER PHASE
  pwm_cmd_e    last_cmd    [NUM_PHASES];
  longint      trail_cycle [NUM_PHASES];  // first cycle the pins left HIGH
  fine_t       trail_fine  [NUM_PHASES];
  longint      turnoff_time[NUM_PHASES];  // fine steps of the last change to TRI
  longint      high_since  [NUM_PHASES];  // first cycle of the present HIGH, -1 when not HIGH
  bit          cut         [NUM_PHASES];  // stage flag seen since the last turn-on

  // OPEN MEASUREMENTS
  typedef struct {
    int          rail;
    atr_kind_e   kind;
    longint      start;     // port cycle n
    phase_mask_t pending;
    longint      deadline[NUM_PHASES];  // -1 until the leading-edge cycle is reached
  } timing_t;
  timing_t open[$];

  initial begin
    frozen   = '0;
    settle   = '0;
    in_event = '0;
    for (int r = 0; r < NUM_RAILS; r++) begin
      state[r] = atr_idle();
      cfg[r]   = '0;
      pwm[r]   = PWM_CFG_RESET;
    end
    clear_pins();
  end

  function automatic void clear_pins();
    for (int p = 0; p < NUM_PHASES; p++) begin
      last_cmd[p] = PWM_TRI;
      trail_cycle[p] = -1_000_000;
      trail_fine[p] = '0;
      turnoff_time[p] = -1_000_000;
      high_since[p] = -1;
      cut[p] = 1'b0;
    end
  endfunction

  function automatic int rail_of(int phase);
    for (int r = 0; r < NUM_RAILS; r++) if (phases[r][phase]) return r;
    return 0;
  endfunction

  // LEADING-EDGE CYCLE AND PIN DEADLINE OF A FORCED PHASE
  function automatic longint lead_cycle(int rail, int phase, longint start);
    longint lead = start + 3;
    longint earliest = (trail_cycle[phase] - 1) +
        longint'(min_off_cycles(pwm[rail], trail_fine[phase]));
    return (earliest > lead) ? earliest : lead;
  endfunction

  // Pins in the cycle of the leading edge decide the path through the gate
  function automatic longint pin_deadline(int rail, int phase, longint lead);
    longint dead = longint'(pwm[rail].dead_rise);
    longint fast;
    case (pwm_cmd[phase])
      PWM_HIGH: return lead;
      PWM_LOW: return lead + 1 + dead / 32;
      default: begin
        fast = (lead + 1) * 32;
        if (turnoff_time[phase] + dead > fast) fast = turnoff_time[phase] + dead;
        return fast / 32;
      end
    endcase
  endfunction

  function automatic void open_timing(int rail, atr_kind_e kind, longint start);
    timing_t t;
    t.rail = rail;
    t.kind = kind;
    t.start = start;
    t.pending = phases[rail];
    for (int p = 0; p < NUM_PHASES; p++) t.deadline[p] = -1;
    open.push_back(t);
  endfunction

  function automatic void record(int raw, int net);
    if (raw > worst_raw) worst_raw = raw;
    if (net > worst) worst = net;
  endfunction

  // One cycle of an open measurement; returns 1 when it is finished
  function automatic bit step_timing(int index);
    timing_t t = open[index];
    longint age = cycle - t.start;
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (!t.pending[p]) continue;
      if (t.kind == ATR_INSERT) begin
        // a phase still inside min off when the event has ended is not forced
        if (t.deadline[p] < 0 && age >= 3 && cycle == lead_cycle(t.rail, p, t.start)) begin
          if (last_exit[t.rail] > t.start && cycle - 1 >= last_exit[t.rail]) begin
            lapsed[t.rail]++;
            t.pending[p] = 1'b0;
            continue;
          end
          t.deadline[p] = pin_deadline(t.rail, p, cycle);
        end
        if (t.deadline[p] >= 0 && cycle >= t.deadline[p]) begin
          automatic int extension = int'(t.deadline[p] - (t.start + TARGET));
          automatic int raw;
          if (extension < 0) extension = 0;
          if (pwm_cmd[p] != PWM_HIGH && cut[p]) begin
            // A phase cut by its stage flag waits for its own scheduled leading edge.
            held[t.rail]++;
          end else if (pwm_cmd[p] != PWM_HIGH) begin
            tb_error($sformatf(
                     "ATR rail %0d phase %0d is %s at n+%0d after the sample of cycle %0d, HIGH due by n+%0d",
                     t.rail,
                     p,
                     pwm_cmd[p].name(),
                     age,
                     t.start,
                     t.deadline[p] - t.start
                     ));
            record(int'(age), int'(age) - extension);
          end else begin
            raw = (high_since[p] <= t.start) ? 0 : int'(high_since[p] - t.start);
            record(raw, (raw > extension) ? raw - extension : 0);
          end
          t.pending[p] = 1'b0;
        end else if (age > TARGET + INSERT_TIMEOUT) begin
          tb_error($sformatf(
                   "ATR rail %0d phase %0d: no forced leading edge after the sample of cycle %0d",
                   t.rail,
                   p,
                   t.start
                   ));
          t.pending[p] = 1'b0;
        end
      end else if (pwm_cmd[p] == PWM_HIGH) begin
        record(int'(age) + 1, int'(age) + 1);
        if (age >= TARGET) begin
          tb_error($sformatf(
                   "ATR rail %0d phase %0d still HIGH at n+%0d after the unload sample of cycle %0d",
                   t.rail,
                   p,
                   age,
                   t.start
                   ));
          t.pending[p] = 1'b0;
        end
      end else if (age >= TARGET) t.pending[p] = 1'b0;
    end
    open[index] = t;
    return t.pending == '0;
  endfunction

  // PER CYCLE
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int r = 0; r < NUM_RAILS; r++) begin
        state[r] = atr_idle();
        last_accept[r] = -1_000_000;
      end
      open.delete();
      clear_pins();
      frozen   <= '0;
      settle   <= '0;
      in_event <= '0;
    end else begin
      // pins of the cycle that just ended
      for (int p = 0; p < NUM_PHASES; p++) begin
        if (pwm_cmd[p] != last_cmd[p]) begin
          if (last_cmd[p] == PWM_HIGH) begin
            trail_cycle[p] = cycle;
            trail_fine[p]  = pwm_fine[p];
            high_since[p]  = -1;
          end
          if (pwm_cmd[p] == PWM_TRI) turnoff_time[p] = cycle * 32 + longint'(pwm_fine[p]);
          if (pwm_cmd[p] == PWM_HIGH) begin
            high_since[p] = cycle;
            cut[p] = 1'b0;
          end
        end
        if (stage_fault[p]) cut[p] = 1'b1;
        last_cmd[p] = pwm_cmd[p];
      end
      for (int k = open.size() - 1; k >= 0; k--) if (step_timing(k)) open.delete(k);

      // engine model for the sample-register cycle after this port cycle
      for (int r = 0; r < NUM_RAILS; r++) begin
        automatic atr_step_t step;
        automatic int window = (stale_window[r] < 8) ? 8 : stale_window[r];
        automatic bit accepted = err_valid[r] && cycle - last_accept[r] >= SAMPLE_DIV;
        automatic bit stale = !accepted && cycle + 1 >= last_accept[r] + window + 1;
        if (accepted && state[r].kind != ATR_NONE) frozen_samples[r]++;
        step = atr_step(state[r], cfg[r], armed[r] && cfg[r].enable, accepted, err_data[r], stale);
        if (accepted) last_accept[r] = cycle;
        if (step.entry != ATR_NONE) begin
          if (step.entry == ATR_INSERT) insertions[r]++;
          else unloads[r]++;
          last_entry[r]  = cycle;
          last_kind[r]   = step.entry;
          entry_error[r] = int'(err_data[r]);
          open_timing(r, step.entry, cycle);
        end
        if (step.exit) begin
          exits[r]++;
          if (stale) stale_exits[r]++;
          last_exit[r] = cycle + 2;
        end
        state[r] = step.next;
      end
      for (int r = 0; r < NUM_RAILS; r++) begin
        frozen[r]   <= state[r].kind != ATR_NONE;
        settle[r]   <= state[r].settle;
        in_event[r] <= state[r].kind != ATR_NONE || (last_entry[r] == cycle);
      end
    end
    cycle++;
  end

  // REPORT
  function automatic void report();
    longint events = 0;
    for (int r = 0; r < NUM_RAILS; r++) events += insertions[r] + unloads[r];
    if (events == 0) return;
    $display("MEASURE transient_latency %0d cycles bound %0d", worst, TARGET);
    $display(
        "ATR monitor: %0d/%0d insertions, %0d/%0d unloads, %0d/%0d exits (%0d/%0d stale), raw latency %0d",
        insertions[0], insertions[1], unloads[0], unloads[1], exits[0], exits[1], stale_exits[0],
        stale_exits[1], worst_raw);
    if (held[0] + held[1] > 0)
      $display("ATR monitor: %0d/%0d forced edges held off after a stage flag", held[0], held[1]);
    if (lapsed[0] + lapsed[1] > 0)
      $display("ATR monitor: %0d/%0d forced edges lapsed in min off", lapsed[0], lapsed[1]);
    foreach (open[k])
    tb_error($sformatf("ATR rail %0d event of cycle %0d still open at the end", open[k].rail,
                       open[k].start));
    if (worst > TARGET) tb_error("transient latency above target");
  endfunction

endmodule
