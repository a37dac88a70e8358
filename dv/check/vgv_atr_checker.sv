// Assertions on the event outputs, arming, exit and lockout of one transient rail.
module vgv_atr_checker
  import vgv_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      armed,
    input logic      valid,
    input err_t      err,
    input logic      stale,
    input atr_cfg_t  cfg,
    input logic      force_q,
    input logic      blank_q,
    input logic      blank_low_q,
    input logic      active_q,
    input logic      settle_q,
    input logic      rearm_q,
    input atr_stat_t stat_q
);

  localparam int unsigned CountW = 16;

  logic [CountW-1:0] length_q;  // active cycles of the event before this one
  logic [CountW-1:0] quiet_q;  // cycles since the last exit
  logic [      11:0] time_limit_q;
  logic [      11:0] lockout_limit_q;
  logic              active_prev_q;
  logic              entry;
  logic              in_levels;
  logic              rearm_expect_q;

  assign entry = active_q && !active_prev_q;
  assign in_levels = (int'(err) <= int'(cfg.ins_level)) && (int'(err) >= -int'(cfg.unl_level));

  // LEVEL RE-ARM
  // During an event the latest cycle decides, which at the exit is the cycle before it.
  always_ff @(posedge clk) begin
    if (!rst_n || !armed) rearm_expect_q <= 1'b1;
    else if (active_q) rearm_expect_q <= valid && in_levels;
    else if (valid && in_levels) rearm_expect_q <= 1'b1;
  end

  // EVENT LENGTH AND LOCKOUT
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_prev_q   <= 1'b0;
      length_q        <= '0;
      quiet_q         <= '1;
      time_limit_q    <= '0;
      lockout_limit_q <= '0;
    end else begin
      active_prev_q <= active_q;
      length_q <= active_q ? length_q + 1'b1 : '0;
      if (active_q) quiet_q <= '0;
      else if (quiet_q != '1) quiet_q <= quiet_q + 1'b1;
      if (!active_q) time_limit_q <= cfg.max_time;
      if (!armed) lockout_limit_q <= '0;
      else if (active_q) lockout_limit_q <= cfg.lockout;
    end
  end

  // OUTPUT CONSISTENCY
  a_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(force_q && blank_q));
  a_active :
  assert property (@(posedge clk) disable iff (!rst_n) active_q == (force_q || blank_q));
  a_blank_low :
  assert property (@(posedge clk) disable iff (!rst_n) blank_low_q |-> blank_q);
  a_same_kind :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && active_q && $past(
      active_q
  ) |-> (force_q == $past(
      force_q
  )));

  // ENTRY
  a_entry_sample :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && entry |-> $past(
      valid
  ) && $past(
      armed
  ) && !$past(
      stale
  ));
  a_entry_lockout :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && entry |-> ($past(
      quiet_q
  ) >= CountW'($past(
      lockout_limit_q
  ))));

  a_settle_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !armed |=> !settle_q);
  a_settle_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_q && armed ##1 !active_q |-> settle_q == (!($past(
      valid
  ) && $past(
      in_levels
  )) && ($past(
      cfg.max_time
  ) != '0)));
  a_rearm :
  assert property (@(posedge clk) disable iff (!rst_n) !active_q |-> (rearm_q == rearm_expect_q));
  a_level_held :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && entry && !$past(
      rearm_q
  ) && !$past(
      in_levels
  ) |-> (force_q == (int'($past(
      err
  )) > 0)));

  // EXIT
  a_disarmed :
  assert property (@(posedge clk) disable iff (!rst_n)
      !armed |=> !force_q && !blank_q && !blank_low_q && !active_q);
  a_stale_ends :
  assert property (@(posedge clk) disable iff (!rst_n) active_q && stale |=> !active_q);
  a_max_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_q |-> (length_q < ((time_limit_q == '0) ? CountW'(1) : CountW'(time_limit_q))));

  // COUNTERS
  a_ins_count :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && (stat_q.ins_events != $past(
      stat_q.ins_events
  )) |-> entry && force_q && (stat_q.ins_events == $past(
      stat_q.ins_events
  ) + 8'd1));
  a_unl_count :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && (stat_q.unl_events != $past(
      stat_q.unl_events
  )) |-> entry && blank_q && (stat_q.unl_events == $past(
      stat_q.unl_events
  ) + 8'd1));
  a_ins_counted :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && entry && force_q && ($past(
      stat_q.ins_events
  ) != 8'hFF) |-> (stat_q.ins_events != $past(
      stat_q.ins_events
  )));
  a_unl_counted :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && entry && blank_q && ($past(
      stat_q.unl_events
  ) != 8'hFF) |-> (stat_q.unl_events != $past(
      stat_q.unl_events
  )));

endmodule

bind vgv_atr_rail vgv_atr_checker u_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .armed      (armed),
    .valid      (valid),
    .err        (err),
    .stale      (stale),
    .cfg        (cfg),
    .force_q    (force_q),
    .blank_q    (blank_q),
    .blank_low_q(blank_low_q),
    .active_q   (active_q),
    .settle_q   (settle_q),
    .rearm_q    (rearm_q),
    .stat_q     (stat_q)
);
