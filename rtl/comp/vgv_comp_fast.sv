// Two-stage on-time path of the compensator, shared by both rails.
module vgv_comp_fast
  import vgv_pkg::*;
  import vgv_comp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // SAMPLES AND RAIL STATE
    input logic [NUM_RAILS-1:0] sample_valid,
    input err_t [NUM_RAILS-1:0] sample_err,
    input logic [NUM_RAILS-1:0] run,
    input logic [NUM_RAILS-1:0] frozen,
    input logic [NUM_RAILS-1:0] bank_sel,
    input logic [NUM_RAILS-1:0] apply,

    // PREPARED VALUES PER RAIL
    input pkf_t  [NUM_RAILS-1:0][1:0] pkf,
    input pkf_t  [NUM_RAILS-1:0][1:0] pkf_alt,
    input ps_t   [NUM_RAILS-1:0]      ps,
    input ps_t   [NUM_RAILS-1:0]      ps_alt,
    input time_t [NUM_RAILS-1:0]      max_on,
    input time_t [NUM_RAILS-1:0]      max_on_alt,
    input time_t [NUM_RAILS-1:0]      min_pulse,
    input logic  [NUM_RAILS-1:0]      max_below_min,
    input logic  [NUM_RAILS-1:0]      max_alt_below_min,
    input logic  [NUM_RAILS-1:0]      min_nonzero,

    // STAGE B
    output logic  [NUM_RAILS-1:0] send_b,
    output logic  [NUM_RAILS-1:0] valid_q,
    output time_t [NUM_RAILS-1:0] ontime_q,
    output time_t [NUM_RAILS-1:0] ontime_next_q,
    output logic  [NUM_RAILS-1:0] flag_hi_q,
    output logic  [NUM_RAILS-1:0] flag_lo_q
);

  localparam sum_t ROUND = sum_t'(1) <<< (ONTIME_SHIFT - 1);

  typedef struct packed {
    time_t ontime;
    logic  hi;
    logic  lo;
  } clamp_t;

  logic   held_q;  // rail 1 waits one cycle behind rail 0
  err_t   held_err_q;
  logic   held_bank_q;
  logic   held_send_q;

  logic   a_valid;
  logic   a_rail;
  err_t   a_err;
  logic   a_bank;
  logic   a_send;
  pke_t   a_product;
  pke_t   a_product_alt;

  logic   b_send_q;
  logic   b_rail_q;
  pke_t   pke_q;
  pke_t   pke_alt_q;
  logic   b_apply;
  logic   b_send;
  clamp_t main_result;
  clamp_t alt_result;
  clamp_t out_result;

  // Clamp and skip compares are separate sums so that they run beside the add.
  function automatic clamp_t clamp_ontime(pke_t pke, ps_t ps_in, time_t max_limit, time_t min_limit,
                                          logic max_low, logic min_set);
    sum_t   total;
    sum_t   over;
    sum_t   under;
    clamp_t result;
    total = SUM_W'(pke) + SUM_W'(ps_in) + ROUND;
    over  = SUM_W'(pke) + SUM_W'(ps_in) + ROUND
        - (SUM_W'({1'b0, max_limit} + 1'b1) <<< ONTIME_SHIFT);
    under = SUM_W'(pke) + SUM_W'(ps_in) + ROUND - (SUM_W'({1'b0, min_limit}) <<< ONTIME_SHIFT);
    if (total[SUM_W-1]) begin
      result.ontime = '0;
      result.hi     = 1'b0;
      result.lo     = min_set;
    end else if (!over[SUM_W-1]) begin
      result.ontime = max_limit;
      result.hi     = 1'b1;
      result.lo     = max_low;
    end else begin
      result.ontime = total[ONTIME_SHIFT+:TIME_W];
      result.hi     = 1'b0;
      result.lo     = under[SUM_W-1];
    end
    return result;
  endfunction

  // STAGE A
  // A held rail 1 sample keeps the bank and freeze of its port cycle, where its frame started.
  assign a_valid       = sample_valid[0] || sample_valid[1] || held_q;
  assign a_rail        = !sample_valid[0];
  assign a_err         = sample_valid[0] ? sample_err[0] : held_q ? held_err_q : sample_err[1];
  assign a_bank        = held_q ? held_bank_q : bank_sel[a_rail];
  assign a_send        = a_valid && run[a_rail] && (held_q ? held_send_q : !frozen[a_rail]);

  assign a_product     = PKE_W'(pkf[a_rail][a_bank]) * PKE_W'(a_err);
  assign a_product_alt = PKE_W'(pkf_alt[a_rail][a_bank]) * PKE_W'(a_err);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q      <= 1'b0;
      held_bank_q <= 1'b0;
      held_send_q <= 1'b0;
      b_send_q    <= 1'b0;
      b_rail_q    <= 1'b0;
    end else begin
      held_q <= sample_valid[0] && sample_valid[1];
      if (sample_valid[0] && sample_valid[1]) begin
        held_bank_q <= bank_sel[1];
        held_send_q <= run[1] && !frozen[1];
      end
      b_send_q <= a_send;
      b_rail_q <= a_rail;
    end
  end

  // An apply in the stage A cycle switches this sample to the new period.
  always_ff @(posedge clk) begin
    if (sample_valid[0] && sample_valid[1]) held_err_q <= sample_err[1];
    if (a_valid) begin
      pke_q     <= apply[a_rail] ? a_product_alt : a_product;
      pke_alt_q <= a_product_alt;
    end
  end

  // STAGE B
  assign b_apply = apply[b_rail_q];
  assign b_send = b_send_q && run[b_rail_q];
  assign main_result = clamp_ontime(
      pke_q,
      ps[b_rail_q],
      max_on[b_rail_q],
      min_pulse[b_rail_q],
      max_below_min[b_rail_q],
      min_nonzero[b_rail_q]
  );
  assign alt_result = clamp_ontime(
      pke_alt_q,
      ps_alt[b_rail_q],
      max_on_alt[b_rail_q],
      min_pulse[b_rail_q],
      max_alt_below_min[b_rail_q],
      min_nonzero[b_rail_q]
  );
  assign out_result = b_apply ? alt_result : main_result;

  always_comb begin
    send_b           = '0;
    send_b[b_rail_q] = b_send;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q       <= '0;
      ontime_q      <= '0;
      ontime_next_q <= '0;
      flag_hi_q     <= '0;
      flag_lo_q     <= '0;
    end else begin
      valid_q <= send_b;
      if (b_send) begin
        ontime_q[b_rail_q]      <= out_result.ontime;
        ontime_next_q[b_rail_q] <= alt_result.ontime;
        flag_hi_q[b_rail_q]     <= out_result.hi;
        flag_lo_q[b_rail_q]     <= out_result.lo;
      end
      for (int r = 0; r < NUM_RAILS; r++) begin
        if (!run[r]) begin
          ontime_q[r]      <= '0;
          ontime_next_q[r] <= '0;
        end
      end
    end
  end

endmodule
