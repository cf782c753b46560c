// Tag pipeline types and request classes

package hs_tag_pkg;
  import hs_pkg::*;

  localparam int unsigned QUEUE_IDX_W = $clog2(REQ_QUEUE_DEPTH);
  localparam int unsigned HOLD_STAGES = PIPE_STAGES - 1;
  localparam int unsigned QUEUE_PASS_LIMIT = 4;
  // Twice the queue's own limit, which slowed the first flush under traffic
  // by about 3% against 2%
  localparam int unsigned MAINT_PASS_LIMIT = 2 * QUEUE_PASS_LIMIT;
  localparam int unsigned CREDIT_W = $clog2(DATA_QUEUE_DEPTH + 1);
  localparam int unsigned BANK_DQ = NUM_DATA_BANKS / NUM_TAG_BANKS;

  typedef struct packed {
    hs_tag_t tag;
    logic    valid;
    logic    dirty;
  } hs_tag_entry_t;

  // A tag word as it travels from check to commit: the corrected entry in the
  // low bits, or the raw code of a way with an uncorrectable error.
  typedef logic [TAG_CODE_W-1:0] hs_tag_word_t;
  typedef hs_tag_word_t [NUM_WAYS-1:0] hs_tag_row_t;

  // An issued operation and what it took at issue
  typedef struct packed {
    hs_req_t      req;
    logic         predicted;
    logic         data_took;
    logic         mshr_took;
    hs_mshr_idx_t mshr_rsv;
    logic         wbb_took;
    hs_wbb_idx_t  wbb_rsv;
    logic         pinned;
    hs_wbb_idx_t  pin;
  } hs_tag_op_t;

  // Results of the check stage. Hit, hit way and lookup bits come from the
  // ways that read without error, and a matching way that SECDED corrected is
  // reported beside them, so that no correction sits on the hit path. The
  // pending ways are those an MSHR holds, each with the MSHR that holds it.
  typedef struct packed {
    logic                        hit;
    hs_way_t                     hit_way;
    hs_lookup_bits_t             bits;
    logic                        fix_hit;
    hs_way_t                     fix_way;
    hs_lookup_bits_t             fix_bits;
    hs_way_mask_t                ce;
    hs_way_mask_t                ue;
    hs_repl_row_t                state;            // as checked, repaired on error
    logic                        state_error;
    hs_way_t                     state_error_way;
    hs_policy_t                  policy;
    hs_way_mask_t                pending;
    hs_mshr_idx_t [NUM_WAYS-1:0] holder;
  } hs_tag_check_t;

  // Recency move of the accessed way, applied to the set row at commit
  typedef struct packed {
    hs_way_t                 way;
    hs_pos_t from;
    hs_pos_t                 to;
    logic [NUM_POLICIES-1:0] reuse;
    logic                    lastmiss;
  } hs_repl_move_t;

  // Everything a commit does besides the tag row itself
  typedef struct packed {
    hs_commit_t     rec;
    logic           tag_write;
    logic           tag_modify;
    hs_way_t        tag_way;
    hs_tag_entry_t  tag_entry;
    logic           state_write;
    logic           state_move;        // apply the move, else write the row as checked
    hs_repl_row_t   state;
    hs_repl_move_t  move;
    logic           dop_valid;
    hs_dop_t        dop;
    logic           mshr_alloc_valid;
    hs_mshr_alloc_t mshr_alloc;
    logic           mshr_unrsv;
    logic           wbb_alloc_valid;
    hs_wbb_alloc_t  wbb_alloc;
    logic           wbb_unrsv;
    logic           unpin;
    logic           data_return;
    logic           bresp_valid;
    hs_bresp_t      bresp;
    logic           train_valid;
    hs_train_req_t  train;
    logic           err_valid;
    hs_err_evt_t    err;
  } hs_tag_commit_t;

  // Replacement state: parity of each way, and the row the walk writes
  localparam int unsigned STATE_W = $bits(hs_repl_row_t) + NUM_WAYS;

  function automatic hs_way_mask_t repl_parity(hs_repl_row_t row);
    hs_way_mask_t parity;
    for (int unsigned w = 0; w < NUM_WAYS; w++) begin
      parity[w] = ^row[w];
    end
    return parity;
  endfunction

  function automatic hs_repl_row_t repl_reset_row();
    hs_repl_row_t row;
    row = '0;
    for (int unsigned w = 0; w < NUM_WAYS; w++) begin
      row[w].pos = hs_pos_t'(w);
    end
    return row;
  endfunction

  // Fields of a line address. Each helper reads only part of its argument.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic hs_set_t line_set(hs_line_t line);
    return line[SET_W-1:0];
  endfunction

  function automatic hs_tag_t line_tag(hs_line_t line);
    return line[LINE_W-1:SET_W];
  endfunction

  function automatic logic [BANK_SET_W-1:0] line_row(hs_line_t line);
    return line[SET_W-1:1];
  endfunction

  // Data bank of a line among the two that its tag bank feeds
  function automatic logic line_dq(hs_line_t line);
    return line[1];
  endfunction

  // Reads and atomics are predicted, except the error completions of a failed fill
  function automatic logic req_predicted(hs_req_t req);
    return is_predicted(req.op) && !req.fill_error;
  endfunction

  // A replay of a write or atomic primary, or of a merged target into the
  // way its MSHR filled, must hit
  function automatic logic replay_into_way(hs_req_t req);
    return req.replay && !req.rearm && !req.from_fill;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // A set is held while an operation on it is in lookup, check, decide or commit
  function automatic logic set_held(hs_set_t set, logic [HOLD_STAGES-1:0] valid,
                                    hs_set_t [HOLD_STAGES-1:0] sets);
    logic held;
    held = 1'b0;
    for (int s = 0; s < HOLD_STAGES; s++) begin
      held |= valid[s] && (sets[s] == set);
    end
    return held;
  endfunction

  function automatic logic is_access(hs_op_e op);
    return (op == OP_READ) || (op == OP_WRITE) || (op == OP_ATOMIC);
  endfunction

  function automatic logic is_predicted(hs_op_e op);
    return (op == OP_READ) || (op == OP_ATOMIC);
  endfunction

  // A replay never takes an MSHR: a read replay that misses re-arms its own.
  function automatic logic needs_mshr(hs_op_e op, logic replay, logic full_line);
    return !replay && (is_predicted(op) || ((op == OP_WRITE) && !full_line));
  endfunction

  function automatic logic needs_wbb(hs_op_e op);
    return is_access(op);
  endfunction

  function automatic logic needs_data(hs_op_e op);
    return is_access(op);
  endfunction

  // A clean may write its line back, so it reserves what a dirty victim needs
  function automatic logic maint_cleans(hs_maint_kind_e kind);
    return (kind == MAINT_CLEAN) || (kind == MAINT_CINV);
  endfunction

  function automatic logic maint_drops(hs_maint_kind_e kind);
    return (kind == MAINT_INVAL) || (kind == MAINT_CINV);
  endfunction

endpackage
