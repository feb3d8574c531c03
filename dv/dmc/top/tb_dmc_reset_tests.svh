// Reset tests of the DRAM controller testbench

localparam int AclkPeriod = 2 * AclkHalf;
localparam int EdgeReportLimit = 12;

// Output edge checks
// Each output is sampled just after a rising edge of its own clock, twice inside the cycle and
// just before the next edge. A change between two samples of one cycle is a change away from the
// clock edge, allowed only at the fall of the domain's own reset.
bit edge_check = 0;
longint aresetn_fall_time = -1;
longint core_rst_fall_time = -1;
int aclk_side_off_edge = 0;
int core_side_off_edge = 0;

typedef struct packed {
  logic [NumPorts-1:0] awready;
  logic [NumPorts-1:0] wready;
  logic [NumPorts-1:0] arready;
  logic [NumPorts-1:0] bvalid;
  logic [NumPorts-1:0] rvalid;
  logic pready;
  logic pslverr;
  logic irq;
} aclk_outputs_t;

typedef struct packed {
  logic [NumChannels-1:0] reset_n;
  logic [NumChannels-1:0][NumPhases-1:0] cke;
  logic [NumChannels-1:0][NumPhases-1:0] cs;
  logic [NumChannels-1:0][NumPhases-1:0][CaWidth-1:0] address;
  logic [NumChannels-1:0] wrdata_en;
  logic [NumChannels-1:0][DfiDataWidth-1:0] wrdata;
  logic [NumChannels-1:0][DfiMaskWidth-1:0] wrdata_mask;
  logic [NumChannels-1:0] rddata_en;
  logic [NumChannels-1:0] init_start;
  logic [NumChannels-1:0][DfiFreqWidth-1:0] frequency;
  logic [NumChannels-1:0] phyupd_ack;
  logic [NumChannels-1:0] ctrlupd_req;
} dfi_outputs_t;

always @(negedge aresetn) aresetn_fall_time = $time;
always @(negedge core_rst_n) core_rst_fall_time = $time;

function automatic aclk_outputs_t aclk_outputs();
  aclk_outputs_t value;
  value.awready = s_axi_awready;
  value.wready = s_axi_wready;
  value.arready = s_axi_arready;
  value.bvalid = s_axi_bvalid;
  value.rvalid = s_axi_rvalid;
  value.pready = pready;
  value.pslverr = pslverr;
  value.irq = irq;
  return value;
endfunction

function automatic dfi_outputs_t dfi_outputs();
  dfi_outputs_t value;
  value.reset_n = dfi_reset_n;
  value.cke = dfi_cke;
  value.cs = dfi_cs;
  value.address = dfi_address;
  value.wrdata_en = dfi_wrdata_en;
  value.wrdata = dfi_wrdata;
  value.wrdata_mask = dfi_wrdata_mask;
  value.rddata_en = dfi_rddata_en;
  value.init_start = dfi_init_start;
  value.frequency = dfi_frequency;
  value.phyupd_ack = dfi_phyupd_ack;
  value.ctrlupd_req = dfi_ctrlupd_req;
  return value;
endfunction

function automatic string aclk_changes(aclk_outputs_t earlier, aclk_outputs_t later);
  string text;
  text = "";
  if (earlier.awready !== later.awready)
    text = {text, $sformatf(" s_axi_awready %b->%b", earlier.awready, later.awready)};
  if (earlier.wready !== later.wready)
    text = {text, $sformatf(" s_axi_wready %b->%b", earlier.wready, later.wready)};
  if (earlier.arready !== later.arready)
    text = {text, $sformatf(" s_axi_arready %b->%b", earlier.arready, later.arready)};
  if (earlier.bvalid !== later.bvalid)
    text = {text, $sformatf(" s_axi_bvalid %b->%b", earlier.bvalid, later.bvalid)};
  if (earlier.rvalid !== later.rvalid)
    text = {text, $sformatf(" s_axi_rvalid %b->%b", earlier.rvalid, later.rvalid)};
  if (earlier.pready !== later.pready)
    text = {text, $sformatf(" pready %b->%b", earlier.pready, later.pready)};
  if (earlier.pslverr !== later.pslverr)
    text = {text, $sformatf(" pslverr %b->%b", earlier.pslverr, later.pslverr)};
  if (earlier.irq !== later.irq) text = {text, $sformatf(" irq %b->%b", earlier.irq, later.irq)};
  return text;
