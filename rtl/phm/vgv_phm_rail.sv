// Phase count and light-load decisions of one rail.
module vgv_phm_rail
  import vgv_pkg::*;
#(
    parameter bit LIGHT_LOAD_EN = 1'b1
) (
    input logic        clk,
    input logic        rst_n,
    input phm_cfg_t    cfg,
    input phase_mask_t members,
    input logic        run,
    input logic        ss_done,
    input logic        atr_active,
    input logic        full_phases,
    input logic        fall_hold,
    input logic        wrap,
    input cur_sum_t    rail_cur,

    // TABLE HANDSHAKE
    input logic             table_req,
    input logic             table_ack,
    input phase_cnt_t       table_count,
    input logic             table_light,
    input recip_p_t         table_recip,
    input logic       [7:0] min_on,
    input dead_t            dead_rise,

    // REQUEST TO THE BUILDER
    output phase_cnt_t count_req,
    output logic       light_req,

    // APPLIED TABLE
    output logic      preload_req,
    output logic      preload_use_duty,
    output duty_t     preload_duty,
    output phm_stat_t stat
);

  localparam int unsigned FILT_W = CUR_SUM_W + PHM_FILTER_SHIFT;
  localparam int unsigned LEVEL_W = 12;
  localparam int unsigned THR_W = LEVEL_W + PHASE_CNT_W;
  localparam int unsigned CMP_W = THR_W + 1;
  localparam int unsigned PULSE_W = 14;  // min_on * 32 + dead_rise
  localparam int unsigned PRODUCT_W = PULSE_W + RECIP_P_W + 1;
  localparam int unsigned ENTRY_SHIFT = 9;  // duty = fine steps * recip / 2^9

  typedef enum logic [1:0] {
    KIND_NONE,
    KIND_DROP,
    KIND_LIGHT
  } kind_e;

  // ---------------------------------------------------------------------
  // LIMITS
  // ---------------------------------------------------------------------
  phase_cnt_t member_count_q;
  phase_cnt_t n_full;
  phase_cnt_t n_min_one;
  phase_cnt_t n_low;
  phase_cnt_t n_floor;  // lowest count in the present mode

  assign n_full = (cfg.n_max < member_count_q) ? cfg.n_max : member_count_q;
  assign n_min_one = (cfg.n_min == '0) ? PHASE_CNT_W'(1) : cfg.n_min;
  assign n_low = (n_min_one < n_full) ? n_min_one : n_full;
  assign n_floor = cfg.auto_en ? n_low : n_full;

  always_ff @(posedge clk) begin
    if (!rst_n) member_count_q <= '0;
    else member_count_q <= PHASE_CNT_W'($countones(members));
  end

  // ---------------------------------------------------------------------
  // LIGHT-LOAD ENTRY DUTY
  // Duty of the minimum pulse at the period of the offered table, rounded up
  // so that the first on-time after the preload still fires. The table is
  // held from its request to its ack, so the three stages settle in time.
  // ---------------------------------------------------------------------
  logic  [  PULSE_W-1:0] min_pulse_q;
  logic  [  RECIP_P_W:0] recip_up_q;
  logic  [PRODUCT_W-1:0] product_q;
  logic  [PRODUCT_W-1:0] rounded;
  duty_t                 entry_duty_q;

  assign rounded = (product_q + PRODUCT_W'((1 << ENTRY_SHIFT) - 1)) >> ENTRY_SHIFT;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      min_pulse_q  <= '0;
      recip_up_q   <= '0;
      product_q    <= '0;
      entry_duty_q <= '0;
    end else begin
      min_pulse_q  <= (PULSE_W'(min_on) << FINE_W) + PULSE_W'(dead_rise);
      recip_up_q   <= (RECIP_P_W + 1)'(table_recip) + 1'b1;
      product_q    <= PRODUCT_W'(min_pulse_q) * PRODUCT_W'(recip_up_q);
      entry_duty_q <= (rounded > PRODUCT_W'({DUTY_W{1'b1}})) ? '1 : DUTY_W'(rounded);
    end
  end

  // ---------------------------------------------------------------------
  // APPLIED TABLE
  // ---------------------------------------------------------------------
  phase_cnt_t       count_q;
  logic             light_q;
  logic       [7:0] add_events_q;
  logic       [7:0] drop_events_q;
  logic             light_stays;  // requested flag still set after this cycle

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q          <= '0;
      light_q          <= 1'b0;
      add_events_q     <= '0;
      drop_events_q    <= '0;
      preload_req      <= 1'b0;
      preload_use_duty <= 1'b0;
      preload_duty     <= '0;
    end else begin
      preload_req <= 1'b0;
      preload_use_duty <= 1'b0;
      preload_duty <= '0;
      // A table that starts from no phase, or leaves none, is a start or a
      // stop of the rail, not a change of its phase count.
      if (table_ack) begin
        count_q <= table_count;
        light_q <= table_light;
        if (count_q != '0 && table_count != '0) begin
          preload_req <= ss_done && ((table_count != count_q) || (table_light != light_q));
          // An entry whose light request has gone keeps KEEP, because the
          // full-count table follows and the handback of an event must stand.
          if (table_light && !light_q && light_stays) begin
            preload_use_duty <= 1'b1;
            preload_duty     <= entry_duty_q;
          end
          if (table_count > count_q && add_events_q != '1) add_events_q <= add_events_q + 1'b1;
          if (table_count < count_q && drop_events_q != '1) begin
            drop_events_q <= drop_events_q + 1'b1;
          end
        end
      end
    end
  end

  assign stat.count       = count_q;
  assign stat.light       = light_q;
  assign stat.add_events  = add_events_q;
  assign stat.drop_events = drop_events_q;

  // ---------------------------------------------------------------------
  // CURRENT FILTER
  // The decay term is registered between wraps, so the update at a wrap is
  // a single add.
  // ---------------------------------------------------------------------
  logic signed [ FILT_W-1:0] filt_q;
  logic signed [ FILT_W-1:0] keep_q;
  logic signed [CUR_SUM_W:0] filtered;

  assign filtered = (CUR_SUM_W + 1)'(filt_q >>> PHM_FILTER_SHIFT);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      filt_q <= '0;
      keep_q <= '0;
    end else begin
      keep_q <= filt_q - (filt_q >>> PHM_FILTER_SHIFT);
      if (wrap) filt_q <= keep_q + FILT_W'(rail_cur);
    end
  end

  // ---------------------------------------------------------------------
  // COUNT CURRENT AND THRESHOLDS
  // Adds and drops see the larger of the filtered and the present rail
  // current, so a rising load is followed without the filter lag.
  // ---------------------------------------------------------------------
  logic signed [   CUR_SUM_W:0] present;
  logic signed [   CUR_SUM_W:0] count_cur_q;
  logic        [     THR_W-1:0] add_thr_q                             [NUM_PHASES];
  logic        [     THR_W-1:0] drop_thr_q;
  logic        [NUM_PHASES-1:1] above_q;
  logic        [NUM_PHASES-1:1] above_used;
  logic                         drop_below_q;
  logic                         drop_cond_q;
  logic                         entry_cond_q;
  logic                         exit_cond_q;
  phase_cnt_t                   need_q;  // count the current asks for
  phase_cnt_t                   count_less;

  assign present    = (CUR_SUM_W + 1)'(rail_cur);
  assign count_less = count_q - 1'b1;

  // Threshold k is k times the add level, one add per stage from the one
  // below, so it follows a new level within NUM_PHASES cycles.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < NUM_PHASES; k++) add_thr_q[k] <= '0;
      drop_thr_q <= '0;
    end else begin
      add_thr_q[0] <= '0;
      for (int k = 1; k < NUM_PHASES; k++) add_thr_q[k] <= add_thr_q[k-1] + THR_W'(cfg.add_level);
      drop_thr_q <= count_less * cfg.drop_level;
    end
  end

  always_comb begin
    for (int k = 1; k < NUM_PHASES; k++) above_used[k] = above_q[k] && (PHASE_CNT_W'(k) < n_full);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_cur_q  <= '0;
      above_q      <= '0;
      drop_below_q <= 1'b0;
      drop_cond_q  <= 1'b0;
      entry_cond_q <= 1'b0;
      exit_cond_q  <= 1'b0;
      need_q       <= '0;
    end else begin
      count_cur_q <= (filtered > present) ? filtered : present;

      for (int k = 1; k < NUM_PHASES; k++) begin
        above_q[k] <= $signed(CMP_W'(count_cur_q)) > $signed({1'b0, add_thr_q[k]});
      end
      drop_below_q <= $signed(CMP_W'(count_cur_q)) < $signed({1'b0, drop_thr_q});
      drop_cond_q <= drop_below_q;  // same sample age as need_q
      entry_cond_q <= $signed(CMP_W'(filtered)) < $signed(CMP_W'({1'b0, cfg.light_entry}));
      exit_cond_q <= $signed(CMP_W'(filtered)) > $signed(CMP_W'({1'b0, cfg.light_exit}));

      need_q <= PHASE_CNT_W'($countones(above_used)) + 1'b1;
    end
  end

  // ---------------------------------------------------------------------
  // DWELL AND DECISIONS
  // An add needs no dwell and may be taken at the wrap that applies a
  // table, against the count of that table. Drops and light entry wait for
  // the dwell, counted from the wrap after the last apply.
  // ---------------------------------------------------------------------
  kind_e            kind_q;
  logic       [7:0] dwell_q;
  kind_e            kind_now;
  logic       [8:0] dwell_inc;
  logic       [7:0] dwell_next;
  logic       [7:0] dwell_need;
  phase_cnt_t       count_now;  // count of the table applied at or before this cycle
  logic             light_now;
  logic             stable;
  logic             auto_run;
  logic             light_allowed;
  logic             add_fire;
  logic             fire;

  assign count_now = table_ack ? table_count : count_q;
  assign light_now = table_ack ? table_light : light_q;
  assign auto_run = cfg.auto_en && run && ss_done && !full_phases;
  assign stable = (count_req == count_now) && (light_req == light_now) && !(table_req && !table_ack);
  // A falling ramp paused in regulate leaves light load as an event does, because diode
  // emulation cannot take an unloaded output down.
  assign light_allowed = LIGHT_LOAD_EN && cfg.light_en && ss_done && !atr_active && !full_phases &&
      !fall_hold;
  assign dwell_need = (cfg.dwell == '0) ? 8'd1 : cfg.dwell;
  assign light_stays = light_req && light_allowed && !(wrap && exit_cond_q);

  assign add_fire = wrap && stable && auto_run && !light_req && (need_q > count_now) &&
      (count_now < n_full);

  always_comb begin
    kind_now = KIND_NONE;
    if (!light_req) begin
      if (auto_run && drop_cond_q && count_q > n_low) kind_now = KIND_DROP;
      else if (light_allowed && entry_cond_q && count_q == n_floor) kind_now = KIND_LIGHT;
    end
  end

  assign dwell_inc = {1'b0, dwell_q} + 9'd1;
  assign dwell_next = (kind_now != kind_q) ? 8'd1 : (dwell_inc[8] ? 8'hFF : dwell_inc[7:0]);
  assign fire = wrap && !table_ack && !add_fire && stable && (kind_now != KIND_NONE) &&
      (dwell_next >= dwell_need) && !(kind_now == KIND_DROP && atr_active);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kind_q  <= KIND_NONE;
      dwell_q <= '0;
    end else if (table_ack || full_phases || !stable || add_fire) begin
      kind_q  <= KIND_NONE;
      dwell_q <= '0;
    end else if (wrap) begin
      if (kind_now == KIND_NONE || fire) begin
        kind_q  <= KIND_NONE;
        dwell_q <= '0;
      end else begin
        kind_q  <= kind_now;
        dwell_q <= dwell_next;
      end
    end
  end

  // ---------------------------------------------------------------------
  // REQUESTED COUNT AND MODE
  // ---------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_req <= '0;
    end else if (!auto_run) begin
      count_req <= n_full;
    end else if (light_req && wrap && exit_cond_q) begin
      count_req <= n_full;  // light-load exit on current
    end else if (add_fire) begin
      count_req <= need_q;
    end else if (fire && kind_now == KIND_DROP) begin
      count_req <= count_q - 1'b1;
    end else if (count_req > n_full) begin
      count_req <= n_full;
    end else if (count_req < n_low) begin
      count_req <= n_low;
    end
  end

  if (LIGHT_LOAD_EN) begin : g_light
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        light_req <= 1'b0;
      end else if (light_req) begin
        if (!light_allowed || (wrap && exit_cond_q)) light_req <= 1'b0;
      end else if (fire && kind_now == KIND_LIGHT) begin
        light_req <= 1'b1;
      end
    end
  end else begin : g_no_light
    assign light_req = 1'b0;
  end

endmodule
