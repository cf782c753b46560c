// Proof harness for the tag pipeline together with the MSHR file
//
// Both tag banks, their request queues, the issue arbiter and the MSHR file
// are real, so the issue rules themselves are what keep one line to one MSHR.
// Requests (atomics included), maintenance operations, configuration,
// prediction, ownership, WBB and OWT state are free. Memory fills, data-queue
// pops, the fetch handshake and the maintenance holds are constrained only as
// the memory port, the data array and the maintenance engine guarantee them.
// Built with HS_FV_BANKS, the harness leaves the MSHR file out and takes its
// outputs as free inputs, which the lines task constrains by the file's
// guarantees to the pipeline.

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
    input logic             [       NUM_OWT-1:0] owt_retire_i,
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
`ifdef HS_FV_BANKS
    input logic             [     NUM_MSHRS-1:0] mshr_valid_i,
    input hs_line_t         [     NUM_MSHRS-1:0] mshr_line_i,
    input logic             [     NUM_MSHRS-1:0] mshr_holds_way_i,
    input hs_way_t          [     NUM_MSHRS-1:0] mshr_way_i,
    input logic             [     NUM_MSHRS-1:0] mshr_full_i,
    input logic             [ NUM_TAG_BANKS-1:0] mshr_rsv_valid_i,
    input hs_mshr_idx_t     [ NUM_TAG_BANKS-1:0] mshr_rsv_idx_i,
    input logic                                  replay_valid_i,
    input hs_req_t                               replay_i,
    input logic                                  track_i,
    input logic                                  track_bank_i,
`endif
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
  logic           [      NUM_WBB-1:0] replay_wbb;
  logic           [      NUM_OWT-1:0] replay_owt;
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
  logic           [NUM_TAG_BANKS-1:0] err_valid;
  hs_err_evt_t    [NUM_TAG_BANKS-1:0] err;
  logic           [NUM_TAG_BANKS-1:0] commit_valid;
  hs_commit_t     [NUM_TAG_BANKS-1:0] commit;

  // Request lines are kept to a few tags per set, which is enough to fill
  // every way and evict. The queue budget needs only two lines per set.
`ifdef HS_FV_QUEUE
  localparam int unsigned TAG_SPAN_W = 1;
`else
  localparam int unsigned TAG_SPAN_W = 3;
`endif

  // Requests. The bank harness drops the fields that only the data path and
  // the predictor read, so the queues keep no state for them.
  hs_req_t [NUM_TAG_BANKS-1:0] req;
  hs_req_t                     replay_req;

  always_comb begin
    req        = req_i;
    replay_req = replay;
`ifdef HS_FV_BANKS
    for (int unsigned b = 0; b < NUM_TAG_BANKS; b++) begin
      req[b].line[LINE_W-1:SET_W+TAG_SPAN_W] = '0;
      req[b].offset = '0;
      req[b].rdb_row = '0;
      req[b].wslot = '0;
      req[b].pc = '0;
    end
    replay_req.line[LINE_W-1:SET_W+TAG_SPAN_W] = '0;
    replay_req.offset = '0;
    replay_req.rdb_row = '0;
    replay_req.wslot = '0;
    replay_req.pc = '0;
`endif
  end

  hs_tag_pipe u_pipe (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cfg_i              (cfg_i),
      .init_done_o        (init_done),
      .cfg_drain_req_i    (cfg_drain_req_i),
      .cfg_drain_idle_o   (drain_idle),
      .req_valid_i        (req_valid_i),
      .req_i              (req),
      .req_ready_o        (req_ready),
      .replay_valid_i     (replay_valid),
      .replay_i           (replay_req),
      .replay_ready_o     (replay_ready),
      .replay_wait_o      (replay_wait),
      .replay_wbb_i       (replay_wbb),
      .replay_owt_i       (replay_owt),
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
      .owt_retire_i       (owt_retire_i),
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

`ifdef HS_FV_BANKS
  // MSHR file state and replays are free
  assign mshr_valid     = mshr_valid_i;
  assign mshr_line      = mshr_line_i;
  assign mshr_holds_way = mshr_holds_way_i;
  assign mshr_way       = mshr_way_i;
  assign mshr_full      = mshr_full_i;
  assign mshr_rsv_valid = mshr_rsv_valid_i;
  assign mshr_rsv_idx   = mshr_rsv_idx_i;
  assign replay_valid   = replay_valid_i;
  assign replay         = replay_i;

  // A free replay's WBB and OWT entries are searched in full
  always_comb begin
    for (int unsigned e = 0; e < NUM_WBB; e++) begin
      replay_wbb[e] = wbb_valid_i[e] && (wbb_line_i[e] == replay_i.line);
    end
    for (int unsigned o = 0; o < NUM_OWT; o++) begin
      replay_owt[o] = owt_valid_i[o] && (owt_line_i[o] == replay_i.line);
    end
  end
`else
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
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .mshr_valid_o     (mshr_valid),
      .mshr_line_o      (mshr_line),
      .mshr_holds_way_o (mshr_holds_way),
      .mshr_way_o       (mshr_way),
      .mshr_full_o      (mshr_full),
      .rsv_valid_o      (mshr_rsv_valid),
      .rsv_idx_o        (mshr_rsv_idx),
      .take_i           (mshr_take),
      .alloc_valid_i    (mshr_alloc_valid),
      .alloc_i          (mshr_alloc),
      .unrsv_valid_i    (mshr_unrsv_valid),
      .unrsv_i          (mshr_unrsv),
      .append_valid_i   (mshr_append_valid),
      .append_i         (mshr_append),
      .commit_valid_i   (commit_valid),
      .commit_i         (commit),
      .fetch_valid_o    (fetch_valid),
      .fetch_o          (fetch),
      .fetch_ready_i    (fetch_ready_i),
      .fill_valid_i     (fill_valid_i),
      .fill_i           (fill_i),
      .fill_ready_o     (fill_ready),
      .fill_op_valid_o  (fill_op_valid),
      .fill_op_o        (fill_op),
      .fill_op_ready_i  (fill_op_ready_i),
      .replay_valid_o   (replay_valid),
      .replay_o         (replay),
      .replay_ready_i   (replay_ready),
      .replay_wait_i    (replay_wait),
      .owt_valid_i      (owt_valid_i),
      .owt_line_i       (owt_line_i),
      .wbb_valid_i      (wbb_valid_i),
      .wbb_line_i       (wbb_line_i),
      .wbb_alloc_valid_i(wbb_alloc_valid),
      .wbb_alloc_i      (wbb_alloc),
      .owt_alloc_valid_i(owt_alloc_valid_i),
      .owt_alloc_wbb_i  (owt_alloc_wbb_i),
      .owt_alloc_idx_i  (owt_alloc_idx_i),
      .replay_wbb_o     (replay_wbb),
      .replay_owt_o     (replay_owt),
      .bresp_valid_o    (mshr_bresp_valid),
      .bresp_o          (mshr_bresp),
      .err_valid_o      (mshr_err_valid),
      .err_o            (mshr_err)
  );

`endif

  // Reset in the first cycle
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

