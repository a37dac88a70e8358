// Host interfaces and register file of the controller.
module vgv_host
  import vgv_pkg::*;
  import vgv_regs_pkg::*;
#(
    parameter bit RAIL1_EN = 1'b1,
    parameter bit ATR_EN = 1'b1,
    parameter bit LIGHT_LOAD_EN = 1'b1,
    parameter bit I2C_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // APB4
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [11:0] paddr,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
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

    // UNIT INTERFACES
    vgv_cfg_if.host  cfg,
    vgv_stat_if.host stat,
    vgv_rail_if.sink rail,
    vgv_safe_if.sink safe,
    vgv_vid_if.host  vid
);

  reg_req_t                         req;
  logic                             req_valid;
  reg_req_t                         apb_req;
  logic                             apb_req_valid;
  logic                             apb_owns_port;
  reg_req_t                         i2c_req;
  logic                             i2c_req_valid;
  logic                             i2c_grant;
  logic                             pec_error;
  logic       [         15:0]       pec_errors;
  logic                             i2c_timeout;
  logic       [         15:0]       i2c_timeouts;
  word_t                            rsp_rdata;
  logic                             rsp_err;
  err_cause_e                       final_cause;

  word_t                            glb_rdata;
  err_cause_e                       glb_cause;
  glb_cfg_t                         glb_cfg;
  word_t      [NUM_RAILS-1:0]       rail_rdata;
  err_cause_e [NUM_RAILS-1:0]       rail_cause;
  rail_cfg_t  [NUM_RAILS-1:0]       rail_cfg;
  logic       [NUM_RAILS-1:0]       rail_off;
  logic       [NUM_RAILS-1:0]       commit_done;
  logic       [NUM_RAILS-1:0]       swap_done;

  logic       [NUM_RAILS-1:0]       fvid_valid;
  dac_t       [NUM_RAILS-1:0]       fvid_target;
  logic       [NUM_RAILS-1:0]       fvid_fast;
  logic       [NUM_RAILS-1:0]       power_valid;
  logic                             power_on;
  logic       [         15:0]       fvid_frames;
  logic       [         15:0]       fvid_errors;
  logic       [NUM_RAILS-1:0][10:0] rail_status;
  logic       [NUM_RAILS-1:0][ 3:0] fault_cause;
  logic       [NUM_RAILS-1:0][15:0] tlm_vout;
  logic       [NUM_RAILS-1:0][15:0] tlm_iout;
  logic                             unused;

  assign unused = ^{pprot, safe.safe, safe.safe_low, safe.shutdown};

  // APB TARGET
  vgv_host_apb u_apb (
      .clk      (clk),
      .rst_n    (rst_n),
      .psel     (psel),
      .penable  (penable),
      .pwrite   (pwrite),
      .paddr    (paddr),
      .pwdata   (pwdata),
      .pstrb    (pstrb),
      .pready   (pready),
      .prdata   (prdata),
      .pslverr  (pslverr),
      .req      (apb_req),
      .req_valid(apb_req_valid),
      .owns_port(apb_owns_port),
      .rsp_rdata(rsp_rdata),
      .rsp_err  (rsp_err)
  );

  // I2C TARGET
  if (I2C_EN) begin : g_i2c
    vgv_host_i2c u_i2c (
        .clk        (clk),
        .rst_n      (rst_n),
        .scl        (scl),
        .sda_in     (sda_in),
        .sda_oe     (sda_oe),
        .target_addr(glb_cfg.i2c_addr),
        .timeout    (glb_cfg.i2c_timeout),
        .pec_error  (pec_error),
        .pec_errors (pec_errors),
        .timed_out  (i2c_timeout),
        .timeouts   (i2c_timeouts),
        .req        (i2c_req),
        .req_valid  (i2c_req_valid),
        .grant      (i2c_grant),
        .rsp_rdata  (rsp_rdata),
        .rsp_err    (rsp_err)
    );
  end else begin : g_no_i2c
    logic unused_i2c;

    assign unused_i2c = ^{scl, sda_in, glb_cfg.i2c_addr, glb_cfg.i2c_timeout};
    assign sda_oe = 1'b0;
    assign pec_error = 1'b0;
    assign pec_errors = '0;
    assign i2c_timeout = 1'b0;
    assign i2c_timeouts = '0;
    assign i2c_req = '0;
    assign i2c_req_valid = 1'b0;
  end

  // ACCESS PORT
  // The APB transfer owns the port in its first access cycle, which the
  // registered setup already announces, so the select never sees the pins.
  assign i2c_grant = i2c_req_valid && !apb_owns_port;
  assign req = apb_owns_port ? apb_req : i2c_req;
  assign req_valid = apb_req_valid || i2c_grant;

  // GLOBAL AND PHASE BLOCKS
  vgv_host_glb #(
      .RAIL1_EN     (RAIL1_EN),
      .ATR_EN       (ATR_EN),
      .LIGHT_LOAD_EN(LIGHT_LOAD_EN),
      .I2C_EN       (I2C_EN)
  ) u_glb (
      .clk         (clk),
      .rst_n       (rst_n),
      .req         (req),
      .req_valid   (req_valid),
      .rdata       (glb_rdata),
      .cause       (glb_cause),
      .final_cause (final_cause),
      .rail_off    (rail_off),
      .commit_done (commit_done),
      .swap_done   (swap_done),
      .settled     (rail.settled),
      .pgood       (safe.pgood),
      .stage_fault (stat.stage_fault),
      .log_valid   (stat.log_valid),
      .log_head    (stat.log_head),
      .log_count   (stat.log_count),
      .log_dropped (stat.log_dropped),
      .log_pop     (stat.log_pop),
      .afe_stat    (stat.afe),
      .pec_error   (pec_error),
      .pec_errors  (pec_errors),
      .i2c_timeout (i2c_timeout),
      .i2c_timeouts(i2c_timeouts),
      .fvid_frames (fvid_frames),
      .fvid_errors (fvid_errors),
      .cfg         (glb_cfg),
      .phase       (cfg.phase),
      .tlm_clear   (cfg.tlm_clear)
  );

  assign cfg.afe = glb_cfg.afe;
  assign cfg.bal = glb_cfg.bal;
  assign cfg.prot_glb = glb_cfg.prot_glb;
  assign cfg.tlm = glb_cfg.tlm;

  // RAIL BLOCKS
  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail
    vgv_host_rail #(
        .ENABLE       (r == 0 || RAIL1_EN),
        .ATR_EN       (ATR_EN),
        .LIGHT_LOAD_EN(LIGHT_LOAD_EN)
    ) u_rail (
        .clk         (clk),
        .rst_n       (rst_n),
        .req         (req),
        .req_valid   (req_valid),
        .hit         (req.rail[r]),
        .rdata       (rail_rdata[r]),
        .cause       (rail_cause[r]),
        .wrap        (stat.wrap[r]),
        .state       (rail.state[r]),
        .run         (rail.run[r]),
        .ss_done     (rail.ss_done[r]),
        .ramp_busy   (rail.ramp_busy[r]),
        .dac         (rail.dac[r]),
        .vref        (rail.vref[r]),
        .pgood       (safe.pgood[r]),
        .comp_stat   (stat.comp[r]),
        .phm_stat    (stat.phm[r]),
        .atr_stat    (stat.atr[r]),
        .prot_stat   (stat.prot[r]),
        .afe_stat    (stat.afe_rail[r]),
        .tlm_stat    (stat.tlm[r]),
        .vid_valid   (fvid_valid[r]),
        .vid_target  (fvid_target[r]),
        .power_valid (power_valid[r]),
        .power_on    (power_on),
        .status      (rail_status[r]),
        .active      (rail_cfg[r]),
        .bank        (cfg.bank[r]),
        .bank_sel    (cfg.bank_sel[r]),
        .enable      (cfg.rail_enable[r]),
        .target_valid(cfg.target_valid[r]),
        .target      (cfg.target[r]),
        .fault_clear (cfg.fault_clear[r]),
        .commit_done (commit_done[r]),
        .swap_done   (swap_done[r]),
        .rail_off    (rail_off[r])
    );

    assign cfg.pwm[r] = rail_cfg[r].pwm;
    assign cfg.refc[r] = rail_cfg[r].refc;
    assign cfg.afe_rail[r] = rail_cfg[r].afe_rail;
    assign cfg.comp[r] = rail_cfg[r].comp;
    assign cfg.phm[r] = rail_cfg[r].phm;
    assign cfg.atr[r] = rail_cfg[r].atr;
    assign cfg.prot[r] = rail_cfg[r].prot;

    assign fault_cause[r] = stat.prot[r].cause;
    assign tlm_vout[r] = stat.tlm[r].vout;
    assign tlm_iout[r] = stat.tlm[r].iout;
  end

  // FAST-VID PORT
  vgv_host_fvid #(
      .RAIL1_EN(RAIL1_EN)
  ) u_fvid (
      .clk          (clk),
      .rst_n        (rst_n),
      .fvid_clk     (fvid_clk),
      .fvid_data_in (fvid_data_in),
      .fvid_data_oe (fvid_data_oe),
      .fvid_alert_oe(fvid_alert_oe),
      .timeout      (glb_cfg.fvid_timeout),
      .rail_enable  (cfg.rail_enable),
      .status       (rail_status),
      .fault_cause  (fault_cause),
      .vout         (tlm_vout),
      .iout         (tlm_iout),
      .dac          (rail.dac),
      .vref         (rail.vref),
      .settled      (rail.settled),
      .log_valid    (stat.log_valid),
      .vid_valid    (fvid_valid),
      .vid_target   (fvid_target),
      .vid_fast     (fvid_fast),
      .power_valid  (power_valid),
      .power_on     (power_on),
      .frames       (fvid_frames),
      .errors       (fvid_errors)
  );

  // RESPONSE
  always_comb begin
    final_cause = ERR_NONE;
    if (!req.mapped) final_cause = ERR_UNMAPPED;
    else if (req.glb || req.phase) final_cause = glb_cause;
    else if (req.rail[0]) final_cause = rail_cause[0];
    else if (req.rail[1]) final_cause = rail_cause[1];
  end

  assign rsp_err = final_cause != ERR_NONE;
  assign rsp_rdata = rsp_err ? '0 : glb_rdata | rail_rdata[0] | rail_rdata[1];

  // FAST-VID REQUESTS
  assign vid.valid = fvid_valid;
  assign vid.target = fvid_target;
  assign vid.fast = fvid_fast;

endmodule
