module tb_tlm_avg;
  import vgv_pkg::*;
  import vgv_tlm_pkg::*;
  import vgv_tb_pkg::*;

  localparam int READINGS = 3;  // Vout, Iout, Pout
  localparam int VOUT = 0;
  localparam int IOUT = 1;
  localparam int POUT = 2;
  localparam int OUT_MAX_W = 24;
  localparam int SHIFT_BITS = 4;  // TLM_CFG fields
  localparam int SHIFT_LONGEST = 15;
  localparam int LONG_SHIFT_FIRST = 12;
  localparam int LONG_WINDOWS = 3;  // per long shift and stimulus kind

  localparam int IN_W[READINGS] = '{DAC_W, CUR_SUM_W, PRODUCT_W};
  localparam int OUT_W[READINGS] = '{16, 16, POUT_W};
  localparam int DROP[READINGS] = '{0, 0, POUT_DROP};
  localparam bit SIGNED[READINGS] = '{1'b0, 1'b1, 1'b1};

  typedef enum int {
    ALL_HIGH,
    ALL_LOW,
    EXTREMES,
    RANDOM
  } kind_t;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1562ps clk = !clk;

  // DUTS
  logic                      valid;
  logic     [SHIFT_BITS-1:0] shift;
  logic                      clear;
  logic     [     DAC_W-1:0] vout;
  cur_sum_t                  iout;
  product_t                  pout;
  logic     [ OUT_MAX_W-1:0] average[READINGS];
  logic     [ OUT_MAX_W-1:0] peak   [READINGS];
  logic     [ OUT_MAX_W-1:0] valley [READINGS];

  vgv_tlm_avg #(
      .IN_W  (DAC_W),
      .OUT_W (16),
      .DROP  (0),
      .SIGNED(1'b0)
  ) u_vout (
      .clk      (clk),
      .rst_n    (rst_n),
      .valid    (valid),
      .value    (vout),
      .shift    (shift),
      .clear    (clear),
      .average_q(average[VOUT][15:0]),
      .peak_q   (peak[VOUT][15:0]),
      .valley_q (valley[VOUT][15:0])
  );

  vgv_tlm_avg #(
      .IN_W  (CUR_SUM_W),
      .OUT_W (16),
      .DROP  (0),
      .SIGNED(1'b1)
  ) u_iout (
      .clk      (clk),
      .rst_n    (rst_n),
      .valid    (valid),
      .value    (iout),
      .shift    (shift),
      .clear    (clear),
      .average_q(average[IOUT][15:0]),
      .peak_q   (peak[IOUT][15:0]),
      .valley_q (valley[IOUT][15:0])
  );

  vgv_tlm_avg #(
      .IN_W  (PRODUCT_W),
      .OUT_W (POUT_W),
      .DROP  (POUT_DROP),
      .SIGNED(1'b1)
  ) u_pout (
      .clk      (clk),
      .rst_n    (rst_n),
      .valid    (valid),
      .value    (pout),
      .shift    (shift),
      .clear    (clear),
      .average_q(average[POUT][POUT_W-1:0]),
      .peak_q   (peak[POUT][POUT_W-1:0]),
      .valley_q (valley[POUT][POUT_W-1:0])
  );

  assign average[VOUT][OUT_MAX_W-1:16] = '0;
  assign peak[VOUT][OUT_MAX_W-1:16]    = '0;
  assign valley[VOUT][OUT_MAX_W-1:16]  = '0;
  assign average[IOUT][OUT_MAX_W-1:16] = '0;
  assign peak[IOUT][OUT_MAX_W-1:16]    = '0;
  assign valley[IOUT][OUT_MAX_W-1:16]  = '0;

  // REFERENCE MODEL
  // Sums and extremes are kept as 64-bit integers, and every result is cut to its
  // field only when it is shown.
  longint sum              [READINGS];
  longint high             [READINGS];
  longint low              [READINGS];
  bit     empty            [READINGS];
  longint shown            [READINGS];  // average expected at the output
  longint due_value        [READINGS]                                              [$];
  longint due_edge         [       $];
  int     window_length;
  int     window_count;
  int     window_shift;
  longint edges = 0;
  int     seed = 1;
  int     windows_at       [      16] = '{default: 0};  // windows closed per shift
  int     out_of_field = 0;

  function automatic longint in_min(int index);
    return SIGNED[index] ? -(64'sd1 <<< (IN_W[index] - 1)) : 64'sd0;
  endfunction

  function automatic longint in_max(int index);
    return SIGNED[index] ? (64'sd1 <<< (IN_W[index] - 1)) - 1 : (64'sd1 <<< IN_W[index]) - 1;
  endfunction

  function automatic longint field(int index, longint value);
    return value & ((64'sd1 <<< OUT_W[index]) - 1);
  endfunction

  function automatic void model_reset();
    for (int i = 0; i < READINGS; i++) begin
      sum[i]   = 0;
      high[i]  = 0;
      low[i]   = 0;
      empty[i] = 1'b1;
      shown[i] = 0;
      due_value[i].delete();
    end
    due_edge.delete();
    window_length = 1;
    window_count  = 0;
    window_shift  = 0;
  endfunction

  function automatic void model_edge(logic valid_in, int shift_in, logic clear_in,
                                     longint value[READINGS]);
    longint average_full;
    edges++;

    // Results of windows that closed on the previous edge
    while (due_edge.size() != 0 && due_edge[0] == edges) begin
      void'(due_edge.pop_front());
      for (int i = 0; i < READINGS; i++) shown[i] = due_value[i].pop_front();
    end

    // Peak and valley, a reading with the clear being the first after it
    for (int i = 0; i < READINGS; i++) begin
      if (valid_in && (clear_in || empty[i])) begin
        high[i]  = value[i];
        low[i]   = value[i];
        empty[i] = 1'b0;
      end else if (clear_in) begin
        high[i]  = 0;
        low[i]   = 0;
        empty[i] = 1'b1;
      end else if (valid_in) begin
        if (value[i] > high[i]) high[i] = value[i];
        if (value[i] < low[i]) low[i] = value[i];
      end
    end

    // Block average, floor of the sum over 2^(n + drop)
    if (!valid_in) return;
    for (int i = 0; i < READINGS; i++) sum[i] += value[i];
    window_count++;
    if (window_count != window_length) return;
    due_edge.push_back(edges + 1);
    for (int i = 0; i < READINGS; i++) begin
      average_full = sum[i] >>> (window_shift + DROP[i]);
      if (average_full != (SIGNED[i] ? ((average_full <<< (64 - OUT_W[i])) >>> (64 - OUT_W[i]))
                                       : field(
              i, average_full
          )))
        out_of_field++;
      due_value[i].push_back(field(i, average_full));
      sum[i] = 0;
    end
    windows_at[window_shift]++;
    window_shift  = shift_in;
    window_length = 1 << shift_in;
    window_count  = 0;
  endfunction

  // STIMULUS
  function automatic longint reading_of(int index, kind_t kind);
    case (kind)
      ALL_HIGH: return in_max(index);
      ALL_LOW: return in_min(index);
      EXTREMES: return ($urandom_range(0, 1) == 1) ? in_max(index) : in_min(index);
      default:
      return in_min(
          index
      ) + longint'({$urandom(), $urandom()} % (in_max(
          index
      ) - in_min(
          index
      ) + 1));
    endcase
  endfunction

  // One cycle of stimulus and check
  task automatic step(logic valid_in, int shift_in, logic clear_in, kind_t kind);
    longint value[READINGS];
    for (int i = 0; i < READINGS; i++) value[i] = valid_in ? reading_of(i, kind) : 0;
    valid <= valid_in;
    shift <= SHIFT_BITS'(shift_in);
    clear <= clear_in;
    vout  <= DAC_W'(value[VOUT]);
    iout  <= cur_sum_t'(value[IOUT]);
    pout  <= product_t'(value[POUT]);
    @(posedge clk);
    model_edge(valid_in, shift_in, clear_in, value);
    @(negedge clk);
    for (int i = 0; i < READINGS; i++) begin
      if (longint'(average[i]) != shown[i])
        tb_error($sformatf(
                 "edge %0d, reading %0d: average %h, expected %h", edges, i, average[i], shown[i]));
      if (longint'(peak[i]) != field(i, high[i] >>> DROP[i]))
        tb_error($sformatf(
                 "edge %0d, reading %0d: peak %h, expected %h",
                 edges,
                 i,
                 peak[i],
                 field(
                     i, high[i] >>> DROP[i]
                 )
                 ));
      if (longint'(valley[i]) != field(i, low[i] >>> DROP[i]))
        tb_error($sformatf(
                 "edge %0d, reading %0d: valley %h, expected %h",
                 edges,
                 i,
                 valley[i],
                 field(
                     i, low[i] >>> DROP[i]
                 )
                 ));
    end
  endtask

  // Readings until the running window and the next one have closed. The shift for the
  // window after is given in the last reading of the running one.
  task automatic windows(int shift_next, int count, kind_t kind, int max_gap);
    int closed;
    closed = 0;
    while (closed < count) begin
      bit ends;
      ends = window_count + 1 == window_length;
      step(1'b1, ends ? shift_next : $urandom_range(0, 15), 1'b0, kind);
      if (ends) closed++;
      repeat ($urandom_range(0, max_gap)) step(1'b0, $urandom_range(0, 15), 1'b0, kind);
    end
  endtask

  // SEQUENCE
  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    valid = 1'b0;
    shift = '0;
    clear = 1'b0;
    vout  = '0;
    iout  = '0;
    pout  = '0;
    model_reset();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Short windows with shift changes and clears
    for (int n = 0; n < LONG_SHIFT_FIRST; n++) windows(n, 4, RANDOM, 2);
    windows(1, 1, RANDOM, 0);
    repeat (2000) step(1'b1, $urandom_range(0, 3), $urandom_range(0, 40) == 0, EXTREMES);

    // Long windows at full scale, back to back and at the multiplier rate
    for (int n = LONG_SHIFT_FIRST; n <= SHIFT_LONGEST; n++) begin
      windows(n, 1, RANDOM, 0);
      windows(n, LONG_WINDOWS, ALL_HIGH, 0);
      windows(n, LONG_WINDOWS, ALL_LOW, 0);
      windows(n, 1, EXTREMES, 7);
      windows(n, 1, RANDOM, 0);
    end

    // Down from the longest window, changing in mid-window
    windows(2, 2, ALL_HIGH, 0);
    windows(0, 3, ALL_LOW, 0);
    repeat (4) step(1'b0, 0, 1'b0, RANDOM);

    for (int n = 0; n < 16; n++) $display("shift %2d: %0d windows", n, windows_at[n]);
    for (int n = LONG_SHIFT_FIRST; n <= SHIFT_LONGEST; n++)
    if (windows_at[n] < 2 * LONG_WINDOWS + 2)
      tb_error($sformatf("only %0d windows closed at shift %0d", windows_at[n], n));
    if (out_of_field != 0) tb_error($sformatf("%0d averages outside their field", out_of_field));
    tb_finish();
  end

endmodule
