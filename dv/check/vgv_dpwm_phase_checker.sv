// Leading edges of one phase scheduler against the crossings of its offset.
module vgv_dpwm_phase_checker (
    input logic clk,
    input logic rst_n,
    input logic crossing,
    input logic lead_q,
    input logic forced_q
);

  logic crossing_q;
  logic token_q;  // a crossing not yet taken by an unforced leading edge
  logic unforced_lead;

  assign unforced_lead = lead_q && !forced_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      crossing_q <= 1'b0;
      token_q    <= 1'b0;
    end else begin
      crossing_q <= crossing;
      token_q    <= !unforced_lead && (token_q || crossing_q);
    end
  end

  a_lead_per_crossing :
  assert property (@(posedge clk) disable iff (!rst_n) unforced_lead |-> token_q || crossing_q)
  else $error("second leading edge without a crossing of the offset");

endmodule

bind vgv_dpwm_phase vgv_dpwm_phase_checker u_checker (
    .clk     (clk),
    .rst_n   (rst_n),
    .crossing(crossing),
    .lead_q  (lead_q),
    .forced_q(forced_q)
);
