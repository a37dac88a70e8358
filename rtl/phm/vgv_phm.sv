// Phase manager: phase tables per rail.
module vgv_phm
  import vgv_pkg::*;
#(
    parameter bit RAIL1_EN = 1'b1,
    // Light load is not built yet, so the parameter selects nothing.
    /* verilator lint_off UNUSEDPARAM */
    parameter bit LIGHT_LOAD_EN = 1'b1
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic               clk,
    input logic               rst_n,
          vgv_cfg_if.unit     cfg,
          vgv_table_if.phm    tbl,
          vgv_preload_if.phm  preload,
          vgv_meas_if.sink    meas,
          vgv_atr_if.sink     atr,
          vgv_stat_if.phm_out stat,
          vgv_rail_if.sink    rail
);

  phase_mask_t                  offer_members[NUM_RAILS];
  coarse_t     [NUM_PHASES-1:0] offer_offset [NUM_RAILS];
  logic        [ NUM_RAILS-1:0] offer;
  phase_cnt_t                   applied_count[NUM_RAILS];

  // TABLE BUILDERS
  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail
    if (r == 0 || RAIL1_EN) begin : g_on
      phase_mask_t members;

      always_comb begin
        for (int p = 0; p < NUM_PHASES; p++) begin
          members[p] = cfg.phase[p].enable && (cfg.phase[p].rail == RAIL_IDX_W'(r));
        end
      end

      vgv_phm_table u_table (
          .clk           (clk),
          .rst_n         (rst_n),
          .period        (cfg.pwm[r].period),
          .n_max         (cfg.phm[r].n_max),
          .members       (members),
          .ack           (tbl.ack[r]),
          .req           (tbl.req[r]),
          .offer         (offer[r]),
          .table_period  (tbl.period[r]),
          .table_mask    (tbl.mask[r]),
          .table_count   (tbl.count[r]),
          .shadow_members(offer_members[r]),
          .shadow_offset (offer_offset[r])
      );

      always_ff @(posedge clk) begin
        if (!rst_n) applied_count[r] <= '0;
        else if (tbl.ack[r] && tbl.req[r]) applied_count[r] <= tbl.count[r];
      end
    end else begin : g_off
      assign tbl.req[r]       = 1'b0;
      assign tbl.period[r]    = '0;
      assign tbl.mask[r]      = '0;
      assign tbl.count[r]     = '0;
      assign offer[r]         = 1'b0;
      assign offer_members[r] = '0;
      assign offer_offset[r]  = '0;
      assign applied_count[r] = '0;
    end

    // Light load is not built, so every table is in normal mode.
    assign tbl.light[r]            = 1'b0;

    // STATUS
    assign stat.phm[r].count       = applied_count[r];
    assign stat.phm[r].light       = 1'b0;
    assign stat.phm[r].add_events  = '0;
    assign stat.phm[r].drop_events = '0;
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

  // PRELOAD
  assign preload.req      = '0;
  assign preload.use_duty = '0;
  assign preload.duty     = '0;

endmodule
