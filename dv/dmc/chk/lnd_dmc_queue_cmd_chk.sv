// Queue entry command checker

module lnd_dmc_queue_cmd_chk
  import lnd_dmc_pkg::*;
(
    input logic                                            clk,
    input logic                                            rst_n,
    input logic     [NumChannels-1:0]                      sched_dfi_cmd_valid,
    input dfi_cmd_t [NumChannels-1:0]                      sched_dfi_cmd,
    input logic     [NumChannels-1:0]                      sched_queue_issue_valid,
    input q_issue_t [NumChannels-1:0]                      sched_queue_issue,
    input q_view_t  [NumChannels-1:0][ ReadQueueDepth-1:0] queue_sched_rd_view,
    input q_view_t  [NumChannels-1:0][WriteQueueDepth-1:0] queue_sched_wr_view,
    input logic     [   NumPorts-1:0][    NumChannels-1:0] ret_pop
);

  for (genvar chan = 0; chan < NumChannels; chan++) begin : g_chan
    logic    entry_cmd;
    logic    write_cmd;
    q_view_t rd_view;
    q_view_t wr_view;

    assign entry_cmd = sched_dfi_cmd_valid[chan] &&
        (sched_dfi_cmd[chan].kind inside {CmdRd, CmdWr, CmdMwr, CmdDrop});
    assign write_cmd = sched_dfi_cmd[chan].kind inside {CmdWr, CmdMwr};
    assign rd_view = queue_sched_rd_view[chan][sched_queue_issue[chan].index];
    assign wr_view = queue_sched_wr_view[chan][sched_queue_issue[chan].index];

    // One issue report with every command of a queue entry, and none without
    assert property (@(posedge clk) disable iff (!rst_n) sched_queue_issue_valid[chan] == entry_cmd)
    else $error("lnd_dmc channel %0d: issue report and entry command differ", chan);
    assert property (@(posedge clk) disable iff (!rst_n)
                     entry_cmd |-> sched_queue_issue[chan].write == write_cmd)
    else $error("lnd_dmc channel %0d: issue report of the wrong queue", chan);

    // A RD goes only to a ready read, so never past an older write to its line
    assert property (@(posedge clk) disable iff (!rst_n)
                     entry_cmd && sched_dfi_cmd[chan].kind == CmdRd |-> rd_view.ready &&
        rd_view.loc == {sched_dfi_cmd[chan].bank, sched_dfi_cmd[chan].row,
                        sched_dfi_cmd[chan].col} && rd_view.port == sched_dfi_cmd[chan].port &&
        rd_view.id == sched_dfi_cmd[chan].id)
    else $error("lnd_dmc channel %0d: RD for a read that is not ready, or for another line", chan);

    // A drop answers a queued read with its own port and ID
    assert property (@(posedge clk) disable iff (!rst_n)
                     entry_cmd && sched_dfi_cmd[chan].kind == CmdDrop |-> rd_view.valid &&
        rd_view.port == sched_dfi_cmd[chan].port && rd_view.id == sched_dfi_cmd[chan].id)
    else $error("lnd_dmc channel %0d: drop of a read that is not queued", chan);

    // A WR or MWR goes to a ready write, with its buffer slot, line, half and last flag
    assert property (@(posedge clk) disable iff (!rst_n)
                     entry_cmd && write_cmd |-> wr_view.ready &&
        wr_view.loc == {sched_dfi_cmd[chan].bank, sched_dfi_cmd[chan].row,
                        sched_dfi_cmd[chan].col} &&
        sched_dfi_cmd[chan].wdb_index == sched_queue_issue[chan].index &&
        sched_dfi_cmd[chan].last == sched_queue_issue[chan].last)
    else $error("lnd_dmc channel %0d: write command for a write that is not ready", chan);
    assert property (@(posedge clk) disable iff (!rst_n)
                     entry_cmd && write_cmd && !sched_dfi_cmd[chan].bl32 |->
        sched_dfi_cmd[chan].half == sched_queue_issue[chan].half &&
        wr_view.halves[sched_dfi_cmd[chan].half] != HalfNone)
    else $error("lnd_dmc channel %0d: BL16 write of a half already sent", chan);

    // Count the lines each port holds in this channel, from RD or drop to the pop
    for (genvar port = 0; port < NumPorts; port++) begin : g_port
      logic take;
      int   held_q;

      assign take = entry_cmd && (sched_dfi_cmd[chan].kind inside {CmdRd, CmdDrop}) &&
          (sched_dfi_cmd[chan].port == port_idx_t'(port));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          held_q <= 0;
        end else begin
          held_q <= held_q + int'(take) - int'(ret_pop[port][chan]);
        end
      end

      // A RD or drop always finds a free line of its port's return buffer
      assert property (@(posedge clk) disable iff (!rst_n) take |-> held_q < ReturnSlots)
      else
        $error(
            "lnd_dmc channel %0d: read of port %0d picked without a free return line", chan, port
        );
      assert property (@(posedge clk) disable iff (!rst_n) held_q >= 0)
      else $error("lnd_dmc channel %0d: port %0d popped a line it never read", chan, port);
    end
  end

endmodule
