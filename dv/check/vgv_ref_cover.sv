// Cover points of the rail sequence and the reference ramp.
module vgv_ref_cover
  import vgv_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input rail_state_e                 state_q     [NUM_RAILS],
    input ref_t        [NUM_RAILS-1:0] vref_q,
    input dac_t                        target_q    [NUM_RAILS],
    input logic                        busy_q      [NUM_RAILS],
    input logic signed [  CUR_SUM_W:0] droop_q     [NUM_RAILS],
    input logic        [NUM_RAILS-1:0] target_valid,
    input dac_t        [NUM_RAILS-1:0] target,
    input logic        [NUM_RAILS-1:0] vid_valid,
    input dac_t        [NUM_RAILS-1:0] vid_target
);

  rail_state_e previous_q[NUM_RAILS];
  logic        reversal  [NUM_RAILS];

  always_ff @(posedge clk) begin
    if (!rst_n) previous_q <= '{default: RAIL_OFF};
    else previous_q <= state_q;
  end

  // A new target on the far side of the reference while a ramp runs and the
  // load line takes a share of the DAC code
  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail
    dac_t level;
    dac_t next_target;

    assign level = vref_q[r][REF_W-1:REF_FRAC_W];
    assign next_target = vid_valid[r] ? vid_target[r] : target[r];
    assign reversal[r] = (target_valid[r] || vid_valid[r]) && state_q[r] == RAIL_REGULATE
        && busy_q[r] && droop_q[r] != '0
        && ((target_q[r] > level && next_target < level) || (target_q[r] < level && next_target > level));
  end

  // RAIL 0 SEQUENCE
  c_rail0_off_softstart :
  cover property (@(posedge clk) previous_q[0] == RAIL_OFF && state_q[0] == RAIL_SOFTSTART);
  c_rail0_softstart_regulate :
  cover property (@(posedge clk) previous_q[0] == RAIL_SOFTSTART && state_q[0] == RAIL_REGULATE);
  c_rail0_softstart_stop :
  cover property (@(posedge clk) previous_q[0] == RAIL_SOFTSTART && state_q[0] == RAIL_STOP);
  c_rail0_regulate_stop :
  cover property (@(posedge clk) previous_q[0] == RAIL_REGULATE && state_q[0] == RAIL_STOP);
  c_rail0_stop_off :
  cover property (@(posedge clk) previous_q[0] == RAIL_STOP && state_q[0] == RAIL_OFF);
  c_rail0_softstart_fault :
  cover property (@(posedge clk) previous_q[0] == RAIL_SOFTSTART && state_q[0] == RAIL_FAULT);
  c_rail0_regulate_fault :
  cover property (@(posedge clk) previous_q[0] == RAIL_REGULATE && state_q[0] == RAIL_FAULT);
  c_rail0_stop_fault :
  cover property (@(posedge clk) previous_q[0] == RAIL_STOP && state_q[0] == RAIL_FAULT);
  c_rail0_fault_off :
  cover property (@(posedge clk) previous_q[0] == RAIL_FAULT && state_q[0] == RAIL_OFF);

  // RAIL 1 SEQUENCE
  c_rail1_off_softstart :
  cover property (@(posedge clk) previous_q[1] == RAIL_OFF && state_q[1] == RAIL_SOFTSTART);
  c_rail1_off_wait :
  cover property (@(posedge clk) previous_q[1] == RAIL_OFF && state_q[1] == RAIL_WAIT);
  c_rail1_wait_softstart :
  cover property (@(posedge clk) previous_q[1] == RAIL_WAIT && state_q[1] == RAIL_SOFTSTART);
  c_rail1_wait_off :
  cover property (@(posedge clk) previous_q[1] == RAIL_WAIT && state_q[1] == RAIL_OFF);
  c_rail1_softstart_regulate :
  cover property (@(posedge clk) previous_q[1] == RAIL_SOFTSTART && state_q[1] == RAIL_REGULATE);
  c_rail1_softstart_stop :
  cover property (@(posedge clk) previous_q[1] == RAIL_SOFTSTART && state_q[1] == RAIL_STOP);
  c_rail1_regulate_stop :
  cover property (@(posedge clk) previous_q[1] == RAIL_REGULATE && state_q[1] == RAIL_STOP);
  c_rail1_stop_off :
  cover property (@(posedge clk) previous_q[1] == RAIL_STOP && state_q[1] == RAIL_OFF);
  c_rail1_softstart_fault :
  cover property (@(posedge clk) previous_q[1] == RAIL_SOFTSTART && state_q[1] == RAIL_FAULT);
  c_rail1_regulate_fault :
  cover property (@(posedge clk) previous_q[1] == RAIL_REGULATE && state_q[1] == RAIL_FAULT);
  c_rail1_stop_fault :
  cover property (@(posedge clk) previous_q[1] == RAIL_STOP && state_q[1] == RAIL_FAULT);
  c_rail1_fault_off :
  cover property (@(posedge clk) previous_q[1] == RAIL_FAULT && state_q[1] == RAIL_OFF);

  // RAMP
  c_vid_reversal_load_line :
  cover property (@(posedge clk) disable iff (!rst_n) reversal[0] || reversal[1]);

  // Soft start ended by a paused falling update, above its target
  logic paused_end[NUM_RAILS];

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_paused
    assign paused_end[r] = previous_q[r] == RAIL_SOFTSTART && state_q[r] == RAIL_REGULATE &&
        vref_q[r] > {target_q[r], REF_FRAC_W'(0)};
  end

  c_softstart_paused :
  cover property (@(posedge clk) disable iff (!rst_n) paused_end[0] || paused_end[1]);

endmodule

bind vgv_ref vgv_ref_cover u_ref_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .state_q     (state_q),
    .vref_q      (vref_q),
    .target_q    (target_q),
    .busy_q      (busy_q),
    .droop_q     (droop_q),
    .target_valid(cfg.target_valid),
    .target      (cfg.target),
    .vid_valid   (vid.valid),
    .vid_target  (vid.target)
);
