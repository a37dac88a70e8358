// Balance rounds against an integer model of the specification.
module tb_bal
  import vgv_pkg::*;
#(
    parameter bit RAIL1_EN = 1'b1,
    parameter bit ATR_EN = 1'b1,
    parameter bit LIGHT_LOAD_EN = 1'b1,
    parameter bit I2C_EN = 1'b1
);

  localparam int ROUNDS = 400;
  localparam int OFFSET_SHIFT = 4;  // offset filter over 16 rounds
  localparam int TRIM_DELAY = 72;  // snapshot to the first cycle of the new trims

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int errors = 0;
  int rounds_checked = 0;

  always #5 clk = ~clk;

  vgv_cfg_if cfg ();
  vgv_meas_if meas ();
  vgv_table_if tbl ();
  vgv_atr_if atr ();
  vgv_rail_if rail_if ();
  vgv_trim_if trim ();

  vgv_bal #(
      .RAIL1_EN(RAIL1_EN)
  ) u_bal (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg.unit),
      .meas (meas.sink),
      .tbl  (tbl.mon),
      .atr  (atr.sink),
      .rail (rail_if.sink),
      .trim (trim.bal)
  );

  // MODEL STATE
  longint acc[NUM_PHASES];
  longint offset[NUM_PHASES];
  int model_trim[NUM_PHASES];
  longint offset_peak = 0;  // largest offset state in magnitude
  phase_mask_t applied[NUM_RAILS];

  function automatic longint floor_shift(longint value, int bits);
    return value >>> bits;
  endfunction

  function automatic longint clamp(longint value, longint low, longint high);
    return (value < low) ? low : (value > high) ? high : value;
  endfunction

  // R[N] of the phase table
  function automatic longint phase_recip(int count);
    return (count == 0) ? 0 : ((longint'(1) <<< 19) + count - 1) / count;
  endfunction

  // One round from the values of the snapshot cycle
  task automatic model_round(int cur[NUM_PHASES], int pulse[NUM_PHASES], int temp,
                             logic [NUM_RAILS-1:0] hold);
    int g = int'(cfg.bal.gain_shift);
    longint limit = longint'(cfg.bal.trim_limit);
    longint bound = ((limit + 1) <<< (g + 8)) - 1;
    int derate = 0;
    int weight[NUM_PHASES];
    int gcur[NUM_PHASES];
    bit active[NUM_PHASES];
    longint isum[NUM_RAILS];
    longint wsum[NUM_RAILS];
    longint asum[NUM_RAILS];
    longint zsum[NUM_RAILS];
    int count[NUM_RAILS];
    longint mean[NUM_RAILS];
    longint zmean[NUM_RAILS];
    if (temp > int'(cfg.bal.temp_knee)) begin
      derate = ((temp - int'(cfg.bal.temp_knee)) * int'(cfg.bal.derate_slope)) >>> 4;
      if (derate > 255) derate = 255;
    end
    for (int r = 0; r < NUM_RAILS; r++) begin
      isum[r] = 0;
      wsum[r] = 0;
      asum[r] = 0;
      zsum[r] = 0;
      count[r] = 0;
    end
    for (int k = 0; k < NUM_PHASES; k++) begin
      automatic int r = int'(cfg.phase[k].rail);
      active[k] = cfg.bal.enable && cfg.phase[k].enable && applied[r][k] && rail_if.ss_done[r];
      weight[k] = int'(cfg.phase[k].bal_weight) - derate;
      if (weight[k] < 0) weight[k] = 0;
      gcur[k] = int'(clamp(floor_shift(longint'(cur[k]) * longint'(cfg.phase[k].bal_gain), 9),
                           -2048, 2047));
      if (active[k]) begin
        isum[r] += gcur[k];
        wsum[r] += weight[k];
        asum[r] += acc[k];
        zsum[r] += offset[k] + longint'(pulse[k]);
        count[r]++;
      end
    end
    for (int r = 0; r < NUM_RAILS; r++) begin
      mean[r]  = floor_shift(asum[r] * phase_recip(count[r]), 19);
      zmean[r] = floor_shift(zsum[r] * phase_recip(count[r]), 19);
    end
    for (int k = 0; k < NUM_PHASES; k++) begin
      automatic int r = int'(cfg.phase[k].rail);
      automatic longint e;
      automatic longint u;
      automatic longint c;
      if (hold[r]) continue;
      if (!active[k]) begin
        acc[k] = 0;
        offset[k] = 0;
        model_trim[k] = 0;
        continue;
      end
      e = longint'(gcur[k]) * wsum[r] - longint'(weight[k]) * isum[r];
      u = floor_shift(e * ((longint'(1) <<< 26) / ((wsum[r] < 64) ? 64 : wsum[r])), 19);
      acc[k] = clamp(acc[k] - mean[r] + u, -bound, bound);
      c = offset[k] + longint'(pulse[k]) - zmean[r];
      offset[k] = c - floor_shift(c, OFFSET_SHIFT);
      if (offset[k] > offset_peak) offset_peak = offset[k];
      if (-offset[k] > offset_peak) offset_peak = -offset[k];

      // A state past its 22 bits has no defined result, so it is flagged
      if (offset[k] < -(longint'(1) <<< 21) || offset[k] >= (longint'(1) <<< 21)) begin
        errors++;
        $display("ERROR round %0d phase %0d: offset state %0d beyond 22 bits", rounds_checked, k,
                 offset[k]);
      end
      model_trim[k] = int'(clamp(-(floor_shift(acc[k], g + 8) + floor_shift(u, g) +
                                   floor_shift(offset[k], OFFSET_SHIFT)), -limit, limit));
    end
  endtask

  // STIMULUS
  int cur_now[NUM_PHASES];
  int target[NUM_PHASES];
  int pulse_now[NUM_PHASES];
  int pulse_offset[NUM_PHASES];
  int pulse_swing = 30;

  // Pulse deviations scatter by a fixed offset per phase and a random part.
  task automatic new_currents();
    for (int k = 0; k < NUM_PHASES; k++) begin
      cur_now[k] = target[k] + $urandom_range(0, 40) - 20;
      meas.phase_cur[k] = cur_t'(cur_now[k]);
      pulse_now[k] = pulse_offset[k] + $urandom_range(0, 2 * pulse_swing) - pulse_swing;
      trim.pulse[k] = (TIME_W + 1)'(pulse_now[k]);
    end
  endtask

  task automatic apply_table(int rail, phase_mask_t mask);
    @(negedge clk);
    tbl.req[rail]  = 1'b1;
    tbl.ack[rail]  = 1'b1;
    tbl.mask[rail] = mask;
    @(negedge clk);
    tbl.req[rail] = 1'b0;
    tbl.ack[rail] = 1'b0;
    applied[rail] = mask;
  endtask

  task automatic compare_trims(int want[NUM_PHASES], string when);
    for (int k = 0; k < NUM_PHASES; k++) begin
      if (int'(trim.trim[k]) != want[k]) begin
        errors++;
        if (errors < 20)
          $display("ERROR round %0d phase %0d %s: trim %0d, model %0d", rounds_checked, k, when,
                   int'(trim.trim[k]), want[k]);
      end
    end
  endtask

  // Runs rounds from the snapshot cycle and compares the trims at the write
  task automatic run_rounds(int count, bit random_hold);
    repeat (count) begin
      int cur_snap[NUM_PHASES];
      int pulse_snap[NUM_PHASES];
      int trim_before[NUM_PHASES];
      logic [NUM_RAILS-1:0] hold;
      // inputs settle before the snapshot edge
      while (u_bal.round_q != '0) @(negedge clk);
      new_currents();
      hold = random_hold ? NUM_RAILS'($urandom_range(0, 3) == 0 ? $urandom_range(1, 3) : 0) : '0;
      if (!ATR_EN) hold = '0;
      atr.active = hold;
      cur_snap = cur_now;
      pulse_snap = pulse_now;
      trim_before = model_trim;
      model_round(cur_snap, pulse_snap, int'(meas.temp), hold);
      @(negedge clk);
      atr.active = '0;

      // values change between snapshots, which the round must ignore
      new_currents();
      repeat (TRIM_DELAY - 2) @(negedge clk);
      compare_trims(trim_before, "before the write");
      @(negedge clk);
      new_currents();
      compare_trims(model_trim, "at the write");
      rounds_checked++;
    end
  endtask

  initial begin
    cfg.phase = '0;
    cfg.bal = '0;
    meas.phase_cur = '0;
    meas.temp = 12'sd320;
    tbl.req = '0;
    tbl.ack = '0;
    tbl.mask = '0;
    atr.active = '0;
    rail_if.ss_done = '1;
    trim.pulse = '0;
    for (int k = 0; k < NUM_PHASES; k++) begin
      acc[k] = 0;
      offset[k] = 0;
      model_trim[k] = 0;
      pulse_offset[k] = $urandom_range(0, 80) - 40;
      cfg.phase[k].enable = 1'b1;
      cfg.phase[k].rail = RAIL1_EN && (k >= 10);
      cfg.phase[k].bal_weight = 8'd128;
      cfg.phase[k].bal_gain = 10'(512 + $urandom_range(0, 60) - 30);
      target[k] = 400 + $urandom_range(0, 80) - 40;
    end
    for (int r = 0; r < NUM_RAILS; r++) applied[r] = '0;
    cfg.bal.enable = 1'b1;
    cfg.bal.gain_shift = 4'd5;
    cfg.bal.trim_limit = TRIM_W'(64);
    cfg.bal.temp_knee = 12'd800;
    cfg.bal.derate_slope = 8'd16;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Steady currents with a spread, both rails
    apply_table(0, 16'h03ff);
    if (RAIL1_EN) apply_table(1, 16'h3c00);
    run_rounds(100, 1'b0);

    // Drop and add on rail 0, transient holds
    apply_table(0, 16'h00ff);
    run_rounds(60, 1'b1);
    apply_table(0, 16'h03ff);
    run_rounds(60, 1'b1);

    // Rail 0 out of regulation, as in soft start or a hiccup
    rail_if.ss_done[0] = 1'b0;
    run_rounds(10, 1'b0);
    rail_if.ss_done[0] = 1'b1;
    run_rounds(20, 1'b0);

    // Uniform derate above the knee and unequal weights
    meas.temp = 12'sd900;
    cfg.phase[3].bal_weight = 8'd64;
    cfg.phase[12].bal_weight = 8'd200;
    run_rounds(60, 1'b0);

    // Large errors to reach the integrator bound and the trim limit
    target[2] = 1500;
    target[7] = -300;
    cfg.bal.gain_shift = 4'd0;
    run_rounds(60, 1'b0);

    // Widest limit, with the largest shift for the integrator bound
    cfg.bal.trim_limit = TRIM_W'(vgv_regs_pkg::TRIM_LIMIT_MAX);
    run_rounds(30, 1'b0);
    cfg.bal.gain_shift = 4'd15;
    run_rounds(30, 1'b0);

    // Pulse deviations near their range, for the width of the offset filter
    pulse_swing = 4000;
    pulse_offset[4] = 60000;
    pulse_offset[11] = -60000;
    run_rounds(30, 1'b0);

    // Widest spread on one rail, which drives an offset state toward its 22 bits
    pulse_swing = 100;
    for (int k = 0; k < 10; k++) pulse_offset[k] = -65436;
    pulse_offset[4] = 65435;
    run_rounds(60, 1'b0);

    // A phase disabled after its table still takes part while it is in the applied mask
    cfg.phase[5].enable = 1'b0;
    run_rounds(20, 1'b0);
    cfg.phase[5].enable = 1'b1;
    run_rounds(10, 1'b0);

    // Balance off clears every trim
    cfg.bal.enable = 1'b0;
    run_rounds(3, 1'b0);
    for (int k = 0; k < NUM_PHASES; k++)
    if (trim.trim[k] != '0) begin
      errors++;
      $display("ERROR phase %0d trim %0d with balance off", k, int'(trim.trim[k]));
    end

    $display("largest offset state %0d", offset_peak);
    $display("MEASURE bal rounds %0d, trim mismatches %0d", rounds_checked, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
