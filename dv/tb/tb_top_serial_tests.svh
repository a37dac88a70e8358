// SERIAL-PORT TIMING
localparam int EVENT_I2C_TIMEOUT = 11;
localparam int I2C_TIMEOUT_UNIT = 256;  // cycles per count of I2C_CFG.TIMEOUT
localparam int I2C_SCL_SEEN = 18;  // pin edge of SCL to the target's view of it
localparam int I2C_BIT_LOW = 160;  // SCL low time of the bus model at 1 MHz, cycles

// Cycle of the last falling edge of SCL at the pin
longint scl_fall_cycle = -1;
logic scl_sampled = 1'b1;

always @(posedge clk) begin
  if (scl_sampled && !scl) scl_fall_cycle = ended_cycle();
  scl_sampled = scl;
end

// Cycles in which the target pulls SDA, and in which either alert wire is pulled
longint sda_drive_cycles = 0;
longint serial_alert_cycles = 0;

always @(posedge clk) begin
  if (sda_oe) sda_drive_cycles++;
  if (rst_n && (alert_oe || fvid_alert_oe)) serial_alert_cycles++;
end

// Returns at the rising edge that ends the given cycle
task automatic until_cycle(longint cycle);
  while (ended_cycle() < cycle) @(posedge clk);
endtask

// Cycle in progress. The time is taken as whole picoseconds, because the real
// quotient of ended_cycle() rounds up at a falling edge.
function automatic longint cycle_in_progress();
  longint now_ps = longint'($realtime / 1ps);
  return (now_ps - CLOCK_OFFSET_PS) / CLOCK_PERIOD_PS;
endfunction

