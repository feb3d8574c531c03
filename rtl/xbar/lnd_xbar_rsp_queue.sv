// Crossbar response queue

module lnd_xbar_rsp_queue
  import lnd_pkg::*;
#(
    parameter int Depth = 16,
    localparam int IdxWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic      clk,
    input  logic      rst_n,
    // slice side
    input  logic      slice_xbar_rsp_valid,
    input  rsp_beat_t slice_xbar_rsp_beat,
    output logic      xbar_slice_rsp_credit,
    // port arbiter side
    output logic      queue_arb_valid,
    output rsp_beat_t queue_arb_beat,
    input  logic      arb_queue_pop
);

  localparam logic [IdxWidth-1:0] LastIdx = IdxWidth'(Depth - 1);

  typedef struct packed {
    logic                phase;
    logic [IdxWidth-1:0] idx;
  } queue_ptr_t;

  queue_ptr_t write_ptr_q;
  queue_ptr_t read_ptr_q;
  queue_ptr_t write_ptr_next;
  queue_ptr_t read_ptr_next;
  logic empty;
  logic bypass;
  logic forward_next;
  logic forward_q;
  logic credit_q;
  rsp_beat_t forward_beat_q;
  rsp_beat_t store_beat;

  // Step a pointer, wrapping at a depth that need not be a power of two
  function automatic queue_ptr_t step(queue_ptr_t ptr);
    queue_ptr_t next;
    if (ptr.idx == LastIdx) begin
      next.idx   = '0;
      next.phase = !ptr.phase;
    end else begin
      next.idx   = ptr.idx + 1'b1;
      next.phase = ptr.phase;
    end
    return next;
  endfunction

  // Offer the head beat, or the arriving beat when the queue is empty
  assign empty = (read_ptr_q == write_ptr_q);
  assign bypass = empty && slice_xbar_rsp_valid;
  assign queue_arb_valid = !empty || slice_xbar_rsp_valid;

  always_comb begin
    if (bypass) begin
      queue_arb_beat = slice_xbar_rsp_beat;
    end else if (forward_q) begin
      queue_arb_beat = forward_beat_q;
    end else begin
      queue_arb_beat = store_beat;
    end
  end

  // Update the pointers. A bypassed beat is written and popped like any other.
  assign write_ptr_next = slice_xbar_rsp_valid ? step(write_ptr_q) : write_ptr_q;
  assign read_ptr_next  = arb_queue_pop ? step(read_ptr_q) : read_ptr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
    end else begin
      if (slice_xbar_rsp_valid) begin
        write_ptr_q <= write_ptr_next;
      end
      if (arb_queue_pop) begin
        read_ptr_q <= read_ptr_next;
      end
    end
  end

  // Return one credit per beat that left, a cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= 1'b0;
    end else begin
      credit_q <= arb_queue_pop;
    end
  end

  assign xbar_slice_rsp_credit = credit_q;

  // The RAM returns old data for a slot written in the read cycle, so that
  // beat is kept in a register and taken from there in the next cycle.
  assign forward_next = slice_xbar_rsp_valid && (read_ptr_next.idx == write_ptr_q.idx);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_q <= 1'b0;
    end else begin
      forward_q <= forward_next;
    end
  end

  always_ff @(posedge clk) begin
    if (forward_next) begin
      forward_beat_q <= slice_xbar_rsp_beat;
    end
  end

  // Store the beats
  lnd_ram_1r1w #(
      .Depth(Depth),
      .Width($bits(rsp_beat_t))
  ) u_store (
      .clk    (clk),
      .wr_en  (slice_xbar_rsp_valid),
      .wr_addr(write_ptr_q.idx),
      .wr_data(slice_xbar_rsp_beat),
      .rd_en  (read_ptr_next != write_ptr_next),
      .rd_addr(read_ptr_next.idx),
      .rd_data(store_beat)
  );

endmodule
