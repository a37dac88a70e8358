// I2C target with CRC-8 packet check on the register file.
module vgv_host_i2c
  import vgv_pkg::*;
  import vgv_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // PINS
    input  logic scl,
    input  logic sda_in,
    output logic sda_oe,

    // SETTINGS AND STATUS
    input  logic [ 6:0] target_addr,
    input  logic [15:0] timeout,      // 256 cycles, 0 is off
    output logic        pec_error,    // strobe
    output logic [15:0] pec_errors,
    output logic        timed_out,    // strobe
    output logic [15:0] timeouts,

    // REGISTER FILE PORT
    output reg_req_t req,
    output logic     req_valid,
    input  logic     grant,
    input  word_t    rsp_rdata,
    input  logic     rsp_err
);

  localparam int unsigned FILTER_W = $clog2(I2C_FILTER_CYCLES);
  localparam int unsigned DATA_BYTES = 4;
  localparam int unsigned BYTE_ADDR = 0;  // byte index in the transaction
  localparam int unsigned BYTE_REG_LO = 2;
  localparam int unsigned BYTE_DATA = 3;
  localparam int unsigned BYTE_PEC = BYTE_DATA + DATA_BYTES;
  localparam int unsigned ACK_SLOT = 8;
  localparam int unsigned LOW_COUNT_W = 16 + I2C_TIMEOUT_UNIT_W;
  localparam int unsigned SCL_SEEN = 2 + I2C_FILTER_CYCLES;  // pin edge to scl_now
  localparam int unsigned SDA_HOLD = 100;  // scl fall at the pin to the sda_oe change
  localparam int unsigned HOLD_LOAD = SDA_HOLD - SCL_SEEN - 2;  // less the count and load cycles
  localparam int unsigned HOLD_W = $clog2(HOLD_LOAD + 1);

  logic     [              1:0] pins_sync;
  logic     [              1:0] filtered_q;  // {scl, sda}
  logic     [     FILTER_W-1:0] filter_count_q                                           [2];
  logic     [I2C_SDA_DELAY-1:0] sda_delay_q;
  logic                         scl_prev_q;
  logic                         sda_prev_q;

  logic                         scl_now;
  logic                         sda_now;
  logic                         scl_rise;
  logic                         scl_fall;
  logic                         start;
  logic                         stop;

  logic                         active_q;  // addressed, following the bus
  logic                         transmit_q;  // target sends data bytes
  logic                         read_ready_q;  // register address taken, read may follow
  logic     [              3:0] bit_pos_q;  // next bit to be clocked, 8 is the ack slot
  logic     [              3:0] byte_idx_q;
  logic     [              6:0] shift_q;
  logic     [              7:0] crc_q;
  logic                         ack_q;  // acknowledge in the next ack slot
  logic     [             15:0] reg_addr_q;
  word_t                        data_q;
  logic     [              7:0] tx_q;
  logic                         sda_oe_q;
  logic                         sda_next_q;  // sda_oe value after the hold
  logic                         hold_q;  // sda_oe change waiting
  logic     [       HOLD_W-1:0] hold_count_q;
  logic                         pending_q;
  reg_req_t                     req_q;
  logic                         pec_error_q;
  logic     [             15:0] pec_errors_q;
  logic     [  LOW_COUNT_W-1:0] low_count_q;  // cycles of the present scl low period
  logic                         low_expired_q;  // timeout taken in this low period
  logic                         timed_out_q;
  logic     [             15:0] timeouts_q;

  logic     [              7:0] byte_in;
  logic                         bit_out;
  logic                         drive_next;
  logic     [              7:0] crc_next;
  logic                         byte_done;
  logic                         repeated;
  logic     [              1:0] next_byte;
  logic     [  LOW_COUNT_W-1:0] low_limit;
  logic                         bus_timeout;

  // SYNCHRONIZERS AND GLITCH FILTERS
  vgv_sync #(
      .WIDTH      (2),
      .RESET_VALUE(2'b11)
  ) u_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in({scl, sda_in}),
      .sync_out(pins_sync)
  );

  for (genvar w = 0; w < 2; w++) begin : g_filter
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        filtered_q[w]     <= 1'b1;
        filter_count_q[w] <= '0;
      end else if (pins_sync[w] == filtered_q[w]) begin
        filter_count_q[w] <= '0;
      end else if (filter_count_q[w] == FILTER_W'(I2C_FILTER_CYCLES - 1)) begin
        filtered_q[w]     <= pins_sync[w];
        filter_count_q[w] <= '0;
      end else begin
        filter_count_q[w] <= filter_count_q[w] + 1'b1;
      end
    end
  end

  // BUS CONDITIONS
  // sda runs a few cycles behind scl, so a data change just after a falling
  // edge of scl is never taken for a start or stop.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sda_delay_q <= '1;
      scl_prev_q  <= 1'b1;
      sda_prev_q  <= 1'b1;
    end else begin
      sda_delay_q <= {sda_delay_q[I2C_SDA_DELAY-2:0], filtered_q[0]};
      scl_prev_q  <= scl_now;
      sda_prev_q  <= sda_now;
    end
  end

  assign scl_now     = filtered_q[1];
  assign sda_now     = sda_delay_q[I2C_SDA_DELAY-1];
  assign scl_rise    = scl_now && !scl_prev_q;
  assign scl_fall    = !scl_now && scl_prev_q;
  assign start       = scl_now && scl_prev_q && sda_prev_q && !sda_now;
  assign stop        = scl_now && scl_prev_q && !sda_prev_q && sda_now;

  // BUS TIMEOUT
  assign low_limit   = {timeout, I2C_TIMEOUT_UNIT_W'(0)};
  assign bus_timeout = !scl_now && !low_expired_q && timeout != '0 && low_count_q >= low_limit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low_count_q   <= '0;
      low_expired_q <= 1'b0;
      timed_out_q   <= 1'b0;
      timeouts_q    <= '0;
    end else begin
      if (scl_now) begin
        low_count_q   <= '0;
        low_expired_q <= 1'b0;
      end else begin
        if (low_count_q != '1) low_count_q <= low_count_q + 1'b1;
        if (bus_timeout) low_expired_q <= 1'b1;
      end

      timed_out_q <= bus_timeout;
      if (timed_out_q && timeouts_q != '1) timeouts_q <= timeouts_q + 1'b1;
    end
  end

  // BIT LEVEL
  assign byte_in   = {shift_q, sda_now};
  assign next_byte = byte_idx_q[1:0] + 2'd1;  // data byte 3 is D0
  assign bit_out   = tx_q[3'(7-bit_pos_q)];
  assign crc_next  = crc8_byte(crc_q, transmit_q ? tx_q : byte_in);
  assign byte_done = scl_rise && bit_pos_q == 4'd7;
  assign repeated  = active_q && !transmit_q && byte_idx_q == 4'(BYTE_DATA) && bit_pos_q <= 4'd1;

  always_comb begin
    if (!active_q) drive_next = 1'b0;
    else if (bit_pos_q == 4'(ACK_SLOT)) drive_next = !transmit_q && ack_q;
    else drive_next = transmit_q && !bit_out;
  end

  // TRANSACTION
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q     <= 1'b0;
      transmit_q   <= 1'b0;
      read_ready_q <= 1'b0;
      bit_pos_q    <= '0;
      byte_idx_q   <= '0;
      shift_q      <= '0;
      crc_q        <= '0;
      ack_q        <= 1'b0;
      reg_addr_q   <= '0;
      data_q       <= '0;
      tx_q         <= '0;
      pending_q    <= 1'b0;
      req_q        <= '0;
      pec_error_q  <= 1'b0;
    end else begin
      pec_error_q <= 1'b0;
      if (grant) begin
        pending_q <= 1'b0;
        ack_q     <= !rsp_err;
        if (!req_q.write) data_q <= rsp_rdata;
      end

      // A timeout leaves the target idle as a stop does. scl is low then, so
      // no start, stop or bit can meet it.
      if (bus_timeout) begin
        active_q     <= 1'b0;
        transmit_q   <= 1'b0;
        read_ready_q <= 1'b0;
        bit_pos_q    <= '0;
        byte_idx_q   <= '0;
      end else if (stop) begin
        active_q     <= 1'b0;
        read_ready_q <= 1'b0;
      end else if (start) begin
        // A repeated start right after the register address keeps the CRC,
        // because the PEC of a read covers the whole transaction. The rising
        // edge of scl before the repeated start clocks one bit, which the
        // start then drops.
        read_ready_q <= repeated;
        if (!repeated) crc_q <= '0;
        active_q   <= 1'b1;
        transmit_q <= 1'b0;
        bit_pos_q  <= '0;
        byte_idx_q <= '0;
      end else if (active_q && scl_rise) begin
        if (bit_pos_q != 4'(ACK_SLOT)) begin
          bit_pos_q <= bit_pos_q + 1'b1;
          if (byte_done) crc_q <= crc_next;
          if (!transmit_q) shift_q <= byte_in[6:0];
        end else begin
          bit_pos_q <= '0;
          if (transmit_q) begin
            // Master acknowledge of a byte sent by the target
            if (sda_now || byte_idx_q == 4'(DATA_BYTES)) begin
              active_q <= 1'b0;
            end else begin
              byte_idx_q <= byte_idx_q + 1'b1;
              tx_q <= byte_idx_q == 4'(DATA_BYTES - 1) ? crc_q : data_q[{next_byte, 3'b000}+:8];
            end
          end else if (!ack_q) begin
            active_q <= 1'b0;
          end else if (byte_idx_q == 4'(BYTE_ADDR) && shift_q[0]) begin
            transmit_q <= 1'b1;
            byte_idx_q <= '0;
            tx_q       <= data_q[7:0];
          end else begin
            byte_idx_q <= byte_idx_q + 1'b1;
          end
        end

        // Receive decisions at the last bit of a byte
        if (byte_done && !transmit_q) begin
          ack_q <= 1'b1;
          unique case (byte_idx_q)
            4'(BYTE_ADDR): begin
              if (byte_in[7:1] != target_addr) begin
                active_q <= 1'b0;
              end else if (byte_in[0]) begin
                ack_q <= 1'b0;
                if (read_ready_q) begin
                  pending_q <= 1'b1;
                  req_q <= i2c_decode(1'b0, reg_addr_q, '0);
                end
              end
            end
            4'd1: reg_addr_q[15:8] <= byte_in;
            4'(BYTE_REG_LO): reg_addr_q[7:0] <= byte_in;
            4'd3, 4'd4, 4'd5, 4'd6: data_q[{next_byte, 3'b000}+:8] <= byte_in;
            4'(BYTE_PEC): begin
              ack_q <= 1'b0;
              if (crc_next == '0) begin
                pending_q <= 1'b1;
                req_q <= i2c_decode(1'b1, reg_addr_q, data_q);
              end else begin
                pec_error_q <= 1'b1;
              end
            end
            default: ack_q <= 1'b0;
          endcase
        end
      end
    end
  end

  // DATA HOLD
  // sda_oe changes SDA_HOLD cycles after the scl fall at the pin, for the 300 ns
  // data hold of I2C and SMBus. A change not due before scl is seen high again
  // is dropped, and a start or stop leaves sda_oe alone, so that sda_oe never
  // moves while scl is high.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sda_oe_q     <= 1'b0;
      sda_next_q   <= 1'b0;
      hold_q       <= 1'b0;
      hold_count_q <= '0;
    end else if (bus_timeout) begin
      sda_oe_q <= 1'b0;
      hold_q   <= 1'b0;
    end else if (scl_fall) begin
      sda_next_q   <= drive_next;
      hold_q       <= 1'b1;
      hold_count_q <= HOLD_W'(HOLD_LOAD);
    end else if (scl_now) begin
      hold_q <= 1'b0;
    end else if (hold_q) begin
      hold_count_q <= hold_count_q - 1'b1;
      if (hold_count_q == '0) begin
        sda_oe_q <= sda_next_q;
        hold_q   <= 1'b0;
      end
    end
  end

  // PEC ERROR COUNT
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pec_errors_q <= '0;
    end else if (pec_error_q && pec_errors_q != '1) begin
      pec_errors_q <= pec_errors_q + 1'b1;
    end
  end

  assign sda_oe     = sda_oe_q;
  assign req        = req_q;
  assign req_valid  = pending_q;
  assign pec_error  = pec_error_q;
  assign pec_errors = pec_errors_q;
  assign timed_out  = timed_out_q;
  assign timeouts   = timeouts_q;

  // CRC-8, x^8+x^2+x+1, one byte, most significant bit first
  function automatic logic [7:0] crc8_byte(logic [7:0] crc, logic [7:0] data);
    logic [7:0] c;
    c = crc;
    for (int b = 7; b >= 0; b--) begin
      c = {c[6:0], 1'b0} ^ ((c[7] ^ data[b]) ? 8'h07 : 8'h00);
    end
    return c;
  endfunction

  // Register address bits 15:12 lie outside the map. The block selects are
  // cleared as well, because the blocks write on their select and word alone.
  function automatic reg_req_t i2c_decode(logic write, logic [15:0] addr, word_t wdata);
    reg_req_t r;
    r = reg_decode(write, addr[11:0], wdata, 4'hF);
    if (addr[15:12] != '0) begin
      r.mapped = 1'b0;
      r.glb    = 1'b0;
      r.rail   = '0;
      r.phase  = 1'b0;
    end
    return r;
  endfunction

endmodule
