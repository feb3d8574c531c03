// Read drop order testbench

module tb_dmc_drop_order;
  import lnd_dmc_pkg::*;
  import lnd_dmc_sched_pkg::*;

  parameter int Rounds = 300;

  localparam int NumTestPorts = 2;
  localparam int NumTestIds = 2;

  logic clk;
  logic rst_n;

  // Queue
  logic disp_queue_rd_valid;
  rd_entry_t disp_queue_rd;
  logic queue_disp_rd_ready;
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
  wdb_line_t queue_dfi_wdb_rd_data;

  // Pick and the scheduler stages around it
  entry_cand_t [EntryCount-1:0] rd_cand;
  entry_vec_t rd_drop_q;
  pick_mask_t mask_last_q;
  pick_mask_t mask_prev_q;
  sched_pick_t iss_q;
  logic stopped;
  sched_pick_t pick;
  pick_mask_t pick_mask;
  logic maint_prep;
  row_t pick_row;

  lnd_dmc_queue #(
      .ChannelIndex(0)
  ) u_queue (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .cfg_age_limit              (10'd0),
      .disp_queue_rd_valid        (disp_queue_rd_valid),
      .disp_queue_rd              (disp_queue_rd),
      .queue_disp_rd_ready        (queue_disp_rd_ready),
      .disp_queue_wr_valid        (1'b0),
      .disp_queue_wr              ('0),
      .disp_queue_wdb             ('0),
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
      .sched_queue_bank_open      ('0),
      .sched_queue_bank_row       ('0),
      .dfi_queue_wdb_rd_en        (1'b0),
      .dfi_queue_wdb_rd_index     ('0),
      .queue_dfi_wdb_rd_data      (queue_dfi_wdb_rd_data),
      .dfi_queue_wdb_release_valid(1'b0),
      .dfi_queue_wdb_release_index('0)
  );

  lnd_dmc_sched_pick u_pick (
      .rd_view     (queue_sched_rd_view),
      .wr_view     (queue_sched_wr_view),
      .rd_older    (queue_sched_rd_older),
      .wr_older    (queue_sched_wr_older),
      .rd_cand     (rd_cand),
      .wr_cand     ('0),
      .rd_drop     (rd_drop_q),
      .wr_form     ('0),
      .mask_last   (mask_last_q),
      .mask_prev   (mask_prev_q),
      .dir_write   (1'b0),
      .force_active(1'b0),
      .force_write (1'b0),
      .force_rd    ('0),
      .force_wr    ('0),
      .hold        (1'b0),
      .stopped     (stopped),
      .cke_low     (1'b0),
      .seq_valid   (1'b0),
      .seq_req     ('0),
      .seq_ok      (1'b0),
      .maint_valid (1'b0),
      .maint_req   ('0),
      .maint_ok    (1'b0),
      .maint_kind  (CmdNop),
      .maint_final (1'b0),
      .maint_late  (1'b0),
      .maint_hold  ('0),
      .close_ok    ('0),
      .pick        (pick),
      .pick_mask   (pick_mask),
      .maint_prep  (maint_prep),
      .pick_row    (pick_row)
  );

  // Registered drop set, masks of the last two picks and the issue stage, as the scheduler has them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_drop_q   <= '0;
      mask_last_q <= '0;
      mask_prev_q <= '0;
      iss_q       <= '0;
    end else begin
      for (int i = 0; i < EntryCount; i++) begin
        rd_drop_q[i] <= queue_sched_rd_view[i].valid;
      end
      mask_last_q <= pick_mask;
      mask_prev_q <= mask_last_q;
      iss_q       <= pick;
    end
  end

  assign sched_queue_issue_valid = iss_q.valid && iss_q.report;
  assign sched_queue_issue = iss_q.issue;

  int passed;
  int failed;
  longint cycle;
  longint alloc_cycle[ReadQueueDepth];
  bit was_valid[ReadQueueDepth];
  int allocated;
  int drops;
  int reads_issued;
  int activates;
  int drops_behind_activate;
  int cand_rate;
  bit cand_by_hand;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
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

  always @(posedge clk) cycle++;

  // Every read that leaves, by RD or by drop, is the oldest queued of its port and ID
  always @(negedge clk) begin
    // Number the entries in the order they appear, one allocation a clock
    for (int i = 0; i < EntryCount; i++) begin
      if (queue_sched_rd_view[i].valid && !was_valid[i]) begin
        alloc_cycle[i] = cycle;
      end
      was_valid[i] = queue_sched_rd_view[i].valid;
    end

    if (rst_n && sched_queue_issue_valid && !sched_queue_issue.write) begin
      automatic int index = int'(sched_queue_issue.index);
      automatic q_view_t leaving = queue_sched_rd_view[index];
      automatic bit behind_activate = 1'b0;
      check(leaving.valid, $sformatf("entry %0d leaves without being queued", index));
      for (int i = 0; i < EntryCount; i++) begin
        if (i != index && queue_sched_rd_view[i].valid && queue_sched_rd_view[i].port == leaving.port &&
            queue_sched_rd_view[i].id == leaving.id) begin
          check(alloc_cycle[i] > alloc_cycle[index], $sformatf(
                "entry %0d (port %0d, ID %0d) leaves ahead of the older entry %0d",
                index,
                leaving.port,
                leaving.id,
                i
                ));
        end
        if (mask_prev_q.activate && mask_prev_q.reads[i] && i != index) begin
          behind_activate = 1'b1;
        end
      end
      if (iss_q.cmd.kind == CmdDrop) begin
        drops++;
        if (behind_activate) begin
          drops_behind_activate++;
        end
      end else begin
        reads_issued++;
      end
    end
    if (rst_n && iss_q.valid && iss_q.cmd.kind == CmdAct) begin
      activates++;
    end
  end

  // Candidates of ready reads while the channel runs; registered in the scheduler, so one clock
  // old here too
  always @(negedge clk) begin
    for (int i = 0; i < EntryCount && !cand_by_hand; i++) begin
      automatic q_view_t view = queue_sched_rd_view[i];
      rd_cand[i] = '0;
      rd_cand[i].bank = bank_onehot(view.loc.bank);
      if (view.valid && view.ready && chance(cand_rate)) begin
        rd_cand[i].activate = chance(50);
        rd_cand[i].row = rd_cand[i].activate || chance(30);
        rd_cand[i].column = !rd_cand[i].row;
      end
    end
  end

  // Offer a read from one falling edge to the next, once the queue has room
  task automatic allocate(port_idx_t port, axi_id_t id, bank_t bank);
    while (!queue_disp_rd_ready) @(negedge clk);
    disp_queue_rd_valid = 1'b1;
    disp_queue_rd = '{port: port, id: id, loc: '{bank: bank, row: row_t'($urandom), col: '0}};
    @(negedge clk);
    disp_queue_rd_valid = 1'b0;
    allocated++;
  endtask

  task automatic wait_empty(string what);
    int waited;
    waited = 0;
    while (queue_sched_rd_count != 0 && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    check(queue_sched_rd_count == 0, $sformatf("%s: %0d reads left", what, queue_sched_rd_count));
    repeat (4) @(negedge clk);
  endtask

  // An activate for the older of two reads of one ID in the clock before the stop
  task automatic activate_then_stop();
    $display("tb_dmc_drop_order: activate in the clock before the stop");
    cand_rate = 0;
    allocate(port_idx_t'(1), axi_id_t'(1), bank_t'(0));
    allocate(port_idx_t'(1), axi_id_t'(1), bank_t'(1));
    allocate(port_idx_t'(0), axi_id_t'(0), bank_t'(2));
    repeat (4) @(negedge clk);
    check(queue_sched_rd_view[0].ready && !queue_sched_rd_view[1].ready,
          "setup: the second read of the ID is not waiting for the first");
    cand_by_hand = 1'b1;
    rd_cand = '0;
    rd_cand[0] = '{column: 1'b0, row: 1'b1, activate: 1'b1, bank: bank_onehot(bank_t'(0))};
    @(negedge clk);
    check(mask_last_q.activate && mask_last_q.reads[0], "setup: no activate picked for entry 0");
    rd_cand = '0;
    stopped = 1'b1;
    wait_empty("activate then stop");
    stopped = 1'b0;
    cand_by_hand = 1'b0;
  endtask

  // Random reads of few ports and IDs, with stops at random clocks
  task automatic random_round();
    int clocks;
    clocks = 5 + int'($urandom % 60);
    cand_rate = 10 + int'($urandom % 60);
    for (int n = 0; n < clocks; n++) begin
      if (chance(70)) begin
        allocate(port_idx_t'($urandom % NumTestPorts), axi_id_t'($urandom % NumTestIds),
                 bank_t'($urandom));
      end else begin
        @(negedge clk);
      end
    end
    stopped = 1'b1;
    for (int n = 0; n < 10; n++) begin
      if (chance(30)) begin
        allocate(port_idx_t'($urandom % NumTestPorts), axi_id_t'($urandom % NumTestIds),
                 bank_t'($urandom));
      end else begin
        @(negedge clk);
      end
    end
    wait_empty("random round");
    stopped = 1'b0;
  endtask

  initial begin
    passed = 0;
    failed = 0;
    cycle = 0;
    allocated = 0;
    drops = 0;
    reads_issued = 0;
    activates = 0;
    drops_behind_activate = 0;
    cand_rate = 0;
    cand_by_hand = 1'b0;
    stopped = 1'b0;
    rst_n = 1'b0;
    disp_queue_rd_valid = 1'b0;
    disp_queue_rd = '0;
    foreach (was_valid[i]) was_valid[i] = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    activate_then_stop();
    check(drops == 3, $sformatf("%0d drops after the activate, expected 3", drops));

    $display("tb_dmc_drop_order: %0d random rounds", Rounds);
    for (int round = 0; round < Rounds; round++) begin
      random_round();
      if ((round + 1) % 100 == 0) begin
        $display("tb_dmc_drop_order: round %0d, %0d drops, %0d reads, %0d checks passed",
                 round + 1, drops, reads_issued, passed);
      end
    end

    check(drops + reads_issued == allocated, $sformatf(
          "%0d reads queued, %0d left", allocated, drops + reads_issued));
    check(drops > 10 * Rounds, "too few drops");
    check(reads_issued > 3 * Rounds, "too few reads issued");
    check(drops_behind_activate > 10, "too few drops soon after an activate");
    $display("tb_dmc_drop_order: %0d reads queued, %0d dropped, %0d issued, %0d activates",
             allocated, drops, reads_issued, activates);
    $display("tb_dmc_drop_order: %0d drops in the clock after an activate", drops_behind_activate);
    $display("tb_dmc_drop_order: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_dmc_drop_order: FAIL");
    end
    $finish;
  end

  // Cycle watchdog, so that a hang ends as a failure
  initial begin
    int unsigned limit;
    if (!$value$plusargs("max_cycles=%d", limit)) limit = 400000;
    repeat (limit) @(posedge clk);
    failed++;
    $error("tb_dmc_drop_order: no end after %0d cycles", limit);
    $display("tb_dmc_drop_order: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
