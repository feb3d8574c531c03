// DRAM controller testbench

`define DMC_BFM(port, call) \
  case (port) \
    0: g_port[0].u_bfm.call; \
    1: g_port[1].u_bfm.call; \
    2: g_port[2].u_bfm.call; \
    default: g_port[3].u_bfm.call; \
  endcase

`define DMC_BFM_GET(port, lhs, call) \
  case (port) \
    0: lhs = g_port[0].u_bfm.call; \
    1: lhs = g_port[1].u_bfm.call; \
    2: lhs = g_port[2].u_bfm.call; \
    default: lhs = g_port[3].u_bfm.call; \
  endcase

`define DMC_MON(port, call) \
  case (port) \
    0: g_port[0].u_monitor.call; \
    1: g_port[1].u_monitor.call; \
    2: g_port[2].u_monitor.call; \
    default: g_port[3].u_monitor.call; \
  endcase

`define DMC_MON_GET(port, lhs, name) \
  case (port) \
    0: lhs = g_port[0].u_monitor.name; \
    1: lhs = g_port[1].u_monitor.name; \
    2: lhs = g_port[2].u_monitor.name; \
    default: lhs = g_port[3].u_monitor.name; \
  endcase

module tb_dmc;

  import lnd_dmc_pkg::*;
  import lnd_dmc_ref_model_pkg::*;

  localparam int AclkHalf = 1302;
  localparam logic [AddrWidth-1:0] WindowBase = 40'h00_8000_0000;
  localparam logic [8:0] WindowBaseField = 9'h001;
  localparam logic [AddrWidth-1:0] OutsideBase = 40'h01_0000_0000;
  localparam int NumSets = NumFreqSets;

  // Clock periods in time units, and the DRAM clocks of read and write latency of each set
  localparam int SetPeriod[NumSets] = '{1876, 2500, 5000, 7504};
  localparam int SetRlTck[NumSets] = '{36, 28, 14, 10};
  localparam int SetWlTck[NumSets] = '{18, 14, 8, 6};
  localparam int SetCode[NumSets] = '{20, 16, 8, 4};
  localparam string SetName[NumSets] = '{"4266", "3200", "1600", "1066"};

  // Clocks and resets
  logic aclk = 1'b0;
  logic aresetn = 1'b1;
  logic core_clk;
  logic core_rst_n = 1'b1;
  logic [FreqSetWidth-1:0] clock_set;

  // AXI ports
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
  logic [NumPorts-1:0] s_axi_rvalid;
  logic [NumPorts-1:0] s_axi_rready;
  logic [NumPorts-1:0][IdWidth-1:0] s_axi_rid;
  logic [NumPorts-1:0][DataWidth-1:0] s_axi_rdata;
  logic [NumPorts-1:0][1:0] s_axi_rresp;
  logic [NumPorts-1:0] s_axi_rlast;
  logic [NumPorts-1:0][4:0] unused_awuser;
  logic [NumPorts-1:0][4:0] unused_aruser;

  // APB
  logic psel;
  logic penable;
  logic pwrite;
  logic [ApbAddrWidth-1:0] paddr;
  logic [ApbDataWidth-1:0] pwdata;
  logic [ApbDataWidth-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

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

  // Results
  int passed = 0;
  int failed = 0;
  string test_name;
  int seed;
  lnd_dmc_ref_model model;
  timing_t sets[NumSets];
  set_mrs_t set_mrs[NumSets];
  int boot_set = 0;
  bit all_bank_refresh = 0;
  int active_set = 0;
  longint dfi_clock = 0;
  longint aclk_cycle = 0;

  always #(AclkHalf) aclk = ~aclk;
  always @(posedge aclk) aclk_cycle <= aclk_cycle + 1;
  always @(posedge core_clk) dfi_clock <= dfi_clock + 1;

  lnd_dmc u_dut (
      .aclk             (aclk),
      .aresetn          (aresetn),
      .core_clk         (core_clk),
      .core_rst_n       (core_rst_n),
      .s_axi_awvalid    (s_axi_awvalid),
      .s_axi_awready    (s_axi_awready),
      .s_axi_awid       (s_axi_awid),
      .s_axi_awaddr     (s_axi_awaddr),
      .s_axi_awlen      (s_axi_awlen),
      .s_axi_awsize     (s_axi_awsize),
      .s_axi_awburst    (s_axi_awburst),
      .s_axi_awlock     (s_axi_awlock),
      .s_axi_awcache    (s_axi_awcache),
      .s_axi_awprot     (s_axi_awprot),
      .s_axi_awqos      (s_axi_awqos),
      .s_axi_awregion   (s_axi_awregion),
      .s_axi_wvalid     (s_axi_wvalid),
      .s_axi_wready     (s_axi_wready),
      .s_axi_wdata      (s_axi_wdata),
      .s_axi_wstrb      (s_axi_wstrb),
      .s_axi_wlast      (s_axi_wlast),
      .s_axi_bvalid     (s_axi_bvalid),
      .s_axi_bready     (s_axi_bready),
      .s_axi_bid        (s_axi_bid),
      .s_axi_bresp      (s_axi_bresp),
      .s_axi_arvalid    (s_axi_arvalid),
      .s_axi_arready    (s_axi_arready),
      .s_axi_arid       (s_axi_arid),
      .s_axi_araddr     (s_axi_araddr),
      .s_axi_arlen      (s_axi_arlen),
      .s_axi_arsize     (s_axi_arsize),
      .s_axi_arburst    (s_axi_arburst),
      .s_axi_arlock     (s_axi_arlock),
      .s_axi_arcache    (s_axi_arcache),
      .s_axi_arprot     (s_axi_arprot),
      .s_axi_arqos      (s_axi_arqos),
      .s_axi_arregion   (s_axi_arregion),
      .s_axi_rvalid     (s_axi_rvalid),
      .s_axi_rready     (s_axi_rready),
      .s_axi_rid        (s_axi_rid),
      .s_axi_rdata      (s_axi_rdata),
      .s_axi_rresp      (s_axi_rresp),
      .s_axi_rlast      (s_axi_rlast),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (pwdata),
      .prdata           (prdata),
      .pready           (pready),
      .pslverr          (pslverr),
      .irq              (irq),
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

  // Masters and their monitors
  for (genvar port = 0; port < NumPorts; port++) begin : g_port
    lnd_axi_master_bfm #(
        .PortIndex(port),
        .IdWidth  (IdWidth),
        .AddrWidth(AddrWidth),
        .DataWidth(DataWidth),
        .UserWidth(5)
    ) u_bfm (
        .clk     (aclk),
        .rst_n   (aresetn),
        .awvalid (s_axi_awvalid[port]),
        .awready (s_axi_awready[port]),
        .awid    (s_axi_awid[port]),
        .awaddr  (s_axi_awaddr[port]),
        .awlen   (s_axi_awlen[port]),
        .awsize  (s_axi_awsize[port]),
        .awburst (s_axi_awburst[port]),
        .awlock  (s_axi_awlock[port]),
        .awcache (s_axi_awcache[port]),
        .awprot  (s_axi_awprot[port]),
        .awqos   (s_axi_awqos[port]),
        .awregion(s_axi_awregion[port]),
        .awuser  (unused_awuser[port]),
        .wvalid  (s_axi_wvalid[port]),
        .wready  (s_axi_wready[port]),
        .wdata   (s_axi_wdata[port]),
        .wstrb   (s_axi_wstrb[port]),
        .wlast   (s_axi_wlast[port]),
        .bvalid  (s_axi_bvalid[port]),
        .bready  (s_axi_bready[port]),
        .bid     (s_axi_bid[port]),
        .bresp   (s_axi_bresp[port]),
        .arvalid (s_axi_arvalid[port]),
        .arready (s_axi_arready[port]),
        .arid    (s_axi_arid[port]),
        .araddr  (s_axi_araddr[port]),
        .arlen   (s_axi_arlen[port]),
        .arsize  (s_axi_arsize[port]),
        .arburst (s_axi_arburst[port]),
        .arlock  (s_axi_arlock[port]),
        .arcache (s_axi_arcache[port]),
        .arprot  (s_axi_arprot[port]),
        .arqos   (s_axi_arqos[port]),
        .arregion(s_axi_arregion[port]),
        .aruser  (unused_aruser[port]),
        .rvalid  (s_axi_rvalid[port]),
        .rready  (s_axi_rready[port]),
        .rid     (s_axi_rid[port]),
        .rdata   (s_axi_rdata[port]),
        .rresp   (s_axi_rresp[port]),
        .rlast   (s_axi_rlast[port])
    );

    lnd_dmc_axi_monitor #(
        .Port(port)
    ) u_monitor (
        .aclk   (aclk),
        .aresetn(aresetn),
        .awvalid(s_axi_awvalid[port]),
        .awready(s_axi_awready[port]),
        .awid   (s_axi_awid[port]),
        .awaddr (s_axi_awaddr[port]),
        .awlen  (s_axi_awlen[port]),
        .awsize (s_axi_awsize[port]),
        .awburst(s_axi_awburst[port]),
        .wvalid (s_axi_wvalid[port]),
        .wready (s_axi_wready[port]),
        .wdata  (s_axi_wdata[port]),
        .wstrb  (s_axi_wstrb[port]),
        .wlast  (s_axi_wlast[port]),
        .bvalid (s_axi_bvalid[port]),
        .bready (s_axi_bready[port]),
        .bid    (s_axi_bid[port]),
        .bresp  (s_axi_bresp[port]),
        .arvalid(s_axi_arvalid[port]),
        .arready(s_axi_arready[port]),
        .arid   (s_axi_arid[port]),
        .araddr (s_axi_araddr[port]),
        .arlen  (s_axi_arlen[port]),
        .arsize (s_axi_arsize[port]),
        .arburst(s_axi_arburst[port]),
        .rvalid (s_axi_rvalid[port]),
        .rready (s_axi_rready[port]),
        .rid    (s_axi_rid[port]),
        .rdata  (s_axi_rdata[port]),
        .rresp  (s_axi_rresp[port]),
        .rlast  (s_axi_rlast[port])
    );
  end

  lnd_apb_master_bfm #(
      .AddrWidth (ApbAddrWidth),
      .DataWidth (ApbDataWidth),
      .ReadyLimit(400)
  ) u_apb (
      .clk    (aclk),
      .rst_n  (1'b1),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  // PHY, clock and the two channels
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

  for (genvar channel = 0; channel < NumChannels; channel++) begin : g_chan
    lnd_lpddr4_model #(
        .Channel(channel)
    ) u_dram (
        .clk          (core_clk),
        .clock_set    (clock_set),
        .init_complete(dfi_init_complete[channel]),
        .reset_n      (dfi_reset_n[channel]),
        .cke          (dfi_cke[channel]),
        .cs           (dfi_cs[channel]),
        .address      (dfi_address[channel]),
        .wrdata_en    (dfi_wrdata_en[channel]),
        .wrdata       (dfi_wrdata[channel]),
        .wrdata_mask  (dfi_wrdata_mask[channel]),
        .rddata_en    (dfi_rddata_en[channel]),
        .rddata       (dfi_rddata[channel]),
        .rddata_valid (dfi_rddata_valid[channel])
    );
  end

  // Report one check
  function automatic void check(bit good, string what);
    if (good) begin
      passed++;
      $display("tb_dmc: [%0d] pass: %s", aclk_cycle, what);
    end else begin
      failed++;
      $error("tb_dmc: [%0d] FAIL: %s", aclk_cycle, what);
    end
  endfunction

  function automatic void note(string what);
    $display("tb_dmc: [%0d] %s", aclk_cycle, what);
  endfunction

  // Timing of a frequency set from its nanosecond figures
  function automatic int clocks(real ns, int period);
    int value;
    value = int'($ceil(ns * 1000.0 / real'(period)));
    return value < 1 ? 1 : value;
  endfunction

  function automatic int at_least(int value, int floor);
    return value < floor ? floor : value;
  endfunction

  function automatic void build_sets();
    for (int set = 0; set < NumSets; set++) begin
      timing_t t;
      int period;
      int rl_tck;
      int wl_tck;
      period = SetPeriod[set];
      rl_tck = SetRlTck[set];
      wl_tck = SetWlTck[set];
      t.rcd = 8'(clocks(18.0, period));
      t.rp_pb = 8'(clocks(18.0, period));
      t.rp_ab = 8'(clocks(21.0, period));
      t.ras = 8'(clocks(42.0, period));
      t.rc = 8'(clocks(60.0, period));
      t.rrd = 8'(clocks(set == 0 ? 7.5 : 10.0, period));
      t.faw = 8'(clocks(set == 0 ? 30.0 : 40.0, period));
      t.ccd = 8'd2;
      t.ccdmw = 8'd8;
      t.rtw = 8'((rl_tck + 16 + 8 - wl_tck + 3) / 4 + 1);
      t.wtr = 8'((wl_tck + 16 + 3) / 4 + clocks(10.0, period));
      t.rtp = 8'(clocks(7.5, period) + 2);
      t.wr_pre = 8'((wl_tck + 16 + 3) / 4 + clocks(18.0, period) + 1);
      t.rfc_ab = 8'(clocks(280.0, period));
      t.rfc_pb = 8'(clocks(140.0, period));
      t.pbr2pbr = 8'(clocks(90.0, period));
      t.mrw = 8'(at_least(clocks(10.0, period), 3));
      t.mrr = 8'd2;
      t.xp = 8'(at_least(clocks(7.5, period), 2));
      t.cke = 8'(clocks(7.5, period));
      t.sr = 8'(clocks(15.0, period));
      t.xsr = 8'(clocks(287.5, period));
      t.zqlat = 8'(at_least(clocks(30.0, period), 2));
      t.wl = 8'((wl_tck + 3) / 4);
      t.rl = 8'((rl_tck + 3) / 4);
      t.rdlat_max = 8'd6;
      t.refi = 16'(clocks(3904.0, period));
      t.zqcal = 16'(clocks(1000.0, period));
      t.fc = 16'(at_least(clocks(250.0, period), 40));
      sets[set] = t;
    end
    set_mrs[0] = '{
        mr1: 8'h56,
        mr2: 8'h3F,
        mr3: 8'h31,
        mr11: 8'h44,
        mr12: 8'h4D,
        mr14: 8'h4D,
        mr22: 8'h06,
        dfi_freq: 5'(SetCode[0])
    };
    set_mrs[1] = '{
        mr1: 8'h46,
        mr2: 8'h36,
        mr3: 8'h31,
        mr11: 8'h44,
        mr12: 8'h4E,
        mr14: 8'h4E,
        mr22: 8'h06,
        dfi_freq: 5'(SetCode[1])
    };
    set_mrs[2] = '{
        mr1: 8'h26,
        mr2: 8'h24,
        mr3: 8'h33,
        mr11: 8'h00,
        mr12: 8'h4F,
        mr14: 8'h4F,
        mr22: 8'h00,
        dfi_freq: 5'(SetCode[2])
    };
    set_mrs[3] = '{
        mr1: 8'h16,
        mr2: 8'h12,
        mr3: 8'h33,
        mr11: 8'h00,
        mr12: 8'h50,
        mr14: 8'h50,
        mr22: 8'h00,
        dfi_freq: 5'(SetCode[3])
    };
  endfunction

  // Give the sets to the PHY and device models
  function automatic void share_sets();
    for (int set = 0; set < NumSets; set++) begin
      u_phy.map_code(SetCode[set], set, SetPeriod[set]);
      u_phy.set_timing[set] = sets[set];
      g_chan[0].u_dram.set_timing[set] = sets[set];
      g_chan[0].u_dram.set_mrs[set] = set_mrs[set];
      g_chan[1].u_dram.set_timing[set] = sets[set];
      g_chan[1].u_dram.set_mrs[set] = set_mrs[set];
    end
    g_chan[0].u_dram.init_wait_reset = 1;
    g_chan[0].u_dram.init_wait_cke   = 1;
    g_chan[1].u_dram.init_wait_reset = 1;
    g_chan[1].u_dram.init_wait_cke   = 1;
  endfunction

  // Register accesses, served in order by one process
  typedef struct {
    bit write;
    logic [ApbAddrWidth-1:0] addr;
    logic [31:0] data;
    int ticket;
  } apb_req_t;

  apb_req_t apb_queue[$];
  int apb_next_ticket = 0;
  logic [31:0] apb_result_data[int];
  logic apb_result_err[int];

  initial begin
    forever begin
      @(posedge aclk);
      while (apb_queue.size() != 0) begin
        apb_req_t req;
        logic [31:0] rdata;
        logic slverr;
        req = apb_queue.pop_front();
        u_apb.transfer(req.write, req.addr, req.data, rdata, slverr);
        apb_result_data[req.ticket] = rdata;
        apb_result_err[req.ticket]  = slverr;
      end
    end
  end

  task automatic apb_access(input bit write, input logic [ApbAddrWidth-1:0] addr,
                            input logic [31:0] wdata, output logic [31:0] rdata,
                            output logic slverr);
    int ticket;
    ticket = apb_next_ticket++;
    apb_queue.push_back('{write: write, addr: addr, data: wdata, ticket: ticket});
    while (!apb_result_err.exists(ticket)) @(posedge aclk);
    rdata  = apb_result_data[ticket];
    slverr = apb_result_err[ticket];
    apb_result_data.delete(ticket);
    apb_result_err.delete(ticket);
  endtask

  task automatic reg_write(input logic [ApbAddrWidth-1:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    logic slverr;
    apb_access(1'b1, addr, data, unused, slverr);
    if (slverr) begin
      failed++;
      $error("tb_dmc: PSLVERR on write of %h to %h", data, addr);
    end
  endtask

  task automatic reg_write_status(input logic [ApbAddrWidth-1:0] addr, input logic [31:0] data,
                                  output logic slverr);
    logic [31:0] unused;
    apb_access(1'b1, addr, data, unused, slverr);
  endtask

  task automatic reg_read(input logic [ApbAddrWidth-1:0] addr, output logic [31:0] data);
    logic slverr;
    apb_access(1'b0, addr, '0, data, slverr);
    if (slverr) begin
      failed++;
      $error("tb_dmc: PSLVERR on read of %h", addr);
    end
  endtask

  task automatic reg_read_status(input logic [ApbAddrWidth-1:0] addr, output logic [31:0] data,
                                 output logic slverr);
    apb_access(1'b0, addr, '0, data, slverr);
  endtask

  function automatic logic [ApbAddrWidth-1:0] set_reg(int set, logic [5:0] offset);
    return RegSetBase + ApbAddrWidth'(set * SetStride) + ApbAddrWidth'(offset);
  endfunction

  task automatic program_set(input int set);
    timing_t  t;
    set_mrs_t m;
    t = sets[set];
    m = set_mrs[set];
    reg_write(set_reg(set, SetRegCore), {t.ras, t.rp_ab, t.rp_pb, t.rcd});
    reg_write(set_reg(set, SetRegBank), {t.ccd, t.faw, t.rrd, t.rc});
    reg_write(set_reg(set, SetRegTurn), {t.rtp, t.wtr, t.rtw, t.ccdmw});
    reg_write(set_reg(set, SetRegPrecharge), {t.pbr2pbr, t.rfc_pb, t.rfc_ab, t.wr_pre});
    reg_write(set_reg(set, SetRegMisc), {t.cke, t.xp, t.mrr, t.mrw});
    reg_write(set_reg(set, SetRegPower), {t.rdlat_max, t.zqlat, t.xsr, t.sr});
    reg_write(set_reg(set, SetRegLatency), {11'b0, m.dfi_freq, t.rl, t.wl});
    reg_write(set_reg(set, SetRegRefi), {16'b0, t.refi});
    reg_write(set_reg(set, SetRegZq), {t.fc, t.zqcal});
    reg_write(set_reg(set, SetRegMrA), {m.mr11, m.mr3, m.mr2, m.mr1});
    reg_write(set_reg(set, SetRegMrB), {8'b0, m.mr22, m.mr14, m.mr12});
  endtask

  // Knobs of the controller for the next initialization
  int cfg_wr_high = 24;
  int cfg_wr_low = 8;
  int cfg_batch_budget = 200;
  int cfg_age_limit = 64;
  int cfg_page_idle = 0;
  int cfg_pd_idle = 0;
  int cfg_sr_idle = 0;
  int cfg_zq_interval = 200;
  int cfg_mr4_interval = 0;
  int cfg_ctrlupd_interval = 0;
  int cfg_init_response = 24;

  task automatic program_controller();
    for (int set = 0; set < NumSets; set++) program_set(set);
    reg_write(RegConfig, {18'b0, all_bank_refresh, 1'b0, 3'b0, WindowBaseField});
    reg_write(RegWrMarks, {6'b0, 10'(cfg_batch_budget), 2'b0, 6'(cfg_wr_low), 2'b0, 6'(cfg_wr_high)
              });
    reg_write(RegSchedLimits, 32'(cfg_age_limit));
    reg_write(RegPageIdle, 32'(cfg_page_idle));
    reg_write(RegPowerIdle, {16'(cfg_sr_idle), 16'(cfg_pd_idle)});
    reg_write(RegZqInterval, 32'(cfg_zq_interval));
    reg_write(RegMr4Interval, 32'(cfg_mr4_interval));
    reg_write(RegCtrlupdInterval, 32'(cfg_ctrlupd_interval));
    reg_write(RegInitWait, {16'd1, 16'd1});
    reg_write(RegPhyLimits, 32'(cfg_init_response));
    reg_write(RegIrqEnable, 32'h7F);
    reg_write(RegSwitch, 32'(boot_set));
  endtask

  // Wait for a sequencer state, in aclk cycles
  task automatic wait_state(input int state, input int limit, output bit reached);
    logic [31:0] status;
    reached = 0;
    for (int waited = 0; waited < limit; waited += 40) begin
      reg_read(RegStatus, status);
      if (int'(status[2:0]) == state) begin
        reached = 1;
        return;
      end
      repeat (32) @(posedge aclk);
    end
  endtask

  // Wait for an interrupt status bit and clear it
  task automatic wait_irq(input int bit_index, input int limit, output bit seen);
    logic [31:0] status;
    seen = 0;
    for (int waited = 0; waited < limit; waited += 40) begin
      reg_read(RegIrqStatus, status);
      if (status[bit_index]) begin
        seen = 1;
        reg_write(RegIrqStatus, 32'(1) << bit_index);
        return;
      end
      repeat (32) @(posedge aclk);
    end
  endtask

  // Initialization runs in one process, so that its register writes are built once
  bit init_request = 0;

  initial begin
    forever begin
      bit seen;
      @(posedge aclk);
      if (!init_request) continue;
      program_controller();
      reg_write(RegCtrl, 32'h1);
      wait_irq(IrqInitDone, 40000, seen);
      check(seen, $sformatf("initialization at the %s set done", SetName[boot_set]));
      active_set   = boot_set;
      init_request = 0;
    end
  end

  task automatic init_dram();
    init_request = 1;
    while (init_request) @(posedge aclk);
  endtask

  // Resets at the start of a test
  // The resets fall after time zero, so that every asynchronous reset sees its edge
  task automatic power_on();
    #1;
    aresetn = 1'b0;
    core_rst_n = 1'b0;
    repeat (2) @(posedge aclk);
    u_phy.start_at(SetCode[boot_set]);
    repeat (4) @(posedge core_clk);

    // Check the DFI only once the controller's reset has reached its outputs
    u_phy.active = 1;
    g_chan[0].u_dram.active = 1;
    g_chan[1].u_dram.active = 1;
    repeat (16) @(posedge aclk);
    core_rst_n = 1'b1;
    repeat (4) @(posedge aclk);
    aresetn = 1'b1;
    repeat (20) @(posedge aclk);
  endtask

  // Address of line index of a region; each region has its own 16 MiB
  function automatic logic [AddrWidth-1:0] line_addr(int region, longint index);
    return WindowBase + AddrWidth'(region) * 40'h100_0000 + AddrWidth'(index) * LineBytes;
  endfunction

  // Line address with a given channel, bank and row, column chosen
  function automatic logic [AddrWidth-1:0] place_addr(int channel, int bank, int row, int col);
    logic [AddrWidth-1:0] a;
    logic [15:0] r;
    r = 16'(row);
    a = WindowBase;
    a[30:15] = r;
    a[14:12] = 3'(bank) ^ r[2:0];
    a[11:7] = 5'(col);
    a[6] = 1'(channel) ^ a[12] ^ a[17] ^ a[22];
    return a;
  endfunction

  // Bursts are handed to a process of each port by ticket, so that the masters' functions are
  // built once per port
  typedef struct {
    bit line;
    bit write;
    logic [IdWidth-1:0] id;
    logic [AddrWidth-1:0] addr;
    logic [511:0] data;
    logic [63:0] strb;
    int len;
    int size;
    logic [1:0] kind;
    bit lock;
    int ticket;
  } bfm_req_t;

  bfm_req_t bfm_queue[NumPorts][$];
  int ticket_handle[int];
  int next_ticket = 1;

  // Random traffic requests of each port
  bit traffic_go[NumPorts];
  int traffic_count[NumPorts];
  logic [AddrWidth-1:0] traffic_base[NumPorts];
  logic [AddrWidth-1:0] traffic_span[NumPorts];

  for (genvar port = 0; port < NumPorts; port++) begin : g_server
    initial begin
      forever begin
        @(posedge aclk);
        while (bfm_queue[port].size() != 0) begin
          bfm_req_t req;
          int handle;
          req = bfm_queue[port].pop_front();
          handle = g_port[port].u_bfm.new_burst(req.write, req.id, req.addr, req.len, req.size,
                                                req.kind, 5'b0);
          if (req.line) begin
            g_port[port].u_bfm.set_beat(handle, 0, req.data[255:0], req.strb[31:0]);
            g_port[port].u_bfm.set_beat(handle, 1, req.data[511:256], req.strb[63:32]);
          end
          if (req.lock) g_port[port].u_bfm.set_lock(handle, 1'b1);
          g_port[port].u_bfm.submit(handle);
          ticket_handle[req.ticket] = handle;
        end
      end
    end

    initial begin
      traffic_go[port] = 0;
      forever begin
        @(posedge aclk);
        if (!traffic_go[port]) continue;
        g_port[port].u_bfm.random_traffic(traffic_count[port], traffic_base[port],
                                          traffic_span[port]);
        traffic_go[port] = 0;
      end
    end
  end

  function automatic int start_req(
      int port, bit line, bit write, logic [IdWidth-1:0] id, logic [AddrWidth-1:0] addr,
      logic [511:0] data, logic [63:0] strb, int len, int size, logic [1:0] kind, bit lock);
    bfm_req_t req;
    req.line = line;
    req.write = write;
    req.id = id;
    req.addr = addr;
    req.data = data;
    req.strb = strb;
    req.len = len;
    req.size = size;
    req.kind = kind;
    req.lock = lock;
    req.ticket = next_ticket++;
    bfm_queue[port].push_back(req);
    return req.ticket;
  endfunction

  function automatic int start_write(int port, logic [IdWidth-1:0] id, logic [AddrWidth-1:0] addr,
                                     logic [511:0] data, logic [63:0] strb);
    return start_req(port, 1, 1, id, addr & ~AddrWidth'(LineBytes - 1), data, strb, 1, 5, BurstIncr,
                     0);
  endfunction

  function automatic int start_read(int port, logic [IdWidth-1:0] id, logic [AddrWidth-1:0] addr);
    return start_req(port, 0, 0, id, addr & ~AddrWidth'(LineBytes - 1), '0, '0, 1, 5, BurstIncr, 0);
  endfunction

  function automatic int start_burst(int port, bit write, logic [IdWidth-1:0] id,
                                     logic [AddrWidth-1:0] addr, int len, int size,
                                     logic [1:0] kind);
    return start_req(port, 0, write, id, addr, '0, '0, len, size, kind, 0);
  endfunction

  // Handle of a ticket, or zero before the port's process has taken it
  function automatic int handle_of(int ticket);
    return ticket_handle.exists(ticket) ? ticket_handle[ticket] : 0;
  endfunction

  task automatic wait_handle(input int port, input int ticket, input int limit, output bit done);
    done = 0;
    for (int waited = 0; waited < limit; waited++) begin
      int handle;
      bit finished;
      bit aborted;
      handle = handle_of(ticket);
      if (handle != 0) begin
        `DMC_BFM_GET(port, finished, is_done(handle))
        `DMC_BFM_GET(port, aborted, is_aborted(handle))
        if (finished || aborted) begin
          done = 1;
          return;
        end
      end
      @(posedge aclk);
    end
  endtask

  function automatic logic [511:0] line_data(int port, int ticket);
    logic [255:0] low;
    logic [255:0] high;
    int handle;
    handle = handle_of(ticket);
    if (handle == 0) return 'x;
    `DMC_BFM_GET(port, low, get_data(handle, 0))
    `DMC_BFM_GET(port, high, get_data(handle, 1))
    return {high, low};
  endfunction

  function automatic logic [1:0] worst_resp(int port, int ticket);
    logic [1:0] resp;
    int handle;
    handle = handle_of(ticket);
    if (handle == 0) return 'x;
    `DMC_BFM_GET(port, resp, get_worst_resp(handle))
    return resp;
  endfunction

  function automatic int live_bursts(int port);
    int count;
    `DMC_BFM_GET(port, count, live.size())
    return count + bfm_queue[port].size();
  endfunction

  function automatic void set_rready(int port, int pct);
    `DMC_BFM(port, cfg_rready_pct = pct)
  endfunction

  function automatic void set_bready(int port, int pct);
    `DMC_BFM(port, cfg_bready_pct = pct)
  endfunction

  // Wait until every master is idle
  task automatic drain(input int limit, output bit idle);
    int live;
    idle = 0;
    for (int waited = 0; waited < limit; waited++) begin
      live = 0;
      for (int port = 0; port < NumPorts; port++) live += live_bursts(port);
      if (live == 0) begin
        idle = 1;
        return;
      end
      @(posedge aclk);
    end
  endtask

  task automatic drain_check(input string what, input int limit);
    bit idle;
    drain(limit, idle);
    check(idle, $sformatf("%s: every request answered", what));
  endtask

  function automatic logic [511:0] random_line();
    logic [511:0] value;
    for (int word = 0; word < 16; word++) value[word*32+:32] = $urandom();
    return value;
  endfunction

  // Random line traffic on one port inside a region
  task automatic port_traffic(input int port, input int count, input logic [AddrWidth-1:0] base,
                              input logic [AddrWidth-1:0] span, input int write_pct,
                              input int partial_pct, input bit line_only);
    `DMC_BFM(port, cfg_line_only = line_only)
    `DMC_BFM(port, cfg_write_pct = write_pct)
    `DMC_BFM(port, cfg_partial_strb_pct = partial_pct)
    `DMC_BFM(port, cfg_max_len = 1)
    `DMC_BFM(port, cfg_id_min = 0)
    `DMC_BFM(port, cfg_id_max = 15)
    traffic_count[port] = count;
    traffic_base[port] = base;
    traffic_span[port] = span;
    traffic_go[port] = 1;
    while (traffic_go[port]) @(posedge aclk);
  endtask

  task automatic all_ports_traffic(input int count, input logic [AddrWidth-1:0] base,
                                   input logic [AddrWidth-1:0] span, input int write_pct,
                                   input int partial_pct, input bit line_only);
    fork
      port_traffic(0, count, base, span, write_pct, partial_pct, line_only);
      port_traffic(1, count, base, span, write_pct, partial_pct, line_only);
      port_traffic(2, count, base, span, write_pct, partial_pct, line_only);
      port_traffic(3, count, base, span, write_pct, partial_pct, line_only);
    join
  endtask

  // Data words moved by a channel, for bus use
  function automatic longint channel_words(int channel);
    if (channel == 0) return g_chan[0].u_dram.rd_words + g_chan[0].u_dram.wr_words;
    return g_chan[1].u_dram.rd_words + g_chan[1].u_dram.wr_words;
  endfunction

  // Settle the models' counts of this test into the result
  function automatic void close_models();
    int errors;
    errors = 0;
    errors += g_chan[0].u_dram.errors + g_chan[1].u_dram.errors + u_phy.errors;
    errors += model.errors;
    errors += u_apb.errors;
    errors += g_port[0].u_monitor.errors + g_port[1].u_monitor.errors;
    errors += g_port[2].u_monitor.errors + g_port[3].u_monitor.errors;
    errors += g_port[0].u_bfm.errors + g_port[1].u_bfm.errors;
    errors += g_port[2].u_bfm.errors + g_port[3].u_bfm.errors;
    g_chan[0].u_dram.report();
    g_chan[1].u_dram.report();
    u_phy.report();
    model.report();
    for (int port = 0; port < NumPorts; port++) `DMC_MON(port, report())
    $display("tb_dmc: largest refresh debt seen %0d and %0d, longest read wait %0d aclk cycles",
             g_chan[0].u_dram.debt_max, g_chan[1].u_dram.debt_max, longest_read_wait());
    check(errors == 0, $sformatf(
          "no protocol, timing or data error in the models (%0d seen)", errors));
  endfunction

  function automatic longint longest_read_wait();
    longint worst;
    longint wait_cycles;
    worst = 0;
    for (int port = 0; port < NumPorts; port++) begin
      `DMC_MON_GET(port, wait_cycles, read_wait_max)
      if (wait_cycles > worst) worst = wait_cycles;
    end
    return worst;
  endfunction

  function automatic void allow_slverr(bit allow);
    for (int port = 0; port < NumPorts; port++) `DMC_MON(port, slverr_ok = allow)
  endfunction

  `include "tb_dmc_tests.svh"
  `include "tb_dmc_perf_tests.svh"
  `include "tb_dmc_switch_tests.svh"
  `include "tb_dmc_rule_tests.svh"
  `include "tb_dmc_reset_tests.svh"
  `include "tb_dmc_xing_tests.svh"
  `include "tb_dmc_hold_tests.svh"

  // Refresh debt of the device models and of the register, for tracing
  initial begin
    int period;
    logic [31:0] value;
    logic slverr;
    if ($value$plusargs("debt_trace=%d", period)) begin
      forever begin
        repeat (period) @(posedge aclk);
        reg_read_status(RegRefreshDebt, value, slverr);
        note($sformatf(
             "debt: device %0d %0d, REFRESH_DEBT %0d %0d",
             g_chan[0].u_dram.debt,
             g_chan[1].u_dram.debt,
             $signed(
                 value[7:0]
             ),
             $signed(
                 value[15:8]
             )
             ));
      end
    end
  end

  // Stop a hung test
  initial begin
    longint limit;
    if (!$value$plusargs("max_cycles=%d", limit)) limit = 2_000_000;
    while (aclk_cycle < limit) @(posedge aclk);
    failed++;
    $error("tb_dmc: no end after %0d aclk cycles", limit);
    close_models();
    $display("tb_dmc: %0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    void'($urandom(seed));
    model = new();
    model.name = "reference";
    u_phy.active = 0;
    g_chan[0].u_dram.active = 0;
    g_chan[1].u_dram.active = 0;
    for (int port = 0; port < NumPorts; port++) begin
      `DMC_MON(port, model = model)
      `DMC_MON(port, window_base = WindowBaseField)
      `DMC_BFM(port, cfg_report = 0)
      `DMC_BFM(port, cfg_max_wr = 16)
      `DMC_BFM(port, cfg_random_attrs = 1)
    end
    begin
      int value;
      if ($value$plusargs("mr4_interval=%d", value)) cfg_mr4_interval = value;
      if ($value$plusargs("zq_interval=%d", value)) cfg_zq_interval = value;
      if ($value$plusargs("trace_line=%h", model.trace_line)) note("tracing a line");
    end
    build_sets();
    share_sets();
    $display("tb_dmc: test %s, seed %0d", test_name, seed);
    if (rule_test_known(test_name)) run_rule_test(test_name);
    else if (xing_test_known(test_name)) run_xing_test(test_name);
    else if (hold_test_known(test_name)) run_hold_test(test_name);
    else run_test(test_name);
    close_models();
    $display("tb_dmc: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
