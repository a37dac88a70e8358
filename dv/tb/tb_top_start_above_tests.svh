// SOFT START ABOVE THE BOOT TARGET
// Rail 0 starts on an output charged to 0.95 V, with the boot target at 0.8 V
// and OVP_LEVEL at its reset value of 1.0 V. Diode emulation cannot sink
// current, so the reference ramps down under an output that stays where it
// is until a falling update is paused, and that update must end soft start.
localparam real ABOVE_VOLTS = 0.95;
localparam real ABOVE_LOAD_AMPS = 2.0;  // small enough that soft start still ends on a pause
localparam int ABOVE_TRACK_CYCLES = 15000;  // reset to the enable
localparam real ABOVE_TRACK_MV = 4.0;  // DAC code against the output before the enable
localparam int ABOVE_SEQ_DELAY = 1;  // rail 1 after power good of rail 0, 256 cycles
localparam int ABOVE_REPORTS = 10;  // model mismatches printed
localparam real ABOVE_SINK_AMPS = -1.0;

// Sag and band of a restart (Sense, reference and phase table, Restart under
// load), with V0 the lower of the boot target and the output at the entry
localparam real ABOVE_SAG_US = 40.0;
localparam real ABOVE_BAND_FROM_US = 20.0;
localparam real ABOVE_BAND_TO_US = 30.0;
localparam real ABOVE_BAND_MV = 6.0;

// End of soft start. An update moves the reference at cycle u and the DAC
// code follows at u+2. The converter takes a sample every 8 cycles and the
// sample register shows it a cycle after the port, so the first sample of the
// new code is in the register by u+11, which is at the latest the second
// update after u. The rule ends soft start at the first update whose sample
// register holds err <= -129, which the rounding converter gives for certain
// once the DAC code is at or below 2 Vout - 258 (Vout in mV). One code higher
// the error is -128.5 mV, a tie that the converter can round either way. A
// load only lowers the output, at I / C with no pulse in soft start, so the
// output of the bound falls at that rate from the value at the entry.
localparam int ABOVE_SAMPLE_UPDATES = 2;

// Power good after the regulate entry, at most the sum of
// - the pause: the regulate entry meets -129 mV. Its PD answer starts at b0 e,
//   -0.246 of the period at b0 = 32000 (2^-24 per mV), and decays with the
//   pole a1 (0.976 per sample) toward its DC value of -0.033, so against the
//   held preload of 0.067 the on-time stays below min on and dead time
//   (0.008) for ln(0.121) / ln(0.976) = 89 samples, 2.2 us. No phase fires in
//   soft start, so each rests TRI through its skips until its first pulse
//   (Modulator and output stage, Off states), and then sinks at about Vout / L. Eight phases of at most
//   105 nH at 0.85 V or more take 1.5 mV off 5 mF, enough for the samples to
//   read above -129 again, in 0.5 us, and the output falls faster than
//   10 mV/us 0.8 us after the first pulses, so no update is paused after
//   3 us;
// - the regulate ramp from the reference at the entry to the target at the
//   slew code, one step per update of 8 cycles;
// - the settle time that the test plan takes for a slew-limited move into
//   6 mV, 10 us (Test plan, Tests, top_move_settle), for the wider band of
//   power good;
// - the assertion delay, DELAY x 256 cycles at its reset value of 4, and the
//   sample that qualifies (8 cycles) and its n+2.
localparam real ABOVE_PAUSE_US = 3.0;
localparam real ABOVE_SETTLE_US = 10.0;
localparam int ABOVE_PGOOD_DELAY = 4;

