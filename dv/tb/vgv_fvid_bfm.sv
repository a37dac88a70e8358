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
    #(half_period_ps * 1ps);
    fvid_clk = 1'b1;
    #(half_period_ps * 1ps);
    fvid_clk = 1'b0;
  endtask

  // Reads one bit that the target drives, sampled just before the rising edge
  task automatic receive_bit(output bit value);
    master_low = 1'b0;
    #(half_period_ps * 1ps);
    value = data;
    fvid_clk = 1'b1;
    #(half_period_ps * 1ps);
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

  // Stops clocking in mid-frame, for the timeout case
  task automatic pause(int nanoseconds);
    master_low = 1'b0;
    #(nanoseconds * 1ns);
  endtask

endmodule
