// Partition control unit testbench

module tb_part_ctrl;
  import lnd_pkg::*;

  parameter int RandomCycles = 30000;

  // Register map as documented
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegVersion = 12'h004;
  localparam logic [11:0] RegStatus = 12'h008;
  localparam logic [11:0] RegCommitCtrl = 12'h010;
  localparam logic [11:0] RegIrqStatus = 12'h020;
  localparam logic [11:0] RegIrqEnable = 12'h024;
  localparam logic [11:0] RegWbErrAddrLo = 12'h030;
  localparam logic [11:0] RegWbErrAddrHi = 12'h034;
  localparam logic [11:0] RegWbErrCount = 12'h038;
  localparam logic [11:0] RegShadowMask = 12'h040;
  localparam logic [11:0] RegActiveMask = 12'h080;
  localparam logic [31:0] IdValue = 32'h4C4E_4459;
  localparam logic [31:0] VersionValue = 32'h0001_0000;
  localparam int CommitDoneBit = 0;
  localparam int WbErrBit = 1;

  logic clk;
  logic rst_n;
  logic psel;
  logic penable;
  logic pwrite;
  logic [ApbAddrWidth-1:0] paddr;
  logic [ApbDataWidth-1:0] pwdata;
  logic [ApbDataWidth-1:0] prdata;
  logic pready;
  logic pslverr;
  logic frame_sync;
  logic ctrl_clear_done;
  part_masks_t ctrl_port_masks;
  logic [NumSlices-1:0] slice_ctrl_wb_err_valid;
  wb_err_t [NumSlices-1:0] slice_ctrl_wb_err;
  logic irq;

  lnd_part_ctrl u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .psel                   (psel),
      .penable                (penable),
      .pwrite                 (pwrite),
      .paddr                  (paddr),
      .pwdata                 (pwdata),
      .prdata                 (prdata),
      .pready                 (pready),
      .pslverr                (pslverr),
      .frame_sync             (frame_sync),
      .ctrl_clear_done        (ctrl_clear_done),
      .ctrl_port_masks        (ctrl_port_masks),
      .slice_ctrl_wb_err_valid(slice_ctrl_wb_err_valid),
      .slice_ctrl_wb_err      (slice_ctrl_wb_err),
      .irq                    (irq)
  );

  // Reference registers
  logic [15:0] model_shadow[NumParts];
  logic [15:0] model_active[NumParts];
  logic model_arm;
  logic [1:0] model_status;
  logic [1:0] model_enable;
  logic [33:0] model_log_addr;
  int model_log_count;
  logic model_ready;
  logic [31:0] model_rdata;
  logic model_err;

  int passed;
  int failed;
  int cycle;
  int commits;
  int frame_syncs_ignored;
  int errors_logged;
  int slverr_seen;
  int irq_cycles;

  // Background stimulus rates in percent
  int rate_frame_sync;
  int rate_wb_err;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display("ERROR: cycle %0d: %s", cycle, what);
      end
    end
  endtask

  // Offsets the map defines
  function automatic bit is_mask_offset(logic [11:0] addr, logic [11:0] base);
    return addr[1:0] == 2'b00 && addr >= base && addr < base + 12'(4 * NumParts);
  endfunction

  function automatic bit model_mapped(logic [11:0] addr);
    return addr inside {RegId, RegVersion, RegStatus, RegCommitCtrl, RegIrqStatus, RegIrqEnable,
                        RegWbErrAddrLo, RegWbErrAddrHi, RegWbErrCount}
        || is_mask_offset(addr, RegShadowMask) || is_mask_offset(addr, RegActiveMask);
  endfunction

  function automatic bit model_writable(logic [11:0] addr);
    return addr inside {RegCommitCtrl, RegIrqStatus, RegIrqEnable} ||
        is_mask_offset(addr, RegShadowMask);
  endfunction

  function automatic logic [31:0] model_read(logic [11:0] addr);
    logic [39:0] byte_addr;
    byte_addr = {model_log_addr, 6'b0};
    if (is_mask_offset(addr, RegShadowMask)) begin
      return {16'b0, model_shadow[(addr-RegShadowMask)/4]};
    end
    if (is_mask_offset(addr, RegActiveMask)) begin
      return {16'b0, model_active[(addr-RegActiveMask)/4]};
    end
    case (addr)
      RegId: return IdValue;
      RegVersion: return VersionValue;
      RegStatus: return {31'b0, ctrl_clear_done};
      RegCommitCtrl: return {31'b0, model_arm};
      RegIrqStatus: return {30'b0, model_status};
      RegIrqEnable: return {30'b0, model_enable};
      RegWbErrAddrLo: return byte_addr[31:0];
      RegWbErrAddrHi: return {24'b0, byte_addr[39:32]};
      RegWbErrCount: return 32'(model_log_count);
      default: return 32'b0;
    endcase
  endfunction

  task automatic model_reset();
    for (int part = 0; part < NumParts; part++) begin
      model_shadow[part] = 16'hFFFF;
      model_active[part] = 16'hFFFF;
    end
    model_arm = 1'b0;
    model_status = '0;
    model_enable = '0;
    model_log_addr = '0;
    model_log_count = 0;
    model_ready = 1'b0;
    model_rdata = '0;
    model_err = 1'b0;
  endtask

  // Start a cycle of background stimulus and wait for its end
  task automatic tick();
    if (rate_frame_sync > 0) begin
      frame_sync = chance(rate_frame_sync);
    end
    if (rate_wb_err > 0) begin
      for (int slice = 0; slice < NumSlices; slice++) begin
        slice_ctrl_wb_err_valid[slice] = chance(rate_wb_err);
        slice_ctrl_wb_err[slice].line_addr = line_addr_t'({$urandom, $urandom});
      end
    end
    @(negedge clk);
    cycle++;
  endtask

  // Compare the outputs just before each clock edge, then advance the reference
  always @(posedge clk) begin : monitor
    bit complete;
    bit write_ok;
    bit sw_commit;
    bit do_commit;
    bit any_err;
    int new_errors;
    logic [33:0] first_addr;
    logic [1:0] clear_bits;

    // Outputs of this cycle
    check(pready === model_ready, $sformatf("pready is %b", pready));
    for (int part = 0; part < NumParts; part++) begin
      check(ctrl_port_masks[part] === model_active[part], $sformatf(
            "active mask %0d is %h, expected %h", part, ctrl_port_masks[part], model_active[part]));
    end
    check(irq === |(model_status & model_enable), $sformatf("irq is %b", irq));
    if (irq) begin
      irq_cycles++;
    end
    complete = psel && penable && model_ready;
    if (complete) begin
      check(pslverr === model_err, $sformatf(
            "pslverr at %h is %b, expected %b", paddr, pslverr, model_err));
      if (!pwrite) begin
        check(prdata === model_rdata, $sformatf(
              "read of %h gave %h, expected %h", paddr, prdata, model_rdata));
      end
      if (pslverr) begin
        slverr_seen++;
      end
    end
    if (!rst_n) begin
      check(!pready && !irq, "pready or irq high in reset");
    end

    // Next state of the reference
    if (rst_n) begin
      write_ok  = complete && pwrite && model_mapped(paddr) && model_writable(paddr);
      sw_commit = write_ok && paddr == RegCommitCtrl && pwdata[1];
      do_commit = (model_arm && frame_sync) || sw_commit;
      if (model_arm && frame_sync) begin
        commits++;
      end else if (frame_sync) begin
        frame_syncs_ignored++;
      end
      any_err = |slice_ctrl_wb_err_valid;
      new_errors = 0;
      first_addr = '0;
      for (int slice = NumSlices - 1; slice >= 0; slice--) begin
        if (slice_ctrl_wb_err_valid[slice]) begin
          new_errors++;
          first_addr = slice_ctrl_wb_err[slice].line_addr;
        end
      end
      errors_logged += new_errors;
      clear_bits = (write_ok && paddr == RegIrqStatus) ? pwdata[1:0] : 2'b00;

      // The read is taken in the cycle before the access completes
      if (psel && !complete) begin
        model_rdata = pwrite ? 32'b0 : model_read(paddr);
        model_err   = !model_mapped(paddr) || (pwrite && !model_writable(paddr));
      end

      if (do_commit) begin
        for (int part = 0; part < NumParts; part++) begin
          model_active[part] = model_shadow[part];
        end
      end
      if (write_ok && is_mask_offset(paddr, RegShadowMask)) begin
        model_shadow[(paddr-RegShadowMask)/4] = pwdata[15:0];
      end
      if (write_ok && paddr == RegCommitCtrl) begin
        model_arm = pwdata[0] && !pwdata[1];
      end else if (do_commit) begin
        model_arm = 1'b0;
      end
      model_status[CommitDoneBit] = do_commit
          || (model_status[CommitDoneBit] && !clear_bits[CommitDoneBit]);
      model_status[WbErrBit] = any_err || (model_status[WbErrBit] && !clear_bits[WbErrBit]);
      if (write_ok && paddr == RegIrqEnable) begin
        model_enable = pwdata[1:0];
      end
      if (clear_bits[WbErrBit]) begin
        model_log_count = new_errors;
        model_log_addr  = first_addr;
      end else if (any_err) begin
        if (model_log_count == 0) begin
          model_log_addr = first_addr;
        end
        model_log_count = (model_log_count + new_errors > 32'hFFFF) ? 32'hFFFF
            : model_log_count + new_errors;
      end
      model_ready = 1'b1;
    end
  end

  // One APB transfer; the reference checks the response as it completes
  task automatic apb(bit write, logic [11:0] addr, logic [31:0] data, output logic [31:0] rdata,
                     output logic err);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    tick();
    penable = 1'b1;
    while (!(pready === 1'b1)) begin
      tick();
    end
    rdata = prdata;
    err   = pslverr;
    tick();
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_reg(logic [11:0] addr, logic [31:0] data, bit expect_err);
    logic [31:0] rdata;
    logic err;
    apb(1'b1, addr, data, rdata, err);
    check(err === expect_err, $sformatf("write of %h answered pslverr %b", addr, err));
  endtask

  task automatic read_reg(logic [11:0] addr, logic [31:0] expected, bit expect_err);
    logic [31:0] rdata;
    logic err;
    apb(1'b0, addr, 32'b0, rdata, err);
    check(err === expect_err, $sformatf("read of %h answered pslverr %b", addr, err));
    if (!expect_err) begin
      check(rdata === expected, $sformatf("read of %h gave %h, expected %h", addr, rdata, expected
            ));
    end
  endtask

  task automatic pulse_frame_sync();
    frame_sync = 1'b1;
    tick();
    frame_sync = 1'b0;
  endtask

  task automatic apply_reset();
    psel = 1'b0;
    penable = 1'b0;
    frame_sync = 1'b0;
    slice_ctrl_wb_err_valid = '0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    model_reset();
    #1;
    repeat (3) tick();
    rst_n = 1'b1;
  endtask

  // Reserved and unaligned offsets that must answer PSLVERR
  logic [11:0] unmapped[] = '{
      12'h00C,
      12'h014,
      12'h018,
      12'h01C,
      12'h028,
      12'h02C,
      12'h03C,
      12'h041,
      12'h060,
      12'h07C,
      12'h0A0,
      12'h100,
      12'h140,
      12'h180,
      12'h200,
      12'h240,
      12'h7FC,
      12'hFFC
  };

  logic [11:0] read_only[] = '{
      RegId,
      RegVersion,
      RegStatus,
      RegWbErrAddrLo,
      RegWbErrAddrHi,
      RegWbErrCount,
      RegActiveMask,
      RegActiveMask + 12'h01C
  };

  initial begin
    int seed;
    logic [31:0] rdata;
    logic err;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("tb_part_ctrl: seed %0d", seed);
    passed = 0;
    failed = 0;
    cycle = 0;
    rate_frame_sync = 0;
    rate_wb_err = 0;
    ctrl_clear_done = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    slice_ctrl_wb_err = '0;
    apply_reset();

    // Reset values, read in the first cycle after reset
    $display("tb_part_ctrl: reset values");
    read_reg(RegId, IdValue, 1'b0);
    read_reg(RegVersion, VersionValue, 1'b0);
    read_reg(RegStatus, 32'h0, 1'b0);
    ctrl_clear_done = 1'b1;
    read_reg(RegStatus, 32'h1, 1'b0);
    for (int part = 0; part < NumParts; part++) begin
      read_reg(RegShadowMask + 12'(4 * part), 32'hFFFF, 1'b0);
      read_reg(RegActiveMask + 12'(4 * part), 32'hFFFF, 1'b0);
    end
    read_reg(RegCommitCtrl, 32'h0, 1'b0);
    read_reg(RegIrqStatus, 32'h0, 1'b0);
    read_reg(RegIrqEnable, 32'h0, 1'b0);
    read_reg(RegWbErrCount, 32'h0, 1'b0);

    // Unmapped offsets and read-only registers
    $display("tb_part_ctrl: PSLVERR");
    foreach (unmapped[index]) begin
      read_reg(unmapped[index], 32'h0, 1'b1);
      write_reg(unmapped[index], 32'hFFFF_FFFF, 1'b1);
    end
    foreach (read_only[index]) begin
      write_reg(read_only[index], 32'h0, 1'b1);
    end
    read_reg(RegId, IdValue, 1'b0);
    read_reg(RegActiveMask, 32'hFFFF, 1'b0);

    // Shadow writes reach the ports only at an armed frame sync
    $display("tb_part_ctrl: commit on frame sync");
    for (int part = 0; part < NumParts; part++) begin
      write_reg(RegShadowMask + 12'(4 * part), 32'h0001_0000 | (32'h11 << part), 1'b0);
    end
    read_reg(RegShadowMask + 12'h004, 32'h22, 1'b0);
    read_reg(RegActiveMask + 12'h004, 32'hFFFF, 1'b0);
    pulse_frame_sync();
    read_reg(RegActiveMask + 12'h004, 32'hFFFF, 1'b0);
    read_reg(RegIrqStatus, 32'h0, 1'b0);
    write_reg(RegCommitCtrl, 32'h1, 1'b0);
    read_reg(RegCommitCtrl, 32'h1, 1'b0);
    read_reg(RegActiveMask + 12'h004, 32'hFFFF, 1'b0);
    pulse_frame_sync();
    read_reg(RegActiveMask + 12'h004, 32'h22, 1'b0);
    read_reg(RegCommitCtrl, 32'h0, 1'b0);
    read_reg(RegIrqStatus, 32'h1, 1'b0);
    check(irq === 1'b0, "irq high while disabled");

    // Interrupt enable and write-one-to-clear
    $display("tb_part_ctrl: interrupts");
    write_reg(RegIrqEnable, 32'h3, 1'b0);
    tick();
    check(irq === 1'b1, "irq low with commit done enabled");
    write_reg(RegIrqStatus, 32'h2, 1'b0);
    read_reg(RegIrqStatus, 32'h1, 1'b0);
    write_reg(RegIrqStatus, 32'h1, 1'b0);
    read_reg(RegIrqStatus, 32'h0, 1'b0);
    check(irq === 1'b0, "irq high after clear");

    // Software commit, without arming
    $display("tb_part_ctrl: software commit");
    write_reg(RegShadowMask + 12'h01C, 32'h0, 1'b0);
    write_reg(RegCommitCtrl, 32'h2, 1'b0);
    read_reg(RegActiveMask + 12'h01C, 32'h0, 1'b0);
    read_reg(RegIrqStatus, 32'h1, 1'b0);
    write_reg(RegIrqStatus, 32'h1, 1'b0);

    // Write-back error log from several slices at once
    $display("tb_part_ctrl: write-back error log");
    slice_ctrl_wb_err_valid = 4'b1010;
    slice_ctrl_wb_err[1].line_addr = 34'h2_1234_5678;
    slice_ctrl_wb_err[3].line_addr = 34'h1_0000_0001;
    tick();
    slice_ctrl_wb_err_valid = 4'b0001;
    slice_ctrl_wb_err[0].line_addr = 34'h0_0000_0003;
    tick();
    slice_ctrl_wb_err_valid = '0;
    read_reg(RegWbErrCount, 32'd3, 1'b0);
    read_reg(RegWbErrAddrLo, 32'h8D15_9E00, 1'b0);
    read_reg(RegWbErrAddrHi, 32'h0000_0084, 1'b0);
    read_reg(RegIrqStatus, 32'h2, 1'b0);
    check(irq === 1'b1, "irq low with a write-back error enabled");
    write_reg(RegIrqStatus, 32'h2, 1'b0);
    read_reg(RegWbErrCount, 32'd0, 1'b0);
    read_reg(RegIrqStatus, 32'h0, 1'b0);

    // Random traffic against the reference, with a reset in the middle
    $display("tb_part_ctrl: random accesses for %0d cycles", RandomCycles);
    rate_frame_sync = 5;
    rate_wb_err = 2;
    while (cycle < RandomCycles) begin
      automatic logic [11:0] addr;
      automatic logic [31:0] data = $urandom;
      case ($urandom % 8)
        0: addr = RegShadowMask + 12'(4 * ($urandom % NumParts));
        1: addr = RegActiveMask + 12'(4 * ($urandom % NumParts));
        2: begin
          addr = RegCommitCtrl;
          data = chance(70) ? 32'h1 : data;
        end
        3: addr = RegIrqStatus;
        4: addr = RegIrqEnable;
        5: addr = 12'(RegWbErrAddrLo + 12'(4 * ($urandom % 3)));
        6: addr = unmapped[$urandom%unmapped.size()];
        default: addr = 12'($urandom);
      endcase
      if (chance(20)) begin
        ctrl_clear_done = !ctrl_clear_done;
      end
      apb(chance(50), addr, data, rdata, err);
      repeat ($urandom % 3) tick();
      if (cycle % 5000 < 8) begin
        $display("tb_part_ctrl: cycle %0d, %0d commits, %0d checks passed", cycle, commits, passed);
      end
      if (cycle > RandomCycles / 2 && cycle < RandomCycles / 2 + 8) begin
        $display("tb_part_ctrl: reset in mid-operation at cycle %0d", cycle);
        rate_frame_sync = 0;
        rate_wb_err = 0;

        // A transfer whose setup falls in reset waits for the release
        psel = 1'b1;
        penable = 1'b0;
        pwrite = 1'b0;
        paddr = RegActiveMask;
        rst_n = 1'b0;
        model_reset();
        #1;
        tick();
        penable = 1'b1;
        repeat (2) tick();
        rst_n = 1'b1;
        while (!(pready === 1'b1)) begin
          tick();
        end
        tick();
        psel = 1'b0;
        penable = 1'b0;
        read_reg(RegShadowMask, 32'hFFFF, 1'b0);
        read_reg(RegIrqEnable, 32'h0, 1'b0);
        rate_frame_sync = 5;
        rate_wb_err = 2;
        cycle = RandomCycles / 2 + 8;
      end
    end

    // Reset, then an access in the first cycle after it
    $display("tb_part_ctrl: access in the first cycle after reset");
    rate_frame_sync = 0;
    rate_wb_err = 0;
    apply_reset();
    read_reg(RegActiveMask + 12'h00C, 32'hFFFF, 1'b0);

    // The run must have met commits, ignored frame syncs, errors and interrupts
    check(commits > 10, "too few frame-sync commits");
    check(frame_syncs_ignored > 10, "too few frame syncs while disarmed");
    check(errors_logged > 10, "too few write-back errors");
    check(slverr_seen > 10, "too few PSLVERR answers");
    check(irq_cycles > 10, "irq was hardly ever raised");
    $display("tb_part_ctrl: %0d commits on frame sync, %0d frame syncs ignored", commits,
             frame_syncs_ignored);
    $display("tb_part_ctrl: %0d write-back errors, %0d PSLVERR answers", errors_logged,
             slverr_seen);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_part_ctrl: FAIL");
    end
    $finish;
  end

endmodule
