// PROTECTION SETTINGS
typedef struct {
  int ovp_level;
  int uvp_level;
  int ocp_level;
  int cbc_count;
  int tocp_level;
  int pgood_band;
  bit latch_off;
  bit ovp_low;
  int retries;
  int hiccup_time;
} prot_setup_t;

prot_setup_t prot_setup[NUM_RAILS];
int pgood_band[NUM_RAILS] = '{default: 50};
bit faults_expected = 1'b0;  // a test that injects faults sets it
longint alert_seen = 0;

function automatic prot_setup_t default_prot_setup();
  prot_setup_t s;
  s.ovp_level = 2200;  // 1.1 V, above every target the tests use
  s.uvp_level = 1200;
  s.ocp_level = 480;
  s.cbc_count = 4;
  s.tocp_level = 6400;
  s.pgood_band = 50;
  s.latch_off = 1'b0;
  s.ovp_low = 1'b0;
  s.retries = 3;
  s.hiccup_time = 1250;
  return s;
endfunction

initial for (int r = 0; r < NUM_RAILS; r++) prot_setup[r] = default_prot_setup();

// The monitors take the new levels here, which is right only when a commit
// follows at once.
// Balance runs start with the spread uncorrected, so a phase passes the 60 A
// reset level for a while at 600 A over 12 phases; they use 100 A per phase.
task automatic use_balance_ocp(int rail);
  prot_setup[rail].ocp_level  = 800;
  prot_setup[rail].tocp_level = 12800;
endtask

