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
  int high_ps = 20000;  // 25 MHz at even duty
  int low_ps = 20000;
  int setup_ps = 0;  // request data set this long before the rising edge, 0 at the falling edge
  int hold_ps = 0;  // request data held this long after the rising edge, 0 to the falling edge
  int clock_glitch_ps = 0;  // pulse against the clock level in each half
  int clock_glitch_at_ps = -1;  // start of that pulse in the half, -1 for the middle
  int data_glitch_ps = 0;  // pulse against the request data level at every request edge
  int data_glitch_at_ps = 0;  // start of that pulse from the rising edge
  bit abort = 1'b0;  // a reset cut the frame: every step returns at once

  // RECORD
  int frames = 0;
  event parity_edge;  // rising edge of edge 23 at the pin

  logic master_low = 1'b0;
  assign data  = !(master_low || data_oe);
  assign alert = !alert_oe;

  initial fvid_clk = 1'b0;

  task automatic release_bus();
    master_low = 1'b0;
    fvid_clk = 1'b0;
  endtask

  task automatic pass(int picoseconds);
    if (!abort && picoseconds > 0) #(picoseconds * 1ps);
  endtask

  // Half a clock period, with a clock glitch in it when one is set
  task automatic clock_half(int length_ps);
    if (clock_glitch_ps > 0) begin
      int lead_ps = (clock_glitch_at_ps < 0) ? (length_ps - clock_glitch_ps) / 2 : clock_glitch_at_ps;
      pass(lead_ps);
      fvid_clk = !fvid_clk;
      pass(clock_glitch_ps);
      fvid_clk = !fvid_clk;
      pass(length_ps - lead_ps - clock_glitch_ps);
    end else begin
      pass(length_ps);
    end
  endtask

  // One request bit, from the falling edge before it to its own falling edge.
  // The data wire changes at the falling edge, or setup_ps before the rising
  // edge, or to the next bit hold_ps after it. The clock and the data wire run
  // as two timed lanes.
  task automatic send_bit(bit value, bit last, bit first, bit next);
    fork
      begin
        int elapsed_ps = 0;
        if (first || (setup_ps == 0 && hold_ps == 0)) master_low = !value;
        if (setup_ps > 0) begin
          pass(low_ps - setup_ps);
          master_low = !value;
          elapsed_ps = low_ps - setup_ps;
        end
        if (data_glitch_ps > 0) begin
          pass(low_ps + data_glitch_at_ps - elapsed_ps);
          master_low = !master_low;
          pass(data_glitch_ps);
          master_low = !master_low;
          elapsed_ps = low_ps + data_glitch_at_ps + data_glitch_ps;
        end
        if (hold_ps > 0) begin
          pass(low_ps + hold_ps - elapsed_ps);
          master_low = !next;
        end
      end
      begin
        clock_half(low_ps);
        fvid_clk = 1'b1;
        if (last)->parity_edge;
        clock_half(high_ps);
        fvid_clk = 1'b0;
      end
    join
  endtask

  // Reads one bit that the target drives, sampled just before the rising edge
  task automatic receive_bit(output bit value);
    master_low = 1'b0;
    clock_half(low_ps);
    value = data;
    fvid_clk = 1'b1;
    clock_half(high_ps);
    fvid_clk = 1'b0;
  endtask

  task automatic send_bits(logic [63:0] bits, int count);
    for (int k = count - 1; k >= 0; k--)
    send_bit(bits[k], 1'b0, k == count - 1, (k > 0) ? bits[k-1] : 1'b1);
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

  task automatic frame(input logic [1:0] rail, input logic [3:0] command,
                       input logic [15:0] payload, input bit bad_parity,
                       output logic [1:0] code, output logic [15:0] read_data,
                       output bit answer_parity_ok, input int stop_after = 0);
    logic [23:0] request;
    logic [63:0] answer;
    bit turnaround;
    request = {1'b0, rail, command, payload, ^{rail, command, payload} ^ bad_parity};
    for (int k = 23; k >= 0; k--) begin
      if (stop_after > 0 && 23 - k == stop_after) begin
        master_low = 1'b0;
        code = 2'b11;
        read_data = '0;
        answer_parity_ok = 1'b0;
        return;
      end
      send_bit(request[k], k == 0, k == 23, (k > 0) ? request[k-1] : 1'b1);
    end
    master_low = 1'b0;
    receive_bit(turnaround);  // wire released by both sides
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
