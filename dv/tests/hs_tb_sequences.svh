// Line sequences found by the pipeline model, included in module tb. L0 and
// L1 share a set, and partition 1 has way 0 alone.

// Offsets of a second request's arrival from a reference cycle, for the
// sweep's coverage check
int offset_min;
int offset_max;

function automatic void offset_seen(int offset);
  if (offset < offset_min) offset_min = offset;
  if (offset > offset_max) offset_max = offset;
endfunction

function automatic void offsets_reset();
  offset_min = 1 << 30;
  offset_max = -(1 << 30);
endfunction

function automatic int unsigned sequence_set(int unsigned round);
  return (600 + 2 * round) % NUM_SETS;
endfunction

// Last R beat of the fetch of a line that memory took at or after a cycle
function automatic longint fetch_done(hs_line_t line, longint after);
  foreach (u_mem.read_log[i])
  if (u_mem.read_log[i].line == line && u_mem.read_log[i].ar_cycle >= after)
    return u_mem.read_log[i].r_cycle;
  return -1;
endfunction

function automatic int write_event(hs_line_t line, longint after);
  foreach (u_mem.write_log[i])
  if (u_mem.write_log[i].line == line && u_mem.write_log[i].aw_cycle >= after) return i;
  return -1;
endfunction

// (b) Read A of L0 allocates; a full-line write B of L0 arrives in any cycle
// up to A's commit. B waits for the fill and hits, so the fill never
// overwrites it.
task automatic test_seq_fill_write();
  reg_write(reg_part(1), 32'h0000_0001);
  u_mem.read_latency = 40;
  offsets_reset();
  for (int gap = 0; gap < 14; gap++) begin
    hs_addr_t l0 = make_addr(1, sequence_set(gap));
    int start = commit_log.size();
    longint t0 = cycle;
    int a_commit;
    int b_commit;
    hs_txn b;
    void'(read_line(l0, 12'h400, make_user(16'h6400, 1)));
    cycles(gap);
    b = write_line(l0, 12'h401, make_user(16'h6401, 1));
    wait_idle();
    a_commit = find_commit(start, OP_READ, line_at(l0));
    b_commit = find_commit(start, OP_WRITE, line_at(l0));
    check(a_commit >= 0 && commit_log[a_commit].outcome == OUT_MISS, $sformatf(
          "gap %0d: A allocates", gap));
    check(b_commit > a_commit && commit_log[b_commit].outcome == OUT_HIT, $sformatf(
          "gap %0d: B commits after A and hits", gap));
    if (a_commit >= 0 && b_commit >= 0) begin
      offset_seen(int'(b.t_addr - commit_cycle[a_commit]));
      check(commit_cycle[b_commit] > fetch_done(line_at(l0), t0), $sformatf(
            "gap %0d: B commits after the fill", gap));
    end
    void'(read_line(l0, 12'h402, make_user(16'h6400, 1)));
    wait_idle();
  end
  $display("seq_fill_write: B's AW from %0d to %0d cycles after A's commit", offset_min,
           offset_max);
  check(offset_min <= -6 && offset_max >= 0, "the sweep covers B's arrival up to A's commit");
endtask

// (c) Read A of L0 is bypassed; a partial write B of L0 arrives just after.
// B waits for A's MSHR to free and takes its own afterwards, so L0 never has
// two MSHRs (the memory model also fails a second fetch of a line).
task automatic test_seq_bypass_write();
  reg_write(reg_part(1), 32'h0000_0001);
  for (int p = 0; p < NUM_POLICIES; p++) reg_write(reg_pol(p, POL_T_BYPASS), 32'hffff_f000);
  u_mem.read_latency = 40;
  offsets_reset();
  for (int gap = 0; gap < 12; gap++) begin
    hs_addr_t l0 = make_addr(3, sequence_set(gap));
    int start = commit_log.size();
    longint t0 = cycle;
    int a_commit;
    int b_commit;
    hs_txn b;
    void'(read_line(l0, 12'h410, make_user(16'h6410, 1)));
    cycles(gap);
    b = write_bytes(l0 + 8, 3, 12'h411, make_user(16'h6411, 1));
    wait_idle();
    a_commit = find_commit(start, OP_READ, line_at(l0));
    b_commit = find_commit(start, OP_WRITE, line_at(l0));
    check(a_commit >= 0 && commit_log[a_commit].outcome == OUT_BYPASS, $sformatf(
          "gap %0d: A is bypassed", gap));
    check(b_commit > a_commit && commit_log[b_commit].outcome == OUT_MISS, $sformatf(
          "gap %0d: B misses after A", gap));
    if (a_commit >= 0 && b_commit >= 0) begin
      offset_seen(int'(b.t_addr - commit_cycle[a_commit]));
      check(commit_cycle[b_commit] > fetch_done(line_at(l0), t0), $sformatf(
            "gap %0d: B commits after A's fill", gap));
    end
    void'(read_line(l0, 12'h412, make_user(16'h6410, 1)));
    wait_idle();
  end
  for (int p = 0; p < NUM_POLICIES; p++) reg_write(reg_pol(p, POL_T_BYPASS), 32'd96);
  $display("seq_bypass_write: B's AW from %0d to %0d cycles after A's commit", offset_min,
           offset_max);
  check(offset_min <= -4 && offset_max >= 2, "the sweep covers B's arrival around A's commit");
endtask

// (d) Read A of L0 allocates way 0; a full-line write B of L1 finds no
// candidate and is written around; read C of L1 arrives around B's commit
// and must return B's data, not memory's older copy. A read that arrives
// well before B's commit overtakes the write, which gathers its W beats
// first, so the order check starts three cycles before the commit.
task automatic test_seq_around_read();
  int unsigned behind = 0;
  reg_write(reg_part(1), 32'h0000_0001);
  u_mem.read_latency = 80;
  offsets_reset();
  for (int gap = 0; gap < 16; gap++) begin
    int unsigned set = sequence_set(gap);
    hs_addr_t l0 = make_addr(5, set);
    hs_addr_t l1 = make_addr(6, set);
    int start = commit_log.size();
    int b_commit;
    int c_commit;
    int offset;
    hs_txn b;
    hs_txn c;
    void'(read_line(l0, 12'h420, make_user(16'h6420, 1)));
    while (find_commit(start, OP_READ, line_at(l0)) < 0) @(posedge clk);
    b = write_line(l1, 12'h421, make_user(16'h6421, 1));
    while (b.t_addr == 0) @(posedge clk);
    cycles(gap);
    c = read_line(l1, 12'h422, make_user(16'h6420, 1));
    wait_idle();
    b_commit = find_commit(start, OP_WRITE, line_at(l1));
    c_commit = find_commit(start, OP_READ, line_at(l1));
    check(b_commit >= 0 && c_commit >= 0, $sformatf("gap %0d: B and C commit", gap));
    if (b_commit < 0 || c_commit < 0) continue;
    offset = int'(c.t_addr - commit_cycle[b_commit]);
    if (offset >= -3) check(c_commit > b_commit, $sformatf("gap %0d: C commits after B", gap));
    if (c_commit > b_commit) begin
      offset_seen(offset);
      check(commit_log[b_commit].outcome == OUT_NOALLOC, $sformatf(
            "gap %0d: B is written around", gap));
      behind++;
    end
  end
  $display("seq_around_read: C's AR from %0d to %0d cycles after B's commit", offset_min,
           offset_max);
  check(offset_min <= -3 && offset_max >= 3 && behind >= 6,
        "the sweep covers C's arrival around B's commit");
endtask

// (e) and (f) Write L0, then a write of L1 evicts dirty L0. Memory holds the
// writeback's AW, or its W beats, while read C of L0 arrives in the cycles
// around the release. C gets L0's data, forwarded or from memory after the
// write.
task automatic writeback_sequence(bit hold_w);
  reg_write(reg_part(1), 32'h0000_0001);
  if (hold_w) u_mem.write_latency = 1;
  offsets_reset();
  for (int offset = -4; offset <= 8; offset++) begin
    int unsigned set = sequence_set(offset + 4);
    hs_addr_t l0 = make_addr(7, set);
    hs_addr_t l1 = make_addr(8, set);
    longint t0;
    longint released;
    int evict;
    int c_commit;
    int start;
    hs_txn c;
    void'(write_line(l0, 12'h430, make_user(16'h6430, 1)));
    wait_idle();
    start = commit_log.size();
    t0 = cycle;
    if (hold_w) u_mem.wready_pct = 0;
    else u_mem.awready_pct = 0;
    void'(write_line(l1, 12'h431, make_user(16'h6431, 1)));
    if (hold_w) while (write_event(line_at(l0), t0) < 0) @(posedge clk);
    else while (!(m_awvalid === 1'b1 && line_of_addr(m_awaddr) == line_at(l0))) @(posedge clk);
    cycles(2);
    if (offset < 0) begin
      c = read_line(l0, 12'h432, make_user(16'h6430, 1));
      cycles(-offset);
    end
    if (hold_w) u_mem.wready_pct = 100;
    else u_mem.awready_pct = 100;
    released = cycle;
    if (offset >= 0) begin
      cycles(offset);
      c = read_line(l0, 12'h432, make_user(16'h6430, 1));
    end
    wait_idle();
    evict = find_commit(start, OP_WRITE, line_at(l1));
    c_commit = find_commit(start, OP_READ, line_at(l0));
    check(evict >= 0 && commit_log[evict].victim_dirty && commit_log[evict].victim_line == line_at(
          l0), $sformatf("offset %0d: L1 evicts dirty L0", offset));
    check(c_commit > evict, $sformatf("offset %0d: C commits after the eviction", offset));
    begin
      int w = write_event(line_at(l0), t0);
      longint reference = (w < 0) ? released : hold_w ? u_mem.write_log[w].w_cycle :
          u_mem.write_log[w].aw_cycle;
      check(w >= 0, $sformatf("offset %0d: L0 was written back", offset));
      offset_seen(int'(c.t_addr - reference));
      if (verbose)
        $display(
            "offset %0d: C's AR %0d cycles after the %s, %s",
            offset,
            c.t_addr - reference,
            hold_w ? "last W beat" : "AW",
            (fetch_done(
                line_at(l0), t0
            ) < 0) ? "forwarded" : "fetched"
        );
    end
  end
  $display("%s: C's AR from %0d to %0d cycles after the writeback's %s",
           hold_w ? "seq_wb_w" : "seq_wb_aw", offset_min, offset_max,
           hold_w ? "last W beat" : "AW");
  check(offset_min <= -2 && offset_max >= 4, "the sweep covers C's arrival around the writeback");
endtask

task automatic test_seq_wb_aw();
  writeback_sequence(0);
endtask

task automatic test_seq_wb_w();
  writeback_sequence(1);
endtask

// Dispatch
task automatic run_sequence_test(string name, output bit found);
  found = 1;
  case (name)
    "seq_fill_write":   test_seq_fill_write();
    "seq_bypass_write": test_seq_bypass_write();
    "seq_around_read":  test_seq_around_read();
    "seq_wb_aw":        test_seq_wb_aw();
    "seq_wb_w":         test_seq_wb_w();
    default:            found = 0;
  endcase
endtask
