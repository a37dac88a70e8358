// FALLING TARGET FROM LIGHT LOAD
// Bounds that the notes do not give are derived in the test plan (Tests).
localparam phase_mask_t FALL_PHASES[NUM_RAILS] = '{16'h0003, 16'h0300};
localparam int FALL_COUNT = 2;
localparam int FALL_SLEW = 20;  // mV/us
localparam int FALL_SS_SLEW = 5;  // reset SS_SLEW
localparam int FALL_TARGET = 1100;  // 0.55 V
localparam int FALL_SMALL_TARGET = 1560;  // 0.78 V
localparam real FALL_LOAD_AMPS = 2.0;  // below the entry level
localparam int FALL_DE_RATIO = 112;
localparam int FALL_LIGHT_ENTRY = 80;  // 10 A
localparam int FALL_LIGHT_EXIT = 200;  // 25 A
localparam int FALL_UNL_LEVEL = 200;  // mV, armed case
localparam int FALL_UVP_LEVEL = 800;  // 0.4 V, below the new target
localparam int FALL_PAUSE_ERROR = -129;  // mV, a falling update pauses at or below
localparam real FALL_MARGIN_US = 20.0;
localparam real FALL_WATCH_US = 65.0;  // twice the bound
localparam real FALL_OFFSET_AT_US = 20.0;
localparam real FALL_WINDOW_US = 10.0;
localparam int FALL_READ_MARGIN = 4;  // cycles between an APB read's start and its data
localparam int FVID_CLEAR_ALERT = 6;

// One case: the rail that ramps, whether the other rail regulates beside it,
// the new target, the load and whether the ramp must pause
typedef struct {
  string what;
  int rail;
  bit armed;
  bit both_rails;
  int target;
  real amps;
  bit pauses;
} fall_case_t;

// Figures of one case, from the write on
typedef struct {
  longint write;
  longint pause;  // first update that holds the reference above the target
  longint exit_apply;  // table without light load acked
  longint reentry;  // a later table with light load acked before settled
  longint settled;  // cycle before fvid_alert_oe rises
  longint pgood_fall;
  longint pgood_qualify;  // in-band sample that starts a new qualification
  longint pgood_rise;
  longint shutdown;
  longint left_regulate;
  longint other_exit;  // table without light load on the other rail
  longint other_pgood_fall;
  dac_t settled_dac;
  real lowest;
  real highest;
  int lowest_error;
  int paused_updates;
} fall_record_t;

fall_case_t fall_setup = '{what: "idle", rail: 0, armed: 1'b0, both_rails: 1'b0,
                           target: FALL_TARGET, amps: 0.0, pauses: 1'b1};
fall_record_t fall;
bit fall_watch = 1'b0;

