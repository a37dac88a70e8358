// PHASE MANAGER SET-UP
typedef struct {
  bit auto_en;
  int n_min;
  int dwell;
  int add_level;   // 0.125 A per phase
  int drop_level;  // 0.125 A per phase
  bit light_en;
  int de_ratio;
  int light_entry; // 0.125 A
  int light_exit;  // 0.125 A
} phm_setup_t;

phm_setup_t phm_settings[NUM_RAILS];

function automatic phm_setup_t default_phm_setup();
  phm_setup_t s;
  s.auto_en = 1'b1;
  s.n_min = 1;
  s.dwell = 4;
  s.add_level = 240;
  s.drop_level = 160;
  s.light_en = 1'b0;
  s.de_ratio = 8;
  s.light_entry = 80;
  s.light_exit = 160;
  return s;
endfunction

task automatic write_phm(int rail);
  phm_setup_t s = phm_settings[rail];
  wr(rail_reg(rail, R_PHM_CTRL), 32'(s.auto_en) | (32'(setup[rail].n_max) << 8) |
     (32'(s.n_min) << 16) | (32'(s.dwell) << 24));
  wr(rail_reg(rail, R_PHM_LEVEL), 32'(s.add_level) | (32'(s.drop_level) << 16));
  wr(rail_reg(rail, R_PHM_LIGHT), 32'(s.light_en) | (32'(s.de_ratio) << 8));
  wr(rail_reg(rail, R_PHM_LIGHT_LEVEL), 32'(s.light_entry) | (32'(s.light_exit) << 16));
endtask

// The edge checker cannot place the preload of an automatic count change,
// and the firing set is learned at the pins from then on.
task automatic start_auto(int rail);
  edges.forget(rail);
  rail_timed[rail] = 1'b0;
  strict_changes = 1'b0;
  active_mask[rail] = setup[rail].phases;
  pins.learn[rail] = 1'b1;
  order_enable[rail] = 1'b1;
  write_phm(rail);
  commit(rail);
endtask

typedef struct {
  int count;
  bit light;
  int adds;
  int drops;
} phm_status_t;

task automatic read_phm(int rail, output phm_status_t status);
  logic [31:0] data;
  rd(rail_reg(rail, R_PHM_STAT), data);
  status.count = int'(data[4:0]);
  status.light = data[8];
  status.adds  = int'(data[23:16]);
  status.drops = int'(data[31:24]);
endtask

function automatic int member_count(int rail);
  int count = 0;
  for (int p = 0; p < NUM_PHASES; p++) count += int'(setup[rail].phases[p]);
  return count;
endfunction

// Counts the model allows as steady for a load, with the ADC trim residue
// covered by 3% either way
function automatic bit count_allowed(int rail, int count, real amps);
  vgv_model_pkg::phm_limits_t limits = vgv_model_pkg::phm_limits(setup[rail].n_max, phm_settings[rail].n_min,
                                   member_count(rail));
  for (int k = -1; k <= 1; k++) begin
    automatic int filtered = int'(amps * (1.0 + 0.03 * real'(k)) / 0.125);
    if (vgv_model_pkg::phm_count_stable(filtered, count, phm_settings[rail].add_level,
                         phm_settings[rail].drop_level, limits))
      return 1'b1;
  end
  return 1'b0;
endfunction

// Count after settling, against the model and against the pins
task automatic check_count(int rail, real amps, string what);
  phm_status_t status;
  read_phm(rail, status);
  $display("%s: rail %0d at %.0f A runs %0d phases (pins %0d), %0d adds, %0d drops", what, rail,
           amps, status.count, pins.live_count(rail), status.adds, status.drops);
  if (!count_allowed(rail, status.count, amps))
    tb_error($sformatf("%s: rail %0d runs %0d phases at %.0f A", what, rail, status.count, amps));
  if (pins.stable_rounds[rail] < 2)
    tb_error($sformatf("%s: rail %0d firing set not settled at the pins", what, rail));
  else if (pins.live_count(rail) != status.count)
    tb_error($sformatf(
             "%s: rail %0d fires %0d phases, PHM_STAT.COUNT %0d",
             what,
             rail,
             pins.live_count(rail),
             status.count
             ));
  if (pins.live_mask[rail] != lowest_members(rail, status.count))
    tb_error($sformatf("%s: rail %0d fires %04x, not the lowest %0d members", what, rail,
                       pins.live_mask[rail], status.count));
