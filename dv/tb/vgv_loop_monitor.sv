module vgv_loop_monitor
  import vgv_pkg::*;
  import vgv_tb_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic        [ NUM_RAILS-1:0] err_valid,
    input time_t       [NUM_PHASES-1:0] edge_q,
    input phase_mask_t [ NUM_RAILS-1:0] rail_mask,
    input phase_mask_t [ NUM_RAILS-1:0] written_mask,   // rail field set, enabled or not
    input logic        [ NUM_RAILS-1:0] rail_timed,     // rail running, samples count
    input logic                         strict_changes  // every edge change follows a sample
);

  localparam int TARGET = 6;
  localparam int WINDOW = 12;

  // RECORD
  int max_latency;
  int rail_latency[NUM_RAILS];
  longint timed[NUM_RAILS];
  longint untimed[NUM_RAILS];
  longint opened[NUM_RAILS];
  longint stray_changes;
  longint split_updates;
  int histogram[WINDOW+1];

  // OPEN SAMPLE PER RAIL
  bit open[NUM_RAILS];
  int age[NUM_RAILS];
  int first_change[NUM_RAILS];
  phase_mask_t changed[NUM_RAILS];
  phase_mask_t mask[NUM_RAILS];  // phases of the rail when its sample opened
  time_t previous[NUM_PHASES];

  initial begin
    max_latency   = 0;
    stray_changes = 0;
    split_updates = 0;
    for (int r = 0; r < NUM_RAILS; r++) begin
      timed[r] = 0;
      untimed[r] = 0;
      opened[r] = 0;
      rail_latency[r] = 0;
      open[r] = 1'b0;
    end
    for (int k = 0; k <= WINDOW; k++) histogram[k] = 0;
  end

  task automatic close(int rail);
    if (changed[rail] == '0) untimed[rail]++;
    else begin
      timed[rail]++;
      histogram[first_change[rail]]++;
      if (changed[rail] != mask[rail]) begin
        split_updates++;
        tb_error($sformatf(
                 "rail %0d sample updated phases %04x of %04x", rail, changed[rail], mask[rail]
                 ));
      end
    end
    open[rail] = 1'b0;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int r = 0; r < NUM_RAILS; r++) open[r] = 1'b0;
    end else begin
      for (int r = 0; r < NUM_RAILS; r++) if (open[r]) age[r]++;

      // edges seen this cycle
      for (int p = 0; p < NUM_PHASES; p++) begin
        if (edge_q[p] != previous[p]) begin
          automatic bit owned = 1'b0;
          for (int r = 0; r < NUM_RAILS; r++) begin
            if (!written_mask[r][p] || !open[r]) continue;
            owned = 1'b1;
            if (!mask[r][p]) continue;
            if (changed[r] == '0) begin
              first_change[r] = age[r];
              if (age[r] > max_latency) max_latency = age[r];
              if (age[r] > rail_latency[r]) rail_latency[r] = age[r];
              if (age[r] > TARGET)
                tb_error(
                    $sformatf(
                    "rail %0d: edge of phase %0d updated %0d cycles after the sample", r, p, age[r]
                    ));
            end else if (!changed[r][p] && age[r] != first_change[r]) begin
              split_updates++;
              tb_error($sformatf(
                       "rail %0d: phase %0d updated %0d cycles after the sample, others %0d",
                       r,
                       p,
                       age[r],
                       first_change[r]
                       ));
            end
            changed[r][p] = 1'b1;
          end
          if (!owned) begin
            stray_changes++;
            if (strict_changes)
              tb_error($sformatf("edge of phase %0d changed with no sample of its rail open", p));
          end
        end
      end

      // windows: a new sample of the rail closes the previous one
      for (int r = 0; r < NUM_RAILS; r++) begin
        if (open[r] && age[r] >= WINDOW) close(r);
        if (err_valid[r]) begin
          if (open[r]) close(r);
          if (rail_timed[r]) begin
            open[r] = 1'b1;
            opened[r]++;
            age[r] = 0;
            changed[r] = '0;
            mask[r] = rail_mask[r];
          end
        end
      end
    end
    for (int p = 0; p < NUM_PHASES; p++) previous[p] = edge_q[p];
  end

  // REPORT
  function automatic void report();
    string line = "";
    for (int k = 0; k <= WINDOW; k++)
    if (histogram[k] > 0) line = {line, $sformatf(" %0d:%0d", k, histogram[k])};
    $display("MEASURE linear latency max %0d cycles (target %0d)", max_latency, TARGET);
    $display("loop monitor: rail latency max %0d/%0d cycles", rail_latency[0], rail_latency[1]);
    $display("loop monitor: timed %0d/%0d, untimed %0d/%0d, stray %0d, latency histogram%s",
             timed[0], timed[1], untimed[0], untimed[1], stray_changes, line);
    if (max_latency > TARGET) tb_error("linear latency above target");
    for (int r = 0; r < NUM_RAILS; r++)
    if (opened[r] > 0 && timed[r] == 0)
      tb_error($sformatf("no sample of rail %0d could be timed", r));
  endfunction

endmodule
