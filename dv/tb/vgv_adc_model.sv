module vgv_adc_model
  import vgv_tb_pkg::*;
#(
    parameter int CHANNELS = 16,
    parameter int CHAN_W = 4,
    parameter int CODE_W = 10,
    parameter int DEPTH = 8
) (
    input  logic              clk,
    input  logic              rst_n,
    input  real               value    [CHANNELS],
    input  logic              req_valid,
    output logic              req_ready,
    input  logic [CHAN_W-1:0] req_chan,
    output logic              rsp_valid,
    output logic [CHAN_W-1:0] rsp_chan,
    output logic [CODE_W-1:0] rsp_data
);

  // KNOBS
  int ready_percent = 100;  // chance of ready in a cycle
  int latency_min = 2;  // cycles from acceptance to the response at the port
  int latency_max = 2;
  bit in_order = 1'b1;  // responses keep request order
  real scale[CHANNELS] = '{default: 1.0};  // codes per unit of value
  real offset[CHANNELS] = '{default: 0.0};  // codes
  int code_min[CHANNELS] = '{default: 0};
  int code_max[CHANNELS] = '{default: (1 << CODE_W) - 1};

  // PENDING CONVERSIONS
  logic [CHAN_W-1:0] pending_chan[DEPTH];
  int pending_code[DEPTH];
  longint pending_due[DEPTH];
  longint pending_order[DEPTH];
  bit pending_used[DEPTH] = '{default: 1'b0};
  bit pending_new[DEPTH] = '{default: 1'b0};  // accepted, not yet converted
  int pending_count = 0;
  longint next_order = 0;

  // RECORD
  longint cycle = 0;
  longint accepted[CHANNELS] = '{default: 0};
  longint answered[CHANNELS] = '{default: 0};
  longint accepted_total = 0;
  longint answered_total = 0;
  longint busy_cycles = 0;  // valid held against a low ready
  int protocol_errors = 0;  // request accepted with every slot in use
  int hold_violations = 0;  // request withdrawn or changed before ready
  logic held_valid = 1'b0;
  logic [CHAN_W-1:0] held_chan = '0;
  int answer_slot = -1;

  initial begin
    req_ready = 1'b0;
    rsp_valid = 1'b0;
    rsp_chan  = '0;
    rsp_data  = '0;
  end

  task automatic clear_record();
    for (int d = 0; d < DEPTH; d++) pending_used[d] = 1'b0;
    for (int c = 0; c < CHANNELS; c++) begin
      accepted[c] = 0;
      answered[c] = 0;
    end
    pending_count = 0;
    next_order = 0;
    cycle = 0;
    accepted_total = 0;
    answered_total = 0;
    busy_cycles = 0;
    protocol_errors = 0;
    hold_violations = 0;
    held_valid = 1'b0;
    held_chan = '0;
  endtask

  // Conversions in flight are lost with the converter's own reset.
  task automatic flush();
    for (int d = 0; d < DEPTH; d++) pending_used[d] = 1'b0;
    pending_count = 0;
  endtask

  function automatic int convert(int channel);
    return saturate(
        round_to_int(
            value[channel] * scale[channel] + offset[channel]
        ),
        code_min[channel],
        code_max[channel]
    );
  endfunction

  function automatic int pick_response();
    int best = -1;
    for (int d = 0; d < DEPTH; d++) begin
      if (!pending_used[d]) continue;
      if (in_order) begin
        if (best < 0 || pending_order[d] < pending_order[best]) best = d;
      end else if (pending_due[d] <= cycle) begin
        if (best < 0 || pending_due[d] < pending_due[best]) best = d;
      end
    end
    if (best >= 0 && pending_due[best] > cycle) best = -1;
    return best;
  endfunction

  always @(posedge clk) begin
    int slot;

    // Request side
    if (held_valid && rst_n && !(req_valid && req_chan == held_chan)) hold_violations++;
    if (req_valid && req_ready) begin
      slot = -1;
      for (int d = DEPTH - 1; d >= 0; d--) if (!pending_used[d]) slot = d;
      if (slot < 0) protocol_errors++;
      else begin
        pending_used[slot] = 1'b1;
        pending_chan[slot] = req_chan;
        pending_new[slot] = 1'b1;
        pending_due[slot] = cycle + longint'(latency_min) +
            longint'($urandom_range(0, latency_max - latency_min)) - 1;
        pending_order[slot] = next_order++;
        pending_count++;
        accepted[req_chan]++;
        accepted_total++;
      end
    end
    if (req_valid && !req_ready) busy_cycles++;
    held_valid = req_valid && !req_ready && rst_n;
    held_chan = req_chan;

    // Response side
    answer_slot = pick_response();
    if (answer_slot >= 0) begin
      pending_used[answer_slot] = 1'b0;
      pending_count--;
      answered[pending_chan[answer_slot]]++;
      answered_total++;
    end

    // Backpressure for the next cycle
    req_ready <= (pending_count < DEPTH - 1) && ($urandom_range(0, 99) < ready_percent);
    cycle++;
  end

  // The value that drives a converter is stepped at the same rising edge, in
  // an order the simulator is free to choose. Convert at the falling edge that
  // follows, which sees the value at the accepting edge, and drive the
  // response from there so that a latency of one cycle still holds.
  always @(negedge clk) begin
    for (int d = 0; d < DEPTH; d++) begin
      if (pending_new[d]) begin
        pending_code[d] = convert(int'(pending_chan[d]));
        pending_new[d]  = 1'b0;
      end
    end
    if (answer_slot >= 0) begin
      rsp_valid <= 1'b1;
      rsp_chan  <= pending_chan[answer_slot];
      rsp_data  <= CODE_W'(pending_code[answer_slot]);
    end else begin
      rsp_valid <= 1'b0;
      rsp_chan  <= CHAN_W'($urandom);
      rsp_data  <= CODE_W'($urandom);
    end
  end

endmodule
