// State, update schedule and table preparation of one compensator rail.
module vgv_comp_rail
  import vgv_pkg::*;
  import vgv_comp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic run,

    // FRAME START FROM STAGE A
    input logic start,
    input err_t start_err,
    input logic start_bank,
    input logic start_frozen,
    input logic start_settle,

    // STAGE B
    input logic send_b,   // stage B of this rail sends an on-time in this cycle
    input logic flag_hi,  // flags of the latest sent on-time
    input logic flag_lo,

    // PRELOAD
    input logic  preload_req,
    input logic  preload_use_duty,
    input duty_t preload_duty,
    input logic  preload_start,     // the request comes from the reference unit

    // PHASE TABLE
    input  logic    table_req,
    input  coarse_t table_period,
    input  logic    apply,
    output logic    ready_q,

    // CONFIGURATION
    input logic       [7:0] max_duty,
    input logic       [7:0] min_on,
    input dead_t            dead_rise,
    input comp_cfg_t        comp,
    input coef_bank_t [1:0] bank,

    // TO THE FAST PATH
    output pkf_t  [1:0] pkf_q,
    output pkf_t  [1:0] pkf_alt_q,
    output ps_t         ps_q,
    output ps_t         ps_alt_q,
    output time_t       max_on_q,
    output time_t       max_on_alt_q,
    output time_t       min_pulse_q,
    output logic        max_below_min_q,
    output logic        max_alt_below_min_q,
    output logic        min_nonzero_q,

    // STATUS
    output logic  int_bound_q,
    output duty_t duty_q
);

  coarse_t                    period_q;
  coarse_t                    alt_period_q;
  age_t                       age_q;

  // Committed state
  state_t                     integ_q;
  r_state_t                   pd_q;
  q_state_t                   a2_term_q;
  state_t                     sum_q;
  coarse_t                    ps_tag_q;

  // Frame registers
  logic        [FRAME_LAST:1] slot_q;
  frame_mode_e                mode_q;
  logic                       load_duty_q;  // the integrator takes duty_in_q
  logic                       settle_q;  // integrator held after a transient exit
  err_t                       err_q;
  coef_t                      ki_q;
  coef_t                      b1_q;
  coef_t                      a1_q;
  coef_t                      a2_q;
  duty_t                      duty_in_q;
  state_t                     w_q;
  eprod_t                     b0e_q;
  eprod_t                     b1e_q;
  r_state_t                   pd_next_q;
  state_t                     integ_next_q;
  wide_t                      duty_sum_q;
  q_state_t                   a2_term_next_q;
  state_t                     sum_next_q;
  ps_t                        ps_next_q;
  coarse_t                    alt_tag_next_q;
  logic                       apply_late_q;

  // Preload and refresh
  logic                       pending_q;
  logic                       pending_use_duty_q;
  duty_t                      pending_duty_q;
  logic                       pending_start_q;
  logic                       refresh_q;
  coarse_t                    refresh_tag_q;
  logic                       ontime_ok_q;

  frame_mode_e                start_mode;
  logic                       consume;
  logic                       after_event_q;  // an event has ended and no frame has started since
  logic                       keep_blocked;
  logic                       req_kept;  // request latched, a KEEP only outside an event
  logic                       keep_dropped;  // pending KEEP meets an event
  logic                       frozen_q;
  logic                       event_rise;
  logic                       entry_blocked;  // phase-manager DUTY at the first event cycle
  logic                       entry_dropped;
  logic                       pending_now;
  logic                       use_duty_now;
  duty_t                      duty_now;
  logic                       in_frame;
  logic                       idle;
  logic                       commit;
  logic                       pd_runs;

  lane_x_t                    slot_x;
  state_t                     slot_y;
  lane_x_t                    lane_x;
  state_t                     lane_y;
  lane_hi_t                   lane_hi_q;
  lane_lo_t                   lane_lo_q;
  wide_t                      lane_hi;
  wide_t                      lane_lo;
  wide_t                      lane_exact;
  wide_t                      lane_floor_a;
  ps_t                        lane_ps;

  wide_t                      w_sum;
  r_state_t                   pd_sum;
  wide_t                      base_a;
  wide_t                      base_b;
  wide_t                      base;
  wide_t                      base_over;
  wide_t                      base_under;
  wide_t                      bound_hi;
  wide_t                      bound_lo;
  logic                       ki_e_pos;
  logic                       ki_e_neg;
  logic                       hold;
  state_t                     integ_next;
  wide_t                      s_sum;
  ps_t                        ps_alt_next;
  logic                       ps_fresh;
  logic                       ontime_ok_next;
  logic                       stage_ok;
  logic                       sent;

  // PERIOD, GAINS AND LIMITS
  vgv_comp_period u_period (
      .clk                (clk),
      .rst_n              (rst_n),
      .table_period       (table_period),
      .apply              (apply),
      .max_duty           (max_duty),
      .min_on             (min_on),
      .dead_rise          (dead_rise),
      .bank               (bank),
      .period_q           (period_q),
      .alt_period_q       (alt_period_q),
      .age_q              (age_q),
      .pkf_q              (pkf_q),
      .pkf_alt_q          (pkf_alt_q),
      .max_on_q           (max_on_q),
      .max_on_alt_q       (max_on_alt_q),
      .min_pulse_q        (min_pulse_q),
      .max_below_min_q    (max_below_min_q),
      .max_alt_below_min_q(max_alt_below_min_q),
      .min_nonzero_q      (min_nonzero_q)
  );

  // FRAME MODE
  // A frozen frame takes a pending DUTY preload into the integrator and keeps the PD filter
  // running, so that a start preload cannot clear the history of a transient handback later.
  // A KEEP is dropped while the event runs and until the first frame after it has started,
  // because the handback already continues from the present output and a KEEP in its place
  // would replace the PD history of the event. A phase-manager DUTY is the minimum pulse of a
  // light-load entry, and it is dropped in the first cycle of an event for the same reason.
  assign keep_blocked  = start_frozen || after_event_q;
  assign event_rise    = start_frozen && !frozen_q;
  assign entry_blocked = event_rise && !preload_start;
  assign req_kept      = preload_req && (preload_use_duty ? !entry_blocked : !keep_blocked);
  assign keep_dropped  = keep_blocked && pending_q && !pending_use_duty_q;
  assign entry_dropped = event_rise && pending_q && pending_use_duty_q && !pending_start_q;
  assign pending_now   = req_kept || (pending_q && !keep_dropped && !entry_dropped);
  assign use_duty_now  = req_kept ? preload_use_duty : pending_use_duty_q;
  assign duty_now      = req_kept ? preload_duty : pending_duty_q;
  assign consume       = start && pending_now;

  always_comb begin
    if (start_frozen) start_mode = MODE_FROZEN;
    else if (consume) start_mode = use_duty_now ? MODE_DUTY : MODE_KEEP;
    else start_mode = MODE_NORMAL;
  end

  assign in_frame = start || (|slot_q);
  assign idle     = !in_frame;
  assign commit   = slot_q[FRAME_LAST];
  assign sent     = mode_q != MODE_FROZEN;

  // A frozen frame keeps the PD filter running on the event's samples, so the loop resumes
  // with the proportional and derivative history it would have had.
  assign pd_runs  = (mode_q == MODE_NORMAL) || (mode_q == MODE_FROZEN);

  // LANE
  // Start arrives with the port sample and drives only the last mux level, so the slot operands
  // are chosen without it. Outside slot 0, idle is the same as no slot bit set.
  always_comb begin
    slot_x = '0;
    slot_y = '0;
    if (slot_q[1]) begin
      slot_x = b1_q;
      slot_y = STATE_W'(err_q);
    end else if (slot_q[2]) begin
      slot_x = a1_q;
      slot_y = w_q;
    end else if (slot_q[3]) begin
      slot_x = ki_q;
      slot_y = STATE_W'(err_q);
    end else if (slot_q[4]) begin
      slot_x = a2_q;
      slot_y = w_q;
    end else if (slot_q[6]) begin
      slot_x = LANE_X_W'({1'b0, period_q});
      slot_y = sum_next_q;
    end else if (slot_q[7] || !(|slot_q)) begin
      slot_x = LANE_X_W'({1'b0, alt_period_q});
      slot_y = slot_q[7] ? sum_next_q : sum_q;
    end
  end

  assign lane_x = start ? bank[start_bank].b0 : slot_x;
  assign lane_y = start ? STATE_W'(start_err) : slot_y;

  vgv_comp_lane u_lane (
      .clk (clk),
      .x   (lane_x),
      .y   (lane_y),
      .hi_q(lane_hi_q),
      .lo_q(lane_lo_q)
  );

  // The split point is above every floor shift, so these equal the floor of the full product.
  assign lane_hi = WIDE_W'(lane_hi_q);
  assign lane_lo = WIDE_W'(lane_lo_q);
  assign lane_exact = (lane_hi <<< LANE_SPLIT) + lane_lo;
  assign lane_floor_a = (lane_hi <<< (LANE_SPLIT - AW_SHIFT)) + (lane_lo >>> AW_SHIFT);
  assign lane_ps = PS_W'((lane_hi <<< (LANE_SPLIT - PS_SHIFT)) + (lane_lo >>> PS_SHIFT));

  // SLOT 1: PD TERM
  assign w_sum = (lane_hi <<< (LANE_SPLIT + EPROD_SHIFT)) + (lane_lo <<< EPROD_SHIFT)
      + WIDE_W'(pd_q);

  // SLOT 3: PD PART OF THE NEXT S
  assign pd_sum = R_W'(((mode_q != MODE_DUTY) ? (WIDE_W'(b1e_q) <<< EPROD_SHIFT) : '0)
      + lane_floor_a + (pd_runs ? WIDE_W'(a2_term_q) : '0));

  // SLOT 4: INTEGRATOR
  // The bound compares are separate sums so that they run beside the add.
  assign bound_hi = WIDE_W'(comp.int_hi) <<< BOUND_SHIFT;
  assign bound_lo = WIDE_W'(comp.int_lo) <<< BOUND_SHIFT;

  always_comb begin
    base_a = '0;
    base_b = '0;
    if (load_duty_q) begin
      base_a = WIDE_W'({1'b0, duty_in_q}) <<< DUTY_SHIFT;
    end else if (mode_q == MODE_KEEP) begin
      base_a = WIDE_W'(sum_q);
      base_b = -(WIDE_W'(b1e_q) <<< EPROD_SHIFT);
    end else begin
      base_a = WIDE_W'(integ_q);
    end
  end

  always_comb begin
    base       = base_a + base_b;
    base_over  = base_a + base_b - bound_hi - 1;
    base_under = base_a + base_b - bound_lo;
    if (!load_duty_q) begin
      base       = base + (lane_exact <<< EPROD_SHIFT);
      base_over  = base_over + (lane_exact <<< EPROD_SHIFT);
      base_under = base_under + (lane_exact <<< EPROD_SHIFT);
    end
  end

  assign ki_e_pos = (ki_q != '0) && (err_q != '0) && (ki_q[COEF_W-1] == err_q[ERR_W-1]);
  assign ki_e_neg = (ki_q != '0) && (err_q != '0) && (ki_q[COEF_W-1] != err_q[ERR_W-1]);
  assign hold = ((mode_q == MODE_FROZEN) && !load_duty_q)
      || ((mode_q == MODE_NORMAL) && (settle_q || (flag_hi && ki_e_pos) || (flag_lo && ki_e_neg)));

  always_comb begin
    if (hold) integ_next = integ_q;
    else if (!base_over[WIDE_W-1]) integ_next = STATE_W'(bound_hi);
    else if (base_under[WIDE_W-1]) integ_next = STATE_W'(bound_lo);
    else integ_next = STATE_W'(base);
  end

  // SLOT 5: NEXT S
  assign s_sum       = WIDE_W'(integ_next_q) + WIDE_W'(pd_next_q);

  // SLOT 8: PENDING-PERIOD PRODUCT
  assign ps_alt_next = lane_ps;

  // FRAME PIPELINE
  always_ff @(posedge clk) begin
    if (!rst_n || !run) begin
      slot_q       <= '0;
      mode_q       <= MODE_NORMAL;
      load_duty_q  <= 1'b0;
      settle_q     <= 1'b0;
      apply_late_q <= 1'b0;
    end else begin
      slot_q <= {slot_q[FRAME_LAST-1:1], start};
      if (start) begin
        mode_q      <= start_mode;
        load_duty_q <= consume && use_duty_now;
        settle_q    <= start_settle;
      end
      if (slot_q[6]) apply_late_q <= apply;
      else if (slot_q[7]) apply_late_q <= apply_late_q || apply;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      err_q     <= start_err;
      ki_q      <= bank[start_bank].ki;
      b1_q      <= bank[start_bank].b1;
      a1_q      <= bank[start_bank].a1;
      a2_q      <= bank[start_bank].a2;
      duty_in_q <= duty_now;
    end
    if (slot_q[1]) begin
      w_q   <= pd_runs ? sat_state(w_sum) : '0;
      b0e_q <= EPROD_W'(lane_exact);
    end
    if (slot_q[2]) b1e_q <= EPROD_W'(lane_exact);
    if (slot_q[3]) pd_next_q <= pd_sum;
    if (slot_q[4]) begin
      integ_next_q <= integ_next;
      duty_sum_q   <= WIDE_W'(sum_q) + ((WIDE_W'(b0e_q) + lane_exact) <<< EPROD_SHIFT);
    end
    if (slot_q[5]) begin
      a2_term_next_q <= Q_W'(lane_floor_a);
      sum_next_q     <= sat_state(s_sum);
    end
    if (slot_q[7]) begin
      ps_next_q      <= lane_ps;
      alt_tag_next_q <= alt_period_q;
    end
  end

  // COMMITTED STATE
  always_ff @(posedge clk) begin
    if (!rst_n || !run) begin
      integ_q   <= '0;
      pd_q      <= '0;
      a2_term_q <= '0;
      sum_q     <= '0;
      ps_q      <= '0;
      ps_alt_q  <= '0;
      ps_tag_q  <= alt_period_q;
      refresh_q <= 1'b0;
    end else begin
      refresh_q     <= idle;
      refresh_tag_q <= alt_period_q;

      if (commit) begin
        integ_q   <= integ_next_q;
        pd_q      <= pd_next_q;
        a2_term_q <= a2_term_next_q;
        sum_q     <= sum_next_q;
        ps_q      <= (apply_late_q || apply) ? ps_alt_next : ps_next_q;
        ps_alt_q  <= ps_alt_next;
        ps_tag_q  <= alt_tag_next_q;
      end else begin
        if (apply) ps_q <= ps_alt_q;
        if (refresh_q) begin
          ps_alt_q <= ps_alt_next;
          ps_tag_q <= refresh_tag_q;
        end
      end
    end
  end

  // PRELOAD REQUEST
  always_ff @(posedge clk) begin
    if (!rst_n || !run) after_event_q <= 1'b0;
    else if (start_frozen) after_event_q <= 1'b1;
    else if (start) after_event_q <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) frozen_q <= 1'b0;
    else frozen_q <= start_frozen;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !run) begin
      pending_q          <= 1'b0;
      pending_use_duty_q <= 1'b0;
      pending_duty_q     <= '0;
      pending_start_q    <= 1'b0;
    end else if (consume) begin
      pending_q <= 1'b0;
    end else if (req_kept) begin
      pending_q          <= 1'b1;
      pending_use_duty_q <= preload_use_duty;
      pending_duty_q     <= preload_duty;
      pending_start_q    <= preload_start;
    end else if (keep_dropped || entry_dropped) begin
      pending_q <= 1'b0;
    end
  end

  // TABLE READY
  // The latest on-time must have been formed from prepared values, because the modulator
  // reloads its edges from it at the apply.
  assign ps_fresh       = ps_tag_q == alt_period_q;
  assign stage_ok       = (age_q >= AGE_W'(PREP_AGE)) && ps_fresh;
  assign ontime_ok_next = (table_period != alt_period_q) ? 1'b0 : send_b ? stage_ok : ontime_ok_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ontime_ok_q <= 1'b1;
      ready_q     <= 1'b0;
    end else if (!run) begin
      ontime_ok_q <= 1'b1;
      ready_q     <= table_req && (table_period == alt_period_q) && (age_q >= AGE_W'(PREP_AGE));
    end else begin
      ontime_ok_q <= ontime_ok_next;
      ready_q     <= table_req && (table_period == alt_period_q) && stage_ok && ontime_ok_next;
    end
  end

  // STATUS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      int_bound_q <= 1'b0;
      duty_q      <= '0;
    end else if (run && commit) begin
      int_bound_q <= (integ_next_q == STATE_W'(bound_hi)) || (integ_next_q == STATE_W'(bound_lo));
      if (sent) begin
        if (duty_sum_q[WIDE_W-1]) duty_q <= '0;
        else if (|duty_sum_q[WIDE_W-2:DUTY_SHIFT+DUTY_W]) duty_q <= '1;
        else duty_q <= duty_sum_q[DUTY_SHIFT+:DUTY_W];
      end
    end
  end

endmodule
