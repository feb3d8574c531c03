// Maintenance and reclaim tests

// Registers and fields
localparam logic [ApbAddrWidth-1:0] MaintRegReclaim = 12'h014;
localparam logic [ApbAddrWidth-1:0] MaintRegCmd = 12'h060;
localparam logic [ApbAddrWidth-1:0] MaintRegLoLo = 12'h064;
localparam logic [ApbAddrWidth-1:0] MaintRegLoHi = 12'h068;
localparam logic [ApbAddrWidth-1:0] MaintRegHiLo = 12'h06C;
localparam logic [ApbAddrWidth-1:0] MaintRegHiHi = 12'h070;
localparam int MaintBusyBit = 1;
localparam logic [ApbDataWidth-1:0] MaintIrqWbErr = 32'h02;
localparam logic [ApbDataWidth-1:0] MaintIrqDone = 32'h04;
localparam logic [ApbDataWidth-1:0] MaintIrqErr = 32'h08;
localparam logic [ApbDataWidth-1:0] MaintIrqReclaim = 32'h10;
localparam logic [ApbDataWidth-1:0] MaintIrqAll = 32'hFF;
localparam logic [1:0] MaintClean = 2'b01;
localparam logic [1:0] MaintInvalidate = 2'b10;
localparam logic [1:0] MaintFlush = 2'b11;

// Partitions: the one under maintenance owns ways 0-7, and the bystanders allocate only in ways
// 8-15, so that their traffic never evicts its lines
localparam int MaintPart = 1;
localparam int MaintOther = 2;
localparam int MaintThird = 3;
localparam int MaintFourth = 4;
localparam int MaintEmpty = 6;
localparam int MaintStash = 8;
localparam logic [7:0] MaintSetupParts = 8'hA6;
localparam logic [7:0] MaintBystanderParts = 8'h5D;
localparam way_mask_t MaintKeptWays = 16'h00FF;

// Expected state of a line after a command, against its state before
localparam int MaintKeep = 0;
localparam int MaintGone = 1;
localparam int MaintCleaned = 2;
localparam int MaintNotDirty = 3;
localparam int MaintAny = 4;
localparam int MaintStays = 5;
localparam int MaintGoneOnly = 6;

function automatic part_masks_t maint_masks();
  /* verilator no_inline_task */
  part_masks_t masks;
  masks[0] = 16'hFF00;
  masks[1] = 16'h00FF;
  masks[2] = 16'hFF00;
  masks[3] = 16'h0F00;
  masks[4] = 16'hF000;
  masks[5] = 16'h000F;
  masks[6] = 16'h0000;
  masks[7] = 16'hFFF0;
  return masks;
endfunction

// State of a line as the probe and DRAM show it
typedef struct {
  line_addr_t  line;
  bit          cached;
  bit          dirty;
  int          way;
  int          part;
  int unsigned writes;
} maint_snap_t;

typedef line_addr_t maint_lines_t[$];

bit maint_running = 1'b0;
int maint_messages = 0;

// Write-backs at the memory side, matched to their B by slice and ID
typedef struct {
  line_addr_t line;
  longint aw;
} maint_aw_t;

typedef struct {
  line_addr_t line;
  longint aw;
  longint b;
  logic [1:0] resp;
} maint_wb_t;

maint_aw_t maint_aw_open[int][$];
maint_wb_t maint_wb_log[$];
bit maint_wb_logging = 1'b0;
longint maint_b_cycle[line_addr_t];

