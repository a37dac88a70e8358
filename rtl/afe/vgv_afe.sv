// Sense front end: error samples, current ADC, Vin and temperature.
module vgv_afe
  import vgv_pkg::*;
#(
    parameter bit LIGHT_LOAD_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // ERROR ADC
    input logic [NUM_RAILS-1:0] err_valid,
    input err_t [NUM_RAILS-1:0] err_data,

    // CURRENT ADC
    output logic                    iadc_req_valid,
    input  logic                    iadc_req_ready,
    output logic  [PHASE_IDX_W-1:0] iadc_req_chan,
    input  logic                    iadc_rsp_valid,
    input  logic  [PHASE_IDX_W-1:0] iadc_rsp_chan,
    input  iadc_t                   iadc_rsp_data,

    // VIN AND TEMPERATURE ADC
    output logic vt_req_valid,
    input  logic vt_req_ready,
    output logic vt_req_chan,
    input  logic vt_rsp_valid,
    input  logic vt_rsp_chan,
    input  vt_t  vt_rsp_data,

    vgv_pwm_if.sink     pwm,
    vgv_rail_if.sink    rail,
    vgv_safe_if.sink    safe,
    vgv_table_if.mon    tbl,
    vgv_ontime_if.mon   ontime,
    vgv_sample_if.afe   sample,
    vgv_meas_if.afe     meas,
    vgv_cfg_if.unit     cfg,
    vgv_stat_if.afe_out stat
);

  localparam logic [15:0] COUNT_MAX = '1;

  // ERROR SAMPLES
  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_err
    vgv_afe_err u_err (
        .clk         (clk),
        .rst_n       (rst_n),
        .err_valid   (err_valid[r]),
        .err_data    (err_data[r]),
        .cfg         (cfg.afe_rail[r]),
        .fault_clear (cfg.fault_clear[r]),
        .sample_valid(sample.valid[r]),
        .sample_err  (sample.err[r]),
        .stale       (sample.stale[r]),
        .sense_fault (sample.sense_fault[r]),
        .stat        (stat.afe_rail[r])
    );
  end

  // LIGHT-LOAD SCALE
  logic        [NUM_RAILS-1:0]      rail_light;
  scale_t      [NUM_RAILS-1:0]      rail_scale;
  phase_mask_t                      enter;
  phase_mask_t                      leave;
  dead_t       [NUM_RAILS-1:0]      dead_rise;
  logic        [NUM_RAILS-1:0][7:0] de_ratio;

  always_comb begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      dead_rise[r] = cfg.pwm[r].dead_rise;
      de_ratio[r]  = cfg.phm[r].de_ratio;
    end
  end

  vgv_afe_scale #(
      .LIGHT_LOAD_EN(LIGHT_LOAD_EN)
  ) u_scale (
      .clk         (clk),
      .rst_n       (rst_n),
      .table_ack   (tbl.ack & tbl.req),
      .table_mask  (tbl.mask),
      .table_light (tbl.light),
      .table_recip (tbl.recip),
      .ontime_valid(ontime.valid),
      .ontime      (ontime.ontime),
      .dead_rise   (dead_rise),
      .de_ratio    (de_ratio),
      .light       (rail_light),
      .scale       (rail_scale),
      .enter       (enter),
      .leave       (leave)
  );

  // CURRENT ADC
  phase_mask_t                 req_drop;
  logic                        iadc_mismatch;
  logic                        iadc_late;
  logic        [NUM_RAILS-1:0] rail_stop;

  assign rail_stop = safe.shutdown | ~rail.run;

  vgv_afe_iadc u_iadc (
      .clk        (clk),
      .rst_n      (rst_n),
      .mid_on     (pwm.mid_on),
      .trail      (pwm.trail),
      .skipped    (pwm.skipped),
      .safe       (safe.safe),
      .cut        (safe.cut),
      .rail_light (rail_light),
      .rail_scale (rail_scale),
      .enter      (enter),
      .leave      (leave),
      .rail_stop  (rail_stop),
      .req_valid  (iadc_req_valid),
      .req_ready  (iadc_req_ready),
      .req_chan   (iadc_req_chan),
      .rsp_valid  (iadc_rsp_valid),
      .rsp_chan   (iadc_rsp_chan),
      .rsp_data   (iadc_rsp_data),
      .phase_cfg  (cfg.phase),
      .phase_valid(meas.phase_valid),
      .phase_cur  (meas.phase_cur),
      .rail_valid (meas.rail_valid),
      .rail_cur   (meas.rail_cur),
      .drop       (req_drop),
      .mismatch   (iadc_mismatch),
      .late       (iadc_late)
  );

  // VIN AND TEMPERATURE
  logic vt_mismatch;

  vgv_afe_vt u_vt (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg.afe),
      .req_valid (vt_req_valid),
      .req_ready (vt_req_ready),
      .req_chan  (vt_req_chan),
      .rsp_valid (vt_rsp_valid),
      .rsp_chan  (vt_rsp_chan),
      .rsp_data  (vt_rsp_data),
      .vin_valid (meas.vin_valid),
      .vin       (meas.vin),
      .temp_valid(meas.temp_valid),
      .temp      (meas.temp),
      .mismatch  (vt_mismatch)
  );

  // GLOBAL COUNTERS
  phase_mask_t        drop_q;
  logic        [ 4:0] drop_num_q;
  logic        [ 1:0] mismatch_num_q;
  logic               late_q;
  logic        [16:0] drop_sum;
  logic        [16:0] mismatch_sum;
  logic        [16:0] late_sum;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_q         <= '0;
      drop_num_q     <= '0;
      mismatch_num_q <= '0;
      late_q         <= 1'b0;
    end else begin
      drop_q         <= req_drop;
      drop_num_q     <= 5'($countones(drop_q));
      mismatch_num_q <= 2'(iadc_mismatch) + 2'(vt_mismatch);
      late_q         <= iadc_late;
    end
  end

  assign drop_sum     = {1'b0, stat.afe.req_drop} + 17'(drop_num_q);
  assign mismatch_sum = {1'b0, stat.afe.tag_mismatch} + 17'(mismatch_num_q);
  assign late_sum     = {1'b0, stat.afe.late_count} + 17'(late_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat.afe <= '0;
    end else begin
      stat.afe.req_drop     <= drop_sum[16] ? COUNT_MAX : drop_sum[15:0];
      stat.afe.tag_mismatch <= mismatch_sum[16] ? COUNT_MAX : mismatch_sum[15:0];
      stat.afe.late_count   <= late_sum[16] ? COUNT_MAX : late_sum[15:0];
    end
  end

endmodule
