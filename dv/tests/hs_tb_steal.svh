// Set stealing, re-seed and descriptor range tests, included in module tb

// Lines that no earlier request has used, so that they miss
longint unsigned fresh_tag = 1000;

function automatic longint unsigned next_tag();
  fresh_tag += 1;
  return fresh_tag;
endfunction

// Leader sets used as traffic targets, a few per policy, rebuilt when the
// model's map changes
int unsigned target_sets[NUM_POLICIES][$];
int unsigned targets_version = '1;

function automatic void refresh_targets(int unsigned per_policy);
  int unsigned version = model.steals * 64 + model.reseeds;
  if (version == targets_version) return;
  targets_version = version;
  for (int p = 0; p < NUM_POLICIES; p++) begin
    int unsigned sets[$];
    model.leaders_of(p, sets);
    target_sets[p].delete();
    for (int i = 0; i < sets.size() && i < per_policy; i++) target_sets[p].push_back(sets[i]);
  end
endfunction

// A set that leads no policy, or any set when every set is a leader
function automatic int unsigned random_follower();
  int unsigned set;
  int unsigned leaders = 0;
  for (int p = 0; p < NUM_POLICIES; p++) leaders += model.live_leaders[p];
  do set = $urandom_range(NUM_SETS - 1); while (model.leader[set] && leaders < NUM_SETS);
  return set;
endfunction

// One request to a set: a fresh line with the given chance, else one of four
// lines that stay cached. Writes are random bursts, reads mostly whole lines.
function automatic hs_txn set_access(int unsigned set, int unsigned miss_pct,
                                     int unsigned write_pct, int unsigned part = 0,
                                     int unsigned pcs = 8);
  longint unsigned tag = longint'(1 + $urandom_range(3));
  hs_addr_t addr;
  sid_t id = sid_t'($urandom_range(15));
  bit [S_USER_W-1:0] user = make_user(16'h5100 + $urandom_range(pcs - 1) * 16'h0123, part);
  int unsigned kind = $urandom_range(99);
  if ($urandom_range(99) < miss_pct) tag = next_tag();
  addr = make_addr(tag, set);
  if (kind < write_pct) return random_burst(1, addr, id, user, 0);
  if (kind < write_pct + 10) return random_burst(0, addr, id, user, 0);
  return read_line(addr, id, user);
endfunction

// Traffic over leader sets and followers. Leader sets of the losing policy
// miss often, the others rarely, so its scores climb and it gives sets away.
task automatic steal_traffic(int unsigned count, int unsigned losing,
                             int unsigned follower_pct = 20, int unsigned losing_miss_pct = 70);
  for (int i = 0; i < count; i++) begin
    int unsigned set;
    int unsigned p;
    refresh_targets(6);
    p = $urandom_range(NUM_POLICIES - 1);
    if ($urandom_range(99) < follower_pct || target_sets[p].size() == 0) set = random_follower();
    else set = target_sets[p][$urandom_range(target_sets[p].size()-1)];
    p = model.set_policy(set);
    void'(set_access(set, (model.leader[set] && p == losing) ? losing_miss_pct : 15, 20));
    wait_transfers(32);
  end
endtask

// Leader and stealing registers read back what was last written
task automatic check_leader_regs();
  bit [31:0] value;
  for (int p = 0; p < NUM_POLICIES; p++) begin
    reg_read(reg_leaders(p), value);
    check(value == 32'(model.shadow.leader_reset[p]), $sformatf(
          "LEADERS[%0d] reads %0d, expected %0d", p, value, model.shadow.leader_reset[p]));
  end
  reg_read(REG_LEADERS_MIN, value);
  check(value == 32'(model.shadow.leader_min), $sformatf(
        "LEADERS_MIN reads %0d, expected %0d", value, model.shadow.leader_min));
  reg_read(REG_STEAL_THRESHOLD, value);
  check(value == model.shadow.steal_threshold, $sformatf(
        "STEAL_THRESHOLD reads %0d, expected %0d", value, model.shadow.steal_threshold));
endtask

function automatic void show_leaders(string what);
  $display(
      "%s: live leader sets %0d %0d %0d %0d, dominant %0d, %0d steals (%0d scheduled, %0d by writes, %0d by bypasses), %0d dominant changes",
      what, model.live_leaders[0], model.live_leaders[1], model.live_leaders[2],
      model.live_leaders[3], model.dominant, model.steals, model.steals_scheduled,
      model.steals_by_write, model.steals_by_bypass, model.dominant_changes);
endfunction

// Address handshakes on the subordinate port, for the re-seed walk check
int unsigned addr_handshakes;

always @(posedge clk)
  if (rst_n)
    addr_handshakes <= addr_handshakes + 32'((s_arvalid && s_arready) ? 1 : 0) +
      32'((s_awvalid && s_awready) ? 1 : 0);

// Re-seed through CTRL. STATUS.INIT_DONE must drop for the walk, and no
// address handshake may happen while it is low. The first and last low
// polls are left out of the handshake check, because STATUS is sampled a
// cycle before the read completes.
task automatic reseed();
  bit [31:0] status;
  int unsigned during[$];
  bit [31:0] ctrl = 32'(model.shadow.force_lru) << CTRL_FORCE_LRU;
  u_apb.write(REG_CTRL, ctrl | (32'h1 << CTRL_RESEED));
  model.reg_write(REG_CTRL, ctrl | (32'h1 << CTRL_RESEED));
  do begin
    u_apb.read(REG_STATUS, status);
    if (!status[STATUS_INIT_DONE]) during.push_back(addr_handshakes);
  end while (status[STATUS_DRAIN] || !status[STATUS_INIT_DONE]);
  check(during.size() > 0, "STATUS.INIT_DONE is low during the re-seed walk");
  if (during.size() >= 3)
    check(during[during.size()-2] == during[1], $sformatf(
          "%0d address handshakes during the re-seed walk", during[during.size()-2] - during[1]));
  reg_read(REG_CTRL, status);
  check(status[CTRL_RESEED] == 0, "CTRL.RESEED reads 0");
endtask

// Stealing on, with the losing policy changing every phase; the model checks
// the set policy of every commit
task automatic test_steal_random();
  int unsigned threshold = 32 * (1 + $urandom_range(7));
  u_mem.reorder = 1;
  u_mem.jitter = 20;
  u_mem.read_error_pct = 2;
  set_backpressure(10);
  reg_write(REG_STEAL_THRESHOLD, threshold);
  for (int phase = 0; phase < 4; phase++) begin
    // Policy 0 loses first, so that the dominant policy moves
    int unsigned losing = (phase == 0) ? 0 : $urandom_range(NUM_POLICIES - 1);
    steal_traffic(700, losing);
    show_leaders(
        $sformatf(
        "steal_random phase %0d, policy %0d losing, threshold %0d", phase, losing, threshold));
  end
  wait_idle();
  check_counters();
  check_leader_regs();
  model.check_permutations();
  check(model.steals >= 4, $sformatf("%0d steals executed", model.steals));
  check(model.steals_by_write >= 1, $sformatf("%0d steals by writes", model.steals_by_write));
  check(model.dominant_changes >= 1, $sformatf("%0d dominant changes", model.dominant_changes));
  check(model.steals_dropped == 0, "no steal was dropped at execution");
endtask

// Leader counts and minimum at their extremes, each followed by a re-seed
// under traffic; some minimum writes land with a steal pending
typedef struct {
  int unsigned count[4];
  int unsigned minimum;
} leader_case_t;

task automatic test_steal_reseed();
  leader_case_t cases[$];
  bit done = 0;
  int unsigned with_pending = 0;
  cases.push_back('{'{0, 0, 0, 0}, 0});
  cases.push_back('{'{40, 32, 32, 24}, 8});
  cases.push_back('{'{NUM_SETS, NUM_SETS, NUM_SETS, NUM_SETS}, 0});
  cases.push_back('{'{1, 1, 1, 1}, 1});
  cases.push_back('{'{32, 32, 32, 32}, 4095});
  cases.push_back('{'{100, 8, 9, 200}, 0});
  cases.push_back('{'{0, NUM_SETS / 2, 3, NUM_SETS}, 2});
  cases.push_back('{'{8, 8, 8, 8}, 8});
  cases.push_back('{'{4095, 0, 0, 0}, 0});
  cases.push_back('{'{20, 3, 60, 12}, 10});
  cases.push_back('{'{32, 32, 32, 32}, 8});
  u_mem.reorder = 1;
  u_mem.jitter  = 20;
  set_backpressure(5);
  reg_write(REG_STEAL_THRESHOLD, 64);
  fork
    begin
      for (int phase = 0; !done; phase++) steal_traffic(150, phase % NUM_POLICIES);
    end
    begin
      foreach (cases[i]) begin
        cycles(400 + $urandom_range(400));
        for (int p = 0; p < NUM_POLICIES; p++) reg_write(reg_leaders(p), cases[i].count[p]);
        reg_write(REG_LEADERS_MIN, cases[i].minimum);
        reseed();
        // The same minimum again later, which clears scores and any pending
        // steal without a walk
        if (i % 2 == 1) begin
          cycles(300);
          if (model.steal_pending) with_pending++;
          reg_write(REG_LEADERS_MIN, cases[i].minimum);
        end
        show_leaders($sformatf(
                     "steal_reseed case %0d, counts %0d %0d %0d %0d minimum %0d",
                     i,
                     cases[i].count[0],
                     cases[i].count[1],
                     cases[i].count[2],
                     cases[i].count[3],
                     cases[i].minimum
                     ));
        check_leader_regs();
      end
      done = 1;
    end
  join
  wait_idle();
  check_counters();
  model.check_permutations();
  $display("steal_reseed: %0d re-seeds, %0d minimum writes with a steal pending", model.reseeds,
           with_pending);
  check(model.reseeds == cases.size(), $sformatf("%0d re-seeds", model.reseeds));
  check(model.steals >= 4, $sformatf("%0d steals executed", model.steals));
