// DEAD-TIME COMMITS IN CLOSED LOOP
// Both rails run with load while PWM_DEAD is committed at chosen points of the
// period. A commit reaches the units in the cycle after its wrap, and the gate
// judges a turn-on by the dead time of the cycle in which it decides it, which
// is the cycle before the pins show it.
typedef struct {
  longint from;  // first cycle of the setting at the units
  int     rise;
  int     fall;
} dead_setting_t;

dead_setting_t dead_log[NUM_RAILS][$];
bit dead_watch = 1'b0;
bit dead_band_on = 1'b0;  // every error sample inside the power-good band

// PIN RECORD PER PHASE
pwm_cmd_e dead_last_cmd[NUM_PHASES];
longint dead_off_time[NUM_PHASES];  // fine steps
pwm_cmd_e dead_off_side[NUM_PHASES];  // command before the turn-off
bit dead_off_known[NUM_PHASES];
bit dead_event[NUM_PHASES];  // transient event of the rail since the turn-off
longint dead_high_from[NUM_PHASES];  // cycle the high side turned on
longint dead_lead_seen[NUM_PHASES] = '{default: 0};  // last leading edge, LOW to TRI at fine 0

// RESULTS PER RAIL
longint dead_turn_ons[NUM_RAILS];
longint dead_exact[NUM_RAILS];
longint dead_across[NUM_RAILS];  // turn-ons decided over a change of setting
longint dead_first_cycle[NUM_RAILS];  // turn-ons shown in the first cycle of a setting
longint dead_spanned[NUM_RAILS];  // pulses high over a change of setting
longint dead_errors = 0;
int dead_worst_error[NUM_RAILS];  // mV, during the commits
logic [NUM_RAILS-1:0] dead_pgood_lost = '0;

function automatic int dead_rail_of(int phase);
  for (int r = 0; r < NUM_RAILS; r++) if (rail_used[r] && setup[r].phases[phase]) return r;
  return -1;
endfunction

function automatic dead_setting_t dead_in_force(int rail, longint cycle);
  for (int k = dead_log[rail].size() - 1; k >= 0; k--)
    if (dead_log[rail][k].from <= cycle) return dead_log[rail][k];
  return dead_log[rail][0];
endfunction

function automatic int dead_of(int rail, longint cycle, bit high_side);
  dead_setting_t s = dead_in_force(rail, cycle);
  return high_side ? s.rise : s.fall;
endfunction

// Turn-on time of a phase that turned off at the given time and is asked for the
// other side from then on, by the gate rule: in each cycle X from the one that
// shows the turn-off, need is the dead time of X less the fine steps from the
// turn-off to the end of X, and the first X with need below 32 turns the phase
// on at its end, with fine code need (0 if negative).
function automatic longint dead_expected_on(int rail, longint off_time, bit high_side);
  longint first = off_time / 32;
  for (longint x = first; x < first + 10; x++) begin
    automatic longint need = longint'(dead_of(rail, x, high_side)) - ((x + 1) * 32 - off_time);
    if (need <= 31) return (x + 1) * 32 + ((need > 0) ? need : 0);
  end
  return -1;
endfunction

function automatic bit dead_changes_between(int rail, longint first, longint last);
  foreach (dead_log[rail][k]) if (dead_log[rail][k].from > first && dead_log[rail][k].from <= last) return 1'b1;
  return 1'b0;
endfunction

function automatic void dead_flag(string message);
  dead_errors++;
  tb_error($sformatf("DEAD-COMMIT: %s", message));
endfunction

