// Applied tables and diode-emulation current scale per rail.
module vgv_afe_scale
  import vgv_pkg::*;
#(
    parameter bit LIGHT_LOAD_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // TABLE APPLY
    input logic        [NUM_RAILS-1:0] table_ack,
    input phase_mask_t [NUM_RAILS-1:0] table_mask,
    input logic        [NUM_RAILS-1:0] table_light,
    input recip_p_t    [NUM_RAILS-1:0] table_recip,

    // ON-TIMES
    input logic [NUM_RAILS-1:0] ontime_valid,
    input time_t [NUM_RAILS-1:0] ontime,
    input dead_t [NUM_RAILS-1:0] dead_rise,
    input logic [NUM_RAILS-1:0][7:0] de_ratio,

    output logic        [NUM_RAILS-1:0] light,
    output scale_t      [NUM_RAILS-1:0] scale,
    output phase_mask_t                 enter,  // phases joining a mask this cycle
    output phase_mask_t                 leave   // phases leaving a mask this cycle
);

  localparam scale_t SCALE_ONE = scale_t'(1024);
  localparam int unsigned CPROD_W = TIME_W + 8;
  localparam int unsigned COND_W = CPROD_W;  // conduction time, fine steps
  localparam int unsigned SCALE_SHIFT = 15;
  localparam int unsigned SPROD_W = COND_W + RECIP_P_W - SCALE_SHIFT;  // product over 2^15

  phase_mask_t [NUM_RAILS-1:0] mask_q;

  // MASK CHANGES
  always_comb begin
    enter = '0;
    leave = '0;
    for (int r = 0; r < NUM_RAILS; r++) begin
      if (table_ack[r]) begin
        enter = enter | (table_mask[r] & ~mask_q[r]);
        leave = leave | (mask_q[r] & ~table_mask[r]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mask_q <= '0;
    end else begin
      for (int r = 0; r < NUM_RAILS; r++) begin
        if (table_ack[r]) mask_q[r] <= table_mask[r];
      end
    end
  end

  // SCALE PER RAIL
  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail
    if (LIGHT_LOAD_EN) begin : g_light
      recip_p_t               recip_q;
      logic                   light_q;
      logic                   v1_q;
      logic                   v2_q;
      logic                   v3_q;
      logic                   v4_q;
      time_t                  t1_q;
      time_t                  t2_q;
      time_t                  excess_q;  // on-time past the rise dead time
      logic     [CPROD_W-1:0] cprod_q;
      logic     [ COND_W-1:0] cond_q;
      logic     [SPROD_W-1:0] sprod_q;
      scale_t                 scale_q;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          recip_q  <= '0;
          light_q  <= 1'b0;
          v1_q     <= 1'b0;
          v2_q     <= 1'b0;
          v3_q     <= 1'b0;
          v4_q     <= 1'b0;
          t1_q     <= '0;
          t2_q     <= '0;
          excess_q <= '0;
          cprod_q  <= '0;
          cond_q   <= '0;
          sprod_q  <= '0;
          scale_q  <= SCALE_ONE;
        end else begin
          if (table_ack[r]) begin
            recip_q <= table_recip[r];
            light_q <= table_light[r];
          end

          v1_q <= ontime_valid[r];
          t1_q <= ontime[r];
          excess_q <= (ontime[r] > TIME_W'(dead_rise[r])) ? ontime[r] - TIME_W'(dead_rise[r]) : '0;

          v2_q <= v1_q;
          t2_q <= t1_q;
          cprod_q <= excess_q * de_ratio[r];

          v3_q <= v2_q;
          cond_q <= COND_W'(t2_q) + COND_W'(cprod_q >> 3);

          v4_q <= v3_q;
          sprod_q <= SPROD_W'(((COND_W + RECIP_P_W)'(cond_q) * (COND_W + RECIP_P_W)'(recip_q))
              >> SCALE_SHIFT);

          if (v4_q) begin
            scale_q <= (sprod_q > SPROD_W'(1024)) ? SCALE_ONE : scale_t'(sprod_q);
          end
        end
      end

      assign light[r] = light_q;
      assign scale[r] = scale_q;
    end else begin : g_no_light
      assign light[r] = 1'b0;
      assign scale[r] = SCALE_ONE;
    end
  end

endmodule
