// SECDED (72,64) decoder

module lnd_secded_dec #(
    localparam int DataBits  = 64,
    localparam int CheckBits = 8
) (
    input  logic [ DataBits-1:0] code_data,
    input  logic [CheckBits-1:0] code_check,
    output logic [ DataBits-1:0] data,
    output logic                 corrected,
    output logic                 uncorrectable
);

  // Keep this table equal to the encoder's. The unit test checks every single-bit
  // syndrome.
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

  logic [CheckBits-1:0] expected_check;
  logic [CheckBits-1:0] syndrome;
  logic [ DataBits-1:0] data_flip;
  logic [CheckBits-1:0] check_flip;
  logic                 syndrome_odd;

  // Syndrome
  lnd_secded_enc u_check (
      .data (code_data),
      .check(expected_check)
  );

  assign syndrome = expected_check ^ code_check;
  assign syndrome_odd = ^syndrome;

  // Locate a single flipped bit
  always_comb begin
    for (int bit_index = 0; bit_index < DataBits; bit_index++) begin
      logic [CheckBits-1:0] column;
      for (int row = 0; row < CheckBits; row++) begin
        column[row] = CheckRows[row][bit_index];
      end
      data_flip[bit_index] = (syndrome == column);
    end
    for (int row = 0; row < CheckBits; row++) begin
      check_flip[row] = (syndrome == (CheckBits'(1'b1) << row));
    end
  end

  // Correct or flag
  assign data = code_data ^ data_flip;
  assign corrected = syndrome_odd && ((|data_flip) || (|check_flip));
  assign uncorrectable = (syndrome != '0) && !corrected;

endmodule
