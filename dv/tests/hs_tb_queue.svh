// Top-level tests of the bank queues

// X's limit, AR handshake to its R beat. The idle hit target (20) covers
// the path with empty queues, and REQ_QUEUE_DEPTH (PIPE_STAGES + 4) - 1 = 143
// the bank queue. That is the earlier count of T_Q, which the specification
// now gives as 159, and the test keeps the tighter limit that it has always
// passed. Up to DATA_QUEUE_DEPTH operations ahead of X
// in its data bank at 2 cycles each, and 4 R beats of reads picked ahead of
// it, add 20, so 183 cycles.
localparam int unsigned STARVE_HIT_TARGET = 20;
localparam int unsigned STARVE_QUEUE_BUDGET = REQ_QUEUE_DEPTH * (PIPE_STAGES + 4) - 1;
localparam int unsigned STARVE_LIMIT = STARVE_HIT_TARGET + STARVE_QUEUE_BUDGET +
    2 * DATA_QUEUE_DEPTH + 4;

// Stream length, well past the limit
localparam int unsigned STARVE_STREAM_CYCLES = 250;

localparam int unsigned STARVE_SET = 600;
localparam int unsigned STARVE_HOT_LINES = 64;
localparam int unsigned STARVE_SAME_SET_LINES = 4;
localparam int unsigned STARVE_CLEAN_TAGS = 3;

function automatic int unsigned starve_even_set(int unsigned i);
  int unsigned set = (2 * (i + 1)) % NUM_SETS;
  if (set >= STARVE_SET) set = (set + 2) % NUM_SETS;
  return set;
endfunction

