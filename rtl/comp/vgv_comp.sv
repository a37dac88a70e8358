// Compensator: PID with two extra poles turning error samples into rail on-times.
module vgv_comp
  import vgv_pkg::*;
  import vgv_comp_pkg::*;
#(
    parameter bit RAIL1_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    vgv_sample_if.sink    sample_if,
    vgv_ontime_if.comp    ontime_if,
    vgv_table_if.comp     table_if,
    vgv_atr_if.sink       atr_if,
    vgv_preload_if.comp   preload_if,
    vgv_cfg_if.unit       cfg_if,
    vgv_stat_if.comp_out  stat_if,
    vgv_rail_if.comp_sink rail_if
);

  localparam int unsigned RAILS = RAIL1_EN ? NUM_RAILS : 1;

  logic  [NUM_RAILS-1:0]      sample_valid;
  logic  [NUM_RAILS-1:0]      run;

  pkf_t  [NUM_RAILS-1:0][1:0] pkf;
  pkf_t  [NUM_RAILS-1:0][1:0] pkf_alt;
  ps_t   [NUM_RAILS-1:0]      ps;
  ps_t   [NUM_RAILS-1:0]      ps_alt;
  time_t [NUM_RAILS-1:0]      max_on;
  time_t [NUM_RAILS-1:0]      max_on_alt;
  time_t [NUM_RAILS-1:0]      min_pulse;
  logic  [NUM_RAILS-1:0]      max_below_min;
  logic  [NUM_RAILS-1:0]      max_alt_below_min;
  logic  [NUM_RAILS-1:0]      min_nonzero;
  logic  [NUM_RAILS-1:0]      ready;
  logic  [NUM_RAILS-1:0]      int_bound;
  duty_t [NUM_RAILS-1:0]      duty;

  // Rail 1 bits of start, send_b and the preload go unread when RAIL1_EN is 0.
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [NUM_RAILS-1:0]      start;
  logic  [NUM_RAILS-1:0]      send_b;
  logic  [NUM_RAILS-1:0]      preload_req;
  logic  [NUM_RAILS-1:0]      preload_use_duty;
  duty_t [NUM_RAILS-1:0]      preload_duty;
  logic  [NUM_RAILS-1:0]      settle;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [NUM_RAILS-1:0]      flag_hi;
  logic  [NUM_RAILS-1:0]      flag_lo;

  // RAIL MASK
  always_comb begin
    sample_valid = '0;
    run          = '0;
    for (int r = 0; r < RAILS; r++) begin
      sample_valid[r] = sample_if.valid[r];
      run[r]          = rail_if.run[r];
    end
  end

  // PRELOAD SOURCES
  // The start preload of the reference unit wins over a phase-manager preload in the same
  // cycle. A later request of either kind replaces a pending one. After the reference unit has
  // preloaded the forced-CCM duty at an event in light load, the KEEP of the exit is ignored,
  // because it would move the PD part that the handback runs on into the integrator.
  always_comb begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      preload_req[r] = (preload_if.req[r] && (preload_if.use_duty[r] || !rail_if.event_preload[r]))
          || rail_if.start[r];
      preload_use_duty[r] = preload_if.use_duty[r] || rail_if.start[r];
      preload_duty[r] = rail_if.start[r] ? rail_if.start_duty[r] : preload_if.duty[r];
    end
  end

  // INTEGRATOR HOLD
  assign settle = atr_if.settle | rail_if.hold;

  // FRAME START
  // A frame starts in the port cycle even when rail 1 waits behind rail 0 in stage A. A frame
  // started with the late stage A could still be running at the next sample of the rail.
  assign start = sample_valid & run;

  // SHARED FAST PATH
  vgv_comp_fast u_fast (
      .clk              (clk),
      .rst_n            (rst_n),
      .sample_valid     (sample_valid),
      .sample_err       (sample_if.err),
      .run              (run),
      .frozen           (atr_if.active),
      .bank_sel         (cfg_if.bank_sel),
      .apply            (ontime_if.apply),
      .pkf              (pkf),
      .pkf_alt          (pkf_alt),
      .ps               (ps),
      .ps_alt           (ps_alt),
      .max_on           (max_on),
      .max_on_alt       (max_on_alt),
      .min_pulse        (min_pulse),
      .max_below_min    (max_below_min),
      .max_alt_below_min(max_alt_below_min),
      .min_nonzero      (min_nonzero),
      .send_b           (send_b),
      .valid_q          (ontime_if.valid),
      .ontime_q         (ontime_if.ontime),
      .ontime_next_q    (ontime_if.ontime_next),
      .flag_hi_q        (flag_hi),
      .flag_lo_q        (flag_lo)
  );

  // PER-RAIL STATE
  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail
    if (r < RAILS) begin : g_on
      vgv_comp_rail u_rail (
          .clk                (clk),
          .rst_n              (rst_n),
          .run                (run[r]),
          .start              (start[r]),
          .start_err          (sample_if.err[r]),
          .start_bank         (cfg_if.bank_sel[r]),
          .start_frozen       (atr_if.active[r]),
          .start_settle       (settle[r]),
          .send_b             (send_b[r]),
          .flag_hi            (flag_hi[r]),
          .flag_lo            (flag_lo[r]),
          .preload_req        (preload_req[r]),
          .preload_use_duty   (preload_use_duty[r]),
          .preload_duty       (preload_duty[r]),
          .preload_start      (rail_if.start[r]),
          .table_req          (table_if.req[r]),
          .table_period       (table_if.period[r]),
          .apply              (ontime_if.apply[r]),
          .ready_q            (ready[r]),
          .max_duty           (cfg_if.pwm[r].max_duty),
          .min_on             (cfg_if.pwm[r].min_on),
          .dead_rise          (cfg_if.pwm[r].dead_rise),
          .comp               (cfg_if.comp[r]),
          .bank               (cfg_if.bank[r]),
          .pkf_q              (pkf[r]),
          .pkf_alt_q          (pkf_alt[r]),
          .ps_q               (ps[r]),
          .ps_alt_q           (ps_alt[r]),
          .max_on_q           (max_on[r]),
          .max_on_alt_q       (max_on_alt[r]),
          .min_pulse_q        (min_pulse[r]),
          .max_below_min_q    (max_below_min[r]),
          .max_alt_below_min_q(max_alt_below_min[r]),
          .min_nonzero_q      (min_nonzero[r]),
          .int_bound_q        (int_bound[r]),
          .duty_q             (duty[r])
      );
    end else begin : g_off
      assign pkf[r]               = '0;
      assign pkf_alt[r]           = '0;
      assign ps[r]                = '0;
      assign ps_alt[r]            = '0;
      assign max_on[r]            = '0;
      assign max_on_alt[r]        = '0;
      assign min_pulse[r]         = '0;
      assign max_below_min[r]     = 1'b0;
      assign max_alt_below_min[r] = 1'b0;
      assign min_nonzero[r]       = 1'b0;
      assign ready[r]             = 1'b0;
      assign int_bound[r]         = 1'b0;
      assign duty[r]              = '0;
    end
  end

  assign table_if.ready = ready;

  // STATUS
  always_comb begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      stat_if.comp[r].clamp_hi  = flag_hi[r];
      stat_if.comp[r].clamp_lo  = flag_lo[r];
      stat_if.comp[r].int_bound = int_bound[r];
      stat_if.comp[r].duty      = duty[r];
    end
  end

endmodule
