// Data array checker

module lnd_data_array_chk
  import lnd_pkg::*;
#(
    parameter int SetsPerSlice = 1024
) (
    input logic    clk,
    input logic    rst_n,
    input logic    tag_data_req_valid_s3,
    // Data and poison bits are not checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input da_req_t tag_data_req_s3,
    input logic    tag_data_wr_valid_s6,
    input da_req_t tag_data_wr_s6,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic    tag_data_out_valid,
    input set_idx_t tag_data_out_set
);

  localparam int BankBits = 2;
  localparam int ReadToWrite = 3;

  // Sets inside the slice
  assert property (@(posedge clk) disable iff (!rst_n) tag_data_req_valid_s3 |->
                   int'(tag_data_req_s3.set) < SetsPerSlice)
  else $error("lnd_data_array: S3 set beyond the slice");
  assert property (@(posedge clk) disable iff (!rst_n) tag_data_wr_valid_s6 |->
                   int'(tag_data_wr_s6.set) < SetsPerSlice)
  else $error("lnd_data_array: S6 set beyond the slice");

  // One access per bank
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(tag_data_req_valid_s3 && tag_data_wr_valid_s6
                     && tag_data_req_s3.set[BankBits-1:0] == tag_data_wr_s6.set[BankBits-1:0]))
  else $error("lnd_data_array: S3 access and S6 write on one bank");

  // A read-out takes a bank that neither the S3 access nor the S6 write uses
  assert property (@(posedge clk) disable iff (!rst_n) tag_data_out_valid |->
                   int'(tag_data_out_set) < SetsPerSlice)
  else $error("lnd_data_array: read-out set beyond the slice");
  assert property (@(posedge clk) disable iff (!rst_n) tag_data_out_valid |->
                   !(tag_data_req_valid_s3
                     && tag_data_req_s3.set[BankBits-1:0] == tag_data_out_set[BankBits-1:0])
                   && !(tag_data_wr_valid_s6
                     && tag_data_wr_s6.set[BankBits-1:0] == tag_data_out_set[BankBits-1:0]))
  else $error("lnd_data_array: read-out in a bank that another access uses");

  // The S6 write stores whole granules of the line its slot read at S3
  assert property (@(posedge clk) disable iff (!rst_n) tag_data_wr_valid_s6 |->
                   tag_data_wr_s6.write && tag_data_wr_s6.gran_en != '0)
  else $error("lnd_data_array: S6 write without granules");
  assert property (@(posedge clk) disable iff (!rst_n) tag_data_wr_valid_s6 |-> $past(
      tag_data_req_valid_s3 && !tag_data_req_s3.write, ReadToWrite
  ) && $past(
      tag_data_req_s3.set, ReadToWrite
  ) == tag_data_wr_s6.set && $past(
      tag_data_req_s3.way, ReadToWrite
  ) == tag_data_wr_s6.way)
  else $error("lnd_data_array: S6 write without the S3 read of its line");

endmodule
