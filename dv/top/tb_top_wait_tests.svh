// Wait tests

// Set contention: slice, set and bound
localparam int ContendedSlice = 2;
localparam int ContendedSet = 5;
localparam longint ContendedReadBound = 256;

// One traffic pattern of the set contention test
typedef struct {
  string name;
  int    write_len;
  int    write_ids;
  int    write_gap_pct;
  bit    second_writer;
  bit    second_other;
  bit    other_same_bank;
  bit    other_writes;
  int    read_len;
  int    read_depth;
} contention_pattern_t;

// Issue bursts of one kind to random lines of a list until the stop cycle, a few queued ahead
task automatic contention_stream(int port, bit write, int len, int id_count,
                                 logic [AddrWidth-1:0] lines[$], longint stop,
                                 output longint count);
  count = 0;
  while (cycle < stop) begin
    logic [AddrWidth-1:0] address;
    int id;
    address = lines[$urandom_range(lines.size()-1)];
    if (len == 0 && $urandom_range(1)) address += AddrWidth'(32);
    id = $urandom_range(id_count - 1);
    void'(port_request(port, write, id, address, len, 5, BurstIncr, PartAll, 1'b0, '0, '0, 1'b0));
    count++;
    while (cycle < stop && port_backlog[port] + port_reqs[port].size() > 8) @(posedge clk);
  end
  port_wait_idle(port);
endtask

