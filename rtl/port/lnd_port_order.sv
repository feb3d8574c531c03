// Per-ID order lists

module lnd_port_order #(
    parameter  int Entries  = 64,
    localparam int IdxWidth = $clog2(Entries)
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              alloc_valid,
    input  logic [lnd_pkg::IdWidth-1:0]                       alloc_id,
    output logic                                              alloc_ready,
    output logic [        IdxWidth-1:0]                       alloc_idx,
    input  logic                                              release_valid,
    input  logic [        IdxWidth-1:0]                       release_idx,
    output logic [         Entries-1:0]                       entry_valid,
    output logic [         Entries-1:0]                       entry_head,
    output logic [         Entries-1:0][lnd_pkg::IdWidth-1:0] entry_id
);

  import lnd_pkg::*;

  logic [Entries-1:0] valid_q;
  logic [Entries-1:0] head_q;
  logic [Entries-1:0] tail_q;
  logic [Entries-1:0] has_next_q;
  logic [Entries-1:0][IdxWidth-1:0] next_q;
  logic [Entries-1:0][IdWidth-1:0] id_q;
  logic [Entries-1:0] tail_match;
  logic pred_exists;
  logic [Entries-1:0] promote_hot;

  // Find the lowest free entry
  always_comb begin
    alloc_idx = '0;
    for (int i = Entries - 1; i >= 0; i--) begin
      if (!valid_q[i]) begin
        alloc_idx = IdxWidth'(unsigned'(i));
      end
    end
  end
  assign alloc_ready = !(&valid_q);

  // Find the youngest entry of the same ID; one leaving this cycle does not count
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      tail_match[i] = valid_q[i] && tail_q[i] && (id_q[i] == alloc_id) &&
          !(release_valid && (release_idx == IdxWidth'(unsigned'(i))));
    end
  end
  assign pred_exists = |tail_match;

  // Promote the successor of a leaving entry. The successor is decoded from the index alone,
  // and the late release valid comes in last.
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      promote_hot[i] = has_next_q[release_idx] && (next_q[release_idx] == IdxWidth'(unsigned'(i)));
    end
  end

  // Update the lists. A leaving entry only drops its valid bit; its other flags are read
  // together with the valid bit and are set again when it is allocated, which keeps the late
  // release off most of the flops.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      has_next_q <= '0;
      next_q <= '0;
      id_q <= '0;
    end else begin
      for (int i = 0; i < Entries; i++) begin
        if (alloc_valid && (alloc_idx == IdxWidth'(unsigned'(i)))) begin
          valid_q[i] <= 1'b1;
          head_q[i] <= !pred_exists;
          tail_q[i] <= 1'b1;
          has_next_q[i] <= 1'b0;
          id_q[i] <= alloc_id;
        end else begin
          if (release_valid && (release_idx == IdxWidth'(unsigned'(i)))) begin
            valid_q[i] <= 1'b0;
          end
          if (alloc_valid && tail_match[i]) begin
            tail_q[i] <= 1'b0;
            has_next_q[i] <= 1'b1;
            next_q[i] <= alloc_idx;
          end
          if (release_valid && promote_hot[i]) begin
            head_q[i] <= 1'b1;
          end
        end
      end
    end
  end

  assign entry_valid = valid_q;
  assign entry_head = head_q;
  assign entry_id = id_q;

endmodule
