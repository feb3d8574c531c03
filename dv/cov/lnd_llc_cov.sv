// Test plan cover points

// Every covergroup of the block lives in this one instance, bound into lnd_llc. Verilator keys a
// covergroup bin by its type and not by its instance, so a covergroup in a module that is bound
// more than once would have its instances overwrite each other in the coverage data.
module lnd_llc_cov
  import lnd_pkg::*;
  import lnd_slice_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // maintenance engine and partition control
    input logic        maint_start,
    input maint_cmd_t  maint_cmd,
    input logic        maint_walking,
    input logic        commit,
    input part_masks_t active_masks,
    input part_masks_t shadow_masks,
    input logic        reclaim_valid,
    input logic        reclaim_live,
    input logic        reclaim_start,

    // slice pools and walk slot
    input logic [NumSlices-1:0][ MshrCountWidth-1:0] mshr_free_count,
    input logic [NumSlices-1:0][EvictCountWidth-1:0] evict_free_count,
    input logic [NumSlices-1:0]                      walk_urgent,
    input logic [NumSlices-1:0]                      port_waiting,

    // prefill lines finished unsent for an empty mask, and prefill slots at S1
    input logic [NumSlices-1:0] prefill_unsent,
    input logic [NumSlices-1:0] prefill_s1,
    input logic [NumSlices-1:0] hit_s1,
    input logic [NumSlices-1:0] mshr_hit_s1,

    // decisions at S2
    input logic      [NumSlices-1:0]               port_s2,
    input logic      [NumSlices-1:0]               write_s2,
    input logic      [NumSlices-1:0]               accept_s2,
    input logic      [NumSlices-1:0]               hit_served_s2,
    input logic      [NumSlices-1:0]               hit_dirty_s2,
    input logic      [NumSlices-1:0]               full_line_s2,
    input req_hdr_t  [NumSlices-1:0]               hdr_s2,
    input port_idx_t [NumSlices-1:0]               port_idx_s2,
    input logic      [NumSlices-1:0]               op_valid_s2,
    input mshr_op_t  [NumSlices-1:0]               op_s2,
    input logic      [NumSlices-1:0][NumMshrs-1:0] mshr_dirty,
    input logic      [NumSlices-1:0]               responds_s2,
    input data_op_t  [NumSlices-1:0]               data_op_s2,

    // read-out lane: marks at S1, refusals at S2, read-outs and wake-ups
    input logic [NumSlices-1:0]               lane_pending_s1,
    input logic [NumSlices-1:0]               lane_victim_skip_s1,
    input logic [NumSlices-1:0]               lane_wait_s2,
    input logic [NumSlices-1:0]               replay_s2,
    input logic [NumSlices-1:0]               prefill_s2,
    input logic [NumSlices-1:0]               hit_s2,
    input logic [NumSlices-1:0]               readout_launch,
    input logic [NumSlices-1:0]               readout_granted,
    input logic [NumSlices-1:0]               readout_report_room,
    input logic [NumSlices-1:0]               readout_report_full,
    input logic [NumSlices-1:0]               wake_s2,
    input logic [NumSlices-1:0]               readout_wake,
    input logic [NumSlices-1:0][NumPorts-1:0] port_blocked,
    input logic [NumSlices-1:0][NumPorts-1:0] port_rewind,

    // data errors
    input logic     [NumSlices-1:0] ecc_err_valid,
    input ecc_err_t [NumSlices-1:0] ecc_err,

    // memory side
    input logic [NumSlices-1:0]      m_axi_rvalid,
    input logic [NumSlices-1:0]      m_axi_rready,
    input logic [NumSlices-1:0][1:0] m_axi_rresp,
    input logic [NumSlices-1:0]      m_axi_bvalid,
    input logic [NumSlices-1:0]      m_axi_bready,
    input logic [NumSlices-1:0][1:0] m_axi_bresp,

    // slave ports
    input logic [NumPorts-1:0]      s_axi_rvalid,
    input logic [NumPorts-1:0]      s_axi_rready,
    input logic [NumPorts-1:0][1:0] s_axi_rresp,
    input logic [NumPorts-1:0]      s_axi_bvalid,
    input logic [NumPorts-1:0]      s_axi_bready,
    input logic [NumPorts-1:0][1:0] s_axi_bresp,

    // APB
    input logic                    psel,
    input logic                    penable,
    input logic                    pwrite,
    input logic [ApbAddrWidth-1:0] paddr,
    input logic [ApbDataWidth-1:0] pwdata,
    input logic                    pslverr,
    input logic                    reg_mapped,
    input logic                    reg_writable,
    input logic                    maint_busy,
    input logic                    reclaim_fire,
    input logic                    prefill_full
);

  localparam logic [ApbAddrWidth-1:0] AddrMaintCmd = 12'h060;
  localparam logic [ApbAddrWidth-1:0] AddrPfCtrl = 12'h07C;
  localparam int RaceWindow = 64;

  typedef enum int {
    ChangeNone,
    ChangeShrink,
    ChangeGrow,
    ChangeMixed
  } mask_change_e;

  typedef enum int {
    ErrFillSlverr,
    ErrFillDecerr,
    ErrWbSlverr,
    ErrWbDecerr,
    ErrReadFill,
    ErrWriteFill,
    ErrReadEcc,
    ErrPartialEcc,
    ErrPinRresp,
    ErrPinBresp,
    ErrApbMisaligned,
    ErrApbReserved,
    ErrApbReadOnly,
    ErrApbMaintBusy,
    ErrApbMaintNoOp,
    ErrApbPrefillFull,
    ErrApbPrefillZero
  } err_source_e;

  typedef enum int {
    ConsumeClean,
    ConsumeDirty,
    ConsumePending
  } consume_e;

  typedef enum int {
    LaneReadHit,
    LaneReadMiss,
    LaneWriteHit,
    LaneWriteMiss,
    LanePrefill,
    LaneReplay
  } lane_slot_e;

  typedef enum int {
    ReportRoom,
    ReportFullInFlight,
    ReportFull
  } report_room_e;

  typedef enum int {
    PrefillHit,
    PrefillMerge,
    PrefillMiss,
    PrefillEmpty
  } prefill_e;

  // Maintenance commands by kind and scope
  covergroup cg_maint_cmd with function sample (logic [1:0] kind, logic by_range);
    cp_kind: coverpoint kind {bins clean = {2'b01}; bins invalidate = {2'b10}; bins both = {2'b11};}
    cp_scope: coverpoint by_range {bins by_part = {1'b0}; bins by_range = {1'b1};}
    kind_x_scope: cross cp_kind, cp_scope;
  endgroup

  // Commits that change the mask of the partition being walked
  covergroup cg_commit_walk with function sample (mask_change_e change);
    cp_change: coverpoint change {
      bins unchanged = {ChangeNone};
      bins shrink = {ChangeShrink};
      bins grow = {ChangeGrow};
      bins mixed = {ChangeMixed};
    }
  endgroup

  // Reclaims, the second and later ones merged into a queued one
  covergroup cg_reclaim with function sample (logic merged);
    cp_merge: coverpoint merged {bins queued = {1'b0}; bins merged = {1'b1};}
  endgroup

  // Reads copied from the eviction buffer, and those that met a write of another port
  covergroup cg_evict_copy with function sample (logic written);
    cp_written: coverpoint written {bins read = {1'b0}; bins read_written = {1'b1};}
  endgroup

  // Consume-once reads by the state of their line
  covergroup cg_consume_once with function sample (consume_e line_state);
    cp_line: coverpoint line_state {
      bins clean = {ConsumeClean};
      bins dirty = {ConsumeDirty};
      bins pending_write = {ConsumePending};
    }
  endgroup

  // Stash writes of a whole line
  covergroup cg_stash_write with function sample (logic hit);
    cp_lookup: coverpoint hit {bins miss = {1'b0}; bins hit = {1'b1};}
  endgroup

  // Prefill lines by lookup outcome
  covergroup cg_prefill with function sample (prefill_e outcome);
    cp_outcome: coverpoint outcome {
      bins hit = {PrefillHit};
      bins merge = {PrefillMerge};
      bins miss = {PrefillMiss};
      bins empty_mask = {PrefillEmpty};
    }
  endgroup

  // Uncorrectable data errors by access kind
  covergroup cg_double_bit with function sample (ecc_kind_e kind);
    cp_kind: coverpoint kind {
      bins read = {EccKindRead};
      bins write_back = {EccKindWriteBack};
      bins partial_write = {EccKindPartial};
    }
  endgroup

  // Error responses by source
  covergroup cg_error with function sample (err_source_e source);
    cp_source: coverpoint source {
      bins fill_slverr = {ErrFillSlverr};
      bins fill_decerr = {ErrFillDecerr};
      bins write_back_slverr = {ErrWbSlverr};
      bins write_back_decerr = {ErrWbDecerr};
      bins read_fill_failed = {ErrReadFill};
      bins write_fill_failed = {ErrWriteFill};
      bins read_double_bit = {ErrReadEcc};
      bins partial_double_bit = {ErrPartialEcc};
      bins rresp_slverr = {ErrPinRresp};
      bins bresp_slverr = {ErrPinBresp};
      bins apb_misaligned = {ErrApbMisaligned};
      bins apb_reserved = {ErrApbReserved};
      bins apb_read_only = {ErrApbReadOnly};
      bins apb_maint_busy = {ErrApbMaintBusy};
      bins apb_maint_no_op = {ErrApbMaintNoOp};
      bins apb_prefill_full = {ErrApbPrefillFull};
      bins apb_prefill_zero = {ErrApbPrefillZero};
    }
  endgroup

  // MSHR and eviction-buffer counts of each slice, sampled when they change
  covergroup cg_pools with function sample (int slice, int mshr_used, int evict_used);
    cp_slice: coverpoint slice {
      bins slice0 = {0}; bins slice1 = {1}; bins slice2 = {2}; bins slice3 = {3};
    }
    cp_mshr: coverpoint mshr_used {
      bins mshr_0 = {0}; bins mshr_31 = {NumMshrs - 1}; bins mshr_32 = {NumMshrs};
    }
    cp_evict: coverpoint evict_used {bins evict_0 = {0}; bins evict_32 = {NumEvict};}
    slice_x_mshr: cross cp_slice, cp_mshr;
    slice_x_evict: cross cp_slice, cp_evict;
  endgroup

  // Walk slots taken by the cap while a port queue waits
  covergroup cg_walk_cap with function sample (int slice);
    cp_slice: coverpoint slice {
      bins slice0 = {0}; bins slice1 = {1}; bins slice2 = {2}; bins slice3 = {3};
    }
  endgroup

  // Slots that meet a line waiting in the read-out lane, by kind and lookup
  covergroup cg_lane_line with function sample (lane_slot_e kind);
    cp_kind: coverpoint kind {
      bins read_hit_served = {LaneReadHit};
      bins read_miss_refused = {LaneReadMiss};
      bins write_hit_refused = {LaneWriteHit};
      bins write_miss_refused = {LaneWriteMiss};
      bins prefill_refused = {LanePrefill};
      bins replay_refused = {LaneReplay};
    }
  endgroup

  // Wake-ups of port queues refused on a line waiting in the read-out lane
  covergroup cg_lane_wake with function sample (logic by_readout);
    cp_source: coverpoint by_readout {bins other = {1'b0}; bins readout_alloc = {1'b1};}
  endgroup

  // Misses that allocate in a set whose pending ways the victim choice leaves out
  covergroup cg_lane_victim with function sample (int slice);
    cp_slice: coverpoint slice {
      bins slice0 = {0}; bins slice1 = {1}; bins slice2 = {2}; bins slice3 = {3};
    }
  endgroup

  // Read-outs by the cycle they take and the room in the report queue, where the reports of
  // read-outs in flight count as queued
  covergroup cg_readout with function sample (logic granted, report_room_e room);
    cp_cycle: coverpoint granted {bins free_cycle = {1'b0}; bins granted_slot = {1'b1};}
    cp_reports: coverpoint room {
      bins room = {ReportRoom};
      bins full_in_flight = {ReportFullInFlight};
      bins full = {ReportFull};
    }
  endgroup

  cg_maint_cmd    maint_cmd_cg = new();
  cg_commit_walk  commit_walk_cg = new();
  cg_reclaim      reclaim_cg = new();
  cg_evict_copy   evict_copy_cg = new();
  cg_consume_once consume_once_cg = new();
  cg_stash_write  stash_write_cg = new();
  cg_prefill      prefill_cg = new();
  cg_double_bit   double_bit_cg = new();
  cg_error        error_cg = new();
  cg_pools        pools_cg = new();
  cg_walk_cap     walk_cap_cg = new();
  cg_lane_line    lane_line_cg = new();
  cg_lane_wake    lane_wake_cg = new();
  cg_lane_victim  lane_victim_cg = new();
  cg_readout      readout_cg = new();

  // Last eviction-buffer copy read and last port write of each slice
  line_addr_t     copy_line               [NumSlices];
  port_idx_t      copy_port               [NumSlices];
  longint         copy_cycle              [NumSlices];
  logic           copy_seen               [NumSlices];
  line_addr_t     write_line              [NumSlices];
  port_idx_t      write_port              [NumSlices];
  longint         write_cycle             [NumSlices];
  logic           write_seen              [NumSlices];

  // Lane marks and victim skips of the slot now in S2, and whether each port's last refusal
  // was on a line waiting in the lane
  logic           lane_pending_s2         [NumSlices];
  logic           lane_victim_skip_s2     [NumSlices];
  logic           lane_refused            [NumSlices] [NumPorts];

  int             mshr_used_last          [NumSlices];
  int             evict_used_last         [NumSlices];
  err_source_e    apb_reason;
  logic           apb_reason_valid;
  longint         cycle;

  // Classify an APB write or read refusal in its setup cycle
  function automatic logic apb_refusal(output err_source_e reason);
    logic [ApbDataWidth-1:0] data;
    data   = pwdata;
    reason = ErrApbReserved;
    if (paddr[1:0] != 2'b00) begin
      reason = ErrApbMisaligned;
    end else if (!reg_mapped) begin
      reason = ErrApbReserved;
    end else if (pwrite && !reg_writable) begin
      reason = ErrApbReadOnly;
    end else if (pwrite && (paddr == AddrMaintCmd) && (maint_busy || reclaim_fire)) begin
      reason = ErrApbMaintBusy;
    end else if (pwrite && (paddr == AddrMaintCmd) && (data[1:0] == 2'b00)) begin
      reason = ErrApbMaintNoOp;
    end else if (pwrite && (paddr == AddrPfCtrl) && prefill_full) begin
      reason = ErrApbPrefillFull;
    end else if (pwrite && (paddr == AddrPfCtrl) && (data[PfLinesWidth-1:0] == '0)) begin
      reason = ErrApbPrefillZero;
    end else begin
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // Compare the old and new mask of a partition
  function automatic mask_change_e change_of(way_mask_t old_mask, way_mask_t new_mask);
    logic lost;
    logic gained;
    lost   = (old_mask & ~new_mask) != '0;
    gained = (new_mask & ~old_mask) != '0;
    if (lost && gained) return ChangeMixed;
    if (lost) return ChangeShrink;
    if (gained) return ChangeGrow;
    return ChangeNone;
  endfunction

  initial begin
    for (int slice = 0; slice < NumSlices; slice++) begin
      copy_seen[slice] = 1'b0;
      write_seen[slice] = 1'b0;
      mshr_used_last[slice] = -1;
      evict_used_last[slice] = -1;
      lane_pending_s2[slice] = 1'b0;
      lane_victim_skip_s2[slice] = 1'b0;
      for (int port = 0; port < NumPorts; port++) begin
        lane_refused[slice][port] = 1'b0;
      end
    end
    apb_reason_valid = 1'b0;
    apb_reason = ErrApbReserved;
    cycle = 0;
  end

  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin

      // Sample the command and partition events
      if (maint_start && (maint_cmd.match != MatchReclaim)) begin
        maint_cmd_cg.sample({maint_cmd.invalidate, maint_cmd.clean}, maint_cmd.match == MatchRange);
      end
      if (commit && maint_walking && (maint_cmd.match == MatchPart)) begin
        commit_walk_cg.sample(change_of(active_masks[maint_cmd.part], shadow_masks[maint_cmd.part]
                              ));
      end
      if (reclaim_valid) begin
        reclaim_cg.sample(reclaim_live && !reclaim_start);
      end

      for (int slice = 0; slice < NumSlices; slice++) begin
        int mshr_used;
        int evict_used;

        // Sample the pool counts on a change
        mshr_used  = NumMshrs - int'(mshr_free_count[slice]);
        evict_used = NumEvict - int'(evict_free_count[slice]);
        if ((mshr_used != mshr_used_last[slice]) || (evict_used != evict_used_last[slice])) begin
          pools_cg.sample(slice, mshr_used, evict_used);
          mshr_used_last[slice]  = mshr_used;
          evict_used_last[slice] = evict_used;
        end

        // Sample the walk cap under contention
        if (walk_urgent[slice] && port_waiting[slice]) begin
          walk_cap_cg.sample(slice);
        end

        // Sort the slots that meet a line in the read-out lane
        if (port_s2[slice] && lane_pending_s2[slice] && !write_s2[slice] &&
            hit_served_s2[slice]) begin
          lane_line_cg.sample(LaneReadHit);
        end
        if (lane_wait_s2[slice] && !accept_s2[slice]) begin
          if (port_s2[slice]) begin
            if (write_s2[slice]) begin
              lane_line_cg.sample(hit_s2[slice] ? LaneWriteHit : LaneWriteMiss);
            end else begin
              lane_line_cg.sample(LaneReadMiss);
            end
          end else if (prefill_s2[slice]) begin
            lane_line_cg.sample(LanePrefill);
          end else if (replay_s2[slice]) begin
            lane_line_cg.sample(LaneReplay);
          end
        end

        // Sample the misses that allocate with pending ways left out
        if (lane_victim_skip_s2[slice] && op_valid_s2[slice] && (op_s2[slice].op == MshrOpAlloc))
        begin
          lane_victim_cg.sample(slice);
        end

        // Sample the wake-ups of queues refused on a lane line, then note each refusal
        for (int port = 0; port < NumPorts; port++) begin
          if (port_blocked[slice][port] && wake_s2[slice] && !port_rewind[slice][port] &&
              lane_refused[slice][port]) begin
            lane_wake_cg.sample(readout_wake[slice]);
            lane_refused[slice][port] = 1'b0;
          end
          if (port_rewind[slice][port]) begin
            lane_refused[slice][port] = lane_wait_s2[slice];
          end
        end

        // Sort the read-outs
        if (readout_launch[slice]) begin
          if (readout_report_full[slice]) begin
            readout_cg.sample(readout_granted[slice], ReportFull);
          end else if (!readout_report_room[slice]) begin
            readout_cg.sample(readout_granted[slice], ReportFullInFlight);
          end else begin
            readout_cg.sample(readout_granted[slice], ReportRoom);
          end
        end
        lane_pending_s2[slice] = lane_pending_s1[slice];
        lane_victim_skip_s2[slice] = lane_victim_skip_s1[slice];

        // Sort the prefill lines
        if (prefill_unsent[slice]) begin
          prefill_cg.sample(PrefillEmpty);
        end
        if (prefill_s1[slice]) begin
          if (hit_s1[slice]) begin
            prefill_cg.sample(PrefillHit);
          end else if (mshr_hit_s1[slice]) begin
            prefill_cg.sample(PrefillMerge);
          end else begin
            prefill_cg.sample(PrefillMiss);
          end
        end

        // Sort the served port hits
        if (hit_served_s2[slice]) begin
          if (!write_s2[slice] && hdr_s2[slice].consume_once) begin
            consume_once_cg.sample(hit_dirty_s2[slice] ? ConsumeDirty : ConsumeClean);
          end
          if (write_s2[slice] && hdr_s2[slice].stash && full_line_s2[slice]) begin
            stash_write_cg.sample(1'b1);
          end
        end

        // Sort the MSHR updates
        if (op_valid_s2[slice]) begin
          if ((op_s2[slice].op == MshrOpAlloc) && (op_s2[slice].fill == FillNone)) begin
            stash_write_cg.sample(1'b0);
          end
          if ((op_s2[slice].op == MshrOpMerge) && op_s2[slice].target.consume_once &&
              !op_s2[slice].target.write && mshr_dirty[slice][op_s2[slice].idx]) begin
            consume_once_cg.sample(ConsumePending);
          end
          if ((op_s2[slice].op == MshrOpAlloc) && (op_s2[slice].fill == FillCopy) &&
              !op_s2[slice].target.write && !op_s2[slice].target.prefill) begin
            copy_line[slice]  = op_s2[slice].line_addr;
            copy_port[slice]  = op_s2[slice].target.port;
            copy_cycle[slice] = cycle;
            copy_seen[slice]  = 1'b1;
            evict_copy_cg.sample(
                write_seen[slice] && (write_line[slice] == copy_line[slice]) &&
                                 (write_port[slice] != copy_port[slice]) &&
                                 (cycle - write_cycle[slice] <= RaceWindow));
          end
        end

        // Pair port writes with a copy read of the same line from another port
        if (port_s2[slice] && write_s2[slice] && accept_s2[slice]) begin
          write_line[slice]  = hdr_s2[slice].line_addr;
          write_port[slice]  = port_idx_s2[slice];
          write_cycle[slice] = cycle;
          write_seen[slice]  = 1'b1;
          if (copy_seen[slice] && (copy_line[slice] == write_line[slice]) &&
              (copy_port[slice] != write_port[slice]) &&
              (cycle - copy_cycle[slice] <= RaceWindow)) begin
            evict_copy_cg.sample(1'b1);
          end
        end

        // Sample the error sources inside the slice
        if (responds_s2[slice] && data_op_s2[slice].rsp_err) begin
          error_cg.sample(ErrReadFill);
        end
        if (data_op_s2[slice].wack && data_op_s2[slice].wack_err) begin
          error_cg.sample(ErrWriteFill);
        end
        if (ecc_err_valid[slice]) begin
          double_bit_cg.sample(ecc_err[slice].kind);
          if (ecc_err[slice].kind == EccKindRead) begin
            error_cg.sample(ErrReadEcc);
          end else if (ecc_err[slice].kind == EccKindPartial) begin
            error_cg.sample(ErrPartialEcc);
          end
        end

        // Sample the memory-side error responses
        if (m_axi_rvalid[slice] && m_axi_rready[slice]) begin
          if (m_axi_rresp[slice] == RespSlvErr) error_cg.sample(ErrFillSlverr);
          if (m_axi_rresp[slice] == RespDecErr) error_cg.sample(ErrFillDecerr);
        end
        if (m_axi_bvalid[slice] && m_axi_bready[slice]) begin
          if (m_axi_bresp[slice] == RespSlvErr) error_cg.sample(ErrWbSlverr);
          if (m_axi_bresp[slice] == RespDecErr) error_cg.sample(ErrWbDecerr);
        end
      end

      // Sample the error responses at the slave ports
      for (int port = 0; port < NumPorts; port++) begin
        if (s_axi_rvalid[port] && s_axi_rready[port] && (s_axi_rresp[port] == RespSlvErr)) begin
          error_cg.sample(ErrPinRresp);
        end
        if (s_axi_bvalid[port] && s_axi_bready[port] && (s_axi_bresp[port] == RespSlvErr)) begin
          error_cg.sample(ErrPinBresp);
        end
      end

      // Sort the APB refusals
      if (psel && !penable) begin
        apb_reason_valid = apb_refusal(apb_reason);
      end
      if (psel && penable && pslverr) begin
        if (apb_reason_valid) begin
          error_cg.sample(apb_reason);
        end
        apb_reason_valid = 1'b0;
      end
    end
  end

endmodule
