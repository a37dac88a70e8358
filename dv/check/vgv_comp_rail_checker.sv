// Assertions on the update frame, anti-windup and off state of one compensator rail.
module vgv_comp_rail_checker
  import vgv_pkg::*;
  import vgv_comp_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       run,
    input logic                       start,
    input logic                       frozen,
    input logic        [FRAME_LAST:1] slot_q,
    input frame_mode_e                mode_q,
    input logic                       load_duty_q,
    input logic                       flag_hi,
    input logic                       flag_lo,
    input logic                       ki_e_pos,
    input logic                       ki_e_neg,
    input state_t                     integ_q,
    input state_t                     integ_next,
    input wide_t                      bound_hi,
    input wide_t                      bound_lo,
    input r_state_t                   pd_q,
    input q_state_t                   a2_term_q,
    input state_t                     sum_q,
    input ps_t                        ps_q,
    input ps_t                        ps_alt_q,
    input logic                       pending_q,
    input logic                       preload_req,
    input logic                       preload_use_duty,
    input duty_t                      preload_duty,
    input logic                       preload_start,
    input duty_t                      duty_in_q
);

  logic normal_update;
  logic in_bounds;

  assign normal_update = run && slot_q[4] && (mode_q == MODE_NORMAL);
  assign in_bounds = (WIDE_W'(integ_q) <= bound_hi) && (WIDE_W'(integ_q) >= bound_lo);

  // UPDATE FINISHED BEFORE THE NEXT SAMPLE
  // A new frame may overlap only the commit slot of the previous one.
  a_frame_done :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !(|slot_q[FRAME_LAST-1:1]));
  a_commit_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      run && start ##1 run [* FRAME_LAST] |-> slot_q[FRAME_LAST]);

  // ANTI-WINDUP
  a_hold_high :
  assert property (@(posedge clk) disable iff (!rst_n)
      normal_update && flag_hi && ki_e_pos |-> integ_next == integ_q);
  a_hold_low :
  assert property (@(posedge clk) disable iff (!rst_n)
      normal_update && flag_lo && ki_e_neg |-> integ_next == integ_q);
  a_no_rise_at_max :
  assert property (@(posedge clk) disable iff (!rst_n)
      normal_update && flag_hi && in_bounds |-> integ_next <= integ_q);
  a_no_fall_at_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      normal_update && flag_lo && in_bounds |-> integ_next >= integ_q);

  // DUTY PRELOAD
  // The integrator takes the bounded duty, which is how a start lands on the output it finds.
  wide_t duty_wide;
  wide_t duty_bounded;

  assign duty_wide = WIDE_W'({1'b0, duty_in_q}) <<< DUTY_SHIFT;
  assign duty_bounded = (duty_wide > bound_hi) ? bound_hi : (duty_wide < bound_lo) ? bound_lo :
      duty_wide;

  a_duty_preload :
  assert property (@(posedge clk) disable iff (!rst_n)
      run && slot_q[4] && (mode_q == MODE_DUTY) |-> WIDE_W'(integ_next) == duty_bounded);

  // A frozen frame that takes the duty still runs the PD filter, which the lane checks.
  a_frozen_duty :
  assert property (@(posedge clk) disable iff (!rst_n)
      run && slot_q[4] && (mode_q == MODE_FROZEN) && load_duty_q |->
      WIDE_W'(integ_next) == duty_bounded);

  a_duty_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
      run && slot_q[1] |-> load_duty_q == (mode_q == MODE_DUTY) ||
      (load_duty_q && mode_q == MODE_FROZEN));

  // The first frame after a DUTY request takes that duty unless a newer request came, frozen
  // or not. The first cycle of an event drops a phase-manager DUTY, pending or requested in that
  // cycle, and the next frame then takes no duty.
  duty_t requested_q;
  logic  requested_duty_q;
  logic  requested_start_q;
  logic  dropped_q;  // no preload left after such a drop
  logic  frozen_q;
  logic  event_rise;
  logic  drop_now;
  logic  ignore_now;
  logic  accepted;
  logic  duty_live;

  assign event_rise = frozen && !frozen_q;
  assign drop_now = event_rise && requested_duty_q && !requested_start_q;
  assign ignore_now = event_rise && preload_req && preload_use_duty && !preload_start;
  assign accepted = preload_req && !ignore_now;
  assign duty_live = requested_duty_q && !drop_now;

  always_ff @(posedge clk) begin
    if (!rst_n) frozen_q <= 1'b0;
    else frozen_q <= frozen;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !run) begin
      requested_duty_q  <= 1'b0;
      requested_q       <= '0;
      requested_start_q <= 1'b0;
      dropped_q         <= 1'b0;
    end else if (accepted) begin
      requested_duty_q  <= preload_use_duty;
      requested_q       <= preload_duty;
      requested_start_q <= preload_start;
      dropped_q         <= 1'b0;
    end else if (drop_now || ignore_now || slot_q[1]) begin
      requested_duty_q <= duty_live && !slot_q[1];
      dropped_q        <= (drop_now || ignore_now) && !(duty_live && !slot_q[1]);
    end
  end

  a_duty_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && run && slot_q[1] && $past(
      duty_live && !accepted
  ) |-> load_duty_q && duty_in_q == requested_q);

  a_entry_duty_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && run && slot_q[1] && $past(
      !duty_live && !accepted && (dropped_q || drop_now || ignore_now)
  ) |-> !load_duty_q);

  // KEEP AROUND AN EVENT
  // A KEEP frame needs a KEEP request made outside an event and after the first frame that
  // follows one, and not followed by an event cycle, a DUTY request or another frame.
  logic since_event_q;  // an event has ended and no frame has started since
  logic keep_live;
  logic keep_live_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !run) since_event_q <= 1'b0;
    else if (frozen) since_event_q <= 1'b1;
    else if (start) since_event_q <= 1'b0;
  end

  assign keep_live = !frozen && !since_event_q && ((preload_req && !preload_use_duty) ||
      (keep_live_q && !preload_req));

  always_ff @(posedge clk) begin
    if (!rst_n || !run) keep_live_q <= 1'b0;
    else keep_live_q <= keep_live && !start;
  end

  a_keep_outside_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && run && slot_q[1] && (mode_q == MODE_KEEP) |-> $past(keep_live));

  a_handback_not_keep :
  assert property (@(posedge clk) disable iff (!rst_n)
      run && start && !frozen && since_event_q |=> mode_q != MODE_KEEP);

  // OFF STATE
  a_off_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
      !run |=> (integ_q == '0) && (pd_q == '0) && (a2_term_q == '0) && (sum_q == '0)
      && (ps_q == '0) && (ps_alt_q == '0) && !pending_q);

endmodule

bind vgv_comp_rail vgv_comp_rail_checker u_rail_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .run       (run),
    .start     (start),
    .frozen    (start_frozen),
    .slot_q    (slot_q),
    .mode_q    (mode_q),
    .load_duty_q(load_duty_q),
    .flag_hi   (flag_hi),
    .flag_lo   (flag_lo),
    .ki_e_pos  (ki_e_pos),
    .ki_e_neg  (ki_e_neg),
    .integ_q   (integ_q),
    .integ_next(integ_next),
    .bound_hi  (bound_hi),
    .bound_lo  (bound_lo),
    .pd_q      (pd_q),
    .a2_term_q (a2_term_q),
    .sum_q     (sum_q),
    .ps_q      (ps_q),
    .ps_alt_q  (ps_alt_q),
    .pending_q (pending_q),
    .preload_req(preload_req),
    .preload_use_duty(preload_use_duty),
    .preload_duty(preload_duty),
    .preload_start(preload_start),
    .duty_in_q (duty_in_q)
);
