// DRAM controller DFI unit

module lnd_dmc_dfi
  import lnd_dmc_pkg::*;
#(
    parameter int ChannelIndex = 0
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  timing_t                                     timing,
    // Commands from the scheduler
    input  logic                                        sched_dfi_cmd_valid,
    input  dfi_cmd_t                                    sched_dfi_cmd,
    // Write data buffer
    output logic                                        dfi_queue_wdb_rd_en,
    output write_idx_t                                  dfi_queue_wdb_rd_index,
    input  wdb_line_t                                   queue_dfi_wdb_rd_data,
    output logic                                        dfi_queue_wdb_release_valid,
    output write_idx_t                                  dfi_queue_wdb_release_index,
    // Read returns
    output logic                                        dfi_disp_ret_valid,
    output ret_line_t                                   dfi_disp_ret,
    output logic                                        dfi_maint_mrr_valid,
    output mr_data_t                                    dfi_maint_mrr_data,
    // Status
    input  logic                                        seq_dfi_recover,
    output logic                                        dfi_stopped,
    output logic                                        dfi_seq_idle,
    output logic                                        dfi_regs_timeout_valid,
    output rd_timeout_t                                 dfi_regs_timeout,
    // DFI
    output logic        [   NumPhases-1:0]              dfi_cke,
    output logic        [   NumPhases-1:0]              dfi_cs,
    output logic        [   NumPhases-1:0][CaWidth-1:0] dfi_address,
    output logic                                        dfi_wrdata_en,
    output logic        [DfiDataWidth-1:0]              dfi_wrdata,
    output logic        [DfiMaskWidth-1:0]              dfi_wrdata_mask,
    output logic                                        dfi_rddata_en,
    input  logic        [DfiDataWidth-1:0]              dfi_rddata,
    input  logic                                        dfi_rddata_valid
);

  localparam int StampWidth = 10;
  localparam int WriteSlots = 16;
  localparam int WordWidth = $clog2(DfiWordsPerLine);

  // MPC operands of ZQ calibration
  localparam logic [6:0] MpcZqStart = 7'h4F;
  localparam logic [6:0] MpcZqLatch = 7'h51;

  typedef logic [StampWidth-1:0] stamp_t;
  typedef logic [CaWidth-1:0] ca_t;
  typedef logic [WordWidth-1:0] word_idx_t;

  // CA words and chip selects of the four phases
  typedef struct packed {
    logic [NumPhases-1:0] cs;
    ca_t [NumPhases-1:0]  ca;
  } phases_t;

  // Write waiting for its data slot
  typedef struct packed {
    stamp_t due;
    write_idx_t index;
    logic half;
    logic bl32;
    logic mask;
    logic last;
  } wr_wait_t;

  // Write whose buffer read is in flight
  typedef struct packed {
    logic valid;
    word_idx_t first;
    logic bl32;
    logic mask;
    logic last;
    write_idx_t index;
  } wr_stage_t;

  stamp_t now_q;
  phases_t cmd_phases;
  logic [ColWidth-1:2] cmd_col;
  logic [6:0] cmd_mpc;
  logic [NumPhases-1:0] cs_q;
  ca_t [NumPhases-1:0] ca_q;
  logic cke_q;
  logic cmd_busy_q;
  logic cmd_write;
  logic cmd_read;
  logic cmd_tag;
  dram_loc_t cmd_loc;

  logic wait_push;
  wr_wait_t wait_push_data;
  logic wait_pop;
  wr_wait_t wait_head;
  logic wait_empty;
  // verilator lint_off UNUSEDSIGNAL
  // The fill level is read only by the bound checker
  logic wait_full;
  logic [$clog2(WriteSlots+1)-1:0] wait_count;
  // verilator lint_on UNUSEDSIGNAL

  wr_stage_t stage_q;
  logic [1:0] burst_left_q;
  word_idx_t burst_word_q;
  logic burst_mask_q;
  logic burst_last_q;
  write_idx_t burst_index_q;
  logic [DfiWordsPerLine-1:1][DfiDataWidth-1:0] hold_data_q;
  logic [DfiWordsPerLine-1:1][DfiMaskWidth-1:0] hold_strb_q;
  logic [DfiWordsPerLine-1:0][DfiDataWidth-1:0] buffer_data;
  logic [DfiWordsPerLine-1:0][DfiMaskWidth-1:0] buffer_strb;
  logic word_load;
  logic [DfiDataWidth-1:0] word_data;
  logic [DfiMaskWidth-1:0] word_mask;
  logic word_release;
  write_idx_t word_release_index;
  logic wrdata_en_q;
  logic [DfiDataWidth-1:0] wrdata_q;
  logic [DfiMaskWidth-1:0] wrdata_mask_q;
  logic release_valid_q;
  write_idx_t release_index_q;

  logic read_idle;
  logic idle_q;
  logic unused_inputs;

  // Timing fields used elsewhere, and the channel number
  assign unused_inputs = ^{timing, ChannelIndex[0]};

  // CA words of the command, as the command encoding table gives them
  always_comb begin
    cmd_phases = '0;
    cmd_col = {sched_dfi_cmd.col, sched_dfi_cmd.half & !sched_dfi_cmd.bl32, 2'b00};
    cmd_mpc = (sched_dfi_cmd.kind == CmdZqStart) ? MpcZqStart : MpcZqLatch;
    case (sched_dfi_cmd.kind)
      CmdAct: begin
        cmd_phases.cs = 4'b0101;
        cmd_phases.ca[0] = {sched_dfi_cmd.row[15:12], 2'b01};
        cmd_phases.ca[1] = {sched_dfi_cmd.row[11:10], sched_dfi_cmd.row[16], sched_dfi_cmd.bank};
        cmd_phases.ca[2] = {sched_dfi_cmd.row[9:6], 2'b11};
        cmd_phases.ca[3] = sched_dfi_cmd.row[5:0];
      end
      CmdRd, CmdWr, CmdMwr: begin
        cmd_phases.cs = 4'b0101;
        if (sched_dfi_cmd.kind == CmdRd) begin
          cmd_phases.ca[0] = {sched_dfi_cmd.bl32, 5'b00010};
        end else if (sched_dfi_cmd.kind == CmdWr) begin
          cmd_phases.ca[0] = {sched_dfi_cmd.bl32, 5'b00100};
        end else begin
          cmd_phases.ca[0] = 6'b001100;
        end
        cmd_phases.ca[1] = {1'b0, cmd_col[9], 1'b0, sched_dfi_cmd.bank};
        cmd_phases.ca[2] = {cmd_col[8], 5'b10010};
        cmd_phases.ca[3] = cmd_col[7:2];
      end
      CmdMrw: begin
        cmd_phases.cs = 4'b0101;
        cmd_phases.ca[0] = {sched_dfi_cmd.op[7], 5'b00110};
        cmd_phases.ca[1] = sched_dfi_cmd.ma;
        cmd_phases.ca[2] = {sched_dfi_cmd.op[6], 5'b10110};
        cmd_phases.ca[3] = sched_dfi_cmd.op[5:0];
      end
      CmdMrr: begin
        cmd_phases.cs = 4'b0101;
        cmd_phases.ca[0] = 6'b001110;
        cmd_phases.ca[1] = sched_dfi_cmd.ma;
        cmd_phases.ca[2] = 6'b010010;
      end
      CmdPre, CmdPreAll: begin
        cmd_phases.cs = 4'b0001;
        cmd_phases.ca[0] = {sched_dfi_cmd.kind == CmdPreAll, 5'b10000};
        cmd_phases.ca[1] = {3'b000, sched_dfi_cmd.bank};
      end
      CmdRefAb, CmdRefPb: begin
        cmd_phases.cs = 4'b0001;
        cmd_phases.ca[0] = {sched_dfi_cmd.kind == CmdRefAb, 5'b01000};
        cmd_phases.ca[1] = {3'b000, sched_dfi_cmd.bank};
      end
      CmdSre: begin
        cmd_phases.cs = 4'b0001;
        cmd_phases.ca[0] = 6'b011000;
      end
      CmdSrx: begin
        cmd_phases.cs = 4'b0001;
        cmd_phases.ca[0] = 6'b010100;
      end
      CmdZqStart, CmdZqLatch: begin
        cmd_phases.cs = 4'b0001;
        cmd_phases.ca[0] = {cmd_mpc[6], 5'b00000};
        cmd_phases.ca[1] = cmd_mpc[5:0];
      end
      CmdNop, CmdPde, CmdPdx, CmdDrop: cmd_phases = '0;
      default: cmd_phases = '0;
    endcase
  end

  // Cycle stamp for the latency schedules
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  // Command stage
  assign cmd_write = sched_dfi_cmd_valid &&
      (sched_dfi_cmd.kind == CmdWr || sched_dfi_cmd.kind == CmdMwr);
  assign cmd_read = sched_dfi_cmd_valid &&
      (sched_dfi_cmd.kind == CmdRd || sched_dfi_cmd.kind == CmdMrr);
  assign cmd_loc = '{bank: sched_dfi_cmd.bank, row: sched_dfi_cmd.row, col: sched_dfi_cmd.col};
  assign cmd_tag = cmd_read || (sched_dfi_cmd_valid && sched_dfi_cmd.kind == CmdDrop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cs_q       <= '0;
      ca_q       <= '0;
      cke_q      <= 1'b0;
      cmd_busy_q <= 1'b0;
    end else begin
      cmd_busy_q <= sched_dfi_cmd_valid;
      if (sched_dfi_cmd_valid) begin
        cs_q <= cmd_phases.cs;
        ca_q <= cmd_phases.ca;
      end else begin
        cs_q <= '0;
        ca_q <= '0;
      end
      if (sched_dfi_cmd_valid && sched_dfi_cmd.kind == CmdPde) begin
        cke_q <= 1'b0;
      end else if (sched_dfi_cmd_valid && sched_dfi_cmd.kind == CmdPdx) begin
        cke_q <= 1'b1;
      end
    end
  end

  assign dfi_cke = {NumPhases{cke_q}};
  assign dfi_cs = cs_q;
  assign dfi_address = ca_q;

  // Queue each write until its buffer read, WL - 1 clocks after the command
  assign wait_push = cmd_write;
  assign wait_push_data = '{
          due: now_q + stamp_t'(timing.wl) - 1'b1,
          index: sched_dfi_cmd.wdb_index,
          half: sched_dfi_cmd.half,
          bl32: sched_dfi_cmd.bl32,
          mask: sched_dfi_cmd.kind == CmdMwr,
          last: sched_dfi_cmd.last
      };

  lnd_fifo #(
      .Width($bits(wr_wait_t)),
      .Depth(WriteSlots)
  ) u_wr_wait (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (wait_push),
      .push_data(wait_push_data),
      .pop      (wait_pop),
      .head_data(wait_head),
      .empty    (wait_empty),
      .full     (wait_full),
      .count    (wait_count)
  );

  assign wait_pop = !wait_empty && (wait_head.due == now_q);
  assign dfi_queue_wdb_rd_en = wait_pop;
  assign dfi_queue_wdb_rd_index = wait_head.index;

  // Buffer read in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= '0;
    end else begin
      stage_q.valid <= wait_pop;
      if (wait_pop) begin
        stage_q.first <= wait_head.bl32 ? '0 : {wait_head.half, 1'b0};
        stage_q.bl32  <= wait_head.bl32;
        stage_q.mask  <= wait_head.mask;
        stage_q.last  <= wait_head.last;
        stage_q.index <= wait_head.index;
      end
    end
  end

  // Split the buffer line into DFI words
  for (genvar word = 0; word < DfiWordsPerLine; word++) begin : g_word
    assign buffer_data[word] = queue_dfi_wdb_rd_data.data[word*DfiDataWidth+:DfiDataWidth];
    assign buffer_strb[word] = queue_dfi_wdb_rd_data.strb[word*DfiMaskWidth+:DfiMaskWidth];
  end

  // Pick the word for the next DFI clock: the first straight from the buffer, the rest held
  always_comb begin
    word_load = 1'b0;
    word_data = '0;
    word_mask = '0;
    word_release = 1'b0;
    word_release_index = burst_index_q;
    if (stage_q.valid) begin
      word_load = 1'b1;
      word_data = buffer_data[stage_q.first];
      word_mask = stage_q.mask ? ~buffer_strb[stage_q.first] : '0;
    end else if (burst_left_q != '0) begin
      word_load = 1'b1;
      word_data = hold_data_q[burst_word_q];
      word_mask = burst_mask_q ? ~hold_strb_q[burst_word_q] : '0;
      word_release = (burst_left_q == 2'd1) && burst_last_q;
    end
  end

  // Words after the first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_left_q  <= '0;
      burst_word_q  <= '0;
      burst_mask_q  <= 1'b0;
      burst_last_q  <= 1'b0;
      burst_index_q <= '0;
    end else if (stage_q.valid) begin
      burst_left_q  <= stage_q.bl32 ? 2'd3 : 2'd1;
      burst_word_q  <= stage_q.first + 1'b1;
      burst_mask_q  <= stage_q.mask;
      burst_last_q  <= stage_q.last;
      burst_index_q <= stage_q.index;
    end else if (burst_left_q != '0) begin
      burst_left_q <= burst_left_q - 1'b1;
      burst_word_q <= burst_word_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_q.valid) begin
      hold_data_q <= buffer_data[DfiWordsPerLine-1:1];
      hold_strb_q <= buffer_strb[DfiWordsPerLine-1:1];
    end
  end

  // Write data outputs and the buffer slot release with the last word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrdata_en_q     <= 1'b0;
      wrdata_mask_q   <= '0;
      release_valid_q <= 1'b0;
      release_index_q <= '0;
    end else begin
      wrdata_en_q     <= word_load;
      wrdata_mask_q   <= word_mask;
      release_valid_q <= word_release;
      if (word_release) begin
        release_index_q <= word_release_index;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (word_load) begin
      wrdata_q <= word_data;
    end
  end

  assign dfi_wrdata_en = wrdata_en_q;
  assign dfi_wrdata = wrdata_q;
  assign dfi_wrdata_mask = wrdata_mask_q;
  assign dfi_queue_wdb_release_valid = release_valid_q;
  assign dfi_queue_wdb_release_index = release_index_q;

  // Read side
  lnd_dmc_dfi_rd #(
      .StampWidth(StampWidth)
  ) u_rd (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .now                   (now_q),
      .rl                    (timing.rl),
      .rdlat_max             (timing.rdlat_max),
      .cmd_tag_valid         (cmd_tag),
      .cmd_read              (cmd_read),
      .cmd_kind              (sched_dfi_cmd.kind),
      .cmd_port              (sched_dfi_cmd.port),
      .cmd_id                (sched_dfi_cmd.id),
      .cmd_loc               (cmd_loc),
      .seq_dfi_recover       (seq_dfi_recover),
      .dfi_rddata_en         (dfi_rddata_en),
      .dfi_rddata            (dfi_rddata),
      .dfi_rddata_valid      (dfi_rddata_valid),
      .dfi_disp_ret_valid    (dfi_disp_ret_valid),
      .dfi_disp_ret          (dfi_disp_ret),
      .dfi_maint_mrr_valid   (dfi_maint_mrr_valid),
      .dfi_maint_mrr_data    (dfi_maint_mrr_data),
      .dfi_stopped           (dfi_stopped),
      .dfi_regs_timeout_valid(dfi_regs_timeout_valid),
      .dfi_regs_timeout      (dfi_regs_timeout),
      .read_idle             (read_idle)
  );

  // Idle: nothing in the output stage, no write data to send, no read outstanding
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= !sched_dfi_cmd_valid && !cmd_busy_q && wait_empty && !stage_q.valid &&
          (burst_left_q == '0) && !wrdata_en_q && read_idle;
    end
  end

  assign dfi_seq_idle = idle_q;

endmodule
