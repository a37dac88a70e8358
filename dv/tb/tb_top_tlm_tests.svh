// PLANT RECORD
// Figures the registers are compared with, from the plant's own output voltage and inductor
// currents. The last HISTORY cycles of each rail are kept for the window terms of the
// tolerances, and the output at every error sample for the Vout terms.
localparam int HISTORY = 16384;
localparam int BLOCK = 32;  // cycles per block of the phase-current record
localparam int BLOCKS = HISTORY / BLOCK;
localparam real IOUT_LSB = 0.125;

// Current results at the port, trimmed by the bench, per phase over the plant window
real port_amps_sum[NUM_PHASES];
longint port_amps_count[NUM_PHASES];

real tlm_v_sum[NUM_RAILS];
real tlm_i_sum[NUM_RAILS];
real tlm_p_sum[NUM_RAILS];
longint tlm_count[NUM_RAILS];
real tlm_v_low[NUM_RAILS];
real tlm_i_high[NUM_RAILS];
real tlm_joules[NUM_RAILS];
real tlm_phase_sum[NUM_PHASES];
real tlm_phase_high[NUM_PHASES];
real tlm_phase_low[NUM_PHASES];
int tlm_rise_high[NUM_PHASES];  // largest dead_rise in force, fine steps
real tlm_sample_low[NUM_RAILS][$];  // output at each error sample, lowest and highest
real tlm_sample_high[NUM_RAILS][$];  // of the cycles the converter may have taken it in

real history_amps[NUM_RAILS][HISTORY];
real history_volts[NUM_RAILS][HISTORY];
real block_amps[NUM_PHASES][BLOCKS];  // phase current summed over each block
longint history_cycles = 0;
real energy_period_sum[NUM_RAILS] = '{default: 0.0};  // rail current over the last period
real energy_period_low[NUM_RAILS];
real energy_period_high[NUM_RAILS];
bit energy_watch = 1'b0;

function automatic void tlm_restart(int rail);
  tlm_v_sum[rail]  = 0.0;
  tlm_i_sum[rail]  = 0.0;
  tlm_p_sum[rail]  = 0.0;
  tlm_count[rail]  = 0;
  tlm_v_low[rail]  = 1.0e9;
  tlm_i_high[rail] = -1.0e9;
  tlm_joules[rail] = 0.0;
  for (int p = 0; p < NUM_PHASES; p++)
  if (plant.rail_of[p] == rail) begin
    tlm_phase_sum[p]  = 0.0;
    tlm_phase_high[p] = -1.0e9;
    tlm_phase_low[p] = 1.0e9;
    tlm_rise_high[p] = dead_rise[p];
    port_amps_sum[p] = 0.0;
    port_amps_count[p] = 0;
  end
endfunction

