// DRAM controller DFI unit checker

module lnd_dmc_dfi_chk
  import lnd_dmc_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic     [          7:0] timing_wl,
    input logic     [          7:0] timing_rl,
    input logic     [          7:0] timing_rdlat_max,
    input logic                     sched_dfi_cmd_valid,
    input dfi_cmd_t                 sched_dfi_cmd,
    input logic                     tag_push,
    input logic                     tag_pop,
    input logic                     tag_full,
    input logic                     tag_empty,
    input logic                     wait_push,
    input logic                     wait_pop,
    input logic                     wait_full,
    input logic                     wait_empty,
    input logic                     seq_dfi_recover,
    input logic                     dfi_stopped,
    input logic                     dfi_seq_idle,
    input logic                     dfi_regs_timeout_valid,
    input logic                     dfi_disp_ret_valid,
    input logic                     dfi_maint_mrr_valid,
    input logic                     dfi_queue_wdb_release_valid,
    input logic     [NumPhases-1:0] dfi_cs,
    input logic                     dfi_wrdata_en,
    input logic                     dfi_rddata_en
);

  localparam int Horizon = 520;
  localparam int SinceMax = 255;

  logic [Horizon-1:0] wr_expect_q;
  logic [Horizon-1:0] rd_expect_q;
  logic cmd_write;
  logic cmd_read;
  logic cmd_mrr;
  logic cmd_drop;
  int wr_start;
  int rd_start;
  int wr_words;
  int rd_words;
  logic wr_overlap;
  logic rd_overlap;
  longint lines_pushed_q;
  longint lines_returned_q;
  longint mrr_pushed_q;
  longint mrr_returned_q;
  int since_enable_q;

  assign cmd_write = sched_dfi_cmd_valid &&
      (sched_dfi_cmd.kind == CmdWr || sched_dfi_cmd.kind == CmdMwr);
  assign cmd_read = sched_dfi_cmd_valid && (sched_dfi_cmd.kind == CmdRd);
  assign cmd_mrr = sched_dfi_cmd_valid && (sched_dfi_cmd.kind == CmdMrr);
  assign cmd_drop = sched_dfi_cmd_valid && (sched_dfi_cmd.kind == CmdDrop);

  // Clocks at which the data enables are due, counted from the command's clock at the scheduler
  assign wr_start = 1 + int'(timing_wl);
  assign rd_start = 1 + int'(timing_rl);
  assign wr_words = sched_dfi_cmd.bl32 ? 4 : 2;
  assign rd_words = cmd_mrr ? 2 : 4;

  always_comb begin
    wr_overlap = 1'b0;
    rd_overlap = 1'b0;
    for (int word = 0; word < 4; word++) begin
      if (word < wr_words && wr_expect_q[wr_start+word]) begin
        wr_overlap = 1'b1;
      end
      if (word < rd_words && rd_expect_q[rd_start+word]) begin
        rd_overlap = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_expect_q <= '0;
      rd_expect_q <= '0;
    end else begin
      wr_expect_q <= wr_expect_q >> 1;
      rd_expect_q <= rd_expect_q >> 1;
      for (int word = 0; word < 4; word++) begin
        if (cmd_write && word < wr_words) begin
          wr_expect_q[wr_start+word-1] <= 1'b1;
        end
        if ((cmd_read || cmd_mrr) && word < rd_words) begin
          rd_expect_q[rd_start+word-1] <= 1'b1;
        end
      end
    end
  end

  // Clocks since the last read data enable
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_enable_q <= SinceMax;
    end else if (dfi_rddata_en) begin
      since_enable_q <= 1;
    end else if (since_enable_q < SinceMax) begin
      since_enable_q <= since_enable_q + 1;
    end
  end

  // Answers counted against tags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lines_pushed_q   <= 0;
      lines_returned_q <= 0;
      mrr_pushed_q     <= 0;
      mrr_returned_q   <= 0;
    end else begin
      lines_pushed_q   <= lines_pushed_q + longint'(cmd_read || cmd_drop);
      lines_returned_q <= lines_returned_q + longint'(dfi_disp_ret_valid);
      mrr_pushed_q     <= mrr_pushed_q + longint'(cmd_mrr);
      mrr_returned_q   <= mrr_returned_q + longint'(dfi_maint_mrr_valid);
    end
  end

  // Tag FIFO and write wait FIFO never overflow or underflow
  assert property (@(posedge clk) disable iff (!rst_n) !(tag_push && tag_full && !tag_pop))
  else $error("lnd_dmc_dfi: read tag pushed while full");
  assert property (@(posedge clk) disable iff (!rst_n) !(tag_pop && tag_empty))
  else $error("lnd_dmc_dfi: read tag popped while empty");
  assert property (@(posedge clk) disable iff (!rst_n) !(wait_push && wait_full && !wait_pop))
  else $error("lnd_dmc_dfi: write pushed while its wait queue is full");
  assert property (@(posedge clk) disable iff (!rst_n) !(wait_pop && wait_empty))
  else $error("lnd_dmc_dfi: write wait queue popped while empty");

  // Write data exactly WL after each write command, for its burst
  assert property (@(posedge clk) disable iff (!rst_n) dfi_wrdata_en == wr_expect_q[0])
  else $error("lnd_dmc_dfi: dfi_wrdata_en not WL after its write command");
  assert property (@(posedge clk) disable iff (!rst_n) cmd_write |-> !wr_overlap)
  else $error("lnd_dmc_dfi: write data bursts overlap");
  assert property (@(posedge clk) disable iff (!rst_n)
      dfi_queue_wdb_release_valid |-> dfi_wrdata_en)
  else $error("lnd_dmc_dfi: buffer slot released outside its data");

  // Read data enables RL after each read, also while stopped
  assert property (@(posedge clk) disable iff (!rst_n) dfi_rddata_en |-> rd_expect_q[0])
  else $error("lnd_dmc_dfi: dfi_rddata_en without a read RL before");
  assert property (@(posedge clk) disable iff (!rst_n) rd_expect_q[0] |-> dfi_rddata_en)
  else $error("lnd_dmc_dfi: dfi_rddata_en missing RL after a read");
  assert property (@(posedge clk) disable iff (!rst_n) (cmd_read || cmd_mrr) |-> !rd_overlap)
  else $error("lnd_dmc_dfi: read data bursts overlap");

  // One answer per tag
  assert property (@(posedge clk) disable iff (!rst_n)
      lines_returned_q + longint'(dfi_disp_ret_valid) <= lines_pushed_q)
  else $error("lnd_dmc_dfi: more lines returned than reads issued");
  assert property (@(posedge clk) disable iff (!rst_n)
      tag_empty |-> lines_returned_q + longint'(dfi_disp_ret_valid) == lines_pushed_q)
  else $error("lnd_dmc_dfi: a read tag left without its line");
  assert property (@(posedge clk) disable iff (!rst_n)
      tag_empty |-> mrr_returned_q + longint'(dfi_maint_mrr_valid) == mrr_pushed_q)
  else $error("lnd_dmc_dfi: an MRR tag left without its value");

  // Stop held until recovery, reported once, drops only while stopped
  assert property (@(posedge clk) disable iff (!rst_n)
      dfi_stopped && !seq_dfi_recover |=> dfi_stopped)
  else $error("lnd_dmc_dfi: stop dropped without recovery");
  assert property (@(posedge clk) disable iff (!rst_n)
      dfi_regs_timeout_valid |-> dfi_stopped && !$past(
      dfi_stopped
  ))
  else $error("lnd_dmc_dfi: time-out reported without a new stop");
  assert property (@(posedge clk) disable iff (!rst_n) cmd_drop |-> dfi_stopped)
  else $error("lnd_dmc_dfi: read dropped while the channel runs");

  // Recovery only once the discard window has run out
  assert property (@(posedge clk) disable iff (!rst_n) seq_dfi_recover |-> dfi_seq_idle)
  else $error("lnd_dmc_dfi: recovery while read data may still arrive");
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_dfi_recover && dfi_stopped |-> since_enable_q >= int'(timing_rdlat_max))
  else $error("lnd_dmc_dfi: recovery before the data of the last read data enable");

  // Commands start at phase 0 and chip selects mark only first clocks
  assert property (@(posedge clk) disable iff (!rst_n) !dfi_cs[1] && !dfi_cs[3])
  else $error("lnd_dmc_dfi: chip select high in a second clock");
  assert property (@(posedge clk) disable iff (!rst_n) dfi_cs[2] |-> dfi_cs[0])
  else $error("lnd_dmc_dfi: command not started at phase 0");

  // Idle means no data due either way
  assert property (@(posedge clk) disable iff (!rst_n)
      dfi_seq_idle |-> !dfi_wrdata_en && !dfi_rddata_en && tag_empty && wait_empty)
  else $error("lnd_dmc_dfi: idle with data due");

endmodule
