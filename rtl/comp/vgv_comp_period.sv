// Period registers, scaled fast gains and on-time limits of one compensator rail.
module vgv_comp_period
  import vgv_pkg::*;
  import vgv_comp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input coarse_t          table_period,
    input logic             apply,
    input logic       [7:0] max_duty,
    input logic       [7:0] min_on,
    input dead_t            dead_rise,
    input coef_bank_t [1:0] bank,

    output coarse_t       period_q,
    output coarse_t       alt_period_q,
    output age_t          age_q,
    output pkf_t    [1:0] pkf_q,
    output pkf_t    [1:0] pkf_alt_q,
    output time_t         max_on_q,
    output time_t         max_on_alt_q,
    output time_t         min_pulse_q,
    output logic          max_below_min_q,
    output logic          max_alt_below_min_q,
    output logic          min_nonzero_q
);

  localparam int unsigned LIMIT_W = COARSE_W + 8;

  kf_t     [        1:0] kf_q;
  logic    [        1:0] rotation_q;
  logic                  rotation_alt;
  logic                  rotation_bank;
  coarse_t               rotation_period;
  pkf_t                  scaled;

  coarse_t               period_effective;
  logic    [LIMIT_W-1:0] max_product;
  logic    [LIMIT_W-1:0] max_alt_product;
  time_t                 max_on_next;
  time_t                 max_on_alt_next;
  time_t                 min_pulse_next;

  // PERIODS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      period_q     <= PWM_CFG_RESET.period;
      alt_period_q <= PWM_CFG_RESET.period;
      age_q        <= '0;
    end else begin
      alt_period_q <= table_period;
      if (table_period != alt_period_q) age_q <= '0;
      else if (age_q != '1) age_q <= age_q + 1'b1;
      if (apply) period_q <= alt_period_q;
    end
  end

  // SCALED GAINS
  // One product per cycle in the order bank 0, bank 1 at P, then at P_alt.
  assign rotation_bank   = rotation_q[0];
  assign rotation_alt    = rotation_q[1];
  assign rotation_period = rotation_alt ? alt_period_q : period_q;
  assign scaled          = PKF_W'($signed({1'b0, rotation_period})) * PKF_W'(kf_q[rotation_bank]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kf_q       <= '0;
      rotation_q <= '0;
      pkf_q      <= '0;
      pkf_alt_q  <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        kf_q[b] <= KF_W'(bank[b].ki) + KF_W'(bank[b].b0);
      end
      rotation_q <= rotation_q + 1'b1;

      if (apply) pkf_q <= pkf_alt_q;
      else if (!rotation_alt) pkf_q[rotation_bank] <= scaled;

      if (rotation_alt) pkf_alt_q[rotation_bank] <= scaled;
    end
  end

  // LIMITS
  // The apply cycle already counts as the new period.
  assign period_effective = apply ? alt_period_q : period_q;
  assign max_product      = LIMIT_W'(period_effective) * LIMIT_W'(max_duty);
  assign max_alt_product  = LIMIT_W'(alt_period_q) * LIMIT_W'(max_duty);
  assign max_on_next      = TIME_W'(max_product >> 3);
  assign max_on_alt_next  = TIME_W'(max_alt_product >> 3);
  assign min_pulse_next   = TIME_W'({min_on, FINE_W'(0)}) + TIME_W'(dead_rise);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      max_on_q            <= '0;
      max_on_alt_q        <= '0;
      min_pulse_q         <= '0;
      max_below_min_q     <= 1'b0;
      max_alt_below_min_q <= 1'b0;
      min_nonzero_q       <= 1'b0;
    end else begin
      max_on_q            <= max_on_next;
      max_on_alt_q        <= max_on_alt_next;
      min_pulse_q         <= min_pulse_next;
      max_below_min_q     <= max_on_next < min_pulse_next;
      max_alt_below_min_q <= max_on_alt_next < min_pulse_next;
      min_nonzero_q       <= min_pulse_next != '0;
    end
  end

endmodule
