module tb_dpwm #(
    parameter bit RAIL1_EN = 1'b1,
    parameter bit ATR_EN = 1'b1,
    parameter bit LIGHT_LOAD_EN = 1'b1,
    parameter bit I2C_EN = 1'b1
);
  import vgv_pkg::*;
  import vgv_model_pkg::*;

  localparam int unsigned WATCHDOG = 400000;
  localparam int unsigned MAX_REPORTS = 4;
  localparam longint NEVER = -1000000;

  // CLOCK, RESET, WATCHDOG
  logic   clk = 1'b0;
  logic   rst_n;
  longint cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  // INTERFACES AND DUT
  vgv_ontime_if ontime_if ();
  vgv_table_if table_if ();
  vgv_trim_if trim_if ();
  vgv_atr_if atr_if ();
  vgv_pwm_if pwm_if ();
  vgv_cfg_if cfg_if ();
  vgv_stat_if stat_if ();
  vgv_rail_if rail_if ();
  vgv_safe_if safe_if ();

  pwm_cmd_e [NUM_PHASES-1:0] pwm_cmd;
  fine_t [NUM_PHASES-1:0]    pwm_fine;

  vgv_dpwm u_dpwm (
      .clk(clk),
      .rst_n(rst_n),
      .ontime_if(ontime_if),
      .table_if(table_if),
      .trim_if(trim_if),
      .atr_if(atr_if),
      .pwm_if(pwm_if),
      .cfg_if(cfg_if),
      .stat_if(stat_if),
      .rail_if(rail_if),
      .safe_if(safe_if)
  );

  vgv_gate u_gate (
      .clk(clk),
      .rst_n(rst_n),
      .pwm_if(pwm_if),
      .safe_if(safe_if),
      .cfg_if(cfg_if),
      .pwm_cmd(pwm_cmd),
      .pwm_fine(pwm_fine)
  );

  // INPUTS OF THE PREVIOUS CYCLE
  // The modulator and gate form cycle X + 1 from the registers and inputs of cycle X.
  typedef struct {
    logic                      rst_n;
    logic [NUM_RAILS-1:0]      run;
    logic [NUM_RAILS-1:0]      de;
    logic [NUM_RAILS-1:0]      fall_hold;
    logic [NUM_RAILS-1:0]      light;
    logic [NUM_RAILS-1:0]      force_on;
    logic [NUM_RAILS-1:0]      blank;
    logic [NUM_RAILS-1:0]      blank_low;
    logic [NUM_RAILS-1:0]      valid;
    time_t [NUM_RAILS-1:0]     ontime;
    time_t [NUM_RAILS-1:0]     ontime_next;
    logic [NUM_RAILS-1:0]      apply;
    trim_t [NUM_PHASES-1:0]    trim;
    time_t [NUM_PHASES-1:0]    edge_q;
    pwm_cmd_e [NUM_PHASES-1:0] state;
    fine_t [NUM_PHASES-1:0]    fine;
    phase_mask_t               lead;
    phase_mask_t               safe;
    phase_mask_t               safe_low;
    phase_mask_t               cut;
    phase_mask_t               skipped;
    phase_mask_t               fall_low;
    phase_mask_t               active;
    phase_mask_t               in_mask;
    logic [NUM_RAILS-1:0]      skip;
    pwm_cfg_t                  pwm[NUM_RAILS];
  } snapshot_t;

  snapshot_t prev;
  logic [NUM_RAILS-1:0] force_before;  // force_on of the cycle before prev
  pwm_cfg_t limit_pwm[NUM_RAILS];  // pwm record behind the registered edge limits

  // TESTBENCH STATE
  int unsigned errors = 0;
  string phase_name = "start";
  int unsigned reports[string];

  coarse_t period_now[NUM_RAILS];
  int unsigned count[NUM_RAILS];
  phase_mask_t mask_now[NUM_RAILS];
  coarse_t offset_now[NUM_PHASES];
  logic table_req[NUM_RAILS];
  coarse_t table_period[NUM_RAILS];
  phase_mask_t table_mask[NUM_RAILS];
  logic table_light[NUM_RAILS];
  coarse_t table_offset[NUM_PHASES];
  logic light_now[NUM_RAILS];

  // On-time traffic
  logic traffic_on = 1'b0;
  int unsigned base_ontime[NUM_RAILS];
  int unsigned dither = 16;
  int trim_span = 0;
  longint quiet_until[NUM_RAILS];  // scheduler timing not checked exactly before this

  // Per-phase scheduler monitor
  logic pending[NUM_PHASES];
  longint lead_at[NUM_PHASES];
  longint trail_at[NUM_PHASES];
  fine_t trail_fine[NUM_PHASES];
  logic armed[NUM_PHASES];
  logic mid_due[NUM_PHASES];  // trigger due by compare or trailing edge, before the cut
  logic in_pulse[NUM_PHASES];
  logic trigger_cut[NUM_PHASES];  // pulse held off before its trigger
  logic rise_known[NUM_PHASES];  // the gate has decided the turn-on of the pulse
  int unsigned rise_delay[NUM_PHASES];  // turn-on delay after (L + 1) * 32
  int unsigned mid_count[NUM_PHASES];
  logic de_pending[NUM_PHASES];
  longint de_tri_at[NUM_PHASES];
  logic forced_pulse[NUM_PHASES];

  // Pulse deviation model
  // A pulse may show D of its last high cycle or of the cycle before, which differ when an
  // on-time is written in the last high cycle, and a forced pulse that ran past its edge
  // register may add its overrun or not. Both readings are accepted and counted, and
  // in-pulse values are not checked.
  int unsigned last_ontime[NUM_RAILS];  // T_l
  int unsigned ontime_mean[NUM_RAILS];  // A, 21 bits
  int deviation_now[NUM_RAILS];  // T_l - (A >> 5) of this cycle
  int deviation_last[NUM_RAILS];
  int deviation_older[NUM_RAILS];
  logic pulse_known[NUM_PHASES];
  int pulse_last_cycle[NUM_PHASES];  // D of the last high cycle, plus the overrun
  int pulse_cycle_before[NUM_PHASES];  // D of the cycle before it, plus the overrun
  longint pulse_from[NUM_PHASES];
  int pulse_overrun[NUM_PHASES];
  logic pulse_forced[NUM_PHASES];
  logic pulse_zero[NUM_PHASES];
  longint zero_from[NUM_PHASES];

  // Gate model
  pwm_cmd_e gate_cmd[NUM_PHASES];
  fine_t gate_fine[NUM_PHASES];
  longint gate_off_time[NUM_PHASES];
  logic gate_hold[NUM_PHASES];
  logic gate_cut[NUM_PHASES];  // cut by the stage flag, forced edges ignored

  // Pin intervals
  longint pin_on_time[NUM_PHASES];
  pwm_cmd_e pin_prev[NUM_PHASES];
  longint pin_last_off[NUM_PHASES];
  logic pin_cut[NUM_PHASES];  // interval touched by safe, blank, force or run
  phase_mask_t pin_rose = '0;  // turn-on at the pins in this cycle
  longint run_fell_at[NUM_RAILS];
  logic first_pulse_done[NUM_PHASES];
  logic rested_low[NUM_PHASES];  // a fall_low since run fell, before the first pulse

  // Coverage
  int unsigned pulses = 0;
  int unsigned skips = 0;
  int unsigned light_skips = 0;  // skips in light load that ended a LOW rest
  int unsigned stop_skips = 0;  // skips in a stop that ended a LOW rest
  int unsigned ccm_tri_skips = 0;  // skips in forced CCM that started a LOW rest from TRI
  int unsigned unfired_skips = 0;  // skips in forced CCM before the first pulse, state kept
  int unsigned fall_low_skips = 0;  // the same under fall_hold, rested LOW
  int unsigned de_hold_skips = 0;  // skips in DE mode under fall_hold, ended in TRI
  int unsigned hold_releases = 0;  // gate holds ended by a fall_low
  int unsigned de_late_skips = 0;  // skips in forced CCM in the last cycle of a DE limit
  bit fired[NUM_PHASES];  // a pulse since run rose and the phase was enabled
  int unsigned moved_edges = 0;
  int unsigned passed_edges = 0;
  int unsigned mid_by_half = 0;
  int unsigned mid_by_trail = 0;
  int unsigned applies = 0;
  int unsigned reloads_checked = 0;
  int unsigned de_returns = 0;
  int unsigned safe_events = 0;
  int unsigned safe_triggers = 0;  // safe raised in the cycle of a due trigger
  int unsigned forced = 0;
  int unsigned blanked = 0;
  int unsigned max_on_hits = 0;
  int unsigned min_edge_hits = 0;
  int unsigned turn_ons = 0;
  int unsigned cut_refused = 0;  // forced edges met by a cut phase
  int unsigned cut_triggers = 0;  // pulses held off before their trigger
  int unsigned flag_triggers = 0;  // triggers at a stage flag
  int unsigned dead_moves = 0;  // triggers whose delay differs from the dead time of the cycle
  int unsigned dead_commits = 0;
  int unsigned cut_shed_ends = 0;  // cuts of shed phases ended by the pulse
  int unsigned deviations_checked = 0;
  int unsigned overruns_checked = 0;
  int unsigned zeros_checked = 0;
  int unsigned by_last_cycle = 0;  // pulses whose value only D of the last high cycle gives
  int unsigned by_cycle_before = 0;  // pulses whose value only D of the cycle before gives
  int unsigned forced_with_overrun = 0;
  int unsigned forced_without_overrun = 0;

  function automatic int rand_range(int low, int high);
    return low + int'($urandom() % (high - low + 1));
  endfunction

  task automatic begin_phase(string name);
    phase_name = name;
    $display("cycle %0d: %s", cycle, name);
  endtask

  task automatic fail(string what);
    string kind;
    int    cut;
    errors++;

    // Reports are limited per phase and per kind of message (its text before the first number)
    cut = what.len();
    for (int i = 0; i < what.len(); i++) begin
      if (what[i] >= "0" && what[i] <= "9") begin
        cut = i;
        break;
      end
    end
    kind = {phase_name, ":", what.substr(0, cut - 1)};
    if (!reports.exists(kind)) reports[kind] = 0;
    reports[kind]++;
    if (reports[kind] <= MAX_REPORTS) $display("ERROR cycle %0d [%s] %s", cycle, phase_name, what);
  endtask

  function automatic logic phase_of(int k, int r);
    return cfg_if.phase[k].enable && cfg_if.phase[k].rail == r[0];
  endfunction

  function automatic int rail_of(int k);
    return int'(cfg_if.phase[k].rail);
  endfunction

  function automatic time_t max_on_of(int r);
    return max_on_time(period_now[r], cfg_if.pwm[r].max_duty);
  endfunction

  // DEFAULTS
  task automatic set_defaults();
    cfg_if.pwm = '{default: PWM_CFG_RESET};
    cfg_if.refc = '{default: REF_CFG_RESET};
    cfg_if.afe_rail = '{default: AFE_RAIL_CFG_RESET};
    cfg_if.comp = '0;
    cfg_if.phm = '0;
    cfg_if.atr = '0;
    cfg_if.prot = '0;
    cfg_if.bank = '0;
    cfg_if.bank_sel = '0;
    cfg_if.phase = '0;
    cfg_if.afe = '0;
    cfg_if.bal = '0;
    cfg_if.prot_glb = '0;
    cfg_if.tlm = '0;
    cfg_if.rail_enable = '0;
    cfg_if.target_valid = '0;
    cfg_if.target = '0;
    cfg_if.fault_clear = '0;
    cfg_if.tlm_clear = 1'b0;
    for (int r = 0; r < NUM_RAILS; r++) cfg_if.phm[r].de_ratio = 8'd12;
    ontime_if.valid = '0;
    ontime_if.ontime = '0;
    ontime_if.ontime_next = '0;
    table_if.req = '0;
    table_if.ready = '0;
    table_if.period = '{default: 11'd640};
    table_if.mask = '0;
    table_if.count = '0;
    table_if.offset = '0;
    table_if.light = '0;
    trim_if.trim = '0;
    atr_if.force_on = '0;
    atr_if.blank = '0;
    atr_if.blank_low = '0;
    atr_if.active = '0;
    atr_if.full_phases = '0;
    rail_if.state = '{default: RAIL_OFF};
    rail_if.run = '0;
    rail_if.ss_done = '0;
    rail_if.ramp_busy = '0;
    rail_if.settled = '0;
    rail_if.dac = '0;
    rail_if.vref = '0;
    rail_if.fall_hold = '0;
    safe_if.safe = '0;
    safe_if.safe_low = '0;
    safe_if.cut = '0;
    safe_if.shutdown = '0;
    safe_if.pgood = '0;
  endtask

  task automatic clear_monitors();
    for (int r = 0; r < NUM_RAILS; r++) begin
      period_now[r] = 11'd640;
      count[r] = 0;
      mask_now[r] = '0;
      table_req[r] = 1'b0;
      light_now[r] = 1'b0;
      quiet_until[r] = cycle + 4;
      run_fell_at[r] = cycle;
      last_ontime[r] = 0;
      ontime_mean[r] = 0;
      deviation_now[r] = 0;
      deviation_last[r] = 0;
      deviation_older[r] = 0;
    end
    for (int k = 0; k < NUM_PHASES; k++) begin
      offset_now[k] = '0;
      pulse_known[k] = 1'b0;
      pulse_zero[k] = 1'b1;
      zero_from[k] = cycle;
      pending[k] = 1'b0;
      lead_at[k] = NEVER;
      trail_at[k] = NEVER;
      trail_fine[k] = '0;
      armed[k] = 1'b0;
      mid_due[k] = 1'b0;
      in_pulse[k] = 1'b0;
      trigger_cut[k] = 1'b0;
      rise_known[k] = 1'b0;
      rise_delay[k] = 0;
      mid_count[k] = 0;
      de_pending[k] = 1'b0;
      forced_pulse[k] = 1'b0;
      gate_cmd[k] = PWM_TRI;
      gate_fine[k] = '0;
      gate_off_time[k] = NEVER;
      gate_hold[k] = 1'b1;
      gate_cut[k] = 1'b0;
      pin_on_time[k] = NEVER;
      pin_prev[k] = PWM_TRI;
      pin_last_off[k] = NEVER;
      pin_cut[k] = 1'b1;
      first_pulse_done[k] = 1'b0;
      rested_low[k] = 1'b0;
    end
  endtask

  // ONE CYCLE
  // Sequence code runs at the falling edge of cycle X, after the outputs of X are checked,
  // and step() records the inputs of X and moves to X + 1.
  // The cycle runs in its own process, so that callers of step() stay small when the
  // simulator copies timed tasks into them.
  logic step_busy = 1'b0;

  initial begin
    forever begin
      wait (step_busy);
      drive_cycle();

      // Ack and apply are combinational from req and ready of the same cycle, so they are
      // sampled only once every input of the cycle is driven.
      #1;
      check_handshake();
      check_triggers();
      take_snapshot();
      @(negedge clk);
      check_cycle();
      step_busy = 1'b0;
    end
  end

  task automatic step();
    step_busy = 1'b1;
    wait (!step_busy);
  endtask

  task automatic steps(int n);
    repeat (n) step();
  endtask

  task automatic take_snapshot();
    prev.rst_n = rst_n;
    limit_pwm  = prev.pwm;
    for (int r = 0; r < NUM_RAILS; r++) begin
      prev.pwm[r] = cfg_if.pwm[r];
      prev.run[r] = rail_if.run[r];
      prev.de[r]  = !rail_if.ss_done[r] || light_now[r];
      prev.fall_hold[r] = rail_if.fall_hold[r];
      prev.light[r] = light_now[r];
    end
    force_before = prev.force_on;
    prev.force_on = atr_if.force_on;
    prev.blank = atr_if.blank;
    prev.blank_low = atr_if.blank_low;
    prev.valid = ontime_if.valid;
    prev.ontime = ontime_if.ontime;
    prev.ontime_next = ontime_if.ontime_next;
    prev.apply = ontime_if.apply;
    prev.trim = trim_if.trim;
    prev.edge_q = u_dpwm.edge_q;
    prev.state = pwm_if.state;
    prev.fine = pwm_if.fine;
    prev.lead = pwm_if.lead;
    prev.safe = safe_if.safe;
    prev.safe_low = safe_if.safe_low;
    prev.cut = safe_if.cut;
    prev.skipped = pwm_if.skipped;
    prev.fall_low = pwm_if.fall_low;
    prev.skip = ontime_if.skip;
    for (int k = 0; k < NUM_PHASES; k++) begin
      prev.in_mask[k] = mask_now[rail_of(k)][k];
      prev.active[k]  = cfg_if.phase[k].enable && prev.in_mask[k];
    end
  endtask

  // STIMULUS OF ONE CYCLE
  task automatic drive_cycle();
    ontime_if.valid = '0;
    if (!rst_n) return;

    // On-time strobes every eighth cycle per rail, with random dither
    for (int r = 0; r < NUM_RAILS; r++) begin
      if (traffic_on && ((cycle + 3 * r) % 8 == 0)) begin
        int value;
        value = int'(base_ontime[r]) + rand_range(-int'(dither), int'(dither));
        if (value < 0) value = 0;
        ontime_if.valid[r] = 1'b1;
        ontime_if.ontime[r] = time_t'(value);
        ontime_if.ontime_next[r] = time_t'((longint'(value) * table_period[r]) / period_now[r]);
      end
    end
    for (int k = 0; k < NUM_PHASES; k++)
      if ($urandom() % 64 == 0) trim_if.trim[k] = trim_t'(rand_range(-trim_span, trim_span));
  endtask

  // CHECKS OF CYCLE X AGAINST THE INPUTS AND REGISTERS OF X - 1
  task automatic check_cycle();
    if (!rst_n) return;
    if (!prev.rst_n) begin
      // First cycle after reset: every command TRI with fine code 0
      for (int k = 0; k < NUM_PHASES; k++)
      if (pwm_cmd[k] !== PWM_TRI || pwm_fine[k] !== '0)
        fail($sformatf("phase %0d not TRI in the first cycle after reset", k));
      return;
    end
    advance_counters();
    check_edges();
    for (int k = 0; k < NUM_PHASES; k++) begin
      check_scheduler(k);
      check_deviation(k);
      check_gate(k);
      check_pins(k);
    end
  endtask

  // MID-ON TRIGGER
  // A stage flag in any cycle from the leading edge to the trigger fires the
  // trigger in that cycle. A safe request alone, or a forced leading edge on a
  // phase that holds a stage-flag cut, holds the pulse off with no trigger. Safe
  // does not hold back a trigger due in its own cycle, only in later ones. The
  // inputs of the cycle act at once, so the strobe is judged once they are driven.
  task automatic check_triggers();
    if (!rst_n || !prev.rst_n) return;
    for (int k = 0; k < NUM_PHASES; k++) begin
      logic expected;
      logic at_flag;
      at_flag  = in_pulse[k] && armed[k] && safe_if.cut[k];
      expected = at_flag || (mid_due[k] && !trigger_cut[k]);
      if (at_flag) trigger_cut[k] = 1'b0;
      else if (in_pulse[k] && armed[k] && safe_if.safe[k] && !expected) trigger_cut[k] = 1'b1;
      if (at_flag && pwm_if.mid_on[k]) flag_triggers++;
      if (pwm_if.mid_on[k] !== expected)
        fail($sformatf(
             "phase %0d mid-on %0b, model %0b at local count %0d, edge %0d, cut %0b",
             k,
             pwm_if.mid_on[k],
             expected,
             cycle - lead_at[k],
             u_dpwm.edge_q[k],
             trigger_cut[k]
             ));
      if (pwm_if.mid_on[k]) mid_count[k]++;
      if (expected || trigger_cut[k]) armed[k] = 1'b0;
      if (pwm_if.trail[k]) begin
        if (mid_count[k] != (trigger_cut[k] ? 0 : 1))
          fail($sformatf(
               "phase %0d pulse with %0d mid-on triggers, cut %0b", k, mid_count[k], trigger_cut[k]
               ));
        if (trigger_cut[k]) cut_triggers++;
        in_pulse[k] = 1'b0;
        trigger_cut[k] = 1'b0;
      end
      mid_due[k] = 1'b0;
    end
  endtask

  // Wrap, apply and ack of the present cycle, once its inputs are driven
  task automatic check_handshake();
    if (!rst_n) return;
    for (int r = 0; r < NUM_RAILS; r++) begin
      logic wrap;
      logic apply;
      wrap  = count[r] == int'(period_now[r]) - 1;
      apply = wrap && table_if.req[r] && table_if.ready[r];
      if (ontime_if.wrap[r] !== wrap || stat_if.wrap[r] !== wrap)
        fail($sformatf(
             "rail %0d wrap %0b at count %0d of %0d", r, ontime_if.wrap[r], count[r], period_now[r]
             ));
      if (ontime_if.apply[r] !== apply || table_if.ack[r] !== apply)
        fail($sformatf(
             "rail %0d apply %0b ack %0b, model %0b", r, ontime_if.apply[r], table_if.ack[r], apply
             ));
    end
  endtask

  task automatic advance_counters();
    for (int r = 0; r < NUM_RAILS; r++) begin
      if (prev.apply[r] === 1'b1) begin
        // A dropped phase that is not high shows no deviation
        for (int k = 0; k < NUM_PHASES; k++)
        if (mask_now[r][k] && !table_mask[r][k] && prev.state[k] != PWM_HIGH &&
            pwm_if.state[k] != PWM_HIGH) begin
          pulse_known[k] = 1'b0;
          pulse_zero[k] = 1'b1;
          zero_from[k] = cycle + 2;
        end
        period_now[r] = table_period[r];
        mask_now[r]   = table_mask[r];
        light_now[r]  = table_light[r];
        for (int k = 0; k < NUM_PHASES; k++) if (table_mask[r][k]) offset_now[k] = table_offset[k];
        table_req[r] = 1'b0;
        count[r] = 0;
        applies++;
      end else if (count[r] == int'(period_now[r]) - 1) begin
        count[r] = 0;
      end else begin
        count[r]++;
      end
    end
  endtask

  // Edge registers: written the cycle after an on-time strobe, reloaded after an apply
  task automatic check_edges();
    for (int r = 0; r < NUM_RAILS; r++) begin
      time_t min_edge;
      time_t max_on;
      logic  write;
      time_t source;
      // The limits are registered, so a write sees the pwm record of the cycle before its strobe
      min_edge = edge_min(limit_pwm[r]);
      write = prev.valid[r] || prev.apply[r];
      source = prev.apply[r] ? prev.ontime_next[r] : prev.ontime[r];
      // A reload uses the new period's limit, which is in force from the next cycle anyway
      max_on = max_on_time(period_now[r], limit_pwm[r].max_duty);
      deviation_older[r] = deviation_last[r];
      deviation_last[r] = deviation_now[r];
      if (write) begin
        last_ontime[r] = source;
        ontime_mean[r] = (ontime_mean[r] - (ontime_mean[r] >> 5) + source) & 21'h1fffff;
      end
      deviation_now[r] = int'(last_ontime[r]) - int'(ontime_mean[r] >> 5);
      for (int k = 0; k < NUM_PHASES; k++) begin
        time_t want;
        if (!phase_of(k, r)) continue;
        want = write ? edge_value(source, prev.trim[k], max_on, min_edge) : prev.edge_q[k];
        if (u_dpwm.edge_q[k] !== want)
          fail($sformatf(
               "phase %0d edge %0d, model %0d (on-time %0d trim %0d %s)",
               k,
               u_dpwm.edge_q[k],
               want,
               source,
               int'(prev.trim[k]),
               prev.apply[r] ? "reload" : (prev.valid[r] ? "strobe" : "hold")
               ));
        if (write && want == max_on) max_on_hits++;
        if (write && want == min_edge) min_edge_hits++;
        if (prev.apply[r]) reloads_checked++;
      end
      if (write && prev.run[r] && ontime_if.skip[r] !== edge_skip(source, min_edge))
        fail($sformatf("rail %0d skip flag %0b for on-time %0d", r, ontime_if.skip[r], source));
      if (!prev.run[r] && ontime_if.skip[r] !== 1'b1)
        fail($sformatf("rail %0d skip flag clear while not running", r));
    end
  endtask

  // Scheduler rules for one phase
  task automatic check_scheduler(int k);
    int     r;
    logic   exact;
    logic   high_before;
    logic   high_now;
    longint local_count;
    time_t  edge_before;
    logic   leave;
    fine_t  leave_fine;

    r = rail_of(k);
    exact = cycle >= quiet_until[r] && !prev.force_on[r] && !prev.blank[r] && prev.run[r] &&
        rail_if.run[r] && cfg_if.phase[k].enable;
    high_before = prev.state[k] == PWM_HIGH;
    high_now = pwm_if.state[k] == PWM_HIGH;

    // Strobes are one cycle wide and only with their state change
    if (pwm_if.lead[k] && !(high_now && !high_before))
      fail($sformatf("phase %0d lead without a turn-on", k));
    if (pwm_if.trail[k] !== (high_before && !high_now))
      fail($sformatf(
           "phase %0d trail %0b with state %0d to %0d",
           k,
           pwm_if.trail[k],
           prev.state[k],
           pwm_if.state[k]
           ));

    // Crossing of the offset sets a pending leading edge
    if (prev.active[k] && count[r] == int'(offset_now[k])) pending[k] = 1'b1;

    // Leading edge or skip: first cycle at or after the crossing with min off passed
    if (exact && pending[k] && !high_before && prev.active[k]) begin
      longint need;
      need = trail_at[k] == NEVER ? 0 : min_off_cycles(cfg_if.pwm[r], trail_fine[k]);
      if (cycle - trail_at[k] >= need) begin
        if (!(pwm_if.lead[k] || pwm_if.skipped[k]))
          fail($sformatf(
               "phase %0d no leading edge at count %0d (offset %0d)", k, count[r], offset_now[k]));
        else if (prev.skip[r] === ontime_if.skip[r] && pwm_if.skipped[k] !== prev.skip[r])
          fail($sformatf(
               "phase %0d skipped %0b with the skip flag %0b", k, pwm_if.skipped[k], prev.skip[r]));
      end else if (pwm_if.lead[k]) begin
        fail($sformatf(
             "phase %0d leading edge %0d cycles after a trailing edge at fine %0d",
             k,
             cycle - trail_at[k],
             trail_fine[k]
             ));
      end
    end else if (exact && (pwm_if.lead[k] || pwm_if.skipped[k]) && !pending[k]) begin
      fail($sformatf("phase %0d leading edge without a crossing", k));
    end
    if (pwm_if.lead[k] || pwm_if.skipped[k]) pending[k] = 1'b0;
    if (prev.force_on[r] || prev.blank[r]) pending[k] = 1'b0;
    if (pwm_if.skipped[k]) skips++;

    // A skip in DE mode ends a LOW rest, whatever fall_hold is
    if (exact && pwm_if.skipped[k] && prev.de[r]) begin
      if (pwm_if.state[k] !== PWM_TRI)
        fail($sformatf("phase %0d state %0d after a skip in DE mode", k, pwm_if.state[k]));
      if (de_pending[k] || prev.state[k] == PWM_LOW) begin
        if (prev.light[r]) light_skips++;
        else if (rail_if.state[r] == RAIL_STOP) stop_skips++;
      end
      if (prev.fall_hold[r]) de_hold_skips++;
      de_pending[k] = 1'b0;
    end

    // A skip in forced CCM rests LOW once the phase has fired, also after a rest in TRI, and
    // before the first pulse while the falling ramp is paused
    if (exact && pwm_if.skipped[k] && !prev.de[r] && (fired[k] || prev.fall_hold[r])) begin
      if (pwm_if.state[k] !== PWM_LOW)
        fail($sformatf("phase %0d state %0d after a skip in forced CCM (fired %0b, fall_hold %0b)",
                       k, pwm_if.state[k], fired[k], prev.fall_hold[r]));
      if (fired[k] && prev.state[k] == PWM_TRI) ccm_tri_skips++;
      if (!fired[k]) fall_low_skips++;
    end
    if (exact && pwm_if.skipped[k] && !prev.de[r] && !fired[k] && !prev.fall_hold[r]) begin
      if (pwm_if.state[k] !== prev.state[k])
        fail($sformatf("phase %0d state %0d after a skip before its first pulse, was %0d", k,
                       pwm_if.state[k], prev.state[k]));
      unfired_skips++;
    end

    // fall_low marks exactly a skip in forced CCM of an unfired phase under fall_hold
    if (pwm_if.fall_low[k] !== (pwm_if.skipped[k] && !prev.de[r] && prev.fall_hold[r] && !fired[k]))
      fail($sformatf("phase %0d fall_low %0b at skip %0b, DE %0b, fall_hold %0b, fired %0b", k,
                     pwm_if.fall_low[k], pwm_if.skipped[k], prev.de[r], prev.fall_hold[r],
                     fired[k]));
    if (pwm_if.fall_low[k]) rested_low[k] = 1'b1;

    // Trailing edge from the edge register of the previous cycle
    if (high_before) begin
      local_count = cycle - 1 - lead_at[k];
      edge_before = prev.edge_q[k];
      leave = longint'(edge_before[TIME_W-1:FINE_W]) <= local_count + 1;
      leave_fine = (longint'(edge_before[TIME_W-1:FINE_W]) == local_count + 1) ?
          edge_before[FINE_W-1:0] : '0;
      if (exact && !forced_pulse[k]) begin
        if (high_now === leave)
          fail($sformatf(
               "phase %0d at local count %0d, edge %0d: high %0b",
               k,
               local_count,
               edge_before,
               high_now
               ));
        else if (leave && pwm_if.fine[k] !== leave_fine)
          fail($sformatf("phase %0d trailing fine %0d, model %0d", k, pwm_if.fine[k], leave_fine));
        if (leave && longint'(edge_before[TIME_W-1:FINE_W]) < local_count + 1) passed_edges++;
      end
    end

    // Mid-on trigger, judged in check_triggers once the safe input of the cycle is driven
    if (pwm_if.lead[k]) begin
      lead_at[k] = cycle;
      armed[k] = 1'b1;
      in_pulse[k] = 1'b1;
      mid_count[k] = 0;
      pulses++;
      forced_pulse[k] = prev.force_on[r];
      de_pending[k] = 1'b0;
      first_pulse_done[k] = 1'b1;
      fired[k] = 1'b1;
      // The gate judges the edge by its cut flag of this cycle, one step ahead of gate_cut,
      // because the cut of a shed phase can end in the cycle before the forced edge.
      trigger_cut[k] = pwm_if.forced[k] && vgv_model_pkg::cut_hold_next(
          gate_cut[k],
          prev.cut[k],
          prev.lead[k],
          prev.lead[k] && force_before[r],
          prev.skipped[k],
          prev.in_mask[k],
          prev.state[k] == PWM_HIGH
      );
      rise_known[k] = 1'b0;
    end
    mid_trigger_due(k, high_before, high_now);

    // Off state after the trailing edge, and the diode-emulation return to TRI
    if (pwm_if.trail[k]) begin
      trail_at[k]   = cycle;
      trail_fine[k] = pwm_if.fine[k];
      pulse_known[k] = 1'b0;

      // A pulse that ends after its phase has left the mask is not checked
      if ((exact || (forced_pulse[k] && !prev.blank[r] && prev.run[r] && rail_if.run[r] &&
                     cfg_if.phase[k].enable)) && prev.in_mask[k] && mask_now[r][k]) begin
        local_count = cycle - 1 - lead_at[k];
        edge_before = prev.edge_q[k];
        pulse_overrun[k] = longint'(edge_before[TIME_W-1:FINE_W]) < local_count + 1 ?
            int'((local_count + 1) * 32 - longint'(edge_before)) : 0;
        pulse_forced[k] = forced_pulse[k];
        pulse_last_cycle[k] = deviation_last[r];
        pulse_cycle_before[k] = deviation_older[r];
        pulse_known[k] = 1'b1;
        pulse_zero[k] = 1'b0;
        pulse_from[k] = cycle + 1;
        if (pulse_overrun[k] != 0 && !forced_pulse[k]) overruns_checked++;
      end
      if (exact && !forced_pulse[k]) begin
        pwm_cmd_e rest;
        rest = prev.active[k] ? PWM_LOW : PWM_TRI;
        if (pwm_if.state[k] !== rest)
          fail($sformatf("phase %0d state %0d after its trailing edge", k, pwm_if.state[k]));
        if (prev.de[r] && prev.active[k]) begin
          de_pending[k] = 1'b1;
          de_tri_at[k] = cycle +
              de_low_cycles(prev.edge_q[k], cfg_if.pwm[r], cfg_if.phm[r].de_ratio);
        end
      end
    end
    if (de_pending[k] && exact && !pwm_if.lead[k] && pwm_if.state[k] != PWM_HIGH) begin
      pwm_cmd_e want;
      // A skip in forced CCM in the last cycle of the limit holds the phase LOW a cycle more
      if (cycle == de_tri_at[k] && pwm_if.skipped[k] && !prev.de[r] &&
          (fired[k] || prev.fall_hold[r])) begin
        de_tri_at[k] = cycle + 1;
        de_late_skips++;
      end
      want = cycle >= de_tri_at[k] ? PWM_TRI : PWM_LOW;
      if (pwm_if.state[k] !== want)
        fail($sformatf(
             "phase %0d diode emulation state %0d, model %0d (%0d cycles left)",
             k,
             pwm_if.state[k],
             want,
             de_tri_at[k] - cycle
             ));
      if (cycle >= de_tri_at[k]) begin
        de_pending[k] = 1'b0;
        de_returns++;
      end
    end else if (!exact || pwm_if.lead[k]) begin
      de_pending[k] = 1'b0;
    end

    // Run low or a disabled phase: TRI from the next cycle, nothing fires
    if ((!prev.run[r] || !cfg_if.phase[k].enable) && pwm_if.state[k] !== PWM_TRI)
      fail($sformatf(
           "phase %0d state %0d while its rail is off or it is disabled", k, pwm_if.state[k]));
    if (!prev.run[r]) pending[k] = 1'b0;
    if (!prev.run[r] || !cfg_if.phase[k].enable) fired[k] = 1'b0;

    // Transient inputs
    if (prev.blank[r] && cfg_if.phase[k].enable && high_now)
      fail($sformatf("phase %0d high while blanked", k));
    if (prev.force_on[r] && !prev.blank[r] && cfg_if.phase[k].enable && prev.run[r] &&
        !high_now && cycle - trail_at[k] >= min_off_cycles(
            cfg_if.pwm[r], trail_fine[k]
        ))
      fail($sformatf("phase %0d not forced on", k));
  endtask

  // The compare of cycle X uses dead_rise of X - 1 until the gate's turn-on rule
  // has been met in the pulse. The rule is met in the first cycle with local
  // count c >= 1 and dead_rise < 32 * (c + 1), and the delay max(dead_rise, 32 * c)
  // then holds for the rest of the pulse.
  task automatic mid_trigger_due(int k, logic high_before, logic high_now);
    int     r;
    longint local_before;
    int     dead;
    int     rise;
    logic   by_half;
    r = rail_of(k);
    dead = int'(prev.pwm[r].dead_rise);
    local_before = cycle - 1 - lead_at[k];
    if (pwm_if.lead[k]) rise_known[k] = 1'b0;
    else if (in_pulse[k] && high_before && !rise_known[k] && local_before >= 1 &&
             dead < 32 * (local_before + 1)) begin
      rise_known[k] = 1'b1;
      rise_delay[k] = dead > 32 * local_before ? dead : 32 * int'(local_before);
    end
    rise = rise_known[k] ? int'(rise_delay[k]) : dead;

    mid_due[k] = 1'b0;
    if (!in_pulse[k] || !armed[k]) return;
    by_half = high_now && mid_on_due(int'(cycle - lead_at[k]), u_dpwm.edge_q[k], dead_t'(rise));
    mid_due[k] = pwm_if.trail[k] || by_half;
    if (mid_due[k] && !by_half) mid_by_trail++;
    else if (mid_due[k]) mid_by_half++;
    if (by_half && rise != dead) dead_moves++;
  endtask

  // Pulse deviation held after a trailing edge, and 0 before a first pulse or after a drop
  task automatic check_deviation(int k);
    int   shown;
    int   deviation;
    logic with_overrun;
    shown = int'($signed(trim_if.pulse[k]));
    if (pwm_if.state[k] == PWM_HIGH) begin
      pulse_known[k] = 1'b0;
      pulse_zero[k]  = 1'b0;
      return;
    end
    if (pulse_zero[k] && cycle >= zero_from[k]) begin
      if (shown != 0) fail($sformatf("phase %0d deviation %0d where none is due", k, shown));
      zeros_checked++;
    end
    if (!pulse_known[k] || cycle < pulse_from[k]) return;
    deviation = shown - pulse_overrun[k];
    with_overrun = deviation == pulse_last_cycle[k] || deviation == pulse_cycle_before[k];
    if (pulse_forced[k] && !with_overrun) deviation = shown;
    if (deviation != pulse_last_cycle[k] && deviation != pulse_cycle_before[k])
      fail($sformatf(
           "phase %0d deviation %0d, model %0d or %0d with overrun %0d%s", k, shown,
           pulse_last_cycle[k], pulse_cycle_before[k], pulse_overrun[k],
           pulse_forced[k] ? " or 0" : ""));
    if (cycle == pulse_from[k]) begin
      deviations_checked++;
      if (deviation == pulse_last_cycle[k] && deviation != pulse_cycle_before[k]) by_last_cycle++;
      if (deviation != pulse_last_cycle[k] && deviation == pulse_cycle_before[k]) by_cycle_before++;
      if (pulse_forced[k] && pulse_overrun[k] != 0) begin
        if (with_overrun) forced_with_overrun++;
        else forced_without_overrun++;
      end
    end
  endtask

  // Gate model: the command of cycle X from the request and inputs of X - 1
  task automatic check_gate(int k);
    int       r;
    pwm_cmd_e cmd;
    fine_t    fine;
    longint   start;
    r = rail_of(k);
    cmd = gate_cmd[k];
    fine = '0;
    start = cycle * 32;

    if (prev.safe[k]) begin
      gate_hold[k] = 1'b1;
      if (prev.safe_low[k] && cmd != PWM_HIGH) begin
        longint need;
        need = longint'(cfg_if.pwm[r].dead_fall) - (start - gate_off_time[k]);
        if (cmd == PWM_TRI && need <= 31) begin
          cmd  = PWM_LOW;
          fine = fine_t'(need < 0 ? 0 : need);
        end
      end else if (cmd != PWM_TRI) begin
        cmd = PWM_TRI;
        gate_off_time[k] = start;
      end
    end else if (!cfg_if.phase[k].enable) begin
      gate_hold[k] = 1'b1;
      if (cmd != PWM_TRI) begin
        cmd = PWM_TRI;
        gate_off_time[k] = start;
      end
    end else if (prev.lead[k] && force_before[r] && cmd == PWM_TRI && !gate_cut[k]) begin
      // A forced leading edge from TRI turns on once dead_rise has passed since the last turn-off
      longint need;
      gate_hold[k] = 1'b0;
      need = longint'(cfg_if.pwm[r].dead_rise) - (start - gate_off_time[k]);
      if (need <= 31) begin
        cmd  = PWM_HIGH;
        fine = fine_t'(need < 0 ? 0 : need);
      end
    end else if ((gate_hold[k] && !prev.fall_low[k]) || gate_cut[k]) begin
      if (cmd != PWM_TRI) begin
        cmd = PWM_TRI;
        gate_off_time[k] = start;
      end
      // A cut phase waits for a scheduled leading edge, any other held phase for any edge
      if (prev.lead[k] && !(gate_cut[k] && force_before[r])) begin
        gate_hold[k] = 1'b0;
        gate_off_time[k] = start;
      end else begin
        gate_hold[k] = 1'b1;
      end
      if (prev.lead[k] && force_before[r] && gate_cut[k]) cut_refused++;
    end else if (prev.lead[k]) begin
      // A leading edge always counts as a turn-off, even from TRI
      cmd = PWM_TRI;
      gate_off_time[k] = start;
    end else if (prev.state[k] != cmd) begin
      if (prev.state[k] == PWM_TRI || cmd != PWM_TRI) begin
        // Turn-off at its requested time
        cmd = PWM_TRI;
        fine = prev.fine[k];
        gate_off_time[k] = start + prev.fine[k];
      end else begin
        longint need;
        longint dead;
        dead = prev.state[k] == PWM_HIGH ? cfg_if.pwm[r].dead_rise : cfg_if.pwm[r].dead_fall;
        need = dead - (start - gate_off_time[k]);
        if (need < longint'(prev.fine[k])) need = prev.fine[k];
        if (need <= 31) begin
          cmd  = prev.state[k];
          fine = fine_t'(need);
        end
      end
    end

    // A fall_low ends the hold unless safe, a low enable or the cut flag holds the phase, and
    // its LOW request then goes through as any other
    if (prev.fall_low[k] && !prev.safe[k] && cfg_if.phase[k].enable && !gate_cut[k]) begin
      if (gate_hold[k]) hold_releases++;
      gate_hold[k] = 1'b0;
    end

    if (gate_cut[k] && !prev.cut[k] && !prev.in_mask[k] && prev.state[k] != PWM_HIGH)
      cut_shed_ends++;
    gate_cut[k] = vgv_model_pkg::cut_hold_next(
        gate_cut[k],
        prev.cut[k],
        prev.lead[k],
        prev.lead[k] && force_before[r],
        prev.skipped[k],
        prev.in_mask[k],
        prev.state[k] == PWM_HIGH
    );
    gate_cmd[k]  = cmd;
    gate_fine[k] = fine;
    if (pwm_cmd[k] !== cmd || pwm_fine[k] !== fine) begin
      fail($sformatf(
           {
             "phase %0d pins %0d/%0d, model %0d/%0d (request %0d/%0d, hold %0b, ",
             "%0d since off, lead %0d ago, dead %0d/%0d)"
           },
           k,
           int'(pwm_cmd[k]),
           pwm_fine[k],
           int'(cmd),
           fine,
           int'(prev.state[k]),
           prev.fine[k],
           gate_hold[k],
           start - gate_off_time[k],
           cycle - lead_at[k],
           cfg_if.pwm[r].dead_rise,
           cfg_if.pwm[r].dead_fall
           ));
      // Follow the design so one fault is reported once
      gate_cmd[k] = pwm_cmd[k];
    end
  endtask

  // Pin rules that hold whatever the request was
  task automatic check_pins(int k);
    int       r;
    pwm_cmd_e now;
    pwm_cmd_e was;
    longint   at;
    logic     touched;
    r   = rail_of(k);
    now = pwm_cmd[k];
    was = pin_prev[k];
    at  = cycle * 32 + pwm_fine[k];
    // A turn-off made by a request of the previous cycle is a cut as well
    touched = prev.safe[k] || prev.force_on[r] || prev.blank[r] || !prev.run[r] ||
        !cfg_if.phase[k].enable || cycle < quiet_until[r];

    if (now == pwm_cmd_e'(2'b11)) fail($sformatf("phase %0d command 11", k));
    if (now == was && pwm_fine[k] != 0) fail($sformatf("phase %0d fine code without a change", k));
    if ((was == PWM_HIGH && now == PWM_LOW) || (was == PWM_LOW && now == PWM_HIGH))
      fail($sformatf("phase %0d direct change %0d to %0d", k, was, now));

    // Dead time on every turn-on
    if (was == PWM_TRI && now != PWM_TRI) begin
      longint dead;
      dead = now == PWM_HIGH ? cfg_if.pwm[r].dead_rise : cfg_if.pwm[r].dead_fall;
      turn_ons++;
      if (pin_last_off[k] != NEVER && at - pin_last_off[k] < dead)
        fail($sformatf(
             "phase %0d turn-on %0d fine steps after turn-off, dead time %0d",
             k,
             at - pin_last_off[k],
             dead
             ));
    end

    // Interval lengths at the stage for pulses nothing cut short
    if (was != PWM_TRI && now == PWM_TRI) begin
      longint length;
      length = at - pin_on_time[k];
      if (was == PWM_HIGH && !pin_cut[k] && !touched) begin
        if (length < longint'(cfg_if.pwm[r].min_on) * 32)
          fail($sformatf("phase %0d high for %0d fine steps, below min on", k, length));
        if (length > longint'(max_on_of(r)))
          fail($sformatf(
               "phase %0d high for %0d fine steps, above max on %0d", k, length, max_on_of(r)));
      end
      if (was == PWM_LOW && !pin_cut[k] && !touched && !prev.de[r] && pwm_if.state[k] == PWM_HIGH &&
          length < longint'(cfg_if.pwm[r].min_off) * 32)
        fail($sformatf("phase %0d low for %0d fine steps, below min off", k, length));
      pin_last_off[k] = at;
    end
    pin_rose[k] = was == PWM_TRI && now != PWM_TRI;
    if (was == PWM_TRI && now != PWM_TRI) begin
      pin_on_time[k] = at;
      pin_cut[k] = 1'b0;
    end
    if (touched) pin_cut[k] = 1'b1;

    // Safe state in the cycle after a safe request
    if (prev.safe[k] && (now == PWM_HIGH || (!prev.safe_low[k] && now != PWM_TRI)))
      fail($sformatf("phase %0d command %0d after a safe request", k, now));

    // After an off period the phase stays TRI until its first real pulse, or rests LOW after
    // a fall_low
    if (run_fell_at[r] != NEVER && cycle > run_fell_at[r] + 2 && !first_pulse_done[k] &&
        now != PWM_TRI && !prev.safe[k] && !(now == PWM_LOW && rested_low[k]))
      fail($sformatf("phase %0d command %0d before its first pulse after an off period", k, now));
    pin_prev[k] = now;
  endtask

  // SEQUENCE HELPERS
  task automatic offer_table(int r, coarse_t period, phase_mask_t mask, logic light = 1'b0);
    int n;
    int position;
    n = $countones(mask);
    position = 0;
    table_period[r] = period;
    table_mask[r] = mask;
    table_if.period[r] = period;
    table_if.mask[r] = mask;
    table_if.count[r] = phase_cnt_t'(n);
    table_if.light[r] = light;
    table_light[r] = light;
    for (int k = 0; k < NUM_PHASES; k++) begin
      if (mask[k]) begin
        table_if.offset[k] = phase_offset(position, n, period);
        table_offset[k] = table_if.offset[k];
        position++;
      end
    end
    table_if.req[r] = 1'b1;
    table_if.ready[r] = 1'b1;
    table_req[r] = 1'b1;
    while (table_req[r]) step();
    table_if.req[r] = 1'b0;
    table_if.ready[r] = 1'b0;
    quiet_until[r] = cycle + 4;
  endtask

  function automatic phase_mask_t rail_phases(int r);
    phase_mask_t mask;
    for (int k = 0; k < NUM_PHASES; k++) mask[k] = phase_of(k, r);
    return mask;
  endfunction

  task automatic set_run(int r, logic value);
    rail_if.run[r]   = value;
    rail_if.state[r] = value ? RAIL_REGULATE : RAIL_OFF;
    if (!value) begin
      run_fell_at[r] = cycle;
      for (int k = 0; k < NUM_PHASES; k++)
      if (phase_of(k, r)) begin
        first_pulse_done[k] = 1'b0;
        rested_low[k] = 1'b0;
      end
    end
    quiet_until[r] = cycle + 4;
  endtask

  // Timing settings are changed while the rail is off
  task automatic new_timing(int r, int min_on, int min_off, int dead_rise, int dead_fall,
                            int max_duty);
    set_run(r, 1'b0);
    steps(4);
    cfg_if.pwm[r].min_on = 8'(min_on);
    cfg_if.pwm[r].min_off = 8'(min_off);
    cfg_if.pwm[r].dead_rise = dead_t'(dead_rise);
    cfg_if.pwm[r].dead_fall = dead_t'(dead_fall);
    cfg_if.pwm[r].max_duty = 8'(max_duty);
    steps(4);
    set_run(r, 1'b1);
  endtask

  // Dead-time commits while the rail runs, each a few cycles after a leading
  // edge of the rail, so that some land before the turn-on and most inside a pulse.
  // The gate checker times a turn-on against the dead time of the cycle in which it
  // shows at the pins, so a longer dead time is not written in such a cycle.
  task automatic dead_time_commits(int r, int count);
    phase_mask_t phases;
    int          dead;
    phases = rail_phases(r);
    repeat (count) begin
      while ((pwm_if.lead & phases) == '0) step();
      steps(rand_range(0, 8));
      dead = rand_range(32, 255);
      while (dead > int'(cfg_if.pwm[r].dead_rise) && (pin_rose & phases) != '0) step();
      cfg_if.pwm[r].dead_rise = dead_t'(dead);
      dead_commits++;
      steps(rand_range(1, 120));
    end
    cfg_if.pwm[r].dead_rise = dead_t'(32);
    quiet_until[r] = cycle + 4;
  endtask

  task automatic safe_pulses(int cycles);
    longint stop;
    stop = cycle + cycles;
    while (cycle < stop) begin
      if ($urandom() % 40 == 0) begin
        int k;
        k = rand_range(0, NUM_PHASES - 1);
        safe_if.safe[k] = 1'b1;
        safe_if.safe_low[k] = $urandom() % 2 == 1;
        safe_if.cut[k] = !safe_if.safe_low[k] && $urandom() % 2 == 1;
        safe_events++;
      end

      // safe without cut in the cycle of a due trigger
      for (int k = 0; k < NUM_PHASES; k++)
      if (safe_triggers < 32 && !safe_if.safe[k] && in_pulse[k] && armed[k] && mid_due[k] &&
          !trigger_cut[k]) begin
        safe_if.safe[k] = 1'b1;
        safe_if.safe_low[k] = 1'b0;
        safe_if.cut[k] = 1'b0;
        safe_events++;
        safe_triggers++;
      end
      step();
      for (int k = 0; k < NUM_PHASES; k++)
      if (safe_if.safe[k] && $urandom() % 12 == 0) begin
        safe_if.safe[k] = 1'b0;
        safe_if.cut[k]  = 1'b0;
      end
    end
    safe_if.safe = '0;
    safe_if.cut  = '0;
  endtask

  // A stage flag as protection shows it: safe together with cut
  task automatic stage_flag(int k, int length);
    safe_if.safe[k] = 1'b1;
    safe_if.cut[k]  = 1'b1;
    safe_events++;
    steps(length);
    safe_if.safe[k] = 1'b0;
    safe_if.cut[k]  = 1'b0;
  endtask

  // A stage flag a few cycles into a pulse of phase k, ahead of its trigger
  task automatic flag_in_pulse(int k);
    while (!pwm_if.lead[k]) step();
    steps(4);
    stage_flag(k, 2);
  endtask

  // Stage flags on rail r before and inside insertion events, on phases in the
  // mask and on shed ones
  task automatic cut_transients(int r, int events);
    phase_mask_t phases;
    if (!ATR_EN) return;
    phases = rail_phases(r);
    repeat (events) begin
      int first;
      int second;
      int length;
      int split;
      do first = rand_range(0, NUM_PHASES - 1); while (!phases[first]);
      do second = rand_range(0, NUM_PHASES - 1); while (!phases[second] || second == first);
      length = rand_range(12, 80);
      split  = rand_range(2, length - 6);
      steps(rand_range(0, int'(period_now[r])));
      stage_flag(first, rand_range(1, 4));
      steps(rand_range(0, 40));
      atr_if.force_on[r] = 1'b1;
      forced++;
      steps(split);
      stage_flag(second, rand_range(1, 4));
      while (atr_if.force_on[r] && length > split) begin
        step();
        length--;
      end
      atr_if.force_on[r] = 1'b0;
      quiet_until[r] = cycle + 2 * PERIOD_MAX;
      steps(rand_range(2, 2 * int'(period_now[r])));
    end
  endtask

  task automatic transient(int r, logic blank, int length);
    if (!ATR_EN) return;
    if (blank) begin
      atr_if.blank[r] = 1'b1;
      atr_if.blank_low[r] = $urandom() % 2 == 1;
      blanked++;
    end else begin
      atr_if.force_on[r] = 1'b1;
      forced++;
    end
    steps(length);
    atr_if.blank[r] = 1'b0;
    atr_if.force_on[r] = 1'b0;
    quiet_until[r] = cycle + 2 * PERIOD_MAX;
    steps(2);
  endtask

  task automatic run_periods(int periods);
    steps(periods * int'(period_now[0]));
  endtask

  task automatic reset_dut(int length);
    rst_n = 1'b0;
    steps(length);
    set_defaults();
    clear_monitors();
    rst_n = 1'b1;
  endtask

  // OPERATION SERVER
  // The simulator copies a timed task into every caller, so the sequence hands each operation to
  // this one process instead of calling the tasks itself, and every task is expanded here once.
  typedef enum int {
    OP_STEPS,
    OP_PERIODS,
    OP_TABLE,
    OP_TIMING,
    OP_SAFE,
    OP_TRANSIENT,
    OP_CUT,
    OP_DEAD,
    OP_FLAG,
    OP_RESET
  } op_e;

  op_e         op_kind;
  int          op_args [6];
  phase_mask_t op_mask;
  logic        op_busy = 1'b0;

  initial begin
    forever begin
      wait (op_busy);
      case (op_kind)
        OP_STEPS: steps(op_args[0]);
        OP_PERIODS: run_periods(op_args[0]);
        OP_TABLE: offer_table(op_args[0], coarse_t'(op_args[1]), op_mask, op_args[2][0]);
        OP_TIMING: new_timing(op_args[0], op_args[1], op_args[2], op_args[3], op_args[4], op_args[5]);
        OP_SAFE: safe_pulses(op_args[0]);
        OP_TRANSIENT: transient(op_args[0], op_args[1][0], op_args[2]);
        OP_CUT: cut_transients(op_args[0], op_args[1]);
        OP_DEAD: dead_time_commits(op_args[0], op_args[1]);
        OP_FLAG: flag_in_pulse(op_args[0]);
        default: reset_dut(op_args[0]);
      endcase
      op_busy = 1'b0;
    end
  end

  task automatic run(op_e kind, int a = 0, int b = 0, int c = 0, int d = 0, int e = 0, int f = 0);
    op_kind = kind;
    op_args = '{a, b, c, d, e, f};
    op_busy = 1'b1;
    wait (!op_busy);
  endtask

  task automatic table_for(int r, int period, phase_mask_t mask, logic light = 1'b0);
    op_mask = mask;
    run(OP_TABLE, r, period, int'(light));
  endtask

  // SEQUENCE
  initial begin
    set_defaults();
    clear_monitors();
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Rail 0 owns phases 0 to 7 and rail 1 phases 8 to 13, while 14 and 15 stay disabled
    begin_phase("bring-up");
    for (int k = 0; k < 14; k++) begin
      cfg_if.phase[k].enable = 1'b1;
      cfg_if.phase[k].rail   = k >= 8;
    end
    base_ontime[0] = 2000;
    base_ontime[1] = 1500;
    run(OP_STEPS, 3);
    table_for(0, 11'd640, rail_phases(0));
    table_for(1, 11'd400, rail_phases(1));
    traffic_on = 1'b1;
    set_run(0, 1'b1);
    set_run(1, 1'b1);

    // Soft start in diode emulation, then regulation
    begin_phase("diode emulation");
    run(OP_PERIODS, 6);
    rail_if.ss_done = '1;
    quiet_until[0]  = cycle + 4;
    quiet_until[1]  = cycle + 4;

    begin_phase("steady with dither");
    trim_span = 40;
    run(OP_PERIODS, 10);

    begin_phase("trims over the whole range");
    trim_span = 2047;
    run(OP_PERIODS, 6);
    trim_span = 40;

    begin_phase("in-cycle update");
    dither = 1500;
    run(OP_PERIODS, 10);
    dither = 16;

    begin_phase("skip");
    base_ontime[0] = 100;
    base_ontime[1] = 150;
    run(OP_PERIODS, 4);
    base_ontime[0] = 400;
    dither = 300;
    run(OP_PERIODS, 6);

    begin_phase("max duty");
    base_ontime[0] = 30000;
    base_ontime[1] = 30000;
    dither = 16;
    run(OP_PERIODS, 4);
    base_ontime[0] = 2000;
    base_ontime[1] = 1500;

    begin_phase("timing extremes");
    run(OP_TIMING, 0, 1, 1, 32, 32, 255);
    run(OP_PERIODS, 4);
    run(OP_TIMING, 0, 1, 1, 255, 255, 255);
    run(OP_PERIODS, 4);
    run(OP_TIMING, 0, 40, 60, 32, 255, 128);
    run(OP_PERIODS, 4);
    run(OP_TIMING, 0, 40, 60, 255, 32, 40);
    dither = 800;
    run(OP_PERIODS, 6);
    run(OP_TIMING, 0, 4, 4, 32, 32, 192);
    dither = 16;

    begin_phase("dead-time commits in pulses");
    base_ontime[0] = 2400;
    run(OP_DEAD, 0, 80);
    base_ontime[0] = 2000;
    run(OP_PERIODS, 2);

    begin_phase("period change");
    table_for(0, 11'd160, rail_phases(0));
    run(OP_PERIODS, 8);
    table_for(0, 11'd1067, rail_phases(0));
    run(OP_PERIODS, 3);
    table_for(0, 11'd160, rail_phases(0));
    table_for(1, 11'd1067, rail_phases(1));
    run(OP_PERIODS, 6);
    table_for(0, 11'd640, rail_phases(0));

    begin_phase("phase count change");
    table_for(0, 11'd640, 16'h000f);
    run(OP_PERIODS, 3);
    table_for(0, 11'd640, rail_phases(0));
    run(OP_PERIODS, 3);

    begin_phase("off period");
    set_run(0, 1'b0);
    run(OP_STEPS, 300);
    set_run(0, 1'b1);
    run(OP_PERIODS, 4);

    // Skips of phases that have not fired since run rose keep them TRI, until the falling
    // ramp pauses and they rest LOW. A safe request first sets the gate's hold, which the
    // fall_low then ends.
    begin_phase("skip under a paused fall");
    set_run(0, 1'b0);
    base_ontime[0] = 100;
    run(OP_STEPS, 40);
    set_run(0, 1'b1);
    run(OP_PERIODS, 2);
    safe_if.safe = rail_phases(0);
    run(OP_STEPS, 3);
    safe_if.safe = '0;
    rail_if.fall_hold[0] = 1'b1;
    run(OP_PERIODS, 2);
    rail_if.fall_hold[0] = 1'b0;
    run(OP_PERIODS, 1);
    base_ontime[0] = 2000;
    run(OP_PERIODS, 3);
    for (int k = 0; k < NUM_PHASES; k++)
    if (phase_of(k, 0) && !first_pulse_done[k])
      fail($sformatf("phase %0d made no pulse after its LOW rest", k));
    if (unfired_skips == 0 || fall_low_skips == 0 || hold_releases == 0)
      fail("no skip before a first pulse kept the phase, none rested it LOW, or none ended a hold");

    begin_phase("safe override");
    run(OP_SAFE, 8000);
    run(OP_FLAG, 0);
    run(OP_PERIODS, 3);

    begin_phase("transient");
    for (int j = 0; j < 6; j++) begin
      run(OP_TRANSIENT, j % 2, j >= 3, rand_range(5, 60));
      run(OP_PERIODS, 2);
    end

    begin_phase("cut under force");
    table_for(0, 11'd640, 16'h000f);
    run(OP_PERIODS, 2);
    run(OP_CUT, 0, 12);
    table_for(0, 11'd640, rail_phases(0));
    run(OP_CUT, 0, 12);
    run(OP_PERIODS, 2);

    begin_phase("light load");
    if (LIGHT_LOAD_EN) begin
      automatic int unsigned kept = base_ontime[1];
      table_for(1, 11'd400, rail_phases(1), 1'b1);
      run(OP_PERIODS, 4);

      // skips right after an entry, with the phases still LOW from forced CCM
      table_for(1, 11'd400, rail_phases(1));
      run(OP_PERIODS, 2);
      base_ontime[1] = 100;
      run(OP_PERIODS, 1);
      table_for(1, 11'd400, rail_phases(1), 1'b1);
      run(OP_PERIODS, 2);
      base_ontime[1] = kept;
      run(OP_PERIODS, 2);
      if (light_skips == 0) fail("no skip in light load ended a LOW rest");

      // skips in forced CCM right after light load, with the phases resting TRI after diode
      // emulation ended
      table_for(1, 11'd400, rail_phases(1), 1'b1);
      run(OP_PERIODS, 4);
      base_ontime[1] = 100;
      table_for(1, 11'd400, rail_phases(1));
      run(OP_PERIODS, 2);
      base_ontime[1] = kept;
      run(OP_PERIODS, 2);
      if (ccm_tri_skips == 0) fail("no skip in forced CCM found a phase resting TRI");
    end
    table_for(1, 11'd400, rail_phases(1));
    run(OP_PERIODS, 2);

    // Skips early in a stop, with the phases still LOW from forced CCM
    begin_phase("stop");
    run(OP_PERIODS, 2);
    rail_if.ss_done[0] = 1'b0;
    rail_if.state[0] = RAIL_STOP;
    rail_if.fall_hold[0] = 1'b1;
    base_ontime[0] = 100;
    run(OP_PERIODS, 3);
    rail_if.fall_hold[0] = 1'b0;
    if (stop_skips == 0 || de_hold_skips == 0)
      fail("no skip in a stop ended a LOW rest, or none met fall_hold");
    set_run(0, 1'b0);
    run(OP_STEPS, 40);
    rail_if.ss_done[0] = 1'b1;
    base_ontime[0] = 2000;
    set_run(0, 1'b1);
    run(OP_PERIODS, 2);

    begin_phase("reset in traffic");
    run(OP_RESET, 3);
    table_for(0, 11'd640, rail_phases(0));
    table_for(1, 11'd400, rail_phases(1));
    rail_if.ss_done = '1;
    set_run(0, 1'b1);
    set_run(1, 1'b1);
    run(OP_PERIODS, 4);

    $display("skips in forced CCM: %0d rested LOW from TRI, %0d before a first pulse, %0d at a DE limit",
             ccm_tri_skips, unfired_skips, de_late_skips);
    $display("skips under fall_hold: %0d before a first pulse rested LOW, %0d in DE mode, %0d ended a gate hold",
             fall_low_skips, de_hold_skips, hold_releases);
    $display("pulses %0d, skipped %0d, edges passed %0d, mid-on by half %0d, by trail %0d", pulses,
             skips, passed_edges, mid_by_half, mid_by_trail);
    $display("skips that ended a LOW rest in light load %0d, in a stop %0d", light_skips,
             stop_skips);
    $display("applies %0d, reloads checked %0d, DE returns %0d, safe %0d, forced %0d, blanked %0d",
             applies, reloads_checked, de_returns, safe_events, forced, blanked);
    $display("edges at max on %0d, at min %0d, turn-ons %0d", max_on_hits, min_edge_hits, turn_ons);
    $display("forced edges refused to a cut phase %0d, shed cuts ended %0d, pulses held before the trigger %0d",
             cut_refused, cut_shed_ends, cut_triggers);
    $display("triggers at a stage flag %0d, dead-time commits %0d, triggers on a kept turn-on delay %0d",
             flag_triggers, dead_commits, dead_moves);
    $display("safe raised on a due trigger %0d", safe_triggers);
    $display("pulse deviations checked %0d, with an overrun %0d, zeros checked %0d", deviations_checked,
             overruns_checked, zeros_checked);
    $display("deviations only D of the last high cycle gives %0d, only D of the cycle before %0d",
             by_last_cycle, by_cycle_before);
    $display("forced pulses past their edge that add the overrun %0d, that leave it out %0d",
             forced_with_overrun, forced_without_overrun);
    if (by_last_cycle != 0 && by_cycle_before != 0)
      fail("pulse deviations follow both readings of the last high cycle");
    if (ATR_EN && (cut_refused == 0 || cut_shed_ends == 0))
      fail("no forced edge met a cut phase, or no shed cut ended");
    if (pulses == 0 || skips == 0 || passed_edges == 0 || mid_by_half == 0 ||
        mid_by_trail == 0 || cut_triggers == 0 || flag_triggers == 0 || dead_moves == 0 ||
        reloads_checked == 0 || de_returns == 0 ||
        safe_events == 0 || safe_triggers == 0 ||
        max_on_hits == 0 || min_edge_hits == 0 ||
        deviations_checked == 0 || overruns_checked == 0 || zeros_checked == 0)
      fail("a required case was not reached");

    if (errors != 0) begin
      $display("%0d errors", errors);
      $display("TEST FAILED");
      $fatal(1, "dpwm_unit");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
