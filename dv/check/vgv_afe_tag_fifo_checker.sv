// Occupancy and order of the current-ADC tag queue against a model queue.
module vgv_afe_tag_fifo_checker #(
    parameter int unsigned WIDTH = 4,
    parameter int unsigned DEPTH = 16
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push,
    input logic [WIDTH-1:0] push_data,
    input logic             pop,
    input logic [WIDTH-1:0] head,
    input logic             empty
);

  logic [WIDTH-1:0] model_q[$];
  int               held;
  logic [WIDTH-1:0] front;

  always_comb begin
    held  = model_q.size();
    front = (held != 0) ? model_q[0] : '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_q.delete();
    end else begin
      if (pop && (held != 0)) void'(model_q.pop_front());
      if (push) model_q.push_back(push_data);
    end
  end

  // OCCUPANCY
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> held < DEPTH)
  else $error("tag pushed into a full queue");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> held != 0)
  else $error("tag popped from an empty queue");

  a_empty :
  assert property (@(posedge clk) disable iff (!rst_n) empty == (held == 0))
  else $error("empty flag disagrees with %0d tags held", held);

  // ORDER
  a_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) pop && (held != 0) |-> head == front)
  else $error("tag %0h popped where %0h was due", head, front);

endmodule

bind vgv_afe_tag_fifo vgv_afe_tag_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (push),
    .push_data(push_data),
    .pop      (pop),
    .head     (head),
    .empty    (empty)
);
