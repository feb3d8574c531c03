// Partition control unit testbench

module tb_part_ctrl;
  import lnd_pkg::*;

  parameter int RandomCycles = 40000;

  // Register map as documented
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegVersion = 12'h004;
  localparam logic [11:0] RegStatus = 12'h008;
  localparam logic [11:0] RegCommitCtrl = 12'h010;
  localparam logic [11:0] RegShadowReclaim = 12'h014;
  localparam logic [11:0] RegIrqStatus = 12'h020;
  localparam logic [11:0] RegIrqEnable = 12'h024;
  localparam logic [11:0] RegWbErrAddrLo = 12'h030;
  localparam logic [11:0] RegWbErrAddrHi = 12'h034;
  localparam logic [11:0] RegWbErrCount = 12'h038;
  localparam logic [11:0] RegShadowMask = 12'h040;
  localparam logic [11:0] RegMaintCmd = 12'h060;
  localparam logic [11:0] RegMaintLoLo = 12'h064;
  localparam logic [11:0] RegMaintLoHi = 12'h068;
  localparam logic [11:0] RegMaintHiLo = 12'h06C;
  localparam logic [11:0] RegMaintHiHi = 12'h070;
  localparam logic [11:0] RegPfBaseLo = 12'h074;
  localparam logic [11:0] RegPfBaseHi = 12'h078;
  localparam logic [11:0] RegPfCtrl = 12'h07C;
  localparam logic [11:0] RegActiveMask = 12'h080;
  localparam logic [11:0] RegEccErrAddrLo = 12'h0C0;
  localparam logic [11:0] RegEccErrAddrHi = 12'h0C4;
  localparam logic [11:0] RegEccErrCount = 12'h0C8;
  localparam logic [11:0] RegEccCorrCount = 12'h0CC;
  localparam logic [11:0] RegCounterCtrl = 12'h0D0;
  localparam logic [11:0] RegOccupancy = 12'h100;
  localparam logic [11:0] RegHitCount = 12'h120;
  localparam logic [31:0] IdValue = 32'h4C4E_4459;
  localparam logic [31:0] VersionValue = 32'h0001_0000;

  // Interrupt status bits
  localparam int CommitDoneBit = 0;
  localparam int WbErrBit = 1;
  localparam int MaintDoneBit = 2;
  localparam int MaintErrBit = 3;
  localparam int ReclaimDoneBit = 4;
  localparam int PrefillDoneBit = 5;
  localparam int PrefillErrBit = 6;
  localparam int EccErrBit = 7;
  localparam int IrqBits = 8;

  // Prefill queue depth and counter limits
  localparam int QueueDepth = 4;
  localparam int LogCountMax = 65535;
  localparam longint CorrCountMax = 64'hFFFF_FFFF;
  localparam int SliceLines = MaxSetsPerSlice * NumWays;

  typedef enum int {
    KindReserved,
    KindRo,
    KindRw,
    KindWo,
    KindW1c
  } reg_kind_e;

  // Events the testbench drives into the block, one cycle at a time
  typedef struct packed {
    logic frame_sync;
    logic maint_done;
    logic reclaim_done;
    logic maint_err;
    logic stash_done;
    logic stash_err;
    logic [NumSlices-1:0] wb_valid;
    wb_err_t [NumSlices-1:0] wb;
    logic [NumSlices-1:0] ecc_valid;
    ecc_err_t [NumSlices-1:0] ecc;
    logic [NumSlices-1:0] corr_valid;
    logic [NumSlices-1:0] hit_valid;
    part_id_t [NumSlices-1:0] hit_part;
  } events_t;

  logic clk;
  logic rst_n;
  logic psel;
  logic penable;
  logic pwrite;
  logic [ApbAddrWidth-1:0] paddr;
  logic [ApbDataWidth-1:0] pwdata;
  logic [ApbDataWidth-1:0] prdata;
  logic pready;
  logic pslverr;
  logic frame_sync;
  logic ctrl_clear_done;
  part_masks_t ctrl_port_masks;
  logic [NumSlices-1:0] slice_ctrl_wb_err_valid;
  wb_err_t [NumSlices-1:0] slice_ctrl_wb_err;
  logic [NumSlices-1:0] slice_ctrl_hit_valid;
  part_id_t [NumSlices-1:0] slice_ctrl_hit_part;
  part_occ_t [NumSlices-1:0] slice_ctrl_occ;
  logic [NumSlices-1:0] slice_ctrl_ecc_err_valid;
  ecc_err_t [NumSlices-1:0] slice_ctrl_ecc_err;
  logic [NumSlices-1:0] slice_ctrl_ecc_corr_valid;
  logic ctrl_maint_cmd_valid;
  maint_cmd_t ctrl_maint_cmd;
  logic ctrl_maint_reclaim_valid;
  part_masks_t ctrl_maint_reclaim_ways;
  logic maint_ctrl_busy;
  logic maint_ctrl_done;
  logic maint_ctrl_reclaim_done;
  logic maint_ctrl_err;
  logic ctrl_stash_desc_valid;
  pf_desc_t ctrl_stash_desc;
  logic stash_ctrl_full;
  logic stash_ctrl_busy;
  logic stash_ctrl_done;
  logic stash_ctrl_err;
  logic irq;

  events_t ev;
  events_t ev_background;
  events_t ev_in;
  part_occ_t [NumSlices-1:0] occ_direct;
  part_occ_t [NumSlices-1:0] occ_background;
  bit background;
  events_t hook_setup;
  events_t hook_access;
  bit force_busy;
  bit force_full;

  lnd_part_ctrl u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .psel                     (psel),
      .penable                  (penable),
      .pwrite                   (pwrite),
      .paddr                    (paddr),
      .pwdata                   (pwdata),
      .prdata                   (prdata),
      .pready                   (pready),
      .pslverr                  (pslverr),
      .frame_sync               (frame_sync),
      .ctrl_clear_done          (ctrl_clear_done),
      .ctrl_port_masks          (ctrl_port_masks),
      .slice_ctrl_wb_err_valid  (slice_ctrl_wb_err_valid),
      .slice_ctrl_wb_err        (slice_ctrl_wb_err),
      .slice_ctrl_hit_valid     (slice_ctrl_hit_valid),
      .slice_ctrl_hit_part      (slice_ctrl_hit_part),
      .slice_ctrl_occ           (slice_ctrl_occ),
      .slice_ctrl_ecc_err_valid (slice_ctrl_ecc_err_valid),
      .slice_ctrl_ecc_err       (slice_ctrl_ecc_err),
      .slice_ctrl_ecc_corr_valid(slice_ctrl_ecc_corr_valid),
      .ctrl_maint_cmd_valid     (ctrl_maint_cmd_valid),
      .ctrl_maint_cmd           (ctrl_maint_cmd),
      .ctrl_maint_reclaim_valid (ctrl_maint_reclaim_valid),
      .ctrl_maint_reclaim_ways  (ctrl_maint_reclaim_ways),
      .maint_ctrl_busy          (maint_ctrl_busy),
      .maint_ctrl_done          (maint_ctrl_done),
      .maint_ctrl_reclaim_done  (maint_ctrl_reclaim_done),
      .maint_ctrl_err           (maint_ctrl_err),
      .ctrl_stash_desc_valid    (ctrl_stash_desc_valid),
      .ctrl_stash_desc          (ctrl_stash_desc),
      .stash_ctrl_full          (stash_ctrl_full),
      .stash_ctrl_busy          (stash_ctrl_busy),
      .stash_ctrl_done          (stash_ctrl_done),
      .stash_ctrl_err           (stash_ctrl_err),
      .irq                      (irq)
  );

  int passed;
  int failed;
  int cycle;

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

  // Maintenance engine stand-in: runs commands and reclaims one at a time
  bit maint_jobs[$];
  int maint_left;
  bit maint_hold;
  int maint_min;
  int maint_max;
  int maint_err_pct;
  logic maint_busy_q;
  logic maint_done_q;
  logic maint_reclaim_done_q;
  logic maint_err_q;

  always @(posedge clk or negedge rst_n) begin : maint_engine
    bit reclaim;
    if (!rst_n) begin
      maint_jobs.delete();
      maint_left = 0;
      maint_busy_q <= 1'b0;
      maint_done_q <= 1'b0;
      maint_reclaim_done_q <= 1'b0;
      maint_err_q <= 1'b0;
    end else begin
      maint_done_q <= 1'b0;
      maint_reclaim_done_q <= 1'b0;
      maint_err_q <= 1'b0;
      if (maint_jobs.size() != 0 && !maint_hold) begin
        if (maint_left == 0) begin
          reclaim = maint_jobs.pop_front();
          maint_done_q <= !reclaim;
          maint_reclaim_done_q <= reclaim;
          maint_err_q <= chance(maint_err_pct);
          maint_left = between(maint_min, maint_max);
        end else begin
          maint_left--;
        end
      end
      if (maint_jobs.size() == 0) begin
        maint_left = between(maint_min, maint_max);
      end
      if (ctrl_maint_reclaim_valid) begin
        maint_jobs.push_back(1'b1);
      end
      if (ctrl_maint_cmd_valid) begin
        maint_jobs.push_back(1'b0);
      end
      maint_busy_q <= maint_jobs.size() != 0;
    end
  end

  // Prefill engine stand-in: a queue of four descriptors done in order
  int   stash_count;
  int   stash_left;
  bit   stash_hold;
  int   stash_min;
  int   stash_max;
  int   stash_err_pct;
  logic stash_full_q;
  logic stash_busy_q;
  logic stash_done_q;
  logic stash_err_q;

  always @(posedge clk or negedge rst_n) begin : stash_engine
    if (!rst_n) begin
      stash_count = 0;
      stash_left  = 0;
      stash_full_q <= 1'b0;
      stash_busy_q <= 1'b0;
      stash_done_q <= 1'b0;
      stash_err_q  <= 1'b0;
    end else begin
      stash_done_q <= 1'b0;
      stash_err_q  <= 1'b0;
      if (stash_count != 0 && !stash_hold) begin
        if (stash_left == 0) begin
          stash_count--;
          stash_done_q <= 1'b1;
          stash_err_q  <= chance(stash_err_pct);
          stash_left = between(stash_min, stash_max);
        end else begin
          stash_left--;
        end
      end
      if (stash_count == 0) begin
        stash_left = between(stash_min, stash_max);
      end
      if (ctrl_stash_desc_valid) begin
        check(stash_count < QueueDepth, "descriptor sent to a full queue");
        stash_count++;
      end
      stash_full_q <= stash_count >= QueueDepth;
      stash_busy_q <= stash_count != 0;
    end
  end

  // Inputs of the block, from the directed sequence or the background
  assign ev_in = background ? ev_background : ev;
  assign slice_ctrl_occ = background ? occ_background : occ_direct;
  assign frame_sync = ev_in.frame_sync;
  assign slice_ctrl_wb_err_valid = ev_in.wb_valid;
  assign slice_ctrl_wb_err = ev_in.wb;
  assign slice_ctrl_ecc_err_valid = ev_in.ecc_valid;
  assign slice_ctrl_ecc_err = ev_in.ecc;
  assign slice_ctrl_ecc_corr_valid = ev_in.corr_valid;
  assign slice_ctrl_hit_valid = ev_in.hit_valid;
  assign slice_ctrl_hit_part = ev_in.hit_part;
  assign maint_ctrl_busy = maint_busy_q || force_busy;
  assign maint_ctrl_done = maint_done_q || ev_in.maint_done;
  assign maint_ctrl_reclaim_done = maint_reclaim_done_q || ev_in.reclaim_done;
  assign maint_ctrl_err = maint_err_q || ev_in.maint_err;
  assign stash_ctrl_full = stash_full_q || force_full;
  assign stash_ctrl_busy = stash_busy_q || force_full;
  assign stash_ctrl_done = stash_done_q || ev_in.stash_done;
  assign stash_ctrl_err = stash_err_q || ev_in.stash_err;

  // Reference registers
  logic [15:0] model_shadow[NumParts];
  logic [15:0] model_active[NumParts];
  logic [NumParts-1:0] model_reclaim;
  logic model_arm;
  logic [IrqBits-1:0] model_status;
  logic [IrqBits-1:0] model_enable;
  logic [33:0] model_wb_addr;
  int model_wb_count;
  logic [33:0] model_ecc_addr;
  logic [1:0] model_ecc_kind;
  int model_ecc_count;
  longint model_corr;
  logic [31:0] model_hits[NumParts];
  logic [NumSlices-1:0] model_hit_stage_valid;
  part_id_t model_hit_stage_part[NumSlices];
  logic [6:0] model_maint_cmd;
  logic [33:0] model_maint_lo;
  logic [33:0] model_maint_hi;
  logic [33:0] model_pf_base;
  logic model_ready;
  logic [31:0] model_rdata;
  logic model_err;

  // What the run met
  int commits;
  int frame_syncs_ignored;
  int errors_logged;
  int ecc_logged;
  int slverr_seen;
  int irq_cycles;
  int cmds_sent;
  int cmds_refused_busy;
  int descs_sent;
  int descs_refused_full;
  int reclaims_sent;
  int hits_seen;
  int status_seen[IrqBits];
  maint_cmd_t last_cmd;
  pf_desc_t last_desc;
  part_masks_t last_reclaim;

  // Background stimulus rates in percent
  int rate_frame_sync;
  int rate_wb_err;
  int rate_ecc_err;
  int rate_corr;
  int rate_hit;
  int rate_occ;
  int rate_done;

  function automatic bit in_bank(logic [11:0] addr, logic [11:0] base);
    return addr[1:0] == 2'b00 && addr >= base && addr < base + 12'(4 * NumParts);
  endfunction

  function automatic int bank_index(logic [11:0] addr, logic [11:0] base);
    return int'(addr - base) / 4;
  endfunction

  function automatic reg_kind_e reg_kind(logic [11:0] addr);
    if (addr[1:0] != 2'b00) begin
      return KindReserved;
    end
    if (in_bank(addr, RegShadowMask)) begin
      return KindRw;
    end
    if (in_bank(
            addr, RegActiveMask
        ) || in_bank(
            addr, RegOccupancy
        ) || in_bank(
            addr, RegHitCount
        )) begin
      return KindRo;
    end
    case (addr)
      RegId, RegVersion, RegStatus, RegWbErrAddrLo, RegWbErrAddrHi, RegWbErrCount,
          RegEccErrAddrLo, RegEccErrAddrHi, RegEccErrCount, RegEccCorrCount:
      return KindRo;
      RegCommitCtrl, RegShadowReclaim, RegIrqEnable, RegMaintCmd, RegMaintLoLo, RegMaintLoHi,
          RegMaintHiLo, RegMaintHiHi, RegPfBaseLo, RegPfBaseHi:
      return KindRw;
      RegIrqStatus: return KindW1c;
      RegPfCtrl, RegCounterCtrl: return KindWo;
      default: return KindReserved;
    endcase
  endfunction

  // Low and high words of a line address as the map shows them
  function automatic logic [31:0] lo_word(logic [33:0] line);
    return {line[25:0], 6'b0};
  endfunction

  function automatic logic [31:0] hi_word(logic [33:0] line);
    return {24'b0, line[33:26]};
  endfunction

  function automatic logic [31:0] model_read(logic [11:0] addr);
    int sum;
    if (in_bank(addr, RegShadowMask)) begin
      return {16'b0, model_shadow[bank_index(addr, RegShadowMask)]};
    end
    if (in_bank(addr, RegActiveMask)) begin
      return {16'b0, model_active[bank_index(addr, RegActiveMask)]};
    end
    if (in_bank(addr, RegOccupancy)) begin
      sum = 0;
      for (int slice = 0; slice < NumSlices; slice++) begin
        sum += int'(slice_ctrl_occ[slice][bank_index(addr, RegOccupancy)]);
      end
      return 32'(sum);
    end
    if (in_bank(addr, RegHitCount)) begin
      return model_hits[bank_index(addr, RegHitCount)];
    end
    case (addr)
      RegId: return IdValue;
      RegVersion: return VersionValue;
      RegStatus: return {28'b0, stash_ctrl_full, stash_ctrl_busy, maint_ctrl_busy, ctrl_clear_done};
      RegCommitCtrl: return {31'b0, model_arm};
      RegShadowReclaim: return {24'b0, model_reclaim};
      RegIrqStatus: return {24'b0, model_status};
      RegIrqEnable: return {24'b0, model_enable};
      RegWbErrAddrLo: return lo_word(model_wb_addr);
      RegWbErrAddrHi: return hi_word(model_wb_addr);
      RegWbErrCount: return 32'(model_wb_count);
      RegMaintCmd: return {25'b0, model_maint_cmd};
      RegMaintLoLo: return lo_word(model_maint_lo);
      RegMaintLoHi: return hi_word(model_maint_lo);
      RegMaintHiLo: return lo_word(model_maint_hi);
      RegMaintHiHi: return hi_word(model_maint_hi);
      RegPfBaseLo: return lo_word(model_pf_base);
      RegPfBaseHi: return hi_word(model_pf_base);
      RegEccErrAddrLo: return lo_word(model_ecc_addr);
      RegEccErrAddrHi: return hi_word(model_ecc_addr) | {14'b0, model_ecc_kind, 16'b0};
      RegEccErrCount: return 32'(model_ecc_count);
      RegEccCorrCount: return model_corr[31:0];
      default: return 32'b0;
    endcase
  endfunction

  task automatic model_reset();
    for (int part = 0; part < NumParts; part++) begin
      model_shadow[part] = 16'hFFFF;
      model_active[part] = 16'hFFFF;
      model_hits[part]   = '0;
    end
    model_reclaim = '0;
    model_arm = 1'b0;
    model_status = '0;
    model_enable = '0;
    model_wb_addr = '0;
    model_wb_count = 0;
    model_ecc_addr = '0;
    model_ecc_kind = '0;
    model_ecc_count = 0;
    model_corr = 0;
    model_hit_stage_valid = '0;
    for (int slice = 0; slice < NumSlices; slice++) begin
      model_hit_stage_part[slice] = '0;
    end
    model_maint_cmd = '0;
    model_maint_lo = '0;
    model_maint_hi = '0;
    model_pf_base = '0;
    model_ready = 1'b0;
    model_rdata = '0;
    model_err = 1'b0;
  endtask

  // Wait for the end of a cycle
  task automatic tick();
    @(negedge clk);
    cycle++;
  endtask

  // Background stimulus, changed after every clock edge while enabled
  always @(posedge clk) begin : background_stimulus
    events_t next;
    next = '0;
    next.frame_sync = chance(rate_frame_sync);
    for (int slice = 0; slice < NumSlices; slice++) begin
      next.wb_valid[slice] = chance(rate_wb_err);
      next.wb[slice].line_addr = line_addr_t'({$urandom, $urandom});
      next.ecc_valid[slice] = chance(rate_ecc_err);
      next.ecc[slice].line_addr = line_addr_t'({$urandom, $urandom});
      next.ecc[slice].kind = ecc_kind_e'($urandom % 3);
      next.corr_valid[slice] = chance(rate_corr);
      next.hit_valid[slice] = chance(rate_hit);
      next.hit_part[slice] = part_id_t'($urandom);
    end
    next.maint_done = chance(rate_done);
    next.reclaim_done = chance(rate_done);
    next.maint_err = chance(50);
    next.stash_done = chance(rate_done);
    next.stash_err = chance(50);
    ev_background <= next;
    if (chance(rate_occ)) begin
      for (int slice = 0; slice < NumSlices; slice++) begin
        for (int part = 0; part < NumParts; part++) begin
          occ_background[slice][part] <= occ_count_t'(chance(10) ? SliceLines : $urandom % 3000);
        end
      end
    end
  end

  // Compare the outputs just before each clock edge, then advance the reference
  always @(posedge clk) begin : monitor
    bit complete;
    bit write_ok;
    bit sw_commit;
    bit do_commit;
    bit expect_cmd;
    bit expect_desc;
    bit expect_reclaim;
    bit clear_hits;
    bit clear_corr;
    bit refuse;
    reg_kind_e kind;
    part_masks_t lost;
    maint_cmd_t cmd;
    pf_desc_t desc;
    int new_errors;
    int new_ecc;
    int new_corr;
    logic [33:0] first_addr;
    ecc_err_t first_ecc;
    logic [IrqBits-1:0] clear_bits;
    logic [IrqBits-1:0] set_bits;

    // Outputs of this cycle
    check(pready === model_ready, $sformatf("pready is %b", pready));
    for (int part = 0; part < NumParts; part++) begin
      check(ctrl_port_masks[part] === model_active[part], $sformatf(
            "active mask %0d is %h, expected %h", part, ctrl_port_masks[part], model_active[part]));
    end
    check(irq === |(model_status & model_enable), $sformatf("irq is %b", irq));
    if (irq) begin
      irq_cycles++;
    end
    complete = psel && penable && model_ready;
    if (complete) begin
      check(pslverr === model_err, $sformatf(
            "pslverr at %h is %b, expected %b", paddr, pslverr, model_err));
      // Reads return the value of the completing cycle
      if (!pwrite) begin
        model_rdata = (reg_kind(paddr) == KindReserved) ? 32'b0 : model_read(paddr);
        check(prdata === model_rdata, $sformatf(
              "read of %h gave %h, expected %h", paddr, prdata, model_rdata));
      end
      if (pslverr) begin
        slverr_seen++;
      end
    end
    if (!rst_n) begin
      check(!pready && !irq, "pready or irq high in reset");
    end

    // Commands, descriptors and reclaims of this cycle
    write_ok  = complete && pwrite && !model_err;
    sw_commit = write_ok && paddr == RegCommitCtrl && pwdata[1];
    do_commit = (model_arm && frame_sync) || sw_commit;
    for (int part = 0; part < NumParts; part++) begin
      lost[part] = model_reclaim[part] ? model_active[part] & ~model_shadow[part] : '0;
    end
    expect_reclaim = do_commit && lost != '0;
    expect_cmd = write_ok && paddr == RegMaintCmd;
    expect_desc = write_ok && paddr == RegPfCtrl;
    cmd = '{
        clean: pwdata[0],
        invalidate: pwdata[1],
        match: pwdata[2] ? MatchRange : MatchPart,
        part: pwdata[6:4],
        lo: model_maint_lo,
        hi: model_maint_hi,
        reclaim_ways: '0
    };
    desc = '{base: model_pf_base, lines: pwdata[15:0], part: pwdata[18:16]};
    if (rst_n) begin
      check(ctrl_maint_reclaim_valid === expect_reclaim, $sformatf(
            "reclaim pulse is %b, expected %b", ctrl_maint_reclaim_valid, expect_reclaim));
      if (expect_reclaim) begin
        check(ctrl_maint_reclaim_ways === lost, $sformatf(
              "reclaim ways %h, expected %h", ctrl_maint_reclaim_ways, lost));
        reclaims_sent++;
        last_reclaim = ctrl_maint_reclaim_ways;
      end
      check(ctrl_maint_cmd_valid === expect_cmd, $sformatf(
            "command pulse is %b, expected %b", ctrl_maint_cmd_valid, expect_cmd));
      if (expect_cmd) begin
        check(ctrl_maint_cmd === cmd, $sformatf("command %p, expected %p", ctrl_maint_cmd, cmd));
        cmds_sent++;
        last_cmd = ctrl_maint_cmd;
      end
      check(ctrl_stash_desc_valid === expect_desc, $sformatf(
            "descriptor pulse is %b, expected %b", ctrl_stash_desc_valid, expect_desc));
      if (expect_desc) begin
        check(ctrl_stash_desc === desc, $sformatf(
              "descriptor %p, expected %p", ctrl_stash_desc, desc));
        descs_sent++;
        last_desc = ctrl_stash_desc;
      end
    end

    // Next state of the reference
    if (!rst_n) begin
      model_hit_stage_valid = '0;
    end else begin
      if (model_arm && frame_sync) begin
        commits++;
      end else if (frame_sync) begin
        frame_syncs_ignored++;
      end

      // Error reports, the lowest slice first
      new_errors = 0;
      first_addr = '0;
      new_ecc = 0;
      first_ecc = '0;
      new_corr = 0;
      for (int slice = NumSlices - 1; slice >= 0; slice--) begin
        if (slice_ctrl_wb_err_valid[slice]) begin
          new_errors++;
          first_addr = slice_ctrl_wb_err[slice].line_addr;
        end
        if (slice_ctrl_ecc_err_valid[slice]) begin
          new_ecc++;
          first_ecc = slice_ctrl_ecc_err[slice];
        end
        if (slice_ctrl_ecc_corr_valid[slice]) begin
          new_corr++;
        end
      end
      errors_logged += new_errors;
      ecc_logged += new_ecc;
      clear_bits = (write_ok && paddr == RegIrqStatus) ? pwdata[IrqBits-1:0] : '0;
      clear_hits = write_ok && paddr == RegCounterCtrl && pwdata[0];
      clear_corr = write_ok && paddr == RegCounterCtrl && pwdata[1];

      // Take the refusal in the cycle before the access completes
      if (psel && !complete) begin
        kind   = reg_kind(paddr);
        refuse = 1'b0;
        if (pwrite && paddr == RegMaintCmd) begin
          refuse = maint_ctrl_busy || expect_reclaim || pwdata[1:0] == 2'b00;
          if (maint_ctrl_busy || expect_reclaim) begin
            cmds_refused_busy++;
          end
        end
        if (pwrite && paddr == RegPfCtrl) begin
          refuse = stash_ctrl_full || pwdata[15:0] == 16'b0;
          if (stash_ctrl_full) begin
            descs_refused_full++;
          end
        end
        model_err = kind == KindReserved || (pwrite && kind == KindRo) || refuse;
      end

      // Masks and commit
      if (do_commit) begin
        for (int part = 0; part < NumParts; part++) begin
          model_active[part] = model_shadow[part];
        end
      end
      if (write_ok && in_bank(paddr, RegShadowMask)) begin
        model_shadow[bank_index(paddr, RegShadowMask)] = pwdata[15:0];
      end
      if (write_ok && paddr == RegShadowReclaim) begin
        model_reclaim = pwdata[NumParts-1:0];
      end
      if (write_ok && paddr == RegCommitCtrl) begin
        model_arm = pwdata[0] && !pwdata[1];
      end else if (do_commit) begin
        model_arm = 1'b0;
      end

      // Command, range and prefill registers
      if (expect_cmd) begin
        model_maint_cmd = {pwdata[6:4], 1'b0, pwdata[2:0]};
      end
      if (write_ok) begin
        case (paddr)
          RegMaintLoLo: model_maint_lo[25:0] = pwdata[31:6];
          RegMaintLoHi: model_maint_lo[33:26] = pwdata[7:0];
          RegMaintHiLo: model_maint_hi[25:0] = pwdata[31:6];
          RegMaintHiHi: model_maint_hi[33:26] = pwdata[7:0];
          RegPfBaseLo:  model_pf_base[25:0] = pwdata[31:6];
          RegPfBaseHi:  model_pf_base[33:26] = pwdata[7:0];
          default: begin
          end
        endcase
      end

      // Interrupt status; an event in the clearing cycle keeps its bit
      set_bits = '0;
      set_bits[CommitDoneBit] = do_commit;
      set_bits[WbErrBit] = new_errors != 0;
      set_bits[MaintDoneBit] = maint_ctrl_done;
      set_bits[MaintErrBit] = (maint_ctrl_done || maint_ctrl_reclaim_done) && maint_ctrl_err;
      set_bits[ReclaimDoneBit] = maint_ctrl_reclaim_done;
      set_bits[PrefillDoneBit] = stash_ctrl_done;
      set_bits[PrefillErrBit] = stash_ctrl_done && stash_ctrl_err;
      set_bits[EccErrBit] = new_ecc != 0;
      model_status = set_bits | (model_status & ~clear_bits);
      for (int bit_index = 0; bit_index < IrqBits; bit_index++) begin
        if (model_status[bit_index]) begin
          status_seen[bit_index]++;
        end
      end
      if (write_ok && paddr == RegIrqEnable) begin
        model_enable = pwdata[IrqBits-1:0];
      end

      // Error logs
      if (clear_bits[WbErrBit]) begin
        model_wb_count = new_errors;
        model_wb_addr  = first_addr;
      end else if (new_errors != 0) begin
        if (model_wb_count == 0) begin
          model_wb_addr = first_addr;
        end
        model_wb_count = (model_wb_count + new_errors > LogCountMax) ? LogCountMax
            : model_wb_count + new_errors;
      end
      if (clear_bits[EccErrBit]) begin
        model_ecc_count = new_ecc;
        model_ecc_addr  = first_ecc.line_addr;
        model_ecc_kind  = first_ecc.kind;
      end else if (new_ecc != 0) begin
        if (model_ecc_count == 0) begin
          model_ecc_addr = first_ecc.line_addr;
          model_ecc_kind = first_ecc.kind;
        end
        model_ecc_count = (model_ecc_count + new_ecc > LogCountMax) ? LogCountMax
            : model_ecc_count + new_ecc;
      end

      // Corrected-error count, saturating, and the clearing cycle's reads start it again
      model_corr = (clear_corr ? 0 : model_corr) + new_corr;
      if (model_corr > CorrCountMax) begin
        model_corr = CorrCountMax;
      end

      // Hit counts take the slices' reports one cycle late and wrap
      for (int part = 0; part < NumParts; part++) begin
        if (clear_hits) begin
          model_hits[part] = '0;
        end
        for (int slice = 0; slice < NumSlices; slice++) begin
          if (model_hit_stage_valid[slice] && model_hit_stage_part[slice] == part_id_t'(part)) begin
            model_hits[part] = model_hits[part] + 32'd1;
          end
        end
      end
      for (int slice = 0; slice < NumSlices; slice++) begin
        model_hit_stage_valid[slice] = slice_ctrl_hit_valid[slice];
        model_hit_stage_part[slice]  = slice_ctrl_hit_part[slice];
        if (slice_ctrl_hit_valid[slice]) begin
          hits_seen++;
        end
      end
      model_ready = 1'b1;
    end
  end

  // One APB transfer; the reference checks the response as it completes.
  // Hooks put events into the setup cycle or the completing cycle.
  task automatic apb(bit write, logic [11:0] addr, logic [31:0] data, output logic [31:0] rdata,
                     output logic err);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    if (hook_setup != '0) begin
      ev = hook_setup;
    end
    tick();
    if (hook_setup != '0) begin
      ev = '0;
      hook_setup = '0;
    end
    penable = 1'b1;
    while (!(pready === 1'b1)) begin
      tick();
    end
    rdata = prdata;
    err   = pslverr;
    if (hook_access != '0) begin
      ev = hook_access;
    end
    tick();
    if (hook_access != '0) begin
      ev = '0;
      hook_access = '0;
    end
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_reg(logic [11:0] addr, logic [31:0] data, bit expect_err);
    logic [31:0] rdata;
    logic err;
    apb(1'b1, addr, data, rdata, err);
    check(err === expect_err, $sformatf("write of %h to %h answered pslverr %b", data, addr, err));
  endtask

  task automatic read_reg(logic [11:0] addr, logic [31:0] expected, bit expect_err);
    logic [31:0] rdata;
    logic err;
    apb(1'b0, addr, 32'b0, rdata, err);
    check(err === expect_err, $sformatf("read of %h answered pslverr %b", addr, err));
    if (!expect_err) begin
      check(rdata === expected, $sformatf("read of %h gave %h, expected %h", addr, rdata, expected
            ));
    end
  endtask

  // Drive one cycle of events
  task automatic pulse(events_t events);
    ev = events;
    tick();
    ev = '0;
  endtask

  task automatic pulse_frame_sync();
    events_t events;
    events = '0;
    events.frame_sync = 1'b1;
    pulse(events);
  endtask

  task automatic idle(int cycles);
    repeat (cycles) tick();
  endtask

  task automatic apply_reset();
    psel = 1'b0;
    penable = 1'b0;
    ev = '0;
    hook_setup = '0;
    hook_access = '0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    model_reset();
    #1;
    repeat (3) tick();
    rst_n = 1'b1;
  endtask

  // Preload a counter flop so that its limit is reached in a few cycles
  logic [31:0] corr_preload;
  logic [NumParts-1:0][31:0] hits_preload;

  task automatic preload_corr(logic [31:0] value);
    corr_preload = value;
    force u_dut.u_stats.corr_count_q = corr_preload;
    model_corr = longint'(value);
    #1 release u_dut.u_stats.corr_count_q;
  endtask

  task automatic preload_hits(logic [NumParts-1:0][31:0] value);
    hits_preload = value;
    force u_dut.u_stats.hit_count_q = hits_preload;
    for (int part = 0; part < NumParts; part++) begin
      model_hits[part] = value[part];
    end
    #1 release u_dut.u_stats.hit_count_q;
  endtask

  // Events that set each interrupt status bit
  function automatic events_t irq_event(int bit_index);
    events_t events;
    events = '0;
    case (bit_index)
      CommitDoneBit: events.frame_sync = 1'b1;
      WbErrBit: events.wb_valid = 4'b0100;
      MaintDoneBit: events.maint_done = 1'b1;
      MaintErrBit: begin
        events.maint_done = 1'b1;
        events.maint_err  = 1'b1;
      end
      ReclaimDoneBit: events.reclaim_done = 1'b1;
      PrefillDoneBit: events.stash_done = 1'b1;
      PrefillErrBit: begin
        events.stash_done = 1'b1;
        events.stash_err  = 1'b1;
      end
      default: events.ecc_valid = 4'b0010;
    endcase
    return events;
  endfunction

  // Reserved and unaligned offsets that must answer PSLVERR
  logic [11:0] unmapped[] = '{
      12'h00C,
      12'h018,
      12'h01C,
      12'h028,
      12'h02C,
      12'h03C,
      12'h041,
      12'h062,
      12'h07E,
      12'h0A0,
      12'h0BC,
      12'h0D4,
      12'h0E0,
      12'h0FC,
      12'h103,
      12'h140,
      12'h180,
      12'h200,
      12'h240,
      12'h7FC,
      12'hFFC
  };

  logic [11:0] read_only[] = '{
      RegId,
      RegVersion,
      RegStatus,
      RegWbErrAddrLo,
      RegWbErrAddrHi,
      RegWbErrCount,
      RegActiveMask,
      RegActiveMask + 12'h01C,
      RegEccErrAddrLo,
      RegEccErrAddrHi,
      RegEccErrCount,
      RegEccCorrCount,
      RegOccupancy,
      RegOccupancy + 12'h01C,
      RegHitCount,
      RegHitCount + 12'h01C
  };

  // Every mapped register with its reset value
  logic [11:0] reset_addr[] = '{
      RegId,
      RegVersion,
      RegStatus,
      RegCommitCtrl,
      RegShadowReclaim,
      RegIrqStatus,
      RegIrqEnable,
      RegWbErrAddrLo,
      RegWbErrAddrHi,
      RegWbErrCount,
      RegMaintCmd,
      RegMaintLoLo,
      RegMaintLoHi,
      RegMaintHiLo,
      RegMaintHiHi,
      RegPfBaseLo,
      RegPfBaseHi,
      RegPfCtrl,
      RegEccErrAddrLo,
      RegEccErrAddrHi,
      RegEccErrCount,
      RegEccCorrCount,
      RegCounterCtrl
  };

  logic [31:0] reset_value[] = '{
      IdValue,
      VersionValue,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0
  };

  initial begin
    int seed;
    int count_before;
    int reclaims_before;
    logic [31:0] rdata;
    logic err;
    events_t events;
    logic [NumParts-1:0][31:0] hit_preload;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("tb_part_ctrl: seed %0d", seed);
    passed = 0;
    failed = 0;
    cycle = 0;
    rate_frame_sync = 0;
    rate_wb_err = 0;
    rate_ecc_err = 0;
    rate_corr = 0;
    rate_hit = 0;
    rate_occ = 0;
    rate_done = 0;
    maint_hold = 1'b0;
    maint_min = 2;
    maint_max = 6;
    maint_err_pct = 0;
    stash_hold = 1'b0;
    stash_min = 2;
    stash_max = 6;
    stash_err_pct = 0;
    force_busy = 1'b0;
    force_full = 1'b0;
    background = 1'b0;
    ctrl_clear_done = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    occ_direct = '0;
    apply_reset();

    // Reset values, read in the first cycle after reset
    $display("tb_part_ctrl: reset values");
    foreach (reset_addr[index]) begin
      read_reg(reset_addr[index], reset_value[index], 1'b0);
    end
    ctrl_clear_done = 1'b1;
    read_reg(RegStatus, 32'h1, 1'b0);
    for (int part = 0; part < NumParts; part++) begin
      read_reg(RegShadowMask + 12'(4 * part), 32'hFFFF, 1'b0);
      read_reg(RegActiveMask + 12'(4 * part), 32'hFFFF, 1'b0);
      read_reg(RegOccupancy + 12'(4 * part), 32'h0, 1'b0);
      read_reg(RegHitCount + 12'(4 * part), 32'h0, 1'b0);
    end

    // Unmapped offsets, read-only and write-only registers
    $display("tb_part_ctrl: access rules");
    foreach (unmapped[index]) begin
      read_reg(unmapped[index], 32'h0, 1'b1);
      write_reg(unmapped[index], 32'hFFFF_FFFF, 1'b1);
    end
    foreach (read_only[index]) begin
      write_reg(read_only[index], 32'h0, 1'b1);
    end
    read_reg(RegId, IdValue, 1'b0);
    read_reg(RegActiveMask, 32'hFFFF, 1'b0);
    write_reg(RegCounterCtrl, 32'h0, 1'b0);
    read_reg(RegCounterCtrl, 32'h0, 1'b0);
    read_reg(RegPfCtrl, 32'h0, 1'b0);

    // Field widths of the read-write registers
    $display("tb_part_ctrl: field widths");
    write_reg(RegShadowReclaim, 32'hFFFF_FF5A, 1'b0);
    read_reg(RegShadowReclaim, 32'h5A, 1'b0);
    write_reg(RegShadowReclaim, 32'h0, 1'b0);
    write_reg(RegIrqEnable, 32'hFFFF_FFFF, 1'b0);
    read_reg(RegIrqEnable, 32'hFF, 1'b0);
    write_reg(RegIrqEnable, 32'h0, 1'b0);
    write_reg(RegMaintLoLo, 32'hDEAD_BEEF, 1'b0);
    write_reg(RegMaintLoHi, 32'hFFFF_FF12, 1'b0);
    write_reg(RegMaintHiLo, 32'h1234_5678, 1'b0);
    write_reg(RegMaintHiHi, 32'h0000_01FE, 1'b0);
    write_reg(RegPfBaseLo, 32'hFFFF_FFFF, 1'b0);
    write_reg(RegPfBaseHi, 32'hFFFF_FFFF, 1'b0);
    read_reg(RegMaintLoLo, 32'hDEAD_BEC0, 1'b0);
    read_reg(RegMaintLoHi, 32'h12, 1'b0);
    read_reg(RegMaintHiLo, 32'h1234_5640, 1'b0);
    read_reg(RegMaintHiHi, 32'hFE, 1'b0);
    read_reg(RegPfBaseLo, 32'hFFFF_FFC0, 1'b0);
    read_reg(RegPfBaseHi, 32'hFF, 1'b0);

    // Shadow writes reach the ports only at an armed frame sync
    $display("tb_part_ctrl: commit on frame sync");
    for (int part = 0; part < NumParts; part++) begin
      write_reg(RegShadowMask + 12'(4 * part), 32'h0001_0000 | (32'h11 << part), 1'b0);
    end
    read_reg(RegShadowMask + 12'h004, 32'h22, 1'b0);
    read_reg(RegActiveMask + 12'h004, 32'hFFFF, 1'b0);
    pulse_frame_sync();
    read_reg(RegActiveMask + 12'h004, 32'hFFFF, 1'b0);
    read_reg(RegIrqStatus, 32'h0, 1'b0);
    write_reg(RegCommitCtrl, 32'h1, 1'b0);
    read_reg(RegCommitCtrl, 32'h1, 1'b0);
    read_reg(RegActiveMask + 12'h004, 32'hFFFF, 1'b0);
    pulse_frame_sync();
    read_reg(RegActiveMask + 12'h004, 32'h22, 1'b0);
    read_reg(RegCommitCtrl, 32'h0, 1'b0);
    read_reg(RegIrqStatus, 32'h1, 1'b0);
    check(irq === 1'b0, "irq high while disabled");
    check(reclaims_sent == 0, "reclaim without reclaim bits");

    // Interrupt enable and write-one-to-clear
    $display("tb_part_ctrl: interrupts");
    write_reg(RegIrqEnable, 32'h3, 1'b0);
    tick();
    check(irq === 1'b1, "irq low with commit done enabled");
    write_reg(RegIrqStatus, 32'h2, 1'b0);
    read_reg(RegIrqStatus, 32'h1, 1'b0);
    write_reg(RegIrqStatus, 32'h1, 1'b0);
    read_reg(RegIrqStatus, 32'h0, 1'b0);
    check(irq === 1'b0, "irq high after clear");

    // Software commit, without arming
    $display("tb_part_ctrl: software commit");
    write_reg(RegShadowMask + 12'h01C, 32'h0, 1'b0);
    write_reg(RegCommitCtrl, 32'h2, 1'b0);
    read_reg(RegActiveMask + 12'h01C, 32'h0, 1'b0);
    read_reg(RegIrqStatus, 32'h1, 1'b0);
    write_reg(RegIrqStatus, 32'h1, 1'b0);
    write_reg(RegIrqEnable, 32'h0, 1'b0);

    // Every new status bit: set, enable, write-one-to-clear, and set again in the clearing cycle
    $display("tb_part_ctrl: new interrupt bits");
    for (int bit_index = MaintDoneBit; bit_index < IrqBits; bit_index++) begin
      logic [31:0] expected;
      expected = 32'(1) << bit_index;
      if (bit_index == MaintErrBit) begin
        expected |= 32'(1) << MaintDoneBit;
      end
      if (bit_index == PrefillErrBit) begin
        expected |= 32'(1) << PrefillDoneBit;
      end
      pulse(irq_event(bit_index));
      read_reg(RegIrqStatus, expected, 1'b0);
      check(irq === 1'b0, $sformatf("irq high with bit %0d disabled", bit_index));
      write_reg(RegIrqEnable, ~(32'(1) << bit_index), 1'b0);
      check(irq === (expected != (32'(1) << bit_index)), $sformatf(
            "irq with bit %0d the only one disabled", bit_index));
      write_reg(RegIrqEnable, 32'(1) << bit_index, 1'b0);
      check(irq === 1'b1, $sformatf("irq low with bit %0d enabled", bit_index));
      write_reg(RegIrqStatus, ~(32'(1) << bit_index), 1'b0);
      read_reg(RegIrqStatus, 32'(1) << bit_index, 1'b0);
      hook_access = irq_event(bit_index);
      write_reg(RegIrqStatus, 32'(1) << bit_index, 1'b0);
      read_reg(RegIrqStatus, expected, 1'b0);
      check(irq === 1'b1, $sformatf("bit %0d lost to a clear in its event's cycle", bit_index));
      write_reg(RegIrqStatus, 32'hFF, 1'b0);
      read_reg(RegIrqStatus, 32'h0, 1'b0);
      check(irq === 1'b0, $sformatf("irq high after clearing bit %0d", bit_index));
      write_reg(RegIrqEnable, 32'h0, 1'b0);
    end

    // An error flag alone sets nothing
    events = '0;
    events.maint_err = 1'b1;
    events.stash_err = 1'b1;
    pulse(events);
    events = '0;
    events.reclaim_done = 1'b1;
    events.maint_err = 1'b1;
    pulse(events);
    read_reg(RegIrqStatus, 32'h18, 1'b0);
    write_reg(RegIrqStatus, 32'hFF, 1'b0);
    write_reg(RegIrqEnable, 32'h0, 1'b0);

    // Write-back error log from several slices at once
    $display("tb_part_ctrl: write-back error log");
    events = '0;
    events.wb_valid = 4'b1010;
    events.wb[1].line_addr = 34'h2_1234_5678;
    events.wb[3].line_addr = 34'h1_0000_0001;
    pulse(events);
    events = '0;
    events.wb_valid = 4'b0001;
    events.wb[0].line_addr = 34'h0_0000_0003;
    pulse(events);
    read_reg(RegWbErrCount, 32'd3, 1'b0);
    read_reg(RegWbErrAddrLo, 32'h8D15_9E00, 1'b0);
    read_reg(RegWbErrAddrHi, 32'h0000_0084, 1'b0);
    read_reg(RegIrqStatus, 32'h2, 1'b0);
    write_reg(RegIrqStatus, 32'h2, 1'b0);
    read_reg(RegWbErrCount, 32'd0, 1'b0);
    read_reg(RegIrqStatus, 32'h0, 1'b0);

    // ECC error log: the lowest slice wins a tie, later errors only count
    $display("tb_part_ctrl: ECC error log");
    events = '0;
    events.ecc_valid = 4'b1010;
    events.ecc[1] = '{line_addr: 34'h2_1234_5678, kind: EccKindPartial};
    events.ecc[3] = '{line_addr: 34'h1_0000_0001, kind: EccKindWriteBack};
    pulse(events);
    events = '0;
    events.ecc_valid = 4'b0001;
    events.ecc[0] = '{line_addr: 34'h0_0000_0003, kind: EccKindRead};
    pulse(events);
    read_reg(RegEccErrCount, 32'd3, 1'b0);
    read_reg(RegEccErrAddrLo, 32'h8D15_9E00, 1'b0);
    read_reg(RegEccErrAddrHi, 32'h0002_0084, 1'b0);
    read_reg(RegIrqStatus, 32'h80, 1'b0);
    read_reg(RegWbErrCount, 32'd0, 1'b0);

    // An error in the clearing cycle starts the new log
    events = '0;
    events.ecc_valid = 4'b1100;
    events.ecc[2] = '{line_addr: 34'h3_FFFF_FFFF, kind: EccKindWriteBack};
    events.ecc[3] = '{line_addr: 34'h0_0000_0040, kind: EccKindRead};
    hook_access = events;
    write_reg(RegIrqStatus, 32'h80, 1'b0);
    read_reg(RegEccErrCount, 32'd2, 1'b0);
    read_reg(RegEccErrAddrLo, 32'hFFFF_FFC0, 1'b0);
    read_reg(RegEccErrAddrHi, 32'h0001_00FF, 1'b0);
    read_reg(RegIrqStatus, 32'h80, 1'b0);
    write_reg(RegIrqStatus, 32'h80, 1'b0);
    read_reg(RegEccErrCount, 32'd0, 1'b0);
    read_reg(RegEccErrAddrLo, 32'h0, 1'b0);
    read_reg(RegEccErrAddrHi, 32'h0, 1'b0);

    // Both logs stop at 65535 and keep the first address
    $display("tb_part_ctrl: error counts saturate");
    events = '0;
    events.ecc_valid = 4'b1111;
    events.wb_valid = 4'b1111;
    for (int slice = 0; slice < NumSlices; slice++) begin
      events.ecc[slice] = '{line_addr: 34'(slice + 5), kind: EccKindPartial};
      events.wb[slice].line_addr = 34'(slice + 9);
    end
    ev = events;
    idle(LogCountMax / NumSlices + 3);
    ev = '0;
    read_reg(RegEccErrCount, 32'(LogCountMax), 1'b0);
    read_reg(RegWbErrCount, 32'(LogCountMax), 1'b0);
    read_reg(RegEccErrAddrLo, 32'h140, 1'b0);
    read_reg(RegEccErrAddrHi, 32'h0002_0000, 1'b0);
    read_reg(RegWbErrAddrLo, 32'h240, 1'b0);
    write_reg(RegIrqStatus, 32'h82, 1'b0);
    read_reg(RegEccErrCount, 32'd0, 1'b0);
    read_reg(RegWbErrCount, 32'd0, 1'b0);

    // Corrected reads: up to four a cycle, saturating, cleared by CLEAR_CORR
    $display("tb_part_ctrl: corrected-error count");
    events = '0;
    events.corr_valid = 4'b1011;
    pulse(events);
    events.corr_valid = 4'b1111;
    pulse(events);
    read_reg(RegEccCorrCount, 32'd7, 1'b0);
    write_reg(RegCounterCtrl, 32'h1, 1'b0);
    read_reg(RegEccCorrCount, 32'd7, 1'b0);
    write_reg(RegCounterCtrl, 32'h2, 1'b0);
    read_reg(RegEccCorrCount, 32'd0, 1'b0);
    events.corr_valid = 4'b0110;
    hook_access = events;
    write_reg(RegCounterCtrl, 32'h2, 1'b0);
    read_reg(RegEccCorrCount, 32'd2, 1'b0);
    @(negedge clk);
    preload_corr(32'hFFFF_FFF9);
    events.corr_valid = 4'b1111;
    pulse(events);
    read_reg(RegEccCorrCount, 32'hFFFF_FFFD, 1'b0);
    pulse(events);
    read_reg(RegEccCorrCount, 32'hFFFF_FFFF, 1'b0);
    pulse(events);
    read_reg(RegEccCorrCount, 32'hFFFF_FFFF, 1'b0);
    write_reg(RegCounterCtrl, 32'h2, 1'b0);
    read_reg(RegEccCorrCount, 32'd0, 1'b0);

    // Hit counts: up to four a cycle, wrapping, cleared by CLEAR_HITS
    $display("tb_part_ctrl: hit counts");
    events = '0;
    events.hit_valid = 4'b1111;
    events.hit_part = {3'd1, 3'd5, 3'd1, 3'd1};
    pulse(events);
    events.hit_valid = 4'b0101;
    events.hit_part  = {3'd0, 3'd7, 3'd0, 3'd7};
    pulse(events);
    idle(1);
    read_reg(RegHitCount + 12'h004, 32'd3, 1'b0);
    read_reg(RegHitCount + 12'h014, 32'd1, 1'b0);
    read_reg(RegHitCount + 12'h01C, 32'd2, 1'b0);
    read_reg(RegHitCount, 32'd0, 1'b0);
    write_reg(RegCounterCtrl, 32'h2, 1'b0);
    read_reg(RegHitCount + 12'h004, 32'd3, 1'b0);
    write_reg(RegCounterCtrl, 32'h1, 1'b0);
    for (int part = 0; part < NumParts; part++) begin
      read_reg(RegHitCount + 12'(4 * part), 32'd0, 1'b0);
    end
    @(negedge clk);
    for (int part = 0; part < NumParts; part++) begin
      hit_preload[part] = 32'hFFFF_FFF0 + 32'(part);
    end
    preload_hits(hit_preload);
    events.hit_valid = 4'b1111;
    events.hit_part  = {3'd2, 3'd2, 3'd2, 3'd6};
    pulse(events);
    pulse(events);
    idle(1);
    read_reg(RegHitCount + 12'h008, 32'hFFFF_FFF8, 1'b0);
    ev = events;
    idle(3);
    ev = '0;
    idle(1);
    read_reg(RegHitCount + 12'h008, 32'h0000_0001, 1'b0);
    read_reg(RegHitCount + 12'h018, 32'hFFFF_FFFB, 1'b0);
    read_reg(RegHitCount + 12'h004, 32'hFFFF_FFF1, 1'b0);
    write_reg(RegCounterCtrl, 32'h1, 1'b0);
    read_reg(RegHitCount + 12'h008, 32'h0, 1'b0);
    read_reg(RegHitCount + 12'h018, 32'h0, 1'b0);

    // Occupancy sums the four slices
    $display("tb_part_ctrl: occupancy");
    for (int slice = 0; slice < NumSlices; slice++) begin
      for (int part = 0; part < NumParts; part++) begin
        occ_direct[slice][part] = occ_count_t'(100 * slice + part);
      end
    end
    occ_direct[0][4] = occ_count_t'(SliceLines);
    occ_direct[1][4] = occ_count_t'(SliceLines);
    occ_direct[2][4] = occ_count_t'(SliceLines);
    occ_direct[3][4] = occ_count_t'(SliceLines);
    read_reg(RegOccupancy + 12'h000, 32'd600, 1'b0);
    read_reg(RegOccupancy + 12'h00C, 32'd612, 1'b0);
    read_reg(RegOccupancy + 12'h010, 32'h0001_0000, 1'b0);
    read_reg(RegOccupancy + 12'h01C, 32'd628, 1'b0);
    write_reg(RegOccupancy + 12'h004, 32'h0, 1'b1);
    occ_direct = '0;

    // Maintenance command: fields, pulse, busy refusal, no-op refusal
    $display("tb_part_ctrl: maintenance command");
    write_reg(RegMaintLoLo, 32'h4000_0040, 1'b0);
    write_reg(RegMaintLoHi, 32'h0000_0003, 1'b0);
    write_reg(RegMaintHiLo, 32'h7FFF_FFC0, 1'b0);
    write_reg(RegMaintHiHi, 32'h0000_00C3, 1'b0);
    maint_hold   = 1'b1;
    count_before = cmds_sent;
    write_reg(RegMaintCmd, 32'hFFFF_FF35, 1'b0);
    check(cmds_sent == count_before + 1, "accepted command did not pulse");
    check(
        last_cmd.clean && !last_cmd.invalidate && last_cmd.match == MatchRange
          && last_cmd.part == 3'd3 && last_cmd.lo == 34'h0_0D00_0001
          && last_cmd.hi == 34'h3_0DFF_FFFF && last_cmd.reclaim_ways == '0,
        $sformatf("command fields %p", last_cmd));
    read_reg(RegMaintCmd, 32'h35, 1'b0);
    read_reg(RegStatus, 32'h3, 1'b0);
    write_reg(RegMaintCmd, 32'h2, 1'b1);
    write_reg(RegMaintCmd, 32'h3, 1'b1);
    check(cmds_sent == count_before + 1, "command pulsed while busy");
    read_reg(RegMaintCmd, 32'h35, 1'b0);
    maint_hold = 1'b0;
    while (maint_ctrl_busy) begin
      tick();
    end
    read_reg(RegStatus, 32'h1, 1'b0);
    read_reg(RegIrqStatus, 32'h4, 1'b0);
    write_reg(RegMaintCmd, 32'h74, 1'b1);
    write_reg(RegMaintCmd, 32'h0, 1'b1);
    read_reg(RegMaintCmd, 32'h35, 1'b0);
    write_reg(RegMaintCmd, 32'h5B, 1'b0);
    check(
        last_cmd.clean && last_cmd.invalidate && last_cmd.match == MatchPart
          && last_cmd.part == 3'd5,
        $sformatf("command fields %p", last_cmd));
    read_reg(RegMaintCmd, 32'h53, 1'b0);
    while (maint_ctrl_busy) begin
      tick();
    end

    // A done with an error sets MAINT_ERR, and a busy engine refuses every command
    maint_err_pct = 100;
    write_reg(RegIrqStatus, 32'hFF, 1'b0);
    write_reg(RegMaintCmd, 32'h02, 1'b0);
    while (maint_ctrl_busy) begin
      tick();
    end
    tick();
    read_reg(RegIrqStatus, 32'h0C, 1'b0);
    maint_err_pct = 0;
    force_busy = 1'b1;
    read_reg(RegStatus, 32'h3, 1'b0);
    write_reg(RegMaintCmd, 32'h01, 1'b1);
    force_busy = 1'b0;
    write_reg(RegIrqStatus, 32'hFF, 1'b0);

    // Reclaim at a commit, over two commits
    $display("tb_part_ctrl: reclaim");
    write_reg(RegShadowReclaim, 32'h05, 1'b0);
    for (int part = 0; part < NumParts; part++) begin
      write_reg(RegShadowMask + 12'(4 * part), 32'hFFFF, 1'b0);
    end
    write_reg(RegCommitCtrl, 32'h2, 1'b0);
    count_before = reclaims_sent;
    write_reg(RegShadowMask + 12'h000, 32'h00FF, 1'b0);
    write_reg(RegShadowMask + 12'h004, 32'h0F0F, 1'b0);
    write_reg(RegShadowMask + 12'h008, 32'hFFF0, 1'b0);
    maint_hold = 1'b1;
    write_reg(RegCommitCtrl, 32'h2, 1'b0);
    check(reclaims_sent == count_before + 1, "commit with lost ways did not pulse a reclaim");
    check(
        last_reclaim[0] == 16'hFF00 && last_reclaim[1] == 16'h0 && last_reclaim[2] == 16'h000F
          && last_reclaim[7:3] == '0,
        $sformatf("reclaim ways %h", last_reclaim));
    read_reg(RegStatus, 32'h3, 1'b0);
    write_reg(RegMaintCmd, 32'h01, 1'b1);
    write_reg(RegShadowMask + 12'h000, 32'h000F, 1'b0);
    write_reg(RegShadowMask + 12'h004, 32'h0000, 1'b0);
    write_reg(RegCommitCtrl, 32'h1, 1'b0);
    pulse_frame_sync();
    check(reclaims_sent == count_before + 2, "second commit did not pulse a reclaim");
    check(last_reclaim[0] == 16'h00F0 && last_reclaim[7:1] == '0, $sformatf(
          "second reclaim ways %h", last_reclaim));
    write_reg(RegShadowMask + 12'h004, 32'hFFFF, 1'b0);
    write_reg(RegShadowMask + 12'h00C, 32'h0000, 1'b0);
    write_reg(RegCommitCtrl, 32'h2, 1'b0);
    check(reclaims_sent == count_before + 2, "reclaim for a partition without its reclaim bit");
    read_reg(RegShadowReclaim, 32'h05, 1'b0);
    maint_hold = 1'b0;
    while (maint_ctrl_busy) begin
      tick();
    end
    tick();
    read_reg(RegIrqStatus, 32'h11, 1'b0);
    write_reg(RegIrqStatus, 32'hFF, 1'b0);

    // A commit with a reclaim in the setup cycle refuses the command
    write_reg(RegShadowMask + 12'h008, 32'hFF00, 1'b0);
    write_reg(RegCommitCtrl, 32'h1, 1'b0);
    hook_setup = '0;
    hook_setup.frame_sync = 1'b1;
    count_before = reclaims_sent;
    write_reg(RegMaintCmd, 32'h01, 1'b1);
    check(reclaims_sent == count_before + 1, "armed commit in the setup cycle did not reclaim");
    while (maint_ctrl_busy) begin
      tick();
    end

    // A commit with a reclaim in the completing cycle goes out with the command
    write_reg(RegShadowMask + 12'h008, 32'hF000, 1'b0);
    write_reg(RegCommitCtrl, 32'h1, 1'b0);
    hook_access = '0;
    hook_access.frame_sync = 1'b1;
    count_before = cmds_sent;
    reclaims_before = reclaims_sent;
    write_reg(RegMaintCmd, 32'h01, 1'b0);
    check(cmds_sent == count_before + 1, "command refused with a commit in its completing cycle");
    check(reclaims_sent == reclaims_before + 1, "commit in the completing cycle did not reclaim");
    check(last_reclaim[2] == 16'h0F00, $sformatf("reclaim ways %h", last_reclaim));
    while (maint_ctrl_busy) begin
      tick();
    end
    write_reg(RegShadowReclaim, 32'h0, 1'b0);
    write_reg(RegIrqStatus, 32'hFF, 1'b0);

    // Prefill descriptors: fields, LINES zero, a full queue
    $display("tb_part_ctrl: prefill descriptors");
    write_reg(RegPfBaseLo, 32'h1234_5678, 1'b0);
    write_reg(RegPfBaseHi, 32'hFFFF_FFAB, 1'b0);
    read_reg(RegPfBaseLo, 32'h1234_5640, 1'b0);
    read_reg(RegPfBaseHi, 32'hAB, 1'b0);
    count_before = descs_sent;
    write_reg(RegPfCtrl, 32'hFFF0_0000, 1'b1);
    check(descs_sent == count_before, "descriptor with no lines was sent");
    stash_hold = 1'b1;
    write_reg(RegPfCtrl, 32'hFFF6_0010, 1'b0);
    check(descs_sent == count_before + 1, "accepted descriptor did not pulse");
    check(
        last_desc.base == 34'h2_AC48_D159 && last_desc.lines == 16'h0010 && last_desc.part == 3'd6,
        $sformatf("descriptor fields %p", last_desc));
    read_reg(RegPfCtrl, 32'h0, 1'b0);
    read_reg(RegStatus, 32'h5, 1'b0);
    write_reg(RegPfCtrl, 32'h0001_FFFF, 1'b0);
    write_reg(RegPfCtrl, 32'h0002_0001, 1'b0);
    write_reg(RegPfCtrl, 32'h0003_0002, 1'b0);
    read_reg(RegStatus, 32'hD, 1'b0);
    write_reg(RegPfCtrl, 32'h0004_0003, 1'b1);
    check(descs_sent == count_before + 4, "descriptor sent to a full queue");
    check(last_desc.lines == 16'h0002 && last_desc.part == 3'd3, "last descriptor kept");
    stash_err_pct = 100;
    stash_hold = 1'b0;
    while (stash_ctrl_busy) begin
      tick();
    end
    tick();
    read_reg(RegIrqStatus, 32'h60, 1'b0);
    stash_err_pct = 0;
    write_reg(RegIrqStatus, 32'hFF, 1'b0);
    force_full = 1'b1;
    write_reg(RegPfCtrl, 32'h0000_0001, 1'b1);
    read_reg(RegStatus, 32'hD, 1'b0);
    force_full = 1'b0;
    write_reg(RegPfCtrl, 32'h0000_0001, 1'b0);
    while (stash_ctrl_busy) begin
      tick();
    end
    tick();
    read_reg(RegIrqStatus, 32'h20, 1'b0);
    write_reg(RegIrqStatus, 32'hFF, 1'b0);

    // Random traffic against the reference, with a reset in the middle
    $display("tb_part_ctrl: random accesses for %0d cycles", RandomCycles);
    background = 1'b1;
    rate_frame_sync = 5;
    rate_wb_err = 2;
    rate_ecc_err = 2;
    rate_corr = 10;
    rate_hit = 20;
    rate_occ = 10;
    maint_min = 0;
    maint_max = 40;
    maint_err_pct = 30;
    stash_min = 50;
    stash_max = 400;
    stash_err_pct = 30;
    while (cycle < RandomCycles) begin
      automatic logic [11:0] addr;
      automatic logic [31:0] data = $urandom;
      automatic bit write = chance(50);
      case ($urandom % 16)
        0: addr = RegShadowMask + 12'(4 * ($urandom % NumParts));
        1: addr = RegActiveMask + 12'(4 * ($urandom % NumParts));
        2: begin
          addr = RegCommitCtrl;
          data = chance(70) ? 32'h1 : data;
        end
        3: addr = RegIrqStatus;
        4: addr = RegIrqEnable;
        5: addr = 12'(RegWbErrAddrLo + 12'(4 * ($urandom % 3)));
        6: addr = unmapped[$urandom%unmapped.size()];
        7: addr = RegShadowReclaim;
        8: begin
          addr  = RegMaintCmd;
          write = chance(90);
        end
        9: addr = 12'(RegMaintLoLo + 12'(4 * ($urandom % 6)));
        10: begin
          addr  = RegPfCtrl;
          data  = chance(10) ? data & 32'hFFFF_0000 : data;
          write = chance(90);
        end
        11: addr = 12'(RegEccErrAddrLo + 12'(4 * ($urandom % 5)));
        12: begin
          addr = RegCounterCtrl;
          data = chance(80) ? 32'h0 : data;
        end
        13: addr = RegOccupancy + 12'(4 * ($urandom % NumParts));
        14: addr = RegHitCount + 12'(4 * ($urandom % NumParts));
        default: addr = 12'($urandom);
      endcase
      if (chance(20)) begin
        ctrl_clear_done = !ctrl_clear_done;
      end
      apb(write, addr, data, rdata, err);
      repeat ($urandom % 3) tick();
      if (cycle % 5000 < 8) begin
        $display("tb_part_ctrl: cycle %0d, %0d commits, %0d commands, %0d checks passed", cycle,
                 commits, cmds_sent, passed);
      end
      if (cycle > RandomCycles / 2 && cycle < RandomCycles / 2 + 8) begin
        $display("tb_part_ctrl: reset in mid-operation at cycle %0d", cycle);
        rate_frame_sync = 0;
        rate_wb_err = 0;
        rate_ecc_err = 0;
        rate_corr = 0;
        rate_hit = 0;
        ev = '0;

        // A transfer whose setup falls in reset waits for the release
        psel = 1'b1;
        penable = 1'b0;
        pwrite = 1'b0;
        paddr = RegActiveMask;
        rst_n = 1'b0;
        model_reset();
        #1;
        tick();
        penable = 1'b1;
        repeat (2) tick();
        rst_n = 1'b1;
        while (!(pready === 1'b1)) begin
          tick();
        end
        tick();
        psel = 1'b0;
        penable = 1'b0;
        read_reg(RegShadowMask, 32'hFFFF, 1'b0);
        read_reg(RegIrqEnable, 32'h0, 1'b0);
        read_reg(RegEccCorrCount, 32'h0, 1'b0);
        read_reg(RegHitCount, 32'h0, 1'b0);
        read_reg(RegMaintCmd, 32'h0, 1'b0);
        rate_frame_sync = 5;
        rate_wb_err = 2;
        rate_ecc_err = 2;
        rate_corr = 10;
        rate_hit = 20;
        cycle = RandomCycles / 2 + 8;
      end
    end

    // Done pulses that come on their own
    $display("tb_part_ctrl: random done pulses");
    rate_done = 3;
    repeat (2000) begin
      automatic logic [11:0] addr = chance(50) ? RegIrqStatus : RegIrqEnable;
      apb(chance(50), addr, $urandom, rdata, err);
    end
    rate_done = 0;

    // Reset, then an access in the first cycle after it
    $display("tb_part_ctrl: access in the first cycle after reset");
    background = 1'b0;
    rate_frame_sync = 0;
    rate_wb_err = 0;
    rate_ecc_err = 0;
    rate_corr = 0;
    rate_hit = 0;
    rate_occ = 0;
    apply_reset();
    read_reg(RegActiveMask + 12'h00C, 32'hFFFF, 1'b0);

    // The run must have met every case
    check(commits > 10, "too few frame-sync commits");
    check(frame_syncs_ignored > 10, "too few frame syncs while disarmed");
    check(errors_logged > 10, "too few write-back errors");
    check(ecc_logged > 10, "too few uncorrectable errors");
    check(slverr_seen > 10, "too few PSLVERR answers");
    check(irq_cycles > 10, "irq was hardly ever raised");
    check(cmds_sent > 10, "too few commands");
    check(cmds_refused_busy > 10, "too few commands refused while busy");
    check(descs_sent > 10, "too few descriptors");
    check(descs_refused_full > 5, "too few descriptors refused while full");
    check(reclaims_sent > 10, "too few reclaims");
    check(hits_seen > 1000, "too few hits");
    for (int bit_index = 0; bit_index < IrqBits; bit_index++) begin
      check(status_seen[bit_index] > 10, $sformatf("status bit %0d hardly ever set", bit_index));
    end
    $display("tb_part_ctrl: %0d commits on frame sync, %0d frame syncs ignored", commits,
             frame_syncs_ignored);
    $display("tb_part_ctrl: %0d commands (%0d refused busy), %0d descriptors (%0d refused full)",
             cmds_sent, cmds_refused_busy, descs_sent, descs_refused_full);
    $display("tb_part_ctrl: %0d reclaims, %0d hits", reclaims_sent, hits_seen);
    $display("tb_part_ctrl: %0d write-back errors, %0d ECC errors, %0d PSLVERR answers",
             errors_logged, ecc_logged, slverr_seen);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_part_ctrl: FAIL");
    end
    $finish;
  end

endmodule
