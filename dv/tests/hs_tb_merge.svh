// MSHR merging, included in module tb. Each case uses lines of its own sets,
// and the data of every access is checked by the scoreboard.

// How a commit came about, from its replay and merge fields
typedef enum {
  COMMIT_NEW,
  COMMIT_REPLAY,
  COMMIT_MERGED,
  COMMIT_FROM_FILL
} commit_kind_e;

function automatic commit_kind_e commit_kind(int i);
  if (commit_log[i].from_fill) return COMMIT_FROM_FILL;
  if (commit_log[i].merged) return COMMIT_MERGED;
  if (commit_log[i].replay) return COMMIT_REPLAY;
  return COMMIT_NEW;
endfunction

// Sets past the layout build's 256 wrap around
function automatic hs_addr_t merge_addr(longint unsigned tag, int unsigned set);
  return make_addr(tag, set % NUM_SETS);
endfunction

// Commit log entries of a line from a start index, in commit order
function automatic void line_commits(int start, hs_line_t line, ref int found[$]);
  found.delete();
  for (int i = start; i < commit_log.size(); i++) if (commit_log[i].line == line) found.push_back(i);
endfunction

// Reads of a line that memory took at or after a cycle
function automatic int unsigned line_fetches(hs_line_t line, longint after);
  int unsigned n = 0;
  foreach (u_mem.read_log[i])
  if (u_mem.read_log[i].line == line && u_mem.read_log[i].ar_cycle >= after) n++;
  return n;
endfunction

// Read address cycles of a line's fetches at or after a cycle, for messages
function automatic string fetch_cycles(hs_line_t line, longint after);
  string text = "";
  foreach (u_mem.read_log[i])
  if (u_mem.read_log[i].line == line && u_mem.read_log[i].ar_cycle >= after)
    text = {text, (text == "") ? "" : " ", $sformatf("%0d", u_mem.read_log[i].ar_cycle)};
  return (text == "") ? "none" : text;
endfunction

task automatic check_fetches(hs_line_t line, longint after, int unsigned expected, string what);
  check(line_fetches(line, after) == expected, $sformatf(
        "%s: L fetched %0d times, AR at %s", what, line_fetches(line, after),
        fetch_cycles(line, after)));
endtask

// Read address cycle of the k-th fetch of a line at or after a cycle
function automatic longint fetch_start(hs_line_t line, longint after, int k = 0);
  foreach (u_mem.read_log[i])
  if (u_mem.read_log[i].line == line && u_mem.read_log[i].ar_cycle >= after) begin
    if (k == 0) return u_mem.read_log[i].ar_cycle;
    k--;
  end
  return -1;
endfunction

function automatic string commit_text(int i);
  return $sformatf("%s %s %s predicted %0d %s at %0d", commit_log[i].op.name(),
                   commit_kind(i).name(), commit_log[i].outcome.name(), commit_log[i].predicted,
                   commit_log[i].resp.name(), commit_cycle[i]);
endfunction

// A read and a write that reach the bank together may enter its queue in
// either order, so a read meant to follow a write is sent once the write's
// last W beat is taken and the write can have entered the queue.
task automatic wait_write_data();
  while (u_req.aw_queue.size() > 0 || u_req.awvalid_o || u_req.w_queue.size() > 0 ||
         u_req.w_current != null)
  @(posedge clk);
  cycles(4);
endtask

// The request has reached the slice, and a few cycles more give the next one
// a later arrival at the tag bank
task automatic sent_and_settled(hs_txn t, int settle);
  while (t.t_addr == 0) @(posedge clk);
  cycles(settle);
endtask

// Every predicted miss bypasses, or the reset threshold is back
task automatic bypass_all(bit on);
  for (int p = 0; p < NUM_POLICIES; p++)
  reg_write(reg_pol(p, POL_T_BYPASS), on ? 32'hffff_f000 : 32'd96);
endtask

task automatic expect_commit(int i, hs_op_e op, commit_kind_e kind, hs_outcome_e outcome,
                             string what);
  check(i >= 0 && i < commit_log.size(), $sformatf("%s: committed", what));
  if (i < 0 || i >= commit_log.size()) return;
  check(commit_log[i].op == op && commit_kind(i) == kind && commit_log[i].outcome == outcome,
        $sformatf("%s: %s, expected %s %s %s", what, commit_text(i), op.name(), kind.name(),
                  outcome.name()));
