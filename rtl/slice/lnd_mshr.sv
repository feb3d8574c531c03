// Miss status holding registers

module lnd_mshr
  import lnd_pkg::*;
  import lnd_slice_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    // lookup at S1
    input  line_addr_t                         tag_mshr_lookup_addr_s1,
    output mshr_match_t                        mshr_tag_match_s1,
    output logic          [      NumMshrs-1:0] mshr_tag_open,
    // free entries
    output logic          [MshrCountWidth-1:0] mshr_tag_free_count,
    output mshr_idx_t                          mshr_tag_free_idx,
    // update at S2
    input  logic                               tag_mshr_op_valid_s2,
    input  mshr_op_t                           tag_mshr_op_s2,
    input  line_data_t                         tag_mshr_wdata_s2,
    input  line_strb_t                         tag_mshr_wstrb_s2,
    // line buffer read at S2
    input  mshr_idx_t                          tag_mshr_read_idx_s2,
    output line_data_t                         mshr_tag_read_data_s2,
    output logic                               mshr_tag_read_dirty_s2,
    output mshr_target_t                       mshr_tag_read_head_s2,
    output logic                               mshr_tag_read_last_s2,
    // install and replay slots
    output logic                               mshr_tag_install_valid,
    output mshr_install_t                      mshr_tag_install,
    input  logic                               tag_mshr_install_take_s0,
    output logic                               mshr_tag_replay_valid,
    output mshr_replay_t                       mshr_tag_replay,
    input  logic                               tag_mshr_replay_take_s0,
    input  logic                               tag_mshr_wake,
    input  logic          [      NumPorts-1:0] tag_mshr_credit_ok,
    output logic          [      NumPorts-1:0] mshr_tag_credit_wait,
    // write acknowledgements after an install
    output logic                               mshr_tag_ack_valid,
    output mshr_ack_t                          mshr_tag_ack,
    input  logic                               tag_mshr_ack_take,
    output logic          [      NumPorts-1:0] mshr_tag_ack_wait,
    // forwarding copy from the eviction buffer
    output logic                               mshr_evict_pin_valid,
    output evict_idx_t                         mshr_evict_pin_idx,
    output logic                               mshr_evict_copy_valid,
    output evict_idx_t                         mshr_evict_copy_idx,
    output mshr_idx_t                          mshr_evict_copy_mshr,
    input  logic                               evict_mshr_copy_valid,
    input  mshr_idx_t                          evict_mshr_copy_mshr,
    input  line_data_t                         evict_mshr_copy_data,
    // fills
    output logic                               mshr_evict_ar_valid,
    input  logic                               evict_mshr_ar_ready,
    output line_addr_t                         mshr_evict_ar_addr,
    output mshr_idx_t                          mshr_evict_ar_id,
    input  logic                               evict_mshr_r_valid,
    input  mshr_idx_t                          evict_mshr_r_id,
    input  logic                               evict_mshr_r_beat,
    input  logic          [     DataWidth-1:0] evict_mshr_r_data,
    input  logic                               evict_mshr_r_err
);

  typedef logic [NumPorts-1:0] port_mask_t;
  typedef logic [TargetIdxWidth-1:0] target_idx_t;

  logic          [      NumMshrs-1:0] entry_valid;
  logic          [      NumMshrs-1:0] entry_busy;
  logic          [      NumMshrs-1:0] entry_op_frees;
  logic          [      NumMshrs-1:0] entry_ack_req;
  target_idx_t   [      NumMshrs-1:0] entry_ack_slot;
  mshr_target_t  [      NumMshrs-1:0] entry_ack_target;
  logic          [      NumMshrs-1:0] entry_ack_frees;
  line_addr_t    [      NumMshrs-1:0] entry_line_addr;
  way_idx_t      [      NumMshrs-1:0] entry_way;
  part_id_t      [      NumMshrs-1:0] entry_part;
  logic          [      NumMshrs-1:0] entry_allocating;
  logic          [      NumMshrs-1:0] entry_fill_err;
  logic          [      NumMshrs-1:0] entry_open;
  logic          [      NumMshrs-1:0] entry_full;
  logic          [      NumMshrs-1:0] entry_installed;
  logic          [      NumPorts-1:0] entry_read_ports   [NumMshrs];
  logic          [      NumMshrs-1:0] entry_install_req;
  logic          [      NumMshrs-1:0] entry_replay_req;
  logic          [      NumMshrs-1:0] entry_ar_req;
  logic          [      NumMshrs-1:0] entry_copy_req;
  evict_idx_t    [      NumMshrs-1:0] entry_evict_idx;
  mshr_target_t  [      NumMshrs-1:0] entry_head;
  port_mask_t    [      NumMshrs-1:0] entry_head_credit;
  logic          [      NumMshrs-1:0] entry_last;
  line_data_t    [      NumMshrs-1:0] entry_data;
  logic          [      NumMshrs-1:0] entry_dirty;

  logic          [      NumMshrs-1:0] op_sel;
  logic          [      NumMshrs-1:0] install_offer_q;
  logic          [      NumMshrs-1:0] replay_offer_q;
  logic          [      NumMshrs-1:0] ar_offer_q;
  logic          [      NumMshrs-1:0] install_take_sel;
  logic          [      NumMshrs-1:0] replay_take_sel;
  logic          [      NumMshrs-1:0] ar_grant_sel;
  logic          [      NumMshrs-1:0] copy_grant_sel;
  logic          [      NumMshrs-1:0] r_sel;
  logic          [      NumMshrs-1:0] copy_sel;
  logic          [      NumMshrs-1:0] lookup_hit;

  logic          [MshrCountWidth-1:0] free_count_q;
  logic                               alloc_s2;
  logic                               retire_s2;
  logic                               retire_ack;
  logic          [MshrCountWidth-1:0] free_base;

  logic                               ack_valid_q;
  mshr_ack_t                          ack_q;
  logic          [      NumMshrs-1:0] ack_offer_q;
  logic          [      NumMshrs-1:0] ack_req;
  logic          [      NumMshrs-1:0] ack_gnt;
  logic          [      NumMshrs-1:0] ack_take_sel;
  mshr_ack_t                          ack_next;
  logic          [      NumPorts-1:0] ack_wait_q;

  logic                               install_valid_q;
  mshr_install_t                      install_q;
  logic                               install_load;
  logic          [      NumMshrs-1:0] install_req;
  logic          [      NumMshrs-1:0] install_gnt;
  mshr_install_t                      install_next;

  logic                               replay_valid_q;
  mshr_replay_t                       replay_q;
  port_mask_t                         replay_credit_q;
  logic                               replay_offer_ok;
  logic                               replay_load;
  logic          [      NumMshrs-1:0] replay_servable;
  port_mask_t                         replay_next_credit;
  logic          [      NumMshrs-1:0] replay_req;
  logic          [      NumPorts-1:0] credit_wait_d;
  logic          [      NumPorts-1:0] credit_wait_q;
  logic          [      NumMshrs-1:0] replay_gnt;
  mshr_replay_t                       replay_next;

  logic                               ar_valid_q;
  mshr_idx_t                          ar_idx_q;
  line_addr_t                         ar_addr_q;
  logic                               ar_load;
  logic          [      NumMshrs-1:0] ar_req;
  logic          [      NumMshrs-1:0] ar_gnt;
  mshr_idx_t                          ar_next_idx;
  line_addr_t                         ar_next_addr;

  logic          [      NumMshrs-1:0] copy_gnt;
  mshr_idx_t                          copy_gnt_idx;
  evict_idx_t                         copy_gnt_evict_idx;

  // Encode a one-hot vector
  function automatic mshr_idx_t encode(logic [NumMshrs-1:0] onehot);
    mshr_idx_t idx;
    idx = '0;
    for (int i = 0; i < NumMshrs; i++) begin
      if (onehot[i]) begin
        idx = idx | mshr_idx_t'(i);
      end
    end
    return idx;
  endfunction

  // Steer per-entry events
  always_comb begin
    for (int i = 0; i < NumMshrs; i++) begin
      op_sel[i] = tag_mshr_op_valid_s2 && (tag_mshr_op_s2.idx == mshr_idx_t'(i)) &&
          (tag_mshr_op_s2.op != MshrOpNone);
      install_take_sel[i] = tag_mshr_install_take_s0 && (install_q.idx == mshr_idx_t'(i));
      replay_take_sel[i] = tag_mshr_replay_take_s0 && (replay_q.idx == mshr_idx_t'(i));
      ar_grant_sel[i] = evict_mshr_ar_ready && ar_offer_q[i];
      copy_grant_sel[i] = copy_gnt[i];
      r_sel[i] = evict_mshr_r_valid && (evict_mshr_r_id == mshr_idx_t'(i));
      copy_sel[i] = evict_mshr_copy_valid && (evict_mshr_copy_mshr == mshr_idx_t'(i));
      ack_take_sel[i] = tag_mshr_ack_take && ack_offer_q[i];
    end
  end

  // Instantiate the entries
  for (genvar i = 0; i < NumMshrs; i++) begin : g_entry
    lnd_mshr_entry u_entry (
        .clk                      (clk),
        .rst_n                    (rst_n),
        .tag_entry_op_valid_s2    (op_sel[i]),
        .tag_entry_op_s2          (tag_mshr_op_s2),
        .tag_entry_wdata_s2       (tag_mshr_wdata_s2),
        .tag_entry_wstrb_s2       (tag_mshr_wstrb_s2),
        .tag_entry_install_take_s0(install_take_sel[i]),
        .tag_entry_replay_take_s0 (replay_take_sel[i]),
        .tag_entry_wake           (tag_mshr_wake),
        .mshr_entry_ack_take      (ack_take_sel[i]),
        .mshr_entry_ack_slot      (ack_q.slot),
        .mshr_entry_ar_grant      (ar_grant_sel[i]),
        .mshr_entry_copy_grant    (copy_grant_sel[i]),
        .evict_entry_r_valid      (r_sel[i]),
        .evict_entry_r_beat       (evict_mshr_r_beat),
        .evict_entry_r_data       (evict_mshr_r_data),
        .evict_entry_r_err        (evict_mshr_r_err),
        .evict_entry_copy_valid   (copy_sel[i]),
        .evict_entry_copy_data    (evict_mshr_copy_data),
        .entry_mshr_valid         (entry_valid[i]),
        .entry_mshr_busy          (entry_busy[i]),
        .entry_mshr_line_addr     (entry_line_addr[i]),
        .entry_mshr_way           (entry_way[i]),
        .entry_mshr_part          (entry_part[i]),
        .entry_mshr_allocating    (entry_allocating[i]),
        .entry_mshr_fill_err      (entry_fill_err[i]),
        .entry_mshr_open          (entry_open[i]),
        .entry_mshr_full          (entry_full[i]),
        .entry_mshr_installed     (entry_installed[i]),
        .entry_mshr_read_ports    (entry_read_ports[i]),
        .entry_mshr_install_req   (entry_install_req[i]),
        .entry_mshr_replay_req    (entry_replay_req[i]),
        .entry_mshr_ar_req        (entry_ar_req[i]),
        .entry_mshr_copy_req      (entry_copy_req[i]),
        .entry_mshr_evict_idx     (entry_evict_idx[i]),
        .entry_mshr_head          (entry_head[i]),
        .entry_mshr_head_credit   (entry_head_credit[i]),
        .entry_mshr_last          (entry_last[i]),
        .entry_mshr_op_frees      (entry_op_frees[i]),
        .entry_mshr_ack_req       (entry_ack_req[i]),
        .entry_mshr_ack_slot      (entry_ack_slot[i]),
        .entry_mshr_ack_target    (entry_ack_target[i]),
        .entry_mshr_ack_frees     (entry_ack_frees[i]),
        .entry_mshr_data          (entry_data[i]),
        .entry_mshr_dirty         (entry_dirty[i])
    );
  end

  // Look up the line at S1
  always_comb begin
    for (int i = 0; i < NumMshrs; i++) begin
      lookup_hit[i] = entry_valid[i] && (entry_line_addr[i] == tag_mshr_lookup_addr_s1);
    end
    mshr_tag_match_s1.hit = |lookup_hit;
    mshr_tag_match_s1.idx = encode(lookup_hit);
    mshr_tag_match_s1.open = |(lookup_hit & entry_open);
    mshr_tag_match_s1.full = |(lookup_hit & entry_full);
    mshr_tag_match_s1.installed = |(lookup_hit & entry_installed);
    mshr_tag_match_s1.read_ports = '0;
    for (int i = 0; i < NumMshrs; i++) begin
      if (lookup_hit[i]) begin
        mshr_tag_match_s1.read_ports = mshr_tag_match_s1.read_ports | entry_read_ports[i];
      end
    end
  end

  assign mshr_tag_open = entry_open;

  // Find the lowest free entry
  always_comb begin
    mshr_tag_free_idx = '0;
    for (int i = NumMshrs - 1; i >= 0; i--) begin
      if (!entry_busy[i]) begin
        mshr_tag_free_idx = mshr_idx_t'(i);
      end
    end
  end

  // Count free entries. An entry frees at the slot that serves its last target, or when its
  // last acknowledgement is sent after that.
  assign alloc_s2 = tag_mshr_op_valid_s2 && (tag_mshr_op_s2.op == MshrOpAlloc);
  assign retire_s2 = tag_mshr_op_valid_s2 &&
      (tag_mshr_op_s2.op inside {MshrOpPop, MshrOpInstalled, MshrOpInstallAck}) &&
      entry_op_frees[tag_mshr_op_s2.idx];
  assign retire_ack = tag_mshr_ack_take && entry_ack_frees[ack_q.idx];

  // Add the acknowledgement retire first, so that the S2 decision only selects a step
  assign free_base = free_count_q + MshrCountWidth'(retire_ack);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_count_q <= MshrCountWidth'(NumMshrs);
    end else if (alloc_s2 != retire_s2) begin
      free_count_q <= alloc_s2 ? free_base - 1'b1 : free_base + 1'b1;
    end else begin
      free_count_q <= free_base;
    end
  end

  assign mshr_tag_free_count = free_count_q;

  // Read a line buffer at S2
  assign mshr_tag_read_data_s2 = entry_data[tag_mshr_read_idx_s2];
  assign mshr_tag_read_dirty_s2 = entry_dirty[tag_mshr_read_idx_s2];
  assign mshr_tag_read_head_s2 = entry_head[tag_mshr_read_idx_s2];
  assign mshr_tag_read_last_s2 = entry_last[tag_mshr_read_idx_s2];

  // Offer one install, held until the pipeline takes it. The arbiter passes over the entry on
  // offer, kept one-hot, even when it is not taken, so that the take only enables the slot
  // register.
  assign install_load = !install_valid_q || tag_mshr_install_take_s0;
  assign install_req = entry_install_req & ~install_offer_q;

  lnd_arb_rr #(
      .NumReq(NumMshrs)
  ) u_install_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (install_req),
      .advance(install_load),
      .gnt    (install_gnt)
  );

  always_comb begin
    install_next = '0;
    for (int i = 0; i < NumMshrs; i++) begin
      if (install_gnt[i]) begin
        install_next.idx       = install_next.idx | mshr_idx_t'(i);
        install_next.line_addr = install_next.line_addr | entry_line_addr[i];
        install_next.way       = install_next.way | entry_way[i];
        install_next.part      = install_next.part | entry_part[i];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      install_valid_q <= 1'b0;
      install_offer_q <= '0;
      install_q       <= '0;
    end else if (install_load) begin
      install_valid_q <= |install_req;
      install_offer_q <= install_gnt;
      install_q       <= install_next;
    end
  end

  assign mshr_tag_install_valid = install_valid_q;
  assign mshr_tag_install = install_q;

  // Offer one replay among the entries whose head target can be served now. A read needs
  // response credit on its port. An offer whose port has lost its credit is withdrawn and
  // another one picked, so that a port that stops taking R data holds back only its own reads.
  always_comb begin
    for (int i = 0; i < NumMshrs; i++) begin
      replay_servable[i] = entry_replay_req[i] && !(|(entry_head_credit[i] & ~tag_mshr_credit_ok));
    end
  end

  // Claim the credit of a port whose read replay waits for it, so that the port's own queued
  // reads cannot take each returned beat first and starve the replay. The claim ends when the
  // credit is there, and the replay then wins the slot by its priority.
  always_comb begin
    credit_wait_d = '0;
    for (int i = 0; i < NumMshrs; i++) begin
      if (entry_replay_req[i]) begin
        credit_wait_d = credit_wait_d | entry_head_credit[i];
      end
    end
    credit_wait_d = credit_wait_d & ~tag_mshr_credit_ok;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_wait_q <= '0;
    end else begin
      credit_wait_q <= credit_wait_d;
    end
  end

  assign mshr_tag_credit_wait = credit_wait_q;

  assign replay_offer_ok = replay_valid_q && !(|(replay_credit_q & ~tag_mshr_credit_ok));
  assign replay_load = !replay_offer_ok || tag_mshr_replay_take_s0;
  assign replay_req = replay_servable & ~replay_offer_q;

  lnd_arb_rr #(
      .NumReq(NumMshrs)
  ) u_replay_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (replay_req),
      .advance(replay_load),
      .gnt    (replay_gnt)
  );

  always_comb begin
    replay_next = '0;
    replay_next_credit = '0;
    for (int i = 0; i < NumMshrs; i++) begin
      if (replay_gnt[i]) begin
        replay_next.idx        = replay_next.idx | mshr_idx_t'(i);
        replay_next.line_addr  = replay_next.line_addr | entry_line_addr[i];
        replay_next.way        = replay_next.way | entry_way[i];
        replay_next.allocating = replay_next.allocating | entry_allocating[i];
        replay_next.fill_err   = replay_next.fill_err | entry_fill_err[i];
        replay_next.last       = replay_next.last | entry_last[i];
        replay_next.target     = replay_next.target | entry_head[i];
        replay_next_credit     = replay_next_credit | entry_head_credit[i];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_valid_q  <= 1'b0;
      replay_offer_q  <= '0;
      replay_credit_q <= '0;
      replay_q        <= '0;
    end else if (replay_load) begin
      replay_valid_q  <= |replay_req;
      replay_offer_q  <= replay_gnt;
      replay_credit_q <= replay_next_credit;
      replay_q        <= replay_next;
    end
  end

  assign mshr_tag_replay_valid = replay_offer_ok;
  assign mshr_tag_replay = replay_q;

  // Offer one write acknowledgement per cycle, picked a cycle ahead among the entries not on
  // offer. An offer that cannot leave because S6 acknowledges on its port is dropped and picked
  // again later, so it holds back no other port.
  assign ack_req = entry_ack_req & ~ack_offer_q;

  lnd_arb_rr #(
      .NumReq(NumMshrs)
  ) u_ack_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (ack_req),
      .advance(1'b1),
      .gnt    (ack_gnt)
  );

  always_comb begin
    ack_next = '0;
    for (int i = 0; i < NumMshrs; i++) begin
      if (ack_gnt[i]) begin
        ack_next.idx  = ack_next.idx | mshr_idx_t'(i);
        ack_next.slot = ack_next.slot | entry_ack_slot[i];
        ack_next.port = ack_next.port | entry_ack_target[i].port;
        ack_next.tag  = ack_next.tag | entry_ack_target[i].tag;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_valid_q <= 1'b0;
      ack_offer_q <= '0;
      ack_q       <= '0;
    end else begin
      ack_valid_q <= |ack_req;
      ack_offer_q <= ack_gnt;
      ack_q       <= ack_next;
    end
  end

  assign mshr_tag_ack_valid = ack_valid_q;
  assign mshr_tag_ack = ack_q;

  // Mark a port whose acknowledgement could not leave until one of its acknowledgements has
  // left, so that S0 holds the port's writes and their S6 acknowledgements make room
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_wait_q <= '0;
    end else if (ack_valid_q) begin
      ack_wait_q[ack_q.port] <= !tag_mshr_ack_take;
    end
  end

  assign mshr_tag_ack_wait = ack_wait_q;

  // Send fill reads, each held until accepted
  assign ar_load = !ar_valid_q || evict_mshr_ar_ready;
  assign ar_req = entry_ar_req & ~ar_offer_q;

  lnd_arb_rr #(
      .NumReq(NumMshrs)
  ) u_ar_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (ar_req),
      .advance(ar_load),
      .gnt    (ar_gnt)
  );

  always_comb begin
    ar_next_idx  = '0;
    ar_next_addr = '0;
    for (int i = 0; i < NumMshrs; i++) begin
      if (ar_gnt[i]) begin
        ar_next_idx  = ar_next_idx | mshr_idx_t'(i);
        ar_next_addr = ar_next_addr | entry_line_addr[i];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
      ar_offer_q <= '0;
      ar_idx_q   <= '0;
      ar_addr_q  <= '0;
    end else if (ar_load) begin
      ar_valid_q <= |ar_req;
      ar_offer_q <= ar_gnt;
      ar_idx_q   <= ar_next_idx;
      ar_addr_q  <= ar_next_addr;
    end
  end

  assign mshr_evict_ar_valid = ar_valid_q;
  assign mshr_evict_ar_addr  = ar_addr_q;
  assign mshr_evict_ar_id    = ar_idx_q;

  // Send copy requests, one per cycle
  lnd_arb_rr #(
      .NumReq(NumMshrs)
  ) u_copy_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (entry_copy_req),
      .advance(1'b1),
      .gnt    (copy_gnt)
  );

  always_comb begin
    copy_gnt_idx       = '0;
    copy_gnt_evict_idx = '0;
    for (int i = 0; i < NumMshrs; i++) begin
      if (copy_gnt[i]) begin
        copy_gnt_idx       = copy_gnt_idx | mshr_idx_t'(i);
        copy_gnt_evict_idx = copy_gnt_evict_idx | entry_evict_idx[i];
      end
    end
  end

  assign mshr_evict_copy_valid = |entry_copy_req;
  assign mshr_evict_copy_idx = copy_gnt_evict_idx;
  assign mshr_evict_copy_mshr = copy_gnt_idx;

  // Pin the eviction entry a miss copies from
  assign mshr_evict_pin_valid = tag_mshr_op_valid_s2 &&
      ((tag_mshr_op_s2.op == MshrOpAlloc) || (tag_mshr_op_s2.op == MshrOpRearm)) &&
      (tag_mshr_op_s2.fill == FillCopy);
  assign mshr_evict_pin_idx = tag_mshr_op_s2.evict_idx;

endmodule
