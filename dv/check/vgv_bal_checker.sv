// Balance round invariants: zero-sum errors, trim limits and idle phases.
module vgv_bal_checker
  import vgv_pkg::*;
#(
    parameter int unsigned ROUND_W = 8,
    parameter int unsigned ERR_W   = 27,
    parameter int unsigned ACC_W   = 34
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic        [   ROUND_W-1:0]            round_q,
    input logic                                    err_valid,
    input logic                                    err_rail,
    input logic                                    err_active,
    input logic signed [     ERR_W-1:0]            err,
    input trim_t       [NUM_PHASES-1:0]            trim,
    input phase_mask_t                             active_s,
    input phase_mask_t                             rail_s,
    input logic        [ NUM_RAILS-1:0]            hold_s,
    input logic        [    TRIM_W-2:0]            limit_s,
    input logic signed [NUM_PHASES-1:0][ACC_W-1:0] acc_q,
    input logic signed [     ACC_W-1:0]            bound_q
);

  localparam int unsigned SUM_W = ERR_W + 5;
  localparam logic [ROUND_W-1:0] CHECK_AT = ROUND_W'(BAL_LATENCY);

  // ERROR SUMS OF A ROUND
  logic signed [NUM_RAILS-1:0][SUM_W-1:0] err_sum_q;
  logic                                   round_start;

  assign round_start = (round_q == '0);

  always_ff @(posedge clk) begin
    if (!rst_n || round_start) begin
      err_sum_q <= '0;
    end else if (err_valid && err_active) begin
      err_sum_q[err_rail] <= err_sum_q[err_rail] + SUM_W'(err);
    end
  end

  // TRIM SUMS AFTER THE WRITE
  int trim_sum[NUM_RAILS];
  int active_n[NUM_RAILS];
  bit at_limit[NUM_RAILS];

  always_comb begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      trim_sum[r] = 0;
      active_n[r] = 0;
      at_limit[r] = 1'b0;
    end
    for (int k = 0; k < NUM_PHASES; k++) begin
      if (active_s[k]) begin
        trim_sum[rail_s[k]] += int'(trim[k]);
        active_n[rail_s[k]] += 1;
        if (int'(trim[k]) == int'(limit_s) || int'(trim[k]) == -int'(limit_s) ||
            acc_q[k] == bound_q || acc_q[k] == -bound_q)
          at_limit[rail_s[k]] = 1'b1;
      end
    end
  end

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail
    a_errors_sum_to_zero :
    assert property (@(posedge clk) disable iff (!rst_n) round_q == CHECK_AT |-> err_sum_q[r] == '0)
    else $error("rail %0d: balance errors of the active phases sum to %0d", r, err_sum_q[r]);

    a_trims_zero_mean :
    assert property (@(posedge clk) disable iff (!rst_n)
        round_q == CHECK_AT && !hold_s[r] && !at_limit[r] |->
        trim_sum[r] <= 3 * active_n[r] + 4 && trim_sum[r] >= -(3 * active_n[r] + 4))
    else $error("rail %0d: trims of %0d active phases sum to %0d", r, active_n[r], trim_sum[r]);
  end

  for (genvar k = 0; k < NUM_PHASES; k++) begin : g_phase
    a_trim_limit :
    assert property (@(posedge clk) disable iff (!rst_n)
        round_q == CHECK_AT |-> int'(trim[k]) <= int'(limit_s) && int'(trim[k]) >= -int'(limit_s))
    else $error("phase %0d: trim %0d beyond the limit %0d", k, trim[k], limit_s);

    a_idle_trim_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        round_q == CHECK_AT && !active_s[k] && !hold_s[rail_s[k]] |-> trim[k] == '0)
    else $error("phase %0d: trim %0d outside the active set", k, trim[k]);
  end

endmodule

bind vgv_bal vgv_bal_checker #(
    .ROUND_W(ROUND_W),
    .ERR_W  (ERR_W_BAL),
    .ACC_W  (ACC_W)
) u_bal_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .round_q   (round_q),
    .err_valid (tag_c2_q.valid),
    .err_rail  (tag_c2_q.rail),
    .err_active(tag_c2_q.active),
    .err       (err_q),
    .trim      (trim.trim),
    .active_s  (active_s),
    .rail_s    (rail_s),
    .hold_s    (hold_s),
    .limit_s   (limit_s),
    .acc_q     (acc_q),
    .bound_q   (bound_q)
);
