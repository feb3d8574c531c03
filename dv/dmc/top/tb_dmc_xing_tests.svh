// Crossing tests of the DRAM controller testbench

// Crossing FIFO depths and pointer widths
localparam int XingArDepth = 8;
localparam int XingWrDepth = 4;
localparam int XingRdDepth = 4;
localparam int XingBDepth = 8;
localparam int XingArPtrWidth = $clog2(XingArDepth) + 1;
localparam int XingWrPtrWidth = $clog2(XingWrDepth) + 1;
localparam int XingRdPtrWidth = $clog2(XingRdDepth) + 1;
localparam int XingBPtrWidth = $clog2(XingBDepth) + 1;

localparam int XingKinds = 4;
localparam int XingKindAr = 0;
localparam int XingKindWr = 1;
localparam int XingKindRd = 2;
localparam int XingKindB = 3;
localparam string XingKindName[XingKinds] = '{"AR", "write packet", "R line", "B"};
localparam int XingEdgeLimit = 6;
localparam int XingRounds = 3;

// Early resolution of a pointer synchronizer
// From the fall of the writer's reset until the reader has closed, the reader's copy of the write
// pointer is forced to the writer's own pointer as a flop on the reader's clock would pass it.
// The reader then sees the cleared pointer from the first edge after the fall, while the reset
// state reaches it only at the second or third.
bit xing_early_on = 0;
int xing_windows[XingKinds];
int xing_shown[XingKinds];
int xing_edges[XingKinds];
int xing_taken[XingKinds];
int xing_stale[XingKinds];

function automatic int gray_count(logic [7:0] gray);
  logic [7:0] value;
  value = gray;
  for (int shift = 1; shift < 8; shift = shift * 2) value = value ^ (value >> shift);
  return int'(value);
endfunction

// Entries between the reader's pointer and the writer's last pointer
function automatic int xing_fill(logic [7:0] wr_gray, logic [7:0] rd_gray, int width);
  return (gray_count(wr_gray) - gray_count(rd_gray)) & ((1 << width) - 1);
endfunction

function automatic void xing_clear();
  for (int kind = 0; kind < XingKinds; kind++) begin
    xing_windows[kind] = 0;
    xing_shown[kind]   = 0;
    xing_edges[kind]   = 0;
    xing_taken[kind]   = 0;
    xing_stale[kind]   = 0;
  end
endfunction

// Record one forced window of one FIFO
function automatic void xing_window(int kind, int port, int channel, int edges, bit shown,
                                    int stored, int taken);
  string place;
  place = $sformatf("port %0d", port);
  if (kind == XingKindAr) place = $sformatf("port %0d channel %0d", port, channel);
  xing_windows[kind]++;
  if (shown && edges > 0) xing_shown[kind]++;
  xing_edges[kind] += edges;
  xing_taken[kind] += taken;
  if (taken > stored) begin
    xing_stale[kind]++;
    note($sformatf(
         "%s %s FIFO took %0d entries in %0d reader edges after the writer's reset, %0d had been written",
         place,
         XingKindName[kind],
         taken,
         edges,
         stored
         ));
  end
endfunction

function automatic int xing_expected(int kind);
  return kind == XingKindAr ? NumPorts * NumChannels : NumPorts;
endfunction

function automatic void xing_round_check(string what, int first_kind, int last_kind);
  for (int kind = first_kind; kind <= last_kind; kind++) begin
    check(xing_windows[kind] == xing_expected(kind) && xing_shown[kind] == xing_expected(kind),
          $sformatf(
          "%s: the early write pointer reached the reader of each of the %0d %s FIFOs (%0d windows, %0d shown, %0d reader edges, %0d entries taken)",
          what,
          xing_expected(
              kind
          ),
          XingKindName[kind],
          xing_windows[kind],
          xing_shown[kind],
          xing_edges[kind],
          xing_taken[kind]
          ));
    check(xing_stale[kind] == 0, $sformatf(
          "%s: no %s FIFO took an entry that was not written before the reset (%0d did)",
          what,
          XingKindName[kind],
          xing_stale[kind]
          ));
  end
endfunction

