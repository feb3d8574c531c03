// Scheduler types

package lnd_dmc_sched_pkg;

  import lnd_dmc_pkg::*;

  // Clocks from the issue of a command to the first pick whose ready bits see it
  localparam int PickLag = 3;

  localparam int TimerWidth = 8;
  localparam int LongTimerWidth = 16;
  localparam int PageIdleWidth = 10;
  localparam int BatchWidth = 10;
  localparam int EntryCount = ReadQueueDepth;
  localparam int EntryIdxWidth = ReadIdxWidth;
  localparam int FawWindow = 4;

  typedef logic [TimerWidth-1:0] timer_t;
  typedef logic [EntryCount-1:0] entry_vec_t;
  typedef logic [EntryCount-1:0][EntryCount-1:0] age_matrix_t;
  typedef logic [EntryIdxWidth-1:0] entry_idx_t;

  // Timer start values, each rule less the pick lag
  typedef struct packed {
    timer_t rcd;
    timer_t rp_pb;
    timer_t rp_ab;
    timer_t ras;
    timer_t rc;
    timer_t rrd;
    timer_t faw;
    timer_t ccd;
    logic [TimerWidth:0] ccd_bl32;
    timer_t ccdmw;
    timer_t rtw;
    timer_t wtr;
    timer_t rtp;
    timer_t wr_pre;
    timer_t rfc_ab;
    timer_t rfc_pb;
    timer_t pbr2pbr;
    timer_t mrw;
    timer_t mrr;
    timer_t xp;
    timer_t cke;
    timer_t sr;
    timer_t xsr;
    timer_t zqlat;
    logic [LongTimerWidth-1:0] zqcal;
  } timer_loads_t;

  // Registered ready bits of one bank
  typedef struct packed {
    logic act;
    logic col;
    logic mwr;
    logic pre;
    logic refresh;
  } bank_ready_t;

  // Registered ready bits of the channel
  typedef struct packed {
    logic act;
    logic rd;
    logic wr;
    logic mrr;
    logic refpb;
    logic refab;
    logic any;
    logic zqlatch;
    logic srx;
    logic pde;
    logic pdx;
  } chan_ready_t;

  // Registered candidate state of one queue entry
  //   column: its column command can go
  //   row: its activate or precharge can go
  //   activate: the row command is an activate
  typedef struct packed {
    logic column;
    logic row;
    logic activate;
    logic [NumBanks-1:0] bank;
  } entry_cand_t;

  // Next command of a write entry
  //   mask: MASK WRITE, else WR
  //   last: the entry leaves the queue with it
  typedef struct packed {
    logic bl32;
    logic half;
    logic mask;
    logic last;
  } write_form_t;

  // Command picked, as it sits in the issue stage
  typedef struct packed {
    logic valid;
    dfi_cmd_t cmd;
    logic report;
    q_issue_t issue;
    logic entry;
    logic entry_write;
    entry_idx_t entry_index;
    logic seq_ack;
    logic maint_ack;
  } sched_pick_t;

  // What a pick blocks for the two picks after it
  typedef struct packed {
    logic valid;
    logic special;
    logic column;
    logic activate;
    logic [NumBanks-1:0] banks;
    entry_vec_t reads;
    entry_vec_t writes;
  } pick_mask_t;

  // Bank one-hot
  function automatic logic [NumBanks-1:0] bank_onehot(bank_t bank);
    return {{(NumBanks - 1) {1'b0}}, 1'b1} << bank;
  endfunction

  // Oldest member of a set of entries
  function automatic entry_vec_t oldest(entry_vec_t set, age_matrix_t older);
    entry_vec_t first;
    for (int i = 0; i < EntryCount; i++) begin
      first[i] = set[i] && ((set & older[i]) == '0);
    end
    return first;
  endfunction

endpackage
