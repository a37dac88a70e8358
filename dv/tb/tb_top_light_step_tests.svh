// LOAD STEPS AROUND THE LIGHT-LOAD ENTRY
// Bounds that the notes do not give are derived in the test plan (Tests).
localparam real LIGHT_STEP_BASE_AMPS = 2.0;
localparam real LIGHT_STEP_LARGE_AMPS = 250.0;
localparam real LIGHT_STEP_SMALL_AMPS = 60.0;
localparam real LIGHT_STEP_WATCH_US = 100.0;
localparam real LIGHT_STEP_SETTLE_US = 30.0;
localparam real LIGHT_STEP_CHECK_US = 20.0;
localparam real LIGHT_STEP_STOP_US = 200.0;
localparam int LIGHT_STEP_PGOOD_FILTER = 400;  // reset FILTER, in samples
localparam int LIGHT_STEP_SAMPLE_CYCLES = 8;
localparam int LIGHT_STEP_INSERTIONS = 1;
localparam int LIGHT_STEP_ENTRY_WAIT = 64;  // cycles from the step to the insertion

// COMMON START
// Rail 0 alone with the engine armed and eight phases in a fixed count at
// light load. The bench resets and programs the block once per test.
task automatic light_step_program();
  entry_program(1'b1);
  phm_settings[0] = light_entry_setup(LIGHT_STEP_BASE_AMPS);
  write_phm(0);
  commit(0);
endtask

// A case starts as a user restarts the rail: a running rail is disabled, a
// shutdown of the case before is cleared, and the rail is left to reach OFF.
// The plant is then preset to 0 V at the base load. The loop checks are off
// the rail from the disable to the next enable.
task automatic light_step_start(string what, output longint entry);
  int state;
  logic [31:0] status;
  logic [31:0] stat;
  longint limit;
  bit seen;
  entry = -1;
  read_state(0, state, status);
  if (state != int'(RAIL_OFF)) begin
    atr_mon.armed[0] = 1'b0;
    order_enable[0] = 1'b0;
    rail_timed[0] = 1'b0;
    strict_changes = 1'b0;
    slew_code[0] = SLEW_MAX;  // pre-bias tracking while the rail is down
    disable_rail(0);
    read_prot_stat(0, stat);
    if (stat[3:0] != 4'd0) clear_faults(0);
    wait_state(0, RAIL_OFF, LIGHT_STEP_STOP_US, seen);
    if (!seen) begin
      tb_error($sformatf("%s: rail 0 not off %.0f us after the disable", what, LIGHT_STEP_STOP_US));
      return;
    end
  end

  // Pre-bias tracking follows the preset, and a millivolt of drift at 0 V, at
  // the largest slew code. The bound of the slew monitor therefore drops only
  // once STATUS shows the rail out of OFF.
  plant.preset(0, 0.0, LIGHT_STEP_BASE_AMPS);
  for (int k = 0; k < int'(LIGHT_STEP_STOP_US * CYCLES_PER_US) && dac_code[0] > 2; k++)
    @(posedge clk);
  arm_at_boot[0] = 1'b1;
  rail_timed[0] = 1'b1;
  enable_rail(0);
  limit = ended_cycle() + longint'(20.0 * CYCLES_PER_US);
  do read_state(0, state, status); while (state == int'(RAIL_OFF) && ended_cycle() < limit);
  slew_code[0] = (setup[0].ss_slew > setup[0].slew) ? setup[0].ss_slew : setup[0].slew;
  wait_regulate_entry(300.0, entry);
  if (entry < 0) return;

  // The edge checker cannot place the preload of the light table.
  edges.forget(0);
  strict_changes = 1'b0;
  pins.allow_skips[0] = 1'b1;
  wait_pgood(0, 20.0, seen);
  if (!seen) begin
    tb_error($sformatf("%s: pgood[0] did not rise after regulate entry", what));
    entry = -1;
  end
endtask

// The step is made now, watched for 100 us and judged against the bounds of
// the test plan.
task automatic light_step_watch(string what, string when, real amps, longint pgood_lost);
  longint step_at;
  longint insertions;
  longint unloads;
  longint exits;
  longint events;
  longint starts;
  longint due;
  longint down_at = -1;
  longint out_start = -1;
  longint longest_out = 0;
  real low_mv = 1.0e9;
  real high_mv = -1.0e9;
  real settled_low_mv = 1.0e9;
  real settled_high_mv = -1.0e9;
  logic [31:0] stat;
  bit light;
  int count;

  insertions = atr_mon.insertions[0];
  unloads = atr_mon.unloads[0];
  exits = edges.exit_requests[0];
  events = edges.event_requests[0];
  starts = edges.regulate_starts[0];
  due = edges.regulate_due[0];
  step_at = ended_cycle();
  plant.set_load(0, amps);
  repeat (int'(LIGHT_STEP_WATCH_US * CYCLES_PER_US)) begin
    automatic real off_mv;
    automatic real since_us;
    @(posedge clk);
    since_us = real'(ended_cycle() - step_at) / CYCLES_PER_US;
    off_mv   = (vout[0] - real'(dac_code[0]) * 0.5e-3) * 1000.0;
    if (off_mv > high_mv) high_mv = off_mv;
    if (off_mv < low_mv) low_mv = off_mv;
    if (off_mv > LIGHT_PGOOD_BAND_MV || off_mv < -LIGHT_PGOOD_BAND_MV) begin
      if (out_start < 0) out_start = ended_cycle();
      if (ended_cycle() - out_start + 1 > longest_out) longest_out = ended_cycle() - out_start + 1;
    end else begin
      out_start = -1;
    end
    if (since_us >= LIGHT_STEP_SETTLE_US && since_us < LIGHT_STEP_SETTLE_US + LIGHT_STEP_CHECK_US) begin
      if (off_mv > settled_high_mv) settled_high_mv = off_mv;
      if (off_mv < settled_low_mv) settled_low_mv = off_mv;
    end
    if (!pgood[0] && pgood_lost < 0) pgood_lost = ended_cycle();
    if (dut.safe_if.shutdown[0] && down_at < 0) down_at = ended_cycle();
  end
  insertions = atr_mon.insertions[0] - insertions;
  unloads = atr_mon.unloads[0] - unloads;
  exits = edges.exit_requests[0] - exits;
  events = edges.event_requests[0] - events;
  starts = edges.regulate_starts[0] - starts;
  due = edges.regulate_due[0] - due;
  read_prot_stat(0, stat);
  read_light_stat(light, count);

  $display(
      "%s: %.0f A step %s, vout - dac %.2f to %.2f mV, longest run outside %.0f mV %.2f us, %.0f to %.0f us after the step %.2f to %.2f mV, %0d insertions, %0d unloads, %0d forced-CCM requests at an event start and %0d after an event, %0d start preloads (%0d due), PHM_STAT light %0b count %0d, PROT_STAT 0x%08x, pgood %s, shutdown %s",
      what, amps, when, low_mv, high_mv, LIGHT_PGOOD_BAND_MV,
      real'(longest_out) / CYCLES_PER_US, LIGHT_STEP_SETTLE_US,
      LIGHT_STEP_SETTLE_US + LIGHT_STEP_CHECK_US, settled_low_mv, settled_high_mv, insertions,
      unloads, events, exits, starts, due, light, count, stat, (pgood_lost < 0) ? "held" : $sformatf
      ("lost at step + %.2f us", real'(pgood_lost - step_at) / CYCLES_PER_US),
      (down_at < 0) ? "none" : $sformatf("at step + %.2f us",
                                         real'(down_at - step_at) / CYCLES_PER_US));

  if (pgood_lost >= 0) tb_error($sformatf("%s: pgood[0] fell", what));
  if (down_at >= 0 || stat[3:0] != 4'd0)
    tb_error($sformatf("%s: the rail was shut down, PROT_STAT 0x%08x", what, stat));
  if (longest_out > longint'(LIGHT_STEP_PGOOD_FILTER * LIGHT_STEP_SAMPLE_CYCLES))
    tb_error($sformatf(
             "%s: output outside the power-good band of %.0f mV for %.2f us, longer than the filter",
             what,
             LIGHT_PGOOD_BAND_MV,
             real'(longest_out) / CYCLES_PER_US
             ));
  if (settled_high_mv > LIGHT_BAND_MV || settled_low_mv < -LIGHT_BAND_MV)
    tb_error($sformatf(
             "%s: output %.2f to %.2f mV from the DAC code %.0f us after the step, band %.0f mV",
             what,
             settled_low_mv,
             settled_high_mv,
             LIGHT_STEP_SETTLE_US,
             LIGHT_BAND_MV
             ));
  // The edge checker also compares every strobe in regulate with the rule. A
  // later decision within 18 cycles cancels a request, so the strobes due can
  // be fewer than the event and exit requests decided.
  if (starts != due)
    tb_error($sformatf("%s: %0d start preloads in regulate, the rule gives %0d", what, starts,
                       due));
  if (insertions > LIGHT_STEP_INSERTIONS || unloads != 0)
    tb_error($sformatf(
             "%s: %0d insertions and %0d unloads for one step, bound %0d and 0",
             what,
             insertions,
             unloads,
             LIGHT_STEP_INSERTIONS
             ));
endtask

// One step on a fresh start of rail 0 at light load. The step is placed
// delay cycles after the light table is offered, or after it applies.
task automatic light_step_case(string what, bit after_apply, int delay, real amps);
  longint entry;
  longint origin = -1;
  longint limit;
  longint pgood_lost = -1;
  string origin_name = "offered";

  if (after_apply) origin_name = "applied";
  light_step_start(what, entry);
  if (entry < 0) return;

  // offer or apply of the light table
  limit = entry + longint'(LIGHT_APPLY_US * CYCLES_PER_US);
  while (origin < 0 && ended_cycle() < limit) begin
    @(posedge clk);
    if (!pgood[0] && pgood_lost < 0) pgood_lost = ended_cycle();
    if (dut.table_if.req[0] && dut.table_if.light[0] && dut.table_if.ack[0] == after_apply)
      origin = ended_cycle();
  end
  if (origin < 0) begin
    tb_error(
        $sformatf(
        "%s: no light table %s within %.0f us of regulate entry", what, origin_name, LIGHT_APPLY_US
        ));
    return;
  end
  repeat (delay) begin
    @(posedge clk);
    if (!pgood[0] && pgood_lost < 0) pgood_lost = ended_cycle();
  end

  light_step_watch(what, $sformatf("%0d cycles after the light table is %s", delay, origin_name),
                   amps, pgood_lost);
endtask

// STEP BETWEEN THE OFFER AND THE APPLY
task automatic test_light_step_offer();
  int offsets[4] = '{20, 100, 300, 500};
  light_step_program();
  foreach (offsets[k])
    light_step_case($sformatf("offer + %0d", offsets[k]), 1'b0, offsets[k], LIGHT_STEP_LARGE_AMPS);
endtask

// STEP AFTER THE APPLY
task automatic test_light_step_after();
  real times_us[3] = '{1.0, 10.0, 100.0};
  light_step_program();
  light_step_case("apply + 5", 1'b1, 5, LIGHT_STEP_LARGE_AMPS);
  foreach (times_us[k])
    light_step_case($sformatf("apply + %.0f us", times_us[k]), 1'b1,
                    int'(times_us[k] * CYCLES_PER_US), LIGHT_STEP_LARGE_AMPS);
  light_step_case("apply + 10 us, small step", 1'b1, int'(10.0 * CYCLES_PER_US),
                  LIGHT_STEP_SMALL_AMPS);
endtask

// STEP JUST BEFORE THE ACK
// The entry is acked at the wrap a with active low, so the phase manager asks
// for the minimum-pulse DUTY in q = a + 1. The sample grid is moved so that a
// port sample falls in a - 1, and a step that this sample sees starts the
// event in q, where the compensator ignores the DUTY. A later step is first
// seen by the sample in a + 7, so the event starts in a + 9, after the DUTY
// request and after the frame of that sample.
typedef struct {
  longint ack;
  longint entry_port;  // port cycle of the sample that starts the event
  bit duty;  // kind of the request in the cycle after the ack
} ack_case_t;

ack_case_t ack_seen;
int ack_request_events = 0;  // cases whose event starts in the request cycle

task automatic watch_ack(longint ack, longint insertions);
  longint limit;
  bit light_next;
  ack_case_t seen = '{ack: -1, entry_port: -1, duty: 1'b0};
  while (ended_cycle() < ack) @(posedge clk);
  if (dut.table_if.ack[0] && dut.table_if.req[0] && dut.table_if.light[0]) seen.ack = ack;
  @(posedge clk);
  light_next = dut.u_phm.light_req[0];
  limit = ack + LIGHT_STEP_ENTRY_WAIT;
  while (atr_mon.insertions[0] == insertions && ended_cycle() < limit) @(posedge clk);
  if (atr_mon.insertions[0] != insertions) seen.entry_port = atr_mon.last_entry[0];
  // active rises two cycles after the port sample that starts the event
  seen.duty = vgv_model_pkg::phm_preload_duty(
      1'b1, 1'b0, seen.entry_port >= 0 && seen.entry_port + 2 <= ack, light_next);
  ack_seen = seen;
endtask

// Moves the sample grid of rail 0 so that a port sample falls one cycle
// before every wrap.
task automatic align_sample_grid();
  longint wrap = next_wrap(ended_cycle());
  longint shift;
  if (wrap < 0) begin
    tb_error("no table of rail 0 applied, so the wraps are not known");
    return;
  end
  do @(posedge clk); while (!err_valid[0]);
  shift = (wrap - 1 - ended_cycle()) % longint'(SAMPLE_DIV);
  if (shift < 0) shift += SAMPLE_DIV;
  repeat (int'(shift)) delay_sample_grid();
endtask

task automatic light_step_ack_case(int lead);
  string what = $sformatf("ack - %0d", lead);
  longint entry;
  longint offer = -1;
  longint ack;
  longint limit;
  longint pgood_lost = -1;

  light_step_start(what, entry);
  if (entry < 0) return;
  align_sample_grid();

  limit = entry + longint'(LIGHT_APPLY_US * CYCLES_PER_US);
  while (offer < 0 && ended_cycle() < limit) begin
    @(posedge clk);
    if (!pgood[0] && pgood_lost < 0) pgood_lost = ended_cycle();
    if (dut.table_if.req[0] && dut.table_if.light[0] && !dut.table_if.ack[0])
      offer = ended_cycle();
  end
  if (offer < 0) begin
    tb_error($sformatf("%s: no light table offered within %.0f us of regulate entry", what,
                       LIGHT_APPLY_US));
    return;
  end
  ack = next_wrap(offer);
  if (ack - lead <= ended_cycle()) begin
    tb_error($sformatf("%s: the light table was offered %0d cycles before the wrap", what,
                       ack - offer));
    return;
  end
  fork
    watch_ack(ack, atr_mon.insertions[0]);
  join_none
  while (ended_cycle() < ack - lead) begin
    @(posedge clk);
    if (!pgood[0] && pgood_lost < 0) pgood_lost = ended_cycle();
  end

  light_step_watch(what, $sformatf("%0d cycles before the ack of the light table", lead),
                   LIGHT_STEP_LARGE_AMPS, pgood_lost);

  // the case must be made
  $display("%s: table offered %0d cycles before the wrap, ack %s, event from the sample of ack %s, request %s",
           what, ack - offer, (ack_seen.ack == ack) ? "at the wrap" : "missing",
           (ack_seen.entry_port < 0) ? "none" : $sformatf("%0d", ack_seen.entry_port - ack),
           ack_seen.duty ? "DUTY" : "KEEP");
  if (ack_seen.ack != ack)
    tb_error($sformatf("%s: the light table was not acked at the wrap after its offer", what));
  else if (ack_seen.entry_port < 0) tb_error($sformatf("%s: the step started no event", what));
  else if (!ack_seen.duty)
    tb_error($sformatf("%s: the entry requested KEEP, the case needs DUTY", what));
  else if (ack_seen.entry_port + 2 < ack + 1)
    tb_error($sformatf("%s: the event started before the DUTY request", what));
  else if (ack_seen.entry_port + 2 == ack + 1) ack_request_events++;
endtask

task automatic test_light_step_ack();
  int leads[3] = '{3, 2, 1};
  ack_request_events = 0;
  light_step_program();
  foreach (leads[k]) light_step_ack_case(leads[k]);
  if (ack_request_events == 0) tb_error("no step started its event in the cycle of the DUTY request");
endtask

`VGV_TEST(light_step_offer)
`VGV_TEST(light_step_after)
`VGV_TEST(light_step_ack)
