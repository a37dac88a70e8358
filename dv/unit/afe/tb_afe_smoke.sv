module tb_afe_smoke
  import vgv_pkg::*;
#(
    parameter bit RAIL1_EN = 1'b1,
    parameter bit ATR_EN = 1'b1,
    parameter bit LIGHT_LOAD_EN = 1'b1,
    parameter bit I2C_EN = 1'b1
);

  localparam int RUN_CYCLES = 40_000;
  localparam int WATCHDOG = RUN_CYCLES + 2_000;
  localparam int LATENCY = 6;  // result pipeline depth, port to rail sum

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = -1;  // 0 is the first cycle after reset
  int   errors = 0;

  always #5 clk = ~clk;

  // DUT
  logic [NUM_RAILS-1:0] err_valid;
  err_t [NUM_RAILS-1:0] err_data;
  logic iadc_req_valid, iadc_req_ready, iadc_rsp_valid;
  logic [PHASE_IDX_W-1:0] iadc_req_chan, iadc_rsp_chan;
  iadc_t iadc_rsp_data;
  logic vt_req_valid, vt_req_ready, vt_req_chan, vt_rsp_valid, vt_rsp_chan;
  vt_t vt_rsp_data;

  vgv_pwm_if pwm ();
  vgv_rail_if rail ();
  vgv_safe_if safe ();
  vgv_table_if tbl ();
  vgv_ontime_if ontime ();
  vgv_sample_if sample ();
  vgv_meas_if meas ();
  vgv_cfg_if cfg ();
  vgv_stat_if stat ();

  vgv_afe u_afe (
      .clk           (clk),
      .rst_n         (rst_n),
      .err_valid     (err_valid),
      .err_data      (err_data),
      .iadc_req_valid(iadc_req_valid),
      .iadc_req_ready(iadc_req_ready),
      .iadc_req_chan (iadc_req_chan),
      .iadc_rsp_valid(iadc_rsp_valid),
      .iadc_rsp_chan (iadc_rsp_chan),
      .iadc_rsp_data (iadc_rsp_data),
      .vt_req_valid  (vt_req_valid),
      .vt_req_ready  (vt_req_ready),
      .vt_req_chan   (vt_req_chan),
      .vt_rsp_valid  (vt_rsp_valid),
      .vt_rsp_chan   (vt_rsp_chan),
      .vt_rsp_data   (vt_rsp_data),
      .pwm           (pwm.sink),
      .rail          (rail.sink),
      .safe          (safe.sink),
      .tbl           (tbl.mon),
      .ontime        (ontime.mon),
      .sample        (sample.afe),
      .meas          (meas.afe),
      .cfg           (cfg.unit),
      .stat          (stat.afe_out)
  );

  function automatic void fail(input string msg);
    if (errors < 20) $display("ERROR cycle %0d: %s", cycle, msg);
    errors++;
  endfunction

  function automatic int clamp(input int value, input int low, input int high);
    return (value < low) ? low : (value > high) ? high : value;
  endfunction

  // Floor division by 2^10 on a signed value
  function automatic int shift10(input int value);
    return (value >= 0) ? value / 1024 : -((-value + 1023) / 1024);
  endfunction

  // ---------------------------------------------------------------------
  // ERROR SAMPLE MODEL
  // ---------------------------------------------------------------------
  int last_accept[NUM_RAILS];
  int window_start[NUM_RAILS];
  int consec[NUM_RAILS];
  bit exp_valid[NUM_RAILS];
  int exp_err[NUM_RAILS];
  bit exp_stale[NUM_RAILS];
  bit exp_fault[NUM_RAILS];
  int exp_drop_count[NUM_RAILS];
  int exp_stale_count[NUM_RAILS];
  bit rail_silent[NUM_RAILS];

  // ---------------------------------------------------------------------
  // CURRENT ADC MODEL
  // ---------------------------------------------------------------------
  int pulse_state[NUM_PHASES];  // 0 idle, 1 before mid-on, 2 after mid-on
  int pulse_timer[NUM_PHASES];
  int triggers;
  int issued;
  int accepted_q[$];  // channels accepted, oldest first
  bit accepted_late[$];  // late flag of each accepted request
  bit req_late;  // the request on the port is late
  int exp_late;
  phase_mask_t trail_prev;  // trailing edges of the last cycle
  int reply_chan[$];
  int reply_time[$];
  int exp_mismatch;
  int exp_cur[NUM_PHASES];
  int pending_cur[$];  // {due cycle, phase, value} triples
  int pending_sum[$];  // {due cycle, rail mask}
  bit presented_q;
  int cur_history[4][NUM_PHASES];  // expected phase currents of the last cycles

  // VIN AND TEMPERATURE MODEL
  int vt_reply_time;
  int vt_reply_chan;
  bit vt_reply_due;
  int vt_expected_chan;
  int vt_polls;
  int pending_vt[$];  // {due cycle, channel, value}

  function automatic int trim_cur(input int phase, input int code);
    return clamp(
        shift10(
            (code - int'(cfg.phase[phase].iadc_offset)) * int'(cfg.phase[phase].iadc_gain)
        ),
        -2048,
        2047
    );
  endfunction

  function automatic bit member(input int phase, input int rail);
    return cfg.phase[phase].enable && (int'(cfg.phase[phase].rail) == rail);
  endfunction

  initial begin
    err_valid = '0;
    err_data = '0;
    iadc_req_ready = 1'b0;
    iadc_rsp_valid = 1'b0;
    iadc_rsp_chan = '0;
    iadc_rsp_data = '0;
    vt_req_ready = 1'b0;
    vt_rsp_valid = 1'b0;
    vt_rsp_chan = 1'b0;
    vt_rsp_data = '0;
    pwm.mid_on = '0;
    pwm.trail = '0;
    pwm.lead = '0;
    pwm.skipped = '0;
    rail.run = '1;
    safe.safe = '0;
    safe.cut = '0;
    safe.shutdown = '0;
    tbl.req = '0;
    tbl.ack = '0;
    tbl.mask = '0;
    tbl.light = '0;
    tbl.recip = '0;
    ontime.valid = '0;
    ontime.ontime = '0;
    pwm.state = '{default: PWM_TRI};
    pwm.fine = '0;
    cfg.fault_clear = '0;
    cfg.afe_rail[0] = '{err_offset: 8'sd37, stale_window: 8'd12, sense_count: 8'd3};
    cfg.afe_rail[1] = '{err_offset: -8'sd90, stale_window: 8'd20, sense_count: 8'd2};
    cfg.afe = '{
        vt_interval: 16'd40,
        vin_gain: 12'd1100,
        vin_offset: -10'sd20,
        temp_offset: 10'sd15
    };
    for (int p = 0; p < NUM_PHASES; p++) begin
      cfg.phase[p] = '0;
      cfg.phase[p].enable = (p != 5);
      cfg.phase[p].rail = (p >= 10);
      cfg.phase[p].iadc_offset = 10'($urandom_range(100, 160));
      cfg.phase[p].iadc_gain = 12'($urandom_range(1800, 2300));
      exp_cur[p] = 0;
      pulse_state[p] = 0;
      pulse_timer[p] = $urandom_range(0, 40);
    end
    cfg.phase[3].iadc_gain   = 12'd4095;  // saturates high on large codes
    cfg.phase[4].iadc_offset = 10'sd500;  // saturates low
    for (int r = 0; r < NUM_RAILS; r++) begin
      last_accept[r] = -100;
      window_start[r] = -1;
      consec[r] = 0;
      exp_valid[r] = 0;
      exp_err[r] = 0;
      exp_stale[r] = 0;
      exp_fault[r] = 0;
      exp_drop_count[r] = 0;
      exp_stale_count[r] = 0;
      rail_silent[r] = 0;
    end
    triggers = 0;
    issued = 0;
    exp_mismatch = 0;
    exp_late = 0;
    req_late = 0;
    trail_prev = '0;
    presented_q = 0;
    vt_reply_due = 0;
    vt_expected_chan = 0;
    vt_polls = 0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > WATCHDOG) begin
      $display("ERROR watchdog");
      $display("TEST FAILED");
      $fatal(1);
    end
  end

  // ---------------------------------------------------------------------
  // CYCLE PROCESS: check outputs of this cycle, then drive its inputs
  // ---------------------------------------------------------------------
  bit model_on = 1;

  always @(negedge clk) begin
    if (rst_n && model_on) begin
      cycle++;
      check_outputs();
      if (cycle < RUN_CYCLES) drive_inputs();
      else drain_inputs();
    end
  end

  task automatic check_outputs();
    // Error samples
    for (int r = 0; r < NUM_RAILS; r++) begin
      if (sample.valid[r] != exp_valid[r])
        fail($sformatf("rail %0d valid %0b", r, sample.valid[r]));
      if (exp_valid[r] && int'(sample.err[r]) != exp_err[r])
        fail($sformatf("rail %0d sample %0d, expected %0d", r, sample.err[r], exp_err[r]));
      if (sample.stale[r] != exp_stale[r])
        fail($sformatf("rail %0d stale %0b", r, sample.stale[r]));
      if (sample.sense_fault[r] != exp_fault[r])
        fail($sformatf("rail %0d sense_fault %0b", r, sample.sense_fault[r]));
    end

    // Phase results due now
    begin
      phase_mask_t due_mask = '0;
      while (pending_cur.size() > 0 && pending_cur[0] == cycle) begin
        int phase = pending_cur[1];
        due_mask[phase] = 1'b1;
        exp_cur[phase]  = pending_cur[2];
        void'(pending_cur.pop_front());
        void'(pending_cur.pop_front());
        void'(pending_cur.pop_front());
      end
      if (meas.phase_valid != due_mask)
        fail($sformatf("phase_valid %04h, expected %04h", meas.phase_valid, due_mask));
      for (int p = 0; p < NUM_PHASES; p++) begin
        if (int'(meas.phase_cur[p]) != exp_cur[p])
          fail($sformatf("phase %0d current %0d, expected %0d", p, meas.phase_cur[p], exp_cur[p]));
        cur_history[cycle%4][p] = exp_cur[p];
      end
    end

    // Rail sums due now
    begin
      logic [NUM_RAILS-1:0] due_rails = '0;
      while (pending_sum.size() > 0 && pending_sum[0] == cycle) begin
        due_rails |= NUM_RAILS'(pending_sum[1]);
        void'(pending_sum.pop_front());
        void'(pending_sum.pop_front());
      end
      if (meas.rail_valid != due_rails)
        fail($sformatf("rail_valid %b, expected %b", meas.rail_valid, due_rails));
      for (int r = 0; r < NUM_RAILS; r++) begin
        if (due_rails[r]) begin
          int sum = 0;
          for (int p = 0; p < NUM_PHASES; p++) begin
            if (member(p, r)) sum += cur_history[(cycle+2)%4][p];
          end
          if (int'(meas.rail_cur[r]) != sum)
            fail($sformatf("rail %0d sum %0d, expected %0d", r, meas.rail_cur[r], sum));
        end
      end
    end

    // Vin and temperature
    begin
      bit vin_due = 0, temp_due = 0;
      int vin_value = 0, temp_value = 0;
      if (pending_vt.size() > 0 && pending_vt[0] == cycle) begin
        if (pending_vt[1] == 0) begin
          vin_due   = 1;
          vin_value = pending_vt[2];
        end else begin
          temp_due   = 1;
          temp_value = pending_vt[2];
        end
        repeat (3) void'(pending_vt.pop_front());
      end
      if (meas.vin_valid != vin_due || meas.temp_valid != temp_due)
        fail($sformatf("vin_valid %0b temp_valid %0b", meas.vin_valid, meas.temp_valid));
      if (vin_due && int'(meas.vin) != vin_value)
        fail($sformatf("vin %0d, expected %0d", meas.vin, vin_value));
      if (temp_due && int'(meas.temp) != temp_value)
        fail($sformatf("temp %0d, expected %0d", meas.temp, temp_value));
    end
  endtask

  task automatic drive_inputs();
    // ERROR SAMPLES
    cfg.fault_clear = '0;
    for (int r = 0; r < NUM_RAILS; r++) begin
      bit send;
      int data;
      int phase_in_frame = (cycle + 3 * r) % 8;
      send = 0;
      if (cycle >= 6000 && cycle < 6000 + 150 * (r + 1)) rail_silent[r] = 1;
      else rail_silent[r] = 0;
      if (!rail_silent[r]) begin
        if (phase_in_frame == 0) send = 1;
        else if (phase_in_frame == 3 && $urandom_range(0, 15) == 0) send = 1;  // too close, dropped
      end
      if (r == 1 && cycle >= 20000 && cycle < 21000 && phase_in_frame == 0) send = 0;
      data = $urandom_range(0, 511) - 256;
      err_valid[r] = send;
      err_data[r] = err_t'(data);
      if (cycle == 6500 + 200 * r) cfg.fault_clear[r] = 1'b1;
      model_error(r, send, data);
    end

    // PULSES
    pwm.mid_on = '0;
    pwm.trail  = '0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (pulse_timer[p] > 0) begin
        pulse_timer[p]--;
        // A repeated trigger within one pulse, outside the modulator's contract
        if (pulse_state[p] == 2 && $urandom_range(0, 99) == 0) begin
          pwm.mid_on[p] = 1'b1;
          triggers++;
        end
      end else begin
        case (pulse_state[p])
          0: begin
            pulse_state[p] = 1;
            pulse_timer[p] = $urandom_range(1, 30);
          end
          1: begin
            pwm.mid_on[p] = 1'b1;
            triggers++;
            pulse_timer[p] = $urandom_range(0, 3) == 0 ? 0 : $urandom_range(1, 40);
            pulse_state[p] = 2;
            if (pulse_timer[p] == 0) begin
              pwm.trail[p]   = 1'b1;
              pulse_state[p] = 0;
              pulse_timer[p] = $urandom_range(4, 60);
            end
          end
          default: begin
            pwm.trail[p]   = 1'b1;
            pulse_state[p] = 0;
            pulse_timer[p] = $urandom_range(4, 60);
          end
        endcase
      end
    end

    // CURRENT ADC
    // A request is late if its pulse ended in the cycle it was loaded or
    // while it waited on the port.
    if (iadc_req_valid && !presented_q) begin
      issued++;
      req_late = trail_prev[iadc_req_chan];
    end
    // Ready, then accept what the port shows this cycle
    iadc_req_ready = ($urandom_range(0, 9) < 6);
    if (iadc_req_valid && !iadc_req_ready && pwm.trail[iadc_req_chan]) req_late = 1;
    trail_prev = pwm.trail;
    if (iadc_req_valid && iadc_req_ready) begin
      accepted_q.push_back(int'(iadc_req_chan));
      accepted_late.push_back(req_late);
      reply_chan.push_back(int'(iadc_req_chan));
      reply_time.push_back(cycle + int'($urandom_range(1, 25)));
    end
    presented_q = iadc_req_valid && !iadc_req_ready;
    reply_current();

    // VIN AND TEMPERATURE ADC
    vt_req_ready = ($urandom_range(0, 3) != 0);
    vt_rsp_valid = 1'b0;
    if (vt_req_valid && vt_req_ready) begin
      if (int'(vt_req_chan) != vt_expected_chan)
        fail($sformatf("Vin/temperature poll on channel %0d out of order", vt_req_chan));
      vt_expected_chan ^= 1;
      vt_polls++;
      vt_reply_due  = 1;
      vt_reply_chan = int'(vt_req_chan);
      vt_reply_time = cycle + int'($urandom_range(1, 70));
    end else if (vt_reply_due && cycle >= vt_reply_time) begin
      reply_vt();
    end
  endtask

  // Inputs once traffic stops: no new pulses or samples, replies drain
  task automatic drain_inputs();
    cfg.fault_clear = '0;
    pwm.mid_on = '0;
    pwm.trail = '0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (pulse_state[p] != 0) begin
        pwm.trail[p]   = 1'b1;
        pulse_state[p] = 0;
      end
    end
    for (int r = 0; r < NUM_RAILS; r++) begin
      err_valid[r] = (cycle % 8 == 0);
      err_data[r]  = '0;
      model_error(r, err_valid[r], 0);
    end
    if (iadc_req_valid && !presented_q) begin
      issued++;
      req_late = trail_prev[iadc_req_chan];
    end
    trail_prev = pwm.trail;
    iadc_req_ready = 1'b1;
    if (iadc_req_valid) begin
      accepted_q.push_back(int'(iadc_req_chan));
      accepted_late.push_back(req_late);
      reply_chan.push_back(int'(iadc_req_chan));
      reply_time.push_back(cycle + 1);
    end
    presented_q = 1'b0;
    reply_current();
    vt_req_ready = 1'b0;
    vt_rsp_valid = 1'b0;
    if (vt_reply_due) reply_vt();
    cfg.afe.vt_interval = '0;
  endtask

  task automatic reply_current();
    iadc_rsp_valid = 1'b0;
    if (reply_time.size() > 0 && cycle >= reply_time[0]) begin
      int chan = reply_chan.pop_front();
      int code = $urandom_range(0, 1023);
      void'(reply_time.pop_front());
      if ($urandom_range(0, 199) == 0) chan = (chan + 1) % NUM_PHASES;  // corrupt the tag
      iadc_rsp_valid = 1'b1;
      iadc_rsp_chan  = PHASE_IDX_W'(chan);
      iadc_rsp_data  = iadc_t'(code);
      model_result(chan, code);
    end
  endtask

  task automatic reply_vt();
    int code = $urandom_range(0, 4095);
    int value;
    vt_rsp_valid = 1'b1;
    vt_rsp_chan  = vt_reply_chan[0];
    vt_rsp_data  = vt_t'(code);
    vt_reply_due = 0;
    if (vt_reply_chan == 0) begin
      value = clamp(shift10((code - int'(cfg.afe.vin_offset)) * int'(cfg.afe.vin_gain)), 0, 4095);
    end else begin
      value = clamp(int'(signed'(12'(code))) - int'(cfg.afe.temp_offset), -2048, 2047);
    end
    pending_vt.push_back(cycle + 4);
    pending_vt.push_back(vt_reply_chan);
    pending_vt.push_back(value);
  endtask

  // Result against the oldest accepted request
  task automatic model_result(input int chan, input int code);
    bit late;
    if (accepted_q.size() == 0) begin
      exp_mismatch++;
      return;
    end
    late = accepted_late.pop_front();
    if (accepted_q.pop_front() != chan) begin
      exp_mismatch++;
      return;
    end
    if (late) begin
      exp_late++;
      return;
    end
    pending_cur.push_back(cycle + 4);
    pending_cur.push_back(chan);
    pending_cur.push_back(trim_cur(chan, code));
    begin
      int rails = 0;
      for (int r = 0; r < NUM_RAILS; r++) if (member(chan, r)) rails |= (1 << r);
      pending_sum.push_back(cycle + LATENCY);
      pending_sum.push_back(rails);
    end
  endtask

  // Accept, drop and stale rules per rail
  task automatic model_error(input int r, input bit send, input int data);
    int window = clamp(int'(cfg.afe_rail[r].stale_window), 8, 255);
    bit accept = send && (cycle - last_accept[r] >= 8);
    if (send && !accept) exp_drop_count[r]++;
    exp_valid[r] = accept;
    if (accept) begin
      exp_err[r] = clamp(data + int'(cfg.afe_rail[r].err_offset), -256, 255);
      last_accept[r] = cycle;
      window_start[r] = cycle;
      exp_stale[r] = 0;
    end
    if (cfg.fault_clear[r]) begin
      consec[r] = 0;
      exp_fault[r] = 0;
    end
    if (accept) begin
      consec[r] = 0;
    end else if (cycle - window_start[r] >= window) begin
      window_start[r] = cycle;
      exp_stale[r] = 1;
      exp_stale_count[r]++;
      consec[r]++;
      if (cfg.afe_rail[r].sense_count != 0 && consec[r] >= int'(cfg.afe_rail[r].sense_count))
        exp_fault[r] = 1;
    end
  endtask

  // CUT PULSES
  // A trigger at a stage flag, and requests that meet the flag while pending or
  // presented, are issued and give a reading even when the pulse ends first. A
  // safe request without the flag refuses a trigger, which is neither issued nor
  // counted as a drop, and marks a presented request late.
  int cut_code[NUM_PHASES];
  int cut_chan[$];

  task automatic cut_step(input int cycles = 1);
    repeat (cycles) begin
      if (iadc_req_valid && iadc_req_ready) cut_chan.push_back(int'(iadc_req_chan));
      @(negedge clk);
    end
  endtask

  task automatic cut_reply();
    while (cut_chan.size() > 0) begin
      int chan = cut_chan.pop_front();
      iadc_rsp_valid = 1'b1;
      iadc_rsp_chan  = PHASE_IDX_W'(chan);
      iadc_rsp_data  = iadc_t'(cut_code[chan]);
      @(negedge clk);
      iadc_rsp_valid = 1'b0;
    end
    repeat (6) @(negedge clk);
  endtask

  task automatic cut_requests();
    int drops;
    int lates;
    int held_cur;
    model_on = 0;
    pwm.mid_on = '0;
    pwm.trail = '0;
    iadc_req_ready = 1'b0;
    iadc_rsp_valid = 1'b0;
    vt_rsp_valid = 1'b0;
    cfg.afe.vt_interval = '0;
    for (int p = 0; p < NUM_PHASES; p++) cut_code[p] = $urandom_range(300, 900);
    repeat (4) @(negedge clk);
    if (iadc_req_valid) fail("request presented before the cut cases");
    drops = int'(stat.afe.req_drop);
    lates = int'(stat.afe.late_count);

    // Phase 1 triggers at its flag, phase 2 normally, and both pulses end while
    // the requests wait. The flag of phase 2 comes after its trigger.
    pwm.mid_on[1] = 1'b1;
    pwm.mid_on[2] = 1'b1;
    safe.safe[1] = 1'b1;
    safe.cut[1] = 1'b1;
    cut_step();
    pwm.mid_on   = '0;
    pwm.trail[1] = 1'b1;
    safe.safe[2] = 1'b1;
    safe.cut[2]  = 1'b1;
    cut_step();
    pwm.trail = '0;
    pwm.trail[2] = 1'b1;
    safe.safe = '0;
    safe.cut = '0;
    cut_step();
    pwm.trail = '0;
    cut_step(5);
    iadc_req_ready = 1'b1;
    cut_step(4);
    iadc_req_ready = 1'b0;
    if (cut_chan.size() != 2) fail($sformatf("%0d requests for two cut pulses", cut_chan.size()));
    cut_reply();
    for (int p = 1; p <= 2; p++) begin
      if (int'(meas.phase_cur[p]) != trim_cur(p, cut_code[p]))
        fail($sformatf(
             "phase %0d cut reading %0d, expected %0d",
             p,
             meas.phase_cur[p],
             trim_cur(
                 p, cut_code[p]
             )
             ));
    end

    // Phase 8 is presented and marked late by its trailing edge, then meets its
    // flag before the ADC accepts it, which keeps the result.
    pwm.mid_on[8] = 1'b1;
    cut_step();
    pwm.mid_on = '0;
    cut_step();
    pwm.trail[8] = 1'b1;
    cut_step();
    pwm.trail = '0;
    safe.safe[8] = 1'b1;
    safe.cut[8] = 1'b1;
    cut_step();
    safe.safe = '0;
    safe.cut = '0;
    iadc_req_ready = 1'b1;
    cut_step(2);
    iadc_req_ready = 1'b0;
    cut_reply();
    if (int'(meas.phase_cur[8]) != trim_cur(8, cut_code[8]))
      fail($sformatf("phase 8 reading %0d after a late mark and a flag", meas.phase_cur[8]));
    if (int'(stat.afe.req_drop) != drops || int'(stat.afe.late_count) != lates)
      fail("a request that met a stage flag was dropped or discarded as late");

    // A safe request alone refuses the trigger of phase 6 and makes phase 7 late.
    held_cur = int'(meas.phase_cur[7]);
    pwm.mid_on[6] = 1'b1;
    pwm.mid_on[7] = 1'b1;
    safe.safe[6] = 1'b1;
    cut_step();
    pwm.mid_on = '0;
    safe.safe = '0;
    safe.safe[7] = 1'b1;
    cut_step();
    safe.safe = '0;
    iadc_req_ready = 1'b1;
    cut_step(3);
    iadc_req_ready = 1'b0;
    if (cut_chan.size() != 1 || cut_chan[0] != 7)
      fail($sformatf("%0d requests for a trigger under safe and a late one", cut_chan.size()));
    cut_reply();
    if (int'(stat.afe.req_drop) != drops)
      fail($sformatf("%0d drops for a refused trigger", int'(stat.afe.req_drop) - drops));
    if (int'(stat.afe.late_count) != lates + 1 || int'(meas.phase_cur[7]) != held_cur)
      fail("request held past a safe request not discarded as late");
    $display("MEASURE afe_cut_readings phase 1 %0d phase 2 %0d phase 8 %0d",
             int'(meas.phase_cur[1]), int'(meas.phase_cur[2]), int'(meas.phase_cur[8]));
  endtask

  // RESET IN TRAFFIC
  // Requests pending, presented and outstanding when reset comes; then a
  // sample, a trigger and a stale result in the first cycle after it.
  task automatic reset_in_traffic();
    model_on = 0;
    @(negedge clk);
    iadc_req_ready = 1'b1;
    pwm.mid_on = 16'h003f;
    pwm.trail = '0;
    vt_rsp_valid = 1'b0;
    @(negedge clk);
    pwm.mid_on = '0;
    repeat (2) @(negedge clk);
    iadc_req_ready = 1'b0;
    @(negedge clk);
    if (!iadc_req_valid) fail("no request presented before the reset");
    rst_n = 1'b0;
    err_valid = '1;
    pwm.mid_on = '1;
    iadc_rsp_valid = 1'b1;
    vt_rsp_valid = 1'b1;
    @(negedge clk);
    repeat (3) begin
      if (iadc_req_valid || vt_req_valid || sample.valid != '0 || meas.phase_valid != '0 ||
          meas.rail_valid != '0 || sample.stale != '0 || sample.sense_fault != '0)
        fail("outputs active in reset");
      @(negedge clk);
    end
    if (stat.afe.req_drop != 0 || stat.afe.tag_mismatch != 0 || stat.afe_rail[0] != '0)
      fail("counters not cleared by reset");

    // First cycle after reset
    rst_n = 1'b1;
    err_valid = 2'b01;
    err_data[0] = 9'sd10;
    pwm.mid_on = 16'h0100;
    iadc_rsp_valid = 1'b1;
    iadc_rsp_chan = 4'd3;
    vt_rsp_valid = 1'b0;
    iadc_req_ready = 1'b1;
    @(negedge clk);
    err_valid = '0;
    pwm.mid_on = '0;
    iadc_rsp_valid = 1'b0;
    if (!sample.valid[0] || int'(sample.err[0]) != 10 + int'(cfg.afe_rail[0].err_offset))
      fail("sample in the first cycle after reset not captured");
    @(negedge clk);
    if (!iadc_req_valid || iadc_req_chan != 4'd8)
      fail("trigger in the first cycle after reset not issued");
    repeat (3) @(negedge clk);
    if (stat.afe.tag_mismatch != 1) fail("result with nothing outstanding not counted");
    if (meas.phase_cur[3] != '0) fail("phase current changed by a stale result");
  endtask

  // END OF TEST
  initial begin
    wait (cycle == RUN_CYCLES + 400);
    @(posedge clk);
    for (int r = 0; r < NUM_RAILS; r++) begin
      if (int'(stat.afe_rail[r].drop_count) != exp_drop_count[r])
        fail($sformatf(
             "rail %0d drop_count %0d, expected %0d",
             r,
             stat.afe_rail[r].drop_count,
             exp_drop_count[r]
             ));
      if (int'(stat.afe_rail[r].stale_count) != exp_stale_count[r])
        fail($sformatf(
             "rail %0d stale_count %0d, expected %0d",
             r,
             stat.afe_rail[r].stale_count,
             exp_stale_count[r]
             ));
    end
    if (int'(stat.afe.tag_mismatch) != exp_mismatch)
      fail($sformatf("tag_mismatch %0d, expected %0d", stat.afe.tag_mismatch, exp_mismatch));
    if (int'(stat.afe.late_count) != exp_late)
      fail($sformatf("late_count %0d, expected %0d", stat.afe.late_count, exp_late));
    if (triggers != issued + int'(stat.afe.req_drop))
      fail($sformatf("%0d triggers, %0d issued, %0d dropped", triggers, issued, stat.afe.req_drop));
    if (stat.afe.req_drop == 0 || exp_mismatch == 0 || exp_late == 0 || exp_stale_count[0] < 5 ||
        vt_polls < 100)
      fail("stimulus did not reach drops, mismatches, late results, stale windows or polls");
    $display("MEASURE afe_triggers %0d issued %0d dropped %0d mismatches %0d late %0d polls %0d",
             triggers, issued, stat.afe.req_drop, exp_mismatch, exp_late, vt_polls);
    cut_requests();
    reset_in_traffic();
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("errors %0d", errors);
      $display("TEST FAILED");
      $fatal(1);
    end
  end

endmodule