// Forced window of one FIFO at each fall of its writer's reset
// The reader's pointer and the writer's last pointer before the reset give the entries that the
// reader may still take. The forced value changes by nonblocking assignment at the reader's edges,
// so the reader's valid moves only at its own clock edge, as the FIFO checker requires.
`define DMC_XING_EARLY(fifo, reset, width, kind, port, channel) \
  logic [7:0] last_wr = '0; \
  logic [7:0] early = '0; \
  always @(fifo.wr_gray_q) if (fifo.wr_rst_n) last_wr = 8'(fifo.wr_gray_q); \
  initial begin \
    int stored; \
    int taken; \
    int edges; \
    bit shown; \
    forever begin \
      @(negedge reset); \
      if (!xing_early_on) continue; \
      #1; \
      stored = xing_fill(last_wr, 8'(fifo.rd_gray_q), width); \
      taken = 0; \
      edges = 0; \
      shown = 1; \
      early = 8'(fifo.u_wr_gray_sync.out_sync); \
      force fifo.u_wr_gray_sync.out_sync = early[width-1:0]; \
      while (edges < XingEdgeLimit) begin \
        @(posedge fifo.rd_clk); \
        if (!(fifo.rd_open && fifo.rd_rst_n)) break; \
        if (8'(fifo.u_wr_gray_sync.out_sync) != early) shown = 0; \
        if (fifo.rd_valid && fifo.rd_ready) taken++; \
        edges++; \
        early <= 8'(fifo.wr_gray_q); \
      end \
      release fifo.u_wr_gray_sync.out_sync; \
      xing_window(kind, port, channel, edges, shown, stored, taken); \
    end \
  end

// Force each crossing FIFO whose writer a reset alone clears
for (genvar port = 0; port < NumPorts; port++) begin : g_xing_ar
  for (genvar channel = 0; channel < NumChannels; channel++) begin : g_channel
    `DMC_XING_EARLY(u_dut.g_port[port].g_ar[channel].u_ar_fifo, aresetn, XingArPtrWidth,
                    XingKindAr, port, channel)
  end
end

for (genvar port = 0; port < NumPorts; port++) begin : g_xing_wr
  `DMC_XING_EARLY(u_dut.g_port[port].u_wr_fifo, aresetn, XingWrPtrWidth, XingKindWr, port, 0)
end

for (genvar port = 0; port < NumPorts; port++) begin : g_xing_rd
  `DMC_XING_EARLY(u_dut.g_port[port].u_rd_fifo, core_rst_n, XingRdPtrWidth, XingKindRd, port, 0)
end

