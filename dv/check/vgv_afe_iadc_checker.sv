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
  phase_mask_t cut_q;  // safe seen since the phase's last trigger

  always_ff @(posedge clk) begin
    if (!rst_n) cut_q <= '0;
    else cut_q <= (cut_q & ~mid_on) | safe;
  end

  a_cut_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> !cut_q[pick])
  else $error("request of phase %0d issued after a safe request of its pulse", pick);

  a_cut_late :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready && safe[req_chan] |=> req_late_q)
  else $error("request of phase %0d held past a safe request and not marked late", req_chan);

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
    .load      (load),
    .pick      (pick),
    .req_late_q(req_late_q)
);
