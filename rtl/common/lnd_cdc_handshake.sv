// Request and response handshake between clocks

module lnd_cdc_handshake #(
    parameter int ReqWidth = 8,
    parameter int RspWidth = 8
) (
    input  logic                src_clk,
    input  logic                src_rst_n,
    input  logic                src_open,
    input  logic                src_req_valid,
    input  logic [ReqWidth-1:0] src_req_data,
    output logic                src_req_busy,
    output logic                src_rsp_valid,
    output logic [RspWidth-1:0] src_rsp_data,
    input  logic                dst_clk,
    input  logic                dst_rst_n,
    input  logic                dst_open,
    output logic                dst_req_valid,
    output logic [ReqWidth-1:0] dst_req_data,
    input  logic                dst_rsp_valid,
    input  logic [RspWidth-1:0] dst_rsp_data
);

  logic                src_req_toggle_q;
  logic [ReqWidth-1:0] src_req_data_q;
  logic                src_busy_q;
  logic                src_rsp_toggle_sync;
  logic                src_rsp_seen_q;
  logic                src_rsp_valid_q;
  logic [RspWidth-1:0] src_rsp_data_q;
  logic                src_rsp_arrived;

  logic                dst_req_toggle_sync;
  logic                dst_req_seen_q;
  logic                dst_req_valid_q;
  logic [ReqWidth-1:0] dst_req_data_q;
  logic                dst_rsp_toggle_q;
  logic [RspWidth-1:0] dst_rsp_data_q;
  logic                dst_req_arrived;

  // Source: hold the request and flip its toggle
  always_ff @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      src_req_toggle_q <= 1'b0;
      src_busy_q       <= 1'b0;
    end else begin
      if (src_req_valid) begin
        src_req_toggle_q <= !src_req_toggle_q;
      end
      if (src_req_valid) begin
        src_busy_q <= 1'b1;
      end else if (src_rsp_valid_q) begin
        src_busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge src_clk) begin
    if (src_req_valid) begin
      src_req_data_q <= src_req_data;
    end
  end

  assign src_req_busy = src_busy_q;

  // Destination: take the request once its toggle has crossed
  lnd_cdc_sync #(
      .Width     (1),
      .ResetValue(1'b0)
  ) u_req_sync (
      .clk     (dst_clk),
      .rst_n   (dst_rst_n),
      .in_async(src_req_toggle_q),
      .out_sync(dst_req_toggle_sync)
  );

  // A closed side takes nothing
  assign dst_req_arrived = dst_open && (dst_req_toggle_sync != dst_req_seen_q);

  always_ff @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      dst_req_seen_q   <= 1'b0;
      dst_req_valid_q  <= 1'b0;
      dst_rsp_toggle_q <= 1'b0;
    end else begin
      dst_req_seen_q  <= dst_req_toggle_sync;
      dst_req_valid_q <= dst_req_arrived;
      if (dst_rsp_valid) begin
        dst_rsp_toggle_q <= !dst_rsp_toggle_q;
      end
    end
  end

  always_ff @(posedge dst_clk) begin
    if (dst_req_arrived) begin
      dst_req_data_q <= src_req_data_q;
    end
    if (dst_rsp_valid) begin
      dst_rsp_data_q <= dst_rsp_data;
    end
  end

  assign dst_req_valid = dst_req_valid_q;
  assign dst_req_data  = dst_req_data_q;

  // Source: take the response once its toggle has crossed
  lnd_cdc_sync #(
      .Width     (1),
      .ResetValue(1'b0)
  ) u_rsp_sync (
      .clk     (src_clk),
      .rst_n   (src_rst_n),
      .in_async(dst_rsp_toggle_q),
      .out_sync(src_rsp_toggle_sync)
  );

  assign src_rsp_arrived = src_open && (src_rsp_toggle_sync != src_rsp_seen_q);

  always_ff @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      src_rsp_seen_q  <= 1'b0;
      src_rsp_valid_q <= 1'b0;
    end else begin
      src_rsp_seen_q  <= src_rsp_toggle_sync;
      src_rsp_valid_q <= src_rsp_arrived;
    end
  end

  always_ff @(posedge src_clk) begin
    if (src_rsp_arrived) begin
      src_rsp_data_q <= dst_rsp_data_q;
    end
  end

  assign src_rsp_valid = src_rsp_valid_q;
  assign src_rsp_data  = src_rsp_data_q;

endmodule
