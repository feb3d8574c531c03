// Sequencer checker

module lnd_dmc_seq_chk
  import lnd_dmc_pkg::*;
(
    input logic                                           clk,
    input logic                                           rst_n,
    input seq_state_t                                     seq_state,
    input freq_set_t                                      seq_active_set,
    input logic       [NumChannels-1:0]                   seq_sched_req_valid,
    input mnt_req_t   [NumChannels-1:0]                   seq_sched_req,
    input logic       [NumChannels-1:0]                   sched_seq_req_ack,
    input logic       [NumChannels-1:0]                   seq_sched_hold,
    input logic       [NumChannels-1:0]                   dfi_seq_idle,
    input logic       [NumChannels-1:0]                   dfi_init_start,
    input logic       [NumChannels-1:0][DfiFreqWidth-1:0] dfi_frequency,
    input logic       [NumChannels-1:0]                   dfi_init_complete,
    input logic       [NumChannels-1:0]                   dfi_phyupd_req,
    input logic       [NumChannels-1:0]                   dfi_phyupd_ack,
    input logic       [NumChannels-1:0]                   dfi_ctrlupd_req,
    input logic       [NumChannels-1:0][             7:0] maint_seq_debt
);

  localparam mr_addr_t Mr13Addr = 6'd13;
  localparam logic signed [7:0] DebtAtAck = 8'sd24;
  localparam logic signed [7:0] DebtPayFrom = 8'sd23;

  // Debt that counts, and whether a pay-down may let a program run on through an update request
  logic debt_counts;
  logic debt_ack_ok;
  logic debt_over;

  assign debt_counts = seq_state == SeqNormal || seq_state == SeqPowerDown ||
      seq_state == SeqSwitch || seq_state == SeqPhyUpdate;

  always_comb begin
    debt_ack_ok = 1'b1;
    debt_over   = 1'b0;
    for (int chan = 0; chan < NumChannels; chan++) begin
      debt_ack_ok = debt_ack_ok && (signed'(maint_seq_debt[chan]) <= DebtAtAck);
      debt_over   = debt_over || (signed'(maint_seq_debt[chan]) > DebtPayFrom);
    end
  end

  // Commands of a debt pay-down
  function automatic logic is_pay(mnt_req_t req);
    return req.kind == CmdPreAll || req.kind == CmdRefAb;
  endfunction

  // Last two MR13 operands and the last command of each channel
  mr_data_t [NumChannels-1:0] mr13_last_q;
  mr_data_t [NumChannels-1:0] mr13_prev_q;
  logic [NumChannels-1:0] last_was_mr13_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mr13_last_q <= '0;
      mr13_prev_q <= '0;
      last_was_mr13_q <= '0;
    end else begin
      for (int chan = 0; chan < NumChannels; chan++) begin
        if (seq_sched_req_valid[chan] && sched_seq_req_ack[chan]) begin
          last_was_mr13_q[chan] <= seq_sched_req[chan].kind == CmdMrw &&
              seq_sched_req[chan].ma == Mr13Addr;
          if (seq_sched_req[chan].kind == CmdMrw && seq_sched_req[chan].ma == Mr13Addr) begin
            mr13_last_q[chan] <= seq_sched_req[chan].op;
            mr13_prev_q[chan] <= mr13_last_q[chan];
          end
        end
      end
    end
  end

  // Requests withdrawn for a PHY update, and their payload. A pay-down decides its commands
  // afresh after an update, so its precharges and refreshes are left out.
  logic [NumChannels-1:0] withdrawn_q;
  mnt_req_t [NumChannels-1:0] withdrawn_req_q;
  logic run_on_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      withdrawn_q <= '0;
      withdrawn_req_q <= '0;
    end else begin
      for (int chan = 0; chan < NumChannels; chan++) begin
        if (seq_sched_req_valid[chan] && is_pay(seq_sched_req[chan])) begin
          withdrawn_q[chan] <= withdrawn_q[chan];
        end else if (seq_sched_req_valid[chan] && !sched_seq_req_ack[chan] &&
                     (|dfi_phyupd_req)) begin
          withdrawn_q[chan] <= 1'b1;
          withdrawn_req_q[chan] <= seq_sched_req[chan];
        end else if (seq_sched_req_valid[chan]) begin
          withdrawn_q[chan] <= 1'b0;
        end
      end
    end
  end

  // A program may run on through an update request while a pay-down waits for power-down to end
  // or for the FC window of a switch to pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_on_q <= 1'b0;
    end else begin
      run_on_q <= !(|dfi_phyupd_ack) && debt_over &&
          (seq_state == SeqPowerDown || seq_state == SeqSwitch);
    end
  end

  // Both channels driven alike
  assert property (@(posedge clk) disable iff (!rst_n)
      dfi_init_start[0] == dfi_init_start[1] && dfi_frequency[0] == dfi_frequency[1] &&
      seq_sched_hold[0] == seq_sched_hold[1])
  else $error("lnd_dmc_seq: channels driven apart");

  // Never dfi_init_start while a PHY update is requested or acknowledged
  assert property (@(posedge clk) disable iff (!rst_n) (|dfi_init_start) |-> !$past(
      |dfi_phyupd_req
  ) && !(|dfi_phyupd_ack))
  else $error("lnd_dmc_seq: dfi_init_start while a PHY update is open");

  // The frequency holds while dfi_init_start is high
  assert property (@(posedge clk) disable iff (!rst_n) dfi_init_start[0] && $past(
      dfi_init_start[0]
  ) |-> $stable(
      dfi_frequency
  ))
  else $error("lnd_dmc_seq: dfi_frequency moved during the handshake");

  // Only deselects while dfi_init_start is high
  assert property (@(posedge clk) disable iff (!rst_n)
      (|dfi_init_start) |-> !(|seq_sched_req_valid))
  else $error("lnd_dmc_seq: command request during the DFI handshake");

  for (genvar chan = 0; chan < NumChannels; chan++) begin : g_chan
    // PHY update acknowledge only on a request, held until it falls, only while the bus is idle
    assert property (@(posedge clk) disable iff (!rst_n) dfi_phyupd_ack[chan] |-> $past(
        dfi_phyupd_req[chan]
    ))
    else $error("lnd_dmc_seq: dfi_phyupd_ack without a request on channel %0d", chan);

    assert property (@(posedge clk) disable iff (!rst_n)
        dfi_phyupd_ack[chan] && dfi_phyupd_req[chan] |=> dfi_phyupd_ack[chan])
    else $error("lnd_dmc_seq: dfi_phyupd_ack dropped before the request on channel %0d", chan);

    assert property (@(posedge clk) disable iff (!rst_n)
        dfi_phyupd_ack[chan] |-> (&dfi_seq_idle) && (&seq_sched_hold) &&
            !(|seq_sched_req_valid) && !(|dfi_ctrlupd_req))
    else $error("lnd_dmc_seq: dfi_phyupd_ack while the bus is busy on channel %0d", chan);

    // Requests held with a stable payload until the acknowledge, dropped after it, or withdrawn
    // when a PHY update request is seen
    assert property (@(posedge clk) disable iff (!rst_n)
        seq_sched_req_valid[chan] && !sched_seq_req_ack[chan] && !(|dfi_phyupd_req) |=>
            seq_sched_req_valid[chan] && $stable(
        seq_sched_req[chan]
    ))
    else
      $error("lnd_dmc_seq: request dropped or changed before its acknowledge on channel %0d", chan);

    // From the clock after a PHY update request only the acknowledge of a request picked before
    // it shows a request, or before the acknowledge a command of the debt pay-down or of a
    // program that runs on for it
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        |dfi_phyupd_req
    ) || (|dfi_phyupd_ack) |-> !seq_sched_req_valid[chan] || sched_seq_req_ack[chan] ||
        (!(|dfi_phyupd_ack) && (is_pay(
        seq_sched_req[chan]
    ) || run_on_q)))
    else $error("lnd_dmc_seq: command requested after a PHY update request on channel %0d", chan);

    // A withdrawn request comes back unchanged
    assert property (@(posedge clk) disable iff (!rst_n)
        withdrawn_q[chan] && seq_sched_req_valid[chan] && !is_pay(
        seq_sched_req[chan]
    ) && !is_pay(
        withdrawn_req_q[chan]
    ) |-> seq_sched_req[chan] == withdrawn_req_q[chan])
    else $error("lnd_dmc_seq: withdrawn request came back changed on channel %0d", chan);

    // An update acknowledge, or a controller update request, rises only with the debt paid
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        dfi_phyupd_ack[chan]
    ) && debt_counts |-> debt_ack_ok)
    else $error("lnd_dmc_seq: dfi_phyupd_ack raised on channel %0d with the debt above +24", chan);

    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        dfi_ctrlupd_req[chan]
    ) && debt_counts |-> debt_ack_ok)
    else $error("lnd_dmc_seq: dfi_ctrlupd_req raised on channel %0d with the debt above +24", chan);

    assert property (@(posedge clk) disable iff (!rst_n)
        seq_sched_req_valid[chan] && sched_seq_req_ack[chan] |=> !seq_sched_req_valid[chan])
    else $error("lnd_dmc_seq: request held after its acknowledge on channel %0d", chan);

    // MR13 moves FSP-OP, with VRCG high, as the last command before a switch's handshake
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        dfi_init_start[chan]
    ) && seq_state == SeqSwitch |-> last_was_mr13_q[chan] && mr13_last_q[chan][7] == mr13_last_q[
        chan][6] && mr13_last_q[chan][3] && mr13_last_q[chan][7] != mr13_prev_q[chan][7])
    else
      $error("lnd_dmc_seq: dfi_init_start without MR13 FSP-OP written first on channel %0d", chan);
  end

  // The active set changes only when dfi_init_complete rises in an initialization or switch
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      seq_active_set
  ) |-> $past(
      &dfi_init_complete
  ) && !$past(
      &dfi_init_complete, 2
  ) && (seq_state == SeqSwitch || seq_state == SeqInit))
  else $error("lnd_dmc_seq: active set changed away from the clock change");

  // Schedulers held from the clock after a PHY update request until its acknowledge falls
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      |dfi_phyupd_req
  ) || (|dfi_phyupd_ack) |-> &seq_sched_hold)
  else $error("lnd_dmc_seq: schedulers not held during a PHY update");

  // Schedulers held outside Normal
  assert property (@(posedge clk) disable iff (!rst_n) seq_state != SeqNormal |-> &seq_sched_hold)
  else $error("lnd_dmc_seq: schedulers not held in state %0d", seq_state);

endmodule
