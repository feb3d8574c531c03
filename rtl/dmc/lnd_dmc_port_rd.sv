// DRAM controller port read side

module lnd_dmc_port_rd
  import lnd_dmc_pkg::*;
  import lnd_dmc_port_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           core_up,
    input  logic                                           purge_active,
    // Decoded AR
    input  logic                                           ar_head_valid,
    input  burst_t                                         ar_head,
    output logic                                           ar_head_pop,
    // Crossings
    output logic     [NumChannels-1:0]                     port_xing_ar_valid,
    output ar_req_t  [NumChannels-1:0]                     port_xing_ar,
    input  logic     [NumChannels-1:0]                     xing_port_ar_ready,
    input  logic                                           xing_port_rd_valid,
    input  rd_line_t                                       xing_port_rd,
    output logic                                           port_xing_rd_ready,
    // AXI4 R
    output logic                                           s_axi_rvalid,
    input  logic                                           s_axi_rready,
    output logic     [    IdWidth-1:0]                     s_axi_rid,
    output logic     [  DataWidth-1:0]                     s_axi_rdata,
    output logic     [            1:0]                     s_axi_rresp,
    output logic                                           s_axi_rlast,
    // State seen by the checker
    output logic     [  ReadSlots-1:0]                     slot_free,
    output logic     [  ReadSlots-1:0]                     slot_to_dram,
    output logic     [  ReadSlots-1:0]                     slot_head,
    output logic                                           line_held,
    output axi_id_t                                        line_held_id,
    output logic     [     NumIds-1:0]                     id_listed,
    output logic     [     NumIds-1:0][ReadCountWidth-1:0] id_count
);

  localparam int SlotGroupSize = 8;
  localparam int SlotGroups = ReadSlots / SlotGroupSize;
  localparam int SlotGroupBits = $clog2(SlotGroupSize);

  // Slots: one per burst from its AR to its first R beat
  logic [ReadSlots-1:0] slot_free_q;
  logic [ReadSlots-1:0] slot_to_dram_q;
  logic [ReadSlots-1:0] slot_head_q;
  read_slot_t slot_next_q[ReadSlots];
  beat_walk_t slot_walk_q[ReadSlots];
  logic [1:0] slot_resp_q[ReadSlots];

  // Per ID: order list of its slots, and its reads in a channel
  logic [NumIds-1:0] id_listed_q;
  read_slot_t id_first_q[NumIds];
  read_slot_t id_last_q[NumIds];
  logic [ReadCountWidth-1:0] id_count_q[NumIds];
  chan_idx_t id_chan_q[NumIds];

  // R crossing head register
  logic xing_line_valid_q;
  rd_line_t xing_line_q;
  logic xing_line_load;

  // R beat walk
  logic r_active_q;
  logic r_to_dram_q;
  axi_id_t r_id_q;
  line_offset_t r_offset_q;
  logic [7:0] r_left_q;
  logic [2:0] r_size_q;
  logic r_wrap_q;
  line_offset_t r_wrap_mask_q;
  logic [1:0] r_resp_q;
  line_data_t r_line_q;
  logic prefer_error_q;

  // AXI R register
  logic r_valid_q;
  axi_id_t r_out_id_q;
  logic [DataWidth-1:0] r_out_data_q;
  logic [1:0] r_out_resp_q;
  logic r_out_last_q;

  logic any_free;
  read_slot_t alloc_slot;
  logic head_to_dram;
  logic id_clear;
  logic alloc;

  logic [ReadSlots-1:0] error_ready;
  logic any_error;
  read_slot_t error_slot;
  read_slot_t line_slot;
  logic line_ready;
  logic beat_load;
  logic last_load;
  logic engine_free;
  logic take_line;
  logic take_error;
  logic start;
  read_slot_t start_slot;
  beat_walk_t start_walk;
  beat_walk_t line_walk;
  beat_walk_t error_walk;
  logic line_single;
  logic error_single;
  axi_id_t pop_id;
  logic pop_single;
  read_slot_t pop_next;
  logic [DataWidth-1:0] beat_data;
  logic [NumIds-1:0] id_alloc_hit;
  logic [NumIds-1:0] id_pop_hit;
  logic [NumIds-1:0] id_line_hit;

  // Lowest set bit of a slot vector. Search groups of eight side by side and then pick the
  // group, because synthesis builds one long chain from a plain search over all slots.
  function automatic read_slot_t first_slot(logic [ReadSlots-1:0] vec);
    logic [SlotGroups-1:0] group_any;
    logic [SlotGroupBits-1:0] group_low[SlotGroups];
    read_slot_t index;
    for (int group = 0; group < SlotGroups; group++) begin
      group_any[group] = |vec[group*SlotGroupSize+:SlotGroupSize];
      group_low[group] = '0;
      for (int bit_index = SlotGroupSize - 1; bit_index >= 0; bit_index--) begin
        if (vec[group*SlotGroupSize+bit_index]) begin
          group_low[group] = SlotGroupBits'(unsigned'(bit_index));
        end
      end
    end
    index = '0;
    for (int group = SlotGroups - 1; group >= 0; group--) begin
      if (group_any[group]) begin
        index = read_slot_t'(group * SlotGroupSize) | read_slot_t'(group_low[group]);
      end
    end
    return index;
  endfunction

  // Take the AR head: error bursts need only a slot, DRAM reads also the core side up, their
  // crossing and no reads of the same ID left in the other channel
  assign any_free = |slot_free_q;
  assign alloc_slot = first_slot(slot_free_q);
  assign head_to_dram = (ar_head.resp == RespOkay);
  assign id_clear = (id_count_q[ar_head.id] == '0) || (id_chan_q[ar_head.id] == ar_head.channel);
  assign alloc = ar_head_valid && any_free &&
      (!head_to_dram || (core_up && id_clear && xing_port_ar_ready[ar_head.channel]));
  assign ar_head_pop = alloc;

  for (genvar chan = 0; chan < NumChannels; chan++) begin : g_ar_out
    assign port_xing_ar_valid[chan] = ar_head_valid && head_to_dram && any_free && core_up &&
        id_clear && (ar_head.channel == chan_idx_t'(chan));
    assign port_xing_ar[chan] = '{id: ar_head.id, addr: ar_head.addr};
  end

  // Register the R crossing head. The crossing's storage is written on core_clk, so its read
  // data must end in a flop here and not run through the per-ID lookup below.
  assign xing_line_load = xing_port_rd_valid && !purge_active && (!xing_line_valid_q || take_line);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xing_line_valid_q <= 1'b0;
    end else if (!core_up) begin
      xing_line_valid_q <= 1'b0;
    end else if (xing_line_load) begin
      xing_line_valid_q <= 1'b1;
    end else if (take_line) begin
      xing_line_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (xing_line_load) begin
      xing_line_q <= xing_port_rd;
    end
  end

  // Pick the next burst: the registered line when it is the oldest burst of its ID, else an
  // error burst at the head of its ID, taking turns when both wait
  assign error_ready = slot_head_q & ~slot_to_dram_q & ~slot_free_q;
  assign any_error = |error_ready;
  assign error_slot = first_slot(error_ready);
  assign line_slot = id_first_q[xing_line_q.id];
  assign line_ready = xing_line_valid_q && core_up && !purge_active &&
      id_listed_q[xing_line_q.id] && slot_to_dram_q[line_slot];

  assign beat_load = r_active_q && (!r_valid_q || s_axi_rready);
  assign last_load = beat_load && (r_left_q == 8'd0);
  assign engine_free = !r_active_q || last_load;
  assign take_line = engine_free && line_ready && (!any_error || !prefer_error_q);
  assign take_error = engine_free && any_error && !take_line;
  assign start = take_line || take_error;
  assign start_slot = take_line ? line_slot : error_slot;

  // Lines of a purged port are dropped
  assign port_xing_rd_ready = !xing_line_valid_q || take_line || purge_active;

  // Leave the ID's list at the start of the burst. Look up both candidates before the pick,
  // because the pick settles late and each lookup is a wide mux.
  assign line_walk = slot_walk_q[line_slot];
  assign error_walk = slot_walk_q[error_slot];
  assign line_single = (id_first_q[line_walk.id] == id_last_q[line_walk.id]);
  assign error_single = (id_first_q[error_walk.id] == id_last_q[error_walk.id]);

  assign start_walk = take_line ? line_walk : error_walk;
  assign pop_id = start_walk.id;
  assign pop_single = take_line ? line_single : error_single;
  assign pop_next = take_line ? slot_next_q[line_slot] : slot_next_q[error_slot];

  // Slot state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_free_q    <= '1;
      slot_to_dram_q <= '0;
      slot_head_q    <= '0;
    end else begin
      if (start) begin
        slot_free_q[start_slot] <= 1'b1;
        slot_head_q[start_slot] <= 1'b0;
        slot_to_dram_q[start_slot] <= 1'b0;
        if (!pop_single) begin
          slot_head_q[pop_next] <= 1'b1;
        end
      end
      if (alloc) begin
        slot_free_q[alloc_slot] <= 1'b0;
        slot_to_dram_q[alloc_slot] <= head_to_dram;
        if (!id_listed_q[ar_head.id] || (start && (pop_id == ar_head.id) && pop_single)) begin
          slot_head_q[alloc_slot] <= 1'b1;
        end
      end
      // No line comes back for a read that had crossed before a core-side reset
      if (!core_up) begin
        slot_to_dram_q <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc) begin
      slot_walk_q[alloc_slot] <= '{
          id: ar_head.id,
          offset: ar_head.offset,
          len: ar_head.len,
          size: ar_head.size,
          wrap: ar_head.wrap,
          wrap_mask: ar_head.wrap_mask
      };
      slot_resp_q[alloc_slot] <= head_to_dram ? RespSlvErr : ar_head.resp;
    end
    if (alloc && id_listed_q[ar_head.id]) begin
      slot_next_q[id_last_q[ar_head.id]] <= alloc_slot;
    end
  end

  // Per-ID lists and channel counts
  for (genvar id = 0; id < NumIds; id++) begin : g_id_hit
    assign id_alloc_hit[id] = alloc && (ar_head.id == axi_id_t'(id));
    assign id_pop_hit[id]   = start && (pop_id == axi_id_t'(id));
    assign id_line_hit[id]  = take_line && (xing_line_q.id == axi_id_t'(id));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_listed_q <= '0;
      for (int id = 0; id < NumIds; id++) begin
        id_count_q[id] <= '0;
        id_chan_q[id]  <= '0;
      end
    end else begin
      for (int id = 0; id < NumIds; id++) begin
        if (id_alloc_hit[id]) begin
          id_listed_q[id] <= 1'b1;
        end else if (id_pop_hit[id] && pop_single) begin
          id_listed_q[id] <= 1'b0;
        end

        if (!core_up) begin
          id_count_q[id] <= '0;
        end else if ((id_alloc_hit[id] && head_to_dram) != id_line_hit[id]) begin
          id_count_q[id] <= id_line_hit[id] ? id_count_q[id] - 1'b1 : id_count_q[id] + 1'b1;
        end
        if (id_alloc_hit[id] && head_to_dram) begin
          id_chan_q[id] <= ar_head.channel;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int id = 0; id < NumIds; id++) begin
      if (id_alloc_hit[id] && (!id_listed_q[id] || (id_pop_hit[id] && pop_single))) begin
        id_first_q[id] <= alloc_slot;
      end else if (id_pop_hit[id] && !pop_single) begin
        id_first_q[id] <= pop_next;
      end
      if (id_alloc_hit[id]) begin
        id_last_q[id] <= alloc_slot;
      end
    end
  end

  // Beat walk of the current burst
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_active_q     <= 1'b0;
      prefer_error_q <= 1'b0;
    end else begin
      if (start) begin
        r_active_q     <= 1'b1;
        prefer_error_q <= take_line;
      end else if (last_load) begin
        r_active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      r_to_dram_q   <= take_line;
      r_id_q        <= start_walk.id;
      r_offset_q    <= start_walk.offset;
      r_left_q      <= start_walk.len;
      r_size_q      <= start_walk.size;
      r_wrap_q      <= start_walk.wrap;
      r_wrap_mask_q <= start_walk.wrap_mask;
      r_resp_q      <= take_line ? xing_line_q.resp : slot_resp_q[start_slot];
    end else if (beat_load) begin
      r_offset_q <= beat_next(r_offset_q, r_size_q, r_wrap_q, r_wrap_mask_q);
      r_left_q   <= r_left_q - 8'd1;
    end
    if (take_line) begin
      r_line_q <= xing_line_q.data;
    end
  end

  // Beat data: the half of the line that holds the beat's bytes
  assign beat_data = !r_to_dram_q ? '0 :
      r_offset_q[LineOffsetBits-1] ? r_line_q[LineBits-1:DataWidth] : r_line_q[DataWidth-1:0];

  // AXI R register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
    end else if (beat_load) begin
      r_valid_q <= 1'b1;
    end else if (s_axi_rready) begin
      r_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_load) begin
      r_out_id_q   <= r_id_q;
      r_out_data_q <= beat_data;
      r_out_resp_q <= r_resp_q;
      r_out_last_q <= (r_left_q == 8'd0);
    end
  end

  assign s_axi_rvalid = r_valid_q;
  assign s_axi_rid = r_out_id_q;
  assign s_axi_rdata = r_out_data_q;
  assign s_axi_rresp = r_out_resp_q;
  assign s_axi_rlast = r_out_last_q;

  assign slot_free = slot_free_q;
  assign slot_to_dram = slot_to_dram_q;
  assign slot_head = slot_head_q;
  assign line_held = xing_line_valid_q;
  assign line_held_id = xing_line_q.id;
  assign id_listed = id_listed_q;
  for (genvar id = 0; id < NumIds; id++) begin : g_id_count
    assign id_count[id] = id_count_q[id];
  end

endmodule
