module vgv_err_adc_model
  import vgv_pkg::*;
  import vgv_tb_pkg::*;
(
    input  logic                 clk,
    input  dac_t [NUM_RAILS-1:0] dac_code,
    input  real                  vout     [NUM_RAILS],
    output logic [NUM_RAILS-1:0] err_valid,
    output err_t [NUM_RAILS-1:0] err_data
);

  // KNOBS PER RAIL
  bit enable[NUM_RAILS] = '{default: 1'b1};
  int sample_period[NUM_RAILS] = '{default: SAMPLE_DIV};  // cycles, nominally 8
  int sample_phase[NUM_RAILS] = '{0, 3};  // cycle offset within the period
  int drop_samples[NUM_RAILS] = '{default: 0};  // samples to lose from now on
  real offset_mv[NUM_RAILS] = '{default: 0.0};  // converter offset added to every sample

  // RECORD
  longint cycle = 0;
  longint sample_count[NUM_RAILS] = '{default: 0};
  longint dropped_count[NUM_RAILS] = '{default: 0};
  longint last_sample_cycle[NUM_RAILS] = '{default: -1};  // cycle with err_valid at the port
  int last_error[NUM_RAILS] = '{default: 0};

  initial begin
    err_valid = '0;
    err_data  = '0;
  end

  function automatic real dac_volts(int rail);
    return real'(dac_code[rail]) * 0.5e-3;
  endfunction

  // Rounded error in mV at this instant, saturated to the 9-bit range
  function automatic int error_code(int rail);
    real millivolts = (dac_volts(rail) - vout[rail]) * 1000.0 + offset_mv[rail];
    return saturate(round_to_int(millivolts), -256, 255);
  endfunction

  always @(posedge clk) begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      automatic
      bit
      due = enable[r] && (sample_period[r] > 0)
          && ((cycle % longint'(sample_period[r])) == longint'(sample_phase[r]));
      if (due && drop_samples[r] > 0) begin
        drop_samples[r]--;
        dropped_count[r]++;
        due = 1'b0;
      end
      if (due) begin
        last_error[r] = error_code(r);
        err_data[r]  <= err_t'(last_error[r]);
        err_valid[r] <= 1'b1;
        sample_count[r]++;
        last_sample_cycle[r] = cycle + 1;
      end else begin
        err_valid[r] <= 1'b0;
        err_data[r]  <= err_t'($urandom);
      end
    end
    cycle++;
  end

endmodule
