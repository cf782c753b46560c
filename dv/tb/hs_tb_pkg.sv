// Testbench transactions, AXI burst arithmetic, memory store and data scoreboard
package hs_tb_pkg;
  import hs_pkg::*;
  import hs_tb_atomic_pkg::*;

  typedef bit [LINE_BYTES*8-1:0] line_data_t;
  typedef bit [LINE_BYTES-1:0] line_strb_t;
  typedef bit [DATA_W-1:0] beat_data_t;
  typedef bit [BEAT_BYTES-1:0] beat_strb_t;
  typedef bit [S_ID_W-1:0] sid_t;

  // Protocol assertion failures, counted into the test verdict
  int unsigned protocol_errors;

  // Longest run of low ready, or of gaps, that a model draws with a
  // percentage of low cycles. We force the signal high after a run this long,
  // which happens with a chance below 1e-12 per run, so the cap bounds every
  // run without changing what a test does. A signal that is always low gets
  // NO_RUN_CAP, and the caller treats it as a stall.
  localparam int unsigned NO_RUN_CAP = 1_000_000;

  function automatic int unsigned low_run_cap(int unsigned low_pct);
    if (low_pct == 0) return 0;
    if (low_pct >= 100) return NO_RUN_CAP;
    return int'($ceil(-27.7 / $ln(real'(low_pct) / 100.0)));
  endfunction

  // One APB transfer of a back-to-back run, with its read data, its PSLVERR
  // and the cycle in which its access phase completed
  typedef struct {
    bit          write;
    bit [11:0]   addr;
    bit [31:0]   wdata;
    bit [3:0]    strb;
    bit [31:0]   rdata;
    bit          error;
    longint      done;
  } hs_apb_xfer_t;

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

  // AWATOP: [5:4] class, [3] big-endian, [2:0] operation
  localparam bit [1:0] ATOP_CLASS_NONE = 2'd0;
  localparam bit [1:0] ATOP_CLASS_STORE = 2'd1;
  localparam bit [1:0] ATOP_CLASS_LOAD = 2'd2;
  localparam bit [1:0] ATOP_CLASS_SWAP = 2'd3;
  localparam bit [2:0] AOP_ADD = 3'd0;
  localparam bit [2:0] AOP_CLR = 3'd1;
  localparam bit [2:0] AOP_EOR = 3'd2;
  localparam bit [2:0] AOP_SET = 3'd3;
  localparam bit [2:0] AOP_SMAX = 3'd4;
  localparam bit [2:0] AOP_SMIN = 3'd5;
  localparam bit [2:0] AOP_UMAX = 3'd6;
  localparam bit [2:0] AOP_UMIN = 3'd7;
  localparam bit [5:0] ATOP_SWAP = 6'h30;
  localparam bit [5:0] ATOP_COMPARE = 6'h31;

  // Bytes of an atomic operand, in address order, at most one beat
  typedef bit [BEAT_BYTES*8-1:0] atomic_bytes_t;

  function automatic bit [5:0] atop_code(bit [1:0] kind, bit big, bit [2:0] op);
    return {kind, big, op};
  endfunction

  function automatic bit atop_reserved(bit [5:0] atop);
    return atop[5:4] == ATOP_CLASS_SWAP && atop[3:1] != 3'd0;
  endfunction

  // AtomicLoad, AtomicSwap and AtomicCompare return the original value on R
  function automatic bit atop_returns(bit [5:0] atop);
    return atop[5:4] == ATOP_CLASS_LOAD || atop == ATOP_SWAP || atop == ATOP_COMPARE;
  endfunction

  function automatic string atop_name(bit [5:0] atop);
    string ops[8] = '{"ADD", "CLR", "EOR", "SET", "SMAX", "SMIN", "UMAX", "UMIN"};
    case (atop[5:4])
      ATOP_CLASS_STORE: return $sformatf("Store%s%s", ops[atop[2:0]], atop[3] ? "BE" : "");
      ATOP_CLASS_LOAD: return $sformatf("Load%s%s", ops[atop[2:0]], atop[3] ? "BE" : "");
      ATOP_CLASS_SWAP:
      return (atop == ATOP_SWAP) ? "Swap" : (atop == ATOP_COMPARE) ? "Compare" : "reserved";
      default: return "none";
    endcase
  endfunction

  // Integer value of n bytes in address order, either byte order
  function automatic bit [63:0] bytes_to_value(atomic_bytes_t bytes, int n, bit big);
    bit [63:0] value = '0;
    for (int i = 0; i < n; i++)
    if (big) value = (value << 8) | 64'(bytes[i*8+:8]);
    else value |= 64'(bytes[i*8+:8]) << (8 * i);
    return value;
  endfunction

  function automatic atomic_bytes_t value_to_bytes(bit [63:0] value, int n, bit big);
    atomic_bytes_t bytes = '0;
    for (int i = 0; i < n; i++) bytes[i*8+:8] = big ? value[(n-1-i)*8+:8] : value[i*8+:8];
    return bytes;
  endfunction

  // New memory value of an atomic from the original n bytes at its address.
  // For AtomicCompare, n is the size of one half, and operand is the swap
  // value and compare the compare value.
  function automatic atomic_bytes_t atomic_result(bit [5:0] atop, int n, atomic_bytes_t original,
                                                  atomic_bytes_t operand, atomic_bytes_t compare);
    bit [63:0] a;
    bit [63:0] b;
    bit big = atop[3];
    if (atop == ATOP_COMPARE) begin
      for (int i = 0; i < n; i++) if (original[i*8+:8] != compare[i*8+:8]) return original;
      return operand;
    end
    if (atop == ATOP_SWAP) return operand;
    a = bytes_to_value(original, n, big);
    b = bytes_to_value(operand, n, big);
    return value_to_bytes(atomic_combine(hs_atomic_fn_e'(atop[2:0]), a, b, n), n, big);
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

    // Atomics: bytes read and written at addr, the data value (the swap
    // value of a compare), the compare value, and the value found at commit
    bit                              is_atomic;
    bit                              returns_data;
    int                              in_bytes;
    atomic_bytes_t                   operand;
    atomic_bytes_t                   compare;
    atomic_bytes_t                   original;
    bit                              executed;
    int                              beats_seen;
    int                              number;

    // R beats of a served read that left before its commit
    beat_data_t                      early_data   [$];
    hs_resp_e                        early_resp   [$];

    // Cycle stamps
    longint                          t_create;
    longint                          t_addr;
    longint                          t_data;
    longint                          t_first;
    longint                          t_last;

    // Address handshake and last W beat seen, and the cycles of the last R
    // beat and of B, for the completion bound
    bit                              addr_done;
    bit                              data_done;
    longint                          t_r_done     = -1;
    longint                          t_b_done     = -1;

    // Accepted atomics: one beat; Store, Load and Swap of 1 to 8 bytes aligned
    // to their size with INCR; Compare of 2 to 32 bytes outbound aligned to one
    // half, INCR when aligned to the whole and WRAP when not
    function bit atomic_legal();
      int bytes = 1 << size;
      if (atop_reserved(atop) || len != 0 || size > 5) return 0;
      if (atop == ATOP_COMPARE) begin
        if (size == 0 || (addr % (bytes / 2)) != 0) return 0;
        return burst == (((addr % bytes) == 0) ? BURST_INCR : BURST_WRAP);
      end
      return size <= 3 && (addr % bytes) == 0 && burst == BURST_INCR;
    endfunction

    // Operand lanes of an atomic's single W beat
    function void prepare_atomic();
      int bytes = 1 << size;
      int lane = addr % BEAT_BYTES;
      int other;
      is_atomic    = 1;
      returns_data = atop_returns(atop);
      in_bytes     = (atop == ATOP_COMPARE) ? bytes / 2 : bytes;
      if (in_bytes < 1) in_bytes = 1;
      operand = '0;
      compare = '0;
      if (wdata.size() == 0) return;
      if (atop == ATOP_COMPARE) begin
        // The compare value sits at the address and the swap value in the
        // other half of the outbound data
        other = lane ^ in_bytes;
        for (int i = 0; i < in_bytes && lane + i < BEAT_BYTES && other + i < BEAT_BYTES; i++) begin
          compare[i*8+:8] = wdata[0][(lane+i)*8+:8];
          operand[i*8+:8] = wdata[0][(other+i)*8+:8];
        end
      end else
        for (int i = 0; i < in_bytes && lane + i < BEAT_BYTES; i++)
        operand[i*8+:8] = wdata[0][(lane+i)*8+:8];
    endfunction

    function void prepare();
      hs_addr_t last_byte;
      line  = line_of_addr(addr);
      legal = (atop == 0) && (burst != 2'd3) && (size <= 5);
      if (atop != 0) begin
        prepare_atomic();
        legal = atomic_legal();
        return;
      end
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
      if (is_write && !is_atomic)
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
      if (is_write && !is_atomic && line_strb == '0) no_bytes = 1;
    endfunction

    function string describe();
      return $sformatf(
          "%s id %h addr %h len %0d size %0d burst %0d",
          is_atomic ? $sformatf("atomic %s", atop_name(atop)) : is_write ? "write" : "read",
          id,
          addr,
          len,
          size,
          burst
      );
    endfunction
  endclass

  // One response that the completion bound follows: the last R beat or B
  class hs_bound_entry;
    hs_txn  txn;
    bit     on_r;
    longint start;
    longint bound;
    longint after;
    bit     exempt;
    bit     reported;
    string  reason;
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
    hs_txn                            held_atomic[int];
    hs_txn                            around_atomic[int];
    line_data_t                       around_before[int];
    bit                               around_pushed[int];
    hs_txn                            fetch_owner[int];
    hs_line_t                         fetch_line[int];
    hs_wb_t                           wb_q               [hs_line_t]               [$];

    // Line halves of a cached copy that hold an uncorrectable data error, and
    // the damaged 64-bit words, word w of beat b at bit b * WORDS_PER_BEAT + w
    bit          [BEATS_PER_LINE-1:0] poison             [hs_line_t];
    bit [BEATS_PER_LINE*WORDS_PER_BEAT-1:0] poison_words [hs_line_t];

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

    // Requests in the order they were accepted, read by the bound checker
    hs_txn                            started            [$];

    int unsigned                      errors;
    // Reads that answered before their commit while an atomic of their ID
    // still owed its R beat
    int unsigned                      early_beside_atomic;
    int unsigned                      answered_early;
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
      started.delete();
      read_line_q.delete();
      write_line_q.delete();
      read_id_q.delete();
      write_id_q.delete();
      held_write.delete();
      held_atomic.delete();
      ambiguous_read.delete();
      ambiguous_atomic.delete();
      ambiguous_to_atomic.delete();
      ambiguous_data.delete();
      ambiguous_resp.delete();
      around_atomic.delete();
      around_before.delete();
      around_pushed.delete();
      fetch_owner.delete();
      fetch_line.delete();
      answered_early = 0;
      wb_q.delete();
      poison.delete();
      poison_words.delete();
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
      if (verbose) $display("%0d AR %s line %h", t.t_addr, t.describe(), t.line);
      read_id_q[t.id].push_back(t);
      if (t.legal) read_line_q[t.line].push_back(t);
      started.push_back(t);
    endfunction

    bit verbose;

    function void write_accepted(hs_txn t);
      if (verbose)
        $display("%0d AW %s line %h strobes %h", t.t_addr, t.describe(), t.line, t.line_strb);
      write_id_q[t.id].push_back(t);
      if (t.legal && !t.no_bytes) write_line_q[t.line].push_back(t);
    endfunction

    // The R beat of an atomic joins the read order of its ID when its last W
    // beat is taken
    function void atomic_data_accepted(hs_txn t);
      if (verbose) $display("%0d W of %s taken", t.t_addr, t.describe());
      if (t.returns_data) read_id_q[t.id].push_back(t);
    endfunction

    // A write counts from its address handshake or its last W beat,
    // whichever comes later
    function void write_started(hs_txn t);
      started.push_back(t);
    endfunction

    // Write-around of an atomic: only the bytes at its address are strobed
    bit around_full_line = 0;

    // An atomic takes effect on the line's image. A double-bit error in the
    // cached half it touches makes it fail with no effect. A write-around
    // also owes its writeback to memory.
    function void atomic_execute(hs_txn t, bit around, int mshr = 0);
      line_data_t data = get_image(t.line);
      line_strb_t strb = '0;
      atomic_bytes_t result;
      int base = t.addr % LINE_BYTES;
      for (int i = 0; i < t.in_bytes; i++) t.original[i*8+:8] = data[(base+i)*8+:8];
      t.snapshot = data;
      t.unknown  = unknown.exists(t.line);
      t.executed = 1;
      if (!around && poison.exists(t.line) && poison[t.line][t.addr[OFFSET_W-1]]) begin
        t.expect_error = 1;
        return;
      end
      result = atomic_result(t.atop, t.in_bytes, t.original, t.operand, t.compare);
      for (int i = 0; i < t.in_bytes; i++) begin
        data[(base+i)*8+:8] = result[i*8+:8];
        strb[base+i] = 1;
      end
      if (verbose)
        $display("atomic %s at %h: original %h operand %h compare %h result %h", atop_name(t.atop),
                 t.addr, t.original, t.operand, t.compare, result);
      if (around) begin
        around_atomic[mshr] = t;
        around_before[mshr] = get_image(t.line);
        around_pushed[mshr] = 1;
        push_writeback(t.line, data, around_full_line ? '1 : strb);
      end
      image[t.line] = data;
    endfunction

    // The oldest write or atomic waiting on a line, of the kind committed.
    // One line's writes and atomics issue in the order of their addresses.
    function hs_txn take_write(hs_line_t line, bit atomic);
      hs_txn t;
      if (!write_line_q.exists(line)) return null;
      for (int k = 0; k < write_line_q[line].size(); k++) begin
        if (write_line_q[line][k].is_atomic != atomic) continue;
        t = write_line_q[line][k];
        if (k != 0)
          fail($sformatf(
               "%s commits ahead of the older %s", t.describe(), write_line_q[line][0].describe()));
        write_line_q[line].delete(k);
        return t;
      end
      return null;
    endfunction

    // Double-bit damage to one word of a cached line
    function void damage(hs_line_t line, int unsigned beat, int unsigned word);
      if (!poison.exists(line)) poison[line] = '0;
      if (!poison_words.exists(line)) poison_words[line] = '0;
      poison[line][beat] = 1;
      poison_words[line][beat*WORDS_PER_BEAT+word] = 1;
    endfunction

    function void undamage(hs_line_t line);
      poison.delete(line);
      poison_words.delete(line);
    endfunction

    // Strobes of a writeback read out of a damaged line: every byte but
    // those of its damaged words
    function line_strb_t good_strobes(hs_line_t line);
      line_strb_t strb = '1;
      if (poison_words.exists(line))
        foreach (poison_words[line][w]) if (poison_words[line][w]) strb[w*8+:8] = '0;
      return strb;
    endfunction

    // Beats of a writeback whose strobes show a damaged word
    function bit [BEATS_PER_LINE-1:0] damaged_beats(hs_wb_t wb);
      bit [BEATS_PER_LINE-1:0] bad = '0;
      if (!wb.poisoned) return bad;
      for (int b = 0; b < BEATS_PER_LINE; b++)
        bad[b] = wb.strb[b*BEAT_BYTES+:BEAT_BYTES] != {BEAT_BYTES{1'b1}};
      return bad;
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
    // memory will hold. The damaged words of a poisoned line are written with
    // no strobes, as a victim's are.
    function void maint(hs_maint_kind_e kind, bit valid, bit dirty, hs_line_t line);
      bit cleans = kind == MAINT_CLEAN || kind == MAINT_CINV;
      bit drops = kind == MAINT_INVAL || kind == MAINT_CINV;
      bit poisoned = poison.exists(line) && poison[line] != '0;
      if (!valid) return;
      if (dirty && cleans && poisoned) push_writeback(line, get_image(line), good_strobes(line), 1);
      else if (dirty && cleans) push_writeback(line, get_image(line), '1);
      if (dirty && poisoned && !drops) stale[line] = 1;
      if (drops && ((dirty && (poisoned || !cleans)) || stale.exists(line)))
        image[line] = memory_after_writebacks(line);
      if (drops) begin
        undamage(line);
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
    // no strobes on its damaged words, so those fall back to what memory
    // holds.
    function void evict(hs_commit_t rec);
      if (rec.outcome != OUT_MISS || !rec.victim_valid) return;
      // A clean line whose newer data never reached memory is dropped
      if (stale.exists(rec.victim_line)) begin
        stale.delete(rec.victim_line);
        if (!rec.victim_dirty) begin
          undamage(rec.victim_line);
          image[rec.victim_line] = memory_after_writebacks(rec.victim_line);
          return;
        end
      end
      if (poison.exists(rec.victim_line) && poison[rec.victim_line] != '0) begin
        if (rec.victim_dirty) begin
          push_writeback(rec.victim_line, get_image(rec.victim_line),
                         good_strobes(rec.victim_line), 1);
          image[rec.victim_line] = memory_after_writebacks(rec.victim_line);
        end
        undamage(rec.victim_line);
        return;
      end
      if (rec.victim_dirty) push_writeback(rec.victim_line, get_image(rec.victim_line), '1);
    endfunction

    // A line whose copy in the cache is lost falls back to memory's
    function void drop_line(hs_line_t line);
      image[line] = memory_after_writebacks(line);
      undamage(line);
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
        if ((t.line_strb & half) == half) begin
          bad[h] = 0;
          for (int w = 0; w < WORDS_PER_BEAT; w++) poison_words[t.line][h*WORDS_PER_BEAT+w] = 0;
        end else begin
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
          if (rec.replay && !rec.merged) begin
            fail($sformatf("read replay of line %h that is not a merged target", rec.line));
            return;
          end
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
          if (rec.outcome != OUT_HIT && rec.resp == RESP_OKAY && !rec.from_fill) begin
            fetch_owner[rec.mshr] = t;
            fetch_line[rec.mshr]  = rec.line;
            // The newest writeback of the line has not reached memory, so the
            // fill is forwarded from its WBB entry. A damaged beat fails, and
            // so does every later beat of the fill.
            if (wb_q.exists(rec.line) && wb_q[rec.line].size() > 0) begin
              bit [BEATS_PER_LINE-1:0] bad = damaged_beats(wb_q[rec.line][$]);
              if (bad[0]) t.error_half = '1;
              else t.error_half |= bad;
            end
          end
          check_early(rec, t);
        end
        OP_WRITE: begin
          // A partial write that allocated replays after its own fill. A
          // merged write's first commit takes it from the line's queue.
          if (rec.replay && !rec.merged) begin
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
          t = first_commit(rec, 0);
          if (t == null) return;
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
        OP_ATOMIC: commit_atomic(rec);
        OP_FILL_INVAL: begin
          if (held_write.exists(rec.mshr)) held_write.delete(rec.mshr);
          if (held_atomic.exists(rec.mshr)) held_atomic.delete(rec.mshr);
        end
        default: ;
      endcase
    endfunction

    // First commit of a write or atomic, taken from its line's queue. It is
    // null when nothing waits or when the commit answers with an error.
    function hs_txn first_commit(hs_commit_t rec, bit atomic);
      hs_txn t = take_write(rec.line, atomic);
      if (t == null) begin
        fail($sformatf("%s commit of line %h with no %s waiting", atomic ? "atomic" : "write",
                       rec.line, atomic ? "atomic" : "write"));
        return null;
      end
      t.committed = 1;
      check_offset(rec, t);
      if (rec.resp != RESP_OKAY) begin
        t.expect_error = 1;
        return null;
      end
      return t;
    endfunction

    // Atomic commit. A hit computes in the line at once, an allocating miss
    // when its replay hits, and one that allocates nothing computes on the
    // fetched line and writes the result around.
    function void commit_atomic(hs_commit_t rec);
      hs_txn t;
      bit [BEATS_PER_LINE-1:0] forward_bad = (wb_q.exists(rec.line) && wb_q[rec.line].size() > 0)
          ? damaged_beats(wb_q[rec.line][$]) : '0;
      bit poisoned_forward;
      if (rec.replay && !rec.merged) begin
        if (!held_atomic.exists(rec.mshr)) begin
          fail($sformatf(
               "atomic replay of line %h from MSHR %0d with no atomic held", rec.line, rec.mshr));
          return;
        end
        t = held_atomic[rec.mshr];
        held_atomic.delete(rec.mshr);
        if (t.line != rec.line)
          fail($sformatf("atomic replay of line %h holds line %h", rec.line, t.line));
        if (rec.resp != RESP_OKAY) t.expect_error = 1;
        else if (rec.outcome == OUT_HIT) atomic_execute(t, 0);
        else fail($sformatf("atomic replay of line %h missed", rec.line));
        return;
      end
      t = first_commit(rec, 1);
      if (t == null) return;
      // An allocating atomic fails on any failed fill beat, one without a way
      // only on a failure at or before its own half
      poisoned_forward = (rec.outcome == OUT_MISS) ? (forward_bad != '0) :
          (forward_bad[0] || forward_bad[t.addr[OFFSET_W-1]]);
      if (rec.outcome != OUT_HIT) begin
        fetch_owner[rec.mshr] = t;
        fetch_line[rec.mshr]  = rec.line;
        // A fill forwarded from a poisoned WBB entry fails. Without a way the
        // write-around still goes to memory, with no strobes.
        if (poisoned_forward) begin
          t.expect_error = 1;
          t.executed = 1;
          if (rec.outcome != OUT_MISS) push_writeback(t.line, '0, '0);
          return;
        end
      end
      case (rec.outcome)
        OUT_HIT:  atomic_execute(t, 0);
        OUT_MISS: held_atomic[rec.mshr] = t;
        default:  atomic_execute(t, 1, rec.mshr);
      endcase
    endfunction

    // A read served from its MSHR's fill can send its R beats before its
    // commit, so they are checked here against the snapshot taken now
    function void check_early(hs_commit_t rec, hs_txn t);
      if (t.early_data.size() == 0) return;
      if (t.beats_seen > t.len) answered_early--;
      if (!rec.from_fill || rec.resp != RESP_OKAY)
        fail($sformatf("R beat before commit: %s", t.describe()));
      foreach (t.early_data[k]) check_beat(t, k, t.early_data[k], t.early_resp[k]);
      t.early_data.delete();
      t.early_resp.delete();
    endfunction

    // Reads that sent every beat and have not committed yet
    function int unsigned reads_uncommitted();
      return answered_early;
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
      if (verbose)
        $display("fill error of MSHR %0d line %h halves %b: %s", mshr, line, halves,
                 fetch_owner.exists(mshr) ? fetch_owner[mshr].describe() : "no owner");
      if (!fetch_owner.exists(mshr) || fetch_line[mshr] != line) return;
      // An atomic without a way has already been computed. It fails only when
      // the beat of its half is bad, and then its write-around goes to memory
      // with no strobes.
      if (around_atomic.exists(mshr) && around_atomic[mshr] == fetch_owner[mshr]) begin
        hs_txn t = around_atomic[mshr];
        if (!halves[t.addr[OFFSET_W-1]]) return;
        t.expect_error = 1;
        image[line] = around_before[mshr];
        if (around_pushed[mshr] && wb_q.exists(line) && wb_q[line].size() > 0) begin
          wb_q[line][$].strb = '0;
          wb_q[line][$].data = '0;
        end
        around_atomic.delete(mshr);
        return;
      end
      if (fetch_owner[mshr].is_write) fetch_owner[mshr].expect_error = 1;
      else fetch_owner[mshr].error_half |= halves;
    endfunction

    // R beat at the subordinate port
    function void read_beat(longint cycle, sid_t id, beat_data_t data, hs_resp_e resp, bit last);
      hs_txn t;
      int beat;
      if (!read_id_q.exists(id) || read_id_q[id].size() == 0) begin
        fail($sformatf("R beat for id %h with no read outstanding", id));
        return;
      end
      t = next_read(id, data, resp, last);
      if (verbose)
        $display("%0d R id %h resp %s last %0d data %h for %s", cycle, id, resp.name(), last, data,
                 t.describe());
      if (t.is_atomic) begin
        atomic_beat(cycle, t, data, resp, last);
        return;
      end
      beat = t.beats_seen;
      if (beat == 0) t.t_first = cycle;
      if (t.legal && !t.committed && beat == 0)
        foreach (read_id_q[id][k]) if (read_id_q[id][k].is_atomic) begin
          early_beside_atomic++;
          break;
        end
      if (t.legal && !t.committed) begin
        t.early_data.push_back(data);
        t.early_resp.push_back(resp);
      end else check_beat(t, beat, data, resp);
      if (last != (beat == t.len))
        fail($sformatf("RLAST %0d at beat %0d: %s", last, beat, t.describe()));
      t.beats_seen++;
      if (last || t.beats_seen > t.len) begin
        t.t_last = cycle;
        t.t_r_done = cycle;
        if (t.legal && !t.committed) answered_early++;
        remove_read(t);
        reads_done++;
        read_done_cycle = cycle;
      end
    endfunction

    function void check_beat(hs_txn t, int beat, beat_data_t data, hs_resp_e resp);
      hs_resp_e want = (!t.legal || t.expect_error) ? RESP_SLVERR : RESP_OKAY;
      if (t.error_half[beat_addr(t.addr, t.len, t.size, t.burst, beat) [OFFSET_W-1]])
        want = RESP_SLVERR;
      if (resp != want)
        fail($sformatf(
             "RRESP %s, expected %s: %s beat %0d", resp.name(), want.name(), t.describe(), beat));
      else if (want == RESP_OKAY && !t.unknown) begin
        hs_addr_t a = beat_addr(t.addr, t.len, t.size, t.burst, beat);
        beat_strb_t lanes = beat_lanes(t.addr, t.len, t.size, t.burst, beat);
        int base = a[OFFSET_W-1] * BEAT_BYTES;
        for (int j = 0; j < BEAT_BYTES; j++)
        if (lanes[j] && data[j*8+:8] != t.snapshot[(base+j)*8+:8]) begin
          fail($sformatf(
               "RDATA byte %0d is %h, expected %h: %s beat %0d",
               base + j,
               data[j*8+:8],
               t.snapshot[(base+j)*8+:8],
               t.describe(),
               beat
               ));
          break;
        end
        beats_checked++;
      end
    endfunction

    function void remove_read(hs_txn t);
      for (int k = 0; k < read_id_q[t.id].size(); k++)
      if (read_id_q[t.id][k] == t) begin
        read_id_q[t.id].delete(k);
        return;
      end
    endfunction

    // Reads of one ID return in order among themselves, and so do the R beats
    // of atomics, but an atomic's beat and the reads of its ID outstanding
    // with it may come in either order. A beat that starts a burst therefore
    // belongs to the oldest read or to the oldest atomic that owes one. The
    // atomic owns it only once it has taken effect, failed or been refused. A
    // committed read must match its snapshot. A read that has not committed
    // can only be served from a fill that allocated nothing, and its data is
    // then the line's image, which no commit changes before the read's own.
    //
    // A beat that fits both is given to the one that entered the ingress
    // first, and the choice is remembered. If the other one then cannot take
    // the next beat of its ID, the earlier beat was its own, and the two are
    // swapped.
    hs_txn      ambiguous_read  [sid_t];
    hs_txn      ambiguous_atomic[sid_t];
    bit         ambiguous_to_atomic[sid_t];
    beat_data_t ambiguous_data  [sid_t];
    hs_resp_e   ambiguous_resp  [sid_t];

    function void forget_ambiguous(sid_t id);
      ambiguous_read.delete(id);
      ambiguous_atomic.delete(id);
      ambiguous_to_atomic.delete(id);
      ambiguous_data.delete(id);
      ambiguous_resp.delete(id);
    endfunction

    // Whether an atomic's R beat can have left
    function bit atomic_owes_beat(hs_txn t);
      return !t.legal || t.executed || t.expect_error;
    endfunction

    // Cycle at which a transaction took its place in the R order of its ID
    function longint ingress_cycle(hs_txn t);
      return t.is_atomic ? t.t_data : t.t_addr;
    endfunction

    // The beat of an ambiguous pair went to the wrong one: give it to the
    // other, which takes it as a whole one-beat burst, and put the first back
    function void swap_ambiguous(sid_t id);
      hs_txn read = ambiguous_read[id];
      hs_txn atomic = ambiguous_atomic[id];
      beat_data_t data = ambiguous_data[id];
      hs_resp_e resp = ambiguous_resp[id];
      if (verbose)
        $display("R id %h: the beat given to the %s was the %s's", id,
                 ambiguous_to_atomic[id] ? "atomic" : "read",
                 ambiguous_to_atomic[id] ? "read" : "atomic");
      if (ambiguous_to_atomic[id]) begin
        read.t_r_done   = atomic.t_r_done;
        atomic.t_r_done = -1;
        remove_read(read);
        if (read.legal && !read.committed) begin
          read.early_data.push_back(data);
          read.early_resp.push_back(resp);
          answered_early++;
        end else check_beat(read, 0, data, resp);
        read.beats_seen = 1;
        read_id_q[id].push_front(atomic);
      end else begin
        atomic.t_r_done = read.t_r_done;
        read.t_r_done   = -1;
        remove_read(atomic);
        atomic.beats_seen = 1;
        // A read that has committed since has had the beat checked already
        if (read.legal && !read.committed && read.early_data.size() > 0) begin
          void'(read.early_data.pop_back());
          void'(read.early_resp.pop_back());
          answered_early--;
        end
        read.beats_seen = 0;
        read_id_q[id].push_front(read);
      end
      forget_ambiguous(id);
    endfunction

    function hs_txn next_read(sid_t id, beat_data_t data, hs_resp_e resp, bit last);
      hs_txn read;
      hs_txn atomic;
      bit read_fits;
      bit atomic_fits;
      foreach (read_id_q[id][k]) begin
        if (read_id_q[id][k].is_atomic && atomic == null) atomic = read_id_q[id][k];
        if (!read_id_q[id][k].is_atomic && read == null) read = read_id_q[id][k];
      end

      // An open question from the previous beat of the ID
      if (ambiguous_read.exists(id)) begin
        hs_txn left = ambiguous_to_atomic[id] ? ambiguous_read[id] : ambiguous_atomic[id];
        hs_txn oldest = left.is_atomic ? atomic : read;
        bit left_fits = last && (left.is_atomic ? atomic_owes_beat(left) &&
                                 atomic_beat_fits(left, data, resp) :
                                 read_beat_fits(left, data, resp));
        bit other_fits = 0;
        if (read != null && read != left)
          other_fits = (read.len > 0 && !last) || (last && read_beat_fits(read, data, resp));
        if (atomic != null && atomic != left && last && atomic_owes_beat(atomic))
          other_fits |= atomic_beat_fits(atomic, data, resp);
        if (left == oldest && !left_fits && !other_fits) begin
          swap_ambiguous(id);
          return next_read(id, data, resp, last);
        end
        if (left_fits || left != oldest) forget_ambiguous(id);
      end

      if (atomic == null) return read;
      if (read == null) return atomic;
      // Bursts never interleave, and a single beat with RLAST cannot start a
      // longer read
      if (read.beats_seen > 0 || !last) return read;
      if (read.len > 0) return atomic;
      if (!atomic_owes_beat(atomic)) return read;

      read_fits   = read_beat_fits(read, data, resp);
      atomic_fits = atomic_beat_fits(atomic, data, resp);
      if (verbose)
        $display("R id %h: %s fits %0d, %s fits %0d", id, read.describe(), read_fits,
                 atomic.describe(), atomic_fits);
      if (read_fits && atomic_fits) begin
        ambiguous_read[id]      = read;
        ambiguous_atomic[id]    = atomic;
        ambiguous_to_atomic[id] = ingress_cycle(atomic) < ingress_cycle(read);
        ambiguous_data[id]      = data;
        ambiguous_resp[id]      = resp;
        return ambiguous_to_atomic[id] ? atomic : read;
      end
      if (atomic_fits) return atomic;
      if (read_fits) return read;
      return (ingress_cycle(atomic) < ingress_cycle(read)) ? atomic : read;
    endfunction

    // A read's single beat: against its snapshot once committed, and before
    // that as a read served from a fill
    function bit read_beat_fits(hs_txn t, beat_data_t data, hs_resp_e resp);
      hs_resp_e want = (!t.legal || t.expect_error) ? RESP_SLVERR : RESP_OKAY;
      hs_addr_t a = beat_addr(t.addr, t.len, t.size, t.burst, 0);
      int base = a[OFFSET_W-1] * BEAT_BYTES;
      beat_strb_t lanes = beat_lanes(t.addr, t.len, t.size, t.burst, 0);
      line_data_t expected = t.snapshot;
      bit unknown_data = t.unknown;
      if (t.len != 0) return 0;
      if (t.legal && !t.committed) begin
        expected     = get_image(t.line);
        unknown_data = unknown.exists(t.line);
        want         = RESP_OKAY;
        if (wb_q.exists(t.line) && wb_q[t.line].size() > 0 && wb_q[t.line][$].poisoned)
          want = RESP_SLVERR;
      end
      if (t.error_half[a[OFFSET_W-1]]) want = RESP_SLVERR;
      if (resp != want) return 0;
      if (want == RESP_OKAY && !unknown_data)
        for (int j = 0; j < BEAT_BYTES; j++)
        if (lanes[j] && data[j*8+:8] != expected[(base+j)*8+:8]) return 0;
      return 1;
    endfunction

    function bit atomic_beat_fits(hs_txn t, beat_data_t data, hs_resp_e resp);
      hs_resp_e want = (!t.legal || t.expect_error) ? RESP_SLVERR : RESP_OKAY;
      int base = t.addr[OFFSET_W-1] * BEAT_BYTES;
      if (want == RESP_OKAY && !t.executed) return 0;
      if (resp != want) return 0;
      if (!t.legal) return data == '0;
      if (want == RESP_OKAY && !t.unknown)
        for (int j = 0; j < BEAT_BYTES; j++)
        if (data[j*8+:8] != t.snapshot[(base+j)*8+:8]) return 0;
      return 1;
    endfunction

    // The single R beat of an atomic carries the half of the line that holds
    // it as it was before the atomic, so the original value is on the lanes
    // of its address. A refused atomic returns zero data.
    function void atomic_beat(longint cycle, hs_txn t, beat_data_t data, hs_resp_e resp, bit last);
      hs_resp_e want = (!t.legal || t.expect_error) ? RESP_SLVERR : RESP_OKAY;
      int lane = t.addr % BEAT_BYTES;
      int base = t.addr[OFFSET_W-1] * BEAT_BYTES;
      t.t_first  = cycle;
      t.t_last   = cycle;
      t.t_r_done = cycle;
      if (want == RESP_OKAY && !t.executed)
        fail($sformatf("R beat before the atomic took effect: %s", t.describe()));
      if (resp != want)
        fail($sformatf("RRESP %s, expected %s: %s", resp.name(), want.name(), t.describe()));
      else if (!t.legal && data != '0)
        fail($sformatf("R beat of refused %s carries data %h", t.describe(), data));
      else if (want == RESP_OKAY && !t.unknown) begin
        for (int i = 0; i < t.in_bytes && lane + i < BEAT_BYTES; i++)
        if (data[(lane+i)*8+:8] != t.original[i*8+:8]) begin
          fail($sformatf(
               "atomic RDATA byte %0d is %h, expected original %h: %s",
               lane + i,
               data[(lane+i)*8+:8],
               t.original[i*8+:8],
               t.describe()
               ));
          break;
        end
        for (int j = 0; j < BEAT_BYTES; j++)
        if (data[j*8+:8] != t.snapshot[(base+j)*8+:8]) begin
          fail($sformatf(
               "atomic RDATA byte %0d is %h, expected %h from the line before the atomic: %s",
               j,
               data[j*8+:8],
               t.snapshot[(base+j)*8+:8],
               t.describe()
               ));
          break;
        end
        beats_checked++;
        atomic_values_checked++;
      end
      if (!last) fail($sformatf("RLAST low on the R beat of %s", t.describe()));
      remove_read(t);
      reads_done++;
      read_done_cycle = cycle;
    endfunction

    int unsigned atomic_values_checked;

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
      t.t_b_done = cycle;
      if (verbose) $display("%0d B %s resp %s", cycle, t.describe(), resp.name());
      if (t.legal && !t.no_bytes && !t.committed)
        fail($sformatf("B before commit: %s", t.describe()));
      want = (!t.legal || t.expect_error) ? RESP_SLVERR : RESP_OKAY;
      if (t.is_atomic && want == RESP_OKAY && !t.executed)
        fail($sformatf("B before the atomic took effect: %s", t.describe()));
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
