// Channel queue unit testbench

module tb_dmc_queue;
  import lnd_dmc_pkg::*;

  parameter int CyclesPerPhase = 6000;

  localparam int NumLines = 6;
  localparam int NumTestBanks = 3;
  localparam int NumTestRows = 2;
  localparam int NumTestIds = 3;
  localparam int AgeUnit = 8;

  typedef enum int {
    SlotFree,
    SlotQueued,
    SlotSent
  } slot_state_e;

  // Reference model of one queue entry
  typedef struct {
    bit valid;
    slot_state_e state;
    longint seq;
    port_idx_t port;
    axi_id_t id;
    dram_loc_t loc;
    half_kind_t [1:0] halves;
    wdb_line_t wdb;
    int age;
  } model_entry_t;

  // Write data read by the DFI stand-in
  typedef struct {
    int index;
    bit last;
  } wdb_job_t;

  typedef struct {
    int index;
    int due;
  } release_job_t;

  logic clk;
  logic rst_n;
  logic [9:0] cfg_age_limit;
  logic disp_queue_rd_valid;
  rd_entry_t disp_queue_rd;
  logic queue_disp_rd_ready;
  logic disp_queue_wr_valid;
  wr_entry_t disp_queue_wr;
  wdb_line_t disp_queue_wdb;
  logic queue_disp_wr_ready;
  q_view_t [ReadQueueDepth-1:0] queue_sched_rd_view;
  q_view_t [WriteQueueDepth-1:0] queue_sched_wr_view;
  logic [ReadQueueDepth-1:0][ReadQueueDepth-1:0] queue_sched_rd_older;
  logic [WriteQueueDepth-1:0][WriteQueueDepth-1:0] queue_sched_wr_older;
  logic [ReadIdxWidth:0] queue_sched_rd_count;
  logic [WriteIdxWidth:0] queue_sched_wr_count;
  logic queue_seq_empty;
  logic sched_queue_issue_valid;
  q_issue_t sched_queue_issue;
  logic [NumBanks-1:0] sched_queue_bank_open;
  row_t [NumBanks-1:0] sched_queue_bank_row;
  logic dfi_queue_wdb_rd_en;
  write_idx_t dfi_queue_wdb_rd_index;
  wdb_line_t queue_dfi_wdb_rd_data;
  logic dfi_queue_wdb_release_valid;
  write_idx_t dfi_queue_wdb_release_index;

  lnd_dmc_queue #(
      .ChannelIndex(0)
  ) u_dut (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .cfg_age_limit              (cfg_age_limit),
      .disp_queue_rd_valid        (disp_queue_rd_valid),
      .disp_queue_rd              (disp_queue_rd),
      .queue_disp_rd_ready        (queue_disp_rd_ready),
      .disp_queue_wr_valid        (disp_queue_wr_valid),
      .disp_queue_wr              (disp_queue_wr),
      .disp_queue_wdb             (disp_queue_wdb),
      .queue_disp_wr_ready        (queue_disp_wr_ready),
      .queue_sched_rd_view        (queue_sched_rd_view),
      .queue_sched_wr_view        (queue_sched_wr_view),
      .queue_sched_rd_older       (queue_sched_rd_older),
      .queue_sched_wr_older       (queue_sched_wr_older),
      .queue_sched_rd_count       (queue_sched_rd_count),
      .queue_sched_wr_count       (queue_sched_wr_count),
      .queue_seq_empty            (queue_seq_empty),
      .sched_queue_issue_valid    (sched_queue_issue_valid),
      .sched_queue_issue          (sched_queue_issue),
      .sched_queue_bank_open      (sched_queue_bank_open),
      .sched_queue_bank_row       (sched_queue_bank_row),
      .dfi_queue_wdb_rd_en        (dfi_queue_wdb_rd_en),
      .dfi_queue_wdb_rd_index     (dfi_queue_wdb_rd_index),
      .queue_dfi_wdb_rd_data      (queue_dfi_wdb_rd_data),
      .dfi_queue_wdb_release_valid(dfi_queue_wdb_release_valid),
      .dfi_queue_wdb_release_index(dfi_queue_wdb_release_index)
  );

  int passed;
  int failed;
  int cycle;

  // Loop bounds set at run time, which keeps the model's loops rolled up in Verilator's build
  int rd_depth;
  int wr_depth;

  // Model state
  model_entry_t rd_model[ReadQueueDepth];
  model_entry_t wr_model[WriteQueueDepth];
  longint next_seq;
  dram_loc_t lines[NumLines];
  wdb_job_t wdb_jobs[$];
  release_job_t release_jobs[$];

  // What was driven for the last clock edge
  bit last_rd_alloc;
  bit last_wr_alloc;
  bit last_issue;
  q_issue_t last_issue_data;
  bit last_release;
  int last_release_index;
  bit last_wdb_read;
  int last_wdb_index;
  logic [NumBanks-1:0] last_bank_open;
  row_t [NumBanks-1:0] last_bank_row;
  int last_age_limit;

  // Knobs of the current phase
  int rd_rate;
  int wr_rate;
  int issue_rate;
  int same_line_rate;
  int oldest_rate;
  int bank_rate;
  bit alloc_on;

  // Run totals
  int rd_allocated;
  int wr_allocated;
  int rd_issued;
  int wr_halves_issued;
  int wr_retired;
  int same_cycle_pairs;
  int hazard_waits;
  int same_id_waits;
  int urgent_seen;
  int aged_seen;
  int row_hits_seen;
  int rd_full_seen;
  int wr_full_seen;
  int oldest_picks;
  int wdb_checks;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic int between(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display("ERROR: cycle %0d: %s", cycle, what);
      end
    end
  endtask

  // Model rules: what an entry must wait for
  function automatic bit model_rd_blocked(int entry, output bit by_write);
    by_write = 1'b0;
    for (int other = 0; other < wr_depth; other++) begin
      if (wr_model[other].state == SlotQueued && wr_model[other].loc == rd_model[entry].loc &&
          wr_model[other].seq < rd_model[entry].seq) begin
        by_write = 1'b1;
      end
    end
    for (int other = 0; other < rd_depth; other++) begin
      if (rd_model[other].valid && rd_model[other].port == rd_model[entry].port &&
          rd_model[other].id == rd_model[entry].id &&
          rd_model[other].seq < rd_model[entry].seq) begin
        return 1'b1;
      end
    end
    return by_write;
  endfunction

  function automatic bit model_wr_blocked(int entry);
    for (int other = 0; other < wr_depth; other++) begin
      if (wr_model[other].state == SlotQueued && wr_model[other].loc == wr_model[entry].loc &&
          wr_model[other].seq < wr_model[entry].seq) begin
        return 1'b1;
      end
    end
    for (int other = 0; other < rd_depth; other++) begin
      if (rd_model[other].valid && rd_model[other].loc == wr_model[entry].loc &&
          rd_model[other].seq < wr_model[entry].seq) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit model_wr_urgent(int entry);
    for (int other = 0; other < rd_depth; other++) begin
      if (rd_model[other].valid && rd_model[other].loc == wr_model[entry].loc &&
          wr_model[entry].seq < rd_model[other].seq) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int model_rd_count();
    int count = 0;
    for (int entry = 0; entry < rd_depth; entry++) begin
      count += int'(rd_model[entry].valid);
    end
    return count;
  endfunction

  function automatic int model_wr_count(bit with_sent);
    int count = 0;
    for (int entry = 0; entry < wr_depth; entry++) begin
      count += int'(wr_model[entry].state == SlotQueued ||
                    (with_sent && wr_model[entry].state == SlotSent));
    end
    return count;
  endfunction

  // Random request fields over a few lines
  function automatic half_kind_t [1:0] random_halves();
    half_kind_t [1:0] halves;
    do begin
      for (int half = 0; half < 2; half++) begin
        case ($urandom % 3)
          0: halves[half] = HalfNone;
          1: halves[half] = HalfPartial;
          default: halves[half] = HalfFull;
        endcase
      end
    end while (halves[0] == HalfNone && halves[1] == HalfNone);
    if (chance(40)) begin
      halves = {HalfFull, HalfFull};
    end
    return halves;
  endfunction

  function automatic wdb_line_t random_wdb(half_kind_t [1:0] halves);
    wdb_line_t wdb;
    for (int word = 0; word < LineBits / 32; word++) begin
      wdb.data[word*32+:32] = $urandom;
    end
    for (int half = 0; half < 2; half++) begin
      case (halves[half])
        HalfNone: wdb.strb[half*32+:32] = '0;
        HalfFull: wdb.strb[half*32+:32] = '1;
        default: begin
          do begin
            wdb.strb[half*32+:32] = $urandom;
          end while (wdb.strb[half*32+:32] == '0 || wdb.strb[half*32+:32] == '1);
        end
      endcase
    end
    return wdb;
  endfunction

  task automatic apply_reset();
    rst_n = 1'b0;
    disp_queue_rd_valid = 1'b0;
    disp_queue_rd = '0;
    disp_queue_wr_valid = 1'b0;
    disp_queue_wr = '0;
    disp_queue_wdb = '0;
    sched_queue_issue_valid = 1'b0;
    sched_queue_issue = '0;
    sched_queue_bank_open = '0;
    sched_queue_bank_row = '0;
    dfi_queue_wdb_rd_en = 1'b0;
    dfi_queue_wdb_rd_index = '0;
    dfi_queue_wdb_release_valid = 1'b0;
    dfi_queue_wdb_release_index = '0;
    for (int entry = 0; entry < rd_depth; entry++) begin
      rd_model[entry].valid = 1'b0;
      rd_model[entry].state = SlotFree;
    end
    for (int entry = 0; entry < wr_depth; entry++) begin
      wr_model[entry].valid = 1'b0;
      wr_model[entry].state = SlotFree;
    end
    wdb_jobs.delete();
    release_jobs.delete();
    last_rd_alloc = 1'b0;
    last_wr_alloc = 1'b0;
    last_issue = 1'b0;
    last_release = 1'b0;
    last_wdb_read = 1'b0;
    last_bank_open = '0;
    last_bank_row = '0;
    last_age_limit = int'(cfg_age_limit);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    check(queue_seq_empty && queue_disp_rd_ready && queue_disp_wr_ready,
          "queue not empty and ready after reset");
  endtask

  // Find the one entry that became valid in the view
  function automatic int new_entry(bit write);
    int found = -1;
    int count = 0;
    if (write) begin
      for (int entry = 0; entry < wr_depth; entry++) begin
        if (queue_sched_wr_view[entry].valid && wr_model[entry].state != SlotQueued) begin
          found = entry;
          count++;
        end
      end
    end else begin
      for (int entry = 0; entry < rd_depth; entry++) begin
        if (queue_sched_rd_view[entry].valid && !rd_model[entry].valid) begin
          found = entry;
          count++;
        end
      end
    end
    return (count == 1) ? found : -1;
  endfunction

  // Apply to the model what the queue took at the last edge
  task automatic model_step();
    int entry;
    bit by_write;
    bit blocked;

    // Age of every queued entry, in clocks
    for (int index = 0; index < rd_depth; index++) begin
      if (rd_model[index].valid) begin
        rd_model[index].age++;
      end
    end
    for (int index = 0; index < wr_depth; index++) begin
      if (wr_model[index].state == SlotQueued) begin
        wr_model[index].age++;
      end
    end

    // Issue report; the model must allow it
    if (last_issue) begin
      entry = int'(last_issue_data.index);
      if (!last_issue_data.write) begin
        blocked = model_rd_blocked(entry, by_write);
        check(rd_model[entry].valid, $sformatf("read %0d issued but not queued", entry));
        check(!blocked, $sformatf("read %0d issued ahead of an older write or same-ID read", entry
              ));
        rd_model[entry].valid = 1'b0;
        rd_issued++;
      end else begin
        check(wr_model[entry].state == SlotQueued, $sformatf(
              "write %0d issued but not queued", entry));
        check(!model_wr_blocked(entry), $sformatf(
              "write %0d issued ahead of an older entry of its line", entry));
        wdb_jobs.push_back('{index: entry, last: last_issue_data.last});
        wr_halves_issued++;
        if (last_issue_data.last) begin
          wr_model[entry].state  = SlotSent;
          wr_model[entry].halves = {HalfNone, HalfNone};
          wr_retired++;
        end else begin
          wr_model[entry].halves[last_issue_data.half] = HalfNone;
        end
      end
    end
    // New entries, the write of a cycle ahead of its read
    if (last_wr_alloc) begin
      entry = new_entry(1'b1);
      check(entry >= 0, "write allocation not seen in exactly one free entry");
      if (entry >= 0) begin
        check(wr_model[entry].state == SlotFree, "write allocated into a slot still held");
        wr_model[entry].state = SlotQueued;
        wr_model[entry].valid = 1'b1;
        wr_model[entry].seq = next_seq++;
        wr_model[entry].port = disp_queue_wr.port;
        wr_model[entry].id = disp_queue_wr.id;
        wr_model[entry].loc = disp_queue_wr.loc;
        wr_model[entry].halves = disp_queue_wr.halves;
        wr_model[entry].wdb = disp_queue_wdb;
        wr_model[entry].age = 0;
        wr_allocated++;
      end
    end
    if (last_rd_alloc) begin
      entry = new_entry(1'b0);
      check(entry >= 0, "read allocation not seen in exactly one free entry");
      if (entry >= 0) begin
        rd_model[entry].valid = 1'b1;
        rd_model[entry].seq = next_seq++;
        rd_model[entry].port = disp_queue_rd.port;
        rd_model[entry].id = disp_queue_rd.id;
        rd_model[entry].loc = disp_queue_rd.loc;
        rd_model[entry].age = 0;
        rd_allocated++;
        if (last_wr_alloc && disp_queue_wr.loc == disp_queue_rd.loc) begin
          same_cycle_pairs++;
        end
      end
    end

    // Buffer release
    if (last_release) begin
      check(wr_model[last_release_index].state == SlotSent, "release of a slot not sent");
      wr_model[last_release_index].state = SlotFree;
      wr_model[last_release_index].valid = 1'b0;
    end

    // Write data read back
    if (last_wdb_read) begin
      check(
          wr_model[last_wdb_index].state != SlotFree && queue_dfi_wdb_rd_data ==
            wr_model[last_wdb_index].wdb,
          $sformatf("write data of slot %0d wrong", last_wdb_index));
      wdb_checks++;
    end
  endtask

  // Aged must follow the age, within the eight-clock unit
  function automatic bit aged_ok(bit aged, int age);
    int ticks_low;
    int ticks_high;
    if (last_age_limit == 0) begin
      return !aged;
    end
    ticks_low  = (age - 1) / AgeUnit;
    ticks_high = (age - 1 + AgeUnit - 1) / AgeUnit;
    if (ticks_low >= last_age_limit) begin
      return aged;
    end
    if (ticks_high < last_age_limit) begin
      return !aged;
    end
    return 1'b1;
  endfunction

  // Compare the queue's outputs with the model
  task automatic compare();
    bit by_write;
    bit blocked;
    bit expect_hit;
    int rd_count;
    int wr_count;
    bit view_ok;
    bit order_ok;

    view_ok = 1'b1;
    for (int entry = 0; entry < rd_depth; entry++) begin
      view_ok &= queue_sched_rd_view[entry].valid == rd_model[entry].valid;
      if (rd_model[entry].valid) begin
        blocked = model_rd_blocked(entry, by_write);
        expect_hit = last_bank_open[rd_model[entry].loc.bank] &&
            last_bank_row[rd_model[entry].loc.bank] == rd_model[entry].loc.row;
        view_ok &= queue_sched_rd_view[entry].port == rd_model[entry].port &&
            queue_sched_rd_view[entry].id == rd_model[entry].id &&
            queue_sched_rd_view[entry].loc == rd_model[entry].loc;
        check(queue_sched_rd_view[entry].ready == !blocked, $sformatf(
              "read %0d ready %0b, model %0b", entry, queue_sched_rd_view[entry].ready, !blocked));
        check(
            queue_sched_rd_view[entry].row_hit == expect_hit, $sformatf(
            "read %0d row hit %0b, model %0b", entry, queue_sched_rd_view[entry].row_hit, expect_hit
            ));
        check(aged_ok(queue_sched_rd_view[entry].aged, rd_model[entry].age), $sformatf(
              "read %0d aged %0b after %0d clocks, limit %0d",
              entry,
              queue_sched_rd_view[entry].aged,
              rd_model[entry].age,
              last_age_limit
              ));
        check(!queue_sched_rd_view[entry].urgent, "read marked urgent");
        hazard_waits += int'(by_write);
        same_id_waits += int'(blocked && !by_write);
        aged_seen += int'(queue_sched_rd_view[entry].aged);
        row_hits_seen += int'(expect_hit);
      end
    end
    for (int entry = 0; entry < wr_depth; entry++) begin
      view_ok &= queue_sched_wr_view[entry].valid == (wr_model[entry].state == SlotQueued);
      if (wr_model[entry].state == SlotQueued) begin
        blocked = model_wr_blocked(entry);
        expect_hit = last_bank_open[wr_model[entry].loc.bank] &&
            last_bank_row[wr_model[entry].loc.bank] == wr_model[entry].loc.row;
        view_ok &= queue_sched_wr_view[entry].port == wr_model[entry].port &&
            queue_sched_wr_view[entry].id == wr_model[entry].id &&
            queue_sched_wr_view[entry].loc == wr_model[entry].loc &&
            queue_sched_wr_view[entry].halves == wr_model[entry].halves;
        check(queue_sched_wr_view[entry].ready == !blocked, $sformatf(
              "write %0d ready %0b, model %0b", entry, queue_sched_wr_view[entry].ready, !blocked));
        check(queue_sched_wr_view[entry].urgent == model_wr_urgent(entry), $sformatf(
              "write %0d urgent %0b, model %0b",
              entry,
              queue_sched_wr_view[entry].urgent,
              model_wr_urgent(
                  entry
              )
              ));
        check(queue_sched_wr_view[entry].row_hit == expect_hit, $sformatf(
              "write %0d row hit %0b, model %0b",
              entry,
              queue_sched_wr_view[entry].row_hit,
              expect_hit
              ));
        check(aged_ok(queue_sched_wr_view[entry].aged, wr_model[entry].age), $sformatf(
              "write %0d aged %0b after %0d clocks, limit %0d",
              entry,
              queue_sched_wr_view[entry].aged,
              wr_model[entry].age,
              last_age_limit
              ));
        urgent_seen += int'(queue_sched_wr_view[entry].urgent);
        aged_seen += int'(queue_sched_wr_view[entry].aged);
      end
    end
    check(view_ok, "view entries differ from the model");

    // Age order of every pair of queued entries, nothing for free entries
    order_ok = 1'b1;
    for (int entry = 0; entry < rd_depth; entry++) begin
      for (int other = 0; other < rd_depth; other++) begin
        if (rd_model[entry].valid && rd_model[other].valid && entry != other) begin
          order_ok &= queue_sched_rd_older[entry][other] == (rd_model[other].seq <
                                                             rd_model[entry].seq);
        end else begin
          order_ok &= !queue_sched_rd_older[entry][other];
        end
      end
    end
    for (int entry = 0; entry < wr_depth; entry++) begin
      for (int other = 0; other < wr_depth; other++) begin
        if (wr_model[entry].state == SlotQueued && wr_model[other].state == SlotQueued &&
            entry != other) begin
          order_ok &= queue_sched_wr_older[entry][other] == (wr_model[other].seq <
                                                             wr_model[entry].seq);
        end else begin
          order_ok &= !queue_sched_wr_older[entry][other];
        end
      end
    end
    check(order_ok, "age matrix differs from the allocation order");

    // Counts, room and empty
    rd_count = model_rd_count();
    wr_count = model_wr_count(1'b0);
    check(int'(queue_sched_rd_count) == rd_count, $sformatf(
          "read count %0d, model %0d", queue_sched_rd_count, rd_count));
    check(int'(queue_sched_wr_count) == wr_count, $sformatf(
          "write count %0d, model %0d", queue_sched_wr_count, wr_count));
    check(queue_disp_rd_ready == (rd_count < ReadQueueDepth), "read ready wrong");
    check(queue_disp_wr_ready == (model_wr_count(1'b1) < WriteQueueDepth), "write ready wrong");
    check(queue_seq_empty == (rd_count == 0 && model_wr_count(1'b1) == 0), "empty flag wrong");
    rd_full_seen += int'(!queue_disp_rd_ready);
    wr_full_seen += int'(!queue_disp_wr_ready);
  endtask

  // Scheduler stand-in: picks only entries the view shows valid and ready
  task automatic drive_issue();
    int candidates[$];
    int entry;
    int oldest;
    int model_oldest;
    bit write;
    q_view_t view;
    sched_queue_issue_valid = 1'b0;
    sched_queue_issue = '0;
    if (!chance(issue_rate)) begin
      return;
    end
    write = chance(50);

    // Oldest ready read by the age matrix, checked against the model's order
    if (!write && chance(oldest_rate)) begin
      oldest = -1;
      for (int index = 0; index < rd_depth; index++) begin
        if (queue_sched_rd_view[index].valid && queue_sched_rd_view[index].ready) begin
          bit has_older = 1'b0;
          for (int other = 0; other < rd_depth; other++) begin
            has_older |= queue_sched_rd_older[index][other] && queue_sched_rd_view[other].valid &&
                queue_sched_rd_view[other].ready;
          end
          if (!has_older) begin
            check(oldest < 0, "age matrix gives two oldest ready reads");
            oldest = index;
          end
        end
      end
      if (oldest >= 0) begin
        model_oldest = -1;
        for (int index = 0; index < rd_depth; index++) begin
          bit by_write;
          if (rd_model[index].valid && !model_rd_blocked(
                  index, by_write
              ) && (model_oldest < 0 || rd_model[index].seq < rd_model[model_oldest].seq)) begin
            model_oldest = index;
          end
        end
        check(oldest == model_oldest, $sformatf(
              "oldest ready read %0d, model %0d", oldest, model_oldest));
        oldest_picks++;
        sched_queue_issue_valid = 1'b1;
        sched_queue_issue.write = 1'b0;
        sched_queue_issue.index = write_idx_t'(oldest);
        sched_queue_issue.last  = 1'b1;
      end
      return;
    end

    // Any ready entry of the chosen direction, else of the other
    for (int pass = 0; pass < 2 && candidates.size() == 0; pass++) begin
      if (write) begin
        for (int index = 0; index < wr_depth; index++) begin
          if (queue_sched_wr_view[index].valid && queue_sched_wr_view[index].ready) begin
            candidates.push_back(index);
          end
        end
      end else begin
        for (int index = 0; index < rd_depth; index++) begin
          if (queue_sched_rd_view[index].valid && queue_sched_rd_view[index].ready) begin
            candidates.push_back(index);
          end
        end
      end
      if (candidates.size() == 0) begin
        write = !write;
      end
    end
    if (candidates.size() == 0) begin
      return;
    end
    entry = candidates[$urandom%candidates.size()];
    sched_queue_issue_valid = 1'b1;
    sched_queue_issue.write = write;
    sched_queue_issue.index = write_idx_t'(entry);
    sched_queue_issue.last = 1'b1;
    if (write) begin
      view = queue_sched_wr_view[entry];
      if (view.halves[0] == HalfFull && view.halves[1] == HalfFull && chance(70)) begin
        sched_queue_issue.half = 1'b0;
      end else begin
        sched_queue_issue.half = (view.halves[0] == HalfNone) ||
            (view.halves[1] != HalfNone && chance(30));
        sched_queue_issue.last = (view.halves[!sched_queue_issue.half] == HalfNone);
      end
    end
  endtask

  // DFI stand-in: reads the write data of each sent command, releases after the last one
  task automatic drive_dfi();
    wdb_job_t job;
    dfi_queue_wdb_rd_en = 1'b0;
    dfi_queue_wdb_release_valid = 1'b0;
    if (wdb_jobs.size() != 0 && chance(60)) begin
      job = wdb_jobs.pop_front();
      dfi_queue_wdb_rd_en = 1'b1;
      dfi_queue_wdb_rd_index = write_idx_t'(job.index);
      if (job.last) begin
        release_jobs.push_back('{index: job.index, due: cycle + between(1, 12)});
      end
    end
    if (release_jobs.size() != 0 && release_jobs[0].due <= cycle) begin
      dfi_queue_wdb_release_valid = 1'b1;
      dfi_queue_wdb_release_index = write_idx_t'(release_jobs[0].index);
      void'(release_jobs.pop_front());
    end
  endtask

  // Dispatcher stand-in: holds each request until the queue takes it
  task automatic drive_alloc();
    int read_line;
    if (disp_queue_rd_valid && queue_disp_rd_ready) begin
      disp_queue_rd_valid = 1'b0;
    end
    if (disp_queue_wr_valid && queue_disp_wr_ready) begin
      disp_queue_wr_valid = 1'b0;
    end
    if (!alloc_on) begin
      return;
    end
    read_line = -1;
    if (!disp_queue_rd_valid && chance(rd_rate)) begin
      read_line = between(0, NumLines - 1);
      disp_queue_rd_valid = 1'b1;
      disp_queue_rd.port = port_idx_t'(between(0, 1));
      disp_queue_rd.id = axi_id_t'(between(0, NumTestIds - 1));
      disp_queue_rd.loc = lines[read_line];
    end
    if (!disp_queue_wr_valid && chance(wr_rate)) begin
      disp_queue_wr_valid = 1'b1;
      disp_queue_wr.port = port_idx_t'(between(0, 3));
      disp_queue_wr.id = axi_id_t'(between(0, NumTestIds - 1));
      if (read_line >= 0 && chance(same_line_rate)) begin
        disp_queue_wr.loc = lines[read_line];
      end else begin
        disp_queue_wr.loc = lines[between(0, NumLines-1)];
      end
      disp_queue_wr.halves = random_halves();
      disp_queue_wdb = random_wdb(disp_queue_wr.halves);
    end
  endtask

  // Open and close rows now and then
  task automatic drive_banks();
    int bank;
    if (chance(bank_rate)) begin
      bank = between(0, NumBanks - 1);
      sched_queue_bank_open[bank] = chance(60);
      sched_queue_bank_row[bank] = row_t'(between(0, NumTestRows));
    end
  endtask

  // One clock: note what is driven, take the edge, update and compare the model
  task automatic step();
    last_rd_alloc = disp_queue_rd_valid && queue_disp_rd_ready;
    last_wr_alloc = disp_queue_wr_valid && queue_disp_wr_ready;
    last_issue = sched_queue_issue_valid;
    last_issue_data = sched_queue_issue;
    last_release = dfi_queue_wdb_release_valid;
    last_release_index = int'(dfi_queue_wdb_release_index);
    last_wdb_read = dfi_queue_wdb_rd_en;
    last_wdb_index = int'(dfi_queue_wdb_rd_index);
    last_bank_open = sched_queue_bank_open;
    last_bank_row = sched_queue_bank_row;
    last_age_limit = int'(cfg_age_limit);
    @(negedge clk);
    cycle++;
    model_step();
    compare();
    drive_alloc();
    drive_issue();
    drive_dfi();
    drive_banks();
  endtask

  task automatic run_phase(string name, int cycles, int rd_pct, int wr_pct, int issue_pct,
                           int age_limit);
    $display("tb_dmc_queue: %s, %0d cycles, age limit %0d", name, cycles, age_limit);
    rd_rate = rd_pct;
    wr_rate = wr_pct;
    issue_rate = issue_pct;
    cfg_age_limit = 10'(age_limit);
    alloc_on = 1'b1;
    repeat (cycles) begin
      step();
    end
  endtask

  // Stop new work and let everything issue and release
  task automatic drain(string name);
    int limit;
    $display("tb_dmc_queue: drain after %s", name);
    alloc_on = 1'b0;
    issue_rate = 90;
    limit = 20000;
    while ((!queue_seq_empty || disp_queue_rd_valid || disp_queue_wr_valid ||
            wdb_jobs.size() != 0 || release_jobs.size() != 0) && limit > 0) begin
      alloc_on = disp_queue_rd_valid || disp_queue_wr_valid;
      rd_rate  = 0;
      wr_rate  = 0;
      step();
      limit--;
    end
    alloc_on = 1'b0;
    repeat (4) begin
      step();
    end
    check(limit > 0, $sformatf("queue did not drain after %s", name));
    check(queue_seq_empty && queue_sched_rd_count == 0 && queue_sched_wr_count == 0, $sformatf(
          "queue not empty after %s", name));
    check(rd_issued == rd_allocated, $sformatf(
          "%0d reads taken, %0d issued", rd_allocated, rd_issued));
    check(wr_retired == wr_allocated, $sformatf(
          "%0d writes taken, %0d sent", wr_allocated, wr_retired));
  endtask

  // Lines over few banks and rows, two of them in one bank with different rows
  task automatic pick_lines();
    for (int line = 0; line < NumLines; line++) begin
      lines[line].bank = bank_t'(line % NumTestBanks);
      lines[line].row  = row_t'((line / NumTestBanks) % NumTestRows);
      lines[line].col  = line_col_t'(line % 2);
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("tb_dmc_queue: seed %0d", seed);
    rd_depth = ReadQueueDepth;
    wr_depth = WriteQueueDepth;
    passed = 0;
    failed = 0;
    cycle = 0;
    next_seq = 1;
    cfg_age_limit = '0;
    rd_rate = 0;
    wr_rate = 0;
    issue_rate = 0;
    same_line_rate = 50;
    oldest_rate = 30;
    bank_rate = 20;
    alloc_on = 1'b0;
    rd_allocated = 0;
    wr_allocated = 0;
    rd_issued = 0;
    wr_halves_issued = 0;
    wr_retired = 0;
    same_cycle_pairs = 0;
    hazard_waits = 0;
    same_id_waits = 0;
    urgent_seen = 0;
    aged_seen = 0;
    row_hits_seen = 0;
    rd_full_seen = 0;
    wr_full_seen = 0;
    oldest_picks = 0;
    wdb_checks = 0;
    pick_lines();
    apply_reset();

    run_phase("balanced traffic", CyclesPerPhase, 50, 40, 70, 0);
    drain("balanced traffic");
    run_phase("queues filling", CyclesPerPhase, 80, 80, 25, 3);
    drain("queues filling");
    run_phase("slow issue with aging", CyclesPerPhase, 30, 30, 15, 1);
    drain("slow issue with aging");
    same_line_rate = 90;
    oldest_rate = 80;
    run_phase("same-line pairs", CyclesPerPhase, 60, 60, 60, 8);
    drain("same-line pairs");

    // Reset in the middle of traffic, then run again
    same_line_rate = 50;
    run_phase("traffic before a reset", CyclesPerPhase / 4, 60, 60, 40, 2);
    $display("tb_dmc_queue: reset with entries queued");
    apply_reset();
    rd_allocated = rd_issued;
    wr_allocated = wr_retired;
    run_phase("traffic after a reset", CyclesPerPhase, 50, 50, 60, 4);
    drain("traffic after a reset");

    // The run must have met every case
    check(same_cycle_pairs > 50, "too few read and write pairs to one line in one cycle");
    check(hazard_waits > 500, "too few reads waiting on writes");
    check(same_id_waits > 500, "too few reads waiting on same-ID reads");
    check(urgent_seen > 500, "too few urgent writes");
    check(aged_seen > 500, "too few aged entries");
    check(row_hits_seen > 500, "too few row hits");
    check(rd_full_seen > 50, "read queue hardly ever full");
    check(wr_full_seen > 50, "write queue hardly ever full");
    check(oldest_picks > 500, "too few oldest-first picks");
    check(wdb_checks > 1000, "too few write data checks");
    $display("tb_dmc_queue: %0d reads, %0d writes (%0d commands), %0d same-cycle pairs", rd_issued,
             wr_retired, wr_halves_issued, same_cycle_pairs);
    $display("tb_dmc_queue: %0d oldest-first picks, %0d write data checks", oldest_picks,
             wdb_checks);
    $display("tb_dmc_queue: %0d read-on-write waits, %0d same-ID waits, %0d urgent, %0d aged",
             hazard_waits, same_id_waits, urgent_seen, aged_seen);
    $display("tb_dmc_queue: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_dmc_queue: FAIL");
    end
    $finish;
  end

  // Cycle watchdog, so that a hang ends as a failure
  int unsigned watchdog_cycles;
  int unsigned watchdog_limit;

  initial begin
    if (!$value$plusargs("max_cycles=%d", watchdog_limit)) watchdog_limit = 200000;
    watchdog_cycles = 0;
    forever begin
      @(posedge clk);
      watchdog_cycles++;
      if (watchdog_cycles >= watchdog_limit) begin
        failed++;
        $error("tb_dmc_queue: no end after %0d cycles", watchdog_limit);
        $display("tb_dmc_queue: %0d passed, %0d failed", passed, failed);
        $finish;
      end
    end
  end

  final $display("tb_dmc_queue: ran %0d cycles", watchdog_cycles);

endmodule
