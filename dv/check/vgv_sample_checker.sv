// Current samples against the centre of the high interval at the pins.
module vgv_sample_checker
  import vgv_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input pwm_cmd_e    [ NUM_PHASES-1:0] pwm_cmd,
    input fine_t       [ NUM_PHASES-1:0] pwm_fine,
    input logic                          iadc_req_valid,
    input logic                          iadc_req_ready,
    input logic        [PHASE_IDX_W-1:0] iadc_req_chan,
    input phase_mask_t                   lead,
    input phase_mask_t                   forced,
    input phase_mask_t                   trail,
    input phase_mask_t                   mid_on,
    input phase_mask_t                   safe,
    input logic        [  NUM_RAILS-1:0] run,
    input logic        [  NUM_RAILS-1:0] blank,
    input time_t       [ NUM_PHASES-1:0] edge_q,
    input phase_cfg_t  [ NUM_PHASES-1:0] phase_cfg,
    input pwm_cfg_t    [  NUM_RAILS-1:0] pwm_cfg
);

  localparam longint Never = -1;
  localparam longint ShortPulse = 96;  // edge_q + dead_rise below this is sampled late

  // PULSE RECORD PER PHASE
  longint cycle;
  longint lead_at[NUM_PHASES];
  longint trigger_at[NUM_PHASES];
  longint sample_at[NUM_PHASES];  // fine steps, the accepting edge
  longint on_at[NUM_PHASES];  // fine steps, high side on at the pins
  time_t trigger_edge[NUM_PHASES];
  time_t edge_before[NUM_PHASES];  // edge register of the previous cycle
  dead_t dead_before[NUM_PHASES];  // dead_rise of the previous cycle
  logic [NUM_PHASES-1:0] on_seen;  // high side on at the pins since the leading edge
  logic [NUM_PHASES-1:0] plain;  // unforced, uncut, edge unmoved, request not held
  phase_mask_t stopping;  // blank, run low or disabled
  phase_mask_t stopped_q;  // stopping in the previous cycle
  pwm_cmd_e last_cmd[NUM_PHASES];
  logic presented_q;
  logic live_q;  // the previous cycle was out of reset

  // RESULT OF THE PULSE THAT ENDED AT THE PINS IN THIS CYCLE
  logic [NUM_PHASES-1:0] checked;
  logic [NUM_PHASES-1:0] centred;
  longint offset[NUM_PHASES];  // twice the sample less the centre

  always_comb
    for (int p = 0; p < NUM_PHASES; p++)
      stopping[p] = blank[phase_cfg[p].rail] || !run[phase_cfg[p].rail] || !phase_cfg[p].enable;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle       <= 0;
      presented_q <= 1'b0;
      live_q      <= 1'b0;
      stopped_q   <= '0;
      plain       <= '0;
      on_seen     <= '0;
      checked     <= '0;
      centred     <= '0;
      for (int p = 0; p < NUM_PHASES; p++) begin
        lead_at[p]      <= Never;
        trigger_at[p]   <= Never;
        sample_at[p]    <= Never;
        on_at[p]        <= Never;
        trigger_edge[p] <= '0;
        edge_before[p]  <= '0;
        dead_before[p]  <= '0;
        last_cmd[p]     <= PWM_TRI;
        offset[p]       <= 0;
      end
    end else begin
      cycle       <= cycle + 1;
      presented_q <= iadc_req_valid && !iadc_req_ready;
      stopped_q   <= stopping;
      live_q      <= 1'b1;
      checked     <= '0;
      centred     <= '0;

      for (int p = 0; p < NUM_PHASES; p++) begin
        automatic longint pin_time = cycle * 32 + longint'(pwm_fine[p]);
        automatic longint span;
        automatic longint twice;
        automatic dead_t  dead = pwm_cfg[phase_cfg[p].rail].dead_rise;

        // modulator events
        if (lead[p]) begin
          lead_at[p]    <= cycle;
          trigger_at[p] <= Never;
          sample_at[p]  <= Never;
          on_seen[p]    <= 1'b0;
          plain[p]      <= !forced[p] && !safe[p];
        end else begin
          if (safe[p]) plain[p] <= 1'b0;
          if (trigger_at[p] != Never && !trail[p] && edge_q[p] != trigger_edge[p]) plain[p] <= 1'b0;

          // Blank, run and a disable end a pulse in the cycle after they are
          // seen, which can be the cycle of its edge register. A pulse that force
          // holds past its edge register ends in a later cycle.
          if (trail[p] && live_q && stopped_q[p]) plain[p] <= 1'b0;
          if (trail[p] && cycle - lead_at[p] != longint'(trigger_edge[p][TIME_W-1:FINE_W]))
            plain[p] <= 1'b0;
        end
        // A trigger in the cycle that moves the edge earlier can come after its
        // point on the new edge, which the trigger rule allows.
        if (mid_on[p]) begin
          trigger_at[p]   <= cycle;
          trigger_edge[p] <= edge_q[p];
          if (!lead[p] && live_q && edge_q[p] < edge_before[p]) plain[p] <= 1'b0;
        end
        edge_before[p] <= edge_q[p];

        // The modulator keeps the turn-on delay of a pulse once the gate has
        // turned it on, so a dead-time commit later in the pulse is judged like
        // any other. A commit between a trigger and the turn-on cannot be met.
        // In the leading-edge cycle on_seen still holds the previous pulse.
        if ((mid_on[p] || (trigger_at[p] != Never && !lead[p])) && (lead[p] || !on_seen[p]) &&
            pwm_cmd[p] != PWM_HIGH && live_q && dead != dead_before[p])
          plain[p] <= 1'b0;
        dead_before[p] <= dead;
        if (pwm_cmd[p] == PWM_HIGH) on_seen[p] <= 1'b1;

        // request of the pulse, timed from its trigger
        if (iadc_req_valid && !(live_q && presented_q) && int'(iadc_req_chan) == p &&
            trigger_at[p] != Never) begin
          if (cycle == trigger_at[p] + 2 && iadc_req_ready) sample_at[p] <= (cycle + 1) * 32;
          else plain[p] <= 1'b0;
        end

        // pins
        if (live_q && pwm_cmd[p] != last_cmd[p]) begin
          if (pwm_cmd[p] == PWM_HIGH) on_at[p] <= pin_time;
          if (last_cmd[p] == PWM_HIGH && lead_at[p] != Never) begin
            span  = on_at[p] + pin_time - (lead_at[p] + 1) * 64;
            twice = 2 * sample_at[p] - on_at[p] - pin_time;
            if (plain[p] && sample_at[p] != Never && on_at[p] > lead_at[p] * 32 &&
                span >= ShortPulse) begin
              checked[p] <= 1'b1;
              centred[p] <= (twice >= -32) && (twice < 32);
              offset[p]  <= twice;
            end
          end
        end
        last_cmd[p] <= pwm_cmd[p];
      end
    end
  end

  for (genvar p = 0; p < NUM_PHASES; p++) begin : g_phase
    a_sample_centred :
    assert property (@(posedge clk) disable iff (!rst_n) live_q && checked[p] |-> centred[p])
    else $error("phase %0d: current sampled %0d half fine steps from the centre", p, offset[p]);
  end

  c_sample_centred :
  cover property (@(posedge clk) disable iff (!rst_n) checked != '0);

endmodule

bind vgv_top vgv_sample_checker u_sample_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .pwm_cmd       (pwm_cmd),
    .pwm_fine      (pwm_fine),
    .iadc_req_valid(iadc_req_valid),
    .iadc_req_ready(iadc_req_ready),
    .iadc_req_chan (iadc_req_chan),
    .lead          (pwm_if.lead),
    .forced        (pwm_if.forced),
    .trail         (pwm_if.trail),
    .mid_on        (pwm_if.mid_on),
    .safe          (safe_if.safe),
    .run           (rail_if.run),
    .blank         (atr_if.blank),
    .edge_q        (u_dpwm.edge_q),
    .phase_cfg     (cfg_if.phase),
    .pwm_cfg       (cfg_if.pwm)
);
