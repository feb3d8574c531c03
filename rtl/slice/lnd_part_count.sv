// Occupancy counters of one slice

module lnd_part_count
  import lnd_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    tag_count_inc_valid,
    input  part_id_t                tag_count_inc_part,
    input  way_mask_t               tag_count_dec_ways,
    input  part_id_t  [NumWays-1:0] tag_count_dec_owner,
    output part_occ_t               count_ctrl_occ
);

  localparam int DecWidth = $clog2(NumWays + 1);

  // One more bit than a count, so that the difference can be formed
  typedef logic [OccWidth:0] occ_delta_t;

  logic inc_valid_q;
  part_id_t inc_part_q;
  way_mask_t dec_ways_q;
  part_id_t [NumWays-1:0] dec_owner_q;
  logic [NumParts-1:0] inc;
  logic [NumParts-1:0][DecWidth-1:0] dec;
  logic update;
  occ_delta_t [NumParts-1:0] count_sum;
  part_occ_t count_q;

  // Register the events before adding. The counts trail the tag pipeline by
  // one cycle, which nothing that reads them can see.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inc_valid_q <= 1'b0;
      inc_part_q  <= '0;
      dec_ways_q  <= '0;
      dec_owner_q <= '0;
    end else begin
      inc_valid_q <= tag_count_inc_valid;
      inc_part_q  <= tag_count_inc_part;
      dec_ways_q  <= tag_count_dec_ways;
      dec_owner_q <= tag_count_dec_owner;
    end
  end

  // Count the events of each partition
  always_comb begin
    inc = '0;
    dec = '0;
    for (int part = 0; part < NumParts; part++) begin
      inc[part] = inc_valid_q && inc_part_q == part_id_t'(part);
      for (int way = 0; way < NumWays; way++) begin
        if (dec_ways_q[way] && dec_owner_q[way] == part_id_t'(part)) begin
          dec[part] = dec[part] + 1'b1;
        end
      end
    end
  end

  assign update = inc_valid_q || (dec_ways_q != '0);

  // Add the installs and take away the lines that left
  always_comb begin
    for (int part = 0; part < NumParts; part++) begin
      count_sum[part] = occ_delta_t'(count_q[part]) + occ_delta_t'(inc[part])
          - occ_delta_t'(dec[part]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (update) begin
      for (int part = 0; part < NumParts; part++) begin
        count_q[part] <= count_sum[part][OccWidth-1:0];
      end
    end
  end

  assign count_ctrl_occ = count_q;

endmodule
