// Time-stamped fault log, a FIFO that keeps the oldest entries.
module vgv_prot_log
  import vgv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       [NUM_RAILS-1:0] start,  // shutdown starts
    input fault_e     [NUM_RAILS-1:0] cause,
    input phase_idx_t [NUM_RAILS-1:0] phase,
    input logic                       pop,

    output log_entry_t                   head,
    output logic       [LOG_COUNT_W-1:0] count,
    output logic       [           15:0] dropped,
    output logic                         written   // an entry became readable
);

  localparam int unsigned ADDR_W = $clog2(LOG_DEPTH);

  // ---------------------------------------------------------------------
  // TIME STAMP
  // ---------------------------------------------------------------------
  logic [LOG_TIME_W-1:0] time_q;

  always_ff @(posedge clk) begin
    if (!rst_n) time_q <= '0;
    else time_q <= time_q + 1'b1;
  end

  // ---------------------------------------------------------------------
  // ONE PENDING ENTRY PER RAIL
  // ---------------------------------------------------------------------
  // Starts of one rail are at least one off time apart, so one slot per rail
  // is enough. Rail 0 is written first when both are waiting.
  logic       [NUM_RAILS-1:0] pend_q;
  log_entry_t [NUM_RAILS-1:0] pend_entry_q;
  logic                       pick;  // rail written this cycle
  logic                       any_pend;

  assign any_pend = |pend_q;
  assign pick = !pend_q[0];

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_pend
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pend_q[r] <= 1'b0;
      end else if (start[r]) begin
        pend_q[r] <= 1'b1;
      end else if (pend_q[r] && (pick == 1'(r))) begin
        pend_q[r] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (start[r]) begin
        pend_entry_q[r] <= '{
            time_stamp: time_q,
            reserved: '0,
            rail: 1'(r),
            phase: phase[r],
            cause: cause[r]
        };
      end
    end
  end

  // ---------------------------------------------------------------------
  // POINTERS
  // ---------------------------------------------------------------------
  logic       [     ADDR_W-1:0] wr_ptr_q;
  logic       [     ADDR_W-1:0] rd_ptr_q;
  logic       [LOG_COUNT_W-1:0] fill_q;  // entries stored, including one not yet readable
  logic                         written_q;
  logic                         valid_q;
  logic       [           15:0] dropped_q;
  logic                         full;
  logic                         write;
  logic                         pop_ok;
  logic       [     ADDR_W-1:0] rd_addr;
  log_entry_t                   rd_data;

  assign full = (fill_q == LOG_COUNT_W'(LOG_DEPTH));
  assign write = any_pend && !full;
  assign count = fill_q - LOG_COUNT_W'(written_q);
  assign pop_ok = pop && (count != '0);
  assign rd_addr = pop_ok ? rd_ptr_q + 1'b1 : rd_ptr_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_q  <= '0;
      rd_ptr_q  <= '0;
      fill_q    <= '0;
      written_q <= 1'b0;
      valid_q   <= 1'b0;
      dropped_q <= '0;
    end else begin
      if (write) wr_ptr_q <= wr_ptr_q + 1'b1;
      if (pop_ok) rd_ptr_q <= rd_ptr_q + 1'b1;
      fill_q    <= fill_q + LOG_COUNT_W'(write) - LOG_COUNT_W'(pop_ok);
      written_q <= write;
      valid_q   <= written_q;
      if (any_pend && full && (dropped_q != '1)) dropped_q <= dropped_q + 1'b1;
    end
  end

  // STORAGE
  vgv_mem_1r1w #(
      .WIDTH(LOG_W),
      .DEPTH(LOG_DEPTH)
  ) u_mem (
      .clk    (clk),
      .wr_en  (write),
      .wr_addr(wr_ptr_q),
      .wr_data(pend_entry_q[pick]),
      .rd_en  (1'b1),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  // The read register holds stale data while the log is empty.
  assign head    = (count != '0) ? rd_data : '0;
  assign dropped = dropped_q;
  assign written = valid_q;

endmodule
