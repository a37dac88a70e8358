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
  localparam int SCL_HIGH = 120;
  localparam int SDA_LAG = 30;  // data change after the falling edge of scl
  localparam int I2C_ADDR = 'h60;
  localparam int FVID_HALF = 6;  // half period of fvid_clk in cycles, 26.7 MHz

  localparam int REG_EVENT = 'h00C;
  localparam int REG_ERR_INFO = 'h018;
  localparam int REG_AFE_VT = 'h040;
  localparam int REG_I2C_STAT = 'h064;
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

  logic [7:0] pec;
  int         rise_count;  // rising edges of scl from i2c_bit, for timed collisions
  bit         glitch;  // add a 15-cycle pulse to every bit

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
    tick(SCL_LOW - SDA_LAG);
    scl_drive = 1'b1;
    tick(SCL_HIGH / 2);
    sda_drive = 1'b1;
    tick(SCL_LOW);
  endtask

  // One clock with scl starting low; returns the wire level at the rising edge
  task automatic i2c_bit(input logic value, output logic seen);
    tick(SDA_LAG);
    sda_drive = value;
    tick(SCL_LOW - SDA_LAG);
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
    scl_drive = 1'b0;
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

  task automatic fvid_edge(input logic value, output logic seen);
    fvid_drive = value;
    tick(FVID_HALF);
    fvid_clk = 1'b1;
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

  logic [31:0] read_value;
  bit          acked;
  logic [ 1:0] code;
  logic [15:0] data;
  int          vid_strobes[2];
  dac_t        vid_seen   [2];
  bit          fast_seen  [2];

  always @(posedge clk) begin
    for (int r = 0; r < 2; r++) begin
      if (rst_n && vid.valid[r]) begin
        vid_strobes[r]++;
        vid_seen[r]  = vid.target[r];
        fast_seen[r] = vid.fast[r];
      end
    end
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
    if (I2C_EN) test_i2c();
    test_fvid();
    $display("MEASURE host serial: %0d checks", checks);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