`ifndef HS_FV_BANKS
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

`endif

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

  // Environment

  hs_cfg_t                           cfg_q;
  logic                              fill_wait_q;
  hs_fill_beat_t                     fill_q;
  logic          [NUM_TAG_BANKS-1:0] maint_wait_q;
  hs_req_t       [NUM_TAG_BANKS-1:0] maint_q;

  always_ff @(posedge clk_i) begin
    cfg_q <= cfg_i;
`ifndef HS_FV_BANKS
    fill_wait_q <= rst_ni && fill_valid_i && !fill_ready;
`else
    fill_wait_q <= 1'b0;
`endif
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
`ifndef HS_FV_BANKS
    if (fill_valid_i) begin
      assume (fetched_q[fill_i.mshr]);
      assume (32'(fill_i.beat) == 32'(beats_q[fill_i.mshr]));
    end
    if (fill_wait_q) begin
      assume (fill_valid_i && (fill_i == fill_q));
    end
`else
    if (replay_valid_i) begin
      assume ((replay_i.op == OP_READ) || (replay_i.op == OP_WRITE) || (replay_i.op == OP_ATOMIC));
      assume (replay_i.replay);
    end
`endif
  end

`ifdef HS_FV_QUEUE
  // Queue budget. The solver picks one push to follow. While it waits, no
  // drain, re-seed, maintenance or replay starts, no MSHR, OWT entry or
  // write-around holds its line, no older entry that guards it waits for a
  // write-around, and the bank holds every reservation and credit. Later
  // pushes to its bank are free.
  localparam int unsigned AGE_W = 9;
  localparam int unsigned QUEUE_GAP = PIPE_STAGES + 4;
`ifdef HS_FV_TRACK1
  localparam int unsigned TRACK_BANK = 1;
