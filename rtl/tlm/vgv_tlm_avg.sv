// Block average, peak and valley of one telemetry reading.
module vgv_tlm_avg
  import vgv_tlm_pkg::*;
#(
    parameter int unsigned IN_W   = 16,
    parameter int unsigned OUT_W  = 16,
    parameter int unsigned DROP   = 0,    // low bits dropped from every result
    parameter bit          SIGNED = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input logic               valid,
    input logic [   IN_W-1:0] value,
    input logic [SHIFT_W-1:0] shift,  // window of 2^shift readings
    input logic               clear,  // peak and valley

    output logic [OUT_W-1:0] average_q,
    output logic [OUT_W-1:0] peak_q,
    output logic [OUT_W-1:0] valley_q
);

  localparam int unsigned VAL_W = IN_W + 1;
  localparam int unsigned ACC_W = VAL_W + SHIFT_MAX;  // 2^SHIFT_MAX readings without overflow
  localparam int unsigned COUNT_W = SHIFT_MAX;
  localparam int unsigned RIGHT_W = $clog2(SHIFT_MAX + DROP + 1);  // window shift plus DROP

  typedef logic signed [VAL_W-1:0] val_t;
  typedef logic signed [ACC_W-1:0] acc_t;

  val_t               reading;
  acc_t               sum;
  logic               last;

  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] last_count_q;
  logic [SHIFT_W-1:0] shift_q;  // shift of the running window
  logic [SHIFT_W-1:0] done_shift_q;
  acc_t               acc_q;
  acc_t               total_q;
  logic               done_q;
  val_t               high_q;
  val_t               low_q;
  logic               empty_q;  // no reading since reset or clear
  logic [RIGHT_W-1:0] right;
  logic [  OUT_W-1:0] average;

  assign reading = SIGNED ? val_t'($signed(value)) : val_t'({1'b0, value});

  // WINDOW SUM
  // The end-of-window compare runs on the count alone, beside the add.
  assign sum = acc_q + ACC_W'(reading);
  assign last = count_q == last_count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q      <= '0;
      last_count_q <= '0;
      shift_q      <= '0;
      done_shift_q <= '0;
      acc_q        <= '0;
      total_q      <= '0;
      done_q       <= 1'b0;
    end else begin
      done_q <= valid && last;
      if (valid) begin
        if (last) begin
          total_q      <= sum;
          done_shift_q <= shift_q;
          acc_q        <= '0;
          count_q      <= '0;
          shift_q      <= shift;
          last_count_q <= COUNT_W'((32'd1 << shift) - 32'd1);
        end else begin
          acc_q   <= sum;
          count_q <= count_q + 1'b1;
        end
      end
    end
  end

  // AVERAGE
  // The window shift and DROP are added at RIGHT_W bits, because for Pout they reach 19
  // and a sum at the width of the shift field would wrap.
  assign right   = RIGHT_W'(done_shift_q) + RIGHT_W'(DROP);
  assign average = OUT_W'(total_q >>> right);

  always_ff @(posedge clk) begin
    if (!rst_n) average_q <= '0;
    else if (done_q) average_q <= average;
  end

  // PEAK AND VALLEY
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      high_q  <= '0;
      low_q   <= '0;
      empty_q <= 1'b1;
    end else if (valid && (clear || empty_q)) begin
      high_q  <= reading;
      low_q   <= reading;
      empty_q <= 1'b0;
    end else if (clear) begin
      high_q  <= '0;
      low_q   <= '0;
      empty_q <= 1'b1;
    end else if (valid) begin
      if (reading > high_q) high_q <= reading;
      if (reading < low_q) low_q <= reading;
    end
  end

  assign peak_q   = OUT_W'(high_q >>> DROP);
  assign valley_q = OUT_W'(low_q >>> DROP);

endmodule
