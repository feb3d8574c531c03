// Asynchronous FIFO

module lnd_cdc_fifo #(
    parameter int Width = 8,
    parameter int Depth = 4,
    localparam int AddrWidth = $clog2(Depth),
    localparam int PtrWidth = AddrWidth + 1
) (
    input  logic             wr_clk,
    input  logic             wr_rst_n,
    input  logic             wr_open,
    input  logic             wr_valid,
    output logic             wr_ready,
    input  logic [Width-1:0] wr_data,
    input  logic             rd_clk,
    input  logic             rd_rst_n,
    input  logic             rd_open,
    output logic             rd_valid,
    input  logic             rd_ready,
    output logic [Width-1:0] rd_data
);

  typedef logic [PtrWidth-1:0] ptr_t;

  // A full FIFO's write pointer is the read pointer with its top two Gray bits flipped
  localparam ptr_t FullFlip = ptr_t'(3) << (PtrWidth - 2);

  logic [Width-1:0] store_q[Depth];

  logic wr_open_q;
  ptr_t wr_ptr_q;
  ptr_t wr_gray_q;
  ptr_t wr_ptr_next;
  ptr_t rd_gray_wr_sync;
  logic wr_push;

  ptr_t rd_ptr_q;
  ptr_t rd_gray_q;
  ptr_t rd_ptr_next;
  ptr_t wr_gray_rd_sync;
  logic rd_pop;

  function automatic ptr_t bin_to_gray(ptr_t bin);
    return bin ^ (bin >> 1);
  endfunction

  // Write side; ready stays low in reset, the cycle after it and while the side is closed
  assign wr_ready = wr_open_q && wr_open && (wr_gray_q != (rd_gray_wr_sync ^ FullFlip));
  assign wr_push = wr_valid && wr_ready;
  assign wr_ptr_next = wr_ptr_q + 1'b1;

  always_ff @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_open_q <= 1'b0;
      wr_ptr_q  <= '0;
      wr_gray_q <= '0;
    end else begin
      wr_open_q <= 1'b1;
      if (wr_push) begin
        wr_ptr_q  <= wr_ptr_next;
        wr_gray_q <= bin_to_gray(wr_ptr_next);
      end
    end
  end

  // Storage, read on the other clock only behind a synchronized pointer
  always_ff @(posedge wr_clk) begin
    if (wr_push) begin
      store_q[wr_ptr_q[AddrWidth-1:0]] <= wr_data;
    end
  end

  // Pointers across
  lnd_cdc_sync #(
      .Width     (PtrWidth),
      .ResetValue(1'b0)
  ) u_rd_gray_sync (
      .clk     (wr_clk),
      .rst_n   (wr_rst_n),
      .in_async(rd_gray_q),
      .out_sync(rd_gray_wr_sync)
  );

  lnd_cdc_sync #(
      .Width     (PtrWidth),
      .ResetValue(1'b0)
  ) u_wr_gray_sync (
      .clk     (rd_clk),
      .rst_n   (rd_rst_n),
      .in_async(wr_gray_q),
      .out_sync(wr_gray_rd_sync)
  );

  // Read side; a closed side shows no head
  assign rd_valid = rd_open && (rd_gray_q != wr_gray_rd_sync);
  assign rd_pop = rd_valid && rd_ready;
  assign rd_ptr_next = rd_ptr_q + 1'b1;
  assign rd_data = store_q[rd_ptr_q[AddrWidth-1:0]];

  always_ff @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_ptr_q  <= '0;
      rd_gray_q <= '0;
    end else if (rd_pop) begin
      rd_ptr_q  <= rd_ptr_next;
      rd_gray_q <= bin_to_gray(rd_ptr_next);
    end
  end

endmodule
