// Cover points of the compensator's on-time path.
module vgv_comp_fast_cover
  import vgv_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic  [NUM_RAILS-1:0] sample_valid,
    input logic  [NUM_RAILS-1:0] frozen,
    input logic  [NUM_RAILS-1:0] bank_sel,
    input logic                  send,
    input time_t                 ontime,
    input logic                  clamp_high,
    input logic                  clamp_low
);

  logic [NUM_RAILS-1:0] frozen_q;
  logic [NUM_RAILS-1:0] bank_sel_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frozen_q   <= '0;
      bank_sel_q <= '0;
    end else begin
      frozen_q   <= frozen;
      bank_sel_q <= bank_sel;
    end
  end

  // SAMPLES
  c_coincident_samples :
  cover property (@(posedge clk) disable iff (!rst_n) sample_valid[0] && sample_valid[1]);

  // The new bank and the freeze of a transient entry are registered in the same cycle.
  c_swap_at_entry :
  cover property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && |(frozen & ~frozen_q & (bank_sel ^ bank_sel_q)));

  // ON-TIME LIMITS
  c_ontime_clamp_high :
  cover property (@(posedge clk) disable iff (!rst_n) send && clamp_high);
  c_ontime_clamp_zero :
  cover property (@(posedge clk) disable iff (!rst_n) send && !clamp_high && ontime == '0);
  c_ontime_skip :
  cover property (@(posedge clk) disable iff (!rst_n)
      send && !clamp_high && clamp_low && ontime != '0);

endmodule

bind vgv_comp_fast vgv_comp_fast_cover u_fast_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .sample_valid(sample_valid),
    .frozen      (frozen),
    .bank_sel    (bank_sel),
    .send        (b_send),
    .ontime      (out_result.ontime),
    .clamp_high  (out_result.hi),
    .clamp_low   (out_result.lo)
);
