// START ABOVE THE BOOT TARGET ON THE RANGE SET
// The start of top_start_above_boot on one, two or eight phases with the range
// set of the compensator note, SLEW 20 and the reset SS_SLEW. Its PD term keeps
// every on-time below the minimum pulse while the output is 129 mV above the
// reference, so the output comes down only through the LOW rests of phases
// that have not fired yet. Bounds that the notes do not give are derived in
// the test plan (Tests).
localparam int RANGE_SLEW = 20;  // mV/us
localparam int RANGE_SS_SLEW = 5;  // reset SS_SLEW
localparam int RANGE_LIGHT_COUNT = 2;
localparam real RANGE_RAMP_MARGIN_US = 20.0;  // the margin of a paused falling ramp
localparam real RANGE_SETTLE_US = 10.0;  // from the ramp end into the power-good band
localparam real RANGE_BAND_AFTER_US = 19.0;  // from power good, 1.5 integral time constants
localparam real RANGE_BAND_US = 10.0;
localparam real RANGE_BAND_MV = 6.0;
localparam real RANGE_LIGHT_US = 150.0;  // from the ramp end to the light table
localparam int RANGE_LOW_SLACK = 4;  // cycles from a skip to the LOW at the pins
localparam int RANGE_READ_MARGIN = 4;  // cycles between an APB read's start and its data

// The range set as the compensator note gives it for Vin = 12 V
function automatic coefficients_t range_set();
  coefficients_t c;
  c.ki = 40;
  c.b0 = 100663;
  c.b1 = -100409;
  c.a1 = 64712;
  c.a2 = 0;
  return c;
endfunction

// RECORD OF THE RUN
bit range_watch = 1'b0;
longint range_run_rise;
longint range_hold_rise;
longint range_hold_fall;
longint range_settled;
longint range_pgood_rise;
longint range_pgood_fall;  // after the rise
longint range_light_apply;
bit range_light_applied;  // light flag of the applied table
longint range_first_change[NUM_PHASES];  // first command other than TRI since run rose
pwm_cmd_e range_first_command[NUM_PHASES];

always @(posedge clk) begin
  if (!rst_n || !range_watch) begin
    range_run_rise = -1;
    range_hold_rise = -1;
    range_hold_fall = -1;
    range_settled = -1;
    range_pgood_rise = -1;
    range_pgood_fall = -1;
    range_light_apply = -1;
    range_light_applied = 1'b0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      range_first_change[p]  = -1;
      range_first_command[p] = PWM_TRI;
    end
  end else begin
    automatic longint now = ended_cycle();
    if (dut.rail_if.run[0] && range_run_rise < 0) range_run_rise = now;

    // pins of the rail from run on
    if (range_run_rise >= 0)
      for (int p = 0; p < NUM_PHASES; p++)
      if (setup[0].phases[p] && range_first_change[p] < 0 && pwm_cmd[p] != PWM_TRI) begin
        range_first_change[p]  = now;
        range_first_command[p] = pwm_cmd[p];
      end

    // paused-fall flag, ramp end and power good
    if (dut.rail_if.fall_hold[0] && range_hold_rise < 0) range_hold_rise = now;
    if (!dut.rail_if.fall_hold[0] && range_hold_rise >= 0 && range_hold_fall < 0)
      range_hold_fall = now;
    if (dut.rail_if.settled[0] && range_settled < 0) range_settled = now;
    if (pgood[0] && range_pgood_rise < 0) range_pgood_rise = now;
    if (!pgood[0] && range_pgood_rise >= 0 && range_pgood_fall < 0) range_pgood_fall = now;

    // applied tables
    if (dut.table_if.ack[0] && dut.table_if.req[0]) begin
      range_light_applied = dut.table_if.light[0];
      if (range_light_applied && range_light_apply < 0) range_light_apply = now;
    end
  end
end

