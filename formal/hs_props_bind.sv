// Proof properties as concurrent assertions, bound into the units for simulation

// Builds without assertions leave out the whole file.
`ifndef HS_NO_ASSERT

// The property modules live together in this one file beside their binds.
/* verilator lint_off DECLFILENAME */

// Recency decision in decide and row rewrite in commit
// Set by the testbench: cleared while one of its models holds a ready low or
// a response back without limit. The proofs' budgets assume bounds on both,
// so the writeback ages skip every write that lives through such a window.
package hs_props_env_pkg;
  bit bounded = 1'b1;
endpackage

module hs_repl_props
  import hs_pkg::*;
  import hs_fv_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input hs_repl_row_t decide_row,
    input hs_way_mask_t cand,
    input logic         hit,
    input hs_way_t      hit_way,
    input logic         predicted,
    input logic         victim_valid,
    input hs_way_t      victim_way,
    input logic         update,
    input hs_way_t      access_way,
    input hs_pos_t      access_pos,
    input logic         commit_update,
    input hs_repl_row_t commit_row,
    input hs_way_t      commit_way,
    input hs_pos_t      commit_from,
    input hs_pos_t      commit_to,
    input hs_repl_row_t moved_row
);

  `include "hs_assert.svh"


hs_way_t expected_way;

  assign expected_way = hit ? hit_way : victim_way;

  // Decide
  `HS_ASSERT(victim_is_candidate, victim_valid |-> cand[victim_way])
  `HS_ASSERT(victim_only_on_miss, victim_valid |-> !hit)
  `HS_ASSERT(move_when_accessed, update == (victim_valid || (hit && predicted)))
  `HS_ASSERT(
      move_names_accessed_way,
      update |-> ((access_way == expected_way) && (access_pos == decide_row[expected_way].pos)))

  // Commit
  `HS_ASSERT(move_from_current, commit_update |-> (commit_row[commit_way].pos == commit_from))
  `HS_ASSERT(row_permutation, is_permutation(commit_row) |-> is_permutation(moved_row))
  `HS_ASSERT(new_pos_written, commit_update |-> (moved_row[commit_way].pos == commit_to))
  `HS_ASSERT(row_kept_otherwise, !commit_update |-> (moved_row == commit_row))

endmodule

