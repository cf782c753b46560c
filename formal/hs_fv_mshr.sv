// Proof harness for hs_mshr_file: one MSHR per line, merged targets, bounds
//
// The tag pipeline is replaced by its contract. It takes only offered indices,
// allocates or returns each one once, and never allocates a line that a live
// MSHR or the other bank's allocation holds. It appends a request only to a
// live MSHR of its own bank that is not full, not to one MSHR in two cycles
// in a row, and never while an operation on the same set is between issue
// and commit. Every replay it takes commits exactly PIPE_STAGES - 1 cycles
// later in the bank of its line. A re-arm's commit may carry its MSHR's
// allocation with rearm set and the replayed request as primary, and must
// when the re-arm is not a write and its response, which is free, is good. Memory, the data array and the replay port answer within
// READY_BOUND cycles of being able to.

module hs_fv_mshr
  import hs_pkg::*;
  import hs_fv_pkg::*;
#(
    parameter int unsigned READY_BOUND  = 1,
    parameter int unsigned ROUND_BOUND  = 48,
    parameter int unsigned FREE_BOUND   = 2 * ROUND_BOUND + 4,
    parameter int unsigned TARGET_BOUND = ROUND_BOUND + 2
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic           [NUM_TAG_BANKS-1:0] take_i,
    input logic           [NUM_TAG_BANKS-1:0] alloc_valid_i,
    input hs_mshr_alloc_t [NUM_TAG_BANKS-1:0] alloc_i,
    input logic           [NUM_TAG_BANKS-1:0] unrsv_valid_i,
    input hs_mshr_idx_t   [NUM_TAG_BANKS-1:0] unrsv_i,
    input logic           [NUM_TAG_BANKS-1:0] append_valid_i,
    input hs_append_t     [NUM_TAG_BANKS-1:0] append_i,
    input logic                               fetch_ready_i,
    input logic                               fill_valid_i,
    input hs_fill_beat_t                      fill_i,
    input logic                               fill_op_ready_i,
    input logic                               replay_ready_i,
    input logic                               rearm_error_i
);

  localparam int unsigned AGE_W = $clog2(FREE_BOUND + 1);
  localparam int unsigned TARGET_AGE_W = $clog2(TARGET_BOUND + 1);
  localparam int unsigned WAIT_W = $clog2(READY_BOUND + 1) + 1;
  localparam int unsigned INVAL_DELAY = PIPE_STAGES - 1;
  localparam int unsigned LEFT_W = $clog2(MSHR_TARGETS + 1) + 1;
  localparam hs_pc_t WATCH_PC = '1;
  localparam int unsigned TAG_SPAN_W = 2;

  logic         [    NUM_MSHRS-1:0] mshr_valid;
  hs_line_t     [    NUM_MSHRS-1:0] mshr_line;
  logic         [    NUM_MSHRS-1:0] mshr_holds_way;
  hs_way_t      [    NUM_MSHRS-1:0] mshr_way;
  logic         [    NUM_MSHRS-1:0] mshr_full;
  logic         [NUM_TAG_BANKS-1:0] rsv_valid;
  hs_mshr_idx_t [NUM_TAG_BANKS-1:0] rsv_idx;
  logic         [NUM_TAG_BANKS-1:0] commit_valid;
  hs_commit_t   [NUM_TAG_BANKS-1:0] commit;
  logic                             fetch_valid;
  hs_fetch_t                        fetch;
  logic                             fill_ready;
  logic                             fill_op_valid;
  hs_fill_op_t                      fill_op;
  logic                             replay_valid;
  hs_req_t                          replay;
  logic                             bresp_valid;
  hs_bresp_t                        bresp;
  logic                             err_valid;
  hs_err_evt_t                      err;

  hs_mshr_file u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .mshr_valid_o    (mshr_valid),
      .mshr_line_o     (mshr_line),
      .mshr_holds_way_o(mshr_holds_way),
      .mshr_way_o      (mshr_way),
      .rsv_valid_o     (rsv_valid),
      .rsv_idx_o       (rsv_idx),
      .take_i          (take_i),
      .alloc_valid_i   (alloc_valid_i),
      .alloc_i         (alloc_i),
      .unrsv_valid_i   (unrsv_valid_i),
      .unrsv_i         (unrsv_i),
      .append_valid_i  (append_valid_i),
      .append_i        (append_i),
      .mshr_full_o     (mshr_full),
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
      .replay_ready_i  (replay_ready_i),
      .replay_wait_i   (1'b0),
      .owt_valid_i     ('0),
      .owt_line_i      ('0),
      .bresp_valid_o   (bresp_valid),
      .bresp_o         (bresp),
      .err_valid_o     (err_valid),
      .err_o           (err)
  );

  // Reset in the first cycle
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // Tag pipeline model. It keeps only the replay fields that the file reads
  // back, so that the data fields stay out of the proof.
  typedef struct packed {
    hs_op_e          op;
    hs_set_t         set;
    hs_mshr_idx_t    mshr;
    logic            merged;
    logic            rearm;
    logic            from_fill;
    logic            fill_error;
    logic            full_line;
    hs_beat_mask_t   beats;
    hs_pc_t          pc;
    hs_atomic_kind_e atomic_kind;
  } pipe_op_t;

  logic     [  NUM_MSHRS-1:0] taken_q;
  logic     [INVAL_DELAY-1:0] pipe_q;
  pipe_op_t [INVAL_DELAY-1:0] pipe_req_q;
  pipe_op_t                   replay_op;
  logic                       replay_take;
  logic                       pipe_out;
  pipe_op_t                   pipe_out_req;
  logic                       pipe_out_bank;
  logic                       rearm_due;

  always_comb begin
    replay_op             = '0;
    replay_op.op          = replay.op;
    replay_op.set         = replay.line[SET_W-1:0];
    replay_op.mshr        = replay.mshr;
    replay_op.merged      = replay.merged;
    replay_op.rearm       = replay.rearm;
    replay_op.from_fill   = replay.from_fill;
    replay_op.fill_error  = replay.fill_error;
    replay_op.full_line   = replay.full_line;
    replay_op.beats       = replay.beats;
    replay_op.pc          = replay.pc;
    replay_op.atomic_kind = replay.atomic.kind;
  end

  assign replay_take   = replay_valid && replay_ready_i;
  assign pipe_out      = pipe_q[INVAL_DELAY-1];
  assign pipe_out_req  = pipe_req_q[INVAL_DELAY-1];
  assign pipe_out_bank = pipe_out_req.set[0];
  assign rearm_due     = pipe_out && pipe_out_req.rearm;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q    <= '0;
      pipe_q     <= '0;
      pipe_req_q <= '0;
    end else begin
      for (int unsigned b = 0; b < NUM_TAG_BANKS; b++) begin
        if (take_i[b]) begin
          taken_q[rsv_idx[b]] <= 1'b1;
        end
        if (unrsv_valid_i[b]) begin
          taken_q[unrsv_i[b]] <= 1'b0;
        end
        if (alloc_valid_i[b] && !alloc_i[b].rearm) begin
          taken_q[alloc_i[b].idx] <= 1'b0;
        end
      end
      pipe_q     <= {pipe_q[INVAL_DELAY-2:0], replay_take};
      pipe_req_q <= {pipe_req_q[INVAL_DELAY-2:0], replay_op};
    end
  end

  // Each replay commits in the bank of its line
  always_comb begin
    commit       = '0;
    commit_valid = '0;
    for (int unsigned b = 0; b < NUM_TAG_BANKS; b++) begin
      commit_valid[b]     = pipe_out && (pipe_out_bank == 1'(b));
      commit[b].op        = pipe_out_req.op;
      commit[b].replay    = 1'b1;
      commit[b].line      = mshr_line[pipe_out_req.mshr];
      commit[b].set       = pipe_out_req.set;
      commit[b].pc        = pipe_out_req.pc;
      commit[b].mshr      = pipe_out_req.mshr;
      commit[b].merged    = pipe_out_req.merged;
      commit[b].from_fill = pipe_out_req.from_fill;
      commit[b].resp      = pipe_out_req.fill_error ? RESP_SLVERR : RESP_OKAY;
      if (pipe_out_req.rearm) begin
        commit[b].outcome = alloc_i[b].alloc ? OUT_MISS : OUT_NOALLOC;
        commit[b].way     = alloc_i[b].way;
        commit[b].resp    = rearm_error_i ? RESP_SLVERR : RESP_OKAY;
      end else if (pipe_out_req.from_fill) begin
        commit[b].outcome = pipe_out_req.fill_error ? OUT_NOALLOC : OUT_BYPASS;
      end else if (pipe_out_req.op != OP_FILL_INVAL) begin
        commit[b].outcome = OUT_HIT;
        commit[b].way     = mshr_way[pipe_out_req.mshr];
      end
    end
  end

  // Same-set hold: an append waits while an operation on its set is between
  // issue and commit, and a replay takes its bank's issue slot
  logic [NUM_TAG_BANKS-1:0] append_held;

  always_comb begin
    for (int unsigned b = 0; b < NUM_TAG_BANKS; b++) begin
      append_held[b] = replay_take && (replay.line[0] == 1'(b));
      for (int unsigned k = 0; k < INVAL_DELAY; k++) begin
        append_held[b] |= pipe_q[k]
            && (pipe_req_q[k].set == mshr_line[append_i[b].mshr][SET_W-1:0]);
      end
    end
  end

  // Memory model: beats owed to each fetched MSHR, and how long the oldest
  // has waited while the file could take it
  logic [NUM_MSHRS-1:0]             fetched_q;
  logic [NUM_MSHRS-1:0][  BEAT_W:0] beats_q;
  logic [NUM_MSHRS-1:0][WAIT_W-1:0] fill_age_q;
  logic [   WAIT_W-1:0]             fetch_stall_q;
  logic [   WAIT_W-1:0]             op_stall_q;
  logic [   WAIT_W-1:0]             replay_stall_q;
  logic                             fill_take;
  logic                             fetch_take;

  assign fill_take  = fill_valid_i && fill_ready;
  assign fetch_take = fetch_valid && fetch_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetched_q      <= '0;
      beats_q        <= '0;
      fill_age_q     <= '0;
      fetch_stall_q  <= '0;
      op_stall_q     <= '0;
      replay_stall_q <= '0;
    end else begin
      for (int unsigned m = 0; m < NUM_MSHRS; m++) begin
        if (fill_take && (fill_i.mshr == MSHR_IDX_W'(m))) begin
          fill_age_q[m] <= '0;
        end else if (fetched_q[m] && fill_ready) begin
          fill_age_q[m] <= fill_age_q[m] + 1'b1;
        end
      end
      if (fetch_take) begin
        fetched_q[fetch.mshr]  <= 1'b1;
        beats_q[fetch.mshr]    <= '0;
        fill_age_q[fetch.mshr] <= '0;
      end
      if (fill_take) begin
        beats_q[fill_i.mshr] <= beats_q[fill_i.mshr] + 1'b1;
        if (fill_i.beat == BEAT_W'(BEATS_PER_LINE - 1)) begin
          fetched_q[fill_i.mshr] <= 1'b0;
        end
      end
      fetch_stall_q  <= (fetch_valid && !fetch_ready_i) ? fetch_stall_q + 1'b1 : '0;
      op_stall_q     <= (fill_op_valid && !fill_op_ready_i) ? op_stall_q + 1'b1 : '0;
      replay_stall_q <= (replay_valid && !replay_ready_i) ? replay_stall_q + 1'b1 : '0;
    end
  end

  // Environment
  logic                 fill_wait_q;
  hs_fill_beat_t        fill_q;
  logic [NUM_MSHRS-1:0] appended_q;
  logic                 watch_q;

  always_ff @(posedge clk_i) begin
    fill_wait_q <= rst_ni && fill_valid_i && !fill_ready;
    fill_q      <= fill_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      appended_q <= '0;
    end else begin
      appended_q <= '0;
      for (int unsigned b = 0; b < NUM_TAG_BANKS; b++) begin
        if (append_valid_i[b]) begin
          appended_q[append_i[b].mshr] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end

    for (int unsigned b = 0; b < NUM_TAG_BANKS; b++) begin
      if (take_i[b]) begin
        assume (rsv_valid[b]);
      end
      if (unrsv_valid_i[b]) begin
        assume (taken_q[unrsv_i[b]] && !alloc_valid_i[b]);
      end

      // Re-arm commits
      if (rearm_due && (pipe_out_bank == 1'(b))) begin
        assume (!alloc_valid_i[b] || alloc_i[b].rearm);
        assume (alloc_valid_i[b] || rearm_error_i || (pipe_out_req.op == OP_WRITE));
        assume (!unrsv_valid_i[b]);
      end
      if (rearm_due && (pipe_out_bank == 1'(b)) && alloc_valid_i[b]) begin
        assume (alloc_i[b].idx == pipe_out_req.mshr);
        assume (alloc_i[b].line == mshr_line[pipe_out_req.mshr]);
        assume (alloc_i[b].primary.op == pipe_out_req.op);
        assume (alloc_i[b].primary.line == mshr_line[pipe_out_req.mshr]);
        assume (alloc_i[b].primary.replay && (alloc_i[b].primary.mshr == pipe_out_req.mshr));
        assume (alloc_i[b].primary.merged && alloc_i[b].primary.rearm);
        assume (!alloc_i[b].primary.from_fill && !alloc_i[b].primary.fill_error);
        assume (alloc_i[b].primary.full_line == pipe_out_req.full_line);
        assume (alloc_i[b].primary.beats == pipe_out_req.beats);
        assume (alloc_i[b].primary.pc == pipe_out_req.pc);
        assume (alloc_i[b].primary.atomic.kind == pipe_out_req.atomic_kind);
      end else if (alloc_valid_i[b] && !(rearm_due && (pipe_out_bank == 1'(b)))) begin
        assume (!alloc_i[b].rearm);
        assume (taken_q[alloc_i[b].idx]);
        assume ((alloc_i[b].primary.op == OP_READ) || (alloc_i[b].primary.op == OP_WRITE) ||
                (alloc_i[b].primary.op == OP_ATOMIC));
        assume ((alloc_i[b].primary.op != OP_WRITE) || alloc_i[b].alloc);
        assume (alloc_i[b].primary.pc != WATCH_PC);
        for (int unsigned m = 0; m < NUM_MSHRS; m++) begin
          assume (!(mshr_valid[m] && (mshr_line[m] == alloc_i[b].line)));
        end
      end
      if (alloc_valid_i[b]) begin
        assume (alloc_i[b].line[0] == 1'(b));
        assume (alloc_i[b].line[LINE_W-1:SET_W+TAG_SPAN_W] == '0);
      end

      // Appends
      if (append_valid_i[b]) begin
        assume (mshr_valid[append_i[b].mshr]);
        assume (!mshr_full[append_i[b].mshr] && !appended_q[append_i[b].mshr]);
        assume (mshr_line[append_i[b].mshr][0] == 1'(b));
        assume (!append_held[b]);
        assume ((append_i[b].target.op == OP_READ) || (append_i[b].target.op == OP_WRITE) ||
                (append_i[b].target.op == OP_ATOMIC));
        if (append_i[b].target.pc == WATCH_PC) begin
          assume (!watch_q);
        end
      end
    end
    if (alloc_valid_i[0] && alloc_valid_i[1]) begin
      assume (alloc_i[0].idx != alloc_i[1].idx);
    end
    if (unrsv_valid_i[0] && unrsv_valid_i[1]) begin
      assume (unrsv_i[0] != unrsv_i[1]);
    end
    if (alloc_valid_i[0] && unrsv_valid_i[1]) begin
      assume (alloc_i[0].idx != unrsv_i[1]);
    end
    if (alloc_valid_i[1] && unrsv_valid_i[0]) begin
      assume (alloc_i[1].idx != unrsv_i[0]);
    end
    if (append_valid_i[0] && append_valid_i[1]) begin
      assume ((append_i[0].target.pc != WATCH_PC) || (append_i[1].target.pc != WATCH_PC));
    end

    if (fill_valid_i) begin
      assume (fetched_q[fill_i.mshr]);
      assume (32'(fill_i.beat) == 32'(beats_q[fill_i.mshr]));
    end
    if (fill_wait_q) begin
      assume (fill_valid_i && (fill_i.mshr == fill_q.mshr) && (fill_i.beat == fill_q.beat)
              && (fill_i.resp == fill_q.resp));
    end
    for (int unsigned m = 0; m < NUM_MSHRS; m++) begin
      assume (32'(fill_age_q[m]) <= READY_BOUND);
    end
    assume (32'(fetch_stall_q) < READY_BOUND);
    assume (32'(op_stall_q) < READY_BOUND);
    assume (32'(replay_stall_q) < READY_BOUND);
  end

  // Targets left per MSHR: appended and not yet replayed, and re-arms
  // between their replay and their commit
  logic                            merged_take;
  logic [NUM_MSHRS-1:0][LEFT_W-1:0] left_q;
  logic [NUM_MSHRS-1:0]             rearm_q;

  assign merged_take = replay_take && replay.merged;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_q  <= '0;
      rearm_q <= '0;
    end else begin
      for (int unsigned m = 0; m < NUM_MSHRS; m++) begin
        left_q[m] <= left_q[m]
            + LEFT_W'(append_valid_i[0] && (append_i[0].mshr == MSHR_IDX_W'(m)))
            + LEFT_W'(append_valid_i[1] && (append_i[1].mshr == MSHR_IDX_W'(m)))
            - LEFT_W'(merged_take && (replay.mshr == MSHR_IDX_W'(m)));
        if (rearm_due && (pipe_out_req.mshr == MSHR_IDX_W'(m))) begin
          rearm_q[m] <= 1'b0;
        end
        if (replay_take && replay.rearm && (replay.mshr == MSHR_IDX_W'(m))) begin
          rearm_q[m] <= 1'b1;
        end
      end
    end
  end

  // Fetches owed: one for every new MSHR, and one for a re-arm that
  // allocates a way for a read, an atomic or a partial write, or that
  // allocates nothing for a read or an atomic
  logic [NUM_MSHRS-1:0] owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      if (fetch_take) begin
        owed_q[fetch.mshr] <= 1'b0;
      end
      if (rearm_due) begin
        owed_q[pipe_out_req.mshr] <= 1'b0;
      end
      for (int unsigned b = 0; b < NUM_TAG_BANKS; b++) begin
        if (alloc_valid_i[b] && !alloc_i[b].rearm) begin
          owed_q[alloc_i[b].idx] <= 1'b1;
        end
        if (alloc_valid_i[b] && alloc_i[b].rearm) begin
          owed_q[alloc_i[b].idx] <= !rearm_error_i && ((alloc_i[b].primary.op != OP_WRITE)
              || (alloc_i[b].alloc && !alloc_i[b].primary.full_line));
        end
      end
    end
  end

  // The followed target. The solver may give one appended target the PC
  // WATCH_PC, which no other target or primary carries, and the harness then
  // counts the merged replays of that PC.
  hs_mshr_idx_t                    watch_mshr_q;
  logic                            watch_done_q;
  logic         [TARGET_AGE_W-1:0] watch_age_q;
  logic                            watch_take;

  assign watch_take = merged_take && (replay.pc == WATCH_PC);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_q      <= 1'b0;
      watch_mshr_q <= '0;
      watch_done_q <= 1'b0;
      watch_age_q  <= '0;
    end else begin
      for (int unsigned b = 0; b < NUM_TAG_BANKS; b++) begin
        if (append_valid_i[b] && (append_i[b].target.pc == WATCH_PC)) begin
          watch_q      <= 1'b1;
          watch_mshr_q <= append_i[b].mshr;
        end
      end
      if (watch_take) begin
        watch_done_q <= 1'b1;
      end
      if (watch_q && !watch_done_q && (watch_age_q != '1)) begin
        watch_age_q <= watch_age_q + 1'b1;
      end
    end
  end

  // Age of every live MSHR since its allocation or its last append
  logic [NUM_MSHRS-1:0][AGE_W-1:0] age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
    end else begin
      for (int unsigned m = 0; m < NUM_MSHRS; m++) begin
        if (!mshr_valid[m]) begin
          age_q[m] <= '0;
        end else if ((append_valid_i[0] && (append_i[0].mshr == MSHR_IDX_W'(m))) ||
                     (append_valid_i[1] && (append_i[1].mshr == MSHR_IDX_W'(m)))) begin
          age_q[m] <= '0;
        end else if (age_q[m] != '1) begin
          age_q[m] <= age_q[m] + 1'b1;
        end
      end
    end
  end

  // No two MSHRs hold one line
  mshr_line_unique :
  assert property (@(posedge clk_i) !rst_ni || !mshr_line_shared(mshr_valid, mshr_line));

  // Bounds with READY_BOUND = 1, NUM_MSHRS = 4 and MSHR_TARGETS = 2
  //
  // With READY_BOUND = 1 every fetch, fill operation and replay is taken as
  // soon as it is offered, and an owed fill beat comes within 2 cycles in which
  // the file can take a beat. One round, from the pick of a re-arm to the pick
  // of the next target of the same MSHR, takes at most ROUND_BOUND cycles:
  //   stage and replay register                      2
  //   pipeline to the re-arm's commit                PIPE_STAGES - 1 = 4
  //   fetch registered, 3 other fetches, taken       5
  //   two fill beats                                 2 * 2 + 6 * 4 = 28
  //   fill queue and entry update                    2
  //   3 other MSHRs picked first                     3
  //   spare for a walk holding the RAM port          4
  // The beats term lets one fill of each other MSHR (2 beats) pass each of our
  // beats, each holding the port for 4 cycles while it serves a read. That
  // gives ROUND_BOUND = 48. A target appended just after its MSHR picked a
  // re-arm waits for that round and then for its own stage and replay
  // register, so TARGET_BOUND = ROUND_BOUND + 2. The list holds one appended
  // target, and after it is appended the MSHR ends at most two rounds later
  // (the round in progress, and the target's own round when it re-arms), so
  // FREE_BOUND = 2 * ROUND_BOUND + 4.

  // The merged-target properties are not inductive on their own, so they are
  // checked with the bounds rather than in the induction run.
`ifdef HS_FV_BOUND
  // A merged replay belongs to a target appended to its MSHR
  mshr_replay_appended :
  assert property (@(posedge clk_i) !rst_ni || !merged_take || (left_q[replay.mshr] != '0));

  // The followed target replays once, from its own MSHR
  mshr_target_once :
  assert property (@(posedge clk_i) !rst_ni || !watch_take
                   || (watch_q && !watch_done_q && (replay.mshr == watch_mshr_q)));

  // Every fetch is owed
  mshr_fetch_owed :
  assert property (@(posedge clk_i) !rst_ni || !fetch_take || owed_q[fetch.mshr]);

  for (genvar m = 0; m < NUM_MSHRS; m++) begin : g_mshr
    // An MSHR frees only with no target left
    mshr_free_empty :
    assert property (@(posedge clk_i) !rst_ni || mshr_valid[m]
                     || ((left_q[m] == '0) && !rearm_q[m]));

    // Every MSHR frees within FREE_BOUND cycles of its allocation or last append
    mshr_free_bound :
    assert property (@(posedge clk_i) !rst_ni || (32'(age_q[m]) < FREE_BOUND));
  end

  // The followed target replays within TARGET_BOUND cycles of its append
  mshr_target_bound :
  assert property (@(posedge clk_i) !rst_ni || !watch_q || watch_done_q
                   || (32'(watch_age_q) < TARGET_BOUND));
`endif

  // Reachability
  all_busy_reached :
  cover property (@(posedge clk_i) rst_ni && (mshr_valid == '1));
  write_replay_reached :
  cover property (@(posedge clk_i) rst_ni && replay_take && (replay.op == OP_WRITE) &&
                  !replay.merged);
  inval_reached :
  cover property (@(posedge clk_i) rst_ni && pipe_out && (pipe_out_req.op == OP_FILL_INVAL));
  full_reached :
  cover property (@(posedge clk_i) rst_ni && (mshr_full != '0));
  merged_replay_reached :
  cover property (@(posedge clk_i) rst_ni && merged_take && !replay.rearm && !replay.from_fill);
  served_read_reached :
  cover property (@(posedge clk_i) rst_ni && merged_take && replay.from_fill &&
                  !replay.fill_error);
  error_completion_reached :
  cover property (@(posedge clk_i) rst_ni && merged_take && replay.fill_error);
  rearm_reached :
  cover property (@(posedge clk_i) rst_ni && rearm_due);
  watch_done_reached :
  cover property (@(posedge clk_i) rst_ni && watch_take);

endmodule