task automatic program_prot_shadows(int rail);
  prot_setup_t s = prot_setup[rail];
  wr(rail_reg(rail, R_PROT_VOLT), 32'(s.ovp_level) | (32'(s.uvp_level) << 16));
  wr(rail_reg(rail, R_PROT_OCP), 32'(s.ocp_level) | (32'(s.cbc_count) << 16));
  wr(rail_reg(rail, R_PROT_TOCP), 32'(s.tocp_level) | (32'(s.pgood_band) << 16));
  wr(rail_reg(rail, R_PROT_RESP),
     32'(s.latch_off) | (32'(s.ovp_low) << 1) | (32'(s.retries) << 4) |
     (32'(s.hiccup_time) << 16));
  ovp_level[rail]  = s.ovp_level;
  ovp_low[rail]    = s.ovp_low;
  pgood_band[rail] = s.pgood_band;
endtask

task automatic program_prot(int rail);
  program_prot_shadows(rail);
  commit(rail);
endtask

// POWER GOOD AND ALERT AT THE PINS
// Each accepted sample reaches the power-good state at n+2. A sample that makes the run of
// consecutive samples outside the band longer than FILTER must leave pgood low at n+2,
// whatever else happened to the rail, because only an in-band sample starts a new
// qualification. The filter does not act while pgood is low, so pgood may rise at t only
// if the accepted sample of cycle t - 2 - 256 DELAY and every accepted sample after it up
// to t - 2 were in the band. The bench counts runs from the port, so a rail taken down in
// between only lowers the design's count.
localparam int PGOOD_RECORD = 4096;  // accepted samples kept per rail

int pgood_delay[NUM_RAILS] = '{default: 4};
int pgood_filter[NUM_RAILS] = '{default: 400};
logic [NUM_RAILS-1:0] pgood_before = '0;
longint pgood_errors = 0;
longint pgood_last_accept[NUM_RAILS] = '{default: -100};
int pgood_out_run[NUM_RAILS] = '{default: 0};
longint pgood_sample_cycle[NUM_RAILS][$];  // accepted samples, port cycle
int pgood_sample_run[NUM_RAILS][$];  // and the out-of-band run they end, 0 in the band

function automatic bit pgood_in_band(int rail, err_t err);
  return int'(err) >= -pgood_band[rail] && int'(err) <= pgood_band[rail];
endfunction

// Accepted samples of port cycles n to last, all in the band
function automatic bit pgood_rise_allowed(int rail, longint n, longint last);
  int size = pgood_sample_cycle[rail].size();
  for (int k = size - 1; k >= 0; k--) begin
    if (pgood_sample_cycle[rail][k] > last) continue;
    if (pgood_sample_cycle[rail][k] < n) return 1'b0;
    if (pgood_sample_run[rail][k] != 0) return 1'b0;
    if (pgood_sample_cycle[rail][k] == n) return 1'b1;
  end
  return 1'b0;
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    pgood_before = '0;
    for (int r = 0; r < NUM_RAILS; r++) begin
      pgood_last_accept[r] = -100;
      pgood_out_run[r] = 0;
      pgood_sample_cycle[r].delete();
      pgood_sample_run[r].delete();
    end
  end else begin
    automatic longint now = ended_cycle();
    for (int r = 0; r < NUM_RAILS; r++) begin
      // sample of cycle now - 2 against pgood of this cycle
      if (pgood[r] && pgood_sample_cycle[r].size() != 0 &&
          pgood_sample_cycle[r][$] == now - 2 && pgood_sample_run[r][$] > pgood_filter[r]) begin
        pgood_errors++;
        tb_error($sformatf("pgood[%0d] high two cycles after %0d samples outside %0d mV, filter %0d",
                           r, pgood_sample_run[r][$], pgood_band[r], pgood_filter[r]));
      end
      if (pgood[r] && !pgood_before[r]) begin
        automatic longint qualifying = now - 2 - 256 * longint'(pgood_delay[r]);
        if (!pgood_rise_allowed(r, qualifying, now - 2)) begin
          pgood_errors++;
          tb_error($sformatf(
                   "pgood[%0d] rose without in-band samples from %0d to %0d (delay %0d)", r,
                   qualifying, now - 2, pgood_delay[r]));
        end
      end

      // samples accepted by the front end
      if (err_valid[r] && now - pgood_last_accept[r] >= 8) begin
        pgood_last_accept[r] = now;
        pgood_out_run[r] = pgood_in_band(r, err_data[r]) ? 0 : pgood_out_run[r] + 1;
        pgood_sample_cycle[r].push_back(now);
        pgood_sample_run[r].push_back(pgood_out_run[r]);
        if (pgood_sample_cycle[r].size() > PGOOD_RECORD) begin
          void'(pgood_sample_cycle[r].pop_front());
          void'(pgood_sample_run[r].pop_front());
        end
      end
    end
    if (alert_oe && !faults_expected && alert_seen == 0)
      tb_error("alert_oe asserted in a test that injects no fault");
    if (alert_oe) alert_seen++;
    pgood_before = pgood;
  end
end

// CUT PULSES
// A pulse cut by a stage flag must not start again before the phase's next
// scheduled leading edge, normally one period after the cut pulse began.
// After a table apply that edge is at the phase's new offset in the new
// period, so an earlier restart is accepted only once every other phase of the
// rail that fired in the period before the cut has turned on again, as it does
// in one period of the order. A forced turn-on is never such an edge, so no
// cut phase may turn on while an insertion event of its rail runs, and the
// period is counted from the last turn-on outside an event. A phase cut inside
// one event may be forced by a later one, because a shed phase has no schedule
// and its cut ends with its forced pulse.
localparam int CUT_SETTLE = 4;  // cycles from a restart to its judgement

longint lead_time[NUM_PHASES] = '{default: -1};
longint flag_cycle[NUM_PHASES] = '{default: -100};  // last cycle with the pin high
longint cut_lead[NUM_PHASES] = '{default: -1};
longint restart_at[NUM_PHASES] = '{default: -1};
bit restart_forced[NUM_PHASES] = '{default: 1'b0};  // restart inside an insertion event
longint cut_event[NUM_PHASES] = '{default: -1};  // entry of the event that held the cut
longint restart_event[NUM_PHASES] = '{default: -1};
phase_mask_t cut_others[NUM_PHASES];
pwm_cmd_e cut_last[NUM_PHASES] = '{default: PWM_TRI};
int cut_period[NUM_PHASES] = '{default: 640};
longint cuts_checked = 0;
longint insert_seen[NUM_RAILS] = '{default: -1000};  // last cycle inside an insertion

// Forced turn-ons can show at the pins a few cycles after the event has ended.
localparam int INSERT_TAIL = 16;

function automatic bit inserting(int rail);
  return atr_in_event[rail] && atr_mon.last_kind[rail] == vgv_model_pkg::ATR_INSERT;
endfunction

function automatic int rail_of_phase(int phase);
  return (rail_used[1] && setup[1].phases[phase]) ? 1 : 0;
endfunction

always @(posedge clk) begin
  automatic longint now = ended_cycle() * 32;
  for (int r = 0; r < NUM_RAILS; r++) if (inserting(r)) insert_seen[r] = ended_cycle();
  for (int p = 0; p < NUM_PHASES; p++) begin
    if (!rst_n) begin
      lead_time[p]  = -1;
      cut_lead[p]   = -1;
      restart_at[p] = -1;
    end else if (pwm_cmd[p] != cut_last[p]) begin
      automatic longint at = now + longint'(pwm_fine[p]);
      if (cut_last[p] == PWM_HIGH && ended_cycle() - flag_cycle[p] <= 4 && restart_at[p] < 0) begin
        cut_lead[p]   = lead_time[p];
        cut_event[p]  = inserting(rail_of_phase(p)) ? atr_mon.last_entry[rail_of_phase(p)] : -1;
        cut_others[p] = '0;
        for (int q = 0; q < NUM_PHASES; q++)
        if (q != p && rail_of_phase(q) == rail_of_phase(p) && setup[rail_of_phase(p)].phases[q] &&
            lead_time[q] >= 0 && lead_time[q] > lead_time[p] - 32 * longint'(cut_period[p]))
          cut_others[p][q] = 1'b1;
      end
      if (pwm_cmd[p] == PWM_HIGH) begin
        automatic int rail = rail_of_phase(p);
        if (cut_lead[p] >= 0 && restart_at[p] < 0) begin
          restart_at[p] = at;
          restart_forced[p] = inserting(rail);
          restart_event[p] = atr_mon.last_entry[rail];
        end
        if (ended_cycle() > insert_seen[rail] + INSERT_TAIL) lead_time[p] = at;
      end
    end
    if (stage_fault[p]) flag_cycle[p] = ended_cycle();
    cut_last[p] = pwm_cmd[p];
  end

  // judge each restart a few cycles after it shows
  for (int p = 0; p < NUM_PHASES; p++) begin
    if (!rst_n || restart_at[p] < 0 || now < restart_at[p] + 32 * CUT_SETTLE) continue;
    cuts_checked++;
    if (restart_forced[p] && cut_event[p] >= 0 && restart_event[p] != cut_event[p]) begin
      // forced again by a later event
    end else if (restart_forced[p]) begin
      tb_error($sformatf(
               "phase %0d turned on again during an insertion event %0d fine steps after its cut pulse began",
               p,
               restart_at[p] - cut_lead[p]
               ));
    end else if (restart_at[p] < cut_lead[p] + 32 * longint'(cut_period[p]) - 64) begin
      automatic phase_mask_t missing = '0;
      for (int q = 0; q < NUM_PHASES; q++)
      if (cut_others[p][q] && lead_time[q] <= cut_lead[p]) missing[q] = 1'b1;
      if (cut_others[p] == '0 || missing != '0)
        tb_error($sformatf(
                 "phase %0d turned on again %0d fine steps after its cut pulse began, phases 0x%04x not yet",
                 p,
                 restart_at[p] - cut_lead[p],
                 missing
                 ));
    end
    cut_lead[p]   = -1;
    restart_at[p] = -1;
  end
end

// HELPERS
task automatic wait_command(int phase, pwm_cmd_e command, int limit_cycles, output bit seen);
  seen = 1'b0;
  repeat (limit_cycles) begin
    @(posedge clk);
    if (pwm_cmd[phase] == command) begin
      seen = 1'b1;
      return;
    end
  end
endtask

task automatic wait_pgood(int rail, real timeout_us, output bit seen);
  longint limit = ended_cycle() + longint'(timeout_us * CYCLES_PER_US);
  seen = 1'b0;
  while (ended_cycle() < limit) begin
    @(posedge clk);
    if (pgood[rail]) begin
      seen = 1'b1;
      return;
    end
  end
endtask

task automatic read_prot_stat(int rail, output logic [31:0] stat);
  rd(rail_reg(rail, R_PROT_STAT), stat);
endtask

task automatic expect_prot_stat(int rail, int cause, bit latched, int flag_code, string what);
  logic [31:0] stat;
  read_prot_stat(rail, stat);
  if (int'(stat[3:0]) != cause || stat[4] != latched ||
      (flag_code > 0 && !stat[16+flag_code-1]))
    tb_error($sformatf(
             "%s: rail %0d PROT_STAT 0x%08x, expected cause %0d latched %0d flag %0d",
             what,
             rail,
             stat,
             cause,
             latched,
             flag_code
             ));
endtask

// Takes the loop checkers off a rail whose run is about to be cut.
task automatic release_loop_checks(int rail);
  edges.forget(rail);
  rail_timed[rail] = 1'b0;
  strict_changes = 1'b0;
  order_enable[rail] = 1'b0;
  slew_code[rail] = SLEW_MAX;  // pre-bias tracking while the rail is down
endtask

task automatic clear_faults(int rail);
  wr(rail_reg(rail, R_CMD), 32'b1 << CMD_FAULT_CLEAR);
endtask

// Pops the log and compares every entry with the expected cause and rail.
task automatic expect_log(int causes[$], int rails[$], string what);
  logic [31:0] count, low, high;
  rd(REG_LOG_COUNT, count);
  if (int'(count[4:0]) != causes.size())
    tb_error($sformatf("%s: LOG_COUNT %0d, expected %0d entries", what, count[4:0], causes.size()));
  foreach (causes[k]) begin
    rd(REG_LOG_LO, low);
    rd(REG_LOG_HI, high);
    if (int'(low[3:0]) != causes[k] || int'(low[8]) != rails[k])
      tb_error($sformatf(
               "%s: log entry %0d cause %0d rail %0d, expected cause %0d rail %0d",
               what,
               k,
               low[3:0],
               low[8],
               causes[k],
               rails[k]
               ));
    if ({high, low[31:16]} == 48'd0) tb_error($sformatf("%s: log entry %0d has no time stamp", what, k));
    wr(REG_CMD, 32'b10);
  end
  rd(REG_LOG_COUNT, count);
  if (count[4:0] != 5'd0) tb_error($sformatf("%s: %0d log entries left after the pops", what, count[4:0]));
endtask

// STAGE FLAG ON EVERY PHASE IN MID ON-TIME
task automatic test_prot_stage_each();
  bit seen;
  logic [31:0] data;
  faults_expected = 1'b0;
  bring_up();
  strict_changes = 1'b1;
  order_enable   = rail_used;
  for (int r = 0; r < NUM_RAILS; r++) plant.set_load(r, rail_used[r] ? 60.0 : 0.0, 1.0);
  run_us(40.0);
  wr(REG_STAGE_SEEN, 32'hffff);
  for (int p = 0; p < NUM_PHASES; p++) cut_period[p] = setup[(setup[1].phases[p] && rail_used[1]) ? 1 : 0].period;

  for (int r = 0; r < NUM_RAILS; r++) begin
    if (!rail_used[r]) continue;
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (!active_mask[r][p]) continue;
      exempt[p] = 1'b1;
      wait_command(p, PWM_HIGH, 2 * setup[r].period, seen);
      if (!seen) begin
        tb_error($sformatf("phase %0d never went high", p));
        continue;
      end
      cycles(3);
      stage.pulse_fault(p, 3);
      cycles(3 * setup[r].period);
      exempt[p] = 1'b0;
    end
  end
  if (cuts_checked == 0) tb_error("no cut pulse was followed to its next leading edge");
  rd(REG_STAGE_SEEN, data);
  if (data[15:0] != (active_mask[0] | active_mask[1]))
    tb_error($sformatf("STAGE_SEEN 0x%04x, expected 0x%04x", data[15:0], active_mask[0] | active_mask[1]));
  if (alert_oe) tb_error("single cut pulses raised the alert");
  check_regulation(rail_used, 10.0, 6.0, "after the cut pulses");
  for (int r = 0; r < NUM_RAILS; r++)
    if (rail_used[r] && !pgood[r]) tb_error($sformatf("pgood[%0d] low in regulation", r));

  // every flag at once, and one on a phase that no rail uses
  exempt = '1;
  for (int p = 0; p < NUM_PHASES; p++) stage.set_fault(p, 1'b1);
  cycles(6);
  for (int p = 0; p < NUM_PHASES; p++) stage.set_fault(p, 1'b0);
  cycles(2 * setup[0].period);
  exempt = '0;
  $display("cut pulses followed to their next leading edge: %0d", cuts_checked);
endtask

// OVER-VOLTAGE ON EACH RAIL, BOTH SAFE STATES
task automatic ovp_event(int rail, bit full_scale, bit low_side);
  bit seen;
  logic [31:0] stat;
  int low_phases = 0;
  prot_setup[rail].ovp_level = 1800;
  prot_setup[rail].ovp_low = low_side;
  prot_setup[rail].retries = 3;
  release_loop_checks(rail);
  faults_expected = 1'b1;
  exempt |= setup[rail].phases;

  prot_setup[rail].hiccup_time = low_side ? 8 : 40;
  program_prot(rail);
  if (full_scale) err_adc.offset_mv[rail] = -400.0;
  else plant.cap_voltage[rail] = real'(dac_code[rail]) * 0.5e-3 + 0.150;
  cycles(16);
  err_adc.offset_mv[rail] = 0.0;
  if (pgood[rail]) tb_error($sformatf("pgood[%0d] high after an over-voltage", rail));
  if (!alert_oe) tb_error("alert_oe not asserted after an over-voltage");
  for (int p = 0; p < NUM_PHASES; p++) begin
    if (!setup[rail].phases[p]) continue;
    if (pwm_cmd[p] == PWM_HIGH) tb_error($sformatf("phase %0d high after an over-voltage", p));
    if (pwm_cmd[p] == PWM_LOW) low_phases++;
  end
  if (low_side && low_phases == 0) tb_error("no phase on the low side with OVP_LOW set");
  if (!low_side && low_phases != 0) tb_error($sformatf("%0d phases LOW with OVP_LOW clear", low_phases));
  expect_prot_stat(rail, int'(FAULT_OVP), 1'b0, int'(FAULT_OVP), "over-voltage");

  // hiccup, then a normal restart
  wait_pgood(rail, 300.0, seen);
  if (!seen) tb_error($sformatf("rail %0d did not come back after the hiccup", rail));
  read_prot_stat(rail, stat);
  if (stat[11:8] != 4'd0) tb_error($sformatf("retry count %0d after pgood rose", stat[11:8]));
  clear_faults(rail);
  cycles(4);
  if (alert_oe) tb_error("alert_oe still asserted after the fault clear");
  expect_prot_stat(rail, 0, 1'b0, 0, "after the fault clear");
  expect_log('{int'(FAULT_OVP)}, '{rail}, "over-voltage");
  exempt &= ~setup[rail].phases;
endtask

task automatic test_prot_ovp();
  bring_up();
  order_enable = rail_used;
  for (int r = 0; r < NUM_RAILS; r++) plant.set_load(r, rail_used[r] ? 30.0 : 0.0, 1.0);
  run_us(30.0);
  for (int r = 0; r < NUM_RAILS; r++) begin
    if (!rail_used[r]) continue;
    ovp_event(r, 1'b0, 1'b0);
    run_us(20.0);
    ovp_event(r, 1'b1, 1'b0);
    run_us(20.0);
    ovp_event(r, 1'b1, 1'b1);
    run_us(20.0);
  end
  check_regulation(rail_used, 10.0, 6.0, "after the over-voltage restarts");
endtask

// RAIL ORDERING END TO END
task automatic test_prot_sequence();
  int state;
  logic [31:0] status;
  longint pgood_rise = -1;
  longint start_cycle;
  longint first_move = -1;
  int delay = 2;  // 512 cycles
  bit seen;
  if (!RAIL1_EN) begin
    tb_error("rail ordering needs rail 1");
    return;
  end
  configure_plant();
  update_checker_settings();
  apply_reset(20);
  assign_phases();
  wr(rail_reg(1, R_REF_SEQ), 32'(delay) | (32'b1 << 16));
  for (int r = 0; r < NUM_RAILS; r++) begin
    program_rail(r);
    load_bank(r, 1, coefficients);
    wr(rail_reg(r, R_CMD), (32'b1 << CMD_COMMIT) | (32'b1 << CMD_SWAP));
    bank_active[r] = 1'b1;
  end
  for (int r = 0; r < NUM_RAILS; r++) wait_not_pending(r);

  // rail 1 alone waits, and a disable takes it back to off
  wait_vin_known();
  wr(rail_reg(1, R_CTRL), 32'b1);
  for (int k = 0; k < 8; k++) begin
    cycles(100);
    read_state(1, state, status);
    if (state != int'(RAIL_WAIT)) tb_error($sformatf("rail 1 in state %0d, expected wait", state));
  end
  wr(rail_reg(1, R_CTRL), 32'b0);
  cycles(8);
  read_state(1, state, status);
  if (state != int'(RAIL_OFF)) tb_error($sformatf("rail 1 in state %0d after the disable in wait", state));

  // both enabled: rail 1 starts the delay after rail 0 power good
  wr(rail_reg(1, R_CTRL), 32'b1);
  for (int r = 0; r < NUM_RAILS; r++) slew_code[r] = SLEW_MAX;
  wr(rail_reg(0, R_CTRL), 32'b1);
  fork
    begin
      wait_pgood(0, 300.0, seen);
      pgood_rise = ended_cycle();
    end
    begin
      automatic ref_t start_value = vref_probe[1];
      while (first_move < 0 && ended_cycle() < 400 * 320) begin
        @(posedge clk);
        if (vref_probe[1] != start_value) first_move = ended_cycle();
        for (int p = 0; p < NUM_PHASES; p++)
          if (setup[1].phases[p] && pwm_cmd[p] != PWM_TRI && pgood_rise < 0)
            tb_error($sformatf("rail 1 phase %0d switches before rail 0 power good", p));
      end
    end
  join
  if (pgood_rise < 0) tb_error("rail 0 power good never rose");
  else begin
    start_cycle = pgood_rise + 256 * delay + 1;
    $display("rail 0 pgood at %0d, rail 1 reference moves at %0d, soft start due at %0d",
             pgood_rise, first_move, start_cycle);
    if (first_move < start_cycle || first_move > start_cycle + 2 * SAMPLE_DIV)
      tb_error($sformatf("rail 1 reference first moved at %0d, soft start due at %0d", first_move,
                         start_cycle));
  end
  wait_regulate(1, 300.0);

  // stop: rail 1 reaches off before rail 0 leaves regulation
  // An unloaded output ends its stop at the falling-ramp pause, so off is
  // taken from the state and not from a reference of 0.
  begin
    automatic ref_t rail0_held = vref_probe[0];
    automatic bit rail1_off = 1'b0;
    automatic bit rail0_off = 1'b0;
    protection.stopping = '1;
    wr(rail_reg(0, R_CTRL), 32'b0);
    for (int k = 0; k < 200 * 320 && !(rail1_off && rail0_off); k++) begin
      @(posedge clk);
      if (dut.u_ref.state_q[1] == RAIL_OFF) rail1_off = 1'b1;
      if (rail1_off && dut.u_ref.state_q[0] == RAIL_OFF) rail0_off = 1'b1;
      if (!rail1_off && vref_probe[0] != rail0_held)
        tb_error("rail 0 reference moved before rail 1 had stopped");
    end
    if (!rail1_off) tb_error("rail 1 did not stop after rail 0 was disabled");
    if (!rail0_off) tb_error("rail 0 did not stop after rail 1");
  end
endtask

// SHORT ON THE OUTPUT
// The short is a resistance, so the load follows the output voltage.
real short_ohms[NUM_RAILS] = '{default: 0.0};

always @(posedge clk)
  for (int r = 0; r < NUM_RAILS; r++)
    if (short_ohms[r] > 0.0) plant.set_load(r, (vout[r] > 0.0) ? vout[r] / short_ohms[r] : 0.0);

task automatic short_rail(int rail, real ohms, real base_amps);
  short_ohms[rail] = ohms;
  if (ohms == 0.0) plant.set_load(rail, base_amps);
endtask

// Counts the shutdowns of a rail at the pins: every phase of the rail TRI
// for a whole hiccup off time ends one attempt.
task automatic wait_shutdown(int rail, real timeout_us, output bit seen);
  longint limit = ended_cycle() + longint'(timeout_us * CYCLES_PER_US);
  logic [31:0] status;
  seen = 1'b0;
  while (ended_cycle() < limit) begin
    cycles(64);
    rd(rail_reg(rail, R_STATUS), status);
    if (status[2:0] == 3'(RAIL_FAULT)) begin
      seen = 1'b1;
      return;
    end
  end
endtask

// RETRIES INTO A SHORT
// Every shutdown of the watched rail is recorded from its decision cycle d,
// the first cycle with shutdown high, and held to the cycles of the protection
// note (Responses, Retry into a fault): a hiccup releases at d+T+1, the rail
// is off at d+T+2 and in soft start with run high at R = d+T+3, the phases
// stay TRI and pgood low from d+1 until the release, and a shutdown latches
// exactly when the retry count is at or above retries. A phase result above
// ocp_level, or a rail sum above tocp_level, at the port in cycle m of a
// running rail must have taken the rail down by m+5 or m+7.
typedef struct {
  longint decision;
  longint released;  // first cycle with shutdown low again, -1 while held
  longint restart;  // R, -1 before it
  int count;  // retry count of the rule in cycle d
  bit latch;
  bit regulating;  // ss_done in cycle d-1, so UVP could decide
  longint flag_seen[NUM_PHASES];  // last cycle with the stage pin high, at d
} shutdown_record_t;

int retry_rail = -1;  // rail under watch, -1 for none
shutdown_record_t retry_records[$];
int retry_logged = 0;  // records already compared with the log
int retry_count = 0;
longint retry_clear_cycle = -1;  // last fault clear issued by the test
longint retry_over_phase = -1;  // port cycle of an open phase result above ocp_level
longint retry_over_rail = -1;  // the same for the rail sum
int retry_current[NUM_PHASES];
bit ocp_results[longint];  // port cycles of phase results above ocp_level
int ocp_phase[longint];
bit tocp_results[longint];
longint cycle_zero = -1;  // bench cycle of cycle 0 after reset, the time stamp origin
bit reset_last = 1'b1;
bit shutdown_last = 1'b0;
bit retry_ss_done_last = 1'b0;
bit retry_pgood_last = 1'b0;

function automatic int off_cycles(int rail);
  return ((prot_setup[rail].hiccup_time == 0) ? 1 : prot_setup[rail].hiccup_time) * 256;
endfunction

always @(posedge clk) begin
  automatic longint now = ended_cycle();
  if (rst_n && reset_last) cycle_zero = now;
  reset_last = !rst_n;
  if (rst_n && retry_rail >= 0) begin
    automatic int r = retry_rail;
    automatic int off = off_cycles(r);
    automatic bit shut = dut.safe_if.shutdown[r];
    automatic bit run = dut.rail_if.run[r];
    automatic rail_state_e state = dut.rail_if.state[r];

    // decisions and releases
    if (shut && !shutdown_last) begin
      automatic shutdown_record_t record;
      record.decision = now;
      record.released = -1;
      record.restart = -1;
      record.count = retry_count;
      record.latch = prot_setup[r].retries != 0 && retry_count >= prot_setup[r].retries;
      record.regulating = retry_ss_done_last;
      record.flag_seen = flag_cycle;
      retry_records.push_back(record);
      for (int p = 0; p < NUM_PHASES; p++) if (setup[r].phases[p]) retry_current[p] = 0;
      retry_over_phase = -1;
      retry_over_rail = -1;
    end
    if (!shut && shutdown_last && retry_records.size() > 0) begin
      automatic int k = retry_records.size() - 1;
      retry_records[k].released = now;
      if (retry_records[k].latch) begin
        if (retry_clear_cycle < retry_records[k].decision)
          tb_error($sformatf("rail %0d latched at cycle %0d released at %0d without a fault clear",
                             r, retry_records[k].decision, now));
      end else begin
        if (now != retry_records[k].decision + off + 1)
          tb_error($sformatf("rail %0d hiccup from d = %0d released at d+%0d, not d+%0d", r,
                             retry_records[k].decision, now - retry_records[k].decision, off + 1));
        if (retry_clear_cycle < retry_records[k].decision)
          retry_count = (prot_setup[r].retries == 0 && retry_count == 15) ? 15 : retry_count + 1;
      end
    end

    // restart after a hiccup
    if (retry_records.size() > 0 && !retry_records[$].latch && retry_records[$].released >= 0 &&
        retry_records[$].restart < 0) begin
      automatic longint d = retry_records[$].decision;
      if (now == d + off + 2 && state != RAIL_OFF)
        tb_error($sformatf("rail %0d in state %s at d+T+2 after the hiccup from %0d, not off", r,
                           state.name(), d));
      if (now == d + off + 3) begin
        automatic real highest = 0.0;
        if (state != RAIL_SOFTSTART || !run)
          tb_error($sformatf("rail %0d in state %s, run %0d at d+T+3 after the hiccup from %0d", r,
                             state.name(), run, d));
        retry_records[$].restart = now;
        for (int p = 0; p < NUM_PHASES; p++)
        if (setup[r].phases[p] && phase_current[p] > highest) highest = phase_current[p];
        $display("rail %0d restart %0d at cycle %0d: highest phase current %.1f A", r,
                 retry_records.size(), now - cycle_zero, highest);
      end
    end

    // safe state and power good through every off time and latch
    if (shutdown_last) begin
      for (int p = 0; p < NUM_PHASES; p++)
      if (setup[r].phases[p] && pwm_cmd[p] != PWM_TRI)
        tb_error($sformatf("phase %0d %s in cycle %0d of the shutdown from %0d", p,
                           pwm_cmd[p].name(), now - retry_records[$].decision,
                           retry_records[$].decision));
      if (pgood[r]) tb_error($sformatf("pgood[%0d] high in a shutdown", r));
    end
    if (pgood[r] && !retry_pgood_last) retry_count = 0;

    // averaged and total OCP from the results of a running rail
    if (retry_over_phase >= 0 && now >= retry_over_phase + 5 && !shut) begin
      tb_error($sformatf("rail %0d running at m+%0d after a phase result over ocp_level at m = %0d",
                         r, now - retry_over_phase, retry_over_phase));
      retry_over_phase = -1;
    end
    if (retry_over_rail >= 0 && now >= retry_over_rail + 7 && !shut) begin
      tb_error($sformatf("rail %0d running at m+%0d after a rail sum over tocp_level at m = %0d", r,
                         now - retry_over_rail, retry_over_rail));
      retry_over_rail = -1;
    end
    if (iadc_rsp_valid && setup[r].phases[int'(iadc_rsp_chan)] && run && !shut) begin
      automatic int p = int'(iadc_rsp_chan);
      automatic int sum = 0;
      retry_current[p] = traced_trim(p, int'(iadc_rsp_data));
      for (int q = 0; q < NUM_PHASES; q++) if (setup[r].phases[q]) sum += retry_current[q];
      if (retry_current[p] > prot_setup[r].ocp_level) begin
        ocp_results[now] = 1'b1;
        ocp_phase[now] = p;
        // The protection monitor numbers its cycles from the first clock edge,
        // one above ended_cycle(), so the decision m+5 is passed as now + 6.
        if (retry_over_phase < 0) begin
          retry_over_phase = now;
          protection.watch("over-current after a retry", prot_phases[r], now + 6, 1);
        end
      end
      if (sum > prot_setup[r].tocp_level) begin
        tocp_results[now] = 1'b1;
        if (retry_over_rail < 0) retry_over_rail = now;
      end
    end
    shutdown_last = shut;
  end else begin
    shutdown_last = 1'b0;
  end
  retry_ss_done_last = (retry_rail >= 0) && dut.rail_if.ss_done[retry_rail];
  retry_pgood_last = (retry_rail >= 0) && pgood[retry_rail];
end

task automatic retry_watch(int rail);
  retry_records.delete();
  ocp_results.delete();
  ocp_phase.delete();
  tocp_results.delete();
  retry_logged = 0;
  retry_count = 0;  // the rail has had power good
  retry_over_phase = -1;
  retry_over_rail = -1;
  retry_current = '{default: 0};
  retry_rail = rail;
endtask

// Marked before the write, because the release can come before the write
// task returns.
task automatic retry_clear(int rail);
  retry_clear_cycle = ended_cycle();
  retry_count = 0;
  clear_faults(rail);
endtask

task automatic wait_retry_shutdowns(int count, real timeout_us, output bit seen);
  longint limit = ended_cycle() + longint'(timeout_us * CYCLES_PER_US);
  while (retry_records.size() < count && ended_cycle() < limit) @(posedge clk);
  seen = retry_records.size() >= count;
endtask

function automatic bit retry_latched();
  return retry_records.size() > 0 && retry_records[$].latch && retry_records[$].released < 0;
endfunction

// Every new record against its log entry: the time stamp is d, the cause is
// one that an input decides in d, and stat (PROT_STAT read after the last
// shutdown) shows its cause and the flag of every cause. The entries are
// popped.
task automatic retry_check_log(int rail, logic [31:0] stat, string what);
  logic [31:0] count, low, high;
  int records = retry_records.size() - retry_logged;
  rd(REG_LOG_COUNT, count);
  if (int'(count[4:0]) != ((records > 16) ? 16 : records) ||
      int'(count[31:16]) != ((records > 16) ? records - 16 : 0))
    tb_error($sformatf("%s: LOG_COUNT 0x%08x for %0d shutdowns", what, count, records));
  for (int k = retry_logged; k < retry_records.size() && k < retry_logged + 16; k++) begin
    automatic shutdown_record_t record = retry_records[k];
    automatic longint stamp;
    automatic int cause;
    automatic int phase;
    automatic bit explained;
    rd(REG_LOG_LO, low);
    rd(REG_LOG_HI, high);
    wr(REG_CMD, 32'b10);
    stamp = longint'({high, low[31:16]});
    cause = int'(low[3:0]);
    phase = int'(low[7:4]);
    $display("%s: shutdown %0d at %0d, cause %0d phase %0d, count %0d%s", what, k + 1,
             record.decision - cycle_zero, cause, phase, record.count, record.latch ? ", latched" : "");
    if (stamp != record.decision - cycle_zero || int'(low[8]) != rail)
      tb_error($sformatf("%s: log entry %0d rail %0d time %0d, shutdown of rail %0d decided at %0d",
                         what, k + 1, low[8], stamp, rail, record.decision - cycle_zero));
    case (cause)
      int'(FAULT_OCP):
      explained = ocp_results.exists(record.decision - 5) && ocp_phase[record.decision - 5] == phase;
      int'(FAULT_TOCP): explained = tocp_results.exists(record.decision - 7) && phase == 0;
      int'(FAULT_CBC):
      explained = record.flag_seen[phase] >= record.decision -
          longint'(prot_setup[rail].cbc_count + 1) * longint'(setup[rail].period);
      int'(FAULT_UVP): explained = record.regulating && phase == 0;
      default: explained = 1'b0;
    endcase
    if (!explained)
      tb_error($sformatf("%s: shutdown %0d, cause %0d phase %0d, has no input that decides it in %0d",
                         what, k + 1, cause, phase, record.decision - cycle_zero));
    if (!stat[16+cause-1])
      tb_error($sformatf("%s: PROT_STAT 0x%08x without the flag of cause %0d", what, stat, cause));
    if (k == retry_records.size() - 1 && int'(stat[3:0]) != cause)
      tb_error($sformatf("%s: PROT_STAT 0x%08x, the last shutdown has cause %0d", what, stat, cause));
  end
  retry_logged = retry_records.size();
endtask

task automatic short_case(int rail, bit clears);
  bit seen;
  logic [31:0] stat;
  prot_setup[rail].hiccup_time = 8;
  prot_setup[rail].retries = clears ? 3 : 2;
  program_prot(rail);
  for (int p = 0; p < NUM_PHASES; p++) if (setup[rail].phases[p]) stage.limit_amps[p] = 90.0;
  release_loop_checks(rail);
  slew_from_state[rail] = 1'b1;
  faults_expected = 1'b1;
  exempt |= setup[rail].phases;
  protection.uvp_level[rail] = prot_setup[rail].uvp_level;
  protection.uvp_armed[rail] = 1'b1;
  retry_watch(rail);

  // the short trips the regulating rail, and the first retry runs into it
  short_rail(rail, 0.2e-3, 0.0);
  wait_retry_shutdowns(1, 20.0, seen);
  if (!seen) tb_error($sformatf("rail %0d did not shut down into the short", rail));
  protection.uvp_armed[rail] = 1'b0;
  wait_retry_shutdowns(2, 60.0, seen);
  if (!seen) tb_error($sformatf("rail %0d restarted into the short without a fault", rail));

  if (clears) begin
    // Removed in the off time after the first retry. Each later restart meets
    // the current that the short left, and may trip on it until the count
    // reaches retries.
    short_rail(rail, 0.0, 20.0);
    do @(posedge clk);
    while (!pgood[rail] && !retry_latched() && ended_cycle() < retry_records[$].decision + 400 * 320);
    read_prot_stat(rail, stat);
    $display("short on rail %0d cleared: %0d shutdowns, PROT_STAT 0x%08x", rail,
             retry_records.size(), stat);
    if (retry_latched()) begin
      if (!stat[4] || int'(stat[11:8]) != prot_setup[rail].retries)
        tb_error($sformatf("rail %0d latched by the rule, PROT_STAT 0x%08x", rail, stat));
      retry_check_log(rail, stat, "restarts after the short");
      retry_clear(rail);
    end
    wait_pgood(rail, 300.0, seen);
    if (!seen) tb_error($sformatf("rail %0d did not come back after the short cleared", rail));
    read_prot_stat(rail, stat);
    if (stat[11:8] != 4'd0 || stat[4])
      tb_error($sformatf("PROT_STAT 0x%08x after the restart", stat));
    retry_check_log(rail, stat, "short cleared");
    run_us(40.0);
    check_regulation(2'b01 << rail, 10.0, 6.0, "after the short cleared");
  end else begin
    // the retries run out and the rail latches until the fault clear
    while (!retry_latched() && retry_records.size() <= prot_setup[rail].retries + 1 &&
           ended_cycle() < retry_records[$].decision + 100 * 320)
      @(posedge clk);
    cycles(8);
    read_prot_stat(rail, stat);
    $display("short on rail %0d: %0d shutdowns, PROT_STAT 0x%08x", rail, retry_records.size(), stat);
    if (!stat[4] || int'(stat[11:8]) != prot_setup[rail].retries)
      tb_error($sformatf("rail %0d PROT_STAT 0x%08x after the retries, %0d programmed", rail, stat,
                         prot_setup[rail].retries));
    if (retry_records.size() != prot_setup[rail].retries + 1)
      tb_error($sformatf("latched after %0d shutdowns, %0d retries programmed", retry_records.size(),
                         prot_setup[rail].retries));
    retry_check_log(rail, stat, "short held");
    run_us(40.0);
    short_rail(rail, 0.0, 20.0);
    run_us(10.0);
    read_prot_stat(rail, stat);
    if (!stat[4]) tb_error("latch released without a fault clear");
    retry_clear(rail);
    wait_pgood(rail, 300.0, seen);
    if (!seen) tb_error($sformatf("rail %0d did not restart after the fault clear", rail));
    read_prot_stat(rail, stat);
    retry_check_log(rail, stat, "after the fault clear");
  end
  for (int p = 0; p < NUM_PHASES; p++) stage.limit_amps[p] = 0.0;
  retry_clear(rail);
  retry_rail = -1;
  slew_from_state[rail] = 1'b0;
  slew_code[rail] = SLEW_MAX;
  exempt &= ~setup[rail].phases;
endtask

task automatic test_prot_short();
  bring_up();
  order_enable = rail_used;
  for (int r = 0; r < NUM_RAILS; r++) plant.set_load(r, rail_used[r] ? 20.0 : 0.0, 1.0);
  run_us(30.0);
  short_case(0, 1'b1);
  run_us(20.0);
  short_case(rail_used[1] ? 1 : 0, 1'b0);
  run_us(40.0);
  check_regulation(rail_used, 10.0, 6.0, "after both shorts");
endtask

// OVER-TEMPERATURE AND INPUT UNDER-VOLTAGE
// The Vin and temperature results are trimmed to the raw code here, so a
// result at the port decides at n+5.
bit [1:0] global_watch = '0;  // temperature, Vin
int otp_level = 1000;
int uvlo_off = 900;

always @(posedge clk)
  if (rst_n && vt_rsp_valid) begin
    automatic bit temp = vt_rsp_chan;
    automatic bit past = temp ? $signed(vt_rsp_data) >= otp_level : int'(vt_rsp_data) < uvlo_off;
    if (global_watch[temp] && past) begin
      protection.watch(temp ? "over-temperature" : "input under-voltage",
                       prot_phases[0] | prot_phases[1], ended_cycle() + 5, 3);
      global_watch[temp] = 1'b0;
    end
  end

task automatic global_case(bit temperature);
  bit seen;
  logic [31:0] stat;
  int code = temperature ? int'(FAULT_OTP) : int'(FAULT_UVLO);
  longint pgood_rise[NUM_RAILS];
  faults_expected = 1'b1;
  for (int r = 0; r < NUM_RAILS; r++) if (rail_used[r]) release_loop_checks(r);
  exempt = '1;
  global_watch[temperature] = 1'b1;
  if (temperature) vt_value[1] = 130.0;
  else vt_value[0] = 8.5;
  run_us(15.0);
  if (global_watch[temperature]) tb_error("the global fault was never seen at the ADC port");
  for (int r = 0; r < NUM_RAILS; r++) begin
    if (!rail_used[r]) continue;
    if (pgood[r]) tb_error($sformatf("pgood[%0d] high during the global fault", r));
    expect_prot_stat(r, code, 1'b0, code, temperature ? "over-temperature" : "input under-voltage");
  end
  if (!alert_oe) tb_error("alert_oe low during the global fault");
  run_us(20.0);
  for (int p = 0; p < NUM_PHASES; p++)
    if (pwm_cmd[p] != PWM_TRI) tb_error($sformatf("phase %0d switches during the global fault", p));

  // release: rail 0 first, rail 1 after its power good and the delay
  if (temperature) vt_value[1] = 100.0;
  else vt_value[0] = 12.0;
  for (int r = 0; r < NUM_RAILS; r++) pgood_rise[r] = -1;
  fork
    begin
      bit up;
      wait_pgood(0, 400.0, up);
      if (up) pgood_rise[0] = ended_cycle();
      else tb_error("rail 0 did not return after the global fault");
    end
    if (rail_used[1]) begin
      bit up;
      wait_pgood(1, 400.0, up);
      if (up) pgood_rise[1] = ended_cycle();
      else tb_error("rail 1 did not return after the global fault");
    end
  join
  if (rail_used[1] && pgood_rise[0] >= 0 && pgood_rise[1] >= 0 &&
      pgood_rise[1] < pgood_rise[0] + 256)
    tb_error($sformatf("rail 1 power good at %0d, rail 0 at %0d with a 256-cycle delay",
                       pgood_rise[1], pgood_rise[0]));
  begin
    automatic int causes[$];
    automatic int rails[$];
    for (int r = 0; r < NUM_RAILS; r++)
      if (rail_used[r]) begin
        causes.push_back(code);
        rails.push_back(r);
      end
    expect_log(causes, rails, temperature ? "over-temperature" : "input under-voltage");
  end
  for (int r = 0; r < NUM_RAILS; r++) if (rail_used[r]) clear_faults(r);
  cycles(4);
  if (alert_oe) tb_error("alert_oe still asserted after the fault clears");
  exempt = '0;
endtask

task automatic test_prot_global_order();
  bring_up();
  order_enable = rail_used;
  for (int r = 0; r < NUM_RAILS; r++) plant.set_load(r, rail_used[r] ? 30.0 : 0.0, 1.0);
  wr(REG_AFE_VT, 32'd320);
  if (rail_used[1]) begin
    wr(rail_reg(1, R_REF_SEQ), 32'd1 | (32'b1 << 16));
    commit(1);
  end
  run_us(30.0);
  global_case(1'b1);
  run_us(20.0);
  global_case(1'b0);
  run_us(30.0);
  check_regulation(rail_used, 10.0, 6.0, "after the global faults");
endtask

// STATUS UNDER RANDOM FAULTS
// A rail that a random fault has taken down reads STATUS without RUN during
// its hiccup off time. A stopped rail is accepted only in fault, or in off on
// its way back, and only with a cause in PROT_STAT. The address is drawn as
// in the random traffic test, so the stimulus is the same.
task automatic read_fault_status(int rail);
  logic [11:0] rail_status[5] = '{R_STATUS, R_COMP_STAT, R_PHM_STAT, R_AFE_STAT, R_DAC};
  logic [11:0] address;
  logic [31:0] data;
  logic [31:0] stat;
  bit error;
  address = ($urandom_range(0, 4) == 0) ? REG_AFE_STAT :
      rail_reg(rail, rail_status[$urandom_range(0, 4)]);
  apb.read_status(address, data, error);
  if (error) tb_error($sformatf("status read of 0x%03x refused", address));
  if (address != rail_reg(rail, R_STATUS) || data[STATUS_RUN]) return;
  read_prot_stat(rail, stat);
  if (!(data[2:0] inside {3'(RAIL_FAULT), 3'(RAIL_OFF)}) || stat[3:0] == 4'd0)
    tb_error($sformatf("rail %0d STATUS 0x%08x without RUN, PROT_STAT 0x%08x", rail, data, stat));
endtask

// RANDOM FAULT SET AND RELEASE UNDER TRAFFIC
// Stage flags come and go on random phases while loads, targets and reads
// run, with the dead-time checker on; rail faults come from over-voltage
// samples and shorts, and every shutdown ends in a restart.
task automatic test_prot_random();
  int seed;
  int flags_set = 0;
  int rail_faults = 0;
  bit [31:0] fingerprint = 0;  // fingerprint of the drawn kinds and rails
  longint stop_cycle;
  bit seen;
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  process::self().srandom(seed);
  $display("prot_random seed %0d", seed);
  load_random_sets();
  bring_up();
  use_backpressure();
  order_enable = rail_used;
  for (int r = 0; r < NUM_RAILS; r++) begin
    if (!rail_used[r]) continue;
    prot_setup[r].hiccup_time = 4;
    prot_setup[r].retries = 0;
    prot_setup[r].cbc_count = 3;
    prot_setup[r].ovp_level = 1800;
    prot_setup[r].ovp_low = 1'($urandom_range(0, 1));
    program_prot(r);
    release_loop_checks(r);
    plant.set_load(r, 40.0, 1.0);
  end
  faults_expected = 1'b1;
  exempt = '1;
  run_us(20.0);
  stop_cycle = ended_cycle() + 320 * 250;
  while (ended_cycle() < stop_cycle) begin
    automatic int rail = (rail_used[1] && $urandom_range(0, 1) == 1) ? 1 : 0;
    automatic int kind = $urandom_range(0, 9);
    fingerprint = (fingerprint * 33) ^ 32'(kind * 2 + rail);
    case (kind)
      0, 1, 2, 3: begin
        automatic int phase = $urandom_range(0, NUM_PHASES - 1);
        fork
          stage.pulse_fault(phase, $urandom_range(1, 400));
        join_none
        flags_set++;
      end
      4: plant.set_load(rail, real'($urandom_range(0, 120)), 1.0);
      5: wr(rail_reg(rail, R_TARGET), 32'($urandom_range(1400, 1700)));
      6: begin
        err_adc.offset_mv[rail] = -400.0;
        cycles(20);
        err_adc.offset_mv[rail] = 0.0;
        rail_faults++;
      end
      7: read_fault_status(rail);
      default: cycles($urandom_range(50, 800));
    endcase
    cycles($urandom_range(16, 600));
  end
  wait fork;
  for (int p = 0; p < NUM_PHASES; p++) stage.set_fault(p, 1'b0);
  for (int r = 0; r < NUM_RAILS; r++) begin
    if (!rail_used[r]) continue;
    plant.set_load(r, 30.0, 1.0);
    wr(rail_reg(r, R_TARGET), 32'd1600);
    clear_faults(r);
  end
  for (int r = 0; r < NUM_RAILS; r++) begin
    if (!rail_used[r]) continue;
    wait_pgood(r, 400.0, seen);
    if (!seen) tb_error($sformatf("rail %0d did not return after the random faults", r));
  end
  exempt = '0;
  $display("random faults: seed %0d, %0d stage flags, %0d over-voltage samples, fingerprint %08x",
           seed, flags_set, rail_faults, fingerprint);
  run_us(40.0);
  check_regulation(rail_used, 10.0, 6.0, "after the random faults");
endtask

// FAULTS UNDER LOAD STEPS, A TRANSIENT EVENT, A PHASE ADD AND A BANK SWAP
task automatic stage_flag_in_pulse(int phase, int length);
  bit seen;
  wait_command(phase, PWM_HIGH, 4 * 1067, seen);
  if (!seen) tb_error($sformatf("phase %0d never went high", phase));
  cycles(2);
  stage.pulse_fault(phase, length);
endtask

task automatic test_prot_during();
  logic [31:0] data;
  coefficients_t spare = '{ki: 10, b0: 24000, b1: -23925, a1: 63992, a2: 0};
  bit seen;
  bring_up();
  release_loop_checks(0);
  exempt = '1;
  faults_expected = 1'b1;

  // load steps with flags on rail 0 in every pulse of the step
  plant.set_load(0, 20.0, 1.0);
  run_us(30.0);
  plant.set_load(0, 140.0, 0.2);
  for (int p = 0; p < 4; p++) stage_flag_in_pulse(p, 3);
  plant.set_load(0, 10.0, 0.2);
  for (int p = 4; p < 8; p++) stage_flag_in_pulse(p, 3);
  run_us(30.0);

  // a transient event: a fast insertion with a flag at its start
  if (ATR_EN) begin
    wr(rail_reg(0, R_ATR_CTRL), 32'h0000_0A01);
    commit(0);
  end
  plant.set_load(0, 250.0, 0.05);
  stage_flag_in_pulse(1, 6);
  run_us(20.0);
  if (ATR_EN) begin
    rd(rail_reg(0, R_ATR_STAT), data);
    if (data[7:0] == 8'd0) tb_error("no transient event happened at the insertion");
  end
  plant.set_load(0, 30.0, 0.05);
  stage_flag_in_pulse(2, 6);
  run_us(30.0);

  // a phase add: automatic phase count with the load rising through the level
  // Automatic mode takes the set for one to eight phases, the balance gains
  // and the N_MIN of the phase balance note, as a user would program them,
  // because the eight-phase set has negative phase margin at two phases. The
  // set is swapped in here, since at eight phases without the engine it lets
  // the 250 A insertion above trip averaged OCP.
  load_bank(0, bank_active[0] ? 0 : 1, range_coefficients(0, 8));
  bank_active[0] = !bank_active[0];
  ramp_user_start();
  wr(rail_reg(0, R_PHM_LEVEL), 32'd160 | (32'd80 << 16));
  wr(rail_reg(0, R_PHM_CTRL), 32'b1 | (32'd8 << 8) | (32'(ramp_n_min(150.0 / 20.0)) << 16) |
     (32'd4 << 24));
  commit(0, 1'b1);
  plant.set_load(0, 10.0, 1.0);
  run_us(60.0);
  rd(rail_reg(0, R_PHM_STAT), data);
  plant.set_load(0, 160.0, 20.0);
  for (int k = 0; k < 6; k++) begin
    stage_flag_in_pulse(k % 2, 4);
    run_us(3.0);
  end
  run_us(30.0);
  begin
    logic [31:0] after;
    rd(rail_reg(0, R_PHM_STAT), after);
    if (after[23:16] == data[23:16]) tb_error("no phase was added while the flags ran");
  end

  // a bank swap with a flag in the pulse that straddles the wrap
  load_bank(0, bank_active[0] ? 0 : 1, spare);
  bank_active[0] = !bank_active[0];
  fork
    commit(0, 1'b1);
    stage_flag_in_pulse(0, 4);
  join
  run_us(30.0);
  exempt = '0;
  rd(rail_reg(0, R_PROT_STAT), data);
  $display("PROT_STAT rail 0 after the cases: 0x%08x", data);
  check_regulation(2'b01, 10.0, 8.0, "after the faults during activity");
  clear_faults(0);
endtask

`VGV_TEST(prot_stage_each)
`VGV_TEST(prot_ovp)
`VGV_TEST(prot_sequence)
`VGV_TEST(prot_short)
`VGV_TEST(prot_global_order)
`VGV_TEST(prot_random)
`VGV_TEST(prot_during)
