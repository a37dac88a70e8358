// Invariants of the fault-log FIFO.
module vgv_prot_log_checker
  import vgv_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic [  NUM_RAILS-1:0] start,
    input logic [  NUM_RAILS-1:0] pend_q,
    input logic                   pick,
    input logic [LOG_COUNT_W-1:0] fill_q,
    input logic [LOG_COUNT_W-1:0] count,
    input logic [            3:0] wr_ptr_q,
    input logic [            3:0] rd_ptr_q,
    input logic                   pop,
    input logic                   full,
    input logic                   any_pend
);

  a_fill_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fill_q <= LOG_COUNT_W'(LOG_DEPTH));
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= fill_q);
  a_fill_pointers :
  assert property (@(posedge clk) disable iff (!rst_n) fill_q[3:0] == 4'(wr_ptr_q - rd_ptr_q));
  a_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop && (count == '0) |=> $stable(rd_ptr_q));
  a_write_full :
  assert property (@(posedge clk) disable iff (!rst_n) any_pend && full |=> $stable(wr_ptr_q));

  // A start must find the slot of its rail free, or leaving it this cycle.
  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_slot
    a_slot_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        start[r] |-> !pend_q[r] || (pick == 1'(r)));
  end

endmodule

bind vgv_prot_log vgv_prot_log_checker u_log_checker (
    .clk     (clk),
    .rst_n   (rst_n),
    .start   (start),
    .pend_q  (pend_q),
    .pick    (pick),
    .fill_q  (fill_q),
    .count   (count),
    .wr_ptr_q(wr_ptr_q),
    .rd_ptr_q(rd_ptr_q),
    .pop     (pop),
    .full    (full),
    .any_pend(any_pend)
);
