// Lindy-LLC shared types

package lnd_pkg;

  // Block figures
  localparam int NumPorts = 4;
  localparam int NumSlices = 4;
  localparam int NumWays = 16;
  localparam int NumParts = 8;
  localparam int NumMshrs = 32;
  localparam int NumEvict = 32;
  localparam int RobEntries = 64;
  localparam int WriteBursts = 32;
  localparam int MaxTargets = 8;
  localparam int MaxSetsPerSlice = 1024;

  // Widths
  localparam int AddrWidth = 40;
  localparam int DataWidth = 256;
  localparam int StrbWidth = DataWidth / 8;
  localparam int IdWidth = 8;
  localparam int UserWidth = 5;
  localparam int MemIdWidth = 6;
  localparam int LineBytes = 64;
  localparam int LineOffsetBits = 6;
  localparam int LineAddrWidth = AddrWidth - LineOffsetBits;
  localparam int LineDataWidth = LineBytes * 8;
  localparam int BeatsPerLine = LineDataWidth / DataWidth;
  localparam int GranulesPerLine = LineBytes / 8;
  localparam int PortIdxWidth = $clog2(NumPorts);
  localparam int SliceIdxWidth = $clog2(NumSlices);
  localparam int WayIdxWidth = $clog2(NumWays);
  localparam int PartIdxWidth = $clog2(NumParts);
  localparam int MshrIdxWidth = $clog2(NumMshrs);
  localparam int EvictIdxWidth = $clog2(NumEvict);
  localparam int RobIdxWidth = $clog2(RobEntries);
  localparam int ReqTagWidth = RobIdxWidth;
  localparam int SetIdxWidth = $clog2(MaxSetsPerSlice);
  localparam int RrpvWidth = 2;

  // APB
  localparam int ApbAddrWidth = 12;
  localparam int ApbDataWidth = 32;

  // AXI response codes
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespExOkay = 2'b01;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [1:0] RespDecErr = 2'b11;

  // AXI burst types
  localparam logic [1:0] BurstFixed = 2'b00;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [1:0] BurstWrap = 2'b10;

  typedef logic [NumWays-1:0] way_mask_t;
  typedef logic [PartIdxWidth-1:0] part_id_t;
  typedef logic [LineAddrWidth-1:0] line_addr_t;
  typedef logic [SliceIdxWidth-1:0] slice_idx_t;
  typedef logic [WayIdxWidth-1:0] way_idx_t;
  typedef logic [SetIdxWidth-1:0] set_idx_t;
  typedef logic [LineDataWidth-1:0] line_data_t;
  typedef logic [LineBytes-1:0] line_strb_t;
  typedef logic [ReqTagWidth-1:0] req_tag_t;
  typedef way_mask_t [NumParts-1:0] part_masks_t;

  // AxUSER sideband
  typedef struct packed {
    logic consume_once;
    logic stash;
    part_id_t part;
  } axuser_t;

  // Line request header, port to slice
  //   tag: ROB entry of a read, write-burst tracker of a write
  //   halves: 32-byte halves a read returns, or halves a write carries data for
  //   partial: the write covers part of at least one 64-bit granule
  typedef struct packed {
    logic write;
    line_addr_t line_addr;
    req_tag_t tag;
    logic [BeatsPerLine-1:0] halves;
    way_mask_t mask;
    part_id_t part;
    logic stash;
    logic consume_once;
    logic partial;
  } req_hdr_t;

  // Request link flit, one per cycle; a write with both halves takes two flits
  typedef struct packed {
    req_hdr_t hdr;
    logic beat;
    logic last;
    logic [DataWidth-1:0] data;
    logic [StrbWidth-1:0] strb;
  } req_flit_t;

  // Whole line request as the slice input queue holds it
  typedef struct packed {
    req_hdr_t   hdr;
    line_data_t data;
    line_strb_t strb;
  } line_req_t;

  // Read response beat, slice to port
  typedef struct packed {
    req_tag_t rob_idx;
    logic beat;
    logic last;
    logic slverr;
    logic [DataWidth-1:0] data;
  } rsp_beat_t;

  // Write acknowledge, slice to port
  typedef struct packed {
    req_tag_t tag;
    logic slverr;
  } wack_t;

  // Data array access presented at S3
  typedef struct packed {
    logic write;
    set_idx_t set;
    way_idx_t way;
    logic [GranulesPerLine-1:0] gran_en;
    logic [GranulesPerLine-1:0] poison;
    line_data_t data;
  } da_req_t;

  // Data array read result, registered after S4
  typedef struct packed {
    line_data_t data;
    logic [GranulesPerLine-1:0] corrected;
    logic [GranulesPerLine-1:0] uncorrectable;
  } da_rsp_t;

  // Eviction buffer lookup result
  typedef struct packed {
    logic hit_full;
    logic hit_partial;
    logic [EvictIdxWidth-1:0] idx;
  } evict_match_t;

  // Eviction buffer allocation at S2
  //   partial: a non-allocating write whose strobes do not cover the line
  typedef struct packed {
    line_addr_t line_addr;
    logic partial;
  } evict_alloc_t;

  // Write-back error report
  typedef struct packed {line_addr_t line_addr;} wb_err_t;

  // Maintenance command, also used for a reclaim
  //   clean: write dirty lines back and keep them
  //   invalidate: write dirty lines back and drop every matching line
  //   match: which lines the command touches
  //   part: owner of a MatchPart command
  //   lo, hi: inclusive line address range of a MatchRange command
  //   reclaim_ways: ways of each owner partition that a MatchReclaim walk takes
  typedef enum logic [1:0] {
    MatchPart    = 2'd0,
    MatchRange   = 2'd1,
    MatchReclaim = 2'd2
  } maint_match_e;

  typedef struct packed {
    logic         clean;
    logic         invalidate;
    maint_match_e match;
    part_id_t     part;
    line_addr_t   lo;
    line_addr_t   hi;
    part_masks_t  reclaim_ways;
  } maint_cmd_t;

  // Prefill descriptor
  localparam int PfLinesWidth = 16;

  typedef struct packed {
    line_addr_t base;
    logic [PfLinesWidth-1:0] lines;
    part_id_t part;
  } pf_desc_t;

  // Prefill line, stash engine to slice, with the active mask of its send cycle
  typedef struct packed {
    line_addr_t line_addr;
    part_id_t   part;
    way_mask_t  mask;
  } pf_req_t;

  // Uncorrectable data error report
  typedef enum logic [1:0] {
    EccKindRead      = 2'd0,
    EccKindWriteBack = 2'd1,
    EccKindPartial   = 2'd2
  } ecc_kind_e;

  typedef struct packed {
    line_addr_t line_addr;
    ecc_kind_e  kind;
  } ecc_err_t;

  // Lines one partition owns in one slice, 0 to 16,384
  localparam int OccWidth = $clog2(MaxSetsPerSlice * NumWays + 1);
  typedef logic [OccWidth-1:0] occ_count_t;
  typedef occ_count_t [NumParts-1:0] part_occ_t;

  // Slice of a line address
  // Only the folded bits are read, so the rest of the argument is unused
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic slice_idx_t slice_of(line_addr_t line_addr);
    return slice_idx_t'(line_addr[1:0] ^ line_addr[3:2] ^ line_addr[5:4] ^ line_addr[7:6]);
  endfunction

  // Set of a line address for a slice of 2**set_bits sets
  function automatic set_idx_t set_of(line_addr_t line_addr, int set_bits);
    set_idx_t set_mask;
    set_mask = set_idx_t'((1 << set_bits) - 1);
    return set_idx_t'(line_addr[SetIdxWidth+1:2]) & set_mask;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
