// DRAM controller DFI read data and time-out

module lnd_dmc_dfi_rd
  import lnd_dmc_pkg::*;
#(
    parameter int StampWidth = 10
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic        [  StampWidth-1:0] now,
    input  logic        [             7:0] rl,
    input  logic        [             7:0] rdlat_max,
    // Read, MRR and drop commands as they enter the command stage
    input  logic                           cmd_tag_valid,
    input  logic                           cmd_read,
    input  cmd_kind_t                      cmd_kind,
    input  port_idx_t                      cmd_port,
    input  axi_id_t                        cmd_id,
    input  dram_loc_t                      cmd_loc,
    input  logic                           seq_dfi_recover,
    // DFI read data
    output logic                           dfi_rddata_en,
    input  logic        [DfiDataWidth-1:0] dfi_rddata,
    input  logic                           dfi_rddata_valid,
    // Answers
    output logic                           dfi_disp_ret_valid,
    output ret_line_t                      dfi_disp_ret,
    output logic                           dfi_maint_mrr_valid,
    output mr_data_t                       dfi_maint_mrr_data,
    output logic                           dfi_stopped,
    output logic                           dfi_regs_timeout_valid,
    output rd_timeout_t                    dfi_regs_timeout,
    output logic                           read_idle
);

  localparam int EnableSlots = 16;
  localparam int RingDepth = 256;
  localparam int RingWidth = $clog2(RingDepth);
  localparam int WordWidth = $clog2(DfiWordsPerLine);
  localparam int OverdueWidth = StampWidth;
  localparam int WindowWidth = StampWidth;
  localparam logic [WindowWidth-1:0] WindowExtra = WindowWidth'(8);

  typedef logic [StampWidth-1:0] stamp_t;
  typedef logic [WordWidth-1:0] word_idx_t;

  typedef enum logic [1:0] {
    TagLine = 2'd0,
    TagMrr  = 2'd1,
    TagDrop = 2'd2
  } tag_kind_t;

  // Outstanding read in command order
  typedef struct packed {
    tag_kind_t kind;
    port_idx_t port;
    axi_id_t   id;
    dram_loc_t loc;
  } rd_tag_t;

  // Read waiting for its read data enable
  typedef struct packed {
    stamp_t due;
    logic   mrr;
  } en_wait_t;

  logic tag_push;
  rd_tag_t tag_push_data;
  logic tag_pop;
  rd_tag_t tag_head;
  logic tag_empty;
  // verilator lint_off UNUSEDSIGNAL
  // The fill levels are read only by the bound checker
  logic tag_full;
  logic [$clog2(OutstandingReadTags+1)-1:0] tag_count;
  logic en_full;
  logic [$clog2(EnableSlots+1)-1:0] en_count;
  // verilator lint_on UNUSEDSIGNAL

  logic en_push;
  en_wait_t en_push_data;
  logic en_pop;
  en_wait_t en_head;
  logic en_empty;
  logic en_q;
  logic [1:0] en_left_q;

  logic [RingDepth-1:0] expiry_q;
  logic expire;
  logic [OverdueWidth-1:0] overdue_q;
  logic tracking;
  logic timeout_now;
  logic stopped_q;
  logic [WindowWidth-1:0] window_q;
  logic [WindowWidth-1:0] window_after_enable;

  logic head_read;
  logic accept;
  logic complete;
  logic answer_error;
  logic drop_now;
  word_idx_t rx_word_q;

  logic ret_valid_q;
  port_idx_t ret_port_q;
  axi_id_t ret_id_q;
  logic [1:0] ret_resp_q;
  line_data_t ret_data_q;
  logic mrr_valid_q;
  mr_data_t mrr_data_q;
  logic timeout_valid_q;
  rd_timeout_t timeout_q;

  // Tags in command order
  assign tag_push = cmd_tag_valid;
  assign tag_push_data = '{
          kind: (cmd_kind == CmdDrop) ? TagDrop : ((cmd_kind == CmdMrr) ? TagMrr : TagLine),
          port: cmd_port,
          id: cmd_id,
          loc: cmd_loc
      };

  lnd_fifo #(
      .Width($bits(rd_tag_t)),
      .Depth(OutstandingReadTags)
  ) u_tags (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (tag_push),
      .push_data(tag_push_data),
      .pop      (tag_pop),
      .head_data(tag_head),
      .empty    (tag_empty),
      .full     (tag_full),
      .count    (tag_count)
  );

  // Read data enables, RL after the command reaches the pins
  assign en_push = cmd_read;
  assign en_push_data = '{due: now + stamp_t'(rl), mrr: cmd_kind == CmdMrr};

  lnd_fifo #(
      .Width($bits(en_wait_t)),
      .Depth(EnableSlots)
  ) u_en_wait (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (en_push),
      .push_data(en_push_data),
      .pop      (en_pop),
      .head_data(en_head),
      .empty    (en_empty),
      .full     (en_full),
      .count    (en_count)
  );

  assign en_pop = !en_empty && (en_head.due == now);

  // Every read on the pins gets its enables, also after a time-out, because the DRAM answers it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      en_q      <= 1'b0;
      en_left_q <= '0;
    end else if (en_pop) begin
      en_q      <= 1'b1;
      en_left_q <= en_head.mrr ? 2'd1 : 2'd3;
    end else begin
      en_q <= (en_left_q != '0);
      if (en_left_q != '0) begin
        en_left_q <= en_left_q - 1'b1;
      end
    end
  end

  assign dfi_rddata_en = en_q;

  // Mark the clock at which each enabled word runs out of time; RDLAT_MAX is taken when the
  // enable is driven, so a change of the active set never counts a word twice
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expiry_q <= '0;
    end else begin
      expiry_q[now[RingWidth-1:0]] <= 1'b0;
      if (en_q && !stopped_q) begin
        expiry_q[now[RingWidth-1:0]+rdlat_max] <= 1'b1;
      end
    end
  end

  assign expire = expiry_q[now[RingWidth-1:0]];

  // Words past their limit less words received; above zero a word is late
  assign tracking = !stopped_q && (window_q == '0);
  assign head_read = !tag_empty && (tag_head.kind != TagDrop);
  assign timeout_now = tracking && !overdue_q[OverdueWidth-1] && (overdue_q != '0);
  assign accept = dfi_rddata_valid && tracking && !timeout_now && head_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overdue_q <= '0;
    end else if (!tracking || timeout_now) begin
      overdue_q <= '0;
    end else if (expire && !accept) begin
      overdue_q <= overdue_q + 1'b1;
    end else if (accept && !expire) begin
      overdue_q <= overdue_q - 1'b1;
    end
  end

  // Stop, discard window and report of the first late read. An enable of a stopped channel
  // holds the window open until its data is past, so that no new read takes that data.
  assign window_after_enable = WindowWidth'(rdlat_max) + WindowExtra;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stopped_q       <= 1'b0;
      window_q        <= '0;
      timeout_valid_q <= 1'b0;
      timeout_q       <= '0;
    end else begin
      timeout_valid_q <= timeout_now;
      if (timeout_now) begin
        stopped_q <= 1'b1;
        window_q  <= WindowWidth'(rl) + WindowWidth'(rdlat_max) + WindowExtra;
        timeout_q <= '{port: tag_head.port, id: tag_head.id, loc: tag_head.loc};
      end else begin
        if (seq_dfi_recover) begin
          stopped_q <= 1'b0;
        end
        if (en_q && stopped_q && (window_q < window_after_enable)) begin
          window_q <= window_after_enable;
        end else if (window_q != '0) begin
          window_q <= window_q - 1'b1;
        end
      end
    end
  end

  assign dfi_stopped = stopped_q;
  assign dfi_regs_timeout_valid = timeout_valid_q;
  assign dfi_regs_timeout = timeout_q;

  // Answer the head tag: whole line, MRR, drop, or error while stopped
  assign drop_now = !stopped_q && !tag_empty && (tag_head.kind == TagDrop);
  assign answer_error = (stopped_q && !tag_empty) || drop_now;
  assign complete = accept &&
      (((tag_head.kind == TagLine) && (rx_word_q == word_idx_t'(DfiWordsPerLine - 1))) ||
       ((tag_head.kind == TagMrr) && (rx_word_q == word_idx_t'(1))));
  assign tag_pop = complete || answer_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_word_q <= '0;
    end else if (tag_pop) begin
      rx_word_q <= '0;
    end else if (accept) begin
      rx_word_q <= rx_word_q + 1'b1;
    end
  end

  // Line assembly and the return to the dispatcher
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_valid_q <= 1'b0;
      ret_port_q <= '0;
      ret_id_q <= '0;
      ret_resp_q <= RespOkay;
    end else begin
      ret_valid_q <= tag_pop && (tag_head.kind != TagMrr);
      if (tag_pop) begin
        ret_port_q <= tag_head.port;
        ret_id_q   <= tag_head.id;
        ret_resp_q <= answer_error ? RespSlvErr : RespOkay;
      end
    end
  end

  for (genvar word = 0; word < DfiWordsPerLine; word++) begin : g_word
    logic word_write;
    logic word_clear;

    assign word_write = accept && (tag_head.kind == TagLine) && (rx_word_q == word_idx_t'(word));
    assign word_clear = answer_error && (tag_head.kind != TagMrr);

    always_ff @(posedge clk) begin
      if (word_write || word_clear) begin
        ret_data_q[word*DfiDataWidth+:DfiDataWidth] <= word_clear ? '0 : dfi_rddata;
      end
    end
  end

  assign dfi_disp_ret_valid = ret_valid_q;
  assign dfi_disp_ret = '{
          port: ret_port_q,
          line: '{id: ret_id_q, resp: ret_resp_q, data: ret_data_q}
      };

  // MRR value from DQ[7:0] of its first beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mrr_valid_q <= 1'b0;
      mrr_data_q  <= '0;
    end else begin
      mrr_valid_q <= tag_pop && (tag_head.kind == TagMrr);
      if (answer_error && (tag_head.kind == TagMrr)) begin
        mrr_data_q <= '0;
      end else if (accept && (tag_head.kind == TagMrr) && (rx_word_q == '0)) begin
        mrr_data_q <= dfi_rddata[MrDataWidth-1:0];
      end
    end
  end

  assign dfi_maint_mrr_valid = mrr_valid_q;
  assign dfi_maint_mrr_data = mrr_data_q;

  assign read_idle = tag_empty && en_empty && !en_q && (en_left_q == '0) && (window_q == '0);

endmodule