endtask

// Write one register and wait for its own drain's copy, but not for a
// re-seed walk. Returns whether a walk was running at the copy.
task automatic write_to_copy(bit [11:0] addr, bit [31:0] data, output bit walking);
  bit [31:0] status;
  int unsigned polls = 0;
  u_apb.write(addr, data);
  model.reg_write(addr, data);
  do begin
    u_apb.read(REG_STATUS, status);
    polls++;
  end while (status[STATUS_DRAIN] && polls < 20000);
  check(!status[STATUS_DRAIN], $sformatf("drain of the write to %h ended", addr));
  walking = !status[STATUS_INIT_DONE];
endtask

task automatic wait_walk_end();
  bit [31:0] status;
  int unsigned polls = 0;
  do begin
    u_apb.read(REG_STATUS, status);
    polls++;
  end while ((status[STATUS_DRAIN] || !status[STATUS_INIT_DONE]) && polls < 20000);
  check(status[STATUS_INIT_DONE] && !status[STATUS_DRAIN], "walk ended");
endtask

// Leader counts that a walk places from the given counts and minimum
function automatic void walk_counts(int unsigned count[4], int unsigned minimum,
                                    output int unsigned placed[NUM_POLICIES]);
  int unsigned left = NUM_SETS;
  if (minimum > NUM_SETS) minimum = NUM_SETS;
  for (int p = 0; p < NUM_POLICIES; p++) begin
    int unsigned want = (count[p] > NUM_SETS) ? NUM_SETS : count[p];
    if (want < minimum) want = minimum;
    placed[p] = (want < left) ? want : left;
    left -= placed[p];
  end
endfunction

// Reads of every set that a walk with up to the given number of leaders
// touches, so each one commits and the model checks its policy
task automatic sweep_walk_sets(int unsigned leaders);
  int unsigned sets = (leaders + 8 < NUM_SETS) ? leaders + 8 : NUM_SETS;
  int unsigned waited = 0;
  for (int unsigned k = 0; k < sets; k++) begin
    void'(read_line(
        make_addr(
            7, model.bitrev(k)
        ),
        sid_t'($urandom_range(
            15
        )),
        make_user(
            16'h5a00 + k[3:0] * 16'h0101)
    ));
    // Above the traffic thread's limit, which would otherwise always win
    wait_transfers(48);
  end
  while (model.epoch != model.queued_epoch && waited < 20000) begin
    @(posedge clk);
    waited++;
  end
  check(model.epoch == model.queued_epoch, "every copy reached the model");
