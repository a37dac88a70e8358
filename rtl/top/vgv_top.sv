// Two-rail, sixteen-phase digital voltage-regulator controller.
module vgv_top
  import vgv_pkg::*;
#(
    parameter bit RAIL1_EN = 1'b1,
    parameter bit ATR_EN = 1'b1,
    parameter bit LIGHT_LOAD_EN = 1'b1,
    parameter bit I2C_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // REFERENCE DAC AND ERROR ADC, PER RAIL
    output dac_t [NUM_RAILS-1:0] dac_code,
    input  logic [NUM_RAILS-1:0] err_valid,
    input  err_t [NUM_RAILS-1:0] err_data,

    // CURRENT ADC
    output logic                   iadc_req_valid,
    input  logic                   iadc_req_ready,
    output logic [PHASE_IDX_W-1:0] iadc_req_chan,
    input  logic                   iadc_rsp_valid,
    input  logic [PHASE_IDX_W-1:0] iadc_rsp_chan,
    input  iadc_t                  iadc_rsp_data,

    // VIN AND TEMPERATURE ADC
    output logic vt_req_valid,
    input  logic vt_req_ready,
    output logic vt_req_chan,
    input  logic vt_rsp_valid,
    input  logic vt_rsp_chan,
    input  vt_t  vt_rsp_data,

    // POWER STAGES
    output pwm_cmd_e [NUM_PHASES-1:0] pwm_cmd,
    output fine_t [NUM_PHASES-1:0]    pwm_fine,
    input  phase_mask_t               stage_fault,

    // APB4
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [11:0] paddr,
    input  logic [31:0] pwdata,
    input  logic [3:0]  pstrb,
    input  logic [2:0]  pprot,
    output logic        pready,
    output logic [31:0] prdata,
    output logic        pslverr,

    // I2C TARGET
    input  logic scl,
    input  logic sda_in,
    output logic sda_oe,

    // FAST-VID PORT
    input  logic fvid_clk,
    input  logic fvid_data_in,
    output logic fvid_data_oe,
    output logic fvid_alert_oe,

    // STATUS PINS
    output logic [NUM_RAILS-1:0] pgood,
    output logic                 alert_oe
);

  // UNIT INTERFACES
  vgv_cfg_if     cfg_if ();
  vgv_stat_if    stat_if ();
  vgv_sample_if  sample_if ();
  vgv_meas_if    meas_if ();
  vgv_rail_if    rail_if ();
  vgv_ontime_if  ontime_if ();
  vgv_table_if   table_if ();
  vgv_trim_if    trim_if ();
  vgv_atr_if     atr_if ();
  vgv_preload_if preload_if ();
  vgv_pwm_if     pwm_if ();
  vgv_safe_if    safe_if ();
  vgv_vid_if     vid_if ();

  // HOST INTERFACES
  vgv_host #(
      .RAIL1_EN(RAIL1_EN),
      .ATR_EN(ATR_EN),
      .LIGHT_LOAD_EN(LIGHT_LOAD_EN),
      .I2C_EN(I2C_EN)
  ) u_host (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .pready(pready),
      .prdata(prdata),
      .pslverr(pslverr),
      .scl(scl),
      .sda_in(sda_in),
      .sda_oe(sda_oe),
      .fvid_clk(fvid_clk),
      .fvid_data_in(fvid_data_in),
      .fvid_data_oe(fvid_data_oe),
      .fvid_alert_oe(fvid_alert_oe),
      .cfg(cfg_if.host),
      .stat(stat_if.host),
      .rail(rail_if.sink),
      .safe(safe_if.sink),
      .vid(vid_if.host)
  );

  // SENSE FRONT END
  vgv_afe #(
      .LIGHT_LOAD_EN(LIGHT_LOAD_EN)
  ) u_afe (
      .clk(clk),
      .rst_n(rst_n),
      .err_valid(err_valid),
      .err_data(err_data),
      .iadc_req_valid(iadc_req_valid),
      .iadc_req_ready(iadc_req_ready),
      .iadc_req_chan(iadc_req_chan),
      .iadc_rsp_valid(iadc_rsp_valid),
      .iadc_rsp_chan(iadc_rsp_chan),
      .iadc_rsp_data(iadc_rsp_data),
      .vt_req_valid(vt_req_valid),
      .vt_req_ready(vt_req_ready),
      .vt_req_chan(vt_req_chan),
      .vt_rsp_valid(vt_rsp_valid),
      .vt_rsp_chan(vt_rsp_chan),
      .vt_rsp_data(vt_rsp_data),
      .pwm(pwm_if.sink),
      .rail(rail_if.sink),
      .safe(safe_if.sink),
      .tbl(table_if.mon),
      .ontime(ontime_if.mon),
      .sample(sample_if.afe),
      .meas(meas_if.afe),
      .cfg(cfg_if.unit),
      .stat(stat_if.afe_out)
  );

  // REFERENCE AND SEQUENCING
  vgv_ref #(
      .RAIL1_EN(RAIL1_EN)
  ) u_ref (
      .clk(clk),
      .rst_n(rst_n),
      .sample(sample_if.sink),
      .meas(meas_if.sink),
      .vid(vid_if.ref_in),
      .safe(safe_if.sink),
      .cfg(cfg_if.unit),
      .tbl(table_if.mon),
      .atr(atr_if.sink),
      .rail(rail_if.ref_out)
  );

  assign dac_code = rail_if.dac;

  // COMPENSATOR
  vgv_comp #(
      .RAIL1_EN(RAIL1_EN)
  ) u_comp (
      .clk(clk),
      .rst_n(rst_n),
      .sample_if(sample_if.sink),
      .ontime_if(ontime_if.comp),
      .table_if(table_if.comp),
      .atr_if(atr_if.sink),
      .preload_if(preload_if.comp),
      .cfg_if(cfg_if.unit),
      .stat_if(stat_if.comp_out),
      .rail_if(rail_if.comp_sink)
  );

  // PHASE MANAGER
  vgv_phm #(
      .RAIL1_EN(RAIL1_EN),
      .LIGHT_LOAD_EN(LIGHT_LOAD_EN)
  ) u_phm (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg_if.unit),
      .tbl(table_if.phm),
      .preload(preload_if.phm),
      .meas(meas_if.sink),
      .atr(atr_if.sink),
      .stat(stat_if.phm_out),
      .rail(rail_if.sink),
      .ontime(ontime_if.mon)
  );

  // MODULATOR
  vgv_dpwm u_dpwm (
      .clk(clk),
      .rst_n(rst_n),
      .ontime_if(ontime_if.dpwm),
      .table_if(table_if.dpwm),
      .trim_if(trim_if.dpwm),
      .atr_if(atr_if.sink),
      .pwm_if(pwm_if.dpwm),
      .cfg_if(cfg_if.unit),
      .stat_if(stat_if.dpwm_out),
      .rail_if(rail_if.sink),
      .safe_if(safe_if.sink)
  );

  // OUTPUT STAGE
  vgv_gate u_gate (
      .clk(clk),
      .rst_n(rst_n),
      .pwm_if(pwm_if.sink),
      .safe_if(safe_if.sink),
      .cfg_if(cfg_if.unit),
      .pwm_cmd(pwm_cmd),
      .pwm_fine(pwm_fine)
  );

  // CURRENT BALANCE
  vgv_bal #(
      .RAIL1_EN(RAIL1_EN)
  ) u_bal (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg_if.unit),
      .meas (meas_if.sink),
      .tbl  (table_if.mon),
      .atr  (atr_if.sink),
      .rail (rail_if.sink),
      .trim (trim_if.bal)
  );

  // TRANSIENT ENGINE
  if (ATR_EN) begin : g_atr
    vgv_atr #(
        .RAIL1_EN(RAIL1_EN)
    ) u_atr (
        .clk(clk),
        .rst_n(rst_n),
        .sample_if(sample_if.sink),
        .rail_if(rail_if.sink),
        .cfg_if(cfg_if.unit),
        .atr_if(atr_if.atr),
        .stat_if(stat_if.atr_out)
    );
  end else begin : g_no_atr
    assign atr_if.force_on    = '0;
    assign atr_if.blank       = '0;
    assign atr_if.blank_low   = '0;
    assign atr_if.active      = '0;
    assign atr_if.full_phases = '0;
    assign atr_if.settle      = '0;
    assign stat_if.atr        = '0;
  end

  // PROTECTION
  vgv_prot #(
      .RAIL1_EN(RAIL1_EN)
  ) u_prot (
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

  assign pgood = safe_if.pgood;

  // TELEMETRY
  vgv_tlm #(
      .RAIL1_EN(RAIL1_EN)
  ) u_tlm (
      .clk(clk),
      .rst_n(rst_n),
      .sample(sample_if.sink),
      .meas(meas_if.sink),
      .rail(rail_if.sink),
      .cfg(cfg_if.unit),
      .stat(stat_if.tlm_out)
  );

endmodule
