// DRAM controller port types and burst walk

package lnd_dmc_port_pkg;

  import lnd_dmc_pkg::*;

  // Read bursts a port tracks, and its slot index
  localparam int ReadSlots = PortMaxReads;
  localparam int ReadSlotWidth = $clog2(ReadSlots);
  localparam int ReadCountWidth = $clog2(ReadSlots + 1);
  localparam int WriteCountWidth = $clog2(PortMaxWrites + 1);

  localparam logic [15:0] LineSpanBytes = 16'(unsigned'(LineBytes));

  typedef logic [ReadSlotWidth-1:0] read_slot_t;
  typedef logic [LineOffsetBits-1:0] line_offset_t;

  // Burst as decoded at its address handshake
  //   offset: byte of the first beat within the line
  //   wrap_mask: bytes of the wrap window minus one, for WRAP bursts
  //   resp: OKAY for a burst that goes to the DRAM, else its error answer
  typedef struct packed {
    axi_id_t      id;
    line_addr_t   addr;
    chan_idx_t    channel;
    line_offset_t offset;
    logic [7:0]   len;
    logic [2:0]   size;
    logic         wrap;
    line_offset_t wrap_mask;
    logic [1:0]   resp;
  } burst_t;

  // Burst fields the R beat walk needs
  typedef struct packed {
    axi_id_t      id;
    line_offset_t offset;
    logic [7:0]   len;
    logic [2:0]   size;
    logic         wrap;
    line_offset_t wrap_mask;
  } beat_walk_t;

  // Write burst waiting for its B
  typedef struct packed {
    axi_id_t    id;
    logic       to_dram;
    logic [1:0] resp;
  } write_order_t;

  // Decode one address handshake: window, line and burst checks in the specification's order
  function automatic burst_t burst_decode(axi_id_t id, logic [AddrWidth-1:0] addr, logic [7:0] len,
                                          logic [2:0] size, logic [1:0] burst,
                                          logic [8:0] window_base, logic row17);
    burst_t              decoded;
    logic                in_window;
    logic                fits;
    logic         [15:0] span;
    logic         [15:0] first_byte;
    line_offset_t        size_mask;

    in_window = row17 ? (addr[AddrWidth-1:32] == window_base[8:1]) :
        (addr[AddrWidth-1:31] == window_base);

    // Bytes spanned from the aligned first beat
    span = ({8'd0, len} + 16'd1) << size;
    size_mask = line_offset_t'((7'd1 << size) - 7'd1);
    first_byte = {10'd0, addr[LineOffsetBits-1:0] & ~size_mask};

    case (burst)
      BurstIncr: fits = (size <= 3'd5) && (first_byte + span <= LineSpanBytes);
      BurstFixed: fits = (size <= 3'd5) && (len == 8'd0);
      BurstWrap:
      fits = (size <= 3'd5) && ((len == 8'd1) || (len == 8'd3) || (len == 8'd7) ||
                                (len == 8'd15)) && (span <= LineSpanBytes);
      default: fits = 1'b0;
    endcase

    decoded.id = id;
    decoded.addr = addr[AddrWidth-1:LineOffsetBits];
    decoded.channel = line_channel(addr[AddrWidth-1:LineOffsetBits]);
    decoded.offset = addr[LineOffsetBits-1:0];
    decoded.len = len;
    decoded.size = size;
    decoded.wrap = (burst == BurstWrap);
    decoded.wrap_mask = line_offset_t'(span - 16'd1);
    decoded.resp = !in_window ? RespDecErr : !fits ? RespSlvErr : RespOkay;
    return decoded;
  endfunction

  // Byte offset of the next beat of a burst within its line
  function automatic line_offset_t beat_next(line_offset_t offset, logic [2:0] size, logic wrap,
                                             line_offset_t wrap_mask);
    line_offset_t size_mask;
    line_offset_t step;
    line_offset_t next;

    size_mask = line_offset_t'((7'd1 << size) - 7'd1);
    step = line_offset_t'(7'd1 << size);
    next = (offset & ~size_mask) + step;
    return wrap ? ((offset & ~wrap_mask) | (next & wrap_mask)) : next;
  endfunction

endpackage
