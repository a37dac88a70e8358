module vgv_edge_checker
  import vgv_pkg::*;
  import vgv_tb_pkg::*;
  import vgv_model_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic  [ NUM_RAILS-1:0] err_valid,
    input err_t  [ NUM_RAILS-1:0] err_data,
    input logic  [ NUM_RAILS-1:0] frozen,     // the sample falls in a transient event
    input logic  [ NUM_RAILS-1:0] settle,     // the sample holds the integrator after an event
    input logic  [ NUM_RAILS-1:0] hold,       // integrator hold after soft start
    input logic  [ NUM_RAILS-1:0] run,
    input rail_state_e [NUM_RAILS-1:0] state,
    input dac_t  [ NUM_RAILS-1:0] vref,
    input logic signed [CUR_SUM_W:0] droop [NUM_RAILS],  // load-line code of the reference unit
    input ref_cfg_t [NUM_RAILS-1:0] refc,
    input time_t [NUM_PHASES-1:0] edge_q,
    input dac_t  [ NUM_RAILS-1:0] dac,
    input logic                   vt_valid,
    input logic                   vt_chan,
    input vt_t                    vt_data,
    input logic  [ NUM_RAILS-1:0] table_ack,
    input logic  [ NUM_RAILS-1:0] table_light,
    input logic  [ NUM_RAILS-1:0] active,     // transient event of the engine
    input logic  [ NUM_RAILS-1:0] start_strobe,  // start preload of the reference unit
    input logic  [ NUM_RAILS-1:0] event_preload,  // event request since the light flag rose
    input logic  [ NUM_RAILS-1:0] fall_hold  // paused falling ramp, checked by the ref checker
);

  localparam int MAX_CANDIDATES = 24;
  localparam int WRITE_DELAY = 4;  // port sample at n, edge register at n+4
  localparam int START_WINDOW = 40;  // cycles from an enable to the first sample with run

  // One reading of what the design may have done so far. Timing the documents
  // leave to hidden state (the first sample with run high, the last one, the
  // wrap that takes a commit) is followed by keeping every reading that the
  // edge registers have not yet ruled out.
  typedef struct {
    bit          running;
    bit          changed;   // the pending configuration has taken effect
    bit          fresh;     // run rose at the latest sample
    bit          preloaded; // the expected preload has been taken
    comp_state_t state;
    time_t       prior;     // edge value before the latest sample
    time_t       expected;  // edge value after the latest sample
  } candidate_t;

  // SETTINGS FROM THE TESTBENCH
  phase_mask_t phases         [NUM_RAILS] = '{default: '0};  // assigned phases of the rail
  rail_cfg_t   config_now     [NUM_RAILS];
  rail_cfg_t   config_next    [NUM_RAILS];
  bit          change_open    [NUM_RAILS] = '{default: 1'b0};
  longint      change_earliest[NUM_RAILS];
  bit          start_open     [NUM_RAILS] = '{default: 1'b0};
  bit          stop_open      [NUM_RAILS] = '{default: 1'b0};
  longint      start_deadline [NUM_RAILS];  // last port cycle at which run may rise
  longint      change_latest  [NUM_RAILS];  // first port cycle that must see the change
  bit          preload_open   [NUM_RAILS] = '{default: 1'b0};  // a KEEP preload may come
  bit          preload_duty   [NUM_RAILS] = '{default: 1'b0};  // that preload is DUTY instead
  duty_t       preload_value  [NUM_RAILS] = '{default: '0};
  int          err_trim       [NUM_RAILS] = '{default: 0};  // offset trim of the front end
  int          vin_gain = 1024;
  int          vin_offset = 0;

  // STATE
  typedef candidate_t reading_queue_t[$];
  reading_queue_t candidates      [NUM_RAILS];
  longint         cycle = -2;  // the testbench's cycle index, also during reset

  // RECORD
  longint         checked         [NUM_RAILS] = '{default: 0};
  longint         changes_seen    [NUM_RAILS] = '{default: 0};
  longint         changes_taken   [NUM_RAILS] = '{default: 0};
  longint         frozen_checked  [NUM_RAILS] = '{default: 0};
  longint         start_preloads  [NUM_RAILS] = '{default: 0};
  longint         exit_requests   [NUM_RAILS] = '{default: 0};  // light-load exits after an event
  longint         event_requests  [NUM_RAILS] = '{default: 0};  // event starts in light load
  longint         regulate_starts [NUM_RAILS] = '{default: 0};  // start strobes seen in regulate
  longint         regulate_due    [NUM_RAILS] = '{default: 0};  // start strobes due in regulate
  longint         dropped         [NUM_RAILS] = '{default: 0};  // samples closer than 8 cycles
  longint         mismatches = 0;
  int             largest_set = 0;

  // Samples waiting for their check cycle
  typedef struct {
    longint due;
    int     rail;
    err_t   err;
    longint port_cycle;
    bit     frozen;
    bit     settle;
  } pending_t;
  pending_t pending[$];
  longint last_accepted[NUM_RAILS];  // port cycle of the last sample the front end took

  // TESTBENCH CALLS
  function automatic void start(int rail, rail_cfg_t cfg);
    candidate_t idle;
    idle.running = 1'b0;
    idle.changed = 1'b0;
    idle.fresh = 1'b0;
    idle.preloaded = 1'b0;
    idle.state = '0;
    idle.prior = '0;
    idle.expected = '0;
    config_now[rail] = cfg;
    err_trim[rail] = cfg.err_offset;
    change_open[rail] = 1'b0;
    stop_open[rail] = 1'b0;
    start_open[rail] = 1'b1;
    start_deadline[rail] = cycle + START_WINDOW;
    candidates[rail].delete();
    candidates[rail].push_back(idle);
  endfunction

  // The rail runs by now: readings in which it never started are dropped.
  function automatic void started(int rail);
    candidate_t kept[$];
    if (!start_open[rail]) return;
    foreach (candidates[rail][k])
    if (candidates[rail][k].running) kept.push_back(candidates[rail][k]);
    if (kept.size() == 0)
      tb_error($sformatf("edge check rail %0d: the edges never showed the rail running", rail));
    candidates[rail] = kept;
    start_open[rail] = 1'b0;
  endfunction

  // Protection restarts a rail after its off time or a clear, through the
  // normal start, so run rising reopens the start window.
  function automatic void restart(int rail);
    start_open[rail] = 1'b1;
    start_deadline[rail] = cycle + START_WINDOW;
  endfunction

  function automatic void stop(int rail);
    start_open[rail] = 1'b0;
    stop_open[rail]  = 1'b1;
  endfunction

  function automatic void expect_change(int rail, rail_cfg_t cfg, longint write_cycle);
    config_next[rail] = cfg;
    change_earliest[rail] = write_cycle + COMMIT_SETUP;
    change_latest[rail] = -1;
    change_open[rail] = 1'b1;
  endfunction

  // The change has taken effect by now: every sample from this cycle on must
  // see it, and readings without it are dropped at the next one.
  function automatic void change_done(int rail);
    if (change_open[rail]) change_latest[rail] = cycle;
  endfunction

  // Exact form for a directed test that knows the wrap: samples from port cycle first_port on
  // take the change and earlier ones do not, with no reading left open.
  bit          change_exact   [NUM_RAILS] = '{default: 1'b0};
  longint      change_from    [NUM_RAILS];

  function automatic void change_at(int rail, rail_cfg_t cfg, longint first_port);
    config_next[rail]  = cfg;
    change_from[rail]  = first_port;
    change_exact[rail] = 1'b1;
    change_open[rail]  = 1'b0;
  endfunction

  // Called before the branch of the first sample that must see the change. A reading without
  // the change takes it at this sample, since the design may have switched exactly here.
  function automatic void close_change(int rail);
    candidate_t kept[$];
    foreach (candidates[rail][k]) begin
      automatic candidate_t c = candidates[rail][k];
      automatic bit known = 1'b0;
      c.changed = 1'b0;
      foreach (kept[j]) if (same(kept[j], c)) known = 1'b1;
      if (!known) kept.push_back(c);
    end
    candidates[rail]  = kept;
    config_now[rail]  = config_next[rail];
    change_open[rail] = 1'b0;
  endfunction

  // A phase-count or mode change preloads the compensator (KEEP, or DUTY at a
  // light-load entry) at a frame the tables decide, so every sample until
  // preload_done may be the one. A frozen frame takes neither, because the
  // start of the event clears a DUTY of the phase manager.
  function automatic void expect_preload(int rail, bit use_duty = 1'b0, duty_t duty = '0);
    preload_open[rail]  = 1'b1;
    preload_duty[rail]  = use_duty;
    preload_value[rail] = duty;
  endfunction

  function automatic void preload_done(int rail);
    candidate_t kept[$];
    if (!preload_open[rail]) return;
    foreach (candidates[rail][k]) begin
      if (!candidates[rail][k].running || candidates[rail][k].preloaded) begin
        kept.push_back(candidates[rail][k]);
        kept[$].preloaded = 1'b0;
      end
    end
    if (kept.size() == 0 && candidates[rail].size() != 0)
      tb_error($sformatf("edge check rail %0d: no reading took the preload", rail));
    candidates[rail] = kept;
    preload_open[rail] = 1'b0;
  endfunction

  function automatic void forget(int rail);
    candidates[rail].delete();
    start_open[rail]  = 1'b0;
    stop_open[rail]   = 1'b0;
    change_open[rail] = 1'b0;
    change_exact[rail] = 1'b0;
    preload_open[rail] = 1'b0;
  endfunction

  // TARGET WRITES
  // Writes as the reference unit receives them. The ports of the checker
  // carry no target, so these are taken from the block in the bench.
  logic [NUM_RAILS-1:0] target_valid;
  dac_t [NUM_RAILS-1:0] target;
  logic [NUM_RAILS-1:0] vid_valid;
  dac_t [NUM_RAILS-1:0] vid_target;

  assign target_valid = dut.cfg_if.target_valid;
  assign target = dut.cfg_if.target;
  assign vid_valid = dut.u_ref.vid.valid;
  assign vid_target = dut.u_ref.vid.target;

  // START PRELOAD
  // An entry into soft start that finds the output more than 16 codes below the
  // boot target, the first cycle of a soft start without such a request in
  // which the output is that low, and every entry into regulate from soft start
  // (for the target less the droop) request a DUTY preload 18 cycles later. A
  // later decision within those cycles cancels the request. A regulate entry
  // while the applied table has light load set makes no request, and the first
  // cycle in regulate in which the applied flag clears makes it instead. The
  // first cycle of active with the flag set and the event flag clear requests
  // the duty of forced CCM, and sets the event-request flag until the applied
  // flag clears. A later exit from light load requests the same duty only if
  // active was high in a cycle with the flag set and no event request was made,
  // and every other exit gets the KEEP of the phase manager alone, which the
  // compensator ignores while the event-request flag is set. The first frame
  // from the request cycle on takes a request, a frozen one as well. The frame
  // of a port sample starts a cycle after the port, and a request while run is
  // low is lost. The integrator hold after soft start comes from the reference
  // unit, whose checker follows it. Late, exit and event requests take the DAC
  // code of their cycle, which the reference may have moved by a slew step
  // since the entry. A regulate entry takes the target register, not the
  // reference, because a soft start that ends on a paused falling update leaves
  // the reference above its target.
  bit     start_due    [NUM_RAILS] = '{default: 1'b0};  // an entry waits for its request cycle
  longint start_due_at [NUM_RAILS];
  duty_t  start_due_value[NUM_RAILS];
  bit     start_asked  [NUM_RAILS] = '{default: 1'b0};  // the soft start has made its request
  bit     light_applied[NUM_RAILS] = '{default: 1'b0};
  bit     light_seen   [NUM_RAILS] = '{default: 1'b0};  // applied flag of the cycle before
  bit     light_before [NUM_RAILS] = '{default: 1'b0};  // and of the cycle before that
  bit     entry_waiting[NUM_RAILS] = '{default: 1'b0};  // regulate entry with the flag set
  bit     event_seen   [NUM_RAILS] = '{default: 1'b0};  // active while the flag was set
  bit     preload_flag [NUM_RAILS] = '{default: 1'b0};  // event request since the flag rose
  bit     preload_flag_before[NUM_RAILS] = '{default: 1'b0};  // the same, one cycle earlier
  bit     active_seen  [NUM_RAILS] = '{default: 1'b0};
  bit     fall_seen    [NUM_RAILS] = '{default: 1'b0};
  rail_state_e state_seen[NUM_RAILS] = '{default: RAIL_OFF};
  dac_t   boot_seen    [NUM_RAILS] = '{default: '0};
  dac_t   target_seen  [NUM_RAILS] = '{default: '0};  // target register of the cycle before
  bit     vid_written  [NUM_RAILS] = '{default: 1'b0};  // writes of the cycle before
  dac_t   vid_value    [NUM_RAILS];
  bit     reg_written  [NUM_RAILS] = '{default: 1'b0};
  dac_t   reg_value    [NUM_RAILS];
  wide_t  droop_seen   [NUM_RAILS] = '{default: 0};
  dac_t   dac_model    [NUM_RAILS][2];  // DAC code of this cycle and the one before
  bit     start_pending[NUM_RAILS] = '{default: 1'b0};
  longint start_from   [NUM_RAILS];  // first port cycle whose frame takes the request
  longint start_until  [NUM_RAILS];  // run fell here, so later frames do not
  duty_t  start_value  [NUM_RAILS];

  function automatic bit start_taken(int rail, longint port_cycle);
    if (!start_pending[rail] || port_cycle < start_from[rail]) return 1'b0;
    start_pending[rail] = 1'b0;
    if (port_cycle + 1 >= start_until[rail]) return 1'b0;
    start_preloads[rail]++;
    return 1'b1;
  endfunction

  // Event-request flag of the cycle before the last one taken. A test that reads it at the
  // falling edge after cycle q + 1 gets the flag of cycle q, which decides a KEEP of cycle q.
  function automatic bit keep_ignored_before(int rail);
    return preload_flag_before[rail];
  endfunction

  // MODEL STEP
  function automatic rail_cfg_t config_of(int rail, candidate_t c);
    return c.changed ? config_next[rail] : config_now[rail];
  endfunction

  function automatic err_t trimmed(err_t raw, int offset);
    return err_t'(saturate(int'(raw) + offset, -256, 255));
  endfunction

  // On-time and frame of one sample; returns the new edge value
  function automatic candidate_t advance(int rail, candidate_t c, err_t raw,
                                        frame_mode_e mode = FRAME_NORMAL, bit hold = 1'b0,
                                        duty_t duty = '0);
    rail_cfg_t   cfg = config_of(rail, c);
    coef_bank_t  bank = cfg.bank[cfg.bank_sel];
    err_t        err = trimmed(raw, cfg.err_offset);
    comp_fast_t  fast;
    comp_frame_t frame;
    fast = comp_fast(c.state, err, bank, cfg.pwm.period, cfg.pwm);
    frame = comp_frame(c.state, err, bank, mode, fast.flag_hi, fast.flag_lo, duty, cfg.limits,
                       hold);
    c.prior = c.expected;
    c.expected = edge_value(fast.ontime, '0, fast.max_on, edge_min(cfg.pwm));
    c.state = frame.next;
    return c;
  endfunction

  // A frozen frame sends no on-time: the edges hold and the PD history is seeded
  function automatic candidate_t freeze(int rail, candidate_t c, err_t raw, bit take = 1'b0,
                                        duty_t duty = '0);
    rail_cfg_t   cfg = config_of(rail, c);
    comp_frame_t frame;
    frame = comp_frame(c.state, trimmed(raw, cfg.err_offset), cfg.bank[cfg.bank_sel],
                       take ? FRAME_FROZEN_DUTY : FRAME_FROZEN, 1'b0, 1'b0, duty, cfg.limits);
    c.prior = c.expected;
    c.state = frame.next;
    return c;
  endfunction

  function automatic bit same(candidate_t a, candidate_t b);
    return a.running == b.running && a.changed == b.changed && a.state == b.state &&
        a.expected == b.expected && a.preloaded == b.preloaded;
  endfunction

  // Every reading the sample can lead to, before the edges are compared
  candidate_t options[$];

  function automatic void branch(int rail, longint port_cycle, err_t raw, bit frozen_frame,
                                  bit settle_frame);
    candidate_t grown[$];
    frame_mode_e mode = FRAME_NORMAL;
    bit taken = start_taken(rail, port_cycle);
    if (taken) mode = FRAME_DUTY;
    options.delete();
    foreach (candidates[rail][k]) begin
      automatic candidate_t c = candidates[rail][k];
      c.fresh = 1'b0;
      grown.push_back(c);
      if (change_open[rail] && !c.changed && port_cycle + 1 >= change_earliest[rail]) begin
        c.changed = 1'b1;
        grown.push_back(c);
      end
    end
    foreach (grown[k]) begin
      automatic candidate_t c = grown[k];
      if (c.running) begin
        automatic candidate_t next = frozen_frame ? freeze(rail, c, raw, taken, start_value[rail]) :
            advance(rail, c, raw, mode, settle_frame, start_value[rail]);
        // The event of a frozen frame has cleared a DUTY of the phase manager, so
        // this reading goes on without it.
        if (preload_open[rail] && !c.preloaded && preload_duty[rail] &&
            phm_duty_mode(frozen_frame) == FRAME_FROZEN)
          next.preloaded = 1'b1;
        options.push_back(next);
        if (preload_open[rail] && !c.preloaded && !frozen_frame) begin
          automatic candidate_t keep = advance(
              rail, c, raw, preload_duty[rail] ? FRAME_DUTY : FRAME_KEEP, 1'b0, preload_value[rail]
          );
          keep.preloaded = 1'b1;
          options.push_back(keep);
        end
        if (stop_open[rail]) begin
          c.running = 1'b0;
          c.state   = '0;
          options.push_back(c);
        end
      end else begin
        options.push_back(c);
        if (start_open[rail] && port_cycle <= start_deadline[rail]) begin
          c.running = 1'b1;
          c.fresh   = 1'b1;
          c.state   = '0;
          options.push_back(advance(rail, c, raw, mode, settle_frame, start_value[rail]));
        end
      end
    end
  endfunction

  // COMPARE AT THE WRITE CYCLE
  time_t edge_before[NUM_PHASES];  // edge registers one cycle before the present

  function automatic void check(pending_t sample);
    int rail = sample.rail;
    candidate_t kept[$];
    time_t held = '0;
    bit moved = 1'b0;
    time_t seen = '0;
    bit found = 1'b0;
    if (candidates[rail].size() == 0 || phases[rail] == '0) return;
    if (change_open[rail] && change_latest[rail] >= 0 && sample.port_cycle >= change_latest[rail])
      close_change(rail);
    if (change_exact[rail] && sample.port_cycle >= change_from[rail]) begin
      config_now[rail]   = config_next[rail];
      change_exact[rail] = 1'b0;
      changes_taken[rail]++;
    end
    branch(rail, sample.port_cycle, sample.err, sample.frozen, sample.settle);
    if (sample.frozen) frozen_checked[rail]++;
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (!phases[rail][p]) continue;
      if (!found) begin
        seen = edge_q[p];
        held = edge_before[p];
      end
      found = 1'b1;
      if (edge_q[p] != seen) begin
        mismatches++;
        tb_error($sformatf(
                 "edge check rail %0d: phases differ at the write (%0d and %0d), sample of cycle %0d",
                 rail,
                 seen,
                 edge_q[p],
                 sample.port_cycle
                 ));
      end
      if (edge_q[p] != edge_before[p]) moved = 1'b1;
    end
    if (moved) changes_seen[rail]++;

    // a running reading shows its value now and not a cycle early, an idle one
    // leaves the edges alone; a period change may reload them in between
    foreach (options[k]) begin
      automatic bit match;
      if (options[k].running)
        match = options[k].expected == seen &&
            (options[k].fresh || change_open[rail] || options[k].prior == held);
      else match = !moved;
      if (!match) continue;
      foreach (kept[j]) if (same(kept[j], options[k])) match = 1'b0;
      if (match) kept.push_back(options[k]);
    end
    checked[rail]++;
    // A restart after a stop reopens the start window (see restart), so a
    // sample that matches no reading is an error, on a stopped rail as well.
    if (kept.size() == 0) begin
      automatic bit reported = 1'b0;
      mismatches++;
      foreach (options[k])
      if (options[k].running) begin
        reported = 1'b1;
        tb_error($sformatf(
                 "edge check rail %0d: sample %0d of cycle %0d, edge_q %0d at n+%0d (%0d before), model %0d (%0d before), reading %0d of %0d, change %0d",
                 rail,
                 int'(sample.err),
                 sample.port_cycle,
                 seen,
                 sample.due - sample.port_cycle,
                 held,
                 options[k].expected,
                 options[k].prior,
                 k,
                 options.size(),
                 options[k].changed
                 ));
        break;
      end
      if (!reported)
        tb_error($sformatf(
                 "edge check rail %0d: edge_q %0d (%0d before) at n+%0d of the sample of cycle %0d, but every reading holds the rail stopped",
                 rail,
                 seen,
                 held,
                 sample.due - sample.port_cycle,
                 sample.port_cycle
                 ));
      // carry on from the closest running reading so that one fault is not reported forever
      begin
        automatic int best = -1;
        automatic longint best_distance = 0;
        foreach (options[k]) begin
          automatic longint distance = longint'(options[k].expected) - longint'(seen);
          if (!options[k].running) continue;
          if (distance < 0) distance = -distance;
          if (best < 0 || distance < best_distance) begin
            best = k;
            best_distance = distance;
          end
        end
        if (best >= 0) begin
          options[best].expected = seen;
          kept.push_back(options[best]);
        end
      end
    end
    if (kept.size() > MAX_CANDIDATES) begin
      tb_error($sformatf("edge check rail %0d: %0d readings left open", rail, kept.size()));
      kept = kept[0:MAX_CANDIDATES-1];
    end
    if (kept.size() > largest_set) largest_set = kept.size();
    candidates[rail] = kept;
  endfunction

  // RESTARTS
  logic [NUM_RAILS-1:0] run_before = '0;

  always @(posedge clk) begin
    for (int r = 0; r < NUM_RAILS; r++)
    if (rst_n && run[r] && !run_before[r] && candidates[r].size() != 0) restart(r);
    run_before <= rst_n ? run : '0;
  end

  // Operands of the start preload as the reference unit sees them: the
  // measured output register sat(dac - 2 err) of the cycle before the entry,
  // and Vin four cycles after its result at the port.
  err_t   sample_reg   [NUM_RAILS];
  dac_t   measured     [NUM_RAILS][2];  // registered values of this and the previous cycle
  logic [11:0] vin_now = '0;
  logic [11:0] vin_before = '0;
  longint vin_due[$];
  logic [11:0] vin_next[$];
  logic [NUM_RAILS-1:0] run_seen = '0;

  function automatic logic [11:0] vin_code(vt_t code);
    longint value = ((longint'(code) - longint'(vin_offset)) * longint'(vin_gain)) >>> 10;
    return 12'(saturate(int'(value), 0, 4095));
  endfunction

  function automatic void track_start();
    vin_before = vin_now;
    while (vin_due.size() != 0 && vin_due[0] <= cycle) begin
      vin_now = vin_next[0];
      void'(vin_due.pop_front());
      void'(vin_next.pop_front());
    end
    if (vt_valid && !vt_chan) begin
      vin_due.push_back(cycle + 4);
      vin_next.push_back(vin_code(vt_data));
    end
    for (int r = 0; r < NUM_RAILS; r++) begin
      automatic bit entry_start = state[r] == RAIL_SOFTSTART && state_seen[r] != RAIL_SOFTSTART;
      automatic bit entry_regulate = state[r] == RAIL_REGULATE && state_seen[r] == RAIL_SOFTSTART;
      automatic bit low = start_wanted(measured[r][1], boot_seen[r]);
      automatic bit entry_sag = state[r] == RAIL_SOFTSTART && state_seen[r] == RAIL_SOFTSTART &&
          !start_asked[r] && low;
      automatic bit entry_late = late_request(state_seen[r], state[r], light_seen[r],
                                              light_before[r], entry_waiting[r], event_seen[r],
                                              preload_flag[r], fall_seen[r]);
      automatic bit entry_event = event_request(state_seen[r], state[r], light_seen[r],
                                                event_seen[r], active_seen[r]);
      automatic bit regulate_now = entry_regulate || entry_late;
      automatic bit due_now;
      automatic dac_t target_now = entry_start ? boot_seen[r] :
          vid_written[r] ? vid_value[r] : reg_written[r] ? reg_value[r] : target_seen[r];
      if (entry_late && !entry_waiting[r]) exit_requests[r]++;
      if (entry_event) event_requests[r]++;
      if (start_strobe[r] && state[r] == RAIL_REGULATE) regulate_starts[r]++;
      if (entry_start) start_asked[r] = low;
      if (entry_sag) start_asked[r] = 1'b1;
      if (entry_start || regulate_now || entry_sag || entry_event) begin
        start_due[r] = entry_regulate ? !light_seen[r] : (entry_late || entry_event) ? 1'b1 : low;
        start_due_at[r] = cycle + longint'(START_DELAY);
        start_due_value[r] = start_duty(
            (entry_late || entry_event) ? dac_model[r][1] :
            entry_regulate ? regulate_level(target_seen[r], droop_seen[r]) : measured[r][1],
            vin_before);
      end
      if (state[r] != RAIL_REGULATE || entry_late) entry_waiting[r] = 1'b0;
      else if (entry_regulate) entry_waiting[r] = light_seen[r];
      event_seen[r] = light_event_next(event_seen[r], light_seen[r], active_seen[r]);
      preload_flag_before[r] = preload_flag[r];
      preload_flag[r] = event_preload_next(preload_flag[r], light_seen[r], entry_event);
      if (event_preload[r] != preload_flag[r]) begin
        mismatches++;
        tb_error($sformatf("edge check rail %0d: event_preload %0b, the rule gives %0b", r,
                           event_preload[r], preload_flag[r]));
      end
      active_seen[r] = active[r];
      fall_seen[r] = fall_hold[r];
      light_before[r] = light_seen[r];
      light_seen[r] = light_applied[r];
      if (table_ack[r]) light_applied[r] = table_light[r];
      // Strobe cycle. A soft-start request that would come in regulate is always
      // cancelled by the regulate entry, so every strobe in regulate is one that
      // is decided above.
      due_now = start_due[r] && cycle == start_due_at[r];
      if (state[r] == RAIL_REGULATE) begin
        if (due_now) regulate_due[r]++;
        if (start_strobe[r] != due_now) begin
          mismatches++;
          tb_error($sformatf("edge check rail %0d: start strobe %0b in regulate, the rule gives %0b",
                             r, start_strobe[r], due_now));
        end
      end
      if (due_now) begin
        start_due[r] = 1'b0;
        if (run[r]) begin
          start_pending[r] = 1'b1;
          start_from[r] = cycle - 1;
          start_until[r] = longint'(1) <<< 62;
          start_value[r] = start_due_value[r];
        end
      end
      if (!run[r] && run_seen[r] && start_pending[r] && start_until[r] > cycle)
        start_until[r] = cycle;
      state_seen[r] = state[r];
      boot_seen[r] = refc[r].boot_target;
      target_seen[r] = target_now;
      vid_written[r] = vid_valid[r];
      vid_value[r] = vid_target[r];
      reg_written[r] = target_valid[r];
      reg_value[r] = target[r];
      droop_seen[r] = wide_t'(droop[r]);
      dac_model[r][1] = dac_model[r][0];
      dac_model[r][0] = regulate_level(vref[r], wide_t'(droop[r]));
      measured[r][1] = measured[r][0];
      measured[r][0] = vout_code(dac[r], sample_reg[r]);
    end
    run_seen = run;
  endfunction

  always @(posedge clk) begin
    automatic pending_t sample;
    automatic logic [NUM_RAILS-1:0] accepted;
    cycle++;
    if (!rst_n) begin
      pending.delete();
      vin_due.delete();
      vin_next.delete();
      vin_now = '0;
      vin_before = '0;
      run_seen = '0;
      for (int r = 0; r < NUM_RAILS; r++) begin
        forget(r);
        last_accepted[r] = -1;
        sample_reg[r] = '0;
        measured[r] = '{default: '0};
        start_pending[r] = 1'b0;
        start_due[r] = 1'b0;
        start_asked[r] = 1'b0;
        light_applied[r] = 1'b0;
        light_seen[r] = 1'b0;
        light_before[r] = 1'b0;
        entry_waiting[r] = 1'b0;
        event_seen[r] = 1'b0;
        preload_flag[r] = 1'b0;
        preload_flag_before[r] = 1'b0;
        active_seen[r] = 1'b0;
        fall_seen[r] = 1'b0;
        state_seen[r] = RAIL_OFF;
        boot_seen[r] = '0;
        target_seen[r] = '0;
        vid_written[r] = 1'b0;
        reg_written[r] = 1'b0;
        droop_seen[r] = 0;
        dac_model[r] = '{default: '0};
      end
    end else begin
      track_start();

      // samples due now
      for (int k = 0; k < pending.size(); k++) if (pending[k].due == cycle) check(pending[k]);
      pending = pending.find(item) with (item.due > cycle);

      // The compensator reads the hold in the cycle after the port sample.
      foreach (pending[k]) if (pending[k].port_cycle == cycle - 1 && hold[pending[k].rail])
        pending[k].settle = 1'b1;

      // new samples: rail 1 is written a cycle later when both rails sample together
      accepted = '0;
      for (int r = 0; r < NUM_RAILS; r++) begin
        if (!err_valid[r]) continue;

        // The front end drops a sample that comes within 7 cycles of the last one it
        // took, so such a sample never reaches the compensator and moves no model state.
        if (last_accepted[r] >= 0 && cycle - last_accepted[r] < longint'(SAMPLE_DIV)) begin
          dropped[r]++;
          continue;
        end
        last_accepted[r] = cycle;
        accepted[r] = 1'b1;
        sample_reg[r] = trimmed(err_data[r], err_trim[r]);

        sample.due = cycle + WRITE_DELAY + ((r == 1 && accepted[0]) ? 1 : 0);
        sample.rail = r;
        sample.err = err_data[r];
        sample.port_cycle = cycle;
        sample.frozen = frozen[r];
        sample.settle = settle[r];
        pending.push_back(sample);
      end
    end
    for (int p = 0; p < NUM_PHASES; p++) edge_before[p] = edge_q[p];
  end

  // REPORT
  function automatic void report();
    $display("MEASURE edge check samples %0d/%0d, mismatches %0d", checked[0], checked[1],
             mismatches);
    $display("edge check: writes that moved an edge %0d/%0d, most readings open %0d",
             changes_seen[0], changes_seen[1], largest_set);
    if (dropped[0] + dropped[1] > 0)
      $display("edge check: close samples dropped %0d/%0d", dropped[0], dropped[1]);
    $display("edge check: start preloads %0d/%0d", start_preloads[0], start_preloads[1]);
    $display("edge check: start strobes in regulate %0d/%0d (%0d/%0d due), event requests %0d/%0d, exit requests %0d/%0d",
             regulate_starts[0], regulate_starts[1], regulate_due[0], regulate_due[1],
             event_requests[0], event_requests[1], exit_requests[0], exit_requests[1]);
    if (frozen_checked[0] + frozen_checked[1] > 0)
      $display("edge check: frozen samples %0d/%0d", frozen_checked[0], frozen_checked[1]);
  endfunction

endmodule
