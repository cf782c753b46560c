// Request queue of one tag bank with registered line hazard flags
//
// Entries sit in free slots and an age matrix keeps their order, so the bank
// can issue the oldest eligible entry while two entries of one line stay in
// arrival order. Each entry keeps the MSHR, WBB and OWT entries that hold its
// line and the pipeline stages that hold its set. The flags are searched in
// full once at push and afterwards follow the bank's issues and allocations,
// the memory port's AWs and the tables' valid bits, so at issue they are
// exact without a line or set compare on the issue path. An entry whose line
// has a live MSHR is appended to that MSHR instead of entering lookup.
// The OWT flag is cleared by the B response that retires its entry, so the
// OWT's valid bits are not on the issue path either. A lookup waits for a
// write-around by the kept WBB flags and the WBB's write-around bits alone.
// The kept flags drop an entry one cycle after its valid bit falls, so the
// lookup may wait one cycle longer, and the WBB's valid bits stay off the
// issue path as well. The live MSHR flag of an entry is registered in the
// same way and sees a free one cycle late, and only the append check reads
// the MSHR file's valid bits, beside its full flags.

module hs_tag_queue
  import hs_pkg::*;
  import hs_tag_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic open_i,
    input logic lookup_open_i,

    // Push from the ingress
    input  logic    push_valid_i,
    input  hs_req_t push_i,
    output logic    push_ready_o,

    // Table state
    input logic     [NUM_MSHRS-1:0] mshr_valid_i,
    input hs_line_t [NUM_MSHRS-1:0] mshr_line_i,
    input logic     [  NUM_WBB-1:0] wbb_valid_i,
    input hs_line_t [  NUM_WBB-1:0] wbb_line_i,
    input logic     [  NUM_WBB-1:0] wbb_around_i,
    input logic     [  NUM_WBB-1:0] wbb_newest_i,
    input logic     [  NUM_OWT-1:0] owt_valid_i,
    input hs_line_t [  NUM_OWT-1:0] owt_line_i,
    input logic     [NUM_MSHRS-1:0] mshr_full_i,

    // MSHRs that take no appends, because maintenance waits for them
    input logic [NUM_MSHRS-1:0] append_stop_i,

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
    input logic         wbb_alloc_valid_i,
    input hs_wbb_idx_t  wbb_alloc_idx_i,
    input hs_line_t     wbb_alloc_line_i,

    // Sets in lookup, check, decide and commit, and the replay issued now
    input logic     [HOLD_STAGES-1:0] busy_valid_i,
    input hs_set_t  [HOLD_STAGES-1:0] busy_set_i,
    input logic                       replay_issue_i,
    input hs_line_t                   replay_line_i,

    // Credits
    input logic               mshr_credit_i,
    input logic               wbb_credit_i,
    input logic [BANK_DQ-1:0] data_credit_i,
    input logic               pred_credit_i,

    // Oldest eligible entry, and the unpredicted entry for a cycle in which
    // the other bank takes the prediction slot. An append goes to the MSHR
    // given beside it.
    output logic         any_valid_o,
    output logic         any_pred_o,
    output logic         any_mshr_take_o,
    output logic         any_dq_o,
    output hs_req_t      any_req_o,
    output logic         any_pin_valid_o,
    output hs_wbb_idx_t  any_pin_o,
    output logic         any_append_o,
    output logic         np_valid_o,
    output logic         np_found_o,
    output logic         np_mshr_take_o,
    output logic         np_dq_o,
    output hs_req_t      np_req_o,
    output logic         np_pin_valid_o,
    output hs_wbb_idx_t  np_pin_o,
    output logic         np_append_o,
    output hs_mshr_idx_t append_mshr_o,
    input  logic         pop_any_i,
    input  logic         pop_np_i
);

  `include "hs_assert.svh"

  localparam int unsigned DEPTH = REQ_QUEUE_DEPTH;
  localparam int unsigned PASS_W = $clog2(QUEUE_PASS_LIMIT + 1);

  typedef logic [DEPTH-1:0] slot_mask_t;
  typedef logic [HOLD_STAGES-1:0] stage_mask_t;
  typedef logic [DEPTH-1:0][PASS_W-1:0] pass_vec_t;

  // Entries. The MSHR of an entry's line is kept one-hot beside its index,
  // so its valid and full flags are picked at issue by an AND-OR rather than
  // a 64-way multiplexer.
  slot_mask_t                                    valid_q;
  hs_req_t      [      DEPTH-1:0]                req_q;
  slot_mask_t   [      DEPTH-1:0]                older_q;
  slot_mask_t   [      DEPTH-1:0]                same_q;
  slot_mask_t   [      DEPTH-1:0]                same_set_q;
  stage_mask_t  [      DEPTH-1:0]                held_q;
  logic         [      DEPTH-1:0][NUM_MSHRS-1:0] mshr_vec_q;
  logic         [      DEPTH-1:0]                mshr_live_q;
  hs_mshr_idx_t [      DEPTH-1:0]                mshr_idx_q;
  logic         [      DEPTH-1:0]                owt_hit_q;
  hs_owt_idx_t  [      DEPTH-1:0]                owt_idx_q;
  logic         [      DEPTH-1:0][  NUM_WBB-1:0] wbb_hit_q;

  slot_mask_t                                    valid_d;
  hs_req_t      [      DEPTH-1:0]                req_d;
  slot_mask_t   [      DEPTH-1:0]                older_d;
  slot_mask_t   [      DEPTH-1:0]                same_d;
  slot_mask_t   [      DEPTH-1:0]                same_set_d;
  stage_mask_t  [      DEPTH-1:0]                held_d;
  logic         [      DEPTH-1:0][NUM_MSHRS-1:0] mshr_vec_d;
  logic         [      DEPTH-1:0]                mshr_live_d;
  hs_mshr_idx_t [      DEPTH-1:0]                mshr_idx_d;
  logic         [      DEPTH-1:0]                owt_hit_d;
  hs_owt_idx_t  [      DEPTH-1:0]                owt_idx_d;
  logic         [      DEPTH-1:0][  NUM_WBB-1:0] wbb_hit_d;

  // Free slot
  logic                                          push;
  logic         [QUEUE_IDX_W-1:0]                push_slot;
  logic                                          have_free;

  always_comb begin
    have_free = 1'b0;
    push_slot = '0;
    for (int i = DEPTH - 1; i >= 0; i--) begin
      if (!valid_q[i]) begin
        have_free = 1'b1;
        push_slot = QUEUE_IDX_W'(i);
      end
    end
  end

  assign push_ready_o = open_i && have_free;
  assign push         = push_valid_i && push_ready_o;

  // Full search at push
  logic         [  NUM_MSHRS-1:0] push_mshr;
  logic         [    NUM_OWT-1:0] push_owt;
  logic         [    NUM_WBB-1:0] push_wbb;
  logic                           push_mshr_alloc;
  logic                           push_wbb_alloc;
  hs_mshr_idx_t                   push_mshr_idx;
  hs_owt_idx_t                    push_owt_idx;
  slot_mask_t                     push_same;
  slot_mask_t                     push_same_set;
  logic         [HOLD_STAGES-2:0] push_held;

  always_comb begin
    push_mshr_idx = '0;
    for (int m = 0; m < NUM_MSHRS; m++) begin
      push_mshr[m] = mshr_valid_i[m] && (mshr_line_i[m] == push_i.line);
      if (push_mshr[m]) begin
        push_mshr_idx |= hs_mshr_idx_t'(m);
      end
    end
    push_owt_idx = '0;
    for (int o = 0; o < NUM_OWT; o++) begin
      push_owt[o] = owt_valid_i[o] && !owt_retire_i[o] && (owt_line_i[o] == push_i.line);
      if (push_owt[o]) begin
        push_owt_idx |= hs_owt_idx_t'(o);
      end
    end
    for (int e = 0; e < NUM_WBB; e++) begin
      push_wbb[e] = wbb_valid_i[e] && (wbb_line_i[e] == push_i.line);
    end
    for (int i = 0; i < DEPTH; i++) begin
      push_same[i]     = valid_q[i] && (req_q[i].line == push_i.line);
      push_same_set[i] = line_set(req_q[i].line) == line_set(push_i.line);
    end
    for (int s = 0; s < HOLD_STAGES - 1; s++) begin
      push_held[s] = busy_set_i[s] == line_set(push_i.line);
    end
  end

  assign push_mshr_alloc = mshr_alloc_valid_i && (mshr_alloc_line_i == push_i.line);
  assign push_wbb_alloc  = wbb_alloc_valid_i && (wbb_alloc_line_i == push_i.line);

  // A WBB entry whose AW goes out now holds its line in the OWT from the next
  // cycle on. Entries that hold that WBB entry take the OWT index here, so no
  // line is compared against the new OWT entry.
  logic push_aw;

  assign push_aw = owt_alloc_valid_i && push_wbb[owt_alloc_wbb_i];

  // Live hazards of each entry
  logic [    DEPTH-1:0]              mshr_live;
  logic [    DEPTH-1:0]              owt_live;
  logic [    DEPTH-1:0]              owt_from_aw;
  logic [    DEPTH-1:0][NUM_WBB-1:0] wbb_live;
  logic [    DEPTH-1:0][NUM_WBB-1:0] pin_vec;
  logic [    DEPTH-1:0]              around;
  logic [    DEPTH-1:0]              around_held;
  logic [    DEPTH-1:0]              same_wait;
  logic [    DEPTH-1:0]              set_busy;
  logic [    DEPTH-1:0]              credit_ok;
  logic [    DEPTH-1:0]              predicted;
  logic [    DEPTH-1:0]              takes_mshr;
  logic [    DEPTH-1:0]              entry_dq;
  logic [    DEPTH-1:0]              mshr_alloc_hit;
  logic [    DEPTH-1:0]              wbb_alloc_hit;
  logic [    DEPTH-1:0]              replay_same_set;
  logic [    DEPTH-1:0]              append_ok;
  logic [    DEPTH-1:0]              appended_q;

  // MSHRs that take no append in this cycle: full, freed in the cycle
  // before, or stopped by maintenance
  logic [NUM_MSHRS-1:0]              mshr_closed;

  assign mshr_closed = mshr_full_i | ~mshr_valid_i | append_stop_i;

  // The pin needs no WBB valid bit, because a newest flag falls with its
  // entry's valid bit and the kept flags drop a freed entry before its
  // index can be allocated again
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      mshr_live[i] = mshr_live_q[i];
      owt_live[i] = owt_hit_q[i];
      wbb_live[i] = wbb_hit_q[i] & wbb_valid_i;
      owt_from_aw[i] = owt_alloc_valid_i && wbb_hit_q[i][owt_alloc_wbb_i];
      pin_vec[i] = wbb_hit_q[i] & ~wbb_around_i & wbb_newest_i & {NUM_WBB{!mshr_live[i]}};
      around[i] = (wbb_live[i] & wbb_around_i) != '0;
      around_held[i] = (wbb_hit_q[i] & wbb_around_i) != '0;
      same_wait[i] = (same_q[i] & valid_q) != '0;
      set_busy[i] = (held_q[i] & busy_valid_i) != '0;

      credit_ok[i] = (!needs_mshr(req_q[i].op, req_q[i].replay, req_q[i].full_line) ||
                      mshr_credit_i) && (!needs_wbb(req_q[i].op) || wbb_credit_i) &&
          (!needs_data(req_q[i].op) || data_credit_i[line_dq(req_q[i].line)]);
      predicted[i] = is_predicted(req_q[i].op) && !mshr_live[i];
      takes_mshr[i] = needs_mshr(req_q[i].op, req_q[i].replay, req_q[i].full_line);
      entry_dq[i] = line_dq(req_q[i].line);

      // The count of a list that we appended to in the previous cycle may not
      // show that append yet, so the same MSHR is skipped for one cycle.
      append_ok[i] = mshr_live[i] && ((mshr_vec_q[i] & mshr_closed) == '0) && !appended_q[i];

      mshr_alloc_hit[i] = mshr_alloc_valid_i && (mshr_alloc_line_i == req_q[i].line);
      wbb_alloc_hit[i] = wbb_alloc_valid_i && (wbb_alloc_line_i == req_q[i].line);
      replay_same_set[i] = line_set(replay_line_i) == line_set(req_q[i].line);
    end
  end

  // Oldest eligible entries. An entry waiting for a full list is held like
  // one waiting for its MSHR to free. An append needs no lookup slot, so it
  // can take a cycle whose slot is kept empty for a tag write. The best
  // candidate prefers a lookup to an append, because only a lookup can use
  // the prediction slot. An append passed over this way waits at most until
  // its MSHR frees, when it becomes a lookup itself.
  //
  // The unpredicted candidate never lets a lookup pass an older eligible
  // predicted entry. Otherwise a read that loses the prediction slot in every
  // other cycle can be kept out for good by younger writes, which hold its
  // set or close the lookup slot into its next turn. Appends may still pass,
  // since they hold neither.
  slot_mask_t base_ready;
  slot_mask_t lookup_ready;
  slot_mask_t lookup_np_ready;
  slot_mask_t append_ready;
  slot_mask_t first_ready;
  slot_mask_t any_sel;
  slot_mask_t np_sel;

  // Pass guard. An entry whose line is free counts the younger lookups that
  // issue ahead of it, and once QUEUE_PASS_LIMIT have passed it no younger
  // lookup issues until it has gone. Otherwise younger requests could take
  // its set, its reservations or its credits whenever it could use them,
  // and keep it waiting for as long as they come.
  slot_mask_t line_free;
  slot_mask_t guard_free;
  slot_mask_t starved;
  slot_mask_t guarded;
  pass_vec_t  pass_q;
  pass_vec_t  pass_d;

  assign line_free = valid_q & ~same_wait & ~mshr_live & ~owt_live & ~around;

  // The guard leaves out the write-around, which keeps the WBB's valid bits
  // off the issue path. A starved entry then also holds younger lookups
  // while a write-around of its line waits for its AW, which is short.
  assign guard_free = valid_q & ~same_wait & ~mshr_live & ~owt_live;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      starved[i] = pass_q[i] == PASS_W'(QUEUE_PASS_LIMIT);
    end
    for (int i = 0; i < DEPTH; i++) begin
      guarded[i] = (older_q[i] & starved & guard_free) != '0;
    end
  end

  assign base_ready = valid_q & ~same_wait & ~set_busy;
  assign lookup_ready = base_ready & {DEPTH{lookup_open_i}} & ~mshr_live & ~owt_live &
      ~around_held & credit_ok & ~guarded;
  assign lookup_np_ready = lookup_ready & ~predicted;
  assign append_ready = base_ready & append_ok;
  assign first_ready = lookup_ready | append_ready;

  // The oldest entry of each kind is found beside the others, and the
  // engine's ready, which arrives late, only picks among them.
  slot_mask_t lookup_sel;
  slot_mask_t lookup_np_sel;
  slot_mask_t append_sel;
  slot_mask_t first_np_sel;
  logic       lookup_any;
  logic       lookup_np_any;
  logic       append_any;
  logic       first_np_any;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      lookup_sel[i]    = lookup_ready[i] && ((lookup_ready & older_q[i]) == '0);
      lookup_np_sel[i] = lookup_np_ready[i] && ((lookup_np_ready & older_q[i]) == '0);
      append_sel[i]    = append_ready[i] && ((append_ready & older_q[i]) == '0);
      first_np_sel[i]  = lookup_np_ready[i] && ((first_ready & older_q[i]) == '0);
    end
  end

  assign lookup_any    = lookup_ready != '0;
  assign lookup_np_any = lookup_np_ready != '0;
  assign append_any    = append_ready != '0;
  assign first_np_any  = first_np_sel != '0;

  // An unpredicted lookup goes only as the oldest eligible entry of all.
  // Failing that, every eligible unpredicted lookup is younger than the
  // oldest eligible entry, so the oldest append is the right choice.
  always_comb begin
    if (pred_credit_i) begin
      any_sel = lookup_any ? lookup_sel : append_sel;
    end else begin
      any_sel = lookup_np_any ? lookup_np_sel : append_sel;
    end
    np_sel = first_np_any ? first_np_sel : append_sel;
  end

  // What the issue of each candidate takes, formed without its request
  logic any_lookup;
  logic any_lookup_mshr;
  logic any_lookup_dq;

  always_comb begin
    if (pred_credit_i) begin
      any_lookup      = lookup_any;
      any_lookup_mshr = (lookup_sel & takes_mshr) != '0;
      any_lookup_dq   = (lookup_sel & entry_dq) != '0;
    end else begin
      any_lookup      = lookup_np_any;
      any_lookup_mshr = (lookup_np_sel & takes_mshr) != '0;
      any_lookup_dq   = (lookup_np_sel & entry_dq) != '0;
    end
  end

  assign any_pred_o      = pred_credit_i && lookup_any && ((lookup_sel & predicted) != '0);
  assign any_mshr_take_o = any_lookup && any_lookup_mshr;
  assign any_dq_o        = any_lookup_dq;
  assign np_mshr_take_o  = (first_np_sel & takes_mshr) != '0;
  assign np_dq_o         = (first_np_sel & entry_dq) != '0;

  // The unpredicted request is read out for both of its kinds, and the
  // late choice between them comes last. An append has no pin, so the pin
  // needs only the lookup.
  logic    [NUM_WBB-1:0] any_pin_vec;
  logic    [NUM_WBB-1:0] np_pin_vec;
  hs_req_t               first_np_req;
  hs_req_t               append_req;

  always_comb begin
    any_req_o    = '0;
    first_np_req = '0;
    append_req   = '0;
    any_pin_vec  = '0;
    np_pin_vec   = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (any_sel[i]) begin
        any_req_o |= req_q[i];
        any_pin_vec |= pin_vec[i];
      end
      if (first_np_sel[i]) begin
        first_np_req |= req_q[i];
        np_pin_vec |= pin_vec[i];
      end
      if (append_sel[i]) begin
        append_req |= req_q[i];
      end
    end
    np_req_o = first_np_any ? first_np_req : append_req;
    // A candidate that appends is the oldest eligible append, whichever of
    // the two it is, so its MSHR does not wait for the grant
    append_mshr_o = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (append_sel[i]) begin
        append_mshr_o |= mshr_idx_q[i];
      end
    end
    any_pin_o = '0;
    np_pin_o  = '0;
    for (int e = 0; e < NUM_WBB; e++) begin
      if (any_pin_vec[e]) begin
        any_pin_o |= hs_wbb_idx_t'(e);
      end
      if (np_pin_vec[e]) begin
        np_pin_o |= hs_wbb_idx_t'(e);
      end
    end
  end

  assign any_valid_o     = append_any || (pred_credit_i ? lookup_any : lookup_np_any);
  // The valid offered to the cross-bank grant leaves out the age rule, which
  // would put the age compare in front of the grant. A grant that finds no
  // candidate under the rule issues nothing.
  assign np_valid_o      = lookup_np_any || append_any;
  assign np_found_o      = first_np_any || append_any;
  assign any_pin_valid_o = any_pin_vec != '0;
  assign np_pin_valid_o  = np_pin_vec != '0;
  assign any_append_o    = append_any && !any_lookup;
  assign np_append_o     = !first_np_any && append_any;

  // Next state
  slot_mask_t pop_vec;
  slot_mask_t stay;
  logic       push_issue_held;
  slot_mask_t issue_held;
  slot_mask_t any_enter;
  slot_mask_t np_enter;

  // The set of the operation issued now enters lookup, unless it is appended.
  // Both candidates are matched before the grant picks one, which keeps the
  // grant at the end.
  assign any_enter = any_sel & ~mshr_live;
  assign np_enter = first_np_sel;

  assign push_issue_held = (pop_any_i && ((any_enter & push_same_set) != '0)) ||
      (pop_np_i && ((np_enter & push_same_set) != '0)) ||
      (replay_issue_i && (line_set(
      replay_line_i
  ) == line_set(
      push_i.line
  )));

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      issue_held[i] = (pop_any_i && ((any_enter & same_set_q[i]) != '0)) ||
          (pop_np_i && ((np_enter & same_set_q[i]) != '0)) ||
          (replay_issue_i && replay_same_set[i]);
    end
  end

  assign pop_vec = pop_any_i ? any_sel : (pop_np_i ? np_sel : '0);
  assign stay    = valid_q & ~pop_vec;

  // Lookups issued now, and the line-free entries that they pass
  slot_mask_t lookup_pop;
  slot_mask_t passed;

  assign lookup_pop = pop_any_i ? any_enter : (pop_np_i ? np_enter : '0);

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      passed[i] = 1'b0;
      for (int p = 0; p < DEPTH; p++) begin
        passed[i] |= lookup_pop[p] && older_q[p][i];
      end
      passed[i] = passed[i] && line_free[i] && !starved[i];
    end
  end

  always_comb begin
    valid_d     = stay;
    req_d       = req_q;
    older_d     = older_q;
    same_d      = same_q;
    same_set_d  = same_set_q;
    mshr_vec_d  = mshr_vec_q;
    mshr_live_d = mshr_live_q;
    mshr_idx_d  = mshr_idx_q;
    owt_hit_d   = owt_hit_q;
    owt_idx_d   = owt_idx_q;
    wbb_hit_d   = wbb_hit_q;

    // Flags of waiting entries follow allocations and frees
    for (int i = 0; i < DEPTH; i++) begin
      mshr_vec_d[i]  = mshr_vec_q[i] & mshr_valid_i;
      mshr_live_d[i] = (mshr_vec_d[i] != '0) || mshr_alloc_hit[i];
      if (mshr_alloc_hit[i]) begin
        mshr_vec_d[i] = NUM_MSHRS'(1) << mshr_alloc_idx_i;
        mshr_idx_d[i] = mshr_alloc_idx_i;
      end
      owt_hit_d[i] = (owt_hit_q[i] && !owt_retire_i[owt_idx_q[i]]) || owt_from_aw[i];
      if (owt_from_aw[i]) begin
        owt_idx_d[i] = owt_alloc_idx_i;
      end
      wbb_hit_d[i] = wbb_live[i];
      if (wbb_alloc_hit[i]) begin
        wbb_hit_d[i][wbb_alloc_idx_i] = 1'b1;
      end

      // Stage hold flags move down the pipeline with the operations
      held_d[i] = {held_q[i][HOLD_STAGES-2:0], issue_held[i]};

      pass_d[i] = passed[i] ? pass_q[i] + 1'b1 : pass_q[i];
    end

    // A new entry is younger than every waiting one. It also marks the entry
    // that issues now, because that slot's column is cleared before it is
    // used again, which keeps the selection out of these matrices.
    if (push) begin
      valid_d[push_slot] = 1'b1;
      req_d[push_slot]   = push_i;
      for (int i = 0; i < DEPTH; i++) begin
        older_d[i][push_slot] = 1'b0;
        same_d[i][push_slot] = 1'b0;
        same_set_d[i][push_slot] = push_same_set[i];
      end
      older_d[push_slot] = valid_q;
      same_d[push_slot] = push_same;
      same_set_d[push_slot] = push_same_set;
      held_d[push_slot] = {push_held, push_issue_held};
      pass_d[push_slot] = '0;

      mshr_vec_d[push_slot] = push_mshr_alloc ? (NUM_MSHRS'(1) << mshr_alloc_idx_i) : push_mshr;
      mshr_live_d[push_slot] = push_mshr_alloc || (push_mshr != '0);
      mshr_idx_d[push_slot] = push_mshr_alloc ? mshr_alloc_idx_i : push_mshr_idx;
      owt_hit_d[push_slot] = (push_owt != '0) || push_aw;
      owt_idx_d[push_slot] = push_aw ? owt_alloc_idx_i : push_owt_idx;
      wbb_hit_d[push_slot] = push_wbb;
      if (push_wbb_alloc) begin
        wbb_hit_d[push_slot][wbb_alloc_idx_i] = 1'b1;
      end
    end
  end

  // Entries whose MSHR takes an append now, marked against their MSHR of
  // the next cycle so that no index compare waits at issue
  logic         appended_now;
  hs_mshr_idx_t appended_idx;
  slot_mask_t   appended_d;

  assign appended_now = (pop_any_i && any_append_o) || (pop_np_i && np_append_o);
  assign appended_idx = append_mshr_o;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      appended_d[i] = appended_now && (mshr_idx_d[i] == appended_idx);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      appended_q <= '0;
    end else begin
      appended_q <= appended_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q     <= '0;
      req_q       <= '0;
      older_q     <= '0;
      same_q      <= '0;
      same_set_q  <= '0;
      held_q      <= '0;
      mshr_vec_q  <= '0;
      mshr_live_q <= '0;
      mshr_idx_q  <= '0;
      owt_hit_q   <= '0;
      owt_idx_q   <= '0;
      wbb_hit_q   <= '0;
      pass_q      <= '0;
    end else begin
      valid_q     <= valid_d;
      req_q       <= req_d;
      older_q     <= older_d;
      same_q      <= same_d;
      same_set_q  <= same_set_d;
      held_q      <= held_d;
      mshr_vec_q  <= mshr_vec_d;
      mshr_live_q <= mshr_live_d;
      mshr_idx_q  <= mshr_idx_d;
      owt_hit_q   <= owt_hit_d;
      owt_idx_q   <= owt_idx_d;
      wbb_hit_q   <= wbb_hit_d;
      pass_q      <= pass_d;
    end
  end

  // Assertions
  `HS_ASSERT(push_is_access, push_valid_i |-> is_access(push_i.op) && !push_i.replay)
  `HS_ASSERT(one_mshr_per_line, push_valid_i |-> $onehot0(push_mshr))
  `HS_ASSERT(one_owt_per_line, push_valid_i |-> $onehot0(push_owt))
  `HS_ASSERT(aw_from_valid_wbb, owt_alloc_valid_i |-> wbb_valid_i[owt_alloc_wbb_i])
  `HS_ASSERT(push_aw_no_owt, push_valid_i && push_aw |-> (push_owt == '0))
  `HS_ASSERT(retire_valid_owt, (owt_retire_i & ~owt_valid_i) == '0)
  `HS_ASSERT(pop_one_kind, !(pop_any_i && pop_np_i))
  `HS_ASSERT(pop_any_ready, pop_any_i |-> any_valid_o)
  `HS_ASSERT(pop_np_ready, pop_np_i |-> np_found_o)
  `HS_ASSERT(np_found_valid, np_found_o |-> np_valid_o)
  `HS_ASSERT(one_pin_any, $onehot0(any_pin_vec))
  `HS_ASSERT(one_pin_np, $onehot0(np_pin_vec))
  `HS_ASSERT_KNOWN(valid_known, valid_q)
  for (genvar i = 0; i < DEPTH; i++) begin : g_one_mshr
    `HS_ASSERT(mshr_vec_onehot, $onehot0(mshr_vec_q[i]))
    `HS_ASSERT(mshr_vec_index, (mshr_vec_q[i] != '0) |-> mshr_vec_q[i][mshr_idx_q[i]])
    `HS_ASSERT(mshr_live_kept, mshr_live_q[i] == (mshr_vec_q[i] != '0))
  end
  `HS_ASSERT(append_not_full, appended_now |-> !mshr_full_i[append_mshr_o])
  `HS_ASSERT(append_valid_mshr, appended_now |-> mshr_valid_i[append_mshr_o])
  `HS_ASSERT(newest_valid, (wbb_newest_i & ~wbb_valid_i) == '0)
  `HS_ASSERT(append_oldest, appended_now |-> (pop_vec == append_sel))
  `HS_ASSERT(any_pred_exact, any_valid_o |-> (any_pred_o == (is_predicted(any_req_o.op
                             ) && !any_append_o)))
  `HS_ASSERT(any_append_exact, any_append_o == ((any_sel & mshr_live) != '0))
  `HS_ASSERT(any_take_exact, any_valid_o |-> (any_mshr_take_o == (!any_append_o && needs_mshr(
                             any_req_o.op, any_req_o.replay, any_req_o.full_line))))

  `HS_ASSERT(np_one, $onehot0(np_sel))

  // No lookup passes a line-free entry that has been passed its limit, and
  // no append goes to an MSHR that maintenance waits for
  `HS_ASSERT(starved_not_passed, (lookup_pop & guarded) == '0)
  `HS_ASSERT(append_not_stopped, appended_now |-> !append_stop_i[append_mshr_o])
  for (genvar i = 0; i < DEPTH; i++) begin : g_pass
    `HS_ASSERT(pass_in_limit, 32'(pass_q[i]) <= QUEUE_PASS_LIMIT)
  end

`ifndef HS_NO_ASSERT
  // An unpredicted lookup never passes an older eligible predicted entry
  slot_mask_t np_passes;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      np_passes[i] = np_sel[i] && !mshr_live[i] && ((lookup_ready & predicted & older_q[i]) != '0);
    end
  end

  `HS_ASSERT(np_no_pass, pop_np_i |-> (np_passes == '0))

  // The registered flags give what a full search in the issue cycle would
  for (genvar i = 0; i < DEPTH; i++) begin : g_exact
    logic [  NUM_OWT-1:0] owt_match;
    logic [NUM_MSHRS-1:0] mshr_match;
    logic                 set_match;

    always_comb begin
      for (int o = 0; o < NUM_OWT; o++) begin
        owt_match[o] = owt_valid_i[o] && (owt_line_i[o] == req_q[i].line);
      end
      for (int m = 0; m < NUM_MSHRS; m++) begin
        mshr_match[m] = mshr_valid_i[m] && (mshr_line_i[m] == req_q[i].line);
      end
      set_match = 1'b0;
      for (int s = 0; s < HOLD_STAGES; s++) begin
        set_match |= busy_valid_i[s] && (busy_set_i[s] == line_set(req_q[i].line));
      end
    end

    `HS_ASSERT(owt_flag_exact, valid_q[i] |-> (owt_live[i] == (owt_match != '0)))
    `HS_ASSERT(set_flag_exact, valid_q[i] |-> (set_busy[i] == set_match))
    // The live flag covers the search, and differs from it only in the
    // cycle after its MSHR frees
    `HS_ASSERT(mshr_flag_covers, valid_q[i] && (mshr_match != '0) |-> mshr_live[i])
    `HS_ASSERT(mshr_flag_late,
               valid_q[i] && mshr_live[i] && (mshr_match == '0) |->
               ((mshr_vec_q[i] & ~mshr_valid_i) != '0))
    `HS_ASSERT(pin_flag_exact,
               valid_q[i] |-> (pin_vec[i] == (wbb_live[i] & ~wbb_around_i &
                               wbb_newest_i & {NUM_WBB{!mshr_live[i]}})))
    `HS_ASSERT(around_flag_covers, around[i] |-> around_held[i])
  end
`endif

endmodule
