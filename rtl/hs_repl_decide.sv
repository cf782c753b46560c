// Victim choice, bypass and recency placement for one set
//
// The decide stage picks the way a miss replaces and the position the accessed
// or inserted line takes in the set's recency order (0 is the most protected,
// POS_MAX is evicted first). The victim search needs only the state row, so two
// priority trees over positions (dead candidates and all candidates) run beside
// the prediction add. Every policy's thresholds are compared at once and the
// set's policy picks the results. A hit is placed by the y_out that a hit has
// and a miss by the one that a miss has, which the finishing add forms apart
// so that neither waits for the other's bits. The row itself is rewritten a
// cycle later by hs_repl_update, from the accessed way, its old and new
// positions and its new reuse and lastmiss bits.

module hs_repl_decide
  import hs_pkg::*;
(
    input  hs_cfg_t                         cfg_i,
    input  hs_repl_row_t                    row_i,
    input  hs_way_mask_t                    valid_i,
    input  hs_way_mask_t                    cand_i,
    input  logic                            hit_i,
    input  hs_way_t                         hit_way_i,
    input  logic                            predicted_i,
    input  hs_policy_t                      policy_i,
    input  hs_yout_t     [NUM_POLICIES-1:0] yout_i,
    input  hs_yout_t     [NUM_POLICIES-1:0] hit_yout_i,
    input  hs_yout_t     [NUM_POLICIES-1:0] miss_yout_i,
    output logic                            bypass_o,
    output logic                            victim_valid_o,
    output hs_way_t                         victim_way_o,
    output hs_pos_t                         new_pos_o,
    output logic                            update_o,
    output hs_way_t                         access_way_o,
    output hs_pos_t                         access_pos_o,
    output logic         [NUM_POLICIES-1:0] reuse_o,
    output logic                            lastmiss_o
);

  `include "hs_assert.svh"

  localparam int unsigned TREE_NODES = 2 * NUM_WAYS;
  localparam int unsigned TAU_W = 5;

  typedef logic [NUM_WAYS-1:0][NUM_WAYS-1:0] pos_map_t;

  typedef struct packed {
    logic    found;
    hs_pos_t pos;
    hs_way_t way;
  } pick_t;

  // Lowest way of a mask, as a balanced tree
  function automatic logic [WAY_W:0] lowest_way(hs_way_mask_t mask);
    logic    [TREE_NODES-1:1] found;
    hs_way_t [TREE_NODES-1:1] way;
    for (int unsigned w = 0; w < NUM_WAYS; w++) begin
      found[NUM_WAYS+w] = mask[w];
      way[NUM_WAYS+w]   = hs_way_t'(w);
    end
    for (int unsigned n = NUM_WAYS - 1; n >= 1; n--) begin
      found[n] = found[2*n] | found[2*n+1];
      way[n]   = found[2*n] ? way[2*n] : way[2*n+1];
    end
    return {found[1], way[1]};
  endfunction

  // Highest position holding an eligible way. Leaf k is position k, and the
  // right child of a node covers the higher positions.
  function automatic pick_t highest_pos(pos_map_t at_pos, hs_way_mask_t eligible);
    pick_t [TREE_NODES-1:1] node;
    logic  [       WAY_W:0] leaf;
    for (int unsigned k = 0; k < NUM_WAYS; k++) begin
      leaf                   = lowest_way(at_pos[k] & eligible);
      node[NUM_WAYS+k].found = leaf[WAY_W];
      node[NUM_WAYS+k].pos   = hs_pos_t'(k);
      node[NUM_WAYS+k].way   = leaf[WAY_W-1:0];
    end
    for (int unsigned n = NUM_WAYS - 1; n >= 1; n--) begin
      node[n] = node[2*n+1].found ? node[2*n+1] : node[2*n];
    end
    return node[1];
  endfunction

  // Tau values past the last position act as the last position
  function automatic hs_pos_t tau_pos(logic [TAU_W-1:0] tau);
    return (tau > TAU_W'(POS_MAX)) ? hs_pos_t'(POS_MAX) : hs_pos_t'(tau);
  endfunction

  // Threshold compares of every policy
  logic [NUM_POLICIES-1:0]      bypass_all;
  logic [NUM_POLICIES-1:0][3:0] pi_hit_all;
  logic [NUM_POLICIES-1:0][2:0] pi_ins_all;
  logic [NUM_POLICIES-1:0]      revive;

  always_comb begin
    for (int unsigned p = 0; p < NUM_POLICIES; p++) begin
      bypass_all[p] = $signed(miss_yout_i[p]) > $signed(cfg_i.policy[p].t_bypass);
      for (int unsigned i = 0; i < 4; i++) begin
        pi_hit_all[p][i] = $signed(hit_yout_i[p]) >= $signed(cfg_i.policy[p].pi_hit[i]);
      end
      for (int unsigned i = 0; i < 3; i++) begin
        pi_ins_all[p][i] = $signed(miss_yout_i[p]) > $signed(cfg_i.policy[p].pi_ins[i]);
      end
      revive[p] = $signed(yout_i[p]) < $signed(cfg_i.policy[p].t_revive);
    end
  end

  // Set's policy
  logic                          over_bypass;
  logic         [3:0]            at_pi_hit;
  logic         [2:0]            over_pi_ins;
  hs_way_mask_t                  reuse;
  logic         [2:0][TAU_W-1:0] tau_hit;
  logic         [2:0][TAU_W-1:0] tau_ins;

  always_comb begin
    over_bypass = bypass_all[0];
    at_pi_hit   = pi_hit_all[0];
    over_pi_ins = pi_ins_all[0];
    tau_hit     = cfg_i.policy[0].tau_hit;
    tau_ins     = cfg_i.policy[0].tau_ins;
    for (int unsigned w = 0; w < NUM_WAYS; w++) begin
      reuse[w] = row_i[w].reuse[0];
    end
    for (int unsigned p = 1; p < NUM_POLICIES; p++) begin
      if (policy_i == hs_policy_t'(p)) begin
        over_bypass = bypass_all[p];
        at_pi_hit   = pi_hit_all[p];
        over_pi_ins = pi_ins_all[p];
        tau_hit     = cfg_i.policy[p].tau_hit;
        tau_ins     = cfg_i.policy[p].tau_ins;
        for (int unsigned w = 0; w < NUM_WAYS; w++) begin
          reuse[w] = row_i[w].reuse[p];
        end
      end
    end
  end

  // Victim search
  pos_map_t     at_pos;
  hs_way_mask_t dead;
  pick_t        dead_pick;
  pick_t        any_pick;
  pick_t        victim;

  always_comb begin
    for (int unsigned k = 0; k < NUM_WAYS; k++) begin
      for (int unsigned w = 0; w < NUM_WAYS; w++) begin
        at_pos[k][w] = (row_i[w].pos == hs_pos_t'(k));
      end
    end
  end

  assign dead      = ~valid_i | ~reuse;
  assign dead_pick = highest_pos(at_pos, cand_i & dead);
  assign any_pick  = highest_pos(at_pos, cand_i);
  assign victim    = (dead_pick.found && !cfg_i.force_lru) ? dead_pick : any_pick;

  // Outcome
  logic    miss;
  logic    alloc;
  logic    promote;
  logic    update;
  hs_way_t access_way;
  hs_pos_t access_pos;
  hs_pos_t hit_target;
  hs_pos_t insert_target;
  hs_pos_t target;

  assign miss           = !hit_i;
  assign bypass_o       = predicted_i && miss && !cfg_i.force_lru && over_bypass;
  assign alloc          = miss && !bypass_o && victim.found;
  assign promote        = hit_i && predicted_i;
  assign update         = promote || alloc;
  assign victim_valid_o = alloc;
  assign victim_way_o   = victim.way;
  assign access_way     = hit_i ? hit_way_i : victim.way;
  assign access_pos     = hit_i ? row_i[hit_way_i].pos : victim.pos;

  always_comb begin
    if (cfg_i.force_lru) begin
      hit_target = '0;
    end else if (at_pi_hit[0]) begin
      hit_target = access_pos;
    end else if (at_pi_hit[1]) begin
      hit_target = tau_pos(tau_hit[0]);
    end else if (at_pi_hit[2]) begin
      hit_target = tau_pos(tau_hit[1]);
    end else if (at_pi_hit[3]) begin
      hit_target = tau_pos(tau_hit[2]);
    end else begin
      hit_target = '0;
    end
  end

  always_comb begin
    if (cfg_i.force_lru) begin
      insert_target = '0;
    end else if (over_pi_ins[0]) begin
      insert_target = tau_pos(tau_ins[0]);
    end else if (over_pi_ins[1]) begin
      insert_target = tau_pos(tau_ins[1]);
    end else if (over_pi_ins[2]) begin
      insert_target = tau_pos(tau_ins[2]);
    end else begin
      insert_target = '0;
    end
  end

  // Writes are not predicted: a write hit stays put and a write allocation
  // keeps the victim's position.
  always_comb begin
    if (!predicted_i) begin
      target = access_pos;
    end else if (hit_i) begin
      target = hit_target;
    end else begin
      target = insert_target;
    end
  end

  assign new_pos_o    = (hit_i || alloc) ? target : '0;

  // Row update, applied by hs_repl_update
  assign update_o     = update;
  assign access_way_o = access_way;
  assign access_pos_o = access_pos;
  assign reuse_o      = predicted_i ? revive : '0;
  assign lastmiss_o   = alloc;

  // Predictor, partition and leader fields belong to other units
  logic unused_cfg;

  assign unused_cfg = ^cfg_i;

  `HS_ASSERT_INIT(ways_power_of_two, (NUM_WAYS >= 2) && ((NUM_WAYS & (NUM_WAYS - 1)) == 0))
  `HS_ASSERT_INIT(positions_fit, NUM_WAYS <= (1 << POS_W))

endmodule
