// Cover points of transient events of one rail.
module vgv_atr_rail_cover (
    input logic clk,
    input logic rst_n,
    input logic armed,
    input logic start,
    input logic insertion,
    input logic unload,
    input logic leave,
    input logic stale,
    input logic in_band_sample,
    input logic time_up,
    input logic held_off
);

  // ENTRY
  c_atr_insertion :
  cover property (@(posedge clk) disable iff (!rst_n) start && insertion);
  c_atr_unload :
  cover property (@(posedge clk) disable iff (!rst_n) start && !insertion && unload);
  c_atr_lockout_hold :
  cover property (@(posedge clk) disable iff (!rst_n) armed && held_off);

  // EXIT
  c_atr_exit_band :
  cover property (@(posedge clk) disable iff (!rst_n) armed && leave && !stale && in_band_sample);
  c_atr_exit_time :
  cover property (@(posedge clk) disable iff (!rst_n)
      armed && leave && !stale && !in_band_sample && time_up);
  c_atr_exit_stale :
  cover property (@(posedge clk) disable iff (!rst_n) armed && leave && stale);

endmodule

bind vgv_atr_rail vgv_atr_rail_cover u_rail_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .armed         (armed),
    .start         (start),
    .insertion     (insertion),
    .unload        (unload),
    .leave         (leave),
    .stale         (stale),
    .in_band_sample(valid && in_band),
    .time_up       (time_up),
    .held_off      (valid && !active_q && lockout_q != '0 && (insertion || unload))
);
