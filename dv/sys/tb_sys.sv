// System testbench: cache and DRAM controller

`define SYS_PORT(P, CALL) \
  case (P) \
    0: g_port[0].u_master.CALL; \
    1: g_port[1].u_master.CALL; \
    2: g_port[2].u_master.CALL; \
    default: g_port[3].u_master.CALL; \
  endcase

module tb_sys #(
    parameter int SetsPerSlice = 16
);

  import lnd_pkg::*;
  import lnd_ref_model_pkg::*;

  localparam int LinesPerCache = NumSlices * SetsPerSlice * NumWays;
  localparam int AclkHalf = 1302;
  localparam int NumChannels = lnd_dmc_pkg::NumChannels;
  localparam int NumPhases = lnd_dmc_pkg::NumPhases;
  localparam int CaWidth = lnd_dmc_pkg::CaWidth;
  localparam int DfiDataWidth = lnd_dmc_pkg::DfiDataWidth;
  localparam int DfiMaskWidth = lnd_dmc_pkg::DfiMaskWidth;
  localparam int DfiFreqWidth = lnd_dmc_pkg::DfiFreqWidth;
  localparam int DmcApbAddrWidth = lnd_dmc_pkg::ApbAddrWidth;
  localparam int NumMemIds = 2 ** MemIdWidth;

  // DRAM window of the controller, 2 GiB with 16-bit rows, which holds every cache address
  localparam logic [AddrWidth-1:0] WindowBase = 40'h00_8000_0000;
  localparam logic [8:0] WindowBaseField = 9'h001;

  // The 4266 set: DFI clock, read and write latency in DRAM clocks, frequency code
  localparam int BootSet = 0;
  localparam int SetPeriod = 1876;
  localparam int SetRlTck = 36;
  localparam int SetWlTck = 18;
  localparam int SetCode = 20;

  // Cache registers
  localparam logic [ApbAddrWidth-1:0] RegId = 12'h000;
  localparam logic [ApbAddrWidth-1:0] RegCommitCtrl = 12'h010;
  localparam logic [ApbAddrWidth-1:0] RegShadowMask0 = 12'h040;
  localparam logic [ApbDataWidth-1:0] IdValue = 32'h4C4E_4459;
  localparam logic [ApbDataWidth-1:0] CommitArm = 32'h1;

  // Partitions of the partitioned test
  localparam int PartLow = 1;
  localparam int PartHigh = 2;
  localparam int PartWide = 3;
  localparam int PartUpper = 4;
  localparam int PartOne = 5;
  localparam int PartEmpty = 7;

  // Clocks and resets
  logic aclk = 1'b0;
  logic rst_n = 1'b1;
  logic core_clk;
  logic core_rst_n = 1'b1;
  logic [lnd_dmc_pkg::FreqSetWidth-1:0] clock_set;

  // Cache slave ports
  logic [NumPorts-1:0] s_axi_awvalid;
  logic [NumPorts-1:0] s_axi_awready;
  logic [NumPorts-1:0][IdWidth-1:0] s_axi_awid;
  logic [NumPorts-1:0][AddrWidth-1:0] s_axi_awaddr;
  logic [NumPorts-1:0][7:0] s_axi_awlen;
  logic [NumPorts-1:0][2:0] s_axi_awsize;
  logic [NumPorts-1:0][1:0] s_axi_awburst;
  logic [NumPorts-1:0] s_axi_awlock;
  logic [NumPorts-1:0][3:0] s_axi_awcache;
  logic [NumPorts-1:0][2:0] s_axi_awprot;
  logic [NumPorts-1:0][3:0] s_axi_awqos;
  logic [NumPorts-1:0][3:0] s_axi_awregion;
  logic [NumPorts-1:0][UserWidth-1:0] s_axi_awuser;
  logic [NumPorts-1:0] s_axi_wvalid;
  logic [NumPorts-1:0] s_axi_wready;
  logic [NumPorts-1:0][DataWidth-1:0] s_axi_wdata;
  logic [NumPorts-1:0][StrbWidth-1:0] s_axi_wstrb;
  logic [NumPorts-1:0] s_axi_wlast;
  logic [NumPorts-1:0] s_axi_bvalid;
  logic [NumPorts-1:0] s_axi_bready;
  logic [NumPorts-1:0][IdWidth-1:0] s_axi_bid;
  logic [NumPorts-1:0][1:0] s_axi_bresp;
  logic [NumPorts-1:0] s_axi_arvalid;
  logic [NumPorts-1:0] s_axi_arready;
  logic [NumPorts-1:0][IdWidth-1:0] s_axi_arid;
  logic [NumPorts-1:0][AddrWidth-1:0] s_axi_araddr;
  logic [NumPorts-1:0][7:0] s_axi_arlen;
  logic [NumPorts-1:0][2:0] s_axi_arsize;
  logic [NumPorts-1:0][1:0] s_axi_arburst;
  logic [NumPorts-1:0] s_axi_arlock;
  logic [NumPorts-1:0][3:0] s_axi_arcache;
  logic [NumPorts-1:0][2:0] s_axi_arprot;
  logic [NumPorts-1:0][3:0] s_axi_arqos;
  logic [NumPorts-1:0][3:0] s_axi_arregion;
  logic [NumPorts-1:0][UserWidth-1:0] s_axi_aruser;
  logic [NumPorts-1:0] s_axi_rvalid;
  logic [NumPorts-1:0] s_axi_rready;
  logic [NumPorts-1:0][IdWidth-1:0] s_axi_rid;
  logic [NumPorts-1:0][DataWidth-1:0] s_axi_rdata;
  logic [NumPorts-1:0][1:0] s_axi_rresp;
  logic [NumPorts-1:0] s_axi_rlast;

  // Cache master ports, which are the controller's slave ports
  logic [NumSlices-1:0] m_axi_awvalid;
  logic [NumSlices-1:0] m_axi_awready;
  logic [NumSlices-1:0][MemIdWidth-1:0] m_axi_awid;
  logic [NumSlices-1:0][AddrWidth-1:0] m_axi_awaddr;
  logic [NumSlices-1:0][7:0] m_axi_awlen;
  logic [NumSlices-1:0][2:0] m_axi_awsize;
  logic [NumSlices-1:0][1:0] m_axi_awburst;
  logic [NumSlices-1:0][3:0] m_axi_awcache;
  logic [NumSlices-1:0][2:0] m_axi_awprot;
  logic [NumSlices-1:0] m_axi_wvalid;
  logic [NumSlices-1:0] m_axi_wready;
  logic [NumSlices-1:0][DataWidth-1:0] m_axi_wdata;
  logic [NumSlices-1:0][StrbWidth-1:0] m_axi_wstrb;
  logic [NumSlices-1:0] m_axi_wlast;
  logic [NumSlices-1:0] m_axi_bvalid;
  logic [NumSlices-1:0] m_axi_bready;
  logic [NumSlices-1:0][MemIdWidth-1:0] m_axi_bid;
  logic [NumSlices-1:0][1:0] m_axi_bresp;
  logic [NumSlices-1:0] m_axi_arvalid;
  logic [NumSlices-1:0] m_axi_arready;
  logic [NumSlices-1:0][MemIdWidth-1:0] m_axi_arid;
  logic [NumSlices-1:0][AddrWidth-1:0] m_axi_araddr;
  logic [NumSlices-1:0][7:0] m_axi_arlen;
  logic [NumSlices-1:0][2:0] m_axi_arsize;
  logic [NumSlices-1:0][1:0] m_axi_arburst;
  logic [NumSlices-1:0][3:0] m_axi_arcache;
  logic [NumSlices-1:0][2:0] m_axi_arprot;
  logic [NumSlices-1:0] m_axi_rvalid;
  logic [NumSlices-1:0] m_axi_rready;
  logic [NumSlices-1:0][MemIdWidth-1:0] m_axi_rid;
  logic [NumSlices-1:0][DataWidth-1:0] m_axi_rdata;
  logic [NumSlices-1:0][1:0] m_axi_rresp;
  logic [NumSlices-1:0] m_axi_rlast;

  // Controller inputs the cache does not drive
  logic [NumSlices-1:0] mem_lock_none = '0;
  logic [NumSlices-1:0][3:0] mem_qos_none = '0;
  logic [NumSlices-1:0][3:0] mem_region_none = '0;

  // Cache APB, frame sync and interrupt
  logic psel;
  logic penable;
  logic pwrite;
  logic [ApbAddrWidth-1:0] paddr;
  logic [ApbDataWidth-1:0] pwdata;
  logic [ApbDataWidth-1:0] prdata;
  logic pready;
  logic pslverr;
  logic frame_sync;
  logic irq;

  // Controller APB and interrupt
  logic dmc_psel;
  logic dmc_penable;
  logic dmc_pwrite;
  logic [DmcApbAddrWidth-1:0] dmc_paddr;
  logic [31:0] dmc_pwdata;
  logic [31:0] dmc_prdata;
  logic dmc_pready;
  logic dmc_pslverr;
  logic dmc_irq;

  // DFI
  logic [NumChannels-1:0] dfi_reset_n;
  logic [NumChannels-1:0][NumPhases-1:0] dfi_cke;
  logic [NumChannels-1:0][NumPhases-1:0] dfi_cs;
  logic [NumChannels-1:0][NumPhases-1:0][CaWidth-1:0] dfi_address;
  logic [NumChannels-1:0] dfi_wrdata_en;
  logic [NumChannels-1:0][DfiDataWidth-1:0] dfi_wrdata;
  logic [NumChannels-1:0][DfiMaskWidth-1:0] dfi_wrdata_mask;
  logic [NumChannels-1:0] dfi_rddata_en;
  logic [NumChannels-1:0][DfiDataWidth-1:0] dfi_rddata;
  logic [NumChannels-1:0] dfi_rddata_valid;
  logic [NumChannels-1:0] dfi_init_start;
  logic [NumChannels-1:0][DfiFreqWidth-1:0] dfi_frequency;
  logic [NumChannels-1:0] dfi_init_complete;
  logic [NumChannels-1:0] dfi_phyupd_req;
  logic [NumChannels-1:0] dfi_phyupd_ack;
  logic [NumChannels-1:0] dfi_ctrlupd_req;
  logic [NumChannels-1:0] dfi_ctrlupd_ack;

  // Test state
  lnd_ref_model model;
  lnd_dram_image dram;
  string test_name;
  int seed;
  int passed = 0;
  int failed = 0;
  longint cycle = 0;
  longint cycle_limit;
  part_masks_t active_masks;
  lnd_dmc_pkg::timing_t boot_timing;
  lnd_dmc_pkg::set_mrs_t boot_mrs;

  // Controller knobs, set from plusargs before initialization
  int cfg_wr_high = 24;
  int cfg_wr_low = 8;
  int cfg_batch_budget = 200;
  int cfg_age_limit = 64;
  int cfg_page_idle = 0;
  int cfg_pd_idle = 0;
  int cfg_sr_idle = 0;
  int cfg_zq_interval = 200;
  int cfg_mr4_interval = 16;
  int cfg_ctrlupd_interval = 0;
  int cfg_init_response = 24;
  bit cfg_all_bank = 0;

  // Clock, cycle count and watchdog
  always #(AclkHalf) aclk = ~aclk;

  always @(posedge aclk) cycle <= cycle + 1;

  initial begin
    if (!$value$plusargs("max_cycles=%d", cycle_limit)) cycle_limit = 300_000;
    wait (cycle >= cycle_limit);
    $display("ERROR: tb_sys: watchdog, no end after %0d cycles", cycle_limit);
    report_open();
    begin
      logic [31:0] status;
      logic [31:0] irq_status;
      logic slverr;
      u_dmc_apb.read(lnd_dmc_pkg::RegStatus, status, slverr);
      u_dmc_apb.read(lnd_dmc_pkg::RegIrqStatus, irq_status, slverr);
      $display("tb_sys: controller STATUS %h, IRQ_STATUS %h", status, irq_status);
    end
    close_models();
    $display("tb_sys: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_sys: hang");
  end

  // Cache
  lnd_llc #(
      .SetsPerSlice(SetsPerSlice)
  ) u_llc (
      .clk           (aclk),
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

  // DRAM controller, on the cache clock
  lnd_dmc u_dmc (
      .aclk             (aclk),
      .aresetn          (rst_n),
      .core_clk         (core_clk),
      .core_rst_n       (core_rst_n),
      .s_axi_awvalid    (m_axi_awvalid),
      .s_axi_awready    (m_axi_awready),
      .s_axi_awid       (m_axi_awid),
      .s_axi_awaddr     (m_axi_awaddr),
      .s_axi_awlen      (m_axi_awlen),
      .s_axi_awsize     (m_axi_awsize),
      .s_axi_awburst    (m_axi_awburst),
      .s_axi_awlock     (mem_lock_none),
      .s_axi_awcache    (m_axi_awcache),
      .s_axi_awprot     (m_axi_awprot),
      .s_axi_awqos      (mem_qos_none),
      .s_axi_awregion   (mem_region_none),
      .s_axi_wvalid     (m_axi_wvalid),
      .s_axi_wready     (m_axi_wready),
      .s_axi_wdata      (m_axi_wdata),
      .s_axi_wstrb      (m_axi_wstrb),
      .s_axi_wlast      (m_axi_wlast),
      .s_axi_bvalid     (m_axi_bvalid),
      .s_axi_bready     (m_axi_bready),
      .s_axi_bid        (m_axi_bid),
      .s_axi_bresp      (m_axi_bresp),
      .s_axi_arvalid    (m_axi_arvalid),
      .s_axi_arready    (m_axi_arready),
      .s_axi_arid       (m_axi_arid),
      .s_axi_araddr     (m_axi_araddr),
      .s_axi_arlen      (m_axi_arlen),
      .s_axi_arsize     (m_axi_arsize),
      .s_axi_arburst    (m_axi_arburst),
      .s_axi_arlock     (mem_lock_none),
      .s_axi_arcache    (m_axi_arcache),
      .s_axi_arprot     (m_axi_arprot),
      .s_axi_arqos      (mem_qos_none),
      .s_axi_arregion   (mem_region_none),
      .s_axi_rvalid     (m_axi_rvalid),
      .s_axi_rready     (m_axi_rready),
      .s_axi_rid        (m_axi_rid),
      .s_axi_rdata      (m_axi_rdata),
      .s_axi_rresp      (m_axi_rresp),
      .s_axi_rlast      (m_axi_rlast),
      .psel             (dmc_psel),
      .penable          (dmc_penable),
      .pwrite           (dmc_pwrite),
      .paddr            (dmc_paddr),
      .pwdata           (dmc_pwdata),
      .prdata           (dmc_prdata),
      .pready           (dmc_pready),
      .pslverr          (dmc_pslverr),
      .irq              (dmc_irq),
      .dfi_reset_n      (dfi_reset_n),
      .dfi_cke          (dfi_cke),
      .dfi_cs           (dfi_cs),
      .dfi_address      (dfi_address),
      .dfi_wrdata_en    (dfi_wrdata_en),
      .dfi_wrdata       (dfi_wrdata),
      .dfi_wrdata_mask  (dfi_wrdata_mask),
      .dfi_rddata_en    (dfi_rddata_en),
      .dfi_rddata       (dfi_rddata),
      .dfi_rddata_valid (dfi_rddata_valid),
      .dfi_init_start   (dfi_init_start),
      .dfi_frequency    (dfi_frequency),
      .dfi_init_complete(dfi_init_complete),
      .dfi_phyupd_req   (dfi_phyupd_req),
      .dfi_phyupd_ack   (dfi_phyupd_ack),
      .dfi_ctrlupd_req  (dfi_ctrlupd_req),
      .dfi_ctrlupd_ack  (dfi_ctrlupd_ack)
  );

  // Masters of the cache ports
  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    lnd_axi_master_bfm #(
        .PortIndex(p)
    ) u_master (
        .clk     (aclk),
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

  lnd_apb_master_bfm u_apb (
      .clk    (aclk),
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
      .clk       (aclk),
      .rst_n     (rst_n),
      .frame_sync(frame_sync)
  );

  // The controller's bridge waits for the register crossing, so its PREADY comes late
  lnd_apb_master_bfm #(
      .AddrWidth (DmcApbAddrWidth),
      .DataWidth (32),
      .ReadyLimit(400)
  ) u_dmc_apb (
      .clk    (aclk),
      .rst_n  (1'b1),
      .psel   (dmc_psel),
      .penable(dmc_penable),
      .pwrite (dmc_pwrite),
      .paddr  (dmc_paddr),
      .pwdata (dmc_pwdata),
      .prdata (dmc_prdata),
      .pready (dmc_pready),
      .pslverr(dmc_pslverr)
  );

  // PHY, core clock and the two channels
  lnd_dmc_phy_clock u_phy (
      .core_clk         (core_clk),
      .clock_set        (clock_set),
      .dfi_init_start   (dfi_init_start),
      .dfi_frequency    (dfi_frequency),
      .dfi_init_complete(dfi_init_complete),
      .dfi_phyupd_req   (dfi_phyupd_req),
      .dfi_phyupd_ack   (dfi_phyupd_ack),
      .dfi_ctrlupd_req  (dfi_ctrlupd_req),
      .dfi_ctrlupd_ack  (dfi_ctrlupd_ack),
      .dfi_cs           (dfi_cs),
      .dfi_address      (dfi_address),
      .dfi_rddata_en    (dfi_rddata_en),
      .dfi_wrdata_en    (dfi_wrdata_en)
  );

  for (genvar c = 0; c < NumChannels; c++) begin : g_chan
    lnd_lpddr4_model #(
        .Channel(c)
    ) u_dram (
        .clk          (core_clk),
        .clock_set    (clock_set),
        .init_complete(dfi_init_complete[c]),
        .reset_n      (dfi_reset_n[c]),
        .cke          (dfi_cke[c]),
        .cs           (dfi_cs[c]),
        .address      (dfi_address[c]),
        .wrdata_en    (dfi_wrdata_en[c]),
        .wrdata       (dfi_wrdata[c]),
        .wrdata_mask  (dfi_wrdata_mask[c]),
        .rddata_en    (dfi_rddata_en[c]),
        .rddata       (dfi_rddata[c]),
        .rddata_valid (dfi_rddata_valid[c])
    );
  end

  // Flops that start in a random state under a core reset that is already low see no falling
  // edge and reset only at the first clock edge, which the PHY and device models sample. Hold the
  // DFI control outputs at their reset values across that edge.
  initial begin
    force dfi_reset_n = '0;
    force dfi_cke = '0;
    force dfi_cs = '0;
    force dfi_wrdata_en = '0;
    force dfi_rddata_en = '0;
    force dfi_init_start = '0;
    force dfi_phyupd_ack = '0;
    force dfi_ctrlupd_req = '0;
    @(posedge core_clk);
    #1;
    release dfi_reset_n;
    release dfi_cke;
    release dfi_cs;
    release dfi_wrdata_en;
    release dfi_rddata_en;
    release dfi_init_start;
    release dfi_phyupd_ack;
    release dfi_ctrlupd_req;
  end

  // Checks and summary

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("ERROR: tb_sys: [cycle %0d] check failed: %s", cycle, what);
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

  function automatic int device_errors();
    return g_chan[0].u_dram.errors + g_chan[1].u_dram.errors + u_phy.errors;
  endfunction

  function automatic longint device_refreshes(int channel);
    if (channel == 0) return g_chan[0].u_dram.refab_count + g_chan[0].u_dram.refpb_count;
    return g_chan[1].u_dram.refab_count + g_chan[1].u_dram.refpb_count;
  endfunction

  function automatic longint device_commands();
    return g_chan[0].u_dram.commands + g_chan[1].u_dram.commands;
  endfunction

  // Line address of a byte address
  function automatic line_addr_t line_of(logic [AddrWidth-1:0] address);
    return address[AddrWidth-1:LineOffsetBits];
  endfunction

  // Memory side: the cache's requests as the controller sees them

  // One write-back at the controller's pins
  typedef struct {
    int slice;
    logic [MemIdWidth-1:0] id;
    line_addr_t line;
    line_data_t data;
    line_strb_t strb;
    int beats;
    bit w_done;
    bit b_done;
  } mem_write_t;

  mem_write_t mem_writes[int];
  int mem_write_next = 0;
  int aw_wait_data[NumSlices][$];
  int b_wait[NumSlices][$];
  int open_writes_of_line[line_addr_t][$];
  logic [DataWidth-1:0] early_wdata[NumSlices][$];
  logic [StrbWidth-1:0] early_wstrb[NumSlices][$];
  logic early_wlast[NumSlices][$];

  // One fill at the controller's pins. A byte may hold its DRAM value at the AR handshake or
  // the value of a write-back that was in flight while the read was.
  line_addr_t fill_line[int];
  line_data_t fill_base[int];
  line_data_t fill_data[int];
  int fill_beats[int];
  longint fill_start[int];
  int fill_writes[int][$];
  int fill_next = 0;
  int fill_fifo[NumSlices][NumMemIds][$];
  int open_fills_of_line[line_addr_t][$];

  // Counts of the memory side
  int mem_reads_open[NumSlices];
  int mem_writes_open[NumSlices];
  longint mem_last_activity = 0;
  longint fills_checked = 0;
  longint fills_total = 0;
  longint writebacks_total = 0;
  longint fill_wait_sum = 0;
  longint fill_wait_max = 0;
  int mem_message_count = 0;
  bit written_lines[line_addr_t];

  // Lines that the image holds with the device's initial content
  logic [AddrWidth-1:0] preload_low = '0;
  logic [AddrWidth-1:0] preload_high = '0;
  int outside_preload = 0;

  function automatic void mem_fail(string what);
    failed++;
    mem_message_count++;
    if (mem_message_count <= 20)
      $display("ERROR: tb_sys: [cycle %0d] memory side: %s", cycle, what);
  endfunction

  // Initial content of a line in the device model
  function automatic line_data_t device_pattern(line_addr_t line);
    lnd_dmc_ref_model_pkg::dram_loc_t loc;
    loc = lnd_dmc_ref_model_pkg::locate(line, 1'b0);
    return lnd_dmc_ref_model_pkg::pattern_line(loc.channel, loc.bank, loc.row, loc.col);
  endfunction

  // Give the image every line of a range with the device's content, before traffic starts
  function automatic void preload_range(logic [AddrWidth-1:0] low, logic [AddrWidth-1:0] high);
    for (logic [AddrWidth-1:0] address = low; address < high; address += LineBytes) begin
      dram.preload(line_of(address), device_pattern(line_of(address)));
    end
    preload_low  = low;
    preload_high = high;
  endfunction

  // A line outside the preloaded range would read as the cache's own pattern in the model
  function automatic void note_line(logic [AddrWidth-1:0] address);
    if (address >= preload_low && address < preload_high) return;
    if (dram.lines.exists(line_of(address))) return;
    outside_preload++;
    dram.preload(line_of(address), device_pattern(line_of(address)));
  endfunction

  function automatic void check_request(string channel, int slice, logic [AddrWidth-1:0] address,
                                        logic [7:0] len, logic [2:0] size, logic [1:0] burst);
    if (address[AddrWidth-1:31] != WindowBaseField) begin
      mem_fail($sformatf("slice %0d %s address %h outside the DRAM window", slice, channel, address
               ));
    end
    if (len != 8'd1 || size != 3'd5 || burst != BurstIncr || address[5:0] != '0) begin
      mem_fail($sformatf(
               "slice %0d %s burst %h len %0d size %0d type %0d is not one line",
               slice,
               channel,
               address,
               len,
               size,
               burst
               ));
    end
  endfunction

  // Compare a finished fill byte by byte
  function automatic void check_fill(int slice, int fill);
    int bad;
    int first_bad;
    bad = 0;
    first_bad = -1;
    for (int index = 0; index < LineBytes; index++) begin
      logic [7:0] value;
      bit legal;
      value = fill_data[fill][index*8+:8];
      legal = value === fill_base[fill][index*8+:8];
      foreach (fill_writes[fill][candidate]) begin
        mem_write_t write;
        write = mem_writes[fill_writes[fill][candidate]];
        if (write.w_done && write.strb[index] && write.data[index*8+:8] === value) legal = 1'b1;
      end
      if (!legal) begin
        bad++;
        if (first_bad < 0) first_bad = index;
      end
    end
    fills_checked++;
    if (bad == 0) begin
      passed++;
    end else begin
      mem_fail($sformatf(
               "slice %0d fill of line %h returned %0d wrong bytes, first byte %0d is %h, DRAM held %h",
               slice,
               fill_line[fill],
               bad,
               first_bad,
               fill_data[fill][first_bad*8+:8],
               fill_base[fill][first_bad*8+:8]
               ));
    end
  endfunction

  // Forget a closed fill or write of a line
  function automatic void close_fill_of_line(line_addr_t line, int fill);
    foreach (open_fills_of_line[line][index]) begin
      if (open_fills_of_line[line][index] == fill) begin
        open_fills_of_line[line].delete(index);
        break;
      end
    end
    if (open_fills_of_line[line].size() == 0) open_fills_of_line.delete(line);
  endfunction

  function automatic void close_write_of_line(line_addr_t line, int serial);
    foreach (open_writes_of_line[line][index]) begin
      if (open_writes_of_line[line][index] == serial) begin
        open_writes_of_line[line].delete(index);
        break;
      end
    end
    if (open_writes_of_line[line].size() == 0) open_writes_of_line.delete(line);
  endfunction

  // Handshakes in the order the controller's queues may see them: AW and W, AR, R, B
  always @(posedge aclk) begin
    if (rst_n) begin
      for (int s = 0; s < NumSlices; s++) begin
        if (m_axi_arvalid[s] || m_axi_awvalid[s] || m_axi_wvalid[s] || m_axi_rvalid[s] ||
            m_axi_bvalid[s]) begin
          mem_last_activity = cycle;
        end

        // Write address
        if (m_axi_awvalid[s] && m_axi_awready[s]) begin
          mem_write_t write;
          int serial;
          check_request("AW", s, m_axi_awaddr[s], m_axi_awlen[s], m_axi_awsize[s],
                        m_axi_awburst[s]);
          note_line(m_axi_awaddr[s]);
          serial = mem_write_next++;
          write.slice = s;
          write.id = m_axi_awid[s];
          write.line = line_of(m_axi_awaddr[s]);
          write.data = '0;
          write.strb = '0;
          write.beats = 0;
          write.w_done = 1'b0;
          write.b_done = 1'b0;
          mem_writes[serial] = write;
          aw_wait_data[s].push_back(serial);
          b_wait[s].push_back(serial);
          open_writes_of_line[write.line].push_back(serial);
          if (open_fills_of_line.exists(write.line)) begin
            foreach (open_fills_of_line[write.line][index]) begin
              fill_writes[open_fills_of_line[write.line][index]].push_back(serial);
            end
          end
          mem_writes_open[s]++;
          writebacks_total++;
        end

        // Write data, in AW order
        if (m_axi_wvalid[s] && m_axi_wready[s]) begin
          early_wdata[s].push_back(m_axi_wdata[s]);
          early_wstrb[s].push_back(m_axi_wstrb[s]);
          early_wlast[s].push_back(m_axi_wlast[s]);
        end
        while (early_wdata[s].size() > 0 && aw_wait_data[s].size() > 0) begin
          int   serial;
          int   beat;
          logic last;
          serial = aw_wait_data[s][0];
          beat = mem_writes[serial].beats;
          mem_writes[serial].data[beat*DataWidth+:DataWidth] = early_wdata[s].pop_front();
          mem_writes[serial].strb[beat*StrbWidth+:StrbWidth] = early_wstrb[s].pop_front();
          last = early_wlast[s].pop_front();
          mem_writes[serial].beats = beat + 1;
          if (last != (beat == 1)) begin
            mem_fail($sformatf("slice %0d WLAST %0d on beat %0d", s, last, beat));
          end
          if (beat == 1) begin
            mem_writes[serial].w_done = 1'b1;
            void'(aw_wait_data[s].pop_front());
          end
        end

        // Read address
        if (m_axi_arvalid[s] && m_axi_arready[s]) begin
          int fill;
          line_addr_t line;
          int none[$];
          check_request("AR", s, m_axi_araddr[s], m_axi_arlen[s], m_axi_arsize[s],
                        m_axi_arburst[s]);
          note_line(m_axi_araddr[s]);
          line = line_of(m_axi_araddr[s]);
          fill = fill_next++;
          fill_line[fill] = line;
          fill_base[fill] = dram.read_line(line);
          fill_data[fill] = '0;
          fill_beats[fill] = 0;
          fill_start[fill] = cycle;
          fill_writes[fill] = none;
          if (open_writes_of_line.exists(line)) begin
            foreach (open_writes_of_line[line][index]) begin
              fill_writes[fill].push_back(open_writes_of_line[line][index]);
            end
          end
          open_fills_of_line[line].push_back(fill);
          fill_fifo[s][m_axi_arid[s]].push_back(fill);
          dram.note_read(line);
          mem_reads_open[s]++;
          fills_total++;
        end

        // Read data: whole lines, in order within an ID
        if (m_axi_rvalid[s] && m_axi_rready[s]) begin
          int fill;
          int beat;
          if (fill_fifo[s][m_axi_rid[s]].size() == 0) begin
            mem_fail($sformatf("slice %0d R beat of ID %h with no read open", s, m_axi_rid[s]));
          end else begin
            fill = fill_fifo[s][m_axi_rid[s]][0];
            beat = fill_beats[fill];
            fill_data[fill][beat*DataWidth+:DataWidth] = m_axi_rdata[s];
            fill_beats[fill] = beat + 1;
            if (m_axi_rresp[s] != RespOkay) begin
              mem_fail(
                  $sformatf(
                  "slice %0d fill of line %h answered RRESP %0d", s, fill_line[fill], m_axi_rresp[s]
                  ));
            end
            if (m_axi_rlast[s] != (beat == 1)) begin
              mem_fail($sformatf(
                       "slice %0d RLAST %0d on beat %0d of line %h",
                       s,
                       m_axi_rlast[s],
                       beat,
                       fill_line[fill]
                       ));
            end
            if (m_axi_rlast[s] || beat == 1) begin
              longint waited;
              waited = cycle - fill_start[fill];
              fill_wait_sum += waited;
              if (waited > fill_wait_max) fill_wait_max = waited;
              check_fill(s, fill);
              void'(fill_fifo[s][m_axi_rid[s]].pop_front());
              close_fill_of_line(fill_line[fill], fill);
              fill_line.delete(fill);
              fill_base.delete(fill);
              fill_data.delete(fill);
              fill_beats.delete(fill);
              fill_start.delete(fill);
              fill_writes.delete(fill);
              mem_reads_open[s]--;
            end
          end
        end

        // Write response: the oldest write of its ID lands in the image
        if (m_axi_bvalid[s] && m_axi_bready[s]) begin
          int found;
          found = -1;
          foreach (b_wait[s][index]) begin
            if (found < 0 && mem_writes[b_wait[s][index]].id == m_axi_bid[s]) found = index;
          end
          if (found < 0) begin
            mem_fail($sformatf("slice %0d B of ID %h with no write open", s, m_axi_bid[s]));
          end else begin
            int serial;
            mem_write_t write;
            serial = b_wait[s][found];
            b_wait[s].delete(found);
            write = mem_writes[serial];
            if (!write.w_done) begin
              mem_fail($sformatf("slice %0d B of line %h before its last W beat", s, write.line));
            end
            if (m_axi_bresp[s] != RespOkay) begin
              mem_fail($sformatf(
                       "slice %0d write-back of line %h answered BRESP %0d",
                       s,
                       write.line,
                       m_axi_bresp[s]
                       ));
              dram.write_failed(s, write.line, write.data, write.strb);
            end else begin
              passed++;
              dram.write_line(write.line, write.data, write.strb);
              if (write.strb != '0) written_lines[write.line] = 1'b1;
            end
            mem_writes[serial].b_done = 1'b1;
            close_write_of_line(write.line, serial);
            mem_writes_open[s]--;
          end
        end
      end
    end
  end

  // Drop write records that no open fill can still name
  always @(posedge aclk) begin
    if (cycle % 4096 == 0) begin
      int keep[int];
      keep.delete();
      foreach (fill_writes[fill])
      foreach (fill_writes[fill][index]) keep[fill_writes[fill][index]] = 1;
      foreach (mem_writes[serial]) begin
        if (mem_writes[serial].b_done && !keep.exists(serial)) mem_writes.delete(serial);
      end
    end
  end

  // Bytes returned after a consume-once drop must be brought by a write-back within this time
  always @(posedge aclk) begin
    if (model != null && cycle % 4096 == 0) model.check_obligations(cycle_t'(cycle), 50_000);
  end

  // Requests still open at the controller's pins, for a hang
  function automatic void report_open();
    for (int s = 0; s < NumSlices; s++) begin
      $display("tb_sys: slice %0d has %0d fills and %0d write-backs open at the controller", s,
               mem_reads_open[s], mem_writes_open[s]);
    end
    foreach (fill_start[fill]) begin
      $display("tb_sys: fill of line %h open since cycle %0d, %0d beats in", fill_line[fill],
               fill_start[fill], fill_beats[fill]);
    end
    foreach (mem_writes[serial]) begin
      if (!mem_writes[serial].b_done) begin
        $display("tb_sys: write-back of line %h by slice %0d ID %h open, %0d beats in",
                 mem_writes[serial].line, mem_writes[serial].slice, mem_writes[serial].id,
                 mem_writes[serial].beats);
      end
    end
  endfunction

  // Pin rules between the blocks

  // The cache always takes R and B
  assert property (@(posedge aclk) disable iff (!rst_n) (m_axi_rvalid & ~m_axi_rready) == '0)
  else $error("tb_sys: RREADY low on a cache master port with RVALID high");
  assert property (@(posedge aclk) disable iff (!rst_n) (m_axi_bvalid & ~m_axi_bready) == '0)
  else $error("tb_sys: BREADY low on a cache master port with BVALID high");

  // Requests and responses held until taken, outputs known out of reset
  for (genvar s = 0; s < NumSlices; s++) begin : g_pin_rules
    assert property (@(posedge aclk) disable iff (!rst_n) m_axi_arvalid[s] && !m_axi_arready[s]
                     |=> m_axi_arvalid[s] && $stable(
        {m_axi_arid[s], m_axi_araddr[s]}
    ))
    else $error("tb_sys: slice %0d AR changed while waiting", s);
    assert property (@(posedge aclk) disable iff (!rst_n) m_axi_awvalid[s] && !m_axi_awready[s]
                     |=> m_axi_awvalid[s] && $stable(
        {m_axi_awid[s], m_axi_awaddr[s]}
    ))
    else $error("tb_sys: slice %0d AW changed while waiting", s);
    assert property (@(posedge aclk) disable iff (!rst_n) m_axi_wvalid[s] && !m_axi_wready[s]
                     |=> m_axi_wvalid[s] && $stable(
        {m_axi_wdata[s], m_axi_wstrb[s], m_axi_wlast[s]}
    ))
    else $error("tb_sys: slice %0d W changed while waiting", s);
    assert property (@(posedge aclk) disable iff (!rst_n) !$isunknown(
        {m_axi_awready[s], m_axi_wready[s], m_axi_arready[s], m_axi_bvalid[s], m_axi_rvalid[s]}
    ))
    else $error("tb_sys: slice %0d controller handshake output unknown", s);
    assert property (@(posedge aclk) disable iff (!rst_n) m_axi_rvalid[s] |-> !$isunknown(
        {m_axi_rid[s], m_axi_rresp[s], m_axi_rlast[s]}
    ))
    else $error("tb_sys: slice %0d R payload unknown", s);
  end

  // Wait until no port has a burst live and the controller has been quiet for a while
  logic [NumPorts-1:0] traffic_run = '0;

  function automatic bit memory_idle();
    foreach (mem_reads_open[s]) if (mem_reads_open[s] != 0 || mem_writes_open[s] != 0) return 0;
    return 1;
  endfunction

  function automatic bit masters_idle();
    return g_port[0].u_master.live.size() == 0 && g_port[1].u_master.live.size() == 0 &&
        g_port[2].u_master.live.size() == 0 && g_port[3].u_master.live.size() == 0 &&
        traffic_run == '0;
  endfunction

  task automatic wait_quiet(int quiet_cycles = 40);
    longint start;
    start = cycle;
    while (!(masters_idle() && memory_idle() && cycle - mem_last_activity > quiet_cycles)) begin
      @(posedge aclk);
      if (cycle - start > 200000) begin
        check(0, "system did not go quiet within 200000 cycles");
        return;
      end
    end
  endtask

  // Progress line, also printed every 20000 cycles while a test runs
  function automatic void progress(string what);
    $display(
        "tb_sys: [cycle %0d] %s: %0d lines done, %0d fills (%0d compared), %0d write-backs, %0d DRAM commands, model %0d reads checked, %0d errors, %0d passed, %0d failed",
        cycle, what, lines_done(), fills_total, fills_checked, writebacks_total, device_commands(),
        model.checks, model.errors, passed, failed);
  endfunction

  initial begin
    forever begin
      repeat (20000) @(posedge aclk);
      if (model != null) progress("running");
    end
  end

  // Random traffic on one port, run by a server per port so that each model task has one caller
  int traffic_count[NumPorts];
  logic [AddrWidth-1:0] traffic_base[NumPorts];
  logic [AddrWidth-1:0] traffic_span[NumPorts];

  for (genvar p = 0; p < NumPorts; p++) begin : g_traffic
    initial begin
      forever begin
        @(posedge aclk);
        if (traffic_run[p]) begin
          g_port[p].u_master.random_traffic(traffic_count[p], traffic_base[p], traffic_span[p]);
          traffic_run[p] = 1'b0;
        end
      end
    end
  end

  task automatic traffic_all(int count, logic [AddrWidth-1:0] base[NumPorts],
                             logic [AddrWidth-1:0] span[NumPorts]);
    for (int p = 0; p < NumPorts; p++) begin
      traffic_count[p] = count;
      traffic_base[p]  = base[p];
      traffic_span[p]  = span[p];
    end
    traffic_run = '1;
    while (traffic_run != '0) @(posedge aclk);
  endtask

  // Master model settings for every port: gaps and backpressure in percent
  task automatic masters_timing(int gap_pct, int ready_pct, bit w_early);
    for (int p = 0; p < NumPorts; p++) begin
      `SYS_PORT(p, cfg_ar_gap_pct = gap_pct)
      `SYS_PORT(p, cfg_aw_gap_pct = gap_pct)
      `SYS_PORT(p, cfg_w_gap_pct = gap_pct)
      `SYS_PORT(p, cfg_rready_pct = ready_pct)
      `SYS_PORT(p, cfg_bready_pct = ready_pct)
      `SYS_PORT(p, cfg_w_early = w_early)
    end
  endtask

  // Cache registers

  task automatic reg_write(logic [ApbAddrWidth-1:0] address, logic [ApbDataWidth-1:0] data);
    logic slverr;
    u_apb.write(address, data, slverr);
    check(!slverr, $sformatf("cache register write %h without PSLVERR", address));
  endtask

  task automatic reg_read(logic [ApbAddrWidth-1:0] address, output logic [ApbDataWidth-1:0] data);
    logic slverr;
    u_apb.read(address, data, slverr);
    check(!slverr, $sformatf("cache register read %h without PSLVERR", address));
  endtask

  // Write shadow masks and commit them by an armed frame-sync pulse
  task automatic commit_masks(part_masks_t masks);
    for (int part = 0; part < NumParts; part++) begin
      reg_write(RegShadowMask0 + ApbAddrWidth'(4 * part), ApbDataWidth'(masks[part]));
    end
    reg_write(RegCommitCtrl, CommitArm);
    u_frame_sync.pulse();
    void'(model.commit_masks(masks, cycle_t'(u_frame_sync.last_sample_cycle)));
    active_masks = masks;
    repeat (2) @(posedge aclk);
  endtask

  // Controller registers

  task automatic dmc_write(logic [DmcApbAddrWidth-1:0] address, logic [31:0] data);
    logic slverr;
    u_dmc_apb.write(address, data, slverr);
    check(!slverr, $sformatf("controller register write %h without PSLVERR", address));
  endtask

  task automatic dmc_read(logic [DmcApbAddrWidth-1:0] address, output logic [31:0] data);
    logic slverr;
    u_dmc_apb.read(address, data, slverr);
    check(!slverr, $sformatf("controller register read %h without PSLVERR", address));
  endtask

  // DFI clocks of a time in nanoseconds, at least one
  function automatic int clocks(real ns);
    int value;
    value = int'($ceil(ns * 1000.0 / real'(SetPeriod)));
    return value < 1 ? 1 : value;
  endfunction

  function automatic int at_least(int value, int floor);
    return value < floor ? floor : value;
  endfunction

  // The 4266 set from its nanosecond figures
  function automatic void build_boot_set();
    lnd_dmc_pkg::timing_t t;
    t.rcd = 8'(clocks(18.0));
    t.rp_pb = 8'(clocks(18.0));
    t.rp_ab = 8'(clocks(21.0));
    t.ras = 8'(clocks(42.0));
    t.rc = 8'(clocks(60.0));
    t.rrd = 8'(clocks(7.5));
    t.faw = 8'(clocks(30.0));
    t.ccd = 8'd2;
    t.ccdmw = 8'd8;
    t.rtw = 8'((SetRlTck + 16 + 8 - SetWlTck + 3) / 4 + 1);
    t.wtr = 8'((SetWlTck + 16 + 3) / 4 + clocks(10.0));
    t.rtp = 8'(clocks(7.5) + 2);
    t.wr_pre = 8'((SetWlTck + 16 + 3) / 4 + clocks(18.0) + 1);
    t.rfc_ab = 8'(clocks(280.0));
    t.rfc_pb = 8'(clocks(140.0));
    t.pbr2pbr = 8'(clocks(90.0));
    t.mrw = 8'(at_least(clocks(10.0), 3));
    t.mrr = 8'd2;
    t.xp = 8'(at_least(clocks(7.5), 2));
    t.cke = 8'(clocks(7.5));
    t.sr = 8'(clocks(15.0));
    t.xsr = 8'(clocks(287.5));
    t.zqlat = 8'(at_least(clocks(30.0), 2));
    t.wl = 8'((SetWlTck + 3) / 4);
    t.rl = 8'((SetRlTck + 3) / 4);
    t.rdlat_max = 8'd6;
    t.refi = 16'(clocks(3904.0));
    t.zqcal = 16'(clocks(1000.0));
    t.fc = 16'(at_least(clocks(250.0), 40));
    boot_timing = t;
    boot_mrs = '{
        mr1: 8'h56,
        mr2: 8'h3F,
        mr3: 8'h31,
        mr11: 8'h44,
        mr12: 8'h4D,
        mr14: 8'h4D,
        mr22: 8'h06,
        dfi_freq: 5'(SetCode)
    };
  endfunction

  // Give the set and the short init waits to the PHY and device models
  function automatic void share_boot_set();
    u_phy.map_code(SetCode, BootSet, SetPeriod);
    u_phy.set_timing[BootSet] = boot_timing;
    g_chan[0].u_dram.set_timing[BootSet] = boot_timing;
    g_chan[0].u_dram.set_mrs[BootSet] = boot_mrs;
    g_chan[1].u_dram.set_timing[BootSet] = boot_timing;
    g_chan[1].u_dram.set_mrs[BootSet] = boot_mrs;
    g_chan[0].u_dram.init_wait_reset = 1;
    g_chan[0].u_dram.init_wait_cke = 1;
    g_chan[1].u_dram.init_wait_reset = 1;
    g_chan[1].u_dram.init_wait_cke = 1;
  endfunction

  function automatic logic [DmcApbAddrWidth-1:0] set_reg(logic [5:0] offset);
    return lnd_dmc_pkg::RegSetBase + DmcApbAddrWidth'(BootSet * lnd_dmc_pkg::SetStride) +
        DmcApbAddrWidth'(offset);
  endfunction

  task automatic program_controller();
    lnd_dmc_pkg::timing_t  t;
    lnd_dmc_pkg::set_mrs_t m;
    t = boot_timing;
    m = boot_mrs;
    dmc_write(set_reg(lnd_dmc_pkg::SetRegCore), {t.ras, t.rp_ab, t.rp_pb, t.rcd});
    dmc_write(set_reg(lnd_dmc_pkg::SetRegBank), {t.ccd, t.faw, t.rrd, t.rc});
    dmc_write(set_reg(lnd_dmc_pkg::SetRegTurn), {t.rtp, t.wtr, t.rtw, t.ccdmw});
    dmc_write(set_reg(lnd_dmc_pkg::SetRegPrecharge), {t.pbr2pbr, t.rfc_pb, t.rfc_ab, t.wr_pre});
    dmc_write(set_reg(lnd_dmc_pkg::SetRegMisc), {t.cke, t.xp, t.mrr, t.mrw});
    dmc_write(set_reg(lnd_dmc_pkg::SetRegPower), {t.rdlat_max, t.zqlat, t.xsr, t.sr});
    dmc_write(set_reg(lnd_dmc_pkg::SetRegLatency), {11'b0, m.dfi_freq, t.rl, t.wl});
    dmc_write(set_reg(lnd_dmc_pkg::SetRegRefi), {16'b0, t.refi});
    dmc_write(set_reg(lnd_dmc_pkg::SetRegZq), {t.fc, t.zqcal});
    dmc_write(set_reg(lnd_dmc_pkg::SetRegMrA), {m.mr11, m.mr3, m.mr2, m.mr1});
    dmc_write(set_reg(lnd_dmc_pkg::SetRegMrB), {8'b0, m.mr22, m.mr14, m.mr12});
    dmc_write(lnd_dmc_pkg::RegConfig, {18'b0, cfg_all_bank, 1'b0, 3'b0, WindowBaseField});
    dmc_write(lnd_dmc_pkg::RegWrMarks, {
              6'b0, 10'(cfg_batch_budget), 2'b0, 6'(cfg_wr_low), 2'b0, 6'(cfg_wr_high)});
    dmc_write(lnd_dmc_pkg::RegSchedLimits, 32'(cfg_age_limit));
    dmc_write(lnd_dmc_pkg::RegPageIdle, 32'(cfg_page_idle));
    dmc_write(lnd_dmc_pkg::RegPowerIdle, {16'(cfg_sr_idle), 16'(cfg_pd_idle)});
    dmc_write(lnd_dmc_pkg::RegZqInterval, 32'(cfg_zq_interval));
    dmc_write(lnd_dmc_pkg::RegMr4Interval, 32'(cfg_mr4_interval));
    dmc_write(lnd_dmc_pkg::RegCtrlupdInterval, 32'(cfg_ctrlupd_interval));
    dmc_write(lnd_dmc_pkg::RegInitWait, {16'd1, 16'd1});
    dmc_write(lnd_dmc_pkg::RegPhyLimits, 32'(cfg_init_response));
    dmc_write(lnd_dmc_pkg::RegIrqEnable, 32'h7F);
    dmc_write(lnd_dmc_pkg::RegSwitch, 32'(BootSet));
  endtask

  // Program the boot set, start initialization and wait for INIT_DONE
  task automatic init_controller();
    logic [31:0] value;
    bit done;
    dmc_read(lnd_dmc_pkg::RegId, value);
    check(value == lnd_dmc_pkg::DmcIdValue, $sformatf("controller ID reads %h", value));
    program_controller();
    dmc_write(lnd_dmc_pkg::RegCtrl, 32'h1);
    done = 0;
    for (int waited = 0; waited < 40000 && !done; waited += 40) begin
      dmc_read(lnd_dmc_pkg::RegIrqStatus, value);
      if (value[lnd_dmc_pkg::IrqInitDone]) done = 1;
      else repeat (32) @(posedge aclk);
    end
    check(done, "controller initialization at the 4266 set done");
    dmc_write(lnd_dmc_pkg::RegIrqStatus, 32'(1) << lnd_dmc_pkg::IrqInitDone);
    dmc_read(lnd_dmc_pkg::RegStatus, value);
    check(value[2:0] == 3'(lnd_dmc_pkg::SeqNormal) && value[8], $sformatf(
          "controller STATUS %h shows Normal and initialized", value));
  endtask

  // Resets: core clock domain first, then the cache clock domain at a falling edge
  task automatic power_on();
    u_phy.start_at(SetCode);
    repeat (20) @(posedge aclk);
    core_rst_n = 1'b1;
    repeat (4) @(posedge aclk);
    @(negedge aclk);
    rst_n = 1'b1;
  endtask

  task automatic wait_ports_open();
    longint start;
    start = cycle;
    while (s_axi_arready[0] !== 1'b1 || s_axi_awready[0] !== 1'b1) begin
      @(posedge aclk);
      if (cycle - start > longint'(SetsPerSlice) + 2000) begin
        check(0, "cache slave ports did not open after reset");
        return;
      end
    end
  endtask

  // Controller counts against the device models, and the device memory against the image
  task automatic check_controller_end();
    logic [31:0] value;
    longint refreshes;
    int wrong;
    int compared;
    longint device_lines;
    // An idle controller may have gone to power-down or self-refresh by now
    dmc_read(lnd_dmc_pkg::RegStatus, value);
    check(
        (value[2:0] == 3'(lnd_dmc_pkg::SeqNormal) || value[2:0] == 3'(lnd_dmc_pkg::SeqPowerDown) ||
           value[2:0] == 3'(lnd_dmc_pkg::SeqSelfRefresh)) && value[13:12] == 2'b00,
        $sformatf(
        "controller STATUS %h: Normal, PowerDown or SelfRefresh, no channel stopped", value));
    dmc_read(lnd_dmc_pkg::RegIrqStatus, value);
    check(
        (value & ((32'(1) << lnd_dmc_pkg::IrqPhyFail) | (32'(1) << lnd_dmc_pkg::IrqRefused) |
                    (32'(1) << lnd_dmc_pkg::IrqRdTimeout) | (32'(1) << lnd_dmc_pkg::IrqMr4Hot)))
          == 0,
        $sformatf("controller IRQ_STATUS %h: no failure, refusal, time-out or MR4 heat", value));
    // Refreshes go on while the register is read, so the count is bracketed by two samples
    for (int c = 0; c < NumChannels; c++) begin
      longint after;
      refreshes = device_refreshes(c);
      dmc_read(
          lnd_dmc_pkg::RegChanCountBase + DmcApbAddrWidth'(c * lnd_dmc_pkg::ChanCountStride)
               + 12'h10,
          value);
      after = device_refreshes(c);
      check(longint'(value) >= refreshes && longint'(value) <= after, $sformatf(
            "REFRESHES of channel %0d is %0d, the device saw %0d to %0d", c, value, refreshes, after
            ));
    end

    // Every line of the window as the image holds it
    wrong = 0;
    compared = 0;
    foreach (dram.lines[line]) begin
      lnd_dmc_ref_model_pkg::dram_loc_t loc;
      line_data_t held;
      loc = lnd_dmc_ref_model_pkg::locate(line, 1'b0);
      if (loc.channel == 0) held = g_chan[0].u_dram.peek_line(loc.bank, loc.row, loc.col);
      else held = g_chan[1].u_dram.peek_line(loc.bank, loc.row, loc.col);
      compared++;
      if (held !== dram.lines[line]) begin
        wrong++;
        if (wrong <= 5) begin
          $display(
              "ERROR: tb_sys: line %h: device channel %0d bank %0d row %h column %0d holds %h, the image %h",
              line, loc.channel, loc.bank, loc.row, loc.col, held, dram.lines[line]);
        end
      end
    end
    check(wrong == 0, $sformatf(
          "device memory matches the image on %0d of %0d lines", compared - wrong, compared));

    // No write landed anywhere but on the lines written at the pins
    device_lines = longint'(g_chan[0].u_dram.mem.size()) + longint'(g_chan[1].u_dram.mem.size());
    check(device_lines == longint'(written_lines.size()), $sformatf(
          "device holds %0d written lines, the pins wrote %0d", device_lines, written_lines.size()
          ));
  endtask

  // Counts of every model, settled into the result
  function automatic void close_models();
    g_chan[0].u_dram.report();
    g_chan[1].u_dram.report();
    u_phy.report();
    $display(
        "tb_sys: debt seen %0d..%0d and %0d..%0d, fills waited %0d cycles on average, %0d at most",
        g_chan[0].u_dram.debt_min, g_chan[0].u_dram.debt_max, g_chan[1].u_dram.debt_min,
        g_chan[1].u_dram.debt_max, fills_checked > 0 ? fill_wait_sum / fills_checked : 0,
        fill_wait_max);
    check(
        device_errors() == 0, $sformatf(
        "device and PHY models saw no timing, refresh or protocol error (%0d seen)", device_errors()
        ));
    check(bfm_errors() == 0, "cache port masters saw no protocol or data error");
    check(model.errors == 0, $sformatf("reference model reports no error (%0d)", model.errors));
    check(u_apb.errors == 0 && u_dmc_apb.errors == 0, "APB masters saw no time-out");
  endfunction

  `include "tb_sys_tests.svh"

  // Test selection and summary
  initial begin
    #1 rst_n = 1'b0;
    core_rst_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    void'($urandom(seed));
    $display("tb_sys: test %s, seed %0d, %0d sets per slice", test_name, seed, SetsPerSlice);
    begin
      int value;
      configure(test_name);
      if ($value$plusargs("mr4_interval=%d", value)) cfg_mr4_interval = value;
      if ($value$plusargs("zq_interval=%d", value)) cfg_zq_interval = value;
      if ($value$plusargs("ctrlupd_interval=%d", value)) cfg_ctrlupd_interval = value;
      if ($value$plusargs("page_idle=%d", value)) cfg_page_idle = value;
      if ($value$plusargs("pd_idle=%d", value)) cfg_pd_idle = value;
      if ($value$plusargs("all_bank=%d", value)) cfg_all_bank = value != 0;
    end
    model = new("model");
    dram  = dram_image();
    for (int p = 0; p < NumPorts; p++) `SYS_PORT(p, model = model)
    active_masks = '1;
    model.reset_masks(active_masks);
    build_boot_set();
    share_boot_set();

    power_on();
    wait_ports_open();
    progress("cache ports open");
    init_controller();
    progress("controller initialized");

    run_test(test_name);

    // Closing checks
    wait_quiet();
    model.check_obligations(cycle_t'(cycle), 0);
    check(model.open_reads() == 0 && model.open_writes() == 0,
          "no reference-model transaction left open");
    check_controller_end();
    close_models();
    check(outside_preload == 0, $sformatf(
          "every line at the controller lies in the preloaded range (%0d outside)", outside_preload
          ));
    progress("end");
    $display(
        "tb_sys: %0d fills compared at the controller, %0d reads checked by the reference model",
        fills_checked, model.checks);
    $display("tb_sys: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_sys: %s FAIL", test_name);
    $finish;
  end

endmodule
