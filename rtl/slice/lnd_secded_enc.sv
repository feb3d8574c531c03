// SECDED (72,64) encoder

module lnd_secded_enc #(
    localparam int DataBits  = 64,
    localparam int CheckBits = 8
) (
    input  logic [ DataBits-1:0] data,
    output logic [CheckBits-1:0] check
);

  // Hsiao parity-check rows, one per check bit. Data columns 0 to 55 have weight 3
  // and columns 56 to 63 weight 5, so every row has 26 ones.
  localparam logic [CheckBits-1:0][DataBits-1:0] CheckRows = {
    64'hF8ED348D221A4420,
    64'h7CDAAA4A91152210,
    64'h3EB65926488C9108,
    64'h1F71C711C4438884,
    64'h8F0FC0F03C207842,
    64'hC7003FF003E007C1,
    64'hE300000FFFE0003F,
    64'hF1000000001FFFFF
  };

  // Check bits
  always_comb begin
    for (int row = 0; row < CheckBits; row++) begin
      check[row] = ^(data & CheckRows[row]);
    end
  end

endmodule
