// Cover points of commit and swap timing against the wrap of one rail.
module vgv_host_rail_cover
  import vgv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic commit_write,
    input logic commit_pending,
    input logic wrap,
    input logic apply_commit,
    input logic apply_swap
);

  logic [4:0] since_q;  // cycles since the last commit write, saturating

  always_ff @(posedge clk) begin
    if (!rst_n) since_q <= '1;
    else if (commit_write) since_q <= '0;
    else if (since_q != '1) since_q <= since_q + 5'd1;
  end

  // COMMIT SETUP
  c_commit_setup_less :
  cover property (@(posedge clk) disable iff (!rst_n)
      wrap && commit_pending && since_q == 5'(COMMIT_SETUP - 1));
  c_commit_setup :
  cover property (@(posedge clk) disable iff (!rst_n)
      wrap && commit_pending && since_q == 5'(COMMIT_SETUP));
  c_commit_setup_more :
  cover property (@(posedge clk) disable iff (!rst_n)
      wrap && commit_pending && since_q == 5'(COMMIT_SETUP + 1));

  // SAME WRAP
  c_commit_and_swap :
  cover property (@(posedge clk) disable iff (!rst_n) apply_commit && apply_swap);

endmodule

bind vgv_host_rail vgv_host_rail_cover u_rail_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .commit_write  (write_ok && access == ACC_W1 && cmd_commit),
    .commit_pending(commit_pending_q),
    .wrap          (wrap),
    .apply_commit  (apply_commit),
    .apply_swap    (apply_swap)
);
