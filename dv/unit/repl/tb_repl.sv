// Unit testbench for victim and placement decisions and the leader walk

module tb;
  import hs_pkg::*;

  localparam int unsigned DECIDE_TRIALS = 20000;
  localparam int unsigned RANDOM_WALKS = 4;
  localparam int unsigned TAU_W = 5;
  localparam int YOUT_MIN = -(1 << (YOUT_W - 1));
  localparam int YOUT_MAX = (1 << (YOUT_W - 1)) - 1;
  localparam int COUNT_MAX = (1 << LEADER_CNT_W) - 1;

  int unsigned errors;
  int unsigned checks;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) begin
      $display("MISMATCH %0t: %s", $time, what);
    end
  endtask

  // Decide stage
  typedef struct packed {
    logic         bypass;
    logic         victim_valid;
    hs_way_t      victim_way;
    hs_pos_t      new_pos;
    hs_repl_row_t row;
  } decide_out_t;

  hs_cfg_t                         decide_cfg;
  hs_repl_row_t                    row;
  hs_way_mask_t                    valid;
  hs_way_mask_t                    cand;
  logic                            hit;
  hs_way_t                         hit_way;
  logic                            predicted;
  hs_policy_t                      policy;
  hs_yout_t     [NUM_POLICIES-1:0] yout;
  decide_out_t                     dut_out;

  hs_repl_decide u_decide (
      .cfg_i         (decide_cfg),
      .row_i         (row),
      .valid_i       (valid),
      .cand_i        (cand),
      .hit_i         (hit),
      .hit_way_i     (hit_way),
      .predicted_i   (predicted),
      .policy_i      (policy),
      .yout_i        (yout),
      .bypass_o      (dut_out.bypass),
      .victim_valid_o(dut_out.victim_valid),
      .victim_way_o  (dut_out.victim_way),
      .new_pos_o     (dut_out.new_pos),
      .row_o         (dut_out.row)
  );

  // Reference for one decision. The set is kept as a list of ways from
  // position 0 upwards, and a move takes the way out and puts it back in.
  function automatic int sval(hs_yout_t value);
    return int'(value);
  endfunction

  function automatic int clamp_tau(logic [TAU_W-1:0] tau);
    return (int'(tau) > NUM_WAYS - 1) ? NUM_WAYS - 1 : int'(tau);
  endfunction

  function automatic decide_out_t model_decide(
      hs_cfg_t c, hs_repl_row_t r, hs_way_mask_t v, hs_way_mask_t candidates, logic is_hit,
      int access, logic is_predicted, int p, hs_yout_t [NUM_POLICIES-1:0] y_all);
    decide_out_t    o;
    hs_policy_cfg_t pc;
    int             order  [$];
    int             y;
    int             victim;
    int             from;
    int             to;
    int             moved;

    pc = c.policy[p];
    y  = sval(y_all[p]);
    for (int pos = 0; pos < NUM_WAYS; pos++) begin
      for (int w = 0; w < NUM_WAYS; w++) begin
        if (int'(r[w].pos) == pos) begin
          order.push_back(w);
        end
      end
    end

    o.bypass = is_predicted && !is_hit && !c.force_lru && (y > sval(pc.t_bypass));
    o.victim_valid = 1'b0;
    o.victim_way = '0;
    o.new_pos = '0;
    o.row = r;

    // Victim: dead candidate nearest the end, else any candidate nearest it
    victim = -1;
    if (!c.force_lru) begin
      for (int pos = NUM_WAYS - 1; pos >= 0 && victim < 0; pos--) begin
        if (candidates[order[pos]] && (!v[order[pos]] || !r[order[pos]].reuse[p])) begin
          victim = order[pos];
        end
      end
    end
    for (int pos = NUM_WAYS - 1; pos >= 0 && victim < 0; pos--) begin
      if (candidates[order[pos]]) begin
        victim = order[pos];
      end
    end

    if (is_hit) begin
      from = int'(r[access].pos);
      if (!is_predicted) begin
        o.new_pos = hs_pos_t'(from);
        return o;
      end
      if (c.force_lru) to = 0;
      else if (y >= sval(pc.pi_hit[0])) to = from;
      else if (y >= sval(pc.pi_hit[1])) to = clamp_tau(pc.tau_hit[0]);
      else if (y >= sval(pc.pi_hit[2])) to = clamp_tau(pc.tau_hit[1]);
      else if (y >= sval(pc.pi_hit[3])) to = clamp_tau(pc.tau_hit[2]);
      else to = 0;
      moved = access;
    end else begin
      if (o.bypass || victim < 0) begin
        return o;
      end
      o.victim_valid = 1'b1;
      o.victim_way = hs_way_t'(victim);
      from = int'(r[victim].pos);
      if (!is_predicted) to = from;
      else if (c.force_lru) to = 0;
      else if (y > sval(pc.pi_ins[0])) to = clamp_tau(pc.tau_ins[0]);
      else if (y > sval(pc.pi_ins[1])) to = clamp_tau(pc.tau_ins[1]);
      else if (y > sval(pc.pi_ins[2])) to = clamp_tau(pc.tau_ins[2]);
      else to = 0;
      moved = victim;
    end

    order.delete(from);
    order.insert(to, moved);
    for (int pos = 0; pos < NUM_WAYS; pos++) begin
      o.row[order[pos]].pos = hs_pos_t'(pos);
    end
    for (int q = 0; q < NUM_POLICIES; q++) begin
      o.row[moved].reuse[q] = is_predicted && (sval(y_all[q]) < sval(c.policy[q].t_revive));
    end
    o.row[moved].lastmiss = !is_hit;
    o.new_pos = hs_pos_t'(to);
    return o;
  endfunction

  // Random values, with the extremes and the threshold edges often
  function automatic int rand_range(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic hs_yout_t rand_yout();
    case ($urandom % 8)
      0: return hs_yout_t'(YOUT_MIN);
      1: return hs_yout_t'(YOUT_MAX);
      2, 3: return hs_yout_t'(rand_range(YOUT_MIN, YOUT_MAX));
      default: return hs_yout_t'(rand_range(-40, 40));
    endcase
  endfunction

  function automatic hs_yout_t rand_threshold(hs_yout_t near);
    case ($urandom % 8)
      0: return hs_yout_t'(YOUT_MIN);
      1: return hs_yout_t'(YOUT_MAX);
      2: return near;
      3: return hs_yout_t'(sval(near) + rand_range(-1, 1));
      default: return hs_yout_t'(rand_range(-40, 40));
    endcase
  endfunction

  function automatic hs_way_mask_t rand_mask(int unsigned one_percent);
    hs_way_mask_t mask;
    case ($urandom % 8)
      0: return '0;
      1: return '1;
      2: return hs_way_mask_t'(1) << ($urandom % NUM_WAYS);
      default: begin
        for (int w = 0; w < NUM_WAYS; w++) begin
          mask[w] = ($urandom % 100) < one_percent;
        end
        return mask;
      end
    endcase
  endfunction

  task automatic randomize_decide();
    int unsigned perm [NUM_WAYS];
    int unsigned swap;
    int unsigned j;

    for (int w = 0; w < NUM_WAYS; w++) begin
      perm[w] = w;
    end
    for (int w = NUM_WAYS - 1; w > 0; w--) begin
      j = $urandom % (w + 1);
      swap = perm[w];
      perm[w] = perm[j];
      perm[j] = swap;
    end

    for (int p = 0; p < NUM_POLICIES; p++) begin
      yout[p] = rand_yout();
    end
    policy = hs_policy_t'($urandom % NUM_POLICIES);

    decide_cfg = '0;
    decide_cfg.force_lru = ($urandom % 8) == 0;
    for (int p = 0; p < NUM_POLICIES; p++) begin
      decide_cfg.policy[p].t_bypass = rand_threshold(yout[p]);
      decide_cfg.policy[p].t_revive = rand_threshold(yout[p]);
      for (int i = 0; i < 4; i++) begin
        decide_cfg.policy[p].pi_hit[i] = rand_threshold(yout[p]);
      end
      for (int i = 0; i < 3; i++) begin
        decide_cfg.policy[p].pi_ins[i]  = rand_threshold(yout[p]);
        decide_cfg.policy[p].tau_hit[i] = TAU_W'($urandom);
        decide_cfg.policy[p].tau_ins[i] = TAU_W'($urandom);
      end
    end

    for (int w = 0; w < NUM_WAYS; w++) begin
      row[w].pos = hs_pos_t'(perm[w]);
      row[w].reuse = NUM_POLICIES'($urandom);
      row[w].lastmiss = 1'($urandom);
    end
    valid = rand_mask(80);
    cand = rand_mask(50);
    hit = 1'($urandom);
    hit_way = hs_way_t'($urandom % NUM_WAYS);
    if (hit) begin
      valid[hit_way] = 1'b1;
    end
    predicted = ($urandom % 4) != 0;
  endtask

  task automatic check_decide(string label);
    decide_out_t  expected;
    hs_way_mask_t seen;

    #1;
    checks++;
    expected = model_decide(decide_cfg, row, valid, cand, hit, int'(hit_way), predicted,
                            int'(policy), yout);
    if ($isunknown(dut_out)) begin
      fail($sformatf("%s: output has X or Z", label));
    end
    if (!expected.victim_valid) begin
      expected.victim_way = dut_out.victim_way;
    end
    if (dut_out !== expected) begin
      fail($sformatf(
           "%s: hit=%0d way=%0d pred=%0d policy=%0d force_lru=%0d valid=%h cand=%h y=%0d\n  row %p\n  got bypass=%0d victim=%0d/%0d new_pos=%0d row %p\n  exp bypass=%0d victim=%0d/%0d new_pos=%0d row %p",
           label,
           hit,
           hit_way,
           predicted,
           policy,
           decide_cfg.force_lru,
           valid,
           cand,
           yout[policy],
           row,
           dut_out.bypass,
           dut_out.victim_valid,
           dut_out.victim_way,
           dut_out.new_pos,
           dut_out.row,
           expected.bypass,
           expected.victim_valid,
           expected.victim_way,
           expected.new_pos,
           expected.row
           ));
    end

    seen = '0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (int'(dut_out.row[w].pos) < NUM_WAYS) begin
        seen[dut_out.row[w].pos] = 1'b1;
      end
    end
    if (seen !== '1) begin
      fail($sformatf("%s: new positions are not a permutation: %p", label, dut_out.row));
    end
  endtask

  // Directed cases on the identity row (way w at position w), every way
  // valid and live, all ways candidates, thresholds far from y.
  task automatic setup_identity();
    decide_cfg = '0;
    for (int p = 0; p < NUM_POLICIES; p++) begin
      decide_cfg.policy[p].t_bypass = hs_yout_t'(100);
      decide_cfg.policy[p].t_revive = hs_yout_t'(0);
      for (int i = 0; i < 4; i++) begin
        decide_cfg.policy[p].pi_hit[i] = hs_yout_t'(-100);
      end
      for (int i = 0; i < 3; i++) begin
        decide_cfg.policy[p].pi_ins[i] = hs_yout_t'(100);
      end
      yout[p] = hs_yout_t'(10);
    end
    for (int w = 0; w < NUM_WAYS; w++) begin
      row[w].pos = hs_pos_t'(w);
      row[w].reuse = '1;
      row[w].lastmiss = 1'b0;
    end
    valid = '1;
    cand = '1;
    hit = 1'b0;
    hit_way = '0;
    predicted = 1'b1;
    policy = '0;
  endtask

  task automatic expect_decide(string label, logic bypass, logic victim_valid, int victim_way,
                               int new_pos, int unsigned positions[NUM_WAYS]);
    #1;
    checks++;
    if (dut_out.bypass !== bypass || dut_out.victim_valid !== victim_valid ||
        (victim_valid && int'(dut_out.victim_way) != victim_way) ||
        int'(dut_out.new_pos) != new_pos) begin
      fail($sformatf(
           "%s: got bypass=%0d victim=%0d/%0d new_pos=%0d",
           label,
           dut_out.bypass,
           dut_out.victim_valid,
           dut_out.victim_way,
           dut_out.new_pos
           ));
    end
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (int'(dut_out.row[w].pos) != int'(positions[w])) begin
        fail($sformatf(
             "%s: way %0d at %0d, expected %0d", label, w, dut_out.row[w].pos, positions[w]));
      end
    end
    check_decide(label);
  endtask

  task automatic run_directed();
    int unsigned positions[NUM_WAYS];

    // Every line live: the victim is the last position, inserted at 0
    setup_identity();
    for (int w = 0; w < NUM_WAYS; w++) begin
      positions[w] = (w == NUM_WAYS - 1) ? 0 : w + 1;
    end
    expect_decide("live miss", 1'b0, 1'b1, NUM_WAYS - 1, 0, positions);

    // Dead way 1 is taken before the live end, and tau^i_1 = 2 inserts it
    setup_identity();
    row[1].reuse = '0;
    yout[0] = hs_yout_t'(101);
    decide_cfg.policy[0].t_bypass = hs_yout_t'(200);
    decide_cfg.policy[0].tau_ins[0] = TAU_W'(2);
    for (int w = 0; w < NUM_WAYS; w++) begin
      positions[w] = (w == 1) ? 2 : (w == 2) ? 1 : w;
    end
    expect_decide("dead victim", 1'b0, 1'b1, 1, 2, positions);
    if (dut_out.row[1].lastmiss !== 1'b1 || dut_out.row[1].reuse[0] !== 1'b0) begin
      fail("dead victim: reuse or lastmiss bit");
    end

    // Over t_bypass: nothing changes
    setup_identity();
    yout[0] = hs_yout_t'(101);
    for (int w = 0; w < NUM_WAYS; w++) begin
      positions[w] = w;
    end
    expect_decide("bypass", 1'b1, 1'b0, 0, 0, positions);

    // Force-LRU ignores bypass and dead lines
    decide_cfg.force_lru = 1'b1;
    row[0].reuse = '0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      positions[w] = (w == NUM_WAYS - 1) ? 0 : w + 1;
    end
    expect_decide("force lru", 1'b0, 1'b1, NUM_WAYS - 1, 0, positions);

    // A write miss keeps the victim's position
    setup_identity();
    predicted = 1'b0;
    cand = hs_way_mask_t'(1) << 2;
    for (int w = 0; w < NUM_WAYS; w++) begin
      positions[w] = w;
    end
    expect_decide("write miss", 1'b0, 1'b1, 2, 2, positions);
    if (dut_out.row[2].lastmiss !== 1'b1 || dut_out.row[2].reuse !== '0) begin
      fail("write miss: reuse or lastmiss bit");
    end

    // No candidate: no allocation
    setup_identity();
    cand = '0;
    expect_decide("no candidate", 1'b0, 1'b0, 0, 0, positions);

    // Hit at 1 demoted by tau_3 = 20, which acts as the last position
    setup_identity();
    hit = 1'b1;
    hit_way = hs_way_t'(1);
    row[1].lastmiss = 1'b1;
    for (int i = 0; i < 3; i++) begin
      decide_cfg.policy[0].pi_hit[i] = hs_yout_t'(50);
    end
    decide_cfg.policy[0].tau_hit[2] = TAU_W'(20);
    for (int w = 0; w < NUM_WAYS; w++) begin
      positions[w] = (w == 1) ? NUM_WAYS - 1 : (w > 1) ? w - 1 : w;
    end
    expect_decide("hit demote", 1'b0, 1'b0, 0, NUM_WAYS - 1, positions);
    if (dut_out.row[1].lastmiss !== 1'b0) begin
      fail("hit demote: lastmiss not cleared");
    end

    // A write hit changes nothing
    predicted = 1'b0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      positions[w] = w;
    end
    expect_decide("write hit", 1'b0, 1'b0, 0, 1, positions);
    if (dut_out.row !== row) begin
      fail("write hit: row changed");
    end
  endtask

  task automatic run_decide();
    run_directed();
    for (int unsigned trial = 0; trial < DECIDE_TRIALS; trial++) begin
      randomize_decide();
      check_decide($sformatf("random %0d", trial));
    end
  endtask

  // Leader placement walk
  logic                           clk;
  logic                           rst_n;
  hs_cfg_t                        steal_cfg;
  logic                           init_done;
  logic       [NUM_TAG_BANKS-1:0] rd_valid;
  hs_set_t    [NUM_TAG_BANKS-1:0] rd_set;
  hs_owner_t  [NUM_TAG_BANKS-1:0] owner;
  hs_policy_t                     dominant;

  hs_steal_ctrl u_steal (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cfg_i         (steal_cfg),
      .init_done_o   (init_done),
      .rd_valid_i    (rd_valid),
      .rd_set_i      (rd_set),
      .owner_o       (owner),
      .dominant_o    (dominant),
      .commit_valid_i('0),
      .commit_i      ('0)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic hs_set_t reverse_set(int unsigned k);
    hs_set_t set;
    for (int i = 0; i < SET_W; i++) begin
      set[SET_W-1-i] = k[i];
    end
    return set;
  endfunction

  task automatic start_walk(int unsigned reset_count[NUM_POLICIES], int unsigned min_count);
    steal_cfg = '0;
    for (int p = 0; p < NUM_POLICIES; p++) begin
      steal_cfg.leader_reset[p] = LEADER_CNT_W'(reset_count[p]);
    end
    steal_cfg.leader_min = LEADER_CNT_W'(min_count);
    rd_valid = '0;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    if (init_done !== 1'b0) begin
      fail("init_done during reset");
    end
    rst_n = 1'b1;
  endtask

  task automatic check_walk(string label);
    hs_owner_t   expected[    NUM_SETS];
    int unsigned placed  [NUM_POLICIES];
    int unsigned found   [NUM_POLICIES];
    int unsigned wanted;
    int unsigned next;
    int unsigned cycles;
    int unsigned best;
    hs_set_t     set;

    // Reference placement
    next = 0;
    for (int s = 0; s < NUM_SETS; s++) begin
      expected[s] = '0;
    end
    for (int p = 0; p < NUM_POLICIES; p++) begin
      wanted = int'(steal_cfg.leader_reset[p]);
      if (wanted < int'(steal_cfg.leader_min)) begin
        wanted = int'(steal_cfg.leader_min);
      end
      placed[p] = 0;
      found[p]  = 0;
      for (int unsigned i = 0; i < wanted && next < NUM_SETS; i++) begin
        expected[reverse_set(next)] = '{leader: 1'b1, owner: hs_policy_t'(p)};
        placed[p]++;
        next++;
      end
    end
    best = 0;
    for (int p = 1; p < NUM_POLICIES; p++) begin
      if (placed[p] > placed[best]) begin
        best = p;
      end
    end

    // The walk ends within a bounded time
    cycles = 0;
    while (init_done !== 1'b1 && cycles < NUM_POLICIES + BANK_SETS + 4) begin
      @(negedge clk);
      cycles++;
    end
    checks++;
    if (init_done !== 1'b1) begin
      fail($sformatf("%s: walk not done after %0d cycles", label, cycles));
      return;
    end

    // Read every set back through both bank ports
    for (int unsigned r = 0; r < BANK_SETS; r++) begin
      for (int b = 0; b < NUM_TAG_BANKS; b++) begin
        rd_valid[b] = 1'b1;
        rd_set[b]   = hs_set_t'((r << 1) | b);
      end
      @(negedge clk);
      rd_valid = '0;
      rd_set   = '0;
      for (int b = 0; b < NUM_TAG_BANKS; b++) begin
        set = hs_set_t'((r << 1) | b);
        checks++;
        if (owner[b] !== expected[set]) begin
          fail($sformatf("%s: set %0d owner %p, expected %p", label, set, owner[b], expected[set]));
        end
        if (owner[b].leader === 1'b1 && int'(owner[b].owner) < NUM_POLICIES) begin
          found[int'(owner[b].owner)]++;
        end
      end
    end

    for (int p = 0; p < NUM_POLICIES; p++) begin
      checks++;
      if (found[p] != placed[p] || int'(u_steal.leader_count_q[p]) != placed[p]) begin
        fail($sformatf(
             "%s: policy %0d has %0d sets in the map, count %0d, expected %0d",
             label,
             p,
             found[p],
             u_steal.leader_count_q[p],
             placed[p]
             ));
      end
    end
    checks++;
    if (int'(dominant) != best) begin
      fail($sformatf("%s: dominant %0d, expected %0d", label, dominant, best));
    end
    $display("walk %s: placed %p in %0d cycles", label, placed, cycles);
  endtask

  task automatic run_walk(string label, int unsigned reset_count[NUM_POLICIES],
                          int unsigned min_count);
    start_walk(reset_count, min_count);
    check_walk(label);
  endtask

  task automatic run_steal();
    int unsigned counts[NUM_POLICIES];
    int unsigned min_count;

    counts = '{default: LEADERS_RESET};
    run_walk("reset values", counts, LEADERS_MIN);

    counts = '{default: 2};
    run_walk("raised to minimum", counts, 3);

    counts = '{default: 0};
    run_walk("no leaders", counts, 0);

    counts = '{default: COUNT_MAX};
    run_walk("more than the sets", counts, 1);

    counts = '{default: 1};
    run_walk("minimum past the sets", counts, COUNT_MAX);

    for (int p = 0; p < NUM_POLICIES; p++) begin
      counts[p] = (p == 0) ? NUM_SETS - 1 : 3;
    end
    run_walk("sets run out", counts, 0);

    // Reset in the middle of a walk, then walk again with other counts
    counts = '{default: NUM_SETS / (2 * NUM_POLICIES)};
    start_walk(counts, 0);
    repeat (NUM_POLICIES + BANK_SETS / 2) @(negedge clk);
    counts = '{default: 1};
    start_walk(counts, 1);
    check_walk("after a reset mid-walk");

    for (int unsigned i = 0; i < RANDOM_WALKS; i++) begin
      for (int p = 0; p < NUM_POLICIES; p++) begin
        counts[p] = (($urandom % 4) == 0) ? $urandom % (COUNT_MAX + 1)
                                            : $urandom % (NUM_SETS / NUM_POLICIES + 1);
      end
      min_count = (($urandom % 4) == 0) ? $urandom % (COUNT_MAX + 1)
                                          : $urandom % (NUM_SETS / NUM_POLICIES + 1);
      run_walk($sformatf("random %0d", i), counts, min_count);
    end
  endtask

  initial begin
    int unsigned seed;

    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    errors = 0;
    checks = 0;
    rst_n = 1'b0;
    rd_valid = '0;
    rd_set = '0;
    steal_cfg = '0;

    run_decide();
    run_steal();

    if (errors != 0) begin
      $display("TEST FAILED: %0d mismatches in %0d checks", errors, checks);
      $error("repl unit test failed");
    end else begin
      $display("TEST PASSED: %0d checks (%0d sets, %0d ways, %0d policies)", checks, NUM_SETS,
               NUM_WAYS, NUM_POLICIES);
    end
    $finish;
  end

endmodule
