// Cover points of fault causes and responses of one protection rail.
module vgv_prot_rail_cover
  import vgv_pkg::*;
(
    input logic   clk,
    input logic   rst_n,
    input logic   start,
    input fault_e cause,
    input logic   down,
    input logic   down_low,
    input logic   rail_start,
    input logic   latch_now,
    input logic   latch_off,
    input logic   retried,
    input logic   hiccup_end,
    input logic   pgood,
    input logic   eligible,
    input logic   sample_valid,
    input logic   in_band,
    input logic   filter_full,
    input logic   delay_end
);

  // CAUSES
  c_fault_cbc :
  cover property (@(posedge clk) disable iff (!rst_n) start && cause == FAULT_CBC);
  c_fault_ocp :
  cover property (@(posedge clk) disable iff (!rst_n) start && cause == FAULT_OCP);
  c_fault_tocp :
  cover property (@(posedge clk) disable iff (!rst_n) start && cause == FAULT_TOCP);
  c_fault_ovp :
  cover property (@(posedge clk) disable iff (!rst_n) start && cause == FAULT_OVP);
  c_fault_uvp :
  cover property (@(posedge clk) disable iff (!rst_n) start && cause == FAULT_UVP);
  c_fault_otp :
  cover property (@(posedge clk) disable iff (!rst_n) start && cause == FAULT_OTP);
  c_fault_uvlo :
  cover property (@(posedge clk) disable iff (!rst_n) start && cause == FAULT_UVLO);
  c_fault_sense :
  cover property (@(posedge clk) disable iff (!rst_n) start && cause == FAULT_SENSE);

  // SAFE STATES
  c_safe_tri :
  cover property (@(posedge clk) disable iff (!rst_n) down && !down_low);
  c_safe_low :
  cover property (@(posedge clk) disable iff (!rst_n) down_low);

  // RESPONSES
  c_hiccup_end :
  cover property (@(posedge clk) disable iff (!rst_n) hiccup_end);
  c_hiccup_retry :
  cover property (@(posedge clk) disable iff (!rst_n) rail_start && !latch_now && retried);
  c_latch_after_retries :
  cover property (@(posedge clk) disable iff (!rst_n) rail_start && latch_now && !latch_off);
  c_latch_off :
  cover property (@(posedge clk) disable iff (!rst_n) rail_start && latch_off);

  // POWER GOOD
  c_pgood_filter_hold :
  cover property (@(posedge clk) disable iff (!rst_n)
      pgood && eligible && sample_valid && !in_band && !filter_full);
  c_pgood_filter_drop :
  cover property (@(posedge clk) disable iff (!rst_n)
      pgood && eligible && sample_valid && !in_band && filter_full);
  c_pgood_delay_end :
  cover property (@(posedge clk) disable iff (!rst_n) !pgood && eligible && delay_end);
  c_pgood_down :
  cover property (@(posedge clk) disable iff (!rst_n) pgood && down);

endmodule

bind vgv_prot_rail vgv_prot_rail_cover u_rail_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .start       (start),
    .cause       (start_cause),
    .down        (down),
    .down_low    (down_low),
    .rail_start  (rail_start),
    .latch_now   (latch_now),
    .latch_off   (cfg.latch_off),
    .retried     (retry_q != '0),
    .hiccup_end  (timer_q == 24'd1 && !rail_start && !fault_clear),
    .pgood       (pgood_q),
    .eligible    (eligible),
    .sample_valid(sample_valid),
    .in_band     (err_in_band),
    .filter_full (filter_full),
    .delay_end   (band_q && (delay_q == DELAY_W'(1)))
);