endtask

// The model's last walk placed what the rule gives for these counts
task automatic check_walk(int unsigned count[4], int unsigned minimum, string what);
  int unsigned placed[NUM_POLICIES];
  walk_counts(count, minimum, placed);
  for (int p = 0; p < NUM_POLICIES; p++)
    check(model.walk_placed[p] == placed[p], $sformatf(
          "%s: policy %0d got %0d leader sets, the walk places %0d",
          what,
          p,
          model.walk_placed[p],
          placed[p]
          ));
endtask

function automatic int unsigned count_sum(int unsigned count[4], int unsigned minimum);
  int unsigned placed  [NUM_POLICIES];
  int unsigned sum = 0;
  walk_counts(count, minimum, placed);
  foreach (placed[p]) sum += placed[p];
  return sum;
endfunction

// Counts and minimum for one walk, kept small so a sweep covers every set
// the walk places
task automatic random_counts(output int unsigned count[4], output int unsigned minimum);
  for (int p = 0; p < 4; p++) count[p] = $urandom_range(1, 40);
  minimum = $urandom_range(0, 24);
endtask

task automatic write_counts(int unsigned count[4], int unsigned minimum, bit to_copy,
                            ref int unsigned during_walk);
  bit walking;
  for (int p = 0; p < NUM_POLICIES; p++) begin
    if (to_copy) begin
      write_to_copy(reg_leaders(p), count[p], walking);
      if (walking) during_walk++;
    end else reg_write(reg_leaders(p), count[p]);
  end
  if (to_copy) begin
    write_to_copy(REG_LEADERS_MIN, minimum, walking);
    if (walking) during_walk++;
  end else reg_write(REG_LEADERS_MIN, minimum);
endtask

