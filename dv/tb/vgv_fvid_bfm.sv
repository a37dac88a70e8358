module vgv_fvid_bfm
  import vgv_tb_pkg::*;
(
    output logic fvid_clk,
    output logic data,  // wire level, pulled up, low while either side pulls it
    input  logic data_oe,
    input  logic alert_oe,
    output logic alert  // alert wire level, pulled up
);

  // KNOBS
  int half_period_ps = 20000;  // 25 MHz
  bit abort = 1'b0;  // a reset cut the frame: every step returns at once

  // RECORD
  int frames = 0;

  logic master_low = 1'b0;
  assign data  = !(master_low || data_oe);
  assign alert = !alert_oe;

  initial fvid_clk = 1'b0;

  task automatic release_bus();
    master_low = 1'b0;
    fvid_clk = 1'b0;
  endtask

  // The master changes data after the falling edge and the target samples
  // at the rising edge.
  task automatic send_bit(bit value);
    master_low = !value;
    if (!abort) #(half_period_ps * 1ps);
    fvid_clk = 1'b1;
    if (!abort) #(half_period_ps * 1ps);
    fvid_clk = 1'b0;
  endtask

  // Reads one bit that the target drives, sampled just before the rising edge
  task automatic receive_bit(output bit value);
    master_low = 1'b0;
    if (!abort) #(half_period_ps * 1ps);
    value = data;
    fvid_clk = 1'b1;
    if (!abort) #(half_period_ps * 1ps);
    fvid_clk = 1'b0;
  endtask

  task automatic send_bits(logic [63:0] bits, int count);
    for (int k = count - 1; k >= 0; k--) send_bit(bits[k]);
    master_low = 1'b0;
  endtask

  task automatic receive_bits(int count, output logic [63:0] bits);
    bit value;
    bits = '0;
    for (int k = count - 1; k >= 0; k--) begin
      receive_bit(value);
      bits[k] = value;
    end
  endtask

  // One frame: start bit, rail, command, payload and even parity, the
  // turnaround, then the answer. Bit 23 is flipped when bad_parity is set.
  // stop_after cuts the frame after that many edges (0 sends it whole).
  event parity_edge;  // rising edge of edge 23 at the pin

  task automatic frame(input logic [1:0] rail, input logic [3:0] command,
                       input logic [15:0] payload, input bit bad_parity,
                       output logic [1:0] code, output logic [15:0] read_data,
                       output bit answer_parity_ok, input int stop_after = 0);
    logic [23:0] request;
    logic [63:0] answer;
    request = {1'b0, rail, command, payload, ^{rail, command, payload} ^ bad_parity};
    for (int k = 23; k >= 0; k--) begin
      if (stop_after > 0 && 23 - k == stop_after) begin
        master_low = 1'b0;
        code = 2'b11;
        read_data = '0;
        answer_parity_ok = 1'b0;
        return;
      end
      master_low = !request[k];
      if (!abort) #(half_period_ps * 1ps);
      fvid_clk = 1'b1;
      if (k == 0) ->parity_edge;
      if (!abort) #(half_period_ps * 1ps);
      fvid_clk = 1'b0;
    end
    send_bit(1'b1);  // turnaround, wire released
    receive_bits(19, answer);
    code = answer[18:17];
    read_data = answer[16:1];
    answer_parity_ok = (^answer[18:0]) == 1'b0;
    frames++;
  endtask

  // Stops clocking in mid-frame, for the timeout case
  task automatic pause(int nanoseconds);
    master_low = 1'b0;
    #(nanoseconds * 1ns);
  endtask

endmodule
