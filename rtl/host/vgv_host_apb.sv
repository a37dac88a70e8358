// APB4 target in front of the register file.
module vgv_host_apb
  import vgv_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [11:0] paddr,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    output logic        pready,
    output logic [31:0] prdata,
    output logic        pslverr,

    // REGISTER FILE PORT
    output reg_req_t req,
    output logic     req_valid,  // first access cycle
    output logic     owns_port,  // access cycle announced by the setup
    input  word_t    rsp_rdata,
    input  logic     rsp_err
);

  logic     setup;
  logic     waiting_q;  // setup seen, access not yet served
  logic     pready_q;
  word_t    prdata_q;
  logic     pslverr_q;
  reg_req_t req_q;

  // SETUP PHASE DECODE
  assign setup = psel && !penable;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_q     <= '0;
      waiting_q <= 1'b0;
    end else if (setup) begin
      req_q     <= reg_decode(pwrite, paddr, pwdata, pstrb);
      waiting_q <= 1'b1;
    end else if (req_valid) begin
      waiting_q <= 1'b0;
    end
  end

  assign req = req_q;
  assign req_valid = psel && penable && waiting_q;
  assign owns_port = waiting_q;

  // REGISTERED RESPONSE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pready_q  <= 1'b0;
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
    end else begin
      pready_q <= req_valid;
      if (req_valid) begin
        prdata_q  <= rsp_rdata;
        pslverr_q <= rsp_err;
      end
    end
  end

  // A response due in the first reset cycle is dropped, so no transfer
  // completes while the register file is in reset.
  assign pready  = pready_q && rst_n;
  assign prdata  = prdata_q;
  assign pslverr = pslverr_q;

endmodule
