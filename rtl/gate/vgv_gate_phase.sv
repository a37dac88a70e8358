// Dead-time and override logic for one phase output.
module vgv_gate_phase
  import vgv_pkg::*;
(
    input  logic     clk,
    input  logic     rst_n,
    input  pwm_cmd_e req,
    input  fine_t    req_fine,
    input  logic     lead,
    input  logic     forced,
    input  logic     skipped,
    input  logic     fall_low,
    input  logic     active,
    input  logic     safe,
    input  logic     safe_low,
    input  logic     cut,
    input  logic     enable,
    input  dead_t    dead_rise,
    input  dead_t    dead_fall,
    output pwm_cmd_e cmd_q,
    output fine_t    fine_q
);

  localparam int unsigned SinceW = 10;
  localparam logic signed [SinceW-1:0] SinceMax = 10'sd511;

  logic signed [SinceW-1:0] since_q;  // fine steps from the last turn-off to this cycle
  logic                     hold_q;  // off until the next leading edge
  logic                     cut_q;  // off until the next scheduled leading edge

  logic signed [SinceW-1:0] since_step;
  logic signed [SinceW-1:0] need_rise;
  logic signed [SinceW-1:0] need_fall;
  logic                     rise_ok;
  logic                     fall_ok;
  fine_t                    rise_fine;
  fine_t                    fall_fine;
  pwm_cmd_e                 cmd_next;
  fine_t                    fine_next;
  logic                     turn_off;
  logic                     hold_next;
  logic                     lead_restart;
  logic                     scheduled;
  logic                     cut_next;

  // DEAD TIME
  // need = dead - (since + 32), the wait into the next cycle
  assign since_step = (since_q > SinceMax - 10'sd32) ? SinceMax : since_q + 10'sd32;
  assign need_rise = $signed({2'b00, dead_rise}) - since_q - 10'sd32;
  assign need_fall = $signed({2'b00, dead_fall}) - since_q - 10'sd32;
  assign rise_ok = (need_rise < 10'sd32);
  assign fall_ok = (need_fall < 10'sd32);

  always_comb begin
    rise_fine = req_fine;
    if (!need_rise[SinceW-1] && (need_rise[FINE_W-1:0] > req_fine))
      rise_fine = need_rise[FINE_W-1:0];
    fall_fine = req_fine;
    if (!need_fall[SinceW-1] && (need_fall[FINE_W-1:0] > req_fine))
      fall_fine = need_fall[FINE_W-1:0];
  end

  // CUT HOLD
  // A phase cut by its own stage flag ignores forced edges until its schedule
  // moves on, so the transient engine cannot turn the stage on again in the
  // period of its over-current. A phase outside the mask has no schedule, and
  // its cut ends once the modulator stops requesting the forced pulse.
  assign scheduled = lead && !forced;
  assign cut_next  = cut || (cut_q && !scheduled && !skipped && (active || (req == PWM_HIGH)));

  // COMMAND
  // A skip that rests an unfired phase LOW under a paused falling ramp ends the hold as a
  // leading edge does, because the output is then far above its reference.
  always_comb begin
    cmd_next     = cmd_q;
    fine_next    = '0;
    turn_off     = 1'b0;
    hold_next    = hold_q && !fall_low;
    lead_restart = 1'b0;

    if (safe) begin
      hold_next = 1'b1;
      if (safe_low && (cmd_q == PWM_TRI)) begin
        if (fall_ok) begin
          cmd_next  = PWM_LOW;
          fine_next = need_fall[SinceW-1] ? '0 : need_fall[FINE_W-1:0];
        end
      end else if (!(safe_low && (cmd_q == PWM_LOW)) && (cmd_q != PWM_TRI)) begin
        cmd_next = PWM_TRI;
        turn_off = 1'b1;
      end
    end else if (!enable || (hold_q && !lead && !fall_low) || (cut_q && !scheduled)) begin
      hold_next = 1'b1;
      if (cmd_q != PWM_TRI) begin
        cmd_next = PWM_TRI;
        turn_off = 1'b1;
      end
    end else if (lead && forced && (cmd_q == PWM_TRI)) begin
      // A forced edge from tri-state skips the uniform restart and turns on as soon as
      // the dead time since the real turn-off allows, to meet the transient latency.
      hold_next = 1'b0;
      if (rise_ok) begin
        cmd_next  = PWM_HIGH;
        fine_next = rise_fine;
      end
    end else if (lead) begin
      // Count a turn-off at the next edge on every leading edge. The high side then
      // turns on exactly dead_rise after its request, from low or from tri-state alike,
      // which keeps pulse widths and phase spacing at the pins independent of the off state.
      hold_next    = 1'b0;
      lead_restart = 1'b1;
      cmd_next     = PWM_TRI;
    end else if (req != cmd_q) begin
      if ((req == PWM_TRI) || (cmd_q != PWM_TRI)) begin
        cmd_next  = PWM_TRI;
        fine_next = req_fine;
        turn_off  = 1'b1;
      end else if ((req == PWM_HIGH) && rise_ok) begin
        cmd_next  = PWM_HIGH;
        fine_next = rise_fine;
      end else if ((req == PWM_LOW) && fall_ok) begin
        cmd_next  = PWM_LOW;
        fine_next = fall_fine;
      end
    end
  end

  // REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_q   <= PWM_TRI;
      fine_q  <= '0;
      since_q <= SinceMax;
      hold_q  <= 1'b1;
      cut_q   <= 1'b0;
    end else begin
      cmd_q  <= cmd_next;
      fine_q <= (cmd_next != cmd_q) ? fine_next : '0;
      hold_q <= hold_next;
      cut_q  <= cut_next;
      if (lead_restart) since_q <= '0;
      else if (turn_off) since_q <= -$signed({5'b0, fine_next});
      else since_q <= since_step;
    end
  end

endmodule
