// Tag pipeline reports after S2

module lnd_tag_pipe_report
  import lnd_pkg::*;
  import lnd_slice_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    // outcome at S2
    input  logic                    pipe_report_walk_s2,
    input  set_idx_t                pipe_report_set_s2,
    input  way_mask_t               pipe_report_walk_left_s2,
    input  logic                    pipe_report_walk_found_s2,
    input  logic                    pipe_report_pf_done_s2,
    input  logic                    pipe_report_pf_err_s2,
    input  logic                    pipe_report_hit_s2,
    input  logic                    pipe_report_inc_s2,
    input  part_id_t                pipe_report_part_s2,
    input  way_mask_t               pipe_report_dec_s2,
    input  part_id_t  [NumWays-1:0] pipe_report_owner_s2,
    // walker, prefill queue and counters
    output logic                    tag_walk_rsp_valid,
    output walk_rsp_t               tag_walk_rsp,
    output logic                    tag_pf_done_valid,
    output logic                    tag_pf_done_err,
    output logic                    tag_count_hit_valid,
    output part_id_t                tag_count_hit_part,
    output logic                    tag_count_inc_valid,
    output part_id_t                tag_count_inc_part,
    output way_mask_t               tag_count_dec_ways,
    output part_id_t  [NumWays-1:0] tag_count_dec_owner
);

  // Register the walk result, the prefill outcome and the counter events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_walk_rsp_valid  <= 1'b0;
      tag_pf_done_valid   <= 1'b0;
      tag_count_hit_valid <= 1'b0;
      tag_count_inc_valid <= 1'b0;
      tag_count_dec_ways  <= '0;
    end else begin
      tag_walk_rsp_valid  <= pipe_report_walk_s2;
      tag_pf_done_valid   <= pipe_report_pf_done_s2;
      tag_count_hit_valid <= pipe_report_hit_s2;
      tag_count_inc_valid <= pipe_report_inc_s2;
      tag_count_dec_ways  <= pipe_report_dec_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_report_walk_s2) begin
      tag_walk_rsp.set        <= pipe_report_set_s2;
      tag_walk_rsp.dirty_left <= pipe_report_walk_left_s2;
      tag_walk_rsp.found      <= pipe_report_walk_found_s2;
    end
    if (pipe_report_pf_done_s2) begin
      tag_pf_done_err <= pipe_report_pf_err_s2;
    end
    if (pipe_report_hit_s2) begin
      tag_count_hit_part <= pipe_report_part_s2;
    end
    if (pipe_report_inc_s2) begin
      tag_count_inc_part <= pipe_report_part_s2;
    end
    if (pipe_report_dec_s2 != '0) begin
      tag_count_dec_owner <= pipe_report_owner_s2;
    end
  end

endmodule
