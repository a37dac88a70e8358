// Vin and temperature polling with offset and gain trim.
module vgv_afe_vt
  import vgv_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input afe_glb_cfg_t cfg,

    // VIN AND TEMPERATURE ADC
    output logic req_valid,
    input  logic req_ready,
    output logic req_chan,
    input  logic rsp_valid,
    input  logic rsp_chan,
    input  vt_t  rsp_data,

    // RESULTS
    output logic                   vin_valid,
    output vt_t                    vin,
    output logic                   temp_valid,
    output logic signed [VT_W-1:0] temp,
    output logic                   mismatch     // result discarded this cycle
);

  localparam int unsigned DIFF_W = VT_W + 2;
  localparam int unsigned GAIN_W = 12;
  localparam int unsigned PROD_W = DIFF_W + GAIN_W + 1;

  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [PROD_W-1:0] prod_t;

  // POLL TIMER
  logic [15:0] timer_q;
  logic        due;
  logic        next_chan_q;
  logic        wait_q;  // accepted, result outstanding
  logic        load;
  logic        rsp_valid_q;
  logic        rsp_chan_q;
  vt_t         rsp_data_q;
  logic        match;

  assign due  = (cfg.vt_interval != '0) && ({1'b0, timer_q} + 17'd1 >= {1'b0, cfg.vt_interval});
  assign load = due && !req_valid && !wait_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timer_q     <= '0;
      next_chan_q <= VT_CHAN_VIN;
      req_valid   <= 1'b0;
      req_chan    <= VT_CHAN_VIN;
      wait_q      <= 1'b0;
    end else begin
      if (due || cfg.vt_interval == '0) timer_q <= '0;
      else timer_q <= timer_q + 16'd1;

      if (load) begin
        req_valid   <= 1'b1;
        req_chan    <= next_chan_q;
        next_chan_q <= !next_chan_q;
      end else if (req_valid && req_ready) begin
        req_valid <= 1'b0;
      end

      if (req_valid && req_ready) wait_q <= 1'b1;
      else if (rsp_valid_q) wait_q <= 1'b0;
    end
  end

  // RESULT MATCH
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
      rsp_chan_q  <= 1'b0;
      rsp_data_q  <= '0;
    end else begin
      rsp_valid_q <= rsp_valid;
      rsp_chan_q  <= rsp_chan;
      rsp_data_q  <= rsp_data;
    end
  end

  // The request channel holds while the result is outstanding.
  assign match = rsp_valid_q && wait_q && (rsp_chan_q == req_chan);
  assign mismatch = rsp_valid_q && !match;

  // TRIM PIPELINE
  logic  diff_valid_q;
  logic  diff_chan_q;
  diff_t diff_q;
  logic  prod_valid_q;
  logic  prod_chan_q;
  prod_t prod_q;
  diff_t temp_q;
  prod_t vin_scaled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      diff_valid_q <= 1'b0;
      diff_chan_q  <= 1'b0;
      diff_q       <= '0;
    end else begin
      diff_valid_q <= match;
      diff_chan_q  <= rsp_chan_q;
      if (rsp_chan_q == VT_CHAN_VIN) begin
        diff_q <= $signed({2'b00, rsp_data_q}) - DIFF_W'(cfg.vin_offset);
      end else begin
        diff_q <= DIFF_W'($signed(rsp_data_q)) - DIFF_W'(cfg.temp_offset);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prod_valid_q <= 1'b0;
      prod_chan_q  <= 1'b0;
      prod_q       <= '0;
      temp_q       <= '0;
    end else begin
      prod_valid_q <= diff_valid_q;
      prod_chan_q  <= diff_chan_q;
      prod_q       <= diff_q * $signed({1'b0, cfg.vin_gain});
      temp_q       <= diff_q;
    end
  end

  assign vin_scaled = prod_q >>> 10;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vin_valid  <= 1'b0;
      vin        <= '0;
      temp_valid <= 1'b0;
      temp       <= '0;
    end else begin
      vin_valid  <= prod_valid_q && (prod_chan_q == VT_CHAN_VIN);
      temp_valid <= prod_valid_q && (prod_chan_q == VT_CHAN_TEMP);
      if (prod_valid_q && prod_chan_q == VT_CHAN_VIN) begin
        if (vin_scaled < 0) vin <= '0;
        else if (vin_scaled > prod_t'(2 ** VT_W - 1)) vin <= '1;
        else vin <= vin_scaled[VT_W-1:0];
      end
      if (prod_valid_q && prod_chan_q == VT_CHAN_TEMP) begin
        if (temp_q > diff_t'(2 ** (VT_W - 1) - 1)) temp <= {1'b0, {(VT_W - 1) {1'b1}}};
        else if (temp_q < -diff_t'(2 ** (VT_W - 1))) temp <= {1'b1, {(VT_W - 1) {1'b0}}};
        else temp <= temp_q[VT_W-1:0];
      end
    end
  end

endmodule
