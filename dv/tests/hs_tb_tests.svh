// Tests of the top-level testbench, included in module tb

string test_name;
int unsigned seed;
int unsigned checks_failed;

// Common steps

function automatic hs_addr_t make_addr(longint unsigned tag, int unsigned set,
                                       int unsigned offset = 0);
  return hs_addr_t'((tag << (SET_W + OFFSET_W)) | (longint'(set) << OFFSET_W) | offset);
endfunction

function automatic bit [S_USER_W-1:0] make_user(int unsigned pc, int unsigned part = 0);
  return {PART_W'(part), PC_W'(pc)};
endfunction

task automatic check(bit ok, string what);
  if (!ok) begin
    checks_failed++;
    $error("check: %s", what);
  end
endtask

// Policy 0's descriptor of a random feature, with random fields
task automatic write_random_feature();
  reg_write(reg_pol(0, POL_FEAT + 12'(4 * $urandom_range(9))),
            feat_word(hs_feat_kind_e'($urandom_range(6)), $urandom_range(20), $urandom_range(15),
                      $urandom_range(15), $urandom_range(1)));
endtask

task automatic cycles(int n);
  repeat (n) @(posedge clk);
endtask

task automatic reg_write(bit [11:0] addr, bit [31:0] data);
  bit [31:0] status;
  u_apb.write(addr, data);
  model.reg_write(addr, data);
  // Let the configuration drain, and a re-seed walk, finish before anything
  // else is written
  do u_apb.read(REG_STATUS, status); while (status[STATUS_DRAIN] || !status[STATUS_INIT_DONE]);
endtask

task automatic reg_read(bit [11:0] addr, output bit [31:0] data);
  u_apb.read(addr, data);
endtask

task automatic wait_init();
  bit [31:0] status;
  int polls = 0;
  do begin
    u_apb.read(REG_STATUS, status);
    polls++;
  end while (!status[STATUS_INIT_DONE] && polls < 10000);
  check(status[STATUS_INIT_DONE], "initialisation walk finished");
endtask

task automatic apply_reset(int hold = 8);
  @(negedge clk);
  rst_n = 1'b0;
  $display("reset asserted at cycle %0d for %0d cycles", cycle, hold);
  model.reset();
  sb.reset();
  repeat (hold) @(negedge clk);
  rst_n = 1'b1;
endtask

task automatic wait_idle(int limit = 100000);
  int waited = 0;
  while ((u_req.queued() > 0 || sb.outstanding() > 0 || !u_mem.idle() ||
            sb.writebacks_pending() > 0 || sb.reads_uncommitted() > 0) && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  check(waited < limit, $sformatf("traffic drained within %0d cycles", limit));
endtask

task automatic wait_transfers(int unsigned limit_outstanding);
  while (u_req.queued() + sb.outstanding() > limit_outstanding) @(posedge clk);
endtask

// One 64-byte read or full-line write
function automatic hs_txn read_line(hs_addr_t addr, sid_t id, bit [S_USER_W-1:0] user);
  return u_req.read(id, {addr[ADDR_W-1:OFFSET_W], 6'b0}, 1, 5, BURST_INCR, user);
endfunction

function automatic hs_txn read_half(hs_addr_t addr, sid_t id, bit [S_USER_W-1:0] user);
  return u_req.read(id, {addr[ADDR_W-1:5], 5'b0}, 0, 5, BURST_INCR, user);
endfunction

function automatic hs_txn write_line(hs_addr_t addr, sid_t id, bit [S_USER_W-1:0] user);
  beat_data_t data[$];
  beat_strb_t strb[$];
  for (int b = 0; b < BEATS_PER_LINE; b++) begin
    data.push_back({8{$urandom()}});
    strb.push_back('1);
  end
  return u_req.write(id, {addr[ADDR_W-1:OFFSET_W], 6'b0}, 1, 5, BURST_INCR, user, data, strb);
endfunction

// A write of the given bytes of one beat (narrow, single beat)
function automatic hs_txn write_bytes(hs_addr_t addr, int size, sid_t id, bit [S_USER_W-1:0] user);
  beat_data_t data[$];
  beat_strb_t strb[$];
  data.push_back({8{$urandom()}});
  strb.push_back(beat_lanes(addr, 0, size, BURST_INCR, 0));
  return u_req.write(id, addr, 0, size, BURST_INCR, user, data, strb);
endfunction

// A random burst inside one line; a few cross the line on purpose
function automatic hs_txn random_burst(bit is_write, hs_addr_t line_addr, sid_t id,
                                       bit [S_USER_W-1:0] user, int unsigned illegal_pct = 0);
  int size = $urandom_range(5);
  int bytes = 1 << size;
  int kind = $urandom_range(99);
  bit [1:0] burst;
  int len;
  int offset;
  beat_data_t data[$];
  beat_strb_t strb[$];
  hs_addr_t addr;
  if (kind < 60) begin
    burst = BURST_INCR;
    offset = $urandom_range(LINE_BYTES - 1);
    len = $urandom_range((LINE_BYTES - (offset / bytes) * bytes) / bytes - 1);
    if (len > 15) len = $urandom_range(15);
  end else if (kind < 85 && bytes < LINE_BYTES) begin
    burst = BURST_WRAP;
    do len = (2 << $urandom_range(3)) - 1; while ((len + 1) * bytes > LINE_BYTES);
    offset = ($urandom_range(LINE_BYTES - 1) / bytes) * bytes;
  end else begin
    burst = BURST_FIXED;
    len = 0;
    offset = ($urandom_range(LINE_BYTES - 1) / bytes) * bytes;
  end
  if ($urandom_range(99) < illegal_pct) begin
    burst = BURST_INCR;
    size = 5;
    offset = 32;
    len = 1;
  end
  addr = {line_addr[ADDR_W-1:OFFSET_W], 6'b0} + offset;
  if (!is_write) return u_req.read(id, addr, len, size, burst, user);
  for (int i = 0; i <= len; i++) begin
    beat_strb_t lanes = beat_lanes(addr, len, size, burst, i);
    data.push_back({8{$urandom()}});
    strb.push_back(($urandom_range(99) < 70) ? lanes : lanes & beat_strb_t'({8{$urandom()}}));
  end
  return u_req.write(id, addr, len, size, burst, user, data, strb);
endfunction

// Traffic knobs
task automatic set_backpressure(int unsigned pct);
  u_req.addr_gap_pct = pct;
  u_req.data_gap_pct = pct;
  u_req.rready_pct   = 100 - pct;
  u_req.bready_pct   = 100 - pct;
  u_mem.arready_pct  = 100 - pct;
  u_mem.awready_pct  = 100 - pct;
  u_mem.wready_pct   = 100 - pct;
  u_mem.rgap_pct     = pct;
  u_mem.bgap_pct     = pct;
endtask

// Event counters against the model
task automatic check_counters();
  bit [31:0] lo;
  bit [31:0] hi;
  for (int n = CNT_PRED_HIT; n < CNT_COUNT; n++) begin
    reg_read(reg_cnt_lo(n), lo);
    reg_read(reg_cnt_lo(n) + 12'h4, hi);
    check({hi, lo} == model.counters[n], $sformatf(
          "counter %0d is %0d, model %0d", n, {hi, lo}, model.counters[n]));
  end
endtask

task automatic finish_test();
  int unsigned failures;
  check(sb.reads_uncommitted() == 0, $sformatf(
        "%0d reads answered and never committed", sb.reads_uncommitted()));
  failures = checks_failed + model.mismatches + sb.errors + protocol_errors;
  $display(
      "summary: %0d commits (hit %0d, miss %0d, bypass %0d, noalloc %0d), %0d R beats checked, %0d writebacks checked, ended at cycle %0d of %0d",
      stat_commits, stat_outcome[OUT_HIT], stat_outcome[OUT_MISS], stat_outcome[OUT_BYPASS],
      stat_outcome[OUT_NOALLOC], sb.beats_checked, sb.writebacks_checked, cycle, max_cycles);
  merge_report();
  if (failures == 0) $display("TEST PASSED %s", test_name);
  else begin
    $display(
        "TEST FAILED %s: %0d checks, %0d model mismatches, %0d scoreboard errors, %0d protocol errors",
        test_name, checks_failed, model.mismatches, sb.errors, protocol_errors);
    $error("test failed");
  end
  $finish;
endtask

// Tests

// Reset, walk, one read miss and a hit of the same line
task automatic test_smoke();
  hs_addr_t addr = make_addr(5, 12, 0);
  int unsigned hits;
  bit [31:0] value;
  reg_read(REG_ID, value);
  check(value == REG_ID_RESET, $sformatf("ID reads %h", value));
  reg_read(REG_BUILD, value);
  check(value == build_value(), $sformatf("BUILD reads %h, expected %h", value, build_value()));
  check(NUM_SETS != 2048 || build_value() == BUILD_RESET,
        "BUILD of the full build matches the header");
  reg_read(REG_STEAL_THRESHOLD, value);
  check(value == 0, $sformatf("STEAL_THRESHOLD reads %0d after reset", value));
  reg_read(REG_LEADERS_MIN, value);
  check(value == LEADERS_MIN_RESET, $sformatf("LEADERS_MIN reads %0d after reset", value));
  for (int p = 0; p < NUM_POLICIES; p++) begin
    reg_read(reg_leaders(p), value);
    check(value == LEADERS_RESET_VALUE, $sformatf("LEADERS[%0d] reads %0d after reset", p, value));
  end
  reg_read(reg_pol(0, POL_T_BYPASS), value);
  check(value == 32'd96, $sformatf("t_bypass reads %0d after reset", value));
  reg_read(reg_pol(0, POL_FEAT + 12'h4), value);
  check(value == feat_word(FEAT_PC, 8, 2, 1, 1), $sformatf("feature 1 reads %h after reset", value
        ));
  void'(read_line(addr, 12'h1, make_user(16'h1000)));
  wait_idle();
  check(stat_commits == 1 && stat_outcome[OUT_HIT] == 0, "first read misses");
  hits = stat_outcome[OUT_HIT];
  void'(read_line(addr, 12'h2, make_user(16'h1000)));
  wait_idle();
  check(stat_outcome[OUT_HIT] == hits + 1, "second read hits");
  check(sb.beats_checked == 4, $sformatf("%0d R beats checked", sb.beats_checked));
  check_counters();
endtask

// Mixed random traffic over a few sets with backpressure and reordering
task automatic test_random(int unsigned count = 3000, int unsigned error_pct = 0, bit faults = 0,
                           int unsigned atomic_pct = 0, bit state_faults = 0);
  int unsigned sets[8];
  bit done = 0;
  for (int i = 0; i < 8; i++) sets[i] = (i * 37 + 1) % NUM_SETS;
  sets[0] = model.cfg.policy[0].sample_offset;
  u_mem.reorder = 1;
  u_mem.jitter = 40;
  u_mem.read_error_pct = error_pct;
  u_mem.write_error_pct = error_pct;
  set_backpressure(15);
  reg_write(reg_part(1), 32'h0000_00f0);
  reg_write(reg_part(2), 32'h0000_0001);
  reg_write(reg_part(3), 32'h0000_0000);
  fork
    begin
      for (int i = 0; i < count; i++) begin
        hs_addr_t addr = make_addr($urandom_range(40), sets[$urandom_range(7)]);
        sid_t id = sid_t'($urandom_range(15));
        bit [S_USER_W-1:0] user = make_user(
            16'h4000 + $urandom_range(7) * 16'h0111, ($urandom_range(9) < 7) ? 0 : $urandom_range(3)
        );
        if (atomic_pct > 0 && $urandom_range(99) < atomic_pct)
          void'(random_atomic(addr, atomic_id(id), user, 2));
        else void'(random_burst($urandom_range(99) < 40, addr, id, user, 2));
        wait_transfers(48);
      end
      done = 1;
    end
    if (faults) inject_random_faults(sets, done);
    if (state_faults) inject_state_faults(sets, done);
  join
  wait_idle();
  if (state_faults) finish_state_faults(sets);
  check_counters();
  model.check_permutations();
endtask

// Idle read hit: first R beat within 20 cycles of the AR handshake
task automatic test_fig_hit_latency();
  hs_addr_t addr = make_addr(9, 300, 0);
  hs_txn t;
  longint latency;
  void'(read_line(addr, 12'h3, make_user(16'h2000)));
  wait_idle();
  cycles(20);
  t = read_line(addr, 12'h3, make_user(16'h2000));
  wait_idle();
  latency = t.t_first - t.t_addr;
  $display("figure: idle read hit first beat %0d cycles after the AR handshake (target 20)",
           latency);
  check(last_commit.outcome == OUT_HIT, "the measured read hits");
  check(latency <= 20, "idle read hit latency");
endtask

// Random read hits: one 64-byte line every two cycles
task automatic test_fig_hit_rate(int unsigned lines = 512, int unsigned count = 4000);
  int unsigned hits;
  int unsigned done0;
  longint start;
  real rate;
  for (int i = 0; i < lines; i++) void'(read_line(make_addr(3, i), sid_t'(i), make_user(16'h3000)));
  wait_idle();
  hits  = stat_outcome[OUT_HIT];
  done0 = sb.reads_done;
  for (int i = 0; i < count; i++)
    void'(read_line(make_addr(3, $urandom_range(lines - 1)), sid_t'(i % 256), make_user(16'h3000)));
  // Steady state, between 10% and 90% of the reads
  while (!(sb.reads_done - done0 >= count / 10)) @(posedge clk);
  start = sb.read_done_cycle;
  while (!(sb.reads_done - done0 >= (count * 9) / 10)) @(posedge clk);
  rate = real'((count * 9) / 10 - count / 10) / real'(sb.read_done_cycle - start);
  wait_idle();
  $display("figure: random read hits %0.4f lines per cycle (target 0.5), %0d of %0d hit", rate,
           stat_outcome[OUT_HIT] - hits, count);
  check(stat_outcome[OUT_HIT] - hits == count, "every measured read hits");
  check(rate >= 0.5, "random read hit rate");
endtask

// Streaming misses against a slow memory: manager read bandwidth, with the
// first R beat of a fetch taken first_beat cycles after its AR handshake
int unsigned mem_beats_at[$];

task automatic test_fig_stream(int unsigned variant, int unsigned first_beat = 101,
                               int unsigned count = 2000);
  int unsigned beats0;
  longint start;
  longint stop;
  longint first_cycle = cycle;
  longint shortest = -1;
  real bandwidth;
  string name;
  u_mem.read_latency = first_beat - 1;
  u_mem.jitter = 0;
  u_mem.reorder = 0;
  set_backpressure(0);
  // Dirty victims: one way of every set is filled dirty first, and the
  // reads evict those lines through a one-way partition.
  if (variant == 2) begin
    reg_write(reg_part(1), 32'h0000_0001);
    for (int s = 0; s < NUM_SETS; s++)
    void'(write_line(make_addr(32, s), sid_t'(s % 1024), make_user(16'h5001, 1)));
    wait_idle();
    if (count > NUM_SETS) count = NUM_SETS;
  end
  beats0 = u_mem.read_beats;
  for (int i = 0; i < count; i++) begin
    hs_addr_t addr = make_addr(64 + i / NUM_SETS, i % NUM_SETS);
    sid_t id = sid_t'(i % 1024);
    case (variant)
      0: void'(read_line(addr, id, make_user(16'h5000)));
      1: begin
        void'(read_half(addr, id, make_user(16'h5000)));
        void'(read_half(addr + 32, sid_t'(id + 1024), make_user(16'h5000)));
      end
      default: void'(read_line(addr, id, make_user(16'h5000, 1)));
    endcase
  end
  // Measure between 10% and 90% of the fill beats
  while (!(u_mem.read_beats - beats0 >= (count * BEATS_PER_LINE) / 10)) @(posedge clk);
  start  = cycle;
  beats0 = u_mem.read_beats;
  while (!(u_mem.read_beats - beats0 >= (count * BEATS_PER_LINE * 8) / 10)) @(posedge clk);
  stop = cycle;
  bandwidth = real'(u_mem.read_beats - beats0) / real'(stop - start);
  name = (variant == 0) ? "64-byte reads" : (variant == 1) ? "32-byte reads" : "64-byte reads, dirty victims";
  wait_idle();
  foreach (u_mem.read_log[i])
  if (u_mem.read_log[i].ar_cycle >= first_cycle) begin
    longint wait_cycles = u_mem.read_log[i].r_first_cycle - u_mem.read_log[i].ar_cycle;
    if (shortest < 0 || wait_cycles < shortest) shortest = wait_cycles;
  end
  $display(
      "figure: streaming misses, %s, first beat %0d cycles after AR: %0.3f of the manager read bandwidth (target 0.9)",
      name, shortest, bandwidth);
  check(shortest == first_beat, $sformatf(
        "first R beat taken %0d cycles after the AR handshake, expected %0d", shortest, first_beat));
  check(bandwidth >= 0.9, $sformatf(
        "streaming miss bandwidth %0.3f with the first beat after %0d cycles", bandwidth,
        first_beat));

  // Both halves of a line come from one read at the manager port
  if (variant == 1) begin
    int unsigned reads[hs_line_t];
    int unsigned twice = 0;
    foreach (u_mem.read_log[i])
    if (u_mem.read_log[i].ar_cycle >= first_cycle) begin
      hs_line_t line = u_mem.read_log[i].line;
      if (reads.exists(line)) twice++;
      reads[line] = reads.exists(line) ? reads[line] + 1 : 1;
    end
    $display("fig_stream32: %0d lines read at the manager port, %0d of them more than once",
             reads.size(), twice);
    check(reads.size() == count && twice == 0, "every line of the stream is read once");
  end
  if (variant == 2)
    check(model.counters[CNT_DIRTY_VICTIM] >= count, $sformatf(
          "%0d dirty victims", model.counters[CNT_DIRTY_VICTIM]));
endtask

// 32-byte streaming with the first beat 100, 101 and 102 cycles after AR.
// Each run starts from reset, so that no run trains the predictor for the
// next.
task automatic test_fig_stream32();
  for (int first_beat = 100; first_beat <= 102; first_beat++) begin
    if (first_beat > 100) begin
      apply_reset();
      wait_init();
    end
    test_fig_stream(1, first_beat);
  end
endtask

// Scan-and-reuse trace: misses against the same slice in force-LRU mode
task automatic run_trace(string path, output int unsigned misses, output int unsigned accesses);
  int fd;
  int unsigned misses_before = stat_predicted[OUT_MISS] + stat_predicted[OUT_BYPASS] + stat_predicted[OUT_NOALLOC];
  int unsigned total = stat_predicted[OUT_HIT] + misses_before;
  string kind;
  longint unsigned addr;
  int unsigned pc;
  fd = $fopen(path, "r");
  check(fd != 0, $sformatf("trace %s opened", path));
  if (fd == 0) return;
  while ($fscanf(
      fd, "%s %h %h\n", kind, addr, pc
  ) == 3) begin
    void'(read_line(hs_addr_t'(addr), sid_t'(pc), make_user(pc)));
    wait_transfers(4);
  end
  $fclose(fd);
  wait_idle();
  misses = stat_predicted[OUT_MISS] + stat_predicted[OUT_BYPASS] + stat_predicted[OUT_NOALLOC] - misses_before;
  accesses = stat_predicted[OUT_HIT] + stat_predicted[OUT_MISS] + stat_predicted[OUT_BYPASS] +
        stat_predicted[OUT_NOALLOC] - total;
endtask

// The trace runs with the reset configuration unless +SCAN_BYPASS is given
int unsigned scan_bypass;

task automatic scan_config();
  if ($value$plusargs("SCAN_BYPASS=%d", scan_bypass))
    reg_write(reg_pol(0, POL_T_BYPASS), scan_bypass);
endtask

task automatic test_fig_scan();
  int unsigned misses_pred;
  int unsigned misses_lru;
  int unsigned accesses;
  string path = "dv/tests/cases/scan_reuse.trace";
  void'($value$plusargs("TRACE=%s", path));
  scan_config();
  run_trace(path, misses_pred, accesses);
  apply_reset();
  wait_init();
  reg_write(REG_CTRL, 32'h1 << CTRL_FORCE_LRU);
  run_trace(path, misses_lru, accesses);
  $display(
      "figure: scan-and-reuse trace, %0d misses against %0d with force-LRU, %0.1f%% fewer (target 25%%), %0d accesses",
      misses_pred, misses_lru, 100.0 * (1.0 - real'(misses_pred) / real'(misses_lru)), accesses);
  check(misses_lru > 0 && misses_pred * 4 <= misses_lru * 3, "miss reduction against force-LRU");
endtask

// The trace through the model alone, commit order = trace order
task automatic test_model_scan();
  int fd;
  string kind;
  longint unsigned addr;
  int unsigned pc;
  int unsigned misses[2];
  int unsigned accesses;
  string path = "dv/tests/cases/scan_reuse.trace";
  void'($value$plusargs("TRACE=%s", path));
  for (int mode = 0; mode < 2; mode++) begin
    model.reset();
    if (mode == 1) model.reg_write(REG_CTRL, 32'h1 << CTRL_FORCE_LRU);
    else if ($value$plusargs("SCAN_BYPASS=%d", scan_bypass))
      model.reg_write(reg_pol(0, POL_T_BYPASS), scan_bypass);
    misses[mode] = 0;
    accesses = 0;
    fd = $fopen(path, "r");
    check(fd != 0, "trace opened");
    if (fd == 0) return;
    while ($fscanf(
        fd, "%s %h %h\n", kind, addr, pc
    ) == 3) begin
      automatic hs_commit_t  rec = '0;
      automatic int unsigned hits_before = model.counters[CNT_PRED_HIT];
      rec.op    = OP_READ;
      rec.line  = line_of_addr(hs_addr_t'(addr));
      rec.set   = rec.line[SET_W-1:0];
      rec.pc    = PC_W'(pc);
      rec.epoch = 1;
      rec.predicted = 1;
      rec.offset = OFFSET_W'(addr);
      model.max_reports = 0;
      model.commit(rec);
      accesses++;
      if (model.counters[CNT_PRED_HIT] == hits_before) misses[mode]++;
    end
    $fclose(fd);
    $display("model: mode %0d hits %0d misses %0d bypasses %0d", mode, model.counters[CNT_PRED_HIT],
             model.counters[CNT_PRED_MISS], model.counters[CNT_PRED_BYPASS]);
  end
  model.mismatches = 0;
  $display(
      "model: scan-and-reuse trace, %0d misses against %0d with force-LRU, %0.1f%% fewer, %0d accesses",
      misses[0], misses[1], 100.0 * (1.0 - real'(misses[0]) / real'(misses[1])), accesses);
  check(misses[0] * 4 <= misses[1] * 3, "model miss reduction against force-LRU");
endtask

// Random commits through the model alone: recency stays a permutation and
// the counters add up
task automatic test_model_random();
  model.reset();
  model.max_reports = 0;
  model.reg_write(reg_part(1), 32'h0000_0f0f);
  model.reg_write(reg_part(2), 32'h0);
  for (int i = 0; i < 20000; i++) begin
    automatic hs_commit_t  rec = '0;
    automatic int unsigned set = $urandom_range(7) * SAMPLER_STRIDE + $urandom_range(2);
    rec.op      = ($urandom_range(3) == 0) ? OP_WRITE : OP_READ;
    rec.line    = hs_line_t'({32'($urandom_range(40)), SET_W'(set)});
    rec.set     = SET_W'(set);
    rec.pc      = PC_W'($urandom_range(7) * 16'h1111);
    rec.part    = PART_W'($urandom_range(2));
    rec.pending = ($urandom_range(3) == 0) ? hs_way_mask_t'($urandom()) : '0;
    rec.mshr    = MSHR_IDX_W'($urandom_range(NUM_MSHRS - 1));
    rec.epoch   = (i < 9000) ? 2 : 3;
    rec.offset  = OFFSET_W'($urandom());
    if (i == 9000) model.reg_write(REG_CTRL, 32'h1 << CTRL_FORCE_LRU);
    model.commit(rec);
  end
  model.check_permutations();
  check(model.commits == 20000, "every commit processed");
  check(
      model.counters[CNT_PRED_HIT] + model.counters[CNT_PRED_MISS] +
          model.counters[CNT_PRED_BYPASS] + model.counters[CNT_PRED_NOALLOC] +
          model.counters[CNT_WRITE_HIT] + model.counters[CNT_WRITE_MISS] +
          model.counters[CNT_WRITE_AROUND] == 20000,
      "outcome counters add up");
  $display("model: %0d hits, %0d misses, %0d bypasses, %0d without a way, %0d dirty victims",
           model.counters[CNT_PRED_HIT] + model.counters[CNT_WRITE_HIT],
           model.counters[CNT_PRED_MISS] + model.counters[CNT_WRITE_MISS],
           model.counters[CNT_PRED_BYPASS],
           model.counters[CNT_PRED_NOALLOC] + model.counters[CNT_WRITE_AROUND],
           model.counters[CNT_DIRTY_VICTIM]);
  model.mismatches = 0;
endtask

// Back-to-back accesses to one line at every cycle offset
task automatic test_same_line();
  for (int pattern = 0; pattern < 3; pattern++) begin
    for (int gap = 0; gap < 10; gap++) begin
      hs_addr_t addr = make_addr(200 + pattern * 16 + gap, 40 + gap);
      // Pattern 2 writes around the cache through a partition with no ways
      if (pattern == 2) reg_write(reg_part(4), 32'h0);
      case (pattern)
        0: void'(read_line(addr, 12'h10, make_user(16'h6000)));
        1: void'(read_line(addr, 12'h10, make_user(16'h6000)));
        default: void'(write_line(addr, 12'h11, make_user(16'h6001, 4)));
      endcase
      cycles(gap);
      case (pattern)
        0: void'(read_line(addr, 12'h12, make_user(16'h6000)));
        1: void'(write_bytes(addr + 8, 3, 12'h13, make_user(16'h6001)));
        default: void'(read_line(addr, 12'h12, make_user(16'h6000)));
      endcase
      void'(read_line(addr, 12'h14, make_user(16'h6000)));
      wait_idle();
    end
  end
endtask

// Evict, re-read, dirty and evict one line again under a memory that
// completes writes late and out of order
task automatic wait_responses();
  while (u_req.queued() > 0 || sb.outstanding() > 0) @(posedge clk);
endtask

task automatic test_writeback_race();
  u_mem.reorder = 1;
  u_mem.write_latency = 80;
  u_mem.jitter = 60;
  reg_write(reg_part(1), 32'h0000_0001);
  for (int round = 0; round < 8; round++) begin
    int unsigned set = 77 + 2 * round;
    hs_addr_t victim = make_addr(1, set);
    void'(write_line(victim, 12'h20, make_user(16'h7000, 1)));
    wait_responses();
    // In odd rounds memory holds AWREADY low and two writebacks of other lines
    // fill the manager port's AW queue first, so the victim's writeback stays
    // in the WBB while the line is forwarded, dirtied and evicted again.
    if (round % 2 == 1) begin
      u_mem.awready_pct = 0;
      for (int k = 0; k < 2; k++) begin
        void'(write_line(make_addr(5, set + 400 + 2 * k), 12'h27, make_user(16'h7002, 1)));
        wait_responses();
        void'(read_line(make_addr(6, set + 400 + 2 * k), 12'h28, make_user(16'h7003, 1)));
        wait_responses();
      end
    end
    void'(read_line(make_addr(2, set), 12'h21, make_user(16'h7001, 1)));
    wait_responses();
    void'(read_line(victim, 12'h22, make_user(16'h7000, 1)));
    wait_responses();
    void'(write_bytes(victim + 16, 3, 12'h23, make_user(16'h7000, 1)));
    wait_responses();
    void'(read_line(make_addr(3, set), 12'h24, make_user(16'h7001, 1)));
    wait_responses();
    cycles($urandom_range(40));
    u_mem.awready_pct = 100;
    void'(read_line(victim, 12'h25, make_user(16'h7000, 1)));
    wait_responses();
    void'(read_line(make_addr(4, set), 12'h26, make_user(16'h7001, 1)));
  end
  wait_idle();
  for (int round = 0; round < 8; round++) begin
    hs_line_t line = line_of_addr(make_addr(1, 77 + 2 * round));
    check(mem.read(line) == sb.get_image(line), $sformatf(
          "memory holds the newest data of twice-evicted line %h", line));
  end
  check(sb.writebacks_checked >= 16, $sformatf("%0d writebacks checked", sb.writebacks_checked));
endtask

// Partial writes back to back, and single-word writes
task automatic test_partial_writes();
  for (int round = 0; round < 20; round++) begin
    hs_addr_t addr = make_addr(300 + round % 4, 90 + round % 3);
    for (int k = 0; k < 6; k++) begin
      int size = (k % 2) ? 3 : $urandom_range(3);
      hs_addr_t a = addr + ($urandom_range(LINE_BYTES - 1) / (1 << size)) * (1 << size);
      void'(write_bytes(a, size, sid_t'(k), make_user(16'h8000)));
    end
    void'(read_line(addr, 12'h30, make_user(16'h8000)));
    if (round % 5 == 4) wait_idle();
  end
  wait_idle();
endtask

// A forward from the writeback buffer landing around the writeback's B
task automatic test_forward_race();
  int unsigned fetches0 = u_mem.reads_accepted;
  int unsigned misses0 = stat_outcome[OUT_MISS] + stat_outcome[OUT_BYPASS] + stat_outcome[OUT_NOALLOC];
  int unsigned read_misses;
  u_mem.write_latency = 2;
  reg_write(reg_part(1), 32'h0000_0001);
  for (int gap = 0; gap < 24; gap++) begin
    int unsigned set = 500 + gap;
    hs_addr_t victim = make_addr(1, set);
    void'(write_line(victim, 12'h40, make_user(16'h9000, 1)));
    wait_idle();
    void'(read_line(make_addr(2, set), 12'h41, make_user(16'h9001, 1)));
    cycles(gap);
    void'(read_line(victim, 12'h42, make_user(16'h9000, 1)));
    wait_idle();
  end
  // Every read here misses; the full-line writes never fetch
  read_misses = stat_predicted[OUT_MISS] + stat_predicted[OUT_BYPASS] + stat_predicted[OUT_NOALLOC];
  $display("forward_race: %0d read misses, %0d fetches from memory", read_misses,
           u_mem.reads_accepted - fetches0);
  check(u_mem.reads_accepted - fetches0 < read_misses, "some misses were served by a forward");
endtask

// Every candidate way excluded, by partition masks or by pending fills
task automatic test_no_candidate();
  u_mem.read_latency = 80;
  reg_write(reg_part(5), 32'h0);
  reg_write(reg_part(6), 32'h0000_0002);
  for (int i = 0; i < 4; i++) begin
    void'(read_line(make_addr(10 + i, 60), 12'h50, make_user(16'ha000, 5)));
    void'(write_line(make_addr(20 + i, 60), 12'h51, make_user(16'ha001, 5)));
    void'(write_bytes(make_addr(30 + i, 60, 8), 3, 12'h52, make_user(16'ha001, 5)));
  end
  wait_idle();
  // Two misses to one set through a one-way partition: the second finds its
  // only way pending
  for (int i = 0; i < 4; i++) begin
    void'(read_line(make_addr(40 + 2 * i, 61), 12'h53, make_user(16'ha002, 6)));
    void'(read_line(make_addr(41 + 2 * i, 61), 12'h54, make_user(16'ha002, 6)));
    void'(write_line(make_addr(60 + i, 61), 12'h55, make_user(16'ha003, 6)));
    wait_idle();
  end
  check(stat_outcome[OUT_NOALLOC] >= 12, $sformatf(
        "%0d accesses without a candidate way", stat_outcome[OUT_NOALLOC]));
endtask

// Every feature is bias, so one counter per table is trained and read by
// every access; it saturates and is read while being written.
task automatic test_train_collide();
  int unsigned set = model.cfg.policy[0].sample_offset;
  for (int f = 0; f < NUM_HASHED; f++)
    reg_write(reg_pol(0, POL_FEAT + 12'(4 * f)), feat_word(FEAT_BIAS, f + 1, 0, 0, 0));
  reg_write(reg_pol(0, POL_THETA), 32'd4095);
  reg_write(reg_pol(0, POL_T_BYPASS), 32'd4095);
  for (int i = 0; i < 3000; i++) begin
    hs_addr_t addr = make_addr($urandom_range(40), set + SAMPLER_STRIDE * $urandom_range(3));
    void'(read_line(addr, sid_t'(i % 8), make_user($urandom_range(3))));
    wait_transfers(16);
  end
  wait_idle();
  check_counters();
  begin
    int unsigned saturated = 0;
    for (int f = 0; f < NUM_HASHED; f++)
    if (model.hashed[0][f][0] == 31 || model.hashed[0][f][0] == -32) saturated++;
    $display("train_collide: %0d of %0d bias counters saturated", saturated, NUM_HASHED);
    check(saturated > 0, "bias counters reached saturation");
  end
endtask

// Reset in mid-traffic, with requests waiting for the first cycle after
// the initialisation walk
task automatic test_reset_traffic();
  u_mem.reorder = 1;
  u_mem.jitter  = 30;
  set_backpressure(10);
  for (int round = 0; round < 3; round++) begin
    for (int i = 0; i < 300; i++) begin
      hs_addr_t addr = make_addr($urandom_range(20), $urandom_range(15));
      void'(random_burst(
          $urandom_range(1), addr, sid_t'($urandom_range(7)), make_user(16'hb000), 0
      ));
    end
    cycles(200 + $urandom_range(400));
    check(sb.outstanding() > 0, "transfers outstanding when reset is asserted");
    u_req.flush();
    apply_reset($urandom_range(1, 20));
    // Queued before the walk ends, so the first handshake is in its first cycle
    void'(read_line(make_addr(1, 3), 12'h60, make_user(16'hb001)));
    void'(write_line(make_addr(2, 4), 12'h61, make_user(16'hb001)));
    wait_init();
    wait_idle();
  end
endtask

// Policy reprogramming under traffic
task automatic test_reprogram();
  fork
    for (int i = 0; i < 2000; i++) begin
      hs_addr_t addr = make_addr($urandom_range(30), $urandom_range(7) * SAMPLER_STRIDE + 1);
      void'(random_burst(
          $urandom_range(
              99
          ) < 30,
          addr,
          sid_t'($urandom_range(
              7
          )),
          make_user(
              16'hc000 + $urandom_range(3)
          ),
          0
      ));
      wait_transfers(32);
    end
    for (int k = 0; k < 12; k++) begin
      cycles(300);
      case (k % 4)
        0: reg_write(reg_pol(0, POL_T_BYPASS), 32'($urandom_range(200)));
        1: write_random_feature();
        2: reg_write(REG_CTRL, 32'($urandom_range(1)));
        default: reg_write(reg_part(0), 32'($urandom_range(16'hffff)));
      endcase
    end
  join
  wait_idle();
  check_counters();
endtask

// Dispatch
task automatic run_basic_test(string name, output bit found);
  found = 1;
  case (name)
    "smoke":                 test_smoke();
    "random":                test_random();
    "random_errors":         test_random(2000, 5);
    "random_faults":         test_random(2000, 0, 1);
    "random_state":          test_random(2000, 0, 0, 0, 1);
    "fig_hit_latency":       test_fig_hit_latency();
    "fig_hit_rate":          test_fig_hit_rate();
    "fig_stream":            test_fig_stream(0);
    "fig_stream32":          test_fig_stream32();
    "fig_stream_dirty":      test_fig_stream(2);
    "fig_scan":              test_fig_scan();
    "same_line":             test_same_line();
    "writeback_race":        test_writeback_race();
    "partial_writes":        test_partial_writes();
    "forward_race":          test_forward_race();
    "no_candidate":          test_no_candidate();
    "train_collide":         test_train_collide();
    "reset_traffic":         test_reset_traffic();
    "reprogram":             test_reprogram();
    "random_atomics":        test_random(2000, 0, 0, 25);
    "random_atomics_errors": test_random(2000, 5, 0, 25);
    "random_atomics_faults": test_random(2000, 0, 1, 25);
    default:                 found = 0;
  endcase
endtask

`include "hs_tb_faults.svh"
`include "hs_tb_state.svh"
`include "hs_tb_steal.svh"
`include "hs_tb_sequences.svh"
`include "hs_tb_maint.svh"
`include "hs_tb_atomics.svh"
`include "hs_tb_atomic_traffic.svh"
`include "hs_tb_merge.svh"
`include "hs_tb_merge_traffic.svh"
`include "hs_tb_ecc.svh"
`include "hs_tb_replay.svh"
`include "hs_tb_gate.svh"
`include "hs_tb_maint_offer.svh"
`include "hs_tb_queue.svh"
`include "hs_tb_starve.svh"
`include "hs_tb_edges.svh"
`include "hs_tb_meet.svh"
`include "hs_tb_replay_wait.svh"
`include "hs_tb_release.svh"
`include "hs_tb_rdb.svh"
`include "hs_tb_fields.svh"
`include "hs_tb_slot.svh"

// Test selection. Each file of tests has its own dispatch task, and the test
// runs from the one that knows its name. Verilator inlines every task into its
// caller, so there each dispatch runs in a forked branch, which it compiles as
// a function of its own. Other simulators call it directly, so that the test
// keeps the random stream of the initial block.
`ifdef VERILATOR
`define HS_RUN_TESTS(dispatch) if (!found) fork dispatch(test_name, found); join
`else
`define HS_RUN_TESTS(dispatch) if (!found) dispatch(test_name, found);
`endif

bit found;

initial begin
  rst_n = 1'b0;
  checks_failed = 0;
  if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
  if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
  void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
  #1;
  if (test_name == "model_scan" || test_name == "model_random" || test_name == "model_atomics" ||
      test_name == "model_merge") begin
    if (test_name == "model_scan") test_model_scan();
    else if (test_name == "model_atomics") test_model_atomics();
    else if (test_name == "model_merge") test_model_merge();
    else test_model_random();
    finish_test();
  end
  $display("build: %0d sets, %0d ways, test %s", NUM_SETS, NUM_WAYS, test_name);
  apply_reset();
  wait_init();
  found = 0;
  `HS_RUN_TESTS(run_basic_test)
  `HS_RUN_TESTS(run_fault_test)
  `HS_RUN_TESTS(run_state_test)
  `HS_RUN_TESTS(run_steal_test)
  `HS_RUN_TESTS(run_sequence_test)
  `HS_RUN_TESTS(run_maint_test)
  `HS_RUN_TESTS(run_atomic_test)
  `HS_RUN_TESTS(run_atomic_traffic_test)
  `HS_RUN_TESTS(run_merge_test)
  `HS_RUN_TESTS(run_merge_traffic_test)
  `HS_RUN_TESTS(run_ecc_test)
  `HS_RUN_TESTS(run_replay_test)
  `HS_RUN_TESTS(run_gate_test)
  `HS_RUN_TESTS(run_offer_test)
  `HS_RUN_TESTS(run_queue_test)
  `HS_RUN_TESTS(run_starve_test)
  `HS_RUN_TESTS(run_edge_test)
  `HS_RUN_TESTS(run_meet_test)
  `HS_RUN_TESTS(run_replay_wait_test)
  `HS_RUN_TESTS(run_release_test)
  `HS_RUN_TESTS(run_rdb_test)
  `HS_RUN_TESTS(run_field_test)
  `HS_RUN_TESTS(run_slot_test)
  if (!found) check(0, $sformatf("unknown test %s", test_name));
  finish_test();
end
