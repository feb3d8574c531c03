// DRAM controller port front end

// The ports are alike, so the port index only names the instance. The formatter would
// truncate the pragma lines, so it skips them.
// verilog_format: off
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-parameter"
// verilog_format: on

module lnd_dmc_port
  import lnd_dmc_pkg::*;
  import lnd_dmc_port_pkg::*;
#(
    parameter int PortIndex = 0
) (
    input  logic                       aclk,
    input  logic                       rst_n,
    input  logic                       core_up,
    input  logic     [            8:0] cfg_window_base,
    input  logic                       cfg_row17,
    input  logic                       cfg_valid,
    // AXI4 slave
    input  logic                       s_axi_awvalid,
    output logic                       s_axi_awready,
    input  logic     [    IdWidth-1:0] s_axi_awid,
    input  logic     [  AddrWidth-1:0] s_axi_awaddr,
    input  logic     [            7:0] s_axi_awlen,
    input  logic     [            2:0] s_axi_awsize,
    input  logic     [            1:0] s_axi_awburst,
    input  logic                       s_axi_wvalid,
    output logic                       s_axi_wready,
    input  logic     [  DataWidth-1:0] s_axi_wdata,
    input  logic     [  StrbWidth-1:0] s_axi_wstrb,
    input  logic                       s_axi_wlast,
    output logic                       s_axi_bvalid,
    input  logic                       s_axi_bready,
    output logic     [    IdWidth-1:0] s_axi_bid,
    output logic     [            1:0] s_axi_bresp,
    input  logic                       s_axi_arvalid,
    output logic                       s_axi_arready,
    input  logic     [    IdWidth-1:0] s_axi_arid,
    input  logic     [  AddrWidth-1:0] s_axi_araddr,
    input  logic     [            7:0] s_axi_arlen,
    input  logic     [            2:0] s_axi_arsize,
    input  logic     [            1:0] s_axi_arburst,
    output logic                       s_axi_rvalid,
    input  logic                       s_axi_rready,
    output logic     [    IdWidth-1:0] s_axi_rid,
    output logic     [  DataWidth-1:0] s_axi_rdata,
    output logic     [            1:0] s_axi_rresp,
    output logic                       s_axi_rlast,
    // Crossings
    output logic     [NumChannels-1:0] port_xing_ar_valid,
    output ar_req_t  [NumChannels-1:0] port_xing_ar,
    input  logic     [NumChannels-1:0] xing_port_ar_ready,
    output logic                       port_xing_wr_valid,
    output wr_pkt_t                    port_xing_wr,
    input  logic                       xing_port_wr_ready,
    input  logic                       xing_port_rd_valid,
    input  rd_line_t                   xing_port_rd,
    output logic                       port_xing_rd_ready,
    input  logic                       xing_port_b_valid,
    input  wr_resp_t                   xing_port_b,
    output logic                       port_xing_b_ready,
    // Purge handshake
    output logic                       port_disp_purge_req,
    input  logic                       disp_port_purge_done
);

  logic purge_req_q;
  logic purge_open_q;
  logic purge_active;
  logic port_open;

  burst_t ar_decoded;
  logic ar_take;
  logic ar_head_pop;
  logic ar_empty;
  logic ar_full;
  burst_t ar_head;
  burst_t aw_decoded;
  logic aw_take;
  logic aw_head_pop;
  logic aw_empty;
  logic aw_full;
  burst_t aw_head;

  // verilator lint_off UNUSEDSIGNAL
  // Tracking state and FIFO fill levels are read only by the bound checker; WLAST is not
  // needed because the beats are counted from AWLEN.
  logic [ReadSlots-1:0] slot_free;
  logic [ReadSlots-1:0] slot_to_dram;
  logic [ReadSlots-1:0] slot_head;
  logic line_held;
  axi_id_t line_held_id;
  logic [NumIds-1:0] id_listed;
  logic [NumIds-1:0][ReadCountWidth-1:0] id_count;
  logic order_push;
  logic order_pop;
  write_order_t order_head;
  logic order_empty;
  logic [WriteCountWidth-1:0] order_count;
  logic [WriteCountWidth-1:0] order_to_dram;
  logic [WriteCountWidth-1:0] order_stale;
  logic [1:0] ar_count;
  logic [1:0] aw_count;
  logic unused_wlast;
  // verilator lint_on UNUSEDSIGNAL

  assign unused_wlast = s_axi_wlast;

  // Purge after reset: request until the core side reports done, open once done falls again
  always_ff @(posedge aclk or negedge rst_n) begin
    if (!rst_n) begin
      purge_req_q  <= 1'b1;
      purge_open_q <= 1'b0;
    end else begin
      if (purge_req_q && disp_port_purge_done) begin
        purge_req_q <= 1'b0;
      end
      if (!purge_req_q && !disp_port_purge_done) begin
        purge_open_q <= 1'b1;
      end
    end
  end

  assign port_disp_purge_req = purge_req_q;
  assign purge_active = !purge_open_q;

  // Take requests only with the core side up, the window known and the purge over
  assign port_open = core_up && cfg_valid && purge_open_q;

  // Decode and hold address handshakes
  assign ar_decoded = burst_decode(
      s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst, cfg_window_base, cfg_row17
  );
  assign s_axi_arready = port_open && !ar_full;
  assign ar_take = s_axi_arvalid && s_axi_arready;

  lnd_fifo #(
      .Width($bits(burst_t)),
      .Depth(2)
  ) u_ar_fifo (
      .clk      (aclk),
      .rst_n    (rst_n),
      .push     (ar_take),
      .push_data(ar_decoded),
      .pop      (ar_head_pop),
      .head_data(ar_head),
      .empty    (ar_empty),
      .full     (ar_full),
      .count    (ar_count)
  );

  assign aw_decoded = burst_decode(
      s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst, cfg_window_base, cfg_row17
  );
  assign s_axi_awready = port_open && !aw_full;
  assign aw_take = s_axi_awvalid && s_axi_awready;

  lnd_fifo #(
      .Width($bits(burst_t)),
      .Depth(2)
  ) u_aw_fifo (
      .clk      (aclk),
      .rst_n    (rst_n),
      .push     (aw_take),
      .push_data(aw_decoded),
      .pop      (aw_head_pop),
      .head_data(aw_head),
      .empty    (aw_empty),
      .full     (aw_full),
      .count    (aw_count)
  );

  // Read side
  lnd_dmc_port_rd u_rd (
      .clk               (aclk),
      .rst_n             (rst_n),
      .core_up           (core_up),
      .purge_active      (purge_active),
      .ar_head_valid     (!ar_empty),
      .ar_head           (ar_head),
      .ar_head_pop       (ar_head_pop),
      .port_xing_ar_valid(port_xing_ar_valid),
      .port_xing_ar      (port_xing_ar),
      .xing_port_ar_ready(xing_port_ar_ready),
      .xing_port_rd_valid(xing_port_rd_valid),
      .xing_port_rd      (xing_port_rd),
      .port_xing_rd_ready(port_xing_rd_ready),
      .s_axi_rvalid      (s_axi_rvalid),
      .s_axi_rready      (s_axi_rready),
      .s_axi_rid         (s_axi_rid),
      .s_axi_rdata       (s_axi_rdata),
      .s_axi_rresp       (s_axi_rresp),
      .s_axi_rlast       (s_axi_rlast),
      .slot_free         (slot_free),
      .slot_to_dram      (slot_to_dram),
      .slot_head         (slot_head),
      .line_held         (line_held),
      .line_held_id      (line_held_id),
      .id_listed         (id_listed),
      .id_count          (id_count)
  );

  // Write side
  lnd_dmc_port_wr u_wr (
      .clk               (aclk),
      .rst_n             (rst_n),
      .core_up           (core_up),
      .purge_active      (purge_active),
      .w_open            (port_open),
      .aw_head_valid     (!aw_empty),
      .aw_head           (aw_head),
      .aw_head_pop       (aw_head_pop),
      .s_axi_wvalid      (s_axi_wvalid),
      .s_axi_wready      (s_axi_wready),
      .s_axi_wdata       (s_axi_wdata),
      .s_axi_wstrb       (s_axi_wstrb),
      .s_axi_bvalid      (s_axi_bvalid),
      .s_axi_bready      (s_axi_bready),
      .s_axi_bid         (s_axi_bid),
      .s_axi_bresp       (s_axi_bresp),
      .port_xing_wr_valid(port_xing_wr_valid),
      .port_xing_wr      (port_xing_wr),
      .xing_port_wr_ready(xing_port_wr_ready),
      .xing_port_b_valid (xing_port_b_valid),
      .xing_port_b       (xing_port_b),
      .port_xing_b_ready (port_xing_b_ready),
      .order_push        (order_push),
      .order_pop         (order_pop),
      .order_head        (order_head),
      .order_empty       (order_empty),
      .order_count       (order_count),
      .order_to_dram     (order_to_dram),
      .order_stale       (order_stale)
  );

endmodule

// verilog_format: off
`pragma diagnostic pop
// verilog_format: on
