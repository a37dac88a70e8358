module tb_comp #(
    parameter bit RAIL1_EN = 1'b1,
    parameter bit ATR_EN = 1'b1,
    parameter bit LIGHT_LOAD_EN = 1'b1,
    parameter bit I2C_EN = 1'b1
);
  import vgv_pkg::*;
  import vgv_model_pkg::*;

  localparam int unsigned WATCHDOG = 600000;
  localparam int unsigned MAX_REPORTS = 4;
  localparam int unsigned QUIET = 12;  // cycles around a configuration change

  typedef enum int {
    SPACING_COINCIDENT,
    SPACING_RANDOM,
    SPACING_OFF
  } spacing_e;

  // One sample between its stage A and its on-time
  typedef struct {
    logic        busy;
    longint      port;
    longint      stage_a;
    err_t        err;
    coef_bank_t  bank;
    frame_mode_e mode;
    duty_t       duty;
    pwm_cfg_t    pwm;
    comp_cfg_t   limits;
    logic        sends;
    logic        settle;
  } flight_t;

  // Latest sample that sent an on-time, redone at a new period on apply
  typedef struct {
    logic        valid;
    comp_state_t state;
    err_t        err;
    coef_bank_t  bank;
    pwm_cfg_t    pwm;
  } latest_t;

  // CLOCK, RESET, WATCHDOG
  logic   clk = 1'b0;
  logic   rst_n;
  longint cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  // INTERFACES AND DUT
  vgv_sample_if sample_if ();
  vgv_ontime_if ontime_if ();
  vgv_table_if table_if ();
  vgv_atr_if atr_if ();
  vgv_preload_if preload_if ();
  vgv_cfg_if cfg_if ();
  vgv_stat_if stat_if ();
  vgv_rail_if rail_if ();

  vgv_comp #(
      .RAIL1_EN(RAIL1_EN)
  ) u_comp (
      .clk(clk),
      .rst_n(rst_n),
      .sample_if(sample_if),
      .ontime_if(ontime_if),
      .table_if(table_if),
      .atr_if(atr_if),
      .preload_if(preload_if),
      .cfg_if(cfg_if),
      .stat_if(stat_if),
      .rail_if(rail_if)
  );

  // TESTBENCH STATE
  int unsigned errors = 0;
  string phase_name = "start";
  int unsigned reports[string];

  spacing_e spacing = SPACING_OFF;
  longint next_sample[NUM_RAILS];
  logic hold_samples[NUM_RAILS];
  longint last_stage_a[NUM_RAILS];
  longint last_valid[NUM_RAILS];
  logic last_collided[NUM_RAILS];
  int err_style = 0;

  comp_state_t model[NUM_RAILS];
  flight_t flight[NUM_RAILS];
  latest_t latest[NUM_RAILS];
  logic preload_pending[NUM_RAILS];
  logic handback_due[NUM_RAILS];  // an event has ended and no frame has started since
  longint event_end[NUM_RAILS];
  logic preload_use[NUM_RAILS];
  duty_t preload_duty[NUM_RAILS];
  logic preload_phm[NUM_RAILS];  // the pending preload came from the phase manager

  // Modulator side: period counters and the table handshake
  coarse_t period_now[NUM_RAILS];
  int unsigned count[NUM_RAILS];
  logic table_req[NUM_RAILS];
  coarse_t table_period[NUM_RAILS];
  coarse_t table_period_last[NUM_RAILS];  // table period of the previous cycle
  longint period_stable_from[NUM_RAILS];
  longint req_since[NUM_RAILS];
  logic apply_now[NUM_RAILS];
  logic req_last[NUM_RAILS];
  logic swap_pending[NUM_RAILS];
  logic run_now[NUM_RAILS];
  logic atr_now[NUM_RAILS];
  logic atr_last[NUM_RAILS];  // active in the previous cycle
  logic atr_rise_at_swap[NUM_RAILS];

  // Expected on-time strobes
  logic expect_valid[NUM_RAILS];
  time_t expect_ontime[NUM_RAILS];
  time_t expect_next[NUM_RAILS];
  logic check_next[NUM_RAILS];
  logic expect_hi[NUM_RAILS];
  logic expect_lo[NUM_RAILS];
  duty_t expect_duty[NUM_RAILS];
  logic expect_bound[NUM_RAILS];
  longint stat_check_at[NUM_RAILS];
  logic stat_seen[NUM_RAILS];

  // Coverage counters
  int unsigned sent = 0;
  int unsigned collisions = 0;
  int unsigned hits_hi = 0;
  int unsigned hits_zero = 0;
  int unsigned hits_skip = 0;
  int unsigned hits_hold = 0;
  int unsigned hits_bound = 0;
  int unsigned hits_sat = 0;
  int unsigned hits_keep = 0;
  int unsigned keeps_ignored = 0;  // KEEP requests made in an event
  int unsigned keeps_dropped = 0;  // pending KEEPs that met an event
  int unsigned keeps_before_handback = 0;  // KEEP requests after an event, before its first frame
  int unsigned keeps_at_handback = 0;  // KEEP requests in the cycle of that frame
  int unsigned keeps_after_handback = 0;  // KEEP requests taken within 40 cycles of an event end
  int unsigned duties_ignored = 0;  // phase-manager DUTY requests in the first event cycle
  int unsigned duties_dropped = 0;  // pending phase-manager DUTYs at the start of an event
  int unsigned starts_at_rise = 0;  // start preloads pending at the start of an event
  int unsigned hits_duty = 0;
  int unsigned starts_taken = 0;
  int unsigned starts_with_phm = 0;
  int unsigned starts_lost = 0;  // requested while run was low
  int unsigned hits_frozen = 0;
  int unsigned hits_frozen_duty = 0;
  int unsigned hits_start_hold = 0;
  int unsigned applies = 0;
  int unsigned swaps = 0;
  int unsigned swap_with_atr = 0;
  int unsigned apply_in_flight = 0;
  int unsigned next_checked = 0;

  function automatic logic rail_built(int r);
    return r == 0 || RAIL1_EN;
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'($urandom() % (high - low + 1));
  endfunction

  task automatic begin_phase(string name);
    phase_name = name;
    $display("cycle %0d: %s", cycle, name);
  endtask

  task automatic fail(string what);
    string kind;
    int    cut;
    errors++;

    // Reports are limited per phase and per kind of message (its text before the first number)
    cut = what.len();
    for (int i = 0; i < what.len(); i++) begin
      if (what[i] >= "0" && what[i] <= "9") begin
        cut = i;
        break;
      end
    end
    kind = {phase_name, ":", what.substr(0, cut - 1)};
    if (!reports.exists(kind)) reports[kind] = 0;
    reports[kind]++;
    if (reports[kind] <= MAX_REPORTS) $display("ERROR cycle %0d [%s] %s", cycle, phase_name, what);
  endtask

  // STIMULUS HELPERS
  function automatic coef_bank_t random_bank(logic wild);
    coef_bank_t bank;
    real radius;
    real cosine;
    int pd_max;
    if (wild) begin
      bank.ki = coef_t'($urandom());
      bank.b0 = coef_t'($urandom());
      bank.b1 = coef_t'($urandom());
      bank.a1 = coef_t'($urandom());
      bank.a2 = coef_t'($urandom());
      return bank;
    end
    radius  = 0.2 + 0.79 * real'($urandom() % 1000) / 1000.0;
    cosine  = real'(rand_range(-1000, 1000)) / 1000.0;
    bank.a1 = coef_t'(int'(2.0 * radius * cosine * 65536.0));
    bank.a2 = coef_t'(-int'(radius * radius * 65536.0));
    pd_max  = int'(2.0 * 65536.0 * (1.0 - radius) * (1.0 - radius));
    if (pd_max < 1) pd_max = 1;
    pd_max  = (pd_max > 8191) ? 131071 : pd_max * 16;
    bank.b0 = coef_t'(rand_range(-pd_max, pd_max));
    bank.b1 = coef_t'(rand_range(-pd_max, pd_max));
    bank.ki = coef_t'(rand_range(-20000, 20000));
    return bank;
  endfunction

  function automatic err_t random_err(int r);
    int value;
    case (err_style)
      0: value = rand_range(-256, 255);
      1: value = rand_range(-12, 12) + (r == 0 ? 40 : -30);
      2: value = rand_range(-4, 4);
      default: value = ($urandom() % 8 == 0) ? ((r == 0) ? 255 : -256) : rand_range(-256, 255);
    endcase
    return err_t'(value);
  endfunction

  task automatic set_defaults();
    cfg_if.pwm = '{default: PWM_CFG_RESET};
    cfg_if.refc = '{default: REF_CFG_RESET};
    cfg_if.afe_rail = '{default: AFE_RAIL_CFG_RESET};
    for (int r = 0; r < NUM_RAILS; r++) cfg_if.comp[r] = '{int_hi: 16'sd12288, int_lo: 16'sd0};
    cfg_if.phm = '0;
    cfg_if.atr = '0;
    cfg_if.prot = '0;
    cfg_if.bank = '0;
    cfg_if.bank_sel = '0;
    cfg_if.phase = '0;
    cfg_if.afe = '0;
    cfg_if.bal = '0;
    cfg_if.prot_glb = '0;
    cfg_if.tlm = '0;
    cfg_if.rail_enable = '0;
    cfg_if.target_valid = '0;
    cfg_if.target = '0;
    cfg_if.fault_clear = '0;
    cfg_if.tlm_clear = 1'b0;
    sample_if.valid = '0;
    sample_if.err = '0;
    sample_if.stale = '0;
    sample_if.sense_fault = '0;
    ontime_if.wrap = '0;
    ontime_if.apply = '0;
    ontime_if.skip = '0;
    table_if.req = '0;
    table_if.ack = '0;
    table_if.period = '{default: 11'd640};
    table_if.mask = '0;
    table_if.count = '0;
    table_if.offset = '0;
    table_if.light = '0;
    atr_if.force_on = '0;
    atr_if.blank = '0;
    atr_if.blank_low = '0;
    atr_if.active = '0;
    atr_if.full_phases = '0;
    atr_if.settle = '0;
    preload_if.req = '0;
    preload_if.use_duty = '0;
    preload_if.duty = '0;
    rail_if.state = '{default: RAIL_OFF};
    rail_if.run = '0;
    rail_if.ss_done = '0;
    rail_if.ramp_busy = '0;
    rail_if.settled = '0;
    rail_if.dac = '0;
    rail_if.vref = '0;
    rail_if.start = '0;
    rail_if.start_duty = '0;
    rail_if.hold = '0;
    rail_if.event_preload = '0;
  endtask

  // State of the model and of the modulator side after a reset
  task automatic clear_model();
    for (int r = 0; r < NUM_RAILS; r++) begin
      model[r] = '0;
      flight[r].busy = 1'b0;
      latest[r].valid = 1'b0;
      preload_pending[r] = 1'b0;
      preload_phm[r] = 1'b0;
      atr_last[r] = 1'b0;
      handback_due[r] = 1'b0;
      event_end[r] = -1000;
      period_now[r] = 11'd640;
      count[r] = 0;
      table_req[r] = 1'b0;
      table_period[r] = 11'd640;
      table_period_last[r] = 11'd640;
      period_stable_from[r] = cycle;
      apply_now[r] = 1'b0;
      swap_pending[r] = 1'b0;
      expect_valid[r] = 1'b0;
      stat_check_at[r] = -1;
      last_stage_a[r] = -100;
      last_valid[r] = -100;
      last_collided[r] = 1'b0;
      next_sample[r] = cycle;
      atr_rise_at_swap[r] = 1'b0;
    end
  endtask

  // ONE CYCLE
  // Sequence code runs at the falling edge of cycle X, after the outputs of X are checked.
  // step() then drives the inputs of X, runs the model on them and moves to X + 1.
  // The cycle runs in its own process, so that callers of step() stay small when the
  // simulator copies timed tasks into them.
  logic step_busy = 1'b0;

  initial begin
    forever begin
      wait (step_busy);
      drive_and_model();
      @(negedge clk);
      preload_if.req = '0;
      rail_if.start = '0;
      check_outputs();
      step_busy = 1'b0;
    end
  end

  task automatic step();
    step_busy = 1'b1;
    wait (!step_busy);
  endtask

  task automatic steps(int n);
    repeat (n) step();
  endtask

  task automatic check_outputs();
    if (!rst_n) return;
    for (int r = 0; r < NUM_RAILS; r++) begin
      // On-time strobe and value
      if (ontime_if.valid[r] !== expect_valid[r]) begin
        fail($sformatf("rail %0d valid %0b, model %0b", r, ontime_if.valid[r], expect_valid[r]));
      end else if (expect_valid[r]) begin
        if (ontime_if.ontime[r] !== expect_ontime[r])
          fail($sformatf("rail %0d on-time %0d, model %0d", r, ontime_if.ontime[r], expect_ontime[r]
               ));
        if (check_next[r] && ontime_if.ontime_next[r] !== expect_next[r])
          fail($sformatf(
               "rail %0d on-time at the pending period %0d, model %0d",
               r,
               ontime_if.ontime_next[r],
               expect_next[r]
               ));
      end

      // Ready only after a request, on a period stable for six cycles
      if (!rail_built(r) && table_if.ready[r] !== 1'b0) fail("ready of a removed rail");
      if (table_if.ready[r] === 1'b1 && (!req_last[r] || cycle - period_stable_from[r] < 7))
        fail($sformatf("rail %0d ready without a settled request", r));

      // Status once the frame has committed
      if (cycle == stat_check_at[r] && rail_built(r)) begin
        if (stat_if.comp[r].clamp_hi !== expect_hi[r] ||
            stat_if.comp[r].clamp_lo !== expect_lo[r] ||
            stat_if.comp[r].duty !== expect_duty[r] ||
            stat_if.comp[r].int_bound !== expect_bound[r])
          fail($sformatf(
               "rail %0d status hi %0b lo %0b duty %0d bound %0b, model %0b %0b %0d %0b",
               r,
               stat_if.comp[r].clamp_hi,
               stat_if.comp[r].clamp_lo,
               int'(stat_if.comp[r].duty),
               stat_if.comp[r].int_bound,
               expect_hi[r],
               expect_lo[r],
               int'(expect_duty[r]),
               expect_bound[r]
               ));
      end
    end
  endtask

  task automatic drive_and_model();
    logic [NUM_RAILS-1:0] valid;
    err_t                 err   [NUM_RAILS];

    for (int r = 0; r < NUM_RAILS; r++) begin
      expect_valid[r] = 1'b0;
      apply_now[r]    = 1'b0;
    end
    ontime_if.wrap = '0;
    ontime_if.apply = '0;
    table_if.ack = '0;
    if (!rst_n) begin
      for (int r = 0; r < NUM_RAILS; r++) atr_last[r] = 1'b0;
      return;
    end

    // Samples
    for (int r = 0; r < NUM_RAILS; r++) begin
      valid[r] = spacing != SPACING_OFF && !hold_samples[r] && cycle >= next_sample[r];
      err[r]   = random_err(r);

      // Pull a sample forward so that its stage B meets the table apply at the wrap
      if (spacing == SPACING_RANDOM && table_req[r] && table_if.ready[r] === 1'b1 &&
          count[r] == int'(period_now[r]) - 2 && cycle - last_valid[r] >= 9 && !hold_samples[r])
        valid[r] = 1'b1;
      if (valid[r]) last_valid[r] = cycle;
    end
    if (spacing == SPACING_COINCIDENT) valid[1] = valid[0] && !hold_samples[1];
    for (int r = 0; r < NUM_RAILS; r++) begin
      if (valid[r]) begin
        int gap;
        gap = (spacing == SPACING_COINCIDENT) ? 8 : rand_range(8, 16);
        next_sample[r] = cycle + gap;
      end
    end
    if (spacing == SPACING_COINCIDENT) next_sample[1] = next_sample[0];
    // The sample register holds its value between strobes
    sample_if.valid = valid;
    for (int r = 0; r < NUM_RAILS; r++) if (valid[r]) sample_if.err[r] = err[r];

    // Period counters and table apply, as the modulator does it
    for (int r = 0; r < NUM_RAILS; r++) begin
      logic wrap;
      wrap = count[r] == int'(period_now[r]) - 1;
      ontime_if.wrap[r] = wrap;
      if (wrap && table_req[r] && table_if.ready[r] === 1'b1) begin
        apply_now[r] = 1'b1;
        ontime_if.apply[r] = 1'b1;
        table_if.ack[r] = 1'b1;

        // The modulator loads the latest on-time redone for the new period
        if (latest[r].valid && run_now[r]) begin
          comp_fast_t redo;
          redo = comp_fast(latest[r].state, latest[r].err, latest[r].bank, table_period[r],
                           latest[r].pwm);
          next_checked++;
          if (ontime_if.ontime_next[r] !== redo.ontime)
            fail($sformatf(
                 "rail %0d apply: on-time for P %0d is %0d, model %0d",
                 r,
                 table_period[r],
                 ontime_if.ontime_next[r],
                 redo.ontime
                 ));
        end
      end
      // A pending swap flips the bank from count 0
      if (wrap && swap_pending[r]) begin
        swap_pending[r] = 1'b0;
        swaps++;
      end
    end

    // Model: preload latch, stage A, stage B
    for (int r = 0; r < NUM_RAILS; r++) begin
      logic rise;
      rise = atr_now[r] && !atr_last[r];
      atr_last[r] = atr_now[r];
      if (!rail_built(r)) continue;

      if (run_now[r] && rise && preload_pending[r] && !preload_phm[r]) starts_at_rise++;
      if (!run_now[r]) begin
        model[r] = '0;
        preload_pending[r] = 1'b0;
        handback_due[r] = 1'b0;
        latest[r].valid = 1'b0;
      end else if (rail_if.start[r]) begin
        // the start preload wins over a phase-manager request in the same cycle
        preload_pending[r] = 1'b1;
        preload_use[r] = 1'b1;
        preload_duty[r] = rail_if.start_duty[r];
        preload_phm[r] = 1'b0;
        starts_taken++;
        if (preload_if.req[r]) starts_with_phm++;
      end else if (preload_if.req[r] && preload_if.use_duty[r] && rise) begin
        // an entry DUTY of the phase manager does not survive the start of an event
        duties_ignored++;
      end else if (preload_if.req[r] && !preload_if.use_duty[r] && atr_now[r]) begin
        // the handback of the event stands in for a KEEP
        keeps_ignored++;
      end else if (preload_if.req[r] && !preload_if.use_duty[r] && handback_due[r]) begin
        // and so it does up to the first frame after the event
        keeps_before_handback++;
        if (valid[r]) keeps_at_handback++;
      end else if (preload_if.req[r]) begin
        preload_pending[r] = 1'b1;
        preload_use[r] = preload_if.use_duty[r];
        preload_duty[r] = preload_if.duty[r];
        preload_phm[r] = 1'b1;
        if (!preload_if.use_duty[r] && cycle - event_end[r] <= 40) keeps_after_handback++;
      end
      if (run_now[r] && rise && preload_pending[r] && preload_use[r] && preload_phm[r]) begin
        preload_pending[r] = 1'b0;
        duties_dropped++;
      end
      if (run_now[r] && (atr_now[r] || handback_due[r]) && preload_pending[r] && !preload_use[r])
      begin
        preload_pending[r] = 1'b0;
        keeps_dropped++;
      end
      if (!run_now[r] && rail_if.start[r]) starts_lost++;

      // Stage B of a sample whose stage A was the previous cycle
      if (flight[r].busy && flight[r].stage_a == cycle - 1) begin
        flight[r].busy = 1'b0;
        model_stage_b(r);
      end

      // Stage A: rail 1 waits one cycle when both rails present a sample
      if (r == 0 && valid[0]) start_sample(0, err[0], 1'b0);
      if (r == 1) begin
        // The delayed stage A takes the pwm limits of its own cycle
        if (flight[1].busy && flight[1].stage_a == cycle) flight[1].pwm = cfg_if.pwm[1];
        if (valid[1]) begin
          collisions += valid[0];
          start_sample(1, err[1], valid[0]);
        end
      end

      if (run_now[r] && atr_now[r]) begin
        handback_due[r] = 1'b1;
        event_end[r] = cycle + 1;
      end else if (run_now[r] && valid[r]) begin
        handback_due[r] = 1'b0;
      end
    end

    // Table period seen by the compensator one cycle later
    for (int r = 0; r < NUM_RAILS; r++) begin
      req_last[r] = table_if.req[r];
      if (table_if.period[r] != table_period_last[r]) period_stable_from[r] = cycle;
      table_period_last[r] = table_if.period[r];
    end

    // Counters advance, the new period running from count 0 after an apply
    for (int r = 0; r < NUM_RAILS; r++) begin
      if (apply_now[r]) begin
        period_now[r] = table_period[r];
        table_req[r]  = 1'b0;
        applies++;
      end
      if (count[r] == int'(period_now[r]) - 1 || apply_now[r]) count[r] = 0;
      else count[r]++;
    end
  endtask

  // Every decision about a sample is taken in its port cycle, even when stage A waits
  task automatic start_sample(int r, err_t err, logic delayed);
    if (!run_now[r]) return;
    if (flight[r].busy) fail($sformatf("rail %0d sample while one is in flight", r));
    flight[r].busy = 1'b1;
    flight[r].port = cycle;
    flight[r].stage_a = cycle + delayed;
    flight[r].err = err;
    flight[r].bank = cfg_if.bank[r][cfg_if.bank_sel[r]];
    flight[r].pwm = cfg_if.pwm[r];
    flight[r].limits = cfg_if.comp[r];
    flight[r].sends = !atr_now[r];
    flight[r].settle = atr_if.settle[r] || rail_if.hold[r];
    flight[r].mode = comp_mode(atr_now[r], preload_pending[r], preload_use[r]);
    flight[r].duty = preload_duty[r];
    if (flight[r].mode inside {FRAME_KEEP, FRAME_DUTY, FRAME_FROZEN_DUTY})
      preload_pending[r] = 1'b0;
    if (rail_if.hold[r] && flight[r].mode == FRAME_NORMAL) hits_start_hold++;
    if (flight[r].stage_a - last_stage_a[r] < 8)
      $display(
          "NOTE cycle %0d rail %0d stage A %0d cycles after the previous one",
          cycle,
          r,
          flight[r].stage_a - last_stage_a[r]
      );
    last_stage_a[r] = flight[r].stage_a;
  endtask

  // Fast path and frame of the sample whose stage B is this cycle
  task automatic model_stage_b(int r);
    coarse_t     period;
    coarse_t     pending;
    comp_fast_t  fast;
    comp_fast_t  redo;
    comp_frame_t frame;
    flight_t     f;

    f = flight[r];
    // A stage B in the apply cycle already works at the new period
    period = apply_now[r] ? table_period[r] : period_now[r];
    if (apply_now[r]) apply_in_flight++;
    pending = table_period_last[r];
    fast = comp_fast(model[r], f.err, f.bank, period, f.pwm);
    redo = comp_fast(model[r], f.err, f.bank, pending, f.pwm);
    frame = comp_frame(model[r], f.err, f.bank, f.mode, fast.flag_hi, fast.flag_lo, f.duty,
                       f.limits, f.settle);

    if (f.sends) begin
      expect_valid[r] = 1'b1;
      expect_ontime[r] = fast.ontime;
      expect_next[r] = redo.ontime;
      check_next[r] = cycle - period_stable_from[r] >= 10 && !apply_now[r];
      expect_hi[r] = fast.flag_hi;
      expect_lo[r] = fast.flag_lo;
      expect_duty[r] = comp_duty(model[r], f.err, f.bank);
      latest[r].valid = 1'b1;
      latest[r].state = model[r];
      latest[r].err = f.err;
      latest[r].bank = f.bank;
      latest[r].pwm = f.pwm;
      sent++;
      hits_hi += fast.flag_hi;
      hits_zero += fast.raw < 0;
      hits_skip += fast.flag_lo;
    end
    expect_bound[r]  = comp_at_bound(frame.next, f.limits);
    stat_check_at[r] = f.port + 9;
    hits_hold += frame.decision == INT_HOLD;
    hits_bound += frame.decision inside {INT_HIGH, INT_LOW};
    hits_sat += frame.pd_sat || frame.sum_sat;
    hits_keep += f.mode == FRAME_KEEP;
    hits_duty += f.mode == FRAME_DUTY;
    hits_frozen += f.mode == FRAME_FROZEN;
    hits_frozen_duty += f.mode == FRAME_FROZEN_DUTY;
    // Whether a frozen sample refreshes the pending-period on-time is not specified
    if (f.mode inside {FRAME_FROZEN, FRAME_FROZEN_DUTY}) latest[r].valid = 1'b0;
    model[r] = frame.next;
  endtask

  // DIRECTED OPERATIONS
  // Configuration changes happen while the rail has no sample near them.
  task automatic quiet_change(int r);
    hold_samples[r] = 1'b1;
    while (cycle - last_stage_a[r] < QUIET) step();
  endtask

  task automatic release_rail(int r);
    steps(QUIET);
    hold_samples[r] = 1'b0;
  endtask

  task automatic set_run(int r, logic value);
    quiet_change(r);
    run_now[r] = value;
    rail_if.run[r] = value;
    rail_if.state[r] = value ? RAIL_REGULATE : RAIL_OFF;
    release_rail(r);
  endtask

  task automatic new_limits(int r);
    quiet_change(r);
    cfg_if.pwm[r].max_duty = 8'(rand_range(16, 255));
    cfg_if.pwm[r].min_on = 8'(rand_range(1, 60));
    cfg_if.pwm[r].dead_rise = dead_t'(rand_range(32, 255));
    cfg_if.comp[r].int_hi = 16'(rand_range(-4000, 16000));
    cfg_if.comp[r].int_lo = ($urandom() % 8 == 0) ? 16'(rand_range(-4000, 16000)) :
        16'(rand_range(-8000, int'(cfg_if.comp[r].int_hi)));
    release_rail(r);
  endtask

  // Write the inactive bank, then swap at a wrap at least COMMIT_SETUP later
  task automatic swap_bank(int r, logic wild, logic with_atr);
    int unsigned spare;
    spare = cfg_if.bank_sel[r] ? 0 : 1;
    cfg_if.bank[r][spare] = random_bank(wild);
    steps(COMMIT_SETUP);
    swap_pending[r] = 1'b1;
    while (swap_pending[r]) step();
    // Count 0 of the next period: the flip, and the transient entry when asked
    cfg_if.bank_sel[r] = spare[0];
    if (with_atr) begin
      atr_now[r] = 1'b1;
      atr_if.active[r] = 1'b1;
      swap_with_atr++;
    end
  endtask

  task automatic atr_event(int r, int length);
    atr_now[r] = 1'b1;
    atr_if.active[r] = 1'b1;
    steps(length);
    atr_now[r] = 1'b0;
    atr_if.active[r] = 1'b0;

    // the engine holds the integrator until the error is back in its band
    atr_if.settle[r] = 1'b1;
    steps(rand_range(0, 40));
    atr_if.settle[r] = 1'b0;
  endtask

  // Start preload requested inside a transient event, or just before its first sample
  task automatic event_preload(int r, logic early);
    if (early) start_preload(r, 1'b0);
    atr_now[r] = 1'b1;
    atr_if.active[r] = 1'b1;
    steps(rand_range(0, 12));
    if (!early) start_preload(r, $urandom() % 2 == 0);
    steps(rand_range(10, 40));
    atr_now[r] = 1'b0;
    atr_if.active[r] = 1'b0;
    atr_if.settle[r] = 1'b1;
    steps(rand_range(0, 40));
    atr_if.settle[r] = 1'b0;
  endtask

  // Phase-manager KEEP requested just before a transient event or inside it
  task automatic event_keep(int r, logic early);
    if (early) preload(r, 1'b0);
    atr_now[r] = 1'b1;
    atr_if.active[r] = 1'b1;
    steps(rand_range(0, 12));
    if (!early) preload(r, 1'b0);
    steps(rand_range(10, 40));
    atr_now[r] = 1'b0;
    atr_if.active[r] = 1'b0;
    atr_if.settle[r] = 1'b1;
    steps(rand_range(0, 40));
    atr_if.settle[r] = 1'b0;
  endtask

  // Phase-manager KEEP requested at the end of a transient event, in its last cycle for an
  // offset of -1 and that many cycles after it otherwise
  task automatic end_keep(int r, int offset);
    atr_now[r] = 1'b1;
    atr_if.active[r] = 1'b1;
    steps(rand_range(10, 40));
    if (offset < 0) preload(r, 1'b0);
    else step();
    atr_now[r] = 1'b0;
    atr_if.active[r] = 1'b0;
    atr_if.settle[r] = 1'b1;
    if (offset >= 0) begin
      steps(offset);
      preload(r, 1'b0);
    end
    steps(rand_range(0, 40));
    atr_if.settle[r] = 1'b0;
  endtask

  // Phase-manager DUTY requested lead cycles before a transient event, in its first cycle for a
  // lead of 0, also with a start preload pending for -1, and in its second cycle for -2
  task automatic event_entry(int r, int lead);
    if (lead == -1) start_preload(r, 1'b0);
    if (lead > 0) begin
      preload(r, 1'b1);
      steps(lead - 1);
    end
    atr_now[r] = 1'b1;
    atr_if.active[r] = 1'b1;
    if (lead == -2) step();
    if (lead <= 0) preload(r, 1'b1);
    steps(rand_range(10, 40));
    atr_now[r] = 1'b0;
    atr_if.active[r] = 1'b0;
    atr_if.settle[r] = 1'b1;
    steps(rand_range(0, 40));
    atr_if.settle[r] = 1'b0;
  endtask

  // Integrator hold of the reference unit after soft start
  task automatic start_hold(int r, int length);
    rail_if.hold[r] = 1'b1;
    steps(length);
    rail_if.hold[r] = 1'b0;
  endtask

  task automatic preload(int r, logic use_duty);
    preload_if.req[r] = 1'b1;
    preload_if.use_duty[r] = use_duty;
    preload_if.duty[r] = duty_t'($urandom() % 50000);
    step();
  endtask

  // Start preload of the reference unit, alone or with a phase-manager request
  task automatic start_preload(int r, logic with_phm);
    rail_if.start[r] = 1'b1;
    rail_if.start_duty[r] = duty_t'($urandom() % 50000);
    if (with_phm) begin
      preload_if.req[r] = 1'b1;
      preload_if.use_duty[r] = 1'($urandom() % 2);
      preload_if.duty[r] = duty_t'($urandom() % 50000);
    end
    step();
  endtask

  // Period change through the table handshake, with the active record first
  task automatic change_period(int r, coarse_t period);
    longint start;
    cfg_if.pwm[r].period = period;
    steps(rand_range(1, 30));
    table_if.period[r] = period;
    table_period[r] = period;
    table_req[r] = 1'b1;
    table_if.req[r] = 1'b1;
    start = cycle;
    while (table_req[r] && cycle - start < 3 * PERIOD_MAX + 200) step();
    if (table_req[r]) begin
      fail($sformatf("rail %0d table for P %0d never applied", r, period));
      table_req[r] = 1'b0;
    end
    table_if.req[r] = 1'b0;
  endtask

  task automatic reset_dut(int length);
    rst_n = 1'b0;
    steps(length);
    set_defaults();
    clear_model();
    for (int r = 0; r < NUM_RAILS; r++) begin
      run_now[r] = 1'b0;
      atr_now[r] = 1'b0;
      hold_samples[r] = 1'b0;
    end
    rst_n = 1'b1;
  endtask

  // RANDOM TRAFFIC WITH OCCASIONAL EVENTS
  task automatic traffic(int cycles, int event_rate);
    longint stop;
    stop = cycle + cycles;
    while (cycle < stop) begin
      int r;
      int pick;
      step();
      if ($urandom() % event_rate != 0) continue;
      r = RAIL1_EN ? int'($urandom() % 2) : 0;
      pick = int'($urandom() % 11);
      case (pick)
        0: swap_bank(r, $urandom() % 3 == 0, 1'b0);
        1: atr_event(r, rand_range(3, 60));
        2: preload(r, $urandom() % 2 == 1);
        3: new_limits(r);
        4: err_style = int'($urandom() % 4);
        5: begin
          set_run(r, 1'b0);
          steps(rand_range(5, 40));
          set_run(r, 1'b1);
        end
        6: change_period(r, coarse_t'(rand_range(PERIOD_MIN, PERIOD_MAX)));
        7: start_preload(r, $urandom() % 3 == 0);
        8: start_hold(r, rand_range(1, 400));
        9: event_preload(r, $urandom() % 2 == 0);
        10: event_keep(r, $urandom() % 2 == 0);
        default: ;
      endcase
    end
  endtask

  // OPERATION SERVER
  // The simulator copies a timed task into every caller, so the sequence hands each operation to
  // this one process instead of calling the tasks itself, and every task is expanded here once.
  typedef enum int {
    OP_STEPS,
    OP_TRAFFIC,
    OP_PERIOD,
    OP_SWAP,
    OP_ATR,
    OP_PRELOAD,
    OP_START,
    OP_LIMITS,
    OP_RUN,
    OP_HOLD,
    OP_EVENT_PRELOAD,
    OP_EVENT_KEEP,
    OP_END_KEEP,
    OP_EVENT_ENTRY,
    OP_RESET
  } op_e;

  op_e  op_kind;
  int   op_a;
  int   op_b;
  int   op_c;
  logic op_busy = 1'b0;

  initial begin
    forever begin
      wait (op_busy);
      case (op_kind)
        OP_STEPS:   steps(op_a);
        OP_TRAFFIC: traffic(op_a, op_b);
        OP_PERIOD:  change_period(op_a, coarse_t'(op_b));
        OP_SWAP:    swap_bank(op_a, op_b[0], op_c[0]);
        OP_ATR:     atr_event(op_a, op_b);
        OP_PRELOAD: preload(op_a, op_b[0]);
        OP_START:   start_preload(op_a, op_b[0]);
        OP_LIMITS:  new_limits(op_a);
        OP_RUN:     set_run(op_a, op_b[0]);
        OP_HOLD:    start_hold(op_a, op_b);
        OP_EVENT_PRELOAD: event_preload(op_a, op_b[0]);
        OP_EVENT_KEEP: event_keep(op_a, op_b[0]);
        OP_END_KEEP: end_keep(op_a, op_b);
        OP_EVENT_ENTRY: event_entry(op_a, op_b);
        default:    reset_dut(op_a);
      endcase
      op_busy = 1'b0;
    end
  end

  task automatic run(op_e kind, int a = 0, int b = 0, int c = 0);
    op_kind = kind;
    op_a    = a;
    op_b    = b;
    op_c    = c;
    op_busy = 1'b1;
    wait (!op_busy);
  endtask

  // SEQUENCE
  initial begin
    set_defaults();
    clear_model();
    for (int r = 0; r < NUM_RAILS; r++) begin
      run_now[r] = 1'b0;
      atr_now[r] = 1'b0;
      hold_samples[r] = 1'b0;
    end
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    check_outputs();

    // Bring both rails up with sane banks
    begin_phase("bring-up");
    for (int r = 0; r < NUM_RAILS; r++) begin
      cfg_if.bank[r][1] = random_bank(1'b0);
      run_now[r] = 1'b1;
      rail_if.run[r] = 1'b1;
      rail_if.state[r] = RAIL_REGULATE;
    end
    run(OP_STEPS, 20);
    for (int r = 0; r < NUM_RAILS; r++) cfg_if.bank_sel[r] = 1'b1;
    run(OP_STEPS, 20);

    begin_phase("coincident");
    spacing   = SPACING_COINCIDENT;
    err_style = 0;
    run(OP_TRAFFIC, 40000, 1000000);
    err_style = 3;
    run(OP_TRAFFIC, 20000, 1000000);

    begin_phase("period change");
    for (int k = 0; k < 3; k++) begin
      int period;
      period = (k == 1) ? 1067 : 160;
      for (int r = 0; r < NUM_RAILS; r++) if (rail_built(r)) run(OP_PERIOD, r, period);
      run(OP_TRAFFIC, (k == 1) ? 5000 : 3000, 1000000);
    end

    begin_phase("bank swap");
    for (int k = 0; k < 6; k++) begin
      for (int r = 0; r < NUM_RAILS; r++) if (rail_built(r)) run(OP_SWAP, r, k % 2, 0);
      run(OP_TRAFFIC, 600, 1000000);
    end

    begin_phase("swap with transient entry");
    for (int k = 0; k < 4; k++) begin
      for (int r = 0; r < NUM_RAILS; r++) begin
        if (!rail_built(r)) continue;
        run(OP_SWAP, r, 0, 1);
        run(OP_TRAFFIC, rand_range(10, 80), 1000000);
        atr_now[r] = 1'b0;
        atr_if.active[r] = 1'b0;
        run(OP_TRAFFIC, 300, 1000000);
      end
    end

    begin_phase("preload and handback");
    for (int k = 0; k < 20; k++) begin
      run(OP_PRELOAD, k % 2, k % 4 < 2);
      run(OP_TRAFFIC, rand_range(20, 120), 1000000);
      run(OP_ATR, k % 2, rand_range(4, 70));
      run(OP_TRAFFIC, rand_range(20, 120), 1000000);
    end

    begin_phase("start preload in an event");
    for (int k = 0; k < 12; k++) begin
      run(OP_EVENT_PRELOAD, k % 2, (k / 2) % 2);
      run(OP_TRAFFIC, rand_range(20, 120), 1000000);
    end

    begin_phase("phase-manager preload in an event");
    for (int k = 0; k < 12; k++) begin
      run(OP_EVENT_KEEP, k % 2, (k / 2) % 2);
      run(OP_TRAFFIC, rand_range(20, 120), 1000000);
    end

    begin_phase("phase-manager preload at the end of an event");
    for (int k = 0; k < 88; k++) begin
      run(OP_END_KEEP, RAIL1_EN ? k % 2 : 0, (k / 2) % 22 - 1);
      run(OP_TRAFFIC, rand_range(20, 120), 1000000);
    end

    begin_phase("phase-manager DUTY at the start of an event");
    for (int k = 0; k < 48; k++) begin
      run(OP_EVENT_ENTRY, RAIL1_EN ? k % 2 : 0, (k / 2) % 12 - 2);
      run(OP_TRAFFIC, rand_range(20, 120), 1000000);
    end

    begin_phase("hold after soft start");
    for (int k = 0; k < 8; k++) begin
      run(OP_START, k % 2, 0);
      run(OP_HOLD, k % 2, rand_range(20, 600));
      run(OP_TRAFFIC, rand_range(20, 120), 1000000);
    end

    begin_phase("clamps");
    err_style = 1;
    for (int k = 0; k < 8; k++) begin
      for (int r = 0; r < NUM_RAILS; r++) if (rail_built(r)) run(OP_LIMITS, r);
      for (int r = 0; r < NUM_RAILS; r++) if (rail_built(r)) run(OP_SWAP, r, 1, 0);
      run(OP_TRAFFIC, 800, 1000000);
    end

    begin_phase("rail off and restart");
    for (int k = 0; k < 6; k++) begin
      run(OP_RUN, k % 2, 0);
      run(OP_TRAFFIC, rand_range(20, 200), 1000000);
      run(OP_START, k % 2, 0);
      run(OP_RUN, k % 2, 1);
      run(OP_STEPS, START_DELAY);
      run(OP_START, k % 2, k % 4 < 2);
      run(OP_TRAFFIC, rand_range(0, 20), 1000000);
      run(OP_PRELOAD, k % 2, 1'b0);
      run(OP_TRAFFIC, 300, 1000000);
    end

    begin_phase("random");
    spacing   = SPACING_RANDOM;
    err_style = 0;
    run(OP_TRAFFIC, 120000, 300);

    begin_phase("reset in traffic");
    for (int k = 0; k < 4; k++) begin
      run(OP_RESET, rand_range(1, 6));
      // A sample in the first cycle after reset, with the rail already running
      for (int r = 0; r < NUM_RAILS; r++) begin
        run_now[r] = 1'b1;
        rail_if.run[r] = 1'b1;
        rail_if.state[r] = RAIL_REGULATE;
        next_sample[r] = cycle;
      end
      spacing = SPACING_RANDOM;
      run(OP_TRAFFIC, 2000, 200);
    end

    // Rail 1 eight cycles after a collision: its frame meets the previous one
    begin_phase("rail 1 after a collision");
    spacing = SPACING_OFF;
    run(OP_STEPS, 40);
    for (int k = 0; k < 20 && RAIL1_EN; k++) begin
      next_sample[0] = cycle + 1;
      next_sample[1] = cycle + 1;
      spacing = SPACING_RANDOM;
      run(OP_STEPS, 2);
      next_sample[0] = cycle + 9;
      next_sample[1] = cycle + 7;
      run(OP_STEPS, 30);
      spacing = SPACING_OFF;
      run(OP_STEPS, 30);
    end

    // Coverage of the required cases
    $display("samples %0d, collisions %0d, applies %0d (%0d with a sample in stage B), swaps %0d",
             sent, collisions, applies, apply_in_flight, swaps);
    $display("clamp high %0d, at zero %0d, below min %0d, hold %0d, bound %0d, saturated %0d",
             hits_hi, hits_zero, hits_skip, hits_hold, hits_bound, hits_sat);
    $display("keep %0d, duty %0d, frozen %0d, swap with entry %0d, apply on-time checks %0d",
             hits_keep, hits_duty, hits_frozen, swap_with_atr, next_checked);
    $display("start preloads %0d, with a phase-manager request %0d, with run low %0d",
             starts_taken, starts_with_phm, starts_lost);
    $display("duty preloads taken in an event %0d, frames held after soft start %0d",
             hits_frozen_duty, hits_start_hold);
    $display("KEEP requests in an event %0d, pending KEEPs dropped by an event %0d",
             keeps_ignored, keeps_dropped);
    $display("KEEP requests after an event before its first frame %0d, in that frame's cycle %0d, taken later %0d",
             keeps_before_handback, keeps_at_handback, keeps_after_handback);
    $display("phase-manager DUTY requests in the first event cycle %0d, pending ones dropped there %0d, start preloads kept there %0d",
             duties_ignored, duties_dropped, starts_at_rise);
    if (hits_hi == 0 || hits_zero == 0 || hits_skip == 0 || hits_hold == 0 || hits_bound == 0 ||
        hits_keep == 0 || hits_duty == 0 || hits_frozen == 0 || swap_with_atr == 0 ||
        applies < 3 || (RAIL1_EN && collisions == 0) || apply_in_flight == 0 || next_checked == 0 ||
        starts_taken == 0 || starts_with_phm == 0 || starts_lost == 0 || hits_frozen_duty == 0 ||
        hits_start_hold == 0 || keeps_ignored == 0 || keeps_dropped == 0 ||
        keeps_before_handback == 0 || keeps_at_handback == 0 || keeps_after_handback == 0 ||
        duties_ignored == 0 || duties_dropped == 0 || starts_at_rise == 0)
      fail("a required case was not reached");

    if (errors != 0) begin
      $display("%0d errors", errors);
      $display("TEST FAILED");
      $fatal(1, "comp_unit");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
