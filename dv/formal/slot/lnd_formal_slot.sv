// Tag pipeline slot arbiter progress proof harness

module lnd_formal_slot
  import lnd_pkg::*;
  import lnd_slice_pkg::*;
#(
    parameter int CreditWidth = 6,
    parameter bit FixedSources = 1'b1,
    parameter int WalkBound = 9,
    parameter int PortBound = 11,
    parameter bit SharedBank = 1'b0
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic      [NumSources-1:0]                  src_valid,
    input logic      [NumSources-1:0][            2:0] src_set_low,
    input logic      [NumSources-1:0]                  src_rsp,
    input port_idx_t [NumSources-1:0]                  src_port,
    input halves_t   [NumSources-1:0]                  src_halves,
    input logic      [  NumPorts-1:0][CreditWidth-1:0] credit,
    // pipeline events the arbiter does not decide
    input logic                                        squash_s0,
    input logic                                        partial_s0,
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

  // Candidates use eight sets of all four banks; installs, walks and prefill answer nothing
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

  // Take the granted slot into S1; a port slot may be squashed or be a partial write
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
      partial_s1_q <= gnt_port_slot && !gnt_rsp && partial_s0;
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

  // The walker's offer and the followed request stay unchanged until granted; every other
  // candidate may change in any cycle
  logic [NumSources-1:0] offer_q;
  logic [NumSources-1:0][2:0] offer_set_q;
  logic [NumSources-1:0] offer_rsp_q;
  port_idx_t [NumSources-1:0] offer_port_q;
  halves_t [NumSources-1:0] offer_halves_q;

  always_ff @(posedge clk) begin
    offer_q <= src_valid & ~gnt & {NumSources{rst_n}};
    offer_set_q <= src_set_low;
    offer_rsp_q <= src_rsp;
    offer_port_q <= src_port;
    offer_halves_q <= src_halves;
  end

  always_comb begin
    for (int src = 0; src < NumSources; src++) begin
      if (offer_q[src] && (src == SrcWalk || src == SrcPort + int'(tracked_port))) begin
        assume (src_valid[src] && src_set_low[src] == offer_set_q[src]);
        assume (src_rsp[src] == offer_rsp_q[src] && src_port[src] == offer_port_q[src]);
        assume (src_halves[src] == offer_halves_q[src]);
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

endmodule
