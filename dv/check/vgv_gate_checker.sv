// Assertions on the gate commands: encoding, dead time and overrides.
module vgv_gate_checker
  import vgv_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input pwm_cmd_e    [NUM_PHASES-1:0] pwm_cmd,
    input fine_t       [NUM_PHASES-1:0] pwm_fine,
    input phase_mask_t                  safe,
    input phase_mask_t                  safe_low,
    input phase_mask_t                  cut,
    input pwm_cmd_e    [NUM_PHASES-1:0] req,
    input fine_t       [NUM_PHASES-1:0] req_fine,
    input phase_mask_t                  lead,
    input phase_mask_t                  forced,
    input phase_mask_t                  skipped,
    input phase_mask_t                  fall_low,
    input phase_mask_t                  active,
    input phase_cfg_t  [NUM_PHASES-1:0] phase_cfg,
    input pwm_cfg_t    [ NUM_RAILS-1:0] pwm_cfg
);

  longint cycle_q;

  always_ff @(posedge clk) begin
    if (!rst_n) cycle_q <= 0;
    else cycle_q <= cycle_q + 1;
  end

  for (genvar k = 0; k < NUM_PHASES; k++) begin : g_phase
    pwm_cmd_e prev_q;
    logic     off_seen_q;  // a real turn-off has happened since reset
    longint   off_time_q;  // fine steps
    logic     high_seen_q;
    longint   high_off_q;  // last high-side turn-off, fine steps
    longint   now_fine;
    logic     rise;
    logic     fall;
    dead_t    dead_rise;
    dead_t    dead_fall;
    dead_t    dead_rise_q;  // in force in the cycle that decided the pins
    dead_t    dead_fall_q;
    logic     cut_q;  // own stage flag seen, schedule not moved on yet
    longint   restart_time_q;  // turn-off counted at a leading edge
    logic     restart;
    longint   last_off;  // fine steps, including a turn-off shown in this cycle
    logic     force_ready;  // forced edge that must turn the phase on next cycle
    logic     force_ready_q;
    logic     held_q;  // off since reset, safe, disable or cut, until a release
    logic     overridden;  // safe, disable or cut decides the next command
    logic     low_ready;  // fall_low that must turn the low side on next cycle
    logic     low_ready_q;
    longint   low_time;  // fine steps
    longint   low_time_q;

    assign now_fine = cycle_q * 32 + longint'(pwm_fine[k]);
    assign rise = (prev_q == PWM_TRI) && (pwm_cmd[k] == PWM_HIGH);
    assign fall = (prev_q == PWM_TRI) && (pwm_cmd[k] == PWM_LOW);
    assign dead_rise = pwm_cfg[phase_cfg[k].rail].dead_rise;
    assign dead_fall = pwm_cfg[phase_cfg[k].rail].dead_fall;
    // Every leading edge but a forced one from TRI, or one refused to a cut phase,
    // counts as a turn-off at the start of the next cycle.
    assign restart = lead[k] && !safe[k] && phase_cfg[k].enable
        && !(forced[k] && (cut_q || (pwm_cmd[k] == PWM_TRI)));
    always_comb begin
      last_off = off_seen_q ? off_time_q : -1_000_000;
      if ((prev_q != PWM_TRI) && (pwm_cmd[k] == PWM_TRI)) last_off = now_fine;
      if (restart_time_q > last_off) last_off = restart_time_q;
    end
    assign force_ready = lead[k] && forced[k] && (pwm_cmd[k] == PWM_TRI) && !cut_q && !safe[k]
        && phase_cfg[k].enable && ((cycle_q + 1) * 32 + 31 - last_off >= longint'(dead_rise));

    // HOLD RELEASE
    // A held phase leaves TRI only after a leading edge, or after a fall_low that rests it
    // LOW. That LOW is then placed as any LOW request from TRI.
    assign overridden = safe[k] || !phase_cfg[k].enable || (cut_q && !(lead[k] && !forced[k]));
    always_comb begin
      low_time = (cycle_q + 1) * 32 + longint'(req_fine[k]);
      if (last_off + longint'(dead_fall) > low_time) low_time = last_off + longint'(dead_fall);
    end
    assign low_ready = fall_low[k] && !overridden && !lead[k] && (req[k] == PWM_LOW)
        && (pwm_cmd[k] == PWM_TRI) && (low_time <= (cycle_q + 1) * 32 + 31);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        prev_q         <= PWM_TRI;
        off_seen_q     <= 1'b0;
        off_time_q     <= 0;
        high_seen_q    <= 1'b0;
        high_off_q     <= 0;
        cut_q          <= 1'b0;
        restart_time_q <= -1_000_000;
        force_ready_q  <= 1'b0;
        held_q         <= 1'b1;
        low_ready_q    <= 1'b0;
        low_time_q     <= 0;
        dead_rise_q    <= '0;
        dead_fall_q    <= '0;
      end else begin
        force_ready_q <= force_ready;
        low_ready_q   <= low_ready;
        low_time_q    <= low_time;
        dead_rise_q   <= dead_rise;
        dead_fall_q   <= dead_fall;
        if (overridden) held_q <= 1'b1;
        else if (lead[k] || fall_low[k]) held_q <= 1'b0;
        if (restart) restart_time_q <= (cycle_q + 1) * 32;
        cut_q <= cut[k] || (cut_q && !(lead[k] && !forced[k]) && !skipped[k]
            && (active[k] || (req[k] == PWM_HIGH)));
        prev_q <= pwm_cmd[k];
        if ((prev_q != PWM_TRI) && (pwm_cmd[k] == PWM_TRI)) begin
          off_seen_q <= 1'b1;
          off_time_q <= now_fine;
        end
        if ((prev_q == PWM_HIGH) && (pwm_cmd[k] != PWM_HIGH)) begin
          high_seen_q <= 1'b1;
          high_off_q  <= now_fine;
        end
      end
    end

    // ENCODING AND CHANGES
    a_legal :
    assert property (@(posedge clk) disable iff (!rst_n) pwm_cmd[k] != pwm_cmd_e'(2'b11));
    a_through_tri :
    assert property (@(posedge clk) disable iff (!rst_n)
        !((prev_q == PWM_HIGH) && (pwm_cmd[k] == PWM_LOW))
        && !((prev_q == PWM_LOW) && (pwm_cmd[k] == PWM_HIGH)));
    a_fine_on_change :
    assert property (@(posedge clk) disable iff (!rst_n)
        (pwm_cmd[k] == prev_q) |-> (pwm_fine[k] == '0));

    // DEAD TIME
    // The gate decides a turn-on one cycle before the pins show it, so a commit
    // that lands in between must not be held against that turn-on.
    a_dead_rise :
    assert property (@(posedge clk) disable iff (!rst_n)
        rise && off_seen_q |-> (now_fine - off_time_q) >= longint'(dead_rise_q));
    a_dead_fall :
    assert property (@(posedge clk) disable iff (!rst_n)
        fall && off_seen_q |-> (now_fine - off_time_q) >= longint'(dead_fall_q));

    // MIN OFF AT THE PINS
    a_min_off :
    assert property (@(posedge clk) disable iff (!rst_n)
        rise && high_seen_q |->
        (now_fine - high_off_q) >= 32 * longint'(pwm_cfg[phase_cfg[k].rail].min_off));

    // OVERRIDES
    a_no_high_when_safe :
    assert property (@(posedge clk) disable iff (!rst_n)
        safe[k] || !phase_cfg[k].enable |=> pwm_cmd[k] != PWM_HIGH);
    a_safe_tri :
    assert property (@(posedge clk) disable iff (!rst_n)
        safe[k] && !safe_low[k] |=> pwm_cmd[k] == PWM_TRI);
    a_cut_until_lead :
    assert property (@(posedge clk) disable iff (!rst_n) cut_q |-> pwm_cmd[k] != PWM_HIGH);
    a_forced_on :
    assert property (@(posedge clk) disable iff (!rst_n) force_ready_q |-> pwm_cmd[k] == PWM_HIGH);
    c_cut_forced :
    cover property (@(posedge clk) disable iff (!rst_n) cut_q && !safe[k] && lead[k] && forced[k]);
    c_cut_shed_end :
    cover property (@(posedge clk) disable iff (!rst_n)
        cut_q && !cut[k] && !active[k] && (req[k] != PWM_HIGH));
    c_forced_after_hold :
    cover property (@(posedge clk) disable iff (!rst_n) force_ready_q && !active[k]);
    a_disabled_tri :
    assert property (@(posedge clk) disable iff (!rst_n)
        !safe[k] && !phase_cfg[k].enable |=> pwm_cmd[k] == PWM_TRI);

    // HOLD
    a_hold_tri :
    assert property (@(posedge clk) disable iff (!rst_n)
        held_q && !safe[k] && !lead[k] && !fall_low[k] |=> pwm_cmd[k] == PWM_TRI)
    else $error("phase %0d left its hold without a leading edge or fall_low", k);
    a_hold_low :
    assert property (@(posedge clk) disable iff (!rst_n)
        held_q && !safe[k] && !fall_low[k] |=> pwm_cmd[k] != PWM_LOW)
    else $error("held phase %0d turned its low side on without a fall_low", k);
    a_fall_low_on :
    assert property (@(posedge clk) disable iff (!rst_n)
        low_ready_q |-> (pwm_cmd[k] == PWM_LOW) && (now_fine == low_time_q))
    else
      $error(
          "phase %0d after fall_low shows %s at %0d, LOW expected at %0d",
          k,
          pwm_cmd[k].name(),
          now_fine,
          low_time_q
      );
    c_fall_low_release :
    cover property (@(posedge clk) disable iff (!rst_n) held_q && fall_low[k] && !overridden);
  end

endmodule

bind vgv_gate vgv_gate_checker u_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .pwm_cmd  (pwm_cmd),
    .pwm_fine (pwm_fine),
    .safe     (safe_if.safe),
    .safe_low (safe_if.safe_low),
    .cut      (safe_if.cut),
    .req      (pwm_if.state),
    .req_fine (pwm_if.fine),
    .lead     (pwm_if.lead),
    .forced   (pwm_if.forced),
    .skipped  (pwm_if.skipped),
    .fall_low (pwm_if.fall_low),
    .active   (pwm_if.active),
    .phase_cfg(cfg_if.phase),
    .pwm_cfg  (cfg_if.pwm)
);
