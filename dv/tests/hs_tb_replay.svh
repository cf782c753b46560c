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

// Dispatch
task automatic run_replay_test(string name, output bit found);
  found = 1;
  case (name)
    "replay_giveway": test_replay_giveway();
    default:          found = 0;
  endcase
endtask
