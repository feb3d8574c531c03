// Top-level testbench

module tb_top #(
    parameter int SetsPerSlice  = 16,
    parameter int InQueueDepth  = 16,
    parameter int RspQueueDepth = 16
);

  import lnd_pkg::*;
  import lnd_ref_model_pkg::*;

  localparam int SetBits = $clog2(SetsPerSlice);
  localparam int LinesPerCache = NumSlices * SetsPerSlice * NumWays;

  // Register map
  localparam logic [ApbAddrWidth-1:0] RegId = 12'h000;
  localparam logic [ApbAddrWidth-1:0] RegVersion = 12'h004;
  localparam logic [ApbAddrWidth-1:0] RegStatus = 12'h008;
  localparam logic [ApbAddrWidth-1:0] RegCommitCtrl = 12'h010;
  localparam logic [ApbAddrWidth-1:0] RegShadowReclaim = 12'h014;
  localparam logic [ApbAddrWidth-1:0] RegIrqStatus = 12'h020;
  localparam logic [ApbAddrWidth-1:0] RegIrqEnable = 12'h024;
  localparam logic [ApbAddrWidth-1:0] RegWbErrAddrLo = 12'h030;
  localparam logic [ApbAddrWidth-1:0] RegWbErrAddrHi = 12'h034;
  localparam logic [ApbAddrWidth-1:0] RegWbErrCount = 12'h038;
  localparam logic [ApbAddrWidth-1:0] RegShadowMask0 = 12'h040;
  localparam logic [ApbAddrWidth-1:0] RegMaintCmd = 12'h060;
  localparam logic [ApbAddrWidth-1:0] RegMaintLoLo = 12'h064;
  localparam logic [ApbAddrWidth-1:0] RegMaintLoHi = 12'h068;
  localparam logic [ApbAddrWidth-1:0] RegMaintHiLo = 12'h06C;
  localparam logic [ApbAddrWidth-1:0] RegMaintHiHi = 12'h070;
  localparam logic [ApbAddrWidth-1:0] RegPfBaseLo = 12'h074;
  localparam logic [ApbAddrWidth-1:0] RegPfBaseHi = 12'h078;
  localparam logic [ApbAddrWidth-1:0] RegPfCtrl = 12'h07C;
  localparam logic [ApbAddrWidth-1:0] RegActiveMask0 = 12'h080;
  localparam logic [ApbAddrWidth-1:0] RegEccErrAddrLo = 12'h0C0;
  localparam logic [ApbAddrWidth-1:0] RegEccErrAddrHi = 12'h0C4;
  localparam logic [ApbAddrWidth-1:0] RegEccErrCount = 12'h0C8;
  localparam logic [ApbAddrWidth-1:0] RegEccCorrCount = 12'h0CC;
  localparam logic [ApbAddrWidth-1:0] RegCounterCtrl = 12'h0D0;
  localparam logic [ApbAddrWidth-1:0] RegOccupancy0 = 12'h100;
  localparam logic [ApbAddrWidth-1:0] RegHitCount0 = 12'h120;
  localparam logic [ApbDataWidth-1:0] IdValue = 32'h4C4E_4459;
  localparam logic [ApbDataWidth-1:0] VersionValue = 32'h0001_0000;
  localparam logic [ApbDataWidth-1:0] CommitArm = 32'h1;
  localparam logic [ApbDataWidth-1:0] CommitNow = 32'h2;
  localparam logic [ApbDataWidth-1:0] ClearHits = 32'h1;
  localparam logic [ApbDataWidth-1:0] ClearCorr = 32'h2;
  localparam int StatusClearDoneBit = 0;
  localparam int StatusMaintBusyBit = 1;
  localparam int StatusPrefillBusyBit = 2;
  localparam int StatusPrefillFullBit = 3;
  localparam int IrqCommitDoneBit = 0;
  localparam int IrqWbErrBit = 1;
  localparam int IrqMaintDoneBit = 2;
  localparam int IrqMaintErrBit = 3;
  localparam int IrqReclaimDoneBit = 4;
  localparam int IrqPrefillDoneBit = 5;
  localparam int IrqPrefillErrBit = 6;
  localparam int IrqEccErrBit = 7;
  localparam int EccKindLsb = 16;
  localparam int PfPartLsb = 16;

  // Partition numbers the tests use
  localparam int PartAll = 0;
  localparam int PartLow = 1;
  localparam int PartHigh = 2;
  localparam int PartWide = 3;
  localparam int PartUpper = 4;
  localparam int PartOne = 5;
  localparam int PartEmpty = 7;

  // Data array layout: four banks by set, one column RAM per 64-bit granule holding data and
  // check bits
  localparam int DataBanks = 4;
  localparam int CodeBits = 72;

  logic                                             clk;
  logic                                             rst_n;

  // Slave ports
  logic          [    NumPorts-1:0]                 s_axi_awvalid;
  logic          [    NumPorts-1:0]                 s_axi_awready;
  logic          [    NumPorts-1:0][   IdWidth-1:0] s_axi_awid;
  logic          [    NumPorts-1:0][ AddrWidth-1:0] s_axi_awaddr;
  logic          [    NumPorts-1:0][           7:0] s_axi_awlen;
  logic          [    NumPorts-1:0][           2:0] s_axi_awsize;
  logic          [    NumPorts-1:0][           1:0] s_axi_awburst;
  logic          [    NumPorts-1:0]                 s_axi_awlock;
  logic          [    NumPorts-1:0][           3:0] s_axi_awcache;
  logic          [    NumPorts-1:0][           2:0] s_axi_awprot;
  logic          [    NumPorts-1:0][           3:0] s_axi_awqos;
  logic          [    NumPorts-1:0][           3:0] s_axi_awregion;
  logic          [    NumPorts-1:0][ UserWidth-1:0] s_axi_awuser;
  logic          [    NumPorts-1:0]                 s_axi_wvalid;
  logic          [    NumPorts-1:0]                 s_axi_wready;
  logic          [    NumPorts-1:0][ DataWidth-1:0] s_axi_wdata;
  logic          [    NumPorts-1:0][ StrbWidth-1:0] s_axi_wstrb;
  logic          [    NumPorts-1:0]                 s_axi_wlast;
  logic          [    NumPorts-1:0]                 s_axi_bvalid;
  logic          [    NumPorts-1:0]                 s_axi_bready;
  logic          [    NumPorts-1:0][   IdWidth-1:0] s_axi_bid;
  logic          [    NumPorts-1:0][           1:0] s_axi_bresp;
  logic          [    NumPorts-1:0]                 s_axi_arvalid;
  logic          [    NumPorts-1:0]                 s_axi_arready;
  logic          [    NumPorts-1:0][   IdWidth-1:0] s_axi_arid;
  logic          [    NumPorts-1:0][ AddrWidth-1:0] s_axi_araddr;
  logic          [    NumPorts-1:0][           7:0] s_axi_arlen;
  logic          [    NumPorts-1:0][           2:0] s_axi_arsize;
  logic          [    NumPorts-1:0][           1:0] s_axi_arburst;
  logic          [    NumPorts-1:0]                 s_axi_arlock;
  logic          [    NumPorts-1:0][           3:0] s_axi_arcache;
  logic          [    NumPorts-1:0][           2:0] s_axi_arprot;
  logic          [    NumPorts-1:0][           3:0] s_axi_arqos;
  logic          [    NumPorts-1:0][           3:0] s_axi_arregion;
  logic          [    NumPorts-1:0][ UserWidth-1:0] s_axi_aruser;
  logic          [    NumPorts-1:0]                 s_axi_rvalid;
  logic          [    NumPorts-1:0]                 s_axi_rready;
  logic          [    NumPorts-1:0][   IdWidth-1:0] s_axi_rid;
  logic          [    NumPorts-1:0][ DataWidth-1:0] s_axi_rdata;
  logic          [    NumPorts-1:0][           1:0] s_axi_rresp;
  logic          [    NumPorts-1:0]                 s_axi_rlast;

  // Master ports
  logic          [   NumSlices-1:0]                 m_axi_awvalid;
  logic          [   NumSlices-1:0]                 m_axi_awready;
  logic          [   NumSlices-1:0][MemIdWidth-1:0] m_axi_awid;
  logic          [   NumSlices-1:0][ AddrWidth-1:0] m_axi_awaddr;
  logic          [   NumSlices-1:0][           7:0] m_axi_awlen;
  logic          [   NumSlices-1:0][           2:0] m_axi_awsize;
  logic          [   NumSlices-1:0][           1:0] m_axi_awburst;
  logic          [   NumSlices-1:0][           3:0] m_axi_awcache;
  logic          [   NumSlices-1:0][           2:0] m_axi_awprot;
  logic          [   NumSlices-1:0]                 m_axi_wvalid;
  logic          [   NumSlices-1:0]                 m_axi_wready;
  logic          [   NumSlices-1:0][ DataWidth-1:0] m_axi_wdata;
  logic          [   NumSlices-1:0][ StrbWidth-1:0] m_axi_wstrb;
  logic          [   NumSlices-1:0]                 m_axi_wlast;
  logic          [   NumSlices-1:0]                 m_axi_bvalid;
  logic          [   NumSlices-1:0]                 m_axi_bready;
  logic          [   NumSlices-1:0][MemIdWidth-1:0] m_axi_bid;
  logic          [   NumSlices-1:0][           1:0] m_axi_bresp;
  logic          [   NumSlices-1:0]                 m_axi_arvalid;
  logic          [   NumSlices-1:0]                 m_axi_arready;
  logic          [   NumSlices-1:0][MemIdWidth-1:0] m_axi_arid;
  logic          [   NumSlices-1:0][ AddrWidth-1:0] m_axi_araddr;
  logic          [   NumSlices-1:0][           7:0] m_axi_arlen;
  logic          [   NumSlices-1:0][           2:0] m_axi_arsize;
  logic          [   NumSlices-1:0][           1:0] m_axi_arburst;
  logic          [   NumSlices-1:0][           3:0] m_axi_arcache;
  logic          [   NumSlices-1:0][           2:0] m_axi_arprot;
  logic          [   NumSlices-1:0]                 m_axi_rvalid;
  logic          [   NumSlices-1:0]                 m_axi_rready;
  logic          [   NumSlices-1:0][MemIdWidth-1:0] m_axi_rid;
  logic          [   NumSlices-1:0][ DataWidth-1:0] m_axi_rdata;
  logic          [   NumSlices-1:0][           1:0] m_axi_rresp;
  logic          [   NumSlices-1:0]                 m_axi_rlast;

  // APB and sideband
  logic                                             psel;
  logic                                             penable;
  logic                                             pwrite;
  logic          [ApbAddrWidth-1:0]                 paddr;
  logic          [ApbDataWidth-1:0]                 pwdata;
  logic          [ApbDataWidth-1:0]                 prdata;
  logic                                             pready;
  logic                                             pslverr;
  logic                                             frame_sync;
  logic                                             irq;

  // Test state
  lnd_ref_model                                     model;
  lnd_dram_image                                    dram;
  string                                            test_name;
  int                                               seed;
  int                                               passed = 0;
  int                                               failed = 0;
  longint                                           cycle = 0;
  longint                                           cycle_limit;
  longint                                           reset_release_cycle = 0;
  part_masks_t                                      active_masks;

  // Memory-side handshake counts, kept by the memory-side monitor
  int unsigned                                      dram_ar_total = 0;
  int unsigned                                      dram_aw_total = 0;

  // Clock, cycle count and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    if (!$value$plusargs("max_cycles=%d", cycle_limit)) cycle_limit = 3_000_000;
    wait (cycle >= cycle_limit);
    $display("ERROR: watchdog: %0d cycles without the test ending", cycle_limit);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_top: hang");
  end

  // Design under test
  lnd_llc #(
      .SetsPerSlice (SetsPerSlice),
      .InQueueDepth (InQueueDepth),
      .RspQueueDepth(RspQueueDepth)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axi_awvalid (s_axi_awvalid),
      .s_axi_awready (s_axi_awready),
      .s_axi_awid    (s_axi_awid),
      .s_axi_awaddr  (s_axi_awaddr),
      .s_axi_awlen   (s_axi_awlen),
      .s_axi_awsize  (s_axi_awsize),
      .s_axi_awburst (s_axi_awburst),
      .s_axi_awlock  (s_axi_awlock),
      .s_axi_awcache (s_axi_awcache),
      .s_axi_awprot  (s_axi_awprot),
      .s_axi_awqos   (s_axi_awqos),
      .s_axi_awregion(s_axi_awregion),
      .s_axi_awuser  (s_axi_awuser),
      .s_axi_wvalid  (s_axi_wvalid),
      .s_axi_wready  (s_axi_wready),
      .s_axi_wdata   (s_axi_wdata),
      .s_axi_wstrb   (s_axi_wstrb),
      .s_axi_wlast   (s_axi_wlast),
      .s_axi_bvalid  (s_axi_bvalid),
      .s_axi_bready  (s_axi_bready),
      .s_axi_bid     (s_axi_bid),
      .s_axi_bresp   (s_axi_bresp),
      .s_axi_arvalid (s_axi_arvalid),
      .s_axi_arready (s_axi_arready),
      .s_axi_arid    (s_axi_arid),
      .s_axi_araddr  (s_axi_araddr),
      .s_axi_arlen   (s_axi_arlen),
      .s_axi_arsize  (s_axi_arsize),
      .s_axi_arburst (s_axi_arburst),
      .s_axi_arlock  (s_axi_arlock),
      .s_axi_arcache (s_axi_arcache),
      .s_axi_arprot  (s_axi_arprot),
      .s_axi_arqos   (s_axi_arqos),
      .s_axi_arregion(s_axi_arregion),
      .s_axi_aruser  (s_axi_aruser),
      .s_axi_rvalid  (s_axi_rvalid),
      .s_axi_rready  (s_axi_rready),
      .s_axi_rid     (s_axi_rid),
      .s_axi_rdata   (s_axi_rdata),
      .s_axi_rresp   (s_axi_rresp),
      .s_axi_rlast   (s_axi_rlast),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .frame_sync    (frame_sync),
      .irq           (irq)
  );

  // One master model per slave port
  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    lnd_axi_master_bfm #(
        .PortIndex(p)
    ) u_master (
        .clk     (clk),
        .rst_n   (rst_n),
        .awvalid (s_axi_awvalid[p]),
        .awready (s_axi_awready[p]),
        .awid    (s_axi_awid[p]),
        .awaddr  (s_axi_awaddr[p]),
        .awlen   (s_axi_awlen[p]),
        .awsize  (s_axi_awsize[p]),
        .awburst (s_axi_awburst[p]),
        .awlock  (s_axi_awlock[p]),
        .awcache (s_axi_awcache[p]),
        .awprot  (s_axi_awprot[p]),
        .awqos   (s_axi_awqos[p]),
        .awregion(s_axi_awregion[p]),
        .awuser  (s_axi_awuser[p]),
        .wvalid  (s_axi_wvalid[p]),
        .wready  (s_axi_wready[p]),
        .wdata   (s_axi_wdata[p]),
        .wstrb   (s_axi_wstrb[p]),
        .wlast   (s_axi_wlast[p]),
        .bvalid  (s_axi_bvalid[p]),
        .bready  (s_axi_bready[p]),
        .bid     (s_axi_bid[p]),
        .bresp   (s_axi_bresp[p]),
        .arvalid (s_axi_arvalid[p]),
        .arready (s_axi_arready[p]),
        .arid    (s_axi_arid[p]),
        .araddr  (s_axi_araddr[p]),
        .arlen   (s_axi_arlen[p]),
        .arsize  (s_axi_arsize[p]),
        .arburst (s_axi_arburst[p]),
        .arlock  (s_axi_arlock[p]),
        .arcache (s_axi_arcache[p]),
        .arprot  (s_axi_arprot[p]),
        .arqos   (s_axi_arqos[p]),
        .arregion(s_axi_arregion[p]),
        .aruser  (s_axi_aruser[p]),
        .rvalid  (s_axi_rvalid[p]),
        .rready  (s_axi_rready[p]),
        .rid     (s_axi_rid[p]),
        .rdata   (s_axi_rdata[p]),
        .rresp   (s_axi_rresp[p]),
        .rlast   (s_axi_rlast[p])
    );
  end

  // One memory model per slice, all on the shared DRAM image
  for (genvar s = 0; s < NumSlices; s++) begin : g_slice
    lnd_axi_mem_bfm #(
        .Index(s),
        .Seed (s + 11)
    ) u_memory (
        .clk          (clk),
        .rst_n        (rst_n),
        .m_axi_awvalid(m_axi_awvalid[s]),
        .m_axi_awready(m_axi_awready[s]),
        .m_axi_awid   (m_axi_awid[s]),
        .m_axi_awaddr (m_axi_awaddr[s]),
        .m_axi_awlen  (m_axi_awlen[s]),
        .m_axi_awsize (m_axi_awsize[s]),
        .m_axi_awburst(m_axi_awburst[s]),
        .m_axi_awcache(m_axi_awcache[s]),
        .m_axi_awprot (m_axi_awprot[s]),
        .m_axi_wvalid (m_axi_wvalid[s]),
        .m_axi_wready (m_axi_wready[s]),
        .m_axi_wdata  (m_axi_wdata[s]),
        .m_axi_wstrb  (m_axi_wstrb[s]),
        .m_axi_wlast  (m_axi_wlast[s]),
        .m_axi_bvalid (m_axi_bvalid[s]),
        .m_axi_bready (m_axi_bready[s]),
        .m_axi_bid    (m_axi_bid[s]),
        .m_axi_bresp  (m_axi_bresp[s]),
        .m_axi_arvalid(m_axi_arvalid[s]),
        .m_axi_arready(m_axi_arready[s]),
        .m_axi_arid   (m_axi_arid[s]),
        .m_axi_araddr (m_axi_araddr[s]),
        .m_axi_arlen  (m_axi_arlen[s]),
        .m_axi_arsize (m_axi_arsize[s]),
        .m_axi_arburst(m_axi_arburst[s]),
        .m_axi_arcache(m_axi_arcache[s]),
        .m_axi_arprot (m_axi_arprot[s]),
        .m_axi_rvalid (m_axi_rvalid[s]),
        .m_axi_rready (m_axi_rready[s]),
        .m_axi_rid    (m_axi_rid[s]),
        .m_axi_rdata  (m_axi_rdata[s]),
        .m_axi_rresp  (m_axi_rresp[s]),
        .m_axi_rlast  (m_axi_rlast[s])
    );
  end

  lnd_apb_master_bfm u_apb (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  lnd_frame_sync_gen u_frame_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .frame_sync(frame_sync)
  );

  lnd_top_probes u_probes (
      .clk          (clk),
      .rst_n        (rst_n),
      .cycle        (cycle),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_awaddr (s_axi_awaddr),
      .s_axi_awlen  (s_axi_awlen),
      .s_axi_awsize (s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awuser (s_axi_awuser),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_arlen  (s_axi_arlen),
      .s_axi_arsize (s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_aruser (s_axi_aruser)
  );

  lnd_top_cache_probe #(
      .SetsPerSlice(SetsPerSlice)
  ) u_cache_probe (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Port access by index

  `define LND_PORT(P, CALL) \
    case (P) \
      0: g_port[0].u_master.CALL; \
      1: g_port[1].u_master.CALL; \
      2: g_port[2].u_master.CALL; \
      default: g_port[3].u_master.CALL; \
    endcase

  // Checks and summary

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("ERROR: [cycle %0d] check failed: %s", cycle, what);
    end
  endfunction

  function automatic int bfm_errors();
    return g_port[0].u_master.errors + g_port[1].u_master.errors + g_port[2].u_master.errors +
        g_port[3].u_master.errors;
  endfunction

  function automatic longint lines_done();
    return g_port[0].u_master.lines_done + g_port[1].u_master.lines_done +
        g_port[2].u_master.lines_done + g_port[3].u_master.lines_done;
  endfunction

  function automatic void progress(string what);
    $display(
        "[cycle %0d] %s: %0d lines done, %0d fills, %0d write-backs, model %0d checks, %0d errors, %0d passed, %0d failed",
        cycle, what, lines_done(), dram_ar_total, dram_aw_total, model.checks, model.errors,
        passed, failed);
  endfunction

  // Bursts with the stash bit over whole lines and consume-once reads issued by random traffic
  function automatic longint stash_bursts();
    return g_port[0].u_master.stash_full_bursts + g_port[1].u_master.stash_full_bursts +
        g_port[2].u_master.stash_full_bursts + g_port[3].u_master.stash_full_bursts;
  endfunction

  function automatic longint consume_bursts();
    return g_port[0].u_master.consume_bursts + g_port[1].u_master.consume_bursts +
        g_port[2].u_master.consume_bursts + g_port[3].u_master.consume_bursts;
  endfunction

  // Address of a line in a given slice, set and tag
  function automatic logic [AddrWidth-1:0] line_address(int slice, int set, longint tag);
    logic [AddrWidth-1:0] address;
    address = (AddrWidth'(tag) << (8 + SetBits)) | (AddrWidth'(set) << 8);
    address[7:6] = 2'(slice) ^ address[9:8] ^ address[11:10] ^ address[13:12];
    return address;
  endfunction

  function automatic line_addr_t line_of(logic [AddrWidth-1:0] address);
    return address[AddrWidth-1:LineOffsetBits];
  endfunction

  // Ports with a burst asked for or live, kept by the port servers
  logic [NumPorts-1:0] port_busy;

  // Memory-side monitor

  int mem_reads_open[NumSlices];
  int mem_writes_open[NumSlices];
  logic [MemIdWidth-1:0] awid_of_line[line_addr_t];
  longint mem_last_activity = 0;
  longint first_wb_aw = -1;
  longint last_wb_b = -1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (mem_reads_open[s]) mem_reads_open[s] = 0;
      foreach (mem_writes_open[s]) mem_writes_open[s] = 0;
    end else begin
      for (int s = 0; s < NumSlices; s++) begin
        if (m_axi_arvalid[s] || m_axi_awvalid[s] || m_axi_wvalid[s] || m_axi_rvalid[s] ||
            m_axi_bvalid[s]) begin
          mem_last_activity = cycle;
        end
        if (m_axi_arvalid[s] && m_axi_arready[s]) begin
          dram_ar_total++;
          mem_reads_open[s]++;
          if (slice_of(line_of(m_axi_araddr[s])) != slice_idx_t'(s)) begin
            check(0, $sformatf(
                  "slice %0d read line %h of slice %0d",
                  s,
                  line_of(
                      m_axi_araddr[s]
                  ),
                  slice_of(
                      line_of(m_axi_araddr[s])
                  )
                  ));
          end
          if (m_axi_arid[s] >= MemIdWidth'(NumMshrs)) begin
            check(0, $sformatf("slice %0d fill ARID %0d above the MSHR count", s, m_axi_arid[s]));
          end
        end
        if (m_axi_rvalid[s] && m_axi_rready[s] && m_axi_rlast[s]) mem_reads_open[s]--;
        if (m_axi_awvalid[s] && m_axi_awready[s]) begin
          line_addr_t line;
          line = line_of(m_axi_awaddr[s]);
          dram_aw_total++;
          mem_writes_open[s]++;
          if (first_wb_aw < 0) first_wb_aw = cycle;
          if (slice_of(line) != slice_idx_t'(s)) begin
            check(0, $sformatf("slice %0d wrote line %h of slice %0d", s, line, slice_of(line)));
          end
          if (awid_of_line.exists(line) && awid_of_line[line] != m_axi_awid[s]) begin
            check(0, $sformatf(
                  "line %h written back with AWID %h and earlier %h",
                  line,
                  m_axi_awid[s],
                  awid_of_line[line]
                  ));
          end
          awid_of_line[line] = m_axi_awid[s];
        end
        if (m_axi_bvalid[s] && m_axi_bready[s]) begin
          mem_writes_open[s]--;
          last_wb_b = cycle;
        end
      end
    end
  end

  function automatic bit memory_idle();
    foreach (mem_reads_open[s]) if (mem_reads_open[s] != 0 || mem_writes_open[s] != 0) return 0;
    return 1;
  endfunction

  function automatic bit masters_idle();
    return g_port[0].u_master.live.size() == 0 && g_port[1].u_master.live.size() == 0 &&
        g_port[2].u_master.live.size() == 0 && g_port[3].u_master.live.size() == 0 &&
        port_busy == '0;
  endfunction

  // Wait until no port has a burst live and DRAM has been quiet for a while
  task automatic wait_quiet(int quiet_cycles = 40);
    longint start;
    start = cycle;
    while (!(masters_idle() && memory_idle() && cycle - mem_last_activity > quiet_cycles)) begin
      @(posedge clk);
      if (cycle - start > 200000) begin
        check(0, "cache did not go quiet within 200000 cycles");
        return;
      end
    end
  endtask

  // Assertions at the pins

  // Nothing is valid or ready while the block is in reset. Flops that start in a random state
  // under a reset that is already low see no falling edge and reset at the first clock edge, so
  // the check starts after that edge.
  bit reset_edge_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_edge_seen <= 1'b1;

  assert property (@(posedge clk) !rst_n && reset_edge_seen |-> s_axi_awready == '0 &&
                   s_axi_wready == '0 && s_axi_arready == '0 && s_axi_bvalid == '0 &&
                   s_axi_rvalid == '0)
  else $error("slave port VALID or READY high in reset");
  assert property (@(posedge clk) !rst_n && reset_edge_seen |-> m_axi_awvalid == '0 &&
                   m_axi_wvalid == '0 && m_axi_arvalid == '0 && m_axi_bready == '0 &&
                   m_axi_rready == '0)
  else $error("master port VALID or READY high in reset");

  // Outputs known out of reset
  assert property (@(posedge clk) rst_n |-> !$isunknown(
      {s_axi_awready, s_axi_wready, s_axi_arready, s_axi_bvalid, s_axi_rvalid, irq, pready}
  ))
  else $error("slave-side control output unknown");
  assert property (@(posedge clk) rst_n |-> !$isunknown(
      {m_axi_awvalid, m_axi_wvalid, m_axi_arvalid, m_axi_bready, m_axi_rready}
  ))
  else $error("master-side control output unknown");

  // A reset can fall and rise between two clock edges. Handshake attempts that span such a pulse
  // are dropped, because every transfer in flight is abandoned at reset.
  logic reset_in_cycle;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_in_cycle <= 1'b1;
    else reset_in_cycle <= 1'b0;
  end

  // Memory side always takes R and B
  assert property (@(posedge clk) disable iff (!rst_n) (m_axi_rvalid & ~m_axi_rready) == '0)
  else $error("RREADY low on a master port with RVALID high");
  assert property (@(posedge clk) disable iff (!rst_n) (m_axi_bvalid & ~m_axi_bready) == '0)
  else $error("BREADY low on a master port with BVALID high");

  for (genvar p = 0; p < NumPorts; p++) begin : g_slave_rules
    // Responses held until taken
    assert property (@(posedge clk) disable iff (!rst_n || reset_in_cycle) s_axi_rvalid[p] && !s_axi_rready[p] |=>
                     s_axi_rvalid[p] && $stable(
        {s_axi_rid[p], s_axi_rresp[p], s_axi_rlast[p], s_axi_rdata[p]}
    ))
    else $error("port %0d R changed while waiting", p);
    assert property (@(posedge clk) disable iff (!rst_n || reset_in_cycle) s_axi_bvalid[p] && !s_axi_bready[p] |=>
                     s_axi_bvalid[p] && $stable(
        {s_axi_bid[p], s_axi_bresp[p]}
    ))
    else $error("port %0d B changed while waiting", p);

    // Never EXOKAY or DECERR
    assert property (@(posedge clk) disable iff (!rst_n) s_axi_rvalid[p] |-> !s_axi_rresp[p][0])
    else $error("port %0d RRESP %b", p, s_axi_rresp[p]);
    assert property (@(posedge clk) disable iff (!rst_n) s_axi_bvalid[p] |-> !s_axi_bresp[p][0])
    else $error("port %0d BRESP %b", p, s_axi_bresp[p]);
  end

  for (genvar s = 0; s < NumSlices; s++) begin : g_master_rules
    // Requests held until taken
    assert property (@(posedge clk) disable iff (!rst_n || reset_in_cycle) m_axi_arvalid[s] && !m_axi_arready[s] |=>
                     m_axi_arvalid[s] && $stable(
        {m_axi_arid[s], m_axi_araddr[s]}
    ))
    else $error("slice %0d AR changed while waiting", s);
    assert property (@(posedge clk) disable iff (!rst_n || reset_in_cycle) m_axi_awvalid[s] && !m_axi_awready[s] |=>
                     m_axi_awvalid[s] && $stable(
        {m_axi_awid[s], m_axi_awaddr[s]}
    ))
    else $error("slice %0d AW changed while waiting", s);
    assert property (@(posedge clk) disable iff (!rst_n || reset_in_cycle) m_axi_wvalid[s] && !m_axi_wready[s] |=>
                     m_axi_wvalid[s] && $stable(
        {m_axi_wdata[s], m_axi_wstrb[s], m_axi_wlast[s]}
    ))
    else $error("slice %0d W changed while waiting", s);
  end

  // Slave READYs stay low after the release until the slices are clear
  longint ready_rise_cycle = -1;
  bit ready_seen = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_seen <= 1'b0;
    end else if (!ready_seen && (s_axi_awready != '0 || s_axi_wready != '0 ||
                                 s_axi_arready != '0)) begin
      ready_seen <= 1'b1;
      ready_rise_cycle <= cycle;
      if (cycle - reset_release_cycle < longint'(SetsPerSlice)) begin
        check(0, $sformatf(
              "slave READY %0d cycles after the reset release, before the clear",
              cycle - reset_release_cycle
              ));
      end
    end
  end

  // First cycle each port's ARREADY and AWREADY are high after a release
  longint ar_ready_rise[NumPorts];
  longint aw_ready_rise[NumPorts];
  always @(posedge clk or negedge rst_n) begin
    for (int p = 0; p < NumPorts; p++) begin
      if (!rst_n) begin
        ar_ready_rise[p] = -1;
        aw_ready_rise[p] = -1;
      end else begin
        if (s_axi_arready[p] && ar_ready_rise[p] < 0) ar_ready_rise[p] = cycle;
        if (s_axi_awready[p] && aw_ready_rise[p] < 0) aw_ready_rise[p] = cycle;
      end
    end
  end

  // Longest wait of an offered AR or AW on any port since the last clear, and on each channel
  longint addr_wait_run[2*NumPorts];
  longint addr_wait_max = 0;
  int addr_wait_where = -1;
  longint addr_wait_end = 0;
  longint addr_wait_channel_max[2*NumPorts];
  always @(posedge clk) begin
    for (int index = 0; index < 2 * NumPorts; index++) begin
      logic valid;
      logic ready;
      valid = index < NumPorts ? s_axi_arvalid[index] : s_axi_awvalid[index-NumPorts];
      ready = index < NumPorts ? s_axi_arready[index] : s_axi_awready[index-NumPorts];
      if (!rst_n || !valid || ready) begin
        addr_wait_run[index] = 0;
      end else begin
        addr_wait_run[index]++;
        if (addr_wait_run[index] > addr_wait_channel_max[index]) begin
          addr_wait_channel_max[index] = addr_wait_run[index];
        end
        if (addr_wait_run[index] > addr_wait_max) begin
          addr_wait_max   = addr_wait_run[index];
          addr_wait_where = index;
          addr_wait_end   = cycle;
        end
      end
    end
  end

  // Bit flips in the data array, made by the flip task of each column RAM model
  event flip_event;
  int flip_slice;
  int flip_bank;
  int flip_column;
  int flip_row;
  logic [CodeBits-1:0] flip_mask;
  int flips_done = 0;

`ifdef LND_TOP_PROBES
`ifndef LND_PROBE_DATA_RAM
  `include "lnd_probe_paths.svh"
`endif
  for (genvar s = 0; s < NumSlices; s++) begin : g_flip_slice
    for (genvar b = 0; b < DataBanks; b++) begin : g_flip_bank
      for (genvar g = 0; g < GranulesPerLine; g++) begin : g_flip_column
        always @(flip_event) begin
          if (flip_slice == s && flip_bank == b && flip_column == g) begin
            `LND_PROBE_DATA_RAM(s, b, g).g_array.flip_bits(flip_row, flip_mask);
            flips_done++;
          end
        end
      end
    end
  end
`endif

  // Flip stored bits of one granule of the line in a slice, set and way; bits 0 to 63 are data
  task automatic flip_data_bits(int slice, int set, int way, int granule,
                                logic [CodeBits-1:0] mask);
    int flips_then;
    flip_slice = slice;
    flip_bank = set % DataBanks;
    flip_row = (set / DataBanks) * NumWays + way;
    flip_column = granule;
    flip_mask = mask;
    flips_then = flips_done;
    ->flip_event;
    #1;
    check(flips_done == flips_then + 1, $sformatf(
          "bit flip reached slice %0d set %0d way %0d granule %0d", slice, set, way, granule));
  endtask

  // Bytes returned after a consume-once drop must be brought by a write-back within this time
  always @(posedge clk) begin
    if (model != null && cycle % 4096 == 0) model.check_obligations(cycle_t'(cycle), 50_000);
  end

  // Reset and configuration

  // Assert reset for some cycles, then release it at a falling edge
  task automatic apply_reset(int low_cycles, int offset = 0, bit finish = 1'b1);
    if (offset > 0) #(offset);
    else @(negedge clk);
    rst_n = 1'b0;
    model.cache_reset(cycle_t'(cycle));
    active_masks = '1;
    model.reset_masks(active_masks);
    repeat (low_cycles) @(negedge clk);
    if (!finish) return;
    rst_n = 1'b1;
    reset_release_cycle = cycle;
  endtask

  // Wait for the slave ports to open after a reset
  task automatic wait_ports_open();
    longint start;
    start = cycle;
    while (s_axi_arready[0] !== 1'b1 || s_axi_awready[0] !== 1'b1) begin
      @(posedge clk);
      if (cycle - start > longint'(SetsPerSlice) + 2000) begin
        check(0, "slave ports did not open after reset");
        return;
      end
    end

    // Let the READY monitor record the rise
    #1;
  endtask

  task automatic reg_write(logic [ApbAddrWidth-1:0] address, logic [ApbDataWidth-1:0] data);
    logic slverr;
    u_apb.write(address, data, slverr);
    check(!slverr, $sformatf("register write %h without PSLVERR", address));
  endtask

  task automatic reg_read(logic [ApbAddrWidth-1:0] address, output logic [ApbDataWidth-1:0] data);
    logic slverr;
    u_apb.read(address, data, slverr);
    check(!slverr, $sformatf("register read %h without PSLVERR", address));
  endtask

  // Write shadow masks and commit them, by an armed frame-sync pulse or by the commit command
  task automatic commit_masks(part_masks_t masks, bit by_frame_sync = 1'b1);
    for (int part = 0; part < NumParts; part++) begin
      reg_write(RegShadowMask0 + ApbAddrWidth'(4 * part), ApbDataWidth'(masks[part]));
    end
    if (by_frame_sync) begin
      reg_write(RegCommitCtrl, CommitArm);
      u_frame_sync.pulse();
      void'(model.commit_masks(masks, cycle_t'(u_frame_sync.last_sample_cycle)));
    end else begin
      reg_write(RegCommitCtrl, CommitNow);
      void'(model.commit_masks(masks, cycle_t'(u_apb.last_complete_cycle)));
    end
    active_masks = masks;
    repeat (2) @(posedge clk);
  endtask

  // Memory model settings for every slice
  function automatic void memory_latency(int unsigned low, int unsigned high);
    lnd_mem_cfg cfg;
    for (int s = 0; s < NumSlices; s++) begin
      cfg = mem_cfg(s);
      cfg.latency_min = low;
      cfg.latency_max = high;
    end
  endfunction

  function automatic void memory_stalls(int unsigned permille);
    lnd_mem_cfg cfg;
    for (int s = 0; s < NumSlices; s++) begin
      cfg = mem_cfg(s);
      cfg.ar_stall_permille = permille;
      cfg.aw_stall_permille = permille;
      cfg.w_stall_permille = permille;
    end
  endfunction

  // Master model settings for every port: gaps and backpressure in percent
  task automatic masters_timing(int gap_pct, int ready_pct, bit w_early);
    for (int p = 0; p < NumPorts; p++) begin
      `LND_PORT(p, cfg_ar_gap_pct = gap_pct)
      `LND_PORT(p, cfg_aw_gap_pct = gap_pct)
      `LND_PORT(p, cfg_w_gap_pct = gap_pct)
      `LND_PORT(p, cfg_rready_pct = ready_pct)
      `LND_PORT(p, cfg_bready_pct = ready_pct)
      `LND_PORT(p, cfg_w_early = w_early)
    end
  endtask

  // Port operations. One server per port makes every call into its master model, so that the
  // tests reach a port by its index and each model task has a single call site.

  typedef struct {
    int                     seq;
    bit                     write;
    int                     id;
    logic [AddrWidth-1:0]   address;
    int                     len;
    int                     size;
    logic [1:0]             kind;
    int                     part;
    bit                     has_data;
    logic [2*DataWidth-1:0] data;
    logic [2*StrbWidth-1:0] strb;
    bit                     has_fill;
    logic [7:0]             fill;
    bit                     keep;
  } port_req_t;

  typedef struct {
    bit                     aborted;
    longint                 addr_cycle;
    longint                 first_cycle;
    longint                 done_cycle;
    logic [2*DataWidth-1:0] data;
    logic [1:0]             resp;
    logic [1:0]             beat_resp[2];
  } port_result_t;

  port_req_t port_reqs[NumPorts][$];
  port_result_t port_results[NumPorts][int];
  int seq_of_handle[NumPorts][int];
  int next_seq[NumPorts];
  int port_backlog[NumPorts];

  for (genvar p = 0; p < NumPorts; p++) begin : g_server
    initial begin
      g_port[p].u_master.cfg_track_completed = 1'b1;
      forever begin
        @(posedge clk);

        // Bursts asked for
        while (port_reqs[p].size() > 0) begin
          port_req_t request;
          int handle;
          request = port_reqs[p].pop_front();
          handle = g_port[p].u_master.new_burst(
              request.write,
              IdWidth'(request.id),
              request.address,
              request.len,
              request.size,
              request.kind,
              UserWidth'(request.part)
          );
          if (request.has_data) begin
            g_port[p].u_master.set_beat(handle, 0, request.data[DataWidth-1:0],
                                        request.strb[StrbWidth-1:0]);
            if (request.len > 0) begin
              g_port[p].u_master.set_beat(handle, 1, request.data[2*DataWidth-1:DataWidth],
                                          request.strb[2*StrbWidth-1:StrbWidth]);
            end
          end
          if (request.has_fill) begin
            for (int beat = 0; beat <= request.len; beat++) begin
              g_port[p].u_master.set_beat(handle, beat, {StrbWidth{request.fill}},
                                          g_port[p].u_master.get_lanes(handle, beat));
            end
          end
          g_port[p].u_master.set_keep(handle, request.keep);
          if (request.keep) seq_of_handle[p][handle] = request.seq;
          g_port[p].u_master.submit(handle);
        end

        // Bursts finished
        while (g_port[p].u_master.completed.size() > 0) begin
          int handle;
          port_result_t result;
          handle = g_port[p].u_master.completed.pop_front();
          if (!seq_of_handle[p].exists(handle)) continue;
          result.aborted = g_port[p].u_master.is_aborted(handle);
          result.addr_cycle = g_port[p].u_master.get_addr_cycle(handle);
          result.done_cycle = g_port[p].u_master.get_done_cycle(handle);
          result.data = '0;
          result.first_cycle = -1;
          result.beat_resp[0] = RespOkay;
          result.beat_resp[1] = RespOkay;
          if (!result.aborted && !g_port[p].u_master.pool[handle].write) begin
            result.first_cycle = g_port[p].u_master.get_first_cycle(handle);
            result.data[DataWidth-1:0] = g_port[p].u_master.get_data(handle, 0);
            result.beat_resp[0] = g_port[p].u_master.get_resp(handle, 0);
            if (g_port[p].u_master.pool[handle].len > 0) begin
              result.data[2*DataWidth-1:DataWidth] = g_port[p].u_master.get_data(handle, 1);
              result.beat_resp[1] = g_port[p].u_master.get_resp(handle, 1);
            end
          end
          result.resp = g_port[p].u_master.get_worst_resp(handle);
          port_results[p][seq_of_handle[p][handle]] = result;
          seq_of_handle[p].delete(handle);
          g_port[p].u_master.release_burst(handle);
        end
        port_backlog[p] = port_reqs[p].size() + g_port[p].u_master.ar_q.size() +
            g_port[p].u_master.aw_q.size();
        port_busy[p] = port_reqs[p].size() != 0 || g_port[p].u_master.live.size() != 0;
      end
    end
  end

  // Random traffic on one port, run by a second server per port
  int traffic_count[NumPorts];
  logic [AddrWidth-1:0] traffic_base[NumPorts];
  logic [AddrWidth-1:0] traffic_span[NumPorts];
  logic [NumPorts-1:0] traffic_run = '0;

  for (genvar p = 0; p < NumPorts; p++) begin : g_traffic
    initial begin
      forever begin
        @(posedge clk);
        if (traffic_run[p]) begin
          g_port[p].u_master.random_traffic(traffic_count[p], traffic_base[p], traffic_span[p]);
          traffic_run[p] = 1'b0;
        end
      end
    end
  end

  task automatic port_traffic(int port, int count, logic [AddrWidth-1:0] base,
                              logic [AddrWidth-1:0] span);
    traffic_count[port] = count;
    traffic_base[port]  = base;
    traffic_span[port]  = span;
    traffic_run[port]   = 1'b1;
    while (traffic_run[port]) @(posedge clk);
  endtask

  // Ask a port for a burst; data and strobes given for up to two beats, else random
  function automatic int port_request(int port, bit write, int id, logic [AddrWidth-1:0] address,
                                      int len, int size, logic [1:0] kind, int part,
                                      bit has_data = 1'b0, logic [2*DataWidth-1:0] data = '0,
                                      logic [2*StrbWidth-1:0] strb = '0, bit keep = 1'b1);
    port_req_t request;
    request.seq = next_seq[port]++;
    request.write = write;
    request.id = id;
    request.address = address;
    request.len = len;
    request.size = size;
    request.kind = kind;
    request.part = part;
    request.has_data = has_data;
    request.data = data;
    request.strb = strb;
    request.keep = keep;
    request.has_fill = 1'b0;
    request.fill = '0;
    port_reqs[port].push_back(request);
    port_busy[port] = 1'b1;
    return request.seq;
  endfunction

  // Ask a port for a write burst whose every byte is one value
  function automatic int port_fill_write(int port, int id, logic [AddrWidth-1:0] address, int len,
                                         int size, logic [1:0] kind, int part, logic [7:0] fill);
    int seq;
    seq = port_request(port, 1'b1, id, address, len, size, kind, part);
    port_reqs[port][$].has_fill = 1'b1;
    port_reqs[port][$].fill = fill;
    return seq;
  endfunction

  task automatic port_submit(int port, bit write, int id, logic [AddrWidth-1:0] address, int len,
                             int size, logic [1:0] kind, int part, output int handle);
    handle = port_request(port, write, id, address, len, size, kind, part);
  endtask

  task automatic port_wait(int port, int handle);
    while (!port_results[port].exists(handle)) @(posedge clk);
  endtask

  function automatic longint port_addr_cycle(int port, int handle);
    return port_results[port][handle].addr_cycle;
  endfunction

  function automatic longint port_first_cycle(int port, int handle);
    return port_results[port][handle].first_cycle;
  endfunction

  function automatic void port_release(int port, int handle);
    port_results[port].delete(handle);
  endfunction

  task automatic port_wait_idle(int port);
    while (port_busy[port]) @(posedge clk);
  endtask

  // Blocking line write from one port
  task automatic line_write(int port, logic [AddrWidth-1:0] address, int part,
                            logic [2*DataWidth-1:0] data, logic [2*StrbWidth-1:0] strb,
                            output logic [1:0] resp);
    int handle;
    handle = port_request(
        port,
        1'b1,
        port,
        address & ~AddrWidth'(LineBytes - 1),
        1,
        5,
        BurstIncr,
        part,
        1'b1,
        data,
        strb
    );
    port_wait(port, handle);
    resp = port_results[port][handle].resp;
    port_release(port, handle);
  endtask

  // Blocking line read from one port
  task automatic line_read(int port, logic [AddrWidth-1:0] address, int part,
                           output logic [2*DataWidth-1:0] data, output logic [1:0] resp);
    int handle;
    handle =
        port_request(port, 1'b0, port, address & ~AddrWidth'(LineBytes - 1), 1, 5, BurstIncr, part);
    port_wait(port, handle);
    data = port_results[port][handle].data;
    resp = port_results[port][handle].resp;
    port_release(port, handle);
  endtask

  function automatic logic [2*DataWidth-1:0] random_line();
    logic [2*DataWidth-1:0] value;
    for (int word = 0; word < 2 * DataWidth / 32; word++) value[word*32+:32] = $urandom();
    return value;
  endfunction

  // Whether a line is in the cache: a read from a partition with an empty mask reads DRAM
  // only on a miss. Call it only when the cache is quiet.
  task automatic line_present(int port, int empty_part, logic [AddrWidth-1:0] address,
                              output bit present);
    int unsigned reads_before;
    logic [2*DataWidth-1:0] data;
    logic [1:0] resp;
    reads_before = dram.reads_of(line_of(address));
    line_read(port, address, empty_part, data, resp);
    present = dram.reads_of(line_of(address)) == reads_before;
  endtask

  // Random traffic on every port at once, each in its own window
  task automatic traffic_all(int count, logic [AddrWidth-1:0] base[NumPorts],
                             logic [AddrWidth-1:0] span[NumPorts]);
    fork
      port_traffic(0, count, base[0], span[0]);
      port_traffic(1, count, base[1], span[1]);
      port_traffic(2, count, base[2], span[2]);
      port_traffic(3, count, base[3], span[3]);
    join
  endtask

  // Tests
  `include "tb_top_maint_tests.svh"
  `include "tb_top_walk_tests.svh"
  `include "tb_top_stash_tests.svh"
  `include "tb_top_tests.svh"
  `include "tb_top_spec_tests.svh"
  `include "tb_top_cover_tests.svh"
  `include "tb_top_wait_tests.svh"
  `include "tb_top_readout_tests.svh"

  // Test selection and summary. Reset falls just after time zero, so that asynchronous resets see
  // an edge whatever state the flops start in.
  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    void'($urandom(seed));
    $display("tb_top: test %s, seed %0d, %0d sets per slice", test_name, seed, SetsPerSlice);
    model = new("model");
    dram  = dram_image();
    for (int p = 0; p < NumPorts; p++) `LND_PORT(p, model = model)
    memory_latency(60, 200);
    begin
      int value;
      int high;
      if ($value$plusargs("wrap_pct=%d", value)) begin
        for (int p = 0; p < NumPorts; p++) `LND_PORT(p, cfg_wrap_pct = value)
      end
      if ($value$plusargs("incr_pct=%d", value)) begin
        for (int p = 0; p < NumPorts; p++) `LND_PORT(p, cfg_incr_pct = value)
      end
      if ($value$plusargs("narrow_pct=%d", value)) begin
        for (int p = 0; p < NumPorts; p++) `LND_PORT(p, cfg_narrow_pct = value)
      end
      if ($value$plusargs("mem_latency=%d", value)) begin
        if (!$value$plusargs("mem_latency_max=%d", high)) high = value;
        memory_latency(value, high);
      end
    end
    begin
      longint trace_line;
      if ($value$plusargs("trace_line=%h", trace_line)) begin
        for (int p = 0; p < NumPorts; p++) `LND_PORT(p, cfg_trace_line = trace_line)
      end
    end
    u_probes.model = model;
    active_masks   = '1;
    model.reset_masks(active_masks);

    // Reset from the first cycle
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    reset_release_cycle = cycle;
    wait_ports_open();
    progress("ports open");

    begin
      bit found;
      run_spec_test(test_name, found);
      if (!found) run_cover_test(test_name, found);
      if (!found) run_wait_test(test_name, found);
      if (!found) run_readout_test(test_name, found);
      if (!found) run_test(test_name);
    end

    // Closing checks
    wait_quiet();
    model.check_obligations(cycle_t'(cycle), 0);
    check(bfm_errors() == 0, "master models saw no protocol or data error");
    check(dram.protocol_errors == 0, "memory models saw no protocol error");
    check(model.errors == 0, "reference model reports no error");
    check(model.open_reads() == 0 && model.open_writes() == 0,
          "no reference-model transaction left open");
    check(u_apb.errors == 0, "APB master saw no time-out");
    u_probes.final_checks();
    if (u_probes.connected && dram_ar_total > 0) begin
      check(u_probes.allocations > 0, "allocation probe saw the allocations of the fills");
    end
    progress("end");
    $display("%0d passed, %0d failed", passed, failed + u_probes.errors);
    if (failed != 0 || u_probes.errors != 0) $fatal(1, "tb_top: %s FAIL", test_name);
    $finish;
  end

endmodule
