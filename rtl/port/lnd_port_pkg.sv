// Port front end types

package lnd_port_pkg;

  import lnd_pkg::*;

  localparam int BurstBeatWidth = 9;
  localparam int SegBeatWidth = 7;
  localparam int TrackIdxWidth = $clog2(WriteBursts);
  localparam int SizeWidth = 3;
  localparam int LineWrapWidth = 3;

  // Typed constants for comparisons without sign changes
  localparam logic [BurstBeatWidth-1:0] BurstOneBeat = 1;
  localparam logic [SegBeatWidth-1:0] SegOneBeat = 1;
  localparam logic [SegBeatWidth-1:0] LineByteCount = SegBeatWidth'(unsigned'(LineBytes));
  localparam logic [3:0] LineOffsetCount = 4'(unsigned'(LineOffsetBits));

  typedef logic [LineOffsetBits-1:0] line_offset_t;
  typedef logic [TrackIdxWidth-1:0] track_idx_t;
  typedef logic [RobIdxWidth-1:0] rob_idx_t;

  // Address phase as captured at the handshake, with the mask snapshot
  typedef struct packed {
    logic [IdWidth-1:0] id;
    logic [AddrWidth-1:0] addr;
    logic [7:0] len;
    logic [SizeWidth-1:0] size;
    logic [1:0] burst;
    axuser_t user;
    way_mask_t mask;
  } addr_phase_t;

  // Position of a burst walk
  //   offset_wrap: offset bits that wrap inside the line (all ones unless the wrap fits a line)
  //   line_wrap: line address bits that wrap (a wrap over several lines)
  typedef struct packed {
    line_addr_t line_addr;
    line_offset_t offset;
    logic [BurstBeatWidth-1:0] beats_left;
    logic [SizeWidth-1:0] size;
    logic fixed;
    logic incr;
    logic small_wrap;
    line_offset_t offset_wrap;
    logic [LineWrapWidth-1:0] line_wrap;
  } burst_walk_t;

  // Beats of one read burst inside one line, as the ROB replays them
  typedef struct packed {
    line_offset_t offset;
    logic [SizeWidth-1:0] size;
    line_offset_t offset_wrap;
    logic [SegBeatWidth-1:0] beats;
    logic burst_last;
  } rob_seg_t;

  // Read line request before its ROB entry is known
  typedef struct packed {
    line_addr_t line_addr;
    logic [BeatsPerLine-1:0] halves;
    way_mask_t mask;
    axuser_t user;
    logic first;
    logic [IdWidth-1:0] id;
    rob_seg_t rob;
  } read_seg_t;

  // Low address bits below the transfer size
  function automatic line_offset_t size_bits(logic [SizeWidth-1:0] size);
    return line_offset_t'((7'd1 << size) - 7'd1);
  endfunction

  // Beats from an offset to the end of its line
  function automatic logic [SegBeatWidth-1:0] line_room(line_offset_t offset,
                                                        logic [SizeWidth-1:0] size);
    line_offset_t aligned;
    aligned = offset & ~size_bits(size);
    return (LineByteCount - SegBeatWidth'(aligned)) >> size;
  endfunction

  // Start a burst walk from its address phase
  // verilator lint_off UNUSEDSIGNAL
  // The walk functions take whole structs and read only some of their fields.
  function automatic burst_walk_t walk_start(addr_phase_t phase);
    burst_walk_t walk;
    logic [3:0] len_log2;
    logic [3:0] total_log2;
    logic wrap;
    case (phase.len)
      8'd1: len_log2 = 4'd1;
      8'd3: len_log2 = 4'd2;
      8'd7: len_log2 = 4'd3;
      default: len_log2 = 4'd4;
    endcase
    total_log2 = len_log2 + 4'(phase.size);
    wrap = (phase.burst == BurstWrap);
    walk.line_addr = phase.addr[AddrWidth-1:LineOffsetBits];
    walk.offset = phase.addr[LineOffsetBits-1:0];
    walk.beats_left = BurstBeatWidth'(phase.len) + 1'b1;
    walk.size = phase.size;
    walk.fixed = (phase.burst == BurstFixed);
    walk.incr = !wrap && !walk.fixed;
    walk.small_wrap = wrap && (total_log2 <= LineOffsetCount);
    walk.offset_wrap = walk.small_wrap ? line_offset_t'((10'd1 << total_log2) - 10'd1) : '1;
    walk.line_wrap = (wrap && !walk.small_wrap) ?
        LineWrapWidth'((10'd1 << (total_log2 - LineOffsetCount)) - 10'd1) : '0;
    return walk;
  endfunction

  // Offset of the next beat inside the line; wraps to zero past the line end
  function automatic line_offset_t offset_step(line_offset_t offset, logic [SizeWidth-1:0] size,
                                               line_offset_t offset_wrap);
    line_offset_t aligned;
    line_offset_t sum;
    aligned = offset & ~size_bits(size);
    sum = aligned + (line_offset_t'(1) << size);
    return (aligned & ~offset_wrap) | (sum & offset_wrap);
  endfunction

  // Line address of the next segment; a burst stays inside its 4 KiB page
  function automatic line_addr_t line_step(burst_walk_t walk);
    line_addr_t next;
    logic [LineWrapWidth-1:0] wrap_sum;
    next = walk.line_addr;
    wrap_sum = walk.line_addr[LineWrapWidth-1:0] + 1'b1;
    if (walk.incr) begin
      next[5:0] = walk.line_addr[5:0] + 1'b1;
    end else if (!walk.fixed) begin
      next[LineWrapWidth-1:0] = (walk.line_addr[LineWrapWidth-1:0] & ~walk.line_wrap) |
          (wrap_sum & walk.line_wrap);
    end
    return next;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage
