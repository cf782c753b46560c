// Issue stage of one tag bank: replay, maintenance or queued request
//
// An MSHR replay goes first, maintenance takes turns with the queue, and the
// queue offers its best entry (a lookup before an append) and an unpredicted
// one for cycles in which the other bank holds the prediction slot. A queued
// request whose line has a live MSHR is appended to that MSHR's target list
// in the issue slot and never enters lookup. Everything an operation takes at
// issue is recorded in its pipeline entry, so the commit can return what it
// does not use.

module hs_tag_select
  import hs_pkg::*;
  import hs_tag_pkg::*;
#(
    parameter int unsigned BANK = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic open_i,
    input logic issue_en_i,
    input logic lookup_open_i,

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
    output logic any_valid_o,
    output logic any_pred_o,
    output logic any_replay_o,
    output logic np_valid_o,
    input  logic grant_any_i,
    input  logic grant_np_i,

    // Table state
    input logic     [NUM_MSHRS-1:0] mshr_valid_i,
    input hs_line_t [NUM_MSHRS-1:0] mshr_line_i,
    input logic     [NUM_MSHRS-1:0] mshr_full_i,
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

    // This bank's allocations in the current commit
    input logic         mshr_alloc_valid_i,
    input hs_mshr_idx_t mshr_alloc_idx_i,
    input hs_line_t     mshr_alloc_line_i,
    input hs_way_t      mshr_alloc_way_i,
    input logic         mshr_alloc_holds_i,
    input logic         wbb_alloc_valid_i,
    input hs_wbb_idx_t  wbb_alloc_idx_i,
    input hs_line_t     wbb_alloc_line_i,

    // Sets in lookup, check, decide and commit
    input logic    [HOLD_STAGES-1:0] busy_valid_i,
    input hs_set_t [HOLD_STAGES-1:0] busy_set_i,

    // Reservations and credits
    input logic                       mshr_rsv_valid_i,
    input hs_mshr_idx_t               mshr_rsv_idx_i,
    input logic                       wbb_rsv_valid_i,
    input hs_wbb_idx_t                wbb_rsv_idx_i,
    input logic         [BANK_DQ-1:0] credit_ok_i,
    input logic                       pred_ready_i,

    // Operation entering lookup, what it takes, and append to a live MSHR
    output logic                     issue_o,
    output logic                     mshr_take_o,
    output logic                     wbb_take_o,
    output logic       [BANK_DQ-1:0] data_take_o,
    output logic                     pin_valid_o,
    output hs_req_t                  issue_req_o,
    output hs_tag_op_t               issue_op_o,
    output logic                     append_valid_o,
    output hs_append_t               append_o
);

  `include "hs_assert.svh"

  typedef logic [NUM_MSHRS-1:0] mshr_mask_t;

  // Request queue
  logic         side_issue;
  hs_line_t     side_line;
  logic         q_any_valid;
  logic         q_any_pred;
  logic         q_any_mshr_take;
  logic         q_any_dq;
  hs_req_t      q_any_req;
  logic         q_any_pin_valid;
  hs_wbb_idx_t  q_any_pin;
  logic         q_any_append;
  logic         q_np_valid;
  logic         q_np_found;
  logic         q_np_mshr_take;
  logic         q_np_dq;
  hs_req_t      q_np_req;
  logic         q_np_pin_valid;
  hs_wbb_idx_t  q_np_pin;
  logic         q_np_append;
  hs_mshr_idx_t q_append_mshr;
  logic         pop_any;
  logic         pop_np;
  mshr_mask_t   append_stop;
  logic         queue_lookup_open;

  hs_tag_queue u_queue (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .open_i            (open_i),
      .lookup_open_i     (queue_lookup_open),
      .push_valid_i      (req_valid_i),
      .push_i            (req_i),
      .push_ready_o      (req_ready_o),
      .mshr_valid_i      (mshr_valid_i),
      .mshr_line_i       (mshr_line_i),
      .wbb_valid_i       (wbb_valid_i),
      .wbb_line_i        (wbb_line_i),
      .wbb_around_i      (wbb_around_i),
      .wbb_newest_i      (wbb_newest_i),
      .owt_valid_i       (owt_valid_i),
      .owt_line_i        (owt_line_i),
      .mshr_full_i       (mshr_full_i),
      .append_stop_i     (append_stop),
      .owt_alloc_valid_i (owt_alloc_valid_i),
      .owt_alloc_wbb_i   (owt_alloc_wbb_i),
      .owt_alloc_idx_i   (owt_alloc_idx_i),
      .owt_retire_i      (owt_retire_i),
      .mshr_alloc_valid_i(mshr_alloc_valid_i),
      .mshr_alloc_idx_i  (mshr_alloc_idx_i),
      .mshr_alloc_line_i (mshr_alloc_line_i),
      .wbb_alloc_valid_i (wbb_alloc_valid_i),
      .wbb_alloc_idx_i   (wbb_alloc_idx_i),
      .wbb_alloc_line_i  (wbb_alloc_line_i),
      .busy_valid_i      (busy_valid_i),
      .busy_set_i        (busy_set_i),
      .replay_issue_i    (side_issue),
      .replay_line_i     (side_line),
      .mshr_credit_i     (mshr_rsv_valid_i),
      .wbb_credit_i      (wbb_rsv_valid_i),
      .data_credit_i     (credit_ok_i),
      .pred_credit_i     (pred_ready_i),
      .any_valid_o       (q_any_valid),
      .any_pred_o        (q_any_pred),
      .any_mshr_take_o   (q_any_mshr_take),
      .any_dq_o          (q_any_dq),
      .any_req_o         (q_any_req),
      .any_pin_valid_o   (q_any_pin_valid),
      .any_pin_o         (q_any_pin),
      .any_append_o      (q_any_append),
      .np_valid_o        (q_np_valid),
      .np_found_o        (q_np_found),
      .np_mshr_take_o    (q_np_mshr_take),
      .np_dq_o           (q_np_dq),
      .np_req_o          (q_np_req),
      .np_pin_valid_o    (q_np_pin_valid),
      .np_pin_o          (q_np_pin),
      .np_append_o       (q_np_append),
      .append_mshr_o     (q_append_mshr),
      .pop_any_i         (pop_any),
      .pop_np_i          (pop_np)
  );

  // Replay candidate. Replays and maintenance need the lookup slot, and only
  // the queue's appends can go when it is kept empty.
  logic replay_ok;
  logic replay_pred;
  logic replay_any;
  logic replay_np;

  assign replay_pred = req_predicted(replay_i);
  assign replay_ok   = replay_valid_i && (replay_i.line[0] == 1'(BANK)) && !replay_hold_i
                    && !set_held(
      line_set(replay_i.line), busy_valid_i, busy_set_i
  ) && (!needs_wbb(
      replay_i.op
  ) || wbb_rsv_valid_i) && (!needs_data(
      replay_i.op
  ) || credit_ok_i[line_dq(
      replay_i.line
  )]);
  assign replay_any = replay_ok && lookup_open_i && (!replay_pred || pred_ready_i);
  assign replay_np = replay_ok && lookup_open_i && !replay_pred;

  // A replay of this bank that is not giving way keeps its set until it
  // issues. Maintenance of that set waits, and while a predicted replay
  // waits for the engine the queue sends appends only, because a lookup of
  // any set could take the WBB index or credit that the replay needs once
  // the engine is ready, and one of its own set would hold the set again.
  // The queue's hold leaves out the giving-way check to keep it short, so
  // it also covers a cycle in which hold rule 4 holds the replay.
  logic replay_waits;
  logic replay_engine_wait;

  assign replay_waits = replay_valid_i && (replay_i.line[0] == 1'(BANK)) && !replay_hold_i;
  assign replay_engine_wait = replay_valid_i && (replay_i.line[0] == 1'(BANK)) && replay_pred &&
      !pred_ready_i;
  assign queue_lookup_open = lookup_open_i && !replay_engine_wait;

  // Maintenance offer. The engine's request and the line and way searches of
  // its hold are registered a cycle before issue, with this bank's allocations
  // of that cycle and the OWT entries that retire in it folded in. At issue
  // the line hold reads only these registers, so like a queued lookup it sees
  // the free of an MSHR or a WBB entry one cycle late. A request that issues
  // is dropped from the register, and the engine's next one is taken in the
  // cycle after, so a bank issues maintenance at most every other cycle.
  logic                    maint_valid_q;
  hs_req_t                 maint_q;
  logic    [NUM_MSHRS-1:0] maint_mshr_q;
  logic    [NUM_MSHRS-1:0] maint_way_q;
  logic    [  NUM_WBB-1:0] maint_wbb_q;
  logic    [  NUM_OWT-1:0] maint_owt_q;

  logic    [NUM_MSHRS-1:0] maint_mshr_d;
  logic    [NUM_MSHRS-1:0] maint_way_d;
  logic    [  NUM_WBB-1:0] maint_wbb_d;
  logic    [  NUM_OWT-1:0] maint_owt_d;
  logic    [  NUM_WBB-1:0] maint_wbb_now;
  hs_set_t                 maint_set;

  assign maint_set = line_set(maint_i.line);

  always_comb begin
    for (int m = 0; m < NUM_MSHRS; m++) begin
      maint_mshr_d[m] = mshr_valid_i[m] && (mshr_line_i[m] == maint_i.line);
      maint_way_d[m] = mshr_holds_way_i[m] && (line_set(mshr_line_i[m]) == maint_set) &&
          (mshr_way_i[m] == maint_i.maint.way);
    end
    for (int e = 0; e < NUM_WBB; e++) begin
      maint_wbb_now[e] = wbb_valid_i[e] && (wbb_line_i[e] == maint_i.line);
    end
    for (int o = 0; o < NUM_OWT; o++) begin
      maint_owt_d[o] = owt_valid_i[o] && !owt_retire_i[o] && (owt_line_i[o] == maint_i.line);
    end
    maint_wbb_d = maint_wbb_now;

    // Allocations of this cycle
    if (mshr_alloc_valid_i) begin
      maint_mshr_d[mshr_alloc_idx_i] = mshr_alloc_line_i == maint_i.line;
      maint_way_d[mshr_alloc_idx_i] = mshr_alloc_holds_i &&
          (line_set(mshr_alloc_line_i) == maint_set) && (mshr_alloc_way_i == maint_i.maint.way);
    end
    if (wbb_alloc_valid_i) begin
      maint_wbb_d[wbb_alloc_idx_i] = wbb_alloc_line_i == maint_i.line;
    end
    if (owt_alloc_valid_i && maint_wbb_now[owt_alloc_wbb_i]) begin
      maint_owt_d[owt_alloc_idx_i] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_valid_q <= 1'b0;
      maint_q       <= '0;
      maint_mshr_q  <= '0;
      maint_way_q   <= '0;
      maint_wbb_q   <= '0;
      maint_owt_q   <= '0;
    end else begin
      maint_valid_q <= maint_valid_i && !maint_issue_o;
      maint_q       <= maint_i;
      maint_mshr_q  <= maint_mshr_d;
      maint_way_q   <= maint_way_d;
      maint_wbb_q   <= maint_wbb_d;
      maint_owt_q   <= maint_owt_d;
    end
  end

  // Hold at issue. By address the line waits for its MSHR, any WBB entry
  // and an OWT entry. By set and way the way waits while an MSHR holds it.
  // Waiting for every WBB entry of the line, not only a write-around or one
  // whose AW goes out now, keeps the WBB's AW choice off the issue decision.
  logic maint_by_addr;
  logic maint_line_hold;
  logic maint_way_hold;
  logic maint_hold;

  assign maint_by_addr = !maint_q.maint.by_way;
  assign maint_line_hold = (maint_mshr_q != '0) || (maint_wbb_q != '0) || (maint_owt_q != '0);
  assign maint_way_hold = (maint_way_q & mshr_holds_way_i) != '0;
  assign maint_hold = maint_by_addr ? maint_line_hold : maint_way_hold;

  // The engine's own hold is only compared against ours
  logic unused_maint_hold;
  assign unused_maint_hold = maint_hold_i;

  // An operation by address that waits for its line's MSHR stops appends to
  // it, so the list drains and the MSHR frees even while requests of the
  // line keep coming. An operation by set and way stops the appends of the
  // MSHR that holds its way only once that MSHR has taken MSHR_TARGETS
  // appends during the wait, so that a read arriving during a short wait
  // still merges onto the fill instead of fetching again after the
  // operation.
  localparam int unsigned WAY_APPENDS_W = $clog2(MSHR_TARGETS + 1);

  logic                     maint_in_bank;
  logic [WAY_APPENDS_W-1:0] maint_way_appends_q;
  logic                     maint_way_stop;
  logic [    NUM_MSHRS-1:0] maint_way_live;

  assign maint_in_bank  = maint_valid_q && (maint_q.line[0] == 1'(BANK));
  assign maint_way_live = maint_way_q & mshr_holds_way_i;
  assign maint_way_stop = maint_way_appends_q == WAY_APPENDS_W'(MSHR_TARGETS);

  always_comb begin
    if (!maint_in_bank) begin
      append_stop = '0;
    end else if (maint_by_addr) begin
      append_stop = maint_mshr_q;
    end else if (maint_way_stop) begin
      append_stop = maint_way_live;
    end else begin
      append_stop = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_way_appends_q <= '0;
    end else if (!maint_in_bank || maint_by_addr || maint_issue_o) begin
      maint_way_appends_q <= '0;
    end else if (append_valid_o && maint_way_live[append_o.mshr] && !maint_way_stop) begin
      maint_way_appends_q <= maint_way_appends_q + 1'b1;
    end
  end

  // Maintenance is never predicted. It takes turns with the queue, behind
  // the replays. The queue's eligibility of the cycle before picks between
  // them, and an eligible replay keeps maintenance out, so neither the grant
  // nor the queue's selection sits in front of the maintenance choice.
  logic maint_ok;
  logic maint_cleans_req;
  logic maint_turn_q;
  logic q_any_valid_q;
  logic q_np_valid_q;
  logic maint_any;
  logic maint_np;
  logic maint_yield;

  logic maint_replay_set;

  assign maint_cleans_req = maint_cleans(maint_q.maint.kind);
  assign maint_replay_set = replay_waits && (line_set(maint_q.line) == line_set(replay_i.line));
  assign maint_ok = maint_in_bank && !maint_hold && !set_held(
      line_set(maint_q.line), busy_valid_i, busy_set_i
  ) && (!maint_cleans_req || (wbb_rsv_valid_i && credit_ok_i[line_dq(
      maint_q.line
  )])) && !maint_replay_set;
  assign maint_any = maint_ok && lookup_open_i && !replay_ok && !maint_yield &&
      (maint_turn_q || !q_any_valid_q);
  assign maint_np = maint_ok && lookup_open_i && !replay_ok && !maint_yield &&
      (maint_turn_q || !q_np_valid_q);

  assign any_valid_o = issue_en_i && (replay_any || maint_any || q_any_valid);
  assign any_pred_o = replay_any ? replay_pred : (!maint_any && q_any_pred);
  assign any_replay_o = replay_any;
  assign np_valid_o = issue_en_i && (replay_np || maint_np || q_np_valid);

  // Grant. Each candidate is formed before the grant, which only picks one.
  logic        grant;
  logic        from_replay;
  logic        from_maint;
  logic        from_append;
  hs_req_t     any_cand;
  hs_req_t     np_cand;
  logic        any_cand_pinned;
  logic        np_cand_pinned;
  hs_wbb_idx_t any_cand_pin;
  hs_wbb_idx_t np_cand_pin;
  hs_req_t     grant_req;
  logic        grant_pinned;
  hs_wbb_idx_t grant_pin;

  // An unpredicted grant may find no queued request that the age rule lets
  // pass, and then issues nothing
  logic        np_found;

  assign np_found    = replay_np || maint_np || q_np_found;
  assign grant       = grant_any_i || (grant_np_i && np_found);
  assign from_replay = grant_any_i ? replay_any : replay_np;
  assign from_maint  = grant_any_i ? maint_any : maint_np;
  assign from_append = !from_replay && !from_maint && (grant_any_i ? q_any_append : q_np_append);

  always_comb begin
    if (replay_any) begin
      any_cand        = replay_i;
      any_cand_pinned = replay_pin_valid_i;
      any_cand_pin    = replay_pin_i;
    end else if (maint_any) begin
      any_cand        = maint_q;
      any_cand_pinned = 1'b0;
      any_cand_pin    = '0;
    end else begin
      any_cand        = q_any_req;
      any_cand_pinned = q_any_pin_valid;
      any_cand_pin    = q_any_pin;
    end
    if (replay_np) begin
      np_cand        = replay_i;
      np_cand_pinned = replay_pin_valid_i;
      np_cand_pin    = replay_pin_i;
    end else if (maint_np) begin
      np_cand        = maint_q;
      np_cand_pinned = 1'b0;
      np_cand_pin    = '0;
    end else begin
      np_cand        = q_np_req;
      np_cand_pinned = q_np_pin_valid;
      np_cand_pin    = q_np_pin;
    end
  end

  assign grant_req      = grant_any_i ? any_cand : np_cand;
  assign grant_pinned   = grant_any_i ? any_cand_pinned : np_cand_pinned;
  assign grant_pin      = grant_any_i ? any_cand_pin : np_cand_pin;

  assign pop_any        = grant_any_i && !replay_any && !maint_any;
  assign pop_np         = grant_np_i && !replay_np && !maint_np && q_np_found;
  assign replay_issue_o = grant && from_replay;
  assign maint_issue_o  = grant && from_maint;

  // Replays and maintenance enter lookup beside the queue, which holds their set
  assign side_issue     = replay_issue_o || maint_issue_o;
  assign side_line      = replay_ok ? replay_i.line : maint_q.line;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      q_any_valid_q <= 1'b0;
      q_np_valid_q  <= 1'b0;
    end else begin
      q_any_valid_q <= q_any_valid;
      q_np_valid_q  <= q_np_found;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_turn_q <= 1'b0;
    end else if (maint_issue_o) begin
      maint_turn_q <= 1'b0;
    end else if (pop_any || pop_np) begin
      maint_turn_q <= 1'b1;
    end
  end

  // Passes of a queued lookup. The turn reads the queue's eligibility of the
  // cycle before, and a walk whose row writes close the lookup slot in every
  // other cycle leaves a read eligible only in the cycles in which
  // maintenance issues. We count the operations that issue while the queue
  // has an eligible lookup, and after MAINT_PASS_LIMIT of them with no lookup
  // of the queue in between, maintenance yields until one has issued.
  localparam int unsigned MAINT_PASS_W = $clog2(MAINT_PASS_LIMIT + 1);

  logic [MAINT_PASS_W-1:0] maint_pass_q;
  logic                    q_lookup_ready;
  logic                    q_lookup_issue;

  assign q_lookup_ready = q_any_valid && !q_any_append;
  assign q_lookup_issue = (pop_any && !q_any_append) || (pop_np && !q_np_append);
  assign maint_yield    = maint_pass_q == MAINT_PASS_W'(MAINT_PASS_LIMIT);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_pass_q <= '0;
    end else if (q_lookup_issue) begin
      maint_pass_q <= '0;
    end else if (maint_issue_o && q_lookup_ready) begin
      maint_pass_q <= maint_pass_q + 1'b1;
    end
  end

  // Reservations, credits and pins taken at issue. Replays and maintenance
  // never take an MSHR, and an append takes nothing.
  logic replay_data_dq;
  logic maint_data_dq;

  assign replay_data_dq = line_dq(replay_i.line);
  assign maint_data_dq = line_dq(maint_q.line);
  assign mshr_take_o = (pop_any && q_any_mshr_take) || (pop_np && q_np_mshr_take);
  assign wbb_take_o = (replay_issue_o && needs_wbb(
      replay_i.op
  )) || (maint_issue_o && maint_cleans_req) || (pop_any && !q_any_append) ||
      (pop_np && !q_np_append);
  assign pin_valid_o = (replay_issue_o && replay_pin_valid_i) || (pop_any && q_any_pin_valid) ||
      (pop_np && q_np_pin_valid);

  always_comb begin
    for (int k = 0; k < BANK_DQ; k++) begin
      data_take_o[k] = (replay_issue_o && needs_data(replay_i.op) && (replay_data_dq == 1'(k))) ||
          (maint_issue_o && maint_cleans_req && (maint_data_dq == 1'(k))) ||
          (pop_any && !q_any_append && (q_any_dq == 1'(k))) ||
          (pop_np && !q_np_append && (q_np_dq == 1'(k)));
    end
  end

  // Append
  assign append_valid_o = grant && from_append;

  always_comb begin
    append_o                  = '0;
    append_o.mshr             = q_append_mshr;
    append_o.target.op        = grant_req.op;
    append_o.target.offset    = grant_req.offset;
    append_o.target.beats     = grant_req.beats;
    append_o.target.rdb_row   = grant_req.rdb_row;
    append_o.target.wslot     = grant_req.wslot;
    append_o.target.full_line = grant_req.full_line;
    append_o.target.pc        = grant_req.pc;
    append_o.target.part      = grant_req.part;
    append_o.target.atomic    = grant_req.atomic;
  end

  // Lookup entry
  assign issue_o     = grant && !from_append;
  assign issue_req_o = grant_req;

  always_comb begin
    issue_op_o = '0;
    issue_op_o.req = grant_req;
    issue_op_o.predicted = req_predicted(grant_req);
    issue_op_o.data_took = needs_data(grant_req.op) ||
        ((grant_req.op == OP_MAINT) && maint_cleans(grant_req.maint.kind));
    issue_op_o.mshr_took = needs_mshr(grant_req.op, grant_req.replay, grant_req.full_line);
    issue_op_o.mshr_rsv = mshr_rsv_idx_i;
    issue_op_o.wbb_took = needs_wbb(grant_req.op) ||
        ((grant_req.op == OP_MAINT) && maint_cleans(grant_req.maint.kind));
    issue_op_o.wbb_rsv = wbb_rsv_idx_i;
    issue_op_o.pinned = grant_pinned;
    issue_op_o.pin = grant_pin;
  end

  // Assertions
  `HS_ASSERT(one_grant, !(grant_any_i && grant_np_i))
  `HS_ASSERT(mshr_take_exact, mshr_take_o == (issue_o && issue_op_o.mshr_took))
  `HS_ASSERT(wbb_take_exact, wbb_take_o == (issue_o && issue_op_o.wbb_took))
  `HS_ASSERT(pin_exact, pin_valid_o == (issue_o && issue_op_o.pinned))
  `HS_ASSERT(data_take_exact,
             data_take_o == ({BANK_DQ{issue_o && issue_op_o.data_took}} & (BANK_DQ'(1) << line_dq(
             grant_req.line))))
  `HS_ASSERT(write_replay_first,
             (grant && replay_ok && lookup_open_i && !replay_pred) |-> from_replay)
  `HS_ASSERT(lookup_slot_kept, !lookup_open_i |-> !issue_o)
  `HS_ASSERT(grant_any_valid, grant_any_i |-> any_valid_o)
  `HS_ASSERT(grant_np_valid, grant_np_i |-> np_valid_o)
  `HS_ASSERT(grant_set_free, grant |-> !set_held(line_set(grant_req.line), busy_valid_i, busy_set_i
                             ))
  `HS_ASSERT(maint_issue_free, maint_issue_o |-> (maint_valid_i && !maint_hold_i))

  // The registered offer is the engine's current request, and its hold
  // covers the engine's hold of this cycle
  `HS_ASSERT(maint_offer_current, maint_valid_q |-> (maint_valid_i && (maint_i == maint_q)))
  `HS_ASSERT(maint_hold_covers, (maint_valid_q && maint_hold_i) |-> maint_hold)

  // An append goes to a live MSHR of this bank's line and is a new access
  `HS_ASSERT(append_live, append_valid_o |-> mshr_valid_i[append_o.mshr])
  `HS_ASSERT(append_own_line, append_valid_o |-> (mshr_line_i[append_o.mshr] == grant_req.line))
  `HS_ASSERT(append_in_bank, append_valid_o |-> (grant_req.line[0] == 1'(BANK)))
  `HS_ASSERT(append_access, append_valid_o |-> (is_access(grant_req.op) && !grant_req.replay))
  `HS_ASSERT(append_not_full, append_valid_o |-> !mshr_full_i[append_o.mshr])
  `HS_ASSERT(append_not_repeated, append_valid_o |=> !(append_valid_o && (append_o.mshr == $past
                                  (append_o.mshr))))

