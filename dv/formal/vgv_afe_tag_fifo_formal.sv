// Formal harness of the current-ADC tag queue at four entries.
module vgv_afe_tag_fifo_formal #(
    parameter  int unsigned WIDTH   = 4,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH) + 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push,
    input logic [WIDTH-1:0] push_data,
    input logic             pop,
    input logic             watch       // pick the pushed entry to follow
);

  logic [  WIDTH-1:0] head;
  logic               empty;
  logic               started_q = 1'b0;
  logic               reset_seen_q = 1'b0;
  logic [COUNT_W-1:0] count_q;  // entries pushed and not popped
  logic               tracked_q;  // an entry is being followed
  logic [  WIDTH-1:0] tracked_data_q;
  logic [COUNT_W-1:0] ahead_q;  // entries to leave before it
  logic               tracked_out;

  vgv_afe_tag_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_data),
      .pop      (pop),
      .head     (head),
      .empty    (empty)
  );

  // ENVIRONMENT
  // The request side holds a credit per entry, so it never pushes into a
  // full queue and never retires from an empty one.
  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
    if (count_q == COUNT_W'(DEPTH)) assume (!push);
    if (count_q == '0) assume (!pop);
  end

  // REFERENCE OCCUPANCY AND ONE FOLLOWED ENTRY
  assign tracked_out = tracked_q && pop && (ahead_q == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen_q   <= 1'b1;
      count_q        <= '0;
      tracked_q      <= 1'b0;
      tracked_data_q <= '0;
      ahead_q        <= '0;
    end else begin
      count_q <= count_q + COUNT_W'(push) - COUNT_W'(pop);
      if (tracked_out) begin
        tracked_q <= 1'b0;
      end else if (tracked_q) begin
        if (pop) ahead_q <= ahead_q - 1'b1;
      end else if (push && watch) begin
        tracked_q      <= 1'b1;
        tracked_data_q <= push_data;
        ahead_q        <= count_q - COUNT_W'(pop);
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (reset_seen_q && rst_n) begin
      p_empty : assert (empty == (count_q == '0));
      p_in_order : assert (!tracked_out || (head == tracked_data_q));
    end
  end

endmodule