// Read random lines of a list with a fixed number in flight, each on its own ID. Time each from
// its AR handshake to its last R beat, and find the longest stretch before the stop cycle in
// which no read completed.
task automatic contended_reads(int port, logic [AddrWidth-1:0] lines[$], int len, int depth,
                               longint stop, output int done_in_window, output int total,
                               output longint worst, output longint longest_gap);
  int pending[$];
  int next_id;
  longint last_done;
  done_in_window = 0;
  total = 0;
  worst = 0;
  next_id = 0;
  last_done = cycle;
  longest_gap = 0;
  while (cycle < stop || pending.size() > 0) begin
    int kept[$];
    if (cycle < stop && pending.size() < depth) begin
      logic [AddrWidth-1:0] address;
      int handle;
      address = lines[$urandom_range(lines.size()-1)];
      if (len == 0 && $urandom_range(1)) address += AddrWidth'(32);
      handle = port_request(port, 1'b0, 128 + next_id, address, len, 5, BurstIncr, PartAll);
      pending.push_back(handle);
      next_id = (next_id + 1) % 64;
    end
    @(posedge clk);
    foreach (pending[index]) begin
      int handle;
      longint latency;
      handle = pending[index];
      if (!port_results[port].exists(handle)) begin
        kept.push_back(handle);
        continue;
      end
      latency = port_results[port][handle].done_cycle - port_results[port][handle].addr_cycle;
      check(port_results[port][handle].resp == RespOkay, $sformatf(
            "contended read answered OKAY, got %0d", port_results[port][handle].resp));
      if (port_results[port][handle].done_cycle < stop) begin
        done_in_window++;
        if (port_results[port][handle].done_cycle - last_done > longest_gap) begin
          longest_gap = port_results[port][handle].done_cycle - last_done;
        end
        last_done = port_results[port][handle].done_cycle;
      end
      if (latency > worst) worst = latency;
      total++;
      port_release(port, handle);
    end
    pending = kept;
  end
  if (stop - last_done > longest_gap) longest_gap = stop - last_done;
endtask

// Run one pattern for a window of cycles and check port 0's reads against the bound
task automatic contention_phase(
    contention_pattern_t pattern, logic [AddrWidth-1:0] contended[$],
    logic [AddrWidth-1:0] first_writes[$], logic [AddrWidth-1:0] second_writes[$],
    logic [AddrWidth-1:0] others[$], longint window, output longint worst);
  longint stop;
  longint written;
  longint second;
  longint other;
  int done_in_window;
  int total;
  longint longest_gap;

  // Set the writer's gaps
  masters_timing(0, 100, 0);
  g_port[3].u_master.cfg_aw_gap_pct = pattern.write_gap_pct;
  g_port[3].u_master.cfg_w_gap_pct = pattern.write_gap_pct;

  // Run every stream until the stop cycle
  stop = cycle + window;
  second = 0;
  fork
    contention_stream(3, 1'b1, pattern.write_len - 1, pattern.write_ids, first_writes, stop,
                      written);
    begin
      if (pattern.second_writer) begin
        contention_stream(2, 1'b1, pattern.write_len - 1, pattern.write_ids, second_writes, stop,
                          second);
      end else if (pattern.second_other) begin
        contention_stream(2, 1'b0, 0, 16, others, stop, second);
      end
    end
    contention_stream(1, pattern.other_writes, pattern.other_writes ? 1 : 0, 16, others, stop,
                      other);
    contended_reads(0, contended, pattern.read_len - 1, pattern.read_depth, stop, done_in_window,
                    total, worst, longest_gap);
  join
  masters_timing(0, 100, 0);
  wait_quiet();

  // Report and check the pattern
  $display(
      "set_contention: %s: port 0 %0d reads done in %0d cycles (%0d in all), longest stretch without one %0d cycles, worst AR to last R %0d cycles; port 3 %0d writes, port 2 %0d bursts, port 1 %0d bursts",
      pattern.name, done_in_window, window, total, longest_gap, worst, written, second, other);
  check(longest_gap <= ContendedReadBound, $sformatf(
        "%s: port 0 completes a read to the contended set in every %0d cycles, longest stretch %0d",
        pattern.name,
        ContendedReadBound,
        longest_gap
        ));
  check(worst <= ContendedReadBound, $sformatf(
        "%s: port 0 worst read %0d cycles from AR to last R, at most %0d",
        pattern.name,
        worst,
        ContendedReadBound
        ));
  progress($sformatf("set_contention: %s done", pattern.name));
endtask

// Port 3 writes one set of one slice every other cycle while port 1 sends to other sets of the
// slice in between, and port 0 reads the written set; varied by burst length, IDs, gaps, bank
// and port 2
task automatic test_set_contention();
  logic [AddrWidth-1:0] contended[$];
  logic [AddrWidth-1:0] first_writes[$];
  logic [AddrWidth-1:0] second_writes[$];
  logic [AddrWidth-1:0] other_banks[$];
  logic [AddrWidth-1:0] same_bank[$];
  logic [AddrWidth-1:0] warm[$];
  logic [AddrWidth-1:0] others[$];
  contention_pattern_t patterns[$];
  longint window;
  longint worst;
  longint worst_all;
  string worst_name;
  if (!$value$plusargs("measure_cycles=%d", window)) window = 3000;

  // Lines of the contended set and of the other sets of its slice
  for (int tag = 0; tag < 12; tag++) begin
    contended.push_back(line_address(ContendedSlice, ContendedSet, 900 + tag));
    if (tag < 8) first_writes.push_back(contended[tag]);
    if (tag >= 4) second_writes.push_back(contended[tag]);
  end
  for (int set = 0; set < SetsPerSlice; set++) begin
    if (set == ContendedSet) continue;
    for (int tag = 0; tag < 4; tag++) begin
      if (set % DataBanks == ContendedSet % DataBanks) begin
        same_bank.push_back(line_address(ContendedSlice, set, 950 + tag));
      end else begin
        other_banks.push_back(line_address(ContendedSlice, set, 950 + tag));
      end
    end
  end

  // Bring every line into the cache
  warm = {contended, other_banks, same_bank};
  masters_timing(0, 100, 0);
  prewarm(0, warm);
  wait_quiet();
  progress("set_contention: lines in the cache");

  // Patterns: whole-line writes on one ID, then the variations
  patterns = '{
      '{"line writes, one ID", 2, 1, 0, 0, 0, 0, 0, 1, 1},
      '{"line writes, other sets in the same bank", 2, 1, 0, 0, 0, 1, 0, 1, 1},
      '{"line writes, 16 IDs, 64-byte reads, 4 in flight", 2, 16, 0, 0, 0, 0, 0, 2, 4},
      '{"line writes from ports 3 and 2", 2, 1, 0, 1, 0, 0, 0, 1, 1},
      '{"line writes, ports 1 and 2 to other sets", 2, 1, 0, 0, 1, 0, 0, 1, 1},
      '{"line writes, port 1 writes other sets", 2, 4, 0, 0, 0, 0, 1, 1, 2},
      '{"half-line writes every cycle", 1, 4, 0, 0, 0, 0, 0, 1, 1},
      '{"line writes with gaps", 2, 1, 20, 0, 0, 0, 0, 1, 1}
  };
  worst_all = 0;
  worst_name = "";
  foreach (patterns[index]) begin
    // Pick the other sets before the call, because Verilator cannot type a conditional on queues
    if (patterns[index].other_same_bank) others = same_bank;
    else others = other_banks;
    contention_phase(patterns[index], contended, first_writes, second_writes, others, window,
                     worst);
    if (worst > worst_all) begin
      worst_all  = worst;
      worst_name = patterns[index].name;
    end
  end
  $display("set_contention: worst port 0 read %0d cycles from AR to last R (%s), bound %0d",
           worst_all, worst_name, ContendedReadBound);
endtask

// Replay wait: slice and lines per round
localparam int ReplaySlice = 1;
localparam int ReplayLines = NumMshrs;
localparam int ReplayReadDelay = 320;

// Last fill beat of each line at the memory side
line_addr_t replay_fill_line[NumSlices][2**MemIdWidth];
longint replay_fill_done[line_addr_t];

always @(posedge clk) begin
  if (rst_n) begin
    for (int s = 0; s < NumSlices; s++) begin
      if (m_axi_arvalid[s] && m_axi_arready[s]) begin
        replay_fill_line[s][m_axi_arid[s]] = line_of(m_axi_araddr[s]);
      end
      if (m_axi_rvalid[s] && m_axi_rready[s] && m_axi_rlast[s]) begin
        replay_fill_done[replay_fill_line[s][m_axi_rid[s]]] = cycle;
      end
    end
  end
end

function automatic logic [2*StrbWidth-1:0] random_strobes();
  return {$urandom(), $urandom()};
endfunction

// Miss on one line per MSHR of a slice, merge six partial writes of three other ports into each,
// then read every line; time each read from its AR handshake and from its fill to its first R
// beat
task automatic replay_round(string name, bit write_first, int merge_ports, int tag_base,
                            output longint worst_first, output longint worst_after_fill,
                            output longint drain);
  logic [AddrWidth-1:0] lines[$];
  int writes[NumPorts][$];
  int reads[$];
  int read_port[$];
  int merged;
  int write_total;
  longint first_fill;
  longint last_first;
  longint start;

  start = cycle;
  for (int index = 0; index < ReplayLines; index++) begin
    int set;
    int tag;
    set = index % SetsPerSlice;
    tag = tag_base + index / SetsPerSlice;
    lines.push_back(line_address(ReplaySlice, set, tag));
  end

  // Write misses from port 0, then two-beat FIXED partial writes from the next ports
  if (write_first) begin
    foreach (lines[index]) begin
      writes[0].push_back(port_request(
                          0,
                          1'b1,
                          index,
                          lines[index] + AddrWidth'(32 * (index % 2)),
                          0,
                          5,
                          BurstIncr,
                          PartAll,
                          1'b1,
                          random_line(),
                          random_strobes()
                          ));
    end
    for (int port = 1; port <= merge_ports; port++) begin
      foreach (lines[index]) begin
        writes[port].push_back(port_request(
                               port,
                               1'b1,
                               index,
                               lines[index] + AddrWidth'(32 * ((index + port) % 2)),
                               1,
                               5,
                               BurstFixed,
                               PartAll,
                               1'b1,
                               random_line(),
                               random_strobes()
                               ));
      end
    end

    // Let every write reach its slice
    for (int port = 0; port < NumPorts; port++) begin
      while (port_reqs[port].size() + port_backlog[port] > 0) @(posedge clk);
    end
    check(cycle + 64 < start + ReplayReadDelay, $sformatf(
          "%s: every write handshake done %0d cycles after the start", name, cycle - start));
  end

  // Start the reads at the same time in every round, so that their waits compare
  while (cycle < start + ReplayReadDelay) @(posedge clk);

  // One line read on each line, spread over the ports, each on its own ID
  foreach (lines[index]) begin
    read_port.push_back(index % NumPorts);
    reads.push_back(port_request(
                    index % NumPorts, 1'b0, 64 + index, lines[index], 1, 5, BurstIncr, PartAll));
  end

  // Time the reads
  worst_first = 0;
  worst_after_fill = 0;
  first_fill = -1;
  last_first = 0;
  foreach (reads[index]) begin
    longint first;
    longint latency;
    line_addr_t line;
    port_wait(read_port[index], reads[index]);
    line = line_of(lines[index]);
    first = port_results[read_port[index]][reads[index]].first_cycle;
    latency = first - port_results[read_port[index]][reads[index]].addr_cycle;
    check(port_results[read_port[index]][reads[index]].resp == RespOkay, $sformatf(
          "%s: read of line %h answered OKAY", name, line));
    check(replay_fill_done.exists(line), $sformatf("%s: line %h was fetched", name, line));
    if (latency > worst_first) worst_first = latency;
    if (first > last_first) last_first = first;
    if (replay_fill_done.exists(line)) begin
      if (first - replay_fill_done[line] > worst_after_fill) begin
        worst_after_fill = first - replay_fill_done[line];
      end
      if (first_fill < 0 || replay_fill_done[line] < first_fill)
        first_fill = replay_fill_done[line];
    end
    port_release(read_port[index], reads[index]);
  end

  // Count the writes answered after their line's fill returned, which were merged
  merged = 0;
  write_total = 0;
  for (int port = 0; port < NumPorts; port++) begin
    for (int index = 0; index < writes[port].size(); index++) begin
      line_addr_t line;
      port_wait(port, writes[port][index]);
      line = line_of(lines[index]);
      write_total++;
      check(port_results[port][writes[port][index]].resp == RespOkay, $sformatf(
            "%s: port %0d write of line %h answered OKAY", name, port, line));
      if (replay_fill_done.exists(
              line
          ) && port_results[port][writes[port][index]].done_cycle >= replay_fill_done[line]) begin
        merged++;
      end
      port_release(port, writes[port][index]);
    end
  end
  wait_quiet();
  drain = last_first - first_fill;
  $display(
      "replay_wait: %s: %0d reads, worst AR to first R %0d cycles, worst fill to first R %0d cycles, %0d cycles from the first fill to the last first R, %0d of %0d write bursts answered after their fill",
      name, reads.size(), worst_first, worst_after_fill, drain, merged, write_total);
  check(merged == write_total, $sformatf(
        "%s: every write burst merged into its line's MSHR, answered after the fill", name));
  progress($sformatf("replay_wait: %s done", name));
endtask

// Reads that wait to replay behind the write acknowledgements of every MSHR of a slice, against
// the same reads behind one write per MSHR and without writes
task automatic test_replay_wait();
  longint alone_first;
  longint alone_after_fill;
  longint alone_drain;
  longint one_first;
  longint one_after_fill;
  longint one_drain;
  longint worst_first;
  longint worst_after_fill;
  longint worst_drain;
  longint random_first;
  longint random_after_fill;
  longint random_drain;
  masters_timing(0, 100, 0);

  // Fixed slow memory, so that the fills of a round return back to back
  memory_latency(600, 600);
  replay_round("reads alone", 1'b0, 0, 3000, alone_first, alone_after_fill, alone_drain);
  replay_round("one write per MSHR", 1'b1, 0, 3100, one_first, one_after_fill, one_drain);
  replay_round("seven merged writes per MSHR", 1'b1, 3, 3200, worst_first, worst_after_fill,
               worst_drain);

  // Random slow memory
  memory_latency(400, 800);
  replay_round("seven merged writes per MSHR, memory 400 to 800", 1'b1, 3, 3300, random_first,
               random_after_fill, random_drain);
  memory_latency(60, 200);

  // Figures against the round with one write per MSHR, whose reads start at the same time
  $display(
      "replay_wait: figure %0d cycles added to the worst AR to first R by six more writes per MSHR (%0d against %0d), %0d cycles added to the worst fill to first R (%0d against %0d, %0d with reads alone)",
      worst_first - one_first, worst_first, one_first, worst_after_fill - one_after_fill,
      worst_after_fill, one_after_fill, alone_after_fill);
  $display(
      "replay_wait: first fill to last first R %0d cycles with seven writes per MSHR, %0d with one, %0d with reads alone; with memory 400 to 800, worst AR to first R %0d, fill to first R %0d, first fill to last first R %0d",
      worst_drain, one_drain, alone_drain, random_first, random_after_fill, random_drain);
endtask

// Test dispatch; found is set if the name is one of these tests
task automatic run_wait_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "set_contention": test_set_contention();
    "replay_wait": test_replay_wait();
    default: found = 1'b0;
  endcase
endtask
