module tb_phm_offsets
  import vgv_pkg::*;
#(
    parameter bit RAIL1_EN = 1'b1,
    parameter bit ATR_EN = 1'b1,
    parameter bit LIGHT_LOAD_EN = 1'b1,
    parameter bit I2C_EN = 1'b1
);

  localparam longint WATCHDOG = 2_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;
  int tables = 0;

  always #5 clk = ~clk;

  vgv_cfg_if cfg ();
  vgv_table_if tbl ();
  vgv_preload_if preload ();
  vgv_meas_if meas ();
  vgv_atr_if atr ();
  vgv_stat_if stat ();
  vgv_rail_if rail ();
  vgv_ontime_if ontime ();

  vgv_phm #(
      .RAIL1_EN     (RAIL1_EN),
      .LIGHT_LOAD_EN(LIGHT_LOAD_EN)
  ) u_phm (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg.unit),
      .tbl    (tbl.phm),
      .preload(preload.phm),
      .meas   (meas.sink),
      .atr    (atr.sink),
      .stat   (stat.phm_out),
      .rail   (rail.sink),
      .ontime (ontime.mon)
  );

  // WATCHDOG
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) begin
      $display("ERROR watchdog after %0d cycles", cycle);
      $display("TEST FAILED");
      $fatal(1);
    end
  end

  // STIMULUS HELPERS
  task automatic set_phases(input logic [NUM_PHASES-1:0] enable,
                            input logic [NUM_PHASES-1:0] rail_of);
    for (int p = 0; p < NUM_PHASES; p++) begin
      cfg.phase[p].enable = enable[p];
      cfg.phase[p].rail   = rail_of[p];
    end
  endtask

  // Exact round(k P / N), halves up
  function automatic int exact_offset(int k, int period, int count);
    return (2 * k * period + count) / (2 * count);
  endfunction

  // Expected table of one rail from its inputs
  task automatic check_table(input int r, input int period, input int n_max,
                             input logic [NUM_PHASES-1:0] members);
    int available;
    int count;
    int k;
    logic [NUM_PHASES-1:0] mask;
    available = $countones(members);
    count = (n_max < available) ? n_max : available;
    mask = '0;
    k = 0;
    if (tbl.period[r] != COARSE_W'(period)) begin
      $display("ERROR rail %0d period %0d, expected %0d", r, tbl.period[r], period);
      errors++;
    end
    if (int'(tbl.count[r]) != count) begin
      $display("ERROR rail %0d P %0d n_max %0d count %0d, expected %0d", r, period, n_max,
               tbl.count[r], count);
      errors++;
    end
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (members[p] && k < count) begin
        mask[p] = 1'b1;
        if (int'(tbl.offset[p]) != exact_offset(k, period, count)) begin
          $display("ERROR rail %0d P %0d N %0d k %0d phase %0d offset %0d, expected %0d", r,
                   period, count, k, p, tbl.offset[p], exact_offset(k, period, count));
          errors++;
        end
        k++;
      end
    end
    if (tbl.mask[r] != mask) begin
      $display("ERROR rail %0d mask %04h, expected %04h", r, tbl.mask[r], mask);
      errors++;
    end
    tables++;
  endtask

  // Wait for the rail's request, check it, acknowledge it
  task automatic take_table(input int r, input int period, input int n_max,
                            input logic [NUM_PHASES-1:0] members, input int ack_delay = 0);
    int waited;
    waited = 0;
    while (!tbl.req[r]) begin
      @(negedge clk);
      waited++;
      if (waited > 100) begin
        $display("ERROR rail %0d no table request after 100 cycles", r);
        errors++;
        return;
      end
    end
    repeat (ack_delay) @(negedge clk);
    check_table(r, period, n_max, members);
    tbl.ack[r] = 1'b1;
    @(negedge clk);
    tbl.ack[r] = 1'b0;
  endtask

  // WRAPS AND APPLIES OF RAIL 0
  // A wrap every LIGHT_PERIOD cycles, and an offered table acked at a wrap. A light request in a
  // cycle after one with fall_hold high is an error.
  localparam int LIGHT_PERIOD = 640;
  localparam int LIGHT_DWELL = 3;

  int light_phase = 0;
  int light_wraps = 0;
  int light_rise_wrap = -1;  // wrap whose decision raised the light request
  int light_applies = 0;  // tables with light load applied
  int plain_applies = 0;  // tables without it
  int light_keeps = 0;  // preloads of those without it, all KEEP

  task automatic light_step(input int count);
    repeat (count) begin
      bit wrap_now = (light_phase == LIGHT_PERIOD - 1);
      bit held = rail.fall_hold[0];
      bit requested = u_phm.light_req[0];
      bit applied = wrap_now && tbl.req[0];
      bit applied_light = tbl.light[0];
      ontime.wrap[0] = wrap_now;
      tbl.ack[0] = applied;
      @(negedge clk);
      light_phase = (light_phase + 1) % LIGHT_PERIOD;
      if (wrap_now) light_wraps++;
      if (applied && applied_light) light_applies++;
      if (applied && !applied_light) plain_applies++;
      if (preload.req[0] && !preload.use_duty[0] && !stat.phm[0].light) light_keeps++;
      if (u_phm.light_req[0] && !requested && light_rise_wrap < 0) light_rise_wrap = light_wraps;
      if (held && u_phm.light_req[0]) begin
        $display("ERROR light request in the cycle after one with fall_hold high");
        errors++;
      end
    end
    ontime.wrap[0] = 1'b0;
    tbl.ack[0] = 1'b0;
  endtask

  // Rail 0 on phases 0 and 1 at no load enters light load at the third wrap. A paused falling
  // ramp clears the request in the next cycle, the table without light load follows at the
  // next wrap with a KEEP, and no entry is counted while the flag is high. After it falls the
  // entry again needs three wraps.
  task automatic light_fall_case();
    int applies;
    int keeps;
    int entries;
    set_phases(16'h0003, '0);
    cfg.pwm[0].period = 11'(LIGHT_PERIOD);
    cfg.phm[0] = '0;
    cfg.phm[0].n_max = 5'd2;
    cfg.phm[0].n_min = 5'd1;
    cfg.phm[0].dwell = 8'(LIGHT_DWELL);
    cfg.phm[0].light_en = 1'b1;
    cfg.phm[0].light_entry = 12'd80;
    cfg.phm[0].light_exit = 12'd200;
    rail.run[0] = 1'b1;
    rail.ss_done[0] = 1'b1;
    light_step(6 * LIGHT_PERIOD);
    if (!stat.phm[0].light || stat.phm[0].count != 5'd2) begin
      $display("ERROR no two-phase light table at no load after six periods");
      errors++;
    end

    // flag raised between wraps
    light_step(LIGHT_PERIOD / 3);
    rail.fall_hold[0] = 1'b1;
    light_step(1);
    if (u_phm.light_req[0]) begin
      $display("ERROR light request still set in the cycle after fall_hold rose");
      errors++;
    end
    applies = plain_applies;
    keeps = light_keeps;
    entries = light_applies;
    light_rise_wrap = -1;
    light_step(8 * LIGHT_PERIOD);
    if (plain_applies != applies + 1 || light_applies != entries || stat.phm[0].light ||
        light_keeps != keeps + 1) begin
      $display("ERROR exit under fall_hold: %0d tables without light load, %0d with, light %0b, %0d KEEPs",
               plain_applies - applies, light_applies - entries, stat.phm[0].light,
               light_keeps - keeps);
      errors++;
    end
    if (light_rise_wrap >= 0) begin
      $display("ERROR light request rose while fall_hold was high");
      errors++;
    end

    // flag falls just after a wrap
    while (light_phase != 1) light_step(1);
    rail.fall_hold[0] = 1'b0;
    light_rise_wrap = -1;
    applies = light_wraps;
    light_step(5 * LIGHT_PERIOD);
    if (light_rise_wrap != applies + LIGHT_DWELL || !stat.phm[0].light) begin
      $display("ERROR light request at wrap %0d after fall_hold fell, expected %0d, light %0b",
               light_rise_wrap - applies, LIGHT_DWELL, stat.phm[0].light);
      errors++;
    end
    $display("light load and fall_hold: %0d light tables, %0d without, %0d KEEPs", light_applies,
             plain_applies, light_keeps);
    rail.run[0] = 1'b0;
    rail.ss_done[0] = 1'b0;
  endtask

  initial begin
    logic [NUM_PHASES-1:0] members[NUM_RAILS];
    logic [NUM_PHASES-1:0] enable;
    logic [NUM_PHASES-1:0] rail_of;
    int period[NUM_RAILS];
    int n_max[NUM_RAILS];

    cfg.pwm   = '0;
    cfg.phm   = '0;
    cfg.phase = '0;
    tbl.ack   = '0;
    tbl.ready = '0;
    ontime.wrap = '0;
    rail.run = '0;
    rail.ss_done = '0;
    rail.fall_hold = '0;
    atr.active = '0;
    atr.full_phases = '0;
    meas.rail_cur = '0;
    for (int r = 0; r < NUM_RAILS; r++) begin
      cfg.pwm[r].period = 11'd640;
      cfg.phm[r].n_max  = 5'd16;
    end
    set_phases('1, '0);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // EXHAUSTIVE ROUNDING, ALL PHASES ON RAIL 0
    take_table(0, 640, 16, '1);
    if (RAIL1_EN) take_table(1, 640, 16, '0);
    for (int n = 1; n <= NUM_PHASES; n++) begin
      for (int p = PERIOD_MIN; p <= PERIOD_MAX; p++) begin
        cfg.pwm[0].period = COARSE_W'(p);
        cfg.phm[0].n_max  = PHASE_CNT_W'(n);
        @(negedge clk);
        take_table(0, p, n, '1);
      end
    end
    $display("exhaustive: %0d tables checked", tables);

    // RANDOM ASSIGNMENTS ACROSS BOTH RAILS
    for (int i = 0; i < 3000; i++) begin
      enable  = NUM_PHASES'($urandom);
      rail_of = RAIL1_EN ? NUM_PHASES'($urandom) : '0;
      set_phases(enable, rail_of);
      for (int r = 0; r < NUM_RAILS; r++) begin
        members[r] = enable & (r == 0 ? ~rail_of : rail_of);
        period[r] = PERIOD_MIN + int'($urandom_range(0, PERIOD_MAX - PERIOD_MIN));
        n_max[r] = int'($urandom_range(0, 20));
        cfg.pwm[r].period = COARSE_W'(period[r]);
        cfg.phm[r].n_max = PHASE_CNT_W'(n_max[r]);
      end
      @(negedge clk);
      take_table(0, period[0], n_max[0], members[0], int'($urandom_range(0, 3)));
      if (RAIL1_EN) take_table(1, period[1], n_max[1], members[1]);
    end

    // INPUTS CHANGE WHILE A TABLE WAITS FOR ITS ACK
    // The offered table must stay as built, and the newer one must follow.
    set_phases('1, '0);
    cfg.pwm[0].period = 11'd400;
    cfg.phm[0].n_max  = 5'd6;
    @(negedge clk);
    while (!tbl.req[0]) @(negedge clk);
    cfg.pwm[0].period = 11'd1000;
    cfg.phm[0].n_max  = 5'd7;
    repeat (40) @(negedge clk);
    take_table(0, 400, 6, '1);
    take_table(0, 1000, 7, '1);

    // INPUTS CHANGE DURING A BUILD
    cfg.pwm[0].period = 11'd500;
    @(negedge clk);
    repeat (5) @(negedge clk);
    cfg.phm[0].n_max = 5'd3;
    repeat (10) @(negedge clk);
    cfg.pwm[0].period = 11'd999;
    take_table(0, 999, 3, '1);
    repeat (40) @(negedge clk);
    if (tbl.req[0]) begin
      $display("ERROR rail 0 requested a table with no input change");
      errors++;
    end

    // BUILD AND OFFER TIMING
    begin
      int waited;
      cfg.pwm[0].period = 11'd777;
      waited = 0;
      @(negedge clk);
      while (!tbl.req[0] && waited < 100) begin
        @(negedge clk);
        waited++;
      end
      if (waited != 21) begin
        $display("ERROR table request %0d cycles after the input change, expected 22", waited + 1);
        errors++;
      end
      cfg.pwm[0].period = 11'd778;
      repeat (30) @(negedge clk);
      tbl.ack[0] = 1'b1;
      @(negedge clk);
      tbl.ack[0] = 1'b0;
      if (tbl.req[0]) begin
        $display("ERROR request still high in the cycle after the ack");
        errors++;
      end
      @(negedge clk);
      if (!tbl.req[0] || tbl.period[0] != 11'd778) begin
        $display("ERROR newer table not offered two cycles after the ack");
        errors++;
      end
      take_table(0, 778, 3, '1);
    end

    // RAIL 1 ABSENT
    if (!RAIL1_EN && (tbl.req[1] || tbl.mask[1] != '0)) begin
      $display("ERROR rail 1 table activity in a build without rail 1");
      errors++;
    end

    // LIGHT LOAD AND A PAUSED FALLING RAMP
    if (LIGHT_LOAD_EN) light_fall_case();

    $display("MEASURE phm_tables_checked %0d", tables);
    if (errors == 0 && tables > 14000) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("errors %0d, tables %0d", errors, tables);
      $display("TEST FAILED");
      $fatal(1);
    end
  end

endmodule
