// Port address skid buffer

module lnd_port_skid #(
    parameter int Width = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             enable,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [Width-1:0] in_data,
    output logic             out_valid,
    output logic [Width-1:0] out_data,
    input  logic             out_take
);

  logic             ready_q;
  logic             skid_valid_q;
  logic             skid_valid_d;
  logic [Width-1:0] skid_data_q;
  logic             in_handshake;

  // Pass the input straight through while the skid register is empty
  assign in_ready = ready_q && enable;
  assign in_handshake = in_valid && in_ready;
  assign out_valid = skid_valid_q || in_handshake;
  assign out_data = skid_valid_q ? skid_data_q : in_data;

  // Hold an address that the consumer did not take
  assign skid_valid_d = out_valid && !out_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      ready_q <= !skid_valid_d;
      skid_valid_q <= skid_valid_d;
    end
  end

  always_ff @(posedge clk) begin
    if (!skid_valid_q && in_handshake) begin
      skid_data_q <= in_data;
    end
  end

endmodule
