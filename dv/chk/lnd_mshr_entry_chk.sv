// MSHR entry checker

module lnd_mshr_entry_chk
  import lnd_slice_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input mshr_phase_e phase,
    input logic        busy
);

  // No replay in flight for a free entry
  assert property (@(posedge clk) disable iff (!rst_n) (phase == MshrFree) |-> !busy)
  else $error("lnd_mshr_entry_chk: a free MSHR has a replay in flight");

endmodule
