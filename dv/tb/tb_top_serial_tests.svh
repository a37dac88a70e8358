// SERIAL-PORT TIMING
localparam int EVENT_I2C_TIMEOUT = 11;
localparam int I2C_TIMEOUT_UNIT = 256;  // cycles per count of I2C_CFG.TIMEOUT
localparam int I2C_SCL_SEEN = 18;  // pin edge of SCL to the target's view of it
localparam int I2C_SDA_HOLD = 100;  // SCL fall at the pin to the sda_oe change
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
        expect_release(fall + I2C_SDA_HOLD, fall + I2C_SCL_SEEN + length);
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
        expect_release(fall + I2C_SDA_HOLD, fall + I2C_SCL_SEEN + length);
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
        expect_release(fall + I2C_SDA_HOLD, write_cycle + 1);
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
                          int hold_ps = 0, int clock_glitch_at_ps = -1);
  fvid.high_ps = high_ps;
  fvid.low_ps = low_ps;
  fvid.clock_glitch_ps = clock_glitch_ps;
  fvid.clock_glitch_at_ps = clock_glitch_at_ps;
  fvid.data_glitch_ps = data_glitch_ps;
  fvid.data_glitch_at_ps = data_glitch_at_ps;
  fvid.setup_ps = setup_ps;
  fvid.hold_ps = hold_ps;
endtask

task automatic test_host_fvid_filter();
  int short_half_at[4] = '{100, 350, 9400, 9650};  // pulse start from the opening edge, ps
  int short_half_targets[4] = '{1621, 1610, 1637, 1594};  // low bits differ frame to frame
  int short_frames = 0;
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

  // Pulses of 6.25 ns inside the 16 ns half of a 25 MHz clock at 40% and 60% duty.
  // Each must leave 9.4 ns of the level on one side, so it starts at most 0.35 ns
  // after the edge that opens the half or ends at most 0.35 ns before the edge that
  // closes it. At 350 and 9400 ps from the opening edge exactly 9.4 ns remain. The
  // clock pulse sits at the same place in the other half too, where it leaves more,
  // and the data pulse only in the 16 ns half.
  foreach (short_half_at[k]) begin
    for (int duty = 0; duty < 2; duty++) begin
      for (int wires = 1; wires <= 3; wires++) begin
        automatic int high = (duty == 0) ? 16000 : 24000;
        automatic int low = 40000 - high;
        automatic int data_at = (duty == 0) ? short_half_at[k] : short_half_at[k] - low;
        automatic string what = $sformatf("%0d%% duty, %s pulses at %0d ps in the 16 ns half",
                                          (duty == 0) ? 40 : 60,
                                          (wires == 1) ? "clock" : (wires == 2) ? "data" : "clock and data",
                                          short_half_at[k]);
        fvid_shape(high, low, wires[0] ? 6250 : 0, wires[1] ? 6250 : 0, data_at, 0, 0,
                   short_half_at[k]);
        fvid_target_check(short_half_targets[short_frames % 4], what);
        short_frames++;
      end
    end
  end

  fvid_shape(20000, 20000);
  expect_fvid_stat(22 + 2 * short_frames, 0, "after the filter frames");
endtask

