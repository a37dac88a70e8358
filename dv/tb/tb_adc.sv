module tb_adc;
  import vgv_pkg::*;
  import vgv_tb_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always begin
    #1562ps clk = 1'b1;
    #1563ps clk = 1'b0;
  end

  // CURRENT ADC UNDER TEST
  real amps[NUM_PHASES];
  logic req_valid = 1'b0;
  logic req_ready;
  logic [PHASE_IDX_W-1:0] req_chan = '0;
  logic rsp_valid;
  logic [PHASE_IDX_W-1:0] rsp_chan;
  iadc_t rsp_data;

  vgv_adc_model #(
      .CHANNELS(NUM_PHASES),
      .CHAN_W(PHASE_IDX_W),
      .CODE_W(IADC_W),
      .DEPTH(8)
  ) adc (
      .clk,
      .rst_n,
      .value(amps),
      .req_valid,
      .req_ready,
      .req_chan,
      .rsp_valid,
      .rsp_chan,
      .rsp_data
  );

  // ERROR ADC UNDER TEST
  dac_t [NUM_RAILS-1:0] dac_code = '0;
  real vout[NUM_RAILS];
  logic [NUM_RAILS-1:0] err_valid;
  err_t [NUM_RAILS-1:0] err_data;

  vgv_err_adc_model err_adc (
      .clk,
      .dac_code,
      .vout,
      .err_valid,
      .err_data
  );

  // REQUESTER WITH AN ORDERED SCOREBOARD
  int expected_chan[$];
  int expected_code[$];
  int issued = 0;
  int answered = 0;
  int wrong = 0;
  int stalled = 0;
  int latency_seen[$];
  longint issue_cycle[$];
  longint cycle = 0;
  bit requesting = 1'b0;

  function automatic int ideal_code(int channel);
    return
        saturate(round_to_int(amps[channel] * adc.scale[channel] + adc.offset[channel]), 0, 1023);
  endfunction

  always @(posedge clk) begin
    if (rsp_valid) begin
      if (expected_chan.size() == 0) wrong++;
      else begin
        automatic int chan = expected_chan.pop_front();
        automatic int code = expected_code.pop_front();
        latency_seen.push_back(int'(cycle - issue_cycle.pop_front()));
        if (int'(rsp_chan) != chan || int'(rsp_data) != code) begin
          wrong++;
          tb_error($sformatf(
                   "response chan %0d code %0d, expected chan %0d code %0d",
                   rsp_chan,
                   rsp_data,
                   chan,
                   code
                   ));
        end
        answered++;
      end
    end
    if (req_valid && req_ready) begin
      expected_chan.push_back(int'(req_chan));
      expected_code.push_back(ideal_code(int'(req_chan)));
      issue_cycle.push_back(cycle);
      issued++;
    end
    if (req_valid && !req_ready) stalled++;
    if (!req_valid || req_ready) begin
      req_valid <= requesting && ($urandom_range(0, 3) != 0);
      req_chan  <= PHASE_IDX_W'($urandom);
    end
    cycle++;
  end

  initial begin
    int shortest, longest;
    vout[0] = 0.8;
    vout[1] = 0.3;
    for (int p = 0; p < NUM_PHASES; p++) begin
      amps[p] = 10.0 * p - 20.0;
      adc.scale[p] = 4.0 * (1.0 + 0.01 * (p - 8));
      adc.offset[p] = 128.0 + 0.5 * (p - 8);
    end

    // Current ADC: tags, order, backpressure and latency
    adc.ready_percent = 60;
    adc.latency_min = 1;
    adc.latency_max = 10;
    requesting = 1'b1;
    repeat (4000) @(posedge clk);
    requesting = 1'b0;
    repeat (40) @(posedge clk);
    shortest = 1000;
    longest  = 0;
    foreach (latency_seen[k]) begin
      if (latency_seen[k] < shortest) shortest = latency_seen[k];
      if (latency_seen[k] > longest) longest = latency_seen[k];
    end
    $display("current ADC: %0d issued, %0d answered, %0d stalled cycles, latency %0d to %0d",
             issued, answered, stalled, shortest, longest);
    if (issued < 1000 || issued != answered || wrong != 0)
      tb_error("current ADC lost or mangled a response");
    if (stalled == 0) tb_error("current ADC never applied backpressure");
    if (shortest != 1 || longest != 10)
      tb_error("current ADC latency did not cover 1 to 10 cycles");
    if (adc.protocol_errors != 0) tb_error("current ADC accepted beyond its depth");
    if (ideal_code(0) != 50 || ideal_code(15) != 688) tb_error("current ADC code formula moved");

    // Error ADC: rounding, saturation, spacing and drops
    dac_code[0] = 12'd1612;  // 6 mV above the output
    dac_code[1] = 12'd0;
    err_adc.sample_phase[1] = 3;
    repeat (64) @(posedge clk);
    check_error_samples();
    tb_finish();
  end

  task automatic check_error_samples();
    longint last[NUM_RAILS];
    int seen[NUM_RAILS];
    for (int r = 0; r < NUM_RAILS; r++) begin
      last[r] = -1;
      seen[r] = 0;
    end
    err_adc.drop_samples[0] = 2;
    repeat (160) begin
      @(posedge clk);
      for (int r = 0; r < NUM_RAILS; r++) begin
        if (!err_valid[r]) continue;
        seen[r]++;
        if (r == 0 && err_data[0] != 9'sd6)
          tb_error($sformatf("rail 0 error %0d, expected 6", int'(err_data[0])));
        if (r == 1 && err_data[1] != -9'sd256)
          tb_error($sformatf("rail 1 error %0d, expected -256", err_data[1]));
        if (r == 1 && last[1] >= 0 && cycle - last[1] != 8)
          tb_error("rail 1 samples not 8 cycles apart");
        last[r] = cycle;
      end
    end
    if (seen[0] != 18 || seen[1] != 20)
      tb_error($sformatf("error samples %0d and %0d, expected 18 and 20", seen[0], seen[1]));
  endtask

  initial begin
    repeat (20000) @(posedge clk);
    tb_error("watchdog expired");
    tb_finish();
  end

endmodule
