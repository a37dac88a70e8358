`timescale 1ps / 1ps

module tb_gls;
  import vgv_regs_tb_pkg::*;

  localparam int PHASES = 16;
  localparam int RAIL_PHASES = 8;  // rail 0 runs phases 0 to 7
  localparam int PWM_HIGH = 2;
  localparam int PWM_LOW = 1;
  localparam int PWM_TRI = 0;
  localparam real PERIOD_S = 3.125e-9;

  // SETTINGS OF RAIL 0
  localparam int PERIOD = 640;
  localparam int MAX_DUTY = 192;
  localparam int MIN_ON = 4;
  localparam int MIN_OFF = 4;
  localparam int DEAD_RISE = 32;
  localparam int DEAD_FALL = 32;
  localparam int BOOT_TARGET = 1600;  // 0.8 V
  localparam int SLEW = 10;
  localparam int KI = 20;  // eight-phase set of the compensator note
  localparam int B0 = 32000;
  localparam int B1 = -31899;
  localparam int A1 = 63992;
  localparam int A2 = 0;
  localparam int LOAD_AMPS = 60;
  localparam real BAND_MV = 6.0;
  localparam real CUT_BAND_MV = 10.0;  // one pulse of eight cut short
  localparam real PGOOD_BAND_MV = 50.0;  // reset power-good band

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;  // rising edges so far

  always begin
    #1562 clk = 1'b1;
    #1563 clk = 1'b0;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // DUT PORTS
  wire [23:0] dac_code;
  logic [1:0] err_valid = '0;
  logic [17:0] err_data = '0;
  wire iadc_req_valid;
  logic iadc_req_ready = 1'b1;
  wire [3:0] iadc_req_chan;
  logic iadc_rsp_valid = 1'b0;
  logic [3:0] iadc_rsp_chan = '0;
  logic [9:0] iadc_rsp_data = '0;
  wire vt_req_valid;
  logic vt_req_ready = 1'b1;
  wire vt_req_chan;
  logic vt_rsp_valid = 1'b0;
  logic vt_rsp_chan = 1'b0;
  logic [11:0] vt_rsp_data = '0;
  wire [31:0] pwm_cmd;
  wire [79:0] pwm_fine;
  logic [15:0] stage_fault = '0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  wire pready;
  wire [31:0] prdata;
  wire pslverr;
  logic scl = 1'b1;
  logic sda_in = 1'b1;
  wire sda_oe;
  logic fvid_clk = 1'b0;
  logic fvid_data_in = 1'b1;
  wire fvid_data_oe;
  wire fvid_alert_oe;
  wire [1:0] pgood;
  wire alert_oe;

  vgv_top dut (
      .clk(clk),
      .rst_n(rst_n),
      .dac_code(dac_code),
      .err_valid(err_valid),
      .err_data(err_data),
      .iadc_req_valid(iadc_req_valid),
      .iadc_req_ready(iadc_req_ready),
      .iadc_req_chan(iadc_req_chan),
      .iadc_rsp_valid(iadc_rsp_valid),
      .iadc_rsp_chan(iadc_rsp_chan),
      .iadc_rsp_data(iadc_rsp_data),
      .vt_req_valid(vt_req_valid),
      .vt_req_ready(vt_req_ready),
      .vt_req_chan(vt_req_chan),
      .vt_rsp_valid(vt_rsp_valid),
      .vt_rsp_chan(vt_rsp_chan),
      .vt_rsp_data(vt_rsp_data),
      .pwm_cmd(pwm_cmd),
      .pwm_fine(pwm_fine),
      .stage_fault(stage_fault),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .pready(pready),
      .prdata(prdata),
      .pslverr(pslverr),
      .scl(scl),
      .sda_in(sda_in),
      .sda_oe(sda_oe),
      .fvid_clk(fvid_clk),
      .fvid_data_in(fvid_data_in),
      .fvid_data_oe(fvid_data_oe),
      .fvid_alert_oe(fvid_alert_oe),
      .pgood(pgood),
      .alert_oe(alert_oe)
  );

  // ERRORS
  int errors = 0;

  task automatic fail(input string message);
    errors++;
    if (errors <= 30) $display("ERROR %0t ps, cycle %0d: %s", $time, cycle, message);
  endtask

  // X AND Z ON CONTROL OUTPUTS
  // Checked at every falling edge from the first cycle after reset to the
  // end. Each output is reported once, at its first unknown bit.
  bit x_check = 1'b0;
  logic [14:0] x_seen = '0;

  task automatic check_known(input int index, input string name, input logic [79:0] value,
                             input int width);
    for (int b = 0; b < width; b++)
    if (value[b] !== 1'b0 && value[b] !== 1'b1) begin
      if (!x_seen[index]) fail($sformatf("%s[%0d] is %b after reset", name, b, value[b]));
      x_seen[index] = 1'b1;
      return;
    end
  endtask

  always @(negedge clk)
    if (x_check) begin
      check_known(0, "pwm_cmd", 80'(pwm_cmd), 32);
      check_known(1, "pwm_fine", pwm_fine, 80);
      check_known(2, "dac_code", 80'(dac_code), 24);
      check_known(3, "iadc_req_valid", 80'(iadc_req_valid), 1);
      check_known(4, "iadc_req_chan", 80'(iadc_req_chan), 4);
      check_known(5, "vt_req_valid", 80'(vt_req_valid), 1);
      check_known(6, "vt_req_chan", 80'(vt_req_chan), 1);
      check_known(7, "pgood", 80'(pgood), 2);
      check_known(8, "alert_oe", 80'(alert_oe), 1);
      check_known(9, "pready", 80'(pready), 1);
      check_known(10, "pslverr", 80'(pslverr), 1);
      check_known(11, "prdata", 80'(prdata), 32);
      check_known(12, "sda_oe", 80'(sda_oe), 1);
      check_known(13, "fvid_data_oe", 80'(fvid_data_oe), 1);
      check_known(14, "fvid_alert_oe", 80'(fvid_alert_oe), 1);
    end

  // FILLER DATA
  // Ports carry changing data while their valid is low. An xorshift per
  // port, not $urandom, so that every simulator drives the same values and
  // runs of the netlist and the RTL can be compared pin for pin.
  function automatic logic [31:0] xorshift(input logic [31:0] value);
    logic [31:0] next;
    next = value ^ (value << 13);
    next = next ^ (next >> 17);
    return next ^ (next << 5);
  endfunction

  logic [31:0] err_filler = 32'h1234_5678;
  logic [31:0] adc_filler = 32'h9abc_def1;
  logic [31:0] apb_filler = 32'h0f1e_2d3c;

  // PLANT
  // Rail 0 only: eight phases into one output capacitor. A command takes
  // effect fine/32 of a cycle after the rising edge that set it.
  real vin = 12.0;
  real inductance = 100.0e-9;
  real dcr = 0.2e-3;
  real capacitance = 5.0e-3;
  real esr = 0.2e-3;
  real phase_current[PHASES];
  int stage_state[PHASES];
  real cap_voltage = 0.0;
  real vout = 0.0;
  real load = 0.0;

  function automatic int command(input int phase);
    return int'(pwm_cmd[2*phase+:2]);
  endfunction

  function automatic int fine(input int phase);
    return int'(pwm_fine[5*phase+:5]);
  endfunction

  // Charge that one phase delivers over an interval in one stage state
  function automatic real advance(input int phase, input real seconds);
    real i0;
    real i1;
    real node;
    real slope;
    i0 = phase_current[phase];
    if (seconds <= 0.0) return 0.0;
    if (stage_state[phase] == PWM_HIGH) node = vin;
    else if (stage_state[phase] == PWM_LOW) node = 0.0;
    else if (i0 > 0.0) node = 0.0;
    else if (i0 < 0.0) node = vin;
    else return 0.0;
    slope = (node - vout - i0 * dcr) / inductance;
    i1 = i0 + slope * seconds;
    if (stage_state[phase] == PWM_TRI && i0 * i1 <= 0.0) begin
      phase_current[phase] = 0.0;
      return 0.5 * i0 * (-i0 / slope);
    end
    phase_current[phase] = i1;
    return 0.5 * (i0 + i1) * seconds;
  endfunction

  initial
    for (int p = 0; p < PHASES; p++) begin
      phase_current[p] = 0.0;
      stage_state[p] = PWM_TRI;
    end

  always @(negedge clk) begin
    real charge;
    real rail_current;
    real lead;
    charge = 0.0;
    rail_current = 0.0;
    for (int p = 0; p < RAIL_PHASES; p++) begin
      lead = real'(fine(p)) / 32.0 * PERIOD_S;
      if (command(p) != stage_state[p] && ^pwm_cmd[2*p+:2] !== 1'bx) begin
        charge += advance(p, lead);
        stage_state[p] = command(p);
        charge += advance(p, PERIOD_S - lead);
      end else charge += advance(p, PERIOD_S);
      rail_current += phase_current[p];
    end
    cap_voltage += (charge - load * PERIOD_S) / capacitance;
    vout = cap_voltage + esr * (rail_current - load);
  end

  // ERROR ADC
  // Rail 0 is sampled in cycles 0 mod 8 and rail 1 in cycles 3 mod 8, with
  // filler data between samples.
  function automatic logic [8:0] error_code(input int rail);
    real millivolts;
    int code;
    millivolts = real'(dac_code[12*rail+:12]) * 0.5 - ((rail == 0) ? vout * 1000.0 : 0.0);
    code = (millivolts >= 0.0) ? int'($floor(millivolts + 0.5)) : -int'($floor(-millivolts + 0.5));
    if (code > 255) code = 255;
    if (code < -256) code = -256;
    return 9'(code);
  endfunction

  always @(negedge clk) begin
    err_valid[0] = (cycle % 8) == 0;
    err_valid[1] = (cycle % 8) == 3;
    err_filler = xorshift(err_filler);
    err_data[8:0] = err_valid[0] ? error_code(0) : err_filler[8:0];
    err_data[17:9] = err_valid[1] ? error_code(1) : err_filler[17:9];
  end

  // CURRENT AND VIN/TEMPERATURE ADCS
  // Always ready, in order, answering a fixed number of cycles after the
  // request: 4 ADC codes per ampere above 128, Vin at 100 codes per volt and
  // 40 degrees C at 8 codes per degree.
  localparam int IADC_LATENCY = 4;
  localparam int VT_LATENCY = 3;
  localparam int QUEUE = 32;
  logic [3:0] iadc_chan_q[QUEUE];
  logic [9:0] iadc_code_q[QUEUE];
  longint iadc_due_q[QUEUE];
  int iadc_head = 0;
  int iadc_count = 0;
  logic vt_chan_q[QUEUE];
  longint vt_due_q[QUEUE];
  int vt_head = 0;
  int vt_count = 0;

  function automatic logic [9:0] iadc_code(input int phase);
    int code;
    code = int'($floor(phase_current[phase] * 4.0 + 128.5));
    if (code < 0) code = 0;
    if (code > 1023) code = 1023;
    return 10'(code);
  endfunction

  always @(negedge clk) begin
    int slot;

    // answers first, so that a request is never answered in its own cycle
    adc_filler = xorshift(adc_filler);
    iadc_rsp_valid = 1'b0;
    iadc_rsp_chan  = adc_filler[3:0];
    iadc_rsp_data  = adc_filler[13:4];
    if (iadc_count > 0 && iadc_due_q[iadc_head] <= cycle) begin
      iadc_rsp_valid = 1'b1;
      iadc_rsp_chan = iadc_chan_q[iadc_head];
      iadc_rsp_data = iadc_code_q[iadc_head];
      iadc_head = (iadc_head + 1) % QUEUE;
      iadc_count--;
    end
    vt_rsp_valid = 1'b0;
    vt_rsp_chan  = adc_filler[14];
    vt_rsp_data  = adc_filler[26:15];
    if (vt_count > 0 && vt_due_q[vt_head] <= cycle) begin
      vt_rsp_valid = 1'b1;
      vt_rsp_chan = vt_chan_q[vt_head];
      vt_rsp_data = vt_chan_q[vt_head] ? 12'd320 : 12'(int'(vin * 100.0));
      vt_head = (vt_head + 1) % QUEUE;
      vt_count--;
    end

    // requests taken at the coming rising edge
    if (rst_n && iadc_req_valid === 1'b1 && iadc_req_ready) begin
      if (iadc_count == QUEUE) fail("current ADC queue overflow");
      else begin
        slot = (iadc_head + iadc_count) % QUEUE;
        iadc_chan_q[slot] = iadc_req_chan;
        iadc_code_q[slot] = iadc_code(int'(iadc_req_chan));
        iadc_due_q[slot] = cycle + IADC_LATENCY;
        iadc_count++;
      end
    end
    if (rst_n && vt_req_valid === 1'b1 && vt_req_ready) begin
      if (vt_count == QUEUE) fail("Vin/temperature ADC queue overflow");
      else begin
        slot = (vt_head + vt_count) % QUEUE;
        vt_chan_q[slot] = vt_req_chan;
        vt_due_q[slot] = cycle + VT_LATENCY;
        vt_count++;
      end
    end
  end

  // DEAD TIME AND PHASE ASSIGNMENT AT THE PINS
  // A command change lands at cycle * 32 + fine in fine steps. High and low
  // are separated by tri-state for at least the dead time of that direction,
  // and phases 8 to 15 belong to no rail, so they stay tri-state.
  logic [31:0] signature = '0;  // every change of a command or of the DAC code
  longint changes = 0;
  logic [11:0] last_dac = '0;
  int last_command[PHASES];
  longint last_change[PHASES];
  int previous_drive[PHASES];  // last high or low before the tri-state
  longint pulses[PHASES];

  initial
    for (int p = 0; p < PHASES; p++) begin
      last_command[p] = PWM_TRI;
      last_change[p] = 0;
      previous_drive[p] = PWM_TRI;
      pulses[p] = 0;
    end

  always @(negedge clk)
    if (x_check) begin
      if (dac_code[11:0] !== last_dac) begin
        signature = xorshift(signature ^ 32'(cycle) ^ (32'(dac_code[11:0]) << 20));
        last_dac = dac_code[11:0];
      end
      for (int p = 0; p < PHASES; p++) begin
        int now;
        longint at;
        now = command(p);
        at  = cycle * 32 + fine(p);
        if (now == 3) fail($sformatf("phase %0d shows the unused command 2'b11", p));
        if (p >= RAIL_PHASES && now != PWM_TRI)
          fail($sformatf("phase %0d is not assigned but drives %0d", p, now));
        if (now != last_command[p]) begin
          if (now != PWM_TRI && last_command[p] != PWM_TRI)
            fail($sformatf("phase %0d goes from %0d to %0d without tri-state", p,
                           last_command[p], now));
          if (now == PWM_HIGH && previous_drive[p] == PWM_LOW && at - last_change[p] < DEAD_RISE)
            fail($sformatf("phase %0d: %0d fine steps from low to high, dead time %0d", p,
                           at - last_change[p], DEAD_RISE));
          if (now == PWM_LOW && previous_drive[p] == PWM_HIGH && at - last_change[p] < DEAD_FALL)
            fail($sformatf("phase %0d: %0d fine steps from high to low, dead time %0d", p,
                           at - last_change[p], DEAD_FALL));
          signature = xorshift(signature ^ 32'(at) ^ (32'(p) << 24) ^ (32'(now) << 28));
          changes++;
          if (now == PWM_HIGH) pulses[p]++;
          if (last_command[p] != PWM_TRI) previous_drive[p] = last_command[p];
          last_command[p] = now;
          last_change[p]  = at;
        end
      end
    end

  // APB
  // Signals change at the falling edge and PREADY is read just before the
  // rising edge that samples it. Every transfer has exactly one wait state.
  task automatic apb(input bit write, input logic [11:0] address, input logic [31:0] data,
                     output logic [31:0] read_data);
    int access_cycles;
    bit ready;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    apb_filler = xorshift(apb_filler);
    pwdata = write ? data : apb_filler;
    pstrb = write ? 4'hf : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    access_cycles = 0;
    do begin
      #1500;
      access_cycles++;
      ready = pready === 1'b1;
      if (!ready) @(negedge clk);
    end while (!ready && access_cycles < 16);
    read_data = prdata;
    if (access_cycles != 2)
      fail($sformatf("APB %s at 0x%03x took %0d access cycles, not 2", write ? "write" : "read",
                     address, access_cycles));
    if (pslverr !== 1'b0)
      fail($sformatf("APB %s at 0x%03x answered with an error", write ? "write" : "read", address));
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic wr(input logic [11:0] address, input logic [31:0] data);
    logic [31:0] unused;
    apb(1'b1, address, data, unused);
  endtask

  task automatic rd(input logic [11:0] address, output logic [31:0] data);
    apb(1'b0, address, '0, data);
  endtask

  task automatic rd_expect(input logic [11:0] address, input logic [31:0] expected);
    logic [31:0] data;
    rd(address, data);
    if (data !== expected)
      fail($sformatf("read of 0x%03x gave 0x%08x, expected 0x%08x", address, data, expected));
  endtask

  task automatic load_bank(input int bank);
    wr(bank_reg(0, bank, 0), 32'(KI) & 32'h3ffff);
    wr(bank_reg(0, bank, 1), 32'(B0) & 32'h3ffff);
    wr(bank_reg(0, bank, 2), 32'(B1) & 32'h3ffff);
    wr(bank_reg(0, bank, 3), 32'(A1) & 32'h3ffff);
    wr(bank_reg(0, bank, 4), 32'(A2) & 32'h3ffff);
  endtask

  task automatic wait_not_pending();
    logic [31:0] status;
    int polls;
    polls = 0;
    do begin
      rd(rail_reg(0, R_STATUS), status);
      polls++;
    end while ((status[STATUS_COMMIT_PENDING] || status[STATUS_SWAP_PENDING]) && polls < 400);
    if (polls == 400) fail("commit or swap still pending");
  endtask

  // PROTECTION LATENCY
  // A stage flag that rises between edges, early in a pulse, must take the
  // phase to tri-state in the register that the third rising edge loads,
  // counting the first edge that samples the flag. The cut pulse must not
  // start again in the same period.
  task automatic stage_flag_cut(input int phase);
    int waited;
    int previous;
    bit started;
    waited = 0;
    previous = command(phase);
    do begin
      @(negedge clk);
      started = previous != PWM_HIGH && command(phase) == PWM_HIGH;
      previous = command(phase);
      waited++;
    end while (!started && waited < 4 * PERIOD);
    if (!started) begin
      fail($sformatf("phase %0d never started a pulse for the stage-flag test", phase));
      return;
    end
    @(posedge clk);
    #1100 stage_fault[phase] = 1'b1;
    repeat (3) @(posedge clk);
    @(negedge clk);
    $display("stage flag on phase %0d: command %0d in cycle n+3", phase, command(phase));
    if (command(phase) != PWM_TRI)
      fail($sformatf("phase %0d shows %0d, not tri-state, 3 cycles after its stage flag", phase,
                     command(phase)));
    stage_fault[phase] = 1'b0;
    repeat (PERIOD / 2) begin
      @(negedge clk);
      if (command(phase) == PWM_HIGH) begin
        fail($sformatf("phase %0d restarted the pulse its stage flag cut", phase));
        break;
      end
    end
  endtask

  // REGULATION
  real vout_min;
  real vout_max;

  task automatic check_regulation(input int window_cycles, input real band_mv, input string what);
    real expected;
    vout_min = 1.0e9;
    vout_max = -1.0e9;
    repeat (window_cycles) begin
      @(negedge clk);
      if (vout < vout_min) vout_min = vout;
      if (vout > vout_max) vout_max = vout;
    end
    expected = real'(dac_code[11:0]) * 0.5e-3;
    $display("%s: vout %.4f to %.4f V, DAC %.4f V", what, vout_min, vout_max, expected);
    if (vout_min < expected - band_mv * 1.0e-3 || vout_max > expected + band_mv * 1.0e-3)
      fail($sformatf("%s: output %.4f to %.4f V outside %.1f mV of %.4f V", what, vout_min,
                     vout_max, band_mv, expected));
  endtask

  // OVERSHOOT
  // From the enable to the end the output must not pass the DAC code by more
  // than the power-good band, which bounds the end of soft start.
  bit overshoot_armed = 0;
  real overshoot_mv = -1.0e9;

  always @(negedge clk)
    if (overshoot_armed && vout * 1000.0 - real'(dac_code[11:0]) * 0.5 > overshoot_mv)
      overshoot_mv = vout * 1000.0 - real'(dac_code[11:0]) * 0.5;

  // TRACE
  // +trace=N prints the output every N cycles.
  int trace_cycles = 0;

  initial begin
    void'($value$plusargs("trace=%d", trace_cycles));
    if (trace_cycles > 0)
      forever begin
        repeat (trace_cycles) @(posedge clk);
        $display("trace cycle %0d vout %.4f V dac %0d load %.0f A", cycle, vout, dac_code[11:0],
                 load);
        $fflush();
      end
  end

  // TEST
  int soft_start_slew = 20;  // mV/us
  int settle_us = 25;
  int window_us = 5;

  initial begin
    logic [31:0] status;
    longint start_cycle;
    void'($value$plusargs("soft_start_slew=%d", soft_start_slew));


    void'($value$plusargs("settle_us=%d", settle_us));
    void'($value$plusargs("window_us=%d", window_us));

    // reset from X, then every control output must be known
    repeat (20) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    x_check = 1'b1;
    rd_expect(REG_ID, 32'h5647_0001);
    rd_expect(REG_BUILD, 32'h0000_100f);
    start_cycle = cycle;

    // Vin and temperature every microsecond, so that the rail can start early
    wr(REG_AFE_VT, 32'd320);

    // phases 0 to 7 on rail 0, untrimmed current ADC
    for (int p = 0; p < RAIL_PHASES; p++) begin
      wr(phase_reg(p, P_IADC), 32'd128 | (32'd2048 << 16));
      wr(phase_reg(p, P_CTRL), 32'b1);
    end

    // rail set-up, bank 1 made active, then bank 0 filled too
    wr(rail_reg(0, R_PWM_PERIOD), 32'(PERIOD) | (32'(MAX_DUTY) << 16));
    wr(rail_reg(0, R_PWM_MIN), 32'(MIN_ON) | (32'(MIN_OFF) << 8));
    wr(rail_reg(0, R_PWM_DEAD), 32'(DEAD_RISE) | (32'(DEAD_FALL) << 8));
    wr(rail_reg(0, R_REF_TARGET),
       32'(BOOT_TARGET) | (32'(SLEW) << 16) | (32'(soft_start_slew) << 24));
    wr(rail_reg(0, R_REF_LL), 32'd0 | (32'd3 << 16));
    wr(rail_reg(0, R_PHM_CTRL), (32'd8 << 8) | (32'd1 << 16) | (32'd16 << 24));
    wr(rail_reg(0, R_PROT_VOLT), 32'd2200 | (32'd1200 << 16));
    wr(rail_reg(0, R_PROT_OCP), 32'd480 | (32'd4 << 16));
    wr(rail_reg(0, R_PROT_TOCP), 32'd6400 | (32'd50 << 16));
    wr(rail_reg(0, R_PROT_RESP), 32'd0 | (32'd3 << 4) | (32'd1250 << 16));
    load_bank(1);
    wr(rail_reg(0, R_CMD), (32'b1 << CMD_COMMIT) | (32'b1 << CMD_SWAP));
    wait_not_pending();
    load_bank(0);
    rd_expect(rail_reg(0, R_PWM_PERIOD), 32'(PERIOD) | (32'(MAX_DUTY) << 16));
    rd(rail_reg(0, R_STATUS), status);
    if (!status[STATUS_BANK_SEL]) fail("bank 1 is not active after the swap");

    // enable once the first Vin result is in, then soft start
    repeat (200) @(posedge clk);
    wr(rail_reg(0, R_CTRL), 32'b1);
    overshoot_armed = 1;
    $display("rail 0 enabled at cycle %0d", cycle);
    do begin
      repeat (200) @(posedge clk);
      rd(rail_reg(0, R_STATUS), status);
    end while ((status[2:0] != 3'd3 || !status[STATUS_SS_DONE]) && cycle < start_cycle + 40000);
    $display("rail 0 state %0d, soft start done %0d at cycle %0d, vout %.4f V", status[2:0],
             status[STATUS_SS_DONE], cycle, vout);
    if (status[2:0] != 3'd3 || !status[STATUS_SS_DONE]) begin
      fail("rail 0 not in regulation");
      $display("TEST FAILED with %0d errors", errors);
      $finish;
    end

    // settle, then hold the band at no load, and with +load_step under load
    repeat (settle_us * 320) @(posedge clk);
    check_regulation(window_us * 320, BAND_MV, "no load");
    if (pgood !== 2'b01) fail($sformatf("pgood is %b, expected 01", pgood));
    if ($test$plusargs("load_step")) begin
      load = real'(LOAD_AMPS);
      repeat (settle_us * 320) @(posedge clk);
      check_regulation(window_us * 320, BAND_MV, "load");
    end

    // one pulse cut by its stage flag, then the band again
    stage_flag_cut(3);
    check_regulation(window_us * 320, CUT_BAND_MV, "after the stage flag");
    if (pgood !== 2'b01) fail($sformatf("pgood is %b at the end, expected 01", pgood));
    for (int p = 0; p < RAIL_PHASES; p++)
    if (pulses[p] == 0) fail($sformatf("phase %0d never fired", p));
    $display("largest output above the DAC code after the enable: %.1f mV", overshoot_mv);
    if (overshoot_mv > PGOOD_BAND_MV)
      fail($sformatf("output %.1f mV above the DAC code, past the power-good band", overshoot_mv));

    $display("%0d cycles after reset, pin signature %08x over %0d command changes",
             cycle - start_cycle, signature, changes);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  // WATCHDOG
  initial begin
    #(64'd400_000 * 64'd3125);
    fail("watchdog: 400,000 cycles");
    $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
