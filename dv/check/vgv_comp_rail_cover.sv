// Cover points of the integrator bounds of one compensator rail.
module vgv_comp_rail_cover (
    input logic clk,
    input logic rst_n,
    input logic update,
    input logic over_high,
    input logic under_low
);

  c_integ_bound_high :
  cover property (@(posedge clk) disable iff (!rst_n) update && over_high);
  c_integ_bound_low :
  cover property (@(posedge clk) disable iff (!rst_n) update && !over_high && under_low);

endmodule

bind vgv_comp_rail vgv_comp_rail_cover u_rail_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .update   (run && slot_q[4] && !hold),
    .over_high(!base_over[WIDE_W-1]),
    .under_low(base_under[WIDE_W-1])
);
