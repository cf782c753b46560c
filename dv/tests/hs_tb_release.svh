// Accesses timed against the release of an MSHR, a writeback buffer entry or
// a replay's hold, included in module tb

// Cycle in which a request reaches its tag bank's queue: 3 cycles after the
// AR handshake, or 2 after the later of the AW handshake and the last W beat
function automatic longint release_arrival(hs_txn t);
  return request_edge(t) + (t.is_write ? 2 : 3);
endfunction

function automatic int release_latency(int kind);
  return (kind == 0) ? 3 : 2;
endfunction

// First commit of a line from start made for the request with this PC, or -1
function automatic int release_commit_of(int start, hs_line_t line, int unsigned pc);
  for (int i = start; i < commit_log.size(); i++)
  if (commit_log[i].line == line && commit_log[i].pc == PC_W'(pc) &&
      commit_log[i].op inside {OP_READ, OP_WRITE, OP_ATOMIC})
    return i;
  return -1;
endfunction

// Checks that a sweep met every arrival offset of a window, and prints it
task automatic release_cover(edge_offsets_t seen, int low, int high, string what);
  $display("%s: arrivals at%s", what, edge_offsets_text(seen));
  check(edge_offsets_cover(seen, low, high), $sformatf(
        "%s: the sweep reaches the bank in every cycle from %0d to %0d", what, low, high));
endtask

// Read A of L allocates, read B of L is appended and then target T of L, a
// read or a partial write of ID x. T's replay is the last one, so the MSHR
// frees in the cycle it issues. Request D of L from the same ID x, a read
// after a read T and a partial or full-line write after a write T, reaches
// the bank from 3 cycles before that issue to 3 after it. D is appended or
// finds the MSHR freed, and either way it commits after T, hits, and L is
// fetched once. In the second form A is bypassed and B and T are reads
// served from its fill, so the list empties and the MSHR frees as T
// issues. D comes after the fill's first beat and is never served: a read
// or an atomic re-arms the MSHR or misses after the free and is bypassed, a
// write allocates, and L is fetched again unless D writes the whole line.
// This form also sends D from another ID, and an atomic D. The scoreboard
// checks the data and the order of R and B within ID x. mshr_free covers
// D from another ID after replays. An atomic D of T's ID is left out,
// because AXI5 does not let an atomic take the ID of an outstanding
// transaction, and T is outstanding until after the free.
localparam int RELEASE_AIM_FIRST = -9;
localparam int RELEASE_AIM_LAST = 5;

task automatic release_free_chain(hs_addr_t l, int unsigned pc, sid_t id, bit write_last,
                                  output hs_txn a, output hs_txn t);
  a = read_line(l, 12'ha40, make_user(pc));
  cycles(2);
  void'(read_half(l, 12'ha4f, make_user(pc + 1)));
  cycles(2);
  t = write_last ? write_bytes(l + 40, 3, id, make_user(pc + 2)) :
      read_half(l + 32, id, make_user(pc + 2));
endtask

