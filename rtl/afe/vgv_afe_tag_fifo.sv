// Channel tags of current-ADC requests that await their results.
module vgv_afe_tag_fifo #(
    parameter  int unsigned WIDTH   = 4,
    parameter  int unsigned DEPTH   = 16,
    localparam int unsigned PTR_W   = $clog2(DEPTH),
    localparam int unsigned COUNT_W = PTR_W + 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             push,
    input  logic [WIDTH-1:0] push_data,
    input  logic             pop,
    output logic [WIDTH-1:0] head,
    output logic             empty
);

  logic [  WIDTH-1:0] store_q  [DEPTH];  // data only, not reset
  logic [  PTR_W-1:0] wr_ptr_q;
  logic [  PTR_W-1:0] rd_ptr_q;
  logic [COUNT_W-1:0] count;

  assign head  = store_q[rd_ptr_q];
  assign empty = (count == '0);

  always_ff @(posedge clk) begin
    if (push) store_q[wr_ptr_q] <= push_data;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count    <= '0;
    end else begin
      if (push) wr_ptr_q <= wr_ptr_q + 1'b1;
      if (pop) rd_ptr_q <= rd_ptr_q + 1'b1;
      count <= count + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

endmodule
