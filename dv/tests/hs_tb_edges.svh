// Requests timed against the cycles in which a value crosses units, included
// in module tb

// Realized offsets of a sweep, one bitmap per case, -16 to +15 cycles
typedef bit [31:0] edge_offsets_t;

function automatic void edge_offset_mark(ref edge_offsets_t seen, input int offset);
  if (offset >= -16 && offset <= 15) seen[offset+16] = 1;
endfunction

function automatic bit edge_offsets_cover(edge_offsets_t seen, int low, int high);
  for (int o = low; o <= high; o++) if (!seen[o+16]) return 0;
  return 1;
endfunction

function automatic string edge_offsets_text(edge_offsets_t seen);
  string text = "";
  for (int o = -16; o <= 15; o++) if (seen[o+16]) text = {text, $sformatf(" %0d", o)};
  return text;
endfunction

// Cycle in which a request is complete at the subordinate port: the AR
// handshake of a read, and the later of the AW handshake and the last W beat
// of a write or atomic
function automatic longint request_edge(hs_txn t);
  if (!t.is_write) return t.t_addr;
  return (t.t_data > t.t_addr) ? t.t_data : t.t_addr;
endfunction

function automatic string edge_kind_name(int kind);
  return (kind == 4) ? "clean by address" : kind_name(kind);
endfunction

