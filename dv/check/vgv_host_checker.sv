// APB response invariants of the host block.
module vgv_host_apb_checker (
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pready,
    input logic pslverr,
    input logic [31:0] prdata,
    input logic req_valid,
    input logic [31:0] rsp_rdata,
    input logic rsp_err
);

  // APB REQUEST
  a_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && psel && penable |-> $past(
      psel
  ));

  // APB RESPONSE
  a_ready_after_access :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && pready |-> $past(req_valid));

  a_ready_after_one_wait :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |=> pready);

  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |=> !req_valid);

  a_response :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |=> prdata == $past(
      rsp_rdata
  ) && pslverr == $past(
      rsp_err
  ));

  a_ready_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) pready |=> !pready);

  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable);

  a_error_data_zero :
  assert property (@(posedge clk) disable iff (!rst_n) pready && pslverr |-> prdata == '0);

  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready);

endmodule

bind vgv_host_apb vgv_host_apb_checker u_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .psel     (psel),
    .penable  (penable),
    .pready   (pready),
    .pslverr  (pslverr),
    .prdata   (prdata),
    .req_valid(req_valid),
    .rsp_rdata(rsp_rdata),
    .rsp_err  (rsp_err)
);
