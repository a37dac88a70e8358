// Peak, valley and window average of one telemetry reading.
module vgv_tlm_avg_checker #(
    parameter int unsigned VAL_W = 17,
    parameter int unsigned ACC_W = 32,
    parameter int unsigned DROP  = 0
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    valid,
    input logic                    last,
    input logic                    clear,
    input logic             [14:0] count_q,
    input logic             [ 3:0] done_shift_q,
    input logic                    done_q,
    input logic signed [ACC_W-1:0] total_q,
    input logic signed [VAL_W-1:0] high_q,
    input logic signed [VAL_W-1:0] low_q
);

  logic                    clean_q;  // no clear since the first reading of the window
  logic                    done_clean_q;
  logic signed [ACC_W-1:0] average;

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

  assign average = total_q >>> (done_shift_q + 4'(DROP));

  // ORDER OF PEAK AND VALLEY
  a_peak_above_valley :
  assert property (@(posedge clk) disable iff (!rst_n) high_q >= low_q);

  // AVERAGE INSIDE THE RANGE SEEN
  a_average_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_q && done_clean_q && !clear |->
      (average <= ACC_W'(high_q >>> DROP)) && (average >= ACC_W'(low_q >>> DROP)));

endmodule

bind vgv_tlm_avg vgv_tlm_avg_checker #(
    .VAL_W(VAL_W),
    .ACC_W(ACC_W),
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
    .low_q       (low_q)
);
