// Hit, corrected-error and occupancy counters

module lnd_part_stats
  import lnd_pkg::*;
#(
    parameter int HitCountWidth  = 32,
    parameter int CorrCountWidth = 32,
    parameter int OccSumWidth    = OccWidth + SliceIdxWidth
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    // events from the slices
    input  logic      [     NumSlices-1:0]                    slice_stats_hit_valid,
    input  part_id_t  [     NumSlices-1:0]                    slice_stats_hit_part,
    input  logic      [     NumSlices-1:0]                    slice_stats_corr_valid,
    input  part_occ_t [     NumSlices-1:0]                    slice_stats_occ,
    // clears and occupancy selection from the registers
    input  logic                                              ctrl_stats_clear_hits,
    input  logic                                              ctrl_stats_clear_corr,
    input  part_id_t                                          ctrl_stats_occ_part,
    output logic      [      NumParts-1:0][HitCountWidth-1:0] stats_ctrl_hit_count,
    output logic      [CorrCountWidth-1:0]                    stats_ctrl_corr_count,
    output logic      [   OccSumWidth-1:0]                    stats_ctrl_occ_sum
);

  localparam int EventsWidth = $clog2(NumSlices + 1);

  logic [NumSlices-1:0] hit_valid_q;
  part_id_t [NumSlices-1:0] hit_part_q;
  logic [NumParts-1:0][EventsWidth-1:0] hit_new;
  logic [NumParts-1:0][HitCountWidth-1:0] hit_count_q;
  logic hit_any;
  logic [EventsWidth-1:0] corr_new;
  logic [CorrCountWidth-1:0] corr_count_q;
  logic [CorrCountWidth:0] corr_count_sum;
  logic [CorrCountWidth-1:0] corr_count_next;
  logic corr_any;

  // Register the hit reports, which cross the block from the slices. The
  // counts therefore trail the reports by one cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_valid_q <= '0;
      hit_part_q  <= '0;
    end else begin
      hit_valid_q <= slice_stats_hit_valid;
      hit_part_q  <= slice_stats_hit_part;
    end
  end

  // Count the hits of each partition
  always_comb begin
    hit_new = '0;
    for (int part = 0; part < NumParts; part++) begin
      for (int slice = 0; slice < NumSlices; slice++) begin
        if (hit_valid_q[slice] && hit_part_q[slice] == part_id_t'(part)) begin
          hit_new[part] = hit_new[part] + 1'b1;
        end
      end
    end
  end

  assign hit_any = |hit_valid_q;

  // Add the hits; a clear keeps the hits of its own cycle. The clear selects
  // after the adder, so the register decode stays off the carry chain.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_count_q <= '0;
    end else if (hit_any || ctrl_stats_clear_hits) begin
      for (int part = 0; part < NumParts; part++) begin
        hit_count_q[part] <= ctrl_stats_clear_hits ? HitCountWidth'(hit_new[part])
            : hit_count_q[part] + HitCountWidth'(hit_new[part]);
      end
    end
  end

  assign stats_ctrl_hit_count = hit_count_q;

  // Count the corrected reads, stopping at the top
  always_comb begin
    corr_new = '0;
    for (int slice = 0; slice < NumSlices; slice++) begin
      corr_new = corr_new + EventsWidth'(slice_stats_corr_valid[slice]);
    end
  end

  assign corr_any = |slice_stats_corr_valid;
  assign corr_count_sum = {1'b0, corr_count_q} + (CorrCountWidth + 1)'(corr_new);
  assign corr_count_next = ctrl_stats_clear_corr ? CorrCountWidth'(corr_new)
      : corr_count_sum[CorrCountWidth] ? '1 : corr_count_sum[CorrCountWidth-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_count_q <= '0;
    end else if (corr_any || ctrl_stats_clear_corr) begin
      corr_count_q <= corr_count_next;
    end
  end

  assign stats_ctrl_corr_count = corr_count_q;

  // Sum the selected partition over the slices
  always_comb begin
    stats_ctrl_occ_sum = '0;
    for (int slice = 0; slice < NumSlices; slice++) begin
      stats_ctrl_occ_sum = stats_ctrl_occ_sum + OccSumWidth'(slice_stats_occ[slice][ctrl_stats_occ_part]);
    end
  end

endmodule
