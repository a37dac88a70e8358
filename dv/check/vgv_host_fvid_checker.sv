// Frame-level invariants of the fast-VID port.
module vgv_host_fvid_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       busy,
    input logic [5:0] frame_edge,
    input logic       rise,
    input logic       timed_out,
    input logic       data_oe
);

  a_drive_only_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) data_oe |-> busy);

  a_drive_changes_after_edge :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      data_oe
  ) |-> $past(
      rise
  ) || $past(
      timed_out
  ));

  a_edge_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> frame_edge < 6'd44);

  a_drive_after_turnaround :
  assert property (@(posedge clk) disable iff (!rst_n) data_oe |-> frame_edge > 6'd24);

endmodule

bind vgv_host_fvid vgv_host_fvid_checker u_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .busy      (busy_q),
    .frame_edge(edge_q),
    .rise      (rise),
    .timed_out (timed_out),
    .data_oe   (data_oe_q)
);
