module tb_apb;
  import vgv_tb_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always begin
    #1562ps clk = 1'b1;
    #1563ps clk = 1'b0;
  end

  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready = 1'b0;
  logic [31:0] prdata = '0;
  logic pslverr = 1'b0;

  vgv_apb_bfm apb (
      .clk,
      .rst_n,
      .psel,
      .penable,
      .pwrite,
      .paddr,
      .pwdata,
      .pstrb,
      .pprot,
      .pready,
      .prdata,
      .pslverr
  );

  // TRIVIAL RESPONDER
  // Four registers at 0x000 to 0x00C with byte strobes, random wait states,
  // an error above them and a read-only register at 0x00C.
  logic [31:0] registers[4] = '{default: '0};
  int waits = 0;
  int setup_without_access = 0;

  always @(posedge clk) begin
    pready  <= 1'b0;
    pslverr <= 1'b0;
    if (psel && !penable) waits = $urandom_range(0, 3);
    if (psel && penable && !pready) begin
      if (waits > 0) waits--;
      else begin
        automatic int index = int'(paddr[3:2]);
        automatic bit refused = (paddr >= 12'h010) || (pwrite && index == 3);
        pready  <= 1'b1;
        pslverr <= refused;
        prdata  <= (refused || pwrite) ? 32'h0 : registers[index];
        if (pwrite && !refused)
          for (int b = 0; b < 4; b++) if (pstrb[b]) registers[index][8*b+:8] <= pwdata[8*b+:8];
      end
    end
  end

  initial begin
    logic [31:0] data;
    bit error;
    registers[3] = 32'hFEED_0003;
    repeat (4) @(posedge clk);
    apb.write(12'h000, 32'h1122_3344);
    apb.write(12'h004, 32'h5566_7788);
    apb.write(12'h004, 32'hAAAA_AAAA, 4'b0100);
    apb.read_expect(12'h000, 32'h1122_3344);
    apb.read_expect(12'h004, 32'h55AA_7788);
    apb.read_expect(12'h00C, 32'hFEED_0003);
    apb.write_expect_error(12'h00C, 32'h0);
    apb.read_expect_error(12'h040);
    apb.idle_percent = 50;
    for (int k = 0; k < 200; k++) begin
      automatic logic [31:0] value = $urandom;
      apb.write(12'h008, value);
      apb.read_expect(12'h008, value);
    end

    // the BFM must report a refusal as an error when it expects success
    begin
      automatic int errors_before = error_count;
      apb.write_status(12'h080, 32'h1, error);
      if (!error) tb_error("refused write not reported by write_status");
      apb.read_status(12'h000, data, error);
      if (error || data != 32'h1122_3344) tb_error("read_status returned the wrong response");
      if (error_count != errors_before) tb_error("status tasks judged the response");
    end
    $display("APB BFM: %0d transfers, %0d error responses, %0d wait states", apb.transfers,
             apb.error_responses, apb.wait_states);
    if (apb.wait_states == 0) tb_error("responder never inserted a wait state");
    tb_finish();
  end

  initial begin
    repeat (20000) @(posedge clk);
    tb_error("watchdog expired");
    tb_finish();
  end

endmodule