// TELEMETRY WINDOWS SET FROM THE HOST
// Every average is a block average of its window, so it lies between the valley and the
// peak since reset. A shift change takes effect when the running window ends, so this
// holds through a change in mid-window as well. The windows are shortened inside a
// running window of 2^12 readings, lengthened inside one of 4, and then run at 2^15,
// the longest, for two windows. Each average is read before the peak and valley.
task automatic tlm_window_poll(int polls, real spacing_us, string what);
  logic [31:0] vi, pout, vpeak, ipeak, ppeak, pvalley;
  logic [15:0] vout, vout_peak, vout_valley;
  logic signed [15:0] iout, iout_peak, iout_valley;
  logic signed [23:0] power, power_peak, power_valley;
  int bad = 0;
  repeat (polls) begin
    run_us(spacing_us);
    for (int r = 0; r < NUM_RAILS; r++) begin
      if (!rail_used[r]) continue;
      rd(rail_reg(r, R_TLM_VI), vi);
      rd(rail_reg(r, R_TLM_POUT), pout);
      rd(rail_reg(r, R_TLM_VPEAK), vpeak);
      rd(rail_reg(r, R_TLM_IPEAK), ipeak);
      rd(rail_reg(r, R_TLM_PPEAK), ppeak);
      rd(rail_reg(r, R_TLM_PVALLEY), pvalley);
      {iout, vout} = vi;
      {vout_valley, vout_peak} = vpeak;
      {iout_valley, iout_peak} = ipeak;
      power = pout[23:0];
      power_peak = ppeak[23:0];
      power_valley = pvalley[23:0];
      if (vout > vout_peak || vout < vout_valley || iout > iout_peak || iout < iout_valley ||
          power > power_peak || power < power_valley) begin
        bad++;
        if (bad <= 4)
          tb_error($sformatf("%s, rail %0d: VOUT %0d in %0d to %0d, IOUT %0d in %0d to %0d, POUT %0d in %0d to %0d",
                             what, r, vout, vout_valley, vout_peak, iout, iout_valley, iout_peak,
                             power, power_valley, power_peak));
      end
    end
  end
  $display("%s: %0d polls, %0d outside the peak and valley", what, polls, bad);
endtask

