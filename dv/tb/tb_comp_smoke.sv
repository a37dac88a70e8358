// Directed smoke test of the compensator with hand-derived on-times.
module tb_comp_smoke;
  import vgv_pkg::*;

  localparam int unsigned WATCHDOG = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   errors = 0;
  int   cycle = 0;

  vgv_sample_if sample_if ();
  vgv_ontime_if ontime_if ();
  vgv_table_if table_if ();
  vgv_atr_if atr_if ();
  vgv_preload_if preload_if ();
  vgv_cfg_if cfg_if ();
  vgv_stat_if stat_if ();
  vgv_rail_if rail_if ();

  vgv_comp u_comp (
      .clk       (clk),
      .rst_n     (rst_n),
      .sample_if (sample_if),
      .ontime_if (ontime_if),
      .table_if  (table_if),
      .atr_if    (atr_if),
      .preload_if(preload_if),
      .cfg_if    (cfg_if),
      .stat_if   (stat_if),
      .rail_if   (rail_if)
  );

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED: watchdog");
      $fatal(1);
    end
  end

  // SAMPLE AND EXPECT
  // Expect the on-time strobe exactly `delay` cycles after the sample cycle.
  task automatic check_ontime(input int rail, input int delay, input int expected,
                              input string what);
    repeat (delay - 1) begin
      @(posedge clk);
      #1;
      if (ontime_if.valid[rail]) begin
        $display("ERROR %s: early strobe", what);
        errors++;
      end
    end
    @(posedge clk);
    #1;
    if (!ontime_if.valid[rail]) begin
      $display("ERROR %s: no strobe", what);
      errors++;
    end else if (int'(ontime_if.ontime[rail]) != expected) begin
      $display("ERROR %s: ontime %0d, expected %0d", what, ontime_if.ontime[rail], expected);
      errors++;
    end
  endtask

  task automatic sample_expect(input int rail, input int err, input int expected,
                               input string what);
    @(negedge clk);
    sample_if.valid       = '0;
    sample_if.valid[rail] = 1'b1;
    sample_if.err[rail]   = err_t'(err);
    fork
      check_ontime(rail, 2, expected, what);
      begin
        @(negedge clk);
        sample_if.valid = '0;
      end
    join
    repeat (7) @(negedge clk);
  endtask

  task automatic expect_silent(input int rail, input int err, input string what);
    @(negedge clk);
    sample_if.valid       = '0;
    sample_if.valid[rail] = 1'b1;
    sample_if.err[rail]   = err_t'(err);
    @(negedge clk);
    sample_if.valid = '0;
    repeat (4) begin
      @(posedge clk);
      #1;
      if (ontime_if.valid[rail]) begin
        $display("ERROR %s: unexpected strobe", what);
        errors++;
      end
    end
    repeat (4) @(negedge clk);
  endtask

  initial begin
    coef_bank_t zero_bank;
    coef_bank_t prop_bank;
    coef_bank_t integ_bank;

    zero_bank             = '0;
    prop_bank             = '0;
    prop_bank.b0          = coef_t'(1 << 14);
    integ_bank            = '0;
    integ_bank.ki         = coef_t'(1 << 12);

    sample_if.valid       = '0;
    sample_if.err         = '0;
    sample_if.stale       = '0;
    sample_if.sense_fault = '0;
    ontime_if.wrap        = '0;
    ontime_if.apply       = '0;
    ontime_if.skip        = '0;
    table_if.req          = '0;
    table_if.period       = {11'd640, 11'd640};
    table_if.light        = '0;
    table_if.ack          = '0;
    atr_if.force_on       = '0;
    atr_if.blank          = '0;
    atr_if.blank_low      = '0;
    atr_if.active         = '0;
    atr_if.full_phases    = '0;
    atr_if.settle         = '0;
    preload_if.req        = '0;
    preload_if.use_duty   = '0;
    preload_if.duty       = '0;
    rail_if.run           = '0;
    rail_if.start         = '0;
    rail_if.start_duty    = '0;
    rail_if.hold          = '0;
    rail_if.event_preload = '0;
    for (int r = 0; r < NUM_RAILS; r++) begin
      cfg_if.pwm[r]         = PWM_CFG_RESET;  // max_on 15360, min pulse 160 at P = 640
      cfg_if.comp[r].int_hi = 16'sh7fff;
      cfg_if.comp[r].int_lo = -16'sh8000;
      cfg_if.bank[r][0]     = prop_bank;
      cfg_if.bank[r][1]     = integ_bank;
    end
    cfg_if.bank_sel = '0;

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    rail_if.run = '1;
    repeat (10) @(negedge clk);

    // PROPORTIONAL: 640 * 2^14 * e / 2^19 = 20 e
    sample_expect(0, 10, 200, "proportional rail 0");
    sample_expect(1, 7, 140, "proportional rail 1");

    // COLLISION: rail 0 after 2 cycles, rail 1 after 3
    @(negedge clk);
    sample_if.valid = 2'b11;
    sample_if.err   = {err_t'(12), err_t'(10)};
    fork
      check_ontime(0, 2, 200, "collision rail 0");
      check_ontime(1, 3, 240, "collision rail 1");
      begin
        @(negedge clk);
        sample_if.valid = '0;
      end
    join
    repeat (8) @(negedge clk);

    // INTEGRATOR: 640 * 2^12 * 4 * k / 2^19 = 20 k
    cfg_if.bank_sel[0] = 1'b1;
    for (int k = 1; k <= 10; k++) sample_expect(0, 4, 20 * k, "integrator");

    // ANTI-WINDUP: e = 200 steps 1000 per sample from a cleared state
    rail_if.run[0] = 1'b0;
    repeat (3) @(negedge clk);
    rail_if.run[0] = 1'b1;
    repeat (2) @(negedge clk);
    for (int k = 1; k <= 15; k++) sample_expect(0, 200, 1000 * k, "ramp to clamp");
    for (int k = 0; k < 4; k++) sample_expect(0, 200, 15360, "clamped");
    sample_expect(0, 0, 15000, "integrator held at the clamp");

    // RAIL OFF CLEARS THE STATE
    rail_if.run[0] = 1'b0;
    repeat (3) @(negedge clk);
    if (ontime_if.ontime[0] != '0) begin
      $display("ERROR on-time not cleared while off");
      errors++;
    end
    expect_silent(0, 50, "rail off");
    rail_if.run[0] = 1'b1;
    repeat (2) @(negedge clk);
    sample_expect(0, 0, 0, "restart from zero");

    // PRELOAD OF DUTY 0.25: 640 * 32 / 4 = 5120
    @(negedge clk);
    preload_if.req[0]      = 1'b1;
    preload_if.use_duty[0] = 1'b1;
    preload_if.duty[0]     = 16'h4000;
    @(negedge clk);
    preload_if.req[0] = 1'b0;
    sample_expect(0, 0, 0, "preload sample sent from the old state");
    sample_expect(0, 0, 5120, "after preload");

    // TRANSIENT FREEZE
    atr_if.active[0] = 1'b1;
    expect_silent(0, 30, "frozen");
    atr_if.active[0] = 1'b0;
    sample_expect(0, 0, 5120, "after handback");

    // PERIOD CHANGE TO 320: 320 * 32 / 4 = 2560
    @(negedge clk);
    table_if.period[0] = 11'd320;
    table_if.req[0]    = 1'b1;
    repeat (8) @(negedge clk);
    sample_expect(0, 0, 5120, "sample before apply");
    repeat (2) @(negedge clk);
    if (!table_if.ready[0]) begin
      $display("ERROR table not ready");
      errors++;
    end
    if (int'(ontime_if.ontime_next[0]) != 2560) begin
      $display("ERROR ontime_next %0d, expected 2560", ontime_if.ontime_next[0]);
      errors++;
    end
    ontime_if.apply[0] = 1'b1;
    @(negedge clk);
    ontime_if.apply[0] = 1'b0;
    table_if.req[0]    = 1'b0;
    repeat (3) @(negedge clk);
    sample_expect(0, 0, 2560, "after period change");

    if (stat_if.comp[0].duty != 16'h4000) begin
      $display("ERROR status duty %h", stat_if.comp[0].duty);
      errors++;
    end

    // ENTRY PRELOAD AT THE START OF AN EVENT
    // A phase-manager DUTY of 0.5 (5120 at P = 320) pending at the rise of active, or requested
    // in that cycle, is dropped, so the handback stays at 0.25 (2560).
    @(negedge clk);
    preload_if.req[0]      = 1'b1;
    preload_if.use_duty[0] = 1'b1;
    preload_if.duty[0]     = 16'h8000;
    @(negedge clk);
    preload_if.req[0] = 1'b0;
    atr_if.active[0]  = 1'b1;
    expect_silent(0, 0, "frozen after an entry preload");
    atr_if.active[0] = 1'b0;
    sample_expect(0, 0, 2560, "entry preload pending at the event start");

    @(negedge clk);
    atr_if.active[0]  = 1'b1;
    preload_if.req[0] = 1'b1;
    @(negedge clk);
    preload_if.req[0] = 1'b0;
    expect_silent(0, 0, "frozen with an entry preload in the first event cycle");
    atr_if.active[0] = 1'b0;
    sample_expect(0, 0, 2560, "entry preload in the first event cycle");

    // A start preload of 0.125 (1280) pending at the rise is taken by the frozen frame, and a
    // phase-manager DUTY in the same cycle changes nothing.
    @(negedge clk);
    rail_if.start[0]      = 1'b1;
    rail_if.start_duty[0] = 16'h2000;
    @(negedge clk);
    rail_if.start[0]  = 1'b0;
    atr_if.active[0]  = 1'b1;
    preload_if.req[0] = 1'b1;
    @(negedge clk);
    preload_if.req[0] = 1'b0;
    expect_silent(0, 0, "frozen frame with a start preload");
    atr_if.active[0] = 1'b0;
    sample_expect(0, 0, 1280, "start preload pending at the event start");

    // A phase-manager DUTY of 0.375 (3840) in the second event cycle is taken by the frozen frame.
    @(negedge clk);
    atr_if.active[0] = 1'b1;
    @(negedge clk);
    preload_if.req[0]  = 1'b1;
    preload_if.duty[0] = 16'h6000;
    @(negedge clk);
    preload_if.req[0] = 1'b0;
    expect_silent(0, 0, "frozen frame with a later entry preload");
    atr_if.active[0] = 1'b0;
    sample_expect(0, 0, 3840, "entry preload inside the event");

    repeat (10) @(negedge clk);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
