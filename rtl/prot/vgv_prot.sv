// Protection unit with the gate override, rail shutdown, fault log, power good and alert.
module vgv_prot
  import vgv_pkg::*;
#(
    parameter bit RAIL1_EN = 1'b1
) (
    input  logic                clk,
    input  logic                rst_n,
    input  phase_mask_t         stage_fault,
           vgv_sample_if.sink   sample,
           vgv_meas_if.sink     meas,
           vgv_rail_if.sink     rail,
           vgv_pwm_if.sink      pwm,
           vgv_cfg_if.unit      cfg,
           vgv_safe_if.prot     safe,
           vgv_stat_if.prot_out stat,
    output logic                alert_oe
);

  localparam int unsigned CBC_W = 8;

  // ---------------------------------------------------------------------
  // STAGE-FAULT PINS
  // ---------------------------------------------------------------------
  // The second synchronizer flop is the decision register of the
  // cycle-by-cycle limit, and it reaches the gate with no further flop.
  phase_mask_t stage;

  vgv_sync #(
      .WIDTH(NUM_PHASES)
  ) u_stage_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(stage_fault),
      .sync_out(stage)
  );

  assign stat.stage_fault = stage;

  // ---------------------------------------------------------------------
  // PHASE ASSIGNMENT
  // ---------------------------------------------------------------------
  logic        [NUM_PHASES-1:0] phase_rail;
  phase_mask_t                  phase_enable;
  phase_mask_t [ NUM_RAILS-1:0] on_rail;

  for (genvar p = 0; p < NUM_PHASES; p++) begin : g_assign
    assign phase_rail[p]   = RAIL1_EN && cfg.phase[p].rail;
    assign phase_enable[p] = cfg.phase[p].enable;
    for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail
      assign on_rail[r][p] = phase_enable[p] && (phase_rail[p] == 1'(r));
    end
  end

  // ---------------------------------------------------------------------
  // CYCLE-BY-CYCLE COUNT AND PHASE CURRENT PER PHASE
  // ---------------------------------------------------------------------
  phase_mask_t cbc_hit;
  phase_mask_t ocp_hit;

  for (genvar p = 0; p < NUM_PHASES; p++) begin : g_phase
    logic                    seen_q;
    logic        [CBC_W-1:0] count_q;
    logic                    period_flag;
    logic                    clear;
    logic        [CBC_W-1:0] cbc_count;
    logic        [     11:0] ocp_level;
    logic signed [  CUR_W:0] current;

    assign cbc_count = cfg.prot[phase_rail[p]].cbc_count;
    assign ocp_level = cfg.prot[phase_rail[p]].ocp_level;
    assign clear = !rail.run[phase_rail[p]] || cfg.fault_clear[phase_rail[p]];
    assign period_flag = seen_q || stage[p];
    assign cbc_hit[p] = pwm.lead[p] && period_flag && (cbc_count != '0) &&
        ({1'b0, count_q} + 1'b1 >= {1'b0, cbc_count});
    assign current = (CUR_W + 1)'(meas.phase_cur[p]);
    assign ocp_hit[p] = meas.phase_valid[p] && (current > $signed({1'b0, ocp_level}));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        seen_q  <= 1'b0;
        count_q <= '0;
      end else if (clear) begin
        seen_q  <= 1'b0;
        count_q <= '0;
      end else if (pwm.lead[p]) begin
        seen_q <= 1'b0;
        if (!period_flag) count_q <= '0;
        else if (count_q != '1) count_q <= count_q + 1'b1;
      end else if (stage[p]) begin
        seen_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------
  // OVER-TEMPERATURE AND INPUT UNDER-VOLTAGE
  // ---------------------------------------------------------------------
  logic otp_q;
  logic uvlo_q;
  logic vin_wait_q;  // no Vin result at or above uvlo_on since reset

  // Vin is unknown until its first result, so an enabled rail is held down
  // from reset by vin_wait_q. It is not a measured fault and sets no flag.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      otp_q      <= 1'b0;
      uvlo_q     <= 1'b0;
      vin_wait_q <= 1'b1;
    end else begin
      if (meas.temp_valid) begin
        if (meas.temp >= $signed(cfg.prot_glb.otp_level)) otp_q <= 1'b1;
        else if (meas.temp <= $signed(cfg.prot_glb.otp_clear)) otp_q <= 1'b0;
      end
      if (meas.vin_valid) begin
        if (meas.vin < cfg.prot_glb.uvlo_off) uvlo_q <= 1'b1;
        else if (meas.vin >= cfg.prot_glb.uvlo_on) begin
          uvlo_q     <= 1'b0;
          vin_wait_q <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // RAILS
  // ---------------------------------------------------------------------
  logic       [NUM_RAILS-1:0] down;
  logic       [NUM_RAILS-1:0] down_low;
  logic       [NUM_RAILS-1:0] start;
  fault_e     [NUM_RAILS-1:0] start_cause;
  phase_idx_t [NUM_RAILS-1:0] start_phase;
  logic       [NUM_RAILS-1:0] pgood;
  logic       [          8:0] flags_next  [NUM_RAILS];

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail
    if (r == 0 || RAIL1_EN) begin : g_on
      vgv_prot_rail u_rail (
          .clk         (clk),
          .rst_n       (rst_n),
          .cfg         (cfg.prot[r]),
          .fault_clear (cfg.fault_clear[r]),
          .run         (rail.run[r]),
          .stopping    (rail.state[r] == RAIL_STOP),
          .ss_done     (rail.ss_done[r]),
          .dac         (rail.dac[r]),
          .sample_valid(sample.valid[r]),
          .err         (sample.err[r]),
          .stale       (sample.stale[r]),
          .sense_fault (sample.sense_fault[r]),
          .sum_valid   (meas.rail_valid[r]),
          .sum_cur     (meas.rail_cur[r]),
          .cbc_hit     (cbc_hit & on_rail[r]),
          .ocp_hit     (ocp_hit & on_rail[r]),
          .otp         (otp_q),
          .uvlo        (uvlo_q),
          .vin_wait    (vin_wait_q && cfg.rail_enable[r]),
          .down        (down[r]),
          .down_low    (down_low[r]),
          .start       (start[r]),
          .start_cause (start_cause[r]),
          .start_phase (start_phase[r]),
          .pgood_q     (pgood[r]),
          .flags_next  (flags_next[r]),
          .stat        (stat.prot[r])
      );
    end else begin : g_off
      assign down[r]        = 1'b0;
      assign down_low[r]    = 1'b0;
      assign start[r]       = 1'b0;
      assign start_cause[r] = FAULT_NONE;
      assign start_phase[r] = '0;
      assign pgood[r]       = 1'b0;
      assign flags_next[r]  = '0;
      assign stat.prot[r]   = '0;
    end
  end

  // ---------------------------------------------------------------------
  // GATE OVERRIDE
  // ---------------------------------------------------------------------
  for (genvar p = 0; p < NUM_PHASES; p++) begin : g_safe
    assign safe.safe[p]     = stage[p] || (phase_enable[p] && down[phase_rail[p]]);
    assign safe.safe_low[p] = !stage[p] && phase_enable[p] && down_low[phase_rail[p]];
    assign safe.cut[p]      = stage[p];
  end

  assign safe.shutdown = down;
  assign safe.pgood    = pgood;

  // ---------------------------------------------------------------------
  // FAULT LOG
  // ---------------------------------------------------------------------
  vgv_prot_log u_log (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (start),
      .cause  (start_cause),
      .phase  (start_phase),
      .pop    (stat.log_pop),
      .head   (stat.log_head),
      .count  (stat.log_count),
      .dropped(stat.log_dropped),
      .written(stat.log_valid)
  );

  // ALERT
  always_ff @(posedge clk) begin
    if (!rst_n) alert_oe <= 1'b0;
    else alert_oe <= (|flags_next[0]) || (|flags_next[1]);
  end

endmodule
