// Tag pipeline: two set-interleaved banks, issue checks, tag and state arrays
//
// Set bit 0 selects the bank. Each bank runs its own queue and five stages,
// and this level routes MSHR replays, keeps the two banks to one predicted
// operation per cycle and merges their prediction, training and error ports.
// Both banks may commit in one cycle, and bank 0 then comes first.

module hs_tag_pipe
  import hs_pkg::*;
(
    input  logic    clk_i,
    input  logic    rst_ni,
    input  hs_cfg_t cfg_i,
    output logic    init_done_o,
    input  logic    cfg_drain_req_i,
    output logic    cfg_drain_idle_o,

    // Requests from the ingress
    input logic [NUM_TAG_BANKS-1:0] req_valid_i,
    input hs_req_t [NUM_TAG_BANKS-1:0] req_i,
    output logic [NUM_TAG_BANKS-1:0] req_ready_o,

    // Replays and invalidates from the MSHR file
    input  logic    replay_valid_i,
    input  hs_req_t replay_i,
    output logic    replay_ready_o,
    output logic    replay_wait_o,

    // WBB and OWT entries that hold the replay's line, kept by the MSHR file
    input logic [NUM_WBB-1:0] replay_wbb_i,
    input logic [NUM_OWT-1:0] replay_owt_i,

    // Maintenance operations, one offer per bank
    input  logic    [NUM_TAG_BANKS-1:0] maint_valid_i,
    input  hs_req_t [NUM_TAG_BANKS-1:0] maint_i,
    input  logic    [NUM_TAG_BANKS-1:0] maint_hold_i,
    output logic    [NUM_TAG_BANKS-1:0] maint_issue_o,

    // MSHR state for the issue checks and pending-way masks
    input logic     [NUM_MSHRS-1:0] mshr_valid_i,
    input hs_line_t [NUM_MSHRS-1:0] mshr_line_i,
    input logic     [NUM_MSHRS-1:0] mshr_holds_way_i,
    input hs_way_t  [NUM_MSHRS-1:0] mshr_way_i,
    input logic     [NUM_MSHRS-1:0] mshr_full_i,

    // MSHR reservation at issue, allocation or return at commit
    input logic [NUM_TAG_BANKS-1:0] mshr_rsv_valid_i,
    input hs_mshr_idx_t [NUM_TAG_BANKS-1:0] mshr_rsv_idx_i,
    output logic [NUM_TAG_BANKS-1:0] mshr_take_o,
    output logic [NUM_TAG_BANKS-1:0] mshr_alloc_valid_o,
    output hs_mshr_alloc_t [NUM_TAG_BANKS-1:0] mshr_alloc_o,
    output logic [NUM_TAG_BANKS-1:0] mshr_unrsv_valid_o,
    output hs_mshr_idx_t [NUM_TAG_BANKS-1:0] mshr_unrsv_o,

    // Appends of queued requests to live MSHRs, one per bank
    output logic [NUM_TAG_BANKS-1:0] mshr_append_valid_o,
    output hs_append_t [NUM_TAG_BANKS-1:0] mshr_append_o,

    // WBB and outstanding-write state
    input logic        [NUM_WBB-1:0] wbb_valid_i,
    input hs_line_t    [NUM_WBB-1:0] wbb_line_i,
    input logic        [NUM_WBB-1:0] wbb_around_i,
    input logic        [NUM_WBB-1:0] wbb_newest_i,
    input logic        [NUM_OWT-1:0] owt_valid_i,
    input hs_line_t    [NUM_OWT-1:0] owt_line_i,
    input logic                      owt_alloc_valid_i,
    input hs_wbb_idx_t               owt_alloc_wbb_i,
    input hs_owt_idx_t               owt_alloc_idx_i,
    input logic        [NUM_OWT-1:0] owt_retire_i,

    // WBB reservation, allocation, forward pins
    input logic [NUM_TAG_BANKS-1:0] wbb_rsv_valid_i,
    input hs_wbb_idx_t [NUM_TAG_BANKS-1:0] wbb_rsv_idx_i,
    output logic [NUM_TAG_BANKS-1:0] wbb_take_o,
    output logic [NUM_TAG_BANKS-1:0] wbb_alloc_valid_o,
    output hs_wbb_alloc_t [NUM_TAG_BANKS-1:0] wbb_alloc_o,
    output logic [NUM_TAG_BANKS-1:0] wbb_unrsv_valid_o,
    output hs_wbb_idx_t [NUM_TAG_BANKS-1:0] wbb_unrsv_o,
    output logic [NUM_TAG_BANKS-1:0] wbb_pin_valid_o,
    output hs_wbb_idx_t [NUM_TAG_BANKS-1:0] wbb_pin_o,
    output logic [NUM_TAG_BANKS-1:0] wbb_unpin_valid_o,
    output hs_wbb_idx_t [NUM_TAG_BANKS-1:0] wbb_unpin_o,

    // Data array operations; tag bank b feeds data banks b and b + 2
    output logic [NUM_TAG_BANKS-1:0] dop_valid_o,
    output hs_dop_t [NUM_TAG_BANKS-1:0] dop_o,
    input logic [NUM_DATA_BANKS-1:0] dq_pop_i,

    // Write responses to the ingress
    output logic [NUM_TAG_BANKS-1:0] bresp_valid_o,
    output hs_bresp_t [NUM_TAG_BANKS-1:0] bresp_o,

    // Prediction engine: request at issue, partial sums in decide, training at commit
    output logic                                pred_valid_o,
    output hs_pred_req_t                        pred_req_o,
    input  logic                                pred_ready_i,
    input  logic                                pred_idle_i,
    input  hs_pred_partial_t [NUM_POLICIES-1:0] pred_partial_i,
    output logic                                train_valid_o,
    output hs_train_req_t                       train_o,

    // Set ownership, read at lookup and returned in check
    output logic       [ NUM_TAG_BANKS-1:0] owner_rd_valid_o,
    output hs_set_t    [ NUM_TAG_BANKS-1:0] owner_rd_set_o,
    input  hs_owner_t  [ NUM_TAG_BANKS-1:0] owner_i,
    input  hs_policy_t [DOMINANT_AHEAD-1:0] dominant_i,
    input  logic                            owner_init_done_i,

    // Error events and the commit record
    output logic        [NUM_TAG_BANKS-1:0] err_valid_o,
    output hs_err_evt_t [NUM_TAG_BANKS-1:0] err_o,
    output logic        [NUM_TAG_BANKS-1:0] commit_valid_o,
    output hs_commit_t  [NUM_TAG_BANKS-1:0] commit_o
);

  `include "hs_assert.svh"

  // Issue enable and start-up
  logic [NUM_TAG_BANKS-1:0] bank_init_done;
  logic [NUM_TAG_BANKS-1:0] bank_idle;
  logic                     issue_en;

  assign init_done_o      = &bank_init_done;
  assign issue_en         = init_done_o && owner_init_done_i && !cfg_drain_req_i;
  assign cfg_drain_idle_o = (&bank_idle) && pred_idle_i;

  // Replay routing and the prediction slot
  logic                            replay_hold;
  logic                            replay_wait;
  logic                            replay_pin_valid;
  hs_wbb_idx_t                     replay_pin;
  logic        [NUM_TAG_BANKS-1:0] replay_issue;
  logic        [NUM_TAG_BANKS-1:0] any_valid;
  logic        [NUM_TAG_BANKS-1:0] any_pred;
  logic        [NUM_TAG_BANKS-1:0] any_replay;
  logic        [NUM_TAG_BANKS-1:0] np_valid;
  logic        [NUM_TAG_BANKS-1:0] lookup_closing;
  logic        [NUM_TAG_BANKS-1:0] grant_any;
  logic        [NUM_TAG_BANKS-1:0] grant_np;
  logic        [NUM_TAG_BANKS-1:0] issue;
  hs_req_t     [NUM_TAG_BANKS-1:0] issue_req;

  hs_tag_issue u_issue (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .replay_wbb_i      (replay_wbb_i),
      .replay_owt_i      (replay_owt_i),
      .wbb_valid_i       (wbb_valid_i),
      .wbb_around_i      (wbb_around_i),
      .wbb_newest_i      (wbb_newest_i),
      .owt_valid_i       (owt_valid_i),
      .replay_hold_o     (replay_hold),
      .replay_wait_o     (replay_wait),
      .replay_pin_valid_o(replay_pin_valid),
      .replay_pin_o      (replay_pin),
      .any_valid_i       (any_valid),
      .any_pred_i        (any_pred),
      .any_replay_i      (any_replay),
      .np_valid_i        (np_valid),
      .lookup_closing_i  (lookup_closing),
      .grant_any_o       (grant_any),
      .grant_np_o        (grant_np)
  );

  assign replay_ready_o = |replay_issue;

  // A replay held by a live write of its line gives way at the port
  assign replay_wait_o  = replay_valid_i && replay_wait;

`ifndef HS_NO_ASSERT
  // The replay's kept entries give what a full search now would
  logic [NUM_WBB-1:0] replay_search_wbb;
  logic [NUM_OWT-1:0] replay_search_owt;

  always_comb begin
    for (int unsigned e = 0; e < NUM_WBB; e++) begin
      replay_search_wbb[e] = wbb_valid_i[e] && (wbb_line_i[e] == replay_i.line);
    end
    for (int unsigned o = 0; o < NUM_OWT; o++) begin
      replay_search_owt[o] = owt_valid_i[o] && (owt_line_i[o] == replay_i.line);
    end
  end

  `HS_ASSERT(replay_wbb_exact,
             replay_valid_i |-> ((replay_wbb_i & wbb_valid_i) == replay_search_wbb))
  `HS_ASSERT(replay_owt_exact,
             replay_valid_i |-> ((replay_owt_i & owt_valid_i) == replay_search_owt))

  // The replay is reported waiting exactly while a write of its line is in
  // the WBB as a write-around or in the OWT
  logic replay_search_write;

  assign replay_search_write = ((replay_search_wbb & wbb_around_i) != '0) ||
      (replay_search_owt != '0);

  `HS_ASSERT(replay_wait_exact, replay_wait_o == (replay_valid_i && replay_search_write))
`endif

  // Banks
  logic          [NUM_TAG_BANKS-1:0] train_valid;
  hs_train_req_t [NUM_TAG_BANKS-1:0] train;
  logic          [NUM_TAG_BANKS-1:0] err_valid;
  hs_err_evt_t   [NUM_TAG_BANKS-1:0] err;

  // Dominant policy by commit order: bank 1's operation in decide commits
  // second when bank 0 also has one there
  logic          [NUM_TAG_BANKS-1:0] decide_valid;
  hs_policy_t    [NUM_TAG_BANKS-1:0] bank_dominant;

  assign bank_dominant[0] = dominant_i[0];
  assign bank_dominant[1] = decide_valid[0] ? dominant_i[1] : dominant_i[0];

  logic unused_decide_valid;
  assign unused_decide_valid = decide_valid[1];

  for (genvar b = 0; b < NUM_TAG_BANKS; b++) begin : g_bank
    logic [hs_tag_pkg::BANK_DQ-1:0] dq_pop;

    // Tag bank b feeds data banks b and b + 2
    for (genvar k = 0; k < hs_tag_pkg::BANK_DQ; k++) begin : g_dq
      assign dq_pop[k] = dq_pop_i[k*NUM_TAG_BANKS+b];
    end

    hs_tag_bank #(
        .BANK(b)
    ) u_bank (
        .clk_i              (clk_i),
        .rst_ni             (rst_ni),
        .cfg_i              (cfg_i),
        .init_done_o        (bank_init_done[b]),
        .open_i             (init_done_o),
        .issue_en_i         (issue_en),
        .idle_o             (bank_idle[b]),
        .req_valid_i        (req_valid_i[b]),
        .req_i              (req_i[b]),
        .req_ready_o        (req_ready_o[b]),
        .replay_valid_i     (replay_valid_i),
        .replay_i           (replay_i),
        .replay_hold_i      (replay_hold),
        .replay_pin_valid_i (replay_pin_valid),
        .replay_pin_i       (replay_pin),
        .replay_issue_o     (replay_issue[b]),
        .maint_valid_i      (maint_valid_i[b]),
        .maint_i            (maint_i[b]),
        .maint_hold_i       (maint_hold_i[b]),
        .maint_issue_o      (maint_issue_o[b]),
        .any_valid_o        (any_valid[b]),
        .any_pred_o         (any_pred[b]),
        .any_replay_o       (any_replay[b]),
        .np_valid_o         (np_valid[b]),
        .grant_any_i        (grant_any[b]),
        .grant_np_i         (grant_np[b]),
        .issue_o            (issue[b]),
        .issue_req_o        (issue_req[b]),
        .mshr_valid_i       (mshr_valid_i),
        .mshr_full_i        (mshr_full_i),
        .mshr_line_i        (mshr_line_i),
        .mshr_holds_way_i   (mshr_holds_way_i),
        .mshr_way_i         (mshr_way_i),
        .wbb_valid_i        (wbb_valid_i),
        .wbb_line_i         (wbb_line_i),
        .wbb_around_i       (wbb_around_i),
        .wbb_newest_i       (wbb_newest_i),
        .owt_valid_i        (owt_valid_i),
        .owt_line_i         (owt_line_i),
        .owt_alloc_valid_i  (owt_alloc_valid_i),
        .owt_alloc_wbb_i    (owt_alloc_wbb_i),
        .owt_alloc_idx_i    (owt_alloc_idx_i),
        .owt_retire_i       (owt_retire_i),
        .mshr_rsv_valid_i   (mshr_rsv_valid_i[b]),
        .mshr_rsv_idx_i     (mshr_rsv_idx_i[b]),
        .mshr_take_o        (mshr_take_o[b]),
        .mshr_alloc_valid_o (mshr_alloc_valid_o[b]),
        .mshr_alloc_o       (mshr_alloc_o[b]),
        .mshr_unrsv_valid_o (mshr_unrsv_valid_o[b]),
        .mshr_unrsv_o       (mshr_unrsv_o[b]),
        .mshr_append_valid_o(mshr_append_valid_o[b]),
        .mshr_append_o      (mshr_append_o[b]),
        .wbb_rsv_valid_i    (wbb_rsv_valid_i[b]),
        .wbb_rsv_idx_i      (wbb_rsv_idx_i[b]),
        .wbb_take_o         (wbb_take_o[b]),
        .wbb_alloc_valid_o  (wbb_alloc_valid_o[b]),
        .wbb_alloc_o        (wbb_alloc_o[b]),
        .wbb_unrsv_valid_o  (wbb_unrsv_valid_o[b]),
        .wbb_unrsv_o        (wbb_unrsv_o[b]),
        .wbb_pin_valid_o    (wbb_pin_valid_o[b]),
        .wbb_pin_o          (wbb_pin_o[b]),
        .wbb_unpin_valid_o  (wbb_unpin_valid_o[b]),
        .wbb_unpin_o        (wbb_unpin_o[b]),
        .dop_valid_o        (dop_valid_o[b]),
        .dop_o              (dop_o[b]),
        .dq_pop_i           (dq_pop),
        .bresp_valid_o      (bresp_valid_o[b]),
        .bresp_o            (bresp_o[b]),
        .pred_ready_i       (pred_ready_i),
        .pred_partial_i     (pred_partial_i),
        .train_valid_o      (train_valid[b]),
        .train_o            (train[b]),
        .owner_rd_valid_o   (owner_rd_valid_o[b]),
        .owner_rd_set_o     (owner_rd_set_o[b]),
        .owner_i            (owner_i[b]),
        .dominant_i         (bank_dominant[b]),
        .decide_valid_o     (decide_valid[b]),
        .lookup_closing_o   (lookup_closing[b]),
        .err_valid_o        (err_valid[b]),
        .err_o              (err[b]),
        .commit_valid_o     (commit_valid_o[b]),
        .commit_o           (commit_o[b])
    );
  end

  // Prediction request of the one predicted issue. Only a granted best
  // candidate can be predicted, and the grant picks it last.
  logic [NUM_TAG_BANKS-1:0] issue_pred;
  logic                     pred_bank;

  assign issue_pred = grant_any & any_pred;
  assign pred_bank  = issue_pred[1];

  always_comb begin
    pred_req_o        = '0;
    pred_req_o.pc     = issue_req[pred_bank].pc;
    pred_req_o.line   = issue_req[pred_bank].line;
    pred_req_o.offset = issue_req[pred_bank].offset;
  end

  assign pred_valid_o = |issue_pred;

  // The banks' issue flags are only checked against the grant
  logic unused_issue;
  assign unused_issue  = ^issue;

  // Training request of the one predicted commit
  assign train_valid_o = |train_valid;
  assign train_o       = train_valid[0] ? train[0] : train[1];

  // Error events, both banks straight to the register file
  assign err_valid_o   = err_valid;
  assign err_o         = err;

  // Assertions
  `HS_ASSERT_INIT(two_banks, NUM_TAG_BANKS == 2)
  `HS_ASSERT(one_predicted_issue, $onehot0(issue_pred))
  `HS_ASSERT(pred_issue_exact, issue_pred == {issue[1] && hs_tag_pkg::req_predicted(issue_req[1]
             ), issue[0] && hs_tag_pkg::req_predicted(issue_req[0])})
  `HS_ASSERT(one_predicted_commit, $onehot0(train_valid))
  `HS_ASSERT(pred_issue_ready, pred_valid_o |-> pred_ready_i)
  `HS_ASSERT(no_issue_in_drain, cfg_drain_req_i |-> (issue == '0))
  `HS_ASSERT(replay_to_one_bank, $onehot0(replay_issue))
  `HS_ASSERT(maint_not_with_replay, (maint_issue_o & replay_issue) == '0)
  `HS_ASSERT(no_maint_in_drain, cfg_drain_req_i |-> (maint_issue_o == '0))
  `HS_ASSERT_KNOWN(commit_valid_known, commit_valid_o)
  `HS_ASSERT_KNOWN(req_ready_known, req_ready_o)

`ifndef HS_NO_ASSERT
  // A replay's line is held by its own MSHR and no other
  logic replay_other_mshr;

  always_comb begin
    replay_other_mshr = 1'b0;
    for (int m = 0; m < NUM_MSHRS; m++) begin
      if (mshr_valid_i[m] && (mshr_line_i[m] == replay_i.line)
          && (hs_mshr_idx_t'(m) != replay_i.mshr)) begin
        replay_other_mshr = 1'b1;
      end
    end
  end

  `HS_ASSERT(replay_own_mshr, replay_valid_i |-> !replay_other_mshr)

  // Only the bank of a line appends to its MSHR, so two appends of one cycle
  // go to two MSHRs
  `HS_ASSERT(appends_differ,
             (mshr_append_valid_o == '1) |-> (mshr_append_o[0].mshr != mshr_append_o[1].mshr))
`endif

endmodule
