// LIGHT-LOAD ENTRY AFTER SOFT START
// Bounds that the notes do not give are derived in the test plan (Tests).
localparam real LIGHT_PGOOD_BAND_MV = 50.0;  // reset PGOOD_BAND of the protection note
localparam real LIGHT_BAND_MV = 6.0;  // regulation band of the reference note
localparam real LIGHT_APPLY_US = 150.0;
localparam real LIGHT_SETTLE_US = 150.0;
localparam real LIGHT_WATCH_US = 200.0;
localparam int LIGHT_DWELL = 16;  // reset DWELL

// Light levels for a case: the reset levels, raised for a load at or above
// the reset entry level so that the rail still enters
function automatic phm_setup_t light_entry_setup(real amps);
  phm_setup_t s = default_phm_setup();
  s.auto_en = 1'b0;
  s.dwell = LIGHT_DWELL;
  s.light_en = 1'b1;
  s.de_ratio = matched_de_ratio(0);
  if (amps * 8.0 >= real'(s.light_entry) * 0.8) begin
    s.light_entry = int'(amps * 8.0 * 1.2);
    s.light_exit  = 2 * s.light_entry;
  end
  return s;
endfunction

task automatic light_entry_case(real amps);
  longint entry;
  longint apply = -1;
  longint pgood_lost = -1;
  longint limit;
  bit seen;
  real high_mv = -1.0e9;
  real low_mv = 1.0e9;
  real settled_high_mv = -1.0e9;
  real settled_low_mv = 1.0e9;
  bit left_light = 1'b0;
  longint events;

  entry_program(1'b0);
  events = atr_events();
  phm_settings[0] = light_entry_setup(amps);
  write_phm(0);
  commit(0);
  plant.preset(0, 0.0, amps);
  entry_enable();
  wait_regulate_entry(300.0, entry);

  // The edge checker cannot place the preload of the light table.
  edges.forget(0);
  strict_changes = 1'b0;
  pins.allow_skips[0] = 1'b1;
  wait_pgood(0, 20.0, seen);
  if (!seen) begin
    tb_error($sformatf("%.0f A: pgood[0] did not rise after regulate entry", amps));
    return;
  end

  // light table
  limit = entry + longint'(LIGHT_APPLY_US * CYCLES_PER_US);
  while (apply < 0 && ended_cycle() < limit) begin
    @(posedge clk);
    if (!pgood[0] && pgood_lost < 0) pgood_lost = ended_cycle();
    if (dut.table_if.ack[0] && dut.table_if.req[0] && dut.table_if.light[0]) apply = ended_cycle();
  end
  if (apply < 0) begin
    tb_error($sformatf(
             "%.0f A: no light table within %.0f us of regulate entry", amps, LIGHT_APPLY_US));
    return;
  end

  // Output against the DAC code from the apply on, and PHM_STAT beside it. An
  // exit is seen by the next read, because a new entry takes a dwell of 16
  // periods.
  fork
    repeat (int'(LIGHT_WATCH_US * CYCLES_PER_US)) begin
      automatic real off_mv;
      @(posedge clk);
      off_mv = (vout[0] - real'(dac_code[0]) * 0.5e-3) * 1000.0;
      if (off_mv > high_mv) high_mv = off_mv;
      if (off_mv < low_mv) low_mv = off_mv;
      if (ended_cycle() - apply >= longint'(LIGHT_SETTLE_US * CYCLES_PER_US)) begin
        if (off_mv > settled_high_mv) settled_high_mv = off_mv;
        if (off_mv < settled_low_mv) settled_low_mv = off_mv;
      end
      if (!pgood[0] && pgood_lost < 0) pgood_lost = ended_cycle();
    end
    while (ended_cycle() < apply + longint'(LIGHT_WATCH_US * CYCLES_PER_US)) begin
      automatic bit light;
      automatic int count;
      cycles(200);
      read_light_stat(light, count);
      if (!light) left_light = 1'b1;
    end
  join

  $display(
      "light entry at %.0f A: table applied %.2f us after regulate entry, vout - dac %.2f to %.2f mV, after %.0f us %.2f to %.2f mV, pgood %s",
      amps, real'(apply - entry) / CYCLES_PER_US, low_mv, high_mv, LIGHT_SETTLE_US, settled_low_mv,
      settled_high_mv, (pgood_lost < 0) ? "held" : $sformatf
      ("lost %.2f us after regulate entry", real'(pgood_lost - entry) / CYCLES_PER_US));
  if (pgood_lost >= 0)
    tb_error($sformatf("%.0f A: pgood[0] fell after the light-load entry", amps));
  if (left_light) tb_error($sformatf("%.0f A: the rail left light load", amps));
  if (high_mv > LIGHT_PGOOD_BAND_MV || low_mv < -LIGHT_PGOOD_BAND_MV)
    tb_error($sformatf(
             "%.0f A: output %.2f to %.2f mV from the DAC code, outside the power-good band of %.0f mV",
             amps,
             low_mv,
             high_mv,
             LIGHT_PGOOD_BAND_MV
             ));
  if (settled_high_mv > LIGHT_BAND_MV || settled_low_mv < -LIGHT_BAND_MV)
    tb_error($sformatf(
             "%.0f A: output %.2f to %.2f mV from the DAC code %.0f us after the entry, band %.0f mV",
             amps,
             settled_low_mv,
             settled_high_mv,
             LIGHT_SETTLE_US,
             LIGHT_BAND_MV
             ));
  if (atr_events() != events)
    tb_error($sformatf("%.0f A: %0d transient events", amps, atr_events() - events));
endtask

task automatic test_light_entry_0a();
  light_entry_case(0.0);
endtask

task automatic test_light_entry_2a();
  light_entry_case(2.0);
endtask

task automatic test_light_entry_10a();
  light_entry_case(10.0);
endtask

`VGV_TEST(light_entry_0a)
`VGV_TEST(light_entry_2a)
`VGV_TEST(light_entry_10a)
