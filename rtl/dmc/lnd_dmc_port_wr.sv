// DRAM controller port write side

module lnd_dmc_port_wr
  import lnd_dmc_pkg::*;
  import lnd_dmc_port_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               core_up,
    input  logic                               purge_active,
    input  logic                               w_open,
    // Decoded AW
    input  logic                               aw_head_valid,
    input  burst_t                             aw_head,
    output logic                               aw_head_pop,
    // AXI4 W and B
    input  logic                               s_axi_wvalid,
    output logic                               s_axi_wready,
    input  logic         [      DataWidth-1:0] s_axi_wdata,
    input  logic         [      StrbWidth-1:0] s_axi_wstrb,
    output logic                               s_axi_bvalid,
    input  logic                               s_axi_bready,
    output logic         [        IdWidth-1:0] s_axi_bid,
    output logic         [                1:0] s_axi_bresp,
    // Crossings
    output logic                               port_xing_wr_valid,
    output wr_pkt_t                            port_xing_wr,
    input  logic                               xing_port_wr_ready,
    input  logic                               xing_port_b_valid,
    // verilator lint_off UNUSEDSIGNAL
    // The ID of a returned B is compared with the order head by the bound checker only.
    input  wr_resp_t                           xing_port_b,
    // verilator lint_on UNUSEDSIGNAL
    output logic                               port_xing_b_ready,
    // State seen by the checker
    output logic                               order_push,
    output logic                               order_pop,
    output write_order_t                       order_head,
    output logic                               order_empty,
    output logic         [WriteCountWidth-1:0] order_count,
    output logic         [WriteCountWidth-1:0] order_to_dram,
    output logic         [WriteCountWidth-1:0] order_stale
);

  // W beat walk
  logic w_first_q;
  line_offset_t w_offset_q;
  logic [7:0] w_left_q;
  line_offset_t beat_offset;
  logic [7:0] beat_left;
  logic w_take;
  logic w_last;

  // Line gather, which is also the packet register
  logic pkt_valid_q;
  axi_id_t pkt_id_q;
  line_addr_t pkt_addr_q;
  chan_idx_t pkt_channel_q;
  logic [1:0] pkt_resp_q;
  line_strb_t pkt_strb_q;
  line_data_t pkt_data_q;
  logic pkt_to_dram;
  logic pkt_push;

  // Write order, one entry per burst from its packet to its B
  write_order_t order_push_entry;
  logic order_full;
  logic [WriteCountWidth-1:0] order_fill;
  logic [WriteCountWidth-1:0] to_dram_q;
  logic [WriteCountWidth-1:0] to_dram_next;
  logic [WriteCountWidth-1:0] stale_q;
  logic head_stale;
  logic b_ready_src;
  logic b_load;
  logic b_from_xing;

  logic b_valid_q;
  axi_id_t b_id_q;
  logic [1:0] b_resp_q;

  // Accept W beats while the port is open and the packet register is free. A DRAM write
  // leaves only with the core side up, so that every packet counted stale had crossed.
  assign pkt_to_dram = (pkt_resp_q == RespOkay);
  assign pkt_push = pkt_valid_q && !order_full && (!pkt_to_dram || (core_up && xing_port_wr_ready));
  assign s_axi_wready = w_open && aw_head_valid && (!pkt_valid_q || pkt_push);
  assign w_take = s_axi_wvalid && s_axi_wready;

  assign beat_offset = w_first_q ? aw_head.offset : w_offset_q;
  assign beat_left = w_first_q ? aw_head.len : w_left_q;
  assign w_last = (beat_left == 8'd0);
  assign aw_head_pop = w_take && w_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_first_q   <= 1'b1;
      pkt_valid_q <= 1'b0;
    end else begin
      if (w_take) begin
        w_first_q <= w_last;
      end
      if (w_take && w_last) begin
        pkt_valid_q <= 1'b1;
      end else if (pkt_push) begin
        pkt_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (w_take) begin
      w_offset_q <= beat_next(beat_offset, aw_head.size, aw_head.wrap, aw_head.wrap_mask);
      w_left_q   <= beat_left - 8'd1;
    end
    if (w_take && w_last) begin
      pkt_id_q      <= aw_head.id;
      pkt_addr_q    <= aw_head.addr;
      pkt_channel_q <= aw_head.channel;
      pkt_resp_q    <= aw_head.resp;
    end
  end

  // Place each beat in the half that its address selects; the first beat clears the line
  for (genvar byte_index = 0; byte_index < LineBytes; byte_index++) begin : g_gather
    localparam int Lane = byte_index % StrbWidth;
    localparam logic Half = logic'(byte_index / StrbWidth);
    logic byte_write;

    assign byte_write = s_axi_wstrb[Lane] && (beat_offset[LineOffsetBits-1] == Half);

    always_ff @(posedge clk) begin
      if (w_take && (byte_write || w_first_q)) begin
        pkt_strb_q[byte_index] <= byte_write;
        pkt_data_q[byte_index*8+:8] <= byte_write ? s_axi_wdata[Lane*8+:8] : 8'd0;
      end
    end
  end

  assign port_xing_wr_valid = pkt_valid_q && pkt_to_dram && core_up && !order_full;
  assign port_xing_wr = '{
          id: pkt_id_q,
          addr: pkt_addr_q,
          channel: pkt_channel_q,
          strb: pkt_strb_q,
          data: pkt_data_q
      };

  // Write order in W order; error bursts are answered from it directly
  assign order_push_entry = '{id: pkt_id_q, to_dram: pkt_to_dram, resp: pkt_resp_q};

  lnd_fifo #(
      .Width($bits(write_order_t)),
      .Depth(PortMaxWrites)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (pkt_push),
      .push_data(order_push_entry),
      .pop      (b_load),
      .head_data(order_head),
      .empty    (order_empty),
      .full     (order_full),
      .count    (order_fill)
  );

  // Writes that had crossed before a core-side reset get no B from the core: answer the
  // oldest ones SLVERR, counted when the reset is seen
  assign head_stale = order_head.to_dram && (stale_q != '0);
  assign b_from_xing = order_head.to_dram && !head_stale;
  assign b_ready_src = !order_empty && (!b_from_xing || (core_up && xing_port_b_valid));
  assign b_load = b_ready_src && (!b_valid_q || s_axi_bready);
  assign port_xing_b_ready = (b_load && b_from_xing) || purge_active;

  assign to_dram_next = to_dram_q + WriteCountWidth'(pkt_push && pkt_to_dram) -
      WriteCountWidth'(b_load && order_head.to_dram);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      to_dram_q <= '0;
      stale_q   <= '0;
    end else begin
      to_dram_q <= to_dram_next;
      if (!core_up) begin
        stale_q <= to_dram_next;
      end else if (b_load && head_stale) begin
        stale_q <= stale_q - 1'b1;
      end
    end
  end

  // AXI B register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else if (b_load) begin
      b_valid_q <= 1'b1;
    end else if (s_axi_bready) begin
      b_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (b_load) begin
      b_id_q <= order_head.id;
      b_resp_q <= !order_head.to_dram ? order_head.resp : head_stale ? RespSlvErr :
          xing_port_b.resp;
    end
  end

  assign s_axi_bvalid = b_valid_q;
  assign s_axi_bid = b_id_q;
  assign s_axi_bresp = b_resp_q;

  assign order_push = pkt_push;
  assign order_pop = b_load;
  assign order_count = order_fill;
  assign order_to_dram = to_dram_q;
  assign order_stale = stale_q;

endmodule
