// Decide stage of a tag bank: candidates, prediction, victim and outcome
//
// The candidates are the partition mask less the ways an MSHR holds (registered
// in check, less those freed since) and the ways with uncorrectable tags. From
// hit, bypass and victim the stage derives every action of the commit: tag and
// recency writes, MSHR and WBB allocations, the data operation, responses and
// the record. A merged target completed from its MSHR's fill looks up its set
// only for the owner, the prediction and the error checks, and changes nothing.

module hs_tag_decide
  import hs_pkg::*;
  import hs_tag_pkg::*;
(
    input  hs_cfg_t                             cfg_i,
    input  hs_tag_op_t                          op_i,
    input  hs_tag_check_t                       check_i,
    input  hs_tag_row_t                         words_i,
    input  logic             [   NUM_MSHRS-1:0] mshr_holds_way_i,
    input  hs_pred_partial_t [NUM_POLICIES-1:0] pred_partial_i,
    output hs_tag_commit_t                      commit_o
);

  hs_req_t req;
  hs_set_t set;

  assign req = op_i.req;
  assign set = line_set(req.line);

  // Served read or error completion
  logic served;
  logic fill_failed;

  assign served      = req.from_fill && !req.fill_error;
  assign fill_failed = req.from_fill && req.fill_error;

  // Hit in a clean way, or in a way that SECDED corrected
  logic            hit;
  hs_way_t         hit_way;
  hs_lookup_bits_t bits;

  assign hit     = (check_i.hit || check_i.fix_hit) && !req.from_fill;
  assign hit_way = check_i.fix_hit ? check_i.fix_way : check_i.hit_way;
  assign bits    = check_i.fix_hit ? check_i.fix_bits : check_i.bits;

  // Entries of the row
  hs_tag_entry_t [NUM_WAYS-1:0] entry;
  hs_way_mask_t                 valid_ways;

  always_comb begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      entry[w]      = words_i[w][TAG_ENTRY_W-1:0];
      valid_ways[w] = entry[w].valid && !check_i.ue[w];
    end
  end

  // Pending ways as of this cycle. No MSHR of this set can be allocated
  // between check and decide, because the set is held from issue to commit.
  hs_way_mask_t pending;
  hs_way_mask_t cand;

  always_comb begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      pending[w] = check_i.pending[w] && mshr_holds_way_i[check_i.holder[w]];
    end
  end

  assign cand = cfg_i.part_mask[req.part] & ~pending & ~check_i.ue;

  // Prediction and replacement
  hs_yout_t      [NUM_POLICIES-1:0] yout;
  hs_yout_t      [NUM_POLICIES-1:0] hit_yout;
  hs_yout_t      [NUM_POLICIES-1:0] miss_yout;
  logic                             bypass;
  logic                             victim_valid;
  hs_way_t                          victim_way;
  hs_pos_t                          new_pos;
  logic                             unused_move_valid;
  hs_repl_move_t                    move;

  // y_out for the lookup's bits, for a hit and for a miss
  hs_pred_finish u_finish (
      .partial_i  (pred_partial_i),
      .bits_i     (bits),
      .yout_o     (yout),
      .hit_yout_o (hit_yout),
      .miss_yout_o(miss_yout)
  );

  hs_repl_decide u_repl (
      .cfg_i         (cfg_i),
      .row_i         (check_i.state),
      .valid_i       (valid_ways),
      .cand_i        (cand),
      .hit_i         (hit),
      .hit_way_i     (hit_way),
      .predicted_i   (op_i.predicted),
      .policy_i      (check_i.policy),
      .yout_i        (yout),
      .hit_yout_i    (hit_yout),
      .miss_yout_i   (miss_yout),
      .bypass_o      (bypass),
      .victim_valid_o(victim_valid),
      .victim_way_o  (victim_way),
      .new_pos_o     (new_pos),
      // A state write is always a move, so the decision's own flag goes unused
      .update_o      (unused_move_valid),
      .access_way_o  (move.way),
      .access_pos_o  (move.from),
      .reuse_o       (move.reuse),
      .lastmiss_o    (move.lastmiss)
  );

  assign move.to = new_pos;

  // Outcome
  logic          access;
  logic          write;
  logic          atomic;
  logic          returns;
  logic          inval;
  logic          tag_error;
  logic          failed;
  logic          into_way;
  logic          miss;
  logic          alloc;
  logic          fetch;
  logic          around;
  logic          dirty_victim;
  hs_tag_entry_t victim;
  hs_way_t       way;
  hs_outcome_e   outcome;

  // Maintenance acts on the matching way by address, or on the named way if
  // it is valid with a correctable tag. A drop by set and way also clears a
  // way whose tag cannot be corrected.
  logic          maint;
  hs_way_t       maint_way;
  logic          maint_found;
  logic          maint_ue;
  logic          maint_writeback;
  logic          maint_drop;
  logic          maint_clear;

  always_comb begin
    maint           = req.op == OP_MAINT;
    maint_way       = req.maint.by_way ? req.maint.way : hit_way;
    maint_found     = maint && (req.maint.by_way ? valid_ways[req.maint.way] : hit);
    maint_ue        = maint && req.maint.by_way && check_i.ue[req.maint.way];
    maint_writeback = maint_found && entry[maint_way].dirty && maint_cleans(req.maint.kind);
    maint_drop      = (maint_found || maint_ue) && maint_drops(req.maint.kind);
    maint_clear     = maint_found && entry[maint_way].dirty && (req.maint.kind == MAINT_CLEAN);
  end

  assign access = is_access(req.op);
  assign write = req.op == OP_WRITE;
  assign atomic = req.op == OP_ATOMIC;
  assign returns = atomic && atomic_returns(req.atomic.kind);
  assign inval = req.op == OP_FILL_INVAL;

  // A read or atomic replay into its filled way that misses has lost the
  // line, which only an uncorrectable tag can cause. It has no MSHR to fetch
  // with and answers SLVERR like the tag error. A re-arm misses by rule and
  // decides like a new request.
  assign into_way = replay_into_way(req);
  assign tag_error    = access && !hit && !req.from_fill &&
      ((check_i.ue != '0) || (!write && into_way));
  assign failed = tag_error || fill_failed;
  assign miss = access && !hit && !tag_error && !req.from_fill;

  // A write replay found its line gone, which only a tag error elsewhere in
  // the row can cause. It has no MSHR to fetch with, so it is written around.
  // An atomic without a way fetches without allocating and is written around
  // from the fill.
  assign alloc = miss && victim_valid && !(write && into_way);
  assign fetch = miss && (!write || (alloc && !req.full_line));
  assign around = miss && (write || atomic) && !alloc;
  assign victim = entry[maint?maint_way : victim_way];
  assign dirty_victim = alloc && victim.valid && victim.dirty;
  assign way = maint ? maint_way : (hit ? hit_way : victim_way);

  always_comb begin
    if (maint) begin
      outcome = maint_found ? OUT_HIT : OUT_NOALLOC;
    end else if (hit) begin
      outcome = OUT_HIT;
    end else if (served || (miss && bypass)) begin
      outcome = OUT_BYPASS;
    end else if (alloc) begin
      outcome = OUT_MISS;
    end else begin
      outcome = OUT_NOALLOC;
    end
  end

  // Tag row change
  logic          tag_modify;
  hs_tag_entry_t tag_entry;

  always_comb begin
    tag_modify = 1'b0;
    tag_entry  = entry[way];
    if (maint_drop) begin
      tag_modify      = 1'b1;
      tag_entry.valid = 1'b0;
      tag_entry.dirty = 1'b0;
      if (maint_ue) begin
        tag_entry = '0;
      end
    end else if (maint_clear) begin
      tag_modify      = 1'b1;
      tag_entry.dirty = 1'b0;
    end else if (alloc) begin
      tag_modify      = 1'b1;
      tag_entry.tag   = line_tag(req.line);
      tag_entry.valid = 1'b1;
      tag_entry.dirty = write && req.full_line;
    end else if (hit && inval) begin
      tag_modify      = 1'b1;
      tag_entry.valid = 1'b0;
      tag_entry.dirty = 1'b0;
    end else if (hit && (write || (req.op == OP_ATOMIC)) && !entry[way].dirty) begin
      tag_modify      = 1'b1;
      tag_entry.dirty = 1'b1;
    end
  end

  // Data array operation
  hs_dop_t dop;
  logic    dop_valid;

  always_comb begin
    dop         = '0;
    dop.set     = set;
    dop.way     = way;
    dop.tag     = (dirty_victim || maint_writeback) ? victim.tag : line_tag(req.line);
    dop.wbb     = op_i.wbb_rsv;
    dop.beats   = req.beats;
    dop.rdb_row = req.rdb_row;
    dop.wslot   = req.wslot;
    dop.atomic  = req.atomic;
    dop.readout = dirty_victim || maint_writeback;
    dop.act     = DACT_NONE;
    if (hit && (req.op == OP_READ)) begin
      dop.act = DACT_READ;
    end else if (hit && atomic) begin
      dop.act = DACT_ATOMIC;
    end else if (hit && access) begin
      dop.act = DACT_WRITE;
    end else if (alloc && write && req.full_line) begin
      dop.act = DACT_WRITE;
    end else if (around && write) begin
      dop.act = DACT_AROUND;
    end else if (failed && !write && (!atomic || returns)) begin
      dop.act = DACT_ERROR;
    end
  end

  assign dop_valid = dop.readout || (dop.act != DACT_NONE);

  // Commit
  hs_mshr_idx_t mshr_idx;

  assign mshr_idx = maint ? '0 : (req.replay ? req.mshr : op_i.mshr_rsv);

  // A dropped line keeps its position and loses its reuse and lastmiss bits
  hs_repl_move_t maint_move;

  always_comb begin
    maint_move          = '0;
    maint_move.way      = maint_way;
    maint_move.from     = check_i.state[maint_way].pos;
    maint_move.to       = check_i.state[maint_way].pos;
    maint_move.reuse    = '0;
    maint_move.lastmiss = 1'b0;
  end

  always_comb begin
    commit_o                    = '0;

    commit_o.tag_write          = tag_modify || (check_i.ce != '0);
    commit_o.tag_modify         = tag_modify;
    commit_o.tag_way            = way;
    commit_o.tag_entry          = tag_entry;

    commit_o.state_move         = (access && (alloc || (hit && op_i.predicted))) || maint_drop;
    commit_o.state_write        = commit_o.state_move || check_i.state_error;
    commit_o.state              = check_i.state;
    commit_o.move               = maint ? maint_move : move;

    commit_o.dop_valid          = dop_valid;
    commit_o.dop                = dop;

    // A re-arm that allocates tells its MSHR the new way, fetch or not. One
    // that is written around or fails is known from its commit record.
    commit_o.mshr_alloc_valid   = fetch || (req.rearm && alloc);
    commit_o.mshr_alloc.idx     = mshr_idx;
    commit_o.mshr_alloc.line    = req.line;
    commit_o.mshr_alloc.way     = victim_way;
    commit_o.mshr_alloc.alloc   = alloc;
    commit_o.mshr_alloc.fwd     = op_i.pinned && fetch;
    commit_o.mshr_alloc.fwd_idx = op_i.pin;
    commit_o.mshr_alloc.primary = req;
    commit_o.mshr_alloc.wbb     = op_i.wbb_rsv;
    commit_o.mshr_alloc.rearm   = req.rearm;
    commit_o.mshr_unrsv         = op_i.mshr_took && !fetch;

    commit_o.wbb_alloc_valid    = dirty_victim || around || maint_writeback;
    commit_o.wbb_alloc.idx      = op_i.wbb_rsv;
    commit_o.wbb_alloc.line     = around ? req.line : {victim.tag, set};
    commit_o.wbb_alloc.around   = around;
    commit_o.wbb_unrsv          = op_i.wbb_took && !(dirty_victim || around || maint_writeback);

    commit_o.unpin              = op_i.pinned && !fetch;
    commit_o.data_return        = op_i.data_took && !dop_valid;

    commit_o.bresp_valid        = failed && (write || atomic);
    commit_o.bresp.slot         = req.wslot;
    commit_o.bresp.resp         = RESP_SLVERR;

    commit_o.train_valid        = op_i.predicted;
    commit_o.train.set          = set;
    commit_o.train.line         = req.line;
    commit_o.train.bits         = bits;
    commit_o.train.yout         = yout;

    // Report the worst error of the set: an uncorrectable tag, a repaired
    // state row, a correctable tag. Tag errors name their lowest way, and the
    // lesser kinds go in others so that each of them is counted.
    for (int w = NUM_WAYS - 1; w >= 0; w--) begin
      if (check_i.ce[w]) begin
        commit_o.err.kind = ERR_TAG_CE;
        commit_o.err.way  = hs_way_t'(w);
      end
    end
    if (check_i.state_error) begin
      commit_o.err.kind = ERR_STATE;
      commit_o.err.way  = check_i.state_error_way;
    end
    for (int w = NUM_WAYS - 1; w >= 0; w--) begin
      if (check_i.ue[w]) begin
        commit_o.err.kind = ERR_TAG_UE;
        commit_o.err.way  = hs_way_t'(w);
      end
    end
    if ((check_i.ue != '0) || check_i.state_error) begin
      commit_o.err.others[ERR_TAG_CE-1] = (check_i.ce != '0);
      commit_o.err.others[ERR_STATE-1]  = check_i.state_error && (check_i.ue != '0);
    end
    commit_o.err_valid        = ((check_i.ce | check_i.ue) != '0) || check_i.state_error;
    commit_o.err.set          = set;
    commit_o.err.line         = req.line;

    commit_o.rec.op           = req.op;
    commit_o.rec.replay       = req.replay;
    commit_o.rec.line         = req.line;
    commit_o.rec.set          = set;
    commit_o.rec.pc           = req.pc;
    commit_o.rec.part         = req.part;
    commit_o.rec.offset       = req.offset;
    commit_o.rec.outcome      = outcome;
    commit_o.rec.way          = way;
    commit_o.rec.victim_valid = (alloc && victim.valid) || maint_found;
    commit_o.rec.victim_dirty = dirty_victim || (maint_found && victim.dirty);
    commit_o.rec.victim_line  = {victim.tag, set};
    commit_o.rec.pending      = pending;
    commit_o.rec.policy       = check_i.policy;
    commit_o.rec.predicted    = op_i.predicted;
    commit_o.rec.yout         = op_i.predicted ? yout : '0;
    commit_o.rec.new_pos      = maint ? check_i.state[maint_way].pos : new_pos;
    commit_o.rec.mshr         = mshr_idx;
    commit_o.rec.wbb          = op_i.wbb_rsv;
    commit_o.rec.resp         = failed ? RESP_SLVERR : RESP_OKAY;
    commit_o.rec.maint        = req.maint;
    commit_o.rec.epoch        = cfg_i.epoch;
    commit_o.rec.merged       = req.merged;
    commit_o.rec.from_fill    = req.from_fill;
  end

endmodule
