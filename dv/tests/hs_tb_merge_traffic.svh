// MSHR merging under mixed traffic, fill errors and frees, included in module tb

// Manager port reads with the cycles of their first and last beats
typedef struct {
  hs_line_t line;
  longint   ar_cycle;
  longint   first_beat;
  longint   last_beat;
} port_read_t;

port_read_t  port_reads    [$];
int          port_read_open[int unsigned];

// Commits of merged requests, and of those completed from a fill
int unsigned merged_commits;
int unsigned fill_commits;

always @(posedge clk) begin
  if (rst_n !== 1'b1) port_read_open.delete();
  else begin
    if (m_arvalid === 1'b1 && m_arready === 1'b1) begin
      port_read_open[int'(m_arid)] = port_reads.size();
      port_reads.push_back('{line_of_addr(m_araddr), cycle, -1, -1});
    end
    if (m_rvalid === 1'b1 && m_rready === 1'b1 && port_read_open.exists(int'(m_rid))) begin
      automatic int k = port_read_open[int'(m_rid)];
      if (port_reads[k].first_beat < 0) port_reads[k].first_beat = cycle;
      if (m_rlast === 1'b1) begin
        port_reads[k].last_beat = cycle;
        port_read_open.delete(int'(m_rid));
      end
    end
    for (int b = 0; b < NUM_TAG_BANKS; b++)
    if (dut.commit_valid[b] === 1'b1) begin
      if (dut.commit_rec[b].merged === 1'b1) merged_commits++;
      if (dut.commit_rec[b].from_fill === 1'b1) fill_commits++;
    end
  end
end

// One line in every test's log
function automatic void merge_report();
  $display("merging: %0d commits of merged requests, %0d of them completed from a fill",
           merged_commits, fill_commits);
endfunction

// Reads of a line at the manager port from a cycle on
function automatic int unsigned reads_of(hs_line_t line, longint after);
  int unsigned n = 0;
  foreach (port_reads[i]) if (port_reads[i].line == line && port_reads[i].ar_cycle >= after) n++;
  return n;
endfunction

// The k-th of them, or -1
function automatic int read_of(hs_line_t line, longint after, int k = 0);
  foreach (port_reads[i])
  if (port_reads[i].line == line && port_reads[i].ar_cycle >= after) begin
    if (k == 0) return i;
    k--;
  end
  return -1;
endfunction

// Commits of a line from a start index that are the first of their request:
// not a replay, or a replay of a merged request
function automatic void request_commits(int start, hs_line_t line, ref int found[$]);
  found.delete();
  for (int i = start; i < commit_log.size(); i++)
  if (commit_log[i].line == line && commit_log[i].op inside {OP_READ, OP_WRITE, OP_ATOMIC} &&
      (!commit_log[i].replay || commit_log[i].merged))
    found.push_back(i);
endfunction

function automatic int replay_of(int start, hs_line_t line, hs_op_e op);
  for (int i = start; i < commit_log.size(); i++)
  if (commit_log[i].line == line && commit_log[i].op == op && commit_log[i].replay &&
      !commit_log[i].merged)
    return i;
  return -1;
endfunction

function automatic string describe_commit(int i);
  if (i < 0 || i >= commit_log.size()) return "no commit";
  return $sformatf(
      "%s replay %0d merged %0d from_fill %0d %s predicted %0d %s mshr %0d offset %0d",
      commit_log[i].op.name(),
      commit_log[i].replay,
      commit_log[i].merged,
      commit_log[i].from_fill,
      commit_log[i].outcome.name(),
      commit_log[i].predicted,
      commit_log[i].resp.name(),
      commit_log[i].mshr,
      commit_log[i].offset
  );
endfunction

function automatic hs_op_e request_op(hs_txn t);
  return t.is_atomic ? OP_ATOMIC : t.is_write ? OP_WRITE : OP_READ;
endfunction

task automatic check_commit(int i, hs_op_e op, bit merged, hs_outcome_e outcome, string what);
  bit ok = i >= 0 && i < commit_log.size();
  if (ok)
    ok = commit_log[i].op == op && commit_log[i].merged == merged && commit_log[i].outcome == outcome
        && (commit_log[i].replay || !merged);
  check(ok, $sformatf("%s: %s, expected %s merged %0d %s", what, describe_commit(i), op.name(),
                      merged, outcome.name()));
endtask

// Requests that reach the tag pipeline, in the order they were sent
function automatic void reaching(hs_txn sent[$], ref hs_txn kept[$]);
  kept.delete();
  foreach (sent[i]) if (sent[i].legal && !sent[i].no_bytes) kept.push_back(sent[i]);
endfunction

// One first commit per request, in arrival order, told apart by operation
// and first byte
task automatic check_arrival_order(int found[$], hs_txn requests[$], string what);
  check(found.size() == requests.size(), $sformatf(
        "%s: %0d first commits for %0d requests", what, found.size(), requests.size()));
  for (int i = 0; i < found.size() && i < requests.size(); i++) begin
    hs_commit_t rec = commit_log[found[i]];
    if (rec.op != request_op(requests[i]) || rec.offset != requests[i].addr[OFFSET_W-1:0]) begin
      check(0, $sformatf("%s: commit %0d of the line is %s, expected %s", what, i,
                         describe_commit(found[i]), requests[i].describe()));
      break;
    end
  end
endtask

// A clean by address, after which memory must hold the line's image
task automatic clean_and_compare(hs_addr_t addr, string what);
  bit error;
  bit [31:0] status;
  hs_line_t line = line_at(addr);
  maint_start(MAINT_CLEAN, MAINT_MODE_ADDR, addr, 0, 0, error);
  check(!error, $sformatf("%s: clean started", what));
  maint_wait(0, status, what);
  maint_clear(what);
  wait_idle();
  check(sb.unknown.exists(line) || mem.read(line) == sb.get_image(line), $sformatf(
        "%s: memory holds the line's final data", what));
endtask

// Cycles from a read's AR handshake at the subordinate port to the first and
// last beats of its fetch at the manager port, and from that fetch's AR to its
// last beat, with the present memory settings
task automatic measure_fill(hs_addr_t addr, output longint to_first, output longint to_last,
                            output longint ar_to_last);
  hs_line_t line = line_at(addr);
  longint t0 = cycle;
  hs_txn t = read_line(addr, 12'h9ff, make_user(16'h9ff0));
  int k;
  wait_idle();
  k = read_of(line, t0);
  check(k >= 0 && port_reads[k].last_beat > 0, "the measuring read was fetched");
  if (k < 0) return;
  to_first = port_reads[k].first_beat - t.t_addr;
  to_last = port_reads[k].last_beat - t.t_addr;
  ar_to_last = port_reads[k].last_beat - port_reads[k].ar_cycle;
endtask

// One request of the given kind to a line: 0 read, 1 partial write, 2
// full-line write, 3 atomic
function automatic hs_txn kind_request(int kind, hs_addr_t l, sid_t id,
                                       bit [S_USER_W-1:0] user);
  case (kind)
    0: return read_line(l, id, user);
    1: return write_bytes(l + 8, 3, id, user);
    2: return write_line(l, id, user);
    default: return u_req.atomic(atomic_id(id), l + 16, 3, ATOP_SWAP, user, random_bytes());
  endcase
endfunction

function automatic string kind_name(int kind);
  case (kind)
    0: return "read";
    1: return "partial write";
    2: return "full-line write";
    default: return "atomic";
  endcase
endfunction

// Tests

// Eight requests of four IDs fill one MSHR's target list, and a ninth waits
// at issue for a slot and completes later. Reads of one ID alternate whole
// lines and single halves, so an R burst out of ID order breaks RLAST or the
// data in the scoreboard. Rounds 0 and 1 allocate (a read and a partial write
// as the primary), and in rounds 2 and 3 the primary is bypassed and a
// partial or a full-line write stops the served reads.
typedef enum int {
  NINE_READ,
  NINE_HALF,
  NINE_PARTIAL,
  NINE_FULL
} nine_kind_e;

task automatic test_merge_nine();
  nine_kind_e plan[4][9] = '{
      '{NINE_READ, NINE_PARTIAL, NINE_HALF, NINE_FULL, NINE_READ, NINE_PARTIAL, NINE_HALF, NINE_READ, NINE_READ},
      '{NINE_PARTIAL, NINE_READ, NINE_HALF, NINE_PARTIAL, NINE_READ, NINE_FULL, NINE_HALF, NINE_READ, NINE_PARTIAL},
      '{NINE_READ, NINE_HALF, NINE_READ, NINE_PARTIAL, NINE_HALF, NINE_FULL, NINE_READ, NINE_HALF, NINE_READ},
      '{NINE_READ, NINE_HALF, NINE_FULL, NINE_READ, NINE_PARTIAL, NINE_HALF, NINE_READ, NINE_READ, NINE_HALF}
  };
  // Fetches of the line, and targets served from the first fill
  int unsigned fetches[4] = '{1, 1, 2, 1};
  int unsigned served[4] = '{0, 0, 2, 1};
  u_mem.read_latency = 200;
  u_mem.jitter = 0;
  for (int round = 0; round < 4; round++) begin
    bit bypassed = round >= 2;
    hs_addr_t l = merge_addr(300 + round, 1100 + 7 * round);
    hs_line_t line = line_at(l);
    int start = commit_log.size();
    longint t0 = cycle;
    int first[$];
    int k;
    hs_txn sent[$];
    hs_txn requests[$];
    string what;
    bypass_all(bypassed);
    for (int i = 0; i < 9; i++) begin
      sid_t id = sid_t'(12'h900 + i % 4);
      bit [S_USER_W-1:0] user = make_user(16'h9000 + i);
      hs_txn t;
      case (plan[round][i])
        NINE_READ: t = read_line(l, id, user);
        NINE_HALF: t = read_half(l + 32 * (i % 2), id, user);
        NINE_PARTIAL: t = write_bytes(l + 8 * (i % 8), 3, id, user);
        default: t = write_line(l, id, user);
      endcase
      sent.push_back(t);
      sent_and_settled(t, 3);
    end
    wait_idle();
    what = $sformatf("merge_nine round %0d", round);
    reaching(sent, requests);
    request_commits(start, line, first);
    check_arrival_order(first, requests, what);
    check(reads_of(line, t0) == fetches[round], $sformatf(
          "%s: %0d reads of the line at the manager port, expected %0d", what, reads_of(line, t0),
          fetches[round]));
    if (first.size() != 9) continue;

    // Primary, then seven appended targets on its MSHR
    check_commit(first[0], request_op(requests[0]), 0, bypassed ? OUT_BYPASS : OUT_MISS, $sformatf(
                 "%s primary", what));
    for (int i = 1; i < 8; i++) begin
      hs_outcome_e outcome = OUT_HIT;
      if (i <= served[round]) outcome = OUT_BYPASS;
      else if (bypassed && i == served[round] + 1) outcome = OUT_MISS;
      check_commit(first[i], request_op(requests[i]), 1, outcome, $sformatf("%s target %0d", what, i
                   ));
      check(commit_log[first[i]].mshr == commit_log[first[0]].mshr, $sformatf(
            "%s: target %0d on the primary's MSHR, %s", what, i, describe_commit(first[i])));
      check(commit_log[first[i]].from_fill == (i <= served[round]), $sformatf(
            "%s: target %0d from_fill, %s", what, i, describe_commit(first[i])));
    end

    // The ninth found the list full, so it was not held at the first fill's
    // first beat. It may take a slot freed by a replay or wait for the free.
    k = read_of(line, t0);
    check(commit_log[first[8]].outcome == OUT_HIT, $sformatf(
          "%s: the ninth hits, %s", what, describe_commit(first[8])));
    check(k >= 0 && commit_cycle[first[8]] > port_reads[k].first_beat, $sformatf(
          "%s: the ninth commits after the first fill arrives", what));
  end
  bypass_all(0);
  check_counters();
endtask

// Reads, writes and atomics of several IDs on one line, with the primary
// allocating, bypassed or in a partition without ways. The scoreboard checks
// every R beat, original value and B, then a clean by address must leave the
// line's image in memory.
task automatic test_merge_values(int unsigned rounds = 24);
  int unsigned merged_total = 0;
  int unsigned atomics = 0;
  u_mem.read_latency = 120;
  u_mem.jitter = 10;
  u_mem.reorder = 1;
  reg_write(reg_part(7), 32'h0);
  for (int round = 0; round < rounds; round++) begin
    int placement = round % 3;
    hs_addr_t l = merge_addr(400 + round, 1200 + 5 * round);
    hs_line_t line = line_at(l);
    int start = commit_log.size();
    int count = 5 + $urandom_range(3);
    int first[$];
    int merged = 0;
    hs_txn sent[$];
    hs_txn requests[$];
    string what = $sformatf("merge_values round %0d", round);
    // A predicted bypass goes ahead of a partition without ways
    bypass_all(placement == 1);
    for (int i = 0; i < count; i++) begin
      sid_t id = sid_t'(12'ha00 + $urandom_range(2));
      bit [S_USER_W-1:0] user = make_user(16'ha000 + i, (placement == 2) ? 7 : 0);
      int kind = (i == 0) ? $urandom_range(2) * 4 : $urandom_range(9);
      hs_txn t;
      if (kind < 5) t = random_burst(0, l, id, user, 0);
      else if (kind < 8) t = random_burst(1, l, id, user, 0);
      else begin
        t = random_atomic(l, atomic_id(sid_t'(16 * (round % 8) + i)), user);
        atomics++;
      end
      sent.push_back(t);
      // A write reaches its bank queue once its last W beat is in
      sent_and_settled(t, (t.is_write ? t.len + 1 : 0) + $urandom_range(2, 4));
    end
    wait_idle();
    reaching(sent, requests);
    request_commits(start, line, first);
    check_arrival_order(first, requests, what);
    foreach (first[i]) if (commit_log[first[i]].merged) merged++;
    merged_total += merged;
    if (sb.verbose)
      foreach (first[i]) $display("%s: %s", what, describe_commit(first[i]));
    clean_and_compare(l, what);
  end
  $display("merge_values: %0d merged requests over %0d rounds, %0d atomics, %0d original values checked",
           merged_total, rounds, atomics, sb.atomic_values_checked);
  check(merged_total >= rounds, "requests merged in every round on average");
  reg_write(reg_part(7), 32'hffff);
  bypass_all(0);
  check_counters();
endtask

// A request to the line of a failing fill, sent from 6 cycles before the
// fill's first beat to 33 after it, with an earlier read merged in half of
// the cases. Memory leaves 20 cycles between the two beats, so that a
// request can be appended between them. Sent well before the first beat it
// completes with SLVERR from the fill. Sent after the first beat it re-arms
// the MSHR, after the invalidate when the fill allocated, or finds the MSHR
// freed and misses as a new request. The boundaries get a few cycles of
// slack, because the time from the manager port to the MSHR is the design's.
typedef enum int {
  LATE_ERROR,
  LATE_REARM,
  LATE_NEW,
  LATE_OTHER
} late_class_e;

function automatic late_class_e late_class(int i);
  hs_commit_t rec = commit_log[i];
  if (rec.merged && rec.from_fill && rec.resp == RESP_SLVERR && rec.outcome == OUT_NOALLOC &&
      !rec.predicted)
    return LATE_ERROR;
  if (rec.merged && !rec.from_fill && rec.resp == RESP_OKAY && rec.outcome != OUT_HIT)
    return LATE_REARM;
  if (!rec.replay && rec.resp == RESP_OKAY && rec.outcome != OUT_HIT) return LATE_NEW;
  return LATE_OTHER;
endfunction

task automatic test_merge_error_race();
  int unsigned seen[2][3] = '{default: 0};
  longint to_first;
  longint to_last;
  longint ar_to_last;
  u_mem.read_latency = 100;
  u_mem.jitter = 0;
  u_mem.beat_gap = 20;
  measure_fill(merge_addr(499, 1299), to_first, to_last, ar_to_last);
  for (int k = 0; k < 160; k++) begin
    int offset = (k % 40) - 6;
    int failing_beat = (k / 40) % 2;
    bit bypassed = k >= 80;
    int kind = k % 4;
    bit early_target = (k / 4) % 2;
    hs_addr_t l = merge_addr(500 + k, 1300 + k);
    hs_line_t line = line_at(l);
    int start = commit_log.size();
    longint t0 = cycle;
    int first[$];
    int inval;
    int fetch;
    int unsigned fetches;
    int late;
    longint first_beat;
    longint last_beat;
    late_class_e cls;
    hs_txn a;
    hs_txn d;
    string what;
    if (k == 0 || k == 80) bypass_all(bypassed);
    u_mem.fail_resp = (k % 3 == 0) ? RESP_DECERR : RESP_SLVERR;
    u_mem.fail_next_read[line] = BEATS_PER_LINE'(1 << failing_beat);
    a = read_line(l, 12'hb00, make_user(16'hb000));
    while (a.t_addr == 0) @(posedge clk);
    if (early_target) void'(read_half(l + 32, 12'hb01, make_user(16'hb001)));
    while (cycle + 2 < a.t_addr + to_first + offset) @(posedge clk);
    d = kind_request(kind, l, 12'hb02, make_user(16'hb002));
    wait_idle();
    fetches = reads_of(line, t0);

    // A read of the line afterwards must see no half-written fill
    void'(read_line(l, 12'hb03, make_user(16'hb003)));
    wait_idle();

    what = $sformatf("merge_error_race case %0d (%s, beat %0d fails, %s)", k, kind_name(kind),
                     failing_beat, bypassed ? "bypassed" : "allocating");
    fetch = read_of(line, t0);
    inval = find_commit(start, OP_FILL_INVAL, line);
    request_commits(start, line, first);
    check(first.size() == (early_target ? 4 : 3), $sformatf(
          "%s: %0d first commits of the line", what, first.size()));
    check(fetch >= 0, $sformatf("%s: the line was fetched", what));
    check(bypassed == (inval < 0), $sformatf("%s: an invalidate exactly when the fill allocated",
                                            what));
    if (fetch < 0 || first.size() < 3) continue;
    late = first[first.size()-2];
    first_beat = port_reads[fetch].first_beat;
    last_beat = port_reads[fetch].last_beat;
    cls = late_class(late);
    if (early_target)
      check(late_class(first[1]) == LATE_ERROR, $sformatf(
            "%s: the read merged before the fill completes with SLVERR, %s", what,
            describe_commit(first[1])));
    check(cls != LATE_OTHER, $sformatf("%s: the late request commits as %s", what, describe_commit(
          late)));

    // Appended before the first beat, or after it
    if (d.t_addr + 6 <= first_beat)
      check(cls == LATE_ERROR, $sformatf(
            "%s: sent %0d cycles before the first beat, it completes with SLVERR, %s", what,
            first_beat - d.t_addr, describe_commit(late)));
    if (d.t_addr >= first_beat + 3)
      check(cls != LATE_ERROR, $sformatf(
            "%s: sent %0d cycles after the first beat, it is not a target of the fill, %s", what,
            d.t_addr - first_beat, describe_commit(late)));

    // With the second beat failing, nothing of the fill can issue before it,
    // so a request in between is appended and re-arms
    if (failing_beat == 1 && d.t_addr >= first_beat + 3 && d.t_addr + 4 <= last_beat)
      check(cls == LATE_REARM, $sformatf(
            "%s: sent between the beats, it re-arms the MSHR, %s", what, describe_commit(late)));
    if (inval >= 0) begin
      if (cls == LATE_ERROR)
        check(late < inval, $sformatf("%s: the error completion precedes the invalidate", what));
      else check(late > inval, $sformatf("%s: the late request follows the invalidate", what));
      if (d.t_addr >= commit_cycle[inval] - 2)
        check(cls == LATE_NEW, $sformatf(
              "%s: sent after the invalidate issued, it is a new request, %s", what,
              describe_commit(late)));
    end
    check(fetches == 1 + ((cls != LATE_ERROR && kind != 2) ? 1 : 0), $sformatf(
          "%s: %0d reads of the line at the manager port", what, fetches));
    if (cls != LATE_OTHER) seen[bypassed][cls]++;
  end
  u_mem.beat_gap = 0;
  bypass_all(0);
  $display("merge_error_race: allocating %0d error completions, %0d re-arms, %0d new requests",
           seen[0][LATE_ERROR], seen[0][LATE_REARM], seen[0][LATE_NEW]);
  $display("merge_error_race: bypassed %0d error completions, %0d re-arms, %0d new requests",
           seen[1][LATE_ERROR], seen[1][LATE_REARM], seen[1][LATE_NEW]);
  check(seen[0][LATE_ERROR] > 0 && seen[0][LATE_REARM] > 0 && seen[0][LATE_NEW] > 0,
        "the sweep meets every case after an allocating fill");
  check(seen[1][LATE_ERROR] > 0 && seen[1][LATE_REARM] > 0 && seen[1][LATE_NEW] > 0,
        "the sweep meets every case after a bypassed fill");
  check_counters();
endtask

// A request to the line of a partial write or atomic miss, sent from 10
// cycles before the fill's last beat to 14 after it. Such an MSHR frees when
// its primary's replay issues, so the request is merged before that and is a
// new request after it, and either way it hits after the replay. With the
// atomic bypassed its fill allocates nothing and the atomic is written
// around. The request then must see the atomic's result, so it is never served
// from that fill and fetches the line again after the write-around's B.
task automatic test_merge_free_write();
  int unsigned merged = 0;
  int unsigned plain = 0;
  longint to_first;
  longint to_last;
  longint ar_to_last;
  u_mem.read_latency = 100;
  u_mem.jitter = 0;
  measure_fill(merge_addr(599, 1399), to_first, to_last, ar_to_last);
  for (int k = 0; k < 75; k++) begin
    int offset = (k % 25) - 10;
    int primary_kind = k / 25;
    int kind = (k % 3 == 2) ? 3 : k % 3;
    hs_addr_t l = merge_addr(600 + k, 1400 + k);
    hs_line_t line = line_at(l);
    int start = commit_log.size();
    longint t0 = cycle;
    int first[$];
    int replay;
    int fetch;
    hs_txn a;
    hs_txn d;
    string what;
    if (k == 0 || k == 50) bypass_all(k == 50);
    if (primary_kind == 0) a = write_bytes(l + 40, 3, 12'hc00, make_user(16'hc000));
    else a = u_req.atomic(atomic_id(12'hc00), l + 48, 3, ATOP_SWAP, make_user(16'hc000),
                          random_bytes());
    while (a.t_addr == 0) @(posedge clk);
    while (cycle + 2 < a.t_addr + to_last + offset) @(posedge clk);
    d = kind_request(kind, l, 12'hc02, make_user(16'hc002));
    wait_idle();

    what = $sformatf("merge_free_write case %0d (%s after %s)", k, kind_name(kind),
                     primary_kind == 0 ? "a partial write" : primary_kind == 1 ?
                     "an atomic" : "a bypassed atomic");
    request_commits(start, line, first);
    fetch = read_of(line, t0);
    check(first.size() == 2, $sformatf("%s: %0d first commits of the line", what, first.size()));
    if (first.size() != 2 || fetch < 0) continue;
    if (commit_log[first[1]].merged) merged++;
    else plain++;
    if (primary_kind < 2) begin
      check_commit(first[0], request_op(a), 0, OUT_MISS, $sformatf("%s primary", what));
      replay = replay_of(start, line, request_op(a));
      check(replay > first[0] && replay < first[1], $sformatf(
            "%s: the primary's replay is the next commit of the line", what));
      check_commit(first[1], request_op(d), commit_log[first[1]].merged, OUT_HIT, $sformatf(
                   "%s: the late request hits", what));
      check(reads_of(line, t0) == 1, $sformatf("%s: %0d reads of the line at the manager port",
                                                what, reads_of(line, t0)));
      if (d.t_addr + 6 <= port_reads[fetch].first_beat)
        check(commit_log[first[1]].merged, $sformatf(
              "%s: sent %0d cycles before the first beat, it is merged", what,
              port_reads[fetch].first_beat - d.t_addr));
      if (d.t_addr > port_reads[fetch].last_beat + 12)
        check(!commit_log[first[1]].merged, $sformatf(
              "%s: sent %0d cycles after the last beat, it is a new request", what,
              d.t_addr - port_reads[fetch].last_beat));
    end else begin
      int second = read_of(line, t0, 1);
      int w = -1;
      check_commit(first[0], OP_ATOMIC, 0, OUT_BYPASS, $sformatf("%s primary", what));
      check(!commit_log[first[1]].from_fill, $sformatf(
            "%s: the late request is not served from the atomic's fill, %s", what,
            describe_commit(first[1])));
      check(commit_log[first[1]].outcome != OUT_HIT, $sformatf(
            "%s: the late request misses, %s", what, describe_commit(first[1])));
      check(reads_of(line, t0) == 2, $sformatf("%s: %0d reads of the line at the manager port",
                                                what, reads_of(line, t0)));
      foreach (u_mem.write_log[i])
      if (u_mem.write_log[i].line == line && u_mem.write_log[i].aw_cycle >= t0 && w < 0) w = i;
      check(w >= 0 && second >= 0 && port_reads[second].ar_cycle > u_mem.write_log[w].b_cycle,
            $sformatf("%s: the second read of the line follows the write-around's B", what));
    end
  end
  bypass_all(0);
  $display("merge_free_write: the late request merged in %0d cases, new in %0d", merged, plain);
  check(merged > 0 && plain > 0, "the sweep covers a merge and a request after the free");
  check_counters();
endtask

// Read A of a line is bypassed and a partial write B merges onto its MSHR,
// so B re-arms it with a way and the line is read again. Request C is sent
// from 12 cycles before that second fill's last beat to 12 after it. It is
// merged onto the re-armed MSHR or finds it freed, and either way it hits
// after B's replay.
task automatic test_merge_rearm_race();
  int unsigned merged = 0;
  int unsigned plain = 0;
  longint to_first;
  longint to_last;
  longint ar_to_last;
  u_mem.read_latency = 100;
  u_mem.jitter = 0;
  measure_fill(merge_addr(699, 1499), to_first, to_last, ar_to_last);
  bypass_all(1);
  for (int k = 0; k < 100; k++) begin
    int offset = (k % 25) - 12;
    int kind = k / 25;
    hs_addr_t l = merge_addr(700 + k, 1500 + k);
    hs_line_t line = line_at(l);
    int start = commit_log.size();
    longint t0 = cycle;
    int first[$];
    int replay;
    int second;
    hs_txn a;
    hs_txn b;
    hs_txn c;
    string what = $sformatf("merge_rearm_race case %0d (%s)", k, kind_name(kind));
    a = read_line(l, 12'hd00, make_user(16'hd000));
    sent_and_settled(a, 2);
    b = write_bytes(l + 24, 3, 12'hd01, make_user(16'hd001));
    while (read_of(line, t0, 1) < 0 && cycle < t0 + 2000) @(posedge clk);
    second = read_of(line, t0, 1);
    check(second >= 0, $sformatf("%s: the re-armed MSHR reads the line again", what));
    if (second >= 0) begin
      while (cycle + 2 < port_reads[second].ar_cycle + ar_to_last + offset) @(posedge clk);
      c = kind_request(kind, l, 12'hd02, make_user(16'hd002));
    end
    wait_idle();
    request_commits(start, line, first);
    check(first.size() == 3, $sformatf("%s: %0d first commits of the line", what, first.size()));
    check(reads_of(line, t0) == 2, $sformatf("%s: %0d reads of the line at the manager port", what,
                                              reads_of(line, t0)));
    if (first.size() != 3 || second < 0) continue;
    check_commit(first[0], OP_READ, 0, OUT_BYPASS, $sformatf("%s A", what));
    check_commit(first[1], OP_WRITE, 1, OUT_MISS, $sformatf("%s B re-arms", what));
    replay = replay_of(start, line, OP_WRITE);
    check(replay > first[1] && replay < first[2], $sformatf(
          "%s: B's replay comes between its re-arm and C", what));
    check_commit(first[2], request_op(c), commit_log[first[2]].merged, OUT_HIT, $sformatf(
                 "%s C hits", what));
    check(!commit_log[first[2]].merged || commit_log[first[2]].mshr == commit_log[first[1]].mshr,
          $sformatf("%s: C merged onto the re-armed MSHR, %s", what, describe_commit(first[2])));
    if (commit_log[first[2]].merged) merged++;
    else plain++;
  end
  bypass_all(0);
  $display("merge_rearm_race: C merged onto the re-armed MSHR in %0d cases, new in %0d", merged,
           plain);
  check(merged > 0 && plain > 0, "the sweep covers a merge and a request after the free");
  check_counters();
endtask

// Eight 8-byte reads of one line from three IDs. The first is bypassed or in
// a partition without ways, and the other seven merge onto its MSHR before the
// fill. All eight are answered from one read at the manager port.
task automatic test_merge_bypass_once();
  u_mem.read_latency = 100;
  u_mem.jitter = 0;
  reg_write(reg_part(7), 32'h0);
  for (int round = 0; round < 8; round++) begin
    bit no_way = round % 2;
    int gap = round / 2;
    hs_addr_t l = merge_addr(800 + round, 1600 + 3 * round);
    hs_line_t line = line_at(l);
    int start = commit_log.size();
    longint t0 = cycle;
    int first[$];
    hs_txn requests[$];
    string what = $sformatf("merge_bypass_once round %0d (%s, %0d cycles apart)", round,
                            no_way ? "no way" : "bypassed", gap);
    bypass_all(!no_way);
    for (int i = 0; i < 8; i++) begin
      requests.push_back(u_req.read(sid_t'(12'he00 + i % 3), l + 8 * ((3 * i) % 8), 0, 3,
                                    BURST_INCR, make_user(16'he000 + i, no_way ? 7 : 0)));
      cycles(gap);
    end
    wait_idle();
    request_commits(start, line, first);
    check_arrival_order(first, requests, what);
    check(reads_of(line, t0) == 1, $sformatf("%s: %0d reads of the line at the manager port", what,
                                              reads_of(line, t0)));
    if (first.size() != 8) continue;
    check_commit(first[0], OP_READ, 0, no_way ? OUT_NOALLOC : OUT_BYPASS, $sformatf("%s primary",
                                                                                   what));
    for (int i = 1; i < 8; i++) begin
      hs_commit_t rec = commit_log[first[i]];
      check_commit(first[i], OP_READ, 1, OUT_BYPASS, $sformatf("%s read %0d", what, i));
      check(rec.from_fill && rec.predicted && rec.resp == RESP_OKAY &&
            rec.mshr == commit_log[first[0]].mshr, $sformatf(
            "%s: read %0d served from the fill, %s", what, i, describe_commit(first[i])));
    end
  end
  reg_write(reg_part(7), 32'hffff);
  bypass_all(0);
  check_counters();
endtask

// Random traffic in which policies 0 and 1 bypass every predicted miss and
// memory answers late, so that reads are served from fills and writes and
// atomics re-arm MSHRs far more often than in the other random tests. A few
// fills fail.
task automatic test_merge_random();
  int unsigned merged_before = merged_commits;
  int unsigned fill_before = fill_commits;
  u_mem.read_latency = 80;
  for (int p = 0; p < 2; p++) reg_write(reg_pol(p, POL_T_BYPASS), 32'hffff_f000);
  test_random(2000, 2, 0, 10);
  $display("merge_random: %0d merged commits, %0d of them from a fill",
           merged_commits - merged_before, fill_commits - fill_before);
  check(merged_commits - merged_before >= 100, "at least 100 merged commits");
  check(fill_commits - fill_before >= 20, "at least 20 served reads or error completions");
endtask

// One-beat reads served from a fill and an atomic of the same ID, all
// outstanding at once. A primary of another ID is bypassed on a missing line
// and the reads merge onto it. The atomic hits a line written before, is
// bypassed on a missing line of its own, or stops the serving behind the
// reads on their line. The atomic and the reads are sent in either order
// and a few cycles apart, so its R beat meets theirs both ways round, and
// the scoreboard checks every value.
task automatic test_merge_read_atomic(int unsigned rounds = 72);
  bit [5:0] returning[3] = '{atop_code(ATOP_CLASS_LOAD, 0, AOP_ADD), ATOP_SWAP,
                              atop_code(ATOP_CLASS_LOAD, 1, AOP_EOR)};
  int unsigned served = 0;
  u_mem.read_latency = 100;
  u_mem.jitter = 8;
  bypass_all(1);
  for (int round = 0; round < rounds; round++) begin
    int place = round % 3;
    bit atomic_first = (place != 2) && ((round / 3) % 2 == 1);
    int gap = $urandom_range(6);
    hs_addr_t l = merge_addr(600 + round, 1400 + 3 * round);
    hs_addr_t m = merge_addr(700 + round, 1401 + 3 * round);
    hs_line_t line = line_at(l);
    sid_t id = sid_t'(12'hb00 + round % 4);
    int start = commit_log.size();
    int count = 1 + $urandom_range(2);
    int first[$];
    hs_txn a;
    hs_txn p;
    hs_txn reads[$];
    if (place == 0) begin
      void'(write_line(m, 12'hb20, make_user(16'hb200)));
      wait_idle();
    end
    p = read_line(l, 12'hb10, make_user(16'hb100));
    sent_and_settled(p, 3);
    if (atomic_first) begin
      a = u_req.atomic(id, m + 8 * $urandom_range(7), 3, returning[round % 3], make_user(16'hb300),
                       random_bytes());
      cycles(gap);
    end
    for (int i = 0; i < count; i++) begin
      bit half = $urandom_range(1);
      reads.push_back(half ? u_req.read(id, l + 32 * $urandom_range(1), 0, 5, BURST_INCR,
                                        make_user(16'hb400 + i)) :
                             u_req.read(id, l + 8 * $urandom_range(7), 0, 3, BURST_INCR,
                                        make_user(16'hb400 + i)));
    end
    if (!atomic_first) begin
      if (place == 2) sent_and_settled(reads[$], 3);
      else cycles(gap);
      a = u_req.atomic(id, ((place == 2) ? l : m) + 8 * $urandom_range(7), 3, returning[round % 3],
                       make_user(16'hb300), random_bytes());
    end
    wait_idle();
    request_commits(start, line, first);
    foreach (first[i]) if (commit_log[first[i]].from_fill) served++;
  end
  $display("merge_read_atomic: %0d reads served from a fill, %0d of them answered before commit beside an atomic of their ID",
           served, sb.early_beside_atomic);
  check(served >= rounds, $sformatf("%0d reads served from a fill in %0d rounds", served, rounds));
  check(sb.early_beside_atomic >= rounds / 4, $sformatf(
        "%0d served reads answered beside an atomic of their ID", sb.early_beside_atomic));
  bypass_all(0);
  check_counters();
endtask

// State flips in sets whose missing lines hold merged targets. Each round
// misses on a fresh line, appends reads, a partial write, an atomic or a
// full-line write, and reads behind it, and flips one or two bits of a way's
// state while the fill is outstanding. The first lookups of the damaged row
// are then the list's replays, served reads and re-arms. Every other round
// bypasses, so that reads are served from the fill and the write or atomic
// re-arms. The model checks every decision and the scoreboard every value.
task automatic test_state_merge(int unsigned rounds = 48);
  int unsigned sets[4] = '{120, 121, 122, 123};
  int unsigned repairs = model.state_repairs;
  int unsigned flips = 0;
  int unsigned doubles = 0;
  int unsigned served_before = fill_commits;
  int unsigned merged_before = merged_commits;
  int unsigned count;
  int unsigned errors_before;
  bit [31:0] status;
  u_mem.read_latency = 150;
  u_mem.jitter = 10;
  foreach (sets[s])
  for (int i = 0; i < 6; i++)
  void'(write_line(make_addr(80 + i, sets[s]), 12'hd00, make_user(16'hd000 + 16'(i))));
  wait_idle();
  err_count(errors_before);

  for (int round = 0; round < rounds; round++) begin
    int unsigned set = sets[round % 4];
    bit bypass = (round / 4) % 2;
    int kind = $urandom_range(3);
    hs_addr_t l = make_addr(200 + round, set);
    sid_t id = sid_t'(12'hd10 + round % 3);
    hs_txn p;
    if (round % 4 == 0) bypass_all(bypass);
    p = read_line(l, id, make_user(16'hd100 + 16'(round)));
    sent_and_settled(p, 2);
    fork
      begin
        int unsigned bits[$];
        int unsigned first = $urandom_range(STATE_BIT_PARITY);
        cycles($urandom_range(5, 110));
        bits.push_back(first);
        if ($urandom_range(2) == 0) begin
          bits.push_back((first + 1 + $urandom_range(STATE_BIT_PARITY - 1)) %
                         (STATE_BIT_PARITY + 1));
          doubles++;
        end
        flip_state(set, $urandom_range(NUM_WAYS - 1), bits);
        flips++;
      end
      begin
        hs_txn t = read_half(l + 32 * $urandom_range(1), id, make_user(16'hd200));
        void'(u_req.read(sid_t'(12'hd14), l + 8 * $urandom_range(7), 0, 3, BURST_INCR, make_user(
                         16'hd201)));
        sent_and_settled(t, 3);
        t = kind_request(kind == 0 ? 1 : kind, l, sid_t'(12'hd15 + kind), make_user(16'hd300));
        sent_and_settled(t, t.len + 4);
        void'(read_line(l, id, make_user(16'hd400)));
        void'(read_half(l, sid_t'(12'hd16), make_user(16'hd401)));
      end
    join
    wait_idle();
  end

  // One more access to each set makes every pending repair
  foreach (sets[s]) void'(read_line(make_addr(81, sets[s]), 12'hd17, make_user(16'hd500)));
  wait_idle();
  cycles(10);
  err_count(count);
  reg_read(REG_ERR_STATUS, status);
  $display("state_merge: %0d flips, %0d of them double, %0d repairs, %0d merged commits, %0d served or completed from a fill",
           flips, doubles, model.state_repairs - repairs, merged_commits - merged_before,
           fill_commits - served_before);
  check(model.state_repairs - repairs >= rounds / 2, "most flips were detected and repaired");
  check(fill_commits - served_before >= rounds / 2, "reads were served from fills");
  check(count - errors_before == model.state_repairs - repairs ||
        (count - errors_before < model.state_repairs - repairs &&
         (status & ERR_STATUS_OVERFLOW) != 0), $sformatf(
        "ERR_COUNT grew by %0d for %0d repairs", count - errors_before,
        model.state_repairs - repairs));
  bypass_all(0);
  check_counters();
  model.check_permutations();
endtask

// Memory holds the B of one write-around for 300 cycles, and the re-arm
// behind that write on line A must wait at issue for it. Meanwhile four other
// lines, each with a partial write as primary and two reads appended, get
// their fills. Their replays go through the same replay port and must
// complete without waiting for A's B, each line within 100 cycles of its
// fill. The test prints, per round, the cycles from each fill's last beat to
// its last replay, and from A's fill to its re-arm.
task automatic test_replay_hol(int unsigned rounds = 3);
  localparam int unsigned HOLD = 300;
  // Three replays of one line are spaced by the same-set hold, so with the
  // port's stages and the pipeline they take about 25 cycles
  localparam int unsigned OTHER_BOUND = 100;
  longint worst_other = 0;
  longint worst_blocked = 0;
  u_mem.read_latency = 100;
  u_mem.jitter = 0;
  u_mem.pass_late_b = 1;
  bypass_all(1);
  reg_write(reg_part(1), 32'h0);
  for (int round = 0; round < rounds; round++) begin
    hs_addr_t la = merge_addr(900 + round, 1700 + 9 * round);
    hs_line_t line_a = line_at(la);
    hs_addr_t others[4];
    int start = commit_log.size();
    longint t0 = cycle;
    longint b_cycle;
    longint fill_a;
    longint rearm_a = -1;
    int w;
    int c[$];
    string what = $sformatf("replay_hol round %0d", round);
    hs_txn t;

    // Line A: a bypassed read, a write-around and a read that re-arms
    u_mem.slow_write_line[line_a] = HOLD;
    void'(read_line(la, 12'hc10, make_user(16'hc100, 0)));
    cycles(2);
    t = write_bytes(la + 16, 3, 12'hc11, make_user(16'hc101, 1));
    sent_and_settled(t, 4);
    void'(read_line(la, 12'hc12, make_user(16'hc102, 0)));

    // Other lines: partial writes that allocate, with reads appended, so
    // that their fills arrive while A's write waits for its B
    cycles(40);
    for (int k = 0; k < 4; k++) begin
      others[k] = merge_addr(950 + 4 * round + k, 1701 + 9 * round + k);
      t = write_bytes(others[k] + 8 * k, 3, sid_t'(12'hc20 + k), make_user(16'hc200, 0));
      sent_and_settled(t, 4);
      void'(read_half(others[k], sid_t'(12'hc24 + k), make_user(16'hc201, 0)));
      void'(u_req.read(sid_t'(12'hc28 + k), others[k] + 40, 0, 3, BURST_INCR, make_user(16'hc202, 0)));
    end
    wait_idle();

    w = write_event(line_a, t0);
    check(w >= 0 && u_mem.write_log[w].b_cycle > 0, $sformatf("%s: A's write-around answered", what));
    if (w < 0) continue;
    b_cycle = u_mem.write_log[w].b_cycle;
    fill_a = fetch_done(line_a, t0);
    line_commits(start, line_a, c);
    if (c.size() > 0) rearm_a = commit_cycle[c[$]];
    check(c.size() == 3 && commit_log[c[$]].op == OP_READ && commit_log[c[$]].merged, $sformatf(
          "%s: A's read re-armed (%0d commits of A)", what, c.size()));
    check(rearm_a > b_cycle, $sformatf("%s: A's re-arm at %0d follows its write's B at %0d", what,
                                       rearm_a, b_cycle));
    $display("%s: A's fill done at %0d, write-around B at %0d, re-arm committed at %0d (%0d cycles after the fill)",
             what, fill_a, b_cycle, rearm_a, rearm_a - fill_a);
    if (rearm_a - fill_a > worst_blocked) worst_blocked = rearm_a - fill_a;

    foreach (others[k]) begin
      hs_line_t line = line_at(others[k]);
      longint done = fetch_done(line, t0);
      longint last_replay = -1;
      int replays = 0;
      line_commits(start, line, c);
      foreach (c[i])
      if (commit_log[c[i]].replay) begin
        replays++;
        last_replay = commit_cycle[c[i]];
      end
      check(replays == 3, $sformatf("%s: line %0d has %0d replays, expected 3", what, k, replays));
      $display("%s: line %0d fill done at %0d, last replay committed at %0d (%0d cycles after the fill)",
               what, k, done, last_replay, last_replay - done);
      check(done > 0 && done < b_cycle, $sformatf(
            "%s: line %0d's fill arrived before A's B", what, k));
      check(last_replay > 0 && last_replay < b_cycle, $sformatf(
            "%s: line %0d's replays completed at %0d without waiting for A's B at %0d", what, k,
            last_replay, b_cycle));
      check(last_replay - done <= OTHER_BOUND, $sformatf(
            "%s: line %0d's last replay %0d cycles after its fill, bound %0d", what, k,
            last_replay - done, OTHER_BOUND));
      if (last_replay - done > worst_other) worst_other = last_replay - done;
    end
  end
  $display("replay_hol: other MSHRs' replays done at most %0d cycles after their fills, the blocked re-arm %0d cycles after its fill (B held %0d cycles)",
           worst_other, worst_blocked, HOLD);
  u_mem.pass_late_b = 0;
  reg_write(reg_part(1), 32'hffff);
  bypass_all(0);
  check_counters();
endtask

// Dispatch
task automatic run_merge_traffic_test(string name, output bit found);
  found = 1;
  case (name)
    "merge_nine":        test_merge_nine();
    "merge_values":      test_merge_values();
    "merge_error_race":  test_merge_error_race();
    "merge_free_write":  test_merge_free_write();
    "merge_rearm_race":  test_merge_rearm_race();
    "merge_bypass_once": test_merge_bypass_once();
    "merge_random":      test_merge_random();
    "merge_read_atomic": test_merge_read_atomic();
    "state_merge":       test_state_merge();
    "replay_hol":        test_replay_hol();
    default:             found = 0;
  endcase
endtask
