// Lindy-LLC reference model

// The package holds several classes, which Verilator expects in files of their own.
/* verilator lint_off DECLFILENAME */
package lnd_ref_model_pkg;

  import lnd_pkg::*;

  typedef longint unsigned cycle_t;

  // Kinds of value-producing records in a line's history
  typedef enum int {
    RecWrite,
    RecDrop,
    RecLost
  } rec_kind_e;

  typedef class lnd_ref_model;

  // Fill pattern of DRAM bytes that nobody wrote
  function automatic logic [7:0] dram_pattern_byte(line_addr_t line, int index);
    logic [63:0] hash;
    hash = {30'd0, line} * 64'h9E37_79B9_7F4A_7C15 + 64'(index) * 64'hC2B2_AE3D_27D4_EB4F;
    hash = hash ^ (hash >> 29);
    hash = hash * 64'hBF58_476D_1CE4_E5B9;
    return hash[39:32];
  endfunction

  function automatic line_data_t dram_pattern_line(line_addr_t line);
    line_data_t data;
    for (int index = 0; index < LineBytes; index++) begin
      data[index*8+:8] = dram_pattern_byte(line, index);
    end
    return data;
  endfunction

  // Settings of one memory model instance, changeable while it runs
  class lnd_mem_cfg;
    int unsigned latency_min = 60;
    int unsigned latency_max = 200;
    int unsigned ar_stall_permille = 0;
    int unsigned aw_stall_permille = 0;
    int unsigned w_stall_permille = 0;
    int unsigned read_error_permille = 0;
    int unsigned write_error_permille = 0;
    bit interleave_r = 1'b0;
  endclass

  // Byte image of DRAM, shared by every memory model instance
  class lnd_dram_image;
    line_data_t lines[line_addr_t];
    lnd_ref_model listeners[$];

    // Traffic counts per line
    int unsigned line_reads[line_addr_t];
    int unsigned line_writes[line_addr_t];

    // Errors injected by line address: number of bursts left to fail, negative for always
    int read_error_lines[line_addr_t];
    int write_error_lines[line_addr_t];

    // Write bursts answered with SLVERR, oldest first
    line_addr_t failed_write_log[$];
    int failed_write_inst[$];

    // Protocol violations the memory models saw
    int unsigned protocol_errors;

    lnd_mem_cfg cfgs[int];

    function lnd_mem_cfg cfg(int inst);
      if (!cfgs.exists(inst)) cfgs[inst] = new();
      return cfgs[inst];
    endfunction

    function line_data_t read_line(line_addr_t line);
      if (lines.exists(line)) return lines[line];
      return dram_pattern_line(line);
    endfunction

    // Fill a line before traffic starts
    function void preload(line_addr_t line, line_data_t data);
      lines[line] = data;
      foreach (listeners[index]) listeners[index].note_preload(line, data);
    endfunction

    // Completed write from a memory model, reported to the reference model
    function void write_line(line_addr_t line, line_data_t data, line_strb_t strb);
      line_data_t merged;
      merged = read_line(line);
      for (int index = 0; index < LineBytes; index++) begin
        if (strb[index]) merged[index*8+:8] = data[index*8+:8];
      end
      lines[line] = merged;
      if (line_writes.exists(line)) line_writes[line]++;
      else line_writes[line] = 1;
      foreach (listeners[index]) listeners[index].dram_written(line, data, strb);
    endfunction

    // Write answered with SLVERR: DRAM keeps its old bytes
    function void write_failed(int inst, line_addr_t line, line_data_t data, line_strb_t strb);
      failed_write_log.push_back(line);
      failed_write_inst.push_back(inst);
      foreach (listeners[index]) listeners[index].dram_write_lost(line, data, strb);
    endfunction

    function void note_read(line_addr_t line);
      if (line_reads.exists(line)) line_reads[line]++;
      else line_reads[line] = 1;
    endfunction

    function int unsigned reads_of(line_addr_t line);
      return line_reads.exists(line) ? line_reads[line] : 0;
    endfunction

    function int unsigned writes_of(line_addr_t line);
      return line_writes.exists(line) ? line_writes[line] : 0;
    endfunction

    // Decide whether a burst to this line fails
    function bit take_read_error(line_addr_t line);
      if (!read_error_lines.exists(line)) return 1'b0;
      if (read_error_lines[line] == 0) return 1'b0;
      if (read_error_lines[line] > 0) read_error_lines[line]--;
      return 1'b1;
    endfunction

    function bit take_write_error(line_addr_t line);
      if (!write_error_lines.exists(line)) return 1'b0;
      if (write_error_lines[line] == 0) return 1'b0;
      if (write_error_lines[line] > 0) write_error_lines[line]--;
      return 1'b1;
    endfunction
  endclass

  lnd_dram_image dram_image_handle;

  function automatic lnd_dram_image dram_image();
    if (dram_image_handle == null) dram_image_handle = new();
    return dram_image_handle;
  endfunction

  function automatic lnd_mem_cfg mem_cfg(int inst);
    return dram_image().cfg(inst);
  endfunction

  // A write, a drop or a lost write-back in a line's history
  class lnd_wr_rec;
    int unsigned id;
    rec_kind_e kind;
    line_addr_t line;
    cycle_t issue;
    cycle_t complete;
    bit done;
    bit error;
    int stream;
    longint seq;
    line_data_t data;
    line_strb_t strb;
    line_strb_t alive;
    int unsigned owner_read;

    // Records that line order puts after this one, beyond what time and streams say
    lnd_wr_rec precedes[$];

    // Later DRAM contents that a dropped line may also read back as
    line_data_t alt_data[$];
    line_strb_t alt_strb[$];

    function bit covers(int index);
      return strb[index];
    endfunction

    function bit has_value(int index, logic [7:0] value);
      if (data[index*8+:8] === value) return 1'b1;
      if (kind != RecWrite) begin
        foreach (alt_data[alt]) begin
          if (alt_strb[alt][index] && alt_data[alt][index*8+:8] === value) return 1'b1;
        end
      end
      return 1'b0;
    endfunction
  endclass

  // An open read
  class lnd_rd_rec;
    int unsigned id;
    line_addr_t line;
    cycle_t issue;
    int stream;
    longint seq;
    bit consume;
    lnd_wr_rec drop;
    line_strb_t checked;
    line_data_t returned;
  endclass

  // Values a completed read returned, which later ordered reads must not go behind
  class lnd_floor;
    int unsigned read_id;
    cycle_t complete;
    int stream;
    longint seq;
    line_strb_t strb;
    line_data_t data;
    int unsigned src_first[LineBytes];
    int unsigned src_count[LineBytes];
    int unsigned src_ids[$];
  endclass

  // Legal sources of one returned byte; a null record is the initial DRAM value, and a pending
  // entry is a drop whose line may still get a write-back the cache started before it
  class lnd_byte_sources;
    lnd_wr_rec recs[$];
    bit pending[$];
    bit has_real;
  endclass

  // Bytes a read returned after a drop that only a write-back still in flight can explain, one
  // set per consistent choice of sources; the read passes once any set is brought
  class lnd_obligation;
    int unsigned read_id;
    line_addr_t line;
    cycle_t created;
    line_strb_t choices[$];
    line_data_t data;
  endclass

  class lnd_line_hist;
    lnd_wr_rec recs  [$];
    lnd_floor  floors[$];
  endclass

  // Transaction epoch record
  class lnd_txn_epoch;
    part_id_t part;
    int unsigned epoch;
    way_mask_t mask;
    bit seen_mask;
    way_mask_t first_mask;
  endclass

  class lnd_ref_model;
    string name;
    lnd_dram_image image;

    // Counts
    int unsigned errors;
    int unsigned checks;
    int unsigned bytes_checked;
    int unsigned bytes_skipped;
    int unsigned max_messages = 20;
    int unsigned history_limit = 24;
    int unsigned floor_limit = 4;
    cycle_t prune_slack = 64;

    // A write answered with an error is not applied; set this where it may land in part
    bit error_writes_may_land = 1'b0;

    // Data state
    lnd_line_hist hist[line_addr_t];
    line_data_t init_lines[line_addr_t];
    lnd_rd_rec reads[int unsigned];
    lnd_wr_rec writes[int unsigned];
    longint stream_seq[int];
    int unsigned next_id = 1;
    cycle_t latest;

    lnd_obligation obligations[$];

    // Source choices tried per read; a read whose choices exceed this fails as undecided
    int unsigned choice_budget = 200_000;
    // Search limits for placing writes around a consume-once drop; past them the order stays
    // open, which only widens what later reads may return
    int unsigned drop_budget = 5_000;
    int unsigned drop_max_overlap = 4;

    // Working state of one consistency search
    lnd_byte_sources search_bytes[LineBytes];
    line_strb_t search_strb;
    lnd_wr_rec search_writes[$];
    bit search_active[$];
    int search_fixed[$];
    int search_ready[LineBytes];
    line_strb_t search_choices[$];
    line_strb_t search_used_pending;
    int unsigned choices_limit = 32;

    // Writes set seen (1) or not seen (-1) before a search, and a write whose successors no byte
    // may come from
    int search_preset[$];
    lnd_wr_rec search_exclude_after;

    // Writes that a consume-once read placed before its drop, after it, or left open
    int unsigned drop_orders_before;
    int unsigned drop_orders_after;
    int unsigned drop_orders_open;

    // Configuration state
    part_masks_t epoch_masks[$];
    cycle_t epoch_start[$];
    lnd_txn_epoch txns[longint];

    function new(string model_name = "model");
      part_masks_t all_ways;
      name  = model_name;
      image = dram_image();
      image.listeners.push_back(this);
      all_ways = '1;
      epoch_masks.push_back(all_ways);
      epoch_start.push_back(0);
    endfunction

    // Report one failure
    function void fail(string message);
      errors++;
      if (errors <= max_messages) $display("ERROR %s: %s", name, message);
      if (errors == max_messages) $display("ERROR %s: further messages suppressed", name);
    endfunction

    function void note_time(cycle_t now);
      if (now > latest) latest = now;
    endfunction

    function lnd_line_hist line_hist(line_addr_t line);
      if (!hist.exists(line)) hist[line] = new();
      return hist[line];
    endfunction

    function logic [7:0] init_byte(line_addr_t line, int index);
      if (init_lines.exists(line)) return init_lines[line][index*8+:8];
      return dram_pattern_byte(line, index);
    endfunction

    function longint next_seq(int stream);
      if (stream < 0) return 0;
      if (!stream_seq.exists(stream)) stream_seq[stream] = 0;
      stream_seq[stream]++;
      return stream_seq[stream];
    endfunction

    // Order relations

    function bit rec_before_rec(lnd_wr_rec first, lnd_wr_rec second);
      if (first.done && first.complete < second.issue) return 1'b1;
      foreach (first.precedes[index]) if (first.precedes[index] == second) return 1'b1;
      return first.stream >= 0 && first.stream == second.stream && first.seq < second.seq;
    endfunction

    function bit rec_before_read(lnd_wr_rec first, lnd_rd_rec read);
      if (first.done && first.complete < read.issue) return 1'b1;
      return first.stream >= 0 && first.stream == read.stream && first.seq < read.seq;
    endfunction

    function bit read_before_rec(lnd_rd_rec read, cycle_t now, lnd_wr_rec second);
      if (now < second.issue) return 1'b1;
      return read.stream >= 0 && read.stream == second.stream && read.seq < second.seq;
    endfunction

    function bit floor_before_read(lnd_floor floor, lnd_rd_rec read);
      if (floor.complete < read.issue) return 1'b1;
      return floor.stream >= 0 && floor.stream == read.stream && floor.seq < read.seq;
    endfunction

    function bit floor_before_rec(lnd_floor floor, lnd_wr_rec second);
      if (floor.complete < second.issue) return 1'b1;
      return floor.stream >= 0 && floor.stream == second.stream && floor.seq < second.seq;
    endfunction

    // DRAM side

    function void note_preload(line_addr_t line, line_data_t data);
      init_lines[line] = data;
    endfunction

    // A memory model completed a write: open drops of the line may read it back
    function void dram_written(line_addr_t line, line_data_t data, line_strb_t strb);
      lnd_line_hist lh;
      resolve_obligations(line, data, strb);
      if (!hist.exists(line)) return;
      lh = hist[line];
      foreach (lh.recs[index]) begin
        if (lh.recs[index].kind == RecDrop && lh.recs[index].alt_data.size() < 64) begin
          lh.recs[index].alt_data.push_back(data);
          lh.recs[index].alt_strb.push_back(strb);
        end
      end
    endfunction

    function void resolve_obligations(line_addr_t line, line_data_t data, line_strb_t strb);
      lnd_obligation kept[$];
      foreach (obligations[index]) begin
        lnd_obligation item;
        bit settled;
        item = obligations[index];
        settled = 1'b0;
        if (item.line == line) begin
          foreach (item.choices[choice]) begin
            for (int byte_index = 0; byte_index < LineBytes; byte_index++) begin
              if (strb[byte_index] && item.data[byte_index*8+:8] === data[byte_index*8+:8]) begin
                item.choices[choice][byte_index] = 1'b0;
              end
            end
            if (item.choices[choice] == '0) settled = 1'b1;
          end
        end
        if (!settled) kept.push_back(item);
      end
      obligations = kept;
    endfunction

    // Fail the deferred bytes that no write-back explained within max_age cycles
    function void check_obligations(cycle_t now, cycle_t max_age);
      lnd_obligation kept[$];
      foreach (obligations[index]) begin
        lnd_obligation item;
        item = obligations[index];
        if (now > item.created + max_age) begin
          fail($sformatf(
               "line %h read %0d returned bytes %h after a drop at %0d that neither DRAM held nor a write-back brought",
               item.line,
               item.read_id,
               item.choices[0],
               item.created
               ));
        end else begin
          kept.push_back(item);
        end
      end
      obligations = kept;
    endfunction

    // A write-back failed: until the next write, its bytes read as its data or as DRAM before it
    function void dram_write_lost(line_addr_t line, line_data_t data, line_strb_t strb);
      lnd_wr_rec rec;
      lnd_line_hist lh;

      // Settle reads that were forwarded the write-back before it failed
      resolve_obligations(line, data, strb);
      if (!hist.exists(line)) return;

      // Let open drops read the forwarded data too
      lh = hist[line];
      foreach (lh.recs[index]) begin
        if (lh.recs[index].kind == RecDrop && lh.recs[index].alt_data.size() < 64) begin
          lh.recs[index].alt_data.push_back(data);
          lh.recs[index].alt_strb.push_back(strb);
        end
      end

      rec = new();
      rec.id = next_id++;
      rec.kind = RecLost;
      rec.line = line;
      rec.issue = latest;
      rec.complete = latest;
      rec.done = 1'b1;
      rec.error = 1'b1;
      rec.stream = -1;
      rec.data = data;
      rec.strb = strb;
      rec.alive = strb;
      rec.alt_data.push_back(image.read_line(line));
      rec.alt_strb.push_back(strb);
      lh.recs.push_back(rec);
    endfunction

    // Return the DRAM contents of a line as the memory models hold them now
    function line_data_t dram_line(line_addr_t line);
      return image.read_line(line);
    endfunction

    // Cache reset: dirty data is lost, DRAM contents become the base
    function void cache_reset(cycle_t now);
      foreach (image.lines[line]) init_lines[line] = image.lines[line];
      hist.delete();
      obligations.delete();
      reads.delete();
      writes.delete();
      txns.delete();
      note_time(now);
    endfunction

    // Writes

    function int unsigned write_issue(line_addr_t line, line_data_t data, line_strb_t strb,
                                      cycle_t issue, int stream = -1);
      lnd_wr_rec rec;
      lnd_line_hist lh;
      rec = new();
      rec.id = next_id++;
      rec.kind = RecWrite;
      rec.line = line;
      rec.issue = issue;
      rec.complete = issue;
      rec.done = 1'b0;
      rec.error = 1'b0;
      rec.stream = stream;
      rec.seq = next_seq(stream);
      rec.data = data;
      rec.strb = strb;
      rec.alive = strb;
      lh = line_hist(line);
      lh.recs.push_back(rec);
      writes[rec.id] = rec;
      note_time(issue);
      return rec.id;
    endfunction

    function void write_complete(int unsigned handle, cycle_t now, bit error = 1'b0);
      lnd_wr_rec rec;
      if (!writes.exists(handle)) begin
        fail($sformatf("write completion for unknown handle %0d", handle));
        return;
      end
      rec = writes[handle];
      rec.done = 1'b1;
      rec.complete = now;
      rec.error = error;
      writes.delete(handle);
      note_time(now);
      prune(rec.line);
    endfunction

    // Bits of a cached line changed in the data array: from now on the line holds these bytes,
    // and a write-back carries them to DRAM
    function void stored_bytes(line_addr_t line, line_data_t data, line_strb_t strb, cycle_t now);
      int unsigned handle;
      handle = write_issue(line, data, strb, now);
      write_complete(handle, now);
    endfunction

    // Reads

    function int unsigned read_issue(line_addr_t line, cycle_t issue, int stream = -1,
                                     bit consume = 1'b0);
      lnd_rd_rec read;
      lnd_wr_rec drop;
      read = new();
      read.id = next_id++;
      read.line = line;
      read.issue = issue;
      read.stream = stream;
      read.seq = next_seq(stream);
      read.consume = consume;
      read.checked = '0;
      if (consume) begin
        drop = new();
        drop.id = next_id++;
        drop.kind = RecDrop;
        drop.line = line;
        drop.issue = issue;
        drop.complete = issue;
        drop.done = 1'b0;
        drop.error = 1'b0;
        drop.stream = stream;
        drop.seq = read.seq;
        drop.data = image.read_line(line);
        drop.strb = '1;
        drop.alive = '1;
        drop.owner_read = read.id;
        line_hist(line).recs.push_back(drop);
        read.drop = drop;
      end
      reads[read.id] = read;
      note_time(issue);
      return read.id;
    endfunction

    // Base legality of a candidate source for one byte of a read
    function bit source_legal(lnd_line_hist lh, lnd_rd_rec read, cycle_t now, lnd_wr_rec cand,
                              int index);
      if (!cand.covers(index)) return 1'b0;
      if (cand == read.drop) return 1'b0;
      if (cand.kind == RecWrite && cand.done && cand.error && !error_writes_may_land) return 1'b0;
      if (read_before_rec(read, now, cand)) return 1'b0;
      foreach (lh.recs[other]) begin
        lnd_wr_rec later;
        later = lh.recs[other];
        if (later == cand || later == read.drop || later.error || !later.covers(index)) continue;
        if (rec_before_rec(cand, later) && rec_before_read(later, read)) return 1'b0;
      end
      return 1'b1;
    endfunction

    function bit init_legal(lnd_line_hist lh, lnd_rd_rec read, int index);
      foreach (lh.recs[other]) begin
        lnd_wr_rec later;
        later = lh.recs[other];
        if (later == read.drop || later.error || !later.covers(index)) continue;
        if (rec_before_read(later, read)) return 1'b0;
      end
      return 1'b1;
    endfunction

    function lnd_wr_rec find_rec(lnd_line_hist lh, int unsigned id);
      foreach (lh.recs[index]) if (lh.recs[index].id == id) return lh.recs[index];
      return null;
    endfunction

    // A later read may not return a value older than every source of an earlier one
    function bit floor_allows(lnd_line_hist lh, lnd_rd_rec read, lnd_wr_rec cand, int index);
      foreach (lh.floors[fl]) begin
        lnd_floor floor;
        bit behind_all;
        floor = lh.floors[fl];
        if (!floor.strb[index] || !floor_before_read(floor, read)) continue;
        if (floor.src_count[index] == 0) continue;
        behind_all = 1'b1;
        for (int unsigned src = 0; src < floor.src_count[index]; src++) begin
          int unsigned id;
          lnd_wr_rec   source;
          id = floor.src_ids[floor.src_first[index]+src];
          if (id == 0) begin
            behind_all = 1'b0;
            break;
          end
          source = find_rec(lh, id);
          if (source == null || source == cand) begin
            behind_all = 1'b0;
            break;
          end
          if (cand == null) continue;
          if (!rec_before_rec(cand, source)) begin
            behind_all = 1'b0;
            break;
          end
        end
        if (behind_all) return 1'b0;
      end
      return 1'b1;
    endfunction

    function string legal_values(lnd_line_hist lh, lnd_rd_rec read, cycle_t now, int index);
      string text;
      text = "";
      if (init_legal(lh, read, index)) begin
        text = $sformatf("%s init=%02h", text, init_byte(read.line, index));
      end
      foreach (lh.recs[cand]) begin
        lnd_wr_rec rec;
        rec = lh.recs[cand];
        if (!source_legal(lh, read, now, rec, index)) continue;
        case (rec.kind)
          RecWrite: text = $sformatf("%s w%0d=%02h", text, rec.id, rec.data[index*8+:8]);
          RecDrop:
          text = $sformatf("%s drop%0d=%02h(+%0d)", text, rec.id, rec.data[index*8+:8],
                           rec.alt_data.size());
          default:
          text = $sformatf(
              "%s lost%0d=%02h/%02h",
              text,
              rec.id,
              rec.data[index*8+:8],
              rec.alt_data[0][index*8+:8]
          );
        endcase
      end
      return text;
    endfunction

    // Check the given bytes of a read against the legal values; returns 1 when all pass
    function bit read_check(int unsigned handle, line_strb_t strb, line_data_t data, cycle_t now);
      lnd_rd_rec read;
      lnd_line_hist lh;
      lnd_floor floor;
      bit ok;
      int bad;
      if (!reads.exists(handle)) begin
        fail($sformatf("read check for unknown handle %0d", handle));
        return 1'b0;
      end
      read = reads[handle];
      lh   = line_hist(read.line);
      note_time(now);
      checks++;
      ok = 1'b1;
      bad = 0;
      floor = new();
      floor.read_id = read.id;
      floor.complete = now;
      floor.stream = read.stream;
      floor.seq = read.seq;
      floor.strb = strb;
      floor.data = data;
      search_strb = strb;
      for (int index = 0; index < LineBytes; index++) begin
        logic [7:0] value;
        lnd_byte_sources sources;
        floor.src_first[index] = 0;
        floor.src_count[index] = 0;
        search_bytes[index] = null;
        if (!strb[index]) continue;
        value = data[index*8+:8];
        bytes_checked++;
        sources = collect_sources(lh, read, now, index, value);
        search_bytes[index] = sources;
        if (sources.recs.size() == 0) begin
          ok = 1'b0;
          if (bad < 4) begin
            fail($sformatf(
                 "line %h byte %0d read %0d (issued %0d, stream %0d) returned %02h at %0d, legal:%s",
                 read.line,
                 index,
                 read.id,
                 read.issue,
                 read.stream,
                 value,
                 now,
                 legal_values(
                     lh, read, now, index
                 )
                 ));
          end
          bad++;
        end
      end
      search_used_pending = '0;
      if (ok) ok = atomic_check(read, data, now);

      // Keep every recorded source for the floor, and a pending drop where a choice needs it
      for (int index = 0; index < LineBytes; index++) begin
        if (!strb[index]) continue;
        floor.src_first[index] = floor.src_ids.size();
        foreach (search_bytes[index].recs[cand]) begin
          lnd_wr_rec rec;
          rec = search_bytes[index].recs[cand];
          if (search_bytes[index].pending[cand] && !search_used_pending[index]) continue;
          floor.src_ids.push_back(rec == null ? 0 : rec.id);
          floor.src_count[index]++;
        end
      end
      read.checked |= strb;
      for (int index = 0; index < LineBytes; index++) begin
        if (strb[index]) read.returned[index*8+:8] = data[index*8+:8];
      end
      lh.floors.push_back(floor);
      while (lh.floors.size() > floor_limit) void'(lh.floors.pop_front());
      return ok;
    endfunction

    // Sources with the value that are legal for this read, then drops with a write-back pending
    function lnd_byte_sources collect_sources(lnd_line_hist lh, lnd_rd_rec read, cycle_t now,
                                              int index, logic [7:0] value);
      lnd_byte_sources sources;
      sources = new();
      sources.has_real = 1'b0;
      if (init_byte(
              read.line, index
          ) === value && init_legal(
              lh, read, index
          ) && floor_allows(
              lh, read, null, index
          )) begin
        sources.recs.push_back(null);
        sources.pending.push_back(1'b0);
        sources.has_real = 1'b1;
      end
      foreach (lh.recs[cand]) begin
        lnd_wr_rec rec;
        rec = lh.recs[cand];
        if (!rec.has_value(index, value)) continue;
        if (!source_legal(lh, read, now, rec, index)) continue;
        if (!floor_allows(lh, read, rec, index)) continue;
        sources.recs.push_back(rec);
        sources.pending.push_back(1'b0);
        sources.has_real = 1'b1;
      end
      foreach (lh.recs[cand]) begin
        lnd_wr_rec rec;
        bit known;
        rec = lh.recs[cand];
        if (rec.kind != RecDrop || !source_legal(lh, read, now, rec, index)) continue;
        if (!floor_allows(lh, read, rec, index)) continue;
        known = 1'b0;
        foreach (sources.recs[seen]) if (sources.recs[seen] == rec) known = 1'b1;
        if (known) continue;
        sources.recs.push_back(rec);
        sources.pending.push_back(1'b1);
      end
      return sources;
    endfunction

    // Whether a byte may take a source while the writes in the active set are seen
    function bit source_fits(int index, lnd_wr_rec source, bit pending);
      if (search_exclude_after != null && source != null && source != search_exclude_after &&
          rec_before_rec(
              search_exclude_after, source
          )) begin
        return 1'b0;
      end
      if (source != null && source.kind == RecWrite && !pending) begin
        bit active;
        active = 1'b0;
        foreach (search_writes[slot]) begin
          if (search_writes[slot] == source) active = search_active[slot];
        end
        if (!active) return 1'b0;
      end
      foreach (search_writes[slot]) begin
        lnd_wr_rec seen;
        if (!search_active[slot]) continue;
        seen = search_writes[slot];
        if (!seen.covers(index)) continue;
        if (source == seen && !pending) continue;
        if (source == null || rec_before_rec(source, seen)) return 1'b0;
      end
      return 1'b1;
    endfunction

    // Best source of a byte for the active set: 0 none, 1 a recorded value, 2 a pending write-back
    function int byte_fit(int index, bit use_pending);
      lnd_byte_sources sources;
      int fit;
      sources = search_bytes[index];
      fit = 0;
      foreach (sources.recs[cand]) begin
        if (sources.pending[cand] && !use_pending) continue;
        if (!source_fits(index, sources.recs[cand], sources.pending[cand])) continue;
        if (!sources.pending[cand]) return 1;
        fit = 2;
      end
      return fit;
    endfunction

    // Whether a source may still be chosen for a byte: not a write ruled out, and not older than
    // a write that is seen for sure or than the extra write
    function bit source_possible(int index, lnd_wr_rec source, bit pending, bit use_pending,
                                 lnd_wr_rec extra);
      if (pending && !use_pending) return 1'b0;
      foreach (search_writes[slot]) begin
        lnd_wr_rec seen;
        seen = search_writes[slot];
        if (!pending && source == seen && search_fixed[slot] < 0) return 1'b0;
        if (search_fixed[slot] <= 0 && seen != extra) continue;
        if (!seen.covers(index) || (source == seen && !pending)) continue;
        if (source == null || rec_before_rec(source, seen)) return 1'b0;
      end
      return 1'b1;
    endfunction

    // Settle the writes that every or no consistent choice sees; returns 0 when none exists
    function bit settle_writes(bit use_pending);
      bit changed;
      changed = 1'b1;
      while (changed) begin
        changed = 1'b0;
        foreach (search_writes[slot]) begin
          lnd_wr_rec write;
          bit harmless;
          if (search_fixed[slot] != 0) continue;
          write = search_writes[slot];
          harmless = 1'b1;
          for (int index = 0; index < LineBytes; index++) begin
            bit any;
            if (!search_strb[index] || !write.covers(index)) continue;
            any = 1'b0;
            foreach (search_bytes[index].recs[cand]) begin
              lnd_wr_rec source;
              bit pending;
              source  = search_bytes[index].recs[cand];
              pending = search_bytes[index].pending[cand];
              if (!source_possible(index, source, pending, use_pending, null)) continue;
              if ((source != write || pending) && (source == null || rec_before_rec(
                      source, write
                  ))) begin
                harmless = 1'b0;
              end else begin
                any = 1'b1;
              end
            end

            // Rule out a write that would leave this byte without a source
            if (!any) begin
              search_fixed[slot] = -1;
              changed = 1'b1;
              break;
            end
          end

          // See a write that leaves every choice open, which never hurts
          if (search_fixed[slot] == 0 && harmless) begin
            search_fixed[slot] = 1;
            changed = 1'b1;
          end
        end

        // Force the single write left to a byte
        for (int index = 0; index < LineBytes; index++) begin
          int writes_left;
          int last_slot;
          bit other_left;
          if (!search_strb[index]) continue;
          writes_left = 0;
          last_slot   = -1;
          other_left  = 1'b0;
          foreach (search_bytes[index].recs[cand]) begin
            lnd_wr_rec source;
            bit pending;
            source  = search_bytes[index].recs[cand];
            pending = search_bytes[index].pending[cand];
            if (!source_possible(index, source, pending, use_pending, null)) continue;
            if (source != null && source.kind == RecWrite && !pending) begin
              foreach (search_writes[slot]) begin
                if (search_writes[slot] == source) begin
                  if (search_fixed[slot] > 0) other_left = 1'b1;
                  else if (last_slot != slot) begin
                    writes_left++;
                    last_slot = slot;
                  end
                end
              end
            end else begin
              other_left = 1'b1;
            end
          end
          if (!other_left && writes_left == 0) return 1'b0;
          if (!other_left && writes_left == 1) begin
            search_fixed[last_slot] = 1;
            changed = 1'b1;
          end
        end
      end
      return 1'b1;
    endfunction

    // Search the sets of writes a read may have seen whole; returns 1 when one explains every
    // byte, and leaves in search_choices the smallest sets of bytes that need a pending write-back
    function bit find_consistent(bit use_pending, output bit undecided);
      int choice[$];
      int level;
      int count;
      line_strb_t always_pending;
      int unsigned nodes;
      bit found;
      undecided = 1'b0;
      count = search_writes.size();

      // Order bytes by the last write they depend on
      always_pending = '0;
      search_choices.delete();
      for (int index = 0; index < LineBytes; index++) begin
        search_ready[index] = -1;
        if (!search_strb[index]) continue;
        always_pending[index] = !search_bytes[index].has_real;
        foreach (search_writes[slot]) begin
          bit related;
          related = search_writes[slot].covers(index);
          foreach (search_bytes[index].recs[cand]) begin
            if (search_bytes[index].recs[cand] == search_writes[slot]) related = 1'b1;
          end
          if (related) search_ready[index] = slot;
        end
      end

      // Settle the writes that need no branch
      search_fixed.delete();
      for (int slot = 0; slot < count; slot++) begin
        search_fixed.push_back(slot < search_preset.size() ? search_preset[slot] : 0);
      end
      if (!settle_writes(use_pending)) return 1'b0;

      // Check the bytes that depend on no write
      search_active.delete();
      for (int slot = 0; slot < count; slot++) search_active.push_back(1'b0);
      for (int index = 0; index < LineBytes; index++) begin
        if (search_strb[index] && search_ready[index] < 0 && byte_fit(
                index, use_pending
            ) == 0) begin
          return 1'b0;
        end
      end

      // Try each write seen or not, and check a byte once its writes are set
      found = 1'b0;
      nodes = 0;
      for (int slot = 0; slot <= count; slot++) choice.push_back(0);
      level = 0;
      while (level >= 0) begin
        bit fits;
        if (level == count) begin
          line_strb_t pending;
          bit covered;
          line_strb_t kept[$];
          pending = '0;
          for (int index = 0; index < LineBytes; index++) begin
            if (search_strb[index] && byte_fit(index, use_pending) == 2) pending[index] = 1'b1;
          end

          // Keep only the smallest sets, since a set that is brought settles its supersets too
          found   = 1'b1;
          covered = 1'b0;
          foreach (search_choices[choice]) begin
            if ((search_choices[choice] & ~pending) == '0) covered = 1'b1;
          end
          if (!covered) begin
            foreach (search_choices[choice]) begin
              if ((pending & ~search_choices[choice]) != '0) kept.push_back(search_choices[choice]);
            end
            if (kept.size() < choices_limit) kept.push_back(pending);
            search_choices = kept;
          end
          if (!use_pending || pending == always_pending) return 1'b1;
          level--;
          continue;
        end
        if (choice[level] == 0 && search_fixed[level] < 0) choice[level] = 1;
        if (choice[level] == 1 && search_fixed[level] > 0) choice[level] = 2;
        if (choice[level] == 2) begin
          search_active[level] = 1'b0;
          level--;
          continue;
        end
        search_active[level] = choice[level] == 0;
        choice[level]++;
        nodes++;
        if (nodes > choice_budget) begin
          undecided = !found;
          return found;
        end
        fits = 1'b1;
        for (int index = 0; index < LineBytes && fits; index++) begin
          if (search_strb[index] && search_ready[index] == level && byte_fit(
                  index, use_pending
              ) == 0) begin
            fits = 1'b0;
          end
        end
        if (fits) begin
          level++;
          choice[level] = 0;
        end
      end
      return found;
    endfunction

    // A read sees all or none of the bytes of one write line request. It is torn only when no
    // choice of one source per byte explains it, first without and then with pending write-backs.
    function bit atomic_check(lnd_rd_rec read, line_data_t data, cycle_t now);
      bit undecided;
      lnd_obligation obligation;

      // Collect the writes some byte may come from
      search_writes.delete();
      for (int index = 0; index < LineBytes; index++) begin
        if (!search_strb[index]) continue;
        foreach (search_bytes[index].recs[cand]) begin
          lnd_wr_rec rec;
          bit known;
          rec = search_bytes[index].recs[cand];
          if (rec == null || rec.kind != RecWrite || search_bytes[index].pending[cand]) continue;
          known = 1'b0;
          foreach (search_writes[slot]) if (search_writes[slot] == rec) known = 1'b1;
          if (!known) search_writes.push_back(rec);
        end
      end

      if (find_consistent(1'b0, undecided)) return 1'b1;
      if (find_consistent(1'b1, undecided)) begin
        foreach (search_choices[choice]) search_used_pending |= search_choices[choice];
        if (search_choices.size() > 0 && search_choices[0] != '0) begin
          obligation = new();
          obligation.read_id = read.id;
          obligation.line = read.line;
          obligation.created = now;
          obligation.choices = search_choices;
          obligation.data = data;
          obligations.push_back(obligation);
        end
        return 1'b1;
      end
      fail($sformatf(
           "line %h read %0d (issued %0d) at %0d is torn: %s%s",
           read.line,
           read.id,
           read.issue,
           now,
           undecided ? "too many source choices to decide; " : "no single source per byte explains it;",
           describe_sources(
               data
           )
           ));
      return 1'b0;
    endfunction

    // Sources of the bytes that may come from a write, for a failure message
    function string describe_sources(line_data_t data);
      string text;
      int shown;
      text  = "";
      shown = 0;
      for (int index = 0; index < LineBytes && shown < 6; index++) begin
        bit listed;
        if (!search_strb[index]) continue;
        listed = 1'b0;
        foreach (search_writes[slot]) begin
          if (search_writes[slot].covers(index)) listed = 1'b1;
        end
        if (!listed) continue;
        text = $sformatf("%s byte %0d (%02h):", text, index, data[index*8+:8]);
        foreach (search_bytes[index].recs[cand]) begin
          lnd_wr_rec rec;
          rec = search_bytes[index].recs[cand];
          if (search_bytes[index].pending[cand]) text = $sformatf("%s pending%0d", text, rec.id);
          else if (rec == null) text = $sformatf("%s init", text);
          else if (rec.kind == RecWrite) text = $sformatf("%s w%0d", text, rec.id);
          else if (rec.kind == RecDrop) text = $sformatf("%s drop%0d", text, rec.id);
          else text = $sformatf("%s lost%0d", text, rec.id);
        end
        text = $sformatf("%s;", text);
        shown++;
      end
      return text;
    endfunction

    // Bytes of a read that came back with an error and were not checked
    function void read_skip(int unsigned handle, line_strb_t strb);
      for (int index = 0; index < LineBytes; index++) if (strb[index]) bytes_skipped++;
    endfunction

    // Whether a consume-once read's bytes fit a line order with the write before it (seen) or
    // after it (the write, everything after it and every byte it gave unseen)
    function bit drop_order_fits(lnd_rd_rec read, cycle_t now, lnd_wr_rec write, bit seen_first);
      lnd_line_hist lh;
      bit found;
      bit undecided;
      int slot;
      int unsigned saved_budget;
      lh = line_hist(read.line);
      search_strb = read.checked;
      for (int index = 0; index < LineBytes; index++) begin
        search_bytes[index] = null;
        if (search_strb[index]) begin
          search_bytes[index] = collect_sources(lh, read, now, index, read.returned[index*8+:8]);
        end
      end

      // Collect the writes some byte may come from, and the write itself
      search_writes.delete();
      for (int index = 0; index < LineBytes; index++) begin
        if (!search_strb[index]) continue;
        foreach (search_bytes[index].recs[cand]) begin
          lnd_wr_rec rec;
          bit known;
          rec = search_bytes[index].recs[cand];
          if (rec == null || rec.kind != RecWrite || search_bytes[index].pending[cand]) continue;
          known = 1'b0;
          foreach (search_writes[other]) if (search_writes[other] == rec) known = 1'b1;
          if (!known) search_writes.push_back(rec);
        end
      end
      slot = -1;
      foreach (search_writes[other]) if (search_writes[other] == write) slot = other;
      if (slot < 0) begin
        slot = search_writes.size();
        search_writes.push_back(write);
      end

      // Preset the write, and for the order after it, every write it precedes
      search_preset.delete();
      foreach (search_writes[other]) begin
        if (other == slot) search_preset.push_back(seen_first ? 1 : -1);
        else if (!seen_first && rec_before_rec(write, search_writes[other]))
          search_preset.push_back(-1);
        else search_preset.push_back(0);
      end
      search_exclude_after = seen_first ? null : write;
      saved_budget = choice_budget;
      choice_budget = drop_budget;
      found = find_consistent(1'b0, undecided);
      if (!found && !undecided) found = find_consistent(1'b1, undecided);
      choice_budget = saved_budget;
      search_preset.delete();
      search_exclude_after = null;
      return found || undecided;
    endfunction

    // A consume-once read fixes where each write that overlapped it falls: one it saw whole
    // precedes the drop and is dropped with it, one it cannot have seen follows the drop and stays
    function void order_around_drop(lnd_rd_rec read, cycle_t now);
      lnd_line_hist lh;
      lnd_wr_rec overlapping[$];
      if (read.checked == '0) return;
      lh = line_hist(read.line);
      foreach (lh.recs[index]) begin
        lnd_wr_rec rec;
        rec = lh.recs[index];
        if (rec.kind != RecWrite || (rec.done && rec.error)) continue;
        if (rec_before_read(rec, read) || read_before_rec(read, now, rec)) continue;
        if ((rec.strb & read.checked) == '0) continue;
        overlapping.push_back(rec);
      end
      // Leave the order open when too many writes overlap, because each one costs four searches
      if (overlapping.size() > drop_max_overlap) begin
        drop_orders_open += overlapping.size();
        return;
      end
      foreach (overlapping[index]) begin
        bit can_before;
        bit can_after;
        can_before = drop_order_fits(read, now, overlapping[index], 1'b1);
        can_after  = drop_order_fits(read, now, overlapping[index], 1'b0);
        if (can_before && !can_after) begin
          overlapping[index].precedes.push_back(read.drop);
          drop_orders_before++;
        end else if (can_after && !can_before) begin
          read.drop.precedes.push_back(overlapping[index]);
          drop_orders_after++;
        end else begin
          drop_orders_open++;
        end
      end
    endfunction

    // End of a read; a consume-once read drops its line here
    function void read_complete(int unsigned handle, cycle_t now);
      lnd_rd_rec read;
      if (!reads.exists(handle)) begin
        fail($sformatf("read completion for unknown handle %0d", handle));
        return;
      end
      read = reads[handle];
      if (read.drop != null) begin
        order_around_drop(read, now);
        read.drop.done = 1'b1;
        read.drop.complete = now;
      end
      reads.delete(handle);
      note_time(now);
      prune(read.line);
    endfunction

    // Expected value of a byte once nothing is in flight on its line; 0 when not unique
    function bit settled_byte(line_addr_t line, int index, output logic [7:0] value);
      lnd_rd_rec probe;
      lnd_line_hist lh;
      int count;
      bit uncertain;
      probe = new();
      probe.line = line;
      probe.issue = latest + 1;
      probe.stream = -1;
      lh = line_hist(line);
      count = 0;
      uncertain = 1'b0;
      value = '0;
      if (init_legal(lh, probe, index)) begin
        value = init_byte(line, index);
        count++;
      end
      foreach (lh.recs[cand]) begin
        lnd_wr_rec rec;
        rec = lh.recs[cand];
        if (!source_legal(lh, probe, latest + 1, rec, index)) continue;
        if (rec.kind == RecLost || rec.alt_data.size() > 0) uncertain = 1'b1;
        if (count == 0 || rec.data[index*8+:8] !== value) begin
          value = rec.data[index*8+:8];
          count++;
        end
      end
      return !uncertain && count == 1;
    endfunction

    // Expected line once nothing is in flight; known marks the bytes with one legal value
    function void settled_line(line_addr_t line, output line_data_t data, output line_strb_t known);
      for (int index = 0; index < LineBytes; index++) begin
        logic [7:0] value;
        known[index] = settled_byte(line, index, value);
        data[index*8+:8] = value;
      end
    endfunction

    // Drop records that no open or future read can return
    function void prune(line_addr_t line);
      lnd_line_hist lh;
      cycle_t horizon;
      lnd_wr_rec kept[$];
      if (!hist.exists(line)) return;
      lh = hist[line];
      if (lh.recs.size() < 2) return;
      horizon = latest > prune_slack ? latest - prune_slack : 0;
      foreach (reads[id]) if (reads[id].issue < horizon) horizon = reads[id].issue;
      foreach (lh.recs[cand]) begin
        lnd_wr_rec rec;
        rec = lh.recs[cand];
        if (!rec.done || rec.alive == '0) continue;
        foreach (lh.recs[other]) begin
          lnd_wr_rec later;
          later = lh.recs[other];
          if (later == rec || !later.done || later.error || later.complete >= horizon) continue;
          if (rec_before_rec(rec, later)) rec.alive &= ~later.strb;
        end
      end
      foreach (lh.recs[cand]) begin
        if (!lh.recs[cand].done || lh.recs[cand].alive != '0) kept.push_back(lh.recs[cand]);
      end
      lh.recs = kept;
      if (lh.recs.size() > history_limit && lh.recs.size() % 16 == 0) begin
        $display("NOTE %s: line %h keeps %0d history records", name, line, lh.recs.size());
      end
    endfunction

    // Configuration epochs

    // Masks in force from reset (epoch 0)
    function void reset_masks(part_masks_t masks);
      epoch_masks.delete();
      epoch_start.delete();
      epoch_masks.push_back(masks);
      epoch_start.push_back(0);
    endfunction

    // A commit in cycle commit_cycle: handshakes from the next cycle on use the new masks
    function int unsigned commit_masks(part_masks_t masks, cycle_t commit_cycle);
      epoch_masks.push_back(masks);
      epoch_start.push_back(commit_cycle + 1);
      return epoch_masks.size() - 1;
    endfunction

    function int unsigned epoch_at(cycle_t handshake);
      int unsigned epoch;
      epoch = 0;
      foreach (epoch_start[index]) if (epoch_start[index] <= handshake) epoch = index;
      return epoch;
    endfunction

    function way_mask_t mask_at(part_id_t part, cycle_t handshake);
      return epoch_masks[epoch_at(handshake)][part];
    endfunction

    // A transaction's address handshake: it snapshots the epoch in force
    function void txn_begin(longint key, part_id_t part, cycle_t handshake);
      lnd_txn_epoch txn;
      txn = new();
      txn.part = part;
      txn.epoch = epoch_at(handshake);
      txn.mask = epoch_masks[txn.epoch][part];
      txn.seen_mask = 1'b0;
      txns[key] = txn;
    endfunction

    // A mask seen on one of the transaction's line requests
    function void txn_mask(longint key, way_mask_t mask, string where = "");
      lnd_txn_epoch txn;
      if (!txns.exists(key)) begin
        fail($sformatf("mask probe for unknown transaction %0h %s", key, where));
        return;
      end
      txn = txns[key];
      if (mask != txn.mask) begin
        fail($sformatf(
             "transaction %0h %s carries mask %h, its epoch %0d gives %h",
             key,
             where,
             mask,
             txn.epoch,
             txn.mask
             ));
      end
      if (txn.seen_mask && mask != txn.first_mask) begin
        fail($sformatf("transaction %0h %s saw masks %h and %h", key, where, txn.first_mask, mask));
      end
      if (!txn.seen_mask) begin
        txn.seen_mask  = 1'b1;
        txn.first_mask = mask;
      end
    endfunction

    function void txn_end(longint key);
      if (txns.exists(key)) txns.delete(key);
    endfunction

    // An allocation chose a victim way for a request carrying this mask
    function void check_alloc(way_mask_t mask, way_idx_t way, string where = "");
      checks++;
      if (mask == '0) fail($sformatf("allocation with an empty mask %s", where));
      else if (!mask[way]) fail($sformatf("victim way %0d outside mask %h %s", way, mask, where));
    endfunction

    function void check_alloc_txn(longint key, way_idx_t way, string where = "");
      if (!txns.exists(key)) begin
        fail($sformatf("allocation probe for unknown transaction %0h %s", key, where));
        return;
      end
      check_alloc(txns[key].mask, way, where);
    endfunction

    // Open operations, for end-of-test checks
    function int unsigned open_reads();
      return reads.num();
    endfunction

    function int unsigned open_writes();
      return writes.num();
    endfunction
  endclass

endpackage
/* verilator lint_on DECLFILENAME */
