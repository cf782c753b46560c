// Unit testbench of the tag pipeline against models of the tables around it

module tb;
  import hs_pkg::*;

  localparam int unsigned RUN_CYCLES = 12000;
  localparam int unsigned SETTLE_CYCLES = 10;
  localparam int unsigned DRAIN_EVERY = 1500;
  localparam int unsigned USED_SETS = 8;
  localparam int unsigned USED_TAGS = 24;
  localparam int unsigned SET_SPREAD = 3;
  localparam int unsigned CODE_W = TAG_CODE_W;
  localparam int signed T_BYPASS = 28;
  localparam int unsigned HOT_PERCENT = 15;
  localparam int unsigned ATOMIC_FROM = 92;
  localparam int unsigned PASS_LIMIT = hs_tag_pkg::QUEUE_PASS_LIMIT;

  int unsigned errors;
  int unsigned cycle;

  task automatic fail(string what);
    errors++;
    if (errors <= 30) begin
      $display("MISMATCH cycle %0d: %s", cycle, what);
    end
  endtask

  // Clock and reset
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // DUT ports
  hs_cfg_t                               cfg;
  logic                                  init_done;
  logic                                  drain_req;
  logic                                  drain_idle;
  logic             [               1:0] req_valid;
  hs_req_t          [               1:0] req;
  logic             [               1:0] req_ready;
  logic                                  replay_valid;
  hs_req_t                               replay;
  logic                                  replay_ready;
  logic             [     NUM_MSHRS-1:0] mshr_valid;
  hs_line_t         [     NUM_MSHRS-1:0] mshr_line;
  logic             [     NUM_MSHRS-1:0] mshr_holds;
  hs_way_t          [     NUM_MSHRS-1:0] mshr_way;
  logic             [     NUM_MSHRS-1:0] mshr_full;
  logic             [               1:0] append_valid;
  hs_append_t       [               1:0] append;
  logic             [               1:0] mshr_rsv_valid;
  hs_mshr_idx_t     [               1:0] mshr_rsv_idx;
  logic             [               1:0] mshr_take;
  logic             [               1:0] mshr_alloc_valid;
  hs_mshr_alloc_t   [               1:0] mshr_alloc;
  logic             [               1:0] mshr_unrsv_valid;
  hs_mshr_idx_t     [               1:0] mshr_unrsv;
  logic             [       NUM_WBB-1:0] wbb_valid;
  hs_line_t         [       NUM_WBB-1:0] wbb_line;
  logic             [       NUM_WBB-1:0] wbb_around;
  logic             [       NUM_WBB-1:0] wbb_newest;
  logic             [       NUM_OWT-1:0] owt_valid;
  hs_line_t         [       NUM_OWT-1:0] owt_line;
  logic                                  owt_alloc_valid;
  hs_wbb_idx_t                           owt_alloc_wbb;
  hs_owt_idx_t                           owt_alloc_idx;
  logic             [       NUM_OWT-1:0] owt_retire;
  logic             [               1:0] wbb_rsv_valid;
  hs_wbb_idx_t      [               1:0] wbb_rsv_idx;
  logic             [               1:0] wbb_take;
  logic             [               1:0] wbb_alloc_valid;
  hs_wbb_alloc_t    [               1:0] wbb_alloc;
  logic             [               1:0] wbb_unrsv_valid;
  hs_wbb_idx_t      [               1:0] wbb_unrsv;
  logic             [               1:0] wbb_pin_valid;
  hs_wbb_idx_t      [               1:0] wbb_pin;
  logic             [               1:0] wbb_unpin_valid;
  hs_wbb_idx_t      [               1:0] wbb_unpin;
  logic             [               1:0] dop_valid;
  hs_dop_t          [               1:0] dop;
  logic             [NUM_DATA_BANKS-1:0] dq_pop;
  logic             [               1:0] bresp_valid;
  hs_bresp_t        [               1:0] bresp;
  logic                                  pred_valid;
  hs_pred_req_t                          pred_req;
  logic                                  pred_ready;
  logic                                  pred_idle;
  hs_pred_partial_t [  NUM_POLICIES-1:0] pred_partial;
  logic                                  train_valid;
  hs_train_req_t                         train;
  logic             [               1:0] owner_rd_valid;
  hs_set_t          [               1:0] owner_rd_set;
  hs_owner_t        [               1:0] owner;
  hs_policy_t       [DOMINANT_AHEAD-1:0] dominant;
  logic                                  owner_init_done;
  logic        [NUM_TAG_BANKS-1:0]       err_valid;
  hs_err_evt_t [NUM_TAG_BANKS-1:0]       err;
  logic             [               1:0] commit_valid;
  hs_commit_t       [               1:0] commit;

  // The replay's WBB and OWT entries, which the MSHR file keeps, searched
  // here in full
  logic             [       NUM_WBB-1:0] replay_wbb;
  logic             [       NUM_OWT-1:0] replay_owt;

  always_comb begin
    for (int e = 0; e < NUM_WBB; e++) begin
      replay_wbb[e] = wbb_valid[e] && (wbb_line[e] == replay.line);
    end
    for (int o = 0; o < NUM_OWT; o++) begin
      replay_owt[o] = owt_valid[o] && (owt_line[o] == replay.line);
    end
  end

  hs_tag_pipe dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .cfg_i              (cfg),
      .init_done_o        (init_done),
      .cfg_drain_req_i    (drain_req),
      .cfg_drain_idle_o   (drain_idle),
      .req_valid_i        (req_valid),
      .req_i              (req),
      .req_ready_o        (req_ready),
      .replay_valid_i     (replay_valid),
      .replay_i           (replay),
      .replay_ready_o     (replay_ready),
      .replay_wait_o      (),
      .replay_wbb_i       (replay_wbb),
      .replay_owt_i       (replay_owt),
      .maint_valid_i      ('0),
      .maint_i            ('0),
      .maint_hold_i       ('0),
      .maint_issue_o      (),
      .mshr_valid_i       (mshr_valid),
      .mshr_line_i        (mshr_line),
      .mshr_holds_way_i   (mshr_holds),
      .mshr_way_i         (mshr_way),
      .mshr_full_i        (mshr_full),
      .mshr_rsv_valid_i   (mshr_rsv_valid),
      .mshr_rsv_idx_i     (mshr_rsv_idx),
      .mshr_take_o        (mshr_take),
      .mshr_alloc_valid_o (mshr_alloc_valid),
      .mshr_alloc_o       (mshr_alloc),
      .mshr_unrsv_valid_o (mshr_unrsv_valid),
      .mshr_unrsv_o       (mshr_unrsv),
      .mshr_append_valid_o(append_valid),
      .mshr_append_o      (append),
      .wbb_valid_i        (wbb_valid),
      .wbb_line_i         (wbb_line),
      .wbb_around_i       (wbb_around),
      .wbb_newest_i       (wbb_newest),
      .owt_valid_i        (owt_valid),
      .owt_line_i         (owt_line),
      .owt_alloc_valid_i  (owt_alloc_valid),
      .owt_alloc_wbb_i    (owt_alloc_wbb),
      .owt_alloc_idx_i    (owt_alloc_idx),
      .owt_retire_i       (owt_retire),
      .wbb_rsv_valid_i    (wbb_rsv_valid),
      .wbb_rsv_idx_i      (wbb_rsv_idx),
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
      .dq_pop_i           (dq_pop),
      .bresp_valid_o      (bresp_valid),
      .bresp_o            (bresp),
      .pred_valid_o       (pred_valid),
      .pred_req_o         (pred_req),
      .pred_ready_i       (pred_ready),
      .pred_idle_i        (pred_idle),
      .pred_partial_i     (pred_partial),
      .train_valid_o      (train_valid),
      .train_o            (train),
      .owner_rd_valid_o   (owner_rd_valid),
      .owner_rd_set_o     (owner_rd_set),
      .owner_i            (owner),
      .dominant_i         (dominant),
      .owner_init_done_i  (owner_init_done),
      .err_valid_o        (err_valid),
      .err_o              (err),
      .commit_valid_o     (commit_valid),
      .commit_o           (commit)
  );

  // Issue probes
  logic    [1:0] issue;
  hs_req_t [1:0] issue_req;

  assign issue[0]     = dut.g_bank[0].u_bank.issue;
  assign issue[1]     = dut.g_bank[1].u_bank.issue;
  assign issue_req[0] = dut.g_bank[0].u_bank.issue_req;
  assign issue_req[1] = dut.g_bank[1].u_bank.issue_req;

  // MSHR file model
  // An MSHR fetches, then sends its replays one at a time, and waits for the
  // commit of a re-arm or of its invalidate before it goes on.
  typedef enum int {
    M_FREE,
    M_FETCH,
    M_SEND,
    M_WAIT
  } mshr_state_e;

  // What the targets of a fill get: replays into the filled way, service
  // from the fill, or error completions
  typedef enum int {
    PH_WAY,
    PH_SERVE,
    PH_ERROR,
    PH_REARM
  } mshr_phase_e;

  mshr_state_e  m_state      [     NUM_MSHRS];
  logic         m_rsv        [     NUM_MSHRS];
  hs_line_t     m_line       [     NUM_MSHRS];
  logic         m_alloc      [     NUM_MSHRS];
  hs_way_t      m_way        [     NUM_MSHRS];
  hs_req_t      m_primary    [     NUM_MSHRS];
  logic         m_fwd        [     NUM_MSHRS];
  hs_wbb_idx_t  m_fwd_idx    [     NUM_MSHRS];
  int unsigned  m_timer      [     NUM_MSHRS];
  hs_req_t      m_list       [     NUM_MSHRS] [$];
  mshr_phase_e  m_phase      [     NUM_MSHRS];
  int unsigned  m_left       [     NUM_MSHRS];
  logic         m_inval_due  [     NUM_MSHRS];
  logic         m_primary_due[     NUM_MSHRS];
  int unsigned  m_limit      [     NUM_MSHRS];
  hs_req_t      m_next       [     NUM_MSHRS];
  logic         prev_append  [             2];
  hs_mshr_idx_t prev_append_m[             2];
  int unsigned  replay_q     [             $];
  logic         m_offer_valid[             2];
  hs_mshr_idx_t m_offer      [             2];

  // WBB and OWT model
  logic         w_valid      [       NUM_WBB];
  logic         w_rsv        [       NUM_WBB];
  hs_line_t     w_line       [       NUM_WBB];
  logic         w_around     [       NUM_WBB];
  int unsigned  w_seq        [       NUM_WBB];
  int unsigned  w_timer      [       NUM_WBB];
  logic         w_sent       [       NUM_WBB];
  int unsigned  w_pins       [       NUM_WBB];
  logic         w_offer_valid[             2];
  hs_wbb_idx_t  w_offer      [             2];
  int unsigned  wbb_seq;
  logic         o_valid      [       NUM_OWT];
  hs_line_t     o_line       [       NUM_OWT];
  int unsigned  o_timer      [       NUM_OWT];
  logic         aw_pend;
  int unsigned  aw_pend_wbb;
  int unsigned  aw_pend_owt;

  // Data queues, engine and requesters
  int unsigned  dq_count     [NUM_DATA_BANKS];
  logic         dq_pop_next  [NUM_DATA_BANKS];
  logic         drain_next;
  logic         gen_valid    [             2];
  hs_req_t      gen_req      [             2];
  int unsigned  next_id;
  int unsigned  line_order   [     hs_line_t] [$];
  bit           outstanding  [int unsigned];

  // Bank queues as pushed, for the pass limit
  typedef struct {
    int unsigned id;
    hs_line_t    line;
    int unsigned passes;
  } queued_t;
  queued_t     queued   [2][$];
  int unsigned n_passed;
  int unsigned n_starved;

  typedef struct packed {
    logic            replay;
    logic            merged;
    logic            rearm;
    logic            from_fill;
    logic            fill_error;
    logic            full_line;
    hs_atomic_kind_e atomic_kind;
    hs_op_e          op;
    logic [15:0]     id;
    logic            pinned;
    hs_wbb_idx_t     pin;
  } flight_t;

  flight_t     inflight        [        2] [       $];

  // Shadow tags
  logic        sh_valid        [ NUM_SETS] [NUM_WAYS];
  hs_tag_t     sh_tag          [ NUM_SETS] [NUM_WAYS];
  logic        sh_dirty        [ NUM_SETS] [NUM_WAYS];
  logic        sh_ue           [ NUM_SETS] [NUM_WAYS];

  // MSHR state as driven in the previous cycle, for the pending-way check
  logic        prev_valid      [NUM_MSHRS];
  logic        prev_holds      [NUM_MSHRS];
  hs_line_t    prev_line       [NUM_MSHRS];
  hs_way_t     prev_way        [NUM_MSHRS];

  // Statistics
  int unsigned n_commit;
  int unsigned n_hit;
  int unsigned n_miss;
  int unsigned n_bypass;
  int unsigned n_noalloc;
  int unsigned n_replay;
  int unsigned n_inval;
  int unsigned n_pin;
  int unsigned n_ce_injected;
  int unsigned n_ce_seen;
  int unsigned n_ue_injected;
  int unsigned n_ue_seen;
  int unsigned n_tag_error;
  int unsigned n_drain;
  int unsigned n_append;
  int unsigned n_merged;
  int unsigned n_served;
  int unsigned n_fill_failed;
  int unsigned n_rearm;
  int unsigned n_full_wait;
  int unsigned n_atomic;
  int unsigned n_atomic_around;

  function automatic hs_set_t pick_set();
    return hs_set_t'(($urandom_range(0, USED_SETS - 1)) * SET_SPREAD + 1);
  endfunction

  function automatic hs_req_t make_req(int unsigned bank, int unsigned id);
    hs_req_t r;
    hs_set_t set;
    int unsigned kind;
    r      = '0;
    set    = pick_set();
    set[0] = 1'(bank);
    r.line = {hs_tag_t'($urandom_range(0, USED_TAGS - 1)), set};
    // A few hot lines, so that requests meet on lines with live MSHRs
    if ($urandom_range(0, 99) < HOT_PERCENT) begin
      set    = hs_set_t'($urandom_range(0, 1) * SET_SPREAD + 1);
      set[0] = 1'(bank);
      r.line = {hs_tag_t'($urandom_range(0, 1)), set};
    end
    kind        = $urandom_range(0, 99);
    r.op        = (kind < 60) ? OP_READ : ((kind < ATOMIC_FROM) ? OP_WRITE : OP_ATOMIC);
    r.full_line = (r.op == OP_WRITE) && (kind < 80);
    r.offset    = hs_offset_t'($urandom);
    r.beats     = 2'b11;
    // An atomic touches one half of its line
    if (r.op == OP_ATOMIC) begin
      r.atomic.kind = hs_atomic_kind_e'($urandom_range(0, 3));
      r.beats       = 2'b01 << $urandom_range(0, 1);
    end
    r.rdb_row[0] = hs_rdb_row_t'($urandom);
    r.rdb_row[1] = hs_rdb_row_t'($urandom);
    r.wslot      = hs_wslot_t'($urandom);
    r.pc         = hs_pc_t'(id);
    kind         = $urandom_range(0, 99);
    r.part       = (kind < 80) ? 4'd0 : ((kind < 90) ? 4'd1 : 4'd2);
    return r;
  endfunction

  function automatic hs_pred_partial_t make_partial();
    hs_pred_partial_t p;
    p      = '0;
    p.base = hs_yout_t'($signed($urandom_range(0, 80)) - 40);
    return p;
  endfunction

  function automatic hs_way_mask_t pending_prev(hs_set_t set);
    hs_way_mask_t mask;
    mask = '0;
    for (int m = 0; m < NUM_MSHRS; m++) begin
      if (prev_valid[m] && prev_holds[m] && (prev_line[m][SET_W-1:0] == set)) begin
        mask[prev_way[m]] = 1'b1;
      end
    end
    return mask;
  endfunction

  // Drive the model state onto the DUT inputs for one cycle
  task automatic drive();
    for (int m = 0; m < NUM_MSHRS; m++) begin
      prev_valid[m] = mshr_valid[m];
      prev_holds[m] = mshr_holds[m];
      prev_line[m]  = mshr_line[m];
      prev_way[m]   = mshr_way[m];
      mshr_valid[m] = m_state[m] != M_FREE;
      mshr_line[m]  = m_line[m];
      mshr_holds[m] = (m_state[m] != M_FREE) && m_alloc[m];
      mshr_way[m]   = m_way[m];
      mshr_full[m]  = (m_state[m] != M_FREE) && (32'(m_list[m].size()) + 1 >= m_limit[m]);
    end
    for (int b = 0; b < 2; b++) begin
      mshr_rsv_valid[b] = m_offer_valid[b];
      mshr_rsv_idx[b]   = m_offer[b];
      wbb_rsv_valid[b]  = w_offer_valid[b];
      wbb_rsv_idx[b]    = w_offer[b];
      req_valid[b]      = gen_valid[b];
      req[b]            = gen_req[b];
    end
    for (int e = 0; e < NUM_WBB; e++) begin
      wbb_valid[e]  = w_valid[e];
      wbb_line[e]   = w_line[e];
      wbb_around[e] = w_around[e];
      wbb_newest[e] = w_valid[e];
      for (int f = 0; f < NUM_WBB; f++) begin
        if (w_valid[f] && (w_line[f] == w_line[e]) && (w_seq[f] > w_seq[e])) begin
          wbb_newest[e] = 1'b0;
        end
      end
      // Like the WBB, an entry that this cycle's update releases offers no pin
      if (w_valid[e] && w_sent[e] && (w_timer[e] == 0) && (w_pins[e] == 0)) begin
        wbb_newest[e] = 1'b0;
      end
    end
    for (int o = 0; o < NUM_OWT; o++) begin
      owt_valid[o] = o_valid[o];
      owt_line[o]  = o_line[o];
      // An entry at the end of its timer is cleared by this cycle's update
      owt_retire[o] = o_valid[o] && (o_timer[o] == 0);
    end
    owt_alloc_valid = aw_pend;
    owt_alloc_wbb   = hs_wbb_idx_t'(aw_pend_wbb);
    owt_alloc_idx   = hs_owt_idx_t'(aw_pend_owt);
    for (int k = 0; k < NUM_DATA_BANKS; k++) begin
      dq_pop[k] = dq_pop_next[k];
    end
    replay_valid = replay_q.size() != 0;
    replay       = '0;
    if (replay_valid) begin
      replay = m_next[replay_q[0]];
    end
    pred_ready = $urandom_range(0, 9) != 0;
    pred_idle = 1'b1;
    pred_partial[0] = make_partial();
    // Every policy's reuse bit is stored, so every policy needs a known sum
    for (int p = 1; p < NUM_POLICIES; p++) begin
      pred_partial[p] = pred_partial[0];
    end
    drain_req = drain_next;
  endtask

  // Checks at issue: hazards are exact as of the tables driven this cycle
  task automatic check_issue(int b);
    hs_req_t r;
    logic    expect_pin;
    r = issue_req[b];
    for (int m = 0; m < NUM_MSHRS; m++) begin
      if (mshr_valid[m] && (mshr_line[m] == r.line) && !(r.replay && (r.mshr == hs_mshr_idx_t'(m)))) begin
        fail($sformatf("bank %0d issued line %h held by MSHR %0d", b, r.line, m));
      end
    end
    expect_pin = 1'b0;
    for (int e = 0; e < NUM_WBB; e++) begin
      if (wbb_valid[e] && (wbb_line[e] == r.line)) begin
        if (wbb_around[e]) begin
          fail($sformatf("bank %0d issued line %h with a write-around pending", b, r.line));
        end else if (wbb_newest[e]) begin
          expect_pin = 1'b1;
          if (!wbb_pin_valid[b] || (wbb_pin[b] != hs_wbb_idx_t'(e))) begin
            fail($sformatf("bank %0d did not pin WBB %0d for line %h", b, e, r.line));
          end
        end
      end
    end
    if (wbb_pin_valid[b] && !expect_pin) begin
      fail($sformatf("bank %0d pinned WBB %0d with no match", b, wbb_pin[b]));
    end
    for (int o = 0; o < NUM_OWT; o++) begin
      if (owt_valid[o] && (owt_line[o] == r.line)) begin
        fail($sformatf("bank %0d issued line %h with a write outstanding", b, r.line));
      end
    end
    if (((r.op == OP_READ) || (r.op == OP_ATOMIC)) && !r.fill_error
        && (!pred_valid || (pred_req.line != r.line))) begin
      fail($sformatf("bank %0d read %h issued without its prediction", b, r.line));
    end
    if (!r.replay) begin
      if (!line_order.exists(r.line) || (line_order[r.line].size() == 0)) begin
        fail($sformatf("bank %0d issued unknown request %0d", b, r.pc));
      end else if (line_order[r.line][0] != int'(r.pc)) begin
        fail($sformatf(
             "bank %0d issued request %0d ahead of %0d on line %h",
             b,
             r.pc,
             line_order[r.line][0],
             r.line
             ));
      end else begin
        void'(line_order[r.line].pop_front());
      end
    end
    if (wbb_pin_valid[b]) begin
      n_pin++;
    end
    inflight[b].push_back({
                          r.replay,
                          r.merged,
                          r.rearm,
                          r.from_fill,
                          r.fill_error,
                          r.full_line,
                          r.atomic.kind,
                          r.op,
                          r.pc,
                          wbb_pin_valid[b],
                          wbb_pin[b]
                          });
  endtask

  // A queued request is line-free when no MSHR, write-around or outstanding
  // write holds its line and no older request of its line is queued. The
  // queue sees the free of an MSHR one cycle late.
  function automatic logic line_free(int b, int k);
    hs_line_t line;
    line = queued[b][k].line;
    for (int j = 0; j < k; j++) begin
      if (queued[b][j].line == line) begin
        return 1'b0;
      end
    end
    for (int m = 0; m < NUM_MSHRS; m++) begin
      if ((mshr_valid[m] && (mshr_line[m] == line)) || (prev_valid[m] && (prev_line[m] == line)))
          begin
        return 1'b0;
      end
    end
    for (int e = 0; e < NUM_WBB; e++) begin
      if (wbb_valid[e] && wbb_around[e] && (wbb_line[e] == line)) begin
        return 1'b0;
      end
    end
    for (int o = 0; o < NUM_OWT; o++) begin
      if (owt_valid[o] && (owt_line[o] == line)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Pass limit: a lookup that issues from the queue passes every older
  // line-free request, and none is passed more than PASS_LIMIT times
  task automatic check_passes(int b);
    int k;
    int unsigned id;
    logic lookup;
    lookup = issue[b] && !issue_req[b].replay;
    if (lookup) begin
      id = issue_req[b].pc;
    end else if (append_valid[b]) begin
      id = append[b].target.pc;
    end else begin
      return;
    end
    k = -1;
    for (int j = 0; j < queued[b].size(); j++) begin
      if (queued[b][j].id == id) begin
        k = j;
        break;
      end
    end
    if (k < 0) begin
      fail($sformatf("bank %0d issued request %0d that was never queued", b, id));
      return;
    end
    if (lookup) begin
      for (int j = 0; j < k; j++) begin
        if (line_free(b, j)) begin
          queued[b][j].passes++;
          n_passed++;
          if (queued[b][j].passes == PASS_LIMIT) begin
            n_starved++;
          end
          if (queued[b][j].passes > PASS_LIMIT) begin
            fail($sformatf(
                 "bank %0d request %0d passed by %0d younger lookups, the last %0d",
                 b,
                 queued[b][j].id,
                 queued[b][j].passes,
                 id
                 ));
          end
        end
      end
    end
    queued[b].delete(k);
  endtask

  // The queue's own pass counts agree with ours, up to the limit
  task automatic check_pass_counts();
    for (int i = 0; i < REQ_QUEUE_DEPTH; i++) begin
      logic        slot_valid [2];
      int unsigned slot_id    [2];
      int unsigned slot_count [2];
      slot_valid[0] = dut.g_bank[0].u_bank.u_select.u_queue.valid_q[i];
      slot_valid[1] = dut.g_bank[1].u_bank.u_select.u_queue.valid_q[i];
      slot_id[0]    = dut.g_bank[0].u_bank.u_select.u_queue.req_q[i].pc;
      slot_id[1]    = dut.g_bank[1].u_bank.u_select.u_queue.req_q[i].pc;
      slot_count[0] = dut.g_bank[0].u_bank.u_select.u_queue.pass_q[i];
      slot_count[1] = dut.g_bank[1].u_bank.u_select.u_queue.pass_q[i];
      for (int b = 0; b < 2; b++) begin
        if (slot_valid[b]) begin
          foreach (queued[b][k]) begin
            if (queued[b][k].id == slot_id[b]) begin
              int unsigned expected;
              expected = (queued[b][k].passes > PASS_LIMIT) ? PASS_LIMIT : queued[b][k].passes;
              if (slot_count[b] != expected) begin
                fail($sformatf(
                     "bank %0d request %0d has a pass count of %0d, expected %0d",
                     b,
                     slot_id[b],
                     slot_count[b],
                     expected
                     ));
              end
            end
          end
        end
      end
    end
  endtask

  // Checks at append: a live MSHR of this bank with room, in line order
  task automatic check_append(int b);
    int unsigned m;
    hs_line_t    line;
    m    = append[b].mshr;
    line = m_line[m];
    n_append++;
    if ((m_state[m] == M_FREE) || !mshr_valid[m]) begin
      fail($sformatf("bank %0d appended to free MSHR %0d", b, m));
      return;
    end
    if (line[0] != 1'(b)) begin
      fail($sformatf("bank %0d appended to MSHR %0d of the other bank", b, m));
    end
    if (mshr_full[m]) begin
      fail($sformatf("bank %0d appended to full MSHR %0d", b, m));
    end
    if (prev_append[b] && (prev_append_m[b] == hs_mshr_idx_t'(m))) begin
      fail($sformatf("bank %0d appended to MSHR %0d in two cycles running", b, m));
    end
    if (!line_order.exists(
            line
        ) || (line_order[line].size() == 0) ||
            (line_order[line][0] != int'(append[b].target.pc))) begin
      fail($sformatf(
           "bank %0d appended request %0d to %h out of line order", b, append[b].target.pc, line));
    end else begin
      void'(line_order[line].pop_front());
    end
  endtask

  // The next replay of an MSHR, if it has one to send now
  function automatic logic next_replay(int unsigned m);
    hs_req_t r;
    if (m_state[m] != M_SEND) begin
      return 1'b0;
    end
    if (m_primary_due[m]) begin
      r        = m_primary[m];
      r.merged = 1'b0;
      r.rearm  = 1'b0;
    end else if ((m_phase[m] == PH_ERROR) && (m_left[m] != 0)) begin
      r            = m_list[m][0];
      r.from_fill  = 1'b1;
      r.fill_error = 1'b1;
    end else if ((m_phase[m] == PH_ERROR) && m_inval_due[m]) begin
      r    = '0;
      r.op = OP_FILL_INVAL;
    end else if ((m_phase[m] == PH_SERVE) && (m_left[m] != 0) && (m_list[m][0].op == OP_READ)) begin
      r           = m_list[m][0];
      r.from_fill = 1'b1;
    end else if ((m_phase[m] == PH_WAY) && (m_list[m].size() != 0)) begin
      r = m_list[m][0];
    end else if (m_list[m].size() != 0) begin
      r       = m_list[m][0];
      r.rearm = 1'b1;
    end else begin
      return 1'b0;
    end
    r.line    = m_line[m];
    r.replay  = 1'b1;
    r.merged  = !m_primary_due[m] && (r.op != OP_FILL_INVAL);
    r.mshr    = hs_mshr_idx_t'(m);
    m_next[m] = r;
    return 1'b1;
  endfunction

  // Queue the next replay of an MSHR, or free it when its list is done
  task automatic mshr_go_on(int unsigned m);
    if (next_replay(m)) begin
      replay_q.push_back(m);
    end else if (m_state[m] == M_SEND) begin
      m_state[m] = M_FREE;
    end
  endtask

  // Checks at commit against the shadow tags
  task automatic check_commit(int b);
    hs_commit_t   c;
    flight_t      f;
    hs_set_t      set;
    hs_tag_t      tag;
    int           hit_way;
    logic         any_ue;
    logic         is_write;
    logic         is_atomic;
    logic         has_b;
    logic         has_r;
    logic         fetch;
    hs_way_mask_t cand;
    hs_way_mask_t pending;
    c         = commit[b];
    set       = c.line[SET_W-1:0];
    tag       = c.line[LINE_W-1:SET_W];
    is_write  = c.op == OP_WRITE;
    is_atomic = c.op == OP_ATOMIC;
    n_commit++;
    if (c.op == OP_ATOMIC) begin
      n_atomic++;
    end

    if (inflight[b].size() == 0) begin
      fail($sformatf("bank %0d committed with nothing in flight", b));
      return;
    end
    f = inflight[b].pop_front();
    has_b = is_write || is_atomic;
    has_r = !is_write && (!is_atomic || atomic_returns(f.atomic_kind));
    if ((f.replay != c.replay) || (f.op != c.op) || (f.id != c.pc)) begin
      fail($sformatf("bank %0d committed %0d out of issue order (expected %0d)", b, c.pc, f.id));
    end
    if ((c.merged != f.merged) || (c.from_fill != f.from_fill)) begin
      fail($sformatf(
           "bank %0d commit of %0d has merged %0d from_fill %0d", b, c.pc, c.merged, c.from_fill));
    end
    if (!c.replay || c.merged) begin
      outstanding.delete(int'(c.pc));
    end
    if (c.replay) begin
      n_replay++;
    end
    if (c.merged) begin
      n_merged++;
    end
    if (mshr_alloc_valid[b] && (mshr_alloc[b].rearm != f.rearm)) begin
      fail($sformatf("bank %0d MSHR allocation of %h has rearm %0d", b, c.line, mshr_alloc[b].rearm
           ));
    end
    if (f.rearm) begin
      n_rearm++;
      if (mshr_alloc_valid[b] && (mshr_alloc[b].idx != c.mshr)) begin
        fail($sformatf("bank %0d re-arm of %h reported to MSHR %0d", b, c.line, mshr_alloc[b].idx));
      end
    end

    hit_way = -1;
    any_ue  = 1'b0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (sh_ue[set][w]) begin
        any_ue = 1'b1;
      end else if (sh_valid[set][w] && (sh_tag[set][w] == tag)) begin
        hit_way = w;
      end
    end
    pending = pending_prev(set);
    cand    = cfg.part_mask[c.part] & ~pending;
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (sh_ue[set][w]) begin
        cand[w] = 1'b0;
      end
    end
    if (c.pending != pending) begin
      fail($sformatf("bank %0d pending %h, expected %h", b, c.pending, pending));
    end

    if (c.op == OP_FILL_INVAL) begin
      n_inval++;
      if (hit_way >= 0) begin
        if ((c.outcome != OUT_HIT) || (c.way != hs_way_t'(hit_way))) begin
          fail($sformatf("bank %0d invalidate of %h missed its way", b, c.line));
        end
        sh_valid[set][hit_way] = 1'b0;
        sh_dirty[set][hit_way] = 1'b0;
      end
      if (dop_valid[b] || mshr_alloc_valid[b] || wbb_alloc_valid[b]) begin
        fail($sformatf("bank %0d invalidate moved data", b));
      end
      return;
    end

    // Served reads and error completions change nothing
    if (f.from_fill) begin
      // An error completion comes before the invalidate of its filled way
      if (mshr_alloc_valid[b] || wbb_alloc_valid[b] || ((hit_way >= 0) && !f.fill_error)) begin
        fail($sformatf("bank %0d completion of %h from its fill allocated or hit", b, c.line));
      end
      if (f.fill_error) begin
        n_fill_failed++;
        if ((c.outcome != OUT_NOALLOC) || (c.resp != RESP_SLVERR) || c.predicted) begin
          fail($sformatf("bank %0d error completion of %h disagrees", b, c.line));
        end
        if (has_b != (bresp_valid[b] && (bresp[b].resp == RESP_SLVERR))) begin
          fail($sformatf("bank %0d error completion of %h has the wrong B", b, c.line));
        end
        if (has_r != (dop_valid[b] && (dop[b].act == DACT_ERROR))) begin
          fail($sformatf("bank %0d error completion of %h has the wrong error beats", b, c.line));
        end
      end else begin
        n_served++;
        if ((c.outcome != OUT_BYPASS) || (c.resp != RESP_OKAY) || !c.predicted || dop_valid[b]
            || bresp_valid[b]) begin
          fail($sformatf("bank %0d served read of %h disagrees", b, c.line));
        end
      end
      return;
    end

    if (hit_way >= 0) begin
      n_hit++;
      if ((c.outcome != OUT_HIT) || (c.way != hs_way_t'(hit_way))) begin
        fail($sformatf(
             "bank %0d line %h should hit way %0d, got outcome %0d way %0d",
             b,
             c.line,
             hit_way,
             c.outcome,
             c.way
             ));
      end
      if (!dop_valid[b]
          || (dop[b].act != (is_write ? DACT_WRITE : (is_atomic ? DACT_ATOMIC : DACT_READ)))
          || dop[b].readout
          || (dop[b].way != c.way)) begin
        fail($sformatf("bank %0d hit on %h sent the wrong data operation", b, c.line));
      end
      if (mshr_alloc_valid[b] || wbb_alloc_valid[b]) begin
        fail($sformatf("bank %0d hit on %h allocated", b, c.line));
      end
      if (has_b) begin
        sh_dirty[set][hit_way] = 1'b1;
      end
      return;
    end

    if (any_ue) begin
      n_tag_error++;
      if ((c.outcome != OUT_NOALLOC) || (c.resp != RESP_SLVERR) || mshr_alloc_valid[b]
          || wbb_alloc_valid[b]) begin
        fail($sformatf("bank %0d miss of %h beside a bad tag did not fail", b, c.line));
      end
      if (has_b != (bresp_valid[b] && (bresp[b].resp == RESP_SLVERR))) begin
        fail($sformatf("bank %0d access to %h beside a bad tag has the wrong B", b, c.line));
      end
      if (has_r != (dop_valid[b] && (dop[b].act == DACT_ERROR))) begin
        fail($sformatf("bank %0d access to %h beside a bad tag has the wrong error beats", b, c.line
             ));
      end
      return;
    end

    if (c.replay && !f.rearm) begin
      fail($sformatf("bank %0d replay of %h into its way missed", b, c.line));
    end

    if (c.resp != RESP_OKAY) begin
      fail($sformatf("bank %0d miss of %h answered an error", b, c.line));
    end

    case (c.outcome)
      OUT_MISS: begin
        n_miss++;
        if (!cand[c.way]) begin
          fail($sformatf(
               "bank %0d victim way %0d of set %h is not a candidate (%h)", b, c.way, set, cand));
        end
        if ((c.victim_valid != sh_valid[set][c.way])
            || (c.victim_dirty != (sh_valid[set][c.way] && sh_dirty[set][c.way]))
            || (c.victim_valid && (c.victim_line != {sh_tag[set][c.way], set}))) begin
          fail($sformatf("bank %0d victim of set %h way %0d disagrees", b, set, c.way));
        end
        if (c.victim_dirty != (wbb_alloc_valid[b] && !wbb_alloc[b].around
                               && (wbb_alloc[b].line == c.victim_line))) begin
          fail($sformatf("bank %0d dirty victim writeback disagrees", b));
        end
        if (c.victim_dirty != (dop_valid[b] && dop[b].readout)) begin
          fail($sformatf("bank %0d victim readout disagrees", b));
        end
        sh_valid[set][c.way] = 1'b1;
        sh_tag[set][c.way]   = tag;
        sh_dirty[set][c.way] = is_write && f.full_line;
      end
      OUT_BYPASS: begin
        n_bypass++;
        if (!c.predicted) begin
          fail($sformatf("bank %0d bypassed an unpredicted operation", b));
        end
      end
      default: begin
        n_noalloc++;
        if ((cand != '0) && !(is_write && c.replay && !f.rearm)) begin
          fail($sformatf(
               "bank %0d access to %h allocated nothing with candidates %h", b, c.line, cand));
        end
      end
    endcase

    fetch = !is_write || ((c.outcome == OUT_MISS) && !f.full_line);
    // A re-arm reports an allocation even when it does not fetch
    if ((fetch || (f.rearm && (c.outcome == OUT_MISS))) != mshr_alloc_valid[b]) begin
      fail($sformatf("bank %0d MSHR allocation %0d, expected %0d", b, mshr_alloc_valid[b], fetch));
    end else if (fetch) begin
      if ((mshr_alloc[b].line != c.line) || (mshr_alloc[b].alloc != (c.outcome == OUT_MISS))
          || (mshr_alloc[b].fwd != f.pinned) || (f.pinned && (mshr_alloc[b].fwd_idx != f.pin))
          || ((c.outcome == OUT_MISS) && (mshr_alloc[b].way != c.way))) begin
        fail($sformatf("bank %0d MSHR allocation of %h disagrees", b, c.line));
      end
    end
    if (is_write && (c.outcome != OUT_MISS)) begin
      if (!(wbb_alloc_valid[b] && wbb_alloc[b].around && (wbb_alloc[b].line == c.line)
            && dop_valid[b] && (dop[b].act == DACT_AROUND))) begin
        fail($sformatf("bank %0d write-around of %h missing", b, c.line));
      end
    end
    // An atomic without a way is written around from its fill
    if (is_atomic && (c.outcome != OUT_MISS)) begin
      n_atomic_around++;
      if (!(wbb_alloc_valid[b] && wbb_alloc[b].around && (wbb_alloc[b].line == c.line)
            && mshr_alloc_valid[b] && !mshr_alloc[b].alloc
            && (mshr_alloc[b].wbb == wbb_alloc[b].idx)) || dop_valid[b]) begin
        fail($sformatf("bank %0d atomic write-around of %h disagrees", b, c.line));
      end
    end
  endtask

  // Advance the models by one cycle of DUT outputs
  task automatic update();
    logic aw_sent;
    // Appends of this cycle come first, so an MSHR that would free now stays
    for (int b = 0; b < 2; b++) begin
      if (append_valid[b]) begin
        hs_req_t t;
        int unsigned m;
        m           = append[b].mshr;
        t           = '0;
        t.op        = append[b].target.op;
        t.offset    = append[b].target.offset;
        t.beats     = append[b].target.beats;
        t.rdb_row   = append[b].target.rdb_row;
        t.wslot     = append[b].target.wslot;
        t.full_line = append[b].target.full_line;
        t.pc        = append[b].target.pc;
        t.part      = append[b].target.part;
        t.atomic    = append[b].target.atomic;
        m_list[m].push_back(t);
      end
      prev_append[b]   = append_valid[b];
      prev_append_m[b] = append[b].mshr;
    end

    // Reservations and allocations
    for (int b = 0; b < 2; b++) begin
      if (mshr_take[b]) begin
        if (!m_offer_valid[b]) begin
          fail($sformatf("bank %0d took an MSHR that was not offered", b));
        end
        m_rsv[m_offer[b]] = 1'b1;
      end
      if (mshr_unrsv_valid[b]) begin
        if (!m_rsv[mshr_unrsv[b]]) begin
          fail($sformatf("bank %0d returned MSHR %0d it did not hold", b, mshr_unrsv[b]));
        end
        m_rsv[mshr_unrsv[b]] = 1'b0;
      end
      // A re-arm that allocates nothing is known by its commit record
      if (commit_valid[b] && commit[b].merged && !commit[b].from_fill
          && (m_state[commit[b].mshr] == M_WAIT) && (m_phase[commit[b].mshr] == PH_REARM)
          && !mshr_alloc_valid[b]) begin
        m_alloc[commit[b].mshr] = 1'b0;
        m_state[commit[b].mshr] = M_SEND;
        m_phase[commit[b].mshr] = PH_REARM;
        m_left[commit[b].mshr]  = 0;
        mshr_go_on(commit[b].mshr);
      end
      if (mshr_alloc_valid[b] && mshr_alloc[b].rearm) begin
        int unsigned m;
        hs_req_t     p;
        m = mshr_alloc[b].idx;
        p = mshr_alloc[b].primary;
        if (m_state[m] != M_WAIT) begin
          fail($sformatf("bank %0d re-armed MSHR %0d that was not waiting", b, m));
        end
        m_alloc[m] = 1'b0;
        m_state[m] = M_SEND;
        m_phase[m] = PH_REARM;
        m_left[m]  = 0;
        if (commit[b].resp != RESP_OKAY) begin
          mshr_go_on(m);
        end else if ((p.op != OP_WRITE) || (mshr_alloc[b].alloc && !p.full_line)) begin
          m_state[m]   = M_FETCH;
          m_alloc[m]   = mshr_alloc[b].alloc;
          m_way[m]     = mshr_alloc[b].way;
          m_primary[m] = p;
          m_fwd[m]     = mshr_alloc[b].fwd;
          m_fwd_idx[m] = mshr_alloc[b].fwd_idx;
          m_timer[m]   = $urandom_range(4, 60);
        end else if (mshr_alloc[b].alloc) begin
          m_alloc[m] = 1'b1;
          m_way[m]   = mshr_alloc[b].way;
          m_phase[m] = PH_WAY;
          mshr_go_on(m);
        end else begin
          mshr_go_on(m);
        end
      end else if (mshr_alloc_valid[b]) begin
        int unsigned m;
        m = mshr_alloc[b].idx;
        if (!m_rsv[m] || (m_state[m] != M_FREE)) begin
          fail($sformatf("bank %0d allocated MSHR %0d it did not hold", b, m));
        end
        m_list[m].delete();
        m_limit[m]   = $urandom_range(2, MSHR_TARGETS);
        m_rsv[m]     = 1'b0;
        m_state[m]   = M_FETCH;
        m_line[m]    = mshr_alloc[b].line;
        m_alloc[m]   = mshr_alloc[b].alloc;
        m_way[m]     = mshr_alloc[b].way;
        m_primary[m] = mshr_alloc[b].primary;
        m_fwd[m]     = mshr_alloc[b].fwd;
        m_fwd_idx[m] = mshr_alloc[b].fwd_idx;
        m_timer[m]   = $urandom_range(4, 60);
      end
      if (wbb_take[b]) begin
        if (!w_offer_valid[b]) begin
          fail($sformatf("bank %0d took a WBB entry that was not offered", b));
        end
        w_rsv[w_offer[b]] = 1'b1;
      end
      if (wbb_unrsv_valid[b]) begin
        if (!w_rsv[wbb_unrsv[b]]) begin
          fail($sformatf("bank %0d returned WBB %0d it did not hold", b, wbb_unrsv[b]));
        end
        w_rsv[wbb_unrsv[b]] = 1'b0;
      end
      if (wbb_alloc_valid[b]) begin
        int unsigned e;
        e = wbb_alloc[b].idx;
        if (!w_rsv[e] || w_valid[e]) begin
          fail($sformatf("bank %0d allocated WBB %0d it did not hold", b, e));
        end
        w_rsv[e]    = 1'b0;
        w_valid[e]  = 1'b1;
        w_line[e]   = wbb_alloc[b].line;
        w_around[e] = wbb_alloc[b].around;
        w_seq[e]    = ++wbb_seq;
        w_sent[e]   = 1'b0;
        w_timer[e]  = $urandom_range(2, 12);
      end
      if (wbb_pin_valid[b]) begin
        w_pins[wbb_pin[b]]++;
      end
      if (wbb_unpin_valid[b]) begin
        if (w_pins[wbb_unpin[b]] == 0) begin
          fail($sformatf("bank %0d unpinned WBB %0d that was not pinned", b, wbb_unpin[b]));
        end else begin
          w_pins[wbb_unpin[b]]--;
        end
      end
      if (dop_valid[b]) begin
        int unsigned k;
        k = dop[b].set[1:0];
        if (dop[b].set[0] != 1'(b)) begin
          fail($sformatf("bank %0d sent a data operation to data bank %0d", b, k));
        end
        dq_count[k]++;
        if (dq_count[k] > DATA_QUEUE_DEPTH) begin
          fail($sformatf("data bank %0d queue overflow", k));
        end
      end
      if (commit_valid[b] && (commit[b].op == OP_FILL_INVAL)) begin
        int unsigned m;
        m = commit[b].mshr;
        if ((m_state[m] != M_WAIT) || (m_phase[m] != PH_ERROR)) begin
          fail($sformatf("invalidate committed for MSHR %0d not waiting for it", m));
        end
        m_alloc[m] = 1'b0;
        m_state[m] = M_SEND;
        m_phase[m] = PH_REARM;
        mshr_go_on(m);
      end
    end

    // Replay handshake. A re-arm and an invalidate wait for their commit, and
    // anything else lets the MSHR go on or free.
    if (replay_valid && replay_ready) begin
      int unsigned m;
      hs_req_t     r;
      m = replay_q.pop_front();
      r = m_next[m];
      if (m_primary_due[m]) begin
        m_primary_due[m] = 1'b0;
      end else if (r.op == OP_FILL_INVAL) begin
        m_inval_due[m] = 1'b0;
        m_state[m]     = M_WAIT;
      end else begin
        void'(m_list[m].pop_front());
        if (r.from_fill) begin
          m_left[m]--;
        end
        if (r.rearm) begin
          m_state[m] = M_WAIT;
          m_phase[m] = PH_REARM;
        end
      end
      if (m_state[m] == M_SEND) begin
        mshr_go_on(m);
      end
    end

    // Fills
    for (int m = 0; m < NUM_MSHRS; m++) begin
      if (m_state[m] == M_FETCH) begin
        if (m_timer[m] > 0) begin
          m_timer[m]--;
        end else begin
          if (m_fwd[m]) begin
            if (w_pins[m_fwd_idx[m]] == 0) begin
              fail($sformatf("forward of MSHR %0d from WBB %0d that was not pinned", m, m_fwd_idx[m]
                   ));
            end else begin
              w_pins[m_fwd_idx[m]]--;
            end
          end
          // The targets held now are the fill's
          m_state[m]       = M_SEND;
          m_left[m]        = m_list[m].size();
          m_primary_due[m] = 1'b0;
          m_inval_due[m]   = 1'b0;
          if ($urandom_range(0, 19) == 0) begin
            m_phase[m]     = PH_ERROR;
            m_inval_due[m] = m_alloc[m];
          end else if (m_alloc[m]) begin
            m_phase[m]       = PH_WAY;
            m_primary_due[m] = m_primary[m].op != OP_READ;
          end else if (m_primary[m].op == OP_ATOMIC) begin
            m_phase[m] = PH_REARM;
          end else begin
            m_phase[m] = PH_SERVE;
          end
          mshr_go_on(m);
        end
      end
    end

    // Writebacks: an entry sends its write when no older write of its line
    // remains, moves it to the OWT and frees two cycles later unless pinned.
    // One write is sent a cycle. The AW is announced to the DUT in the cycle
    // after it is chosen, and its OWT entry is valid from the cycle after that.
    if (aw_pend) begin
      o_valid[aw_pend_owt] = 1'b1;
      o_line[aw_pend_owt]  = w_line[aw_pend_wbb];
      o_timer[aw_pend_owt] = $urandom_range(3, 40);
      aw_pend              = 1'b0;
    end
    aw_sent = 1'b0;
    for (int e = 0; e < NUM_WBB; e++) begin
      if (w_valid[e] && !w_sent[e]) begin
        if (w_timer[e] > 0) begin
          w_timer[e]--;
        end else begin
          logic blocked;
          int   free_owt;
          blocked = 1'b0;
          for (int f = 0; f < NUM_WBB; f++) begin
            if (w_valid[f] && (w_line[f] == w_line[e]) && (w_seq[f] < w_seq[e])) begin
              blocked = 1'b1;
            end
          end
          free_owt = -1;
          for (int o = NUM_OWT - 1; o >= 0; o--) begin
            if (o_valid[o] && (o_line[o] == w_line[e])) begin
              blocked = 1'b1;
            end
            if (!o_valid[o]) begin
              free_owt = o;
            end
          end
          if (!blocked && (free_owt >= 0) && !aw_sent) begin
            aw_sent     = 1'b1;
            aw_pend     = 1'b1;
            aw_pend_wbb = e;
            aw_pend_owt = free_owt;
            w_sent[e]   = 1'b1;
            w_timer[e]  = 2;
          end
        end
      end else if (w_valid[e] && w_sent[e]) begin
        if (w_timer[e] > 0) begin
          w_timer[e]--;
        end else if (w_pins[e] == 0) begin
          w_valid[e] = 1'b0;
        end
      end
    end
    for (int o = 0; o < NUM_OWT; o++) begin
      if (o_valid[o]) begin
        if (o_timer[o] > 0) begin
          o_timer[o]--;
        end else begin
          o_valid[o] = 1'b0;
        end
      end
    end

    // Data queue pops for the next cycle
    for (int k = 0; k < NUM_DATA_BANKS; k++) begin
      if (dq_pop_next[k]) begin
        dq_count[k]--;
      end
      dq_pop_next[k] = (dq_count[k] > 0) && ($urandom_range(0, 2) != 0);
    end

    // Offers for the next cycle
    for (int b = 0; b < 2; b++) begin
      m_offer_valid[b] = 1'b0;
      w_offer_valid[b] = 1'b0;
    end
    for (int b = 0; b < 2; b++) begin
      if ($urandom_range(0, 9) != 0) begin
        for (int m = NUM_MSHRS - 1; m >= 0; m--) begin
          if ((m_state[m] == M_FREE) && !m_rsv[m]
              && !((b == 1) && m_offer_valid[0] && (m_offer[0] == hs_mshr_idx_t'(m)))) begin
            m_offer_valid[b] = 1'b1;
            m_offer[b]       = hs_mshr_idx_t'(m);
          end
        end
      end
      if ($urandom_range(0, 9) != 0) begin
        for (int e = NUM_WBB - 1; e >= 0; e--) begin
          if (!w_valid[e] && !w_rsv[e]
              && !((b == 1) && w_offer_valid[0] && (w_offer[0] == hs_wbb_idx_t'(e)))) begin
            w_offer_valid[b] = 1'b1;
            w_offer[b]       = hs_wbb_idx_t'(e);
          end
        end
      end
    end

    // Requesters
    for (int b = 0; b < 2; b++) begin
      if (req_valid[b] && req_ready[b]) begin
        gen_valid[b] = 1'b0;
      end
      if (!gen_valid[b] && (cycle < RUN_CYCLES) && ($urandom_range(0, 3) != 0)) begin
        gen_valid[b] = 1'b1;
        gen_req[b]   = make_req(b, next_id);
        line_order[gen_req[b].line].push_back(next_id);
        outstanding[next_id] = 1'b1;
        next_id++;
      end
    end
  endtask

  // Error injection into a stored tag row, while the pipeline is drained
  task automatic inject(logic uncorrectable);
    hs_set_t                           set;
    int unsigned                       way;
    int unsigned                       bit0;
    int unsigned                       bit1;
    logic        [NUM_WAYS*CODE_W-1:0] row;
    set = pick_set();
    way = $urandom_range(0, NUM_WAYS - 1);
    if (sh_ue[set][way]) begin
      return;
    end
    bit0 = way * CODE_W + $urandom_range(0, CODE_W - 1);
    bit1 = way * CODE_W + ((bit0 - way * CODE_W + 1 + $urandom_range(0, CODE_W - 3)) % CODE_W);
    if (set[0]) begin
      row = dut.g_bank[1].u_bank.u_tags.u_ram.g_flops.mem_q[set[SET_W-1:1]];
    end else begin
      row = dut.g_bank[0].u_bank.u_tags.u_ram.g_flops.mem_q[set[SET_W-1:1]];
    end
    row[bit0] = !row[bit0];
    if (uncorrectable) begin
      row[bit1] = !row[bit1];
      sh_ue[set][way] = 1'b1;
      n_ue_injected++;
    end else begin
      n_ce_injected++;
    end
    if (set[0]) begin
      dut.g_bank[1].u_bank.u_tags.u_ram.g_flops.mem_q[set[SET_W-1:1]] = row;
    end else begin
      dut.g_bank[0].u_bank.u_tags.u_ram.g_flops.mem_q[set[SET_W-1:1]] = row;
    end
  endtask

  function automatic logic traffic_left();
    logic queued;
    queued = 1'b0;
    for (int k = 0; k < NUM_DATA_BANKS; k++) begin
      queued |= (dq_count[k] != 0) || dq_pop_next[k];
    end
    for (int m = 0; m < NUM_MSHRS; m++) begin
      queued |= m_state[m] != M_FREE;
    end
    return (cycle < RUN_CYCLES) || (outstanding.size() != 0) || (replay_q.size() != 0)
        || (inflight[0].size() != 0) || (inflight[1].size() != 0) || queued;
  endfunction

  // Main loop
  initial begin
    int unsigned drain_cycles;
    int unsigned idle_wait;
    int unsigned settle;
    errors = 0;
    cycle = 0;
    next_id = 1;
    wbb_seq = 0;
    aw_pend = 1'b0;
    aw_pend_wbb = 0;
    aw_pend_owt = 0;
    n_commit = 0;
    n_hit = 0;
    n_miss = 0;
    n_bypass = 0;
    n_noalloc = 0;
    n_replay = 0;
    n_inval = 0;
    n_pin = 0;
    n_ce_injected = 0;
    n_ce_seen = 0;
    n_ue_injected = 0;
    n_ue_seen = 0;
    n_tag_error = 0;
    n_drain = 0;
    n_append = 0;
    n_merged = 0;
    n_served = 0;
    n_fill_failed = 0;
    n_rearm = 0;
    n_full_wait = 0;
    n_atomic = 0;
    n_atomic_around = 0;
    n_passed = 0;
    n_starved = 0;

    for (int m = 0; m < NUM_MSHRS; m++) begin
      m_state[m] = M_FREE;
      m_rsv[m] = 1'b0;
      m_line[m] = '0;
      m_alloc[m] = 1'b0;
      m_way[m] = '0;
      m_primary[m] = '0;
      m_fwd[m] = 1'b0;
      m_fwd_idx[m] = '0;
      m_timer[m] = 0;
      m_list[m].delete();
      m_phase[m] = PH_WAY;
      m_left[m] = 0;
      m_inval_due[m] = 1'b0;
      m_primary_due[m] = 1'b0;
      m_limit[m] = MSHR_TARGETS;
      m_next[m] = '0;
    end
    prev_append[0]   = 1'b0;
    prev_append[1]   = 1'b0;
    prev_append_m[0] = '0;
    prev_append_m[1] = '0;
    for (int e = 0; e < NUM_WBB; e++) begin
      w_valid[e] = 1'b0;
      w_rsv[e] = 1'b0;
      w_line[e] = '0;
      w_around[e] = 1'b0;
      w_seq[e] = 0;
      w_timer[e] = 0;
      w_sent[e] = 1'b0;
      w_pins[e] = 0;
    end
    for (int o = 0; o < NUM_OWT; o++) begin
      o_valid[o] = 1'b0;
      o_line[o]  = '0;
      o_timer[o] = 0;
    end
    for (int k = 0; k < NUM_DATA_BANKS; k++) begin
      dq_count[k]    = 0;
      dq_pop_next[k] = 1'b0;
    end
    for (int s = 0; s < NUM_SETS; s++) begin
      for (int w = 0; w < NUM_WAYS; w++) begin
        sh_valid[s][w] = 1'b0;
        sh_tag[s][w]   = '0;
        sh_dirty[s][w] = 1'b0;
        sh_ue[s][w]    = 1'b0;
      end
    end
    for (int b = 0; b < 2; b++) begin
      gen_valid[b]     = 1'b0;
      gen_req[b]       = '0;
      m_offer_valid[b] = 1'b0;
      m_offer[b]       = '0;
      w_offer_valid[b] = 1'b0;
      w_offer[b]       = '0;
    end
    mshr_valid       = '0;
    mshr_holds       = '0;
    mshr_line        = '0;
    mshr_way         = '0;
    mshr_full        = '1;

    // Configuration: partition 1 uncached, partition 2 in the low half
    cfg              = '0;
    cfg.part_mask    = '0;
    cfg.part_mask[0] = '1;
    cfg.part_mask[2] = hs_way_mask_t'((1 << (NUM_WAYS / 2)) - 1);
    for (int p = 3; p < NUM_PARTS; p++) begin
      cfg.part_mask[p] = '1;
    end
    cfg.policy[0].t_bypass   = hs_yout_t'(T_BYPASS);
    cfg.policy[0].t_revive   = hs_yout_t'(0);
    cfg.policy[0].pi_hit[0]  = hs_yout_t'(20);
    cfg.policy[0].pi_hit[1]  = hs_yout_t'(10);
    cfg.policy[0].pi_hit[2]  = hs_yout_t'(0);
    cfg.policy[0].pi_hit[3]  = hs_yout_t'(-10);
    cfg.policy[0].tau_hit[0] = 5'd3;
    cfg.policy[0].tau_hit[1] = 5'd2;
    cfg.policy[0].tau_hit[2] = 5'd1;
    cfg.policy[0].pi_ins[0]  = hs_yout_t'(15);
    cfg.policy[0].pi_ins[1]  = hs_yout_t'(5);
    cfg.policy[0].pi_ins[2]  = hs_yout_t'(-5);
    cfg.policy[0].tau_ins[0] = 5'd15;
    cfg.policy[0].tau_ins[1] = 5'd20;
    cfg.policy[0].tau_ins[2] = 5'd8;
    owner                    = '0;
    dominant                 = '0;
    owner_init_done          = 1'b0;
    drain_next               = 1'b0;
    rst_n                    = 1'b0;
    drive();

    repeat (5) @(negedge clk);
    rst_n        = 1'b1;

    drain_cycles = 0;
    idle_wait    = 0;
    settle       = 0;
    while (settle < SETTLE_CYCLES) begin
      @(negedge clk);
      cycle++;
      owner_init_done = cycle > 20;
      drive();
      #1;

      check_pass_counts();
      for (int b = 0; b < 2; b++) begin
        if (issue[b]) begin
          check_issue(b);
        end
        if (append_valid[b]) begin
          check_append(b);
        end
        if (issue[b] && append_valid[b]) begin
          fail($sformatf("bank %0d issued and appended in one cycle", b));
        end
        check_passes(b);
        if (req_valid[b] && req_ready[b]) begin
          queued[b].push_back('{id: req[b].pc, line: req[b].line, passes: 0});
        end
      end
      for (int m = 0; m < NUM_MSHRS; m++) begin
        if (mshr_full[m]) begin
          n_full_wait++;
        end
      end
      for (int b = 0; b < 2; b++) begin
        if (commit_valid[b]) begin
          check_commit(b);
        end
      end
      begin
        logic train_expected;
        train_expected = 1'b0;
        for (int b = 0; b < 2; b++) begin
          train_expected |= commit_valid[b] && commit[b].predicted;
        end
        if (train_valid != train_expected) begin
          fail("training request does not match the predicted commits");
        end
      end
      for (int b = 0; b < 2; b++) begin
        if (err_valid[b]) begin
          if (err[b].kind == ERR_TAG_CE) begin
            n_ce_seen++;
          end else if (err[b].kind == ERR_TAG_UE) begin
            n_ue_seen++;
            if (err[b].others[ERR_TAG_CE-1]) begin
              n_ce_seen++;
            end
          end else if (err[b].kind != ERR_STATE) begin
            fail($sformatf("unexpected error kind %0d", err[b].kind));
          end
        end
      end
      if (drain_req && (issue != '0)) begin
        fail("issue during a configuration drain");
      end
      update();

      // Drain now and then, and inject tag errors while drained
      if (init_done && (cycle % DRAIN_EVERY == 0) && (cycle < RUN_CYCLES)) begin
        drain_next   = 1'b1;
        drain_cycles = 0;
      end
      if (drain_req) begin
        drain_cycles++;
        if (drain_idle) begin
          n_drain++;
          inject(n_drain == 3);
          drain_next = 1'b0;
        end else if (drain_cycles > 50) begin
          fail("configuration drain did not finish");
          drain_next = 1'b0;
        end
      end

      // The models keep driving until the data queues are empty and then a
      // few cycles more. A pop left asserted after the run would return
      // credits that were never taken.
      if (traffic_left()) begin
        settle = 0;
      end else begin
        settle++;
      end

      if (cycle > RUN_CYCLES + 20000) begin
        fail($sformatf("%0d requests never committed", outstanding.size()));
        break;
      end
    end

    // Every data-queue credit is back
    for (int k = 0; k < 2; k++) begin
      if ((32'(dut.g_bank[0].u_bank.credit_q[k]) != DATA_QUEUE_DEPTH)
          || (32'(dut.g_bank[1].u_bank.credit_q[k]) != DATA_QUEUE_DEPTH)) begin
        fail($sformatf(
             "data-queue credits %0d and %0d of queue %0d at the end, expected %0d",
             dut.g_bank[0].u_bank.credit_q[k],
             dut.g_bank[1].u_bank.credit_q[k],
             k,
             DATA_QUEUE_DEPTH
             ));
      end
    end

    if (!init_done) begin
      fail("initialisation walk did not finish");
    end
    if ((n_hit == 0) || (n_miss == 0) || (n_bypass == 0) || (n_noalloc == 0) || (n_replay == 0)
        || (n_inval == 0) || (n_pin == 0) || (n_append == 0) || (n_served == 0)
        || (n_rearm == 0) || (n_fill_failed == 0)) begin
      fail("a class of outcome never occurred");
    end
    if ((n_ce_injected != 0) && (n_ce_seen == 0)) begin
      fail("no correctable tag error was reported");
    end
    if ((n_ue_injected != 0) && (n_ue_seen == 0)) begin
      fail("no uncorrectable tag error was reported");
    end

    $display("commits %0d: hit %0d miss %0d bypass %0d noalloc %0d replay %0d inval %0d pin %0d",
             n_commit, n_hit, n_miss, n_bypass, n_noalloc, n_replay, n_inval, n_pin);
    $display("appends %0d, merged commits %0d: served %0d, error completions %0d, re-arms %0d",
             n_append, n_merged, n_served, n_fill_failed, n_rearm);
    $display("MSHR cycles with a full target list %0d, atomics %0d, %0d of them written around",
             n_full_wait, n_atomic, n_atomic_around);
    $display("lookups that passed a line-free request %0d, requests passed %0d times %0d",
             n_passed, PASS_LIMIT, n_starved);
    $display("drains %0d, tag errors injected %0d CE %0d UE, reported %0d CE %0d UE, failed %0d",
             n_drain, n_ce_injected, n_ue_injected, n_ce_seen, n_ue_seen, n_tag_error);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d mismatches", errors);
      $error("tag pipeline unit test failed");
    end
    $finish;
  end

endmodule
