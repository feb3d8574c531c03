// Slice data array

module lnd_data_array
  import lnd_pkg::*;
#(
    parameter int SetsPerSlice = 1024
) (
    input  logic    clk,
    input  logic    rst_n,
    input  logic    tag_data_req_valid_s3,
    input  da_req_t tag_data_req_s3,
    input  logic    tag_data_wr_valid_s6,
    // The S6 port always writes, so its write bit is not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  da_req_t tag_data_wr_s6,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic    data_tag_rsp_valid_s5,
    output da_rsp_t data_tag_rsp_s5,
    // read-out of a whole line in a bank that neither access uses, steered from the
    // offer alone and taken when valid
    input  logic    [3:0] tag_data_out_offer,
    input  logic    tag_data_out_valid,
    // A smaller slice leaves the top set bits unused
    /* verilator lint_off UNUSEDSIGNAL */
    input  set_idx_t tag_data_out_set,
    /* verilator lint_on UNUSEDSIGNAL */
    input  way_idx_t tag_data_out_way,
    output logic    data_tag_out_valid,
    output da_rsp_t data_tag_out
);

  localparam int NumBanks = 4;
  localparam int BankBits = $clog2(NumBanks);
  localparam int SetBits = $clog2(SetsPerSlice);
  localparam int BankDepth = SetsPerSlice / NumBanks * NumWays;
  localparam int RowWidth = $clog2(BankDepth);
  localparam int GranuleBits = 64;
  localparam int CheckBits = 8;
  localparam int CodeBits = GranuleBits + CheckBits;

  // A poisoned granule stores its check bits inverted. The syndrome is then all
  // ones, an even weight, which the decoder reports as uncorrectable.
  localparam logic [CheckBits-1:0] PoisonCheck = '1;

  typedef logic [BankBits-1:0] bank_idx_t;
  typedef logic [RowWidth-1:0] row_t;
  typedef logic [GranuleBits-1:0] granule_t;
  typedef logic [CheckBits-1:0] check_t;
  typedef logic [CodeBits-1:0] code_t;
  typedef logic [GranulesPerLine-1:0] gran_mask_t;

  bank_idx_t                                             req_bank_s3;
  row_t                                                  req_row_s3;
  bank_idx_t                                             wr_bank_s6;
  row_t                                                  wr_row_s6;
  check_t     [GranulesPerLine-1:0]                      req_check_s3;
  check_t     [GranulesPerLine-1:0]                      wr_check_s6;
  code_t      [GranulesPerLine-1:0]                      req_code_s3;
  code_t      [GranulesPerLine-1:0]                      wr_code_s6;

  logic       [       NumBanks-1:0]                      bank_wr_hit;
  logic       [       NumBanks-1:0]                      bank_req_hit;
  logic       [       NumBanks-1:0][GranulesPerLine-1:0] ram_en;
  logic       [       NumBanks-1:0]                      ram_we;
  row_t       [       NumBanks-1:0]                      ram_row;
  code_t      [       NumBanks-1:0][GranulesPerLine-1:0] ram_wdata;
  code_t      [       NumBanks-1:0][GranulesPerLine-1:0] ram_rdata_s4;

  logic                                                  read_s3;
  logic                                                  read_valid_s4_q;
  bank_idx_t                                             read_bank_s4_q;
  gran_mask_t                                            read_gran_s4_q;
  code_t      [GranulesPerLine-1:0]                      read_code_s4;
  granule_t   [GranulesPerLine-1:0]                      read_data_s4;
  gran_mask_t                                            read_corrected_s4;
  gran_mask_t                                            read_uncorrectable_s4;

  logic                                                  rsp_valid_s5_q;
  da_rsp_t                                               rsp_s5_q;

  bank_idx_t                                             out_bank;
  row_t                                                  out_row;
  logic                                                  out_valid_q;
  bank_idx_t                                             out_bank_q;
  code_t      [GranulesPerLine-1:0]                      out_code;
  granule_t   [GranulesPerLine-1:0]                      out_data;
  gran_mask_t                                            out_corrected;
  gran_mask_t                                            out_uncorrectable;
  logic                                                  out_rsp_valid_q;
  da_rsp_t                                               out_rsp_q;

  // Bank and row of each access
  assign req_bank_s3 = tag_data_req_s3.set[BankBits-1:0];
  assign req_row_s3  = {tag_data_req_s3.set[SetBits-1:BankBits], tag_data_req_s3.way};
  assign wr_bank_s6  = tag_data_wr_s6.set[BankBits-1:0];
  assign wr_row_s6   = {tag_data_wr_s6.set[SetBits-1:BankBits], tag_data_wr_s6.way};
  assign out_bank    = tag_data_out_set[BankBits-1:0];
  assign out_row     = {tag_data_out_set[SetBits-1:BankBits], tag_data_out_way};

  // Encode both write sources
  for (genvar granule = 0; granule < GranulesPerLine; granule++) begin : g_encode
    lnd_secded_enc u_req_enc (
        .data (tag_data_req_s3.data[granule*GranuleBits+:GranuleBits]),
        .check(req_check_s3[granule])
    );

    lnd_secded_enc u_wr_enc (
        .data (tag_data_wr_s6.data[granule*GranuleBits+:GranuleBits]),
        .check(wr_check_s6[granule])
    );

    assign req_code_s3[granule] = {
      req_check_s3[granule] ^ (tag_data_req_s3.poison[granule] ? PoisonCheck : '0),
      tag_data_req_s3.data[granule*GranuleBits+:GranuleBits]
    };
    assign wr_code_s6[granule] = {
      wr_check_s6[granule] ^ (tag_data_wr_s6.poison[granule] ? PoisonCheck : '0),
      tag_data_wr_s6.data[granule*GranuleBits+:GranuleBits]
    };
  end

  // Steer each bank to its access. The S6 write wins, then the S3 access, then the
  // offered read-out. The offer comes from registers and reads a bank that is
  // otherwise idle even when the lane does not take the line, so that the lane's
  // decision stays off the RAM inputs. The row falls to the read-out without a
  // select of its own, and only the enables look at the offer.
  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      bank_wr_hit[bank]  = tag_data_wr_valid_s6 && (wr_bank_s6 == bank_idx_t'(bank));
      bank_req_hit[bank] = tag_data_req_valid_s3 && (req_bank_s3 == bank_idx_t'(bank));
      if (bank_wr_hit[bank]) begin
        ram_en[bank]    = tag_data_wr_s6.gran_en;
        ram_we[bank]    = 1'b1;
        ram_row[bank]   = wr_row_s6;
        ram_wdata[bank] = wr_code_s6;
      end else begin
        ram_en[bank]    = bank_req_hit[bank] ? tag_data_req_s3.gran_en :
            {GranulesPerLine{tag_data_out_offer[bank]}};
        ram_we[bank] = bank_req_hit[bank] && tag_data_req_s3.write;
        ram_row[bank] = bank_req_hit[bank] ? req_row_s3 : out_row;
        ram_wdata[bank] = req_code_s3;
      end
    end
  end

  // Columns
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    for (genvar column = 0; column < GranulesPerLine; column++) begin : g_column
      lnd_ram_sp #(
          .Depth(BankDepth),
          .Width(CodeBits)
      ) u_ram (
          .clk  (clk),
          .en   (ram_en[bank][column]),
          .we   (ram_we[bank]),
          .addr (ram_row[bank]),
          .wdata(ram_wdata[bank][column]),
          .rdata(ram_rdata_s4[bank][column])
      );
    end
  end

  // Track the read into S4
  assign read_s3 = tag_data_req_valid_s3 && !tag_data_req_s3.write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_s4_q <= 1'b0;
    end else begin
      read_valid_s4_q <= read_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (read_s3) begin
      read_bank_s4_q <= req_bank_s3;
      read_gran_s4_q <= tag_data_req_s3.gran_en;
    end
  end

  // Check and correct the read bank
  assign read_code_s4 = ram_rdata_s4[read_bank_s4_q];

  for (genvar granule = 0; granule < GranulesPerLine; granule++) begin : g_decode
    lnd_secded_dec u_dec (
        .code_data    (read_code_s4[granule][GranuleBits-1:0]),
        .code_check   (read_code_s4[granule][CodeBits-1:GranuleBits]),
        .data         (read_data_s4[granule]),
        .corrected    (read_corrected_s4[granule]),
        .uncorrectable(read_uncorrectable_s4[granule])
    );
  end

  // Register the result for S5, zero for granules not read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_s5_q <= 1'b0;
    end else begin
      rsp_valid_s5_q <= read_valid_s4_q;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_s4_q) begin
      for (int granule = 0; granule < GranulesPerLine; granule++) begin
        rsp_s5_q.data[granule*GranuleBits+:GranuleBits] <=
            read_gran_s4_q[granule] ? read_data_s4[granule] : '0;
      end
      rsp_s5_q.corrected     <= read_corrected_s4 & read_gran_s4_q;
      rsp_s5_q.uncorrectable <= read_uncorrectable_s4 & read_gran_s4_q;
    end
  end

  assign data_tag_rsp_valid_s5 = rsp_valid_s5_q;
  assign data_tag_rsp_s5 = rsp_s5_q;

  // Check and correct the read-out with decoders of its own
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= tag_data_out_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (tag_data_out_valid) begin
      out_bank_q <= out_bank;
    end
  end

  assign out_code = ram_rdata_s4[out_bank_q];

  for (genvar granule = 0; granule < GranulesPerLine; granule++) begin : g_out_decode
    lnd_secded_dec u_dec (
        .code_data    (out_code[granule][GranuleBits-1:0]),
        .code_check   (out_code[granule][CodeBits-1:GranuleBits]),
        .data         (out_data[granule]),
        .corrected    (out_corrected[granule]),
        .uncorrectable(out_uncorrectable[granule])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_rsp_valid_q <= 1'b0;
    end else begin
      out_rsp_valid_q <= out_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (out_valid_q) begin
      out_rsp_q.data          <= line_data_t'(out_data);
      out_rsp_q.corrected     <= out_corrected;
      out_rsp_q.uncorrectable <= out_uncorrectable;
    end
  end

  assign data_tag_out_valid = out_rsp_valid_q;
  assign data_tag_out = out_rsp_q;

endmodule
