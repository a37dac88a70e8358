// Formal harness of the APB target against a master that keeps the protocol.
module vgv_host_apb_formal
  import vgv_regs_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         psel,
    input logic         penable,
    input logic         pwrite,
    input logic  [11:0] paddr,
    input logic  [31:0] pwdata,
    input logic  [ 3:0] pstrb,
    input word_t        rsp_rdata,
    input logic         rsp_err
);

  logic            pready;
  logic     [31:0] prdata;
  logic            pslverr;
  reg_req_t        req;
  logic            req_valid;
  logic            owns_port;

  logic            started_q = 1'b0;
  logic            rst_n_q;
  logic            setup;
  logic            access;
  logic            setup_q;
  logic            access_q;
  logic            pready_q;
  logic            pwrite_q;
  logic     [11:0] paddr_q;
  logic     [31:0] pwdata_q;
  logic     [ 3:0] pstrb_q;
  logic            seen_q;  // setup of this transfer taken outside reset
  logic     [ 1:0] waits_q;  // access cycles of this transfer so far
  word_t           rdata_q;
  logic            err_q;
  logic            due;

  vgv_host_apb u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .psel     (psel),
      .penable  (penable),
      .pwrite   (pwrite),
      .paddr    (paddr),
      .pwdata   (pwdata),
      .pstrb    (pstrb),
      .pready   (pready),
      .prdata   (prdata),
      .pslverr  (pslverr),
      .req      (req),
      .req_valid(req_valid),
      .owns_port(owns_port),
      .rsp_rdata(rsp_rdata),
      .rsp_err  (rsp_err)
  );

  // ENVIRONMENT
  // The master follows APB4 outside reset. A transfer in flight at a reset
  // may be abandoned, so the hold rules start again once reset has ended.
  assign setup  = psel && !penable;
  assign access = psel && penable;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    rst_n_q   <= rst_n;
    setup_q   <= setup;
    access_q  <= access;
    pready_q  <= pready;
    pwrite_q  <= pwrite;
    paddr_q   <= paddr;
    pwdata_q  <= pwdata;
    pstrb_q   <= pstrb;
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
    if (started_q && rst_n && rst_n_q) begin
      if (setup_q || (access_q && !pready_q)) begin
        assume (access);
        assume ((pwrite == pwrite_q) && (paddr == paddr_q) && (pwdata == pwdata_q)
            && (pstrb == pstrb_q));
      end
      if (access) assume (setup_q || (access_q && !pready_q));
    end
  end

  // TRANSFER TRACKING
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_q  <= 1'b0;
      waits_q <= '0;
      rdata_q <= '0;
      err_q   <= 1'b0;
    end else begin
      if (setup) begin
        seen_q  <= 1'b1;
        waits_q <= '0;
      end else if (access && (waits_q != 2'd3)) begin
        waits_q <= waits_q + 1'b1;
      end
      if (access && (waits_q == '0)) begin
        rdata_q <= rsp_rdata;
        err_q   <= rsp_err;
      end
    end
  end

  assign due = rst_n && access && seen_q && (waits_q == 2'd1);

  // PROPERTIES
  always_comb begin
    if (started_q) begin
      p_no_ready_in_reset : assert (rst_n || !pready);
      p_one_wait : assert (pready == due);
      p_response : assert (!pready || ((prdata == rdata_q) && (pslverr == err_q)));
      p_one_request : assert (req_valid == (access && seen_q && (waits_q == '0)));
    end
  end

endmodule
