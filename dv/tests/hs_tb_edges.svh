// Requests timed against the cycles in which a value crosses units, included
// in module tb

// Realized offsets of a sweep, one bitmap per case, -16 to +47 cycles
typedef bit [63:0] edge_offsets_t;

function automatic void edge_offset_mark(ref edge_offsets_t seen, input int offset);
  if (offset >= -16 && offset <= 47) seen[offset+16] = 1;
endfunction

function automatic bit edge_offsets_cover(edge_offsets_t seen, int low, int high);
  for (int o = low; o <= high; o++) if (!seen[o+16]) return 0;
  return 1;
endfunction

function automatic string edge_offsets_text(edge_offsets_t seen);
  string text = "";
  for (int o = -16; o <= 47; o++) if (seen[o+16]) text = {text, $sformatf(" %0d", o)};
  return text;
endfunction

// Cycle in which a request is complete at the subordinate port: the AR
// handshake of a read, and the later of the AW handshake and the last W beat
// of a write or atomic
function automatic longint request_edge(hs_txn t);
  if (!t.is_write) return t.t_addr;
  return (t.t_data > t.t_addr) ? t.t_data : t.t_addr;
endfunction

function automatic string edge_kind_name(int kind);
  return (kind == 4) ? "clean by address" : kind_name(kind);
endfunction