// Recency rows of a tag bank and its issue-to-commit timing
module hs_tag_bank_props
  import hs_pkg::*;
  import hs_fv_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input logic         walk_q,
    input logic         state_we,
    input hs_repl_row_t state_wdata,
    input logic         valid_c_q,
    input hs_repl_row_t state_row,
    input logic         issue,
    input hs_line_t     issue_line,
    input logic         commit_valid_o,
    input hs_line_t     commit_line
);

  `include "hs_assert.svh"

  localparam int unsigned DELAY = PIPE_STAGES - 1;


  // Every row is written by the walk before the first lookup, so checking
  // each write and each checked lookup covers every row that is ever used.
  // The row as stored is not checked, because a fault can change it.
  `HS_ASSERT(state_write_permutation, state_we |-> is_permutation(state_wdata))
  `HS_ASSERT(state_read_permutation, (valid_c_q && !walk_q) |-> is_permutation(state_row))

  // Issue history since reset
  logic     [DELAY-1:0] issued_q;
  hs_line_t [DELAY-1:0] issued_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q      <= '0;
      issued_line_q <= '0;
    end else begin
      issued_q      <= {issued_q[DELAY-2:0], issue};
      issued_line_q <= {issued_line_q[DELAY-2:0], issue_line};
    end
  end

  `HS_ASSERT(commit_after_issue, commit_valid_o == issued_q[DELAY-1])
  `HS_ASSERT(commit_line_issued, commit_valid_o |-> (commit_line == issued_line_q[DELAY-1]))

endmodule

// Queue wait of every entry that waits without a hazard or a missing
// credit, counted from its push. An older line-free entry that lacks a
// reservation or credit can hold the entry back under the pass limit, so
// that is excluded too, and so is an older entry at the limit whose line
// waits for a write-around, since its guard holds the younger lookups until
// the write-around's AW goes out.
module hs_tag_queue_props
  import hs_pkg::*;
  import hs_tag_pkg::*;
#(
    parameter int unsigned QUEUE_BOUND = 0,
    parameter int unsigned QUEUE_GAP   = 0
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       issue_en,
    input logic                       replay_valid,
    input logic                       maint_valid,
    input logic                       pred_ready,
    input logic                       push,
    input logic [    QUEUE_IDX_W-1:0] push_slot,
    input logic [REQ_QUEUE_DEPTH-1:0] valid_q,
    input logic [REQ_QUEUE_DEPTH-1:0] predicted,
    input logic [REQ_QUEUE_DEPTH-1:0] mshr_live,
    input logic [REQ_QUEUE_DEPTH-1:0] owt_live,
    input logic [REQ_QUEUE_DEPTH-1:0] around,
    input logic [REQ_QUEUE_DEPTH-1:0] credit_ok,
    input logic [REQ_QUEUE_DEPTH-1:0] line_free,
    input logic [REQ_QUEUE_DEPTH-1:0] starved,
    input logic [REQ_QUEUE_DEPTH-1:0] guard_free,
    input logic                       mshr_credit,
    input logic                       wbb_credit,
    input logic [        BANK_DQ-1:0] data_credit,
    input logic [REQ_QUEUE_DEPTH-1:0] pop_vec,
    input logic [REQ_QUEUE_DEPTH-1:0][REQ_QUEUE_DEPTH-1:0] older_q
);

  `include "hs_assert.svh"

  localparam int unsigned AGE_W = $clog2(QUEUE_BOUND + 2);

  // An entry stays clean while nothing that the budget excludes happens
  logic [REQ_QUEUE_DEPTH-1:0]            clean_q;
  logic [REQ_QUEUE_DEPTH-1:0][AGE_W-1:0] age_q;
  logic [REQ_QUEUE_DEPTH-1:0]            clean_now;
  logic [REQ_QUEUE_DEPTH-1:0]            lacking;
  logic [REQ_QUEUE_DEPTH-1:0]            guard_around;

  assign lacking = line_free & ~(credit_ok & (~predicted | {REQ_QUEUE_DEPTH{pred_ready}}));
  assign guard_around = starved & guard_free & ~line_free;

  always_comb begin
    for (int i = 0; i < REQ_QUEUE_DEPTH; i++) begin
      clean_now[i] = clean_q[i] && issue_en && !replay_valid && !maint_valid &&
          !mshr_live[i] && !owt_live[i] && !around[i] && credit_ok[i] &&
          (!predicted[i] || pred_ready) && ((older_q[i] & lacking) == '0) &&
          ((older_q[i] & guard_around) == '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clean_q <= '0;
      age_q   <= '0;
    end else begin
      for (int i = 0; i < REQ_QUEUE_DEPTH; i++) begin
        clean_q[i] <= clean_now[i];
        if (age_q[i] != '1) begin
          age_q[i] <= age_q[i] + 1'b1;
        end
      end
      if (push) begin
        clean_q[push_slot] <= 1'b1;
        age_q[push_slot]   <= '0;
      end
    end
  end

  for (genvar i = 0; i < REQ_QUEUE_DEPTH; i++) begin : g_entry
    `HS_ASSERT(queue_wait_bound, (valid_q[i] && clean_now[i]) |-> (32'(age_q[i]) <= QUEUE_BOUND))
  end

  // Gap since the entry's push or the last issue of an older entry. The
  // proof holds every credit of the bank, so the check does too.
  logic [REQ_QUEUE_DEPTH-1:0]            gap_clean_q;
  logic [REQ_QUEUE_DEPTH-1:0][AGE_W-1:0] gap_q;
  logic [REQ_QUEUE_DEPTH-1:0]            gap_clean_now;
  logic                                  bank_credit;

  assign bank_credit = mshr_credit && wbb_credit && (data_credit == '1) && pred_ready;

  always_comb begin
    for (int i = 0; i < REQ_QUEUE_DEPTH; i++) begin
      gap_clean_now[i] = gap_clean_q[i] && clean_now[i] && bank_credit;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_clean_q <= '0;
      gap_q       <= '0;
    end else begin
      for (int i = 0; i < REQ_QUEUE_DEPTH; i++) begin
        gap_clean_q[i] <= gap_clean_now[i];
        if ((pop_vec & older_q[i] & valid_q) != '0) begin
          gap_q[i] <= '0;
        end else if (gap_q[i] != '1) begin
          gap_q[i] <= gap_q[i] + 1'b1;
        end
      end
      if (push) begin
        gap_clean_q[push_slot] <= 1'b1;
        gap_q[push_slot]       <= '0;
      end
    end
  end

  for (genvar i = 0; i < REQ_QUEUE_DEPTH; i++) begin : g_gap
    `HS_ASSERT(queue_wait_gap, (valid_q[i] && gap_clean_now[i]) |-> (32'(gap_q[i]) <= QUEUE_GAP))
  end

endmodule

// What the MSHR file guarantees the tag pipeline, which the proof of the
// allocation rule takes as given
module hs_tag_file_props
  import hs_pkg::*;
  import hs_tag_pkg::*;
(
    input logic                                             clk_i,
    input logic                                             rst_ni,
    input logic           [    NUM_MSHRS-1:0]               mshr_valid,
    input hs_line_t       [    NUM_MSHRS-1:0]               mshr_line,
    input logic                                             replay_valid,
    input logic                                             replay_rearm,
    input hs_mshr_idx_t                                     replay_mshr,
    input hs_line_t                                         replay_line,
    input logic           [NUM_TAG_BANKS-1:0]               rsv_valid,
    input hs_mshr_idx_t   [NUM_TAG_BANKS-1:0]               rsv_idx,
    input logic           [NUM_TAG_BANKS-1:0]               alloc_valid,
    input hs_mshr_alloc_t [NUM_TAG_BANKS-1:0]               alloc,
    input logic           [NUM_TAG_BANKS-1:0]               unrsv_valid,
    input hs_mshr_idx_t   [NUM_TAG_BANKS-1:0]               unrsv,
    input logic           [NUM_TAG_BANKS-1:0][HOLD_STAGES-2:0] flight_valid,
    input hs_tag_op_t     [NUM_TAG_BANKS-1:0][HOLD_STAGES-2:0] flight_op
);

  `include "hs_assert.svh"

  logic           [NUM_TAG_BANKS-1:0] alloc_valid_q;
  hs_mshr_alloc_t [NUM_TAG_BANKS-1:0] alloc_q;
  logic           [    NUM_MSHRS-1:0] valid_q;
  hs_line_t       [    NUM_MSHRS-1:0] line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_valid_q <= '0;
      alloc_q       <= '0;
      valid_q       <= '0;
      line_q        <= '0;
    end else begin
      alloc_valid_q <= alloc_valid;
      alloc_q       <= alloc;
      valid_q       <= mshr_valid;
      line_q        <= mshr_line;
    end
  end

  // MSHRs named by a re-arm in flight, and reservations held in flight
  logic [NUM_MSHRS-1:0] allocated;
  logic [NUM_MSHRS-1:0] rearm_flight;
  logic [NUM_MSHRS-1:0] rsv_flight;

  always_comb begin
    allocated    = '0;
    rearm_flight = '0;
    rsv_flight   = '0;
    for (int unsigned b = 0; b < NUM_TAG_BANKS; b++) begin
      if (alloc_valid_q[b] && !alloc_q[b].rearm) begin
        allocated[alloc_q[b].idx] = 1'b1;
      end
      for (int unsigned s = 0; s < HOLD_STAGES - 1; s++) begin
        if (flight_valid[b][s] && flight_op[b][s].req.replay && flight_op[b][s].req.rearm) begin
          rearm_flight[flight_op[b][s].req.mshr] = 1'b1;
        end
        if (flight_valid[b][s] && flight_op[b][s].mshr_took) begin
          rsv_flight[flight_op[b][s].mshr_rsv] = 1'b1;
        end
      end
      if (alloc_valid[b]) begin
        if (alloc[b].rearm) begin
          rearm_flight[alloc[b].idx] = 1'b1;
        end else begin
          rsv_flight[alloc[b].idx] = 1'b1;
        end
      end
      if (unrsv_valid[b]) begin
        rsv_flight[unrsv[b]] = 1'b1;
      end
    end
  end

  for (genvar m = 0; m < NUM_MSHRS; m++) begin : g_mshr
    `HS_ASSERT(mshr_rises_by_alloc, (mshr_valid[m] && !valid_q[m]) |-> allocated[m])
    `HS_ASSERT(mshr_line_by_alloc, (mshr_valid[m] && !allocated[m]) |-> (mshr_line[m] == line_q[m]))
    `HS_ASSERT(mshr_rearm_live, rearm_flight[m] |-> mshr_valid[m])
  end

  for (genvar b = 0; b < NUM_TAG_BANKS; b++) begin : g_bank
    `HS_ASSERT(mshr_alloc_takes, (alloc_valid_q[b] && !alloc_q[b].rearm)
               |-> (mshr_valid[alloc_q[b].idx] && (mshr_line[alloc_q[b].idx] == alloc_q[b].line)))
    `HS_ASSERT(mshr_offer_free, rsv_valid[b] |-> !(mshr_valid[rsv_idx[b]] || rsv_flight[rsv_idx[b]]))
  end

  `HS_ASSERT(mshr_offers_differ, (rsv_valid == '1) |-> (rsv_idx[0] != rsv_idx[NUM_TAG_BANKS-1]))
  `HS_ASSERT(mshr_rearm_replay_live, (replay_valid && replay_rearm)
             |-> (mshr_valid[replay_mshr] && (mshr_line[replay_mshr] == replay_line)))

endmodule

// One MSHR per line, merged targets replayed once and in list order, and
// bounded lifetimes
module hs_mshr_file_props
  import hs_pkg::*;
  import hs_mshr_pkg::*;
  import hs_fv_pkg::*;
#(
    // The proof's bounds hold only for its environment (see doc/formal.rst);
    // a testbench sets these from its memory model's latency.
    parameter int unsigned FREE_BOUND   = 4096,
    parameter int unsigned TARGET_BOUND = 4096,
    parameter int unsigned FETCH_BOUND  = 4096,
    parameter int unsigned BEAT_BOUND   = 4096,
    parameter int unsigned QUEUE_BOUND  = 4096,
    parameter int unsigned PASS_BOUND   = 4096
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic           [    NUM_MSHRS-1:0] valid_q,
    input hs_line_t       [    NUM_MSHRS-1:0] line_q,
    input logic           [NUM_TAG_BANKS-1:0] alloc_valid_i,
    input hs_mshr_alloc_t [NUM_TAG_BANKS-1:0] alloc_i,
    input logic           [NUM_TAG_BANKS-1:0] append_valid_i,
    input hs_append_t     [NUM_TAG_BANKS-1:0] append_i,
    input logic                               replay_valid_o,
    input hs_req_t                            replay_o,
    input logic                               replay_ready_i,
    input logic           [NUM_TAG_BANKS-1:0] commit_valid_i,
    input hs_commit_t     [NUM_TAG_BANKS-1:0] commit_i,
    input logic                               fetch_valid_o,
    input hs_mshr_idx_t                       fetch_mshr,
    input logic                               fetch_ready_i,
    input logic           [    NUM_MSHRS-1:0] fetch_pend_q,
    input logic                               fill_valid_i,
    input logic                               fill_ready_o,
    input hs_mshr_idx_t                       fill_mshr,
    input logic           [       BEAT_W-1:0] fill_beat,
    input logic                               fill_done,
    input hs_mshr_idx_t                       fill_done_mshr,
    input hs_mshr_state_e [    NUM_MSHRS-1:0] state_q,
    input logic           [    NUM_MSHRS-1:0] waiting_q
);

  `include "hs_assert.svh"

  localparam int unsigned AGE_W = $clog2(FREE_BOUND + 1);
  localparam int unsigned TARGET_AGE_W = $clog2(TARGET_BOUND + 1);
  localparam int unsigned COUNT_W = $clog2(MSHR_TARGETS + 1);
  localparam int unsigned SLOT_W = (MSHR_TARGETS > 1) ? $clog2(MSHR_TARGETS) : 1;

  `HS_ASSERT(mshr_line_unique, !mshr_line_shared(valid_q, line_q))

  // A new MSHR takes a free line, and a re-arm keeps its own
  for (genvar b = 0; b < NUM_TAG_BANKS; b++) begin : g_bank
    logic [NUM_MSHRS-1:0] held;

    always_comb begin
      for (int unsigned m = 0; m < NUM_MSHRS; m++) begin
        held[m] = valid_q[m] && (line_q[m] == alloc_i[b].line);
      end
    end

    `HS_ASSERT(mshr_alloc_line_free, (alloc_valid_i[b] && !alloc_i[b].rearm) |-> (held == '0))
    `HS_ASSERT(mshr_rearm_line_own, (alloc_valid_i[b] && alloc_i[b].rearm)
               |-> (held == (NUM_MSHRS'(1) << alloc_i[b].idx)))
  end

  `HS_ASSERT(mshr_alloc_banks_differ,
             (alloc_valid_i == '1) |-> (alloc_i[0].line != alloc_i[NUM_TAG_BANKS-1].line))

  // Appended targets of every MSHR, in list order
  logic                                                     replay_fire;
  logic                                                     merged_fire;
  logic                                                     rearm_fire;
  hs_target_t [NUM_MSHRS-1:0][MSHR_TARGETS-1:0]             list_q;
  hs_target_t [NUM_MSHRS-1:0][MSHR_TARGETS-1:0]             list_d;
  logic       [NUM_MSHRS-1:0][      SLOT_W-1:0]             head_q;
  logic       [NUM_MSHRS-1:0][      SLOT_W-1:0]             head_d;
  logic       [NUM_MSHRS-1:0][     COUNT_W-1:0]             count_q;
  logic       [NUM_MSHRS-1:0][     COUNT_W-1:0]             count_d;
  logic       [NUM_MSHRS-1:0][MSHR_TARGETS-1:0][TARGET_AGE_W-1:0] wait_q;
  logic       [NUM_MSHRS-1:0][MSHR_TARGETS-1:0][TARGET_AGE_W-1:0] wait_d;
  logic       [NUM_MSHRS-1:0][             2:0]             rearm_q;
  logic       [NUM_MSHRS-1:0][             2:0]             rearm_d;
  hs_target_t                                               head;

  assign replay_fire = replay_valid_o && replay_ready_i;
  assign merged_fire = replay_fire && replay_o.merged;
  assign rearm_fire  = replay_fire && replay_o.rearm;
  assign head        = list_q[replay_o.mshr][head_q[replay_o.mshr]];

  always_comb begin
    list_d  = list_q;
    head_d  = head_q;
    count_d = count_q;
    wait_d  = wait_q;
    rearm_d = rearm_q;

    for (int unsigned m = 0; m < NUM_MSHRS; m++) begin
      for (int unsigned t = 0; t < MSHR_TARGETS; t++) begin
        if (wait_q[m][t] != '1) begin
          wait_d[m][t] = wait_q[m][t] + 1'b1;
        end
      end

      if (merged_fire && (replay_o.mshr == MSHR_IDX_W'(m)) && (count_q[m] != '0)) begin
        head_d[m]  = SLOT_W'((32'(head_q[m]) + 1) % MSHR_TARGETS);
        count_d[m] = count_q[m] - 1'b1;
      end

      for (int unsigned b = 0; b < NUM_TAG_BANKS; b++) begin
        if (append_valid_i[b] && (append_i[b].mshr == MSHR_IDX_W'(m))) begin
          list_d[m][(32'(head_d[m]) + 32'(count_d[m])) % MSHR_TARGETS] = append_i[b].target;
          wait_d[m][(32'(head_d[m]) + 32'(count_d[m])) % MSHR_TARGETS] = '0;
          count_d[m] = count_d[m] + 1'b1;
        end
      end

      // A re-arm commits PIPE_STAGES - 1 cycles after it is taken, with or
      // without an allocation, so its time in flight is counted down
      if (rearm_q[m] != '0) begin
        rearm_d[m] = rearm_q[m] - 1'b1;
      end
      if (rearm_fire && (replay_o.mshr == MSHR_IDX_W'(m))) begin
        rearm_d[m] = 3'(PIPE_STAGES - 1);
      end
    end
  end

  // List entries are read only below the count, so they need no reset
  always_ff @(posedge clk_i) begin
    list_q <= list_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      count_q <= '0;
      wait_q  <= '0;
      rearm_q <= '0;
    end else begin
      head_q  <= head_d;
      count_q <= count_d;
      wait_q  <= wait_d;
      rearm_q <= rearm_d;
    end
  end

  // Only the fields that a target keeps are compared
  logic unused_fields;
  assign unused_fields = ^{replay_o, head};

  // Every merged replay is the head of its MSHR's list
  `HS_ASSERT(mshr_replay_appended, merged_fire |-> (count_q[replay_o.mshr] != '0))
  `HS_ASSERT(mshr_replay_in_order,
             (merged_fire && (count_q[replay_o.mshr] != '0))
             |-> ((replay_o.op == head.op) && (replay_o.pc == head.pc)
                  && (replay_o.wslot == head.wslot) && (replay_o.rdb_row == head.rdb_row)
                  && (replay_o.offset == head.offset) && (replay_o.part == head.part)))

  for (genvar m = 0; m < NUM_MSHRS; m++) begin : g_mshr
    `HS_ASSERT(mshr_list_fits, 32'(count_q[m]) <= MSHR_TARGETS)

    // An MSHR frees only with no target left
    `HS_ASSERT(mshr_free_empty, valid_q[m] || ((count_q[m] == '0) && (rearm_q[m] == '0)))

    // Every listed target replays within TARGET_BOUND cycles of its append
    for (genvar t = 0; t < MSHR_TARGETS; t++) begin : g_slot
      logic listed;
      assign listed = ((32'(t) + MSHR_TARGETS - 32'(head_q[m])) % MSHR_TARGETS) < 32'(count_q[m]);
      `HS_ASSERT(mshr_target_bound, listed |-> (32'(wait_q[m][t]) < TARGET_BOUND))
    end
  end

  // Fetches owed: one for every new MSHR, and one for a re-arm whose commit is
  // good and that is a read, an atomic or a partial write that allocated
  logic [NUM_MSHRS-1:0] owed_q;
  logic [NUM_MSHRS-1:0] owed_d;

  always_comb begin
    owed_d = owed_q;
    if (fetch_valid_o && fetch_ready_i) begin
      owed_d[fetch_mshr] = 1'b0;
    end
    for (int unsigned b = 0; b < NUM_TAG_BANKS; b++) begin
      if (commit_valid_i[b] && commit_i[b].replay && commit_i[b].merged
          && !commit_i[b].from_fill && (rearm_q[commit_i[b].mshr] != '0)) begin
        owed_d[commit_i[b].mshr] = 1'b0;
      end
      if (alloc_valid_i[b] && !alloc_i[b].rearm) begin
        owed_d[alloc_i[b].idx] = 1'b1;
      end
      if (alloc_valid_i[b] && alloc_i[b].rearm) begin
        owed_d[alloc_i[b].idx] = (commit_i[b].resp == RESP_OKAY)
            && ((alloc_i[b].primary.op != OP_WRITE)
                || (alloc_i[b].alloc && !alloc_i[b].primary.full_line));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_d;
    end
  end

  `HS_ASSERT(mshr_fetch_owed, (fetch_valid_o && fetch_ready_i) |-> owed_q[fetch_mshr])

  // Age of every live MSHR since its allocation or its last append
  logic [NUM_MSHRS-1:0][AGE_W-1:0] age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
    end else begin
      for (int unsigned m = 0; m < NUM_MSHRS; m++) begin
        if (!valid_q[m]) begin
          age_q[m] <= '0;
        end else if ((append_valid_i[0] && (append_i[0].mshr == MSHR_IDX_W'(m))) ||
                     (append_valid_i[NUM_TAG_BANKS-1] &&
                      (append_i[NUM_TAG_BANKS-1].mshr == MSHR_IDX_W'(m)))) begin
          age_q[m] <= '0;
        end else if (age_q[m] != '1) begin
          age_q[m] <= age_q[m] + 1'b1;
        end
      end
    end
  end

  for (genvar m = 0; m < NUM_MSHRS; m++) begin : g_age
    `HS_ASSERT(mshr_free_bound, 32'(age_q[m]) < FREE_BOUND)
  end

  // Step budgets of every MSHR: fetch owed to taken, each fill beat, the
  // queued last beat to fill done, and a pass through the replay port that
  // does not give way
  localparam int unsigned STEP_W = 16;

  typedef logic [STEP_W-1:0] step_t;

  function automatic step_t older(step_t a);
    return (a == '1) ? a : a + 1'b1;
  endfunction

  for (genvar m = 0; m < NUM_MSHRS; m++) begin : g_step
    localparam hs_mshr_idx_t M = MSHR_IDX_W'(m);
    logic                    fetch_step;
    logic                    beat_own;
    logic                    pass_step;
    logic                    fired;
    logic                    fetched_q;
    logic                    queued_q;
    step_t                   fetch_age_q;
    step_t                   beat_age_q;
    step_t                   queue_age_q;
    step_t                   pass_age_q;

    assign fetch_step = fetch_pend_q[m] || (fetch_valid_o && (fetch_mshr == M));
    assign beat_own = fill_valid_i && fill_ready_o && (fill_mshr == M);
    assign pass_step = valid_q[m] && !waiting_q[m]
        && ((state_q[m] == ST_PRIMARY) || (state_q[m] == ST_INVAL) || (state_q[m] == ST_LIST));
    assign fired = replay_valid_o && replay_ready_i && (replay_o.mshr == M);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fetched_q   <= 1'b0;
        queued_q    <= 1'b0;
        fetch_age_q <= '0;
        beat_age_q  <= '0;
        queue_age_q <= '0;
        pass_age_q  <= '0;
      end else begin
        if (fetch_valid_o && fetch_ready_i && (fetch_mshr == M)) begin
          fetched_q <= 1'b1;
        end else if (beat_own && (fill_beat == BEAT_W'(BEATS_PER_LINE - 1))) begin
          fetched_q <= 1'b0;
        end
        if (beat_own && (fill_beat == BEAT_W'(BEATS_PER_LINE - 1))) begin
          queued_q <= 1'b1;
        end else if (fill_done && (fill_done_mshr == M)) begin
          queued_q <= 1'b0;
        end
        fetch_age_q <= fetch_step ? older(fetch_age_q) : '0;
        beat_age_q  <= (fetched_q && !beat_own) ? older(beat_age_q) : '0;
        queue_age_q <= queued_q ? older(queue_age_q) : '0;
        pass_age_q  <= (pass_step && !fired) ? older(pass_age_q) : '0;
      end
    end

    `HS_ASSERT(mshr_fetch_step, !fetch_step || (32'(fetch_age_q) < FETCH_BOUND))
    `HS_ASSERT(mshr_beat_step, !fetched_q || (32'(beat_age_q) < BEAT_BOUND))
    `HS_ASSERT(mshr_queue_step, !queued_q || (32'(queue_age_q) < QUEUE_BOUND))
    `HS_ASSERT(mshr_pass_step, !pass_step || (32'(pass_age_q) < PASS_BOUND))
  end

endmodule

// One AW for every WBB allocation
module hs_evict_wbb_props
  import hs_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic        [NUM_WBB-1:0] valid_q,
    input logic        [NUM_WBB-1:0] valid_d,
    input logic        [NUM_WBB-1:0] aw_sent_q,
    input logic                      aw_issue,
    input hs_wbb_idx_t               aw_idx_o
);

  `include "hs_assert.svh"

  `HS_ASSERT(writeback_issued_once, aw_issue |-> (valid_q[aw_idx_o] && !aw_sent_q[aw_idx_o]))

  for (genvar e = 0; e < NUM_WBB; e++) begin : g_entry
    `HS_ASSERT(
        writeback_issued_before_release,
        (valid_q[e] && !valid_d[e]) |-> (aw_sent_q[e] || (aw_issue && (aw_idx_o == WBB_IDX_W'(e)))))
  end

endmodule

// Each outstanding write leaves the manager port once, with its line, and
// every WBB allocation gets its B in time
module hs_evict_props
  import hs_pkg::*;
#(
    // The proof's budget holds only for its environment (see doc/formal.rst);
    // a testbench sets this from its memory model's bounds.
    parameter int unsigned WRITEBACK_BOUND = 4096
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic                              aw_issue,
    input hs_owt_idx_t                       owt_offer_idx,
    input logic                              m_awvalid_o,
    input logic                              m_awready_i,
    input hs_owt_idx_t                       aw_id,
    input hs_line_t                          aw_line,
    input logic          [      NUM_OWT-1:0] owt_valid_o,
    input hs_line_t      [      NUM_OWT-1:0] owt_line_o,
    input logic                              retire,
    input hs_owt_idx_t                       retire_idx,
    input logic          [      NUM_WBB-1:0] wbb_valid_o,
    input hs_line_t      [      NUM_WBB-1:0] wbb_line_o,
    input logic                              owt_alloc_valid_o,
    input hs_wbb_idx_t                       owt_alloc_wbb_o,
    input hs_owt_idx_t                       owt_alloc_idx_o,
    input logic          [NUM_TAG_BANKS-1:0] alloc_valid_i,
    input hs_wbb_alloc_t [NUM_TAG_BANKS-1:0] alloc_i
);

  `include "hs_assert.svh"

  logic               aw_take;
  logic [NUM_OWT-1:0] sent_q;

  assign aw_take = m_awvalid_o && m_awready_i;

  // AWs that left the port, per OWT entry, until its B
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= '0;
    end else begin
      if (aw_issue) begin
        sent_q[owt_offer_idx] <= 1'b0;
      end
      if (aw_take) begin
        sent_q[aw_id] <= 1'b1;
      end
    end
  end

  `HS_ASSERT(writeback_sent_once, aw_take |-> (owt_valid_o[aw_id] && !sent_q[aw_id]))
  `HS_ASSERT(writeback_line, aw_take |-> (aw_line == owt_line_o[aw_id]))
  `HS_ASSERT(writeback_sent_before_b,
             retire |-> (sent_q[retire_idx] || (aw_take && (aw_id == retire_idx))))

  // The tag queues take an AW's OWT index from this announcement
  logic        owt_alloc_q;
  hs_owt_idx_t owt_alloc_idx_q;
  hs_line_t    owt_alloc_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owt_alloc_q      <= 1'b0;
      owt_alloc_idx_q  <= '0;
      owt_alloc_line_q <= '0;
    end else begin
      owt_alloc_q      <= owt_alloc_valid_o;
      owt_alloc_idx_q  <= owt_alloc_idx_o;
      owt_alloc_line_q <= wbb_line_o[owt_alloc_wbb_o];
    end
  end

  `HS_ASSERT(owt_alloc_free,
             owt_alloc_valid_o |-> (wbb_valid_o[owt_alloc_wbb_o] && !owt_valid_o[owt_alloc_idx_o]))
  `HS_ASSERT(
      owt_alloc_line,
      owt_alloc_q |-> (owt_valid_o[owt_alloc_idx_q] && (owt_line_o[owt_alloc_idx_q] == owt_alloc_line_q)))

  // Age of every write from its WBB allocation cycle. An entry's age moves
  // to its OWT entry with the AW, because the entry may be released and
  // allocated again before that write's B.
  localparam int unsigned AGE_W = $clog2(WRITEBACK_BOUND + 2);

  logic [NUM_WBB-1:0]            waiting_q;
  logic [NUM_WBB-1:0][AGE_W-1:0] entry_age_q;
  logic [NUM_OWT-1:0][AGE_W-1:0] write_age_q;
  logic [NUM_WBB-1:0]            entry_unbounded_q;
  logic [NUM_OWT-1:0]            write_unbounded_q;
  logic                          unbounded;

  assign unbounded = !hs_props_env_pkg::bounded;

  function automatic logic [AGE_W-1:0] older(logic [AGE_W-1:0] age);
    return age + AGE_W'(age != '1);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q         <= '0;
      entry_age_q       <= '0;
      write_age_q       <= '0;
      entry_unbounded_q <= '0;
      write_unbounded_q <= '0;
    end else begin
      for (int unsigned e = 0; e < NUM_WBB; e++) begin
        entry_age_q[e] <= waiting_q[e] ? older(entry_age_q[e]) : AGE_W'(1);
        entry_unbounded_q[e] <= (waiting_q[e] && entry_unbounded_q[e]) || unbounded;
      end
      for (int unsigned o = 0; o < NUM_OWT; o++) begin
        write_age_q[o] <= older(write_age_q[o]);
        write_unbounded_q[o] <= write_unbounded_q[o] || unbounded;
      end
      if (aw_issue) begin
        waiting_q[owt_alloc_wbb_o] <= 1'b0;
        write_age_q[owt_offer_idx] <= older(entry_age_q[owt_alloc_wbb_o]);
        write_unbounded_q[owt_offer_idx] <= entry_unbounded_q[owt_alloc_wbb_o] || unbounded;
      end
      for (int unsigned b = 0; b < NUM_TAG_BANKS; b++) begin
        if (alloc_valid_i[b]) begin
          waiting_q[alloc_i[b].idx] <= 1'b1;
        end
      end
    end
  end

  for (genvar e = 0; e < NUM_WBB; e++) begin : g_entry
    `HS_ASSERT(writeback_issue_bound,
               (waiting_q[e] && !entry_unbounded_q[e]) |-> (32'(entry_age_q[e]) <= WRITEBACK_BOUND))
  end

  for (genvar o = 0; o < NUM_OWT; o++) begin : g_write
    `HS_ASSERT(writeback_bound,
               (owt_valid_o[o] && !write_unbounded_q[o]) |-> (32'(write_age_q[o]) <= WRITEBACK_BOUND))
  end

endmodule

// Every write's B leaves the port in time
module hs_ingress_wr_props
  import hs_pkg::*;
#(
    // The proof's budget holds only for its requester (see doc/formal.rst);
    // a testbench sets this from its requester's BREADY bound.
    parameter int unsigned B_BOUND = 4096
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic      [NUM_WSLOTS-1:0] free_q,
    input logic      [NUM_WSLOTS-1:0] done_q,
    input logic      [NUM_WSLOTS-1:0] wait_q,
    input logic                       b_fire,
    input hs_wslot_t                  b_pick_index,
    input logic                       s_bvalid_o,
    input logic                       s_bready_i
);

  `include "hs_assert.svh"

  localparam int unsigned AGE_W = $clog2(B_BOUND + 2);

  // Age of every slot from the cycle its response came in or its same-ID
  // predecessor was picked, whichever is later
  logic [NUM_WSLOTS-1:0]            eligible;
  logic [NUM_WSLOTS-1:0][AGE_W-1:0] eligible_age_q;

  function automatic logic [AGE_W-1:0] older(logic [AGE_W-1:0] age);
    return age + AGE_W'(age != '1);
  endfunction

  assign eligible = ~free_q & done_q & ~wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eligible_age_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NUM_WSLOTS; s++) begin
        eligible_age_q[s] <= eligible[s] ? older(eligible_age_q[s]) : AGE_W'(1);
      end
    end
  end

  // The ages of picked responses travel through a copy of the B buffer's two
  // places
  logic             out_fire;
  logic [AGE_W-1:0] pick_age;
  logic             main_valid_q;
  logic             skid_valid_q;
  logic [AGE_W-1:0] main_age_q;
  logic [AGE_W-1:0] skid_age_q;

  assign out_fire = s_bvalid_o && s_bready_i;
  assign pick_age = older(eligible_age_q[b_pick_index]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
      main_age_q   <= '0;
      skid_age_q   <= '0;
    end else begin
      if (out_fire || !main_valid_q) begin
        main_valid_q <= skid_valid_q || b_fire;
        main_age_q   <= skid_valid_q ? older(skid_age_q) : pick_age;
        skid_valid_q <= 1'b0;
      end else begin
        main_age_q <= older(main_age_q);
        if (b_fire) begin
          skid_valid_q <= 1'b1;
        end
      end
      skid_age_q <= skid_valid_q ? older(skid_age_q) : pick_age;
    end
  end

  `HS_ASSERT(b_buffer_copy, main_valid_q == s_bvalid_o)
  `HS_ASSERT(b_bound, s_bvalid_o |-> (32'(main_age_q) <= B_BOUND))

endmodule

// Every read's last R beat leaves the port in time
module hs_ingress_rd_props
  import hs_pkg::*;
#(
    // The proof's budget holds only for its requester (see doc/formal.rst);
    // a testbench sets this from its requester's RREADY bound.
    parameter int unsigned R_BOUND = 4096
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic        [NUM_RDB_ROWS-1:0] eligible,
    input logic        [NUM_RDB_ROWS-1:0] valid_q,
    input logic        [NUM_RDB_ROWS-1:0] rows_ready,
    input logic        [NUM_RDB_ROWS-1:0] wait_q,
    input logic                           pick_fire,
    input hs_rdb_row_t                    pick_index,
    input logic                           issue,
    input logic                           burst_valid_q,
    input logic                           data_valid_q,
    input logic                           hold_valid_q,
    input logic                           s_rvalid_o,
    input logic                           s_rready_i,
    input logic                           s_rlast_o
);

  `include "hs_assert.svh"

  localparam int unsigned AGE_W = $clog2(R_BOUND + 3);

  // Age of every entry from its last row write, or from its same-ID
  // predecessor's pick when that is later
  logic [NUM_RDB_ROWS-1:0]            blocked_q;
  logic [NUM_RDB_ROWS-1:0][AGE_W-1:0] entry_age_q;

  function automatic logic [AGE_W-1:0] older(logic [AGE_W-1:0] age);
    return age + AGE_W'(age != '1);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blocked_q   <= '0;
      entry_age_q <= '0;
    end else begin
      blocked_q <= valid_q & rows_ready & wait_q;
      for (int unsigned e = 0; e < NUM_RDB_ROWS; e++) begin
        if (eligible[e]) begin
          entry_age_q[e] <= older(entry_age_q[e]);
        end else begin
          entry_age_q[e] <= blocked_q[e] ? AGE_W'(2) : AGE_W'(1);
        end
      end
    end
  end

  // The age of a picked read moves with it through the pending place, the
  // burst and the two places of the output buffer
  logic             out_fire;
  logic [AGE_W-1:0] pending_age_q;
  logic [AGE_W-1:0] burst_age_q;
  logic [AGE_W-1:0] data_age_q;
  logic [AGE_W-1:0] hold_age_q;
  logic [AGE_W-1:0] source_age;
  logic [AGE_W-1:0] out_age;

  assign out_fire   = s_rvalid_o && s_rready_i;
  assign source_age = burst_valid_q ? burst_age_q : pending_age_q;
  assign out_age    = hold_valid_q ? hold_age_q : data_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_age_q <= '0;
      burst_age_q   <= '0;
      data_age_q    <= '0;
      hold_age_q    <= '0;
    end else begin
      pending_age_q <= pick_fire ? older(entry_age_q[pick_index]) : older(pending_age_q);
      burst_age_q   <= issue ? older(source_age) : older(burst_age_q);
      data_age_q    <= issue ? older(source_age) : older(data_age_q);
      if (!hold_valid_q && data_valid_q && !out_fire && issue) begin
        hold_age_q <= older(data_age_q);
      end else begin
        hold_age_q <= older(hold_age_q);
      end
    end
  end

  `HS_ASSERT(r_bound, s_rvalid_o && s_rlast_o |-> (32'(out_age) <= R_BOUND))

endmodule

// Leader walk, set stealing and re-seeds
module hs_steal_ctrl_props
  import hs_pkg::*;
(
    input logic                                            clk_i,
    input logic                                            rst_ni,
    input logic       [NUM_POLICIES-1:0][LEADER_CNT_W-1:0] leader_reset,
    input logic       [LEADER_CNT_W-1:0]                   leader_min,
    input logic                                            init_done_o,
    input logic       [             1:0]                   walk_state_q,
    input hs_policy_t                                      walk_policy_q,
    input logic       [LEADER_CNT_W-1:0]                   wanted,
    input logic       [LEADER_CNT_W-1:0]                   taken,
    input logic       [NUM_POLICIES-1:0][LEADER_CNT_W-1:0] leader_count_q
);

  `include "hs_assert.svh"

  typedef logic [LEADER_CNT_W-1:0] count_t;
  typedef logic [LEADER_CNT_W+1:0] sum_t;

  localparam logic [1:0] WALK_COUNT = 2'd0;

  // Counts the walk must place, from the leader registers at its first step
  logic                                        walk_start;
  logic   [NUM_POLICIES-1:0][LEADER_CNT_W-1:0] walk_leaders;
  logic   [NUM_POLICIES-1:0][LEADER_CNT_W-1:0] walk_leaders_q;
  count_t                                      walk_min;
  count_t                                      walk_min_q;
  count_t [NUM_POLICIES-1:0]                   model_count;

  assign walk_start   = (walk_state_q == WALK_COUNT) && (walk_policy_q == '0);
  assign walk_leaders = walk_start ? leader_reset : walk_leaders_q;
  assign walk_min     = walk_start ? leader_min : walk_min_q;

  always_comb begin
    sum_t placed;
    placed = '0;
    for (int unsigned p = 0; p < NUM_POLICIES; p++) begin
      sum_t want;
      sum_t room;
      want = (walk_leaders[p] < walk_min) ? sum_t'(walk_min) : sum_t'(walk_leaders[p]);
      room = sum_t'(NUM_SETS) - placed;
      model_count[p] = count_t'((want < room) ? want : room);
      placed = placed + sum_t'(model_count[p]);
    end
  end

  // Each walk step gives its policy a floor of the walk's minimum unless the
  // sets run out, and a lowered minimum lowers the floor. A raised minimum
  // applies only from the next walk.
  count_t                    leader_min_q;
  logic                      min_known_q;
  logic                      walk_fits_q;
  logic                      min_raised;
  logic                      min_raised_q;
  count_t [NUM_POLICIES-1:0] floor_now;
  count_t [NUM_POLICIES-1:0] floor_q;
  sum_t                      live_total;
  sum_t                      total_before_q;
  logic                      done_before_q;

  assign min_raised = min_raised_q || (min_known_q && (leader_min > leader_min_q) && !walk_start);

  always_comb begin
    live_total = '0;
    for (int unsigned p = 0; p < NUM_POLICIES; p++) begin
      floor_now[p] = (leader_min < floor_q[p]) ? leader_min : floor_q[p];
      live_total   = live_total + sum_t'(leader_count_q[p]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_leaders_q <= '0;
      walk_min_q     <= '0;
      leader_min_q   <= '0;
      min_known_q    <= 1'b0;
      walk_fits_q    <= 1'b1;
      min_raised_q   <= 1'b0;
      floor_q        <= '0;
      total_before_q <= '0;
      done_before_q  <= 1'b0;
    end else begin
      walk_leaders_q <= walk_leaders;
      walk_min_q     <= walk_min;
      leader_min_q   <= leader_min;
      min_known_q    <= 1'b1;
      total_before_q <= live_total;
      done_before_q  <= init_done_o;
      for (int unsigned p = 0; p < NUM_POLICIES; p++) begin
        if ((walk_state_q == WALK_COUNT) && (walk_policy_q == hs_policy_t'(p))) begin
          floor_q[p] <= (taken < walk_min) ? taken : walk_min;
        end else begin
          floor_q[p] <= floor_now[p];
        end
      end
      if (walk_start) begin
        walk_fits_q  <= taken == wanted;
        min_raised_q <= 1'b0;
      end else begin
        if (walk_state_q == WALK_COUNT) begin
          walk_fits_q <= walk_fits_q && (taken == wanted);
        end
        min_raised_q <= min_raised;
      end
    end
  end

  for (genvar p = 0; p < NUM_POLICIES; p++) begin : g_policy
    `HS_ASSERT(leader_count_walk,
               (init_done_o && !done_before_q) |-> (leader_count_q[p] == model_count[p]))
    `HS_ASSERT(leader_floor, init_done_o |-> (leader_count_q[p] >= floor_now[p]))
    `HS_ASSERT(leader_minimum,
               (init_done_o && walk_fits_q && !min_raised) |-> (leader_count_q[p] >= leader_min))
  end

  `HS_ASSERT(leader_total_fixed, (init_done_o && done_before_q) |-> (live_total == total_before_q))
  `HS_ASSERT(leader_total_fits, init_done_o |-> (live_total <= sum_t'(NUM_SETS)))

endmodule

// Maintenance and the queued requests of a bank take turns. The turn passes
// to maintenance when the queue issues and back to the queue when maintenance
// issues. The turn after reset is left free, so nothing is checked until the
// first issue of either.
module hs_maint_turn_props (
    input logic clk_i,
    input logic rst_ni,
    input logic grant_any,
    input logic grant_np,
    input logic maint_issue,
    input logic queue_issue,
    input logic queue_any,
    input logic queue_np
);

  `include "hs_assert.svh"

  logic turn_known_q;
  logic maint_turn_q;
  logic queue_any_q;
  logic queue_np_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_known_q <= 1'b0;
      maint_turn_q <= 1'b0;
      queue_any_q  <= 1'b0;
      queue_np_q   <= 1'b0;
    end else begin
      if (maint_issue) begin
        turn_known_q <= 1'b1;
        maint_turn_q <= 1'b0;
      end else if (queue_issue) begin
        turn_known_q <= 1'b1;
        maint_turn_q <= 1'b1;
      end
      queue_any_q <= queue_any;
      queue_np_q  <= queue_np;
    end
  end

  // On the queue's turn maintenance issues in a slot only if the queue had
  // nothing to issue in that slot in the cycle before
  `HS_ASSERT(maint_turn_any,
             (turn_known_q && !maint_turn_q && maint_issue && grant_any) |-> !queue_any_q)
  `HS_ASSERT(maint_turn_np,
             (turn_known_q && !maint_turn_q && maint_issue && grant_np) |-> !queue_np_q)

endmodule

// Selections of a bank queue and its age order, as the order proof states
// them and the lines proof assumes them
module hs_queue_pick_props
  import hs_pkg::*;
(
    input logic                                            clk_i,
    input logic                                            rst_ni,
    input logic [REQ_QUEUE_DEPTH-1:0]                      valid_q,
    input logic [REQ_QUEUE_DEPTH-1:0][REQ_QUEUE_DEPTH-1:0] older_q,
    input logic [REQ_QUEUE_DEPTH-1:0]                      lookup_ready,
    input logic [REQ_QUEUE_DEPTH-1:0]                      lookup_np_ready,
    input logic [REQ_QUEUE_DEPTH-1:0]                      append_ready,
    input logic [REQ_QUEUE_DEPTH-1:0]                      lookup_sel,
    input logic [REQ_QUEUE_DEPTH-1:0]                      lookup_np_sel,
    input logic [REQ_QUEUE_DEPTH-1:0]                      append_sel,
    input logic [REQ_QUEUE_DEPTH-1:0]                      first_np_sel
);

  `include "hs_assert.svh"

  function automatic logic picks_one(logic [REQ_QUEUE_DEPTH-1:0] sel,
                                     logic [REQ_QUEUE_DEPTH-1:0] ready);
    return $onehot0(sel) && ((sel & ~ready) == '0);
  endfunction

  logic [REQ_QUEUE_DEPTH-1:0] order_ok;

  always_comb begin
    for (int unsigned i = 0; i < REQ_QUEUE_DEPTH; i++) begin
      order_ok[i] = !older_q[i][i];
      for (int unsigned j = 0; j < REQ_QUEUE_DEPTH; j++) begin
        if (i != j) begin
          order_ok[i] &= !valid_q[j] || (older_q[i][j] != older_q[j][i]);
          order_ok[i] &= !(valid_q[j] && older_q[i][j]) ||
              ((older_q[j] & valid_q & ~older_q[i]) == '0);
        end
      end
    end
  end

  `HS_ASSERT(queue_order, (order_ok | ~valid_q) == '1)
  `HS_ASSERT(lookup_picks_one, picks_one(lookup_sel, lookup_ready
             ) && ((lookup_ready == '0) || (lookup_sel != '0)))
  `HS_ASSERT(lookup_np_picks_one, picks_one(lookup_np_sel, lookup_np_ready
             ) && ((lookup_np_ready == '0) || (lookup_np_sel != '0)))
  `HS_ASSERT(append_picks_one, picks_one(append_sel, append_ready
             ) && ((append_ready == '0) || (append_sel != '0)))
  `HS_ASSERT(first_np_picks_one, picks_one(first_np_sel, lookup_np_ready))

endmodule

// The replacement decision and the row rewrite are combinational, so their
// properties are bound into the tag bank and sampled on the bank clock.
bind hs_tag_bank hs_repl_props u_repl_props (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .decide_row   (u_decide.u_repl.row_i),
    .cand         (u_decide.u_repl.cand_i),
    .hit          (u_decide.u_repl.hit_i),
    .hit_way      (u_decide.u_repl.hit_way_i),
    .predicted    (u_decide.u_repl.predicted_i),
    .victim_valid (u_decide.u_repl.victim_valid_o),
    .victim_way   (u_decide.u_repl.victim_way_o),
    .update       (u_decide.u_repl.update_o),
    .access_way   (u_decide.u_repl.access_way_o),
    .access_pos   (u_decide.u_repl.access_pos_o),
    .commit_update(u_update.update_i),
    .commit_row   (u_update.row_i),
    .commit_way   (u_update.way_i),
    .commit_from  (u_update.from_i),
    .commit_to    (u_update.to_i),
    .moved_row    (u_update.row_o)
);

bind hs_tag_bank hs_tag_bank_props u_tag_bank_props (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .walk_q        (walk_q),
    .state_we      (state_we),
    .state_wdata   (state_wdata),
    .valid_c_q     (valid_c_q),
    .state_row     (state_row),
    .issue         (issue),
    .issue_line    (issue_req.line),
    .commit_valid_o(commit_valid_o),
    .commit_line   (commit_o.line)
);

bind hs_tag_select hs_tag_queue_props #(
    .QUEUE_BOUND(hs_pkg::REQ_QUEUE_DEPTH * (hs_pkg::PIPE_STAGES + 5) - 1),
    .QUEUE_GAP  (hs_pkg::PIPE_STAGES + 4)
) u_tag_queue_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .issue_en    (issue_en_i),
    .replay_valid(replay_valid_i),
    .maint_valid (maint_valid_i),
    .pred_ready  (pred_ready_i),
    .push        (u_queue.push),
    .push_slot   (u_queue.push_slot),
    .valid_q     (u_queue.valid_q),
    .predicted   (u_queue.predicted),
    .mshr_live   (u_queue.mshr_live),
    .owt_live    (u_queue.owt_live),
    .around      (u_queue.around_held),
    .credit_ok   (u_queue.credit_ok),
    .line_free   (u_queue.line_free),
    .starved     (u_queue.starved),
    .guard_free  (u_queue.guard_free),
    .mshr_credit (mshr_rsv_valid_i),
    .wbb_credit  (wbb_rsv_valid_i),
    .data_credit (credit_ok_i),
    .pop_vec     (u_queue.pop_vec),
    .older_q     (u_queue.older_q)
);

bind hs_tag_select hs_maint_turn_props u_maint_turn_props (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .grant_any  (grant_any_i),
    .grant_np   (grant_np_i),
    .maint_issue(maint_issue_o),
    .queue_issue(u_queue.pop_any_i || u_queue.pop_np_i),
    .queue_any  (u_queue.any_valid_o),
    .queue_np   (u_queue.np_found_o)
);

bind hs_tag_queue hs_queue_pick_props u_queue_pick_props (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .valid_q        (valid_q),
    .older_q        (older_q),
    .lookup_ready   (lookup_ready),
    .lookup_np_ready(lookup_np_ready),
    .append_ready   (append_ready),
    .lookup_sel     (lookup_sel),
    .lookup_np_sel  (lookup_np_sel),
    .append_sel     (append_sel),
    .first_np_sel   (first_np_sel)
);

bind hs_tag_pipe hs_tag_file_props u_tag_file_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .mshr_valid  (mshr_valid_i),
    .mshr_line   (mshr_line_i),
    .replay_valid(replay_valid_i),
    .replay_rearm(replay_i.rearm),
    .replay_mshr (replay_i.mshr),
    .replay_line (replay_i.line),
    .rsv_valid   (mshr_rsv_valid_i),
    .rsv_idx     (mshr_rsv_idx_i),
    .alloc_valid (mshr_alloc_valid_o),
    .alloc       (mshr_alloc_o),
    .unrsv_valid (mshr_unrsv_valid_o),
    .unrsv       (mshr_unrsv_o),
    .flight_valid({
      g_bank[1].u_bank.valid_d_q,
      g_bank[1].u_bank.valid_c_q,
      g_bank[1].u_bank.valid_l_q,
      g_bank[0].u_bank.valid_d_q,
      g_bank[0].u_bank.valid_c_q,
      g_bank[0].u_bank.valid_l_q
    }),
    .flight_op({
      g_bank[1].u_bank.op_d_q,
      g_bank[1].u_bank.op_c_q,
      g_bank[1].u_bank.op_l_q,
      g_bank[0].u_bank.op_d_q,
      g_bank[0].u_bank.op_c_q,
      g_bank[0].u_bank.op_l_q
    })
);

bind hs_mshr_file hs_mshr_file_props u_mshr_file_props (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .valid_q       (valid_q),
    .line_q        (line_q),
    .alloc_valid_i (alloc_valid_i),
    .alloc_i       (alloc_i),
    .append_valid_i(append_valid_i),
    .append_i      (append_i),
    .replay_valid_o(replay_valid_o),
    .replay_o      (replay_o),
    .replay_ready_i(replay_ready_i),
    .commit_valid_i(commit_valid_i),
    .commit_i      (commit_i),
    .fetch_valid_o (fetch_valid_o),
    .fetch_mshr    (fetch_o.mshr),
    .fetch_ready_i (fetch_ready_i),
    .fetch_pend_q  (fetch_pend_q),
    .fill_valid_i  (fill_valid_i),
    .fill_ready_o  (fill_ready_o),
    .fill_mshr     (fill_i.mshr),
    .fill_beat     (fill_i.beat),
    .fill_done     (fill_done),
    .fill_done_mshr(fill_done_mshr),
    .state_q       (state_q),
    .waiting_q     (waiting_q)
);

bind hs_evict_wbb hs_evict_wbb_props u_evict_wbb_props (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_q  (valid_q),
    .valid_d  (valid_d),
    .aw_sent_q(aw_sent_q),
    .aw_issue (aw_issue),
    .aw_idx_o (aw_idx_o)
);

bind hs_evict hs_evict_props u_evict_props (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .aw_issue         (aw_issue),
    .owt_offer_idx    (owt_offer_idx),
    .m_awvalid_o      (m_awvalid_o),
    .m_awready_i      (m_awready_i),
    .aw_id            (m_awid_o[hs_pkg::OWT_IDX_W-1:0]),
    .aw_line          (m_awaddr_o[hs_pkg::ADDR_W-1:hs_pkg::OFFSET_W]),
    .owt_valid_o      (owt_valid_o),
    .owt_line_o       (owt_line_o),
    .retire           (retire),
    .retire_idx       (retire_idx),
    .wbb_valid_o      (wbb_valid_o),
    .wbb_line_o       (wbb_line_o),
    .owt_alloc_valid_o(owt_alloc_valid_o),
    .owt_alloc_wbb_o  (owt_alloc_wbb_o),
    .owt_alloc_idx_o  (owt_alloc_idx_o),
    .alloc_valid_i    (alloc_valid_i),
    .alloc_i          (alloc_i)
);

bind hs_ingress_wr hs_ingress_wr_props u_ingress_wr_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .free_q      (free_q),
    .done_q      (done_q),
    .wait_q      (wait_q),
    .b_fire      (b_fire),
    .b_pick_index(b_pick_index),
    .s_bvalid_o  (s_bvalid_o),
    .s_bready_i  (s_bready_i)
);

bind hs_ingress_rd hs_ingress_rd_props u_ingress_rd_props (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .eligible     (eligible),
    .valid_q      (valid_q),
    .rows_ready   (rows_ready),
    .wait_q       (wait_q),
    .pick_fire    (pick_fire),
    .pick_index   (pick_index),
    .issue        (issue),
    .burst_valid_q(burst_valid_q),
    .data_valid_q (data_valid_q),
    .hold_valid_q (hold_valid_q),
    .s_rvalid_o   (s_rvalid_o),
    .s_rready_i   (s_rready_i),
    .s_rlast_o    (s_rlast_o)
);

bind hs_steal_ctrl hs_steal_ctrl_props u_steal_ctrl_props (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .leader_reset  (cfg_i.leader_reset),
    .leader_min    (cfg_i.leader_min),
    .init_done_o   (init_done_o),
    .walk_state_q  (walk_state_q),
    .walk_policy_q (walk_policy_q),
    .wanted        (wanted),
    .taken         (taken),
    .leader_count_q(leader_count_q)
);

`endif
