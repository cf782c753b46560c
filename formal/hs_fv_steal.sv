// Proof harness for the leader walk and set stealing of hs_steal_ctrl
//
// Lookups and commits follow the tag pipeline's contract: a commit comes
// exactly three cycles after its owner read, with the same set, and a set is
// not read again until two cycles after its commit. The leader count and
// minimum registers are held and there is no re-seed. A model of the walk
// gives the expected counts and owners, and the map is read out of its RAM.

module hs_fv_steal
  import hs_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input hs_cfg_t                        cfg_i,
    input logic                           score_clear_i,
    input logic       [NUM_TAG_BANKS-1:0] rd_valid_i,
    input hs_set_t    [NUM_TAG_BANKS-1:0] rd_set_i,
    input hs_commit_t [NUM_TAG_BANKS-1:0] commit_i
);

  typedef logic [LEADER_CNT_W-1:0] count_t;
  typedef logic [LEADER_CNT_W+1:0] sum_t;

  logic                            init_done;
  hs_owner_t  [ NUM_TAG_BANKS-1:0] owner;
  hs_policy_t [DOMINANT_AHEAD-1:0] dominant;
  logic       [ NUM_TAG_BANKS-1:0] commit_valid;
  hs_commit_t [ NUM_TAG_BANKS-1:0] commit;

  hs_steal_ctrl u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg_i),
      .reseed_i      (1'b0),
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

  // Leader registers held during the walk
  logic   [NUM_POLICIES-1:0][LEADER_CNT_W-1:0] leader_reset_q;
  count_t                                      leader_min_q;

  always_ff @(posedge clk_i) begin
    leader_reset_q <= cfg_i.leader_reset;
    leader_min_q   <= cfg_i.leader_min;
  end

  always_comb begin
    if (!first_q) begin
      assume (cfg_i.leader_reset == leader_reset_q);
      assume (cfg_i.leader_min == leader_min_q);
    end
  end

  // Tag pipeline model. Stage s holds the lookup made s + 1 cycles ago, and
  // the last stage commits.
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
        assume (rd_set_i[b][0] == 1'(b));
        for (int unsigned s = 0; s < HELD; s++) begin
          assume (!(stage_valid_q[b][s] && (stage_set_q[b][s] == rd_set_i[b])));
        end
      end
    end
  end

  // Walk model: counts raised to the minimum, placed in policy order until the
  // sets run out
  count_t [NUM_POLICIES-1:0] model_count;
  count_t [NUM_POLICIES-1:0] model_start;
  logic                      model_fits;

  always_comb begin
    sum_t placed;
    sum_t wanted_total;
    placed       = '0;
    wanted_total = '0;
    for (int unsigned p = 0; p < NUM_POLICIES; p++) begin
      sum_t wanted;
      sum_t room;
      wanted = sum_t'((cfg_i.leader_reset[p] < cfg_i.leader_min) ? cfg_i.leader_min
                                                                 : cfg_i.leader_reset[p]);
      room = sum_t'(NUM_SETS) - placed;
      model_start[p] = count_t'(placed);
      model_count[p] = count_t'((wanted < room) ? wanted : room);
      placed = placed + sum_t'(model_count[p]);
      wanted_total = wanted_total + wanted;
    end
    model_fits = wanted_total <= sum_t'(NUM_SETS);
  end

  function automatic hs_set_t bit_reverse(hs_set_t set);
    for (int unsigned i = 0; i < SET_W; i++) begin
      bit_reverse[i] = set[SET_W-1-i];
    end
  endfunction

  // Expected counts and map, taken while the walk runs
  count_t    [NUM_POLICIES-1:0] expect_count_q;
  logic                         expect_fits_q;
  count_t                       expect_min_q;
  hs_owner_t [    NUM_SETS-1:0] expect_owner_q;

  always_ff @(posedge clk_i) begin
    if (!init_done) begin
      expect_count_q <= model_count;
      expect_fits_q  <= model_fits;
      expect_min_q   <= cfg_i.leader_min;
      for (int unsigned s = 0; s < NUM_SETS; s++) begin
        count_t leader_number;
        leader_number     = count_t'(bit_reverse(hs_set_t'(s)));
        expect_owner_q[s] = '0;
        for (int unsigned p = 0; p < NUM_POLICIES; p++) begin
          if ((leader_number >= model_start[p])
              && (leader_number < model_start[p] + model_count[p])) begin
            expect_owner_q[s].leader = 1'b1;
            expect_owner_q[s].owner  = hs_policy_t'(p);
          end
        end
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

  // Walk result, kept from the first cycle after the walk
  count_t model_total;
  logic   first_done;
  logic   done_before_q;
  count_t walk_total_q;

  always_comb begin
    model_total = '0;
    for (int unsigned p = 0; p < NUM_POLICIES; p++) begin
      model_total += model_count[p];
    end
  end

  assign first_done = rst_ni && init_done && !done_before_q;

  always_ff @(posedge clk_i) begin
    done_before_q <= rst_ni && init_done;
    if (!init_done) begin
      walk_total_q <= model_total;
    end
  end

  // The map is written one cycle after a steal changes the counts
  logic map_settled;

  assign map_settled = u_dut.steal_we_q == '0;

  for (genvar p = 0; p < NUM_POLICIES; p++) begin : g_policy
    leader_count_walk :
    assert property (@(posedge clk_i) !first_done || (live_count[p] == expect_count_q[p]));
    leader_count_in_map :
    assert property (@(posedge clk_i) !rst_ni || !init_done || !map_settled
                     || (map_count[p] == live_count[p]));
    leader_minimum :
    assert property (@(posedge clk_i) !rst_ni || !init_done || !expect_fits_q
                     || (live_count[p] >= expect_min_q));
  end

  for (genvar s = 0; s < NUM_SETS; s++) begin : g_set
    leader_map_walk :
    assert property (@(posedge clk_i) !first_done || (map[s] == expect_owner_q[s]));
  end

  // The total never changes after the walk
  leader_total_fixed :
  assert property (@(posedge clk_i) !rst_ni || !init_done
                   || ((live_total == walk_total_q) && (32'(live_total) <= NUM_SETS)));
  leader_map_total_fixed :
  assert property (@(posedge clk_i) !rst_ni || !init_done || !map_settled
                   || (map_total == walk_total_q));
  init_done_stable :
  assert property (@(posedge clk_i) !rst_ni || !done_before_q || init_done);

  // Reachability
  walk_done_reached :
  cover property (@(posedge clk_i) first_done && expect_fits_q);
  walk_clamped_reached :
  cover property (@(posedge clk_i) first_done && !expect_fits_q);
  steal_reached :
  cover property (@(posedge clk_i) rst_ni && init_done && (live_count[0] != expect_count_q[0]));

endmodule