task automatic test_host_tlm_cfg();
  bring_up();
  order_enable = rail_used;
  for (int r = 0; r < NUM_RAILS; r++) if (rail_used[r]) plant.set_load(r, 40.0, 2.0);
  run_us(20.0);
  wr(REG_TLM_CFG, 32'hccc);
  run_us(150.0);
  wr(REG_TLM_CFG, 32'h222);
  tlm_window_poll(120, 1.0, "shifts from 12 to 2 in mid-window");
  wr(REG_TLM_CFG, 32'haaa);
  tlm_window_poll(60, 1.0, "shifts from 2 to 10");
  wr(REG_TLM_CFG, 32'hfff);
  tlm_window_poll(180, 10.0, "shifts at 15");
endtask

// RANDOM TRAFFIC ON THE THREE HOST PORTS
// APB, I2C and fast-VID run as three threads. Each register of the pool has one owner,
// so the value it must read is always known: the I2C thread owns AFE_VT and PHASE_BAL of
// phases 0 to 7, the APB thread BAL_TEMP and PHASE_BAL of phases 8 to 15, and the
// fast-VID thread the targets. The pool holds registers whose only effect here is their
// value, because the balance is off. TLM_CFG is left to top_host_tlm_cfg, since a shift
// change ends the running telemetry window. An I2C transaction can hang with SCL low in
// any bit, past the bus timeout, and its outcome follows from the bit it hung in.
typedef struct {
  bit read;
  bit with_pec;
  bit bad_pec;
  int hang;  // bit from the start whose low phase outlasts the timeout, -1 for none
  logic [15:0] address;
  logic [31:0] data;
} serial_i2c_t;

localparam int SERIAL_I2C_PLAN = 20;  // transactions, besides the reads after a hang
localparam int SERIAL_POOL = 9;  // registers per owner
localparam logic [31:0] BUILD_WORD = 32'h0000_1000;  // BUILD.PHASES at 16

int serial_timeout_length;  // L, cycles
logic [31:0] serial_value[logic [11:0]];  // pool contents
logic [15:0] serial_i2c_busy = 16'hffff;  // register of the I2C transaction in progress
bit serial_done = 1'b0;
bit serial_apb_held = 1'b0;
int serial_target[NUM_RAILS];

// I2C record
int serial_timeouts = 0;
int serial_pec_errors = 0;
int serial_writes[3] = '{default: 0};  // with the right PEC, a wrong one, none
int serial_reads[2] = '{default: 0};  // with and without PEC
int serial_hangs[2] = '{default: 0};  // in writes and in reads
int serial_made_in_hang = 0;  // writes made although their PEC acknowledge hung

// The APB model serves one transfer at a time, so the threads take turns.
task automatic serial_apb_take();
  while (serial_apb_held) @(negedge clk);
  serial_apb_held = 1'b1;
endtask

task automatic serial_apb_give();
  serial_apb_held = 1'b0;
endtask

task automatic serial_rd(logic [11:0] address, output logic [31:0] data);
  serial_apb_take();
  rd(address, data);
  serial_apb_give();
endtask

task automatic serial_wr(logic [11:0] address, logic [31:0] data);
  serial_apb_take();
  wr(address, data);
  serial_apb_give();
endtask

function automatic logic [11:0] serial_i2c_reg(int index);
  return (index == 0) ? REG_AFE_VT : phase_reg(index - 1, P_BAL);
endfunction

function automatic logic [11:0] serial_apb_reg(int index);
  return (index == 0) ? REG_BAL_TEMP : phase_reg(index + 7, P_BAL);
endfunction

function automatic logic [31:0] serial_mask(logic [11:0] address);
  if (address == REG_AFE_VT) return 32'h0000_ffff;
  if (address == REG_BAL_TEMP) return 32'h00ff_0fff;
  return 32'h03ff_00ff;
endfunction

// A legal value with random reserved bits around it. VT_INTERVAL stays in a range
// that keeps Vin polled.
function automatic logic [31:0] serial_random_word(logic [11:0] address);
  logic [31:0] mask = serial_mask(address);
  logic [31:0] fields = $urandom & mask;
  if (address == REG_AFE_VT) fields = 32'($urandom_range(800, 6400));
  return ($urandom & ~mask) | fields;
endfunction

function automatic logic [31:0] serial_expected_value(logic [11:0] address);
  if (serial_value.exists(address)) return serial_value[address];
  if (address == REG_ID) return 32'h5647_0001;
  if (address == REG_BUILD) return BUILD_WORD | 32'({I2C_EN, LIGHT_LOAD_EN, ATR_EN, RAIL1_EN});
  if (address == REG_I2C_STAT) return {16'(serial_timeouts), 16'(serial_pec_errors)};
  return (32'(serial_timeout_length / I2C_TIMEOUT_UNIT) << 16) | 32'h60;
endfunction

// Bytes of a read in bus order: address + W, register address, address + R, D0 to D3
// and the PEC over all of them
function automatic void serial_read_bytes(logic [15:0] address, logic [31:0] value,
                                          output logic [7:0] bytes[9]);
  logic [7:0] crc = 8'h00;
  bytes[0] = {i2c.target_address, 1'b0};
  bytes[1] = address[15:8];
  bytes[2] = address[7:0];
  bytes[3] = {i2c.target_address, 1'b1};
  for (int k = 0; k < 4; k++) bytes[4+k] = value[8*k+:8];
  for (int k = 0; k < 8; k++) crc = i2c.crc8_byte(crc, bytes[k]);
  bytes[8] = crc;
endfunction

// Bit b of a transaction is bit b % 9 of byte b / 9, the ninth being the acknowledge.
// The target pulls SDA in a hung bit when it sends an acknowledge or a 0 there.
function automatic bit serial_target_pulls(serial_i2c_t t, logic [31:0] value);
  logic [7:0] bytes[9];
  int index = t.hang / 9;
  int position = t.hang % 9;
  if (!t.read) return position == 8 && (index < 7 || !t.bad_pec);
  if (index < 4) return position == 8;
  if (position == 8) return 1'b0;
  serial_read_bytes(t.address, value, bytes);
  return !bytes[index][7-position];
endfunction

// Acknowledges the master sees. Past a hang the target ignores the bus, so the byte
// of the hang and every later one get N, and a write stops at the first N.
function automatic bit [7:0] serial_expected_acks(serial_i2c_t t);
  int index = (t.hang < 0) ? 9 : t.hang / 9;
  bit [7:0] acks = '0;
  for (int k = 0; k < (t.read ? 4 : 7); k++) acks[k] = k < index;
  if (!t.read) acks[7] = t.with_pec && !t.bad_pec && index > 7;
  return acks;
endfunction

// Data and PEC check of a read. Bits from the hang on read 1, because the target has
// released the wire.
function automatic void serial_expected_read(serial_i2c_t t, logic [31:0] value,
                                             output logic [31:0] data, output bit pec_ok);
  logic [7:0] bytes[9];
  logic [7:0] crc = 8'h00;
  serial_read_bytes(t.address, value, bytes);
  if (t.hang >= 0)
    for (int b = 4; b < 9; b++)
    for (int j = 0; j < 8; j++) if (9 * b + j >= t.hang) bytes[b][7-j] = 1'b1;
  for (int k = 0; k < 4; k++) data[8*k+:8] = bytes[4+k];
  for (int k = 0; k < 8; k++) crc = i2c.crc8_byte(crc, bytes[k]);
  pec_ok = t.with_pec && crc == bytes[8];
endfunction

// During a hang the target holds SDA as it was from n+100 to n+18+L and releases it in
// n+19+L, n the falling SCL edge at the pin that began the low period.
task automatic serial_expect_hang(longint fall, bit pulls, string what);
  int wrong = 0;
  until_cycle(fall + I2C_SDA_HOLD);
  while (ended_cycle() <= fall + I2C_SCL_SEEN + serial_timeout_length) begin
    if (sda_oe != pulls) wrong++;
    @(posedge clk);
  end
  if (wrong != 0)
    tb_error($sformatf("%s: sda_oe differed from %0d in %0d cycles of the hang", what, pulls, wrong));
  if (sda_oe) tb_error($sformatf("%s: sda_oe still pulled in n+19+L", what));
endtask

function automatic serial_i2c_t serial_new_i2c(bit read, bit with_pec, bit bad_pec, int hang);
  serial_i2c_t t;
  t.read = read;
  t.with_pec = with_pec;
  t.bad_pec = bad_pec;
  t.hang = hang;
  t.address = 16'(serial_i2c_reg($urandom_range(0, SERIAL_POOL - 1)));
  t.data = serial_random_word(t.address[11:0]);
  if (read)
    case ($urandom_range(0, 9))
      0: t.address = 16'(REG_ID);
      1: t.address = 16'(REG_BUILD);
      2: t.address = 16'(REG_I2C_STAT);
      3: t.address = 16'(REG_I2C_CFG);
      default: ;
    endcase
  return t;
endfunction

function automatic serial_i2c_t serial_random_i2c();
  int kind = $urandom_range(0, 99);
  bit read = kind >= 55;
  bit with_pec = read ? kind >= 70 : kind >= 10;
  bit bad_pec = !read && kind >= 10 && kind < 18;
  int hang = -1;
  if ($urandom_range(0, 2) == 0)
    hang = $urandom_range(0, read ? (with_pec ? 80 : 71) : (with_pec ? 71 : 62));
  return serial_new_i2c(read, with_pec, bad_pec, hang);
endfunction

// One transaction with its checks: the acknowledges, read data and PEC, the effect of a
// write, SDA through a hang, and I2C_STAT and the events afterwards
task automatic serial_i2c_run(serial_i2c_t t, string what);
  logic [31:0] data, expected, word, old_value;
  bit [7:0] acks, expected_acks;
  bit [3:0] read_acks;
  bit pec_ok, expected_pec_ok, pulls, pec_seen;
  longint fall, drive_after;
  int hangs_before;
  old_value = serial_expected_value(t.address[11:0]);
  pec_seen = t.bad_pec && (t.hang < 0 || t.hang >= 71);
  $display("%s", what);
  i2c.hang_bits.delete();
  if (t.hang >= 0) begin
    i2c.hang_bits = '{t.hang};
    i2c.hang_ns = hang_for(serial_timeout_length + $urandom_range(40, 1000));
    i2c.hang_pulse_ns = ($urandom_range(0, 1) == 1) ? 46 : 0;
    pulls = serial_target_pulls(t, old_value);
  end
  i2c.pec_xor = t.bad_pec ? 8'($urandom_range(1, 255)) : 8'h00;
  serial_i2c_busy = t.address;
  hangs_before = i2c.hangs;
  drive_after = -1;
  @(negedge clk);
  fork
    if (t.read) i2c.read_register(t.address, data, read_acks, pec_ok, -1, t.with_pec);
    else i2c.write_register(t.address, t.data, acks, -1, -1, t.with_pec);
    if (t.hang >= 0) begin
      hang_fall(hangs_before, fall);
      serial_expect_hang(fall, pulls, what);
      drive_after = sda_drive_cycles;
    end
  join
  clear_hang();
  i2c.pec_xor = 8'h00;
  if (drive_after >= 0 && sda_drive_cycles != drive_after)
    tb_error($sformatf("%s: the target pulled SDA after the timeout", what));

  // outcome
  expected_acks = serial_expected_acks(t);
  if (t.read) begin
    if (read_acks != expected_acks[3:0])
      tb_error($sformatf("%s: acknowledges %b, expected %b", what, read_acks, expected_acks[3:0]));
    else if (read_acks == 4'hf) begin
      serial_expected_read(t, old_value, expected, expected_pec_ok);
      if (data != expected) tb_error($sformatf("%s: 0x%08x, expected 0x%08x", what, data, expected));
      if (t.with_pec && pec_ok != expected_pec_ok)
        tb_error($sformatf("%s: PEC check %0d, expected %0d", what, pec_ok, expected_pec_ok));
    end
    serial_reads[t.with_pec ? 0 : 1]++;
  end else begin
    if (acks != expected_acks)
      tb_error($sformatf("%s: acknowledges %b, expected %b", what, acks, expected_acks));
    if (t.with_pec && !t.bad_pec && (t.hang < 0 || t.hang >= 71)) begin
      serial_value[t.address[11:0]] = t.data & serial_mask(t.address[11:0]);
      if (t.hang >= 0) serial_made_in_hang++;
    end
    serial_writes[!t.with_pec ? 2 : t.bad_pec ? 1 : 0]++;
  end
  if (pec_seen) serial_pec_errors++;
  if (t.hang >= 0) begin
    serial_timeouts++;
    serial_hangs[t.read]++;
  end
  serial_i2c_busy = 16'hffff;

  // status, then the events are cleared for the next transaction
  serial_rd(REG_I2C_STAT, word);
  if (word != {16'(serial_timeouts), 16'(serial_pec_errors)})
    tb_error($sformatf("%s: I2C_STAT timeouts %0d PEC errors %0d, expected %0d and %0d", what,
                       word[31:16], word[15:0], serial_timeouts, serial_pec_errors));
  serial_rd(REG_EVENT, word);
  if (word[EVENT_I2C_TIMEOUT] != (t.hang >= 0) || word[EVENT_PEC_ERR] != pec_seen)
    tb_error($sformatf("%s: EVENT.I2C_TIMEOUT %0d and EVENT.PEC_ERR %0d, expected %0d and %0d",
                       what, word[EVENT_I2C_TIMEOUT], word[EVENT_PEC_ERR], t.hang >= 0, pec_seen));
  serial_wr(REG_EVENT, (32'b1 << EVENT_I2C_TIMEOUT) | (32'b1 << EVENT_PEC_ERR));
  serial_rd(REG_EVENT, word);
  if (word[EVENT_I2C_TIMEOUT] || word[EVENT_PEC_ERR])
    tb_error($sformatf("%s: events still set after the clear", what));
endtask

// The plan holds every kind of transaction at least once, among them a write hung in
// the acknowledge of its PEC byte, which stays made. After each hang the register is
// read back.
task automatic serial_i2c_thread(int seed);
  serial_i2c_t plan[SERIAL_I2C_PLAN];
  serial_i2c_t readback;
  process::self().srandom(seed);
  plan[0] = serial_new_i2c(1'b0, 1'b1, 1'b0, $urandom_range(0, 70));
  plan[1] = serial_new_i2c(1'b0, 1'b1, 1'b0, 71);
  plan[2] = serial_new_i2c(1'b1, 1'b1, 1'b0, $urandom_range(0, 80));
  plan[3] = serial_new_i2c(1'b0, 1'b0, 1'b0, -1);
  plan[4] = serial_new_i2c(1'b0, 1'b1, 1'b1, -1);
  plan[5] = serial_new_i2c(1'b1, 1'b0, 1'b0, -1);
  for (int k = 6; k < SERIAL_I2C_PLAN; k++) plan[k] = serial_random_i2c();
  for (int k = SERIAL_I2C_PLAN - 1; k > 0; k--) begin
    automatic int other = $urandom_range(0, k);
    automatic serial_i2c_t swap = plan[k];
    plan[k] = plan[other];
    plan[other] = swap;
  end

  foreach (plan[k]) begin
    automatic string what = plan[k].read ? $sformatf("I2C %0d: read of 0x%03x", k, plan[k].address) :
        $sformatf("I2C %0d: write of 0x%08x to 0x%03x", k, plan[k].data, plan[k].address);
    if (!plan[k].with_pec) what = {what, " without PEC"};
    if (plan[k].bad_pec) what = {what, " with a wrong PEC"};
    if (plan[k].hang >= 0) what = {what, $sformatf(", hung in bit %0d", plan[k].hang)};
    cycles($urandom_range(1, 3200));
    serial_i2c_run(plan[k], what);
    if (plan[k].hang < 0) continue;
    readback = serial_new_i2c(1'b1, 1'b1, 1'b0, -1);
    readback.address = plan[k].address;
    serial_i2c_run(readback, $sformatf("I2C %0d: read of 0x%03x after the hang", k,
                                       readback.address));
  end
endtask

task automatic serial_apb_thread(int seed, output int transfers);
  logic [31:0] data, word;
  logic [3:0] strobe;
  logic [11:0] address;
  bit error;
  process::self().srandom(seed);
  transfers = 0;
  while (!serial_done) begin
    cycles($urandom_range(1, 400));
    serial_apb_take();
    case ($urandom_range(0, 9))
      0, 1, 2, 3: begin
        address = serial_apb_reg($urandom_range(0, SERIAL_POOL - 1));
        word = serial_random_word(address);
        strobe = 4'($urandom);
        apb.transfer(1'b1, address, word, strobe, data, error);
        if (error) tb_error($sformatf("APB write of 0x%08x to 0x%03x refused", word, address));
        for (int b = 0; b < 4; b++) if (strobe[b]) serial_value[address][8*b+:8] = word[8*b+:8];
        serial_value[address] &= serial_mask(address);
      end
      4, 5, 6: begin
        address = ($urandom_range(0, 1) == 0) ? serial_apb_reg($urandom_range(0, SERIAL_POOL - 1)) :
            serial_i2c_reg($urandom_range(0, SERIAL_POOL - 1));
        if (16'(address) != serial_i2c_busy) apb.read_expect(address, serial_value[address]);
      end
      7: apb.read_expect(REG_ID, serial_expected_value(REG_ID));
      8: apb.read_expect(REG_BUILD, serial_expected_value(REG_BUILD));
      default:
      if ($urandom_range(0, 1) == 0) apb.write_expect_error(REG_ID, $urandom);
      else apb.read_expect_error(12'h01C);
    endcase
    serial_apb_give();
    transfers++;
  end
endtask

task automatic serial_fvid_frame(int rail, int command, logic [15:0] payload, int code,
                                 output logic [15:0] data, input bit bad_parity = 1'b0);
  int high = 16000 + 4000 * $urandom_range(0, 2);
  fvid.high_ps = high;
  fvid.low_ps = 40000 - high;
  @(negedge clk);
  fvid_frame(rail, command, payload, code, data, bad_parity);
endtask

// Frames of every kind with the rail at random. Each target frame may carry bits above
// the 12 of the target, which must be ignored. A cut frame is followed by a quiet wire
// past FVID_CFG.TIMEOUT (320 cycles) and counts as an error.
task automatic serial_fvid_thread(int seed, output int counts[7]);
  logic [15:0] data;
  logic [31:0] word;
  int frames = 2;
  int errors = 0;
  int rail;
  process::self().srandom(seed);
  if (!rail_used[1]) frames = 1;
  foreach (counts[k]) counts[k] = 0;
  while (!serial_done) begin
    int kind = $urandom_range(0, 9);
    rail = (rail_used[1] && $urandom_range(0, 1) == 1) ? 1 : 0;
    run_us(real'($urandom_range(5, 100)) / 10.0);
    case (kind)
      0, 1, 2, 3: begin
        // the reference of a fast target may move by the largest step until a slow
        // target has replaced it
        automatic bit fast = $urandom_range(0, 2) == 0;
        automatic int target = $urandom_range(1570, 1630);
        if (fast) slew_code[rail] = SLEW_MAX;
        serial_fvid_frame(rail, fast ? 2 : 1, 16'(target) | 16'($urandom_range(0, 15) << 12),
                          FVID_ACK, data);
        if (!fast) slew_code[rail] = setup[rail].slew;
        serial_target[rail] = target;
        frames++;
      end
      4: begin
        serial_fvid_frame(rail, 4, 16'($urandom), FVID_ACK, data);
        if (data[14:11] != 4'd0)
          tb_error($sformatf("READ_STATUS of rail %0d: cause %0d", rail, data[14:11]));
        frames++;
      end
      5: begin
        // the reference once the ramp has ended
        automatic int polls = 0;
        do begin
          run_us(1.0);
          serial_rd(rail_reg(rail, R_STATUS), word);
          polls++;
        end while (word[STATUS_RAMP_BUSY] && polls < 50);
        serial_fvid_frame(rail, 5, 16'd3, FVID_ACK, data);
        if (int'(data) != serial_target[rail])
          tb_error($sformatf("READ_TELEMETRY VREF of rail %0d: %0d, expected %0d", rail, data,
                             serial_target[rail]));
        frames++;
      end
      6: begin
        serial_fvid_frame(rail, ($urandom_range(0, 1) == 0) ? 6 : 3, 16'h0001, FVID_ACK, data);
        frames++;
      end
      7: begin
        serial_fvid_frame(rail, 1, 16'($urandom_range(1570, 1630)), FVID_NACK, data, 1'b1);
        frames++;
        errors++;
      end
      8: begin
        if ($urandom_range(0, 1) == 0)
          serial_fvid_frame(rail, ($urandom_range(0, 1) == 0) ? 0 : $urandom_range(7, 15),
                            16'($urandom), FVID_REJECT, data);
        else serial_fvid_frame($urandom_range(2, 3), 1, 16'd1600, FVID_REJECT, data);
        frames++;
        errors++;
      end
      default: begin
        logic [1:0] code;
        bit parity_ok;
        @(negedge clk);
        fvid.frame(2'(rail), 4'd1, 16'($urandom_range(1570, 1630)), 1'b0, code, data, parity_ok,
                   $urandom_range(1, 23));
        run_us(2.0);
        errors++;
      end
    endcase
    counts[(kind < 4) ? 0 : kind - 3]++;

    // the target of the rail and the counts
    serial_rd(rail_reg(rail, R_TARGET), word);
    if (word != 32'(serial_target[rail]))
      tb_error($sformatf("rail %0d TARGET %0d, expected %0d", rail, word, serial_target[rail]));
    serial_rd(REG_FVID_STAT, word);
    if (word != {16'(errors), 16'(frames)})
      tb_error($sformatf("FVID_STAT frames %0d errors %0d, expected %0d and %0d", word[15:0],
                         word[31:16], frames, errors));
  end
endtask

task automatic test_host_serial_random();
  int seed;
  int timeout_units;
  int seeds[3];
  int apb_transfers;
  int fvid_counts[7];
  logic [15:0] data;
  logic [11:0] address;
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  process::self().srandom(seed);
  foreach (seeds[k]) seeds[k] = $urandom;
  timeout_units = $urandom_range(2, 4);
  serial_timeout_length = I2C_TIMEOUT_UNIT * timeout_units;
  $display("host_serial_random seed %0d, I2C_CFG.TIMEOUT %0d", seed, timeout_units);
  bring_up();
  order_enable = rail_used;
  for (int r = 0; r < NUM_RAILS; r++) if (rail_used[r]) plant.set_load(r, 40.0, 2.0);
  run_us(20.0);

  // known start: the bus timeout, the pool and a target per rail
  wr(REG_I2C_CFG, (32'(timeout_units) << 16) | 32'h60);
  for (int k = 0; k < SERIAL_POOL; k++) begin
    address = serial_i2c_reg(k);
    serial_value[address] = serial_random_word(address) & serial_mask(address);
    wr(address, serial_value[address]);
    address = serial_apb_reg(k);
    serial_value[address] = serial_random_word(address) & serial_mask(address);
    wr(address, serial_value[address]);
  end
  for (int r = 0; r < NUM_RAILS; r++) begin
    if (!rail_used[r]) continue;
    serial_target[r] = 1600;
    @(negedge clk);
    fvid_frame(r, 1, 16'd1600, FVID_ACK, data);
  end

  fork
    begin
      serial_i2c_thread(seeds[0]);
      serial_done = 1'b1;
    end
    serial_apb_thread(seeds[1], apb_transfers);
    serial_fvid_thread(seeds[2], fvid_counts);
  join

  // the pool over APB, three registers of the APB thread over I2C, and the status
  for (int k = 0; k < SERIAL_POOL; k++) begin
    apb.read_expect(serial_i2c_reg(k), serial_value[serial_i2c_reg(k)]);
    apb.read_expect(serial_apb_reg(k), serial_value[serial_apb_reg(k)]);
  end
  for (int k = 0; k < 3; k++) begin
    address = serial_apb_reg($urandom_range(0, SERIAL_POOL - 1));
    i2c_read_expect(address, serial_value[address]);
  end
  expect_i2c_stat(serial_timeouts, serial_pec_errors, "at the end");

  $display("host_serial_random seed %0d: I2C writes %0d, with a wrong PEC %0d, without PEC %0d, reads %0d, without PEC %0d",
           seed, serial_writes[0], serial_writes[1], serial_writes[2], serial_reads[0],
           serial_reads[1]);
  $display("host_serial_random seed %0d: hangs in writes %0d (%0d made in the PEC acknowledge), in reads %0d, I2C_STAT timeouts %0d PEC errors %0d",
           seed, serial_hangs[0], serial_made_in_hang, serial_hangs[1], serial_timeouts,
           serial_pec_errors);
  $display("host_serial_random seed %0d: %0d APB transfers; fast-VID targets %0d, status %0d, telemetry %0d, alert or power %0d, NACK %0d, REJECT %0d, cut %0d",
           seed, apb_transfers, fvid_counts[0], fvid_counts[1], fvid_counts[2], fvid_counts[3],
           fvid_counts[4], fvid_counts[5], fvid_counts[6]);
  if (serial_hangs[0] == 0 || serial_hangs[1] == 0 || serial_made_in_hang == 0 ||
      serial_writes[1] == 0 || serial_writes[2] == 0 || serial_reads[1] == 0)
    tb_error("a kind of I2C transaction never ran");
  foreach (fvid_counts[k]) if (fvid_counts[k] == 0) tb_error("a kind of fast-VID frame never ran");
endtask

`VGV_TEST(host_i2c_timeout)
`VGV_TEST(host_fvid_filter)
`VGV_TEST(host_serial_random)
`VGV_TEST(host_tlm_cfg)
