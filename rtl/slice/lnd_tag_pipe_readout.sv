// Tag pipeline read-out lane

module lnd_tag_pipe_readout
  import lnd_pkg::*;
  import lnd_slice_pkg::*;
#(
    parameter int SliceIndex = 0,
    parameter int SetsPerSlice = 1024,
    localparam int SetBits = $clog2(SetsPerSlice),
    localparam int TagWidth = LineAddrWidth - 2 - SetBits
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    // ways a walk slot hands over at S2
    input  logic                                    pipe_out_push_s2,
    input  set_idx_t                                pipe_out_set_s2,
    input  way_mask_t                               pipe_out_ways_s2,
    input  logic       [ NumWays-1:0][TagWidth-1:0] pipe_out_tags_s2,
    // slot at S1, and the maintenance source's walker offer and grant at S0
    input  set_idx_t                                pipe_out_set_s1,
    input  logic       [TagWidth-1:0]               pipe_out_tag_s1,
    input  logic                                    pipe_out_walk_valid_s0,
    input  logic                                    pipe_out_gnt_s0,
    // data array and eviction buffer use of the pipeline
    input  logic                                    pipe_out_s3_valid,
    input  set_idx_t                                pipe_out_s3_set,
    input  logic                                    pipe_out_s3_evict,
    input  logic                                    pipe_out_s6_valid,
    input  set_idx_t                                pipe_out_s6_set,
    input  logic                                    pipe_out_ecc_err_s5,
    input  logic                                    pipe_out_ecc_corr_s5,
    // state seen by S0, S1, S2 and the walker
    output logic                                    out_pipe_room,
    output logic                                    out_pipe_busy,
    output logic                                    out_pipe_offer,
    output set_idx_t                                out_pipe_set,
    output way_mask_t                               out_pipe_skip_s1,
    output logic                                    out_pipe_match_s1,
    // eviction buffer
    output logic                                    tag_evict_out_alloc_valid,
    output line_addr_t                              tag_evict_out_alloc_line,
    input  evict_idx_t                              evict_tag_out_alloc_idx,
    // data array
    output logic       [NumBanks-1:0]               tag_data_out_offer,
    output logic                                    tag_data_out_valid,
    output set_idx_t                                tag_data_out_set,
    output way_idx_t                                tag_data_out_way,
    input  logic                                    data_tag_out_valid,
    input  da_rsp_t                                 data_tag_out,
    // line into the eviction buffer, and its data error report
    output logic                                    out_data_valid,
    output evict_idx_t                              out_data_idx,
    output line_data_t                              out_data,
    output logic                                    out_ecc_err_valid,
    output line_addr_t                              out_ecc_err_line,
    output logic                                    out_ecc_corr_valid
);

  localparam slice_idx_t SliceBits = slice_idx_t'(SliceIndex);
  localparam int WaitWidth = $clog2(OutOfferWait + 1);
  localparam logic [WaitWidth-1:0] OfferWait = WaitWidth'(OutOfferWait);
  localparam int BubbleStages = 3;
  localparam int ReportDepth = 4;
  localparam int ReportCountWidth = $clog2(ReportDepth + 1);
  localparam logic [ReportCountWidth:0] ReportLimit = (ReportCountWidth + 1)'(ReportDepth);

  typedef logic [TagWidth-1:0] tag_t;

  // Data error report waiting for the report outputs
  typedef struct packed {
    logic       err;
    logic       corr;
    line_addr_t line_addr;
  } out_report_t;

  // Rebuild a line address from tag, set and slice
  function automatic line_addr_t line_of(tag_t tag, logic [SetBits-1:0] set);
    line_addr_t line_addr;
    line_addr = '0;
    line_addr[LineAddrWidth-1-:TagWidth] = tag;
    line_addr[2+:SetBits] = set;
    line_addr[1:0] = SliceBits ^ line_addr[3:2] ^ line_addr[5:4] ^ line_addr[7:6];
    return line_addr;
  endfunction

  // Set whose ways wait for their read-out
  logic                                             valid_q;
  set_idx_t                                         set_q;
  way_mask_t                                        ways_q;
  logic        [         NumWays-1:0][TagWidth-1:0] tags_q;

  // Next way to read out, chosen a cycle ahead
  logic                                             head_valid_q;
  way_mask_t                                        head_pick_q;
  way_idx_t                                         head_way_q;
  line_addr_t                                       head_line_q;
  way_mask_t                                        rest;
  way_mask_t                                        rest_pick;
  way_idx_t                                         rest_way;
  logic                                             head_load;
  logic        [        NumBanks-1:0]               offer_q;

  logic                                             bank_busy;
  logic                                             report_room;
  logic                                             report_spare;
  logic                                             launch;
  logic        [       WaitWidth-1:0]               wait_q;
  logic                                             offer_want;
  logic                                             slot_offer_q;
  logic                                             lane_gnt_s0;
  logic        [    BubbleStages-1:0]               bubble_q;
  way_mask_t                                        pend_ways;
  logic                                             pend_set_s1;
  way_mask_t                                        tag_match_s1;

  logic                                             alloc_valid_q;
  way_mask_t                                        alloc_pick_q;
  line_addr_t                                       alloc_line_q;
  logic                                             flight_valid_q;
  evict_idx_t                                       flight_idx_q;
  line_addr_t                                       flight_line_q;
  logic                                             line_valid_q;
  evict_idx_t                                       line_idx_q;
  line_data_t                                       line_data_q;
  out_report_t                                      line_report_q;
  logic        [                 1:0]               inflight;

  logic                                             report_push;
  logic                                             report_pop;
  out_report_t                                      report_head;
  logic                                             report_empty;
  // Steered by the count alone
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                             report_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [ReportCountWidth-1:0]               report_count;

  // Read out in a cycle in which neither the S3 access nor the S6 write uses the bank,
  // the slot in S3 puts no line into the eviction buffer three cycles on, and every
  // read-out in flight can still queue its data error report
  assign bank_busy = (pipe_out_s3_valid && (bank_of(
      pipe_out_s3_set
  ) == bank_of(
      set_q
  ))) || (pipe_out_s6_valid && (bank_of(
      pipe_out_s6_set
  ) == bank_of(
      set_q
  )));
  assign inflight = 2'(alloc_valid_q) + 2'(flight_valid_q) + 2'(line_valid_q);
  assign report_room = (ReportCountWidth + 1)'(report_count) + (ReportCountWidth + 1)'(inflight)
      < ReportLimit;
  assign report_spare = (ReportCountWidth + 1)'(report_count) + (ReportCountWidth + 1)'(inflight)
      <= ReportLimit;

  // A granted slot in S3 may read out with the report queue full, because the empty slot's S5
  // cycle passes one report on before the read-out's own report arrives
  assign launch = head_valid_q && !bank_busy && !pipe_out_s3_evict &&
      (report_room || (bubble_q[BubbleStages-1] && report_spare));

  // Take a set in while the lane is empty, and let it go with its last read-out
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else if (pipe_out_push_s2) begin
      valid_q <= 1'b1;
    end else if (launch && (rest == '0)) begin
      valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_out_push_s2) begin
      set_q  <= pipe_out_set_s2;
      ways_q <= pipe_out_ways_s2;
      tags_q <= pipe_out_tags_s2;
    end else if (launch) begin
      ways_q <= rest;
    end
  end

  // Choose the next way from registers: the lowest way left once the current one
  // is read out. The pick is empty while no way is chosen.
  assign rest = ways_q & ~head_pick_q;
  assign rest_pick = rest & ~(rest - 1'b1);

  always_comb begin
    rest_way = '0;
    for (int way = 0; way < NumWays; way++) begin
      if (rest_pick[way]) begin
        rest_way = way_idx_t'(way);
      end
    end
  end

  assign head_load = launch || (!head_valid_q && valid_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
      head_pick_q  <= '0;
      offer_q      <= '0;
    end else if (head_load) begin
      head_valid_q <= rest != '0;
      head_pick_q  <= rest_pick;
      offer_q      <= (rest != '0) ? (NumBanks'(1) << bank_of(set_q)) : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (head_load) begin
      head_way_q  <= rest_way;
      head_line_q <= line_of(tags_q[rest_way], set_q[SetBits-1:0]);
    end
  end

  // Count the cycles a chosen way waits, up to the offer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else if (!head_valid_q || launch) begin
      wait_q <= '0;
    end else if (wait_q != OfferWait) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  // Track granted slots on their way to S3
  assign lane_gnt_s0 = pipe_out_gnt_s0 && slot_offer_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bubble_q <= '0;
    end else begin
      bubble_q <= {bubble_q[BubbleStages-2:0], lane_gnt_s0};
    end
  end

  // Ask S0 for an empty slot once the chosen way has waited, so that its S3 cycle leaves
  // the bank and the line port free. Raise the offer only when the maintenance source has
  // no offer waiting, and hold it with its set until it is granted, so that every offer the
  // arbiter sees keeps its set until its grant.
  assign offer_want = head_valid_q && (wait_q == OfferWait) && !launch && (bubble_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_offer_q <= 1'b0;
    end else if (lane_gnt_s0) begin
      slot_offer_q <= 1'b0;
    end else if (offer_want && (!pipe_out_walk_valid_s0 || pipe_out_gnt_s0)) begin
      slot_offer_q <= 1'b1;
    end
  end

  assign out_pipe_offer = slot_offer_q;
  assign out_pipe_set = set_q;

  // Take no set while an entry or an offer of the last one is outstanding
  assign out_pipe_room = !valid_q && !alloc_valid_q && !slot_offer_q;
  assign out_pipe_busy = valid_q || alloc_valid_q;

  // Keep a way pending until its eviction entry is live for the S1 lookups
  assign pend_ways = (valid_q ? ways_q : '0) | (alloc_valid_q ? alloc_pick_q : '0);
  assign pend_set_s1 = (valid_q || alloc_valid_q) && (pipe_out_set_s1 == set_q);

  always_comb begin
    for (int way = 0; way < NumWays; way++) begin
      tag_match_s1[way] = tags_q[way] == pipe_out_tag_s1;
    end
  end

  assign out_pipe_skip_s1   = pend_set_s1 ? pend_ways : '0;
  assign out_pipe_match_s1  = (out_pipe_skip_s1 & tag_match_s1) != '0;

  // Offer the way to its bank, and read it
  assign tag_data_out_offer = offer_q;
  assign tag_data_out_valid = launch;
  assign tag_data_out_set   = set_q;
  assign tag_data_out_way   = head_way_q;

  // Allocate the reserved entry a cycle later, from registers. The way stays pending and
  // the lane busy in that cycle, so the walker and the lookups see the entry live before
  // they may need it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_valid_q  <= 1'b0;
      flight_valid_q <= 1'b0;
      line_valid_q   <= 1'b0;
    end else begin
      alloc_valid_q  <= launch;
      flight_valid_q <= alloc_valid_q;
      line_valid_q   <= flight_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (launch) begin
      alloc_pick_q <= head_pick_q;
      alloc_line_q <= head_line_q;
    end
    if (alloc_valid_q) begin
      flight_idx_q  <= evict_tag_out_alloc_idx;
      flight_line_q <= alloc_line_q;
    end
    if (flight_valid_q) begin
      line_idx_q <= flight_idx_q;
      line_data_q <= data_tag_out.data;
      line_report_q <= '{
          err: data_tag_out_valid && (data_tag_out.uncorrectable != '0),
          corr: data_tag_out_valid && (data_tag_out.corrected != '0),
          line_addr: flight_line_q
      };
    end
  end

  assign tag_evict_out_alloc_valid = alloc_valid_q;
  assign tag_evict_out_alloc_line = alloc_line_q;

  // Write the line into its entry as read. An uncorrectable granule goes to DRAM as
  // stored and is reported like a dirty victim's.
  assign out_data_valid = line_valid_q;
  assign out_data_idx = line_idx_q;
  assign out_data = line_data_q;

  // Queue data error reports, and pass each one on in a cycle in which the pipeline's
  // slot in S5 reports nothing of its kind
  assign report_push = line_valid_q && (line_report_q.err || line_report_q.corr);
  assign report_pop = !report_empty && !(report_head.err && pipe_out_ecc_err_s5) &&
      !(report_head.corr && pipe_out_ecc_corr_s5);

  lnd_fifo #(
      .Width($bits(out_report_t)),
      .Depth(ReportDepth)
  ) u_report_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (report_push),
      .push_data(line_report_q),
      .pop      (report_pop),
      .head_data(report_head),
      .empty    (report_empty),
      .full     (report_full),
      .count    (report_count)
  );

  assign out_ecc_err_valid  = report_pop && report_head.err;
  assign out_ecc_err_line   = report_head.line_addr;
  assign out_ecc_corr_valid = report_pop && report_head.corr;

endmodule
