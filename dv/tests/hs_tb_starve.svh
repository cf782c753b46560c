// Requests that compete for good with a stream of others, included in module tb

// Fetches that memory holds until the test lets them go, far longer than any
// check window below
localparam int unsigned HELD_LATENCY = 60000;

// Requests that were sent and have not had their last R beat or B
function automatic int unsigned pending(ref hs_txn txns[$]);
  int unsigned n = 0;
  foreach (txns[i]) if (txns[i].is_write ? txns[i].t_b_done < 0 : txns[i].t_r_done < 0) n++;
  return n;
endfunction

function automatic void drop_answered(ref hs_txn txns[$]);
  while (txns.size() > 0 && (txns[0].is_write ? txns[0].t_b_done >= 0 : txns[0].t_r_done >= 0))
    void'(txns.pop_front());
endfunction

// Commits of the log from start up to but not including stop, of the given
// operation in a set, or in any set with -1
function automatic int unsigned commits_in(int start, int stop, hs_op_e op, int set = -1);
  int unsigned n = 0;
  for (int i = start; i < stop && i < commit_log.size(); i++)
  if (commit_log[i].op == op && (set < 0 || int'(commit_log[i].set) == set)) n++;
  return n;
endfunction

// Maintenance commits of a tag bank from start on
function automatic int unsigned walk_commits(int start, int bank);
  int unsigned n = 0;
  for (int i = start; i < commit_log.size(); i++)
  if (commit_log[i].op == OP_MAINT && int'(commit_log[i].set[0]) == bank) n++;
  return n;
endfunction

// Set hold and MSHR reservation. Bank-0 set 0 holds 16 dirty lines, and
// partition 1 is uncached. Memory holds 62 fetches of partition-1 reads,
// and idle bank 1 keeps the reserved MSHR index of its own (hold rule 5), so
// bank 0 is left one MSHR, which cycles with memory latency D. Read X misses in
// set 0 while a stream of full-line write hits to set 0 (F, no MSHR) and of
// partition-1 reads to other bank-0 sets (P, an MSHR each and no way) keeps
// the bank's queue busy. An F issues every 5 cycles, each holding set 0 for
// the 4 cycles after it, so when the free MSHR's turn (D and a fixed part)
// is a multiple of 5 cycles, every freed MSHR can come back while set 0 is
// held and go to a P. Five consecutive values of D meet every phase, and X
// must be answered at each while the stream runs.
//
// The completion bound of the specification does not cover X, because the
// held fetches raise L_R, and with it the bound, far past the test. We take
// 2,000 cycles from X's AR handshake to its first R beat instead, about 40
// turns of the free MSHR.
localparam int unsigned HOLD_X_LIMIT = 2000;
localparam int unsigned HOLD_STREAM_CYCLES = HOLD_X_LIMIT + 500;
localparam int unsigned HOLD_FIRST_LATENCY = 40;
localparam int unsigned HOLD_LATENCIES = 5;
localparam int unsigned HOLD_P_BACKLOG = 4;
localparam int unsigned HOLD_F_BACKLOG = 6;
localparam int unsigned HOLD_HELD_SET = NUM_SETS / 2;
localparam int unsigned HOLD_HELD = NUM_MSHRS - 2;

task automatic test_starve_set_hold();
  hs_addr_t dirty[NUM_WAYS];
  int unsigned over = 0;
  int unsigned p_next = 0;
  longint worst = 0;

  reg_write(reg_part(1), 32'h0);
  u_mem.reorder = 1;

  // Sixteen dirty lines in set 0. A write miss keeps its victim's position,
  // so the lines are read in first under force_lru and then written. Each X
  // then evicts the oldest of them, D0 in the first round, D1 in the next,
  // and the stream writes only those that stay.
  reg_write(REG_CTRL, 32'h1 << CTRL_FORCE_LRU);
  for (int w = 0; w < NUM_WAYS; w++) begin
    dirty[w] = make_addr(1 + w, 0);
    void'(read_line(dirty[w], sid_t'(12'h300 + w), make_user(16'h7000)));
    wait_idle();
  end
  for (int w = 0; w < NUM_WAYS; w++)
    void'(write_line(dirty[w], sid_t'(12'h300 + w), make_user(16'h7000)));
  wait_idle();
  for (int w = 0; w < NUM_WAYS; w++)
    check(model.valid[0][w] && model.dirty[0][w], $sformatf(
          "set_hold: way %0d of set 0 holds a dirty line", w));

  for (int round = 0; round < HOLD_LATENCIES; round++) begin
    int unsigned latency = HOLD_FIRST_LATENCY + round;
    hs_addr_t x_addr = make_addr(100 + round, 0);
    hs_txn held[$];
    hs_txn p_sent[$];
    hs_txn f_sent[$];
    hs_txn x;
    int x_log;
    int x_commit = -1;
    int x_end;
    int unsigned f_count = 0;
    int unsigned p_count = 0;
    bit stop = 0;
    longint wait_cycles;

    // Held fetches, from partition-1 reads of bank-0 sets. Reads of one
    // line half take one RDB row each, so the held reads leave the ingress
    // enough rows.
    u_mem.read_latency = HELD_LATENCY;
    for (int i = 0; i < HOLD_HELD; i++)
      held.push_back(read_half(make_addr(40 + round, HOLD_HELD_SET + 2 * i), sid_t'(12'h100 + i), make_user(16'h7100, 1)));
    while (u_mem.reads.size() < HOLD_HELD && cycle < max_cycles) @(posedge clk);
    cycles(20);
    check(u_mem.reads.size() == HOLD_HELD, $sformatf(
          "set_hold: memory holds %0d fetches, expected %0d", u_mem.reads.size(), HOLD_HELD));
    u_mem.read_latency = latency;

    fork
      begin : p_stream
        while (!stop) begin
          drop_answered(p_sent);
          if (pending(p_sent) < HOLD_P_BACKLOG) begin
            int unsigned set = 2 * (1 + p_next % (NUM_SETS / 2 - 1));
            longint unsigned tag = 200 + p_next / (NUM_SETS / 2 - 1);
            p_sent.push_back(read_half(make_addr(tag, set), sid_t'(12'h200 + p_next % 64),
                                       make_user(16'h7200, 1)));
            p_next++;
            p_count++;
          end
          @(posedge clk);
        end
      end

      begin : f_stream
        while (!stop) begin
          drop_answered(f_sent);
          if (pending(f_sent) < HOLD_F_BACKLOG && u_req.aw_queue.size() == 0) begin
            int unsigned line = round + 1 + f_count % (NUM_WAYS - round - 1);
            f_sent.push_back(write_line(dirty[line], sid_t'(12'h310 + f_count % 16),
                                        make_user(16'h7300)));
            f_count++;
          end
          @(posedge clk);
        end
      end

      begin : read_x
        cycles(200);
        x_log = commit_log.size();
        x = read_line(x_addr, 12'h400, make_user(16'h7400));
        while (x.t_addr == 0 && cycle < max_cycles) @(posedge clk);
        while (cycle - x.t_addr < HOLD_STREAM_CYCLES) @(posedge clk);
        stop = 1;
      end
    join

    // X's wait, and the stream that ran beside it
    for (int i = x_log; i < commit_log.size(); i++)
    if (commit_log[i].op == OP_READ && commit_log[i].line == line_at(x_addr)) begin
      x_commit = i;
      break;
    end
    x_end = (x_commit >= 0) ? x_commit : commit_log.size();
    wait_cycles = (x.t_first > 0) ? x.t_first - x.t_addr : cycle - x.t_addr;
    if (wait_cycles > worst) worst = wait_cycles;
    if (x.t_first <= 0 || wait_cycles > HOLD_X_LIMIT) over++;
    $display(
        "set_hold: D = %0d, X %s %0d cycles after its AR handshake (limit %0d), %0d F and %0d P commits before X's commit, %0d F and %0d P sent",
        latency, x.t_first > 0 ? "answered" : "still waiting", wait_cycles, HOLD_X_LIMIT,
        commits_in(x_log, x_end, OP_WRITE, 0), commits_in(x_log, x_end, OP_READ),
        f_count, p_count);
    check(x.t_first > 0 && wait_cycles <= HOLD_X_LIMIT, $sformatf(
          "set_hold: D = %0d, X answered within %0d cycles of its AR handshake while the stream ran",
          latency, HOLD_X_LIMIT));

    // Let the held fetches go, and drain
    u_mem.release_reads();
    u_mem.read_latency = 20;
    wait_idle();
  end

  $display("figure: set_hold worst wait of X %0d cycles (limit %0d), %0d of %0d latencies over",
           worst, HOLD_X_LIMIT, over, HOLD_LATENCIES);
  check_counters();
endtask

// A read beside a full flush. Every bank-0 way holds a valid clean line, so
// bank 0's walk issues every other cycle and each of its commits rewrites a
// set row. Bank 1's walk waits at set 1, way 0, where a partition-2 read has
// allocated and memory holds the fill, so the flush runs for the whole test.
// Bank 1 meanwhile serves read hits to other sets. Read X hits a line of a
// bank-0 set that the walk has not reached, and is sent at consecutive cycle
// offsets from a bank-0 flush commit to meet both phases of the walk. The
// bank alternates maintenance and queued requests, so X must be answered
// within 100 cycles of its AR handshake while the flush runs.
localparam int unsigned FLUSH_X_LIMIT = 100;
localparam int unsigned FLUSH_OFFSETS = 8;
localparam int unsigned FLUSH_HOT_LINES = 8;

task automatic test_starve_flush_read();
  hs_addr_t hot[$];
  hs_addr_t fill_addr = make_addr(60, 1);
  hs_txn fill_read;
  hs_txn hits[$];
  hs_txn reads_x[$];
  int fill_log;
  int flush_log;
  int unsigned clean = 0;
  int unsigned over = 0;
  int unsigned hot_next = 0;
  longint worst = 0;
  bit stop = 0;
  bit error;
  bit [31:0] status;

  maint_irq_only();
  u_mem.reorder = 1;
  reg_write(REG_CTRL, 32'h1 << CTRL_FORCE_LRU);
  reg_write(reg_part(2), 32'h1);

  // Every way of bank 0 valid and clean, and a few lines of bank 1
  for (int s = 0; s < NUM_SETS; s += 2)
    for (int t = 0; t < NUM_WAYS; t++) begin
      void'(read_line(make_addr(t + 1, s), sid_t'(s), make_user(16'h7500)));
      wait_transfers(64);
    end
  for (int i = 0; i < FLUSH_HOT_LINES; i++) begin
    hot.push_back(make_addr(1, 3 + 2 * i));
    void'(read_line(hot[i], sid_t'(12'h530 + i), make_user(16'h7530)));
  end
  wait_idle();
  for (int s = 0; s < NUM_SETS; s += 2)
    for (int w = 0; w < NUM_WAYS; w++) if (model.valid[s][w] && !model.dirty[s][w]) clean++;
  check(clean == NUM_SETS / 2 * NUM_WAYS, $sformatf(
        "flush_read: %0d of %0d bank-0 ways hold a clean line", clean, NUM_SETS / 2 * NUM_WAYS));

  // Pending fill in way 0 of set 1
  fill_log = commit_log.size();
  u_mem.read_latency = HELD_LATENCY;
  fill_read = read_line(fill_addr, 12'h510, make_user(16'h7510, 2));
  while (u_mem.reads.size() == 0 && cycle < max_cycles) @(posedge clk);
  u_mem.read_latency = 20;
  check(commit_log.size() == fill_log + 1 && commit_log[fill_log].outcome == OUT_MISS &&
            commit_log[fill_log].way == 0, "flush_read: the partition-2 read allocates way 0 of set 1");

  fork
    begin : bank_one_hits
      while (!stop) begin
        drop_answered(hits);
        if (pending(hits) < 4) begin
          hits.push_back(read_half(hot[hot_next%FLUSH_HOT_LINES], sid_t'(12'h540 + hot_next % 16),
                                   make_user(16'h7540)));
          hot_next++;
        end
        @(posedge clk);
      end
    end

    begin : sweep
      cycles(50);
      flush_log = commit_log.size();
      maint_start(0, MAINT_MODE_FLUSH, '0, 0, 0, error);
      check(!error, "flush_read: START answered OKAY");
      for (int offset = 0; offset < FLUSH_OFFSETS; offset++) begin
        int unsigned x_set = NUM_SETS - 2 - 2 * offset;
        hs_addr_t x_addr = {model.line_of[x_set][NUM_WAYS-1], 6'b0};
        int seen = commit_log.size();
        longint walk_cycle;
        longint wait_cycles;
        int unsigned walked_during = 0;
        hs_txn x;

        // A bank-0 flush commit, then X the offset later
        while (walk_commits(seen, 0) == 0 && cycle < max_cycles) @(posedge clk);
        walk_cycle = cycle;
        cycles(offset);
        x = read_half(x_addr, sid_t'(12'h550 + offset), make_user(16'h7550));
        reads_x.push_back(x);
        while (x.t_addr == 0 && cycle < max_cycles) @(posedge clk);
        while (x.t_first == 0 && cycle - x.t_addr <= 4 * FLUSH_X_LIMIT) @(posedge clk);
        wait_cycles = (x.t_first > 0) ? x.t_first - x.t_addr : cycle - x.t_addr;
        for (int i = 0; i < commit_log.size(); i++)
        if (commit_log[i].op == OP_MAINT && commit_cycle[i] > x.t_addr &&
            commit_cycle[i] <= x.t_addr + wait_cycles)
          walked_during++;
        if (wait_cycles > worst) worst = wait_cycles;
        if (x.t_first <= 0 || wait_cycles > FLUSH_X_LIMIT) over++;
        $display(
            "flush_read: offset %0d, X to set %0d handshaken %0d cycles after a walk commit, %s %0d cycles after it (limit %0d), %0d walk commits meanwhile",
            offset, x_set, x.t_addr - walk_cycle, x.t_first > 0 ? "answered" : "still waiting",
            wait_cycles, FLUSH_X_LIMIT, walked_during);
        check(x.t_first > 0 && wait_cycles <= FLUSH_X_LIMIT && walked_during > 0, $sformatf(
              "flush_read: offset %0d, X answered within %0d cycles of its AR handshake while the flush ran",
              offset, FLUSH_X_LIMIT));
        cycles(20);
      end
      check(walk_commits(flush_log, 1) == 0 &&
                fill_read.t_r_done < 0, "flush_read: bank 1's walk waited at set 1 for the whole sweep");
      stop = 1;
    end
  join

  // Let the fill go, and the flush finish
  u_mem.release_reads();
  maint_wait(1, status, "flush beside read X");
  flush_check_guarantees("flush beside read X", 0);
  maint_clear("flush beside read X");
  wait_idle();
  foreach (reads_x[i])
    $display("flush_read: X of offset %0d answered %0d cycles after its AR handshake, %0d after the flush's START",
             i, reads_x[i].t_first - reads_x[i].t_addr, reads_x[i].t_first - maint_start_cycle);
  $display("flush_read: the flush completed %0d cycles after its START", maint_done_cycle - maint_start_cycle);
  $display("figure: flush_read worst wait of X %0d cycles (limit %0d), %0d of %0d offsets over",
           worst, FLUSH_X_LIMIT, over, FLUSH_OFFSETS);
  check_counters();
endtask

// Maintenance by address beside appends. Partition 1 is uncached, so read R0
// of line L takes an MSHR with no way, and the requester keeps 8 partial
// writes of L outstanding, sending a new one for every B. Writes that reach
// the MSHR are appended to it and written around after its fill, and later
// ones wait for the write-around of L ahead of them. A clean or an
// invalidate of L by address is started 1,000 cycles after R0's handshake.
//
// The specification bounds no maintenance operation, so we take the limit
// from the rules that it gives. An operation that waits for its line and a
// queued request are served in turn, so the operation should take L by the
// second time L is free of an MSHR, a write-around and an OWT entry. At the
// START at most MSHR_TARGETS writes of L are in the MSHR's list and one more
// is on its way to memory, and writes of one line go one at a time, each
// within T_D + T_OWT of the one before. That gives (MSHR_TARGETS + 2)
// (T_D + T_OWT) + PIPE_STAGES cycles, with the testbench's own budgets.
localparam int unsigned APPEND_WRITES = 8;
localparam int unsigned APPEND_START = 1000;
localparam int unsigned APPEND_WRITE_LATENCY = 50;

task automatic test_starve_maint_append(hs_maint_kind_e kind);
  hs_addr_t line_addr = make_addr(70, 6);
  hs_txn writes[$];
  hs_txn first_read;
  string what = $sformatf("maint_append %s", kind.name());
  int unsigned sent = 0;
  int unsigned answered_before;
  int unsigned answered_during;
  longint limit;
  longint start;
  longint done_cycle = -1;
  bit stop = 0;
  bit error;
  bit [31:0] status;

  maint_irq_only();
  reg_write(reg_part(1), 32'h0);
  u_mem.write_latency = APPEND_WRITE_LATENCY;
  cycles(2);
  limit = (MSHR_TARGETS + 2) * (u_bound.budget_data + u_bound.budget_owt) + PIPE_STAGES;

  first_read = read_line(line_addr, 12'h600, make_user(16'h7600, 1));
  fork
    begin : write_stream
      while (!stop) begin
        drop_answered(writes);
        while (pending(writes) < APPEND_WRITES) begin
          writes.push_back(write_bytes(line_addr + 8 * (sent % 8), 3, sid_t'(12'h610 + sent % 16),
                                       make_user(16'h7610, 1)));
          sent++;
        end
        @(posedge clk);
      end
    end

    begin : operation
      while (first_read.t_addr == 0 && cycle < max_cycles) @(posedge clk);
      while (cycle < first_read.t_addr + APPEND_START) @(posedge clk);
      answered_before = sent - pending(writes);
      maint_start(kind, MAINT_MODE_ADDR, line_addr, 0, 0, error);
      check(!error, $sformatf("%s: START answered OKAY", what));
      start = cycle;
      do u_apb.read(REG_MAINT_STATUS, status);
      while (!status[MAINT_STATUS_DONE] && cycle - start <= 2 * limit);
      if (status[MAINT_STATUS_DONE]) done_cycle = cycle;
      answered_during = sent - pending(writes) - answered_before;
      stop = 1;
    end
  join

  $display(
      "maint_append: %s of L by address %s %0d cycles after START (limit %0d), %0d writes of L answered meanwhile, %0d sent in all",
      kind.name(), done_cycle >= 0 ? "done" : "still not done", (done_cycle >= 0) ? done_cycle - start
      : cycle - start, limit, answered_during, sent);
  check(done_cycle >= 0 && done_cycle - start <= limit, $sformatf(
        "%s: MAINT_STATUS shows the operation done within %0d cycles of START while the writes went on",
        what, limit));
  check(answered_during > 0, $sformatf("%s: the writes of L went on during the operation", what));

  // Without the stream the operation must finish
  maint_wait(1, status, what);
  maint_clear(what);
  wait_idle();
  check_counters();
endtask

// Maintenance by set and way beside appends. Memory answers every fetch of
// line L with SLVERR. Read R0 of L misses and allocates a way, and the
// requester keeps 8 partial writes of L outstanding and sends a new one for
// every B. Each failed fill answers the targets it holds and invalidates its
// way, and the writes appended since re-arm the MSHR, which allocates a way
// and fetches again, so the MSHR stays live for as long as the writes come.
// 1,000 cycles after R0's handshake a clean and invalidate, the kind that a
// flush issues, is started on the set and the way of the latest allocation
// of L, while L is still being fetched again and again. The way is free
// only between a failed fill's OP_FILL_INVAL and the next re-arm.
//
// We take the limit of the test by address. The operation waits at most
// for the rounds of fetch, failed fill and error completions that the
// MSHR_TARGETS appends allowed during its wait can start.
localparam int unsigned WAY_SET = 10;
localparam int unsigned WAY_FETCH_WINDOW = 100;

task automatic test_starve_maint_way();
  hs_addr_t line_addr = make_addr(72, WAY_SET);
  hs_line_t line = line_at(line_addr);
  hs_txn writes[$];
  hs_txn first_read;
  string what = "maint_way";
  int unsigned way;
  int unsigned sent = 0;
  int unsigned answered_before;
  int unsigned answered_during;
  int unsigned fetches_before = 0;
  int first_log;
  longint limit;
  longint start;
  longint done_cycle = -1;
  bit found = 0;
  bit stop = 0;
  bit error;
  bit [31:0] status;

  maint_irq_only();
  reg_write(REG_CTRL, 32'h1 << CTRL_FORCE_LRU);
  u_mem.write_latency = APPEND_WRITE_LATENCY;
  cycles(2);
  limit = (MSHR_TARGETS + 2) * (u_bound.budget_data + u_bound.budget_owt) + PIPE_STAGES;

  first_log = commit_log.size();
  u_mem.fail_next_read[line] = '1;
  first_read = read_line(line_addr, 12'h620, make_user(16'h7620));
  fork
    begin : failing_fetches
      while (!stop) begin
        if (!u_mem.fail_next_read.exists(line)) u_mem.fail_next_read[line] = '1;
        @(posedge clk);
      end
    end

    begin : write_stream
      while (!stop) begin
        drop_answered(writes);
        while (pending(writes) < APPEND_WRITES) begin
          writes.push_back(write_bytes(line_addr + 8 * (sent % 8), 3, sid_t'(12'h630 + sent % 16),
                                       make_user(16'h7630)));
          sent++;
        end
        @(posedge clk);
      end
    end

    begin : operation
      while (first_read.t_addr == 0 && cycle < max_cycles) @(posedge clk);
      while (cycle < first_read.t_addr + APPEND_START) @(posedge clk);

      // The way of L's latest allocation, and L's fetches just before the
      // START
      for (int i = first_log; i < commit_log.size(); i++)
      if (commit_log[i].line == line && commit_log[i].outcome == OUT_MISS) begin
        way   = commit_log[i].way;
        found = 1;
      end
      foreach (u_mem.read_log[i])
      if (u_mem.read_log[i].line == line && u_mem.read_log[i].ar_cycle >= cycle - WAY_FETCH_WINDOW)
        fetches_before++;
      check(found, $sformatf("%s: a commit of L allocated a way", what));
      check(fetches_before > 0, $sformatf("%s: L was fetched in the %0d cycles before the START",
                                          what, WAY_FETCH_WINDOW));

      answered_before = sent - pending(writes);
      maint_start(MAINT_CINV, MAINT_MODE_SETWAY, '0, WAY_SET, way, error);
      check(!error, $sformatf("%s: START answered OKAY", what));
      start = cycle;
      do u_apb.read(REG_MAINT_STATUS, status);
      while (!status[MAINT_STATUS_DONE] && cycle - start <= 2 * limit);
      if (status[MAINT_STATUS_DONE]) done_cycle = cycle;
      answered_during = sent - pending(writes) - answered_before;
      stop = 1;
    end
  join

  $display(
      "maint_way: clean and invalidate of way %0d of L's set %s %0d cycles after START (limit %0d), %0d fetches of L in the %0d cycles before it, %0d writes of L answered meanwhile, %0d sent in all",
      way, done_cycle >= 0 ? "done" : "still not done", (done_cycle >= 0) ? done_cycle - start :
      cycle - start, limit, fetches_before, WAY_FETCH_WINDOW, answered_during, sent);
  check(done_cycle >= 0 && done_cycle - start <= limit, $sformatf(
        "%s: MAINT_STATUS shows the operation done within %0d cycles of START while the writes went on",
        what, limit));
  check(answered_during > 0, $sformatf("%s: the writes of L went on during the operation", what));

  // Without the stream the operation must finish
  u_mem.fail_next_read.delete(line);
  maint_wait(1, status, what);
  maint_clear(what);
  wait_idle();
  check_counters();
endtask

// Dispatch
task automatic run_starve_test(string name, output bit found);
  found = 1;
  case (name)
    "starve_set_hold":    test_starve_set_hold();
    "starve_flush_read":  test_starve_flush_read();
    "starve_maint_clean": test_starve_maint_append(MAINT_CLEAN);
    "starve_maint_inval": test_starve_maint_append(MAINT_INVAL);
    "starve_maint_way":   test_starve_maint_way();
    default:              found = 0;
  endcase
endtask
