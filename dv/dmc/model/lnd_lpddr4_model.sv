// LPDDR4 channel and DFI PHY data path model

module lnd_lpddr4_model
  import lnd_dmc_pkg::*;
#(
    parameter int Channel = 0
) (
    input  logic                                 clk,
    input  logic [FreqSetWidth-1:0]              clock_set,
    input  logic                                 init_complete,
    input  logic                                 reset_n,
    input  logic [   NumPhases-1:0]              cke,
    input  logic [   NumPhases-1:0]              cs,
    input  logic [   NumPhases-1:0][CaWidth-1:0] address,
    input  logic                                 wrdata_en,
    input  logic [DfiDataWidth-1:0]              wrdata,
    input  logic [DfiMaskWidth-1:0]              wrdata_mask,
    input  logic                                 rddata_en,
    output logic [DfiDataWidth-1:0]              rddata,
    output logic                                 rddata_valid
);

  localparam longint Never = -(64'sd1 << 40);
  localparam int NumMrs = 64;

  typedef enum int {
    KindNone,
    KindAct,
    KindRd,
    KindWr,
    KindMwr,
    KindMrw,
    KindMrr,
    KindPre,
    KindPreAll,
    KindRefPb,
    KindRefAb,
    KindSre,
    KindSrx,
    KindZqStart,
    KindZqLatch,
    KindBad
  } kind_t;

  // One data word due on the bus
  typedef struct {
    bit mrr;
    bit mask_write;
    int bank;
    int row;
    int col;
    int word;
    logic [7:0] mr_value;
  } slot_t;

  typedef struct {
    logic [DfiDataWidth-1:0] data;
    longint release_cycle;
  } word_t;

  // Frequency sets and init waits, written by the testbench
  timing_t set_timing[NumFreqSets];
  set_mrs_t set_mrs[NumFreqSets];
  int init_wait_reset = 0;
  int init_wait_cke = 0;

  // Knobs
  logic [7:0] mr4_value = 8'h03;
  int drop_words = 0;
  int drop_skip = 0;
  int delay_line = 0;
  int fixed_latency = 0;
  bit verbose = 0;
  bit active = 1;
  longint verbose_from = -1;
  bit check_vrcg = 1;

  // Counts
  int errors = 0;
  longint checks = 0;
  longint commands = 0;
  longint kind_count[16];
  longint rd_words = 0;
  longint wr_words = 0;
  longint mrr_count = 0;
  longint refab_count = 0;
  longint refpb_count = 0;
  int debt = 0;
  int debt_max = 0;
  int debt_min = 0;
  bit debt_out = 0;
  longint now = 0;

  // Bank state
  bit bank_active[NumBanks];
  int bank_row[NumBanks];
  longint bank_act[NumBanks];
  longint bank_pre[NumBanks];
  longint bank_rd[NumBanks];
  longint bank_wr[NumBanks];
  longint bank_mwr[NumBanks];
  longint bank_refpb[NumBanks];

  // Channel state
  longint act_window[$];
  longint pre_all = Never;
  longint last_refpb = Never;
  longint last_col = Never;
  bit last_col_bl32 = 0;
  longint last_rd = Never;
  longint last_wr = Never;
  longint last_refab = Never;
  longint last_mrw = Never;
  longint last_mrr = Never;
  longint last_cke_change = Never;
  longint last_cke_rise = Never;
  longint last_sre = Never;
  longint last_srx = Never;
  longint last_zq_start = Never;
  longint last_zq_latch = Never;
  longint reset_rise = Never;
  longint reset_fall = Never;
  longint fc_from = Never;
  int fc_value = 0;
  bit fc_waiting = 0;
  bit cke_q = 0;
  logic reset_q = 1'b1;
  bit in_sr = 0;
  bit initialized = 0;
  bit first_after_reset = 0;
  bit init_cke_rise = 0;
  logic [FreqSetWidth-1:0] clock_set_q = '0;
  bit init_complete_q = 1;

  // Mode registers, per set point where the device keeps two
  logic [7:0] mr_fsp[2][NumMrs];
  bit mr2_written[2];
  logic [7:0] mr13 = '0;
  int reported_rate = 3;
  int pending_rate = 3;
  longint pending_rate_at = Never;
  int refresh_acc = 0;

  // Data bus and memory
  slot_t rd_slot[longint];
  slot_t wr_slot[longint];
  word_t ret_q[$];
  logic [LineBits-1:0] mem[longint];
  longint last_release = Never;
  logic [DfiDataWidth-1:0] next_rddata;
  logic next_valid;

  // Clocks a switch adds beyond the rules: earliest legal clock of the current command, and the
  // sum of the gaps past it from the switch's first all-bank command to the new set's ZQ latch
  longint earliest = Never;
  longint last_command = Never;
  bit slack_on = 0;
  bit slack_started = 0;
  bit slack_clock_moved = 0;
  longint slack_sum = 0;

  function automatic void slack_start();
    slack_on = 1;
    slack_started = 0;
    slack_clock_moved = 0;
    slack_sum = 0;
  endfunction

  function automatic void slack_step(kind_t kind);
    longint floor_clock;
    if (!slack_on) return;

    // The drain ends at the switch's first all-bank command
    if (!slack_started && kind != KindPreAll && kind != KindRefAb && kind != KindMrw) return;
    floor_clock = last_command == Never ? now : last_command + 1;
    if (earliest > floor_clock) floor_clock = earliest;
    if (slack_started && now > floor_clock) slack_sum += now - floor_clock;
    slack_started = 1;
    if (kind == KindZqLatch && slack_clock_moved) slack_on = 0;
  endfunction

  // Report a violation; a self-test that provokes them prints instead
  bit expect_errors = 0;

  function automatic void fail(string what);
    errors++;
    if (expect_errors)
      $display("lpddr4 %s: flagged: %s (DFI clock %0d)", Channel == 0 ? "A" : "B", what, now);
    else $error("lpddr4 %s: %s (DFI clock %0d)", Channel == 0 ? "A" : "B", what, now);
  endfunction

  function automatic timing_t tm();
    return set_timing[clock_set];
  endfunction

  // Minimum distance in DFI clocks from an earlier command
  function automatic void rule(string name, longint since, int distance, string what);
    checks++;
    if (since != Never && since + longint'(distance) > earliest)
      earliest = since + longint'(distance);
    if (since != Never && now - since < longint'(distance)) begin
      fail($sformatf(
           "%s violated: %s %0d DFI clocks after, needs %0d", name, what, now - since, distance));
    end
  endfunction

  function automatic bit fsp_mr(int ma);
    return ma == 1 || ma == 2 || ma == 3 || ma == 11 || ma == 12 || ma == 14 || ma == 22;
  endfunction

  function automatic int fsp_op();
    return int'(mr13[7]);
  endfunction

  function automatic int fsp_wr();
    return int'(mr13[6]);
  endfunction

  function automatic longint mem_key(int bank, int row, int col);
    return (longint'(bank) << 32) | (longint'(row) << 8) | longint'(col);
  endfunction

  function automatic logic [LineBits-1:0] mem_line(int bank, int row, int col);
    longint key;
    key = mem_key(bank, row, col);
    if (mem.exists(key)) return mem[key];
    return lnd_dmc_ref_model_pkg::pattern_line(Channel, bank, row, col);
  endfunction

  // Line of the memory as the testbench sees it
  function automatic logic [LineBits-1:0] peek_line(int bank, int row, int col);
    return mem_line(bank, row, col);
  endfunction

  function automatic bit all_banks_idle();
    foreach (bank_active[bank]) if (bank_active[bank]) return 0;
    return 1;
  endfunction

  // Commands that need every bank idle wait out the last precharge of each bank
  function automatic void precharge_rules(string what);
    timing_t t;
    t = tm();
    rule("RP_AB", pre_all, t.rp_ab, $sformatf("%s after PRE all", what));
    for (int bank = 0; bank < NumBanks; bank++) begin
      rule("RP_PB", bank_pre[bank], t.rp_pb, $sformatf("%s after PRE of bank %0d", what, bank));
    end
  endfunction

  // The operating set point has moved ahead of the clock, inside a switch
  function automatic bit set_point_ahead();
    return mr2_written[fsp_op()] && mr_fsp[fsp_op()][2] !== set_mrs[clock_set].mr2;
  endfunction

  // End of the waits that the commands issued so far still impose on the channel
  function automatic longint busy_until();
    timing_t t;
    longint  latest;
    longint  last_data;
    t = tm();
    latest = Never;
    if (last_refab + t.rfc_ab > latest) latest = last_refab + t.rfc_ab;
    if (last_refpb + t.rfc_pb > latest) latest = last_refpb + t.rfc_pb;
    if (last_mrw + t.mrw > latest) latest = last_mrw + t.mrw;
    if (last_mrr + t.mrr > latest) latest = last_mrr + t.mrr;
    if (last_srx + t.xsr > latest) latest = last_srx + t.xsr;
    if (last_zq_latch + t.zqlat > latest) latest = last_zq_latch + t.zqlat;
    if (last_cke_rise + t.xp > latest) latest = last_cke_rise + t.xp;
    if (last_cke_change + t.cke > latest) latest = last_cke_change + t.cke;
    if (fc_waiting && fc_from + fc_value > latest) latest = fc_from + fc_value;

    // Write data still to send
    if (wr_slot.last(last_data) && last_data + 1 > latest) latest = last_data + 1;
    return latest;
  endfunction

  // Compare the operating set point's mode registers with a frequency set
  function automatic void check_mrs(int set, string when);
    set_mrs_t want;
    want = set_mrs[set];
    checks++;
    if (mr_fsp[fsp_op()][1] !== want.mr1 || mr_fsp[fsp_op()][2] !== want.mr2 ||
        mr_fsp[fsp_op()][3] !== want.mr3 || mr_fsp[fsp_op()][11] !== want.mr11 ||
        mr_fsp[fsp_op()][12] !== want.mr12 || mr_fsp[fsp_op()][14] !== want.mr14 ||
        mr_fsp[fsp_op()][22] !== want.mr22) begin
      fail($sformatf(
           "%s: set point %0d holds MR1 %h MR2 %h MR3 %h MR11 %h MR12 %h MR14 %h MR22 %h, set F%0d wants %h %h %h %h %h %h %h",
           when,
           fsp_op(),
           mr_fsp[fsp_op()][1],
           mr_fsp[fsp_op()][2],
           mr_fsp[fsp_op()][3],
           mr_fsp[fsp_op()][11],
           mr_fsp[fsp_op()][12],
           mr_fsp[fsp_op()][14],
           mr_fsp[fsp_op()][22],
           set,
           want.mr1,
           want.mr2,
           want.mr3,
           want.mr11,
           want.mr12,
           want.mr14,
           want.mr22
           ));
    end
  endfunction

  // Device reset
  function automatic void device_reset();
    foreach (bank_active[bank]) begin
      bank_active[bank] = 0;
      bank_row[bank] = 0;
      bank_act[bank] = Never;
      bank_pre[bank] = Never;
      bank_rd[bank] = Never;
      bank_wr[bank] = Never;
      bank_mwr[bank] = Never;
      bank_refpb[bank] = Never;
    end
    act_window.delete();
    pre_all = Never;
    last_refpb = Never;
    last_col = Never;
    last_rd = Never;
    last_wr = Never;
    last_refab = Never;
    last_mrw = Never;
    last_mrr = Never;
    last_sre = Never;
    last_srx = Never;
    last_zq_start = Never;
    last_zq_latch = Never;
    fc_waiting = 0;
    in_sr = 0;
    initialized = 0;
    first_after_reset = 1;
    init_cke_rise = 0;
    for (int point = 0; point < 2; point++) begin
      for (int ma = 0; ma < NumMrs; ma++) mr_fsp[point][ma] = '0;
      mr2_written[point] = 0;
    end
    mr13 = '0;
    reported_rate = 3;
    pending_rate_at = Never;
    refresh_acc = 0;
    debt = 0;
    rd_slot.delete();
    wr_slot.delete();
  endfunction

  // Book the data words of a column command on the bus
  function automatic void book(bit read, int start, int words, slot_t slot);
    for (int word = 0; word < words; word++) begin
      slot.word = word;
      if (read) begin
        if (rd_slot.exists(now + start + word)) begin
          fail($sformatf(
               "read data of %s overlaps the %s data due at DFI clock %0d",
               slot.mrr ? "an MRR" : "a RD",
               rd_slot[now+start+word].mrr ? "MRR" : "RD",
               now + start + word
               ));
        end
        rd_slot[now+start+word] = slot;
      end else begin
        if (wr_slot.exists(now + start + word)) begin
          fail($sformatf(
               "write data overlaps the write data due at DFI clock %0d", now + start + word));
        end
        wr_slot[now+start+word] = slot;
      end
    end
  endfunction

  // Refresh debt in eighths of tREFI
  function automatic void debt_step();
    int rate_scale;

    // The controller learns a new MR4 rate when the MRR data reaches it
    if (pending_rate_at != Never && now >= pending_rate_at) begin
      reported_rate   = pending_rate;
      pending_rate_at = Never;
    end
    if (!initialized || in_sr || tm().refi == 0) return;
    rate_scale = reported_rate >= 5 ? 4 : reported_rate == 4 ? 2 : 1;
    refresh_acc += 8 * rate_scale;
    while (refresh_acc >= int'(tm().refi)) begin
      refresh_acc -= int'(tm().refi);
      debt++;
    end
    debt_track();
  endfunction

  function automatic void debt_track();
    if (debt > debt_max) debt_max = debt;
    if (debt < debt_min) debt_min = debt;
    checks++;
    // The controller counts intervals at a phase the pins do not show, so its count may trail
    // the debt seen here by one
    if (debt > 64 + 1 || debt < -64 - 1) begin
      if (!debt_out)
        fail($sformatf("refresh debt %0d outside -64..+64 and the one eighth of phase", debt));
      debt_out = 1;
    end else begin
      debt_out = 0;
    end
  endfunction

  // Decode the CA phases of one DFI clock
  function automatic kind_t decode(output int bank, output int row, output int col, output bit bl32,
                                   output bit all_banks, output int ma, output logic [7:0] op);
    logic [5:0] c1, c2, c3, c4;
    bit four;
    kind_t kind;
    c1 = address[0];
    c2 = address[1];
    c3 = address[2];
    c4 = address[3];
    bank = int'(c2[2:0]);
    row = 0;
    col = 0;
    bl32 = 0;
    all_banks = 0;
    ma = 0;
    op = '0;
    four = 0;
    kind = KindBad;
    if (c1[0]) begin
      kind = KindAct;
      four = 1;
      row  = int'({c2[3], c1[5:2], c2[5:4], c3[5:2], c4[5:0]});
      if (c3[1:0] != 2'b11) fail("ACT third clock must begin 1, 1");
    end else begin
      case (c1[4:0])
        5'b00010: kind = KindRd;
        5'b00100: kind = KindWr;
        5'b01100: kind = KindMwr;
        5'b00110: kind = KindMrw;
        5'b01110: kind = KindMrr;
        5'b10000: kind = c1[5] ? KindPreAll : KindPre;
        5'b01000: kind = c1[5] ? KindRefAb : KindRefPb;
        5'b11000: kind = KindSre;
        5'b10100: kind = KindSrx;
        5'b00000: begin
          op = {1'b0, c1[5], c2[5:0]};
          if (op == 8'h4F) kind = KindZqStart;
          else if (op == 8'h51) kind = KindZqLatch;
          else begin
            kind = KindBad;
            fail($sformatf("MPC with operand %h", op));
          end
        end
        default:  kind = KindBad;
      endcase
      case (kind)
        KindRd, KindWr, KindMwr, KindMrr: begin
          four = 1;
          if (kind != KindMrr && c2[3] !== 1'b0) fail("V bit of a column command not low");
          if (kind != KindMrr && c2[5] !== 1'b0) fail("auto-precharge set");
          if (c3[4:0] != 5'b10010) fail("CAS-2 expected in the third clock");
          col  = int'({c2[4], c3[5], c4[5:0], 2'b00});
          bl32 = (kind == KindRd || kind == KindWr) && c1[5];
          if (kind == KindMwr && c1[5]) fail("MASK WRITE with BL set");
          if (kind == KindMrr) begin
            ma = int'(c2[5:0]);
            if (c4 != 6'b0 || c3[5]) fail("MRR CAS-2 column bits not zero");
            if (c1[5]) fail("V bit of MRR not low");
          end else if (col[3:2] != 2'b00) begin
            fail($sformatf("column bits C3, C2 not zero: column %h", col));
          end
          if (bl32 && col[4]) fail("BL32 with C4 set");
        end
        KindMrw: begin
          four = 1;
          ma   = int'(c2[5:0]);
          if (c3[4:0] != 5'b10110) fail("MRW-2 expected in the third clock");
          op = {c1[5], c3[5], c4[5:0]};
        end
        KindPre, KindPreAll, KindRefPb, KindRefAb: begin
          if (c2[5:3] != 3'b000) fail("V bits of PRE or REF not low");
          all_banks = c1[5];
        end
        KindSre, KindSrx: begin
          if (c1[5] || c2 != 6'b0) fail("V bits of SRE or SRX not low");
        end
        default: ;
      endcase
    end
    if (kind == KindBad) fail($sformatf("unknown command, CA %h %h %h %h", c1, c2, c3, c4));

    // Check the chip-select pattern of the command's length
    if (cs[1]) fail("CS high in phase 1");
    if (four) begin
      if (!cs[2] || cs[3]) fail("four-clock command without CS high in phase 2 only");
    end else if (cs[2] || cs[3]) begin
      fail("CS high in phase 2 or 3 after a two-clock command");
    end
    return kind;
  endfunction

  // Rules that every command keeps
  function automatic void any_command_rules(kind_t kind, int ma);
    timing_t t;
    t = tm();
    rule("RFC_AB", last_refab, t.rfc_ab, "command after REF all banks");
    rule("MRW", last_mrw, t.mrw, "command after MRW");
    rule("MRR", last_mrr, t.mrr, "command after MRR");
    rule(init_cke_rise ? "XSR" : "XP", last_cke_rise, init_cke_rise ? t.xsr : t.xp,
         "command after CKE rise");
    rule("XSR", last_srx, t.xsr, "command after SRX");
    rule("ZQLAT", last_zq_latch, t.zqlat, "command after ZQCAL LATCH");
    if (fc_waiting) begin
      rule("FC", fc_from, fc_value, "command after the set point change");
    end

    // The clock must match the operating set point, except for the MR13 write that moves it
    checks++;
    if (mr2_written[fsp_op()] && !(kind == KindMrw && ma == 13) &&
        mr_fsp[fsp_op()][2] !== set_mrs[clock_set].mr2) begin
      fail($sformatf(
           "command at the clock of set F%0d (MR2 %h) while set point %0d holds MR2 %h",
           clock_set,
           set_mrs[clock_set].mr2,
           fsp_op(),
           mr_fsp[fsp_op()][2]
           ));
    end
    if (check_vrcg && (kind == KindAct || kind == KindRd || kind == KindWr || kind == KindMwr) &&
        mr13[3]) begin
      fail("traffic while VRCG is at high current");
    end
  endfunction

  // Apply one command
  function automatic void execute(kind_t kind, int bank, int row, int col, bit bl32, bit all_banks,
                                  int ma, logic [7:0] op);
    timing_t t;
    slot_t   slot;
    t = tm();
    commands++;
    earliest = Never;
    kind_count[int'(kind)]++;
    if (verbose || (verbose_from >= 0 && now >= verbose_from && now < verbose_from + 2000)) begin
      $display("lpddr4 %0d: %0d %s bank %0d row %h col %h ma %0d op %h", Channel, now, kind.name(),
               bank, row, col, ma, op);
    end

    // Power and reset state
    if (!reset_n) fail($sformatf("%s while RESET_n is low", kind.name()));
    if (!cke_q) fail($sformatf("%s while CKE is low", kind.name()));
    if (in_sr && kind != KindSrx) fail($sformatf("%s in self-refresh", kind.name()));
    any_command_rules(kind, ma);
    if (first_after_reset) begin
      if (kind != KindMrw || ma != 13 || op != 8'h00) begin
        fail($sformatf("first command after reset is %s, not MRW MR13 00", kind.name()));
      end
      first_after_reset = 0;
    end
    init_cke_rise = 0;

    case (kind)
      KindAct: begin
        if (bank_active[bank])
          fail($sformatf("ACT to bank %0d with row %h open", bank, bank_row[bank]));
        rule("RP_PB", bank_pre[bank], t.rp_pb, "ACT after PRE of the bank");
        rule("RP_AB", pre_all, t.rp_ab, "ACT after PRE all");
        rule("RC", bank_act[bank], t.rc, "ACT after ACT of the bank");
        rule("RFC_PB", bank_refpb[bank], t.rfc_pb, "ACT after REF of the bank");
        for (int other = 0; other < NumBanks; other++) begin
          if (other == bank) continue;
          rule("RRD", bank_act[other], t.rrd, "ACT after ACT of another bank");
          rule("RRD", bank_refpb[other], t.rrd, "ACT after REF of another bank");
        end
        if (act_window.size() == 4) rule("FAW", act_window[0], t.faw, "fifth ACT in the window");
        act_window.push_back(now);
        if (act_window.size() > 4) void'(act_window.pop_front());
        bank_active[bank] = 1;
        bank_row[bank] = row;
        bank_act[bank] = now;
      end
      KindRd, KindWr, KindMwr: begin
        if (!bank_active[bank]) fail($sformatf("%s to idle bank %0d", kind.name(), bank));
        rule("RCD", bank_act[bank], t.rcd, "column command after ACT");
        rule("CCD", last_col, last_col_bl32 ? 2 * t.ccd : t.ccd, "column command after column");
        if (kind == KindRd) begin
          rule("WTR", last_wr, t.wtr, "RD after write");
        end else begin
          rule("RTW", last_rd, t.rtw, "write after RD");
        end
        if (kind == KindMwr) rule("CCDMW", bank_mwr[bank], t.ccdmw, "MWR after MWR of the bank");
        slot.mrr = 0;
        slot.mask_write = kind == KindMwr;
        slot.bank = bank;
        slot.row = bank_row[bank];
        slot.col = col;
        slot.mr_value = '0;
        if (kind == KindRd) begin
          book(1, t.rl, bl32 ? 4 : 2, slot);
          bank_rd[bank] = now;
          last_rd = now;
        end else begin
          book(0, t.wl, bl32 ? 4 : 2, slot);
          bank_wr[bank] = now;
          last_wr = now;
          if (kind == KindMwr) bank_mwr[bank] = now;
        end
        last_col = now;
        last_col_bl32 = bl32;
      end
      KindPre, KindPreAll: begin
        for (int target = 0; target < NumBanks; target++) begin
          if (kind == KindPre && target != bank) continue;
          if (!bank_active[target]) continue;
          rule("RAS", bank_act[target], t.ras, "PRE after ACT");
          rule("RTP", bank_rd[target], t.rtp, "PRE after RD");
          rule("WR_PRE", bank_wr[target], t.wr_pre, "PRE after write");
          bank_active[target] = 0;
        end
        if (kind == KindPre) bank_pre[bank] = now;
        else pre_all = now;
      end
      KindRefPb: begin
        if (bank_active[bank]) fail($sformatf("REF of open bank %0d", bank));
        rule("RP_PB", bank_pre[bank], t.rp_pb, "REF after PRE of the bank");
        rule("RP_AB", pre_all, t.rp_ab, "REF after PRE all");
        rule("PBR2PBR", last_refpb, t.pbr2pbr, "REF per bank after REF per bank");
        bank_refpb[bank] = now;
        last_refpb = now;
        debt -= 1;
        refpb_count++;
        debt_track();
      end
      KindRefAb: begin
        if (!all_banks_idle()) fail("REF all banks with a bank open");
        precharge_rules("REF all banks");
        last_refab = now;
        debt -= 8;
        refab_count++;
        debt_track();
      end
      KindMrw: begin
        if (!all_banks_idle()) fail($sformatf("MRW MR%0d with a bank open", ma));
        precharge_rules($sformatf("MRW MR%0d", ma));
        last_mrw = now;
        if (ma == 13) begin
          if ((op & 8'h37) != 0) fail($sformatf("MR13 written with %h, other bits not zero", op));
          if (op[7] != mr13[7]) begin
            if (!op[3]) fail("FSP-OP moved with VRCG at normal current");
            if (!mr2_written[op[7]]) fail("FSP-OP moved to a set point never programmed");
            fc_waiting = 1;
            fc_from = now;
            fc_value = t.fc;
          end
          mr13 = op;
        end else if (fsp_mr(ma)) begin
          mr_fsp[fsp_wr()][ma] = op;
          if (ma == 2) mr2_written[fsp_wr()] = 1;
        end else begin
          mr_fsp[0][ma] = op;
          mr_fsp[1][ma] = op;
        end
      end
      KindMrr: begin
        rule("WTR", last_wr, t.wtr, "MRR after write");
        last_mrr = now;
        mrr_count++;
        slot.mrr = 1;
        slot.mask_write = 0;
        slot.bank = 0;
        slot.row = 0;
        slot.col = 0;
        if (ma == 4) begin
          slot.mr_value = mr4_value;
          pending_rate = int'(mr4_value[2:0]);
          pending_rate_at = now + t.rl + (fixed_latency > 0 ? fixed_latency : t.rdlat_max);
        end else if (ma == 13) begin
          slot.mr_value = mr13;
        end else begin
          slot.mr_value = mr_fsp[fsp_op()][ma];
        end
        book(1, t.rl, 2, slot);
      end
      KindSre: begin
        if (!all_banks_idle()) fail("SRE with a bank open");
        precharge_rules("SRE");
        in_sr = 1;
        last_sre = now;
      end
      KindSrx: begin
        if (!in_sr) fail("SRX outside self-refresh");
        rule("SR", last_sre, t.sr, "SRX after SRE");
        in_sr = 0;
        last_srx = now;
      end
      KindZqStart: begin
        if (!all_banks_idle()) fail("ZQCAL START with a bank open");
        precharge_rules("ZQCAL START");
        last_zq_start = now;
      end
      KindZqLatch: begin
        if (!all_banks_idle()) fail("ZQCAL LATCH with a bank open");
        precharge_rules("ZQCAL LATCH");
        if (last_zq_start == Never) fail("ZQCAL LATCH without START");
        rule("ZQCAL", last_zq_start, t.zqcal, "ZQCAL LATCH after START");
        last_zq_start = Never;
        last_zq_latch = now;
        if (!initialized) begin
          initialized = 1;
          check_mrs(clock_set, "end of initialization");
        end
      end
      default: ;
    endcase
    slack_step(kind);
    last_command = now;
  endfunction

  // CKE, reset and data of one DFI clock
  function automatic void step();
    int bank;
    int row;
    int col;
    bit bl32;
    bit all_banks;
    int ma;
    logic [7:0] op;
    kind_t kind;

    // Reset; nothing is checked before the controller drives its outputs from reset
    if (!active || $isunknown(reset_n)) return;
    if (reset_n !== reset_q) begin
      if (!reset_n) begin
        reset_fall = now;
        device_reset();
      end else begin
        reset_rise = now;
        checks++;
        if (reset_fall != Never && now - reset_fall < longint'(init_wait_reset) * 64) begin
          fail($sformatf(
               "RESET_n low for %0d DFI clocks, needs %0d", now - reset_fall, init_wait_reset * 64
               ));
        end
      end
      reset_q = reset_n;
    end

    // Clock changes of the PHY
    if (clock_set !== clock_set_q) begin
      if (initialized) check_mrs(int'(clock_set), "clock change");
      slack_clock_moved = 1;
      clock_set_q = clock_set;
    end
    if (init_complete && !init_complete_q && fc_waiting) fc_from = now;
    if (init_complete && !init_complete_q && fc_waiting) fc_value = tm().fc;
    init_complete_q = init_complete;

    // CKE
    if (cke !== {NumPhases{cke[0]}}) fail($sformatf("CKE differs between phases: %b", cke));
    if (cke[0] !== cke_q) begin
      checks++;
      if (!reset_n && cke[0]) fail("CKE raised while RESET_n is low");
      rule("CKE", last_cke_change, tm().cke, "CKE change after CKE change");
      if (cke[0]) begin
        if (in_sr) rule("SR", last_sre, tm().sr, "CKE rise after SRE");
        if (!initialized && reset_rise != Never && first_after_reset) begin
          init_cke_rise = 1;
          if (now - reset_rise < longint'(init_wait_cke) * 64) begin
            fail($sformatf(
                 "CKE raised %0d DFI clocks after RESET_n, needs %0d",
                 now - reset_rise,
                 init_wait_cke * 64
                 ));
          end
        end
        last_cke_rise = now;
      end else begin
        if (rd_slot.size() != 0 || wr_slot.size() != 0) fail("CKE lowered with data in flight");
      end
      last_cke_change = now;
      cke_q = cke[0];
    end

    // Command
    if (cs[0]) begin
      kind = decode(bank, row, col, bl32, all_banks, ma, op);
      if (kind != KindBad) execute(kind, bank, row, col, bl32, all_banks, ma, op);
    end else if (cs !== '0) begin
      fail($sformatf("CS pattern %b does not start at phase 0", cs));
    end

    debt_step();
    data_step();
  endfunction

  // Write data in, read data out
  function automatic void data_step();
    slot_t slot;
    logic [LineBits-1:0] line;
    longint key;
    word_t word;
    int latency;
    next_rddata = '0;
    next_valid  = 1'b0;

    // Write data at WL
    checks++;
    if (wrdata_en !== wr_slot.exists(now)) begin
      fail($sformatf(
           "dfi_wrdata_en %b where %s",
           wrdata_en,
           wr_slot.exists(
               now
           ) ? "write data is due" : "no write data is due"
           ));
    end
    if (wr_slot.exists(now)) begin
      slot = wr_slot[now];
      wr_slot.delete(now);
      if (wrdata_en) begin
        int offset;
        if (!slot.mask_write && wrdata_mask !== '0) fail("data mask set outside MASK WRITE");
        line   = mem_line(slot.bank, slot.row, slot.col[9:5]);
        offset = (slot.col[4] ? 32 : 0) + slot.word * 16;
        for (int index = 0; index < 16; index++) begin
          if (!wrdata_mask[index]) line[(offset+index)*8+:8] = wrdata[index*8+:8];
        end
        mem[mem_key(slot.bank, slot.row, slot.col[9:5])] = line;
        wr_words++;
      end
    end

    // Read data due at RL
    checks++;
    if (rddata_en !== rd_slot.exists(now)) begin
      fail($sformatf(
           "dfi_rddata_en %b where %s",
           rddata_en,
           rd_slot.exists(
               now
           ) ? "read data is due" : "no read data is due"
           ));
    end
    if (rd_slot.exists(now)) begin
      slot = rd_slot[now];
      rd_slot.delete(now);
      if (slot.mrr) begin
        word.data = '0;
        if (slot.word == 0) word.data[7:0] = slot.mr_value;
      end else begin
        line = mem_line(slot.bank, slot.row, slot.col[9:5]);
        word.data = line[((slot.col[4]?32 : 0)+slot.word*16)*8+:DfiDataWidth];
        rd_words++;
      end
      if (slot.word == 0) begin
        latency = fixed_latency > 0 ? fixed_latency : (tm().rdlat_max > 0 ? tm().rdlat_max : 1);
        if (delay_line > 0) begin
          latency += delay_line;
          $display("lpddr4 %0d: read word at DFI clock %0d delayed by %0d", Channel, now,
                   delay_line);
          delay_line = 0;
        end
        word.release_cycle = now + latency - 1;
      end else begin
        word.release_cycle = now;
      end
      if (word.release_cycle <= last_release) word.release_cycle = last_release + 1;
      if (drop_words > 0 && drop_skip > 0) begin
        drop_skip--;
        last_release = word.release_cycle;
        ret_q.push_back(word);
      end else if (drop_words > 0) begin
        $display("lpddr4 %0d: read word at DFI clock %0d dropped", Channel, now);
        drop_words--;
      end else begin
        last_release = word.release_cycle;
        ret_q.push_back(word);
      end
    end

    // Return the oldest word whose time has come
    if (ret_q.size() != 0 && ret_q[0].release_cycle <= now) begin
      word = ret_q.pop_front();
      next_rddata = word.data;
      next_valid = 1'b1;
    end
  endfunction

  initial begin
    if (!$value$plusargs("dram_trace=%d", verbose_from)) verbose_from = -1;
    rddata = '0;
    rddata_valid = 1'b0;
    device_reset();
    first_after_reset = 0;
  end

  always @(posedge clk) begin
    next_rddata = '0;
    next_valid  = 1'b0;
    step();
    rddata <= next_rddata;
    rddata_valid <= next_valid;
    now <= now + 1;
  end

  // Counts of this channel
  function automatic void report();
    $display(
        "lpddr4 %s: %0d commands, %0d checks, %0d errors, %0d read words, %0d write words, %0d REFab, %0d REFpb, %0d MRR, debt %0d..%0d",
        Channel == 0 ? "A" : "B", commands, checks, errors, rd_words, wr_words, refab_count,
        refpb_count, mrr_count, debt_min, debt_max);
  endfunction

endmodule
