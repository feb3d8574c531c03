// Crossing reset handshake

module lnd_cdc_reset (
    input  logic lead_clk,
    input  logic lead_rst_n,
    output logic lead_xing_rst_n,
    output logic lead_open,
    output logic lead_peer_in_reset,
    input  logic follow_clk,
    input  logic follow_rst_n,
    output logic follow_xing_rst_n,
    output logic follow_open
);

  typedef enum logic [1:0] {
    LeadOpen    = 2'b00,
    LeadWait    = 2'b01,
    LeadRequest = 2'b10
  } lead_state_t;

  typedef enum logic [1:0] {
    FollowUp   = 2'b00,
    FollowDown = 2'b10,
    FollowAck  = 2'b11
  } follow_state_t;

  lead_state_t lead_state_q;
  lead_state_t lead_state_next;
  logic lead_req_q;
  logic lead_down_sync;
  logic lead_ack_sync;
  logic lead_alive_sync;

  follow_state_t follow_state_q;
  follow_state_t follow_state_next;
  logic follow_down_q;
  logic follow_ack_q;
  logic follow_alive_q;
  logic follow_req_sync;

  // Lead side: ask for a follower reset, release once it is acknowledged, open once it is up
  always_comb begin
    lead_state_next = lead_state_q;
    case (lead_state_q)
      LeadRequest: begin
        if (lead_down_sync && lead_ack_sync) begin
          lead_state_next = LeadWait;
        end
      end
      LeadWait: begin
        if (!lead_down_sync && !lead_ack_sync) begin
          lead_state_next = LeadOpen;
        end else if (lead_down_sync && !lead_ack_sync) begin
          lead_state_next = LeadRequest;
        end
      end
      LeadOpen: begin
        if (lead_down_sync) begin
          lead_state_next = LeadRequest;
        end
      end
      default: begin
        lead_state_next = LeadRequest;
      end
    endcase
  end

  always_ff @(posedge lead_clk or negedge lead_rst_n) begin
    if (!lead_rst_n) begin
      lead_state_q <= LeadRequest;
      lead_req_q   <= 1'b1;
    end else begin
      lead_state_q <= lead_state_next;
      lead_req_q   <= (lead_state_next == LeadRequest);
    end
  end

  // Close in the cycle the follower is seen down; the reset follows at the next edge. The
  // request and the crossing reset come straight from a flop, so that neither can glitch.
  assign lead_xing_rst_n = !lead_req_q;
  assign lead_open = (lead_state_q == LeadOpen) && !lead_down_sync;

  // Follower side: hold its crossings in reset from its own reset or a request until the
  // request is withdrawn
  always_comb begin
    follow_state_next = follow_state_q;
    case (follow_state_q)
      FollowDown: begin
        if (follow_req_sync) begin
          follow_state_next = FollowAck;
        end
      end
      FollowAck: begin
        if (!follow_req_sync) begin
          follow_state_next = FollowUp;
        end
      end
      FollowUp: begin
        if (follow_req_sync) begin
          follow_state_next = FollowAck;
        end
      end
      default: begin
        follow_state_next = FollowDown;
      end
    endcase
  end

  always_ff @(posedge follow_clk or negedge follow_rst_n) begin
    if (!follow_rst_n) begin
      follow_state_q <= FollowDown;
      follow_down_q  <= 1'b1;
      follow_ack_q   <= 1'b0;
      follow_alive_q <= 1'b0;
    end else begin
      follow_state_q <= follow_state_next;
      follow_down_q  <= (follow_state_next != FollowUp);
      follow_ack_q   <= (follow_state_next == FollowAck);
      follow_alive_q <= 1'b1;
    end
  end

  assign follow_xing_rst_n = !follow_down_q;
  assign follow_open = (follow_state_q == FollowUp) && !follow_req_sync;

  // Synchronizers. Each resets to the value that asks for no action, so that only a sampled
  // value moves a state machine; the follower is taken as alive until it is seen in reset.
  lnd_cdc_sync #(
      .Width     (1),
      .ResetValue(1'b0)
  ) u_req_sync (
      .clk     (follow_clk),
      .rst_n   (follow_rst_n),
      .in_async(lead_req_q),
      .out_sync(follow_req_sync)
  );

  lnd_cdc_sync #(
      .Width     (1),
      .ResetValue(1'b1)
  ) u_down_sync (
      .clk     (lead_clk),
      .rst_n   (lead_rst_n),
      .in_async(follow_down_q),
      .out_sync(lead_down_sync)
  );

  lnd_cdc_sync #(
      .Width     (1),
      .ResetValue(1'b0)
  ) u_ack_sync (
      .clk     (lead_clk),
      .rst_n   (lead_rst_n),
      .in_async(follow_ack_q),
      .out_sync(lead_ack_sync)
  );

  lnd_cdc_sync #(
      .Width     (1),
      .ResetValue(1'b1)
  ) u_alive_sync (
      .clk     (lead_clk),
      .rst_n   (lead_rst_n),
      .in_async(follow_alive_q),
      .out_sync(lead_alive_sync)
  );

  assign lead_peer_in_reset = !lead_alive_sync;

endmodule
