// Formal harness of one rail register block with free accesses and status.
module vgv_host_rail_formal
  import vgv_pkg::*;
  import vgv_regs_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input reg_req_t        req,
    input logic            req_valid,
    input logic            hit,
    input logic            wrap,
    input rail_state_e     state,
    input logic            run,
    input logic            ss_done,
    input logic            ramp_busy,
    input dac_t            dac,
    input dac_t            vref,
    input logic            pgood,
    input comp_stat_t      comp_stat,
    input phm_stat_t       phm_stat,
    input atr_stat_t       atr_stat,
    input prot_rail_stat_t prot_stat,
    input afe_rail_stat_t  afe_stat,
    input tlm_rail_stat_t  tlm_stat,
    input logic            vid_valid,
    input dac_t            vid_target,
    input logic            power_valid,
    input logic            power_on
);

  word_t             rdata;
  err_cause_e        cause;
  rail_cfg_t         active;
  coef_bank_t [ 1:0] bank;
  logic              bank_sel;
  logic              enable;
  logic              target_valid;
  dac_t              target;
  logic              fault_clear;
  logic              commit_done;
  logic              swap_done;
  logic              rail_off;
  logic       [10:0] status;

  logic              started_q = 1'b0;
  logic              rst_n_q;
  rail_cfg_t         shadow_q;  // shadow of the cycle before
  rail_cfg_t         active_q;
  logic              commit_done_q;
  logic              pending_q;
  logic              bank_sel_q;
  logic              swap_done_q;

  vgv_host_rail u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .req         (req),
      .req_valid   (req_valid),
      .hit         (hit),
      .rdata       (rdata),
      .cause       (cause),
      .wrap        (wrap),
      .state       (state),
      .run         (run),
      .ss_done     (ss_done),
      .ramp_busy   (ramp_busy),
      .dac         (dac),
      .vref        (vref),
      .pgood       (pgood),
      .comp_stat   (comp_stat),
      .phm_stat    (phm_stat),
      .atr_stat    (atr_stat),
      .prot_stat   (prot_stat),
      .afe_stat    (afe_stat),
      .tlm_stat    (tlm_stat),
      .vid_valid   (vid_valid),
      .vid_target  (vid_target),
      .power_valid (power_valid),
      .power_on    (power_on),
      .active      (active),
      .bank        (bank),
      .bank_sel    (bank_sel),
      .enable      (enable),
      .target_valid(target_valid),
      .target      (target),
      .fault_clear (fault_clear),
      .commit_done (commit_done),
      .swap_done   (swap_done),
      .rail_off    (rail_off),
      .status      (status)
  );

  // ENVIRONMENT
  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // PREVIOUS CYCLE
  // The shadow copy is internal, so it is read through the hierarchy. The
  // checks start once a whole cycle has passed outside reset.
  always_ff @(posedge clk) begin
    rst_n_q       <= rst_n;
    shadow_q      <= u_dut.shadow_q;
    active_q      <= active;
    commit_done_q <= commit_done;
    pending_q     <= u_dut.commit_pending_q;
    bank_sel_q    <= bank_sel;
    swap_done_q   <= swap_done;
  end

  // PROPERTIES
  always_comb begin
    if (started_q && rst_n_q && rst_n) begin
      p_commit_copies : assert (!commit_done_q || (active == shadow_q));
      p_active_held : assert (commit_done_q || (active == active_q));
      p_commit_at_wrap : assert (!commit_done || wrap);
      p_shadow_held : assert (!pending_q || (u_dut.shadow_q == shadow_q));
      p_swap_at_wrap : assert ((bank_sel == bank_sel_q) == !swap_done_q);
    end
  end

endmodule
