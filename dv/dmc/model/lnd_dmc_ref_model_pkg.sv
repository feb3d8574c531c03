// DRAM controller reference model

package lnd_dmc_ref_model_pkg;

  typedef logic [33:0] ref_line_t;
  typedef logic [511:0] ref_data_t;
  typedef logic [63:0] ref_strb_t;

  // Place of a line in the DRAM, from the address map of the specification
  typedef struct {
    int channel;
    int bank;
    int row;
    int col;
  } dram_loc_t;

  function automatic dram_loc_t locate(ref_line_t line, bit row17);
    logic [39:0] a;
    dram_loc_t loc;
    logic [16:0] row;
    a = {line, 6'b0};
    row = row17 ? a[31:15] : {1'b0, a[30:15]};
    loc.channel = int'(a[6] ^ a[12] ^ a[17] ^ a[22]);
    loc.col = int'(a[11:7]);
    loc.row = int'(row);
    loc.bank = int'(a[14:12] ^ row[2:0]);
    return loc;
  endfunction

  // Initial content of a DRAM byte, a hash of its place
  function automatic logic [7:0] pattern_byte(int channel, int bank, int row, int col, int index);
    logic [31:0] h;
    h = 32'h9E37_79B9 * (32'(row) + 1) ^ 32'h85EB_CA6B * (32'(col) + 32'(bank) * 64 + 7) ^
        32'hC2B2_AE35 * (32'(index) + 32'(channel) * 128 + 3);
    h = h ^ (h >> 15);
    h = h * 32'h2C1B_3C6D;
    h = h ^ (h >> 13);
    return h[7:0];
  endfunction

  function automatic ref_data_t pattern_line(int channel, int bank, int row, int col);
    ref_data_t data;
    for (int index = 0; index < 64; index++) begin
      data[index*8+:8] = pattern_byte(channel, bank, row, col, index);
    end
    return data;
  endfunction

  // One write of one line as seen at the AXI pins
  class write_rec;
    int port;
    longint port_seq;
    ref_data_t data;
    ref_strb_t strb;
    longint data_cycle;
    longint b_cycle;
    bit may_land;
    bit reset_seen;
  endclass

  class lnd_dmc_ref_model;
    string name = "ref";
    bit row17 = 1'b0;
    int unsigned errors = 0;
    int unsigned max_messages = 20;
    longint checks = 0;
    longint bytes_checked = 0;
    write_rec hist[ref_line_t][$];
    longint open_reads[longint];
    longint port_seq[int];
    longint trace_line = -1;

    function void fail(string message);
      errors++;
      if (errors <= max_messages) $error("%s: %s", name, message);
    endfunction

    function ref_data_t initial_line(ref_line_t line);
      dram_loc_t loc;
      loc = locate(line, row17);
      return pattern_line(loc.channel, loc.bank, loc.row, loc.col);
    endfunction

    // Write data complete at the pins (last W beat)
    function write_rec write_data(int port, ref_line_t line, ref_data_t data, ref_strb_t strb,
                                  longint now);
      write_rec rec;
      rec = new();
      rec.port = port;
      if (!port_seq.exists(port)) port_seq[port] = 0;
      rec.port_seq = port_seq[port]++;
      rec.data = data;
      rec.strb = strb;
      rec.data_cycle = now;
      rec.b_cycle = -1;
      rec.may_land = 1'b1;
      rec.reset_seen = 1'b0;
      hist[line].push_back(rec);
      if (longint'(line) == trace_line) begin
        $display("%s trace: %0t port %0d write %0d data %h strb %h", name, now, port, rec.port_seq,
                 data, strb);
      end
      return rec;
    endfunction

    // B taken: OKAY settles the write, SLVERR leaves it possible forever, DECERR drops it. An
    // OKAY of a write that a core reset caught left the core before the reset, and the reset
    // may still have dropped the write from its queue, so that write stays possible only.
    function void write_done(ref_line_t line, write_rec rec, logic [1:0] resp, longint now);
      if (longint'(line) == trace_line) begin
        $display("%s trace: %0t port %0d write %0d B %0d", name, now, rec.port, rec.port_seq, resp);
      end
      if (resp == 2'b00 && !rec.reset_seen) begin
        rec.b_cycle = now;
      end else if (resp == 2'b11) begin
        rec.may_land = 1'b0;
      end
      prune(line);
    endfunction

    // A core reset may lose writes already answered or still to be answered, so every write
    // becomes possible only
    function void core_reset();
      foreach (hist[line]) begin
        write_rec recs[$];
        recs = hist[line];
        foreach (recs[n]) begin
          if (recs[n].may_land) recs[n].b_cycle = -1;
          recs[n].reset_seen = 1'b1;
        end
      end
    endfunction

    // Read handshake times, kept to know how far back history is needed
    function void read_open(longint key, longint ar_cycle);
      open_reads[key] = ar_cycle;
    endfunction

    function void read_close(longint key);
      open_reads.delete(key);
    endfunction

    // Whether write later settles before a read at ar_cycle and follows earlier for certain
    function bit supersedes(write_rec later, write_rec earlier, longint ar_cycle);
      if (later == earlier || later.b_cycle < 0 || later.b_cycle >= ar_cycle) return 0;
      if (later.port == earlier.port && later.port_seq > earlier.port_seq) return 1;
      return earlier.b_cycle >= 0 && later.data_cycle > earlier.b_cycle;
    endfunction

    // Values a byte may hold for a read handshaken at ar_cycle and checked at now
    function bit byte_allowed(ref_line_t line, int index, logic [7:0] value, longint ar_cycle,
                              longint now, output string choices);
      bit allowed;
      bit settled_before;
      logic [7:0] init;
      allowed = 0;
      settled_before = 0;
      choices = "";
      if (hist.exists(line)) begin
        write_rec recs[$];
        recs = hist[line];
        foreach (recs[n]) begin
          write_rec rec;
          bit beaten;
          rec = recs[n];
          if (!rec.strb[index]) continue;
          if (rec.b_cycle >= 0 && rec.b_cycle < ar_cycle) settled_before = 1;
          if (!rec.may_land || rec.data_cycle >= now) continue;
          beaten = 0;
          foreach (recs[m]) begin
            if (recs[m].strb[index] && supersedes(recs[m], rec, ar_cycle)) beaten = 1;
          end
          if (beaten) continue;
          choices = {choices, $sformatf(" %h", rec.data[index*8+:8])};
          if (rec.data[index*8+:8] == value) allowed = 1;
        end
      end
      if (!settled_before) begin
        init = initial_line(line) >> (index * 8);
        choices = {choices, $sformatf(" %h(init)", init)};
        if (init == value) allowed = 1;
      end
      return allowed;
    endfunction

    // Check the bytes of one read beat
    function bit read_check(ref_line_t line, ref_strb_t lanes, ref_data_t data, longint ar_cycle,
                            longint now, string what);
      bit good;
      string choices;
      good = 1;
      checks++;
      if (longint'(line) == trace_line) begin
        $display("%s trace: %0t %s read at %0t lanes %h data %h", name, now, what, ar_cycle, lanes,
                 data);
      end
      for (int index = 0; index < 64; index++) begin
        if (!lanes[index]) continue;
        bytes_checked++;
        if (!byte_allowed(line, index, data[index*8+:8], ar_cycle, now, choices)) begin
          if (good) begin
            fail($sformatf(
                 "%s line %h byte %0d read %h, allowed:%s",
                 what,
                 line,
                 index,
                 data[index*8+:8],
                 choices
                 ));
          end
          good = 0;
        end
      end
      return good;
    endfunction

    // Drop records that no open or future read can return
    function void prune(ref_line_t line);
      longint oldest;
      write_rec keep[$];
      write_rec recs[$];
      oldest = 64'h7fff_ffff_ffff_ffff;
      foreach (open_reads[key]) if (open_reads[key] < oldest) oldest = open_reads[key];
      recs = hist[line];
      foreach (recs[n]) begin
        bit dead;
        write_rec rec;
        rec  = recs[n];
        dead = !rec.may_land;
        if (!dead) begin
          ref_strb_t covered;
          covered = '0;
          foreach (recs[m]) begin
            if (supersedes(recs[m], rec, oldest)) covered |= recs[m].strb;
          end
          dead = (rec.strb & ~covered) == '0;
        end
        if (!dead) keep.push_back(rec);
      end
      hist[line] = keep;
    endfunction

    function void report();
      $display("%s: %0d read beats checked, %0d bytes, %0d errors", name, checks, bytes_checked,
               errors);
    endfunction
  endclass

endpackage