endtask

function automatic phase_mask_t lowest_members(int rail, int count);
  phase_mask_t mask = '0;
  int taken = 0;
  for (int p = 0; p < NUM_PHASES; p++)
  if (setup[rail].phases[p] && taken < count) begin
    mask[p] = 1'b1;
    taken++;
  end
  return mask;
endfunction

// A drop table removes one phase and an add table at least one, since an add
// may take several phases in one table
task automatic check_count_events(int rail, phm_status_t first, phm_status_t last);
  int added = last.count - first.count + (last.drops - first.drops);
  int add_tables = last.adds - first.adds;
  if (added < add_tables || (add_tables == 0 && added != 0))
    tb_error($sformatf(
             "rail %0d count %0d to %0d with %0d adds and %0d drops",
             rail,
             first.count,
             last.count,
             last.adds - first.adds,
             last.drops - first.drops
             ));
endtask

// ADD AND DROP UNDER LOAD RAMPS
// The ramp tests program the rail as a user running it from one phase to its
// full count would. The eight-phase default set has negative phase margin at
// one and two phases on this plant, which no user would program for such a
// rail, so they take the set for one to eight phases, which keeps about 49
// degrees at one phase and 54 at sixteen. The balance is on, because an added
// phase otherwise takes its share only over the L/DCR time of the plant, and
// the engine is armed where the build has it.
task automatic ramp_user_setup(int rail);
  if (rail == 0) coefficients = range_coefficients(0, 8);
  atr_settings[rail] = default_atr_setup();
endtask

// Balance gains for automatic mode by the rule of the phase balance note: the
// smallest GAIN_SHIFT whose proportional gain stays at or below 0.5 per round,
// and a limit that leaves the trim of a phase starting from zero at the add
// level unclamped. The reset gains (4 and 64) move about 0.75 A per period
// between phases on this plant, far less than an added phase has to take, so a
// user running automatic mode would not keep them.

