// Phase table of one rail, built in a shadow and offered to the modulator.
module vgv_phm_table
  import vgv_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input coarse_t     period,
    input phase_cnt_t  count_req,  // requested phase count
    input logic        light,
    input phase_mask_t members,    // enabled phases assigned to the rail
    input logic        ack,

    // OFFERED TABLE
    output logic        req,
    output logic        offer,         // copy the shadow offsets this cycle
    output coarse_t     table_period,
    output phase_mask_t table_mask,
    output phase_cnt_t  table_count,
    output logic        table_light,
    output recip_p_t    table_recip,

    // SHADOW
    output phase_mask_t                  shadow_members,
    output coarse_t     [NUM_PHASES-1:0] shadow_offset
);

  localparam int unsigned RECIP_SHIFT = PHASE_RECIP_SHIFT;
  localparam int unsigned RECIP_W = PHASE_RECIP_W;
  localparam int unsigned ACC_W = 15;  // k P for any 11-bit period
  localparam int unsigned PROD_W = ACC_W + RECIP_W;
  localparam int unsigned STEP_W = 5;
  localparam logic [STEP_W-1:0] SCAN_FIRST = 5'd2;
  localparam logic [STEP_W-1:0] SCAN_LAST = SCAN_FIRST + 5'(NUM_PHASES - 1);
  localparam logic [STEP_W-1:0] BUILD_LAST = SCAN_LAST + 5'd2;

  typedef logic [RECIP_W-1:0] recip_t;


  typedef enum logic [1:0] {
    BUILD_IDLE,
    BUILD_RUN,
    BUILD_DONE
  } build_state_e;

  // ---------------------------------------------------------------------
  // INPUT SNAPSHOT
  // ---------------------------------------------------------------------
  build_state_e              state_q;
  logic                      snap_valid_q;
  coarse_t                   snap_period_q;
  phase_cnt_t                snap_count_q;
  logic                      snap_light_q;
  phase_mask_t               snap_members_q;
  logic                      changed;
  logic         [STEP_W-1:0] step_q;

  assign changed = !snap_valid_q || (period != snap_period_q) || (count_req != snap_count_q) ||
      (light != snap_light_q) || (members != snap_members_q);

  assign offer = (state_q == BUILD_DONE) && !req && !changed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q        <= BUILD_IDLE;
      snap_valid_q   <= 1'b0;
      snap_period_q  <= '0;
      snap_count_q   <= '0;
      snap_light_q   <= 1'b0;
      snap_members_q <= '0;
      step_q         <= '0;
    end else if (changed) begin
      state_q        <= BUILD_RUN;
      snap_valid_q   <= 1'b1;
      snap_period_q  <= period;
      snap_count_q   <= count_req;
      snap_light_q   <= light;
      snap_members_q <= members;
      step_q         <= '0;
    end else begin
      if (state_q == BUILD_RUN) step_q <= step_q + 1'b1;
      if (state_q == BUILD_RUN && step_q == BUILD_LAST) state_q <= BUILD_DONE;
      else if (offer) state_q <= BUILD_IDLE;
    end
  end

  // ---------------------------------------------------------------------
  // COUNT AND RECIPROCAL
  // ---------------------------------------------------------------------
  phase_cnt_t member_count_q;
  phase_cnt_t count_q;
  recip_t     recip_q;
  phase_cnt_t count_next;

  assign count_next = (snap_count_q < member_count_q) ? snap_count_q : member_count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      member_count_q <= '0;
      count_q        <= '0;
      recip_q        <= '0;
    end else begin
      if (step_q == 5'd0) member_count_q <= PHASE_CNT_W'($countones(snap_members_q));
      if (step_q == 5'd1) begin
        count_q <= count_next;
        recip_q <= PHASE_RECIP[count_next[PHASE_IDX_W:0]];
      end
    end
  end

  // ---------------------------------------------------------------------
  // SCAN OF THE PHASES
  // ---------------------------------------------------------------------
  logic                   scanning;
  phase_idx_t             scan_phase;
  logic                   scan_member;
  logic                   scan_active;
  phase_cnt_t             rank_q;
  logic       [ACC_W-1:0] acc_q;  // rank times the period

  assign scanning = (state_q == BUILD_RUN) && (step_q >= SCAN_FIRST) && (step_q <= SCAN_LAST);
  assign scan_phase = PHASE_IDX_W'(step_q - SCAN_FIRST);
  assign scan_member = snap_members_q[scan_phase];
  assign scan_active = scan_member && (rank_q < count_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rank_q <= '0;
      acc_q  <= '0;
    end else if (!scanning) begin
      rank_q <= '0;
      acc_q  <= '0;
    end else if (scan_active) begin
      rank_q <= rank_q + 1'b1;
      acc_q  <= acc_q + ACC_W'(snap_period_q);
    end
  end

  // ---------------------------------------------------------------------
  // OFFSET PIPELINE
  // ---------------------------------------------------------------------
  logic                     mul_valid_q;
  logic                     mul_active_q;
  phase_idx_t               mul_phase_q;
  logic        [ ACC_W-1:0] mul_acc_q;
  logic                     rnd_valid_q;
  logic                     rnd_active_q;
  phase_idx_t               rnd_phase_q;
  logic        [PROD_W-1:0] prod_q;
  logic        [PROD_W-1:0] rounded;
  phase_mask_t              shadow_mask_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mul_valid_q  <= 1'b0;
      mul_active_q <= 1'b0;
      mul_phase_q  <= '0;
      mul_acc_q    <= '0;
      rnd_valid_q  <= 1'b0;
      rnd_active_q <= 1'b0;
      rnd_phase_q  <= '0;
      prod_q       <= '0;
    end else begin
      mul_valid_q  <= scanning && scan_member && !changed;
      mul_active_q <= scan_active;
      mul_phase_q  <= scan_phase;
      mul_acc_q    <= acc_q;

      rnd_valid_q  <= mul_valid_q && !changed;
      rnd_active_q <= mul_active_q;
      rnd_phase_q  <= mul_phase_q;
      prod_q       <= PROD_W'(mul_acc_q) * PROD_W'(recip_q);
    end
  end

  assign rounded = prod_q + PROD_W'(2 ** (RECIP_SHIFT - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_mask_q <= '0;
      shadow_offset <= '0;
    end else if (changed) begin
      shadow_mask_q <= '0;
    end else if (rnd_valid_q) begin
      shadow_mask_q[rnd_phase_q] <= rnd_active_q;
      shadow_offset[rnd_phase_q] <= rnd_active_q ? COARSE_W'(rounded >> RECIP_SHIFT) : '0;
    end
  end

  assign shadow_members = snap_members_q;

  // ---------------------------------------------------------------------
  // RECIPROCAL OF THE PERIOD
  // Restoring division of 2^20 by P, one quotient bit per step from bit 12
  // down. P is at least 160, so bits above 12 are zero.
  // ---------------------------------------------------------------------
  localparam int unsigned DIV_STEPS = RECIP_P_W;
  localparam int unsigned REM_W = COARSE_W + 1;

  logic     [REM_W-2:0] rem_q;
  logic     [REM_W-1:0] rem_shift;
  logic     [REM_W-1:0] rem_diff;
  recip_p_t             quot_q;
  logic                 dividing;
  logic     [      3:0] div_bit;

  // 2^20 >> 13 = 128 is the partial remainder before the first step.
  assign dividing  = (state_q == BUILD_RUN) && (step_q < STEP_W'(DIV_STEPS));
  assign div_bit   = 4'(DIV_STEPS - 1) - step_q[3:0];
  assign rem_shift = (step_q == '0) ? REM_W'(2 ** (20 - DIV_STEPS + 1)) : {rem_q[REM_W-2:0], 1'b0};
  assign rem_diff  = rem_shift - REM_W'(snap_period_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rem_q  <= '0;
      quot_q <= '0;
    end else if (dividing) begin
      if (!rem_diff[REM_W-1]) begin
        rem_q           <= rem_diff[REM_W-2:0];
        quot_q[div_bit] <= 1'b1;
      end else begin
        rem_q           <= rem_shift[REM_W-2:0];
        quot_q[div_bit] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------
  // OFFERED TABLE
  // ---------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req          <= 1'b0;
      table_period <= '0;
      table_mask   <= '0;
      table_count  <= '0;
      table_light  <= 1'b0;
      table_recip  <= '0;
    end else if (offer) begin
      req          <= 1'b1;
      table_period <= snap_period_q;
      table_mask   <= shadow_mask_q;
      table_count  <= count_q;
      table_light  <= snap_light_q;
      table_recip  <= quot_q;
    end else if (ack) begin
      req <= 1'b0;
    end
  end

endmodule
