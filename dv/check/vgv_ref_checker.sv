// Slew invariant on the internal reference and sequence checks.
module vgv_ref_checker
  import vgv_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input ref_t        [NUM_RAILS-1:0] vref_q,
    input rail_state_e                 state_q     [NUM_RAILS],
    input ref_cfg_t    [NUM_RAILS-1:0] refc,
    input logic        [NUM_RAILS-1:0] target_valid,
    input logic        [NUM_RAILS-1:0] vid_valid,
    input logic        [NUM_RAILS-1:0] vid_fast,
    input logic        [NUM_RAILS-1:0] shutdown,
    input logic        [NUM_RAILS-1:0] run
);

  localparam int STEP_MAX = SLEW_MAX * SLEW_UNIT;

  function automatic int step_of(input logic [5:0] code);
    int clamped;
    clamped = (code < SLEW_MIN) ? SLEW_MIN : (code > SLEW_MAX) ? SLEW_MAX : int'(code);
    return clamped * SLEW_UNIT;
  endfunction

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail
    ref_cfg_t          refc_q;
    logic              fast_q;
    int                bound;
    int                bound_q;
    longint            move;
    logic        [2:0] quiet_q;  // updates since the last move, saturating

    // Fast flag from the target writes, cleared on soft-start entry
    rail_state_e       prev_state_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        fast_q       <= 1'b0;
        prev_state_q <= RAIL_OFF;
      end else begin
        prev_state_q <= state_q[r];
        if (vid_valid[r]) fast_q <= vid_fast[r];
        else if (target_valid[r]) fast_q <= 1'b0;
        else if (state_q[r] == RAIL_SOFTSTART && prev_state_q != RAIL_SOFTSTART) fast_q <= 1'b0;
      end
    end

    always_comb begin
      unique case (state_q[r])
        RAIL_SOFTSTART, RAIL_STOP: bound = step_of(refc_q.ss_slew);
        RAIL_REGULATE: bound = fast_q ? STEP_MAX : step_of(refc_q.slew);
        default: bound = STEP_MAX;
      endcase
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        refc_q  <= '0;
        bound_q <= STEP_MAX;
      end else begin
        refc_q  <= refc[r];
        bound_q <= bound;
      end
    end

    ref_t prev_vref_q;

    always_ff @(posedge clk) prev_vref_q <= vref_q[r];

    assign move = longint'(vref_q[r]) - longint'(prev_vref_q);

    a_slew :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) |-> move <= longint'(bound_q) && move >= -longint'(bound_q))
    else $error("rail %0d: reference moved %0d, step limit %0d", r, move, bound_q);

    always_ff @(posedge clk) begin
      if (!rst_n) quiet_q <= '1;
      else if (move != 0) quiet_q <= '0;
      else if (quiet_q != '1) quiet_q <= quiet_q + 3'd1;
    end

    a_update_rate :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && move != 0 |-> quiet_q == '1)
    else $error("rail %0d: reference moved twice within 8 cycles", r);

    a_shutdown :
    assert property (@(posedge clk) disable iff (!rst_n) shutdown[r] |=> state_q[r] == RAIL_FAULT)
    else $error("rail %0d: shutdown did not reach the fault state", r);

    a_run :
    assert property (@(posedge clk) disable iff (!rst_n)
        run[r] == (state_q[r] inside {RAIL_SOFTSTART, RAIL_REGULATE, RAIL_STOP}))
    else $error("rail %0d: run does not match the state", r);
  end

endmodule

bind vgv_ref vgv_ref_checker u_ref_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .vref_q      (vref_q),
    .state_q     (state_q),
    .refc        (cfg.refc),
    .target_valid(cfg.target_valid),
    .vid_valid   (vid.valid),
    .vid_fast    (vid.fast),
    .shutdown    (safe.shutdown),
    .run         (rail.run)
);
