// Tag pipeline queue holds and response credits

module lnd_tag_pipe_flow
  import lnd_pkg::*;
  import lnd_slice_pkg::*;
#(
    parameter int RspQueueDepth = 16,
    parameter int CreditWidth   = 6
) (
    input logic clk,
    input logic rst_n,
    // candidates and grant at S0
    input logic [NumSources-1:0] pipe_flow_gnt_s0,
    input logic [NumSources-1:0] pipe_flow_src_rsp_s0,
    input port_idx_t [NumSources-1:0] pipe_flow_src_port_s0,
    input halves_t [NumSources-1:0] pipe_flow_src_halves_s0,
    input logic pipe_flow_squash_s0,
    input logic [NumPorts-1:0] pipe_flow_issue,
    // slot in S1
    input logic pipe_flow_valid_s1,
    input logic pipe_flow_squash_s1,
    input logic pipe_flow_rsp_s1,
    input port_idx_t pipe_flow_port_s1,
    input halves_t pipe_flow_halves_s1,
    // decision at S2
    input logic pipe_flow_valid_s2,
    input logic pipe_flow_port_slot_s2,
    input logic pipe_flow_prefill_slot_s2,
    input port_idx_t pipe_flow_port_s2,
    input halves_t pipe_flow_halves_s2,
    input logic pipe_flow_rsp_s2,
    input logic pipe_flow_accept_s2,
    input logic pipe_flow_responds_s2,
    input logic pipe_flow_pool_reject_s2,
    input logic pipe_flow_mshr_short_s2,
    input logic pipe_flow_evict_short_s2,
    input logic pipe_flow_pop_s2,
    input logic pipe_flow_installed_s2,
    input logic pipe_flow_walk_claim,
    input logic pipe_flow_out_alloc,
    input logic [NumPorts-1:0] pipe_flow_rewind,
    // pools and response queues
    input logic [MshrCountWidth-1:0] mshr_flow_free_count,
    input logic [EvictCountWidth-1:0] evict_flow_free_count,
    input logic evict_flow_retire_valid,
    input logic [NumPorts-1:0] xbar_flow_rsp_credit,
    // holds
    output logic wake_s2,
    output logic [NumPorts-1:0] blocked_q,
    output logic [NumPorts-1:0] pool_ready,
    output logic holder_valid_q,
    output port_idx_t holder_port_q,
    output logic pf_busy_q,
    output logic pf_blocked_q,
    output logic pf_pool_ready,
    output logic [NumPorts-1:0][CreditWidth-1:0] credit_q,
    output logic [NumPorts-1:0] credit_ok_q
);

  localparam int MaxTake = BeatsPerLine;

  typedef logic [CreditWidth-1:0] credit_t;

  logic wake_q;
  logic [NumPorts-1:0] wait_mshr_q;
  logic [NumPorts-1:0] wait_evict_q;
  logic pf_wait_mshr_q;
  logic pf_wait_evict_q;
  logic next_holder_valid;
  port_idx_t next_holder_port;
  credit_t [NumPorts-1:0] give_q;
  logic [NumSources-1:0][NumPorts-1:0] src_take_one_s0;
  logic [NumSources-1:0][NumPorts-1:0] src_take_two_s0;

  // Wake queues rejected on a line hazard when an MSHR, a target or an eviction
  // entry frees up, or when a read-out line gets its eviction entry
  assign wake_s2 = (pipe_flow_valid_s2 && (pipe_flow_pop_s2 || pipe_flow_installed_s2)) ||
      evict_flow_retire_valid || pipe_flow_out_alloc;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wake_q <= 1'b0;
      blocked_q <= '0;
    end else begin
      wake_q <= wake_s2;
      for (int port = 0; port < NumPorts; port++) begin
        if (pipe_flow_rewind[port]) begin
          blocked_q[port] <= !pipe_flow_pool_reject_s2 && !(wake_s2 || wake_q);
        end else if (wake_s2) begin
          blocked_q[port] <= 1'b0;
        end
      end
    end
  end

  // Hold a queue rejected for want of an MSHR or an eviction entry until the
  // pool has one it may take, so its retries do not spend the slots of others
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_mshr_q  <= '0;
      wait_evict_q <= '0;
    end else begin
      for (int port = 0; port < NumPorts; port++) begin
        if (pipe_flow_rewind[port]) begin
          wait_mshr_q[port]  <= pipe_flow_mshr_short_s2;
          wait_evict_q[port] <= pipe_flow_evict_short_s2;
        end else if (pipe_flow_issue[port]) begin
          wait_mshr_q[port]  <= 1'b0;
          wait_evict_q[port] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      logic held_back;
      held_back = holder_valid_q && (holder_port_q != port_idx_t'(port));
      pool_ready[port] =
          (!wait_mshr_q[port] || (mshr_flow_free_count > MshrCountWidth'(held_back))) &&
          (!wait_evict_q[port] || (evict_flow_free_count >
          (EvictCountWidth'(held_back) + EvictCountWidth'(pipe_flow_walk_claim))));
    end
  end

  // The oldest request rejected for want of an MSHR or eviction entry holds the
  // next one freed until it passes S2. It then hands the claim on to the next
  // queue in turn that waits for a pool, so that a queue whose requests follow
  // each other closely cannot take every entry that frees.
  always_comb begin
    next_holder_valid = 1'b0;
    next_holder_port  = holder_port_q;
    for (int step = 1; step < NumPorts; step++) begin
      port_idx_t candidate;
      candidate = holder_port_q + port_idx_t'(step);
      if (!next_holder_valid && (wait_mshr_q[candidate] || wait_evict_q[candidate])) begin
        next_holder_valid = 1'b1;
        next_holder_port  = candidate;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      holder_valid_q <= 1'b0;
      holder_port_q  <= '0;
    end else begin
      if (pipe_flow_port_slot_s2 && pipe_flow_accept_s2 && holder_valid_q &&
          (holder_port_q == pipe_flow_port_s2)) begin
        holder_valid_q <= next_holder_valid;
        holder_port_q  <= next_holder_port;
      end else if (pipe_flow_port_slot_s2 && pipe_flow_pool_reject_s2 && !holder_valid_q) begin
        holder_valid_q <= 1'b1;
        holder_port_q  <= pipe_flow_port_s2;
      end
    end
  end

  // Keep one prefill slot in flight. A rejected prefill waits like a port
  // queue: for a wake-up after a line hazard, for its pool after a shortage.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_busy_q       <= 1'b0;
      pf_blocked_q    <= 1'b0;
      pf_wait_mshr_q  <= 1'b0;
      pf_wait_evict_q <= 1'b0;
    end else begin
      if (pipe_flow_gnt_s0[SrcPrefill]) begin
        pf_busy_q <= 1'b1;
      end else if (pipe_flow_prefill_slot_s2) begin
        pf_busy_q <= 1'b0;
      end
      if (pipe_flow_prefill_slot_s2 && !pipe_flow_accept_s2) begin
        pf_blocked_q    <= !pipe_flow_pool_reject_s2 && !(wake_s2 || wake_q);
        pf_wait_mshr_q  <= pipe_flow_mshr_short_s2;
        pf_wait_evict_q <= pipe_flow_evict_short_s2;
      end else begin
        if (wake_s2) begin
          pf_blocked_q <= 1'b0;
        end
        if (pipe_flow_gnt_s0[SrcPrefill]) begin
          pf_wait_mshr_q  <= 1'b0;
          pf_wait_evict_q <= 1'b0;
        end
      end
    end
  end

  assign pf_pool_ready =
      (!pf_wait_mshr_q || (mshr_flow_free_count > MshrCountWidth'(holder_valid_q))) &&
      (!pf_wait_evict_q || (evict_flow_free_count >
      (EvictCountWidth'(holder_valid_q) + EvictCountWidth'(pipe_flow_walk_claim))));

  // Response credits: taken at issue, returned by the response queue as it
  // drains, and one cycle late by slots squashed at S0 or S1 or ending without
  // a response at S2. The late return keeps the S2 decision off the counters.
  always_comb begin
    for (int src = 0; src < NumSources; src++) begin
      for (int port = 0; port < NumPorts; port++) begin
        logic mine;
        mine = pipe_flow_src_rsp_s0[src] && (pipe_flow_src_port_s0[src] == port_idx_t'(port));
        src_take_one_s0[src][port] = mine && (beats_of(pipe_flow_src_halves_s0[src]) == 2'd1);
        src_take_two_s0[src][port] = mine && (beats_of(pipe_flow_src_halves_s0[src]) == 2'd2);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int port = 0; port < NumPorts; port++) begin
        credit_q[port] <= credit_t'(RspQueueDepth);
        give_q[port]   <= '0;
      end
      credit_ok_q <= {NumPorts{RspQueueDepth >= MaxTake}};
    end else begin
      for (int port = 0; port < NumPorts; port++) begin
        credit_t base;
        credit_t less_one;
        credit_t less_two;
        credit_t give;
        logic take_one;
        logic take_two;
        take_one = 1'b0;
        take_two = 1'b0;
        for (int src = 0; src < NumSources; src++) begin
          take_one = take_one || (pipe_flow_gnt_s0[src] && src_take_one_s0[src][port]);
          take_two = take_two || (pipe_flow_gnt_s0[src] && src_take_two_s0[src][port]);
        end
        base = credit_q[port] + give_q[port] + credit_t'(xbar_flow_rsp_credit[port]);
        less_one = base - credit_t'(1);
        less_two = base - credit_t'(MaxTake);
        credit_q[port] <= take_two ? less_two : (take_one ? less_one : base);
        credit_ok_q[port] <= take_two ? (less_two >= credit_t'(MaxTake)) :
            (take_one ? (less_one >= credit_t'(MaxTake)) : (base >= credit_t'(MaxTake)));

        give = '0;
        if (pipe_flow_squash_s0 && (pipe_flow_port_s2 == port_idx_t'(port)) && pipe_flow_src_rsp_s0[SrcPort+port]) begin
          give = credit_t'(beats_of(pipe_flow_src_halves_s0[SrcPort+port]));
        end
        if (pipe_flow_valid_s1 && pipe_flow_squash_s1 && pipe_flow_rsp_s1 && (pipe_flow_port_s1 == port_idx_t'(port))) begin
          give = give + credit_t'(beats_of(pipe_flow_halves_s1));
        end
        if (pipe_flow_rsp_s2 && !pipe_flow_responds_s2 && (pipe_flow_port_s2 == port_idx_t'(port))) begin
          give = give + credit_t'(beats_of(pipe_flow_halves_s2));
        end
        give_q[port] <= give;
      end
    end
  end


endmodule
