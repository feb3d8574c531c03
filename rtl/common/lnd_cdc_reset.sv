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

  // Follower beats the lead counts in a state before it acts on the follower's state. The first
  // can be older than the state, or the synchronizer filling after a reset; the second answers
  // an echo sent in the state. One more cycle lets a state bit that resolved a cycle later than
  // the beat arrive.
  localparam int BeatsNeeded = 2;
  localparam int BeatWidth = $clog2(BeatsNeeded + 2);

  typedef logic [BeatWidth-1:0] beat_count_t;

  localparam beat_count_t BeatsSeen = beat_count_t'(BeatsNeeded);
  localparam beat_count_t BeatsDone = beat_count_t'(BeatsNeeded + 1);

  typedef enum logic [2:0] {
    LeadStart,
    LeadRequest,
    LeadClear,
    LeadWait,
    LeadOpen
  } lead_state_t;

  typedef enum logic [1:0] {
    FollowUp,
    FollowDown,
    FollowAck
  } follow_state_t;

  lead_state_t lead_state_q;
  lead_state_t lead_state_next;
  logic lead_req_q;
  logic lead_clear_n_q;
  logic lead_echo_q;
  beat_count_t lead_beats_q;
  logic lead_beats_done;
  logic lead_down_sync;
  logic lead_ack_sync;
  logic lead_alive_sync;
  logic lead_beat_sync;

  follow_state_t follow_state_q;
  follow_state_t follow_state_next;
  logic follow_down_q;
  logic follow_clear_n_q;
  logic follow_ack_q;
  logic follow_alive_q;
  logic follow_beat_q;
  logic follow_req_sync;
  logic follow_echo_sync;

  // Lead side: ask for a follower reset, clear once it is acknowledged, open once it is up.
  // The follower's state reaches the lead late, and a reset of either side can leave an old
  // value on its way, so the lead acts only once the follower has beaten a few times in the
  // current state and what it sees answers the current request.
  assign lead_beats_done = (lead_beats_q == BeatsDone);

  always_comb begin
    lead_state_next = lead_state_q;
    case (lead_state_q)
      LeadStart, LeadRequest: begin
        if (lead_beats_done && lead_down_sync && lead_ack_sync) begin
          lead_state_next = LeadClear;
        end
      end
      LeadClear: begin
        lead_state_next = LeadWait;
      end
      LeadWait: begin
        if (lead_beats_done && !lead_down_sync && !lead_ack_sync) begin
          lead_state_next = LeadOpen;
        end else if (lead_beats_done && lead_down_sync && !lead_ack_sync) begin
          lead_state_next = LeadRequest;
        end
      end
      LeadOpen: begin
        if (lead_down_sync) begin
          lead_state_next = LeadRequest;
        end
      end
      default: begin
        lead_state_next = LeadStart;
      end
    endcase
  end

  always_ff @(posedge lead_clk or negedge lead_rst_n) begin
    if (!lead_rst_n) begin
      lead_state_q   <= LeadStart;
      lead_req_q     <= 1'b1;
      lead_clear_n_q <= 1'b1;
    end else begin
      lead_state_q <= lead_state_next;
      lead_req_q     <= (lead_state_next == LeadStart) || (lead_state_next == LeadRequest) ||
          (lead_state_next == LeadClear);
      lead_clear_n_q <= (lead_state_next != LeadClear);
    end
  end

  // Echo the follower's beat and count its changes, anew in each state until open
  always_ff @(posedge lead_clk or negedge lead_rst_n) begin
    if (!lead_rst_n) begin
      lead_echo_q  <= 1'b0;
      lead_beats_q <= '0;
    end else begin
      if (lead_state_q != LeadOpen) begin
        lead_echo_q <= lead_beat_sync;
      end
      if (lead_state_next != lead_state_q) begin
        lead_beats_q <= '0;
      end else if ((lead_state_q != LeadOpen) && !lead_beats_done &&
                   ((lead_beat_sync != lead_echo_q) ||
                    (lead_beats_q == BeatsSeen))) begin
        lead_beats_q <= lead_beats_q + 1'b1;
      end
    end
  end

  // Close in the cycle the follower is seen down. The own reset leaves the crossing flops as
  // they are, because the follower may read them until it sees the request, and they are
  // cleared only in the Clear cycle. Every path to Open passes Clear, so they are reset before
  // first use and need no value at power-up. An own reset in the Clear cycle ends it between
  // edges, which is harmless because the side is closed and clears again before it opens.
  assign lead_xing_rst_n = lead_clear_n_q;
  assign lead_open = (lead_state_q == LeadOpen) && !lead_down_sync;

  // Follower side: stay closed from its own reset or a request, and hold its crossings in reset
  // from the request until it is withdrawn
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
      follow_state_q   <= FollowDown;
      follow_down_q    <= 1'b1;
      follow_clear_n_q <= 1'b1;
      follow_ack_q     <= 1'b0;
      follow_alive_q   <= 1'b0;
    end else begin
      follow_state_q   <= follow_state_next;
      follow_down_q    <= (follow_state_next != FollowUp);
      follow_clear_n_q <= (follow_state_next != FollowAck);
      follow_ack_q     <= (follow_state_next == FollowAck);
      follow_alive_q   <= 1'b1;
    end
  end

  // Beat once the lead has echoed the last beat
  always_ff @(posedge follow_clk or negedge follow_rst_n) begin
    if (!follow_rst_n) begin
      follow_beat_q <= 1'b0;
    end else if (follow_echo_sync == follow_beat_q) begin
      follow_beat_q <= !follow_beat_q;
    end
  end

  // Clear only in Ack, which follows a request that the lead sends only while it is closed.
  // The own reset leaves the crossing flops as they are, as on the lead side.
  assign follow_xing_rst_n = follow_clear_n_q;
  assign follow_open = (follow_state_q == FollowUp) && !follow_req_sync;

  // Synchronizers. Each resets to the value that asks for no action, so that only a sampled
  // value moves a state machine; the follower is taken as alive until it is seen in reset.
  lnd_cdc_sync #(
      .Width     (2),
      .ResetValue(1'b0)
  ) u_follow_sync (
      .clk     (follow_clk),
      .rst_n   (follow_rst_n),
      .in_async({lead_req_q, lead_echo_q}),
      .out_sync({follow_req_sync, follow_echo_sync})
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
      .Width     (2),
      .ResetValue(1'b0)
  ) u_lead_sync (
      .clk     (lead_clk),
      .rst_n   (lead_rst_n),
      .in_async({follow_ack_q, follow_beat_q}),
      .out_sync({lead_ack_sync, lead_beat_sync})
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
