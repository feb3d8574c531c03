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

  typedef logic [NumReq-1:0] req_vec_t;
  typedef logic [2*NumReq-1:0] double_vec_t;

  req_vec_t    mask_q;
  req_vec_t    mask_next;
  double_vec_t double_req;
  double_vec_t double_prefix;
  double_vec_t double_first;
  req_vec_t    masked_prefix;
  req_vec_t    req_prefix;

  // Set every bit at or above the lowest set bit, in log depth
  function automatic double_vec_t prefix_or(double_vec_t vec);
    double_vec_t acc;
    acc = vec;
    for (int shift = 1; shift < 2 * NumReq; shift *= 2) begin
      acc = acc | (acc << shift);
    end
    return acc;
  endfunction

  // Grant the lowest request at or above the priority mask, else the lowest request. The
  // masked requests sit below a second copy of all requests, so one search covers both.
  // The mask holds the positions after the last grant, so an empty mask starts over at zero.
  assign double_req = {req, req & mask_q};
  assign double_prefix = prefix_or(double_req);
  assign double_first = double_prefix & ~(double_prefix << 1);
  assign gnt = double_first[NumReq-1:0] | double_first[2*NumReq-1:NumReq];

  // Move priority past the grant
  assign masked_prefix = double_prefix[NumReq-1:0];
  assign req_prefix = double_prefix[2*NumReq-1:NumReq];
  assign mask_next = masked_prefix[NumReq-1] ? (masked_prefix << 1) : (req_prefix << 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '1;
    end else if (advance && |req) begin
      mask_q <= mask_next;
    end
  end

endmodule
