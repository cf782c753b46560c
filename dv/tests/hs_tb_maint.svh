// Maintenance tests, included in module tb

// The running operation, and the writebacks that it covers: a line's
// writebacks up to the given number must have their B at completion
int unsigned maint_cover[hs_line_t];

// Responses given before these numbers, and in the cycles around the base
// cycle (the START write of a flush, or the commit of a clean), are not
// covered, or may not be
int unsigned maint_base[hs_line_t];
longint maint_base_cycle;
bit maint_running_flush;
int unsigned maint_flush_commits;
int unsigned maint_flush_order_errors;
longint maint_start_cycle;
longint maint_done_cycle;

// Commit number of the last allocation and of the flush walk's operation,
// per set and way, numbered from 1
longint alloc_number[NUM_SETS*NUM_WAYS];
longint walk_number[NUM_SETS*NUM_WAYS];
int walk_last[NUM_TAG_BANKS];

// Memory image when the flush started, and lines held by ways with an
// uncorrectable tag then, which the flush does not write back
line_data_t flush_snapshot[hs_line_t];
bit flush_skip[hs_line_t];

bit [11:0] maint_regs[5] = '{
    REG_MAINT_CTRL,
    REG_MAINT_ADDR_LO,
    REG_MAINT_ADDR_HI,
    REG_MAINT_SETWAY,
    REG_MAINT_STATUS
};

function automatic bit maint_cleans(hs_maint_kind_e kind);
  return kind == MAINT_CLEAN || kind == MAINT_CINV;
endfunction

