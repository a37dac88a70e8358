// Peak, valley and window average of one telemetry reading.
module vgv_tlm_avg_checker
  import vgv_tlm_pkg::*;
#(
    parameter int unsigned VAL_W = 17,
    parameter int unsigned ACC_W = 32,
    parameter int unsigned OUT_W = 16,
    parameter int unsigned DROP  = 0
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        valid,
    input logic                        last,
    input logic                        clear,
    input logic        [SHIFT_MAX-1:0] count_q,
    input logic        [  SHIFT_W-1:0] done_shift_q,
    input logic                        done_q,
    input logic signed [    ACC_W-1:0] total_q,
    input logic signed [    VAL_W-1:0] high_q,
    input logic signed [    VAL_W-1:0] low_q,
    input logic        [    OUT_W-1:0] average_q
);

  logic                    clean_q;  // no clear since the first reading of the window
  logic                    done_clean_q;
  logic signed [ACC_W-1:0] average;
  logic        [OUT_W-1:0] shown_q;  // average expected at the output

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clean_q      <= 1'b0;
      done_clean_q <= 1'b0;
    end else begin
      if (valid && count_q == '0) clean_q <= 1'b1;
      else if (clear) clean_q <= 1'b0;
      if (valid && last) done_clean_q <= (clean_q || count_q == '0) && !(clear && count_q != '0);
    end
  end

  // Window shift and DROP as integers
  assign average = total_q >>> (int'(done_shift_q) + int'(DROP));

  always_ff @(posedge clk) begin
    if (!rst_n) shown_q <= '0;
    else if (done_q) shown_q <= OUT_W'(average);
  end

  // ORDER OF PEAK AND VALLEY
  a_peak_above_valley :
  assert property (@(posedge clk) disable iff (!rst_n) high_q >= low_q);

  // AVERAGE INSIDE THE RANGE SEEN
  a_average_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_q && done_clean_q && !clear |->
      (average <= ACC_W'(high_q >>> DROP)) && (average >= ACC_W'(low_q >>> DROP)));

  // OUTPUT IS THE WINDOW TOTAL SHIFTED
  a_average_shown :
  assert property (@(posedge clk) disable iff (!rst_n) average_q == shown_q);

endmodule

bind vgv_tlm_avg vgv_tlm_avg_checker #(
    .VAL_W(VAL_W),
    .ACC_W(ACC_W),
    .OUT_W(OUT_W),
    .DROP (DROP)
) u_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .valid       (valid),
    .last        (last),
    .clear       (clear),
    .count_q     (count_q),
    .done_shift_q(done_shift_q),
    .done_q      (done_q),
    .total_q     (total_q),
    .high_q      (high_q),
    .low_q       (low_q),
    .average_q   (average_q)
);