`ifndef HS_NO_ASSERT
  // Nothing takes the set of a waiting replay, and nothing but appends
  // issues from the queue while a predicted one waits for the engine
  logic grant_replay_set;

  assign grant_replay_set = line_set(grant_req.line) == line_set(replay_i.line);

  `HS_ASSERT(replay_set_kept, (replay_waits && issue_o && !from_replay) |-> !grant_replay_set)
  `HS_ASSERT(replay_engine_kept, replay_engine_wait |-> !(issue_o && !from_replay && !from_maint))

  // No access enters lookup on a line that a live MSHR holds, except that
  // MSHR's own replay
  logic [NUM_MSHRS-1:0] line_held;

  always_comb begin
    for (int m = 0; m < NUM_MSHRS; m++) begin
      line_held[m] = mshr_valid_i[m] && (mshr_line_i[m] == grant_req.line) &&
          !(grant_req.replay && (grant_req.mshr == hs_mshr_idx_t'(m)));
    end
  end

  `HS_ASSERT(lookup_line_free, (issue_o && is_access(grant_req.op)) |-> (line_held == '0))

  // A queued request that passed over an eligible maintenance operation is
  // not followed by another while the operation stays eligible
  logic maint_eligible;
  logic maint_passed_q;

  assign maint_eligible = maint_ok && lookup_open_i && !replay_ok && !maint_yield;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_passed_q <= 1'b0;
    end else begin
      maint_passed_q <= (pop_any || pop_np) && maint_eligible;
    end
  end

  `HS_ASSERT(maint_alternates, (maint_passed_q && maint_eligible) |-> !(pop_any || pop_np))

  // Maintenance passes a queued lookup at most MAINT_PASS_LIMIT times running
  `HS_ASSERT(maint_pass_in_limit, 32'(maint_pass_q) <= MAINT_PASS_LIMIT)
  `HS_ASSERT(maint_yields, maint_yield |-> !maint_issue_o)
  `HS_ASSERT(way_appends_in_limit, 32'(maint_way_appends_q) <= MSHR_TARGETS)
`endif

endmodule
