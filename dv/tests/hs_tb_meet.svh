// Requests that meet in one cycle at an MSHR list, the data banks, the
// register file and maintenance, included in module tb

// Kinds of an access of the append tests
typedef enum {
  MEET_READ,
  MEET_WRITE
} meet_kind_e;

// One expected commit of a line
typedef struct {
  hs_op_e       op;
  commit_kind_e kind;
  hs_outcome_e  outcome;
  int           who;
} meet_commit_t;

function automatic hs_txn meet_send(meet_kind_e kind, hs_addr_t l, sid_t id, int unsigned pc,
                                    int unsigned half);
  if (kind == MEET_READ) return read_half(l + hs_addr_t'(32 * half), id, make_user(pc));
  return write_bytes(l + hs_addr_t'(32 * half + 8), 3, id, make_user(pc));
endfunction

// The cycle of the handshake that completes a request at the slice's port
function automatic longint meet_taken(hs_txn t);
  return t.is_write ? t.t_data : t.t_addr;
endfunction

// The commits that the specification gives for a primary read and targets
// appended to its MSHR before the fill, in arrival order. After an
// allocating fill every target hits the filled way. After a bypassed fill
// the reads ahead of the first write are served from it, and that write
// re-arms the MSHR with a way, fetches again, replays into its way, and
// every later target hits there.
function automatic void meet_expected(bit bypassed, meet_kind_e kinds[$],
                                      ref meet_commit_t expected[$]);
  bit serving = 1;
  bit rearmed = 0;
  expected.delete();
  expected.push_back('{OP_READ, COMMIT_NEW, bypassed ? OUT_BYPASS : OUT_MISS, 0});
  foreach (kinds[i]) begin
    hs_op_e op = (kinds[i] == MEET_READ) ? OP_READ : OP_WRITE;
    if (!bypassed || rearmed) expected.push_back('{op, COMMIT_MERGED, OUT_HIT, i + 1});
    else if (serving && kinds[i] == MEET_READ)
      expected.push_back('{op, COMMIT_FROM_FILL, OUT_BYPASS, i + 1});
    else begin
      expected.push_back('{op, COMMIT_MERGED, OUT_MISS, i + 1});
      expected.push_back('{op, COMMIT_REPLAY, OUT_HIT, i + 1});
      serving = 0;
      rearmed = 1;
    end
  end
endfunction

// Checks the commits of a line from start against the expected list; the
// requests are told apart by their PCs, first_pc + who
task automatic meet_check_commits(int start, hs_line_t line, int unsigned first_pc,
                                  meet_commit_t expected[$], string what);
  int c[$];
  line_commits(start, line, c);
  for (int i = c.size() - 1; i >= 0; i--) if (commit_log[c[i]].op == OP_FILL_INVAL) c.delete(i);
  check(c.size() == expected.size(), $sformatf(
        "%s: %0d commits of L, expected %0d", what, c.size(), expected.size()));
  foreach (expected[i]) begin
    if (i >= c.size()) break;
    expect_commit(c[i], expected[i].op, expected[i].kind, expected[i].outcome, $sformatf(
                  "%s: commit %0d", what, i));
    check(commit_log[c[i]].pc == PC_W'(first_pc + expected[i].who), $sformatf(
          "%s: commit %0d is of request %0d (pc %h)", what, i, expected[i].who,
          commit_log[c[i]].pc));
  end
endtask

// Read A of L allocates, or is bypassed, and B of L is appended to its
// MSHR. C of L is sent 0 to 7 cycles after B's last handshake, so that it
// reaches the bank in the cycle after B's append and in each cycle after,
// while B's target may still be on its way into the list. B and C are reads
// or partial writes of either half. A read C and a write B that reach the
// bank together (C's last W beat one cycle after B's AR) may queue in
// either order, and then the order is read from the commits. The cycle of
// an append shows at no port and in no commit, so the spacing of the two
// appends is still taken from the MSHR file's append inputs.
localparam int unsigned MEET_GAP_MAX = 7;

task automatic test_meet_append_gap();
  int unsigned swapped = 0;
  int unsigned spacing[int];
  u_mem.read_latency = 60;
  u_mem.jitter = 0;
  port_log_on = 1;
  for (int bypassed = 0; bypassed < 2; bypassed++) begin
    bypass_all(bypassed);
    for (int pair = 0; pair < 4; pair++) begin
      for (int gap = 0; gap <= MEET_GAP_MAX; gap++) begin
        int k = (bypassed * 4 + pair) * (MEET_GAP_MAX + 1) + gap;
        hs_addr_t l = merge_addr(600 + k, 20 + 3 * k);
        hs_line_t line = line_at(l);
        int unsigned pc = 16'h9100 + 16 * k;
        string what = $sformatf("%s pair %0d gap %0d", bypassed ? "bypassed" : "allocating", pair,
                                gap);
        meet_kind_e kinds[$];
        meet_commit_t expected[$];
        int start = commit_log.size();
        longint t0 = cycle;
        int c[$];
        hs_txn a;
        hs_txn b;
        hs_txn cc;
        kinds.push_back(pair[1] ? MEET_WRITE : MEET_READ);
        kinds.push_back(pair[0] ? MEET_WRITE : MEET_READ);

        a = read_line(l, 12'h910, make_user(pc));
        sent_and_settled(a, 4);
        b = meet_send(kinds[0], l, 12'h911, pc + 1, gap % 2);
        while (meet_taken(b) == 0) @(posedge clk);
        cycles(gap);
        cc = meet_send(kinds[1], l, 12'h912, pc + 2, (gap / 2) % 2);
        wait_idle();

        // A read C and a write B of one cycle can queue either way round
        line_commits(start, line, c);
        if (c.size() > 1 && commit_log[c[1]].pc == PC_W'(pc + 2)) begin
          check(kinds[0] == MEET_READ && kinds[1] == MEET_WRITE && meet_taken(cc) - meet_taken(b) <= 1,
                $sformatf("%s: C commits ahead of B, taken %0d cycles after it", what,
                          meet_taken(cc) - meet_taken(b)));
          kinds.reverse();
          swapped++;
          meet_expected(bypassed, kinds, expected);
          foreach (expected[i]) if (expected[i].who > 0) expected[i].who = 3 - expected[i].who;
        end else meet_expected(bypassed, kinds, expected);
        meet_check_commits(start, line, pc, expected, what);

        // Cycles between the two appends to A's MSHR
        if (c.size() > 0) begin
          int mshr = int'(commit_log[c[0]].mshr);
          longint first = port_event(PORT_APPEND, mshr, t0);
          longint second = port_event(PORT_APPEND, mshr, t0, 1);
          int apart = (first >= 0 && second >= 0) ? int'(second - first) : -1;
          spacing[apart] = spacing.exists(apart) ? spacing[apart] + 1 : 1;
        end
        check(line_fetches(line, t0) == ((bypassed && (pair != 0)) ? 2 : 1), $sformatf(
              "%s: L fetched %0d times, AR at %s", what, line_fetches(line, t0),
              fetch_cycles(line, t0)));
      end
    end
  end
  bypass_all(0);
  port_log_on = 0;
  port_log.delete();
  $display("meet_append_gap: %0d cases with C queued ahead of B", swapped);
  foreach (spacing[apart]) begin
    $display("meet_append_gap: appends of B and C %0d cycles apart in %0d cases", apart,
             spacing[apart]);
    check(apart >= 2, $sformatf("B and C both appended, never in two cycles running (%0d apart)",
                                apart));
  end
  check(spacing.exists(2), "C appended in the second cycle after B's append");
  check_counters();
endtask

// Read A of L and seven reads merged onto its MSHR fill the list. Reads X
// and Y of L follow, X from 0 to 3 cycles after the seventh target's AR and
// then from 10 cycles before A's last fill beat to 44 after it, so that X
// meets the list in the cycle it becomes full, while it is full, in each
// cycle of the replays that drain it, and around the free. Every access
// commits once, in arrival order, and the scoreboard checks every beat.
// Replays go ahead of new requests and hold the set, so X may append only
// in a cycle in which the list has room and no replay of L is waiting, and
// otherwise it issues as a lookup after the free.
localparam int unsigned FULL_EARLY = 4;
localparam int FULL_FIRST = -10;
localparam int FULL_LAST = 44;

task automatic test_meet_list_full();
  longint fill_time;
  int unsigned kinds_seen[commit_kind_e];
  int unsigned x_before_last = 0;
  int unsigned x_after_last = 0;
  u_mem.read_latency = 80;
  u_mem.jitter = 0;

  // One fetch measures the time from the AR handshake to the last fill beat
  begin
    hs_addr_t l = merge_addr(700, 1500);
    longint t0 = cycle;
    hs_txn a = read_line(l, 12'h920, make_user(16'h9200));
    wait_idle();
    fill_time = fetch_done(line_at(l), t0) - a.t_addr;
  end

  for (int bypassed = 0; bypassed < 2; bypassed++) begin
    bypass_all(bypassed);
    for (int step = 0; step < FULL_EARLY + FULL_LAST - FULL_FIRST + 1; step++) begin
      bit early = step < FULL_EARLY;
      int offset = early ? step : FULL_FIRST + step - FULL_EARLY;
      int k = bypassed * 100 + step;
      hs_addr_t l = merge_addr(701 + k, 1502 + 2 * k);
      hs_line_t line = line_at(l);
      int unsigned pc = 16'h9300 + 16 * k;
      string what = $sformatf("%s %s offset %0d", bypassed ? "bypassed" : "allocating",
                              early ? "after the seventh" : "around the fill", offset);
      int start = commit_log.size();
      longint t0 = cycle;
      int c[$];
      int unsigned refetch = 0;
      hs_txn a;
      hs_txn t[7];
      hs_txn x;

      a = read_line(l, 12'h921, make_user(pc));
      sent_and_settled(a, 2);
      for (int i = 0; i < 7; i++) t[i] = read_half(l + hs_addr_t'(32 * (i % 2)), 12'h922, make_user(pc + 1 + i));
      if (early) begin
        while (t[6].t_addr == 0) @(posedge clk);
        cycles(offset);
      end else begin
        while (cycle < a.t_addr + fill_time + offset) @(posedge clk);
      end
      x = read_half(l, 12'h923, make_user(pc + 8));
      void'(read_half(l + 32, 12'h923, make_user(pc + 9)));
      wait_idle();

      line_commits(start, line, c);
      check(c.size() == 10, $sformatf("%s: %0d commits of L", what, c.size()));
      for (int i = 0; i < c.size(); i++)
      check(commit_log[c[i]].pc == PC_W'(pc + i), $sformatf(
            "%s: commit %0d of L is of request %0d", what, i, int'(commit_log[c[i]].pc) - int'(pc)));
      if (c.size() != 10) continue;
      expect_commit(c[0], OP_READ, COMMIT_NEW, bypassed ? OUT_BYPASS : OUT_MISS, {what, ": A"});
      for (int i = 1; i < 8; i++)
      expect_commit(c[i], OP_READ, bypassed ? COMMIT_FROM_FILL : COMMIT_MERGED,
                    bypassed ? OUT_BYPASS : OUT_HIT, $sformatf("%s: target %0d", what, i));
      for (int i = 8; i < 10; i++) begin
        commit_kind_e kind = commit_kind(c[i]);
        kinds_seen[kind] = kinds_seen.exists(kind) ? kinds_seen[kind] + 1 : 1;
        if (!bypassed)
          check((kind == COMMIT_NEW || kind == COMMIT_MERGED) && commit_log[c[i]].outcome == OUT_HIT,
                $sformatf("%s: request %0d hits, %s", what, i, commit_text(c[i])));
        else begin
          check(commit_log[c[i]].outcome == OUT_BYPASS && kind != COMMIT_REPLAY, $sformatf(
                "%s: request %0d bypassed, %s", what, i, commit_text(c[i])));
          if (kind == COMMIT_NEW || kind == COMMIT_MERGED) refetch++;
        end
      end
      if (x.t_addr <= commit_cycle[c[7]]) x_before_last++;
      else x_after_last++;

      // X and Y arrive after the first beat, so neither is served from it
      check(commit_kind(c[8]) != COMMIT_FROM_FILL, $sformatf(
            "%s: X is not served from A's fill, %s", what, commit_text(c[8])));
      check(line_fetches(line, t0) == 1 + refetch, $sformatf(
            "%s: L fetched %0d times for %0d fetching commits after A's targets, AR at %s", what,
            line_fetches(line, t0), refetch, fetch_cycles(line, t0)));
    end
  end
  bypass_all(0);
  foreach (kinds_seen[kind])
    $display("meet_list_full: X or Y committed as %s %0d times", kind.name(), kinds_seen[kind]);
  $display("meet_list_full: X taken before the last target's commit in %0d cases, after it in %0d",
           x_before_last, x_after_last);
  check(x_before_last > 0 && x_after_last > 0,
        "the sweep covers X before and after the last target of the full list commits");
  check_counters();
endtask

// Read A of L is bypassed and B of L is appended to its MSHR. Read C of L is
// sent from 12 cycles before A's last fill beat to 16 after it, so that its
// append falls before the fill's first beat, in the cycle of that beat, in
// each cycle that B spends in the replay port and around the free or the
// re-arm. With B a read, B is served from A's fill, and so is C exactly when
// it was appended before the first beat. Later, C re-arms the MSHR or issues
// after the free, and either way fetches L again. Whether C is served must
// change with the offset once, and the sweep must see both. With B a
// partial write, B re-arms the MSHR with a way after the fill and C, behind
// B in every case, hits the way that B's fill wrote, so L is fetched twice.
localparam int SERVED_FIRST = -12;
localparam int SERVED_LAST = 16;

task automatic test_meet_served_slot();
  longint fill_time;
  bit served[int];
  int unsigned kinds_seen[commit_kind_e];
  u_mem.read_latency = 40;
  u_mem.jitter = 0;
  bypass_all(1);

  // One fetch measures the time from the AR handshake to the last fill beat
  begin
    hs_addr_t l = merge_addr(900, 1900);
    longint t0 = cycle;
    hs_txn a = read_line(l, 12'h9a0, make_user(16'h9a00));
    wait_idle();
    fill_time = fetch_done(line_at(l), t0) - a.t_addr;
  end

  for (int variant = 0; variant < 2; variant++) begin
    for (int offset = SERVED_FIRST; offset <= SERVED_LAST; offset++) begin
      int k = variant * 40 + offset - SERVED_FIRST;
      hs_addr_t l = merge_addr(901 + k, 1902 + 2 * k);
      hs_line_t line = line_at(l);
      int unsigned pc = 16'h9b00 + 16 * k;
      string what = $sformatf("%s B, offset %0d", variant ? "write" : "read", offset);
      int start = commit_log.size();
      longint t0 = cycle;
      int c[$];
      hs_txn a;
      a = read_line(l, 12'h9a1, make_user(pc));
      sent_and_settled(a, 2);
      void'(meet_send(variant ? MEET_WRITE : MEET_READ, l, 12'h9a2, pc + 1, 1));
      while (cycle < a.t_addr + fill_time + offset) @(posedge clk);
      void'(read_half(l, 12'h9a3, make_user(pc + 2)));
      wait_idle();

      line_commits(start, line, c);
      check(c.size() == 3 + variant, $sformatf("%s: %0d commits of L", what, c.size()));
      for (int i = 0; i < c.size(); i++)
      check(commit_log[c[i]].pc == PC_W'(pc + i - ((variant && i > 1) ? 1 : 0)), $sformatf(
            "%s: commit %0d of L is of request %0d", what, i, int'(commit_log[c[i]].pc) - int'(pc)));
      if (c.size() != 3 + variant) continue;
      expect_commit(c[0], OP_READ, COMMIT_NEW, OUT_BYPASS, {what, ": A"});
      if (variant == 0) begin
        commit_kind_e kind = commit_kind(c[2]);
        expect_commit(c[1], OP_READ, COMMIT_FROM_FILL, OUT_BYPASS, {what, ": B served"});
        check(kind != COMMIT_REPLAY && commit_log[c[2]].outcome == OUT_BYPASS, $sformatf(
              "%s: C bypassed, %s", what, commit_text(c[2])));
        kinds_seen[kind] = kinds_seen.exists(kind) ? kinds_seen[kind] + 1 : 1;
        served[offset] = kind == COMMIT_FROM_FILL;
        check(line_fetches(line, t0) == (served[offset] ? 1 : 2), $sformatf(
              "%s: L fetched %0d times for C %s, AR at %s", what, line_fetches(line, t0),
              commit_text(c[2]), fetch_cycles(line, t0)));
      end else begin
        expect_commit(c[1], OP_WRITE, COMMIT_MERGED, OUT_MISS, {what, ": B re-arms"});
        expect_commit(c[2], OP_WRITE, COMMIT_REPLAY, OUT_HIT, {what, ": B replays"});
        expect_commit(c[3], OP_READ, COMMIT_MERGED, OUT_HIT, {what, ": C"});
        check(line_fetches(line, t0) == 2, $sformatf(
              "%s: L fetched %0d times, AR at %s", what, line_fetches(line, t0),
              fetch_cycles(line, t0)));
      end
    end
  end
  bypass_all(0);
  begin
    bit late[int];
    int at;
    foreach (served[o]) late[o] = !served[o];
    at = meet_threshold(late);
    foreach (kinds_seen[kind])
      $display("meet_served_slot: C after a served B committed as %s %0d times", kind.name(),
               kinds_seen[kind]);
    $display("meet_served_slot: C served up to offset %0d", at - 1);
    check(at > SERVED_FIRST && at <= SERVED_LAST, $sformatf(
          "C is served at the early offsets and never after the first late one (threshold %0d)", at));
  end
  check(kinds_seen.exists(COMMIT_MERGED) && kinds_seen.exists(COMMIT_NEW),
        "the sweep covers C re-arming the MSHR and C after the free");
  check_counters();
endtask

// All four data banks at work together. Eight sets, two of each data bank,
// take read hits of lines held in partition 0, misses with dirty victims in a
// two-way partition, write-arounds and uncached reads of a partition without
// ways, full and partial writes and atomics, while R and B are held back in
// phases, so that the RDB fills and the data banks back up. The model checks
// every decision and the scoreboard every value.
//
// A data bank counts as busy in a cycle when it holds a credit of its tag
// bank, as far as the commit record and the data array's rules bound it.
// Every read, write and atomic takes a credit at issue, four cycles before
// its commit, and holds it at least until the commit. A hit and a miss with
// a dirty victim also send a data operation, whose credit comes back one
// cycle after its last row access issues. A bank issues one row access a
// cycle at most, in queue order, and no earlier than the cycle after the
// operation reaches it, so an operation's last access comes no earlier than
// its own rows after the rows of the ones ahead of it: one for a hit or a
// write-around copy, two for a victim readout and two for a full-line write
// miss, which is the write miss that is not replayed later. Atomics may be
// passed, so their rows are left out of that order. An atomic reads its row and writes it after the ALU, and a
// second atomic of the bank reads only after the first one's write, at one
// per five cycles at best, so an atomic's write comes at least four cycles
// after its read and its read at least five after the bank's last atomic
// read. Fills, scrubs and each access's waits for its ports are not seen
// from outside, so the count is a lower bound of the cycles in which the
// bank owed work.
localparam int unsigned BANKS_SETS = 8;
localparam int unsigned BANKS_WARM = 6;

function automatic int unsigned banks_all_busy(int start, longint first, longint last);
  bit busy[NUM_DATA_BANKS][longint];
  longint row_next[NUM_DATA_BANKS];
  longint atomic_next[NUM_DATA_BANKS];
  int unsigned n = 0;
  bit partial[int];
  int missed[hs_line_t][$];
  foreach (row_next[d]) begin
    row_next[d] = -1;
    atomic_next[d] = -1;
  end

  // Write misses that replay after their fill are partial writes
  for (int i = start; i < commit_log.size(); i++) begin
    hs_commit_t rec = commit_log[i];
    if (rec.op != OP_WRITE) continue;
    if (rec.outcome == OUT_MISS && (!rec.replay || rec.merged)) missed[rec.line].push_back(i);
    else if (rec.replay && !rec.merged && missed.exists(rec.line) && missed[rec.line].size() > 0)
      partial[missed[rec.line].pop_front()] = 1;
  end

  for (int i = start; i < commit_log.size(); i++)
  if (commit_log[i].op inside {OP_READ, OP_WRITE, OP_ATOMIC}) begin
    hs_commit_t rec = commit_log[i];
    int d = int'(rec.set[1:0]);
    longint c = commit_cycle[i];
    longint held_to = c;
    bit victim = rec.outcome == OUT_MISS && rec.victim_valid && rec.victim_dirty;
    bit hit = rec.outcome == OUT_HIT;
    bit full_write = rec.op == OP_WRITE && rec.outcome == OUT_MISS && !partial.exists(i);
    bit around = rec.op == OP_WRITE && rec.outcome == OUT_NOALLOC;
    if (rec.resp == RESP_OKAY && hit && rec.op == OP_ATOMIC) begin
      longint read_at = (atomic_next[d] > c + 1) ? atomic_next[d] : c + 1;
      atomic_next[d] = read_at + 5;
      held_to = read_at + 4;
    end else if (rec.resp == RESP_OKAY && (hit || victim || full_write || around)) begin
      longint first_row = (row_next[d] > c + 1) ? row_next[d] : c + 1;
      int rows = (victim ? 2 : 0) + (full_write ? 2 : (hit || around) ? 1 : 0);
      held_to = first_row + rows - 1;
      row_next[d] = held_to + 1;
    end
    for (longint t = c - (PIPE_STAGES - 2); t <= held_to; t++) busy[d][t] = 1;
  end
  for (longint t = first; t <= last; t++) begin
    bit all = 1;
    for (int d = 0; d < NUM_DATA_BANKS; d++) if (!busy[d].exists(t)) all = 0;
    if (all) n++;
  end
  return n;
endfunction

task automatic test_meet_banks(int unsigned count = 3000);
  int unsigned sets[BANKS_SETS];
  int unsigned all_busy;
  int unsigned r_held = 0;
  int unsigned run_cycles = 0;
  int run_log;
  longint run_first;
  bit done = 0;
  for (int i = 0; i < BANKS_SETS; i++) sets[i] = (4 * (37 * i + 11) + i % 4) % NUM_SETS;
  reg_write(reg_part(1), 32'h0000_0003);
  reg_write(reg_part(2), 32'h0000_0000);
  u_mem.reorder = 1;
  u_mem.jitter = 20;
  u_mem.read_latency = 40;

  // Lines that later reads hit
  for (int i = 0; i < BANKS_SETS; i++)
  for (int t = 0; t < BANKS_WARM; t++)
  void'(read_line(make_addr(t, sets[i]), sid_t'(t), make_user(16'h9400)));
  wait_idle();

  run_log = commit_log.size();
  run_first = cycle + 1;
  fork
    begin
      for (int i = 0; i < count; i++) begin
        int unsigned set = sets[$urandom_range(BANKS_SETS - 1)];
        int unsigned pick = $urandom_range(99);
        sid_t id = sid_t'($urandom_range(15));
        if (i % 200 == 0) begin
          u_req.rready_pct = ((i / 200) % 2 == 1) ? 30 : 100;
          u_req.bready_pct = ((i / 200) % 3 == 1) ? 30 : 100;
        end
        if (pick < 22)
          void'(read_line(make_addr($urandom_range(BANKS_WARM - 1), set), id, make_user(16'h9401)));
        else if (pick < 30)
          void'(write_line(make_addr($urandom_range(BANKS_WARM - 1), set), id, make_user(16'h9401)));
        else if (pick < 42)
          void'(read_line(make_addr(8 + $urandom_range(15), set), id, make_user(16'h9402, 1)));
        else if (pick < 54)
          void'(write_line(make_addr(8 + $urandom_range(15), set), id, make_user(16'h9403, 1)));
        else if (pick < 64)
          void'(random_burst(1, make_addr(24 + $urandom_range(7), set), id, make_user(16'h9404, 2)));
        else if (pick < 70)
          void'(read_line(make_addr(24 + $urandom_range(7), set), id, make_user(16'h9405, 2)));
        else if (pick < 85)
          void'(random_atomic(make_addr($urandom_range(31), set), atomic_id(id), make_user(
                              16'h9406, $urandom_range(2))));
        else
          void'(random_burst($urandom_range(1), make_addr($urandom_range(BANKS_WARM - 1), set), id,
                             make_user(16'h9407), 0));
        wait_transfers(128);
      end
      done = 1;
    end

    while (!done) begin
      @(posedge clk);
      run_cycles++;
      if (s_rvalid === 1'b1 && s_rready !== 1'b1) r_held++;
    end
  join
  u_req.rready_pct = 100;
  u_req.bready_pct = 100;
  wait_idle(200000);
  all_busy = banks_all_busy(run_log, run_first, run_first + run_cycles - 1);
  $display(
      "meet_banks: all four data banks held a credit, by the commit record, in at least %0d of %0d cycles, R held back in %0d, %0d atomic values checked",
      all_busy, run_cycles, r_held, sb.atomic_values_checked);
  // These two floors check the stimulus, not the slice
  check(all_busy * 10 >= run_cycles, "all four data banks owed work in a tenth of the cycles");
  check(r_held * 10 >= run_cycles, "R was held back in a tenth of the cycles");
  check_counters();
  model.check_permutations();
endtask

// Predicted hits that the counter of a commit at a cycle counts
function automatic longint meet_hits_by(longint at);
  longint n = 0;
  foreach (commit_log[i]) begin
    if (commit_cycle[i] > at) break;
    if (commit_log[i].op != OP_MAINT && commit_log[i].op != OP_FILL_INVAL &&
        commit_log[i].resp == RESP_OKAY && commit_log[i].predicted &&
        commit_log[i].outcome == OUT_HIT)
      n++;
  end
  return n;
endfunction

// Runs of APB transfers back to back, with no idle cycle between them, while
// reads hit and miss. Each run mixes reads of the constant registers, a
// write of IRQ_ENABLE and its read-back, refused accesses and reads of the
// CYCLES and PRED_HIT counters. Each transfer must get its own register's
// answer. Two CYCLES reads differ by the cycles between them. A PRED_HIT read
// lands among the hits' commits, and since a commit is counted two cycles
// after it appears in the record, the read must give the count of the record
// as it stood two or three cycles before its access phase (the text allows
// either reading of the two cycles). The counts never fall.
localparam int unsigned APB_RUNS = 300;

task automatic test_meet_apb();
  bit done = 0;
  bit [31:0] enable = 0;
  longint last_hits = 0;
  int unsigned delays[int];
  int unsigned hit_reads = 0;
  int unsigned moving = 0;
  int unsigned transfers = 0;
  u_mem.read_latency = 30;

  fork
    begin
      for (int i = 0; i < 3000; i++) begin
        hs_addr_t addr = make_addr($urandom_range(11), 200 + $urandom_range(5));
        void'(read_line(addr, sid_t'($urandom_range(7)), make_user(16'h9500 + $urandom_range(3))));
        wait_transfers(16);
      end
      done = 1;
    end

    begin
      for (int run = 0; run < APB_RUNS; run++) begin
        hs_apb_xfer_t xfers[$];
        int n = $urandom_range(3, 8);
        for (int j = 0; j < n; j++) begin
          hs_apb_xfer_t x = '{default: 0};
          int unsigned pick = $urandom_range(9);
          x.strb = '1;
          case (pick)
            0: x.addr = REG_ID;
            1: x.addr = REG_VERSION;
            2: x.addr = REG_BUILD;
            3: begin
              x.write = 1;
              x.addr  = REG_IRQ_ENABLE;
              x.wdata = $urandom();
            end
            4: x.addr = REG_IRQ_ENABLE;
            5: begin
              x.write = $urandom_range(1);
              x.addr  = REG_ID + 12'(1 + $urandom_range(2));
              x.wdata = $urandom();
            end
            6, 7: x.addr = reg_cnt_lo(CNT_PRED_HIT);
            default: x.addr = reg_cnt_lo(CNT_CYCLES);
          endcase
          xfers.push_back(x);
        end
        u_apb.transfers(xfers);
        transfers += xfers.size();

        // Each answer against its own register
        for (int j = 0; j < xfers.size(); j++) begin
          hs_apb_xfer_t x = xfers[j];
          string what = $sformatf("run %0d transfer %0d (%s %h)", run, j, x.write ? "write" : "read",
                                  x.addr);
          bit refused = x.addr[1:0] != 0;
          check(x.error == refused, $sformatf("%s: PSLVERR %0d", what, x.error));
          if (j > 0)
            check(x.done - xfers[j-1].done == 2, $sformatf(
                  "%s: completed %0d cycles after the one before", what, x.done - xfers[j-1].done));
          if (refused) begin
            if (!x.write) check(x.rdata == 0, $sformatf("%s: refused read gives %h", what, x.rdata));
            continue;
          end
          if (x.write) begin
            enable = x.wdata;
            continue;
          end
          if (x.addr == REG_ID) check(x.rdata == REG_ID_RESET, $sformatf("%s: %h", what, x.rdata));
          else if (x.addr == REG_VERSION)
            check(x.rdata == REG_VERSION_RESET, $sformatf("%s: %h", what, x.rdata));
          else if (x.addr == REG_BUILD)
            check(x.rdata == build_value(), $sformatf("%s: %h", what, x.rdata));
          else if (x.addr == REG_IRQ_ENABLE)
            check(x.rdata == (enable & IRQ_ALL), $sformatf(
                  "%s: IRQ_ENABLE reads %h after a write of %h", what, x.rdata, enable));
          else if (x.addr == reg_cnt_lo(CNT_CYCLES)) begin
            for (int p = j - 1; p >= 0; p--)
            if (xfers[p].addr == x.addr && !xfers[p].write) begin
              check(x.rdata - xfers[p].rdata == 32'(x.done - xfers[p].done), $sformatf(
                    "%s: CYCLES moved by %0d in %0d cycles", what, x.rdata - xfers[p].rdata,
                    x.done - xfers[p].done));
              break;
            end
          end else begin
            longint low = meet_hits_by(x.done - 3);
            longint high = meet_hits_by(x.done - 2);
            int delay = -1;
            hit_reads++;
            if (low != high) moving++;
            for (int d = 1; d <= 4 && delay < 0; d++)
            if (meet_hits_by(x.done - d) == longint'(x.rdata)) delay = d;
            delays[delay] = delays.exists(delay) ? delays[delay] + 1 : 1;
            check(longint'(x.rdata) >= low && longint'(x.rdata) <= high, $sformatf(
                  "%s: PRED_HIT reads %0d, the record held %0d to %0d", what, x.rdata, low, high));
            check(longint'(x.rdata) >= last_hits, $sformatf(
                  "%s: PRED_HIT reads %0d after %0d", what, x.rdata, last_hits));
            last_hits = x.rdata;
          end
        end
        cycles($urandom_range(3));
      end
      wait (done);
    end
  join
  u_apb.write(REG_IRQ_ENABLE, 32'h0);
  wait_idle();
  $display("meet_apb: %0d transfers in %0d runs, %0d PRED_HIT reads, %0d of them while it moved",
           transfers, APB_RUNS, hit_reads, moving);
  foreach (delays[d])
    $display("meet_apb: PRED_HIT equal to the record %0d cycles before the read in %0d reads", d,
             delays[d]);
  check(moving > 0, "some PRED_HIT reads fell in cycles in which the counter moved");
  check(irq === 1'b0, "irq_o low with nothing enabled");
  check_counters();
endtask

// CNT_CLEAR written back to back with reads of PRED_HIT and ERR_COUNT while
// reads hit. Commits that appear in the record in the cycle of the clear's
// access phase or later are counted after it and earlier ones are not, so
// each read must give the hits from that cycle up to two or three cycles
// before its own access phase, as in meet_apb. The sweep must see hits in
// the clear's own cycle and in the cycle before it. The model's counters are
// cleared with the slice's once the traffic has drained, and checked after a
// little more.
localparam int unsigned CLEAR_RUNS = 150;

task automatic test_meet_clear();
  bit done = 0;
  int unsigned at_clear = 0;
  int unsigned before_clear = 0;
  int unsigned reads = 0;
  u_mem.read_latency = 30;
  for (int i = 0; i < 12; i++) void'(read_line(make_addr(i, 300 + i % 6), 12'h9c0, make_user(16'h9c00)));
  wait_idle();

  fork
    begin
      for (int i = 0; i < 4000; i++) begin
        void'(read_line(make_addr($urandom_range(11), 300 + $urandom_range(5)), sid_t'($urandom_range(7)),
                        make_user(16'h9c01 + $urandom_range(3))));
        wait_transfers(16);
      end
      done = 1;
    end

    begin
      for (int run = 0; run < CLEAR_RUNS; run++) begin
        hs_apb_xfer_t xfers[$];
        longint cleared;
        xfers.push_back('{write: 1, addr: REG_CNT_CLEAR, wdata: CNT_CLEAR_ALL, strb: '1, default: 0});
        for (int j = 0; j < $urandom_range(2, 5); j++)
        xfers.push_back('{addr: reg_cnt_lo(CNT_PRED_HIT), strb: '1, default: 0});
        xfers.push_back('{addr: REG_ERR_COUNT, strb: '1, default: 0});
        u_apb.transfers(xfers);
        cleared = xfers[0].done;
        if (meet_hits_by(cleared) != meet_hits_by(cleared - 1)) at_clear++;
        if (meet_hits_by(cleared - 1) != meet_hits_by(cleared - 2)) before_clear++;
        foreach (xfers[j]) begin
          string what = $sformatf("run %0d transfer %0d", run, j);
          check(!xfers[j].error, $sformatf("%s: PSLVERR", what));
          if (xfers[j].addr == REG_ERR_COUNT)
            check(xfers[j].rdata == 0, $sformatf("%s: ERR_COUNT reads %0d", what, xfers[j].rdata));
          else if (xfers[j].addr == reg_cnt_lo(CNT_PRED_HIT)) begin
            longint low = meet_hits_by(xfers[j].done - 3) - meet_hits_by(cleared - 1);
            longint high = meet_hits_by(xfers[j].done - 2) - meet_hits_by(cleared - 1);
            reads++;
            check(longint'(xfers[j].rdata) >= low && longint'(xfers[j].rdata) <= high, $sformatf(
                  "%s: PRED_HIT reads %0d %0d cycles after the clear, the record gives %0d to %0d",
                  what, xfers[j].rdata, xfers[j].done - cleared, low, high));
          end
        end
        cycles($urandom_range(5));
      end
      wait (done);
    end
  join
  wait_idle();
  reg_write(REG_CNT_CLEAR, CNT_CLEAR_ALL);
  for (int i = 0; i < 200; i++)
  void'(read_line(make_addr($urandom_range(15), 300 + $urandom_range(5)), sid_t'(i % 8),
                  make_user(16'h9c05)));
  wait_idle();
  $display("meet_clear: %0d clears, %0d PRED_HIT reads, hits in the clear's cycle in %0d runs and in the cycle before in %0d",
           CLEAR_RUNS, reads, at_clear, before_clear);
  check(at_clear > 0 && before_clear > 0,
        "the sweep has hits in the clear's own cycle and in the cycle before it");
  check_counters();
endtask

// First cycle at or after a cycle in which irq_o is high, kept by a monitor
longint meet_irq_from;
longint meet_irq_rise;

always @(posedge clk) begin
  if (irq === 1'b1 && meet_irq_rise < 0 && cycle >= meet_irq_from) meet_irq_rise = cycle;
end

// A read of a fresh line whose fill fails on its first beat, so the MSHR
// file reports a FILL event. A write to a register is placed so that its
// access phase completes offset cycles after the cycle in which irq_o
// first rose in the calibration round, which only FILL enables. Returns the
// write's cycle and the cycle of irq_o's rise in this round.
task automatic meet_fill_event(int k, longint delay, int offset, bit [11:0] addr, bit [31:0] data,
                               output longint done, output longint rise, output hs_txn a);
  hs_addr_t l = merge_addr(800 + k, 1700 + k);
  hs_apb_xfer_t xfers[$];
  u_mem.fail_resp = RESP_SLVERR;
  u_mem.fail_next_read[line_at(l)] = BEATS_PER_LINE'(1);
  meet_irq_from = cycle;
  meet_irq_rise = -1;
  a = read_line(l, 12'h960, make_user(16'h9600));
  while (a.t_addr == 0) @(posedge clk);
  done = -1;
  if (delay >= 0) begin
    xfers.push_back('{write: 1, addr: addr, wdata: data, strb: '1, default: 0});
    while (cycle + 2 < a.t_addr + delay + offset) @(posedge clk);
    u_apb.transfers(xfers);
    done = xfers[0].done;
  end
  wait_idle();
  rise = meet_irq_rise;
endtask

// Threshold of a sweep: the lowest offset whose outcome is the late one,
// when every lower offset has the early one and every higher the late one;
// otherwise a value that no check accepts
function automatic int meet_threshold(bit late[int]);
  int first = 1000;
  foreach (late[o]) if (late[o] && o < first) first = o;
  foreach (late[o]) if (late[o] != (o >= first)) return -1000;
  return first;
endfunction

// Write-one-to-clear against a new error event, from a few cycles before the
// event to a few after. IRQ_STATUS.FILL: an event and a clear of the bit in
// one cycle leave it set, so the bit must be seen in irq_o in every round,
// and it ends clear only when the clear came after the event. ERR_STATUS
// .VALID, with the log holding an older event: a clear before the new event
// lets the log take it, and a clear in its cycle or later leaves the log
// empty with OVERFLOW set, so the event is never lost. ERR_STATUS.OVERFLOW,
// with the log full: a clear in the event's cycle leaves it set, as for
// IRQ_STATUS. Each outcome moves with the offset at one threshold. The
// thresholds of IRQ_STATUS and OVERFLOW are the same, and that of VALID lies
// one cycle earlier, because the log is empty only from the cycle after the
// clear.
localparam int W1C_FIRST = -4;
localparam int W1C_LAST = 4;

task automatic test_meet_w1c();
  longint delay;
  longint unused_done;
  longint rise;
  bit irq_late[int];
  bit log_late[int];
  bit overflow_late[int];
  int irq_at;
  int log_at;
  int overflow_at;
  int k = 0;
  hs_txn a;
  bit [31:0] value;
  bit [31:0] info;
  bit [31:0] addr_lo;
  int unsigned count_before;
  int unsigned count;
  u_mem.read_latency = 40;
  u_mem.jitter = 0;
  u_apb.write(REG_IRQ_ENABLE, irq_bit(ERR_FILL));

  // Calibration: the cycles from a's AR handshake to irq_o's rise
  meet_fill_event(k++, -1, 0, 12'h0, 32'h0, unused_done, rise, a);
  check(rise >= 0, "calibration: irq_o rose for the FILL event");
  delay = rise - a.t_addr;
  $display("meet_w1c: irq_o rose %0d cycles after the AR handshake", delay);
  u_apb.write(REG_ERR_STATUS, ERR_STATUS_VALID | ERR_STATUS_OVERFLOW);
  u_apb.write(REG_IRQ_STATUS, IRQ_ALL);

  // IRQ_STATUS.FILL cleared around the event
  for (int offset = W1C_FIRST; offset <= W1C_LAST; offset++) begin
    longint done;
    int rel;
    err_count(count_before);
    meet_fill_event(k++, delay, offset, REG_IRQ_STATUS, irq_bit(ERR_FILL), done, rise, a);
    reg_read(REG_IRQ_STATUS, value);
    err_count(count);
    rel = int'(done - rise);
    $display("meet_w1c: IRQ_STATUS clear %0d cycles after irq_o rose, FILL bit %0d", rel,
             (value & irq_bit(ERR_FILL)) != 0);
    check(rise >= 0, $sformatf("IRQ clear at offset %0d: irq_o rose for the event", offset));
    check(count == count_before + 1, $sformatf(
          "IRQ clear at offset %0d: ERR_COUNT grew by %0d", offset, count - count_before));
    check(a.error_half == '1, $sformatf("IRQ clear at offset %0d: the read gets SLVERR on both halves",
                                         offset));
    if (rise >= 0) irq_late[rel] = (value & irq_bit(ERR_FILL)) == 0;
    u_apb.write(REG_ERR_STATUS, ERR_STATUS_VALID | ERR_STATUS_OVERFLOW);
    u_apb.write(REG_IRQ_STATUS, IRQ_ALL);
  end

  // ERR_STATUS.VALID cleared around a second event
  for (int offset = W1C_FIRST - 1; offset <= W1C_LAST - 1; offset++) begin
    longint done;
    int rel;
    hs_txn first;
    meet_fill_event(k++, -1, 0, 12'h0, 32'h0, unused_done, rise, first);
    u_apb.write(REG_IRQ_STATUS, IRQ_ALL);
    reg_read(REG_ERR_STATUS, value);
    check(value == ERR_STATUS_VALID, $sformatf(
          "VALID clear at offset %0d: the log holds the first event (%h)", offset, value));
    meet_fill_event(k++, delay, offset, REG_ERR_STATUS, ERR_STATUS_VALID, done, rise, a);
    reg_read(REG_ERR_STATUS, value);
    reg_read(REG_ERR_ADDR_LO, addr_lo);
    rel = int'(done - rise);
    $display("meet_w1c: ERR_STATUS.VALID clear %0d cycles after irq_o rose, ERR_STATUS %h", rel,
             value);
    check(rise >= 0, $sformatf("VALID clear at offset %0d: irq_o rose for the event", offset));
    if (value == ERR_STATUS_VALID)
      check(addr_lo == a.addr[31:0] - 32'(a.addr[OFFSET_W-1:0]), $sformatf(
            "VALID clear at offset %0d: the log holds the second event, address %h", offset,
            addr_lo));
    else
      check(value == ERR_STATUS_OVERFLOW, $sformatf(
            "VALID clear at offset %0d: ERR_STATUS %h, expected the log empty with OVERFLOW",
            offset, value));
    if (rise >= 0) log_late[rel] = value != ERR_STATUS_VALID;
    u_apb.write(REG_ERR_STATUS, ERR_STATUS_VALID | ERR_STATUS_OVERFLOW);
    u_apb.write(REG_IRQ_STATUS, IRQ_ALL);
  end

  // ERR_STATUS.OVERFLOW cleared around a third event, with the log full
  for (int offset = W1C_FIRST; offset <= W1C_LAST; offset++) begin
    longint done;
    int rel;
    hs_txn earlier;
    for (int e = 0; e < 2; e++) meet_fill_event(k++, -1, 0, 12'h0, 32'h0, unused_done, rise, earlier);
    u_apb.write(REG_IRQ_STATUS, IRQ_ALL);
    reg_read(REG_ERR_STATUS, value);
    check(value == (ERR_STATUS_VALID | ERR_STATUS_OVERFLOW), $sformatf(
          "OVERFLOW clear at offset %0d: the log holds an event and OVERFLOW is set (%h)", offset,
          value));
    meet_fill_event(k++, delay, offset, REG_ERR_STATUS, ERR_STATUS_OVERFLOW, done, rise, a);
    reg_read(REG_ERR_STATUS, value);
    rel = int'(done - rise);
    $display("meet_w1c: ERR_STATUS.OVERFLOW clear %0d cycles after irq_o rose, ERR_STATUS %h", rel,
             value);
    check(rise >= 0, $sformatf("OVERFLOW clear at offset %0d: irq_o rose for the event", offset));
    check((value & ERR_STATUS_VALID) != 0, $sformatf(
          "OVERFLOW clear at offset %0d: the log still holds the first event (%h)", offset, value));
    if (rise >= 0) overflow_late[rel] = (value & ERR_STATUS_OVERFLOW) == 0;
    u_apb.write(REG_ERR_STATUS, ERR_STATUS_VALID | ERR_STATUS_OVERFLOW);
    u_apb.write(REG_IRQ_STATUS, IRQ_ALL);
  end

  u_apb.write(REG_IRQ_ENABLE, 32'h0);
  irq_at = meet_threshold(irq_late);
  log_at = meet_threshold(log_late);
  overflow_at = meet_threshold(overflow_late);
  $display("meet_w1c: OVERFLOW clears from %0d cycles after irq_o's rise", overflow_at);
  check(overflow_at == irq_at, $sformatf(
        "OVERFLOW ends clear exactly when the clear follows the event (threshold %0d, IRQ %0d)",
        overflow_at, irq_at));
  check(overflow_late.exists(overflow_at - 1) && overflow_late.exists(overflow_at),
        "the OVERFLOW sweep covers both sides of its threshold");
  $display("meet_w1c: IRQ_STATUS clears from %0d cycles after irq_o's rise, the log takes the event up to %0d",
           irq_at, log_at - 1);
  check(irq_at == 0 || irq_at == -1, $sformatf(
        "IRQ_STATUS.FILL ends clear exactly when the clear follows the event (threshold %0d)",
        irq_at));
  check(log_at == irq_at - 1, $sformatf(
        "the log takes the event exactly when VALID was cleared before it (threshold %0d, IRQ %0d)",
        log_at, irq_at));
  check(irq_late.exists(irq_at - 1) && irq_late.exists(irq_at) && log_late.exists(log_at - 1) &&
        log_late.exists(log_at), "the sweeps cover both sides of each threshold");
  check_counters();
endtask

// Clean and invalidate by set and way of the way that L's MSHR holds, while
// the requester keeps 8 partial writes of L outstanding. Partition 1 has only
// way 0, so read R0 of L allocates way 0 of its set, and memory answers
// every fetch of L with SLVERR. The targets held at each failing fill get
// SLVERR, the MSHR invalidates the way, and the next write of L takes way 0
// again with a new MSHR and fetches, taking new appends while that fetch is
// out, so way 0 is free of an MSHR only for a few cycles after each
// invalidate. The operation is started 1,000 cycles after R0's
// handshake and must complete within the limit that starve_maint_append
// takes from the specification's rules. The stream then stops, and the
// operation must complete in any case. In the second form the fills are
// good and the operation is started 50 cycles after R0's handshake, while
// R0's fetch is out and the writes are being appended, so it must wait for
// that MSHR and then complete. Its writes hit way 0 after the fill.
task automatic test_meet_maint_way(bit fail_fills = 1, int unsigned start_after = APPEND_START);
  hs_addr_t line_addr = make_addr(72, 10);
  hs_line_t line = line_at(line_addr);
  int unsigned set = 10;
  hs_txn writes[$];
  hs_txn first_read;
  int unsigned sent = 0;
  int unsigned answered_before;
  int unsigned answered_during;
  int unsigned fetches_during;
  int unsigned allocations = 0;
  int r0_commit;
  int start_commits;
  longint limit;
  longint start;
  longint done_cycle = -1;
  bit stop = 0;
  bit error;
  bit [31:0] status;

  maint_irq_only();
  reg_write(reg_part(1), 32'h0000_0001);
  u_mem.read_latency = fail_fills ? 100 : 200;
  u_mem.write_latency = APPEND_WRITE_LATENCY;
  u_mem.fail_resp = RESP_SLVERR;
  cycles(2);
  limit = (MSHR_TARGETS + 2) * (u_bound.budget_data + u_bound.budget_owt) + PIPE_STAGES;
  start_commits = commit_log.size();

  first_read = read_line(line_addr, 12'h970, make_user(16'h9700, 1));
  fork
    begin : write_stream
      while (!stop) begin
        if (fail_fills && !u_mem.fail_next_read.exists(line)) u_mem.fail_next_read[line] = '1;
        drop_answered(writes);
        while (pending(writes) < APPEND_WRITES) begin
          writes.push_back(write_bytes(line_addr + 8 * (sent % 8), 3, sid_t'(12'h980 + sent % 16),
                                       make_user(16'h9710, 1)));
          sent++;
        end
        @(posedge clk);
      end
      u_mem.fail_next_read.delete(line);
    end

    begin : operation
      while (first_read.t_addr == 0 && cycle < max_cycles) @(posedge clk);
      while (cycle < first_read.t_addr + start_after) @(posedge clk);
      answered_before = sent - pending(writes);
      fetches_during = line_fetches(line, 0);
      maint_start(MAINT_CINV, MAINT_MODE_SETWAY, 0, set, 0, error);
      check(!error, "maint_way: START answered OKAY");
      start = cycle;
      do u_apb.read(REG_MAINT_STATUS, status);
      while (!status[MAINT_STATUS_DONE] && cycle - start <= 2 * limit);
      if (status[MAINT_STATUS_DONE]) done_cycle = cycle;
      answered_during = sent - pending(writes) - answered_before;
      fetches_during = line_fetches(line, 0) - fetches_during;
      stop = 1;
    end
  join

  r0_commit = find_commit(start_commits, OP_READ, line);
  check(r0_commit >= 0 && commit_log[r0_commit].outcome == OUT_MISS && commit_log[r0_commit].way == 0,
        "maint_way: R0 allocates way 0");
  for (int i = start_commits; i < commit_log.size(); i++)
  if (commit_log[i].line == line && commit_log[i].op == OP_WRITE &&
      commit_log[i].outcome == OUT_MISS && commit_log[i].way == 0)
    allocations++;
  $display(
      "maint_way: clean and invalidate of set %0d way 0 %s %0d cycles after START (limit %0d), %0d writes of L answered and %0d fetches of L meanwhile, %0d sent in all, %0d allocations of way 0 by writes of L",
      set, done_cycle >= 0 ? "done" : "still not done",
      (done_cycle >= 0) ? done_cycle - start : cycle - start, limit, answered_during,
      fetches_during, sent, allocations);
  check(done_cycle >= 0 && done_cycle - start <= limit, $sformatf(
        "maint_way: MAINT_STATUS shows the operation done within %0d cycles of START while the writes went on",
        limit));
  check(answered_during > 0, "maint_way: the writes of L went on during the operation");
  if (fail_fills)
    check(allocations > 1, "maint_way: writes of L took way 0 again after a failed fill");
  else
    check(done_cycle > fetch_done(line, 0), "maint_way: the operation completes after R0's fill");

  // Without the stream the operation must finish
  maint_wait(1, status, "maint_way");
  maint_clear("maint_way");
  wait_idle();
  u_apb.write(REG_ERR_STATUS, ERR_STATUS_VALID | ERR_STATUS_OVERFLOW);
  u_apb.write(REG_IRQ_STATUS, IRQ_ERRORS);
  check_counters();
endtask

// Dispatch
task automatic run_meet_test(string name, output bit found);
  found = 1;
  case (name)
    "meet_append_gap": test_meet_append_gap();
    "meet_list_full":  test_meet_list_full();
    "meet_served_slot": test_meet_served_slot();
    "meet_banks":      test_meet_banks();
    "meet_apb":        test_meet_apb();
    "meet_clear":      test_meet_clear();
    "meet_w1c":        test_meet_w1c();
    "meet_maint_way":  test_meet_maint_way();
    "meet_maint_way_fill": test_meet_maint_way(0, 50);
    default:           found = 0;
  endcase
endtask