// REFERENCE MODEL OF RAIL 0
// From reset on, the reference, the DAC code, ss_done, ramp_busy, settled and
// every state change that soft start makes are compared in every cycle with
// the reference model. The state of each cycle is taken from the rail port,
// as in the reference unit bench, and the sample register and the measured
// output are formed from the error port.
bit above_watch = 1'b0;
ref_t above_vref;  // model values of this cycle
dac_t above_dac;
dac_t above_measured;
err_t above_sample;
dac_t above_target;
ref_cfg_t above_cfg;  // configuration of the previous cycle
longint above_accepted;  // port cycle of the last sample taken by the front end
rail_state_e above_state_before;
rail_state_e above_state_due;
bit above_state_known;
bit above_busy;
bit above_busy_known;
bit above_settled_due;
ref_t above_probe_before;
longint above_mismatches = 0;
longint above_updates = 0;
longint above_pauses = 0;  // paused falling updates in regulate
longint above_first_pause = -1;  // cycle of the first of them
longint above_samples = 0;  // samples checked against the over-voltage rule while running

// What the run showed
longint above_entry = -1;  // first cycle of soft start
longint above_regulate = -1;  // first cycle of regulate
ref_t above_entry_vref;
ref_t above_regulate_vref;
bit above_end_paused;  // soft start ended on a paused update
longint above_shutdowns = 0;
real above_lowest_soft = 0.0;  // lowest phase current in soft start
real above_lowest_regulate = 0.0;  // the same from regulate to power good
longint above_sink_cycle = -1;
real above_lowest_vout = 1.0e9;  // from the entry until the end of the sag window

// Rail 1 ordering
longint above_pgood_first = -1;
longint above_rail1_start = -1;
bit above_pgood_before = 1'b0;
rail_state_e above_rail1_before = RAIL_OFF;
bit above_rail1_watch = 1'b0;

