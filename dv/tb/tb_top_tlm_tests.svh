// TELEMETRY TESTS

// Plant figures the registers are compared with, from the plant's own output voltage and
// summed inductor current
real tlm_v_sum[NUM_RAILS];
real tlm_i_sum[NUM_RAILS];
real tlm_p_sum[NUM_RAILS];
longint tlm_count[NUM_RAILS];
real tlm_v_low[NUM_RAILS];
real tlm_i_high[NUM_RAILS];
real tlm_joules[NUM_RAILS];

function automatic void tlm_restart(int rail);
  tlm_v_sum[rail]  = 0.0;
  tlm_i_sum[rail]  = 0.0;
  tlm_p_sum[rail]  = 0.0;
  tlm_count[rail]  = 0;
  tlm_v_low[rail]  = 1.0e9;
  tlm_i_high[rail] = -1.0e9;
  tlm_joules[rail] = 0.0;
endfunction

always @(posedge clk) begin
  for (int r = 0; r < NUM_RAILS; r++) begin
    automatic real volts = plant.vout[r];
    automatic real amps = plant.rail_current(r);
    tlm_v_sum[r] += volts;
    tlm_i_sum[r] += amps;
    tlm_p_sum[r] += volts * amps;
    tlm_count[r]++;
    if (volts < tlm_v_low[r]) tlm_v_low[r] = volts;
    if (amps > tlm_i_high[r]) tlm_i_high[r] = amps;
    if (volts * amps > 0.0) tlm_joules[r] += volts * amps * CLK_PERIOD_S;
  end
end

