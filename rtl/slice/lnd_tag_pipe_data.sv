// Tag pipeline data stages

module lnd_tag_pipe_data
  import lnd_pkg::*;
  import lnd_slice_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    // slot that passed S2
    input  logic                      pipe_data_valid_s2,
    input  data_op_t                  pipe_data_op_s2,
    input  slot_data_t                pipe_data_line_s2,
    // data array
    output logic                      tag_data_req_valid_s3,
    output da_req_t                   tag_data_req_s3,
    output logic                      tag_data_wr_valid_s6,
    output da_req_t                   tag_data_wr_s6,
    input  logic                      data_tag_rsp_valid_s5,
    input  da_rsp_t                   data_tag_rsp_s5,
    // responses and write acks
    output logic       [NumPorts-1:0] slice_xbar_rsp_valid,
    output rsp_beat_t  [NumPorts-1:0] slice_xbar_rsp_beat,
    output logic       [NumPorts-1:0] slice_xbar_wack_valid,
    output wack_t      [NumPorts-1:0] slice_xbar_wack,
    // write acknowledgements from the MSHRs
    input  logic                      mshr_data_ack_valid,
    // The entry and target fields are for the MSHRs only
    /* verilator lint_off UNUSEDSIGNAL */
    input  mshr_ack_t                 mshr_data_ack,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                      data_mshr_ack_take,
    // eviction buffer
    output logic                      tag_evict_data_valid_s6,
    output evict_idx_t                tag_evict_data_idx_s6,
    output line_data_t                tag_evict_data_s6,
    output line_strb_t                tag_evict_strb_s6,
    // data error reports
    output logic                      tag_ctrl_ecc_err_valid,
    output ecc_err_t                  tag_ctrl_ecc_err,
    output logic                      tag_ctrl_ecc_corr_valid,
    // partial writes in S3, S4 and S5
    output logic       [         2:0] data_pipe_rmw_valid,
    output set_idx_t   [         2:0] data_pipe_rmw_set,
    // line transfer and error reports of the pipeline, and those of the read-out lane
    output logic                      data_pipe_evict_s3,
    output logic                      data_pipe_ecc_err_s5,
    output logic                      data_pipe_ecc_corr_s5,
    input  logic                      out_data_valid,
    input  evict_idx_t                out_data_idx,
    input  line_data_t                out_data,
    input  logic                      out_ecc_err_valid,
    input  line_addr_t                out_ecc_err_line,
    input  logic                      out_ecc_corr_valid
);

  localparam int HalfBits = DataWidth;

  logic       valid_s3_q;
  data_op_t   op_s3_q;
  slot_data_t line_s3_q;
  logic       valid_s4_q;
  data_op_t   op_s4_q;
  slot_data_t line_s4_q;
  logic       valid_s5_q;
  // The access fields are spent at S3
  /* verilator lint_off UNUSEDSIGNAL */
  data_op_t   op_s5_q;
  /* verilator lint_on UNUSEDSIGNAL */
  slot_data_t line_s5_q;

  line_data_t array_data_s5;
  gran_mask_t array_bad_s5;
  line_data_t rsp_data_s5;
  halves_t    rsp_err_s5;
  line_data_t merged_s5;
  gran_mask_t poison_s5;

  logic       rsp_valid_s6_q;
  port_idx_t  rsp_port_s6_q;
  req_tag_t   rsp_tag_s6_q;
  halves_t    rsp_halves_s6_q;
  line_data_t rsp_data_s6_q;
  halves_t    rsp_err_s6_q;
  logic       wr_valid_s6_q;
  da_req_t    wr_s6_q;
  logic       wack_valid_s6_q;
  port_idx_t  wack_port_s6_q;
  wack_t      wack_s6_q;
  logic       evict_valid_s6_q;
  evict_idx_t evict_idx_s6_q;
  line_data_t evict_data_s6_q;
  line_strb_t evict_strb_s6_q;

  logic       ecc_err_s5;
  logic       ecc_err_valid_s6_q;
  ecc_err_t   ecc_err_s6_q;
  logic       ecc_corr_valid_s6_q;

  logic       second_valid_q;
  port_idx_t  second_port_q;
  rsp_beat_t  second_beat_q;
  logic       first_valid_s6;
  rsp_beat_t  first_beat_s6;

  // Carry the slot to S5
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3_q <= 1'b0;
      valid_s4_q <= 1'b0;
      valid_s5_q <= 1'b0;
    end else begin
      valid_s3_q <= pipe_data_valid_s2;
      valid_s4_q <= valid_s3_q;
      valid_s5_q <= valid_s4_q;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_data_valid_s2) begin
      op_s3_q   <= pipe_data_op_s2;
      line_s3_q <= pipe_data_line_s2;
    end
    if (valid_s3_q) begin
      op_s4_q   <= op_s3_q;
      line_s4_q <= line_s3_q;
    end
    if (valid_s4_q) begin
      op_s5_q   <= op_s4_q;
      line_s5_q <= line_s4_q;
    end
  end

  // Present the S3 access
  assign tag_data_req_valid_s3 = valid_s3_q && op_s3_q.da_valid;

  always_comb begin
    tag_data_req_s3.write = op_s3_q.da_write;
    tag_data_req_s3.set = op_s3_q.set;
    tag_data_req_s3.way = op_s3_q.way;
    tag_data_req_s3.gran_en = op_s3_q.gran;
    tag_data_req_s3.poison = '0;
    tag_data_req_s3.data = line_s3_q.data;
  end

  // Take the array data at S5
  assign array_data_s5 = data_tag_rsp_s5.data;
  assign array_bad_s5  = data_tag_rsp_valid_s5 ? data_tag_rsp_s5.uncorrectable : '0;

  // Form the response
  always_comb begin
    rsp_data_s5 = op_s5_q.rsp_buffered ? line_s5_q.data : array_data_s5;
    for (int half = 0; half < BeatsPerLine; half++) begin
      rsp_err_s5[half] = op_s5_q.rsp_err ||
          (!op_s5_q.rsp_buffered && |array_bad_s5[half*GranulesPerHalf+:GranulesPerHalf]);
    end
  end

  // Merge a partial write and poison the granules that could not be read
  always_comb begin
    for (int b = 0; b < LineBytes; b++) begin
      merged_s5[b*8+:8] = line_s5_q.strb[b] ? line_s5_q.data[b*8+:8] : array_data_s5[b*8+:8];
    end
    for (int g = 0; g < GranulesPerLine; g++) begin
      poison_s5[g] = array_bad_s5[g] && op_s5_q.gran[g] &&
          !(&line_s5_q.strb[g*GranuleBytes+:GranuleBytes]);
    end
  end

  // Find an uncorrectable granule that the access could not hide
  always_comb begin
    ecc_err_s5 = 1'b0;
    if (valid_s5_q && data_tag_rsp_valid_s5) begin
      if (op_s5_q.rmw) begin
        ecc_err_s5 = |poison_s5;
      end else if ((op_s5_q.rsp && !op_s5_q.rsp_buffered) || op_s5_q.evict_victim) begin
        ecc_err_s5 = |array_bad_s5;
      end
    end
  end

  // Register the S6 outputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_s6_q   <= 1'b0;
      wr_valid_s6_q    <= 1'b0;
      wack_valid_s6_q  <= 1'b0;
      evict_valid_s6_q <= 1'b0;
      ecc_err_valid_s6_q <= 1'b0;
      ecc_corr_valid_s6_q <= 1'b0;
    end else begin
      ecc_err_valid_s6_q <= ecc_err_s5 || out_ecc_err_valid;
      ecc_corr_valid_s6_q <= data_pipe_ecc_corr_s5 || out_ecc_corr_valid;
      rsp_valid_s6_q   <= valid_s5_q && op_s5_q.rsp;
      wr_valid_s6_q    <= valid_s5_q && op_s5_q.rmw;
      wack_valid_s6_q  <= valid_s5_q && op_s5_q.wack;
      evict_valid_s6_q <= valid_s5_q && op_s5_q.evict;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s5_q && op_s5_q.rsp) begin
      rsp_port_s6_q   <= op_s5_q.port;
      rsp_tag_s6_q    <= op_s5_q.tag;
      rsp_halves_s6_q <= op_s5_q.halves;
      rsp_data_s6_q   <= rsp_data_s5;
      rsp_err_s6_q    <= rsp_err_s5;
    end
    if (valid_s5_q && op_s5_q.rmw) begin
      wr_s6_q.write   <= 1'b1;
      wr_s6_q.set     <= op_s5_q.set;
      wr_s6_q.way     <= op_s5_q.way;
      wr_s6_q.gran_en <= op_s5_q.gran;
      wr_s6_q.poison  <= poison_s5;
      wr_s6_q.data    <= merged_s5;
    end
    if (valid_s5_q && op_s5_q.wack) begin
      wack_port_s6_q   <= op_s5_q.port;
      wack_s6_q.tag    <= op_s5_q.tag;
      wack_s6_q.slverr <= op_s5_q.wack_err || (op_s5_q.rmw && |poison_s5);
    end
    if (ecc_err_s5) begin
      ecc_err_s6_q.line_addr <= op_s5_q.line_addr;
      ecc_err_s6_q.kind <= op_s5_q.ecc_kind;
    end else if (out_ecc_err_valid) begin
      ecc_err_s6_q.line_addr <= out_ecc_err_line;
      ecc_err_s6_q.kind <= EccKindWriteBack;
    end
    if (valid_s5_q && op_s5_q.evict) begin
      evict_idx_s6_q  <= op_s5_q.evict_idx;
      evict_data_s6_q <= op_s5_q.evict_victim ? array_data_s5 : line_s5_q.data;
      evict_strb_s6_q <= op_s5_q.evict_victim ? '1 : line_s5_q.strb;
    end
  end

  // Report partial writes still to be written
  assign data_pipe_rmw_valid = {
    valid_s5_q && op_s5_q.rmw, valid_s4_q && op_s4_q.rmw, valid_s3_q && op_s3_q.rmw
  };
  assign data_pipe_rmw_set = {op_s5_q.set, op_s4_q.set, op_s3_q.set};

  // Write back a read-modify-write at S6
  assign tag_data_wr_valid_s6 = wr_valid_s6_q;
  assign tag_data_wr_s6 = wr_s6_q;

  // Send the first response beat now and a second one in the next cycle
  assign first_valid_s6 = rsp_valid_s6_q;

  always_comb begin
    first_beat_s6.rob_idx = rsp_tag_s6_q;
    first_beat_s6.beat = !rsp_halves_s6_q[0];
    first_beat_s6.last = !(&rsp_halves_s6_q);
    first_beat_s6.slverr = rsp_halves_s6_q[0] ? rsp_err_s6_q[0] : rsp_err_s6_q[1];
    first_beat_s6.data = rsp_halves_s6_q[0] ? rsp_data_s6_q[0+:HalfBits] :
        rsp_data_s6_q[HalfBits+:HalfBits];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_valid_q <= 1'b0;
    end else begin
      second_valid_q <= rsp_valid_s6_q && (&rsp_halves_s6_q);
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_valid_s6_q && (&rsp_halves_s6_q)) begin
      second_port_q         <= rsp_port_s6_q;
      second_beat_q.rob_idx <= rsp_tag_s6_q;
      second_beat_q.beat    <= 1'b1;
      second_beat_q.last    <= 1'b1;
      second_beat_q.slverr  <= rsp_err_s6_q[1];
      second_beat_q.data    <= rsp_data_s6_q[HalfBits+:HalfBits];
    end
  end

  // Steer beats and acks to their ports
  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      slice_xbar_rsp_valid[port] = 1'b0;
      slice_xbar_rsp_beat[port]  = first_beat_s6;
      if (first_valid_s6 && (rsp_port_s6_q == port_idx_t'(port))) begin
        slice_xbar_rsp_valid[port] = 1'b1;
      end else if (second_valid_q && (second_port_q == port_idx_t'(port))) begin
        slice_xbar_rsp_valid[port] = 1'b1;
        slice_xbar_rsp_beat[port]  = second_beat_q;
      end
      slice_xbar_wack_valid[port] = wack_valid_s6_q && (wack_port_s6_q == port_idx_t'(port));
      slice_xbar_wack[port] = wack_s6_q;
      if (!slice_xbar_wack_valid[port] && mshr_data_ack_valid &&
          (mshr_data_ack.port == port_idx_t'(port))) begin
        slice_xbar_wack_valid[port] = 1'b1;
        slice_xbar_wack[port].tag = mshr_data_ack.tag;
        slice_xbar_wack[port].slverr = 1'b0;
      end
    end
  end

  // Send an MSHR acknowledgement unless S6 acknowledges on its port
  assign data_mshr_ack_take = mshr_data_ack_valid &&
      !(wack_valid_s6_q && (wack_port_s6_q == mshr_data_ack.port));

  // Report data errors, those of the read-out lane in cycles the pipeline leaves free
  assign data_pipe_ecc_err_s5 = ecc_err_s5;
  assign data_pipe_ecc_corr_s5 = valid_s5_q && data_tag_rsp_valid_s5 && |data_tag_rsp_s5.corrected;
  assign tag_ctrl_ecc_err_valid = ecc_err_valid_s6_q;
  assign tag_ctrl_ecc_err = ecc_err_s6_q;
  assign tag_ctrl_ecc_corr_valid = ecc_corr_valid_s6_q;

  // Pass the line to the eviction buffer. The read-out lane uses the port only in
  // cycles that the pipeline leaves free.
  assign data_pipe_evict_s3 = valid_s3_q && op_s3_q.evict;
  assign tag_evict_data_valid_s6 = evict_valid_s6_q || out_data_valid;
  assign tag_evict_data_idx_s6 = evict_valid_s6_q ? evict_idx_s6_q : out_data_idx;
  assign tag_evict_data_s6 = evict_valid_s6_q ? evict_data_s6_q : out_data;
  assign tag_evict_strb_s6 = evict_valid_s6_q ? evict_strb_s6_q : '1;

endmodule
