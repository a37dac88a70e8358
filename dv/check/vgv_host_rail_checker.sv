// Commit, swap and strobe invariants of one rail block.
module vgv_host_rail_checker (
    input logic clk,
    input logic rst_n,
    input logic wrap,
    input logic commit_pending_q,
    input logic swap_pending_q,
    input logic bank_sel_q,
    input logic [64*32-1:0] active_q,
    input logic [64*32-1:0] shadow_q,
    input logic target_valid,
    input logic fault_clear,
    input logic commit_done,
    input logic swap_done
);

  // COMMIT AND SWAP
  // Every look at the cycle before starts from a cycle after reset, because a
  // reset of one cycle leaves the values before it in $past.
  a_active_at_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $changed(
      active_q
  ) |-> $past(
      wrap && commit_pending_q
  ));

  a_active_is_shadow :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $changed(
      active_q
  ) |-> active_q == $past(
      shadow_q
  ));

  a_commit_copies :
  assert property (@(posedge clk) disable iff (!rst_n) commit_done |=> active_q == $past(shadow_q));

  a_swap_flips :
  assert property (@(posedge clk) disable iff (!rst_n) swap_done |=> bank_sel_q != $past(
      bank_sel_q
  ));

  a_shadow_frozen_while_pending :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      commit_pending_q
  ) |-> $stable(
      shadow_q
  ));

  a_bank_flips_at_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $changed(
      bank_sel_q
  ) |-> $past(
      wrap && swap_pending_q
  ));

  a_commit_clears_at_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $fell(
      commit_pending_q
  ) |-> $past(
      wrap
  ));

  a_swap_clears_at_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $fell(
      swap_pending_q
  ) |-> $past(
      wrap
  ));

  // STROBES
  a_target_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) target_valid |=> !target_valid);

  a_fault_clear_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) fault_clear |=> !fault_clear);

endmodule

bind vgv_host_rail vgv_host_rail_checker u_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .wrap            (wrap),
    .commit_pending_q(commit_pending_q),
    .swap_pending_q  (swap_pending_q),
    .bank_sel_q      (bank_sel_q),
    .active_q        (active_q),
    .shadow_q        (shadow_q),
    .target_valid    (target_valid),
    .fault_clear     (fault_clear),
    .commit_done     (commit_done),
    .swap_done       (swap_done)
);
