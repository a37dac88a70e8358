// Start duty Vout / Vin of one rail by restoring division.
module vgv_ref_start
  import vgv_pkg::*;
(
    input  logic  clk,
    input  logic  rst_n,
    input  logic  enter,     // soft start or regulate begins at the end of this cycle
    input  logic  allow,     // make the request when the division is done
    input  dac_t  measured,  // output to hold, in DAC codes
    input  vt_t   vin,       // 10 mV
    output logic  start_q,
    output duty_t duty_q
);

  localparam int unsigned DEN_W = VT_W + 5;  // 20 x Vin
  localparam int unsigned REM_W = DEN_W + 1;
  localparam int unsigned COUNT_W = 5;
  localparam logic [COUNT_W-1:0] COUNT_LOAD = COUNT_W'(1);
  localparam logic [COUNT_W-1:0] COUNT_FIRST = COUNT_W'(2);  // first quotient bit
  localparam logic [COUNT_W-1:0] COUNT_DONE = COUNT_W'(DUTY_W + 2);

  typedef logic [DEN_W-1:0] den_t;
  typedef logic [REM_W-1:0] rem_t;

  logic [COUNT_W-1:0] count_q;
  dac_t               measured_q;
  vt_t                vin_q;
  logic               allow_q;
  den_t               den_q;
  rem_t               rem_q;
  duty_t              quot_q;
  logic               zero_q;
  logic               full_q;

  logic [REM_W:0]     trial;
  logic [REM_W:0]     over;
  logic               fits;

  // OPERANDS
  // The operands are taken in the entry cycle, so a later entry restarts the division.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q    <= '0;
      measured_q <= '0;
      vin_q      <= '0;
      allow_q    <= 1'b0;
    end else if (enter) begin
      count_q    <= COUNT_LOAD;
      measured_q <= measured;
      vin_q      <= vin;
      allow_q    <= allow;
    end else if (count_q == COUNT_DONE) begin
      count_q <= '0;
    end else if (count_q != '0) begin
      count_q <= count_q + 1'b1;
    end
  end

  // DIVISION
  // A remainder below the divisor doubles into at most REM_W bits, so one subtract per
  // cycle decides each quotient bit. The full-scale compare runs beside the first step.
  assign trial = {rem_q, 1'b0} - (REM_W + 1)'(den_q);
  assign fits  = !trial[REM_W];
  assign over  = (REM_W + 1)'(measured_q) - (REM_W + 1)'(den_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      den_q  <= '0;
      rem_q  <= '0;
      quot_q <= '0;
      zero_q <= 1'b0;
      full_q <= 1'b0;
    end else if (count_q == COUNT_LOAD) begin
      den_q  <= (den_t'(vin_q) << 4) + (den_t'(vin_q) << 2);
      rem_q  <= rem_t'(measured_q);
      quot_q <= '0;
      zero_q <= (vin_q == '0);
    end else if (count_q >= COUNT_FIRST && count_q < COUNT_DONE) begin
      rem_q  <= fits ? trial[REM_W-1:0] : {rem_q[REM_W-2:0], 1'b0};
      quot_q <= {quot_q[DUTY_W-2:0], fits};
      if (count_q == COUNT_FIRST) full_q <= !over[REM_W];
    end
  end

  // REQUEST
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_q <= 1'b0;
      duty_q  <= '0;
    end else begin
      start_q <= (count_q == COUNT_DONE) && !enter && allow_q;
      if (count_q == COUNT_DONE && !enter && allow_q) begin
        if (zero_q) duty_q <= '0;
        else if (full_q) duty_q <= '1;
        else duty_q <= quot_q;
      end
    end
  end

endmodule
