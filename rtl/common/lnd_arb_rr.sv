// Round-robin arbiter

module lnd_arb_rr #(
    parameter int NumReq = 4
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic [NumReq-1:0] req,
    input  logic              advance,
    output logic [NumReq-1:0] gnt
);

  logic [  NumReq-1:0] priority_q;
  logic [2*NumReq-1:0] double_req;
  logic [2*NumReq-1:0] double_gnt;

  // Grant the first request at or after the priority pointer
  assign double_req = {req, req};
  assign double_gnt = double_req & ~(double_req -{{NumReq{1'b0}}, priority_q});
  assign gnt = double_gnt[NumReq-1:0] | double_gnt[2*NumReq-1:NumReq];

  // Move priority past the grant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      priority_q <= {{(NumReq - 1) {1'b0}}, 1'b1};
    end else if (advance && |gnt) begin
      priority_q <= {gnt[NumReq-2:0], gnt[NumReq-1]};
    end
  end

endmodule
