// Phase table handshake and offset range checks.
module vgv_phm_checker
  import vgv_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic        [ NUM_RAILS-1:0] req,
    input logic        [ NUM_RAILS-1:0] ack,
    input coarse_t     [ NUM_RAILS-1:0] period,
    input phase_mask_t [ NUM_RAILS-1:0] mask,
    input phase_cnt_t  [ NUM_RAILS-1:0] count,
    input coarse_t     [NUM_PHASES-1:0] offset
);

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail
    a_req_held :
    assert property (@(posedge clk) disable iff (!rst_n) req[r] && !ack[r] |=> req[r])
    else $error("rail %0d: table request dropped before ack", r);

    a_table_stable :
    assert property (@(posedge clk) disable iff (!rst_n) req[r] && !ack[r] |=> $stable(
        period[r]
    ) && $stable(
        mask[r]
    ) && $stable(
        count[r]
    ))
    else $error("rail %0d: offered table changed before ack", r);

    a_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        req[r] |-> count[r] == PHASE_CNT_W'($countones(
        mask[r]
    )))
    else $error("rail %0d: count %0d does not match the mask", r, count[r]);

    for (genvar p = 0; p < NUM_PHASES; p++) begin : g_phase
      a_offset_range :
      assert property (@(posedge clk) disable iff (!rst_n)
          req[r] && mask[r][p] |-> offset[p] < period[r])
      else
        $error("rail %0d phase %0d: offset %0d not below period %0d", r, p, offset[p], period[r]);

      a_offset_stable :
      assert property (@(posedge clk) disable iff (!rst_n)
          req[r] && !ack[r] && mask[r][p] |=> $stable(
          offset[p]
      ))
      else $error("rail %0d phase %0d: offset changed before ack", r, p);
    end
  end

endmodule

bind vgv_phm vgv_phm_checker u_phm_checker (
    .clk   (clk),
    .rst_n (rst_n),
    .req   (tbl.req),
    .ack   (tbl.ack),
    .period(tbl.period),
    .mask  (tbl.mask),
    .count (tbl.count),
    .offset(tbl.offset)
);