task automatic test_release_free_id();
  longint replay_time[2][2];
  int round = 0;
  u_mem.read_latency = 40;
  u_mem.jitter = 0;
  u_mem.reorder = 0;
  set_backpressure(0);

  for (int bypassed = 0; bypassed < 2; bypassed++) begin
    bypass_all(bypassed);

    // One chain of each kind without D gives the time from A's AR to T's
    // issue
    for (int w = 0; w < 2 - bypassed; w++) begin
      hs_addr_t l = make_addr(1099 - bypassed, (302 + 2 * bypassed + w) % NUM_SETS);
      int start = commit_log.size();
      int tc;
      hs_txn a;
      hs_txn t;
      release_free_chain(l, 16'ha3f0 + 4 * w, 12'ha41, w, a, t);
      wait_idle();
      tc = release_commit_of(start, line_at(l), 16'ha3f2 + 4 * w);
      check(tc >= 0, "release_free_id: T of the calibration chain commits");
      replay_time[bypassed][w] = (tc >= 0) ? commit_cycle[tc] - 4 - a.t_addr : 60;
    end

    for (int kind = 0; kind < 4; kind++)
    for (int same = 0; same < 2; same++) begin
      edge_offsets_t seen = '0;
      int unsigned appended = 0;
      bit write_last = kind != 0 && !bypassed;
      string name = $sformatf("release_free_id: %s of %s ID, %s", kind_name(kind),
                              same ? "T's" : "another", bypassed ? "after served reads" :
                              "after replays");
      if ((same && kind == 3) || (!same && !bypassed)) continue;
      for (int aim = RELEASE_AIM_FIRST; aim <= RELEASE_AIM_LAST; aim++) begin
        hs_addr_t l = make_addr(1100 + round, (310 + 3 * round) % NUM_SETS);
        hs_line_t line = line_at(l);
        int unsigned pc = 16'ha400 + 4 * round;
        sid_t id = sid_t'(12'ha41 + round % 8);
        string what = $sformatf("%s, aim %0d", name, aim);
        int start = commit_log.size();
        longint t0 = cycle;
        int tc;
        int dc;
        hs_txn a;
        hs_txn t;
        hs_txn d;
        release_free_chain(l, pc, id, write_last, a, t);
        while (a.t_addr == 0) @(posedge clk);
        while (cycle < a.t_addr + replay_time[bypassed][write_last] + aim - release_latency(kind) - 1)
          @(posedge clk);
        d = kind_request(kind, l, same ? id : sid_t'(12'ha4e), make_user(pc + 3));
        wait_idle();
        round++;

        tc = release_commit_of(start, line, pc + 2);
        dc = release_commit_of(start, line, pc + 3);
        if (!bypassed) begin
          check(tc >= 0 && commit_log[tc].merged && commit_log[tc].outcome == OUT_HIT, $sformatf(
                "%s: T replays into the filled way", what));
          check(dc > tc && commit_log[dc].outcome == OUT_HIT && commit_log[dc].op == request_op(d),
                $sformatf("%s: D commits after T and hits, %s", what,
                          (dc >= 0) ? commit_text(dc) : "no commit"));
          check(line_fetches(line, t0) == 1, $sformatf("%s: L fetched %0d times", what,
                                                      line_fetches(line, t0)));
        end else begin
          expect_commit(tc, OP_READ, COMMIT_FROM_FILL, OUT_BYPASS, {what, ": T served"});
          check(dc > tc && !commit_log[dc].from_fill && commit_log[dc].op == request_op(d) &&
                commit_log[dc].outcome == ((kind == 0 || kind == 3) ? OUT_BYPASS : OUT_MISS), $sformatf(
                "%s: D commits after T, %s", what, (dc >= 0) ? commit_text(dc) : "no commit"));
          check(line_fetches(line, t0) == ((kind == 2) ? 1 : 2), $sformatf(
                "%s: L fetched %0d times, AR at %s", what, line_fetches(line, t0),
                fetch_cycles(line, t0)));
        end
        if (tc < 0 || dc < 0) continue;
        edge_offset_mark(seen, int'(release_arrival(d) - (commit_cycle[tc] - 4)));
        if (commit_log[dc].merged) appended++;
        if (verbose)
          $display("%s: D reaches the bank %0d cycles after T's issue, %s", what,
                   release_arrival(d) - (commit_cycle[tc] - 4), commit_text(dc));
      end
      release_cover(seen, -3, 3, {name, ", around T's issue"});
      $display("%s: D appended in %0d of %0d rounds", name, appended,
               RELEASE_AIM_LAST - RELEASE_AIM_FIRST + 1);
    end
  end
  bypass_all(0);
  check_counters();
endtask

// Access D to line L in the cycles around the release of L's writeback
// buffer entry, which frees one cycle after its last W beat. In variant 0,
// L is dirty in the only way of partition 1 and full-line write E of another
// line of the set evicts it into a full entry, so the way is free again at
// E's commit and D can allocate it, and memory answers each write within
// two cycles of its last W beat, so a forward taken just before the entry's
// AW lands around the writeback's B (design review row 5). In variant 1, a
// partial write W of L in partition 4, which has no ways, is written around,
// and its B comes as soon, so the entry frees and the write ends together. D is a read, a partial or a full-line write or an
// atomic of another ID, or a read or write with the ID of E or W, and it
// reaches the bank from 8 cycles before the release to 4 after it. An
// atomic keeps to IDs of its own, as AXI5 requires.
//
// What the specification fixes: from the OWT entry's allocation, which
// comes in the cycle before the AW handshake here, D waits at issue for the
// B (hold rule 4), so a D that issues after the AW handshake commits no
// earlier than 5 cycles after the B and fetches L, if it does, after it. A D
// that issues 2 or more cycles before the handshake finds the full entry
// and, if it takes an MSHR, is filled from it with no read of L. After a
// write-around, D issues no earlier than the cycle after the entry's free
// is seen, so its commit is at least 6 cycles after the last W beat. The
// scoreboard checks every value, and memory's own data after the round.
localparam int RELEASE_WBB_FIRST = -8;
localparam int RELEASE_WBB_LAST = 4;

task automatic release_wbb_make(int variant, hs_addr_t l, hs_addr_t other, sid_t id,
                                output hs_txn ref_txn, output longint t0);
  if (variant == 0) begin
    void'(write_line(l, 12'ha50, make_user(16'ha500, 1)));
    wait_idle();
    t0 = cycle;
    ref_txn = write_line(other, id, make_user(16'ha501, 1));
  end else begin
    t0 = cycle;
    ref_txn = write_bytes(l + 8, 3, id, make_user(16'ha502, 4));
  end
endtask

task automatic test_release_wbb_edge();
  longint to_release[2];
  int round = 0;
  int unsigned forwarded[4];
  int unsigned fetched[4];
  u_mem.read_latency = 20;
  u_mem.write_latency = 1;
  u_mem.jitter = 0;
  u_mem.reorder = 0;
  set_backpressure(0);
  reg_write(reg_part(1), 32'h0000_0001);
  reg_write(reg_part(4), 32'h0);

  // One writeback of each variant gives the time from E's or W's edge to
  // the entry's release
  for (int v = 0; v < 2; v++) begin
    hs_addr_t l = make_addr(1499, (1600 + v) % NUM_SETS);
    hs_txn r;
    longint t0;
    int w;
    release_wbb_make(v, l, make_addr(1498, (1600 + v) % NUM_SETS), 12'ha51, r, t0);
    wait_idle();
    w = write_event(line_at(l), t0);
    check(w >= 0 && u_mem.write_log[w].w_cycle > 0, "release_wbb_edge: calibration writeback");
    to_release[v] = (w >= 0) ? u_mem.write_log[w].w_cycle + 1 - request_edge(r) : 20;
    $display("release_wbb_edge: variant %0d, entry released %0d cycles after the request's edge", v,
             to_release[v]);
  end

  foreach (forwarded[k]) begin
    forwarded[k] = 0;
    fetched[k] = 0;
  end
  for (int v = 0; v < 2; v++)
  for (int same = 0; same < 2; same++)
  for (int kind = 0; kind < 4; kind++) begin
    edge_offsets_t seen = '0;
    int unsigned issue_gap_min = 1 << 30;
    string name = $sformatf("release_wbb_edge: variant %0d, %s of %s ID", v, kind_name(kind),
                            same ? "the same" : "another");
    if (same && kind == 3) continue;
    for (int aim = RELEASE_WBB_FIRST - 2; aim <= RELEASE_WBB_LAST + 2; aim++) begin
      int unsigned set = (1610 + 3 * round) % NUM_SETS;
      hs_addr_t l = make_addr(520 + round, set);
      hs_addr_t other = make_addr(1520 + round, set);
      hs_line_t line = line_at(l);
      sid_t ref_id = sid_t'(12'ha51 + round % 4);
      int unsigned part = (v == 0) ? 1 : 4;
      string what = $sformatf("%s, aim %0d", name, aim);
      int start;
      int w;
      int dc;
      longint t0;
      longint freed;
      longint issue;
      hs_txn r;
      hs_txn d;
      release_wbb_make(v, l, other, ref_id, r, t0);
      start = commit_log.size();
      while (request_edge(r) == 0) @(posedge clk);
      while (cycle < request_edge(r) + to_release[v] + aim - release_latency(kind) - 1)
        @(posedge clk);
      d = kind_request(kind, l, same ? ref_id : sid_t'(12'ha5f), make_user(16'ha510, part));
      wait_idle();
      round++;

      w = write_event(line, t0);
      dc = release_commit_of(start, line, 16'ha510);
      check(w >= 0 && u_mem.write_log[w].b_cycle > 0, $sformatf("%s: L written back", what));
      check(dc >= 0, $sformatf("%s: D commits", what));
      if (w < 0 || dc < 0) continue;
      freed = u_mem.write_log[w].w_cycle + 1;
      issue = commit_cycle[dc] - 4;
      edge_offset_mark(seen, int'(release_arrival(d) - freed));
      if (commit_cycle[dc] - u_mem.write_log[w].b_cycle < issue_gap_min)
        issue_gap_min = commit_cycle[dc] - u_mem.write_log[w].b_cycle;

      // Hold rule 4 from the OWT entry on, and the write-around's end
      if (issue >= u_mem.write_log[w].aw_cycle)
        check(issue > u_mem.write_log[w].b_cycle, $sformatf(
              "%s: D issues at %0d after L's AW at %0d, before its B at %0d", what, issue,
              u_mem.write_log[w].aw_cycle, u_mem.write_log[w].b_cycle));
      if (v == 1)
        check(issue >= freed + 1 && issue > u_mem.write_log[w].b_cycle, $sformatf(
              "%s: D issues at %0d, the write-around's entry freed at %0d and its B at %0d", what,
              issue, freed, u_mem.write_log[w].b_cycle));
      foreach (u_mem.read_log[i])
      if (u_mem.read_log[i].line == line && u_mem.read_log[i].ar_cycle >= t0)
        check(u_mem.read_log[i].ar_cycle > u_mem.write_log[w].b_cycle, $sformatf(
              "%s: L fetched at %0d, before its B at %0d", what, u_mem.read_log[i].ar_cycle,
              u_mem.write_log[w].b_cycle));

      // A full entry forwards to a D that takes an MSHR before the AW
      if (v == 0 && kind != 2) begin
        bit fills = commit_log[dc].outcome != OUT_HIT &&
            !(commit_log[dc].op == OP_WRITE && commit_log[dc].outcome == OUT_NOALLOC);
        bit from_entry = fills && line_fetches(line, t0) == 0;
        if (from_entry) forwarded[kind]++;
        else if (fills) fetched[kind]++;
        if (issue <= u_mem.write_log[w].aw_cycle - 2)
          check(from_entry, $sformatf(
                "%s: D issues at %0d, before L's AW at %0d, and is filled from the entry, %s, %0d reads of L",
                what, issue, u_mem.write_log[w].aw_cycle, commit_text(dc), line_fetches(line, t0)));
        if (issue >= u_mem.write_log[w].aw_cycle)
          check(!from_entry, $sformatf("%s: D issues after L's AW and is not filled from the entry",
                                       what));
      end
      if (verbose)
        $display("%s: D at the bank %0d, AW %0d, last W %0d, B %0d, D issues %0d, %s", what,
                 release_arrival(d), u_mem.write_log[w].aw_cycle, u_mem.write_log[w].w_cycle,
                 u_mem.write_log[w].b_cycle, issue, commit_text(dc));

      // L leaves the set, and memory must then hold its newest data
      if (v == 0) begin
        void'(read_line(make_addr(2520 + round, set), 12'ha5e, make_user(16'ha511, 1)));
        wait_idle();
      end
      check(sb.unknown.exists(line) || mem.read(line) == sb.get_image(line), $sformatf(
            "%s: memory holds L's newest data", what));
    end
    release_cover(seen, RELEASE_WBB_FIRST, RELEASE_WBB_LAST, $sformatf(
                  "%s, from the entry's release", name));
    $display("%s: the earliest commit %0d cycles after L's B", name, issue_gap_min);
  end
  for (int kind = 0; kind < 4; kind++)
  if (kind != 2) begin
    $display("release_wbb_edge: %s filled from the entry in %0d rounds and from memory in %0d",
             kind_name(kind), forwarded[kind], fetched[kind]);
    check(forwarded[kind] > 0 && fetched[kind] > 0, $sformatf(
          "release_wbb_edge: %s meets both sides of the entry's AW", kind_name(kind)));
  end
  reg_write(reg_part(1), 32'hffff);
  reg_write(reg_part(4), 32'hffff);
  u_mem.write_latency = 10;
  check_counters();
endtask

// Appends around the list going full and around a re-arm.
//
// Full: read A of L allocates and waits 120 cycles for its fill, reads T1 to
// T6 of L are appended, and then T7, a read or a partial write of ID y,
// fills the list. X of L, a read, a partial or full-line write or an atomic,
// of ID y or of another ID, reaches the bank 1 to 4 cycles after T7, so
// that it meets the list in the cycle it becomes full and in the cycles
// after. A full-line write behind a partial write T7 takes the same AW and
// W channels and cannot come closer than 3 cycles, so its window starts
// there. A read whose AR is taken with T7's AW may queue either way round. X waits, and is appended once a replay has made room or issues
// after the free. Every access commits in arrival order and hits.
//
// Re-arm: read A of L is bypassed, and partial write W of L, of ID y, is
// appended, so after the fill W re-arms the MSHR with a way and L is fetched
// again. X of L reaches the bank from 3 cycles before the re-arm's issue to
// 3 after it, while W leaves the list and takes the primary's place. X is
// never served from the first fill, because it comes after W, so it is
// appended and replays into the way after W's replay. meet_list_full and
// meet_served_slot cover reads of another ID at both edges.
localparam int unsigned RELEASE_FULL_LATENCY = 120;

// Smallest offset after T7 that a sweep met. A full-line write behind a
// partial write on the same channels cannot come closer than its second W
// beat allows.
function automatic int first_gap(edge_offsets_t seen);
  for (int o = 1; o <= 8; o++) if (seen[o+16]) return o;
  return 1;
endfunction

task automatic test_release_list_full();
  int round = 0;
  u_mem.read_latency = RELEASE_FULL_LATENCY;
  u_mem.jitter = 0;
  u_mem.reorder = 0;
  set_backpressure(0);
  for (int last_kind = 0; last_kind < 2; last_kind++)
  for (int kind = 0; kind < 4; kind++)
  for (int same = 0; same < 2; same++) begin
    edge_offsets_t seen = '0;
    string name = $sformatf("release_list_full: %s after a %s T7, %s ID", kind_name(kind),
                            kind_name(last_kind), same ? "the same" : "another");
    if (same && kind == 3) continue;
    for (int gap = 0; gap <= 5; gap++) begin
      hs_addr_t l = make_addr(1700 + round, (400 + 3 * round) % NUM_SETS);
      hs_line_t line = line_at(l);
      int unsigned pc = 16'hb000 + 16 * round;
      sid_t y = sid_t'(12'ha61 + round % 8);
      string what = $sformatf("%s, gap %0d", name, gap);
      int start = commit_log.size();
      longint t0 = cycle;
      int c[8];
      int xc;
      int offset;
      int gap_seen;
      hs_txn a;
      hs_txn t7;
      hs_txn x;
      a = read_line(l, 12'ha60, make_user(pc));
      sent_and_settled(a, 2);
      for (int i = 1; i <= 6; i++) begin
        hs_txn t = read_half(l + hs_addr_t'(32 * (i % 2)), 12'ha6f, make_user(pc + i));
        sent_and_settled(t, 1);
      end
      cycles(3);
      t7 = kind_request(last_kind, l, y, make_user(pc + 7));
      offset = gap + release_latency(last_kind) - release_latency(kind);
      if (offset > 0) cycles(offset);
      x = kind_request(kind, l, same ? y : sid_t'(12'ha6e), make_user(pc + 8));
      wait_idle();
      round++;

      // A read and a write whose AR and AW are taken in one cycle may queue
      // in either order, and then X may be the one that fills the list
      for (int i = 0; i < 8; i++) c[i] = release_commit_of(start, line, pc + i);
      xc = release_commit_of(start, line, pc + 8);
      gap_seen = int'(release_arrival(x) - release_arrival(t7));
      if (x.is_write != t7.is_write && x.t_addr == t7.t_addr) gap_seen = 0;
      expect_commit(c[0], OP_READ, COMMIT_NEW, OUT_MISS, {what, ": A"});
      for (int i = 1; i < 8; i++) begin
        check(c[i] > c[i-1] || (i == 7 && gap_seen <= 0 && c[i] > c[i-2]), $sformatf(
              "%s: T%0d commits after the one before", what, i));
        if (c[i] >= 0 && i < 7)
          check(commit_log[c[i]].merged && commit_log[c[i]].outcome == OUT_HIT, $sformatf(
                "%s: T%0d replays into the filled way, %s", what, i, commit_text(c[i])));
      end
      check((xc > c[7] || (gap_seen <= 0 && xc > c[6])) && commit_log[xc].outcome == OUT_HIT &&
            commit_log[xc].op == request_op(x), $sformatf(
            "%s: X commits after T7 and hits, %s", what, (xc >= 0) ? commit_text(xc) : "no commit"));
      if (c[7] >= 0)
        check(commit_log[c[7]].outcome == OUT_HIT && (commit_log[c[7]].merged || gap_seen <= 0),
              $sformatf("%s: T7 replays into the filled way, %s", what, commit_text(c[7])));
      check(line_fetches(line, t0) == 1, $sformatf("%s: L fetched %0d times", what,
                                                  line_fetches(line, t0)));
      edge_offset_mark(seen, gap_seen);
      if (verbose && xc >= 0)
        $display("%s: X at the bank %0d cycles after T7 (T7 AW %0d W %0d, X AW or AR %0d W %0d), %s",
                 what, release_arrival(x) - release_arrival(t7), t7.t_addr, t7.t_data, x.t_addr,
                 x.t_data, commit_text(xc));
    end
    release_cover(seen, first_gap(seen), first_gap(seen) + 3, {name, ", after T7"});
  end
  check_counters();
endtask

task automatic test_release_rearm();
  longint rearm_time;
  int round = 0;
  int unsigned appended = 0;
  u_mem.read_latency = 40;
  u_mem.jitter = 0;
  u_mem.reorder = 0;
  set_backpressure(0);
  bypass_all(1);

  // One chain without X gives the time from A's AR to W's re-arm issue
  begin
    hs_addr_t l = make_addr(1899, 500);
    int start = commit_log.size();
    int wc;
    hs_txn a = read_line(l, 12'ha70, make_user(16'hb7f0));
    cycles(2);
    void'(write_bytes(l + 24, 3, 12'ha71, make_user(16'hb7f1)));
    wait_idle();
    wc = release_commit_of(start, line_at(l), 16'hb7f1);
    check(wc >= 0 && commit_log[wc].merged && commit_log[wc].outcome == OUT_MISS,
          "release_rearm: W of the calibration chain re-arms");
    rearm_time = (wc >= 0) ? commit_cycle[wc] - 4 - a.t_addr : 60;
  end

  for (int kind = 0; kind < 4; kind++)
  for (int same = 0; same < 2; same++) begin
    edge_offsets_t seen = '0;
    string name = $sformatf("release_rearm: %s of %s ID", kind_name(kind),
                            same ? "W's" : "another");
    if (same && kind == 3) continue;
    for (int aim = -5; aim <= 5; aim++) begin
      hs_addr_t l = make_addr(1900 + round, (502 + 3 * round) % NUM_SETS);
      hs_line_t line = line_at(l);
      int unsigned pc = 16'hb800 + 4 * round;
      sid_t y = sid_t'(12'ha71 + round % 8);
      string what = $sformatf("%s, aim %0d", name, aim);
      int start = commit_log.size();
      longint t0 = cycle;
      int ac;
      int wc;
      int wr;
      int xc;
      hs_txn a;
      hs_txn x;
      a = read_line(l, 12'ha70, make_user(pc));
      cycles(2);
      void'(write_bytes(l + 24, 3, y, make_user(pc + 1)));
      while (a.t_addr == 0) @(posedge clk);
      while (cycle < a.t_addr + rearm_time + aim - release_latency(kind) - 1) @(posedge clk);
      x = kind_request(kind, l, same ? y : sid_t'(12'ha7f), make_user(pc + 2));
      wait_idle();
      round++;

      ac = release_commit_of(start, line, pc);
      wc = release_commit_of(start, line, pc + 1);
      xc = release_commit_of(start, line, pc + 2);
      wr = replay_of(start, line, OP_WRITE);
      expect_commit(ac, OP_READ, COMMIT_NEW, OUT_BYPASS, {what, ": A"});
      expect_commit(wc, OP_WRITE, COMMIT_MERGED, OUT_MISS, {what, ": W re-arms"});
      check(wr > wc, $sformatf("%s: W replays after its re-arm", what));
      check(xc > wr && commit_log[xc].outcome == OUT_HIT && commit_log[xc].op == request_op(x),
            $sformatf("%s: X commits after W's replay and hits, %s", what,
                      (xc >= 0) ? commit_text(xc) : "no commit"));
      check(line_fetches(line, t0) == 2, $sformatf("%s: L fetched %0d times, AR at %s", what,
                                                  line_fetches(line, t0), fetch_cycles(line, t0)));
      if (wc < 0 || xc < 0) continue;
      if (commit_log[xc].merged) appended++;
      edge_offset_mark(seen, int'(release_arrival(x) - (commit_cycle[wc] - 4)));
      if (verbose)
        $display("%s: X at the bank %0d cycles after W's re-arm issue, %s", what,
                 release_arrival(x) - (commit_cycle[wc] - 4), commit_text(xc));
    end
    release_cover(seen, -3, 3, {name, ", around W's re-arm issue"});
  end
  $display("release_rearm: X appended in %0d of %0d rounds", appended, round);
  bypass_all(0);
  check_counters();
endtask

// A predicted replay that waits for the prediction engine. Read A of L in a
// bank-0 set S misses and read B of L is appended, so B replays after the
// fill as a predicted operation. From before the fill, six full-line write
// hits to three other lines of S stay outstanding, so that one can issue
// whenever the set is free, and in most rounds predicted reads to the sampled sets
// of every policy, all in bank 1, keep training, which shares the engine
// with predictions. Two rounds run without the training traffic for
// comparison. B must commit within the wait that the specification gives a
// replay: the fill queue and entry update (2 cycles), the replay port's
// three registers, W_R in the replay register, and issue to commit, with
// the data array's budget T_D in front for the fill behind S's writes. The
// write stream stops when B commits, or at twice that limit. The engine's
// readiness shows at no port, so the sweep must show B held longer in some
// round with training than in the rounds without it. A predicted replay
// goes ahead of the other bank for the prediction slot, so the training
// reads cannot hold B through the slot.
localparam int unsigned ENGINE_ROUNDS = 12;
localparam int unsigned ENGINE_QUIET_ROUNDS = 2;
localparam int unsigned ENGINE_WRITES = 6;
localparam int unsigned ENGINE_READS = 24;
localparam int unsigned ENGINE_SAMPLED_SETS = 32;
localparam int unsigned ENGINE_SAMPLED_TAGS = 8;

function automatic bit release_sampled(int unsigned set);
  for (int p = 0; p < NUM_POLICIES; p++)
  if ((set % SAMPLER_STRIDE) == (model.cfg.policy[p].sample_offset % SAMPLER_STRIDE)) return 1;
  return 0;
endfunction

task automatic test_release_replay_engine();
  longint limit = u_bound.budget_data + 2 + 3 + u_bound.budget_replay_wait + (PIPE_STAGES - 1);
  longint worst = 0;
  longint worst_quiet = 0;
  int unsigned over = 0;
  int unsigned sampled[$];
  u_mem.read_latency = 60;
  u_mem.jitter = 0;
  u_mem.reorder = 0;
  set_backpressure(0);
  for (int s = 1; s < NUM_SETS && sampled.size() < ENGINE_SAMPLED_SETS; s += 2)
  if (release_sampled(s)) sampled.push_back(s);
  check(sampled.size() > 0, "replay_engine: the policies sample sets of bank 1");

  // Lines of the sampled sets that the training reads hit, so that they
  // commit at the rate the slot allows rather than at memory's
  foreach (sampled[i])
  for (int t = 0; t < ENGINE_SAMPLED_TAGS; t++) begin
    void'(read_line(make_addr(t + 1, sampled[i]), sid_t'(12'haa0 + t), make_user(16'hbb00)));
    wait_transfers(32);
  end
  wait_idle();

  for (int round = 0; round < ENGINE_ROUNDS; round++) begin
    bit quiet = round < ENGINE_QUIET_ROUNDS;
    int unsigned set = (2 * (700 + 5 * round)) % NUM_SETS;
    hs_addr_t l = make_addr(3000 + round, set);
    hs_line_t line = line_at(l);
    hs_addr_t hot[ENGINE_WRITES];
    string what = $sformatf("replay_engine round %0d%s", round, quiet ? " (no training)" : "");
    int start;
    int bc = -1;
    int unsigned trained = 0;
    int unsigned writes_sent = 0;
    int unsigned reads_sent = 0;
    longint t0;
    longint fill;
    longint wait_cycles;
    bit stop = 0;
    hs_txn writes[$];
    hs_txn reads[$];
    hs_txn a;
    hs_txn b;

    // Lines of S that the writes hit
    foreach (hot[i]) begin
      hot[i] = make_addr(3100 + 4 * round + i, set);
      void'(write_line(hot[i], sid_t'(12'ha90 + i), make_user(16'hb900)));
    end
    wait_idle();
    start = commit_log.size();
    t0 = cycle;

    fork
      begin : replay
        a = read_line(l, 12'ha80, make_user(16'hba00 + round));
        sent_and_settled(a, 2);
        b = read_half(l + 32, 12'ha81, make_user(16'hba40 + round));
        while (bc < 0 && cycle < t0 + 2 * limit) begin
          @(posedge clk);
          bc = release_commit_of(start, line, 16'hba40 + round);
        end
        stop = 1;
      end

      begin : set_writes
        cycles(10 + round % 5);
        while (!stop) begin
          drop_answered(writes);
          if (pending(writes) < ENGINE_WRITES && u_req.aw_queue.size() == 0) begin
            writes.push_back(write_line(hot[writes_sent % ENGINE_WRITES],
                                        sid_t'(12'ha94 + writes_sent % 8), make_user(16'hb901)));
            writes_sent++;
          end
          @(posedge clk);
        end
      end

      begin : training
        while (!stop && !quiet) begin
          drop_answered(reads);
          if (pending(reads) < ENGINE_READS) begin
            int unsigned s = sampled[$urandom_range(sampled.size() - 1)];
            reads.push_back(read_half(make_addr(1 + $urandom_range(ENGINE_SAMPLED_TAGS - 1), s) +
                                      32 * $urandom_range(1),
                                      sid_t'(12'haa0 + reads_sent % 32),
                                      make_user(16'hbb00 + $urandom_range(15))));
            reads_sent++;
          end
          @(posedge clk);
        end
      end
    join
    wait_idle();

    fill = fetch_done(line, t0);
    bc = release_commit_of(start, line, 16'hba40 + round);
    check(fill > 0, $sformatf("%s: L fetched", what));
    check(bc >= 0 && commit_log[bc].merged && commit_log[bc].outcome == OUT_HIT &&
          commit_log[bc].predicted, $sformatf("%s: B replays into the filled way, predicted, %s",
                                              what, (bc >= 0) ? commit_text(bc) : "no commit"));
    if (fill <= 0 || bc < 0) continue;
    wait_cycles = commit_cycle[bc] - fill;
    for (int i = start; i < commit_log.size(); i++)
    if (commit_cycle[i] > fill && commit_cycle[i] <= commit_cycle[bc] &&
        commit_log[i].predicted && release_sampled(commit_log[i].set))
      trained++;
    if (quiet) begin
      if (wait_cycles > worst_quiet) worst_quiet = wait_cycles;
    end else if (wait_cycles > worst) worst = wait_cycles;
    if (wait_cycles > limit) over++;
    $display(
        "%s: B committed %0d cycles after L's last fill beat (limit %0d), %0d predicted commits in sampled sets and %0d writes of S sent meanwhile",
        what, wait_cycles, limit, trained, writes_sent);
    check(wait_cycles <= limit, $sformatf(
          "%s: B's replay commits within %0d cycles of the fill while S's writes go on", what,
          limit));
    if (!quiet) check(trained > 0, $sformatf("%s: training traffic ran while B waited", what));
  end
  $display("replay_engine: B committed at most %0d cycles after its fill with training and %0d without, %0d rounds over %0d",
           worst, worst_quiet, over, limit);
  check(worst > worst_quiet, "replay_engine: the training traffic held B longer in some round");
  check_counters();
endtask

// Maintenance by set and way waiting for a way whose MSHR keeps taking
// appends. Partition 1 has only way 0, and read A of L allocates way 0 of
// its bank-0 set S and waits 150 cycles for its fill. A clean and invalidate
// of S, way 0 is started once A has committed, so it waits for A's MSHR.
// Then fourteen reads of L stay outstanding, a new one sent for every one
// answered, and in most rounds full-line write misses to other bank-0 sets
// rewrite their set rows, which keeps lookup slots closed in cycles in which
// a replay of L could issue, so that appends of L get in between the
// replays. The MSHR may take MSHR_TARGETS appends during the wait and then
// none until the operation has issued, so no more than that many reads
// commit as targets of A's MSHR, and the others issue as lookups after it
// frees. The sweep must reach the stop in some round: MSHR_TARGETS appends,
// with a later read of L at the bank before the MSHR's last target issued.
// The appends are counted from the commits of merged targets on A's MSHR up
// to the first lookup of L after A, and every read counted was sent after
// the START. The completion bound does not cover requests during
// maintenance, so the operation gets the limit of starve_maint_way.
localparam int unsigned STOP_READS = 14;
localparam int unsigned STOP_LATENCY = 150;
localparam int unsigned STOP_ROUNDS = 6;

task automatic test_release_way_stop();
  longint limit = (MSHR_TARGETS + 2) * (u_bound.budget_data + u_bound.budget_owt) + PIPE_STAGES;
  int unsigned reached = 0;
  int unsigned most = 0;
  maint_irq_only();
  reg_write(reg_part(1), 32'h0000_0001);
  u_mem.read_latency = STOP_LATENCY;
  u_mem.jitter = 0;
  u_mem.reorder = 0;
  set_backpressure(0);

  for (int round = 0; round < STOP_ROUNDS; round++) begin
    int unsigned set = (2 * (60 + 7 * round)) % NUM_SETS;
    int unsigned rewrites = (round < 2) ? 0 : 2 * (round - 1);
    hs_addr_t l = make_addr(4000 + round, set);
    hs_line_t line = line_at(l);
    string what = $sformatf("way_stop round %0d, %0d row writes outstanding", round, rewrites);
    int start = commit_log.size();
    int ac;
    int mc = -1;
    int first_new = -1;
    int last_target = -1;
    int unsigned appends = 0;
    int unsigned later = 0;
    int unsigned sent = 0;
    int unsigned written = 0;
    int mshr;
    longint started;
    longint done_cycle = -1;
    bit stop = 0;
    bit error;
    bit [31:0] status;
    int unsigned held = 0;
    hs_txn reads[$];
    hs_txn sent_reads[$];
    hs_txn writes[$];
    hs_txn a;

    a = read_line(l, 12'hac0, make_user(16'hbc00, 1));
    while (find_commit(start, OP_READ, line) < 0 && cycle < a.t_create + 1000) @(posedge clk);
    ac = find_commit(start, OP_READ, line);
    check(ac >= 0 && commit_log[ac].outcome == OUT_MISS && commit_log[ac].way == 0, $sformatf(
          "%s: A allocates way 0", what));
    if (ac < 0) continue;
    mshr = int'(commit_log[ac].mshr);
    maint_start(MAINT_CINV, MAINT_MODE_SETWAY, '0, set, 0, error);
    check(!error, $sformatf("%s: START answered OKAY", what));
    started = cycle;
    cycles(8);

    fork
      begin : line_reads
        while (!stop) begin
          drop_answered(reads);
          if (pending(reads) < STOP_READS) begin
            reads.push_back(read_half(l + hs_addr_t'(32 * (sent % 2)), sid_t'(12'hac1 + sent % 15),
                                      make_user(16'hbc01 + sent, 1)));
            sent_reads.push_back(reads[$]);
            sent++;
          end
          @(posedge clk);
        end
      end

      begin : row_writes
        while (!stop && rewrites > 0) begin
          drop_answered(writes);
          if (pending(writes) < rewrites && u_req.aw_queue.size() == 0) begin
            int unsigned other = (set + 2 + 2 * (written % 40)) % NUM_SETS;
            writes.push_back(write_line(make_addr(5000 + 50 * round + written / 40, other),
                                        sid_t'(12'had0 + written % 8), make_user(16'hbd00)));
            written++;
          end
          @(posedge clk);
        end
      end

      begin : operation
        do u_apb.read(REG_MAINT_STATUS, status);
        while (!status[MAINT_STATUS_DONE] && cycle - started <= 2 * limit);
        if (status[MAINT_STATUS_DONE]) done_cycle = cycle;
        stop = 1;
      end
    join
    maint_wait(1, status, what);
    maint_clear(what);
    wait_idle();

    // Targets of A's MSHR up to the first lookup of L after A
    for (int i = ac + 1; i < commit_log.size(); i++) begin
      if (commit_log[i].line != line || commit_log[i].op != OP_READ) continue;
      if (!commit_log[i].replay) begin
        first_new = i;
        break;
      end
      if (commit_log[i].merged && int'(commit_log[i].mshr) == mshr) begin
        appends++;
        last_target = i;
      end
    end
    for (int i = ac + 1; i < commit_log.size(); i++)
    if (commit_log[i].op == OP_MAINT && int'(commit_log[i].set) == set && mc < 0) mc = i;
    if (first_new >= 0)
      for (int i = first_new; i < commit_log.size(); i++)
      if (commit_log[i].line == line && commit_log[i].op == OP_READ && !commit_log[i].replay &&
          (mc < 0 || i < mc))
        later++;
    // Reads of L that reached the bank while A's MSHR was live and were not
    // appended to it
    if (last_target >= 0)
      foreach (sent_reads[k]) begin
        int rc = release_commit_of(ac + 1, line, 16'hbc01 + k);
        if (sent_reads[k].t_addr > 0 && release_arrival(sent_reads[k]) < commit_cycle[last_target] - 4 &&
            rc >= 0 && !(commit_log[rc].merged && int'(commit_log[rc].mshr) == mshr))
          held++;
        if (verbose)
          $display("%s: read %0d of L at the bank %0d, %s mshr %0d", what, k,
                   release_arrival(sent_reads[k]), (rc >= 0) ? commit_text(rc) : "no commit",
                   (rc >= 0) ? int'(commit_log[rc].mshr) : -1);
      end
    if (appends > most) most = appends;
    if (appends == MSHR_TARGETS && held > 0) reached++;
    $display(
        "%s: %0d appends to A's MSHR after the START, %0d reads of L at the bank before its last target issued and not appended, %0d reads of L issued as lookups before the operation, operation %s %0d cycles after START (limit %0d), %0d reads of L and %0d row writes sent",
        what, appends, held, later, done_cycle >= 0 ? "done" : "still not done",
        (done_cycle >= 0) ? done_cycle - started : cycle - started, limit, sent, written);
    check(appends <= MSHR_TARGETS, $sformatf(
          "%s: A's MSHR took %0d appends while the operation waited", what, appends));
    check(done_cycle >= 0 && done_cycle - started <= limit, $sformatf(
          "%s: MAINT_STATUS shows the operation done within %0d cycles of START", what, limit));
    check(mc >= 0 && mc > last_target, $sformatf(
          "%s: the operation commits after the last target of A's MSHR", what));
    if (mc >= 0)
      check(commit_log[mc].maint.by_way && commit_log[mc].way == 0, $sformatf(
            "%s: the operation acts on way 0 of S", what));
  end
  $display("way_stop: the stop reached in %0d of %0d rounds, at most %0d appends during a wait",
           reached, STOP_ROUNDS, most);
  check(reached > 0, "way_stop: the MSHR took MSHR_TARGETS appends during the wait in some round");
  reg_write(reg_part(1), 32'hffff);
  check_counters();
endtask

// Dispatch
task automatic run_release_test(string name, output bit found);
  found = 1;
  case (name)
    "release_free_id":       test_release_free_id();
    "release_wbb_edge":      test_release_wbb_edge();
    "release_list_full":     test_release_list_full();
    "release_rearm":         test_release_rearm();
    "release_replay_engine": test_release_replay_engine();
    "release_way_stop":      test_release_way_stop();
    default:                 found = 0;
  endcase
endtask
