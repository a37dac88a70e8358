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
    input logic            [ NUM_RAILS-1:0] start,
    input fault_e          [ NUM_RAILS-1:0] start_cause,
    input logic            [ NUM_RAILS-1:0] fault_clear,
    input logic            [ NUM_RAILS-1:0] sense_fault,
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
    logic signed [DAC_W+1:0] vout;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        dac_q       <= '0;
        ovp_level_q <= '0;
      end else begin
        dac_q       <= dac[r];
        ovp_level_q <= prot_cfg[r].ovp_level;
      end
    end

    assign vout = $signed({2'b00, dac_q}) - ((DAC_W + 2)'(err[r]) <<< 1);

    a_ovp_down :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && sample_valid[r] && run[r] && (vout > $signed(
        {2'b00, ovp_level_q}
    )) |=> down[r]);
    a_full_scale_ovp :
    assert property (@(posedge clk) disable iff (!rst_n)
        sample_valid[r] && run[r] && (state[r] != RAIL_STOP) && (err[r] == err_t'(-256))
        |=> down[r]);
    a_pgood_off_when_down :
    assert property (@(posedge clk) disable iff (!rst_n) down[r] |=> !pgood[r]);
    a_pgood_after_soft_start :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && pgood[r] |-> $past(
        ss_done[r]
    ));
    a_latched_is_down :
    assert property (@(posedge clk) disable iff (!rst_n) stat[r].latched |-> down[r]);

    // HICCUP AND RETRY COUNT
    // A start whose cause is OTP or UVLO has a response of its own only when a
    // sense decision comes with it, because SENSE is the one rail fault coded
    // above the global ones.
    logic        sense_q;
    logic        rail_start;
    logic        latch_expect;
    logic        off_end;
    logic [23:0] off_left_q;  // cycles of the off time still to run
    logic [ 3:0] retry;
    logic [ 3:0] retry_last_q;
    logic        latched_last_q;
    logic        rail_start_q;
    logic        latch_expect_q;
    logic        off_end_q;
    logic        clear_q;
    logic        pgood_last_q;

    assign retry = stat[r].retry_count;
    assign rail_start = start[r] && (sense_q || !(start_cause[r] inside {FAULT_OTP, FAULT_UVLO}));
    assign latch_expect = prot_cfg[r].latch_off ||
        ((prot_cfg[r].retries != '0) && (retry >= prot_cfg[r].retries) && !fault_clear[r]);
    assign off_end = (off_left_q == 24'd1) && !fault_clear[r];

    always_ff @(posedge clk) begin
      if (!rst_n) off_left_q <= '0;
      else if (rail_start)
        off_left_q <= latch_expect ? '0 :
            {(prot_cfg[r].hiccup_time == '0) ? 16'd1 : prot_cfg[r].hiccup_time, 8'h00};
      else if (fault_clear[r]) off_left_q <= '0;
      else if (off_left_q != '0) off_left_q <= off_left_q - 1'b1;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        sense_q        <= 1'b0;
        retry_last_q   <= '0;
        latched_last_q <= 1'b0;
        rail_start_q   <= 1'b0;
        latch_expect_q <= 1'b0;
        off_end_q      <= 1'b0;
        clear_q        <= 1'b0;
        pgood_last_q   <= 1'b0;
      end else begin
        sense_q        <= run[r] && sense_fault[r];
        retry_last_q   <= retry;
        latched_last_q <= stat[r].latched;
        rail_start_q   <= rail_start;
        latch_expect_q <= latch_expect;
        off_end_q      <= off_end;
        clear_q        <= fault_clear[r];
        pgood_last_q   <= pgood[r];
      end
    end

    a_off_time_down :
    assert property (@(posedge clk) disable iff (!rst_n) off_left_q != '0 |-> down[r]);
    a_no_start_in_off_time :
    assert property (@(posedge clk) disable iff (!rst_n)
        (off_left_q != '0) && !fault_clear[r] |-> !start[r]);
    a_retry_limit :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && rail_start_q |-> stat[r].latched == latch_expect_q);
    a_latch_at_start :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && stat[r].latched && !latched_last_q |-> rail_start_q);
    a_retry_at_off_end :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && off_end_q && (retry_last_q != '1) |-> retry == retry_last_q + 1'b1);
    a_retry_steps :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) &&
        (retry != retry_last_q) |-> (retry == '0) || (off_end_q && (retry == retry_last_q + 1'b1)));
    a_retry_clear :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && (retry == '0) && (retry_last_q != '0) |-> clear_q || (pgood[r] && !pgood_last_q));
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
    .start       (start),
    .start_cause (start_cause),
    .fault_clear (cfg.fault_clear),
    .sense_fault (sample.sense_fault),
    .alert_oe    (alert_oe)
);
