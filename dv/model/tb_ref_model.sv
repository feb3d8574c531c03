// Reference model and memory model self-test

module tb_ref_model;

  import lnd_pkg::*;
  import lnd_ref_model_pkg::*;

  localparam int Latency = 60;

  logic                             clk;
  logic                             rst_n;

  logic                             awvalid;
  logic                             awready;
  logic            [MemIdWidth-1:0] awid;
  logic            [ AddrWidth-1:0] awaddr;
  logic                             wvalid;
  logic                             wready;
  logic            [ DataWidth-1:0] wdata;
  logic            [ StrbWidth-1:0] wstrb;
  logic                             wlast;
  logic                             bvalid;
  logic                             bready;
  logic            [MemIdWidth-1:0] bid;
  logic            [           1:0] bresp;
  logic                             arvalid;
  logic                             arready;
  logic            [MemIdWidth-1:0] arid;
  logic            [ AddrWidth-1:0] araddr;
  logic                             rvalid;
  logic                             rready;
  logic            [MemIdWidth-1:0] rid;
  logic            [ DataWidth-1:0] rdata;
  logic            [           1:0] rresp;
  logic                             rlast;

  lnd_ref_model                     model;
  int                               passed;
  int                               failed;
  longint unsigned                  cycle;
  longint unsigned                  last_ar_cycle;

  // Responses seen on R and B
  typedef struct {
    logic [MemIdWidth-1:0] id;
    line_data_t data;
    logic error;
    longint unsigned first_cycle;
  } read_done_t;
  read_done_t read_log[$];
  logic [MemIdWidth-1:0] b_log_id[$];
  logic [1:0] b_log_resp[$];
  line_data_t read_buffer[int];
  line_data_t stress_expect[int];
  int read_beats[int];
  longint unsigned read_first[int];

  lnd_axi_mem_bfm #(
      .Index     (7),
      .LatencyMin(Latency),
      .LatencyMax(Latency),
      .Seed      (5)
  ) u_memory (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(awready),
      .m_axi_awid   (awid),
      .m_axi_awaddr (awaddr),
      .m_axi_awlen  (8'd1),
      .m_axi_awsize (3'd5),
      .m_axi_awburst(BurstIncr),
      .m_axi_awcache(4'b0011),
      .m_axi_awprot (3'b000),
      .m_axi_wvalid (wvalid),
      .m_axi_wready (wready),
      .m_axi_wdata  (wdata),
      .m_axi_wstrb  (wstrb),
      .m_axi_wlast  (wlast),
      .m_axi_bvalid (bvalid),
      .m_axi_bready (bready),
      .m_axi_bid    (bid),
      .m_axi_bresp  (bresp),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(arready),
      .m_axi_arid   (arid),
      .m_axi_araddr (araddr),
      .m_axi_arlen  (8'd1),
      .m_axi_arsize (3'd5),
      .m_axi_arburst(BurstIncr),
      .m_axi_arcache(4'b0011),
      .m_axi_arprot (3'b000),
      .m_axi_rvalid (rvalid),
      .m_axi_rready (rready),
      .m_axi_rid    (rid),
      .m_axi_rdata  (rdata),
      .m_axi_rresp  (rresp),
      .m_axi_rlast  (rlast)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Collect R beats and B responses
  always @(posedge clk) begin
    cycle++;
    if (arvalid && arready) last_ar_cycle = cycle;
    if (rvalid && rready) begin
      int key;
      key = int'(rid);
      if (!read_beats.exists(key)) begin
        read_beats[key]  = 0;
        read_buffer[key] = '0;
        read_first[key]  = cycle;
      end
      read_buffer[key][read_beats[key]*DataWidth+:DataWidth] = rdata;
      read_beats[key]++;
      if (rlast) begin
        read_done_t done;
        done.id = rid;
        done.data = read_buffer[key];
        done.error = rresp != RespOkay;
        done.first_cycle = read_first[key];
        read_log.push_back(done);
        read_beats.delete(key);
      end
    end
    if (bvalid && bready) begin
      b_log_id.push_back(bid);
      b_log_resp.push_back(bresp);
    end
  end

  function automatic void verdict(string name, bit ok);
    if (ok) passed++;
    else failed++;
    $display("%s %s", ok ? "PASS" : "FAIL", name);
  endfunction

  // Expect a number of new model errors from one step
  function automatic void expect_errors(string name, int unsigned base_errors, int unsigned count);
    verdict($sformatf(
            "%s (%0d model errors expected, %0d seen)", name, count, model.errors - base_errors),
            model.errors - base_errors == count);
  endfunction

  function automatic line_data_t byte_line(int index, logic [7:0] value);
    line_data_t data;
    data = '0;
    data[index*8+:8] = value;
    return data;
  endfunction

  function automatic line_strb_t byte_strb(int index);
    line_strb_t strb;
    strb = '0;
    strb[index] = 1'b1;
    return strb;
  endfunction

  // Model rules on hand-timed operations
  task automatic model_cases();
    line_addr_t line;
    int unsigned w1, w2, w3, r1, r2, c1, base_errors;
    logic [7:0] init;
    part_masks_t masks;

    model.max_messages = 100;
    line = 34'h1_0000;
    init = dram_pattern_byte(line, 0);

    // Completed write must be seen
    w1 = model.write_issue(line, byte_line(0, 8'h11), byte_strb(0), 10);
    model.write_complete(w1, 20);
    base_errors = model.errors;
    r1 = model.read_issue(line, 30);
    void'(model.read_check(r1, byte_strb(0), byte_line(0, 8'h11), 35));
    model.read_complete(r1, 35);
    expect_errors("completed write seen", base_errors, 0);
    base_errors = model.errors;
    r1 = model.read_issue(line, 30);
    void'(model.read_check(r1, byte_strb(0), byte_line(0, init), 36));
    model.read_complete(r1, 36);
    expect_errors("stale value after a completed write", base_errors, 1);

    // Concurrent write: old or new
    w2 = model.write_issue(line, byte_line(0, 8'h22), byte_strb(0), 40);
    base_errors = model.errors;
    r1 = model.read_issue(line, 50);
    void'(model.read_check(r1, byte_strb(0), byte_line(0, 8'h11), 55));
    model.read_complete(r1, 55);
    r1 = model.read_issue(line, 50);
    void'(model.read_check(r1, byte_strb(0), byte_line(0, 8'h22), 55));
    model.read_complete(r1, 55);
    expect_errors("concurrent write old or new", base_errors, 0);
    base_errors = model.errors;
    r1 = model.read_issue(line, 50);
    void'(model.read_check(r1, byte_strb(0), byte_line(0, 8'h33), 55));
    model.read_complete(r1, 55);
    expect_errors("value nobody wrote", base_errors, 1);
    model.write_complete(w2, 60);

    // Same stream: an older pending write must be seen, a younger one must not
    w3 = model.write_issue(line, byte_line(0, 8'h33), byte_strb(0), 70, 1);
    base_errors = model.errors;
    r1 = model.read_issue(line, 71, 1);
    void'(model.read_check(r1, byte_strb(0), byte_line(0, 8'h22), 72));
    model.read_complete(r1, 72);
    expect_errors("same-stream older write missed", base_errors, 1);
    model.write_complete(w3, 80);
    base_errors = model.errors;
    r1 = model.read_issue(line, 90, 2);
    w1 = model.write_issue(line, byte_line(0, 8'h44), byte_strb(0), 91, 2);
    void'(model.read_check(r1, byte_strb(0), byte_line(0, 8'h44), 95));
    model.read_complete(r1, 95);
    expect_errors("same-stream younger write seen", base_errors, 1);
    model.write_complete(w1, 96);

    // Ordered reads never go back
    r1 = model.read_issue(line, 100, 3);
    w2 = model.write_issue(line, byte_line(0, 8'h55), byte_strb(0), 101);
    r2 = model.read_issue(line, 102, 3);
    base_errors = model.errors;
    void'(model.read_check(r1, byte_strb(0), byte_line(0, 8'h55), 110));
    model.read_complete(r1, 110);
    void'(model.read_check(r2, byte_strb(0), byte_line(0, 8'h44), 111));
    model.read_complete(r2, 111);
    expect_errors("second ordered read older than the first", base_errors, 1);
    line = line + 1;
    w1   = model.write_issue(line, byte_line(0, 8'h44), byte_strb(0), 104);
    model.write_complete(w1, 105);
    w2 = model.write_issue(line, byte_line(0, 8'h55), byte_strb(0), 106);
    r1 = model.read_issue(line, 112, 5);
    r2 = model.read_issue(line, 113, 5);
    base_errors = model.errors;
    void'(model.read_check(r1, byte_strb(0), byte_line(0, 8'h44), 114));
    model.read_complete(r1, 114);
    void'(model.read_check(r2, byte_strb(0), byte_line(0, 8'h55), 115));
    model.read_complete(r2, 115);
    expect_errors("ordered reads old then new", base_errors, 0);
    model.write_complete(w2, 120);

    // Consume-once: the line returns what DRAM held
    line = 34'h2_0000;
    w1   = model.write_issue(line, byte_line(3, 8'h66), byte_strb(3), 200);
    model.write_complete(w1, 201);
    base_errors = model.errors;
    c1 = model.read_issue(line, 210, 4, 1'b1);
    void'(model.read_check(c1, byte_strb(3), byte_line(3, 8'h66), 215));
    model.read_complete(c1, 215);
    expect_errors("consume-once returns the latest write", base_errors, 0);
    base_errors = model.errors;
    r1 = model.read_issue(line, 220);
    void'(model.read_check(r1, byte_strb(3), byte_line(3, 8'h66), 225));
    model.read_complete(r1, 225);
    model.check_obligations(1_000, 100);
    expect_errors("dropped write seen after consume-once", base_errors, 1);
    base_errors = model.errors;
    r1 = model.read_issue(line, 230);
    void'(model.read_check(r1, byte_strb(3), byte_line(3, dram_pattern_byte(line, 3)), 235));
    model.read_complete(r1, 235);
    expect_errors("DRAM value after consume-once", base_errors, 0);

    // After a drop, a value that a write-back brings later is legal, any other is not
    line = 34'h2_0080;
    w1   = model.write_issue(line, byte_line(5, 8'h5A), byte_strb(5), 236);
    model.write_complete(w1, 237);
    c1 = model.read_issue(line, 238, 6, 1'b1);
    void'(model.read_check(c1, byte_strb(5), byte_line(5, 8'h5A), 239));
    model.read_complete(c1, 239);
    base_errors = model.errors;
    r1 = model.read_issue(line, 240);
    void'(model.read_check(r1, byte_strb(5), byte_line(5, 8'h5A), 241));
    model.read_complete(r1, 241);
    dram_image().write_line(line, byte_line(5, 8'h5A), byte_strb(5));
    model.check_obligations(10_000, 100);
    expect_errors("write-back in flight at the drop", base_errors, 0);
    base_errors = model.errors;
    r1 = model.read_issue(line, 242);
    void'(model.read_check(r1, byte_strb(6), byte_line(6, 8'hEE), 243));
    model.read_complete(r1, 243);
    model.check_obligations(10_000, 100);
    expect_errors("value after a drop that no write-back brings", base_errors, 1);

    // A forwarded write-back that then fails reads as its data or as DRAM before it
    line = 34'h2_0300;
    w1   = model.write_issue(line, byte_line(5, 8'h5A), byte_strb(5), 236);
    model.write_complete(w1, 237);
    c1 = model.read_issue(line, 238, 6, 1'b1);
    void'(model.read_check(c1, byte_strb(5), byte_line(5, 8'h5A), 239));
    model.read_complete(c1, 239);
    base_errors = model.errors;
    r1 = model.read_issue(line, 240);
    void'(model.read_check(r1, byte_strb(5), byte_line(5, 8'h5A), 241));
    model.read_complete(r1, 241);
    dram_image().write_failed(0, line, byte_line(5, 8'h5A), byte_strb(5));
    model.check_obligations(10_000, 100);
    expect_errors("failed write-back forwarded after a drop", base_errors, 0);
    base_errors = model.errors;
    r1 = model.read_issue(line, 242);
    void'(model.read_check(r1, byte_strb(5), byte_line(5, 8'h5A), 243));
    model.read_complete(r1, 243);
    r1 = model.read_issue(line, 244);
    void'(model.read_check(r1, byte_strb(5), byte_line(5, dram_pattern_byte(line, 5)), 245));
    model.read_complete(r1, 245);
    expect_errors("failed write-back data or DRAM before it", base_errors, 0);
    base_errors = model.errors;
    r1 = model.read_issue(line, 246);
    void'(model.read_check(r1, byte_strb(5), byte_line(5, 8'hEE), 247));
    model.read_complete(r1, 247);
    model.check_obligations(10_000, 100);
    expect_errors("value from neither the failed write-back nor DRAM", base_errors, 1);
    w1 = model.write_issue(line, byte_line(5, 8'h61), byte_strb(5), 248);
    model.write_complete(w1, 249);
    base_errors = model.errors;
    r1 = model.read_issue(line, 250);
    void'(model.read_check(r1, byte_strb(5), byte_line(5, 8'h5A), 251));
    model.read_complete(r1, 251);
    expect_errors("failed write-back data after the next write", base_errors, 1);

    // A failed write-back without a drop narrows the line the same way
    line = 34'h2_0340;
    w1   = model.write_issue(line, byte_line(7, 8'h3C), byte_strb(7), 252);
    model.write_complete(w1, 253);
    dram_image().write_failed(0, line, byte_line(7, 8'h3C), byte_strb(7));
    base_errors = model.errors;
    r1 = model.read_issue(line, 256);
    void'(model.read_check(r1, byte_strb(7), byte_line(7, 8'h3C), 257));
    model.read_complete(r1, 257);
    r1 = model.read_issue(line, 258);
    void'(model.read_check(r1, byte_strb(7), byte_line(7, dram_pattern_byte(line, 7)), 259));
    model.read_complete(r1, 259);
    expect_errors("failed write-back without a drop", base_errors, 0);
    base_errors = model.errors;
    r1 = model.read_issue(line, 260);
    void'(model.read_check(r1, byte_strb(7), byte_line(7, 8'hEE), 261));
    model.read_complete(r1, 261);
    expect_errors("value from neither a failed write-back nor DRAM", base_errors, 1);
    line = 34'h2_0000;

    // A failed write is not applied
    w1   = model.write_issue(line, byte_line(3, 8'h77), byte_strb(3), 240);
    model.write_complete(w1, 241, 1'b1);
    base_errors = model.errors;
    r1 = model.read_issue(line, 250);
    void'(model.read_check(r1, byte_strb(3), byte_line(3, dram_pattern_byte(line, 3)), 255));
    model.read_complete(r1, 255);
    expect_errors("failed write not applied", base_errors, 0);
    base_errors = model.errors;
    r1 = model.read_issue(line, 250);
    void'(model.read_check(r1, byte_strb(3), byte_line(3, 8'h77), 255));
    model.read_complete(r1, 255);
    model.check_obligations(1_000, 100);
    expect_errors("failed write seen", base_errors, 1);

    // A read sees all or none of one write
    line = 34'h2_0040;
    w1   = model.write_issue(line, {496'd0, 16'hBBAA}, 64'h3, 260);
    model.write_complete(w1, 261);
    w2 = model.write_issue(line, {496'd0, 16'hDDCC}, 64'h3, 262);
    base_errors = model.errors;
    r1 = model.read_issue(line, 263);
    void'(model.read_check(r1, 64'h3, {496'd0, 16'hDDCC}, 264));
    model.read_complete(r1, 264);
    r1 = model.read_issue(line, 263);
    void'(model.read_check(r1, 64'h3, {496'd0, 16'hBBAA}, 264));
    model.read_complete(r1, 264);
    expect_errors("whole old or whole new write", base_errors, 0);
    base_errors = model.errors;
    r1 = model.read_issue(line, 263);
    void'(model.read_check(r1, 64'h3, {496'd0, 16'hBBCC}, 264));
    model.read_complete(r1, 264);
    expect_errors("torn read", base_errors, 1);
    model.write_complete(w2, 270);

    // A torn read stays torn when a byte has several sources
    line = 34'h2_0100;
    w1   = model.write_issue(line, {488'd0, 24'hCCBBAA}, 64'h7, 420);
    model.write_complete(w1, 421);
    w2 = model.write_issue(line, {488'd0, 24'hEEDDAA}, 64'h7, 422);
    base_errors = model.errors;
    r1 = model.read_issue(line, 423);
    void'(model.read_check(r1, 64'h7, {488'd0, 24'hCCBBAA}, 424));
    model.read_complete(r1, 424);
    r1 = model.read_issue(line, 423);
    void'(model.read_check(r1, 64'h7, {488'd0, 24'hEEDDAA}, 424));
    model.read_complete(r1, 424);
    expect_errors("byte shared by two writes, either write whole", base_errors, 0);
    base_errors = model.errors;
    r1 = model.read_issue(line, 423);
    void'(model.read_check(r1, 64'h7, {488'd0, 24'hEEBBAA}, 424));
    model.read_complete(r1, 424);
    expect_errors("torn read with a byte shared by two writes", base_errors, 1);
    model.write_complete(w2, 430);

    // After a drop, a byte of a pending write-back may equal a byte of a later write
    for (int variant = 0; variant < 3; variant++) begin
      line_data_t evicted, returned;
      line = 34'h2_00C0 + 34'(variant);
      w1   = model.write_issue(line, byte_line(0, 8'h4E), byte_strb(0), 440);
      model.write_complete(w1, 441);
      c1 = model.read_issue(line, 442, 7 + variant, 1'b1);
      void'(model.read_check(c1, 64'h3, {496'd0, dram_pattern_byte(line, 1), 8'h4E}, 443));
      model.read_complete(c1, 443);
      w2 = model.write_issue(line, {496'd0, 16'hC34E}, 64'h3, 444);
      evicted = dram_pattern_line(line);
      evicted[7:0] = 8'h4E;
      case (variant)
        0: returned = evicted;
        1: returned = {496'd0, 8'hC3, dram_pattern_byte(line, 0)};
        default: returned = {496'd0, 16'h774E};
      endcase
      base_errors = model.errors;
      r1 = model.read_issue(line, 445);
      void'(model.read_check(r1, 64'h3, returned, 446));
      model.read_complete(r1, 446);
      dram_image().write_line(line, evicted, '1);
      model.write_complete(w2, 450);
      model.check_obligations(20_000, 100);
      case (variant)
        0: expect_errors("value of a pending write-back equal to a later write", base_errors, 0);
        1: expect_errors("torn read after a drop that no write-back explains", base_errors, 1);
        default: expect_errors("value from no source after a drop", base_errors, 1);
      endcase
    end

    // Two consistent choices need different bytes from the write-back, and either may be brought
    for (int variant = 0; variant < 2; variant++) begin
      line_data_t evicted;
      line = 34'h2_0180 + 34'(variant);
      evicted = {488'd0, 24'h333231};
      w1 = model.write_issue(line, evicted, 64'h7, 458);
      model.write_complete(w1, 459);
      w2 = model.write_issue(line, byte_line(1, 8'h5B), byte_strb(1), 461, 30 + variant);
      w3 = model.write_issue(line, {488'd0, 24'h339291}, 64'h7, 462, 30 + variant);
      c1 = model.read_issue(line, 462, 40 + variant, 1'b1);
      void'(model.read_check(c1, 64'h7, evicted, 463));
      model.read_complete(c1, 463);
      base_errors = model.errors;
      r1 = model.read_issue(line, 466);
      void'(model.read_check(r1, 64'h7, {488'd0, 24'h335B31}, 467));
      model.read_complete(r1, 467);
      dram_image().write_line(line, evicted, variant == 0 ? 64'h7 : 64'h1);
      model.write_complete(w2, 470);
      model.write_complete(w3, 471);
      model.check_obligations(30_000, 100);
      if (variant == 0) expect_errors("write-back brings one of two choices", base_errors, 0);
      else expect_errors("write-back brings neither choice", base_errors, 1);
    end

    // A read ordered after one that saw a later write may not go back to a pending write-back
    line = 34'h2_01C0;
    w1   = model.write_issue(line, byte_line(0, 8'h11), byte_strb(0), 480);
    model.write_complete(w1, 481);
    c1 = model.read_issue(line, 482, 50, 1'b1);
    void'(model.read_check(c1, byte_strb(0), byte_line(0, 8'h11), 483));
    model.read_complete(c1, 483);
    w2 = model.write_issue(line, byte_line(0, 8'h22), byte_strb(0), 484);
    r1 = model.read_issue(line, 485, 51);
    r2 = model.read_issue(line, 486, 51);
    base_errors = model.errors;
    void'(model.read_check(r1, byte_strb(0), byte_line(0, 8'h22), 487));
    model.read_complete(r1, 487);
    void'(model.read_check(r2, byte_strb(0), byte_line(0, 8'h11), 488));
    model.read_complete(r2, 488);
    dram_image().write_line(line, byte_line(0, 8'h11), byte_strb(0));
    model.write_complete(w2, 490);
    model.check_obligations(40_000, 100);
    expect_errors("ordered read goes back to a pending write-back", base_errors, 1);

    // A write overlapping a consume-once read precedes the drop when the read saw it and follows
    // it otherwise; a read that did not return the write's bytes leaves both orders open
    for (int variant = 0; variant < 6; variant++) begin
      line_data_t dirty, returned, later;
      line_strb_t seen;
      line = 34'h2_0200 + 34'(variant);
      dirty = {LineBytes{8'h3C}};
      w1 = model.write_issue(line, dirty, '1, 500);
      model.write_complete(w1, 501);
      c1 = model.read_issue(line, 504, 60 + variant, 1'b1);
      w2 = model.write_issue(line, byte_line(0, 8'hA5), byte_strb(0), 505, 70 + variant);
      returned = dirty;
      if (variant < 2) returned[7:0] = 8'hA5;
      seen = variant < 4 ? '1 : ~byte_strb(0);
      void'(model.read_check(c1, seen, returned, 508));
      model.read_complete(c1, 508);
      model.write_complete(w2, 509);
      later = dram_pattern_line(line);
      if (variant % 2 == 1) later[7:0] = 8'hA5;
      base_errors = model.errors;
      r1 = model.read_issue(line, 520);
      void'(model.read_check(r1, '1, later, 521));
      model.read_complete(r1, 521);
      model.check_obligations(100_000, 100);
      case (variant)
        0: expect_errors("consume-once saw the write, DRAM after it", base_errors, 0);
        1: expect_errors("consume-once saw the write, the write after it", base_errors, 1);
        2: expect_errors("consume-once missed the write, DRAM after it", base_errors, 1);
        3: expect_errors("consume-once missed the write, the write after it", base_errors, 0);
        4: expect_errors("write outside the consume-once bytes, DRAM after it", base_errors, 0);
        default:
        expect_errors("write outside the consume-once bytes, the write after it", base_errors, 0);
      endcase
    end

    // Bits changed in the data array are what the line holds from then on
    line = 34'h2_0240;
    w1   = model.write_issue(line, byte_line(2, 8'h81), byte_strb(2), 530);
    model.write_complete(w1, 531);
    model.stored_bytes(line, byte_line(2, 8'h85), byte_strb(2), 540);
    base_errors = model.errors;
    r1 = model.read_issue(line, 541);
    void'(model.read_check(r1, byte_strb(2), byte_line(2, 8'h85), 542));
    model.read_complete(r1, 542);
    expect_errors("changed stored bits read back", base_errors, 0);
    base_errors = model.errors;
    r1 = model.read_issue(line, 543);
    void'(model.read_check(r1, byte_strb(2), byte_line(2, 8'h81), 544));
    model.read_complete(r1, 544);
    expect_errors("bytes from before the change", base_errors, 1);

    // Epochs and allocation
    masks = '1;
    masks[2] = 16'h000F;
    void'(model.commit_masks(masks, 300));
    base_errors = model.errors;
    model.txn_begin(1, 3'd2, 300);
    model.txn_mask(1, 16'hFFFF, "old epoch");
    model.txn_begin(2, 3'd2, 301);
    model.txn_mask(2, 16'h000F, "new epoch");
    model.check_alloc_txn(2, 4'd3, "inside");
    expect_errors("epoch snapshot and allocation inside the mask", base_errors, 0);
    base_errors = model.errors;
    model.txn_mask(2, 16'hFFFF, "mixed epochs");
    model.check_alloc_txn(2, 4'd4, "outside");
    model.check_alloc(16'h0000, 4'd0, "empty mask");
    expect_errors("mixed epoch and allocations outside the mask", base_errors, 4);
    model.txn_end(1);
    model.txn_end(2);
  endtask

  // Simple AXI master steps
  task automatic axi_write(logic [MemIdWidth-1:0] id, line_addr_t line, line_data_t data,
                           line_strb_t strb);
    @(negedge clk);
    awvalid = 1'b1;
    awid = id;
    awaddr = {line, 6'd0};
    wvalid = 1'b1;
    wdata = data[0+:DataWidth];
    wstrb = strb[0+:StrbWidth];
    wlast = 1'b0;
    fork
      begin
        do @(posedge clk); while (!awready);
        @(negedge clk);
        awvalid = 1'b0;
      end
      begin
        do @(posedge clk); while (!wready);
        @(negedge clk);
        wdata = data[DataWidth+:DataWidth];
        wstrb = strb[StrbWidth+:StrbWidth];
        wlast = 1'b1;
        do @(posedge clk); while (!wready);
        @(negedge clk);
        wvalid = 1'b0;
        wlast  = 1'b0;
      end
    join
  endtask

  task automatic axi_read(logic [MemIdWidth-1:0] id, line_addr_t line,
                          output longint unsigned handshake);
    @(negedge clk);
    arvalid = 1'b1;
    arid = id;
    araddr = {line, 6'd0};
    do @(posedge clk); while (!arready);
    @(negedge clk);
    handshake = last_ar_cycle;
    arvalid   = 1'b0;
  endtask

  task automatic wait_reads(int count);
    int guard;
    guard = 0;
    while (read_log.size() < count && guard < 5000) begin
      @(posedge clk);
      guard++;
    end
  endtask

  task automatic wait_b();
    int guard;
    guard = 0;
    while (b_log_id.size() == 0 && guard < 5000) begin
      @(posedge clk);
      guard++;
    end
  endtask

  // Memory model behaviour
  task automatic memory_cases();
    lnd_mem_cfg cfg;
    lnd_dram_image image;
    line_addr_t line;
    line_data_t data, expect_data;
    line_strb_t strb;
    longint unsigned handshake;
    read_done_t done;
    int unsigned order_ok, writes_before, failed_before;

    image = dram_image();
    cfg   = mem_cfg(7);
    line  = 34'h3_0040;

    // Fixed latency from AR to the first R beat
    read_log.delete();
    axi_read(6'd1, line, handshake);
    wait_reads(1);
    done = read_log.pop_front();
    verdict($sformatf("read latency %0d cycles", done.first_cycle - handshake),
            done.first_cycle - handshake == 64'(Latency) + 1);
    verdict("unwritten line reads the fill pattern", done.data == dram_pattern_line(line));

    // Strobed write, then read back
    data = {16{$urandom()}};
    strb = {$urandom(), $urandom()};
    writes_before = image.writes_of(line);
    axi_write(6'd2, line, data, strb);
    wait_b();
    verdict("write answered OKAY", b_log_resp[0] == RespOkay);
    void'(b_log_id.pop_front());
    void'(b_log_resp.pop_front());
    verdict(
        $sformatf(
        "write reported to the image (%0d before, %0d after)", writes_before, image.writes_of(line)
        ), image.writes_of(line) == writes_before + 1);
    expect_data = dram_pattern_line(line);
    for (int index = 0; index < LineBytes; index++) begin
      if (strb[index]) expect_data[index*8+:8] = data[index*8+:8];
    end
    axi_read(6'd3, line, handshake);
    wait_reads(1);
    done = read_log.pop_front();
    verdict("strobed write read back", done.data == expect_data && !done.error);

    // Out-of-order R across IDs
    cfg.latency_min = 60;
    cfg.latency_max = 200;
    order_ok = 0;
    for (int round = 0; round < 8; round++) begin
      axi_read(6'd10, line + 1, handshake);
      axi_read(6'd11, line + 2, handshake);
      wait_reads(2);
      if (read_log[0].id == 6'd11) order_ok++;
      read_log.delete();
    end
    verdict($sformatf("R out of order across IDs (%0d of 8 rounds)", order_ok), order_ok > 0);

    // Same ID stays in order
    order_ok = 1;
    for (int round = 0; round < 8; round++) begin
      axi_read(6'd12, line + 1, handshake);
      axi_read(6'd12, line + 2, handshake);
      wait_reads(2);
      if (read_log[0].data != image.read_line(line + 1)) order_ok = 0;
      read_log.delete();
    end
    verdict("R in order within one ID", order_ok == 1);

    // Injected errors by address
    image.read_error_lines[line+5]  = 1;
    image.write_error_lines[line+6] = 1;
    axi_read(6'd4, line + 5, handshake);
    wait_reads(1);
    done = read_log.pop_front();
    verdict("injected read error", done.error);
    axi_read(6'd4, line + 5, handshake);
    wait_reads(1);
    done = read_log.pop_front();
    verdict("read error used up", !done.error);
    expect_data   = image.read_line(line + 6);
    failed_before = image.failed_write_log.size();
    axi_write(6'd5, line + 6, ~expect_data, '1);
    wait_b();
    verdict("injected write error", b_log_resp[0] == RespSlvErr);
    void'(b_log_id.pop_front());
    void'(b_log_resp.pop_front());
    verdict($sformatf(
            "failed write leaves DRAM unchanged and is logged (%0d logged)",
            image.failed_write_log.size() - failed_before
            ), image.read_line(line + 6
            ) == expect_data && image.failed_write_log.size() == failed_before + 1);

    // Backpressure and interleaved R beats under load
    cfg.ar_stall_permille = 300;
    cfg.aw_stall_permille = 300;
    cfg.w_stall_permille = 300;
    cfg.interleave_r = 1'b1;
    cfg.latency_min = 5;
    cfg.latency_max = 40;
    for (int index = 0; index < 24; index++) begin
      data = {{8{$urandom()}}, {8{$urandom()}}};
      stress_expect[index] = data;
      axi_write(6'(index % 3), line + 34'(64 + index), data, '1);
    end
    while (b_log_id.size() < 24) @(posedge clk);
    b_log_id.delete();
    b_log_resp.delete();
    read_log.delete();
    for (int index = 0; index < 24; index++) axi_read(6'(index), line + 34'(64 + index), handshake);
    wait_reads(24);
    order_ok = 32'(read_log.size() == 24);
    foreach (read_log[slot]) begin
      if (read_log[slot].data != stress_expect[int'(read_log[slot].id)]) order_ok = 0;
    end
    verdict("stressed writes read back", order_ok == 1);
    verdict("no protocol violations", image.protocol_errors == 0);
  endtask

  initial begin
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    awid = '0;
    awaddr = '0;
    wdata = '0;
    wstrb = '0;
    wlast = 1'b0;
    arid = '0;
    araddr = '0;
    bready = 1'b1;
    rready = 1'b1;
    passed = 0;
    failed = 0;
    model = new("model");
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    model_cases();
    memory_cases();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "reference model self-test failed");
    $finish;
  end

endmodule