for (genvar s = 0; s < NumSlices; s++) begin : g_maint_wb
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int id = 0; id < 2 ** MemIdWidth; id++) begin
        if (maint_aw_open.exists(s * (2 ** MemIdWidth) + id)) begin
          maint_aw_open[s*(2**MemIdWidth)+id].delete();
        end
      end
    end else begin
      if (m_axi_awvalid[s] && m_axi_awready[s]) begin
        maint_aw_t opened;
        opened.line = line_of(m_axi_awaddr[s]);
        opened.aw   = cycle;
        maint_aw_open[s*(2**MemIdWidth)+int'(m_axi_awid[s])].push_back(opened);
      end
      if (m_axi_bvalid[s] && m_axi_bready[s]) maint_take_b(s, int'(m_axi_bid[s]), m_axi_bresp[s]);
    end
  end
end

// A B closes the oldest write-back of its slice and ID
function automatic void maint_take_b(int slice, int id, logic [1:0] resp);
  maint_aw_t opened;
  maint_wb_t closed;
  int key;
  key = slice * (2 ** MemIdWidth) + id;
  if (!maint_aw_open.exists(key) || maint_aw_open[key].size() == 0) return;
  opened = maint_aw_open[key].pop_front();
  maint_b_cycle[opened.line] = cycle;
  if (!maint_wb_logging) return;
  closed.line = opened.line;
  closed.aw   = opened.aw;
  closed.b    = cycle;
  closed.resp = resp;
  maint_wb_log.push_back(closed);
endfunction

// Helpers

// Memory latency of one slice; the others keep theirs
function automatic void maint_slice_latency(int slice, int unsigned low, int unsigned high);
  lnd_mem_cfg cfg;
  cfg = mem_cfg(slice);
  cfg.latency_min = low;
  cfg.latency_max = high;
endfunction

// Delay from the last write beat to B in every memory model; a negative low takes the latency
function automatic void maint_b_delay(int low, int high);
  g_slice[0].u_memory.cfg_b_delay_min = low;
  g_slice[0].u_memory.cfg_b_delay_max = high;
  g_slice[1].u_memory.cfg_b_delay_min = low;
  g_slice[1].u_memory.cfg_b_delay_max = high;
  g_slice[2].u_memory.cfg_b_delay_min = low;
  g_slice[2].u_memory.cfg_b_delay_max = high;
  g_slice[3].u_memory.cfg_b_delay_min = low;
  g_slice[3].u_memory.cfg_b_delay_max = high;
endfunction

function automatic logic [ApbDataWidth-1:0] maint_word(logic [1:0] op, bit by_range, int part);
  /* verilator no_inline_task */
  return ApbDataWidth'(op) | (ApbDataWidth'(by_range) << 2) | (ApbDataWidth'(part) << 4);
endfunction

function automatic string maint_name(logic [1:0] op, bit by_range);
  /* verilator no_inline_task */
  string kind;
  case (op)
    MaintClean: kind = "clean";
    MaintInvalidate: kind = "invalidate";
    default: kind = "flush";
  endcase
  return {kind, by_range ? " by range" : " by partition"};
endfunction

function automatic logic [AddrWidth-1:0] maint_addr(line_addr_t line);
  /* verilator no_inline_task */
  return {line, 6'd0};
endfunction

function automatic bit maint_in_range(line_addr_t line, line_addr_t low, line_addr_t high);
  /* verilator no_inline_task */
  return line >= low && line <= high;
endfunction

function automatic maint_snap_t maint_snap(line_addr_t line);
  maint_snap_t snap;
  snap.line   = line;
  snap.way    = u_cache_probe.line_way(line);
  snap.cached = snap.way >= 0;
  snap.dirty  = u_cache_probe.line_dirty(line);
  snap.part   = u_cache_probe.line_owner(line);
  snap.writes = dram.writes_of(line);
  return snap;
endfunction

// Bytes of a line whose DRAM value differs from the one value the model allows
function automatic int maint_dram_mismatch(line_addr_t line);
  line_data_t expected;
  line_data_t held;
  line_strb_t known;
  int count;
  model.settled_line(line, expected, known);
  held  = dram.read_line(line);
  count = 0;
  for (int index = 0; index < LineBytes; index++) begin
    if (known[index] && held[index*8+:8] !== expected[index*8+:8]) count++;
  end
  return count;
endfunction

function automatic void maint_note(string what);
  if (maint_messages < 24) $display("ERROR: [cycle %0d] %s", cycle, what);
  maint_messages++;
endfunction

// Compare lines with their state before a command; returns the lines that break the expectation.
// A line that is gone may be back under another owner, fetched again by that partition's miss.
function automatic int maint_compare_now(maint_snap_t prior[$], int expect_state[$], string what);
  int wrong;
  wrong = 0;
  foreach (prior[index]) begin
    maint_snap_t now;
    string fault;
    bit written_back;
    if (!prior[index].cached || expect_state[index] == MaintAny) continue;
    now   = maint_snap(prior[index].line);
    fault = "";
    case (expect_state[index])
      MaintKeep: begin
        if (!now.cached) fault = "left the cache";
        else if (now.way != prior[index].way || now.part != prior[index].part)
          fault = $sformatf("moved to way %0d owner %0d", now.way, now.part);
        else if (now.dirty != prior[index].dirty)
          fault = $sformatf("dirty became %0d", now.dirty);
      end
      MaintGone: begin
        if (now.cached && now.part == prior[index].part)
          fault = $sformatf("still cached in way %0d", now.way);
      end
      MaintCleaned: begin
        if (!now.cached) fault = "left the cache";
        else if (now.way != prior[index].way) fault = $sformatf("moved to way %0d", now.way);
        else if (now.dirty) fault = "still dirty";
      end
      MaintStays: begin
        if (!now.cached) fault = "left the cache";
        else if (now.way != prior[index].way) fault = $sformatf("moved to way %0d", now.way);
      end
      MaintGoneOnly: begin
        if (now.cached && now.part == prior[index].part)
          fault = $sformatf("still cached in way %0d", now.way);
      end
      default: if (now.dirty) fault = "still dirty";
    endcase
    written_back = expect_state[index] inside {MaintGone, MaintCleaned, MaintNotDirty};
    if (fault == "" && prior[index].dirty && written_back) begin
      if (now.writes == prior[index].writes) fault = "was dirty and never written to DRAM";
      else if (maint_dram_mismatch(prior[index].line) != 0)
        fault = $sformatf(
            "was dirty and DRAM differs in %0d bytes from the last write",
            maint_dram_mismatch(
                prior[index].line
            )
        );
    end
    if (fault != "") begin
      wrong++;
      maint_note($sformatf(
                 "%s: line %h (way %0d, owner %0d, dirty %0d before) %s",
                 what,
                 prior[index].line,
                 prior[index].way,
                 prior[index].part,
                 prior[index].dirty,
                 fault
                 ));
    end
  end
  return wrong;
endfunction

// The comparison runs in one server process, in the cycle it is asked for
maint_snap_t maint_compare_prior[$];
int maint_compare_expect[$];
string maint_compare_what;
int maint_compare_wrong;
bit maint_compare_busy = 1'b0;

initial begin
  forever begin
    wait (maint_compare_busy);
    maint_compare_wrong =
        maint_compare_now(maint_compare_prior, maint_compare_expect, maint_compare_what);
    maint_compare_busy = 1'b0;
  end
end

task automatic maint_compare(maint_snap_t prior[$], int expect_state[$], string what,
                             output int wrong);
  maint_compare_prior  = prior;
  maint_compare_expect = expect_state;
  maint_compare_what   = what;
  maint_compare_busy   = 1'b1;
  wait (!maint_compare_busy);
  wrong = maint_compare_wrong;
endtask

// Lines of a partition in one set of every slice, the first ones written
function automatic void maint_add_lines(ref line_addr_t lines[$], ref int parts[$],
                                        ref bit writes[$], input int set, input int tag,
                                        input int part, input int total, input int written);
  /* verilator no_inline_task */
  for (int slice = 0; slice < NumSlices; slice++) begin
    for (int index = 0; index < total; index++) begin
      lines.push_back(line_of(line_address(slice, set % SetsPerSlice, tag + index)));
      parts.push_back(part);
      writes.push_back(index < written);
    end
  end
endfunction

// Post a line request from a port without waiting for it
task automatic maint_post(int port, bit write, line_addr_t line, int part, bit full);
  logic [2*StrbWidth-1:0] strb;
  strb = (full || $urandom_range(2) != 0) ? '1 : {$urandom(), $urandom()};
  if (strb == '0) strb = '1;
  void'(port_request(
      port,
      write,
      $urandom_range(
          15
      ),
      maint_addr(
          line
      ),
      1,
      5,
      BurstIncr,
      part,
      write,
      random_line(),
      strb,
      1'b0
  ));
  while (port_backlog[port] + port_reqs[port].size() > 8) @(posedge clk);
endtask

task automatic maint_issue_port(int port, line_addr_t lines[$], int parts[$], bit writes[$]);
  foreach (lines[index]) begin
    if (index % NumPorts == port) begin
      maint_post(port, writes[index], lines[index], parts[index],
                 (parts[index] & MaintStash) != 0);
    end
  end
  port_wait_idle(port);
endtask

// Line requests spread over all ports, then wait until the cache is quiet. One server process
// makes the port calls, so that the tests share a single copy of them.
line_addr_t maint_issue_lines[$];
int maint_issue_parts[$];
bit maint_issue_writes[$];
bit maint_issue_busy = 1'b0;

initial begin
  forever begin
    wait (maint_issue_busy);
    fork
      maint_issue_port(0, maint_issue_lines, maint_issue_parts, maint_issue_writes);
      maint_issue_port(1, maint_issue_lines, maint_issue_parts, maint_issue_writes);
      maint_issue_port(2, maint_issue_lines, maint_issue_parts, maint_issue_writes);
      maint_issue_port(3, maint_issue_lines, maint_issue_parts, maint_issue_writes);
    join
    wait_quiet();
    maint_issue_busy = 1'b0;
  end
end

task automatic maint_issue(line_addr_t lines[$], int parts[$], bit writes[$]);
  maint_issue_lines  = lines;
  maint_issue_parts  = parts;
  maint_issue_writes = writes;
  maint_issue_busy   = 1'b1;
  wait (!maint_issue_busy);
endtask

// Read lines back through a partition that never allocates
task automatic maint_read_back(line_addr_t lines[$]);
  int parts [$];
  bit writes[$];
  foreach (lines[index]) begin
    parts.push_back(MaintEmpty);
    writes.push_back(1'b0);
  end
  maint_issue(lines, parts, writes);
endtask

function automatic maint_lines_t maint_lines_of(maint_snap_t snaps[$]);
  /* verilator no_inline_task */
  line_addr_t lines[$];
  foreach (snaps[index]) lines.push_back(snaps[index].line);
  return lines;
endfunction

// Masks, no reclaim bit, interrupt status cleared and the maintenance interrupts enabled
task automatic maint_begin(part_masks_t masks);
  check(u_cache_probe.connected, "cache state probe connected to the design");
  reg_write(MaintRegReclaim, 32'h0);
  commit_masks(masks, 1'b0);
  reg_write(RegIrqStatus, MaintIrqAll);
  reg_write(RegIrqEnable, MaintIrqDone | MaintIrqReclaim);
endtask

task automatic maint_set_range(line_addr_t low, line_addr_t high);
  reg_write(MaintRegLoLo, {low[25:0], 6'd0});
  reg_write(MaintRegLoHi, 32'(low[33:26]));
  reg_write(MaintRegHiLo, {high[25:0], 6'd0});
  reg_write(MaintRegHiHi, 32'(high[33:26]));
endtask

// Write a command that must be accepted; accept is the cycle its write took effect
task automatic maint_start(logic [ApbDataWidth-1:0] word, output longint accept);
  logic slverr;
  u_apb.write(MaintRegCmd, word, slverr);
  accept = u_apb.last_complete_cycle;
  check(!slverr, $sformatf("command %h accepted without PSLVERR", word));
endtask

// Wait until irq is high; when is the first cycle seen high, -1 after the limit
task automatic maint_wait_irq(longint limit, output longint when);
  longint start;
  start = cycle;
  while (irq !== 1'b1 && cycle - start < limit) @(posedge clk);
  when = (irq === 1'b1) ? cycle : -1;
  check(when >= 0, $sformatf("interrupt within %0d cycles", limit));
endtask

// Interrupt status with some bits set and others clear; the maintenance bits are cleared after
task automatic maint_expect_status(logic [ApbDataWidth-1:0] set_bits,
                                   logic [ApbDataWidth-1:0] clear_bits, string what);
  logic [ApbDataWidth-1:0] status;
  reg_read(RegIrqStatus, status);
  check((status & set_bits) == set_bits && (status & clear_bits) == 0, $sformatf(
        "%s: IRQ_STATUS %h has %h set and %h clear", what, status, set_bits, clear_bits));
  reg_write(RegIrqStatus,
            status & (MaintIrqDone | MaintIrqErr | MaintIrqReclaim | MaintIrqWbErr));

  // Let irq follow the cleared status before the next wait
  repeat (2) @(posedge clk);
endtask

task automatic maint_expect_busy(bit busy, string what);
  logic [ApbDataWidth-1:0] value;
  reg_read(RegStatus, value);
  check(value[MaintBusyBit] == busy, $sformatf(
        "%s: STATUS.MAINT_BUSY expected %0d, STATUS %h", what, busy, value));
endtask

// Random traffic on a port in chunks while the flag is set
task automatic maint_traffic(int port, logic [AddrWidth-1:0] base, logic [AddrWidth-1:0] span);
  while (maint_running) port_traffic(port, 6, base, span);
endtask

task automatic maint_port_config(int port, logic [7:0] parts, int write_pct);
  `LND_PORT(port, cfg_parts = parts)
  `LND_PORT(port, cfg_write_pct = write_pct)
endtask

// Directed commands on a quiet cache

// Clean, invalidate and flush by partition and by range of sets that hold several dirty lines
// of the partition and lines of another one
task automatic test_maint_ops();
  logic [1:0] ops[3];
  ops = '{MaintClean, MaintInvalidate, MaintFlush};
  maint_begin(maint_masks());
  for (int round = 0; round < 6; round++) maint_ops_round(ops[round%3], round >= 3, round);
  for (int round = 6; round < 8; round++) maint_ops_high(ops[round-6], round);
  progress("maint_ops: done");
endtask

// A range across the 4 GiB boundary, with lines whose low 32 address bits fall inside the range
// but whose upper bits do not
task automatic maint_ops_high(logic [1:0] op, int round);
  line_addr_t lines[$];
  int parts[$];
  bit writes[$];
  maint_snap_t prior[$];
  int expect_state[$];
  line_addr_t low;
  line_addr_t high;
  longint boundary;
  longint alias_step;
  longint accept;
  longint done;
  int scope;
  int wrong;
  string name;
  name = {maint_name(op, 1'b1), " across 4 GiB"};
  boundary = longint'(1) << (32 - 8 - SetBits);
  alias_step = longint'(1) << (36 - 8 - SetBits);

  // Lines just below and above 4 GiB, and the same lines 64 GiB higher
  for (int index = 0; index < 8; index++) begin
    maint_add_lines(lines, parts, writes, 2 * round, boundary - 4 + index, MaintPart, 1, 1);
    maint_add_lines(lines, parts, writes, 2 * round, boundary - 4 + index + alias_step,
                    MaintOther, 1, 1);
  end
  maint_issue(lines, parts, writes);
  low  = line_of(line_address(0, 2 * round % SetsPerSlice, boundary - 2));
  high = line_of(line_address(3, 2 * round % SetsPerSlice, boundary + 1));
  maint_set_range(low, high);
  scope = 0;
  foreach (lines[index]) begin
    prior.push_back(maint_snap(lines[index]));
    if (!maint_in_range(lines[index], low, high)) expect_state.push_back(MaintKeep);
    else if (op == MaintClean) expect_state.push_back(MaintCleaned);
    else expect_state.push_back(MaintGone);
    scope += maint_in_range(lines[index], low, high);
  end
  check(low[33:26] != high[33:26], $sformatf(
        "%s: the range spans 4 GiB (%h to %h)", name, low, high));
  maint_start(maint_word(op, 1'b1, MaintPart), accept);
  maint_wait_irq(20000 + 40 * SetsPerSlice, done);
  maint_compare(prior, expect_state, name, wrong);
  $display("%s: %0d of %0d lines in the range, done %0d cycles after the command", name, scope,
           lines.size(), done - accept);
  check(scope > 0 && scope < lines.size() / 2, $sformatf(
        "%s: part of the lines in the range", name));
  check(wrong == 0, $sformatf("%s: %0d lines not as the command leaves them", name, wrong));
  maint_expect_status(MaintIrqDone, MaintIrqErr | MaintIrqReclaim, name);
  maint_read_back(lines);
  progress($sformatf("maint_ops: %s", name));
endtask

task automatic maint_ops_round(logic [1:0] op, bit by_range, int round);
  line_addr_t lines[$];
  line_addr_t sorted[$];
  int parts[$];
  bit writes[$];
  maint_snap_t prior[$];
  int expect_state[$];
  line_addr_t low;
  line_addr_t high;
  longint accept;
  longint done;
  int seen;
  int owner_wrong;
  int scope;
  int dirty;
  int wrong;
  string name;
  name = maint_name(op, by_range);

  // Two sets of every slice: eight lines of the partition, six of them written, and five of
  // another partition, three written
  for (int k = 0; k < 2; k++) begin
    maint_add_lines(lines, parts, writes, 2 * round + k, 20000 + 32 * round + 16 * k, MaintPart,
                    8, 6);
    maint_add_lines(lines, parts, writes, 2 * round + k, 20008 + 32 * round + 16 * k, MaintOther,
                    5, 3);
  end
  maint_issue(lines, parts, writes);

  // The probe sees every line with its owner and its state
  seen = 0;
  owner_wrong = 0;
  foreach (lines[index]) begin
    prior.push_back(maint_snap(lines[index]));
    if (prior[index].cached) begin
      seen++;
      if (prior[index].part != parts[index] || prior[index].dirty != writes[index]) begin
        owner_wrong++;
      end
    end
  end
  check(seen == lines.size(), $sformatf(
        "%s: the probe sees %0d of %0d lines written into empty sets", name, seen, lines.size()));
  check(owner_wrong == 0, $sformatf(
        "%s: the probe shows %0d lines with a wrong owner or dirty bit", name, owner_wrong));

  // Scope: half of the lines by address, or the partition
  low  = '0;
  high = '0;
  if (by_range) begin
    sorted = lines;
    sorted.sort();
    low  = sorted[sorted.size()/4];
    high = sorted[(3*sorted.size())/4];
    maint_set_range(low, high);
  end
  scope = 0;
  dirty = 0;
  foreach (prior[index]) begin
    bit in_scope;
    in_scope = by_range ? maint_in_range(lines[index], low, high) :
        prior[index].part == MaintPart;
    if (!in_scope) expect_state.push_back(MaintKeep);
    else if (op == MaintClean) expect_state.push_back(MaintCleaned);
    else expect_state.push_back(MaintGone);
    scope += in_scope;
    dirty += in_scope && prior[index].dirty;
  end

  maint_start(maint_word(op, by_range, MaintPart), accept);
  if (dirty > 0) maint_expect_busy(1'b1, $sformatf("%s running", name));
  maint_wait_irq(20000 + 40 * SetsPerSlice, done);

  // At done: the scope cleaned or gone, its dirty lines in DRAM, the other lines untouched
  maint_compare(prior, expect_state, name, wrong);
  foreach (prior[index]) begin
    if (expect_state[index] == MaintKeep && prior[index].dirty && dram.writes_of(
            lines[index]
        ) != prior[index].writes) begin
      wrong++;
      maint_note($sformatf("%s: line %h out of the scope was written to DRAM", name, lines[index]
                 ));
    end
  end
  $display("%s: %0d lines in the scope, %0d of them dirty, done %0d cycles after the command",
           name, scope, dirty, done - accept);
  check(scope > 0 && dirty > 0, $sformatf("%s: the scope holds dirty lines", name));
  check(wrong == 0, $sformatf("%s: %0d lines not as the command leaves them", name, wrong));
  maint_expect_status(MaintIrqDone, MaintIrqErr | MaintIrqReclaim, name);
  maint_expect_busy(1'b0, $sformatf("%s done", name));

  // Every line reads its last write
  maint_read_back(lines);
  progress($sformatf("maint_ops: %s", name));
endtask

// Commands under random traffic

// Each command runs while the bystander partitions write elsewhere and read around the scope, so
// that every line of the scope that was dirty before the command must be clean or gone at done.
// Some lines of the scope are written meanwhile by a partition that never allocates.
task automatic test_maint_traffic();
  int count;
  if (!$value$plusargs("txns=%d", count)) count = 120;
  maint_begin(maint_masks());
  masters_timing(20, 80, 0);
  for (int p = 0; p < NumPorts; p++) `LND_PORT(p, cfg_max_len = 15)
  for (int round = 0; round < 6; round++) begin
    maint_traffic_round(
        round % 3 == 0 ? MaintClean : round % 3 == 1 ? MaintInvalidate : MaintFlush, round >= 3,
        count);
  end
  masters_timing(0, 100, 0);
  progress("maint_traffic: done");
endtask

task automatic maint_traffic_round(logic [1:0] op, bit by_range, int count);
  logic [AddrWidth-1:0] region;
  logic [AddrWidth-1:0] a_base;
  logic [AddrWidth-1:0] a_span;
  logic [AddrWidth-1:0] b_base;
  logic [AddrWidth-1:0] b_span;
  logic [AddrWidth-1:0] read_base[2];
  logic [AddrWidth-1:0] read_span[2];
  line_addr_t low;
  line_addr_t high;
  line_addr_t candidates[$];
  line_addr_t rewrites[$];
  maint_snap_t prior[$];
  int expect_state[$];
  longint accept;
  longint done;
  int dirty;
  int wrong;
  int left;
  int posted;
  bit accepted;
  string name;
  name   = maint_name(op, by_range);
  region = AddrWidth'(LinesPerCache) * LineBytes;
  a_base = '0;
  a_span = region / 2;
  b_base = region;
  b_span = region / 2;

  // Setup: the partition and others write window A, bystanders use window B
  maint_port_config(0, MaintSetupParts, 70);
  maint_port_config(1, MaintSetupParts, 70);
  maint_port_config(2, MaintBystanderParts, 50);
  maint_port_config(3, MaintBystanderParts, 50);
  fork
    port_traffic(0, count, a_base, a_span);
    port_traffic(1, count, a_base, a_span);
    port_traffic(2, count, b_base, b_span);
    port_traffic(3, count, b_base, b_span);
  join
  wait_quiet();

  // Scope and its state before the command
  low  = line_of(a_base + a_span / 4 + AddrWidth'(LineBytes * $urandom_range(63)));
  high = low + line_addr_t'(a_span / 2 / LineBytes) - line_addr_t'($urandom_range(63));
  if (by_range) begin
    candidates = u_cache_probe.valid_lines();
    foreach (candidates[index]) begin
      if (maint_in_range(candidates[index], low, high))
        prior.push_back(maint_snap(candidates[index]));
    end
    read_base[0] = a_base;
    read_span[0] = maint_addr(low) - a_base;
    read_base[1] = maint_addr(high) + LineBytes;
    read_span[1] = a_base + a_span - read_base[1];
  end else begin
    candidates = u_cache_probe.owned_lines(MaintPart);
    foreach (candidates[index]) prior.push_back(maint_snap(candidates[index]));
    read_base[0] = a_base;
    read_span[0] = a_span;
    read_base[1] = a_base;
    read_span[1] = a_span;
  end
  // A quarter of the scope is written during the command by a partition that never allocates,
  // so those lines may be dirty again at done but are never brought back
  dirty = 0;
  foreach (prior[index]) begin
    bit rewritten;
    rewritten = $urandom_range(3) == 0;
    dirty += prior[index].dirty;
    if (rewritten) rewrites.push_back(prior[index].line);
    if (op != MaintClean) expect_state.push_back(rewritten ? MaintGoneOnly : MaintGone);
    else if (MaintKeptWays[prior[index].way])
      expect_state.push_back(rewritten ? MaintStays : MaintCleaned);
    else expect_state.push_back(rewritten ? MaintAny : MaintNotDirty);
  end

  // Command under traffic that writes window B and reads window A outside the scope
  maint_port_config(0, MaintBystanderParts, 50);
  maint_port_config(1, MaintBystanderParts, 50);
  maint_port_config(2, MaintBystanderParts, 0);
  maint_port_config(3, MaintBystanderParts, 0);
  maint_running = 1'b1;
  accepted = 1'b0;
  posted = 0;
  fork
    maint_traffic(0, b_base, b_span);
    maint_traffic(1, b_base, b_span);
    maint_traffic(2, read_base[0], read_span[0]);
    maint_traffic(3, read_base[1], read_span[1]);
    begin
      wait (accepted);
      rewrites.shuffle();
      foreach (rewrites[index]) begin
        if (!maint_running) break;
        void'(port_request(
            index % NumPorts,
            1'b1,
            200 + index % 16,
            maint_addr(
                rewrites[index]
            ),
            1,
            5,
            BurstIncr,
            MaintEmpty,
            1'b1,
            random_line(),
            $urandom_range(
                1
            ) ? '1 : {$urandom(), $urandom()},
            1'b0
        ));
        posted++;
        repeat ($urandom_range(12, 1)) @(posedge clk);
      end
    end
    begin
      repeat (150) @(posedge clk);
      if (by_range) maint_set_range(low, high);
      maint_start(maint_word(op, by_range, MaintPart), accept);
      accepted = 1'b1;
      maint_wait_irq(100000 + 8 * SetsPerSlice, done);

      // At done
      maint_compare(prior, expect_state, name, wrong);
      left = 0;
      if (op != MaintClean) begin
        candidates = by_range ? u_cache_probe.valid_lines() :
            u_cache_probe.owned_lines(MaintPart);
        foreach (candidates[index]) begin
          if (!by_range || maint_in_range(candidates[index], low, high)) begin
            left++;
            maint_note($sformatf(
                       "%s: line %h of the scope cached at done", name, candidates[index]));
          end
        end
      end
      maint_running = 1'b0;
    end
  join
  $display(
      "%s under traffic: %0d lines in the scope, %0d dirty, %0d written during the command, done %0d cycles after it",
      name, prior.size(), dirty, posted, done - accept);
  check(dirty > 0, $sformatf("%s under traffic: the scope holds dirty lines", name));
  check(wrong == 0, $sformatf(
        "%s under traffic: %0d lines not as the command leaves them", name, wrong));
  check(left == 0, $sformatf("%s under traffic: %0d lines of the scope cached at done", name, left
        ));
  maint_expect_status(MaintIrqDone, MaintIrqErr | MaintIrqReclaim, name);
  maint_expect_busy(1'b0, $sformatf("%s done", name));
  wait_quiet();
  maint_read_back(maint_lines_of(prior));
  progress($sformatf("maint_traffic: %s", name));
endtask

// A commit that shrinks the mask of the partition while a flush of it walks

task automatic test_maint_shrink();
  part_masks_t masks;
  line_addr_t lines[$];
  int parts[$];
  bit writes[$];
  maint_snap_t prior[$];
  int expect_state[$];
  longint accept;
  longint commit_cycle;
  longint maint_done;
  longint reclaim_done;
  int lost;
  int wrong;
  int owned;
  masks = '1;
  masks[MaintEmpty] = '0;
  maint_begin(masks);

  // Full sets: ten lines of the partition, seven written, and six of another, four written
  for (int k = 0; k < 4; k++) begin
    maint_add_lines(lines, parts, writes, k * SetsPerSlice / 4 + 1, 21000 + 16 * k, MaintPart, 10,
                    7);
    maint_add_lines(lines, parts, writes, k * SetsPerSlice / 4 + 1, 21010 + 16 * k, MaintOther, 6,
                    4);
  end
  maint_issue(lines, parts, writes);
  lost = 0;
  foreach (lines[index]) begin
    prior.push_back(maint_snap(lines[index]));
    if (prior[index].part == MaintPart) begin
      expect_state.push_back(MaintGone);
      if (prior[index].cached && !MaintKeptWays[prior[index].way]) lost++;
    end else begin
      expect_state.push_back(MaintKeep);
    end
  end
  check(lost > 0, $sformatf("the partition has %0d lines in the ways it will lose", lost));

  // Flush, then commit the smaller mask with the reclaim bit while the walk runs
  reg_write(MaintRegReclaim, 32'(1) << MaintPart);
  masks[MaintPart] = MaintKeptWays;
  for (int part = 0; part < NumParts; part++) begin
    reg_write(RegShadowMask0 + ApbAddrWidth'(4 * part), ApbDataWidth'(masks[part]));
  end
  maint_start(maint_word(MaintFlush, 1'b0, MaintPart), accept);
  reg_write(RegCommitCtrl, CommitNow);
  commit_cycle = u_apb.last_complete_cycle;
  void'(model.commit_masks(masks, cycle_t'(commit_cycle)));
  active_masks = masks;
  check(commit_cycle - accept < longint'(SetsPerSlice), $sformatf(
        "commit %0d cycles after the command, inside the walk of %0d sets",
        commit_cycle - accept,
        SetsPerSlice
        ));

  // The flush covers every line of the partition in every way
  maint_wait_irq(20000 + 40 * SetsPerSlice, maint_done);
  maint_compare(prior, expect_state, "flush across a shrinking commit", wrong);
  owned = u_cache_probe.owned_count(MaintPart);
  check(wrong == 0, $sformatf("flush across a shrinking commit: %0d lines not as expected", wrong
        ));
  check(owned == 0, $sformatf("the partition owns %0d lines when its flush is done", owned));
  maint_expect_status(MaintIrqDone, MaintIrqReclaim | MaintIrqErr,
                      "flush done before the reclaim of the lost ways");

  // Then the reclaim runs
  maint_wait_irq(20000 + 40 * SetsPerSlice, reclaim_done);
  maint_expect_status(MaintIrqReclaim, MaintIrqDone | MaintIrqErr, "reclaim after the flush");
  $display("maint_shrink: commit %0d, flush done %0d, reclaim done %0d cycles after the command",
           commit_cycle - accept, maint_done - accept, reclaim_done - accept);
  check(reclaim_done > maint_done, "RECLAIM_DONE comes after MAINT_DONE");
  maint_expect_busy(1'b0, "reclaim done");
  maint_compare(prior, expect_state, "after the reclaim", wrong);
  check(wrong == 0, "the reclaim leaves the other partition's lines");
  reg_write(MaintRegReclaim, 32'h0);
  maint_read_back(lines);
  progress("maint_shrink: done");
endtask

// Reclaim

task automatic test_maint_reclaim();
  maint_reclaim_quiet();
  maint_reclaim_regain();
  maint_reclaim_queued();
  maint_reclaim_traffic();
  progress("maint_reclaim: done");
endtask

// Sets where the partition and another one share all sixteen ways; the partition loses ways 8-15
// with its reclaim bit, then ways 4-7 without it
task automatic maint_reclaim_quiet();
  part_masks_t masks;
  line_addr_t lines[$];
  int parts[$];
  bit writes[$];
  maint_snap_t prior[$];
  int expect_state[$];
  logic [ApbDataWidth-1:0] value;
  longint commit_cycle;
  longint done;
  int lost;
  int wrong;
  bit lost_way;
  masks = '1;
  masks[MaintEmpty] = '0;
  maint_begin(masks);
  for (int k = 0; k < 2; k++) begin
    maint_add_lines(lines, parts, writes, 3 + 5 * k, 22000 + 16 * k, MaintPart, 10, 6);
    maint_add_lines(lines, parts, writes, 3 + 5 * k, 22010 + 16 * k, MaintOther, 6, 4);
  end
  maint_issue(lines, parts, writes);
  lost = 0;
  foreach (lines[index]) begin
    prior.push_back(maint_snap(lines[index]));
    lost_way = prior[index].cached && !MaintKeptWays[prior[index].way];
    if (prior[index].part == MaintPart && lost_way) begin
      expect_state.push_back(MaintGone);
      lost++;
    end else begin
      expect_state.push_back(MaintKeep);
    end
  end
  check(lost > 0, $sformatf("reclaim: the partition has %0d lines in the ways it loses", lost));

  // Commit with the reclaim bit
  reg_write(MaintRegReclaim, 32'(1) << MaintPart);
  masks[MaintPart] = MaintKeptWays;
  commit_masks(masks, 1'b0);
  commit_cycle = u_apb.last_complete_cycle;
  maint_expect_busy(1'b1, "reclaim queued or running after the commit");
  maint_wait_irq(20000 + 40 * SetsPerSlice, done);
  maint_compare(prior, expect_state, "reclaim", wrong);
  $display("reclaim: %0d lines in lost ways, done %0d cycles after the commit", lost,
           done - commit_cycle);
  check(wrong == 0, $sformatf("reclaim: %0d lines not as the reclaim leaves them", wrong));
  maint_expect_status(MaintIrqReclaim | 32'(1) << IrqCommitDoneBit, MaintIrqDone | MaintIrqErr,
                      "reclaim done");
  maint_expect_busy(1'b0, "reclaim done");
  reg_read(MaintRegReclaim, value);
  check(value == 32'(1) << MaintPart, $sformatf(
        "SHADOW_RECLAIM keeps its bits across the commit, reads %h", value));

  // Without the reclaim bit the lines of the lost ways stay
  prior.delete();
  expect_state.delete();
  foreach (lines[index]) begin
    prior.push_back(maint_snap(lines[index]));
    expect_state.push_back(MaintKeep);
  end
  reg_write(MaintRegReclaim, 32'h0);
  masks[MaintPart] = 16'h000F;
  commit_masks(masks, 1'b0);
  repeat (4 * SetsPerSlice + 500) @(posedge clk);
  maint_compare(prior, expect_state, "commit without the reclaim bit", wrong);
  check(wrong == 0, $sformatf("commit without the reclaim bit: %0d lines changed", wrong));
  maint_expect_status(0, MaintIrqReclaim | MaintIrqDone, "no reclaim without the reclaim bit");
  maint_expect_busy(1'b0, "commit without the reclaim bit");
  maint_read_back(lines);
  progress("maint_reclaim: quiet reclaim");
endtask

// Ways given back while the reclaim walks: the sets not yet walked still lose the lines
task automatic maint_reclaim_regain();
  part_masks_t masks;
  line_addr_t lines[$];
  int parts[$];
  bit writes[$];
  maint_snap_t prior[$];
  int expect_state[$];
  longint commit_cycle;
  longint regain_cycle;
  longint done;
  int walked;
  int waiting;
  int wrong;
  masks = '1;
  masks[MaintPart] = MaintKeptWays;
  masks[MaintEmpty] = '0;
  maint_begin(masks);

  // Lines of the partition in ways 0-7, then in ways 8-15, spread over every set
  for (int set = 0; set < SetsPerSlice; set += (SetsPerSlice > 64 ? 4 : 1)) begin
    maint_add_lines(lines, parts, writes, set, 29000, MaintPart | MaintStash, 1, 1);
  end
  maint_issue(lines, parts, writes);
  masks[MaintPart] = ~MaintKeptWays;
  commit_masks(masks, 1'b0);
  lines.delete();
  parts.delete();
  writes.delete();
  for (int set = 0; set < SetsPerSlice; set += (SetsPerSlice > 64 ? 4 : 1)) begin
    maint_add_lines(lines, parts, writes, set, 29000, MaintPart | MaintStash, 1, 1);
    maint_add_lines(lines, parts, writes, set, 29001, MaintPart | MaintStash, 1, 1);
  end
  maint_issue(lines, parts, writes);
  masks[MaintPart] = '1;
  commit_masks(masks, 1'b0);
  foreach (lines[index]) begin
    prior.push_back(maint_snap(lines[index]));
    expect_state.push_back(
        prior[index].cached && !MaintKeptWays[prior[index].way] ? MaintGone : MaintKeep);
    u_cache_probe.watch_line(lines[index]);
  end

  // Reclaim ways 8-15, and give them back once the walk has taken some lines and not others
  reg_write(MaintRegReclaim, 32'(1) << MaintPart);
  for (int part = 0; part < NumParts; part++) begin
    reg_write(RegShadowMask0 + ApbAddrWidth'(4 * part),
              ApbDataWidth'(part == MaintPart ? MaintKeptWays : masks[part]));
  end
  reg_write(RegCommitCtrl, CommitNow);
  commit_cycle = u_apb.last_complete_cycle;
  masks[MaintPart] = MaintKeptWays;
  void'(model.commit_masks(masks, cycle_t'(commit_cycle)));
  reg_write(MaintRegReclaim, 32'h0);
  reg_write(RegShadowMask0 + ApbAddrWidth'(4 * MaintPart), 32'h0000_FFFF);
  walked = 0;
  while (walked == 0 && cycle - commit_cycle < 4 * SetsPerSlice) begin
    @(posedge clk);
    walked = 0;
    foreach (prior[index]) begin
      if (expect_state[index] == MaintGone && u_cache_probe.first_removal(
              prior[index].line, commit_cycle
          ) >= 0)
        walked++;
    end
  end
  reg_write(RegCommitCtrl, CommitNow);
  regain_cycle = u_apb.last_complete_cycle;
  masks[MaintPart] = '1;
  void'(model.commit_masks(masks, cycle_t'(regain_cycle)));
  active_masks = masks;
  waiting = 0;
  foreach (prior[index]) begin
    if (expect_state[index] == MaintGone && u_cache_probe.line_cached(prior[index].line))
      waiting++;
  end
  maint_wait_irq(20000 + 40 * SetsPerSlice, done);
  maint_compare(prior, expect_state, "reclaim with its ways given back while it walks", wrong);
  $display(
      "reclaim regain: ways given back %0d cycles after the commit, %0d lines taken then, %0d waiting; done at %0d",
      regain_cycle - commit_cycle, walked, waiting, done - commit_cycle);
  if (waiting == 0) begin
    $display("reclaim regain: the walk had taken every line when the ways came back");
  end
  check(walked > 0, "the reclaim walk had started when the ways came back");
  check(wrong == 0, $sformatf(
        "reclaim with its ways given back while it walks: %0d lines not as expected", wrong));
  maint_expect_status(MaintIrqReclaim, MaintIrqDone | MaintIrqErr, "reclaim regain done");
  u_cache_probe.unwatch_all();
  maint_read_back(lines);
  progress("maint_reclaim: ways given back during the walk");
endtask

// Commits with reclaim bits while a command runs: the reclaims wait for the command and are
// merged into one walk, without the ways given back before it starts
task automatic maint_reclaim_queued();
  part_masks_t masks;
  line_addr_t lines[$];
  int parts[$];
  bit writes[$];
  maint_snap_t prior[$];
  int expect_state[$];
  logic [ApbDataWidth-1:0] value;
  logic [ApbDataWidth-1:0] word;
  logic slverr;
  longint accept;
  longint maint_done;
  longint reclaim_done;
  longint start;
  int wrong;
  int lost;
  int way;
  masks = '1;
  masks[MaintEmpty] = '0;
  maint_begin(masks);

  // Sets shared by three partitions, and dirty lines of a fourth that the command flushes
  for (int k = 0; k < 2; k++) begin
    maint_add_lines(lines, parts, writes, 4 + 5 * k, 23000 + 16 * k, MaintPart, 6, 4);
    maint_add_lines(lines, parts, writes, 4 + 5 * k, 23006 + 16 * k, MaintThird, 5, 3);
    maint_add_lines(lines, parts, writes, 4 + 5 * k, 23011 + 16 * k, MaintOther, 5, 3);
  end
  maint_add_lines(lines, parts, writes, 6, 23100, MaintFourth, 4, 4);
  maint_issue(lines, parts, writes);

  // Slow write-backs keep the command running across both commits
  memory_latency(1200, 1200);
  word = maint_word(MaintFlush, 1'b0, MaintFourth);
  maint_start(word, accept);
  reg_write(MaintRegReclaim, (32'(1) << MaintPart) | (32'(1) << MaintThird));
  masks[MaintPart] = 16'h0FFF;
  commit_masks(masks, 1'b0);
  masks[MaintPart]  = MaintKeptWays;
  masks[MaintThird] = 16'hFF0F;
  commit_masks(masks, 1'b0);

  // Ways 6 and 7 come back before the reclaim starts and leave it
  masks[MaintThird] = 16'hFFCF;
  commit_masks(masks, 1'b0);
  reg_read(RegIrqStatus, value);
  check(!value[2], $sformatf(
        "both commits land while the command runs, IRQ_STATUS %h at %0d cycles",
        value,
        cycle - accept
        ));

  // Refused while busy, and nothing changes
  maint_expect_busy(1'b1, "command and queued reclaims");
  u_apb.write(MaintRegCmd, maint_word(MaintInvalidate, 1'b0, MaintOther), slverr);
  check(slverr, "a command written while the reclaims are queued is refused");
  expect_reg(MaintRegCmd, word, "MAINT_CMD after the refused write");

  // State the reclaims must leave
  lost = 0;
  foreach (lines[index]) begin
    prior.push_back(maint_snap(lines[index]));
    way = prior[index].cached ? prior[index].way : -1;
    if (prior[index].part == MaintFourth) begin
      expect_state.push_back(MaintGone);
    end else if (prior[index].part == MaintPart && way >= 8) begin
      expect_state.push_back(MaintGone);
      lost++;
    end else if (prior[index].part == MaintThird && way >= 4 && way < 6) begin
      expect_state.push_back(MaintGone);
      lost++;
    end else begin
      expect_state.push_back(MaintKeep);
    end
  end
  check(lost > 0, $sformatf("queued reclaims: %0d lines in lost ways", lost));

  // Command first, then the merged reclaim
  maint_wait_irq(20000 + 40 * SetsPerSlice, maint_done);
  maint_expect_status(MaintIrqDone, MaintIrqReclaim, "command done before the queued reclaim");
  maint_expect_busy(1'b1, "reclaim after the command");
  u_apb.write(MaintRegCmd, maint_word(MaintClean, 1'b0, MaintOther), slverr);
  check(slverr, "a command written while the reclaim runs is refused");
  maint_wait_irq(20000 + 40 * SetsPerSlice, reclaim_done);
  maint_compare(prior, expect_state, "merged reclaim", wrong);
  $display("queued reclaims: command done %0d, reclaim done %0d cycles after the command",
           maint_done - accept, reclaim_done - accept);
  check(wrong == 0, $sformatf("merged reclaim: %0d lines not as both commits leave them", wrong));
  check(reclaim_done > maint_done, "RECLAIM_DONE after MAINT_DONE");
  maint_expect_status(MaintIrqReclaim, MaintIrqErr, "merged reclaim done");

  // One walk only: no second RECLAIM_DONE
  start = cycle;
  repeat (3 * SetsPerSlice + 3000) @(posedge clk);
  maint_expect_status(0, MaintIrqReclaim, "no second reclaim after the merged one");
  maint_expect_busy(1'b0, "merged reclaim done");
  memory_latency(60, 200);
  reg_write(MaintRegReclaim, 32'h0);
  maint_read_back(lines);
  progress("maint_reclaim: queued reclaims");
endtask

// A reclaim under traffic of the bystanders
task automatic maint_reclaim_traffic();
  part_masks_t masks;
  logic [AddrWidth-1:0] region;
  line_addr_t candidates[$];
  maint_snap_t prior[$];
  int expect_state[$];
  longint commit_cycle;
  longint done;
  int count;
  int wrong;
  int stray;
  int lost;
  if (!$value$plusargs("txns=%d", count)) count = 120;
  masks = maint_masks();
  masks[MaintPart] = ~MaintKeptWays;
  maint_begin(masks);
  region = AddrWidth'(LinesPerCache) * LineBytes;
  masters_timing(20, 80, 0);

  // The partition fills window A, first in the ways it will lose, then in all ways; bystanders
  // use window B
  maint_port_config(0, 8'h02, 70);
  maint_port_config(1, 8'h02, 70);
  maint_port_config(2, MaintBystanderParts, 50);
  maint_port_config(3, MaintBystanderParts, 50);
  for (int phase = 0; phase < 2; phase++) begin
    fork
      port_traffic(0, count / 2, 0, region / 2);
      port_traffic(1, count / 2, 0, region / 2);
      port_traffic(2, count / 2, region, region / 2);
      port_traffic(3, count / 2, region, region / 2);
    join
    wait_quiet();
    masks[MaintPart] = '1;
    if (phase == 0) commit_masks(masks, 1'b0);
  end
  candidates = u_cache_probe.owned_lines(MaintPart);
  lost = 0;
  foreach (candidates[index]) begin
    prior.push_back(maint_snap(candidates[index]));
    if (MaintKeptWays[prior[index].way]) begin
      expect_state.push_back(MaintKeep);
    end else begin
      expect_state.push_back(MaintGone);
      lost++;
    end
  end
  check(lost > 0, $sformatf("reclaim under traffic: %0d lines in lost ways", lost));

  // Commit under traffic that writes window B and reads window A
  maint_port_config(0, MaintBystanderParts, 50);
  maint_port_config(1, MaintBystanderParts, 50);
  maint_port_config(2, MaintBystanderParts, 0);
  maint_port_config(3, MaintBystanderParts, 0);
  reg_write(MaintRegReclaim, 32'(1) << MaintPart);
  for (int part = 0; part < NumParts; part++) begin
    reg_write(RegShadowMask0 + ApbAddrWidth'(4 * part),
              ApbDataWidth'(part == MaintPart ? MaintKeptWays : masks[part]));
  end
  masks[MaintPart] = MaintKeptWays;
  maint_running = 1'b1;
  fork
    maint_traffic(0, region, region / 2);
    maint_traffic(1, region, region / 2);
    maint_traffic(2, 0, region / 2);
    maint_traffic(3, 0, region / 2);
    begin
      repeat (150) @(posedge clk);
      reg_write(RegCommitCtrl, CommitNow);
      commit_cycle = u_apb.last_complete_cycle;
      void'(model.commit_masks(masks, cycle_t'(commit_cycle)));
      active_masks = masks;
      maint_wait_irq(100000 + 8 * SetsPerSlice, done);
      maint_compare(prior, expect_state, "reclaim under traffic", wrong);
      candidates = u_cache_probe.owned_lines(MaintPart);
      stray = 0;
      foreach (candidates[index]) begin
        if (!MaintKeptWays[u_cache_probe.line_way(candidates[index])]) begin
          stray++;
          maint_note($sformatf(
                     "reclaim under traffic: line %h in lost way %0d at done",
                     candidates[index],
                     u_cache_probe.line_way(
                         candidates[index]
                     )
                     ));
        end
      end
      maint_running = 1'b0;
    end
  join
  $display(
      "reclaim under traffic: %0d lines of the partition, %0d in lost ways, done %0d cycles after the commit",
      prior.size(), lost, done - commit_cycle);
  check(wrong == 0, $sformatf("reclaim under traffic: %0d lines not as expected", wrong));
  check(stray == 0, $sformatf("reclaim under traffic: %0d lines left in lost ways", stray));
  maint_expect_status(MaintIrqReclaim, MaintIrqErr | MaintIrqDone, "reclaim under traffic");
  maint_expect_busy(1'b0, "reclaim under traffic done");
  reg_write(MaintRegReclaim, 32'h0);
  masters_timing(0, 100, 0);
  wait_quiet();
  maint_read_back(maint_lines_of(prior));
  progress("maint_reclaim: reclaim under traffic");
endtask

// Registers, a refused command and the interrupt

task automatic test_maint_busy();
  part_masks_t masks;
  line_addr_t lines[$];
  int parts[$];
  bit writes[$];
  maint_snap_t prior[$];
  int expect_state[$];
  logic [ApbDataWidth-1:0] value;
  logic [ApbDataWidth-1:0] word;
  logic slverr;
  longint accept;
  longint done;
  int wrong;
  masks = maint_masks();
  maint_begin(masks);

  // Field widths
  reg_write(RegIrqEnable, 32'hFFFF_FFFF);
  expect_reg(RegIrqEnable, 32'h0000_00FF, "IRQ_ENABLE holds eight bits");
  reg_write(MaintRegLoLo, 32'hFFFF_FFFF);
  reg_write(MaintRegLoHi, 32'hFFFF_FFFF);
  reg_write(MaintRegHiLo, 32'hFFFF_FFFF);
  reg_write(MaintRegHiHi, 32'hFFFF_FFFF);
  expect_reg(MaintRegLoLo, 32'hFFFF_FFC0, "MAINT_LO_LO keeps bits 31:6");
  expect_reg(MaintRegLoHi, 32'h0000_00FF, "MAINT_LO_HI keeps bits 7:0");
  expect_reg(MaintRegHiLo, 32'hFFFF_FFC0, "MAINT_HI_LO keeps bits 31:6");
  expect_reg(MaintRegHiHi, 32'h0000_00FF, "MAINT_HI_HI keeps bits 7:0");
  reg_write(MaintRegReclaim, 32'hFFFF_FFFF);
  expect_reg(MaintRegReclaim, 32'h0000_00FF, "SHADOW_RECLAIM keeps bits 7:0");
  reg_write(MaintRegReclaim, 32'h0);
  expect_reg(MaintRegCmd, 32'h0, "MAINT_CMD at reset");
  reg_write(RegIrqEnable, 32'h0);
  maint_expect_busy(1'b0, "idle");

  // Dirty lines of the partition and of another one; slow write-backs keep the command busy
  maint_add_lines(lines, parts, writes, 2, 24000, MaintPart, 4, 4);
  maint_add_lines(lines, parts, writes, 2, 24004, MaintOther, 4, 2);
  maint_issue(lines, parts, writes);
  foreach (lines[index]) begin
    prior.push_back(maint_snap(lines[index]));
    expect_state.push_back(parts[index] == MaintPart ? MaintCleaned : MaintKeep);
  end
  memory_latency(800, 800);
  word = maint_word(MaintClean, 1'b0, MaintPart);
  maint_start(word, accept);
  expect_reg(MaintRegCmd, word, "MAINT_CMD reads the accepted command");
  maint_expect_busy(1'b1, "clean running");

  // A second command is refused and changes nothing
  u_apb.write(MaintRegCmd, maint_word(MaintFlush, 1'b0, MaintOther), slverr);
  check(slverr, "a command written while MAINT_BUSY is set answers PSLVERR");
  u_apb.write(MaintRegCmd, maint_word(MaintInvalidate, 1'b1, MaintOther), slverr);
  check(slverr, "a range command written while MAINT_BUSY is set answers PSLVERR");
  expect_reg(MaintRegCmd, word, "MAINT_CMD unchanged by the refused writes");
  maint_expect_busy(1'b1, "still running after the refused writes");
  reg_read(RegIrqStatus, value);
  check(value == 0, $sformatf("IRQ_STATUS %h while the command runs", value));
  check(irq == 1'b0, "irq low while the command runs");

  // Done without the enable: status set, irq low; then the enable raises it
  while (cycle - accept < 20000) begin
    reg_read(RegStatus, value);
    if (!value[MaintBusyBit]) break;
  end
  done = cycle;
  check(!value[MaintBusyBit], "STATUS.MAINT_BUSY clears when the clean is done");
  maint_compare(prior, expect_state, "clean with refused commands", wrong);
  check(wrong == 0, $sformatf("the refused flush of another partition changed %0d lines", wrong));
  $display("maint_busy: MAINT_BUSY cleared %0d cycles after the command", done - accept);
  check(done - accept >= 800, "the clean waited for its write-backs");
  reg_read(RegIrqStatus, value);
  check(value == MaintIrqDone, $sformatf("IRQ_STATUS %h after the clean, MAINT_DONE alone", value
        ));
  check(irq == 1'b0, "irq low while MAINT_DONE is not enabled");
  reg_write(RegIrqEnable, MaintIrqErr | MaintIrqReclaim);
  repeat (2) @(posedge clk);
  check(irq == 1'b0, "irq low with other bits enabled");
  reg_write(RegIrqEnable, MaintIrqDone);
  repeat (2) @(posedge clk);
  check(irq == 1'b1, "irq high once MAINT_DONE is enabled");
  reg_write(RegIrqStatus, ~MaintIrqDone);
  repeat (2) @(posedge clk);
  check(irq == 1'b1, "writing 0 to MAINT_DONE keeps it");
  reg_write(RegIrqStatus, MaintIrqDone);
  repeat (2) @(posedge clk);
  check(irq == 1'b0, "irq falls when MAINT_DONE is cleared");
  expect_reg(RegIrqStatus, 0, "IRQ_STATUS after the clearing write");

  // A command accepted once idle, with the enable set beforehand
  memory_latency(60, 200);
  word = maint_word(MaintInvalidate, 1'b0, MaintOther);
  maint_start(word, accept);
  maint_wait_irq(20000, done);
  maint_expect_status(MaintIrqDone, MaintIrqErr, "invalidate after the refused one");
  foreach (lines[index]) begin
    if (parts[index] == MaintOther) begin
      check(!u_cache_probe.line_cached(lines[index]), $sformatf(
            "line %h of the invalidated partition gone", lines[index]));
    end
  end
  reg_write(RegIrqEnable, MaintIrqDone | MaintIrqReclaim);
  maint_read_back(lines);
  progress("maint_busy: done");
endtask

// A dirty line of the partition evicted by a miss around the command, its write-back held at the
// memory side: done waits for its B

task automatic test_maint_evict_race();
  part_masks_t masks;
  int offsets[$];
  int sets[$];
  int margins[$];
  int late;
  margins = '{2, 4, 6, 8, 12, 16, 24};
  masks = '1;
  masks[MaintPart] = 16'h0001;
  masks[MaintEmpty] = '0;
  maint_begin(masks);
  // Misses from 40 cycles before the command to 40 after it, on a set near the start of a walk
  // that goes up from set 0
  offsets = '{-40, -24, -12, -6, -3, 0, 2, 4, 8, 12, 20, 32};
  foreach (offsets[trial]) sets.push_back(trial % 4);

  // Misses in the middle of a long walk, a few sets ahead of where an ascending walk would be
  if (SetsPerSlice > 64) begin
    foreach (margins[index]) begin
      offsets.push_back(-SetsPerSlice / 2);
      sets.push_back(SetsPerSlice / 2 + margins[index]);
    end
  end
  late = 0;
  foreach (offsets[trial]) maint_evict_trial(trial, offsets[trial], sets[trial], late);
  $display("evict_race: %0d of %0d evictions came after the command was accepted", late,
           offsets.size());
  progress("maint_evict_race: done");
endtask

task automatic maint_evict_trial(int trial, int offset, int set, inout int late);
  line_addr_t victim;
  line_addr_t other;
  logic [2*DataWidth-1:0] data;
  logic [1:0] resp;
  lnd_mem_cfg cfg;
  longint start;
  longint accept;
  longint done;
  longint removal;
  longint b_cycle;
  int slice;
  int handle;
  slice  = trial % NumSlices;
  victim = line_of(line_address(slice, set, 25000 + 2 * trial));
  other  = line_of(line_address(slice, set, 25001 + 2 * trial));
  data   = random_line();
  line_write(0, maint_addr(victim), MaintPart, data, '1, resp);
  wait_quiet();
  check(u_cache_probe.line_dirty(victim), $sformatf("evict_race %0d: line %h dirty", trial, victim
        ));
  u_cache_probe.watch_line(victim);

  // Hold the write-back: long latency on even trials, AWREADY low on odd ones
  cfg = mem_cfg(slice);
  if (trial % 2 == 0) begin
    cfg.latency_min = 1500;
    cfg.latency_max = 1500;
  end else begin
    cfg.aw_stall_permille = 1000;
  end
  start  = cycle;
  handle = -1;
  fork
    begin
      if (offset < 0) repeat (-offset) @(posedge clk);
      handle = port_request(1, 1'b0, 5, maint_addr(other), 1, 5, BurstIncr, MaintPart);
    end
    begin
      if (offset > 0) repeat (offset) @(posedge clk);
      maint_start(maint_word(MaintFlush, 1'b0, MaintPart), accept);
    end
    if (trial % 2 != 0) begin
      repeat (1200) @(posedge clk);
      cfg.aw_stall_permille = 0;
    end
    maint_wait_irq(20000 + 4 * SetsPerSlice, done);
  join

  // Done after the B of the victim, which DRAM then holds
  removal = u_cache_probe.first_removal(victim, start);
  b_cycle = maint_b_cycle.exists(victim) ? maint_b_cycle[victim] : -1;
  if (removal > accept) late++;
  $display(
      "evict_race %0d: set %0d, miss %0d cycles after the command, line left at %0d, its B at %0d, done at %0d (cycles from the command)",
      trial, set, -offset, removal - accept, b_cycle - accept, done - accept);
  check(b_cycle >= start && b_cycle <= done, $sformatf(
        "evict_race %0d: done at %0d after the victim's B at %0d", trial, done, b_cycle));
  check(dram.read_line(victim) == data, $sformatf(
        "evict_race %0d: DRAM holds the victim at done", trial));
  maint_expect_status(MaintIrqDone, MaintIrqErr, $sformatf("evict_race %0d", trial));
  cfg.latency_min = 60;
  cfg.latency_max = 200;
  port_wait(1, handle);
  port_release(1, handle);
  wait_quiet();
  u_cache_probe.unwatch_all();
endtask

// The walk in the gap between an install that acknowledged a write and the replay of reads merged
// into the same MSHR, with the reading ports holding RREADY low

task automatic test_maint_install_gap();
  part_masks_t masks;
  longint install_delay;
  longint measured;
  bit strict;
  int strict_count;
  int trials;
  masks = '1;
  masks[MaintPart] = MaintKeptWays;
  masks[MaintEmpty] = '0;
  maint_begin(masks);
  masters_timing(0, 100, 0);
  memory_latency(150, 150);

  // Trial 0 finds the cycles from the write to the install of its line, the others put the
  // command from 3 cycles before to 14 after the install
  strict_count = 0;
  trials = 36;
  for (int trial = 0; trial <= trials; trial++) begin
    maint_gap_trial(trial, trial % 2 == 0 ? MaintInvalidate : MaintClean,
                    trial == 0 ? -1 : install_delay + (trial - 1) / 2 - 6, measured, strict);
    if (trial == 0) begin
      install_delay = measured;
      $display("install_gap: install %0d cycles after the write is asked for", install_delay);
      check(install_delay > 0, "the write miss installs its line");
    end
    strict_count += strict;
  end
  $display("install_gap: %0d of %0d lines were in the scope when the walk reached them",
           strict_count, trials);
  check(
      strict_count >= trials / 2, $sformatf(
      "at least half the lines were in the scope of their walk, %0d of %0d", strict_count, trials
      ));
  memory_latency(60, 200);
  progress("maint_install_gap: done");
endtask

task automatic maint_gap_trial(int trial, logic [1:0] op, longint command_delay,
                               output longint install_delay, output bit strict);
  line_addr_t line;
  logic [2*DataWidth-1:0] data;
  int write_handle;
  int reads[$];
  longint start;
  longint accept;
  longint done;
  longint install;
  longint removal;
  longint touched;
  int way;
  string name;
  line =
      line_of(line_address(trial % NumSlices, (trial / NumSlices) % SetsPerSlice, 26000 + trial));
  data = random_line();
  name = $sformatf("install_gap %0d %s", trial, maint_name(op, 1'b0));
  accept = -1;
  done = -1;
  strict = 1'b0;
  u_cache_probe.watch_line(line);
  for (int p = 1; p < NumPorts; p++) `LND_PORT(p, cfg_rready_pct = 0)

  // A write miss, six reads merged into its MSHR, and the command around the install
  start = cycle;
  fork
    begin
      write_handle =
          port_request(0, 1'b1, 1, maint_addr(line), 1, 5, BurstIncr, MaintPart, 1'b1, data, '1);
      repeat (3) @(posedge clk);
      for (int p = 1; p < NumPorts; p++) begin
        reads.push_back(port_request(p, 1'b0, 2, maint_addr(line), 1, 5, BurstIncr, MaintPart));
        reads.push_back(port_request(p, 1'b0, 3, maint_addr(line), 1, 5, BurstIncr, MaintPart));
      end
      port_wait(0, write_handle);
      port_release(0, write_handle);
    end
    if (command_delay >= 0) begin
      repeat (command_delay) @(posedge clk);
      maint_start(maint_word(op, 1'b0, MaintPart), accept);
      maint_wait_irq(20000, done);

      // At done, with the reads still held back. A line installed before the command, or one
      // the walk took after its install, was in the scope when the walk reached its set.
      install = u_cache_probe.first_install(line, start);
      touched = -1;
      if (install >= 0) begin
        touched = op == MaintClean ? u_cache_probe.first_clean(line, install) :
            u_cache_probe.first_removal(line, install);
      end
      strict = install >= 0 && (install < accept || touched >= 0);
      if (strict) begin
        way = u_cache_probe.line_way(line);
        check(!u_cache_probe.line_dirty(line), $sformatf("%s: line not dirty at done", name));
        check(dram.read_line(line) == data, $sformatf("%s: DRAM holds the write at done", name));
        if (op == MaintClean) begin
          check(way >= 0, $sformatf("%s: the cleaned line stays", name));
        end else begin
          removal = u_cache_probe.first_removal(line, accept);
          check(removal >= accept && removal <= done, $sformatf(
                "%s: the line was removed between the command and done (at %0d)",
                name,
                removal - accept
                ));
        end
      end
      $display(
          "%s: install %0d cycles from the command, walk took the line %0d cycles after the install, done at %0d, %s",
          name, install - accept, touched < 0 ? -1 : touched - install, done - accept,
          strict ? "checked" : "not taken by the walk, not checked");
    end
  join
  install = u_cache_probe.first_install(line, start);
  install_delay = install - start;
  if (command_delay >= 0) maint_expect_status(MaintIrqDone, MaintIrqErr, name);

  // Release the reads; the model checks what they return
  for (int p = 1; p < NumPorts; p++) `LND_PORT(p, cfg_rready_pct = 100)
  foreach (reads[index]) begin
    int port;
    port = 1 + index / 2;
    port_wait(port, reads[index]);
    port_release(port, reads[index]);
  end
  wait_quiet();
  u_cache_probe.unwatch_all();
endtask

// A flush whose write-back gets an error response

task automatic test_maint_wb_error();
  part_masks_t masks;
  line_addr_t lines[$];
  int parts[$];
  bit writes[$];
  line_addr_t failing;
  line_addr_t victim;
  logic [ApbDataWidth-1:0] value;
  logic [2*DataWidth-1:0] data;
  logic [1:0] resp;
  longint accept;
  longint done;
  longint start;
  int early;
  masks = maint_masks();
  masks[MaintThird] = 16'h0100;
  maint_begin(masks);
  reg_write(RegIrqEnable, MaintIrqDone);

  // Flush with one failing write-back: MAINT_DONE and MAINT_ERR together. The failing line is in
  // slice 0, whose memory answers well before the others, so that its error is not within three
  // cycles of the done.
  maint_add_lines(lines, parts, writes, 1, 27000, MaintPart, 2, 2);
  maint_issue(lines, parts, writes);
  failing = lines[1];
  dram.write_error_lines[failing] = 1;
  memory_latency(500, 500);
  maint_slice_latency(0, 60, 60);
  maint_start(maint_word(MaintFlush, 1'b0, MaintPart), accept);
  early = 0;
  start = cycle;
  value = '0;
  while (!value[2] && cycle - start < 20000) begin
    reg_read(RegIrqStatus, value);
    if (value[3] && !value[2]) early++;
  end
  done = cycle;
  check(early == 0, "MAINT_ERR never seen before MAINT_DONE");
  check(maint_b_cycle.exists(failing
        ) && maint_b_cycle[failing] > accept + 3 && maint_b_cycle[failing] + 6 < done,
        "the failed write-back came inside the flush");
  check(
      value[2] && value[3] && value[1], $sformatf(
      "flush with a failed write-back: IRQ_STATUS %h has MAINT_DONE, MAINT_ERR and WB_ERR", value
      ));
  check(irq == 1'b1, "irq high with MAINT_DONE enabled");
  check(dram.failed_write_log.size() == 1, $sformatf(
        "one write-back failed, %0d did", dram.failed_write_log.size()));
  expect_reg(RegWbErrAddrLo, {failing[25:0], 6'd0}, "WB_ERR_ADDR_LO after the flush");
  expect_reg(RegWbErrAddrHi, 32'(failing[33:26]), "WB_ERR_ADDR_HI after the flush");
  expect_reg(RegWbErrCount, 32'd1, "WB_ERR_COUNT after the flush");
  reg_write(RegIrqStatus, MaintIrqDone | MaintIrqErr | MaintIrqWbErr);
  repeat (2) @(posedge clk);
  check(irq == 1'b0, "irq falls when the status is cleared");
  expect_reg(RegWbErrCount, 32'd0, "WB_ERR_COUNT cleared with WB_ERR");
  $display("wb_error: flush with a failed write-back done %0d cycles after the command",
           done - accept);
  memory_latency(60, 200);

  // A flush without errors leaves MAINT_ERR clear
  lines.delete();
  parts.delete();
  writes.delete();
  maint_add_lines(lines, parts, writes, 2, 27100, MaintPart, 2, 2);
  maint_issue(lines, parts, writes);
  maint_start(maint_word(MaintFlush, 1'b0, MaintPart), accept);
  maint_wait_irq(20000, done);
  maint_expect_status(MaintIrqDone, MaintIrqErr | MaintIrqWbErr, "flush without errors");

  // Another partition's write-back fails while the command runs: MAINT_ERR, seen through irq
  lines.delete();
  parts.delete();
  writes.delete();
  maint_add_lines(lines, parts, writes, 3, 27200, MaintPart, 2, 2);
  maint_issue(lines, parts, writes);
  victim = line_of(line_address(0, 5, 27300));
  data   = random_line();
  line_write(0, maint_addr(victim), MaintThird, data, '1, resp);
  wait_quiet();
  dram.write_error_lines[victim] = 1;
  reg_write(RegIrqEnable, MaintIrqErr);
  memory_latency(800, 800);
  maint_slice_latency(0, 200, 200);
  void'(port_request(
      1, 1'b0, 6, line_address(0, 5, 27301), 1, 5, BurstIncr, MaintThird, 1'b0, '0, '0, 1'b0
  ));
  repeat (20) @(posedge clk);
  maint_start(maint_word(MaintClean, 1'b0, MaintPart), accept);
  maint_wait_irq(20000, done);
  check(maint_b_cycle.exists(victim
        ) && maint_b_cycle[victim] > accept + 3 && maint_b_cycle[victim] + 3 < done,
        "the failed write-back of the other partition came inside the clean");
  maint_expect_status(MaintIrqDone | MaintIrqErr | MaintIrqWbErr, 0,
                      "another partition's write-back failed during the clean");
  memory_latency(60, 200);
  reg_write(RegIrqEnable, MaintIrqDone | MaintIrqReclaim);
  wait_quiet();
  maint_read_back(lines);

  // A reclaim whose write-back fails: RECLAIM_DONE with MAINT_ERR
  masks[MaintFourth] = '1;
  commit_masks(masks, 1'b0);
  lines.delete();
  parts.delete();
  writes.delete();
  maint_add_lines(lines, parts, writes, 7, 27400, MaintFourth, 16, 16);
  maint_issue(lines, parts, writes);
  failing = lines[0];
  foreach (lines[index]) begin
    if (index < 16 && u_cache_probe.line_way(lines[index]) >= 8) failing = lines[index];
  end
  memory_latency(600, 600);
  maint_slice_latency(u_cache_probe.slice_at(failing), 60, 60);
  check(u_cache_probe.line_way(failing) >= 8, "a dirty line in a way the partition will lose");
  dram.write_error_lines[failing] = 1;
  reg_write(RegIrqStatus, MaintIrqAll);
  reg_write(RegIrqEnable, MaintIrqReclaim);
  reg_write(MaintRegReclaim, 32'(1) << MaintFourth);
  masks[MaintFourth] = MaintKeptWays;
  commit_masks(masks, 1'b0);
  maint_wait_irq(20000 + 40 * SetsPerSlice, done);
  check(!u_cache_probe.line_cached(failing),
        "the reclaimed line whose write-back failed is gone");
  check(maint_b_cycle.exists(failing) && maint_b_cycle[failing] + 3 < done,
        "the failed write-back came inside the reclaim");
  expect_reg(RegWbErrAddrLo, {failing[25:0], 6'd0}, "WB_ERR_ADDR_LO after the reclaim");
  maint_expect_status(MaintIrqReclaim | MaintIrqErr | MaintIrqWbErr, MaintIrqDone,
                      "reclaim with a failed write-back");
  reg_write(MaintRegReclaim, 32'h0);
  reg_write(RegIrqStatus, MaintIrqAll);
  reg_write(RegIrqEnable, MaintIrqDone | MaintIrqReclaim);
  memory_latency(60, 200);
  maint_read_back(lines);
  progress("maint_wb_error: done");
endtask

// Reset

task automatic test_maint_reset();
  part_masks_t masks;
  line_addr_t lines[$];
  int parts[$];
  bit writes[$];
  logic [ApbDataWidth-1:0] value;
  longint accept;
  longint done;
  masks = maint_masks();
  maint_begin(masks);

  // Reset in the middle of a flush walk over many dirty lines
  for (int set = 0; set < SetsPerSlice; set += (SetsPerSlice > 64 ? 4 : 1)) begin
    maint_add_lines(lines, parts, writes, set, 28000, MaintPart | MaintStash, 2, 2);
  end
  maint_issue(lines, parts, writes);
  maint_start(maint_word(MaintFlush, 1'b0, MaintPart), accept);
  repeat (SetsPerSlice / 2 + 4) @(posedge clk);
  apply_reset(3);
  wait_ports_open();
  progress("maint_reset: reset in mid-walk released");
  expect_reg(RegStatus, 32'h1, "STATUS after the reset, CLEAR_DONE alone");
  expect_reg(RegIrqStatus, 32'h0, "IRQ_STATUS after the reset");
  expect_reg(MaintRegCmd, 32'h0, "MAINT_CMD after the reset");
  check(irq == 1'b0, "irq low after the reset");

  // The lost dirty lines read what DRAM holds, and a new flush works
  begin
    line_addr_t sample[$];
    for (int index = 0; index < lines.size(); index += 7) sample.push_back(lines[index]);
    maint_read_back(sample);
  end
  maint_begin(masks);
  lines.delete();
  parts.delete();
  writes.delete();
  maint_add_lines(lines, parts, writes, 3, 28100, MaintPart, 3, 3);
  maint_issue(lines, parts, writes);
  maint_start(maint_word(MaintFlush, 1'b0, MaintPart), accept);
  maint_wait_irq(20000 + 40 * SetsPerSlice, done);
  foreach (lines[index]) begin
    check(!u_cache_probe.line_cached(lines[index]) && maint_dram_mismatch(lines[index]) == 0,
          $sformatf("flush after the reset leaves line %h in DRAM only", lines[index]));
  end
  maint_expect_status(MaintIrqDone, MaintIrqErr, "flush after the reset");

  // Commands and a reclaim written in the first cycles after a reset
  for (int round = 0; round < 4; round++) maint_first_cycle(round);
  progress("maint_reset: done");
endtask

// Round 0 flushes a partition, round 1 cleans the whole address range, round 2 reclaims every way,
// and round 3 does a flush and a reclaim
task automatic maint_first_cycle(int round);
  logic [ApbDataWidth-1:0] value;
  logic [ApbDataWidth-1:0] bits;
  logic slverr;
  int unsigned writes_before;
  longint accept;
  longint seen;
  longint reclaim_seen;
  longint command_seen;
  longint early_limit;
  string name;
  case (round)
    0: name = "flush in the first cycle after reset";
    1: name = "range clean in the first cycles after reset";
    2: name = "reclaim in the first cycles after reset";
    default: name = "command and reclaim in the first cycles after reset";
  endcase
  wait_quiet();
  apply_reset(3, 0, 1'b0);
  @(negedge clk);
  rst_n = 1'b1;
  reset_release_cycle = cycle;
  writes_before = dram_aw_total;
  @(posedge clk);
  #1;
  slverr = 1'b0;
  case (round)
    0: begin
      u_apb.write(MaintRegCmd, maint_word(MaintFlush, 1'b0, 0), slverr);
      bits = MaintIrqDone;
    end
    1: begin
      reg_write(MaintRegHiLo, 32'hFFFF_FFC0);
      reg_write(MaintRegHiHi, 32'hFF);
      u_apb.write(MaintRegCmd, maint_word(MaintClean, 1'b1, 0), slverr);
      bits = MaintIrqDone;
    end
    2: begin
      reg_write(MaintRegReclaim, 32'hFF);
      commit_masks('0, 1'b0);
      bits = MaintIrqReclaim;
    end
    default: begin
      u_apb.write(MaintRegCmd, maint_word(MaintFlush, 1'b0, 0), slverr);
      reg_write(MaintRegReclaim, 32'hFF);
      commit_masks('0, 1'b0);
      bits = MaintIrqReclaim | MaintIrqDone;
    end
  endcase
  accept = u_apb.last_complete_cycle;
  check(!slverr, $sformatf("%s: accepted", name));
  reg_read(RegStatus, value);
  $display("%s: accepted %0d cycles after the release, STATUS %h", name,
           accept - reset_release_cycle, value);

  // The clear and then a walk take a set count of cycles each
  if (cycle - reset_release_cycle < 2 * SetsPerSlice) begin
    check(value[MaintBusyBit], $sformatf("%s: MAINT_BUSY set once accepted", name));
  end

  // Poll until done; no poll before the clear and a walk could have ended may see it done
  seen = -1;
  reclaim_seen = -1;
  command_seen = -1;
  while (cycle - accept < 20000 + 40 * SetsPerSlice) begin
    reg_read(RegIrqStatus, value);
    if (value[4] && reclaim_seen < 0) reclaim_seen = cycle;
    if (value[2] && command_seen < 0) command_seen = cycle;
    if ((value & bits) == bits) begin
      seen = cycle;
      break;
    end
  end
  wait_ports_open();

  // A reclaim and a command that both wait for the clear: the reclaim goes first. A command that
  // started before the commit goes first.
  if (round == 3) begin
    $display("%s: commit %0d cycles after the release, reclaim done seen at %0d, command at %0d",
             name, accept - reset_release_cycle, reclaim_seen - reset_release_cycle,
             command_seen - reset_release_cycle);
    if (accept + 2 < ready_rise_cycle) begin
      check(reclaim_seen >= 0 && reclaim_seen < command_seen, $sformatf(
            "%s: the reclaim queued before the clear ran before the waiting command", name));
    end else if (accept > ready_rise_cycle + 2) begin
      check(command_seen >= 0 && command_seen < reclaim_seen, $sformatf(
            "%s: the command that started before the commit ran first", name));
    end
  end
  early_limit = ready_rise_cycle + SetsPerSlice / 4 + 4;
  check(seen >= 0, $sformatf("%s: done", name));
  check(seen > early_limit, $sformatf(
        "%s: done seen %0d cycles after the ports opened, after a walk of the cleared sets",
        name,
        seen - ready_rise_cycle
        ));
  repeat (300) @(posedge clk);
  $display(
      "%s: ports opened %0d cycles after the release, done seen %0d cycles after, %0d write-backs",
      name, ready_rise_cycle - reset_release_cycle, seen - ready_rise_cycle,
      dram_aw_total - writes_before);
  check(dram_aw_total == writes_before, $sformatf(
        "%s: nothing written to DRAM from the uncleared state, %0d write-backs",
        name,
        dram_aw_total - writes_before
        ));
  reg_write(RegIrqStatus, MaintIrqAll);
  if (round >= 2) begin
    reg_write(MaintRegReclaim, 32'h0);
    commit_masks('1, 1'b0);
    reg_write(RegIrqStatus, MaintIrqAll);
  end
endtask

// Targets: flush time in an idle cache of 1,024 sets, and other partitions' hit throughput while
// a flush runs

task automatic test_maint_perf();
  part_masks_t masks;
  line_addr_t dirty_set[$];
  line_addr_t found[$];
  line_addr_t hit_lines[$];
  line_addr_t one_way[$];
  line_addr_t two_ways[$];
  int one_way_parts[$];
  int two_way_parts[$];
  bit one_way_writes[$];
  bit two_way_writes[$];
  int dirty_parts[$];
  int hit_parts[$];
  bit all_writes[$];
  bit hit_writes[$];
  longint accept;
  longint done;
  longint first_aw;
  longint last_b;
  longint drain;
  int dirty;
  masks = '1;
  masks[0] = 16'hFFF0;
  masks[MaintPart] = 16'h000F;
  masks[MaintEmpty] = '0;
  maint_begin(masks);
  masters_timing(0, 100, 0);
  for (int set = 0; set < SetsPerSlice; set++) begin
    maint_add_lines(dirty_set, dirty_parts, all_writes, set, 300, MaintPart | MaintStash, 4, 4);
    maint_add_lines(one_way, one_way_parts, one_way_writes, set, 310, MaintPart | MaintStash, 1,
                    1);
    maint_add_lines(two_ways, two_way_parts, two_way_writes, set, 320, MaintPart | MaintStash, 2,
                    2);
    maint_add_lines(hit_lines, hit_parts, hit_writes, set, 400, MaintStash, 1, 1);
  end

  // Flush of a partition with no lines
  maint_start(maint_word(MaintFlush, 1'b0, MaintPart), accept);
  maint_wait_irq(100000, done);
  maint_expect_status(MaintIrqDone, MaintIrqErr, "flush of an empty partition");
  $display("perf: flush of a partition with no lines: %0d cycles (target 1200)", done - accept);
  check(done - accept <= 1200, $sformatf(
        "flush of an empty partition in %0d cycles, within 1200", done - accept));

  // Four dirty ways in every set
  maint_issue(dirty_set, dirty_parts, all_writes);
  found = u_cache_probe.dirty_lines(MaintPart);
  dirty = found.size();
  $display("perf: %0d dirty lines of the partition in four ways of %0d sets", dirty,
           NumSlices * SetsPerSlice);
  check(dirty == dirty_set.size(), $sformatf(
        "all %0d stash-written lines dirty in the cache, %0d are", dirty_set.size(), dirty));
  maint_wb_log.delete();
  maint_wb_logging = 1'b1;
  maint_start(maint_word(MaintFlush, 1'b0, MaintPart), accept);
  maint_wait_irq(400000, done);
  maint_wb_logging = 1'b0;
  maint_expect_status(MaintIrqDone, MaintIrqErr, "flush of four dirty ways");
  first_aw = -1;
  last_b   = -1;
  foreach (maint_wb_log[index]) begin
    if (maint_wb_log[index].aw < accept) continue;
    if (first_aw < 0 || maint_wb_log[index].aw < first_aw) first_aw = maint_wb_log[index].aw;
    if (maint_wb_log[index].b > last_b) last_b = maint_wb_log[index].b;
  end
  drain = last_b - first_aw;
  $display(
      "perf: flush of four dirty ways: %0d cycles, write-back drain %0d cycles (first AW to last B, %0d write-backs), walk overhead %0d (target 1200)",
      done - accept, drain, maint_wb_log.size(), done - accept - drain);
  check(maint_wb_log.size() >= dirty, $sformatf(
        "the flush wrote back the %0d dirty lines, %0d write-backs", dirty, maint_wb_log.size()));
  check(done - accept <= 1200 + drain, $sformatf(
        "flush of four dirty ways in %0d cycles, within 1200 plus the drain of %0d",
        done - accept,
        drain
        ));
  check(u_cache_probe.owned_count(MaintPart) == 0, "the flush left no line of the partition");

  // One clean way in every set
  maint_issue(one_way, one_way_parts, one_way_writes);
  maint_start(maint_word(MaintClean, 1'b0, MaintPart), accept);
  maint_wait_irq(400000, done);
  maint_expect_status(MaintIrqDone, MaintIrqErr, "clean of one dirty way");
  $display("perf: clean of one dirty way: %0d cycles", done - accept);
  found = u_cache_probe.dirty_lines(MaintPart);
  check(found.size() == 0, "the clean left no dirty line");
  check(u_cache_probe.owned_count(MaintPart) == one_way.size(), "the clean kept every line");
  maint_start(maint_word(MaintFlush, 1'b0, MaintPart), accept);
  maint_wait_irq(100000, done);
  maint_expect_status(MaintIrqDone, MaintIrqErr, "flush of one clean way");
  $display("perf: flush of %0d clean lines: %0d cycles (target 1200)", one_way.size(),
           done - accept);
  check(done - accept <= 1200, $sformatf(
        "flush of a partition without dirty lines in %0d cycles, within 1200", done - accept));
  check(u_cache_probe.owned_count(MaintPart) == 0, "the flush of clean lines left none");

  // Hit throughput of other partitions with and without a flush of two dirty ways
  maint_issue(hit_lines, hit_parts, hit_writes);
  maint_issue(two_ways, two_way_parts, two_way_writes);
  maint_perf_throughput(hit_lines);
  progress("maint_perf: done");
endtask

// Uniform random single-beat hits on a list of lines from one port while the flag is set
task automatic maint_hit_stream(int port, line_addr_t lines[$]);
  while (maint_running) begin
    logic [AddrWidth-1:0] address;
    address = maint_addr(lines[$urandom_range(lines.size()-1)]) +
        ($urandom_range(1) ? 40'h20 : 40'h0);
    void'(port_request(
        port,
        $urandom_range(
            1
        ),
        $urandom_range(
            255
        ),
        address,
        0,
        5,
        BurstIncr,
        0,
        1'b0,
        '0,
        '0,
        1'b0
    ));
    while (port_backlog[port] + port_reqs[port].size() > 8) @(posedge clk);
  end
  port_wait_idle(port);
endtask

task automatic maint_perf_throughput(line_addr_t lines[$]);
  int unsigned reads_before;
  longint lines_start;
  longint cycle_start;
  longint accept;
  longint done;
  real idle_rate;
  real flush_rate;
  real ratio;
  bit running;
  int window;
  if (!$value$plusargs("window=%d", window)) window = 3000;
  maint_running = 1'b1;
  reads_before  = dram_ar_total;
  fork
    maint_hit_stream(0, lines);
    maint_hit_stream(1, lines);
    maint_hit_stream(2, lines);
    maint_hit_stream(3, lines);
    begin
      repeat (300) @(posedge clk);
      lines_start = lines_done();
      cycle_start = cycle;
      repeat (window) @(posedge clk);
      idle_rate = real'(lines_done() - lines_start) / real'(cycle - cycle_start);
      maint_start(maint_word(MaintFlush, 1'b0, MaintPart), accept);
      repeat (200) @(posedge clk);
      lines_start = lines_done();
      cycle_start = cycle;
      repeat (window) @(posedge clk);
      flush_rate = real'(lines_done() - lines_start) / real'(cycle - cycle_start);
      running = irq !== 1'b1;
      maint_running = 1'b0;
    end
  join
  ratio = flush_rate / idle_rate;
  $display(
      "perf: hit throughput %0.3f lines per cycle alone, %0.3f during the flush, ratio %0.3f (target 0.75)",
      idle_rate, flush_rate, ratio);
  check(dram_ar_total == reads_before, $sformatf(
        "every access of the measurement hit, %0d DRAM reads", dram_ar_total - reads_before));
  check(running, "the flush ran for the whole measurement window");
  check(ratio >= 0.75, $sformatf("hit throughput ratio %0.3f during a flush, at least 0.75", ratio
        ));
  maint_wait_irq(400000, done);
  maint_expect_status(MaintIrqDone, MaintIrqErr, "flush under hit traffic");
endtask

// Target: other partitions' hit throughput during a flush of four dirty ways in every set, on
// several draws of the hit lines. Each draw has its own lines and its own random reads.

localparam int MaintShareLines = 2048;
localparam int MaintShareWindow = 3000;
localparam int MaintShareOutstanding = 48;
localparam int MaintShareTag = 400;
localparam int MaintShareLatency = 60;
localparam int MaintShareBDelay = 30;
localparam real MaintShareTarget = 0.75;

// Reads outstanding on the ports while the flag is set
bit maint_share_sampling = 1'b0;
longint maint_share_samples;
longint maint_share_outstanding;
int maint_share_peak[NumPorts];

always @(posedge clk) begin
  if (maint_share_sampling) begin
    int now[NumPorts];
    now[0] = g_port[0].u_master.rd_outstanding;
    now[1] = g_port[1].u_master.rd_outstanding;
    now[2] = g_port[2].u_master.rd_outstanding;
    now[3] = g_port[3].u_master.rd_outstanding;
    maint_share_samples++;
    for (int p = 0; p < NumPorts; p++) begin
      maint_share_outstanding += now[p];
      if (now[p] > maint_share_peak[p]) maint_share_peak[p] = now[p];
    end
  end
end

// Uniform random single-beat reads of a list of lines from one port while the flag is set
task automatic maint_read_stream(int port, line_addr_t lines[$]);
  while (maint_running) begin
    logic [AddrWidth-1:0] address;
    address = maint_addr(lines[$urandom_range(lines.size()-1)]) +
        ($urandom_range(1) ? 40'h20 : 40'h0);
    void'(port_request(port, 1'b0, $urandom_range(255), address, 0, 5, BurstIncr, MaintOther,
                       1'b0, '0, '0, 1'b0));
    while (port_backlog[port] + port_reqs[port].size() > 8) @(posedge clk);
  end
  port_wait_idle(port);
endtask

// Lines per cycle over a window of a given length
task automatic maint_share_rate(int cycles, output real rate);
  longint lines_start;
  longint cycle_start;
  lines_start = lines_done();
  cycle_start = cycle;
  repeat (cycles) @(posedge clk);
  rate = real'(lines_done() - lines_start) / real'(cycle - cycle_start);
endtask

// Rate from the command write to the status read that sees MAINT_DONE
task automatic maint_share_flush(output real rate, output longint span);
  logic [ApbDataWidth-1:0] status;
  longint accept;
  longint lines_start;
  longint lines_end;
  maint_share_samples = 0;
  maint_share_outstanding = 0;
  maint_share_peak = '{default: 0};
  maint_share_sampling = 1'b1;
  maint_start(maint_word(MaintFlush, 1'b0, MaintPart), accept);
  lines_start = lines_done();
  do begin
    reg_read(RegIrqStatus, status);
  end while (!status[2] && cycle - accept < 400000);
  lines_end = lines_done();
  maint_share_sampling = 1'b0;
  span = u_apb.last_complete_cycle - accept;
  rate = real'(lines_end - lines_start) / real'(span);
  check(status[2] && !status[3], $sformatf("flush under reads done without error, IRQ_STATUS %h",
                                          status));
  reg_write(RegIrqStatus, status & (MaintIrqDone | MaintIrqErr | MaintIrqWbErr));
endtask

// Invalidate the lines of a partition on a quiet cache
task automatic maint_share_clear(int part);
  longint accept;
  longint done;
  maint_start(maint_word(MaintInvalidate, 1'b0, part), accept);
  maint_wait_irq(100000, done);
  maint_expect_status(MaintIrqDone, MaintIrqErr, "invalidate of the previous hit lines");
  check(u_cache_probe.owned_count(part) == 0, $sformatf(
        "the invalidate left %0d lines of partition %0d", u_cache_probe.owned_count(part), part));
endtask

task automatic test_maint_hit_share();
  part_masks_t masks;
  line_addr_t dirty_set[$];
  int dirty_parts[$];
  bit dirty_writes[$];
  int draws;
  int below;
  real lowest;
  real total;
  if (!$value$plusargs("draws=%d", draws)) draws = 8;
  masks = '1;
  masks[0] = 16'hFFF0;
  masks[MaintPart] = 16'h000F;
  masks[MaintOther] = 16'hFFF0;
  masks[MaintEmpty] = '0;
  maint_begin(masks);
  masters_timing(0, 100, 0);
  memory_latency(MaintShareLatency, MaintShareLatency);
  maint_b_delay(MaintShareBDelay, MaintShareBDelay);
  for (int p = 0; p < NumPorts; p++) begin
    `LND_PORT(p, cfg_max_rd = MaintShareOutstanding)
  end
  for (int set = 0; set < SetsPerSlice; set++) begin
    maint_add_lines(dirty_set, dirty_parts, dirty_writes, set, 300, MaintPart | MaintStash, 4, 4);
  end
  $display(
      "perf: %0d sets, partition %0d in ways 0-3 with %0d dirty lines, %0d hit lines of partition %0d, %0d reads outstanding per port, memory latency %0d, B %0d cycles after the write data",
      NumSlices * SetsPerSlice, MaintPart, dirty_set.size(), MaintShareLines, MaintOther,
      MaintShareOutstanding, MaintShareLatency, MaintShareBDelay);
  below  = 0;
  lowest = 1.0;
  total  = 0.0;

  for (int draw = 0; draw < draws; draw++) begin
    line_addr_t hit_lines[$];
    int hit_parts[$];
    bit hit_writes[$];
    line_addr_t found[$];
    int places[$];
    int per_slice[NumSlices];
    int unsigned reads_before;
    longint draw_start;
    real before_rate;
    real flush_rate;
    real after_rate;
    real share;
    longint span;
    draw_start = cycle;

    // Drop the previous draw's hit lines, so that the partition holds only this draw's
    if (draw > 0) maint_share_clear(MaintOther);

    // Draw the hit lines, one in each of 2048 sets chosen at random
    for (int place = 0; place < NumSlices * SetsPerSlice; place++) places.push_back(place);
    places.shuffle();
    per_slice = '{default: 0};
    for (int index = 0; index < MaintShareLines; index++) begin
      int slice;
      int set;
      slice = places[index] / SetsPerSlice;
      set = places[index] % SetsPerSlice;
      per_slice[slice]++;
      hit_lines.push_back(line_of(line_address(slice, set, MaintShareTag + draw)));
      hit_parts.push_back(MaintOther | MaintStash);
      hit_writes.push_back(1'b1);
    end

    // Fill four dirty ways of every set, then the hit lines
    maint_issue(dirty_set, dirty_parts, dirty_writes);
    found = u_cache_probe.dirty_lines(MaintPart);
    check(found.size() == dirty_set.size(), $sformatf(
          "draw %0d: all %0d lines of the flushed partition dirty, %0d are", draw, dirty_set.size(),
          found.size()));
    maint_issue(hit_lines, hit_parts, hit_writes);
    check(u_cache_probe.owned_count(MaintOther) == MaintShareLines, $sformatf(
          "draw %0d: partition %0d owns its %0d hit lines and no other, %0d", draw, MaintOther,
          MaintShareLines, u_cache_probe.owned_count(MaintOther)));
    $display("perf: draw %0d: %0d hit lines, %0d %0d %0d %0d by slice", draw, hit_lines.size(),
             per_slice[0], per_slice[1], per_slice[2], per_slice[3]);

    // Measure before, during and after the flush
    reads_before  = dram_ar_total;
    maint_running = 1'b1;
    fork
      maint_read_stream(0, hit_lines);
      maint_read_stream(1, hit_lines);
      maint_read_stream(2, hit_lines);
      maint_read_stream(3, hit_lines);
      begin
        repeat (300) @(posedge clk);
        maint_share_rate(MaintShareWindow, before_rate);
        maint_share_flush(flush_rate, span);
        maint_share_rate(MaintShareWindow, after_rate);
        maint_running = 1'b0;
      end
    join
    share = flush_rate / ((before_rate + after_rate) / 2.0);
    $display(
        "perf: draw %0d: %0.3f lines per cycle before, %0.3f after, %0.3f during the flush of %0d cycles, share %0.4f (target %0.2f)",
        draw, before_rate, after_rate, flush_rate, span, share, MaintShareTarget);
    $display(
        "perf: draw %0d: %0.1f reads outstanding per port on average during the flush, at most %0d %0d %0d %0d",
        draw, real'(maint_share_outstanding) / real'(NumPorts * maint_share_samples),
        maint_share_peak[0], maint_share_peak[1], maint_share_peak[2], maint_share_peak[3]);
    check(dram_ar_total == reads_before, $sformatf(
          "draw %0d: every read hit, %0d DRAM reads", draw, dram_ar_total - reads_before));
    for (int p = 0; p < NumPorts; p++) begin
      check(maint_share_peak[p] == MaintShareOutstanding, $sformatf(
            "draw %0d: port %0d reached %0d reads outstanding during the flush, at most %0d", draw,
            p, MaintShareOutstanding, maint_share_peak[p]));
    end
    check(u_cache_probe.owned_count(MaintPart) == 0, $sformatf(
          "draw %0d: the flush left no line of the partition", draw));
    check(share >= MaintShareTarget, $sformatf(
          "draw %0d: hit share %0.4f during a flush, at least %0.2f", draw, share,
          MaintShareTarget));
    if (share < MaintShareTarget) below++;
    if (share < lowest) lowest = share;
    total += share;
    progress($sformatf("maint_hit_share: draw %0d took %0d cycles", draw, cycle - draw_start));
  end
  $display("perf: %0d draws, lowest share %0.4f, mean %0.4f, %0d below %0.2f", draws, lowest,
           total / real'(draws), below, MaintShareTarget);
  progress("maint_hit_share: done");
endtask

// Test dispatch; found is set if the name is one of these tests
task automatic run_maint_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "maint_ops": test_maint_ops();
    "maint_traffic": test_maint_traffic();
    "maint_shrink": test_maint_shrink();
    "maint_reclaim": test_maint_reclaim();
    "maint_busy": test_maint_busy();
    "maint_evict_race": test_maint_evict_race();
    "maint_install_gap": test_maint_install_gap();
    "maint_wb_error": test_maint_wb_error();
    "maint_reset": test_maint_reset();
    "maint_perf": test_maint_perf();
    "maint_hit_share": test_maint_hit_share();
    default: run_walk_test(name, found);
  endcase
endtask