function automatic string range_time(longint cycle);
  if (cycle < 0 || above_regulate < 0) return "never";
  return $sformatf("%.2f us", real'(cycle - above_regulate) / CYCLES_PER_US);
endfunction

// BOUNDS
// Cycles from the first cycle of regulate to the settled pulse at the latest:
// the plain regulate ramp from the reference at the entry to the target, one
// step per update, and the margin of a paused falling ramp.
function automatic longint range_ramp_bound(ref_t start, dac_t target, ref_cfg_t cfg);
  longint step = longint'(vgv_model_pkg::ramp_step_size(int'(cfg.slew)));
  longint distance = longint'(start) - (longint'(target) << REF_FRAC_W);
  longint ramp_updates = (distance > 0) ? (distance + step - 1) / step : 0;
  return SAMPLE_DIV * ramp_updates + longint'(RANGE_RAMP_MARGIN_US * CYCLES_PER_US);
endfunction

// Cycles from the first cycle of regulate to the rise of pgood at the latest
function automatic longint range_pgood_bound(longint ramp_bound);
  return ramp_bound + longint'(RANGE_SETTLE_US * CYCLES_PER_US) + 256 * ABOVE_PGOOD_DELAY +
      SAMPLE_DIV + 2;
endfunction

// THE CASE
task automatic range_case(string what, phase_mask_t phases, bit light);
  int state;
  int end_updates;
  longint end_bound;
  longint ramp_bound;
  longint pgood_bound;
  longint limit;
  longint busy_one_end = -1;  // end of the last read with RAMP_BUSY 1
  longint busy_zero_start = -1;  // start of the first read with RAMP_BUSY 0
  longint busy_set_seen = 0;
  longint low_due;
  longint band_start;
  longint band_cycles = 0;
  longint light_cycles = 0;
  real entry_volts;
  real pgood_volts = 0.0;
  dac_t pgood_dac = '0;
  real band_low_mv = 1.0e9;
  real band_high_mv = -1.0e9;
  real light_worst_mv = 0.0;
  logic [31:0] status;
  logic [31:0] stat;
  int phase_count = 0;
  int lows = 0;
  bit light_built = light && LIGHT_LOAD_EN;

  // rail 0 alone on the range set
  setup[0].phases = phases;
  setup[0].slew = RANGE_SLEW;
  setup[0].ss_slew = RANGE_SS_SLEW;
  if (light) begin
    setup[0].n_max = RANGE_LIGHT_COUNT;
    phm_settings[0] = default_phm_setup();
    phm_settings[0].auto_en = 1'b0;
    phm_settings[0].n_min = 1;
    phm_settings[0].dwell = 1;
    phm_settings[0].light_en = 1'b1;
    phm_settings[0].de_ratio = FALL_DE_RATIO;
    phm_settings[0].light_entry = FALL_LIGHT_ENTRY;
    phm_settings[0].light_exit = FALL_LIGHT_EXIT;
  end
  for (int p = 0; p < NUM_PHASES; p++) phase_count += int'(phases[p]);
  coefficients = range_set();
  range_watch = 1'b1;
  above_start(1'b0, what, light);

  // entry, and the bound of its end from the reference of the model
  limit = ended_cycle() + 64;
  while (above_entry < 0 && ended_cycle() < limit) @(posedge clk);
  if (above_entry < 0) begin
    tb_error({what, ": rail 0 did not enter soft start"});
    return;
  end
  entry_volts = vout[0];
  end_updates = above_end_updates(above_entry_vref, dac_t'(setup[0].boot_target), entry_volts, 0.0,
                                  above_cfg);
  end_bound = longint'(SAMPLE_DIV) * longint'(end_updates);
  $display("%s: %0d phases, soft start from reference %0d at %.4f V, end due within %0d updates (%0d cycles)",
           what, phase_count, above_entry_vref >> REF_FRAC_W, entry_volts, end_updates, end_bound);

  // end of soft start
  limit = above_entry + 2 * end_bound + 64;
  while (above_regulate < 0 && ended_cycle() < limit) @(posedge clk);
  if (above_regulate < 0 || above_regulate - above_entry > end_bound) begin
    read_state(0, state, status);
    read_prot_stat(0, stat);
    tb_error($sformatf("%s: soft start did not end within %0d cycles of its entry (state %0d, reference %0d, DAC %0d, vout %.4f V, PROT_STAT 0x%08x, pgood %0b)",
                       what, end_bound, state, vref_probe[0] >> REF_FRAC_W, dac_code[0], vout[0],
                       stat, pgood[0]));
    if (above_regulate < 0) return;
  end
  edges.started(0);
  if (light_built) begin
    keep_follow = 1'b1;
    pins.allow_skips[0] = 1'b1;
  end
  ramp_bound = range_ramp_bound(above_regulate_vref, dac_t'(setup[0].boot_target), above_cfg);
  pgood_bound = range_pgood_bound(ramp_bound);
  $display("%s: regulate %0d cycles after the entry (bound %0d), %.2f us after the enable, reference %0d, %s, vout %.4f V",
           what, above_regulate - above_entry, end_bound,
           real'(above_regulate - range_run_rise) / CYCLES_PER_US,
           above_regulate_vref >> REF_FRAC_W,
           above_end_paused ? "on a paused update" : "at the target", vout[0]);
  if (!above_end_paused)
    tb_error({what, ": soft start ended at the target, so the paused end was not exercised"});

  // STATUS until RAMP_BUSY reads 0 with power good up, or twice the bound
  limit = above_regulate + 2 * pgood_bound;
  while (ended_cycle() < limit) begin
    automatic longint start = ended_cycle();
    rd(rail_reg(0, R_STATUS), status);
    if (status[STATUS_RAMP_BUSY]) begin
      busy_one_end = ended_cycle();
      busy_set_seen++;
    end else if (busy_zero_start < 0) busy_zero_start = start;
    if (busy_zero_start >= 0 && range_pgood_rise >= 0) break;
    cycles(32);
  end
  if (range_pgood_rise >= 0) begin
    pgood_volts = vout[0];
    pgood_dac = dac_code[0];
  end
  read_state(0, state, status);
  $display("%s: at %s after regulate: state %0d, RAMP_BUSY %0b, pgood %0b, vout %.4f V, DAC %0d, reference %0d",
           what, range_time(ended_cycle()), state, status[STATUS_RAMP_BUSY], pgood[0], vout[0],
           dac_code[0], vref_probe[0] >> REF_FRAC_W);
  $display("%s: first paused update in regulate %s, fall_hold rose %s, settled %s (bound %s), RAMP_BUSY read 0 from %s, power good %s (bound %s)",
           what, range_time(above_first_pause), range_time(range_hold_rise),
           range_time(range_settled),
           range_time(above_regulate + ramp_bound), range_time(busy_zero_start),
           range_time(range_pgood_rise), range_time(above_regulate + pgood_bound));

  // the first update of regulate pauses and raises fall_hold
  if (above_first_pause != above_regulate + SAMPLE_DIV - 1)
    tb_error($sformatf("%s: first paused update in regulate at %s, the first update is at %s", what,
                       range_time(above_first_pause),
                       range_time(above_regulate + SAMPLE_DIV - 1)));
  if (above_first_pause < 0 || range_hold_rise != above_first_pause + 1)
    tb_error($sformatf("%s: fall_hold rose at %s, the paused update was at %s", what,
                       range_time(range_hold_rise), range_time(above_first_pause)));
  if (range_hold_fall >= 0 && (range_settled < 0 || range_hold_fall <= range_settled))
    tb_error($sformatf("%s: fall_hold fell at %s, before the ramp ended (settled %s)", what,
                       range_time(range_hold_fall), range_time(range_settled)));

  // every phase rests LOW at its first skip under fall_hold, before any pulse
  low_due = range_hold_rise + longint'(setup[0].period) + RANGE_LOW_SLACK;
  for (int p = 0; p < NUM_PHASES; p++) begin
    if (!phases[p]) continue;
    $display("%s: phase %0d first drives %s at %s", what, p, range_first_command[p].name(),
             range_time(range_first_change[p]));
    if (range_first_change[p] >= 0 && range_first_command[p] == PWM_LOW &&
        range_first_change[p] <= low_due)
      lows++;
    else
      tb_error($sformatf("%s: phase %0d first drives %s at %s, expected LOW by %s", what, p,
                         range_first_command[p].name(), range_time(range_first_change[p]),
                         range_time(low_due)));
  end

  // ramp end
  if (range_settled < 0 || range_settled > above_regulate + ramp_bound)
    tb_error($sformatf("%s: no settled within %.2f us of regulate (settled %s, reference %0d, DAC %0d)",
                       what, real'(ramp_bound) / CYCLES_PER_US, range_time(range_settled),
                       vref_probe[0] >> REF_FRAC_W, dac_code[0]));
  if (busy_set_seen == 0) tb_error({what, ": STATUS.RAMP_BUSY never read 1 in regulate"});
  if (busy_zero_start < 0 || busy_zero_start > above_regulate + ramp_bound)
    tb_error($sformatf("%s: STATUS.RAMP_BUSY not read 0 within %.2f us of regulate (first 0 %s)",
                       what, real'(ramp_bound) / CYCLES_PER_US, range_time(busy_zero_start)));
  if (range_settled >= 0 &&
      (busy_one_end > range_settled + RANGE_READ_MARGIN ||
       (busy_zero_start >= 0 && busy_zero_start + RANGE_READ_MARGIN < range_settled)))
    tb_error($sformatf("%s: RAMP_BUSY read 1 until %s and 0 from %s, settled %s", what,
                       range_time(busy_one_end), range_time(busy_zero_start),
                       range_time(range_settled)));

  // power good
  if (range_pgood_rise < 0 || range_pgood_rise - above_regulate > pgood_bound) begin
    read_prot_stat(0, stat);
    tb_error($sformatf("%s: no power good within %.2f us of regulate (rose %s, state %0d, RAMP_BUSY %0b, vout %.4f V, PROT_STAT 0x%08x)",
                       what, real'(pgood_bound) / CYCLES_PER_US, range_time(range_pgood_rise),
                       state, status[STATUS_RAMP_BUSY], vout[0], stat));
    if (range_pgood_rise < 0) return;
  end
  $display("%s: power good %s after regulate, vout %.4f V, DAC %0d", what,
           range_time(range_pgood_rise), pgood_volts, pgood_dac);
  if (int'(pgood_dac) != setup[0].boot_target)
    tb_error($sformatf("%s: DAC code %0d at power good, boot target %0d", what, pgood_dac,
                       setup[0].boot_target));
  if (pgood_volts * 1000.0 > real'(setup[0].boot_target) * 0.5 + real'(pgood_band[0]) ||
      pgood_volts * 1000.0 < real'(setup[0].boot_target) * 0.5 - real'(pgood_band[0]))
    tb_error($sformatf("%s: output %.4f V at power good, outside %0d mV of the boot target", what,
                       pgood_volts, pgood_band[0]));
  slew_code[0] = setup[0].slew;
  order_enable[0] = 1'b1;
  strict_changes = 1'b1;

  // band from 19 us after power good, 50 mV in light load
  band_start = range_pgood_rise + longint'(RANGE_BAND_AFTER_US * CYCLES_PER_US);
  while (ended_cycle() < band_start) @(posedge clk);
  repeat (int'(RANGE_BAND_US * CYCLES_PER_US)) begin
    automatic real off_mv;
    @(posedge clk);
    off_mv = (vout[0] - real'(dac_code[0]) * 0.5e-3) * 1000.0;
    if (range_light_applied) begin
      light_cycles++;
      if (off_mv < 0.0) off_mv = -off_mv;
      if (off_mv > light_worst_mv) light_worst_mv = off_mv;
    end else begin
      band_cycles++;
      if (off_mv < band_low_mv) band_low_mv = off_mv;
      if (off_mv > band_high_mv) band_high_mv = off_mv;
    end
  end
  if (band_cycles > 0)
    $display("%s: from %.0f to %.0f us after power good, %0d cycles in forced CCM within %.2f to %.2f mV of the DAC code",
             what, RANGE_BAND_AFTER_US, RANGE_BAND_AFTER_US + RANGE_BAND_US, band_cycles, band_low_mv,
             band_high_mv);
  if (light_cycles > 0)
    $display("%s: from %.0f to %.0f us after power good, %0d cycles in light load within %.2f mV of the DAC code",
             what, RANGE_BAND_AFTER_US, RANGE_BAND_AFTER_US + RANGE_BAND_US, light_cycles,
             light_worst_mv);
  if (band_cycles > 0 && (band_low_mv < -RANGE_BAND_MV || band_high_mv > RANGE_BAND_MV))
    tb_error($sformatf("%s: output %.2f to %.2f mV from the DAC code in forced CCM, band %.0f mV",
                       what, band_low_mv, band_high_mv, RANGE_BAND_MV));
  if (light_worst_mv > real'(pgood_band[0]))
    tb_error($sformatf("%s: output %.2f mV from the DAC code in light load, band %0d mV", what,
                       light_worst_mv, pgood_band[0]));
  if (!light_built && light_cycles != 0)
    tb_error($sformatf("%s: a light table applied without light load", what));

  // light load comes back once fall_hold has fallen
  if (light_built) begin
    limit = range_settled + longint'(RANGE_LIGHT_US * CYCLES_PER_US);
    while (range_light_apply < 0 && ended_cycle() < limit) @(posedge clk);
    $display("%s: light table applied %s, fall_hold fell %s", what,
             range_time(range_light_apply), range_time(range_hold_fall));
    if (range_light_apply < 0 || range_light_apply > limit)
      tb_error($sformatf("%s: no light table within %.0f us of settled", what, RANGE_LIGHT_US));
    if (range_light_apply >= 0 && (range_hold_fall < 0 || range_light_apply < range_hold_fall))
      tb_error($sformatf("%s: light table applied at %s, fall_hold fell %s", what,
                         range_time(range_light_apply), range_time(range_hold_fall)));
  end

  // no fault, power good held
  read_prot_stat(0, stat);
  if (stat != '0) tb_error($sformatf("%s: PROT_STAT 0x%08x", what, stat));
  if (above_shutdowns != 0)
    tb_error($sformatf("%s: rail 0 shut down in %0d cycles", what, above_shutdowns));
  if (range_pgood_fall >= 0)
    tb_error($sformatf("%s: pgood fell at %s after it rose", what, range_time(range_pgood_fall)));
  if (above_lowest_soft < ABOVE_SINK_AMPS)
    tb_error($sformatf("%s: a phase sank %.2f A in soft start", what, -above_lowest_soft));
  if (above_mismatches > ABOVE_REPORTS)
    tb_error($sformatf("%s: %0d model mismatches in all", what, above_mismatches));
  $display("%s: %0d updates compared with the model, %0d paused in regulate, %0d of %0d phases LOW before their first pulse, lowest phase current %.2f A before power good, fall_hold fell %s",
           what, above_updates, above_pauses, lows, phase_count, above_lowest_regulate,
           range_time(range_hold_fall));
  $display("MEASURE %s: soft start %.2f us (bound %.2f), settled %s (bound %.2f us), power good %s (bound %.2f us) after regulate, output %.4f V at power good",
           what, real'(above_regulate - above_entry) / CYCLES_PER_US,
           real'(end_bound) / CYCLES_PER_US, range_time(range_settled),
           real'(ramp_bound) / CYCLES_PER_US, range_time(range_pgood_rise),
           real'(pgood_bound) / CYCLES_PER_US, pgood_volts);
endtask

task automatic test_start_range_1ph();
  range_case("range start, one phase", 16'h0001, 1'b0);
endtask

task automatic test_start_range_2ph();
  range_case("range start, two phases", 16'h0003, 1'b0);
endtask

task automatic test_start_range_8ph();
  range_case("range start, eight phases", 16'h00ff, 1'b0);
endtask

task automatic test_start_range_light();
  range_case("range start, light load", 16'h0003, 1'b1);
endtask

`VGV_TEST(start_range_1ph)
`VGV_TEST(start_range_2ph)
`VGV_TEST(start_range_8ph)
`VGV_TEST(start_range_light)