function automatic void above_report(string message);
  if (above_mismatches < ABOVE_REPORTS) tb_error(message);
  above_mismatches++;
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    above_vref = '0;
    above_dac = '0;
    above_measured = '0;
    above_sample = '0;
    above_target = '0;
    above_cfg = dut.cfg_if.refc[0];
    above_accepted = -100;
    above_state_before = RAIL_OFF;
    above_state_known = 1'b0;
    above_busy = 1'b0;
    above_busy_known = 1'b0;
    above_settled_due = 1'b0;
    above_probe_before = '0;
    above_pgood_before = 1'b0;
    above_rail1_before = RAIL_OFF;
  end else if (above_watch) begin
    automatic longint now = ended_cycle();
    automatic longint since = now - reset_end_cycle;
    automatic rail_state_e state = dut.rail_if.state[0];
    automatic ref_t next = above_vref;
    automatic bit update = since % SAMPLE_DIV == SAMPLE_DIV - 1;
    automatic bit lands = 1'b0;
    automatic bit busy_now = (state == RAIL_SOFTSTART) || above_busy;
    automatic rail_state_e state_next = state;
    vgv_model_pkg::ramp_in_t in;

    // COMPARE THIS CYCLE
    if (vref_probe[0] != above_vref)
      above_report($sformatf("rail 0 reference %0d + %0d/65536 in cycle %0d, model %0d + %0d/65536",
                             vref_probe[0] >> REF_FRAC_W, vref_probe[0][REF_FRAC_W-1:0], since,
                             above_vref >> REF_FRAC_W, above_vref[REF_FRAC_W-1:0]));
    if (dac_code[0] != above_dac)
      above_report($sformatf("rail 0 DAC code %0d in cycle %0d, model %0d", dac_code[0], since,
                             above_dac));
    if (above_state_known && state != above_state_due)
      above_report($sformatf("rail 0 in %s in cycle %0d, the model gives %s (reference %0d, sample %0d mV)",
                             state.name(), since, above_state_due.name(),
                             above_vref >> REF_FRAC_W, int'(above_sample)));
    if (above_busy_known && dut.rail_if.ramp_busy[0] != above_busy)
      above_report($sformatf("rail 0 ramp_busy %0b in cycle %0d, model %0b", dut.rail_if.ramp_busy[0],
                             since, above_busy));
    if (dut.rail_if.settled[0] != above_settled_due)
      above_report($sformatf("rail 0 settled %0b in cycle %0d, model %0b", dut.rail_if.settled[0],
                             since, above_settled_due));
    if (dut.rail_if.ss_done[0] != (state == RAIL_REGULATE))
      above_report($sformatf("rail 0 ss_done %0b in %s", dut.rail_if.ss_done[0], state.name()));

    // One step per update, whatever the model says
    if (vref_probe[0] != above_probe_before) begin
      automatic longint move = longint'(vref_probe[0]) - longint'(above_probe_before);
      automatic int slew = (above_state_before == RAIL_REGULATE) ? int'(above_cfg.slew) :
          (above_state_before inside {RAIL_SOFTSTART, RAIL_STOP}) ? int'(above_cfg.ss_slew) :
          int'(SLEW_MAX);
      if (move < 0) move = -move;
      if (since % SAMPLE_DIV != 0 || move > longint'(vgv_model_pkg::ramp_step_size(slew)))
        above_report($sformatf("rail 0 reference moved %0d in cycle %0d, one step of %0d mV/us is %0d",
                               move, since, slew, vgv_model_pkg::ramp_step_size(slew)));
    end

    // EVENTS OF THE RUN
    if (state == RAIL_SOFTSTART && above_state_before != RAIL_SOFTSTART) begin
      above_target = above_cfg.boot_target;
      if (above_entry < 0) begin
        above_entry = now;
        above_entry_vref = above_vref;
      end
    end
    if (state == RAIL_REGULATE && above_state_before == RAIL_SOFTSTART && above_regulate < 0) begin
      above_regulate = now;
      above_regulate_vref = above_vref;
    end
    if (dut.safe_if.shutdown[0]) above_shutdowns++;
    if (above_entry >= 0 && vout[0] < above_lowest_vout &&
        (above_regulate < 0 || now - above_regulate <= longint'(ABOVE_SAG_US * CYCLES_PER_US)))
      above_lowest_vout = vout[0];
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (!setup[0].phases[p]) continue;
      if (state == RAIL_SOFTSTART && phase_current[p] < above_lowest_soft)
        above_lowest_soft = phase_current[p];
      if (above_regulate >= 0 && !pgood[0] && phase_current[p] < above_lowest_regulate) begin
        above_lowest_regulate = phase_current[p];
        if (above_sink_cycle < 0 && phase_current[p] < ABOVE_SINK_AMPS) above_sink_cycle = now;
      end
    end

    // Over-voltage range: the error never reaches full scale and Vout stays
    // below OVP_LEVEL while the rail runs
    if (dut.rail_if.run[0] && err_valid[0] && now - above_accepted >= SAMPLE_DIV) begin
      above_samples++;
      if (vgv_model_pkg::ov_sample(dac_code[0], err_data[0], dac_t'(ovp_level[0])))
        above_report($sformatf("rail 0 sample %0d mV at DAC code %0d in cycle %0d is an over-voltage",
                               int'(err_data[0]), dac_code[0], since));
    end

    // UPDATE
    in.state = state;
    in.target = above_target;
    in.fast = 1'b0;
    in.measured = above_measured;
    in.err = above_sample;
    in.stale = 1'b0;
    if (update) begin
      next = vgv_model_pkg::ramp_update(above_vref, in, above_cfg);
      lands = vgv_model_pkg::ramp_lands(above_vref, in, above_cfg);
      state_next = vgv_model_pkg::update_state(above_vref, in, above_cfg);
      if (state inside {RAIL_SOFTSTART, RAIL_REGULATE}) above_updates++;
      if (state == RAIL_REGULATE &&
          vgv_model_pkg::ramp_paused(above_vref, vgv_model_pkg::ramp_move(above_vref, in, above_cfg),
                                     in)) begin
        above_pauses++;
        if (above_first_pause < 0) above_first_pause = now;
      end
      if (state == RAIL_SOFTSTART && state_next == RAIL_REGULATE)
        above_end_paused = next != {above_target, REF_FRAC_W'(0)};
    end

    // Soft start changes state only at an update, and regulate keeps its state
    // in this test.
    above_state_known = state inside {RAIL_SOFTSTART, RAIL_REGULATE};
    above_state_due = (state == RAIL_SOFTSTART) ? state_next : RAIL_REGULATE;
    above_busy_known = above_state_known;
    above_busy = above_state_known && busy_now && !lands;
    above_settled_due = above_state_known && busy_now && lands;

    // NEXT CYCLE
    above_measured = vgv_model_pkg::vout_code(above_dac, above_sample);
    above_dac = vgv_model_pkg::dac_from_ref(above_vref, 0, state);
    if (err_valid[0] && now - above_accepted >= SAMPLE_DIV) begin
      above_accepted = now;
      above_sample = err_data[0];
    end
    above_vref = next;
    above_cfg = dut.cfg_if.refc[0];
    above_state_before = state;
    above_probe_before = vref_probe[0];

    // Rail 1 waits for the first cycle of pgood[0] and the delay
    if (above_rail1_watch) begin
      if (pgood[0] && !above_pgood_before && above_pgood_first < 0) above_pgood_first = now;
      if (dut.rail_if.state[1] == RAIL_SOFTSTART && above_rail1_before != RAIL_SOFTSTART &&
          above_rail1_start < 0) begin
        above_rail1_start = now;
        edges.phases[1] = setup[1].phases;
        edges.start(1, edge_config(1));
      end
      if (above_rail1_start < 0 && dut.rail_if.state[1] != RAIL_WAIT)
        above_report($sformatf("rail 1 in %s in cycle %0d before its soft start",
                               dut.rail_if.state[1].name(), since));
    end
    above_pgood_before = pgood[0];
    above_rail1_before = dut.rail_if.state[1];
  end
end

// BOUNDS
// Updates of soft start from the entry to its end at the latest, from the
// ramp of the reference model at ss_slew and the output of the entry less
// the discharge by the load.
function automatic int above_end_updates(ref_t start, dac_t target, real volts, real amps,
                                         ref_cfg_t cfg);
  vgv_model_pkg::ramp_in_t in;
  ref_t vref = start;
  ref_t goal = {target, REF_FRAC_W'(0)};
  in.state = RAIL_SOFTSTART;
  in.target = target;
  in.fast = 1'b0;
  in.measured = '0;
  in.err = '0;
  in.stale = 1'b0;
  for (int updates = 1; updates < 1_000_000; updates++) begin
    automatic real seconds = real'(SAMPLE_DIV * (updates + ABOVE_SAMPLE_UPDATES)) * CLK_PERIOD_S;
    automatic real output_mv = (volts - amps * seconds / plant.capacitance[0]) * 1000.0;
    vref = vgv_model_pkg::ramp_update(vref, in, cfg);
    if (vref == goal) return updates;
    if (real'(vref >> REF_FRAC_W) <= 2.0 * output_mv - 258.0) return updates + ABOVE_SAMPLE_UPDATES;
  end
  return 1_000_000;
endfunction

// Cycles from the first cycle of regulate to the rise of pgood at the latest
function automatic longint above_pgood_bound(ref_t start, dac_t target, ref_cfg_t cfg);
  longint step = longint'(vgv_model_pkg::ramp_step_size(int'(cfg.slew)));
  longint distance = longint'(start) - (longint'(target) << REF_FRAC_W);
  longint ramp_updates = (distance > 0) ? (distance + step - 1) / step : 0;
  return longint'((ABOVE_PAUSE_US + ABOVE_SETTLE_US) * CYCLES_PER_US) +
      SAMPLE_DIV * ramp_updates + 256 * ABOVE_PGOOD_DELAY + SAMPLE_DIV + 2;
endfunction

// COMMON START
// Reset with the output of rail 0 charged, the rails programmed with the
// protection registers at their reset values, and the enable of rail 0 once
// Vin is known and tracking has settled.
task automatic above_start(bit loaded, string what, bit light = 1'b0);
  bit ordered = loaded && RAIL1_EN;
  rail_used = {ordered, 1'b1};
  configure_plant();
  update_checker_settings();
  for (int r = 0; r < NUM_RAILS; r++) slew_code[r] = SLEW_MAX;
  above_watch = 1'b1;
  plant.preset(0, ABOVE_VOLTS, 0.0);
  apply_reset(20);
  assign_phases();
  for (int r = 0; r < NUM_RAILS; r++) begin
    if (!rail_used[r]) continue;
    program_rail(r);
    if (r == 1) wr(rail_reg(1, R_REF_SEQ), 32'(ABOVE_SEQ_DELAY) | (32'b1 << 16) | (32'd8 << 20));
    load_bank(r, 1, coefficients);
    wr(rail_reg(r, R_CMD), (32'b1 << CMD_COMMIT) | (32'b1 << CMD_SWAP));
    bank_active[r] = 1'b1;
  end
  for (int r = 0; r < NUM_RAILS; r++) begin
    if (!rail_used[r]) continue;
    wait_not_pending(r);
    load_bank(r, 0, coefficients);
  end
  if (light) begin
    write_phm(0);
    commit(0);
  end

  // tracking of the charged output
  while (ended_cycle() < reset_end_cycle + ABOVE_TRACK_CYCLES) @(posedge clk);
  if (!vin_known) tb_error({what, ": Vin not known at the enable"});
  $display("%s: vout %.4f V, DAC %0d before the enable", what, vout[0], dac_code[0]);
  if (real'(dac_code[0]) * 0.5 < vout[0] * 1000.0 - ABOVE_TRACK_MV ||
      real'(dac_code[0]) * 0.5 > vout[0] * 1000.0 + ABOVE_TRACK_MV)
    tb_error($sformatf("%s: DAC code %0d does not track the output %.4f V", what, dac_code[0],
                       vout[0]));

  // rail 1 enabled first waits in wait
  if (ordered) begin
    int state;
    logic [31:0] status;
    protection.stopping[1] = 1'b0;
    slew_code[1]  = (setup[1].ss_slew > setup[1].slew) ? setup[1].ss_slew : setup[1].slew;
    rail_timed[1] = 1'b1;
    wr(rail_reg(1, R_CTRL), 32'b1);
    cycles(16);
    read_state(1, state, status);
    if (state != int'(RAIL_WAIT))
      tb_error($sformatf("%s: rail 1 in state %0d after its enable, expected wait", what, state));
    above_rail1_watch = 1'b1;
  end

  if (loaded) plant.set_load(0, ABOVE_LOAD_AMPS);
  slew_code[0]  = (setup[0].ss_slew > setup[0].slew) ? setup[0].ss_slew : setup[0].slew;
  rail_timed[0] = 1'b1;
  enable_rail(0);
endtask

// THE CASE
task automatic above_case(bit loaded);
  string what = loaded ? $sformatf("start above boot at %.0f A", ABOVE_LOAD_AMPS) :
      "start above boot";
  real amps = loaded ? ABOVE_LOAD_AMPS : 0.0;
  real entry_volts;
  int end_updates;
  longint end_bound;
  longint pgood_bound;
  longint limit;
  longint pgood_rise = -1;
  real pgood_volts;
  real band_worst = 0.0;
  longint target_missed = 0;
  logic [31:0] stat;
  bit seen;

  above_start(loaded, what);

  // entry, and the bound of its end from the reference of the model
  limit = ended_cycle() + 64;
  while (above_entry < 0 && ended_cycle() < limit) @(posedge clk);
  if (above_entry < 0) begin
    tb_error({what, ": rail 0 did not enter soft start"});
    return;
  end
  entry_volts = vout[0];
  end_updates = above_end_updates(above_entry_vref, dac_t'(setup[0].boot_target), entry_volts, amps,
                                  above_cfg);
  end_bound = longint'(SAMPLE_DIV) * longint'(end_updates);
  $display("%s: soft start from reference %0d at %.4f V, end due within %0d updates (%0d cycles)",
           what, above_entry_vref >> REF_FRAC_W, entry_volts, end_updates, end_bound);

  // end of soft start
  limit = above_entry + 2 * end_bound + 64;
  while (above_regulate < 0 && ended_cycle() < limit) @(posedge clk);
  if (above_regulate < 0 || above_regulate - above_entry > end_bound) begin
    logic [31:0] status;
    int state;
    read_state(0, state, status);
    read_prot_stat(0, stat);
    tb_error($sformatf("%s: soft start did not end within %0d cycles of its entry (state %0d, reference %0d, DAC %0d, vout %.4f V, PROT_STAT 0x%08x, pgood %0b)",
                       what, end_bound, state, vref_probe[0] >> REF_FRAC_W, dac_code[0], vout[0],
                       stat, pgood[0]));
    if (above_regulate < 0) return;
  end
  edges.started(0);
  pgood_bound = above_pgood_bound(above_regulate_vref, dac_t'(setup[0].boot_target), above_cfg);
  $display("%s: regulate %0d cycles after the entry (bound %0d), reference %0d, %s, vout %.4f V",
           what, above_regulate - above_entry, end_bound, above_regulate_vref >> REF_FRAC_W,
           above_end_paused ? "on a paused update" : "at the target", vout[0]);
  if (!above_end_paused)
    tb_error({what, ": soft start ended at the target, so the paused end was not exercised"});

  // power good
  limit = above_regulate + 2 * pgood_bound;
  while (!pgood[0] && ended_cycle() < limit) @(posedge clk);
  if (!pgood[0]) begin
    tb_error($sformatf("%s: no power good within %0d cycles of regulate (bound %0d), vout %.4f V",
                       what, limit - above_regulate, pgood_bound, vout[0]));
    return;
  end
  pgood_rise = ended_cycle();
  pgood_volts = vout[0];
  $display("%s: power good %0d cycles after regulate (bound %0d), vout %.4f V, DAC %0d",
           what, pgood_rise - above_regulate, pgood_bound, pgood_volts, dac_code[0]);
  if (pgood_rise - above_regulate > pgood_bound)
    tb_error($sformatf("%s: power good %0d cycles after regulate, bound %0d", what,
                       pgood_rise - above_regulate, pgood_bound));
  if (pgood_volts * 1000.0 > real'(dac_code[0]) * 0.5 + real'(pgood_band[0]) ||
      pgood_volts * 1000.0 < real'(dac_code[0]) * 0.5 - real'(pgood_band[0]))
    tb_error($sformatf("%s: output %.4f V at power good, outside %0d mV of DAC code %0d", what,
                       pgood_volts, pgood_band[0], dac_code[0]));
  slew_code[0] = setup[0].slew;
  order_enable[0] = 1'b1;
  strict_changes = 1'b1;

  // phases in and out of diode emulation
  $display("%s: lowest phase current %.2f A in soft start, %.2f A from regulate to power good, first sink %0d cycles after regulate",
           what, above_lowest_soft, above_lowest_regulate,
           (above_sink_cycle < 0) ? -1 : above_sink_cycle - above_regulate);
  if (above_lowest_soft < ABOVE_SINK_AMPS)
    tb_error($sformatf("%s: a phase sank %.2f A in soft start", what, -above_lowest_soft));
  if (above_sink_cycle < 0)
    tb_error($sformatf("%s: no phase sank %.0f A between regulate and power good", what,
                       -ABOVE_SINK_AMPS));

  // band of a restart, from 20 to 30 us after regulate
  while (ended_cycle() < above_regulate + longint'(ABOVE_BAND_FROM_US * CYCLES_PER_US))
    @(posedge clk);
  while (ended_cycle() < above_regulate + longint'(ABOVE_BAND_TO_US * CYCLES_PER_US)) begin
    automatic real off_mv;
    @(posedge clk);
    off_mv = (vout[0] - real'(dac_code[0]) * 0.5e-3) * 1000.0;
    if (off_mv < 0.0) off_mv = -off_mv;
    if (off_mv > band_worst) band_worst = off_mv;
    if (int'(dac_code[0]) != setup[0].boot_target) target_missed++;
  end
  if (target_missed != 0)
    tb_error($sformatf("%s: DAC code off the target in %0d cycles from %.0f to %.0f us after regulate",
                       what, target_missed, ABOVE_BAND_FROM_US, ABOVE_BAND_TO_US));
  $display("%s: output within %.2f mV of the DAC code from %.0f to %.0f us after regulate", what,
           band_worst, ABOVE_BAND_FROM_US, ABOVE_BAND_TO_US);
  if (band_worst > ABOVE_BAND_MV)
    tb_error($sformatf("%s: output %.2f mV from the DAC code, band %.0f mV", what, band_worst,
                       ABOVE_BAND_MV));

  // sag below V0 until 40 us after regulate
  while (ended_cycle() <= above_regulate + longint'(ABOVE_SAG_US * CYCLES_PER_US)) @(posedge clk);
  begin
    automatic real v0 = real'(setup[0].boot_target) * 0.5e-3;
    automatic real sag_mv = near_target_bound(amps);
    if (entry_volts < v0) v0 = entry_volts;
    $display("%s: lowest output %.4f V until %.0f us after regulate, V0 %.4f V, bound %.0f mV below",
             what, above_lowest_vout, ABOVE_SAG_US, v0, sag_mv);
    if (above_lowest_vout < v0 - sag_mv * 1.0e-3)
      tb_error($sformatf("%s: output fell to %.4f V, more than %.0f mV below V0 %.4f V", what,
                         above_lowest_vout, sag_mv, v0));
  end

  // rail 1 leaves wait the delay after power good of rail 0
  if (rail_used[1]) begin
    automatic longint due = above_pgood_first + 256 * ABOVE_SEQ_DELAY + 1;
    limit = due + 64;
    while (above_rail1_start < 0 && ended_cycle() < limit) @(posedge clk);
    $display("%s: rail 1 soft start in cycle %0d, due %0d (pgood[0] at %0d)", what,
             above_rail1_start, due, above_pgood_first);
    if (above_pgood_first != pgood_rise || above_rail1_start != due)
      tb_error($sformatf("%s: rail 1 soft start in cycle %0d, expected %0d", what,
                         above_rail1_start, due));
    if (above_rail1_start >= 0) begin
      wait_regulate(1, 300.0);
      wait_pgood(1, 20.0, seen);
      if (!seen) tb_error({what, ": pgood[1] did not rise"});
      slew_code[1] = setup[1].slew;
      edges.started(1);
      order_enable[1] = 1'b1;
    end
  end

  // no fault at any point
  run_us(10.0);
  for (int r = 0; r < NUM_RAILS; r++) begin
    if (!rail_used[r]) continue;
    read_prot_stat(r, stat);
    if (stat != '0) tb_error($sformatf("%s: rail %0d PROT_STAT 0x%08x", what, r, stat));
    if (!pgood[r]) tb_error($sformatf("%s: pgood[%0d] low at the end", what, r));
  end
  if (above_shutdowns != 0)
    tb_error($sformatf("%s: rail 0 shut down in %0d cycles", what, above_shutdowns));
  if (above_mismatches > ABOVE_REPORTS)
    tb_error($sformatf("%s: %0d model mismatches in all", what, above_mismatches));
  $display("%s: %0d updates in soft start and regulate compared, %0d paused in regulate, %0d samples in the over-voltage range",
           what, above_updates, above_pauses, above_samples);
  $display("MEASURE %s: soft start %0d cycles (bound %0d), power good %.2f us after regulate (bound %.2f), output %.4f V at power good",
           what, above_regulate - above_entry, end_bound,
           real'(pgood_rise - above_regulate) / CYCLES_PER_US,
           real'(pgood_bound) / CYCLES_PER_US, pgood_volts);
endtask

task automatic test_start_above_boot();
  above_case(1'b0);
endtask

task automatic test_start_above_loaded();
  above_case(1'b1);
endtask

`VGV_TEST(start_above_boot)
`VGV_TEST(start_above_loaded)