`else
  localparam int unsigned TRACK_BANK = 0;
`endif
  localparam int unsigned QUEUE_BOUND = REQ_QUEUE_DEPTH * (QUEUE_GAP + 1) - 1;

  logic                                    tracking_q;
  logic                                    track_bank_q;
  logic [    QUEUE_IDX_W-1:0]              track_slot_q;
  logic [          AGE_W-1:0]              age_q;
  logic [          AGE_W-1:0]              gap_q;
  logic                                    older_pop;
  logic [      QUEUE_IDX_W:0]              older_left;
  logic                                    track_push;
  logic                                    track_pop;
  logic [    QUEUE_IDX_W-1:0]              push_slot    [NUM_TAG_BANKS];
  logic [REQ_QUEUE_DEPTH-1:0]              pop_vec      [NUM_TAG_BANKS];
  logic [REQ_QUEUE_DEPTH-1:0]              mshr_live    [NUM_TAG_BANKS];
  logic [REQ_QUEUE_DEPTH-1:0]              owt_live     [NUM_TAG_BANKS];
  logic [REQ_QUEUE_DEPTH-1:0]              around       [NUM_TAG_BANKS];
  logic [REQ_QUEUE_DEPTH-1:0]              around_held  [NUM_TAG_BANKS];
  logic [REQ_QUEUE_DEPTH-1:0]              starved      [NUM_TAG_BANKS];
  logic [REQ_QUEUE_DEPTH-1:0]              guard_free   [NUM_TAG_BANKS];
  logic [REQ_QUEUE_DEPTH-1:0]              credit_ok    [NUM_TAG_BANKS];
  logic [REQ_QUEUE_DEPTH-1:0]              valid_q      [NUM_TAG_BANKS];
  logic [REQ_QUEUE_DEPTH-1:0]              older        [NUM_TAG_BANKS];
  logic [REQ_QUEUE_DEPTH-1:0]              same_line    [NUM_TAG_BANKS];
  logic [  NUM_TAG_BANKS-1:0][BANK_DQ-1:0] data_credit;
  logic                                    track_mshr;
  logic                                    track_owt;
  logic                                    track_around;
  logic                                    track_credit;

  // Only the followed bank's queue is read, so the other bank's logic, whose
  // outputs the task cuts, stays out of the properties' cone
  for (genvar b = TRACK_BANK; b <= TRACK_BANK; b++) begin : g_queue
    assign push_slot[b]   = u_pipe.g_bank[b].u_bank.u_select.u_queue.push_slot;
    assign pop_vec[b]     = u_pipe.g_bank[b].u_bank.u_select.u_queue.pop_vec;
    assign mshr_live[b]   = u_pipe.g_bank[b].u_bank.u_select.u_queue.mshr_live;
    assign owt_live[b]    = u_pipe.g_bank[b].u_bank.u_select.u_queue.owt_live;
    assign around[b]      = u_pipe.g_bank[b].u_bank.u_select.u_queue.around;
    assign around_held[b] = u_pipe.g_bank[b].u_bank.u_select.u_queue.around_held;
    assign starved[b]     = u_pipe.g_bank[b].u_bank.u_select.u_queue.starved;
    assign guard_free[b]  = u_pipe.g_bank[b].u_bank.u_select.u_queue.guard_free;
    assign credit_ok[b]   = u_pipe.g_bank[b].u_bank.u_select.u_queue.credit_ok;
    assign valid_q[b]     = u_pipe.g_bank[b].u_bank.u_select.u_queue.valid_q;
    assign older[b]       = u_pipe.g_bank[b].u_bank.u_select.u_queue.older_q[track_slot_q];
    assign same_line[b]   = u_pipe.g_bank[b].u_bank.u_select.u_queue.same_q[track_slot_q];
    assign data_credit[b] = u_pipe.g_bank[b].u_bank.credit_ok;
  end

  assign track_push = !tracking_q && track_i && req_valid_i[TRACK_BANK] &&
      req_ready[TRACK_BANK];
  assign track_pop = tracking_q && pop_vec[TRACK_BANK][track_slot_q];
  assign older_pop = (pop_vec[TRACK_BANK] & older[TRACK_BANK] & valid_q[TRACK_BANK]) != '0;
  assign older_left = $countones(older[TRACK_BANK] & valid_q[TRACK_BANK]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q   <= 1'b0;
      track_bank_q <= 1'b0;
      track_slot_q <= '0;
      age_q        <= '0;
      gap_q        <= '0;
    end else if (track_push) begin
      tracking_q   <= 1'b1;
      track_bank_q <= track_bank_i;
      track_slot_q <= push_slot[TRACK_BANK];
      age_q        <= '0;
      gap_q        <= '0;
    end else if (tracking_q) begin
      tracking_q <= !track_pop;
      if (age_q != '1) begin
        age_q <= age_q + 1'b1;
      end
      if (older_pop) begin
        gap_q <= '0;
      end else if (gap_q != '1) begin
        gap_q <= gap_q + 1'b1;
      end
    end
  end

  assign track_mshr   = mshr_live[TRACK_BANK][track_slot_q];
  assign track_owt    = owt_live[TRACK_BANK][track_slot_q];
  assign track_around = around_held[TRACK_BANK][track_slot_q];
  assign track_credit = credit_ok[TRACK_BANK][track_slot_q];

  // One bank is followed per task. The other bank's outputs are cut to free
  // values in the task's script, except that its walk ends with ours, since
  // both walks count the same rows from reset, and that it offers no replay
  // while the replay port is idle, as its issue stage rules.
  localparam int unsigned OTHER_BANK = 1 - TRACK_BANK;

  always_comb begin
    assume (track_bank_i == 1'(TRACK_BANK));
    assume (u_pipe.g_bank[OTHER_BANK].u_bank.init_done_o ==
            u_pipe.g_bank[TRACK_BANK].u_bank.init_done_o);
    if (!replay_valid_i) begin
      assume (!u_pipe.g_bank[OTHER_BANK].u_bank.any_replay_o);
    end
  end

  always_comb begin
    if (tracking_q) begin
      assume (!cfg_drain_req_i && owner_init_done_i);
      assume (!replay_valid_i && (maint_valid_i == '0));
      assume (!track_mshr && !track_owt && !track_around);

      // Older entries of its line see the same tables. The tables here are
      // free and may change under a waiting entry, so we state it. The
      // write-around is taken as the kept flags see it, which is hold rule 4
      // with the end of the entry seen a cycle late. The WBB's write-around
      // bits are free here, so the kept flag alone could hold an entry
      // after every allocation of its line.
      for (int unsigned i = 0; i < REQ_QUEUE_DEPTH; i++) begin
        if (same_line[TRACK_BANK][i] && valid_q[TRACK_BANK][i]) begin
          assume (!mshr_live[TRACK_BANK][i] && !owt_live[TRACK_BANK][i] &&
                  !around_held[TRACK_BANK][i]);
        end

        // An older entry that guards the followed one does not wait for a
        // write-around of its line, which would hold both until its AW
        if (older[TRACK_BANK][i] && valid_q[TRACK_BANK][i] && starved[TRACK_BANK][i] &&
            guard_free[TRACK_BANK][i]) begin
          assume (!around_held[TRACK_BANK][i]);
        end
      end
      assume (track_credit && mshr_rsv_valid[TRACK_BANK] && wbb_rsv_valid_i[TRACK_BANK]);
      assume (data_credit[TRACK_BANK] == '1);
      assume (pred_ready_i);
    end
  end

`ifdef HS_FV_QUEUE_CASE
  // Directed case of the gap, for the queue_case task. Read S (line 2, set 2)
  // waits for an MSHR reservation while four younger writes pass it, so it is
  // starved, and then its line takes an MSHR whose list is full. The followed
  // read T (line 0, set 0) is pushed while write X of set 0 issues, and
  // write Q of set 2 issues four cycles later, in the cycle in which S's MSHR
  // frees. S then holds T back as a starved entry while Q holds set 2, and
  // when the set is free bank 1 takes the prediction slot. S issues in cycle
  // 25 with the gap at QUEUE_GAP, so the budget's gap is reached.
  logic           [5:0] case_cycle_q;
  hs_tag_commit_t       case_commit;

  always_ff @(posedge clk_i) begin
    if (first_q) begin
      case_cycle_q <= 6'd1;
    end else if (case_cycle_q != '1) begin
      case_cycle_q <= case_cycle_q + 1'b1;
    end
  end

  always_comb begin
    case_commit = u_pipe.g_bank[0].u_bank.commit_d;
    case_commit.mshr_alloc_valid = 1'b0;
    case_commit.mshr_alloc = '0;
    if (!first_q) begin
      assume (rst_ni);

      // Quiet environment
      assume (case_commit == '0);
      assume (!u_pipe.g_bank[0].u_bank.may_write);
      assume (!req_valid_i[1] && (maint_valid_i == '0) && !replay_valid_i);
      assume (!cfg_drain_req_i && owner_init_done_i && pred_ready_i);
      assume ((wbb_valid_i == '0) && (owt_valid_i == '0) && !owt_alloc_valid_i);
      assume ((owt_retire_i == '0) && (dq_pop_i == '0) && wbb_rsv_valid_i[0]);

      // Bank 1 offers a predicted request from cycle 24 on, and nothing before
      if (case_cycle_q < 6'd24) begin
        assume (!u_pipe.g_bank[1].u_bank.any_valid_o && !u_pipe.g_bank[1].u_bank.np_valid_o);
      end else begin
        assume (u_pipe.g_bank[1].u_bank.any_valid_o && u_pipe.g_bank[1].u_bank.any_pred_o);
      end

      // MSHR 0 takes line 2 at the commit of cycle 14 and frees in cycle 19.
      // The queue's live flag is registered and sees the free in cycle 20,
      // so S guards T from cycle 20 on. A free in cycle 20 would let T issue
      // in that cycle, while S still waits for its MSHR.
      assume (mshr_valid_i[NUM_MSHRS-1:1] == '0);
      assume (mshr_valid_i[0] == ((case_cycle_q >= 6'd15) && (case_cycle_q <= 6'd18)));
      assume (mshr_line_i[0] == hs_line_t'(2));
      assume (mshr_full_i[0]);
      assume (mshr_rsv_valid_i[0] == (case_cycle_q >= 6'd15));
      assume (u_pipe.g_bank[0].u_bank.commit_d.mshr_alloc_valid == (case_cycle_q == 6'd13));
      if (case_cycle_q == 6'd13) begin
        assume (u_pipe.g_bank[0].u_bank.commit_d.mshr_alloc.idx == '0);
        assume (u_pipe.g_bank[0].u_bank.commit_d.mshr_alloc.line == hs_line_t'(2));
        assume (!u_pipe.g_bank[0].u_bank.commit_d.mshr_alloc.rearm);
      end

      // Pushes: S, four passing writes, X, T (followed) and Q
      assume (track_i == (case_cycle_q == 6'd15));
      case (case_cycle_q)
        6'd3, 6'd4, 6'd5, 6'd6, 6'd7, 6'd8, 6'd15, 6'd18: assume (req_valid_i[0]);
        default: assume (!req_valid_i[0]);
      endcase
      case (case_cycle_q)
        6'd3, 6'd15: assume (req_i[0].op == OP_READ);
        default: assume ((req_i[0].op == OP_WRITE) && req_i[0].full_line);
      endcase
      case (case_cycle_q)
        6'd3: assume (req_i[0].line[2:0] == 3'd2);
        6'd4, 6'd6, 6'd8: assume (req_i[0].line[2:0] == 3'd4);
        6'd5, 6'd7, 6'd18: assume (req_i[0].line[2:0] == 3'd6);
        6'd15: assume (req_i[0].line[2:0] == 3'd0);
        default: ;
      endcase
    end
  end

  queue_case_gap_reached :
  assert property (@(posedge clk_i) !rst_ni || (case_cycle_q != 6'd25) || (32'(gap_q) == QUEUE_GAP));
`endif

  // Each older entry that leaves buys QUEUE_GAP + 1 cycles, so the age stays
  // within the bound
  queue_wait_gap :
  assert property (@(posedge clk_i) !rst_ni || !tracking_q || (32'(gap_q) <= QUEUE_GAP));
  queue_wait_progress :
  assert property (@(posedge clk_i) !rst_ni || !tracking_q || (32'(age_q) + 32'(older_left) *
                   (QUEUE_GAP + 1) <= (REQ_QUEUE_DEPTH - 1) * (QUEUE_GAP + 1) + 32'(gap_q)));
  queue_wait_bound :
  assert property (@(posedge clk_i) !rst_ni || !tracking_q || (32'(age_q) <= QUEUE_BOUND));

  // No request of the followed one's set issues after it while it waits,
  // because the followed request or the oldest entry of its line would be
  // eligible first. An operation that holds that set in stage s therefore
  // issued no later than the last reset of the gap. Every entry of the set
  // has the same hold flag for a stage in use, the commit stage included,
  // which the queue tasks' cut commit record leaves out of the queue
  // helpers below.
  logic    [REQ_QUEUE_DEPTH-1:0][HOLD_STAGES-1:0] queue_held;
  hs_req_t [REQ_QUEUE_DEPTH-1:0]                  queue_req;
  logic    [    HOLD_STAGES-1:0]                  track_held;
  logic    [    HOLD_STAGES-1:0]                  track_busy;
  logic    [    HOLD_STAGES-1:0]                  set_agrees;

  assign queue_held = u_pipe.g_bank[TRACK_BANK].u_bank.u_select.u_queue.held_q;
  assign queue_req  = u_pipe.g_bank[TRACK_BANK].u_bank.u_select.u_queue.req_q;
  assign track_held = queue_held[track_slot_q];
  assign track_busy = u_pipe.g_bank[TRACK_BANK].u_bank.busy_valid;

  always_comb begin
    set_agrees = '1;
    for (int unsigned i = 0; i < REQ_QUEUE_DEPTH; i++) begin
      if (valid_q[TRACK_BANK][i] &&
          (line_set(queue_req[i].line) == line_set(queue_req[track_slot_q].line))) begin
        set_agrees &= ~(queue_held[i] ^ track_held);
      end
    end
  end

  helper_set_held :
  assert property (@(posedge clk_i) !rst_ni || !tracking_q || ((set_agrees | ~track_busy) == '1));

  // Queued lines keep to the tags that the harness pushes, which spares the
  // solver the upper bits of every line compare
  logic span_ok;

  always_comb begin
    span_ok = 1'b1;
    for (int unsigned i = 0; i < REQ_QUEUE_DEPTH; i++) begin
      if (valid_q[TRACK_BANK][i]) begin
        span_ok &= queue_req[i].line[LINE_W-1:SET_W+TAG_SPAN_W] == '0;
      end
    end
  end

  helper_queue_span :
  assert property (@(posedge clk_i) !rst_ni || span_ok);

  for (genvar s = 0; s < HOLD_STAGES; s++) begin : g_hold_helper
    helper_hold_before_gap :
    assert property (@(posedge clk_i) !rst_ni || !tracking_q || !(track_held[s] && track_busy[s])
                     || (32'(gap_q) <= s));

    // Younger lookups issue only while that set is held, so every operation
    // in the pipeline issued within the first four cycles of the gap, and
    // the last lookup slot that one of them closes falls on gap 6
    helper_stage_in_gap :
    assert property (@(posedge clk_i) !rst_ni || !tracking_q || !track_busy[s]
                     || (32'(gap_q) <= s + HOLD_STAGES));
  end

  // From gap 8 the pipeline is empty and the lookup slot open, so the
  // followed request or the oldest entry that guards it is eligible. Only
  // the other bank's priority at the prediction slot keeps it out, and a
  // bank passed over that way has priority in the next cycle.
  logic track_prio;

  assign track_prio = u_pipe.u_issue.passed_q[TRACK_BANK];

  helper_gap_turn :
  assert property (@(posedge clk_i) !rst_ni || !tracking_q || (32'(gap_q) != QUEUE_GAP)
                   || track_prio);

  // At most one of the two banks is passed over in a cycle, so the flag
  // alone decides the next cycle's priority
  helper_passed_onehot :
  assert property (@(posedge clk_i) !rst_ni || !(&u_pipe.u_issue.passed_q));
  helper_maint_idle :
  assert property (@(posedge clk_i) !rst_ni || !tracking_q
                   || !u_pipe.g_bank[TRACK_BANK].u_bank.u_select.maint_valid_q);

  helper_track_bank :
  assert property (@(posedge clk_i) !rst_ni || !tracking_q || (track_bank_q == 1'(TRACK_BANK)));
  helper_track_valid :
  assert property (@(posedge clk_i) !rst_ni || !tracking_q || valid_q[track_bank_q][track_slot_q]);
  helper_track_open :
  assert property (@(posedge clk_i) !rst_ni || !tracking_q || init_done);
`endif

`ifdef HS_FV_QUEUE
  // Induction helpers. The followed queue keeps a strict order over its valid
  // entries, its same-line and same-set matrices agree with the lines, and
  // its stage hold flags agree with the sets in the pipeline. Without them an
  // induction step may start from a cycle in the age matrix, which selects
  // nothing, or from a same-line flag that waits on an entry of another line.
  //
  // The queue tasks cut the commit record, so the commit stage's set is free
  // there and its hold flag is not checked. The lines task has its own
  // helpers of both queues (g_line_queue).
  localparam int unsigned HELPER_FIRST = TRACK_BANK;
  localparam int unsigned HELPER_LAST = TRACK_BANK;
  localparam int unsigned HELD_STAGES = HOLD_STAGES - 1;
  for (genvar b = HELPER_FIRST; b <= HELPER_LAST; b++) begin : g_queue_helper
    logic    [REQ_QUEUE_DEPTH-1:0]                      q_valid;
    logic    [REQ_QUEUE_DEPTH-1:0][REQ_QUEUE_DEPTH-1:0] q_older;
    logic    [REQ_QUEUE_DEPTH-1:0][REQ_QUEUE_DEPTH-1:0] q_same;
    logic    [REQ_QUEUE_DEPTH-1:0][REQ_QUEUE_DEPTH-1:0] q_same_set;
    logic    [REQ_QUEUE_DEPTH-1:0][    HOLD_STAGES-1:0] q_held;
    hs_req_t [REQ_QUEUE_DEPTH-1:0]                      q_req;
    logic    [    HOLD_STAGES-1:0]                      busy_valid;
    hs_set_t [    HOLD_STAGES-1:0]                      busy_set;
    logic    [REQ_QUEUE_DEPTH-1:0]                      order_ok;
    logic    [REQ_QUEUE_DEPTH-1:0]                      same_ok;
    logic    [REQ_QUEUE_DEPTH-1:0]                      held_ok;

    assign q_valid    = u_pipe.g_bank[b].u_bank.u_select.u_queue.valid_q;
    assign q_older    = u_pipe.g_bank[b].u_bank.u_select.u_queue.older_q;
    assign q_same     = u_pipe.g_bank[b].u_bank.u_select.u_queue.same_q;
    assign q_same_set = u_pipe.g_bank[b].u_bank.u_select.u_queue.same_set_q;
    assign q_held     = u_pipe.g_bank[b].u_bank.u_select.u_queue.held_q;
    assign q_req      = u_pipe.g_bank[b].u_bank.u_select.u_queue.req_q;
    assign busy_valid = u_pipe.g_bank[b].u_bank.busy_valid;
    assign busy_set   = u_pipe.g_bank[b].u_bank.busy_set;

    for (genvar i = 0; i < REQ_QUEUE_DEPTH; i++) begin : g_entry
      always_comb begin
        order_ok[i] = !q_older[i][i];
        same_ok[i]  = !q_same[i][i];
        held_ok[i]  = 1'b1;
        for (int unsigned j = 0; j < REQ_QUEUE_DEPTH; j++) begin
          if (q_valid[j] && (i != j)) begin
            order_ok[i] &= q_older[i][j] != q_older[j][i];
            same_ok[i] &= q_same[i][j] == (q_older[i][j] && (q_req[i].line == q_req[j].line));
            same_ok[i] &= q_same_set[i][j] == (line_set(q_req[i].line) == line_set(q_req[j].line));
            for (int unsigned k = 0; k < REQ_QUEUE_DEPTH; k++) begin
              if (q_valid[k] && q_older[i][j] && q_older[j][k]) begin
                order_ok[i] &= q_older[i][k];
              end
            end
          end
        end
        for (int unsigned s = 0; s < HELD_STAGES; s++) begin
          if (busy_valid[s]) begin
            held_ok[i] &= q_held[i][s] == (busy_set[s] == line_set(q_req[i].line));
          end
        end
      end
    end

    helper_queue_order :
    assert property (@(posedge clk_i) !rst_ni || ((order_ok | ~q_valid) == '1));
    helper_queue_same :
    assert property (@(posedge clk_i) !rst_ni || ((same_ok | ~q_valid) == '1));
    helper_queue_held :
    assert property (@(posedge clk_i) !rst_ni || ((held_ok | ~q_valid) == '1));
  end
`endif

`ifdef HS_FV_LINES
  // MSHR file guarantees, in place of the file. An MSHR becomes valid, or
  // takes a new line, only in the cycle after a bank allocates it for a new
  // miss, and a re-arm's allocation leaves its line as it was. A re-arm
  // replay comes from a live MSHR and carries its line, and that MSHR stays
  // valid until the re-arm commits. An offered reservation is free, not
  // taken by an operation in flight, and the two banks are offered different
  // ones.
  logic           [NUM_TAG_BANKS-1:0] alloc_valid_q;
  hs_mshr_alloc_t [NUM_TAG_BANKS-1:0] alloc_q;
  logic           [    NUM_MSHRS-1:0] file_valid_q;
  hs_line_t       [    NUM_MSHRS-1:0] file_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_valid_q <= '0;
      alloc_q       <= '0;
      file_valid_q  <= '0;
      file_line_q   <= '0;
    end else begin
      alloc_valid_q <= mshr_alloc_valid;
      alloc_q       <= mshr_alloc;
      file_valid_q  <= mshr_valid_i;
      file_line_q   <= mshr_line_i;
    end
  end

  // MSHRs named by a re-arm in flight, and reservations held in flight
  logic [NUM_TAG_BANKS-1:0][NUM_MSHRS-1:0] bank_rearm;
  logic [NUM_TAG_BANKS-1:0][NUM_MSHRS-1:0] bank_rsv;
  logic [    NUM_MSHRS-1:0]                rearm_flight;
  logic [    NUM_MSHRS-1:0]                rsv_flight;

  logic       [NUM_TAG_BANKS-1:0][HOLD_STAGES-2:0] flight_valid;
  hs_tag_op_t [NUM_TAG_BANKS-1:0][HOLD_STAGES-2:0] flight_op;

  for (genvar b = 0; b < NUM_TAG_BANKS; b++) begin : g_flight
    logic       [HOLD_STAGES-2:0] valid;
    hs_tag_op_t [HOLD_STAGES-2:0] op;

    assign flight_valid[b] = valid;
    assign flight_op[b] = op;
    assign valid = {
      u_pipe.g_bank[b].u_bank.valid_d_q,
      u_pipe.g_bank[b].u_bank.valid_c_q,
      u_pipe.g_bank[b].u_bank.valid_l_q
    };
    assign op = {
      u_pipe.g_bank[b].u_bank.op_d_q, u_pipe.g_bank[b].u_bank.op_c_q, u_pipe.g_bank[b].u_bank.op_l_q
    };

    always_comb begin
      bank_rearm[b] = '0;
      bank_rsv[b]   = '0;
      for (int unsigned s = 0; s < HOLD_STAGES - 1; s++) begin
        if (valid[s] && op[s].req.replay && op[s].req.rearm) begin
          bank_rearm[b][op[s].req.mshr] = 1'b1;
        end
        if (valid[s] && op[s].mshr_took) begin
          bank_rsv[b][op[s].mshr_rsv] = 1'b1;
        end
      end
      if (mshr_alloc_valid[b]) begin
        if (mshr_alloc[b].rearm) begin
          bank_rearm[b][mshr_alloc[b].idx] = 1'b1;
        end else begin
          bank_rsv[b][mshr_alloc[b].idx] = 1'b1;
        end
      end
      if (mshr_unrsv_valid[b]) begin
        bank_rsv[b][mshr_unrsv[b]] = 1'b1;
      end
    end
  end

  assign rearm_flight = bank_rearm[0] | bank_rearm[1];
  assign rsv_flight   = bank_rsv[0] | bank_rsv[1];

  // Each reservation in flight is held by one operation only
  logic [NUM_MSHRS-1:0][2:0] rsv_count;

  always_comb begin
    for (int unsigned m = 0; m < NUM_MSHRS; m++) begin
      rsv_count[m] = '0;
      for (int unsigned b = 0; b < NUM_TAG_BANKS; b++) begin
        for (int unsigned s = 0; s < HOLD_STAGES - 1; s++) begin
          rsv_count[m] += 3'(flight_valid[b][s] && flight_op[b][s].mshr_took &&
                              (32'(flight_op[b][s].mshr_rsv) == m));
        end
        rsv_count[m] += 3'(mshr_alloc_valid[b] && !mshr_alloc[b].rearm &&
                            (32'(mshr_alloc[b].idx) == m));
        rsv_count[m] += 3'(mshr_unrsv_valid[b] && (32'(mshr_unrsv[b]) == m));
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      for (int unsigned m = 0; m < NUM_MSHRS; m++) begin
        logic allocated;
        allocated = 1'b0;
        for (int unsigned b = 0; b < NUM_TAG_BANKS; b++) begin
          if (alloc_valid_q[b] && !alloc_q[b].rearm && (32'(alloc_q[b].idx) == m)) begin
            allocated = 1'b1;
            assume (mshr_valid_i[m] && (mshr_line_i[m] == alloc_q[b].line));
          end
        end
        if (!allocated) begin
          assume (!mshr_valid_i[m] || file_valid_q[m]);
          assume (!mshr_valid_i[m] || (mshr_line_i[m] == file_line_q[m]));
        end
        if (rearm_flight[m]) begin
          assume (mshr_valid_i[m]);
        end
      end
      if (replay_valid_i) begin
        assume (replay_i.line[LINE_W-1:SET_W+TAG_SPAN_W] == '0);
      end
      if (replay_valid_i && replay_i.rearm) begin
        assume (mshr_valid_i[replay_i.mshr] && (mshr_line_i[replay_i.mshr] == replay_i.line));
      end
      for (int unsigned b = 0; b < NUM_TAG_BANKS; b++) begin
        if (mshr_rsv_valid_i[b]) begin
          assume (!mshr_valid_i[mshr_rsv_idx_i[b]] && !rsv_flight[mshr_rsv_idx_i[b]]);
        end
      end
      if (mshr_rsv_valid_i == '1) begin
        assume (mshr_rsv_idx_i[0] != mshr_rsv_idx_i[1]);
      end
    end
  end

  // Queue selections. The script cuts the four oldest-entry selections of
  // each queue (lookup_sel, lookup_np_sel, append_sel and first_np_sel) to
  // free values, and we assume here only what the order task proves of them
  // for every input sequence (hs_fv_queue_order): each names at most one
  // entry, only an entry of its ready mask, and one whenever that mask is not
  // empty, except first_np_sel, which may name none. The age matrix then
  // reaches the properties only through the pass counters and the same-line
  // flags, and the step needs no order helper, which was where it spent its
  // time. A selection that named no entry while its mask is not empty would
  // issue a read of line 0, so the assumption must not be weakened to
  // one-hot alone.
  function automatic logic picks_one(logic [REQ_QUEUE_DEPTH-1:0] sel,
                                     logic [REQ_QUEUE_DEPTH-1:0] ready);
    return ((sel & (sel - 1'b1)) == '0) && ((sel & ~ready) == '0);
  endfunction

  for (genvar b = 0; b < NUM_TAG_BANKS; b++) begin : g_line_select
    logic [REQ_QUEUE_DEPTH-1:0] lookup_ready;
    logic [REQ_QUEUE_DEPTH-1:0] lookup_np_ready;
    logic [REQ_QUEUE_DEPTH-1:0] append_ready;
    logic [REQ_QUEUE_DEPTH-1:0] lookup_sel;
    logic [REQ_QUEUE_DEPTH-1:0] lookup_np_sel;
    logic [REQ_QUEUE_DEPTH-1:0] append_sel;
    logic [REQ_QUEUE_DEPTH-1:0] first_np_sel;

    assign lookup_ready    = u_pipe.g_bank[b].u_bank.u_select.u_queue.lookup_ready;
    assign lookup_np_ready = u_pipe.g_bank[b].u_bank.u_select.u_queue.lookup_np_ready;
    assign append_ready    = u_pipe.g_bank[b].u_bank.u_select.u_queue.append_ready;
    assign lookup_sel      = u_pipe.g_bank[b].u_bank.u_select.u_queue.lookup_sel;
    assign lookup_np_sel   = u_pipe.g_bank[b].u_bank.u_select.u_queue.lookup_np_sel;
    assign append_sel      = u_pipe.g_bank[b].u_bank.u_select.u_queue.append_sel;
    assign first_np_sel    = u_pipe.g_bank[b].u_bank.u_select.u_queue.first_np_sel;

    always_comb begin
      if (rst_ni) begin
        assume (picks_one(
            lookup_sel, lookup_ready
        ) && ((lookup_ready == '0) || (lookup_sel != '0)));
        assume (picks_one(
            lookup_np_sel, lookup_np_ready
        ) && ((lookup_np_ready == '0) || (lookup_np_sel != '0)));
        assume (picks_one(
            append_sel, append_ready
        ) && ((append_ready == '0) || (append_sel != '0)));
        assume (picks_one(first_np_sel, lookup_np_ready));
      end
    end
  end

  // Same-line, same-set and stage hold flags of both queues
  for (genvar b = 0; b < NUM_TAG_BANKS; b++) begin : g_line_queue
    logic    [REQ_QUEUE_DEPTH-1:0]                      q_valid;
    logic    [REQ_QUEUE_DEPTH-1:0][REQ_QUEUE_DEPTH-1:0] q_older;
    logic    [REQ_QUEUE_DEPTH-1:0][REQ_QUEUE_DEPTH-1:0] q_same;
    logic    [REQ_QUEUE_DEPTH-1:0][REQ_QUEUE_DEPTH-1:0] q_same_set;
    logic    [REQ_QUEUE_DEPTH-1:0][    HOLD_STAGES-1:0] q_held;
    hs_req_t [REQ_QUEUE_DEPTH-1:0]                      q_req;
    logic    [    HOLD_STAGES-1:0]                      busy_valid;
    hs_set_t [    HOLD_STAGES-1:0]                      busy_set;
    logic    [REQ_QUEUE_DEPTH-1:0]                      same_ok;
    logic    [REQ_QUEUE_DEPTH-1:0]                      held_ok;

    assign q_valid    = u_pipe.g_bank[b].u_bank.u_select.u_queue.valid_q;
    assign q_older    = u_pipe.g_bank[b].u_bank.u_select.u_queue.older_q;
    assign q_same     = u_pipe.g_bank[b].u_bank.u_select.u_queue.same_q;
    assign q_same_set = u_pipe.g_bank[b].u_bank.u_select.u_queue.same_set_q;
    assign q_held     = u_pipe.g_bank[b].u_bank.u_select.u_queue.held_q;
    assign q_req      = u_pipe.g_bank[b].u_bank.u_select.u_queue.req_q;
    assign busy_valid = u_pipe.g_bank[b].u_bank.busy_valid;
    assign busy_set   = u_pipe.g_bank[b].u_bank.busy_set;

    always_comb begin
      for (int unsigned i = 0; i < REQ_QUEUE_DEPTH; i++) begin
        same_ok[i] = !q_same[i][i];
        held_ok[i] = 1'b1;
        for (int unsigned j = 0; j < REQ_QUEUE_DEPTH; j++) begin
          if (q_valid[j] && (i != j)) begin
            same_ok[i] &= q_same[i][j] == (q_older[i][j] && (q_req[i].line == q_req[j].line));
            same_ok[i] &= q_same_set[i][j] == (line_set(q_req[i].line) == line_set(q_req[j].line));
          end
        end
        for (int unsigned s = 0; s < HOLD_STAGES; s++) begin
          if (busy_valid[s]) begin
            held_ok[i] &= q_held[i][s] == (busy_set[s] == line_set(q_req[i].line));
          end
        end
      end
    end

    always_comb begin
      if (rst_ni) begin
        helper_queue_same : assert ((same_ok | ~q_valid) == '1);
        helper_queue_held : assert ((held_ok | ~q_valid) == '1);
      end
    end
  end

  // Induction helpers. Queued lines and the lines in flight stay in their
  // own bank and the run's tags, a commit allocates with its own line and
  // set, no two operations in a bank's pipeline share a set, a new access in
  // flight finds its line free of MSHRs, a re-arm in flight names a live
  // MSHR of its line, and a queue entry flags every live MSHR of its line.
  for (genvar b = 0; b < NUM_TAG_BANKS; b++) begin : g_line_helper
    logic    [REQ_QUEUE_DEPTH-1:0]                q_valid;
    hs_req_t [REQ_QUEUE_DEPTH-1:0]                q_req;
    logic    [REQ_QUEUE_DEPTH-1:0][NUM_MSHRS-1:0] q_mshr;
    logic    [    HOLD_STAGES-1:0]                busy_valid;
    hs_set_t [    HOLD_STAGES-1:0]                busy_set;
    logic    [    HOLD_STAGES-2:0]                stage_valid;
    hs_req_t [    HOLD_STAGES-2:0]                stage_req;
    logic    [      NUM_MSHRS-1:0]                alloc_held;
    logic                                         queue_ok;
    logic                                         stage_ok;
    logic                                         sets_ok;
    logic                                         free_ok;
    logic                                         rearm_ok;
    logic                                         maint_ok;
    logic                                         own_line_ok;

    assign q_valid = u_pipe.g_bank[b].u_bank.u_select.u_queue.valid_q;
    assign q_req = u_pipe.g_bank[b].u_bank.u_select.u_queue.req_q;
    assign q_mshr = u_pipe.g_bank[b].u_bank.u_select.u_queue.mshr_vec_q;
    assign busy_valid = u_pipe.g_bank[b].u_bank.busy_valid;
    assign busy_set = u_pipe.g_bank[b].u_bank.busy_set;
    assign stage_valid = {
      u_pipe.g_bank[b].u_bank.valid_d_q,
      u_pipe.g_bank[b].u_bank.valid_c_q,
      u_pipe.g_bank[b].u_bank.valid_l_q
    };
    assign stage_req = {
      u_pipe.g_bank[b].u_bank.op_d_q.req,
      u_pipe.g_bank[b].u_bank.op_c_q.req,
      u_pipe.g_bank[b].u_bank.op_l_q.req
    };

    always_comb begin
      queue_ok = 1'b1;
      for (int unsigned i = 0; i < REQ_QUEUE_DEPTH; i++) begin
        if (q_valid[i]) begin
          queue_ok &= (q_req[i].line[0] == 1'(b)) && !q_req[i].replay && !q_req[i].rearm;
          queue_ok &= q_req[i].line[LINE_W-1:SET_W+TAG_SPAN_W] == '0;
          for (int unsigned m = 0; m < NUM_MSHRS; m++) begin
            if (mshr_valid[m] && (mshr_line[m] == q_req[i].line)) begin
              queue_ok &= q_mshr[i][m];
            end
          end
        end
      end
      sets_ok = 1'b1;
      for (int unsigned s = 0; s < HOLD_STAGES; s++) begin
        for (int unsigned t = s + 1; t < HOLD_STAGES; t++) begin
          if (busy_valid[s] && busy_valid[t]) begin
            sets_ok &= busy_set[s] != busy_set[t];
          end
        end
      end
      stage_ok = 1'b1;
      free_ok  = 1'b1;
      rearm_ok = 1'b1;
      for (int unsigned s = 0; s < HOLD_STAGES - 1; s++) begin
        if (stage_valid[s]) begin
          stage_ok &= stage_req[s].line[0] == 1'(b);
          stage_ok &= stage_req[s].line[LINE_W-1:SET_W+TAG_SPAN_W] == '0;
          stage_ok &= busy_set[s] == line_set(stage_req[s].line);
          stage_ok &= stage_req[s].replay || !stage_req[s].rearm;
          stage_ok &= flight_op[b][s].mshr_took == needs_mshr(
              stage_req[s].op, stage_req[s].replay, stage_req[s].full_line
          );
          if (is_access(stage_req[s].op) && !stage_req[s].replay) begin
            for (int unsigned m = 0; m < NUM_MSHRS; m++) begin
              free_ok &= !(mshr_valid[m] && (mshr_line[m] == stage_req[s].line));
            end
          end
          if (stage_req[s].replay && stage_req[s].rearm) begin
            rearm_ok &= mshr_line[stage_req[s].mshr] == stage_req[s].line;
          end
        end
      end
      if (u_pipe.g_bank[b].u_bank.valid_m_q) begin
        stage_ok &= u_pipe.g_bank[b].u_bank.commit_m_q.rec.line[0] == 1'(b);
        stage_ok &= u_pipe.g_bank[b].u_bank.commit_m_q.mshr_alloc.line ==
            u_pipe.g_bank[b].u_bank.commit_m_q.rec.line;
        stage_ok &= u_pipe.g_bank[b].u_bank.commit_m_q.rec.set ==
            line_set(u_pipe.g_bank[b].u_bank.commit_m_q.rec.line);
      end

      // The issue stage's registered maintenance offer is the engine's
      // current operation (u_select.maint_valid_q and maint_q)
      maint_ok = !u_pipe.g_bank[b].u_bank.u_select.maint_valid_q ||
          (maint_valid_i[b] && (u_pipe.g_bank[b].u_bank.u_select.maint_q == maint_i[b]));

      // A re-arm commits into its own MSHR, which still holds its line
      own_line_ok = !mshr_alloc_valid[b] || !mshr_alloc[b].rearm ||
          (mshr_valid[mshr_alloc[b].idx] && (mshr_line[mshr_alloc[b].idx] == mshr_alloc[b].line));

      for (int unsigned m = 0; m < NUM_MSHRS; m++) begin
        alloc_held[m] = mshr_valid[m] && (mshr_line[m] == mshr_alloc[b].line);
      end
    end

    always_comb begin
      if (rst_ni) begin
        helper_maint_offer : assert (maint_ok);
        helper_line_queue : assert (queue_ok);
        helper_line_stages : assert (stage_ok);
        helper_line_sets : assert (sets_ok);
        helper_line_free : assert (free_ok);
        helper_line_rearm : assert (rearm_ok);
        helper_alloc_released :
        assert (!alloc_valid_q[b] || alloc_q[b].rearm || !rsv_flight[alloc_q[b].idx]);
        mshr_rearm_own_line : assert (own_line_ok);
        mshr_alloc_line_free :
        assert (!mshr_alloc_valid[b] || mshr_alloc[b].rearm || (alloc_held == '0));
      end
    end
  end

  // Each reservation in flight is held once and never by a valid MSHR, and
  // no two MSHRs hold one line
  logic rsv_once;

  always_comb begin
    rsv_once = 1'b1;
    for (int unsigned m = 0; m < NUM_MSHRS; m++) begin
      rsv_once &= rsv_count[m] <= 3'd1;
    end
  end

  always_comb begin
    if (rst_ni) begin
      helper_rsv_free : assert ((rsv_flight & mshr_valid) == '0);
      helper_rsv_once : assert (rsv_once);
      mshr_line_unique : assert (!mshr_line_shared(mshr_valid, mshr_line));
      mshr_alloc_banks_differ :
      assert ((mshr_alloc_valid != '1) || (mshr_alloc[0].line != mshr_alloc[1].line));
    end
  end
`endif

  // Properties. Each task keeps its own group: the commit timing
  // (HS_FV_TIMING), the recency rows (HS_FV_ROWS) or the queue budget
  // (HS_FV_QUEUE). The bounded run checks the MSHR lines and the timing with
  // the real MSHR file.
`ifndef HS_FV_TIMING
`ifndef HS_FV_BANKS
  `define HS_FV_CHECK_LINES
`endif
`endif
`ifdef HS_FV_ROWS
  `define HS_FV_CHECK_ROWS
`endif

  // No two MSHRs hold one line
`ifdef HS_FV_CHECK_LINES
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

`ifdef HS_FV_CHECK_LINES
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

`ifdef HS_FV_CHECK_ROWS
    state_rows_permutation :
    assert property (@(posedge clk_i) !rst_ni || !walk_written_q || (row_ok == '1));
`endif

`ifdef HS_FV_ROWS
    // Induction helpers. The guard hands decide a permutation whatever was
    // stored, so every row on its way to the array is good, and a row that is
    // not yet good has its good write pending.
    logic                          walk_now;
    logic         [BANK_SET_W-1:0] walk_row;
    logic                          valid_d;
    logic                          valid_m;
    hs_repl_row_t                  check_row;
    hs_repl_row_t                  moved_row;
    logic                          write_pending;
    logic         [BANK_SET_W-1:0] write_row;
    logic         [   STATE_W-1:0] write_word;
    logic                          write_ok;
    logic         [ BANK_SETS-1:0] row_covered;

    assign walk_now = u_pipe.g_bank[b].u_bank.walk_q;
    assign walk_row = u_pipe.g_bank[b].u_bank.walk_row_q;
    assign valid_d = u_pipe.g_bank[b].u_bank.valid_d_q;
    assign valid_m = u_pipe.g_bank[b].u_bank.valid_m_q;
    assign check_row = u_pipe.g_bank[b].u_bank.check_d_q.state;
    assign moved_row = u_pipe.g_bank[b].u_bank.moved_row;
    assign write_pending = u_pipe.g_bank[b].u_bank.state_we_q;
    assign write_row = u_pipe.g_bank[b].u_bank.state_wrow_q;
    assign write_word = u_pipe.g_bank[b].u_bank.state_wword_q;
    assign write_ok = is_permutation(
        hs_repl_row_t'(write_word)
    ) && (write_word[STATE_W-1-:NUM_WAYS] == repl_parity(
        hs_repl_row_t'(write_word)
    ));

    always_comb begin
      for (int unsigned r = 0; r < BANK_SETS; r++) begin
        row_covered[r] = row_ok[r] || (write_pending && (32'(write_row) == r));
      end
    end

    decide_row_permutation :
    assert property (@(posedge clk_i) !rst_ni || !valid_d || is_permutation(check_row));
    commit_row_permutation :
    assert property (@(posedge clk_i) !rst_ni || !valid_m || is_permutation(moved_row));
    state_write_good :
    assert property (@(posedge clk_i) !rst_ni || !write_pending || write_ok);
    walk_done_stays :
    assert property (@(posedge clk_i) !rst_ni || !walk_written_q || !walk_now);

    for (genvar r = 0; r < BANK_SETS; r++) begin : g_row
      state_row_covered :
      assert property (@(posedge clk_i) !rst_ni || (walk_now && (32'(walk_row) <= r))
                       || row_covered[r]);
    end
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

`ifndef HS_FV_BANKS
    commit_after_issue :
    assert property (@(posedge clk_i) !rst_ni || (commit_valid[b] == issued_q[HOLD_STAGES-1]));
    commit_line_issued :
    assert property (@(posedge clk_i) !rst_ni || !commit_valid[b]
                     || (commit[b].line == issued_line_q[HOLD_STAGES-1]));
`endif
  end

`ifdef HS_FV_CHECK_LINES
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
