// Energy count that only grows between clears and never wraps.
module vgv_tlm_energy_checker
  import vgv_tlm_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                clear,
    input logic                full_q,
    input logic [ENERGY_W-1:0] energy_q
);

  a_no_decrease :
  assert property (@(posedge clk) disable iff (!rst_n)
      !clear |=> energy_q >= $past(energy_q));

  a_full_holds :
  assert property (@(posedge clk) disable iff (!rst_n) full_q && !clear |=> energy_q == '1);

endmodule

bind vgv_tlm_energy vgv_tlm_energy_checker u_checker (
    .clk     (clk),
    .rst_n   (rst_n),
    .clear   (clear),
    .full_q  (full_q),
    .energy_q(energy_q)
);