function automatic real signed_field(logic [31:0] word, int lsb, int width);
  longint value = longint'(word >> lsb) & ((64'd1 << width) - 1);
  if (value >= (64'd1 << (width - 1))) value -= 64'd1 << width;
  return real'(value);
endfunction

// The current ADC converts up to two cycles after the middle of the on-time, so each phase can
// read up to two cycles of on-time slope high: (12 V - 0.8 V) / 100 nH * 6.25 ns = 0.7 A.
localparam real SENSE_AMPS_PER_PHASE = 0.75;

function automatic real sense_amps(int rail);
  return SENSE_AMPS_PER_PHASE * real'($countones(setup[rail].phases));
endfunction

function automatic bit outside(real seen, real expected, real tolerance);
  return seen > expected + tolerance || seen < expected - tolerance;
endfunction

task automatic tlm_clear();
  wr(REG_CMD, 32'b1);
  for (int r = 0; r < NUM_RAILS; r++) tlm_restart(r);
endtask

// Averages against the plant over the last 20 us, for one window setting
task automatic check_averages(int rail, string what);
  logic [31:0] vi, pout;
  real volts, amps, watts, seen_volts, seen_amps, seen_watts;
  for (int r = 0; r < NUM_RAILS; r++) tlm_restart(r);
  run_us(20.0);
  volts = tlm_v_sum[rail] / real'(tlm_count[rail]);
  amps  = tlm_i_sum[rail] / real'(tlm_count[rail]);
  watts = tlm_p_sum[rail] / real'(tlm_count[rail]);
  rd(rail_reg(rail, R_TLM_VI), vi);
  rd(rail_reg(rail, R_TLM_POUT), pout);
  seen_volts = real'(vi[15:0]) * 0.5e-3;
  seen_amps  = signed_field(vi, 16, 16) * 0.125;
  seen_watts = signed_field(pout, 0, 24) * 1.0e-3;
  $display("%s: rail %0d Vout %.4f V (plant %.4f), Iout %.2f A (%.2f), Pout %.2f W (%.2f)",
           what, rail, seen_volts, volts, seen_amps, amps, seen_watts, watts);
  $display("MEASURE tlm_vout_error_mv %.2f mV bound 3", (seen_volts - volts) * 1.0e3);
  $display("MEASURE tlm_iout_error_a %.2f A bound %.2f", seen_amps - amps,
           0.03 * amps + sense_amps(rail));
  if (outside(seen_volts, volts, 3.0e-3))
    tb_error($sformatf("%s: rail %0d VOUT %.4f V, plant %.4f V", what, rail, seen_volts, volts));
  if (outside(seen_amps, amps, 0.03 * amps + sense_amps(rail)))
    tb_error($sformatf("%s: rail %0d IOUT %.2f A, plant %.2f A", what, rail, seen_amps, amps));
  if (outside(seen_watts, watts, 0.04 * watts + volts * sense_amps(rail)))
    tb_error($sformatf("%s: rail %0d POUT %.2f W, plant %.2f W", what, rail, seen_watts, watts));
endtask

// AVERAGES OVER WINDOWS AND LOADS
task automatic test_tlm_average();
  int shifts[2] = '{4, 9};  // Vout and Pout, Iout three less
  real loads[3] = '{20.0, 80.0, 140.0};
  bring_up();
  order_enable = rail_used;
  foreach (shifts[k]) begin
    wr(REG_TLM_CFG, 32'(shifts[k]) | (32'(shifts[k] - 3) << 4) | (32'(shifts[k]) << 8));
    foreach (loads[j]) begin
      for (int r = 0; r < NUM_RAILS; r++)
        if (rail_used[r]) plant.set_load(r, loads[j] * (r == 0 ? 1.0 : 0.7), 2.0);

      // The unload from 140 A to 20 A takes longer than 40 us to settle.
      run_us(80.0);
      for (int r = 0; r < NUM_RAILS; r++)
        if (rail_used[r])
          check_averages(r, $sformatf("window 2^%0d, %.0f A", shifts[k], loads[j]));
    end
  end
endtask

// PEAK AND VALLEY AFTER A LOAD STEP
task automatic test_tlm_peak();
  logic [31:0] vpeak, ipeak, ppeak, pvalley;
  real valley, peak, high_watts, low_watts;
  bring_up();
  order_enable = rail_used;
  for (int r = 0; r < NUM_RAILS; r++) if (rail_used[r]) plant.set_load(r, 20.0, 1.0);
  run_us(40.0);
  tlm_clear();
  for (int r = 0; r < NUM_RAILS; r++) if (rail_used[r]) plant.set_load(r, 140.0, 0.2);
  run_us(40.0);
  for (int r = 0; r < NUM_RAILS; r++) begin
    if (!rail_used[r]) continue;
    rd(rail_reg(r, R_TLM_VPEAK), vpeak);
    rd(rail_reg(r, R_TLM_IPEAK), ipeak);
    rd(rail_reg(r, R_TLM_PPEAK), ppeak);
    rd(rail_reg(r, R_TLM_PVALLEY), pvalley);
    valley = real'(vpeak[31:16]) * 0.5e-3;
    peak = signed_field(ipeak, 0, 16) * 0.125;
    high_watts = signed_field(ppeak, 0, 24) * 1.0e-3;
    low_watts = signed_field(pvalley, 0, 24) * 1.0e-3;
    $display("rail %0d: Vout valley %.4f V (plant %.4f), Iout peak %.2f A (plant %.2f)", r,
             valley, tlm_v_low[r], peak, tlm_i_high[r]);
    $display("rail %0d: Vout peak %.4f V, Iout valley %.2f A, Pout %.2f to %.2f W", r,
             real'(vpeak[15:0]) * 0.5e-3, signed_field(ipeak, 16, 16) * 0.125, low_watts,
             high_watts);
    if (outside(valley, tlm_v_low[r], 3.0e-3))
      tb_error($sformatf("rail %0d VOUT_VALLEY %.4f V, plant %.4f V", r, valley, tlm_v_low[r]));
    if (outside(peak, tlm_i_high[r], 0.05 * tlm_i_high[r] + sense_amps(r)))
      tb_error($sformatf("rail %0d IOUT_PEAK %.2f A, plant %.2f A", r, peak, tlm_i_high[r]));
    if (vpeak[15:0] < vpeak[31:16] || signed_field(ipeak, 0, 16) < signed_field(ipeak, 16, 16) ||
        high_watts < low_watts)
      tb_error($sformatf("rail %0d: a peak below its valley", r));
    if (high_watts < 0.9 * peak * valley)
      tb_error($sformatf("rail %0d POUT_PEAK %.2f W below Vout valley times Iout peak", r,
                         high_watts));
  end

  // After a clear at the new load the dip of the step is gone from the valley
  tlm_clear();
  run_us(5.0);
  rd(rail_reg(0, R_TLM_VPEAK), vpeak);
  valley = real'(vpeak[31:16]) * 0.5e-3;
  $display("rail 0: Vout valley %.4f V after the clear (plant %.4f)", valley, tlm_v_low[0]);
  if (outside(valley, tlm_v_low[0], 3.0e-3))
    tb_error($sformatf("rail 0 VOUT_VALLEY %.4f V after the clear, plant %.4f V", valley,
                       tlm_v_low[0]));
endtask

// ENERGY OVER A LONG RUN
task automatic test_tlm_energy();
  logic [31:0] low, high;
  real joules, bound;
  bring_up();
  order_enable = rail_used;
  for (int r = 0; r < NUM_RAILS; r++) if (rail_used[r]) plant.set_load(r, 100.0, 1.0);
  run_us(30.0);
  tlm_clear();
  run_us(400.0);
  for (int r = 0; r < NUM_RAILS; r++) begin
    if (!rail_used[r]) continue;
    rd(rail_reg(r, R_TLM_ENERGY_LO), low);
    rd(rail_reg(r, R_TLM_ENERGY_HI), high);
    joules = (real'(high[15:0]) * 4294967296.0 + real'(low)) * 102.4e-9;
    $display("rail %0d: energy %.6f J, plant %.6f J", r, joules, tlm_joules[r]);
    bound = 0.03 + sense_amps(r) / 100.0;
    $display("MEASURE tlm_energy_error %.2f %% bound %.1f", 100.0 * (joules / tlm_joules[r] - 1.0),
             100.0 * bound);
    if (outside(joules, tlm_joules[r], bound * tlm_joules[r]))
      tb_error($sformatf("rail %0d ENERGY %.6f J, plant %.6f J", r, joules, tlm_joules[r]));
  end
endtask

`VGV_TEST(tlm_average)
`VGV_TEST(tlm_peak)
`VGV_TEST(tlm_energy)