endfunction

function automatic string dfi_changes(dfi_outputs_t earlier, dfi_outputs_t later);
  string text;
  text = "";
  if (earlier.reset_n !== later.reset_n) text = {text, " dfi_reset_n"};
  if (earlier.cke !== later.cke) text = {text, " dfi_cke"};
  if (earlier.cs !== later.cs) text = {text, " dfi_cs"};
  if (earlier.address !== later.address) text = {text, " dfi_address"};
  if (earlier.wrdata_en !== later.wrdata_en) text = {text, " dfi_wrdata_en"};
  if (earlier.wrdata !== later.wrdata) text = {text, " dfi_wrdata"};
  if (earlier.wrdata_mask !== later.wrdata_mask) text = {text, " dfi_wrdata_mask"};
  if (earlier.rddata_en !== later.rddata_en) text = {text, " dfi_rddata_en"};
  if (earlier.init_start !== later.init_start) text = {text, " dfi_init_start"};
  if (earlier.frequency !== later.frequency) text = {text, " dfi_frequency"};
  if (earlier.phyupd_ack !== later.phyupd_ack) text = {text, " dfi_phyupd_ack"};
  if (earlier.ctrlupd_req !== later.ctrlupd_req) text = {text, " dfi_ctrlupd_req"};
  return text;
endfunction

// Sample the aclk outputs four times a cycle
initial begin
  forever begin
    aclk_outputs_t first;
    aclk_outputs_t later;
    longint edge_time;
    longint first_time;
    int point_delay[3];
    @(posedge aclk);
    edge_time = $time;
    #1;
    first = aclk_outputs();
    first_time = $time;
    point_delay = '{AclkPeriod / 3 - 1, AclkPeriod / 3, AclkPeriod - 1 - 2 * (AclkPeriod / 3)};
    foreach (point_delay[point]) begin
      #(point_delay[point]);
      later = aclk_outputs();
      if (edge_check && later !== first && aresetn_fall_time <= edge_time) begin
        aclk_side_off_edge++;
        if (aclk_side_off_edge <= EdgeReportLimit) begin
          $error("tb_dmc: aclk output changed between %0t and %0t, away from an aclk edge:%s",
                 first_time, $time, aclk_changes(first, later));
        end
      end
      first = later;
      first_time = $time;
    end
  end
end

// Sample the DFI outputs four times a core_clk cycle
initial begin
  forever begin
    dfi_outputs_t first;
    dfi_outputs_t later;
    longint edge_time;
    longint first_time;
    int period;
    int point_delay[3];
    @(posedge core_clk);
    edge_time = $time;
    period = 2 * u_phy.half_period;
    #1;
    first = dfi_outputs();
    first_time = $time;
    point_delay = '{period / 3 - 1, period / 3, period - 1 - 2 * (period / 3)};
    foreach (point_delay[point]) begin
      #(point_delay[point]);
      later = dfi_outputs();
      if (edge_check && later !== first && core_rst_fall_time <= edge_time) begin
        core_side_off_edge++;
        if (core_side_off_edge <= EdgeReportLimit) begin
          $error("tb_dmc: DFI output changed between %0t and %0t, away from a core_clk edge:%s",
                 first_time, $time, dfi_changes(first, later));
        end
      end
      first = later;
      first_time = $time;
    end
  end
end

// APB phases as the controller samples them, in aclk cycles
longint apb_setup_cycle = -1;
longint apb_done_cycle = -1;

