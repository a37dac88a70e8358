// Update multiplier of one rail, split at bit 17 into two registered partial products.
module vgv_comp_lane
  import vgv_comp_pkg::*;
(
    input  logic     clk,
    input  lane_x_t  x,
    input  state_t   y,
    output lane_hi_t hi_q,
    output lane_lo_t lo_q
);

  logic signed [STATE_W-LANE_SPLIT-1:0] y_hi;
  logic signed [          LANE_SPLIT:0] y_lo;

  assign y_hi = y[STATE_W-1:LANE_SPLIT];
  assign y_lo = {1'b0, y[LANE_SPLIT-1:0]};

  // Partial products carry no reset because every consumer is qualified by its slot.
  always_ff @(posedge clk) begin
    hi_q <= LANE_HI_W'(x) * LANE_HI_W'(y_hi);
    lo_q <= LANE_LO_W'(x) * LANE_LO_W'(y_lo);
  end

endmodule
