// Set-stealing controller: ownership map, leader counts, dominant policy
//
// The ownership map holds one hs_owner_t per set, split into one half per tag
// bank, and answers each bank's lookup read in the next cycle. After reset a
// walk first fixes each policy's leader count, one policy a cycle, and then
// writes one row of both halves a cycle: set s is a leader of the policy whose
// range of leader numbers holds the bit reversal of s. The live counts and the
// map's write port are where pair scores and steals attach.

module hs_steal_ctrl
  import hs_pkg::*;
(
    input  logic    clk_i,
    input  logic    rst_ni,
    input  hs_cfg_t cfg_i,
    output logic    init_done_o,

    input  logic       [NUM_TAG_BANKS-1:0] rd_valid_i,
    input  hs_set_t    [NUM_TAG_BANKS-1:0] rd_set_i,
    output hs_owner_t  [NUM_TAG_BANKS-1:0] owner_o,
    output hs_policy_t                     dominant_o,

    input logic       [NUM_TAG_BANKS-1:0] commit_valid_i,
    input hs_commit_t [NUM_TAG_BANKS-1:0] commit_i
);

  `include "hs_assert.svh"

  localparam int unsigned OWNER_W = $bits(hs_owner_t);

  typedef logic [LEADER_CNT_W-1:0] count_t;
  typedef logic [BANK_SET_W-1:0] row_t;

  typedef enum logic [1:0] {
    WALK_COUNT,
    WALK_MAP,
    WALK_DONE
  } walk_state_e;

  function automatic hs_set_t bit_reverse(hs_set_t set);
    hs_set_t reversed;
    for (int unsigned i = 0; i < SET_W; i++) begin
      reversed[i] = set[SET_W-1-i];
    end
    return reversed;
  endfunction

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
  hs_policy_t                     dominant_d;
  hs_policy_t                     dominant_q;

  // Count of the policy being placed
  count_t                         reset_count;
  count_t                         wanted;
  count_t                         room;
  count_t                         taken;
  logic                           last_policy;

  always_comb begin
    reset_count = cfg_i.leader_reset[0];
    for (int unsigned p = 1; p < NUM_POLICIES; p++) begin
      if (walk_policy_q == hs_policy_t'(p)) begin
        reset_count = cfg_i.leader_reset[p];
      end
    end
  end

  assign wanted      = (reset_count < cfg_i.leader_min) ? cfg_i.leader_min : reset_count;
  assign room        = count_t'(NUM_SETS) - placed_q;
  assign taken       = (wanted < room) ? wanted : room;
  assign last_policy = walk_policy_q == hs_policy_t'(NUM_POLICIES - 1);

  // Owner of each set in the row being written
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

  // Policy with the most leader sets; a tie keeps the current one
  hs_policy_t most_leaders;

  always_comb begin
    count_t best_count;
    most_leaders = dominant_q;
    best_count   = leader_count_q[0];
    for (int unsigned p = 1; p < NUM_POLICIES; p++) begin
      if (dominant_q == hs_policy_t'(p)) begin
        best_count = leader_count_q[p];
      end
    end
    for (int unsigned p = 0; p < NUM_POLICIES; p++) begin
      if (leader_count_q[p] > best_count) begin
        most_leaders = hs_policy_t'(p);
        best_count   = leader_count_q[p];
      end
    end
  end

  // Leader placement walk
  always_comb begin
    walk_state_d   = walk_state_q;
    walk_policy_d  = walk_policy_q;
    walk_row_d     = walk_row_q;
    placed_d       = placed_q;
    leader_count_d = leader_count_q;
    leader_end_d   = leader_end_q;
    dominant_d     = dominant_q;

    unique case (walk_state_q)
      WALK_COUNT: begin
        for (int unsigned p = 0; p < NUM_POLICIES; p++) begin
          if (walk_policy_q == hs_policy_t'(p)) begin
            leader_count_d[p] = taken;
            leader_end_d[p]   = placed_q + taken;
          end
        end
        placed_d      = placed_q + taken;
        walk_policy_d = walk_policy_q + hs_policy_t'(1);
        if (last_policy) begin
          walk_state_d  = WALK_MAP;
          walk_policy_d = '0;
        end
      end

      WALK_MAP: begin
        walk_row_d = walk_row_q + row_t'(1);
        if (walk_row_q == row_t'(BANK_SETS - 1)) begin
          walk_state_d = WALK_DONE;
          walk_row_d   = '0;
          dominant_d   = most_leaders;
        end
      end

      WALK_DONE: begin
      end

      default: begin
        walk_state_d = WALK_COUNT;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_state_q   <= WALK_COUNT;
      walk_policy_q  <= '0;
      walk_row_q     <= '0;
      placed_q       <= '0;
      leader_count_q <= '0;
      leader_end_q   <= '0;
      dominant_q     <= '0;
    end else begin
      walk_state_q   <= walk_state_d;
      walk_policy_q  <= walk_policy_d;
      walk_row_q     <= walk_row_d;
      placed_q       <= placed_d;
      leader_count_q <= leader_count_d;
      leader_end_q   <= leader_end_d;
      dominant_q     <= dominant_d;
    end
  end

  assign init_done_o = walk_state_q == WALK_DONE;
  assign dominant_o  = dominant_q;

  // Ownership map, one half per tag bank
  for (genvar b = 0; b < NUM_TAG_BANKS; b++) begin : gen_bank
    hs_ram_1r1w #(
        .DEPTH(BANK_SETS),
        .WIDTH(OWNER_W)
    ) u_map (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .re_i   (rd_valid_i[b]),
        .raddr_i(rd_set_i[b][SET_W-1:1]),
        .rdata_o(owner_o[b]),
        .we_i   (walk_state_q == WALK_MAP),
        .waddr_i(walk_row_q),
        .wdata_i(walk_owner[b])
    );

    `HS_ASSERT(read_in_own_bank, rd_valid_i[b] |-> (rd_set_i[b][0] == 1'(b)))
    `HS_ASSERT(owner_known, $past(rd_valid_i[b]) && $past(init_done_o) |-> !$isunknown(owner_o[b]))
    `HS_ASSERT(owner_in_range,
               $past(
                   rd_valid_i[b]
               ) && $past(
                   init_done_o
               ) && owner_o[b].leader |-> (32'(owner_o[b].owner) < NUM_POLICIES))
  end

  // Scores and steals will read the commit record
  logic unused_inputs;

  assign unused_inputs = ^{commit_valid_i, commit_i, rd_set_i, cfg_i};

  // Invariants
  count_t leader_total;

  always_comb begin
    leader_total = '0;
    for (int unsigned p = 0; p < NUM_POLICIES; p++) begin
      leader_total = leader_total + leader_count_q[p];
    end
  end

  `HS_ASSERT(init_done_holds, init_done_o |=> init_done_o)
  `HS_ASSERT(leaders_fit, placed_q <= count_t'(NUM_SETS))
  `HS_ASSERT(leader_total_matches, init_done_o |-> (leader_total == placed_q))
  `HS_ASSERT(leader_total_fixed, init_done_o |=> $stable(leader_total))
  `HS_ASSERT(dominant_in_range, 32'(dominant_o) < NUM_POLICIES)
  `HS_ASSERT_KNOWN(walk_state_known, walk_state_q)

  `HS_ASSERT_INIT(banks_by_set_bit, NUM_TAG_BANKS == 2)
  `HS_ASSERT_INIT(counts_hold_sets, NUM_SETS < (1 << LEADER_CNT_W))

endmodule
