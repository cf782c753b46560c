// Unit testbench for victim and placement decisions, the leader walk and set stealing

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

  // Decide stage, with the row rewrite that commit applies from its move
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
  logic                            move_valid;
  hs_way_t                         move_way;
  hs_pos_t                         move_from;
  logic         [NUM_POLICIES-1:0] move_reuse;
  logic                            move_lastmiss;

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
      // One y_out for hits and misses alike
      .hit_yout_i    (yout),
      .miss_yout_i   (yout),
      .bypass_o      (dut_out.bypass),
      .victim_valid_o(dut_out.victim_valid),
      .victim_way_o  (dut_out.victim_way),
      .new_pos_o     (dut_out.new_pos),
      .update_o      (move_valid),
      .access_way_o  (move_way),
      .access_pos_o  (move_from),
      .reuse_o       (move_reuse),
      .lastmiss_o    (move_lastmiss)
  );

  hs_repl_update u_update (
      .row_i     (row),
      .update_i  (move_valid),
      .way_i     (move_way),
      .from_i    (move_from),
      .to_i      (dut_out.new_pos),
      .reuse_i   (move_reuse),
      .lastmiss_i(move_lastmiss),
      .row_o     (dut_out.row)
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

  // Set-stealing controller
  localparam int unsigned NUM_PAIRS = NUM_POLICIES * (NUM_POLICIES - 1) / 2;
  localparam int unsigned HOLD_CYCLES = 5;
  localparam int unsigned QUIET_CYCLES = 6;

  logic                            clk;
  logic                            rst_n;
  hs_cfg_t                         steal_cfg;
  logic                            reseed;
  logic                            score_clear;
  logic                            init_done;
  logic       [ NUM_TAG_BANKS-1:0] rd_valid;
  hs_set_t    [ NUM_TAG_BANKS-1:0] rd_set;
  hs_owner_t  [ NUM_TAG_BANKS-1:0] owner;
  hs_policy_t [DOMINANT_AHEAD-1:0] dominant;
  logic       [ NUM_TAG_BANKS-1:0] commit_valid;
  hs_commit_t [ NUM_TAG_BANKS-1:0] commit;

  hs_steal_ctrl u_steal (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cfg_i         (steal_cfg),
      .reseed_i      (reseed),
      .score_clear_i (score_clear),
      .init_done_o   (init_done),
      .rd_valid_i    (rd_valid),
      .rd_set_i      (rd_set),
      .owner_o       (owner),
      .dominant_o    (dominant),
      .commit_valid_i(commit_valid),
      .commit_i      (commit)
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

  // Reference model of the stealing rule, in commit order
  typedef struct {
    longint unsigned from;
    int unsigned           policy;
  } dominant_change_t;

  bit                      m_leader         [    NUM_SETS];
  int unsigned             m_owner          [    NUM_SETS];
  int unsigned             m_count          [NUM_POLICIES];
  int unsigned             m_total;
  logic signed      [63:0] m_score          [   NUM_PAIRS];
  bit                      m_pending;
  int unsigned             m_loser;
  int unsigned             m_winner;
  longint unsigned         m_scheduled_at;
  longint unsigned         m_commits;
  int unsigned             m_dominant;
  int unsigned             m_dominant_base;
  dominant_change_t        m_changes        [           $];
  int unsigned             m_steals;
  int unsigned             m_drops;
  int unsigned             m_schedules;
  int unsigned             m_blocked;
  int unsigned             m_dominant_moves;
  int unsigned             m_saturations;

  function automatic int unsigned pair_low(int unsigned k);
    int unsigned n;
    n = 0;
    for (int unsigned a = 0; a < NUM_POLICIES; a++) begin
      for (int unsigned b = a + 1; b < NUM_POLICIES; b++) begin
        if (n == k) return a;
        n++;
      end
    end
    return 0;
  endfunction

  function automatic int unsigned pair_high(int unsigned k);
    int unsigned n;
    n = 0;
    for (int unsigned a = 0; a < NUM_POLICIES; a++) begin
      for (int unsigned b = a + 1; b < NUM_POLICIES; b++) begin
        if (n == k) return b;
        n++;
      end
    end
    return 0;
  endfunction

  // The largest count wins; the current policy keeps a shared lead
  function automatic int unsigned model_most(int unsigned current);
    int unsigned top;
    top = 0;
    for (int p = 0; p < NUM_POLICIES; p++) begin
      if (m_count[p] > top) top = m_count[p];
    end
    if (m_count[current] == top) return current;
    for (int p = 0; p < NUM_POLICIES; p++) begin
      if (m_count[p] == top) return p;
    end
    return current;
  endfunction

  function automatic int unsigned dominant_for(longint unsigned number);
    int unsigned value;
    value = m_dominant_base;
    foreach (m_changes[i]) begin
      if (m_changes[i].from <= number) value = m_changes[i].policy;
    end
    return value;
  endfunction

  function automatic void model_walk(int unsigned counts[NUM_POLICIES], int unsigned minimum);
    int unsigned next;
    int unsigned wanted;
    next = 0;
    for (int s = 0; s < NUM_SETS; s++) begin
      m_leader[s] = 1'b0;
      m_owner[s]  = 0;
    end
    for (int p = 0; p < NUM_POLICIES; p++) begin
      wanted     = (counts[p] < minimum) ? minimum : counts[p];
      m_count[p] = 0;
      for (int unsigned i = 0; i < wanted && next < NUM_SETS; i++) begin
        m_leader[reverse_set(next)] = 1'b1;
        m_owner[reverse_set(next)]  = p;
        m_count[p]++;
        next++;
      end
    end
    m_total = next;
    for (int k = 0; k < NUM_PAIRS; k++) m_score[k] = '0;
    m_pending       = 1'b0;
    m_dominant      = model_most(m_dominant);
    m_dominant_base = m_dominant;
    m_changes.delete();
  endfunction

  function automatic logic signed [63:0] saturate(logic signed [65:0] value);
    if (value > 66'sh0_7FFF_FFFF_FFFF_FFFF) begin
      m_saturations++;
      return 64'sh7FFF_FFFF_FFFF_FFFF;
    end
    if (value < -66'sh0_8000_0000_0000_0000) begin
      m_saturations++;
      return 64'sh8000_0000_0000_0000;
    end
    return value[63:0];
  endfunction

  function automatic void model_commit(hs_commit_t rec);
    int unsigned        set;
    bit                 was_leader;
    int unsigned        p;
    int                 first;
    bit                 first_high;
    logic signed [65:0] sum;
    logic signed [65:0] threshold;

    set        = rec.set;
    was_leader = m_leader[set];
    p          = m_owner[set];
    threshold  = 66'(steal_cfg.steal_threshold);

    // Execute the pending steal
    if (rec.op != OP_FILL_INVAL && m_pending && m_commits >= m_scheduled_at + TRAIN_DELAY_K &&
        was_leader && p == m_loser) begin
      if (m_count[m_loser] > steal_cfg.leader_min) begin
        m_owner[set] = m_winner;
        m_count[m_loser]--;
        m_count[m_winner]++;
        m_steals++;
        if (model_most(m_dominant) != m_dominant) m_dominant_moves++;
        m_dominant = model_most(m_dominant);
        m_changes.push_back('{from : m_commits + TRAIN_DELAY_K, policy: m_dominant});
      end else begin
        m_drops++;
      end
      m_pending = 1'b0;
    end

    // Score a demand miss for the policy the operation ran under
    if ((rec.op == OP_READ || rec.op == OP_ATOMIC) && rec.outcome != OUT_HIT && was_leader) begin
      first      = -1;
      first_high = 1'b0;
      for (int unsigned k = 0; k < NUM_PAIRS; k++) begin
        if (p == pair_low(k)) begin
          sum = 66'(m_score[k]) + 66'(m_count[pair_high(k)]);
        end else if (p == pair_high(k)) begin
          sum = 66'(m_score[k]) - 66'(m_count[pair_low(k)]);
        end else begin
          continue;
        end
        m_score[k] = saturate(sum);
        if (threshold != 0 && (66'(m_score[k]) >= threshold || 66'(m_score[k]) <= -threshold)) begin
          if (first < 0) begin
            first      = k;
            first_high = 66'(m_score[k]) >= threshold;
          end
          m_score[k] = '0;
        end
      end
      if (first >= 0) begin
        int unsigned loser;
        int unsigned winner;
        loser  = first_high ? pair_low(first) : pair_high(first);
        winner = first_high ? pair_high(first) : pair_low(first);
        if (!m_pending && m_count[loser] > steal_cfg.leader_min) begin
          m_pending      = 1'b1;
          m_loser        = loser;
          m_winner       = winner;
          m_scheduled_at = m_commits;
          m_schedules++;
        end else begin
          m_blocked++;
        end
      end
    end
    m_commits++;
  endfunction

  // Pipeline stand-in: lookup, check, decide, commit, with the same-set hold
  typedef struct {
    bit          valid;
    hs_set_t     set;
    hs_op_e      op;
    hs_outcome_e outcome;
  } op_t;

  op_t             stage_lookup [NUM_TAG_BANKS];
  op_t             stage_check  [NUM_TAG_BANKS];
  op_t             stage_decide [NUM_TAG_BANKS];
  op_t             stage_commit [NUM_TAG_BANKS];
  longint unsigned cycle;
  longint unsigned last_lookup  [     NUM_SETS];
  int unsigned     leader_share;
  int unsigned     op_share;

  localparam op_t NO_OP = '{valid: 1'b0, set: '0, op: OP_READ, outcome: OUT_HIT};

  function automatic op_t new_op(int unsigned bank, bit predicted_taken);
    op_t         op;
    hs_set_t     set;
    int unsigned r;
    op = NO_OP;
    if (($urandom % 100) >= op_share) return op;
    // Leader k sits in bank k[SET_W-1], so each bank draws from its own half
    if (($urandom % 100) < leader_share && bank == 0 && m_total > 0) begin
      set = reverse_set($urandom % ((m_total < NUM_SETS / 2) ? m_total : NUM_SETS / 2));
    end else if (($urandom % 100) < leader_share && bank == 1 && m_total > NUM_SETS / 2) begin
      set = reverse_set(NUM_SETS / 2 + $urandom % (m_total - NUM_SETS / 2));
    end else begin
      set = hs_set_t'($urandom % NUM_SETS);
    end
    set[0] = bank[0];
    if (cycle < last_lookup[set] + HOLD_CYCLES) return op;
    op.valid = 1'b1;
    op.set   = set;
    r        = $urandom % 100;
    op.op    = (r < 50) ? OP_READ : (r < 60) ? OP_ATOMIC : (r < 85) ? OP_WRITE : OP_FILL_INVAL;
    if (predicted_taken && (op.op == OP_READ || op.op == OP_ATOMIC)) begin
      op.op = OP_WRITE;
    end
    r          = $urandom % 100;
    op.outcome = (r < 25) ? OUT_HIT : (r < 70) ? OUT_MISS : (r < 85) ? OUT_BYPASS : OUT_NOALLOC;
    return op;
  endfunction

  // One clock: advance the stages, drive the ports, run the model, check
  task automatic step(bit issue);
    bit          predicted_taken;
    int unsigned position;
    hs_commit_t  rec;

    @(posedge clk);
    #1;
    cycle++;
    predicted_taken = 1'b0;
    for (int b = 0; b < NUM_TAG_BANKS; b++) begin
      stage_commit[b] = stage_decide[b];
      stage_decide[b] = stage_check[b];
      stage_check[b]  = stage_lookup[b];
      stage_lookup[b] = issue ? new_op(b, predicted_taken) : NO_OP;
      if (stage_lookup[b].valid) begin
        last_lookup[stage_lookup[b].set] = cycle;
        if (stage_lookup[b].op inside {OP_READ, OP_ATOMIC}) predicted_taken = 1'b1;
      end
      rd_valid[b] = stage_lookup[b].valid;
      rd_set[b]   = stage_lookup[b].valid ? stage_lookup[b].set : hs_set_t'($urandom);
    end

    position = 0;
    for (int b = 0; b < NUM_TAG_BANKS; b++) begin
      rec = '0;
      if (stage_commit[b].valid) begin
        rec.op = stage_commit[b].op;
        rec.set = stage_commit[b].set;
        rec.outcome = stage_commit[b].outcome;
        rec.predicted = stage_commit[b].op inside {OP_READ, OP_ATOMIC};
        rec.policy =
            hs_policy_t'(m_leader[rec.set] ? m_owner[rec.set] : dominant_for(m_commits + position));
        position++;
      end
      commit_valid[b] = stage_commit[b].valid;
      commit[b]       = rec;
    end
    for (int b = 0; b < NUM_TAG_BANKS; b++) begin
      if (commit_valid[b]) model_commit(commit[b]);
    end

    @(negedge clk);
    for (int i = 0; i < DOMINANT_AHEAD; i++) begin
      checks++;
      if (int'(dominant[i]) != dominant_for(m_commits + i)) begin
        fail($sformatf(
             "dominant[%0d] %0d, expected %0d for commit %0d",
             i,
             dominant[i],
             dominant_for(
                 m_commits + i
             ),
             m_commits + i
             ));
      end
    end
    for (int b = 0; b < NUM_TAG_BANKS; b++) begin
      if (stage_check[b].valid) begin
        checks++;
        if (owner[b].leader !== m_leader[stage_check[b].set] ||
            (m_leader[stage_check[b].set] && int'(owner[b].owner) != m_owner[stage_check[b].set]))
        begin
          fail($sformatf(
               "set %0d read as %p, model leader %0d owner %0d",
               stage_check[b].set,
               owner[b],
               m_leader[stage_check[b].set],
               m_owner[stage_check[b].set]
               ));
        end
      end
    end
  endtask

  task automatic run_cycles(int unsigned count);
    for (int unsigned i = 0; i < count; i++) step(1'b1);
  endtask

  // Let the pipeline and the score stage empty, then compare the state
  task automatic check_quiet(string label);
    repeat (QUIET_CYCLES) step(1'b0);
    checks++;
    for (int k = 0; k < NUM_PAIRS; k++) begin
      if (u_steal.score_now[k] !== m_score[k]) begin
        fail(
            $sformatf(
            "%s: score of pair %0d is %0d, expected %0d", label, k, u_steal.score_now[k], m_score[k]
            ));
      end
    end
    for (int p = 0; p < NUM_POLICIES; p++) begin
      if (int'(u_steal.leader_count_q[p]) != m_count[p]) begin
        fail($sformatf(
             "%s: policy %0d count %0d, expected %0d",
             label,
             p,
             u_steal.leader_count_q[p],
             m_count[p]
             ));
      end
    end
    if (u_steal.pending_q !== m_pending ||
        (m_pending && (int'(u_steal.loser_q) != m_loser || int'(u_steal.winner_q) != m_winner)))
    begin
      fail($sformatf(
           "%s: pending %0d %0d->%0d, expected %0d %0d->%0d",
           label,
           u_steal.pending_q,
           u_steal.loser_q,
           u_steal.winner_q,
           m_pending,
           m_loser,
           m_winner
           ));
    end
  endtask

  // Read the whole map through both ports
  task automatic check_map(string label);
    for (int unsigned r = 0; r < BANK_SETS; r++) begin
      @(posedge clk);
      #1;
      for (int b = 0; b < NUM_TAG_BANKS; b++) begin
        rd_valid[b] = 1'b1;
        rd_set[b]   = hs_set_t'((r << 1) | b);
      end
      commit_valid = '0;
      @(posedge clk);
      #1;
      rd_valid = '0;
      for (int b = 0; b < NUM_TAG_BANKS; b++) begin
        int unsigned set;
        set = (r << 1) | b;
        checks++;
        if (owner[b].leader !== m_leader[set] ||
            (m_leader[set] && int'(owner[b].owner) != m_owner[set])) begin
          fail($sformatf(
               "%s: set %0d owner %p, model leader %0d owner %0d",
               label,
               set,
               owner[b],
               m_leader[set],
               m_owner[set]
               ));
        end
      end
    end
    // The read-back used up cycles; no operation is in flight
    cycle += 2 * BANK_SETS;
  endtask

  function automatic void clear_stages();
    for (int b = 0; b < NUM_TAG_BANKS; b++) begin
      stage_lookup[b] = NO_OP;
      stage_check[b]  = NO_OP;
      stage_decide[b] = NO_OP;
      stage_commit[b] = NO_OP;
    end
  endfunction

  // Reset and the walk
  task automatic start_walk(int unsigned reset_count[NUM_POLICIES], int unsigned min_count);
    steal_cfg = '0;
    for (int p = 0; p < NUM_POLICIES; p++) begin
      steal_cfg.leader_reset[p] = LEADER_CNT_W'(reset_count[p]);
    end
    steal_cfg.leader_min = LEADER_CNT_W'(min_count);
    rd_valid             = '0;
    commit_valid         = '0;
    reseed               = 1'b0;
    score_clear          = 1'b0;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    if (init_done !== 1'b0) begin
      fail("init_done during reset");
    end
    rst_n      = 1'b1;
    m_dominant = 0;
    model_walk(reset_count, min_count);
  endtask

  task automatic wait_walk(string label);
    int unsigned cycles;
    cycles = 0;
    while (init_done !== 1'b1 && cycles < NUM_POLICIES + BANK_SETS + 4) begin
      @(negedge clk);
      cycles++;
    end
    checks++;
    if (init_done !== 1'b1) begin
      fail($sformatf("%s: walk not done after %0d cycles", label, cycles));
    end
    clear_stages();
  endtask

  task automatic run_walk(string label, int unsigned reset_count[NUM_POLICIES],
                          int unsigned min_count);
    start_walk(reset_count, min_count);
    wait_walk(label);
    check_map(label);
    check_quiet(label);
    $display("walk %s: placed %p, dominant %0d", label, m_count, m_dominant);
  endtask

  // Re-seed while running: the walk repeats with the new counts
  task automatic run_reseed(string label, int unsigned counts[NUM_POLICIES], int unsigned minimum);
    repeat (QUIET_CYCLES) step(1'b0);
    for (int p = 0; p < NUM_POLICIES; p++) begin
      steal_cfg.leader_reset[p] = LEADER_CNT_W'(counts[p]);
    end
    steal_cfg.leader_min = LEADER_CNT_W'(minimum);
    @(posedge clk);
    #1;
    reseed = 1'b1;
    #1;
    checks++;
    if (init_done !== 1'b0) begin
      fail($sformatf("%s: init_done high with the re-seed request", label));
    end
    @(posedge clk);
    #1;
    reseed = 1'b0;
    model_walk(counts, minimum);
    wait_walk(label);
    check_map(label);
    check_quiet(label);
    $display("re-seed %s: placed %p, dominant %0d", label, m_count, m_dominant);
  endtask

  task automatic set_threshold(int unsigned threshold);
    repeat (QUIET_CYCLES) step(1'b0);
    steal_cfg.steal_threshold = STEAL_THR_W'(threshold);
    repeat (2) step(1'b0);
  endtask

  // A write of the minimum clears the scores and the pending steal
  task automatic set_minimum(int unsigned minimum, bit with_clear);
    repeat (QUIET_CYCLES) step(1'b0);
    steal_cfg.leader_min = LEADER_CNT_W'(minimum);
    if (with_clear) begin
      @(posedge clk);
      #1;
      score_clear = 1'b1;
      @(posedge clk);
      #1;
      score_clear = 1'b0;
      for (int k = 0; k < NUM_PAIRS; k++) m_score[k] = '0;
      m_pending = 1'b0;
    end
    repeat (2) step(1'b0);
  endtask

  task automatic run_random(string label, int unsigned cycles_total, int unsigned check_every);
    for (int unsigned done = 0; done < cycles_total; done += check_every) begin
      run_cycles(check_every);
      check_quiet($sformatf("%s after %0d cycles", label, done + check_every));
    end
  endtask

  // Walk cases first, then stealing
  task automatic run_walks();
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
    wait_walk("after a reset mid-walk");
    check_map("after a reset mid-walk");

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

  task automatic run_stealing();
    int unsigned        counts[NUM_POLICIES];
    logic        [63:0] near;

    leader_share = 80;
    op_share     = 70;
    counts       = '{default: LEADERS_RESET};
    run_walk("stealing start", counts, LEADERS_MIN);

    // Threshold 0: scores move, nothing is scheduled
    run_random("threshold off", 400, 200);
    if (m_schedules != 0) fail("a steal was scheduled with the threshold off");

    // Small thresholds: steals, drops at the minimum, dominant changes
    set_threshold(60);
    run_random("threshold 60", 6000, 300);
    set_threshold(1);
    run_random("threshold 1", 3000, 250);

    // Minimum write with its clear, then a minimum that blocks most steals
    set_minimum(LEADERS_MIN + 4, 1'b1);
    check_quiet("minimum cleared");
    set_threshold(20);
    run_random("raised minimum", 3000, 300);

    // Raise the minimum under a pending steal without clearing it, so the
    // steal must be dropped when it comes to execute
    for (int i = 0; i < 2000 && !m_pending; i++) step(1'b1);
    if (m_pending) begin
      set_minimum(m_count[m_loser], 1'b0);
      check_quiet("minimum under a pending steal");
      run_random("after the minimum", 1500, 300);
    end else begin
      fail("no pending steal to test the minimum re-check");
    end

    // Re-seed with counts that give bank 1 leaders too, and uneven counts
    counts = '{default: NUM_SETS / NUM_POLICIES / 2 + 40};
    run_reseed("both banks", counts, 0);
    set_threshold(2000);
    run_random("both banks", 6000, 500);
    set_threshold(300);
    run_random("both banks, low threshold", 6000, 500);

    for (int p = 0; p < NUM_POLICIES; p++) counts[p] = NUM_SETS / NUM_POLICIES / 2 + 8 * p;
    run_reseed("uneven, both banks", counts, LEADERS_MIN);
    run_random("uneven, both banks", 6000, 500);

    for (int p = 0; p < NUM_POLICIES; p++) counts[p] = 9 + 3 * p;
    run_reseed("uneven", counts, LEADERS_MIN);
    set_threshold(15);
    run_random("uneven", 4000, 400);
    counts = '{default: 0};
    run_reseed("no leaders", counts, 0);
    run_random("no leaders", 500, 250);
    counts = '{default: LEADERS_RESET};
    run_reseed("back to reset counts", counts, LEADERS_MIN);

    // Saturation, with the threshold off
    set_threshold(0);
    near = 64'h7FFF_FFFF_FFFF_FF00;
    force u_steal.score_q = {NUM_PAIRS{near}};
    repeat (2) @(posedge clk);
    release u_steal.score_q;
    for (int k = 0; k < NUM_PAIRS; k++) m_score[k] = (k % 2 == 0) ? near : -near;
    force u_steal.score_q = {
      m_score[5], m_score[4], m_score[3], m_score[2], m_score[1], m_score[0]
    };
    repeat (2) @(posedge clk);
    release u_steal.score_q;
    run_random("saturation", 3000, 500);

    $display(
        "stealing: %0d commits, %0d scheduled, %0d crossings blocked, %0d steals, %0d dropped, %0d dominant changes, %0d saturations",
        m_commits, m_schedules, m_blocked, m_steals, m_drops, m_dominant_moves, m_saturations);
    if (m_steals < 20 || m_drops == 0 || m_blocked == 0 || m_dominant_moves < 2 ||
        m_saturations == 0) begin
      fail("stealing cases not all reached");
    end
  endtask

  initial begin
    int unsigned seed;

    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    errors        = 0;
    checks        = 0;
    cycle         = 0;
    rst_n         = 1'b0;
    rd_valid      = '0;
    rd_set        = '0;
    commit_valid  = '0;
    commit        = '0;
    reseed        = 1'b0;
    score_clear   = 1'b0;
    steal_cfg     = '0;
    leader_share  = 80;
    op_share      = 70;
    m_dominant    = 0;
    m_saturations = 0;
    for (int s = 0; s < NUM_SETS; s++) last_lookup[s] = 0;
    clear_stages();

    run_decide();
    run_walks();
    run_stealing();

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
