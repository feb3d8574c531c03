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
    input logic                           pready,
    input logic                           pslverr,
    input logic                           frame_sync,
    input part_masks_t                    ctrl_port_masks,
    input part_masks_t                    shadow,
    input logic                           arm,
    input logic                           commit,
    input logic        [             1:0] irq_status,
    input logic        [             1:0] irq_enable,
    input logic                           irq
);

  // Offset and bit of the software commit command
  localparam logic [ApbAddrWidth-1:0] CommitCtrlOffset = 12'h010;
  localparam int CommitBit = 1;

  logic access;
  logic sw_commit;

  assign access = psel && penable && pready;
  assign sw_commit = access && pwrite && paddr == CommitCtrlOffset && pwdata[CommitBit];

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

  // A commit disarms unless software writes the arm bit in that cycle
  assert property (@(posedge clk) disable iff (!rst_n)
      commit && !(access && pwrite && paddr == CommitCtrlOffset) |=> !arm)
  else $error("lnd_part_ctrl: still armed after a commit");

  // The interrupt is the OR of enabled status
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_enable))
  else $error("lnd_part_ctrl: irq differs from enabled status");

endmodule
