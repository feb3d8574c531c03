// Tag pipeline slot arbiter progress proof harness

module lnd_formal_slot
  import lnd_pkg::*;
  import lnd_slice_pkg::*;
#(
    parameter int CreditWidth = 6,
    parameter bit FixedSources = 1'b1,
    parameter int WalkBound = 9,
    parameter int PortBound = 13,
    parameter int UrgentBound = 8,
    parameter bit SharedBank = 1'b0
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic      [NumSources-1:0]                  src_valid,
    input logic      [NumSources-1:0][            2:0] src_set_low,
    input logic      [NumSources-1:0]                  src_rsp,
    input port_idx_t [NumSources-1:0]                  src_port,
    input halves_t   [NumSources-1:0]                  src_halves,
    input logic      [NumSources-1:0]                  src_partial,
    input logic      [  NumPorts-1:0][CreditWidth-1:0] credit,
    // pipeline events the arbiter does not decide
    input logic                                        squash_s0,
    input logic                                        squash_s1,
    input logic                                        reject_s2,
    // the port whose request is followed
    input port_idx_t                                   tracked_port
);

  localparam int CreditBound = 4;
  localparam int WaitWidth = 6;

  set_idx_t [NumSources-1:0] src_set;
  port_idx_t [NumSources-1:0] arb_port;
  logic [NumSources-1:0] gnt;
  logic arb_valid;

  // Slot state as the tag pipeline keeps it
  logic valid_s1_q;
  set_idx_t set_s1_q;
  logic two_beats_s1_q;
  port_idx_t port_s1_q;
  logic partial_s1_q;
  logic [4:0] rmw_valid;
  set_idx_t [4:0] rmw_set;
  logic [4:1] rmw_valid_q;
  set_idx_t [4:1] rmw_set_q;
  logic gnt_any;
  set_idx_t gnt_set;
  logic gnt_rsp;
  halves_t gnt_halves;
  port_idx_t gnt_port;
  logic gnt_port_slot;

  // Start in reset for one cycle, with the state clear done
  logic started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;
  always_comb assume (rst_n == started_q);

  // Candidates use eight sets of all four banks; installs, walks and prefill answer nothing,
  // and only port writes may be partial
  always_comb begin
    for (int src = 0; src < NumSources; src++) begin
      src_set[src]  = set_idx_t'(src_set_low[src]);
      arb_port[src] = src_port[src];
    end
    for (int port = 0; port < NumPorts; port++) begin
      arb_port[SrcPort+port] = port_idx_t'(port);
    end
  end

  always_comb begin
    assume (!src_rsp[SrcInstall] && !src_rsp[SrcWalk] && !src_rsp[SrcPrefill]);
    for (int src = 0; src < NumSources; src++) begin
      assume (!src_rsp[src] || src_halves[src] != '0);
      assume (!src_partial[src] || (src >= SrcPort && !src_rsp[src]));
    end
    if (!FixedSources) begin
      assume (!src_valid[SrcInstall] && !src_valid[SrcReplay] && !src_valid[SrcPrefill]);
    end
  end

  lnd_tag_pipe_arb #(
      .CreditWidth(CreditWidth)
  ) u_arb (
      .clk                  (clk),
      .rst_n                (rst_n),
      .clear_arb_done       (1'b1),
      .src_arb_valid_s0     (src_valid),
      .src_arb_set_s0       (src_set),
      .src_arb_rsp_s0       (src_rsp),
      .src_arb_port_s0      (arb_port),
      .src_arb_halves_s0    (src_halves),
      .src_arb_partial_s0   (src_partial),
      .credit_arb_count     (credit),
      .pipe_arb_valid_s1    (valid_s1_q),
      .pipe_arb_set_s1      (set_s1_q),
      .pipe_arb_two_beats_s1(two_beats_s1_q),
      .pipe_arb_port_s1     (port_s1_q),
      .pipe_arb_rmw_valid   (rmw_valid),
      .pipe_arb_rmw_set     (rmw_set),
      .pipe_arb_rmw_valid_s3(rmw_valid[2]),
      .pipe_arb_rmw_bank_s3 (bank_of(rmw_set[2])),
      .arb_pipe_gnt_s0      (gnt),
      .arb_pipe_valid_s0    (arb_valid)
  );

  // Take the granted slot into S1; a port slot may be squashed
  always_comb begin
    gnt_any = |gnt;
    gnt_set = '0;
    gnt_rsp = 1'b0;
    gnt_halves = '0;
    gnt_port = '0;
    for (int src = 0; src < NumSources; src++) begin
      if (gnt[src]) begin
        gnt_set = gnt_set | src_set[src];
        gnt_rsp = gnt_rsp | src_rsp[src];
        gnt_halves = gnt_halves | src_halves[src];
        gnt_port = gnt_port | arb_port[src];
      end
    end
    gnt_port_slot = |gnt[SrcPort+:NumPorts];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_s1_q  <= 1'b0;
      rmw_valid_q <= '0;
    end else begin
      valid_s1_q <= gnt_any && !(squash_s0 && gnt_port_slot);
      partial_s1_q <= |(gnt & src_partial);
      set_s1_q <= gnt_set;
      two_beats_s1_q <= gnt_rsp && (&gnt_halves);
      port_s1_q <= gnt_port;
      // a partial write squashed in S1 or rejected at S2 leaves the tracking
      rmw_valid_q[1] <= rmw_valid[0] && !squash_s1;
      rmw_valid_q[2] <= rmw_valid_q[1] && !reject_s2;
      rmw_valid_q[3] <= rmw_valid_q[2];
      rmw_valid_q[4] <= rmw_valid_q[3];
    end
    rmw_set_q[1]   <= set_s1_q;
    rmw_set_q[4:2] <= rmw_set_q[3:1];
  end

  assign rmw_valid = {rmw_valid_q, valid_s1_q && partial_s1_q};
  assign rmw_set   = {rmw_set_q, set_s1_q};

  // The walker's offer and the followed request stay unchanged until granted. Another port
  // queue may withdraw its request for a while, but it presents the same request until that
  // is granted, unless the port had a grant in the last three cycles, whose reject at S2 may
  // rewind the queue. Installs, replays and prefill may change in any cycle.
  logic [NumSources-1:0] offer_q;
  logic [NumSources-1:0] hold_q;
  logic [NumSources-1:0] gnt_q;
  logic [NumSources-1:0] gnt_qq;
  logic [NumSources-1:0][2:0] offer_set_q;
  logic [NumSources-1:0] offer_rsp_q;
  logic [NumSources-1:0] offer_partial_q;
  port_idx_t [NumSources-1:0] offer_port_q;
  halves_t [NumSources-1:0] offer_halves_q;

  always_ff @(posedge clk) begin
    offer_q <= src_valid & ~gnt & {NumSources{rst_n}};
    gnt_q   <= gnt;
    gnt_qq  <= gnt_q;
    if (!rst_n) begin
      hold_q <= '0;
    end else begin
      for (int src = 0; src < NumSources; src++) begin
        if (gnt[src] || gnt_q[src] || gnt_qq[src]) begin
          hold_q[src] <= 1'b0;
        end else if (src_valid[src]) begin
          hold_q[src] <= 1'b1;
        end
      end
    end
    for (int src = 0; src < NumSources; src++) begin
      if (src_valid[src]) begin
        offer_set_q[src] <= src_set_low[src];
        offer_rsp_q[src] <= src_rsp[src];
        offer_partial_q[src] <= src_partial[src];
        offer_port_q[src] <= src_port[src];
        offer_halves_q[src] <= src_halves[src];
      end
    end
  end

  always_comb begin
    for (int src = 0; src < NumSources; src++) begin
      if (offer_q[src] && (src == SrcWalk || src == SrcPort + int'(tracked_port))) begin
        assume (src_valid[src] && src_set_low[src] == offer_set_q[src]);
        assume (src_rsp[src] == offer_rsp_q[src] && src_port[src] == offer_port_q[src]);
        assume (src_halves[src] == offer_halves_q[src]);
        assume (src_partial[src] == offer_partial_q[src]);
      end
      if (hold_q[src] && src_valid[src] && src >= SrcPort) begin
        assume (src_set_low[src] == offer_set_q[src] && src_rsp[src] == offer_rsp_q[src]);
        assume (src_halves[src] == offer_halves_q[src]);
        assume (src_partial[src] == offer_partial_q[src]);
      end
    end
  end

  // The followed port's credit never falls while its request waits, and is short for at
  // most CreditBound cycles in a row, because the response link drains within that time
  port_idx_t tracked_port_q;
  logic [WaitWidth-1:0] walk_wait_q;
  logic [WaitWidth-1:0] port_wait_q;
  logic [WaitWidth-1:0] short_q;
  logic [CreditWidth-1:0] tracked_credit_q;
  logic tracked_offer;
  logic tracked_short;

  assign tracked_offer = src_valid[SrcPort+tracked_port];
  assign tracked_short = src_rsp[SrcPort+tracked_port] &&
      credit[tracked_port] < CreditWidth'(beats_of(
      src_halves[SrcPort+tracked_port]
  ));

  always_ff @(posedge clk) begin
    tracked_port_q   <= tracked_port;
    tracked_credit_q <= credit[tracked_port];
    if (!rst_n || !tracked_short) begin
      short_q <= '0;
    end else begin
      short_q <= short_q + 1'b1;
    end
  end

  // Unless SharedBank is set, no other source uses the bank of the followed request
  always_comb begin
    for (int src = 0; src < NumSources; src++) begin
      if (!SharedBank && src != SrcPort + int'(tracked_port) && src_valid[src] && tracked_offer) begin
        assume (bank_of(src_set[src]) != bank_of(src_set[SrcPort+tracked_port]));
      end
    end
  end

  always_comb begin
    assume (!started_q || tracked_port == tracked_port_q);
    assume (short_q < WaitWidth'(CreditBound));
    if (offer_q[SrcPort+tracked_port]) begin
      assume (credit[tracked_port] >= tracked_credit_q);
    end
  end

  // Count the cycles an offer waits
  always_ff @(posedge clk) begin
    if (!rst_n || !src_valid[SrcWalk] || gnt[SrcWalk]) begin
      walk_wait_q <= '0;
    end else begin
      walk_wait_q <= walk_wait_q + 1'b1;
    end
    if (!rst_n || !tracked_offer || gnt[SrcPort+tracked_port]) begin
      port_wait_q <= '0;
    end else begin
      port_wait_q <= port_wait_q + 1'b1;
    end
  end

  // Properties
  always_ff @(posedge clk) begin
    if (rst_n) begin
      // the walker is granted a slot within WalkBound cycles of its offer
      assert (walk_wait_q < WaitWidth'(WalkBound));
      // a port's queued request issues within PortBound cycles of its offer
      if (!FixedSources) assert (port_wait_q < WaitWidth'(PortBound));
    end
  end

  // Helper invariants on the followed port's wait, which let the induction close in a few
  // steps. An urgent turn lasts fewer than UrgentBound cycles, a port that has waited long is
  // picked for its turn after at most three other picks, and each turn ahead of it, with
  // the pick, takes at most nine cycles.
  logic tracked_long;
  logic tracked_urgent;
  logic urgent_pick;
  logic [1:0] urgent_pointer;
  logic [1:0] urgent_distance;
  logic [3:0] urgent_age_q;
  logic [2:0] picks_q;
  logic [WaitWidth-1:0] long_age_q;

  assign tracked_long = u_arb.port_offer[tracked_port] &&
      (u_arb.port_wait_q[tracked_port] == u_arb.PortWaitMax);
  assign tracked_urgent = u_arb.urgent_q[tracked_port];
  assign urgent_pick = !u_arb.urgent_any && |u_arb.port_long;

  // Find where the next urgent pick starts its search
  always_comb begin
    urgent_pointer = '0;
    for (int port = NumPorts - 1; port >= 0; port--) begin
      if (u_arb.u_urgent_arb.mask_q[port]) urgent_pointer = 2'(port);
    end
  end

  assign urgent_distance = 2'(tracked_port) - urgent_pointer;

  // Count the urgent turn's cycles, and the picks and cycles since the port waited long; a
  // turn already running when it starts waiting long counts as a pick
  always_ff @(posedge clk) begin
    if (!rst_n || !u_arb.urgent_any) begin
      urgent_age_q <= '0;
    end else if (urgent_age_q != '1) begin
      urgent_age_q <= urgent_age_q + 1'b1;
    end
    if (!rst_n || !tracked_long) begin
      picks_q <= '0;
      long_age_q <= '0;
    end else begin
      picks_q <= picks_q + 3'(urgent_pick || (long_age_q == '0 && u_arb.urgent_any));
      long_age_q <= long_age_q + 1'b1;
    end
  end

  // Installs, replays and prefill may hold an urgent turn back, so these need them idle
  always_ff @(posedge clk) begin
    if (rst_n && !FixedSources) begin
      assert (!u_arb.urgent_any || urgent_age_q < 4'(UrgentBound));
      if (tracked_long && !tracked_urgent) begin
        assert (4'(urgent_distance) + 4'(picks_q) <= 4'd3);
      end
      if (tracked_long && !u_arb.urgent_any) begin
        assert (8'(long_age_q) <= 8'd9 * 8'(picks_q));
      end
      if (tracked_long && u_arb.urgent_any && picks_q != '0) begin
        assert (8'(long_age_q) + 8'd8 <= 8'd9 * 8'(picks_q) + 8'(urgent_age_q));
      end
      if (tracked_urgent) begin
        assert (picks_q <= 3'd4);
      end
      if (tracked_offer && !tracked_long && !tracked_urgent) begin
        assert (8'(port_wait_q) <= 8'd4 + 8'(u_arb.port_wait_q[tracked_port]));
      end
      if (tracked_long) begin
        assert (8'(port_wait_q) <= 8'd8 + 8'(long_age_q));
      end
    end
  end

  // Arbiter invariants, which hold from reset and keep the induction to reachable states
  function automatic bit mask_ok(logic [NumPorts-1:0] mask);
    return ((mask << 1) & mask) == (mask << 1);
  endfunction

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert ((u_arb.urgent_q & (u_arb.urgent_q - 1'b1)) == '0);
      assert (mask_ok(u_arb.u_port_arb.mask_q) && mask_ok(u_arb.u_urgent_arb.mask_q));
      for (int port = 0; port < NumPorts; port++) begin
        assert (u_arb.port_wait_q[port] <= u_arb.PortWaitMax);
        assert (!u_arb.urgent_q[port] || u_arb.port_wait_q[port] == u_arb.PortWaitMax);
      end
    end
  end

endmodule
