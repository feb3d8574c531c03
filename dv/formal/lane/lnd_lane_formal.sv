// Read-out lane proof harness

module lnd_lane_formal
  import lnd_pkg::*;
  import lnd_slice_pkg::*;
#(
    parameter int SetsPerSlice = 16,
    parameter int WalkBound = 9,
    parameter int WayBound = OutOfferWait + 2 * WalkBound + 3,
    localparam int SetBits = $clog2(SetsPerSlice),
    localparam int TagWidth = LineAddrWidth - 2 - SetBits
) (
    input logic                                    clk,
    input logic                                    rst_n,
    // walker offer and the maintenance source's grant at S0
    input logic                                    walk_valid,
    input set_idx_t                                walk_set,
    input logic                                    gnt,
    // walk slot handing ways over at S2
    input logic                                    push,
    input set_idx_t                                push_set,
    input way_mask_t                               push_ways,
    input logic       [ NumWays-1:0][TagWidth-1:0] push_tags,
    // slot lookups at S1
    input set_idx_t                                set_s1,
    input logic       [TagWidth-1:0]               tag_s1,
    // pipeline use of the data array and the eviction buffer port
    input logic                                    slot_s3,
    input logic                                    access_s3,
    input set_idx_t                                access_set_s3,
    input logic                                    evict_s3,
    input logic                                    write_s6,
    input set_idx_t                                write_set_s6,
    input logic                                    err_s5,
    input logic                                    corr_s5,
    // data array answer and eviction entry
    input logic                                    rsp_valid,
    input logic                                    rsp_unc,
    input logic                                    rsp_corr,
    input evict_idx_t                              alloc_idx,
    // the way whose line is followed
    input way_idx_t                                followed_way
);

  localparam int WaitWidth = 6;
  localparam int Stages = 3;

  typedef logic [TagWidth-1:0] tag_t;

  logic room;
  logic busy;
  logic offer;
  set_idx_t lane_set;
  way_mask_t skip_s1;
  logic match_s1;
  logic alloc_valid;
  line_addr_t alloc_line;
  logic launch;
  set_idx_t launch_set;
  way_idx_t launch_way;
  logic data_valid;
  evict_idx_t data_idx;
  da_rsp_t rsp;

  // Start in reset for one cycle
  logic started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;
  always_comb assume (rst_n == started_q);

  // Answer the read with free error flags
  always_comb begin
    rsp = '0;
    rsp.uncorrectable = {GranulesPerLine{rsp_unc}};
    rsp.corrected = {GranulesPerLine{rsp_corr}};
  end

  lnd_tag_pipe_readout #(
      .SetsPerSlice(SetsPerSlice)
  ) u_lane (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .pipe_out_push_s2         (push),
      .pipe_out_set_s2          (push_set),
      .pipe_out_ways_s2         (push_ways),
      .pipe_out_tags_s2         (push_tags),
      .pipe_out_set_s1          (set_s1),
      .pipe_out_tag_s1          (tag_s1),
      .pipe_out_walk_valid_s0   (walk_valid),
      .pipe_out_gnt_s0          (gnt),
      .pipe_out_s3_valid        (access_s3),
      .pipe_out_s3_set          (access_set_s3),
      .pipe_out_s3_evict        (evict_s3),
      .pipe_out_s6_valid        (write_s6),
      .pipe_out_s6_set          (write_set_s6),
      .pipe_out_ecc_err_s5      (err_s5),
      .pipe_out_ecc_corr_s5     (corr_s5),
      .out_pipe_room            (room),
      .out_pipe_busy            (busy),
      .out_pipe_offer           (offer),
      .out_pipe_set             (lane_set),
      .out_pipe_skip_s1         (skip_s1),
      .out_pipe_match_s1        (match_s1),
      .tag_evict_out_alloc_valid(alloc_valid),
      .tag_evict_out_alloc_line (alloc_line),
      .evict_tag_out_alloc_idx  (alloc_idx),
      .tag_data_out_offer       (),
      .tag_data_out_valid       (launch),
      .tag_data_out_set         (launch_set),
      .tag_data_out_way         (launch_way),
      .data_tag_out_valid       (rsp_valid),
      .data_tag_out             (rsp),
      .out_data_valid           (data_valid),
      .out_data_idx             (data_idx),
      .out_data                 (),
      .out_ecc_err_valid        (),
      .out_ecc_err_line         (),
      .out_ecc_corr_valid       ()
  );

  // Follow one way for the whole run
  way_idx_t followed_way_q;
  always_ff @(posedge clk) followed_way_q <= followed_way;
  always_comb assume (!started_q || followed_way == followed_way_q);

  // Reference of the handed-over ways: those not read out yet, and those whose entry is
  // not live yet, which is one cycle after its allocation
  set_idx_t model_set_q;
  way_mask_t model_left_q;
  way_mask_t model_pend_q;
  tag_t followed_tag_q;
  way_mask_t lowest_left;
  way_mask_t launch_pick;
  logic [Stages:1] launch_q;
  way_idx_t [Stages:1] launch_way_q;
  evict_idx_t [Stages:2] alloc_idx_q;

  assign lowest_left = model_left_q & ~(model_left_q - 1'b1);
  assign launch_pick = launch ? way_mask_t'(1) << launch_way : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_left_q <= '0;
      model_pend_q <= '0;
      launch_q     <= '0;
    end else begin
      launch_q <= {launch_q[Stages-1:1], launch};
      if (push) begin
        model_left_q <= push_ways;
        model_pend_q <= push_ways;
      end else begin
        model_left_q <= model_left_q & ~launch_pick;
        if (launch_q[1]) begin
          model_pend_q <= model_pend_q & ~(way_mask_t'(1) << launch_way_q[1]);
        end
      end
    end
    if (push) begin
      model_set_q <= push_set;
      followed_tag_q <= push_tags[followed_way];
    end
    launch_way_q <= {launch_way_q[Stages-1:1], launch_way};
    alloc_idx_q  <= {alloc_idx_q[Stages-1:2], alloc_idx};
  end

  // Line of the followed way, rebuilt from its tag, set and slice 0
  line_addr_t followed_line;

  always_comb begin
    followed_line = '0;
    followed_line[LineAddrWidth-1-:TagWidth] = followed_tag_q;
    followed_line[2+:SetBits] = model_set_q[SetBits-1:0];
    followed_line[1:0] = followed_line[3:2] ^ followed_line[5:4] ^ followed_line[7:6];
  end

  // Count the cycles a chosen way waits, up to its read-out
  logic [WaitWidth-1:0] way_wait_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !u_lane.head_valid_q || launch) begin
      way_wait_q <= '0;
    end else if (way_wait_q != '1) begin
      way_wait_q <= way_wait_q + 1'b1;
    end
  end

  // Maintenance source as S0 sees it: the lane's offer hides the walker's
  logic src_valid;
  set_idx_t src_set;
  logic lane_gnt;
  logic walk_take;

  assign src_valid = offer || walk_valid;
  assign src_set   = offer ? lane_set : walk_set;
  assign lane_gnt  = gnt && offer;
  assign walk_take = gnt && !offer && walk_valid;

  // Follow the source's offers, the walk slots to S2 and the lane's slots to S5
  logic src_valid_q;
  set_idx_t src_set_q;
  logic gnt_q;
  logic walk_valid_q;
  set_idx_t walk_set_q;
  logic walk_take_q;
  logic offer_q;
  logic offer_want_q;
  logic [WaitWidth-1:0] src_wait_q;
  logic [2:1] take_q;
  logic [5:1] lane_slot_q;
  set_idx_t [3:1] lane_slot_set_q;
  logic [2:1] pipe_slot_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      src_valid_q  <= 1'b0;
      walk_valid_q <= 1'b0;
      take_q       <= '0;
      lane_slot_q  <= '0;
      pipe_slot_q  <= '0;
      offer_q      <= 1'b0;
      offer_want_q <= 1'b0;
    end else begin
      src_valid_q <= src_valid;
      walk_valid_q <= walk_valid;
      take_q <= {take_q[1], walk_take};
      lane_slot_q <= {lane_slot_q[4:1], lane_gnt};
      pipe_slot_q <= {pipe_slot_q[1], slot_s3};
      offer_q <= offer;
      offer_want_q <= u_lane.head_valid_q && (model_left_q != '0) && !launch &&
          (way_wait_q >= WaitWidth'(OutOfferWait)) && (lane_slot_q[3:1] == '0) && !lane_gnt;
    end
    src_set_q <= src_set;
    gnt_q <= gnt;
    walk_set_q <= walk_set;
    walk_take_q <= walk_take;
    lane_slot_set_q <= {lane_slot_set_q[2:1], lane_set};
    if (!rst_n || !src_valid || gnt) begin
      src_wait_q <= '0;
    end else begin
      src_wait_q <= src_wait_q + 1'b1;
    end
  end

  // The walker holds its offer and set until taken, and the source is granted within
  // WalkBound cycles of its offer (the walk slot proof), only while it offers
  always_comb begin
    if (walk_valid_q && !walk_take_q) begin
      assume (walk_valid && walk_set == walk_set_q);
    end
    assume (!gnt || src_valid);
    assume (!(src_valid && !gnt && src_wait_q == WaitWidth'(WalkBound - 1)));
  end

  // A walk slot taken two cycles before hands ways of a set of the slice over at S2,
  // only while the lane has room
  always_comb begin
    if (push) begin
      assume (take_q[2] && room && push_ways != '0);
      assume (push_set < set_idx_t'(SetsPerSlice));
    end
  end

  // The pipeline's S3 access and eviction belong to a slot in S3, whose data errors are
  // reported at S5. A granted lane slot enters no stage, so its S3 cycle has no slot, and
  // the partial-write hold at its grant keeps S6 writes out of its bank.
  always_comb begin
    assume (!access_s3 || slot_s3);
    assume (!evict_s3 || slot_s3);
    assume (!(err_s5 || corr_s5) || pipe_slot_q[2]);
    if (lane_slot_q[3]) begin
      assume (!slot_s3);
      assume (!write_s6 || bank_of(write_set_s6) != bank_of(lane_slot_set_q[3]));
    end
  end

  // Properties
  always_ff @(posedge clk) begin
    if (rst_n) begin
`ifdef BOUND
      // a chosen way is read out within WayBound - 1 cycles of its choice
      assert (way_wait_q < WaitWidth'(WayBound));
`endif
`ifdef OFFER
      // the offer rises only over no waiting maintenance offer, while a chosen way waits
      // that is not read out in that cycle, and with no granted lane slot before its S3
      if (offer && !offer_q) begin
        assert (!(walk_valid_q && !gnt_q));
        assert (offer_want_q);
      end
      // it is held with its set until granted, and so is every offer of the source
      if (offer_q && !(gnt_q && src_valid_q)) begin
        assert (offer && lane_set == src_set_q);
      end
      if (src_valid_q && !gnt_q) begin
        assert (src_valid && src_set == src_set_q);
      end
      // a lane slot keeps its set to S3, and no offer is up while one is on its way
      if (lane_slot_q[3]) begin
        assert (lane_set == lane_slot_set_q[3]);
      end
      if (lane_slot_q[3:1] != '0) begin
        assert (!offer);
      end
`endif
`ifdef READ
      // the granted slot reads the chosen way in its S3 cycle
      if (lane_slot_q[3] && u_lane.head_valid_q) begin
        assert (launch);
      end
      // a read-out takes the lowest way left, in a cycle whose conditions hold
      if (launch) begin
        assert (model_left_q != '0 && launch_pick == lowest_left);
        assert (launch_set == model_set_q);
        assert (!(access_s3 && bank_of(access_set_s3) == bank_of(launch_set)));
        assert (!(write_s6 && bank_of(write_set_s6) == bank_of(launch_set)));
        assert (!evict_s3);
      end
      // its entry is allocated in the next cycle and the line goes in two cycles later
      assert (alloc_valid == launch_q[1]);
      assert (data_valid == launch_q[3]);
      if (launch_q[3]) begin
        assert (data_idx == alloc_idx_q[3]);
      end
      if (alloc_valid && launch_way_q[1] == followed_way) begin
        assert (model_pend_q[followed_way] && alloc_line == followed_line);
      end
      // no data error report is lost
      if (u_lane.report_push && u_lane.report_full) begin
        assert (u_lane.report_pop);
      end
`endif
`ifdef PEND
      // every way not live yet is pending at S1, and no other way
      assert (skip_s1 == ((model_pend_q != '0 && set_s1 == model_set_q) ? model_pend_q : '0));
      if (skip_s1[followed_way] && tag_s1 == followed_tag_q) begin
        assert (match_s1);
      end
      assert (busy == (model_pend_q != '0));
      assert (room == (model_pend_q == '0 && !offer));
      if (model_left_q != '0) begin
        assert (lane_set == model_set_q);
      end
`endif
    end
  end

  // Helper invariants, which keep the induction to reachable states
  logic [3:0] inflight;

  assign inflight = 4'(u_lane.alloc_valid_q) + 4'(u_lane.flight_valid_q) + 4'(u_lane.line_valid_q);

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // lane state against the reference
      assert (u_lane.valid_q == (model_left_q != '0));
      assert (u_lane.ways_q == model_left_q || !u_lane.valid_q);
      assert ((model_left_q & ~model_pend_q) == '0);
      assert (model_pend_q == (model_left_q | (u_lane.alloc_valid_q ? u_lane.alloc_pick_q : '0)));
      assert (!u_lane.alloc_valid_q || u_lane.alloc_pick_q == way_mask_t'(1) << launch_way_q[1]);
      assert (!u_lane.alloc_valid_q || !model_left_q[launch_way_q[1]]);
      assert (u_lane.alloc_valid_q == launch_q[1]);
      assert (u_lane.flight_valid_q == launch_q[2]);
      assert (u_lane.line_valid_q == launch_q[3]);
      if (model_pend_q != '0) begin
        assert (u_lane.set_q == model_set_q);
      end
      if (model_pend_q[followed_way]) begin
        assert (u_lane.tags_q[followed_way] == followed_tag_q);
      end
      if (u_lane.alloc_valid_q && launch_way_q[1] == followed_way) begin
        assert (u_lane.alloc_line_q == followed_line);
      end
      if (u_lane.head_valid_q && u_lane.head_way_q == followed_way) begin
        assert (u_lane.head_line_q == followed_line);
      end
      // the chosen way is the lowest way left, chosen one cycle after the hand-over
      if (u_lane.head_valid_q) begin
        assert (u_lane.valid_q && u_lane.head_pick_q == lowest_left);
        assert (u_lane.head_pick_q == way_mask_t'(1) << u_lane.head_way_q);
      end else begin
        assert (u_lane.head_pick_q == '0);
        assert (!u_lane.valid_q || u_lane.wait_q == '0);
      end
      assert (u_lane.offer_q == '0 || u_lane.head_valid_q);
      // granted slots, of which one at most is on its way
      assert (u_lane.bubble_q == lane_slot_q[3:1]);
      assert ((lane_slot_q[3:1] & (lane_slot_q[3:1] - 1'b1)) == '0);
      assert (lane_slot_q[3:1] == '0 || !offer);
      assert (u_lane.slot_offer_q == offer);
      // waits against the bound
      assert (src_wait_q < WaitWidth'(WalkBound));
      assert (int'(u_lane.wait_q) <= OutOfferWait);
      assert (way_wait_q == WaitWidth'(u_lane.wait_q) || (int'(u_lane.wait_q) == OutOfferWait &&
              way_wait_q > WaitWidth'(OutOfferWait)));
      if (!u_lane.head_valid_q) begin
        assert (way_wait_q == '0);
      end
      if (u_lane.head_valid_q && int'(u_lane.wait_q) == OutOfferWait && !offer && lane_slot_q[3:1] == '0)
      begin
        assert (way_wait_q <= WaitWidth'(OutOfferWait) + (walk_valid ? src_wait_q : '0));
      end
      if (offer && u_lane.head_valid_q) begin
        assert (way_wait_q <= WaitWidth'(OutOfferWait + WalkBound) + src_wait_q);
      end
      for (int stage = 1; stage <= Stages; stage++) begin
        if (lane_slot_q[stage] && u_lane.head_valid_q) begin
          assert (way_wait_q <= WaitWidth'(OutOfferWait + 2 * WalkBound + stage - 1));
        end
      end
      // reports queued and in flight fit, but for one in a granted slot's S4 and S5 cycles,
      // whose empty S5 passes a report on
      assert (5'(u_lane.report_count) + 5'(inflight) <=
              5'd4 + 5'(lane_slot_q[4] || lane_slot_q[5]));
    end
  end

`ifdef COVER
  // The bound is exact, and a granted slot reads out with the report queue full, reads a way
  // chosen after the grant, and reads in the lane's own slot a way whose line is followed
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (launch && way_wait_q == WaitWidth'(WayBound - 1));
      cover (launch && lane_slot_q[3] && u_lane.report_full);
      cover (launch && lane_slot_q[3] && launch_q[3:1] != '0);
      cover (alloc_valid && launch_way_q[1] == followed_way && lane_slot_q[4] && match_s1);
    end
  end
`endif

endmodule
