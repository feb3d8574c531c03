// Partition control with its engines

module lnd_ctrl_unit
  import lnd_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    // APB slave
    input  logic                           psel,
    input  logic                           penable,
    input  logic                           pwrite,
    input  logic        [ApbAddrWidth-1:0] paddr,
    input  logic        [ApbDataWidth-1:0] pwdata,
    output logic        [ApbDataWidth-1:0] prdata,
    output logic                           pready,
    output logic                           pslverr,
    // frame boundary, reset clear and masks
    input  logic                           frame_sync,
    input  logic                           ctrl_clear_done,
    output part_masks_t                    ctrl_port_masks,
    // slices
    input  logic        [   NumSlices-1:0] slice_ctrl_wb_err_valid,
    input  wb_err_t     [   NumSlices-1:0] slice_ctrl_wb_err,
    input  logic        [   NumSlices-1:0] slice_ctrl_hit_valid,
    input  part_id_t    [   NumSlices-1:0] slice_ctrl_hit_part,
    input  part_occ_t   [   NumSlices-1:0] slice_ctrl_occ,
    input  logic        [   NumSlices-1:0] slice_ctrl_ecc_err_valid,
    input  ecc_err_t    [   NumSlices-1:0] slice_ctrl_ecc_err,
    input  logic        [   NumSlices-1:0] slice_ctrl_ecc_corr_valid,
    output logic                           maint_slice_start,
    output maint_cmd_t                     maint_slice_cmd,
    input  logic        [   NumSlices-1:0] slice_maint_done,
    output logic        [   NumSlices-1:0] stash_slice_pf_valid,
    output pf_req_t     [   NumSlices-1:0] stash_slice_pf,
    input  logic        [   NumSlices-1:0] slice_stash_pf_ready,
    input  logic        [   NumSlices-1:0] slice_stash_pf_done_valid,
    input  logic        [   NumSlices-1:0] slice_stash_pf_done_err,
    output logic                           irq
);

  logic ctrl_maint_cmd_valid;
  maint_cmd_t ctrl_maint_cmd;
  logic ctrl_maint_reclaim_valid;
  part_masks_t ctrl_maint_reclaim_ways;
  logic maint_ctrl_busy;
  logic maint_ctrl_done;
  logic maint_ctrl_reclaim_done;
  logic maint_ctrl_err;

  logic ctrl_stash_desc_valid;
  pf_desc_t ctrl_stash_desc;
  logic stash_ctrl_full;
  logic stash_ctrl_busy;
  logic stash_ctrl_done;
  logic stash_ctrl_err;

  // Registers and interrupt
  lnd_part_ctrl u_part_ctrl (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .psel                     (psel),
      .penable                  (penable),
      .pwrite                   (pwrite),
      .paddr                    (paddr),
      .pwdata                   (pwdata),
      .prdata                   (prdata),
      .pready                   (pready),
      .pslverr                  (pslverr),
      .frame_sync               (frame_sync),
      .ctrl_clear_done          (ctrl_clear_done),
      .ctrl_port_masks          (ctrl_port_masks),
      .slice_ctrl_wb_err_valid  (slice_ctrl_wb_err_valid),
      .slice_ctrl_wb_err        (slice_ctrl_wb_err),
      .slice_ctrl_hit_valid     (slice_ctrl_hit_valid),
      .slice_ctrl_hit_part      (slice_ctrl_hit_part),
      .slice_ctrl_occ           (slice_ctrl_occ),
      .slice_ctrl_ecc_err_valid (slice_ctrl_ecc_err_valid),
      .slice_ctrl_ecc_err       (slice_ctrl_ecc_err),
      .slice_ctrl_ecc_corr_valid(slice_ctrl_ecc_corr_valid),
      .ctrl_maint_cmd_valid     (ctrl_maint_cmd_valid),
      .ctrl_maint_cmd           (ctrl_maint_cmd),
      .ctrl_maint_reclaim_valid (ctrl_maint_reclaim_valid),
      .ctrl_maint_reclaim_ways  (ctrl_maint_reclaim_ways),
      .maint_ctrl_busy          (maint_ctrl_busy),
      .maint_ctrl_done          (maint_ctrl_done),
      .maint_ctrl_reclaim_done  (maint_ctrl_reclaim_done),
      .maint_ctrl_err           (maint_ctrl_err),
      .ctrl_stash_desc_valid    (ctrl_stash_desc_valid),
      .ctrl_stash_desc          (ctrl_stash_desc),
      .stash_ctrl_full          (stash_ctrl_full),
      .stash_ctrl_busy          (stash_ctrl_busy),
      .stash_ctrl_done          (stash_ctrl_done),
      .stash_ctrl_err           (stash_ctrl_err),
      .irq                      (irq)
  );

  // Maintenance engine
  lnd_maint u_maint (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ctrl_clear_done         (ctrl_clear_done),
      .ctrl_maint_cmd_valid    (ctrl_maint_cmd_valid),
      .ctrl_maint_cmd          (ctrl_maint_cmd),
      .ctrl_maint_reclaim_valid(ctrl_maint_reclaim_valid),
      .ctrl_maint_reclaim_ways (ctrl_maint_reclaim_ways),
      .ctrl_maint_masks        (ctrl_port_masks),
      .maint_ctrl_busy         (maint_ctrl_busy),
      .maint_ctrl_done         (maint_ctrl_done),
      .maint_ctrl_reclaim_done (maint_ctrl_reclaim_done),
      .maint_ctrl_err          (maint_ctrl_err),
      .slice_maint_wb_err_valid(slice_ctrl_wb_err_valid),
      .maint_slice_start       (maint_slice_start),
      .maint_slice_cmd         (maint_slice_cmd),
      .slice_maint_done        (slice_maint_done)
  );

  // Stash prefill engine
  lnd_stash u_stash (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .ctrl_clear_done          (ctrl_clear_done),
      .ctrl_stash_desc_valid    (ctrl_stash_desc_valid),
      .ctrl_stash_desc          (ctrl_stash_desc),
      .ctrl_stash_masks         (ctrl_port_masks),
      .stash_ctrl_full          (stash_ctrl_full),
      .stash_ctrl_busy          (stash_ctrl_busy),
      .stash_ctrl_done          (stash_ctrl_done),
      .stash_ctrl_err           (stash_ctrl_err),
      .stash_slice_pf_valid     (stash_slice_pf_valid),
      .stash_slice_pf           (stash_slice_pf),
      .slice_stash_pf_ready     (slice_stash_pf_ready),
      .slice_stash_pf_done_valid(slice_stash_pf_done_valid),
      .slice_stash_pf_done_err  (slice_stash_pf_done_err)
  );

endmodule
