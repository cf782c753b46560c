// Maintenance offered around a competing operation, included in module tb

// First cycle in which an operation can issue, counted from the edge that
// applies its START and from the call of offer_start, on an idle slice
int offer_lead;
int offer_call_lead;

longint start_edge;
longint start_called;

task automatic offer_start(int unsigned kind, int unsigned mode, hs_addr_t addr,
                           int unsigned set = 0, int unsigned way = 0);
  bit error;
  start_called = cycle;
  maint_start(kind, mode, addr, set, way, error);
  start_edge = cycle - 1;
  check(!error, "START answered OKAY");
endtask

function automatic longint offer_issue();
  return start_edge + offer_lead;
endfunction

// The START thread of a race, lag cycles behind the access thread
task automatic offer_start_after(int lag, int unsigned kind, int unsigned mode, hs_addr_t addr,
                                 int unsigned set = 0);
  if (lag > 0) cycles(lag);
  offer_start(kind, mode, addr, set, 0);
endtask

// Dirty A in way 0 of its set, evicted by another line of partition 1, with
// memory holding the eviction's B until the test lets it go
task automatic evict_held(hs_addr_t a, hs_addr_t other);
  void'(write_line(a, 12'h520, make_user(16'h5200, 1)));
  wait_idle();
  u_mem.hold_b = 1;
  void'(read_line(other, 12'h521, make_user(16'h5201, 1)));
  wait_write_at_memory(line_at(a));
  wait_responses();
endtask

// An invalidate of a line that is not cached, on an idle slice
task automatic offer_calibrate();
  int start;
  int last;
  bit [31:0] status;
  maint_irq_only();
  wait_idle();
  start = commit_log.size();
  cycles(1);
  offer_start(MAINT_INVAL, MAINT_MODE_ADDR, make_addr(900, 3));
  maint_wait(1, status, "idle invalidate");
  maint_clear("idle invalidate");
  check(maint_commits_since(start, last) == 1, "idle invalidate: one commit");
  offer_lead = int'(commit_cycle[last] - 4 - start_edge);
  offer_call_lead = int'(commit_cycle[last] - 4 - start_called);
  $display("offer: an idle operation can issue %0d cycles after its START edge", offer_lead);
endtask

function automatic string kind_text(int unsigned kind);
  hs_maint_kind_e named = hs_maint_kind_e'(kind);
  return named.name();
endfunction

// Three kinds in turn, from a round number
function automatic int unsigned kind_of(int unsigned round);
  return MAINT_CLEAN + round % 3;
endfunction

// The one maintenance commit from start, or -1
task automatic offer_commit(int start, string what, output int index);
  int last;
  int count = maint_commits_since(start, last);
  check(count == 1, $sformatf("%s: %0d maintenance commits", what, count));
  index = (count == 1) ? last : -1;
endtask

// Hold rule 2 seen from the commit record: a maintenance commit and any other
// commit of its set are at least five cycles apart
task automatic check_set_spacing(int start, string what);
  for (int i = start; i < commit_log.size(); i++) begin
    if (commit_log[i].op != OP_MAINT) continue;
    for (int j = start; j < commit_log.size(); j++) begin
      longint apart = commit_cycle[j] - commit_cycle[i];
      if (j == i || commit_log[j].set != commit_log[i].set) continue;
      check(apart >= 5 || apart <= -5, $sformatf(
            "%s: maintenance at %0d and %s of set %0d at %0d share the set's stages",
            what,
            commit_cycle[i],
            commit_log[j].op.name(),
            commit_log[i].set,
            commit_cycle[j]
            ));
    end
  end
endtask

// Commits that take a WBB entry: dirty victims, cleans of dirty lines and
// write-arounds. These tests send no atomics.
function automatic bit takes_wbb(hs_commit_t rec);
  if (rec.op == OP_MAINT)
    return rec.victim_valid && rec.victim_dirty && rec.maint.kind != MAINT_INVAL;
  if (rec.op == OP_WRITE && rec.outcome == OUT_NOALLOC && rec.resp == RESP_OKAY) return 1;
  return rec.outcome == OUT_MISS && rec.victim_valid && rec.victim_dirty;
endfunction

// Every WBB entry taken by a commit from start stays with its line until the
// line's write has sent its last W beat, so no entry is given out twice. The
// WBB must be empty at start, which was the commit log's end at cycle from.
// Writes of one line reach memory in commit order, so the k-th entry of a
// line belongs to the k-th write of it.
task automatic check_wbb_use(int start, longint from, string what);
  longint held[NUM_WBB];
  int taken[hs_line_t];
  for (int e = 0; e < NUM_WBB; e++) held[e] = -1;
  for (int i = start; i < commit_log.size(); i++) begin
    hs_commit_t rec = commit_log[i];
    hs_line_t line;
    int k;
    longint last_w = longint'(1) << 60;
    if (!takes_wbb(rec)) continue;
    line = (rec.op == OP_WRITE && rec.outcome == OUT_NOALLOC) ? rec.line : rec.victim_line;
    k = taken.exists(line) ? taken[line] : 0;
    taken[line] = k + 1;
    foreach (u_mem.write_log[w])
    if (u_mem.write_log[w].line == line && u_mem.write_log[w].aw_cycle >= from) begin
      if (k == 0) begin
        if (u_mem.write_log[w].w_cycle >= 0) last_w = u_mem.write_log[w].w_cycle;
        break;
      end
      k--;
    end
    check(held[rec.wbb] < commit_cycle[i], $sformatf(
          "%s: WBB entry %0d given to line %h at %0d while its last writeback sends W until %0d",
          what,
          rec.wbb,
          line,
          commit_cycle[i],
          held[rec.wbb]
          ));
    held[rec.wbb] = last_w;
  end
endtask

// Cycle offsets of one sweep
task automatic offsets_report(string name, int low, int high);
  $display("%s: offers from %0d to %0d cycles after the event", name, offset_min, offset_max);
  check(offset_min <= low && offset_max >= high, $sformatf(
        "%s: the sweep covers offsets %0d to %0d", name, low, high));
endtask

// Delay of the START behind the access that makes the operation first able
// to issue aim cycles after the access's event. A negative delay holds the
// access back instead.
function automatic int lag_of(int aim, int event_lead);
  return event_lead + aim - offer_call_lead;
endfunction

// Same-set rule. Line A is dirty in way 0, through partition 1, and B sits
// in another way of the set, through partition 2. A read of B, a read of A or
// a partial write of A is in the pipeline when a clean, invalidate or clean
// and invalidate of A can first issue.
task automatic offer_read_round(int unsigned set, int unsigned variant, int unsigned kind, int lag,
                                bit with_maint, inout int event_lead);
  hs_addr_t a = make_addr(11, set);
  hs_addr_t b = make_addr(12, set);
  hs_line_t line_a = line_at(a);
  string what = $sformatf(
      "set %0d, %s, %s",
      set,
      (variant == 0) ? "read of B" : (variant == 1) ? "read of A" : "write of A",
      kind_text(
          kind
      )
  );
  int start;
  int access;
  int maint;
  longint launched;
  bit [31:0] status;

  void'(read_line(b, 12'h500, make_user(16'h5000, 2)));
  void'(write_line(a, 12'h501, make_user(16'h5001, 1)));
  wait_idle();
  start = commit_log.size();

  fork
    begin
      if (lag < 0) cycles(-lag);
      launched = cycle;
      case (variant)
        0: void'(read_line(b, 12'h502, make_user(16'h5002, 2)));
        1: void'(read_line(a, 12'h502, make_user(16'h5002, 1)));
        default: void'(write_bytes(a + 24, 3, 12'h503, make_user(16'h5003, 1)));
      endcase
    end
    if (with_maint) offer_start_after(lag, kind, MAINT_MODE_ADDR, a);
  join
  if (with_maint) begin
    maint_wait(1, status, what);
    maint_clear(what);
  end
  wait_idle();

  access =
      find_commit(start, (variant == 2) ? OP_WRITE : OP_READ, (variant == 0) ? line_at(b) : line_a);
  check(access >= 0, $sformatf("%s: the access commits", what));
  if (access < 0) return;
  if (!with_maint) begin
    event_lead = int'(commit_cycle[access] - 4 - launched);
    return;
  end

  // An access after an invalidate of A misses, any other hits
  offer_commit(start, what, maint);
  check_set_spacing(start, what);
  if (maint >= 0) begin
    int offset = int'(offer_issue() - (launched + event_lead));
    check(
        commit_log[access].outcome == OUT_HIT || (variant != 0 && kind != MAINT_CLEAN &&
          commit_cycle[maint] < commit_cycle[access]),
        $sformatf("%s: the access is %s", what, commit_log[access].outcome.name()));
    offset_seen(offset);
    if (offset >= 1 && offset <= 4)
      check(commit_cycle[maint] >= commit_cycle[access] + 5, $sformatf(
            "%s: offered %0d cycles after the access issued, the operation commits after it",
            what,
            offset
            ));
    if (verbose)
      $display(
          "%s: offset %0d, access commits at %0d, maintenance at %0d",
          what,
          offset,
          commit_cycle[access],
          commit_cycle[maint]
      );
    if (kind != MAINT_INVAL)
      check(mem.read(line_a) == sb.get_image(line_a) || commit_cycle[maint] < commit_cycle[access],
            $sformatf("%s: memory holds A's newest data", what));
  end
  void'(read_line(a, 12'h504, make_user(16'h5004)));
  wait_idle();
endtask

task automatic test_maint_offer_read();
  int lead[3];
  int unsigned round = 0;
  offer_calibrate();
  reg_write(reg_part(1), 32'h0000_0001);
  reg_write(reg_part(2), 32'h0000_fffe);
  for (int variant = 0; variant < 3; variant++)
    offer_read_round(200 + variant, variant, MAINT_CLEAN, 0, 0, lead[variant]);
  offsets_reset();
  for (int variant = 0; variant < 3; variant++)
    for (int aim = -3; aim <= 6; aim++) begin
      offer_read_round(210 + round, variant, kind_of(round), lag_of(aim, lead[variant]), 1,
                       lead[variant]);
      round++;
    end
  offsets_report("maint_offer_read", -2, 6);
  check_counters();
  model.check_permutations();
endtask

// WBB index rule. With AWREADY low no WBB entry frees. Fifteen evictions of
// bank 1 take fifteen entries, and a read R whose victim is dirty and a clean
// of a dirty line A, both of bank 0, are left to meet on the last one.
task automatic offer_wbb_round(int unsigned round, int unsigned kind, int lag, bit with_maint,
                               inout int event_lead, inout int unsigned races);
  localparam int unsigned FILLERS = NUM_WBB - 1;
  int unsigned base = 300 + 40 * round;
  hs_addr_t victim = make_addr(41, base);
  hs_addr_t read = make_addr(42, base);
  hs_addr_t a = make_addr(41, base + 2);
  string what = $sformatf("round %0d, %s", round, kind_text(kind));
  int start;
  int opened;
  int access;
  int maint;
  int held;
  longint from;
  longint launched;
  bit [31:0] status;

  void'(write_line(victim, 12'h510, make_user(16'h5100, 1)));
  void'(write_line(a, 12'h511, make_user(16'h5101, 1)));
  for (int i = 0; i < FILLERS; i++)
    void'(write_line(make_addr(41, base + 4 + 2 * i + 1), sid_t'(i), make_user(16'h5102, 1)));
  wait_idle();
  start = commit_log.size();
  from  = cycle;

  if (with_maint) begin
    u_mem.awready_pct = 0;
    for (int i = 0; i < FILLERS; i++)
    void'(read_line(make_addr(43, base + 4 + 2 * i + 1), sid_t'(i), make_user(16'h5103, 1)));
    wait_responses();
    cycles(20);
  end
  opened = commit_log.size();

  fork
    begin
      if (lag < 0) cycles(-lag);
      launched = cycle;
      void'(read_line(read, 12'h512, make_user(16'h5104, 1)));
    end
    if (with_maint) offer_start_after(lag, kind, MAINT_MODE_ADDR, a);
  join

  if (with_maint) begin
    int taken = 0;
    cycles(100);
    for (int i = start; i < commit_log.size(); i++) if (takes_wbb(commit_log[i])) taken++;
    held = 0;
    if (find_commit(opened, OP_READ, line_at(read)) >= 0) held++;
    if (maint_commits_since(opened, maint) > 0 && kind != MAINT_INVAL) held++;
    check(taken <= NUM_WBB, $sformatf("%s: %0d WBB entries taken with AWREADY low", what, taken));
    if (taken == NUM_WBB && held == 1) races++;
    u_mem.awready_pct = 100;
    maint_wait(1, status, what);
    maint_clear(what);
  end
  wait_idle();

  access = find_commit(opened, OP_READ, line_at(read));
  check(access >= 0 && commit_log[access].victim_dirty && commit_log[access].victim_line == line_at(
        victim), $sformatf("%s: R evicts its dirty victim", what));
  if (access < 0) return;
  if (!with_maint) begin
    event_lead = int'(commit_cycle[access] - 4 - launched);
    return;
  end

  offer_commit(opened, what, maint);
  check_wbb_use(start, from, what);
  check_set_spacing(opened, what);
  if (maint >= 0) begin
    int offset = int'(offer_issue() - (launched + event_lead));
    offset_seen(offset);
    if (verbose)
      $display(
          "%s: offset %0d, R commits at %0d, maintenance at %0d",
          what,
          offset,
          commit_cycle[access],
          commit_cycle[maint]
      );
    check(commit_log[maint].victim_valid && commit_log[maint].victim_dirty, $sformatf(
          "%s: the operation finds A dirty", what));
  end
  check(mem.read(line_at(a)) == sb.get_image(line_at(a)) || kind == MAINT_INVAL, $sformatf(
        "%s: memory holds A's data", what));
  void'(read_line(a, 12'h513, make_user(16'h5105)));
  wait_idle();
endtask

task automatic test_maint_offer_wbb();
  int lead;
  int unsigned races = 0;
  int unsigned round = 1;
  offer_calibrate();
  reg_write(reg_part(1), 32'h0000_0001);
  offer_wbb_round(0, MAINT_CLEAN, 0, 0, lead, races);
  offsets_reset();
  for (int aim = -3; aim <= 5; aim++) begin
    offer_wbb_round(round, (round % 2 == 0) ? MAINT_CLEAN : MAINT_CINV, lag_of(aim, lead), 1, lead,
                    races);
    round++;
  end
  $display("maint_offer_wbb: %0d rounds with every entry taken and R or the clean holding the last",
           races);
  check(races >= 5, "R and the clean met on the last WBB entry in most rounds");
  offsets_report("maint_offer_wbb", -2, 4);
  check_counters();
endtask

// Drain rule. A's eviction waits for its B, and a clean of A waits for it at
// issue. Memory gives the B in the cycles around a write of a shadowed
// register, so the clean becomes eligible around the drain request. The
// request stands from the cycle after the write's access phase, and nothing
// that issues from then on may carry the epoch before the drain.
int unsigned drain_old;
int unsigned drain_new;
int b_lead;

task automatic offer_drain_round(int unsigned round, int unsigned kind, int release_lag,
                                 bit with_drain, inout int release_lead, inout int drain_lead);
  int unsigned set = 500 + 16 * round;
  hs_addr_t a = make_addr(51, set);
  hs_line_t line_a = line_at(a);
  string what = $sformatf("round %0d, %s", round, kind_text(kind));
  int start;
  int maint;
  longint released;
  longint drain_called;
  longint drain_edge;
  bit [31:0] epoch;
  bit [31:0] status;
  bit [31:0] bypass = 32'd96;

  for (int i = 0; i < 6; i++)
    void'(read_line(make_addr(53 + i, set + 2 * (i + 1)), sid_t'(i), make_user(16'h5202 + i)));
  evict_held(a, make_addr(52, set));
  reg_read(REG_EPOCH, epoch);
  start = commit_log.size();
  offer_start(kind, MAINT_MODE_ADDR, a);
  cycles(20);

  // Hits in other sets of the bank keep the pipeline busy into the drain.
  // We use hits because a miss rewrites its set row and so leaves a lookup
  // slot empty, which would hide the cycle we aim at.
  for (int i = 0; i < 6; i++)
    void'(read_line(make_addr(53 + i, set + 2 * (i + 1)), sid_t'(i), make_user(16'h5202 + i)));
  fork
    begin
      cycles(12);
      if (with_drain) begin
        drain_called = cycle;
        u_apb.write(reg_pol(0, POL_T_BYPASS), bypass);
        drain_edge = cycle - 1;
        model.reg_write(reg_pol(0, POL_T_BYPASS), bypass);
      end
    end
    begin
      cycles(release_lag);
      released = cycle;
      u_mem.hold_b = 0;
    end
  join
  maint_wait(1, status, what);
  maint_clear(what);
  wait_idle();
  if (with_drain) begin
    do reg_read(REG_STATUS, status); while (status[STATUS_DRAIN]);
  end

  offer_commit(start, what, maint);
  if (maint < 0) return;
  check(last_b_cycle(line_a) >= 0 && last_b_cycle(line_a) < commit_cycle[maint], $sformatf(
        "%s: the clean commits after the B of A's eviction", what));
  if (!with_drain) begin
    release_lead = int'(commit_cycle[maint] - 4 - released);
    b_lead = int'(commit_cycle[maint] - 4 - last_b_cycle(line_a));
    return;
  end
  drain_lead = int'(drain_edge - drain_called);
  begin
    int offset = int'(last_b_cycle(line_a) + b_lead - (drain_edge + 1));
    offset_seen(offset);
    if (verbose)
      $display(
          "%s: offset %0d, drain edge %0d, B at %0d, maintenance commits at %0d with epoch %0d",
          what,
          offset,
          drain_edge,
          last_b_cycle(
              line_a
          ),
          commit_cycle[maint],
          commit_log[maint].epoch
      );
    for (int i = start; i < commit_log.size(); i++)
    if (commit_log[i].epoch == hs_epoch_t'(epoch))
      check(commit_cycle[i] - 4 <= drain_edge, $sformatf(
            "%s: %s of line %h issues at %0d with the old epoch, after the access phase at %0d",
            what,
            commit_log[i].op.name(),
            commit_log[i].line,
            commit_cycle[i] - 4,
            drain_edge
            ));
    if (offset >= 0)
      check(commit_log[maint].epoch == hs_epoch_t'(epoch + 1), $sformatf(
            "%s: eligible %0d cycles into the drain, the operation runs in the new epoch",
            what,
            offset
            ));
    if (commit_log[maint].epoch == hs_epoch_t'(epoch)) drain_old++;
    else drain_new++;
  end
  check_set_spacing(start, what);
endtask

// Re-seed walk. The clean of A waits for the B of A's eviction as above, and
// the B comes in the cycles around the end of a re-seed walk, which holds
// ARREADY and issue low while it runs. The clean issues only after the walk,
// in the new epoch.
task automatic offer_walk_round(int unsigned round, int unsigned kind, int aim, int release_lead,
                                int b_lead, inout int walk_length);
  int unsigned set = 800 + 16 * round;
  hs_addr_t a = make_addr(56, set);
  hs_line_t line_a = line_at(a);
  string what = $sformatf("walk round %0d, %s", round, kind_text(kind));
  int start;
  int maint;
  longint reseed_edge;
  longint walk_end;
  bit [31:0] ctrl = (32'(model.shadow.force_lru) << CTRL_FORCE_LRU) | (32'h1 << CTRL_RESEED);
  bit [31:0] epoch;
  bit [31:0] status;

  evict_held(a, make_addr(57, set));
  reg_read(REG_EPOCH, epoch);
  start = commit_log.size();
  offer_start(kind, MAINT_MODE_ADDR, a);
  cycles(20);

  u_apb.write(REG_CTRL, ctrl);
  reseed_edge = cycle - 1;
  model.reg_write(REG_CTRL, ctrl);
  fork
    begin
      while (s_arready !== 1'b0) @(posedge clk);
      while (s_arready !== 1'b1) @(posedge clk);
      walk_end = cycle;
    end
    begin
      int hold = int'(reseed_edge + walk_length + aim - release_lead - cycle);
      if (walk_length > 0 && hold > 0) cycles(hold);
      u_mem.hold_b = 0;
    end
  join
  maint_wait(1, status, what);
  maint_clear(what);
  wait_idle();
  do reg_read(REG_STATUS, status); while (status[STATUS_DRAIN] || !status[STATUS_INIT_DONE]);

  offer_commit(start, what, maint);
  if (maint < 0) return;
  check(commit_cycle[maint] - 4 >= walk_end - 1, $sformatf(
        "%s: the clean issues at %0d, after the walk that ends at %0d",
        what,
        commit_cycle[maint] - 4,
        walk_end
        ));
  check(commit_log[maint].epoch == hs_epoch_t'(epoch + 1), $sformatf(
        "%s: the clean runs in the new epoch", what));
  for (int i = start; i < commit_log.size(); i++)
    if (commit_log[i].epoch == hs_epoch_t'(epoch))
      check(commit_cycle[i] - 4 <= reseed_edge, $sformatf(
            "%s: %s of line %h issues at %0d with the old epoch, after the access phase at %0d",
            what,
            commit_log[i].op.name(),
            commit_log[i].line,
            commit_cycle[i] - 4,
            reseed_edge
            ));
  if (walk_length == 0) begin
    walk_length = int'(walk_end - reseed_edge);
    return;
  end
  begin
    int offset = int'(last_b_cycle(line_a) + b_lead - walk_end);
    offset_seen(offset);
    if (verbose)
      $display(
          "%s: offset %0d, walk ends at %0d, B at %0d, maintenance commits at %0d",
          what,
          offset,
          walk_end,
          last_b_cycle(
              line_a
          ),
          commit_cycle[maint]
      );
  end
endtask

task automatic test_maint_offer_drain();
  int release_lead;
  int drain_lead = 2;
  int walk_length = 0;
  offer_calibrate();
  reg_write(reg_part(1), 32'h0000_0001);
  offer_drain_round(0, MAINT_CLEAN, 12, 0, release_lead, drain_lead);
  offsets_reset();
  for (int aim = -3; aim <= 5; aim++) begin
    int lag = 12 + drain_lead + 1 + aim - release_lead;
    offer_drain_round(1 + aim + 3, (aim % 2 == 0) ? MAINT_CLEAN : MAINT_CINV, (lag < 0) ? 0 : lag,
                      1, release_lead, drain_lead);
  end
  offsets_report("maint_offer_drain", -2, 4);
  $display("maint_offer_drain: %0d operations ran before the drain and %0d after it", drain_old,
           drain_new);
  check(drain_old >= 2 && drain_new >= 2,
        "the sweep puts the operation on both sides of the drain");

  // Re-seed walks, the first one to measure the walk
  offer_walk_round(0, MAINT_CLEAN, 0, release_lead, b_lead, walk_length);
  $display("maint_offer_drain: a re-seed walk ends %0d cycles after its write", walk_length);
  offsets_reset();
  for (int aim = -2; aim <= 3; aim++)
    offer_walk_round(aim + 4, (aim % 2 == 0) ? MAINT_CLEAN : MAINT_CINV, aim, release_lead, b_lead,
                     walk_length);
  offsets_report("maint_offer_drain, re-seed walks", -2, 1);
  check_counters();
  check_leader_regs();
endtask

// Way pending from the registering cycle. Way 0 of the set holds P, and
// partition 1 has way 0 alone. Read A of L allocates way 0 with a merged
// read behind it, or, with every miss bypassed, a partial write merged
// behind A re-arms the MSHR and takes way 0. A clean, invalidate or clean
// and invalidate of way 0 can first issue around the commit that takes the
// way. It either commits before that commit, or after the fill and every
// replay of the MSHR, and then acts on L.
task automatic offer_rearm_round(int unsigned set, bit rearm, int unsigned kind, int lag,
                                 bit with_maint, inout int event_lead);
  hs_addr_t p = make_addr(61, set);
  hs_addr_t l = make_addr(62, set);
  hs_line_t line = line_at(l);
  string what = $sformatf(
      "set %0d, %s, %s", set, rearm ? "re-arm" : "fill with a target", kind_text(kind)
  );
  int start;
  int taking;
  int maint;
  longint t0;
  longint launched;
  bit [31:0] status;
  int c[$];

  void'(read_line(p, 12'h530, make_user(16'h5300, 1)));
  wait_idle();
  start = commit_log.size();
  t0 = cycle;

  fork
    begin
      if (lag < 0) cycles(-lag);
      launched = cycle;
      void'(read_line(l, 12'h531, make_user(16'h5301, 1)));
      cycles(2);
      if (rearm) void'(write_bytes(l + 8, 3, 12'h532, make_user(16'h5302, 1)));
      else void'(read_line(l, 12'h533, make_user(16'h5303, 1)));
    end
    if (with_maint) offer_start_after(lag, kind, MAINT_MODE_SETWAY, '0, set);
  join
  if (with_maint) begin
    maint_wait(1, status, what);
    maint_clear(what);
  end
  wait_idle();

  line_commits(start, line, c);
  taking = -1;
  foreach (c[i])
    if (taking < 0 && commit_log[c[i]].outcome == OUT_MISS && commit_log[c[i]].way == 0 &&
      (!rearm || commit_log[c[i]].op == OP_WRITE))
      taking = c[i];
  check(taking >= 0, $sformatf("%s: a commit of L takes way 0", what));
  if (taking < 0) return;
  if (!with_maint) begin
    event_lead = int'(commit_cycle[taking] - launched);
    return;
  end

  offer_commit(start, what, maint);
  check_set_spacing(start, what);
  if (maint < 0) return;
  begin
    int offset = int'(offer_issue() - (launched + event_lead));
    offset_seen(offset);
    if (verbose)
      $display(
          "%s: offset %0d, way taken at %0d, maintenance at %0d",
          what,
          offset,
          commit_cycle[taking],
          commit_cycle[maint]
      );
  end
  if (commit_cycle[maint] > commit_cycle[taking]) begin
    longint filled = -1;
    foreach (u_mem.read_log[i])
    if (u_mem.read_log[i].line == line && u_mem.read_log[i].ar_cycle >= t0)
      filled = u_mem.read_log[i].r_cycle;
    check(filled >= 0 && filled < commit_cycle[maint], $sformatf(
          "%s: the fill into way 0 (last beat %0d) precedes the operation (%0d)",
          what,
          filled,
          commit_cycle[maint]
          ));
    foreach (c[i])
    if (commit_log[c[i]].replay)
      check(commit_cycle[c[i]] < commit_cycle[maint], $sformatf(
            "%s: %s of the MSHR at %0d precedes the operation at %0d",
            what,
            commit_text(
                c[i]
            ),
            commit_cycle[c[i]],
            commit_cycle[maint]
            ));
    check(commit_log[maint].victim_valid && commit_log[maint].victim_line == line, $sformatf(
          "%s: the operation acts on L", what));
  end
  void'(read_line(l, 12'h534, make_user(16'h5304)));
  wait_idle();
endtask

task automatic test_maint_offer_rearm();
  int lead[2];
  int unsigned round = 0;
  offer_calibrate();
  reg_write(reg_part(1), 32'h0000_0001);
  u_mem.read_latency = 60;
  for (int rearm = 0; rearm < 2; rearm++) begin
    if (rearm) bypass_all(1);
    offer_rearm_round(700 + rearm, rearm, MAINT_CLEAN, 0, 0, lead[rearm]);
    offsets_reset();
    for (int aim = -6; aim <= 4; aim++) begin
      offer_rearm_round(710 + round, rearm, kind_of(round), lead[rearm] + aim - offer_call_lead, 1,
                        lead[rearm]);
      round++;
    end
    offsets_report(rearm ? "maint_offer_rearm, re-arms" : "maint_offer_rearm, fills", -5, 3);
  end
  bypass_all(0);
  check_counters();
  model.check_permutations();
endtask

// OWT entry taken while AWREADY is low. A write of L from partition 4, which
// has no way, is written around, and its WBB entry gets its OWT entry with no
// AW handshake. A clean, invalidate or clean and invalidate of L can first
// issue in the cycles around it, and must wait for the write's B unless it
// commits before the write.
task automatic offer_around_round(int unsigned set, int unsigned kind, int lag, bit with_maint,
                                  inout int event_lead);
  hs_addr_t l = make_addr(71, set);
  hs_line_t line = line_at(l);
  string what = $sformatf("set %0d, %s", set, kind_text(kind));
  int start;
  int write;
  int maint;
  longint launched;
  longint owt_taken;
  bit [31:0] status;

  start = commit_log.size();
  u_mem.awready_pct = 0;
  fork
    begin
      if (lag < 0) cycles(-lag);
      launched = cycle;
      void'(write_line(l, 12'h540, make_user(16'h5400, 4)));
      while (!(m_awvalid === 1'b1 && line_of_addr(m_awaddr) == line)) @(posedge clk);
      owt_taken = cycle - 1;
    end
    if (with_maint) offer_start_after(lag, kind, MAINT_MODE_ADDR, l);
  join
  cycles(30);
  u_mem.awready_pct = 100;
  if (with_maint) begin
    maint_wait(1, status, what);
    maint_clear(what);
  end
  wait_idle();

  write = find_commit(start, OP_WRITE, line);
  check(write >= 0 && commit_log[write].outcome == OUT_NOALLOC, $sformatf(
        "%s: the write is written around", what));
  if (!with_maint) begin
    event_lead = int'(owt_taken - launched);
    return;
  end

  offer_commit(start, what, maint);
  if (maint < 0 || write < 0) return;
  begin
    int offset = int'(offer_issue() - (launched + event_lead));
    offset_seen(offset);
    if (verbose)
      $display(
          "%s: offset %0d, write commits at %0d, OWT entry at %0d, B at %0d, maintenance at %0d",
          what,
          offset,
          commit_cycle[write],
          owt_taken,
          last_b_cycle(
              line
          ),
          commit_cycle[maint]
      );
  end
  if (commit_cycle[maint] > commit_cycle[write])
    check(last_b_cycle(line) >= 0 && last_b_cycle(line) < commit_cycle[maint], $sformatf(
          "%s: the operation commits at %0d, after the write's B at %0d",
          what,
          commit_cycle[maint],
          last_b_cycle(
              line
          )
          ));
  void'(read_line(l, 12'h541, make_user(16'h5401)));
  wait_idle();
endtask

task automatic test_maint_offer_around();
  int lead;
  int unsigned round = 0;
  offer_calibrate();
  reg_write(reg_part(4), 32'h0000_0000);
  offer_around_round(800, MAINT_CLEAN, 0, 0, lead);
  offsets_reset();
  // Every kind next to the cycle of the OWT entry, one kind further out
  for (int aim = -7; aim <= 3; aim++)
    for (int k = 0; k < ((aim >= -1 && aim <= 2) ? 3 : 1); k++) begin
      offer_around_round(810 + round, kind_of(round), lag_of(aim, lead), 1, lead);
      round++;
    end
  offsets_report("maint_offer_around", -6, 3);
  check_counters();
endtask

// Dispatch
task automatic run_offer_test(string name, output bit found);
  found = 1;
  case (name)
    "maint_offer_read":   test_maint_offer_read();
    "maint_offer_wbb":    test_maint_offer_wbb();
    "maint_offer_drain":  test_maint_offer_drain();
    "maint_offer_rearm":  test_maint_offer_rearm();
    "maint_offer_around": test_maint_offer_around();
    default:              found = 0;
  endcase
endtask
