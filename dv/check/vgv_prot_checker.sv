// Assertions on the protection outputs and the fault-log FIFO.
module vgv_prot_checker
  import vgv_pkg::*;
#(
    parameter bit RAIL1_EN = 1'b1
) (
    input logic                             clk,
    input logic                             rst_n,
    input phase_mask_t                      stage_fault,
    input logic                             vin_valid,
    input vt_t                              vin,
    input vt_t                              uvlo_on,
    input logic            [ NUM_RAILS-1:0] rail_enable,
    input phase_mask_t                      stage,
    input logic            [NUM_PHASES-1:0] phase_rail,
    input phase_mask_t                      enable,
    input phase_mask_t                      safe,
    input phase_mask_t                      safe_low,
    input logic            [ NUM_RAILS-1:0] down,
    input logic            [ NUM_RAILS-1:0] pgood,
    input logic            [ NUM_RAILS-1:0] run,
    input rail_state_e     [ NUM_RAILS-1:0] state,
    input logic            [ NUM_RAILS-1:0] ss_done,
    input logic            [ NUM_RAILS-1:0] sample_valid,
    input err_t            [ NUM_RAILS-1:0] err,
    input dac_t            [ NUM_RAILS-1:0] dac,
    input prot_cfg_t       [ NUM_RAILS-1:0] prot_cfg,
    input prot_rail_stat_t [ NUM_RAILS-1:0] stat,
    input logic                             alert_oe
);

  // OVERRIDE AT THE GATE
  for (genvar p = 0; p < NUM_PHASES; p++) begin : g_phase
    a_stage_safe :
    assert property (@(posedge clk) disable iff (!rst_n) stage[p] |-> safe[p] && !safe_low[p]);
    a_rail_safe :
    assert property (@(posedge clk) disable iff (!rst_n)
        enable[p] && down[phase_rail[p]] |-> safe[p]);
    a_safe_cause :
    assert property (@(posedge clk) disable iff (!rst_n)
        safe[p] |-> stage[p] || (enable[p] && down[phase_rail[p]]));
    a_low_in_safe :
    assert property (@(posedge clk) disable iff (!rst_n) safe_low[p] |-> safe[p]);
    a_pin_safe :
    assert property (@(posedge clk) disable iff (!rst_n)
        stage_fault[p] |-> ##2 safe[p] && !safe_low[p]);
  end

  // SHUTDOWN AND POWER GOOD
  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail
    dac_t dac_q;  // DAC code and level of the cycle before the sample
    dac_t ovp_level_q;
    logic live_q;  // that cycle was out of reset
    logic signed [DAC_W+1:0] vout;

    always_ff @(posedge clk) begin
      dac_q       <= dac[r];
      ovp_level_q <= prot_cfg[r].ovp_level;
      live_q      <= rst_n;
    end

    assign vout = $signed({2'b00, dac_q}) - ((DAC_W + 2)'(err[r]) <<< 1);

    a_ovp_down :
    assert property (@(posedge clk) disable iff (!rst_n)
        live_q && sample_valid[r] && run[r] && (vout > $signed(
        {2'b00, ovp_level_q}
    )) |=> down[r]);
    a_full_scale_ovp :
    assert property (@(posedge clk) disable iff (!rst_n)
        sample_valid[r] && run[r] && (state[r] != RAIL_STOP) && (err[r] == err_t'(-256))
        |=> down[r]);
    a_pgood_off_when_down :
    assert property (@(posedge clk) disable iff (!rst_n) down[r] |=> !pgood[r]);
    a_pgood_after_soft_start :
    assert property (@(posedge clk) disable iff (!rst_n) pgood[r] |-> $past(ss_done[r]));
    a_latched_is_down :
    assert property (@(posedge clk) disable iff (!rst_n) stat[r].latched |-> down[r]);
  end

  // NO START ON AN UNKNOWN VIN
  logic vin_good_q;

  always_ff @(posedge clk) begin
    if (!rst_n) vin_good_q <= 1'b0;
    else if (vin_valid && (vin >= uvlo_on)) vin_good_q <= 1'b1;
  end

  a_down_until_vin :
  assert property (@(posedge clk) disable iff (!rst_n)
      !vin_good_q |-> (down[0] || !rail_enable[0]) && (down[1] || !rail_enable[1] || !RAIL1_EN));

  // ALERT
  a_alert_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      alert_oe == ((|stat[0].flags) || (|stat[1].flags)));

endmodule

bind vgv_prot vgv_prot_checker #(
    .RAIL1_EN(RAIL1_EN)
) u_prot_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .stage_fault (stage_fault),
    .vin_valid   (meas.vin_valid),
    .vin         (meas.vin),
    .uvlo_on     (cfg.prot_glb.uvlo_on),
    .rail_enable (cfg.rail_enable),
    .stage       (stage),
    .phase_rail  (phase_rail),
    .enable      (phase_enable),
    .safe        (safe.safe),
    .safe_low    (safe.safe_low),
    .down        (down),
    .pgood       (pgood),
    .run         (rail.run),
    .state       (rail.state),
    .ss_done     (rail.ss_done),
    .sample_valid(sample.valid),
    .err         (sample.err),
    .dac         (rail.dac),
    .prot_cfg    (cfg.prot),
    .stat        (stat.prot),
    .alert_oe    (alert_oe)
);
