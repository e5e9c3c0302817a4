// APB4 requester

module gx_tb_apb
  import gx_check_pkg::*;
  import gx_tb_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    output logic [15:0] paddr,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr
);

  localparam int unsigned TIMEOUT = 64;


  int unsigned transfers;
  int unsigned wait_states;
  bit busy;
  longint unsigned cycles_out_of_reset;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycles_out_of_reset <= 0;
    else cycles_out_of_reset <= cycles_out_of_reset + 1;
  end

  // Drive idle until a transfer starts
  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

  // One transfer, setup phase then access phase, with a bound on wait states
  task automatic perform(input logic [15:0] addr, input bit is_write, input logic [31:0] data,
                         input logic [3:0] strobe, output logic [31:0] read_data,
                         output logic error);
    int unsigned waited = 0;
    while (busy) @(posedge clk);
    busy = 1'b1;
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= is_write;
    paddr <= addr;
    pwdata <= is_write ? data : '0;
    pstrb <= is_write ? strobe : '0;
    pprot <= 3'b000;
    @(posedge clk);
    penable <= 1'b1;
    @(posedge clk);
    while (pready !== 1'b1 && waited < TIMEOUT) begin
      waited++;
      @(posedge clk);
    end
    read_data = prdata;
    error = pslverr;
    transfers++;
    wait_states += waited;
    if (waited >= TIMEOUT) begin
      fail($sformatf(
           "APB %s at %h: no pready in %0d cycles", is_write ? "write" : "read", addr, TIMEOUT));
      read_data = 'x;
      error = 1'b1;
    end else if (waited > 0) begin
      fail($sformatf("APB %s at %h: %0d wait states", is_write ? "write" : "read", addr, waited));
    end
    if (pslverr !== 1'b0 && pslverr !== 1'b1) begin
      fail($sformatf("APB at %h: pslverr is %b", addr, pslverr));
    end
    busy = 1'b0;
  endtask

  // Run queued transfers one after another
  // A waiting transfer starts its setup phase in the cycle after the access
  // phase, with psel held. The bus goes idle only when no request waits,
  // because Verilator 5.052 did not keep the order of two nonblocking
  // assignments to psel in one time step, and psel stayed low.
  initial begin
    apb_request_t request;
    logic [31:0] data;
    logic error;
    forever begin
      while (apb_requests.size() == 0) @(posedge clk);
      request = apb_requests.pop_front();
      perform(request.addr, request.is_write, request.data, request.strobe, data, error);
      apb_result_data[apb_completed]  = data;
      apb_result_error[apb_completed] = error;
      apb_completed++;
      if (apb_requests.size() == 0) begin
        psel <= 1'b0;
        penable <= 1'b0;
        pwrite <= 1'b0;
      end
    end
  end

  // Hold a transfer across the end of reset, so its access phase meets the first cycle
  task automatic hold_through_reset(input logic [15:0] addr);
    busy = 1'b1;
    psel = 1'b1;
    penable = 1'b1;
    pwrite = 1'b0;
    paddr = addr;
    pstrb = '0;
  endtask

  task automatic finish_held(output logic [31:0] data, output logic error,
                             output int unsigned waited);
    waited = 0;
    @(posedge clk);
    while (pready !== 1'b1 && waited < TIMEOUT) begin
      waited++;
      @(posedge clk);
    end
    data  = prdata;
    error = pslverr;
    psel <= 1'b0;
    penable <= 1'b0;
    busy = 1'b0;
  endtask

  // pready stays low in reset
  always @(posedge clk) begin
    if (!rst_n && pready !== 1'b0) fail($sformatf("pready is %b in reset", pready));
  end

endmodule
