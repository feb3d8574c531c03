// Scheduler pick of one command a clock

module lnd_dmc_sched_pick
  import lnd_dmc_pkg::*;
  import lnd_dmc_sched_pkg::*;
(
    input  q_view_t     [EntryCount-1:0] rd_view,
    input  q_view_t     [EntryCount-1:0] wr_view,
    input  age_matrix_t                  rd_older,
    input  age_matrix_t                  wr_older,
    input  entry_cand_t [EntryCount-1:0] rd_cand,
    input  entry_cand_t [EntryCount-1:0] wr_cand,
    input  entry_vec_t                   rd_drop,
    input  write_form_t [EntryCount-1:0] wr_form,
    input  pick_mask_t                   mask_last,
    input  pick_mask_t                   mask_prev,
    input  logic                         dir_write,
    input  logic                         force_active,
    input  logic                         force_write,
    input  entry_vec_t                   force_rd,
    input  entry_vec_t                   force_wr,
    input  logic                         hold,
    input  logic                         stopped,
    input  logic                         cke_low,
    input  logic                         seq_valid,
    input  mnt_req_t                     seq_req,
    input  logic                         seq_ok,
    input  logic                         maint_valid,
    input  mnt_req_t                     maint_req,
    input  logic                         maint_ok,
    input  cmd_kind_t                    maint_kind,
    input  logic                         maint_final,
    input  logic                         maint_late,
    input  logic        [  NumBanks-1:0] maint_hold,
    input  logic        [  NumBanks-1:0] close_ok,
    output sched_pick_t                  pick,
    output pick_mask_t                   pick_mask,
    output logic                         maint_prep,
    output row_t                         pick_row
);

  logic all_mask;
  logic [NumBanks-1:0] bank_mask;
  logic [NumBanks-1:0] entry_bank_mask;
  logic col_mask;
  logic act_mask;
  logic quiet;
  entry_vec_t rd_mask;
  entry_vec_t wr_mask;
  entry_vec_t rd_col;
  entry_vec_t rd_row;
  entry_vec_t rd_drop_ok;
  entry_vec_t rd_drop_first;
  port_idx_t last_port;
  axi_id_t last_id;
  port_idx_t prev_port;
  axi_id_t prev_id;
  entry_vec_t wr_col;
  entry_vec_t wr_row;
  logic queue_ok;
  logic work_ok;
  logic eff_write;
  entry_vec_t col_set;
  entry_vec_t row_set;
  entry_vec_t force_set;
  age_matrix_t older;
  entry_vec_t col_first;
  entry_vec_t row_first;
  entry_vec_t entry_sel;
  logic entry_any;
  logic entry_col;
  logic entry_act;
  q_view_t view_sel;
  write_form_t form_sel;
  logic [NumBanks-1:0] bank_sel;
  entry_idx_t index_sel;
  logic maint_forced;
  logic seq_go;
  logic maint_go;
  logic maint_special;
  logic [NumBanks-1:0] close_set;
  logic [NumBanks-1:0] close_sel;
  bank_t close_bank;
  logic unused_fields;

  // Masks of the last two picks
  assign all_mask = mask_last.special || mask_prev.special;
  assign bank_mask = mask_last.banks | mask_prev.banks | {NumBanks{all_mask}};
  assign col_mask = mask_last.column || mask_prev.column || all_mask;
  assign act_mask = mask_last.activate || mask_prev.activate || all_mask;
  assign entry_bank_mask = bank_mask | maint_hold;
  assign quiet = !mask_last.valid && !mask_prev.valid;
  assign rd_mask = mask_last.reads | mask_prev.reads;
  assign wr_mask = mask_last.writes | mask_prev.writes;

  // Port and ID of the reads of the last two picks
  always_comb begin
    last_port = '0;
    last_id   = '0;
    prev_port = '0;
    prev_id   = '0;
    for (int i = 0; i < EntryCount; i++) begin
      if (mask_last.reads[i]) begin
        last_port = last_port | rd_view[i].port;
        last_id   = last_id | rd_view[i].id;
      end
      if (mask_prev.reads[i]) begin
        prev_port = prev_port | rd_view[i].port;
        prev_id   = prev_id | rd_view[i].id;
      end
    end
  end

  // Entries that can go now
  always_comb begin
    for (int i = 0; i < EntryCount; i++) begin
      automatic logic rd_free = !rd_mask[i] && ((rd_cand[i].bank & entry_bank_mask) == '0);
      automatic logic wr_free = !wr_mask[i] && ((wr_cand[i].bank & entry_bank_mask) == '0);
      rd_col[i] = rd_cand[i].column && rd_free && !col_mask;
      rd_row[i] = rd_cand[i].row && rd_free && !(rd_cand[i].activate && act_mask);
      rd_drop_ok[i] = rd_drop[i] && !rd_mask[i];
      rd_drop_first[i] = rd_drop_ok[i] &&
          !(((rd_older[i] & mask_last.reads) != '0) &&
            (rd_view[i].port == last_port) && (rd_view[i].id == last_id)) &&
          !(((rd_older[i] & mask_prev.reads) != '0) &&
            (rd_view[i].port == prev_port) && (rd_view[i].id == prev_id));
      wr_col[i] = wr_cand[i].column && wr_free && !col_mask;
      wr_row[i] = wr_cand[i].row && wr_free && !(wr_cand[i].activate && act_mask);
    end
  end

  // Queue work waits for requests that go first. A stopped channel answers its reads instead,
  // oldest first within a port and ID. An older read of the same port and ID is missing from
  // the drop set only while masked (a row command or its own drop picked in the last two
  // clocks), so a drop waits for a masked older read of its port and ID.
  assign maint_forced = maint_valid && (maint_req.force_issue || maint_late);
  assign queue_ok = !hold && !cke_low && !seq_valid && !maint_forced;
  assign work_ok = queue_ok && !stopped;
  assign eff_write = dir_write && !stopped;
  assign col_set = !work_ok ? '0 : eff_write ? wr_col : rd_col;
  assign row_set = work_ok ? (eff_write ? wr_row : rd_row) : (queue_ok ? rd_drop_first : '0);
  assign force_set = (work_ok && force_active && (force_write == dir_write)) ?
      ((eff_write ? force_wr : force_rd) & (col_set | row_set)) : '0;
  assign older = eff_write ? wr_older : rd_older;

  // First ready, first come: the forced entry, then column commands, then row commands
  assign col_first = oldest(col_set, older);
  assign row_first = oldest(row_set, older);
  assign entry_sel = (force_set != '0) ? force_set : (col_set != '0) ? col_first : row_first;
  assign entry_any = (entry_sel != '0);
  assign entry_col = ((entry_sel & col_set) != '0);

  // Fields of the chosen entry
  always_comb begin
    view_sel  = '0;
    form_sel  = '0;
    bank_sel  = '0;
    index_sel = '0;
    entry_act = 1'b0;
    for (int i = 0; i < EntryCount; i++) begin
      if (entry_sel[i]) begin
        view_sel  = view_sel | (eff_write ? wr_view[i] : rd_view[i]);
        form_sel  = form_sel | wr_form[i];
        bank_sel  = bank_sel | (eff_write ? wr_cand[i].bank : rd_cand[i].bank);
        entry_act = entry_act | (eff_write ? wr_cand[i].activate : rd_cand[i].activate);
        index_sel = index_sel | entry_idx_t'(i);
      end
    end
  end

  // Requests
  assign seq_go = seq_valid && seq_ok && quiet;
  assign maint_special = (maint_kind != CmdPre);
  assign maint_go = maint_valid && maint_ok && !hold && !seq_valid && !cke_low &&
      (maint_special ? quiet : (!bank_mask[maint_req.bank] && !all_mask));

  // Idle close, lowest bank first
  assign close_set = (queue_ok && !stopped) ? (close_ok & ~bank_mask) : '0;
  always_comb begin
    close_sel  = '0;
    close_bank = '0;
    for (int bank = NumBanks - 1; bank >= 0; bank--) begin
      if (close_set[bank]) begin
        close_sel  = bank_onehot(bank_t'(bank));
        close_bank = bank_t'(bank);
      end
    end
  end

  // Build the command
  always_comb begin
    pick = '0;
    pick_mask = '0;
    if (seq_go) begin
      pick.valid = 1'b1;
      pick.cmd.kind = seq_req.kind;
      pick.cmd.bank = seq_req.bank;
      pick.cmd.ma = seq_req.ma;
      pick.cmd.op = seq_req.op;
      pick.seq_ack = 1'b1;
      pick_mask.special = 1'b1;
      pick_mask.banks = (seq_req.kind == CmdPre) ? bank_onehot(seq_req.bank) : '0;
    end else if (maint_go && maint_forced) begin
      pick.valid = 1'b1;
      pick.cmd.kind = maint_kind;
      pick.cmd.bank = maint_req.bank;
      pick.cmd.ma = maint_req.ma;
      pick.cmd.op = maint_req.op;
      pick.maint_ack = maint_final;
      pick_mask.special = maint_special;
      pick_mask.banks = maint_special ? '0 : bank_onehot(maint_req.bank);
    end else if (entry_any) begin
      pick.valid = 1'b1;
      pick.cmd.bank = view_sel.loc.bank;
      pick.cmd.row = view_sel.loc.row;
      pick.cmd.col = view_sel.loc.col;
      pick.cmd.port = view_sel.port;
      pick.cmd.id = view_sel.id;
      pick.cmd.wdb_index = index_sel;
      pick.entry = 1'b1;
      pick.entry_write = eff_write;
      pick.entry_index = index_sel;
      pick.issue.write = eff_write;
      pick.issue.index = index_sel;
      pick_mask.reads = eff_write ? '0 : entry_sel;
      pick_mask.writes = eff_write ? entry_sel : '0;
      if (stopped) begin
        pick.cmd.kind = CmdDrop;
        pick.cmd.last = 1'b1;
        pick.report = 1'b1;
        pick.issue.last = 1'b1;
      end else if (entry_col) begin
        pick.cmd.kind = !eff_write ? CmdRd : form_sel.mask ? CmdMwr : CmdWr;
        pick.cmd.bl32 = !eff_write || form_sel.bl32;
        pick.cmd.half = eff_write && form_sel.half;
        pick.cmd.last = !eff_write || form_sel.last;
        pick.report = 1'b1;
        pick.issue.half = pick.cmd.half;
        pick.issue.last = pick.cmd.last;
        pick_mask.column = 1'b1;
        pick_mask.banks = bank_sel;
      end else begin
        pick.cmd.kind = entry_act ? CmdAct : CmdPre;
        pick_mask.activate = entry_act;
        pick_mask.banks = bank_sel;
      end
    end else if (maint_go) begin
      pick.valid = 1'b1;
      pick.cmd.kind = maint_kind;
      pick.cmd.bank = maint_req.bank;
      pick.cmd.ma = maint_req.ma;
      pick.cmd.op = maint_req.op;
      pick.maint_ack = maint_final;
      pick_mask.special = maint_special;
      pick_mask.banks = maint_special ? '0 : bank_onehot(maint_req.bank);
    end else if (close_set != '0) begin
      pick.valid = 1'b1;
      pick.cmd.kind = CmdPre;
      pick.cmd.bank = close_bank;
      pick_mask.banks = close_sel;
    end
    pick_mask.valid = pick.valid && (pick.cmd.kind != CmdDrop);
  end

  assign pick_row = view_sel.loc.row;
  assign maint_prep = pick.valid && (pick.cmd.kind inside {CmdPre, CmdPreAll}) && !entry_any &&
      maint_go && !maint_final;

  // The maintenance command comes from its readiness stage
  assign unused_fields = ^{seq_req.force_issue, maint_req.kind};

endmodule