// Per-cycle record while fall_watch is set. The sample register that an
// update reads holds the port samples up to two cycles before its new value
// shows, as in the VID step at light load.
initial begin
  err_t held_error = '0;
  err_t port_error = '0;
  bit port_fresh = 1'b0;
  ref_t goal;
  ref_t previous;
  longint accepted = -100;
  int rail;
  int other;
  forever begin
    @(posedge clk);
    rail  = fall_setup.rail;
    other = 1 - rail;
    if (!fall_watch) begin
      port_fresh = 1'b0;
      held_error = '0;
      previous = vref_probe[rail];
      continue;
    end
    goal = ref_t'(fall_setup.target) << REF_FRAC_W;

    // pause of the falling ramp
    if ((ended_cycle() - reset_end_cycle) % SAMPLE_DIV == 0) begin
      if (int'(held_error) <= FALL_PAUSE_ERROR && previous > goal) begin
        fall.paused_updates++;
        if (fall.pause < 0) fall.pause = ended_cycle();
      end
      previous = vref_probe[rail];
    end
    if (port_fresh) held_error = port_error;
    port_fresh = 1'b0;
    if (err_valid[rail] && ended_cycle() - accepted >= SAMPLE_DIV) begin
      accepted = ended_cycle();
      port_error = err_data[rail];
      port_fresh = 1'b1;
      if (int'(err_data[rail]) < fall.lowest_error) fall.lowest_error = int'(err_data[rail]);
    end

    // light flag of the applied tables
    if (dut.table_if.ack[rail] && dut.table_if.req[rail]) begin
      if (!dut.table_if.light[rail] && fall.exit_apply < 0) fall.exit_apply = ended_cycle();
      if (dut.table_if.light[rail] && fall.exit_apply >= 0 && fall.settled < 0 && fall.reentry < 0)
        fall.reentry = ended_cycle();
    end

    // settled, seen at the fast-VID alert
    if (fvid_alert_oe && fall.settled < 0) begin
      fall.settled = ended_cycle() - 1;
      fall.settled_dac = dac_code[rail];
    end

    // power good after a fall: a new qualification needs an in-band sample
    // and every sample after it in the band
    if (!pgood[rail] && fall.pgood_fall < 0) fall.pgood_fall = ended_cycle();
    if (fall.pgood_fall >= 0 && fall.pgood_rise < 0) begin
      if (pgood[rail]) fall.pgood_rise = ended_cycle();
      else if (accepted == ended_cycle()) begin
        if (!pgood_in_band(rail, err_data[rail])) fall.pgood_qualify = -1;
        else if (fall.pgood_qualify < 0) fall.pgood_qualify = ended_cycle();
      end
    end

    // output, shutdown and state
    if (vout[rail] < fall.lowest) fall.lowest = vout[rail];
    if (vout[rail] > fall.highest) fall.highest = vout[rail];
    if (dut.safe_if.shutdown[rail] && fall.shutdown < 0) fall.shutdown = ended_cycle();
    if (dut.rail_if.state[rail] != RAIL_REGULATE && fall.left_regulate < 0)
      fall.left_regulate = ended_cycle();

    // the other rail keeps its light table and power good
    if (fall_setup.both_rails) begin
      if (dut.table_if.ack[other] && dut.table_if.req[other] && !dut.table_if.light[other] &&
          fall.other_exit < 0)
        fall.other_exit = ended_cycle();
      if (!pgood[other] && fall.other_pgood_fall < 0) fall.other_pgood_fall = ended_cycle();
    end
  end
end

function automatic string fall_time(longint cycle);
  if (cycle < 0) return "never";
  return $sformatf("%.2f us", real'(cycle - fall.write) / CYCLES_PER_US);
endfunction

// COMMON START
// The rails on two phases each with the range set of the light-load restart
// test, light load and the engine committed before the enable, no load. Soft
// start runs at the reset SS_SLEW, because at the bench's 20 mV/us the two
// phases carry 50 A each into the 5 mF and reach the OCP level. The load of
// the case is placed once the ramping rail regulates with power good.
task automatic light_fall_start(output bit ready);
  int rail = fall_setup.rail;
  string what = fall_setup.what;
  longint entry[NUM_RAILS] = '{default: -1};
  longint limit;
  bit seen;
  ready = 1'b0;
  rail_used = fall_setup.both_rails ? 2'b11 : 2'(1 << rail);
  for (int r = 0; r < NUM_RAILS; r++) begin
    if (!rail_used[r]) continue;
    setup[r].phases = FALL_PHASES[r];
    setup[r].n_max = FALL_COUNT;
    setup[r].slew = FALL_SLEW;
    setup[r].ss_slew = FALL_SS_SLEW;
    prot_setup[r].uvp_level = FALL_UVP_LEVEL;
  end
  coefficients = range_coefficients(rail, 8);

  // reset and programming
  for (int r = 0; r < NUM_RAILS; r++) atr_settings[r] = default_atr_setup();
  for (int r = 0; r < NUM_RAILS; r++) slew_code[r] = SLEW_MAX;
  atr_bring_up();
  for (int r = 0; r < NUM_RAILS; r++)
  if (rail_used[r]) atr_mon.cfg[r] = atr_model_config(r, fall_setup.armed);
  arm_at_boot = fall_setup.armed ? rail_used : 2'b00;
  assign_phases();
  for (int r = 0; r < NUM_RAILS; r++) begin
    if (!rail_used[r]) continue;
    program_rail(r);
    program_prot_shadows(r);
    write_atr(r, fall_setup.armed);
    load_bank(r, 1, coefficients);
    wr(rail_reg(r, R_CMD), (32'b1 << CMD_COMMIT) | (32'b1 << CMD_SWAP));
    bank_active[r] = 1'b1;
  end
  for (int r = 0; r < NUM_RAILS; r++) begin
    if (!rail_used[r]) continue;
    wait_not_pending(r);
    load_bank(r, 0, coefficients);
  end

  // light load and engine
  for (int r = 0; r < NUM_RAILS; r++) begin
    if (!rail_used[r]) continue;
    phm_settings[r] = default_phm_setup();
    phm_settings[r].auto_en = 1'b0;
    phm_settings[r].n_min = 1;
    phm_settings[r].dwell = 1;
    phm_settings[r].light_en = 1'b1;
    phm_settings[r].de_ratio = FALL_DE_RATIO;
    phm_settings[r].light_entry = FALL_LIGHT_ENTRY;
    phm_settings[r].light_exit = FALL_LIGHT_EXIT;
    write_phm(r);
    if (fall_setup.armed) atr_settings[r].unl_level = FALL_UNL_LEVEL;
    write_atr(r, fall_setup.armed);
    atr_mon.cfg[r] = atr_model_config(r, fall_setup.armed);
    commit(r);
  end

  // enable and regulate entry, the update that lands on the boot target
  for (int r = 0; r < NUM_RAILS; r++) begin
    if (!rail_used[r]) continue;
    plant.preset(r, 0.0, 0.0);
  end
  for (int r = 0; r < NUM_RAILS; r++) begin
    if (!rail_used[r]) continue;
    slew_code[r]  = (setup[r].ss_slew > setup[r].slew) ? setup[r].ss_slew : setup[r].slew;
    rail_timed[r] = 1'b1;
    enable_rail(r);
  end
  limit = ended_cycle() + longint'(300.0 * CYCLES_PER_US);
  while (ended_cycle() < limit) begin
    automatic bit waiting = 1'b0;
    @(posedge clk);
    for (int r = 0; r < NUM_RAILS; r++) begin
      if (!rail_used[r] || entry[r] >= 0) continue;
      if (dut.rail_if.run[r] && vref_probe[r] == ref_t'(setup[r].boot_target) << REF_FRAC_W)
        entry[r] = ended_cycle();
      else waiting = 1'b1;
    end
    if (!waiting) break;
  end
  for (int r = 0; r < NUM_RAILS; r++)
  if (rail_used[r] && entry[r] < 0) begin
    tb_error($sformatf("%s: rail %0d not in regulate 300 us after the enable", what, r));
    return;
  end
  for (int r = 0; r < NUM_RAILS; r++) if (rail_used[r]) slew_code[r] = setup[r].slew;

  // The edge checker cannot place the preload of the light table.
  for (int r = 0; r < NUM_RAILS; r++) begin
    if (!rail_used[r]) continue;
    edges.forget(r);
    pins.allow_skips[r] = 1'b1;
  end
  strict_changes = 1'b0;
  for (int r = 0; r < NUM_RAILS; r++) begin
    if (!rail_used[r]) continue;
    wait_pgood(r, 20.0, seen);
    if (!seen) begin
      tb_error($sformatf("%s: pgood[%0d] did not rise after regulate entry", what, r));
      return;
    end
  end
  if (fall_setup.amps != 0.0) plant.set_load(rail, fall_setup.amps);

  // light table of every rail at 0.8 V
  for (int r = 0; r < NUM_RAILS; r++) begin
    automatic phm_status_t status;
    if (!rail_used[r]) continue;
    limit = ended_cycle() + longint'(200.0 * CYCLES_PER_US);
    do begin
      cycles(200);
      read_phm(r, status);
    end while (!status.light && ended_cycle() < limit);
    $display("%s: rail %0d at %.1f A, PHM_STAT light %0d, count %0d", what, r,
             (r == rail) ? fall_setup.amps : 0.0, status.light, status.count);
    if (!status.light) begin
      tb_error($sformatf("%s: rail %0d not in light load 200 us into 0.8 V", what, r));
      return;
    end
  end
  ready = 1'b1;
endtask

task automatic light_fall_case(fall_case_t fall_case);
  string what = fall_case.what;
  int rail = fall_case.rail;
  int other = 1 - rail;
  longint bound;
  longint limit;
  longint busy_one_end = -1;  // end of the last read with RAMP_BUSY 1
  longint busy_zero_start = -1;  // start of the first read with RAMP_BUSY 0
  longint light_one_end = -1;
  longint light_zero_start = -1;
  longint light_zero_early = -1;  // a read ended before the pause shows 0
  longint busy_set_seen = 0;
  longint events_before;
  logic [31:0] word;
  logic [15:0] data;
  bit ready;
  real offset_mv = 0.0;
  real window_low_mv = 1.0e9;
  real window_high_mv = -1.0e9;
  int expected_dac = fall_case.target;  // R_LL is 0, so no droop

  fall_setup = fall_case;
  light_fall_start(ready);
  if (!ready) return;
  bound = longint'((real'(setup[rail].boot_target - fall_case.target) * 0.5 / real'(FALL_SLEW) +
                    FALL_MARGIN_US) * CYCLES_PER_US);
  events_before = atr_events();

  // release the alert of soft start and clear its events
  fvid_frame(rail, FVID_CLEAR_ALERT, 16'h0, FVID_ACK, data);
  wr(REG_EVENT, 32'(rail_used) << 4);
  cycles(4);
  if (fvid_alert_oe) tb_error({what, ": fast-VID alert still pulled after CLEAR_ALERT"});
  rd(REG_EVENT, word);
  if ((word[5:4] & rail_used) != '0)
    tb_error($sformatf("%s: EVENT.SETTLED %b still set after its clear", what, word[5:4]));

  // the write
  fall = '{write: ended_cycle(), pause: -1, exit_apply: -1, reentry: -1, settled: -1,
           pgood_fall: -1, pgood_qualify: -1, pgood_rise: -1, shutdown: -1, left_regulate: -1,
           other_exit: -1, other_pgood_fall: -1, settled_dac: '0, lowest: vout[rail],
           highest: vout[rail], lowest_error: 255, paused_updates: 0};
  slew.largest_step[rail] = 0;
  fall_watch = 1'b1;
  wr(rail_reg(rail, R_TARGET), 32'(fall_case.target));

  // STATUS and PHM_STAT in turn until settled and both flags are down, or
  // without a pause until 20 us after settled
  limit = fall.write + longint'(FALL_WATCH_US * CYCLES_PER_US);
  while (ended_cycle() < limit) begin
    automatic longint start = ended_cycle();
    automatic phm_status_t status;
    rd(rail_reg(rail, R_STATUS), word);
    if (word[STATUS_RAMP_BUSY]) begin
      busy_one_end = ended_cycle();
      busy_set_seen++;
    end else if (busy_zero_start < 0) busy_zero_start = start;
    start = ended_cycle();
    read_phm(rail, status);
    if (status.light) light_one_end = ended_cycle();
    else begin
      if (light_zero_start < 0) light_zero_start = start;
      if (light_zero_early < 0 && (fall.pause < 0 || ended_cycle() < fall.pause))
        light_zero_early = start;
    end
    if (fall.settled >= 0 && busy_zero_start >= 0) begin
      if (fall_case.pauses && light_zero_start >= 0) break;
      if (!fall_case.pauses &&
          ended_cycle() >= fall.settled + longint'(FALL_OFFSET_AT_US * CYCLES_PER_US))
        break;
    end
  end

  // 20 us after settled, then the window of the end
  if (fall.settled >= 0) begin
    while (ended_cycle() < fall.settled + longint'(FALL_OFFSET_AT_US * CYCLES_PER_US))
      @(posedge clk);
    offset_mv = (vout[rail] - real'(dac_code[rail]) * 0.5e-3) * 1000.0;
    repeat (int'(FALL_WINDOW_US * CYCLES_PER_US)) begin
      automatic real off_mv;
      @(posedge clk);
      off_mv = (vout[rail] - real'(dac_code[rail]) * 0.5e-3) * 1000.0;
      if (off_mv < window_low_mv) window_low_mv = off_mv;
      if (off_mv > window_high_mv) window_high_mv = off_mv;
    end
  end
  fall_watch = 1'b0;

  // figures
  $display("%s: rail %0d, %.1f A, 0.8 V to %.3f V, pause %s, light table left %s, PHM_STAT.LIGHT 0 read from %s, settled %s (bound %s), RAMP_BUSY read 0 from %s, DAC %0d at settled",
           what, rail, fall_case.amps, real'(fall_case.target) * 0.5e-3, fall_time(fall.pause),
           fall_time(fall.exit_apply), fall_time(light_zero_start), fall_time(fall.settled),
           fall_time(fall.write + bound), fall_time(busy_zero_start), fall.settled_dac);
  $display("%s: vout %.4f to %.4f V after the write, lowest error %0d mV, %0d paused updates, pgood fell %s, requalified %s, rose %s, %0d engine events",
           what, fall.lowest, fall.highest, fall.lowest_error, fall.paused_updates,
           fall_time(fall.pgood_fall), fall_time(fall.pgood_qualify), fall_time(fall.pgood_rise),
           atr_events() - events_before);
  if (fall.settled >= 0)
    $display("%s: offset %.2f mV at settled + %.0f us, %.2f to %.2f mV over the next %.0f us",
             what, offset_mv, FALL_OFFSET_AT_US, window_low_mv, window_high_mv, FALL_WINDOW_US);
  $display("MEASURE light fall %s: write to settled %s (bound %.1f us), light exit %s, vout %.4f to %.4f V, offset %.2f mV at settled + %.0f us",
           what, fall_time(fall.settled), real'(bound) / CYCLES_PER_US,
           fall_time(fall.exit_apply), fall.lowest, fall.highest, offset_mv, FALL_OFFSET_AT_US);

  // settled, RAMP_BUSY and the DAC code
  if (fall.settled < 0 || fall.settled > fall.write + bound)
    tb_error($sformatf("%s: settled not seen within %.1f us of the TARGET write (watched %.0f us, DAC %0d, reference %0d, %0d paused updates, lowest error %0d mV)",
                       what, real'(bound) / CYCLES_PER_US, FALL_WATCH_US, dac_code[rail],
                       vref_probe[rail] >> REF_FRAC_W, fall.paused_updates, fall.lowest_error));
  if (busy_set_seen == 0) tb_error({what, ": STATUS.RAMP_BUSY never read 1 after the write"});
  if (busy_zero_start < 0 || busy_zero_start > fall.write + bound)
    tb_error($sformatf("%s: STATUS.RAMP_BUSY not read 0 within %.1f us of the write", what,
                       real'(bound) / CYCLES_PER_US));
  if (fall.settled >= 0) begin
    if (busy_one_end > fall.settled + FALL_READ_MARGIN ||
        (busy_zero_start >= 0 && busy_zero_start + FALL_READ_MARGIN < fall.settled))
      tb_error($sformatf("%s: RAMP_BUSY read 1 until %s and 0 from %s, settled %s", what,
                         fall_time(busy_one_end), fall_time(busy_zero_start),
                         fall_time(fall.settled)));
    if (int'(fall.settled_dac) != expected_dac)
      tb_error($sformatf("%s: DAC code %0d at settled, expected %0d", what, fall.settled_dac,
                         expected_dac));
    rd(REG_EVENT, word);
    if (!word[4+rail])
      tb_error($sformatf("%s: EVENT.SETTLED of rail %0d not set after the ramp", what, rail));
    if (fall_case.both_rails && word[4+other])
      tb_error($sformatf("%s: EVENT.SETTLED of rail %0d set, which had no ramp", what, other));
  end
  if (int'(dac_code[rail]) != expected_dac)
    tb_error($sformatf("%s: DAC code %0d at the end, expected %0d", what, dac_code[rail],
                       expected_dac));

  // light exit between the pause and settled, no entry before settled
  if (fall_case.pauses) begin
    if (fall.pause < 0)
      tb_error({what, ": the falling ramp never paused, so the case was not made"});
    if (fall.exit_apply < 0 || (fall.pause >= 0 && fall.exit_apply < fall.pause) ||
        (fall.settled >= 0 && fall.exit_apply > fall.settled))
      tb_error($sformatf("%s: table without light load applied %s, pause %s, settled %s", what,
                         fall_time(fall.exit_apply), fall_time(fall.pause),
                         fall_time(fall.settled)));
    if (light_zero_early >= 0)
      tb_error($sformatf("%s: PHM_STAT.LIGHT read 0 at %s, before the pause at %s", what,
                         fall_time(light_zero_early), fall_time(fall.pause)));
    if (light_zero_start < 0 || (fall.settled >= 0 && light_zero_start > fall.settled))
      tb_error($sformatf("%s: PHM_STAT.LIGHT not read 0 before settled (first 0 %s, settled %s)",
                         what, fall_time(light_zero_start), fall_time(fall.settled)));
    if (fall.reentry >= 0)
      tb_error($sformatf("%s: a light table applied again at %s, before the ramp ended", what,
                         fall_time(fall.reentry)));
  end

  // no pause and light load throughout
  if (!fall_case.pauses) begin
    if (fall.pause >= 0 || fall.paused_updates != 0)
      tb_error($sformatf("%s: %0d paused updates from %s, lowest error %0d mV", what,
                         fall.paused_updates, fall_time(fall.pause), fall.lowest_error));
    if (fall.exit_apply >= 0)
      tb_error($sformatf("%s: table without light load applied at %s", what,
                         fall_time(fall.exit_apply)));
    if (light_zero_start >= 0)
      tb_error($sformatf("%s: PHM_STAT.LIGHT read 0 at %s", what, fall_time(light_zero_start)));
  end

  // the other rail
  if (fall_case.both_rails) begin
    automatic phm_status_t status;
    read_phm(other, status);
    read_prot_stat(other, word);
    $display("%s: rail %0d table without light load %s, pgood fell %s, PHM_STAT.LIGHT %0d, PROT_STAT 0x%08x at the end",
             what, other, fall_time(fall.other_exit), fall_time(fall.other_pgood_fall),
             status.light, word);
    if (fall.other_exit >= 0)
      tb_error($sformatf("%s: rail %0d applied a table without light load at %s", what, other,
                         fall_time(fall.other_exit)));
    if (!status.light)
      tb_error($sformatf("%s: PHM_STAT.LIGHT of rail %0d read 0 at the end", what, other));
    if (fall.other_pgood_fall >= 0)
      tb_error($sformatf("%s: pgood[%0d] fell at %s", what, other,
                         fall_time(fall.other_pgood_fall)));
    if (word != '0)
      tb_error($sformatf("%s: PROT_STAT of rail %0d 0x%08x after the fall", what, other, word));
  end

  // protection and power good
  read_prot_stat(rail, word);
  if (word != '0) tb_error($sformatf("%s: PROT_STAT 0x%08x after the fall", what, word));
  if (fall.shutdown >= 0)
    tb_error($sformatf("%s: rail %0d shut down at %s", what, rail, fall_time(fall.shutdown)));
  if (fall.left_regulate >= 0)
    tb_error($sformatf("%s: rail %0d left regulate at %s", what, rail,
                       fall_time(fall.left_regulate)));
  if (fall.pgood_fall >= 0 && fall.pgood_rise < 0) begin
    if (fall.pgood_qualify >= 0 &&
        ended_cycle() > fall.pgood_qualify + 2 + 256 * longint'(pgood_delay[rail]))
      tb_error($sformatf("%s: pgood fell at %s and stayed low past %0d cycles after the in-band sample at %s",
                         what, fall_time(fall.pgood_fall),
                         2 + 256 * pgood_delay[rail], fall_time(fall.pgood_qualify)));
    else tb_error($sformatf("%s: pgood fell at %s and is low at the end", what,
                            fall_time(fall.pgood_fall)));
  end
  if (fall.pgood_rise >= 0 && fall.pgood_qualify >= 0 &&
      fall.pgood_rise > fall.pgood_qualify + 2 + 256 * longint'(pgood_delay[rail]))
    tb_error($sformatf("%s: pgood rose at %s, later than %0d cycles after the in-band sample at %s",
                       what, fall_time(fall.pgood_rise), 2 + 256 * pgood_delay[rail],
                       fall_time(fall.pgood_qualify)));
  if (!pgood[rail]) tb_error($sformatf("%s: pgood[%0d] low at the end", what, rail));

  // output at the end and the slew steps
  if (fall.settled >= 0 && (window_low_mv < -real'(pgood_band[rail]) ||
                            window_high_mv > real'(pgood_band[rail])))
    tb_error($sformatf("%s: output %.2f to %.2f mV from the DAC code from %.0f us after settled, band %0d mV",
                       what, window_low_mv, window_high_mv, FALL_OFFSET_AT_US, pgood_band[rail]));
  if (slew.largest_step[rail] > longint'(FALL_SLEW) * SLEW_UNIT)
    tb_error($sformatf("%s: reference step %0d above one slew step of %0d", what,
                       slew.largest_step[rail], FALL_SLEW * SLEW_UNIT));
  if (fall_case.armed) check_atr_counters();
endtask

task automatic test_light_fall_idle();
  light_fall_case('{what: "idle", rail: 0, armed: 1'b0, both_rails: 1'b0, target: FALL_TARGET,
                    amps: 0.0, pauses: 1'b1});
endtask

task automatic test_light_fall_armed();
  light_fall_case('{what: "armed", rail: 0, armed: 1'b1, both_rails: 1'b0, target: FALL_TARGET,
                    amps: 0.0, pauses: 1'b1});
endtask

// At 2 A diode emulation takes the output down at 0.4 mV/us only, so the
// ramp still pauses.
task automatic test_light_fall_loaded();
  light_fall_case('{what: "loaded", rail: 0, armed: 1'b0, both_rails: 1'b0, target: FALL_TARGET,
                    amps: FALL_LOAD_AMPS, pauses: 1'b1});
endtask

// Rail 0 regulates in light load beside it and must keep its light table.
task automatic test_light_fall_rail1();
  if (!RAIL1_EN) return;
  light_fall_case('{what: "rail 1", rail: 1, armed: 1'b0, both_rails: 1'b1, target: FALL_TARGET,
                    amps: 0.0, pauses: 1'b1});
endtask

// The error of an unloaded output 20 mV above the new target never reaches
// the pause level.
task automatic test_light_fall_small();
  light_fall_case('{what: "small", rail: 0, armed: 1'b0, both_rails: 1'b0,
                    target: FALL_SMALL_TARGET, amps: 0.0, pauses: 1'b0});
endtask

`VGV_TEST(light_fall_idle)
`VGV_TEST(light_fall_armed)
`VGV_TEST(light_fall_loaded)
`VGV_TEST(light_fall_rail1)
`VGV_TEST(light_fall_small)