function automatic int auto_gain_shift(int period);
  real amps_per_step = plant.vin * FINE_STEP_S / plant.inductance[0];
  real pulses = (period < BAL_ROUND) ? real'(BAL_ROUND) / real'(period) : 1.0;
  int shift = 0;
  while (shift < 15 && 2.0 ** real'(10 - shift) * amps_per_step * pulses > 0.5) shift++;
  return shift;
endfunction

function automatic int auto_trim_limit(int shift, real add_amps);
  int limit = int'($ceil(2.0 ** real'(10 - shift) * add_amps));
  return (limit > int'(vgv_regs_pkg::TRIM_LIMIT_MAX)) ? int'(vgv_regs_pkg::TRIM_LIMIT_MAX) : limit;
endfunction

// The trims move the edges of every rail apart, so the edge checker and the
// loop timing leave every rail as they leave one in automatic mode.
task automatic ramp_user_start();
  int shift = auto_gain_shift(setup[0].period);
  int limit = auto_trim_limit(shift, real'(default_phm_setup().add_level) * 0.125);
  $display("balance for automatic mode: GAIN_SHIFT %0d, TRIM_LIMIT %0d", shift, limit);
  program_balance(1'b1, shift, limit);
  for (int r = 0; r < NUM_RAILS; r++) begin
    edges.forget(r);
    rail_timed[r] = 1'b0;
  end
endtask

task automatic ramp_user_arm(int rail);
  if (ATR_EN) arm_atr(rail);
endtask

// A ramp of a few microseconds outruns the adds, so without the engine the
// lowest count carries it: N_MIN is the load over 48 A per phase, which leaves
// a fifth of the 60 A averaged OCP level for the recovery overshoot and the
// balance spread, rounded up.
function automatic int fast_ramp_n_min(real load_amps);
  return ATR_EN ? 1 : int'($ceil(load_amps / 48.0));
endfunction

// Without the engine a one-cycle step from base_amps to load_amps is carried
// by the lowest count, and the first phases to fire overshoot their share by
// up to 0.16 of the step before the loop recovers the ESR drop. N_MIN is the
// smallest count whose share plus that overshoot stays at or below the OCP
// level. A step with no such count up to the full count of the rail needs
// the engine, and the rail runs its full count.
localparam real STEP_OVERSHOOT = 0.16;
localparam real STEP_OCP_AMPS = 60.0;

function automatic int step_n_min(real load_amps, real base_amps, int full_count);
  real headroom = STEP_OCP_AMPS - STEP_OVERSHOOT * (load_amps - base_amps);
  if (ATR_EN) return 1;
  if (headroom * real'(full_count) < load_amps) return full_count;
  return int'($ceil(load_amps / headroom));
endfunction

// A ramp rises for up to 6 us between the add level and the applied add, and
// those amps must fit in the 18 A per phase between the 30 A add level and
// the 48 A above. This holds in the default build too, because the engine
// fires on the output error, which a ramp of a few A/us raises to its level
// only after one phase has passed 60 A.
function automatic int ramp_n_min(real amps_per_us);
  return int'($ceil(amps_per_us * 6.0 / 18.0));
endfunction

task automatic ramp_case(real ramp_us, int n_min = 1);
  real levels[4] = '{230.0, 100.0, 10.0, 160.0};
  phm_status_t first;
  phm_status_t last;
  phm_settings[0] = default_phm_setup();
  phm_settings[0].n_min = n_min;
  ramp_user_setup(0);
  bring_up();
  ramp_user_start();
  plant.set_load(0, 10.0, 1.0);
  start_auto(0);
  ramp_user_arm(0);
  run_us(80.0);
  read_phm(0, first);
  check_count(0, 10.0, "light start");
  foreach (levels[k]) begin
    plant.set_load(0, levels[k], ramp_us);
    run_us(ramp_us + 100.0);
    check_count(0, levels[k], $sformatf("after the ramp to %.0f A", levels[k]));
    check_regulation(2'b01, 10.0, 8.0, $sformatf("%.0f A", levels[k]));
  end
  read_phm(0, last);
  check_count_events(0, first, last);
  if (last.adds - first.adds < 2 || last.drops - first.drops < 8 - n_min)
    tb_error("the ramps did not cover the full count range");
  if (ATR_EN) check_atr_counters();
endtask

task automatic test_phm_slow_ramp();
  ramp_case(150.0);
endtask

// The 3 us ramp from 10 A to 230 A rises 73 A/us. One phase passes the 60 A
// OCP level 0.7 us after the start, while the first wrap can be 2 us away and
// the fastest add applies 4 to 6 us after the current crosses its level, so
// no add can follow it. The default build arms the engine, whose insertion
// takes the rail to its full count. The build without it starts from
// N_MIN = 230 A / 48 A, rounded up to 5.
task automatic test_phm_fast_ramp();
  ramp_case(3.0, fast_ramp_n_min(230.0));
endtask

// FULL RANGE: 16 PHASES ON RAIL 0, THEN 8 AND 8
// The lowest count comes from the ramp rate: 8.6 A/us gives N_MIN 3 here, and
// 6.4 and 4.3 A/us give 3 and 2 in the 8 and 8 run.
task automatic test_phm_range16();
  phm_status_t status;
  rail_used = 2'b01;
  setup[0].phases = 16'hffff;
  phm_settings[0] = default_phm_setup();
  phm_settings[0].dwell = 2;
  phm_settings[0].n_min = ramp_n_min(515.0 / 60.0);
  ramp_user_setup(0);
  bring_up();
  ramp_user_start();
  plant.set_load(0, 5.0, 1.0);
  setup[0].n_max = 16;
  start_auto(0);
  ramp_user_arm(0);
  run_us(60.0);
  check_count(0, 5.0, "16 members at 5 A");
  plant.set_load(0, 520.0, 60.0);
  run_us(180.0);
  check_count(0, 520.0, "16 members at 520 A");
  read_phm(0, status);
  if (status.count != 16) tb_error($sformatf("rail 0 reached %0d phases, not 16", status.count));
  check_regulation(2'b01, 10.0, 8.0, "16 phases");
  plant.set_load(0, 5.0, 60.0);
  run_us(180.0);
  check_count(0, 5.0, "16 members back at 5 A");
  read_phm(0, status);
  if (status.count != phm_settings[0].n_min)
    tb_error($sformatf("rail 0 fell to %0d phases, not %0d", status.count, phm_settings[0].n_min));
  check_atr_counters();
endtask

task automatic test_phm_range8x2();
  phm_status_t status;
  for (int r = 0; r < NUM_RAILS; r++) begin
    phm_settings[r] = default_phm_setup();
    phm_settings[r].dwell = 2;
    phm_settings[r].n_min = ramp_n_min(255.0 / (40.0 + 20.0 * r));
    ramp_user_setup(r);
  end
  bring_up();
  ramp_user_start();
  for (int r = 0; r < NUM_RAILS; r++) begin
    if (!rail_used[r]) continue;
    plant.set_load(r, 5.0, 1.0);
    start_auto(r);
    ramp_user_arm(r);
  end
  run_us(60.0);
  for (int r = 0; r < NUM_RAILS; r++) if (rail_used[r]) check_count(r, 5.0, "8 members at 5 A");
  for (int r = 0; r < NUM_RAILS; r++) if (rail_used[r]) plant.set_load(r, 260.0, 40.0 + 20.0 * r);
  run_us(160.0);
  for (int r = 0; r < NUM_RAILS; r++) begin
    if (!rail_used[r]) continue;
    check_count(r, 260.0, "8 members at 260 A");
    read_phm(r, status);
    if (status.count != 8) tb_error($sformatf("rail %0d reached %0d phases, not 8", r, status.count));
  end
  check_regulation(rail_used, 10.0, 8.0, "8 and 8");
  for (int r = 0; r < NUM_RAILS; r++) if (rail_used[r]) plant.set_load(r, 5.0, 30.0);
  run_us(160.0);
  for (int r = 0; r < NUM_RAILS; r++) if (rail_used[r]) check_count(r, 5.0, "8 members back at 5 A");
  check_atr_counters();
endtask

// DROP DURING AN UNLOAD, FULL COUNT ON AN INSERTION
// A long unload event spans several wraps with the drop condition true; at
// most the table offered before the entry may apply while it lasts. Without
// the engine the step back to 230 A in one cycle must be carried by N_MIN
// phases, and the step rule finds no count up to eight for it, so the rail
// keeps all eight.
task automatic test_phm_drop_unload();
  phm_status_t status;
  phm_status_t entry_status;
  int changes_inside;
  phm_settings[0] = default_phm_setup();
  phm_settings[0].dwell = 1;
  phm_settings[0].n_min = step_n_min(230.0, 10.0, setup[0].n_max);
  ramp_user_setup(0);
  atr_settings[0].max_time = 4000;
  atr_settings[0].lockout = 320;
  atr_settings[0].exit_band = 2;
  bring_up();
  ramp_user_start();
  plant.set_load(0, 230.0, 2.0);
  start_auto(0);
  arm_atr(0);
  run_us(80.0);
  check_count(0, 230.0, "before the release");

  for (int round = 0; round < 2; round++) begin
    plant.set_load(0, 10.0);
    changes_inside = 0;
    repeat (320 * 20) begin
      if (atr_in_event[0] || !ATR_EN) break;
      @(posedge clk);
    end
    if (ATR_EN && (!atr_in_event[0] || atr_mon.last_kind[0] != vgv_model_pkg::ATR_UNLOAD))
      tb_error("the release did not start an unload event");
    read_phm(0, entry_status);
    while (atr_in_event[0]) begin
      read_phm(0, status);
      if (status.count != entry_status.count) begin
        changes_inside++;
        entry_status = status;
      end
    end
    $display("unload %0d: event %0d to %0d, %0d count changes inside", round,
             atr_mon.last_entry[0], atr_mon.last_exit[0], changes_inside);
    if (changes_inside > 1)
      tb_error($sformatf("%0d drops applied during the unload event", changes_inside));
    run_us(80.0);
    check_count(0, 10.0, "after the unload");

    // a step back up fires an insertion, which returns the rail to all 8
    phm_settings[0].dwell = 200;
    write_phm(0);
    commit(0);
    plant.set_load(0, 230.0);
    run_us(12.0);
    read_phm(0, status);
    if (ATR_EN && atr_mon.insertions[0] > 0 && status.count != 8)
      tb_error($sformatf("%0d phases 12 us after an insertion, not 8", status.count));
    phm_settings[0].dwell = 1;
    write_phm(0);
    commit(0);
    run_us(60.0);
  end
  check_atr_counters();
endtask

// PERIOD AND COUNT CHANGED TOGETHER
// One commit carries a new period and a new phase count, which must reach
// the pins through one table at one wrap: no round may show the new set at
// the old period or the old set at the new period.
task automatic period_and_count(int period, int count);
  int old_period = setup[0].period;
  phase_mask_t old_set = pins.live_mask[0];
  phase_mask_t new_set;
  int mixed = 0;
  int first = pins.round_log[0].size();
  bit reached = 1'b0;
  setup[0].period = period;
  setup[0].n_max = count;
  new_set = lowest_members(0, count);
  wr(rail_reg(0, R_PWM_PERIOD), pwm_period_word(0));
  wr(rail_reg(0, R_PHM_CTRL), (32'(count) << 8) | (32'd1 << 16) | (32'd16 << 24));
  if (count != pins.live_count(0)) edges.expect_preload(0);
  commit_tracked(0, 1'b0);
  run_us(30.0);
  edges.change_done(0);
  edges.preload_done(0);
  for (int k = first; k < pins.round_log[0].size(); k++) begin
    automatic phase_mask_t set = pins.round_log[0][k].set;
    automatic longint length = pins.round_log[0][k].length;
    automatic bit old_length = length >= 32 * old_period - 32 && length <= 32 * old_period + 32;
    automatic bit new_length = length >= 32 * period - 32 && length <= 32 * period + 32;
    if ((set == new_set && old_length && !new_length) || (set == old_set && new_length && !old_length))
      mixed++;
    if (set == new_set && new_length) reached = 1'b1;
  end
  $display("period %0d with %0d phases: %0d rounds after the commit, %0d mixed", period, count,
           pins.round_log[0].size() - first, mixed);
  if (mixed != 0) tb_error($sformatf("%0d rounds ran one change without the other", mixed));
  if (!reached) tb_error($sformatf("no round with %0d phases at period %0d", count, period));
  check_regulation(2'b01, 10.0, 6.0, $sformatf("period %0d, %0d phases", period, count));
endtask

task automatic test_phm_freq_add();
  setup[0].n_max = 4;
  // The default set keeps about 32 degrees of margin at four phases, and its
  // ringing after each change outlasts the 30 us before the band check, so
  // the rail uses a set for one to eight phases.
  coefficients = range_coefficients(0, 8);
  bring_up();
  use_backpressure();
  active_mask[0] = setup[0].phases;
  pins.learn[0] = 1'b1;
  order_enable = rail_used;
  plant.set_load(0, 80.0, 1.0);
  run_us(40.0);
  period_and_count(1067, 6);
  period_and_count(160, 8);
  period_and_count(640, 5);
  if (edges.mismatches != 0) tb_error("edge registers off the model across the table");
endtask

// LIGHT LOAD
// Counts the LOW to TRI rests of a rail's phases, which only diode emulation
// makes in regulation, and the periods in which a phase fired no pulse.
longint tri_rests = 0;
pwm_cmd_e rest_last[NUM_PHASES];
bit rest_watch = 1'b0;
bit rest_pending[NUM_PHASES];
int rest_age[NUM_PHASES];

always @(posedge clk)
  for (int p = 0; p < NUM_PHASES; p++) begin
    if (rest_watch && setup[0].phases[p] && rest_last[p] == PWM_LOW && pwm_cmd[p] == PWM_TRI)
      rest_pending[p] = 1'b1;
    if (pwm_cmd[p] == PWM_HIGH) rest_pending[p] = 1'b0;
    else if (rest_pending[p] && pwm_cmd[p] == PWM_TRI && rest_age[p]++ == 4) begin
      tri_rests++;
      rest_pending[p] = 1'b0;
    end
    if (!rest_pending[p]) rest_age[p] = 0;
    rest_last[p] = pwm_cmd[p];
  end

task automatic test_phm_light();
  phm_status_t status;
  longint pulses_start;
  longint periods;
  longint port_cycle;
  longint exits;
  longint events;
  longint starts;
  longint due;
  longint current_exits;
  phm_settings[0] = default_phm_setup();
  phm_settings[0].dwell = 2;
  phm_settings[0].light_en = 1'b1;
  // The front end takes the diode-emulation fall from DE_RATIO, so it is
  // matched to this plant. The reset value reads one phase at 40 A as 6 A.
  phm_settings[0].de_ratio = matched_de_ratio(0);
  // The rail runs one phase here, where the eight-phase default set is
  // unstable on this plant, so the set covers one to eight phases.
  coefficients = range_coefficients(0, 8);
  atr_settings[0] = default_atr_setup();
  bring_up();
  plant.set_load(0, 2.0, 1.0);
  start_auto(0);
  pins.allow_skips[0] = 1'b1;
  run_us(120.0);
  read_phm(0, status);
  $display("at 2 A: %0d phases, light %0d", status.count, status.light);
  if (status.light != LIGHT_LOAD_EN) tb_error($sformatf("light flag %0d at 2 A", status.light));

  // diode emulation: low intervals within the DE limit and rests in TRI
  watch_rail = 0;
  de_ratio_limit = phm_settings[0].de_ratio;
  for (int p = 0; p < NUM_PHASES; p++) trail_at[p] = -1;
  de_watch = LIGHT_LOAD_EN;
  rest_watch = 1'b1;
  tri_rests = 0;
  run_us(40.0);
  $display("light load: %0d DE intervals, %0d TRI rests", de_intervals, tri_rests);
  if (LIGHT_LOAD_EN && tri_rests == 0) tb_error("no TRI rest in light load");
  if (!LIGHT_LOAD_EN && tri_rests != 0) tb_error("TRI rests without light load");

  // skipping: no load, fewer pulses than periods
  plant.set_load(0, 0.0, 1.0);
  run_us(20.0);
  pulses_start = pins.pulses[0];
  run_us(60.0);
  periods = longint'(60.0 * CYCLES_PER_US) / setup[0].period;
  $display("at no load: phase 0 fired %0d pulses in %0d periods", pins.pulses[0] - pulses_start,
           periods);
  if (LIGHT_LOAD_EN && pins.pulses[0] - pulses_start >= periods)
    tb_error("no pulse skipped at no load");
  // Without light load the low side keeps the duty near Vout / Vin at no load,
  // far above the minimum pulse, so every period fires.
  if (!LIGHT_LOAD_EN && pins.pulses[0] - pulses_start < periods)
    tb_error("a pulse skipped at no load without light load");
  de_watch   = 1'b0;
  rest_watch = 1'b0;

  // exit on current
  exits = edges.exit_requests[0];
  events = edges.event_requests[0];
  starts = edges.regulate_starts[0];
  plant.set_load(0, 40.0, 2.0);
  run_us(60.0);
  read_phm(0, status);
  if (status.light) tb_error("light flag still set at 40 A");
  current_exits = edges.exit_requests[0] - exits + edges.event_requests[0] - events;
  if (current_exits != 0)
    tb_error("the engine fired in light load, so the exit on current was not one");
  if (edges.regulate_starts[0] != starts)
    tb_error($sformatf("%0d start preloads at the exit on current, expected none",
                       edges.regulate_starts[0] - starts));
  check_count(0, 40.0, "after the light-load exit");
  tri_rests  = 0;
  rest_watch = 1'b1;
  run_us(20.0);
  rest_watch = 1'b0;
  if (tri_rests != 0) tb_error($sformatf("%0d TRI rests after the exit", tri_rests));

  // exit on a transient event
  plant.set_load(0, 2.0, 1.0);
  arm_atr(0);
  run_us(120.0);
  read_phm(0, status);
  if (LIGHT_LOAD_EN && !status.light) tb_error("light load not entered the second time");
  exits = edges.exit_requests[0];
  events = edges.event_requests[0];
  starts = edges.regulate_starts[0];
  due = edges.regulate_due[0];
  inject_sample(0, 70.0, port_cycle);
  cycles(2 * setup[0].period + 64);  // the flag shows with the next applied table
  read_phm(0, status);
  if (ATR_EN && status.light) tb_error("light flag still set after an insertion");
  run_us(40.0);
  $display("forced-CCM preload requests at the exit on current %0d, at the insertion %0d, at the exit after it %0d",
           current_exits, edges.event_requests[0] - events, edges.exit_requests[0] - exits);
  if (edges.exit_requests[0] - exits != 0)
    tb_error($sformatf("%0d forced-CCM preload requests at the exit after the insertion, expected none after its event request",
                       edges.exit_requests[0] - exits));
  if (ATR_EN && LIGHT_LOAD_EN && edges.event_requests[0] - events != 1)
    tb_error($sformatf("%0d forced-CCM preload requests at the insertion in light load, expected one",
                       edges.event_requests[0] - events));
  if (edges.regulate_starts[0] - starts != edges.regulate_due[0] - due)
    tb_error($sformatf("%0d start preloads after the insertion, the rule gives %0d",
                       edges.regulate_starts[0] - starts, edges.regulate_due[0] - due));
  check_regulation(2'b01, 10.0, 8.0, "after the insertion in light load");
endtask

// CURRENT BALANCE
// Thirteen members with twelve active leave phase 12 outside the mask, so
// its edge register carries no trim and shows the bare on-time.
real balance_start_us = 400.0;
real balance_window_us = 4.0;  // two periods

task automatic balance_case(string what, real temperature, int low_weight_phase);
  int unsigned weight[NUM_PHASES];
  int unsigned gain[NUM_PHASES];
  int measured[NUM_PHASES];
  longint errors[NUM_PHASES];
  longint error_sum = 0;
  real mean = 0.0;
  real share;
  real weight_total = 0.0;
  real worst = 0.0;
  real amps[NUM_PHASES];
  phase_mask_t active = 16'h0fff;
  int trim_sum = 0;
  int derate;
  int trim;
  rail_used = 2'b01;
  setup[0].phases = 16'h1fff;
  use_balance_ocp(0);
  bring_up();
  plant.set_mismatch(0, 0.2e-3, 0.10, 100.0e-9, 0.05);
  edges.forget(0);
  rail_timed[0] = 1'b0;
  strict_changes = 1'b0;

  // The window of the last timed sample counted its edges against the mask of
  // eight, so it must close before the loop mask grows to twelve.
  cycles(16);

  // twelve of the thirteen members; a count change after bring-up preloads
  // the compensator, which the edge checker no longer follows here
  setup[0].n_max = 12;
  update_checker_settings();
  wr(rail_reg(0, R_PHM_CTRL), (32'd12 << 8) | (32'd1 << 16) | (32'd16 << 24));
  commit(0);
  vt_value[1] = temperature;
  derate = (temperature > 100.0) ? 16 : 0;
  wr(REG_BAL_TEMP, 32'd800 | (32'(derate) << 16));
  for (int p = 0; p < NUM_PHASES; p++) begin
    weight[p] = (p == low_weight_phase) ? 96 : 128;
    gain[p]   = 512;
    if (p == low_weight_phase) wr(phase_reg(p, P_BAL), 32'(weight[p]) | (32'd512 << 16));
  end
  wr(REG_BAL_CTRL, 32'b1 | (32'd4 << 4) | (32'd64 << 16));
  plant.set_load(0, 600.0, 5.0);

  // averages over whole periods at 400 us after the end of reset
  while (ended_cycle() - reset_end_cycle < longint'((balance_start_us - balance_window_us) *
                                                    CYCLES_PER_US))
    @(posedge clk);
  plant.restart_averages();
  run_us(balance_window_us);
  for (int p = 0; p < NUM_PHASES; p++) begin
    amps[p] = plant.average_current(p);
    measured[p] = int'(amps[p] / 0.125);
    if (!active[p]) continue;
    mean += amps[p] / 12.0;
  end
  for (int p = 0; p < NUM_PHASES; p++) if (active[p]) weight_total += real'(weight[p]);
  for (int p = 0; p < NUM_PHASES; p++) begin
    automatic real deviation;
    if (!active[p]) continue;
    share = 12.0 * mean * real'(weight[p]) / weight_total;
    deviation = 100.0 * (amps[p] - share) / share;
    $display("%s: phase %0d %.2f A, share %.2f A, %.2f %%, DCR %.4f mOhm", what, p, amps[p], share,
             deviation, plant.dcr[p] * 1.0e3);
    if (deviation < 0.0) deviation = -deviation;
    if (deviation > worst) worst = deviation;
  end
  if (amps[12] > 0.5 || amps[12] < -0.5)
    tb_error($sformatf("inactive phase 12 carries %.2f A", amps[12]));

  // errors from the measured currents sum to zero for any weights
  for (int p = 0; p < NUM_PHASES; p++)
  weight[p] = vgv_model_pkg::bal_weight(weight[p], vgv_model_pkg::bal_derate(int'(temperature * 8.0), 800, derate));
  vgv_model_pkg::bal_errors(measured, gain, weight, active, errors);
  for (int p = 0; p < NUM_PHASES; p++) error_sum += errors[p];
  if (error_sum != 0) tb_error($sformatf("balance errors sum to %0d", error_sum));

  // trims seen in the edge registers: within the limit, near zero mean
  for (int p = 0; p < 12; p++) begin
    trim = int'(edge_probe[p]) - int'(edge_probe[12]);
    trim_sum += trim;
    if (trim > 64 || trim < -64) tb_error($sformatf("phase %0d trim %0d beyond 64", p, trim));
  end
  $display("%s: trims sum to %0d fine steps", what, trim_sum);
  if (trim_sum > 2 * 12 + 2 || trim_sum < -(2 * 12 + 2))
    tb_error($sformatf("trims sum to %0d fine steps", trim_sum));
  $display("MEASURE balance_spread %.2f %% bound 4", worst);
  if (worst > 4.0) tb_error($sformatf("%s: phase current %.2f %% off its share", what, worst));
endtask

task automatic test_bal_target();
  balance_case("balance", 40.0, -1);
endtask

task automatic test_bal_derate();
  balance_case("balance derated", 110.0, -1);
endtask

task automatic test_bal_weight();
  balance_case("balance with phase 5 at 0.75", 40.0, 5);
endtask

// REGISTRATION
`VGV_TEST(phm_slow_ramp)
`VGV_TEST(phm_fast_ramp)
`VGV_TEST(phm_range16)
`VGV_TEST(phm_range8x2)
`VGV_TEST(phm_drop_unload)
`VGV_TEST(phm_freq_add)
`VGV_TEST(phm_light)
`VGV_TEST(bal_target)
`VGV_TEST(bal_derate)
`VGV_TEST(bal_weight)
