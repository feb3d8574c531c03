// Partition control checker

module lnd_part_ctrl_chk
  import lnd_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           psel,
    input logic                           penable,
    input logic                           pwrite,
    input logic        [ApbAddrWidth-1:0] paddr,
    input logic        [ApbDataWidth-1:0] pwdata,
    input logic        [ApbDataWidth-1:0] prdata,
    input logic                           pready,
    input logic                           pslverr,
    input logic                           frame_sync,
    input part_masks_t                    ctrl_port_masks,
    input part_masks_t                    shadow,
    input logic        [    NumParts-1:0] reclaim,
    input logic                           arm,
    input logic                           commit,
    input logic        [             7:0] irq_status,
    input logic        [             7:0] irq_enable,
    input logic                           irq,
    input logic                           ctrl_maint_cmd_valid,
    input maint_cmd_t                     ctrl_maint_cmd,
    input logic                           ctrl_maint_reclaim_valid,
    input part_masks_t                    ctrl_maint_reclaim_ways,
    input logic                           maint_ctrl_busy,
    input logic                           ctrl_stash_desc_valid,
    input pf_desc_t                       ctrl_stash_desc,
    input logic                           stash_ctrl_full
);

  // Offsets and bits of the command registers
  localparam logic [ApbAddrWidth-1:0] CommitCtrlOffset = 12'h010;
  localparam logic [ApbAddrWidth-1:0] MaintCmdOffset = 12'h060;
  localparam logic [ApbAddrWidth-1:0] PfCtrlOffset = 12'h07C;
  localparam logic [ApbAddrWidth-1:0] ShadowMaskOffset = 12'h040;
  localparam int ShadowBankBits = PartIdxWidth + 2;
  localparam int ArmBit = 0;
  localparam int CommitBit = 1;

  logic access;
  logic write_done;
  logic sw_commit;
  logic write_arm;
  logic write_shadow;
  part_masks_t lost_ways;

  assign access = psel && penable && pready;
  assign write_done = access && pwrite && !pslverr;
  assign sw_commit = access && pwrite && paddr == CommitCtrlOffset && pwdata[CommitBit];
  assign write_arm = write_done && paddr == CommitCtrlOffset && pwdata[ArmBit] && !pwdata[CommitBit];
  assign write_shadow = write_done && paddr[ApbAddrWidth-1:ShadowBankBits] ==
      ShadowMaskOffset[ApbAddrWidth-1:ShadowBankBits];

  always_comb begin
    for (int part = 0; part < NumParts; part++) begin
      lost_ways[part] = reclaim[part] ? ctrl_port_masks[part] & ~shadow[part] : '0;
    end
  end

  // APB protocol from the master
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel)
  else $error("lnd_part_ctrl: penable without psel");
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable)
  else $error("lnd_part_ctrl: setup phase not followed by an access phase");
  assert property (@(posedge clk) disable iff (!rst_n) psel && !access |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ))
  else $error("lnd_part_ctrl: APB address, direction or data changed during a transfer");

  // Slave answers
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(pready) && !$isunknown(pslverr))
  else $error("lnd_part_ctrl: pready or pslverr unknown");
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable)
  else $error("lnd_part_ctrl: pslverr outside an access phase");
  assert property (@(posedge clk) disable iff (!rst_n) access && !pwrite |-> !$isunknown(prdata))
  else $error("lnd_part_ctrl: read data unknown");

  // Commit only on an armed frame sync or the software command
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> (arm && frame_sync) || sw_commit)
  else $error("lnd_part_ctrl: commit without arm and frame sync or software command");
  assert property (@(posedge clk) disable iff (!rst_n) (arm && frame_sync) || sw_commit |-> commit)
  else $error("lnd_part_ctrl: armed frame sync or software command did not commit");

  // Active masks change only in a commit, and then take the shadow copy
  assert property (@(posedge clk) disable iff (!rst_n) !commit |=> $stable(ctrl_port_masks))
  else $error("lnd_part_ctrl: active masks changed outside a commit");
  assert property (@(posedge clk) disable iff (!rst_n) commit |=> ctrl_port_masks == $past(shadow))
  else $error("lnd_part_ctrl: commit did not copy the shadow masks");

  // The armed shadow set changes only by its own writes, and only a COMMIT_CTRL write arms
  assert property (@(posedge clk) disable iff (!rst_n) !write_shadow |=> $stable(shadow))
  else $error("lnd_part_ctrl: shadow masks changed without a write");
  assert property (@(posedge clk) disable iff (!rst_n) !arm |=> !arm || $past(write_arm))
  else $error("lnd_part_ctrl: armed without a COMMIT_CTRL write");

  // A commit disarms unless software writes the arm bit in that cycle
  assert property (@(posedge clk) disable iff (!rst_n)
      commit && !(access && pwrite && paddr == CommitCtrlOffset) |=> !arm)
  else $error("lnd_part_ctrl: still armed after a commit");

  // The interrupt is the OR of enabled status
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_enable))
  else $error("lnd_part_ctrl: irq differs from enabled status");

  // A command goes out exactly with an accepted MAINT_CMD write, never to a busy engine
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_maint_cmd_valid == (write_done && paddr == MaintCmdOffset))
  else $error("lnd_part_ctrl: command pulse without an accepted MAINT_CMD write, or missing");
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_maint_cmd_valid |-> !maint_ctrl_busy)
  else $error("lnd_part_ctrl: command sent while the maintenance engine is busy");
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_maint_cmd_valid |-> (ctrl_maint_cmd.clean || ctrl_maint_cmd.invalidate)
      && ctrl_maint_cmd.match inside {MatchPart, MatchRange} && ctrl_maint_cmd.reclaim_ways == '0)
  else $error("lnd_part_ctrl: malformed maintenance command");

  // A descriptor goes out exactly with an accepted PF_CTRL write, never to a full queue
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_stash_desc_valid == (write_done && paddr == PfCtrlOffset))
  else $error("lnd_part_ctrl: descriptor pulse without an accepted PF_CTRL write, or missing");
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_stash_desc_valid |-> !stash_ctrl_full && ctrl_stash_desc.lines != '0)
  else $error("lnd_part_ctrl: descriptor sent to a full queue or with no lines");

  // A reclaim goes out exactly at a commit that loses reclaimed ways, and names only those
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_maint_reclaim_valid == (commit && lost_ways != '0))
  else $error("lnd_part_ctrl: reclaim pulse differs from the ways lost at a commit");
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_maint_reclaim_valid |-> ctrl_maint_reclaim_ways == lost_ways)
  else $error("lnd_part_ctrl: reclaim ways differ from the ways lost");

endmodule
