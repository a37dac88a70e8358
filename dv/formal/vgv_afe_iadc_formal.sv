// Formal harness of the current-ADC sequencer against an ADC that keeps order.
module vgv_afe_iadc_formal
  import vgv_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input phase_mask_t                  mid_on,
    input phase_mask_t                  trail,
    input phase_mask_t                  skipped,
    input phase_mask_t                  safe,
    input phase_mask_t                  cut,
    input logic        [ NUM_RAILS-1:0] rail_light,
    input scale_t      [ NUM_RAILS-1:0] rail_scale,
    input phase_mask_t                  enter,
    input phase_mask_t                  leave,
    input logic                         req_ready,
    input logic                         rsp_valid,
    input phase_idx_t                   rsp_chan,
    input iadc_t                        rsp_data,
    input phase_cfg_t  [NUM_PHASES-1:0] phase_cfg,
    input logic        [ NUM_RAILS-1:0] rail_stop,
    input logic                         watch        // pick the accepted request to follow
);

  localparam int unsigned QUEUE_DEPTH = NUM_PHASES;
  localparam int unsigned OPEN_W = $clog2(QUEUE_DEPTH) + 2;

  logic                         req_valid;
  phase_idx_t                   req_chan;
  phase_mask_t                  phase_valid;
  cur_t        [NUM_PHASES-1:0] phase_cur;
  logic        [ NUM_RAILS-1:0] rail_valid;
  cur_sum_t    [ NUM_RAILS-1:0] rail_cur;
  phase_mask_t                  drop;
  logic                         mismatch;
  logic                         late;

  logic                         started_q = 1'b0;
  logic                         reset_seen_q = 1'b0;
  logic                         accept;
  logic                         req_valid_q;
  logic                         req_ready_q;
  phase_idx_t                   req_chan_q;
  logic        [    OPEN_W-1:0] open_q;  // accepted, response not yet returned
  logic                         tracked_q;
  phase_idx_t                   tracked_chan_q;
  logic        [    OPEN_W-1:0] ahead_q;  // responses due before the followed one
  logic                         tracked_rsp;
  logic                         tracked_rsp_q;
  phase_mask_t                  safe_q;
  logic                         cut_chan_q;  // stage flag of the presented channel
  phase_mask_t                  fresh;  // trigger that opens a request
  phase_mask_t                  flag_q;  // stage flag seen since the phase's last trigger
  phase_mask_t                  down_q;  // safe seen since that trigger, and no flag
  logic                         req_flag_q;  // the presented request has met the flag

  vgv_afe_iadc u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .mid_on     (mid_on),
      .trail      (trail),
      .skipped    (skipped),
      .safe       (safe),
      .cut        (cut),
      .rail_light (rail_light),
      .rail_scale (rail_scale),
      .enter      (enter),
      .leave      (leave),
      .rail_stop  (rail_stop),
      .req_valid  (req_valid),
      .req_ready  (req_ready),
      .req_chan   (req_chan),
      .rsp_valid  (rsp_valid),
      .rsp_chan   (rsp_chan),
      .rsp_data   (rsp_data),
      .phase_cfg  (phase_cfg),
      .phase_valid(phase_valid),
      .phase_cur  (phase_cur),
      .rail_valid (rail_valid),
      .rail_cur   (rail_cur),
      .drop       (drop),
      .mismatch   (mismatch),
      .late       (late)
  );

  // ENVIRONMENT
  // One response per accepted request, at least a cycle later and in order.
  // Only the followed request has its channel fixed, which is enough to pin
  // the order of every request.
  assign accept      = req_valid && req_ready;
  assign tracked_rsp = tracked_q && rsp_valid && (ahead_q == '0);

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
    if (open_q == '0) assume (!rsp_valid);
    if (tracked_rsp) assume (rsp_chan == tracked_chan_q);
    assume ((cut & ~safe) == '0);
  end

  assign fresh = mid_on & ~u_dut.keep;

  // REFERENCE COUNT AND ONE FOLLOWED REQUEST
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen_q   <= 1'b1;
      req_valid_q    <= 1'b0;
      req_ready_q    <= 1'b0;
      req_chan_q     <= '0;
      open_q         <= '0;
      tracked_q      <= 1'b0;
      tracked_chan_q <= '0;
      ahead_q        <= '0;
      tracked_rsp_q  <= 1'b0;
      safe_q         <= '0;
      cut_chan_q     <= 1'b0;
      flag_q         <= '0;
      down_q         <= '0;
      req_flag_q     <= 1'b0;
    end else begin
      req_valid_q   <= req_valid;
      req_ready_q   <= req_ready;
      req_chan_q    <= req_chan;
      open_q        <= open_q + OPEN_W'(accept) - OPEN_W'(rsp_valid);
      tracked_rsp_q <= tracked_rsp;
      safe_q        <= safe;
      cut_chan_q    <= cut[req_chan];
      flag_q        <= (flag_q & ~fresh) | cut;
      down_q        <= ((down_q & ~fresh) | safe) & ~((flag_q & ~fresh) | cut);
      if (u_dut.load) req_flag_q <= flag_q[u_dut.pick] || cut[u_dut.pick];
      else if (req_valid && cut[req_chan]) req_flag_q <= 1'b1;
      if (tracked_rsp) begin
        tracked_q <= 1'b0;
      end else if (tracked_q) begin
        if (rsp_valid) ahead_q <= ahead_q - 1'b1;
      end else if (accept && watch) begin
        tracked_q      <= 1'b1;
        tracked_chan_q <= req_chan;
        ahead_q        <= open_q - OPEN_W'(rsp_valid);
      end
    end
  end

  // QUEUE INVARIANTS
  // Strengthen the induction with the state of the tag queue, read through
  // the hierarchy. A result that has arrived waits one cycle to retire. The
  // fault runs leave these out, so that a fault shows on the property it
  // breaks rather than on the bookkeeping.
`ifndef VGV_FAULT_RUN
  localparam int unsigned PTR_W = $clog2(QUEUE_DEPTH);

  logic [PTR_W-1:0] tracked_slot;
  logic [PTR_W-1:0] head_slot;

  assign tracked_slot = u_dut.u_tags.rd_ptr_q + PTR_W'(ahead_q) + PTR_W'(u_dut.rsp_valid_q);
  assign head_slot    = u_dut.u_tags.rd_ptr_q;

  always_comb begin
    if (reset_seen_q && rst_n) begin
      p_queue_count : assert (u_dut.u_tags.count == (open_q + OPEN_W'(u_dut.rsp_valid_q)));
      p_queue_credit :
      assert ((u_dut.credit_q + OPEN_W'(req_valid) + u_dut.u_tags.count) == OPEN_W'(QUEUE_DEPTH));
      p_queue_ptr :
      assert ((u_dut.u_tags.wr_ptr_q - u_dut.u_tags.rd_ptr_q) == PTR_W'(u_dut.u_tags.count));
      p_tracked_open : assert (!tracked_q || (ahead_q < open_q));
      p_tracked_slot :
      assert (!tracked_q
          || (u_dut.u_tags.store_q[tracked_slot][PHASE_IDX_W-1:0] == tracked_chan_q));
      p_cut_pending : assert ((u_dut.pending_q & down_q) == '0);
      p_flag_pending : assert ((u_dut.pend_cut_q & ~u_dut.pending_q) == '0);
      p_flag_model : assert ((u_dut.pending_q & (u_dut.pend_cut_q ^ flag_q)) == '0);
      p_flag_request : assert (!req_valid || (u_dut.req_cut_q == req_flag_q));
      p_flag_late_state : assert (!(req_valid && u_dut.req_cut_q && u_dut.req_late_q));
      p_tracked_head :
      assert (!tracked_rsp_q || (u_dut.rsp_chan_q == tracked_chan_q
          && u_dut.u_tags.store_q[head_slot][PHASE_IDX_W-1:0] == tracked_chan_q
          && u_dut.u_tags.count != '0));
    end
  end
`endif

  // PROPERTIES
  always_comb begin
    if (reset_seen_q && rst_n) begin
      p_hold : assert (!(req_valid_q && !req_ready_q) || (req_valid && (req_chan == req_chan_q)));
      p_credit : assert ((open_q + OPEN_W'(req_valid)) <= OPEN_W'(QUEUE_DEPTH));
      p_matched : assert (!tracked_rsp_q || !mismatch);
      p_cut_dropped : assert (!u_dut.load || !down_q[u_dut.pick]);
      p_cut_late :
      assert (!(req_valid_q && !req_ready_q && safe_q[req_chan_q] && !cut_chan_q && !req_flag_q)
          || u_dut.req_late_q);
      p_flag_kept : assert ((drop & ~mid_on & (flag_q | cut)) == '0);
      p_safe_not_counted : assert ((drop & fresh & safe & ~cut) == '0);
      p_flag_not_late : assert (!(req_valid && req_ready && req_flag_q) || !u_dut.req_late_q);
    end
  end

endmodule
