// MSHR file: miss tracking, fetches, fill sequencing and replays
//
// An entry is allocated at a miss commit and holds the line, the way it fills
// and the primary request until the miss is finished. Fetches and replays are
// picked round-robin into registered ports, and fill beats stream through to
// the data array one per cycle, each looked up by its MSHR index on arrival.
// An entry frees after its fill, after a write's replay has issued, or after
// a failed fill's invalidate has committed.

module hs_mshr_file
  import hs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // State for the issue checks
    output logic     [NUM_MSHRS-1:0] mshr_valid_o,
    output hs_line_t [NUM_MSHRS-1:0] mshr_line_o,
    output logic     [NUM_MSHRS-1:0] mshr_holds_way_o,
    output hs_way_t  [NUM_MSHRS-1:0] mshr_way_o,

    // Reservation per tag bank, allocation or return at commit
    output logic [NUM_TAG_BANKS-1:0] rsv_valid_o,
    output hs_mshr_idx_t [NUM_TAG_BANKS-1:0] rsv_idx_o,
    input logic [NUM_TAG_BANKS-1:0] take_i,
    input logic [NUM_TAG_BANKS-1:0] alloc_valid_i,
    input hs_mshr_alloc_t [NUM_TAG_BANKS-1:0] alloc_i,
    input logic [NUM_TAG_BANKS-1:0] unrsv_valid_i,
    input hs_mshr_idx_t [NUM_TAG_BANKS-1:0] unrsv_i,

    // Commit record, for replays and invalidates of this file's entries
    input logic [NUM_TAG_BANKS-1:0] commit_valid_i,
    input hs_commit_t [NUM_TAG_BANKS-1:0] commit_i,

    // Fetches to the memory port and fill beats back
    output logic          fetch_valid_o,
    output hs_fetch_t     fetch_o,
    input  logic          fetch_ready_i,
    input  logic          fill_valid_i,
    input  hs_fill_beat_t fill_i,
    output logic          fill_ready_o,

    // Fill beats into the data array
    output logic        fill_op_valid_o,
    output hs_fill_op_t fill_op_o,
    input  logic        fill_op_ready_i,

    // Replays and invalidates into the tag pipeline
    output logic    replay_valid_o,
    output hs_req_t replay_o,
    input  logic    replay_ready_i,

    // Write responses for write targets that end without a replay
    output logic      bresp_valid_o,
    output hs_bresp_t bresp_o,

    output logic        err_valid_o,
    output hs_err_evt_t err_o
);

  `include "hs_assert.svh"

  localparam int unsigned FILL_FIFO_DEPTH = 2;
  localparam int unsigned FILL_OP_W = $bits(hs_fill_op_t);
  localparam int unsigned FILL_ENTRY_W = FILL_OP_W + MSHR_IDX_W + 3 + WSLOT_W;
  localparam int unsigned FILL_CNT_W = $clog2(FILL_FIFO_DEPTH + 1);
  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(BEATS_PER_LINE - 1);

  // Entry state
  logic        [NUM_MSHRS-1:0] valid_q;
  logic        [NUM_MSHRS-1:0] valid_d;
  logic        [NUM_MSHRS-1:0] reserved_q;
  logic        [NUM_MSHRS-1:0] reserved_d;
  logic        [NUM_MSHRS-1:0] alloc_q;
  logic        [NUM_MSHRS-1:0] alloc_d;
  logic        [NUM_MSHRS-1:0] fwd_q;
  logic        [NUM_MSHRS-1:0] fwd_d;
  logic        [NUM_MSHRS-1:0] err_q;
  logic        [NUM_MSHRS-1:0] err_d;
  logic        [NUM_MSHRS-1:0] fetch_pend_q;
  logic        [NUM_MSHRS-1:0] fetch_pend_d;
  logic        [NUM_MSHRS-1:0] replay_pend_q;
  logic        [NUM_MSHRS-1:0] replay_pend_d;
  logic        [NUM_MSHRS-1:0] inval_wait_q;
  logic        [NUM_MSHRS-1:0] inval_wait_d;
  hs_line_t    [NUM_MSHRS-1:0] line_q;
  hs_line_t    [NUM_MSHRS-1:0] line_d;
  hs_way_t     [NUM_MSHRS-1:0] way_q;
  hs_way_t     [NUM_MSHRS-1:0] way_d;
  hs_wbb_idx_t [NUM_MSHRS-1:0] fwd_idx_q;
  hs_wbb_idx_t [NUM_MSHRS-1:0] fwd_idx_d;
  hs_wbb_idx_t [NUM_MSHRS-1:0] around_idx_q;
  hs_wbb_idx_t [NUM_MSHRS-1:0] around_idx_d;
  // Both tag banks can allocate in one cycle while the fill and replay paths
  // read, so the primary requests stay in flip-flops although they pass the
  // 4,096 bits at which arrays go on macros.
  hs_req_t     [NUM_MSHRS-1:0] primary_q;
  hs_req_t     [NUM_MSHRS-1:0] primary_d;

  // Reservations
  logic        [NUM_MSHRS-1:0] busy;

  assign busy = valid_q | reserved_q;

  hs_offer #(
      .NUM_ENTRIES(NUM_MSHRS),
      .NUM_PORTS  (NUM_TAG_BANKS)
  ) u_rsv (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .busy_i (busy),
      .take_i (take_i),
      .valid_o(rsv_valid_o),
      .idx_o  (rsv_idx_o)
  );

  // Fetch selection
  logic         fetch_valid_q;
  hs_fetch_t    fetch_q;
  logic         fetch_grant_valid;
  hs_mshr_idx_t fetch_grant_idx;
  logic         fetch_load;

  hs_rr_arb #(
      .NUM_REQ(NUM_MSHRS)
  ) u_fetch_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (fetch_pend_q),
      .take_i (fetch_load),
      .valid_o(fetch_grant_valid),
      .idx_o  (fetch_grant_idx)
  );

  assign fetch_load = fetch_grant_valid && (!fetch_valid_q || fetch_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_valid_q <= 1'b0;
      fetch_q       <= '0;
    end else begin
      if (fetch_load) begin
        fetch_valid_q   <= 1'b1;
        fetch_q.mshr    <= fetch_grant_idx;
        fetch_q.line    <= line_q[fetch_grant_idx];
        fetch_q.fwd     <= fwd_q[fetch_grant_idx];
        fetch_q.fwd_idx <= fwd_idx_q[fetch_grant_idx];
      end else if (fetch_ready_i) begin
        fetch_valid_q <= 1'b0;
      end
    end
  end

  assign fetch_valid_o = fetch_valid_q;
  assign fetch_o       = fetch_q;

  // Fill beat lookup
  hs_mshr_idx_t fill_idx;
  logic         fill_take;
  logic         fill_err;
  logic         fill_err_any;
  logic         fill_last;
  logic         fill_write_like;
  logic         fill_atomic;
  logic         fill_around;
  logic         fill_returns;
  hs_fill_op_t  fill_op_in;
  logic         done_replay_in;
  logic         done_free_in;
  logic         done_bresp_in;

  assign fill_idx        = fill_i.mshr;
  assign fill_take       = fill_valid_i && fill_ready_o;
  assign fill_err        = (fill_i.resp == RESP_SLVERR) || (fill_i.resp == RESP_DECERR);
  assign fill_err_any    = err_q[fill_idx] || fill_err;
  assign fill_last       = (fill_i.beat == LAST_BEAT);
  assign fill_write_like = (primary_q[fill_idx].op != OP_READ);
  assign fill_atomic     = (primary_q[fill_idx].op == OP_ATOMIC);
  assign fill_around     = fill_atomic && !alloc_q[fill_idx];
  assign fill_returns    = fill_atomic && atomic_returns(primary_q[fill_idx].atomic.kind);

  // Once a beat has failed, it and every later beat of the fill skip the
  // array and answer SLVERR. Earlier beats have already gone out as OKAY.
  // An atomic that allocated gets its SLVERR beat with the last fill beat,
  // and one without a way is computed on its beat and written around.
  always_comb begin
    fill_op_in = '0;
    fill_op_in.set = line_q[fill_idx][SET_W-1:0];
    fill_op_in.way = way_q[fill_idx];
    fill_op_in.beat = fill_i.beat;
    fill_op_in.write = alloc_q[fill_idx] && !fill_err_any;
    fill_op_in.to_rdb = ((primary_q[fill_idx].op == OP_READ) || (fill_returns && fill_around))
        && primary_q[fill_idx].beats[fill_i.beat];
    fill_op_in.to_rdb |= fill_returns && !fill_around && fill_last && fill_err_any;
    fill_op_in.rdb_row = primary_q[fill_idx].rdb_row[fill_i.beat];
    fill_op_in.resp = fill_err_any ? RESP_SLVERR : RESP_OKAY;
    fill_op_in.data = fill_i.data;
    fill_op_in.around = fill_around;
    fill_op_in.alu = fill_around && primary_q[fill_idx].beats[fill_i.beat];
    fill_op_in.wbb = around_idx_q[fill_idx];
    fill_op_in.wslot = primary_q[fill_idx].wslot;
    fill_op_in.atomic = primary_q[fill_idx].atomic;
  end

  // What the last beat finishes: a write or a failed allocating fill replays,
  // anything else frees. A failed write also gets its SLVERR response, except
  // an atomic written around, which the data array answers.
  assign done_replay_in = fill_last && alloc_q[fill_idx] && (fill_err_any || fill_write_like);
  assign done_free_in   = fill_last && !done_replay_in;
  assign done_bresp_in  = fill_last && fill_err_any && fill_write_like && !fill_around;

  // Fill beats to the data array
  logic         [FILL_ENTRY_W-1:0] fill_fifo_in;
  logic         [FILL_ENTRY_W-1:0] fill_fifo_out;
  logic                            fill_fifo_empty;
  logic                            fill_fifo_full;
  logic         [  FILL_CNT_W-1:0] fill_fifo_count;
  logic                            fill_pop;
  hs_fill_op_t                     done_op;
  hs_mshr_idx_t                    done_idx;
  logic                            done_replay;
  logic                            done_free;
  logic                            done_bresp;
  hs_wslot_t                       done_wslot;

  assign fill_fifo_in = {
    fill_op_in, fill_idx, done_replay_in, done_free_in, done_bresp_in, primary_q[fill_idx].wslot
  };

  hs_fifo #(
      .T    (logic [FILL_ENTRY_W-1:0]),
      .DEPTH(FILL_FIFO_DEPTH)
  ) u_fill_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (fill_take),
      .data_i (fill_fifo_in),
      .pop_i  (fill_pop),
      .data_o (fill_fifo_out),
      .empty_o(fill_fifo_empty),
      .full_o (fill_fifo_full),
      .count_o(fill_fifo_count)
  );

  assign {done_op, done_idx, done_replay, done_free, done_bresp, done_wslot} = fill_fifo_out;

  assign fill_ready_o = !fill_fifo_full;
  assign fill_op_valid_o = !fill_fifo_empty;
  assign fill_op_o = done_op;
  assign fill_pop = fill_op_valid_o && fill_op_ready_i;

  // Replay selection
  logic         replay_valid_q;
  hs_req_t      replay_q;
  logic         replay_grant_valid;
  hs_mshr_idx_t replay_grant_idx;
  logic         replay_load;
  logic         replay_fire;
  logic         replay_is_inval;
  hs_req_t      replay_next;

  hs_rr_arb #(
      .NUM_REQ(NUM_MSHRS)
  ) u_replay_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (replay_pend_q),
      .take_i (replay_load),
      .valid_o(replay_grant_valid),
      .idx_o  (replay_grant_idx)
  );

  assign replay_load     = replay_grant_valid && (!replay_valid_q || replay_ready_i);
  assign replay_fire     = replay_valid_q && replay_ready_i;
  assign replay_is_inval = (replay_q.op == OP_FILL_INVAL);

  // A failed fill replays as its own invalidate, which moves no data
  always_comb begin
    replay_next        = primary_q[replay_grant_idx];
    replay_next.line   = line_q[replay_grant_idx];
    replay_next.replay = 1'b1;
    replay_next.mshr   = replay_grant_idx;
    if (err_q[replay_grant_idx]) begin
      replay_next.op        = OP_FILL_INVAL;
      replay_next.beats     = '0;
      replay_next.full_line = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_valid_q <= 1'b0;
      replay_q       <= '0;
    end else begin
      if (replay_load) begin
        replay_valid_q <= 1'b1;
        replay_q       <= replay_next;
      end else if (replay_ready_i) begin
        replay_valid_q <= 1'b0;
      end
    end
  end

  assign replay_valid_o = replay_valid_q;
  assign replay_o       = replay_q;

  // Entry updates
  always_comb begin
    valid_d       = valid_q;
    reserved_d    = reserved_q;
    alloc_d       = alloc_q;
    fwd_d         = fwd_q;
    err_d         = err_q;
    fetch_pend_d  = fetch_pend_q;
    replay_pend_d = replay_pend_q;
    inval_wait_d  = inval_wait_q;
    line_d        = line_q;
    way_d         = way_q;
    fwd_idx_d     = fwd_idx_q;
    around_idx_d  = around_idx_q;
    primary_d     = primary_q;

    for (int unsigned b = 0; b < NUM_TAG_BANKS; b++) begin
      if (take_i[b]) begin
        reserved_d[rsv_idx_o[b]] = 1'b1;
      end
      if (unrsv_valid_i[b]) begin
        reserved_d[unrsv_i[b]] = 1'b0;
      end
      if (alloc_valid_i[b]) begin
        reserved_d[alloc_i[b].idx]    = 1'b0;
        valid_d[alloc_i[b].idx]       = 1'b1;
        alloc_d[alloc_i[b].idx]       = alloc_i[b].alloc;
        fwd_d[alloc_i[b].idx]         = alloc_i[b].fwd;
        err_d[alloc_i[b].idx]         = 1'b0;
        fetch_pend_d[alloc_i[b].idx]  = 1'b1;
        replay_pend_d[alloc_i[b].idx] = 1'b0;
        inval_wait_d[alloc_i[b].idx]  = 1'b0;
        line_d[alloc_i[b].idx]        = alloc_i[b].line;
        way_d[alloc_i[b].idx]         = alloc_i[b].way;
        fwd_idx_d[alloc_i[b].idx]     = alloc_i[b].fwd_idx;
        around_idx_d[alloc_i[b].idx]  = alloc_i[b].wbb;
        primary_d[alloc_i[b].idx]     = alloc_i[b].primary;
      end
    end

    if (fetch_load) begin
      fetch_pend_d[fetch_grant_idx] = 1'b0;
    end

    if (fill_take && fill_err) begin
      err_d[fill_idx] = 1'b1;
    end

    if (fill_pop && done_free) begin
      valid_d[done_idx] = 1'b0;
    end
    if (fill_pop && done_replay) begin
      replay_pend_d[done_idx] = 1'b1;
    end

    if (replay_load) begin
      replay_pend_d[replay_grant_idx] = 1'b0;
    end
    if (replay_fire) begin
      if (replay_is_inval) begin
        inval_wait_d[replay_q.mshr] = 1'b1;
      end else begin
        valid_d[replay_q.mshr] = 1'b0;
      end
    end

    for (int unsigned b = 0; b < NUM_TAG_BANKS; b++) begin
      if (commit_valid_i[b] && commit_i[b].replay && (commit_i[b].op == OP_FILL_INVAL)) begin
        valid_d[commit_i[b].mshr]      = 1'b0;
        inval_wait_d[commit_i[b].mshr] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q       <= '0;
      reserved_q    <= '0;
      alloc_q       <= '0;
      fwd_q         <= '0;
      err_q         <= '0;
      fetch_pend_q  <= '0;
      replay_pend_q <= '0;
      inval_wait_q  <= '0;
      line_q        <= '0;
      way_q         <= '0;
      fwd_idx_q     <= '0;
      around_idx_q  <= '0;
      primary_q     <= '0;
    end else begin
      valid_q       <= valid_d;
      reserved_q    <= reserved_d;
      alloc_q       <= alloc_d;
      fwd_q         <= fwd_d;
      err_q         <= err_d;
      fetch_pend_q  <= fetch_pend_d;
      replay_pend_q <= replay_pend_d;
      inval_wait_q  <= inval_wait_d;
      line_q        <= line_d;
      way_q         <= way_d;
      fwd_idx_q     <= fwd_idx_d;
      around_idx_q  <= around_idx_d;
      primary_q     <= primary_d;
    end
  end

  assign mshr_valid_o     = valid_q;
  assign mshr_line_o      = line_q;
  assign mshr_holds_way_o = valid_q & alloc_q;
  assign mshr_way_o       = way_q;

  // Write responses and error log
  logic        bresp_valid_q;
  hs_bresp_t   bresp_q;
  logic        err_valid_q;
  hs_err_evt_t err_evt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bresp_valid_q <= 1'b0;
      bresp_q       <= '0;
      err_valid_q   <= 1'b0;
      err_evt_q     <= '0;
    end else begin
      bresp_valid_q <= fill_pop && done_bresp;
      if (fill_pop && done_bresp) begin
        bresp_q.slot <= done_wslot;
        bresp_q.resp <= RESP_SLVERR;
      end

      err_valid_q <= fill_take && fill_err && !err_q[fill_idx];
      if (fill_take && fill_err && !err_q[fill_idx]) begin
        err_evt_q.kind <= ERR_FILL;
        err_evt_q.set  <= line_q[fill_idx][SET_W-1:0];
        err_evt_q.way  <= way_q[fill_idx];
        err_evt_q.beat <= fill_i.beat;
        err_evt_q.line <= line_q[fill_idx];
      end
    end
  end

  assign bresp_valid_o = bresp_valid_q;
  assign bresp_o       = bresp_q;
  assign err_valid_o   = err_valid_q;
  assign err_o         = err_evt_q;

  // Only the invalidate commits of this file are read from the record
  logic unused_commit;
  assign unused_commit = ^{commit_i, fill_fifo_count};

  // Reservations and allocation
  for (genvar b = 0; b < NUM_TAG_BANKS; b++) begin : g_bank_checks
    `HS_ASSERT(alloc_reserved, alloc_valid_i[b] |-> reserved_q[alloc_i[b].idx])
    `HS_ASSERT(unrsv_reserved, unrsv_valid_i[b] |-> reserved_q[unrsv_i[b]])
    `HS_ASSERT(alloc_or_unrsv, !(alloc_valid_i[b] && unrsv_valid_i[b]))
    `HS_ASSERT(write_allocates,
               (alloc_valid_i[b] && (alloc_i[b].primary.op == OP_WRITE)) |-> alloc_i[b].alloc)
    `HS_ASSERT(inval_commit_waits,
               (commit_valid_i[b] && commit_i[b].replay && (commit_i[b].op == OP_FILL_INVAL))
               |-> inval_wait_q[commit_i[b].mshr])
    `HS_ASSERT_KNOWN(alloc_valid_known, alloc_valid_i[b])
    `HS_ASSERT_KNOWN(take_known, take_i[b])

