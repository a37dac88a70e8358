// Pin-level data hold of the I2C target after each falling edge of SCL.
module vgv_i2c_hold_monitor
  import vgv_tb_pkg::*;
#(
    parameter bit ENABLE = 1'b1
) (
    input logic        clk,
    input logic        rst_n,
    input logic        scl,
    input logic        sda,     // wire level, low while either side pulls it
    input logic        sda_oe,
    input logic [15:0] timeout  // I2C_CFG.TIMEOUT in force
);

  // Data hold of UM10204 and SMBus, and data valid of Fast-mode Plus
  localparam real HOLD_MIN_NS = 300.0;
  localparam real HOLD_MAX_NS = 450.0;

  // Bus timeout as Interface, I2C target gives it
  localparam int FILTER_CYCLES = 16;
  localparam int SEEN_CYCLES = 18;  // pin edge in cycle n, seen by the target in n+18
  localparam longint TIMEOUT_UNIT = 256;

  // RECORD
  longint checked = 0;
  longint reset_releases = 0;
  longint timeout_releases = 0;
  longint starts = 0;
  real    hold_min_ns = 0.0;
  real    hold_max_ns = 0.0;

  // Whole picoseconds, so that a change and the edge that made it compare equal
  function automatic longint now_ps();
    return longint'($realtime / 1ps);
  endfunction

  // SCL AT THE PINS
  // Starts count from the first reset, because sda_oe of a random initial
  // state can pull SDA before it.
  bit     reset_seen = 1'b0;
  longint fall_ps = -1;

  always @(negedge scl) fall_ps = now_ps();

  always @(negedge sda) if (reset_seen && scl === 1'b1) starts++;

  // TARGET VIEW OF SCL AND ITS BUS TIMEOUT
  // Pin samples pass a filter of 16 equal samples, and the target sees a level
  // 18 cycles after the cycle of its first sample. Reset returns the view to
  // the idle bus and drops the sample of the reset edge.
  longint cycle = 0;
  longint reset_edge_ps = -1;
  longint timeout_edge_ps = -1;
  bit     filtered;
  int     run;
  longint run_start;
  bit     seen;
  bit     change_due;
  bit     change_level;
  longint change_cycle;
  longint low_count;
  bit     expired;

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      reset_seen = 1'b1;
      reset_edge_ps = now_ps();
      filtered = 1'b1;
      run = 0;
      seen = 1'b1;
      change_due = 1'b0;
      low_count = 0;
      expired = 1'b0;
    end else if (reset_seen) begin
      automatic bit taken;
      if (change_due && cycle == change_cycle) begin
        seen = change_level;
        change_due = 1'b0;
      end

      taken = !seen && !expired && timeout != '0 && low_count >= TIMEOUT_UNIT * longint'(timeout);
      if (taken) timeout_edge_ps = now_ps();
      if (seen) begin
        low_count = 0;
        expired   = 1'b0;
      end else begin
        low_count++;
        if (taken) expired = 1'b1;
      end

      if (scl == filtered) begin
        run = 0;
      end else begin
        if (run == 0) run_start = cycle;
        run++;
        if (run == FILTER_CYCLES) begin
          filtered = scl;
          run = 0;
          change_due = 1'b1;
          change_level = scl;
          change_cycle = run_start + SEEN_CYCLES;
        end
      end
    end
  end

  // HOLD AT EACH CHANGE OF SDA_OE
  // A release by reset or by the bus timeout happens at the rising edge that
  // takes it, which the block above has already marked.
  always @(sda_oe) begin
    automatic longint now = now_ps();
    automatic real held_ns = real'(now - fall_ps) / 1000.0;
    if (ENABLE && reset_seen) begin
      if (!sda_oe && now == reset_edge_ps) begin
        reset_releases++;
      end else if (!sda_oe && now == timeout_edge_ps) begin
        timeout_releases++;
      end else begin
        checked++;
        if (checked == 1 || held_ns < hold_min_ns) hold_min_ns = held_ns;
        if (checked == 1 || held_ns > hold_max_ns) hold_max_ns = held_ns;
        if (scl !== 1'b0)
          tb_error($sformatf("I2C hold: sda_oe went to %b while SCL is high", sda_oe));
        else if (fall_ps < 0 || held_ns < HOLD_MIN_NS || held_ns > HOLD_MAX_NS)
          tb_error($sformatf(
                   "I2C hold: sda_oe went to %b %.1f ns after the fall of SCL, allowed %.0f to %.0f ns",
                   sda_oe,
                   held_ns,
                   HOLD_MIN_NS,
                   HOLD_MAX_NS
                   ));
      end
    end
  end

  // REPORT
  function automatic void report();
    if (!ENABLE) return;
    $display(
        "I2C hold: %0d sda_oe changes checked, hold %.1f to %.1f ns, %0d releases by reset, %0d by the bus timeout, %0d starts",
        checked, hold_min_ns, hold_max_ns, reset_releases, timeout_releases, starts);
    if (starts != 0 && checked == 0) tb_error("I2C hold: traffic on the bus, but no sda_oe change");
  endfunction

endmodule
