// Read return buffers of one port

module lnd_dmc_dispatch_ret
  import lnd_dmc_pkg::*;
(
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             purge,
    // Lines from the channels
    input  logic     [NumChannels-1:0]                       ret_valid,
    input  rd_line_t [NumChannels-1:0]                       ret_line,
    // Lines to the read crossing
    output logic                                             rd_valid,
    output rd_line_t                                         rd_line,
    input  logic                                             rd_ready,
    // Lines taken out of each buffer
    output logic     [NumChannels-1:0]                       pop,
    output logic     [NumChannels-1:0][ReturnCountWidth-1:0] count
);

  localparam int SlotIdxWidth = $clog2(ReturnSlots);
  localparam logic [SlotIdxWidth-1:0] LastSlot = SlotIdxWidth'(ReturnSlots - 1);

  typedef logic [SlotIdxWidth-1:0] slot_idx_t;
  typedef logic [ReturnCountWidth-1:0] count_t;

  slot_idx_t [NumChannels-1:0] wr_ptr_q;
  slot_idx_t [NumChannels-1:0] rd_ptr_q;
  count_t    [NumChannels-1:0] count_q;
  rd_line_t  [NumChannels-1:0] buffer_data;
  logic      [NumChannels-1:0] has_line;
  logic      [NumChannels-1:0] choice;
  logic      [NumChannels-1:0] read;
  logic                        take;
  logic                        out_valid_q;
  chan_idx_t                   out_chan_q;
  chan_idx_t                   last_chan_q;

  function automatic slot_idx_t next_slot(slot_idx_t slot);
    return (slot == LastSlot) ? '0 : slot + 1'b1;
  endfunction

  // Take a line when the output is free or leaving, and drop lines while the port purges
  assign take = purge || !out_valid_q || rd_ready;

  // Alternate between the channels that hold lines
  always_comb begin
    for (int chan = 0; chan < NumChannels; chan++) begin
      has_line[chan] = count_q[chan] != '0;
    end
    choice = '0;
    if (has_line[!last_chan_q]) begin
      choice[!last_chan_q] = 1'b1;
    end else if (has_line[last_chan_q]) begin
      choice[last_chan_q] = 1'b1;
    end
    pop  = take ? choice : '0;
    read = purge ? '0 : pop;
  end

  // Buffer pointers and counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q    <= '0;
      rd_ptr_q    <= '0;
      count_q     <= '0;
      last_chan_q <= '0;
    end else begin
      for (int chan = 0; chan < NumChannels; chan++) begin
        if (ret_valid[chan]) begin
          wr_ptr_q[chan] <= next_slot(wr_ptr_q[chan]);
        end
        if (pop[chan]) begin
          rd_ptr_q[chan] <= next_slot(rd_ptr_q[chan]);
        end
        if (ret_valid[chan] != pop[chan]) begin
          count_q[chan] <= ret_valid[chan] ? count_q[chan] + 1'b1 : count_q[chan] - 1'b1;
        end
      end
      if (|pop) begin
        last_chan_q <= pop[1];
      end
    end
  end

  // The RAM keeps its read data while rd_en is low, so a line waits there for the crossing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_chan_q  <= '0;
    end else begin
      if (|read) begin
        out_valid_q <= 1'b1;
        out_chan_q  <= read[1];
      end else if (take) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  for (genvar chan = 0; chan < NumChannels; chan++) begin : g_buffer
    lnd_ram_1r1w #(
        .Depth(ReturnSlots),
        .Width($bits(rd_line_t))
    ) u_buffer (
        .clk    (clk),
        .wr_en  (ret_valid[chan]),
        .wr_addr(wr_ptr_q[chan]),
        .wr_data(ret_line[chan]),
        .rd_en  (read[chan]),
        .rd_addr(rd_ptr_q[chan]),
        .rd_data(buffer_data[chan])
    );
  end

  assign rd_valid = out_valid_q && !purge;
  assign rd_line  = buffer_data[out_chan_q];
  assign count    = count_q;

endmodule
