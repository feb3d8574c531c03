// APB master model

module lnd_apb_master_bfm #(
    parameter int AddrWidth  = 12,
    parameter int DataWidth  = 32,
    parameter int ReadyLimit = 64
) (
    input  logic                 clk,
    input  logic                 rst_n,
    output logic                 psel,
    output logic                 penable,
    output logic                 pwrite,
    output logic [AddrWidth-1:0] paddr,
    output logic [DataWidth-1:0] pwdata,
    input  logic [DataWidth-1:0] prdata,
    input  logic                 pready,
    input  logic                 pslverr
);

  // One request at a time, handed from the calling task to the driver
  bit req_pending = 1'b0;
  bit req_done = 1'b0;
  logic req_write;
  logic [AddrWidth-1:0] req_addr;
  logic [DataWidth-1:0] req_wdata;
  logic [DataWidth-1:0] rsp_rdata;
  logic rsp_slverr;
  bit busy = 1'b0;

  int errors = 0;
  int transfers = 0;
  int slverrs = 0;
  bit cfg_verbose = 0;
  longint cycle = 0;
  longint last_complete_cycle = -1;

  always @(posedge clk) cycle <= cycle + 1;

  // Driver: setup phase, then access phase until PREADY
  initial begin
    int waits;
    psel    <= 1'b0;
    penable <= 1'b0;
    pwrite  <= 1'b0;
    paddr   <= '0;
    pwdata  <= '0;
    forever begin
      @(posedge clk);
      if (!rst_n || !req_pending) begin
        psel    <= 1'b0;
        penable <= 1'b0;
        continue;
      end

      // Setup
      psel    <= 1'b1;
      penable <= 1'b0;
      pwrite  <= req_write;
      paddr   <= req_addr;
      pwdata  <= req_write ? req_wdata : '0;
      @(posedge clk);

      // Access
      penable <= 1'b1;
      waits = 0;
      do begin
        @(posedge clk);
        waits++;
      end while (!pready && waits < ReadyLimit && rst_n);
      if (!pready) begin
        errors++;
        $display("ERROR: apb: no PREADY within %0d cycles at address %h", ReadyLimit, req_addr);
      end
      rsp_rdata = prdata;
      rsp_slverr = pslverr;
      last_complete_cycle = cycle;
      psel    <= 1'b0;
      penable <= 1'b0;
      transfers++;
      if (pslverr) slverrs++;
      if (cfg_verbose) begin
        $display("apb: %s %h = %h%s", req_write ? "write" : "read ", req_addr,
                 req_write ? req_wdata : prdata, pslverr ? " PSLVERR" : "");
      end
      req_pending = 1'b0;
      req_done = 1'b1;
    end
  end

  // One transfer; returns at the edge that ends the access phase, whose cycle count is kept in
  // last_complete_cycle
  task automatic transfer(input logic write, input logic [AddrWidth-1:0] addr,
                          input logic [DataWidth-1:0] wdata, output logic [DataWidth-1:0] rdata,
                          output logic slverr);
    while (busy) @(posedge clk);
    busy = 1'b1;
    req_write = write;
    req_addr = addr;
    req_wdata = wdata;
    req_done = 1'b0;
    req_pending = 1'b1;
    while (!req_done) @(posedge clk);
    rdata  = rsp_rdata;
    slverr = rsp_slverr;
    busy   = 1'b0;
  endtask

  task automatic write(input logic [AddrWidth-1:0] addr, input logic [DataWidth-1:0] data,
                       output logic slverr);
    logic [DataWidth-1:0] unused;
    transfer(1'b1, addr, data, unused, slverr);
  endtask

  task automatic read(input logic [AddrWidth-1:0] addr, output logic [DataWidth-1:0] data,
                      output logic slverr);
    transfer(1'b0, addr, '0, data, slverr);
  endtask

endmodule
