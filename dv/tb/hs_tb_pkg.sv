// Testbench transactions, AXI burst arithmetic, memory store and data scoreboard
package hs_tb_pkg;
  import hs_pkg::*;

  typedef bit [LINE_BYTES*8-1:0] line_data_t;
  typedef bit [LINE_BYTES-1:0] line_strb_t;
  typedef bit [DATA_W-1:0] beat_data_t;
  typedef bit [BEAT_BYTES-1:0] beat_strb_t;
  typedef bit [S_ID_W-1:0] sid_t;

  // Protocol assertion failures, counted into the test verdict
  int unsigned protocol_errors;

  localparam bit [1:0] BURST_FIXED = 2'd0;
  localparam bit [1:0] BURST_INCR = 2'd1;
  localparam bit [1:0] BURST_WRAP = 2'd2;

  // Initial memory contents, a function of the line address
  function automatic line_data_t init_line(hs_line_t line);
    line_data_t data;
    bit [31:0] seed = 32'(line) ^ (32'(line >> 32) * 32'h2545_f491);
    for (int w = 0; w < LINE_BYTES / 4; w++) begin
      seed = seed * 32'h0019_660d + 32'h3c6e_f35f + 32'(w);
      data[w*32+:32] = seed ^ 32'(line);
    end
    return data;
  endfunction

  function automatic hs_line_t line_of_addr(hs_addr_t addr);
    return addr[ADDR_W-1:OFFSET_W];
  endfunction

  // Address of beat i of a burst
  function automatic hs_addr_t beat_addr(hs_addr_t addr, int len, int size, bit [1:0] burst, int i);
    hs_addr_t bytes = hs_addr_t'(1) << size;
    hs_addr_t aligned = (addr >> size) << size;
    hs_addr_t total = bytes * hs_addr_t'(len + 1);
    hs_addr_t boundary;
    hs_addr_t a;
    if (burst == BURST_FIXED || i == 0) return addr;
    if (burst == BURST_INCR) return aligned + hs_addr_t'(i) * bytes;
    boundary = (addr / total) * total;
    a = addr + hs_addr_t'(i) * bytes;
    if (a >= boundary + total) a -= total;
    return a;
  endfunction

  // Byte lanes of beat i
  function automatic beat_strb_t beat_lanes(hs_addr_t addr, int len, int size, bit [1:0] burst,
                                            int i);
    hs_addr_t a = beat_addr(addr, len, size, burst, i);
    int lower = a % BEAT_BYTES;
    int upper = ((a >> size) << size) % BEAT_BYTES + (1 << size) - 1;
    beat_strb_t lanes = '0;
    for (int j = lower; j <= upper; j++) lanes[j] = 1;
    return lanes;
  endfunction

  // One AXI transaction of the requester
  class hs_txn;
    bit                              is_write;
    sid_t                            id;
    hs_addr_t                        addr;
    int                              len;
    int                              size;
    bit         [               1:0] burst;
    bit         [      S_USER_W-1:0] user;
    bit         [               5:0] atop;
    beat_data_t                      wdata        [$];
    beat_strb_t                      wstrb        [$];

    // Derived at creation
    bit                              legal;
    hs_line_t                        line;
    line_data_t                      line_data;
    line_strb_t                      line_strb;
    bit                              full_line;
    bit                              no_bytes;

    // Scoreboard state
    bit                              committed;
    bit                              expect_error;
    bit         [BEATS_PER_LINE-1:0] error_half;
    bit                              unknown;
    line_data_t                      snapshot;
    int                              beats_seen;
    int                              number;

    // Cycle stamps
    longint                          t_create;
    longint                          t_addr;
    longint                          t_first;
    longint                          t_last;

    function void prepare();
      hs_addr_t last_byte;
      line  = line_of_addr(addr);
      legal = (atop == 0) && (burst != 2'd3) && (size <= 5);
      if (burst == BURST_FIXED && len != 0) legal = 0;
      if (burst == BURST_WRAP) begin
        if (!(len == 1 || len == 3 || len == 7 || len == 15)) legal = 0;
        if ((addr % (hs_addr_t'(1) << size)) != 0) legal = 0;
      end
      for (int i = 0; i <= len; i++) begin
        last_byte = ((beat_addr(addr, len, size, burst, i) >> size) << size) + (1 << size) - 1;
        if (line_of_addr(
                beat_addr(addr, len, size, burst, i)
            ) != line || line_of_addr(
                last_byte
            ) != line)
          legal = 0;
      end
      line_data = '0;
      line_strb = '0;
      if (is_write)
        for (int i = 0; i <= len && i < wdata.size(); i++) begin
          hs_addr_t a = beat_addr(addr, len, size, burst, i);
          beat_strb_t lanes = beat_lanes(addr, len, size, burst, i);
          int base = a[OFFSET_W-1] * BEAT_BYTES;
          for (int j = 0; j < BEAT_BYTES; j++)
          if (lanes[j] && wstrb[i][j]) begin
            line_strb[base+j] = 1;
            line_data[(base+j)*8+:8] = wdata[i][j*8+:8];
          end
        end
      full_line = line_strb == '1;
      // A write with every strobe low changes nothing and is answered
      // without entering the tag pipeline.
      if (is_write && line_strb == '0) no_bytes = 1;
    endfunction

    function string describe();
      return $sformatf(
          "%s id %h addr %h len %0d size %0d burst %0d",
          is_write ? "write" : "read",
          id,
          addr,
          len,
          size,
          burst
      );
    endfunction
  endclass

  // Memory behind the manager port, shared by the memory model and scoreboard
  class hs_mem_store;
    line_data_t lines[hs_line_t];

    function line_data_t read(hs_line_t line);
      if (lines.exists(line)) return lines[line];
      return init_line(line);
    endfunction

    function void write(hs_line_t line, line_data_t data, line_strb_t strb);
      line_data_t old = read(line);
      for (int j = 0; j < LINE_BYTES; j++) if (strb[j]) old[j*8+:8] = data[j*8+:8];
      lines[line] = old;
    endfunction
  endclass

  // Expected writeback at the manager port
  typedef struct {
    line_data_t data;
    line_strb_t strb;
    bit         poisoned;
  } hs_wb_t;

  // Data scoreboard. The image is the architectural memory, updated at each
  // write's commit; reads take a snapshot of it at their commit.
  class hs_scoreboard;
    hs_mem_store                      mem;
    line_data_t                       image              [hs_line_t];
    bit                               unknown            [hs_line_t];
    hs_txn                            read_line_q        [hs_line_t]               [$];
    hs_txn                            write_line_q       [hs_line_t]               [$];
    hs_txn                            read_id_q          [    sid_t]               [$];
    hs_txn                            write_id_q         [    sid_t]               [$];
    hs_txn                            held_write[int];
    hs_txn                            fetch_owner[int];
    hs_line_t                         fetch_line[int];
    hs_wb_t                           wb_q               [hs_line_t]               [$];

    // Line halves of a cached copy that hold an uncorrectable data error
    bit          [BEATS_PER_LINE-1:0] poison             [hs_line_t];

    // Lines left clean by a clean whose writeback was poisoned: the cache
    // holds newer data than memory will
    bit                               stale              [hs_line_t];

    // Writebacks of each line expected since reset, and B responses that
    // memory has given for the line, for the completion rule of maintenance
    int unsigned                      wb_pushed          [hs_line_t];
    int unsigned                      wb_answered        [hs_line_t];
    int unsigned                      wb_written         [hs_line_t];
    bit                               wb_poisoned        [hs_line_t][int unsigned];
    int unsigned                      wb_failed_number   [hs_line_t]               [$];
    longint                           wb_failed_cycle    [hs_line_t]               [$];

    int unsigned                      errors;
    int unsigned                      max_reports                                       = 20;
    int unsigned                      reads_done;
    longint                           read_done_cycle;
    int unsigned                      writes_done;
    int unsigned                      beats_checked;
    int unsigned                      writebacks_checked;

    function new(hs_mem_store store);
      mem = store;
    endfunction

    function void fail(string what);
      errors++;
      if (errors <= max_reports) $error("scoreboard: %s", what);
    endfunction

    // After a reset: dirty data in the cache is lost, memory is the image
    function void reset();
      image.delete();
      read_line_q.delete();
      write_line_q.delete();
      read_id_q.delete();
      write_id_q.delete();
      held_write.delete();
      fetch_owner.delete();
      fetch_line.delete();
      wb_q.delete();
      poison.delete();
      wb_pushed.delete();
      wb_answered.delete();
      wb_written.delete();
      stale.delete();
      wb_failed_number.delete();
      wb_failed_cycle.delete();
      wb_poisoned.delete();
    endfunction

    function line_data_t get_image(hs_line_t line);
      if (image.exists(line)) return image[line];
      return mem.read(line);
    endfunction

    // Bytes written since the last clear, for the guarantees of a flush
    line_strb_t touched[hs_line_t];

    function void apply(hs_txn t);
      line_data_t data = get_image(t.line);
      for (int j = 0; j < LINE_BYTES; j++) if (t.line_strb[j]) data[j*8+:8] = t.line_data[j*8+:8];
      image[t.line]   = data;
      touched[t.line] = (touched.exists(t.line) ? touched[t.line] : '0) | t.line_strb;
    endfunction

    // Address handshakes, in arrival order
    function void read_accepted(hs_txn t);
      read_id_q[t.id].push_back(t);
      if (t.legal) read_line_q[t.line].push_back(t);
    endfunction

    bit verbose;

    function void write_accepted(hs_txn t);
      if (verbose)
        $display("%0d AW %s line %h strobes %h", t.t_addr, t.describe(), t.line, t.line_strb);
      write_id_q[t.id].push_back(t);
      if (t.legal && !t.no_bytes) write_line_q[t.line].push_back(t);
    endfunction

    function void push_writeback(hs_line_t line, line_data_t data, line_strb_t strb,
                                 bit poisoned = 0);
      hs_wb_t wb;
      wb.data     = data;
      wb.strb     = strb;
      wb.poisoned = poisoned;
      wb_q[line].push_back(wb);
      wb_pushed[line] = writebacks_expected(line) + 1;
      if (poisoned) wb_poisoned[line][wb_pushed[line]] = 1;
    endfunction

    function int unsigned writebacks_expected(hs_line_t line);
      return wb_pushed.exists(line) ? wb_pushed[line] : 0;
    endfunction

    function int unsigned writebacks_written(hs_line_t line);
      return wb_written.exists(line) ? wb_written[line] : 0;
    endfunction

    function int unsigned writebacks_answered(hs_line_t line);
      return wb_answered.exists(line) ? wb_answered[line] : 0;
    endfunction

    // B response at the memory model. The number and cycle of each error
    // response, and of each poisoned writeback, are kept for the ERROR rule
    // of maintenance.
    function void mem_b(hs_line_t line, hs_resp_e resp, longint cycle);
      bit poisoned;
      wb_answered[line] = writebacks_answered(line) + 1;
      poisoned = wb_poisoned.exists(line) && wb_poisoned[line].exists(wb_answered[line]);
      if (resp == RESP_SLVERR || resp == RESP_DECERR || poisoned) begin
        wb_failed_number[line].push_back(wb_answered[line]);
        wb_failed_cycle[line].push_back(cycle);
      end
    endfunction

    // Maintenance commit, with the line's state before it as the reference
    // model holds it. A clean of a dirty line writes it back and keeps the
    // data; an invalidate drops dirty data, so the line falls back to what
    // memory will hold. A poisoned line is written with no strobes, as a
    // victim is.
    function void maint(hs_maint_kind_e kind, bit valid, bit dirty, hs_line_t line);
      bit cleans = kind == MAINT_CLEAN || kind == MAINT_CINV;
      bit drops = kind == MAINT_INVAL || kind == MAINT_CINV;
      bit poisoned = poison.exists(line) && poison[line] != '0;
      if (!valid) return;
      if (dirty && cleans && poisoned) push_writeback(line, '0, '0, 1);
      else if (dirty && cleans) push_writeback(line, get_image(line), '1);
      if (dirty && poisoned && !drops) stale[line] = 1;
      if (drops && ((dirty && (poisoned || !cleans)) || stale.exists(line)))
        image[line] = memory_after_writebacks(line);
      if (drops) begin
        poison.delete(line);
        stale.delete(line);
      end
    endfunction

    // Memory contents of a line once every writeback still on its way is in
    function line_data_t memory_after_writebacks(hs_line_t line);
      line_data_t data = mem.read(line);
      if (wb_q.exists(line))
        foreach (wb_q[line][k])
        for (int j = 0; j < LINE_BYTES; j++)
        if (wb_q[line][k].strb[j]) data[j*8+:8] = wb_q[line][k].data[j*8+:8];
      return data;
    endfunction

    // A dirty victim whose readout meets a double-bit error is written with
    // no strobes, so the line falls back to what memory will hold.
    function void evict(hs_commit_t rec);
      if (rec.outcome != OUT_MISS || !rec.victim_valid) return;
      // A clean line whose newer data never reached memory is dropped
      if (stale.exists(rec.victim_line)) begin
        stale.delete(rec.victim_line);
        if (!rec.victim_dirty) begin
          poison.delete(rec.victim_line);
          image[rec.victim_line] = memory_after_writebacks(rec.victim_line);
          return;
        end
      end
      if (poison.exists(rec.victim_line) && poison[rec.victim_line] != '0) begin
        poison.delete(rec.victim_line);
        if (rec.victim_dirty) begin
          push_writeback(rec.victim_line, '0, '0, 1);
          image[rec.victim_line] = memory_after_writebacks(rec.victim_line);
        end
        return;
      end
      if (rec.victim_dirty) push_writeback(rec.victim_line, get_image(rec.victim_line), '1);
    endfunction

    // A line whose copy in the cache is lost falls back to memory's
    function void drop_line(hs_line_t line);
      image[line] = memory_after_writebacks(line);
      poison.delete(line);
    endfunction

    // Write hit on a line with poisoned halves: a half written with every
    // strobe replaces the row, a half written in part is refused.
    function void apply_hit(hs_txn t);
      bit [BEATS_PER_LINE-1:0] bad;
      hs_txn part;
      if (!poison.exists(t.line) || poison[t.line] == '0) begin
        apply(t);
        return;
      end
      bad            = poison[t.line];
      part           = new();
      part.line      = t.line;
      part.line_data = t.line_data;
      part.line_strb = t.line_strb;
      for (int h = 0; h < BEATS_PER_LINE; h++) begin
        line_strb_t half = line_strb_t'({BEAT_BYTES{1'b1}}) << (h * BEAT_BYTES);
        if (!bad[h] || (t.line_strb & half) == '0) continue;
        if ((t.line_strb & half) == half) bad[h] = 0;
        else begin
          part.line_strb &= ~half;
          t.expect_error = 1;
        end
      end
      poison[t.line] = bad;
      apply(part);
    endfunction

    // Commit record
    function void commit(hs_commit_t rec);
      hs_txn t;

      // Maintenance is applied through maint(), from the model's state
      if (rec.op == OP_MAINT) return;
      evict(rec);

      case (rec.op)
        OP_READ: begin
          if (rec.replay) return;
          if (!read_line_q.exists(rec.line) || read_line_q[rec.line].size() == 0) begin
            fail($sformatf("read commit of line %h with no read waiting", rec.line));
            return;
          end
          t           = read_line_q[rec.line].pop_front();
          t.committed = 1;
          t.snapshot  = get_image(rec.line);
          t.unknown   = unknown.exists(rec.line);
          check_offset(rec, t);
          if (rec.resp != RESP_OKAY) t.expect_error = 1;
          if (rec.outcome == OUT_HIT && poison.exists(rec.line)) t.error_half |= poison[rec.line];
          if (rec.outcome != OUT_HIT) begin
            fetch_owner[rec.mshr] = t;
            fetch_line[rec.mshr]  = rec.line;
            // The newest writeback of the line has not reached memory, so the
            // fill is forwarded from its WBB entry, which is poisoned.
            if (wb_q.exists(
                    rec.line
                ) && wb_q[rec.line].size() > 0 && wb_q[rec.line][$].poisoned &&
                    rec.resp == RESP_OKAY)
              t.error_half = '1;
          end
        end
        OP_WRITE: begin
          if (rec.replay) begin
            if (!held_write.exists(rec.mshr)) begin
              fail($sformatf(
                   "write replay of line %h from MSHR %0d with no write held", rec.line, rec.mshr));
              return;
            end
            t = held_write[rec.mshr];
            held_write.delete(rec.mshr);
            if (t.line != rec.line)
              fail($sformatf("write replay of line %h holds line %h", rec.line, t.line));
            apply(t);
            return;
          end
          if (!write_line_q.exists(rec.line) || write_line_q[rec.line].size() == 0) begin
            fail($sformatf("write commit of line %h with no write waiting", rec.line));
            return;
          end
          t           = write_line_q[rec.line].pop_front();
          t.committed = 1;
          check_offset(rec, t);
          if (rec.resp != RESP_OKAY) begin
            t.expect_error = 1;
            return;
          end
          case (rec.outcome)
            OUT_HIT: apply_hit(t);
            OUT_MISS: begin
              if (t.full_line) apply(t);
              else begin
                held_write[rec.mshr]  = t;
                fetch_owner[rec.mshr] = t;
                fetch_line[rec.mshr]  = rec.line;
              end
            end
            OUT_NOALLOC: begin
              apply(t);
              push_writeback(t.line, t.line_data, t.line_strb);
            end
            default: fail($sformatf("write to line %h bypassed", rec.line));
          endcase
        end
        OP_FILL_INVAL: begin
          if (held_write.exists(rec.mshr)) held_write.delete(rec.mshr);
        end
        default: ;
      endcase
    endfunction

    // The record carries the request's first byte for the offset feature
    function void check_offset(hs_commit_t rec, hs_txn t);
      if (rec.offset != t.addr[OFFSET_W-1:0])
        fail($sformatf("commit of %s has offset %0d", t.describe(), rec.offset));
    endfunction

    // The memory model injected an error into the fetch of an MSHR. A read
    // gets SLVERR on the beats that come from an errored fill beat, a write
    // gets it on B.
    function void fill_error(int mshr, hs_line_t line, bit [BEATS_PER_LINE-1:0] halves);
      if (!fetch_owner.exists(mshr) || fetch_line[mshr] != line) return;
      if (fetch_owner[mshr].is_write) fetch_owner[mshr].expect_error = 1;
      else fetch_owner[mshr].error_half |= halves;
    endfunction

    // R beat at the subordinate port
    function void read_beat(longint cycle, sid_t id, beat_data_t data, hs_resp_e resp, bit last);
      hs_txn t;
      hs_resp_e want;
      if (!read_id_q.exists(id) || read_id_q[id].size() == 0) begin
        fail($sformatf("R beat for id %h with no read outstanding", id));
        return;
      end
      t = read_id_q[id][0];
      if (t.beats_seen == 0) t.t_first = cycle;
      if (t.legal && !t.committed) fail($sformatf("R beat before commit: %s", t.describe()));
      want = (!t.legal || t.expect_error) ? RESP_SLVERR : RESP_OKAY;
      if (t.error_half[beat_addr(t.addr, t.len, t.size, t.burst, t.beats_seen) [OFFSET_W-1]])
        want = RESP_SLVERR;
      if (resp != want)
        fail($sformatf(
             "RRESP %s, expected %s: %s beat %0d",
             resp.name(),
             want.name(),
             t.describe(),
             t.beats_seen
             ));
      else if (want == RESP_OKAY && !t.unknown) begin
        hs_addr_t a = beat_addr(t.addr, t.len, t.size, t.burst, t.beats_seen);
        beat_strb_t lanes = beat_lanes(t.addr, t.len, t.size, t.burst, t.beats_seen);
        int base = a[OFFSET_W-1] * BEAT_BYTES;
        for (int j = 0; j < BEAT_BYTES; j++)
        if (lanes[j] && data[j*8+:8] != t.snapshot[(base+j)*8+:8]) begin
          fail($sformatf(
               "RDATA byte %0d is %h, expected %h: %s beat %0d",
               base + j,
               data[j*8+:8],
               t.snapshot[(base+j)*8+:8],
               t.describe(),
               t.beats_seen
               ));
          break;
        end
        beats_checked++;
      end
      if (last != (t.beats_seen == t.len))
        fail($sformatf("RLAST %0d at beat %0d: %s", last, t.beats_seen, t.describe()));
      t.beats_seen++;
      if (last || t.beats_seen > t.len) begin
        t.t_last = cycle;
        void'(read_id_q[id].pop_front());
        reads_done++;
        read_done_cycle = cycle;
      end
    endfunction

    // B response at the subordinate port
    function void write_resp(longint cycle, sid_t id, hs_resp_e resp);
      hs_txn t;
      hs_resp_e want;
      if (!write_id_q.exists(id) || write_id_q[id].size() == 0) begin
        fail($sformatf("B for id %h with no write outstanding", id));
        return;
      end
      t = write_id_q[id].pop_front();
      t.t_last = cycle;
      if (verbose) $display("%0d B %s resp %s", cycle, t.describe(), resp.name());
      if (t.legal && !t.no_bytes && !t.committed)
        fail($sformatf("B before commit: %s", t.describe()));
      want = (!t.legal || t.expect_error) ? RESP_SLVERR : RESP_OKAY;
      if (resp != want)
        fail($sformatf("BRESP %s, expected %s: %s", resp.name(), want.name(), t.describe()));
      writes_done++;
    endfunction

    // Write burst complete at the memory model
    function void mem_write(hs_line_t line, line_data_t data, line_strb_t strb);
      hs_wb_t wb;
      if (!wb_q.exists(line) || wb_q[line].size() == 0) begin
        fail($sformatf("writeback of line %h that no commit produced", line));
        return;
      end
      wb = wb_q[line].pop_front();
      writebacks_checked++;
      wb_written[line] = writebacks_written(line) + 1;
      if (strb != wb.strb)
        fail($sformatf("writeback of line %h strobes %h, expected %h", line, strb, wb.strb));
      // Data is not checked once a refused writeback has made the line unknown
      for (int j = 0; j < LINE_BYTES && !unknown.exists(line); j++)
      if (strb[j] && wb.strb[j] && data[j*8+:8] != wb.data[j*8+:8]) begin
        fail($sformatf(
             "writeback of line %h byte %0d is %h, expected %h",
             line,
             j,
             data[j*8+:8],
             wb.data[j*8+:8]
             ));
        break;
      end
    endfunction

    // A writeback that memory refused loses its data
    function void writeback_lost(hs_line_t line);
      unknown[line] = 1;
    endfunction

    function int unsigned outstanding();
      int unsigned n = 0;
      foreach (read_id_q[id]) n += read_id_q[id].size();
      foreach (write_id_q[id]) n += write_id_q[id].size();
      return n;
    endfunction

    function int unsigned writebacks_pending();
      int unsigned n = 0;
      foreach (wb_q[line]) n += wb_q[line].size();
      return n;
    endfunction
  endclass

endpackage