// Re-seeds and leader writes that land while a walk runs. Back-to-back
// re-seeds must leave the placement of the last one's counts, and leader
// writes copied during a walk must change nothing until the next re-seed.
task automatic test_steal_reseed_walk();
  int unsigned first[4];
  int unsigned second[4];
  int unsigned first_min;
  int unsigned second_min;
  int unsigned during_walk = 0;
  int unsigned writes_in_walk = 0;
  bit walking;
  bit [31:0] value;
  bit done = 0;
  u_mem.reorder = 1;
  u_mem.jitter  = 20;
  set_backpressure(5);

  // Counts and a re-seed written before INIT_DONE. The first copy waits for
  // the initialisation walk, so the six writes land in one epoch.
  u_req.flush();
  apply_reset($urandom_range(1, 20));
  random_counts(first, first_min);
  for (int p = 0; p < NUM_POLICIES; p++) begin
    u_apb.write(reg_leaders(p), first[p]);
    model.reg_write(reg_leaders(p), first[p]);
  end
  u_apb.write(REG_LEADERS_MIN, first_min);
  model.reg_write(REG_LEADERS_MIN, first_min);
  u_apb.write(REG_CTRL, 32'h1 << CTRL_RESEED);
  model.reg_write(REG_CTRL, 32'h1 << CTRL_RESEED);
  reg_read(REG_STATUS, value);
  check(!value[STATUS_INIT_DONE], "re-seed written before INIT_DONE");
  wait_walk_end();
  reg_read(REG_EPOCH, value);
  check(value == 1, $sformatf("writes before INIT_DONE copied in one epoch, EPOCH %0d", value));
  model.merge_steps(1);
  sweep_walk_sets(count_sum(first, first_min));
  check_walk(first, first_min, "re-seed before INIT_DONE");
  reg_write(REG_STEAL_THRESHOLD, 64);

  fork
    begin
      for (int phase = 0; !done; phase++) steal_traffic(100, phase % NUM_POLICIES);
    end
    begin
      for (int round = 0; round < 6; round++) begin
        bit second_reseed = (round % 2 == 0);
        random_counts(first, first_min);
        random_counts(second, second_min);
        // A minimum above a count changes what the policies placed last get
        if (round % 3 == 1) second_min = 40;
        write_counts(first, first_min, 0, during_walk);
        write_to_copy(REG_CTRL, 32'h1 << CTRL_RESEED, walking);
        check(walking, "STATUS.INIT_DONE low after the re-seed copy");

        // New counts and minimum during the walk, then a second re-seed or none
        write_counts(second, second_min, 1, during_walk);
        writes_in_walk += 5;
        if (second_reseed) begin
          // The poll before this write saw the first walk still running, and
          // the walk is far longer than one write and its poll
          write_to_copy(REG_CTRL, 32'h1 << CTRL_RESEED, walking);
          check(walking, "STATUS.INIT_DONE low after the second re-seed copy");
          model.mark_restart();
        end
        wait_walk_end();
        check_leader_regs();
        sweep_walk_sets(count_sum(first, first_min) + count_sum(second, second_min));
        if (second_reseed)
          check_walk(second, second_min, $sformatf("round %0d, two re-seeds", round));
        else check_walk(first, first_min, $sformatf("round %0d, leader writes in the walk", round));
        show_leaders($sformatf("steal_reseed_walk round %0d", round));

        // The counts written during the walk take effect at the next re-seed
        if (!second_reseed) begin
          reseed();
          sweep_walk_sets(count_sum(first, first_min) + count_sum(second, second_min));
          check_walk(second, second_min, $sformatf("round %0d, re-seed after the walk", round));
        end
        cycles(300 + $urandom_range(300));
      end
      done = 1;
    end
  join
  wait_idle();
  check_counters();
  model.check_permutations();
  $display("steal_reseed_walk: %0d re-seeds, %0d of %0d leader writes copied during a walk",
           model.reseeds, during_walk, writes_in_walk);
  check(during_walk == writes_in_walk, $sformatf(
        "%0d of %0d leader writes copied during a walk", during_walk, writes_in_walk));
endtask

// A leader set stolen while the fill of its last miss and the writeback of
// its dirty victim are both still at the memory. The commit that executes
// the steal is a read, a full-line write or a write-around.
task automatic test_steal_inflight();
  reg_write(reg_part(1), 32'h0000_0001);
  reg_write(reg_part(4), 32'h0000_0000);
  reg_write(REG_STEAL_THRESHOLD, 32);
  for (int variant = 0; variant < 6; variant++) begin
    int unsigned sets[$];
    int unsigned set;
    int unsigned second;
    int unsigned winner;
    hs_addr_t x_addr;
    hs_addr_t y_addr;
    hs_addr_t z_addr;
    int start;
    int z_commit;
    longint unsigned scheduled;
    int unsigned steals_before;
    bit fill_in_flight;
    bit writeback_in_flight;
    hs_txn t;

    // A fresh start: no steal pending, scores cleared
    reg_write(REG_LEADERS_MIN, 32'(model.shadow.leader_min));
    model.leaders_of(0, sets);
    check(sets.size() > 2 && model.live_leaders[0] > model.cfg.leader_min,
          "policy 0 has leader sets to lose");
    set    = sets[variant];
    second = sets[sets.size()-1];
    x_addr = make_addr(next_tag(), set);
    y_addr = make_addr(next_tag(), set);
    z_addr = make_addr(next_tag(), set);

    // Dirty X in way 0
    void'(write_line(x_addr, 12'h300, make_user(16'h6300, 1)));
    wait_idle();

    // Y misses through the one-way partition and evicts X. Memory holds the
    // writeback's AW and answers the fetch late.
    u_mem.read_latency = 500;
    u_mem.awready_pct = 0;
    start = commit_log.size();
    if (variant % 2 == 0) void'(read_line(y_addr, 12'h301, make_user(16'h6301, 1)));
    else void'(write_bytes(y_addr + 8, 3, 12'h301, make_user(16'h6301, 1)));
    // A read miss in another leader set of policy 0 schedules the steal
    void'(read_line(make_addr(next_tag(), second), 12'h302, make_user(16'h6302)));
    while (!model.steal_pending) @(posedge clk);
    scheduled = model.steal_scheduled_at;
    winner = model.steal_winner;
    check(model.steal_loser == 0, "the steal is from policy 0");

    // K commits elsewhere, in follower sets
    for (int i = 0; i < TRAIN_DELAY_K + 2; i++)
    void'(read_line(
        make_addr(next_tag(), random_follower()), sid_t'(12'h310 + i), make_user(16'h6303)
    ));
    while (model.commit_number < scheduled + TRAIN_DELAY_K + 2) @(posedge clk);
    check(model.steal_pending, "the steal is still pending after K commits");

    // The next commit in the set executes the steal
    steals_before = model.steals;
    case (variant / 2)
      0: t = read_line(z_addr, 12'h304, make_user(16'h6304));
      1: t = write_line(z_addr, 12'h304, make_user(16'h6304));
      default: t = write_line(z_addr, 12'h304, make_user(16'h6304, 4));
    endcase
    while (find_commit(start, t.is_write ? OP_WRITE : OP_READ, line_at(z_addr)) < 0) @(posedge clk);
    z_commit = find_commit(start, t.is_write ? OP_WRITE : OP_READ, line_at(z_addr));
    fill_in_flight = 0;
    foreach (u_mem.reads[i]) if (u_mem.reads[i].line == line_at(y_addr)) fill_in_flight = 1;
    writeback_in_flight = sb.wb_q.exists(line_at(x_addr)) && sb.wb_q[line_at(x_addr)].size() > 0;
    check(model.steals == steals_before + 1 && model.last_steal_set == set, $sformatf(
          "variant %0d: the commit of Z steals set %0d", variant, set));
    check(commit_log[z_commit].policy == 0, $sformatf(
          "variant %0d: Z ran under the losing policy", variant));
    check(fill_in_flight && writeback_in_flight, $sformatf(
          "variant %0d: fill (%0d) and writeback (%0d) in flight at the steal",
          variant,
          fill_in_flight,
          writeback_in_flight
          ));

    // Release memory; the fill lands in way 0 and X reaches memory
    u_mem.awready_pct  = 100;
    u_mem.read_latency = 20;
    wait_idle();
    start = commit_log.size();
    void'(read_line(y_addr, 12'h305, make_user(16'h6305)));
    void'(read_line(x_addr, 12'h306, make_user(16'h6305)));
    wait_idle();
    begin
      int y_read = find_commit(start, OP_READ, line_at(y_addr));
      int x_read = find_commit(start, OP_READ, line_at(x_addr));
      check(y_read >= 0 && commit_log[y_read].outcome == OUT_HIT && commit_log[y_read].way == 0,
            $sformatf("variant %0d: Y was filled into way 0", variant));
      check(y_read >= 0 && commit_log[y_read].policy == winner, $sformatf(
            "variant %0d: the set now runs under policy %0d", variant, winner));
      check(x_read >= 0 && commit_log[x_read].outcome != OUT_HIT, $sformatf(
            "variant %0d: X was evicted", variant));
    end
    check(mem.read(line_at(x_addr)) == sb.get_image(line_at(x_addr)), $sformatf(
          "variant %0d: memory holds X's data", variant));
  end
  show_leaders("steal_inflight");
  check_counters();
endtask

// Sampling as last written, which the model copies in at the next commit
function automatic bit sampled_by(int unsigned set, int unsigned p);
  return (set % SAMPLER_STRIDE) == (model.shadow.policy[p].sample_offset % SAMPLER_STRIDE);
endfunction

// Every policy samples the sets that policy 0 leads at reset, and those sets
// are stolen under traffic
task automatic test_steal_sampled();
  int unsigned sampled[$];
  int unsigned others[$];
  int unsigned multi = 0;
  int unsigned stolen = 0;
  bit nonzero = 0;
  for (int p = 0; p < NUM_POLICIES; p++)
    reg_write(reg_pol(p, POL_SAMPLE_OFFSET), 32'(p * SAMPLER_STRIDE));
  reg_write(REG_STEAL_THRESHOLD, 64);
  for (int s = 0; s < NUM_SETS; s++) begin
    int unsigned by = 0;
    for (int p = 0; p < NUM_POLICIES; p++) if (sampled_by(s, p)) by++;
    if (by >= 2 && model.leader[s]) sampled.push_back(s);
    else if (model.leader[s]) others.push_back(s);
  end
  check(sampled.size() > 0, "some leader sets are sampled by several policies");
  u_mem.reorder = 1;
  u_mem.jitter  = 20;
  set_backpressure(5);
  for (int i = 0; i < 3000; i++) begin
    int unsigned set;
    if ($urandom_range(99) < 75)
      set = sampled[$urandom_range(sampled.size()>8?7 : sampled.size()-1)];
    else set = others[$urandom_range(others.size()-1)];
    void'(set_access(set, (model.set_policy(set) == 0) ? 60 : 10, 15, 0, 4));
    wait_transfers(32);
  end
  wait_idle();
  foreach (commit_log[i]) begin
    int unsigned by = 0;
    for (int p = 0; p < NUM_POLICIES; p++) if (sampled_by(commit_log[i].set, p)) by++;
    if (by >= 2 && model.leader[commit_log[i].set]) begin
      multi++;
      if (commit_log[i].policy != 0) stolen++;
    end
    if (commit_log[i].predicted && commit_log[i].yout != '0) nonzero = 1;
  end
  show_leaders("steal_sampled");
  $display("steal_sampled: %0d commits in leader sets sampled by every policy, %0d after a steal",
           multi, stolen);
  check(multi > 1000, "traffic in sampled leader sets");
  check(stolen > 0, "a sampled leader set ran under a policy that stole it");
  check(nonzero, "training moved the predictions");
  check_counters();
endtask

// Descriptor and threshold limits. Every phase reprograms all four policies
// with fields at the ends of their ranges while traffic runs.
function automatic int extreme_threshold();
  int values[10] = '{-4096, 4095, -544, -545, 527, 528, 0, -1, 64, -64};
  return values[$urandom_range(9)];
endfunction

function automatic bit [4:0] extreme_tau();
  case ($urandom_range(
      2
  ))
    0: return 5'd0;
    1: return 5'd15;
    default: return 5'(16 + $urandom_range(15));
  endcase
endfunction

function automatic bit [31:0] extreme_feature(int unsigned p);
  int unsigned ways = sampler_ways(p);
  int unsigned assoc_values[5] = '{0, ways, ways + 1, 63, $urandom_range(ways)};
  bit [2:0] kind = 3'($urandom_range(7));
  int unsigned assoc = assoc_values[$urandom_range(4)];
  int unsigned shift = $urandom_range(1) ? 15 : 0;
  int unsigned hist = $urandom_range(1) ? 15 : 0;
  return {1'($urandom_range(1)), 3'b0, 4'(hist), 4'b0, 4'(shift), 2'b0, 6'(assoc), 5'b0, kind};
endfunction

// Write and read back
task automatic reg_write_check(bit [11:0] addr, bit [31:0] data);
  bit [31:0] value;
  reg_write(addr, data);
  reg_read(addr, value);
  check(value == readback(addr, data), $sformatf(
        "register %h reads %h after a write of %h, expected %h",
        addr,
        value,
        data,
        readback(
            addr, data
        )
        ));
endtask

task automatic program_extremes(int unsigned phase);
  for (int p = 0; p < NUM_POLICIES; p++) begin
    for (int f = 0; f < NUM_HASHED; f++)
    reg_write_check(reg_pol(p, POL_FEAT + 12'(4 * f)), extreme_feature(p));
    reg_write_check(reg_pol(p, POL_PC_TABLES), 32'($urandom_range(1)));
    reg_write_check(reg_pol(p, POL_T_BYPASS), 32'(extreme_threshold()));
    reg_write_check(reg_pol(p, POL_T_REVIVE), 32'(extreme_threshold()));
    reg_write_check(reg_pol(p, POL_THETA), 32'(extreme_threshold()));
    reg_write_check(reg_pol(p, POL_F_INSERT), 32'(extreme_threshold()));
    for (int i = 0; i < 4; i++)
    reg_write_check(reg_pol(p, POL_PI_HIT + 12'(4 * i)), 32'(extreme_threshold()));
    for (int i = 0; i < 3; i++)
    reg_write_check(reg_pol(p, POL_PI_INS + 12'(4 * i)), 32'(extreme_threshold()));
    reg_write_check(reg_pol(p, POL_TAU_HIT), {
                    11'b0, extreme_tau(), 3'b0, extreme_tau(), 3'b0, extreme_tau()});
    reg_write_check(reg_pol(p, POL_TAU_INS), {
                    11'b0, extreme_tau(), 3'b0, extreme_tau(), 3'b0, extreme_tau()});
  end
  reg_write_check(reg_part(0), 32'h0000_ffff);
  reg_write_check(reg_part(1), 32'h0000_0000);
  reg_write_check(reg_part(2), 32'h1 << $urandom_range(NUM_WAYS - 1));
  reg_write_check(reg_part(3), (phase % 2) ? 32'hffff_ffff : 32'h0);
endtask

// Traffic over the sets each policy samples, its leader sets and followers,
// with few PCs and few lines so that counters train hard
task automatic sampled_traffic(int unsigned count, ref bit done);
  for (int i = 0; i < count || (count == 0 && !done); i++) begin
    int unsigned p = $urandom_range(NUM_POLICIES - 1);
    int unsigned set;
    case ($urandom_range(
        2
    ))
      0:
      set = (model.shadow.policy[p].sample_offset % SAMPLER_STRIDE) +
          SAMPLER_STRIDE * $urandom_range(3);
      1: begin
        refresh_targets(4);
        set = (target_sets[p].size() > 0) ?
            target_sets[p][$urandom_range(target_sets[p].size()-1)] : random_follower();
      end
      default: set = random_follower();
    endcase
    void'(set_access(set, 25, 15, $urandom_range(3), 4));
    wait_transfers(24);
  end
endtask

task automatic test_desc_extremes();
  bit done = 0;
  u_mem.reorder = 1;
  u_mem.jitter  = 10;
  set_backpressure(5);
  fork
    sampled_traffic(0, done);
    begin
      // Four phases, and up to six more while no bypassed read has
      // executed a steal, since whether one does depends on the random
      // extremes that each phase draws
      for (int phase = 0; phase < 4 || (phase < 10 && model.steals_by_bypass == 0); phase++) begin
        cycles(500);
        reg_write_check(REG_STEAL_THRESHOLD, (phase % 2) ? 32'hffff_ffff : 32'h1);
        program_extremes(phase);
      end
      cycles(1000);
      done = 1;
    end
  join
  wait_idle();
  show_leaders("desc_extremes");
  check(model.steals_by_bypass > 0, "a bypassed read executed a steal");
  check_counters();
  model.check_permutations();
endtask

// Every descriptor of every policy is insert, burst or lastmiss, so all but
// the per-PC terms of the pc features depend on the tag compare
task automatic test_desc_lookup();
  bit done = 0;
  int unsigned kinds[3] = '{FEAT_INSERT, FEAT_BURST, FEAT_LASTMISS};
  u_mem.reorder = 1;
  u_mem.jitter  = 10;
  for (int phase = 0; phase < 2; phase++) begin
    for (int p = 0; p < NUM_POLICIES; p++) begin
      for (int f = 0; f < NUM_HASHED; f++)
      reg_write_check(reg_pol(p, POL_FEAT + 12'(4 * f)), feat_word(
                      hs_feat_kind_e'(kinds[$urandom_range(
                          2
                      )]),
                      $urandom_range(
                          sampler_ways(p)
                      ),
                      $urandom_range(
                          15
                      ),
                      $urandom_range(
                          15
                      ),
                      $urandom_range(
                          1)
                      ));
      reg_write(reg_pol(p, POL_THETA), 32'd200);
    end
    done = 0;
    sampled_traffic(1500, done);
  end
  wait_idle();
  begin
    int unsigned moved = 0;
    foreach (commit_log[i]) if (commit_log[i].predicted && commit_log[i].yout != '0) moved++;
    $display("desc_lookup: %0d predictions with a nonzero y_out", moved);
    check(moved > 0, "training moved the predictions");
  end
  check_counters();
  model.check_permutations();
endtask

// Dispatch
task automatic run_steal_test(string name, output bit found);
  found = 1;
  case (name)
    "steal_random":      test_steal_random();
    "steal_reseed":      test_steal_reseed();
    "steal_reseed_walk": test_steal_reseed_walk();
    "steal_inflight":    test_steal_inflight();
    "steal_sampled":     test_steal_sampled();
    "desc_extremes":     test_desc_extremes();
    "desc_lookup":       test_desc_lookup();
    default:             found = 0;
  endcase
endtask
