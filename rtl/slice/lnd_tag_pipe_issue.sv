// Tag pipeline S0 slot choice

module lnd_tag_pipe_issue
  import lnd_pkg::*;
  import lnd_slice_pkg::*;
#(
    parameter int SetsPerSlice = 1024,
    parameter int CreditWidth = 6,
    localparam int SetBits = $clog2(SetsPerSlice)
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            clear_issue_done,
    // candidates
    input  logic          [  NumPorts-1:0]                  xbar_issue_req_valid,
    input  line_req_t     [  NumPorts-1:0]                  xbar_issue_req,
    input  logic                                            mshr_issue_install_valid,
    input  mshr_install_t                                   mshr_issue_install,
    input  logic                                            mshr_issue_replay_valid,
    input  mshr_replay_t                                    mshr_issue_replay,
    input  logic          [  NumPorts-1:0]                  mshr_issue_credit_wait,
    input  logic          [  NumPorts-1:0]                  mshr_issue_ack_wait,
    input  logic                                            walk_issue_valid,
    input  walk_slot_t                                      walk_issue_slot,
    input  logic                                            pf_issue_valid,
    input  pf_req_t                                         pf_issue_req,
    // queue holds and response credits
    input  logic          [  NumPorts-1:0]                  flow_issue_port_ready,
    input  logic                                            flow_issue_pf_ready,
    input  logic          [  NumPorts-1:0][CreditWidth-1:0] flow_issue_credit,
    // slots ahead
    input  logic                                            pipe_issue_valid_s1,
    input  set_idx_t                                        pipe_issue_set_s1,
    input  logic                                            pipe_issue_two_beats_s1,
    input  port_idx_t                                       pipe_issue_port_s1,
    input  logic          [           4:0]                  pipe_issue_rmw_valid,
    input  set_idx_t      [           4:0]                  pipe_issue_rmw_set,
    input  logic                                            pipe_issue_rmw_valid_s3,
    input  bank_idx_t                                       pipe_issue_rmw_bank_s3,
    input  logic                                            pipe_issue_reject_s2,
    input  port_idx_t                                       pipe_issue_port_s2,
    input  set_idx_t                                        pipe_issue_set_s2,
    // empty slot asked for by the read-out lane
    input  logic                                            out_issue_offer,
    input  set_idx_t                                        out_issue_set,
    // chosen slot
    output logic          [NumSources-1:0]                  issue_pipe_gnt_s0,
    output logic                                            issue_pipe_valid_s0,
    output logic                                            issue_pipe_squash_s0,
    output logic          [NumSources-1:0]                  issue_pipe_rsp_s0,
    output port_idx_t     [NumSources-1:0]                  issue_pipe_port_s0,
    output halves_t       [NumSources-1:0]                  issue_pipe_halves_s0,
    output slot_t                                           issue_pipe_slot_s0,
    output slot_data_t                                      issue_pipe_slot_data_s0,
    output logic          [   SetBits-1:0]                  issue_pipe_set_s0,
    output logic                                            issue_pipe_fwd_hit_s0
);

  logic     [NumSources-1:0] src_offer_s0;
  logic     [NumSources-1:0] src_valid_s0;
  set_idx_t [NumSources-1:0] src_set_s0;
  logic     [NumSources-1:0] src_partial_s0;
  logic     [NumSources-1:0] gnt_s0;

  function automatic set_idx_t set_idx(line_addr_t line_addr);
    return set_of(line_addr, SetBits);
  endfunction

  // Place a walked set where a slot keeps its line address
  function automatic line_addr_t set_line(set_idx_t set);
    line_addr_t line_addr;
    line_addr = '0;
    line_addr[2+:SetIdxWidth] = set;
    return line_addr;
  endfunction

  // Gather the candidates: install, replay, walk, prefill, then the port queues
  always_comb begin
    src_partial_s0 = '0;

    src_offer_s0[SrcInstall] = mshr_issue_install_valid;
    src_set_s0[SrcInstall] = set_idx(mshr_issue_install.line_addr);
    issue_pipe_rsp_s0[SrcInstall] = 1'b0;
    issue_pipe_port_s0[SrcInstall] = '0;
    issue_pipe_halves_s0[SrcInstall] = '0;

    src_offer_s0[SrcReplay] = mshr_issue_replay_valid;
    src_set_s0[SrcReplay] = set_idx(mshr_issue_replay.line_addr);
    issue_pipe_rsp_s0[SrcReplay] = !mshr_issue_replay.target.write &&
        !mshr_issue_replay.target.prefill;
    issue_pipe_port_s0[SrcReplay] = mshr_issue_replay.target.port;
    issue_pipe_halves_s0[SrcReplay] = mshr_issue_replay.target.halves;

    // The read-out lane offers on the walker's source, ahead of the walker
    src_offer_s0[SrcWalk] = out_issue_offer || walk_issue_valid;
    src_set_s0[SrcWalk] = out_issue_offer ? out_issue_set : set_idx(set_line(walk_issue_slot.set));
    issue_pipe_rsp_s0[SrcWalk] = 1'b0;
    issue_pipe_port_s0[SrcWalk] = '0;
    issue_pipe_halves_s0[SrcWalk] = '0;

    src_offer_s0[SrcPrefill] = pf_issue_valid && flow_issue_pf_ready;
    src_set_s0[SrcPrefill] = set_idx(pf_issue_req.line_addr);
    issue_pipe_rsp_s0[SrcPrefill] = 1'b0;
    issue_pipe_port_s0[SrcPrefill] = '0;
    issue_pipe_halves_s0[SrcPrefill] = '0;

    for (int port = 0; port < NumPorts; port++) begin
      // Hold a read back while a replay of its port waits for the credit, so
      // that the credit the port returns collects for the replay. Hold a write
      // back while an MSHR acknowledgement of its port waits, so that S6 leaves
      // the port's acknowledge output free for it.
      src_offer_s0[SrcPort+port] = xbar_issue_req_valid[port] && flow_issue_port_ready[port] &&
          !(mshr_issue_credit_wait[port] && !xbar_issue_req[port].hdr.write) &&
          !(mshr_issue_ack_wait[port] && xbar_issue_req[port].hdr.write);
      src_set_s0[SrcPort+port] = set_idx(xbar_issue_req[port].hdr.line_addr);
      issue_pipe_rsp_s0[SrcPort+port] = !xbar_issue_req[port].hdr.write;
      issue_pipe_port_s0[SrcPort+port] = port_idx_t'(port);
      issue_pipe_halves_s0[SrcPort+port] = xbar_issue_req[port].hdr.halves;
      src_partial_s0[SrcPort+port] = xbar_issue_req[port].hdr.write &&
          xbar_issue_req[port].hdr.partial;
    end
  end

  assign src_valid_s0 = src_offer_s0;

  // Arbitrate
  lnd_tag_pipe_arb #(
      .CreditWidth(CreditWidth)
  ) u_arb (
      .clk                  (clk),
      .rst_n                (rst_n),
      .clear_arb_done       (clear_issue_done),
      .src_arb_valid_s0     (src_valid_s0),
      .src_arb_set_s0       (src_set_s0),
      .src_arb_rsp_s0       (issue_pipe_rsp_s0),
      .src_arb_port_s0      (issue_pipe_port_s0),
      .src_arb_halves_s0    (issue_pipe_halves_s0),
      .src_arb_partial_s0   (src_partial_s0),
      .credit_arb_count     (flow_issue_credit),
      .pipe_arb_valid_s1    (pipe_issue_valid_s1),
      .pipe_arb_set_s1      (pipe_issue_set_s1),
      .pipe_arb_two_beats_s1(pipe_issue_two_beats_s1),
      .pipe_arb_port_s1     (pipe_issue_port_s1),
      .pipe_arb_rmw_valid   (pipe_issue_rmw_valid),
      .pipe_arb_rmw_set     (pipe_issue_rmw_set),
      .pipe_arb_rmw_valid_s3(pipe_issue_rmw_valid_s3),
      .pipe_arb_rmw_bank_s3 (pipe_issue_rmw_bank_s3),
      .arb_pipe_gnt_s0      (gnt_s0),
      .arb_pipe_valid_s0    (issue_pipe_valid_s0)
  );

  assign issue_pipe_gnt_s0 = gnt_s0;

  // Build the S0 slot from the winner
  always_comb begin
    issue_pipe_slot_s0 = '0;
    issue_pipe_slot_data_s0 = '0;
    if (gnt_s0[SrcInstall]) begin
      issue_pipe_slot_s0.kind = SlotInstall;
      issue_pipe_slot_s0.hdr.line_addr = mshr_issue_install.line_addr;
      issue_pipe_slot_s0.hdr.part = mshr_issue_install.part;
      issue_pipe_slot_s0.mshr = mshr_issue_install.idx;
      issue_pipe_slot_s0.way = mshr_issue_install.way;
    end else if (gnt_s0[SrcReplay]) begin
      issue_pipe_slot_s0.kind = SlotReplay;
      issue_pipe_slot_s0.port = mshr_issue_replay.target.port;
      issue_pipe_slot_s0.hdr.line_addr = mshr_issue_replay.line_addr;
      issue_pipe_slot_s0.hdr.tag = mshr_issue_replay.target.tag;
      issue_pipe_slot_s0.hdr.halves = mshr_issue_replay.target.halves;
      issue_pipe_slot_s0.hdr.consume_once = mshr_issue_replay.target.consume_once;
      issue_pipe_slot_s0.mshr = mshr_issue_replay.idx;
      issue_pipe_slot_s0.way = mshr_issue_replay.way;
      issue_pipe_slot_s0.ack = mshr_issue_replay.target.write;
      issue_pipe_slot_s0.prefill = mshr_issue_replay.target.prefill;
      issue_pipe_slot_s0.last = mshr_issue_replay.last;
      issue_pipe_slot_s0.fill_err = mshr_issue_replay.fill_err;
      issue_pipe_slot_s0.buffered = !mshr_issue_replay.allocating;
    end else if (gnt_s0[SrcWalk]) begin
      issue_pipe_slot_s0.kind = SlotWalk;
      issue_pipe_slot_s0.hdr.line_addr = set_line(walk_issue_slot.set);
      issue_pipe_slot_s0.hdr.mask = walk_issue_slot.ways;
      issue_pipe_slot_s0.again = walk_issue_slot.again;
    end else if (gnt_s0[SrcPrefill]) begin
      issue_pipe_slot_s0.kind = SlotPrefill;
      issue_pipe_slot_s0.hdr.line_addr = pf_issue_req.line_addr;
      issue_pipe_slot_s0.hdr.part = pf_issue_req.part;
      issue_pipe_slot_s0.hdr.mask = pf_issue_req.mask;
    end else begin
      for (int port = 0; port < NumPorts; port++) begin
        if (gnt_s0[SrcPort+port]) begin
          issue_pipe_slot_s0.kind = SlotPort;
          issue_pipe_slot_s0.port = port_idx_t'(port);
          issue_pipe_slot_s0.hdr = xbar_issue_req[port].hdr;
          issue_pipe_slot_data_s0.data = xbar_issue_req[port].data;
          issue_pipe_slot_data_s0.strb = xbar_issue_req[port].strb;
        end
      end
    end
  end

  // Select the RAM address straight from the one-hot grant
  always_comb begin
    issue_pipe_set_s0 = '0;
    for (int src = 0; src < NumSources; src++) begin
      issue_pipe_set_s0 = issue_pipe_set_s0 | (gnt_s0[src] ? src_set_s0[src][SetBits-1:0] : '0);
    end
  end

  // A reject at S2 squashes the younger slot of its queue in S0
  always_comb begin
    issue_pipe_squash_s0 = 1'b0;
    for (int port = 0; port < NumPorts; port++) begin
      if (gnt_s0[SrcPort+port] && (pipe_issue_port_s2 == port_idx_t'(port))) begin
        issue_pipe_squash_s0 = pipe_issue_reject_s2;
      end
    end
  end

  // Compare every candidate's set with the S2 set, then take the winner's
  always_comb begin
    issue_pipe_fwd_hit_s0 = 1'b0;
    for (int src = 0; src < NumSources; src++) begin
      issue_pipe_fwd_hit_s0 = issue_pipe_fwd_hit_s0 ||
          (gnt_s0[src] && (src_set_s0[src] == pipe_issue_set_s2));
    end
  end

endmodule
