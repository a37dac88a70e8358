module vgv_apb_bfm
  import vgv_tb_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [11:0] paddr,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic        pready,
    input  logic [31:0] prdata,
    input  logic        pslverr
);

  // KNOBS
  int timeout_cycles = 64;  // wait states before a transfer is called hung
  int idle_percent = 0;  // chance of an idle cycle before a transfer

  // RECORD
  int transfers = 0;
  int error_responses = 0;
  int wait_states = 0;
  bit busy = 1'b0;
  bit aborted = 1'b0;  // last transfer was cut by reset
  longint completion_ps = 0;  // rising edge that sampled PREADY high

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

  // One transfer, setup then access until PREADY. A reset abandons it.
  // Signals are driven at the falling edge and sampled at the rising edge,
  // and a call made at a falling edge starts its setup phase there.
  // The bus is driven by the one process below, so that the simulator does
  // not copy the timed body into every caller.
  bit          request = 1'b0;
  bit          request_write;
  logic [11:0] request_address;
  logic [31:0] request_data;
  logic [ 3:0] request_strobe;
  logic [31:0] response_data;
  bit          response_error;

  task automatic transfer(input bit write, input logic [11:0] address, input logic [31:0] data,
                          input logic [3:0] strobe, output logic [31:0] read_data,
                          output bit error);
    busy = 1'b1;
    aborted = 1'b0;
    request_write = write;
    request_address = address;
    request_data = data;
    request_strobe = strobe;
    request = 1'b1;
    wait (!request);
    read_data = response_data;
    error = response_error;
  endtask

  initial begin
    forever begin
      int waited;
      wait (request);
      waited = 0;
      // A caller that wakes at the falling-edge time can run before the clock
      // process does, so the clock level is checked too. Otherwise the setup
      // phase shrinks to nothing and the target never sees it.
      if (!at_falling_edge() || clk) @(negedge clk);
      if (idle_percent > 0 && $urandom_range(0, 99) < idle_percent) begin
        psel = 1'b0;
        penable = 1'b0;
        @(negedge clk);
      end
      psel = 1'b1;
      penable = 1'b0;
      pwrite = request_write;
      paddr = request_address;
      pwdata = request_write ? request_data : 32'($urandom);
      pstrb = request_write ? request_strobe : 4'b0000;
      pprot = 3'b000;
      @(negedge clk);
      penable = 1'b1;
      @(posedge clk);
      while (!pready && rst_n && waited < timeout_cycles) begin
        waited++;
        @(posedge clk);
      end
      completion_ps  = longint'($time / 1ps);
      response_data  = prdata;
      response_error = pslverr;
      if (!rst_n) begin
        aborted = 1'b1;
        response_error = 1'b0;
      end else if (!pready) begin
        tb_error($sformatf(
                 "APB %s at 0x%03x: no PREADY in %0d cycles",
                 request_write ? "write" : "read",
                 request_address,
                 timeout_cycles
                 ));
        response_error = 1'b1;
      end
      wait_states += waited;
      transfers++;
      if (response_error) error_responses++;
      @(negedge clk);
      psel = 1'b0;
      penable = 1'b0;
      pwdata = 32'($urandom);
      busy = 1'b0;
      request = 1'b0;
    end
  end

  // The clock falls at every multiple of the period.
  function automatic bit at_falling_edge();
    return ($time / 1ps) > 0 && (longint'($time / 1ps) % 3125) == 0;
  endfunction

  // ACCESS TASKS
  task automatic write(input logic [11:0] address, input logic [31:0] data,
                       input logic [3:0] strobe = 4'hf);
    logic [31:0] unused;
    bit error;
    transfer(1'b1, address, data, strobe, unused, error);
    if (error && !aborted)
      tb_error($sformatf("APB write 0x%08x to 0x%03x answered with an error", data, address));
  endtask

  task automatic read(input logic [11:0] address, output logic [31:0] data);
    bit error;
    transfer(1'b0, address, '0, 4'h0, data, error);
    if (error) tb_error($sformatf("APB read of 0x%03x answered with an error", address));
  endtask

  task automatic read_expect(input logic [11:0] address, input logic [31:0] expected,
                             input logic [31:0] mask = '1);
    logic [31:0] data;
    read(address, data);
    if ((data & mask) !== (expected & mask))
      tb_error($sformatf(
               "APB read of 0x%03x: 0x%08x, expected 0x%08x under mask 0x%08x",
               address,
               data,
               expected,
               mask
               ));
  endtask

  task automatic write_expect_error(input logic [11:0] address, input logic [31:0] data,
                                    input logic [3:0] strobe = 4'hf);
    logic [31:0] unused;
    bit error;
    transfer(1'b1, address, data, strobe, unused, error);
    if (!error) tb_error($sformatf("APB write 0x%08x to 0x%03x was not refused", data, address));
  endtask

  task automatic read_expect_error(input logic [11:0] address);
    logic [31:0] unused;
    bit error;
    transfer(1'b0, address, '0, 4'h0, unused, error);
    if (!error) tb_error($sformatf("APB read of 0x%03x was not refused", address));
  endtask

  // Raw access that reports the response instead of judging it
  task automatic write_status(input logic [11:0] address, input logic [31:0] data,
                              output bit error);
    logic [31:0] unused;
    transfer(1'b1, address, data, 4'hf, unused, error);
  endtask

  task automatic read_status(input logic [11:0] address, output logic [31:0] data,
                             output bit error);
    transfer(1'b0, address, '0, 4'h0, data, error);
  endtask

endmodule
