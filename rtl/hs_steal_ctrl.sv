// Set-stealing controller: ownership map, leader counts, scores and steals
//
// A walk after reset and after every re-seed fixes each policy's leader count
// and writes the ownership map, which answers each bank's lookup read in the
// next cycle. Demand misses in leader sets move six pair scores one cycle after
// their commit; a score that passes the threshold schedules one steal a cycle
// later, and a later commit in a leader set of the loser carries it out by
// rewriting that set's map entry. The dominant policy follows the leader counts with a delay
// of K commits, and the tag pipeline gets its value for the next two commits.

module hs_steal_ctrl
  import hs_pkg::*;
(
    input  logic    clk_i,
    input  logic    rst_ni,
    input  hs_cfg_t cfg_i,
    input  logic    reseed_i,
    input  logic    score_clear_i,
    output logic    init_done_o,

    input  logic       [ NUM_TAG_BANKS-1:0] rd_valid_i,
    input  hs_set_t    [ NUM_TAG_BANKS-1:0] rd_set_i,
    output hs_owner_t  [ NUM_TAG_BANKS-1:0] owner_o,
    output hs_policy_t [DOMINANT_AHEAD-1:0] dominant_o,

    input logic       [NUM_TAG_BANKS-1:0] commit_valid_i,
    input hs_commit_t [NUM_TAG_BANKS-1:0] commit_i
);

  `include "hs_assert.svh"

  localparam int unsigned OWNER_W = $bits(hs_owner_t);
  localparam int unsigned NUM_PAIRS = NUM_POLICIES * (NUM_POLICIES - 1) / 2;
  localparam int unsigned PAIR_SLOTS = (NUM_PAIRS > 0) ? NUM_PAIRS : 1;
  localparam int unsigned DELTA_W = LEADER_CNT_W + 1;
  localparam int unsigned THR_W = STEAL_THR_W + 1;
  localparam int unsigned SCORE_LOW_W = 16;
  localparam int unsigned NEAR_W = STEAL_THR_W + 3;
  localparam int unsigned TEST_W = NEAR_W + 1;
  localparam int unsigned WAIT_W = $clog2(TRAIN_DELAY_K + 1);
  localparam int unsigned CYCLE_W = 2;

  typedef logic [LEADER_CNT_W-1:0] count_t;
  typedef logic [BANK_SET_W-1:0] row_t;
  typedef logic signed [SCORE_W-1:0] score_t;
  typedef logic signed [DELTA_W-1:0] delta_t;
  typedef logic signed [THR_W-1:0] thr_t;
  typedef logic signed [TEST_W-1:0] test_t;
  typedef logic [WAIT_W-1:0] wait_t;
  typedef logic [CYCLE_W-1:0] cycle_count_t;

  typedef enum logic [1:0] {
    WALK_COUNT,
    WALK_MAP,
    WALK_DONE
  } walk_state_e;

  localparam int unsigned TEST_CHUNKS = 4;
  localparam int unsigned TEST_CHUNK_W = TEST_W / TEST_CHUNKS;

  localparam score_t SCORE_MAX = {1'b0, {(SCORE_W - 1) {1'b1}}};
  localparam score_t SCORE_MIN = {1'b1, {(SCORE_W - 1) {1'b0}}};

  function automatic hs_set_t bit_reverse(hs_set_t set);
    hs_set_t reversed;
    for (int unsigned i = 0; i < SET_W; i++) begin
      reversed[i] = set[SET_W-1-i];
    end
    return reversed;
  endfunction

  // Sign of a + b + c. The three inputs are reduced to two, and the final
  // add is split in chunks, each done for both carries in and picked by the
  // carry out of the chunk below, so the threshold test fits beside the score
  // add in one cycle.
  function automatic logic sum_negative(test_t a, test_t b, test_t c);
    test_t                    partial;
    test_t                    carries;
    logic  [TEST_CHUNK_W+1:0] sum_clear;
    logic  [TEST_CHUNK_W+1:0] sum_set;
    logic                     carry;
    logic                     negative;
    partial  = a ^ b ^ c;
    carries  = ((a & b) | (a & c) | (b & c)) << 1;
    carry    = 1'b0;
    negative = 1'b0;
    for (int unsigned i = 0; i < TEST_CHUNKS; i++) begin
      sum_clear = {1'b0, partial[i*TEST_CHUNK_W+:TEST_CHUNK_W], 1'b0} +
          {1'b0, carries[i*TEST_CHUNK_W+:TEST_CHUNK_W], 1'b0};
      sum_set = {1'b0, partial[i*TEST_CHUNK_W+:TEST_CHUNK_W], 1'b1} +
          {1'b0, carries[i*TEST_CHUNK_W+:TEST_CHUNK_W], 1'b1};
      negative = carry ? sum_set[TEST_CHUNK_W] : sum_clear[TEST_CHUNK_W];
      carry = carry ? sum_set[TEST_CHUNK_W+1] : sum_clear[TEST_CHUNK_W+1];
    end
    return negative;
  endfunction

  localparam int unsigned SCORE_HIGH_W = SCORE_W - SCORE_LOW_W;

  typedef logic [SCORE_HIGH_W-1:0] score_high_t;

  // AND of each bit with all bits below it, as a log-depth prefix tree.
  // Written bit by bit, synthesis shares each bit's AND with the one below
  // and builds a chain as long as the word.
  function automatic score_high_t prefix_and(score_high_t bits);
    score_high_t result;
    result = bits;
    for (int unsigned span = 1; span < SCORE_HIGH_W; span = span * 2) begin
      for (int i = SCORE_HIGH_W - 1; i >= int'(span); i--) begin
        result[i] = result[i] & result[i-span];
      end
    end
    return result;
  endfunction

  // Saturating score + delta. The delta is short, so the bits above the
  // low part only step by one: they are formed kept, incremented and
  // decremented beside the low part's add and picked by that add's carry.
  // Overflow can only come from a step at the limit, which is known early.
  function automatic score_t add_saturate(score_t score, delta_t delta);
    logic        [SCORE_LOW_W:0] low;
    score_high_t                 high;
    score_high_t                 high_up;
    score_high_t                 high_down;
    score_high_t                 high_max;
    score_high_t                 high_min;
    score_high_t                 ones;
    score_high_t                 zeros;
    logic                        delta_negative;
    logic                        step_up;
    logic                        step_down;
    delta_negative = delta[DELTA_W-1];
    low            = {1'b0, score[SCORE_LOW_W-1:0]} + {1'b0, SCORE_LOW_W'(delta)};
    step_up        = !delta_negative && low[SCORE_LOW_W];
    step_down      = delta_negative && !low[SCORE_LOW_W];
    high           = score[SCORE_W-1:SCORE_LOW_W];
    high_max       = SCORE_MAX[SCORE_W-1:SCORE_LOW_W];
    high_min       = SCORE_MIN[SCORE_W-1:SCORE_LOW_W];
    ones           = prefix_and(high);
    zeros          = prefix_and(~high);
    high_up[0]     = !high[0];
    high_down[0]   = !high[0];
    for (int unsigned i = 1; i < SCORE_HIGH_W; i++) begin
      high_up[i]   = high[i] ^ ones[i-1];
      high_down[i] = high[i] ^ zeros[i-1];
    end
    if (step_up) begin
      high = high_up;
    end else if (step_down) begin
      high = high_down;
    end
    if (step_up && (score[SCORE_W-1:SCORE_LOW_W] == high_max)) begin
      return SCORE_MAX;
    end
    if (step_down && (score[SCORE_W-1:SCORE_LOW_W] == high_min)) begin
      return SCORE_MIN;
    end
    return {high, low[SCORE_LOW_W-1:0]};
  endfunction

  // Sign of score + delta + threshold. A score too far from zero for the
  // threshold and delta to reach across settles the sign alone, so the
  // sum is formed only over the bits that can matter.
  function automatic logic test_negative(score_t score, test_t delta, thr_t threshold);
    logic near;
    near = (score[SCORE_W-1:NEAR_W-1] == '0) || (score[SCORE_W-1:NEAR_W-1] == '1);
    if (!near) begin
      return score[SCORE_W-1];
    end
    return sum_negative(test_t'($signed(score[NEAR_W-1:0])), delta, test_t'(threshold));
  endfunction

  // Pairs in the order (0,1), (0,2), (0,3), (1,2), (1,3), (2,3)
  typedef hs_policy_t [PAIR_SLOTS-1:0] pair_table_t;

  function automatic pair_table_t pair_table(logic second);
    pair_table_t table_out;
    int unsigned k;
    table_out = '0;
    k         = 0;
    for (int unsigned a = 0; a < NUM_POLICIES; a++) begin
      for (int unsigned b = a + 1; b < NUM_POLICIES; b++) begin
        table_out[k] = hs_policy_t'(second ? b : a);
        k++;
      end
    end
    return table_out;
  endfunction

  localparam pair_table_t PAIR_LOW = pair_table(1'b0);
  localparam pair_table_t PAIR_HIGH = pair_table(1'b1);

  // Policy with the most leader sets; a tie keeps the current one and is
  // otherwise won by the lowest number
  function automatic hs_policy_t most_leaders(count_t [NUM_POLICIES-1:0] counts,
                                              hs_policy_t current);
    hs_policy_t best;
    count_t     best_count;
    best       = current;
    best_count = counts[0];
    for (int unsigned p = 1; p < NUM_POLICIES; p++) begin
      if (current == hs_policy_t'(p)) begin
        best_count = counts[p];
      end
    end
    for (int unsigned p = 0; p < NUM_POLICIES; p++) begin
      if (counts[p] > best_count) begin
        best       = hs_policy_t'(p);
        best_count = counts[p];
      end
    end
    return best;
  endfunction

  // Leader placement walk
  walk_state_e                    walk_state_d;
  walk_state_e                    walk_state_q;
  hs_policy_t                     walk_policy_d;
  hs_policy_t                     walk_policy_q;
  row_t                           walk_row_d;
  row_t                           walk_row_q;
  count_t                         placed_d;
  count_t                         placed_q;
  count_t      [NUM_POLICIES-1:0] leader_count_d;
  count_t      [NUM_POLICIES-1:0] leader_count_q;
  count_t      [NUM_POLICIES-1:0] leader_end_d;
  count_t      [NUM_POLICIES-1:0] leader_end_q;
  logic                           walk_end;

  count_t                         reset_count;
  count_t                         wanted;
  count_t                         room;
  count_t                         taken;
  logic        [  LEADER_CNT_W:0] end_sum;
  count_t                         placed_next;
  logic                           last_policy;

  // Leader registers of the walk, taken at its first step. A drain's copy
  // may land while the walk runs, and later steps must not see it.
  count_t      [NUM_POLICIES-1:0] walk_reset_q;
  count_t                         walk_min_q;
  count_t                         walk_min;
  logic                           walk_first;

  assign walk_first = (walk_state_q == WALK_COUNT) && (walk_policy_q == '0);
  assign walk_min   = walk_first ? cfg_i.leader_min : walk_min_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_reset_q <= '0;
      walk_min_q   <= '0;
    end else if (walk_first) begin
      walk_reset_q <= cfg_i.leader_reset;
      walk_min_q   <= cfg_i.leader_min;
    end
  end

  always_comb begin
    reset_count = cfg_i.leader_reset[0];
    for (int unsigned p = 1; p < NUM_POLICIES; p++) begin
      if (walk_policy_q == hs_policy_t'(p)) begin
        reset_count = walk_reset_q[p];
      end
    end
  end

  assign wanted = (reset_count < walk_min) ? walk_min : reset_count;
  assign room = count_t'(NUM_SETS) - placed_q;
  assign taken = (wanted < room) ? wanted : room;
  assign last_policy = walk_policy_q == hs_policy_t'(NUM_POLICIES - 1);

  // The new end is the sum clamped to the sets, which equals placed_q + taken
  // without waiting for the subtract and compare of taken.
  assign end_sum = {1'b0, placed_q} + {1'b0, wanted};
  assign placed_next = (end_sum > (LEADER_CNT_W + 1)'(NUM_SETS)) ? count_t'(NUM_SETS) :
      count_t'(end_sum);

  assign walk_end = (walk_state_q == WALK_MAP) && (walk_row_q == row_t'(BANK_SETS - 1));

  hs_owner_t [NUM_TAG_BANKS-1:0] walk_owner;

  always_comb begin
    for (int unsigned b = 0; b < NUM_TAG_BANKS; b++) begin
      hs_set_t set;
      count_t  leader_number;
      set           = {walk_row_q, 1'(b)};
      leader_number = count_t'(bit_reverse(set));
      walk_owner[b] = '0;
      for (int p = NUM_POLICIES - 1; p >= 0; p--) begin
        if (leader_number < leader_end_q[p]) begin
          walk_owner[b].leader = 1'b1;
          walk_owner[b].owner  = hs_policy_t'(p);
        end
      end
    end
  end

  // Owner of each committing operation, read at its lookup. The pipeline
  // never stalls after issue, so the read data is carried three cycles.
  logic      [NUM_TAG_BANKS-1:0] check_valid_q;
  hs_owner_t [NUM_TAG_BANKS-1:0] decide_owner_q;
  hs_owner_t [NUM_TAG_BANKS-1:0] commit_owner_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q  <= '0;
      decide_owner_q <= '0;
      commit_owner_q <= '0;
    end else begin
      check_valid_q <= rd_valid_i;
      for (int unsigned b = 0; b < NUM_TAG_BANKS; b++) begin
        decide_owner_q[b] <= check_valid_q[b] ? owner_o[b] : '0;
      end
      commit_owner_q <= decide_owner_q;
    end
  end

  // Commit positions in this cycle, bank 0 first
  cycle_count_t                     commits;
  cycle_count_t [NUM_TAG_BANKS-1:0] position;

  assign commits     = cycle_count_t'(commit_valid_i[0]) + cycle_count_t'(commit_valid_i[1]);
  assign position[0] = '0;
  assign position[1] = cycle_count_t'(commit_valid_i[0]);

  // Pending steal and its execution
  logic                           pending_d;
  logic                           pending_q;
  hs_policy_t                     loser_d;
  hs_policy_t                     loser_q;
  hs_policy_t                     winner_d;
  hs_policy_t                     winner_q;
  wait_t                          remain_d;
  wait_t                          remain_q;
  logic                           clear;

  logic       [NUM_TAG_BANKS-1:0] exec_hit;
  logic                           exec_any;
  logic                           exec_bank;
  logic                           exec_move;
  count_t     [ NUM_POLICIES-1:0] count_exec;

  assign clear = reseed_i || score_clear_i;

  // Error completions of a failed fill never score and never execute a steal
  logic [NUM_TAG_BANKS-1:0] fill_failed;

  always_comb begin
    for (int unsigned b = 0; b < NUM_TAG_BANKS; b++) begin
      fill_failed[b] = commit_i[b].from_fill && !commit_i[b].predicted;
      exec_hit[b] = pending_q && commit_valid_i[b] && (commit_i[b].op != OP_FILL_INVAL)
          && !fill_failed[b] && commit_owner_q[b].leader && (commit_owner_q[b].owner == loser_q)
          && (32'(remain_q) <= 32'(position[b]));
    end
  end

  assign exec_any  = |exec_hit;
  assign exec_bank = !exec_hit[0];

  always_comb begin
    count_t loser_count;
    loser_count = leader_count_q[0];
    for (int unsigned p = 1; p < NUM_POLICIES; p++) begin
      if (loser_q == hs_policy_t'(p)) begin
        loser_count = leader_count_q[p];
      end
    end
    exec_move = exec_any && (loser_count > cfg_i.leader_min);
    for (int unsigned p = 0; p < NUM_POLICIES; p++) begin
      count_exec[p] = leader_count_q[p];
      if (exec_move && (winner_q == hs_policy_t'(p))) begin
        count_exec[p] = leader_count_q[p] + count_t'(1);
      end
      if (exec_move && (loser_q == hs_policy_t'(p))) begin
        count_exec[p] = leader_count_q[p] - count_t'(1);
      end
    end
  end

  // Map write of an executed steal, one cycle after its commit. The next
  // operation on that set looks it up two cycles after the commit at the
  // earliest, because of the same-set hold.
  logic       [NUM_TAG_BANKS-1:0] steal_we_q;
  row_t                           steal_row_q;
  hs_policy_t                     steal_owner_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      steal_we_q    <= '0;
      steal_row_q   <= '0;
      steal_owner_q <= '0;
    end else begin
      steal_we_q <= '0;
      if (exec_move) begin
        steal_we_q[exec_bank] <= 1'b1;
        steal_row_q           <= commit_i[exec_bank].set[SET_W-1:1];
        steal_owner_q         <= winner_q;
      end
    end
  end

  // Score capture at commit. A steal executed at this commit or an earlier
  // one in the cycle counts before the scores, so the deltas and the
  // scheduling conditions see its counts.
  logic       [NUM_TAG_BANKS-1:0] score_hit;
  logic                           score_bank;
  hs_policy_t                     score_policy;
  count_t     [ NUM_POLICIES-1:0] score_counts;
  logic                           score_exec_before;

  always_comb begin
    for (int unsigned b = 0; b < NUM_TAG_BANKS; b++) begin
      score_hit[b] = commit_valid_i[b] && commit_owner_q[b].leader && !fill_failed[b]
          && ((commit_i[b].op == OP_READ) || (commit_i[b].op == OP_ATOMIC))
          && (commit_i[b].outcome != OUT_HIT);
    end
  end

  assign score_bank        = score_hit[1];
  assign score_policy      = commit_owner_q[score_bank].owner;
  assign score_exec_before = exec_any && (!exec_bank || score_bank);
  assign score_counts      = (score_exec_before && exec_move) ? count_exec : leader_count_q;

  logic                            capture_valid_d;
  logic                            capture_valid_q;
  delta_t       [  PAIR_SLOTS-1:0] capture_delta_d;
  delta_t       [  PAIR_SLOTS-1:0] capture_delta_q;
  test_t        [  PAIR_SLOTS-1:0] capture_test_q;
  logic         [  PAIR_SLOTS-1:0] capture_involved_d;
  logic         [  PAIR_SLOTS-1:0] capture_involved_q;
  logic                            capture_blocked_d;
  logic                            capture_blocked_q;
  logic         [NUM_POLICIES-1:0] capture_above_min_d;
  logic         [NUM_POLICIES-1:0] capture_above_min_q;
  cycle_count_t                    capture_after_d;
  cycle_count_t                    capture_after_q;

  always_comb begin
    capture_valid_d   = |score_hit && !clear;
    capture_blocked_d = pending_q && !score_exec_before;
    capture_after_d   = cycle_count_t'(!score_bank && commit_valid_i[1]);
    for (int unsigned k = 0; k < PAIR_SLOTS; k++) begin
      capture_delta_d[k]    = '0;
      capture_involved_d[k] = 1'b0;
      if (k < NUM_PAIRS) begin
        if (score_policy == PAIR_LOW[k]) begin
          capture_delta_d[k]    = delta_t'({1'b0, score_counts[PAIR_HIGH[k]]});
          capture_involved_d[k] = 1'b1;
        end else if (score_policy == PAIR_HIGH[k]) begin
          capture_delta_d[k]    = -delta_t'({1'b0, score_counts[PAIR_LOW[k]]});
          capture_involved_d[k] = 1'b1;
        end
      end
    end
    for (int unsigned p = 0; p < NUM_POLICIES; p++) begin
      capture_above_min_d[p] = score_counts[p] > cfg_i.leader_min;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_valid_q     <= 1'b0;
      capture_delta_q     <= '0;
      capture_test_q      <= '0;
      capture_involved_q  <= '0;
      capture_blocked_q   <= 1'b0;
      capture_above_min_q <= '0;
      capture_after_q     <= '0;
    end else begin
      capture_valid_q <= capture_valid_d;
      if (capture_valid_d) begin
        capture_delta_q     <= capture_delta_d;
        capture_involved_q  <= capture_involved_d;
        capture_blocked_q   <= capture_blocked_d;
        capture_above_min_q <= capture_above_min_d;
        capture_after_q     <= capture_after_d;

        // Deltas at the threshold tests' width
        for (int unsigned k = 0; k < PAIR_SLOTS; k++) begin
          capture_test_q[k] <= test_t'(capture_delta_d[k]);
        end
      end
    end
  end

  // Threshold, registered. It changes only at a drain copy, after the last
  // score of the old epoch has been added.
  thr_t threshold_neg_q;
  thr_t threshold_less_q;
  logic threshold_on_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      threshold_neg_q  <= '0;
      threshold_less_q <= '0;
      threshold_on_q   <= 1'b0;
    end else begin
      threshold_neg_q  <= -thr_t'({1'b0, cfg_i.steal_threshold});
      threshold_less_q <= thr_t'({1'b0, cfg_i.steal_threshold}) - thr_t'(1);
      threshold_on_q   <= cfg_i.steal_threshold != '0;
    end
  end

  // Score update, one cycle after the commit. The two threshold tests add
  // the score, the delta and the threshold in one sum each, beside the
  // saturating add. A score that crosses is stored as summed and reads as
  // zero from the next cycle on, which keeps the crossing off the score
  // register's input. The sums are formed from the stored score and from
  // zero, and the registered crossing picks one at the end.
  score_t [PAIR_SLOTS-1:0] score_d;
  score_t [PAIR_SLOTS-1:0] score_q;
  score_t [PAIR_SLOTS-1:0] score_now;
  logic   [PAIR_SLOTS-1:0] crossed;
  logic   [PAIR_SLOTS-1:0] crossed_high;
  logic   [PAIR_SLOTS-1:0] crossed_q;

  always_comb begin
    for (int unsigned k = 0; k < PAIR_SLOTS; k++) begin
      score_now[k] = crossed_q[k] ? '0 : score_q[k];
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < PAIR_SLOTS; k++) begin
      logic high_negative;
      logic low_negative;

      if (crossed_q[k]) begin
        high_negative = capture_test_q[k] < -test_t'(threshold_neg_q);
        low_negative  = capture_test_q[k] < -test_t'(threshold_less_q);
      end else begin
        high_negative = test_negative(score_q[k], capture_test_q[k], threshold_neg_q);
        low_negative  = test_negative(score_q[k], capture_test_q[k], threshold_less_q);
      end

      crossed_high[k] = !high_negative;
      crossed[k] = capture_valid_q && capture_involved_q[k] && threshold_on_q
          && (!high_negative || low_negative);

      score_d[k] = score_now[k];
      if (clear) begin
        score_d[k] = '0;
      end else if (capture_valid_q && capture_involved_q[k]) begin
        score_d[k] = crossed_q[k] ? score_t'(capture_delta_q[k]) :
            add_saturate(score_q[k], capture_delta_q[k]);
      end
    end
  end

  // Crossings are registered before the steal is scheduled, to keep the
  // threshold adders off the pending-steal logic
  logic         [  PAIR_SLOTS-1:0] crossed_high_q;
  logic                            crossed_blocked_q;
  logic         [NUM_POLICIES-1:0] crossed_above_min_q;
  cycle_count_t                    crossed_after_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crossed_q           <= '0;
      crossed_high_q      <= '0;
      crossed_blocked_q   <= 1'b0;
      crossed_above_min_q <= '0;
      crossed_after_q     <= '0;
    end else begin
      crossed_q           <= clear ? '0 : crossed;
      crossed_high_q      <= crossed_high;
      crossed_blocked_q   <= capture_blocked_q;
      crossed_above_min_q <= capture_above_min_q;
      crossed_after_q     <= capture_after_q + commits;
    end
  end

  // First crossing pair in pair order
  logic       schedule;
  hs_policy_t cross_loser;
  hs_policy_t cross_winner;
  logic       loser_above_min;

  always_comb begin
    cross_loser  = '0;
    cross_winner = '0;
    for (int k = NUM_PAIRS - 1; k >= 0; k--) begin
      if (crossed_q[k]) begin
        cross_loser  = crossed_high_q[k] ? PAIR_LOW[k] : PAIR_HIGH[k];
        cross_winner = crossed_high_q[k] ? PAIR_HIGH[k] : PAIR_LOW[k];
      end
    end
    loser_above_min = crossed_above_min_q[0];
    for (int unsigned p = 1; p < NUM_POLICIES; p++) begin
      if (cross_loser == hs_policy_t'(p)) begin
        loser_above_min = crossed_above_min_q[p];
      end
    end
  end

  // A steal pending now was scheduled by an earlier commit and is still
  // pending, so it blocks this one as well
  assign schedule = (|crossed_q) && !clear && !crossed_blocked_q && !pending_q && loser_above_min;

  // Pending steal. A new one is counted from its scoring commit, of which
  // crossed_after_q and this cycle's commits have already passed.
  always_comb begin
    pending_d = pending_q;
    loser_d   = loser_q;
    winner_d  = winner_q;
    remain_d  = (32'(remain_q) > 32'(commits)) ? remain_q - wait_t'(commits) : '0;
    if (clear || exec_any) begin
      pending_d = 1'b0;
    end else if (schedule) begin
      pending_d = 1'b1;
      loser_d   = cross_loser;
      winner_d  = cross_winner;
      remain_d  = wait_t'(TRAIN_DELAY_K - 1) - wait_t'(crossed_after_q) - wait_t'(commits);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      score_q   <= '0;
      pending_q <= 1'b0;
      loser_q   <= '0;
      winner_q  <= '0;
      remain_q  <= '0;
    end else begin
      score_q   <= score_d;
      pending_q <= pending_d;
      loser_q   <= loser_d;
      winner_q  <= winner_d;
      remain_q  <= remain_d;
    end
  end

  // Dominant policy. A change waits until K commits have followed the one
  // that caused it; the new value is worked out in the cycle after that
  // commit, which is long before it is used. Steals execute at least K
  // commits apart, so one change at a time is enough.
  hs_policy_t dominant_now_d;
  hs_policy_t dominant_now_q;
  hs_policy_t dominant_next_d;
  hs_policy_t dominant_next_q;
  wait_t      dominant_wait_d;
  wait_t      dominant_wait_q;
  logic       dominant_update_q;
  hs_policy_t walk_dominant;

  assign walk_dominant = most_leaders(leader_count_q, dominant_next_q);

  always_comb begin
    dominant_now_d = (32'(dominant_wait_q) <= 32'(commits)) ? dominant_next_q : dominant_now_q;
    dominant_next_d = dominant_next_q;
    dominant_wait_d = (32'(dominant_wait_q) > 32'(commits))
        ? dominant_wait_q - wait_t'(commits) : '0;
    if (dominant_update_q) begin
      dominant_next_d = walk_dominant;
    end
    if (exec_move) begin
      dominant_wait_d = wait_t'(TRAIN_DELAY_K) + wait_t'(position[exec_bank]) - wait_t'(commits);
    end
    if (walk_end) begin
      dominant_now_d  = walk_dominant;
      dominant_next_d = walk_dominant;
      dominant_wait_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dominant_now_q    <= '0;
      dominant_next_q   <= '0;
      dominant_wait_q   <= '0;
      dominant_update_q <= 1'b0;
    end else begin
      dominant_now_q    <= dominant_now_d;
      dominant_next_q   <= dominant_next_d;
      dominant_wait_q   <= dominant_wait_d;
      dominant_update_q <= exec_move;
    end
  end

  // The commits of this cycle come from the last pipeline stage and reach
  // decide in the same cycle, so the wait is compared for each count
  // beforehand and the commit valids only pick the result.
  always_comb begin
    for (int unsigned i = 0; i < DOMINANT_AHEAD; i++) begin
      logic [NUM_TAG_BANKS:0] due;
      logic                   switched;
      for (int unsigned c = 0; c <= NUM_TAG_BANKS; c++) begin
        due[c] = 32'(dominant_wait_q) <= c + i;
      end
      if (commit_valid_i[0] && commit_valid_i[1]) begin
        switched = due[2];
      end else if (commit_valid_i[0] || commit_valid_i[1]) begin
        switched = due[1];
      end else begin
        switched = due[0];
      end
      dominant_o[i] = switched ? dominant_next_q : dominant_now_q;
    end
  end

  // Walk state and leader counts
  always_comb begin
    walk_state_d   = walk_state_q;
    walk_policy_d  = walk_policy_q;
    walk_row_d     = walk_row_q;
    placed_d       = placed_q;
    leader_count_d = exec_move ? count_exec : leader_count_q;
    leader_end_d   = leader_end_q;

    unique case (walk_state_q)
      WALK_COUNT: begin
        for (int unsigned p = 0; p < NUM_POLICIES; p++) begin
          if (walk_policy_q == hs_policy_t'(p)) begin
            leader_count_d[p] = taken;
            leader_end_d[p]   = placed_next;
          end
        end
        placed_d      = placed_next;
        walk_policy_d = walk_policy_q + hs_policy_t'(1);
        if (last_policy) begin
          walk_state_d  = WALK_MAP;
          walk_policy_d = '0;
        end
      end

      WALK_MAP: begin
        walk_row_d = walk_row_q + row_t'(1);
        if (walk_end) begin
          walk_state_d = WALK_DONE;
          walk_row_d   = '0;
        end
      end

      WALK_DONE: begin
      end

      default: begin
        walk_state_d = WALK_COUNT;
      end
    endcase

    // A re-seed copied while a walk runs starts it again, so that the walk
    // places the counts of that copy rather than dropping the re-seed
    if (reseed_i) begin
      walk_state_d  = WALK_COUNT;
      walk_policy_d = '0;
      walk_row_d    = '0;
      placed_d      = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_state_q   <= WALK_COUNT;
      walk_policy_q  <= '0;
      walk_row_q     <= '0;
      placed_q       <= '0;
      leader_count_q <= '0;
      leader_end_q   <= '0;
    end else begin
      walk_state_q   <= walk_state_d;
      walk_policy_q  <= walk_policy_d;
      walk_row_q     <= walk_row_d;
      placed_q       <= placed_d;
      leader_count_q <= leader_count_d;
      leader_end_q   <= leader_end_d;
    end
  end

  // The re-seed request itself drops init_done, so no operation issues in
  // the cycle before the walk starts.
  assign init_done_o = (walk_state_q == WALK_DONE) && !reseed_i;

  // Ownership map, one half per tag bank
  for (genvar b = 0; b < NUM_TAG_BANKS; b++) begin : gen_bank
    logic      map_we;
    row_t      map_row;
    hs_owner_t map_data;
    hs_owner_t steal_entry;

    assign steal_entry.leader = 1'b1;
    assign steal_entry.owner  = steal_owner_q;
    assign map_we             = (walk_state_q == WALK_MAP) || steal_we_q[b];
    assign map_row            = (walk_state_q == WALK_MAP) ? walk_row_q : steal_row_q;
    assign map_data           = (walk_state_q == WALK_MAP) ? walk_owner[b] : steal_entry;

    hs_ram_1r1w #(
        .DEPTH(BANK_SETS),
        .WIDTH(OWNER_W)
    ) u_map (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .re_i   (rd_valid_i[b]),
        .raddr_i(rd_set_i[b][SET_W-1:1]),
        .rdata_o(owner_o[b]),
        .we_i   (map_we),
        .waddr_i(map_row),
        .wdata_i(map_data)
    );

    `HS_ASSERT(read_in_own_bank, rd_valid_i[b] |-> (rd_set_i[b][0] == 1'(b)))
    `HS_ASSERT(owner_known, $past(rd_valid_i[b]) && $past(init_done_o) |-> !$isunknown(owner_o[b]))
    `HS_ASSERT(owner_in_range,
               $past(
                   rd_valid_i[b]
               ) && $past(
                   init_done_o
               ) && owner_o[b].leader |-> (32'(owner_o[b].owner) < NUM_POLICIES))
    `HS_ASSERT(steal_not_in_walk, steal_we_q[b] |-> (walk_state_q == WALK_DONE))
    `HS_ASSERT(commit_policy_is_owner,
               commit_valid_i[b] && commit_owner_q[b].leader
               |-> (commit_i[b].policy == commit_owner_q[b].owner))
  end

  // The owner carried to commit belongs to the committing operation
`ifndef HS_NO_ASSERT
  logic    [NUM_TAG_BANKS-1:0] decide_valid_q;
  logic    [NUM_TAG_BANKS-1:0] commit_valid_q;
  hs_set_t [NUM_TAG_BANKS-1:0] check_set_q;
  hs_set_t [NUM_TAG_BANKS-1:0] decide_set_q;
  hs_set_t [NUM_TAG_BANKS-1:0] commit_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decide_valid_q <= '0;
      commit_valid_q <= '0;
      check_set_q    <= '0;
      decide_set_q   <= '0;
      commit_set_q   <= '0;
    end else begin
      decide_valid_q <= check_valid_q;
      commit_valid_q <= decide_valid_q;
      check_set_q    <= rd_set_i;
      decide_set_q   <= check_set_q;
      commit_set_q   <= decide_set_q;
    end
  end

  for (genvar b = 0; b < NUM_TAG_BANKS; b++) begin : gen_carry_check
    `HS_ASSERT(commit_follows_lookup, commit_valid_i[b] |-> commit_valid_q[b])
    `HS_ASSERT(commit_set_follows_lookup,
               commit_valid_i[b] |-> (commit_i[b].set == commit_set_q[b]))
  end
`endif

  // Only the leader fields and the threshold of the configuration are read
  logic unused_inputs;

  assign unused_inputs = ^{cfg_i, commit_i, rd_set_i};

  // Invariants
  count_t leader_total;

  always_comb begin
    leader_total = '0;
    for (int unsigned p = 0; p < NUM_POLICIES; p++) begin
      leader_total = leader_total + leader_count_q[p];
    end
  end

  `HS_ASSERT(init_done_holds, init_done_o |=> init_done_o || reseed_i)
  `HS_ASSERT(leaders_fit, placed_q <= count_t'(NUM_SETS))
  `HS_ASSERT(placed_next_matches, placed_next == placed_q + taken)
  `HS_ASSERT(leader_total_matches, init_done_o |-> (leader_total == placed_q))
  `HS_ASSERT(leader_total_fixed, init_done_o |=> $stable(leader_total) || $past(reseed_i))
  `HS_ASSERT(dominant_in_range, 32'(dominant_o[0]) < NUM_POLICIES)
  `HS_ASSERT(
      dominant_by_count,
      dominant_o[0] == ((32'(dominant_wait_q) <= 32'(commits)) ? dominant_next_q : dominant_now_q))
  `HS_ASSERT(one_score_per_cycle, $onehot0(score_hit))
  `HS_ASSERT(no_steal_before_walk, !init_done_o |-> !exec_any)
  `HS_ASSERT(steal_keeps_minimum, exec_move |-> (count_exec[loser_q] >= cfg_i.leader_min))
  `HS_ASSERT(pending_pair_differs, pending_q |-> (loser_q != winner_q))
  `HS_ASSERT(one_dominant_change, exec_move |-> (32'(dominant_wait_q) <= 32'(commits)))
  `HS_ASSERT(reseed_when_idle,
             reseed_i |-> (commit_valid_i == '0) && !capture_valid_q && (crossed_q == '0))
  `HS_ASSERT_KNOWN(walk_state_known, walk_state_q)
  `HS_ASSERT_KNOWN(pending_known, pending_q)

  `HS_ASSERT_INIT(banks_by_set_bit, NUM_TAG_BANKS == 2)
  `HS_ASSERT_INIT(counts_hold_sets, NUM_SETS < (1 << LEADER_CNT_W))
  `HS_ASSERT_INIT(wait_holds_delay, TRAIN_DELAY_K + 2 < (1 << WAIT_W))
  `HS_ASSERT_INIT(delta_in_low_part, DELTA_W <= SCORE_LOW_W)
  `HS_ASSERT_INIT(test_chunks_even, TEST_W % TEST_CHUNKS == 0)
  `HS_ASSERT_INIT(near_range_fits, NEAR_W > STEAL_THR_W + 1 && NEAR_W > DELTA_W + 1)
  `HS_ASSERT_INIT(delay_covers_pipeline, TRAIN_DELAY_K > 3 * NUM_TAG_BANKS)

endmodule
