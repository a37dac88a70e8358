// CURRENT SAMPLES OF CUT AND SHORT PULSES
// Each test places one pulse of rail 0 and checks its current request and
// conversion cycle against the mid-on trigger rule, and at the pins the
// interval that the stage sees.

// PIN AND REQUEST RECORD PER PHASE
longint sample_high_from[NUM_PHASES] = '{default: -1};  // fine steps, last high-side turn-on
longint sample_high_to[NUM_PHASES] = '{default: -1};  // fine steps, last high-side turn-off
fine_t sample_on_fine[NUM_PHASES];
pwm_cmd_e sample_last_cmd[NUM_PHASES] = '{default: PWM_TRI};
longint sample_requests[NUM_PHASES][$];  // cycles with a request accepted

always @(posedge clk) begin
  automatic longint now = ended_cycle();
  for (int p = 0; p < NUM_PHASES; p++) begin
    if (!rst_n) begin
      sample_last_cmd[p] = PWM_TRI;
      continue;
    end
    if (pwm_cmd[p] != sample_last_cmd[p]) begin
      if (pwm_cmd[p] == PWM_HIGH) begin
        sample_high_from[p] = now * 32 + longint'(pwm_fine[p]);
        sample_on_fine[p]   = pwm_fine[p];
      end
      if (sample_last_cmd[p] == PWM_HIGH) sample_high_to[p] = now * 32 + longint'(pwm_fine[p]);
    end
    sample_last_cmd[p] = pwm_cmd[p];
  end
  if (rst_n && iadc_req_valid && iadc_req_ready) sample_requests[iadc_req_chan].push_back(now);
end

function automatic int sample_requests_between(int phase, longint first, longint last);
  int count = 0;
  foreach (sample_requests[phase][k])
  if (sample_requests[phase][k] >= first && sample_requests[phase][k] <= last) count++;
  return count;
endfunction

function automatic longint sample_first_request(int phase, longint first);
  foreach (sample_requests[phase][k])
  if (sample_requests[phase][k] >= first) return sample_requests[phase][k];
  return -1;
endfunction

function automatic int phase_rail(int phase);
  for (int r = 0; r < NUM_RAILS; r++) if (rail_used[r] && setup[r].phases[phase]) return r;
  return 0;
endfunction

// First local count of a pulse that meets the trigger compare, with the edge
// register and turn-on delay held for the whole pulse
function automatic int sample_trigger_count(int edge_register, int rise);
  for (int c = 0; c < 64; c++) if (c * 64 + 160 >= edge_register + rise) return c;
  return -1;
endfunction

// Request of one pulse: exactly one, at the rising edge that ends cycle X + 2
// for a trigger in cycle X, between the leading edge and the next one
task automatic sample_check_request(int phase, longint lead, longint trigger);
  longint last = lead + longint'(setup[phase_rail(phase)].period) - 1;
  int count = sample_requests_between(phase, lead, last);
  longint at = sample_first_request(phase, lead);
  $display("phase %0d: %0d requests from the leading edge in cycle %0d, first in cycle %0d, trigger in cycle %0d",
           phase, count, lead, at, trigger);
  if (count != 1)
    tb_error($sformatf("phase %0d: %0d current requests for the pulse of cycle %0d", phase, count,
                       lead));
  if (at != trigger + 2)
    tb_error($sformatf("phase %0d: request accepted in cycle %0d, trigger in %0d wants %0d", phase,
                       at, trigger, trigger + 2));
endtask

// Settings shared by both tests: rail 0 alone at a low output, so that the
// pulses are a few cycles long at P = 640.
localparam int SAMPLE_UVP_LEVEL = 100;  // 50 mV

task automatic sample_rail_setup(int target);
  rail_used = 2'b01;
  setup[0].boot_target = target;
  prot_setup[0].uvp_level = SAMPLE_UVP_LEVEL;
endtask

// UNLOAD BLANK AFTER THE TRIGGER
// A pulse of phase 1 with its coarse edge 6 cycles after its leading edge L
// and a trigger at count 2 is blanked from L + 5, so it leaves HIGH at the
// modulator in L + 6, the cycle its edge register would have ended it in.
localparam int CUT_PHASE = 1;
localparam int CUT_TARGET = 228;  // 114 mV, edge registers near 218 at 20 A
localparam int CUT_EDGE = 218;
localparam real CUT_OFFSET_MV = -60.0;

