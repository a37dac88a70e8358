// Bus-level invariants of the I2C target.
module vgv_host_i2c_checker (
    input logic clk,
    input logic rst_n,
    input logic scl_fall,
    input logic start,
    input logic stop,
    input logic scl_now,
    input logic scl_prev,
    input logic sda_oe,
    input logic active
);

  // The target moves sda only after scl has fallen, so it never makes a start or stop.
  a_sda_moves_after_fall :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      sda_oe
  ) |-> $past(
      scl_fall
  ) || $past(
      start
  ) || $past(
      stop
  ));

  a_sda_stays_while_scl_high :
  assert property (@(posedge clk) disable iff (!rst_n) scl_now && scl_prev |=> $stable(
      sda_oe
  ) || $past(
      start
  ) || $past(
      stop
  ));

  a_drive_only_when_addressed :
  assert property (@(posedge clk) disable iff (!rst_n) sda_oe |-> active || $past(active));

endmodule

bind vgv_host_i2c vgv_host_i2c_checker u_checker (
    .clk     (clk),
    .rst_n   (rst_n),
    .scl_fall(scl_fall),
    .start   (start),
    .stop    (stop),
    .scl_now (scl_now),
    .scl_prev(scl_prev_q),
    .sda_oe  (sda_oe_q),
    .active  (active_q)
);
