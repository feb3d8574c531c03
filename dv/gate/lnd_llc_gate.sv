// Gate netlist of the block under its RTL name

module lnd_llc
  import lnd_pkg::*;
#(
    parameter int SetsPerSlice  = 16,
    parameter int InQueueDepth  = 16,
    parameter int RspQueueDepth = 16
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    // AXI4 slave ports
    input  logic [    NumPorts-1:0]                 s_axi_awvalid,
    output logic [    NumPorts-1:0]                 s_axi_awready,
    input  logic [    NumPorts-1:0][   IdWidth-1:0] s_axi_awid,
    input  logic [    NumPorts-1:0][ AddrWidth-1:0] s_axi_awaddr,
    input  logic [    NumPorts-1:0][           7:0] s_axi_awlen,
    input  logic [    NumPorts-1:0][           2:0] s_axi_awsize,
    input  logic [    NumPorts-1:0][           1:0] s_axi_awburst,
    input  logic [    NumPorts-1:0]                 s_axi_awlock,
    input  logic [    NumPorts-1:0][           3:0] s_axi_awcache,
    input  logic [    NumPorts-1:0][           2:0] s_axi_awprot,
    input  logic [    NumPorts-1:0][           3:0] s_axi_awqos,
    input  logic [    NumPorts-1:0][           3:0] s_axi_awregion,
    input  logic [    NumPorts-1:0][ UserWidth-1:0] s_axi_awuser,
    input  logic [    NumPorts-1:0]                 s_axi_wvalid,
    output logic [    NumPorts-1:0]                 s_axi_wready,
    input  logic [    NumPorts-1:0][ DataWidth-1:0] s_axi_wdata,
    input  logic [    NumPorts-1:0][ StrbWidth-1:0] s_axi_wstrb,
    input  logic [    NumPorts-1:0]                 s_axi_wlast,
    output logic [    NumPorts-1:0]                 s_axi_bvalid,
    input  logic [    NumPorts-1:0]                 s_axi_bready,
    output logic [    NumPorts-1:0][   IdWidth-1:0] s_axi_bid,
    output logic [    NumPorts-1:0][           1:0] s_axi_bresp,
    input  logic [    NumPorts-1:0]                 s_axi_arvalid,
    output logic [    NumPorts-1:0]                 s_axi_arready,
    input  logic [    NumPorts-1:0][   IdWidth-1:0] s_axi_arid,
    input  logic [    NumPorts-1:0][ AddrWidth-1:0] s_axi_araddr,
    input  logic [    NumPorts-1:0][           7:0] s_axi_arlen,
    input  logic [    NumPorts-1:0][           2:0] s_axi_arsize,
    input  logic [    NumPorts-1:0][           1:0] s_axi_arburst,
    input  logic [    NumPorts-1:0]                 s_axi_arlock,
    input  logic [    NumPorts-1:0][           3:0] s_axi_arcache,
    input  logic [    NumPorts-1:0][           2:0] s_axi_arprot,
    input  logic [    NumPorts-1:0][           3:0] s_axi_arqos,
    input  logic [    NumPorts-1:0][           3:0] s_axi_arregion,
    input  logic [    NumPorts-1:0][ UserWidth-1:0] s_axi_aruser,
    output logic [    NumPorts-1:0]                 s_axi_rvalid,
    input  logic [    NumPorts-1:0]                 s_axi_rready,
    output logic [    NumPorts-1:0][   IdWidth-1:0] s_axi_rid,
    output logic [    NumPorts-1:0][ DataWidth-1:0] s_axi_rdata,
    output logic [    NumPorts-1:0][           1:0] s_axi_rresp,
    output logic [    NumPorts-1:0]                 s_axi_rlast,
    // AXI4 master ports
    output logic [   NumSlices-1:0]                 m_axi_awvalid,
    input  logic [   NumSlices-1:0]                 m_axi_awready,
    output logic [   NumSlices-1:0][MemIdWidth-1:0] m_axi_awid,
    output logic [   NumSlices-1:0][ AddrWidth-1:0] m_axi_awaddr,
    output logic [   NumSlices-1:0][           7:0] m_axi_awlen,
    output logic [   NumSlices-1:0][           2:0] m_axi_awsize,
    output logic [   NumSlices-1:0][           1:0] m_axi_awburst,
    output logic [   NumSlices-1:0][           3:0] m_axi_awcache,
    output logic [   NumSlices-1:0][           2:0] m_axi_awprot,
    output logic [   NumSlices-1:0]                 m_axi_wvalid,
    input  logic [   NumSlices-1:0]                 m_axi_wready,
    output logic [   NumSlices-1:0][ DataWidth-1:0] m_axi_wdata,
    output logic [   NumSlices-1:0][ StrbWidth-1:0] m_axi_wstrb,
    output logic [   NumSlices-1:0]                 m_axi_wlast,
    input  logic [   NumSlices-1:0]                 m_axi_bvalid,
    output logic [   NumSlices-1:0]                 m_axi_bready,
    input  logic [   NumSlices-1:0][MemIdWidth-1:0] m_axi_bid,
    input  logic [   NumSlices-1:0][           1:0] m_axi_bresp,
    output logic [   NumSlices-1:0]                 m_axi_arvalid,
    input  logic [   NumSlices-1:0]                 m_axi_arready,
    output logic [   NumSlices-1:0][MemIdWidth-1:0] m_axi_arid,
    output logic [   NumSlices-1:0][ AddrWidth-1:0] m_axi_araddr,
    output logic [   NumSlices-1:0][           7:0] m_axi_arlen,
    output logic [   NumSlices-1:0][           2:0] m_axi_arsize,
    output logic [   NumSlices-1:0][           1:0] m_axi_arburst,
    output logic [   NumSlices-1:0][           3:0] m_axi_arcache,
    output logic [   NumSlices-1:0][           2:0] m_axi_arprot,
    input  logic [   NumSlices-1:0]                 m_axi_rvalid,
    output logic [   NumSlices-1:0]                 m_axi_rready,
    input  logic [   NumSlices-1:0][MemIdWidth-1:0] m_axi_rid,
    input  logic [   NumSlices-1:0][ DataWidth-1:0] m_axi_rdata,
    input  logic [   NumSlices-1:0][           1:0] m_axi_rresp,
    input  logic [   NumSlices-1:0]                 m_axi_rlast,
    // APB slave
    input  logic                                    psel,
    input  logic                                    penable,
    input  logic                                    pwrite,
    input  logic [ApbAddrWidth-1:0]                 paddr,
    input  logic [ApbDataWidth-1:0]                 pwdata,
    output logic [ApbDataWidth-1:0]                 prdata,
    output logic                                    pready,
    output logic                                    pslverr,
    // Sideband
    input  logic                                    frame_sync,
    output logic                                    irq
);

  // Refuse a size other than the one the netlist was built at
  if (SetsPerSlice != 16 || InQueueDepth != 16 || RspQueueDepth != 16) begin : g_size
    $error("the gate netlist is built at 16 sets per slice and queues of 16");
  end

  // Netlist, renamed when it is read for simulation
  lnd_llc_netlist u_netlist (.*);

endmodule
