// Error-sample capture and stale detection for one rail.
module vgv_afe_err
  import vgv_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    input  logic           err_valid,
    input  err_t           err_data,
    input  afe_rail_cfg_t  cfg,
    input  logic           fault_clear,
    output logic           sample_valid,
    output err_t           sample_err,
    output logic           stale,
    output logic           sense_fault,
    output afe_rail_stat_t stat
);

  localparam logic [2:0] GAP_FULL = 3'(SAMPLE_DIV - 1);
  localparam logic [7:0] WINDOW_MIN = 8'd8;
  localparam logic [15:0] COUNT_MAX = '1;

  logic        [    2:0] gap_q;  // cycles since the last accepted sample, minus one
  logic                  accept;
  logic signed [ERR_W:0] trimmed;
  err_t                  trimmed_sat;

  logic        [    7:0] window_last;
  logic        [    7:0] age_q;
  logic                  window_end;
  logic        [    7:0] consec_base;
  logic        [    8:0] consec_inc;
  logic                  fault_set;
  logic        [    7:0] consec_q;

  // SAMPLE ACCEPT AND TRIM
  assign accept  = err_valid && (gap_q == GAP_FULL);
  assign trimmed = (ERR_W + 1)'(err_data) + (ERR_W + 1)'(cfg.err_offset);

  always_comb begin
    trimmed_sat = trimmed[ERR_W-1:0];
    if (trimmed[ERR_W] != trimmed[ERR_W-1]) begin
      trimmed_sat = trimmed[ERR_W] ? {1'b1, {(ERR_W - 1) {1'b0}}} : {1'b0, {(ERR_W - 1) {1'b1}}};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gap_q        <= GAP_FULL;
      sample_valid <= 1'b0;
      sample_err   <= '0;
    end else begin
      sample_valid <= accept;
      if (accept) begin
        sample_err <= trimmed_sat;
        gap_q      <= '0;
      end else if (gap_q != GAP_FULL) begin
        gap_q <= gap_q + 3'd1;
      end
    end
  end

  // STALE WINDOWS
  assign window_last = ((cfg.stale_window < WINDOW_MIN) ? WINDOW_MIN : cfg.stale_window) - 8'd1;
  assign window_end = !accept && (age_q >= window_last);

  // A clear acts before a window end of the same cycle.
  assign consec_base = fault_clear ? '0 : consec_q;
  assign consec_inc = {1'b0, consec_base} + 9'd1;
  assign fault_set = window_end && (cfg.sense_count != '0) &&
      (consec_inc >= {1'b0, cfg.sense_count});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age_q       <= '0;
      stale       <= 1'b0;
      consec_q    <= '0;
      sense_fault <= 1'b0;
    end else begin
      if (accept || window_end) age_q <= '0;
      else age_q <= age_q + 8'd1;

      if (accept) stale <= 1'b0;
      else if (window_end) stale <= 1'b1;

      if (accept) consec_q <= '0;
      else if (window_end) consec_q <= consec_inc[8] ? consec_base : consec_inc[7:0];
      else consec_q <= consec_base;

      sense_fault <= (sense_fault && !fault_clear) || fault_set;
    end
  end

  // COUNTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat <= '0;
    end else begin
      if (window_end && stat.stale_count != COUNT_MAX) stat.stale_count <= stat.stale_count + 16'd1;
      if (err_valid && !accept && stat.drop_count != COUNT_MAX) begin
        stat.drop_count <= stat.drop_count + 16'd1;
      end
    end
  end

endmodule
