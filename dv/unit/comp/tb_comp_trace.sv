module tb_comp_trace;
  import vgv_pkg::*;
  import vgv_model_pkg::*;

  localparam int unsigned RUNS = 48;
  localparam int unsigned FRAMES = 1500;
  localparam int unsigned SEED = 5;

  int unsigned seed_state;
  int          trace;
  string       trace_path;

  function automatic int rand_range(int low, int high);
    return low + int'($urandom() % (high - low + 1));
  endfunction

  // Stable pole pair at radius r and angle cosine c, with its gain bound
  function automatic coef_bank_t draw_bank(int run, output real gain);
    coef_bank_t bank;
    real        radius;
    real        cosine;
    real        pd_limit;
    int         pd_max;

    radius = 0.2 + 0.795 * real'($urandom() % 1000) / 1000.0;
    cosine = real'(rand_range(-1000, 1000)) / 1000.0;
    bank.a1 = coef_t'(int'(2.0 * radius * cosine * 65536.0));
    bank.a2 = coef_t'(-int'(radius * radius * 65536.0));
    gain = 1.0 / ((1.0 - radius) * (1.0 - radius));

    // PD gains sized so that w stays within about two duty
    pd_limit = 2.0 * 65536.0 / gain;
    pd_max = (pd_limit > 131071.0) ? 131071 : int'(pd_limit);
    if (pd_max < 1) pd_max = 1;
    bank.b0 = coef_t'(rand_range(-pd_max, pd_max));
    bank.b1 = coef_t'(rand_range(-pd_max, pd_max));

    // Every fourth run winds the integrator hard into the clamps
    bank.ki = coef_t'((run % 4 == 3) ? rand_range(-131072, 131071) : rand_range(-4096, 4096));
    return bank;
  endfunction

  function automatic err_t draw_err(int style, int step, ref int walk, input int bias);
    int value;
    case (style)
      0: value = rand_range(-256, 255);
      1: begin
        walk  = walk + rand_range(-6, 6);
        value = walk;
      end
      2: value = bias + rand_range(-3, 3);
      default: value = ((step / 20) % 2 == 0) ? bias : -bias;
    endcase
    if (value > 255) value = 255;
    if (value < -256) value = -256;
    if (style == 1) walk = value;
    return err_t'(value);
  endfunction

  task automatic write_frame(frame_mode_e mode, err_t err, coarse_t period, coef_bank_t bank,
                             duty_t duty, comp_fast_t fast, comp_frame_t frame);
    // Every field is cast because this Verilator prints a signed member of a wide packed
    // struct wrongly when it crosses a 32-bit word.
    $fdisplay(
        trace, "frame %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
        int'(mode), int'(err), int'(period), int'(bank.ki), int'(bank.b0), int'(bank.b1),
        int'(bank.a1), int'(bank.a2), int'(duty), longint'(fast.raw), int'(fast.ontime),
        int'(fast.flag_hi), int'(fast.flag_lo), int'(frame.decision), longint'(frame.next.integ),
        longint'(frame.pd), int'(frame.pd_sat), int'(frame.sum_sat));
  endtask

  initial begin
    comp_state_t state;
    coef_bank_t  bank;
    comp_cfg_t   limits;
    pwm_cfg_t    pwm;
    coarse_t     period;
    comp_fast_t  fast;
    comp_frame_t frame;
    frame_mode_e mode;
    duty_t       duty;
    real         gain;
    int          walk;
    int          bias;
    int          style;
    int          frozen_left;

    if (!$value$plusargs("trace=%s", trace_path)) trace_path = "comp_trace.txt";
    trace = $fopen(trace_path, "w");
    if (trace == 0) $fatal(1, "cannot open %s", trace_path);
    seed_state = $urandom(SEED);

    for (int run = 0; run < RUNS; run++) begin
      bank = draw_bank(run, gain);
      period = coarse_t'(rand_range(PERIOD_MIN, PERIOD_MAX));
      pwm = PWM_CFG_RESET;
      pwm.max_duty = 8'(rand_range(64, 255));
      pwm.min_on = 8'(rand_range(1, 40));
      pwm.dead_rise = dead_t'(rand_range(32, 255));
      limits.int_hi = 16'(rand_range(0, 16383));
      limits.int_lo = 16'(rand_range(-8192, 0));
      state = '0;
      walk = 0;
      bias = rand_range(-200, 200);
      style = run % 4;
      frozen_left = 0;
      $fdisplay(trace, "off");

      for (int step = 0; step < FRAMES; step++) begin
        err_t err;
        err = draw_err(style, step, walk, bias);

        // Occasional bank swap, period change, transient event, preload and restart
        if ($urandom() % 500 == 0) bank = draw_bank(run, gain);
        if ($urandom() % 400 == 0) period = coarse_t'(rand_range(PERIOD_MIN, PERIOD_MAX));
        if (frozen_left == 0 && $urandom() % 300 == 0) frozen_left = rand_range(1, 6);
        if ($urandom() % 700 == 0) begin
          state = '0;
          $fdisplay(trace, "off");
        end

        duty = duty_t'($urandom());
        if (frozen_left > 0) begin
          mode = FRAME_FROZEN;
          frozen_left--;
        end else begin
          mode = comp_mode(1'b0, $urandom() % 250 == 0, $urandom() % 2 == 0);
        end

        fast  = comp_fast(state, err, bank, period, pwm);
        frame = comp_frame(state, err, bank, mode, fast.flag_hi, fast.flag_lo, duty, limits);
        write_frame(mode, err, period, bank, duty, fast, frame);
        state = frame.next;
      end
    end

    $fclose(trace);
    $display("trace written: %0d runs of %0d frames", RUNS, FRAMES);
    $finish;
  end

endmodule
