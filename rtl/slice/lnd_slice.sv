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
    output logic slice_ctrl_hit_valid,
    output part_id_t slice_ctrl_hit_part,
    output part_occ_t slice_ctrl_occ,
    output logic slice_ctrl_ecc_err_valid,
    output ecc_err_t slice_ctrl_ecc_err,
    output logic slice_ctrl_ecc_corr_valid,
    // maintenance
    input logic maint_slice_start,
    input maint_cmd_t maint_slice_cmd,
    output logic slice_maint_done,
    // prefill
    input logic stash_slice_pf_valid,
    input pf_req_t stash_slice_pf,
    output logic slice_stash_pf_ready,
    output logic slice_stash_pf_done_valid,
    output logic slice_stash_pf_done_err,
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
  logic [NumEvict-1:0] evict_live;

  // Replay credit
  logic [NumPorts-1:0] tag_mshr_credit_ok;
  logic [NumPorts-1:0] mshr_tag_credit_wait;
  logic mshr_tag_ack_valid;
  mshr_ack_t mshr_tag_ack;
  logic tag_mshr_ack_take;
  logic [NumPorts-1:0] mshr_tag_ack_wait;

  // Maintenance walker
  logic walk_tag_valid;
  walk_slot_t walk_tag_slot;
  maint_cmd_t walk_tag_cmd;
  logic tag_walk_take_s0;
  logic tag_walk_rsp_valid;
  walk_rsp_t tag_walk_rsp;
  logic tag_walk_busy;

  // Read-out lane
  logic [EvictCountWidth-1:0] tag_evict_reserve_s2;
  logic tag_evict_out_alloc_valid;
  line_addr_t tag_evict_out_alloc_line;
  evict_idx_t evict_tag_out_alloc_idx;
  logic [NumBanks-1:0] tag_data_out_offer;
  logic tag_data_out_valid;
  set_idx_t tag_data_out_set;
  way_idx_t tag_data_out_way;
  logic data_tag_out_valid;
  da_rsp_t data_tag_out;

  // Prefill queue
  logic pf_queue_empty;
  logic pf_queue_full;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] pf_queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  pf_req_t pf_tag_req;
  logic tag_pf_pop;

  // Occupancy events
  logic tag_count_inc_valid;
  part_id_t tag_count_inc_part;
  way_mask_t tag_count_dec_ways;
  part_id_t [NumWays-1:0] tag_count_dec_owner;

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
      .walk_tag_valid(walk_tag_valid),
      .walk_tag_slot(walk_tag_slot),
      .walk_tag_cmd(walk_tag_cmd),
      .tag_walk_take_s0(tag_walk_take_s0),
      .tag_walk_rsp_valid(tag_walk_rsp_valid),
      .tag_walk_rsp(tag_walk_rsp),
      .tag_walk_busy(tag_walk_busy),
      .pf_tag_valid(!pf_queue_empty),
      .pf_tag_req(pf_tag_req),
      .tag_pf_pop(tag_pf_pop),
      .tag_pf_done_valid(slice_stash_pf_done_valid),
      .tag_pf_done_err(slice_stash_pf_done_err),
      .tag_count_hit_valid(slice_ctrl_hit_valid),
      .tag_count_hit_part(slice_ctrl_hit_part),
      .tag_count_inc_valid(tag_count_inc_valid),
      .tag_count_inc_part(tag_count_inc_part),
      .tag_count_dec_ways(tag_count_dec_ways),
      .tag_count_dec_owner(tag_count_dec_owner),
      .tag_ctrl_ecc_err_valid(slice_ctrl_ecc_err_valid),
      .tag_ctrl_ecc_err(slice_ctrl_ecc_err),
      .tag_ctrl_ecc_corr_valid(slice_ctrl_ecc_corr_valid),
      .tag_mshr_credit_ok(tag_mshr_credit_ok),
      .mshr_tag_credit_wait(mshr_tag_credit_wait),
      .mshr_tag_ack_valid(mshr_tag_ack_valid),
      .mshr_tag_ack(mshr_tag_ack),
      .tag_mshr_ack_take(tag_mshr_ack_take),
      .mshr_tag_ack_wait(mshr_tag_ack_wait),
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
      .tag_evict_reserve_s2(tag_evict_reserve_s2),
      .tag_evict_out_alloc_valid(tag_evict_out_alloc_valid),
      .tag_evict_out_alloc_line(tag_evict_out_alloc_line),
      .evict_tag_out_alloc_idx(evict_tag_out_alloc_idx),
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
      .data_tag_rsp_s5(data_tag_rsp_s5),
      .tag_data_out_offer(tag_data_out_offer),
      .tag_data_out_valid(tag_data_out_valid),
      .tag_data_out_set(tag_data_out_set),
      .tag_data_out_way(tag_data_out_way),
      .data_tag_out_valid(data_tag_out_valid),
      .data_tag_out(data_tag_out)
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
      .tag_mshr_credit_ok(tag_mshr_credit_ok),
      .mshr_tag_credit_wait(mshr_tag_credit_wait),
      .mshr_tag_ack_valid(mshr_tag_ack_valid),
      .mshr_tag_ack(mshr_tag_ack),
      .tag_mshr_ack_take(tag_mshr_ack_take),
      .mshr_tag_ack_wait(mshr_tag_ack_wait),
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
      .tag_evict_reserve_s2(tag_evict_reserve_s2),
      .tag_evict_out_alloc_valid(tag_evict_out_alloc_valid),
      .tag_evict_out_alloc_line(tag_evict_out_alloc_line),
      .evict_tag_out_alloc_idx(evict_tag_out_alloc_idx),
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

  // Maintenance walker
  lnd_maint_walk #(
      .SetsPerSlice(SetsPerSlice)
  ) u_maint_walk (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .maint_walk_start       (maint_slice_start),
      .maint_walk_cmd         (maint_slice_cmd),
      .walk_maint_done        (slice_maint_done),
      .walk_tag_valid         (walk_tag_valid),
      .walk_tag_slot          (walk_tag_slot),
      .walk_tag_cmd           (walk_tag_cmd),
      .tag_walk_take_s0       (tag_walk_take_s0),
      .tag_walk_rsp_valid     (tag_walk_rsp_valid),
      .tag_walk_rsp           (tag_walk_rsp),
      .tag_walk_busy          (tag_walk_busy),
      .evict_walk_free_count  (evict_tag_free_count),
      .evict_walk_live        (evict_live),
      .evict_walk_retire_valid(evict_tag_retire_valid),
      .evict_walk_retire_idx  (evict_tag_retire_idx)
  );

  // Prefill queue
  lnd_fifo #(
      .Width($bits(pf_req_t)),
      .Depth(2)
  ) u_pf_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (stash_slice_pf_valid && !pf_queue_full),
      .push_data(stash_slice_pf),
      .pop      (tag_pf_pop),
      .head_data(pf_tag_req),
      .empty    (pf_queue_empty),
      .full     (pf_queue_full),
      .count    (pf_queue_count)
  );

  assign slice_stash_pf_ready = !pf_queue_full;

  // Occupancy counters
  lnd_part_count u_part_count (
      .clk                (clk),
      .rst_n              (rst_n),
      .tag_count_inc_valid(tag_count_inc_valid),
      .tag_count_inc_part (tag_count_inc_part),
      .tag_count_dec_ways (tag_count_dec_ways),
      .tag_count_dec_owner(tag_count_dec_owner),
      .count_ctrl_occ     (slice_ctrl_occ)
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
      .data_tag_rsp_s5(data_tag_rsp_s5),
      .tag_data_out_offer(tag_data_out_offer),
      .tag_data_out_valid(tag_data_out_valid),
      .tag_data_out_set(tag_data_out_set),
      .tag_data_out_way(tag_data_out_way),
      .data_tag_out_valid(data_tag_out_valid),
      .data_tag_out(data_tag_out)
  );

endmodule
