// POWER-GOOD TESTS

task automatic program_pgood(int rail, int delay, int filter);
  wr(rail_reg(rail, R_PROT_PGOOD), 32'(delay) | (32'(filter) << 16));
  commit(rail);
  pgood_delay[rail]  = delay;
  pgood_filter[rail] = filter;
endtask

// PORT RECORD
// Accepted error samples of each rail with their port cycle, and every change of pgood
bit pg_watch = 1'b0;
longint pg_last_accept[NUM_RAILS] = '{default: -100};
longint pg_samples[NUM_RAILS][$];
bit pg_in_band[NUM_RAILS][$];
longint pg_rises[NUM_RAILS][$];
longint pg_falls[NUM_RAILS][$];
logic [NUM_RAILS-1:0] pg_before = '0;
int pg_longest_run[NUM_RAILS] = '{default: 0};
int pg_run[NUM_RAILS] = '{default: 0};
longint pg_outside[NUM_RAILS] = '{default: 0};
int pg_peak[NUM_RAILS] = '{default: 0};  // largest error magnitude, mV
longint pg_dac_target[NUM_RAILS] = '{default: -1};  // first cycle with the DAC at the boot target

always @(posedge clk)
  if (!rst_n) begin
    pg_before = '0;
    for (int r = 0; r < NUM_RAILS; r++) pg_last_accept[r] = -100;
  end else begin
    automatic longint now = ended_cycle();
    for (int r = 0; r < NUM_RAILS; r++) begin
      automatic bit accepted = err_valid[r] && now - pg_last_accept[r] >= 8;
      if (accepted) pg_last_accept[r] = now;
      if (!pg_watch) continue;
      if (pgood[r] && !pg_before[r]) pg_rises[r].push_back(now);
      if (!pgood[r] && pg_before[r]) pg_falls[r].push_back(now);
      if (accepted) begin
        automatic bit in_band = pgood_in_band(r, err_data[r]);
        pg_samples[r].push_back(now);
        pg_in_band[r].push_back(in_band);
        pg_run[r] = in_band ? 0 : pg_run[r] + 1;
        if (!in_band) pg_outside[r]++;
        if (int'(err_data[r]) > pg_peak[r]) pg_peak[r] = int'(err_data[r]);
        if (-int'(err_data[r]) > pg_peak[r]) pg_peak[r] = -int'(err_data[r]);
        if (pg_run[r] > pg_longest_run[r]) pg_longest_run[r] = pg_run[r];
      end
      if (pg_dac_target[r] < 0 && dac_code[r] == dac_t'(setup[r].boot_target))
        pg_dac_target[r] = now;
    end
    pg_before = pgood;
  end

task automatic pg_restart_record();
  for (int r = 0; r < NUM_RAILS; r++) begin
    pg_samples[r].delete();
    pg_in_band[r].delete();
    pg_rises[r].delete();
    pg_falls[r].delete();
    pg_longest_run[r] = 0;
    pg_run[r] = 0;
    pg_outside[r] = 0;
    pg_peak[r] = 0;
  end
endtask

// First accepted in-band sample at or after a port cycle
function automatic longint pg_first_in_band(int rail, longint from);
  foreach (pg_samples[rail][k]) if (pg_samples[rail][k] >= from && pg_in_band[rail][k])
    return pg_samples[rail][k];
  return -1;
endfunction

// Port cycle at which pgood must rise, from the samples at or after a port cycle. The
// first in-band sample qualifies the rail, and an out-of-band sample up to 256 DELAY
// cycles after it ends the qualification, because pgood is still low. -1 if the record
// holds no qualifying sample.
function automatic longint pg_expected_rise(int rail, longint from, int delay);
  longint qualifying = -1;
  foreach (pg_samples[rail][k]) begin
    if (pg_samples[rail][k] < from) continue;
    if (qualifying >= 0 && pg_samples[rail][k] > qualifying + 256 * longint'(delay)) break;
    if (!pg_in_band[rail][k]) qualifying = -1;
    else if (qualifying < 0) qualifying = pg_samples[rail][k];
  end
  return (qualifying < 0) ? -1 : qualifying + 2 + 256 * longint'(delay);
endfunction

task automatic wait_pgood_high(int rail, real timeout_us, string what);
  longint limit = ended_cycle() + longint'(timeout_us * CYCLES_PER_US);
  while (!pgood[rail] && ended_cycle() < limit) @(posedge clk);
  if (!pgood[rail]) tb_error($sformatf("%s: pgood[%0d] low after %.0f us", what, rail, timeout_us));

  // past the edge of the rise, so that a record started now does not see it
  cycles(2);
endtask

// ASSERTION DELAY AFTER SOFT START
// Soft start ends in the cycle in which the reference reaches the boot target, which the
// DAC port shows one cycle later with no load line. From that cycle the rail is eligible,
// so the first accepted in-band sample n with n + 1 at or after it qualifies the rail, and
// pgood must rise exactly at n + 2 + 256 DELAY, with the reset value DELAY = 4. A sample
// outside the band before the rise ends the qualification, and the next in-band sample
// starts the delay again.
task automatic test_pgood_delay();
  pg_watch = 1'b1;
  bring_up();
  cycles(2000);
  for (int r = 0; r < NUM_RAILS; r++) begin
    longint regulate;
    longint qualifying;
    longint expected;
    if (!rail_used[r]) continue;
    regulate = pg_dac_target[r] - 1;
    qualifying = pg_first_in_band(r, regulate - 1);
    expected = pg_expected_rise(r, regulate - 1, pgood_delay[r]);
    $display("rail %0d: soft start ends at %0d, first sample in the band at %0d, pgood rises at %0d, expected %0d",
             r, regulate, qualifying, (pg_rises[r].size() != 0) ? pg_rises[r][0] : -1, expected);
    if (expected != qualifying + 2 + 256 * longint'(pgood_delay[r]))
      $display("rail %0d: a sample outside the band during the delay moved the rise", r);
    if (pg_dac_target[r] < 0 || qualifying < 0)
      tb_error($sformatf("rail %0d: no end of soft start or no sample in the band", r));
    else if (pg_rises[r].size() != 1 || pg_rises[r][0] != expected)
      tb_error($sformatf("rail %0d: %0d pgood rises, the first at %0d, expected one at %0d", r,
                         pg_rises[r].size(), (pg_rises[r].size() != 0) ? pg_rises[r][0] : -1,
                         expected));
    if (pg_falls[r].size() != 0)
      tb_error($sformatf("rail %0d: pgood fell at %0d in regulation", r, pg_falls[r][0]));
  end
  pg_watch = 1'b0;
endtask

// RATED LOAD STEPS
// The load profile of top_load_step, whose steps must leave the output outside the band
// for some samples and outside it for no more than FILTER in a row. pgood must stay high
// from regulation to the end, including the releases. The 100 A step of rail 1 stays
// inside 50 mV, so rail 1 runs with a band of PG_STEP_BAND, committed once pgood is high.
localparam int PG_STEP_BAND = 30;

task automatic test_pgood_step();
  longint last;
  bring_up();
  for (int r = 0; r < NUM_RAILS; r++) if (rail_used[r]) wait_pgood_high(r, 20.0, "before the steps");
  if (rail_used[1]) begin
    prot_setup[1].pgood_band = PG_STEP_BAND;
    program_prot(1);
    run_us(2.0);
    if (!pgood[1]) tb_error("pgood[1] low after the band was narrowed");
  end
  pg_restart_record();
  pg_watch = 1'b1;
  order_enable = rail_used;
  plant.load_profile(
      RAIL1_EN ? "dv/tests/cases/load_steps.txt" : "dv/tests/cases/load_steps_rail0.txt");
  run_us(400.0);
  pg_watch = 1'b0;
  for (int r = 0; r < NUM_RAILS; r++) begin
    if (!rail_used[r]) continue;
    $display("rail %0d: %0d samples outside %0d mV, longest run %0d against a filter of %0d, peak %0d mV, pgood fell %0d times",
             r, pg_outside[r], pgood_band[r], pg_longest_run[r], pgood_filter[r], pg_peak[r],
             pg_falls[r].size());
    if (pg_outside[r] == 0)
      tb_error($sformatf("rail %0d: no sample left the band, so the filter was not used", r));
    if (pg_longest_run[r] > pgood_filter[r])
      tb_error($sformatf("rail %0d: a rated step left the band for %0d samples, past the filter",
                         r, pg_longest_run[r]));
    if (pg_falls[r].size() != 0)
      tb_error($sformatf("rail %0d: pgood fell at %0d during the rated steps", r, pg_falls[r][0]));
  end
  if (!rail_used[1]) return;

  // One sample 10 mV past the narrower band, with FILTER at 0, must take pgood low at
  // n + 2. It would stay inside 50 mV, so the design must be using the narrower band.
  program_pgood(1, pgood_delay[1], 0);
  run_us(2.0);
  pg_restart_record();
  pg_watch = 1'b1;
  pg_excursion(1, -real'(PG_STEP_BAND + 10), 1, last);
  cycles(4 * SAMPLE_DIV);
  pg_watch = 1'b0;
  pg_check_excursion(1, last, 1, "rail 1 past the narrower band");
  $display("rail 1 past the narrower band: sample at %0d, pgood falls %p", last, pg_falls[1]);
  if (pg_falls[1].size() != 1 || pg_falls[1][0] != last + 2)
    tb_error($sformatf("rail 1: pgood fell at %p past the narrower band, expected once at %0d",
                       pg_falls[1], last + 2));
endtask

// Moves the converter so that count consecutive samples of the rail read the given error
// offset, and returns the port cycle of the last of them
task automatic pg_excursion(int rail, real offset_mv, int count, output longint last);
  @(posedge clk iff err_valid[rail]);
  cycles(2);
  err_adc.offset_mv[rail] = offset_mv;
  for (int k = 0; k < count; k++) @(posedge clk iff err_valid[rail]);
  last = ended_cycle();
  cycles(2);
  err_adc.offset_mv[rail] = 0.0;
endtask

// Every sample of the excursion outside the band and its neighbours inside
task automatic pg_check_excursion(int rail, longint last, int count, string what);
  int index = -1;
  foreach (pg_samples[rail][k]) if (pg_samples[rail][k] == last) index = k;
  if (index < count || index + 1 >= pg_samples[rail].size()) begin
    tb_error($sformatf("%s: excursion sample at %0d not recorded", what, last));
    return;
  end
  for (int k = index - count + 1; k <= index; k++)
  if (pg_in_band[rail][k]) tb_error($sformatf("%s: sample at %0d in the band", what, pg_samples[rail][k]));
  if (!pg_in_band[rail][index-count] || !pg_in_band[rail][index+1])
    tb_error($sformatf("%s: the excursion is not bounded by samples in the band", what));
endtask

// DEASSERTION FILTER
// With FILTER = 8 and DELAY = 1, excursions of 7 and 8 samples at -70 mV must leave pgood
// high. One of 9 samples must take it low at n + 2 of the ninth and not before, and the
// first in-band sample n' after it must bring it back at n' + 2 + 256. The filter does
// not act while pgood is low, so a single sample out after n', in the middle of the delay
// or at n' + 256 where it meets the end of the timer, must keep pgood low at n' + 2 + 256,
// and the next in-band sample n'' must bring it up at n'' + 2 + 256.
localparam int PG_FILTER = 8;
localparam int PG_DELAY = 1;

// Takes pgood low with FILTER + 1 samples out, lets the next sample qualify the rail and
// moves the sample of port cycle qualifying + offset out of the band
task automatic pg_delay_break(int rail, longint offset, string what);
  longint last;
  longint qualifying;
  longint outside;
  longint expected;
  int index = -1;
  run_us(10.0);
  if (!pgood[rail]) tb_error($sformatf("%s: pgood low before the excursion", what));
  pg_restart_record();
  pg_watch = 1'b1;
  pg_excursion(rail, -real'(pgood_band[rail] + 20), PG_FILTER + 1, last);

  // qualifying sample, then the one moved out
  @(posedge clk iff err_valid[rail]);
  qualifying = ended_cycle();
  while (ended_cycle() + SAMPLE_DIV < qualifying + offset) @(posedge clk iff err_valid[rail]);
  cycles(2);
  err_adc.offset_mv[rail] = -real'(pgood_band[rail] + 20);
  @(posedge clk iff err_valid[rail]);
  outside = ended_cycle();
  cycles(2);
  err_adc.offset_mv[rail] = 0.0;
  cycles(4 * SAMPLE_DIV + 256 * PG_DELAY + 16);
  pg_watch = 1'b0;

  expected = pg_first_in_band(rail, outside + 1) + 2 + 256 * PG_DELAY;
  $display("%s: pgood falls %p, qualifying sample %0d, sample out %0d, rises %p, expected %0d",
           what, pg_falls[rail], qualifying, outside, pg_rises[rail], expected);

  // stimulus as intended
  foreach (pg_samples[rail][k]) if (pg_samples[rail][k] == outside) index = k;
  if (outside != qualifying + offset)
    tb_error($sformatf("%s: sample out at %0d, intended at %0d", what, outside,
                       qualifying + offset));
  if (index < 0 || pg_in_band[rail][index])
    tb_error($sformatf("%s: sample at %0d not recorded out of the band", what, outside));
  foreach (pg_samples[rail][k])
  if (pg_samples[rail][k] > last && pg_samples[rail][k] < outside && !pg_in_band[rail][k])
    tb_error($sformatf("%s: sample at %0d out of the band before the intended one", what,
                       pg_samples[rail][k]));
  if (pg_expected_rise(rail, last + 1, PG_DELAY) != expected)
    tb_error($sformatf("%s: the samples after the intended one leave the band", what));

  // fall, no rise from the first qualification, rise from the next one
  if (pg_falls[rail].size() != 1 || pg_falls[rail][0] != last + 2)
    tb_error($sformatf("%s: pgood fell at %p, expected once at %0d", what, pg_falls[rail],
                       last + 2));
  foreach (pg_rises[rail][k])
  if (pg_rises[rail][k] == qualifying + 2 + 256 * PG_DELAY)
    tb_error($sformatf("%s: pgood rose at %0d after a sample out during the delay", what,
                       pg_rises[rail][k]));
  if (pg_rises[rail].size() != 1 || pg_rises[rail][0] != expected)
    tb_error($sformatf("%s: pgood rose at %p, expected once at %0d", what, pg_rises[rail],
                       expected));
endtask

task automatic test_pgood_filter();
  longint last;
  longint expected;
  int excursions[3] = '{PG_FILTER - 1, PG_FILTER, PG_FILTER + 1};
  bring_up();
  for (int r = 0; r < NUM_RAILS; r++)
  if (rail_used[r]) begin
    program_pgood(r, PG_DELAY, PG_FILTER);
    wait_pgood_high(r, 20.0, "before the excursions");
  end
  for (int r = 0; r < NUM_RAILS; r++) begin
    if (!rail_used[r]) continue;
    foreach (excursions[k]) begin
      automatic int count = excursions[k];
      automatic string what = $sformatf("rail %0d, %0d samples out", r, count);
      run_us(10.0);
      if (!pgood[r]) tb_error($sformatf("%s: pgood low before the excursion", what));
      pg_restart_record();
      pg_watch = 1'b1;
      pg_excursion(r, -real'(pgood_band[r] + 20), count, last);
      cycles(6 * SAMPLE_DIV + 256 * PG_DELAY + 16);
      pg_watch = 1'b0;
      pg_check_excursion(r, last, count, what);
      $display("%s: last at %0d, pgood falls %p, rises %p", what, last, pg_falls[r], pg_rises[r]);
      if (count <= PG_FILTER) begin
        if (pg_falls[r].size() != 0)
          tb_error($sformatf("%s: pgood fell at %0d within the filter", what, pg_falls[r][0]));
      end else begin
        expected = pg_expected_rise(r, last + 1, PG_DELAY);
        if (pg_falls[r].size() != 1 || pg_falls[r][0] != last + 2)
          tb_error($sformatf("%s: pgood fell at %p, expected once at %0d", what, pg_falls[r],
                             last + 2));
        if (pg_rises[r].size() != 1 || pg_rises[r][0] != expected)
          tb_error($sformatf("%s: pgood rose at %p, expected once at %0d", what, pg_rises[r],
                             expected));
      end
    end

    // out of the band during the delay, in its middle and in the cycle the timer ends
    pg_delay_break(r, 4 * SAMPLE_DIV, $sformatf("rail %0d, one sample out in the delay", r));
    pg_delay_break(r, 256 * PG_DELAY,
                   $sformatf("rail %0d, one sample out at the end of the delay", r));
  end
endtask

// IMMEDIATE DROPS
// Two lost samples end one stale window, so stale rises 13 cycles after the last sample
// and pgood must fall one cycle later, with FILTER at its reset value. A full-scale sample
// is an over-voltage: the filter holds pgood at n + 2 and the shutdown takes it low at n + 3,
// within the 3 cycles of the protection bound. Each time the rail must come back.
task automatic test_pgood_fault();
  longint last;
  longint expected;
  int window = 12;
  faults_expected = 1'b1;
  for (int r = 0; r < NUM_RAILS; r++) prot_setup[r].hiccup_time = 4;
  bring_up();
  for (int r = 0; r < NUM_RAILS; r++) begin
    if (!rail_used[r]) continue;
    wait_pgood_high(r, 20.0, "before the drops");

    // lost samples
    pg_restart_record();
    pg_watch = 1'b1;
    @(posedge clk iff err_valid[r]);
    last = ended_cycle();
    err_adc.drop_samples[r] = 2;
    cycles(3 * SAMPLE_DIV + 256 * pgood_delay[r] + 64);
    pg_watch = 1'b0;
    expected = pg_expected_rise(r, last + 1, pgood_delay[r]);
    $display("rail %0d stale: last sample %0d, pgood falls %p, rises %p, expected %0d", r,
             last, pg_falls[r], pg_rises[r], expected);
    if (pg_falls[r].size() != 1 || pg_falls[r][0] != last + window + 2)
      tb_error($sformatf("rail %0d: pgood fell at %p after the lost samples, expected at %0d", r,
                         pg_falls[r], last + window + 2));
    if (pg_rises[r].size() != 1 || pg_rises[r][0] != expected)
      tb_error($sformatf("rail %0d: pgood rose at %p after the lost samples, expected at %0d", r,
                         pg_rises[r], expected));
    run_us(10.0);

    // over-voltage, with the edge checker, loop timing and pulse lengths of the rail off
    // through the shutdown and the restart, as in the other hiccup tests
    prot_quiet_monitors(r);
    pg_restart_record();
    pg_watch = 1'b1;
    pg_excursion(r, -400.0, 1, last);
    cycles(4);
    pg_watch = 1'b0;
    $display("rail %0d over-voltage: sample at %0d, pgood falls %p", r, last, pg_falls[r]);
    if (pg_falls[r].size() != 1 || pg_falls[r][0] != last + 3)
      tb_error($sformatf("rail %0d: pgood fell at %p after the over-voltage sample, expected at %0d",
                         r, pg_falls[r], last + 3));
    wait_regulate(r, 200.0);
    wait_pgood_high(r, 20.0, "after the hiccup");
    run_us(10.0);
    rail_timed[r] = 1'b1;
    for (int p = 0; p < NUM_PHASES; p++) if (setup[r].phases[p]) exempt[p] = 1'b0;
    run_us(10.0);
  end
endtask

`VGV_TEST(pgood_delay)
`VGV_TEST(pgood_step)
`VGV_TEST(pgood_filter)
`VGV_TEST(pgood_fault)