// Every commit, after the model: coverage of writebacks and the flush walk
function automatic void maint_monitor(hs_commit_t rec, hs_maint_view_t view);
  int unsigned key = rec.set * NUM_WAYS + rec.way;
  if (rec.op != OP_MAINT) begin
    if (rec.outcome == OUT_MISS) alloc_number[key] = stat_commits + 1;
    return;
  end
  if (maint_cleans(rec.maint.kind) && (!rec.maint.by_way || view.valid)) begin
    hs_line_t line = rec.maint.by_way ? view.line : rec.line;
    maint_cover[line] = sb.writebacks_expected(line);
    if (!maint_running_flush) begin
      maint_base[line] = sb.writebacks_answered(line);
      maint_base_cycle = cycle;
    end
  end
  if (!maint_running_flush || !rec.maint.by_way || rec.maint.kind != MAINT_CINV) return;

  // The walk goes way by way, and each bank takes its sets in increasing order
  walk_number[key] = stat_commits + 1;
  if (int'(rec.way) * int'(NUM_SETS) + int'(rec.set) <= walk_last[rec.set[0]])
    maint_flush_order_errors++;
  walk_last[rec.set[0]] = int'(rec.way) * int'(NUM_SETS) + int'(rec.set);
  maint_flush_commits++;

  // Its last commit covers every writeback allocated so far
  if (maint_flush_commits == NUM_SETS * NUM_WAYS)
    foreach (sb.wb_pushed[line]) maint_cover[line] = sb.wb_pushed[line];
endfunction

// Covered writebacks all answered, checked in the cycle completion is seen
function automatic int unsigned maint_uncovered(output hs_line_t first);
  int unsigned missing = 0;
  foreach (maint_cover[line])
  if (sb.writebacks_answered(line) < maint_cover[line]) begin
    if (missing == 0) first = line;
    missing++;
  end
  return missing;
endfunction

task automatic maint_check_cover(string what);
  hs_line_t first;
  int unsigned missing = maint_uncovered(first);
  check(missing == 0, $sformatf(
        "%s: complete with %0d covered lines still waiting for B (line %h)", what, missing, first));
endtask

int unsigned maint_error_sure;
int unsigned maint_error_maybe;

// ERROR at completion: set when a covered writeback was answered with an
// error, clear when none was. An error response near the base cycle may or
// may not be covered, and then either is accepted.
task automatic maint_check_error(bit [31:0] status, string what);
  bit sure = 0;
  bit maybe = 0;
  foreach (maint_cover[line]) begin
    int unsigned base = maint_base.exists(line) ? maint_base[line] : 0;
    if (!sb.wb_failed_number.exists(line)) continue;
    foreach (sb.wb_failed_number[line][k]) begin
      int unsigned number = sb.wb_failed_number[line][k];
      longint at = sb.wb_failed_cycle[line][k];
      bit near = at + 2 >= maint_base_cycle && at <= maint_base_cycle + 6;
      if (number > maint_cover[line]) continue;
      if (near) maybe = 1;
      else if (number > base) sure = 1;
    end
  end
  if (sure) maint_error_sure++;
  else if (maybe) maint_error_maybe++;
  if (sure)
    check(status[MAINT_STATUS_ERROR], $sformatf(
          "%s: ERROR is set, a covered writeback was answered with an error", what));
  else if (!maybe)
    check(!status[MAINT_STATUS_ERROR], $sformatf(
          "%s: ERROR is clear, no covered writeback was answered with an error", what));
endtask

function automatic bit [31:0] maint_ctrl(int unsigned kind, int unsigned mode, bit start = 1);
  return (32'(start) << MAINT_CTRL_START) | (32'(mode) << MAINT_CTRL_MODE) |
      (32'(kind) << MAINT_CTRL_KIND);
endfunction

// Registers of one operation, then the START write. Returns PSLVERR of the
// START write.
task automatic maint_start(int unsigned kind, int unsigned mode, hs_addr_t addr = '0,
                           int unsigned set = 0, int unsigned way = 0, output bit error);
  bit [31:0] unused;
  u_apb.write(REG_MAINT_ADDR_LO, addr[31:0]);
  u_apb.write(REG_MAINT_ADDR_HI, 32'(addr[ADDR_W-1:32]));
  u_apb.write(REG_MAINT_SETWAY, (32'(way) << MAINT_SETWAY_WAY) | 32'(set));
  maint_cover.delete();
  maint_base.delete();
  maint_running_flush = mode == MAINT_MODE_FLUSH;
  if (maint_running_flush) begin
    maint_flush_commits = 0;
    maint_flush_order_errors = 0;
    for (int b = 0; b < NUM_TAG_BANKS; b++) walk_last[b] = -1;
    for (int k = 0; k < NUM_SETS * NUM_WAYS; k++) walk_number[k] = 0;
    flush_snapshot.delete();
    foreach (sb.image[line]) flush_snapshot[line] = sb.image[line];
    flush_skip.delete();
    for (int s = 0; s < NUM_SETS; s++)
    for (int w = 0; w < NUM_WAYS; w++)
    if (model.tag_ue[s][w] && model.valid[s][w]) flush_skip[model.line_of[s][w]] = 1;
    foreach (sb.poison[line]) if (sb.poison[line] != '0) flush_skip[line] = 1;
    foreach (sb.stale[line]) flush_skip[line] = 1;
    sb.touched.delete();
    foreach (sb.wb_pushed[line]) begin
      maint_cover[line] = sb.wb_pushed[line];
      maint_base[line]  = sb.writebacks_answered(line);
    end
    maint_base_cycle = cycle;
  end
  maint_start_cycle = cycle;
  u_apb.transfer(1'b1, REG_MAINT_CTRL, maint_ctrl(kind, mode), unused, error);
endtask

// Waits for completion, through the interrupt or by polling, and checks the
// covered writebacks in the cycle it is seen. MAINT_DONE must be the only
// enabled interrupt.
task automatic maint_wait(bit use_irq, output bit [31:0] status, input string what,
                          input longint limit = 400000);
  longint waited = 0;
  if (use_irq) begin
    while (irq !== 1'b1 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    maint_done_cycle = cycle;
    maint_check_cover(what);
    u_apb.read(REG_MAINT_STATUS, status);
  end else begin
    do begin
      u_apb.read(REG_MAINT_STATUS, status);
      waited += 4;
      check(status[MAINT_STATUS_BUSY] != status[MAINT_STATUS_DONE], $sformatf(
            "%s: MAINT_STATUS %h while waiting, BUSY falls as DONE rises", what, status));
    end while (!status[MAINT_STATUS_DONE] && waited < limit);
    maint_done_cycle = cycle;
    maint_check_cover(what);
  end
  check(waited < limit, $sformatf("%s: completes within %0d cycles", what, limit));
  check(status[MAINT_STATUS_DONE] && !status[MAINT_STATUS_BUSY], $sformatf(
        "%s: MAINT_STATUS %h at completion", what, status));
  maint_running_flush = 0;
endtask

// Clears DONE, ERROR and MAINT_DONE and checks that the interrupt falls
task automatic maint_clear(string what);
  bit [31:0] value;
  reg_read(REG_IRQ_STATUS, value);
  check(value[IRQ_MAINT_DONE], $sformatf("%s: IRQ_STATUS.MAINT_DONE is set", what));
  u_apb.write(REG_MAINT_STATUS, (32'h1 << MAINT_STATUS_DONE) | (32'h1 << MAINT_STATUS_ERROR));
  u_apb.write(REG_IRQ_STATUS, 32'h1 << IRQ_MAINT_DONE);
  reg_read(REG_MAINT_STATUS, value);
  check(value == 0, $sformatf("%s: MAINT_STATUS reads %h after the clear", what, value));
  check(irq === 1'b0, $sformatf("%s: irq_o falls after the clear", what));
endtask

task automatic maint_irq_only();
  u_apb.write(REG_IRQ_ENABLE, 32'h1 << IRQ_MAINT_DONE);
endtask

// OP_MAINT commits in the log from start on
function automatic int maint_commits_since(int start, output int last);
  int n = 0;
  last = -1;
  for (int i = start; i < commit_log.size(); i++)
  if (commit_log[i].op == OP_MAINT) begin
    n++;
    last = i;
  end
  return n;
endfunction

// Last memory B of a line, or -1
function automatic longint last_b_cycle(hs_line_t line);
  longint b = -1;
  foreach (u_mem.write_log[i]) if (u_mem.write_log[i].line == line) b = u_mem.write_log[i].b_cycle;
  return b;
endfunction

function automatic bit write_at_memory(hs_line_t line);
  foreach (u_mem.responses[i]) if (u_mem.responses[i].line == line) return 1;
  return 0;
endfunction

task automatic wait_write_at_memory(hs_line_t line);
  int waited = 0;
  while (!write_at_memory(
      line
  ) && waited < 5000) begin
    @(posedge clk);
    waited++;
  end
  check(waited < 5000, $sformatf("writeback of line %h reached memory", line));
endtask

// Guarantees of a completed flush: every write given its B before START is
// in memory unless a later write replaced its bytes, and only lines that
// were allocated after the walk passed their way are still cached
task automatic flush_check_guarantees(string what, bit idle);
  int unsigned bad_bytes = 0;
  int unsigned bad_lines = 0;
  int unsigned stale = 0;
  int unsigned cached = 0;
  int unsigned unwalked = 0;
  check(maint_flush_commits == NUM_SETS * NUM_WAYS, $sformatf(
        "%s: %0d flush commits, expected %0d", what, maint_flush_commits, NUM_SETS * NUM_WAYS));
  check(maint_flush_order_errors == 0, $sformatf(
        "%s: %0d flush commits out of the walk order", what, maint_flush_order_errors));
  foreach (flush_snapshot[line]) begin
    line_data_t now = mem.read(line);
    line_strb_t skip = sb.touched.exists(line) ? sb.touched[line] : '0;
    bit bad = 0;
    if (sb.unknown.exists(line) || flush_skip.exists(line)) continue;
    for (int j = 0; j < LINE_BYTES; j++)
    if (!skip[j] && now[j*8+:8] != flush_snapshot[line][j*8+:8]) begin
      if (!bad && bad_lines < 5)
        $display(
            "%s: line %h byte %0d in memory %h, written %h",
            what,
            line,
            j,
            now[j*8+:8],
            flush_snapshot[line][j*8+:8]
        );
      bad = 1;
      bad_bytes++;
    end
    if (bad) bad_lines++;
  end
  check(bad_lines == 0, $sformatf(
        "%s: %0d lines (%0d bytes) in memory miss a write given before START",
        what,
        bad_lines,
        bad_bytes
        ));
  for (int s = 0; s < NUM_SETS; s++)
    for (int w = 0; w < NUM_WAYS; w++) begin
      int unsigned key = s * NUM_WAYS + w;
      if (walk_number[key] == 0) unwalked++;
      if (!model.valid[s][w] || model.tag_ue[s][w]) continue;
      cached++;
      if (alloc_number[key] <= walk_number[key]) stale++;
    end
  check(unwalked == 0, $sformatf("%s: %0d ways the walk never visited", what, unwalked));
  check(stale == 0, $sformatf("%s: %0d lines cached from before the walk passed them", what, stale
        ));
  if (idle) begin
    check(cached == 0, $sformatf(
          "%s: %0d lines still cached after a flush with no traffic", what, cached));
    check(sb.writebacks_pending() == 0 && u_mem.writes.size() == 0 && u_mem.responses.size() == 0,
          $sformatf(
          "%s: writebacks still in the WBB or at memory after the flush (%0d, %0d, %0d)",
          what,
          sb.writebacks_pending(),
          u_mem.writes.size(),
          u_mem.responses.size()
          ));
  end
  $display("%s: %0d lines checked in memory, %0d lines cached after the walk, cycle %0d", what,
           flush_snapshot.size(), cached, cycle);
endtask

// Memory holds the architectural image of every line the test touched
task automatic check_memory_image(string what);
  int unsigned bad = 0;
  foreach (sb.image[line])
    if (!sb.unknown.exists(line) && mem.read(line) != sb.image[line]) begin
      if (bad < 5) $display("%s: line %h differs in memory", what, line);
      bad++;
    end
  check(bad == 0, $sformatf("%s: %0d lines differ between memory and the image", what, bad));
endtask

// One kind and addressing mode on a line in one state. Partition 1 has way 0
// alone and partition 4 no way, so the line lives in way 0 of its set.
typedef enum int {
  MST_CLEAN,
  MST_DIRTY,
  MST_ABSENT,
  MST_FILL,
  MST_AROUND,
  MST_EVICTED,
  MST_TAG_UE,
  MST_FILL_ERROR,
  MST_COUNT
} maint_state_e;

task automatic maint_case(hs_maint_kind_e kind, int unsigned mode, maint_state_e state,
                          int unsigned index);
  int unsigned set = 16 + 5 * index;
  hs_addr_t addr = make_addr(7, set);
  hs_line_t line = line_at(addr);
  hs_addr_t other = make_addr(8, set);
  string what = $sformatf(
      "case %0d (%s, %s, %s)",
      index,
      kind.name(),
      (mode == MAINT_MODE_ADDR) ? "by address" : "by set and way",
      state.name()
  );
  int start;
  int last;
  int fill;
  bit error;
  bit [31:0] status;
  bit held = 0;
  int unsigned count;

  // Line state
  case (state)
    MST_CLEAN: void'(read_line(addr, 12'h300, make_user(16'hf000, 1)));
    MST_DIRTY, MST_TAG_UE: void'(write_line(addr, 12'h301, make_user(16'hf000, 1)));
    MST_EVICTED: void'(write_line(addr, 12'h301, make_user(16'hf000, 1)));
    MST_AROUND:
    if (mode == MAINT_MODE_SETWAY) void'(write_line(other, 12'h302, make_user(16'hf001, 1)));
    default: ;
  endcase
  wait_idle();
  start = commit_log.size();
  case (state)
    MST_FILL: begin
      u_mem.read_latency = 200;
      if (mode == MAINT_MODE_ADDR) void'(write_bytes(addr + 8, 3, 12'h303, make_user(16'hf000, 1)));
      else void'(read_line(addr, 12'h303, make_user(16'hf000, 1)));
      while (find_commit(
          start, (mode == MAINT_MODE_ADDR) ? OP_WRITE : OP_READ, line
      ) < 0)
      @(posedge clk);
    end
    MST_FILL_ERROR: begin
      u_mem.read_latency = 200;
      u_mem.fail_next_read[line] = 2'b01;
      void'(read_line(addr, 12'h303, make_user(16'hf000, 1)));
      while (find_commit(start, OP_READ, line) < 0) @(posedge clk);
    end
    MST_AROUND: begin
      u_mem.hold_b = 1;
      held = 1;
      void'(write_line(addr, 12'h304, make_user(16'hf002, 4)));
      wait_write_at_memory(line);
    end
    MST_EVICTED: begin
      u_mem.hold_b = 1;
      held = 1;
      void'(read_line(other, 12'h305, make_user(16'hf001, 1)));
      wait_write_at_memory(line);
    end
    MST_TAG_UE: begin
      flip_tag(set, 0, TAG_BIT_TAG);
      flip_tag(set, 0, TAG_BIT_TAG + 1);
      model.inject_tag_ue(set, 0);
    end
    default: ;
  endcase
  start = commit_log.size();
  err_count(count);

  maint_start(kind, mode, addr, set, 0, error);
  check(!error, $sformatf("%s: START answered OKAY", what));

  // With memory holding B, a by-address operation waits at issue for the
  // line's write, and a clean for its own covered writeback
  if (held) begin
    cycles(300);
    reg_read(REG_MAINT_STATUS, status);
    if (status[MAINT_STATUS_DONE]) maint_check_cover($sformatf("%s, B held", what));
    if (mode == MAINT_MODE_ADDR) begin
      check(maint_commits_since(start, last) == 0, $sformatf(
            "%s: no commit while the line's write waits for B", what));
      check(status[MAINT_STATUS_BUSY] && !status[MAINT_STATUS_DONE], $sformatf(
            "%s: busy while the line's write waits for B (MAINT_STATUS %h)", what, status));
    end else if (state == MST_AROUND && maint_cleans(kind))
      check(!status[MAINT_STATUS_DONE], $sformatf(
            "%s: not complete while its writeback waits for B", what));
    u_mem.hold_b = 0;
  end
  maint_wait(index % 2 == 0, status, what);
  check(!status[MAINT_STATUS_ERROR], $sformatf("%s: ERROR is clear", what));

  // One commit, naming the operation
  check(maint_commits_since(start, last) == 1, $sformatf(
        "%s: %0d maintenance commits", what, maint_commits_since(start, last)));
  if (last >= 0) begin
    hs_commit_t rec = commit_log[last];
    check(
        rec.maint.kind == kind && rec.maint.by_way == (mode == MAINT_MODE_SETWAY) &&
              rec.set == SET_W'(set),
        $sformatf(
        "%s: commit names kind %s, by_way %0d, set %0d",
        what,
        rec.maint.kind.name(),
        rec.maint.by_way,
        rec.set
        ));
    if (mode == MAINT_MODE_ADDR)
      check(rec.line == line, $sformatf("%s: commit line %h", what, rec.line));
    else check(rec.maint.way == 0, $sformatf("%s: commit way %0d", what, rec.maint.way));
    // A pending fill completes first
    if (state == MST_FILL && mode == MAINT_MODE_ADDR) begin
      fill = -1;
      for (int i = start; i < last; i++)
      if (commit_log[i].op == OP_WRITE && commit_log[i].replay && commit_log[i].line == line)
        fill = i;
      check(fill >= 0, $sformatf("%s: the write's replay commits before the maintenance", what));
    end
    if (state == MST_FILL && mode == MAINT_MODE_SETWAY)
      foreach (u_mem.read_log[i])
      if (u_mem.read_log[i].line == line)
        check(u_mem.read_log[i].r_cycle >= 0 && u_mem.read_log[i].r_cycle < commit_cycle[last],
              $sformatf(
              "%s: the fill's last beat (%0d) precedes the commit (%0d)",
              what,
              u_mem.read_log[i].r_cycle,
              commit_cycle[last]
              ));
    if (state == MST_FILL_ERROR) begin
      int inval = find_commit(start, OP_FILL_INVAL, line);
      check(inval >= 0 && inval < last, $sformatf(
            "%s: the failed fill's invalidate (%0d) commits before the maintenance (%0d)",
            what,
            inval,
            last
            ));
    end
    if ((state == MST_AROUND || state == MST_EVICTED) && mode == MAINT_MODE_ADDR)
      check(last_b_cycle(line) >= 0 && last_b_cycle(line) < commit_cycle[last], $sformatf(
            "%s: the line's write has its B (%0d) before the commit (%0d)",
            what,
            last_b_cycle(
                line
            ),
            commit_cycle[last]
            ));
  end
  u_mem.read_latency = 20;
  wait_idle();
  maint_clear(what);

  // A maintenance commit that reads an uncorrectable tag logs it
  if (state == MST_TAG_UE)
    check_error_log(what, ERR_TAG_UE, ERR_SRC_TAG, set, 0, -1, line, count, 1, 0);

  // The line afterwards, through the model and the data scoreboard
  void'(read_line(addr, 12'h306, make_user(16'hf003)));
  void'(read_line(other, 12'h307, make_user(16'hf003)));
  wait_idle();
  if (state == MST_FILL_ERROR) begin
    u_apb.write(REG_ERR_STATUS, ERR_STATUS_VALID | ERR_STATUS_OVERFLOW);
    u_apb.write(REG_IRQ_STATUS, 32'h3f);
  end
  if (state == MST_TAG_UE) begin
    check(model.set_has_tag_ue(set) == (mode == MAINT_MODE_ADDR || kind == MAINT_CLEAN), $sformatf(
          "%s: the uncorrectable way is cleared only by an invalidate by set and way", what));
    u_apb.write(REG_ERR_STATUS, ERR_STATUS_VALID | ERR_STATUS_OVERFLOW);
    u_apb.write(REG_IRQ_STATUS, 32'h3f);
  end
endtask

task automatic test_maint_lines();
  int unsigned index = 0;
  maint_irq_only();
  reg_write(reg_part(1), 32'h0000_0001);
  reg_write(reg_part(4), 32'h0000_0000);
  for (int mode = MAINT_MODE_ADDR; mode <= MAINT_MODE_SETWAY; mode++)
    for (int k = MAINT_CLEAN; k <= MAINT_CINV; k++)
      for (int state = 0; state < MST_COUNT; state++) begin
        maint_case(hs_maint_kind_e'(k), mode, maint_state_e'(state), index);
        index++;
      end
  check(model.maint_writebacks >= 8, $sformatf("%0d maintenance writebacks", model.maint_writebacks
        ));
  check_counters();
  model.check_permutations();
endtask

// Dirty lines in way 0 of the given sets, through partition 1
task automatic make_dirty(int unsigned first_set, int unsigned count, longint unsigned tag);
  for (int i = 0; i < count; i++) begin
    void'(write_line(
        make_addr(tag, (first_set + i) % NUM_SETS), sid_t'(i % 64), make_user(16'hf100, 1)
    ));
    wait_transfers(64);
  end
  wait_responses();
endtask

// Evictions of those lines by reads through partition 1
task automatic evict_dirty(int unsigned first_set, int unsigned count, longint unsigned tag);
  for (int i = 0; i < count; i++)
    void'(read_line(
        make_addr(tag, (first_set + i) % NUM_SETS), sid_t'(i % 64), make_user(16'hf101, 1)
    ));
endtask

// Memory holds B for 64 writebacks, so the outstanding-write table is full,
// and then AWREADY low while 16 more evictions fill the writeback buffer.
// A clean by address of a line with an earlier eviction in the buffer, and
// then a flush, may complete only after the last covered B.
task automatic backpressure_setup(int unsigned base, longint unsigned tag);
  int waited = 0;
  make_dirty(base, NUM_OWT + 2 * NUM_WBB, tag);
  u_mem.hold_b = 1;
  evict_dirty(base, NUM_OWT, tag + 1);
  while (u_mem.responses.size() < NUM_OWT && waited < 20000) begin
    @(posedge clk);
    waited++;
  end
  check(u_mem.responses.size() == NUM_OWT, $sformatf(
        "%0d writes wait for B at memory", u_mem.responses.size()));
  u_mem.awready_pct = 0;
  evict_dirty(base + NUM_OWT, NUM_WBB, tag + 1);
  wait_responses();
endtask

// An operation started with AWREADY low and B held stays busy, and stays
// incomplete once AWREADY returns, until B is released
task automatic maint_held_b(string name, int busy_cycles, int held_cycles, bit error,
                            output bit [31:0] status);
  check(!error, {name, ": START answered OKAY"});
  cycles(busy_cycles);
  reg_read(REG_MAINT_STATUS, status);
  check(status[MAINT_STATUS_BUSY] && !status[MAINT_STATUS_DONE], $sformatf(
        "%s: busy with AWREADY low and B held (MAINT_STATUS %h)", name, status));
  u_mem.awready_pct = 100;
  cycles(held_cycles);
  reg_read(REG_MAINT_STATUS, status);
  check(!status[MAINT_STATUS_DONE], $sformatf(
        "%s: not complete with B held (MAINT_STATUS %h)", name, status));
  u_mem.hold_b = 0;
  maint_wait(1, status, {name, " with the WBB full"});
endtask

task automatic test_maint_backpressure();
  hs_addr_t target = make_addr(50, 3);
  hs_line_t target_line = line_at(target);
  bit error;
  bit [31:0] status;
  int start;
  int last;
  maint_irq_only();
  u_mem.reorder = 1;
  reg_write(reg_part(1), 32'h0000_0001);

  // The target: dirty, evicted into the WBB while the OWT is full, read
  // back by a forward, and written again
  void'(write_line(target, 12'h310, make_user(16'hf110, 1)));
  wait_idle();
  make_dirty(8, NUM_OWT, 60);
  u_mem.hold_b = 1;
  evict_dirty(8, NUM_OWT, 61);
  while (u_mem.responses.size() < NUM_OWT) @(posedge clk);
  u_mem.awready_pct = 0;
  void'(read_line(make_addr(51, 3), 12'h311, make_user(16'hf110, 1)));
  wait_responses();
  void'(read_line(target, 12'h312, make_user(16'hf110, 1)));
  wait_responses();
  void'(write_bytes(target + 16, 3, 12'h313, make_user(16'hf110, 1)));
  wait_responses();
  check(model.is_dirty(target_line), "the target is dirty again with its eviction in the WBB");
  make_dirty(8 + NUM_OWT, NUM_WBB, 62);
  evict_dirty(8 + NUM_OWT, NUM_WBB - 1, 63);
  wait_responses();

  start = commit_log.size();
  maint_start(MAINT_CLEAN, MAINT_MODE_ADDR, target, 0, 0, error);
  maint_held_b("clean", 400, 400, error, status);
  check(maint_cover.exists(target_line) && maint_cover[target_line] >= 2, $sformatf(
        "clean covers the earlier eviction and its own writeback (%0d)",
        maint_cover.exists(
            target_line
        ) ? maint_cover[target_line] : 0
        ));
  check(last_b_cycle(target_line) >= 0 && last_b_cycle(target_line) < maint_done_cycle, $sformatf(
        "clean: the last B of the target (%0d) precedes completion (%0d)",
        last_b_cycle(
            target_line
        ),
        maint_done_cycle
        ));
  check(maint_commits_since(start, last) == 1, "clean: one maintenance commit");
  wait_idle();
  maint_clear("clean with the WBB full");

  // The flush, from the same starting point
  backpressure_setup(100, 70);
  maint_start(0, MAINT_MODE_FLUSH, '0, 0, 0, error);
  maint_held_b("flush", NUM_SETS * NUM_WAYS / 2 + 500, 500, error, status);
  begin
    longint last_b = -1;
    foreach (u_mem.write_log[i])
    if (u_mem.write_log[i].b_cycle > last_b) last_b = u_mem.write_log[i].b_cycle;
    $display("backpressure flush: last B at %0d, completion seen at %0d", last_b, maint_done_cycle);
    check(last_b >= 0 && last_b < maint_done_cycle, "flush: every B precedes completion");
  end
  flush_check_guarantees("flush with the WBB full", 1);
  check(!status[MAINT_STATUS_ERROR], "flush: ERROR is clear");
  maint_clear("flush with the WBB full");
  wait_idle();
  check_memory_image("flush with the WBB full");
  check_counters();
endtask

// Random traffic over the whole slice, and flushes started under it
task automatic flush_traffic(ref bit stop, input int unsigned write_pct = 45);
  while (!stop) begin
    hs_addr_t addr = make_addr($urandom_range(12), $urandom_range(NUM_SETS - 1));
    void'(random_burst(
        $urandom_range(
            99
        ) < write_pct,
        addr,
        sid_t'($urandom_range(
            15
        )),
        make_user(
            16'hf200 + $urandom_range(7) * 16'h0101, ($urandom_range(9) < 7) ? 0 : 1
        ),
        0
    ));
    wait_transfers(40);
  end
endtask

task automatic test_maint_flush_random();
  bit stop = 0;
  bit error;
  bit [31:0] status;
  maint_irq_only();
  u_mem.reorder = 1;
  u_mem.jitter  = 40;
  set_backpressure(10);
  reg_write(reg_part(1), 32'h0000_0003);
  // Dirty lines all over the slice first
  for (int i = 0; i < 3 * NUM_SETS; i++) begin
    void'(random_burst(
        1,
        make_addr(
            $urandom_range(12), $urandom_range(NUM_SETS - 1)
        ),
        sid_t'($urandom_range(
            15
        )),
        make_user(
            16'hf200
        ),
        0
    ));
    wait_transfers(40);
  end
  $display("dirtying writes issued by cycle %0d", cycle);
  fork
    flush_traffic(stop);
    begin
      for (int round = 0; round < 3; round++) begin
        cycles(200 + $urandom_range(600));
        maint_start(0, MAINT_MODE_FLUSH, '0, 0, 0, error);
        $display("flush %0d under traffic started at cycle %0d", round, cycle);
        check(!error, "flush under traffic: START answered OKAY");
        maint_wait(round % 2, status, $sformatf("flush %0d under traffic", round));
        check(!status[MAINT_STATUS_ERROR], "flush under traffic: ERROR is clear");
        flush_check_guarantees($sformatf("flush %0d under traffic", round), 0);
        maint_clear($sformatf("flush %0d under traffic", round));
      end
      stop = 1;
    end
  join
  wait_idle();

  // And one with no traffic, which empties the slice
  maint_start(MAINT_INVAL, MAINT_MODE_FLUSH, '0, 0, 0, error);
  maint_wait(1, status, "flush with no traffic");
  flush_check_guarantees("flush with no traffic", 1);
  maint_clear("flush with no traffic");
  check_memory_image("flush with no traffic");
  check_counters();
  model.check_permutations();
endtask

// A flush meeting steals: stealing on, traffic that makes policy 0 lose,
// and flushes whose commits execute the pending steals
task automatic test_maint_flush_steal();
  bit error;
  bit [31:0] status;
  bit stop = 0;
  int unsigned steals0;
  maint_irq_only();
  u_mem.reorder = 1;
  u_mem.jitter  = 20;
  set_backpressure(5);
  reg_write(REG_STEAL_THRESHOLD, 64);
  steal_traffic(800, 0);
  steals0 = model.steals;
  fork
    while (!stop) steal_traffic(50, 0);
    begin
      for (int round = 0; round < 6 && model.steals_by_maint < 2; round++) begin
        cycles(100 + $urandom_range(300));
        maint_start(MAINT_CLEAN, MAINT_MODE_FLUSH, '0, 0, 0, error);
        maint_wait(round % 2, status, $sformatf("flush %0d with stealing", round));
        flush_check_guarantees($sformatf("flush %0d with stealing", round), 0);
        maint_clear($sformatf("flush %0d with stealing", round));
      end
      stop = 1;
    end
  join
  wait_idle();
  show_leaders("maint_flush_steal");
  $display("maint_flush_steal: %0d steals during the flushes, %0d executed by maintenance",
           model.steals - steals0, model.steals_by_maint);
  check(model.steals_by_maint >= 1, "a maintenance commit executed a steal");
  check_counters();
  check_leader_regs();
  model.check_permutations();
endtask

// A flush meeting configuration drains and a re-seed walk under traffic
task automatic test_maint_flush_drain();
  bit error;
  bit [31:0] status;
  bit [31:0] epoch0;
  bit [31:0] epoch;
  bit stop = 0;
  int unsigned drains = 0;
  maint_irq_only();
  u_mem.reorder = 1;
  set_backpressure(5);
  reg_read(REG_EPOCH, epoch0);
  fork
    flush_traffic(stop, 40);
    begin
      for (int round = 0; round < 4; round++) begin
        cycles(100 + $urandom_range(200));
        maint_start(MAINT_CINV, MAINT_MODE_FLUSH, '0, 0, 0, error);
        for (int k = 0; k < 3; k++) begin
          cycles($urandom_range(NUM_SETS * NUM_WAYS / 8));
          case ((round + k) % 4)
            0:
            reg_write(reg_pol($urandom_range(NUM_POLICIES - 1), POL_T_BYPASS), 32'($urandom_range(
                      200)));
            1: reg_write(reg_part($urandom_range(1)), 32'($urandom_range(16'hffff)) | 32'h1);
            2: reg_write(REG_CTRL, 32'($urandom_range(1)) << CTRL_FORCE_LRU);
            default: reseed();
          endcase
          drains++;
        end
        maint_wait(round % 2, status, $sformatf("flush %0d with drains", round));
        flush_check_guarantees($sformatf("flush %0d with drains", round), 0);
        maint_clear($sformatf("flush %0d with drains", round));
      end
      stop = 1;
    end
  join
  wait_idle();
  reg_read(REG_EPOCH, epoch);
  check(epoch - epoch0 == drains, $sformatf(
        "EPOCH advanced by %0d for %0d drains", epoch - epoch0, drains));
  check_counters();
  model.check_permutations();
endtask

// Covered writebacks answered SLVERR or DECERR complete the operation with
// ERROR set and are logged; one that is not covered sets nothing
task automatic test_maint_flush_error();
  bit error;
  bit [31:0] status;
  int unsigned count;
  hs_addr_t failing = make_addr(80, 20);
  hs_addr_t bystander = make_addr(81, 22);
  hs_addr_t cleaned = make_addr(82, 24);
  maint_irq_only();
  reg_write(reg_part(1), 32'h0000_0001);

  // Clean by address answered DECERR
  void'(write_line(failing, 12'h320, make_user(16'hf300, 1)));
  wait_idle();
  err_count(count);
  u_mem.fail_next_write[line_at(failing)] = RESP_DECERR;
  maint_start(MAINT_CLEAN, MAINT_MODE_ADDR, failing, 0, 0, error);
  maint_wait(1, status, "clean answered DECERR");
  check(status[MAINT_STATUS_ERROR], $sformatf("clean answered DECERR: ERROR set (%h)", status));
  check_error_log("clean answered DECERR", ERR_WRITEBACK, ERR_SRC_EVICT, 20, -1, -1, line_at(failing
                  ), count, 1);
  maint_clear("clean answered DECERR");

  // ERROR stays until it is cleared, across a later operation
  void'(write_line(failing, 12'h321, make_user(16'hf300, 1)));
  wait_idle();
  err_count(count);
  u_mem.fail_next_write[line_at(failing)] = RESP_SLVERR;
  maint_start(MAINT_CINV, MAINT_MODE_SETWAY, '0, 20, 0, error);
  maint_wait(0, status, "clean and invalidate by set and way answered SLVERR");
  check(status[MAINT_STATUS_ERROR], "SLVERR by set and way: ERROR set");
  check_error_log("SLVERR by set and way", ERR_WRITEBACK, ERR_SRC_EVICT, 20, -1, -1, line_at(failing
                  ), count, 1);
  u_apb.write(REG_MAINT_STATUS, 32'h1 << MAINT_STATUS_DONE);
  u_apb.write(REG_IRQ_STATUS, 32'h1 << IRQ_MAINT_DONE);
  maint_start(MAINT_INVAL, MAINT_MODE_ADDR, failing, 0, 0, error);
  maint_wait(1, status, "invalidate after an error");
  check(status[MAINT_STATUS_ERROR], "ERROR stays set across a later operation");
  maint_clear("invalidate after an error");

  // A failing writeback that the clean does not cover
  void'(write_line(cleaned, 12'h322, make_user(16'hf300, 1)));
  void'(write_line(bystander, 12'h323, make_user(16'hf300, 1)));
  wait_idle();
  u_mem.hold_b = 1;
  maint_start(MAINT_CLEAN, MAINT_MODE_ADDR, cleaned, 0, 0, error);
  wait_write_at_memory(line_at(cleaned));
  u_mem.fail_next_write[line_at(bystander)] = RESP_SLVERR;
  err_count(count);
  void'(read_line(make_addr(83, 22), 12'h324, make_user(16'hf301, 1)));
  wait_write_at_memory(line_at(bystander));
  u_mem.hold_b = 0;
  maint_wait(1, status, "clean beside a failing eviction");
  wait_idle();
  check(!status[MAINT_STATUS_ERROR], $sformatf(
        "an uncovered writeback error leaves ERROR clear (%h)", status));
  check_error_log("uncovered writeback error", ERR_WRITEBACK, ERR_SRC_EVICT, 22, -1, -1, line_at(
                  bystander), count, 1);
  maint_clear("clean beside a failing eviction");

  // A flush with failing writebacks among many good ones, and a dirty line
  // whose tag is uncorrectable, which the flush clears and does not write
  make_dirty(30, 40, 84);
  flip_tag(60, 0, TAG_BIT_TAG);
  flip_tag(60, 0, TAG_BIT_TAG + 1);
  model.inject_tag_ue(60, 0);
  err_count(count);
  u_mem.fail_next_write[line_at(make_addr(84, 35))] = RESP_SLVERR;
  u_mem.fail_next_write[line_at(make_addr(84, 50))] = RESP_DECERR;
  maint_start(0, MAINT_MODE_FLUSH, '0, 0, 0, error);
  maint_wait(0, status, "flush with failing writebacks");
  check(status[MAINT_STATUS_ERROR], "flush with failing writebacks: ERROR set");
  begin
    int unsigned now;
    err_count(now);
    check(now == count + 3, $sformatf(
          "flush: %0d errors logged, expected two writebacks and one tag", now - count));
  end
  flush_check_guarantees("flush with failing writebacks", 1);
  check(!model.set_has_tag_ue(60), "the flush cleared the uncorrectable way");
  maint_clear("flush with failing writebacks");
  u_apb.write(REG_ERR_STATUS, ERR_STATUS_VALID | ERR_STATUS_OVERFLOW);
  u_apb.write(REG_IRQ_STATUS, 32'h3f);
  err_count(count);
  void'(read_line(make_addr(84, 60), 12'h325, make_user(16'hf302)));
  void'(read_line(make_addr(85, 60), 12'h326, make_user(16'hf302)));
  wait_idle();
  check_no_error("reads of the set whose uncorrectable way the flush cleared", count);
  check_counters();
endtask

// Reset during a flush, with traffic and writebacks in flight, and an access
// in the first cycle after the walk
task automatic test_maint_reset();
  bit error;
  bit [31:0] status;
  set_backpressure(0);
  for (int round = 0; round < 3; round++) begin
    hs_txn reads[$];
    hs_txn writes[$];
    bit stop = 0;
    maint_irq_only();
    reg_write(reg_part(1), 32'h0000_0001);
    make_dirty(0, NUM_SETS, 90 + round);
    if (round == 2) begin
      u_mem.hold_b = 1;
      evict_dirty(0, NUM_OWT, 95);
      wait_responses();
    end
    fork
      if (round == 1) flush_traffic(stop);
      begin
        maint_start(MAINT_CINV, MAINT_MODE_FLUSH, '0, 0, 0, error);
        cycles(50 + $urandom_range(NUM_SETS * NUM_WAYS / 4));
        reg_read(REG_MAINT_STATUS, status);
        check(status[MAINT_STATUS_BUSY], $sformatf("round %0d: reset lands during the flush", round
              ));
        stop = 1;
      end
    join
    u_req.flush();
    u_mem.hold_b = 0;
    maint_running_flush = 0;
    apply_reset($urandom_range(1, 10));
    check(irq === 1'b0, $sformatf("round %0d: irq_o low in reset", round));
    reads.push_back(read_line(make_addr(1, round), 12'h60, make_user(16'hd801)));
    writes.push_back(write_line(make_addr(2, NUM_SETS - 1 - round), 12'h61, make_user(16'hd801)));
    cycles(1);
    foreach (maint_regs[i]) begin
      bit [31:0] value;
      reg_read(maint_regs[i], value);
      check(value == 0, $sformatf(
            "round %0d: register %h reads %h after reset", round, maint_regs[i], value));
    end
    reg_read(REG_IRQ_STATUS, status);
    check(status == 0, $sformatf("round %0d: IRQ_STATUS reads %h after reset", round, status));
    wait_init();
    wait_idle();
    check_first_ready(round, reads[0], writes[0]);
    // A new operation runs normally
    maint_irq_only();
    maint_start(MAINT_CLEAN, MAINT_MODE_ADDR, make_addr(2, NUM_SETS - 1 - round), 0, 0, error);
    maint_wait(1, status, $sformatf("clean after reset %0d", round));
    maint_clear($sformatf("clean after reset %0d", round));
    wait_idle();
  end
  check_counters();
endtask

// Register reads, strobes, W1C, malformed requests and START while BUSY
task automatic test_maint_regs();
  bit [31:0] value;
  bit [31:0] unused;
  bit error;
  bit [31:0] status;
  int start;
  int last;
  hs_addr_t later = make_addr(40, 33);

  // The offsets of the interface, as the software header gives them
  check(
      REG_MAINT_CTRL == 12'(H_MAINT_CTRL) && REG_MAINT_ADDR_LO == 12'(H_MAINT_ADDR_LO) &&
            REG_MAINT_ADDR_HI == 12'(H_MAINT_ADDR_HI) && REG_MAINT_SETWAY == 12'(H_MAINT_SETWAY) &&
            REG_MAINT_STATUS == 12'(H_MAINT_STATUS) && (32'h1 << IRQ_MAINT_DONE) == H_IRQ_MAINT_DONE,
      "maintenance offsets agree with the software header");

  // Reset values and read-back
  foreach (maint_regs[i]) begin
    reg_read(maint_regs[i], value);
    check(value == 0, $sformatf("register %h reads %h after reset", maint_regs[i], value));
  end
  u_apb.write(REG_MAINT_ADDR_LO, 32'hdead_beef);
  u_apb.write(REG_MAINT_ADDR_HI, 32'hffff_ffff);
  u_apb.write(REG_MAINT_SETWAY, 32'hffff_ffff);
  u_apb.write(REG_MAINT_CTRL, 32'h7fff_ffff);
  reg_read(REG_MAINT_ADDR_LO, value);
  check(value == 32'hdead_beef, $sformatf("MAINT_ADDR_LO reads %h", value));
  reg_read(REG_MAINT_ADDR_HI, value);
  check(value == 32'h0000_ffff, $sformatf("MAINT_ADDR_HI reads %h", value));
  reg_read(REG_MAINT_SETWAY, value);
  check(value == 32'h000f_07ff, $sformatf("MAINT_SETWAY reads %h", value));
  reg_read(REG_MAINT_CTRL, value);
  check(value == 32'h0000_000f, $sformatf("MAINT_CTRL reads %h", value));
  reg_read(REG_MAINT_STATUS, value);
  check(value == 0, $sformatf("MAINT_STATUS reads %h after register writes", value));

  // Byte strobes
  u_apb.transfer(1'b1, REG_MAINT_ADDR_LO, 32'h1122_3344, unused, error, 4'b0001);
  reg_read(REG_MAINT_ADDR_LO, value);
  check(value == 32'hdead_be44 && !error, $sformatf(
        "MAINT_ADDR_LO reads %h after a byte write", value));
  u_apb.transfer(1'b1, REG_MAINT_SETWAY, 32'h0003_0005, unused, error, 4'b0100);
  reg_read(REG_MAINT_SETWAY, value);
  check(value == 32'h0003_07ff, $sformatf("MAINT_SETWAY reads %h after a byte write", value));
  start = commit_log.size();
  u_apb.transfer(1'b1, REG_MAINT_CTRL, maint_ctrl(MAINT_CLEAN, MAINT_MODE_FLUSH), unused, error,
                 4'b0111);
  cycles(20);
  reg_read(REG_MAINT_STATUS, value);
  check(value == 0 && !error, $sformatf(
        "START with its byte strobe low starts nothing (MAINT_STATUS %h)", value));
  reg_read(REG_MAINT_CTRL, value);
  check(value == 32'h0000_0009, $sformatf("MAINT_CTRL reads %h after a write without START", value
        ));

  // Malformed requests complete at once with DONE and ERROR and no commit
  maint_irq_only();
  for (int m = 0; m < 3; m++) begin
    int unsigned kind = (m < 2) ? 0 : $urandom_range(3);
    int unsigned mode = (m < 2) ? m : MAINT_MODE_RESERVED;
    string what = $sformatf("malformed request kind %0d mode %0d", kind, mode);
    start = commit_log.size();
    u_apb.transfer(1'b1, REG_MAINT_CTRL, maint_ctrl(kind, mode), unused, error);
    check(!error, $sformatf("%s: START answered OKAY", what));
    reg_read(REG_MAINT_STATUS, value);
    check(value == ((32'h1 << MAINT_STATUS_DONE) | (32'h1 << MAINT_STATUS_ERROR)), $sformatf(
          "%s: MAINT_STATUS reads %h", what, value));
    check(irq === 1'b1, $sformatf("%s: irq_o is high", what));
    cycles(30);
    check(maint_commits_since(start, last) == 0, $sformatf("%s: no maintenance commit", what));
    // W1C one bit at a time; BUSY is read-only; a clear with its strobe low
    // does nothing
    u_apb.transfer(1'b1, REG_MAINT_STATUS, 32'hffff_ffff, unused, error, 4'b1110);
    reg_read(REG_MAINT_STATUS, value);
    check(value == 32'h6, $sformatf(
          "%s: MAINT_STATUS %h after a clear with strobe 0 low", what, value));
    u_apb.write(REG_MAINT_STATUS, (32'h1 << MAINT_STATUS_DONE) | (32'h1 << MAINT_STATUS_BUSY));
    reg_read(REG_MAINT_STATUS, value);
    check(value == (32'h1 << MAINT_STATUS_ERROR), $sformatf(
          "%s: MAINT_STATUS %h after DONE is cleared", what, value));
    u_apb.write(REG_MAINT_STATUS, 32'h1 << MAINT_STATUS_ERROR);
    reg_read(REG_MAINT_STATUS, value);
    check(value == 0, $sformatf("%s: MAINT_STATUS %h after ERROR is cleared", what, value));
    check(irq === 1'b1, $sformatf("%s: irq_o stays high until IRQ_STATUS is cleared", what));
    u_apb.write(REG_IRQ_STATUS, 32'h1 << IRQ_MAINT_DONE);
    reg_read(REG_IRQ_STATUS, value);
    check(value == 0 && irq === 1'b0, $sformatf("%s: IRQ_STATUS %h after its clear", what, value));
  end

  // The interrupt follows IRQ_ENABLE
  u_apb.write(REG_IRQ_ENABLE, 32'h0);
  u_apb.transfer(1'b1, REG_MAINT_CTRL, maint_ctrl(0, MAINT_MODE_ADDR), unused, error);
  cycles(2);
  check(irq === 1'b0, "irq_o stays low with MAINT_DONE disabled");
  reg_read(REG_IRQ_STATUS, value);
  check(value == (32'h1 << IRQ_MAINT_DONE), $sformatf("IRQ_STATUS reads %h", value));
  maint_irq_only();
  cycles(2);
  check(irq === 1'b1, "irq_o rises when MAINT_DONE is enabled");
  maint_clear("malformed request with the interrupt disabled");

  // A flush ignores KIND, so KIND = 0 is a full flush without error; START
  // while it runs is refused and changes nothing
  void'(write_line(make_addr(41, 33), 12'h330, make_user(16'hf400)));
  wait_idle();
  start = commit_log.size();
  maint_start(0, MAINT_MODE_FLUSH, '0, 0, 0, error);
  check(!error, "flush with KIND 0: START answered OKAY");
  reg_read(REG_MAINT_STATUS, value);
  check(value == (32'h1 << MAINT_STATUS_BUSY), $sformatf("flush: MAINT_STATUS reads %h", value));
  u_apb.transfer(1'b1, REG_MAINT_CTRL, maint_ctrl(MAINT_INVAL, MAINT_MODE_ADDR), unused, error);
  check(error, "START while BUSY is answered PSLVERR");
  reg_read(REG_MAINT_CTRL, value);
  check(value == 32'(MAINT_MODE_FLUSH) << MAINT_CTRL_MODE, $sformatf(
        "MAINT_CTRL reads %h after the refused START", value));
  // Without START the write applies, and the address only for the next
  u_apb.write(REG_MAINT_CTRL, maint_ctrl(MAINT_CLEAN, MAINT_MODE_ADDR, 0));
  u_apb.write(REG_MAINT_ADDR_LO, later[31:0]);
  u_apb.write(REG_MAINT_ADDR_HI, 32'(later[ADDR_W-1:32]));
  reg_read(REG_MAINT_CTRL, value);
  check(value == maint_ctrl(MAINT_CLEAN, MAINT_MODE_ADDR, 0), $sformatf(
        "MAINT_CTRL reads %h after a write while BUSY", value));
  maint_wait(1, status, "flush with KIND 0");
  check(!status[MAINT_STATUS_ERROR], "flush with KIND 0: ERROR is clear");
  flush_check_guarantees("flush with KIND 0", 1);
  begin
    int unsigned by_address = 0;
    for (int i = start; i < commit_log.size(); i++)
    if (commit_log[i].op == OP_MAINT && !commit_log[i].maint.by_way) by_address++;
    check(by_address == 0, $sformatf("%0d commits of the refused START", by_address));
  end
  maint_clear("flush with KIND 0");

  // The registers written while busy start the next operation
  start = commit_log.size();
  u_apb.transfer(1'b1, REG_MAINT_CTRL, maint_ctrl(MAINT_INVAL, MAINT_MODE_ADDR), unused, error);
  maint_wait(0, status, "invalidate after the flush");
  check(maint_commits_since(start, last) == 1 && last >= 0 && commit_log[last].line == line_at(later
        ), "the operation after the flush uses the address written while busy");

  maint_clear("invalidate after the flush");

  // KIND and MODE come from the register when the START byte is written
  // alone, and a high address names its line by both address registers
  begin
    hs_addr_t high = make_addr(longint'(1) << (40 - SET_W - OFFSET_W), 35, 8);
    void'(write_line(high, 12'h331, make_user(16'hf400)));
    wait_idle();
    u_apb.write(REG_MAINT_CTRL, maint_ctrl(MAINT_CLEAN, MAINT_MODE_ADDR, 0));
    u_apb.write(REG_MAINT_ADDR_LO, high[31:0]);
    u_apb.write(REG_MAINT_ADDR_HI, 32'(high[ADDR_W-1:32]));
    start = commit_log.size();
    u_apb.transfer(1'b1, REG_MAINT_CTRL, maint_ctrl(MAINT_INVAL, MAINT_MODE_SETWAY), unused, error,
                   4'b1000);
    maint_wait(1, status, "START written alone");
    check(maint_commits_since(start, last
          ) == 1 && last >= 0 && commit_log[last].maint.kind == MAINT_CLEAN &&
              !commit_log[last].maint.by_way && commit_log[last].line == line_at(
          high), "START written alone cleans the high address");
    check(maint_cover.exists(line_at(high)), "the clean of the high address covers its line");
    maint_clear("START written alone");
  end

  // Set bits above the build's set width are ignored
  begin
    int unsigned set = 37;
    int unsigned wide = (11'h7ff & ~((1 << SET_W) - 1)) | set;
    int way;
    void'(write_line(make_addr(9, set), 12'h332, make_user(16'hf400)));
    wait_idle();
    way   = model.find_way(line_at(make_addr(9, set)));
    start = commit_log.size();
    maint_start(MAINT_CINV, MAINT_MODE_SETWAY, '0, wide, way, error);
    maint_wait(0, status, "set with high bits");
    check(maint_commits_since(start, last
          ) == 1 && last >= 0 && commit_log[last].set == SET_W'(set) &&
              commit_log[last].outcome == OUT_HIT,
          "a set number with high bits names its set");
    maint_clear("set with high bits");
  end
  wait_idle();
  check_counters();
endtask

// Time to flush a slice full of dirty lines, beside the manager port's write
// bandwidth for the same lines (two W beats a line, one beat a cycle)
task automatic test_fig_flush();
  bit error;
  bit [31:0] status;
  longint start;
  longint taken;
  int unsigned dirty = 0;
  int unsigned bound;
  maint_irq_only();
  u_mem.write_latency = 20;
  reg_write(REG_CTRL, 32'h1 << CTRL_FORCE_LRU);
  for (int s = 0; s < NUM_SETS; s++)
    for (int t = 0; t < NUM_WAYS; t++) begin
      void'(read_line(make_addr(t + 1, s), sid_t'(s), make_user(16'hf500)));
      wait_transfers(64);
    end
  wait_idle();
  for (int s = 0; s < NUM_SETS; s++)
    for (int t = 0; t < NUM_WAYS; t++) begin
      void'(write_line(make_addr(t + 1, s), sid_t'(s), make_user(16'hf500)));
      wait_transfers(64);
    end
  wait_idle();
  for (int s = 0; s < NUM_SETS; s++)
    for (int w = 0; w < NUM_WAYS; w++) if (model.valid[s][w] && model.dirty[s][w]) dirty++;
  check(dirty == NUM_SETS * NUM_WAYS, $sformatf(
        "%0d of %0d lines dirty before the flush", dirty, NUM_SETS * NUM_WAYS));
  bound = dirty * BEATS_PER_LINE;
  maint_start(0, MAINT_MODE_FLUSH, '0, 0, 0, error);
  start = maint_start_cycle;
  maint_wait(1, status, "flush of a full dirty slice");
  taken = maint_done_cycle - start;
  $display(
      "figure: full flush of %0d dirty lines took %0d cycles; at the manager port's write bandwidth those lines need %0d cycles (flush time %0.2f times that bound)",
      dirty, taken, bound, real'(taken) / real'(bound));
  flush_check_guarantees("flush of a full dirty slice", 1);
  maint_clear("flush of a full dirty slice");
  check_memory_image("flush of a full dirty slice");
  check_counters();
endtask

// Random bursts to a few tags of six sets, from three partitions, until stop
// is set
task automatic set_traffic(ref bit stop, input int unsigned sets[6], int unsigned tags,
                           int unsigned write_pct, bit [15:0] pc);
  while (!stop) begin
    hs_addr_t addr = make_addr($urandom_range(tags), sets[$urandom_range(5)]);
    void'(random_burst(
        $urandom_range(
            99
        ) < write_pct,
        addr,
        sid_t'($urandom_range(
            15
        )),
        make_user(
            pc + $urandom_range(3) * 16'h0111, $urandom_range(2)
        ),
        0
    ));
    wait_transfers(24);
  end
endtask

// Traffic beside random operations: reordered and jittered memory, light
// backpressure, partition 1 in ways 0 and 1 and partition 2 uncached
task automatic maint_traffic_setup();
  maint_irq_only();
  u_mem.reorder = 1;
  u_mem.jitter  = 30;
  set_backpressure(10);
endtask

task automatic maint_traffic_partitions();
  reg_write(reg_part(1), 32'h0000_0003);
  reg_write(reg_part(2), 32'h0000_0000);
endtask

// Operations by address and by set and way, of every kind, started back to
// back under random traffic on a few sets, so that they meet accesses to
// their lines, fills, evictions and write-arounds
task automatic test_maint_random(int unsigned count = 200);
  int unsigned sets[6];
  bit stop = 0;
  int unsigned kinds[4];
  maint_traffic_setup();
  maint_traffic_partitions();
  for (int i = 0; i < 6; i++) sets[i] = (i * 53 + 9) % NUM_SETS;
  fork
    set_traffic(stop, sets, 20, 50, 16'hf600);
    begin
      for (int i = 0; i < count; i++) begin
        bit error;
        bit [31:0] status;
        int unsigned kind = 1 + $urandom_range(2);
        int unsigned mode = $urandom_range(1);
        int unsigned set = sets[$urandom_range(5)];
        string what = $sformatf("operation %0d (kind %0d, mode %0d)", i, kind, mode);
        cycles($urandom_range(30));
        maint_start(kind, mode, make_addr($urandom_range(20), set, $urandom_range(63)), set,
                    $urandom_range(NUM_WAYS - 1), error);
        check(!error, $sformatf("%s: START answered OKAY", what));
        maint_wait($urandom_range(1), status, what);
        check(!status[MAINT_STATUS_ERROR], $sformatf("%s: ERROR is clear", what));
        maint_clear(what);
        kinds[kind]++;
      end
      stop = 1;
    end
  join
  wait_idle();
  $display("maint_random: %0d cleans, %0d invalidates, %0d cleans and invalidates, %0d writebacks",
           kinds[1], kinds[2], kinds[3], model.maint_writebacks);
  check(model.maint_commits == count, $sformatf(
        "%0d maintenance commits for %0d operations", model.maint_commits, count));
  check_counters();
  model.check_permutations();
endtask

// Operations of every kind and mode, flushes among them, under traffic
// whose writebacks memory sometimes answers SLVERR. ERROR must follow the
// writebacks each operation covers.
task automatic test_maint_errors(int unsigned count = 120);
  int unsigned sets[6];
  bit stop = 0;
  int unsigned errors_seen = 0;
  int unsigned flushes = 0;
  // A flush of the full build takes about 20,000 cycles, so it gets fewer
  int unsigned flush_every = (NUM_SETS > 256) ? 40 : 10;
  maint_traffic_setup();
  u_mem.write_error_pct = 6;
  max_cycles = cycle + 600000;
  maint_traffic_partitions();
  for (int i = 0; i < 6; i++) sets[i] = (i * 41 + 14) % NUM_SETS;
  fork
    set_traffic(stop, sets, 16, 60, 16'hf700);
    begin
      for (int i = 0; i < count; i++) begin
        bit error;
        bit [31:0] status;
        int unsigned kind = 1 + $urandom_range(2);
        int unsigned mode = (i % flush_every == 5) ? MAINT_MODE_FLUSH : $urandom_range(1);
        int unsigned set = sets[$urandom_range(5)];
        string what = $sformatf("operation %0d (kind %0d, mode %0d)", i, kind, mode);
        cycles($urandom_range(40));
        maint_start(kind, mode, make_addr($urandom_range(16), set), set, $urandom_range(NUM_WAYS - 1
                    ), error);
        maint_wait($urandom_range(1), status, what);
        maint_check_error(status, what);
        if (status[MAINT_STATUS_ERROR]) errors_seen++;
        if (mode == MAINT_MODE_FLUSH) flushes++;
        maint_clear(what);
        u_apb.write(REG_ERR_STATUS, ERR_STATUS_VALID | ERR_STATUS_OVERFLOW);
        u_apb.write(REG_IRQ_STATUS, 32'h3f);
      end
      stop = 1;
    end
  join
  u_mem.write_error_pct = 0;
  wait_idle();
  $display(
      "maint_errors: %0d operations, %0d flushes, %0d completed with ERROR (%0d had to, %0d near the boundary)",
      count, flushes, errors_seen, maint_error_sure, maint_error_maybe);
  check(errors_seen >= 3, $sformatf("%0d operations completed with ERROR", errors_seen));
  check_counters();
  model.check_permutations();
endtask

// A clean whose readout meets a double-bit error in one word: the writeback
// goes out with that word's strobes low and the line stays valid and clean,
// so only the damaged word falls back to memory's older copy at its
// eviction; a clean and invalidate, and a flush, drop the line at once.
// DATA_UE is logged and the operation completes with ERROR.
task automatic test_maint_poison();
  maint_irq_only();
  reg_write(reg_part(1), 32'h0000_0001);
  for (int round = 0; round < 3; round++) begin
    int unsigned set = 26 + 2 * round;
    hs_addr_t addr = make_addr(5, set);
    hs_line_t line = line_at(addr);
    string what = $sformatf(
        "poisoned %s", (round == 0) ? "clean" : (round == 1) ? "clean and invalidate" : "flush"
    );
    int unsigned count;
    int unsigned writebacks;
    bit error;
    bit [31:0] status;
    line_data_t newer;
    void'(write_line(addr, 12'h340, make_user(16'hf800, 1)));
    wait_idle();
    newer = sb.get_image(line);
    check(model.find_way(line) == 0 && model.is_dirty(line), $sformatf(
          "%s: the line is dirty in way 0", what));
    flip_data(set, 0, 1, 0);
    flip_data(set, 0, 1, 1);
    sb.damage(line, 1, 0);
    err_count(count);
    writebacks = sb.writebacks_checked;
    case (round)
      0: maint_start(MAINT_CLEAN, MAINT_MODE_ADDR, addr, 0, 0, error);
      1: maint_start(MAINT_CINV, MAINT_MODE_SETWAY, '0, set, 0, error);
      default: maint_start(0, MAINT_MODE_FLUSH, '0, 0, 0, error);
    endcase
    maint_wait(round % 2, status, what);
    wait_idle();
    check(status[MAINT_STATUS_ERROR], $sformatf("%s: ERROR is set", what));
    maint_check_error(status, what);
    check(sb.writebacks_checked == writebacks + 1, $sformatf(
          "%s: one writeback, without the damaged word", what));
    check(mem.read(line) == with_older_word(newer, init_line(line), 1, 0), $sformatf(
          "%s: memory takes the good words and keeps its older copy of the damaged one", what));
    check_error_log(what, ERR_DATA_UE, ERR_SRC_DATA, set, 0, 1, line, count, 1, 1, 1);
    if (round == 2) flush_check_guarantees(what, 1);
    maint_clear(what);

    // After the clean the good half still reads the newer data and the bad
    // half SLVERR; after the eviction the good words read the newer data and
    // the damaged word memory's older copy
    if (round == 0) begin
      check(model.find_way(line) == 0 && !model.is_dirty(line), $sformatf(
            "%s: the line stays valid and clean", what));
      err_count(count);
      void'(read_line(addr, 12'h341, make_user(16'hf800)));
      wait_idle();
      check_error_log($sformatf("%s, read", what), ERR_DATA_UE, ERR_SRC_DATA, set, 0, 1, line, count,
                      1, 1, 1);
      writebacks = sb.writebacks_checked;
      void'(read_line(make_addr(6, set), 12'h342, make_user(16'hf801, 1)));
      wait_idle();
      check(sb.writebacks_checked == writebacks, $sformatf(
            "%s: the clean line leaves with no writeback", what));
    end
    void'(read_line(addr, 12'h343, make_user(16'hf800)));
    wait_idle();
    u_apb.write(REG_ERR_STATUS, ERR_STATUS_VALID | ERR_STATUS_OVERFLOW);
    u_apb.write(REG_IRQ_STATUS, 32'h3f);
  end
  check_counters();
endtask

// Dispatch
// Maintenance beside heavy traffic. Reads and writes that hit 16 dirty
// lines of bank 0 arrive at up to two a cycle, more than the bank can issue,
// and an invalidate by set and way must still complete while they run.
task automatic test_maint_turns();
  localparam int unsigned LINES = 16;
  localparam int unsigned TRANSFERS = 1500;
  bit error;
  bit [31:0] status;
  hs_addr_t lines[LINES];
  longint started;
  int unsigned left;
  maint_irq_only();
  for (int i = 0; i < LINES; i++) begin
    lines[i] = make_addr(3, 2 * (40 + i));
    void'(write_line(lines[i], sid_t'(i), make_user(16'h7300)));
  end
  wait_idle();

  for (int k = 0; k < TRANSFERS; k++) begin
    void'(read_half(lines[k % LINES] + hs_addr_t'(32 * (k % 2)), sid_t'(k % 32), make_user(16'h7301)));
    void'(write_bytes(lines[(k + 5) % LINES] + hs_addr_t'(32 * (k % 2)), 5, sid_t'(32 + k % 32),
                      make_user(16'h7302)));
  end
  cycles(300);
  check(sb.outstanding() + u_req.queued() > 0, "turns: traffic still running before the START");

  started = cycle;
  maint_start(MAINT_INVAL, MAINT_MODE_SETWAY, '0, 2 * 120, 15, error);
  check(!error, "turns: START answered OKAY");
  maint_wait(1, status, "turns: invalidate by set and way beside a full queue", 2000);
  left = sb.outstanding() + u_req.queued();
  $display("turns: invalidate done %0d cycles after its START, %0d transfers still to finish",
           maint_done_cycle - started, left);
  check(left > 0, "turns: the invalidate completes while the traffic still runs");
  check(maint_done_cycle - started < 200, $sformatf(
        "turns: the invalidate completes within 200 cycles of its START (took %0d)",
        maint_done_cycle - started));
  maint_clear("turns");
  wait_idle();
  check_counters();
endtask

task automatic run_maint_test(string name, output bit found);
  found = 1;
  case (name)
    "maint_lines":        test_maint_lines();
    "maint_backpressure": test_maint_backpressure();
    "maint_flush_random": test_maint_flush_random();
    "maint_flush_steal":  test_maint_flush_steal();
    "maint_flush_drain":  test_maint_flush_drain();
    "maint_flush_error":  test_maint_flush_error();
    "maint_reset":        test_maint_reset();
    "maint_regs":         test_maint_regs();
    "maint_random":       test_maint_random();
    "maint_errors":       test_maint_errors();
    "maint_poison":       test_maint_poison();
    "fig_flush":          test_fig_flush();
    "maint_turns":        test_maint_turns();
    default:              found = 0;
  endcase
endtask
