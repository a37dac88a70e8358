// Cover points of error-sample capture and the stale window of one rail.
module vgv_afe_err_cover (
    input logic       clk,
    input logic       rst_n,
    input logic       accept,
    input logic       window_end,
    input logic [7:0] age_q,
    input logic       stale
);

  // STALE FLAG
  c_stale_rise :
  cover property (@(posedge clk) disable iff (!rst_n) window_end && !stale);
  c_stale_resume :
  cover property (@(posedge clk) disable iff (!rst_n) accept && stale);

  // SAMPLE AGE AT ACCEPT
  // Accepted samples are at least 8 cycles apart, and the age restarts at each
  // of them. Ages 0 to 6 are therefore reached only by the first sample after a
  // window end.
  c_accept_age_0 :
  cover property (@(posedge clk) disable iff (!rst_n) accept && age_q == 8'd0);
  c_accept_age_1 :
  cover property (@(posedge clk) disable iff (!rst_n) accept && age_q == 8'd1);
  c_accept_age_2 :
  cover property (@(posedge clk) disable iff (!rst_n) accept && age_q == 8'd2);
  c_accept_age_3 :
  cover property (@(posedge clk) disable iff (!rst_n) accept && age_q == 8'd3);
  c_accept_age_4 :
  cover property (@(posedge clk) disable iff (!rst_n) accept && age_q == 8'd4);
  c_accept_age_5 :
  cover property (@(posedge clk) disable iff (!rst_n) accept && age_q == 8'd5);
  c_accept_age_6 :
  cover property (@(posedge clk) disable iff (!rst_n) accept && age_q == 8'd6);
  c_accept_age_7 :
  cover property (@(posedge clk) disable iff (!rst_n) accept && age_q == 8'd7);
  c_accept_age_8 :
  cover property (@(posedge clk) disable iff (!rst_n) accept && age_q == 8'd8);
  c_accept_age_9 :
  cover property (@(posedge clk) disable iff (!rst_n) accept && age_q == 8'd9);
  c_accept_age_10 :
  cover property (@(posedge clk) disable iff (!rst_n) accept && age_q == 8'd10);
  c_accept_age_11 :
  cover property (@(posedge clk) disable iff (!rst_n) accept && age_q == 8'd11);

endmodule

bind vgv_afe_err vgv_afe_err_cover u_err_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .accept    (accept),
    .window_end(window_end),
    .age_q     (age_q),
    .stale     (stale)
);