always @(posedge aclk) begin
  if (psel && !penable) apb_setup_cycle <= aclk_cycle;
  if (psel && penable && pready) apb_done_cycle <= aclk_cycle;
end

// Initialization with the DRAM window at base 0
// CONFIG resets to zero with core_rst_n. A window at its reset value decodes a burst the ports
// take between a core_clk reset and the new CONFIG as it is decoded after it.
localparam logic [8:0] LowWindowField = 9'h000;

function automatic logic [AddrWidth-1:0] low_addr(logic [AddrWidth-1:0] addr);
  return addr - WindowBase;
endfunction

task automatic init_low_window(input string what);
  bit seen;
  for (int set = 0; set < NumSets; set++) program_set(set);
  reg_write(RegConfig, {18'b0, all_bank_refresh, 1'b0, 3'b0, LowWindowField});
  reg_write(RegWrMarks, {6'b0, 10'(cfg_batch_budget), 2'b0, 6'(cfg_wr_low), 2'b0, 6'(cfg_wr_high)});
  reg_write(RegSchedLimits, 32'(cfg_age_limit));
  reg_write(RegPageIdle, 32'(cfg_page_idle));
  reg_write(RegPowerIdle, {16'(cfg_sr_idle), 16'(cfg_pd_idle)});
  reg_write(RegZqInterval, 32'(cfg_zq_interval));
  reg_write(RegMr4Interval, 32'(cfg_mr4_interval));
  reg_write(RegCtrlupdInterval, 32'(cfg_ctrlupd_interval));
  reg_write(RegInitWait, {16'd1, 16'd1});
  reg_write(RegPhyLimits, 32'(cfg_init_response));
  reg_write(RegIrqEnable, 32'h7F);
  reg_write(RegSwitch, 32'(boot_set));
  reg_write(RegCtrl, 32'h1);
  wait_irq(IrqInitDone, 40000, seen);
  check(seen, $sformatf("%s: initialization with the window at base 0 done", what));
  active_set = boot_set;
endtask

function automatic void low_window_monitors();
  for (int port = 0; port < NumPorts; port++) `DMC_MON(port, window_base = LowWindowField)
endfunction

// Random line traffic that keeps each port busy until keep_running falls
bit keep_running = 0;

task automatic keep_port_busy(input int port, input int depth, input logic [AddrWidth-1:0] base,
                              input int lines, input int write_pct);
  while (keep_running) begin
    if (live_bursts(port) < depth) begin
      logic [AddrWidth-1:0] addr;
      logic [IdWidth-1:0] id;
      logic [63:0] strb;
      addr = base + AddrWidth'($urandom_range(lines - 1)) * LineBytes;
      id   = IdWidth'($urandom_range(15));
      strb = $urandom_range(3) == 0 ? {$urandom(), $urandom()} : '1;
      if ($urandom_range(99) < write_pct) void'(start_write(port, id, addr, random_line(), strb));
      else void'(start_read(port, id, addr));
    end else begin
      @(posedge aclk);
    end
  end
endtask

task automatic start_busy_ports(input int depth, input logic [AddrWidth-1:0] base, input int lines,
                                input int write_pct);
  keep_running = 1;
  for (int port = 0; port < NumPorts; port++) begin
    fork
      automatic int busy_port = port;
      keep_port_busy(busy_port, depth, base, lines, write_pct);
    join_none
  end
endtask

function automatic void set_outstanding(int reads);
  for (int port = 0; port < NumPorts; port++) begin
    `DMC_BFM(port, cfg_max_rd = reads)
    `DMC_BFM(port, cfg_max_wr = 16)
  end
endfunction

function automatic void set_slverr_before(longint limit);
  for (int port = 0; port < NumPorts; port++) `DMC_MON(port, slverr_before = limit)
endfunction

// Bursts accepted at the pins and not yet answered, per port
function automatic string open_counts();
  string text;
  text = "";
  for (int port = 0; port < NumPorts; port++) begin
    int count;
    `DMC_MON_GET(port, count, outstanding())
    text = {text, $sformatf(" %0d", count)};
  end
  return text;
endfunction

function automatic int monitor_errors();
  return g_port[0].u_monitor.errors + g_port[1].u_monitor.errors + g_port[2].u_monitor.errors +
      g_port[3].u_monitor.errors + g_port[0].u_bfm.errors + g_port[1].u_bfm.errors +
      g_port[2].u_bfm.errors + g_port[3].u_bfm.errors + model.errors;
endfunction

// Wait until every burst is answered, then check that the monitors hold nothing open
task automatic settle_check(input string what, input int limit);
  bit idle;
  int open;
  drain(limit, idle);
  repeat (4) @(posedge aclk);
  open = 0;
  for (int port = 0; port < NumPorts; port++) begin
    int count;
    `DMC_MON_GET(port, count, outstanding())
    open += count;
  end
  check(idle && open == 0, $sformatf(
        "%s: every burst answered within %0d aclk cycles (still live%s, open at the pins%s)",
        what,
        limit,
        live_counts(),
        open_counts()
        ));
endtask

function automatic string live_counts();
  string text;
  text = "";
  for (int port = 0; port < NumPorts; port++) text = {text, $sformatf(" %0d", live_bursts(port))};
  return text;
endfunction

// Each port writes a fresh line of each channel and reads it back, then reads the line of the
// next port
task automatic port_channel_check(input string what, input int round);
  logic [511:0] lines[NumPorts][NumChannels];
  logic [AddrWidth-1:0] addrs[NumPorts][NumChannels];
  for (int port = 0; port < NumPorts; port++) begin
    for (int channel = 0; channel < NumChannels; channel++) begin
      addrs[port][channel] = low_addr(place_addr(channel, port, 300 + round, 4 * channel + port));
      lines[port][channel] = random_line();
    end
  end
  for (int port = 0; port < NumPorts; port++) begin
    fork
      automatic int own = port;
      for (int channel = 0; channel < NumChannels; channel++) begin
        logic [511:0] back;
        logic [  1:0] resp;
        write_wait(own, 6'(32 + own), addrs[own][channel], lines[own][channel], '1, resp);
        check(resp == RespOkay, $sformatf(
              "%s: port %0d write to channel %0d answered OKAY (%0d)", what, own, channel, resp));
        read_wait(own, 6'(40 + own), addrs[own][channel], back, resp);
        check(resp == RespOkay && back == lines[own][channel], $sformatf(
              "%s: port %0d read of channel %0d returns its own line (resp %0d)",
              what,
              own,
              channel,
              resp
              ));
      end
    join_none
  end
  wait fork;
  for (int port = 0; port < NumPorts; port++) begin
    fork
      automatic int own = port;
      for (int channel = 0; channel < NumChannels; channel++) begin
        logic [511:0] back;
        logic [1:0] resp;
        int writer;
        writer = (own + 1) % NumPorts;
        read_wait(own, 6'(48 + own), addrs[writer][channel], back, resp);
        check(resp == RespOkay && back == lines[writer][channel], $sformatf(
              "%s: port %0d reads the line port %0d wrote to channel %0d (resp %0d)",
              what,
              own,
              writer,
              channel,
              resp
              ));
      end
    join_none
  end
  wait fork;
endtask

// Stop flag of the register poll in core_reset_round. It is kept at module level because the
// model built by Verilator copies a task's local that a forked process only reads, and the
// poll would then never see the task clear it.
bit poll_running = 0;

// One core_clk reset under traffic, then a new initialization
// The reset falls assert_offset and rises release_offset time units after an aclk rising edge.
// Every burst whose address handshake came before the fall may be answered SLVERR.
task automatic core_reset_round(input string what, input int traffic_cycles,
                                input int assert_offset, input int release_offset, input int hold,
                                input int depth, input int rready_pct, input bit poll_apb);
  int apb_errors;
  int apb_reads;
  bit poll_done;
  for (int port = 0; port < NumPorts; port++) set_rready(port, rready_pct);
  start_busy_ports(depth, low_addr(line_addr(1, 0)), 4096, 40);
  repeat (traffic_cycles) @(posedge aclk);

  // Keep a register read open across the reset
  apb_errors = 0;
  apb_reads = 0;
  poll_running = poll_apb;
  poll_done = !poll_apb;
  if (poll_apb) begin
    fork
      begin
        while (poll_running) begin
          logic [31:0] value;
          logic slverr;
          reg_read_status(RegStatus, value, slverr);
          apb_reads++;
          if (slverr) apb_errors++;
        end
        poll_done = 1;
      end
    join_none
  end

  @(posedge aclk);
  #(assert_offset);
  set_slverr_before($time);
  keep_running = 0;
  core_rst_n   = 1'b0;
  model.core_reset();

  // The ports close at the second or third aclk edge after the fall, so a burst taken up to
  // the third edge may have crossed and may be answered SLVERR
  fork
    begin
      repeat (3) @(posedge aclk);
      set_slverr_before($time + 1);
    end
  join_none
  note($sformatf(
       "%s: core_rst_n falls at %0t, %0d after an aclk edge, open at the pins%s",
       what,
       $time,
       assert_offset,
       open_counts()
       ));
  repeat (hold) @(posedge aclk);
  #(release_offset);
  core_rst_n   = 1'b1;
  poll_running = 0;
  note($sformatf("%s: core_rst_n rises at %0t, %0d after an aclk edge", what, $time,
                 release_offset));

  // Wait for the register poll only: the traffic processes may wait on bursts that finish only
  // after the initialization below
  wait (poll_done);
  if (poll_apb) begin
    note(
        $sformatf(
        "%s: %0d register reads across the reset, %0d answered PSLVERR", what, apb_reads, apb_errors
        ));
  end

  // Program the sets and CONFIG again, as the reset cleared them
  repeat (20) @(posedge core_clk);
  init_low_window(what);
  settle_check(what, 30000);
  set_slverr_before(-1);
  for (int port = 0; port < NumPorts; port++) set_rready(port, 100);
endtask

// core_rst_n alone while reads wait in the ports and writes in their packets
task automatic test_reset_core_queued();
  int errors_before;
  power_on();
  init_low_window("boot");
  low_window_monitors();
  for (int round = 0; round < 3; round++) begin
    string what;
    what = $sformatf("round %0d", round);
    errors_before = monitor_errors();
    set_outstanding(round == 2 ? 48 : 16);
    core_reset_round(what, 1500, 411 + 587 * round, 1303 + 401 * round, 200, round == 2 ? 56 : 24,
                     round == 0 ? 100 : 50, 0);
    port_channel_check(what, round);
    check(monitor_errors() == errors_before, $sformatf(
          "%s: no protocol or data error at the ports (%0d new)",
          what,
          monitor_errors() - errors_before
          ));
  end
  set_outstanding(64);
endtask

// APB access in each of the first cycles after aresetn
// Each round holds aresetn low 3 to 8 cycles and starts one access so that its setup phase is
// the given number of cycles after the release, a write of a register or a read of the value
// written in the round earlier.
task automatic test_reset_apb_early();
  logic [ApbAddrWidth-1:0] regs[4];
  logic [31:0] field_mask[4];
  logic [31:0] held[4];
  logic [31:0] value;
  logic [31:0] rdata;
  logic slverr;
  power_on();
  init_low_window("boot");
  low_window_monitors();
  regs = '{RegPageIdle, RegSchedLimits, RegWrMarks, RegMr4Limit};
  field_mask = '{32'h0000_03FF, 32'h0000_03FF, 32'h03FF_0000, 32'h0000_0007};
  held[0] = 32'(cfg_page_idle);
  held[1] = 32'(cfg_age_limit);
  held[2] = {6'b0, 10'(cfg_batch_budget), 2'b0, 6'(cfg_wr_low), 2'b0, 6'(cfg_wr_high)};
  held[3] = 32'd6;
  for (int index = 0; index < 4; index++) begin
    reg_read(regs[index], value);
    check(value == held[index], $sformatf(
          "register %h reads %h before the resets", regs[index], value));
  end

  for (int offset = 0; offset <= 10; offset++) begin
    for (int kind = 0; kind < 2; kind++) begin
      int index;
      int hold;
      bit write;
      logic [31:0] wdata;
      longint release_cycle;
      longint release_time;
      index = (2 * offset + kind) % 4;
      hold  = 3 + (offset + 3 * kind) % 6;
      write = kind == 0;
      wdata = held[index];
      if (write) begin
        wdata = (held[index] & ~field_mask[index]) | ($urandom() & field_mask[index]);
        if (wdata == held[index])
          wdata = held[index] ^ (field_mask[index] & ~(field_mask[index] << 1));
      end

      // Reset between aclk edges, the access started at a falling edge
      @(negedge aclk);
      aresetn = 1'b0;
      repeat (hold - 1) @(negedge aclk);
      apb_setup_cycle = -1;
      apb_done_cycle  = -1;
      fork
        begin
          if (offset == 0) begin
            u_apb.transfer(write, regs[index], wdata, rdata, slverr);
          end else begin
            @(negedge aclk);
            repeat (offset - 1) @(negedge aclk);
            u_apb.transfer(write, regs[index], wdata, rdata, slverr);
          end
        end
        begin
          @(negedge aclk);
          aresetn = 1'b1;
          release_cycle = aclk_cycle;
          release_time = $time;
        end
      join
      repeat (2) @(posedge aclk);
      note($sformatf(
           "%s of %h: setup phase %0d cycles after the aresetn release at %0t (held %0d), %0d wait states, PSLVERR %b, PRDATA %h",
           write ? "write" : "read",
           regs[index],
           apb_setup_cycle - release_cycle,
           release_time,
           hold,
           apb_done_cycle - apb_setup_cycle - 1,
           slverr,
           rdata
           ));
      check(apb_setup_cycle - release_cycle == longint'(offset), $sformatf(
            "setup phase placed %0d cycles after the release", offset));
      if (write) begin
        check(slverr === 1'b0, $sformatf(
              "write of %h to %h with its setup phase %0d cycles after aresetn taken without PSLVERR",
              wdata,
              regs[index],
              offset
              ));
        reg_read_status(regs[index], value, slverr);
        check(slverr === 1'b0 && value == wdata, $sformatf(
              "register %h reads back %h after the write at %0d cycles (%h, PSLVERR %b)",
              regs[index],
              wdata,
              offset,
              value,
              slverr
              ));
        if (!slverr) held[index] = value;
      end else begin
        check(slverr === 1'b0 && rdata == held[index], $sformatf(
              "read of %h with its setup phase %0d cycles after aresetn returns %h (%h, PSLVERR %b)",
              regs[index],
              offset,
              held[index],
              rdata,
              slverr
              ));
      end
    end
  end

  // The ports still work after every reset
  port_channel_check("after the aresetn rounds", 0);
endtask

// A reset of one domain alone at offsets spread over the other clock's cycle
localparam int EdgeRounds = 12;

task automatic test_reset_core_edges();
  int aclk_before;
  int core_before;
  int errors_before;
  power_on();
  init_low_window("boot");
  low_window_monitors();
  set_outstanding(16);
  edge_check = 1;
  for (int round = 0; round < EdgeRounds; round++) begin
    string what;
    int assert_offset;
    int release_offset;
    what = $sformatf("round %0d", round);
    assert_offset = 3 + round * (AclkPeriod - 6) / (EdgeRounds - 1);
    release_offset = 3 + ((round * 5) % EdgeRounds) * (AclkPeriod - 6) / (EdgeRounds - 1);
    aclk_before = aclk_side_off_edge;
    core_before = core_side_off_edge;
    errors_before = monitor_errors();
    core_reset_round(what, 300 + 41 * round, assert_offset, release_offset, 40 + 13 * round, 24,
                     round % 3 == 0 ? 100 : 60, 1);
    check(aclk_side_off_edge == aclk_before, $sformatf(
          "%s: AXI READY and VALID, PREADY, PSLVERR and irq change only at aclk edges (%0d changes off an edge)",
          what,
          aclk_side_off_edge - aclk_before
          ));
    check(core_side_off_edge == core_before, $sformatf(
          "%s: DFI outputs change only at core_clk edges or the core_rst_n fall (%0d changes off an edge)",
          what,
          core_side_off_edge - core_before
          ));
    check(monitor_errors() == errors_before, $sformatf(
          "%s: no protocol or data error at the ports (%0d new)",
          what,
          monitor_errors() - errors_before
          ));
  end
  set_outstanding(64);
  port_channel_check("after the core_rst_n rounds", 0);
  edge_check = 0;
endtask

task automatic test_reset_aclk_edges();
  int aclk_before;
  int core_before;
  int errors_before;
  power_on();
  init_low_window("boot");
  low_window_monitors();
  set_outstanding(16);
  edge_check = 1;
  for (int round = 0; round < EdgeRounds; round++) begin
    string what;
    int period;
    int assert_offset;
    int release_offset;
    what = $sformatf("round %0d", round);
    aclk_before = aclk_side_off_edge;
    core_before = core_side_off_edge;
    errors_before = monitor_errors();
    set_outstanding(round % 3 == 2 ? 48 : 16);
    for (int port = 0; port < NumPorts; port++) set_rready(port, round % 3 == 0 ? 100 : 50);
    start_busy_ports(round % 3 == 2 ? 56 : 24, low_addr(line_addr(1, 0)), 4096, 40);
    repeat (300 + 41 * round) @(posedge aclk);

    // Offsets spread over the core_clk cycle
    @(posedge core_clk);
    period = 2 * u_phy.half_period;
    assert_offset = 3 + round * (period - 6) / (EdgeRounds - 1);
    release_offset = 3 + ((round * 7) % EdgeRounds) * (period - 6) / (EdgeRounds - 1);
    #(assert_offset);
    aresetn = 1'b0;
    note($sformatf("%s: aresetn falls at %0t, %0d after a core_clk edge", what, $time,
                   assert_offset));
    repeat (3 + round % 6) @(posedge aclk);
    @(posedge core_clk);
    #(release_offset);
    aresetn = 1'b1;
    note($sformatf("%s: aresetn rises at %0t, %0d after a core_clk edge", what, $time,
                   release_offset));
    repeat (400) @(posedge aclk);
    keep_running = 0;
    wait fork;
    settle_check(what, 30000);
    for (int port = 0; port < NumPorts; port++) set_rready(port, 100);
    check(core_side_off_edge == core_before, $sformatf(
          "%s: DFI outputs change only at core_clk edges (%0d changes off an edge)",
          what,
          core_side_off_edge - core_before
          ));
    check(aclk_side_off_edge == aclk_before, $sformatf(
          "%s: AXI and APB outputs change only at aclk edges or the aresetn fall (%0d changes off an edge)",
          what,
          aclk_side_off_edge - aclk_before
          ));
    check(monitor_errors() == errors_before, $sformatf(
          "%s: no protocol or data error at the ports (%0d new)",
          what,
          monitor_errors() - errors_before
          ));
  end
  set_outstanding(64);
  port_channel_check("after the aresetn rounds", 0);
  edge_check = 0;
endtask
