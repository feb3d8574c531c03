// Read-out lane bounds

module lnd_lane_formal
  import lnd_pkg::*;
  import lnd_slice_pkg::*;
#(
    parameter int WayBound  = 15,
    parameter int StopBound = 7
) (
    input logic clk,
    input logic rst_n,
    input logic issue_s0,
    input logic push,
    input set_idx_t push_set,
    input way_mask_t push_ways,
    input logic [NumWays-1:0][7:0] push_tags,
    input logic s3_da,
    input logic s3_evict,
    input logic s5_err,
    input logic s5_corr,
    input logic s6_wr,
    input set_idx_t s3_set,
    input set_idx_t s6_set,
    input logic out_rsp_valid,
    input logic out_rsp_unc,
    input logic out_rsp_corr
);
  logic started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;
  always_comb assume (rst_n == started_q);

  logic room;
  logic busy;
  logic hold_valid;
  logic hold_all;
  set_idx_t hold_set;
  logic [6:1] issued_q;
  da_rsp_t out_rsp;

  // S0 issues nothing while stopped; later stages only follow issued slots
  always_comb begin
    assume (!(issue_s0 && hold_all));
    assume (!push || (room && push_ways != '0 && !push_ways[0] && issued_q[2]));
    assume (!s3_da || issued_q[3]);
    assume (!s3_evict || issued_q[3]);
    assume (!(s5_err || s5_corr) || issued_q[5]);
    assume (!s6_wr || issued_q[6]);
  end
  always_ff @(posedge clk) issued_q <= rst_n ? {issued_q[5:1], issue_s0} : '0;

  always_comb begin
    out_rsp = '0;
    out_rsp.uncorrectable = {GranulesPerLine{out_rsp_unc}};
    out_rsp.corrected = {GranulesPerLine{out_rsp_corr}};
  end

  lnd_tag_pipe_readout #(
      .SetsPerSlice(16)
  ) u_lane (
      .clk(clk),
      .rst_n(rst_n),
      .pipe_out_push_s2(push),
      .pipe_out_set_s2(push_set),
      .pipe_out_ways_s2(push_ways),
      .pipe_out_tags_s2(push_tags),
      .pipe_out_s3_valid(s3_da),
      .pipe_out_s3_set(s3_set),
      .pipe_out_s3_evict(s3_evict),
      .pipe_out_s6_valid(s6_wr),
      .pipe_out_s6_set(s6_set),
      .pipe_out_ecc_err_s5(s5_err),
      .pipe_out_ecc_corr_s5(s5_corr),
      .out_pipe_room(room),
      .out_pipe_busy(busy),
      .out_pipe_hold_valid(hold_valid),
      .out_pipe_hold_set(hold_set),
      .out_pipe_hold_all(hold_all),
      .tag_evict_out_alloc_valid(),
      .tag_evict_out_alloc_line(),
      .evict_tag_out_alloc_idx('0),
      .tag_data_out_offer(),
      .tag_data_out_valid(),
      .tag_data_out_set(),
      .tag_data_out_way(),
      .data_tag_out_valid(out_rsp_valid),
      .data_tag_out(out_rsp),
      .out_data_valid(),
      .out_data_idx(),
      .out_data(),
      .out_ecc_err_valid(),
      .out_ecc_err_line(),
      .out_ecc_corr_valid()
  );

  // Same counts as the tag pipeline checker
  logic [8:0] hold_cycles_q;
  logic [8:0] hold_limit_q;
  logic [8:0] stop_q;
  logic [8:0] way_wait_q;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_cycles_q <= '0;
      hold_limit_q <= '0;
      stop_q <= '0;
      way_wait_q <= '0;
    end else begin
      if (push) begin
        hold_cycles_q <= 9'd1;
        hold_limit_q  <= 9'(WayBound * $countones(push_ways) + 2);
      end else if (hold_valid && hold_cycles_q != '1) begin
        hold_cycles_q <= hold_cycles_q + 1'b1;
      end
      stop_q <= !hold_all ? '0 : stop_q + 1'b1;
      way_wait_q <= (!u_lane.head_valid_q || u_lane.launch) ? '0 : way_wait_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
`ifdef HOLD
      assert (!hold_valid || hold_cycles_q < hold_limit_q);
`endif
`ifdef STOP
      assert (!hold_all || stop_q < 9'(StopBound));
`endif
`ifdef WAY
      assert (way_wait_q < 9'(WayBound - 1) || u_lane.launch || !u_lane.head_valid_q);
`endif
`ifdef HELPERS
      // Inductive helpers
      if (hold_all) begin
        for (int j = 1; j <= 6; j++) assert (9'(j) > stop_q || !issued_q[j]);
        assert (stop_q < 9'd6 || u_lane.report_count <= 3);
      end
      if (u_lane.wait_q >= 4'd3) assert (u_lane.inflight == 0);
      if (u_lane.valid_q) begin
        assert (10'(hold_cycles_q) + 10'(WayBound * $countones(
            u_lane.ways_q
        )) <= 10'(hold_limit_q) + 10'd1 + (u_lane.head_valid_q ? 10'(way_wait_q) : 10'd0));
        assert (hold_cycles_q >= 9'd1);
        assert (u_lane.ways_q != '0);
        assert (hold_limit_q <= 9'd227);
      end
      if (u_lane.head_valid_q) begin
        assert (($countones(
            u_lane.head_pick_q
        ) == 1) && (u_lane.head_pick_q & ~u_lane.ways_q) == '0);
        assert (way_wait_q <= 9'd14);
      end else begin
        assert (u_lane.head_pick_q == '0);
      end
      assert (u_lane.wait_q <= 4'd8);
      assert (!hold_all || u_lane.valid_q);
      assert (u_lane.head_valid_q -> u_lane.valid_q);
      assert (!u_lane.head_valid_q -> u_lane.wait_q == 0);
      assert (way_wait_q == 9'(u_lane.wait_q) || (u_lane.wait_q == 4'd8 && way_wait_q >= 9'd8));
      assert (u_lane.report_count + u_lane.inflight <= 4);
      assert (hold_all -> stop_q == way_wait_q - 9'd8);
`endif
    end
  end
endmodule
