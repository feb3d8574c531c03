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

  logic [   NumSources-1:0] eligible;
  logic [     NumPorts-1:0] port_req;
  logic [     NumPorts-1:0] port_gnt;
  logic                     port_any;
  logic                     walk_urgent;
  logic                     walk_first;
  logic                     fixed_taken;
  logic [WalkWaitWidth-1:0] walk_wait_q;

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

  // Port queues in turn
  lnd_arb_rr #(
      .NumReq(NumPorts)
  ) u_port_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (port_req),
      .advance(!fixed_taken),
      .gnt    (port_gnt)
  );

  // Walker when urgent, installs, replays, walker when idle, prefill, ports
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
