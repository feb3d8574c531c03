// Slice internal types

package lnd_slice_pkg;

  import lnd_pkg::*;

  // Sizes
  localparam int TargetIdxWidth = $clog2(MaxTargets);
  localparam int TargetCountWidth = $clog2(MaxTargets + 1);
  localparam int MshrCountWidth = $clog2(NumMshrs + 1);
  localparam int EvictCountWidth = EvictIdxWidth + 1;
  localparam int NumBanks = 4;
  localparam int BankBits = $clog2(NumBanks);
  localparam int GranuleBytes = 8;
  localparam int HalfBytes = LineBytes / BeatsPerLine;
  localparam int GranulesPerHalf = GranulesPerLine / BeatsPerLine;

  // Cycles a read-out waits for a free bank before the lane asks S0 for an empty slot
  localparam int OutOfferWait = 4;

  // Slot sources in priority order, the port queues last
  localparam int SrcInstall = 0;
  localparam int SrcReplay = 1;
  localparam int SrcWalk = 2;
  localparam int SrcPrefill = 3;
  localparam int SrcPort = 4;
  localparam int NumSources = SrcPort + NumPorts;

  typedef logic [PortIdxWidth-1:0] port_idx_t;
  typedef logic [MshrIdxWidth-1:0] mshr_idx_t;
  typedef logic [EvictIdxWidth-1:0] evict_idx_t;
  typedef logic [BeatsPerLine-1:0] halves_t;
  typedef logic [GranulesPerLine-1:0] gran_mask_t;
  typedef logic [BankBits-1:0] bank_idx_t;
  typedef logic [NumWays-1:0][RrpvWidth-1:0] rrpv_vec_t;

  // Per-set state entry, read at S0 and written whole at S2
  typedef struct packed {
    way_mask_t valid;
    way_mask_t dirty;
    way_mask_t reserved;
    rrpv_vec_t rrpv;
  } set_state_t;

  typedef enum logic [2:0] {
    SlotPort    = 3'd0,
    SlotReplay  = 3'd1,
    SlotInstall = 3'd2,
    SlotWalk    = 3'd3,
    SlotPrefill = 3'd4
  } slot_kind_e;

  // Walk slot, walker to tag pipeline
  //   ways: ways to look at, all on a first visit, on a later visit the dirty
  //   ways still to write back
  //   again: a later visit, which leaves clean lines alone
  typedef struct packed {
    set_idx_t  set;
    way_mask_t ways;
    logic      again;
  } walk_slot_t;

  // Walk slot result, registered one cycle after S2
  //   dirty_left: matching dirty ways the slot did not write back
  //   found: the slot found matching dirty ways, written back or not
  typedef struct packed {
    set_idx_t  set;
    way_mask_t dirty_left;
    logic      found;
  } walk_rsp_t;

  // MSHR target: a read to replay, a write to acknowledge, or the prefill
  // that allocated the MSHR, which finishes at install or at a failed fill
  typedef struct packed {
    logic      prefill;
    logic      write;
    port_idx_t port;
    req_tag_t  tag;
    halves_t   halves;
    logic      consume_once;
  } mshr_target_t;

  // Pipeline slot, S0 to S2
  //   hdr: the port request, or for a replay the MSHR line and its target
  //   mshr, way: the MSHR of a replay or install and the way it holds
  //   ack: replay of a write target
  //   last: the MSHR's last target
  //   fill_err: the MSHR's fill failed
  //   buffered: the data come from the MSHR's line buffer
  //   prefill: replay of the prefill target of a failed fill
  //   again: a later walk visit; a walk slot carries its ways in hdr.mask
  typedef struct packed {
    slot_kind_e kind;
    port_idx_t  port;
    req_hdr_t   hdr;
    mshr_idx_t  mshr;
    way_idx_t   way;
    logic       ack;
    logic       last;
    logic       fill_err;
    logic       buffered;
    logic       prefill;
    logic       again;
  } slot_t;

  // Line data carried with a slot
  typedef struct packed {
    line_data_t data;
    line_strb_t strb;
  } slot_data_t;

  // MSHR lookup at S1
  typedef struct packed {
    logic                hit;
    mshr_idx_t           idx;
    logic                open;
    logic                full;
    logic                installed;
    logic [NumPorts-1:0] read_ports;
  } mshr_match_t;

  // Install request of an MSHR whose line is complete
  typedef struct packed {
    mshr_idx_t  idx;
    line_addr_t line_addr;
    way_idx_t   way;
    part_id_t   part;
  } mshr_install_t;

  // Write acknowledgement offered by an MSHR after its install
  typedef struct packed {
    mshr_idx_t                 idx;
    logic [TargetIdxWidth-1:0] slot;
    port_idx_t                 port;
    req_tag_t                  tag;
  } mshr_ack_t;

  // Replay request of an MSHR's oldest target
  typedef struct packed {
    mshr_idx_t    idx;
    line_addr_t   line_addr;
    way_idx_t     way;
    logic         allocating;
    logic         fill_err;
    logic         last;
    mshr_target_t target;
  } mshr_replay_t;

  // MSHR update decided at S2
  typedef enum logic [2:0] {
    MshrOpNone       = 3'd0,
    MshrOpAlloc      = 3'd1,
    MshrOpMerge      = 3'd2,
    MshrOpInstalled  = 3'd3,
    MshrOpPop        = 3'd4,
    MshrOpRearm      = 3'd5,
    MshrOpRetry      = 3'd6,
    MshrOpInstallAck = 3'd7
  } mshr_op_e;

  typedef enum logic [1:0] {
    FillDram = 2'd0,
    FillCopy = 2'd1,
    FillNone = 2'd2
  } fill_src_e;

  typedef struct packed {
    mshr_op_e     op;
    mshr_idx_t    idx;
    line_addr_t   line_addr;
    way_idx_t     way;
    part_id_t     part;
    logic         allocating;
    fill_src_e    fill;
    evict_idx_t   evict_idx;
    mshr_target_t target;
  } mshr_op_t;

  // Data array work of a slot that passed S2, done at S3 to S6
  //   rmw: partial write hit, read at S3, merged at S5, written at S6
  //   rsp_buffered: response data come with the slot
  //   rsp_err: the fill failed
  //   evict: line into the eviction buffer at S6, victim data from the array
  //   when evict_victim is set, else the slot's data and strobes
  //   line_addr, ecc_kind: line and kind of an uncorrectable error in the read
  typedef struct packed {
    logic       da_valid;
    logic       da_write;
    set_idx_t   set;
    way_idx_t   way;
    gran_mask_t gran;
    logic       rmw;
    logic       rsp;
    logic       rsp_buffered;
    logic       rsp_err;
    port_idx_t  port;
    req_tag_t   tag;
    halves_t    halves;
    logic       wack;
    logic       wack_err;
    logic       evict;
    logic       evict_victim;
    evict_idx_t evict_idx;
    line_addr_t line_addr;
    ecc_kind_e  ecc_kind;
  } data_op_t;

  typedef enum logic [3:0] {
    MshrFree     = 4'd0,
    MshrFetchAr  = 4'd1,
    MshrFetchR   = 4'd2,
    MshrCopyReq  = 4'd3,
    MshrCopyWait = 4'd4,
    MshrReady    = 4'd5,
    MshrInstall  = 4'd6,
    MshrReplay   = 4'd7,
    MshrAck      = 4'd8
  } mshr_phase_e;

  // Bank of a set
  function automatic bank_idx_t bank_of(set_idx_t set);
    return bank_idx_t'(set & set_idx_t'(NumBanks - 1));
  endfunction

  // Granules touched by byte strobes
  function automatic gran_mask_t gran_of(line_strb_t strb);
    gran_mask_t gran;
    for (int g = 0; g < GranulesPerLine; g++) begin
      gran[g] = |strb[g*GranuleBytes+:GranuleBytes];
    end
    return gran;
  endfunction

  // Granules of the requested halves
  function automatic gran_mask_t gran_of_halves(halves_t halves);
    gran_mask_t gran;
    for (int g = 0; g < GranulesPerLine; g++) begin
      gran[g] = halves[g/GranulesPerHalf];
    end
    return gran;
  endfunction

  // Response beats of a read
  function automatic logic [1:0] beats_of(halves_t halves);
    return {1'b0, halves[0]} + {1'b0, halves[1]};
  endfunction

endpackage