for (genvar port = 0; port < NumPorts; port++) begin : g_xing_b
  `DMC_XING_EARLY(u_dut.g_port[port].u_b_fifo, core_rst_n, XingBPtrWidth, XingKindB, port, 0)
end

// DRAM line watched from its newest write on
bit watch_on = 0;
logic [AddrWidth-1:0] watch_addr;
logic [511:0] watch_value;
logic [511:0] watch_last;
bit watch_landed = 0;
int watch_changes = 0;

function automatic logic [511:0] dram_line(logic [AddrWidth-1:0] addr);
  lnd_dmc_ref_model_pkg::dram_loc_t loc;
  loc = lnd_dmc_ref_model_pkg::locate(ref_line_t'(addr >> 6), 1'b0);
  if (loc.channel == 0) return g_chan[0].u_dram.peek_line(loc.bank, loc.row, loc.col);
  return g_chan[1].u_dram.peek_line(loc.bank, loc.row, loc.col);
endfunction

function automatic void watch_line(logic [AddrWidth-1:0] addr, logic [511:0] value);
  watch_addr = addr;
  watch_value = value;
  watch_last = dram_line(addr);
  watch_landed = watch_last == value;
  watch_changes = 0;
  watch_on = 1;
endfunction

// Count changes of the line once its newest value has landed
initial begin
  forever begin
    logic [511:0] value;
    @(negedge core_clk);
    if (!watch_on) continue;
    value = dram_line(watch_addr);
    if (value != watch_last) begin
      if (watch_landed) watch_changes++;
      watch_last = value;
      if (value == watch_value) watch_landed = 1;
    end
  end
end

function automatic string line_name(logic [511:0] value, logic [511:0] older,
                                    logic [511:0] middle, logic [511:0] newest);
  if (value == newest) return "the newest value";
  if (value == middle) return "the value before the newest";
  if (value == older) return "the oldest value, written by port 0";
  return "none of the values written";
endfunction

// One aresetn under traffic after port 0 has filled its write FIFO with one line
// Port 0 writes the line at least as many times as the FIFO is deep, so every entry of its
// storage holds the oldest value. Ports 1 and 2 then write newer values, and port 0 only reads
// until the reset.
task automatic split_aclk_round(input int round);
  string what;
  logic [AddrWidth-1:0] addr;
  logic [511:0] older;
  logic [511:0] middle;
  logic [511:0] newest;
  logic [511:0] back;
  logic [1:0] resp;
  int okay;
  int copies;
  int period;
  int assert_offset;
  int release_offset;
  int errors_before;
  what = $sformatf("aresetn round %0d", round);
  errors_before = monitor_errors();
  addr = low_addr(place_addr(round % NumChannels, (3 * round + 1) % 8, 600 + round, 5 + round));
  older = random_line();
  middle = random_line();
  newest = random_line();
  copies = XingWrDepth + $urandom_range(XingWrDepth - 1);

  // Write the line from port 0, then from ports 1 and 2
  okay = 0;
  for (int copy = 0; copy < copies; copy++) begin
    write_wait(0, 6'(16 + copy), addr, older, '1, resp);
    if (resp == RespOkay) okay++;
  end
  write_wait(1, 6'h21, addr, middle, '1, resp);
  if (resp == RespOkay) okay++;
  write_wait(2, 6'h22, addr, newest, '1, resp);
  if (resp == RespOkay) okay++;
  check(okay == copies + 2, $sformatf(
        "%s: %0d writes of line %h by port 0, then one by port 1 and one by port 2, answered OKAY (%0d)",
        what,
        copies,
        addr,
        okay
        ));
  watch_line(addr, newest);

  // Traffic elsewhere, port 0 reading only
  for (int port = 0; port < NumPorts; port++) set_rready(port, round % 2 == 0 ? 100 : 60);
  keep_running = 1;
  for (int port = 0; port < NumPorts; port++) begin
    fork
      automatic int busy_port = port;
      keep_port_busy(busy_port, 24, low_addr(line_addr(1, 0)), 4096, busy_port == 0 ? 0 : 40);
    join_none
  end
  repeat (300 + $urandom_range(300)) @(posedge aclk);

  // Reset the aclk side between core_clk edges
  @(posedge core_clk);
  period = 2 * u_phy.half_period;
  assert_offset = 3 + $urandom_range(period - 7);
  #(assert_offset);
  xing_clear();
  aresetn = 1'b0;
  note($sformatf("%s: aresetn falls at %0t, %0d after a core_clk edge", what, $time, assert_offset
       ));
  repeat (3 + $urandom_range(5)) @(posedge aclk);
  @(posedge core_clk);
  release_offset = 3 + $urandom_range(period - 7);
  #(release_offset);
  aresetn = 1'b1;
  note($sformatf(
       "%s: aresetn rises at %0t, %0d after a core_clk edge", what, $time, release_offset));
  repeat (400) @(posedge aclk);
  keep_running = 0;
  wait fork;
  settle_check(what, 30000);
  for (int port = 0; port < NumPorts; port++) set_rready(port, 100);

  // Read the line back and check the DRAM kept it
  read_wait(3, 6'h23, addr, back, resp);
  check(resp == RespOkay && back == newest, $sformatf(
        "%s: port 3 reads the newest value of line %h after the reset (resp %0d, %s)",
        what,
        addr,
        resp,
        line_name(
            back, older, middle, newest
        )
        ));
  check(watch_landed && watch_changes == 0, $sformatf(
        "%s: the DRAM line holds the newest value from its write to the end of the round (%0d changes after it, now %s)",
        what,
        watch_changes,
        line_name(
            watch_last, older, middle, newest
        )
        ));
  watch_on = 0;
  check(monitor_errors() == errors_before, $sformatf(
        "%s: no protocol or data error at the ports (%0d new)",
        what,
        monitor_errors() - errors_before
        ));
  xing_round_check(what, XingKindAr, XingKindWr);
endtask

// One core_rst_n under traffic, while reads return and writes wait for their B
task automatic split_core_round(input int round);
  string what;
  int errors_before;
  what = $sformatf("core_rst_n round %0d", round);
  errors_before = monitor_errors();
  xing_clear();
  core_reset_round(what, 300 + $urandom_range(600), 3 + $urandom_range(AclkPeriod - 7),
                   3 + $urandom_range(AclkPeriod - 7), 40 + $urandom_range(60), 24,
                   round % 2 == 0 ? 100 : 50, 1);
  check(monitor_errors() == errors_before, $sformatf(
        "%s: no stale R line, second B or other error at the ports (%0d new)",
        what,
        monitor_errors() - errors_before
        ));
  xing_round_check(what, XingKindRd, XingKindB);
endtask

// Each reset alone with the pointer synchronizers of its crossing FIFOs resolving early
task automatic test_reset_split_resolve();
  power_on();
  init_low_window("boot");
  low_window_monitors();
  set_outstanding(16);
  note("crossing FIFO pointers resolve each reset early, the register handshake is not forced");
  xing_early_on = 1;
  for (int round = 0; round < XingRounds; round++) begin
    split_aclk_round(round);
    split_core_round(round);
  end
  xing_early_on = 0;
  set_outstanding(64);
  port_channel_check("after the split rounds", 0);
endtask

// Tests of this file; returns 0 for a name it does not hold
function automatic bit xing_test_known(string name);
  return name inside {"reset_split_resolve"};
endfunction

task automatic run_xing_test(input string name);
  case (name)
    default: test_reset_split_resolve();
  endcase
endtask
