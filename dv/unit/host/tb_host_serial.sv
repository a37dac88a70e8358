// Bring-up bench of the I2C target and the fast-VID port.
module tb_host_serial
  import vgv_pkg::*;
#(
    parameter bit RAIL1_EN = 1'b1,
    parameter bit ATR_EN = 1'b1,
    parameter bit LIGHT_LOAD_EN = 1'b1,
    parameter bit I2C_EN = 1'b1
);

  localparam int WATCHDOG = 2000000;
  localparam int SCL_LOW = 200;  // cycles, 1 MHz with SCL_HIGH
  localparam int SCL_LOW_MIN = 108;  // shortest low time of the specification
  localparam int SCL_LOW_SHORT = 70;  // sda_oe change not due before the target sees scl high
  localparam int SCL_HIGH = 120;
  localparam int SDA_LAG = 30;  // data change after the falling edge of scl
  localparam int I2C_ADDR = 'h60;
  localparam int FVID_HALF = 6;  // half period of fvid_clk in cycles, 26.7 MHz

  // Figures of the specification
  localparam int EVENT_I2C_TIMEOUT = 11;
  localparam int TIMEOUT_UNIT = 256;  // cycles per I2C_CFG.TIMEOUT
  localparam int TIMEOUT_RESET = 31250;
  localparam int I2C_SEEN = 18;  // scl edge at the pin to the target
  localparam int I2C_HOLD = 100;  // scl fall at the pin to the sda_oe change
  localparam int FVID_TAKEN = 5;  // fast-VID edge at the pin to the bit taken
  localparam int UNIT = 10;  // time units per cycle

  localparam int REG_EVENT = 'h00C;
  localparam int REG_ERR_INFO = 'h018;
  localparam int REG_AFE_VT = 'h040;
  localparam int REG_I2C_CFG = 'h060;
  localparam int REG_I2C_STAT = 'h064;
  localparam int REG_FVID_CFG = 'h068;
  localparam int REG_FVID_STAT = 'h06C;
  localparam int REG_RAIL_CTRL = 'h400;
  localparam int REG_RAIL_TARGET = 'h408;

  logic        clk = 1'b0;
  logic        rst_n;
  logic        psel = 1'b0;
  logic        penable = 1'b0;
  logic        pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [ 3:0] pstrb = '0;
  logic        pready;
  logic [31:0] prdata;
  logic        pslverr;
  logic        scl_drive = 1'b1;
  logic        sda_drive = 1'b1;
  logic        sda_oe;
  logic        fvid_clk = 1'b0;
  logic        fvid_drive = 1'b1;
  logic        fvid_data_oe;
  logic        fvid_alert_oe;
  logic        sda_wire;
  logic        fvid_wire;

  vgv_cfg_if cfg ();
  vgv_stat_if stat ();
  vgv_rail_if rail ();
  vgv_safe_if safe ();
  vgv_vid_if vid ();

  // Open-drain wires with their pull-ups
  assign sda_wire  = sda_drive && !sda_oe;
  assign fvid_wire = fvid_drive && !fvid_data_oe;

  vgv_host #(
      .RAIL1_EN     (RAIL1_EN),
      .ATR_EN       (ATR_EN),
      .LIGHT_LOAD_EN(LIGHT_LOAD_EN),
      .I2C_EN       (I2C_EN)
  ) u_host (
      .clk          (clk),
      .rst_n        (rst_n),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (3'b000),
      .pready       (pready),
      .prdata       (prdata),
      .pslverr      (pslverr),
      .scl          (scl_drive),
      .sda_in       (sda_wire),
      .sda_oe       (sda_oe),
      .fvid_clk     (fvid_clk),
      .fvid_data_in (fvid_wire),
      .fvid_data_oe (fvid_data_oe),
      .fvid_alert_oe(fvid_alert_oe),
      .cfg          (cfg),
      .stat         (stat),
      .rail         (rail),
      .safe         (safe),
      .vid          (vid)
  );

  always #5 clk = ~clk;

  int unsigned cycle = 0;
  int errors = 0;
  int checks = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("ERROR: watchdog at cycle %0d", cycle);
      $display("TEST FAILED");
      $fatal(1);
    end
  end

  function automatic void expect_eq(longint actual, longint expected, string what);
    checks++;
    if (actual != expected) begin
      errors++;
      if (errors < 30) begin
        $display("ERROR: cycle %0d: %s is 0x%0h, expected 0x%0h", cycle, what, actual, expected);
      end
    end
  endfunction

  task automatic tick(int n = 1);
    repeat (n) @(posedge clk);
    #1;
  endtask

  // ---------------------------------------------------------------------
  // APB MASTER
  // ---------------------------------------------------------------------

  int unsigned apb_access_cycle;  // first access cycle of the last transfer

  task automatic apb(input bit write, input int addr, input logic [31:0] wdata,
                     output logic [31:0] rdata, output bit err);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = 12'(addr);
    pwdata = wdata;
    pstrb = write ? 4'hF : 4'h0;
    tick();
    penable = 1'b1;
    apb_access_cycle = cycle;
    do tick(); while (!pready);
    rdata = prdata;
    err   = pslverr;
    tick();
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_write(int addr, logic [31:0] data, bit exp_err = 0);
    logic [31:0] rdata;
    bit err;
    apb(1'b1, addr, data, rdata, err);
    expect_eq(err, exp_err, $sformatf("PSLVERR of APB write 0x%03h", addr));
  endtask

  task automatic apb_expect(int addr, logic [31:0] expected, string what);
    logic [31:0] rdata;
    bit err;
    apb(1'b0, addr, '0, rdata, err);
    expect_eq(err, 0, $sformatf("PSLVERR of APB read 0x%03h", addr));
    expect_eq(rdata, expected, what);
  endtask

  // ---------------------------------------------------------------------
  // I2C MASTER
  // The CRC is formed here bit by bit, apart from the target's.
  // ---------------------------------------------------------------------

  logic        [7:0] pec;
  int                rise_count;  // rising edges of scl from i2c_bit, for timed collisions
  bit                glitch;  // add a 15-cycle pulse to every bit
  int unsigned       fall_cycle;  // cycle of the last falling edge of scl at the pin
  int                stretch_at = -1;  // rise_count whose low phase is longer
  int                stretch;  // extra cycles of that low phase, negative to shorten it
  int                scl_low = SCL_LOW;

  function automatic logic [7:0] crc_bit(logic [7:0] crc, logic data);
    logic feedback = crc[7] ^ data;
    crc = crc << 1;
    if (feedback) crc ^= 8'h07;
    return crc;
  endfunction

  function automatic void crc_byte(logic [7:0] data);
    for (int b = 7; b >= 0; b--) pec = crc_bit(pec, data[b]);
  endfunction

  task automatic i2c_start();
    sda_drive = 1'b1;
    tick(SCL_LOW);
    scl_drive = 1'b1;
    tick(SCL_HIGH / 2);
    sda_drive = 1'b0;
    tick(SCL_HIGH / 2);
    scl_drive = 1'b0;
  endtask

  task automatic i2c_stop();
    tick(SDA_LAG);
    sda_drive = 1'b0;
    tick(scl_low - SDA_LAG);
    scl_drive = 1'b1;
    tick(SCL_HIGH / 2);
    sda_drive = 1'b1;
    tick(SCL_LOW);
  endtask

  // One clock with scl starting low; returns the wire level at the rising edge
  task automatic i2c_bit(input logic value, output logic seen);
    tick(SDA_LAG);
    sda_drive = value;
    tick(scl_low - SDA_LAG + (rise_count == stretch_at ? stretch : 0));
    scl_drive = 1'b1;
    rise_count++;
    if (glitch) begin
      // Pulses of 15 cycles on scl and on sda while scl is high
      tick(20);
      scl_drive = 1'b0;
      tick(15);
      scl_drive = 1'b1;
      tick(10);
      sda_drive = !sda_drive;
      tick(15);
      sda_drive = !sda_drive;
    end else begin
      tick(SCL_HIGH / 2);
    end
    seen = sda_drive && !sda_oe;
    tick(SCL_HIGH - SCL_HIGH / 2);
    scl_drive  = 1'b0;
    fall_cycle = cycle;
  endtask

  task automatic i2c_send(input logic [7:0] data, output bit acked);
    logic seen;
    for (int b = 7; b >= 0; b--) i2c_bit(data[b], seen);
    crc_byte(data);
    i2c_bit(1'b1, seen);
    acked = !seen;
  endtask

  task automatic i2c_receive(input bit ack, output logic [7:0] data);
    logic seen;
    for (int b = 7; b >= 0; b--) begin
      i2c_bit(1'b1, seen);
      data[b] = seen;
    end
    i2c_bit(!ack, seen);
  endtask

  // Write: returns the acknowledge of the PEC byte
  task automatic i2c_write(input int addr, input logic [31:0] data, output bit pec_acked,
                           input bit bad_pec = 0, input int target = I2C_ADDR);
    bit acked;
    pec = '0;
    i2c_start();
    i2c_send({7'(target), 1'b0}, acked);
    expect_eq(acked, target == I2C_ADDR, "acknowledge of the target address");
    if (acked) begin
      i2c_send(8'(addr >> 8), acked);
      expect_eq(acked, 1, "acknowledge of the address high byte");
      i2c_send(8'(addr), acked);
      expect_eq(acked, 1, "acknowledge of the address low byte");
      for (int k = 0; k < 4; k++) begin
        i2c_send(data[8*k+:8], acked);
        expect_eq(acked, 1, $sformatf("acknowledge of data byte %0d", k));
      end
      i2c_send(pec ^ 8'(bad_pec), pec_acked);
    end else begin
      pec_acked = 0;
    end
    i2c_stop();
  endtask

  task automatic i2c_read(input int addr, output logic [31:0] data, output bit read_acked);
    bit acked;
    logic [7:0] value;
    logic [7:0] expected_pec;
    pec  = '0;
    data = '0;
    i2c_start();
    i2c_send({7'(I2C_ADDR), 1'b0}, acked);
    i2c_send(8'(addr >> 8), acked);
    i2c_send(8'(addr), acked);
    i2c_start();
    i2c_send({7'(I2C_ADDR), 1'b1}, read_acked);
    if (read_acked) begin
      for (int k = 0; k < 4; k++) begin
        i2c_receive(1'b1, value);
        data[8*k+:8] = value;
        crc_byte(value);
      end
      expected_pec = pec;
      i2c_receive(1'b0, value);
      expect_eq(value, expected_pec, $sformatf("PEC of the read of 0x%03h", addr));
    end
    i2c_stop();
  endtask

  // ---------------------------------------------------------------------
  // FAST-VID MASTER
  // ---------------------------------------------------------------------

  int unsigned fvid_rise_cycles[$];  // cycles of the rising edges at the pin

  task automatic fvid_edge(input logic value, output logic seen);
    fvid_drive = value;
    tick(FVID_HALF);
    fvid_clk = 1'b1;
    fvid_rise_cycles.push_back(cycle);
    seen = fvid_drive && !fvid_data_oe;
    tick(FVID_HALF);
    fvid_clk = 1'b0;
  endtask

  // Returns {code, data} and checks the response parity
  task automatic fvid_frame(input int rail_field, input int cmd, input int payload,
                            output logic [1:0] code, output logic [15:0] data,
                            input bit bad_parity = 0);
    logic [22:0] request;
    logic [18:0] response;
    logic seen;
    request = {2'(rail_field), 4'(cmd), 16'(payload), 1'b0};
    request[0] = ^request[22:1] ^ bad_parity;
    fvid_edge(1'b0, seen);
    for (int b = 22; b >= 0; b--) fvid_edge(request[b], seen);
    fvid_edge(1'b1, seen);
    for (int b = 18; b >= 0; b--) begin
      fvid_edge(1'b1, seen);
      response[b] = seen;
    end
    code = response[18:17];
    data = response[16:1];
    expect_eq(^response, 0, "parity of the fast-VID response");
  endtask

  // ---------------------------------------------------------------------
  // TESTS
  // ---------------------------------------------------------------------

  logic        [31:0] read_value;
  bit                 acked;
  logic        [ 1:0] code;
  logic        [15:0] data;
  int                 vid_strobes[2];
  int unsigned        vid_cycle;
  dac_t               vid_seen   [2];
  bit                 fast_seen  [2];

  always @(posedge clk) begin
    for (int r = 0; r < 2; r++) begin
      if (rst_n && vid.valid[r]) begin
        vid_strobes[r]++;
        vid_seen[r]  = vid.target[r];
        fast_seen[r] = vid.fast[r];
        vid_cycle    = cycle;
      end
    end
  end

  // Cycles in which the open-drain enables change, seen at the falling edge
  int unsigned sda_release_cycle;
  int unsigned fvid_drive_cycle;  // first cycle with fvid_data_oe high since cleared
  logic        sda_oe_last = 1'b0;
  logic        fvid_oe_last = 1'b0;

  always @(negedge clk) begin
    if (sda_oe_last && !sda_oe) sda_release_cycle = cycle;
    if (!fvid_oe_last && fvid_data_oe && fvid_drive_cycle == 0) fvid_drive_cycle = cycle;
    sda_oe_last  = sda_oe;
    fvid_oe_last = fvid_data_oe;
  end

  // SDA HOLD
  // Every change of sda_oe comes I2C_HOLD cycles after the last falling edge of
  // scl at the pin, or is a release by the bus timeout, which needs scl low for
  // more than I2C_SEEN + TIMEOUT_UNIT cycles. The timeout tests check its cycle.
  int unsigned scl_fall_pin;
  logic        scl_pin_last = 1'b1;
  logic        sda_oe_seen = 1'b0;
  int          hold_changes = 0;

  always @(posedge clk) begin
    if (scl_pin_last && !scl_drive) scl_fall_pin = cycle;
    scl_pin_last = scl_drive;
  end

  always @(negedge clk) begin
    if (rst_n && sda_oe != sda_oe_seen) begin
      if (cycle == scl_fall_pin + I2C_HOLD) begin
        hold_changes++;
      end else if (sda_oe || scl_drive || cycle <= scl_fall_pin + I2C_SEEN + TIMEOUT_UNIT) begin
        errors++;
        $display(
            "ERROR: cycle %0d: sda_oe changed to %0d, %0d cycles after the scl fall at the pin",
            cycle, sda_oe, cycle - scl_fall_pin);
      end
    end
    sda_oe_seen = sda_oe;
  end

  task automatic test_i2c();
    // Reset value, write and read back
    i2c_read(REG_AFE_VT, read_value, acked);
    expect_eq(acked, 1, "acknowledge of a read");
    expect_eq(read_value, 3200, "AFE_VT reset value over I2C");
    i2c_write(REG_AFE_VT, 32'h0000_1234, acked);
    expect_eq(acked, 1, "acknowledge of a good PEC");
    apb_expect(REG_AFE_VT, 32'h0000_1234, "AFE_VT after an I2C write");
    i2c_read(REG_AFE_VT, read_value, acked);
    expect_eq(read_value, 32'h0000_1234, "AFE_VT read back over I2C");

    // Wrong PEC: dropped, counted, flagged
    i2c_write(REG_AFE_VT, 32'h0000_0777, acked, 1);
    expect_eq(acked, 0, "acknowledge of a wrong PEC");
    apb_expect(REG_AFE_VT, 32'h0000_1234, "AFE_VT after a wrong PEC");
    apb_expect(REG_I2C_STAT, 1, "I2C_STAT after one wrong PEC");
    apb_expect(REG_EVENT, 32'h400, "EVENT after a wrong PEC");
    apb_write(REG_EVENT, 32'h400);

    // Other target address: nothing
    i2c_write(REG_AFE_VT, 32'h0000_0555, acked, 0, 'h33);
    apb_expect(REG_AFE_VT, 32'h0000_1234, "AFE_VT after a write to another target");

    // Glitches of 15 cycles are filtered out
    glitch = 1;
    i2c_write(REG_AFE_VT, 32'h0000_2345, acked);
    expect_eq(acked, 1, "acknowledge of a write with glitches");
    i2c_read(REG_AFE_VT, read_value, acked);
    glitch = 0;
    expect_eq(read_value, 32'h0000_2345, "AFE_VT read back with glitches");

    // APB access cycle against the I2C write, which the specification puts
    // 19 cycles after the rising edge of scl for the last PEC bit
    for (int offset = 18; offset <= 20; offset++) begin
      fork
        i2c_write(REG_AFE_VT, 32'(offset), acked);
        begin
          rise_count = 0;
          wait (rise_count == 71);
          tick(offset - 1);
          apb_write(REG_AFE_VT, 32'h100 + offset);
        end
      join
      apb_expect(REG_AFE_VT, offset <= 19 ? offset : 32'h100 + offset, $sformatf(
                 "AFE_VT after APB access at n+%0d against the I2C write", offset));
    end

    // Refused write and read
    i2c_write('h000, 32'h1, acked);
    expect_eq(acked, 0, "acknowledge of a write to ID");
    apb_expect(REG_ERR_INFO, 32'h0102_0000, "ERR_INFO after a refused I2C write");
    i2c_write('h1040, 32'h1, acked);
    expect_eq(acked, 0, "acknowledge of a write above the map");
    i2c_read('h0F0, read_value, acked);
    expect_eq(acked, 0, "acknowledge of a read of an unmapped address");
    apb_expect(REG_ERR_INFO, 32'h0301_00F0, "ERR_INFO after a refused I2C read");
  endtask

  task automatic test_fvid();
    apb_write(REG_RAIL_CTRL, 1);

    fvid_frame(0, FVID_SET_TARGET, 1500, code, data);
    expect_eq(code, FVID_ACK, "code of SET_TARGET");
    expect_eq(vid_strobes[0], 1, "target strobes of rail 0");
    expect_eq(vid_seen[0], 1500, "fast-VID target");
    expect_eq(fast_seen[0], 0, "slew of SET_TARGET");
    apb_expect(REG_RAIL_TARGET, 1500, "TARGET after a fast-VID target");

    fvid_frame(0, FVID_SET_TARGET_FAST, 1700, code, data);
    expect_eq(code, FVID_ACK, "code of SET_TARGET_FAST");
    expect_eq(fast_seen[0], 1, "slew of SET_TARGET_FAST");

    fvid_frame(0, FVID_SET_TARGET, 1000, code, data, 1);
    expect_eq(code, FVID_NACK, "code of a parity error");
    fvid_frame(0, 4'hF, 0, code, data);
    expect_eq(code, FVID_REJECT, "code of an unknown command");
    fvid_frame(2, FVID_READ_STATUS, 0, code, data);
    expect_eq(code, FVID_REJECT, "code of rail 2");
    fvid_frame(1, FVID_SET_TARGET, 1000, code, data);
    expect_eq(code, FVID_REJECT, "code of a target for a disabled or absent rail");
    expect_eq(vid_strobes[0] + vid_strobes[1], 2, "target strobes after refused frames");

    fvid_frame(1, FVID_SET_POWER, 1, code, data);
    expect_eq(code, RAIL1_EN ? FVID_ACK : FVID_REJECT, "code of SET_POWER for rail 1");
    expect_eq(cfg.rail_enable[1], RAIL1_EN, "rail 1 enable after SET_POWER");

    // Alert from a settled ramp, released by a status read
    rail.settled[0] = 1'b1;
    tick();
    rail.settled[0] = 1'b0;
    tick(2);
    expect_eq(fvid_alert_oe, 1, "alert after a settled ramp");
    rail.run[0] = 1'b1;
    fvid_frame(0, FVID_READ_STATUS, 0, code, data);
    expect_eq(code, FVID_ACK, "code of READ_STATUS");
    expect_eq(data, 16'h8008, "status data of rail 0");
    expect_eq(fvid_alert_oe, 0, "alert after READ_STATUS");

    rail.dac[0] = 12'd1234;
    fvid_frame(0, FVID_READ_TELEMETRY, 2, code, data);
    expect_eq(data, 1234, "DAC code read over fast-VID");

    // Timeout: a cut frame is discarded and the next one is answered
    for (int b = 0; b < 10; b++) fvid_edge(1'b0, acked);
    tick(400);
    fvid_frame(0, FVID_CLEAR_ALERT, 0, code, data);
    expect_eq(code, FVID_ACK, "code of the frame after a timeout");
    apb_expect(REG_FVID_STAT, {16'(RAIL1_EN ? 5 : 6), 16'(10)}, "FVID_STAT");
  endtask

  // ---------------------------------------------------------------------
  // I2C DATA HOLD
  // ---------------------------------------------------------------------

  task automatic test_i2c_hold();
    logic        [ 7:0] acks;
    logic        [31:0] value;
    bit                 err;
    int unsigned        n;
    logic        [31:0] stat_before;

    // Shortest low time
    scl_low = SCL_LOW_MIN;
    i2c_write(REG_AFE_VT, 32'h0000_1357, acked);
    expect_eq(acked, 1, "acknowledge of a write at the shortest low time");
    i2c_read(REG_AFE_VT, read_value, acked);
    expect_eq(acked, 1, "acknowledge of a read at the shortest low time");
    expect_eq(read_value, 32'h0000_1357, "AFE_VT read at the shortest low time");
    scl_low = SCL_LOW;

    // The low phase before the A of the register address low byte (rise 26) ends
    // before the A is due. The target never pulls sda for it, and the write is made.
    stretch_at = 26;
    stretch = SCL_LOW_SHORT - scl_low;
    i2c_write_acks(REG_AFE_VT, 32'h0000_2468, acks);
    expect_eq(acks, 8'b1111_1011, "acknowledges with a short low phase before an A");
    apb_expect(REG_AFE_VT, 32'h0000_2468, "AFE_VT after an A that was not due");

    // The low phase after that A (rise 27) ends before the release is due. The
    // target holds sda through the high phase, so bit 7 of D0 arrives as 0 and
    // the PEC fails. The next falling edge releases sda in n+100.
    apb(1'b0, REG_I2C_STAT, '0, value, err);
    stat_before = value;
    stretch_at  = 27;
    rise_count  = 0;
    fork
      i2c_write_acks(REG_AFE_VT, 32'h0000_00A5, acks);
      begin
        wait (rise_count == 28);
        tick(SCL_HIGH / 2);
        expect_eq(sda_oe, 1, "sda held in the high phase after a short low phase");
        wait (!scl_drive);
        n = cycle;
        wait_cycle(n + I2C_HOLD - 1);
        expect_eq(sda_oe, 1, "sda held in n+99 after the short low phase");
        tick();
        expect_eq(sda_oe, 0, "sda released in n+100 after the short low phase");
      end
    join
    stretch_at = -1;
    expect_eq(acks, 8'b0111_1111, "acknowledges with a short low phase after an A");
    apb_expect(REG_AFE_VT, 32'h0000_2468, "AFE_VT after a bit held low by the target");
    apb_expect(REG_I2C_STAT, stat_before + 1, "I2C_STAT after a bit held low by the target");
    apb_write(REG_EVENT, 32'h400);
  endtask

  // ---------------------------------------------------------------------
  // I2C BUS TIMEOUT
  // ---------------------------------------------------------------------

  task automatic wait_cycle(int unsigned target);
    while (cycle < target) tick();
  endtask

  // Write with the acknowledge of every byte, from the target address (bit 0)
  // to the PEC (bit 7). The master carries on whatever the target answers.
  task automatic i2c_write_acks(input int addr, input logic [31:0] data, output logic [7:0] acks);
    bit ack;
    pec = '0;
    rise_count = 0;
    i2c_start();
    i2c_send({7'(I2C_ADDR), 1'b0}, ack);
    acks[0] = ack;
    i2c_send(8'(addr >> 8), ack);
    acks[1] = ack;
    i2c_send(8'(addr), ack);
    acks[2] = ack;
    for (int k = 0; k < 4; k++) begin
      i2c_send(data[8*k+:8], ack);
      acks[3+k] = ack;
    end
    i2c_send(pec, ack);
    acks[7] = ack;
    i2c_stop();
  endtask

  // Read up to the acknowledge of address + R, then the master stops with
  // scl low while the target sends bit 7 of D0.
  task automatic i2c_read_until_hang(int addr);
    bit ack;
    pec = '0;
    i2c_start();
    i2c_send({7'(I2C_ADDR), 1'b0}, ack);
    i2c_send(8'(addr >> 8), ack);
    i2c_send(8'(addr), ack);
    i2c_start();
    i2c_send({7'(I2C_ADDR), 1'b1}, ack);
    expect_eq(ack, 1, "acknowledge of address + R before the hang");
  endtask

  function automatic logic [15:0] timeouts_of(logic [31:0] stat);
    return stat[31:16];
  endfunction

  task automatic expect_timeouts(int count, string what);
    logic [31:0] value;
    bit err;
    apb(1'b0, REG_I2C_STAT, '0, value, err);
    expect_eq(timeouts_of(value), count, {"I2C_STAT.TIMEOUTS ", what});
  endtask

  task automatic test_i2c_timeout();
    logic        [31:0] value;
    logic        [ 7:0] acks;
    logic        [ 7:0] d0;
    logic               seen;
    bit                 err;
    int unsigned        n;
    int unsigned        w;
    int                 limit;
    int                 timeouts = 0;

    apb_expect(REG_I2C_CFG, {16'(TIMEOUT_RESET), 16'(I2C_ADDR)}, "I2C_CFG reset value");
    expect_timeouts(0, "after reset");
    apb_write(REG_I2C_CFG, {16'd2, 16'(I2C_ADDR)});
    limit = 2 * TIMEOUT_UNIT;

    // Hung read. D0 = 0x55 starts with a 0, so the target holds sda low.
    apb_write(REG_AFE_VT, 32'h0000_0055);
    i2c_read_until_hang(REG_AFE_VT);
    n = fall_cycle;
    sda_release_cycle = 0;
    wait_cycle(n + I2C_HOLD);
    expect_eq(sda_oe, 1, "target sends bit 7 of D0 before the hang");
    wait_cycle(n + I2C_SEEN + limit);
    expect_eq(sda_oe, 1, "sda held in the cycle of the timeout");
    apb(1'b0, REG_EVENT, '0, value, err);
    expect_eq(apb_access_cycle, n + I2C_SEEN + limit + 1, "bench: EVENT read cycle");
    expect_eq(value[EVENT_I2C_TIMEOUT], 0, "EVENT.I2C_TIMEOUT at n+19+L");
    expect_eq(sda_release_cycle, n + I2C_SEEN + limit + 1, "sda release after a hung read");
    timeouts++;
    expect_timeouts(timeouts, "after a hung read");

    // One timeout per low period, and sda stays released
    tick(2 * limit);
    expect_eq(sda_oe, 0, "sda while scl stays low after the timeout");
    expect_timeouts(timeouts, "while scl stays low");
    apb(1'b0, REG_EVENT, '0, value, err);
    expect_eq(value[EVENT_I2C_TIMEOUT], 1, "EVENT.I2C_TIMEOUT after a hung read");
    apb_write(REG_EVENT, 32'b1 << EVENT_I2C_TIMEOUT);
    apb(1'b0, REG_EVENT, '0, value, err);
    expect_eq(value[EVENT_I2C_TIMEOUT], 0, "EVENT.I2C_TIMEOUT after its clear");

    // Recovery without reset: stop, then correct transfers
    i2c_stop();
    i2c_read(REG_AFE_VT, value, acked);
    expect_eq(acked, 1, "acknowledge of a read after the timeout");
    expect_eq(value, 32'h0000_0055, "AFE_VT read after the timeout");
    i2c_write(REG_AFE_VT, 32'h0000_0066, acked);
    expect_eq(acked, 1, "acknowledge of a write after the timeout");
    apb_expect(REG_AFE_VT, 32'h0000_0066, "AFE_VT written after the timeout");

    // Hung write. The master stops after D0 while the target acknowledges it.
    d0  = 8'h3C;
    pec = '0;
    i2c_start();
    i2c_send({7'(I2C_ADDR), 1'b0}, acked);
    i2c_send(8'(REG_AFE_VT >> 8), acked);
    i2c_send(8'(REG_AFE_VT), acked);
    for (int b = 7; b >= 0; b--) i2c_bit(d0[b], seen);
    crc_byte(d0);
    n = fall_cycle;
    sda_release_cycle = 0;
    wait_cycle(n + I2C_HOLD - 1);
    expect_eq(sda_oe, 0, "acknowledge of D0 in n+99");
    tick();
    expect_eq(sda_oe, 1, "target acknowledges D0 in n+100 before the hang");
    wait_cycle(n + I2C_SEEN + limit + 1);
    apb(1'b0, REG_EVENT, '0, value, err);
    expect_eq(apb_access_cycle, n + I2C_SEEN + limit + 2, "bench: EVENT read cycle");
    expect_eq(value[EVENT_I2C_TIMEOUT], 1, "EVENT.I2C_TIMEOUT at n+20+L");
    expect_eq(sda_release_cycle, n + I2C_SEEN + limit + 1, "sda release after a hung write");
    timeouts++;

    // The master carries on with the cut write: nothing is acknowledged or written.
    i2c_bit(1'b1, seen);
    expect_eq(seen, 1, "acknowledge slot of D0 after the timeout");
    for (int k = 1; k < 4; k++) begin
      i2c_send(8'(k), acked);
      expect_eq(acked, 0, $sformatf("acknowledge of D%0d after the timeout", k));
    end
    i2c_send(pec, acked);
    expect_eq(acked, 0, "acknowledge of the PEC after the timeout");
    i2c_stop();
    apb_expect(REG_AFE_VT, 32'h0000_0066, "AFE_VT after the cut write");
    apb(1'b0, REG_I2C_STAT, '0, value, err);
    expect_eq(value, {16'(timeouts), 16'd1}, "I2C_STAT after the cut write");
    i2c_write(REG_AFE_VT, 32'h0000_0077, acked);
    expect_eq(acked, 1, "acknowledge of a write after the cut write");
    apb_expect(REG_AFE_VT, 32'h0000_0077, "AFE_VT after the cut write and a new one");

    // A low phase of exactly L cycles passes, one more cycle is a timeout.
    // Rise 39 is bit 4 of D1.
    apb_write(REG_I2C_CFG, {16'd1, 16'(I2C_ADDR)});
    stretch_at = 39;
    stretch = TIMEOUT_UNIT - scl_low;
    i2c_write_acks(REG_AFE_VT, 32'h0000_0088, acks);
    expect_eq(acks, 8'hFF, "acknowledges with a low phase of L cycles");
    apb_expect(REG_AFE_VT, 32'h0000_0088, "AFE_VT after a low phase of L cycles");
    expect_timeouts(timeouts, "after a low phase of L cycles");
    stretch = TIMEOUT_UNIT - scl_low + 1;
    i2c_write_acks(REG_AFE_VT, 32'h0000_0099, acks);
    expect_eq(acks, 8'h0F, "acknowledges with a low phase of L + 1 cycles");
    apb_expect(REG_AFE_VT, 32'h0000_0088, "AFE_VT after a low phase of L + 1 cycles");
    timeouts++;
    expect_timeouts(timeouts, "after a low phase of L + 1 cycles");

    // TIMEOUT at 0 is off
    apb_write(REG_I2C_CFG, {16'd0, 16'(I2C_ADDR)});
    stretch = 40 * TIMEOUT_UNIT;
    i2c_write_acks(REG_AFE_VT, 32'h0000_00AA, acks);
    expect_eq(acks, 8'hFF, "acknowledges with the timeout off");
    apb_expect(REG_AFE_VT, 32'h0000_00AA, "AFE_VT with the timeout off");
    expect_timeouts(timeouts, "with the timeout off");
    stretch_at = -1;

    // scl held low on an idle bus
    apb_write(REG_I2C_CFG, {16'd2, 16'(I2C_ADDR)});
    tick(SCL_LOW);
    scl_drive = 1'b0;
    tick(I2C_SEEN + limit + 4);
    expect_eq(sda_oe, 0, "sda with scl held low on an idle bus");
    timeouts++;
    expect_timeouts(timeouts, "with scl held low on an idle bus");
    scl_drive = 1'b1;
    tick(SCL_HIGH);
    i2c_write(REG_AFE_VT, 32'h0000_0044, acked);
    expect_eq(acked, 1, "acknowledge of a write after an idle timeout");

    // TIMEOUT lowered below the time already spent low: timeout in w+1
    apb_write(REG_I2C_CFG, {16'd100, 16'(I2C_ADDR)});
    i2c_read_until_hang(REG_AFE_VT);
    tick(8 * TIMEOUT_UNIT);
    expect_eq(sda_oe, 1, "sda before TIMEOUT is lowered");
    sda_release_cycle = 0;
    apb_write(REG_I2C_CFG, {16'd4, 16'(I2C_ADDR)});
    w = apb_access_cycle;
    tick(4);
    expect_eq(sda_release_cycle, w + 2, "sda release after TIMEOUT is lowered");
    timeouts++;
    expect_timeouts(timeouts, "after TIMEOUT is lowered");
    i2c_stop();
    i2c_read(REG_AFE_VT, value, acked);
    expect_eq(value, 32'h0000_0044, "AFE_VT read after the last timeout");
    apb_write(REG_I2C_CFG, {16'(TIMEOUT_RESET), 16'(I2C_ADDR)});
  endtask

  // Without the target the fields read 0 and the bus is ignored
  task automatic test_i2c_removed();
    logic [31:0] value;
    bit err;
    apb_expect(REG_I2C_CFG, 0, "I2C_CFG without the target");
    apb_write(REG_I2C_CFG, 32'hFFFF_FFFF);
    apb_expect(REG_I2C_CFG, 0, "I2C_CFG written without the target");
    scl_drive = 1'b0;
    tick(40 * TIMEOUT_UNIT);
    scl_drive = 1'b1;
    apb_expect(REG_I2C_STAT, 0, "I2C_STAT without the target");
    apb(1'b0, REG_EVENT, '0, value, err);
    expect_eq(value[EVENT_I2C_TIMEOUT], 0, "EVENT.I2C_TIMEOUT without the target");
    expect_eq(sda_oe, 0, "sda_oe without the target");
  endtask

  // ---------------------------------------------------------------------
  // FAST-VID GLITCH FILTER
  // Edges here are timed in time units (UNIT per cycle) and drift against clk.
  // ---------------------------------------------------------------------

  localparam int GLITCH_AT = 35;  // units after an edge
  localparam int GLITCH = 2 * UNIT;  // widest pulse that is always removed

  bit data_across;  // data glitch centred on the rising edge instead

  // One bit: data set at the falling edge, then the low and high phases.
  // A glitch is placed GLITCH_AT units into a phase.
  task automatic fvid_timed_edge(input logic value, input int high, input int low,
                                 input bit clock_glitch, input bit data_glitch, output logic seen);
    fvid_drive = value;
    if (clock_glitch) begin
      #(GLITCH_AT);
      fvid_clk = 1'b1;
      #(GLITCH);
      fvid_clk = 1'b0;
      #(low - GLITCH_AT - GLITCH);
    end else if (data_glitch && data_across) begin
      #(low - GLITCH / 2);
      fvid_drive = !fvid_drive;
      #(GLITCH / 2);
    end else begin
      #(low);
    end
    seen = fvid_drive && !fvid_data_oe;
    fvid_clk = 1'b1;
    if (data_glitch && data_across) begin
      #(GLITCH / 2);
      fvid_drive = !fvid_drive;
      #(high - GLITCH / 2);
    end else if (clock_glitch || data_glitch) begin
      #(GLITCH_AT);
      if (clock_glitch) fvid_clk = 1'b0;
      if (data_glitch) fvid_drive = !fvid_drive;
      #(GLITCH);
      fvid_clk = 1'b1;
      if (data_glitch) fvid_drive = !fvid_drive;
      #(high - GLITCH_AT - GLITCH);
    end else begin
      #(high);
    end
    fvid_clk = 1'b0;
  endtask

  task automatic fvid_frame_timed(input int rail_field, input int cmd, input int payload,
                                  input int high, input int low, input bit clock_glitches,
                                  input bit data_glitches, output logic [1:0] code,
                                  output logic [15:0] data);
    logic [22:0] request;
    logic [18:0] response;
    logic seen;
    request = {2'(rail_field), 4'(cmd), 16'(payload), 1'b0};
    request[0] = ^request[22:1];
    #(3);
    fvid_timed_edge(1'b0, high, low, clock_glitches, data_glitches, seen);
    for (int b = 22; b >= 0; b--) begin
      fvid_timed_edge(request[b], high, low, clock_glitches, data_glitches, seen);
    end
    fvid_timed_edge(1'b1, high, low, clock_glitches, 1'b0, seen);
    for (int b = 18; b >= 0; b--) begin
      fvid_timed_edge(1'b1, high, low, clock_glitches, 1'b0, seen);
      response[b] = seen;
    end
    code = response[18:17];
    data = response[16:1];
    expect_eq(^response, 0, "parity of the fast-VID response");
    tick(4);
  endtask

  task automatic test_fvid_filter();
    logic [31:0] stat_before;
    logic [31:0] value;
    bit          err;
    int          targets = vid_strobes[0];

    // Delay of the filter: edge 23 to the target, edge 24 to the first answer bit
    fvid_rise_cycles.delete();
    fvid_drive_cycle = 0;
    fvid_frame(0, FVID_SET_TARGET, 1200, code, data);
    expect_eq(code, FVID_ACK, "code of the timed SET_TARGET");
    expect_eq(vid_cycle, fvid_rise_cycles[23] + FVID_TAKEN + 1, "target strobe after edge 23");
    expect_eq(fvid_drive_cycle, fvid_rise_cycles[24] + FVID_TAKEN + 1,
              "first answer bit after edge 24");

    // 25 MHz at 40 and 60% duty, the worst the host may use
    fvid_frame_timed(0, FVID_SET_TARGET, 1300, 51, 77, 1'b0, 1'b0, code, data);
    expect_eq(code, FVID_ACK, "code at 25 MHz, 40% high");
    expect_eq(vid_seen[0], 1300, "target at 25 MHz, 40% high");
    fvid_frame_timed(0, FVID_READ_TELEMETRY, 2, 77, 51, 1'b0, 1'b0, code, data);
    expect_eq(code, FVID_ACK, "code at 25 MHz, 60% high");
    expect_eq(data, 1234, "DAC code at 25 MHz, 60% high");

    // Phases of 3.1 cycles, just above the narrowest pulse that always passes
    fvid_frame_timed(0, FVID_SET_TARGET, 1400, 31, 97, 1'b0, 1'b0, code, data);
    expect_eq(code, FVID_ACK, "code with 9.7 ns high phases");
    expect_eq(vid_seen[0], 1400, "target with 9.7 ns high phases");
    fvid_frame_timed(0, FVID_SET_TARGET, 1500, 97, 31, 1'b0, 1'b0, code, data);
    expect_eq(code, FVID_ACK, "code with 9.7 ns low phases");
    expect_eq(vid_seen[0], 1500, "target with 9.7 ns low phases");

    // 2-cycle glitches on the clock in every phase and on every request bit
    fvid_frame_timed(0, FVID_SET_TARGET, 1555, 64, 64, 1'b1, 1'b1, code, data);
    expect_eq(code, FVID_ACK, "code with glitches");
    expect_eq(vid_seen[0], 1555, "target with glitches");

    // 2-cycle data glitches centred on every request edge, at 40% duty
    data_across = 1'b1;
    fvid_frame_timed(0, FVID_SET_TARGET, 1577, 51, 77, 1'b0, 1'b1, code, data);
    data_across = 1'b0;
    expect_eq(code, FVID_ACK, "code with data glitches across the edges");
    expect_eq(vid_seen[0], 1577, "target with data glitches across the edges");

    // 2-cycle clock pulses on an idle port with the data wire low would
    // each be a start bit without the filter.
    apb(1'b0, REG_FVID_STAT, '0, stat_before, err);
    fvid_drive = 1'b0;
    repeat (5) begin
      #(3 * UNIT + 3);
      fvid_clk = 1'b1;
      #(GLITCH);
      fvid_clk = 1'b0;
    end
    tick(2 * FVID_HALF);
    fvid_drive = 1'b1;
    tick(2 * FVID_HALF);
    fvid_frame(0, FVID_SET_TARGET, 1666, code, data);
    expect_eq(code, FVID_ACK, "code after idle clock glitches");
    expect_eq(vid_seen[0], 1666, "target after idle clock glitches");
    apb(1'b0, REG_FVID_STAT, '0, value, err);
    expect_eq(value, stat_before + 1, "FVID_STAT after idle clock glitches");
    expect_eq(vid_strobes[0], targets + 7, "target strobes of the filter test");
  endtask

  initial begin
    string name;
    if (!$value$plusargs("test=%s", name)) name = "serial";
    stat.afe_rail = '0;
    stat.afe = '0;
    stat.comp = '0;
    stat.phm = '0;
    stat.atr = '0;
    stat.prot = '0;
    stat.tlm = '0;
    stat.wrap = '0;
    stat.stage_fault = '0;
    stat.log_valid = 1'b0;
    stat.log_head = '0;
    stat.log_count = '0;
    stat.log_dropped = '0;
    rail.state = '{default: RAIL_OFF};
    rail.run = '0;
    rail.ss_done = '0;
    rail.ramp_busy = '0;
    rail.settled = '0;
    rail.dac = '0;
    rail.vref = '0;
    safe.safe = '0;
    safe.safe_low = '0;
    safe.shutdown = '0;
    safe.pgood = '0;
    vid_strobes = '{0, 0};
    rst_n = 1'b0;
    tick(4);
    rst_n = 1'b1;
    tick(4);
    if (I2C_EN) begin
      test_i2c();
      test_i2c_timeout();
      test_i2c_hold();
      expect_eq(hold_changes > 0, 1, "sda_oe changes checked against the scl fall");
    end else begin
      test_i2c_removed();
    end
    test_fvid();
    test_fvid_filter();
    $display("MEASURE host serial: %0d checks, %0d sda_oe changes at n+%0d", checks, hold_changes,
             I2C_HOLD);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
