// Partition control registers

module lnd_part_ctrl
  import lnd_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    // APB slave
    input  logic                           psel,
    input  logic                           penable,
    input  logic                           pwrite,
    input  logic        [ApbAddrWidth-1:0] paddr,
    input  logic        [ApbDataWidth-1:0] pwdata,
    output logic        [ApbDataWidth-1:0] prdata,
    output logic                           pready,
    output logic                           pslverr,
    // frame boundary and reset clear
    input  logic                           frame_sync,
    input  logic                           ctrl_clear_done,
    // active masks to the ports
    output part_masks_t                    ctrl_port_masks,
    // reports from the slices
    input  logic        [   NumSlices-1:0] slice_ctrl_wb_err_valid,
    input  wb_err_t     [   NumSlices-1:0] slice_ctrl_wb_err,
    input  logic        [   NumSlices-1:0] slice_ctrl_hit_valid,
    input  part_id_t    [   NumSlices-1:0] slice_ctrl_hit_part,
    input  part_occ_t   [   NumSlices-1:0] slice_ctrl_occ,
    input  logic        [   NumSlices-1:0] slice_ctrl_ecc_err_valid,
    input  ecc_err_t    [   NumSlices-1:0] slice_ctrl_ecc_err,
    input  logic        [   NumSlices-1:0] slice_ctrl_ecc_corr_valid,
    // maintenance engine
    output logic                           ctrl_maint_cmd_valid,
    output maint_cmd_t                     ctrl_maint_cmd,
    output logic                           ctrl_maint_reclaim_valid,
    output part_masks_t                    ctrl_maint_reclaim_ways,
    input  logic                           maint_ctrl_busy,
    input  logic                           maint_ctrl_done,
    input  logic                           maint_ctrl_reclaim_done,
    input  logic                           maint_ctrl_err,
    // stash prefill engine
    output logic                           ctrl_stash_desc_valid,
    output pf_desc_t                       ctrl_stash_desc,
    input  logic                           stash_ctrl_full,
    input  logic                           stash_ctrl_busy,
    input  logic                           stash_ctrl_done,
    input  logic                           stash_ctrl_err,
    output logic                           irq
);

  // Register offsets
  localparam logic [ApbAddrWidth-1:0] AddrId = 12'h000;
  localparam logic [ApbAddrWidth-1:0] AddrVersion = 12'h004;
  localparam logic [ApbAddrWidth-1:0] AddrStatus = 12'h008;
  localparam logic [ApbAddrWidth-1:0] AddrCommitCtrl = 12'h010;
  localparam logic [ApbAddrWidth-1:0] AddrShadowReclaim = 12'h014;
  localparam logic [ApbAddrWidth-1:0] AddrIrqStatus = 12'h020;
  localparam logic [ApbAddrWidth-1:0] AddrIrqEnable = 12'h024;
  localparam logic [ApbAddrWidth-1:0] AddrWbErrAddrLo = 12'h030;
  localparam logic [ApbAddrWidth-1:0] AddrWbErrAddrHi = 12'h034;
  localparam logic [ApbAddrWidth-1:0] AddrWbErrCount = 12'h038;
  localparam logic [ApbAddrWidth-1:0] AddrShadowMask = 12'h040;
  localparam logic [ApbAddrWidth-1:0] AddrMaintCmd = 12'h060;
  localparam logic [ApbAddrWidth-1:0] AddrMaintLoLo = 12'h064;
  localparam logic [ApbAddrWidth-1:0] AddrMaintLoHi = 12'h068;
  localparam logic [ApbAddrWidth-1:0] AddrMaintHiLo = 12'h06C;
  localparam logic [ApbAddrWidth-1:0] AddrMaintHiHi = 12'h070;
  localparam logic [ApbAddrWidth-1:0] AddrPfBaseLo = 12'h074;
  localparam logic [ApbAddrWidth-1:0] AddrPfBaseHi = 12'h078;
  localparam logic [ApbAddrWidth-1:0] AddrPfCtrl = 12'h07C;
  localparam logic [ApbAddrWidth-1:0] AddrActiveMask = 12'h080;
  localparam logic [ApbAddrWidth-1:0] AddrEccErrAddrLo = 12'h0C0;
  localparam logic [ApbAddrWidth-1:0] AddrEccErrAddrHi = 12'h0C4;
  localparam logic [ApbAddrWidth-1:0] AddrEccErrCount = 12'h0C8;
  localparam logic [ApbAddrWidth-1:0] AddrEccCorrCount = 12'h0CC;
  localparam logic [ApbAddrWidth-1:0] AddrCounterCtrl = 12'h0D0;
  localparam logic [ApbAddrWidth-1:0] AddrOccupancy = 12'h100;
  localparam logic [ApbAddrWidth-1:0] AddrHitCount = 12'h120;

  // Per-partition banks span eight words
  localparam int MaskBankBits = PartIdxWidth + 2;
  localparam logic [ApbAddrWidth-MaskBankBits-1:0] ShadowBank =
      AddrShadowMask[ApbAddrWidth-1:MaskBankBits];
  localparam logic [ApbAddrWidth-MaskBankBits-1:0] ActiveBank =
      AddrActiveMask[ApbAddrWidth-1:MaskBankBits];
  localparam logic [ApbAddrWidth-MaskBankBits-1:0] OccupancyBank =
      AddrOccupancy[ApbAddrWidth-1:MaskBankBits];
  localparam logic [ApbAddrWidth-MaskBankBits-1:0] HitCountBank =
      AddrHitCount[ApbAddrWidth-1:MaskBankBits];

  // Constant register values
  localparam logic [ApbDataWidth-1:0] IdValue = 32'h4C4E_4459;
  localparam logic [ApbDataWidth-1:0] VersionValue = 32'h0001_0000;
  localparam way_mask_t MaskReset = '1;

  // Field widths and positions
  localparam int CountWidth = 16;
  localparam int HitCountWidth = 32;
  localparam int CorrCountWidth = 32;
  localparam int OccSumWidth = OccWidth + SliceIdxWidth;
  localparam int LineLoBits = ApbDataWidth - LineOffsetBits;
  localparam int EccKindLsb = 16;

  typedef logic [MaskBankBits-1:2] bank_idx_t;
  typedef logic [ApbAddrWidth-1:MaskBankBits] bank_t;
  typedef logic [NumSlices-1:0][$bits(wb_err_t)-1:0] wb_err_bits_t;
  typedef logic [NumSlices-1:0][$bits(ecc_err_t)-1:0] ecc_err_bits_t;

  typedef struct packed {
    logic ecc_err;
    logic prefill_err;
    logic prefill_done;
    logic reclaim_done;
    logic maint_err;
    logic maint_done;
    logic wb_err;
    logic commit_done;
  } irq_bits_t;

  typedef struct packed {
    logic prefill_full;
    logic prefill_busy;
    logic maint_busy;
    logic clear_done;
  } status_t;

  typedef struct packed {
    logic commit;
    logic arm;
  } commit_ctrl_t;

  typedef struct packed {
    part_id_t part;
    logic     spare;
    logic     by_range;
    logic     invalidate;
    logic     clean;
  } maint_reg_t;

  typedef struct packed {
    part_id_t part;
    logic [PfLinesWidth-1:0] lines;
  } pf_ctrl_t;

  typedef struct packed {
    logic clear_corr;
    logic clear_hits;
  } counter_ctrl_t;

  typedef struct packed {
    logic mapped;
    logic writable;
  } decode_t;

  logic ready_q;
  logic access;
  logic setup;
  logic apb_write;
  decode_t decode;
  logic refuse;
  logic [ApbAddrWidth-1:0] addr_q;
  logic [ApbDataWidth-1:0] wdata_q;
  logic in_shadow_bank;
  logic in_active_bank;
  logic in_occ_bank;
  logic in_hit_bank;
  bank_t setup_bank;
  bank_t bank;
  bank_idx_t bank_idx;
  logic [ApbDataWidth-1:0] read_value;
  logic read_q;
  logic pslverr_q;
  part_masks_t shadow_q;
  part_masks_t active_q;
  logic [NumParts-1:0] reclaim_q;
  logic arm_q;
  logic arm_next;
  logic write_commit_ctrl;
  logic write_shadow;
  logic write_reclaim;
  logic write_irq_status;
  logic write_irq_enable;
  logic write_maint_cmd;
  logic write_pf_ctrl;
  logic write_counter_ctrl;
  commit_ctrl_t commit_ctrl_wdata;
  // The spare bit of a command write is ignored, and a refusal reads neither the partition
  // nor the range of a command or descriptor
  /* verilator lint_off UNUSEDSIGNAL */
  maint_reg_t maint_setup_wdata;
  maint_reg_t maint_wdata;
  pf_ctrl_t pf_ctrl_setup_wdata;
  /* verilator lint_on UNUSEDSIGNAL */
  pf_ctrl_t pf_ctrl_wdata;
  counter_ctrl_t counter_ctrl_wdata;
  logic sw_commit;
  logic commit;
  part_masks_t lost_ways;
  logic reclaim_fire;
  irq_bits_t status_q;
  irq_bits_t status_next;
  irq_bits_t status_set;
  irq_bits_t enable_q;
  irq_bits_t enable_next;
  irq_bits_t status_clear;
  status_t block_status;
  logic irq_q;
  maint_reg_t maint_q;
  line_addr_t maint_lo_q;
  line_addr_t maint_hi_q;
  line_addr_t pf_base_q;
  logic wb_err_any;
  wb_err_t wb_err_log;
  logic [CountWidth-1:0] wb_err_count;
  logic ecc_err_any;
  ecc_err_t ecc_err_log;
  logic [CountWidth-1:0] ecc_err_count;
  logic [NumParts-1:0][HitCountWidth-1:0] hit_count;
  logic [CorrCountWidth-1:0] corr_count;
  logic [OccSumWidth-1:0] occ_sum;

  // Raise pready a cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign pready = ready_q;
  assign access = psel && penable && ready_q;

  // Decode the offset of the setup phase for the response
  assign setup_bank = paddr[ApbAddrWidth-1:MaskBankBits];

  always_comb begin
    decode = '{mapped: 1'b0, writable: 1'b0};
    if (paddr[1:0] == 2'b00) begin
      if (setup_bank == ShadowBank) begin
        decode = '{mapped: 1'b1, writable: 1'b1};
      end else if (setup_bank == ActiveBank || setup_bank == OccupancyBank ||
                   setup_bank == HitCountBank) begin
        decode = '{mapped: 1'b1, writable: 1'b0};
      end else begin
        case (paddr)
          AddrId, AddrVersion, AddrStatus, AddrWbErrAddrLo, AddrWbErrAddrHi, AddrWbErrCount,
              AddrEccErrAddrLo, AddrEccErrAddrHi, AddrEccErrCount, AddrEccCorrCount: begin
            decode = '{mapped: 1'b1, writable: 1'b0};
          end
          AddrCommitCtrl, AddrShadowReclaim, AddrIrqStatus, AddrIrqEnable, AddrMaintCmd,
              AddrMaintLoLo, AddrMaintLoHi, AddrMaintHiLo, AddrMaintHiHi, AddrPfBaseLo,
              AddrPfBaseHi, AddrPfCtrl, AddrCounterCtrl: begin
            decode = '{mapped: 1'b1, writable: 1'b1};
          end
          default: begin
            decode = '{mapped: 1'b0, writable: 1'b0};
          end
        endcase
      end
    end
  end

  // Refuse a command while the engine is busy, or about to be with the
  // reclaim of this cycle's commit, and a descriptor while the queue is full.
  // The refusal is decided in the cycle before the access completes, so that
  // pslverr comes from a flop.
  assign maint_setup_wdata   = maint_reg_t'(pwdata[$bits(maint_reg_t)-1:0]);
  assign pf_ctrl_setup_wdata = pf_ctrl_t'(pwdata[$bits(pf_ctrl_t)-1:0]);

  always_comb begin
    refuse = 1'b0;
    if (pwrite && paddr == AddrMaintCmd) begin
      refuse = maint_ctrl_busy || reclaim_fire ||
          !(maint_setup_wdata.clean || maint_setup_wdata.invalidate);
    end else if (pwrite && paddr == AddrPfCtrl) begin
      refuse = stash_ctrl_full || pf_ctrl_setup_wdata.lines == '0;
    end
  end

  // Register the address and write data in the setup phase. The write decode, the read
  // select and every payload then start from flops, and only the access strobe comes from
  // the bus in the completing cycle.
  assign setup = psel && !access;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr_q  <= '0;
      wdata_q <= '0;
    end else if (setup) begin
      addr_q  <= paddr;
      wdata_q <= pwdata;
    end
  end

  // Take writes that complete without error
  assign apb_write = access && pwrite && !pslverr_q;
  assign bank = addr_q[ApbAddrWidth-1:MaskBankBits];
  assign bank_idx = addr_q[MaskBankBits-1:2];
  assign in_shadow_bank = (bank == ShadowBank);
  assign in_active_bank = (bank == ActiveBank);
  assign in_occ_bank = (bank == OccupancyBank);
  assign in_hit_bank = (bank == HitCountBank);
  assign write_shadow = apb_write && in_shadow_bank;
  assign write_commit_ctrl = apb_write && (addr_q == AddrCommitCtrl);
  assign write_reclaim = apb_write && (addr_q == AddrShadowReclaim);
  assign write_irq_status = apb_write && (addr_q == AddrIrqStatus);
  assign write_irq_enable = apb_write && (addr_q == AddrIrqEnable);
  assign write_maint_cmd = apb_write && (addr_q == AddrMaintCmd);
  assign write_pf_ctrl = apb_write && (addr_q == AddrPfCtrl);
  assign write_counter_ctrl = apb_write && (addr_q == AddrCounterCtrl);
  assign commit_ctrl_wdata = commit_ctrl_t'(wdata_q[$bits(commit_ctrl_t)-1:0]);
  assign counter_ctrl_wdata = counter_ctrl_t'(wdata_q[$bits(counter_ctrl_t)-1:0]);
  assign maint_wdata = maint_reg_t'(wdata_q[$bits(maint_reg_t)-1:0]);
  assign pf_ctrl_wdata = pf_ctrl_t'(wdata_q[$bits(pf_ctrl_t)-1:0]);

  // Select the read data
  assign block_status = '{
          prefill_full: stash_ctrl_full,
          prefill_busy: stash_ctrl_busy,
          maint_busy: maint_ctrl_busy,
          clear_done: ctrl_clear_done
      };

  always_comb begin
    read_value = '0;
    if (in_shadow_bank) begin
      read_value[NumWays-1:0] = shadow_q[bank_idx];
    end else if (in_active_bank) begin
      read_value[NumWays-1:0] = active_q[bank_idx];
    end else if (in_occ_bank) begin
      read_value[OccSumWidth-1:0] = occ_sum;
    end else if (in_hit_bank) begin
      read_value = hit_count[bank_idx];
    end else begin
      case (addr_q)
        AddrId: read_value = IdValue;
        AddrVersion: read_value = VersionValue;
        AddrStatus: read_value[$bits(status_t)-1:0] = block_status;
        AddrCommitCtrl:
        read_value[$bits(commit_ctrl_t)-1:0] = commit_ctrl_t'{commit: 1'b0, arm: arm_q};
        AddrShadowReclaim: read_value[NumParts-1:0] = reclaim_q;
        AddrIrqStatus: read_value[$bits(irq_bits_t)-1:0] = status_q;
        AddrIrqEnable: read_value[$bits(irq_bits_t)-1:0] = enable_q;
        AddrWbErrAddrLo: read_value = line_word(wb_err_log.line_addr, 1'b0);
        AddrWbErrAddrHi: read_value = line_word(wb_err_log.line_addr, 1'b1);
        AddrWbErrCount: read_value[CountWidth-1:0] = wb_err_count;
        AddrMaintCmd: read_value[$bits(maint_reg_t)-1:0] = maint_q;
        AddrMaintLoLo: read_value = line_word(maint_lo_q, 1'b0);
        AddrMaintLoHi: read_value = line_word(maint_lo_q, 1'b1);
        AddrMaintHiLo: read_value = line_word(maint_hi_q, 1'b0);
        AddrMaintHiHi: read_value = line_word(maint_hi_q, 1'b1);
        AddrPfBaseLo: read_value = line_word(pf_base_q, 1'b0);
        AddrPfBaseHi: read_value = line_word(pf_base_q, 1'b1);
        AddrEccErrAddrLo: read_value = line_word(ecc_err_log.line_addr, 1'b0);
        AddrEccErrAddrHi: begin
          read_value = line_word(ecc_err_log.line_addr, 1'b1);
          read_value[EccKindLsb+:$bits(ecc_kind_e)] = ecc_err_log.kind;
        end
        AddrEccErrCount: read_value[CountWidth-1:0] = ecc_err_count;
        AddrEccCorrCount: read_value = corr_count;
        default: read_value = '0;
      endcase
    end
  end

  // Decide the response in the cycles before the access completes. The read data is selected
  // by the registered address in the completing cycle, so pslverr comes from a flop and prdata
  // from a multiplexer of flops.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q    <= 1'b0;
      pslverr_q <= 1'b0;
    end else begin
      read_q    <= setup && !pwrite && decode.mapped;
      pslverr_q <= setup && (!(decode.mapped && (decode.writable || !pwrite)) || refuse);
    end
  end

  assign prdata  = read_q ? read_value : '0;
  assign pslverr = pslverr_q;

  // Write the shadow masks and reclaim bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q <= part_masks_t'({NumParts{MaskReset}});
    end else if (write_shadow) begin
      shadow_q[bank_idx] <= wdata_q[NumWays-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reclaim_q <= '0;
    end else if (write_reclaim) begin
      reclaim_q <= wdata_q[NumParts-1:0];
    end
  end

  // Commit on an armed frame sync or a software command
  assign sw_commit = write_commit_ctrl && commit_ctrl_wdata.commit;
  assign commit = (arm_q && frame_sync) || sw_commit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= part_masks_t'({NumParts{MaskReset}});
    end else if (commit) begin
      active_q <= shadow_q;
    end
  end

  assign ctrl_port_masks = active_q;

  // A write in the commit cycle sets the arm bit for the next frame
  always_comb begin
    if (write_commit_ctrl) begin
      arm_next = commit_ctrl_wdata.arm && !commit_ctrl_wdata.commit;
    end else if (commit) begin
      arm_next = 1'b0;
    end else begin
      arm_next = arm_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_q <= 1'b0;
    end else if (write_commit_ctrl || commit) begin
      arm_q <= arm_next;
    end
  end

  // Reclaim the ways that partitions with their reclaim bit lose at a commit
  always_comb begin
    for (int part = 0; part < NumParts; part++) begin
      lost_ways[part] = reclaim_q[part] ? active_q[part] & ~shadow_q[part] : '0;
    end
  end

  assign reclaim_fire = commit && (lost_ways != '0);
  assign ctrl_maint_reclaim_valid = reclaim_fire;
  assign ctrl_maint_reclaim_ways = lost_ways;

  // Hold the maintenance command and its range
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      maint_q <= '0;
    end else if (write_maint_cmd) begin
      maint_q <= '{
          part: maint_wdata.part,
          spare: 1'b0,
          by_range: maint_wdata.by_range,
          invalidate: maint_wdata.invalidate,
          clean: maint_wdata.clean
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      maint_lo_q <= '0;
      maint_hi_q <= '0;
      pf_base_q  <= '0;
    end else if (apb_write) begin
      maint_lo_q <= line_write(
          maint_lo_q, addr_q == AddrMaintLoLo, addr_q == AddrMaintLoHi, wdata_q
      );
      maint_hi_q <= line_write(
          maint_hi_q, addr_q == AddrMaintHiLo, addr_q == AddrMaintHiHi, wdata_q
      );
      pf_base_q <= line_write(pf_base_q, addr_q == AddrPfBaseLo, addr_q == AddrPfBaseHi, wdata_q);
    end
  end

  // Start a command with the accepted write
  assign ctrl_maint_cmd_valid = write_maint_cmd;
  assign ctrl_maint_cmd = '{
          clean: maint_wdata.clean,
          invalidate: maint_wdata.invalidate,
          match: maint_wdata.by_range ? MatchRange : MatchPart,
          part: maint_wdata.part,
          lo: maint_lo_q,
          hi: maint_hi_q,
          reclaim_ways: '0
      };

  // Queue a descriptor with the accepted write
  assign ctrl_stash_desc_valid = write_pf_ctrl;
  assign ctrl_stash_desc = '{
          base: pf_base_q,
          lines: pf_ctrl_wdata.lines,
          part: pf_ctrl_wdata.part
      };

  // Set and clear the interrupt status. An event in the clearing cycle keeps its bit set.
  assign status_set = '{
          ecc_err: ecc_err_any,
          prefill_err: stash_ctrl_done && stash_ctrl_err,
          prefill_done: stash_ctrl_done,
          reclaim_done: maint_ctrl_reclaim_done,
          maint_err: (maint_ctrl_done || maint_ctrl_reclaim_done) && maint_ctrl_err,
          maint_done: maint_ctrl_done,
          wb_err: wb_err_any,
          commit_done: commit
      };
  assign status_clear = write_irq_status ? irq_bits_t'(wdata_q[$bits(irq_bits_t)-1:0]) : '0;
  assign status_next = status_set | (status_q & ~status_clear);
  assign enable_next = write_irq_enable ? irq_bits_t'(wdata_q[$bits(irq_bits_t)-1:0]) : enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
      enable_q <= '0;
      irq_q    <= 1'b0;
    end else begin
      status_q <= status_next;
      enable_q <= enable_next;
      irq_q    <= |(status_next & enable_next);
    end
  end

  assign irq = irq_q;

  // Write-back error log, cleared with its status bit
  lnd_part_err_log #(
      .EntryWidth($bits(wb_err_t)),
      .CountWidth(CountWidth)
  ) u_wb_err_log (
      .clk            (clk),
      .rst_n          (rst_n),
      .slice_log_valid(slice_ctrl_wb_err_valid),
      .slice_log_entry(wb_err_bits_t'(slice_ctrl_wb_err)),
      .ctrl_log_clear (status_clear.wb_err),
      .log_ctrl_any   (wb_err_any),
      .log_ctrl_entry (wb_err_log),
      .log_ctrl_count (wb_err_count)
  );

  // Uncorrectable data error log, cleared with its status bit
  lnd_part_err_log #(
      .EntryWidth($bits(ecc_err_t)),
      .CountWidth(CountWidth)
  ) u_ecc_err_log (
      .clk            (clk),
      .rst_n          (rst_n),
      .slice_log_valid(slice_ctrl_ecc_err_valid),
      .slice_log_entry(ecc_err_bits_t'(slice_ctrl_ecc_err)),
      .ctrl_log_clear (status_clear.ecc_err),
      .log_ctrl_any   (ecc_err_any),
      .log_ctrl_entry (ecc_err_log),
      .log_ctrl_count (ecc_err_count)
  );

  // Hit, corrected-error and occupancy counters
  lnd_part_stats #(
      .HitCountWidth (HitCountWidth),
      .CorrCountWidth(CorrCountWidth),
      .OccSumWidth   (OccSumWidth)
  ) u_stats (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .slice_stats_hit_valid (slice_ctrl_hit_valid),
      .slice_stats_hit_part  (slice_ctrl_hit_part),
      .slice_stats_corr_valid(slice_ctrl_ecc_corr_valid),
      .slice_stats_occ       (slice_ctrl_occ),
      .ctrl_stats_clear_hits (write_counter_ctrl && counter_ctrl_wdata.clear_hits),
      .ctrl_stats_clear_corr (write_counter_ctrl && counter_ctrl_wdata.clear_corr),
      .ctrl_stats_occ_part   (part_id_t'(bank_idx)),
      .stats_ctrl_hit_count  (hit_count),
      .stats_ctrl_corr_count (corr_count),
      .stats_ctrl_occ_sum    (occ_sum)
  );

  // Low or high word of a line address register
  function automatic logic [ApbDataWidth-1:0] line_word(line_addr_t line_addr, logic high);
    if (high) begin
      return ApbDataWidth'(line_addr[LineAddrWidth-1:LineLoBits]);
    end
    return {line_addr[LineLoBits-1:0], {LineOffsetBits{1'b0}}};
  endfunction

  // Update a line address register from a write to its low or high word
  function automatic line_addr_t line_write(line_addr_t line_addr, logic lo_write, logic hi_write,
                                            logic [ApbDataWidth-1:0] data);
    line_addr_t next_addr;
    next_addr = line_addr;
    if (lo_write) begin
      next_addr[LineLoBits-1:0] = data[ApbDataWidth-1:LineOffsetBits];
    end
    if (hi_write) begin
      next_addr[LineAddrWidth-1:LineLoBits] = data[LineAddrWidth-LineLoBits-1:0];
    end
    return next_addr;
  endfunction

endmodule