task automatic test_sample_blank_cut();
  int period;
  int rise;
  int edge_register;
  int count;
  int twice;
  longint lead = -1;
  longint grid;
  longint trigger;
  longint blank_from = -1;
  longint high_from;
  longint high_to;
  int shift;
  bit placed = 1'b0;

  if (!ATR_EN) begin
    tb_error("the unload blank needs the transient engine");
    return;
  end
  sample_rail_setup(CUT_TARGET);
  atr_settings[0] = default_atr_setup();
  bring_up();
  plant.set_load(0, 20.0, 2.0);
  run_us(40.0);
  period = setup[0].period;
  rise = setup[0].dead_rise;

  // converter grid three cycles after each leading edge of the phase
  do @(posedge clk); while (!dut.pwm_if.lead[CUT_PHASE]);
  lead = ended_cycle();
  do @(posedge clk); while (!err_valid[0]);
  grid = ended_cycle();
  shift = int'((lead + 3 - grid) % 8);
  if (shift < 0) shift += 8;
  while (shift > 0) begin
    automatic int move = (shift > 4) ? 4 : shift;
    do @(posedge clk); while (!err_valid[0]);
    err_adc.sample_phase[0] = (err_adc.sample_phase[0] + move) % 8;
    shift -= move;
  end
  arm_atr(0);
  run_us(10.0);

  // the first pulse with the edge register of the case
  for (int k = 0; k < 200 && !placed; k++) begin
    do @(posedge clk); while (!dut.pwm_if.lead[CUT_PHASE]);
    lead = ended_cycle();
    @(posedge clk);
    edge_register = int'(edge_probe[CUT_PHASE]);
    count = sample_trigger_count(edge_register, rise);
    if (edge_register != CUT_EDGE || count != 2) continue;

    // The edge of sample L - 5 is written by L - 1, and the next one is
    // written after L + 6, so the edge holds for the whole pulse.
    err_adc.offset_mv[0] = CUT_OFFSET_MV;
    repeat (2) begin
      @(posedge clk);
      if (int'(edge_probe[CUT_PHASE]) != edge_register)
        tb_error($sformatf("phase %0d edge register moved to %0d in cycle %0d", CUT_PHASE,
                           edge_probe[CUT_PHASE], ended_cycle()));
    end
    if (!err_valid[0]) begin
      tb_error($sformatf("no sample in cycle %0d, three cycles after the leading edge", lead + 3));
      return;
    end
    err_adc.offset_mv[0] = 0.0;
    $display("phase %0d: leading edge %0d after %0d pulses, edge register %0d, unload sample in cycle %0d",
             CUT_PHASE, lead, k, edge_register, lead + 3);
    placed = 1'b1;
  end
  if (!placed) begin
    tb_error($sformatf("no pulse of phase %0d with edge register %0d", CUT_PHASE, CUT_EDGE));
    return;
  end
  trigger = lead + longint'(count);

  // blank, pins and request
  while (ended_cycle() < lead + 12) begin
    @(posedge clk);
    if (dut.atr_if.blank[0] && blank_from < 0) blank_from = ended_cycle();
    if (int'(edge_probe[CUT_PHASE]) != edge_register && ended_cycle() <= lead + 6)
      tb_error($sformatf("phase %0d edge register moved to %0d in cycle %0d", CUT_PHASE,
                         edge_probe[CUT_PHASE], ended_cycle()));
  end
  high_from = sample_high_from[CUT_PHASE];
  high_to = sample_high_to[CUT_PHASE];
  while (ended_cycle() < lead + period) @(posedge clk);

  twice = int'(2 * (trigger + 3) * 32 - (2 * (lead + 1) * 32 + edge_register + rise));
  $display("phase %0d: leading edge %0d, edge register %0d, trigger count %0d, blank from %0d",
           CUT_PHASE, lead, edge_register, count, blank_from);
  $display("phase %0d: high at the pins from %0d to %0d, centre of the uncut pulse %0d, sample %0d half fine steps from it",
           CUT_PHASE, high_from, high_to, (lead + 1) * 32 + (edge_register + rise) / 2, twice);
  if (atr_mon.last_entry[0] != lead + 3 || atr_mon.last_kind[0] != vgv_model_pkg::ATR_UNLOAD)
    tb_error($sformatf("no unload predicted for the sample of cycle %0d", lead + 3));
  if (blank_from != lead + 5)
    tb_error($sformatf("blank from cycle %0d, wanted %0d", blank_from, lead + 5));
  if (high_from != (lead + 1) * 32 + rise)
    tb_error($sformatf("phase %0d high side on at %0d, wanted %0d", CUT_PHASE, high_from,
                       (lead + 1) * 32 + rise));
  if (high_to != (lead + 7) * 32)
    tb_error($sformatf("phase %0d high side off at %0d, the blank wants %0d", CUT_PHASE, high_to,
                       (lead + 7) * 32));
  if (twice < -32 || twice >= 32)
    tb_error($sformatf("phase %0d: sample %0d half fine steps from the centre of the uncut pulse",
                       CUT_PHASE, twice));
  sample_check_request(CUT_PHASE, lead, trigger);

  run_us(30.0);
  check_atr_counters();
endtask

// DEAD-TIME COMMIT AT THE LEADING EDGE
// In a stop with min on 0, a PWM_DEAD commit raises dead_rise at the wrap W.
// Phase 0 leads in W + 1 and meets the compare there with the old dead_rise,
// and the gate turns it on with the new one.
localparam int COMMIT_PHASE = 0;
localparam int COMMIT_TARGET = 400;  // 0.2 V
localparam int COMMIT_SS_SLEW = 1;
localparam int COMMIT_RISE = 59;
localparam int COMMIT_EDGE_LOW = 106;  // edge register before the wrap
localparam int COMMIT_EDGE_HIGH = 116;

// Commit of dead_rise for a wrap, with the pin checker following from the
// cycle after it. Returns the leading edge and edge register of the phase in
// that cycle.
task automatic sample_commit_rise(int rise, longint wrap, output bit lead,
                                  output int edge_register);
  longint done;
  wr(rail_reg(0, R_PWM_DEAD), 32'(rise) | (32'(setup[0].dead_fall) << 8));
  wr(rail_reg(0, R_CMD), 32'b1 << CMD_COMMIT);
  done = pready_cycle;
  $display("stop: dead_rise %0d committed in cycle %0d for the wrap of cycle %0d", rise, done,
           wrap);
  if (wrap - done < COMMIT_SETUP)
    tb_error($sformatf("commit completed in cycle %0d, too late for the wrap %0d", done, wrap));
  while (ended_cycle() < wrap) @(posedge clk);
  if (!dut.stat_if.wrap[0]) tb_error($sformatf("rail 0 did not wrap in cycle %0d", wrap));
  if (int'(dut.cfg_if.pwm[0].dead_rise) != setup[0].dead_rise)
    tb_error($sformatf("dead_rise %0d in the wrap cycle, %0d before the commit",
                       dut.cfg_if.pwm[0].dead_rise, setup[0].dead_rise));
  @(posedge clk);
  lead = dut.pwm_if.lead[COMMIT_PHASE];
  edge_register = int'(edge_probe[COMMIT_PHASE]);
  if (int'(dut.cfg_if.pwm[0].dead_rise) != rise)
    tb_error($sformatf("dead_rise %0d in the cycle after the wrap, %0d committed",
                       dut.cfg_if.pwm[0].dead_rise, rise));
  #1ps;
  setup[0].dead_rise = rise;
  for (int p = 0; p < NUM_PHASES; p++) if (setup[0].phases[p]) dead_rise[p] = rise;
endtask

task automatic test_sample_dead_commit();
  int period;
  int old_rise;
  int edge_register;
  int count;
  int twice;
  bit held;
  bit led;
  int spare;
  longint wrap;
  longint lead;
  longint high_from;
  longint high_to;
  bit placed = 1'b0;

  sample_rail_setup(COMMIT_TARGET);
  setup[0].ss_slew = COMMIT_SS_SLEW;
  bring_up(400.0);
  plant.set_load(0, 10.0, 2.0);
  run_us(20.0);
  period = setup[0].period;
  old_rise = setup[0].dead_rise;

  // The case needs edge registers of at most 128, which min on 4 does not
  // allow, and after the commit the pulse at the pins is shorter than one
  // cycle, so the stop runs with min on 0. The start keeps min on 4, so that
  // none of its pulses is as short as 96 fine steps with its dead time.
  setup[0].min_on = 0;
  wr(rail_reg(0, R_PWM_MIN), 32'(setup[0].min_on) | (32'(setup[0].min_off) << 8));
  commit_tracked(0, 1'b0);
  run_us(10.0);
  edges.change_done(0);
  update_checker_settings();

  slew_code[0] = SLEW_MAX;
  disable_rail(0);
  while (dut.u_ref.state_q[0] != RAIL_STOP) @(posedge clk);

  // The period stays at P from reset, so rail 0 wraps at reset end + k P - 1.
  // The edge registers of a stop move by tens of fine steps between samples,
  // so a commit whose pulse misses the case is undone at the next wrap.
  wrap = reset_end_cycle + ((ended_cycle() - reset_end_cycle) / period + 1) * period - 1;
  while (!placed && dut.u_ref.state_q[0] == RAIL_STOP) begin
    wrap += period;
    while (ended_cycle() < wrap - 80) @(posedge clk);
    edge_register = int'(edge_probe[COMMIT_PHASE]);
    if (edge_register < COMMIT_EDGE_LOW || edge_register > COMMIT_EDGE_HIGH) continue;
    sample_commit_rise(COMMIT_RISE, wrap, led, edge_register);
    lead = wrap + 1;
    if (!led) begin
      tb_error($sformatf("phase %0d has no leading edge in cycle %0d", COMMIT_PHASE, lead));
      return;
    end

    // the edge register must hold until the pulse has ended at the pins
    held = 1'b1;
    while (ended_cycle() < lead + edge_register / 32) begin
      @(posedge clk);
      if (int'(edge_probe[COMMIT_PHASE]) != edge_register) held = 1'b0;
    end
    while (ended_cycle() < lead + edge_register / 32 + 4) @(posedge clk);
    count = sample_trigger_count(edge_register, old_rise);
    twice = int'(2 * (lead + 3) * 32 - (2 * (lead + 1) * 32 + edge_register + COMMIT_RISE));
    $display("phase %0d: leading edge %0d, edge register %0d, %s in the pulse, trigger count %0d",
             COMMIT_PHASE, lead, edge_register, held ? string'("held") : string'("moved"), count);
    placed = held && count == 0 && twice < -32;
    if (!placed) begin
      wrap += period;
      sample_commit_rise(old_rise, wrap, led, spare);
    end
  end
  if (!placed) begin
    tb_error("the stop ended before a pulse of the case");
    return;
  end
  high_from = sample_high_from[COMMIT_PHASE];
  high_to = sample_high_to[COMMIT_PHASE];
  while (ended_cycle() < lead + period) @(posedge clk);

  // The compare of the leading-edge cycle takes dead_rise of the wrap cycle,
  // and the note puts such a sample outside the half-cycle bound.
  $display("phase %0d: high at the pins from %0d (fine %0d) to %0d, centre %0d, sample %0d half fine steps from it",
           COMMIT_PHASE, high_from, sample_on_fine[COMMIT_PHASE], high_to,
           (lead + 1) * 32 + (edge_register + COMMIT_RISE) / 2, twice);
  if (high_from != (lead + 1) * 32 + COMMIT_RISE)
    tb_error($sformatf("phase %0d high side on at %0d, wanted %0d", COMMIT_PHASE, high_from,
                       (lead + 1) * 32 + COMMIT_RISE));
  if (high_to != (lead + 1) * 32 + edge_register)
    tb_error($sformatf("phase %0d high side off at %0d, wanted %0d", COMMIT_PHASE, high_to,
                       (lead + 1) * 32 + edge_register));
  sample_check_request(COMMIT_PHASE, lead, lead);
endtask

`VGV_TEST(sample_blank_cut)
`VGV_TEST(sample_dead_commit)
