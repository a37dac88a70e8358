// Formal harness of the stage-fault path from the pins through protection to the gates.
module vgv_prot_gate_formal
  import vgv_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input phase_mask_t stage_fault,

    // FREE UNIT INPUTS
    input logic          [ NUM_RAILS-1:0]      sample_valid,
    input err_t          [ NUM_RAILS-1:0]      sample_err,
    input logic          [ NUM_RAILS-1:0]      sample_stale,
    input logic          [ NUM_RAILS-1:0]      sample_sense_fault,
    input phase_mask_t                         phase_valid,
    input cur_t          [NUM_PHASES-1:0]      phase_cur,
    input logic          [ NUM_RAILS-1:0]      rail_valid,
    input cur_sum_t      [ NUM_RAILS-1:0]      rail_cur,
    input logic                                vin_valid,
    input vt_t                                 vin,
    input logic                                temp_valid,
    input logic signed   [      VT_W-1:0]      temp,
    input rail_state_e   [ NUM_RAILS-1:0]      rail_state,
    input logic          [ NUM_RAILS-1:0]      rail_run,
    input logic          [ NUM_RAILS-1:0]      rail_ss_done,
    input logic          [ NUM_RAILS-1:0]      rail_ramp_busy,
    input logic          [ NUM_RAILS-1:0]      rail_settled,
    input dac_t          [ NUM_RAILS-1:0]      rail_dac,
    input dac_t          [ NUM_RAILS-1:0]      rail_vref,
    input pwm_cmd_e      [NUM_PHASES-1:0]      pwm_state,
    input fine_t         [NUM_PHASES-1:0]      pwm_fine,
    input phase_mask_t                         pwm_lead,
    input phase_mask_t                         pwm_forced,
    input phase_mask_t                         pwm_trail,
    input phase_mask_t                         pwm_mid_on,
    input phase_mask_t                         pwm_skipped,
    input phase_mask_t                         pwm_fall_low,
    input pwm_cfg_t      [ NUM_RAILS-1:0]      cfg_pwm,
    input ref_cfg_t      [ NUM_RAILS-1:0]      cfg_refc,
    input afe_rail_cfg_t [ NUM_RAILS-1:0]      cfg_afe_rail,
    input comp_cfg_t     [ NUM_RAILS-1:0]      cfg_comp,
    input phm_cfg_t      [ NUM_RAILS-1:0]      cfg_phm,
    input atr_cfg_t      [ NUM_RAILS-1:0]      cfg_atr,
    input prot_cfg_t     [ NUM_RAILS-1:0]      cfg_prot,
    input coef_bank_t    [ NUM_RAILS-1:0][1:0] cfg_bank,
    input logic          [ NUM_RAILS-1:0]      cfg_bank_sel,
    input phase_cfg_t    [NUM_PHASES-1:0]      cfg_phase,
    input afe_glb_cfg_t                        cfg_afe,
    input bal_cfg_t                            cfg_bal,
    input prot_glb_cfg_t                       cfg_prot_glb,
    input tlm_cfg_t                            cfg_tlm,
    input logic          [ NUM_RAILS-1:0]      cfg_rail_enable,
    input logic          [ NUM_RAILS-1:0]      cfg_target_valid,
    input dac_t          [ NUM_RAILS-1:0]      cfg_target,
    input logic          [ NUM_RAILS-1:0]      cfg_fault_clear,
    input logic                                cfg_tlm_clear,
    input logic                                log_pop
);

  pwm_cmd_e [NUM_PHASES-1:0] pwm_cmd;
  fine_t [NUM_PHASES-1:0] pwm_cmd_fine;
  logic alert_oe;

  logic started_q = 1'b0;
  phase_mask_t fault_q[3];  // pin levels one to three cycles back
  logic [2:0] run_q;  // reset released in each of those cycles
  dac_t [NUM_RAILS-1:0] dac_q;  // DAC code and level of the cycle before
  dac_t [NUM_RAILS-1:0] ovp_level_q;
  logic signed [DAC_W+1:0] vout[NUM_RAILS];  // output rebuilt in DAC units
  logic [NUM_RAILS-1:0] over;
  logic [NUM_RAILS-1:0] over_q;
  phase_mask_t ovp_hit_q;  // phases that must be off now

  vgv_sample_if sample_if ();
  vgv_meas_if meas_if ();
  vgv_rail_if rail_if ();
  vgv_pwm_if pwm_if ();
  vgv_cfg_if cfg_if ();
  vgv_safe_if safe_if ();
  vgv_stat_if stat_if ();

  // UNIT INPUTS
  assign sample_if.valid       = sample_valid;
  assign sample_if.err         = sample_err;
  assign sample_if.stale       = sample_stale;
  assign sample_if.sense_fault = sample_sense_fault;
  assign meas_if.phase_valid   = phase_valid;
  assign meas_if.phase_cur     = phase_cur;
  assign meas_if.rail_valid    = rail_valid;
  assign meas_if.rail_cur      = rail_cur;
  assign meas_if.vin_valid     = vin_valid;
  assign meas_if.vin           = vin;
  assign meas_if.temp_valid    = temp_valid;
  assign meas_if.temp          = temp;
  assign rail_if.state         = rail_state;
  assign rail_if.run           = rail_run;
  assign rail_if.ss_done       = rail_ss_done;
  assign rail_if.ramp_busy     = rail_ramp_busy;
  assign rail_if.settled       = rail_settled;
  assign rail_if.dac           = rail_dac;
  assign rail_if.vref          = rail_vref;
  assign pwm_if.state          = pwm_state;
  assign pwm_if.fine           = pwm_fine;
  assign pwm_if.lead           = pwm_lead;
  assign pwm_if.forced         = pwm_forced;
  assign pwm_if.trail          = pwm_trail;
  assign pwm_if.mid_on         = pwm_mid_on;
  assign pwm_if.skipped        = pwm_skipped;
  assign pwm_if.fall_low       = pwm_fall_low;
  assign cfg_if.pwm            = cfg_pwm;
  assign cfg_if.refc           = cfg_refc;
  assign cfg_if.afe_rail       = cfg_afe_rail;
  assign cfg_if.comp           = cfg_comp;
  assign cfg_if.phm            = cfg_phm;
  assign cfg_if.atr            = cfg_atr;
  assign cfg_if.prot           = cfg_prot;
  assign cfg_if.bank           = cfg_bank;
  assign cfg_if.bank_sel       = cfg_bank_sel;
  assign cfg_if.phase          = cfg_phase;
  assign cfg_if.afe            = cfg_afe;
  assign cfg_if.bal            = cfg_bal;
  assign cfg_if.prot_glb       = cfg_prot_glb;
  assign cfg_if.tlm            = cfg_tlm;
  assign cfg_if.rail_enable    = cfg_rail_enable;
  assign cfg_if.target_valid   = cfg_target_valid;
  assign cfg_if.target         = cfg_target;
  assign cfg_if.fault_clear    = cfg_fault_clear;
  assign cfg_if.tlm_clear      = cfg_tlm_clear;
  assign stat_if.log_pop       = log_pop;

  vgv_prot u_prot (
      .clk        (clk),
      .rst_n      (rst_n),
      .stage_fault(stage_fault),
      .sample     (sample_if.sink),
      .meas       (meas_if.sink),
      .rail       (rail_if.sink),
      .pwm        (pwm_if.sink),
      .cfg        (cfg_if.unit),
      .safe       (safe_if.prot),
      .stat       (stat_if.prot_out),
      .alert_oe   (alert_oe)
  );

  vgv_gate u_gate (
      .clk     (clk),
      .rst_n   (rst_n),
      .pwm_if  (pwm_if.sink),
      .safe_if (safe_if.sink),
      .cfg_if  (cfg_if.unit),
      .pwm_cmd (pwm_cmd),
      .pwm_fine(pwm_cmd_fine)
  );

  // ENVIRONMENT
  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // PIN HISTORY
  always_ff @(posedge clk) begin
    fault_q[0] <= stage_fault;
    fault_q[1] <= fault_q[0];
    fault_q[2] <= fault_q[1];
    run_q      <= {run_q[1:0], rst_n};
  end

  // OVER-VOLTAGE SAMPLES
  // The sample reaches the unit in cycle n+1 and is judged against the DAC
  // code and level of cycle n.
  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail
    assign vout[r] = $signed({2'b00, dac_q[r]}) - ((DAC_W + 2)'(sample_err[r]) <<< 1);
    assign over[r] = sample_valid[r] && rail_run[r]
        && (((sample_err[r] == err_t'(-256)) && (rail_state[r] != RAIL_STOP))
        || (vout[r] > $signed(
        {2'b00, ovp_level_q[r]}
    )));
  end

  always_ff @(posedge clk) begin
    dac_q  <= rail_dac;
    over_q <= over;
    for (int r = 0; r < NUM_RAILS; r++) ovp_level_q[r] <= cfg_prot[r].ovp_level;
    for (int p = 0; p < NUM_PHASES; p++) begin
      ovp_hit_q[p] <= cfg_phase[p].enable && over_q[cfg_phase[p].rail];
    end
  end

  // PROPERTIES
  // A pin seen high three cycles ago has its phase tri-state now, and no
  // phase of a rail that took an over-voltage sample two cycles ago is high.
  for (genvar p = 0; p < NUM_PHASES; p++) begin : g_phase
    always_comb begin
      if (started_q && rst_n && (run_q == 3'b111)) begin
        p_stage_safe : assert (!fault_q[2][p] || (pwm_cmd[p] == PWM_TRI));
        p_ovp_safe : assert (!ovp_hit_q[p] || (pwm_cmd[p] != PWM_HIGH));
      end
    end
  end

endmodule
