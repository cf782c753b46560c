// Proof harness for the tag pipeline together with the MSHR file
//
// Both tag banks, their request queues, the issue arbiter and the MSHR file
// are real, so the issue rules themselves are what keep one line to one MSHR.
// Requests (atomics included), maintenance operations, configuration,
// prediction, ownership, WBB and OWT state are free. Memory fills, data-queue
// pops, the fetch handshake and the maintenance holds are constrained only as
// the memory port, the data array and the maintenance engine guarantee them.

module hs_fv_tag
  import hs_pkg::*;
  import hs_fv_pkg::*;
  import hs_tag_pkg::*;
(
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input hs_cfg_t                               cfg_i,
    input logic                                  cfg_drain_req_i,
    input logic             [ NUM_TAG_BANKS-1:0] req_valid_i,
    input hs_req_t          [ NUM_TAG_BANKS-1:0] req_i,
    input logic             [ NUM_TAG_BANKS-1:0] maint_valid_i,
    input hs_req_t          [ NUM_TAG_BANKS-1:0] maint_i,
    input logic             [ NUM_TAG_BANKS-1:0] maint_hold_i,
    input logic             [       NUM_WBB-1:0] wbb_valid_i,
    input hs_line_t         [       NUM_WBB-1:0] wbb_line_i,
    input logic             [       NUM_WBB-1:0] wbb_around_i,
    input logic             [       NUM_WBB-1:0] wbb_newest_i,
    input logic             [       NUM_OWT-1:0] owt_valid_i,
    input hs_line_t         [       NUM_OWT-1:0] owt_line_i,
    input logic                                  owt_alloc_valid_i,
    input hs_wbb_idx_t                           owt_alloc_wbb_i,
    input hs_owt_idx_t                           owt_alloc_idx_i,
    input logic             [ NUM_TAG_BANKS-1:0] wbb_rsv_valid_i,
    input hs_wbb_idx_t      [ NUM_TAG_BANKS-1:0] wbb_rsv_idx_i,
    input logic             [NUM_DATA_BANKS-1:0] dq_pop_i,
    input logic                                  pred_ready_i,
    input logic                                  pred_idle_i,
    input hs_pred_partial_t [  NUM_POLICIES-1:0] pred_partial_i,
    input hs_owner_t        [ NUM_TAG_BANKS-1:0] owner_i,
    input hs_policy_t       [DOMINANT_AHEAD-1:0] dominant_i,
    input logic                                  owner_init_done_i,
    input logic                                  fetch_ready_i,
    input logic                                  fill_valid_i,
    input hs_fill_beat_t                         fill_i,
    input logic                                  fill_op_ready_i
);

  // Tag pipeline
  logic                               init_done;
  logic                               drain_idle;
  logic           [NUM_TAG_BANKS-1:0] req_ready;
  logic           [NUM_TAG_BANKS-1:0] maint_issue;
  logic                               replay_valid;
  hs_req_t                            replay;
  logic                               replay_ready;
  logic                               replay_wait;
  logic           [    NUM_MSHRS-1:0] mshr_valid;
  hs_line_t       [    NUM_MSHRS-1:0] mshr_line;
  logic           [    NUM_MSHRS-1:0] mshr_holds_way;
  hs_way_t        [    NUM_MSHRS-1:0] mshr_way;
  logic           [    NUM_MSHRS-1:0] mshr_full;
  logic           [NUM_TAG_BANKS-1:0] mshr_append_valid;
  hs_append_t     [NUM_TAG_BANKS-1:0] mshr_append;
  logic           [NUM_TAG_BANKS-1:0] mshr_rsv_valid;
  hs_mshr_idx_t   [NUM_TAG_BANKS-1:0] mshr_rsv_idx;
  logic           [NUM_TAG_BANKS-1:0] mshr_take;
  logic           [NUM_TAG_BANKS-1:0] mshr_alloc_valid;
  hs_mshr_alloc_t [NUM_TAG_BANKS-1:0] mshr_alloc;
  logic           [NUM_TAG_BANKS-1:0] mshr_unrsv_valid;
  hs_mshr_idx_t   [NUM_TAG_BANKS-1:0] mshr_unrsv;
  logic           [NUM_TAG_BANKS-1:0] wbb_take;
  logic           [NUM_TAG_BANKS-1:0] wbb_alloc_valid;
  hs_wbb_alloc_t  [NUM_TAG_BANKS-1:0] wbb_alloc;
  logic           [NUM_TAG_BANKS-1:0] wbb_unrsv_valid;
  hs_wbb_idx_t    [NUM_TAG_BANKS-1:0] wbb_unrsv;
  logic           [NUM_TAG_BANKS-1:0] wbb_pin_valid;
  hs_wbb_idx_t    [NUM_TAG_BANKS-1:0] wbb_pin;
  logic           [NUM_TAG_BANKS-1:0] wbb_unpin_valid;
  hs_wbb_idx_t    [NUM_TAG_BANKS-1:0] wbb_unpin;
  logic           [NUM_TAG_BANKS-1:0] dop_valid;
  hs_dop_t        [NUM_TAG_BANKS-1:0] dop;
  logic           [NUM_TAG_BANKS-1:0] bresp_valid;
  hs_bresp_t      [NUM_TAG_BANKS-1:0] bresp;
  logic                               pred_valid;
  hs_pred_req_t                       pred_req;
  logic                               train_valid;
  hs_train_req_t                      train;
  logic           [NUM_TAG_BANKS-1:0] owner_rd_valid;
  hs_set_t        [NUM_TAG_BANKS-1:0] owner_rd_set;
  logic        [NUM_TAG_BANKS-1:0]    err_valid;
  hs_err_evt_t [NUM_TAG_BANKS-1:0]    err;
  logic           [NUM_TAG_BANKS-1:0] commit_valid;
  hs_commit_t     [NUM_TAG_BANKS-1:0] commit;

  hs_tag_pipe u_pipe (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cfg_i              (cfg_i),
      .init_done_o        (init_done),
      .cfg_drain_req_i    (cfg_drain_req_i),
      .cfg_drain_idle_o   (drain_idle),
      .req_valid_i        (req_valid_i),
      .req_i              (req_i),
      .req_ready_o        (req_ready),
      .replay_valid_i     (replay_valid),
      .replay_i           (replay),
      .replay_ready_o     (replay_ready),
      .replay_wait_o      (replay_wait),
      .maint_valid_i      (maint_valid_i),
      .maint_i            (maint_i),
      .maint_hold_i       (maint_hold_i),
      .maint_issue_o      (maint_issue),
      .mshr_valid_i       (mshr_valid),
      .mshr_line_i        (mshr_line),
      .mshr_holds_way_i   (mshr_holds_way),
      .mshr_way_i         (mshr_way),
      .mshr_full_i        (mshr_full),
      .mshr_rsv_valid_i   (mshr_rsv_valid),
      .mshr_rsv_idx_i     (mshr_rsv_idx),
      .mshr_take_o        (mshr_take),
      .mshr_alloc_valid_o (mshr_alloc_valid),
      .mshr_alloc_o       (mshr_alloc),
      .mshr_unrsv_valid_o (mshr_unrsv_valid),
      .mshr_unrsv_o       (mshr_unrsv),
      .mshr_append_valid_o(mshr_append_valid),
      .mshr_append_o      (mshr_append),
      .wbb_valid_i        (wbb_valid_i),
      .wbb_line_i         (wbb_line_i),
      .wbb_around_i       (wbb_around_i),
      .wbb_newest_i       (wbb_newest_i),
      .owt_valid_i        (owt_valid_i),
      .owt_line_i         (owt_line_i),
      .owt_alloc_valid_i  (owt_alloc_valid_i),
      .owt_alloc_wbb_i    (owt_alloc_wbb_i),
      .owt_alloc_idx_i    (owt_alloc_idx_i),
      .wbb_rsv_valid_i    (wbb_rsv_valid_i),
      .wbb_rsv_idx_i      (wbb_rsv_idx_i),
      .wbb_take_o         (wbb_take),
      .wbb_alloc_valid_o  (wbb_alloc_valid),
      .wbb_alloc_o        (wbb_alloc),
      .wbb_unrsv_valid_o  (wbb_unrsv_valid),
      .wbb_unrsv_o        (wbb_unrsv),
      .wbb_pin_valid_o    (wbb_pin_valid),
      .wbb_pin_o          (wbb_pin),
      .wbb_unpin_valid_o  (wbb_unpin_valid),
      .wbb_unpin_o        (wbb_unpin),
      .dop_valid_o        (dop_valid),
      .dop_o              (dop),
      .dq_pop_i           (dq_pop_i),
      .bresp_valid_o      (bresp_valid),
      .bresp_o            (bresp),
      .pred_valid_o       (pred_valid),
      .pred_req_o         (pred_req),
      .pred_ready_i       (pred_ready_i),
      .pred_idle_i        (pred_idle_i),
      .pred_partial_i     (pred_partial_i),
      .train_valid_o      (train_valid),
      .train_o            (train),
      .owner_rd_valid_o   (owner_rd_valid),
      .owner_rd_set_o     (owner_rd_set),
      .owner_i            (owner_i),
      .dominant_i         (dominant_i),
      .owner_init_done_i  (owner_init_done_i),
      .err_valid_o        (err_valid),
      .err_o              (err),
      .commit_valid_o     (commit_valid),
      .commit_o           (commit)
  );

  // MSHR file
  logic        fetch_valid;
  hs_fetch_t   fetch;
  logic        fill_ready;
  logic        fill_op_valid;
  hs_fill_op_t fill_op;
  logic        mshr_bresp_valid;
  hs_bresp_t   mshr_bresp;
  logic        mshr_err_valid;
  hs_err_evt_t mshr_err;

  hs_mshr_file u_mshr (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .mshr_valid_o    (mshr_valid),
      .mshr_line_o     (mshr_line),
      .mshr_holds_way_o(mshr_holds_way),
      .mshr_way_o      (mshr_way),
      .mshr_full_o     (mshr_full),
      .rsv_valid_o     (mshr_rsv_valid),
      .rsv_idx_o       (mshr_rsv_idx),
      .take_i          (mshr_take),
      .alloc_valid_i   (mshr_alloc_valid),
      .alloc_i         (mshr_alloc),
      .unrsv_valid_i   (mshr_unrsv_valid),
      .unrsv_i         (mshr_unrsv),
      .append_valid_i  (mshr_append_valid),
      .append_i        (mshr_append),
      .commit_valid_i  (commit_valid),
      .commit_i        (commit),
      .fetch_valid_o   (fetch_valid),
      .fetch_o         (fetch),
      .fetch_ready_i   (fetch_ready_i),
      .fill_valid_i    (fill_valid_i),
      .fill_i          (fill_i),
      .fill_ready_o    (fill_ready),
      .fill_op_valid_o (fill_op_valid),
      .fill_op_o       (fill_op),
      .fill_op_ready_i (fill_op_ready_i),
      .replay_valid_o  (replay_valid),
      .replay_o        (replay),
      .replay_ready_i  (replay_ready),
      .replay_wait_i   (replay_wait),
      .owt_valid_i     (owt_valid_i),
      .owt_line_i      (owt_line_i),
      .bresp_valid_o   (mshr_bresp_valid),
      .bresp_o         (mshr_bresp),
      .err_valid_o     (mshr_err_valid),
      .err_o           (mshr_err)
  );

  // Reset in the first cycle
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // Fetches accepted and fill beats returned, per MSHR
  logic [NUM_MSHRS-1:0]           fetched_q;
  logic [NUM_MSHRS-1:0][BEAT_W:0] beats_q;
  logic                           fill_take;
  logic                           fetch_take;

  assign fill_take  = fill_valid_i && fill_ready;
  assign fetch_take = fetch_valid && fetch_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetched_q <= '0;
      beats_q   <= '0;
    end else begin
      if (fetch_take) begin
        fetched_q[fetch.mshr] <= 1'b1;
        beats_q[fetch.mshr]   <= '0;
      end
      if (fill_take) begin
        beats_q[fill_i.mshr] <= beats_q[fill_i.mshr] + 1'b1;
        if (fill_i.beat == BEAT_W'(BEATS_PER_LINE - 1)) begin
          fetched_q[fill_i.mshr] <= 1'b0;
        end
      end
    end
  end

  // Data operations queued per data bank, so that pops match pushes
  localparam int unsigned DOP_CNT_W = 5;
  logic [NUM_DATA_BANKS-1:0][DOP_CNT_W-1:0] dops_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dops_q <= '0;
    end else begin
      for (int unsigned d = 0; d < NUM_DATA_BANKS; d++) begin
        logic pushed;
        pushed = 1'b0;
        for (int unsigned b = 0; b < NUM_TAG_BANKS; b++) begin
          pushed |= dop_valid[b] && (dop[b].set[1:0] == 2'(d));
        end
        dops_q[d] <= dops_q[d] + DOP_CNT_W'(pushed) - DOP_CNT_W'(dq_pop_i[d]);
      end
    end
  end

  // Environment. Request lines are kept to TAG_SPAN tags per set, which is
  // enough to fill every way and evict, and the configuration is held.
  localparam int unsigned TAG_SPAN_W = 3;

  hs_cfg_t                           cfg_q;
  logic                              fill_wait_q;
  hs_fill_beat_t                     fill_q;
  logic          [NUM_TAG_BANKS-1:0] maint_wait_q;
  hs_req_t       [NUM_TAG_BANKS-1:0] maint_q;

  always_ff @(posedge clk_i) begin
    cfg_q        <= cfg_i;
    fill_wait_q  <= rst_ni && fill_valid_i && !fill_ready;
    fill_q       <= fill_i;
    maint_wait_q <= rst_ni ? (maint_valid_i & ~maint_issue) : '0;
    maint_q      <= maint_i;
  end

  // Holds of the maintenance engine: by address the line waits for its MSHR,
  // a write-around entry and an OWT entry, by set and way the way waits for
  // an MSHR that fills it
  logic [NUM_TAG_BANKS-1:0] maint_must_hold;

  always_comb begin
    for (int unsigned b = 0; b < NUM_TAG_BANKS; b++) begin
      maint_must_hold[b] = 1'b0;
      if (!maint_i[b].maint.by_way) begin
        maint_must_hold[b] = owt_alloc_valid_i && wbb_valid_i[owt_alloc_wbb_i]
            && (wbb_line_i[owt_alloc_wbb_i] == maint_i[b].line);
        for (int unsigned m = 0; m < NUM_MSHRS; m++) begin
          maint_must_hold[b] |= mshr_valid[m] && (mshr_line[m] == maint_i[b].line);
        end
        for (int unsigned e = 0; e < NUM_WBB; e++) begin
          maint_must_hold[b] |= wbb_valid_i[e] && wbb_around_i[e]
              && (wbb_line_i[e] == maint_i[b].line);
        end
        for (int unsigned o = 0; o < NUM_OWT; o++) begin
          maint_must_hold[b] |= owt_valid_i[o] && (owt_line_i[o] == maint_i[b].line);
        end
      end else begin
        for (int unsigned m = 0; m < NUM_MSHRS; m++) begin
          maint_must_hold[b] |= mshr_holds_way[m]
              && (mshr_line[m][SET_W-1:0] == maint_i[b].line[SET_W-1:0])
              && (mshr_way[m] == maint_i[b].maint.way);
        end
      end
    end
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
    for (int unsigned b = 0; b < NUM_TAG_BANKS; b++) begin
      if (req_valid_i[b]) begin
        assume (req_i[b].line[0] == 1'(b));
        assume ((req_i[b].op == OP_READ) || (req_i[b].op == OP_WRITE) ||
                (req_i[b].op == OP_ATOMIC));
        assume (!req_i[b].replay && !req_i[b].merged && !req_i[b].rearm);
        assume (!req_i[b].from_fill && !req_i[b].fill_error);
        assume (req_i[b].line[LINE_W-1:SET_W+TAG_SPAN_W] == '0);
        if (req_i[b].op == OP_ATOMIC) begin
          assume ((req_i[b].beats != '0) && ((req_i[b].beats & (req_i[b].beats - 1'b1)) == '0));
          assume (!req_i[b].full_line);
        end
      end

      // Maintenance: one operation per bank, held until it issues
      if (maint_valid_i[b]) begin
        assume (maint_i[b].op == OP_MAINT);
        assume (maint_i[b].maint.kind != MAINT_NONE);
        assume (maint_i[b].line[0] == 1'(b));
        assume (!maint_i[b].replay && !maint_i[b].merged && !maint_i[b].rearm);
        assume (!maint_i[b].from_fill && !maint_i[b].fill_error);
        assume (maint_i[b].line[LINE_W-1:SET_W+TAG_SPAN_W] == '0);
        if (maint_i[b].maint.by_way) begin
          assume (maint_i[b].line[LINE_W-1:SET_W] == '0);
        end
        if (maint_must_hold[b]) begin
          assume (maint_hold_i[b]);
        end
      end
      if (maint_wait_q[b]) begin
        assume (maint_valid_i[b] && (maint_i[b] == maint_q[b]));
      end
    end
    if (!first_q) begin
      assume (cfg_i == cfg_q);
    end
    for (int unsigned d = 0; d < NUM_DATA_BANKS; d++) begin
      if (dq_pop_i[d]) begin
        assume (dops_q[d] != '0);
      end
    end
    if (fill_valid_i) begin
      assume (fetched_q[fill_i.mshr]);
      assume (32'(fill_i.beat) == 32'(beats_q[fill_i.mshr]));
    end
    if (fill_wait_q) begin
      assume (fill_valid_i && (fill_i == fill_q));
    end
  end

  // Properties. The induction task (HS_FV_TIMING) keeps only the commit
  // timing, because the other properties do not close by induction yet.

  // No two MSHRs hold one line
`ifndef HS_FV_TIMING
  mshr_line_unique :
  assert property (@(posedge clk_i) !rst_ni || !mshr_line_shared(mshr_valid, mshr_line));
`endif

  for (genvar b = 0; b < NUM_TAG_BANKS; b++) begin : g_bank
    logic [NUM_MSHRS-1:0] held;
    logic [BANK_SETS-1:0] row_ok;

    always_comb begin
      for (int unsigned m = 0; m < NUM_MSHRS; m++) begin
        held[m] = mshr_valid[m] && (mshr_line[m] == mshr_alloc[b].line);
      end
      for (int unsigned r = 0; r < BANK_SETS; r++) begin
        logic [STATE_W-1:0] stored;
        stored = u_pipe.g_bank[b].u_bank.u_state.g_flops.mem_q[r];
        row_ok[r] = is_permutation(hs_repl_row_t'(stored)) &&
            (stored[STATE_W-1-:NUM_WAYS] == repl_parity(hs_repl_row_t'(stored)));
      end
    end

`ifndef HS_FV_TIMING
    mshr_alloc_line_free :
    assert property (@(posedge clk_i) !rst_ni || !mshr_alloc_valid[b] || mshr_alloc[b].rearm
                     || (held == '0));
`endif

    // Recency rows, with good parity, once the bank's walk has written them.
    // A state write lands a cycle after its commit, so the walk's last row is
    // in place one cycle after the bank reports the walk done.
    logic walk_written_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        walk_written_q <= 1'b0;
      end else begin
        walk_written_q <= u_pipe.g_bank[b].u_bank.init_done_o;
      end
    end

`ifndef HS_FV_TIMING
    state_rows_permutation :
    assert property (@(posedge clk_i) !rst_ni || !walk_written_q || (row_ok == '1));
`endif

    // Issue to commit takes exactly PIPE_STAGES - 1 cycles
    logic    [HOLD_STAGES-1:0] issued_q;
    hs_line_t [HOLD_STAGES-1:0] issued_line_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        issued_q      <= '0;
        issued_line_q <= '0;
      end else begin
        issued_q      <= {issued_q[HOLD_STAGES-2:0], u_pipe.issue[b]};
        issued_line_q <= {issued_line_q[HOLD_STAGES-2:0], u_pipe.issue_req[b].line};
      end
    end

    commit_after_issue :
    assert property (@(posedge clk_i) !rst_ni || (commit_valid[b] == issued_q[HOLD_STAGES-1]));
    commit_line_issued :
    assert property (@(posedge clk_i) !rst_ni || !commit_valid[b]
                     || (commit[b].line == issued_line_q[HOLD_STAGES-1]));
  end

`ifndef HS_FV_TIMING
  mshr_alloc_banks_differ :
  assert property (@(posedge clk_i) !rst_ni || (mshr_alloc_valid != '1)
                   || (mshr_alloc[0].line != mshr_alloc[1].line));
`endif

  // Reachability
  two_mshrs_reached :
  cover property (@(posedge clk_i) rst_ni && ($countones(mshr_valid) >= 2));
  same_line_waits_reached :
  cover property (@(posedge clk_i) rst_ni && (mshr_valid != '0) && req_valid_i[0] && req_ready[0]
                  && (req_i[0].line == mshr_line[0]) && mshr_valid[0]);
  state_written_reached :
  cover property (@(posedge clk_i) rst_ni && commit_valid[1] && (commit[1].outcome == OUT_MISS));
  maint_commit_reached :
  cover property (@(posedge clk_i) rst_ni && commit_valid[0] && (commit[0].op == OP_MAINT));
  atomic_miss_reached :
  cover property (@(posedge clk_i) rst_ni && mshr_alloc_valid[1]
                  && (mshr_alloc[1].primary.op == OP_ATOMIC));

endmodule