// APB access whose first access cycle is the given cycle, set up from the
// falling edge of the cycle before
task automatic apb_in(longint cycle, bit write, logic [11:0] address, logic [31:0] write_data,
                      output logic [31:0] read_data);
  bit error;
  while (cycle_in_progress() < cycle - 1 || clk) @(negedge clk);
  if (cycle_in_progress() != cycle - 1)
    tb_error($sformatf("APB access to 0x%03x planned for cycle %0d is too late", address, cycle));
  apb.transfer(write, address, write_data, 4'hf, read_data, error);
  if (error) tb_error($sformatf("APB access to 0x%03x in cycle %0d refused", address, cycle));
endtask

// Falling SCL edge that began the next low period the bus model stretches
task automatic hang_fall(int hangs_before, output longint cycle);
  wait (i2c.hangs > hangs_before);
  @(posedge clk);
  @(negedge clk);
  cycle = scl_fall_cycle;
endtask

// Extra low time that gives a bit an SCL low period of the given length
function automatic int hang_for(int low_cycles);
  return (low_cycles - I2C_BIT_LOW) * CLOCK_PERIOD_PS / 1000;
endfunction

// The target holds SDA from the first cycle to the timeout, and releases it in the next
task automatic expect_release(longint first, longint taken);
  int gaps = 0;
  until_cycle(first);
  while (ended_cycle() <= taken) begin
    if (!sda_oe) gaps++;
    @(posedge clk);
  end
  if (gaps != 0)
    tb_error($sformatf("sda_oe released for %0d cycles before the timeout in cycle %0d", gaps, taken));
  if (sda_oe) tb_error($sformatf("sda_oe still pulled in cycle %0d, after the timeout", taken + 1));
endtask

task automatic expect_i2c_stat(int timeouts, int pec_errors, string what);
  logic [31:0] data;
  rd(REG_I2C_STAT, data);
  if (data != {16'(timeouts), 16'(pec_errors)})
    tb_error($sformatf("%s: I2C_STAT timeouts %0d PEC errors %0d, expected %0d and %0d", what,
                       data[31:16], data[15:0], timeouts, pec_errors));
endtask

task automatic expect_timeout_event(bit expected, string what);
  logic [31:0] data;
  rd(REG_EVENT, data);
  if (data[EVENT_I2C_TIMEOUT] != expected)
    tb_error($sformatf("%s: EVENT.I2C_TIMEOUT %0d, expected %0d", what, data[EVENT_I2C_TIMEOUT],
                       expected));
  if (data[EVENT_PEC_ERR]) tb_error($sformatf("%s: EVENT.PEC_ERR set", what));
endtask

task automatic clear_timeout_event();
  wr(REG_EVENT, 32'b1 << EVENT_I2C_TIMEOUT);
  expect_timeout_event(1'b0, "after the clear");
endtask

task automatic clear_hang();
  i2c.hang_bits.delete();
  i2c.hang_ns = 0;
  i2c.hang_pulse_ns = 0;
  i2c.keep_going = 1'b0;
endtask

// I2C BUS TIMEOUT
// Bit numbers from the start: a write sends the address + W byte in bits 0 to 8,
// the register address in 9 to 26, D0 to D3 in 27 to 62 (the A of D1 in bit 44)
// and the PEC in 63 to 71. A read's address + R byte is in bits 27 to 35 and D0
// in 36 to 43.
task automatic test_host_i2c_timeout();
  logic [31:0] data, stat, event_word, info_before;
  bit [7:0] acks;
  bit [3:0] read_acks;
  bit pec_ok;
  longint fall, drive_before, write_cycle;
  int hangs_before;
  int timeouts = 0;
  int length = 2 * I2C_TIMEOUT_UNIT;
  configure_plant();
  apply_reset(20);

  // without the target, its fields read 0 and ignore writes
  if (!I2C_EN) begin
    apb.read_expect(REG_BUILD, 32'h0, 32'h8);
    apb.read_expect(REG_I2C_CFG, 32'h0);
    wr(REG_I2C_CFG, 32'hffff_007f);
    apb.read_expect(REG_I2C_CFG, 32'h0);
    @(negedge clk);
    i2c.hold_low(20000);
    i2c.write_register(REG_AFE_VT, 32'h0000_0321, acks);
    if (acks != '0) tb_error($sformatf("I2C acknowledged %b without the target", acks));
    wr(REG_EVENT, 32'b11 << EVENT_PEC_ERR);
    apb.read_expect(REG_EVENT, 32'h0, 32'b11 << EVENT_PEC_ERR);
    apb.read_expect(REG_I2C_STAT, 32'h0);
    apb.read_expect(REG_AFE_VT, 32'd3200);
    if (serial_alert_cycles != 0) tb_error("an alert wire was pulled");
    return;
  end

  apb.read_expect(REG_I2C_CFG, (32'd31250 << 16) | 32'h60);
  expect_i2c_stat(0, 0, "after reset");
  expect_timeout_event(1'b0, "after reset");
  wr(REG_I2C_CFG, (32'd2 << 16) | 32'h60);
  i2c_write(REG_AFE_VT, 32'h0000_0055, 1'b1);

  // Hung in a read while the target sends a 0 (bit 7 of D0). The master then
  // carries on without a start and must get nothing back.
  i2c.hang_bits = '{36};
  i2c.hang_ns = hang_for(length + 100);
  i2c.keep_going = 1'b1;
  hangs_before = i2c.hangs;
  fork
    i2c.read_register(REG_AFE_VT, data, read_acks, pec_ok);
    begin
      hang_fall(hangs_before, fall);
      fork
        expect_release(fall + I2C_SCL_SEEN + 1, fall + I2C_SCL_SEEN + length);
        apb_in(fall + I2C_SCL_SEEN + 1 + length, 1'b0, REG_I2C_STAT, '0, stat);
      join
      drive_before = sda_drive_cycles;
    end
  join
  timeouts++;
  if (stat[31:16] != 16'd0) tb_error("I2C_STAT.TIMEOUTS counted in n+19+L");
  if (read_acks != 4'hf) tb_error($sformatf("read before the hang acknowledged %b", read_acks));
  if (data != '1) tb_error($sformatf("target sent 0x%08x after the timeout", data));
  if (sda_drive_cycles != drive_before) tb_error("target pulled SDA after the timeout");
  expect_i2c_stat(timeouts, 0, "after the read hang");
  expect_timeout_event(1'b1, "after the read hang");
  wr(REG_EVENT, 32'h0);
  expect_timeout_event(1'b1, "after writing 0");
  clear_timeout_event();
  clear_hang();
  i2c_read_expect(REG_AFE_VT, 32'h0000_0055);

  // Hung in a write while the target sends the A of D1, with SCL pulses that the
  // filter removes. The write is dropped without a PEC error.
  rd(REG_ERR_INFO, info_before);
  i2c.hang_bits = '{44};
  i2c.hang_ns = hang_for(length + 100);
  i2c.hang_pulse_ns = 46;
  i2c.keep_going = 1'b1;
  hangs_before = i2c.hangs;
  fork
    i2c.write_register(REG_AFE_VT, 32'h0000_0999, acks);
    begin
      hang_fall(hangs_before, fall);
      fork
        expect_release(fall + I2C_SCL_SEEN + 1, fall + I2C_SCL_SEEN + length);
        apb_in(fall + I2C_SCL_SEEN + 1 + length, 1'b0, REG_EVENT, '0, event_word);
      join
    end
  join
  timeouts++;
  clear_hang();
  if (event_word[EVENT_I2C_TIMEOUT]) tb_error("EVENT.I2C_TIMEOUT set in n+19+L");
  if (acks != 8'b0000_1111) tb_error($sformatf("write hung in D1 acknowledged %b", acks));
  apb.read_expect(REG_AFE_VT, 32'h0000_0055);
  apb.read_expect(REG_ERR_INFO, info_before);
  expect_i2c_stat(timeouts, 0, "after the write hang");
  expect_timeout_event(1'b1, "after the write hang");
  clear_timeout_event();
  i2c_write(REG_AFE_VT, 32'h0000_0666, 1'b1);
  apb.read_expect(REG_AFE_VT, 32'h0000_0666);

  // Two stretched bits in a row, each 4 cycles short of the timeout: the count
  // restarts with every high SCL, so both transfers complete.
  i2c.hang_bits = '{36, 37};
  i2c.hang_ns = hang_for(length - 4);
  i2c_read_expect(REG_AFE_VT, 32'h0000_0666);
  i2c.hang_bits = '{43, 44};
  i2c_write(REG_AFE_VT, 32'h0000_0777, 1'b1);
  clear_hang();
  apb.read_expect(REG_AFE_VT, 32'h0000_0777);
  expect_i2c_stat(timeouts, 0, "after the short hangs");
  expect_timeout_event(1'b0, "after the short hangs");

  // SCL low on an idle bus counts as well
  @(negedge clk);
  hangs_before = i2c.hangs;
  fork
    i2c.hold_low((length + 100) * CLOCK_PERIOD_PS / 1000);
    begin
      hang_fall(hangs_before, fall);
      apb_in(fall + I2C_SCL_SEEN + 2 + length, 1'b0, REG_EVENT, '0, event_word);
    end
  join
  timeouts++;
  if (!event_word[EVENT_I2C_TIMEOUT]) tb_error("EVENT.I2C_TIMEOUT not set in n+20+L on an idle bus");
  expect_i2c_stat(timeouts, 0, "after the idle hang");
  clear_timeout_event();

  // One timeout in a low period of more than three lengths, taken in the A of
  // the address byte. A shorter TIMEOUT written after it takes no second one.
  i2c.hang_bits = '{8};
  i2c.hang_ns = hang_for(3 * length + 100);
  i2c.keep_going = 1'b1;
  hangs_before = i2c.hangs;
  fork
    i2c.write_register(REG_AFE_VT, 32'h0000_0888, acks);
    begin
      hang_fall(hangs_before, fall);
      apb_in(fall + I2C_SCL_SEEN + 2 + length, 1'b0, REG_I2C_STAT, '0, stat);
      apb_in(fall + I2C_SCL_SEEN + 2 * length, 1'b1, REG_I2C_CFG, (32'd1 << 16) | 32'h60, data);
    end
  join
  timeouts++;
  clear_hang();
  wr(REG_I2C_CFG, (32'd2 << 16) | 32'h60);
  if (stat[31:16] != 16'(timeouts)) tb_error($sformatf("I2C_STAT.TIMEOUTS %0d in n+20+L", stat[31:16]));
  if (acks != 8'h00) tb_error($sformatf("write hung in its address acknowledged %b", acks));
  apb.read_expect(REG_AFE_VT, 32'h0000_0777);
  expect_i2c_stat(timeouts, 0, "after the long hang");
  clear_timeout_event();

  // Hung in the A of the PEC byte. The write was made when the PEC byte came
  // in, so it stays, and the master reads the released wire as N.
  i2c.hang_bits = '{71};
  i2c.hang_ns = hang_for(length + 100);
  i2c.write_register(REG_AFE_VT, 32'h0000_0789, acks);
  timeouts++;
  clear_hang();
  if (acks != 8'b0111_1111) tb_error($sformatf("write hung in its PEC A acknowledged %b", acks));
  apb.read_expect(REG_AFE_VT, 32'h0000_0789);
  expect_i2c_stat(timeouts, 0, "after the hang in the PEC A");
  expect_timeout_event(1'b1, "after the hang in the PEC A");
  clear_timeout_event();
  i2c_write(REG_AFE_VT, 32'h0000_0777, 1'b1);

  // TIMEOUT at 0 lets the read hang. A new TIMEOUT written in cycle w, shorter
  // than the low period so far, takes the timeout in w+1.
  wr(REG_I2C_CFG, 32'h60);
  i2c.hang_bits = '{36};
  i2c.hang_ns = hang_for(4 * length);
  i2c.keep_going = 1'b1;
  hangs_before = i2c.hangs;
  fork
    i2c.read_register(REG_AFE_VT, data, read_acks, pec_ok);
    begin
      hang_fall(hangs_before, fall);
      write_cycle = fall + I2C_SCL_SEEN + 2 * length;
      fork
        expect_release(fall + I2C_SCL_SEEN + 1, write_cycle + 1);
        begin
          apb_in(write_cycle, 1'b1, REG_I2C_CFG, (32'd2 << 16) | 32'h60, stat);
          apb_in(write_cycle + 3, 1'b0, REG_EVENT, '0, event_word);
        end
      join
      drive_before = sda_drive_cycles;
    end
  join
  timeouts++;
  clear_hang();
  if (!event_word[EVENT_I2C_TIMEOUT]) tb_error("EVENT.I2C_TIMEOUT not set in w+3");
  if (data != '1) tb_error($sformatf("target sent 0x%08x after the timeout", data));
  if (sda_drive_cycles != drive_before) tb_error("target pulled SDA after the timeout");
  expect_i2c_stat(timeouts, 0, "after the late TIMEOUT write");
  clear_timeout_event();
  i2c_read_expect(REG_AFE_VT, 32'h0000_0777);

  // Reset in a low period restarts the count. TIMEOUT is back at its reset
  // value, so it is set again at once.
  @(negedge clk);
  hangs_before = i2c.hangs;
  fork
    i2c.hold_low((3 * length + 200) * CLOCK_PERIOD_PS / 1000);
    begin
      hang_fall(hangs_before, fall);
      until_cycle(fall + 3 * length / 4);
      rst_n <= 1'b0;
      cycles(20);
      rst_n <= 1'b1;
      @(posedge clk);
      @(negedge clk);
      wr(REG_I2C_CFG, (32'd2 << 16) | 32'h60);
      apb_in(reset_end_cycle + length / 2, 1'b0, REG_EVENT, '0, event_word);
      if (event_word[EVENT_I2C_TIMEOUT]) tb_error("timeout taken half a length after reset");
      apb_in(reset_end_cycle + I2C_SCL_SEEN + length + 24, 1'b0, REG_EVENT, '0, event_word);
      if (!event_word[EVENT_I2C_TIMEOUT]) tb_error("no timeout one length after reset");
    end
  join
  expect_i2c_stat(1, 0, "after the reset in a hang");

  // a correct transfer at the end
  i2c_write(REG_AFE_VT, 32'h0000_0abc, 1'b1);
  i2c_read_expect(REG_AFE_VT, 32'h0000_0abc);
  expect_i2c_stat(1, 0, "at the end");
  if (serial_alert_cycles != 0) tb_error("a bus timeout pulled an alert wire");
endtask

// FAST-VID FILTER AND CLOCK DUTY
// Target set over fast-VID, then read back as DAC.VREF once the ramp ends
task automatic fvid_target_check(int target, string what);
  logic [15:0] data;
  logic [31:0] status;
  int polls = 0;
  @(negedge clk);
  fvid_frame(0, 1, 16'(target), FVID_ACK, data);
  apb.read_expect(rail_reg(0, R_TARGET), 32'(target));
  do begin
    run_us(1.0);
    rd(rail_reg(0, R_STATUS), status);
    polls++;
  end while (status[STATUS_RAMP_BUSY] && polls < 50);
  @(negedge clk);
  fvid_frame(0, 5, 16'd3, FVID_ACK, data);
  if (int'(data) != target)
    tb_error($sformatf("%s: READ_TELEMETRY VREF %0d, expected %0d", what, data, target));
endtask

task automatic fvid_shape(int high_ps, int low_ps, int clock_glitch_ps = 0,
                          int data_glitch_ps = 0, int data_glitch_at_ps = 0, int setup_ps = 0,
                          int hold_ps = 0);
  fvid.high_ps = high_ps;
  fvid.low_ps = low_ps;
  fvid.clock_glitch_ps = clock_glitch_ps;
  fvid.data_glitch_ps = data_glitch_ps;
  fvid.data_glitch_at_ps = data_glitch_at_ps;
  fvid.setup_ps = setup_ps;
  fvid.hold_ps = hold_ps;
endtask

task automatic test_host_fvid_filter();
  bring_up();
  order_enable = rail_used;
  run_us(20.0);

  // 25 MHz at 40 and 60% duty, and data setup and hold of 6.25 ns
  fvid_shape(16000, 24000);
  fvid_target_check(1620, "40% duty");
  fvid_shape(24000, 16000);
  fvid_target_check(1600, "60% duty");
  fvid_shape(20000, 20000, 0, 0, 0, 6250);
  fvid_target_check(1610, "6.25 ns setup");
  fvid_shape(20000, 20000, 0, 0, 0, 0, 6250);
  fvid_target_check(1620, "6.25 ns hold");

  // Pulses of 2 cycles (6.25 ns), the widest that is always removed. Clock
  // pulses go in the middle of every half period of a 30 ns half, which leaves
  // at least 3 cycles on each side. Data pulses cross every request edge, end
  // 1 ns before it or start 1 ns after it.
  fvid_shape(30000, 30000, 6250);
  fvid_target_check(1630, "clock glitches");
  fvid_shape(20000, 20000, 0, 6250, -3125);
  fvid_target_check(1610, "data glitches across the edge");
  fvid_shape(20000, 20000, 0, 6250, -7250);
  fvid_target_check(1625, "data glitches before the edge");
  fvid_shape(20000, 20000, 0, 6250, 1000);
  fvid_target_check(1605, "data glitches after the edge");
  fvid_shape(30000, 30000, 6250, 6250, -3125);
  fvid_target_check(1615, "clock and data glitches");

  // Clock pulses of 9.4 ns, the narrowest that always passes, at a 40 ns period.
  // The high or low time is under the host's 16 ns on purpose, so every edge of
  // the frame rests on the filter passing the pulse. Data changes 20 ns from
  // the edge on both sides.
  fvid_shape(9400, 30600, 0, 0, 0, 20000);
  fvid_target_check(1635, "9.4 ns high pulses");
  fvid_shape(30600, 9400, 0, 0, 0, 0, 20000);
  fvid_target_check(1600, "9.4 ns low pulses");

  fvid_shape(20000, 20000);
  expect_fvid_stat(22, 0, "after the filter frames");
endtask

`VGV_TEST(host_i2c_timeout)
`VGV_TEST(host_fvid_filter)