always @(posedge clk) begin
  automatic int slot = int'(history_cycles % HISTORY);
  automatic int block = int'((history_cycles / BLOCK) % BLOCKS);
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
    history_amps[r][slot]  = amps;
    history_volts[r][slot] = volts;
    energy_period_sum[r] += amps;
    if (history_cycles >= setup[r].period)
      energy_period_sum[r] -= history_amps[r][int'((history_cycles - setup[r].period) % HISTORY)];
    if (energy_watch) begin
      automatic real mean = energy_period_sum[r] / real'(setup[r].period);
      if (mean < energy_period_low[r]) energy_period_low[r] = mean;
      if (mean > energy_period_high[r]) energy_period_high[r] = mean;
    end

    // The converter took the sample at the previous edge, before or after the plant stepped
    if (err_valid[r] && history_cycles >= 2) begin
      automatic real low = volts;
      automatic real high = volts;
      for (int back = 1; back <= 2; back++) begin
        automatic real seen = history_volts[r][int'((history_cycles - back) % HISTORY)];
        if (seen < low) low = seen;
        if (seen > high) high = seen;
      end
      tlm_sample_low[r].push_back(low);
      tlm_sample_high[r].push_back(high);
    end
  end
  for (int p = 0; p < NUM_PHASES; p++) begin
    tlm_phase_sum[p] += plant.phase_current[p];
    if (plant.phase_current[p] > tlm_phase_high[p]) tlm_phase_high[p] = plant.phase_current[p];
    if (plant.phase_current[p] < tlm_phase_low[p]) tlm_phase_low[p] = plant.phase_current[p];
    if (dead_rise[p] > tlm_rise_high[p]) tlm_rise_high[p] = dead_rise[p];
    if (history_cycles % BLOCK == 0) block_amps[p][block] = 0.0;
    block_amps[p][block] += plant.phase_current[p];
  end
  history_cycles++;
end


always @(posedge clk)
  if (iadc_rsp_valid) begin
    automatic int phase = int'(iadc_rsp_chan);
    automatic int trimmed = ((int'(iadc_rsp_data) - trim_offset(phase)) * trim_gain(phase)) >>> 10;
    port_amps_sum[phase] += real'(trimmed) * IOUT_LSB;
    port_amps_count[phase]++;
  end

function automatic real signed_field(logic [31:0] word, int lsb, int width);
  longint value = longint'(word >> lsb) & ((64'd1 << width) - 1);
  if (value >= (64'd1 << (width - 1))) value -= 64'd1 << width;
  return real'(value);
endfunction

function automatic bit outside(real seen, real low, real high);
  return seen > high || seen < low;
endfunction

task automatic tlm_clear();
  wr(REG_CMD, 32'b1);
  for (int r = 0; r < NUM_RAILS; r++) tlm_restart(r);
endtask

// TOLERANCES
// Every bound is the plant figure plus the error terms of the path from the plant to the
// register, which the test plan derives (Telemetry tolerances). No term comes from a run.
typedef struct {
  real low;
  real high;
} span_t;

localparam real VOUT_LSB = 0.5e-3;
localparam real POUT_LSB = 1.0e-3;
localparam real ENERGY_LSB = 102.4e-9;

// Trim the bench programs for a phase, as assign_phases writes it
function automatic int trim_offset(int phase);
  return 128 + round_to_int(offset_error[phase]);
endfunction

function automatic int trim_gain(int phase);
  return round_to_int(2048.0 / (1.0 + gain_error[phase]));
endfunction

// Error of one phase reading against the phase's period average, in A
function automatic span_t phase_reading(int phase, real amps, real volts);
  span_t error;
  real gain = real'(trim_gain(phase)) / 8192.0;
  real scale = iadc.scale[phase] * gain;
  real offset = (iadc.offset[phase] - real'(trim_offset(phase))) * gain;
  real slope = (plant.vin - volts - amps * plant.dcr[phase]) / plant.inductance[phase] *
      FINE_STEP_S * scale;
  real late = (rail_used[0] && rail_used[1]) ? 32.0 : 0.0;
  real delay = real'(plant.stage_delay[phase]);
  real fixed = amps * (scale - 1.0) + offset;

  // A current that is not positive at the leading edge starts to rise when the low side
  // turns off, up to dead_rise before the high interval whose centre is sampled.
  real rise_early = (tlm_phase_low[phase] <= 0.0) ? real'(tlm_rise_high[phase]) : 0.0;
  error.low  = fixed - 0.5 * gain - IOUT_LSB - slope * (16.0 + delay);
  error.high = fixed + 0.5 * gain + slope * (16.0 - delay + late + 0.5 * rise_early);
  return error;
endfunction

function automatic span_t rail_reading(int rail, real volts);
  span_t error = '{0.0, 0.0};
  for (int p = 0; p < NUM_PHASES; p++) begin
    if (plant.rail_of[p] != rail) continue;
    begin
      automatic span_t one = phase_reading(p, tlm_phase_sum[p] / real'(tlm_count[rail]), volts);
      error.low  += one.low;
      error.high += one.high;
    end
  end
  return error;
endfunction

// Largest distance of the period average of the rail current from the plant figure, over
// averages that end in the last span cycles
function automatic span_t current_window(int rail, int period, int span, real expected);
  span_t offset = '{0.0, 0.0};
  real sum = 0.0;
  longint first = history_cycles - longint'(span) - longint'(period);
  if (first < 0) first = 0;
  for (longint c = first; c < history_cycles; c++) begin
    sum += history_amps[rail][int'(c % HISTORY)];
    if (c - first >= period) sum -= history_amps[rail][int'((c - period) % HISTORY)];
    if (c - first >= period - 1) begin
      automatic real mean = sum / real'(period);
      if (mean - expected > offset.high) offset.high = mean - expected;
      if (mean - expected < offset.low) offset.low = mean - expected;
    end
  end
  return offset;
endfunction

// The same for the mean of count consecutive error samples, over the last span samples
function automatic span_t voltage_window(int rail, int count, int span, real expected);
  span_t offset = '{0.0, 0.0};
  int size = tlm_sample_low[rail].size();
  int first = (size > span + count) ? size - span - count : 0;
  real low = 0.0;
  real high = 0.0;
  if (count > size) count = size;
  for (int k = first; k < size; k++) begin
    low  += tlm_sample_low[rail][k];
    high += tlm_sample_high[rail][k];
    if (k - first >= count) begin
      low  -= tlm_sample_low[rail][k-count];
      high -= tlm_sample_high[rail][k-count];
    end
    if (k - first >= count - 1) begin
      if (high / real'(count) - expected > offset.high) offset.high = high / real'(count) - expected;
      if (low / real'(count) - expected < offset.low) offset.low = low / real'(count) - expected;
    end
  end
  return offset;
endfunction

// Bounds of one Vout and one Iout reading, or of a mean of them, over a register window
function automatic span_t vout_bounds(int rail, int window_cycles, real volts);
  int samples = (window_cycles + SAMPLE_DIV - 1) / SAMPLE_DIV;
  span_t window = voltage_window(rail, samples, samples + 2, volts);
  return '{volts + window.low - 0.5e-3, volts + window.high + 0.5e-3};
endfunction

function automatic span_t iout_bounds(int rail, int window_cycles, real amps, real volts);
  int period = setup[rail].period;
  span_t window = current_window(rail, period, 2 * window_cycles + 2 * period + 16, amps);
  span_t reading = rail_reading(rail, volts);
  return '{amps + reading.low + window.low, amps + reading.high + window.high};
endfunction

function automatic int active_count(int rail);
  return $countones(setup[rail].phases);
endfunction

// Averages against the plant over the last 20 us, for one window setting
task automatic check_averages(int rail, int vout_shift, int iout_shift, int pout_shift,
                              string what);
  logic [31:0] vi, pout;
  real volts, amps, watts, seen_volts, seen_amps, seen_watts;
  span_t vout_span, iout_span, vout_read, iout_read, pout_span;
  int vout_cycles = (1 << vout_shift) * SAMPLE_DIV;
  int iout_cycles = (1 << iout_shift) * setup[rail].period / active_count(rail);
  int pout_cycles = (1 << pout_shift) * SAMPLE_DIV;
  for (int r = 0; r < NUM_RAILS; r++) tlm_restart(r);
  run_us(20.0);
  volts = tlm_v_sum[rail] / real'(tlm_count[rail]);
  amps  = tlm_i_sum[rail] / real'(tlm_count[rail]);
  watts = tlm_p_sum[rail] / real'(tlm_count[rail]);
  rd(rail_reg(rail, R_TLM_VI), vi);
  rd(rail_reg(rail, R_TLM_POUT), pout);
  seen_volts = real'(vi[15:0]) * VOUT_LSB;
  seen_amps  = signed_field(vi, 16, 16) * IOUT_LSB;
  seen_watts = signed_field(pout, 0, 24) * POUT_LSB;

  // averages, and the readings that form the power
  vout_span = vout_bounds(rail, vout_cycles, volts);
  vout_span.low -= VOUT_LSB;
  iout_span = iout_bounds(rail, iout_cycles, amps, volts);
  iout_span.low -= IOUT_LSB;
  vout_read = vout_bounds(rail, pout_cycles, volts);
  iout_read = iout_bounds(rail, pout_cycles, amps, volts);
  pout_span = '{vout_read.low * iout_read.low - 2.0 * POUT_LSB, vout_read.high * iout_read.high};

  $display("%s: rail %0d Vout %.4f V (plant %.4f), Iout %.2f A (%.2f), Pout %.2f W (%.2f)",
           what, rail, seen_volts, volts, seen_amps, amps, seen_watts, watts);
  $display("%s: rail %0d bounds Vout %.4f to %.4f V, Iout %.2f to %.2f A, Pout %.2f to %.2f W",
           what, rail, vout_span.low, vout_span.high, iout_span.low, iout_span.high,
           pout_span.low, pout_span.high);
  begin
    string line = "";
    for (int p = 0; p < NUM_PHASES; p++)
    if (plant.rail_of[p] == rail && port_amps_count[p] != 0)
      line = {line, $sformatf(" %.2f", port_amps_sum[p] / real'(port_amps_count[p]) -
                                        tlm_phase_sum[p] / real'(tlm_count[rail]))};
    $display("%s: rail %0d phase results less the plant phase averages (A):%s", what, rail, line);
  end
  $display("MEASURE tlm_vout_error_mv %.2f mV bound %.2f", (seen_volts - volts) * 1.0e3,
           ((seen_volts >= volts) ? vout_span.high - volts : volts - vout_span.low) * 1.0e3);
  $display("MEASURE tlm_iout_error_a %.2f A bound %.2f", seen_amps - amps,
           (seen_amps >= amps) ? iout_span.high - amps : amps - iout_span.low);
  if (outside(seen_volts, vout_span.low, vout_span.high))
    tb_error($sformatf("%s: rail %0d VOUT %.4f V outside %.4f to %.4f V (plant %.4f V)", what,
                       rail, seen_volts, vout_span.low, vout_span.high, volts));
  if (outside(seen_amps, iout_span.low, iout_span.high))
    tb_error($sformatf("%s: rail %0d IOUT %.2f A outside %.2f to %.2f A (plant %.2f A)", what,
                       rail, seen_amps, iout_span.low, iout_span.high, amps));
  if (outside(seen_watts, pout_span.low, pout_span.high))
    tb_error($sformatf("%s: rail %0d POUT %.2f W outside %.2f to %.2f W (plant %.2f W)", what,
                       rail, seen_watts, pout_span.low, pout_span.high, watts));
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
          check_averages(r, shifts[k], shifts[k] - 3, shifts[k],
                         $sformatf("window 2^%0d, %.0f A", shifts[k], loads[j]));
    end
  end
endtask

// Period averages of the phases of a rail, lowest of each phase over the blocks up to
// block_end, summed. A reading whose centred samples all lie in those blocks, a period
// before block_end at the latest, cannot be lower except by its reading errors.
function automatic real lowest_share(int rail, longint block_end, int blocks_back);
  int per_period = setup[rail].period / BLOCK;
  real total = 0.0;
  for (int p = 0; p < NUM_PHASES; p++) begin
    automatic real lowest = 1.0e9;
    if (plant.rail_of[p] != rail) continue;
    for (longint b = block_end - blocks_back; b <= block_end; b++) begin
      automatic real sum = 0.0;
      for (longint j = b - per_period + 1; j <= b; j++) sum += block_amps[p][int'(j % BLOCKS)];
      if (sum / real'(per_period * BLOCK) < lowest) lowest = sum / real'(per_period * BLOCK);
    end
    total += lowest;
  end
  return total;
endfunction

// PEAK AND VALLEY AFTER A LOAD STEP
// The valley is the lowest Vout reading, so it lies within half a millivolt of the lowest
// output at a sample. Every current reading is a sum of sampled phase currents, so the
// peak is below the sum of the highest currents with their reading errors. Readings made
// once the transient event is three periods past hold centred samples only, so the peak
// is at least the sum of the lowest period averages around the best of them.
task automatic test_tlm_peak();
  logic [31:0] vpeak, ipeak, ppeak, pvalley;
  real valley, peak, high_watts, low_watts, volts;
  real lowest_sample[NUM_RAILS], highest_of_lowest[NUM_RAILS];
  longint settled[NUM_RAILS];
  int marks[NUM_RAILS];
  bring_up();
  order_enable = rail_used;
  for (int r = 0; r < NUM_RAILS; r++) if (rail_used[r]) plant.set_load(r, 20.0, 1.0);
  run_us(40.0);
  tlm_clear();
  for (int r = 0; r < NUM_RAILS; r++) begin
    marks[r] = tlm_sample_low[r].size();
    settled[r] = history_cycles + longint'(0.2 * CYCLES_PER_US) + 3 * setup[r].period;
  end
  for (int r = 0; r < NUM_RAILS; r++) if (rail_used[r]) plant.set_load(r, 140.0, 0.2);
  for (int k = 0; k < 40 * 320; k++) begin
    @(posedge clk);
    for (int r = 0; r < NUM_RAILS; r++)
    if (atr_in_event[r]) settled[r] = history_cycles + 3 * setup[r].period;
  end
  for (int r = 0; r < NUM_RAILS; r++) begin
    span_t static_error;
    span_t peak_span;
    real highest = 0.0;
    real best = -1.0e9;
    if (!rail_used[r]) continue;
    rd(rail_reg(r, R_TLM_VPEAK), vpeak);
    rd(rail_reg(r, R_TLM_IPEAK), ipeak);
    rd(rail_reg(r, R_TLM_PPEAK), ppeak);
    rd(rail_reg(r, R_TLM_PVALLEY), pvalley);
    valley = real'(vpeak[31:16]) * VOUT_LSB;
    peak = signed_field(ipeak, 0, 16) * IOUT_LSB;
    high_watts = signed_field(ppeak, 0, 24) * POUT_LSB;
    low_watts = signed_field(pvalley, 0, 24) * POUT_LSB;
    volts = tlm_v_sum[r] / real'(tlm_count[r]);

    // Vout valley
    lowest_sample[r] = 1.0e9;
    highest_of_lowest[r] = 1.0e9;
    for (int k = marks[r]; k < tlm_sample_low[r].size(); k++) begin
      if (tlm_sample_low[r][k] < lowest_sample[r]) lowest_sample[r] = tlm_sample_low[r][k];
      if (tlm_sample_high[r][k] < highest_of_lowest[r])
        highest_of_lowest[r] = tlm_sample_high[r][k];
    end

    // Iout peak
    static_error = '{0.0, 0.0};
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (plant.rail_of[p] != r) continue;
      begin
        automatic span_t one = phase_reading(p, tlm_phase_sum[p] / real'(tlm_count[r]), volts);
        automatic real gain = real'(trim_gain(p)) / 8192.0;
        static_error.low += one.low;
        highest += tlm_phase_high[p] * iadc.scale[p] * gain + 0.5 * gain +
            (iadc.offset[p] - real'(trim_offset(p))) * gain;
      end
    end
    for (longint b = settled[r] / BLOCK; b < (history_cycles - setup[r].period) / BLOCK; b++) begin
      automatic real share = lowest_share(r, b + setup[r].period / BLOCK,
                                          4 * setup[r].period / BLOCK);
      if (share > best) best = share;
    end
    peak_span = '{best + static_error.low, highest};

    $display("rail %0d: Vout valley %.4f V (plant %.4f, %.4f to %.4f at the samples)", r,
             valley, tlm_v_low[r], lowest_sample[r], highest_of_lowest[r]);
    $display("rail %0d: Iout peak %.2f A (plant %.2f, bounds %.2f to %.2f)", r, peak,
             tlm_i_high[r], peak_span.low, peak_span.high);
    $display("rail %0d: Vout peak %.4f V, Iout valley %.2f A, Pout %.2f to %.2f W", r,
             real'(vpeak[15:0]) * VOUT_LSB, signed_field(ipeak, 16, 16) * IOUT_LSB, low_watts,
             high_watts);
    if (outside(valley, lowest_sample[r] - 0.5e-3, highest_of_lowest[r] + 0.5e-3))
      tb_error($sformatf("rail %0d VOUT_VALLEY %.4f V, lowest sampled output %.4f to %.4f V", r,
                         valley, lowest_sample[r], highest_of_lowest[r]));
    if (best < 0.0) tb_error($sformatf("rail %0d: no settled reading after the step", r));
    if (outside(peak, peak_span.low, peak_span.high))
      tb_error($sformatf("rail %0d IOUT_PEAK %.2f A outside %.2f to %.2f A", r, peak,
                         peak_span.low, peak_span.high));
    if (vpeak[15:0] < vpeak[31:16] || signed_field(ipeak, 0, 16) < signed_field(ipeak, 16, 16) ||
        high_watts < low_watts)
      tb_error($sformatf("rail %0d: a peak below its valley", r));
    if (high_watts < 0.9 * peak * valley)
      tb_error($sformatf("rail %0d POUT_PEAK %.2f W below Vout valley times Iout peak", r,
                         high_watts));
  end

  // After a clear at the new load the dip of the step is gone from the valley
  tlm_clear();
  marks[0] = tlm_sample_low[0].size();
  run_us(5.0);
  rd(rail_reg(0, R_TLM_VPEAK), vpeak);
  valley = real'(vpeak[31:16]) * VOUT_LSB;
  lowest_sample[0] = 1.0e9;
  highest_of_lowest[0] = 1.0e9;
  for (int k = marks[0]; k < tlm_sample_low[0].size(); k++) begin
    if (tlm_sample_low[0][k] < lowest_sample[0]) lowest_sample[0] = tlm_sample_low[0][k];
    if (tlm_sample_high[0][k] < highest_of_lowest[0]) highest_of_lowest[0] = tlm_sample_high[0][k];
  end
  $display("rail 0: Vout valley %.4f V after the clear (plant %.4f, %.4f to %.4f at the samples)",
           valley, tlm_v_low[0], lowest_sample[0], highest_of_lowest[0]);
  if (outside(valley, lowest_sample[0] - 0.5e-3, highest_of_lowest[0] + 0.5e-3))
    tb_error($sformatf("rail 0 VOUT_VALLEY %.4f V after the clear, lowest sampled output %.4f to %.4f V",
                       valley, lowest_sample[0], highest_of_lowest[0]));
endtask

// ENERGY OVER A LONG RUN
// Each product is a Vout reading times an Iout reading. The Vout readings lie within half a
// millivolt of the sampled outputs, and the Iout readings within their reading errors of the
// period averages of the rail current, so the energy lies between the run time times the
// lowest and the highest product, less one LSB of the register and one product either way.
task automatic test_tlm_energy();
  logic [31:0] low, high;
  real joules, seconds, volts, amps;
  real volts_low, volts_high;
  int marks[NUM_RAILS];
  longint start;
  bring_up();
  order_enable = rail_used;
  for (int r = 0; r < NUM_RAILS; r++) if (rail_used[r]) plant.set_load(r, 100.0, 1.0);
  run_us(30.0);
  tlm_clear();
  start = history_cycles;
  for (int r = 0; r < NUM_RAILS; r++) begin
    marks[r] = tlm_sample_low[r].size();
    energy_period_low[r] = 1.0e9;
    energy_period_high[r] = -1.0e9;
  end
  energy_watch = 1'b1;
  run_us(400.0);
  energy_watch = 1'b0;
  for (int r = 0; r < NUM_RAILS; r++) begin
    span_t reading;
    span_t energy;
    real product;
    if (!rail_used[r]) continue;
    rd(rail_reg(r, R_TLM_ENERGY_LO), low);
    rd(rail_reg(r, R_TLM_ENERGY_HI), high);
    joules = (real'(high[15:0]) * 4294967296.0 + real'(low)) * ENERGY_LSB;
    seconds = real'(history_cycles - start) * CLK_PERIOD_S;
    volts = tlm_v_sum[r] / real'(tlm_count[r]);
    amps = tlm_i_sum[r] / real'(tlm_count[r]);
    volts_low = 1.0e9;
    volts_high = -1.0e9;
    for (int k = marks[r]; k < tlm_sample_low[r].size(); k++) begin
      if (tlm_sample_low[r][k] < volts_low) volts_low = tlm_sample_low[r][k];
      if (tlm_sample_high[r][k] > volts_high) volts_high = tlm_sample_high[r][k];
    end
    reading = rail_reading(r, volts);
    product = (volts_high + 0.5e-3) * (energy_period_high[r] + reading.high);
    energy.low = seconds * (volts_low - 0.5e-3) * (energy_period_low[r] + reading.low) -
        ENERGY_LSB - product * real'(SAMPLE_DIV) * CLK_PERIOD_S;
    energy.high = seconds * product + product * real'(SAMPLE_DIV) * CLK_PERIOD_S;
    $display("rail %0d: energy %.6f J, plant %.6f J, bounds %.6f to %.6f J", r, joules,
             tlm_joules[r], energy.low, energy.high);
    $display("MEASURE tlm_energy_error %.2f %% bound %.1f", 100.0 * (joules / tlm_joules[r] - 1.0),
             100.0 * ((joules >= tlm_joules[r]) ? energy.high / tlm_joules[r] - 1.0 :
                      1.0 - energy.low / tlm_joules[r]));
    if (outside(joules, energy.low, energy.high))
      tb_error($sformatf("rail %0d ENERGY %.6f J outside %.6f to %.6f J (plant %.6f J)", r, joules,
                         energy.low, energy.high, tlm_joules[r]));
  end
endtask

`VGV_TEST(tlm_average)
`VGV_TEST(tlm_peak)
`VGV_TEST(tlm_energy)
