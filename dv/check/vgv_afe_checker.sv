// Request accounting and handshake checks for the sense front end.
module vgv_afe_checker
  import vgv_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input phase_mask_t                   mid_on,
    input phase_mask_t                   trail,
    input phase_mask_t                   safe,
    input phase_mask_t                   cut,
    input phase_mask_t                   req_drop,
    input logic                          iadc_req_valid,
    input logic                          iadc_req_ready,
    input logic        [PHASE_IDX_W-1:0] iadc_req_chan,
    input logic                          iadc_rsp_valid,
    input logic                          vt_req_valid,
    input logic                          vt_req_ready,
    input logic                          vt_req_chan,
    input logic                          vt_rsp_valid,
    input logic        [  NUM_RAILS-1:0] sample_valid,
    input phase_mask_t                   phase_valid,
    input phase_mask_t                   zero,
    input cur_t        [ NUM_PHASES-1:0] phase_cur,
    input logic        [  NUM_RAILS-1:0] rail_stop,
    input phase_cfg_t  [ NUM_PHASES-1:0] phase_cfg
);

  localparam int QUEUE_DEPTH = NUM_PHASES;

  // HANDSHAKE STABILITY
  a_iadc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      iadc_req_valid && !iadc_req_ready |=> iadc_req_valid && $stable(
      iadc_req_chan
  ))
  else $error("current request withdrawn or changed before ready");

  a_vt_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      vt_req_valid && !vt_req_ready |=> vt_req_valid && $stable(
      vt_req_chan
  ))
  else $error("Vin/temperature request withdrawn or changed before ready");

  // Zeros of skipped and dropped phases may join a result in one cycle.
  phase_mask_t zero_q;

  always_ff @(posedge clk) begin
    if (!rst_n) zero_q <= '0;
    else zero_q <= zero;
  end

  a_phase_valid_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(phase_valid & ~zero_q))
  else $error("more than one phase result in a cycle");

  // ONE REQUEST PER PULSE PER PHASE
  // A request newly presented in cycle c was loaded in c-1, so triggers and
  // drops are taken one cycle late to line up with it. A trigger under safe
  // without the stage flag opens no request and is not counted as a drop.
  logic        presented_q;
  phase_mask_t issue;
  phase_mask_t mid_on_q;
  phase_mask_t taken;  // trigger the front end accepts
  phase_mask_t trail_q;
  phase_mask_t safe_q;
  phase_mask_t cut_q;
  phase_mask_t kept_q;  // the open request has met the stage flag
  phase_mask_t drop_q;
  int          open_q                                             [NUM_PHASES];
  int          open_next                                          [NUM_PHASES];

  assign issue = (iadc_req_valid && !presented_q) ? (phase_mask_t'(1) << iadc_req_chan) : '0;
  assign taken = mid_on_q & (~safe_q | cut_q);

  always_comb begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      open_next[p] = open_q[p] + int'(taken[p]) - int'(issue[p]) - int'(drop_q[p]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      presented_q <= 1'b0;
      mid_on_q    <= '0;
      trail_q     <= '0;
      safe_q      <= '0;
      cut_q       <= '0;
      kept_q      <= '0;
      drop_q      <= '0;
      for (int p = 0; p < NUM_PHASES; p++) open_q[p] <= 0;
    end else begin
      presented_q <= iadc_req_valid && !iadc_req_ready;
      mid_on_q    <= mid_on;
      trail_q     <= trail;
      safe_q      <= safe;
      cut_q       <= cut;
      drop_q      <= req_drop;
      for (int p = 0; p < NUM_PHASES; p++) begin
        open_q[p] <= open_next[p];
        kept_q[p] <= (open_next[p] != 0) && (kept_q[p] || cut_q[p]);
      end
    end
  end

  for (genvar p = 0; p < NUM_PHASES; p++) begin : g_phase
    a_open_range :
    assert property (@(posedge clk) disable iff (!rst_n) open_q[p] inside {0, 1})
    else $error("phase %0d: %0d triggers not resolved by issue or drop", p, open_q[p]);

    // A request that has met the stage flag of its phase waits for its turn.
    a_closed_after_trail :
    assert property (@(posedge clk) disable iff (!rst_n)
        trail_q[p] && !kept_q[p] && !cut_q[p] |=> open_q[p] == 0)
    else $error("phase %0d: request still open after its trailing edge", p);

    a_closed_after_safe :
    assert property (@(posedge clk) disable iff (!rst_n)
        safe_q[p] && !kept_q[p] && !cut_q[p] |=> open_q[p] == 0)
    else $error("phase %0d: request still open after a safe request", p);

    a_kept_after_cut :
    assert property (@(posedge clk) disable iff (!rst_n)
        (kept_q[p] || cut_q[p]) && !mid_on_q[p] |-> !drop_q[p])
    else $error("phase %0d: request dropped after the stage flag of its pulse", p);
  end

  // OUTSTANDING REQUESTS
  int iadc_open_q;
  int vt_open_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      iadc_open_q <= 0;
      vt_open_q   <= 0;
    end else begin
      iadc_open_q <= iadc_open_q + int'(iadc_req_valid && iadc_req_ready) -
          int'(iadc_rsp_valid && iadc_open_q > 0);
      vt_open_q <= vt_open_q + int'(vt_req_valid && vt_req_ready) -
          int'(vt_rsp_valid && vt_open_q > 0);
    end
  end

  a_iadc_open :
  assert property (@(posedge clk) disable iff (!rst_n) iadc_open_q <= QUEUE_DEPTH)
  else $error("more than %0d current requests outstanding", QUEUE_DEPTH);

  a_vt_open :
  assert property (@(posedge clk) disable iff (!rst_n) vt_open_q <= 1 && !(vt_req_valid &&
      vt_open_q != 0))
  else $error("second Vin/temperature request while one is outstanding");

  // SAMPLE SPACING
  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail
    logic [3:0] since_q;

    always_ff @(posedge clk) begin
      if (!rst_n) since_q <= 4'd8;
      else if (sample_valid[r]) since_q <= 4'd1;
      else if (since_q != 4'd8) since_q <= since_q + 4'd1;
    end

    a_spacing :
    assert property (@(posedge clk) disable iff (!rst_n) sample_valid[r] |-> since_q == 4'd8)
    else $error("rail %0d: samples closer than 8 cycles", r);
  end


  // STOPPED RAILS READ ZERO
  // The stop history is registered here, so that the property compares
  // registers only.
  for (genvar p = 0; p < NUM_PHASES; p++) begin : g_stop
    logic [1:0] stop_q;

    always_ff @(posedge clk) begin
      if (!rst_n) stop_q <= '0;
      else stop_q <= {stop_q[0], rail_stop[phase_cfg[p].rail]};
    end

    a_stopped_zero :
    assert property (@(posedge clk) disable iff (!rst_n) stop_q == 2'b11 |-> phase_cur[p] == '0)
    else $error("phase %0d: current %0d on stopped rail %0d", p, phase_cur[p], phase_cfg[p].rail);
  end

endmodule

bind vgv_afe vgv_afe_checker u_afe_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .mid_on        (pwm.mid_on),
    .trail         (pwm.trail),
    .safe          (safe.safe),
    .cut           (safe.cut),
    .req_drop      (req_drop),
    .iadc_req_valid(iadc_req_valid),
    .iadc_req_ready(iadc_req_ready),
    .iadc_req_chan (iadc_req_chan),
    .iadc_rsp_valid(iadc_rsp_valid),
    .vt_req_valid  (vt_req_valid),
    .vt_req_ready  (vt_req_ready),
    .vt_req_chan   (vt_req_chan),
    .vt_rsp_valid  (vt_rsp_valid),
    .sample_valid  (sample.valid),
    .phase_valid   (meas.phase_valid),
    .zero          (u_iadc.zero),
    .phase_cur     (meas.phase_cur),
    .rail_stop     (rail_stop),
    .phase_cfg     (cfg.phase)
);