endtask

// Reads B and C merge onto a fill predicted to bypass and are served from
// it. In the later rounds a full-line write D and a read E follow them: D
// stops the serving and re-arms the MSHR, and E hits the line D wrote, so
// the line is fetched once.
task automatic test_merge_bypass();
  bypass_all(1);
  u_mem.read_latency = 100;
  for (int round = 0; round < 4; round++) begin
    hs_addr_t l = merge_addr(70 + round, 700 + 3 * round);
    hs_line_t line = line_at(l);
    int start = commit_log.size();
    longint t0 = cycle;
    int c[$];
    hs_txn a;
    hs_txn b;
    hs_txn cr;
    a = read_line(l, 12'h700, make_user(16'h7000));
    cycles(2 + round);
    b  = read_line(l, 12'h700, make_user(16'h7001));
    cr = read_half(l + 32, 12'h701, make_user(16'h7002));
    if (round >= 2) begin
      sent_and_settled(cr, 4);
      void'(write_line(l, 12'h702, make_user(16'h7003)));
      wait_write_data();
      void'(read_line(l, 12'h703, make_user(16'h7004)));
    end
    wait_idle();
    line_commits(start, line, c);
    check(c.size() == (round >= 2 ? 5 : 3), $sformatf(
          "round %0d: %0d commits of L", round, c.size()));
    check_fetches(line, t0, 1, $sformatf("round %0d", round));
    if (c.size() < 3) continue;
    expect_commit(c[0], OP_READ, COMMIT_NEW, OUT_BYPASS, $sformatf("round %0d A", round));
    expect_commit(c[1], OP_READ, COMMIT_FROM_FILL, OUT_BYPASS, $sformatf(
                  "round %0d B served", round));
    expect_commit(c[2], OP_READ, COMMIT_FROM_FILL, OUT_BYPASS, $sformatf(
                  "round %0d C served", round));
    check(commit_log[c[1]].predicted && commit_log[c[2]].predicted, $sformatf(
          "round %0d: served reads are predicted", round));
    check(b.t_first > a.t_last, $sformatf("round %0d: B's R follows A's", round));
    if (c.size() == 5) begin
      expect_commit(c[3], OP_WRITE, COMMIT_MERGED, OUT_MISS, $sformatf("round %0d D re-arms", round));
      expect_commit(c[4], OP_READ, COMMIT_MERGED, OUT_HIT, $sformatf(
                    "round %0d E hits D's line", round));
    end
  end
  bypass_all(0);
  check_counters();
endtask

// Nine reads of one line: the ninth waits for a free target slot while
// reads of other lines pass it
task automatic test_merge_full();
  u_mem.read_latency = 300;
  for (int round = 0; round < 2; round++) begin
    hs_addr_t l = merge_addr(80 + round, 720 + round);
    hs_line_t line = line_at(l);
    int start = commit_log.size();
    longint t0 = cycle;
    int c[$];
    int others_before = 0;
    hs_txn other[8];
    if (round == 1) bypass_all(1);
    for (int i = 0; i < 9; i++) void'(read_line(l, sid_t'(12'h710 + i), make_user(16'h7100)));
    for (int i = 0; i < 8; i++)
    other[i] = read_line(merge_addr(81, 730 + i), sid_t'(12'h720 + i), make_user(16'h7101));
    wait_idle();
    line_commits(start, line, c);
    check(c.size() == 9, $sformatf("round %0d: %0d commits of L", round, c.size()));
    for (int i = 0; i < 8; i++)
    if (c.size() == 9 && find_commit(start, OP_READ, line_at(other[i].addr)) < c[8])
      others_before++;
    check(others_before == 8, $sformatf(
          "round %0d: %0d reads of other lines commit before the ninth", round, others_before));
    check_fetches(line, t0, (round == 0 ? 1 : 2), $sformatf("round %0d", round));
    if (c.size() != 9) continue;
    for (int i = 1; i < 8; i++)
    expect_commit(c[i], OP_READ, round == 0 ? COMMIT_MERGED : COMMIT_FROM_FILL,
                  round == 0 ? OUT_HIT : OUT_BYPASS, $sformatf("round %0d target %0d", round, i));
    // The ninth may take a slot that a replay freed, or issue after the free
    check(commit_kind(c[8]) == COMMIT_NEW || commit_kind(c[8]) == COMMIT_MERGED, $sformatf(
          "round %0d ninth: %s", round, commit_text(c[8])));
    expect_commit(c[8], OP_READ, commit_kind(c[8]), round == 0 ? OUT_HIT : OUT_BYPASS, $sformatf(
                  "round %0d ninth", round));
  end
  bypass_all(0);
  check_counters();
endtask

// Reads and writes of several IDs merged onto one allocating fill. Each
// replays once into the filled way, and the scoreboard checks the data and
// the response order of every ID.
task automatic test_merge_ids();
  u_mem.read_latency = 100;
  for (int round = 0; round < 6; round++) begin
    hs_addr_t l = merge_addr(90 + round, 740 + round);
    hs_line_t line = line_at(l);
    int start = commit_log.size();
    longint t0 = cycle;
    int c[$];
    int n = 1;
    void'(read_line(l, 12'h730, make_user(16'h7300)));
    cycles(3);
    for (int i = 0; i < 7; i++) begin
      sid_t id = sid_t'(12'h730 + $urandom_range(3));
      hs_txn t = random_burst($urandom_range(1), l, id, make_user(16'h7301), 0);
      if (t.legal && !t.no_bytes) n++;
    end
    wait_idle();
    line_commits(start, line, c);
    check(c.size() == n, $sformatf(
          "round %0d: %0d commits of L for %0d requests", round, c.size(), n));
    check_fetches(line, t0, 1, $sformatf("round %0d", round));
    if (c.size() > 0)
      expect_commit(c[0], OP_READ, COMMIT_NEW, OUT_MISS, $sformatf("round %0d primary", round));
    for (int i = 1; i < c.size(); i++)
    check(commit_kind(c[i]) == COMMIT_MERGED && commit_log[c[i]].outcome == OUT_HIT, $sformatf(
          "round %0d commit %0d of L replays into the filled way: %s", round, i, commit_text(c[i])));
  end
  check_counters();
endtask

// Read B and partial write C merge onto a fill that fails and get SLVERR.
// Read D arrives from 0 to 27 cycles after the failing beat, around the
// invalidate's commit, and re-arms the MSHR or misses after it.
task automatic test_merge_fill_error();
  int before_inval = 0;
  int after_inval = 0;
  u_mem.read_latency = 100;
  for (int k = 0; k < 56; k++) begin
    int unsigned delay = k % 28;
    bit bypassed = k >= 28;
    int unsigned failing_beat = delay % 2;
    hs_addr_t l = merge_addr(100 + k, 760 + k);
    hs_line_t line = line_at(l);
    int start = commit_log.size();
    longint t0 = cycle;
    longint error_cycle;
    int inval;
    int d_commit = -1;
    int c[$];
    hs_txn b;
    hs_txn cw;
    hs_txn d;
    if (k == 0 || k == 28) bypass_all(bypassed);
    u_mem.fail_resp = RESP_SLVERR;
    u_mem.fail_next_read[line] = BEATS_PER_LINE'(1 << failing_beat);
    void'(read_line(l, 12'h740, make_user(16'h7400)));
    cycles(2);
    b  = read_line(l, 12'h741, make_user(16'h7401));
    cw = write_bytes(l + 8, 3, 12'h742, make_user(16'h7402));
    // The failing beat is the fill's last for beat 1 and its first for beat 0
    while (fetch_done(line, t0) < 0) @(posedge clk);
    error_cycle = fetch_done(line, t0) - (failing_beat == 0 ? 1 : 0);
    while (cycle < error_cycle + delay) @(posedge clk);
    d = read_line(l, 12'h743, make_user(16'h7403));
    wait_idle();
    check(b.expect_error, $sformatf("case %0d: B gets SLVERR", k));
    check(cw.expect_error, $sformatf("case %0d: C gets SLVERR", k));
    check(!d.expect_error && d.error_half == '0, $sformatf("case %0d: D gets OKAY", k));
    check_fetches(line, t0, 2, $sformatf("case %0d", k));
    inval = find_commit(start, OP_FILL_INVAL, line);
    line_commits(start, line, c);
    for (int i = c.size() - 1; i >= 0; i--) if (c[i] == inval) c.delete(i);
    check(c.size() == 4, $sformatf(
          "case %0d: %0d commits of L besides the invalidate", k, c.size()));
    // B and C reach the bank in either order
    if (c.size() >= 3) begin
      for (int i = 1; i <= 2; i++)
      check(commit_kind(c[i]) == COMMIT_FROM_FILL && commit_log[c[i]].outcome == OUT_NOALLOC &&
            !commit_log[c[i]].predicted && commit_log[c[i]].resp == RESP_SLVERR, $sformatf(
            "case %0d: commit %0d of L is an error completion, %s", k, i, commit_text(c[i])));
      check(commit_log[c[1]].op != commit_log[c[2]].op, $sformatf(
            "case %0d: B and C complete, %s and %s", k, commit_text(c[1]), commit_text(c[2])));
    end
    check(bypassed == (inval < 0), $sformatf("case %0d: invalidate only after an allocation", k));
    if (c.size() > 0) d_commit = c[$];
    check(d_commit > inval, $sformatf("case %0d: D commits last", k));
    if (d_commit >= 0)
      check(commit_kind(d_commit) == COMMIT_NEW || commit_kind(d_commit) == COMMIT_MERGED,
            $sformatf("case %0d: D re-arms or misses, %s", k, commit_text(d_commit)));
    if (inval >= 0) begin
      if (d.t_addr < commit_cycle[inval]) before_inval++;
      else after_inval++;
    end
  end
  bypass_all(0);
  $display("merge_fill_error: D's AR before the invalidate in %0d cases, after in %0d",
           before_inval, after_inval);
  check(before_inval > 0 && after_inval > 0, "D's arrival covers both sides of the invalidate");
  check_counters();
endtask

// Read B of L arrives from 12 cycles before to 12 after A's last fill beat,
// with A allocating and with A bypassed. An append in the cycle the MSHR
// would free must not be lost.
task automatic test_merge_free_race();
  int merged = 0;
  int served = 0;
  int plain = 0;
  longint fill_time;
  u_mem.read_latency = 100;
  u_mem.jitter = 0;
  // One fetch measures the time from the AR handshake to the last fill beat
  begin
    hs_addr_t l = merge_addr(130, 800);
    longint t0 = cycle;
    hs_txn a = read_line(l, 12'h750, make_user(16'h7500));
    wait_idle();
    fill_time = fetch_done(line_at(l), t0) - a.t_addr;
  end
  for (int k = 0; k < 50; k++) begin
    int offset = (k % 25) - 12;
    bit bypassed = k >= 25;
    hs_addr_t l = merge_addr(131 + k, 802 + k);
    hs_line_t line = line_at(l);
    int start = commit_log.size();
    longint t0 = cycle;
    int c[$];
    hs_txn a;
    hs_txn b;
    if (k == 0 || k == 25) bypass_all(bypassed);
    a = read_line(l, 12'h751, make_user(16'h7501));
    while (a.t_addr == 0) @(posedge clk);
    while (cycle < a.t_addr + fill_time + offset) @(posedge clk);
    b = read_line(l, 12'h752, make_user(16'h7502));
    wait_idle();
    line_commits(start, line, c);
    check(c.size() == 2, $sformatf("offset %0d: %0d commits of L", offset, c.size()));
    if (c.size() != 2) continue;
    case (commit_kind(c[1]))
      COMMIT_NEW:       plain++;
      COMMIT_MERGED:    merged++;
      COMMIT_FROM_FILL: served++;
      default: check(0, $sformatf("offset %0d: B is %s", offset, commit_text(c[1])));
    endcase
    if (!bypassed) begin
      check(commit_kind(c[1]) != COMMIT_FROM_FILL, $sformatf(
            "offset %0d: B served from an allocating fill", offset));
      expect_commit(c[1], OP_READ, commit_kind(c[1]), OUT_HIT, $sformatf(
                    "offset %0d: B hits", offset));
      check(line_fetches(line, t0) == 1, $sformatf("offset %0d: L fetched once", offset));
    end else begin
      expect_commit(c[1], OP_READ, commit_kind(c[1]), OUT_BYPASS, $sformatf(
                    "offset %0d bypassed: B", offset));
      // A served read takes no fetch of its own, and a re-arm or a new miss
      // fetches again
      check(line_fetches(line, t0) == (commit_kind(c[1]) == COMMIT_FROM_FILL ? 1 : 2), $sformatf(
            "offset %0d: L fetched %0d times for %s, AR at %s", offset, line_fetches(line, t0),
            commit_text(c[1]), fetch_cycles(line, t0)));
    end
  end
  bypass_all(0);
  $display("merge_free_race: B merged in %0d cases, served in %0d, after the free in %0d", merged,
           served, plain);
  check(merged > 0 && plain > 0, "the sweep covers B merged and B after the free");
  check_counters();
