// System tests, included in tb_sys

// Windows of the random tests: two shared regions that overlap, larger than the cache
task automatic random_windows(output logic [AddrWidth-1:0] base[NumPorts],
                              output logic [AddrWidth-1:0] span[NumPorts]);
  logic [AddrWidth-1:0] region;
  region  = AddrWidth'(LinesPerCache) * LineBytes;
  base[0] = WindowBase;
  span[0] = region;
  base[1] = WindowBase;
  span[1] = region;
  base[2] = WindowBase + region / 2;
  span[2] = region;
  base[3] = WindowBase + region / 2;
  span[3] = region / 4;
endtask

// Mixed traffic on every port through the cache into DRAM: all burst kinds, IDs, locks,
// stash writes and consume-once reads, then gaps with R and B backpressure
task automatic test_random(bit program_masks);
  logic [AddrWidth-1:0] base[NumPorts];
  logic [AddrWidth-1:0] span[NumPorts];
  logic [AddrWidth-1:0] low;
  logic [AddrWidth-1:0] high;
  logic [ApbDataWidth-1:0] value;
  int count;
  int stash_pct;
  int consume_pct;
  if (!$value$plusargs("txns=%d", count)) count = 400;
  if (!$value$plusargs("stash_pct=%d", stash_pct)) stash_pct = 10;
  if (!$value$plusargs("consume_pct=%d", consume_pct)) consume_pct = 5;

  reg_read(RegId, value);
  check(value == IdValue, $sformatf("cache ID reads %h", value));
  if (program_masks) begin
    part_masks_t masks;
    masks = '1;
    masks[PartLow] = 16'h00FF;
    masks[PartHigh] = 16'hFF00;
    masks[PartWide] = 16'h0FFF;
    masks[PartUpper] = 16'hF000;
    masks[PartOne] = 16'h0001;
    masks[PartEmpty] = 16'h0000;
    commit_masks(masks);
  end

  // The image holds every line of the windows with the device's initial content
  random_windows(base, span);
  low  = base[0];
  high = base[0];
  for (int p = 0; p < NumPorts; p++) begin
    if (base[p] < low) low = base[p];
    if (base[p] + span[p] > high) high = base[p] + span[p];
  end
  preload_range(low, high);
  $display("tb_sys: %0d lines from %h preloaded with the device's initial content",
           (high - low) / LineBytes, low);

  for (int p = 0; p < NumPorts; p++) begin
    `SYS_PORT(p, cfg_parts = program_masks ? 8'hFF : 8'h01)
    `SYS_PORT(p, cfg_id_min = 0)
    `SYS_PORT(p, cfg_id_max = (p == 3) ? 3 : 31)
    `SYS_PORT(p, cfg_max_len = (p == 0) ? 63 : 15)
    `SYS_PORT(p, cfg_lock_pct = 5)
    `SYS_PORT(p, cfg_stash_pct = stash_pct)
    `SYS_PORT(p, cfg_consume_pct = consume_pct)
  end

  // Smooth phase, then gaps and backpressure, then smooth again
  masters_timing(0, 100, 0);
  traffic_all(count / 4, base, span);
  wait_quiet();
  progress("random: smooth phase");
  repeat (idle_gap) @(posedge aclk);
  masters_timing(30, 60, 1);
  traffic_all(count, base, span);
  wait_quiet();
  progress("random: backpressure phase");
  repeat (idle_gap) @(posedge aclk);
  masters_timing(0, 100, 0);
  traffic_all(count / 4, base, span);
  wait_quiet();
  progress("random: last phase");

  check(lines_done() > 0, "random traffic completed line requests");
  check(fills_checked > 0 && writebacks_total > 0, $sformatf(
        "traffic reached DRAM: %0d fills, %0d write-backs", fills_checked, writebacks_total));
  check(
      g_chan[0].u_dram.rd_words > 0 && g_chan[1].u_dram.rd_words > 0 &&
        g_chan[0].u_dram.wr_words > 0 && g_chan[1].u_dram.wr_words > 0,
      "both channels read and wrote data");
endtask

// The same traffic with power-down, self-refresh, idle page closing, controller updates and PHY
// updates: the channels sleep between phases and the cache's fills wake them
int idle_gap = 0;
bit phy_updates_run = 0;

bit phy_updates_busy = 0;

task automatic phy_update_loop();
  int channel;
  int waited;
  channel = 0;
  phy_updates_busy = 1;
  while (phy_updates_run) begin
    repeat (2500) @(posedge aclk);
    if (!phy_updates_run) break;
    u_phy.phy_update(channel, 8, waited);
    channel = 1 - channel;
  end
  phy_updates_busy = 0;
endtask

task automatic test_random_ops();
  logic [31:0] value;
  longint sre_count;
  longint sre_after;
  idle_gap = 1500;
  phy_updates_run = 1;
  fork
    test_random(1'b0);
    phy_update_loop();
  join_any
  phy_updates_run = 0;
  while (phy_updates_busy) @(posedge aclk);
  wait_quiet();

  // Kind 11 of the device model is SRE, and an entry may fall while the register is read
  sre_count = g_chan[0].u_dram.kind_count[11];
  $display("tb_sys: %0d self-refresh entries, %0d PHY updates, %0d controller updates", sre_count,
           u_phy.phyupd_count, u_phy.ctrlupd_count);
  dmc_read(lnd_dmc_pkg::RegSrCount, value);
  sre_after = g_chan[0].u_dram.kind_count[11];
  check(value > 0 && longint'(value) >= sre_count && longint'(value) <= sre_after, $sformatf(
        "SR_COUNT %0d counts the %0d self-refresh entries the device saw", value, sre_count));
  check(u_phy.phyupd_count > 0 && u_phy.ctrlupd_count > 0, $sformatf(
        "%0d PHY updates and %0d controller updates ran under traffic",
        u_phy.phyupd_count,
        u_phy.ctrlupd_count
        ));
endtask

// Controller settings of a test, applied before initialization
function automatic void configure(string name);
  if (name == "random_ops") begin
    cfg_pd_idle = 16;
    cfg_sr_idle = 2;
    cfg_page_idle = 32;
    cfg_ctrlupd_interval = 16;
  end
endfunction

task automatic run_test(string name);
  case (name)
    "random": test_random(1'b0);
    "random_parts": test_random(1'b1);
    "random_ops": test_random_ops();
    default: check(0, $sformatf("unknown test %s", name));
  endcase
endtask
