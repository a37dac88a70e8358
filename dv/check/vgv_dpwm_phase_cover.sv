// Cover points of in-cycle edge updates, the mid-on trigger and skip rests of one phase.
module vgv_dpwm_phase_cover
  import vgv_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  high,
    input time_t                 edge_time,
    input logic     [COARSE_W:0] local_inc,
    input logic                  mid_on,
    input logic                  trail_q,
    input logic                  armed_q,
    input logic                  killed,
    input logic                  safe,
    input logic                  cut,
    input logic                  fall_low_q,
    input pwm_cmd_e              state_q
);

  time_t edge_q;
  logic  moved;
  logic  edge_passed;

  always_ff @(posedge clk) begin
    if (!rst_n) edge_q <= '0;
    else edge_q <= edge_time;
  end

  assign moved = high && edge_time != edge_q;
  assign edge_passed = {1'b0, edge_time[TIME_W-1:FINE_W]} < local_inc;

  // EDGE UPDATE IN THE PULSE
  c_edge_move_ahead :
  cover property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && moved && !edge_passed);
  c_edge_move_passed :
  cover property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && moved && edge_passed);

  // MID-ON TRIGGER
  c_mid_on_half :
  cover property (@(posedge clk) disable iff (!rst_n) mid_on && !trail_q);
  c_mid_on_trail :
  cover property (@(posedge clk) disable iff (!rst_n) mid_on && trail_q);
  c_mid_on_cut :
  cover property (@(posedge clk) disable iff (!rst_n) armed_q && killed && !mid_on);
  c_mid_on_flag :
  cover property (@(posedge clk) disable iff (!rst_n) armed_q && cut && mid_on);
  c_mid_on_safe :
  cover property (@(posedge clk) disable iff (!rst_n) safe && !cut && mid_on);

  // LOW REST OF AN UNFIRED PHASE
  c_fall_low :
  cover property (@(posedge clk) disable iff (!rst_n) fall_low_q && $past(state_q) == PWM_TRI);

endmodule

bind vgv_dpwm_phase vgv_dpwm_phase_cover u_phase_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .high      (high),
    .edge_time (edge_time),
    .local_inc (local_inc),
    .mid_on    (mid_on),
    .trail_q   (trail_q),
    .armed_q   (armed_q),
    .killed    (killed),
    .safe      (safe),
    .cut       (cut),
    .fall_low_q(fall_low_q),
    .state_q   (state_q)
);
