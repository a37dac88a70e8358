package vgv_tb_pkg;

  // CLOCK
  localparam real CLK_PERIOD_S = 3.125e-9;
  localparam real FINE_STEP_S = CLK_PERIOD_S / 32.0;
  localparam real CYCLES_PER_US = 320.0;

  // ERROR BOOKKEEPING
  int unsigned error_count = 0;
  int unsigned error_print_limit = 30;

  function automatic void tb_error(string message);
    error_count++;
    if (error_count <= error_print_limit) $display("ERROR %0t: %s", $time, message);
    if (error_count == error_print_limit + 1) $display("ERROR further errors not printed");
  endfunction

  function automatic void tb_note(string message);
    $display("NOTE %0t: %s", $time, message);
  endfunction

  // End of run. A non-zero count ends the simulation through $fatal.
  function automatic void tb_finish();
    if (error_count == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("%0d errors", error_count);
      $display("TEST FAILED");
      $fatal(1);
    end
  endfunction

  // Configuration of one rail as the edge checker models it
  typedef struct {
    vgv_pkg::pwm_cfg_t   pwm;
    vgv_pkg::comp_cfg_t  limits;
    vgv_pkg::coef_bank_t bank[2];
    bit                  bank_sel;
    int                  err_offset;
  } rail_cfg_t;

  function automatic int round_to_int(real value);
    return (value >= 0.0) ? int'($floor(value + 0.5)) : -int'($floor(-value + 0.5));
  endfunction

  function automatic int saturate(int value, int low, int high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

endpackage
