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

    // UNIT INTERFACES
    vgv_cfg_if.host  cfg,
    vgv_stat_if.host stat,
    vgv_rail_if.sink rail,
    vgv_safe_if.sink safe,
    vgv_vid_if.host  vid
);

  reg_req_t                   req;
  logic                       req_valid;
  word_t                      rsp_rdata;
  logic                       rsp_err;
  err_cause_e                 final_cause;

  word_t                      glb_rdata;
  err_cause_e                 glb_cause;
  glb_cfg_t                   glb_cfg;
  word_t      [NUM_RAILS-1:0] rail_rdata;
  err_cause_e [NUM_RAILS-1:0] rail_cause;
  rail_cfg_t  [NUM_RAILS-1:0] rail_cfg;
  logic       [NUM_RAILS-1:0] rail_off;
  logic       [NUM_RAILS-1:0] commit_done;
  logic       [NUM_RAILS-1:0] swap_done;

  // Fast-VID and I2C ports are not built yet; their requests stay idle.
  logic       [NUM_RAILS-1:0] fvid_valid;
  dac_t       [NUM_RAILS-1:0] fvid_target;
  logic       [NUM_RAILS-1:0] fvid_fast;
  logic                       unused;

  assign fvid_valid = '0;
  assign fvid_target = '0;
  assign fvid_fast = '0;
  assign unused = ^{pprot, safe.safe, safe.safe_low, safe.shutdown, glb_cfg.i2c_addr,
                    glb_cfg.fvid_timeout};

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
      .req      (req),
      .req_valid(req_valid),
      .rsp_rdata(rsp_rdata),
      .rsp_err  (rsp_err)
  );

  // GLOBAL AND PHASE BLOCKS
  vgv_host_glb #(
      .RAIL1_EN     (RAIL1_EN),
      .ATR_EN       (ATR_EN),
      .LIGHT_LOAD_EN(LIGHT_LOAD_EN),
      .I2C_EN       (I2C_EN)
  ) u_glb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (req),
      .req_valid  (req_valid),
      .rdata      (glb_rdata),
      .cause      (glb_cause),
      .final_cause(final_cause),
      .rail_off   (rail_off),
      .commit_done(commit_done),
      .swap_done  (swap_done),
      .settled    (rail.settled),
      .pgood      (safe.pgood),
      .stage_fault(stat.stage_fault),
      .log_valid  (stat.log_valid),
      .log_head   (stat.log_head),
      .log_count  (stat.log_count),
      .log_dropped(stat.log_dropped),
      .log_pop    (stat.log_pop),
      .afe_stat   (stat.afe),
      .pec_error  (1'b0),
      .pec_errors (16'd0),
      .fvid_frames(16'd0),
      .fvid_errors(16'd0),
      .cfg        (glb_cfg),
      .phase      (cfg.phase),
      .tlm_clear  (cfg.tlm_clear)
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
  end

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