// PIN CHECK
always @(posedge clk) begin
  automatic longint now = ended_cycle();
  for (int p = 0; p < NUM_PHASES; p++) begin
    automatic int r = dead_rail_of(p);
    automatic pwm_cmd_e cmd = pwm_cmd[p];
    automatic longint at = now * 32 + longint'(pwm_fine[p]);
    if (!rst_n || r < 0) begin
      dead_last_cmd[p]  = PWM_TRI;
      dead_off_known[p] = 1'b0;
      continue;
    end
    if (atr_in_event[r]) dead_event[p] = 1'b1;
    if (cmd == dead_last_cmd[p]) continue;

    // turn-off
    if (cmd == PWM_TRI) begin
      if (dead_last_cmd[p] == PWM_LOW && pwm_fine[p] == '0) dead_lead_seen[p] = now - 1;
      if (dead_watch && dead_last_cmd[p] == PWM_HIGH && dead_changes_between(r, dead_high_from[p], now))
        dead_spanned[r]++;
      dead_off_time[p]  = at;
      dead_off_side[p]  = dead_last_cmd[p];
      dead_off_known[p] = 1'b1;
      dead_event[p]     = atr_in_event[r];
    end

    // turn-on against the dead time of the deciding cycle
    if (dead_last_cmd[p] == PWM_TRI && dead_watch && dead_off_known[p]) begin
      automatic bit high_side = cmd == PWM_HIGH;
      automatic int dead = dead_of(r, now - 1, high_side);
      automatic longint gap = at - dead_off_time[p];
      automatic bit opposite = dead_off_side[p] != cmd && dead_off_side[p] != PWM_TRI;
      dead_turn_ons[r]++;
      if (dead_changes_between(r, dead_off_time[p] / 32, now - 1)) dead_across[r]++;
      if (dead_in_force(r, now).from == now) begin
        dead_first_cycle[r]++;
        if (gap < dead_of(r, now, high_side))
          $display("dead_commit case: phase %0d %s side on in cycle %0d, %0d fine steps after the turn-off at %0d, dead time %0d decided in cycle %0d, %0d from cycle %0d",
                   p, high_side ? "high" : "low", now, gap, dead_off_time[p], dead, now - 1,
                   dead_of(r, now, high_side), now);
      end
      if (gap < dead)
        dead_flag($sformatf("phase %0d %s side on %0d fine steps after the turn-off at %0d, dead time %0d in force in cycle %0d",
                            p, high_side ? "high" : "low", gap, dead_off_time[p], dead, now - 1));

      // A turn-off that is a leading edge (LOW to TRI, fine 0) or a trailing edge
      // (HIGH to TRI) is followed by the other side as soon as the gate allows.
      if (opposite && !dead_event[p] && !atr_in_event[r] && gap < 10 * 32 &&
          (!high_side || dead_off_time[p] % 32 == 0)) begin
        automatic longint expected = dead_expected_on(r, dead_off_time[p], high_side);
        dead_exact[r]++;
        if (at != expected)
          dead_flag($sformatf("phase %0d %s side on at %0d, expected %0d after the turn-off at %0d (dead times %0d/%0d in cycle %0d)",
                              p, high_side ? "high" : "low", at, expected, dead_off_time[p],
                              dead_in_force(r, now - 1).rise, dead_in_force(r, now - 1).fall, now - 1));
      end
    end
    if (cmd == PWM_HIGH) dead_high_from[p] = now;
    dead_last_cmd[p] = cmd;
  end
end

// BAND AND POWER GOOD
always @(posedge clk)
  if (rst_n && dead_watch)
    for (int r = 0; r < NUM_RAILS; r++) begin
      if (!rail_used[r]) continue;
      if (!pgood[r] && !dead_pgood_lost[r]) begin
        dead_pgood_lost[r] = 1'b1;
        dead_flag($sformatf("rail %0d power good fell in cycle %0d", r, ended_cycle()));
      end
      if (dead_band_on && err_valid[r]) begin
        automatic int size = (int'(err_data[r]) < 0) ? -int'(err_data[r]) : int'(err_data[r]);
        if (size > dead_worst_error[r]) dead_worst_error[r] = size;
        if (size > pgood_band[r])
          dead_flag($sformatf("rail %0d error sample %0d mV outside the %0d mV band in cycle %0d",
                              r, int'(err_data[r]), pgood_band[r], ended_cycle()));
      end
    end

// STIMULUS
int unsigned dead_random_state = 1;

function automatic int dead_random(int low, int high);
  dead_random_state ^= dead_random_state << 13;
  dead_random_state ^= dead_random_state >> 17;
  dead_random_state ^= dead_random_state << 5;
  return low + int'(dead_random_state % 32'(high - low + 1));
endfunction

// The next dead time: a small step of 1 to 8, or a large one from half the
// rail's limit to the limit, up or down, inside 32 to 255.
function automatic int dead_next(int value, int largest);
  int size = (dead_random(0, 1) == 0) ? dead_random(1, 8) : dead_random(largest / 2, largest);
  int next = (dead_random(0, 1) == 0) ? value + size : value - size;
  if (next > 255) next = value - size;
  if (next < 32) next = value + size;
  if (next > 255) next = 255;
  return next;
endfunction

// The loop answers a dead_rise step with a ring of about 40 us, so the 5 mV
// window opens this long after the last commit of a group.
localparam real DEAD_SETTLE_US = 60.0;

// Largest step of dead_rise for a rail. A step of d fine steps moves the mean
// switch-node voltage by Vin d / (32 P), so the limit of P / 5 keeps that near
// 75 mV, which the loop holds inside the power-good band.
function automatic int dead_rise_largest(int rail);
  int largest = setup[rail].period / 5;
  return (largest > 223) ? 223 : largest;
endfunction

// Wrap cycles of a rail at the pins, from the first phase of the rail
function automatic longint dead_next_wrap(int rail, longint from);
  longint wrap = loop_wrap[rail];
  while (wrap < from) wrap += setup[rail].period;
  return wrap;
endfunction

longint dead_kinds[NUM_RAILS][5];  // commits by placement, as named below
string dead_kind_names[5] = '{"random", "at a wrap", "last for its wrap", "first for the next wrap",
                              "after a leading edge"};

// Each rail takes the five placements in a new random order every five commits,
// so every placement is hit however the draws fall.
int dead_order[NUM_RAILS][5];
int dead_order_next[NUM_RAILS];

function automatic int dead_placement(int rail);
  int kind;
  if (dead_order_next[rail] == 0)
    for (int k = 4; k > 0; k--) begin
      automatic int pick = dead_random(0, k);
      automatic int kept = dead_order[rail][k];
      dead_order[rail][k] = dead_order[rail][pick];
      dead_order[rail][pick] = kept;
    end
  kind = dead_order[rail][dead_order_next[rail]];
  dead_order_next[rail] = (dead_order_next[rail] + 1) % 5;
  return kind;
endfunction

task automatic dead_commit_one(int rail);
  int kind = dead_placement(rail);
  int period = setup[rail].period;
  int rise = dead_next(setup[rail].dead_rise, dead_rise_largest(rail));
  int fall = dead_next(setup[rail].dead_fall, 223);
  longint call;
  longint latency;
  longint target;
  longint done;
  longint wrap;
  logic [31:0] status;

  wait_not_pending(rail);
  if (loop_wrap[rail] < 0) begin
    tb_error($sformatf("rail %0d: no wrap seen at the pins", rail));
    return;
  end
  @(posedge clk);
  call = ended_cycle();
  wr(rail_reg(rail, R_PWM_DEAD), 32'(rise) | (32'(fall) << 8));
  latency = ended_cycle() - call;

  // completion cycle of the commit write
  wrap = dead_next_wrap(rail, ended_cycle() + latency + 4);
  case (kind)
    1: target = wrap;
    2: target = wrap + period - COMMIT_SETUP;
    3: target = wrap + period - COMMIT_SETUP + 1;
    4: begin
      automatic int phase = first_phase(rail) + dead_random(0, $countones(setup[rail].phases) - 1);
      target = dead_lead_seen[phase] + longint'(dead_random(1, 4));
      while (target < ended_cycle() + latency + 4) target += period;
    end
    default: target = ended_cycle() + latency + 4 + longint'(dead_random(0, period - 1));
  endcase
  // The completion cycle is the cycle with PREADY high, one before the bus
  // model returns.
  while (ended_cycle() < target - latency + 1) @(posedge clk);
  wr(rail_reg(rail, R_CMD), 32'b1 << CMD_COMMIT);
  done = pready_cycle;
  if (done != target)
    tb_error($sformatf("rail %0d: commit completed in cycle %0d, aimed at %0d", rail, done, target));
  dead_kinds[rail][kind]++;

  // the first wrap at least COMMIT_SETUP cycles after the write takes it
  wrap = dead_next_wrap(rail, done + COMMIT_SETUP);
  dead_log[rail].push_back('{wrap + 1, rise, fall});
  $display("rail %0d: dead times %0d/%0d to %0d/%0d, commit in cycle %0d (%s), wrap %0d", rail,
           setup[rail].dead_rise, setup[rail].dead_fall, rise, fall, done, dead_kind_names[kind], wrap);
  setup[rail].dead_rise = rise;
  setup[rail].dead_fall = fall;
  edges.expect_change(rail, edge_config(rail), done);
  rd(rail_reg(rail, R_STATUS), status);
  if (ended_cycle() < wrap && !status[STATUS_COMMIT_PENDING])
    tb_error($sformatf("rail %0d: COMMIT_PENDING clear in cycle %0d before the wrap %0d", rail,
                       ended_cycle(), wrap));

  // pin checker settings from the first turn-on the new setting decides
  while (ended_cycle() < wrap + 1) @(posedge clk);
  #1ps;

  // A new dead_rise moves every high-side turn-on, so the spacing at the pins
  // is not judged across the change.
  pins.hold_order(rail, setup[rail].period + 64);
  for (int p = 0; p < NUM_PHASES; p++)
    if (setup[rail].phases[p]) begin
      dead_rise[p] = rise;
      dead_fall[p] = fall;
    end
  rd(rail_reg(rail, R_STATUS), status);
  if (status[STATUS_COMMIT_PENDING])
    tb_error($sformatf("rail %0d: COMMIT_PENDING set after the wrap %0d", rail, wrap));
  while (ended_cycle() < wrap + 24) @(posedge clk);
  edges.change_done(rail);
  if ((loop_wrap[rail] - wrap) % period != 0)
    tb_error($sformatf("rail %0d: wrap expected in cycle %0d, last seen in %0d", rail, wrap,
                       loop_wrap[rail]));
endtask

task automatic dead_commits(int count);
  for (int k = 0; k < count; k++) begin
    automatic int rail = rail_used[1] ? dead_random(0, 1) : 0;
    dead_commit_one(rail);
    cycles(dead_random(0, int'(3.0 * CYCLES_PER_US)));
  end
endtask

task automatic test_dead_commit();
  int seed = 1;
  void'($value$plusargs("seed=%d", seed));
  $display("dead_commit seed %0d", seed);
  dead_random_state = 32'(seed) * 32'd2654435761 + 32'd1;
  if (dead_random_state == 0) dead_random_state = 1;

  // rail 0 at 2 MHz puts trailing edges and their low-side turn-ons near the
  // wrap; rail 1 has a period that is not a multiple of the sample spacing
  setup[0].period = 160;
  setup[1].period = 643;
  setup[1].dead_rise = 48;
  setup[1].dead_fall = 80;
  request_every_pulse = 1'b1;
  foreach (dead_kinds[r, k]) dead_kinds[r][k] = 0;
  foreach (dead_order[r, k]) dead_order[r][k] = k;
  foreach (dead_order_next[r]) dead_order_next[r] = 0;
  for (int r = 0; r < NUM_RAILS; r++) begin
    dead_turn_ons[r] = 0;
    dead_exact[r] = 0;
    dead_across[r] = 0;
    dead_first_cycle[r] = 0;
    dead_spanned[r] = 0;
    dead_worst_error[r] = 0;
  end
  bring_up();
  strict_changes = 1'b1;
  order_enable = rail_used;
  wr(REG_TLM_CFG, 32'd4 | (32'd1 << 4) | (32'd4 << 8));
  for (int r = 0; r < NUM_RAILS; r++) if (rail_used[r]) plant.set_load(r, r == 0 ? 40.0 : 30.0, 2.0);
  run_us(60.0);
  for (int r = 0; r < NUM_RAILS; r++) begin
    dead_log[r].delete();
    dead_log[r].push_back('{0, setup[r].dead_rise, setup[r].dead_fall});
  end
  dead_watch = 1'b1;
  dead_band_on = 1'b1;

  // commits at the base load
  dead_commits(24);
  run_us(DEAD_SETTLE_US);
  check_regulation(rail_used, 10.0, 5.0, "after the first commits");
  for (int r = 0; r < NUM_RAILS; r++) if (rail_used[r]) check_averages(r, 4, 1, 4, "first commits");

  // load step with commits through it; the step is outside the band check
  dead_band_on = 1'b0;
  for (int r = 0; r < NUM_RAILS; r++) if (rail_used[r]) plant.set_load(r, r == 0 ? 100.0 : 80.0, 1.0);
  dead_commits(8);
  run_us(20.0);
  dead_band_on = 1'b1;
  dead_commits(24);
  run_us(DEAD_SETTLE_US);
  check_regulation(rail_used, 10.0, 5.0, "after the load step");
  for (int r = 0; r < NUM_RAILS; r++) if (rail_used[r]) check_averages(r, 4, 1, 4, "after the step");
  dead_watch = 1'b0;

  // record
  for (int r = 0; r < NUM_RAILS; r++) begin
    if (!rail_used[r]) continue;
    $display("rail %0d: %0d turn-ons checked, %0d timed exactly, %0d decided across a commit, %0d in the first cycle of a setting, %0d pulses over a commit",
             r, dead_turn_ons[r], dead_exact[r], dead_across[r], dead_first_cycle[r], dead_spanned[r]);
    $display("rail %0d: worst error sample %0d mV while committing", r, dead_worst_error[r]);
    for (int k = 0; k < 5; k++) $display("rail %0d: %0d commits %s", r, dead_kinds[r][k], dead_kind_names[k]);
    for (int k = 1; k < 5; k++)
      if (dead_kinds[r][k] == 0) tb_error($sformatf("rail %0d: no commit %s", r, dead_kind_names[k]));
    if (dead_exact[r] == 0) tb_error($sformatf("rail %0d: no turn-on timed exactly", r));
  end
endtask

`VGV_TEST(dead_commit)
