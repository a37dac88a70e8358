// Fast-VID port: frame receiver, command decode, response and alert.
module vgv_host_fvid
  import vgv_pkg::*;
#(
    parameter bit RAIL1_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // PINS
    input  logic fvid_clk,
    input  logic fvid_data_in,
    output logic fvid_data_oe,
    output logic fvid_alert_oe,

    // SETTINGS AND RAIL STATUS
    input logic [         15:0]       timeout,
    input logic [NUM_RAILS-1:0]       rail_enable,  // CTRL.ENABLE
    input logic [NUM_RAILS-1:0][10:0] status,
    input logic [NUM_RAILS-1:0][ 3:0] fault_cause,
    input logic [NUM_RAILS-1:0][15:0] vout,
    input logic [NUM_RAILS-1:0][15:0] iout,
    input dac_t [NUM_RAILS-1:0]       dac,
    input dac_t [NUM_RAILS-1:0]       vref,
    input logic [NUM_RAILS-1:0]       settled,
    input logic                       log_valid,

    // REQUESTS
    output logic [NUM_RAILS-1:0] vid_valid,    // strobe
    output dac_t [NUM_RAILS-1:0] vid_target,
    output logic [NUM_RAILS-1:0] vid_fast,
    output logic [NUM_RAILS-1:0] power_valid,  // strobe
    output logic                 power_on,
    output logic [         15:0] frames,
    output logic [         15:0] errors
);

  localparam int unsigned REQUEST_BITS = FVID_REQUEST_EDGES - 1;  // after the start bit
  localparam int unsigned RESPONSE_BITS = 2 + FVID_PAYLOAD_W + 1;
  localparam int unsigned EDGE_W = $clog2(FVID_FRAME_EDGES);
  localparam int unsigned LAST_EDGE = FVID_FRAME_EDGES - 1;
  localparam int unsigned FILTER_W = $clog2(FVID_FILTER_CYCLES);
  localparam logic [1:0] IDLE_LEVELS = 2'b01;  // {clock, data}

  logic       [               1:0] pins_sync;  // {clock, data}
  logic       [               1:0] filtered_q;
  logic       [      FILTER_W-1:0] filter_count_q                              [2];
  logic                            clk_prev_q;
  logic                            busy_q;
  logic       [        EDGE_W-1:0] edge_q;  // number of the next rising edge
  logic       [  REQUEST_BITS-2:0] shift_q;
  logic       [ RESPONSE_BITS-1:0] response_q;
  logic                            data_oe_q;
  logic       [              15:0] idle_q;  // cycles since the last clock edge
  logic                            alert_q;
  logic       [     NUM_RAILS-1:0] vid_valid_q;
  dac_t       [     NUM_RAILS-1:0] vid_target_q;
  logic       [     NUM_RAILS-1:0] vid_fast_q;
  logic       [     NUM_RAILS-1:0] power_valid_q;
  logic                            power_on_q;
  logic       [              15:0] frames_q;
  logic       [              15:0] errors_q;

  logic                            clk_now;
  logic                            data_now;
  logic                            rise;
  logic                            fall;
  logic       [  REQUEST_BITS-1:0] request;
  logic       [               1:0] rail_field;
  fvid_cmd_e                       cmd;
  logic       [FVID_PAYLOAD_W-1:0] payload;
  logic                            rail_index;
  logic                            rail_known;
  logic                            cmd_known;
  logic                            set_target;
  fvid_code_e                      code;
  logic       [FVID_PAYLOAD_W-1:0] read_data;
  logic                            frame_end;
  logic                            ack;
  logic                            alert_clear;
  logic                            timed_out;
  logic                            unused;

  // SYNCHRONIZER AND GLITCH FILTERS
  vgv_sync #(
      .WIDTH      (2),
      .RESET_VALUE(IDLE_LEVELS)
  ) u_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in({fvid_clk, fvid_data_in}),
      .sync_out(pins_sync)
  );

  for (genvar w = 0; w < 2; w++) begin : g_filter
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        filtered_q[w]     <= IDLE_LEVELS[w];
        filter_count_q[w] <= '0;
      end else if (pins_sync[w] == filtered_q[w]) begin
        filter_count_q[w] <= '0;
      end else if (filter_count_q[w] == FILTER_W'(FVID_FILTER_CYCLES - 1)) begin
        filtered_q[w]     <= pins_sync[w];
        filter_count_q[w] <= '0;
      end else begin
        filter_count_q[w] <= filter_count_q[w] + 1'b1;
      end
    end
  end

  assign clk_now = filtered_q[1];
  assign data_now = filtered_q[0];
  assign rise = clk_now && !clk_prev_q;
  assign fall = !clk_now && clk_prev_q;

  // REQUEST DECODE AT EDGE 23
  assign request = {shift_q, data_now};
  assign rail_field = request[REQUEST_BITS-1-:2];
  assign cmd = fvid_cmd_e'(request[REQUEST_BITS-3-:4]);
  assign payload = request[FVID_PAYLOAD_W:1];
  assign rail_index = rail_field[0];
  assign rail_known = rail_field == 2'd0 || (RAIL1_EN && rail_field == 2'd1);
  assign cmd_known  = cmd inside {FVID_SET_TARGET, FVID_SET_TARGET_FAST, FVID_SET_POWER,
                                  FVID_READ_STATUS, FVID_READ_TELEMETRY, FVID_CLEAR_ALERT};
  assign set_target = cmd == FVID_SET_TARGET || cmd == FVID_SET_TARGET_FAST;
  assign frame_end = busy_q && rise && edge_q == EDGE_W'(FVID_REQUEST_EDGES - 1);

  always_comb begin
    if (^request) code = FVID_NACK;
    else if (!cmd_known || !rail_known) code = FVID_REJECT;
    else if (set_target && !rail_enable[rail_index]) code = FVID_REJECT;
    else code = FVID_ACK;
  end

  assign ack = frame_end && code == FVID_ACK;
  assign unused = ^payload[FVID_PAYLOAD_W-1:DAC_W];

  always_comb begin
    read_data = '0;
    if (code == FVID_ACK && cmd == FVID_READ_STATUS) begin
      read_data = {alert_q, fault_cause[rail_index], status[rail_index]};
    end else if (code == FVID_ACK && cmd == FVID_READ_TELEMETRY) begin
      unique case (payload[1:0])
        2'd0: read_data = vout[rail_index];
        2'd1: read_data = iout[rail_index];
        2'd2: read_data = 16'(dac[rail_index]);
        default: read_data = 16'(vref[rail_index]);
      endcase
    end
  end

  // FRAME
  assign timed_out = busy_q && idle_q == timeout;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clk_prev_q <= 1'b0;
      busy_q     <= 1'b0;
      edge_q     <= '0;
      shift_q    <= '0;
      response_q <= '0;
      data_oe_q  <= 1'b0;
      idle_q     <= '0;
    end else begin
      clk_prev_q <= clk_now;
      if (rise || fall) idle_q <= '0;
      else if (idle_q != '1) idle_q <= idle_q + 1'b1;

      if (timed_out) begin
        busy_q    <= 1'b0;
        data_oe_q <= 1'b0;
      end else if (!busy_q) begin
        if (rise && !data_now) begin
          busy_q <= 1'b1;
          edge_q <= EDGE_W'(1);
        end
      end else if (rise) begin
        edge_q <= edge_q + 1'b1;
        if (edge_q < EDGE_W'(FVID_REQUEST_EDGES - 1)) begin
          shift_q <= request[REQUEST_BITS-2:0];
        end else if (frame_end) begin
          response_q <= {code, read_data, ^{code, read_data}};
        end else if (edge_q == EDGE_W'(LAST_EDGE)) begin
          busy_q    <= 1'b0;
          data_oe_q <= 1'b0;
        end else begin
          // The bit for the next edge goes out just after this one.
          data_oe_q  <= !response_q[RESPONSE_BITS-1];
          response_q <= {response_q[RESPONSE_BITS-2:0], 1'b0};
        end
      end
    end
  end

  // COMMANDS
  assign alert_clear = ack && (cmd == FVID_READ_STATUS || cmd == FVID_CLEAR_ALERT);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vid_valid_q   <= '0;
      vid_target_q  <= '0;
      vid_fast_q    <= '0;
      power_valid_q <= '0;
      power_on_q    <= 1'b0;
      alert_q       <= 1'b0;
    end else begin
      vid_valid_q   <= '0;
      power_valid_q <= '0;
      if (ack && set_target) begin
        vid_valid_q[rail_index]  <= 1'b1;
        vid_target_q[rail_index] <= payload[DAC_W-1:0];
        vid_fast_q[rail_index]   <= cmd == FVID_SET_TARGET_FAST;
      end
      if (ack && cmd == FVID_SET_POWER) begin
        power_valid_q[rail_index] <= 1'b1;
        power_on_q <= payload[0];
      end
      alert_q <= (alert_q && !alert_clear) || |settled || log_valid;
    end
  end

  // COUNTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frames_q <= '0;
      errors_q <= '0;
    end else begin
      if (frame_end && frames_q != '1) frames_q <= frames_q + 1'b1;
      if (((frame_end && code != FVID_ACK) || timed_out) && errors_q != '1) begin
        errors_q <= errors_q + 1'b1;
      end
    end
  end

  assign fvid_data_oe  = data_oe_q;
  assign fvid_alert_oe = alert_q;
  assign vid_valid     = vid_valid_q;
  assign vid_target    = vid_target_q;
  assign vid_fast      = vid_fast_q;
  assign power_valid   = power_valid_q;
  assign power_on      = power_on_q;
  assign frames        = frames_q;
  assign errors        = errors_q;

endmodule
