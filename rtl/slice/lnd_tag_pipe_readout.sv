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
    input  logic                                       clk,
    input  logic                                       rst_n,
    // ways a walk slot handed over at S2
    input  logic                                       pipe_out_push_s2,
    input  set_idx_t                                   pipe_out_set_s2,
    input  way_mask_t                                  pipe_out_ways_s2,
    input  logic       [    NumWays-1:0][TagWidth-1:0] pipe_out_tags_s2,
    // data array and eviction buffer use of the pipeline
    input  logic                                       pipe_out_s3_valid,
    input  set_idx_t                                   pipe_out_s3_set,
    input  logic                                       pipe_out_s3_evict,
    input  logic                                       pipe_out_s6_valid,
    input  set_idx_t                                   pipe_out_s6_set,
    input  logic                                       pipe_out_ecc_err,
    input  logic                                       pipe_out_ecc_corr,
    // state seen by S0, S2 and the walker
    output logic                                       out_pipe_room,
    output logic                                       out_pipe_busy,
    output logic       [ReadoutSets-1:0]               out_pipe_hold_valid,
    output set_idx_t   [ReadoutSets-1:0]               out_pipe_hold_set,
    output logic                                       out_pipe_hold_bank_valid,
    output bank_idx_t                                  out_pipe_hold_bank,
    output logic                                       out_pipe_hold_all,
    // eviction buffer
    output logic                                       tag_evict_out_alloc_valid,
    output line_addr_t                                 tag_evict_out_alloc_line,
    input  evict_idx_t                                 evict_tag_out_alloc_idx,
    // data array
    output logic                                       tag_data_out_valid,
    output set_idx_t                                   tag_data_out_set,
    output way_idx_t                                   tag_data_out_way,
    input  logic                                       data_tag_out_valid,
    input  da_rsp_t                                    data_tag_out,
    // line into the eviction buffer, and its data error report
    output logic                                       out_data_valid,
    output evict_idx_t                                 out_data_idx,
    output line_data_t                                 out_data,
    output logic                                       out_ecc_err_valid,
    output line_addr_t                                 out_ecc_err_line,
    output logic                                       out_ecc_corr_valid
);

  localparam slice_idx_t SliceBits = slice_idx_t'(SliceIndex);
  localparam int WaitWidth = 5;
  localparam logic [WaitWidth-1:0] HoldBankWait = WaitWidth'(8);
  localparam logic [WaitWidth-1:0] HoldAllWait = WaitWidth'(16);
  localparam int ReportDepth = 4;
  localparam int ReportCountWidth = $clog2(ReportDepth + 1);
  localparam logic [ReportCountWidth:0] ReportLimit = (ReportCountWidth + 1)'(ReportDepth);

  typedef logic [TagWidth-1:0] tag_t;

  // Set whose ways wait for their read-out
  typedef struct packed {
    set_idx_t                         set;
    way_mask_t                        ways;
    logic [NumWays-1:0][TagWidth-1:0] tags;
  } out_set_t;

  // Read-out on its way to the eviction buffer
  typedef struct packed {
    evict_idx_t idx;
    line_addr_t line_addr;
  } out_flight_t;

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

  logic        [     ReadoutSets-1:0] valid_q;
  out_set_t    [     ReadoutSets-1:0] sets_q;
  logic        [     ReadoutSets-1:0] valid_next;
  out_set_t    [     ReadoutSets-1:0] sets_next;

  way_mask_t                          head_pick;
  way_idx_t                           head_way;
  tag_t                               head_tag;
  bank_idx_t                          head_bank;
  logic                               bank_busy;
  logic                               report_room;
  logic                               launch;
  logic                               head_done;
  logic        [       WaitWidth-1:0] wait_q;

  logic                               flight_s1_q;
  out_flight_t                        flight_s1_data_q;
  logic                               flight_s2_q;
  out_flight_t                        flight_s2_data_q;
  logic                               line_valid_q;
  evict_idx_t                         line_idx_q;
  line_data_t                         line_data_q;
  out_report_t                        line_report_q;
  logic        [                 1:0] flight_count;

  logic                               report_push;
  logic                               report_pop;
  out_report_t                        report_head;
  logic                               report_empty;
  // Steered by the count alone
  /* verilator lint_off UNUSEDSIGNAL */
  logic                               report_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [ReportCountWidth-1:0] report_count;

  // Pick the lowest way of the oldest set
  assign head_pick = sets_q[0].ways & ~(sets_q[0].ways - 1'b1);

  always_comb begin
    head_way = '0;
    for (int way = 0; way < NumWays; way++) begin
      if (head_pick[way]) begin
        head_way = way_idx_t'(way);
      end
    end
  end

  assign head_tag = sets_q[0].tags[head_way];
  assign head_bank = bank_of(sets_q[0].set);

  // Read out only in a bank that neither the S3 access nor the S6 write uses, when the
  // slot in S3 puts no line into the eviction buffer three cycles on, and when every
  // read-out in flight can still queue its data error report
  assign bank_busy = (pipe_out_s3_valid && (bank_of(
      pipe_out_s3_set
  ) == head_bank)) || (pipe_out_s6_valid && (bank_of(
      pipe_out_s6_set
  ) == head_bank));
  assign flight_count = 2'(flight_s1_q) + 2'(flight_s2_q) + 2'(line_valid_q);
  assign report_room = (ReportCountWidth + 1)'(report_count) + (ReportCountWidth + 1)'(flight_count)
      < ReportLimit;
  assign launch = valid_q[0] && !bank_busy && !pipe_out_s3_evict && report_room;
  assign head_done = launch && (sets_q[0].ways == head_pick);

  // Take the next set in, and drop the oldest once its last way is read out
  always_comb begin
    valid_next = valid_q;
    sets_next  = sets_q;
    if (launch) begin
      sets_next[0].ways = sets_q[0].ways & ~head_pick;
    end
    if (head_done) begin
      valid_next   = {1'b0, valid_q[1]};
      sets_next[0] = sets_q[1];
    end
    if (pipe_out_push_s2) begin
      if (!valid_next[0]) begin
        valid_next[0] = 1'b1;
        sets_next[0]  = '{set: pipe_out_set_s2, ways: pipe_out_ways_s2, tags: pipe_out_tags_s2};
      end else begin
        valid_next[1] = 1'b1;
        sets_next[1]  = '{set: pipe_out_set_s2, ways: pipe_out_ways_s2, tags: pipe_out_tags_s2};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid_next;
    end
  end

  always_ff @(posedge clk) begin
    sets_q <= sets_next;
  end

  // Count the cycles the oldest read-out waits. After a while S0 keeps slots off its
  // bank, and later off every bank, so that the S3 accesses, S6 writes and line
  // transfers that block it drain.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else if (!valid_q[0] || launch) begin
      wait_q <= '0;
    end else if (wait_q != '1) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  assign out_pipe_room = !valid_q[ReadoutSets-1];
  assign out_pipe_busy = |valid_q;
  assign out_pipe_hold_valid = valid_q;
  always_comb begin
    for (int entry = 0; entry < ReadoutSets; entry++) begin
      out_pipe_hold_set[entry] = sets_q[entry].set;
    end
  end
  assign out_pipe_hold_bank_valid = valid_q[0] && (wait_q >= HoldBankWait);
  assign out_pipe_hold_bank = head_bank;
  assign out_pipe_hold_all = valid_q[0] && (wait_q >= HoldAllWait);

  // Allocate the reserved entry and read the way
  assign tag_evict_out_alloc_valid = launch;
  assign tag_evict_out_alloc_line = line_of(head_tag, sets_q[0].set[SetBits-1:0]);
  assign tag_data_out_valid = launch;
  assign tag_data_out_set = sets_q[0].set;
  assign tag_data_out_way = head_way;

  // Follow the read through the array
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_s1_q  <= 1'b0;
      flight_s2_q  <= 1'b0;
      line_valid_q <= 1'b0;
    end else begin
      flight_s1_q  <= launch;
      flight_s2_q  <= flight_s1_q;
      line_valid_q <= flight_s2_q;
    end
  end

  always_ff @(posedge clk) begin
    if (launch) begin
      flight_s1_data_q <= '{idx: evict_tag_out_alloc_idx, line_addr: tag_evict_out_alloc_line};
    end
    if (flight_s1_q) begin
      flight_s2_data_q <= flight_s1_data_q;
    end
    if (flight_s2_q) begin
      line_idx_q <= flight_s2_data_q.idx;
      line_data_q <= data_tag_out.data;
      line_report_q <= '{
          err: data_tag_out_valid && (data_tag_out.uncorrectable != '0),
          corr: data_tag_out_valid && (data_tag_out.corrected != '0),
          line_addr: flight_s2_data_q.line_addr
      };
    end
  end

  // Write the line into its entry as read. An uncorrectable granule goes to DRAM as
  // stored and is reported like a dirty victim's.
  assign out_data_valid = line_valid_q;
  assign out_data_idx = line_idx_q;
  assign out_data = line_data_q;

  // Queue data error reports until the pipeline leaves their outputs free
  assign report_push = line_valid_q && (line_report_q.err || line_report_q.corr);
  assign report_pop = !report_empty && !(report_head.err && pipe_out_ecc_err) &&
      !(report_head.corr && pipe_out_ecc_corr);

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
