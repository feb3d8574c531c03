// DRAM controller types and parameters

package lnd_dmc_pkg;

  // Ports and channels
  localparam int NumPorts = 4;
  localparam int NumChannels = 2;
  localparam int PortIdxWidth = $clog2(NumPorts);
  localparam int ChanIdxWidth = 1;

  // AXI4 slave ports
  localparam int AddrWidth = 40;
  localparam int DataWidth = 256;
  localparam int StrbWidth = DataWidth / 8;
  localparam int IdWidth = 6;
  localparam int NumIds = 2 ** IdWidth;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespExOkay = 2'b01;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [1:0] RespDecErr = 2'b11;

  localparam logic [1:0] BurstFixed = 2'b00;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [1:0] BurstWrap = 2'b10;

  // Lines
  localparam int LineBytes = 64;
  localparam int LineOffsetBits = 6;
  localparam int LineBits = LineBytes * 8;
  localparam int LineAddrWidth = AddrWidth - LineOffsetBits;
  localparam int BeatsPerLine = LineBits / DataWidth;
  localparam int HalfBytes = LineBytes / 2;

  // DRAM geometry of one 16-bit channel
  localparam int NumBanks = 8;
  localparam int BankWidth = $clog2(NumBanks);
  localparam int RowWidth = 17;
  localparam int LineColWidth = 5;
  localparam int ColWidth = 10;
  localparam int MrAddrWidth = 6;
  localparam int MrDataWidth = 8;

  // DFI at a 1:4 ratio
  localparam int NumPhases = 4;
  localparam int CaWidth = 6;
  localparam int DfiDataWidth = 128;
  localparam int DfiMaskWidth = DfiDataWidth / 8;
  localparam int DfiWordsPerLine = LineBits / DfiDataWidth;
  localparam int DfiFreqWidth = 5;

  // Queues and buffers, per channel unless noted
  localparam int ReadQueueDepth = 32;
  localparam int WriteQueueDepth = 32;
  localparam int ReadIdxWidth = $clog2(ReadQueueDepth);
  localparam int WriteIdxWidth = $clog2(WriteQueueDepth);
  localparam int ReturnSlots = 10;
  localparam int ReturnCountWidth = $clog2(ReturnSlots + 1);
  localparam int OutstandingReadTags = 32;

  // Crossings, sized by the slower side
  localparam int ArFifoDepth = 8;
  localparam int WrFifoDepth = 4;
  localparam int RdFifoDepth = 4;
  localparam int BFifoDepth = 8;

  // Outstanding transactions a port tracks for its error answers
  localparam int PortMaxReads = 64;
  localparam int PortMaxWrites = 16;

  // Frequency sets
  localparam int NumFreqSets = 4;
  localparam int FreqSetWidth = $clog2(NumFreqSets);

  // Register port
  localparam int ApbAddrWidth = 12;
  localparam int ApbDataWidth = 32;

  typedef logic [PortIdxWidth-1:0] port_idx_t;
  typedef logic [ChanIdxWidth-1:0] chan_idx_t;
  typedef logic [IdWidth-1:0] axi_id_t;
  typedef logic [LineAddrWidth-1:0] line_addr_t;
  typedef logic [LineBits-1:0] line_data_t;
  typedef logic [LineBytes-1:0] line_strb_t;
  typedef logic [BankWidth-1:0] bank_t;
  typedef logic [RowWidth-1:0] row_t;
  typedef logic [LineColWidth-1:0] line_col_t;
  typedef logic [WriteIdxWidth-1:0] write_idx_t;
  typedef logic [FreqSetWidth-1:0] freq_set_t;
  typedef logic [MrAddrWidth-1:0] mr_addr_t;
  typedef logic [MrDataWidth-1:0] mr_data_t;

  // Crossing payloads
  typedef struct packed {
    axi_id_t id;
    line_addr_t addr;
  } ar_req_t;

  typedef struct packed {
    axi_id_t id;
    line_addr_t addr;
    chan_idx_t channel;
    line_strb_t strb;
    line_data_t data;
  } wr_pkt_t;

  typedef struct packed {
    axi_id_t id;
    logic [1:0] resp;
    line_data_t data;
  } rd_line_t;

  typedef struct packed {
    axi_id_t id;
    logic [1:0] resp;
  } wr_resp_t;

  // Place of a line in its channel
  typedef struct packed {
    bank_t bank;
    row_t row;
    line_col_t col;
  } dram_loc_t;

  // Strobe state of one 32-byte half of a write
  typedef enum logic [1:0] {
    HalfNone = 2'd0,
    HalfPartial = 2'd1,
    HalfFull = 2'd2
  } half_kind_t;

  // Queue entries as dispatched
  typedef struct packed {
    port_idx_t port;
    axi_id_t   id;
    dram_loc_t loc;
  } rd_entry_t;

  typedef struct packed {
    port_idx_t port;
    axi_id_t id;
    dram_loc_t loc;
    half_kind_t [1:0] halves;
  } wr_entry_t;

  // Write data buffer line
  typedef struct packed {
    line_strb_t strb;
    line_data_t data;
  } wdb_line_t;

  // Entry state the queue shows the scheduler, all registered
  //   ready: no hazard or same-ID order dependence left
  //   row_hit: the bank's open row is the entry's row
  //   aged: the entry has waited past the age limit
  //   urgent: a queued read waits for this write
  //   halves: write halves still to send, HalfNone once sent
  typedef struct packed {
    logic valid;
    logic ready;
    logic row_hit;
    logic aged;
    logic urgent;
    port_idx_t port;
    axi_id_t id;
    dram_loc_t loc;
    half_kind_t [1:0] halves;
  } q_view_t;

  // Entry issue report, scheduler to queue
  //   half: the write half sent, for a BL16 command
  //   last: the entry leaves the queue with this command
  typedef struct packed {
    logic write;
    logic [WriteIdxWidth-1:0] index;
    logic half;
    logic last;
  } q_issue_t;

  // LPDDR4 commands the scheduler issues, one per DFI clock
  typedef enum logic [4:0] {
    CmdNop = 5'd0,
    CmdAct = 5'd1,
    CmdRd = 5'd2,
    CmdWr = 5'd3,
    CmdMwr = 5'd4,
    CmdPre = 5'd5,
    CmdPreAll = 5'd6,
    CmdRefAb = 5'd7,
    CmdRefPb = 5'd8,
    CmdMrw = 5'd9,
    CmdMrr = 5'd10,
    CmdZqStart = 5'd11,
    CmdZqLatch = 5'd12,
    CmdSre = 5'd13,
    CmdSrx = 5'd14,
    CmdPde = 5'd15,
    CmdPdx = 5'd16,
    CmdDrop = 5'd17
  } cmd_kind_t;

  // Command to the DFI unit
  //   bl32: a RD or WR of the whole line, else BL16 of one half
  //   half: the half a BL16 command moves
  //   wdb_index, last: write data buffer slot, and the slot is free after this command
  //   CmdDrop answers a queued read SLVERR without a DRAM access
  typedef struct packed {
    cmd_kind_t kind;
    bank_t bank;
    row_t row;
    line_col_t col;
    logic bl32;
    logic half;
    port_idx_t port;
    axi_id_t id;
    write_idx_t wdb_index;
    logic last;
    mr_addr_t ma;
    mr_data_t op;
  } dfi_cmd_t;

  // Maintenance and sequencer requests to the scheduler
  //   force: go ahead of all traffic, closing banks as needed
  typedef struct packed {
    cmd_kind_t kind;
    bank_t bank;
    mr_addr_t ma;
    mr_data_t op;
    logic force_issue;
  } mnt_req_t;

  // Line returned by a channel into a port's return buffer
  typedef struct packed {
    port_idx_t port;
    rd_line_t  line;
  } ret_line_t;

  // Read-data time-out report of a channel
  typedef struct packed {
    port_idx_t port;
    axi_id_t   id;
    dram_loc_t loc;
  } rd_timeout_t;

  // Timing of one frequency set, in DFI clocks from command to command
  typedef struct packed {
    logic [7:0]  rcd;
    logic [7:0]  rp_pb;
    logic [7:0]  rp_ab;
    logic [7:0]  ras;
    logic [7:0]  rc;
    logic [7:0]  rrd;
    logic [7:0]  faw;
    logic [7:0]  ccd;
    logic [7:0]  ccdmw;
    logic [7:0]  rtw;
    logic [7:0]  wtr;
    logic [7:0]  rtp;
    logic [7:0]  wr_pre;
    logic [7:0]  rfc_ab;
    logic [7:0]  rfc_pb;
    logic [7:0]  pbr2pbr;
    logic [7:0]  mrw;
    logic [7:0]  mrr;
    logic [7:0]  xp;
    logic [7:0]  cke;
    logic [7:0]  sr;
    logic [7:0]  xsr;
    logic [7:0]  zqlat;
    logic [7:0]  wl;
    logic [7:0]  rl;
    logic [7:0]  rdlat_max;
    logic [15:0] refi;
    logic [15:0] zqcal;
    logic [15:0] fc;
  } timing_t;

  // Mode-register values of one frequency set
  typedef struct packed {
    mr_data_t mr1;
    mr_data_t mr2;
    mr_data_t mr3;
    mr_data_t mr11;
    mr_data_t mr12;
    mr_data_t mr14;
    mr_data_t mr22;
    logic [DfiFreqWidth-1:0] dfi_freq;
  } set_mrs_t;

  // Static and control configuration, held in core_clk
  //   row17: rows of 17 bits (2 GiB a channel), else 16 bits
  //   window_base: address bits [39:31] of the DRAM window
  typedef struct packed {
    logic [8:0] window_base;
    logic row17;
    logic refresh_all_bank;
    logic [5:0] wr_high_mark;
    logic [5:0] wr_low_mark;
    logic [9:0] wr_batch_budget;
    logic [9:0] age_limit;
    logic [9:0] page_idle;
    logic [15:0] pd_idle;
    logic [15:0] sr_idle;
    logic [23:0] zq_interval;
    logic [23:0] mr4_interval;
    logic [23:0] ctrlupd_interval;
    logic [15:0] init_wait_reset;
    logic [15:0] init_wait_cke;
    logic [15:0] init_response_limit;
    logic [7:0] mr4_rate_limit;
  } dmc_cfg_t;

  // Operation requests from registers to the sequencer, one-cycle pulses
  typedef struct packed {
    logic init_start;
    logic switch_start;
    freq_set_t switch_target;
    logic sr_enter;
    logic sr_exit;
    logic recover;
  } seq_op_t;

  // Sequencer states shown in STATUS
  typedef enum logic [2:0] {
    SeqReset = 3'd0,
    SeqInit = 3'd1,
    SeqNormal = 3'd2,
    SeqPowerDown = 3'd3,
    SeqSelfRefresh = 3'd4,
    SeqSwitch = 3'd5,
    SeqPhyUpdate = 3'd6
  } seq_state_t;

  // Sequencer events for status, counters and the interrupt, one-cycle pulses
  typedef struct packed {
    logic init_done;
    logic switch_done;
    logic phy_fail;
    logic refused;
    logic sr_entered;
  } seq_event_t;

  // Per-channel events for the counters, one-cycle pulses
  typedef struct packed {
    logic read;
    logic write;
    logic activate;
    logic row_hit;
    logic refresh;
  } chan_event_t;

  // Software mode-register command
  typedef struct packed {
    logic write;
    chan_idx_t channel;
    mr_addr_t ma;
    mr_data_t op;
  } mr_cmd_t;

  // Interrupt sources, bit positions of IRQ_STATUS
  localparam int IrqInitDone = 0;
  localparam int IrqSwitchDone = 1;
  localparam int IrqPhyFail = 2;
  localparam int IrqRefused = 3;
  localparam int IrqRdTimeout = 4;
  localparam int IrqMr4Hot = 5;
  localparam int IrqMrDone = 6;
  localparam int NumIrqs = 7;

  // Register offsets
  localparam logic [ApbAddrWidth-1:0] RegId = 12'h000;
  localparam logic [ApbAddrWidth-1:0] RegVersion = 12'h004;
  localparam logic [ApbAddrWidth-1:0] RegStatus = 12'h008;
  localparam logic [ApbAddrWidth-1:0] RegCtrl = 12'h00C;
  localparam logic [ApbAddrWidth-1:0] RegSwitch = 12'h010;
  localparam logic [ApbAddrWidth-1:0] RegIrqStatus = 12'h014;
  localparam logic [ApbAddrWidth-1:0] RegIrqEnable = 12'h018;
  localparam logic [ApbAddrWidth-1:0] RegConfig = 12'h020;
  localparam logic [ApbAddrWidth-1:0] RegWrMarks = 12'h024;
  localparam logic [ApbAddrWidth-1:0] RegSchedLimits = 12'h028;
  localparam logic [ApbAddrWidth-1:0] RegPageIdle = 12'h02C;
  localparam logic [ApbAddrWidth-1:0] RegPowerIdle = 12'h030;
  localparam logic [ApbAddrWidth-1:0] RegZqInterval = 12'h034;
  localparam logic [ApbAddrWidth-1:0] RegMr4Interval = 12'h038;
  localparam logic [ApbAddrWidth-1:0] RegCtrlupdInterval = 12'h03C;
  localparam logic [ApbAddrWidth-1:0] RegInitWait = 12'h040;
  localparam logic [ApbAddrWidth-1:0] RegPhyLimits = 12'h044;
  localparam logic [ApbAddrWidth-1:0] RegMr4Limit = 12'h048;
  localparam logic [ApbAddrWidth-1:0] RegMrCmd = 12'h050;
  localparam logic [ApbAddrWidth-1:0] RegMrData = 12'h054;
  localparam logic [ApbAddrWidth-1:0] RegMr4Status = 12'h058;
  localparam logic [ApbAddrWidth-1:0] RegErrAddrLo = 12'h060;
  localparam logic [ApbAddrWidth-1:0] RegErrAddrHi = 12'h064;
  localparam logic [ApbAddrWidth-1:0] RegRefreshDebt = 12'h068;
  localparam logic [ApbAddrWidth-1:0] RegSwitchCount = 12'h070;
  localparam logic [ApbAddrWidth-1:0] RegSrCount = 12'h074;
  localparam logic [ApbAddrWidth-1:0] RegChanCountBase = 12'h080;
  localparam logic [ApbAddrWidth-1:0] RegSetBase = 12'h100;

  // Per-channel counters, 0x20 apart: reads, writes, activates, row hits, refreshes
  localparam int ChanCountStride = 'h20;

  // Frequency set registers, 0x40 apart
  localparam int SetStride = 'h40;
  localparam logic [5:0] SetRegCore = 6'h00;
  localparam logic [5:0] SetRegBank = 6'h04;
  localparam logic [5:0] SetRegTurn = 6'h08;
  localparam logic [5:0] SetRegPrecharge = 6'h0C;
  localparam logic [5:0] SetRegMisc = 6'h10;
  localparam logic [5:0] SetRegPower = 6'h14;
  localparam logic [5:0] SetRegLatency = 6'h18;
  localparam logic [5:0] SetRegRefi = 6'h1C;
  localparam logic [5:0] SetRegZq = 6'h20;
  localparam logic [5:0] SetRegMrA = 6'h24;
  localparam logic [5:0] SetRegMrB = 6'h28;

  localparam logic [31:0] DmcIdValue = 32'h4C4E444D;
  localparam logic [31:0] DmcVersionValue = 32'h0000_0100;

  // Channel of a line, which spreads power-of-two strides over both channels
  // Only the mapped bits are read, so the rest of the argument is unused
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic chan_idx_t line_channel(line_addr_t line);
    return line[0] ^ line[6] ^ line[11] ^ line[16];
  endfunction

  // Bank, row and column of a line in its channel
  function automatic dram_loc_t line_loc(line_addr_t line, logic row17);
    dram_loc_t loc;
    loc.col  = line[5:1];
    loc.row  = row17 ? line[25:9] : {1'b0, line[24:9]};
    loc.bank = line[8:6] ^ loc.row[2:0];
    return loc;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
