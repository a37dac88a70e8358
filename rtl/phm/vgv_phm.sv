// Phase manager: phase count, light load and phase tables per rail.
module vgv_phm
  import vgv_pkg::*;
#(
    parameter bit RAIL1_EN = 1'b1,
    parameter bit LIGHT_LOAD_EN = 1'b1
) (
    input logic               clk,
    input logic               rst_n,
          vgv_cfg_if.unit     cfg,
          vgv_table_if.phm    tbl,
          vgv_preload_if.phm  preload,
          vgv_meas_if.sink    meas,
          vgv_atr_if.sink     atr,
          vgv_stat_if.phm_out stat,
          vgv_rail_if.sink    rail,
          vgv_ontime_if.mon   ontime
);

  phase_mask_t                  offer_members[NUM_RAILS];
  coarse_t     [NUM_PHASES-1:0] offer_offset [NUM_RAILS];
  logic        [ NUM_RAILS-1:0] offer;
  logic        [ NUM_RAILS-1:0] light_req;

  // TABLE BUILDERS
  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail
    if (r == 0 || RAIL1_EN) begin : g_on
      phase_mask_t members;
      phase_cnt_t  count_req;

      always_comb begin
        for (int p = 0; p < NUM_PHASES; p++) begin
          members[p] = cfg.phase[p].enable && (cfg.phase[p].rail == RAIL_IDX_W'(r));
        end
      end

      vgv_phm_rail #(
          .LIGHT_LOAD_EN(LIGHT_LOAD_EN)
      ) u_rail (
          .clk             (clk),
          .rst_n           (rst_n),
          .cfg             (cfg.phm[r]),
          .members         (members),
          .run             (rail.run[r]),
          .ss_done         (rail.ss_done[r]),
          .atr_active      (atr.active[r]),
          .full_phases     (atr.full_phases[r]),
          .fall_hold       (rail.fall_hold[r]),
          .wrap            (ontime.wrap[r]),
          .rail_cur        (meas.rail_cur[r]),
          .table_req       (tbl.req[r]),
          .table_ack       (tbl.ack[r] && tbl.req[r]),
          .table_count     (tbl.count[r]),
          .table_light     (tbl.light[r]),
          .table_recip     (tbl.recip[r]),
          .min_on          (cfg.pwm[r].min_on),
          .dead_rise       (cfg.pwm[r].dead_rise),
          .count_req       (count_req),
          .light_req       (light_req[r]),
          .preload_req     (preload.req[r]),
          .preload_use_duty(preload.use_duty[r]),
          .preload_duty    (preload.duty[r]),
          .stat            (stat.phm[r])
      );

      vgv_phm_table u_table (
          .clk           (clk),
          .rst_n         (rst_n),
          .period        (cfg.pwm[r].period),
          .count_req     (count_req),
          .light         (light_req[r]),
          .members       (members),
          .ack           (tbl.ack[r]),
          .req           (tbl.req[r]),
          .offer         (offer[r]),
          .table_period  (tbl.period[r]),
          .table_mask    (tbl.mask[r]),
          .table_count   (tbl.count[r]),
          .table_light   (tbl.light[r]),
          .table_recip   (tbl.recip[r]),
          .shadow_members(offer_members[r]),
          .shadow_offset (offer_offset[r])
      );
    end else begin : g_off
      assign tbl.req[r]          = 1'b0;
      assign tbl.period[r]       = '0;
      assign tbl.mask[r]         = '0;
      assign tbl.count[r]        = '0;
      assign tbl.light[r]        = 1'b0;
      assign tbl.recip[r]        = '0;
      assign offer[r]            = 1'b0;
      assign light_req[r]        = 1'b0;
      assign offer_members[r]    = '0;
      assign offer_offset[r]     = '0;
      assign preload.req[r]      = 1'b0;
      assign preload.use_duty[r] = 1'b0;
      assign preload.duty[r]     = '0;
      assign stat.phm[r]         = '0;
    end
  end

  // SHARED OFFSETS
  // A rail writes only the phases assigned to it when its table was built.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tbl.offset <= '0;
    end else begin
      for (int r = 0; r < NUM_RAILS; r++) begin
        for (int p = 0; p < NUM_PHASES; p++) begin
          if (offer[r] && offer_members[r][p]) tbl.offset[p] <= offer_offset[r][p];
        end
      end
    end
  end

endmodule
