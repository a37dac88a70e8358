// Cover points of phase-table applies in the modulator.
module vgv_dpwm_cover
  import vgv_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic        [NUM_RAILS-1:0] apply,
    input coarse_t     [NUM_RAILS-1:0] period_q,
    input coarse_t     [NUM_RAILS-1:0] period_next,
    input phase_mask_t [NUM_RAILS-1:0] mask_q,
    input phase_mask_t [NUM_RAILS-1:0] mask_next
);

  logic [NUM_RAILS-1:0] new_period;
  logic [NUM_RAILS-1:0] new_mask;
  logic [NUM_RAILS-1:0] phase_added;

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail
    assign new_period[r]  = apply[r] && period_next[r] != period_q[r];
    assign new_mask[r]    = apply[r] && mask_next[r] != mask_q[r];
    assign phase_added[r] = new_mask[r] && (mask_next[r] & mask_q[r]) == mask_q[r];
  end

  // TABLE APPLY
  c_apply_period :
  cover property (@(posedge clk) disable iff (!rst_n) |(new_period & ~new_mask));
  c_apply_count :
  cover property (@(posedge clk) disable iff (!rst_n) |(new_mask & ~new_period));
  c_apply_period_count :
  cover property (@(posedge clk) disable iff (!rst_n) |(new_mask & new_period));
  c_apply_period_add :
  cover property (@(posedge clk) disable iff (!rst_n) |(phase_added & new_period));

endmodule

bind vgv_dpwm vgv_dpwm_cover u_dpwm_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .apply      (apply),
    .period_q   (period_q),
    .period_next(table_if.period),
    .mask_q     (mask_q),
    .mask_next  (table_if.mask)
);
