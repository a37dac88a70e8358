module tb_top
  import vgv_pkg::*;
  import vgv_tb_pkg::*;
  import vgv_regs_tb_pkg::*;
#(
    parameter bit RAIL1_EN = 1'b1,
    parameter bit ATR_EN = 1'b1,
    parameter bit LIGHT_LOAD_EN = 1'b1,
    parameter bit I2C_EN = 1'b1
);

  localparam int CLOCK_OFFSET_PS = 1562;
  localparam int CLOCK_PERIOD_PS = 3125;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always begin
    #1562ps clk = 1'b1;
    #1563ps clk = 1'b0;
  end

  // Index of the cycle that ended at the present rising edge
  function automatic longint ended_cycle();
    return longint'(($time / 1ps - CLOCK_OFFSET_PS) / CLOCK_PERIOD_PS) - 1;
  endfunction

  // DUT PORTS
  dac_t [NUM_RAILS-1:0] dac_code;
  logic [NUM_RAILS-1:0] err_valid;
  err_t [NUM_RAILS-1:0] err_data;
  logic iadc_req_valid;
  logic iadc_req_ready;
  logic [PHASE_IDX_W-1:0] iadc_req_chan;
  logic iadc_rsp_valid;
  logic [PHASE_IDX_W-1:0] iadc_rsp_chan;
  iadc_t iadc_rsp_data;
  logic vt_req_valid;
  logic vt_req_ready;
  logic vt_req_chan;
  logic vt_rsp_valid;
  logic vt_rsp_chan;
  vt_t vt_rsp_data;
  pwm_cmd_e [NUM_PHASES-1:0] pwm_cmd;
  fine_t [NUM_PHASES-1:0] pwm_fine;
  phase_mask_t stage_fault;
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  logic scl;
  logic sda_in;
  logic sda_oe;
  logic fvid_clk;
  logic fvid_data_in;
  logic fvid_data_oe;
  logic fvid_alert_oe;
  logic [NUM_RAILS-1:0] pgood;
  logic alert_oe;

  vgv_top #(
      .RAIL1_EN(RAIL1_EN),
      .ATR_EN(ATR_EN),
      .LIGHT_LOAD_EN(LIGHT_LOAD_EN),
      .I2C_EN(I2C_EN)
  ) dut (
      .clk,
      .rst_n,
      .dac_code,
      .err_valid,
      .err_data,
      .iadc_req_valid,
      .iadc_req_ready,
      .iadc_req_chan,
      .iadc_rsp_valid,
      .iadc_rsp_chan,
      .iadc_rsp_data,
      .vt_req_valid,
      .vt_req_ready,
      .vt_req_chan,
      .vt_rsp_valid,
      .vt_rsp_chan,
      .vt_rsp_data,
      .pwm_cmd,
      .pwm_fine,
      .stage_fault,
      .psel,
      .penable,
      .pwrite,
      .paddr,
      .pwdata,
      .pstrb,
      .pprot,
      .pready,
      .prdata,
      .pslverr,
      .scl,
      .sda_in,
      .sda_oe,
      .fvid_clk,
      .fvid_data_in,
      .fvid_data_oe,
      .fvid_alert_oe,
      .pgood,
      .alert_oe
  );

  // PROBES
  time_t [NUM_PHASES-1:0] edge_probe;
  ref_t  [ NUM_RAILS-1:0] vref_probe;

  for (genvar p = 0; p < NUM_PHASES; p++) begin : g_edge_probe
    assign edge_probe[p] = dut.u_dpwm.edge_q[p];
  end
  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_vref_probe
    assign vref_probe[r] = dut.u_ref.vref_q[r];
  end

  // PLANT AND CONVERTERS
  real vout[NUM_RAILS];
  real phase_current[NUM_PHASES];
  real vt_value[2];

  vgv_plant plant (
      .clk,
      .pwm_cmd,
      .pwm_fine,
      .vout,
      .phase_current
  );

  vgv_err_adc_model err_adc (
      .clk,
      .dac_code,
      .vout,
      .err_valid,
      .err_data
  );

  vgv_adc_model #(
      .CHANNELS(NUM_PHASES),
      .CHAN_W(PHASE_IDX_W),
      .CODE_W(IADC_W),
      .DEPTH(20)
  ) iadc (
      .clk,
      .rst_n,
      .value(phase_current),
      .req_valid(iadc_req_valid),
      .req_ready(iadc_req_ready),
      .req_chan(iadc_req_chan),
      .rsp_valid(iadc_rsp_valid),
      .rsp_chan(iadc_rsp_chan),
      .rsp_data(iadc_rsp_data)
  );

  vgv_adc_model #(
      .CHANNELS(2),
      .CHAN_W(1),
      .CODE_W(VT_W),
      .DEPTH(4)
  ) vtadc (
      .clk,
      .rst_n,
      .value(vt_value),
      .req_valid(vt_req_valid),
      .req_ready(vt_req_ready),
      .req_chan(vt_req_chan),
      .rsp_valid(vt_rsp_valid),
      .rsp_chan(vt_rsp_chan),
      .rsp_data(vt_rsp_data)
  );

  vgv_stage_model stage (
      .clk,
      .phase_current,
      .stage_fault
  );

  vgv_apb_bfm apb (
      .clk,
      .rst_n,
      .psel,
      .penable,
      .pwrite,
      .paddr,
      .pwdata,
      .pstrb,
      .pprot,
      .pready,
      .prdata,
      .pslverr
  );

  logic fvid_alert;

  vgv_i2c_bfm i2c (
      .scl,
      .sda(sda_in),
      .sda_oe
  );

  vgv_i2c_hold_monitor #(
      .ENABLE(I2C_EN)
  ) i2c_hold (
      .clk,
      .rst_n,
      .scl,
      .sda(sda_in),
      .sda_oe,
      .timeout(dut.u_host.glb_cfg.i2c_timeout)
  );

  vgv_fvid_bfm fvid (
      .fvid_clk,
      .data(fvid_data_in),
      .data_oe(fvid_data_oe),
      .alert_oe(fvid_alert_oe),
      .alert(fvid_alert)
  );

  // CHECKER SETTINGS
  int dead_rise[NUM_PHASES];
  int dead_fall[NUM_PHASES];
  int min_on[NUM_PHASES];
  int min_off[NUM_PHASES];
  phase_mask_t exempt = '0;
  phase_mask_t blank_exempt = '0;  // pulses cut by an unload, not held to min on
  phase_mask_t [NUM_RAILS-1:0] active_mask = '0;
  phase_mask_t [NUM_RAILS-1:0] loop_mask = '0;  // phases the loop monitor times
  phase_mask_t [NUM_RAILS-1:0] rail_field_mask = {16'h0000, 16'hffff};
  int order_period[NUM_RAILS];
  logic [NUM_RAILS-1:0] order_enable = '0;
  logic request_every_pulse = 1'b0;
  logic [NUM_RAILS-1:0] rail_timed = '0;
  logic strict_changes = 1'b0;
  int slew_code[NUM_RAILS];

  vgv_pin_checker pins (
      .clk,
      .rst_n,
      .pwm_cmd,
      .pwm_fine,
      .iadc_req_valid,
      .iadc_req_ready,
      .iadc_req_chan,
      .fall_low(dut.pwm_if.fall_low),
      .dead_rise,
      .dead_fall,
      .min_on,
      .min_off,
      .exempt(exempt | blank_exempt),
      .order_mask(active_mask),
      .order_period,
      .order_enable,
      .request_every_pulse
  );

  vgv_loop_monitor loop (
      .clk,
      .rst_n,
      .err_valid,
      .edge_q(edge_probe),
      .rail_mask(loop_mask),
      .written_mask(rail_field_mask),
      .rail_timed,
      .strict_changes
  );

  vgv_slew_monitor slew (
      .clk,
      .rst_n,
      .vref_q(vref_probe),
      .slew_code
  );

  logic [NUM_RAILS-1:0] atr_frozen;
  logic [NUM_RAILS-1:0] atr_settle;
  logic [NUM_RAILS-1:0] atr_in_event;

  vgv_atr_monitor atr_mon (
      .clk,
      .rst_n,
      .err_valid,
      .err_data,
      .pwm_cmd,
      .pwm_fine,
      .stage_fault,
      .frozen(atr_frozen),
      .settle(atr_settle),
      .in_event(atr_in_event)
  );

  vgv_edge_checker edges (
      .clk,
      .rst_n,
      .err_valid,
      .err_data,
      .frozen(atr_frozen),
      .settle(atr_settle),
      .hold    (dut.rail_if.hold),
      .run     (dut.rail_if.run),
      .state   (dut.rail_if.state),
      .vref    (dut.rail_if.vref),
      .droop   (dut.u_ref.droop_q),
      .refc    (dut.cfg_if.refc),
      .edge_q  (edge_probe),
      .dac     (dac_code),
      .vt_valid(vt_rsp_valid),
      .vt_chan (vt_rsp_chan),
      .vt_data (vt_rsp_data),
      .table_ack  (dut.table_if.ack),
      .table_light(dut.table_if.light),
      .active     (dut.atr_if.active),
      .start_strobe(dut.rail_if.start),
      .event_preload(dut.rail_if.event_preload),
      .fall_hold(dut.rail_if.fall_hold)
  );

  // The firing order restarts one period after a transient event.
  always @(posedge clk)
    for (int r = 0; r < NUM_RAILS; r++)
    if (atr_in_event[r]) pins.hold_order(r, order_period[r] + 64);

  always @(posedge clk)
    for (int r = 0; r < NUM_RAILS; r++) begin
      automatic bit cutting = atr_mon.last_kind[r] == vgv_model_pkg::ATR_UNLOAD &&
          atr_mon.last_entry[r] >= 0 && atr_mon.cycle - atr_mon.last_entry[r] <= 8;
      for (int p = 0; p < NUM_PHASES; p++) if (atr_mon.phases[r][p]) blank_exempt[p] = cutting;
    end
  phase_mask_t [NUM_RAILS-1:0] prot_phases = '0;
  int ovp_level[NUM_RAILS] = '{default: 2000};
  logic [NUM_RAILS-1:0] ovp_low = '0;

  vgv_prot_monitor protection (
      .clk,
      .rst_n,
      .stage_fault,
      .err_valid,
      .err_data,
      .dac_code,
      .pwm_cmd,
      .rail_phases(prot_phases),
      .ovp_level,
      .ovp_low
  );

  // RAIL SETTINGS USED BY THE TESTS
  typedef struct {
    int period;
    int max_duty;
    int min_on;
    int min_off;
    int dead_rise;
    int dead_fall;
    int boot_target;
    int slew;
    int ss_slew;
    int r_ll;
    int ll_filter;
    int n_max;
    phase_mask_t phases;
  } rail_setup_t;

  typedef struct {
    int ki;
    int b0;
    int b1;
    int a1;
    int a2;
  } coefficients_t;

  rail_setup_t setup[NUM_RAILS];
  coefficients_t coefficients;
  coefficients_t bank_values[NUM_RAILS][2];  // as written, for the edge checker
  bit bank_active[NUM_RAILS];  // bank_sel after the last swap
  int int_hi[NUM_RAILS];
  int int_lo[NUM_RAILS];
  bit [NUM_RAILS-1:0] rail_used;
  real gain_error[NUM_PHASES];
  real offset_error[NUM_PHASES];

  // Slew codes from the rail state (the reference note's table of updates)
  // for a rail that protection stops and restarts. The monitor and this block
  // sample the same edge, so a step may use the code of the state in its own
  // update cycle or in the cycle after it.
  bit [NUM_RAILS-1:0] slew_from_state = '0;
  int state_slew_last[NUM_RAILS] = '{default: SLEW_MAX};

  function automatic int state_slew(int rail, rail_state_e state);
    case (state)
      RAIL_SOFTSTART, RAIL_STOP: return setup[rail].ss_slew;
      RAIL_REGULATE: return setup[rail].slew;
      default: return SLEW_MAX;
    endcase
  endfunction

  always @(posedge clk)
    for (int r = 0; r < NUM_RAILS; r++) begin
      automatic int code = state_slew(r, dut.rail_if.state[r]);
      if (slew_from_state[r])
        slew_code[r] = (code > state_slew_last[r]) ? code : state_slew_last[r];
      state_slew_last[r] = code;
    end

  function automatic rail_setup_t default_setup(int rail);
    rail_setup_t s;
    s.period = 640;
    s.max_duty = 192;
    s.min_on = 4;
    s.min_off = 4;
    s.dead_rise = 32;
    s.dead_fall = 32;
    s.boot_target = 1600;
    s.slew = 10;
    s.ss_slew = 20;
    s.r_ll = 0;
    s.ll_filter = 3;
    s.n_max = 8;
    s.phases = (rail == 0) ? 16'h00ff : 16'hff00;
    return s;
  endfunction

  // Crossover near 60 kHz with about 65 degrees of margin on the default
  // plant with eight phases per rail.
  function automatic coefficients_t default_coefficients();
    coefficients_t c;
    c.ki = 20;
    c.b0 = 32000;
    c.b1 = -31899;
    c.a1 = 63992;
    c.a2 = 0;
    return c;
  endfunction

  // One set for every count from one to high on the plant of a rail. The loop
  // gain grows with the count, so the PD zero (0.8) and pole (4.0) and the
  // integral corner (0.63) are placed on the resonance at the high count, and
  // the PD gain at high frequency is 72 / Vin per volt.
  function automatic coefficients_t range_coefficients(int rail, int high);
    localparam real TWO_PI = 6.283185307179586;
    real sample_s = real'(SAMPLE_DIV) * CLK_PERIOD_S;
    real inductance = 100.0e-9;
    real resonance;
    real pole;
    real b0;
    real b1;
    coefficients_t c;
    for (int p = 0; p < NUM_PHASES; p++)
    if (setup[rail].phases[p]) begin
      inductance = plant.inductance[p];
      break;
    end
    resonance = 1.0 / (TWO_PI * $sqrt(inductance * plant.capacitance[rail] / real'(high)));
    pole = $exp(-TWO_PI * 4.0 * resonance * sample_s);
    b0 = 72.0 / plant.vin / 1000.0 * 16777216.0;
    b1 = -b0 * $exp(-TWO_PI * 0.8 * resonance * sample_s);
    c.ki = int'((b0 + b1) / (1.0 - pole) * TWO_PI * 0.63 * resonance * sample_s);
    c.b0 = int'(b0);
    c.b1 = int'(b1);
    c.a1 = int'(pole * 65536.0);
    c.a2 = 0;
    $display("range coefficients for 1 to %0d phases on rail %0d: %0d %0d %0d %0d %0d", high, rail,
             c.ki, c.b0, c.b1, c.a1, c.a2);
    return c;
  endfunction

  // Diode-emulation ratio that ends the low interval at zero inductor current,
  // (Vin - Vout) / Vout in steps of 1/8, rounded down
  function automatic int matched_de_ratio(int rail);
    real vout = real'(setup[rail].boot_target) * 0.5e-3;
    return int'($floor(8.0 * (plant.vin - vout) / vout + 1.0e-6));
  endfunction

  // ALWAYS-ON PORT CHECKS
  phase_mask_t assigned;  // phases the register file accepted for some rail
  bit reset_held = 1'b0;  // reset was sampled at the previous edge too

  // Outputs take their reset values at the first edge that samples rst_n low.
  always @(posedge clk) reset_held <= !rst_n;

  // First cycle after reset, which the reference divider counts as cycle 0
  longint reset_end_cycle = 0;
  always @(posedge clk) if (!rst_n) reset_end_cycle = ended_cycle() + 1;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NUM_PHASES; p++)
      if (!assigned[p] && pwm_cmd[p] != PWM_TRI)
        tb_error($sformatf("phase %0d is not assigned but drives %s", p, pwm_cmd[p].name()));
      if (!RAIL1_EN && dac_code[1] != '0)
        tb_error($sformatf("rail 1 DAC %0d without rail 1", dac_code[1]));
      if (!RAIL1_EN && pgood[1]) tb_error("pgood[1] without rail 1");
      if (!I2C_EN && sda_oe) tb_error("sda_oe without the I2C target");
    end else if (reset_held) begin
      if (dac_code != '0) tb_error("DAC code not 0 in reset");
      if (pready || iadc_req_valid || vt_req_valid) tb_error("a port is active in reset");
      if (pgood != '0 || alert_oe || sda_oe || fvid_data_oe || fvid_alert_oe)
        tb_error("status or open-drain output active in reset");
    end
  end

  // Vout and error records per rail, for regulation checks
  real vout_min[NUM_RAILS];
  real vout_max[NUM_RAILS];
  real error_sum[NUM_RAILS];
  longint error_samples[NUM_RAILS];

  always @(posedge clk) begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      if (vout[r] < vout_min[r]) vout_min[r] = vout[r];
      if (vout[r] > vout_max[r]) vout_max[r] = vout[r];
      if (err_valid[r]) begin
        error_sum[r] += real'(err_data[r]);
        error_samples[r]++;
      end
    end
  end

  task automatic restart_window(int rail);
    vout_min[rail] = 1.0e9;
    vout_max[rail] = -1.0e9;
    error_sum[rail] = 0.0;
    error_samples[rail] = 0;
  endtask

  function automatic real mean_error(int rail);
    return (error_samples[rail] > 0) ? error_sum[rail] / real'(error_samples[rail]) : 1.0e9;
  endfunction

  // BASIC TASKS
  task automatic cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic run_us(real microseconds);
    cycles(int'(microseconds * CYCLES_PER_US));
  endtask

  task automatic apply_reset(int length);
    @(posedge clk);
    rst_n <= 1'b0;
    cycles(length);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic wr(logic [11:0] address, logic [31:0] data);
    apb.write(address, data);
  endtask

  task automatic rd(logic [11:0] address, output logic [31:0] data);
    apb.read(address, data);
  endtask

  // PLANT DRAW
  // With +plant=N (N >= 1) the per-phase spread comes from a hash of N and the
  // index of the value, so a draw is the same in every test and for every
  // traffic seed. Draw 0 takes the spread from the random state of the test's
  // process, as the suite's registrations always have.
  localparam int PLANT_FIELDS = 5;
  localparam int PLANT_SPAN[PLANT_FIELDS] = '{100, 100, 8, 600, 80};  // L, DCR, delay, gain, offset

  int plant_draw = 0;

  function automatic int unsigned plant_hash(int unsigned draw, int unsigned index);
    int unsigned h = (draw * 32'h9e37_79b9) ^ (index * 32'h85eb_ca6b);
    h ^= h >> 16;
    h *= 32'h7feb_352d;
    h ^= h >> 15;
    h *= 32'h846c_a68b;
    h ^= h >> 16;
    return h;
  endfunction

  // PLANT AND CONVERTER SET-UP
  task automatic configure_plant();
    int raw[PLANT_FIELDS];
    int unsigned checksum = 32'h811c_9dc5;
    string inductances = "", resistances = "", delays = "", gains = "", offsets = "";
    for (int p = 0; p < NUM_PHASES; p++) begin
      plant.rail_of[p] = -1;
      for (int r = 0; r < NUM_RAILS; r++)
      if (rail_used[r] && setup[r].phases[p]) plant.rail_of[p] = r;

      // The process draws are made for every draw number, so that the traffic
      // a test draws after them does not depend on the plant.
      for (int k = 0; k < PLANT_FIELDS; k++) raw[k] = $urandom_range(0, PLANT_SPAN[k]);
      if (plant_draw > 0)
        for (int k = 0; k < PLANT_FIELDS; k++)
        raw[k] = int'(plant_hash(plant_draw, p * PLANT_FIELDS + k) % (PLANT_SPAN[k] + 1));

      plant.inductance[p] = 100.0e-9 * (0.95 + real'(raw[0]) / 1000.0);
      plant.dcr[p] = 0.2e-3 * (0.95 + real'(raw[1]) / 1000.0);
      plant.stage_delay[p] = raw[2];
      gain_error[p] = real'(raw[3]) / 10000.0 - 0.03;
      offset_error[p] = real'(raw[4]) / 10.0 - 4.0;
      iadc.scale[p] = 4.0 * (1.0 + gain_error[p]);
      iadc.offset[p] = 128.0 + offset_error[p];

      for (int k = 0; k < PLANT_FIELDS; k++) checksum = (checksum ^ raw[k]) * 32'h0100_0193;
      inductances = {inductances, $sformatf(" %.1f", plant.inductance[p] * 1.0e9)};
      resistances = {resistances, $sformatf(" %.1f", plant.dcr[p] * 1.0e6)};
      delays = {delays, $sformatf(" %0d", plant.stage_delay[p])};
      gains = {gains, $sformatf(" %.2f", gain_error[p] * 100.0)};
      offsets = {offsets, $sformatf(" %.1f", offset_error[p])};
    end
    $display("plant draw %0d, checksum %08x: L/nH%s, DCR/uOhm%s, delay/fine%s, gain/%%%s, offset/LSB%s",
             plant_draw, checksum, inductances, resistances, delays, gains, offsets);
    vt_value[0] = plant.vin;
    vt_value[1] = 40.0;
    vtadc.scale[0] = 100.0;
    vtadc.scale[1] = 8.0;
    vtadc.code_min[1] = -2048;
    vtadc.code_max[1] = 2047;
    iadc.latency_min = 3;
    iadc.latency_max = 12;
    iadc.ready_percent = 100;
    vtadc.latency_min = 2;
    vtadc.latency_max = 6;
  endtask

  // Active phases follow the phase table rule: the n_max lowest of the set
  function automatic phase_mask_t expected_mask(int rail);
    phase_mask_t mask = '0;
    int count = 0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (setup[rail].phases[p] && count < setup[rail].n_max) begin
        mask[p] = 1'b1;
        count++;
      end
    end
    return mask;
  endfunction

  task automatic update_checker_settings();
    for (int p = 0; p < NUM_PHASES; p++) begin
      automatic int r = (setup[1].phases[p] && rail_used[1]) ? 1 : 0;
      dead_rise[p] = setup[r].dead_rise;
      dead_fall[p] = setup[r].dead_fall;
      min_on[p] = setup[r].min_on;
      min_off[p] = setup[r].min_off;
    end
    rail_field_mask = {16'h0000, 16'hffff};
    if (rail_used[1]) rail_field_mask = {setup[1].phases, ~setup[1].phases};
    for (int r = 0; r < NUM_RAILS; r++) begin
      active_mask[r]  = rail_used[r] ? expected_mask(r) : '0;
      loop_mask[r]    = active_mask[r];
      prot_phases[r]  = rail_used[r] ? setup[r].phases : '0;
      order_period[r] = setup[r].period;
    end
  endtask

  // REGISTER SET-UP
  function automatic logic [31:0] pwm_period_word(int rail);
    return 32'(setup[rail].period) | (32'(setup[rail].max_duty) << 16);
  endfunction

  task automatic program_rail(int rail);
    wr(rail_reg(rail, R_PWM_PERIOD), pwm_period_word(rail));
    wr(rail_reg(rail, R_PWM_MIN), 32'(setup[rail].min_on) | (32'(setup[rail].min_off) << 8));
    wr(rail_reg(rail, R_PWM_DEAD), 32'(setup[rail].dead_rise) | (32'(setup[rail].dead_fall) << 8));
    wr(rail_reg(rail, R_REF_TARGET),
       32'(setup[rail].boot_target) | (32'(setup[rail].slew) << 16) |
       (32'(setup[rail].ss_slew) << 24));
    wr(rail_reg(rail, R_REF_LL), 32'(setup[rail].r_ll) | (32'(setup[rail].ll_filter) << 16));
    wr(rail_reg(rail, R_PHM_CTRL), (32'(setup[rail].n_max) << 8) | (32'd1 << 16) | (32'd16 << 24));
  endtask

  task automatic load_bank(int rail, int bank, coefficients_t c);
    wr(bank_reg(rail, bank, 0), 32'(c.ki) & 32'h3ffff);
    wr(bank_reg(rail, bank, 1), 32'(c.b0) & 32'h3ffff);
    wr(bank_reg(rail, bank, 2), 32'(c.b1) & 32'h3ffff);
    wr(bank_reg(rail, bank, 3), 32'(c.a1) & 32'h3ffff);
    wr(bank_reg(rail, bank, 4), 32'(c.a2) & 32'h3ffff);
    bank_values[rail][bank] = c;
  endtask

  // Register contents a running rail uses, as the edge checker needs them
  function automatic rail_cfg_t edge_config(int rail);
    rail_cfg_t cfg;
    cfg.pwm.period = coarse_t'(setup[rail].period);
    cfg.pwm.min_on = 8'(setup[rail].min_on);
    cfg.pwm.min_off = 8'(setup[rail].min_off);
    cfg.pwm.dead_rise = dead_t'(setup[rail].dead_rise);
    cfg.pwm.dead_fall = dead_t'(setup[rail].dead_fall);
    cfg.pwm.max_duty = 8'(setup[rail].max_duty);
    cfg.limits.int_hi = 16'(int_hi[rail]);
    cfg.limits.int_lo = 16'(int_lo[rail]);
    for (int bank = 0; bank < 2; bank++) begin
      cfg.bank[bank].ki = coef_t'(bank_values[rail][bank].ki);
      cfg.bank[bank].b0 = coef_t'(bank_values[rail][bank].b0);
      cfg.bank[bank].b1 = coef_t'(bank_values[rail][bank].b1);
      cfg.bank[bank].a1 = coef_t'(bank_values[rail][bank].a1);
      cfg.bank[bank].a2 = coef_t'(bank_values[rail][bank].a2);
    end
    cfg.bank_sel   = bank_active[rail];
    cfg.err_offset = 0;
    return cfg;
  endfunction

  // A rail enabled before the first Vin result waits for it in fault, which
  // the start window of the edge checker does not allow for.
  bit vin_known = 1'b0;

  always @(posedge clk)
    if (!rst_n) vin_known = 1'b0;
    else if (vt_rsp_valid && vt_rsp_chan == 1'b0) vin_known = 1'b1;

  task automatic wait_vin_known();
    if (vin_known) return;
    wait (vin_known);
    cycles(8);
  endtask

  // Enables a rail with the edge checker following it from its first sample
  task automatic enable_rail(int rail);
    wait_vin_known();
    protection.stopping[rail] = 1'b0;
    edges.phases[rail] = setup[rail].phases;
    edges.start(rail, edge_config(rail));
    wr(rail_reg(rail, R_CTRL), 32'b1);
  endtask

  task automatic disable_rail(int rail);
    protection.stopping[rail] = 1'b1;
    edges.stop(rail);
    wr(rail_reg(rail, R_CTRL), 32'h0);
  endtask

  // Swap or commit whose effect on the loop the edge checker must find
  task automatic commit_tracked(int rail, bit swap);
    longint write_cycle;
    if (swap) bank_active[rail] = !bank_active[rail];
    wr(rail_reg(rail, R_CMD), (32'b1 << CMD_COMMIT) | (32'(swap) << CMD_SWAP));
    write_cycle = ended_cycle();
    edges.expect_change(rail, edge_config(rail), write_cycle);
    wait_not_pending(rail);
  endtask

  // Register contents after reset
  always @(posedge clk)
    if (!rst_n)
      for (int r = 0; r < NUM_RAILS; r++) begin
        bank_active[r] = 1'b0;
        int_hi[r] = 12288;
        int_lo[r] = 0;
        for (int bank = 0; bank < 2; bank++) bank_values[r][bank] = '{0, 0, 0, 0, 0};
      end

  task automatic assign_phases();
    assigned = '0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      wr(phase_reg(p, P_IADC), 32'(128 + round_to_int(offset_error[p])) | (32'(round_to_int(
         2048.0 / (1.0 + gain_error[p]))) << 16));
      for (int r = 0; r < NUM_RAILS; r++) begin
        if (!rail_used[r] || !setup[r].phases[p]) continue;
        wr(phase_reg(p, P_CTRL), 32'b1 | (32'(r) << 1));
        assigned[p] = 1'b1;
      end
    end
  endtask

  // Polls STATUS until the pending bits clear; fails after one period and margin.
  task automatic wait_not_pending(int rail);
    logic [31:0] status;
    int limit = PERIOD_MAX + COMMIT_SETUP + 64;  // the old period may be the longest
    longint start = ended_cycle();
    do begin
      rd(rail_reg(rail, R_STATUS), status);
      if (ended_cycle() - start > limit) begin
        tb_error($sformatf("rail %0d commit or swap pending after %0d cycles", rail, limit));
        return;
      end
    end while (status[STATUS_COMMIT_PENDING] || status[STATUS_SWAP_PENDING]);
  endtask

  task automatic commit(int rail, bit swap = 1'b0);
    wr(rail_reg(rail, R_CMD), (32'b1 << CMD_COMMIT) | (32'(swap) << CMD_SWAP));
    wait_not_pending(rail);
  endtask

  task automatic read_state(int rail, output int state, output logic [31:0] status);
    rd(rail_reg(rail, R_STATUS), status);
    state = int'(status[2:0]);
  endtask

  task automatic wait_regulate(int rail, real timeout_us);
    logic [31:0] status;
    int state;
    longint limit = ended_cycle() + longint'(timeout_us * CYCLES_PER_US);
    do begin
      cycles(200);
      read_state(rail, state, status);
      if (ended_cycle() > limit) begin
        tb_error($sformatf(
                 "rail %0d not in regulation after %.0f us (state %0d, vout %.4f)",
                 rail,
                 timeout_us,
                 state,
                 vout[rail]
                 ));
        return;
      end
    end while (state != int'(RAIL_REGULATE) || !status[STATUS_SS_DONE]);
  endtask

  // Diode emulation holds until soft start ends, which is the update at which
  // the reference reaches the boot target, so no phase may sink current.
  real soft_start_current[NUM_RAILS];

  task automatic watch_soft_start(real timeout_us);
    bit [NUM_RAILS-1:0] running = rail_used;
    int limit = int'(timeout_us * CYCLES_PER_US);
    for (int r = 0; r < NUM_RAILS; r++) soft_start_current[r] = 0.0;
    while (running != '0 && limit > 0) begin
      @(posedge clk);
      limit--;
      for (int r = 0; r < NUM_RAILS; r++) begin
        if (!running[r]) continue;
        if (vref_probe[r] == ref_t'(setup[r].boot_target) << REF_FRAC_W) running[r] = 1'b0;
        for (int p = 0; p < NUM_PHASES; p++)
        if (setup[r].phases[p] && phase_current[p] < soft_start_current[r])
          soft_start_current[r] = phase_current[p];
      end
    end
    for (int r = 0; r < NUM_RAILS; r++) begin
      if (!rail_used[r]) continue;
      $display("soft start rail %0d: lowest phase current %.2f A", r, soft_start_current[r]);
      if (soft_start_current[r] < -1.0)
        tb_error($sformatf("rail %0d phase sank %.2f A during soft start", r, -soft_start_current[r]
                 ));
    end
  endtask

  // Full start-up of the rails in rail_used from reset to regulation
  task automatic bring_up(real timeout_us = 200.0);
    configure_plant();
    update_checker_settings();
    for (int r = 0; r < NUM_RAILS; r++) slew_code[r] = SLEW_MAX;
    apply_reset(20);
    assign_phases();
    for (int r = 0; r < NUM_RAILS; r++) begin
      if (!rail_used[r]) continue;
      program_rail(r);
      program_prot_shadows(r);
      load_bank(r, 1, coefficients);
      wr(rail_reg(r, R_CMD), (32'b1 << CMD_COMMIT) | (32'b1 << CMD_SWAP));
      bank_active[r] = 1'b1;
    end
    for (int r = 0; r < NUM_RAILS; r++) begin
      if (!rail_used[r]) continue;
      wait_not_pending(r);
      load_bank(r, 0, coefficients);
    end
    for (int r = 0; r < NUM_RAILS; r++) begin
      if (!rail_used[r]) continue;
      slew_code[r]  = (setup[r].ss_slew > setup[r].slew) ? setup[r].ss_slew : setup[r].slew;
      rail_timed[r] = 1'b1;
      enable_rail(r);
    end
    fork
      for (int r = 0; r < NUM_RAILS; r++) if (rail_used[r]) wait_regulate(r, timeout_us);
      watch_soft_start(timeout_us);
    join
    for (int r = 0; r < NUM_RAILS; r++) if (rail_used[r]) slew_code[r] = setup[r].slew;
    for (int r = 0; r < NUM_RAILS; r++) if (rail_used[r]) edges.started(r);
  endtask

  // Regulation within a band around the DAC code, over one window shared by the rails
  task automatic check_regulation(bit [NUM_RAILS-1:0] rails, real window_us, real band_mv,
                                  string what);
    real expected;
    for (int r = 0; r < NUM_RAILS; r++) restart_window(r);
    run_us(window_us);
    for (int r = 0; r < NUM_RAILS; r++) begin
      if (!rails[r] || !rail_used[r]) continue;
      expected = real'(dac_code[r]) * 0.5e-3;
      $display("%s: rail %0d vout %.4f to %.4f V, DAC %.4f V, mean error %.2f mV", what, r,
               vout_min[r], vout_max[r], expected, mean_error(r));
      if (vout_min[r] < expected - band_mv * 1.0e-3 || vout_max[r] > expected + band_mv * 1.0e-3)
        tb_error($sformatf(
                 "%s: rail %0d output %.4f to %.4f V outside %.1f mV of %.4f V",
                 what,
                 r,
                 vout_min[r],
                 vout_max[r],
                 band_mv,
                 expected
                 ));
      if (error_samples[r] == 0) tb_error($sformatf("%s: rail %0d had no error samples", what, r));
    end
  endtask

  // TRACE
  // +trace=N prints both rails every N cycles, for looking at a waveform in a log.
  int trace_cycles = 0;

  initial begin
    void'($value$plusargs("trace=%d", trace_cycles));
    if (trace_cycles > 0)
      forever begin
        repeat (trace_cycles) @(posedge clk);
        $display("trace %0d us %.4f %.4f V dac %0d %0d vref %0d %0d load %.1f %.1f A edge %0d %0d state %0d %0d light %0b%0b current %.1f %.1f A",
                 ended_cycle() / 320, vout[0], vout[1], dac_code[0], dac_code[1],
                 vref_probe[0] >> REF_FRAC_W, vref_probe[1] >> REF_FRAC_W, plant.load[0],
                 plant.load[1], edge_probe[0], edge_probe[8], dut.rail_if.state[0],
                 dut.rail_if.state[1], dut.stat_if.phm[0].light, dut.stat_if.phm[1].light,
                 plant.rail_current(0), plant.rail_current(1));
      end
  end

  // TESTS
  // Each test runs from an initial block of its own, so the simulator keeps
  // every test body in a separate function and the bench compiles in parallel.
  string test_name = "closed_loop";
  bit test_go = 1'b0;
  int tests_started = 0;

`define VGV_TEST(NAME) \
  initial begin \
    wait (test_go); \
    if (test_name == `"NAME`") begin \
      tests_started++; \
      test_``NAME(); \
      finish_test(); \
    end \
  end

  `include "tb_top_tests.svh"
  `include "tb_top_loop_tests.svh"
  `include "tb_top_tlm_tests.svh"
  `include "tb_top_prot_tests.svh"
  `include "tb_top_stop_random_tests.svh"
  `include "tb_top_host_tests.svh"
  `include "tb_top_serial_tests.svh"
  `include "tb_top_prot_directed.svh"
  `include "tb_top_prot_more.svh"
  `include "tb_top_atr_tests.svh"
  `include "tb_top_phm_tests.svh"
  `include "tb_top_step_tests.svh"
  `include "tb_top_atr_directed.svh"
  `include "tb_top_phm_directed.svh"
  `include "tb_top_phm_add_tests.svh"
  `include "tb_top_fault_event_tests.svh"
  `include "tb_top_cbc_tests.svh"
  `include "tb_top_prot_start_tests.svh"
  `include "tb_top_cover_tests.svh"
  `include "tb_top_restart_tests.svh"
  `include "tb_top_pgood_tests.svh"
  `include "tb_top_dead_tests.svh"
  `include "tb_top_regulate_entry_tests.svh"
  `include "tb_top_light_tests.svh"
  `include "tb_top_light_entry_tests.svh"
  `include "tb_top_light_step_tests.svh"
  `include "tb_top_light_wait_tests.svh"
  `include "tb_top_phm_check_tests.svh"
  `include "tb_top_reset_check_tests.svh"
  `include "tb_top_start_above_tests.svh"
  `include "tb_top_restart_above_tests.svh"
  `include "tb_top_restart_range_tests.svh"
  `include "tb_top_sample_check_tests.svh"
  `include "tb_top_light_fall_tests.svh"
  `include "tb_top_ccm_skip_tests.svh"
  `include "tb_top_start_range_tests.svh"

  initial begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      setup[r] = default_setup(r);
      slew_code[r] = SLEW_MAX;
      restart_window(r);
    end
    coefficients = default_coefficients();
    rail_used = {RAIL1_EN, 1'b1};
    assigned = '0;
    update_checker_settings();
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("errors=%d", error_print_limit));
    void'($value$plusargs("plant=%d", plant_draw));
    $display("test %s, RAIL1_EN %0d ATR_EN %0d LIGHT_LOAD_EN %0d I2C_EN %0d", test_name, RAIL1_EN,
             ATR_EN, LIGHT_LOAD_EN, I2C_EN);
    test_go = 1'b1;
    @(posedge clk);
    if (tests_started == 0) begin
      tb_error({"unknown test ", test_name});
      finish_test();
    end
  end

  task automatic finish_test();
    pins.report();
    loop.report();
    slew.report();
    edges.report();
    atr_mon.report();
    protection.report();
    i2c_hold.report();
    if (plant.queue_overflows != 0 || plant.illegal_commands != 0)
      tb_error($sformatf(
               "plant saw %0d queue overflows and %0d illegal commands",
               plant.queue_overflows,
               plant.illegal_commands
               ));
    if (iadc.protocol_errors != 0 || iadc.hold_violations != 0)
      tb_error($sformatf(
               "current ADC: %0d requests over capacity, %0d withdrawn before ready",
               iadc.protocol_errors,
               iadc.hold_violations
               ));
    if (vtadc.protocol_errors != 0 || vtadc.hold_violations != 0)
      tb_error($sformatf(
               "Vin/temperature ADC: %0d requests over capacity, %0d withdrawn",
               vtadc.protocol_errors,
               vtadc.hold_violations
               ));
    tb_finish();
  endtask

  // WATCHDOG
  int watchdog_cycles = 2_000_000;

  initial begin
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    repeat (watchdog_cycles) @(posedge clk);
    tb_error($sformatf("watchdog expired after %0d cycles", watchdog_cycles));
    finish_test();
  end

endmodule
