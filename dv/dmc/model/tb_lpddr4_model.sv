// LPDDR4 model self-test

module tb_lpddr4_model;

  import lnd_dmc_pkg::*;

  logic clk = 1'b0;
  logic [FreqSetWidth-1:0] clock_set = '0;
  logic init_complete = 1'b1;
  logic reset_n;
  logic [NumPhases-1:0] cke;
  logic [NumPhases-1:0] cs;
  logic [NumPhases-1:0][CaWidth-1:0] address;
  logic wrdata_en;
  logic [DfiDataWidth-1:0] wrdata;
  logic [DfiMaskWidth-1:0] wrdata_mask;
  logic rddata_en;
  logic [DfiDataWidth-1:0] rddata;
  logic rddata_valid;

  int passed = 0;
  int failed = 0;
  longint tb_now = 0;
  timing_t t;
  set_mrs_t mrs[2];

  // Data the driver puts on the bus at a given model clock
  typedef struct {
    logic [DfiDataWidth-1:0] data;
    logic [DfiMaskWidth-1:0] mask;
  } wr_word_t;
  wr_word_t wr_at[longint];
  bit rd_at[longint];
  logic [DfiDataWidth-1:0] rd_seen[$];
  longint rd_seen_at[$];
  longint rd_en_seen[$];

  lnd_lpddr4_model #(
      .Channel(0)
  ) u_model (
      .clk          (clk),
      .clock_set    (clock_set),
      .init_complete(init_complete),
      .reset_n      (reset_n),
      .cke          (cke),
      .cs           (cs),
      .address      (address),
      .wrdata_en    (wrdata_en),
      .wrdata       (wrdata),
      .wrdata_mask  (wrdata_mask),
      .rddata_en    (rddata_en),
      .rddata       (rddata),
      .rddata_valid (rddata_valid)
  );

  always #5 clk = ~clk;

  always @(posedge clk) tb_now <= tb_now + 1;

  // Drive data enables for the next sample
  always @(posedge clk) begin
    longint next;
    next = tb_now + 1;
    if (wr_at.exists(next)) begin
      wrdata_en <= 1'b1;
      wrdata <= wr_at[next].data;
      wrdata_mask <= wr_at[next].mask;
      wr_at.delete(next);
    end else begin
      wrdata_en <= 1'b0;
      wrdata <= '0;
      wrdata_mask <= '0;
    end
    rddata_en <= rd_at.exists(next);
    if (rd_at.exists(next)) begin
      rd_at.delete(next);
      rd_en_seen.push_back(next);
    end
    if (rddata_valid) begin
      rd_seen.push_back(rddata);
      rd_seen_at.push_back(tb_now);
    end
  end

  // One command in the next DFI clock; returns the model clock that samples it
  task automatic send(input logic [5:0] c1, input logic [5:0] c2, input logic [5:0] c3,
                      input logic [5:0] c4, input bit four, output longint at);
    at = tb_now + 1;
    cs <= four ? 4'b0101 : 4'b0001;
    address <= {c4, c3, c2, c1};
    @(posedge clk);
    cs <= '0;
    address <= '0;
  endtask

  task automatic raw(input logic [3:0] pattern, input logic [5:0] c1, input logic [5:0] c2);
    cs <= pattern;
    address <= {6'b0, 6'b0, c2, c1};
    @(posedge clk);
    cs <= '0;
    address <= '0;
  endtask

  task automatic idle(input int clocks);
    repeat (clocks) @(posedge clk);
  endtask

  // Encoders of the command table
  task automatic act(input int bank, input int row);
    longint at;
    logic [16:0] r;
    r = 17'(row);
    send({r[15:12], 2'b01}, {r[11:10], r[16], 3'(bank)}, {r[9:6], 2'b11}, r[5:0], 1, at);
  endtask

  task automatic column(input logic [4:0] code, input bit bl, input int bank, input int col,
                        output longint at);
    logic [9:0] c;
    c = 10'(col);
    send({bl, code}, {1'b0, c[9], 1'b0, 3'(bank)}, {c[8], 5'b10010}, c[7:2], 1, at);
  endtask

  task automatic rd(input int bank, input int col, input bit bl32);
    longint at;
    column(5'b00010, bl32, bank, col, at);
    for (int word = 0; word < (bl32 ? 4 : 2); word++) rd_at[at+t.rl+word] = 1;
  endtask

  task automatic wr(input int bank, input int col, input bit bl32, input bit masked,
                    input logic [511:0] data, input logic [63:0] strb);
    longint at;
    int offset;
    column(masked ? 5'b01100 : 5'b00100, masked ? 1'b0 : bl32, bank, col, at);
    offset = col[4] ? 32 : 0;
    for (int word = 0; word < (bl32 ? 4 : 2); word++) begin
      wr_word_t w;
      w.data = data[(offset+word*16)*8+:128];
      w.mask = masked ? ~strb[offset+word*16+:16] : '0;
      wr_at[at+t.wl+word] = w;
    end
  endtask

  task automatic mrw(input int ma, input logic [7:0] op);
    longint at;
    send({op[7], 5'b00110}, 6'(ma), {op[6], 5'b10110}, op[5:0], 1, at);
  endtask

  task automatic mrr(input int ma);
    longint at;
    send({1'b0, 5'b01110}, 6'(ma), {1'b0, 5'b10010}, 6'b0, 1, at);
    for (int word = 0; word < 2; word++) rd_at[at+t.rl+word] = 1;
  endtask

  task automatic pre(input int bank, input bit all);
    longint at;
    send({all, 5'b10000}, {3'b0, 3'(bank)}, 6'b0, 6'b0, 0, at);
  endtask

  task automatic refresh(input int bank, input bit all);
    longint at;
    send({all, 5'b01000}, {3'b0, 3'(bank)}, 6'b0, 6'b0, 0, at);
  endtask

  task automatic simple(input logic [4:0] code);
    longint at;
    send({1'b0, code}, 6'b0, 6'b0, 6'b0, 0, at);
  endtask

  task automatic mpc(input logic [7:0] op);
    longint at;
    send({op[6], 5'b00000}, op[5:0], 6'b0, 6'b0, 0, at);
  endtask

  // Each step must raise exactly the flags it expects
  int errors_before;

  task automatic begin_step();
    idle(2);
    rd_seen.delete();
    rd_seen_at.delete();
    rd_en_seen.delete();
    errors_before = u_model.errors;
  endtask

  task automatic end_step(input string name, input int expected);
    int seen;
    idle(2);
    seen = u_model.errors - errors_before;
    if (seen == expected) begin
      passed++;
      $display("tb_lpddr4_model: %-34s %0d flagged as expected", name, seen);
    end else begin
      failed++;
      $error("tb_lpddr4_model: %s flagged %0d, expected %0d", name, seen, expected);
    end
  endtask

  task automatic check(input string name, input bit good);
    if (good) begin
      passed++;
      $display("tb_lpddr4_model: %-34s ok", name);
    end else begin
      failed++;
      $error("tb_lpddr4_model: %s failed", name);
    end
  endtask

  // Settle every timer before the next step
  task automatic quiet();
    idle(40);
  endtask

  task automatic init_device();
    reset_n <= 1'b0;
    cke <= '0;
    idle(70);
    reset_n <= 1'b1;
    idle(66);
    cke <= '1;
    idle(int'(t.xsr) + 1);
    mrw(13, 8'h00);
    idle(4);
    mrw(1, mrs[0].mr1);
    idle(4);
    mrw(2, mrs[0].mr2);
    idle(4);
    mrw(3, mrs[0].mr3);
    idle(4);
    mrw(11, mrs[0].mr11);
    idle(4);
    mrw(12, mrs[0].mr12);
    idle(4);
    mrw(14, mrs[0].mr14);
    idle(4);
    mrw(22, mrs[0].mr22);
    idle(4);
    mpc(8'h4F);
    idle(int'(t.zqcal));
    mpc(8'h51);
    idle(int'(t.zqlat) + 1);
  endtask

  initial begin
    logic [511:0] line;
    logic [511:0] back;
    logic [63:0] strb;
    int words;

    // Timing of the two sets used here
    t = '0;
    t.rcd = 4;
    t.rp_pb = 4;
    t.rp_ab = 5;
    t.ras = 8;
    t.rc = 12;
    t.rrd = 2;
    t.faw = 10;
    t.ccd = 2;
    t.ccdmw = 8;
    t.rtw = 6;
    t.wtr = 7;
    t.rtp = 3;
    t.wr_pre = 9;
    t.rfc_ab = 20;
    t.rfc_pb = 10;
    t.pbr2pbr = 6;
    t.mrw = 3;
    t.mrr = 2;
    t.xp = 3;
    t.cke = 3;
    t.sr = 5;
    t.xsr = 12;
    t.zqlat = 4;
    t.wl = 3;
    t.rl = 5;
    t.rdlat_max = 4;
    t.refi = 400;
    t.zqcal = 10;
    t.fc = 15;
    mrs[0] = '{
        mr1: 8'h11,
        mr2: 8'h3F,
        mr3: 8'h31,
        mr11: 8'h44,
        mr12: 8'h4D,
        mr14: 8'h4D,
        mr22: 8'h00,
        dfi_freq: 5'd3
    };
    mrs[1] = '{
        mr1: 8'h21,
        mr2: 8'h12,
        mr3: 8'h31,
        mr11: 8'h00,
        mr12: 8'h4D,
        mr14: 8'h4D,
        mr22: 8'h00,
        dfi_freq: 5'd0
    };
    for (int set = 0; set < NumFreqSets; set++) begin
      u_model.set_timing[set] = t;
      u_model.set_mrs[set] = mrs[set%2];
    end
    u_model.init_wait_reset = 1;
    u_model.init_wait_cke = 1;
    u_model.expect_errors = 1;
    reset_n = 1'b0;
    cke = '0;
    cs = '0;
    address = '0;
    wrdata_en = 1'b0;
    wrdata = '0;
    wrdata_mask = '0;
    rddata_en = 1'b0;

    // Legal initialization
    begin_step();
    init_device();
    end_step("initialization", 0);

    // Write a line, read it back
    begin_step();
    for (int word = 0; word < 16; word++) line[word*32+:32] = $urandom();
    act(1, 'h1234);
    idle(int'(t.rcd) - 1);
    wr(1, 5 << 5, 1, 0, line, '1);
    idle(int'(t.wtr) - 1);
    rd(1, 5 << 5, 1);
    idle(30);
    end_step("write then read of a line", 0);
    back = {rd_seen[3], rd_seen[2], rd_seen[1], rd_seen[0]};
    check("read data equals written data", rd_seen.size() == 4 && back == line);
    check("read latency equals RDLAT_MAX", rd_seen_at[0] - rd_en_seen[0] == t.rdlat_max);
    rd_seen.delete();
    rd_seen_at.delete();
    rd_en_seen.delete();

    // Mask write of the upper half, then read the half back
    begin_step();
    idle(int'(t.rtw));
    strb = '0;
    strb[40+:8] = '1;
    wr(1, (5 << 5) | 16, 0, 1, ~line, strb);
    idle(int'(t.wtr) - 1);
    rd(1, (5 << 5) | 16, 0);
    idle(30);
    end_step("mask write and BL16 read", 0);
    back = line;
    back[40*8+:64] = ~line[40*8+:64];
    check("mask write changes only its bytes",
          rd_seen.size() == 2 && {rd_seen[1], rd_seen[0]} == back[256+:256]);
    rd_seen.delete();

    // Timing violations, one at a time
    begin_step();
    pre(1, 0);
    idle(int'(t.rp_pb) - 2);
    act(1, 7);
    end_step("ACT early after PRE (RP_PB)", 1);
    quiet();

    begin_step();
    pre(1, 0);
    idle(int'(t.rp_pb));
    act(1, 8);
    rd(1, 0, 1);
    end_step("RD right after ACT (RCD)", 1);
    quiet();

    begin_step();
    act(2, 9);
    act(3, 9);
    end_step("ACT to another bank (RRD)", 1);
    quiet();

    begin_step();
    act(2, 11);
    end_step("ACT to an open bank", 1);
    quiet();

    begin_step();
    pre(0, 1);
    idle(int'(t.rp_ab) + 1);
    act(4, 1);
    idle(1);
    pre(4, 0);
    end_step("PRE early after ACT (RAS)", 1);
    quiet();

    begin_step();
    for (int bank = 0; bank < 5; bank++) begin
      act(bank, 3);
      idle(int'(t.rrd) - 1);
    end
    end_step("fifth ACT in the window (FAW)", 1);
    quiet();

    begin_step();
    rd(0, 0, 0);
    idle(int'(t.ccd) - 2);
    rd(1, 0, 0);
    end_step("RD after RD (CCD, bus overlap)", 2);
    quiet();

    begin_step();
    rd(0, 0, 1);
    idle(2 * int'(t.ccd) - 1);
    rd(1, 0, 1);
    end_step("RD after BL32 RD at twice CCD", 0);
    quiet();

    begin_step();
    wr(0, 0, 1, 0, line, '1);
    idle(4);
    rd(0, 0, 1);
    end_step("RD after WR (WTR)", 1);
    quiet();

    begin_step();
    rd(0, 0, 1);
    idle(4);
    wr(0, 0, 1, 0, line, '1);
    end_step("WR after RD (RTW)", 1);
    quiet();

    begin_step();
    wr(2, 0, 0, 1, line, 64'h1);
    idle(4);
    wr(2, 32, 0, 1, line, 64'h1);
    end_step("MWR after MWR of a bank (CCDMW)", 1);
    quiet();

    begin_step();
    rd(3, 0, 1);
    idle(1);
    pre(3, 0);
    end_step("PRE after RD (RTP)", 1);
    quiet();

    begin_step();
    wr(4, 0, 1, 0, line, '1);
    idle(5);
    pre(4, 0);
    end_step("PRE after WR (WR_PRE)", 1);
    quiet();

    begin_step();
    refresh(0, 0);
    end_step("REF of an open bank", 1);
    quiet();

    begin_step();
    refresh(0, 1);
    end_step("REF all banks with banks open", 1);
    quiet();

    begin_step();
    mrw(3, 8'h31);
    end_step("MRW with banks open", 1);
    quiet();

    // Commands that need every bank idle, early after a precharge
    begin_step();
    pre(0, 1);
    idle(int'(t.rp_ab) - 2);
    mrw(3, 8'h31);
    end_step("MRW early after PRE all (RP_AB)", 1);
    quiet();

    begin_step();
    act(2, 5);
    idle(int'(t.ras));
    pre(2, 0);
    idle(int'(t.rp_pb) - 2);
    mpc(8'h4F);
    idle(int'(t.zqcal));
    mpc(8'h51);
    end_step("ZQCAL START early after PRE (RP_PB)", 1);
    quiet();

    begin_step();
    act(3, 5);
    idle(int'(t.ras));
    pre(3, 0);
    idle(int'(t.rp_pb) - 2);
    simple(5'b11000);
    idle(int'(t.sr) + 1);
    simple(5'b10100);
    idle(int'(t.xsr));
    end_step("SRE early after PRE (RP_PB)", 1);
    quiet();

    begin_step();
    act(4, 5);
    idle(int'(t.ras));
    pre(4, 0);
    idle(int'(t.rp_pb));
    refresh(0, 1);
    idle(int'(t.rfc_ab));
    end_step("REF all banks after RP_PB", 0);
    quiet();

    begin_step();
    pre(0, 1);
    idle(int'(t.rp_ab) - 1);
    refresh(4, 0);
    idle(int'(t.pbr2pbr) - 2);
    refresh(5, 0);
    end_step("REF per bank after REF (PBR2PBR)", 1);
    quiet();

    begin_step();
    refresh(6, 0);
    idle(int'(t.rrd) + 1);
    act(6, 2);
    end_step("ACT of a bank in refresh (RFC_PB)", 1);
    quiet();

    begin_step();
    pre(0, 1);
    idle(int'(t.rp_ab));
    refresh(0, 1);
    idle(5);
    act(0, 1);
    end_step("ACT during REF all banks (RFC_AB)", 1);
    quiet();

    begin_step();
    pre(0, 1);
    idle(int'(t.rp_ab));
    mrw(13, 8'h00);
    idle(1);
    mrr(4);
    end_step("MRR right after MRW (MRW)", 1);
    quiet();

    begin_step();
    u_model.mr4_value = 8'h05;
    mrr(4);
    idle(20);
    end_step("MRR of MR4", 0);
    check("MRR returns MR4 on DQ[7:0]",
          rd_seen.size() == 2 && rd_seen[0][7:0] == 8'h05 && u_model.reported_rate == 5);
    rd_seen.delete();
    u_model.mr4_value = 8'h03;
    mrr(4);
    idle(20);
    rd_seen.delete();

    begin_step();
    mpc(8'h51);
    end_step("ZQCAL LATCH without START", 1);
    quiet();

    begin_step();
    mpc(8'h4F);
    idle(2);
    mpc(8'h51);
    end_step("ZQCAL LATCH early (ZQCAL)", 1);
    quiet();

    begin_step();
    raw(4'b0011, 6'b010000, 6'b0);
    end_step("CS high in phase 1", 1);
    quiet();

    begin_step();
    raw(4'b0001, 6'b111110, 6'b0);
    end_step("unknown command encoding", 1);
    quiet();

    // Power-down and self-refresh
    begin_step();
    cke <= '0;
    idle(int'(t.cke) + 1);
    act(5, 1);
    end_step("command with CKE low", 1);
    quiet();

    begin_step();
    cke <= '1;
    idle(1);
    act(6, 1);
    end_step("command right after CKE rise (XP)", 1);
    quiet();

    begin_step();
    pre(0, 1);
    idle(int'(t.rp_ab));
    simple(5'b11000);
    idle(1);
    cke <= '0;
    idle(int'(t.sr) + 2);
    cke <= '1;
    idle(int'(t.xp));
    simple(5'b10100);
    idle(int'(t.xsr));
    end_step("self-refresh entry and exit", 0);
    quiet();

    begin_step();
    simple(5'b11000);
    idle(1);
    refresh(0, 1);
    end_step("REF in self-refresh", 1);
    quiet();

    simple(5'b10100);
    quiet();
    begin_step();
    simple(5'b11000);
    idle(1);
    simple(5'b10100);
    end_step("SRX early after SRE (SR)", 1);
    quiet();

    // Data bus protocol
    begin_step();
    act(0, 1);
    idle(int'(t.rcd));
    wr(0, 0, 1, 0, line, '1);
    wr_at.delete();
    idle(10);
    end_step("write data missing at WL", 4);
    quiet();

    begin_step();
    wr_at[tb_now+3] = '{data: '0, mask: '0};
    idle(6);
    end_step("write data without a write", 1);
    quiet();

    begin_step();
    rd(0, 0, 1);
    u_model.drop_words = 1;
    idle(30);
    end_step("dropped read word knob", 0);
    check("one read word dropped", rd_seen.size() == 3);
    rd_seen.delete();
    quiet();

    // Set points and the clock
    begin_step();
    pre(0, 1);
    idle(int'(t.rp_ab));
    mrw(13, 8'h48);
    idle(4);
    mrw(1, mrs[1].mr1);
    idle(4);
    mrw(2, mrs[1].mr2);
    idle(4);
    mrw(3, mrs[1].mr3);
    idle(4);
    mrw(11, mrs[1].mr11);
    idle(4);
    mrw(12, mrs[1].mr12);
    idle(4);
    mrw(14, mrs[1].mr14);
    idle(4);
    mrw(22, mrs[1].mr22);
    idle(4);
    mrw(13, 8'hC8);
    idle(4);
    act(0, 1);
    end_step("command inside FC", 3);
    quiet();

    begin_step();
    pre(0, 1);
    end_step("command on a clock of another set", 1);
    quiet();

    begin_step();
    init_complete <= 1'b0;
    idle(3);
    clock_set <= 2'd1;
    idle(3);
    init_complete <= 1'b1;
    idle(int'(t.fc) + 2);
    pre(0, 1);
    idle(int'(t.rp_ab) + 1);
    mrw(13, 8'hC0);
    idle(4);
    act(0, 1);
    end_step("clock matching the set point", 0);
    quiet();

    begin_step();
    pre(0, 1);
    idle(int'(t.rp_ab) + 1);
    mrw(13, 8'h00);
    idle(int'(t.fc) + 2);
    end_step("set point moved with VRCG low", 1);
    quiet();

    // Refresh debt
    begin_step();
    clock_set <= 2'd0;
    idle(2);
    mrw(13, 8'h00);
    idle(4);
    end_step("back to the first set point", 0);

    begin_step();
    u_model.debt = -60;
    refresh(0, 1);
    idle(int'(t.rfc_ab));
    end_step("refresh pulled in past -64", 1);
    quiet();

    begin_step();
    u_model.debt = 60;
    idle(400);
    end_step("refresh debt past +64", 1);

    $display("tb_lpddr4_model: %0d passed, %0d failed", passed, failed);
    u_model.report();
    $finish;
  end

  // Cycle watchdog, so that a hang ends as a failure
  int unsigned watchdog_cycles;
  int unsigned watchdog_limit;

  initial begin
    if (!$value$plusargs("max_cycles=%d", watchdog_limit)) watchdog_limit = 50000;
    watchdog_cycles = 0;
    forever begin
      @(posedge clk);
      watchdog_cycles++;
      if (watchdog_cycles >= watchdog_limit) begin
        failed++;
        $error("tb_lpddr4_model: no end after %0d cycles", watchdog_limit);
        $display("tb_lpddr4_model: %0d passed, %0d failed", passed, failed);
        $finish;
      end
    end
  end

  final $display("tb_lpddr4_model: ran %0d cycles", watchdog_cycles);

endmodule
