// Period counter of one rail.
module vgv_dpwm_counter
  import vgv_pkg::*;
(
    input  logic    clk,
    input  logic    rst_n,
    input  logic    apply,       // new table at this wrap
    input  coarse_t period_new,
    output coarse_t period_q,
    output coarse_t count_next,  // count of the next cycle
    output logic    last_q       // last cycle of the period
);

  localparam coarse_t PeriodReset = PWM_CFG_RESET.period;

  coarse_t count_q;
  coarse_t period_m2_q;  // P - 2, the count before the last

  assign count_next = last_q ? '0 : count_q + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      period_q    <= PeriodReset;
      period_m2_q <= PeriodReset - COARSE_W'(2);
      count_q     <= '0;
      last_q      <= 1'b0;
    end else begin
      count_q <= count_next;
      last_q  <= !last_q && (count_q == period_m2_q);

      if (apply) begin
        period_q    <= period_new;
        period_m2_q <= period_new - COARSE_W'(2);
      end
    end
  end

endmodule
