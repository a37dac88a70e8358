// Phase table of one rail, built in a shadow and offered to the modulator.
module vgv_phm_table
  import vgv_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input coarse_t     period,
    input phase_cnt_t  n_max,
    input phase_mask_t members,  // enabled phases assigned to the rail
    input logic        ack,

    // OFFERED TABLE
    output logic        req,
    output logic        offer,         // copy the shadow offsets this cycle
    output coarse_t     table_period,
    output phase_mask_t table_mask,
    output phase_cnt_t  table_count,

    // SHADOW
    output phase_mask_t                  shadow_members,
    output coarse_t     [NUM_PHASES-1:0] shadow_offset
);

  localparam int unsigned RECIP_SHIFT = 19;
  localparam int unsigned RECIP_W = RECIP_SHIFT + 1;
  localparam int unsigned ACC_W = 15;  // k P for any 11-bit period
  localparam int unsigned PROD_W = ACC_W + RECIP_W;
  localparam int unsigned STEP_W = 5;
  localparam logic [STEP_W-1:0] SCAN_FIRST = 5'd2;
  localparam logic [STEP_W-1:0] SCAN_LAST = SCAN_FIRST + 5'(NUM_PHASES - 1);
  localparam logic [STEP_W-1:0] BUILD_LAST = SCAN_LAST + 5'd2;

  typedef logic [RECIP_W-1:0] recip_t;

  // ceil(2^19 / N); with rounding at bit 18 this gives round(k P / N) exactly
  // for every period and count in range, halves rounded up.
  localparam recip_t RECIP[NUM_PHASES+1] = '{
      20'd0,
      20'd524288,
      20'd262144,
      20'd174763,
      20'd131072,
      20'd104858,
      20'd87382,
      20'd74899,
      20'd65536,
      20'd58255,
      20'd52429,
      20'd47663,
      20'd43691,
      20'd40330,
      20'd37450,
      20'd34953,
      20'd32768
  };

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
  phase_cnt_t                snap_n_max_q;
  phase_mask_t               snap_members_q;
  logic                      changed;
  logic         [STEP_W-1:0] step_q;

  assign changed = !snap_valid_q || (period != snap_period_q) || (n_max != snap_n_max_q) ||
      (members != snap_members_q);

  assign offer = (state_q == BUILD_DONE) && !req && !changed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q        <= BUILD_IDLE;
      snap_valid_q   <= 1'b0;
      snap_period_q  <= '0;
      snap_n_max_q   <= '0;
      snap_members_q <= '0;
      step_q         <= '0;
    end else if (changed) begin
      state_q        <= BUILD_RUN;
      snap_valid_q   <= 1'b1;
      snap_period_q  <= period;
      snap_n_max_q   <= n_max;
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

  assign count_next = (snap_n_max_q < member_count_q) ? snap_n_max_q : member_count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      member_count_q <= '0;
      count_q        <= '0;
      recip_q        <= '0;
    end else begin
      if (step_q == 5'd0) member_count_q <= PHASE_CNT_W'($countones(snap_members_q));
      if (step_q == 5'd1) begin
        count_q <= count_next;
        recip_q <= RECIP[count_next[PHASE_IDX_W:0]];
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
  // OFFERED TABLE
  // ---------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req          <= 1'b0;
      table_period <= '0;
      table_mask   <= '0;
      table_count  <= '0;
    end else if (offer) begin
      req          <= 1'b1;
      table_period <= snap_period_q;
      table_mask   <= shadow_mask_q;
      table_count  <= count_q;
    end else if (ack) begin
      req <= 1'b0;
    end
  end

endmodule
