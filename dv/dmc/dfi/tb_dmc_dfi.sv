// DFI unit testbench

module tb_dmc_dfi;
  import lnd_dmc_pkg::*;

  parameter int RandomCycles = 24000;
  parameter int Segments = 6;

  localparam int MaxTags = 28;
  localparam int WdbSlots = 32;
  localparam logic [6:0] ZqStartOp = 7'h4F;
  localparam logic [6:0] ZqLatchOp = 7'h51;

  typedef enum int {
    TagLine,
    TagMrr,
    TagDrop
  } tag_kind_e;

  // Outstanding read, MRR or drop as the testbench expects its answer
  typedef struct {
    tag_kind_e kind;
    port_idx_t port;
    axi_id_t id;
    dram_loc_t loc;
    logic [DfiWordsPerLine-1:0][DfiDataWidth-1:0] words;
    bit doomed;
  } tag_t;

  // Write data word expected at the pins
  typedef struct {
    logic [DfiDataWidth-1:0] data;
    logic [DfiMaskWidth-1:0] mask;
    bit release_slot;
    write_idx_t index;
  } wr_word_t;

  // Read data word the PHY model returns
  typedef struct {
    longint due;
    logic [DfiDataWidth-1:0] data;
  } phy_word_t;

  // Write command still to send for the line in a slot
  typedef struct {
    cmd_kind_t kind;
    logic bl32;
    logic half;
    logic last;
    write_idx_t index;
    dram_loc_t loc;
  } wr_cmd_t;

  // Command decoded from the phases
  typedef struct packed {
    bit valid;
    bit legal;
    cmd_kind_t kind;
    bank_t bank;
    row_t row;
    logic [ColWidth-1:0] col;
    logic bl;
    logic ab;
    mr_addr_t ma;
    mr_data_t op;
    logic [6:0] mpc;
  } decoded_t;

  logic clk;
  logic rst_n;
  timing_t timing;
  logic sched_dfi_cmd_valid;
  dfi_cmd_t sched_dfi_cmd;
  logic dfi_queue_wdb_rd_en;
  write_idx_t dfi_queue_wdb_rd_index;
  wdb_line_t queue_dfi_wdb_rd_data;
  logic dfi_queue_wdb_release_valid;
  write_idx_t dfi_queue_wdb_release_index;
  logic dfi_disp_ret_valid;
  ret_line_t dfi_disp_ret;
  logic dfi_maint_mrr_valid;
  mr_data_t dfi_maint_mrr_data;
  logic seq_dfi_recover;
  logic dfi_stopped;
  logic dfi_seq_idle;
  logic dfi_regs_timeout_valid;
  rd_timeout_t dfi_regs_timeout;
  logic [NumPhases-1:0] dfi_cke;
  logic [NumPhases-1:0] dfi_cs;
  logic [NumPhases-1:0][CaWidth-1:0] dfi_address;
  logic dfi_wrdata_en;
  logic [DfiDataWidth-1:0] dfi_wrdata;
  logic [DfiMaskWidth-1:0] dfi_wrdata_mask;
  logic dfi_rddata_en;
  logic [DfiDataWidth-1:0] dfi_rddata;
  logic dfi_rddata_valid;

  lnd_dmc_dfi #(
      .ChannelIndex(0)
  ) u_dut (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .timing                     (timing),
      .sched_dfi_cmd_valid        (sched_dfi_cmd_valid),
      .sched_dfi_cmd              (sched_dfi_cmd),
      .dfi_queue_wdb_rd_en        (dfi_queue_wdb_rd_en),
      .dfi_queue_wdb_rd_index     (dfi_queue_wdb_rd_index),
      .queue_dfi_wdb_rd_data      (queue_dfi_wdb_rd_data),
      .dfi_queue_wdb_release_valid(dfi_queue_wdb_release_valid),
      .dfi_queue_wdb_release_index(dfi_queue_wdb_release_index),
      .dfi_disp_ret_valid         (dfi_disp_ret_valid),
      .dfi_disp_ret               (dfi_disp_ret),
      .dfi_maint_mrr_valid        (dfi_maint_mrr_valid),
      .dfi_maint_mrr_data         (dfi_maint_mrr_data),
      .seq_dfi_recover            (seq_dfi_recover),
      .dfi_stopped                (dfi_stopped),
      .dfi_seq_idle               (dfi_seq_idle),
      .dfi_regs_timeout_valid     (dfi_regs_timeout_valid),
      .dfi_regs_timeout           (dfi_regs_timeout),
      .dfi_cke                    (dfi_cke),
      .dfi_cs                     (dfi_cs),
      .dfi_address                (dfi_address),
      .dfi_wrdata_en              (dfi_wrdata_en),
      .dfi_wrdata                 (dfi_wrdata),
      .dfi_wrdata_mask            (dfi_wrdata_mask),
      .dfi_rddata_en              (dfi_rddata_en),
      .dfi_rddata                 (dfi_rddata),
      .dfi_rddata_valid           (dfi_rddata_valid)
  );

  int passed;
  int failed;
  longint cyc;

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

  function automatic logic [DfiDataWidth-1:0] random_word();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display("ERROR: cycle %0d: %s", cyc, what);
      end
    end
  endtask

  // CA bit n of a phase, as the encoding table counts them
  function automatic logic ca(int phase, int n);
    return dfi_address[phase][n];
  endfunction

  function automatic bit ca_is(int phase, string bits);
    for (int n = 0; n < CaWidth; n++) begin
      if (bits[n] != "x" && ca(phase, n) != (bits[n] == "1")) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Decoder written from the command encoding table, CA0 first in each pattern
  function automatic decoded_t decode();
    decoded_t d;
    d = '0;
    if (dfi_cs == '0) begin
      return d;
    end
    d.valid = 1'b1;
    if (dfi_cs == 4'b0101) begin
      // Four-clock commands
      if (ca_is(0, "10xxxx") && ca_is(2, "11xxxx")) begin
        d.kind = CmdAct;
        d.legal = 1'b1;
        d.row[12] = ca(0, 2);
        d.row[13] = ca(0, 3);
        d.row[14] = ca(0, 4);
        d.row[15] = ca(0, 5);
        d.bank = {ca(1, 2), ca(1, 1), ca(1, 0)};
        d.row[16] = ca(1, 3);
        d.row[10] = ca(1, 4);
        d.row[11] = ca(1, 5);
        for (int n = 0; n < 4; n++) d.row[6+n] = ca(2, 2 + n);
        for (int n = 0; n < 6; n++) d.row[n] = ca(3, n);
      end else if ((ca_is(
              0, "01000x"
          ) || ca_is(
              0, "00100x"
          ) || ca_is(
              0, "001100"
          )) && ca_is(
              1, "xxx0x0"
          ) && ca_is(
              2, "01001x"
          )) begin
        d.kind = ca_is(0, "01000x") ? CmdRd : (ca_is(0, "00100x") ? CmdWr : CmdMwr);
        d.legal = 1'b1;
        d.bl = ca(0, 5);
        d.bank = {ca(1, 2), ca(1, 1), ca(1, 0)};
        d.col[9] = ca(1, 4);
        d.col[8] = ca(2, 5);
        for (int n = 0; n < 6; n++) d.col[2+n] = ca(3, n);
      end else if (ca_is(0, "01100x") && ca_is(2, "01101x")) begin
        d.kind  = CmdMrw;
        d.legal = 1'b1;
        d.op[7] = ca(0, 5);
        for (int n = 0; n < 6; n++) d.ma[n] = ca(1, n);
        d.op[6] = ca(2, 5);
        for (int n = 0; n < 6; n++) d.op[n] = ca(3, n);
      end else if (ca_is(0, "011100") && ca_is(2, "010010") && ca_is(3, "000000")) begin
        d.kind  = CmdMrr;
        d.legal = 1'b1;
        for (int n = 0; n < 6; n++) d.ma[n] = ca(1, n);
      end
    end else if (dfi_cs == 4'b0001) begin
      // Two-clock commands
      if (ca_is(0, "00001x") && ca_is(1, "xxx000")) begin
        d.kind  = ca(0, 5) ? CmdPreAll : CmdPre;
        d.legal = 1'b1;
        d.bank  = {ca(1, 2), ca(1, 1), ca(1, 0)};
      end else if (ca_is(0, "00010x") && ca_is(1, "xxx000")) begin
        d.kind  = ca(0, 5) ? CmdRefAb : CmdRefPb;
        d.legal = 1'b1;
        d.bank  = {ca(1, 2), ca(1, 1), ca(1, 0)};
      end else if (ca_is(0, "000110") && ca_is(1, "000000")) begin
        d.kind  = CmdSre;
        d.legal = 1'b1;
      end else if (ca_is(0, "001010") && ca_is(1, "000000")) begin
        d.kind  = CmdSrx;
        d.legal = 1'b1;
      end else if (ca_is(0, "00000x")) begin
        d.mpc[6] = ca(0, 5);
        for (int n = 0; n < 6; n++) d.mpc[n] = ca(1, n);
        d.kind  = (d.mpc == ZqStartOp) ? CmdZqStart : CmdZqLatch;
        d.legal = (d.mpc == ZqStartOp) || (d.mpc == ZqLatchOp);
      end
    end
    return d;
  endfunction

  // Whether a command reaches the CA pins
  function automatic bit on_pins(cmd_kind_t kind);
    return !(kind inside {CmdNop, CmdPde, CmdPdx, CmdDrop});
  endfunction

  // Compare the decoded phases with the command sent one clock before
  task automatic check_pins(bit sent, dfi_cmd_t cmd);
    decoded_t d;
    logic [ColWidth-1:0] col;
    d = decode();
    if (!sent || !on_pins(cmd.kind)) begin
      check(!d.valid, $sformatf("phases show a command (cs %b) where none was sent", dfi_cs));
      return;
    end
    check(d.valid && d.legal, $sformatf(
          "%s: phases do not decode (cs %b, ca %h)", cmd.kind.name(), dfi_cs, dfi_address));
    if (!(d.valid && d.legal)) begin
      return;
    end
    check(d.kind == cmd.kind, $sformatf("sent %s, decoded %s", cmd.kind.name(), d.kind.name()));
    col = {cmd.col, (cmd.bl32 ? 1'b0 : cmd.half), 4'b0000};
    case (cmd.kind)
      CmdAct: begin
        check(d.bank == cmd.bank && d.row == cmd.row, "ACT bank or row");
      end
      CmdRd, CmdWr: begin
        check(d.bank == cmd.bank, "RD/WR bank");
        check(d.col == col, $sformatf("RD/WR column %h, expected %h", d.col, col));
        check(d.bl == cmd.bl32, "RD/WR burst length bit");
      end
      CmdMwr: begin
        check(d.bank == cmd.bank, "MWR bank");
        check(d.col == col, $sformatf("MWR column %h, expected %h", d.col, col));
      end
      CmdMrw: begin
        check(d.ma == cmd.ma && d.op == cmd.op, "MRW address or operand");
      end
      CmdMrr: begin
        check(d.ma == cmd.ma, "MRR address");
      end
      CmdPre, CmdRefPb: begin
        check(d.bank == cmd.bank, "PRE/REF bank");
      end
      CmdPreAll, CmdRefAb: begin
        check(d.bank == cmd.bank, "all-bank PRE/REF bank bits");
      end
      default: begin
        passed++;
      end
    endcase
  endtask

  // Write data buffer model
  wdb_line_t wdb_mem[WdbSlots];
  bit slot_busy[WdbSlots];
  wr_cmd_t wr_pending[$];

  // Expectations by clock
  wr_word_t wr_expect[longint];
  bit rden_expect[longint];
  tag_t tags[$];
  phy_word_t phy[$];
  longint phy_last;
  longint wr_bus_free;
  longint rd_bus_free;

  // Commands driven in the current and the previous clock
  bit sent_now;
  dfi_cmd_t cmd_now;
  bit sent_prev;
  dfi_cmd_t cmd_prev;
  bit sent_prev2;
  logic cke_expect;

  // Run control
  bit generate_on;
  int rate_cmd;
  bit tight_latency;
  bit inject_drop;
  bit inject_late;
  bit dooming;
  bit stopped_seen;
  bit timeout_expected;
  longint timeout_first;
  longint timeout_seen;
  rd_timeout_t timeout_tag;
  bit recover_now;

  // What the run met
  int lines_ok;
  int lines_err;
  int mrr_ok;
  int mrr_err;
  int drops_answered;
  int writes_bl32;
  int writes_bl16;
  int writes_mask;
  int timeouts;
  int idle_seen;
  int cmds_on_pins;

  function automatic int free_slot();
    int start;
    start = between(0, WdbSlots - 1);
    for (int n = 0; n < WdbSlots; n++) begin
      if (!slot_busy[(start+n)%WdbSlots]) begin
        return (start + n) % WdbSlots;
      end
    end
    return -1;
  endfunction

  function automatic dram_loc_t random_loc();
    dram_loc_t loc;
    loc.bank = bank_t'($urandom);
    loc.row  = row_t'($urandom);
    loc.col  = line_col_t'($urandom);
    return loc;
  endfunction

  // Fill a free slot with a line and queue its commands as the scheduler sends them
  task automatic new_write_line();
    int slot;
    half_kind_t halves[2];
    dram_loc_t loc;
    wdb_line_t line;
    int last_half;
    slot = free_slot();
    if (slot < 0) begin
      return;
    end
    loc = random_loc();
    for (int n = 0; n < LineBits / 32; n++) line.data[n*32+:32] = $urandom;
    if (chance(40)) begin
      halves[0] = HalfFull;
      halves[1] = HalfFull;
    end else begin
      do begin
        halves[0] = half_kind_t'(between(0, 2));
        halves[1] = half_kind_t'(between(0, 2));
      end while (halves[0] == HalfNone && halves[1] == HalfNone);
    end
    for (int half = 0; half < 2; half++) begin
      case (halves[half])
        HalfFull: line.strb[half*HalfBytes+:HalfBytes] = '1;
        HalfPartial: begin
          do begin
            line.strb[half*HalfBytes+:HalfBytes] = $urandom;
          end while (line.strb[half*HalfBytes+:HalfBytes] == '0 ||
                     line.strb[half*HalfBytes+:HalfBytes] == '1);
        end
        default:  line.strb[half*HalfBytes+:HalfBytes] = '0;
      endcase
    end
    wdb_mem[slot]   = line;
    slot_busy[slot] = 1'b1;
    if (halves[0] == HalfFull && halves[1] == HalfFull && chance(70)) begin
      wr_pending.push_back('{CmdWr, 1'b1, 1'b0, 1'b1, write_idx_t'(slot), loc});
      return;
    end
    last_half = (halves[1] != HalfNone) ? 1 : 0;
    for (int half = 0; half < 2; half++) begin
      if (halves[half] != HalfNone) begin
        wr_pending.push_back('{(halves[half] == HalfFull) ? CmdWr : CmdMwr, 1'b0, 1'(half),
                             half == last_half, write_idx_t'(slot), loc});
      end
    end
  endtask

  // Expected words of a write command at the pins
  task automatic expect_write(longint start, wr_cmd_t wr);
    int first;
    int words;
    wdb_line_t line;
    line  = wdb_mem[wr.index];
    first = wr.bl32 ? 0 : 2 * int'(wr.half);
    words = wr.bl32 ? 4 : 2;
    for (int word = 0; word < words; word++) begin
      wr_word_t w;
      w.data = line.data[(first+word)*DfiDataWidth+:DfiDataWidth];
      w.mask = (wr.kind == CmdMwr) ? ~line.strb[(first+word)*DfiMaskWidth+:DfiMaskWidth] : '0;
      w.release_slot = wr.last && (word == words - 1);
      w.index = wr.index;
      check(!wr_expect.exists(start + longint'(word)), "testbench overlapped write bursts");
      wr_expect[start+longint'(word)] = w;
    end
  endtask

  // Expected read data enables, the PHY's returns and the tag of a read or MRR
  task automatic expect_read(longint cmd_cycle, dfi_cmd_t cmd);
    tag_t tag;
    int words;
    longint start;
    tag.kind = (cmd.kind == CmdMrr) ? TagMrr : TagLine;
    tag.port = cmd.port;
    tag.id = cmd.id;
    tag.loc = '{bank: cmd.bank, row: cmd.row, col: cmd.col};
    tag.doomed = dooming;
    words = (cmd.kind == CmdMrr) ? 2 : 4;
    start = cmd_cycle + 1 + longint'(timing.rl);
    for (int word = 0; word < DfiWordsPerLine; word++) begin
      tag.words[word] = random_word();
    end
    for (int word = 0; word < words; word++) begin
      phy_word_t ret;
      longint enable;
      longint latency;
      enable = start + longint'(word);
      rden_expect[enable] = 1'b1;
      latency = tight_latency ? longint'(timing.rdlat_max) :
          longint'(between(1, int'(timing.rdlat_max)));
      ret.due = enable + latency;
      if (ret.due <= phy_last) begin
        ret.due = phy_last + 1;
      end
      ret.data = tag.words[word];
      if ((inject_drop || inject_late) && !dooming && word == 1) begin
        // The first fault of a run: this tag and every later one are answered SLVERR
        dooming = 1'b1;
        tag.doomed = 1'b1;
        timeout_expected = 1'b1;
        timeout_first = enable + longint'(timing.rdlat_max) + 1;
        timeout_tag = '{port: tag.port, id: tag.id, loc: tag.loc};
        $display("tb_dmc_dfi: cycle %0d, %s word %0d of a %s enabled at %0d", cmd_cycle,
                 inject_drop ? "dropping" : "delaying", word, tag.kind.name(), enable);
        if (inject_late) begin
          ret.due = enable + longint'(timing.rdlat_max) + 2;
          phy.push_back(ret);
          phy_last = ret.due;
        end
        inject_drop = 1'b0;
        inject_late = 1'b0;
        continue;
      end
      // The DRAM answers every read on the pins, also while the channel ignores its data
      phy.push_back(ret);
      phy_last = ret.due;
    end
    tags.push_back(tag);
  endtask

  // Choose the command for the next clock
  task automatic generate_cmd(longint cmd_cycle);
    dfi_cmd_t cmd;
    int pick;
    longint wr_start;
    longint rd_start;
    sent_now = 1'b0;
    cmd_now  = '0;
    if (!generate_on || !chance(rate_cmd)) begin
      return;
    end
    cmd.kind = CmdNop;
    cmd.bank = bank_t'($urandom);
    cmd.row = row_t'($urandom);
    cmd.col = line_col_t'($urandom);
    cmd.bl32 = 1'($urandom);
    cmd.half = 1'($urandom);
    cmd.port = port_idx_t'($urandom);
    cmd.id = axi_id_t'($urandom);
    cmd.wdb_index = write_idx_t'($urandom);
    cmd.last = 1'($urandom);
    cmd.ma = mr_addr_t'($urandom);
    cmd.op = mr_data_t'($urandom);
    wr_start = cmd_cycle + 1 + longint'(timing.wl);
    rd_start = cmd_cycle + 1 + longint'(timing.rl);
    pick = between(0, 99);
    if (stopped_seen) begin
      // The scheduler answers queued reads by drops while stopped
      if (pick < 50 && tags.size() < MaxTags) begin
        cmd.kind = CmdDrop;
      end else if (pick < 60 && tags.size() < MaxTags && rd_start >= rd_bus_free) begin
        cmd.kind = CmdMrr;
        rd_bus_free = rd_start + 2;
      end else if (pick < 80) begin
        cmd.kind = cmd_kind_t'(between(int'(CmdPre), int'(CmdRefPb)));
      end else begin
        return;
      end
    end else if (pick < 35) begin
      if (wr_pending.size() == 0) begin
        new_write_line();
      end
      if (wr_pending.size() == 0 || wr_start < wr_bus_free) begin
        return;
      end
      begin
        wr_cmd_t wr;
        wr = wr_pending.pop_front();
        cmd.kind = wr.kind;
        cmd.bl32 = wr.bl32;
        cmd.half = wr.half;
        cmd.last = wr.last;
        cmd.wdb_index = wr.index;
        cmd.bank = wr.loc.bank;
        cmd.row = wr.loc.row;
        cmd.col = wr.loc.col;
        expect_write(wr_start, wr);
        wr_bus_free = wr_start + (wr.bl32 ? 4 : 2);
        if (wr.bl32) begin
          writes_bl32++;
        end else if (wr.kind == CmdMwr) begin
          writes_mask++;
        end else begin
          writes_bl16++;
        end
      end
    end else if (pick < 75) begin
      if (rd_start < rd_bus_free || tags.size() >= MaxTags) begin
        return;
      end
      cmd.kind = chance(15) ? CmdMrr : CmdRd;
      if (cmd.kind == CmdRd) begin
        cmd.bl32 = 1'b1;
      end
      rd_bus_free = rd_start + ((cmd.kind == CmdMrr) ? 2 : 4);
    end else begin
      cmd.kind = cmd_kind_t'(between(int'(CmdNop), int'(CmdPdx)));
      if (cmd.kind inside {CmdRd, CmdWr, CmdMwr, CmdMrr}) begin
        cmd.kind = CmdAct;
      end
    end
    if (cmd.kind == CmdRd || cmd.kind == CmdMrr) begin
      expect_read(cmd_cycle, cmd);
    end
    if (cmd.kind == CmdDrop) begin
      tag_t tag;
      tag = '{kind: TagDrop, port: cmd.port, id: cmd.id, loc: '0, words: '0, doomed: 1'b1};
      tags.push_back(tag);
    end
    sent_now = 1'b1;
    cmd_now  = cmd;
  endtask

  // Check the answers of one clock against the oldest tag
  task automatic check_answers();
    tag_t tag;
    check(!(dfi_disp_ret_valid && dfi_maint_mrr_valid), "line and MRR answered in one clock");
    if (!dfi_disp_ret_valid && !dfi_maint_mrr_valid) begin
      return;
    end
    if (tags.size() == 0) begin
      check(1'b0, "answer without an outstanding tag");
      return;
    end
    tag = tags.pop_front();
    if (dfi_maint_mrr_valid) begin
      check(tag.kind == TagMrr, $sformatf("MRR answer where a %s was due", tag.kind.name()));
      if (tag.doomed) begin
        check(dfi_maint_mrr_data == '0, "MRR of a stopped channel not zero");
        mrr_err++;
      end else begin
        check(dfi_maint_mrr_data == tag.words[0][7:0], $sformatf(
              "MRR value %h, expected %h", dfi_maint_mrr_data, tag.words[0][7:0]));
        mrr_ok++;
      end
      return;
    end
    check(tag.kind != TagMrr, "line answer where an MRR was due");
    check(dfi_disp_ret.port == tag.port && dfi_disp_ret.line.id == tag.id, $sformatf(
          "line routed to port %0d id %0d, expected port %0d id %0d",
          dfi_disp_ret.port,
          dfi_disp_ret.line.id,
          tag.port,
          tag.id
          ));
    if (tag.kind == TagDrop || tag.doomed) begin
      check(
          dfi_disp_ret.line.resp == RespSlvErr && dfi_disp_ret.line.data == '0, $sformatf(
          "%s answer not SLVERR with data zero (resp %0d)", tag.kind.name(), dfi_disp_ret.line.resp
          ));
      if (tag.kind == TagDrop) begin
        drops_answered++;
      end else begin
        lines_err++;
      end
    end else begin
      check(dfi_disp_ret.line.resp == RespOkay, "line answer not OKAY");
      check(dfi_disp_ret.line.data == tag.words, "line data does not match the PHY's words");
      lines_ok++;
    end
  endtask

  // One clock of the model: sample the outputs of clock cyc, drive the inputs of clock cyc + 1
  task automatic step();
    logic [DfiDataWidth-1:0] junk;
    // Command pins and CKE
    check_pins(sent_prev, cmd_prev);
    if (sent_prev && on_pins(cmd_prev.kind)) begin
      cmds_on_pins++;
    end
    if (sent_prev && cmd_prev.kind == CmdPde) begin
      cke_expect = 1'b0;
    end else if (sent_prev && cmd_prev.kind == CmdPdx) begin
      cke_expect = 1'b1;
    end
    check(dfi_cke == {NumPhases{cke_expect}}, $sformatf("CKE %b, expected %b", dfi_cke, cke_expect
          ));

    // Write data, masks and slot release
    if (wr_expect.exists(cyc)) begin
      wr_word_t w;
      w = wr_expect[cyc];
      wr_expect.delete(cyc);
      check(dfi_wrdata_en, "dfi_wrdata_en low WL after a write");
      check(dfi_wrdata == w.data, "write data word");
      check(dfi_wrdata_mask == w.mask, $sformatf(
            "write mask %h, expected %h", dfi_wrdata_mask, w.mask));
      check(dfi_queue_wdb_release_valid == w.release_slot, "buffer slot release timing");
      if (w.release_slot) begin
        check(dfi_queue_wdb_release_index == w.index, "released slot index");
        slot_busy[w.index] = 1'b0;
      end
    end else begin
      check(!dfi_wrdata_en, "dfi_wrdata_en high without a write");
      check(!dfi_queue_wdb_release_valid, "buffer slot released without write data");
    end

    // Time-out report and stop
    if (dfi_regs_timeout_valid) begin
      timeouts++;
      timeout_seen = cyc;
      check(timeout_expected, "time-out without a late word");
      check(cyc >= timeout_first && cyc <= timeout_first + 1, $sformatf(
            "time-out reported at %0d, first late clock %0d", cyc, timeout_first));
      check(dfi_regs_timeout == timeout_tag, $sformatf(
            "time-out names port %0d id %0d, expected port %0d id %0d",
            dfi_regs_timeout.port,
            dfi_regs_timeout.id,
            timeout_tag.port,
            timeout_tag.id
            ));
      timeout_expected = 1'b0;
      stopped_seen = 1'b1;
    end
    if (timeout_expected && cyc > timeout_first + 1) begin
      check(1'b0, "late word not reported");
      timeout_expected = 1'b0;
    end
    check(dfi_stopped == stopped_seen, $sformatf(
          "dfi_stopped %b, expected %b", dfi_stopped, stopped_seen));

    // Read data enables
    if (rden_expect.exists(cyc)) begin
      rden_expect.delete(cyc);
      check(dfi_rddata_en, "dfi_rddata_en low RL after a read");
    end else begin
      check(!dfi_rddata_en, "dfi_rddata_en high without a read");
    end

    // Answers
    check_answers();

    // Idle only with nothing outstanding
    if (dfi_seq_idle) begin
      idle_seen++;
      check(!sent_prev && !sent_prev2, "idle right after a command");
      if (!sent_now) begin
        check(tags.size() == 0, "idle with a read outstanding");
        check(phy.size() == 0, $sformatf(
              "idle while the PHY still owes %0d read data words", phy.size()));
        check(wr_expect.size() == 0, "idle with write data to send");
      end
    end

    // Write data buffer read port, junk when not read
    if (dfi_queue_wdb_rd_en) begin
      check(slot_busy[dfi_queue_wdb_rd_index], "read of a free buffer slot");
      queue_dfi_wdb_rd_data <= wdb_mem[dfi_queue_wdb_rd_index];
    end else begin
      queue_dfi_wdb_rd_data <= {
        $urandom, $urandom, random_word(), random_word(), random_word(), random_word()
      };
    end

    // PHY returns
    junk = random_word();
    if (phy.size() != 0 && phy[0].due == cyc + 1) begin
      phy_word_t ret;
      ret = phy.pop_front();
      dfi_rddata_valid <= 1'b1;
      dfi_rddata <= ret.data;
    end else begin
      dfi_rddata_valid <= 1'b0;
      dfi_rddata <= junk;
    end

    // Recovery pulse; the stop clears after the clock that carries it
    if (seq_dfi_recover) begin
      stopped_seen = 1'b0;
      dooming = 1'b0;
    end
    seq_dfi_recover <= recover_now;
    recover_now = 1'b0;

    // Next command
    sent_prev2 = sent_prev;
    sent_prev = sent_now;
    cmd_prev = cmd_now;
    generate_cmd(cyc + 1);
    sched_dfi_cmd_valid <= sent_now;
    sched_dfi_cmd <= cmd_now;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      step();
    end
    cyc++;
  end

  // Let everything outstanding finish, and require idle
  task automatic drain(string what);
    int waited;
    generate_on = 1'b0;
    waited = 0;
    while ((tags.size() != 0 || wr_expect.size() != 0 || phy.size() != 0 || !dfi_seq_idle) &&
           waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    check(dfi_seq_idle && tags.size() == 0 && wr_expect.size() == 0, $sformatf(
          "%s: not idle after %0d clocks", what, waited));
    while (wr_pending.size() != 0) begin
      wr_cmd_t wr;
      wr = wr_pending.pop_front();
      slot_busy[wr.index] = 1'b0;
    end
  endtask

  task automatic set_timing(int wl, int rl, int rdlat_max);
    timing = '0;
    timing.wl = 8'(wl);
    timing.rl = 8'(rl);
    timing.rdlat_max = 8'(rdlat_max);
    timing.refi = 16'd3900;
    timing.zqcal = 16'd1000;
    $display("tb_dmc_dfi: WL %0d, RL %0d, RDLAT_MAX %0d", wl, rl, rdlat_max);
  endtask

  task automatic run(int cycles, int rate);
    rate_cmd = rate;
    generate_on = 1'b1;
    repeat (cycles) @(posedge clk);
  endtask

  // A fault on a read: stop, answers, drops while stopped, recovery
  task automatic timeout_case(bit late);
    int waited;
    set_timing(between(2, 6), between(2, 8), between(3, 10));
    tight_latency = 1'b1;
    run(300, 60);
    inject_drop = !late;
    inject_late = late;
    waited = 0;
    while (!stopped_seen && waited < 3000) begin
      @(posedge clk);
      waited++;
    end
    check(stopped_seen, "channel did not stop");
    run(200, 60);

    // Recover as soon as the channel is idle, so that read data still due would reach new reads
    generate_on = 1'b0;
    waited = 0;
    while ((tags.size() != 0 || wr_expect.size() != 0 || !dfi_seq_idle) && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    check(dfi_seq_idle && tags.size() == 0 && wr_expect.size() == 0, $sformatf(
          "after the time-out: not idle after %0d clocks", waited));
    check(dfi_stopped, "stop not held until recovery");
    recover_now = 1'b1;
    @(posedge clk);
    @(posedge clk);
    @(posedge clk);
    check(!dfi_stopped, "recovery did not clear the stop");
    tight_latency = 1'b0;
    run(600, 60);
    drain("after recovery");
  endtask

  initial begin
    passed = 0;
    failed = 0;
    cyc = 0;
    rst_n = 1'b0;
    generate_on = 1'b0;
    rate_cmd = 0;
    tight_latency = 1'b0;
    inject_drop = 1'b0;
    inject_late = 1'b0;
    dooming = 1'b0;
    stopped_seen = 1'b0;
    timeout_expected = 1'b0;
    recover_now = 1'b0;
    cke_expect = 1'b0;
    sent_now = 1'b0;
    sent_prev = 1'b0;
    sent_prev2 = 1'b0;
    phy_last = 0;
    wr_bus_free = 0;
    rd_bus_free = 0;
    sched_dfi_cmd_valid = 1'b0;
    sched_dfi_cmd = '0;
    seq_dfi_recover = 1'b0;
    dfi_rddata_valid = 1'b0;
    dfi_rddata = '0;
    queue_dfi_wdb_rd_data = '0;
    foreach (slot_busy[slot]) slot_busy[slot] = 1'b0;
    set_timing(2, 1, 1);
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Idle is registered from the clock in which reset ends, when nothing came or was due
    $display("tb_dmc_dfi: idle after reset");
    @(negedge clk);
    check(dfi_seq_idle, "dfi_seq_idle low in the clock after reset ends");
    repeat (3) @(posedge clk);
    check(dfi_seq_idle && !dfi_stopped && dfi_cke == '0, "state after reset");

    $display("tb_dmc_dfi: shortest latencies");
    run(2000, 80);
    drain("shortest latencies");

    for (int segment = 0; segment < Segments; segment++) begin
      $display("tb_dmc_dfi: random commands, segment %0d of %0d", segment + 1, Segments);
      set_timing(between(2, 10), between(1, 12), between(1, 16));
      run(RandomCycles / Segments, between(30, 90));
      drain("random segment");
      $display("tb_dmc_dfi: cycle %0d, %0d lines, %0d MRRs, %0d writes, %0d checks passed", cyc,
               lines_ok, mrr_ok, writes_bl32 + writes_bl16 + writes_mask, passed);
    end

    $display("tb_dmc_dfi: dropped word");
    timeout_case(1'b0);
    $display("tb_dmc_dfi: late word");
    timeout_case(1'b1);
    $display("tb_dmc_dfi: dropped word again");
    timeout_case(1'b0);

    check(timeouts == 3, $sformatf("%0d time-outs, expected 3", timeouts));
    check(lines_ok > 1000, "too few lines returned");
    check(lines_err > 3, "too few lines answered SLVERR after a time-out");
    check(mrr_ok > 100, "too few MRR values");
    check(drops_answered > 20, "too few drops answered");
    check(writes_bl32 > 300 && writes_bl16 > 300 && writes_mask > 300, "too few writes");
    check(idle_seen > 100, "idle hardly ever seen");
    $display("tb_dmc_dfi: %0d commands on the pins, %0d lines OKAY, %0d lines SLVERR",
             cmds_on_pins, lines_ok, lines_err);
    $display("tb_dmc_dfi: %0d MRR values, %0d MRR zero after a stop, %0d drops", mrr_ok, mrr_err,
             drops_answered);
    $display("tb_dmc_dfi: %0d WR BL32, %0d WR BL16, %0d MWR, %0d time-outs", writes_bl32,
             writes_bl16, writes_mask, timeouts);
    $display("tb_dmc_dfi: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_dmc_dfi: FAIL");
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
        $error("tb_dmc_dfi: no end after %0d cycles", watchdog_limit);
        $display("tb_dmc_dfi: %0d passed, %0d failed", passed, failed);
        $finish;
      end
    end
  end

  final $display("tb_dmc_dfi: ran %0d cycles", watchdog_cycles);

endmodule
