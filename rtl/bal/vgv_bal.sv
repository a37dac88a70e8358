// Current balance: per-phase error integrators and on-time trims.
module vgv_bal
  import vgv_pkg::*;
#(
    parameter bit RAIL1_EN = 1'b1
) (
    input logic            clk,
    input logic            rst_n,
          vgv_cfg_if.unit  cfg,
          vgv_meas_if.sink meas,
          vgv_table_if.mon tbl,
          vgv_atr_if.sink  atr,
          vgv_rail_if.sink rail,
          vgv_trim_if.bal  trim
);

  localparam int unsigned ROUND_W = $clog2(BAL_ROUND);
  localparam int unsigned GAIN_W = 10;
  localparam int unsigned WEIGHT_W = 8;
  localparam int unsigned WSUM_W = 13;
  localparam int unsigned GPROD_W = CUR_W + GAIN_W + 1;
  localparam int unsigned ERR_W_BAL = 25;  // |G W| and |w S| both stay below 2^23
  localparam int unsigned UNORM_W = 27;
  localparam int unsigned ACC_W = 36;  // holds the bound at the widest limit and shift
  localparam int unsigned ASUM_W = ACC_W + 4;
  localparam int unsigned WRECIP_W = 21;  // floor(2^26 / W), W at least 64
  localparam int unsigned WRECIP_SHIFT = 26;
  localparam logic [WSUM_W-1:0] WSUM_MIN = 13'd64;
  localparam int unsigned UPROD_W = ERR_W_BAL + WRECIP_W + 1;
  localparam int unsigned SUM_W = ACC_W + 2;
  localparam int unsigned TEMP_DIFF_W = VT_W + 2;
  localparam int unsigned DPROD_W = VT_W + 8 - 4;  // product of diff and slope, over 16
  localparam int unsigned DEV_W = TIME_W + 1;
  localparam int unsigned OFF_W = TIME_W + BAL_OFFSET_SHIFT + 2;  // 16 times the offset term
  localparam int unsigned OSUM_W = OFF_W + 1;
  localparam int unsigned ZSUM_W = OSUM_W + 4;

  // Schedule within a round, in values of the round counter
  localparam int unsigned PASS1_FIRST = 4;
  localparam int unsigned PASS1_LAST = PASS1_FIRST + NUM_PHASES - 1;
  localparam int unsigned RECIP_AT = PASS1_LAST + 2;
  localparam int unsigned MEAN_FIRST = RECIP_AT + 1;
  localparam int unsigned MEAN_LAST = MEAN_FIRST + PHASE_RECIP_W - 1;
  localparam int unsigned DIVIDE_FIRST = RECIP_AT;
  localparam int unsigned DIVIDE_LAST = DIVIDE_FIRST + WRECIP_W - 1;
  localparam int unsigned PASS2_FIRST = DIVIDE_LAST + 2;
  localparam int unsigned PASS2_LAST = PASS2_FIRST + NUM_PHASES - 1;
  localparam int unsigned WRITE_AT = BAL_LATENCY - 1;

  typedef logic signed [ERR_W_BAL-1:0] bal_err_t;
  typedef logic signed [UNORM_W-1:0] unorm_t;
  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [ASUM_W-1:0] asum_t;
  typedef logic signed [DEV_W-1:0] dev_t;
  typedef logic signed [OFF_W-1:0] off_t;
  typedef logic signed [OSUM_W-1:0] osum_t;
  typedef logic signed [ZSUM_W-1:0] zsum_t;

  typedef struct packed {
    logic       valid;
    phase_idx_t phase;
    logic       rail;
    logic       active;
    logic       hold;
  } tag_t;

  // ---------------------------------------------------------------------
  // ROUND COUNTER
  // ---------------------------------------------------------------------
  logic [ROUND_W-1:0] round_q;

  always_ff @(posedge clk) begin
    if (!rst_n) round_q <= '0;
    else round_q <= round_q + 1'b1;
  end

  // ---------------------------------------------------------------------
  // APPLIED MASKS
  // ---------------------------------------------------------------------
  phase_mask_t [NUM_RAILS-1:0] mask_q;

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_mask
    if (r == 0 || RAIL1_EN) begin : g_on
      always_ff @(posedge clk) begin
        if (!rst_n) mask_q[r] <= '0;
        else if (tbl.ack[r] && tbl.req[r]) mask_q[r] <= tbl.mask[r];
      end
    end else begin : g_off
      assign mask_q[r] = '0;
    end
  end

  // ---------------------------------------------------------------------
  // SNAPSHOT
  // ---------------------------------------------------------------------
  cur_t        [NUM_PHASES-1:0]               cur_s;  // I_k, G_k after pass 1
  logic        [NUM_PHASES-1:0][  GAIN_W-1:0] gain_s;
  logic        [NUM_PHASES-1:0][WEIGHT_W-1:0] weight_s;  // base weight, w_k after pass 1
  phase_mask_t                                active_s;
  phase_mask_t                                rail_s;
  logic        [ NUM_RAILS-1:0]               hold_s;
  logic signed [      VT_W-1:0]               temp_s;
  vt_t                                        knee_s;
  logic        [           7:0]               slope_s;
  logic        [           3:0]               shift_s;
  logic        [    TRIM_W-2:0]               limit_s;
  logic                                       snapshot;

  assign snapshot = (round_q == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gain_s   <= '0;
      active_s <= '0;
      rail_s   <= '0;
      hold_s   <= '0;
      temp_s   <= '0;
      knee_s   <= '0;
      slope_s  <= '0;
      shift_s  <= '0;
      limit_s  <= '0;
    end else if (snapshot) begin
      for (int k = 0; k < NUM_PHASES; k++) begin
        gain_s[k] <= cfg.phase[k].bal_gain;
        rail_s[k] <= cfg.phase[k].rail;
        active_s[k] <= cfg.bal.enable && cfg.phase[k].enable && mask_q[cfg.phase[k].rail][k] &&
            rail.ss_done[cfg.phase[k].rail];
      end
      hold_s  <= atr.active;
      temp_s  <= meas.temp;
      knee_s  <= cfg.bal.temp_knee;
      slope_s <= cfg.bal.derate_slope;
      shift_s <= cfg.bal.gain_shift;
      limit_s <= cfg.bal.trim_limit[TRIM_W-2:0];
    end
  end

  // ---------------------------------------------------------------------
  // THERMAL DERATE AND INTEGRATOR BOUND
  // ---------------------------------------------------------------------
  logic signed [TEMP_DIFF_W-1:0] temp_diff_q;
  logic        [    DPROD_W-1:0] derate_prod_q;
  logic        [   WEIGHT_W-1:0] derate_q;
  acc_t                          bound_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      temp_diff_q   <= '0;
      derate_prod_q <= '0;
      derate_q      <= '0;
      bound_q       <= '0;
    end else begin
      if (round_q == ROUND_W'(1)) begin
        temp_diff_q <= TEMP_DIFF_W'(temp_s) - $signed({1'b0, knee_s});
        bound_q <= ((ACC_W'(limit_s) + ACC_W'(1)) << (5'(shift_s) + 5'd8)) - ACC_W'(1);
      end
      if (round_q == ROUND_W'(2)) begin
        derate_prod_q <= temp_diff_q[TEMP_DIFF_W-1] ? '0
            : DPROD_W'(((VT_W + 8)'(temp_diff_q[VT_W-1:0]) * (VT_W + 8)'(slope_s)) >> 4);
      end
      if (round_q == ROUND_W'(3)) begin
        derate_q <= (derate_prod_q > DPROD_W'(255)) ? 8'd255 : derate_prod_q[7:0];
      end
    end
  end

  // ---------------------------------------------------------------------
  // PASS 1: GAIN-CORRECTED CURRENTS, WEIGHTS AND RAIL SUMS
  // ---------------------------------------------------------------------
  acc_t        [NUM_PHASES-1:0]             acc_q;
  off_t        [NUM_PHASES-1:0]             off_q;
  dev_t        [NUM_PHASES-1:0]             dev_s;  // pulse deviation

  // Pass 1 and pass 2 never overlap, so they share the phase read ports.
  phase_idx_t                               read_phase;
  cur_t                                     cur_read;
  logic        [  WEIGHT_W-1:0]             weight_read;
  acc_t                                     acc_read;
  dev_t                                     dev_read;
  off_t                                     off_read;

  tag_t                                     tag_a_q;
  logic signed [   GPROD_W-1:0]             gprod_q;
  logic        [  WEIGHT_W-1:0]             wsub_q;
  dev_t                                     dev_a_q;
  logic                                     pass1;
  phase_idx_t                               pass1_phase;
  logic signed [   GPROD_W-1:0]             gshift;
  cur_t                                     gsat;

  cur_sum_t    [ NUM_RAILS-1:0]             isum_q;
  logic        [ NUM_RAILS-1:0][WSUM_W-1:0] wsum_q;
  asum_t       [ NUM_RAILS-1:0]             asum_q;
  zsum_t       [ NUM_RAILS-1:0]             zsum_q;  // offset states plus deviations
  phase_cnt_t  [ NUM_RAILS-1:0]             nact_q;

  assign pass1 = (round_q >= ROUND_W'(PASS1_FIRST)) && (round_q <= ROUND_W'(PASS1_LAST));
  assign pass1_phase = PHASE_IDX_W'(round_q - ROUND_W'(PASS1_FIRST));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_a_q <= '0;
      gprod_q <= '0;
      wsub_q  <= '0;
      dev_a_q <= '0;
    end else begin
      tag_a_q.valid <= pass1;
      tag_a_q.phase <= pass1_phase;
      tag_a_q.rail <= rail_s[pass1_phase];
      tag_a_q.active <= active_s[pass1_phase];
      tag_a_q.hold <= hold_s[rail_s[pass1_phase]];
      gprod_q <= cur_read * $signed({1'b0, gain_s[pass1_phase]});
      wsub_q <= (weight_read > derate_q) ? weight_read - derate_q : '0;
      dev_a_q <= dev_read;
    end
  end

  assign gshift = gprod_q >>> 9;

  always_comb begin
    gsat = gshift[CUR_W-1:0];
    if (gshift > GPROD_W'(2 ** (CUR_W - 1) - 1)) gsat = {1'b0, {(CUR_W - 1) {1'b1}}};
    else if (gshift < -GPROD_W'(2 ** (CUR_W - 1))) gsat = {1'b1, {(CUR_W - 1) {1'b0}}};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur_s    <= '0;
      weight_s <= '0;
      dev_s    <= '0;
      isum_q   <= '0;
      wsum_q   <= '0;
      asum_q   <= '0;
      zsum_q   <= '0;
      nact_q   <= '0;
    end else if (snapshot) begin
      for (int k = 0; k < NUM_PHASES; k++) begin
        cur_s[k]    <= meas.phase_cur[k];
        weight_s[k] <= cfg.phase[k].bal_weight;
        dev_s[k]    <= trim.pulse[k];
      end
      isum_q <= '0;
      wsum_q <= '0;
      asum_q <= '0;
      zsum_q <= '0;
      nact_q <= '0;
    end else if (tag_a_q.valid) begin
      cur_s[tag_a_q.phase]    <= gsat;
      weight_s[tag_a_q.phase] <= wsub_q;
      if (tag_a_q.active) begin
        isum_q[tag_a_q.rail] <= isum_q[tag_a_q.rail] + CUR_SUM_W'(gsat);
        wsum_q[tag_a_q.rail] <= wsum_q[tag_a_q.rail] + WSUM_W'(wsub_q);
        asum_q[tag_a_q.rail] <= asum_q[tag_a_q.rail] + ASUM_W'(acc_read);
        zsum_q[tag_a_q.rail] <= zsum_q[tag_a_q.rail] + ZSUM_W'(off_read) + ZSUM_W'(dev_a_q);
        nact_q[tag_a_q.rail] <= nact_q[tag_a_q.rail] + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------
  // INTEGRATOR AND OFFSET MEANS
  // The means are needed once a round, so each rail forms A * R[N_a] and
  // Z * R[N_a] by shift and add, one bit of R per cycle from the LSB. The
  // shift by 19 of each product keeps the accumulator and the last bit.
  // ---------------------------------------------------------------------
  acc_t  [NUM_RAILS-1:0] mean;
  osum_t [NUM_RAILS-1:0] zmean;
  logic                  mean_step;

  assign mean_step = (round_q >= ROUND_W'(MEAN_FIRST)) && (round_q <= ROUND_W'(MEAN_LAST));

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_mean
    if (r == 0 || RAIL1_EN) begin : g_on
      logic        [PHASE_RECIP_W-1:0] mean_bits_q;  // multiplier bits still to use
      asum_t                           mean_acc_q;
      logic                            mean_low_q;
      logic signed [         ASUM_W:0] mean_add;
      logic signed [         ASUM_W:0] mean_sum;
      zsum_t                           zmean_acc_q;
      logic                            zmean_low_q;
      logic signed [         ZSUM_W:0] zmean_add;
      logic signed [         ZSUM_W:0] zmean_sum;

      assign mean_add  = mean_bits_q[0] ? (ASUM_W + 1)'(asum_q[r]) : '0;
      assign mean_sum  = (ASUM_W + 1)'(mean_acc_q) + mean_add;
      assign mean[r]   = ACC_W'({mean_acc_q, mean_low_q});
      assign zmean_add = mean_bits_q[0] ? (ZSUM_W + 1)'(zsum_q[r]) : '0;
      assign zmean_sum = (ZSUM_W + 1)'(zmean_acc_q) + zmean_add;
      assign zmean[r]  = OSUM_W'({zmean_acc_q, zmean_low_q});

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          mean_bits_q <= '0;
          mean_acc_q  <= '0;
          mean_low_q  <= 1'b0;
          zmean_acc_q <= '0;
          zmean_low_q <= 1'b0;
        end else if (round_q == ROUND_W'(RECIP_AT)) begin
          mean_bits_q <= PHASE_RECIP[nact_q[r][PHASE_IDX_W:0]];
          mean_acc_q  <= '0;
          mean_low_q  <= 1'b0;
          zmean_acc_q <= '0;
          zmean_low_q <= 1'b0;
        end else if (mean_step) begin
          mean_bits_q <= mean_bits_q >> 1;
          mean_acc_q  <= ASUM_W'(mean_sum >>> 1);
          mean_low_q  <= mean_sum[0];
          zmean_acc_q <= ZSUM_W'(zmean_sum >>> 1);
          zmean_low_q <= zmean_sum[0];
        end
      end
    end else begin : g_off
      assign mean[r]  = '0;
      assign zmean[r] = '0;
    end
  end

  // ---------------------------------------------------------------------
  // RECIPROCAL OF THE WEIGHT SUM
  // Restoring division of 2^26 by the weight sum of each rail, one quotient
  // bit per cycle from bit 20 down, so the loop gain does not follow the
  // weights. The sum is raised to 64, which bounds the quotient to 21 bits.
  // ---------------------------------------------------------------------
  localparam int unsigned WREM_W = WSUM_W + 1;

  logic [NUM_RAILS-1:0][WRECIP_W-1:0] wrecip_q;
  logic [NUM_RAILS-1:0][  WSUM_W-1:0] wrem_q;
  logic                               dividing;
  logic [          4:0]               wdiv_bit;

  assign dividing = (round_q >= ROUND_W'(DIVIDE_FIRST)) && (round_q <= ROUND_W'(DIVIDE_LAST));
  assign wdiv_bit = 5'(DIVIDE_LAST) - 5'(round_q);

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_divide
    logic [WSUM_W-1:0] divisor;
    logic [WREM_W-1:0] wrem_shift;
    logic [WREM_W-1:0] wrem_diff;

    // 2^26 >> 21 = 32 is the remainder before the first step, below any divisor
    assign divisor = (wsum_q[r] < WSUM_MIN) ? WSUM_MIN : wsum_q[r];
    assign wrem_shift = (round_q == ROUND_W'(DIVIDE_FIRST)) ?
        WREM_W'(2 ** (WRECIP_SHIFT - WRECIP_W + 1)) : {wrem_q[r], 1'b0};
    assign wrem_diff = wrem_shift - {1'b0, divisor};

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        wrecip_q[r] <= '0;
        wrem_q[r]   <= '0;
      end else if (dividing) begin
        wrecip_q[r][wdiv_bit] <= !wrem_diff[WREM_W-1];
        wrem_q[r] <= wrem_diff[WREM_W-1] ? wrem_shift[WSUM_W-1:0] : wrem_diff[WSUM_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------
  // PASS 2: ERRORS, INTEGRATORS AND TRIMS
  // ---------------------------------------------------------------------
  logic                         pass2;
  phase_idx_t                   pass2_phase;
  logic                         pass2_rail;

  tag_t                         tag_c1_q;
  logic signed [ ERR_W_BAL-1:0] share_i_q;  // G_k times W
  logic signed [ ERR_W_BAL-1:0] share_w_q;  // w_k times S
  dev_t                         dev_c1_q;

  tag_t                         tag_c2_q;
  bal_err_t                     err_q;
  dev_t                         dev_c2_q;

  tag_t                         tag_c3_q;
  logic signed [   UPROD_W-1:0] uprod_q;
  dev_t                         dev_c3_q;

  tag_t                         tag_c4_q;
  unorm_t                       unorm_q;
  logic signed [     SUM_W-1:0] less_mean_q;
  osum_t                        off_less_q;  // offset state plus deviation, less the mean

  tag_t                         tag_c5_q;
  unorm_t                       unorm_c5_q;
  logic signed [     SUM_W-1:0] acc_sum_q;
  off_t                         off_new_q;

  tag_t                         tag_c6_q;
  unorm_t                       unorm_c6_q;
  acc_t                         acc_new_q;
  acc_t                         acc_clamped;
  off_t                         off_c6_q;

  tag_t                         tag_c7_q;
  acc_t                         trim_int_q;
  unorm_t                       trim_prop_q;
  off_t                         trim_off_q;

  tag_t                         tag_c8_q;
  logic signed [     SUM_W-1:0] trim_sum_q;
  logic signed [     SUM_W-1:0] trim_neg;
  trim_t                        trim_clamped;

  trim_t       [NUM_PHASES-1:0] trim_stage_q;
  logic signed [     SUM_W-1:0] limit_wide;

  assign pass2 = (round_q >= ROUND_W'(PASS2_FIRST)) && (round_q <= ROUND_W'(PASS2_LAST));
  assign pass2_phase = PHASE_IDX_W'(round_q - ROUND_W'(PASS2_FIRST));
  assign pass2_rail = rail_s[pass2_phase];

  // Shared read ports
  assign read_phase = pass1 ? pass1_phase : pass2_phase;
  assign cur_read = cur_s[read_phase];
  assign weight_read = weight_s[read_phase];
  assign acc_read = acc_q[tag_c3_q.valid?tag_c3_q.phase : tag_a_q.phase];
  assign dev_read = dev_s[read_phase];
  assign off_read = off_q[tag_c3_q.valid?tag_c3_q.phase : tag_a_q.phase];

  // Shares
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_c1_q  <= '0;
      share_i_q <= '0;
      share_w_q <= '0;
      dev_c1_q  <= '0;
    end else begin
      tag_c1_q.valid <= pass2;
      tag_c1_q.phase <= pass2_phase;
      tag_c1_q.rail <= pass2_rail;
      tag_c1_q.active <= active_s[pass2_phase];
      tag_c1_q.hold <= hold_s[pass2_rail];
      share_i_q <= ERR_W_BAL'(cur_read) * $signed({1'b0, wsum_q[pass2_rail]});
      share_w_q <= $signed({1'b0, weight_read}) * ERR_W_BAL'(isum_q[pass2_rail]);
      dev_c1_q <= dev_read;
    end
  end

  // Error
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_c2_q <= '0;
      err_q    <= '0;
      dev_c2_q <= '0;
    end else begin
      tag_c2_q <= tag_c1_q;
      err_q    <= share_i_q - share_w_q;
      dev_c2_q <= dev_c1_q;
    end
  end

  // Normalize by the weight sum
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_c3_q <= '0;
      uprod_q  <= '0;
      dev_c3_q <= '0;
    end else begin
      tag_c3_q <= tag_c2_q;
      uprod_q  <= err_q * $signed({1'b0, wrecip_q[tag_c2_q.rail]});
      dev_c3_q <= dev_c2_q;
    end
  end

  // Remove the mean
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_c4_q    <= '0;
      unorm_q     <= '0;
      less_mean_q <= '0;
      off_less_q  <= '0;
    end else begin
      tag_c4_q    <= tag_c3_q;
      unorm_q     <= UNORM_W'(uprod_q >>> PHASE_RECIP_SHIFT);
      less_mean_q <= SUM_W'(acc_read) - SUM_W'(mean[tag_c3_q.rail]);
      off_less_q  <= OSUM_W'(off_read) + OSUM_W'(dev_c3_q) - zmean[tag_c3_q.rail];
    end
  end

  // Integrate
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_c5_q   <= '0;
      unorm_c5_q <= '0;
      acc_sum_q  <= '0;
      off_new_q  <= '0;
    end else begin
      tag_c5_q   <= tag_c4_q;
      unorm_c5_q <= unorm_q;
      acc_sum_q  <= less_mean_q + SUM_W'(unorm_q);
      off_new_q  <= OFF_W'(off_less_q - (off_less_q >>> BAL_OFFSET_SHIFT));
    end
  end

  // Bound and write back
  always_comb begin
    acc_clamped = ACC_W'(acc_sum_q);
    if (acc_sum_q > SUM_W'(bound_q)) acc_clamped = bound_q;
    else if (acc_sum_q < -SUM_W'(bound_q)) acc_clamped = -bound_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_c6_q   <= '0;
      unorm_c6_q <= '0;
      acc_new_q  <= '0;
      acc_q      <= '0;
      off_c6_q   <= '0;
      off_q      <= '0;
    end else begin
      tag_c6_q   <= tag_c5_q;
      unorm_c6_q <= unorm_c5_q;
      acc_new_q  <= acc_clamped;
      off_c6_q   <= off_new_q;
      if (tag_c5_q.valid && !tag_c5_q.hold) begin
        acc_q[tag_c5_q.phase] <= tag_c5_q.active ? acc_clamped : '0;
        off_q[tag_c5_q.phase] <= tag_c5_q.active ? off_new_q : '0;
      end
    end
  end

  // Integral and proportional terms
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_c7_q    <= '0;
      trim_int_q  <= '0;
      trim_prop_q <= '0;
      trim_off_q  <= '0;
    end else begin
      tag_c7_q    <= tag_c6_q;
      trim_int_q  <= acc_new_q >>> (5'(shift_s) + 5'd8);
      trim_prop_q <= unorm_c6_q >>> shift_s;
      trim_off_q  <= off_c6_q >>> BAL_OFFSET_SHIFT;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_c8_q   <= '0;
      trim_sum_q <= '0;
    end else begin
      tag_c8_q   <= tag_c7_q;
      trim_sum_q <= SUM_W'(trim_int_q) + SUM_W'(trim_prop_q) + SUM_W'(trim_off_q);
    end
  end

  // Limit, in the staging copy until the whole round is done
  assign trim_neg   = -trim_sum_q;
  assign limit_wide = SUM_W'(limit_s);

  always_comb begin
    trim_clamped = TRIM_W'(trim_neg);
    if (trim_neg > limit_wide) trim_clamped = TRIM_W'(limit_wide);
    else if (trim_neg < -limit_wide) trim_clamped = TRIM_W'(-limit_wide);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trim_stage_q <= '0;
    end else if (tag_c8_q.valid && !tag_c8_q.hold) begin
      trim_stage_q[tag_c8_q.phase] <= tag_c8_q.active ? trim_clamped : '0;
    end
  end

  // ---------------------------------------------------------------------
  // TRIM OUTPUT
  // Every trim of a round changes in the same cycle, so an on-time strobe
  // never sees a mix of two rounds.
  // ---------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) trim.trim <= '0;
    else if (round_q == ROUND_W'(WRITE_AT)) trim.trim <= trim_stage_q;
  end

endmodule
