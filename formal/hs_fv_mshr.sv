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
// when the re-arm is not a write and its response, which is free, is good.
// Memory returns each owed beat within READY_BOUND + 1 cycles in which the
// file can take one, and the fetch and fill-operation handshakes stay low
// for at most HANDSHAKE_WAIT cycles in a row. A replay may wait in the
// replay register for up to REPLAY_WAIT cycles, the specification's W_R, or
// for any number of cycles with HS_FV_FREE_HOLD, except that a replay held
// by a write of its line gives way. Every write of a line retires within
// WRITE_BOUND cycles.

module hs_fv_mshr
  import hs_pkg::*;
  import hs_mshr_pkg::*;
  import hs_fv_pkg::*;
#(
    parameter int unsigned READY_BOUND = 1,
    parameter int unsigned HANDSHAKE_WAIT = 1,
    parameter int unsigned WRITE_BOUND = 80,
    parameter int unsigned DATA_BOUND = 118,
    parameter int unsigned CREDIT_WAIT = (PIPE_STAGES - 1) + DATA_BOUND,
    parameter int unsigned WBB_WAIT = (PIPE_STAGES - 1) + WRITE_BOUND + 2,
    parameter int unsigned REPLAY_WAIT = (PIPE_STAGES - 1) + CREDIT_WAIT + WBB_WAIT + 3 * 3,
    parameter int unsigned PORT_WAIT = (NUM_MSHRS + 6) * REPLAY_WAIT,
    parameter int unsigned ROUND_BOUND = 43 + (NUM_MSHRS + 1) * (HANDSHAKE_WAIT + 1) + PORT_WAIT,
    parameter int unsigned GIVE_WAY_BOUND = 2 * (WRITE_BOUND + 2 + 2 + NUM_MSHRS - 1 + PORT_WAIT),
    parameter int unsigned FREE_BOUND = 2 * (ROUND_BOUND + GIVE_WAY_BOUND) + 4,
    parameter int unsigned TARGET_BOUND = ROUND_BOUND + GIVE_WAY_BOUND + 2 + PORT_WAIT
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
    input logic                               replay_wait_i,
    input logic           [      NUM_OWT-1:0] owt_valid_i,
    input hs_line_t       [      NUM_OWT-1:0] owt_line_i,
    input logic                               rearm_error_i,
    input hs_mshr_idx_t                       track_i
);

  localparam int unsigned AGE_W = $clog2(FREE_BOUND + 1);
  localparam int unsigned TARGET_AGE_W = $clog2(TARGET_BOUND + 1);
  localparam int unsigned WAIT_W = $clog2(READY_BOUND + HANDSHAKE_WAIT + 1) + 1;
  localparam int unsigned HOLD_W = $clog2(REPLAY_WAIT + 1) + 1;
  localparam int unsigned WRITE_AGE_W = $clog2(WRITE_BOUND + 1);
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
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .mshr_valid_o     (mshr_valid),
      .mshr_line_o      (mshr_line),
      .mshr_holds_way_o (mshr_holds_way),
      .mshr_way_o       (mshr_way),
      .rsv_valid_o      (rsv_valid),
      .rsv_idx_o        (rsv_idx),
      .take_i           (take_i),
      .alloc_valid_i    (alloc_valid_i),
      .alloc_i          (alloc_i),
      .unrsv_valid_i    (unrsv_valid_i),
      .unrsv_i          (unrsv_i),
      .append_valid_i   (append_valid_i),
      .append_i         (append_i),
      .mshr_full_o      (mshr_full),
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
      .replay_ready_i   (replay_ready_i),
      .replay_wait_i    (replay_wait_i),
      .owt_valid_i      (owt_valid_i),
      .owt_line_i       (owt_line_i),
      .wbb_valid_i      ('0),
      .wbb_line_i       ('0),
      .wbb_alloc_valid_i('0),
      .wbb_alloc_i      ('0),
      .owt_alloc_valid_i(1'b0),
      .owt_alloc_wbb_i  ('0),
      .owt_alloc_idx_i  ('0),
      .replay_wbb_o     (),
      .replay_owt_o     (),
      .bresp_valid_o    (bresp_valid),
      .bresp_o          (bresp),
      .err_valid_o      (err_valid),
      .err_o            (err)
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
  logic [   HOLD_W-1:0]             replay_stall_q;
  logic                             fill_take;
  logic                             fetch_take;
  logic                             port_held;
  logic                             port_end;

  assign fill_take  = fill_valid_i && fill_ready;
  assign fetch_take = fetch_valid && fetch_ready_i;
  assign port_held  = replay_valid && !replay_ready_i && !replay_wait_i;
  assign port_end   = replay_valid && (replay_ready_i || replay_wait_i);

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
      fetch_stall_q <= (fetch_valid && !fetch_ready_i) ? fetch_stall_q + 1'b1 : '0;
      op_stall_q <= (fill_op_valid && !fill_op_ready_i) ? op_stall_q + 1'b1 : '0;
      replay_stall_q <= port_held ? replay_stall_q + 1'b1 : '0;
    end
  end

  // Writes of a line outstanding, from the commit that starts one to the
  // retirement of its OWT entry. The file sees only the fall of the valid
  // bit, so one interval stands for the write-around WBB entry and the OWT
  // entry after it.
  logic     [NUM_OWT-1:0]                  owt_valid_q;
  hs_line_t [NUM_OWT-1:0]                  owt_line_q;
  logic     [NUM_OWT-1:0][WRITE_AGE_W-1:0] owt_age_q;
  logic     [NUM_OWT-1:0]                  owt_start;
  logic     [NUM_OWT-1:0]                  owt_fall;
  logic                                    replay_held;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owt_valid_q <= '0;
      owt_line_q  <= '0;
      owt_age_q   <= '0;
    end else begin
      owt_valid_q <= owt_valid_i;
      owt_line_q  <= owt_line_i;
      for (int unsigned o = 0; o < NUM_OWT; o++) begin
        owt_age_q[o] <= owt_valid_i[o] ? owt_age_q[o] + 1'b1 : '0;
      end
    end
  end

  always_comb begin
    replay_held = 1'b0;
    for (int unsigned o = 0; o < NUM_OWT; o++) begin
      owt_start[o] = owt_valid_i[o] && !owt_valid_q[o];
      owt_fall[o]  = owt_valid_q[o] && !owt_valid_i[o];
      replay_held |= owt_valid_i[o] && (owt_line_i[o] == replay.line);
    end
  end

  // Fields of the target RAM rows that the proof reads: the op and whether
  // the row holds the followed target. A property cannot index a memory, so
  // each row is copied out in an always_comb block first.
  localparam int unsigned ROWS = NUM_MSHRS * MSHR_TARGETS;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned STORED_W = $bits(hs_target_t) - 1;

  logic [NUM_TAG_BANKS-1:0][ROWS-1:0][1:0] row_op;
  logic [NUM_TAG_BANKS-1:0][ROWS-1:0]      row_watch;
  logic [NUM_TAG_BANKS-1:0][     1:0]      read_op;
  logic [NUM_TAG_BANKS-1:0]                read_watch;

  for (genvar b = 0; b < NUM_TAG_BANKS; b++) begin : g_rows
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic [STORED_W-1:0] stored;
      hs_target_t          target;

      // An append reaches the RAM a cycle after its count, from the
      // pending register, which holds the row's contents until then
      always_comb begin
        if (u_dut.u_targets.g_ram[b].pend_valid_q
            && (u_dut.u_targets.g_ram[b].pend_row_q == ROW_W'(r))) begin
          stored = u_dut.u_targets.g_ram[b].pend_target_q;
        end else begin
          stored = u_dut.u_targets.g_ram[b].u_ram.g_flops.mem_q[r];
        end
      end

      assign target          = {1'b0, stored};
      assign row_op[b][r]    = target.op[1:0];
      assign row_watch[b][r] = (target.pc == WATCH_PC);
    end

    assign read_op[b]    = u_dut.target_data[b].op[1:0];
    assign read_watch[b] = (u_dut.target_data[b].pc == WATCH_PC);
  end

  // Environment
  logic                          fill_wait_q;
  hs_fill_beat_t                 fill_q;
  logic          [NUM_MSHRS-1:0] appended_q;
  logic                          watch_q;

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
    assume (32'(fetch_stall_q) <= HANDSHAKE_WAIT);
    assume (32'(op_stall_q) <= HANDSHAKE_WAIT);
    // With HS_FV_FREE_HOLD a replay may be held for any number of cycles
`ifndef HS_FV_FREE_HOLD
    assume (32'(replay_stall_q) <= REPLAY_WAIT);
`endif

    // Outstanding writes. A write of a line with a live MSHR starts only at
    // a re-arm's commit, which may write around. Every write retires within
    // WRITE_BOUND cycles, one B per cycle, and an OWT entry keeps its line
    // in the cycle after its B.
    if (!rst_ni) begin
      assume (owt_valid_i == '0);
    end
    assume ((owt_fall & (owt_fall - 1'b1)) == '0);
    for (int unsigned o = 0; o < NUM_OWT; o++) begin
      if (owt_valid_i[o]) begin
        assume (32'(owt_age_q[o]) < WRITE_BOUND);
        assume (owt_line_i[o][LINE_W-1:SET_W+TAG_SPAN_W] == '0);
      end
      if (owt_valid_q[o]) begin
        assume (owt_line_i[o] == owt_line_q[o]);
      end
      if (owt_start[o] && !(rearm_due && (mshr_line[pipe_out_req.mshr] == owt_line_i[o]))) begin
        for (int unsigned m = 0; m < NUM_MSHRS; m++) begin
          assume (!(mshr_valid[m] && (mshr_line[m] == owt_line_i[o])));
        end
      end
    end

    // Giving way: a replay is reported waiting only while a write of its line
    // is outstanding, and is then not taken
    if (replay_wait_i) begin
      assume (replay_valid && replay_held && !replay_ready_i);
    end
  end

  // Targets left per MSHR: appended and not yet replayed, and re-arms
  // between their replay and their commit
  logic                             merged_take;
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

  // Age of the followed MSHR, which the solver picks at reset and keeps, since
  // its allocation or its last append
  hs_mshr_idx_t             track_q;
  logic         [AGE_W-1:0] age_q;
  logic                     track_append;

  assign track_append = (append_valid_i[0] && (append_i[0].mshr == track_q))
      || (append_valid_i[1] && (append_i[1].mshr == track_q));

  always_ff @(posedge clk_i) begin
    track_q <= track_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
    end else if (!mshr_valid[track_q] || track_append) begin
      age_q <= '0;
    end else if (age_q != '1) begin
      age_q <= age_q + 1'b1;
    end
  end

  always_comb begin
    if (!first_q) begin
      assume (track_i == track_q);
    end
  end

  // No two MSHRs hold one line
  mshr_line_unique :
  assert property (@(posedge clk_i) !rst_ni || !mshr_line_shared(mshr_valid, mshr_line));

  // Bounds with READY_BOUND = 1, HANDSHAKE_WAIT = 1, NUM_MSHRS = 4 and
  // MSHR_TARGETS = 2
  //
  // With READY_BOUND = 1 an owed fill beat comes within 2 cycles in which the
  // file can take a beat, and with HANDSHAKE_WAIT = 1 a fetch or a fill
  // operation waits at most one cycle to be taken. A replay may wait in the replay register for up to
  // REPLAY_WAIT cycles: its set hold (4), a data queue credit (CREDIT_WAIT,
  // the credit's commit and the data array's budget), a WBB index (WBB_WAIT,
  // a commit, the writeback budget and the offer) and three closed lookup
  // slots after each. A pass through the port waits that long for each of
  // the NUM_MSHRS + 5 replays that can leave the register ahead of its own,
  // and for its own, which is PORT_WAIT. One round, from the pick of a re-arm
  // to the pick of the next target of the same MSHR, takes at most
  // ROUND_BOUND cycles when no write of the line is outstanding:
  //   stage and replay register                      2
  //   pipeline to the re-arm's commit                PIPE_STAGES - 1 = 4
  //   fetch registered, 3 other fetches, taken       (NUM_MSHRS + 1) * 2 = 10
  //   two fill beats                                 2 * 2 + 6 * 4 = 28
  //   fill queue and entry update                    2
  //   3 other MSHRs picked first                     3
  //   spare for a walk holding the RAM port          4
  //   waits of the pass in the replay register       PORT_WAIT
  // The beats term lets one fill of each other MSHR (2 beats) pass each of our
  // beats, each holding the port for 4 cycles while it serves a read.
  //
  // A write of the line that is outstanding when a target reaches the replay
  // register makes it give way. The write retires within WRITE_BOUND cycles
  // of its start, which is no later than the commit that ends the round
  // before, and the target is released 2 cycles after the B, can be picked
  // one cycle later behind the other 3 MSHRs, may wait PORT_WAIT in the port,
  // and is reported again at most once for each write that the port had
  // already passed. GIVE_WAY_BOUND counts two such waits.
  //
  // A target appended just after its MSHR picked a re-arm waits for that
  // round and then for its own stage, replay register and pass, so
  // TARGET_BOUND is ROUND_BOUND + GIVE_WAY_BOUND + 2 + PORT_WAIT. The list
  // holds one appended target, and after it is appended the MSHR ends at
  // most two rounds later (the round in progress, and the target's own round
  // when it re-arms), so FREE_BOUND is 2 * (ROUND_BOUND + GIVE_WAY_BOUND) + 4.
  // WRITE_BOUND is the writeback budget that hs_fv_evict proves. The ages
  // below count the steps of the MSHR instead of this sum, and stay under
  // both bounds.

  // Merged targets and fetches
`ifdef HS_FV_LISTS
  // A merged replay belongs to a target appended to its MSHR
  mshr_replay_appended :
  assert property (@(posedge clk_i) !rst_ni || !merged_take || (left_q[replay.mshr] != '0));

  // Every fetch is owed
  mshr_fetch_owed :
  assert property (@(posedge clk_i) !rst_ni || !fetch_take || owed_q[fetch.mshr]);

  // An MSHR frees only with no target left
  for (genvar m = 0; m < NUM_MSHRS; m++) begin : g_mshr
    mshr_free_empty :
    assert property (@(posedge clk_i) !rst_ni || mshr_valid[m]
                     || ((left_q[m] == '0) && !rearm_q[m]));
  end
`endif

  // Helper invariants for the induction. They tie the harness's counts to
  // the file's own state, and are proved with the properties.
`ifdef HS_FV_HELPERS
  // MSHRs whose fill has counted its targets and is not yet done, and those
  // whose last beat is queued to the data array
  logic [NUM_MSHRS-1:0] counted_q;
  logic [NUM_MSHRS-1:0] last_queued_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counted_q     <= '0;
      last_queued_q <= '0;
    end else begin
      if (u_dut.fill_done) begin
        counted_q[u_dut.fill_done_mshr]     <= 1'b0;
        last_queued_q[u_dut.fill_done_mshr] <= 1'b0;
      end
      if (fill_take && (fill_i.beat == BEAT_W'(BEATS_PER_LINE - 1))) begin
        last_queued_q[fill_i.mshr] <= 1'b1;
      end
      if (u_dut.fill_count) begin
        counted_q[u_dut.fill_idx] <= 1'b1;
      end
    end
  end

  for (genvar m = 0; m < NUM_MSHRS; m++) begin : g_helper
    localparam hs_mshr_idx_t M = MSHR_IDX_W'(m);
    logic [1:0] flight;
    logic       in_pick;
    logic       in_copy;
    logic       in_replay;
    logic       listed_flight;
    logic       fetch_held;
    logic       rearm_piped;
    logic       inval_piped;
    logic [2:0] piped;

    assign in_pick = u_dut.u_replay.pick_valid_q && (u_dut.u_replay.pick_mshr_q == M);
    assign in_copy = u_dut.u_replay.copy_valid_q && (u_dut.u_replay.copy_mshr_q == M);
    assign in_replay = u_dut.u_replay.replay_valid_q && (u_dut.u_replay.replay_q.mshr == M);
    assign flight = 2'(in_pick) + 2'(in_copy) + 2'(in_replay);
    assign listed_flight = (in_pick && u_dut.u_replay.from_list(
        u_dut.u_replay.pick_kind_q
    )) || (in_copy && u_dut.u_replay.from_list(
        u_dut.u_replay.copy_kind_q
    )) || (in_replay && u_dut.u_replay.from_list(
        u_dut.u_replay.replay_kind_q
    ));
    assign fetch_held = u_dut.fetch_valid_q && (u_dut.fetch_q.mshr == M);

    // Kind of the entries in flight, which all have one kind
    hs_replay_kind_e flight_kind;
    logic            single_flight;

    always_comb begin
      flight_kind = u_dut.u_replay.replay_kind_q;
      if (in_copy) begin
        flight_kind = u_dut.u_replay.copy_kind_q;
      end
      if (in_pick) begin
        flight_kind = u_dut.u_replay.pick_kind_q;
      end
    end

    // Kind of what is in flight, else of a raised request bit
    hs_replay_kind_e live_kind;
    logic            kind_live;

    assign kind_live = (flight != '0) || u_dut.replay_req_q[m];
    assign live_kind = (flight != '0) ? flight_kind : u_dut.replay_kind_q[m];

    assign single_flight = (flight != '0) && (flight_kind != KIND_SERVED)
        && (flight_kind != KIND_ERROR) && (flight_kind != KIND_MERGED);

    always_comb begin
      rearm_piped = 1'b0;
      inval_piped = 1'b0;
      piped       = '0;
      for (int unsigned k = 0; k < INVAL_DELAY; k++) begin
        piped += 3'(pipe_q[k] && (pipe_req_q[k].rearm || (pipe_req_q[k].op == OP_FILL_INVAL))
            && (pipe_req_q[k].mshr == M));
        rearm_piped |= pipe_q[k] && pipe_req_q[k].rearm && (pipe_req_q[k].mshr == M);
        inval_piped |= pipe_q[k] && (pipe_req_q[k].op == OP_FILL_INVAL)
            && (pipe_req_q[k].mshr == M);
      end
    end

    helper_flight :
    assert property (@(posedge clk_i) !rst_ni || (u_dut.ahead_q[m] == flight));
    helper_left :
    assert property (@(posedge clk_i) !rst_ni
                     || (32'(left_q[m]) == 32'(u_dut.u_targets.count_q[m])));
    helper_rearm :
    assert property (@(posedge clk_i) !rst_ni || (rearm_q[m] == rearm_piped));
    helper_rearm_state :
    assert property (@(posedge clk_i) !rst_ni
                     || (rearm_q[m] == (mshr_valid[m] && (u_dut.state_q[m] == ST_REARM_WAIT))));
    helper_inval_state :
    assert property (@(posedge clk_i) !rst_ni
                     || (inval_piped == (mshr_valid[m] && (u_dut.state_q[m] == ST_INVAL_WAIT))));
    helper_owed :
    assert property (@(posedge clk_i) !rst_ni
                     || (owed_q[m] == (u_dut.fetch_pend_q[m] || fetch_held)));
    helper_fetch_live :
    assert property (@(posedge clk_i) !rst_ni
                     || !(u_dut.fetch_pend_q[m] || fetch_held || fetched_q[m])
                     || (mshr_valid[m] && (u_dut.state_q[m] == ST_FILL)));
    helper_fetch_once :
    assert property (@(posedge clk_i) !rst_ni
                     || (32'(u_dut.fetch_pend_q[m]) + 32'(fetch_held) + 32'(fetched_q[m]) <= 1));
    helper_idle :
    assert property (@(posedge clk_i) !rst_ni || mshr_valid[m]
                     || ((u_dut.u_targets.count_q[m] == '0) && (flight == '0)
                         && !u_dut.waiting_q[m]));
    // The read copy and the replay register carry their MSHR's line
    helper_copy_line :
    assert property (@(posedge clk_i) !rst_ni || !in_copy
                     || (u_dut.u_replay.copy_line_q == mshr_line[m]));
    helper_replay_line :
    assert property (@(posedge clk_i) !rst_ni || !in_replay
                     || (u_dut.u_replay.replay_q.line == mshr_line[m]));
    helper_listed :
    assert property (@(posedge clk_i) !rst_ni || !listed_flight
                     || (32'(flight) <= 32'(u_dut.u_targets.count_q[m])));
    helper_waiting :
    assert property (@(posedge clk_i) !rst_ni || !u_dut.waiting_q[m] || (flight == '0));
    helper_alone :
    assert property (@(posedge clk_i) !rst_ni || !single_flight || (flight == 2'd1));
    helper_same_kind :
    assert property (@(posedge clk_i) !rst_ni || !(in_pick && in_copy
                     && (u_dut.u_replay.pick_kind_q != u_dut.u_replay.copy_kind_q))
                     && !(in_copy && in_replay
                          && (u_dut.u_replay.copy_kind_q != u_dut.u_replay.replay_kind_q))
                     && !(in_pick && in_replay
                          && (u_dut.u_replay.pick_kind_q != u_dut.u_replay.replay_kind_q)));
    helper_flight_state :
    assert property (@(posedge clk_i) !rst_ni || (flight == '0)
                     || (flight_kind == KIND_PRIMARY)
                        == (u_dut.state_q[m] == ST_PRIMARY)
                     && ((flight_kind == KIND_INVAL)
                         == (u_dut.state_q[m] == ST_INVAL)));
    helper_flight_list :
    assert property (@(posedge clk_i) !rst_ni || !listed_flight || (u_dut.state_q[m] == ST_LIST));
    helper_state_known :
    assert property (@(posedge clk_i) !rst_ni || (32'(u_dut.state_q[m]) <= 32'(ST_REARM_WAIT)));
    helper_kind_known :
    assert property (@(posedge clk_i) !rst_ni || (32'(u_dut.replay_kind_q[m]) <= 32'(KIND_REARM)));
    helper_served_listed :
    assert property (@(posedge clk_i) !rst_ni
                     || ((32'(u_dut.serve_q[m]) <= 32'(u_dut.u_targets.count_q[m]))
                         && (32'(u_dut.err_left_q[m]) <= 32'(u_dut.u_targets.count_q[m]))
                         && ((u_dut.serve_q[m] == '0) || (u_dut.err_left_q[m] == '0))));
    helper_fill_counted :
    assert property (@(posedge clk_i) !rst_ni || !counted_q[m]
                     || (mshr_valid[m] && (u_dut.state_q[m] == ST_FILL)
                         && (32'(u_dut.serve_q[m]) <= 32'(u_dut.fill_targets_q[m]))
                         && (32'(u_dut.fill_targets_q[m]) <= 32'(u_dut.u_targets.count_q[m]))));
    helper_kind_counts :
    assert property (@(posedge clk_i) !rst_ni || !kind_live
                     || ((live_kind == KIND_PRIMARY)
                         == (u_dut.state_q[m] == ST_PRIMARY))
                     && ((live_kind == KIND_INVAL)
                         == (u_dut.state_q[m] == ST_INVAL))
                     && ((live_kind != KIND_SERVED) || (u_dut.serve_q[m] != '0))
                     && ((live_kind != KIND_ERROR)
                         || ((u_dut.err_left_q[m] != '0) && (u_dut.serve_q[m] == '0)))
                     && ((live_kind != KIND_MERGED)
                         || ((u_dut.err_left_q[m] == '0) && (u_dut.serve_q[m] == '0)
                             && u_dut.alloc_q[m] && !u_dut.err_q[m]))
                     && ((live_kind != KIND_REARM)
                         || ((u_dut.err_left_q[m] == '0) && (u_dut.serve_q[m] == '0)
                             && !(u_dut.alloc_q[m] && !u_dut.err_q[m]))));
    helper_fill_targets_bounded :
    assert property (@(posedge clk_i) !rst_ni || (32'(u_dut.fill_targets_q[m]) < MSHR_TARGETS));
    helper_beats_counted :
    assert property (@(posedge clk_i) !rst_ni
                     || !((fetched_q[m] && (beats_q[m] != '0)) || last_queued_q[m]
                          || (fill_wait_q && (fill_q.mshr == M)))
                     || counted_q[m]);
    helper_counts_state :
    assert property (@(posedge clk_i) !rst_ni || !mshr_valid[m]
                     || ((u_dut.state_q[m] == ST_LIST)
                         || (u_dut.err_left_q[m] == '0)
                            && ((u_dut.state_q[m] == ST_FILL)
                                || (u_dut.serve_q[m] == '0))));
    helper_served_flight :
    assert property (@(posedge clk_i) !rst_ni || (flight == '0)
                     || ((flight_kind != KIND_SERVED)
                         || (32'(flight) <= 32'(u_dut.serve_q[m])))
                     && ((flight_kind != KIND_ERROR)
                         || (32'(flight) <= 32'(u_dut.err_left_q[m]))));
    helper_waiting_state :
    assert property (@(posedge clk_i) !rst_ni || !u_dut.waiting_q[m]
                     || (mshr_valid[m] && ((u_dut.state_q[m] == ST_PRIMARY)
                                           || (u_dut.state_q[m] == ST_INVAL)
                                           || ((u_dut.state_q[m] == ST_LIST)
                                               && (u_dut.u_targets.count_q[m] != '0)))));
    helper_served_bypass :
    assert property (@(posedge clk_i) !rst_ni || (u_dut.serve_q[m] == '0)
                     || (!u_dut.alloc_q[m] && !u_dut.err_q[m]
                         && (u_dut.primary_q[m].op == OP_READ)));
    helper_taken :
    assert property (@(posedge clk_i) !rst_ni || (taken_q[m] == u_dut.reserved_q[m]));
    helper_reserved_idle :
    assert property (@(posedge clk_i) !rst_ni || !(u_dut.reserved_q[m] && mshr_valid[m]));
    helper_piped_once :
    assert property (@(posedge clk_i) !rst_ni || (32'(piped) <= 1));
  end

  for (genvar b = 0; b < NUM_TAG_BANKS; b++) begin : g_offer_helper
    helper_offer_free :
    assert property (@(posedge clk_i) !rst_ni || !rsv_valid[b] || !u_dut.busy[rsv_idx[b]]);
  end

  // Listed rows hold appended targets, the followed target among them while
  // it waits, and the port carries the list head's fields
  for (genvar b = 0; b < NUM_TAG_BANKS; b++) begin : g_row_helper
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      localparam int unsigned M = r / MSHR_TARGETS;
      localparam int unsigned T = r % MSHR_TARGETS;
      logic listed;

      assign listed = mshr_valid[M] && (mshr_line[M][0] == 1'(b))
          && (32'((T + MSHR_TARGETS - 32'(u_dut.u_targets.head_q[M])) % MSHR_TARGETS)
              < 32'(u_dut.u_targets.count_q[M]));

      helper_row_access :
      assert property (@(posedge clk_i) !rst_ni || !listed || (row_op[b][r] != 2'b11));
      helper_row_watch :
      assert property (@(posedge clk_i) !rst_ni || !listed || !row_watch[b][r]
                             || (watch_q && !watch_done_q && (watch_mshr_q == MSHR_IDX_W'(M))));
    end
  end

  for (genvar m = 0; m < NUM_MSHRS; m++) begin : g_port_helper
    localparam hs_mshr_idx_t M = MSHR_IDX_W'(m);
    logic [ROW_W-1:0] head_row;
    logic             head_bank;
    logic             copy_listed;
    logic             replay_listed;

    assign head_row = ROW_W'(m * MSHR_TARGETS) + ROW_W'(u_dut.u_targets.head_q[m]);
    assign head_bank = mshr_line[m][0];
    assign copy_listed = u_dut.u_replay.copy_valid_q && (u_dut.u_replay.copy_mshr_q == M)
        && u_dut.u_replay.from_list(
        u_dut.u_replay.copy_kind_q
    );
    assign replay_listed = replay_valid && (replay.mshr == M) && replay.merged;

    helper_pick_slot :
    assert property (@(posedge clk_i) !rst_ni
                           || !(u_dut.u_replay.pick_valid_q && (u_dut.u_replay.pick_mshr_q == M)
                                && u_dut.u_replay.from_list(
        u_dut.u_replay.pick_kind_q
    )) || ((u_dut.u_replay.pick_slot_q == u_dut.u_targets.head_q[m]) &&
           (u_dut.u_replay.pick_bank_q == head_bank)));
    helper_copy_row :
    assert property (@(posedge clk_i) !rst_ni || !copy_listed
                           || ((u_dut.u_replay.copy_bank_q == head_bank)
                               && (u_dut.u_replay.copy_target.op[1:0]
                                   == row_op[head_bank][head_row])
                               && ((u_dut.u_replay.copy_target.pc == WATCH_PC)
                                   == row_watch[head_bank][head_row])));
    helper_copy_fresh :
    assert property (@(posedge clk_i) !rst_ni || !copy_listed
                           || !u_dut.u_replay.copy_fresh_q
                           || ((read_op[head_bank] == row_op[head_bank][head_row])
                               && (read_watch[head_bank]
                                   == row_watch[head_bank][head_row])));
    helper_replay_row :
    assert property (@(posedge clk_i) !rst_ni || !replay_listed
                           || ((replay.op[1:0] == row_op[head_bank][head_row])
                               && ((replay.pc == WATCH_PC)
                                   == row_watch[head_bank][head_row])));
  end

  helper_watch_idle :
  assert property (@(posedge clk_i) !rst_ni || watch_q || (watch_age_q == '0));

  helper_watch_done :
  assert property (@(posedge clk_i) !rst_ni || !watch_done_q || watch_q);

  helper_watch_listed :
  assert property (@(posedge clk_i) !rst_ni || !watch_q || watch_done_q
                         || (mshr_valid[watch_mshr_q]
                             && (u_dut.u_targets.count_q[watch_mshr_q] != '0)
                             && row_watch[mshr_line[watch_mshr_q][0]][
                                ROW_W'(32'(watch_mshr_q) * MSHR_TARGETS)
                                + ROW_W'(u_dut.u_targets.head_q[watch_mshr_q])]));

  for (genvar m = 0; m < NUM_MSHRS; m++) begin : g_list_helper
    helper_count_bounded :
    assert property (@(posedge clk_i) !rst_ni || (32'(u_dut.u_targets.count_q[m]) < MSHR_TARGETS));
    helper_tail :
    assert property (@(posedge clk_i) !rst_ni || (u_dut.u_targets.tail_q[m]
                     == u_dut.u_targets.slot_at(
        u_dut.u_targets.head_q[m], u_dut.u_targets.count_q[m]
    )));
    helper_primary_access :
    assert property (@(posedge clk_i) !rst_ni || !mshr_valid[m]
                     || (u_dut.primary_q[m].op == OP_READ) || (u_dut.primary_q[m].op == OP_WRITE)
                     || (u_dut.primary_q[m].op == OP_ATOMIC));
  end

  // List targets on their way to the pipeline are reads, writes and atomics
  helper_copy_access :
  assert property (@(posedge clk_i) !rst_ni || !u_dut.u_replay.copy_valid_q
                   || !u_dut.u_replay.from_list(
      u_dut.u_replay.copy_kind_q
  ) || (u_dut.u_replay.copy_target.op == OP_READ) || (u_dut.u_replay.copy_target.op == OP_WRITE)
      || (u_dut.u_replay.copy_target.op == OP_ATOMIC));

  // A replay's wait is counted only while it is in the replay register
  helper_stall_idle :
  assert property (@(posedge clk_i) !rst_ni || replay_valid || (replay_stall_q == '0));

  // The replay register's flags follow its kind. A replay that waits there
  // keeps them for as long as it waits, so the induction needs them tied.
  helper_replay_kind :
  assert property (@(posedge clk_i) !rst_ni || !replay_valid
                   || ((replay.merged == u_dut.u_replay.from_list(u_dut.u_replay.replay_kind_q))
                       && (replay.rearm == (u_dut.u_replay.replay_kind_q == KIND_REARM))
                       && (replay.from_fill == ((u_dut.u_replay.replay_kind_q == KIND_SERVED)
                                                || (u_dut.u_replay.replay_kind_q == KIND_ERROR)))
                       && (replay.fill_error == (u_dut.u_replay.replay_kind_q == KIND_ERROR))
                       && ((u_dut.u_replay.replay_kind_q == KIND_INVAL) ?
                           (replay.op == OP_FILL_INVAL)
                           : ((replay.op == OP_READ) || (replay.op == OP_WRITE)
                              || (replay.op == OP_ATOMIC)))));
  helper_replay_access :
  assert property (@(posedge clk_i) !rst_ni || !replay_valid || !replay.merged
                   || (replay.op == OP_READ) || (replay.op == OP_WRITE)
                   || (replay.op == OP_ATOMIC));

  for (genvar k = 0; k < INVAL_DELAY; k++) begin : g_pipe_helper
    helper_pipe_access :
    assert property (@(posedge clk_i) !rst_ni || !pipe_q[k] || !pipe_req_q[k].merged
                     || (pipe_req_q[k].op == OP_READ) || (pipe_req_q[k].op == OP_WRITE)
                     || (pipe_req_q[k].op == OP_ATOMIC));
  end

  // Last beats queued to the data array, one per MSHR that awaits its done
  localparam int unsigned FIFO_DEPTH = 2;
  localparam int unsigned LAST_BIT = WSLOT_W + 1;
  localparam int unsigned IDX_LSB = WSLOT_W + 2;

  logic         [FIFO_DEPTH-1:0]      fifo_live;
  logic         [FIFO_DEPTH-1:0]      fifo_last;
  hs_mshr_idx_t [FIFO_DEPTH-1:0]      fifo_idx;
  logic         [ NUM_MSHRS-1:0][1:0] lasts_queued;

  always_comb begin
    lasts_queued = '0;
    for (int unsigned i = 0; i < FIFO_DEPTH; i++) begin
      fifo_live[i] = (32'((i + FIFO_DEPTH - 32'(u_dut.u_fill.u_fill_fifo.rd_ptr_q)) % FIFO_DEPTH)
          < 32'(u_dut.u_fill.u_fill_fifo.count_q));
      fifo_last[i] = u_dut.u_fill.u_fill_fifo.mem_q[i][LAST_BIT];
      fifo_idx[i] = u_dut.u_fill.u_fill_fifo.mem_q[i][IDX_LSB+:MSHR_IDX_W];
      if (fifo_live[i] && fifo_last[i]) begin
        lasts_queued[fifo_idx[i]] += 2'd1;
      end
    end
  end

  helper_fifo_pointers :
  assert property (@(posedge clk_i) !rst_ni
                   || ((32'(u_dut.u_fill.u_fill_fifo.count_q) <= FIFO_DEPTH)
                       && (32'(u_dut.u_fill.u_fill_fifo.wr_ptr_q)
                           == (32'(u_dut.u_fill.u_fill_fifo.rd_ptr_q)
                               + 32'(u_dut.u_fill.u_fill_fifo.count_q)) % FIFO_DEPTH)));

  for (genvar m = 0; m < NUM_MSHRS; m++) begin : g_fifo_helper
    helper_last_queued :
    assert property (@(posedge clk_i) !rst_ni || (32'(lasts_queued[m]) == 32'(last_queued_q[m])));
    helper_last_after_beats :
    assert property (@(posedge clk_i) !rst_ni || !last_queued_q[m]
                     || (!fetched_q[m] && !u_dut.fetch_pend_q[m]
                         && !(u_dut.fetch_valid_q && (u_dut.fetch_q.mshr == MSHR_IDX_W'(m)))));
  end

  helper_port_kinds :
  assert property (@(posedge clk_i) !rst_ni
                   || ((32'(u_dut.u_replay.pick_kind_q) <= 32'(KIND_REARM))
                       && (32'(u_dut.u_replay.copy_kind_q) <= 32'(KIND_REARM))
                       && (32'(u_dut.u_replay.replay_kind_q) <= 32'(KIND_REARM))));

  // The copy walk serves the held last beat of one fill, one served read
  // at a time. While the data array takes every fill operation at once,
  // the fill queue never holds more than one entry.
  helper_walk_held :
  assert property (@(posedge clk_i) !rst_ni || !u_dut.u_fill.walk_active_q
                   || (fill_wait_q && (fill_q.mshr == u_dut.u_fill.walk_mshr_q)
                       && (fill_q.beat == BEAT_W'(BEATS_PER_LINE - 1))
                       && (32'(u_dut.u_fill.walk_next_q) <= 32'(u_dut.u_fill.walk_total_q))
                       && (32'(u_dut.u_fill.walk_total_q) < MSHR_TARGETS)
                       && (!u_dut.u_fill.walk_data_q || (u_dut.u_fill.walk_next_q != '0))));
  helper_walk_half :
  assert property (@(posedge clk_i) !rst_ni || !u_dut.u_fill.walk_half_q
                   || (u_dut.u_fill.walk_active_q && u_dut.u_fill.walk_data_q));
  helper_fill_queue_one :
  assert property (@(posedge clk_i) !rst_ni || (HANDSHAKE_WAIT != 0)
                   || (32'(u_dut.u_fill.u_fill_fifo.count_q) <= 1));

  // A waiting MSHR has a write of its line outstanding, or is released by
  // one that has just retired
  for (genvar m = 0; m < NUM_MSHRS; m++) begin : g_release_helper
    logic line_write;

    always_comb begin
      line_write = u_dut.u_replay.retire_valid_q && (u_dut.u_replay.retire_line_q == mshr_line[m]);
      for (int unsigned o = 0; o < NUM_OWT; o++) begin
        line_write |= (owt_valid_i[o] || owt_valid_q[o]) && (owt_line_i[o] == mshr_line[m]);
      end
    end

    helper_waiting_write :
    assert property (@(posedge clk_i) !rst_ni || !u_dut.waiting_q[m] || line_write);
  end

  // A listing MSHR has a target listed
  for (genvar m = 0; m < NUM_MSHRS; m++) begin : g_list_due_helper
    helper_list_due :
    assert property (@(posedge clk_i) !rst_ni || !mshr_valid[m] || (u_dut.state_q[m] != ST_LIST)
                     || (u_dut.u_targets.count_q[m] != '0));
  end

  // A primary replays into its filled way after a good fill
  for (genvar m = 0; m < NUM_MSHRS; m++) begin : g_primary_helper
    helper_primary_good :
    assert property (@(posedge clk_i) !rst_ni || !mshr_valid[m]
                     || (u_dut.state_q[m] != ST_PRIMARY)
                     || (u_dut.alloc_q[m] && !u_dut.err_q[m]));
  end

  // A filling MSHR fetches, takes beats or has its last beat queued
  for (genvar m = 0; m < NUM_MSHRS; m++) begin : g_fill_helper
    helper_fill_step :
    assert property (@(posedge clk_i) !rst_ni || !mshr_valid[m] || (u_dut.state_q[m] != ST_FILL)
                     || u_dut.fetch_pend_q[m] || fetched_q[m] || last_queued_q[m]
                     || (u_dut.fetch_valid_q && (u_dut.fetch_q.mshr == MSHR_IDX_W'(m))));
  end

  // Round-robin grant masks hold every index above the last grant
  helper_fetch_mask :
  assert property (@(posedge clk_i) !rst_ni
                   || ((u_dut.u_fetch_arb.above_q & (u_dut.u_fetch_arb.above_q << 1))
                       == (u_dut.u_fetch_arb.above_q << 1)));
  helper_pick_mask :
  assert property (@(posedge clk_i) !rst_ni
                   || ((u_dut.u_replay.u_arb.above_q & (u_dut.u_replay.u_arb.above_q << 1))
                       == (u_dut.u_replay.u_arb.above_q << 1)));
  helper_masks_low :
  assert property (@(posedge clk_i) !rst_ni
                   || (!u_dut.u_fetch_arb.above_q[0] && !u_dut.u_replay.u_arb.above_q[0]));

  helper_offers_differ :
  assert property (@(posedge clk_i) !rst_ni || (rsv_valid != '1) || (rsv_idx[0] != rsv_idx[1]));
`endif

  // The followed target replays once, from its own MSHR
`ifdef HS_FV_ONCE
  mshr_target_once :
  assert property (@(posedge clk_i) !rst_ni || !watch_take
                   || (watch_q && !watch_done_q && (replay.mshr == watch_mshr_q)));
`endif

  // Ages of the followed MSHR and the followed target
`ifdef HS_FV_AGES
  // The followed target is appended to the followed MSHR
  always_comb begin
    for (int unsigned b = 0; b < NUM_TAG_BANKS; b++) begin
      if (append_valid_i[b] && (append_i[b].target.pc == WATCH_PC)) begin
        assume (append_i[b].mshr == track_q);
      end
    end
  end

  // Budgets of the steps of the followed MSHR, each proved on its own below
  localparam int unsigned FETCH_MAX = (NUM_MSHRS + 1) * (HANDSHAKE_WAIT + 1) + 1;
  localparam int unsigned BEAT_MAX = 12 + 16 * HANDSHAKE_WAIT;
  localparam int unsigned QUEUE_MAX = 3 + 3 * HANDSHAKE_WAIT;
  localparam int unsigned ENDS_MAX = NUM_MSHRS + 5;
  localparam int unsigned BUBBLE_MAX = 12;
  localparam int unsigned PASS_MAX = ENDS_MAX + BUBBLE_MAX + 1;
  localparam int unsigned PASS_EARLY_MAX = 20;
  localparam int unsigned PASS_FULL = PASS_MAX + (ENDS_MAX + 1) * REPLAY_WAIT;
  localparam int unsigned PIPE_MAX = INVAL_DELAY;
  localparam int unsigned FILL_MAX = FETCH_MAX + BEATS_PER_LINE * BEAT_MAX + QUEUE_MAX;
  localparam int unsigned STEP_W = 8;
  localparam int unsigned ENDS_W = $clog2(ENDS_MAX + 2) + 1;

  typedef logic [STEP_W-1:0] step_t;

  function automatic step_t older(step_t a);
    return (a == '1) ? a : a + 1'b1;
  endfunction

  hs_mshr_state_e track_state;
  logic           track_live;
  logic           fetch_step;
  logic           beat_step;
  logic           queue_step;
  logic           pass_step;
  logic           beat_own;
  logic           fire_own;
  logic           report_own;
  step_t          fetch_age_q;
  step_t          beat_age_q;
  step_t          queue_age_q;
  step_t          pass_age_q;
  logic [ENDS_W-1:0] pass_ends_q;
  logic [ENDS_W-1:0] pass_free_q;
  logic [ENDS_W-1:0] pass_bubbles_q;
  logic           pass_restart;
  logic           pass_free;

  assign track_live  = mshr_valid[track_q];
  assign track_state = u_dut.state_q[track_q];
  assign fetch_step  = u_dut.fetch_pend_q[track_q]
      || (u_dut.fetch_valid_q && (u_dut.fetch_q.mshr == track_q));
  assign beat_step   = fetched_q[track_q];
  assign queue_step  = last_queued_q[track_q];
  assign pass_step   = track_live && ((track_state == ST_PRIMARY) || (track_state == ST_INVAL)
      || (track_state == ST_LIST));
  assign beat_own    = fill_take && (fill_i.mshr == track_q);
  assign fire_own    = replay_take && (replay.mshr == track_q);
  assign report_own  = replay_valid && replay_wait_i && (replay.mshr == track_q);

  // Cycles still to come of the writes of the followed line. A write that
  // starts at a re-arm's commit is counted from the next cycle, because the
  // re-arm's own budget covers it until then.
  logic [31:0] write_left;

  always_comb begin
    write_left = '0;
    for (int unsigned o = 0; o < NUM_OWT; o++) begin
      if (owt_valid_i[o] && owt_valid_q[o] && (owt_line_i[o] == mshr_line[track_q])
          && ((WRITE_BOUND - 32'(owt_age_q[o])) > write_left)) begin
        write_left = WRITE_BOUND - 32'(owt_age_q[o]);
      end
    end
  end

  // Replays that can still leave the replay register ahead of the followed
  // MSHR's next one: those of other MSHRs in the port's registers in front of
  // its own, the other MSHRs that the round-robin pick reaches first, and one
  // pick for every cycle still allowed in which its request bit is clear
  localparam int unsigned FREE_MAX = 3;

  logic        own_pick;
  logic        own_copy;
  logic        own_replay;
  logic        own_port;
  logic        other_pick;
  logic        other_copy;
  logic        other_replay;
  logic [31:0] port_ahead;
  logic [31:0] pick_ahead;
  logic [31:0] pass_ahead;

  assign own_pick = u_dut.u_replay.pick_valid_q && (u_dut.u_replay.pick_mshr_q == track_q);
  assign own_copy = u_dut.u_replay.copy_valid_q && (u_dut.u_replay.copy_mshr_q == track_q);
  assign own_replay = u_dut.u_replay.replay_valid_q && (u_dut.u_replay.replay_q.mshr == track_q);
  assign own_port = own_pick || own_copy || own_replay;
  assign other_pick = u_dut.u_replay.pick_valid_q && !own_pick;
  assign other_copy = u_dut.u_replay.copy_valid_q && !own_copy;
  assign other_replay = u_dut.u_replay.replay_valid_q && !own_replay;
  assign pass_free = pass_step && !own_port && !u_dut.replay_req_q[track_q];

  always_comb begin
    logic [NUM_MSHRS-1:0] above;
    above = u_dut.u_replay.u_arb.above_q;
    pick_ahead = '0;
    for (int unsigned j = 0; j < NUM_MSHRS; j++) begin
      if ((MSHR_IDX_W'(j) != track_q)
          && (above[track_q] ? (above[j] && (MSHR_IDX_W'(j) < track_q))
                             : (above[j] || (MSHR_IDX_W'(j) < track_q)))) begin
        pick_ahead += 1;
      end
    end
    if (own_replay) begin
      port_ahead = '0;
    end else if (own_copy) begin
      port_ahead = 32'(other_replay);
    end else if (own_pick) begin
      port_ahead = 32'(other_replay) + 32'(other_copy);
    end else begin
      port_ahead = 32'(other_replay) + 32'(other_copy) + 32'(other_pick);
    end
    if (own_port) begin
      pass_ahead = port_ahead;
    end else if (u_dut.replay_req_q[track_q]) begin
      pass_ahead = port_ahead + pick_ahead;
    end else begin
      pass_ahead = port_ahead + (NUM_MSHRS - 1) + FREE_MAX - 32'(pass_free_q);
    end
  end

  // Cycles with the replay register empty that can still come before the
  // followed MSHR's next replay leaves it
  localparam int unsigned WALK_MAX = 2;

  logic [31:0] bubble_left;

  always_comb begin
    if (own_replay) begin
      bubble_left = '0;
    end else if (own_copy) begin
      bubble_left = 32'(!replay_valid);
    end else if (own_pick) begin
      bubble_left = 2 + WALK_MAX;
    end else if (u_dut.replay_req_q[track_q]) begin
      bubble_left = 3 + WALK_MAX;
    end else begin
      bubble_left = 3 + WALK_MAX + FREE_MAX - 32'(pass_free_q);
    end
  end

  // A pass counts only the cycles in which the replay register is not held
  // by the tag pipeline, and separately the replays of other MSHRs that leave
  // the register while it runs. Each of those, and our own replay, can be
  // held for up to REPLAY_WAIT cycles.
  assign pass_restart = !pass_step || fire_own || report_own
      || (u_dut.waiting_q[track_q] && (write_left != '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_age_q <= '0;
      beat_age_q  <= '0;
      queue_age_q <= '0;
      pass_age_q  <= '0;
      pass_ends_q <= '0;
      pass_free_q <= '0;
      pass_bubbles_q <= '0;
    end else begin
      fetch_age_q <= fetch_step ? older(fetch_age_q) : '0;
      beat_age_q  <= (beat_step && !beat_own) ? older(beat_age_q) : '0;
      queue_age_q <= queue_step ? older(queue_age_q) : '0;
      if (pass_restart) begin
        pass_age_q  <= '0;
        pass_ends_q <= '0;
        pass_free_q <= '0;
        pass_bubbles_q <= '0;
      end else begin
        if (!replay_valid && (pass_bubbles_q != '1)) begin
          pass_bubbles_q <= pass_bubbles_q + 1'b1;
        end
        if (pass_free && (pass_free_q != '1)) begin
          pass_free_q <= pass_free_q + 1'b1;
        end
        if (!port_held) begin
          pass_age_q <= older(pass_age_q);
        end
        if (port_end && (pass_ends_q != '1)) begin
          pass_ends_q <= pass_ends_q + 1'b1;
        end
      end
    end
  end

`ifdef HS_FV_STEPS
  always_comb begin
    if (rst_ni) begin
      age_fetch_step : assert (!fetch_step || (32'(fetch_age_q) < FETCH_MAX));
      age_beat_step : assert (!beat_step || (32'(beat_age_q) < BEAT_MAX));
      age_queue_step : assert (!queue_step || (32'(queue_age_q) < QUEUE_MAX));
      age_pass_step : assert (!pass_step || (32'(pass_age_q) < PASS_MAX));
      age_ends_step : assert (!pass_step || (32'(pass_ends_q) <= ENDS_MAX));
      age_bubbles_step : assert (!pass_step || (32'(pass_bubbles_q) <= BUBBLE_MAX));

      // Helpers of the pass, proved with the budgets
      age_split_step : assert (!pass_step
                               || (32'(pass_age_q) == 32'(pass_ends_q) + 32'(pass_bubbles_q)));
      age_ahead_step : assert (!pass_step || (32'(pass_ends_q) + pass_ahead <= ENDS_MAX));
      age_bubble_left_step : assert (!pass_step
                                     || (32'(pass_bubbles_q) + bubble_left <= BUBBLE_MAX));
      age_free_step : assert (!pass_step || (32'(pass_free_q) <= FREE_MAX));
      age_waiting_step : assert (!pass_step || !u_dut.waiting_q[track_q]
                                 || (pass_age_q <= step_t'(pass_free_q)));
`ifdef HS_FV_EARLY_PASS
      age_pass_early : assert (!pass_step || (write_left != '0)
                               || (32'(pass_age_q) < PASS_EARLY_MAX));
`endif
    end
  end
`endif

  // Cycles still to come of the followed MSHR and of the followed target.
  // The step in progress counts its budget less its age, and every step
  // after it counts its whole budget along the longest way that the MSHR's
  // state leaves open. While a write of the line is outstanding, a pass
  // through the replay port may give way and start again, so it counts its
  // whole budget, and the writes' own remaining cycles are added. Every
  // re-arm still to commit may start another write of the line.
  logic [31:0] pipe_left;
  logic [31:0] step_left;
  logic [31:0] free_left;
  logic [31:0] target_left;
  logic [31:0] list_count;
  logic        track_alloc;
  logic        track_err;
  logic        head_rearm;

  assign list_count  = 32'(u_dut.u_targets.count_q[track_q]);
  assign track_alloc = u_dut.alloc_q[track_q];
  assign track_err   = u_dut.err_q[track_q];
  assign head_rearm  = (u_dut.serve_q[track_q] == '0) && (u_dut.err_left_q[track_q] == '0)
      && !(track_alloc && !track_err);

  always_comb begin
    pipe_left = '0;
    for (int unsigned k = 0; k < INVAL_DELAY; k++) begin
      if (pipe_q[k] && (pipe_req_q[k].rearm || (pipe_req_q[k].op == OP_FILL_INVAL))
          && (pipe_req_q[k].mshr == track_q)) begin
        pipe_left = INVAL_DELAY - k;
      end
    end
  end

  // A round is a re-arm's commit and its fill. A write of the line that the
  // commit starts runs beside the fill.
  localparam int unsigned ROUND_MAX = (FILL_MAX > WRITE_BOUND) ? FILL_MAX : WRITE_BOUND;

  function automatic logic [31:0] later(logic [31:0] passes, logic [31:0] pipes,
                                        logic [31:0] rounds);
    return passes * PASS_FULL + pipes * PIPE_MAX + rounds * ROUND_MAX;
  endfunction

  // What is left of the pass in progress: its unheld cycles, and a full
  // wait for every replay still allowed to leave the register before ours
  // and for ours, less what the replay in the register has waited already
  logic [31:0] pass_left;

  assign pass_left = PASS_MAX - 32'(pass_age_q)
      + (ENDS_MAX + 1 - 32'(pass_ends_q)) * REPLAY_WAIT - 32'(replay_stall_q);

  logic [31:0] fill_left;

  always_comb begin
    if (fetch_step) begin
      fill_left = FETCH_MAX - 32'(fetch_age_q) + BEATS_PER_LINE * BEAT_MAX + QUEUE_MAX;
    end else if (beat_step) begin
      fill_left = (BEATS_PER_LINE - 32'(beats_q[track_q])) * BEAT_MAX - 32'(beat_age_q)
          + QUEUE_MAX;
    end else begin
      fill_left = QUEUE_MAX - 32'(queue_age_q);
    end
  end

  always_comb begin
    step_left   = write_left;
    free_left   = '0;
    target_left = '0;
    unique case (track_state)
      ST_FILL: begin
        step_left   = (fill_left > write_left) ? fill_left : write_left;
        free_left   = (list_count != 0) ? later(3, 3, 1) : later(1, 1, 0);
        target_left = later(2, 1, 0);
      end
      ST_PRIMARY: begin
        free_left   = later(list_count, 0, 0);
        target_left = later(1, 0, 0);
      end
      ST_INVAL: begin
        free_left   = later(2 * list_count, 1 + 2 * list_count, list_count);
        target_left = later(1, 1, 0);
      end
      ST_INVAL_WAIT: begin
        step_left   = pipe_left + write_left;
        free_left   = later(2 * list_count, 2 * list_count, list_count);
        target_left = later(1, 0, 0);
      end
      ST_REARM_WAIT: begin
        step_left   = pipe_left + write_left;
        free_left   = (list_count != 0) ? later(3, 3, 2) : later(1, 1, 1);
        target_left = later(2, 1, 1);
      end
      default: begin
        if (list_count != 0) begin
          free_left = head_rearm ? later(1, 2, 1)
                                 : ((track_alloc && track_err) ? later(1, 1, 0) : '0);
        end
      end
    endcase
    if (pass_step) begin
      step_left = write_left + ((write_left != '0) ? PASS_FULL : pass_left);
    end
    free_left   = free_left + step_left;
    target_left = target_left + step_left;
  end

`ifdef HS_FV_BOUNDS
  always_comb begin
    if (rst_ni) begin
      age_free_left : assert (!track_live || (32'(age_q) + free_left < FREE_BOUND));
      age_target_left :
      assert (!watch_q || watch_done_q
              || (track_live && (watch_mshr_q == track_q)
                  && (32'(watch_age_q) + target_left < TARGET_BOUND)));
    end
  end

  mshr_free_bound :
  assert property (@(posedge clk_i) !rst_ni || (32'(age_q) < FREE_BOUND));

  mshr_target_bound :
  assert property (@(posedge clk_i) !rst_ni || !watch_q || watch_done_q
                   || (32'(watch_age_q) < TARGET_BOUND));
`endif
`endif

  // Mutant copy on the same inputs, with its checks, for dv/mutants/prove_harness.sh
`ifdef HS_FV_GATE
  `include "hs_fv_gate.svh"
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
  cover property (@(posedge clk_i) rst_ni && merged_take && replay.from_fill && !replay.fill_error);
  error_completion_reached :
  cover property (@(posedge clk_i) rst_ni && merged_take && replay.fill_error);
  rearm_reached :
  cover property (@(posedge clk_i) rst_ni && rearm_due);
  watch_done_reached :
  cover property (@(posedge clk_i) rst_ni && watch_take);
  give_way_reached :
  cover property (@(posedge clk_i) rst_ni && replay_valid && replay_wait_i);
  held_replay_reached :
  cover property (@(posedge clk_i) rst_ni && replay_take && (replay_stall_q >= 2));
  release_reached :
  cover property (@(posedge clk_i) rst_ni && ((u_dut.release_now & u_dut.waiting_q) != '0));
  fetch_wait_reached :
  cover property (@(posedge clk_i) rst_ni && fetch_take && (fetch_stall_q != '0));
  op_wait_reached :
  cover property (@(posedge clk_i) rst_ni && fill_op_valid && fill_op_ready_i && (op_stall_q != '0));

endmodule