// A clean by address whose registers are written first, so that only the
// START write is timed. Returns the edge that applies START.
task automatic edge_clean_setup(hs_addr_t addr);
  u_apb.write(REG_MAINT_ADDR_LO, addr[31:0]);
  u_apb.write(REG_MAINT_ADDR_HI, 32'(addr[ADDR_W-1:32]));
  u_apb.write(REG_MAINT_SETWAY, 32'h0);
  maint_cover.delete();
  maint_base.delete();
  maint_running_flush = 0;
endtask

task automatic edge_clean_start(output longint edge_cycle);
  bit [31:0] unused;
  bit error;
  maint_start_cycle = cycle;
  u_apb.transfer(1'b1, REG_MAINT_CTRL, maint_ctrl(MAINT_CLEAN, MAINT_MODE_ADDR), unused, error);
  edge_cycle = cycle - 1;
  check(!error, "clean START answered OKAY");
endtask

// Access to L in the cycles around the B of L's own write at the memory.
// Variant 0: L is dirty in the only way of partition 1 and evicted by a read
// of another line. Variants 1 and 2: L is written around through partition 4,
// which has no ways. The access then comes from partition 1 (variants 0 and
// 2) or from partition 4 (variant 1). Memory holds the B until the sweep lets
// it go, lead cycles after the access is sent (or -lead cycles before).
task automatic b_edge_round(int variant, int kind, int lead, int round, inout edge_offsets_t seen,
                            inout int unsigned issue_gap_min);
  int unsigned set = (1100 + 3 * round) % NUM_SETS;
  hs_addr_t l = make_addr(400 + round, set);
  hs_addr_t other = make_addr(1400 + round, set);
  hs_addr_t flusher = make_addr(2400 + round, set);
  hs_line_t line = line_at(l);
  int part = (variant == 1) ? 4 : 1;
  string what = $sformatf("b_edge variant %0d, %s, lead %0d", variant, edge_kind_name(kind), lead);
  int start;
  int c;
  int w;
  int last;
  longint t0;
  longint edge_cycle = -1;
  longint b_cycle;
  longint released;
  bit [31:0] status;
  hs_txn t;

  // L's write waits at the memory for its B
  t0 = cycle;
  if (variant == 0) begin
    void'(write_line(l, 12'h900, make_user(16'h9900, 1)));
    wait_idle();
    t0 = cycle;
    u_mem.hold_b = 1;
    void'(read_line(other, 12'h901, make_user(16'h9901, 1)));
  end else begin
    u_mem.hold_b = 1;
    void'(write_line(l, 12'h900, make_user(16'h9900, 4)));
  end
  wait_write_at_memory(line);
  wait_responses();
  // The B must be due, so that the release alone times it
  cycles(u_mem.write_latency + 2);
  if (kind == 4) edge_clean_setup(l);
  start = commit_log.size();

  fork
    begin
      if (lead < 0) cycles(-lead);
      if (kind == 4) edge_clean_start(edge_cycle);
      else begin
        t = kind_request(kind, l, 12'h902, make_user(16'h9902, part));
        while (t.t_addr == 0 || (t.is_write && t.t_data == 0)) @(posedge clk);
        edge_cycle = request_edge(t);
      end
    end
    begin
      if (lead > 0) cycles(lead);
      @(negedge clk);
      u_mem.hold_b = 0;
      released = cycle;
    end
  join
  if (kind == 4) begin
    maint_wait(1, status, what);
    check(!status[MAINT_STATUS_ERROR], $sformatf("%s: ERROR is clear", what));
    maint_clear(what);
  end
  wait_idle();

  w = write_event(line, t0);
  check(w >= 0 && u_mem.write_log[w].b_cycle > 0, $sformatf("%s: L's write answered", what));
  if (w < 0) return;
  b_cycle = u_mem.write_log[w].b_cycle;
  edge_offset_mark(seen, int'(edge_cycle - b_cycle));

  // Hold rule 4: the access issues in a cycle after the B, so it commits no
  // earlier than five cycles after it, and a fetch of L follows the B
  if (kind == 4) begin
    check(maint_commits_since(start, last) == 1, $sformatf("%s: one maintenance commit", what));
    c = last;
  end else begin
    c = find_commit(start, request_op(t), line);
    check(c >= 0, $sformatf("%s: the access commits", what));
  end
  if (c >= 0) begin
    if (commit_cycle[c] - b_cycle < issue_gap_min) issue_gap_min = commit_cycle[c] - b_cycle;
    check(commit_cycle[c] >= b_cycle + 5, $sformatf(
          "%s: commit at %0d, %0d cycles after L's B at %0d, request complete at %0d", what,
          commit_cycle[c], commit_cycle[c] - b_cycle, b_cycle, edge_cycle));
  end
  foreach (u_mem.read_log[i])
  if (u_mem.read_log[i].line == line && u_mem.read_log[i].ar_cycle >= t0)
    check(u_mem.read_log[i].ar_cycle > b_cycle, $sformatf(
          "%s: L fetched at %0d, after its B at %0d", what, u_mem.read_log[i].ar_cycle, b_cycle));
  if (verbose)
    $display("%s: B released at %0d and taken at %0d, request complete at %0d, commit at %0d",
             what, released, b_cycle, edge_cycle, (c >= 0) ? commit_cycle[c] : -1);

  // L leaves the only way, and memory must then hold its newest data
  void'(read_line(flusher, 12'h903, make_user(16'h9903, 1)));
  wait_idle();
  check(mem.read(line) == sb.get_image(line), $sformatf("%s: memory holds L's newest data", what));
endtask

task automatic test_b_edge();
  edge_offsets_t seen[3][5];
  int unsigned issue_gap_min = 1 << 30;
  int round = 0;
  u_mem.jitter = 0;
  u_mem.reorder = 0;
  set_backpressure(0);
  maint_irq_only();
  reg_write(reg_part(1), 32'h0000_0001);
  reg_write(reg_part(4), 32'h0);
  for (int variant = 0; variant < 3; variant++)
  for (int kind = 0; kind < 5; kind++) begin
    int low = (kind == 4) ? -6 : -7;
    int high = (kind == 4) ? 6 : 6;
    seen[variant][kind] = '0;
    for (int lead = low; lead <= high; lead++) begin
      b_edge_round(variant, kind, lead, round, seen[variant][kind], issue_gap_min);
      round++;
    end
    $display("b_edge: variant %0d, %s, request complete at%s cycles from L's B", variant,
             edge_kind_name(kind), edge_offsets_text(seen[variant][kind]));
    check(edge_offsets_cover(seen[variant][kind], -4, 4), $sformatf(
          "b_edge: variant %0d, %s: the sweep covers -4 to +4 cycles around the B", variant,
          edge_kind_name(kind)));
  end
  $display("b_edge: %0d rounds, the earliest commit %0d cycles after the B", round, issue_gap_min);
  check_counters();
endtask

// Burst shapes of reads: every size, every INCR length from offset 0 and
// from a random start that keeps the burst in the line, every WRAP length
// that fits a line, and FIXED. The refused ones leave the line or break a
// burst rule.
typedef struct {
  int       size;
  int       len;
  bit [1:0] burst;
  int       offset;
} edge_shape_t;

function automatic void legal_shapes(ref edge_shape_t shapes[$]);
  shapes.delete();
  for (int size = 0; size <= 5; size++) begin
    int bytes = 1 << size;
    int beats = LINE_BYTES / bytes;
    for (int len = 0; len < beats; len++) begin
      shapes.push_back('{size, len, BURST_INCR, 0});
      shapes.push_back('{size, len, BURST_INCR, $urandom_range((beats - len) * bytes - 1)});
    end
    for (int len = 1; len <= 15; len = 2 * len + 1)
    if ((len + 1) * bytes <= LINE_BYTES)
      shapes.push_back('{size, len, BURST_WRAP, $urandom_range(beats - 1) * bytes});
    shapes.push_back('{size, 0, BURST_FIXED, $urandom_range(LINE_BYTES - 1)});
  end
endfunction

function automatic void refused_shapes(ref edge_shape_t shapes[$]);
  shapes.delete();
  shapes.push_back('{5, 1, BURST_INCR, 32});
  shapes.push_back('{3, 3, BURST_INCR, 56});
  shapes.push_back('{0, 3, BURST_INCR, 62});
  shapes.push_back('{2, 1, BURST_FIXED, 0});
  shapes.push_back('{4, 3, BURST_FIXED, 0});
  shapes.push_back('{2, 2, BURST_WRAP, 0});
  shapes.push_back('{3, 3, BURST_WRAP, 4});
  shapes.push_back('{5, 3, BURST_WRAP, 0});
  shapes.push_back('{3, 0, 2'd3, 8});
endfunction

function automatic hs_txn shape_read(edge_shape_t shape, hs_addr_t line_addr, sid_t id,
                                     bit [S_USER_W-1:0] user);
  return u_req.read(id, {line_addr[ADDR_W-1:OFFSET_W], 6'b0} + shape.offset, shape.len, shape.size,
                    shape.burst, user);
endfunction

function automatic string shape_text(edge_shape_t shape);
  return $sformatf("size %0d len %0d burst %0d offset %0d", shape.size, shape.len, shape.burst,
                   shape.offset);
endfunction

// Cycles in which ARVALID waits for ARREADY, while counting is on
bit ar_wait_count = 0;
int unsigned ar_waits = 0;

int unsigned ar_run = 0;
int unsigned ar_run_max = 0;

always @(posedge clk)
  if (ar_wait_count) begin
    if (s_arvalid === 1'b1 && s_arready !== 1'b1) ar_waits++;
    ar_run = (s_arvalid === 1'b1 && s_arready === 1'b1) ? ar_run + 1 : 0;
    if (ar_run > ar_run_max) ar_run_max = ar_run;
  end

// Every read shape as an idle hit, each with its first R beat within 20
// cycles of the AR handshake, and each refused shape answered SLVERR. Then
// ARs and AWs of four IDs at full rate, every shape among hits, misses and
// refused bursts, with reads and writes of one ID and line sent back to back,
// under random RREADY and BREADY. The first third sends reads of one or two
// beats only, so that ARs can go in runs of consecutive cycles. The scoreboard checks every beat and the
// order of R and B per ID.
task automatic test_stream_shapes(int unsigned count = 1200);
  edge_shape_t legal[$];
  edge_shape_t refused[$];
  edge_shape_t short_shapes[$];
  hs_addr_t warm[16];
  hs_txn reads[$];
  int latency_max[3] = '{0, 0, 0};
  int commit_min = 1 << 30;
  int commit_max = 0;
  int unsigned hits0;
  int unsigned fresh = 0;
  int unsigned refused_sent = 0;
  int unsigned pairs = 0;
  longint first_ar = -1;
  longint last_ar = -1;
  legal_shapes(legal);
  refused_shapes(refused);
  for (int i = 0; i < 16; i++) begin
    warm[i] = make_addr(60 + i, (1300 + 5 * i) % NUM_SETS);
    void'(read_line(warm[i], sid_t'(i), make_user(16'h9a00)));
  end
  wait_idle();

  // Idle hits and refused reads
  foreach (legal[k]) begin
    int start = commit_log.size();
    hs_txn t = shape_read(legal[k], warm[k % 16], sid_t'(k % 4), make_user(16'h9a01));
    int latency;
    wait_idle();
    latency = int'(t.t_first - t.t_addr);
    check(commit_log.size() == start + 1 && commit_log[start].outcome == OUT_HIT, $sformatf(
          "stream_shapes: idle read %s hits", shape_text(legal[k])));
    check(latency <= 20, $sformatf("stream_shapes: idle hit %s, first beat %0d cycles after AR",
                                   shape_text(legal[k]), latency));
    if (legal[k].burst < 3 && latency > latency_max[legal[k].burst])
      latency_max[legal[k].burst] = latency;
    if (commit_log.size() > start) begin
      int to_commit = int'(commit_cycle[start] - t.t_addr);
      if (to_commit < commit_min) commit_min = to_commit;
      if (to_commit > commit_max) commit_max = to_commit;
    end
  end
  foreach (refused[k]) begin
    int start = commit_log.size();
    hs_txn t = shape_read(refused[k], warm[k], sid_t'(k % 4), make_user(16'h9a01));
    wait_idle();
    check(!t.legal && commit_log.size() == start, $sformatf(
          "stream_shapes: refused read %s does not commit", shape_text(refused[k])));
  end
  $display("stream_shapes: %0d shapes as idle hits, first beat at most %0d (FIXED), %0d (INCR) and %0d (WRAP) cycles after AR (target 20)",
           legal.size(), latency_max[BURST_FIXED], latency_max[BURST_INCR],
           latency_max[BURST_WRAP]);
  $display("stream_shapes: idle hits commit %0d to %0d cycles after AR", commit_min, commit_max);

  // Full rate
  u_mem.reorder = 1;
  u_mem.jitter = 8;
  u_req.rready_pct = 70;
  u_req.bready_pct = 70;
  hits0 = stat_outcome[OUT_HIT];
  foreach (legal[k]) if (legal[k].len <= 1) short_shapes.push_back(legal[k]);
  ar_wait_count = 1;
  for (int i = 0; i < count; i++) begin
    sid_t id = sid_t'($urandom_range(3));
    bit [S_USER_W-1:0] user = make_user(16'h9b00 + 16'(id));
    hs_addr_t addr = warm[$urandom_range(15)];
    int choice = $urandom_range(99);
    if ($urandom_range(1)) begin
      addr = make_addr(5000 + fresh, (1301 + 5 * $urandom_range(15)) % NUM_SETS);
      fresh++;
    end
    if (choice < 10) begin
      reads.push_back(shape_read(refused[$urandom_range(refused.size() - 1)], addr, id, user));
      refused_sent++;
    end else if (choice < 50 || (choice < 90 && i < count / 3))
      reads.push_back(shape_read(short_shapes[$urandom_range(short_shapes.size() - 1)], addr, id,
                                 user));
    else if (choice < 70)
      reads.push_back(shape_read(legal[$urandom_range(legal.size() - 1)], addr, id, user));
    else if (choice < 90) void'(random_burst(1, addr, id, user, 10));
    else begin
      reads.push_back(shape_read(legal[$urandom_range(legal.size() - 1)], addr, id, user));
      void'(random_burst(1, addr, id, user, 0));
      pairs++;
    end
  end
  wait_idle();
  ar_wait_count = 0;

  // R of one ID in AR order: each burst starts after the last beat of the
  // one before it
  begin
    hs_txn previous[sid_t];
    int unsigned out_of_order = 0;
    foreach (reads[i]) begin
      sid_t id = reads[i].id;
      if (previous.exists(id) && reads[i].t_first <= previous[id].t_last) out_of_order++;
      previous[id] = reads[i];
    end
    check(out_of_order == 0, $sformatf(
          "stream_shapes: %0d R bursts start before the last beat of their ID's previous read",
          out_of_order));
  end
  foreach (reads[i]) begin
    if (first_ar < 0 || reads[i].t_addr < first_ar) first_ar = reads[i].t_addr;
    if (reads[i].t_addr > last_ar) last_ar = reads[i].t_addr;
  end
  $display("stream_shapes: %0d ARs in %0d cycles, ARVALID waiting in %0d of them, at most %0d ARs in consecutive cycles (%0d refused, %0d beside an AW of their ID and line), %0d hits",
           reads.size(), last_ar - first_ar + 1, ar_waits, ar_run_max, refused_sent, pairs,
           stat_outcome[OUT_HIT] - hits0);
  check_counters();
endtask

// The first access of each port alone in the first cycle that it can be
// taken after reset: an APB read and write in the cycle after reset, and an
// AR, an AW with its data, an atomic and a stream of ARs of every size and
// burst kind, up to four beats, in the first cycle of ARREADY or AWREADY
task automatic test_reset_first_port();
  edge_shape_t legal[$];
  legal_shapes(legal);
  for (int round = 0; round < 5; round++) begin
    hs_txn t[$];
    bit [31:0] value;
    string what = $sformatf("reset_first_port round %0d", round);

    // Reset, with the APB setup phase in the first cycle after it
    @(negedge clk);
    rst_n = 1'b0;
    u_req.flush();
    model.reset();
    sb.reset();
    repeat (4) @(negedge clk);
    check(pready === 1'b0, $sformatf("%s: PREADY low in reset", what));
    check(s_arready === 1'b0 && s_awready === 1'b0, $sformatf(
          "%s: ARREADY and AWREADY low in reset", what));
    if (round == 0) begin
      rst_n = 1'b1;
      u_apb.busy = 1;
      u_apb.psel_o = 1'b1;
      u_apb.penable_o = 1'b0;
      u_apb.pwrite_o = 1'b0;
      u_apb.paddr_o = REG_ID;
      u_apb.pstrb_o = '0;
      @(negedge clk);
      u_apb.penable_o = 1'b1;
      @(posedge clk);
      check(pready === 1'b1 && prdata === REG_ID_RESET && pslverr === 1'b0, $sformatf(
            "%s: APB read of ID in the first cycle after reset, PREADY %b PRDATA %h", what, pready,
            prdata));
      @(negedge clk);
      u_apb.psel_o = 1'b0;
      u_apb.penable_o = 1'b0;
      u_apb.busy = 0;
      u_apb.write(REG_IRQ_ENABLE, 32'h1 << IRQ_MAINT_DONE);
      reg_read(REG_IRQ_ENABLE, value);
      check(value == 32'h1 << IRQ_MAINT_DONE, $sformatf("%s: IRQ_ENABLE reads %h", what, value));
      reg_read(REG_STATUS, value);
      check(!value[STATUS_INIT_DONE], $sformatf("%s: the walk runs after the first accesses", what));
      u_apb.write(REG_IRQ_ENABLE, 32'h0);
    end else begin
      repeat (round) @(negedge clk);
      rst_n = 1'b1;
    end

    // The port's first transfer waits through the walk
    case (round)
      1: t.push_back(read_line(make_addr(70, 30), 12'h9c0, make_user(16'h9c00)));
      2: t.push_back(write_line(make_addr(71, 31), 12'h9c1, make_user(16'h9c01)));
      3:
      t.push_back(u_req.atomic(atomic_id(12'h9c2), make_addr(72, 32, 8), 3,
                               atop_code(ATOP_CLASS_LOAD, 0, AOP_ADD), make_user(16'h9c02),
                               random_bytes()));
      4:
      foreach (legal[k])
      if (legal[k].len <= 3)
        t.push_back(shape_read(legal[k], make_addr(73 + k % 8, 33 + k % 8), sid_t'(k % 4),
                               make_user(16'h9c03)));
      default: ;
    endcase
    wait_init();
    wait_idle();
    if (t.size() > 0) begin
      longint ready = t[0].is_write ? first_awready : first_arready;
      check(ready >= 0 && t[0].t_addr == ready, $sformatf(
            "%s: first %s accepted at %0d, the first ready cycle %0d", what,
            t[0].is_write ? "AW" : "AR", t[0].t_addr, ready));
    end
    if (round == 4)
      $display("%s: %0d ARs of up to four beats accepted from cycle %0d to %0d", what, t.size(),
               t[0].t_addr, t[t.size()-1].t_addr);
  end
  check_counters();
endtask

// Read A of L allocates, and read B and partial write W of L are appended to
// its MSHR, so W's replay is the last one and the MSHR frees behind it.
// Request D of L, a read, a partial or full-line write, an atomic or a clean
// by address, is complete at the port from 16 cycles before the issue of W's
// replay, which frees the MSHR, to 8 cycles after it. D is appended or finds the MSHR freed, and either way it commits
// after W, hits, and L is fetched once. A clean never appends, so it commits
// after W and writes L back.
task automatic mshr_free_round(int kind, int aim, int round, longint replay_time,
                               inout edge_offsets_t seen, inout int unsigned appended);
  hs_addr_t l = make_addr(800 + round, (1500 + 3 * round) % NUM_SETS);
  hs_line_t line = line_at(l);
  string what = $sformatf("mshr_free %s, aim %0d", edge_kind_name(kind), aim);
  int start;
  int w;
  int d;
  int last;
  longint t0;
  longint edge_cycle = -1;
  bit [31:0] status;
  hs_txn a;
  hs_txn t;
  if (kind == 4) edge_clean_setup(l);
  start = commit_log.size();
  t0 = cycle;
  a = read_line(l, 12'h9d0, make_user(16'h9d00));
  cycles(2);
  void'(read_line(l, 12'h9d1, make_user(16'h9d01)));
  cycles(2);
  void'(write_bytes(l + 40, 3, 12'h9d2, make_user(16'h9d02)));
  while (a.t_addr == 0) @(posedge clk);
  while (cycle < a.t_addr + replay_time + aim - 1) @(posedge clk);
  if (kind == 4) edge_clean_start(edge_cycle);
  else begin
    t = kind_request(kind, l, 12'h9d3, make_user(16'h9d03));
    while (t.t_addr == 0 || (t.is_write && t.t_data == 0)) @(posedge clk);
    edge_cycle = request_edge(t);
  end
  if (kind == 4) begin
    maint_wait(1, status, what);
    check(!status[MAINT_STATUS_ERROR], $sformatf("%s: ERROR is clear", what));
    maint_clear(what);
  end
  wait_idle();

  w = find_commit(start, OP_WRITE, line);
  check(w >= 0 && commit_log[w].merged, $sformatf("%s: W replays from the MSHR", what));
  if (w < 0) return;
  edge_offset_mark(seen, int'(edge_cycle - (commit_cycle[w] - 4)));
  if (kind == 4) begin
    check(maint_commits_since(start, last) == 1, $sformatf("%s: one maintenance commit", what));
    d = last;
    check(write_event(line, t0) >= 0, $sformatf("%s: the clean writes L back", what));
  end else begin
    d = -1;
    for (int i = w + 1; i < commit_log.size(); i++)
    if (d < 0 && commit_log[i].line == line && commit_log[i].op == request_op(t)) d = i;
    check(d >= 0 && commit_log[d].outcome == OUT_HIT, $sformatf(
          "%s: D commits after W's replay and hits", what));
    if (d >= 0 && commit_log[d].merged) appended++;
  end
  check(d > w, $sformatf("%s: D commits after W", what));
  check(line_fetches(line, t0) == 1, $sformatf("%s: L fetched %0d times", what,
                                              line_fetches(line, t0)));
  if (verbose && d >= 0)
    $display("%s: D complete %0d cycles after W's replay issued, %s", what,
             edge_cycle - (commit_cycle[w] - 4), commit_text(d));
  void'(read_line(l, 12'h9d4, make_user(16'h9d04)));
  wait_idle();
endtask

task automatic test_mshr_free();
  edge_offsets_t seen[5];
  longint replay_time;
  int round = 0;
  u_mem.read_latency = 40;
  u_mem.jitter = 0;
  u_mem.reorder = 0;
  set_backpressure(0);
  maint_irq_only();

  // One chain without D gives the time from A's AR to W's replay issue
  begin
    hs_addr_t l = make_addr(799, 1497);
    int start = commit_log.size();
    int w;
    hs_txn a = read_line(l, 12'h9d0, make_user(16'h9d00));
    cycles(2);
    void'(read_line(l, 12'h9d1, make_user(16'h9d01)));
    cycles(2);
    void'(write_bytes(l + 40, 3, 12'h9d2, make_user(16'h9d02)));
    wait_idle();
    w = find_commit(start, OP_WRITE, line_at(l));
    check(w >= 0, "mshr_free: W of the calibration chain commits");
    replay_time = (w >= 0) ? commit_cycle[w] - 4 - a.t_addr : 60;
  end

  for (int kind = 0; kind < 5; kind++) begin
    int unsigned appended = 0;
    seen[kind] = '0;
    for (int aim = -16; aim <= 8; aim++) begin
      mshr_free_round(kind, (kind == 4) ? aim - 2 : (kind == 0) ? aim : aim - 1, round, replay_time,
                      seen[kind], appended);
      round++;
    end
    $display("mshr_free: %s complete at%s cycles from W's replay issue, appended in %0d of 25",
             edge_kind_name(kind), edge_offsets_text(seen[kind]), appended);
    if (kind < 4)
      check(appended > 0 && appended < 25, $sformatf(
            "mshr_free: %s is appended in some rounds and new in others", edge_kind_name(kind)));
    check(edge_offsets_cover(seen[kind], -4, 4), $sformatf(
          "mshr_free: %s: the sweep covers -4 to +4 cycles around W's replay", edge_kind_name(kind)));
  end
  check_counters();
endtask

// A read and a write of one ID and one line, the AW from 4 cycles before the
// AR to 4 after it. The line hits clean, hits dirty, misses, or belongs to a
// partition without ways, and the write covers a few bytes or the whole
// line. Each commits once, and the read returns the line as of its commit.
task automatic test_same_id_line();
  int round = 0;
  set_backpressure(0);
  reg_write(reg_part(4), 32'h0);
  for (int state = 0; state < 4; state++)
  for (int full = 0; full < 2; full++)
  for (int offset = -4; offset <= 4; offset++) begin
    hs_addr_t l = make_addr(900 + round, (1700 + 3 * round) % NUM_SETS);
    hs_line_t line = line_at(l);
    int part = (state == 3) ? 4 : 0;
    sid_t id = sid_t'(12'h9e0 + round % 4);
    string what = $sformatf("same_id_line state %0d, %s write, AW %0d cycles after AR", state,
                            full ? "full-line" : "partial", offset);
    int start;
    int reads;
    int writes;
    hs_txn r;
    hs_txn w;
    if (state == 0) void'(read_line(l, 12'h9e8, make_user(16'h9e00)));
    if (state == 1) void'(write_line(l, 12'h9e8, make_user(16'h9e00)));
    wait_idle();
    start = commit_log.size();
    fork
      begin
        if (offset < 0) cycles(-offset);
        r = read_line(l, id, make_user(16'h9e01, part));
      end
      begin
        if (offset > 0) cycles(offset);
        w = full ? write_line(l, id, make_user(16'h9e02, part)) :
            write_bytes(l + 8 * (round % 8), 3, id, make_user(16'h9e02, part));
      end
    join
    wait_idle();
    reads = 0;
    writes = 0;
    for (int i = start; i < commit_log.size(); i++)
    if (commit_log[i].line == line && (!commit_log[i].replay || commit_log[i].merged)) begin
      if (commit_log[i].op == OP_READ) reads++;
      if (commit_log[i].op == OP_WRITE) writes++;
    end
    check(reads == 1 && writes == 1, $sformatf("%s: %0d read and %0d write commits", what, reads,
                                               writes));
    check(int'(w.t_addr - r.t_addr) >= offset - 1 && int'(w.t_addr - r.t_addr) <= offset + 1,
          $sformatf("%s: AW %0d cycles after AR", what, w.t_addr - r.t_addr));
    round++;
  end
  check_counters();
endtask

// A pending steal from policy 0 is executed by read Z in one of its leader
// sets, and request F to another line of the same set follows Z by 0 to 9
// cycles, a read or a full-line write. F is the first lookup to read the set's
// new owner, and it must run under the winner. The model checks the policy of
// every commit.
task automatic test_steal_edge();
  int unsigned spacing[int];
  reg_write(REG_STEAL_THRESHOLD, 32);
  for (int round = 0; round < 20; round++) begin
    int gap = round % 10;
    bit write = round >= 10;
    int unsigned sets[$];
    int unsigned set;
    int unsigned second;
    int unsigned winner;
    int unsigned steals_before;
    longint unsigned scheduled;
    hs_addr_t z_addr;
    hs_addr_t f_addr;
    int start;
    int z;
    int f;
    hs_txn t;
    string what = $sformatf("steal_edge: %s %0d cycles after Z", write ? "write" : "read", gap);

    // No steal pending and the scores cleared
    reg_write(REG_LEADERS_MIN, 32'(model.shadow.leader_min));
    model.leaders_of(0, sets);
    check(sets.size() > 2 && model.live_leaders[0] > model.cfg.leader_min, $sformatf(
          "%s: policy 0 has leader sets to lose", what));
    if (sets.size() < 3) break;
    set = sets[0];
    second = sets[sets.size()-1];
    z_addr = make_addr(next_tag(), set);
    f_addr = make_addr(next_tag(), set);

    // A miss in another leader set schedules the steal, and K commits in
    // follower sets let it execute at the next commit in a leader set of 0
    void'(read_line(make_addr(next_tag(), second), 12'h9f0, make_user(16'h9f00)));
    while (!model.steal_pending) @(posedge clk);
    scheduled = model.steal_scheduled_at;
    winner = model.steal_winner;
    for (int i = 0; i < TRAIN_DELAY_K + 2; i++)
    void'(read_line(make_addr(next_tag(), random_follower()), sid_t'(12'h9f1 + i % 4),
                    make_user(16'h9f01)));
    while (model.commit_number < scheduled + TRAIN_DELAY_K + 2) @(posedge clk);
    wait_idle();
    check(model.steal_pending, $sformatf("%s: the steal is still pending", what));

    steals_before = model.steals;
    start = commit_log.size();
    void'(read_line(z_addr, 12'h9f8, make_user(16'h9f08)));
    cycles(gap);
    t = write ? write_line(f_addr, 12'h9f9, make_user(16'h9f09)) :
        read_line(f_addr, 12'h9f9, make_user(16'h9f09));
    wait_idle();
    z = find_commit(start, OP_READ, line_at(z_addr));
    f = find_commit(start, write ? OP_WRITE : OP_READ, line_at(f_addr));
    check(model.steals == steals_before + 1 && model.last_steal_set == set, $sformatf(
          "%s: Z steals set %0d", what, set));
    check(z >= 0 && commit_log[z].policy == 0, $sformatf("%s: Z runs under policy 0", what));
    check(f > z && commit_log[f].policy == winner, $sformatf("%s: F runs under policy %0d", what,
                                                              winner));
    if (z >= 0 && f > z) begin
      int d = int'(commit_cycle[f] - commit_cycle[z]);
      spacing[d] = spacing.exists(d) ? spacing[d] + 1 : 1;
    end
  end
  begin
    string text = "";
    foreach (spacing[d]) text = {text, $sformatf(" %0d (%0d)", d, spacing[d])};
    $display("steal_edge: F commits after Z by%s cycles", text);
    check(spacing.exists(5), "steal_edge: F commits five cycles after Z, the closest the set allows");
  end
  reg_write(REG_STEAL_THRESHOLD, 0);
  check_counters();
endtask

// Read A of L is bypassed, partial write W of L is appended and re-arms the
// MSHR through a partition without ways, so it is written around, and C of L
// is appended behind W: a read, a partial write of the same partition or an
// atomic. C's re-arm must wait for the B of W's write-around, which memory
// releases from 10 to 28 cycles after W's commit. The write-around reaches
// memory about 12 cycles after the commit, so the B comes from the first
// cycle it can, and the OWT entry retires around C's first check at the
// port and while C waits there. C must issue after the B, and its fetch of L
// or its own write-around must follow it. The scoreboard checks that C sees
// W's bytes.
task automatic test_replay_b_edge();
  int round = 0;
  bypass_all(1);
  reg_write(reg_part(1), 32'h0);
  u_mem.read_latency = 40;
  u_mem.write_latency = 1;
  u_mem.jitter = 0;
  u_mem.reorder = 0;
  set_backpressure(0);
  for (int kind = 0; kind < 3; kind++) begin
    edge_offsets_t seen = '0;
    int unsigned late_max = 0;
    for (int lag = 10; lag <= 28; lag++) begin
      hs_addr_t l = merge_addr(1000 + round, 1900 + 3 * round);
      hs_line_t line = line_at(l);
      string what = $sformatf("replay_b_edge: C a %s, B %0d cycles after W's commit",
                              (kind == 0) ? "read" : (kind == 1) ? "partial write" : "atomic", lag);
      int start = commit_log.size();
      longint t0 = cycle;
      int c[$];
      int w;
      int wc;
      longint b_cycle;
      hs_txn t;
      u_mem.hold_b = 1;
      void'(read_line(l, 12'ha00, make_user(16'ha000, 0)));
      cycles(2);
      void'(write_bytes(l + 16, 3, 12'ha01, make_user(16'ha001, 1)));
      wait_write_data();
      case (kind)
        0: t = read_line(l, 12'ha02, make_user(16'ha002, 0));
        1: t = write_bytes(l + 24, 3, 12'ha02, make_user(16'ha002, 1));
        default:
        t = u_req.atomic(atomic_id(12'ha02), l + 32, 3, ATOP_SWAP, make_user(16'ha002, 0),
                         random_bytes());
      endcase

      // W's re-arm commits once A's fill is in
      wc = -1;
      while (wc < 0) begin
        @(posedge clk);
        wc = find_commit(start, OP_WRITE, line);
        if (cycle > t0 + 2000) break;
      end
      check(wc >= 0, $sformatf("%s: W commits", what));
      if (wc < 0) begin
        u_mem.hold_b = 0;
        wait_idle();
        continue;
      end
      while (cycle < commit_cycle[wc] + lag) @(posedge clk);
      @(negedge clk);
      u_mem.hold_b = 0;
      wait_idle();

      w = write_event(line, t0);
      check(w >= 0 && u_mem.write_log[w].b_cycle > 0, $sformatf("%s: W written around", what));
      if (w < 0) continue;
      b_cycle = u_mem.write_log[w].b_cycle;
      edge_offset_mark(seen, int'(b_cycle - commit_cycle[wc]));
      line_commits(start, line, c);
      check(c.size() == 3, $sformatf("%s: %0d commits of L", what, c.size()));
      if (c.size() != 3) continue;
      expect_commit(c[0], OP_READ, COMMIT_NEW, OUT_BYPASS, {what, ", A"});
      expect_commit(c[1], OP_WRITE, COMMIT_MERGED, OUT_NOALLOC, {what, ", W re-arms"});
      check(commit_log[c[2]].merged && commit_log[c[2]].op == request_op(t), $sformatf(
            "%s: C re-arms, %s", what, commit_text(c[2])));
      check(commit_cycle[c[2]] >= b_cycle + 5, $sformatf(
            "%s: C commits at %0d, %0d cycles after W's B", what, commit_cycle[c[2]],
            commit_cycle[c[2]] - b_cycle));
      if (commit_cycle[c[2]] - b_cycle > late_max) late_max = commit_cycle[c[2]] - b_cycle;
      if (kind == 1) begin
        int second = write_event(line, u_mem.write_log[w].aw_cycle + 1);
        check(line_fetches(line, t0) == 1, $sformatf("%s: L fetched once, at %s", what,
                                                     fetch_cycles(line, t0)));
        check(second >= 0 && u_mem.write_log[second].aw_cycle > b_cycle, $sformatf(
              "%s: C's write-around goes out after W's B", what));
      end else
        check(line_fetches(line, t0) == 2 && fetch_start(line, t0, 1) > b_cycle, $sformatf(
              "%s: L fetched again after W's B (fetches at %s, B at %0d)", what,
              fetch_cycles(line, t0), b_cycle));
      round++;
    end
    $display("replay_b_edge: C a %s, W's B at%s cycles after W's commit, C's commit at most %0d cycles after the B",
             (kind == 0) ? "read" : (kind == 1) ? "partial write" : "atomic",
             edge_offsets_text(seen), late_max);
  end
  u_mem.write_latency = 10;
  reg_write(reg_part(1), 32'hffff);
  bypass_all(0);
  check_counters();
endtask

// Twelve reads and writes of warm and fresh lines, queued at once so that
// they go out back to back
task automatic reseed_burst(int round, int part, hs_addr_t warm[8]);
  for (int i = 0; i < 12; i++) begin
    sid_t id = sid_t'(12'ha10 + i % 4);
    hs_addr_t addr = (i % 3 == 2) ? make_addr(3000 + 16 * round + i + 8 * part,
                                              (2100 + i) % NUM_SETS) : warm[i % 8];
    bit [S_USER_W-1:0] user = make_user(16'ha100 + 16'(i % 4));
    if (i % 4 == 3) void'(write_bytes(addr + 8 * (i % 8), 3, id, user));
    else if (i % 4 == 1) void'(u_req.read(id, addr + 32, 0, 5, BURST_INCR, user));
    else void'(read_line(addr, id, user));
  end
endtask

// A re-seed walk holds the address channels and issue. A burst of traffic
// is sent from 6 cycles before the access phase of the CTRL.RESEED write to
// 6 after it, and in other rounds from 6 cycles before the walk's end to 6
// after it. The second kind of round sends nothing before the write, so
// that the drain ahead of the walk takes the same time as in the first round,
// which measures the walk. Every request must complete with the right data, and a commit
// in the old epoch must have issued by the RESEED write's access phase.
task automatic test_reseed_edge();
  hs_addr_t warm[8];
  int walk_length = 0;
  bit [31:0] ctrl;
  edge_offsets_t at_start = '0;
  edge_offsets_t at_end = '0;
  for (int i = 0; i < 8; i++) begin
    warm[i] = make_addr(2900 + i, (2100 + i) % NUM_SETS);
    void'(read_line(warm[i], sid_t'(i), make_user(16'ha100)));
  end
  wait_idle();
  for (int round = -1; round <= 25; round++) begin
    int offset = (round % 13) - 6;
    bit at_walk_end = round >= 13;
    string what = $sformatf("reseed_edge: a burst %0d cycles from the %s", offset,
                            at_walk_end ? "walk's end" : "RESEED write");
    int start = commit_log.size();
    longint reseed_edge;
    longint walk_end = -1;
    longint first_sent;
    longint second_sent;
    bit [31:0] epoch;
    bit [31:0] status;
    ctrl = (32'(model.shadow.force_lru) << CTRL_FORCE_LRU) | (32'h1 << CTRL_RESEED);
    reg_read(REG_EPOCH, epoch);
    start = commit_log.size();
    reseed_edge = -1;
    fork
      begin
        // The write's access phase falls two cycles after the call
        cycles(8);
        u_apb.write(REG_CTRL, ctrl);
        reseed_edge = cycle - 1;
        model.reg_write(REG_CTRL, ctrl);
      end
      begin
        if (round >= 0 && !at_walk_end) begin
          cycles(9 + offset);
          first_sent = cycle + 1;
          reseed_burst(2 * round, 0, warm);
        end
      end
      begin
        // The walk is the first run of ARREADY low longer than 100 cycles
        // after the write, since a burst can hold ARREADY low for a while
        int low = 0;
        while (reseed_edge < 0) @(posedge clk);
        while (walk_end < 0) begin
          @(posedge clk);
          if (s_arready !== 1'b1) low++;
          else if (low > 100) walk_end = cycle;
          else low = 0;
        end
      end
      begin
        if (at_walk_end) begin
          while (reseed_edge < 0) @(posedge clk);
          while (cycle < reseed_edge + walk_length + offset - 1) @(posedge clk);
          second_sent = cycle + 1;
          reseed_burst(2 * round + 1, 1, warm);
        end
      end
    join
    wait_idle();
    do reg_read(REG_STATUS, status); while (status[STATUS_DRAIN] || !status[STATUS_INIT_DONE]);
    if (round < 0) begin
      walk_length = int'(walk_end - reseed_edge);
      $display("reseed_edge: the walk ends %0d cycles after the RESEED write", walk_length);
      continue;
    end
    for (int i = start; i < commit_log.size(); i++)
    if (commit_log[i].epoch == hs_epoch_t'(epoch))
      check(commit_cycle[i] - 4 <= reseed_edge, $sformatf(
            "%s: %s of line %h issues at %0d in the old epoch, after the access phase at %0d", what,
            commit_log[i].op.name(), commit_log[i].line, commit_cycle[i] - 4, reseed_edge));
    if (at_walk_end) edge_offset_mark(at_end, int'(second_sent - walk_end));
    else edge_offset_mark(at_start, int'(first_sent - reseed_edge));
    if (verbose)
      $display("%s: RESEED at %0d, walk end at %0d", what, reseed_edge, walk_end);
  end
  $display("reseed_edge: first ARVALID of a burst at%s cycles from the RESEED access phase",
           edge_offsets_text(at_start));
  $display("reseed_edge: and at%s cycles from the first ARREADY after the walk",
           edge_offsets_text(at_end));
  check(edge_offsets_cover(at_start, -4, 4) && edge_offsets_cover(at_end, -4, 4),
        "reseed_edge: the bursts start at every cycle from -4 to +4 around both edges");
  check_counters();
endtask

// Dispatch
task automatic run_edge_test(string name, output bit found);
  found = 1;
  case (name)
    "b_edge":           test_b_edge();
    "stream_shapes":    test_stream_shapes();
    "reset_first_port": test_reset_first_port();
    "mshr_free":        test_mshr_free();
    "same_id_line":     test_same_id_line();
    "steal_edge":       test_steal_edge();
    "replay_b_edge":    test_replay_b_edge();
    "reseed_edge":      test_reseed_edge();
    default:            found = 0;
  endcase
endtask
