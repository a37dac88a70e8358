// Current-ADC requests of cut pulses, and results matched in the order of acceptance.
module vgv_afe_iadc_checker
  import vgv_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        req_valid,
    input logic        req_ready,
    input phase_idx_t  req_chan,
    input logic        rsp_valid,
    input phase_idx_t  rsp_chan,
    input logic        mismatch,
    input phase_mask_t mid_on,
    input phase_mask_t safe,
    input phase_mask_t cut,
    input phase_mask_t keep,
    input phase_mask_t drop,
    input logic        load,
    input phase_idx_t  pick,
    input logic        req_late_q
);

  phase_idx_t model_q[$];  // channels accepted and not yet answered
  logic rsp_seen_q;
  logic rsp_due_q;  // the result carried the oldest open channel

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_q.delete();
      rsp_seen_q <= 1'b0;
      rsp_due_q  <= 1'b0;
    end else begin
      rsp_seen_q <= rsp_valid;
      rsp_due_q  <= rsp_valid && (model_q.size() != 0) && (rsp_chan == model_q[0]);
      if (rsp_valid && (model_q.size() != 0)) void'(model_q.pop_front());
      if (req_valid && req_ready) model_q.push_back(req_chan);
    end
  end

  a_credit :
  assert property (@(posedge clk) disable iff (!rst_n) model_q.size() + int'(req_valid) <= 16)
  else $error("more requests open and presented than the 16 tags");

  // CUT PULSES
  // A safe request drops the request of its phase unless the stage flag of the
  // phase has been seen since the trigger, which keeps it.
  phase_mask_t fresh;  // trigger that opens a request
  phase_mask_t flag_q;  // stage flag seen since the phase's last trigger
  phase_mask_t down_q;  // safe seen since that trigger, and no flag
  logic        req_flag_q;  // the presented request has met the flag

  assign fresh = mid_on & ~keep;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flag_q     <= '0;
      down_q     <= '0;
      req_flag_q <= 1'b0;
    end else begin
      flag_q <= (flag_q & ~fresh) | cut;
      down_q <= ((down_q & ~fresh) | safe) & ~((flag_q & ~fresh) | cut);
      if (load) req_flag_q <= flag_q[pick] || cut[pick];
      else if (req_valid && cut[req_chan]) req_flag_q <= 1'b1;
    end
  end

  a_cut_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> !down_q[pick])
  else $error("request of phase %0d issued after a safe request of its pulse", pick);

  // A trigger under safe without the flag is refused, and it is not a drop.
  a_safe_not_counted :
  assert property (@(posedge clk) disable iff (!rst_n) (drop & fresh & safe & ~cut) == '0)
  else $error("trigger under a safe request counted as a drop");

  a_cut_late :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready && safe[req_chan] && !cut[req_chan] && !req_flag_q |=> req_late_q)
  else $error("request of phase %0d held past a safe request and not marked late", req_chan);

  a_flag_not_late :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && req_ready && req_flag_q |-> !req_late_q)
  else $error("request of phase %0d marked late after the stage flag of its pulse", req_chan);

  a_result_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_seen_q |-> mismatch == !rsp_due_q)
  else $error("current result matched out of order");

endmodule

bind vgv_afe_iadc vgv_afe_iadc_checker u_order_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .req_valid (req_valid),
    .req_ready (req_ready),
    .req_chan  (req_chan),
    .rsp_valid (rsp_valid),
    .rsp_chan  (rsp_chan),
    .mismatch  (mismatch),
    .mid_on    (mid_on),
    .safe      (safe),
    .cut       (cut),
    .keep      (keep),
    .drop      (drop),
    .load      (load),
    .pick      (pick),
    .req_late_q(req_late_q)
);
