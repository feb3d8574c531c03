// Partition control registers

module lnd_part_ctrl
  import lnd_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    // APB slave
    input  logic                           psel,
    input  logic                           penable,
    input  logic                           pwrite,
    input  logic        [ApbAddrWidth-1:0] paddr,
    // Write data above each register's fields is ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [ApbDataWidth-1:0] pwdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        [ApbDataWidth-1:0] prdata,
    output logic                           pready,
    output logic                           pslverr,
    // frame boundary and reset clear
    input  logic                           frame_sync,
    input  logic                           ctrl_clear_done,
    // active masks to the ports
    output part_masks_t                    ctrl_port_masks,
    // write-back errors from the slices
    input  logic        [   NumSlices-1:0] slice_ctrl_wb_err_valid,
    input  wb_err_t     [   NumSlices-1:0] slice_ctrl_wb_err,
    output logic                           irq
);

  // Register offsets
  localparam logic [ApbAddrWidth-1:0] AddrId = 12'h000;
  localparam logic [ApbAddrWidth-1:0] AddrVersion = 12'h004;
  localparam logic [ApbAddrWidth-1:0] AddrStatus = 12'h008;
  localparam logic [ApbAddrWidth-1:0] AddrCommitCtrl = 12'h010;
  localparam logic [ApbAddrWidth-1:0] AddrIrqStatus = 12'h020;
  localparam logic [ApbAddrWidth-1:0] AddrIrqEnable = 12'h024;
  localparam logic [ApbAddrWidth-1:0] AddrWbErrAddrLo = 12'h030;
  localparam logic [ApbAddrWidth-1:0] AddrWbErrAddrHi = 12'h034;
  localparam logic [ApbAddrWidth-1:0] AddrWbErrCount = 12'h038;
  localparam logic [ApbAddrWidth-1:0] AddrShadowMask = 12'h040;
  localparam logic [ApbAddrWidth-1:0] AddrActiveMask = 12'h080;

  // Mask banks span eight words
  localparam int MaskBankBits = PartIdxWidth + 2;

  // Constant register values
  localparam logic [ApbDataWidth-1:0] IdValue = 32'h4C4E_4459;
  localparam logic [ApbDataWidth-1:0] VersionValue = 32'h0001_0000;
  localparam way_mask_t MaskReset = '1;

  localparam int CountWidth = 16;
  localparam int ErrorsWidth = $clog2(NumSlices + 1);

  typedef struct packed {
    logic wb_err;
    logic commit_done;
  } irq_bits_t;

  typedef struct packed {
    logic commit;
    logic arm;
  } commit_ctrl_t;

  typedef struct packed {
    logic mapped;
    logic writable;
  } decode_t;

  logic ready_q;
  logic access;
  logic apb_write;
  decode_t decode;
  logic [ApbDataWidth-1:0] read_value;
  logic [ApbDataWidth-1:0] prdata_q;
  logic pslverr_q;
  part_masks_t shadow_q;
  part_masks_t active_q;
  logic arm_q;
  logic arm_next;
  logic write_commit_ctrl;
  logic write_shadow;
  logic write_irq_status;
  logic write_irq_enable;
  commit_ctrl_t commit_ctrl_wdata;
  logic sw_commit;
  logic commit;
  irq_bits_t status_q;
  irq_bits_t status_next;
  irq_bits_t enable_q;
  irq_bits_t enable_next;
  irq_bits_t status_clear;
  logic irq_q;
  logic wb_err_any;
  logic [ErrorsWidth-1:0] wb_err_new;
  line_addr_t wb_err_first;
  line_addr_t wb_err_addr_q;
  logic [CountWidth-1:0] wb_err_count_q;
  logic [CountWidth:0] wb_err_count_sum;
  logic [CountWidth-1:0] wb_err_count_next;
  logic log_clear;
  logic [AddrWidth-1:0] wb_err_byte_addr;

  // Raise pready a cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign pready = ready_q;
  assign access = psel && penable && ready_q;

  // Decode the offset
  always_comb begin
    decode = '{mapped: 1'b0, writable: 1'b0};
    if (paddr[1:0] == 2'b00) begin
      if (paddr[ApbAddrWidth-1:MaskBankBits] == AddrShadowMask[ApbAddrWidth-1:MaskBankBits]) begin
        decode = '{mapped: 1'b1, writable: 1'b1};
      end else if (paddr[ApbAddrWidth-1:MaskBankBits]
                   == AddrActiveMask[ApbAddrWidth-1:MaskBankBits]) begin
        decode = '{mapped: 1'b1, writable: 1'b0};
      end else begin
        case (paddr)
          AddrId, AddrVersion, AddrStatus, AddrWbErrAddrLo, AddrWbErrAddrHi, AddrWbErrCount: begin
            decode = '{mapped: 1'b1, writable: 1'b0};
          end
          AddrCommitCtrl, AddrIrqStatus, AddrIrqEnable: begin
            decode = '{mapped: 1'b1, writable: 1'b1};
          end
          default: begin
            decode = '{mapped: 1'b0, writable: 1'b0};
          end
        endcase
      end
    end
  end

  // Take writes that complete without error
  assign apb_write = access && pwrite && decode.mapped && decode.writable;
  assign write_shadow = apb_write
      && (paddr[ApbAddrWidth-1:MaskBankBits] == AddrShadowMask[ApbAddrWidth-1:MaskBankBits]);
  assign write_commit_ctrl = apb_write && (paddr == AddrCommitCtrl);
  assign write_irq_status = apb_write && (paddr == AddrIrqStatus);
  assign write_irq_enable = apb_write && (paddr == AddrIrqEnable);
  assign commit_ctrl_wdata = commit_ctrl_t'(pwdata[$bits(commit_ctrl_t)-1:0]);

  // Select the read data
  assign wb_err_byte_addr = {wb_err_addr_q, {LineOffsetBits{1'b0}}};

  always_comb begin
    read_value = '0;
    if (paddr[ApbAddrWidth-1:MaskBankBits] == AddrShadowMask[ApbAddrWidth-1:MaskBankBits]) begin
      read_value[NumWays-1:0] = shadow_q[paddr[MaskBankBits-1:2]];
    end else if (paddr[ApbAddrWidth-1:MaskBankBits]
                 == AddrActiveMask[ApbAddrWidth-1:MaskBankBits]) begin
      read_value[NumWays-1:0] = active_q[paddr[MaskBankBits-1:2]];
    end else begin
      case (paddr)
        AddrId: read_value = IdValue;
        AddrVersion: read_value = VersionValue;
        AddrStatus: read_value[0] = ctrl_clear_done;
        AddrCommitCtrl:
        read_value[$bits(commit_ctrl_t)-1:0] = commit_ctrl_t'{commit: 1'b0, arm: arm_q};
        AddrIrqStatus: read_value[$bits(irq_bits_t)-1:0] = status_q;
        AddrIrqEnable: read_value[$bits(irq_bits_t)-1:0] = enable_q;
        AddrWbErrAddrLo: read_value = wb_err_byte_addr[ApbDataWidth-1:0];
        AddrWbErrAddrHi:
        read_value[AddrWidth-ApbDataWidth-1:0] = wb_err_byte_addr[AddrWidth-1:ApbDataWidth];
        AddrWbErrCount: read_value[CountWidth-1:0] = wb_err_count_q;
        default: read_value = '0;
      endcase
    end
  end

  // The response is registered in the cycles before the access completes, so
  // prdata and pslverr come straight from flops.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
    end else begin
      prdata_q  <= (psel && !access && !pwrite && decode.mapped) ? read_value : '0;
      pslverr_q <= psel && !access && !(decode.mapped && (decode.writable || !pwrite));
    end
  end

  assign prdata  = prdata_q;
  assign pslverr = pslverr_q;

  // Write the shadow masks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q <= part_masks_t'({NumParts{MaskReset}});
    end else if (write_shadow) begin
      shadow_q[paddr[MaskBankBits-1:2]] <= pwdata[NumWays-1:0];
    end
  end

  // Commit on an armed frame sync or a software command
  assign sw_commit = write_commit_ctrl && commit_ctrl_wdata.commit;
  assign commit = (arm_q && frame_sync) || sw_commit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= part_masks_t'({NumParts{MaskReset}});
    end else if (commit) begin
      active_q <= shadow_q;
    end
  end

  assign ctrl_port_masks = active_q;

  // A write in the commit cycle sets the arm bit for the next frame
  always_comb begin
    if (write_commit_ctrl) begin
      arm_next = commit_ctrl_wdata.arm && !commit_ctrl_wdata.commit;
    end else if (commit) begin
      arm_next = 1'b0;
    end else begin
      arm_next = arm_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_q <= 1'b0;
    end else if (write_commit_ctrl || commit) begin
      arm_q <= arm_next;
    end
  end

  // Count this cycle's write-back errors and find the first
  always_comb begin
    wb_err_new   = '0;
    wb_err_first = '0;
    for (int slice = NumSlices - 1; slice >= 0; slice--) begin
      if (slice_ctrl_wb_err_valid[slice]) begin
        wb_err_new   = wb_err_new + 1'b1;
        wb_err_first = slice_ctrl_wb_err[slice].line_addr;
      end
    end
  end

  assign wb_err_any = |slice_ctrl_wb_err_valid;

  // Set and clear the interrupt status. An event in the clearing cycle keeps its bit set.
  assign status_clear = write_irq_status ? irq_bits_t'(pwdata[$bits(irq_bits_t)-1:0]) : '0;
  assign status_next.commit_done = commit || (status_q.commit_done && !status_clear.commit_done);
  assign status_next.wb_err = wb_err_any || (status_q.wb_err && !status_clear.wb_err);
  assign enable_next = write_irq_enable ? irq_bits_t'(pwdata[$bits(irq_bits_t)-1:0]) : enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
      enable_q <= '0;
      irq_q    <= 1'b0;
    end else begin
      status_q <= status_next;
      enable_q <= enable_next;
      irq_q    <= |(status_next & enable_next);
    end
  end

  assign irq = irq_q;

  // Log the first error address and count the errors. Clearing the status bit
  // clears the log, and errors in that cycle start the new one.
  assign log_clear = status_clear.wb_err;
  assign wb_err_count_sum = (log_clear ? '0 : {1'b0, wb_err_count_q}) + (CountWidth + 1)'(wb_err_new);
  assign wb_err_count_next = wb_err_count_sum[CountWidth] ? '1 : wb_err_count_sum[CountWidth-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_err_count_q <= '0;
    end else if (wb_err_any || log_clear) begin
      wb_err_count_q <= wb_err_count_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_err_addr_q <= '0;
    end else if (log_clear || (wb_err_any && wb_err_count_q == '0)) begin
      wb_err_addr_q <= wb_err_first;
    end
  end

endmodule