// A clean by address whose registers are written first, so that only the
// START write is timed. Returns the edge that applies START.
task automatic edge_clean_setup(hs_addr_t addr);
  u_apb.write(REG_MAINT_ADDR_LO, addr[31:0]);
  u_apb.write(REG_MAINT_ADDR_HI, 32'(addr[ADDR_W-1:32]));
  u_apb.write(REG_MAINT_SETWAY, 32'h0);
  maint_cover.delete();
  maint_base.delete();
  maint_running_flush = 0;
endtask

task automatic edge_clean_start(output longint edge_cycle);
  bit [31:0] unused;
  bit error;
  maint_start_cycle = cycle;
  u_apb.transfer(1'b1, REG_MAINT_CTRL, maint_ctrl(MAINT_CLEAN, MAINT_MODE_ADDR), unused, error);
  edge_cycle = cycle - 1;
  check(!error, "clean START answered OKAY");
endtask

// Access to L in the cycles around the B of L's own write at the memory.
// Variant 0: L is dirty in the only way of partition 1 and evicted by a read
// of another line. Variants 1 and 2: L is written around through partition 4,
// which has no ways. The access then comes from partition 1 (variants 0 and
// 2) or from partition 4 (variant 1). Memory holds the B until the sweep lets
// it go, lead cycles after the access is sent (or -lead cycles before).
task automatic b_edge_round(int variant, int kind, int lead, int round, ref edge_offsets_t seen,
                            ref int unsigned issue_gap_min);
  int unsigned set = (1100 + 3 * round) % NUM_SETS;
  hs_addr_t l = make_addr(400 + round, set);
  hs_addr_t other = make_addr(1400 + round, set);
  hs_addr_t flusher = make_addr(2400 + round, set);
  hs_line_t line = line_at(l);
  int part = (variant == 1) ? 4 : 1;
  string what = $sformatf("b_edge variant %0d, %s, lead %0d", variant, edge_kind_name(kind), lead);
  int start;
  int c;
  int w;
  int last;
  longint t0;
  longint edge_cycle = -1;
  longint b_cycle;
  longint released;
  bit [31:0] status;
  hs_txn t;

  // L's write waits at the memory for its B
  t0 = cycle;
  if (variant == 0) begin
    void'(write_line(l, 12'h900, make_user(16'h9900, 1)));
    wait_idle();
    t0 = cycle;
    u_mem.hold_b = 1;
    void'(read_line(other, 12'h901, make_user(16'h9901, 1)));
  end else begin
    u_mem.hold_b = 1;
    void'(write_line(l, 12'h900, make_user(16'h9900, 4)));
  end
  wait_write_at_memory(line);
  wait_responses();
  // The B must be due, so that the release alone times it
  cycles(u_mem.write_latency + 2);
  if (kind == 4) edge_clean_setup(l);
  start = commit_log.size();

  fork
    begin
      if (lead < 0) cycles(-lead);
      if (kind == 4) edge_clean_start(edge_cycle);
      else begin
        t = kind_request(kind, l, 12'h902, make_user(16'h9902, part));
        while (t.t_addr == 0 || (t.is_write && t.t_data == 0)) @(posedge clk);
        edge_cycle = request_edge(t);
      end
    end
    begin
      if (lead > 0) cycles(lead);
      @(negedge clk);
      u_mem.hold_b = 0;
      released = cycle;
    end
  join
  if (kind == 4) begin
    maint_wait(1, status, what);
    check(!status[MAINT_STATUS_ERROR], $sformatf("%s: ERROR is clear", what));
    maint_clear(what);
  end
  wait_idle();

  w = write_event(line, t0);
  check(w >= 0 && u_mem.write_log[w].b_cycle > 0, $sformatf("%s: L's write answered", what));
  if (w < 0) return;
  b_cycle = u_mem.write_log[w].b_cycle;
  edge_offset_mark(seen, int'(edge_cycle - b_cycle));

  // Hold rule 4: the access issues in a cycle after the B, so it commits no
  // earlier than five cycles after it, and a fetch of L follows the B
  if (kind == 4) begin
    check(maint_commits_since(start, last) == 1, $sformatf("%s: one maintenance commit", what));
    c = last;
  end else begin
    c = find_commit(start, request_op(t), line);
    check(c >= 0, $sformatf("%s: the access commits", what));
  end
  if (c >= 0) begin
    if (commit_cycle[c] - b_cycle < issue_gap_min) issue_gap_min = commit_cycle[c] - b_cycle;
    check(commit_cycle[c] >= b_cycle + 5, $sformatf(
          "%s: commit at %0d, %0d cycles after L's B at %0d, request complete at %0d", what,
          commit_cycle[c], commit_cycle[c] - b_cycle, b_cycle, edge_cycle));
  end
  foreach (u_mem.read_log[i])
  if (u_mem.read_log[i].line == line && u_mem.read_log[i].ar_cycle >= t0)
    check(u_mem.read_log[i].ar_cycle > b_cycle, $sformatf(
          "%s: L fetched at %0d, after its B at %0d", what, u_mem.read_log[i].ar_cycle, b_cycle));
  if (verbose)
    $display("%s: B released at %0d and taken at %0d, request complete at %0d, commit at %0d",
             what, released, b_cycle, edge_cycle, (c >= 0) ? commit_cycle[c] : -1);

  // L leaves the only way, and memory must then hold its newest data
  void'(read_line(flusher, 12'h903, make_user(16'h9903, 1)));
  wait_idle();
  check(mem.read(line) == sb.get_image(line), $sformatf("%s: memory holds L's newest data", what));
endtask

task automatic test_b_edge();
  edge_offsets_t seen[3][5];
  int unsigned issue_gap_min = 1 << 30;
  int round = 0;
  u_mem.jitter = 0;
  u_mem.reorder = 0;
  set_backpressure(0);
  maint_irq_only();
  reg_write(reg_part(1), 32'h0000_0001);
  reg_write(reg_part(4), 32'h0);
  for (int variant = 0; variant < 3; variant++)
  for (int kind = 0; kind < 5; kind++) begin
    int low = (kind == 4) ? -6 : -7;
    int high = (kind == 4) ? 6 : 6;
    seen[variant][kind] = '0;
    for (int lead = low; lead <= high; lead++) begin
      b_edge_round(variant, kind, lead, round, seen[variant][kind], issue_gap_min);
      round++;
    end
    $display("b_edge: variant %0d, %s, request complete at%s cycles from L's B", variant,
             edge_kind_name(kind), edge_offsets_text(seen[variant][kind]));
    check(edge_offsets_cover(seen[variant][kind], -4, 4), $sformatf(
          "b_edge: variant %0d, %s: the sweep covers -4 to +4 cycles around the B", variant,
          edge_kind_name(kind)));
  end
  $display("b_edge: %0d rounds, the earliest commit %0d cycles after the B", round, issue_gap_min);
  check_counters();
endtask

// Dispatch
task automatic run_edge_test(string name, output bit found);
  found = 1;
  case (name)
    "b_edge": test_b_edge();
    default:  found = 0;
  endcase
endtask
