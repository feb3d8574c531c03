// DRAM channel queue

module lnd_dmc_queue
  import lnd_dmc_pkg::*;
#(
    parameter int ChannelIndex = 0
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  logic       [                9:0]                      cfg_age_limit,
    // Allocation from the dispatcher
    input  logic                                                  disp_queue_rd_valid,
    input  rd_entry_t                                             disp_queue_rd,
    output logic                                                  queue_disp_rd_ready,
    input  logic                                                  disp_queue_wr_valid,
    input  wr_entry_t                                             disp_queue_wr,
    input  wdb_line_t                                             disp_queue_wdb,
    output logic                                                  queue_disp_wr_ready,
    // View and issue reports of the scheduler
    output q_view_t    [ ReadQueueDepth-1:0]                      queue_sched_rd_view,
    output q_view_t    [WriteQueueDepth-1:0]                      queue_sched_wr_view,
    output logic       [ ReadQueueDepth-1:0][ ReadQueueDepth-1:0] queue_sched_rd_older,
    output logic       [WriteQueueDepth-1:0][WriteQueueDepth-1:0] queue_sched_wr_older,
    output logic       [     ReadIdxWidth:0]                      queue_sched_rd_count,
    output logic       [    WriteIdxWidth:0]                      queue_sched_wr_count,
    output logic                                                  queue_seq_empty,
    input  logic                                                  sched_queue_issue_valid,
    input  q_issue_t                                              sched_queue_issue,
    input  logic       [       NumBanks-1:0]                      sched_queue_bank_open,
    input  row_t       [       NumBanks-1:0]                      sched_queue_bank_row,
    // Write data buffer
    input  logic                                                  dfi_queue_wdb_rd_en,
    input  write_idx_t                                            dfi_queue_wdb_rd_index,
    output wdb_line_t                                             queue_dfi_wdb_rd_data,
    input  logic                                                  dfi_queue_wdb_release_valid,
    input  write_idx_t                                            dfi_queue_wdb_release_index
);

  typedef logic [ReadQueueDepth-1:0] rd_vec_t;
  typedef logic [WriteQueueDepth-1:0] wr_vec_t;
  typedef logic [9:0] age_t;

  localparam int AgeTickBits = 3;
  localparam age_t AgeMax = '1;

  // Allocation
  rd_vec_t                          rd_free_q;
  logic                             rd_space_q;
  wr_vec_t                          wr_free_q;
  write_idx_t                       wr_free_index_q;
  logic                             wr_space_q;
  logic                             rd_alloc;
  logic                             wr_alloc;
  rd_vec_t                          rd_alloc_vec;
  wr_vec_t                          wr_alloc_vec;

  // Issue reports and buffer releases
  rd_vec_t                          rd_leave;
  wr_vec_t                          wr_leave;
  wr_vec_t                          wr_half_sent;
  wr_vec_t                          wr_release;

  // Entry state
  rd_vec_t                          rd_valid_q;
  wr_vec_t                          wr_valid_q;
  wr_vec_t                          wr_busy_q;
  rd_entry_t  [ ReadQueueDepth-1:0] rd_entry_q;
  wr_entry_t  [WriteQueueDepth-1:0] wr_entry_q;
  rd_vec_t    [ ReadQueueDepth-1:0] rd_dep_rd_q;
  wr_vec_t    [ ReadQueueDepth-1:0] rd_dep_wr_q;
  rd_vec_t    [WriteQueueDepth-1:0] wr_dep_rd_q;
  wr_vec_t    [WriteQueueDepth-1:0] wr_dep_wr_q;
  age_t       [ ReadQueueDepth-1:0] rd_age_q;
  age_t       [WriteQueueDepth-1:0] wr_age_q;
  logic       [    AgeTickBits-1:0] age_div_q;
  logic                             age_tick;

  // Registered view bits
  rd_vec_t                          rd_ready_q;
  rd_vec_t                          rd_row_hit_q;
  rd_vec_t                          rd_aged_q;
  wr_vec_t                          wr_ready_q;
  wr_vec_t                          wr_row_hit_q;
  wr_vec_t                          wr_aged_q;
  wr_vec_t                          wr_urgent_q;

  // Next state
  rd_vec_t                          rd_queued;
  wr_vec_t                          wr_queued;
  rd_vec_t                          rd_valid_next;
  wr_vec_t                          wr_valid_next;
  wr_vec_t                          wr_busy_next;
  rd_entry_t  [ ReadQueueDepth-1:0] rd_entry_next;
  wr_entry_t  [WriteQueueDepth-1:0] wr_entry_next;
  rd_vec_t    [ ReadQueueDepth-1:0] rd_dep_rd_next;
  wr_vec_t    [ ReadQueueDepth-1:0] rd_dep_wr_next;
  rd_vec_t    [WriteQueueDepth-1:0] wr_dep_rd_next;
  wr_vec_t    [WriteQueueDepth-1:0] wr_dep_wr_next;
  wr_vec_t                          wr_waited_on;

  // Hazards of the new entries
  rd_vec_t                          new_rd_same_id;
  wr_vec_t                          new_rd_line_wr;
  rd_vec_t                          new_wr_line_rd;
  wr_vec_t                          new_wr_line_wr;
  logic                             new_pair_line;
  rd_vec_t                          new_rd_dep_rd;
  wr_vec_t                          new_rd_dep_wr;
  rd_vec_t                          new_wr_dep_rd;
  wr_vec_t                          new_wr_dep_wr;

  // Counts and status
  logic       [     ReadIdxWidth:0] rd_count_q;
  logic       [    WriteIdxWidth:0] wr_count_q;
  logic                             rd_count_up;
  logic                             rd_count_down;
  logic                             wr_count_up;
  logic                             wr_count_down;
  logic                             empty_q;
  logic                             unused_channel;

  // Lowest set bit, with a log-depth prefix instead of an adder
  function automatic rd_vec_t lowest_rd(rd_vec_t vec);
    rd_vec_t prefix;
    prefix = vec;
    for (int shift = 1; shift < ReadQueueDepth; shift *= 2) begin
      prefix = prefix | (prefix << shift);
    end
    return prefix & ~(prefix << 1);
  endfunction

  function automatic wr_vec_t lowest_wr(wr_vec_t vec);
    wr_vec_t prefix;
    prefix = vec;
    for (int shift = 1; shift < WriteQueueDepth; shift *= 2) begin
      prefix = prefix | (prefix << shift);
    end
    return prefix & ~(prefix << 1);
  endfunction

  function automatic write_idx_t encode_wr(wr_vec_t onehot);
    write_idx_t index;
    index = '0;
    for (int entry = 0; entry < WriteQueueDepth; entry++) begin
      if (onehot[entry]) begin
        index = index | write_idx_t'(entry);
      end
    end
    return index;
  endfunction

  // Row hit of a line against the scheduler's bank state
  function automatic logic hits_open_row(bank_t bank, row_t row, logic [NumBanks-1:0] bank_open,
                                         row_t [NumBanks-1:0] bank_row);
    return bank_open[bank] && (bank_row[bank] == row);
  endfunction

  // Strobe summary of a half that has been sent
  function automatic half_kind_t [1:0] clear_half(half_kind_t [1:0] halves, logic half, logic last);
    half_kind_t [1:0] result;
    result = halves;
    result[half] = HalfNone;
    if (last) begin
      result = {HalfNone, HalfNone};
    end
    return result;
  endfunction

  // Both channels' queues are alike, so the channel index only names the instance
  assign unused_channel = ChannelIndex[0];

  // Take new entries
  assign rd_alloc = disp_queue_rd_valid && rd_space_q;
  assign wr_alloc = disp_queue_wr_valid && wr_space_q;
  assign rd_alloc_vec = rd_alloc ? rd_free_q : '0;
  assign wr_alloc_vec = wr_alloc ? wr_free_q : '0;

  // Decode issue reports and releases
  always_comb begin
    rd_leave = '0;
    wr_leave = '0;
    wr_half_sent = '0;
    wr_release = '0;
    if (sched_queue_issue_valid && !sched_queue_issue.write && sched_queue_issue.last) begin
      rd_leave[sched_queue_issue.index] = 1'b1;
    end
    if (sched_queue_issue_valid && sched_queue_issue.write) begin
      wr_half_sent[sched_queue_issue.index] = 1'b1;
      wr_leave[sched_queue_issue.index] = sched_queue_issue.last;
    end
    if (dfi_queue_wdb_release_valid) begin
      wr_release[dfi_queue_wdb_release_index] = 1'b1;
    end
    rd_leave = rd_leave & rd_valid_q;
    wr_leave = wr_leave & wr_valid_q;
    wr_half_sent = wr_half_sent & wr_valid_q;
  end

  // Entries still queued once this cycle's issue is taken out
  assign rd_queued = rd_valid_q & ~rd_leave;
  assign wr_queued = wr_valid_q & ~wr_leave;

  // Compare the new entries with every queued entry
  always_comb begin
    for (int entry = 0; entry < ReadQueueDepth; entry++) begin
      new_rd_same_id[entry] = (rd_entry_q[entry].port == disp_queue_rd.port) &&
          (rd_entry_q[entry].id == disp_queue_rd.id);
      new_wr_line_rd[entry] = rd_entry_q[entry].loc == disp_queue_wr.loc;
    end
    for (int entry = 0; entry < WriteQueueDepth; entry++) begin
      new_rd_line_wr[entry] = wr_entry_q[entry].loc == disp_queue_rd.loc;
      new_wr_line_wr[entry] = wr_entry_q[entry].loc == disp_queue_wr.loc;
    end
    new_pair_line = wr_alloc && (disp_queue_wr.loc == disp_queue_rd.loc);
  end

  // A write taken in the same cycle as a read to its line counts as the older one
  assign new_rd_dep_rd = new_rd_same_id & rd_queued;
  assign new_rd_dep_wr = (new_rd_line_wr & wr_queued) | (new_pair_line ? wr_alloc_vec : '0);
  assign new_wr_dep_rd = new_wr_line_rd & rd_queued;
  assign new_wr_dep_wr = new_wr_line_wr & wr_queued;

  // Next entry state
  always_comb begin
    rd_valid_next = rd_queued | rd_alloc_vec;
    wr_valid_next = wr_queued | wr_alloc_vec;
    wr_busy_next  = (wr_busy_q & ~wr_release) | wr_alloc_vec;
    for (int entry = 0; entry < ReadQueueDepth; entry++) begin
      if (rd_alloc_vec[entry]) begin
        rd_entry_next[entry]  = disp_queue_rd;
        rd_dep_rd_next[entry] = new_rd_dep_rd;
        rd_dep_wr_next[entry] = new_rd_dep_wr;
      end else begin
        rd_entry_next[entry]  = rd_entry_q[entry];
        rd_dep_rd_next[entry] = rd_dep_rd_q[entry] & ~rd_leave;
        rd_dep_wr_next[entry] = rd_dep_wr_q[entry] & ~wr_leave;
      end
    end
    for (int entry = 0; entry < WriteQueueDepth; entry++) begin
      if (wr_alloc_vec[entry]) begin
        wr_entry_next[entry]  = disp_queue_wr;
        wr_dep_rd_next[entry] = new_wr_dep_rd;
        wr_dep_wr_next[entry] = new_wr_dep_wr;
      end else begin
        wr_entry_next[entry] = wr_entry_q[entry];
        if (wr_half_sent[entry]) begin
          wr_entry_next[entry].halves =
              clear_half(wr_entry_q[entry].halves, sched_queue_issue.half, sched_queue_issue.last);
        end
        wr_dep_rd_next[entry] = wr_dep_rd_q[entry] & ~rd_leave;
        wr_dep_wr_next[entry] = wr_dep_wr_q[entry] & ~wr_leave;
      end
    end
  end

  // Writes that a queued read waits for
  always_comb begin
    wr_waited_on = '0;
    for (int entry = 0; entry < ReadQueueDepth; entry++) begin
      if (rd_valid_next[entry]) begin
        wr_waited_on = wr_waited_on | rd_dep_wr_next[entry];
      end
    end
  end

  // Entry state and the registered view bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q   <= '0;
      wr_valid_q   <= '0;
      wr_busy_q    <= '0;
      rd_dep_rd_q  <= '0;
      rd_dep_wr_q  <= '0;
      wr_dep_rd_q  <= '0;
      wr_dep_wr_q  <= '0;
      rd_ready_q   <= '0;
      rd_row_hit_q <= '0;
      wr_ready_q   <= '0;
      wr_row_hit_q <= '0;
      wr_urgent_q  <= '0;
    end else begin
      rd_valid_q  <= rd_valid_next;
      wr_valid_q  <= wr_valid_next;
      wr_busy_q   <= wr_busy_next;
      rd_dep_rd_q <= rd_dep_rd_next;
      rd_dep_wr_q <= rd_dep_wr_next;
      wr_dep_rd_q <= wr_dep_rd_next;
      wr_dep_wr_q <= wr_dep_wr_next;
      for (int entry = 0; entry < ReadQueueDepth; entry++) begin
        rd_ready_q[entry] <= rd_valid_next[entry] && !(|rd_dep_rd_next[entry]) &&
            !(|rd_dep_wr_next[entry]);
        rd_row_hit_q[entry] <= rd_valid_next[entry] && hits_open_row(
            rd_entry_next[entry].loc.bank,
            rd_entry_next[entry].loc.row,
            sched_queue_bank_open,
            sched_queue_bank_row
        );
      end
      for (int entry = 0; entry < WriteQueueDepth; entry++) begin
        wr_ready_q[entry] <= wr_valid_next[entry] && !(|wr_dep_rd_next[entry]) &&
            !(|wr_dep_wr_next[entry]);
        wr_row_hit_q[entry] <= wr_valid_next[entry] && hits_open_row(
            wr_entry_next[entry].loc.bank,
            wr_entry_next[entry].loc.row,
            sched_queue_bank_open,
            sched_queue_bank_row
        );
      end
      wr_urgent_q <= wr_valid_next & wr_waited_on;
    end
  end

  // Entry fields
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_entry_q <= '0;
      wr_entry_q <= '0;
    end else begin
      for (int entry = 0; entry < ReadQueueDepth; entry++) begin
        if (rd_alloc_vec[entry]) begin
          rd_entry_q[entry] <= rd_entry_next[entry];
        end
      end
      for (int entry = 0; entry < WriteQueueDepth; entry++) begin
        if (wr_alloc_vec[entry] || wr_half_sent[entry]) begin
          wr_entry_q[entry] <= wr_entry_next[entry];
        end
      end
    end
  end

  // Age in units of eight clocks, saturating
  assign age_tick = &age_div_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_div_q <= '0;
      rd_age_q  <= '0;
      wr_age_q  <= '0;
      rd_aged_q <= '0;
      wr_aged_q <= '0;
    end else begin
      age_div_q <= age_div_q + 1'b1;
      for (int entry = 0; entry < ReadQueueDepth; entry++) begin
        if (rd_alloc_vec[entry]) begin
          rd_age_q[entry] <= '0;
        end else if (age_tick && rd_valid_q[entry] && rd_age_q[entry] != AgeMax) begin
          rd_age_q[entry] <= rd_age_q[entry] + 1'b1;
        end
        rd_aged_q[entry] <= rd_valid_next[entry] && !rd_alloc_vec[entry] &&
            (cfg_age_limit != '0) && (rd_age_q[entry] >= cfg_age_limit);
      end
      for (int entry = 0; entry < WriteQueueDepth; entry++) begin
        if (wr_alloc_vec[entry]) begin
          wr_age_q[entry] <= '0;
        end else if (age_tick && wr_valid_q[entry] && wr_age_q[entry] != AgeMax) begin
          wr_age_q[entry] <= wr_age_q[entry] + 1'b1;
        end
        wr_aged_q[entry] <= wr_valid_next[entry] && !wr_alloc_vec[entry] &&
            (cfg_age_limit != '0) && (wr_age_q[entry] >= cfg_age_limit);
      end
    end
  end

  // Free entries for the next allocation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_free_q       <= rd_vec_t'(1);
      rd_space_q      <= 1'b1;
      wr_free_q       <= wr_vec_t'(1);
      wr_free_index_q <= '0;
      wr_space_q      <= 1'b1;
    end else begin
      rd_free_q       <= lowest_rd(~rd_valid_next);
      rd_space_q      <= !(&rd_valid_next);
      wr_free_q       <= lowest_wr(~wr_busy_next);
      wr_free_index_q <= encode_wr(lowest_wr(~wr_busy_next));
      wr_space_q      <= !(&wr_busy_next);
    end
  end

  // Counts and empty
  assign rd_count_up   = rd_alloc;
  assign rd_count_down = |rd_leave;
  assign wr_count_up   = wr_alloc;
  assign wr_count_down = |wr_leave;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_count_q <= '0;
      wr_count_q <= '0;
      empty_q    <= 1'b1;
    end else begin
      if (rd_count_up != rd_count_down) begin
        rd_count_q <= rd_count_up ? rd_count_q + 1'b1 : rd_count_q - 1'b1;
      end
      if (wr_count_up != wr_count_down) begin
        wr_count_q <= wr_count_up ? wr_count_q + 1'b1 : wr_count_q - 1'b1;
      end
      empty_q <= !(|rd_valid_next) && !(|wr_busy_next);
    end
  end

  // Age order of each queue
  lnd_dmc_queue_age #(
      .Depth(ReadQueueDepth)
  ) u_rd_age (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(rd_valid_q),
      .alloc(rd_alloc_vec),
      .leave(rd_leave),
      .older(queue_sched_rd_older)
  );

  lnd_dmc_queue_age #(
      .Depth(WriteQueueDepth)
  ) u_wr_age (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(wr_valid_q),
      .alloc(wr_alloc_vec),
      .leave(wr_leave),
      .older(queue_sched_wr_older)
  );

  // Write data buffer, one line per write entry
  lnd_ram_1r1w #(
      .Depth(WriteQueueDepth),
      .Width($bits(wdb_line_t))
  ) u_wdb (
      .clk    (clk),
      .wr_en  (wr_alloc),
      .wr_addr(wr_free_index_q),
      .wr_data(disp_queue_wdb),
      .rd_en  (dfi_queue_wdb_rd_en),
      .rd_addr(dfi_queue_wdb_rd_index),
      .rd_data(queue_dfi_wdb_rd_data)
  );

  // View
  always_comb begin
    for (int entry = 0; entry < ReadQueueDepth; entry++) begin
      queue_sched_rd_view[entry].valid   = rd_valid_q[entry];
      queue_sched_rd_view[entry].ready   = rd_ready_q[entry];
      queue_sched_rd_view[entry].row_hit = rd_row_hit_q[entry];
      queue_sched_rd_view[entry].aged    = rd_aged_q[entry];
      queue_sched_rd_view[entry].urgent  = 1'b0;
      queue_sched_rd_view[entry].port    = rd_entry_q[entry].port;
      queue_sched_rd_view[entry].id      = rd_entry_q[entry].id;
      queue_sched_rd_view[entry].loc     = rd_entry_q[entry].loc;
      queue_sched_rd_view[entry].halves  = {HalfNone, HalfNone};
    end
    for (int entry = 0; entry < WriteQueueDepth; entry++) begin
      queue_sched_wr_view[entry].valid   = wr_valid_q[entry];
      queue_sched_wr_view[entry].ready   = wr_ready_q[entry];
      queue_sched_wr_view[entry].row_hit = wr_row_hit_q[entry];
      queue_sched_wr_view[entry].aged    = wr_aged_q[entry];
      queue_sched_wr_view[entry].urgent  = wr_urgent_q[entry];
      queue_sched_wr_view[entry].port    = wr_entry_q[entry].port;
      queue_sched_wr_view[entry].id      = wr_entry_q[entry].id;
      queue_sched_wr_view[entry].loc     = wr_entry_q[entry].loc;
      queue_sched_wr_view[entry].halves  = wr_entry_q[entry].halves;
    end
  end

  assign queue_disp_rd_ready  = rd_space_q;
  assign queue_disp_wr_ready  = wr_space_q;
  assign queue_sched_rd_count = rd_count_q;
  assign queue_sched_wr_count = wr_count_q;
  assign queue_seq_empty      = empty_q;

endmodule
