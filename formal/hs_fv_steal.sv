// Proof harness for the leader walk, set stealing and re-seeds of hs_steal_ctrl
//
// Lookups and commits follow the tag pipeline's contract: a commit comes
// exactly three cycles after its owner read, with the same set, and a set is
// not read again until two cycles after its commit. The leader registers and
// the threshold change only at a drain's copy, which needs an empty pipeline,
// and the re-seed and score clear come in the cycle after it. The helper
// invariants at the end make the properties inductive.

module hs_fv_steal
  import hs_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input hs_cfg_t                        cfg_i,
    input logic                           copy_i,
    input logic                           reseed_i,
    input logic                           score_clear_i,
    input logic       [NUM_TAG_BANKS-1:0] rd_valid_i,
    input hs_set_t    [NUM_TAG_BANKS-1:0] rd_set_i,
    input hs_commit_t [NUM_TAG_BANKS-1:0] commit_i
);

  typedef logic [LEADER_CNT_W-1:0] count_t;
  typedef logic [LEADER_CNT_W+1:0] sum_t;
  typedef logic [BANK_SET_W-1:0] row_t;

  // Walk states of the controller
  localparam logic [1:0] WALK_COUNT = 2'd0;
  localparam logic [1:0] WALK_MAP = 2'd1;
  localparam logic [1:0] WALK_DONE = 2'd2;

  logic                            init_done;
  hs_owner_t  [ NUM_TAG_BANKS-1:0] owner;
  hs_policy_t [DOMINANT_AHEAD-1:0] dominant;
  logic       [ NUM_TAG_BANKS-1:0] commit_valid;
  hs_commit_t [ NUM_TAG_BANKS-1:0] commit;

  hs_steal_ctrl u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg_i),
      .reseed_i      (reseed_i),
      .score_clear_i (score_clear_i),
      .init_done_o   (init_done),
      .rd_valid_i    (rd_valid_i),
      .rd_set_i      (rd_set_i),
      .owner_o       (owner),
      .dominant_o    (dominant),
      .commit_valid_i(commit_valid),
      .commit_i      (commit)
  );

  // Reset in the first cycle
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // Tag pipeline model. Stage s holds the lookup made s + 1 cycles ago, and
  // stage 2 commits.
  localparam int unsigned LOOKUP_TO_COMMIT = 3;
  localparam int unsigned HELD = LOOKUP_TO_COMMIT + 1;

  logic    [NUM_TAG_BANKS-1:0][HELD-1:0] stage_valid_q;
  hs_set_t [NUM_TAG_BANKS-1:0][HELD-1:0] stage_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
      stage_set_q   <= '0;
    end else begin
      for (int unsigned b = 0; b < NUM_TAG_BANKS; b++) begin
        stage_valid_q[b] <= {stage_valid_q[b][HELD-2:0], rd_valid_i[b]};
        stage_set_q[b]   <= {stage_set_q[b][HELD-2:0], rd_set_i[b]};
      end
    end
  end

  always_comb begin
    commit = commit_i;
    for (int unsigned b = 0; b < NUM_TAG_BANKS; b++) begin
      commit_valid[b] = stage_valid_q[b][LOOKUP_TO_COMMIT-1];
      commit[b].set   = stage_set_q[b][LOOKUP_TO_COMMIT-1];
      commit[b].line  = {commit_i[b].line[LINE_W-1:SET_W], stage_set_q[b][LOOKUP_TO_COMMIT-1]};
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < NUM_TAG_BANKS; b++) begin
      if (rd_valid_i[b]) begin
        assume (init_done);
        assume (!copy_i);
        assume (rd_set_i[b][0] == 1'(b));
        for (int unsigned s = 0; s < HELD; s++) begin
          assume (!(stage_valid_q[b][s] && (stage_set_q[b][s] == rd_set_i[b])));
        end
      end
    end
  end

  // Configuration drain. The copy waits for an empty pipeline, the live
  // registers change in the cycle after it, and a changed minimum was
  // written, so it clears the scores.
  logic    copy_q;
  hs_cfg_t cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_q <= 1'b0;
    end else begin
      copy_q <= copy_i;
    end
  end

  always_ff @(posedge clk_i) begin
    cfg_q <= cfg_i;
  end

  always_comb begin
    if (copy_i) begin
      assume (stage_valid_q == '0);
    end
    if (reseed_i || score_clear_i) begin
      assume (copy_q);
    end
    if (!first_q && rst_ni) begin
      if (!copy_q) begin
        assume (cfg_i.leader_reset == cfg_q.leader_reset);
        assume (cfg_i.leader_min == cfg_q.leader_min);
        assume (cfg_i.steal_threshold == cfg_q.steal_threshold);
      end
      if (cfg_i.leader_min != cfg_q.leader_min) begin
        assume (score_clear_i);
      end
    end
  end

  // Map contents and live counts
  hs_owner_t [    NUM_SETS-1:0] map;
  count_t    [NUM_POLICIES-1:0] live_count;
  count_t    [NUM_POLICIES-1:0] map_count;
  count_t                       live_total;
  count_t                       map_total;

  always_comb begin
    for (int unsigned s = 0; s < NUM_SETS; s++) begin
      if (s % 2 == 0) begin
        map[s] = u_dut.gen_bank[0].u_map.g_flops.mem_q[s/2];
      end else begin
        map[s] = u_dut.gen_bank[1].u_map.g_flops.mem_q[s/2];
      end
    end
    live_count = u_dut.leader_count_q;
    live_total = '0;
    map_total  = '0;
    for (int unsigned p = 0; p < NUM_POLICIES; p++) begin
      map_count[p] = '0;
      for (int unsigned s = 0; s < NUM_SETS; s++) begin
        map_count[p] += count_t'(map[s].leader && (map[s].owner == hs_policy_t'(p)));
      end
      live_total += live_count[p];
      map_total += map_count[p];
    end
  end

  // Walk model: the leader registers at the walk's first step, counts raised
  // to the minimum and placed in policy order until the sets run out
  logic                                        walk_start;
  logic   [NUM_POLICIES-1:0][LEADER_CNT_W-1:0] walk_leaders;
  logic   [NUM_POLICIES-1:0][LEADER_CNT_W-1:0] walk_leaders_q;
  count_t                                      walk_min;
  count_t                                      walk_min_q;
  count_t [NUM_POLICIES-1:0]                   model_count;
  count_t [NUM_POLICIES-1:0]                   model_start;

  assign walk_start   = (u_dut.walk_state_q == WALK_COUNT) && (u_dut.walk_policy_q == '0);
  assign walk_leaders = walk_start ? cfg_i.leader_reset : walk_leaders_q;
  assign walk_min     = walk_start ? cfg_i.leader_min : walk_min_q;

  always_ff @(posedge clk_i) begin
    walk_leaders_q <= walk_leaders;
    walk_min_q     <= walk_min;
  end

  always_comb begin
    sum_t placed;
    placed = '0;
    for (int unsigned p = 0; p < NUM_POLICIES; p++) begin
      sum_t wanted;
      sum_t room;
      wanted = sum_t'((walk_leaders[p] < walk_min) ? walk_min : walk_leaders[p]);
      room = sum_t'(NUM_SETS) - placed;
      model_start[p] = count_t'(placed);
      model_count[p] = count_t'((wanted < room) ? wanted : room);
      placed = placed + sum_t'(model_count[p]);
    end
  end

  function automatic hs_set_t bit_reverse(hs_set_t set);
    for (int unsigned i = 0; i < SET_W; i++) begin
      bit_reverse[i] = set[SET_W-1-i];
    end
  endfunction

  function automatic hs_owner_t walk_owner(count_t [NUM_POLICIES-1:0] start,
                                           count_t [NUM_POLICIES-1:0] count, hs_set_t set);
    count_t leader_number;
    leader_number = count_t'(bit_reverse(set));
    walk_owner    = '0;
    for (int unsigned p = 0; p < NUM_POLICIES; p++) begin
      if ((leader_number >= start[p]) && (leader_number < start[p] + count[p])) begin
        walk_owner.leader = 1'b1;
        walk_owner.owner  = hs_policy_t'(p);
      end
    end
  endfunction

  // Walk bookkeeping. A walk starts at reset or at a re-seed.
  logic walking;
  logic leaders_changed;
  logic first_done;
  logic done_before_q;

  assign walking = u_dut.walk_state_q != WALK_DONE;
  assign first_done = rst_ni && init_done && !done_before_q;
  assign leaders_changed = copy_q && ((cfg_i.leader_reset != cfg_q.leader_reset)
                                      || (cfg_i.leader_min != cfg_q.leader_min));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_before_q <= 1'b0;
    end else begin
      done_before_q <= init_done;
    end
  end

  // Floor of each policy. A walk step gives its policy the minimum of that
  // moment unless the sets run out, and a lowered minimum lowers the floor.
  // The walk fits when no step ran short, and the minimum is raised when it
  // went up after the walk's start without a re-seed.
  count_t [NUM_POLICIES-1:0] floor_q;
  count_t [NUM_POLICIES-1:0] floor_now;
  logic                      walk_fits_q;
  logic                      min_raised_q;
  logic                      min_raised;
  count_t                    step_wanted;
  count_t                    step_taken;
  logic                      min_up;

  assign step_wanted = u_dut.wanted;
  assign step_taken  = u_dut.taken;
  assign min_up      = !first_q && (cfg_i.leader_min > cfg_q.leader_min);
  assign min_raised  = min_raised_q || (min_up && !walk_start);

  always_comb begin
    for (int unsigned p = 0; p < NUM_POLICIES; p++) begin
      floor_now[p] = (cfg_i.leader_min < floor_q[p]) ? cfg_i.leader_min : floor_q[p];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      floor_q      <= '0;
      walk_fits_q  <= 1'b1;
      min_raised_q <= 1'b0;
    end else begin
      for (int unsigned p = 0; p < NUM_POLICIES; p++) begin
        if ((u_dut.walk_state_q == WALK_COUNT) && (u_dut.walk_policy_q == hs_policy_t'(p))) begin
          floor_q[p] <= (step_taken < walk_min) ? step_taken : walk_min;
        end else begin
          floor_q[p] <= floor_now[p];
        end
      end
      if (walk_start) begin
        walk_fits_q  <= step_taken == step_wanted;
        min_raised_q <= 1'b0;
      end else begin
        if (u_dut.walk_state_q == WALK_COUNT) begin
          walk_fits_q <= walk_fits_q && (step_taken == step_wanted);
        end
        min_raised_q <= min_raised;
      end
    end
  end

  // Old owner of the row that a steal is writing
  hs_policy_t steal_from_q;

  always_ff @(posedge clk_i) begin
    if (u_dut.exec_move) begin
      steal_from_q <= u_dut.loser_q;
    end
  end

  // Total and minimum
  count_t total_before_q;

  always_ff @(posedge clk_i) begin
    total_before_q <= live_total;
  end

  leader_total_fixed :
  assert property (@(posedge clk_i) !rst_ni || !init_done || !done_before_q
                   || (live_total == total_before_q));
  leader_total_fits :
  assert property (@(posedge clk_i) !rst_ni || !init_done || (32'(live_total) <= NUM_SETS));

  for (genvar p = 0; p < NUM_POLICIES; p++) begin : g_policy
    leader_floor :
    assert property (@(posedge clk_i) !rst_ni || !init_done || (live_count[p] >= floor_now[p]));
    leader_minimum :
    assert property (@(posedge clk_i) !rst_ni || !init_done || !walk_fits_q || min_raised
                     || (live_count[p] >= cfg_i.leader_min));
    leader_count_walk :
    assert property (@(posedge clk_i) !first_done || (live_count[p] == model_count[p]));
    leader_count_in_map :
    assert property (@(posedge clk_i) !rst_ni || walking || (u_dut.steal_we_q != '0)
                     || (map_count[p] == live_count[p]));
  end

  for (genvar s = 0; s < NUM_SETS; s++) begin : g_set
    leader_map_walk :
    assert property (@(posedge clk_i) !first_done || (map[s] == walk_owner(
        model_start, model_count, hs_set_t'(s)
    )));
  end

  leader_map_total_fixed :
  assert property (@(posedge clk_i) !rst_ni || walking || (u_dut.steal_we_q != '0)
                   || (map_total == live_total));
  init_done_stable :
  assert property (@(posedge clk_i) !rst_ni || !done_before_q || init_done || reseed_i);

  // Helper invariants: nothing is in flight during a walk
  pipe_empty_in_walk :
  assert property (@(posedge clk_i) !rst_ni || !walking
                   || ((stage_valid_q == '0) && (u_dut.steal_we_q == '0) && !u_dut.pending_q
                       && !u_dut.capture_valid_q && (u_dut.crossed_q == '0)));
  steal_pair_built :
  assert property (@(posedge clk_i) !rst_ni
                   || ((32'(u_dut.loser_q) < NUM_POLICIES) && (32'(u_dut.winner_q) < NUM_POLICIES)
                       && (32'(u_dut.steal_owner_q) < NUM_POLICIES)
                       && ((u_dut.steal_we_q == '0) || (32'(steal_from_q) < NUM_POLICIES))));
  floor_below_minimum :
  assert property (@(posedge clk_i) !rst_ni || walking || !walk_fits_q || min_raised
                   || (floor_now == {NUM_POLICIES{cfg_i.leader_min}}));
  // Helper invariants: walk counts, ends and rows written so far
  count_t [NUM_POLICIES-1:0] count_start;
  count_t [NUM_POLICIES-1:0] count_end;

  always_comb begin
    count_t running;
    running = '0;
    for (int unsigned p = 0; p < NUM_POLICIES; p++) begin
      count_start[p] = running;
      running        = running + live_count[p];
      count_end[p]   = running;
    end
  end

  walk_count_placed :
  assert property (@(posedge clk_i) !rst_ni || (u_dut.walk_state_q != WALK_COUNT)
                   || (u_dut.placed_q == ((u_dut.walk_policy_q == '0) ? count_t'(0) :
                                          live_count[0])));
  walk_total_placed :
  assert property (@(posedge clk_i) !rst_ni || (u_dut.walk_state_q == WALK_COUNT)
                   || (live_total == u_dut.placed_q));
  walk_placed_fits :
  assert property (@(posedge clk_i) !rst_ni || (32'(u_dut.placed_q) <= NUM_SETS));
  walk_policy_built :
  assert property (@(posedge clk_i) !rst_ni || (32'(u_dut.walk_policy_q) < NUM_POLICIES));
  walk_state_legal :
  assert property (@(posedge clk_i) !rst_ni || (u_dut.walk_state_q != 2'd3));
  walk_ends :
  assert property (@(posedge clk_i) !rst_ni || (u_dut.walk_state_q != WALK_MAP)
                   || (u_dut.leader_end_q == count_end));
  walk_first_end :
  assert property (@(posedge clk_i) !rst_ni || (u_dut.walk_state_q != WALK_COUNT)
                   || (u_dut.walk_policy_q == '0) || (u_dut.leader_end_q[0] == live_count[0]));
  walk_registers_taken :
  assert property (@(posedge clk_i) !rst_ni || !walking || walk_start
                   || ((walk_leaders_q == u_dut.walk_reset_q) && (walk_min_q == u_dut.walk_min_q)));
  walk_counts :
  assert property (@(posedge clk_i) !rst_ni || !walking
                   || (u_dut.walk_state_q == WALK_COUNT) && (u_dut.walk_policy_q == '0)
                   || (live_count[0] == model_count[0]));
  walk_map_counts :
  assert property (@(posedge clk_i) !rst_ni
                   || (u_dut.walk_state_q != WALK_MAP) || (live_count == model_count));

  for (genvar s = 0; s < NUM_SETS; s++) begin : g_row
    walk_row_written :
    assert property (@(posedge clk_i) !rst_ni || (u_dut.walk_state_q != WALK_MAP)
                     || (32'(s / 2) >= 32'(u_dut.walk_row_q))
                     || (map[s] == walk_owner(
        count_start, live_count, hs_set_t'(s)
    )));
    map_owner_built :
    assert property (@(posedge clk_i) !rst_ni || walking || !map[s].leader
                     || (32'(map[s].owner) < NUM_POLICIES));
  end

  // Helper invariants: owners carried down the pipeline match the map, and
  // a steal's map write replaces a leader set of its loser
  for (genvar b = 0; b < NUM_TAG_BANKS; b++) begin : g_bank
    hs_owner_t check_entry;
    hs_owner_t decide_entry;
    hs_owner_t commit_entry;
    hs_owner_t steal_entry;

    assign check_entry  = map[{stage_set_q[b][0][SET_W-1:1], 1'(b)}];
    assign decide_entry = map[{stage_set_q[b][1][SET_W-1:1], 1'(b)}];
    assign commit_entry = map[{stage_set_q[b][2][SET_W-1:1], 1'(b)}];
    assign steal_entry  = map[{u_dut.steal_row_q, 1'(b)}];

    stage_in_bank :
    assert property (@(posedge clk_i) !rst_ni
                     || ((!stage_valid_q[b][0] || (stage_set_q[b][0][0] == 1'(b)))
                         && (!stage_valid_q[b][1] || (stage_set_q[b][1][0] == 1'(b)))
                         && (!stage_valid_q[b][2] || (stage_set_q[b][2][0] == 1'(b)))
                         && (!stage_valid_q[b][3] || (stage_set_q[b][3][0] == 1'(b)))));
    stage_sets_differ :
    assert property (@(posedge clk_i) !rst_ni
                     || ((!stage_valid_q[b][0] || !stage_valid_q[b][1]
                          || (stage_set_q[b][0] != stage_set_q[b][1]))
                         && (!stage_valid_q[b][0] || !stage_valid_q[b][2]
                             || (stage_set_q[b][0] != stage_set_q[b][2]))
                         && (!stage_valid_q[b][0] || !stage_valid_q[b][3]
                             || (stage_set_q[b][0] != stage_set_q[b][3]))
                         && (!stage_valid_q[b][1] || !stage_valid_q[b][2]
                             || (stage_set_q[b][1] != stage_set_q[b][2]))
                         && (!stage_valid_q[b][1] || !stage_valid_q[b][3]
                             || (stage_set_q[b][1] != stage_set_q[b][3]))
                         && (!stage_valid_q[b][2] || !stage_valid_q[b][3]
                             || (stage_set_q[b][2] != stage_set_q[b][3]))));
    check_owner_is_map :
    assert property (@(posedge clk_i) !rst_ni || !stage_valid_q[b][0] || (owner[b] == check_entry));
    decide_owner_is_map :
    assert property (@(posedge clk_i) !rst_ni || !stage_valid_q[b][1]
                     || (u_dut.decide_owner_q[b] == decide_entry));
    commit_owner_is_map :
    assert property (@(posedge clk_i) !rst_ni || !stage_valid_q[b][2]
                     || (u_dut.commit_owner_q[b] == commit_entry));
    check_valid_is_stage :
    assert property (@(posedge clk_i) !rst_ni || (u_dut.check_valid_q[b] == stage_valid_q[b][0]));
    steal_row_is_committed :
    assert property (@(posedge clk_i) !rst_ni || !u_dut.steal_we_q[b]
                     || (stage_valid_q[b][3] && (stage_set_q[b][3] == {u_dut.steal_row_q, 1'(b)})
                         && steal_entry.leader && (steal_entry.owner == steal_from_q)
                         && (steal_from_q != u_dut.steal_owner_q)));
    steal_counts_moved :
    assert property (@(posedge clk_i) !rst_ni || !u_dut.steal_we_q[b]
                     || ((map_count[u_dut.steal_owner_q] + count_t'(1)
                          == live_count[u_dut.steal_owner_q])
                         && (map_count[steal_from_q] == live_count[steal_from_q] + count_t'(1))));
  end

  pending_pair_differs :
  assert property (@(posedge clk_i) !rst_ni || !u_dut.pending_q
                   || (u_dut.loser_q != u_dut.winner_q));
  one_steal_write :
  assert property (@(posedge clk_i) !rst_ni || (u_dut.steal_we_q != 2'b11));

  // Reachability
  logic reseed_met_steal_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reseed_met_steal_q <= 1'b0;
    end else if (reseed_i && u_dut.pending_q) begin
      reseed_met_steal_q <= 1'b1;
    end
  end

  walk_done_reached :
  cover property (@(posedge clk_i) first_done && walk_fits_q);
  walk_clamped_reached :
  cover property (@(posedge clk_i) first_done && !walk_fits_q);
  steal_reached :
  cover property (@(posedge clk_i) rst_ni && u_dut.exec_move);
  reseed_with_steal_pending :
  cover property (@(posedge clk_i) rst_ni && reseed_i && u_dut.pending_q);
  reseed_after_pending :
  cover property (@(posedge clk_i) first_done && reseed_met_steal_q);
  copy_in_walk :
  cover property (@(posedge clk_i) rst_ni && walking && !walk_start && leaders_changed);

endmodule
