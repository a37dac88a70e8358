package vgv_model_pkg;
  import vgv_pkg::*;

  typedef logic signed [63:0] wide_t;

  // FIXED-POINT HELPERS
  function automatic wide_t sat_bits(wide_t value, int unsigned bits);
    wide_t top;
    wide_t bottom;
    top = (wide_t'(1) <<< (bits - 1)) - 1;
    bottom = -(wide_t'(1) <<< (bits - 1));
    if (value > top) return top;
    if (value < bottom) return bottom;
    return value;
  endfunction

  function automatic wide_t floor_shift(wide_t value, int unsigned bits);
    return value >>> bits;
  endfunction

  function automatic wide_t clamp_range(wide_t value, wide_t low, wide_t high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  // ---------------------------------------------------------------------
  // REFERENCE RAMP
  // ---------------------------------------------------------------------

  localparam int unsigned SLEW_TRACK = 50;  // pre-bias tracking slew code
  localparam int signed PAUSE_ERR = -129;  // falling ramp waits at or below this error
  localparam int unsigned TAPER_MAX = 8;  // a larger taper shift acts as this one

  typedef struct packed {
    rail_state_e state;
    dac_t        target;    // target register of the rail
    logic        fast;      // last target came from fast-VID with fast set
    dac_t        measured;  // registered sat(dac - 2 err) of the previous cycle
    err_t        err;       // sample register
    logic        stale;
  } ramp_in_t;

  function automatic wide_t ramp_step_size(int unsigned slew_code);
    return wide_t'(clamp_range(wide_t'(slew_code), wide_t'(SLEW_MIN), wide_t'(SLEW_MAX))) *
        SLEW_UNIT;
  endfunction

  // One move toward a target, landing on it when within the step
  function automatic ref_t ramp_toward(ref_t vref, ref_t target, wide_t step);
    wide_t now;
    wide_t goal;
    now  = wide_t'(vref);
    goal = wide_t'(target);
    if (goal - now <= step && now - goal <= step) return target;
    if (goal > now) return ref_t'(now + step);
    return ref_t'(now - step);
  endfunction

  // Shaped step: the distance of the shifted reference and target, held
  // between s/16 and s. The shift is applied to each value before the
  // difference, so the low bits of the two do not cancel.
  function automatic wide_t taper_step(ref_t vref, ref_t target, wide_t step, logic [3:0] taper);
    int unsigned shift;
    wide_t distance;
    wide_t floor_step;
    shift = (taper > TAPER_MAX) ? TAPER_MAX : int'(taper);
    distance = wide_t'(target >> shift) - wide_t'(vref >> shift);
    if (distance < 0) distance = -distance;
    floor_step = step >>> 4;
    if (distance >= step) return step;
    if (distance <= floor_step) return floor_step;
    return distance;
  endfunction

  // Taper shift of an update, from the state of the update cycle
  function automatic logic [3:0] taper_shift(rail_state_e state, ref_cfg_t cfg);
    case (state)
      RAIL_SOFTSTART: return cfg.ss_taper;
      RAIL_REGULATE: return cfg.vid_taper;
      default: return '0;
    endcase
  endfunction

  // Measured output in DAC LSB, also the absolute voltage seen by protection
  function automatic dac_t vout_code(dac_t dac, err_t err);
    return dac_t'(clamp_range(wide_t'(dac) - 2 * wide_t'(err), 0, (1 << DAC_W) - 1));
  endfunction

  // Ramp target of the state of the update cycle
  function automatic ref_t ramp_goal(ramp_in_t in);
    case (in.state)
      RAIL_SOFTSTART, RAIL_REGULATE: return {in.target, REF_FRAC_W'(0)};
      RAIL_STOP: return '0;
      default: return {in.measured, REF_FRAC_W'(0)};
    endcase
  endfunction

  // Move of one update before the falling-ramp pause, with cfg the configuration of the
  // previous cycle
  function automatic ref_t ramp_move(ref_t vref, ramp_in_t in, ref_cfg_t cfg);
    ref_t        goal = ramp_goal(in);
    int unsigned slew;
    wide_t       step;

    case (in.state)
      RAIL_SOFTSTART, RAIL_STOP: slew = int'(cfg.ss_slew);
      RAIL_REGULATE: slew = in.fast ? SLEW_TRACK : int'(cfg.slew);
      default: slew = SLEW_TRACK;
    endcase

    // Pre-bias tracking stops while samples are missing
    if (in.stale && !(in.state inside {RAIL_SOFTSTART, RAIL_REGULATE, RAIL_STOP})) return vref;

    step = ramp_step_size(slew);
    if (in.state inside {RAIL_SOFTSTART, RAIL_REGULATE})
      step = taper_step(vref, goal, step, taper_shift(in.state, cfg));
    return ramp_toward(vref, goal, step);
  endfunction

  // Reference after one update (every eighth cycle)
  function automatic ref_t ramp_update(ref_t vref, ramp_in_t in, ref_cfg_t cfg);
    ref_t next = ramp_move(vref, in, cfg);
    if (ramp_paused(vref, next, in)) return vref;
    return next;
  endfunction

  // Falling-ramp pause, which ends a soft start or a stop instead
  function automatic bit ramp_paused(ref_t vref, ref_t next, ramp_in_t in);
    return in.state inside {RAIL_SOFTSTART, RAIL_REGULATE, RAIL_STOP} && next < vref &&
        wide_t'(in.err) <= wide_t'(PAUSE_ERR);
  endfunction

  // SEQUENCING AT AN UPDATE
  // Soft start and stop end at the update at which the reference lands on its target or a
  // falling update is paused. A paused end leaves the reference where it was.
  function automatic bit ramp_ends(ref_t vref, ramp_in_t in, ref_cfg_t cfg);
    ref_t next = ramp_move(vref, in, cfg);
    if (!(in.state inside {RAIL_SOFTSTART, RAIL_STOP})) return 1'b0;
    return ramp_paused(vref, next, in) || next == ramp_goal(in);
  endfunction

  // State after an update, before any stop condition or shutdown of the same cycle
  function automatic rail_state_e update_state(ref_t vref, ramp_in_t in, ref_cfg_t cfg);
    if (!ramp_ends(vref, in, cfg)) return in.state;
    return (in.state == RAIL_SOFTSTART) ? RAIL_REGULATE : RAIL_OFF;
  endfunction

  // The update lands a ramp of soft start or regulate on its target, which ends ramp_busy and
  // pulses settled. A soft start that ends on a pause keeps ramp_busy into regulate.
  function automatic bit ramp_lands(ref_t vref, ramp_in_t in, ref_cfg_t cfg);
    return in.state inside {RAIL_SOFTSTART, RAIL_REGULATE} &&
        ramp_update(vref, in, cfg) == ramp_goal(in);
  endfunction

  // LOAD LINE AND DAC
  function automatic logic signed [31:0] ll_filter_step(logic signed [31:0] filt, logic [3:0] shift,
                                                        cur_sum_t current);
    logic signed [31:0] scaled;
    scaled = 32'(signed'(current)) <<< (16 - shift);
    return filt - (filt >>> shift) + scaled;
  endfunction

  function automatic wide_t droop_code(logic [9:0] r_ll, logic signed [31:0] filt);
    return floor_shift(wide_t'(r_ll) * wide_t'(signed'(filt[31:16])), 10);
  endfunction

  function automatic dac_t dac_from_ref(ref_t vref, wide_t droop, rail_state_e state);
    wide_t applied;
    applied = (state inside {RAIL_REGULATE, RAIL_STOP}) ? droop : 0;
    return dac_t'(clamp_range(wide_t'(vref[REF_W-1:REF_FRAC_W]) - applied, 0, (1 << DAC_W) - 1));
  endfunction

  // START PRELOAD
  localparam int unsigned START_DELAY = 18;  // soft-start entry to the preload request
  localparam int START_MARGIN = 16;  // codes below the boot target

  // A soft-start preload is asked for while the output is below the boot target by the margin
  function automatic bit start_wanted(dac_t measured, dac_t boot_target);
    return int'(measured) + START_MARGIN < int'(boot_target);
  endfunction

  // Late regulate request: the applied light flag clears in a cycle in which the rail is in
  // regulate and stays there, and a regulate entry with the flag set still waits for it,
  // fall_hold is high, or the engine fired while the flag was set without an event request.
  // The exit under fall_hold asks for the duty of the DAC code, because the KEEP of diode
  // emulation leaves the integrator far below it and the output undershoots. An exit on
  // current or by the host after no event gets only the KEEP of the phase manager, because
  // its DUTY clears the PD history and overshoots a rail that leaves light load on a slow
  // ramp. After an event request the exit makes none, because its DUTY clears the PD history
  // of the handback as well.
  function automatic bit late_request(rail_state_e state, rail_state_e state_next, bit light,
                                      bit light_before, bit entry_waiting, bit event_seen,
                                      bit event_preload, bit fall_hold);
    return state == RAIL_REGULATE && state_next == RAIL_REGULATE && !light && light_before &&
        (entry_waiting || fall_hold || (event_seen && !event_preload));
  endfunction

  // Event request: the engine is active while the applied light flag is set and the event flag
  // is still clear, which is the cycle before the event flag rises, in a cycle in which the rail
  // is in regulate and stays there. It asks for the duty of the DAC code, so that the frozen
  // frames of the event hand back the duty of forced CCM.
  function automatic bit event_request(rail_state_e state, rail_state_e state_next, bit light,
                                       bit event_seen, bit active);
    return state == RAIL_REGULATE && state_next == RAIL_REGULATE && light && !event_seen && active;
  endfunction

  // Event flag of the next cycle: set by active while the light flag is set, clear while not
  function automatic bit light_event_next(bit event_seen, bit light, bit active);
    return light && (event_seen || active);
  endfunction

  // Event-request flag of the next cycle (rail event_preload): set by an event request while
  // the light flag is set, clear while not. The compensator ignores a KEEP request of the
  // phase manager in a cycle with the flag set.
  function automatic bit event_preload_next(bit event_preload, bit light, bit requested);
    return light && (event_preload || requested);
  endfunction

  // Flag of a paused falling ramp (rail fall_hold) in a new cycle, from the flag of the cycle
  // before, a falling update paused in it with the rail in regulate, and the ramp status and
  // settled band of that cycle. It rises after such an update and stays while the rail is in
  // regulate until HOLD_SAMPLES valid samples in a row inside the hold band end with ramp_busy
  // low (settled as the integrator hold takes it). The phase manager allows no light load while
  // it is set, because diode emulation cannot take the output down.
  function automatic bit fall_hold_next(bit held, bit paused_update, rail_state_e state, bit busy,
                                        bit settled);
    return state == RAIL_REGULATE && (paused_update || (held && !(!busy && settled)));
  endfunction

  // Output that the regulate preload is formed for: the target after the load line
  function automatic dac_t regulate_level(dac_t target, wide_t droop);
    return dac_t'(clamp_range(wide_t'(target) - droop, 0, (1 << DAC_W) - 1));
  endfunction

  // Duty Vout / Vin in 2^-16 of the period, from the measured output (0.5 mV)
  // and meas.vin (10 mV) of the cycle before the soft-start entry
  function automatic duty_t start_duty(dac_t measured, logic [11:0] vin);
    wide_t divisor;
    divisor = 20 * wide_t'(vin);
    if (vin == '0) return '0;
    if (wide_t'(measured) >= divisor) return '1;
    return duty_t'((wide_t'(measured) <<< 16) / divisor);
  endfunction

  // INTEGRATOR HOLD AFTER SOFT START
  localparam int HOLD_CYCLES = 4096;
  localparam int HOLD_ABOVE_CYCLES = 8192;  // a hold that starts with the output above the band
  localparam int HOLD_DROOP = 8;  // droop codes
  localparam int HOLD_BAND = 4;  // mV
  localparam int HOLD_SAMPLES = 64;

  typedef enum int {
    HOLD_RUNS,
    HOLD_WRITE,
    HOLD_DROOP_MOVE,
    HOLD_SETTLED,
    HOLD_CAME_DOWN,
    HOLD_TIME,
    HOLD_LEFT_REGULATE
  } hold_end_e;

  typedef struct {
    int        left;   // hold counter, the hold is on while it is above 0
    int        band;   // samples inside the band in a row, at most HOLD_SAMPLES - 1
    wide_t     droop;  // droop code of the regulate preload
    bit        above;  // the soft start behind the hold ended at a paused update
    hold_end_e ended;  // why the latest step ended a hold
  } hold_state_t;

  // One cycle of the hold. entry marks the cycle in which the regulate preload is decided,
  // which is the last cycle before regulate unless light load was still applied then, and
  // regulate_next that the rail is in regulate in the following cycle. paused tells at the
  // entry whether the soft start behind it ended at a paused falling update.
  function automatic hold_state_t hold_step(hold_state_t h, bit entry, bit paused,
                                            bit regulate_next, bit write, wide_t droop,
                                            bit valid, err_t err);
    hold_state_t next = h;
    bit in_band = int'(err) >= -HOLD_BAND && int'(err) <= HOLD_BAND;
    bit settled = valid && in_band && h.band == HOLD_SAMPLES - 1;
    bit moved = droop - h.droop > HOLD_DROOP || h.droop - droop > HOLD_DROOP;
    bit came_down = h.above && valid && int'(err) >= 0;

    if (entry) begin
      next.band  = 0;
      next.droop = droop;
      next.above = paused;
    end else if (valid) begin
      next.band = in_band ? ((h.band < HOLD_SAMPLES - 1) ? h.band + 1 : h.band) : 0;
    end

    if (!regulate_next) next.left = 0;
    else if (entry) next.left = write ? 0 : next.above ? HOLD_ABOVE_CYCLES : HOLD_CYCLES;
    else if (write || moved || settled || came_down) next.left = 0;
    else if (h.left > 0) next.left = h.left - 1;

    next.ended = HOLD_RUNS;
    if (h.left > 0 && next.left == 0) begin
      if (!regulate_next) next.ended = HOLD_LEFT_REGULATE;
      else if (write) next.ended = HOLD_WRITE;
      else if (moved) next.ended = HOLD_DROOP_MOVE;
      else if (settled) next.ended = HOLD_SETTLED;
      else if (came_down) next.ended = HOLD_CAME_DOWN;
      else next.ended = HOLD_TIME;
    end
    return next;
  endfunction

  // ---------------------------------------------------------------------
  // COMPENSATOR
  // State in units of 2^-32 duty, on-times in fine steps
  // ---------------------------------------------------------------------

  localparam int unsigned INT_W = 36;
  localparam int unsigned BOUND_SHIFT = 18;  // int_hi and int_lo are at 2^-14

  typedef enum logic [2:0] {
    FRAME_NORMAL      = 3'd0,
    FRAME_FROZEN      = 3'd1,
    FRAME_KEEP        = 3'd2,
    FRAME_DUTY        = 3'd3,
    FRAME_FROZEN_DUTY = 3'd4   // frozen frame that takes a DUTY preload
  } frame_mode_e;

  typedef enum logic [1:0] {
    INT_FREE = 2'd0,
    INT_HOLD = 2'd1,
    INT_HIGH = 2'd2,  // bounded at HI
    INT_LOW  = 2'd3   // bounded at LO
  } int_decision_e;

  typedef struct packed {
    wide_t integ;  // I
    wide_t pd_rest;  // R
    wide_t pd_next;  // Q
    wide_t sum;  // S
  } comp_state_t;

  typedef struct packed {
    wide_t raw;  // T before the clamp
    time_t ontime;  // T_out
    logic flag_hi;
    logic flag_lo;
    time_t max_on;
    time_t min_pulse;
  } comp_fast_t;

  typedef struct packed {
    comp_state_t   next;
    wide_t         pd;        // w of this frame
    int_decision_e decision;
    logic          pd_sat;    // w saturated
    logic          sum_sat;   // S' saturated
  } comp_frame_t;

  function automatic time_t max_on_time(coarse_t period, logic [7:0] max_duty);
    return time_t'((wide_t'(period) * wide_t'(max_duty)) >>> 3);
  endfunction

  function automatic time_t min_pulse_time(pwm_cfg_t pwm);
    return time_t'(wide_t'(pwm.min_on) * 32 + wide_t'(pwm.dead_rise));
  endfunction

  function automatic wide_t scaled_gain(coarse_t period, coef_bank_t bank);
    return wide_t'(period) * (wide_t'(bank.ki) + wide_t'(bank.b0));
  endfunction

  function automatic wide_t scaled_sum(coarse_t period, wide_t sum);
    return floor_shift(wide_t'(period) * sum, 8);
  endfunction

  // Fast path of one sample at one period
  function automatic comp_fast_t comp_fast(comp_state_t state, err_t err, coef_bank_t bank,
                                           coarse_t period, pwm_cfg_t pwm);
    comp_fast_t out;
    wide_t      sum;

    sum = scaled_gain(period, bank) * wide_t'(err) + scaled_sum(period, state.sum) + (1 << 18);
    out.raw = floor_shift(sum, 19);
    out.max_on = max_on_time(period, pwm.max_duty);
    out.min_pulse = min_pulse_time(pwm);
    out.flag_hi = out.raw > wide_t'(out.max_on);
    if (out.raw < 0) out.ontime = '0;
    else if (out.flag_hi) out.ontime = out.max_on;
    else out.ontime = time_t'(out.raw);
    out.flag_lo = out.ontime < out.min_pulse;
    return out;
  endfunction

  function automatic wide_t int_bound(wide_t value, comp_cfg_t limits,
                                      output int_decision_e decision);
    wide_t high;
    wide_t low;
    high = wide_t'(limits.int_hi) <<< BOUND_SHIFT;
    low = wide_t'(limits.int_lo) <<< BOUND_SHIFT;
    decision = INT_FREE;
    if (value > high) begin
      decision = INT_HIGH;
      return high;
    end
    if (value < low) begin
      decision = INT_LOW;
      return low;
    end
    return value;
  endfunction

  // Background update of one frame, with the flags of its own sample
  function automatic comp_frame_t comp_frame(comp_state_t state, err_t err, coef_bank_t bank,
                                             frame_mode_e mode, logic flag_hi, logic flag_lo,
                                             duty_t duty, comp_cfg_t limits,
                                             logic settle = 1'b0);
    comp_frame_t out;
    wide_t       e;
    wide_t       b0e;
    wide_t       b1e;
    wide_t       kie;
    wide_t       pd_raw;
    wide_t       sum_raw;

    e = wide_t'(err);
    b0e = (wide_t'(bank.b0) * e) <<< 8;
    b1e = (wide_t'(bank.b1) * e) <<< 8;
    kie = (wide_t'(bank.ki) * e) <<< 8;
    out.pd_sat = 1'b0;
    out.decision = INT_FREE;
    out.pd = 0;

    // the PD filter runs in frozen frames too; only the integrator stops
    if (mode inside {FRAME_NORMAL, FRAME_FROZEN, FRAME_FROZEN_DUTY}) begin
      pd_raw = b0e + state.pd_rest;
      out.pd = sat_bits(pd_raw, INT_W);
      out.pd_sat = out.pd != pd_raw;
      out.next.pd_rest = b1e + floor_shift(wide_t'(bank.a1) * out.pd, 16) + state.pd_next;
      out.next.pd_next = floor_shift(wide_t'(bank.a2) * out.pd, 16);
    end

    case (mode)
      FRAME_NORMAL: begin
        if (settle || (flag_hi && kie > 0) || (flag_lo && kie < 0)) begin
          out.decision   = INT_HOLD;
          out.next.integ = state.integ;
        end else begin
          out.next.integ = int_bound(state.integ + kie, limits, out.decision);
        end
      end
      FRAME_FROZEN: out.next.integ = state.integ;
      FRAME_FROZEN_DUTY: out.next.integ = int_bound(wide_t'(duty) <<< 16, limits, out.decision);
      FRAME_KEEP: begin
        out.next.pd_rest = b1e;
        out.next.pd_next = 0;
        out.next.integ   = int_bound(state.sum + kie - b1e, limits, out.decision);
      end
      default: begin
        out.next.pd_rest = 0;
        out.next.pd_next = 0;
        out.next.integ   = int_bound(wide_t'(duty) <<< 16, limits, out.decision);
      end
    endcase

    sum_raw = out.next.integ + out.next.pd_rest;
    out.next.sum = sat_bits(sum_raw, INT_W);
    out.sum_sat = out.next.sum != sum_raw;
    return out;
  endfunction

  function automatic logic comp_at_bound(comp_state_t state, comp_cfg_t limits);
    return state.integ == (wide_t'(limits.int_hi) <<< BOUND_SHIFT) ||
        state.integ == (wide_t'(limits.int_lo) <<< BOUND_SHIFT);
  endfunction

  // Status duty of a sample, from the state before its frame
  function automatic duty_t comp_duty(comp_state_t state, err_t err, coef_bank_t bank);
    wide_t gain;
    gain = wide_t'(bank.ki) + wide_t'(bank.b0);
    return duty_t'(clamp_range(
        floor_shift(state.sum + ((gain * wide_t'(err)) <<< 8), 16), 0, 65535
    ));
  endfunction

  function automatic frame_mode_e comp_mode(logic atr_active, logic preload_pending,
                                            logic use_duty);
    if (atr_active) return (preload_pending && use_duty) ? FRAME_FROZEN_DUTY : FRAME_FROZEN;
    if (preload_pending) return use_duty ? FRAME_DUTY : FRAME_KEEP;
    return FRAME_NORMAL;
  endfunction

  // First frame that starts at or after a DUTY request of the phase manager. The request needs
  // active low in the cycle before it, so an event that freezes this frame began in the request
  // cycle or later, and that start clears the request. Only a running frame takes it.
  function automatic frame_mode_e phm_duty_mode(logic frozen);
    return frozen ? FRAME_FROZEN : FRAME_DUTY;
  endfunction

  // ---------------------------------------------------------------------
  // EDGE SCHEDULING
  // ---------------------------------------------------------------------

  function automatic time_t edge_min(pwm_cfg_t pwm);
    return min_pulse_time(pwm);
  endfunction

  // Edge register written for an on-time, min_edge winning when the limits cross
  function automatic time_t edge_value(time_t ontime, trim_t trim, time_t max_on, time_t min_edge);
    wide_t value;
    value = wide_t'(ontime) + wide_t'(trim);
    if (value > wide_t'(max_on)) value = wide_t'(max_on);
    if (value < wide_t'(min_edge)) value = wide_t'(min_edge);
    return time_t'(value);
  endfunction

  function automatic logic edge_skip(time_t ontime, time_t min_edge);
    return ontime < min_edge;
  endfunction

  // Leading-edge offset of the k-th active phase, round(kP/N) with halves up
  function automatic coarse_t phase_offset(int unsigned k, int unsigned count, coarse_t period);
    return coarse_t'((2 * k * period + count) / (2 * count));
  endfunction

  // Cycles from a trailing edge at fine code f to the earliest leading edge
  function automatic int unsigned min_off_cycles(pwm_cfg_t pwm, fine_t fine);
    return (int'(pwm.min_off) * 32 + int'(pwm.dead_fall) + int'(fine) + 31) >> 5;
  endfunction

  // Diode-emulation low interval in cycles after a trailing edge
  function automatic int unsigned de_low_cycles(time_t edge_reg, pwm_cfg_t pwm,
                                                logic [7:0] de_ratio);
    wide_t by_ratio;
    wide_t floor_cycles;
    by_ratio = floor_shift((wide_t'(edge_reg) - wide_t'(pwm.dead_rise)) * wide_t'(de_ratio), 8);
    floor_cycles = (wide_t'(edge_reg[FINE_W-1:0]) + wide_t'(pwm.dead_fall) + 63) >>> 5;
    return int'((by_ratio > floor_cycles) ? by_ratio : floor_cycles);
  endfunction

  // The trigger leads the centre of the high interval, (edge + dead_rise) / 2
  // after the turn-on edge, by the 3 cycles from trigger to conversion.
  function automatic logic mid_on_due(int unsigned local_count, time_t edge_reg, dead_t dead_rise);
    return local_count * 64 + 160 >= int'(edge_reg) + int'(dead_rise);
  endfunction

  // ---------------------------------------------------------------------
  // PROTECTION
  // Only what the specification fixes today: the absolute output, the
  // full-scale rule, the phases each cause reaches and the safe state.
  // ---------------------------------------------------------------------

  function automatic logic ov_full_scale(err_t err);
    return err == err_t'(-256);
  endfunction

  // Phases a rail-level fault shuts down (a bare stage flag cuts only its own phase)
  function automatic phase_mask_t fault_phases(fault_e cause, logic rail,
                                               phase_cfg_t [NUM_PHASES-1:0] phases);
    phase_mask_t mask;
    for (int k = 0; k < NUM_PHASES; k++) begin
      case (cause)
        FAULT_OTP, FAULT_UVLO: mask[k] = 1'b1;
        FAULT_NONE: mask[k] = 1'b0;
        default: mask[k] = phases[k].enable && phases[k].rail == rail;
      endcase
    end
    return mask;
  endfunction

  function automatic logic safe_is_low(fault_e cause, logic ovp_low);
    return cause == FAULT_OVP && ovp_low;
  endfunction

  `include "model/vgv_model_atr.svh"
  `include "model/vgv_model_phm.svh"
  `include "model/vgv_model_prot.svh"

endpackage
