// Sequencer refresh debt pay-down

module lnd_dmc_seq_pay
  import lnd_dmc_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               pay_go,
    input  logic signed [            7:0]      pay_limit,
    input  logic        [NumChannels-1:0][7:0] maint_seq_debt,
    input  logic        [NumChannels-1:0]      sched_seq_banks_closed,
    input  logic        [NumChannels-1:0]      pay_ack,
    output logic        [NumChannels-1:0]      pay_req_valid,
    output mnt_req_t                           pay_req,
    output logic        [NumChannels-1:0]      pay_left,
    output logic                               pay_idle,
    output logic                               pay_done
);

  // Clocks the debt needs to show a refresh
  localparam logic [2:0] DebtSettle = 3'd4;

  typedef enum logic [1:0] {
    PayStart = 2'd0,
    PayWait  = 2'd1,
    PayClose = 2'd2
  } pay_phase_t;

  pay_phase_t phase_q;
  logic go_q;
  logic [2:0] settle_q;
  logic [NumChannels-1:0] over;
  logic [NumChannels-1:0] open_over;
  logic raise;
  logic dropped;
  logic [NumChannels-1:0] mask_d;
  cmd_kind_t kind_d;
  logic [NumChannels-1:0] valid_q;
  logic [NumChannels-1:0] left_q;
  logic [NumChannels-1:0] mask_q;
  cmd_kind_t kind_q;

  // Channels above the limit, and those of them with a bank open
  always_comb begin
    for (int chan = 0; chan < NumChannels; chan++) begin
      over[chan] = signed'(maint_seq_debt[chan]) > pay_limit;
    end
  end

  assign open_over = over & ~sched_seq_banks_closed;

  // Precharge the open channels first, then REF all banks on every channel above the limit
  assign raise = pay_go && phase_q == PayStart && settle_q == '0 && left_q == '0 && over != '0;
  assign mask_d = (open_over != '0) ? open_over : over;
  assign kind_d = (open_over != '0) ? CmdPreAll : CmdRefAb;

  // A request withdrawn when the go falls is dropped once a late acknowledge can no longer come
  assign dropped = !pay_go && !go_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q  <= PayStart;
      go_q     <= 1'b0;
      settle_q <= '0;
      mask_q   <= '0;
      kind_q   <= CmdRefAb;
    end else begin
      go_q <= pay_go;

      // Step through precharge, refresh and the debt's settle time
      case (phase_q)
        PayStart: begin
          if (raise) begin
            phase_q <= PayWait;
            mask_q  <= mask_d;
            kind_q  <= kind_d;
          end
        end
        PayWait: begin
          if ((left_q & ~pay_ack) == '0) begin
            phase_q <= (kind_q == CmdPreAll) ? PayClose : PayStart;
          end else if (dropped) begin
            phase_q <= PayStart;
          end
        end
        PayClose: begin
          if ((mask_q & ~sched_seq_banks_closed) == '0) begin
            phase_q <= PayStart;
          end
        end
        default: phase_q <= PayStart;
      endcase

      if (phase_q == PayWait && kind_q == CmdRefAb && (left_q & ~pay_ack) == '0) begin
        settle_q <= DebtSettle;
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end
    end
  end

  // Requests held until acknowledged, withdrawn while the go is low
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      left_q  <= '0;
    end else if (raise) begin
      valid_q <= mask_d;
      left_q  <= mask_d;
    end else begin
      valid_q <= left_q & ~pay_ack & {NumChannels{pay_go}};
      left_q  <= dropped ? '0 : (left_q & ~pay_ack);
    end
  end

  // Outputs
  assign pay_req_valid = valid_q | (left_q & pay_ack);
  assign pay_left = left_q;
  assign pay_idle = phase_q == PayStart && settle_q == '0 && left_q == '0;
  assign pay_done = pay_idle && over == '0;

  always_comb begin
    pay_req = '0;
    pay_req.kind = kind_q;
  end

endmodule
