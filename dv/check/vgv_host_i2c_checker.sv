// Bus-level invariants of the I2C target.
module vgv_host_i2c_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        scl_fall,
    input logic        start,
    input logic        stop,
    input logic        scl_now,
    input logic        scl_prev,
    input logic        sda_oe,
    input logic        active,
    input logic        read_ready,
    input logic [15:0] timeout,
    input logic        bus_timeout,
    input logic        timed_out
);

  localparam int unsigned TIMEOUT_UNIT = 256;
  localparam int unsigned SDA_AFTER_SEEN = 100 - 18;  // scl fall seen to the sda_oe change

  longint unsigned low_cycles;  // cycles of the present scl low period
  bit              taken;  // a timeout was taken in this low period
  bit              quiet;  // from a timeout to the next start
  int unsigned     fall_age;  // cycles since the last scl fall
  bit              low_since_fall;

  always_ff @(posedge clk) begin
    if (!rst_n || scl_now) begin
      low_cycles <= 0;
      taken      <= 1'b0;
    end else begin
      low_cycles <= low_cycles + 1;
      if (bus_timeout) taken <= 1'b1;
    end
    if (!rst_n || start) quiet <= 1'b0;
    else if (bus_timeout) quiet <= 1'b1;

    if (!rst_n) begin
      fall_age       <= 0;
      low_since_fall <= 1'b0;
    end else if (scl_fall) begin
      fall_age       <= 1;
      low_since_fall <= 1'b1;
    end else begin
      if (fall_age != '1) fall_age <= fall_age + 1;
      if (scl_now) low_since_fall <= 1'b0;
    end
  end

  // DATA HOLD
  a_sda_moves_after_hold :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $changed(
      sda_oe
  ) |-> (fall_age == SDA_AFTER_SEEN && low_since_fall) || $past(
      bus_timeout
  ));

  a_sda_stays_while_scl_high :
  assert property (@(posedge clk) disable iff (!rst_n) scl_now |=> $stable(sda_oe));

  a_drive_only_when_addressed :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $rose(
      sda_oe
  ) |-> $past(
      active
  ));

  // BUS TIMEOUT
  a_timeout_after_low_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      bus_timeout |-> !scl_now && timeout != 0 && low_cycles >= TIMEOUT_UNIT * timeout);

  a_timeout_when_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      !scl_now && !taken && timeout != 0 && low_cycles >= TIMEOUT_UNIT * timeout |-> bus_timeout);

  a_timeout_once_per_low_period :
  assert property (@(posedge clk) disable iff (!rst_n) bus_timeout |-> !taken);

  a_timeout_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> timed_out == $past(
      bus_timeout
  ));

  a_idle_after_timeout :
  assert property (@(posedge clk) disable iff (!rst_n) quiet |-> !active && !sda_oe && !read_ready);

endmodule

bind vgv_host_i2c vgv_host_i2c_checker u_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .scl_fall   (scl_fall),
    .start      (start),
    .stop       (stop),
    .scl_now    (scl_now),
    .scl_prev   (scl_prev_q),
    .sda_oe     (sda_oe_q),
    .active     (active_q),
    .read_ready (read_ready_q),
    .timeout    (timeout),
    .bus_timeout(bus_timeout),
    .timed_out  (timed_out_q)
);
