  // ---------------------------------------------------------------------
  // PHASE MANAGER AND BALANCE
  // Counts and currents in the units of the phase manager (0.125 A).
  // ---------------------------------------------------------------------

  typedef struct packed {
    int unsigned full;  // N_full
    int unsigned low;   // N_low
  } phm_limits_t;

  function automatic phm_limits_t phm_limits(int unsigned n_max, int unsigned n_min,
                                             int unsigned members);
    phm_limits_t out;
    int unsigned floor_count = (n_min > 1) ? n_min : 1;
    out.full = (n_max < members) ? n_max : members;
    out.low  = (floor_count < out.full) ? floor_count : out.full;
    return out;
  endfunction

  // Filter of the rail current, one step per wrap; I_f is the state >>> 2
  function automatic logic signed [17:0] phm_filter_step(logic signed [17:0] state,
                                                         cur_sum_t current);
    return state - (state >>> 2) + 18'(signed'(current));
  endfunction

  // Current the count decisions see: the larger of I_f and the present rail sum
  function automatic int phm_count_current(int filtered, int present);
    return (filtered > present) ? filtered : present;
  endfunction

  // Count that a current asks for: the lowest n with current <= n * add_level,
  // at most N_full
  function automatic int unsigned phm_add_count(int current, int unsigned add_level,
                                                phm_limits_t limits);
    int unsigned n = 1;
    if (limits.full == 0) return 0;
    while (n < limits.full && current > int'(n * add_level)) n++;
    return n;
  endfunction

  function automatic logic phm_add_due(int current, int unsigned count, int unsigned add_level,
                                       phm_limits_t limits);
    return count < limits.full && phm_add_count(current, add_level, limits) > count;
  endfunction

  function automatic logic phm_drop_due(int current, int unsigned count, int unsigned drop_level,
                                        phm_limits_t limits);
    return count > limits.low && current < int'((count - 1) * drop_level);
  endfunction

  // Counts at which a steady filtered current neither adds nor drops
  function automatic logic phm_count_stable(int filtered, int unsigned count,
                                            int unsigned add_level, int unsigned drop_level,
                                            phm_limits_t limits);
    if (count < limits.low || count > limits.full) return 1'b0;
    return !phm_add_due(filtered, count, add_level, limits) &&
        !phm_drop_due(filtered, count, drop_level, limits);
  endfunction

  // Duty of the preload at a light-load entry: the minimum pulse at the period of the table,
  // from the table's floor(2^20 / P) and rounded up
  function automatic duty_t phm_entry_duty(int unsigned min_on, int unsigned dead_rise,
                                           int unsigned period);
    longint unsigned recip = 64'(1 << 20) / 64'(period);
    longint unsigned duty = (64'(32 * min_on + dead_rise) * (recip + 1) + 511) >> 9;
    return (duty > 65535) ? 16'hFFFF : duty_t'(duty);
  endfunction

  // Kind of the preload at an apply: DUTY for a light-load entry acked with active low whose
  // requested light flag is still set in the cycle after the ack, KEEP otherwise
  function automatic logic phm_preload_duty(logic table_light, logic applied_light,
                                            logic active_at_ack, logic light_after_ack);
    return table_light && !applied_light && !active_at_ack && light_after_ack;
  endfunction

  // Leading edge of the k-th active phase, as the table builder places it
  function automatic int unsigned phm_offset(int unsigned k, int unsigned count, int unsigned period);
    return (2 * k * period + count) / (2 * count);
  endfunction

  // BALANCE WEIGHTS AND ERRORS
  function automatic int unsigned bal_derate(int temperature, int unsigned knee,
                                             int unsigned slope);
    int unsigned d;
    if (temperature <= int'(knee)) return 0;
    d = (int'(temperature - int'(knee)) * slope) >> 4;
    return (d > 255) ? 255 : d;
  endfunction

  function automatic int unsigned bal_weight(int unsigned base, int unsigned derate);
    return (base > derate) ? base - derate : 0;
  endfunction

  function automatic longint bal_gain_corrected(int current, int unsigned gain);
    return longint'(sat_bits((wide_t'(current) * wide_t'(gain)) >>> 9, CUR_W));
  endfunction

  // e_k = G_k W - w_k S over the phases in the mask; zero elsewhere
  function automatic void bal_errors(input int current[NUM_PHASES],
                                     input int unsigned gain[NUM_PHASES],
                                     input int unsigned weight[NUM_PHASES],
                                     input phase_mask_t mask, output longint error[NUM_PHASES]);
    longint gain_sum = 0;
    longint weight_sum = 0;
    longint corrected[NUM_PHASES];
    for (int k = 0; k < NUM_PHASES; k++) begin
      corrected[k] = bal_gain_corrected(current[k], gain[k]);
      if (!mask[k]) continue;
      gain_sum += corrected[k];
      weight_sum += longint'(weight[k]);
    end
    for (int k = 0; k < NUM_PHASES; k++)
    error[k] = mask[k] ? corrected[k] * weight_sum - longint'(weight[k]) * gain_sum : 0;
  endfunction
