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
    input logic   hiccup_end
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

endmodule

bind vgv_prot_rail vgv_prot_rail_cover u_rail_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .start     (start),
    .cause     (start_cause),
    .down      (down),
    .down_low  (down_low),
    .rail_start(rail_start),
    .latch_now (latch_now),
    .latch_off (cfg.latch_off),
    .retried   (retry_q != '0),
    .hiccup_end(timer_q == 24'd1 && !rail_start && !fault_clear)
);
