// Port read reorder buffer

module lnd_port_rob #(
    parameter  int Entries  = lnd_pkg::RobEntries,
    localparam int IdxWidth = $clog2(Entries)
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    // allocation by the request link
    input  logic                                          port_rob_alloc_valid,
    input  logic                   [lnd_pkg::IdWidth-1:0] port_rob_alloc_id,
    input  lnd_port_pkg::rob_seg_t                        port_rob_alloc_seg,
    output logic                                          rob_port_alloc_ready,
    output logic                   [        IdxWidth-1:0] rob_port_alloc_idx,
    // response link
    input  logic                                          xbar_port_rsp_valid,
    // verilator lint_off UNUSEDSIGNAL
    // The ROB knows which halves it waits for and needs no last flag.
    input  lnd_pkg::rsp_beat_t                            xbar_port_rsp_beat,
    // verilator lint_on UNUSEDSIGNAL
    // AXI4 read data
    output logic                                          s_axi_rvalid,
    input  logic                                          s_axi_rready,
    output logic                   [                 7:0] s_axi_rid,
    output logic                   [               255:0] s_axi_rdata,
    output logic                   [                 1:0] s_axi_rresp,
    output logic                                          s_axi_rlast,
    // entry state for the checker
    output logic                   [         Entries-1:0] rob_valid,
    output logic                                          rob_release_valid,
    output logic                   [        IdxWidth-1:0] rob_release_idx,
    output logic                   [                 1:0] rob_out_count,
    output logic                   [         Entries-1:0] rob_head,
    output logic                   [         Entries-1:0] rob_first_in,
    output logic                                          rob_pick_valid,
    output logic                   [        IdxWidth-1:0] rob_pick_idx
);

  import lnd_pkg::*;
  import lnd_port_pkg::*;

  typedef logic [IdxWidth-1:0] entry_idx_t;

  localparam int OutDepth = 3;
  localparam logic [2:0] OutDepthCount = 3'(unsigned'(OutDepth));
  localparam int RamDepth = Entries * BeatsPerLine;
  localparam int PickGroups = 4;
  localparam int GroupSize = Entries / PickGroups;
  localparam int GroupIdxWidth = $clog2(PickGroups);
  localparam int MemberIdxWidth = $clog2(GroupSize);

  // Beat as it leaves on R
  typedef struct packed {
    logic [IdWidth-1:0] id;
    logic [DataWidth-1:0] data;
    logic error;
    logic last;
  } out_beat_t;

  logic [Entries-1:0] entry_head;
  logic [Entries-1:0][IdWidth-1:0] entry_id;
  rob_seg_t [Entries-1:0] seg_q;
  logic [Entries-1:0][BeatsPerLine-1:0] present_q;
  logic [Entries-1:0][BeatsPerLine-1:0] error_q;
  logic [Entries-1:0] first_in_q;
  logic [Entries-1:0] single_q;

  logic arrive_valid;
  entry_idx_t arrive_idx;
  logic arrive_half;

  logic [Entries-1:0] start_ready;
  logic [Entries-1:0] start_grant;
  logic [PickGroups-1:0] group_ready;
  logic [PickGroups-1:0] group_grant;
  logic [PickGroups-1:0][GroupSize-1:0] member_grant;
  logic [PickGroups-1:0][MemberIdxWidth-1:0] member_idx;
  logic [GroupIdxWidth-1:0] group_idx;
  logic [MemberIdxWidth-1:0] start_member;
  logic start_now;
  logic pick_valid_q;
  entry_idx_t pick_idx_q;
  logic [Entries-1:0] pick_hot_q;
  logic pick_single_q;
  logic [Entries-1:0] arrive_hot;
  logic pick_used;
  logic pick_load;
  entry_idx_t start_idx;
  logic start_bypass;
  logic [Entries-1:0][BeatsPerLine-1:0] bypass_ok;

  logic seq_active_q;
  entry_idx_t seq_idx_q;
  rob_seg_t seq_seg_q;
  logic seq_last_q;

  logic cur_valid;
  entry_idx_t cur_idx;
  rob_seg_t cur_seg;
  logic cur_half;
  logic active_half;
  logic cur_last_beat;
  logic have_ram;
  logic have_arrive;
  logic out_space;
  logic issue;
  logic issue_ram;
  logic issue_bypass;

  logic ram_pending_q;
  logic [IdWidth-1:0] ram_pending_id_q;
  logic ram_pending_error_q;
  logic ram_pending_last_q;
  logic [DataWidth-1:0] ram_rd_data;

  out_beat_t [OutDepth-1:0] out_q;
  logic [1:0] out_count_q;
  logic out_pop;
  logic [1:0] out_base;
  out_beat_t push_first;
  out_beat_t push_second;
  logic push_first_valid;
  logic push_second_valid;

  lnd_port_order #(
      .Entries(Entries)
  ) u_order (
      .clk          (clk),
      .rst_n        (rst_n),
      .alloc_valid  (port_rob_alloc_valid),
      .alloc_id     (port_rob_alloc_id),
      .alloc_ready  (rob_port_alloc_ready),
      .alloc_idx    (rob_port_alloc_idx),
      .release_valid(rob_release_valid),
      .release_idx  (rob_release_idx),
      .entry_valid  (rob_valid),
      .entry_head   (entry_head),
      .entry_id     (entry_id)
  );

  // Take the response beat
  assign arrive_valid = xbar_port_rsp_valid;
  assign arrive_idx   = entry_idx_t'(xbar_port_rsp_beat.rob_idx);
  assign arrive_half  = xbar_port_rsp_beat.beat;

  // Record entry fields, halves present and errors
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_q <= '0;
      present_q <= '0;
      error_q <= '0;
    end else begin
      if (port_rob_alloc_valid) begin
        seg_q[rob_port_alloc_idx] <= port_rob_alloc_seg;
        present_q[rob_port_alloc_idx] <= '0;
      end
      if (arrive_valid) begin
        present_q[arrive_idx][arrive_half] <= 1'b1;
        error_q[arrive_idx][arrive_half]   <= xbar_port_rsp_beat.slverr;
      end
    end
  end

  // Note for each entry that the half of its first beat is in, so the start choice reads one
  // flop per entry instead of picking the half
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      arrive_hot[i] = arrive_valid && (arrive_idx == entry_idx_t'(unsigned'(i)));
    end
  end

  // Note the lines of one beat, so that the release of a line that starts and ends in one
  // cycle reads one flop instead of comparing its beat count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_in_q <= '0;
      single_q   <= '0;
    end else begin
      for (int i = 0; i < Entries; i++) begin
        if (port_rob_alloc_valid && (rob_port_alloc_idx == entry_idx_t'(unsigned'(i)))) begin
          first_in_q[i] <= 1'b0;
          single_q[i]   <= (port_rob_alloc_seg.beats == SegOneBeat);
        end else if (arrive_hot[i] && (arrive_half == seg_q[i].offset[LineOffsetBits-1])) begin
          first_in_q[i] <= 1'b1;
        end
      end
    end
  end

  // Store line data
  lnd_ram_1r1w #(
      .Depth(RamDepth),
      .Width(DataWidth)
  ) u_ram (
      .clk    (clk),
      .wr_en  (arrive_valid),
      .wr_addr({arrive_idx, arrive_half}),
      .wr_data(xbar_port_rsp_beat.data),
      .rd_en  (issue_ram),
      .rd_addr({cur_idx, cur_half}),
      .rd_data(ram_rd_data)
  );

  // Lines that may start: oldest of their ID with the first beat's half in, and neither the
  // line being sent nor the one already picked. The pick is held one-hot, so it needs no
  // compare.
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      start_ready[i] = rob_valid[i] && entry_head[i] && first_in_q[i] && !pick_hot_q[i] &&
          !(seq_active_q && (seq_idx_q == entry_idx_t'(unsigned'(i))));
    end
  end

  // Pick in two levels: round robin inside each group of entries, and over the groups
  for (genvar g = 0; g < PickGroups; g++) begin : g_group
    assign group_ready[g] = |start_ready[g*GroupSize+:GroupSize];

    lnd_arb_rr #(
        .NumReq(GroupSize)
    ) u_member_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .req    (start_ready[g*GroupSize+:GroupSize]),
        .advance(pick_load && group_grant[g]),
        .gnt    (member_grant[g])
    );

    always_comb begin
      member_idx[g] = '0;
      for (int m = 0; m < GroupSize; m++) begin
        if (member_grant[g][m]) begin
          member_idx[g] = member_idx[g] | MemberIdxWidth'(unsigned'(m));
        end
      end
    end

    assign start_grant[g*GroupSize+:GroupSize] = group_grant[g] ? member_grant[g] : '0;
  end

  lnd_arb_rr #(
      .NumReq(PickGroups)
  ) u_group_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (group_ready),
      .advance(pick_load),
      .gnt    (group_grant)
  );

  always_comb begin
    group_idx = '0;
    start_member = '0;
    for (int g = 0; g < PickGroups; g++) begin
      if (group_grant[g]) begin
        group_idx = group_idx | GroupIdxWidth'(unsigned'(g));
        start_member = start_member | member_idx[g];
      end
    end
  end
  assign start_idx = {group_idx, start_member};

  // Pick the next line to start from the RAM a cycle ahead and hold it until it starts.
  // Nothing else starts a picked line, so it stays ready. A line starting from the link is
  // never picked in the same cycle, because its first half is not in the RAM yet. A picked
  // line starts as soon as the sequencer is idle and the output buffer has room, so the load
  // enable is taken from those alone rather than from the issue.
  assign start_now = !seq_active_q && out_space;
  assign pick_used = start_now && pick_valid_q;
  assign pick_load = !pick_valid_q || pick_used;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q  <= 1'b0;
      pick_idx_q    <= '0;
      pick_hot_q    <= '0;
      pick_single_q <= 1'b0;
    end else if (pick_load) begin
      pick_valid_q  <= |group_ready;
      pick_idx_q    <= start_idx;
      pick_hot_q    <= start_grant;
      pick_single_q <= |(start_grant & single_q);
    end
  end

  // An oldest line whose first half arrives now starts from the link. Whether each entry
  // would start on each half is formed from flops first, so the arriving index selects one bit.
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      for (int h = 0; h < BeatsPerLine; h++) begin
        bypass_ok[i][h] = rob_valid[i] && entry_head[i] &&
            (seg_q[i].offset[LineOffsetBits-1] == 1'(unsigned'(h)));
      end
    end
  end
  assign start_bypass = arrive_valid && bypass_ok[arrive_idx][arrive_half];

  // Select the beat to send
  always_comb begin
    if (seq_active_q) begin
      cur_valid = 1'b1;
      cur_idx   = seq_idx_q;
      cur_seg   = seq_seg_q;
    end else begin
      cur_valid = pick_valid_q || start_bypass;
      cur_idx   = pick_valid_q ? pick_idx_q : arrive_idx;
      cur_seg   = seg_q[cur_idx];
    end
  end
  assign cur_half = cur_seg.offset[LineOffsetBits-1];
  // Take the last-beat flag from registers: the sequencer's own, the picked line's, or the
  // arriving line's
  always_comb begin
    if (seq_active_q) begin
      cur_last_beat = seq_last_q;
    end else if (pick_valid_q) begin
      cur_last_beat = pick_single_q;
    end else begin
      cur_last_beat = single_q[arrive_idx];
    end
  end

  // A picked line has its first half in the RAM; otherwise the line starts from the link
  assign active_half = seq_seg_q.offset[LineOffsetBits-1];
  assign have_ram = seq_active_q ? present_q[seq_idx_q][active_half] : pick_valid_q;
  assign have_arrive = seq_active_q ?
      (arrive_valid && (arrive_idx == seq_idx_q) && (arrive_half == active_half)) : start_bypass;

  // Keep room for every beat already issued
  assign out_space = (3'(out_count_q) + 3'(ram_pending_q)) < OutDepthCount;
  assign issue = cur_valid && (have_ram || have_arrive) && out_space;
  assign issue_ram = issue && have_ram;
  assign issue_bypass = issue && !have_ram;

  // Release an entry with its last beat
  assign rob_release_valid = issue && cur_last_beat;
  assign rob_release_idx = cur_idx;

  // Step the sequencer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_active_q <= 1'b0;
      seq_idx_q <= '0;
      seq_seg_q <= '0;
      seq_last_q <= 1'b0;
    end else if (issue) begin
      seq_active_q <= !cur_last_beat;
      seq_idx_q <= cur_idx;
      seq_seg_q <= cur_seg;
      seq_seg_q.offset <= offset_step(cur_seg.offset, cur_seg.size, cur_seg.offset_wrap);
      seq_seg_q.beats <= cur_seg.beats - 1'b1;
      seq_last_q <= (cur_seg.beats == SegOneBeat + 1'b1);
    end
  end

  // Beat read from the RAM lands one cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_pending_q <= 1'b0;
      ram_pending_id_q <= '0;
      ram_pending_error_q <= 1'b0;
      ram_pending_last_q <= 1'b0;
    end else begin
      ram_pending_q <= issue_ram;
      if (issue_ram) begin
        ram_pending_id_q <= entry_id[cur_idx];
        ram_pending_error_q <= error_q[cur_idx][cur_half];
        ram_pending_last_q <= cur_last_beat && cur_seg.burst_last;
      end
    end
  end

  // Up to two beats enter the output buffer, the RAM beat ahead of the bypass beat
  assign push_first_valid  = ram_pending_q || issue_bypass;
  assign push_second_valid = ram_pending_q && issue_bypass;
  always_comb begin
    push_second.id = entry_id[cur_idx];
    push_second.data = xbar_port_rsp_beat.data;
    push_second.error = xbar_port_rsp_beat.slverr;
    push_second.last = cur_last_beat && cur_seg.burst_last;
    if (ram_pending_q) begin
      push_first.id = ram_pending_id_q;
      push_first.data = ram_rd_data;
      push_first.error = ram_pending_error_q;
      push_first.last = ram_pending_last_q;
    end else begin
      push_first = push_second;
    end
  end

  // Drive R from the buffer head
  assign out_pop  = s_axi_rvalid && s_axi_rready;
  assign out_base = out_count_q - 2'(out_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_count_q <= '0;
    end else begin
      out_count_q <= out_base + 2'(push_first_valid) + 2'(push_second_valid);
    end
  end

  // Write the two free slots after the held beats every cycle, whether or not a beat enters;
  // the count alone says which slots hold beats. This keeps the late issue of a beat from the
  // response link off the enables of the buffer's data flops.
  always_ff @(posedge clk) begin
    for (int i = 0; i < OutDepth; i++) begin
      if (out_base == 2'(unsigned'(i))) begin
        out_q[i] <= push_first;
      end else if (3'(out_base) + 3'd1 == 3'(unsigned'(i))) begin
        out_q[i] <= push_second;
      end else if (out_pop && (i < OutDepth - 1)) begin
        out_q[i] <= out_q[(i+1)%OutDepth];
      end
    end
  end

  assign s_axi_rvalid = (out_count_q != '0);
  assign s_axi_rid = out_q[0].id;
  assign s_axi_rdata = out_q[0].data;
  assign s_axi_rresp = out_q[0].error ? RespSlvErr : RespOkay;
  assign s_axi_rlast = out_q[0].last;
  assign rob_out_count = out_count_q;

  // Show the start choice to the checker
  assign rob_head = entry_head;
  assign rob_first_in = first_in_q;
  assign rob_pick_valid = pick_valid_q;
  assign rob_pick_idx = pick_idx_q;

endmodule
