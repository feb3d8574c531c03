// Tag pipeline slot arbiter

module lnd_tag_pipe_arb
  import lnd_pkg::*;
  import lnd_slice_pkg::*;
#(
    parameter int CreditWidth = 5
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        clear_arb_done,
    // candidates, in priority order
    input  logic      [NumSources-1:0]                  src_arb_valid_s0,
    input  set_idx_t  [NumSources-1:0]                  src_arb_set_s0,
    input  logic      [NumSources-1:0]                  src_arb_rsp_s0,
    input  port_idx_t [NumSources-1:0]                  src_arb_port_s0,
    input  halves_t   [NumSources-1:0]                  src_arb_halves_s0,
    input  logic      [NumSources-1:0]                  src_arb_partial_s0,
    // response queue credits
    input  logic      [  NumPorts-1:0][CreditWidth-1:0] credit_arb_count,
    // slot in S1
    input  logic                                        pipe_arb_valid_s1,
    input  set_idx_t                                    pipe_arb_set_s1,
    input  logic                                        pipe_arb_two_beats_s1,
    input  port_idx_t                                   pipe_arb_port_s1,
    // partial writes between S1 and S5, and the one in S3 whose write is at S6
    input  logic      [           4:0]                  pipe_arb_rmw_valid,
    input  set_idx_t  [           4:0]                  pipe_arb_rmw_set,
    input  logic                                        pipe_arb_rmw_valid_s3,
    input  bank_idx_t                                   pipe_arb_rmw_bank_s3,
    // grant
    output logic      [NumSources-1:0]                  arb_pipe_gnt_s0,
    output logic                                        arb_pipe_valid_s0
);

  localparam int WalkWaitWidth = 2;
  localparam logic [WalkWaitWidth-1:0] WalkWaitMax = '1;
  localparam int PortWaitWidth = 3;
  localparam logic [PortWaitWidth-1:0] PortWaitMax = PortWaitWidth'(4);

  logic     [   NumSources-1:0]                    eligible;
  logic     [     NumPorts-1:0]                    port_req;
  logic     [     NumPorts-1:0]                    port_gnt;
  logic                                            port_any;
  logic                                            walk_urgent;
  logic                                            walk_first;
  logic                                            fixed_taken;
  logic     [WalkWaitWidth-1:0]                    walk_wait_q;
  logic     [     NumPorts-1:0][PortWaitWidth-1:0] port_wait_q;
  logic     [     NumPorts-1:0]                    port_offer;
  logic     [     NumPorts-1:0]                    port_long;
  logic     [     NumPorts-1:0]                    urgent_pick;
  logic     [     NumPorts-1:0]                    urgent_q;
  logic                                            urgent_any;
  logic                                            urgent_take;
  set_idx_t                                        urgent_set_q;
  set_idx_t                                        urgent_set_d;

  // Hold a candidate off a set or bank in use, short of credits, or whose first
  // response beat would meet the second beat of the slot ahead
  always_comb begin
    for (int src = 0; src < NumSources; src++) begin
      logic set_busy;
      logic credit_short;
      logic beat_clash;
      set_busy = pipe_arb_valid_s1 && (src_arb_set_s0[src] == pipe_arb_set_s1);
      for (int stage = 0; stage < 5; stage++) begin
        if (pipe_arb_rmw_valid[stage] && (src_arb_set_s0[src] == pipe_arb_rmw_set[stage])) begin
          set_busy = 1'b1;
        end
      end
      if (pipe_arb_rmw_valid_s3 && (bank_of(src_arb_set_s0[src]) == pipe_arb_rmw_bank_s3)) begin
        set_busy = 1'b1;
      end
      credit_short = src_arb_rsp_s0[src] && (credit_arb_count[src_arb_port_s0[src]] <
          CreditWidth'(beats_of(src_arb_halves_s0[src])));
      beat_clash = src_arb_rsp_s0[src] && pipe_arb_two_beats_s1 &&
          (src_arb_port_s0[src] == pipe_arb_port_s1);
      eligible[src] = clear_arb_done && src_arb_valid_s0[src] && !set_busy && !credit_short &&
          !beat_clash;
    end

    // Keep other ports off the urgent port's set, and their partial writes off its bank,
    // because the read-modify-write of a partial write holds the whole bank at S3
    for (int port = 0; port < NumPorts; port++) begin
      logic same_set;
      logic same_bank;
      same_set  = src_arb_set_s0[SrcPort+port] == urgent_set_q;
      same_bank = bank_of(src_arb_set_s0[SrcPort+port]) == bank_of(urgent_set_q);
      if (urgent_any && !urgent_q[port] &&
          (same_set || (src_arb_partial_s0[SrcPort+port] && same_bank))) begin
        eligible[SrcPort+port] = 1'b0;
      end
    end
  end

  // A walker kept waiting for three cycles goes ahead of everything, so it has
  // one slot in four; otherwise it takes only slots that no port queue wants.
  // The port grant is gated only by the early candidates, because a walker
  // that is not urgent never competes with an eligible port.
  assign port_req = eligible[SrcPort+:NumPorts];
  assign port_any = |port_req;
  assign walk_urgent = eligible[SrcWalk] && (walk_wait_q == WalkWaitMax);
  assign fixed_taken = walk_urgent || eligible[SrcInstall] || eligible[SrcReplay] ||
      eligible[SrcPrefill];
  assign walk_first = walk_urgent ||
      (eligible[SrcWalk] && !port_any && !eligible[SrcInstall] && !eligible[SrcReplay]);

  // Count the cycles the walker has offered a slot without a grant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_wait_q <= '0;
    end else if (arb_pipe_gnt_s0[SrcWalk]) begin
      walk_wait_q <= '0;
    end else if (src_arb_valid_s0[SrcWalk] && clear_arb_done && (walk_wait_q != WalkWaitMax)) begin
      walk_wait_q <= walk_wait_q + 1'b1;
    end
  end

  // Count the cycles each port has offered its request with credit and without a grant.
  // A port short of credit waits for its own response link, so it neither counts nor
  // stays urgent, to avoid holding other ports off its set while its master stalls.
  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      port_offer[port] = clear_arb_done && src_arb_valid_s0[SrcPort+port] &&
          !(src_arb_rsp_s0[SrcPort+port] &&
            (credit_arb_count[port] < CreditWidth'(beats_of(src_arb_halves_s0[SrcPort+port]))));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_wait_q <= '0;
    end else begin
      for (int port = 0; port < NumPorts; port++) begin
        if (arb_pipe_gnt_s0[SrcPort+port]) begin
          port_wait_q[port] <= '0;
        end else if (port_offer[port] && (port_wait_q[port] != PortWaitMax)) begin
          port_wait_q[port] <= port_wait_q[port] + 1'b1;
        end
      end
    end
  end

  // Make one long-waiting port urgent at a time, in turn. A port stays urgent until it is
  // granted or withdraws its request, so that no two ports hold each other off.
  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      port_long[port] = port_offer[port] && (port_wait_q[port] == PortWaitMax);
    end
  end

  lnd_arb_rr #(
      .NumReq(NumPorts)
  ) u_urgent_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (urgent_any ? '0 : port_long),
      .advance(1'b1),
      .gnt    (urgent_pick)
  );

  // Select the picked port's set
  always_comb begin
    urgent_set_d = '0;
    for (int port = 0; port < NumPorts; port++) begin
      urgent_set_d = urgent_set_d | (urgent_pick[port] ? src_arb_set_s0[SrcPort+port] : '0);
    end
  end

  // A port granted in the cycle it is picked does not become urgent
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      urgent_q <= '0;
    end else if (urgent_any) begin
      if (|(urgent_q & (arb_pipe_gnt_s0[SrcPort+:NumPorts] | ~port_offer))) begin
        urgent_q <= '0;
      end
    end else begin
      urgent_q <= urgent_pick & ~arb_pipe_gnt_s0[SrcPort+:NumPorts];
    end
  end

  always_ff @(posedge clk) begin
    if (!urgent_any) begin
      urgent_set_q <= urgent_set_d;
    end
  end

  assign urgent_any  = |urgent_q;
  assign urgent_take = |(urgent_q & port_req);

  // Port queues in turn. An eligible urgent port is the only request the round-robin sees,
  // so that its grant also spends its turn.
  lnd_arb_rr #(
      .NumReq(NumPorts)
  ) u_port_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (urgent_take ? urgent_q : port_req),
      .advance(!fixed_taken),
      .gnt    (port_gnt)
  );

  // Walker when urgent, installs, replays, walker when idle, prefill, urgent port, ports
  always_comb begin
    arb_pipe_gnt_s0 = '0;
    arb_pipe_gnt_s0[SrcWalk] = walk_first;
    arb_pipe_gnt_s0[SrcInstall] = !walk_urgent && eligible[SrcInstall];
    arb_pipe_gnt_s0[SrcReplay] = !walk_urgent && !eligible[SrcInstall] && eligible[SrcReplay];
    arb_pipe_gnt_s0[SrcPrefill] = !walk_first && !eligible[SrcInstall] && !eligible[SrcReplay] &&
        eligible[SrcPrefill];
    arb_pipe_gnt_s0[SrcPort+:NumPorts] = fixed_taken ? '0 : port_gnt;
  end

  assign arb_pipe_valid_s0 = |eligible;

endmodule
