module vgv_i2c_bfm
  import vgv_tb_pkg::*;
(
    output logic scl,
    output logic sda,    // wire level, pulled up, low while either side pulls it
    input  logic sda_oe
);

  // KNOBS
  int half_period_ns = 500;  // 1 MHz
  logic [6:0] target_address = 7'h60;
  bit data_msb_first = 1'b0;  // D0 first
  bit address_msb_first = 1'b1;  // register address high byte first
  logic [7:0] pec_xor = 8'h00;  // corrupts the PEC that write_register sends
  bit abort = 1'b0;  // a reset cut the transfer: every step returns at once
  int glitch_ns = 0;  // pulse on each wire inside every bit, 0 for none
  int hang_bits[$];  // bits, counted from the start, whose low phase is stretched
  int hang_ns = 0;  // extra SCL low time of each of those bits
  int hang_pulse_ns = 0;  // SCL high pulse once per microsecond of a hang, 0 for none
  bit keep_going = 1'b0;  // a write sends every byte after an N

  // RECORD
  int transactions = 0;
  int nacks = 0;
  bit last_pec_acked = 1'b0;
  int bits_sent = 0;  // since the last start
  int hangs = 0;  // times the master has stopped with SCL low

  logic master_low = 1'b0;
  event last_bit_edge;  // rising SCL of the last bit of a write's PEC or a read's address + R
  bit mark_byte = 1'b0;
  assign sda = !(master_low || sda_oe);

  initial scl = 1'b1;

  // CRC-8, x^8 + x^2 + x + 1, bit by bit, initial value 0, no reflection
  function automatic logic [7:0] crc8_byte(logic [7:0] crc, logic [7:0] data);
    logic [7:0] value = crc ^ data;
    for (int bit_index = 0; bit_index < 8; bit_index++)
    value = value[7] ? ((value << 1) ^ 8'h07) : (value << 1);
    return value;
  endfunction

  function automatic logic [7:0] crc8(logic [7:0] bytes[$]);
    logic [7:0] crc = 8'h00;
    foreach (bytes[k]) crc = crc8_byte(crc, bytes[k]);
    return crc;
  endfunction

  // BUS TIMING
  task automatic quarter();
    if (!abort) #(half_period_ns * 500ps);
  endtask

  task automatic release_bus();
    master_low = 1'b0;
    scl = 1'b1;
  endtask

  bit start_at_once = 1'b0;  // the bus is known idle, pull SDA without a wait

  task automatic start();
    bits_sent = 0;
    if (!start_at_once) begin
      master_low = 1'b0;
      quarter();
      scl = 1'b1;
      quarter();
    end
    master_low = 1'b1;
    quarter();
    scl = 1'b0;
    quarter();
  endtask

  // Repeated start from the low phase of SCL after an acknowledge
  task automatic repeated_start();
    master_low = 1'b0;
    quarter();
    scl = 1'b1;
    quarter();
    master_low = 1'b1;
    quarter();
    scl = 1'b0;
    quarter();
  endtask

  task automatic stop();
    master_low = 1'b1;
    quarter();
    scl = 1'b1;
    quarter();
    master_low = 1'b0;
    quarter();
    quarter();
  endtask

  // Quarter with a pulse of glitch_ns on one wire, starting halfway in
  task automatic glitch_quarter(bit on_clock);
    int lead_ps = half_period_ns * 250;
    if (abort) return;
    #(lead_ps * 1ps);
    if (on_clock) scl = !scl;
    else master_low = !master_low;
    #(glitch_ns * 1ns);
    if (on_clock) scl = !scl;
    else master_low = !master_low;
    #((half_period_ns * 500 - lead_ps - glitch_ns * 1000) * 1ps);
  endtask

  // Master holds SCL low, the pulses being short enough for the filter to remove
  task automatic hang();
    int left_ns = hang_ns;
    hangs++;
    while (left_ns > 0 && !abort) begin
      int step_ns = (left_ns < 1000) ? left_ns : 1000;
      if (hang_pulse_ns > 0 && step_ns == 1000) begin
        #((1000 - hang_pulse_ns) * 1ns);
        scl = 1'b1;
        #(hang_pulse_ns * 1ns);
        scl = 1'b0;
      end else begin
        #(step_ns * 1ns);
      end
      left_ns -= step_ns;
    end
  endtask

  // SCL low on an idle bus, with no start
  task automatic hold_low(int nanoseconds);
    master_low = 1'b0;
    scl = 1'b0;
    hangs++;
    #(nanoseconds * 1ns);
    scl = 1'b1;
  endtask

  // One bit: data set in the low phase, sampled in the middle of the high phase.
  // With glitch_ns set, SCL pulses high in the low phase after the data change and
  // SDA flips in the high phase after the sample, which would read as an extra bit
  // and as a start or stop if the target took them.
  task automatic clock_bit(input bit value, output bit seen, input bit mark = 1'b0);
    master_low = !value;
    foreach (hang_bits[k]) if (hang_bits[k] == bits_sent) hang();
    bits_sent++;
    if (glitch_ns > 0) glitch_quarter(1'b1);
    else quarter();
    scl = 1'b1;
    if (mark)->last_bit_edge;
    quarter();
    seen = sda;
    if (glitch_ns > 0) glitch_quarter(1'b0);
    else quarter();
    scl = 1'b0;
    quarter();
  endtask

  task automatic write_byte(input logic [7:0] data, output bit acked);
    bit seen;
    for (int k = 7; k >= 0; k--) begin
      clock_bit(data[k], seen, mark_byte && k == 0);
      if (!abort && seen != data[k])
        tb_error($sformatf("I2C: SDA pulled low while the master sent bit %0d", k));
    end
    clock_bit(1'b1, seen);
    acked = !seen;
    if (!acked) nacks++;
  endtask

  task automatic read_byte(input bit send_ack, output logic [7:0] data);
    bit seen;
    for (int k = 7; k >= 0; k--) begin
      clock_bit(1'b1, seen);
      data[k] = seen;
    end
    clock_bit(!send_ack, seen);
  endtask

  // Glitch shorter than the filter on one wire while the bus idles
  task automatic glitch(bit on_clock, int width_ns);
    if (on_clock) begin
      scl = 1'b0;
      #(width_ns * 1ns);
      scl = 1'b1;
    end else begin
      master_low = 1'b1;
      #(width_ns * 1ns);
      master_low = 1'b0;
    end
  endtask

  // TRANSACTIONS
  function automatic void address_bytes(logic [15:0] address, output logic [7:0] first,
                                        output logic [7:0] second);
    logic [15:0] word = address;
    first  = address_msb_first ? word[15:8] : word[7:0];
    second = address_msb_first ? word[7:0] : word[15:8];
  endfunction

  function automatic logic [7:0] data_byte(logic [31:0] data, int index);
    return data_msb_first ? data[31-8*index-:8] : data[8*index+:8];
  endfunction

  // Register write; acks[k] is the acknowledge of byte k (target address,
  // two address bytes, four data bytes, PEC). A PEC of -1 sends the right one,
  // and a device of -1 sends target_address. The defaults are integers, because
  // a two-state simulator turns an X default into 0 or a random value. Without
  // send_pec the stop follows D3.
  task automatic write_register(input logic [15:0] address, input logic [31:0] data,
                                output bit [7:0] acks, input int pec = -1, input int device = -1,
                                input bit send_pec = 1'b1);
    logic [7:0] bytes[$];
    logic [7:0] first, second;
    logic [6:0] chosen = (device < 0) ? target_address : 7'(device);
    bit acked;
    address_bytes(address, first, second);
    bytes.push_back({chosen, 1'b0});
    bytes.push_back(first);
    bytes.push_back(second);
    for (int k = 0; k < 4; k++) bytes.push_back(data_byte(data, k));
    if (send_pec) bytes.push_back((pec < 0) ? crc8(bytes) ^ pec_xor : 8'(pec));
    acks = '0;
    start();
    foreach (bytes[k]) begin
      mark_byte = (k == 7);
      write_byte(bytes[k], acked);
      mark_byte = 1'b0;
      acks[k]   = acked;
      if (!acked && !keep_going) break;
    end
    stop();
    last_pec_acked = acks[7];
    transactions++;
  endtask

  // Register read; pec_ok compares the target's PEC with our own CRC. Without
  // read_pec the master answers D3 with N and stops, and pec_ok stays 0.
  task automatic read_register(input logic [15:0] address, output logic [31:0] data,
                               output bit [3:0] acks, output bit pec_ok, input int device = -1,
                               input bit read_pec = 1'b1);
    logic [7:0] bytes[$];
    logic [7:0] first, second;
    logic [7:0] received;
    logic [7:0] pec;
    logic [6:0] chosen = (device < 0) ? target_address : 7'(device);
    bit acked;
    address_bytes(address, first, second);
    bytes.push_back({chosen, 1'b0});
    bytes.push_back(first);
    bytes.push_back(second);
    acks   = '0;
    data   = '0;
    pec_ok = 1'b0;
    start();
    for (int k = 0; k < 3; k++) begin
      write_byte(bytes[k], acked);
      acks[k] = acked;
      if (!acked) begin
        stop();
        transactions++;
        return;
      end
    end
    repeated_start();
    bytes.push_back({chosen, 1'b1});
    mark_byte = 1'b1;
    write_byte(bytes[3], acked);
    mark_byte = 1'b0;
    acks[3] = acked;
    if (!acked) begin
      stop();
      transactions++;
      return;
    end
    for (int k = 0; k < 4; k++) begin
      read_byte(k < 3 || read_pec, received);
      bytes.push_back(received);
      if (data_msb_first) data[31-8*k-:8] = received;
      else data[8*k+:8] = received;
    end
    if (read_pec) begin
      read_byte(1'b0, pec);
      pec_ok = (pec == crc8(bytes));
    end
    stop();
    transactions++;
  endtask

endmodule
