// Frame-level invariants of the fast-VID port.
module vgv_host_fvid_checker
  import vgv_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] pins_sync,
    input logic [1:0] filtered,
    input logic       busy,
    input logic [5:0] frame_edge,
    input logic       rise,
    input logic       timed_out,
    input logic       data_oe
);

  localparam int unsigned HISTORY = FVID_FILTER_CYCLES;
  localparam logic [1:0] IDLE_LEVELS = 2'b01;  // {clock, data}

  logic [HISTORY-1:0] history[2];  // synchronizer output of the last cycles, newest in bit 0

  // Reset fills the history with the idle levels that the synchronizer and
  // filter take in reset.
  always_ff @(posedge clk) begin
    for (int w = 0; w < 2; w++) begin
      if (!rst_n) history[w] <= {HISTORY{IDLE_LEVELS[w]}};
      else history[w] <= {history[w][HISTORY-2:0], pins_sync[w]};
    end
  end

  // GLITCH FILTERS
  // A new level needs the synchronizer to show it for the whole history, and
  // a level held that long is always taken.
  for (genvar w = 0; w < 2; w++) begin : g_wire
    a_filter_change_needs_history :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && $changed(
        filtered[w]
    ) |-> history[w] == {HISTORY{filtered[w]}});

    a_filter_takes_held_level :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && (history[w] == '0 || history[w] == '1) |-> filtered[w] == history[w][0]);
  end

  // FRAME
  a_drive_only_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) data_oe |-> busy);

  a_drive_changes_after_edge :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $changed(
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
    .pins_sync (pins_sync),
    .filtered  (filtered_q),
    .busy      (busy_q),
    .frame_edge(edge_q),
    .rise      (rise),
    .timed_out (timed_out),
    .data_oe   (data_oe_q)
);
