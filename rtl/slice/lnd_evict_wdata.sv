// Eviction buffer line store and write data

module lnd_evict_wdata
  import lnd_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    // line data in
    input  logic                           data_valid,
    input  logic       [EvictIdxWidth-1:0] data_idx,
    input  line_data_t                     data,
    input  line_strb_t                     strb,
    // entry whose AW was just loaded, in AW order
    input  logic                           aw_push,
    input  logic       [EvictIdxWidth-1:0] aw_push_idx,
    // copy read, taken in the cycle it is offered
    input  logic                           copy_read,
    input  logic       [EvictIdxWidth-1:0] copy_read_idx,
    input  logic       [ MshrIdxWidth-1:0] copy_read_mshr,
    output logic                           copy_valid,
    output logic       [ MshrIdxWidth-1:0] copy_mshr,
    output line_data_t                     copy_data,
    // AXI4 write data
    output logic                           m_axi_wvalid,
    input  logic                           m_axi_wready,
    output logic       [    DataWidth-1:0] m_axi_wdata,
    output logic       [    StrbWidth-1:0] m_axi_wstrb,
    output logic                           m_axi_wlast
);

  localparam int BeatWidth = DataWidth + StrbWidth;
  localparam int OutDepth = 2;
  localparam int OutCountWidth = $clog2(OutDepth + 1);
  localparam int OrderCountWidth = $clog2(NumEvict + 1);
  localparam logic [OutCountWidth-1:0] OutSlots = OutCountWidth'(OutDepth);

  typedef logic [EvictIdxWidth-1:0] evict_idx_t;
  typedef logic [BeatWidth-1:0] beat_t;

  typedef struct packed {
    logic empty;
    logic full;
    logic [OrderCountWidth-1:0] count;
  } order_status_t;

  typedef struct packed {
    logic empty;
    logic full;
    logic [OutCountWidth-1:0] count;
  } out_status_t;

  typedef struct packed {
    logic last;
    logic [StrbWidth-1:0] strb;
    logic [DataWidth-1:0] data;
  } wbeat_t;

  beat_t         [BeatsPerLine-1:0] ram_wr_data;
  logic          [BeatsPerLine-1:0] ram_rd_en;
  evict_idx_t                       ram_rd_addr;
  beat_t         [BeatsPerLine-1:0] ram_rd_data;

  logic                             order_push_q;
  evict_idx_t                       order_push_idx_q;
  evict_idx_t                       order_store_head;
  logic                             order_empty;
  evict_idx_t                       order_head;
  logic                             order_pop;
  // The order queue has a slot for every entry, so only its empty flag is read
  /* verilator lint_off UNUSEDSIGNAL */
  order_status_t                    order_status;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                             beat_q;
  logic                             read_beat;
  logic                             read_inflight_q;
  logic                             read_inflight_beat_q;
  logic                             out_push;
  wbeat_t                           out_push_data;
  logic                             out_pop;
  wbeat_t                           out_head;
  // Room in the output buffer comes from its count, not its full flag
  /* verilator lint_off UNUSEDSIGNAL */
  out_status_t                      out_status;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             out_space;

  logic                             copy_valid_q;
  logic          [MshrIdxWidth-1:0] copy_mshr_q;

  // Split the line into beats
  for (genvar beat = 0; beat < BeatsPerLine; beat++) begin : g_beat
    assign ram_wr_data[beat] = {strb[beat*StrbWidth+:StrbWidth], data[beat*DataWidth+:DataWidth]};

    lnd_ram_1r1w #(
        .Depth(NumEvict),
        .Width(BeatWidth)
    ) u_ram (
        .clk    (clk),
        .wr_en  (data_valid),
        .wr_addr(data_idx),
        .wr_data(ram_wr_data[beat]),
        .rd_en  (ram_rd_en[beat]),
        .rd_addr(ram_rd_addr),
        .rd_data(ram_rd_data[beat])
    );
  end

  // Write the order store one cycle after the AW load, so that the AW grant
  // drives one register here instead of a slot of every entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_push_q <= 1'b0;
    end else begin
      order_push_q <= aw_push;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_push) begin
      order_push_idx_q <= aw_push_idx;
    end
  end

  // Entries in AW order
  lnd_fifo #(
      .Width(EvictIdxWidth),
      .Depth(NumEvict)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (order_push_q),
      .push_data(order_push_idx_q),
      .pop      (order_pop),
      .head_data(order_store_head),
      .empty    (order_status.empty),
      .full     (order_status.full),
      .count    (order_status.count)
  );

  // Take an entry that is still on its way into an empty store as the head. It
  // cannot be popped in that cycle, because its first beat is read no earlier.
  assign order_empty = order_status.empty && !order_push_q;
  assign order_head = order_status.empty ? order_push_idx_q : order_store_head;

  // Read the next beat when the output buffer will have room. A copy read takes
  // both RAMs and holds the beat back one cycle.
  assign out_pop = !out_status.empty && m_axi_wready;
  assign out_space = ((out_status.count + OutCountWidth'(read_inflight_q)) < OutSlots) || out_pop;
  assign read_beat = !order_empty && !copy_read && out_space;
  assign order_pop = read_beat && beat_q;

  always_comb begin
    for (int beat = 0; beat < BeatsPerLine; beat++) begin
      ram_rd_en[beat] = copy_read || (read_beat && (beat_q == beat[0]));
    end
    ram_rd_addr = copy_read ? copy_read_idx : order_head;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= 1'b0;
    end else if (read_beat) begin
      beat_q <= !beat_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_inflight_q <= 1'b0;
    end else begin
      read_inflight_q <= read_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (read_beat) begin
      read_inflight_beat_q <= beat_q;
    end
  end

  // Buffer beats toward W
  assign out_push = read_inflight_q;
  assign out_push_data = '{
          last: read_inflight_beat_q,
          strb: ram_rd_data[read_inflight_beat_q][BeatWidth-1:DataWidth],
          data: ram_rd_data[read_inflight_beat_q][DataWidth-1:0]
      };

  lnd_fifo #(
      .Width($bits(wbeat_t)),
      .Depth(OutDepth)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (out_push),
      .push_data(out_push_data),
      .pop      (out_pop),
      .head_data(out_head),
      .empty    (out_status.empty),
      .full     (out_status.full),
      .count    (out_status.count)
  );

  assign m_axi_wvalid = !out_status.empty;
  assign m_axi_wdata  = out_head.data;
  assign m_axi_wstrb  = out_head.strb;
  assign m_axi_wlast  = out_head.last;

  // Copy data one cycle after its read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_valid_q <= 1'b0;
    end else begin
      copy_valid_q <= copy_read;
    end
  end

  always_ff @(posedge clk) begin
    if (copy_read) begin
      copy_mshr_q <= copy_read_mshr;
    end
  end

  assign copy_valid = copy_valid_q;
  assign copy_mshr  = copy_mshr_q;
  always_comb begin
    for (int beat = 0; beat < BeatsPerLine; beat++) begin
      copy_data[beat*DataWidth+:DataWidth] = ram_rd_data[beat][DataWidth-1:0];
    end
  end

endmodule
