// Reset from unknown state

`timescale 1ns / 1ps

module tb_gate_reset
  import lnd_pkg::*;
#(
    parameter int SetsPerSlice = 16,
    parameter int PowerUpCycles = 4,
    parameter int HoldCycles = 16,
    parameter int CheckFrom = 2,
    parameter int ReleaseCycles = SetsPerSlice + 100
);

  logic                                              clk;
  logic                                              rst_n;
  logic [              NumPorts-1:0]                 s_axi_awvalid;
  logic [              NumPorts-1:0]                 s_axi_awready;
  logic [              NumPorts-1:0][   IdWidth-1:0] s_axi_awid;
  logic [              NumPorts-1:0][ AddrWidth-1:0] s_axi_awaddr;
  logic [              NumPorts-1:0][           7:0] s_axi_awlen;
  logic [              NumPorts-1:0][           2:0] s_axi_awsize;
  logic [              NumPorts-1:0][           1:0] s_axi_awburst;
  logic [              NumPorts-1:0]                 s_axi_awlock;
  logic [              NumPorts-1:0][           3:0] s_axi_awcache;
  logic [              NumPorts-1:0][           2:0] s_axi_awprot;
  logic [              NumPorts-1:0][           3:0] s_axi_awqos;
  logic [              NumPorts-1:0][           3:0] s_axi_awregion;
  logic [              NumPorts-1:0][ UserWidth-1:0] s_axi_awuser;
  logic [              NumPorts-1:0]                 s_axi_wvalid;
  logic [              NumPorts-1:0]                 s_axi_wready;
  logic [              NumPorts-1:0][ DataWidth-1:0] s_axi_wdata;
  logic [              NumPorts-1:0][ StrbWidth-1:0] s_axi_wstrb;
  logic [              NumPorts-1:0]                 s_axi_wlast;
  logic [              NumPorts-1:0]                 s_axi_bvalid;
  logic [              NumPorts-1:0]                 s_axi_bready;
  logic [              NumPorts-1:0][   IdWidth-1:0] s_axi_bid;
  logic [              NumPorts-1:0][           1:0] s_axi_bresp;
  logic [              NumPorts-1:0]                 s_axi_arvalid;
  logic [              NumPorts-1:0]                 s_axi_arready;
  logic [              NumPorts-1:0][   IdWidth-1:0] s_axi_arid;
  logic [              NumPorts-1:0][ AddrWidth-1:0] s_axi_araddr;
  logic [              NumPorts-1:0][           7:0] s_axi_arlen;
  logic [              NumPorts-1:0][           2:0] s_axi_arsize;
  logic [              NumPorts-1:0][           1:0] s_axi_arburst;
  logic [              NumPorts-1:0]                 s_axi_arlock;
  logic [              NumPorts-1:0][           3:0] s_axi_arcache;
  logic [              NumPorts-1:0][           2:0] s_axi_arprot;
  logic [              NumPorts-1:0][           3:0] s_axi_arqos;
  logic [              NumPorts-1:0][           3:0] s_axi_arregion;
  logic [              NumPorts-1:0][ UserWidth-1:0] s_axi_aruser;
  logic [              NumPorts-1:0]                 s_axi_rvalid;
  logic [              NumPorts-1:0]                 s_axi_rready;
  logic [              NumPorts-1:0][   IdWidth-1:0] s_axi_rid;
  logic [              NumPorts-1:0][ DataWidth-1:0] s_axi_rdata;
  logic [              NumPorts-1:0][           1:0] s_axi_rresp;
  logic [              NumPorts-1:0]                 s_axi_rlast;
  logic [             NumSlices-1:0]                 m_axi_awvalid;
  logic [             NumSlices-1:0]                 m_axi_awready;
  logic [             NumSlices-1:0][MemIdWidth-1:0] m_axi_awid;
  logic [             NumSlices-1:0][ AddrWidth-1:0] m_axi_awaddr;
  logic [             NumSlices-1:0][           7:0] m_axi_awlen;
  logic [             NumSlices-1:0][           2:0] m_axi_awsize;
  logic [             NumSlices-1:0][           1:0] m_axi_awburst;
  logic [             NumSlices-1:0][           3:0] m_axi_awcache;
  logic [             NumSlices-1:0][           2:0] m_axi_awprot;
  logic [             NumSlices-1:0]                 m_axi_wvalid;
  logic [             NumSlices-1:0]                 m_axi_wready;
  logic [             NumSlices-1:0][ DataWidth-1:0] m_axi_wdata;
  logic [             NumSlices-1:0][ StrbWidth-1:0] m_axi_wstrb;
  logic [             NumSlices-1:0]                 m_axi_wlast;
  logic [             NumSlices-1:0]                 m_axi_bvalid;
  logic [             NumSlices-1:0]                 m_axi_bready;
  logic [             NumSlices-1:0][MemIdWidth-1:0] m_axi_bid;
  logic [             NumSlices-1:0][           1:0] m_axi_bresp;
  logic [             NumSlices-1:0]                 m_axi_arvalid;
  logic [             NumSlices-1:0]                 m_axi_arready;
  logic [             NumSlices-1:0][MemIdWidth-1:0] m_axi_arid;
  logic [             NumSlices-1:0][ AddrWidth-1:0] m_axi_araddr;
  logic [             NumSlices-1:0][           7:0] m_axi_arlen;
  logic [             NumSlices-1:0][           2:0] m_axi_arsize;
  logic [             NumSlices-1:0][           1:0] m_axi_arburst;
  logic [             NumSlices-1:0][           3:0] m_axi_arcache;
  logic [             NumSlices-1:0][           2:0] m_axi_arprot;
  logic [             NumSlices-1:0]                 m_axi_rvalid;
  logic [             NumSlices-1:0]                 m_axi_rready;
  logic [             NumSlices-1:0][MemIdWidth-1:0] m_axi_rid;
  logic [             NumSlices-1:0][ DataWidth-1:0] m_axi_rdata;
  logic [             NumSlices-1:0][           1:0] m_axi_rresp;
  logic [             NumSlices-1:0]                 m_axi_rlast;
  logic                                              psel;
  logic                                              penable;
  logic                                              pwrite;
  logic [          ApbAddrWidth-1:0]                 paddr;
  logic [          ApbDataWidth-1:0]                 pwdata;
  logic [          ApbDataWidth-1:0]                 prdata;
  logic                                              pready;
  logic                                              pslverr;
  logic                                              frame_sync;
  logic                                              irq;

  int                                                cycle = 0;
  int                                                checked = 0;
  int                                                unknown = 0;
  int                                                release_cycle = -1;
  int                                                accept_cycle = -1;
  int                                                apb_cycle = -1;
  int                                                passed = 0;
  int                                                failed = 0;
  logic                                              checking = 1'b0;
  logic [5*NumPorts+5*NumSlices+2:0]                 controls;

  // Clock of 384 MHz
  initial clk = 1'b0;
  always #1.302 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Design under test
  lnd_llc #(.SetsPerSlice(SetsPerSlice)) u_dut (.*);

  // Hold every request low and every response ready
  initial begin
    s_axi_awvalid = '0;
    s_axi_awid = '0;
    s_axi_awaddr = '0;
    s_axi_awlen = '0;
    s_axi_awsize = '0;
    s_axi_awburst = '0;
    s_axi_awlock = '0;
    s_axi_awcache = '0;
    s_axi_awprot = '0;
    s_axi_awqos = '0;
    s_axi_awregion = '0;
    s_axi_awuser = '0;
    s_axi_wvalid = '0;
    s_axi_wdata = '0;
    s_axi_wstrb = '0;
    s_axi_wlast = '0;
    s_axi_bready = '1;
    s_axi_arvalid = '0;
    s_axi_arid = '0;
    s_axi_araddr = '0;
    s_axi_arlen = '0;
    s_axi_arsize = '0;
    s_axi_arburst = '0;
    s_axi_arlock = '0;
    s_axi_arcache = '0;
    s_axi_arprot = '0;
    s_axi_arqos = '0;
    s_axi_arregion = '0;
    s_axi_aruser = '0;
    s_axi_rready = '1;
    m_axi_awready = '1;
    m_axi_wready = '1;
    m_axi_bvalid = '0;
    m_axi_bid = '0;
    m_axi_bresp = '0;
    m_axi_arready = '1;
    m_axi_rvalid = '0;
    m_axi_rid = '0;
    m_axi_rdata = '0;
    m_axi_rresp = '0;
    m_axi_rlast = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    frame_sync = 1'b0;
  end

  // Every VALID and READY output, the APB ready and error, and the interrupt
  assign controls = {
    s_axi_awready,
    s_axi_wready,
    s_axi_bvalid,
    s_axi_arready,
    s_axi_rvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    pready,
    pslverr,
    irq
  };

  // Power up with the reset high, then hold it and release it
  initial begin
    rst_n = 1'b1;
    repeat (PowerUpCycles) @(posedge clk);
    #0.5 rst_n = 1'b0;
    $display("tb_gate_reset: reset asserted at cycle %0d, checks start %0d cycles later", cycle,
             CheckFrom);
    repeat (CheckFrom) @(posedge clk);
    checking = 1'b1;
    repeat (HoldCycles - CheckFrom) @(posedge clk);
    #0.5 rst_n = 1'b1;
    release_cycle = cycle;
    $display("tb_gate_reset: reset released at cycle %0d", release_cycle);
    repeat (ReleaseCycles) @(posedge clk);
    checking = 1'b0;
    finish_test();
  end

  // Check the control outputs in the middle of each cycle
  always @(negedge clk) begin
    if (checking) begin
      checked++;
      if ($isunknown(controls)) begin
        unknown++;
        if (unknown <= 8) begin
          $display("ERROR: cycle %0d: unknown control output %b", cycle, controls);
        end
      end
      if (!rst_n && !$isunknown(controls) && controls != '0) begin
        failed++;
        $display("ERROR: cycle %0d: a control output is high in reset", cycle);
      end
      if (rst_n && accept_cycle < 0 && &s_axi_awready && &s_axi_arready) begin
        accept_cycle = cycle;
      end
      if (rst_n && apb_cycle < 0 && pready === 1'b1) begin
        apb_cycle = cycle;
      end
    end
  end

  // Report the counts and the release figures
  task automatic finish_test();
    if (unknown == 0) passed++;
    else failed++;
    $display("tb_gate_reset: %0d cycles checked from %0d cycles into reset, %0d with an unknown",
             checked, CheckFrom, unknown);
    if (accept_cycle - release_cycle == SetsPerSlice + 2) begin
      passed++;
      $display("tb_gate_reset: AWREADY and ARREADY of every port high %0d cycles after the release",
               accept_cycle - release_cycle);
    end else begin
      failed++;
      $display("ERROR: the slave READYs rose %0d cycles after the release, not %0d",
               accept_cycle - release_cycle, SetsPerSlice + 2);
    end
    if (apb_cycle - release_cycle == 3) begin
      passed++;
      $display("tb_gate_reset: PREADY high %0d cycles after the release",
               apb_cycle - release_cycle);
    end else begin
      failed++;
      $display("ERROR: PREADY rose %0d cycles after the release, not 3", apb_cycle - release_cycle);
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_gate_reset: FAIL");
    $finish;
  endtask

endmodule