// Read X of a bank-0 set against a stream of younger write hits. Bank 1 is
// kept busy with predicted read hits, so it can take the prediction slot in
// every cycle that it has priority, and bank 0 then issues the oldest
// unpredicted request, a younger write. The stream repeats a pattern, one
// letter a cycle: S a write to X's set, which holds the set, C a first write
// to a clean line of another set, which rewrites its tag row and closes a
// lookup slot 3 cycles later, D a write to a dirty line of another set, and
// a dot no write. Each pattern runs with X at every phase of it, once with
// writes of one line half, which hold an MSHR reservation at issue, and once
// with full-line writes, which do not.
task automatic test_queue_starve();
  string patterns[8] = '{"S....", "SDDDD", "SDCDD.", "SDDCD.", "SCDDD.", "SDCD", "SD", "SDC."};
  hs_addr_t hot[$];
  hs_addr_t same_set[$];
  hs_addr_t clean[$];
  hs_addr_t dirty[$];
  hs_addr_t x_addr = make_addr(1, STARVE_SET);
  int unsigned hot_next = 0;
  int unsigned same_next = 0;
  int unsigned dirty_next = 0;
  int unsigned round = 0;
  int unsigned over = 0;
  int unsigned x_log = 0;
  longint worst = 0;

  // Lines
  for (int i = 0; i < STARVE_HOT_LINES; i++) hot.push_back(make_addr(1, (2 * i + 1) % NUM_SETS));
  for (int i = 0; i < STARVE_SAME_SET_LINES; i++) same_set.push_back(make_addr(10 + i, STARVE_SET));
  for (int t = 0; t < STARVE_CLEAN_TAGS; t++)
    for (int i = 0; i < NUM_SETS / 2 - 1; i++)
      clean.push_back(make_addr(2 + t, starve_even_set(i)));
  for (int i = 0; i < NUM_SETS / 2 - 1; i++) dirty.push_back(make_addr(8, starve_even_set(i)));

  // Preload: clean lines by reads, dirty ones of other sets by full-line writes
  void'(read_line(x_addr, 12'h600, make_user(16'h6000)));
  foreach (hot[i]) void'(read_line(hot[i], sid_t'(12'h610 + i % 16), make_user(16'h6100)));
  foreach (same_set[i]) void'(read_line(same_set[i], sid_t'(12'h630 + i), make_user(16'h6300)));
  foreach (clean[i]) begin
    void'(read_line(clean[i], sid_t'(12'h620 + i % 16), make_user(16'h6200)));
    wait_transfers(64);
  end
  foreach (dirty[i]) begin
    void'(write_line(dirty[i], sid_t'(12'h640 + i % 16), make_user(16'h6400)));
    wait_transfers(32);
  end
  wait_idle();
  $display("queue_starve: preloaded by cycle %0d, %0d misses", cycle, stat_outcome[OUT_MISS]);

  for (int full = 0; full < 2; full++) begin
    foreach (patterns[p]) begin
      for (int phase = 0; phase < patterns[p].len(); phase++) begin
        hs_txn x;
        bit stop = 0;
        int unsigned misses = stat_outcome[OUT_MISS];
        int unsigned written = 0;
        int unsigned reused = 0;
        int unsigned passed = 0;
        longint latency;

        fork
          begin : bank_one_reads
            while (!stop) begin
              while (u_req.ar_queue.size() < 8) begin
                hs_addr_t line = hot[hot_next%STARVE_HOT_LINES];
                void'(read_half(line, sid_t'(12'h650 + hot_next % 16), make_user(16'h6500)));
                hot_next++;
              end
              @(posedge clk);
            end
          end

          begin : write_stream
            for (int c = 0; !stop; c++) begin
              byte letter = patterns[p][c%patterns[p].len()];
              hs_addr_t target;
              sid_t id;
              if (letter != "." && u_req.aw_queue.size() < 2) begin
                if (letter == "S") target = same_set[same_next++%STARVE_SAME_SET_LINES];
                else if (letter == "C" && clean.size() > 0) target = clean.pop_front();
                else begin
                  target = dirty[dirty_next++%dirty.size()];
                  if (letter == "C") reused++;
                end
                id = sid_t'(12'h670 + written % 16);
                if (full) void'(write_line(target, id, make_user(16'h6700)));
                else void'(write_half(target + 32 * (written % 2), id, make_user(16'h6700)));
                written++;
              end
              @(posedge clk);
            end
          end

          // Bank 1 issues a read in every cycle only while its queue holds a
          // backlog, because the AR channel brings at most one read a cycle.
          // We build one with a configuration drain that changes nothing, and
          // send X once the first commit of the new epoch shows the drain over.
          begin : read_x
            hs_epoch_t epoch;
            cycles(40);
            epoch = last_commit.epoch;
            u_apb.write(REG_STEAL_THRESHOLD, 32'd0);
            model.reg_write(REG_STEAL_THRESHOLD, 32'd0);
            while (last_commit.epoch == epoch) @(posedge clk);
            cycles(phase);
            x_log = commit_log.size();
            x = read_half(x_addr, 12'h660, make_user(16'h6600));
            cycles(STARVE_STREAM_CYCLES);
            stop = 1;
          end
        join
        wait_idle();

        // X's wait
        for (int i = x_log; i < commit_log.size(); i++) begin
          if (commit_log[i].op == OP_READ && commit_log[i].line == line_at(x_addr)) break;
          if (commit_log[i].op == OP_WRITE && SET_W'(commit_log[i].line) == STARVE_SET) passed++;
        end
        latency = x.t_first - x.t_addr;
        if (latency > worst) worst = latency;
        if (latency > STARVE_LIMIT) over++;
        $display(
            "queue_starve: round %0d, %s writes, pattern %s at phase %0d: %0d writes, %0d to X's set committed ahead of X, X answered %0d cycles after AR (limit %0d), %0d misses",
            round, full ? "full-line" : "half-line", patterns[p], phase, written, passed, latency,
            STARVE_LIMIT, stat_outcome[OUT_MISS] - misses);
        check(reused == 0, $sformatf(
              "round %0d: %0d clean writes found no clean line", round, reused));
        check(x.t_first > 0 && latency <= STARVE_LIMIT, $sformatf(
              "round %0d: X answered %0d cycles after its AR handshake, limit %0d",
              round,
              latency,
              STARVE_LIMIT
              ));
        round++;
      end
    end
  end

  $display("figure: queue_starve worst read wait %0d cycles (limit %0d), %0d of %0d rounds over",
           worst, STARVE_LIMIT, over, round);
  check_counters();
endtask

// Dispatch
task automatic run_queue_test(string name, output bit found);
  found = 1;
  case (name)
    "queue_starve": test_queue_starve();
    default:        found = 0;
  endcase
endtask
