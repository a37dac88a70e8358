// Cover points of register-file errors and partial writes.
module vgv_host_cover
  import vgv_regs_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       req_valid,
    input logic       write,
    input logic [3:0] strb,
    input logic [2:0] cause
);

  // ERROR CAUSES
  c_err_unmapped :
  cover property (@(posedge clk) disable iff (!rst_n) req_valid && cause == ERR_UNMAPPED);
  c_err_read_only :
  cover property (@(posedge clk) disable iff (!rst_n) req_valid && cause == ERR_READ_ONLY);
  c_err_pending :
  cover property (@(posedge clk) disable iff (!rst_n) req_valid && cause == ERR_PENDING);
  c_err_active_bank :
  cover property (@(posedge clk) disable iff (!rst_n) req_valid && cause == ERR_ACTIVE_BANK);
  c_err_rail_on :
  cover property (@(posedge clk) disable iff (!rst_n) req_valid && cause == ERR_RAIL_ON);
  c_err_range :
  cover property (@(posedge clk) disable iff (!rst_n) req_valid && cause == ERR_RANGE);

  // PARTIAL WRITES
  c_strobe_1 :
  cover property (@(posedge clk) disable iff (!rst_n) req_valid && write && strb == 4'd1);
  c_strobe_2 :
  cover property (@(posedge clk) disable iff (!rst_n) req_valid && write && strb == 4'd2);
  c_strobe_3 :
  cover property (@(posedge clk) disable iff (!rst_n) req_valid && write && strb == 4'd3);
  c_strobe_4 :
  cover property (@(posedge clk) disable iff (!rst_n) req_valid && write && strb == 4'd4);
  c_strobe_5 :
  cover property (@(posedge clk) disable iff (!rst_n) req_valid && write && strb == 4'd5);
  c_strobe_6 :
  cover property (@(posedge clk) disable iff (!rst_n) req_valid && write && strb == 4'd6);
  c_strobe_7 :
  cover property (@(posedge clk) disable iff (!rst_n) req_valid && write && strb == 4'd7);
  c_strobe_8 :
  cover property (@(posedge clk) disable iff (!rst_n) req_valid && write && strb == 4'd8);
  c_strobe_9 :
  cover property (@(posedge clk) disable iff (!rst_n) req_valid && write && strb == 4'd9);
  c_strobe_10 :
  cover property (@(posedge clk) disable iff (!rst_n) req_valid && write && strb == 4'd10);
  c_strobe_11 :
  cover property (@(posedge clk) disable iff (!rst_n) req_valid && write && strb == 4'd11);
  c_strobe_12 :
  cover property (@(posedge clk) disable iff (!rst_n) req_valid && write && strb == 4'd12);
  c_strobe_13 :
  cover property (@(posedge clk) disable iff (!rst_n) req_valid && write && strb == 4'd13);
  c_strobe_14 :
  cover property (@(posedge clk) disable iff (!rst_n) req_valid && write && strb == 4'd14);

endmodule

bind vgv_host vgv_host_cover u_host_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_valid(req_valid),
    .write    (req.write),
    .strb     (req.strb),
    .cause    (final_cause)
);
