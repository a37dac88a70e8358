// Dead time, min on and min off of the modulator and gate swept at the pins.
module tb_dpwm_dead
  import vgv_pkg::*;
  import vgv_model_pkg::*;
#(
    parameter bit RAIL1_EN = 1'b1,
    parameter bit ATR_EN = 1'b1,
    parameter bit LIGHT_LOAD_EN = 1'b1,
    parameter bit I2C_EN = 1'b1
);

  localparam int Watchdog = 4_000_000;
  localparam longint Never = -(64'sd1 << 40);
  localparam int Phases = 2;  // phases on rail 0, the rest disabled
  localparam int Period = 640;
  localparam int DeadList[23] = '{
      32,
      33,
      47,
      63,
      64,
      65,
      95,
      96,
      97,
      127,
      128,
      129,
      159,
      160,
      161,
      191,
      192,
      193,
      223,
      224,
      225,
      254,
      255
  };

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;
  string part = "reset";

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $display("ERROR watchdog after %0d cycles", cycle);
      $display("TEST FAILED");
      $fatal(1);
    end
  end

  task automatic fail(string text);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d [%s] %s", cycle, part, text);
  endtask

  task automatic step(int count = 1);
    repeat (count) @(negedge clk);
  endtask

  // MODULATOR AND GATE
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
  fine_t    [NUM_PHASES-1:0] pwm_fine;

  vgv_dpwm u_dpwm (
      .clk      (clk),
      .rst_n    (rst_n),
      .ontime_if(ontime_if),
      .table_if (table_if),
      .trim_if  (trim_if),
      .atr_if   (atr_if),
      .pwm_if   (pwm_if),
      .cfg_if   (cfg_if),
      .stat_if  (stat_if),
      .rail_if  (rail_if),
      .safe_if  (safe_if)
  );

  vgv_gate u_gate (
      .clk     (clk),
      .rst_n   (rst_n),
      .pwm_if  (pwm_if),
      .safe_if (safe_if),
      .cfg_if  (cfg_if),
      .pwm_cmd (pwm_cmd),
      .pwm_fine(pwm_fine)
  );

  // SETTINGS
  pwm_cfg_t pwm;
  time_t min_edge;
  logic check_low = 1'b0;  // low intervals end only at leading edges
  logic check_spans = 1'b0;  // off while the settings change

  function automatic time_t max_on_now(coarse_t period);
    return max_on_time(period, pwm.max_duty);
  endfunction

  // MODULATOR MODEL
  // Written from the phase scheduler rules for rail 0 without trims, diode
  // emulation or blanking, which this bench never drives. The rail stays in forced CCM.
  int unsigned m_count;
  coarse_t m_period;
  phase_mask_t m_mask;
  coarse_t m_offset[NUM_PHASES];
  time_t m_edge[NUM_PHASES];
  logic m_skip;
  logic m_apply;

  pwm_cmd_e m_state[NUM_PHASES];
  fine_t m_fine[NUM_PHASES];
  logic m_lead[NUM_PHASES];
  logic m_forced[NUM_PHASES];
  logic m_trail[NUM_PHASES];
  logic m_skipped[NUM_PHASES];
  logic m_fall_low[NUM_PHASES];
  logic m_fired[NUM_PHASES];  // a pulse since run rose
  int unsigned m_local[NUM_PHASES];
  logic m_pending[NUM_PHASES];
  longint m_trail_time[NUM_PHASES];

  int unsigned leads = 0;
  int unsigned forced_leads = 0;
  int unsigned skips = 0;
  int unsigned min_off_waits = 0;

  function automatic logic enabled(int k);
    return cfg_if.phase[k].enable && !cfg_if.phase[k].rail;
  endfunction

  task automatic model_reset();
    m_count  = 0;
    m_period = coarse_t'(Period);
    m_mask   = '0;
    m_skip   = 1'b1;
    m_apply  = 1'b0;
    for (int k = 0; k < NUM_PHASES; k++) begin
      m_offset[k]     = '0;
      m_edge[k]       = '0;
      m_state[k]      = PWM_TRI;
      m_fine[k]       = '0;
      m_lead[k]       = 1'b0;
      m_forced[k]     = 1'b0;
      m_trail[k]      = 1'b0;
      m_skipped[k]    = 1'b0;
      m_fall_low[k]   = 1'b0;
      m_fired[k]      = 1'b0;
      m_local[k]      = 0;
      m_pending[k]    = 1'b0;
      m_trail_time[k] = Never;
    end
  endtask

  task automatic model_step();
    longint      next_start;
    logic        wrap;
    int unsigned count_next;
    coarse_t     period_next;
    phase_mask_t mask_next;
    coarse_t     offset_next [NUM_PHASES];
    time_t       edge_next   [NUM_PHASES];
    logic        skip_next;
    logic        run;
    logic        forcing;
    logic        fall_hold;

    next_start = (cycle + 1) * 32;
    run = rail_if.run[0];
    fall_hold = rail_if.fall_hold[0];
    forcing = atr_if.force_on[0];

    // Period counter and table apply
    wrap = (m_count == int'(m_period) - 1);
    m_apply = wrap && table_if.req[0] && table_if.ready[0];
    count_next = wrap ? 0 : m_count + 1;
    period_next = m_apply ? table_if.period[0] : m_period;
    mask_next = m_apply ? table_if.mask[0] : m_mask;
    for (int k = 0; k < NUM_PHASES; k++)
      offset_next[k] = (m_apply && table_if.mask[0][k]) ? table_if.offset[k] : m_offset[k];

    // Edge registers and skip flag
    skip_next = m_skip;
    for (int k = 0; k < NUM_PHASES; k++) edge_next[k] = m_edge[k];
    if (m_apply) begin
      for (int k = 0; k < NUM_PHASES; k++)
      if (!cfg_if.phase[k].rail)
        edge_next[k] = edge_value(ontime_if.ontime_next[0], '0, max_on_now(period_next), min_edge);
      skip_next = edge_skip(ontime_if.ontime_next[0], min_edge);
    end else if (ontime_if.valid[0]) begin
      for (int k = 0; k < NUM_PHASES; k++)
      if (!cfg_if.phase[k].rail)
        edge_next[k] = edge_value(ontime_if.ontime[0], '0, max_on_now(m_period), min_edge);
      skip_next = edge_skip(ontime_if.ontime[0], min_edge);
    end
    if (!run) skip_next = 1'b1;

    // Phase schedulers
    for (int k = 0; k < NUM_PHASES; k++) begin
      logic     active_next;
      logic     crossing;
      logic     off_passed;
      int       coarse;
      int       fine;
      pwm_cmd_e state;

      state = m_state[k];
      active_next = mask_next[k];
      crossing = (count_next == int'(offset_next[k])) && active_next && enabled(k) && !forcing;
      off_passed = (next_start - m_trail_time[k]) >=
          longint'(pwm.min_off) * 32 + longint'(pwm.dead_fall);
      m_lead[k] = 1'b0;
      m_forced[k] = 1'b0;
      m_trail[k] = 1'b0;
      m_skipped[k] = 1'b0;
      m_fall_low[k] = 1'b0;
      m_fine[k] = '0;
      m_local[k] = (m_local[k] < 2047) ? m_local[k] + 1 : 2047;

      if (!run || !enabled(k)) begin
        if (state == PWM_HIGH) begin
          m_trail[k] = 1'b1;
          m_trail_time[k] = next_start;
        end
        m_state[k]   = PWM_TRI;
        m_pending[k] = 1'b0;
        m_fired[k]   = 1'b0;
      end else if (forcing) begin
        if (state != PWM_HIGH) begin
          if (off_passed) begin
            m_state[k]   = PWM_HIGH;
            m_lead[k]    = 1'b1;
            m_forced[k]  = 1'b1;
            m_local[k]   = 0;
            m_pending[k] = 1'b0;
          end else begin
            min_off_waits++;
          end
        end
      end else if (state == PWM_HIGH) begin
        coarse = int'(m_edge[k][TIME_W-1:FINE_W]);
        fine   = int'(m_edge[k][FINE_W-1:0]);
        if (coarse <= int'(m_local[k])) begin
          m_trail[k] = 1'b1;
          m_fine[k] = (coarse == int'(m_local[k])) ? fine_t'(fine) : '0;
          m_state[k] = (active_next && enabled(k)) ? PWM_LOW : PWM_TRI;
          m_trail_time[k] = next_start + longint'(m_fine[k]);
        end
        if (crossing) m_pending[k] = 1'b1;
      end else begin
        if ((m_pending[k] || crossing) && off_passed) begin
          if (!m_skip) begin
            m_state[k] = PWM_HIGH;
            m_lead[k]  = 1'b1;
            m_local[k] = 0;
          end else begin
            // forced CCM rests LOW at a skip once the phase has fired, or while the falling
            // ramp is paused
            m_skipped[k] = 1'b1;
            if (m_fired[k] || fall_hold) m_state[k] = PWM_LOW;
            m_fall_low[k] = !m_fired[k] && fall_hold;
          end
          m_pending[k] = 1'b0;
        end else begin
          if ((m_pending[k] || crossing) && !off_passed) min_off_waits++;
          m_pending[k] = m_pending[k] || crossing;
        end
        if (!m_lead[k] && !active_next && m_state[k] == PWM_LOW) m_state[k] = PWM_TRI;
      end

      if (m_lead[k]) m_fired[k] = 1'b1;

      if (k < Phases) begin
        leads += int'(m_lead[k]);
        forced_leads += int'(m_forced[k]);
        skips += int'(m_skipped[k]);
      end
    end

    m_count  = count_next;
    m_period = period_next;
    m_mask   = mask_next;
    m_skip   = skip_next;
    for (int k = 0; k < NUM_PHASES; k++) begin
      m_offset[k] = offset_next[k];
      m_edge[k]   = edge_next[k];
    end
  endtask

  // GATE MODEL
  // Fed with the requests the modulator showed, so that a gate error is not
  // masked by the modulator check.
  pwm_cmd_e req_state[NUM_PHASES];
  fine_t req_fine[NUM_PHASES];
  logic req_lead[NUM_PHASES];
  logic req_forced[NUM_PHASES];
  logic req_fall_low[NUM_PHASES];

  pwm_cmd_e g_cmd[NUM_PHASES];
  fine_t g_fine[NUM_PHASES];
  longint g_off[NUM_PHASES];  // last turn-off, fine steps
  logic g_hold[NUM_PHASES];
  logic g_await[NUM_PHASES];  // leading edge seen, high side not yet on

  int unsigned rise_waits = 0;  // HIGH held back by the dead time
  int unsigned rise_fine = 0;  // HIGH placed by the dead time inside a cycle
  int unsigned rise_edge32 = 0;  // exactly one cycle of dead time left
  int unsigned fall_waits = 0;
  int unsigned fall_fine = 0;
  int unsigned fall_edge32 = 0;
  int unsigned fast_forced = 0;
  int unsigned rest_waits = 0;  // LOW after a fall_low held back by the dead time
  int unsigned rest_fine = 0;  // LOW after a fall_low placed by the dead time inside a cycle
  int unsigned rest_at_once = 0;
  int unsigned vanished = 0;  // pulses that never turned the high side on

  task automatic gate_reset();
    for (int k = 0; k < NUM_PHASES; k++) begin
      g_cmd[k]   = PWM_TRI;
      g_fine[k]  = '0;
      g_off[k]   = Never;
      g_hold[k]  = 1'b1;
      g_await[k] = 1'b0;
    end
  endtask

  task automatic gate_turn_on(int k, pwm_cmd_e target, longint start, longint low_bound);
    longint dead;
    longint need;
    longint at;

    dead = (target == PWM_HIGH) ? longint'(pwm.dead_rise) : longint'(pwm.dead_fall);
    need = dead - (start - g_off[k]);
    at   = (need > low_bound) ? need : low_bound;
    if (req_fall_low[k] && k < Phases) begin
      if (at > 31) rest_waits++;
      else if (need > 0) rest_fine++;
      else rest_at_once++;
    end
    if (target == PWM_HIGH) begin
      if (need == 32) rise_edge32++;
      if (at > 31) rise_waits++;
      else if (need > 0) rise_fine++;
    end else begin
      if (need == 32) fall_edge32++;
      if (at > 31) fall_waits++;
      else if (need > 0) fall_fine++;
    end
    if (at <= 31) begin
      g_cmd[k]  = target;
      g_fine[k] = fine_t'(at);
    end
  endtask

  task automatic gate_turn_off(int k, longint start, fine_t fine);
    if (g_cmd[k] != PWM_TRI) begin
      g_cmd[k]  = PWM_TRI;
      g_fine[k] = fine;
      g_off[k]  = start + longint'(fine);
    end
  endtask

  task automatic gate_step();
    longint start;
    start = (cycle + 1) * 32;
    for (int k = 0; k < NUM_PHASES; k++) begin
      g_fine[k] = '0;
      if (!cfg_if.phase[k].enable || safe_if.safe[k]) begin
        gate_turn_off(k, start, '0);
        g_hold[k] = 1'b1;
      end else if (g_hold[k] && !req_lead[k] && !req_fall_low[k]) begin
        gate_turn_off(k, start, '0);
      end else if (req_lead[k]) begin
        g_hold[k] = 1'b0;
        if (req_forced[k] && g_cmd[k] == PWM_TRI) begin
          fast_forced++;
          gate_turn_on(k, PWM_HIGH, start, 0);
        end else begin
          // A leading edge counts a turn-off even on a phase that is already TRI.
          gate_turn_off(k, start, '0);
          g_off[k] = start;
        end
      end else if (req_state[k] == g_cmd[k]) begin
        g_fine[k] = '0;
      end else if (req_state[k] == PWM_TRI || g_cmd[k] != PWM_TRI) begin
        gate_turn_off(k, start, req_fine[k]);
      end else begin
        gate_turn_on(k, req_state[k], start, longint'(req_fine[k]));
      end

      // A fall_low ends the hold, and its LOW request goes through as any other
      if (req_fall_low[k] && cfg_if.phase[k].enable && !safe_if.safe[k]) g_hold[k] = 1'b0;

      // Pulses lost between the modulator and the pins
      if (req_lead[k]) g_await[k] = 1'b1;
      if (g_cmd[k] == PWM_HIGH) begin
        g_await[k] = 1'b0;
      end else if (g_await[k] && !req_lead[k] && req_state[k] != PWM_HIGH) begin
        g_await[k] = 1'b0;
        if (check_spans && k < Phases) begin
          vanished++;
          if (pwm.min_on != 0) fail($sformatf("phase %0d pulse lost, min on %0d", k, pwm.min_on));
        end
      end
    end
  endtask

  // MODEL CLOCKING
  // Inputs change only at the falling edge, so they are read here as the
  // values of the cycle that ends. The modulator outputs are taken from the
  // copy made at the falling edge.
  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
      gate_reset();
    end else begin
      if (table_if.ack[0] !== (m_count == int'(m_period) - 1 && table_if.req[0] && table_if.ready[0]))
        fail($sformatf("ack %0b at count %0d of %0d", table_if.ack[0], m_count, m_period));
      model_step();
      gate_step();
    end
  end

  // PIN MONITOR
  // Intervals are measured on the stage timeline, in fine steps after the
  // fine delay.
  pwm_cmd_e pin_cmd[NUM_PHASES];
  longint pin_change[NUM_PHASES];  // time of the last change
  longint pin_off[NUM_PHASES];  // last turn-off
  longint pin_high_off[NUM_PHASES];  // last turn-off of the high side
  int unsigned pin_changes = 0;
  int unsigned high_turn_ons = 0;
  int unsigned checked_high = 0;
  int unsigned checked_low = 0;
  int unsigned checked_off = 0;
  int unsigned cycle_windows = 0;
  int unsigned compares = 0;

  task automatic pin_reset();
    for (int k = 0; k < NUM_PHASES; k++) begin
      pin_cmd[k]      = PWM_TRI;
      pin_change[k]   = Never;
      pin_off[k]      = Never;
      pin_high_off[k] = Never;
    end
  endtask

  task automatic pin_event(int k);
    pwm_cmd_e now;
    longint   at;
    longint   length;

    now = pwm_cmd[k];
    at  = cycle * 32 + longint'(pwm_fine[k]);
    pin_changes++;
    if (now != PWM_TRI && pin_cmd[k] != PWM_TRI)
      fail($sformatf("phase %0d changes from %s to %s directly", k, pin_cmd[k].name(), now.name()));

    // Dead time from the last turn-off
    if (now != PWM_TRI) begin
      length = at - pin_off[k];
      if (now == PWM_HIGH && length < longint'(pwm.dead_rise))
        fail($sformatf(
             "phase %0d high side on %0d steps after the turn-off, dead time %0d",
             k,
             length,
             pwm.dead_rise
             ));
      if (now == PWM_LOW && length < longint'(pwm.dead_fall))
        fail($sformatf(
             "phase %0d low side on %0d steps after the turn-off, dead time %0d",
             k,
             length,
             pwm.dead_fall
             ));
    end

    // Spans cut by a change of the settings are not checked
    if (!check_spans) begin
      if (now == PWM_TRI) pin_off[k] = at;
      pin_high_off[k] = Never;
      pin_cmd[k] = now;
      pin_change[k] = at;
      return;
    end

    // Not-high interval
    if (now == PWM_HIGH) begin
      high_turn_ons++;
      if (pin_high_off[k] != Never) begin
        length = at - pin_high_off[k];
        checked_off++;
        if (length < longint'(pwm.min_off) * 32 + longint'(pwm.dead_fall))
          fail($sformatf(
               "phase %0d not high for %0d steps, min off %0d cycles, dead time %0d",
               k,
               length,
               pwm.min_off,
               pwm.dead_fall
               ));
      end
    end

    // High and low intervals
    if (now == PWM_TRI) begin
      length = at - pin_change[k];
      if (pin_cmd[k] == PWM_HIGH) begin
        checked_high++;
        pin_high_off[k] = at;
        if (length < longint'(pwm.min_on) * 32)
          fail($sformatf("phase %0d high for %0d steps, min on %0d cycles", k, length, pwm.min_on));
      end
      if (pin_cmd[k] == PWM_LOW && check_low) begin
        checked_low++;
        if (length < longint'(pwm.min_off) * 32)
          fail($sformatf("phase %0d low for %0d steps, min off %0d cycles", k, length, pwm.min_off
               ));
      end
      pin_off[k] = at;
    end

    // One change per cycle at the stage
    if (pwm.min_on != 0 && pwm.min_off != 0) begin
      cycle_windows++;
      if (at - pin_change[k] < 32)
        fail($sformatf("phase %0d changes twice within %0d steps", k, at - pin_change[k]));
    end

    pin_cmd[k] = now;
    pin_change[k] = at;
  endtask

  always @(negedge clk) begin
    if (!rst_n) begin
      pin_reset();
    end else begin
      for (int k = 0; k < NUM_PHASES; k++) begin
        if (pwm_cmd[k] != pin_cmd[k]) pin_event(k);
        else if (pwm_fine[k] != '0)
          fail($sformatf("phase %0d fine code %0d without a change", k, pwm_fine[k]));
        if (pwm_cmd[k] === 2'b11) fail($sformatf("phase %0d command 11", k));
      end
    end

    // Modulator and gate against the models
    for (int k = 0; k < NUM_PHASES; k++) begin
      if (rst_n && k < Phases) begin
        if (pwm_if.state[k] != m_state[k] || pwm_if.fine[k] != m_fine[k] ||
            pwm_if.lead[k] != m_lead[k] || pwm_if.forced[k] != m_forced[k] ||
            pwm_if.trail[k] != m_trail[k] || pwm_if.skipped[k] != m_skipped[k] ||
            pwm_if.fall_low[k] != m_fall_low[k])
          fail($sformatf(
               {
                 "phase %0d request %0d/%0d lead %0b forced %0b trail %0b skipped %0b fall_low %0b, ",
                 "model %0d/%0d %0b %0b %0b %0b %0b"
               },
               k,
               int'(pwm_if.state[k]),
               pwm_if.fine[k],
               pwm_if.lead[k],
               pwm_if.forced[k],
               pwm_if.trail[k],
               pwm_if.skipped[k],
               pwm_if.fall_low[k],
               int'(m_state[k]),
               m_fine[k],
               m_lead[k],
               m_forced[k],
               m_trail[k],
               m_skipped[k],
               m_fall_low[k]
               ));
      end
      if (pwm_cmd[k] !== g_cmd[k] || pwm_fine[k] !== g_fine[k])
        fail($sformatf(
             "phase %0d pins %s/%0d, model %s/%0d",
             k,
             pwm_cmd[k].name(),
             pwm_fine[k],
             g_cmd[k].name(),
             g_fine[k]
             ));
      compares++;
      req_state[k]    = pwm_if.state[k];
      req_fine[k]     = pwm_if.fine[k];
      req_lead[k]     = pwm_if.lead[k];
      req_forced[k]   = pwm_if.forced[k];
      req_fall_low[k] = pwm_if.fall_low[k];
    end
  end

  // STIMULUS
  task automatic set_inputs();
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
    for (int k = 0; k < Phases; k++) cfg_if.phase[k].enable = 1'b1;
    ontime_if.valid = '0;
    ontime_if.ontime = '0;
    ontime_if.ontime_next = '0;
    table_if.req = '0;
    table_if.ready = '0;
    table_if.period = '{default: coarse_t'(Period)};
    table_if.mask = '0;
    table_if.count = '0;
    table_if.offset = '0;
    table_if.light = '0;
    table_if.recip = '0;
    trim_if.trim = '0;
    atr_if.force_on = '0;
    atr_if.blank = '0;
    atr_if.blank_low = '0;
    atr_if.active = '0;
    atr_if.full_phases = '0;
    atr_if.settle = '0;
    rail_if.state = '{default: RAIL_REGULATE};
    rail_if.run = '0;
    rail_if.ss_done = '1;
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

  // Settings change with the rail stopped, long after every interval has passed.
  task automatic configure(int min_on, int min_off, int dead_rise, int dead_fall, int max_duty);
    check_spans = 1'b0;
    rail_if.run = '0;
    step(300);
    pwm.period = coarse_t'(Period);
    pwm.min_on = 8'(min_on);
    pwm.min_off = 8'(min_off);
    pwm.dead_rise = dead_t'(dead_rise);
    pwm.dead_fall = dead_t'(dead_fall);
    pwm.max_duty = 8'(max_duty);
    cfg_if.pwm = '{default: pwm};
    min_edge = edge_min(pwm);
    step(4);
    rail_if.run = 2'b01;
    step(2);
    check_spans = 1'b1;
  endtask

  task automatic strobe(int ontime);
    ontime_if.ontime[0] = time_t'(ontime);
    ontime_if.valid[0]  = 1'b1;
    step();
    ontime_if.valid[0] = 1'b0;
  endtask

  task automatic wait_off();
    int waited = 0;
    while (m_state[0] == PWM_HIGH) begin
      step();
      if (++waited > 4 * Period) begin
        fail("phase 0 does not end its pulse");
        return;
      end
    end
  endtask

  // DEAD TIME BEFORE A FORCED TURN-ON
  // Phases that are enabled but in no applied mask turn off into TRI with the
  // fine code of their edge. A forced leading edge placed a whole number of
  // cycles later, with every fine code, walks the distance from that turn-off
  // to the requested turn-on through every fine step.
  int unsigned placed = 0;

  task automatic force_at(longint lead_cycle);
    while (cycle < lead_cycle - 1) step();
    atr_if.force_on[0] = 1'b1;
    step(3);
    atr_if.force_on[0] = 1'b0;
    step();
    wait_off();
  endtask

  task automatic sweep_forced(int min_on, int min_off, int dead_rise, int dead_fall);
    int span;
    part = $sformatf("forced, min on %0d, min off %0d, dead %0d/%0d", min_on, min_off, dead_rise,
                     dead_fall);
    configure(min_on, min_off, dead_rise, dead_fall, 192);
    span = (dead_rise + 63) / 32 + 2;
    for (int fine = 0; fine < 32; fine++) begin
      int ontime;
      ontime = ((int'(min_edge) >> 5) + 6) * 32 + fine;
      strobe(ontime);
      step(2);
      force_at(cycle + 4);
      for (int gap = 1; gap <= span; gap++) begin
        longint lead_cycle;
        lead_cycle = (m_trail_time[0] >> 5) + gap;
        if (lead_cycle - 1 < cycle) continue;
        force_at(lead_cycle);
        placed++;
      end
    end
  endtask

  // MIN ON AND MIN OFF AT THE PINS
  // Two active phases at offsets 0 and P/2. The on-time walks in fine steps
  // across min_edge, then across the length at which min off delays the next
  // leading edge, each value held for two periods.
  task automatic sweep_pulses(int min_on, int min_off, int dead_rise, int dead_fall);
    int first;
    int limit;
    part = $sformatf("pulses, min on %0d, min off %0d, dead %0d/%0d", min_on, min_off, dead_rise,
                     dead_fall);
    configure(min_on, min_off, dead_rise, dead_fall, 255);

    first = int'(min_edge) - 4;
    for (int ontime = first; ontime <= first + 40; ontime++) begin
      strobe(ontime);
      step(2 * Period - 1);
    end

    limit = Period * 32 - min_off * 32 - dead_fall;
    if (limit > int'(max_on_now(coarse_t'(Period)))) limit = int'(max_on_now(coarse_t'(Period)));
    for (int ontime = limit - 24; ontime <= limit + 24; ontime++) begin
      strobe(ontime);
      step(2 * Period - 1);
    end
  endtask

  // DEAD TIME AFTER NORMAL EDGES
  // Every trailing-edge fine code, one period each, with the rise and fall dead
  // times taken from opposite ends of the list.
  task automatic sweep_edges(int dead_rise, int dead_fall);
    part = $sformatf("edges, dead %0d/%0d", dead_rise, dead_fall);
    configure(1, 1, dead_rise, dead_fall, 192);
    for (int fine = 0; fine < 32; fine++) begin
      strobe(int'(min_edge) + 64 + fine);
      step(Period - 1);
    end
  endtask

  // LOW REST OF AN UNFIRED PHASE
  // With the rail skipping and its falling ramp paused, phase 0 is disabled for one cycle a
  // few cycles before its crossing. That turns its LOW rest off and clears its first pulse,
  // so the skip at the crossing rests it LOW again through a fall_low, one dead time after
  // the turn-off. The distance walks across the dead time.
  task automatic sweep_fall_low(int dead_fall);
    part = $sformatf("fall_low, dead fall %0d", dead_fall);
    configure(1, 1, 32, dead_fall, 192);
    strobe(int'(min_edge) + 64);
    step(2 * Period);
    strobe(int'(min_edge) - 1);
    step(Period);
    rail_if.fall_hold[0] = 1'b1;
    for (int gap = 1; gap <= (dead_fall + 63) / 32 + 1; gap++) begin
      int target;
      target = (int'(m_offset[0]) - 1 - gap + 2 * Period) % Period;
      while (m_count != target) step();
      cfg_if.phase[0].enable = 1'b0;
      step();
      cfg_if.phase[0].enable = 1'b1;
      step(Period / 2);
    end
    rail_if.fall_hold[0] = 1'b0;
    strobe(int'(min_edge) + 64);
    step(2 * Period);
  endtask

  task automatic apply_table();
    int waited = 0;
    table_if.period[0] = coarse_t'(Period);
    table_if.mask[0]   = '0;
    table_if.count[0]  = phase_cnt_t'(Phases);
    for (int k = 0; k < Phases; k++) begin
      table_if.mask[0][k] = 1'b1;
      table_if.offset[k]  = phase_offset(k, Phases, coarse_t'(Period));
    end
    ontime_if.ontime_next[0] = time_t'(int'(min_edge) + 100);
    table_if.req[0] = 1'b1;
    table_if.ready[0] = 1'b1;
    while (!m_apply) begin
      step();
      if (++waited > 2 * Period) begin
        fail("table not applied");
        break;
      end
    end
    table_if.req[0]   = 1'b0;
    table_if.ready[0] = 1'b0;
  endtask

  // SEQUENCE
  int unsigned forced_waits;

  initial begin
    set_inputs();
    pwm = PWM_CFG_RESET;
    min_edge = edge_min(pwm);
    step(4);
    rst_n = 1'b1;
    step(4);

    // Dead time swept across its range
    foreach (DeadList[i]) sweep_forced(1, 0, DeadList[i], 32);
    sweep_forced(1, 0, 255, 255);
    sweep_forced(1, 1, 255, 32);
    sweep_forced(255, 0, 255, 32);
    sweep_forced(0, 0, 200, 40);
    forced_waits = min_off_waits;
    $display("forced: %0d placements, %0d fast turn-ons, %0d min-off waits", placed, fast_forced,
             min_off_waits);

    // Min on and min off at their extremes
    part = "table";
    configure(1, 0, 32, 32, 255);
    apply_table();
    check_low = 1'b1;
    foreach (DeadList[i]) sweep_edges(DeadList[i], DeadList[$size(DeadList)-1-i]);
    sweep_pulses(1, 0, 32, 32);
    sweep_pulses(1, 0, 255, 255);
    sweep_pulses(2, 2, 48, 48);
    sweep_pulses(1, 1, 64, 96);
    sweep_pulses(1, 255, 32, 255);
    sweep_pulses(255, 1, 32, 32);
    sweep_pulses(255, 255, 255, 255);
    sweep_pulses(0, 255, 255, 32);
    sweep_pulses(0, 0, 32, 32);
    foreach (DeadList[i]) if (i % 3 == 0 || i == $size(DeadList) - 1) sweep_fall_low(DeadList[i]);
    rail_if.run = '0;
    step(40);

    $display("pins: %0d changes, %0d high, %0d low and %0d not-high intervals, %0d windows",
             pin_changes, checked_high, checked_low, checked_off, cycle_windows);
    $display("model: %0d leads, %0d forced, %0d skips, %0d compares", leads, forced_leads, skips,
             compares);
    $display("pulses not seen at the pins, all at min on 0: %0d", vanished);
    $display("rise: %0d waits, %0d inside a cycle, %0d at 32 short; fall: %0d, %0d, %0d",
             rise_waits, rise_fine, rise_edge32, fall_waits, fall_fine, fall_edge32);
    $display("LOW rests after fall_low: %0d waits, %0d inside a cycle, %0d at once", rest_waits,
             rest_fine, rest_at_once);

    // The sweep must reach the decisive distances
    if (rise_edge32 < 100 || fall_edge32 < 10 || rise_fine < 500 || fall_fine < 500)
      fail("sweep missed the dead-time boundary");
    if (placed < 3000 || skips == 0 || forced_waits == 0 || min_off_waits == forced_waits)
      fail("sweep too short");
    if (rest_waits == 0 || rest_fine == 0 || rest_at_once == 0)
      fail("fall_low sweep missed the dead-time boundary");

    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("%0d errors", errors);
      $display("TEST FAILED");
      $fatal(1);
    end
  end

endmodule
