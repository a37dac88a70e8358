// Smoke test of the modulator and gate on one rail with pin-level checks.
module tb_dpwm_smoke;
  import vgv_pkg::*;

  localparam int unsigned Phases = 4;
  localparam int unsigned Watchdog = 40000;

  // CLOCK AND RESET
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT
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

  // SETTINGS OF THE RUN
  int     errors = 0;
  int     period = 160;
  int     dead_rise = 40;
  int     dead_fall = 36;
  int     min_on = 4;
  int     min_off = 6;
  int     max_duty = 192;
  longint apply_cycle = -1;  // cycle with count 0 after the last apply
  int     offsets                                                      [Phases];

  function automatic int expected_edge(int ontime, int trim, int per);
    int value;
    int low;
    int high;
    value = ontime + trim;
    low   = min_on * 32 + dead_rise;
    high  = (per * max_duty) / 8;
    if (value > high) value = high;
    if (value < low) value = low;
    return value;
  endfunction

  task automatic fail(string text);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, text);
  endtask

  // PIN MONITOR
  // Pulses and low-side turn-ons at the pins, and the strobes of the requested state, per phase.
  longint   pin_start  [Phases] [$];
  longint   pin_end    [Phases] [$];
  longint   lead_cycle [Phases] [$];
  longint   trail_cycle[Phases] [$];
  longint   pin_low    [Phases] [$];
  longint   skip_cycle [Phases] [$];
  longint   fall_cycle [Phases] [$];
  int       mid_count  [Phases];
  pwm_cmd_e prev_cmd   [Phases];
  longint   pin_off    [Phases];

  always @(negedge clk) begin
    if (rst_n) begin
      for (int k = 0; k < Phases; k++) begin
        if (pwm_cmd[k] != prev_cmd[k]) begin
          if (pwm_cmd[k] == PWM_HIGH) pin_start[k].push_back(cycle * 32 + pwm_fine[k]);
          if (prev_cmd[k] == PWM_HIGH) pin_end[k].push_back(cycle * 32 + pwm_fine[k]);
          if (pwm_cmd[k] == PWM_LOW) pin_low[k].push_back(cycle * 32 + pwm_fine[k]);
          if (pwm_cmd[k] == PWM_TRI) pin_off[k] = cycle * 32 + pwm_fine[k];
        end
        prev_cmd[k] = pwm_cmd[k];
        if (pwm_if.lead[k]) lead_cycle[k].push_back(cycle);
        if (pwm_if.trail[k]) trail_cycle[k].push_back(cycle);
        if (pwm_if.mid_on[k]) mid_count[k]++;
        if (pwm_if.skipped[k]) skip_cycle[k].push_back(cycle);
        if (pwm_if.fall_low[k]) fall_cycle[k].push_back(cycle);
      end
    end
  end

  task automatic clear_monitor();
    for (int k = 0; k < Phases; k++) begin
      pin_start[k].delete();
      pin_end[k].delete();
      lead_cycle[k].delete();
      trail_cycle[k].delete();
      mid_count[k] = 0;
      pin_low[k].delete();
      skip_cycle[k].delete();
      fall_cycle[k].delete();
    end
  endtask

  // Phase k's next crossing of its offset, as the cycle that shows its lead or skip strobe
  function automatic longint next_crossing(int k);
    longint at;
    at = cycle + 1;
    while ((at - apply_cycle) % period != offsets[k]) at++;
    return at;
  endfunction

  // A fall_low rests phase k LOW as any LOW request from TRI, one dead time after the last
  // turn-off and no earlier than the cycle after the strobe. Returns the expected turn-on.
  task automatic check_rest_low(int k, longint off_at, string label);
    longint expected;
    if (fall_cycle[k].size() == 0) begin
      fail($sformatf("%s: phase %0d skipped with no fall_low", label, k));
      return;
    end
    if (skip_cycle[k].find_first with (item == fall_cycle[k][0]).size() == 0)
      fail($sformatf("%s: phase %0d fall_low without its skip", label, k));
    expected = (fall_cycle[k][0] + 1) * 32;
    if (off_at + dead_fall > expected) expected = off_at + dead_fall;
    if (pin_low[k].size() == 0 || pin_low[k][0] != expected)
      fail($sformatf(
           "%s: phase %0d low side on at %0d, expected %0d",
           label,
           k,
           (pin_low[k].size() == 0) ? -1 : pin_low[k][0],
           expected
           ));
    if (pwm_cmd[k] != PWM_LOW) fail($sformatf("%s: phase %0d left its LOW rest", label, k));
  endtask

  // DRIVERS
  task automatic step(int n = 1);
    repeat (n) @(negedge clk);
  endtask

  task automatic send_ontime(int value);
    ontime_if.ontime[0] = time_t'(value);
    ontime_if.valid[0]  = 1'b1;
    step();
    ontime_if.valid[0] = 1'b0;
  endtask

  // Offer a table and wait for its apply at a wrap.
  task automatic apply_table(int per, int next_ontime);
    int waited;
    table_if.period[0] = coarse_t'(per);
    table_if.mask[0]   = '0;
    for (int k = 0; k < Phases; k++) begin
      offsets[k] = (2 * k * per + Phases) / (2 * Phases);
      table_if.offset[k] = coarse_t'(offsets[k]);
      table_if.mask[0][k] = 1'b1;
    end
    ontime_if.ontime_next[0] = time_t'(next_ontime);
    table_if.req[0] = 1'b1;
    table_if.ready[0] = 1'b1;
    waited = 0;
    while (!table_if.ack[0]) begin
      if (ontime_if.apply[0] || (waited > 1200)) fail("table not applied at a wrap");
      step();
      waited++;
    end
    if (!stat_if.wrap[0]) fail("ack outside the wrap cycle");
    apply_cycle = cycle + 1;
    period = per;
    step();
    table_if.req[0]   = 1'b0;
    table_if.ready[0] = 1'b0;
  endtask

  // Every pulse of a phase starts dead_rise after the cycle after its lead and
  // ends edge fine steps after that cycle.
  task automatic check_pulses(int edge_value, string label);
    int checked;
    checked = 0;
    for (int k = 0; k < Phases; k++) begin
      int made;
      made = 0;
      foreach (lead_cycle[k][i]) begin
        longint base;
        int start_index;
        base = (lead_cycle[k][i] + 1) * 32;
        if ((lead_cycle[k][i] - apply_cycle) % period != offsets[k])
          fail($sformatf(
               "%s: phase %0d lead at count %0d, offset %0d",
               label,
               k,
               (lead_cycle[k][i] - apply_cycle) % period,
               offsets[k]
               ));
        start_index = -1;
        foreach (pin_start[k][j]) if (pin_start[k][j] >= base && start_index < 0) start_index = j;
        if (start_index < 0) continue;
        if (pin_start[k][start_index] != base + dead_rise)
          fail($sformatf(
               "%s: phase %0d turn-on at %0d, expected %0d",
               label,
               k,
               pin_start[k][start_index],
               base + dead_rise
               ));
        foreach (pin_end[k][j]) begin
          if (pin_end[k][j] > pin_start[k][start_index]) begin
            if (pin_end[k][j] != base + edge_value)
              fail($sformatf(
                   "%s: phase %0d turn-off at %0d, expected %0d",
                   label,
                   k,
                   pin_end[k][j],
                   base + edge_value
                   ));
            made++;
            break;
          end
        end
      end
      if (made < 2) fail($sformatf("%s: phase %0d made %0d pulses", label, k, made));
      if (mid_count[k] < trail_cycle[k].size() - 1 || mid_count[k] > trail_cycle[k].size() + 1)
        fail(
            $sformatf(
            "%s: phase %0d %0d mid-on for %0d pulses", label, k, mid_count[k], trail_cycle[k].size()
            ));
      checked += made;
    end
    $display("%s: %0d pulses checked", label, checked);
  endtask

  // SEQUENCE
  initial begin
    int ontime;
    int edge_value;
    int trims[Phases];

    // configuration
    cfg_if.pwm   = '0;
    cfg_if.phm   = '0;
    cfg_if.phase = '0;
    for (int r = 0; r < NUM_RAILS; r++) begin
      cfg_if.pwm[r].period = 11'(period);
      cfg_if.pwm[r].min_on = 8'(min_on);
      cfg_if.pwm[r].min_off = 8'(min_off);
      cfg_if.pwm[r].dead_rise = 8'(dead_rise);
      cfg_if.pwm[r].dead_fall = 8'(dead_fall);
      cfg_if.pwm[r].max_duty = 8'(max_duty);
      cfg_if.phm[r].de_ratio = 8'd8;
    end
    for (int k = 0; k < Phases; k++) cfg_if.phase[k].enable = 1'b1;

    ontime_if.valid = '0;
    ontime_if.ontime = '0;
    ontime_if.ontime_next = '0;
    table_if.req = '0;
    table_if.ready = '0;
    table_if.period = '0;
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
    for (int k = 0; k < Phases; k++) prev_cmd[k] = PWM_TRI;

    step(4);
    rst_n = 1'b1;
    step(2);
    for (int k = 0; k < NUM_PHASES; k++)
    if (pwm_cmd[k] != PWM_TRI || pwm_fine[k] != 0) fail("output not TRI after reset");

    // first table, rail running
    apply_table(160, 0);
    rail_if.run[0] = 1'b1;
    rail_if.ss_done[0] = 1'b1;
    clear_monitor();
    for (int n = 0; n < 3 * period; n++) begin
      step();
      for (int k = 0; k < Phases; k++)
      if (pwm_cmd[k] != PWM_TRI) fail($sformatf("phase %0d left TRI before its first on-time", k));
    end
    for (int k = 0; k < Phases; k++)
    if (skip_cycle[k].size() < 2 || fall_cycle[k].size() != 0)
      fail($sformatf(
           "phase %0d made %0d skips and %0d fall_low strobes before its first on-time",
           k,
           skip_cycle[k].size(),
           fall_cycle[k].size()
           ));

    // LOW REST BEFORE THE FIRST PULSE
    // A paused falling ramp rests the unfired phases LOW at their next skip. Nothing has
    // turned off since reset, so the low side turns on in the cycle after the strobe.
    rail_if.fall_hold[0] = 1'b1;
    clear_monitor();
    step(period + 2);
    for (int k = 0; k < Phases; k++) check_rest_low(k, -1_000_000, "first rest");
    rail_if.fall_hold[0] = 1'b0;

    // EDGE REGISTER AT N+1 FROM THE ON-TIME STROBE
    for (int i = 0; i < 40; i++) begin
      ontime = $urandom_range(0, 160 * 32);
      for (int k = 0; k < Phases; k++) begin
        trims[k] = $urandom_range(0, 400) - 200;
        trim_if.trim[k] = trim_t'(trims[k]);
      end
      send_ontime(ontime);
      for (int k = 0; k < Phases; k++) begin
        edge_value = expected_edge(ontime, trims[k], period);
        if (u_dpwm.edge_q[k] != time_t'(edge_value))
          fail($sformatf("edge_q[%0d] = %0d, expected %0d", k, u_dpwm.edge_q[k], edge_value));
      end
      if (ontime_if.skip[0] != (ontime < min_on * 32 + dead_rise)) fail("skip flag");
      step($urandom_range(7, 20));
    end

    // PULSES AT THE PINS, CONSTANT ON-TIME
    trim_if.trim = '0;
    ontime = 37 * 32 + 13;
    send_ontime(ontime);
    step(2 * period);
    clear_monitor();
    step(6 * period);
    check_pulses(expected_edge(ontime, 0, period), "steady");

    // SKIPPED PULSES
    send_ontime(min_on * 32 + dead_rise - 1);
    step(2 * period);
    clear_monitor();
    step(3 * period);
    for (int k = 0; k < Phases; k++)
    if (pin_start[k].size() != 0) fail("pulse made while skipping");
    for (int k = 0; k < Phases; k++)
    if (pwm_cmd[k] != PWM_LOW) fail("skipped phase left its low state");

    // LOW REST AFTER A DISABLE
    // A one-cycle disable turns phase 3 off, sets its hold and clears its first pulse. Without
    // fall_hold it stays TRI through its skips, and with fall_hold its next skip rests it LOW.
    // Phase 2 is disabled two cycles before its crossing under fall_hold, so its low side
    // waits out the dead time from that turn-off.
    begin
      longint off_at;
      longint crossing_at;
      dead_fall = 200;
      cfg_if.pwm[0].dead_fall = 8'(dead_fall);
      cfg_if.phase[3].enable = 1'b0;
      step();
      cfg_if.phase[3].enable = 1'b1;
      step();
      off_at = pin_off[3];
      clear_monitor();
      for (int n = 0; n < 2 * period; n++) begin
        step();
        if (pwm_cmd[3] != PWM_TRI) fail("disabled phase left TRI without fall_hold");
      end
      if (skip_cycle[3].size() < 2 || fall_cycle[3].size() != 0)
        fail($sformatf(
             "disabled phase made %0d skips and %0d fall_low strobes without fall_hold",
             skip_cycle[3].size(),
             fall_cycle[3].size()
             ));

      rail_if.fall_hold[0] = 1'b1;
      clear_monitor();
      step(period + 2);
      check_rest_low(3, off_at, "rest after a disable");

      crossing_at = next_crossing(2);
      if (crossing_at - cycle < 4) crossing_at += period;
      step(int'(crossing_at - cycle) - 3);
      cfg_if.phase[2].enable = 1'b0;
      step();
      cfg_if.phase[2].enable = 1'b1;
      clear_monitor();
      step(period / 2);
      if (pin_off[2] != (crossing_at - 2) * 32)
        fail($sformatf("phase 2 off at %0d, expected %0d", pin_off[2], 32 * crossing_at - 64));
      if (fall_cycle[2].size() == 0 || fall_cycle[2][0] != crossing_at)
        fail($sformatf("phase 2 fall_low not at its crossing %0d", crossing_at));
      check_rest_low(2, pin_off[2], "rest in the dead time");
      rail_if.fall_hold[0] = 1'b0;
      dead_fall = 36;
      cfg_if.pwm[0].dead_fall = 8'(dead_fall);
    end

    // PERIOD CHANGE WITH EDGE RELOAD
    ontime = 50 * 32 + 7;
    send_ontime(ontime);
    step(period);
    apply_table(240, 75 * 32 + 21);
    for (int k = 0; k < Phases; k++)
    if (u_dpwm.edge_q[k] != time_t'(expected_edge(75 * 32 + 21, 0, 240)))
      fail("edge not reloaded at the apply");
    step(2 * period);
    clear_monitor();
    step(5 * period);
    check_pulses(expected_edge(75 * 32 + 21, 0, 240), "period change");

    // SAFE REQUEST AND RELEASE THROUGH THE NEXT LEADING EDGE
    begin
      longint release_cycle;
      wait (pwm_if.lead[1]);
      step(10);
      safe_if.safe[1] = 1'b1;
      step();
      if (pwm_cmd[1] != PWM_TRI) fail("safe did not reach the pins in one cycle");
      step(3);
      safe_if.safe[1] = 1'b0;
      release_cycle   = cycle;
      clear_monitor();
      while (lead_cycle[1].size() == 0) begin
        if (pwm_cmd[1] != PWM_TRI) fail("phase left TRI before its next leading edge");
        step();
      end
      step(period);
      if (pin_start[1].size() == 0 || pin_start[1][0] != (lead_cycle[1][0] + 1) * 32 + dead_rise)
        fail("first turn-on after release not one dead time after the leading edge");
      if (lead_cycle[1][0] - release_cycle < 100) fail("pulse restarted in the cut period");
    end

    // SAFE STATE WITH THE LOW SIDE ON
    begin
      longint cut_at;
      wait (pwm_if.lead[2]);
      step(12);
      safe_if.safe[2] = 1'b1;
      safe_if.safe_low[2] = 1'b1;
      step();
      cut_at = cycle;
      if (pwm_cmd[2] != PWM_TRI) fail("safe low did not turn the high side off in one cycle");
      while (pwm_cmd[2] != PWM_LOW && cycle < cut_at + 8) step();
      if (cycle * 32 + pwm_fine[2] != cut_at * 32 + dead_fall)
        fail($sformatf(
             "safe low side on at %0d, expected %0d",
             cycle * 32 + pwm_fine[2],
             cut_at * 32 + dead_fall
             ));
      step(4);
      safe_if.safe[2] = 1'b0;
      safe_if.safe_low[2] = 1'b0;
      step();
      if (pwm_cmd[2] != PWM_TRI) fail("released phase did not go TRI");
      step(period);
    end

    // FORCE AND BLANK
    begin
      step(period / 8);
      atr_if.force_on[0] = 1'b1;
      step();
      for (int k = 0; k < Phases; k++)
      if (pwm_if.state[k] != PWM_HIGH && (trail_cycle[k].size() == 0
            || cycle - trail_cycle[k][$] > min_off + 3))
        fail($sformatf("phase %0d not forced high at n+1", k));
      step(min_off + 3);
      for (int k = 0; k < Phases; k++)
      if (pwm_if.state[k] != PWM_HIGH) fail("forced phase not high after min off");
      atr_if.force_on[0] = 1'b0;
      atr_if.blank[0] = 1'b1;
      step();
      for (int k = 0; k < Phases; k++)
      if (pwm_if.state[k] != PWM_TRI) fail("blank did not end the pulse at n+1");
      step(period);
      atr_if.blank[0] = 1'b0;
      step(2 * period);
    end

    // DIODE EMULATION DURING SOFT START
    begin
      int de_checked;
      de_checked = 0;
      rail_if.ss_done[0] = 1'b0;
      ontime = 30 * 32 + 5;
      send_ontime(ontime);
      step(2 * period);
      clear_monitor();
      for (int n = 0; n < 800; n++) begin
        for (int k = 0; k < Phases; k++) begin
          if (pwm_if.trail[k]) begin
            automatic int e = expected_edge(ontime, 0, period);
            automatic int ratio_cycles = ((e - dead_rise) * 8) >> 8;
            automatic int min_cycles = ((e % 32) + dead_fall + 63) >> 5;
            automatic int d = (ratio_cycles > min_cycles) ? ratio_cycles : min_cycles;
            automatic longint t = cycle;
            fork
              begin
                automatic int phase = k;
                automatic longint trail_at = t;
                automatic int wait_cycles = d;
                while (cycle < trail_at + wait_cycles) begin
                  if (pwm_if.state[phase] != PWM_LOW) fail("DE low interval ended early");
                  step();
                end
                if (pwm_if.state[phase] != PWM_TRI) fail("DE low interval not ended at T + D");
                de_checked++;
              end
            join_none
          end
        end
        step();
      end
      wait fork;
      check_pulses(expected_edge(ontime, 0, period), "pulses from TRI");
      if (de_checked < 4) fail("too few DE intervals seen");
      $display("diode emulation: %0d intervals checked", de_checked);
    end

    // RUN LOW
    rail_if.run[0] = 1'b0;
    step(2);
    for (int k = 0; k < Phases; k++) if (pwm_cmd[k] != PWM_TRI) fail("run low left a phase on");

    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
  end

  initial begin
    #(Watchdog * 10);
    $display("TEST FAILED");
    $fatal(1, "watchdog");
  end

endmodule