`ifndef HS_NO_ASSERT
    // No two MSHRs hold one line
    logic [NUM_MSHRS-1:0] line_held;
    always_comb begin
      for (int unsigned m = 0; m < NUM_MSHRS; m++) begin
        line_held[m] = valid_q[m] && (line_q[m] == alloc_i[b].line);
      end
    end
    `HS_ASSERT(line_unique, alloc_valid_i[b] |-> (line_held == '0))
`endif
  end

  `HS_ASSERT(alloc_lines_differ,
             (alloc_valid_i == '1) |-> (alloc_i[0].line != alloc_i[NUM_TAG_BANKS-1].line))

  // Fill beats arrive only for entries whose fetch has gone out
  `HS_ASSERT(
      fill_for_fetched,
      fill_valid_i |-> (valid_q[fill_idx] && !fetch_pend_q[fill_idx] && !replay_pend_q[fill_idx] && !inval_wait_q[fill_idx]))

  // Handshakes
  `HS_ASSERT(fetch_held, (fetch_valid_o && !fetch_ready_i) |=> (fetch_valid_o && $stable(fetch_o)))
  `HS_ASSERT(fill_held, (fill_valid_i && !fill_ready_o) |=> (fill_valid_i && $stable(fill_i)))
  `HS_ASSERT(fill_op_held, (fill_op_valid_o && !fill_op_ready_i) |=> (fill_op_valid_o && $stable
                           (fill_op_o)))
  `HS_ASSERT(replay_held, (replay_valid_o && !replay_ready_i) |=> (replay_valid_o && $stable
                          (replay_o)))
  `HS_ASSERT_KNOWN(fetch_ready_known, fetch_ready_i)
  `HS_ASSERT_KNOWN(fill_valid_known, fill_valid_i)
  `HS_ASSERT_KNOWN(fill_op_ready_known, fill_op_ready_i)
  `HS_ASSERT_KNOWN(replay_ready_known, replay_ready_i)

endmodule
