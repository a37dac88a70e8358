// Fault decisions, shutdown response and power good of one rail.
module vgv_prot_rail
  import vgv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // SETTINGS AND COMMANDS
    input prot_cfg_t cfg,
    input logic      fault_clear,

    // RAIL AND SENSE
    input logic     run,
    input logic     stopping,
    input logic     ss_done,
    input dac_t     dac,
    input logic     sample_valid,
    input err_t     err,
    input logic     stale,
    input logic     sense_fault,
    input logic     sum_valid,
    input cur_sum_t sum_cur,

    // PER-PHASE HITS, ALREADY QUALIFIED BY PHASE ENABLE AND RAIL
    input phase_mask_t cbc_hit,
    input phase_mask_t ocp_hit,

    // GLOBAL FAULTS
    input logic otp,
    input logic uvlo,
    input logic vin_wait, // enabled while Vin is unknown, held without a fault

    // RESULTS
    output logic                  down,         // safe request for every phase of the rail
    output logic                  down_low,     // crowbar: low side on while down for OVP
    output logic                  start,        // a shutdown starts, log an entry
    output fault_e                start_cause,
    output phase_idx_t            start_phase,
    output logic                  pgood_q,
    output logic            [8:0] flags_next,
    output prot_rail_stat_t       stat
);

  localparam int unsigned MARGIN_W = DAC_W + 2;
  localparam int unsigned TIMER_W = 24;
  localparam int unsigned FILTER_W = PGOOD_FILTER_W;
  localparam int unsigned DELAY_W = PGOOD_DELAY_W + 8;  // 256-cycle units
  localparam err_t ERR_NEG_FULL = err_t'(-256);

  typedef logic signed [MARGIN_W-1:0] margin_t;

  // The per-phase levels are compared in the phase slices of vgv_prot.
  logic unused;
  assign unused = ^{cfg.ocp_level, cfg.cbc_count};

  function automatic phase_idx_t lowest(input phase_mask_t mask);
    lowest = '0;
    for (int p = NUM_PHASES - 1; p >= 0; p--) begin
      if (mask[p]) lowest = phase_idx_t'(p);
    end
  endfunction

  // ---------------------------------------------------------------------
  // VOLTAGE MARGINS
  // ---------------------------------------------------------------------
  // dac - 2e > ovp becomes 2e < dac - ovp, so the sample meets one compare
  // against a margin formed a cycle ahead from the DAC code of cycle n.
  margin_t ovp_margin_q;
  margin_t uvp_margin_q;
  margin_t err_twice;
  logic signed [CUR_SUM_W:0] sum_wide;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ovp_margin_q <= '0;
      uvp_margin_q <= '0;
    end else begin
      ovp_margin_q <= margin_t'({1'b0, dac}) - margin_t'({1'b0, cfg.ovp_level});
      uvp_margin_q <= margin_t'({1'b0, dac}) - margin_t'({1'b0, cfg.uvp_level});
    end
  end

  assign err_twice = margin_t'(err) <<< 1;
  assign sum_wide  = (CUR_SUM_W + 1)'(sum_cur);

  // A stop ramps the DAC down faster than an unloaded output can follow, so
  // the error saturates there without any over-voltage. In stop a full-scale
  // sample trips only through the margin, which then holds a lower bound.

  // ---------------------------------------------------------------------
  // DECISIONS
  // ---------------------------------------------------------------------
  logic       cbc_q;
  logic       ocp_q;
  logic       tocp_q;
  logic       ovp_q;
  logic       uvp_q;
  logic       sense_q;
  phase_idx_t cbc_phase_q;
  phase_idx_t ocp_phase_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cbc_q       <= 1'b0;
      ocp_q       <= 1'b0;
      tocp_q      <= 1'b0;
      ovp_q       <= 1'b0;
      uvp_q       <= 1'b0;
      sense_q     <= 1'b0;
      cbc_phase_q <= '0;
      ocp_phase_q <= '0;
    end else begin
      cbc_q <= run && (|cbc_hit);
      ocp_q <= run && (|ocp_hit);
      tocp_q <= run && sum_valid && (sum_wide > $signed({1'b0, cfg.tocp_level}));
      ovp_q <= run && sample_valid &&
          (((err == ERR_NEG_FULL) && !stopping) || (err_twice < ovp_margin_q));
      uvp_q <= ss_done && sample_valid && (err_twice > uvp_margin_q);
      sense_q <= run && sense_fault;
      cbc_phase_q <= lowest(cbc_hit);
      ocp_phase_q <= lowest(ocp_hit);
    end
  end

  // ---------------------------------------------------------------------
  // SHUTDOWN AND RESPONSE
  // ---------------------------------------------------------------------
  logic                 latch_q;
  logic   [TIMER_W-1:0] timer_q;
  logic   [        3:0] retry_q;
  fault_e               cause_q;
  logic                 global_q;
  logic   [        8:0] flags_q;
  logic                 global_down;
  logic                 rail_trip;
  logic                 rail_start;
  logic                 global_start;
  logic                 hold;
  logic                 released;
  logic                 latch_now;
  logic   [TIMER_W-1:0] off_time;
  fault_e               cause_now;
  logic                 pgood_next;
  logic                 err_in_band;
  logic   [        8:0] flag_set;

  assign global_down = otp || uvlo;
  assign rail_trip = cbc_q || ocp_q || tocp_q || ovp_q || uvp_q || sense_q;
  assign hold = latch_q || (timer_q != '0);

  // A clear releases the rail, so a decision in the same cycle starts afresh.
  assign released = fault_clear || !(hold || global_q);
  assign rail_start = rail_trip && released;
  assign global_start = global_down && released;
  assign start = rail_start || global_start;

  always_comb begin
    start_cause = FAULT_NONE;
    start_phase = '0;
    if (cbc_q) begin
      start_cause = FAULT_CBC;
      start_phase = cbc_phase_q;
    end else if (ocp_q) begin
      start_cause = FAULT_OCP;
      start_phase = ocp_phase_q;
    end else if (tocp_q) start_cause = FAULT_TOCP;
    else if (ovp_q) start_cause = FAULT_OVP;
    else if (uvp_q) start_cause = FAULT_UVP;
    else if (otp) start_cause = FAULT_OTP;
    else if (uvlo) start_cause = FAULT_UVLO;
    else if (sense_q) start_cause = FAULT_SENSE;
  end

  // The clear acts first, so a decision in its cycle sees a retry count of 0.
  assign latch_now = cfg.latch_off ||
      ((cfg.retries != '0) && (retry_q >= cfg.retries) && !fault_clear);
  assign off_time = {(cfg.hiccup_time == '0) ? 16'd1 : cfg.hiccup_time, 8'h00};
  assign cause_now = start ? start_cause : cause_q;
  assign down = rail_trip || global_down || hold || vin_wait;
  assign down_low = down && cfg.ovp_low && (cause_now == FAULT_OVP);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      latch_q  <= 1'b0;
      timer_q  <= '0;
      retry_q  <= '0;
      cause_q  <= FAULT_NONE;
      global_q <= 1'b0;
    end else begin
      global_q <= global_down;

      if (rail_start) begin
        latch_q <= latch_now;
        timer_q <= latch_now ? '0 : off_time;
      end else if (fault_clear) begin
        latch_q <= 1'b0;
        timer_q <= '0;
      end else if (timer_q != '0) begin
        timer_q <= timer_q - 1'b1;
      end

      if (fault_clear || (pgood_next && !pgood_q)) retry_q <= '0;
      else if ((timer_q == TIMER_W'(1)) && !rail_start && (retry_q != '1))
        retry_q <= retry_q + 1'b1;

      if (start) cause_q <= start_cause;
      else if (fault_clear) cause_q <= FAULT_NONE;
    end
  end

  // ---------------------------------------------------------------------
  // FLAGS
  // ---------------------------------------------------------------------
  // OTP and UVLO set their flag in every cycle they hold, so software cannot
  // clear the alert while the global fault lasts.
  always_comb begin
    flag_set = '0;
    flag_set[int'(FAULT_CBC)-1] = cbc_q;
    flag_set[int'(FAULT_OCP)-1] = ocp_q;
    flag_set[int'(FAULT_TOCP)-1] = tocp_q;
    flag_set[int'(FAULT_OVP)-1] = ovp_q;
    flag_set[int'(FAULT_UVP)-1] = uvp_q;
    flag_set[int'(FAULT_OTP)-1] = otp;
    flag_set[int'(FAULT_UVLO)-1] = uvlo;
    flag_set[int'(FAULT_SENSE)-1] = sense_q;
  end

  assign flags_next = (fault_clear ? '0 : flags_q) | flag_set;

  always_ff @(posedge clk) begin
    if (!rst_n) flags_q <= '0;
    else flags_q <= flags_next;
  end

  // ---------------------------------------------------------------------
  // POWER GOOD
  // ---------------------------------------------------------------------
  logic                eligible;
  logic                band_q;  // qualified, in band after the filter
  logic [FILTER_W-1:0] out_count_q;  // consecutive samples out of the band
  logic [ DELAY_W-1:0] delay_q;  // cycles left of the assertion delay
  logic                band_next;
  logic [FILTER_W-1:0] out_count_next;
  logic [ DELAY_W-1:0] delay_next;
  logic                delay_done;
  logic                filter_full;

  assign err_in_band = ($signed(
      {err[ERR_W-1], err}
  ) <= $signed(
      {2'b00, cfg.pgood_band}
  )) && ($signed(
      {err[ERR_W-1], err}
  ) >= -$signed(
      {2'b00, cfg.pgood_band}
  ));

  assign eligible = ss_done && !down && !stale;
  assign filter_full = out_count_q >= cfg.pgood_filter;
  assign delay_done = delay_q <= DELAY_W'(1);

  // Qualification and filter
  always_comb begin
    band_next      = band_q;
    out_count_next = out_count_q;
    delay_next     = (delay_q != '0) ? delay_q - 1'b1 : '0;
    pgood_next     = band_q && delay_done;

    if (sample_valid && err_in_band) begin
      out_count_next = '0;
      if (!band_q) begin
        band_next  = 1'b1;
        delay_next = {cfg.pgood_delay, 8'h00};
        pgood_next = (cfg.pgood_delay == '0);
      end
    end else if (sample_valid && band_q) begin
      if (filter_full || !pgood_q) begin
        band_next      = 1'b0;
        out_count_next = '0;
        delay_next     = '0;
        pgood_next     = 1'b0;
      end else begin
        out_count_next = out_count_q + 1'b1;
      end
    end

    // Shutdown, lost sense and the end of regulation act at once.
    if (!eligible) begin
      band_next      = 1'b0;
      out_count_next = '0;
      delay_next     = '0;
      pgood_next     = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      band_q      <= 1'b0;
      out_count_q <= '0;
      delay_q     <= '0;
      pgood_q     <= 1'b0;
    end else begin
      band_q      <= band_next;
      out_count_q <= out_count_next;
      delay_q     <= delay_next;
      pgood_q     <= pgood_next;
    end
  end

  // STATUS
  assign stat.cause       = cause_q;
  assign stat.latched     = latch_q;
  assign stat.retry_count = retry_q;
  assign stat.flags       = flags_q;

endmodule
