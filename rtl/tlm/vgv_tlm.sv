// Averaged output voltage, current and power, peaks, valleys and energy per rail.
module vgv_tlm
  import vgv_pkg::*;
  import vgv_tlm_pkg::*;
#(
    parameter bit RAIL1_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    vgv_sample_if.sink  sample,
    vgv_meas_if.sink    meas,
    vgv_rail_if.sink    rail,
    vgv_cfg_if.unit     cfg,
    vgv_stat_if.tlm_out stat
);

  localparam int unsigned RAILS = RAIL1_EN ? NUM_RAILS : 1;
  localparam int unsigned VOUT_MAX = (1 << DAC_W) - 1;

  typedef logic signed [DAC_W+2:0] vout_wide_t;

  logic     [   SLOT_W-1:0] slot_q;
  logic                     mul_valid_q;
  logic                     mul_rail_q;
  dac_t                     mul_vout_q;
  cur_sum_t                 mul_iout_q;
  // The rail 1 bit goes unread when RAIL1_EN is 0.
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [NUM_RAILS-1:0] product_valid_q;
  /* verilator lint_on UNUSEDSIGNAL */
  product_t                 product_q;

  dac_t     [NUM_RAILS-1:0] vout_hold;
  cur_sum_t [NUM_RAILS-1:0] iout_hold;

  // MULTIPLIER SLOTS
  always_ff @(posedge clk) begin
    if (!rst_n) slot_q <= '0;
    else slot_q <= slot_q + 1'b1;
  end

  // SHARED MULTIPLIER
  // Operands are registered from the slot's rail, then multiplied in the next cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mul_valid_q     <= 1'b0;
      mul_rail_q      <= 1'b0;
      mul_vout_q      <= '0;
      mul_iout_q      <= '0;
      product_valid_q <= '0;
      product_q       <= '0;
    end else begin
      mul_valid_q <= (slot_q == '0) || (RAIL1_EN && slot_q == SLOT_W'(4));
      mul_rail_q <= RAIL1_EN && slot_q[SLOT_W-1];
      mul_vout_q <= vout_hold[slot_q[SLOT_W-1]];
      mul_iout_q <= iout_hold[slot_q[SLOT_W-1]];

      product_valid_q <= '0;
      product_valid_q[mul_rail_q] <= mul_valid_q;
      product_q <= product_t'($signed({1'b0, mul_vout_q})) * product_t'(mul_iout_q);
    end
  end

  // PER-RAIL READINGS
  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail
    if (r < RAILS) begin : g_on
      vout_wide_t        vout_raw;
      logic              vout_valid_q;
      dac_t              vout_q;
      logic              iout_valid_q;
      cur_sum_t          iout_q;
      logic       [15:0] vout_average;
      logic       [15:0] vout_peak;
      logic       [15:0] vout_valley;

      // Vout from the DAC code and the error of the same cycle
      assign vout_raw = vout_wide_t'({1'b0, rail.dac[r]}) - (vout_wide_t'(sample.err[r]) <<< 1);

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          vout_valid_q <= 1'b0;
          vout_q       <= '0;
          iout_valid_q <= 1'b0;
          iout_q       <= '0;
        end else begin
          vout_valid_q <= sample.valid[r];
          if (sample.valid[r]) begin
            if (vout_raw[DAC_W+2]) vout_q <= '0;
            else if (|vout_raw[DAC_W+1:DAC_W]) vout_q <= dac_t'(VOUT_MAX);
            else vout_q <= vout_raw[DAC_W-1:0];
          end
          iout_valid_q <= meas.rail_valid[r];
          if (meas.rail_valid[r]) iout_q <= meas.rail_cur[r];
        end
      end

      assign vout_hold[r] = vout_q;
      assign iout_hold[r] = iout_q;

      vgv_tlm_avg #(
          .IN_W  (DAC_W),
          .OUT_W (16),
          .DROP  (0),
          .SIGNED(1'b0)
      ) u_vout (
          .clk      (clk),
          .rst_n    (rst_n),
          .valid    (vout_valid_q),
          .value    (vout_q),
          .shift    (cfg.tlm.vout_shift),
          .clear    (cfg.tlm_clear),
          .average_q(vout_average),
          .peak_q   (vout_peak),
          .valley_q (vout_valley)
      );

      vgv_tlm_avg #(
          .IN_W  (CUR_SUM_W),
          .OUT_W (16),
          .DROP  (0),
          .SIGNED(1'b1)
      ) u_iout (
          .clk      (clk),
          .rst_n    (rst_n),
          .valid    (iout_valid_q),
          .value    (iout_q),
          .shift    (cfg.tlm.iout_shift),
          .clear    (cfg.tlm_clear),
          .average_q(stat.tlm[r].iout),
          .peak_q   (stat.tlm[r].iout_peak),
          .valley_q (stat.tlm[r].iout_valley)
      );

      vgv_tlm_avg #(
          .IN_W  (PRODUCT_W),
          .OUT_W (POUT_W),
          .DROP  (POUT_DROP),
          .SIGNED(1'b1)
      ) u_pout (
          .clk      (clk),
          .rst_n    (rst_n),
          .valid    (product_valid_q[r]),
          .value    (product_q),
          .shift    (cfg.tlm.pout_shift),
          .clear    (cfg.tlm_clear),
          .average_q(stat.tlm[r].pout),
          .peak_q   (stat.tlm[r].pout_peak),
          .valley_q (stat.tlm[r].pout_valley)
      );

      vgv_tlm_energy u_energy (
          .clk     (clk),
          .rst_n   (rst_n),
          .valid   (product_valid_q[r]),
          .product (product_q),
          .clear   (cfg.tlm_clear),
          .energy_q(stat.tlm[r].energy)
      );

      assign stat.tlm[r].vout        = vout_average;
      assign stat.tlm[r].vout_peak   = vout_peak;
      assign stat.tlm[r].vout_valley = vout_valley;
    end else begin : g_off
      assign vout_hold[r] = '0;
      assign iout_hold[r] = '0;
      assign stat.tlm[r]  = '0;
    end
  end

endmodule
