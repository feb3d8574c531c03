// SECDED encoder and decoder test

module lnd_secded_tb;

  localparam int DataBits = 64;
  localparam int CheckBits = 8;
  localparam int CodeBits = DataBits + CheckBits;
  localparam int RandomWords = 40;
  localparam int PairWords = 6;

  logic [ DataBits-1:0] enc_data;
  logic [CheckBits-1:0] enc_check;
  logic [ DataBits-1:0] dec_code_data;
  logic [CheckBits-1:0] dec_code_check;
  logic [ DataBits-1:0] dec_data;
  logic                 dec_corrected;
  logic                 dec_uncorrectable;

  int                   passed;
  int                   failed;

  lnd_secded_enc u_enc (
      .data (enc_data),
      .check(enc_check)
  );

  lnd_secded_dec u_dec (
      .code_data    (dec_code_data),
      .code_check   (dec_code_check),
      .data         (dec_data),
      .corrected    (dec_corrected),
      .uncorrectable(dec_uncorrectable)
  );

  // Decode a code word and compare with the expected outcome
  task automatic decode_expect(input logic [CodeBits-1:0] code, input logic [DataBits-1:0] data,
                               input logic corrected, input logic uncorrectable, input string what);
    dec_code_data  = code[DataBits-1:0];
    dec_code_check = code[CodeBits-1:DataBits];
    #1;
    if (dec_corrected !== corrected || dec_uncorrectable !== uncorrectable
        || (!uncorrectable && dec_data !== data)) begin
      failed++;
      if (failed <= 10) begin
        $display("FAIL %s: code %h, got data %h corrected %b uncorrectable %b, expected %h %b %b",
                 what, code, dec_data, dec_corrected, dec_uncorrectable, data, corrected,
                 uncorrectable);
      end
    end else begin
      passed++;
    end
  endtask

  // Check one data word against every single flip and some or all double flips
  task automatic check_word(input logic [DataBits-1:0] data, input bit all_pairs);
    logic [CodeBits-1:0] code;
    int first;
    int second;
    enc_data = data;
    #1;
    code = {enc_check, data};

    decode_expect(code, data, 1'b0, 1'b0, "clean");
    decode_expect(code ^ {8'hFF, 64'h0}, data, 1'b0, 1'b1, "poison");

    for (int position = 0; position < CodeBits; position++) begin
      decode_expect(code ^ (CodeBits'(1) << position), data, 1'b1, 1'b0, "single");
    end

    if (all_pairs) begin
      for (first = 0; first < CodeBits; first++) begin
        for (second = first + 1; second < CodeBits; second++) begin
          decode_expect(code ^ (CodeBits'(1) << first) ^ (CodeBits'(1) << second), data, 1'b0, 1'b1,
                        "double");
        end
      end
    end else begin
      for (int pair = 0; pair < 200; pair++) begin
        first  = $urandom_range(CodeBits - 1);
        second = (first + 1 + $urandom_range(CodeBits - 2)) % CodeBits;
        decode_expect(code ^ (CodeBits'(1) << first) ^ (CodeBits'(1) << second), data, 1'b0, 1'b1,
                      "double");
      end
    end
  endtask

  initial begin
    logic [DataBits-1:0] word;
    int seed;
    passed = 0;
    failed = 0;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("secded: seed %0d", seed);

    // Corner words with every double flip
    check_word('0, 1'b1);
    check_word('1, 1'b1);
    for (int word_index = 0; word_index < PairWords; word_index++) begin
      word = {$urandom(), $urandom()};
      check_word(word, 1'b1);
    end
    $display("secded: corner and exhaustive-pair words done, %0d passed, %0d failed", passed,
             failed);

    // Walking ones and random words
    for (int position = 0; position < DataBits; position++) begin
      check_word(DataBits'(1) << position, 1'b0);
    end
    for (int word_index = 0; word_index < RandomWords; word_index++) begin
      word = {$urandom(), $urandom()};
      check_word(word, 1'b0);
    end
    $display("secded: walking-one and random words done");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "secded: FAIL");
    end
    $finish;
  end

endmodule
