// Scheduler unit testbench

module tb_dmc_sched;
  import lnd_dmc_pkg::*;

  localparam int Entries = ReadQueueDepth;
  localparam int Never = -1000000;

  // Pick-to-issue pipeline of the design, in clocks, as its note states
  localparam int PipeClocks = 3;

  // Wait after which a normal maintenance request goes ahead of queue work
  localparam int MaintLateClocks = 256;

  typedef enum int {
    Set4266,
    SetSlow,
    SetRandom
  } set_kind_e;

  // One queue entry of the stand-in
  typedef struct packed {
    logic used;
    logic queued;
    int seq;
    int alloc;
    int release_at;
    port_idx_t port;
    axi_id_t id;
    dram_loc_t loc;
    half_kind_t [1:0] halves;
    logic [Entries-1:0] dep_rd;
    logic [Entries-1:0] dep_wr;
  } tb_entry_t;

  logic clk;
  logic rst_n;
  dmc_cfg_t cfg;
  timing_t timing;
  q_view_t [Entries-1:0] rd_view;
  q_view_t [Entries-1:0] wr_view;
  logic [Entries-1:0][Entries-1:0] rd_older;
  logic [Entries-1:0][Entries-1:0] wr_older;
  logic [ReadIdxWidth:0] rd_count;
  logic [WriteIdxWidth:0] wr_count;
  logic issue_valid;
  q_issue_t issue;
  logic [NumBanks-1:0] bank_open;
  row_t [NumBanks-1:0] bank_row;
  logic maint_valid;
  mnt_req_t maint_req;
  logic maint_ack;
  logic seq_valid;
  mnt_req_t seq_req;
  logic seq_ack;
  logic hold;
  logic banks_closed;
  logic ref_done;
  logic ref_all_bank;
  logic [NumBanks-1:0] bank_pending;
  logic maint_busy;
  logic stopped;
  logic cmd_valid;
  dfi_cmd_t cmd;
  chan_event_t events;

  lnd_dmc_sched #(
      .ChannelIndex(0)
  ) u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cfg                     (cfg),
      .timing                  (timing),
      .queue_sched_rd_view     (rd_view),
      .queue_sched_wr_view     (wr_view),
      .queue_sched_rd_older    (rd_older),
      .queue_sched_wr_older    (wr_older),
      .queue_sched_rd_count    (rd_count),
      .queue_sched_wr_count    (wr_count),
      .sched_queue_issue_valid (issue_valid),
      .sched_queue_issue       (issue),
      .sched_queue_bank_open   (bank_open),
      .sched_queue_bank_row    (bank_row),
      .maint_sched_req_valid   (maint_valid),
      .maint_sched_req         (maint_req),
      .sched_maint_req_ack     (maint_ack),
      .seq_sched_req_valid     (seq_valid),
      .seq_sched_req           (seq_req),
      .sched_seq_req_ack       (seq_ack),
      .seq_sched_hold          (hold),
      .sched_seq_banks_closed  (banks_closed),
      .sched_maint_ref_done    (ref_done),
      .sched_maint_ref_all_bank(ref_all_bank),
      .sched_maint_bank_pending(bank_pending),
      .sched_maint_busy        (maint_busy),
      .dfi_stopped             (stopped),
      .sched_dfi_cmd_valid     (cmd_valid),
      .sched_dfi_cmd           (cmd),
      .sched_regs_event        (events)
  );

  int passed;
  int max_errors = 30;
  int failed;
  int cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic int between(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic int max2(int a, int b);
    return (a > b) ? a : b;
  endfunction

  function automatic int max3(int a, int b, int c);
    return max2(a, max2(b, c));
  endfunction

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= max_errors) begin
        $display("ERROR: cycle %0d: %s", cycle, what);
      end
    end
  endtask

  // Timing sets
  function automatic timing_t set_4266();
    timing_t t = '0;
    t.rcd = 10;
    t.rp_pb = 10;
    t.rp_ab = 12;
    t.ras = 23;
    t.rc = 32;
    t.rrd = 4;
    t.faw = 22;
    t.ccd = 2;
    t.ccdmw = 8;
    t.rtw = 9;
    t.wtr = 15;
    t.rtp = 4;
    t.wr_pre = 19;
    t.rfc_ab = 150;
    t.rfc_pb = 75;
    t.pbr2pbr = 48;
    t.mrw = 6;
    t.mrr = 2;
    t.xp = 4;
    t.cke = 4;
    t.sr = 8;
    t.xsr = 154;
    t.zqlat = 16;
    t.wl = 5;
    t.rl = 9;
    t.rdlat_max = 16;
    t.refi = 2083;
    t.zqcal = 534;
    t.fc = 134;
    return t;
  endfunction

  function automatic timing_t set_slow();
    timing_t t = '0;
    t.rcd = 2;
    t.rp_pb = 2;
    t.rp_ab = 3;
    t.ras = 5;
    t.rc = 7;
    t.rrd = 1;
    t.faw = 4;
    t.ccd = 2;
    t.ccdmw = 8;
    t.rtw = 4;
    t.wtr = 3;
    t.rtp = 2;
    t.wr_pre = 4;
    t.rfc_ab = 28;
    t.rfc_pb = 14;
    t.pbr2pbr = 9;
    t.mrw = 2;
    t.mrr = 2;
    t.xp = 1;
    t.cke = 1;
    t.sr = 2;
    t.xsr = 29;
    t.zqlat = 3;
    t.wl = 2;
    t.rl = 3;
    t.rdlat_max = 8;
    t.refi = 390;
    t.zqcal = 100;
    t.fc = 25;
    return t;
  endfunction

  // Every field at least 1, without the relations a real part keeps
  function automatic timing_t set_random();
    timing_t t = '0;
    t.rcd = 8'(between(1, 20));
    t.rp_pb = 8'(between(1, 20));
    t.rp_ab = 8'(between(1, 24));
    t.ras = 8'(between(1, 40));
    t.rc = 8'(between(1, 50));
    t.rrd = 8'(between(1, 10));
    t.faw = 8'(between(1, 40));
    t.ccd = 8'(between(1, 4));
    t.ccdmw = 8'(between(1, 12));
    t.rtw = 8'(between(1, 16));
    t.wtr = 8'(between(1, 20));
    t.rtp = 8'(between(1, 10));
    t.wr_pre = 8'(between(1, 30));
    t.rfc_ab = 8'(between(1, 200));
    t.rfc_pb = 8'(between(1, 100));
    t.pbr2pbr = 8'(between(1, 60));
    t.mrw = 8'(between(1, 10));
    t.mrr = 8'(between(1, 6));
    t.xp = 8'(between(1, 8));
    t.cke = 8'(between(1, 8));
    t.sr = 8'(between(1, 12));
    t.xsr = 8'(between(1, 200));
    t.zqlat = 8'(between(1, 20));
    t.wl = 8'(between(2, 8));
    t.rl = 8'(between(2, 12));
    t.rdlat_max = 8'(between(1, 16));
    t.refi = 16'(between(200, 3000));
    t.zqcal = 16'(between(1, 600));
    t.fc = 16'(between(1, 200));
    return t;
  endfunction

  set_kind_e bound_sets[3] = '{Set4266, SetSlow, SetRandom};

  // Traffic profile
  int rd_rate;
  int wr_rate;
  int partial_pct;
  int hazard_pct;
  int row_pool;
  int bank_pool;
  int col_pool;
  int id_pool;
  int port_pool;
  bit sequential;
  line_addr_t next_line;
  int ret_min;
  int ret_max;
  bit [NumPorts-1:0] port_stall;
  bit maint_on;
  int maint_pct;
  int force_pct;
  bit bound_check;
  int bound;

  // Queue stand-in
  tb_entry_t rd_e[Entries];
  tb_entry_t wr_e[Entries];
  int seq_next;

  // Return lines of the ports, held from issue until the port takes the line
  int outstanding[NumPorts];
  int ret_due[NumPorts][$];

  // Bank state and command times for the checker
  logic tb_open[NumBanks];
  row_t tb_row[NumBanks];
  int t_act[NumBanks];
  int t_pre[NumBanks];
  int t_rd[NumBanks];
  int t_wr[NumBanks];
  int t_mwr[NumBanks];
  int t_refpb[NumBanks];
  int t_act_hist[4];
  int t_col;
  logic col_bl32;
  int t_rd_any;
  int t_wr_any;
  int t_preall;
  int t_refab;
  int t_refpb_any;
  int t_mrw;
  int t_mrr;
  int t_pdx;
  int t_cke;
  int t_sre;
  int t_srx;
  int t_zqstart;
  int t_zqlatch;
  logic tb_cke_low;

  // Figures
  int cmds_seen;
  int reads_issued;
  int writes_issued;
  int bl16_writes;
  int mask_writes;
  int drops;
  int acts;
  int refreshes;
  int maint_acks;
  int seq_acks;
  int wait_max;
  int entries_done;
  int data_busy;
  int reads_by_port[NumPorts];

  // Bound in DFI clocks on the wait of an entry, from allocation to its last command
  function automatic int wait_bound(timing_t t, int age_limit);
    int pre = max3(int'(t.ras), int'(t.rtp), max2(int'(t.wr_pre), PipeClocks));
    int act = max3(
        max2(int'(t.rp_pb), int'(t.rp_ab)), max2(int'(t.rc), int'(t.rfc_pb)), PipeClocks
    ) + max3(
        int'(t.rrd), int'(t.faw), PipeClocks
    );
    int col = max2(
        int'(t.rcd), PipeClocks
    ) + max3(
        2 * int'(t.ccd), max2(int'(t.rtw), int'(t.wtr)), PipeClocks
    ) + max3(
        int'(t.ccd), int'(t.ccdmw), PipeClocks
    );
    int serve = pre + act + col + PipeClocks + 2 * PipeClocks;
    return 8 * (age_limit + 1) + 2 * Entries * serve;
  endfunction

  // Bound on the wait of a normal REF per bank that queue work keeps back: it turns late, then
  // its precharge and the refresh each wait for their rules, the masks and the pipeline
  function automatic int late_refresh_bound(timing_t t);
    int pre = max3(int'(t.ras), int'(t.rtp), max2(int'(t.wr_pre), PipeClocks));
    int refresh = max3(
        max2(int'(t.rp_pb), int'(t.rp_ab)), max2(int'(t.rfc_pb), int'(t.pbr2pbr)), PipeClocks
    );
    return MaintLateClocks + pre + refresh + 3 * PipeClocks;
  endfunction

  // Place of the next entry
  function automatic dram_loc_t random_loc();
    dram_loc_t loc;
    if (sequential) begin
      while (line_channel(
          next_line
      ) != 1'b0) begin
        next_line = next_line + 1'b1;
      end
      loc = line_loc(next_line, 1'b0);
      next_line = next_line + 1'b1;
      return loc;
    end
    loc.bank = bank_t'($urandom % bank_pool);
    loc.row  = row_t'($urandom % row_pool);
    loc.col  = line_col_t'($urandom % col_pool);
    return loc;
  endfunction

  // A location some queued entry already uses, to make hazards
  function automatic dram_loc_t hazard_loc(dram_loc_t fallback);
    int picks[$];
    for (int i = 0; i < Entries; i++) begin
      if (rd_e[i].queued) picks.push_back(i);
      if (wr_e[i].queued) picks.push_back(Entries + i);
    end
    if (picks.size() == 0) begin
      return fallback;
    end
    begin
      int k = picks[$urandom%picks.size()];
      return (k < Entries) ? rd_e[k].loc : wr_e[k-Entries].loc;
    end
  endfunction

  function automatic int free_slot(bit write);
    for (int i = 0; i < Entries; i++) begin
      if (write ? !wr_e[i].used : !rd_e[i].used) begin
        return i;
      end
    end
    return -1;
  endfunction

  function automatic int queued_count(bit write);
    int n = 0;
    for (int i = 0; i < Entries; i++) begin
      n += (write ? wr_e[i].queued : rd_e[i].queued) ? 1 : 0;
    end
    return n;
  endfunction

  // Allocate a write, with dependences on older entries of the same line
  task automatic alloc_write(dram_loc_t loc, half_kind_t [1:0] halves);
    int slot = free_slot(1'b1);
    tb_entry_t e = '0;
    if (slot < 0) return;
    e.used = 1'b1;
    e.queued = 1'b1;
    e.seq = seq_next++;
    e.alloc = cycle;
    e.port = port_idx_t'($urandom % port_pool);
    e.id = axi_id_t'($urandom % id_pool);
    e.loc = loc;
    e.halves = halves;
    for (int i = 0; i < Entries; i++) begin
      e.dep_rd[i] = rd_e[i].queued && (rd_e[i].loc == loc);
      e.dep_wr[i] = wr_e[i].queued && (wr_e[i].loc == loc);
    end
    wr_e[slot] = e;
  endtask

  // Return lines a port holds: its queued reads and the issued ones whose line it has not taken
  function automatic int lines_held(port_idx_t port);
    int held = outstanding[port];
    for (int i = 0; i < Entries; i++) begin
      held += int'(rd_e[i].queued && rd_e[i].port == port);
    end
    return held;
  endfunction

  // Allocate a read only with a return line free for it, as the dispatcher reserves one
  task automatic alloc_read(dram_loc_t loc, port_idx_t port, axi_id_t id);
    int slot = free_slot(1'b0);
    tb_entry_t e = '0;
    if (slot < 0 || lines_held(port) >= ReturnSlots) return;
    e.used = 1'b1;
    e.queued = 1'b1;
    e.seq = seq_next++;
    e.alloc = cycle;
    e.port = port;
    e.id = id;
    e.loc = loc;
    for (int i = 0; i < Entries; i++) begin
      e.dep_rd[i] = rd_e[i].queued && (rd_e[i].port == port) && (rd_e[i].id == id);
      e.dep_wr[i] = wr_e[i].queued && (wr_e[i].loc == loc);
    end
    rd_e[slot] = e;
  endtask

  function automatic half_kind_t [1:0] random_halves();
    half_kind_t [1:0] h;
    if (!chance(partial_pct)) begin
      return {HalfFull, HalfFull};
    end
    do begin
      h[0] = half_kind_t'($urandom % 3);
      h[1] = half_kind_t'($urandom % 3);
    end while (h[0] == HalfFull && h[1] == HalfFull);
    return h;
  endfunction

  // New entries of this cycle, the write first as the queue orders them
  task automatic allocate();
    if (chance(wr_rate)) begin
      dram_loc_t loc = random_loc();
      if (chance(hazard_pct)) loc = hazard_loc(loc);
      alloc_write(loc, random_halves());
    end
    if (chance(rd_rate)) begin
      dram_loc_t loc = random_loc();
      if (chance(hazard_pct)) loc = hazard_loc(loc);
      alloc_read(loc, port_idx_t'($urandom % port_pool), axi_id_t'($urandom % id_pool));
    end
  endtask

  // Spacing of one rule
  task automatic rule(int last, int need, string name);
    check(cycle - last >= need, $sformatf(
          "%s broken: %0d clocks, needs %0d (%s)", name, cycle - last, need, cmd.kind.name()));
  endtask

  // Independent timing and legality checker
  task automatic check_command();
    int b = int'(cmd.bank);
    int other_act = Never;
    int last_pre = Never;
    bit all_idle = 1'b1;
    for (int i = 0; i < NumBanks; i++) begin
      all_idle &= !tb_open[i];
      last_pre = max2(last_pre, t_pre[i]);
      if (i != b) other_act = max3(other_act, t_act[i], t_refpb[i]);
    end
    cmds_seen++;
    if (cmd.kind == CmdDrop) begin
      return;
    end
    check(!tb_cke_low || seq_ack, $sformatf("%s while CKE is low", cmd.kind.name()));
    rule(t_refab, int'(timing.rfc_ab), "RFC_AB");
    rule(t_mrw, int'(timing.mrw), "MRW");
    rule(t_mrr, int'(timing.mrr), "MRR");
    rule(t_pdx, int'(timing.xp), "XP");
    rule(t_srx, int'(timing.xsr), "XSR");
    rule(t_zqlatch, int'(timing.zqlat), "ZQLAT");
    case (cmd.kind)
      CmdAct: begin
        check(!tb_open[b], "ACT to an open bank");
        rule(t_act[b], int'(timing.rc), "RC");
        rule(t_pre[b], int'(timing.rp_pb), "RP_PB");
        rule(t_preall, int'(timing.rp_ab), "RP_AB");
        rule(other_act, int'(timing.rrd), "RRD");
        rule(t_act_hist[3], int'(timing.faw), "FAW");
        rule(t_refpb[b], int'(timing.rfc_pb), "RFC_PB");
        tb_open[b] = 1'b1;
        tb_row[b]  = cmd.row;
        t_act[b]   = cycle;
        for (int k = 3; k > 0; k--) begin
          t_act_hist[k] = t_act_hist[k-1];
        end
        t_act_hist[0] = cycle;
        acts++;
      end
      CmdRd, CmdWr, CmdMwr: begin
        check(tb_open[b] && tb_row[b] == cmd.row, "column command to a closed bank or other row");
        rule(t_act[b], int'(timing.rcd), "RCD");
        rule(t_col, col_bl32 ? 2 * int'(timing.ccd) : int'(timing.ccd), "CCD");
        if (cmd.kind == CmdRd) begin
          rule(t_wr_any, int'(timing.wtr), "WTR");
          t_rd[b]  = cycle;
          t_rd_any = cycle;
          data_busy += 4;
        end else begin
          rule(t_rd_any, int'(timing.rtw), "RTW");
          if (cmd.kind == CmdMwr) begin
            rule(t_mwr[b], int'(timing.ccdmw), "CCDMW");
            t_mwr[b] = cycle;
          end
          t_wr[b]  = cycle;
          t_wr_any = cycle;
          data_busy += cmd.bl32 ? 4 : 2;
        end
        check(cmd.kind != CmdMwr || !cmd.bl32, "MASK WRITE as BL32");
        t_col = cycle;
        col_bl32 = cmd.bl32;
      end
      CmdPre, CmdPreAll: begin
        for (int i = 0; i < NumBanks; i++) begin
          if (cmd.kind == CmdPreAll || i == b) begin
            rule(t_act[i], int'(timing.ras), "RAS");
            rule(t_rd[i], int'(timing.rtp), "RTP");
            rule(t_wr[i], int'(timing.wr_pre), "WR_PRE");
            tb_open[i] = 1'b0;
          end
        end
        if (cmd.kind == CmdPre) t_pre[b] = cycle;
        else t_preall = cycle;
      end
      CmdRefPb: begin
        check(!tb_open[b], "REF per bank to an open bank");
        rule(t_pre[b], int'(timing.rp_pb), "RP_PB");
        rule(t_preall, int'(timing.rp_ab), "RP_AB");
        rule(t_refpb_any, int'(timing.pbr2pbr), "PBR2PBR");
        t_refpb[b]  = cycle;
        t_refpb_any = cycle;
        refreshes++;
      end
      CmdRefAb: begin
        check(all_idle, "REF all banks with a bank open");
        rule(t_preall, int'(timing.rp_ab), "RP_AB");
        t_refab = cycle;
        refreshes++;
      end
      CmdMrw: begin
        check(all_idle, "MRW with a bank open");
        rule(last_pre, int'(timing.rp_pb), "RP_PB");
        rule(t_preall, int'(timing.rp_ab), "RP_AB");
        t_mrw = cycle;
      end
      CmdMrr: begin
        rule(t_wr_any, int'(timing.wtr), "WTR");
        t_mrr = cycle;
      end
      CmdZqStart: begin
        check(all_idle, "ZQCAL START with a bank open");
        rule(last_pre, int'(timing.rp_pb), "RP_PB");
        rule(t_preall, int'(timing.rp_ab), "RP_AB");
        t_zqstart = cycle;
      end
      CmdZqLatch: begin
        check(all_idle, "ZQCAL LATCH with a bank open");
        rule(last_pre, int'(timing.rp_pb), "RP_PB");
        rule(t_preall, int'(timing.rp_ab), "RP_AB");
        rule(t_zqstart, int'(timing.zqcal), "ZQCAL");
        t_zqlatch = cycle;
      end
      CmdSre: begin
        check(all_idle, "SRE with a bank open");
        rule(last_pre, int'(timing.rp_pb), "RP_PB");
        rule(t_preall, int'(timing.rp_ab), "RP_AB");
        t_sre = cycle;
      end
      CmdSrx: begin
        rule(t_sre, int'(timing.sr), "SR");
        t_srx = cycle;
      end
      CmdPde: begin
        rule(t_cke, int'(timing.cke), "CKE");
        t_cke = cycle;
        tb_cke_low = 1'b1;
      end
      CmdPdx: begin
        rule(t_cke, int'(timing.cke), "CKE");
        rule(t_sre, int'(timing.sr), "SR");
        t_cke = cycle;
        t_pdx = cycle;
        tb_cke_low = 1'b0;
      end
      default: check(1'b0, $sformatf("unexpected command %s", cmd.kind.name()));
    endcase
  endtask

  // An issue report against the entry it names
  task automatic check_report();
    int i = int'(issue.index);
    check(cmd_valid, "issue report without a command");
    if (!issue.write) begin
      tb_entry_t e = rd_e[i];
      check(e.queued, "report of a read that is not queued");
      check(issue.last, "read report without last");
      check(cmd.kind inside {CmdRd, CmdDrop}, "read entry sent as another command");
      check(
          cmd.bank == e.loc.bank && cmd.row == e.loc.row && cmd.col == e.loc.col &&
                cmd.port == e.port && cmd.id == e.id,
          "read command fields differ from the entry");
      if (cmd.kind == CmdRd) begin
        check(e.dep_rd == '0 && e.dep_wr == '0, "read issued before its hazard cleared");
        check(!stopped, "read issued on a stopped channel");
        reads_issued++;
        reads_by_port[e.port]++;
      end else begin
        drops++;
      end
      for (int j = 0; j < Entries; j++) begin
        check(
            !(rd_e[j].queued && rd_e[j].port == e.port && rd_e[j].id == e.id &&
                rd_e[j].seq < e.seq),
            "read passed an older read of its port and ID");
      end
      outstanding[e.port]++;
      check(outstanding[e.port] <= ReturnSlots, "read without a free return slot");
      ret_due[e.port].push_back(cycle + between(ret_min, ret_max));
      finish_entry(1'b0, i);
    end else begin
      tb_entry_t e = wr_e[i];
      int h = int'(issue.half);
      check(e.queued, "report of a write that is not queued");
      check(e.dep_rd == '0 && e.dep_wr == '0, "write issued before its hazard cleared");
      check(cmd.kind inside {CmdWr, CmdMwr}, "write entry sent as another command");
      check(
          cmd.bank == e.loc.bank && cmd.row == e.loc.row && cmd.col == e.loc.col &&
                cmd.wdb_index == issue.index,
          "write command fields differ from the entry");
      check(cmd.last == issue.last && cmd.half == issue.half, "command and report disagree");
      writes_issued++;
      if (cmd.bl32) begin
        check(e.halves == {HalfFull, HalfFull} && cmd.kind == CmdWr,
              "WR BL32 for a line that is not fully strobed");
        e.halves = {HalfNone, HalfNone};
      end else if (e.halves == {HalfNone, HalfNone}) begin
        check(cmd.kind == CmdMwr, "line without strobes sent other than as a masked write");
      end else begin
        check(e.halves != {HalfFull, HalfFull}, "full line sent by halves");
        check(e.halves[h] != HalfNone, "half without strobes sent");
        check((e.halves[h] == HalfFull) == (cmd.kind == CmdWr),
              "half sent with the wrong write command");
        bl16_writes += int'(cmd.kind == CmdWr);
        mask_writes += int'(cmd.kind == CmdMwr);
        e.halves[h] = HalfNone;
      end
      check(issue.last == (e.halves == {HalfNone, HalfNone}), "last flag wrong");
      wr_e[i] = e;
      if (issue.last) begin
        finish_entry(1'b1, i);
      end
    end
  endtask

  task automatic finish_entry(bit write, int i);
    int waited = cycle - (write ? wr_e[i].alloc : rd_e[i].alloc);
    wait_max = max2(wait_max, waited);
    entries_done++;
    if (bound_check) begin
      check(waited <= bound, $sformatf("entry waited %0d clocks, bound %0d", waited, bound));
    end
    for (int j = 0; j < Entries; j++) begin
      if (write) begin
        rd_e[j].dep_wr[i] = 1'b0;
        wr_e[j].dep_wr[i] = 1'b0;
      end else begin
        rd_e[j].dep_rd[i] = 1'b0;
        wr_e[j].dep_rd[i] = 1'b0;
      end
    end
    if (write) begin
      wr_e[i].queued = 1'b0;
      wr_e[i].release_at = cycle + between(WriteQueueDepth / 8, 12);
    end else begin
      rd_e[i] = '0;
    end
  endtask

  // Maintenance stand-in
  int maint_wait;
  int acts_at_maint_ack;

  task automatic drive_maint();
    if (maint_valid) begin
      maint_wait++;
      if (maint_ack) begin
        maint_acks++;
        acts_at_maint_ack = acts;
        check(cmd_valid && cmd.kind == maint_req.kind, "maintenance ack without its command");
        check(maint_req.kind != CmdRefPb || cmd.bank == maint_req.bank,
              "REF per bank to another bank");
        maint_valid <= 1'b0;
        maint_wait = 0;
      end
    end else if (maint_on && chance(maint_pct)) begin
      mnt_req_t r = '0;
      case ($urandom % 8)
        0, 1, 2, 3: r.kind = CmdRefPb;
        4: r.kind = CmdRefAb;
        5: r.kind = CmdMrr;
        6: r.kind = CmdMrw;
        default: r.kind = chance(50) ? CmdZqStart : CmdZqLatch;
      endcase
      r.bank = bank_t'($urandom);
      r.ma = mr_addr_t'($urandom);
      r.op = mr_data_t'($urandom);
      r.force_issue = chance(force_pct);
      maint_req   <= r;
      maint_valid <= 1'b1;
    end
  endtask

  // View of the stand-in, registered as the queue registers it
  task automatic drive_view();
    q_view_t [Entries-1:0] rv;
    q_view_t [Entries-1:0] wv;
    logic [Entries-1:0][Entries-1:0] ro;
    logic [Entries-1:0][Entries-1:0] wo;
    logic [Entries-1:0] urgent = '0;
    for (int i = 0; i < Entries; i++) begin
      if (rd_e[i].queued) urgent |= rd_e[i].dep_wr;
    end
    for (int i = 0; i < Entries; i++) begin
      tb_entry_t r = rd_e[i];
      tb_entry_t w = wr_e[i];
      rv[i] = '0;
      wv[i] = '0;
      rv[i].valid = r.queued;
      rv[i].ready = r.queued && r.dep_rd == '0 && r.dep_wr == '0;
      rv[i].row_hit = r.queued && bank_open[r.loc.bank] && bank_row[r.loc.bank] == r.loc.row;
      rv[i].aged = r.queued && cfg.age_limit != '0 && (cycle - r.alloc) / 8 >= int'(cfg.age_limit);
      rv[i].port = r.port;
      rv[i].id = r.id;
      rv[i].loc = r.loc;
      wv[i].valid = w.queued;
      wv[i].ready = w.queued && w.dep_rd == '0 && w.dep_wr == '0;
      wv[i].row_hit = w.queued && bank_open[w.loc.bank] && bank_row[w.loc.bank] == w.loc.row;
      wv[i].aged = w.queued && cfg.age_limit != '0 && (cycle - w.alloc) / 8 >= int'(cfg.age_limit);
      wv[i].urgent = w.queued && urgent[i];
      wv[i].port = w.port;
      wv[i].id = w.id;
      wv[i].loc = w.loc;
      wv[i].halves = w.queued ? w.halves : '0;
      for (int j = 0; j < Entries; j++) begin
        ro[i][j] = rd_e[j].queued && rd_e[j].seq < r.seq;
        wo[i][j] = wr_e[j].queued && wr_e[j].seq < w.seq;
      end
    end
    rd_view  <= rv;
    wr_view  <= wv;
    rd_older <= ro;
    wr_older <= wo;
    rd_count <= (ReadIdxWidth + 1)'(queued_count(1'b0));
    wr_count <= (WriteIdxWidth + 1)'(queued_count(1'b1));
  endtask

  // Return lines are taken in order, one a clock per port
  task automatic drive_slots();
    for (int p = 0; p < NumPorts; p++) begin
      if (!port_stall[p] && ret_due[p].size() != 0 && ret_due[p][0] <= cycle) begin
        void'(ret_due[p].pop_front());
        outstanding[p]--;
      end
    end
  endtask

  bit traffic_on;
  string trace[$];

  // One clock of the environment
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if (cmd_valid) begin
        trace.push_back(
            $sformatf(
            "%0d %s b%0d seqack %b mack %b", cycle, cmd.kind.name(), cmd.bank, seq_ack, maint_ack));
        if (trace.size() > 12) void'(trace.pop_front());
        check_command();
        check(
            events.read == (cmd.kind == CmdRd) && events.activate == (cmd.kind == CmdAct) &&
                  events.write == (cmd.kind inside {CmdWr, CmdMwr}) &&
                  events.refresh == (cmd.kind inside {CmdRefAb, CmdRefPb}),
            "event pulses wrong");
        check(ref_done == (cmd.kind inside {CmdRefAb, CmdRefPb}), "refresh done pulse wrong");
        check(!ref_done || ref_all_bank == (cmd.kind == CmdRefAb), "refresh kind wrong");
      end else begin
        check(!issue_valid && !seq_ack && !maint_ack && events == '0, "pulse without a command");
      end
      if (issue_valid) begin
        check_report();
      end
      check(!(seq_ack && maint_ack), "two acks in one clock");
      check(!seq_ack || (seq_valid && cmd.kind == seq_req.kind),
            "sequencer ack without its command");
      if (seq_ack) seq_acks++;
      check(!(hold && cmd_valid && !seq_ack) || $past(hold, 2) == 1'b0,
            "queue work, maintenance or idle close while held");
      for (int i = 0; i < Entries; i++) begin
        if (!wr_e[i].queued && wr_e[i].used && cycle >= wr_e[i].release_at) begin
          wr_e[i] = '0;
        end
      end
      drive_maint();
      drive_slots();
      if (traffic_on) begin
        allocate();
      end
      drive_view();
    end
  end

  // Clear the environment and reset the design with a timing set
  task automatic start(timing_t t, int age_limit);
    start_with(t, age_limit, 1'b0, '0, 1'b1);
  endtask

  // The same, with a maintenance request already raised when reset ends, and the power-down
  // exit left to the caller if asked
  task automatic start_with(timing_t t, int age_limit, bit waiting, mnt_req_t request, bit wake);
    rst_n = 1'b0;
    timing = t;
    cfg = '0;
    cfg.wr_high_mark = 6'd20;
    cfg.wr_low_mark = 6'd6;
    cfg.wr_batch_budget = 10'd200;
    cfg.age_limit = 10'(age_limit);
    cfg.page_idle = 10'd0;
    maint_valid = waiting;
    maint_req = request;
    seq_valid = 1'b0;
    seq_req = '0;
    hold = 1'b0;
    stopped = 1'b0;
    rd_view = '0;
    wr_view = '0;
    rd_older = '0;
    wr_older = '0;
    rd_count = '0;
    wr_count = '0;
    traffic_on = 1'b0;
    maint_on = 1'b0;
    bound_check = 1'b0;
    port_stall = '0;
    sequential = 1'b0;
    for (int i = 0; i < Entries; i++) begin
      rd_e[i] = '0;
      wr_e[i] = '0;
    end
    for (int p = 0; p < NumPorts; p++) begin
      outstanding[p] = 0;
      ret_due[p].delete();
    end
    for (int b = 0; b < NumBanks; b++) begin
      tb_open[b] = 1'b0;
      t_act[b] = Never;
      t_pre[b] = Never;
      t_rd[b] = Never;
      t_wr[b] = Never;
      t_mwr[b] = Never;
      t_refpb[b] = Never;
    end
    t_act_hist = '{Never, Never, Never, Never};
    t_col = Never;
    t_rd_any = Never;
    t_wr_any = Never;
    t_preall = Never;
    t_refab = Never;
    t_refpb_any = Never;
    t_mrw = Never;
    t_mrr = Never;
    t_pdx = Never;
    t_cke = Never;
    t_sre = Never;
    t_srx = Never;
    t_zqstart = Never;
    t_zqlatch = Never;
    tb_cke_low = 1'b1;
    repeat (4) @(posedge clk);
    #0.5 rst_n = 1'b1;
    repeat (2) @(posedge clk);
    if (wake) begin
      seq_command(CmdPdx, '0);
    end
  endtask

  // One sequencer request, held until its ack
  task automatic seq_command(cmd_kind_t kind, bank_t bank);
    int waited = 0;
    @(posedge clk);
    seq_req   <= '{kind: kind, bank: bank, ma: 6'd13, op: 8'h40, force_issue: 1'b0};
    seq_valid <= 1'b1;
    do begin
      @(posedge clk);
      waited++;
    end while (!seq_ack && waited < 2000);
    check(seq_ack, $sformatf("sequencer %s never acknowledged", kind.name()));
    seq_valid <= 1'b0;
  endtask

  function automatic bit queues_empty();
    return queued_count(1'b0) == 0 && queued_count(1'b1) == 0;
  endfunction

  // Entries left and the bank state, for a failed drain
  task automatic dump_state();
    $display("tb_dmc_sched: timing %p", timing);
    foreach (trace[k]) $display("  %s", trace[k]);
    $display(
        "tb_dmc_sched: design maint ok %b kind %s final %b, chan %b, banks %p, cke low %b, masks %b %b",
        u_dut.maint_ok, u_dut.maint_kind.name(), u_dut.maint_final, u_dut.chan_ready,
        u_dut.bank_ready, u_dut.cke_low_q, u_dut.mask_last_q.valid, u_dut.mask_prev_q.valid);
    $display("tb_dmc_sched: banks open %b, maintenance valid %b kind %s, stall %b, outstanding %p",
             bank_open, maint_valid, maint_req.kind.name(), port_stall, outstanding);
    for (int i = 0; i < Entries; i++) begin
      if (rd_e[i].queued) begin
        $display("  read %0d: bank %0d row %0h ready %b hit %b port %0d", i, rd_e[i].loc.bank,
                 rd_e[i].loc.row, rd_view[i].ready, rd_view[i].row_hit, rd_e[i].port);
      end
      if (wr_e[i].queued) begin
        $display("  write %0d: bank %0d row %0h ready %b hit %b halves %p", i, wr_e[i].loc.bank,
                 wr_e[i].loc.row, wr_view[i].ready, wr_view[i].row_hit, wr_e[i].halves);
      end
    end
  endtask

  task automatic drain(int limit);
    int waited = 0;
    traffic_on = 1'b0;
    while (!queues_empty() && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(queues_empty(), $sformatf("queues not drained in %0d clocks", limit));
    if (!queues_empty()) begin
      dump_state();
    end
    repeat (20) @(posedge clk);
  endtask

  task automatic profile(int rd, int wr, int partial, int hazard, int rows, int banks, int cols);
    rd_rate = rd;
    wr_rate = wr;
    partial_pct = partial;
    hazard_pct = hazard;
    row_pool = rows;
    bank_pool = banks;
    col_pool = cols;
    id_pool = 4;
    port_pool = NumPorts;
    ret_min = 20;
    ret_max = 40;
  endtask

  task automatic run_traffic(int clocks);
    traffic_on = 1'b1;
    repeat (clocks) @(posedge clk);
    traffic_on = 1'b0;
  endtask

  function automatic real percent(int part, int whole);
    return (whole == 0) ? 0.0 : 100.0 * real'(part) / real'(whole);
  endfunction

  // Data-bus use over a stretch of steady traffic
  task automatic measure(string what, int clocks);
    int start_busy;
    run_traffic(500);
    start_busy = data_busy;
    run_traffic(clocks);
    $display("tb_dmc_sched: %s: data bus %0.1f%% of peak", what, percent(data_busy - start_busy,
                                                                         clocks));
  endtask

  // Urgent write below the low watermark while reads are always ready
  task automatic urgent_write_test();
    int issued_at;
    int waited;
    dram_loc_t target;
    start(set_4266(), 0);
    cfg.wr_high_mark = 6'd24;
    cfg.wr_low_mark  = 6'd8;
    profile(100, 0, 0, 0, 64, 8, 32);
    run_traffic(400);
    traffic_on = 1'b1;
    target = '{bank: 3'd5, row: 17'h155, col: 5'd7};
    @(posedge clk);
    alloc_write(target, {HalfFull, HalfFull});
    alloc_write(random_loc(), {HalfFull, HalfFull});
    rd_rate = 0;
    do begin
      @(posedge clk);
    end while (free_slot(
        1'b0
    ) < 0 || lines_held(
        2'd1
    ) >= ReturnSlots);
    alloc_read(target, 2'd1, 6'd9);
    begin
      bit queued = 1'b0;
      for (int i = 0; i < Entries; i++) begin
        queued |= rd_e[i].queued && rd_e[i].loc == target && rd_e[i].port == 2'd1;
      end
      check(queued, "read of the urgent write's line not queued");
    end
    rd_rate = 100;
    check(queued_count(1'b1) == 2 && wr_count <= cfg.wr_low_mark, "writes not below the watermark");
    issued_at = cycle;
    waited = 0;
    while (waited < 2000) begin
      bit pending = 1'b0;
      for (int i = 0; i < Entries; i++) begin
        pending |= wr_e[i].queued && wr_e[i].loc == target;
      end
      if (!pending) break;
      @(posedge clk);
      waited++;
    end
    check(waited < 2000, "urgent write never issued under saturated reads");
    check(waited <= wait_bound(timing, 0) / (2 * Entries), $sformatf(
          "urgent write waited %0d clocks", waited));
    $display("tb_dmc_sched: urgent write below the watermark issued after %0d clocks", waited);
    traffic_on = 1'b0;
    drain(20000);
    check(issued_at > 0, "urgent write test did not run");
  endtask

  initial begin
    int seed;
    passed = 0;
    failed = 0;
    cycle  = 0;
    rst_n  = 1'b0;
    void'($value$plusargs("max_errors=%d", max_errors));
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end

    // Random traffic at the 4266 set with maintenance
    $display("tb_dmc_sched: random traffic at the 4266 set with maintenance");
    start(set_4266(), 32);
    profile(40, 25, 30, 10, 8, 8, 32);
    maint_on  = 1'b1;
    maint_pct = 2;
    force_pct = 30;
    run_traffic(15000);
    maint_on = 1'b0;
    drain(20000);

    // Slow set
    $display("tb_dmc_sched: random traffic at the slow set with maintenance");
    start(set_slow(), 32);
    profile(40, 25, 30, 10, 8, 8, 32);
    maint_on  = 1'b1;
    maint_pct = 2;
    force_pct = 30;
    run_traffic(10000);
    maint_on = 1'b0;
    drain(20000);

    // Random sets
    for (int round = 0; round < 4; round++) begin
      $display("tb_dmc_sched: random timing set %0d", round);
      start(set_random(), 24);
      profile(35, 25, 40, 15, 6, 8, 16);
      maint_on  = 1'b1;
      maint_pct = 3;
      force_pct = 50;
      run_traffic(5000);
      maint_on = 1'b0;
      drain(40000);
    end

    // Longest wait against the bound
    foreach (bound_sets[k]) begin
      $display("tb_dmc_sched: longest wait against the bound, timing set %0d of 3", k + 1);
      start(
          bound_sets[k] == Set4266 ? set_4266() : bound_sets[k] == SetSlow ? set_slow() :
                set_random(),
          8);
      profile(60, 40, 30, 10, 16, 8, 32);
      bound = wait_bound(timing, 8);
      bound_check = 1'b1;
      wait_max = 0;
      run_traffic(12000);
      drain(bound);
      $display("tb_dmc_sched: longest wait %0d clocks, bound %0d", wait_max, bound);
      bound_check = 1'b0;
    end

    // Urgent writes force their direction
    $display("tb_dmc_sched: urgent write under saturated reads");
    urgent_write_test();

    // Back-to-back row hits and activates
    $display("tb_dmc_sched: back-to-back row hits and activates");
    start(set_4266(), 64);
    profile(100, 0, 0, 0, 1, 1, 32);
    run_traffic(3000);
    drain(10000);
    profile(100, 0, 0, 0, 4096, 8, 32);
    run_traffic(3000);
    drain(10000);
    start(set_slow(), 64);
    profile(100, 30, 50, 0, 4096, 8, 32);
    run_traffic(3000);
    drain(10000);

    // Partial writes
    $display("tb_dmc_sched: partial writes by halves");
    start(set_4266(), 64);
    profile(10, 80, 90, 5, 4, 8, 32);
    run_traffic(6000);
    drain(20000);
    check(bl16_writes > 100 && mask_writes > 100, "too few partial halves");

    // Figures
    start(set_4266(), 0);
    profile(100, 0, 0, 0, 0, 0, 0);
    sequential = 1'b1;
    next_line = '0;
    ret_min = 20;
    ret_max = 30;
    measure("sequential row-hit reads at the 4266 set", 8000);
    drain(20000);
    start(set_4266(), 0);
    profile(100, 0, 0, 0, 65536, 8, 32);
    ret_min = 20;
    ret_max = 30;
    measure("uniform random reads at the 4266 set", 8000);
    drain(20000);
    start(set_slow(), 0);
    profile(100, 0, 0, 0, 65536, 8, 32);
    measure("uniform random reads at the slow set", 8000);
    drain(20000);
    start(set_4266(), 64);
    profile(67, 33, 0, 0, 65536, 8, 32);
    ret_min = 20;
    ret_max = 30;
    measure("random reads and full-line writes two to one at the 4266 set", 8000);
    drain(20000);

    // Stalled port
    $display("tb_dmc_sched: a port that takes no read data stalls only its own reads");
    stall_test();

    // Stopped channel
    $display("tb_dmc_sched: stopped channel drops reads and keeps writes");
    stopped_test();

    // Sequencer requests, hold and power-down
    $display("tb_dmc_sched: sequencer requests, hold and power-down");
    sequencer_test();

    // Maintenance requests raised while held
    $display("tb_dmc_sched: maintenance requests wait while the channel is held");
    held_maint_test();

    // Commands that need every bank idle, right after the precharges
    $display("tb_dmc_sched: MRW, ZQCAL and SRE wait for the precharge times");
    precharge_wait_test();

    // Normal maintenance request waiting from reset
    $display("tb_dmc_sched: a normal maintenance request raised at reset waits behind queue work");
    waiting_maint_test();

    // Normal refresh under row hits that never stop
    $display("tb_dmc_sched: a late normal refresh goes ahead of endless row hits to its bank");
    late_maint_test();

    // Idle close
    $display("tb_dmc_sched: idle pages close");
    start(set_4266(), 0);
    cfg.page_idle = 10'd30;
    profile(50, 20, 0, 0, 4, 8, 32);
    run_traffic(2000);
    drain(20000);
    repeat (100) @(posedge clk);
    check(bank_open == '0 && banks_closed, "banks still open after the idle time");

    check(cmds_seen > 50000, "too few commands");
    check(drops > 20, "too few drops");
    check(maint_acks > 100, "too few maintenance requests");
    $display("tb_dmc_sched: %0d commands, %0d reads, %0d writes (%0d WR BL16, %0d MWR)", cmds_seen,
             reads_issued, writes_issued, bl16_writes, mask_writes);
    $display("tb_dmc_sched: %0d activates, %0d refreshes, %0d drops, %0d maintenance acks", acts,
             refreshes, drops, maint_acks);
    $display("tb_dmc_sched: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_dmc_sched: FAIL");
    end
    $finish;
  end


  // Port 0 keeps its return lines while the other ports and the writes go on. Its queued reads
  // still issue, so the writes and reads that wait on them go on too.
  task automatic stall_test();
    int reads_before  [NumPorts];
    int writes_before;
    start(set_4266(), 64);
    profile(60, 10, 0, 30, 8, 8, 32);
    port_stall = 4'b0001;
    run_traffic(1000);
    reads_before  = reads_by_port;
    writes_before = writes_issued;
    run_traffic(4000);
    check(reads_by_port[0] == reads_before[0], "stalled port got reads beyond its lines");
    check(outstanding[0] == ReturnSlots, $sformatf(
          "stalled port holds %0d return lines", outstanding[0]));
    begin
      int others = 0;
      for (int p = 1; p < NumPorts; p++) begin
        others += reads_by_port[p] - reads_before[p];
        check(reads_by_port[p] - reads_before[p] > 40, $sformatf("port %0d stalled with port 0", p
              ));
      end
      check(others + writes_issued - writes_before > 500,
            "channel slowed down by the stalled port");
      $display(
          "tb_dmc_sched: with port 0 stalled, %0d reads of other ports and %0d writes in 4000 clocks",
          others, writes_issued - writes_before);
    end
    drain(20000);
    port_stall = '0;
    repeat (100) @(posedge clk);
  endtask

  // Reads are answered in port and ID order while writes wait for recovery
  task automatic stopped_test();
    int drops_before;
    start(set_4266(), 0);
    profile(60, 40, 30, 20, 8, 8, 32);
    id_pool = 2;
    run_traffic(300);
    traffic_on = 1'b0;
    @(posedge clk);
    stopped <= 1'b1;
    drops_before = drops;
    traffic_on   = 1'b1;
    run_traffic(1000);
    repeat (400) @(posedge clk);
    check(queued_count(1'b0) == 0, "reads left on a stopped channel");
    check(queued_count(1'b1) > 0, "no write waited on the stopped channel");
    check(drops > drops_before, "no read dropped");
    @(posedge clk);
    stopped <= 1'b0;
    drain(20000);
  endtask

  // Hold, the sequencer's commands and power-down with work waiting
  task automatic sequencer_test();
    int issued_before;
    start(set_4266(), 0);
    profile(40, 20, 0, 0, 8, 8, 32);
    run_traffic(500);
    @(posedge clk);
    hold <= 1'b1;
    repeat (4) @(posedge clk);
    issued_before = reads_issued + writes_issued;
    traffic_on = 1'b1;
    repeat (200) @(posedge clk);
    check(reads_issued + writes_issued == issued_before, "queue work issued while held");
    seq_command(CmdPre, 3'd1);
    seq_command(CmdPreAll, '0);
    repeat (4) @(posedge clk);
    check(banks_closed, "banks open after PRE all");
    seq_command(CmdRefAb, '0);
    seq_command(CmdMrw, '0);
    seq_command(CmdMrr, '0);
    seq_command(CmdZqStart, '0);
    seq_command(CmdZqLatch, '0);
    seq_command(CmdRefPb, 3'd2);
    seq_command(CmdPde, '0);
    repeat (50) @(posedge clk);
    seq_command(CmdPdx, '0);
    seq_command(CmdSre, '0);
    seq_command(CmdPde, '0);
    hold <= 1'b0;
    repeat (100) @(posedge clk);
    check(reads_issued + writes_issued == issued_before, "queue work issued while CKE is low");
    seq_command(CmdPdx, '0);
    seq_command(CmdSrx, '0);
    traffic_on = 1'b0;
    drain(20000);
    check(reads_issued + writes_issued > issued_before, "queue work did not resume");
  endtask

  // One maintenance request of each kind, forced or not, raised while the channel is held with
  // pages open. Nothing but sequencer commands may go until the hold falls.
  task automatic held_maint_test();
    cmd_kind_t kinds[7] = '{CmdRefPb, CmdRefAb, CmdMrr, CmdMrw, CmdZqStart, CmdZqLatch, CmdRefPb};
    foreach (kinds[k]) begin
      int acks_before;
      int waited;
      start(set_4266(), 0);
      profile(60, 20, 0, 0, 8, 8, 32);
      run_traffic(300);
      @(posedge clk);
      hold <= 1'b1;
      repeat (2) @(posedge clk);
      acks_before = maint_acks;
      maint_req   <= '{kind: kinds[k], bank: 3'(k), ma: 6'd4, op: '0, force_issue: k[0]};
      maint_valid <= 1'b1;
      repeat (300) @(posedge clk);
      check(maint_acks == acks_before, $sformatf("%s request served while held", kinds[k].name()));
      seq_command(CmdMrr, '0);
      check(maint_acks == acks_before, $sformatf(
            "%s request served with a sequencer command while held", kinds[k].name()));
      @(posedge clk);
      hold <= 1'b0;
      waited = 0;
      while (maint_acks == acks_before && waited < 2000) begin
        @(posedge clk);
        waited++;
      end
      check(maint_acks > acks_before, $sformatf(
            "%s request not served after the hold fell", kinds[k].name()));
      traffic_on = 1'b0;
      drain(20000);
    end
  endtask

  // Sequencer and maintenance commands that need every bank idle, each straight after the
  // precharge of open pages, at a set whose precharge times are long
  task automatic precharge_wait_test();
    timing_t slow_pre;
    cmd_kind_t kinds[4] = '{CmdMrw, CmdZqStart, CmdZqLatch, CmdSre};
    slow_pre = set_4266();
    slow_pre.rp_ab = 8'd24;
    slow_pre.rp_pb = 8'd20;
    foreach (kinds[k]) begin
      // From the sequencer, after PRE all banks
      start(slow_pre, 0);
      profile(100, 0, 0, 0, 8, 8, 32);
      run_traffic(200);
      traffic_on = 1'b0;
      drain(20000);
      @(posedge clk);
      hold <= 1'b1;
      repeat (4) @(posedge clk);
      check(bank_open != '0, "no page open before the precharge");
      seq_command(CmdPreAll, '0);
      seq_command(kinds[k], '0);
      if (kinds[k] == CmdSre) begin
        seq_command(CmdPde, '0);
        repeat (int'(slow_pre.sr)) @(posedge clk);
        seq_command(CmdPdx, '0);
        seq_command(CmdSrx, '0);
      end
      @(posedge clk);
      hold <= 1'b0;

      // From the maintenance unit, which closes the pages itself
      if (kinds[k] != CmdSre) begin
        int waited = 0;
        int acks_before = maint_acks;
        run_traffic(200);
        traffic_on = 1'b0;
        drain(20000);
        check(bank_open != '0, "no page open before the maintenance request");
        maint_req   <= '{kind: kinds[k], bank: '0, ma: 6'd13, op: '0, force_issue: 1'b1};
        maint_valid <= 1'b1;
        while (maint_acks == acks_before && waited < 2000) begin
          @(posedge clk);
          waited++;
        end
        check(maint_acks > acks_before, $sformatf("%s request not served", kinds[k].name()));
      end
    end
  endtask

  // A normal request counts as waited only after 256 clocks, also when it is raised before
  // reset ends, so the queue's activate goes ahead of it
  task automatic waiting_maint_test();
    int acts_before;
    int waited;
    mnt_req_t request;
    request = '{kind: CmdRefPb, bank: 3'd5, ma: '0, op: '0, force_issue: 1'b0};
    start_with(set_4266(), 0, 1'b1, request, 1'b0);
    profile(0, 0, 0, 0, 1, 1, 1);
    alloc_read('{bank: 3'd0, row: 17'h0a5, col: 5'd3}, 2'd0, 6'd1);
    repeat (4) @(posedge clk);
    acts_before = acts;
    acts_at_maint_ack = acts;
    seq_command(CmdPdx, '0);

    // Wait for the refresh, well inside its 256 clocks
    waited = 0;
    while (maint_valid && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    check(!maint_valid, "refresh raised at reset not acknowledged");
    check(acts_at_maint_ack > acts_before,
          "refresh raised at reset went ahead of queue work before it had waited 256 clocks");
    $display(
        "tb_dmc_sched: refresh acknowledged %0d clocks after the power-down exit, %0d ACT before it",
        waited, acts_at_maint_ack - acts_before);
    drain(2000);
  endtask

  // Whether a ready read hits the open row of a bank, as the scheduler sees the queue
  function automatic bit row_hit_ready(bank_t bank);
    for (int i = 0; i < Entries; i++) begin
      if (rd_view[i].valid && rd_view[i].ready && rd_view[i].row_hit && rd_view[i].loc.bank == bank)
      begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Reads that hit the open row of bank 0 keep coming while a normal REF per bank of bank 0
  // waits. The scheduler may serve it in a gap of the reads, and must serve it by the bound
  // once it is late.
  task automatic late_maint_test();
    int bound_late;
    int limit;
    int waited;
    int dry;
    int reads_before;
    int acks_before;
    start(set_4266(), 0);
    profile(100, 0, 0, 0, 1, 1, 32);
    bound_late = late_refresh_bound(timing);
    limit = 10 * bound_late;

    // Fill the queue with row hits
    traffic_on = 1'b1;
    repeat (300) @(posedge clk);
    check(bank_open[0] && row_hit_ready(3'd0), "no ready row hit to bank 0 before the refresh");

    // Raise the refresh and wait for its ack
    acks_before  = maint_acks;
    reads_before = reads_issued;
    maint_req   <= '{kind: CmdRefPb, bank: 3'd0, ma: '0, op: '0, force_issue: 1'b0};
    maint_valid <= 1'b1;
    @(posedge clk);
    waited = 0;
    dry = 0;
    while (maint_valid && waited < limit) begin
      if (bank_open[0] && !row_hit_ready(3'd0)) dry++;
      @(posedge clk);
      waited++;
    end
    traffic_on = 1'b0;

    // Check the wait and that queue work went on meanwhile
    check(maint_acks == acks_before + 1, $sformatf(
          "normal refresh under row hits not acknowledged in %0d clocks", waited));
    check(waited <= bound_late, $sformatf(
          "normal refresh under row hits waited %0d clocks, bound %0d", waited, bound_late));
    check(dry == 0, $sformatf("row hits to the refresh's bank ran dry for %0d clocks", dry));
    check(reads_issued - reads_before >= MaintLateClocks / 8, $sformatf(
          "only %0d reads issued while the refresh waited", reads_issued - reads_before));
    $display(
        "tb_dmc_sched: normal refresh under row hits waited %0d clocks, bound %0d, %0d reads meanwhile",
        waited, bound_late, reads_issued - reads_before);
    drain(20000);
  endtask

  // Cycle watchdog, so that a hang ends as a failure
  int unsigned watchdog_cycles;
  int unsigned watchdog_limit;

  initial begin
    if (!$value$plusargs("max_cycles=%d", watchdog_limit)) watchdog_limit = 800000;
    watchdog_cycles = 0;
    forever begin
      @(posedge clk);
      watchdog_cycles++;
      if (watchdog_cycles >= watchdog_limit) begin
        failed++;
        $error("tb_dmc_sched: no end after %0d cycles", watchdog_limit);
        $display("tb_dmc_sched: %0d passed, %0d failed", passed, failed);
        $finish;
      end
    end
  end

  final $display("tb_dmc_sched: ran %0d cycles", watchdog_cycles);

endmodule
