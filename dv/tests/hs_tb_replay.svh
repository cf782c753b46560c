// Top-level tests of the MSHR file's replay port

// A re-arm held by a write-around of its line gives way. Read A of L is
// bypassed, write B of L merges and is written around at its re-arm, and read
// C of L then waits for B's response, which memory holds for 300 cycles.
// Meanwhile four other lines are read, each with a merged half that is served
// from its fill, and every one of them must commit before B's response.
task automatic test_replay_giveway();
  bypass_all(1);
  reg_write(reg_part(1), 32'h0);
  u_mem.read_latency = 100;
  for (int round = 0; round < 3; round++) begin
    hs_addr_t l = merge_addr(240 + round, 960 + round);
    hs_line_t line = line_at(l);
    hs_line_t others[4];
    int start = commit_log.size();
    longint t0 = cycle;
    longint b_cycle;
    int w = -1;
    int c[$];
    u_mem.slow_writes = 1;
    u_mem.slow_write_latency = 300;
    void'(read_line(l, 12'h790, make_user(16'h7900, 0)));
    cycles(2);
    void'(write_bytes(l + 16, 3, 12'h791, make_user(16'h7901, 1)));
    wait_write_data();
    void'(read_line(l, 12'h792, make_user(16'h7902, 0)));

    // B's write-around reaches memory once L's fill is back
    while (w < 0 || u_mem.write_log[w].w_cycle < 0) begin
      @(posedge clk);
      w = write_event(line, t0);
    end
    cycles(round * 7);
    for (int i = 0; i < 4; i++) begin
      hs_addr_t o = merge_addr(250 + round, 970 + 2 * i + round);
      others[i] = line_at(o);
      void'(read_line(o, sid_t'(12'h7a0 + i), make_user(16'h7a00 + i, 0)));
      cycles(2);
      void'(read_half(o + 32, sid_t'(12'h7b0 + i), make_user(16'h7b00 + i, 0)));
    end
    wait_idle();

    b_cycle = u_mem.write_log[w].b_cycle;
    check(b_cycle > u_mem.write_log[w].w_cycle + 250, $sformatf(
          "round %0d: B's response held from %0d to %0d", round, u_mem.write_log[w].w_cycle, b_cycle
          ));
    for (int i = 0; i < 4; i++) begin
      line_commits(start, others[i], c);
      check(c.size() == 2, $sformatf("round %0d: %0d commits of line %0d", round, c.size(), i));
      if (c.size() == 2)
        check(commit_cycle[c[1]] < b_cycle, $sformatf(
              "round %0d: merged read of line %0d committed at %0d, after the held B at %0d",
              round,
              i,
              commit_cycle[c[1]],
              b_cycle
              ));
    end
    line_commits(start, line, c);
    check(c.size() == 3, $sformatf("round %0d: %0d commits of L", round, c.size()));
    if (c.size() == 3) begin
      expect_commit(c[1], OP_WRITE, COMMIT_MERGED, OUT_NOALLOC, $sformatf(
                    "round %0d B re-arms", round));
      expect_commit(c[2], OP_READ, COMMIT_MERGED, OUT_BYPASS, $sformatf("round %0d C re-arms", round
                    ));
      check(commit_cycle[c[2]] > b_cycle, $sformatf("round %0d: C commits after B's response", round
            ));
    end
  end
  reg_write(reg_part(1), 32'hffff);
  bypass_all(0);
  check_counters();
endtask

// Replay port events of every MSHR, and appends to it
typedef enum {
  PORT_PICK,
  PORT_FIRE,
  PORT_WAIT,
  PORT_APPEND,
  OWT_TAKEN
} port_event_e;

typedef struct {
  port_event_e kind;
  int          mshr;
  longint      cycle;
  hs_line_t    line;
} port_event_t;

port_event_t               port_log        [$];
bit                        port_log_on = 0;
logic        [NUM_OWT-1:0] owt_valid_q;

always @(posedge clk) begin
  if (port_log_on && rst_n === 1'b1) begin
    if (dut.u_mshr_file.u_replay.pick_o === 1'b1)
      port_log.push_back('{PORT_PICK, int'(dut.u_mshr_file.u_replay.pick_mshr_o), cycle, '0});
    if (dut.u_mshr_file.u_replay.fire_o === 1'b1)
      port_log.push_back('{PORT_FIRE, int'(dut.u_mshr_file.u_replay.fire_mshr_o), cycle, '0});
    if (dut.u_mshr_file.u_replay.wait_o === 1'b1)
      port_log.push_back('{PORT_WAIT, int'(dut.u_mshr_file.u_replay.wait_mshr_o), cycle, '0});
    for (int b = 0; b < NUM_TAG_BANKS; b++)
    if (dut.u_mshr_file.append_valid_i[b] === 1'b1)
      port_log.push_back('{PORT_APPEND, int'(dut.u_mshr_file.append_i[b].mshr), cycle, '0});

    // An entry whose B and new allocation fall in one cycle shows no edge
    for (int e = 0; e < NUM_OWT; e++)
    if (dut.u_mshr_file.owt_valid_i[e] === 1'b1 && owt_valid_q[e] !== 1'b1)
      port_log.push_back('{OWT_TAKEN, e, cycle, dut.u_mshr_file.owt_line_i[e]});
  end
  owt_valid_q <= dut.u_mshr_file.owt_valid_i;
end

// Cycle of the k-th event of a kind for one MSHR at or after a cycle, or -1
function automatic longint port_event(port_event_e kind, int mshr, longint after, int k = 0);
  foreach (port_log[i])
  if (port_log[i].kind == kind && port_log[i].mshr == mshr && port_log[i].cycle >= after) begin
    if (k == 0) return port_log[i].cycle;
    k--;
  end
  return -1;
endfunction

// Manager port gate. While it is on, memory takes an AW only for the open
// line from a given cycle, one handshake per opening, and holds every B
// until its release cycle. The knobs are set at the falling edge, because the
// memory model samples them at the rising one.
bit       aw_gate_on = 0;
bit       aw_gate_open = 0;
hs_line_t aw_gate_line;
longint   aw_gate_from;
longint   b_release_from;

always @(negedge clk) begin
  if (aw_gate_on) begin
    automatic bit at_gate = m_awvalid === 1'b1 && line_of_addr(m_awaddr) == aw_gate_line;
    if (m_awvalid === 1'b1 && m_awready === 1'b1) begin
      u_mem.awready_pct = 0;
      if (at_gate) aw_gate_open = 0;
    end else u_mem.awready_pct = (aw_gate_open && at_gate && cycle >= aw_gate_from) ? 100 : 0;
    u_mem.hold_b = cycle < b_release_from;
  end
end

task automatic aw_gate(bit on);
  @(negedge clk);
  aw_gate_open   = 0;
  b_release_from = on ? 64'h7fff_ffff_ffff_ffff : 0;
  aw_gate_on     = on;
  if (!on) begin
    u_mem.awready_pct = 100;
    u_mem.hold_b = 0;
  end
endtask

task automatic open_aw_gate(hs_line_t line, longint from);
  @(negedge clk);
  aw_gate_line = line;
  aw_gate_from = from;
  aw_gate_open = 1;
endtask

// Cycle at or after a cycle in which an OWT entry was taken for a line, or -1
function automatic longint owt_taken(hs_line_t line, longint after, output int entry);
  entry = -1;
  foreach (port_log[i])
  if (port_log[i].kind == OWT_TAKEN && port_log[i].line == line && port_log[i].cycle >= after) begin
    entry = port_log[i].mshr;
    return port_log[i].cycle;
  end
  return -1;
endfunction

// Bounded waits
task automatic wait_commit(int start, hs_op_e op, hs_line_t line, int limit, string what,
                           output int index);
  int waited = 0;
  index = find_commit(start, op, line);
  while (index < 0 && waited < limit) begin
    @(posedge clk);
    waited++;
    index = find_commit(start, op, line);
  end
  check(index >= 0, $sformatf("%s committed within %0d cycles", what, limit));
endtask

task automatic wait_port_event(port_event_e kind, int mshr, longint after, int limit, string what,
                               output longint at);
  int waited = 0;
  at = port_event(kind, mshr, after);
  while (at < 0 && waited < limit) begin
    @(posedge clk);
    waited++;
    at = port_event(kind, mshr, after);
  end
  check(at >= 0, $sformatf("%s within %0d cycles", what, limit));
endtask

// Read A of L allocates and read B of L is appended. Read C of L arrives
// from 12 cycles before A's last fill beat to 14 after it, so that its
// append falls before B's pick, in each cycle that B spends in the replay
// port, and after B's issue. B and C must replay into the filled way in
// that order, and the scoreboard checks that both return the fill.
task automatic test_replay_pick_slot();
  longint fill_time;
  int in_port[int];
  int before_pick = 0;
  int after_issue = 0;
  u_mem.read_latency = 40;
  u_mem.jitter = 0;
  port_log_on = 1;

  // One fetch measures the time from the AR handshake to the last fill beat
  begin
    hs_addr_t l = merge_addr(400, 1200);
    longint t0 = cycle;
    hs_txn a = read_line(l, 12'h7c0, make_user(16'h7c00));
    wait_idle();
    fill_time = fetch_done(line_at(l), t0) - a.t_addr;
  end

  for (int k = 0; k < 27; k++) begin
    int offset = k - 12;
    hs_addr_t l = merge_addr(401 + k, 1202 + k);
    hs_line_t line = line_at(l);
    int start = commit_log.size();
    longint t0 = cycle;
    int c[$];
    int mshr;
    longint b_pick;
    longint b_fire;
    longint c_append;
    hs_txn a;
    a = read_line(l, 12'h7c0, make_user(16'h7c00));
    cycles(2);
    void'(read_line(l, 12'h7c1, make_user(16'h7c01)));
    while (a.t_addr == 0) @(posedge clk);
    while (cycle < a.t_addr + fill_time + offset) @(posedge clk);
    void'(read_line(l, 12'h7c2, make_user(16'h7c02)));
    wait_idle();

    line_commits(start, line, c);
    check(c.size() == 3, $sformatf("offset %0d: %0d commits of L", offset, c.size()));
    check_fetches(line, t0, 1, $sformatf("offset %0d", offset));
    if (c.size() != 3) continue;
    expect_commit(c[0], OP_READ, COMMIT_NEW, OUT_MISS, $sformatf("offset %0d A", offset));
    expect_commit(c[1], OP_READ, COMMIT_MERGED, OUT_HIT, $sformatf("offset %0d B", offset));
    check(commit_log[c[1]].pc == PC_W'(16'h7c01) && commit_log[c[2]].pc == PC_W'(16'h7c02),
          $sformatf("offset %0d: L commits A, B, C", offset));
    expect_commit(c[2], OP_READ, commit_kind(c[2]), OUT_HIT, $sformatf("offset %0d C", offset));

    // Where C's append fell against B's stay in the port
    mshr     = int'(commit_log[c[0]].mshr);
    b_pick   = port_event(PORT_PICK, mshr, t0);
    b_fire   = port_event(PORT_FIRE, mshr, t0);
    c_append = port_event(PORT_APPEND, mshr, t0, 1);
    check(b_pick >= 0 && b_fire > b_pick, $sformatf(
          "offset %0d: B picked at %0d and issued at %0d", offset, b_pick, b_fire));
    if (c_append < 0) begin
      check(commit_kind(c[2]) == COMMIT_NEW, $sformatf(
            "offset %0d: C not appended but %s", offset, commit_text(c[2])));
      after_issue++;
    end else begin
      check(commit_kind(c[2]) == COMMIT_MERGED, $sformatf(
            "offset %0d: C appended but %s", offset, commit_text(c[2])));
      if (c_append < b_pick) before_pick++;
      else if (c_append < b_fire) begin
        int stay = int'(c_append - b_pick);
        in_port[stay] = in_port.exists(stay) ? in_port[stay] + 1 : 1;
      end else after_issue++;
    end
    if (verbose)
      $display(
          "offset %0d: B picked %0d, issued %0d, C appended %0d, C %s",
          offset,
          b_pick,
          b_fire,
          c_append,
          commit_text(
              c[2]
          )
      );
  end

  port_log_on = 0;
  port_log.delete();
  $display("replay_pick_slot: C appended before B's pick in %0d cases, after B's issue in %0d",
           before_pick, after_issue);
  foreach (in_port[stay])
    $display(
        "replay_pick_slot: C appended %0d cycles after B's pick in %0d cases", stay, in_port[stay]
    );
  check(before_pick > 0 && after_issue > 0,
        "the sweep covers C before B's pick and after its issue");
  for (int stay = 0; stay < 3; stay++)
    check(in_port.exists(stay), $sformatf("C appended %0d cycles after B's pick", stay));
  check_counters();
endtask

// Lines of the P1 case: L0 and L1 share a set of which partition 1 has way 0
function automatic hs_addr_t owt_case_addr(int unsigned set, int unsigned line);
  return make_addr(20 + line, set);
endfunction

// Full write A of L1 allocates, full write B of L0 evicts dirty L1, and
// partial write C of L1 pins that WBB entry, evicts dirty L0 and forwards
// from L1's entry. Returns once C has committed.
task automatic owt_case_start(int unsigned set, bit hold, string what, output hs_txn a,
                              output hs_txn cw, output int start, output longint t0,
                              output int c_commit);
  hs_line_t line0 = line_at(owt_case_addr(set, 0));
  hs_line_t line1 = line_at(owt_case_addr(set, 1));
  int b_commit;
  a = write_line(owt_case_addr(set, 1), 12'h7d0, make_user(16'h7d00, 1));
  wait_idle();
  start = commit_log.size();
  t0 = cycle;
  if (hold) aw_gate(1);

  void'(write_line(owt_case_addr(set, 0), 12'h7d1, make_user(16'h7d01, 1)));
  wait_commit(start, OP_WRITE, line0, 500, {what, ": B"}, b_commit);
  cw = write_bytes(owt_case_addr(set, 1) + 8, 3, 12'h7d2, make_user(16'h7d02, 1));
  wait_commit(start, OP_WRITE, line1, 500, {what, ": C"}, c_commit);
  if (b_commit >= 0)
    check(commit_log[b_commit].victim_dirty && commit_log[b_commit].victim_line == line1, {
          what, ": B evicts dirty L1"});
endtask

// C completes OKAY after L1's B, and the cache and then memory hold C's
// bytes over A's
task automatic owt_case_finish(int unsigned set, string what, hs_txn a, hs_txn cw, int start,
                               longint b_cycle);
  hs_line_t line0 = line_at(owt_case_addr(set, 0));
  hs_line_t line1 = line_at(owt_case_addr(set, 1));
  line_data_t expected;
  int c[$];
  line_commits(start, line1, c);
  check(c.size() == 2, $sformatf("%s: %0d commits of L1", what, c.size()));
  if (c.size() == 2) begin
    expect_commit(c[0], OP_WRITE, COMMIT_NEW, OUT_MISS, {what, ": C"});
    expect_commit(c[1], OP_WRITE, COMMIT_REPLAY, OUT_HIT, {what, ": C replays"});
    check(commit_log[c[0]].victim_dirty && commit_log[c[0]].victim_line == line0, {
          what, ": C evicts dirty L0"});
    check(commit_cycle[c[1]] > b_cycle, {what, ": C replays after L1's B"});
  end
  check(cw.t_last > 0 && !cw.expect_error, {what, ": C answered OKAY"});

  expected = a.line_data;
  for (int j = 0; j < LINE_BYTES; j++) if (cw.line_strb[j]) expected[j*8+:8] = cw.line_data[j*8+:8];
  check(sb.get_image(line1) == expected, {what, ": L1 holds C over A"});
  void'(read_line(owt_case_addr(set, 1), 12'h7d3, make_user(16'h7d03, 1)));
  wait_idle();
  void'(write_line(owt_case_addr(set, 2), 12'h7d4, make_user(16'h7d04, 1)));
  wait_idle();
  check(u_mem.mem.read(line1) == expected, {what, ": memory holds C over A"});
endtask

// Design review case P1, in two sweeps. In the first, memory holds L1's AW
// until C's primary replay has given way to L1's OWT entry and then holds
// L1's B, and L1's B and L0's AW handshake are released from 4 cycles apart
// either way. L0's write takes its OWT entry when it enters the AW queue,
// before C gives way, so the second sweep moves L1's B across that cycle with
// the B latency alone. An entry must never be taken for L0 earlier than the
// second cycle after L1's B.
task automatic test_giveway_b_cycle();
  int waited_cases = 0;
  int same_entry = 0;
  int aw_min = 1 << 30;
  int aw_max = -(1 << 30);
  reg_write(reg_part(1), 32'h0000_0001);
  port_log_on = 1;
  offsets_reset();

  for (int k = 0; k < 9; k++) begin
    int lag = k - 4;
    int unsigned set = (1300 + 4 * k) % NUM_SETS;
    string what = $sformatf("AW lag %0d", lag);
    hs_line_t line0 = line_at(owt_case_addr(set, 0));
    hs_line_t line1 = line_at(owt_case_addr(set, 1));
    int start;
    longint t0;
    int c_commit;
    int mshr;
    longint gave_way;
    longint aw_waiting = -1;
    int w1;
    int w0;
    hs_txn a;
    hs_txn cw;
    owt_case_start(set, 1, what, a, cw, start, t0, c_commit);
    open_aw_gate(line1, 0);

    // C's primary replay meets L1's outstanding write
    mshr = c_commit >= 0 ? int'(commit_log[c_commit].mshr) : -1;
    wait_port_event(PORT_WAIT, mshr, t0, 500, {what, ": C's MSHR gives way"}, gave_way);
    for (int waited = 0; waited < 500 && aw_waiting < 0; waited++) begin
      @(posedge clk);
      if (m_awvalid === 1'b1 && line_of_addr(m_awaddr) == line0) aw_waiting = cycle;
    end
    check(aw_waiting >= 0, {what, ": L0's AW waits at the port"});

    // L1's B lags L0's AW handshake by the case's offset
    @(negedge clk);
    b_release_from = cycle + 4 + lag;
    aw_gate_line   = line0;
    aw_gate_from   = cycle + 4;
    aw_gate_open   = 1;
    wait_idle(5000);
    aw_gate(0);

    w1 = write_event(line1, t0);
    w0 = write_event(line0, t0);
    check(w1 >= 0 && w0 >= 0, {what, ": L1 and L0 written back"});
    if (w1 < 0 || w0 < 0) continue;
    begin
      int offset = int'(u_mem.write_log[w1].b_cycle - u_mem.write_log[w0].aw_cycle);
      if (offset < aw_min) aw_min = offset;
      if (offset > aw_max) aw_max = offset;
    end
    check(gave_way >= 0 && gave_way < u_mem.write_log[w1].b_cycle, {
          what, ": C gave way before L1's B"});
    owt_case_finish(set, what, a, cw, start, u_mem.write_log[w1].b_cycle);
  end

  for (int latency = 0; latency < 16; latency++) begin
    int unsigned set = (1302 + 4 * latency) % NUM_SETS;
    string what = $sformatf("B latency %0d", latency);
    hs_line_t line0 = line_at(owt_case_addr(set, 0));
    hs_line_t line1 = line_at(owt_case_addr(set, 1));
    int start;
    longint t0;
    int c_commit;
    int mshr;
    int w1;
    int w0;
    int entry1;
    int entry0;
    longint taken0;
    longint b_cycle;
    hs_txn a;
    hs_txn cw;
    u_mem.slow_write_line[line1] = latency;
    owt_case_start(set, 0, what, a, cw, start, t0, c_commit);
    wait_idle(5000);

    w1 = write_event(line1, t0);
    w0 = write_event(line0, t0);
    check(w1 >= 0 && w0 >= 0, {what, ": L1 and L0 written back"});
    if (w1 < 0 || w0 < 0) continue;
    b_cycle = u_mem.write_log[w1].b_cycle;
    void'(owt_taken(line1, t0, entry1));
    taken0 = owt_taken(line0, t0, entry0);
    check(taken0 >= 0, {what, ": an OWT entry is seen taken for L0"});
    if (taken0 < 0) continue;
    offset_seen(int'(b_cycle - taken0));
    if (entry0 == entry1) begin
      same_entry++;
      check(taken0 >= b_cycle + 2, $sformatf(
            "%s: L1's OWT entry %0d taken for L0 at %0d, B at %0d", what, entry0, taken0, b_cycle));
    end
    mshr = c_commit >= 0 ? int'(commit_log[c_commit].mshr) : -1;
    if (port_event(PORT_WAIT, mshr, t0) >= 0) waited_cases++;
    if (verbose)
      $display(
          "%s: L1's B at %0d, L0 took entry %0d at %0d (L1 had %0d)",
          what,
          b_cycle,
          entry0,
          taken0,
          entry1
      );
    owt_case_finish(set, what, a, cw, start, b_cycle);
  end

  port_log_on = 0;
  port_log.delete();
  $display("giveway_b_cycle: L1's B from %0d to %0d cycles after L0's AW handshake", aw_min,
           aw_max);
  $display(
      "giveway_b_cycle: L1's B from %0d to %0d cycles after L0 took its OWT entry, C gave way in %0d of %0d cases, L1's entry taken again in %0d",
      offset_min, offset_max, waited_cases, 16, same_entry);
  check(aw_min <= -2 && aw_max >= 2, "the first sweep covers L1's B around L0's AW");
  check(offset_min <= -2 && offset_max >= 2, "the second sweep covers L1's B around L0's entry");
  reg_write(reg_part(1), 32'hffff);
  check_counters();
endtask

// Dispatch
task automatic run_replay_test(string name, output bit found);
  found = 1;
  case (name)
    "replay_giveway":   test_replay_giveway();
    "replay_pick_slot": test_replay_pick_slot();
    "giveway_b_cycle":  test_giveway_b_cycle();
    default:            found = 0;
  endcase
endtask
