module vgv_slew_monitor
  import vgv_pkg::*;
  import vgv_tb_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input ref_t [NUM_RAILS-1:0] vref_q,
    input int                   slew_code[NUM_RAILS]  // largest code the rail may use now
);

  // RECORD
  longint updates[NUM_RAILS];
  longint largest_step[NUM_RAILS];
  longint cycle;  // cycles since reset ended, the first one is 0
  ref_t previous[NUM_RAILS];
  bit reset_held = 1'b0;

  initial begin
    cycle = 0;
    for (int r = 0; r < NUM_RAILS; r++) begin
      updates[r] = 0;
      largest_step[r] = 0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle = 0;
      if (reset_held)
        for (int r = 0; r < NUM_RAILS; r++)
        if (vref_q[r] != '0) tb_error($sformatf("rail %0d reference %0h in reset", r, vref_q[r]));
    end else begin
      for (int r = 0; r < NUM_RAILS; r++) begin
        if (vref_q[r] != previous[r]) begin
          automatic longint step = longint'(vref_q[r]) - longint'(previous[r]);
          automatic
          longint
          limit = longint'(saturate(
              slew_code[r], SLEW_MIN, SLEW_MAX
          )) * SLEW_UNIT;
          if (step < 0) step = -step;
          updates[r]++;
          if (step > largest_step[r]) largest_step[r] = step;
          if (step > limit)
            tb_error($sformatf("DR-11 rail %0d reference moved %0d, one step is %0d", r, step, limit
                     ));
          if (cycle % SAMPLE_DIV != 0)
            tb_error($sformatf(
                     "rail %0d reference moved in cycle %0d after reset, not a multiple of %0d",
                     r,
                     cycle,
                     SAMPLE_DIV
                     ));
        end
      end
      cycle++;
    end
    // A reset edge still shows the reference from before it, so the reset
    // value 0 stands in for it.
    for (int r = 0; r < NUM_RAILS; r++) previous[r] = rst_n ? vref_q[r] : '0;
    reset_held = !rst_n;
  end

  function automatic void report();
    $display("slew monitor: updates %0d/%0d, largest step %0d/%0d (2^-16 LSB)", updates[0],
             updates[1], largest_step[0], largest_step[1]);
  endfunction

endmodule
