// One tag bank: request queue, issue, lookup, check, decide and commit
//
// The bank issues an MSHR replay or the oldest eligible queued request, or
// appends a queued request to the live MSHR of its line. An issued one reads
// the set's tags, replacement state and owner in lookup, corrects and compares
// the tags in check, decides in decide and applies the result in commit, four
// cycles after issue. Nothing stalls after issue, which is why every hazard and
// credit is settled before it. After reset the bank walks its sets once to
// write invalid tags and identity recency rows.

module hs_tag_bank
  import hs_pkg::*;
  import hs_tag_pkg::*;
#(
    parameter int unsigned BANK = 0
) (
    input  logic    clk_i,
    input  logic    rst_ni,
    input  hs_cfg_t cfg_i,
    output logic    init_done_o,
    input  logic    open_i,
    input  logic    issue_en_i,
    output logic    idle_o,

    // Requests from the ingress
    input  logic    req_valid_i,
    input  hs_req_t req_i,
    output logic    req_ready_o,

    // Replay from the MSHR file, with its WBB and OWT hazards
    input  logic        replay_valid_i,
    input  hs_req_t     replay_i,
    input  logic        replay_hold_i,
    input  logic        replay_pin_valid_i,
    input  hs_wbb_idx_t replay_pin_i,
    output logic        replay_issue_o,

    // Maintenance operation from the engine, with its line or way hold
    input  logic    maint_valid_i,
    input  hs_req_t maint_i,
    input  logic    maint_hold_i,
    output logic    maint_issue_o,

    // Issue candidates and grant from the cross-bank arbiter
    output logic    any_valid_o,
    output logic    any_pred_o,
    output logic    any_replay_o,
    output logic    np_valid_o,
    input  logic    grant_any_i,
    input  logic    grant_np_i,
    output logic    issue_o,
    output hs_req_t issue_req_o,

    // Table state
    input logic     [NUM_MSHRS-1:0] mshr_valid_i,
    input logic     [NUM_MSHRS-1:0] mshr_full_i,
    input hs_line_t [NUM_MSHRS-1:0] mshr_line_i,
    input logic     [NUM_MSHRS-1:0] mshr_holds_way_i,
    input hs_way_t  [NUM_MSHRS-1:0] mshr_way_i,
    input logic     [  NUM_WBB-1:0] wbb_valid_i,
    input hs_line_t [  NUM_WBB-1:0] wbb_line_i,
    input logic     [  NUM_WBB-1:0] wbb_around_i,
    input logic     [  NUM_WBB-1:0] wbb_newest_i,
    input logic     [  NUM_OWT-1:0] owt_valid_i,
    input hs_line_t [  NUM_OWT-1:0] owt_line_i,

    // OWT allocation by the memory port's AW of this cycle, and the entries
    // that a B response retires in this cycle
    input logic                      owt_alloc_valid_i,
    input hs_wbb_idx_t               owt_alloc_wbb_i,
    input hs_owt_idx_t               owt_alloc_idx_i,
    input logic        [NUM_OWT-1:0] owt_retire_i,

    // MSHR reservation and allocation
    input  logic           mshr_rsv_valid_i,
    input  hs_mshr_idx_t   mshr_rsv_idx_i,
    output logic           mshr_take_o,
    output logic           mshr_alloc_valid_o,
    output hs_mshr_alloc_t mshr_alloc_o,
    output logic           mshr_unrsv_valid_o,
    output hs_mshr_idx_t   mshr_unrsv_o,

    // Append to a live MSHR at issue
    output logic       mshr_append_valid_o,
    output hs_append_t mshr_append_o,

    // WBB reservation, allocation and pins
    input  logic          wbb_rsv_valid_i,
    input  hs_wbb_idx_t   wbb_rsv_idx_i,
    output logic          wbb_take_o,
    output logic          wbb_alloc_valid_o,
    output hs_wbb_alloc_t wbb_alloc_o,
    output logic          wbb_unrsv_valid_o,
    output hs_wbb_idx_t   wbb_unrsv_o,
    output logic          wbb_pin_valid_o,
    output hs_wbb_idx_t   wbb_pin_o,
    output logic          wbb_unpin_valid_o,
    output hs_wbb_idx_t   wbb_unpin_o,

    // Data array operations and the queue pops of this bank's two data banks
    output logic                  dop_valid_o,
    output hs_dop_t               dop_o,
    input  logic    [BANK_DQ-1:0] dq_pop_i,

    output logic      bresp_valid_o,
    output hs_bresp_t bresp_o,

    // Prediction and training
    input  logic                                pred_ready_i,
    input  hs_pred_partial_t [NUM_POLICIES-1:0] pred_partial_i,
    output logic                                train_valid_o,
    output hs_train_req_t                       train_o,

    // Set owner
    output logic       owner_rd_valid_o,
    output hs_set_t    owner_rd_set_o,
    input  hs_owner_t  owner_i,
    input  hs_policy_t dominant_i,        // for the operation in decide
    output logic       decide_valid_o,
    output logic       lookup_closing_o,

    output logic        err_valid_o,
    output hs_err_evt_t err_o,
    output logic        commit_valid_o,
    output hs_commit_t  commit_o
);

  `include "hs_assert.svh"

  // Pipeline registers
  logic                            valid_l_q;
  logic                            valid_c_q;
  logic                            valid_d_q;
  logic                            valid_m_q;
  hs_tag_op_t                      op_l_q;
  hs_tag_op_t                      op_c_q;
  hs_tag_op_t                      op_d_q;
  hs_tag_check_t                   check_d_q;
  logic                            may_write_d_q;
  hs_tag_row_t                     words_d_q;
  hs_tag_commit_t                  commit_m_q;
  hs_tag_row_t                     words_m_q;
  hs_way_mask_t                    ue_m_q;

  // Initialisation walk
  logic                            walk_q;
  logic           [BANK_SET_W-1:0] walk_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q     <= 1'b1;
      walk_row_q <= '0;
    end else if (walk_q) begin
      walk_row_q <= walk_row_q + 1'b1;
      if (32'(walk_row_q) == BANK_SETS - 1) begin
        walk_q <= 1'b0;
      end
    end
  end

  assign init_done_o = !walk_q;

  // Sets held from issue
  logic    [HOLD_STAGES-1:0] busy_valid;
  hs_set_t [HOLD_STAGES-1:0] busy_set;

  assign busy_valid = {valid_m_q, valid_d_q, valid_c_q, valid_l_q};
  assign busy_set = {
    commit_m_q.rec.set,
    line_set(op_d_q.req.line),
    line_set(op_c_q.req.line),
    line_set(op_l_q.req.line)
  };

  // Data queue credits
  logic [BANK_DQ-1:0][CREDIT_W-1:0] credit_q;
  logic [BANK_DQ-1:0]               credit_ok;

  for (genvar k = 0; k < BANK_DQ; k++) begin : g_credit_ok
    assign credit_ok[k] = credit_q[k] != '0;
  end

  // Issue stage. The lookup slot in the commit cycle of an operation that may
  // write its tag row is left empty, because the tag SRAM has one port.
  logic       lookup_open;
  logic                issue;
  hs_req_t             issue_req;
  hs_tag_op_t          issue_op;
  logic                pin_take;
  logic  [BANK_DQ-1:0] data_take;

  assign lookup_open = !(valid_d_q && may_write_d_q);

  // A new access in check may miss and rewrite its set row, which closes the
  // slot in the next cycle. The cross-bank grant reads only its kind, so the
  // tag compare stays off the grant.
  assign lookup_closing_o = valid_c_q && is_access(op_c_q.req.op) && !op_c_q.req.replay;

  hs_tag_select #(
      .BANK(BANK)
  ) u_select (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .open_i            (open_i),
      .issue_en_i        (issue_en_i),
      .lookup_open_i     (lookup_open),
      .req_valid_i       (req_valid_i),
      .req_i             (req_i),
      .req_ready_o       (req_ready_o),
      .replay_valid_i    (replay_valid_i),
      .replay_i          (replay_i),
      .replay_hold_i     (replay_hold_i),
      .replay_pin_valid_i(replay_pin_valid_i),
      .replay_pin_i      (replay_pin_i),
      .replay_issue_o    (replay_issue_o),
      .maint_valid_i     (maint_valid_i),
      .maint_i           (maint_i),
      .maint_hold_i      (maint_hold_i),
      .maint_issue_o     (maint_issue_o),
      .any_valid_o       (any_valid_o),
      .any_pred_o        (any_pred_o),
      .any_replay_o      (any_replay_o),
      .np_valid_o        (np_valid_o),
      .grant_any_i       (grant_any_i),
      .grant_np_i        (grant_np_i),
      .mshr_valid_i      (mshr_valid_i),
      .mshr_line_i       (mshr_line_i),
      .mshr_full_i       (mshr_full_i),
      .mshr_holds_way_i  (mshr_holds_way_i),
      .mshr_way_i        (mshr_way_i),
      .wbb_valid_i       (wbb_valid_i),
      .wbb_line_i        (wbb_line_i),
      .wbb_around_i      (wbb_around_i),
      .wbb_newest_i      (wbb_newest_i),
      .owt_valid_i       (owt_valid_i),
      .owt_line_i        (owt_line_i),
      .owt_alloc_valid_i (owt_alloc_valid_i),
      .owt_alloc_wbb_i   (owt_alloc_wbb_i),
      .owt_alloc_idx_i   (owt_alloc_idx_i),
      .owt_retire_i      (owt_retire_i),
      .mshr_alloc_valid_i(mshr_alloc_valid_o),
      .mshr_alloc_idx_i  (mshr_alloc_o.idx),
      .mshr_alloc_line_i (mshr_alloc_o.line),
      .mshr_alloc_way_i  (mshr_alloc_o.way),
      .mshr_alloc_holds_i(mshr_alloc_o.alloc),
      .wbb_alloc_valid_i (wbb_alloc_valid_o),
      .wbb_alloc_idx_i   (wbb_alloc_o.idx),
      .wbb_alloc_line_i  (wbb_alloc_o.line),
      .busy_valid_i      (busy_valid),
      .busy_set_i        (busy_set),
      .mshr_rsv_valid_i  (mshr_rsv_valid_i),
      .mshr_rsv_idx_i    (mshr_rsv_idx_i),
      .wbb_rsv_valid_i   (wbb_rsv_valid_i),
      .wbb_rsv_idx_i     (wbb_rsv_idx_i),
      .credit_ok_i       (credit_ok),
      .pred_ready_i      (pred_ready_i),
      .issue_o           (issue),
      .mshr_take_o       (mshr_take_o),
      .wbb_take_o        (wbb_take_o),
      .data_take_o       (data_take),
      .pin_valid_o       (pin_take),
      .issue_req_o       (issue_req),
      .issue_op_o        (issue_op),
      .append_valid_o    (mshr_append_valid_o),
      .append_o          (mshr_append_o)
  );

  assign issue_o         = issue;
  assign issue_req_o     = issue_req;
  assign wbb_pin_valid_o = pin_take;
  assign wbb_pin_o       = issue_op.pin;

  // Lookup: tag row, state row and owner. The row has a register of its own
  // in front of the macros, because their address pins would otherwise load
  // the lookup set that the issue checks compare.
  logic [BANK_SET_W-1:0] row_l_q;

  always_ff @(posedge clk_i) begin
    if (issue) begin
      row_l_q <= line_row(issue_req.line);
    end
  end

  hs_tag_row_t                    tag_words;
  hs_tag_entry_t [  NUM_WAYS-1:0] tag_raw;
  hs_way_mask_t                   tag_ce;
  hs_way_mask_t                   tag_ue;
  logic                           tag_wr_valid;
  logic          [BANK_SET_W-1:0] tag_wr_row;
  hs_tag_row_t                    tag_wr_words;
  hs_way_mask_t                   tag_wr_raw;

  hs_tag_array u_tags (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .rd_valid_i(valid_l_q),
      .rd_row_i  (row_l_q),
      .rd_words_o(tag_words),
      .rd_raw_o  (tag_raw),
      .rd_ce_o   (tag_ce),
      .rd_ue_o   (tag_ue),
      .wr_valid_i(tag_wr_valid),
      .wr_row_i  (tag_wr_row),
      .wr_words_i(tag_wr_words),
      .wr_raw_i  (tag_wr_raw)
  );

  // Replacement state, one parity bit per way above the row
  logic         [   STATE_W-1:0] state_rdata;
  hs_repl_row_t                  state_stored;
  hs_way_mask_t                  state_parity;
  logic                          state_we;
  logic         [BANK_SET_W-1:0] state_wrow;
  hs_repl_row_t                  state_wdata;
  logic                          state_we_q;
  logic         [BANK_SET_W-1:0] state_wrow_q;
  logic         [   STATE_W-1:0] state_wword_q;

  hs_ram_1r1w #(
      .DEPTH(BANK_SETS),
      .WIDTH(STATE_W)
  ) u_state (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (valid_l_q),
      .raddr_i(row_l_q),
      .rdata_o(state_rdata),
      .we_i   (state_we_q),
      .waddr_i(state_wrow_q),
      .wdata_i(state_wword_q)
  );

  assign owner_rd_valid_o = valid_l_q;
  assign owner_rd_set_o   = {row_l_q, 1'(BANK)};

  // Check. The stored tags are compared as read, beside the SECDED decode, and
  // a way with any error is left to the corrected compare. Only that second
  // compare waits for the correction, and it ends at the stage register.
  hs_tag_entry_t [ NUM_WAYS-1:0]                entry;
  hs_way_mask_t                                 raw_match;
  hs_way_mask_t                                 clean_match;
  hs_way_mask_t                                 fix_match;
  hs_way_mask_t                                 pos_zero;
  hs_way_mask_t                                 lastmiss;
  logic                                         clean_dirty;
  hs_tag_check_t                                check;
  hs_repl_row_t                                 state_row;
  logic                                         state_error;
  hs_way_t                                      state_error_way;
  logic                                         may_write;
  logic          [NUM_MSHRS-1:0]                in_set_hold;
  logic          [ NUM_WAYS-1:0][NUM_MSHRS-1:0] holds;

  always_comb begin
    for (int m = 0; m < NUM_MSHRS; m++) begin
      in_set_hold[m] = mshr_holds_way_i[m] &&
          (line_set(mshr_line_i[m]) == line_set(op_c_q.req.line));
      for (int w = 0; w < NUM_WAYS; w++) begin
        holds[w][m] = in_set_hold[m] && (mshr_way_i[m] == hs_way_t'(w));
      end
    end
  end

  // A damaged state row is replaced before anything reads it
  assign {state_parity, state_stored} = state_rdata;

  hs_repl_guard u_guard (
      .row_i      (state_stored),
      .parity_i   (state_parity),
      .row_o      (state_row),
      .error_o    (state_error),
      .error_way_o(state_error_way)
  );

  always_comb begin
    check       = '0;
    clean_dirty = 1'b0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      entry[w]       = tag_words[w][TAG_ENTRY_W-1:0];
      raw_match[w]   = tag_raw[w].valid && (tag_raw[w].tag == line_tag(op_c_q.req.line));
      clean_match[w] = raw_match[w] && !tag_ce[w] && !tag_ue[w];
      fix_match[w]   = tag_ce[w] && entry[w].valid && (entry[w].tag == line_tag(op_c_q.req.line));
      pos_zero[w]    = state_row[w].pos == '0;
      lastmiss[w]    = state_row[w].lastmiss;
      if (clean_match[w]) begin
        check.hit_way |= hs_way_t'(w);
        clean_dirty |= tag_raw[w].dirty;
      end
      if (fix_match[w]) begin
        check.fix_way |= hs_way_t'(w);
      end
    end

    check.hit               = clean_match != '0;
    check.bits.insert       = !check.hit;
    check.bits.burst        = (clean_match & pos_zero) != '0;
    check.bits.lastmiss     = (clean_match & lastmiss) != '0;
    check.fix_hit           = fix_match != '0;
    check.fix_bits.insert   = !check.fix_hit;
    check.fix_bits.burst    = (fix_match & pos_zero) != '0;
    check.fix_bits.lastmiss = (fix_match & lastmiss) != '0;
    check.ce                = tag_ce;
    check.ue                = tag_ue;
    check.state             = state_row;
    check.state_error       = state_error;
    check.state_error_way   = state_error_way;
    check.policy            = owner_i.owner;

    // Ways of this set that an MSHR holds, and the MSHR holding each
    for (int w = 0; w < NUM_WAYS; w++) begin
      check.pending[w] = holds[w] != '0;
      for (int m = 0; m < NUM_MSHRS; m++) begin
        if (holds[w][m]) begin
          check.holder[w] |= hs_mshr_idx_t'(m);
        end
      end
    end
  end

  // The row will be written on any miss, a first write to a clean line, an
  // invalidate that finds its line, or a scrub. A corrected way always means
  // a scrub, so the clean compare alone decides the rest. A completion from a
  // fill only ever scrubs.
  always_comb begin
    if (op_c_q.req.op == OP_FILL_INVAL) begin
      may_write = check.hit || (tag_ce != '0);
    end else if (op_c_q.req.op == OP_MAINT) begin
      if (op_c_q.req.maint.by_way) begin
        may_write = tag_raw[op_c_q.req.maint.way].valid || tag_ue[op_c_q.req.maint.way] ||
            (tag_ce != '0);
      end else begin
        may_write = check.hit || (tag_ce != '0);
      end
    end else if (op_c_q.req.from_fill) begin
      may_write = tag_ce != '0;
    end else begin
      may_write = !check.hit || (tag_ce != '0) || ((op_c_q.req.op != OP_READ) && !clean_dirty);
    end
  end

  // Decide. A follower set takes the dominant policy in effect for this
  // operation's commit, which is only known once it is in decide.
  hs_tag_commit_t commit_d;
  hs_tag_check_t  check_decide;
  logic           leader_d_q;

  always_comb begin
    check_decide = check_d_q;
    if (!leader_d_q) begin
      check_decide.policy = dominant_i;
    end
  end

  assign decide_valid_o = valid_d_q;

  hs_tag_decide u_decide (
      .cfg_i           (cfg_i),
      .op_i            (op_d_q),
      .check_i         (check_decide),
      .words_i         (words_d_q),
      .mshr_holds_way_i(mshr_holds_way_i),
      .pred_partial_i  (pred_partial_i),
      .commit_o        (commit_d)
  );

  // Stage registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_l_q     <= 1'b0;
      valid_c_q     <= 1'b0;
      valid_d_q     <= 1'b0;
      valid_m_q     <= 1'b0;
      op_l_q        <= '0;
      op_c_q        <= '0;
      op_d_q        <= '0;
      check_d_q     <= '0;
      leader_d_q    <= 1'b0;
      may_write_d_q <= 1'b0;
      words_d_q     <= '0;
      commit_m_q    <= '0;
      words_m_q     <= '0;
      ue_m_q        <= '0;
    end else begin
      valid_l_q <= issue;
      valid_c_q <= valid_l_q;
      valid_d_q <= valid_c_q;
      valid_m_q <= valid_d_q;
      if (issue) begin
        op_l_q <= issue_op;
      end
      if (valid_l_q) begin
        op_c_q <= op_l_q;
      end
      if (valid_c_q) begin
        op_d_q    <= op_c_q;
        check_d_q <= check;
        leader_d_q <= owner_i.leader;
        may_write_d_q <= may_write;
        words_d_q <= tag_words;
      end
      if (valid_d_q) begin
        commit_m_q <= commit_d;
        words_m_q  <= words_d_q;
        ue_m_q     <= check_d_q.ue;
      end
    end
  end

  // Commit: tag and state rows
  always_comb begin
    tag_wr_valid = walk_q || (valid_m_q && commit_m_q.tag_write);
    tag_wr_row   = walk_q ? walk_row_q : line_row(commit_m_q.rec.line);
    tag_wr_words = walk_q ? '0 : words_m_q;
    tag_wr_raw   = walk_q ? '0 : ue_m_q;
    if (!walk_q && commit_m_q.tag_modify) begin
      tag_wr_words[commit_m_q.tag_way] = hs_tag_word_t'(commit_m_q.tag_entry);
      tag_wr_raw[commit_m_q.tag_way]   = 1'b0;
    end
  end

  hs_repl_row_t moved_row;

  hs_repl_update u_update (
      .row_i     (commit_m_q.state),
      .update_i  (commit_m_q.state_move),
      .way_i     (commit_m_q.move.way),
      .from_i    (commit_m_q.move.from),
      .to_i      (commit_m_q.move.to),
      .reuse_i   (commit_m_q.move.reuse),
      .lastmiss_i(commit_m_q.move.lastmiss),
      .row_o     (moved_row)
  );

  assign state_we           = walk_q || (valid_m_q && commit_m_q.state_write);
  assign state_wrow         = walk_q ? walk_row_q : line_row(commit_m_q.rec.line);
  assign state_wdata        = walk_q ? repl_reset_row() : moved_row;

  // The state row is written one cycle after commit. Its move, parity and
  // fanout to the array's macros do not fit behind the commit register, and
  // the same-set hold keeps the next lookup of the set two cycles behind the
  // commit, so no read sees the row before the write lands.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_we_q    <= 1'b0;
      state_wrow_q  <= '0;
      state_wword_q <= '0;
    end else begin
      state_we_q <= state_we;
      if (state_we) begin
        state_wrow_q  <= state_wrow;
        state_wword_q <= {repl_parity(state_wdata), state_wdata};
      end
    end
  end

  // Commit: tables, data array, responses, training, record
  assign mshr_alloc_valid_o = valid_m_q && commit_m_q.mshr_alloc_valid;
  assign mshr_alloc_o       = commit_m_q.mshr_alloc;
  assign mshr_unrsv_valid_o = valid_m_q && commit_m_q.mshr_unrsv;
  assign mshr_unrsv_o       = commit_m_q.rec.mshr;
  assign wbb_alloc_valid_o  = valid_m_q && commit_m_q.wbb_alloc_valid;
  assign wbb_alloc_o        = commit_m_q.wbb_alloc;
  assign wbb_unrsv_valid_o  = valid_m_q && commit_m_q.wbb_unrsv;
  assign wbb_unrsv_o        = commit_m_q.wbb_alloc.idx;
  assign wbb_unpin_valid_o  = valid_m_q && commit_m_q.unpin;
  assign wbb_unpin_o        = commit_m_q.mshr_alloc.fwd_idx;
  assign dop_valid_o        = valid_m_q && commit_m_q.dop_valid;
  assign dop_o              = commit_m_q.dop;
  assign bresp_valid_o      = valid_m_q && commit_m_q.bresp_valid;
  assign bresp_o            = commit_m_q.bresp;
  assign train_valid_o      = valid_m_q && commit_m_q.train_valid;
  assign train_o            = commit_m_q.train;
  assign err_valid_o        = valid_m_q && commit_m_q.err_valid;
  assign err_o              = commit_m_q.err;
  assign commit_valid_o     = valid_m_q;
  assign commit_o           = commit_m_q.rec;

  // Credit counts. The count with and without this cycle's issue is formed
  // beforehand, and the issue, which settles late, only picks one.
  logic [BANK_DQ-1:0][CREDIT_W-1:0] credit_kept;
  logic [BANK_DQ-1:0][CREDIT_W-1:0] credit_taken;
  logic [BANK_DQ-1:0]               credit_back;
  logic [BANK_DQ-1:0]               credit_take;

  always_comb begin
    for (int k = 0; k < BANK_DQ; k++) begin
      credit_back[k] = valid_m_q && commit_m_q.data_return &&
          (line_dq(commit_m_q.rec.line) == 1'(k));
      credit_kept[k] = credit_q[k] + CREDIT_W'(credit_back[k]) + CREDIT_W'(dq_pop_i[k]);
      credit_taken[k] = credit_kept[k] - CREDIT_W'(1);
      credit_take[k] = data_take[k];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= {BANK_DQ{CREDIT_W'(DATA_QUEUE_DEPTH)}};
    end else begin
      for (int k = 0; k < BANK_DQ; k++) begin
        credit_q[k] <= credit_take[k] ? credit_taken[k] : credit_kept[k];
      end
    end
  end

  assign idle_o = !(valid_l_q || valid_c_q || valid_d_q || valid_m_q);

  // Assertions
  `HS_ASSERT(issue_set_free, issue |-> !set_held(line_set(issue_req.line), busy_valid, busy_set))
  `HS_ASSERT(push_in_bank, req_valid_i |-> (req_i.line[0] == 1'(BANK)))
  `HS_ASSERT(issue_in_bank, issue |-> (issue_req.line[0] == 1'(BANK)))
  `HS_ASSERT(issue_after_walk, issue |-> !walk_q)
  `HS_ASSERT(lookup_row, valid_l_q |-> (row_l_q == line_row(op_l_q.req.line)))
  `HS_ASSERT(mshr_take_offered, mshr_take_o |-> mshr_rsv_valid_i)
  `HS_ASSERT(wbb_take_offered, wbb_take_o |-> wbb_rsv_valid_i)
  `HS_ASSERT(tag_port_free, !(valid_l_q && tag_wr_valid))
  `HS_ASSERT(tag_write_foreseen, (valid_d_q && commit_d.tag_write) |-> may_write_d_q)
  `HS_ASSERT(
      write_replay_hits,
      (valid_d_q && replay_into_way(op_d_q.req
      ) && (op_d_q.req.op == OP_WRITE)) |-> (check_d_q.hit || check_d_q.fix_hit || (check_d_q.ue != '0)))
  `HS_ASSERT(
      atomic_replay_hits,
      (valid_d_q && replay_into_way(op_d_q.req
      ) && (op_d_q.req.op == OP_ATOMIC)) |-> (check_d_q.hit || check_d_q.fix_hit || (check_d_q.ue != '0)))
  `HS_ASSERT(
      read_replay_hits,
      (valid_d_q && replay_into_way(op_d_q.req
      ) && (op_d_q.req.op == OP_READ)) |-> (check_d_q.hit || check_d_q.fix_hit || (check_d_q.ue != '0)))

  // A re-arm always misses, because no other operation brings in a line that
  // an MSHR holds, and it tells its MSHR whenever it allocates or fetches
  `HS_ASSERT(rearm_misses,
             (valid_d_q && op_d_q.req.rearm) |-> !(check_d_q.hit || check_d_q.fix_hit))
  `HS_ASSERT(
      rearm_tells_mshr,
      (valid_d_q && op_d_q.req.rearm && (commit_d.rec.outcome == OUT_MISS)) |-> (commit_d.mshr_alloc_valid && commit_d.mshr_alloc.rearm))
  `HS_ASSERT(rearm_only_replay, (valid_d_q && commit_d.mshr_alloc.rearm) |-> op_d_q.req.rearm)
  `HS_ASSERT(
      rearm_own_mshr,
      (mshr_alloc_valid_o && mshr_alloc_o.rearm) |-> (mshr_valid_i[mshr_alloc_o.idx] && (mshr_line_i[mshr_alloc_o.idx] == mshr_alloc_o.line)))

  // A served read or an error completion changes no tag and allocates nothing
  `HS_ASSERT(
      from_fill_no_effect,
      (valid_d_q && op_d_q.req.from_fill) |-> !(commit_d.tag_modify || commit_d.state_move || commit_d.mshr_alloc_valid || commit_d.wbb_alloc_valid))
  `HS_ASSERT(merged_is_replay, (valid_d_q && op_d_q.req.merged) |-> op_d_q.req.replay)

  // A dop carries one tag, the victim's when it has a readout, so the action
  // behind a readout must not read the old row
  `HS_ASSERT(
      readout_action_blind,
      dop_valid_o && dop_o.readout |-> (dop_o.act inside {DACT_NONE, DACT_INVAL}) || ((dop_o.act == DACT_WRITE) && commit_m_q.mshr_alloc.primary.full_line))

  `HS_COVER(cover_state_repair, valid_c_q && state_error)

  `HS_ASSERT(
      maint_way_not_pending,
      (valid_d_q && (op_d_q.req.op == OP_MAINT) && op_d_q.req.maint.by_way) |-> !commit_d.rec.pending[op_d_q.req.maint.way])
  `HS_ASSERT(maint_no_mshr,
             (valid_d_q && (op_d_q.req.op == OP_MAINT)) |-> !commit_d.mshr_alloc_valid)

  for (genvar k = 0; k < BANK_DQ; k++) begin : g_credit_assert
    `HS_ASSERT(credit_in_range, 32'(credit_q[k]) <= DATA_QUEUE_DEPTH)
    `HS_ASSERT(credit_taken_when_free,
               (issue && issue_op.data_took && (line_dq(issue_req.line) == 1'(k))) |-> credit_ok[k])
  end

`ifndef HS_NO_ASSERT
  // The split compare and the registered pending mask give what a full
  // compare of the corrected tags and a decide-cycle MSHR search would give.
  hs_way_mask_t                 match;
  hs_way_mask_t                 full_match;
  logic         [NUM_MSHRS-1:0] in_set;
  logic         [NUM_MSHRS-1:0] in_set_d_q;
  hs_way_mask_t                 full_pending;

  assign match = clean_match | fix_match;

  always_comb begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      full_match[w] = !tag_ue[w] && entry[w].valid && (entry[w].tag == line_tag(op_c_q.req.line));
    end
    for (int m = 0; m < NUM_MSHRS; m++) begin
      in_set[m] = mshr_valid_i[m] && (line_set(mshr_line_i[m]) == line_set(op_c_q.req.line));
    end
    full_pending = '0;
    for (int m = 0; m < NUM_MSHRS; m++) begin
      if (in_set_d_q[m] && mshr_holds_way_i[m]) begin
        full_pending[mshr_way_i[m]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_set_d_q <= '0;
    end else if (valid_c_q) begin
      in_set_d_q <= in_set;
    end
  end

  `HS_ASSERT(one_hit_way, valid_c_q |-> $onehot0(match))
  `HS_ASSERT(split_compare_exact, valid_c_q |-> (match == full_match))
  `HS_ASSERT(pending_exact, valid_d_q |-> (commit_d.rec.pending == full_pending))

  // Credit conservation. Every credit out of a data queue's count is held
  // either by an access between issue and commit or by a data operation sent
  // and not yet popped, so a credit returned twice, a data operation sent
  // without one, or a pop with nothing queued fails on the cycle it happens.
  logic [BANK_DQ-1:0][CREDIT_W-1:0] dop_queued_q;
  logic [BANK_DQ-1:0][         2:0] took_in_flight;
  logic                             took_m_q;

  always_comb begin
    for (int k = 0; k < BANK_DQ; k++) begin
      took_in_flight[k] = 3'(valid_l_q && op_l_q.data_took && (line_dq(op_l_q.req.line) == 1'(k))) +
          3'(valid_c_q && op_c_q.data_took && (line_dq(op_c_q.req.line) == 1'(k))) +
          3'(valid_d_q && op_d_q.data_took && (line_dq(op_d_q.req.line) == 1'(k))) +
          3'(valid_m_q && took_m_q && (line_dq(commit_m_q.rec.line) == 1'(k)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dop_queued_q <= '0;
      took_m_q     <= 1'b0;
    end else begin
      if (valid_d_q) begin
        took_m_q <= op_d_q.data_took;
      end
      for (int k = 0; k < BANK_DQ; k++) begin
        dop_queued_q[k] <= dop_queued_q[k] + CREDIT_W'(dop_valid_o && (dop_o.set[1] == 1'(k))) -
            CREDIT_W'(dq_pop_i[k]);
      end
    end
  end

  for (genvar k = 0; k < BANK_DQ; k++) begin : g_credit_conserved
    `HS_ASSERT(pop_has_dop, dq_pop_i[k] |-> (dop_queued_q[k] != '0))
    `HS_ASSERT(credit_conserved,
               32'(credit_q[k]) + 32'(took_in_flight[k]) + 32'(dop_queued_q[k]) == DATA_QUEUE_DEPTH)
  end

  // Every position is held by exactly one way after a state write
  logic [(1 << POS_W)-1:0] positions_seen;

  always_comb begin
    positions_seen = '0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      positions_seen[moved_row[w].pos] = 1'b1;
    end
  end

  `HS_ASSERT(state_permutation,
             (valid_m_q && state_we) |-> (32'(positions_seen) == (32'(1) << NUM_WAYS) - 1))

  // The issue history is only meaningful once the pipeline has run a full
  // depth since reset, so the order check waits that long.
  logic [2:0] settled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q <= '0;
    end else if (settled_q != 3'(PIPE_STAGES)) begin
      settled_q <= settled_q + 3'd1;
    end
  end

  `HS_ASSERT(commit_in_issue_order, (settled_q == 3'(PIPE_STAGES)) |-> (valid_m_q == $past
                                    (issue, PIPE_STAGES - 1)))
`endif

endmodule
