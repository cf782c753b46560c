// Maintenance engine: clean and invalidate by address or by set and way, and the full flush
//
// A register command becomes OP_MAINT requests offered to the tag banks beside
// their replays and queues. A flush walks way by way, each bank over its own
// sets, so both banks can take one operation per cycle. Completion waits for
// every commit and then for the B response of every writeback the operation
// covers, which we track by WBB index and, once its AW has gone, by OWT index.

module hs_maint
  import hs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Command from the registers
    input  logic          start_i,
    input  hs_maint_cmd_t cmd_i,
    output logic          done_o,
    output logic          error_o,

    // Requests to the tag banks
    output logic    [NUM_TAG_BANKS-1:0] req_valid_o,
    output hs_req_t [NUM_TAG_BANKS-1:0] req_o,
    output logic    [NUM_TAG_BANKS-1:0] req_hold_o,
    input  logic    [NUM_TAG_BANKS-1:0] req_issue_i,

    // MSHR state for the hold of each request
    input logic     [NUM_MSHRS-1:0] mshr_valid_i,
    input hs_line_t [NUM_MSHRS-1:0] mshr_line_i,
    input logic     [NUM_MSHRS-1:0] mshr_holds_way_i,
    input hs_way_t  [NUM_MSHRS-1:0] mshr_way_i,

    // Writeback state, allocations and B responses
    input logic          [      NUM_WBB-1:0] wbb_valid_i,
    input hs_line_t      [      NUM_WBB-1:0] wbb_line_i,
    input logic          [      NUM_WBB-1:0] wbb_around_i,
    input logic          [      NUM_OWT-1:0] owt_valid_i,
    input hs_line_t      [      NUM_OWT-1:0] owt_line_i,
    input logic                              owt_alloc_valid_i,
    input hs_wbb_idx_t                       owt_alloc_wbb_i,
    input hs_owt_idx_t                       owt_alloc_idx_i,
    input logic          [NUM_TAG_BANKS-1:0] wbb_alloc_valid_i,
    input hs_wbb_alloc_t [NUM_TAG_BANKS-1:0] wbb_alloc_i,
    input logic                              wbb_poison_valid_i,
    input hs_wbb_idx_t                       wbb_poison_idx_i,
    input logic                              b_valid_i,
    input hs_owt_idx_t                       b_idx_i,
    input hs_resp_e                          b_resp_i,

    // Commit record
    input logic       [NUM_TAG_BANKS-1:0] commit_valid_i,
    input hs_commit_t [NUM_TAG_BANKS-1:0] commit_i
);

  `include "hs_assert.svh"

  localparam int unsigned ROW_W = BANK_SET_W;
  localparam int unsigned OUTSTANDING_W = $clog2(NUM_TAG_BANKS * PIPE_STAGES + 1);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_ISSUE,
    ST_DRAIN
  } state_e;

  // Command and walk
  state_e                                       state_q;
  hs_maint_cmd_t                                cmd_q;
  logic          [NUM_TAG_BANKS-1:0]            walk_q;
  logic          [NUM_TAG_BANKS-1:0][ROW_W-1:0] row_q;
  hs_way_t       [NUM_TAG_BANKS-1:0]            way_q;
  logic          [OUTSTANDING_W-1:0]            outstanding_q;
  logic                                         first_q;
  logic                                         error_q;

  logic                                         flush;
  logic                                         cleans;

  assign flush  = cmd_q.mode == MAINT_FLUSH;
  assign cleans = flush || (cmd_q.kind == MAINT_CLEAN) || (cmd_q.kind == MAINT_CINV);

  // Requests. A single operation goes to the bank of its set.
  hs_set_t [NUM_TAG_BANKS-1:0] req_set;
  hs_way_t [NUM_TAG_BANKS-1:0] req_way;
  logic                        by_addr;

  assign by_addr = cmd_q.mode == MAINT_BY_ADDR;

  always_comb begin
    for (int b = 0; b < NUM_TAG_BANKS; b++) begin
      if (flush) begin
        req_set[b] = {row_q[b], 1'(b)};
        req_way[b] = way_q[b];
      end else begin
        req_set[b] = by_addr ? cmd_q.line[SET_W-1:0] : cmd_q.set;
        req_way[b] = by_addr ? '0 : cmd_q.way;
      end
      req_o[b]              = '0;
      req_o[b].op           = OP_MAINT;
      req_o[b].line         = by_addr ? cmd_q.line : hs_line_t'(req_set[b]);
      req_o[b].maint.kind   = flush ? MAINT_CINV : cmd_q.kind;
      req_o[b].maint.by_way = !by_addr;
      req_o[b].maint.way    = req_way[b];
      req_valid_o[b]        = (state_q == ST_ISSUE) && walk_q[b];
    end
  end

  // Holds. By address the line waits for its MSHR, a write-around and an
  // OWT entry, the last also in the cycle its AW goes out. By set and way the
  // way waits while an MSHR holds it.
  logic                     line_hold;
  logic [NUM_TAG_BANKS-1:0] way_hold;

  always_comb begin
    line_hold = owt_alloc_valid_i && wbb_valid_i[owt_alloc_wbb_i] &&
        (wbb_line_i[owt_alloc_wbb_i] == cmd_q.line);
    for (int m = 0; m < NUM_MSHRS; m++) begin
      line_hold |= mshr_valid_i[m] && (mshr_line_i[m] == cmd_q.line);
    end
    for (int e = 0; e < NUM_WBB; e++) begin
      line_hold |= wbb_valid_i[e] && wbb_around_i[e] && (wbb_line_i[e] == cmd_q.line);
    end
    for (int o = 0; o < NUM_OWT; o++) begin
      line_hold |= owt_valid_i[o] && (owt_line_i[o] == cmd_q.line);
    end
    for (int b = 0; b < NUM_TAG_BANKS; b++) begin
      way_hold[b] = 1'b0;
      for (int m = 0; m < NUM_MSHRS; m++) begin
        way_hold[b] |= mshr_holds_way_i[m] && (mshr_line_i[m][SET_W-1:0] == req_set[b])
            && (mshr_way_i[m] == req_way[b]);
      end
      req_hold_o[b] = by_addr ? line_hold : way_hold[b];
    end
  end

  // Commits of this operation. Only one operation runs at a time, so every
  // OP_MAINT commit is ours.
  logic [NUM_TAG_BANKS-1:0] maint_commit;
  logic [OUTSTANDING_W-1:0] issued;
  logic [OUTSTANDING_W-1:0] committed;

  always_comb begin
    issued    = '0;
    committed = '0;
    for (int b = 0; b < NUM_TAG_BANKS; b++) begin
      maint_commit[b] = commit_valid_i[b] && (commit_i[b].op == OP_MAINT);
      issued          = issued + OUTSTANDING_W'(req_issue_i[b]);
      committed       = committed + OUTSTANDING_W'(maint_commit[b]);
    end
  end

  // Walk and state
  logic                     walk_last;
  logic [NUM_TAG_BANKS-1:0] walk_end;
  logic                     tracking;
  logic                     done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= ST_IDLE;
      cmd_q         <= '0;
      walk_q        <= '0;
      row_q         <= '0;
      way_q         <= '0;
      outstanding_q <= '0;
      first_q       <= 1'b0;
    end else begin
      outstanding_q <= outstanding_q + issued - committed;
      first_q       <= start_i;
      if (start_i) begin
        state_q <= ST_ISSUE;
        cmd_q   <= cmd_i;
        row_q   <= '0;
        way_q   <= '0;
        for (int b = 0; b < NUM_TAG_BANKS; b++) begin
          if (cmd_i.mode == MAINT_FLUSH) begin
            walk_q[b] <= 1'b1;
          end else if (cmd_i.mode == MAINT_BY_ADDR) begin
            walk_q[b] <= cmd_i.line[0] == 1'(b);
          end else begin
            walk_q[b] <= cmd_i.set[0] == 1'(b);
          end
        end
      end else begin
        for (int b = 0; b < NUM_TAG_BANKS; b++) begin
          if (req_issue_i[b]) begin
            row_q[b] <= row_q[b] + 1'b1;
            if (row_q[b] == '1) begin
              way_q[b] <= way_q[b] + 1'b1;
            end
            if (walk_end[b]) begin
              walk_q[b] <= 1'b0;
            end
          end
        end
        if ((state_q == ST_ISSUE) && walk_last) begin
          state_q <= ST_DRAIN;
        end else if (done) begin
          state_q <= ST_IDLE;
        end
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_TAG_BANKS; b++) begin
      walk_end[b] = req_issue_i[b] && (!flush || ((row_q[b] == '1) && (way_q[b] == '1)));
    end
  end

  assign walk_last = (walk_q & ~walk_end) == '0;

  // Tracked writebacks. A flush tracks what is in flight at its start and
  // every allocation up to its last commit. A single clean tracks its own
  // allocation and, one cycle after its commit, every entry of its line.
  // The AW that moves a WBB entry into the OWT is taken a cycle late, from
  // registers, because it comes out of the memory port's arbiter. The entry
  // is still valid in the WBB then, and its B cannot come before the cycle
  // after, so tracking, poison and completion see the same writebacks.
  logic                   aw_valid_q;
  hs_wbb_idx_t            aw_wbb_q;
  hs_owt_idx_t            aw_owt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_wbb_q   <= '0;
      aw_owt_q   <= '0;
    end else begin
      aw_valid_q <= owt_alloc_valid_i;
      aw_wbb_q   <= owt_alloc_wbb_i;
      aw_owt_q   <= owt_alloc_idx_i;
    end
  end

  logic                   compare_q;
  hs_line_t               compare_line_q;
  logic     [NUM_WBB-1:0] wbb_track_q;
  logic     [NUM_OWT-1:0] owt_track_q;
  logic     [NUM_WBB-1:0] wbb_new;
  logic     [NUM_OWT-1:0] owt_new;
  logic     [NUM_WBB-1:0] wbb_held;
  logic                   compare_d;
  hs_line_t               compare_line_d;
  logic                   b_error;

  assign tracking = flush && ((state_q == ST_ISSUE) || ((state_q == ST_DRAIN) && (outstanding_q != '0)));

  always_comb begin
    compare_d      = 1'b0;
    compare_line_d = '0;
    wbb_new        = '0;
    owt_new        = '0;

    for (int b = 0; b < NUM_TAG_BANKS; b++) begin
      if (wbb_alloc_valid_i[b] && (tracking || (maint_commit[b] && cleans))) begin
        wbb_new[wbb_alloc_i[b].idx] = 1'b1;
      end
      if (maint_commit[b] && cleans && !flush && (by_addr || commit_i[b].victim_valid)) begin
        compare_d      = 1'b1;
        compare_line_d = by_addr ? commit_i[b].line : commit_i[b].victim_line;
      end
    end

    if (first_q && flush) begin
      wbb_new |= wbb_valid_i;
      owt_new |= owt_valid_i;
    end

    if (compare_q) begin
      for (int e = 0; e < NUM_WBB; e++) begin
        wbb_new[e] |= wbb_valid_i[e] && (wbb_line_i[e] == compare_line_q);
      end
      for (int o = 0; o < NUM_OWT; o++) begin
        owt_new[o] |= owt_valid_i[o] && (owt_line_i[o] == compare_line_q);
      end
    end

    // An entry whose AW went out in the cycle before is followed into the OWT
    wbb_held = wbb_track_q | wbb_new;
    if (aw_valid_q && wbb_held[aw_wbb_q]) begin
      owt_new[aw_owt_q] = 1'b1;
    end
  end

  assign b_error = b_valid_i && ((b_resp_i == RESP_SLVERR) || (b_resp_i == RESP_DECERR)) &&
      (owt_track_q[b_idx_i] || owt_new[b_idx_i]);

  // Poisoned writebacks. A readout with a double-bit error marks its WBB
  // entry, and the mark follows the entry into the OWT at its AW. A covered
  // writeback that is poisoned never puts its data in memory, so it fails
  // the operation like an error response.
  logic [NUM_WBB-1:0] wbb_poison_q;
  logic [NUM_OWT-1:0] owt_poison_q;
  logic [NUM_WBB-1:0] wbb_poison_now;
  logic [NUM_OWT-1:0] owt_poison_now;
  logic [NUM_WBB-1:0] wbb_fresh;
  logic               poison_error;

  always_comb begin
    wbb_fresh = '0;
    for (int b = 0; b < NUM_TAG_BANKS; b++) begin
      if (wbb_alloc_valid_i[b]) begin
        wbb_fresh[wbb_alloc_i[b].idx] = 1'b1;
      end
    end
    wbb_poison_now = wbb_poison_q & ~wbb_fresh;
    if (wbb_poison_valid_i) begin
      wbb_poison_now[wbb_poison_idx_i] = 1'b1;
    end
    owt_poison_now = owt_poison_q;
    if (aw_valid_q) begin
      owt_poison_now[aw_owt_q] = wbb_poison_now[aw_wbb_q];
    end
  end

  assign poison_error = ((wbb_held & wbb_poison_now) != '0) ||
      (((owt_track_q | owt_new) & owt_poison_now) != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wbb_poison_q <= '0;
      owt_poison_q <= '0;
    end else begin
      wbb_poison_q <= wbb_poison_now;
      owt_poison_q <= owt_poison_now;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compare_q      <= 1'b0;
      compare_line_q <= '0;
      wbb_track_q    <= '0;
      owt_track_q    <= '0;
      error_q        <= 1'b0;
    end else begin
      compare_q      <= compare_d;
      compare_line_q <= compare_line_d;
      wbb_track_q    <= (wbb_track_q & wbb_valid_i) | wbb_new;
      owt_track_q    <= (owt_track_q & owt_valid_i) | owt_new;
      if (start_i) begin
        error_q <= 1'b0;
      end else if ((state_q != ST_IDLE) && (b_error || poison_error)) begin
        error_q <= 1'b1;
      end
    end
  end

  // Completion
  logic pending_writebacks;

  assign pending_writebacks = ((wbb_track_q & wbb_valid_i) != '0) ||
      ((owt_track_q & owt_valid_i) != '0);
  assign done = (state_q == ST_DRAIN) && (walk_q == '0) && (outstanding_q == '0) && !compare_q &&
      !pending_writebacks;

  assign done_o = done;
  assign error_o = error_q;

  // Assertions
  `HS_ASSERT(start_when_idle, start_i |-> (state_q == ST_IDLE))
  `HS_ASSERT(issue_offered, (req_issue_i & ~req_valid_o) == '0)
  `HS_ASSERT(issue_not_held, (req_issue_i & req_hold_o) == '0)
  `HS_ASSERT(commit_outstanding, 32'(committed) <= 32'(outstanding_q))
  `HS_ASSERT(no_commit_idle, (state_q == ST_IDLE) |-> (committed == '0))
  `HS_ASSERT(drain_after_walk, (state_q == ST_DRAIN) |-> (walk_q == '0))
  `HS_ASSERT(single_one_bank, (state_q == ST_ISSUE) && !flush |-> $onehot0(walk_q))
  `HS_ASSERT(error_needs_tracking, b_error |-> (state_q != ST_IDLE))
  `HS_ASSERT(poison_to_held_entry, wbb_poison_valid_i |-> !wbb_fresh[wbb_poison_idx_i])
  `HS_ASSERT(aw_entry_kept, aw_valid_q |-> (wbb_valid_i[aw_wbb_q] && !wbb_fresh[aw_wbb_q]))
  `HS_ASSERT(aw_no_early_b, (aw_valid_q && b_valid_i) |-> (b_idx_i != aw_owt_q))
  `HS_ASSERT_KNOWN(done_known, done_o)

endmodule
