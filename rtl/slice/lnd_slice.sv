// Cache slice

module lnd_slice
  import lnd_pkg::*;
  import lnd_slice_pkg::*;
#(
    parameter int SliceIndex = 0,
    parameter int SetsPerSlice = 1024,
    parameter int RspQueueDepth = 16
) (
    input logic clk,
    input logic rst_n,
    // crossbar
    input logic [NumPorts-1:0] xbar_slice_req_valid,
    input line_req_t [NumPorts-1:0] xbar_slice_req,
    output logic [NumPorts-1:0] slice_xbar_req_issue,
    output logic [NumPorts-1:0] slice_xbar_req_commit,
    output logic [NumPorts-1:0] slice_xbar_req_rewind,
    output logic [NumPorts-1:0] slice_xbar_rsp_valid,
    output rsp_beat_t [NumPorts-1:0] slice_xbar_rsp_beat,
    input logic [NumPorts-1:0] xbar_slice_rsp_credit,
    output logic [NumPorts-1:0] slice_xbar_wack_valid,
    output wack_t [NumPorts-1:0] slice_xbar_wack,
    // control
    output logic slice_ctrl_clear_done,
    output logic slice_ctrl_wb_err_valid,
    output wb_err_t slice_ctrl_wb_err,
    // AXI4 master
    output logic m_axi_awvalid,
    input logic m_axi_awready,
    output logic [MemIdWidth-1:0] m_axi_awid,
    output logic [AddrWidth-1:0] m_axi_awaddr,
    output logic [7:0] m_axi_awlen,
    output logic [2:0] m_axi_awsize,
    output logic [1:0] m_axi_awburst,
    output logic [3:0] m_axi_awcache,
    output logic [2:0] m_axi_awprot,
    output logic m_axi_wvalid,
    input logic m_axi_wready,
    output logic [DataWidth-1:0] m_axi_wdata,
    output logic [StrbWidth-1:0] m_axi_wstrb,
    output logic m_axi_wlast,
    input logic m_axi_bvalid,
    output logic m_axi_bready,
    input logic [MemIdWidth-1:0] m_axi_bid,
    input logic [1:0] m_axi_bresp,
    output logic m_axi_arvalid,
    input logic m_axi_arready,
    output logic [MemIdWidth-1:0] m_axi_arid,
    output logic [AddrWidth-1:0] m_axi_araddr,
    output logic [7:0] m_axi_arlen,
    output logic [2:0] m_axi_arsize,
    output logic [1:0] m_axi_arburst,
    output logic [3:0] m_axi_arcache,
    output logic [2:0] m_axi_arprot,
    input logic m_axi_rvalid,
    output logic m_axi_rready,
    input logic [MemIdWidth-1:0] m_axi_rid,
    input logic [DataWidth-1:0] m_axi_rdata,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast
);

  // Tag pipeline and MSHRs
  line_addr_t tag_mshr_lookup_addr_s1;
  mshr_match_t mshr_tag_match_s1;
  logic [NumMshrs-1:0] mshr_tag_open;
  logic [MshrCountWidth-1:0] mshr_tag_free_count;
  mshr_idx_t mshr_tag_free_idx;
  logic tag_mshr_op_valid_s2;
  mshr_op_t tag_mshr_op_s2;
  line_data_t tag_mshr_wdata_s2;
  line_strb_t tag_mshr_wstrb_s2;
  mshr_idx_t tag_mshr_read_idx_s2;
  line_data_t mshr_tag_read_data_s2;
  logic mshr_tag_read_dirty_s2;
  mshr_target_t mshr_tag_read_head_s2;
  logic mshr_tag_read_last_s2;
  logic mshr_tag_install_valid;
  mshr_install_t mshr_tag_install;
  logic tag_mshr_install_take_s0;
  logic mshr_tag_replay_valid;
  mshr_replay_t mshr_tag_replay;
  logic tag_mshr_replay_take_s0;
  logic tag_mshr_wake;

  // Tag pipeline and eviction buffer
  line_addr_t tag_evict_lookup_addr_s1;
  evict_match_t evict_tag_match_s1;
  logic [EvictCountWidth-1:0] evict_tag_free_count;
  logic tag_evict_alloc_valid_s2;
  evict_alloc_t tag_evict_alloc_s2;
  evict_idx_t evict_tag_alloc_idx_s2;
  logic tag_evict_data_valid_s6;
  evict_idx_t tag_evict_data_idx_s6;
  line_data_t tag_evict_data_s6;
  line_strb_t tag_evict_strb_s6;
  logic evict_tag_retire_valid;
  evict_idx_t evict_tag_retire_idx;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumEvict-1:0] evict_live;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDSIGNAL */

  // MSHRs and eviction buffer
  logic mshr_evict_pin_valid;
  evict_idx_t mshr_evict_pin_idx;
  logic mshr_evict_copy_valid;
  evict_idx_t mshr_evict_copy_idx;
  mshr_idx_t mshr_evict_copy_mshr;
  logic evict_mshr_copy_valid;
  mshr_idx_t evict_mshr_copy_mshr;
  line_data_t evict_mshr_copy_data;
  logic mshr_evict_ar_valid;
  logic evict_mshr_ar_ready;
  line_addr_t mshr_evict_ar_addr;
  mshr_idx_t mshr_evict_ar_id;
  logic evict_mshr_r_valid;
  mshr_idx_t evict_mshr_r_id;
  logic evict_mshr_r_beat;
  logic [DataWidth-1:0] evict_mshr_r_data;
  logic evict_mshr_r_err;

  // Data array
  logic tag_data_req_valid_s3;
  da_req_t tag_data_req_s3;
  logic tag_data_wr_valid_s6;
  da_req_t tag_data_wr_s6;
  logic data_tag_rsp_valid_s5;
  da_rsp_t data_tag_rsp_s5;

  // Tag pipeline
  lnd_tag_pipe #(
      .SliceIndex(SliceIndex),
      .SetsPerSlice(SetsPerSlice),
      .RspQueueDepth(RspQueueDepth)
  ) u_tag_pipe (
      .clk(clk),
      .rst_n(rst_n),
      .xbar_slice_req_valid(xbar_slice_req_valid),
      .xbar_slice_req(xbar_slice_req),
      .slice_xbar_req_issue(slice_xbar_req_issue),
      .slice_xbar_req_commit(slice_xbar_req_commit),
      .slice_xbar_req_rewind(slice_xbar_req_rewind),
      .slice_xbar_rsp_valid(slice_xbar_rsp_valid),
      .slice_xbar_rsp_beat(slice_xbar_rsp_beat),
      .xbar_slice_rsp_credit(xbar_slice_rsp_credit),
      .slice_xbar_wack_valid(slice_xbar_wack_valid),
      .slice_xbar_wack(slice_xbar_wack),
      .tag_ctrl_clear_done(slice_ctrl_clear_done),
      .tag_mshr_lookup_addr_s1(tag_mshr_lookup_addr_s1),
      .mshr_tag_match_s1(mshr_tag_match_s1),
      .mshr_tag_open(mshr_tag_open),
      .mshr_tag_free_count(mshr_tag_free_count),
      .mshr_tag_free_idx(mshr_tag_free_idx),
      .tag_mshr_op_valid_s2(tag_mshr_op_valid_s2),
      .tag_mshr_op_s2(tag_mshr_op_s2),
      .tag_mshr_wdata_s2(tag_mshr_wdata_s2),
      .tag_mshr_wstrb_s2(tag_mshr_wstrb_s2),
      .tag_mshr_read_idx_s2(tag_mshr_read_idx_s2),
      .mshr_tag_read_data_s2(mshr_tag_read_data_s2),
      .mshr_tag_read_dirty_s2(mshr_tag_read_dirty_s2),
      .mshr_tag_read_head_s2(mshr_tag_read_head_s2),
      .mshr_tag_read_last_s2(mshr_tag_read_last_s2),
      .mshr_tag_install_valid(mshr_tag_install_valid),
      .mshr_tag_install(mshr_tag_install),
      .tag_mshr_install_take_s0(tag_mshr_install_take_s0),
      .mshr_tag_replay_valid(mshr_tag_replay_valid),
      .mshr_tag_replay(mshr_tag_replay),
      .tag_mshr_replay_take_s0(tag_mshr_replay_take_s0),
      .tag_mshr_wake(tag_mshr_wake),
      .tag_evict_lookup_addr_s1(tag_evict_lookup_addr_s1),
      .evict_tag_match_s1(evict_tag_match_s1),
      .evict_tag_free_count(evict_tag_free_count),
      .tag_evict_alloc_valid_s2(tag_evict_alloc_valid_s2),
      .tag_evict_alloc_s2(tag_evict_alloc_s2),
      .evict_tag_alloc_idx_s2(evict_tag_alloc_idx_s2),
      .tag_evict_data_valid_s6(tag_evict_data_valid_s6),
      .tag_evict_data_idx_s6(tag_evict_data_idx_s6),
      .tag_evict_data_s6(tag_evict_data_s6),
      .tag_evict_strb_s6(tag_evict_strb_s6),
      .evict_tag_retire_valid(evict_tag_retire_valid),
      .evict_tag_retire_idx(evict_tag_retire_idx),
      .tag_data_req_valid_s3(tag_data_req_valid_s3),
      .tag_data_req_s3(tag_data_req_s3),
      .tag_data_wr_valid_s6(tag_data_wr_valid_s6),
      .tag_data_wr_s6(tag_data_wr_s6),
      .data_tag_rsp_valid_s5(data_tag_rsp_valid_s5),
      .data_tag_rsp_s5(data_tag_rsp_s5)
  );

  // MSHRs
  lnd_mshr u_mshr (
      .clk(clk),
      .rst_n(rst_n),
      .tag_mshr_lookup_addr_s1(tag_mshr_lookup_addr_s1),
      .mshr_tag_match_s1(mshr_tag_match_s1),
      .mshr_tag_open(mshr_tag_open),
      .mshr_tag_free_count(mshr_tag_free_count),
      .mshr_tag_free_idx(mshr_tag_free_idx),
      .tag_mshr_op_valid_s2(tag_mshr_op_valid_s2),
      .tag_mshr_op_s2(tag_mshr_op_s2),
      .tag_mshr_wdata_s2(tag_mshr_wdata_s2),
      .tag_mshr_wstrb_s2(tag_mshr_wstrb_s2),
      .tag_mshr_read_idx_s2(tag_mshr_read_idx_s2),
      .mshr_tag_read_data_s2(mshr_tag_read_data_s2),
      .mshr_tag_read_dirty_s2(mshr_tag_read_dirty_s2),
      .mshr_tag_read_head_s2(mshr_tag_read_head_s2),
      .mshr_tag_read_last_s2(mshr_tag_read_last_s2),
      .mshr_tag_install_valid(mshr_tag_install_valid),
      .mshr_tag_install(mshr_tag_install),
      .tag_mshr_install_take_s0(tag_mshr_install_take_s0),
      .mshr_tag_replay_valid(mshr_tag_replay_valid),
      .mshr_tag_replay(mshr_tag_replay),
      .tag_mshr_replay_take_s0(tag_mshr_replay_take_s0),
      .tag_mshr_wake(tag_mshr_wake),
      .mshr_evict_pin_valid(mshr_evict_pin_valid),
      .mshr_evict_pin_idx(mshr_evict_pin_idx),
      .mshr_evict_copy_valid(mshr_evict_copy_valid),
      .mshr_evict_copy_idx(mshr_evict_copy_idx),
      .mshr_evict_copy_mshr(mshr_evict_copy_mshr),
      .evict_mshr_copy_valid(evict_mshr_copy_valid),
      .evict_mshr_copy_mshr(evict_mshr_copy_mshr),
      .evict_mshr_copy_data(evict_mshr_copy_data),
      .mshr_evict_ar_valid(mshr_evict_ar_valid),
      .evict_mshr_ar_ready(evict_mshr_ar_ready),
      .mshr_evict_ar_addr(mshr_evict_ar_addr),
      .mshr_evict_ar_id(mshr_evict_ar_id),
      .evict_mshr_r_valid(evict_mshr_r_valid),
      .evict_mshr_r_id(evict_mshr_r_id),
      .evict_mshr_r_beat(evict_mshr_r_beat),
      .evict_mshr_r_data(evict_mshr_r_data),
      .evict_mshr_r_err(evict_mshr_r_err)
  );

  // Eviction buffer and memory master
  lnd_evict #(
      .SliceIndex(SliceIndex)
  ) u_evict (
      .clk(clk),
      .rst_n(rst_n),
      .tag_evict_lookup_addr_s1(tag_evict_lookup_addr_s1),
      .evict_tag_match_s1(evict_tag_match_s1),
      .evict_tag_free_count(evict_tag_free_count),
      .tag_evict_alloc_valid_s2(tag_evict_alloc_valid_s2),
      .tag_evict_alloc_s2(tag_evict_alloc_s2),
      .evict_tag_alloc_idx_s2(evict_tag_alloc_idx_s2),
      .tag_evict_data_valid_s6(tag_evict_data_valid_s6),
      .tag_evict_data_idx_s6(tag_evict_data_idx_s6),
      .tag_evict_data_s6(tag_evict_data_s6),
      .tag_evict_strb_s6(tag_evict_strb_s6),
      .evict_tag_retire_valid(evict_tag_retire_valid),
      .evict_tag_retire_idx(evict_tag_retire_idx),
      .evict_live(evict_live),
      .mshr_evict_pin_valid(mshr_evict_pin_valid),
      .mshr_evict_pin_idx(mshr_evict_pin_idx),
      .mshr_evict_copy_valid(mshr_evict_copy_valid),
      .mshr_evict_copy_idx(mshr_evict_copy_idx),
      .mshr_evict_copy_mshr(mshr_evict_copy_mshr),
      .evict_mshr_copy_valid(evict_mshr_copy_valid),
      .evict_mshr_copy_mshr(evict_mshr_copy_mshr),
      .evict_mshr_copy_data(evict_mshr_copy_data),
      .mshr_evict_ar_valid(mshr_evict_ar_valid),
      .evict_mshr_ar_ready(evict_mshr_ar_ready),
      .mshr_evict_ar_addr(mshr_evict_ar_addr),
      .mshr_evict_ar_id(mshr_evict_ar_id),
      .evict_mshr_r_valid(evict_mshr_r_valid),
      .evict_mshr_r_id(evict_mshr_r_id),
      .evict_mshr_r_beat(evict_mshr_r_beat),
      .evict_mshr_r_data(evict_mshr_r_data),
      .evict_mshr_r_err(evict_mshr_r_err),
      .evict_ctrl_wb_err_valid(slice_ctrl_wb_err_valid),
      .evict_ctrl_wb_err(slice_ctrl_wb_err),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast)
  );

  // Data array
  lnd_data_array #(
      .SetsPerSlice(SetsPerSlice)
  ) u_data_array (
      .clk(clk),
      .rst_n(rst_n),
      .tag_data_req_valid_s3(tag_data_req_valid_s3),
      .tag_data_req_s3(tag_data_req_s3),
      .tag_data_wr_valid_s6(tag_data_wr_valid_s6),
      .tag_data_wr_s6(tag_data_wr_s6),
      .data_tag_rsp_valid_s5(data_tag_rsp_valid_s5),
      .data_tag_rsp_s5(data_tag_rsp_s5)
  );

endmodule
