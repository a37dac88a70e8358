// Assertions on the power-good delay and filter of one protection rail.
module vgv_prot_pgood_checker
  import vgv_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input prot_cfg_t cfg,
    input logic      ss_done,
    input logic      down,
    input logic      stale,
    input logic      sample_valid,
    input err_t      err,
    input logic      pgood
);

  localparam int unsigned SINCE_W = PGOOD_DELAY_W + 9;

  logic                     eligible;
  logic                     in_band;
  logic                     excursion_end;
  logic                     delay_over;
  logic                     qualified_q;
  logic [ PGOOD_FILTER_W:0] run_q;  // out-of-band samples in a row
  logic [      SINCE_W-1:0] since_q;  // cycles since the qualifying sample
  logic [PGOOD_DELAY_W-1:0] delay_q;  // DELAY taken at qualification
  logic [      SINCE_W-1:0] due;

  assign eligible = ss_done && !down && !stale;
  assign in_band = (int'(err) <= int'(cfg.pgood_band)) && (int'(err) >= -int'(cfg.pgood_band));
  assign due = {delay_q, 8'h00};
  assign delay_over = since_q >= due;

  // The filter holds only a high pgood, so during the delay one sample ends it.
  assign excursion_end = qualified_q && sample_valid && !in_band &&
      (!delay_over || (run_q >= {1'b0, cfg.pgood_filter}));

  // OWN QUALIFICATION
  always_ff @(posedge clk) begin
    if (!rst_n || !eligible) begin
      qualified_q <= 1'b0;
      run_q       <= '0;
      since_q     <= '0;
      delay_q     <= '0;
    end else if (sample_valid && in_band && !qualified_q) begin
      qualified_q <= 1'b1;
      run_q       <= '0;
      since_q     <= '0;
      delay_q     <= cfg.pgood_delay;
    end else if (excursion_end) begin
      qualified_q <= 1'b0;
      run_q       <= '0;
      since_q     <= '0;
    end else if (qualified_q) begin
      if (sample_valid && in_band) run_q <= '0;
      else if (sample_valid && (run_q != '1)) run_q <= run_q + 1'b1;
      if (since_q != '1) since_q <= since_q + 1'b1;
    end
  end

  // IMMEDIATE DROPS
  a_pgood_drop_ineligible :
  assert property (@(posedge clk) disable iff (!rst_n) !eligible |=> !pgood);

  // FILTER
  a_pgood_filter_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      pgood && eligible && !excursion_end |=> pgood);
  a_pgood_filter_drops :
  assert property (@(posedge clk) disable iff (!rst_n) excursion_end |=> !pgood);
  a_pgood_only_qualified :
  assert property (@(posedge clk) disable iff (!rst_n) pgood |-> qualified_q);

  // ASSERTION DELAY
  a_pgood_rise_at_delay :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $rose(
      pgood
  ) |-> since_q == due);
  a_pgood_rise_zero_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
      eligible && sample_valid && in_band && !qualified_q && (cfg.pgood_delay == '0) |=> pgood);
  a_pgood_rise_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      qualified_q && eligible && !excursion_end && ((SINCE_W + 1)'(since_q) + 1'b1 >= {1'b0, due})
      |=> pgood);

endmodule

bind vgv_prot_rail vgv_prot_pgood_checker u_pgood_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .cfg         (cfg),
    .ss_done     (ss_done),
    .down        (down),
    .stale       (stale),
    .sample_valid(sample_valid),
    .err         (err),
    .pgood       (pgood_q)
);