endtask

// A write merged behind a bypassed read stops the serving and re-arms the
// MSHR. With a partial write the line is fetched again, and a read D merges
// onto the re-armed MSHR while that fetch is out.
task automatic test_merge_rearm();
  bypass_all(1);
  u_mem.read_latency = 100;
  for (int round = 0; round < 4; round++) begin
    bit partial = round % 2;
    hs_addr_t l = merge_addr(190 + round, 880 + round);
    hs_line_t line = line_at(l);
    int start = commit_log.size();
    longint t0 = cycle;
    int c[$];
    hs_txn d;
    void'(read_line(l, 12'h760, make_user(16'h7600)));
    cycles(2);
    if (partial) void'(write_bytes(l + 8, 3, 12'h761, make_user(16'h7601)));
    else void'(write_line(l, 12'h761, make_user(16'h7601)));
    wait_write_data();
    void'(read_line(l, 12'h760, make_user(16'h7602)));
    if (partial) begin
      while (line_fetches(line, t0) < 2 && cycle < t0 + 2000) @(posedge clk);
      cycles(10 * round);
      d = read_line(l, 12'h762, make_user(16'h7603));
    end
    wait_idle();
    line_commits(start, line, c);
    check_fetches(line, t0, (partial ? 2 : 1), $sformatf("round %0d", round));
    check(c.size() == (partial ? 5 : 3), $sformatf("round %0d: %0d commits of L", round, c.size()));
    if (c.size() < 3) continue;
    expect_commit(c[0], OP_READ, COMMIT_NEW, OUT_BYPASS, $sformatf("round %0d A", round));
    expect_commit(c[1], OP_WRITE, COMMIT_MERGED, OUT_MISS, $sformatf("round %0d B re-arms", round));
    if (!partial)
      expect_commit(c[2], OP_READ, COMMIT_MERGED, OUT_HIT, $sformatf("round %0d C", round));
    else if (c.size() == 5) begin
      expect_commit(c[2], OP_WRITE, COMMIT_REPLAY, OUT_HIT, $sformatf("round %0d B replays", round));
      expect_commit(c[3], OP_READ, COMMIT_MERGED, OUT_HIT, $sformatf("round %0d C", round));
      expect_commit(c[4], OP_READ, COMMIT_MERGED, OUT_HIT, $sformatf(
                    "round %0d D on the re-armed MSHR", round));
      check(fetch_start(line, t0, 1) > fetch_done(line, t0), $sformatf(
            "round %0d: the re-arm's AR follows the first fill", round));
    end
  end
  bypass_all(0);
  check_counters();
endtask

// A partial write of a partition without ways re-arms a bypassed MSHR and
// is written around. The read behind it re-arms again and fetches only after
// that write's B.
task automatic test_merge_around();
  bypass_all(1);
  reg_write(reg_part(1), 32'h0);
  u_mem.read_latency = 100;
  for (int round = 0; round < 3; round++) begin
    hs_addr_t l = merge_addr(200 + round, 900 + round);
    hs_line_t line = line_at(l);
    int start = commit_log.size();
    longint t0 = cycle;
    int c[$];
    int w;
    void'(read_line(l, 12'h770, make_user(16'h7700, 0)));
    cycles(2);
    void'(write_bytes(l + 16, 3, 12'h771, make_user(16'h7701, 1)));
    wait_write_data();
    void'(read_line(l, 12'h772, make_user(16'h7702, 0)));
    wait_idle();
    line_commits(start, line, c);
    w = write_event(line, t0);
    check_fetches(line, t0, 2, $sformatf("round %0d", round));
    check(w >= 0 && fetch_start(line, t0, 1) > u_mem.write_log[w].b_cycle, $sformatf(
          "round %0d: the second fetch follows the write's B", round));
    check(c.size() == 3, $sformatf("round %0d: %0d commits of L", round, c.size()));
    if (c.size() != 3) continue;
    expect_commit(c[0], OP_READ, COMMIT_NEW, OUT_BYPASS, $sformatf("round %0d A", round));
    expect_commit(c[1], OP_WRITE, COMMIT_MERGED, OUT_NOALLOC, $sformatf(
                  "round %0d B re-arms", round));
    expect_commit(c[2], OP_READ, COMMIT_MERGED, OUT_BYPASS, $sformatf("round %0d C re-arms", round));
  end
  reg_write(reg_part(1), 32'hffff);
  bypass_all(0);
  check_counters();
endtask

// ID 5 reads A and B of L and then E of a line that hits, and ID 6 reads F
// of L between A and B. The commit offsets give L's order.
task automatic test_merge_id_order();
  u_mem.read_latency = 100;
  for (int round = 0; round < 3; round++) begin
    hs_addr_t l = merge_addr(210 + round, 920 + round);
    hs_addr_t h = merge_addr(220 + round, 930 + round);
    hs_line_t line = line_at(l);
    int start;
    int c[$];
    int e_commit;
    hs_txn a;
    hs_txn b;
    hs_txn e;
    hs_txn f;
    void'(read_line(h, 12'h005, make_user(16'h7800)));
    wait_idle();
    start = commit_log.size();
    a = read_line(l, 12'h005, make_user(16'h7801));
    cycles(1 + round);
    f = read_half(l + 32, 12'h006, make_user(16'h7802));
    b = u_req.read(12'h005, l + 8, 0, 3, BURST_INCR, make_user(16'h7803));
    e = read_line(h, 12'h005, make_user(16'h7804));
    wait_idle();
    line_commits(start, line, c);
    e_commit = find_commit(start, OP_READ, line_at(h));
    check(c.size() == 3, $sformatf("round %0d: %0d commits of L", round, c.size()));
    if (c.size() == 3)
      check(commit_log[c[0]].offset == 0 && commit_log[c[1]].offset == 32 &&
            commit_log[c[2]].offset == 8 && commit_kind(c[1]) == COMMIT_MERGED &&
            commit_kind(c[2]) == COMMIT_MERGED, $sformatf(
            "round %0d: L commits A, then F and B merged", round));
    check(a.t_last < b.t_first && b.t_last < e.t_first, $sformatf(
          "round %0d: ID 5 answers A, B, E", round));
    check(e_commit >= 0 && commit_log[e_commit].outcome == OUT_HIT, $sformatf(
          "round %0d: E hits", round));
    if (c.size() == 3 && e_commit >= 0 && e_commit < c[2])
      $display("merge_id_order: round %0d, E commits before B", round);
  end
  check_counters();
endtask

// 32-byte streaming with merging: the bandwidth figure, and no line read
// twice from memory
task automatic test_merge_stream32();
  longint t0 = cycle;
  int unsigned seen[hs_line_t];
  int unsigned twice = 0;
  test_fig_stream(1);
  foreach (u_mem.read_log[i])
  if (u_mem.read_log[i].ar_cycle >= t0) begin
    hs_line_t line = u_mem.read_log[i].line;
    if (seen.exists(line)) begin
      seen[line]++;
      twice++;
    end else seen[line] = 1;
  end
  $display("merge_stream32: %0d lines fetched, %0d second fetches", seen.size(), twice);
  check(twice == 0, $sformatf("%0d lines fetched more than once", twice));
endtask

// An atomic merges and orders like a write. Round 0: it replays into the
// filled way. Round 1: it stops the serving behind a bypassed read and
// re-arms the MSHR. Round 2: it is a bypassed primary. A read C behind it
// must see its result, so after a fill without a way C re-arms once the
// atomic's write-around is answered.
task automatic test_merge_atomic();
  bit [5:0] load_add = atop_code(ATOP_CLASS_LOAD, 0, AOP_ADD);
  u_mem.read_latency = 100;
  for (int round = 0; round < 3; round++) begin
    hs_addr_t l = merge_addr(240 + round, 950 + round);
    hs_line_t line = line_at(l);
    int start = commit_log.size();
    longint t0 = cycle;
    int c[$];
    int x_at;
    int w;
    hs_txn a;
    hs_txn b;
    hs_txn x;
    hs_txn cr;
    bypass_all(round > 0);
    if (round < 2) begin
      a = read_line(l, 12'h780, make_user(16'h7900));
      cycles(2);
    end
    if (round == 1) begin
      b = read_line(l, 12'h781, make_user(16'h7901));
      sent_and_settled(b, 4);
    end
    x = u_req.atomic(12'h782, l + 8, 3, load_add, make_user(16'h7902), random_bytes());
    wait_write_data();
    cr = read_line(l, 12'h783, make_user(16'h7903));
    wait_idle();
    line_commits(start, line, c);
    x_at = round == 0 ? 1 : round == 1 ? 2 : 0;
    check(c.size() == x_at + 2, $sformatf("round %0d: %0d commits of L", round, c.size()));
    check_fetches(line, t0, (round == 0 ? 1 : round == 1 ? 3 : 2), $sformatf("round %0d", round));
    if (c.size() != x_at + 2) continue;
    case (round)
      0: begin
        expect_commit(c[0], OP_READ, COMMIT_NEW, OUT_MISS, "round 0 A");
        expect_commit(c[1], OP_ATOMIC, COMMIT_MERGED, OUT_HIT, "round 0 atomic replays");
        expect_commit(c[2], OP_READ, COMMIT_MERGED, OUT_HIT, "round 0 C replays");
      end
      1: begin
        expect_commit(c[0], OP_READ, COMMIT_NEW, OUT_BYPASS, "round 1 A");
        expect_commit(c[1], OP_READ, COMMIT_FROM_FILL, OUT_BYPASS, "round 1 B served");
        expect_commit(c[2], OP_ATOMIC, COMMIT_MERGED, OUT_BYPASS, "round 1 atomic re-arms");
        expect_commit(c[3], OP_READ, COMMIT_MERGED, OUT_BYPASS, "round 1 C re-arms");
      end
      default: begin
        expect_commit(c[0], OP_ATOMIC, COMMIT_NEW, OUT_BYPASS, "round 2 atomic");
        expect_commit(c[1], OP_READ, COMMIT_MERGED, OUT_BYPASS, "round 2 C re-arms");
      end
    endcase
    if (round > 0) begin
      w = write_event(line, t0);
      check(w >= 0 && fetch_start(line, t0, line_fetches(line, t0) - 1) >
            u_mem.write_log[w].b_cycle, $sformatf(
            "round %0d: C's fetch follows the atomic's write-around", round));
    end
  end
  bypass_all(0);
  check_counters();
endtask

function automatic void save_scores(ref longint saved[NUM_POLICIES*NUM_POLICIES]);
  for (int p = 0; p < NUM_POLICIES; p++)
  for (int q = 0; q < NUM_POLICIES; q++) saved[p*NUM_POLICIES+q] = model.score[p][q];
endfunction

function automatic bit same_scores(ref longint saved[NUM_POLICIES*NUM_POLICIES]);
  for (int p = 0; p < NUM_POLICIES; p++)
  for (int q = 0; q < NUM_POLICIES; q++) if (saved[p*NUM_POLICIES+q] != model.score[p][q]) return 0;
  return 1;
endfunction

// The model alone, fed the records of merged targets in a leader set. With
// cleared tables every y_out is 0, so each record can be written exactly.
task automatic test_model_merge();
  int unsigned sets[$];
  int unsigned set;
  int unsigned p;
  int unsigned mismatches;
  longint score_before[NUM_POLICIES*NUM_POLICIES];
  hs_commit_t rec;
  hs_line_t line;
  model.reset();
  model.max_reports = 100;
  for (int q = 0; q < NUM_POLICIES; q++) model.reg_write(reg_pol(q, POL_T_BYPASS), 32'hffff_f000);
  model.leaders_of(0, sets);
  set  = sets[0];
  p    = model.set_policy(set);
  line = hs_line_t'({32'd77, SET_W'(set)});

  // Primary read, bypassed
  rec           = '0;
  rec.op        = OP_READ;
  rec.line      = line;
  rec.set       = SET_W'(set);
  rec.pc        = PC_W'(16'h1234);
  rec.policy    = hs_policy_t'(p);
  rec.predicted = 1;
  rec.outcome   = OUT_BYPASS;
  rec.mshr      = MSHR_IDX_W'(3);
  rec.epoch     = hs_epoch_t'(NUM_POLICIES);
  model.commit(rec);
  check(model.mismatches == 0, "primary read agrees");

  // Served read: predicted, pushes the history, scores a miss
  save_scores(score_before);
  rec.replay    = 1;
  rec.merged    = 1;
  rec.from_fill = 1;
  rec.pc        = PC_W'(16'h4321);
  model.commit(rec);
  check(model.mismatches == 0, $sformatf("served read agrees (%0d reports)", model.mismatches));
  check(model.counters[CNT_PRED_BYPASS] == 2, "served read counts as a bypass");
  check(model.predicted_commits == 2, "served read is a predicted commit");
  check(model.hist_pc[1] == 16'h4321, "served read pushes the history");
  check(!same_scores(score_before), "served read in a leader set scores a miss");
  check(model.find_way(line) < 0, "served read allocates nothing");

  // An uncorrectable tag in the set does not make a served read SLVERR
  model.inject_tag_ue(set, 5);
  model.commit(rec);
  check(model.mismatches == 0, "served read beside an uncorrectable tag stays OKAY");

  // Error completions of a write and a read: a commit number and the error
  // counter, nothing else
  save_scores(score_before);
  rec.predicted = 0;
  rec.outcome   = OUT_NOALLOC;
  rec.resp      = RESP_SLVERR;
  rec.pc        = PC_W'(16'h5555);
  for (int k = 0; k < 2; k++) begin
    rec.op = k == 0 ? OP_WRITE : OP_READ;
    model.commit(rec);
  end
  check(model.mismatches == 0, "error completions agree");
  check(model.counters[CNT_ERROR_RESP] == 2, "error completions count as error responses");
  check(model.predicted_commits == 3, "error completions are not predicted commits");
  check(model.hist_pc[1] == 16'h4321, "error completions leave the history");
  check(same_scores(score_before), "error completions do not score");
  check(model.commit_number == 5, "every commit takes a number");

  // Records that break the rules are reported, here only counted
  model.max_reports = 0;
  mismatches = model.mismatches;
  rec.predicted = 1;
  model.commit(rec);
  check(model.mismatches == mismatches + 1, "a predicted error completion is reported");
  mismatches = model.mismatches;
  rec.predicted = 0;
  rec.merged    = 0;
  model.commit(rec);
  check(model.mismatches > mismatches, "from_fill without merged is reported");
  mismatches = model.mismatches;
  rec.merged    = 1;
  rec.op        = OP_WRITE;
  rec.resp      = RESP_OKAY;
  model.commit(rec);
  check(model.mismatches > mismatches, "a write served from the fill is reported");
  model.mismatches = 0;
endtask

// Served reads in leader sets score misses and execute pending steals, so
// the owners that later commits report follow them. Every read misses in a
// leader set of policy 0, and a threshold of 1 schedules a steal at each
// crossing.
task automatic test_merge_steal();
  int unsigned sets[$];
  bypass_all(1);
  reg_write(REG_STEAL_THRESHOLD, 32'd1);
  u_mem.read_latency = 100;
  for (int round = 0; round < 30; round++) begin
    hs_addr_t l;
    model.leaders_of(0, sets);
    if (sets.size() == 0) break;
    l = make_addr(300 + round, sets[round % sets.size()]);
    void'(read_line(l, 12'h790, make_user(16'h7a00 + round)));
    cycles(2);
    void'(read_line(l, 12'h791, make_user(16'h7a40 + round)));
    void'(read_half(l + 32, 12'h792, make_user(16'h7a80 + round)));
    wait_idle();
  end
  $display("merge_steal: %0d steals, %0d of them executed by a served read", model.steals,
           model.steals_by_served);
  check(model.steals > 0, "steals executed");
  check(model.steals_by_served > 0, "a served read executed a steal");
  reg_write(REG_STEAL_THRESHOLD, 32'd0);
  bypass_all(0);
  check_counters();
endtask

// Dispatch
task automatic run_merge_test(string name, output bit found);
  found = 1;
  case (name)
    "merge_bypass":     test_merge_bypass();
    "merge_full":       test_merge_full();
    "merge_ids":        test_merge_ids();
    "merge_fill_error": test_merge_fill_error();
    "merge_free_race":  test_merge_free_race();
    "merge_rearm":      test_merge_rearm();
    "merge_around":     test_merge_around();
    "merge_id_order":   test_merge_id_order();
    "merge_stream32":   test_merge_stream32();
    "merge_atomic":     test_merge_atomic();
    "merge_steal":      test_merge_steal();
    default:            found = 0;
  endcase
endtask
