// Cover points of phase-count and light-load changes of one rail.
module vgv_phm_rail_cover
  import vgv_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       table_ack,
    input phase_cnt_t table_count,
    input logic       table_light,
    input phase_cnt_t count_q,
    input logic       light_q,
    input logic       wrap,
    input logic       drop_wanted,
    input logic       atr_active,
    input logic       full_phases
);

  // APPLIED TABLES
  c_phase_add :
  cover property (@(posedge clk) disable iff (!rst_n)
      table_ack && count_q != '0 && table_count > count_q);
  c_phase_drop :
  cover property (@(posedge clk) disable iff (!rst_n)
      table_ack && table_count != '0 && table_count < count_q);
  c_light_entry :
  cover property (@(posedge clk) disable iff (!rst_n) table_ack && table_light && !light_q);
  c_light_exit :
  cover property (@(posedge clk) disable iff (!rst_n) table_ack && !table_light && light_q);

  // A drop that is due at a wrap while an unload event blanks the rail
  c_drop_in_unload :
  cover property (@(posedge clk) disable iff (!rst_n)
      wrap && drop_wanted && atr_active && !full_phases);

endmodule

bind vgv_phm_rail vgv_phm_rail_cover u_rail_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .table_ack  (table_ack),
    .table_count(table_count),
    .table_light(table_light),
    .count_q    (count_q),
    .light_q    (light_q),
    .wrap       (wrap),
    .drop_wanted(kind_now == KIND_DROP),
    .atr_active (atr_active),
    .full_phases(full_phases)
);
