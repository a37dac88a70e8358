// Digital PWM modulator for sixteen phases on two rails.
module vgv_dpwm
  import vgv_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
          vgv_ontime_if.dpwm   ontime_if,
          vgv_table_if.dpwm    table_if,
          vgv_trim_if.dpwm     trim_if,
          vgv_atr_if.sink      atr_if,
          vgv_pwm_if.dpwm      pwm_if,
          vgv_cfg_if.unit      cfg_if,
          vgv_stat_if.dpwm_out stat_if,
          vgv_rail_if.sink     rail_if,
          vgv_safe_if.sink     safe_if
);

  localparam int unsigned SumW = TIME_W + 2;  // on-time plus signed trim
  localparam int unsigned AverageShift = 5;  // on-time average, 32 loads
  localparam int unsigned AverageW = TIME_W + AverageShift;
  localparam int unsigned DevW = TIME_W + 1;

  typedef logic [AverageW-1:0] average_t;
  typedef logic signed [DevW-1:0] deviation_t;

  // RAIL STATE
  coarse_t     [ NUM_RAILS-1:0]       period_q;
  coarse_t     [ NUM_RAILS-1:0]       count_next;
  logic        [ NUM_RAILS-1:0]       last_q;
  logic        [ NUM_RAILS-1:0]       apply;
  phase_mask_t [ NUM_RAILS-1:0]       mask_q;
  logic        [ NUM_RAILS-1:0]       light_q;
  logic        [ NUM_RAILS-1:0]       skip_q;
  logic        [ NUM_RAILS-1:0]       de_mode;

  // RAIL LIMITS
  time_t       [ NUM_RAILS-1:0]       min_edge_q;  // min_on * 32 + dead_rise
  time_t       [ NUM_RAILS-1:0]       max_on_q;
  time_t       [ NUM_RAILS-1:0]       max_on_next_q;  // for the offered table
  logic        [ NUM_RAILS-1:0][13:0] off_need_q;
  logic        [ NUM_RAILS-1:0][ 8:0] de_base_q;

  // EDGE OPERANDS OF THE NEXT LOAD
  time_t       [ NUM_RAILS-1:0]       load_ontime;
  time_t       [ NUM_RAILS-1:0]       load_max_on;
  logic        [ NUM_RAILS-1:0]       load_crossed;  // max on below min edge

  // PHASE STATE
  time_t       [NUM_PHASES-1:0]       edge_q;
  coarse_t     [NUM_PHASES-1:0]       offset_q;
  coarse_t     [NUM_PHASES-1:0]       offset_next;
  logic        [NUM_PHASES-1:0]       active_next;
  logic        [NUM_PHASES-1:0]       crossing;

  // ON-TIME DEVIATIONS FOR THE BALANCE
  time_t       [ NUM_RAILS-1:0]       loaded_q;  // on-time of the last edge load
  average_t    [ NUM_RAILS-1:0]       average_q;  // 32 times the mean load
  deviation_t  [ NUM_RAILS-1:0]       deviation_q;  // last load less the mean
  logic        [NUM_PHASES-1:0]       fired_q;  // a pulse ended since joining the mask
  logic        [NUM_PHASES-1:0]       high_q;
  time_t       [NUM_PHASES-1:0]       overrun;

  // ---------------------------------------------------------------------
  // PER RAIL
  // ---------------------------------------------------------------------
  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail
    logic  [TIME_W+8-1:0] max_on_product;
    logic  [TIME_W+8-1:0] max_on_next_product;
    time_t                max_on_now;

    assign apply[r]   = last_q[r] && table_if.req[r] && table_if.ready[r];
    assign de_mode[r] = light_q[r] || !rail_if.ss_done[r];

    vgv_dpwm_counter u_counter (
        .clk       (clk),
        .rst_n     (rst_n),
        .apply     (apply[r]),
        .period_new(table_if.period[r]),
        .period_q  (period_q[r]),
        .count_next(count_next[r]),
        .last_q    (last_q[r])
    );

    assign max_on_product = period_q[r] * cfg_if.pwm[r].max_duty;
    assign max_on_next_product = table_if.period[r] * cfg_if.pwm[r].max_duty;
    assign max_on_now = apply[r] ? max_on_next_q[r] : TIME_W'(max_on_product >> 3);

    assign load_ontime[r] = apply[r] ? ontime_if.ontime_next[r] : ontime_if.ontime[r];
    assign load_max_on[r] = apply[r] ? max_on_next_q[r] : max_on_q[r];
    assign load_crossed[r] = (load_max_on[r] < min_edge_q[r]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        mask_q[r]        <= '0;
        light_q[r]       <= 1'b0;
        loaded_q[r]      <= '0;
        average_q[r]     <= '0;
        deviation_q[r]   <= '0;
        skip_q[r]        <= 1'b1;
        min_edge_q[r]    <= '0;
        max_on_q[r]      <= '0;
        max_on_next_q[r] <= '0;
        off_need_q[r]    <= '0;
        de_base_q[r]     <= '0;
      end else begin
        min_edge_q[r] <= TIME_W'({cfg_if.pwm[r].min_on, {FINE_W{1'b0}}})
            + TIME_W'(cfg_if.pwm[r].dead_rise);
        max_on_q[r] <= max_on_now;
        max_on_next_q[r] <= TIME_W'(max_on_next_product >> 3);
        off_need_q[r] <= {1'b0, cfg_if.pwm[r].min_off, {FINE_W{1'b0}}}
            + 14'(cfg_if.pwm[r].dead_fall) + 14'd31;
        de_base_q[r] <= 9'(cfg_if.pwm[r].dead_fall) + 9'd63;

        if (apply[r]) begin
          mask_q[r]  <= table_if.mask[r];
          light_q[r] <= table_if.light[r];
        end
        if (apply[r] || ontime_if.valid[r]) begin
          loaded_q[r] <= load_ontime[r];
          average_q[r] <= average_q[r] - (average_q[r] >> AverageShift) + AverageW'(load_ontime[r]);
        end
        deviation_q[r] <= DevW'(loaded_q[r]) - DevW'(average_q[r] >> AverageShift);

        // skip flag
        if (!rail_if.run[r]) skip_q[r] <= 1'b1;
        else if (apply[r]) skip_q[r] <= ontime_if.ontime_next[r] < min_edge_q[r];
        else if (ontime_if.valid[r]) skip_q[r] <= ontime_if.ontime[r] < min_edge_q[r];
      end
    end

    assign ontime_if.wrap[r] = last_q[r];
    assign ontime_if.apply[r] = apply[r];
    assign ontime_if.skip[r] = skip_q[r];
    assign table_if.ack[r] = apply[r];
    assign stat_if.wrap[r] = last_q[r];
  end

  // ---------------------------------------------------------------------
  // PER PHASE
  // ---------------------------------------------------------------------
  for (genvar k = 0; k < NUM_PHASES; k++) begin : g_phase
    logic                   rail;
    logic                   enabled;
    logic                   reload;
    time_t                  ontime;
    time_t                  max_on;
    logic                   crossed;
    logic signed [SumW-1:0] over_max;
    logic signed [SumW-1:0] under_min;
    time_t                  sum;
    time_t                  edge_new;

    assign rail = cfg_if.phase[k].rail;
    assign enabled = cfg_if.phase[k].enable;

    // crossing of the next cycle
    assign active_next[k] = apply[rail] ? table_if.mask[rail][k] : mask_q[rail][k];
    assign offset_next[k] = (apply[rail] && table_if.mask[rail][k]) ? table_if.offset[k]
        : offset_q[k];
    assign crossing[k] = active_next[k] && enabled && (count_next[rail] == offset_next[k]);

    // edge from on-time and trim
    assign reload = apply[rail];
    assign ontime = load_ontime[rail];
    assign max_on = load_max_on[rail];
    assign crossed = load_crossed[rail];

    // Limit compares are formed from the operands, beside the sum.
    assign sum = ontime + TIME_W'(trim_if.trim[k]);
    assign over_max = $signed(
        {2'b00, ontime}
    ) + SumW'(trim_if.trim[k]) - $signed(
        {2'b00, max_on}
    ) - SumW'(1);
    assign under_min = $signed(
        {2'b00, ontime}
    ) + SumW'(trim_if.trim[k]) - $signed(
        {2'b00, min_edge_q[rail]}
    );

    always_comb begin
      if (under_min[SumW-1] || (!over_max[SumW-1] && crossed)) edge_new = min_edge_q[rail];
      else if (!over_max[SumW-1]) edge_new = max_on;
      else edge_new = sum;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        edge_q[k]   <= '0;
        offset_q[k] <= '0;
      end else begin
        offset_q[k] <= offset_next[k];
        if (reload || ontime_if.valid[rail]) edge_q[k] <= edge_new;
      end
    end

    // On-time deviation of the last pulse, for the balance. The cycle after
    // the last high cycle holds the deviation of the load that set the edge.
    // A phase that has not fired since it joined the mask shows 0.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        fired_q[k]       <= 1'b0;
        high_q[k]        <= 1'b0;
        trim_if.pulse[k] <= '0;
      end else begin
        fired_q[k] <= mask_q[rail][k] && (fired_q[k] || pwm_if.trail[k]);
        high_q[k]  <= (pwm_if.state[k] == PWM_HIGH);
        if (high_q[k]) trim_if.pulse[k] <= deviation_q[rail] + DevW'(overrun[k]);
        else if (!fired_q[k]) trim_if.pulse[k] <= '0;
      end
    end

    assign pwm_if.active[k] = mask_q[rail][k];

    vgv_dpwm_phase u_phase (
        .clk      (clk),
        .rst_n    (rst_n),
        .run      (rail_if.run[rail]),
        .enabled  (enabled),
        .active   (active_next[k]),
        .crossing (crossing[k]),
        .skip     (skip_q[rail]),
        .force_on (atr_if.force_on[rail]),
        .blank    (atr_if.blank[rail]),
        .blank_low(atr_if.blank_low[rail]),
        .de_mode  (de_mode[rail]),
        .fall_hold(rail_if.fall_hold[rail]),
        .edge_time(edge_q[k]),
        .dead_rise(cfg_if.pwm[rail].dead_rise),
        .de_ratio (cfg_if.phm[rail].de_ratio),
        .off_need (off_need_q[rail]),
        .de_base  (de_base_q[rail]),
        .in_mask  (pwm_if.active[k]),
        .safe     (safe_if.safe[k]),
        .cut      (safe_if.cut[k]),
        .state_q  (pwm_if.state[k]),
        .fine_q   (pwm_if.fine[k]),
        .lead_q   (pwm_if.lead[k]),
        .forced_q (pwm_if.forced[k]),
        .trail_q  (pwm_if.trail[k]),
        .mid_on   (pwm_if.mid_on[k]),
        .skipped_q(pwm_if.skipped[k]),
        .fall_low_q(pwm_if.fall_low[k]),
        .overrun_q(overrun[k])
    );
  end

endmodule
