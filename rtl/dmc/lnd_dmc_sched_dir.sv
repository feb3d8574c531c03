// Scheduler direction, write batches and forced entries

module lnd_dmc_sched_dir
  import lnd_dmc_pkg::*;
  import lnd_dmc_sched_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic        [            5:0] cfg_wr_high_mark,
    input  logic        [            5:0] cfg_wr_low_mark,
    input  logic        [ BatchWidth-1:0] cfg_wr_batch_budget,
    input  logic        [WriteIdxWidth:0] wr_count,
    input  logic                          rd_work,
    input  logic                          wr_work,
    input  entry_vec_t                    rd_force_cand,
    input  entry_vec_t                    wr_force_cand,
    input  age_matrix_t                   rd_older,
    input  age_matrix_t                   wr_older,
    input  entry_vec_t                    rd_mask,
    input  entry_vec_t                    wr_mask,
    input  q_view_t     [ EntryCount-1:0] rd_view,
    input  q_view_t     [ EntryCount-1:0] wr_view,
    input  logic                          report_valid,
    input  q_issue_t                      report,
    output logic                          dir_write,
    output logic                          force_active,
    output logic                          force_write,
    output entry_vec_t                    force_rd,
    output entry_vec_t                    force_wr,
    output logic        [   NumBanks-1:0] force_bank
);

  logic dir_q;
  logic dir_d;
  logic wr_high_q;
  logic wr_low_q;
  logic [BatchWidth-1:0] batch_q;
  logic [BatchWidth-1:0] batch_d;
  logic batch_done_q;
  logic budget_end_q;
  logic force_q;
  logic force_write_q;
  entry_idx_t force_index_q;
  entry_vec_t force_rd_q;
  entry_vec_t force_wr_q;
  logic [NumBanks-1:0] force_bank_q;
  logic last_force_write_q;
  entry_vec_t rd_first;
  entry_vec_t wr_first;
  logic take_write;
  entry_vec_t take_vec;
  entry_idx_t take_index;
  bank_t take_bank;
  logic take;
  logic release_force;
  logic unused_fields;

  // Watermarks, compared a clock ahead
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_high_q <= 1'b0;
      wr_low_q  <= 1'b1;
    end else begin
      wr_high_q <= (wr_count >= cfg_wr_high_mark);
      wr_low_q  <= (wr_count <= cfg_wr_low_mark);
    end
  end

  // Choose the direction
  always_comb begin
    if (force_q) begin
      dir_d = force_write_q;
    end else if (!dir_q) begin
      dir_d = wr_work && (!rd_work || (wr_high_q && (!budget_end_q || batch_done_q)));
    end else begin
      dir_d = !(rd_work && (!wr_work || wr_low_q || batch_done_q));
    end
  end

  // Clocks since the last turn, against the batch budget
  always_comb begin
    if (dir_d != dir_q) begin
      batch_d = cfg_wr_batch_budget;
    end else if (batch_q != '0) begin
      batch_d = batch_q - 1'b1;
    end else begin
      batch_d = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dir_q <= 1'b0;
      batch_q <= '0;
      batch_done_q <= 1'b0;
      budget_end_q <= 1'b0;
    end else begin
      dir_q <= dir_d;
      batch_q <= batch_d;
      batch_done_q <= (batch_d == '0) && (cfg_wr_batch_budget != '0);
      if (dir_q && !dir_d) begin
        budget_end_q <= batch_done_q && wr_work && !wr_low_q && !force_q;
      end else if (!dir_q && dir_d) begin
        budget_end_q <= 1'b0;
      end
    end
  end

  // Oldest urgent or aged entry of each direction that no recent pick took
  assign rd_first = oldest(rd_force_cand & ~rd_mask, rd_older);
  assign wr_first = oldest(wr_force_cand & ~wr_mask, wr_older);
  assign take_write = (wr_first != '0) && ((rd_first == '0) || !last_force_write_q);
  assign take_vec = take_write ? wr_first : rd_first;
  assign take = !force_q && (take_vec != '0);

  always_comb begin
    take_index = '0;
    take_bank  = '0;
    for (int i = 0; i < EntryCount; i++) begin
      if (take_vec[i]) begin
        take_index = take_index | entry_idx_t'(i);
        take_bank  = take_bank | (take_write ? wr_view[i].loc.bank : rd_view[i].loc.bank);
      end
    end
  end

  // Hold the forced entry until its last command is reported
  assign release_force = force_q && report_valid && report.last &&
      (report.write == force_write_q) && (report.index == force_index_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      force_q <= 1'b0;
      force_write_q <= 1'b0;
      force_index_q <= '0;
      force_rd_q <= '0;
      force_wr_q <= '0;
      force_bank_q <= '0;
      last_force_write_q <= 1'b0;
    end else if (take) begin
      force_q <= 1'b1;
      force_write_q <= take_write;
      force_index_q <= take_index;
      force_rd_q <= take_write ? '0 : take_vec;
      force_wr_q <= take_write ? take_vec : '0;
      force_bank_q <= bank_onehot(take_bank);
      last_force_write_q <= take_write;
    end else if (release_force) begin
      force_q <= 1'b0;
      force_rd_q <= '0;
      force_wr_q <= '0;
      force_bank_q <= '0;
    end
  end

  assign dir_write = dir_q;
  assign force_active = force_q;
  assign force_write = force_write_q;
  assign force_rd = force_rd_q;
  assign force_wr = force_wr_q;
  assign force_bank = force_bank_q;

  assign unused_fields = report.half;

endmodule
