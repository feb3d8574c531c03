// Scheduler candidate stage: registered ready bits of every queue entry

module lnd_dmc_sched_cand
  import lnd_dmc_pkg::*;
  import lnd_dmc_sched_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  q_view_t     [EntryCount-1:0] rd_view,
    input  q_view_t     [EntryCount-1:0] wr_view,
    input  logic        [  NumBanks-1:0] bank_open,
    input  bank_ready_t [  NumBanks-1:0] bank_ready,
    input  chan_ready_t                  chan_ready,
    input  logic                         force_active,
    input  entry_vec_t                   force_rd,
    input  entry_vec_t                   force_wr,
    input  logic        [  NumBanks-1:0] force_bank,
    output entry_cand_t [EntryCount-1:0] rd_cand,
    output entry_cand_t [EntryCount-1:0] wr_cand,
    output entry_vec_t                   rd_drop,
    output write_form_t [EntryCount-1:0] wr_form,
    output entry_vec_t                   rd_force_cand,
    output entry_vec_t                   wr_force_cand,
    output logic                         rd_work,
    output logic                         wr_work,
    output logic        [  NumBanks-1:0] bank_pending,
    output logic                         busy
);

  entry_cand_t [EntryCount-1:0] rd_cand_d;
  entry_cand_t [EntryCount-1:0] wr_cand_d;
  entry_cand_t [EntryCount-1:0] rd_cand_q;
  entry_cand_t [EntryCount-1:0] wr_cand_q;
  write_form_t [EntryCount-1:0] wr_form_d;
  write_form_t [EntryCount-1:0] wr_form_q;
  entry_vec_t rd_drop_q;
  entry_vec_t rd_force_q;
  entry_vec_t wr_force_q;
  entry_vec_t rd_force_d;
  entry_vec_t wr_force_d;
  logic rd_work_q;
  logic wr_work_q;
  logic [NumBanks-1:0] pending_q;
  logic busy_q;
  logic [NumBanks-1:0] rd_hit_banks;
  logic [NumBanks-1:0] wr_hit_banks;
  logic [NumBanks-1:0] pending_d;
  logic [NumBanks-1:0][EntryCount-1:0] rd_in_bank;
  logic [NumBanks-1:0][EntryCount-1:0] wr_in_bank;
  entry_vec_t rd_ready;
  entry_vec_t wr_ready;
  logic unused_fields;

  // Banks with queued entries and with ready row hits
  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      for (int i = 0; i < EntryCount; i++) begin
        rd_in_bank[bank][i] = rd_view[i].valid && (rd_view[i].loc.bank == bank_t'(bank));
        wr_in_bank[bank][i] = wr_view[i].valid && (wr_view[i].loc.bank == bank_t'(bank));
      end
    end
    for (int i = 0; i < EntryCount; i++) begin
      rd_ready[i] = rd_view[i].valid && rd_view[i].ready;
      wr_ready[i] = wr_view[i].valid && wr_view[i].ready;
    end
    for (int bank = 0; bank < NumBanks; bank++) begin
      rd_hit_banks[bank] = |(rd_in_bank[bank] & rd_ready & row_hits(rd_view));
      wr_hit_banks[bank] = |(wr_in_bank[bank] & wr_ready & row_hits(wr_view));
      pending_d[bank] = |rd_in_bank[bank] || |wr_in_bank[bank];
    end
  end

  function automatic entry_vec_t row_hits(q_view_t [EntryCount-1:0] view);
    entry_vec_t hits;
    for (int i = 0; i < EntryCount; i++) begin
      hits[i] = view[i].row_hit;
    end
    return hits;
  endfunction

  // Read entries
  always_comb begin
    for (int i = 0; i < EntryCount; i++) begin
      automatic bank_t bank = rd_view[i].loc.bank;
      automatic logic [NumBanks-1:0] onehot = bank_onehot(bank);
      automatic logic blocked = force_active && ((onehot & force_bank) != '0) && !force_rd[i];
      automatic logic base = rd_ready[i] && !blocked && chan_ready.any;
      automatic logic open = bank_open[bank];
      automatic logic hit = rd_view[i].row_hit && open;
      rd_cand_d[i].bank = onehot;
      rd_cand_d[i].column = base && hit && bank_ready[bank].col && chan_ready.rd;
      rd_cand_d[i].activate = !open;
      rd_cand_d[i].row = base && (open ? (!rd_view[i].row_hit && bank_ready[bank].pre &&
          (!rd_hit_banks[bank] || force_rd[i])) : (bank_ready[bank].act && chan_ready.act));
      rd_force_d[i] = rd_ready[i] && rd_view[i].aged;
    end
  end

  // Write entries and the form of their next command
  always_comb begin
    for (int i = 0; i < EntryCount; i++) begin
      automatic bank_t bank = wr_view[i].loc.bank;
      automatic logic [NumBanks-1:0] onehot = bank_onehot(bank);
      automatic logic blocked = force_active && ((onehot & force_bank) != '0) && !force_wr[i];
      automatic logic base = wr_ready[i] && !blocked && chan_ready.any;
      automatic logic open = bank_open[bank];
      automatic logic hit = wr_view[i].row_hit && open;
      automatic half_kind_t low = wr_view[i].halves[0];
      automatic half_kind_t high = wr_view[i].halves[1];
      automatic logic upper = (low == HalfNone) && (high != HalfNone);
      automatic half_kind_t chosen = upper ? high : low;
      wr_form_d[i].bl32 = (low == HalfFull) && (high == HalfFull);
      wr_form_d[i].half = upper;
      wr_form_d[i].mask = !wr_form_d[i].bl32 && (chosen != HalfFull);
      wr_form_d[i].last = wr_form_d[i].bl32 || upper || (high == HalfNone);
      wr_cand_d[i].bank = onehot;
      wr_cand_d[i].column = base && hit && bank_ready[bank].col && chan_ready.wr &&
          (!wr_form_d[i].mask || bank_ready[bank].mwr);
      wr_cand_d[i].activate = !open;
      wr_cand_d[i].row = base && (open ? (!wr_view[i].row_hit && bank_ready[bank].pre &&
          (!wr_hit_banks[bank] || force_wr[i])) : (bank_ready[bank].act && chan_ready.act));
      wr_force_d[i] = wr_ready[i] && (wr_view[i].urgent || wr_view[i].aged);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_cand_q <= '0;
      wr_cand_q <= '0;
      wr_form_q <= '0;
      rd_drop_q <= '0;
      rd_force_q <= '0;
      wr_force_q <= '0;
      rd_work_q <= 1'b0;
      wr_work_q <= 1'b0;
      pending_q <= '0;
      busy_q <= 1'b0;
    end else begin
      rd_cand_q <= rd_cand_d;
      wr_cand_q <= wr_cand_d;
      wr_form_q <= wr_form_d;
      for (int i = 0; i < EntryCount; i++) begin
        rd_drop_q[i] <= rd_view[i].valid;
      end
      rd_force_q <= rd_force_d;
      wr_force_q <= wr_force_d;
      rd_work_q <= |rd_ready;
      wr_work_q <= |wr_ready;
      pending_q <= pending_d;
      busy_q <= |pending_d;
    end
  end

  assign rd_cand = rd_cand_q;
  assign wr_cand = wr_cand_q;
  assign wr_form = wr_form_q;
  assign rd_drop = rd_drop_q;
  assign rd_force_cand = rd_force_q;
  assign wr_force_cand = wr_force_q;
  assign rd_work = rd_work_q;
  assign wr_work = wr_work_q;
  assign bank_pending = pending_q;
  assign busy = busy_q;

  // Request timing is kept elsewhere
  assign unused_fields = ^{chan_ready.mrr, chan_ready.refpb, chan_ready.refab, chan_ready.zqlatch,
                           chan_ready.srx, chan_ready.pde, chan_ready.pdx};

endmodule
