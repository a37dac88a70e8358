// Assertions on the compensator's timing, on-time limits, table handshake and preload sources.
module vgv_comp_checker
  import vgv_pkg::*;
#(
    parameter int unsigned RAILS = NUM_RAILS
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic    [NUM_RAILS-1:0] sample_valid,
    input logic    [NUM_RAILS-1:0] run,
    input logic    [NUM_RAILS-1:0] active,
    input logic    [NUM_RAILS-1:0] valid,
    input time_t   [NUM_RAILS-1:0] ontime,
    input time_t   [NUM_RAILS-1:0] max_on,
    input time_t   [NUM_RAILS-1:0] max_on_alt,
    input logic    [NUM_RAILS-1:0] apply,
    input logic    [NUM_RAILS-1:0] req,
    input logic    [NUM_RAILS-1:0] ready,
    input logic    [NUM_RAILS-1:0] ack,
    input coarse_t [NUM_RAILS-1:0] period,
    input logic    [NUM_RAILS-1:0] phm_req,
    input logic    [NUM_RAILS-1:0] phm_use_duty,
    input logic    [NUM_RAILS-1:0] start,
    input logic    [NUM_RAILS-1:0] event_preload,
    input logic    [NUM_RAILS-1:0] preload_req  // request as the rail state sees it
);

  logic collide;

  assign collide = sample_valid[0] && sample_valid[1];

  for (genvar r = 0; r < RAILS; r++) begin : g_rail
    // NEIGHBOUR RULES
    a_sample_spacing :
    assert property (@(posedge clk) disable iff (!rst_n)
        sample_valid[r] |=> !sample_valid[r] [* 7]);
    a_apply_ready :
    assert property (@(posedge clk) disable iff (!rst_n) apply[r] |-> req[r] && ready[r]);
    a_table_stable :
    assert property (@(posedge clk) disable iff (!rst_n) req[r] && !ack[r] ##1 req[r] |-> $stable(
        period[r]
    ));

    // ON-TIME LIMITS
    a_ontime_max :
    assert property (@(posedge clk) disable iff (!rst_n)
        $past(rst_n) && valid[r] |-> ontime[r] <= $past(apply[r] ? max_on_alt[r] : max_on[r]));
    a_ontime_off :
    assert property (@(posedge clk) disable iff (!rst_n) !run[r] |=> ontime[r] == '0);

    // PRELOAD SOURCES
    // A KEEP of the phase manager is ignored after a forced-CCM preload at an event in light
    // load, and every other request reaches the rail state.
    a_keep_ignored :
    assert property (@(posedge clk) disable iff (!rst_n)
        phm_req[r] && !phm_use_duty[r] && event_preload[r] && !start[r] |-> !preload_req[r]);
    a_request_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        start[r] || (phm_req[r] && (phm_use_duty[r] || !event_preload[r])) |-> preload_req[r]);
  end

  // SAMPLE TO ON-TIME
  a_rail0_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
      sample_valid[0] && run[0] && !active[0] ##1 run[0] |=> valid[0]);
  a_rail0_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && $past(rst_n, 2) && valid[0] |-> $past(sample_valid[0], 2));

  if (RAILS > 1) begin : g_rail1
    a_rail1_sent :
    assert property (@(posedge clk) disable iff (!rst_n)
        sample_valid[1] && !sample_valid[0] && run[1] && !active[1] ##1 run[1] |=> valid[1]);
    a_rail1_late :
    assert property (@(posedge clk) disable iff (!rst_n)
        collide && run[1] && !active[1] ##1 run[1] ##1 run[1] |=> valid[1]);
    a_rail1_only :
    assert property (@(posedge clk) disable iff (!rst_n)
        $past(rst_n) && $past(rst_n, 2) && $past(rst_n, 3) && valid[1] |->
        ($past(sample_valid[1], 2) && !$past(sample_valid[0], 2)) || $past(collide, 3));
  end else begin : g_no_rail1
    a_rail1_silent :
    assert property (@(posedge clk) disable iff (!rst_n) !valid[1] && !ready[1]);
  end

endmodule

bind vgv_comp vgv_comp_checker #(
    .RAILS(RAILS)
) u_comp_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .sample_valid(sample_valid),
    .run         (run),
    .active      (atr_if.active),
    .valid       (ontime_if.valid),
    .ontime      (ontime_if.ontime),
    .max_on      (max_on),
    .max_on_alt  (max_on_alt),
    .apply       (ontime_if.apply),
    .req         (table_if.req),
    .ready       (table_if.ready),
    .ack         (table_if.ack),
    .period      (table_if.period),
    .phm_req     (preload_if.req),
    .phm_use_duty(preload_if.use_duty),
    .start       (rail_if.start),
    .event_preload(rail_if.event_preload),
    .preload_req (preload_req)
);
