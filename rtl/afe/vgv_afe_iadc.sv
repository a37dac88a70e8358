// Current-ADC request sequencing, result matching, trim and rail sums.
module vgv_afe_iadc
  import vgv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // PULSE EVENTS
    input phase_mask_t mid_on,
    input phase_mask_t trail,
    input phase_mask_t skipped,
    input phase_mask_t safe,     // protection holds the phase off
    input phase_mask_t cut,      // stage flag of the phase, always with safe

    // LIGHT LOAD AND TABLE CHANGES
    input logic        [NUM_RAILS-1:0] rail_light,
    input scale_t      [NUM_RAILS-1:0] rail_scale,
    input phase_mask_t                 enter,
    input phase_mask_t                 leave,
    input logic        [NUM_RAILS-1:0] rail_stop,   // rail shut down or not running

    // CURRENT ADC
    output logic       req_valid,
    input  logic       req_ready,
    output phase_idx_t req_chan,
    input  logic       rsp_valid,
    input  phase_idx_t rsp_chan,
    input  iadc_t      rsp_data,

    input phase_cfg_t [NUM_PHASES-1:0] phase_cfg,

    // RESULTS
    output phase_mask_t                  phase_valid,
    output cur_t        [NUM_PHASES-1:0] phase_cur,
    output logic        [ NUM_RAILS-1:0] rail_valid,
    output cur_sum_t    [ NUM_RAILS-1:0] rail_cur,

    // EVENTS FOR THE COUNTERS
    output phase_mask_t drop,      // requests dropped this cycle
    output logic        mismatch,  // result discarded this cycle
    output logic        late       // result of a late request discarded this cycle
);

  localparam int unsigned QUEUE_DEPTH = NUM_PHASES;
  localparam int unsigned CREDIT_W = $clog2(QUEUE_DEPTH) + 1;
  localparam int unsigned DIFF_W = IADC_W + 2;  // code minus a signed 10-bit offset
  localparam int unsigned GAIN_W = 12;
  localparam int unsigned PROD_W = DIFF_W + GAIN_W + 1;
  localparam int unsigned GROUP = 4;  // phases per partial sum
  localparam int unsigned NUM_GROUPS = NUM_PHASES / GROUP;
  localparam int unsigned PART_W = CUR_W + 2;
  localparam int unsigned TAG_W = PHASE_IDX_W + 1;  // {late, phase}
  localparam scale_t SCALE_ONE = scale_t'(1024);

  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [PART_W-1:0] part_t;

  // Lowest set bit of a mask
  function automatic logic [PHASE_IDX_W:0] first_set(input phase_mask_t mask);
    first_set = '0;
    for (int i = NUM_PHASES - 1; i >= 0; i--) begin
      if (mask[i]) first_set = {1'b1, PHASE_IDX_W'(i)};
    end
  endfunction

  // ---------------------------------------------------------------------
  // REQUEST SEQUENCING
  // ---------------------------------------------------------------------
  phase_mask_t pending_q;
  phase_idx_t rr_q;  // first phase in round-robin order
  logic [CREDIT_W-1:0] credit_q;
  phase_mask_t upper_mask;
  logic [PHASE_IDX_W:0] pick_upper;
  logic [PHASE_IDX_W:0] pick_any;
  logic pick_valid;
  phase_idx_t pick;
  logic slot_free;
  logic load;
  phase_mask_t load_mask;
  phase_mask_t keep;
  logic retire;
  logic req_late_q;
  logic req_cut_q;  // request of a pulse cut by its stage flag
  phase_mask_t pend_cut_q;
  phase_mask_t held;  // pending request kept to the end of its wait
  phase_mask_t ended;  // pulse over, by its trailing edge or protection
  phase_mask_t lost;  // pending request dropped by the end of its pulse
  phase_mask_t refused;  // trigger dropped on arrival
  phase_mask_t trigger;  // trigger of a pulse not held off by protection

  assign upper_mask = pending_q & ~((phase_mask_t'(1) << rr_q) - phase_mask_t'(1));
  assign pick_upper = first_set(upper_mask);
  assign pick_any = first_set(pending_q);
  assign pick_valid = pick_any[PHASE_IDX_W];
  assign pick = pick_upper[PHASE_IDX_W] ? pick_upper[PHASE_IDX_W-1:0] : pick_any[PHASE_IDX_W-1:0];

  assign slot_free = !req_valid || req_ready;
  assign load = slot_free && pick_valid && (credit_q != '0);
  assign load_mask = load ? (phase_mask_t'(1) << pick) : '0;

  // Pending and not issued now
  assign keep = pending_q & ~load_mask;
  assign ended = trail | safe;

  // The modulator leaves safe out of its trigger for timing. A trigger under safe
  // without the stage flag is ignored here, and it is not counted as a drop.
  assign trigger = mid_on & (~safe | cut);

  // A request that meets the stage flag of its phase, at its trigger or while it
  // waits, is kept to the end of its wait and is never late. The current stays
  // near the stage's limit after the cut, and protection needs the reading.
  assign held = cut | pend_cut_q;
  assign lost = keep & ended & ~held;
  assign refused = trigger & ((ended & ~cut) | keep);

  assign drop = lost | refused;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q  <= '0;
      rr_q       <= '0;
      req_valid  <= 1'b0;
      req_chan   <= '0;
      req_late_q <= 1'b0;
      req_cut_q  <= 1'b0;
      pend_cut_q <= '0;
      credit_q   <= CREDIT_W'(QUEUE_DEPTH);
    end else begin
      pending_q  <= (keep & ~lost) | (trigger & ~refused);
      pend_cut_q <= (keep & held) | (trigger & cut & ~keep);
      if (load) begin
        req_valid  <= 1'b1;
        req_chan   <= pick;
        req_late_q <= ended[pick] && !held[pick];
        req_cut_q  <= held[pick];
        rr_q       <= pick + 1'b1;
      end else if (req_ready) begin
        req_valid <= 1'b0;
      end else if (req_valid && cut[req_chan]) begin
        req_cut_q  <= 1'b1;
        req_late_q <= 1'b0;
      end else if (req_valid && ended[req_chan] && !req_cut_q) begin
        req_late_q <= 1'b1;
      end
      credit_q <= credit_q - CREDIT_W'(load) + CREDIT_W'(retire);
    end
  end

  // ---------------------------------------------------------------------
  // TAG QUEUE AND MATCH
  // ---------------------------------------------------------------------
  logic [TAG_W-1:0] head;
  logic queue_empty;

  logic rsp_valid_q;
  phase_idx_t rsp_chan_q;
  iadc_t rsp_data_q;
  logic match;

  vgv_afe_tag_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_tags (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (req_valid && req_ready),
      .push_data({req_late_q, req_chan}),
      .pop      (retire),
      .head     (head),
      .empty    (queue_empty)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
      rsp_chan_q  <= '0;
      rsp_data_q  <= '0;
    end else begin
      rsp_valid_q <= rsp_valid;
      rsp_chan_q  <= rsp_chan;
      rsp_data_q  <= rsp_data;
    end
  end

  assign retire = rsp_valid_q && !queue_empty;
  assign match = retire && (head[PHASE_IDX_W-1:0] == rsp_chan_q);
  assign mismatch = rsp_valid_q && !match;
  assign late = match && head[PHASE_IDX_W];

  // ---------------------------------------------------------------------
  // LIGHT-LOAD SCALE AND PARKED PHASES
  // A phase keeps the scale of the rail at its trigger. A phase that left
  // the mask is parked, so a result of its last pulse cannot bring back a
  // current that no longer flows.
  // ---------------------------------------------------------------------
  scale_t [NUM_PHASES-1:0] scale_q;
  phase_mask_t parked_q;
  phase_mask_t stopped;
  phase_mask_t stopped_q;
  phase_mask_t discard;
  phase_mask_t zero;

  // A stopped rail carries no current, so its phases are zeroed and parked
  // like dropped phases until the rail runs again.
  always_comb begin
    zero = leave;
    for (int p = 0; p < NUM_PHASES; p++) begin
      stopped[p] = rail_stop[phase_cfg[p].rail];
      if (skipped[p] && rail_light[phase_cfg[p].rail]) zero[p] = 1'b1;
      if (stopped[p] && !stopped_q[p]) zero[p] = 1'b1;
    end
  end

  assign discard = parked_q | stopped_q;

  // Every rail is stopped in reset, so no zero is written when it ends.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scale_q   <= '{default: SCALE_ONE};
      parked_q  <= '0;
      stopped_q <= '1;
    end else begin
      for (int p = 0; p < NUM_PHASES; p++) begin
        if (trigger[p]) begin
          scale_q[p] <= rail_light[phase_cfg[p].rail] ? rail_scale[phase_cfg[p].rail] : SCALE_ONE;
        end
      end
      parked_q  <= (parked_q | leave) & ~enter;
      stopped_q <= stopped;
    end
  end

  // ---------------------------------------------------------------------
  // TRIM PIPELINE
  // ---------------------------------------------------------------------
  logic diff_valid_q;
  phase_idx_t diff_chan_q;
  diff_t diff_q;
  logic [GAIN_W-1:0] gain_q;
  logic [GAIN_W+SCALE_W-1:0] gain_scaled;

  logic prod_valid_q;
  phase_idx_t prod_chan_q;
  prod_t prod_q;
  prod_t scaled;
  cur_t scaled_sat;
  logic prod_write;

  assign gain_scaled = phase_cfg[rsp_chan_q].iadc_gain * scale_q[rsp_chan_q];

  // Offset and gain selected by tag
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      diff_valid_q <= 1'b0;
      diff_chan_q  <= '0;
      diff_q       <= '0;
      gain_q       <= '0;
    end else begin
      diff_valid_q <= match && !late && !discard[rsp_chan_q];
      diff_chan_q  <= rsp_chan_q;
      diff_q       <= $signed({2'b00, rsp_data_q}) - DIFF_W'(phase_cfg[rsp_chan_q].iadc_offset);
      gain_q       <= GAIN_W'(gain_scaled >> 10);
    end
  end

  // Gain
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prod_valid_q <= 1'b0;
      prod_chan_q  <= '0;
      prod_q       <= '0;
    end else begin
      prod_valid_q <= diff_valid_q;
      prod_chan_q  <= diff_chan_q;
      prod_q       <= diff_q * $signed({1'b0, gain_q});
    end
  end

  // A result already in the pipeline when its phase is parked must not
  // overwrite the zero written at the drop or the stop.
  assign prod_write = prod_valid_q && !discard[prod_chan_q];

  // Shift and saturate
  assign scaled = prod_q >>> 10;

  always_comb begin
    scaled_sat = scaled[CUR_W-1:0];
    if (scaled > prod_t'(2 ** (CUR_W - 1) - 1)) scaled_sat = {1'b0, {(CUR_W - 1) {1'b1}}};
    else if (scaled < -prod_t'(2 ** (CUR_W - 1))) scaled_sat = {1'b1, {(CUR_W - 1) {1'b0}}};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_valid <= '0;
      phase_cur   <= '0;
    end else begin
      phase_valid <= (prod_write ? (phase_mask_t'(1) << prod_chan_q) : '0) | zero;
      for (int p = 0; p < NUM_PHASES; p++) begin
        if (zero[p]) phase_cur[p] <= '0;
        else if (prod_write && prod_chan_q == PHASE_IDX_W'(p)) phase_cur[p] <= scaled_sat;
      end
    end
  end

  // ---------------------------------------------------------------------
  // RAIL SUMS
  // ---------------------------------------------------------------------
  phase_mask_t member[NUM_RAILS];
  part_t part_q[NUM_RAILS][NUM_GROUPS];
  logic [NUM_RAILS-1:0] part_valid_q;

  always_comb begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      for (int p = 0; p < NUM_PHASES; p++) begin
        member[r][p] = phase_cfg[p].enable && (phase_cfg[p].rail == RAIL_IDX_W'(r));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      part_valid_q <= '0;
      for (int r = 0; r < NUM_RAILS; r++) begin
        for (int g = 0; g < NUM_GROUPS; g++) part_q[r][g] <= '0;
      end
    end else begin
      for (int r = 0; r < NUM_RAILS; r++) begin
        part_valid_q[r] <= |(phase_valid & member[r]);
        for (int g = 0; g < NUM_GROUPS; g++) begin
          part_q[r][g] <= (member[r][GROUP*g+0] ? PART_W'(phase_cur[GROUP*g+0]) : '0) +
              (member[r][GROUP*g+1] ? PART_W'(phase_cur[GROUP*g+1]) : '0) +
              (member[r][GROUP*g+2] ? PART_W'(phase_cur[GROUP*g+2]) : '0) +
              (member[r][GROUP*g+3] ? PART_W'(phase_cur[GROUP*g+3]) : '0);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rail_valid <= '0;
      rail_cur   <= '0;
    end else begin
      rail_valid <= part_valid_q;
      for (int r = 0; r < NUM_RAILS; r++) begin
        rail_cur[r] <= CUR_SUM_W'(part_q[r][0]) + CUR_SUM_W'(part_q[r][1]) +
            CUR_SUM_W'(part_q[r][2]) + CUR_SUM_W'(part_q[r][3]);
      end
    end
  end

endmodule
