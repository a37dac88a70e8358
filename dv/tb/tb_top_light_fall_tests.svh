// FALLING TARGET FROM LIGHT LOAD WITH NO LOAD
// Bounds that the notes do not give are derived in the test plan (Tests).
localparam phase_mask_t FALL_PHASES = 16'h0003;
localparam int FALL_COUNT = 2;
localparam int FALL_SLEW = 20;  // mV/us
localparam int FALL_SS_SLEW = 5;  // reset SS_SLEW
localparam int FALL_TARGET = 1100;  // 0.55 V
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
  dac_t settled_dac;
  real lowest;
  real highest;
  int lowest_error;
  int paused_updates;
} fall_record_t;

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
  forever begin
    @(posedge clk);
    if (!fall_watch) begin
      port_fresh = 1'b0;
      held_error = '0;
      previous = vref_probe[0];
      continue;
    end
    goal = ref_t'(FALL_TARGET) << REF_FRAC_W;

    // pause of the falling ramp
    if ((ended_cycle() - reset_end_cycle) % SAMPLE_DIV == 0) begin
      if (int'(held_error) <= FALL_PAUSE_ERROR && previous > goal) begin
        fall.paused_updates++;
        if (fall.pause < 0) fall.pause = ended_cycle();
      end
      previous = vref_probe[0];
    end
    if (port_fresh) held_error = port_error;
    port_fresh = 1'b0;
    if (err_valid[0] && ended_cycle() - accepted >= SAMPLE_DIV) begin
      accepted = ended_cycle();
      port_error = err_data[0];
      port_fresh = 1'b1;
      if (int'(err_data[0]) < fall.lowest_error) fall.lowest_error = int'(err_data[0]);
    end

    // light flag of the applied tables
    if (dut.table_if.ack[0] && dut.table_if.req[0]) begin
      if (!dut.table_if.light[0] && fall.exit_apply < 0) fall.exit_apply = ended_cycle();
      if (dut.table_if.light[0] && fall.exit_apply >= 0 && fall.settled < 0 && fall.reentry < 0)
        fall.reentry = ended_cycle();
    end

    // settled, seen at the fast-VID alert
    if (fvid_alert_oe && fall.settled < 0) begin
      fall.settled = ended_cycle() - 1;
      fall.settled_dac = dac_code[0];
    end

    // power good after a fall: a new qualification needs an in-band sample
    // and every sample after it in the band
    if (!pgood[0] && fall.pgood_fall < 0) fall.pgood_fall = ended_cycle();
    if (fall.pgood_fall >= 0 && fall.pgood_rise < 0) begin
      if (pgood[0]) fall.pgood_rise = ended_cycle();
      else if (accepted == ended_cycle()) begin
        if (!pgood_in_band(0, err_data[0])) fall.pgood_qualify = -1;
        else if (fall.pgood_qualify < 0) fall.pgood_qualify = ended_cycle();
      end
    end

    // output, shutdown and state
    if (vout[0] < fall.lowest) fall.lowest = vout[0];
    if (vout[0] > fall.highest) fall.highest = vout[0];
    if (dut.safe_if.shutdown[0] && fall.shutdown < 0) fall.shutdown = ended_cycle();
    if (dut.rail_if.state[0] != RAIL_REGULATE && fall.left_regulate < 0)
      fall.left_regulate = ended_cycle();
  end
end

function automatic string fall_time(longint cycle);
  if (cycle < 0) return "never";
  return $sformatf("%.2f us", real'(cycle - fall.write) / CYCLES_PER_US);
endfunction

// COMMON START
// Rail 0 on phases 0 and 1 with the range set of the light-load restart test,
// light load and the engine committed before the enable, no load. Soft start
// runs at the reset SS_SLEW, because at the bench's 20 mV/us the two phases
// carry 50 A each into the 5 mF and reach the OCP level.
task automatic light_fall_start(string what, bit armed, output bit ready);
  longint entry;
  bit seen;
  ready = 1'b0;
  setup[0].phases = FALL_PHASES;
  setup[0].n_max = FALL_COUNT;
  setup[0].slew = FALL_SLEW;
  setup[0].ss_slew = FALL_SS_SLEW;
  prot_setup[0].uvp_level = FALL_UVP_LEVEL;
  coefficients = range_coefficients(0, 8);
  entry_program(armed);

  phm_settings[0] = default_phm_setup();
  phm_settings[0].auto_en = 1'b0;
  phm_settings[0].n_min = 1;
  phm_settings[0].dwell = 1;
  phm_settings[0].light_en = 1'b1;
  phm_settings[0].de_ratio = FALL_DE_RATIO;
  phm_settings[0].light_entry = FALL_LIGHT_ENTRY;
  phm_settings[0].light_exit = FALL_LIGHT_EXIT;
  write_phm(0);
  if (armed) atr_settings[0].unl_level = FALL_UNL_LEVEL;
  write_atr(0, armed);
  atr_mon.cfg[0] = atr_model_config(0, armed);
  commit(0);

  plant.preset(0, 0.0, 0.0);
  entry_enable();
  wait_regulate_entry(300.0, entry);
  if (entry < 0) return;
  slew_code[0] = setup[0].slew;

  // The edge checker cannot place the preload of the light table.
  edges.forget(0);
  strict_changes = 1'b0;
  pins.allow_skips[0] = 1'b1;
  wait_pgood(0, 20.0, seen);
  if (!seen) begin
    tb_error({what, ": pgood[0] did not rise after regulate entry"});
    return;
  end
  wait_light_stat(1'b1, 200.0, {what, ", no load at 0.8 V"});
  ready = 1'b1;
endtask

task automatic light_fall_case(string what, bit armed);
  longint bound = longint'((real'(setup[0].boot_target - FALL_TARGET) * 0.5 / real'(FALL_SLEW) +
                            FALL_MARGIN_US) * CYCLES_PER_US);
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
  bit light;
  int count;
  real offset_mv = 0.0;
  real window_low_mv = 1.0e9;
  real window_high_mv = -1.0e9;
  int expected_dac = FALL_TARGET;  // R_LL is 0, so no droop

  light_fall_start(what, armed, ready);
  if (!ready) return;
  events_before = atr_events();

  // release the alert of soft start and clear its event
  fvid_frame(0, FVID_CLEAR_ALERT, 16'h0, FVID_ACK, data);
  wr(REG_EVENT, 32'b1 << 4);
  cycles(4);
  if (fvid_alert_oe) tb_error({what, ": fast-VID alert still pulled after CLEAR_ALERT"});
  rd(REG_EVENT, word);
  if (word[4]) tb_error({what, ": EVENT.SETTLED of rail 0 still set after its clear"});

  // the write
  fall = '{write: ended_cycle(), pause: -1, exit_apply: -1, reentry: -1, settled: -1,
           pgood_fall: -1, pgood_qualify: -1, pgood_rise: -1, shutdown: -1, left_regulate: -1,
           settled_dac: '0, lowest: vout[0], highest: vout[0], lowest_error: 255,
           paused_updates: 0};
  slew.largest_step[0] = 0;
  fall_watch = 1'b1;
  wr(rail_reg(0, R_TARGET), 32'(FALL_TARGET));

  // STATUS and PHM_STAT in turn until settled and both flags are down
  limit = fall.write + longint'(FALL_WATCH_US * CYCLES_PER_US);
  while (ended_cycle() < limit) begin
    automatic longint start = ended_cycle();
    rd(rail_reg(0, R_STATUS), word);
    if (word[STATUS_RAMP_BUSY]) begin
      busy_one_end = ended_cycle();
      busy_set_seen++;
    end else if (busy_zero_start < 0) busy_zero_start = start;
    start = ended_cycle();
    read_light_stat(light, count);
    if (light) light_one_end = ended_cycle();
    else begin
      if (light_zero_start < 0) light_zero_start = start;
      if (light_zero_early < 0 && (fall.pause < 0 || ended_cycle() < fall.pause))
        light_zero_early = start;
    end
    if (fall.settled >= 0 && busy_zero_start >= 0 && light_zero_start >= 0) break;
  end

  // 20 us after settled, then the window of the end
  if (fall.settled >= 0) begin
    while (ended_cycle() < fall.settled + longint'(FALL_OFFSET_AT_US * CYCLES_PER_US))
      @(posedge clk);
    offset_mv = (vout[0] - real'(dac_code[0]) * 0.5e-3) * 1000.0;
    repeat (int'(FALL_WINDOW_US * CYCLES_PER_US)) begin
      automatic real off_mv;
      @(posedge clk);
      off_mv = (vout[0] - real'(dac_code[0]) * 0.5e-3) * 1000.0;
      if (off_mv < window_low_mv) window_low_mv = off_mv;
      if (off_mv > window_high_mv) window_high_mv = off_mv;
    end
  end
  fall_watch = 1'b0;

  // figures
  $display("%s: pause %s, light table left %s, PHM_STAT.LIGHT 0 read from %s, settled %s (bound %s), RAMP_BUSY read 0 from %s, DAC %0d at settled",
           what, fall_time(fall.pause), fall_time(fall.exit_apply), fall_time(light_zero_start),
           fall_time(fall.settled), fall_time(fall.write + bound), fall_time(busy_zero_start),
           fall.settled_dac);
  $display("%s: vout %.4f to %.4f V after the write, lowest error %0d mV, %0d paused updates, pgood fell %s, requalified %s, rose %s, %0d engine events",
           what, fall.lowest, fall.highest, fall.lowest_error, fall.paused_updates,
           fall_time(fall.pgood_fall), fall_time(fall.pgood_qualify), fall_time(fall.pgood_rise),
           atr_events() - events_before);
  if (fall.settled >= 0)
    $display("%s: offset %.2f mV at settled + %.0f us, %.2f to %.2f mV over the next %.0f us",
             what, offset_mv, FALL_OFFSET_AT_US, window_low_mv, window_high_mv, FALL_WINDOW_US);
  $display("MEASURE light fall %s: write to settled %s (bound %.1f us), light exit %s, vout %.4f to %.4f V, offset %.2f mV at settled + %.0f us",
           armed ? string'("armed") : string'("idle"), fall_time(fall.settled),
           real'(bound) / CYCLES_PER_US, fall_time(fall.exit_apply), fall.lowest, fall.highest,
           offset_mv, FALL_OFFSET_AT_US);

  // settled, RAMP_BUSY and the DAC code
  if (fall.settled < 0 || fall.settled > fall.write + bound)
    tb_error($sformatf("%s: settled not seen within %.1f us of the TARGET write (watched %.0f us, DAC %0d, reference %0d, %0d paused updates, lowest error %0d mV)",
                       what, real'(bound) / CYCLES_PER_US, FALL_WATCH_US, dac_code[0],
                       vref_probe[0] >> REF_FRAC_W, fall.paused_updates, fall.lowest_error));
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
    if (!word[4]) tb_error({what, ": EVENT.SETTLED of rail 0 not set after the ramp"});
  end
  if (int'(dac_code[0]) != expected_dac)
    tb_error($sformatf("%s: DAC code %0d at the end, expected %0d", what, dac_code[0],
                       expected_dac));

  // light exit between the pause and settled, no entry before settled
  if (fall.pause < 0) tb_error({what, ": the falling ramp never paused, so the case was not made"});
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

  // protection and power good
  read_prot_stat(0, word);
  if (word != '0) tb_error($sformatf("%s: PROT_STAT 0x%08x after the fall", what, word));
  if (fall.shutdown >= 0)
    tb_error($sformatf("%s: rail 0 shut down at %s", what, fall_time(fall.shutdown)));
  if (fall.left_regulate >= 0)
    tb_error($sformatf("%s: rail 0 left regulate at %s", what, fall_time(fall.left_regulate)));
  if (fall.pgood_fall >= 0 && fall.pgood_rise < 0) begin
    if (fall.pgood_qualify >= 0 &&
        ended_cycle() > fall.pgood_qualify + 2 + 256 * longint'(pgood_delay[0]))
      tb_error($sformatf("%s: pgood fell at %s and stayed low past %0d cycles after the in-band sample at %s",
                         what, fall_time(fall.pgood_fall),
                         2 + 256 * pgood_delay[0], fall_time(fall.pgood_qualify)));
    else tb_error($sformatf("%s: pgood fell at %s and is low at the end", what,
                            fall_time(fall.pgood_fall)));
  end
  if (fall.pgood_rise >= 0 && fall.pgood_qualify >= 0 &&
      fall.pgood_rise > fall.pgood_qualify + 2 + 256 * longint'(pgood_delay[0]))
    tb_error($sformatf("%s: pgood rose at %s, later than %0d cycles after the in-band sample at %s",
                       what, fall_time(fall.pgood_rise), 2 + 256 * pgood_delay[0],
                       fall_time(fall.pgood_qualify)));
  if (!pgood[0]) tb_error({what, ": pgood[0] low at the end"});

  // output at the end and the slew steps
  if (fall.settled >= 0 && (window_low_mv < -real'(pgood_band[0]) ||
                            window_high_mv > real'(pgood_band[0])))
    tb_error($sformatf("%s: output %.2f to %.2f mV from the DAC code from %.0f us after settled, band %0d mV",
                       what, window_low_mv, window_high_mv, FALL_OFFSET_AT_US, pgood_band[0]));
  if (slew.largest_step[0] > longint'(FALL_SLEW) * SLEW_UNIT)
    tb_error($sformatf("%s: reference step %0d above one slew step of %0d", what,
                       slew.largest_step[0], FALL_SLEW * SLEW_UNIT));
  if (armed) check_atr_counters();
endtask

task automatic test_light_fall_idle();
  light_fall_case("idle", 1'b0);
endtask

task automatic test_light_fall_armed();
  light_fall_case("armed", 1'b1);
endtask

`VGV_TEST(light_fall_idle)
`VGV_TEST(light_fall_armed)
