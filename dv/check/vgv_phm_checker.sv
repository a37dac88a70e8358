// Phase table handshake, offset range and phase manager checks.
module vgv_phm_checker
  import vgv_pkg::*;
#(
    parameter bit LIGHT_LOAD_EN = 1'b1
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic        [ NUM_RAILS-1:0] req,
    input logic        [ NUM_RAILS-1:0] ready,
    input logic        [ NUM_RAILS-1:0] ack,
    input coarse_t     [ NUM_RAILS-1:0] period,
    input phase_mask_t [ NUM_RAILS-1:0] mask,
    input phase_cnt_t  [ NUM_RAILS-1:0] count,
    input coarse_t     [NUM_PHASES-1:0] offset,
    input logic        [ NUM_RAILS-1:0] light,
    input logic        [ NUM_RAILS-1:0] light_req,
    input logic        [ NUM_RAILS-1:0] preload_req,
    input logic        [ NUM_RAILS-1:0] preload_use_duty,
    input duty_t       [ NUM_RAILS-1:0] preload_duty,
    input pwm_cfg_t    [ NUM_RAILS-1:0] pwm,
    input logic        [ NUM_RAILS-1:0] atr_active,
    input phase_cnt_t  [ NUM_RAILS-1:0] applied_count,
    input logic        [ NUM_RAILS-1:0] applied_light,
    input phase_cfg_t  [NUM_PHASES-1:0] phase_cfg,
    input phm_cfg_t    [ NUM_RAILS-1:0] phm,
    input logic        [ NUM_RAILS-1:0] ss_done,
    input logic        [ NUM_RAILS-1:0] fall_hold
);

  // Members below the highest phase of the mask must all be in it, so the
  // mask is the lowest members and firing stays in ascending order.
  function automatic logic lowest_members(phase_mask_t mask, phase_mask_t members);
    logic above = 1'b0;
    for (int p = NUM_PHASES - 1; p >= 0; p--) begin
      if (above && members[p] && !mask[p]) return 1'b0;
      if (mask[p]) above = 1'b1;
    end
    return (mask & ~members) == '0;
  endfunction

  localparam int unsigned TABLE_SETUP = 6;  // pending period steady in the compensator

  phase_mask_t members[NUM_RAILS];

  // Preload duty of a light-load entry: the minimum pulse at the period of
  // the table, rounded up from floor(2^20 / P)
  function automatic duty_t entry_duty(pwm_cfg_t pwm_cfg, coarse_t table_period);
    longint unsigned recip;
    longint unsigned pulse = 64'(pwm_cfg.min_on) * 32 + 64'(pwm_cfg.dead_rise);
    longint unsigned duty;
    if (table_period == '0) return '0;
    recip = 64'(1 << 20) / 64'(table_period);
    duty  = (pulse * (recip + 1) + 511) >> 9;
    return (duty > 65535) ? 16'hFFFF : duty_t'(duty);
  endfunction

  always_comb begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      for (int p = 0; p < NUM_PHASES; p++) begin
        members[r][p] = phase_cfg[p].enable && (phase_cfg[p].rail == RAIL_IDX_W'(r));
      end
    end
  end

  // OFFERED MEMBERS
  // The builder offers only while its inputs still equal those of the
  // build, so the members of the last cycle with req low are the members of
  // the table on offer. Members may change after that.
  logic        [NUM_RAILS-1:0] req_q;
  phase_mask_t                 offered_members_q[NUM_RAILS];
  phase_mask_t                 written          [NUM_RAILS];  // offsets of an offer seen this cycle
  phase_mask_t                 taken            [NUM_RAILS];  // offsets rewritten by the other rail
  phase_mask_t                 taken_q          [NUM_RAILS];

  // Offsets are shared by the rails. A phase that moves to the other rail
  // while a table holding it is on offer gets its offset from the other
  // rail's offer, so the offset checks leave it out until the rail's next
  // offer.
  always_comb begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      written[r] = (req[r] && !req_q[r]) ? offered_members_q[r] : '0;
    end
    for (int r = 0; r < NUM_RAILS; r++) begin
      taken[r] = (req[r] && !req_q[r]) ? '0 : taken_q[r];
      for (int other = 0; other < NUM_RAILS; other++) begin
        if (other != r) taken[r] |= written[other];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_q <= '0;
      for (int r = 0; r < NUM_RAILS; r++) begin
        offered_members_q[r] <= '0;
        taken_q[r]           <= '0;
      end
    end else begin
      req_q <= req;
      for (int r = 0; r < NUM_RAILS; r++) begin
        if (!req[r]) offered_members_q[r] <= members[r];
        taken_q[r] <= taken[r];
      end
    end
  end

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail
    // LIGHT-LOAD COUNT
    // The requested count of a light table lies within N_low to N_full. The
    // count reaches the builder some cycles after the settings, so the bounds
    // are the lowest N_low and highest N_full seen since the previous offer.
    phase_cnt_t n_full;
    phase_cnt_t n_low;
    phase_cnt_t n_low_min_q;
    phase_cnt_t n_full_max_q;
    phase_cnt_t n_low_min;
    phase_cnt_t n_full_max;

    always_comb begin
      n_full = PHASE_CNT_W'($countones(members[r]));
      if (phm[r].n_max < n_full) n_full = phm[r].n_max;
      n_low = (phm[r].n_min == '0) ? PHASE_CNT_W'(1) : phm[r].n_min;
      if (n_low > n_full) n_low = n_full;
      n_low_min  = (n_low < n_low_min_q) ? n_low : n_low_min_q;
      n_full_max = (n_full > n_full_max_q) ? n_full : n_full_max_q;
    end

    always_ff @(posedge clk) begin
      if (!rst_n || (req[r] && !req_q[r])) begin
        n_low_min_q  <= n_low;
        n_full_max_q <= n_full;
      end else begin
        n_low_min_q  <= n_low_min;
        n_full_max_q <= n_full_max;
      end
    end

    a_light_count :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && req[r] && !req_q[r] && light[r] |-> count[r] >= n_low_min && count[r] <= n_full_max)
    else
      $error(
          "rail %0d: light table of %0d phases outside N_low %0d to N_full %0d",
          r,
          count[r],
          n_low_min,
          n_full_max
      );

    coarse_t        running_period_q;
    logic    [15:0] wait_q;  // cycles since req and ready were both high

    // The wait is counted from the first cycle with both high and only ends
    // at the ack, so a ready that falls back does not restart it.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        running_period_q <= PWM_CFG_RESET.period;
        wait_q           <= '0;
      end else begin
        if (ack[r] && req[r]) running_period_q <= period[r];
        if (!req[r] || ack[r]) wait_q <= '0;
        else if (wait_q != '0 || ready[r]) wait_q <= (wait_q == '1) ? wait_q : wait_q + 1'b1;
      end
    end

    a_table_applied :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) |-> wait_q <= 16'(running_period_q) + 16'(TABLE_SETUP))
    else $error("rail %0d: table with req and ready not applied after %0d cycles", r, wait_q);

    a_req_held :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && $past(
        req[r] && !ack[r]
    ) |-> req[r])
    else $error("rail %0d: table request dropped before ack", r);

    a_table_stable :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && $past(
        req[r] && !ack[r]
    ) |-> $stable(
        period[r]
    ) && $stable(
        mask[r]
    ) && $stable(
        count[r]
    ))
    else $error("rail %0d: offered table changed before ack", r);

    a_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        req[r] |-> count[r] == PHASE_CNT_W'($countones(
        mask[r]
    )))
    else $error("rail %0d: count %0d does not match the mask", r, count[r]);

    a_lowest_members :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && req[r] |-> lowest_members(
        mask[r], offered_members_q[r]
    ))
    else
      $error(
          "rail %0d: mask %04h is not the lowest members of %04h", r, mask[r], offered_members_q[r]
      );

    a_preload_after_change :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && preload_req[r] |-> $past(
        ack[r] && req[r]
    ))
    else $error("rail %0d: preload without a table apply", r);

    a_preload_on_change :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && $past(
        ack[r] && req[r] && ss_done[r] && count[r] != '0 && applied_count[r] != '0 &&
        (count[r] != applied_count[r] || light[r] != applied_light[r])
    ) |-> preload_req[r])
    else $error("rail %0d: count or mode changed without a preload", r);

    // The request cycle is the cycle after the ack, so light_req here is the
    // requested flag after the ack.
    a_preload_kind :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && preload_req[r] |-> preload_use_duty[r] == ($past(
        light[r] && !applied_light[r] && !atr_active[r]
    ) && light_req[r]))
    else
      $error(
          "rail %0d: preload kind %0b against the light-load entry rule", r, preload_use_duty[r]
      );

    a_preload_duty :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && preload_req[r] |-> preload_duty[r] == (preload_use_duty[r] ? $past(
        entry_duty(pwm[r], period[r])
    ) : '0))
    else $error("rail %0d: preload duty %0d", r, preload_duty[r]);

    // No light request stands in the cycle after one with a paused falling ramp, and none is
    // made while the flag stays high.
    a_fall_hold_light :
    assert property (@(posedge clk) disable iff (!rst_n) fall_hold[r] |=> !light_req[r])
    else $error("rail %0d: light request while a falling ramp is paused", r);

    a_light_built :
    assert property (@(posedge clk) disable iff (!rst_n) req[r] && light[r] |-> LIGHT_LOAD_EN)
    else $error("rail %0d: light-load table without light load", r);

    for (genvar p = 0; p < NUM_PHASES; p++) begin : g_phase
      a_offset_range :
      assert property (@(posedge clk) disable iff (!rst_n) $past(
          rst_n
      ) && req[r] && mask[r][p] && !taken[r][p] |-> offset[p] < period[r])
      else
        $error("rail %0d phase %0d: offset %0d not below period %0d", r, p, offset[p], period[r]);

      a_offset_stable :
      assert property (@(posedge clk) disable iff (!rst_n) $past(
          rst_n
      ) && $past(
          req[r] && !ack[r] && mask[r][p]
      ) && !taken[r][p] |-> $stable(
          offset[p]
      ))
      else $error("rail %0d phase %0d: offset changed before ack", r, p);
    end
  end

endmodule

bind vgv_phm vgv_phm_checker #(
    .LIGHT_LOAD_EN(LIGHT_LOAD_EN)
) u_phm_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .req             (tbl.req),
    .ready           (tbl.ready),
    .ack             (tbl.ack),
    .period          (tbl.period),
    .mask            (tbl.mask),
    .count           (tbl.count),
    .offset          (tbl.offset),
    .light           (tbl.light),
    .light_req       (light_req),
    .preload_req     (preload.req),
    .preload_use_duty(preload.use_duty),
    .preload_duty    (preload.duty),
    .pwm             (cfg.pwm),
    .atr_active      (atr.active),
    .applied_count   ({stat.phm[1].count, stat.phm[0].count}),
    .applied_light   ({stat.phm[1].light, stat.phm[0].light}),
    .phase_cfg       (cfg.phase),
    .phm             (cfg.phm),
    .ss_done         (rail.ss_done),
    .fall_hold       (rail.fall_hold)
);
