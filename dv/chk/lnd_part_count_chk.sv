// Occupancy counter checker

module lnd_part_count_chk
  import lnd_pkg::*;
#(
    parameter int SetsPerSlice = 1024
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    inc_valid,
    input part_id_t                inc_part,
    input way_mask_t               dec_ways,
    input part_id_t  [NumWays-1:0] dec_owner,
    input part_occ_t               count
);

  localparam int SliceLines = SetsPerSlice * NumWays;
  localparam int SumWidth = OccWidth + PartIdxWidth + 2;

  typedef logic signed [SumWidth-1:0] sum_t;

  sum_t [NumParts-1:0] held;
  sum_t [NumParts-1:0] inc_num;
  sum_t [NumParts-1:0] dec_num;
  sum_t [NumParts-1:0] after;
  sum_t total;
  sum_t total_after;

  // Counts after the registered events are applied
  always_comb begin
    total = '0;
    total_after = '0;
    for (int part = 0; part < NumParts; part++) begin
      inc_num[part] = sum_t'(inc_valid && inc_part == part_id_t'(part));
      dec_num[part] = '0;
      for (int way = 0; way < NumWays; way++) begin
        if (dec_ways[way] && dec_owner[way] == part_id_t'(part)) begin
          dec_num[part] = dec_num[part] + sum_t'(1);
        end
      end
      held[part] = sum_t'({1'b0, count[part]});
      after[part] = held[part] + inc_num[part] - dec_num[part];
      total = total + held[part];
      total_after = total_after + after[part];
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(count))
  else $error("lnd_part_count: count unknown");

  // No count below zero or above the slice's lines, nor their sum
  for (genvar part = 0; part < NumParts; part++) begin : g_part
    assert property (@(posedge clk) disable iff (!rst_n) after[part] >= sum_t'(0))
    else $error("lnd_part_count: partition %0d loses more lines than it owns", part);
    assert property (@(posedge clk) disable iff (!rst_n) after[part] <= sum_t'(SliceLines))
    else $error("lnd_part_count: partition %0d owns more lines than the slice has", part);
    assert property (@(posedge clk) disable iff (!rst_n) ##1 held[part] == $past(after[part]))
    else $error("lnd_part_count: partition %0d count did not take its events", part);
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      total <= sum_t'(SliceLines) && total_after <= sum_t'(SliceLines))
  else $error("lnd_part_count: more lines owned than the slice has");

endmodule
