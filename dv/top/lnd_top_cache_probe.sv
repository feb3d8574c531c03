// Cache state probe

// Calls on line addresses (a[39:6]): line_cached, line_dirty, line_owner, line_way,
// dirty_lines(part), owned_count(part), owned_lines(part), valid_lines(), and for watched
// lines (watch_line) first_removal, first_install, first_clean, first_dirty, event_count,
// event_at and state_at.

`include "lnd_probe_paths.svh"

module lnd_top_cache_probe
  import lnd_pkg::*;
  import lnd_slice_pkg::*;
#(
    parameter int SetsPerSlice = 1024
) (
    input logic clk,
    input logic rst_n
);

  localparam int SetBits = $clog2(SetsPerSlice);

  typedef line_addr_t line_list_t[$];

  // A change of a watched line, as it is after the write
  typedef struct {
    longint cycle;
    bit cached;
    bit dirty;
    int way;
    int part;
  } line_event_t;

  // Shadow of the state and tag RAMs of every slice. The queries are methods of a class, so that
  // each has one compiled copy whatever the number of calls.
  class cache_shadow;
    way_mask_t valid[];
    way_mask_t dirty[];
    way_mask_t reserved[];
    longint unsigned tag[];
    part_id_t part[];
    line_event_t watch_events[line_addr_t][$];
    line_event_t watch_last[line_addr_t];
    line_event_t watch_start[line_addr_t];

    function new();
      valid    = new[NumSlices * SetsPerSlice];
      dirty    = new[NumSlices * SetsPerSlice];
      reserved = new[NumSlices * SetsPerSlice];
      tag      = new[NumSlices * SetsPerSlice * NumWays];
      part     = new[NumSlices * SetsPerSlice * NumWays];
      clear();
    endfunction

    function void clear();
      foreach (valid[index]) begin
        valid[index] = '0;
        dirty[index] = '0;
        reserved[index] = '0;
      end
      foreach (tag[index]) begin
        tag[index]  = '0;
        part[index] = '0;
      end
    endfunction

    // Address mapping

    function int slice_at(line_addr_t line);
      return int'(slice_of(line));
    endfunction

    function int set_at(line_addr_t line);
      return int'(set_of(line, SetBits));
    endfunction

    function longint unsigned tag_at(line_addr_t line);
      return 64'(line >> (2 + SetBits));
    endfunction

    function line_addr_t line_at(int slice, int set, longint unsigned tag_value);
      logic [AddrWidth-1:0] address;
      address = (AddrWidth'(tag_value) << (8 + SetBits)) | (AddrWidth'(set) << 8);
      address[7:6] = 2'(slice) ^ address[9:8] ^ address[11:10] ^ address[13:12];
      return address[AddrWidth-1:LineOffsetBits];
    endfunction

    function int set_index(int slice, int set);
      return slice * SetsPerSlice + set;
    endfunction

    function int way_index(int slice, int set, int way);
      return (slice * SetsPerSlice + set) * NumWays + way;
    endfunction

    // RAM writes
    function void write_state(int slice, int set, set_state_t entry, longint now);
      valid[set_index(slice, set)] = entry.valid;
      dirty[set_index(slice, set)] = entry.dirty;
      reserved[set_index(slice, set)] = entry.reserved;
      note_set(slice, set, now);
    endfunction

    function void write_tag(int slice, int set, way_mask_t ways, part_id_t owner,
                            longint unsigned tag_value, longint now);
      for (int way = 0; way < NumWays; way++) begin
        if (ways[way]) begin
          tag[way_index(slice, set, way)]  = tag_value;
          part[way_index(slice, set, way)] = owner;
        end
      end
      note_set(slice, set, now);
    endfunction

    // Line lookups

    function int line_way(line_addr_t line);
      int slice;
      int set;
      longint unsigned tag_value;
      slice = slice_at(line);
      set = set_at(line);
      tag_value = tag_at(line);
      for (int way = 0; way < NumWays; way++) begin
        if (valid[set_index(slice, set)][way] && tag[way_index(slice, set, way)] == tag_value) begin
          return way;
        end
      end
      return -1;
    endfunction

    function bit line_dirty(line_addr_t line);
      int way;
      way = line_way(line);
      if (way < 0) return 1'b0;
      return dirty[set_index(slice_at(line), set_at(line))][way];
    endfunction

    function int line_owner(line_addr_t line);
      int way;
      way = line_way(line);
      if (way < 0) return -1;
      return int'(part[way_index(slice_at(line), set_at(line), way)]);
    endfunction

    // Valid lines, all or those of one owner (-1 for all), dirty ones only if asked
    function line_list_t lines_of(int owner, bit dirty_only);
      line_list_t lines;
      for (int slice = 0; slice < NumSlices; slice++) begin
        for (int set = 0; set < SetsPerSlice; set++) begin
          way_mask_t ways;
          ways = valid[set_index(slice, set)];
          if (dirty_only) ways &= dirty[set_index(slice, set)];
          if (ways == '0) continue;
          for (int way = 0; way < NumWays; way++) begin
            if (ways[way] && (owner < 0 || int'(part[way_index(slice, set, way)]) == owner)) begin
              lines.push_back(line_at(slice, set, tag[way_index(slice, set, way)]));
            end
          end
        end
      end
      return lines;
    endfunction

    function int owned_count(int owner);
      int count;
      count = 0;
      for (int slice = 0; slice < NumSlices; slice++) begin
        for (int set = 0; set < SetsPerSlice; set++) begin
          if (valid[set_index(slice, set)] == '0) continue;
          for (int way = 0; way < NumWays; way++) begin
            if (valid[set_index(
                    slice, set
                )][way] && int'(part[way_index(
                    slice, set, way
                )]) == owner)
              count++;
          end
        end
      end
      return count;
    endfunction

    // Watched lines

    function line_event_t line_now(line_addr_t line, longint now);
      line_event_t state;
      state.cycle  = now;
      state.way    = line_way(line);
      state.cached = state.way >= 0;
      state.dirty  = line_dirty(line);
      state.part   = line_owner(line);
      return state;
    endfunction

    function void watch_line(line_addr_t line, longint now);
      line_event_t none[$];
      watch_events[line] = none;
      watch_last[line]   = line_now(line, now);
      watch_start[line]  = watch_last[line];
    endfunction

    function void unwatch_all();
      watch_events.delete();
      watch_last.delete();
      watch_start.delete();
    endfunction

    // State of a watched line after the RAM writes of a cycle
    function line_event_t state_at(line_addr_t line, longint when);
      line_event_t state;
      state = watch_start[line];
      for (int index = 0; index < watch_events[line].size(); index++) begin
        if (watch_events[line][index].cycle <= when) state = watch_events[line][index];
      end
      return state;
    endfunction

    // Record the watched lines that a write to one set changed
    function void note_set(int slice, int set, longint now);
      foreach (watch_last[line]) begin
        line_event_t state;
        if (slice_at(line) != slice || set_at(line) != set) continue;
        state = line_now(line, now);
        if (state.cached != watch_last[line].cached || state.dirty != watch_last[line].dirty ||
            state.way != watch_last[line].way || state.part != watch_last[line].part) begin
          watch_events[line].push_back(state);
          watch_last[line] = state;
        end
      end
    endfunction

    function void note_all(longint now);
      foreach (watch_last[line]) note_set(slice_at(line), set_at(line), now);
    endfunction

    // First change of a watched line at or after a cycle, or -1. Kinds: 0 removal, 1 install,
    // 2 clean, 3 dirty.
    function longint first_event(line_addr_t line, longint from, int kind);
      line_event_t events[$];
      if (!watch_events.exists(line)) return -1;
      events = watch_events[line];
      foreach (events[index]) begin
        bit hit;
        bit was_cached;
        bit was_dirty;
        int was_way;
        was_cached = index > 0 && events[index-1].cached;
        was_dirty = index > 0 && events[index-1].dirty;
        was_way = index > 0 ? events[index-1].way : -1;
        case (kind)
          0: hit = !events[index].cached;
          1: hit = events[index].cached && (!was_cached || was_way != events[index].way);
          2: hit = events[index].cached && !events[index].dirty && was_cached && was_dirty;
          default: hit = events[index].cached && events[index].dirty;
        endcase
        if (events[index].cycle >= from && hit) return events[index].cycle;
      end
      return -1;
    endfunction

    function int event_count(line_addr_t line);
      if (!watch_events.exists(line)) return 0;
      return watch_events[line].size();
    endfunction
  endclass

  cache_shadow shadow = new();
  bit connected;
  longint cycle = 0;
  longint state_writes = 0;
  longint tag_writes = 0;
  bit cleared = 1'b0;

  // Probe signals
  logic [NumSlices-1:0] state_we;
  int state_set[NumSlices];
  set_state_t state_data[NumSlices];
  way_mask_t tag_we[NumSlices];
  int tag_set[NumSlices];
  part_id_t tag_part[NumSlices];
  longint unsigned tag_value[NumSlices];

`ifdef LND_TOP_PROBES
  assign connected = 1'b1;
  for (genvar s = 0; s < NumSlices; s++) begin : g_slice_probe
    assign state_we[s]   = `LND_PROBE_STATE_WE(s);
    assign state_set[s]  = int'(`LND_PROBE_STATE_SET(s));
    assign state_data[s] = `LND_PROBE_STATE_DATA(s);
    assign tag_we[s]     = `LND_PROBE_TAG_WE(s);
    assign tag_set[s]    = int'(`LND_PROBE_TAG_SET(s));
    assign tag_part[s]   = `LND_PROBE_TAG_PART(s);
    assign tag_value[s]  = 64'(`LND_PROBE_TAG_TAG(s));
  end
