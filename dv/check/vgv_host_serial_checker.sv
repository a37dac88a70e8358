// Invariants of the I2C target, the fast-VID port and the shared access port.
module vgv_host_serial_checker
  import vgv_pkg::*;
  import vgv_regs_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     psel,
    input logic                     penable,
    input logic                     pready,
    input logic                     apb_req_valid,
    input logic                     apb_owns_port,
    input reg_req_t                 i2c_req,
    input logic                     i2c_req_valid,
    input logic                     i2c_grant,
    input logic                     sda_oe,
    input logic                     fvid_data_oe,
    input logic                     fvid_alert_oe,
    input logic     [NUM_RAILS-1:0] vid_valid,
    input logic     [NUM_RAILS-1:0] power_valid
);

  // SHARED ACCESS PORT
  a_one_requester :
  assert property (@(posedge clk) disable iff (!rst_n) !(apb_req_valid && i2c_grant));

  a_apb_owns_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_req_valid |-> apb_owns_port);

  a_i2c_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      i2c_req_valid && !i2c_grant |=> i2c_req_valid && $stable(
      i2c_req
  ));

  // An I2C request never delays an APB transfer past its one wait state.
  a_apb_fixed_wait :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && psel && penable && $past(
      psel && !penable
  ) |=> pready);

  a_i2c_waits_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) i2c_req_valid && !i2c_grant |=> i2c_grant);

  // FAST-VID REQUESTS
  a_one_target_per_frame :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({vid_valid, power_valid}));

  // PINS IN RESET
  a_released_after_reset_edge :
  assert property (@(posedge clk) !rst_n |=> !sda_oe && !fvid_data_oe && !fvid_alert_oe);

endmodule

bind vgv_host vgv_host_serial_checker u_serial_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .psel         (psel),
    .penable      (penable),
    .pready       (pready),
    .apb_req_valid(apb_req_valid),
    .apb_owns_port(apb_owns_port),
    .i2c_req      (i2c_req),
    .i2c_req_valid(i2c_req_valid),
    .i2c_grant    (i2c_grant),
    .sda_oe       (sda_oe),
    .fvid_data_oe (fvid_data_oe),
    .fvid_alert_oe(fvid_alert_oe),
    .vid_valid    (fvid_valid),
    .power_valid  (power_valid)
);
