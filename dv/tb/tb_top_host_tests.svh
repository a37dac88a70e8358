// I2C HELPERS
localparam int FVID_ACK = 0;
localparam int FVID_NACK = 1;
localparam int FVID_REJECT = 2;
localparam int EVENT_PEC_ERR = 10;

task automatic i2c_write(logic [15:0] address, logic [31:0] data, bit pec_acked,
                         bit bad_pec = 1'b0);
  bit [7:0] acks;
  i2c.pec_xor = bad_pec ? 8'h01 : 8'h00;
  i2c.write_register(address, data, acks);
  i2c.pec_xor = 8'h00;
  if (acks[6:0] != 7'h7f)
    tb_error($sformatf("I2C write to 0x%04x: acknowledges %b before the PEC", address, acks));
  else if (acks[7] != pec_acked)
    tb_error($sformatf("I2C write to 0x%04x: PEC byte %s, expected %s", address,
                       acks[7] ? "acknowledged" : "refused", pec_acked ? "A" : "N"));
endtask

task automatic i2c_read_expect(logic [15:0] address, logic [31:0] expected,
                               logic [31:0] mask = '1);
  logic [31:0] data;
  bit [3:0] acks;
  bit pec_ok;
  i2c.read_register(address, data, acks, pec_ok);
  if (acks != 4'hf) tb_error($sformatf("I2C read of 0x%04x: acknowledges %b", address, acks));
  else if (!pec_ok) tb_error($sformatf("I2C read of 0x%04x: wrong PEC from the target", address));
  else if ((data & mask) != (expected & mask))
    tb_error($sformatf("I2C read of 0x%04x: 0x%08x, expected 0x%08x", address, data, expected));
endtask

task automatic i2c_read_refused(logic [15:0] address);
  logic [31:0] data;
  bit [3:0] acks;
  bit pec_ok;
  i2c.read_register(address, data, acks, pec_ok);
  if (acks != 4'b0111)
    tb_error($sformatf("I2C read of 0x%04x: acknowledges %b, expected N on address + R", address,
                       acks));
endtask

// FAST-VID HELPERS
task automatic fvid_frame(int rail, int command, logic [15:0] payload, int expected_code,
                          output logic [15:0] data, input bit bad_parity = 1'b0);
  logic [1:0] code;
  bit parity_ok;
  fvid.frame(2'(rail), 4'(command), payload, bad_parity, code, data, parity_ok);
  if (int'(code) != expected_code || !parity_ok)
    tb_error($sformatf("fast-VID rail %0d command 0x%0x payload 0x%04x: code %0d parity %0d, expected code %0d",
                       rail, command, payload, code, parity_ok, expected_code));
endtask

task automatic fvid_stat(output int frames, output int errors);
  logic [31:0] data;
  rd(REG_FVID_STAT, data);
  frames = int'(data[15:0]);
  errors = int'(data[31:16]);
endtask

task automatic expect_fvid_stat(int frames, int errors, string what);
  int seen_frames, seen_errors;
  fvid_stat(seen_frames, seen_errors);
  if (seen_frames != frames || seen_errors != errors)
    tb_error($sformatf("%s: FVID_STAT frames %0d errors %0d, expected %0d and %0d", what,
                       seen_frames, seen_errors, frames, errors));
endtask

task automatic stop_rail_checks(int rail);
  edges.forget(rail);
  rail_timed[rail] = 1'b0;
  strict_changes = 1'b0;
  order_enable[rail] = 1'b0;
  slew_code[rail] = SLEW_MAX;
endtask

// APB ACCESS BESIDE AN I2C ACCESS
// The offset counts from n, the cycle of the rising SCL edge of the last bit of
// the PEC byte of a write or of the address + R byte of a read, to the first
// APB access cycle.
task automatic apb_at(int offset, bit write, logic [11:0] address, logic [31:0] data,
                      output logic [31:0] read_data);
  int waits_before;
  bit error;
  @(i2c.last_bit_edge);
  @(posedge clk);
  cycles(offset - 2);
  @(negedge clk);
  waits_before = apb.wait_states;
  apb.transfer(write, address, data, 4'hf, read_data, error);
  if (error) tb_error($sformatf("APB access to 0x%03x at n+%0d refused", address, offset));
  if (apb.wait_states - waits_before != 1)
    tb_error($sformatf("APB access at n+%0d beside an I2C access took %0d wait states", offset,
                       apb.wait_states - waits_before));
endtask

task automatic i2c_write_beside_apb(int offset, logic [11:0] i2c_address, logic [31:0] i2c_data,
                                    bit apb_write, logic [11:0] apb_address,
                                    logic [31:0] apb_data, output logic [31:0] apb_read_data);
  fork
    i2c_write(i2c_address, i2c_data, 1'b1);
    apb_at(offset, apb_write, apb_address, apb_data, apb_read_data);
  join
endtask

task automatic i2c_read_beside_apb(int offset, logic [11:0] address, logic [31:0] apb_data,
                                   logic [31:0] expected);
  logic [31:0] unused;
  fork
    i2c_read_expect(address, expected);
    apb_at(offset, 1'b1, address, apb_data, unused);
  join
endtask

// REGISTER ACCESS OVER I2C
task automatic test_host_i2c();
  logic [31:0] data, info_before, info_after, i2c_value, apb_value;
  bit [7:0] acks;
  configure_plant();
  apply_reset(20);
  if (!I2C_EN) begin
    i2c.write_register(REG_AFE_VT, 32'h1234, acks);
    if (acks != '0) tb_error($sformatf("I2C acknowledged %b without the target", acks));
    apb.read_expect(REG_AFE_VT, 32'd3200);
    apb.read_expect(REG_I2C_CFG, 32'h0);
    return;
  end

  // both directions
  i2c_read_expect(REG_ID, 32'h5647_0001);
  i2c_write(REG_AFE_VT, 32'h0000_1234, 1'b1);
  apb.read_expect(REG_AFE_VT, 32'h0000_1234);
  i2c_write(rail_reg(0, R_PWM_PERIOD), 32'h00A0_0300, 1'b1);
  apb.read_expect(rail_reg(0, R_PWM_PERIOD), 32'h00A0_0300);
  wr(REG_BAL_TEMP, 32'h0042_0321);
  i2c_read_expect(REG_BAL_TEMP, 32'h0042_0321);
  wr(rail_reg(0, R_TARGET), 32'h0000_0abc);
  i2c_read_expect(rail_reg(0, R_TARGET), 32'h0000_0abc);
  i2c_write(REG_AFE_VT, 32'hFFFF_0055, 1'b1);
  i2c_read_expect(REG_AFE_VT, 32'h0000_0055);

  // wrong PEC: nothing written, PEC_ERR and the count, ERR_INFO untouched
  rd(REG_ERR_INFO, info_before);
  i2c_write(REG_AFE_VT, 32'h0000_7777, 1'b0, 1'b1);
  apb.read_expect(REG_AFE_VT, 32'h0000_0055);
  rd(REG_EVENT, data);
  if (!data[EVENT_PEC_ERR]) tb_error("EVENT.PEC_ERR not set after a wrong PEC");
  apb.read_expect(REG_I2C_STAT, 32'd1);
  rd(REG_ERR_INFO, info_after);
  if (info_after != info_before) tb_error("a wrong PEC changed ERR_INFO");
  wr(REG_EVENT, 32'b1 << EVENT_PEC_ERR);
  apb.read_expect(REG_EVENT, 32'h0, 32'b1 << EVENT_PEC_ERR);

  // another target address, then a new address of our own
  i2c.write_register(REG_AFE_VT, 32'h0000_0999, acks, -1, 7'h61);
  if (acks != '0) tb_error($sformatf("I2C answered address 0x61 with %b", acks));
  apb.read_expect(REG_AFE_VT, 32'h0000_0055);
  wr(REG_I2C_CFG, 32'h2A);
  i2c.write_register(REG_AFE_VT, 32'h0000_0999, acks);
  if (acks != '0) tb_error("I2C answered its old address");
  i2c.target_address = 7'h2A;
  i2c_write(REG_AFE_VT, 32'h0000_0999, 1'b1);
  apb.read_expect(REG_AFE_VT, 32'h0000_0999);

  // refused writes and reads, recorded as APB refusals are
  i2c_write(REG_ID, 32'h0, 1'b0);
  expect_cause(REG_ID, CAUSE_READ_ONLY);
  i2c_write(16'h1000 | 16'(REG_AFE_VT), 32'h0000_0111, 1'b0);
  expect_cause(REG_AFE_VT, CAUSE_UNMAPPED);
  apb.read_expect(REG_AFE_VT, 32'h0000_0999);
  i2c_write(rail_reg(0, R_PWM_PERIOD), 32'h00C0_009F, 1'b0);
  expect_cause(rail_reg(0, R_PWM_PERIOD), CAUSE_RANGE);
  apb.read_expect(rail_reg(0, R_PWM_PERIOD), 32'h00A0_0300);
  i2c_read_refused(16'h01C);
  expect_cause(12'h01C, CAUSE_UNMAPPED);
  rd(REG_EVENT, data);
  if (!data[EVENT_ACCESS_ERR]) tb_error("EVENT.ACCESS_ERR not set by refused I2C accesses");
  i2c_read_expect(REG_I2C_STAT, 32'd1);

  // glitches shorter than the filter on an idle bus
  for (int k = 0; k < 4; k++) begin
    i2c.glitch(k[0], 40);
    #(200ns);
  end
  i2c_write(REG_AFE_VT, 32'h0000_0abc, 1'b1);
  apb.read_expect(REG_AFE_VT, 32'h0000_0abc);

  // pulses just under the filter on both wires inside every bit of a transfer
  i2c.glitch_ns = 46;
  i2c_write(REG_AFE_VT, 32'h0000_0bcd, 1'b1);
  i2c_read_expect(REG_AFE_VT, 32'h0000_0bcd);
  i2c.glitch_ns = 0;
  apb.read_expect(REG_AFE_VT, 32'h0000_0bcd);

  // APB and I2C writes to one register around the cycle of the I2C write (n+19).
  // An APB access in n+19 owns the port and the I2C write follows in n+20, so the
  // I2C value remains up to an APB write in n+19 and the APB value from n+20.
  for (int offset = 18; offset <= 21; offset++) begin
    i2c_value = 32'h0000_1100 + 32'(offset);
    apb_value = 32'h0000_2200 + 32'(offset);
    i2c_write_beside_apb(offset, REG_AFE_VT, i2c_value, 1'b1, REG_AFE_VT, apb_value, data);
    rd(REG_AFE_VT, data);
    if (data != ((offset <= 19) ? i2c_value : apb_value))
      tb_error($sformatf("APB write at n+%0d beside an I2C write: 0x%08x remains", offset, data));
  end

  // writes to two registers in the same cycle both land
  i2c_write_beside_apb(19, REG_AFE_VT, 32'h0000_3333, 1'b1, REG_BAL_TEMP, 32'h0011_0222, data);
  apb.read_expect(REG_AFE_VT, 32'h0000_3333);
  apb.read_expect(REG_BAL_TEMP, 32'h0011_0222);

  // an APB read in n+19 comes before the I2C write, one in n+20 after it
  i2c_write_beside_apb(19, REG_AFE_VT, 32'h0000_4444, 1'b0, REG_AFE_VT, 32'h0, data);
  if (data != 32'h0000_3333)
    tb_error($sformatf("APB read at n+19 beside an I2C write: 0x%08x, expected the old value", data));
  i2c_write_beside_apb(20, REG_AFE_VT, 32'h0000_5555, 1'b0, REG_AFE_VT, 32'h0, data);
  if (data != 32'h0000_5555)
    tb_error($sformatf("APB read at n+20 beside an I2C write: 0x%08x, expected the new value", data));

  // An I2C read is made at n+19 after the address + R byte, or at n+20 after an
  // APB write in n+19, which it then returns.
  i2c_read_beside_apb(19, REG_AFE_VT, 32'h0000_6666, 32'h0000_6666);
  i2c_read_beside_apb(20, REG_AFE_VT, 32'h0000_7777, 32'h0000_6666);
  apb.read_expect(REG_AFE_VT, 32'h0000_7777);
  i2c_read_expect(REG_I2C_STAT, 32'd1);
endtask

// FAST-VID TARGETS, ERRORS AND ALERT
task automatic fvid_ramp(int rail, int command, int target, int slew_rate);
  logic [15:0] data;
  logic [31:0] status;
  ref_t goal = ref_t'(target) << REF_FRAC_W;
  int polls = 0;
  slew.largest_step[rail] = 0;
  slew_code[rail] = slew_rate;
  fvid_frame(rail, command, 16'(target), FVID_ACK, data);
  apb.read_expect(rail_reg(rail, R_TARGET), 32'(target));
  do begin
    run_us(2.0);
    rd(rail_reg(rail, R_STATUS), status);
    polls++;
  end while (status[STATUS_RAMP_BUSY] && polls < 200);
  if (vref_probe[rail] != goal)
    tb_error($sformatf("rail %0d reference %0h, fast-VID target %0h", rail, vref_probe[rail], goal));
  if (slew.largest_step[rail] != longint'(slew_rate) * SLEW_UNIT)
    tb_error($sformatf("rail %0d step %0d, expected %0d for slew %0d", rail,
                       slew.largest_step[rail], slew_rate * SLEW_UNIT, slew_rate));
endtask

task automatic test_host_fvid();
  logic [15:0] data;
  logic [31:0] status;
  int frames = 0;
  int errors = 0;
  int winner;
  ref_t start_value;
  setup[0].r_ll = 64;
  bring_up();
  order_enable = rail_used;
  for (int r = 0; r < NUM_RAILS; r++) plant.set_load(r, rail_used[r] ? 100.0 : 0.0, 1.0);
  run_us(60.0);

  // slow and fast targets; a settled ramp pulls the alert wire
  fvid_ramp(0, 1, 1700, setup[0].slew);
  frames++;
  cycles(4);
  if (fvid_alert) tb_error("fast-VID alert not asserted after the ramp settled");
  fvid_frame(0, 4, 16'h0, FVID_ACK, data);
  frames++;
  rd(rail_reg(0, R_STATUS), status);
  if (!data[15] || data[10:0] != status[10:0] || data[14:11] != 4'd0)
    tb_error($sformatf("READ_STATUS data 0x%04x, STATUS 0x%08x", data, status));
  cycles(4);
  if (!fvid_alert) tb_error("READ_STATUS did not release the fast-VID alert");
  fvid_ramp(0, 2, 1500, SLEW_MAX);
  frames++;
  fvid_frame(0, 6, 16'h0, FVID_ACK, data);
  frames++;
  cycles(4);
  if (!fvid_alert) tb_error("CLEAR_ALERT did not release the fast-VID alert");
  slew_code[0] = setup[0].slew;
  run_us(40.0);
  check_load_line(0);

  // reversal mid-ramp with the load line active
  slew.largest_step[0] = 0;
  fvid_frame(0, 1, 16'd1800, FVID_ACK, data);
  run_us(5.0);
  fork
    fvid_frame(0, 1, 16'd1400, FVID_ACK, data);
    begin
      @(fvid.parity_edge);
      cycles(4);
      start_value = vref_probe[0];
      cycles(24);
      if (vref_probe[0] >= start_value) tb_error("fast-VID reversal did not turn the ramp down");
    end
  join
  frames += 2;
  do begin
    run_us(2.0);
    rd(rail_reg(0, R_STATUS), status);
  end while (status[STATUS_RAMP_BUSY]);
  if (vref_probe[0] != ref_t'(1400) << REF_FRAC_W) tb_error("reference did not reach 1400 after the reversal");
  if (slew.largest_step[0] != longint'(setup[0].slew) * SLEW_UNIT)
    tb_error($sformatf("reversal step %0d", slew.largest_step[0]));
  run_us(20.0);
  check_load_line(0);
  check_regulation(2'b01, 10.0, 6.0, "after the fast-VID reversal");

  // telemetry read of the DAC code
  fvid_frame(0, 5, 16'd2, FVID_ACK, data);
  frames++;
  if (int'(data[11:0]) < int'(dac_code[0]) - 8 || int'(data[11:0]) > int'(dac_code[0]) + 8)
    tb_error($sformatf("READ_TELEMETRY DAC %0d, port %0d", data[11:0], dac_code[0]));

  // parity error, rejects and a timeout leave the target alone
  expect_fvid_stat(frames, 0, "after good frames");
  fvid_frame(0, 1, 16'd1650, FVID_NACK, data, 1'b1);
  fvid_frame(0, 0, 16'd1650, FVID_REJECT, data);
  fvid_frame(0, 7, 16'd1650, FVID_REJECT, data);
  fvid_frame(0, 15, 16'd1650, FVID_REJECT, data);
  fvid_frame(2, 1, 16'd1650, FVID_REJECT, data);
  fvid_frame(3, 4, 16'd0, FVID_REJECT, data);
  frames += 6;
  errors += 6;
  if (!RAIL1_EN) begin
    fvid_frame(1, 1, 16'd1650, FVID_REJECT, data);
    fvid_frame(1, 6, 16'd0, FVID_REJECT, data);
    frames += 2;
    errors += 2;
  end
  apb.read_expect(rail_reg(0, R_TARGET), 32'd1400);
  expect_fvid_stat(frames, errors, "after the errors");
  wr(REG_FVID_CFG, 32'd64);
  begin
    logic [1:0] code;
    bit parity_ok;
    fvid.frame(2'd0, 4'd1, 16'd1650, 1'b0, code, data, parity_ok, 10);
  end
  cycles(100);
  errors++;
  expect_fvid_stat(frames, errors, "after a timeout");
  fvid_frame(0, 4, 16'h0, FVID_ACK, data);
  frames++;
  apb.read_expect(rail_reg(0, R_TARGET), 32'd1400);

  // a disabled rail refuses targets; SET_POWER turns it back on
  if (RAIL1_EN) begin
    stop_rail_checks(1);
    protection.stopping[1] = 1'b1;
    fvid_frame(1, 3, 16'd0, FVID_ACK, data);
    apb.read_expect(rail_reg(1, R_CTRL), 32'h0);
    fvid_frame(1, 1, 16'd1500, FVID_REJECT, data);
    fvid_frame(1, 3, 16'd1, FVID_ACK, data);
    apb.read_expect(rail_reg(1, R_CTRL), 32'h1);
    frames += 3;
    errors++;
    wait_regulate(1, 300.0);
  end

  // A TARGET write whose first access cycle is n+5, edge 23 at the pin in n,
  // meets the fast-VID target in its cycle and loses. One in n+4 is earlier
  // and one in n+6 later, so the last one wins.
  for (int offset = 4; offset <= 6; offset++) begin
    fork
      fvid_frame(0, 1, 16'd1620, FVID_ACK, data);
      begin
        @(fvid.parity_edge);
        @(posedge clk);
        cycles(offset - 2);
        @(negedge clk);
        apb.write(rail_reg(0, R_TARGET), 32'd1580);
      end
    join
    frames++;
    winner = (offset <= 5) ? 1620 : 1580;
    apb.read_expect(rail_reg(0, R_TARGET), 32'(winner));
    run_us(20.0);
    if (vref_probe[0] != ref_t'(winner) << REF_FRAC_W)
      tb_error($sformatf("reference %0d after targets with the APB write in n+%0d, expected %0d",
                         vref_probe[0] >> REF_FRAC_W, offset, winner));
  end
  expect_fvid_stat(frames, errors, "at the end");
endtask

// RESET IN MID-TRANSFER ON EACH PORT, AND A TRANSFER IN THE FIRST CYCLE AFTER
task automatic release_reset_with(string port);
  logic [15:0] data;
  logic [1:0] code;
  bit parity_ok;
  bit [7:0] acks;
  bit error;
  if (port == "fvid") begin
    // edge 0 lands 2.25 ns after the edge that releases reset
    cycles(1);
    #(1ns);
    fork
      fvid.frame(2'd0, 4'd5, 16'd2, 1'b0, code, data, parity_ok);
      begin
        cycles(6);
        rst_n <= 1'b1;
      end
    join
    if (code != 2'(FVID_ACK) || !parity_ok)
      tb_error($sformatf("fast-VID frame from the first cycle after reset: code %0d", code));
  end else begin
    @(posedge clk);
    rst_n <= 1'b1;
    if (port == "i2c") begin
      #(500ps);
      i2c.start_at_once = 1'b1;
      i2c.write_register(REG_AFE_VT, 32'h0000_0321, acks);
      i2c.start_at_once = 1'b0;
      if (I2C_EN && acks != 8'hff)
        tb_error($sformatf("I2C write from the first cycle after reset: acknowledges %b", acks));
      if (!I2C_EN && acks != 8'h00) tb_error("I2C acknowledged without the target");
      apb.read_expect(REG_AFE_VT, I2C_EN ? 32'h0000_0321 : 32'd3200);
    end else begin
      apb.write_status(REG_AFE_VT, 32'h0000_0456, error);
      if (error || apb.aborted) tb_error("APB write in the first cycle after reset failed");
      apb.read_expect(REG_AFE_VT, 32'h0000_0456);
    end
  end
endtask

task automatic test_host_reset();
  logic [15:0] data;
  logic [1:0] code;
  bit parity_ok;
  bit [7:0] acks;
  bit error;
  configure_plant();
  apply_reset(20);

  // APB
  fork
    apb.write_status(REG_AFE_VT, 32'h0000_0aaa, error);
    begin
      do @(posedge clk); while (!(psel && penable));
      rst_n <= 1'b0;
    end
  join
  if (!apb.aborted) tb_error("APB write not cut by reset");
  cycles(5);
  release_reset_with("apb");

  // I2C, cut in the data bytes
  fork
    i2c.write_register(REG_AFE_VT, 32'h0000_0bbb, acks);
    begin
      #(30us);
      @(posedge clk);
      rst_n <= 1'b0;
      i2c.abort = 1'b1;
    end
  join
  i2c.abort = 1'b0;
  i2c.release_bus();
  cycles(20);
  release_reset_with("i2c");
  if (I2C_EN) i2c_read_expect(REG_AFE_VT, 32'h0000_0321);

  // fast-VID, cut in the payload
  fork
    fvid.frame(2'd0, 4'd1, 16'd1234, 1'b0, code, data, parity_ok);
    begin
      #(500ns);
      @(posedge clk);
      rst_n <= 1'b0;
      fvid.abort = 1'b1;
    end
  join
  fvid.abort = 1'b0;
  fvid.release_bus();
  cycles(20);
  release_reset_with("fvid");
  apb.read_expect(rail_reg(0, R_TARGET), 32'h0);
  expect_fvid_stat(1, 0, "after the reset");
endtask

`VGV_TEST(host_i2c)
`VGV_TEST(host_fvid)
`VGV_TEST(host_reset)