`else
  assign connected = 1'b0;
  assign state_we  = '0;
  for (genvar s = 0; s < NumSlices; s++) begin : g_slice_idle
    assign state_set[s]  = 0;
    assign state_data[s] = '0;
    assign tag_we[s]     = '0;
    assign tag_set[s]    = 0;
    assign tag_part[s]   = '0;
    assign tag_value[s]  = '0;
  end
`endif

  // Queries for the tests

  function automatic int slice_at(line_addr_t line);
    return shadow.slice_at(line);
  endfunction

  function automatic int line_way(line_addr_t line);
    return shadow.line_way(line);
  endfunction

  function automatic bit line_cached(line_addr_t line);
    return shadow.line_way(line) >= 0;
  endfunction

  function automatic bit line_dirty(line_addr_t line);
    return shadow.line_dirty(line);
  endfunction

  // Owner partition of a cached line, or -1
  function automatic int line_owner(line_addr_t line);
    return shadow.line_owner(line);
  endfunction

  function automatic line_list_t valid_lines();
    return shadow.lines_of(-1, 1'b0);
  endfunction

  function automatic line_list_t dirty_lines(int part);
    return shadow.lines_of(part, 1'b1);
  endfunction

  function automatic line_list_t owned_lines(int part);
    return shadow.lines_of(part, 1'b0);
  endfunction

  function automatic int owned_count(int part);
    return shadow.owned_count(part);
  endfunction

  // Start recording the changes of a line
  function automatic void watch_line(line_addr_t line);
    shadow.watch_line(line, cycle);
  endfunction

  function automatic void unwatch_all();
    shadow.unwatch_all();
  endfunction

  function automatic longint first_removal(line_addr_t line, longint from);
    return shadow.first_event(line, from, 0);
  endfunction

  function automatic longint first_install(line_addr_t line, longint from);
    return shadow.first_event(line, from, 1);
  endfunction

  function automatic longint first_clean(line_addr_t line, longint from);
    return shadow.first_event(line, from, 2);
  endfunction

  function automatic longint first_dirty(line_addr_t line, longint from);
    return shadow.first_event(line, from, 3);
  endfunction

  function automatic int event_count(line_addr_t line);
    return shadow.event_count(line);
  endfunction

  // State of a watched line after the RAM writes of a cycle; way is -1 when it is not cached
  function automatic void state_at(line_addr_t line, longint when, output bit cached,
                                   output bit dirty, output int way, output int part);
    line_event_t state;
    state  = shadow.state_at(line, when);
    cached = state.cached;
    dirty  = state.dirty;
    way    = state.way;
    part   = state.part;
  endfunction

  // One recorded change of a watched line: its cycle and the way it is in after it, or -1
  function automatic void event_at(line_addr_t line, int index, output longint when,
                                   output int way);
    when = shadow.watch_events[line][index].cycle;
    way  = shadow.watch_events[line][index].cached ? shadow.watch_events[line][index].way : -1;
  endfunction

  // Follow the RAM writes
  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      if (!cleared) begin
        shadow.clear();
        shadow.note_all(cycle);
        cleared = 1'b1;
      end
    end else begin
      cleared = 1'b0;
      for (int slice = 0; slice < NumSlices; slice++) begin
        if (tag_we[slice] != '0 && tag_set[slice] < SetsPerSlice) begin
          shadow.write_tag(slice, tag_set[slice], tag_we[slice], tag_part[slice], tag_value[slice],
                           cycle);
          tag_writes++;
        end
        if (state_we[slice] && state_set[slice] < SetsPerSlice) begin
          shadow.write_state(slice, state_set[slice], state_data[slice], cycle);
          state_writes++;
        end
      end
    end
  end

endmodule
