// Assertions on the modulator's table apply, edge registers and pulse events.
module vgv_dpwm_checker
  import vgv_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic        [ NUM_RAILS-1:0] last_q,
    input logic        [ NUM_RAILS-1:0] req,
    input logic        [ NUM_RAILS-1:0] ready,
    input logic        [ NUM_RAILS-1:0] ack,
    input logic        [ NUM_RAILS-1:0] apply,
    input logic        [ NUM_RAILS-1:0] valid,
    input time_t       [ NUM_RAILS-1:0] min_edge_q,
    input time_t       [ NUM_RAILS-1:0] max_on_q,
    input time_t       [ NUM_RAILS-1:0] max_on_next_q,
    input phase_cfg_t  [NUM_PHASES-1:0] phase_cfg,
    input time_t       [NUM_PHASES-1:0] edge_q,
    input pwm_cmd_e    [NUM_PHASES-1:0] state,
    input phase_mask_t                  lead,
    input phase_mask_t                  trail,
    input phase_mask_t                  mid_on,
    input phase_mask_t                  forced,
    input phase_mask_t                  skipped,
    input phase_mask_t                  active,
    input phase_mask_t                  safe,
    input phase_mask_t                  cut
);

  // TABLE APPLY
  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail
    a_ack_at_wrap :
    assert property (@(posedge clk) disable iff (!rst_n)
        ack[r] |-> last_q[r] && req[r] && ready[r]);
    a_apply_is_ack :
    assert property (@(posedge clk) disable iff (!rst_n) apply[r] == ack[r]);
    a_wrap_applies :
    assert property (@(posedge clk) disable iff (!rst_n)
        last_q[r] && req[r] && ready[r] |-> ack[r]);
  end

  for (genvar k = 0; k < NUM_PHASES; k++) begin : g_phase
    logic  rail;
    logic  written;
    time_t low_limit;
    time_t high_limit;
    logic  mid_seen_q;
    logic  gate_cut_q;  // the gate's cut flag, by the rule of the output stage
    logic  flag_now;  // the gate's cut flag holds the pulse in this cycle
    logic  cut_now;
    logic  pulse_cut_q;
    logic  pulse_cut;  // cut in some cycle from the leading edge to this one
    logic  killed_before;  // held off in an earlier cycle of the pulse
    logic  open_q;  // trigger of the pulse still due
    logic  written_q;
    logic  ordered_q;
    time_t low_limit_q;
    time_t high_limit_q;

    assign rail = phase_cfg[k].rail;
    assign written = apply[rail] || valid[rail];
    assign low_limit = min_edge_q[rail];
    assign high_limit = apply[rail] ? max_on_next_q[rail] : max_on_q[rail];

    // EDGE CLAMPS
    // The limits are registered here instead of taken with $past, because Verilator 5.052 takes
    // $past of a rail-indexed net in this loop from the wrong rail.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        written_q    <= 1'b0;
        ordered_q    <= 1'b0;
        low_limit_q  <= '0;
        high_limit_q <= '0;
      end else begin
        written_q    <= written;
        ordered_q    <= high_limit >= low_limit;
        low_limit_q  <= low_limit;
        high_limit_q <= high_limit;
      end
    end

    a_edge_min :
    assert property (@(posedge clk) disable iff (!rst_n) written_q |-> edge_q[k] >= low_limit_q);
    a_edge_max :
    assert property (@(posedge clk) disable iff (!rst_n)
        written_q && ordered_q |-> edge_q[k] <= high_limit_q);

    // MID-ON ONCE PER PULSE, AT THE STAGE FLAG FOR A CUT PULSE
    // Safe of the same cycle does not hold the trigger back, only safe of an
    // earlier cycle of the pulse does.
    always_ff @(posedge clk) begin
      if (!rst_n) mid_seen_q <= 1'b0;
      else if (lead[k]) mid_seen_q <= mid_on[k];
      else if (mid_on[k]) mid_seen_q <= 1'b1;
    end

    assign flag_now = gate_cut_q && !(lead[k] && !forced[k]);
    assign cut_now = safe[k] || cut[k] || flag_now;
    assign pulse_cut = (pulse_cut_q && !lead[k]) || cut_now;
    assign killed_before = pulse_cut_q && !lead[k];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        gate_cut_q  <= 1'b0;
        pulse_cut_q <= 1'b0;
        open_q      <= 1'b0;
      end else begin
        gate_cut_q <= cut[k] || (gate_cut_q && !(lead[k] && !forced[k]) && !skipped[k]
            && (active[k] || (state[k] == PWM_HIGH)));
        pulse_cut_q <= pulse_cut;
        open_q <= (lead[k] || open_q) && !mid_on[k] && !cut_now && !trail[k];
      end
    end

    a_mid_once :
    assert property (@(posedge clk) disable iff (!rst_n) mid_on[k] |-> !mid_seen_q || lead[k]);
    a_mid_inside :
    assert property (@(posedge clk) disable iff (!rst_n)
        mid_on[k] |-> (state[k] == PWM_HIGH) || trail[k]);
    a_mid_not_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        mid_on[k] |-> !killed_before && (cut[k] || !flag_now))
    else $error("phase %0d: current trigger for a pulse that protection holds off", k);
    a_mid_at_cut :
    assert property (@(posedge clk) disable iff (!rst_n)
        (lead[k] || open_q) && cut[k] && !killed_before |-> mid_on[k])
    else $error("phase %0d: no current trigger at the stage flag of its pulse", k);
    a_mid_by_trail :
    assert property (@(posedge clk) disable iff (!rst_n)
        trail[k] |-> mid_seen_q || mid_on[k] || pulse_cut)
    else $error("phase %0d: pulse ended without its current trigger", k);
    a_lead_from_off :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && lead[k] |-> (state[k] == PWM_HIGH) && ($past(
        state[k]
    ) != PWM_HIGH));
  end

endmodule

bind vgv_dpwm vgv_dpwm_checker u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .last_q       (last_q),
    .req          (table_if.req),
    .ready        (table_if.ready),
    .ack          (table_if.ack),
    .apply        (ontime_if.apply),
    .valid        (ontime_if.valid),
    .min_edge_q   (min_edge_q),
    .max_on_q     (max_on_q),
    .max_on_next_q(max_on_next_q),
    .phase_cfg    (cfg_if.phase),
    .edge_q       (edge_q),
    .state        (pwm_if.state),
    .lead         (pwm_if.lead),
    .trail        (pwm_if.trail),
    .mid_on       (pwm_if.mid_on),
    .forced       (pwm_if.forced),
    .skipped      (pwm_if.skipped),
    .active       (pwm_if.active),
    .safe         (safe_if.safe),
    .cut          (safe_if.cut)
);
