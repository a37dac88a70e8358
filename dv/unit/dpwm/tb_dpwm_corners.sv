// Modulator corner cases: the skip flag written at a table apply, and the pending leading edge after reset.
module tb_dpwm_corners
  import vgv_pkg::*;
  import vgv_model_pkg::*;
#(
    parameter bit RAIL1_EN = 1'b1,
    parameter bit ATR_EN = 1'b1,
    parameter bit LIGHT_LOAD_EN = 1'b1,
    parameter bit I2C_EN = 1'b1
);

  localparam int Watchdog = 100_000;

  // CLOCK AND RESET
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;
  int     errors = 0;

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
    if (errors < 20) $display("ERROR cycle %0d: %s", cycle, text);
  endtask

  task automatic step(int count = 1);
    repeat (count) @(negedge clk);
  endtask

  // MODULATOR
  vgv_ontime_if ontime_if ();
  vgv_table_if table_if ();
  vgv_trim_if trim_if ();
  vgv_atr_if atr_if ();
  vgv_pwm_if pwm_if ();
  vgv_cfg_if cfg_if ();
  vgv_stat_if stat_if ();
  vgv_rail_if rail_if ();
  vgv_safe_if safe_if ();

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

  // LONE PHASE SCHEDULER
  logic     phase_rst_n = 1'b0;
  logic     phase_run;
  logic     phase_active;
  logic     phase_crossing;
  time_t    phase_edge;
  pwm_cmd_e phase_state;
  fine_t    phase_fine;
  logic     phase_lead;
  logic     phase_trail;
  logic     phase_mid_on;
  logic     phase_skipped;
  logic     phase_fall_low;

  vgv_dpwm_phase u_phase (
      .clk       (clk),
      .rst_n     (phase_rst_n),
      .run       (phase_run),
      .enabled   (1'b1),
      .active    (phase_active),
      .crossing  (phase_crossing),
      .skip      (1'b0),
      .force_on  (1'b0),
      .blank     (1'b0),
      .blank_low (1'b0),
      .de_mode   (1'b0),
      .fall_hold (1'b0),
      .edge_time (phase_edge),
      .dead_rise (dead_t'(40)),
      .de_ratio  (8'd0),
      .off_need  (14'd231),
      .de_base   (9'd99),
      .in_mask   (phase_active),
      .safe      (1'b0),
      .cut       (1'b0),
      .state_q   (phase_state),
      .fine_q    (phase_fine),
      .lead_q    (phase_lead),
      .trail_q   (phase_trail),
      .mid_on    (phase_mid_on),
      .skipped_q (phase_skipped),
      .fall_low_q(phase_fall_low)
  );

  // SETTINGS
  localparam int Phases = 4;

  pwm_cfg_t pwm;
  time_t    min_edge;
  logic     skip_flag;  // model of the rail's skip flag
  int       applies = 0;
  int       decisions = 0;

  // Offer a table for rail 0 and check the skip flag, the edges and one period of leading edges.
  task automatic apply_table(int period, int count, int ontime_next);
    coarse_t offset[Phases];
    logic old_flag;
    logic new_flag;
    time_t max_on;
    int leads[Phases];
    int skipped[Phases];
    int waited;

    table_if.period[0] = coarse_t'(period);
    table_if.count[0]  = phase_cnt_t'(count);
    table_if.mask[0]   = '0;
    for (int k = 0; k < Phases; k++) begin
      offset[k] = (k < count) ? phase_offset(k, count, coarse_t'(period)) : '0;
      table_if.offset[k] = offset[k];
      table_if.mask[0][k] = (k < count);
    end
    ontime_if.ontime_next[0] = time_t'(ontime_next);
    table_if.req[0] = 1'b1;
    table_if.ready[0] = 1'b1;

    // Apply at the wrap. The acknowledge is combinational, so it is read only
    // after the new request has settled.
    #1;
    waited = 0;
    while (!table_if.ack[0]) begin
      step();
      if (++waited > 2 * PERIOD_MAX) begin
        fail("table not applied");
        return;
      end
    end
    old_flag = skip_flag;
    new_flag = edge_skip(time_t'(ontime_next), min_edge);
    max_on   = max_on_time(coarse_t'(period), pwm.max_duty);
    for (int k = 0; k < Phases; k++) begin
      leads[k]   = 0;
      skipped[k] = 0;
    end

    // One period after the apply
    for (int c = 0; c < period; c++) begin
      step();
      if (c == 0) begin
        table_if.req[0]   = 1'b0;
        table_if.ready[0] = 1'b0;
        if (ontime_if.skip[0] != new_flag)
          fail($sformatf(
               "on-time %0d, min edge %0d at the apply: skip flag %0b, model %0b",
               ontime_next,
               min_edge,
               ontime_if.skip[0],
               new_flag
               ));
        for (int k = 0; k < Phases; k++) begin
          time_t expected;
          expected = edge_value(time_t'(ontime_next), '0, max_on, min_edge);
          if (u_dpwm.edge_q[k] != expected)
            fail($sformatf(
                 "phase %0d edge %0d after the apply, model %0d", k, u_dpwm.edge_q[k], expected));
        end
      end
      for (int k = 0; k < Phases; k++) begin
        leads[k] += int'(pwm_if.lead[k]);
        skipped[k] += int'(pwm_if.skipped[k]);
      end
    end

    // A phase at offset 0 decides in the apply cycle, with the flag that was in force then.
    for (int k = 0; k < Phases; k++) begin
      logic flag;
      if (k >= count) begin
        if (leads[k] != 0 || skipped[k] != 0) fail($sformatf("inactive phase %0d fired", k));
        continue;
      end
      flag = (offset[k] == 0) ? old_flag : new_flag;
      if (leads[k] != int'(!flag) || skipped[k] != int'(flag))
        fail($sformatf(
             "P %0d N %0d on-time %0d: phase %0d made %0d pulses and %0d skips, model %0d",
             period,
             count,
             ontime_next,
             k,
             leads[k],
             skipped[k],
             int'(!flag)
             ));
      decisions++;
    end
    skip_flag = new_flag;
    applies++;
  endtask

  // SKIP FLAG AT THE APPLY
  task automatic check_apply();
    cfg_if.pwm = '0;
    cfg_if.phm = '0;
    cfg_if.phase = '0;
    pwm.period = 11'd160;
    pwm.min_on = 8'd4;
    pwm.min_off = 8'd6;
    pwm.dead_rise = dead_t'(40);
    pwm.dead_fall = dead_t'(36);
    pwm.max_duty = 8'd192;
    for (int r = 0; r < NUM_RAILS; r++) cfg_if.pwm[r] = pwm;
    for (int k = 0; k < Phases; k++) cfg_if.phase[k].enable = 1'b1;
    min_edge = edge_min(pwm);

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
    rail_if.state = '{default: RAIL_REGULATE};
    rail_if.run = 2'b01;
    rail_if.ss_done = 2'b01;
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
    skip_flag = 1'b1;  // set after reset

    wait (rst_n);
    step(3);

    apply_table(200, 4, int'(min_edge));
    apply_table(320, 3, int'(min_edge) - 1);
    apply_table(160, 4, int'(min_edge));
    apply_table(500, 2, int'(min_edge) + 1);
    apply_table(240, 4, int'(min_edge) - 1);
    apply_table(240, 3, int'(min_edge));
    apply_table(1000, 4, int'(min_edge) + 300);
    apply_table(180, 4, int'(min_edge));
  endtask

  // PENDING LEADING EDGE AFTER RESET
  // A running, active phase waits for a crossing after every reset. The third
  // reset comes while the pulse of the second crossing is still high.
  int reset_leads = 0;
  int reset_checks = 0;

  task automatic check_phase_reset();
    phase_run = 1'b1;
    phase_active = 1'b1;
    phase_crossing = 1'b0;
    phase_edge = time_t'(6 * 32 + 5);

    for (int round = 0; round < 3; round++) begin
      phase_rst_n = 1'b0;
      step(3);
      phase_rst_n = 1'b1;
      for (int c = 0; c < 40; c++) begin
        step();
        if (phase_lead || phase_state == PWM_HIGH)
          fail("phase fired after reset without a crossing");
        reset_checks++;
      end

      phase_crossing = 1'b1;
      step();
      phase_crossing = 1'b0;
      for (int c = 0; c < ((round == 1) ? 3 : 40); c++) begin
        reset_leads += int'(phase_lead);
        step();
      end
    end
  endtask

  // SEQUENCE
  bit apply_done = 1'b0;
  bit phase_done = 1'b0;

  initial begin
    check_apply();
    apply_done = 1'b1;
  end

  initial begin
    check_phase_reset();
    phase_done = 1'b1;
  end

  initial begin
    step(4);
    rst_n = 1'b1;
    wait (phase_done);
    wait (apply_done);

    $display("corners: %0d applies, %0d skip decisions, %0d cycles after reset, %0d leads",
             applies, decisions, reset_checks, reset_leads);
    if (reset_leads != 3) fail($sformatf("%0d leading edges from three crossings", reset_leads));
    if (errors == 0 && applies == 8 && decisions >= 24) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("%0d errors", errors);
      $display("TEST FAILED");
      $fatal(1);
    end
  end

endmodule
