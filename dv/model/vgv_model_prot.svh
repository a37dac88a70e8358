  // ---------------------------------------------------------------------
  // PROTECTION DECISIONS
  // A cycle model of vgv_prot: prot_outputs gives what the unit shows in a
  // cycle from its registers, prot_next the registers of the next cycle.
  // ---------------------------------------------------------------------

  localparam int unsigned LOG_DEPTH = 16;
  localparam int unsigned HICCUP_UNIT = 256;

  // Over-voltage on one sample: the absolute output above the level, or the
  // sample at negative full scale outside a stop, where the DAC ramps down
  // faster than an unloaded output
  function automatic logic ov_sample(dac_t dac, err_t err, dac_t level, logic stopping = 1'b0);
    return (ov_full_scale(err) && !stopping) || wide_t'(dac) - 2 * wide_t'(err) > wide_t'(level);
  endfunction

  function automatic logic uv_sample(dac_t dac, err_t err, dac_t level);
    return wide_t'(dac) - 2 * wide_t'(err) < wide_t'(level);
  endfunction

  function automatic logic in_band(err_t err, logic [7:0] band);
    return wide_t'(err) >= -wide_t'(band) && wide_t'(err) <= wide_t'(band);
  endfunction

  function automatic logic [8:0] fault_bit(fault_e cause);
    return (cause == FAULT_NONE) ? 9'd0 : 9'd1 << (int'(cause) - 1);
  endfunction

  // Lowest fault code among the bits
  function automatic fault_e first_cause(logic [8:0] bits);
    for (int k = 0; k < 9; k++) if (bits[k]) return fault_e'(k + 1);
    return FAULT_NONE;
  endfunction

  // Everything present at the unit in one cycle
  typedef struct {
    phase_mask_t            pins;
    logic [NUM_RAILS-1:0]   sample_valid;
    err_t                   err[NUM_RAILS];
    logic [NUM_RAILS-1:0]   stale;
    logic [NUM_RAILS-1:0]   sense_fault;
    phase_mask_t            phase_valid;
    cur_t                   phase_cur[NUM_PHASES];
    logic [NUM_RAILS-1:0]   rail_valid;
    cur_sum_t               rail_cur[NUM_RAILS];
    logic                   vin_valid;
    vt_t                    vin;
    logic                   temp_valid;
    logic signed [VT_W-1:0] temp;
    logic [NUM_RAILS-1:0]   run;
    logic [NUM_RAILS-1:0]   ss_done;
    rail_state_e            state[NUM_RAILS];
    dac_t                   dac[NUM_RAILS];
    phase_mask_t            lead;
    prot_cfg_t              prot[NUM_RAILS];
    prot_glb_cfg_t          glb;
    phase_cfg_t             phase[NUM_PHASES];
    logic [NUM_RAILS-1:0]   fault_clear;
    logic [NUM_RAILS-1:0]   rail_enable;
    logic                   log_pop;
  } prot_in_t;

  typedef struct {
    // synchronizer and cycle-by-cycle counts
    phase_mask_t  sync1;
    phase_mask_t  sync2;
    phase_mask_t  seen;
    int unsigned  cbc_periods[NUM_PHASES];
    // decisions shown in this cycle
    logic [8:0]   decided[NUM_RAILS];
    phase_idx_t   trip_phase[NUM_RAILS][2];  // lowest tripping phase for CBC and OCP
    logic         otp;
    logic         uvlo;
    logic         vin_wait;  // no Vin at or above uvlo_on since reset
    logic         global_before;  // OTP or UVLO shown in the previous cycle
    // responses
    logic         latched[NUM_RAILS];
    int unsigned  timer[NUM_RAILS];
    logic [3:0]   retry[NUM_RAILS];
    fault_e       cause[NUM_RAILS];
    logic [8:0]   flags[NUM_RAILS];
    logic         pgood[NUM_RAILS];
    logic         qualified[NUM_RAILS];  // power good past the deassertion filter
    int unsigned  out_count[NUM_RAILS];  // consecutive samples outside the band
    int unsigned  pgood_timer[NUM_RAILS];  // cycles left of the assertion delay
    // margins of the previous cycle, for the sample of that cycle
    dac_t         dac_before[NUM_RAILS];
    dac_t         ovp_before[NUM_RAILS];
    dac_t         uvp_before[NUM_RAILS];
    // log
    logic [63:0]  log_mem[LOG_DEPTH];
    int unsigned  log_head;
    int unsigned  log_count;
    int unsigned  log_uncounted;  // written at the end of the previous cycle
    int unsigned  log_dropped;
    logic [63:0]  write_now[$];  // written at the end of this cycle
    logic [63:0]  write_next[$];  // written at the end of the next cycle
    logic         log_valid;
    logic [47:0]  time_count;
  } prot_state_t;

  typedef struct {
    phase_mask_t          safe;
    phase_mask_t          safe_low;
    phase_mask_t          cut;
    logic [NUM_RAILS-1:0] shutdown;
    logic [NUM_RAILS-1:0] pgood;
    logic                 alert;
    prot_rail_stat_t      stat[NUM_RAILS];
    phase_mask_t          stage_fault;
    logic [63:0]          log_head;
    int unsigned          log_count;
    int unsigned          log_dropped;
    logic                 log_valid;
  } prot_out_t;

  function automatic prot_state_t prot_reset();
    prot_state_t s;
    s.sync1 = '0;
    s.sync2 = '0;
    s.seen = '0;
    for (int p = 0; p < NUM_PHASES; p++) s.cbc_periods[p] = 0;
    for (int r = 0; r < NUM_RAILS; r++) begin
      s.decided[r] = '0;
      s.trip_phase[r][0] = '0;
      s.trip_phase[r][1] = '0;
      s.latched[r] = 1'b0;
      s.timer[r] = 0;
      s.retry[r] = '0;
      s.cause[r] = FAULT_NONE;
      s.flags[r] = '0;
      s.pgood[r] = 1'b0;
      s.qualified[r] = 1'b0;
      s.out_count[r] = 0;
      s.pgood_timer[r] = 0;
      s.dac_before[r] = '0;
      s.ovp_before[r] = '0;
      s.uvp_before[r] = '0;
    end
    s.otp = 1'b0;
    s.uvlo = 1'b0;
    s.vin_wait = 1'b1;
    s.global_before = 1'b0;
    for (int k = 0; k < LOG_DEPTH; k++) s.log_mem[k] = '0;
    s.log_head = 0;
    s.log_count = 0;
    s.log_uncounted = 0;
    s.log_dropped = 0;
    s.write_now.delete();
    s.write_next.delete();
    s.log_valid = 1'b0;
    s.time_count = '0;
    return s;
  endfunction

  // Rail of a phase, or -1 when the phase is not enabled
  function automatic int phase_rail(phase_cfg_t phase, bit rail1_en);
    if (!phase.enable) return -1;
    return (rail1_en && phase.rail) ? 1 : 0;
  endfunction

  function automatic logic [8:0] global_bits(prot_state_t s);
    return (s.otp ? fault_bit(FAULT_OTP) : 9'd0) | (s.uvlo ? fault_bit(FAULT_UVLO) : 9'd0);
  endfunction

  // A rail is released for a new shutdown unless its latch, its hiccup timer
  // or a global state of the previous cycle holds it, and always in the cycle
  // of its fault clear.
  function automatic logic rail_held(prot_state_t s, prot_in_t in, int rail);
    if (in.fault_clear[rail]) return 1'b0;
    return s.latched[rail] || s.timer[rail] != 0 || s.global_before;
  endfunction

  // Until Vin is known an enabled rail is down, but that is no fault: it sets
  // no flag, holds no release and starts no shutdown.
  function automatic logic rail_down(prot_state_t s, prot_in_t in, int rail);
    return s.latched[rail] || s.timer[rail] != 0 || s.decided[rail] != '0 || s.otp || s.uvlo ||
        (s.vin_wait && in.rail_enable[rail]);
  endfunction

  function automatic logic rail_starts(prot_state_t s, prot_in_t in, int rail);
    return (s.decided[rail] != '0 || s.otp || s.uvlo) && !rail_held(s, in, rail);
  endfunction

  function automatic fault_e start_cause(prot_state_t s, int rail);
    return first_cause(s.decided[rail] | global_bits(s));
  endfunction

  function automatic fault_e effective_cause(prot_state_t s, prot_in_t in, int rail);
    return rail_starts(s, in, rail) ? start_cause(s, rail) : s.cause[rail];
  endfunction

  function automatic prot_out_t prot_outputs(prot_state_t s, prot_in_t in, bit rail1_en);
    prot_out_t o;
    int rails = rail1_en ? 2 : 1;
    logic [NUM_RAILS-1:0] down = '0;
    for (int r = 0; r < rails; r++) down[r] = rail_down(s, in, r);
    o.safe = s.sync2;
    o.safe_low = '0;
    o.cut = s.sync2;
    for (int p = 0; p < NUM_PHASES; p++) begin
      automatic int r = phase_rail(in.phase[p], rail1_en);
      if (r < 0 || !down[r]) continue;
      o.safe[p] = 1'b1;
      o.safe_low[p] = effective_cause(s, in, r) == FAULT_OVP && in.prot[r].ovp_low && !s.sync2[p];
    end
    o.shutdown = down;
    o.alert = 1'b0;
    for (int r = 0; r < NUM_RAILS; r++) begin
      o.pgood[r] = (r < rails) && s.pgood[r];
      o.stat[r].cause = (r < rails) ? s.cause[r] : FAULT_NONE;
      o.stat[r].latched = (r < rails) && s.latched[r];
      o.stat[r].retry_count = (r < rails) ? s.retry[r] : '0;
      o.stat[r].flags = (r < rails) ? s.flags[r] : '0;
      o.alert |= (o.stat[r].flags != '0);
    end
    o.stage_fault = s.sync2;
    o.log_head = s.log_mem[s.log_head];
    o.log_count = s.log_count;
    o.log_dropped = s.log_dropped;
    o.log_valid = s.log_valid;
    return o;
  endfunction

  // Each rail has one slot for an entry waiting to be written. An entry that
  // is written at the end of this cycle frees it for a new start, but the entry
  // of rail 1 that follows rail 0 by a cycle still holds it, so a start of
  // rail 1 in that cycle (after its fault_clear) is dropped and counted.
  function automatic logic slot_waiting(prot_state_t s, int rail);
    foreach (s.write_next[k]) if (s.write_next[k][8] == 1'(rail)) return 1'b1;
    return 1'b0;
  endfunction

  function automatic prot_state_t prot_next(prot_state_t s, prot_in_t in, bit rail1_en);
    prot_state_t n = s;
    int rails = rail1_en ? 2 : 1;
    logic [NUM_RAILS-1:0] down = '0;
    logic [NUM_RAILS-1:0] starts = '0;

    // DOWN STATE OF THIS CYCLE
    for (int r = 0; r < rails; r++) begin
      down[r]   = rail_down(s, in, r);
      starts[r] = rail_starts(s, in, r);
    end

    // SYNCHRONIZER
    n.sync1 = in.pins;
    n.sync2 = s.sync1;

    // DECISIONS SHOWN NEXT CYCLE
    for (int r = 0; r < NUM_RAILS; r++) n.decided[r] = '0;
    for (int p = NUM_PHASES - 1; p >= 0; p--) begin
      automatic int r = phase_rail(in.phase[p], rail1_en);
      automatic bit period_flag = s.seen[p] || s.sync2[p];
      n.seen[p] = in.lead[p] ? 1'b0 : period_flag;
      if (r < 0 || !in.run[r] || in.fault_clear[r]) begin
        n.cbc_periods[p] = 0;
        n.seen[p] = 1'b0;
        if (r < 0 || !in.run[r]) continue;
      end
      if (in.lead[p]) begin
        automatic int unsigned count = period_flag ?
            ((s.cbc_periods[p] < 255) ? s.cbc_periods[p] + 1 : 255) : 0;
        if (!in.fault_clear[r]) n.cbc_periods[p] = count;
        if (period_flag && in.prot[r].cbc_count != 0 && count >= int'(in.prot[r].cbc_count)) begin
          n.decided[r][0] = 1'b1;
          n.trip_phase[r][0] = phase_idx_t'(p);
        end
      end
      if (in.phase_valid[p] && wide_t'(in.phase_cur[p]) > wide_t'(in.prot[r].ocp_level)) begin
        n.decided[r][1] = 1'b1;
        n.trip_phase[r][1] = phase_idx_t'(p);
      end
    end
    for (int r = 0; r < rails; r++) begin
      if (in.run[r] && in.rail_valid[r] &&
          wide_t'(in.rail_cur[r]) > wide_t'(in.prot[r].tocp_level))
        n.decided[r][2] = 1'b1;
      if (in.run[r] && in.sample_valid[r] &&
          ov_sample(s.dac_before[r], in.err[r], s.ovp_before[r], in.state[r] == RAIL_STOP))
        n.decided[r][3] = 1'b1;
      if (in.ss_done[r] && in.sample_valid[r] &&
          uv_sample(s.dac_before[r], in.err[r], s.uvp_before[r]))
        n.decided[r][4] = 1'b1;
      if (in.run[r] && in.sense_fault[r]) n.decided[r][7] = 1'b1;
      n.dac_before[r] = in.dac[r];
      n.ovp_before[r] = in.prot[r].ovp_level;
      n.uvp_before[r] = in.prot[r].uvp_level;
    end

    // GLOBAL STATES
    if (in.temp_valid) begin
      if (in.temp >= $signed(in.glb.otp_level)) n.otp = 1'b1;
      else if (in.temp <= $signed(in.glb.otp_clear)) n.otp = 1'b0;
    end
    if (in.vin_valid) begin
      if (in.vin < in.glb.uvlo_off) n.uvlo = 1'b1;
      else if (in.vin >= in.glb.uvlo_on) begin
        n.uvlo = 1'b0;
        n.vin_wait = 1'b0;
      end
    end
    n.global_before = s.otp || s.uvlo;

    // RESPONSES, FLAGS AND POWER GOOD
    for (int r = 0; r < rails; r++) begin
      automatic int unsigned off_time = (in.prot[r].hiccup_time == 0) ? 1 :
          int'(in.prot[r].hiccup_time);
      automatic bit rail_fault = s.decided[r] != '0;
      automatic bit pgood_next;

      if (in.fault_clear[r]) begin
        n.latched[r] = 1'b0;
        n.timer[r] = 0;
        n.retry[r] = '0;
        n.cause[r] = FAULT_NONE;
        n.flags[r] = '0;
      end else if (s.timer[r] != 0) begin
        n.timer[r] = s.timer[r] - 1;
        if (s.timer[r] == 1 && s.retry[r] != 4'hf) n.retry[r] = s.retry[r] + 1;
      end

      // A count above the limit latches too, because retries can be lowered
      // below it while the rail hiccups.
      if (starts[r]) begin
        n.cause[r] = start_cause(s, r);
        if (rail_fault) begin
          if (in.prot[r].latch_off ||
              (in.prot[r].retries != 0 && n.retry[r] >= in.prot[r].retries)) begin
            n.latched[r] = 1'b1;
            n.timer[r] = 0;
          end else n.timer[r] = off_time * HICCUP_UNIT;
        end
      end
      n.flags[r] = n.flags[r] | s.decided[r] | global_bits(s);

      // Power good: assertion delay, then deassertion filter
      // While the delay runs pgood is still 0, and the first sample outside the band ends
      // the qualification. The filter only counts once pgood is high.
      if (!in.ss_done[r] || down[r] || in.stale[r]) begin
        n.qualified[r] = 1'b0;
        n.out_count[r] = 0;
        n.pgood_timer[r] = 0;
      end else begin
        if (s.qualified[r] && s.pgood_timer[r] != 0) n.pgood_timer[r] = s.pgood_timer[r] - 1;
        if (in.sample_valid[r] && in_band(in.err[r], in.prot[r].pgood_band)) begin
          n.out_count[r] = 0;
          if (!s.qualified[r]) begin
            n.qualified[r] = 1'b1;
            n.pgood_timer[r] = int'(in.prot[r].pgood_delay) * 256;
          end
        end else if (in.sample_valid[r] && s.qualified[r]) begin
          if (s.pgood[r] && s.out_count[r] < int'(in.prot[r].pgood_filter))
            n.out_count[r] = s.out_count[r] + 1;
          else begin
            n.qualified[r] = 1'b0;
            n.out_count[r] = 0;
            n.pgood_timer[r] = 0;
          end
        end
      end
      pgood_next = n.qualified[r] && n.pgood_timer[r] == 0;
      if (pgood_next && !s.pgood[r]) n.retry[r] = '0;
      n.pgood[r] = pgood_next;
    end

    // LOG WRITES, POP AND TIME
    // An entry is stored at the end of d+1 and counted from d+3; a stored
    // entry that is not counted yet still fills the log.
    n.log_valid = s.log_uncounted != 0;
    n.log_count = s.log_count + s.log_uncounted;
    n.log_uncounted = 0;
    n.write_now = s.write_next;
    n.write_next.delete();
    foreach (s.write_now[k]) begin
      automatic int unsigned held = s.log_count + s.log_uncounted + n.log_uncounted;
      if (held >= LOG_DEPTH) begin
        if (n.log_dropped < 65535) n.log_dropped++;
      end else begin
        n.log_mem[(s.log_head + held) % LOG_DEPTH] = s.write_now[k];
        n.log_uncounted++;
      end
    end
    if (in.log_pop && s.log_count != 0) begin
      n.log_head = (s.log_head + 1) % LOG_DEPTH;
      n.log_count--;
    end
    for (int r = 0; r < rails; r++) begin
      if (!starts[r]) continue;
      begin
        automatic logic [63:0] entry = {s.time_count, 7'd0, 1'(r), 4'd0, 4'(start_cause(s, r))};
        automatic fault_e cause = start_cause(s, r);
        if (cause == FAULT_CBC) entry[7:4] = s.trip_phase[r][0];
        if (cause == FAULT_OCP) entry[7:4] = s.trip_phase[r][1];
        if (slot_waiting(s, r)) begin
          if (n.log_dropped < 65535) n.log_dropped++;
        end else if (r == 1 && starts[0]) n.write_next.push_back(entry);
        else n.write_now.push_back(entry);
      end
    end
    n.time_count = s.time_count + 1;
    return n;
  endfunction

  // CUT HOLD AT THE GATE
  // A phase whose own stage flag cut its pulse ignores forced leading edges. The
  // hold ends at the phase's next scheduled leading edge or skipped period, and
  // for a phase outside the applied mask once the modulator stops requesting
  // HIGH. A safe request from a rail that is down is not a cut.
  function automatic logic cut_hold_next(logic held, logic flag, logic lead, logic forced,
                                         logic skipped, logic active, logic high_requested);
    if (flag) return 1'b1;
    if (!held || (lead && !forced) || skipped) return 1'b0;
    return active || high_requested;
  endfunction

  // CUT PULSE RESTART
  // A phase in the mask that was cut turns on again only at a leading edge of
  // its own schedule, a whole number of periods after its last scheduled
  // turn-on, and never at a forced turn-on. Times are in fine steps, and one
  // cycle either way is accepted.
  function automatic logic cut_restart_ok(longint turn_on, logic forced, longint scheduled,
                                          longint cut, int period);
    longint span = 32 * longint'(period);
    longint offset = (turn_on - scheduled) % span;
    if (forced || turn_on <= cut || turn_on - scheduled < span - 32) return 1'b0;
    return offset <= 32 || offset >= span - 32;
  endfunction
