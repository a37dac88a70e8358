  // ---------------------------------------------------------------------
  // PROTECTION DECISIONS
  // ---------------------------------------------------------------------

  // Over-voltage on one sample: the absolute output at or above the level,
  // or the sample at negative full scale
  function automatic logic ov_sample(dac_t dac, err_t err, dac_t level);
    return ov_full_scale(err) || vout_code(dac, err) >= level;
  endfunction
