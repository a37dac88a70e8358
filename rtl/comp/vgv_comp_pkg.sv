// Widths, types and helpers private to the compensator.
package vgv_comp_pkg;
  import vgv_pkg::*;

  // STATE AND PRODUCT WIDTHS
  localparam int unsigned STATE_W = 36;  // duty 2^-32, saturated
  localparam int unsigned R_W = 40;  // PD part of S, never saturates
  localparam int unsigned Q_W = 38;  // a2 term of the next R
  // The widest exact sum is R plus the b0 e term (slot 1). Every other wide value either
  // fits as well or is cut to R_W, Q_W or PS_W, where the dropped bits do not matter.
  localparam int unsigned WIDE_W = R_W + 1;
  localparam int unsigned EPROD_W = COEF_W + ERR_W;  // coefficient times error
  localparam int unsigned KF_W = COEF_W + 1;
  localparam int unsigned PKF_W = 30;  // cycle 2^-24 per mV
  localparam int unsigned PKE_W = 39;  // cycle 2^-24
  localparam int unsigned PS_W = 40;  // cycle 2^-24
  localparam int unsigned SUM_W = 42;

  // LANE
  localparam int unsigned LANE_SPLIT = 17;
  localparam int unsigned LANE_X_W = COEF_W;
  localparam int unsigned LANE_HI_W = LANE_X_W + STATE_W - LANE_SPLIT;
  localparam int unsigned LANE_LO_W = LANE_X_W + LANE_SPLIT + 1;

  // FIXED POINTS
  localparam int unsigned BOUND_SHIFT = 18;  // 2^-14 bounds into 2^-32
  localparam int unsigned DUTY_SHIFT = 16;  // 2^-16 duty into 2^-32
  localparam int unsigned EPROD_SHIFT = 8;  // 2^-24 products into 2^-32
  localparam int unsigned AW_SHIFT = 16;  // a1 and a2 at 2^-16
  localparam int unsigned PS_SHIFT = 8;  // cycle 2^-32 into 2^-24
  localparam int unsigned ONTIME_SHIFT = 19;  // cycle 2^-24 into fine steps

  // SCHEDULE
  localparam int unsigned FRAME_LAST = 8;  // commit slot
  localparam int unsigned AGE_W = 3;
  localparam int unsigned PREP_AGE = 6;  // cycles a pending period must be steady

  typedef logic signed [STATE_W-1:0] state_t;
  typedef logic signed [R_W-1:0] r_state_t;
  typedef logic signed [Q_W-1:0] q_state_t;
  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef logic signed [EPROD_W-1:0] eprod_t;
  typedef logic signed [KF_W-1:0] kf_t;
  typedef logic signed [PKF_W-1:0] pkf_t;
  typedef logic signed [PKE_W-1:0] pke_t;
  typedef logic signed [PS_W-1:0] ps_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [LANE_X_W-1:0] lane_x_t;
  typedef logic signed [LANE_HI_W-1:0] lane_hi_t;
  typedef logic signed [LANE_LO_W-1:0] lane_lo_t;
  typedef logic [AGE_W-1:0] age_t;

  typedef enum logic [1:0] {
    MODE_NORMAL = 2'd0,
    MODE_FROZEN = 2'd1,
    MODE_KEEP   = 2'd2,
    MODE_DUTY   = 2'd3
  } frame_mode_e;

  localparam state_t STATE_MAX = {1'b0, {(STATE_W - 1) {1'b1}}};
  localparam state_t STATE_MIN = {1'b1, {(STATE_W - 1) {1'b0}}};

  // Saturate a wide sum into the state range
  function automatic state_t sat_state(wide_t value);
    logic upper_ones;
    logic upper_zeros;
    upper_ones  = &value[WIDE_W-1:STATE_W-1];
    upper_zeros = ~|value[WIDE_W-1:STATE_W-1];
    if (upper_ones || upper_zeros) return value[STATE_W-1:0];
    return value[WIDE_W-1] ? STATE_MIN : STATE_MAX;
  endfunction

endpackage
