// Cover points of current-ADC sequencing.
module vgv_afe_iadc_cover
  import vgv_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        req_valid,
    input logic        req_ready,
    input logic        no_credit,
    input logic        pick_valid,
    input logic        mismatch,
    input logic        late,
    input phase_mask_t drop
);

  c_iadc_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) req_valid && !req_ready);
  c_iadc_sixteen_outstanding :
  cover property (@(posedge clk) disable iff (!rst_n) no_credit && pick_valid);
  c_iadc_tag_mismatch :
  cover property (@(posedge clk) disable iff (!rst_n) mismatch);
  c_iadc_late_result :
  cover property (@(posedge clk) disable iff (!rst_n) late);
  c_iadc_drop :
  cover property (@(posedge clk) disable iff (!rst_n) drop != '0);

endmodule

bind vgv_afe_iadc vgv_afe_iadc_cover u_iadc_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .req_valid (req_valid),
    .req_ready (req_ready),
    .no_credit (credit_q == '0),
    .pick_valid(pick_valid),
    .mismatch  (mismatch),
    .late      (late),
    .drop      (drop)
);
