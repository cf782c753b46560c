// MSHR file: miss tracking, merged targets, fetches, fills and replays
//
// An entry is allocated at a miss commit and holds the line, the way it fills
// and the primary request, and every later request to the line is appended
// to its target list. Fill beats stream through to the data array. A fill
// without a way that serves reads keeps its first beat until the second is
// good, then holds the second while both go to the served reads' rows. After
// the fill the entry replays, serves or fails its targets one at a time from
// the list head, re-arms itself when a target needs another fetch, and frees
// once no target is left.
//
// mshr_full_o[m] is registered and counts the primary as one of the
// MSHR_TARGETS targets for as long as m is live, so the list holds at most
// MSHR_TARGETS - 1 appended targets. Appends of earlier cycles are counted.

module hs_mshr_file
  import hs_pkg::*;
  import hs_mshr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // State for the issue checks
    output logic     [NUM_MSHRS-1:0] mshr_valid_o,
    output hs_line_t [NUM_MSHRS-1:0] mshr_line_o,
    output logic     [NUM_MSHRS-1:0] mshr_holds_way_o,
    output hs_way_t  [NUM_MSHRS-1:0] mshr_way_o,
    output logic     [NUM_MSHRS-1:0] mshr_full_o,

    // Reservation per tag bank, allocation or return at commit
    output logic [NUM_TAG_BANKS-1:0] rsv_valid_o,
    output hs_mshr_idx_t [NUM_TAG_BANKS-1:0] rsv_idx_o,
    input logic [NUM_TAG_BANKS-1:0] take_i,
    input logic [NUM_TAG_BANKS-1:0] alloc_valid_i,
    input hs_mshr_alloc_t [NUM_TAG_BANKS-1:0] alloc_i,
    input logic [NUM_TAG_BANKS-1:0] unrsv_valid_i,
    input hs_mshr_idx_t [NUM_TAG_BANKS-1:0] unrsv_i,

    // Targets appended at issue
    input logic       [NUM_TAG_BANKS-1:0] append_valid_i,
    input hs_append_t [NUM_TAG_BANKS-1:0] append_i,

    // Commit record, for the invalidates and re-arms of this file's entries
    input logic [NUM_TAG_BANKS-1:0] commit_valid_i,
    input hs_commit_t [NUM_TAG_BANKS-1:0] commit_i,

    // Fetches to the memory port and fill beats back
    output logic          fetch_valid_o,
    output hs_fetch_t     fetch_o,
    input  logic          fetch_ready_i,
    input  logic          fill_valid_i,
    input  hs_fill_beat_t fill_i,
    output logic          fill_ready_o,

    // Fill beats and copies into the data array
    output logic        fill_op_valid_o,
    output hs_fill_op_t fill_op_o,
    input  logic        fill_op_ready_i,

    // Replays and invalidates into the tag pipeline
    output logic    replay_valid_o,
    output hs_req_t replay_o,
    input  logic    replay_ready_i,

    // Write responses for write primaries whose fill failed
    output logic      bresp_valid_o,
    output hs_bresp_t bresp_o,

    output logic        err_valid_o,
    output hs_err_evt_t err_o
);

  `include "hs_assert.svh"

  localparam int unsigned COUNT_W = $clog2(MSHR_TARGETS + 1);
  localparam int unsigned BANK_W = $clog2(NUM_TAG_BANKS);

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [BANK_W-1:0] bank_t;

  // Entry state
  logic           [NUM_MSHRS-1:0] valid_q;
  logic           [NUM_MSHRS-1:0] valid_d;
  logic           [NUM_MSHRS-1:0] reserved_q;
  logic           [NUM_MSHRS-1:0] reserved_d;
  logic           [NUM_MSHRS-1:0] alloc_q;
  logic           [NUM_MSHRS-1:0] alloc_d;
  logic           [NUM_MSHRS-1:0] fwd_q;
  logic           [NUM_MSHRS-1:0] fwd_d;
  logic           [NUM_MSHRS-1:0] err_q;
  logic           [NUM_MSHRS-1:0] err_d;
  logic           [NUM_MSHRS-1:0] fetch_pend_q;
  logic           [NUM_MSHRS-1:0] fetch_pend_d;
  logic           [NUM_MSHRS-1:0] in_flight_q;
  logic           [NUM_MSHRS-1:0] in_flight_d;
  hs_mshr_state_e [NUM_MSHRS-1:0] state_q;
  hs_mshr_state_e [NUM_MSHRS-1:0] state_d;
  count_t         [NUM_MSHRS-1:0] fill_targets_q;
  count_t         [NUM_MSHRS-1:0] fill_targets_d;
  count_t         [NUM_MSHRS-1:0] serve_q;
  count_t         [NUM_MSHRS-1:0] serve_d;
  count_t         [NUM_MSHRS-1:0] err_left_q;
  count_t         [NUM_MSHRS-1:0] err_left_d;
  hs_line_t       [NUM_MSHRS-1:0] line_q;
  hs_line_t       [NUM_MSHRS-1:0] line_d;
  hs_way_t        [NUM_MSHRS-1:0] way_q;
  hs_way_t        [NUM_MSHRS-1:0] way_d;
  hs_wbb_idx_t    [NUM_MSHRS-1:0] fwd_idx_q;
  hs_wbb_idx_t    [NUM_MSHRS-1:0] fwd_idx_d;
  hs_wbb_idx_t    [NUM_MSHRS-1:0] around_idx_q;
  hs_wbb_idx_t    [NUM_MSHRS-1:0] around_idx_d;
  // Both tag banks can allocate in one cycle while the fill and replay paths
  // read, so the primary requests stay in flip-flops although they pass the
  // 4,096 bits at which arrays go on macros.
  hs_req_t        [NUM_MSHRS-1:0] primary_q;
  hs_req_t        [NUM_MSHRS-1:0] primary_d;

  // Reservations
  logic           [NUM_MSHRS-1:0] busy;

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

  // Appends of this cycle per entry
  logic [NUM_MSHRS-1:0] append_now;

  always_comb begin
    append_now = '0;
    for (int unsigned b = 0; b < NUM_TAG_BANKS; b++) begin
      if (append_valid_i[b]) begin
        append_now[append_i[b].mshr] = 1'b1;
      end
    end
  end

  // Target lists
  logic         [NUM_TAG_BANKS-1:0] ram_read;
  hs_mshr_idx_t [NUM_TAG_BANKS-1:0] ram_read_mshr;
  count_t       [NUM_TAG_BANKS-1:0] ram_read_offset;
  hs_target_t   [NUM_TAG_BANKS-1:0] target_data;
  logic                             pop;
  hs_mshr_idx_t                     pop_mshr;
  hs_mshr_idx_t                     fill_idx;
  count_t                           fill_lead;
  count_t       [    NUM_MSHRS-1:0] list_count;

  hs_mshr_targets u_targets (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .append_valid_i(append_valid_i),
      .append_i      (append_i),
      .read_valid_i  (ram_read),
      .read_mshr_i   (ram_read_mshr),
      .read_offset_i (ram_read_offset),
      .read_data_o   (target_data),
      .pop_valid_i   (pop),
      .pop_mshr_i    (pop_mshr),
      .lead_mshr_i   (fill_idx),
      .lead_reads_o  (fill_lead),
      .count_o       (list_count),
      .full_o        (mshr_full_o)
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

  // Fill path
  logic                             fill_count;
  count_t                           fill_serve_count;
  logic                             fill_fail;
  logic                             fill_done;
  hs_mshr_idx_t                     fill_done_mshr;
  logic                             walk_read;
  bank_t                            walk_bank;
  count_t                           walk_offset;
  logic                             walk_hold;
  logic         [NUM_TAG_BANKS-1:0] port_held;

  assign fill_idx = fill_i.mshr;

  hs_mshr_fill u_fill (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .fill_valid_i      (fill_valid_i),
      .fill_i            (fill_i),
      .fill_ready_o      (fill_ready_o),
      .entry_alloc_i     (alloc_q[fill_idx]),
      .entry_err_i       (err_q[fill_idx]),
      .entry_serve_i     (serve_q[fill_idx]),
      .entry_line_i      (line_q[fill_idx]),
      .entry_way_i       (way_q[fill_idx]),
      .entry_around_idx_i(around_idx_q[fill_idx]),
      .entry_primary_i   (primary_q[fill_idx]),
      .lead_reads_i      (fill_lead),
      .count_o           (fill_count),
      .serve_count_o     (fill_serve_count),
      .fail_o            (fill_fail),
      .done_o            (fill_done),
      .done_mshr_o       (fill_done_mshr),
      .walk_read_o       (walk_read),
      .walk_bank_o       (walk_bank),
      .walk_offset_o     (walk_offset),
      .walk_hold_o       (walk_hold),
      .target_i          (target_data),
      .port_held_i       (port_held),
      .fill_op_valid_o   (fill_op_valid_o),
      .fill_op_o         (fill_op_o),
      .fill_op_ready_i   (fill_op_ready_i),
      .bresp_valid_o     (bresp_valid_o),
      .bresp_o           (bresp_o),
      .err_valid_o       (err_valid_o),
      .err_o             (err_o)
  );

  // Replay selection. Each MSHR offers the next target of its list, in the
  // order served reads, error completions, replays into the filled way, or
  // else one re-arm at a time.
  logic            [NUM_MSHRS-1:0] replay_req;
  hs_replay_kind_e [NUM_MSHRS-1:0] replay_kind;
  logic                            pick;
  hs_mshr_idx_t                    pick_mshr;
  hs_replay_kind_e                 pick_kind;
  bank_t                           pick_bank;
  logic                            replay_fire;
  hs_mshr_idx_t                    fire_mshr;
  hs_replay_kind_e                 fire_kind;

  always_comb begin
    for (int unsigned m = 0; m < NUM_MSHRS; m++) begin
      replay_req[m] = valid_q[m] && !in_flight_q[m]
          && ((state_q[m] == ST_PRIMARY) || (state_q[m] == ST_INVAL)
              || ((state_q[m] == ST_LIST) && (list_count[m] != '0)));
      if (state_q[m] == ST_PRIMARY) begin
        replay_kind[m] = KIND_PRIMARY;
      end else if (state_q[m] == ST_INVAL) begin
        replay_kind[m] = KIND_INVAL;
      end else if (serve_q[m] != '0) begin
        replay_kind[m] = KIND_SERVED;
      end else if (err_left_q[m] != '0) begin
        replay_kind[m] = KIND_ERROR;
      end else if (alloc_q[m] && !err_q[m]) begin
        replay_kind[m] = KIND_MERGED;
      end else begin
        replay_kind[m] = KIND_REARM;
      end
    end
  end

  hs_mshr_replay u_replay (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .req_i         (replay_req),
      .kind_i        (replay_kind),
      .line_i        (line_q),
      .primary_i     (primary_q),
      .hold_i        (walk_hold),
      .pick_o        (pick),
      .pick_mshr_o   (pick_mshr),
      .pick_kind_o   (pick_kind),
      .pick_bank_o   (pick_bank),
      .target_i      (target_data),
      .port_held_o   (port_held),
      .replay_valid_o(replay_valid_o),
      .replay_o      (replay_o),
      .replay_ready_i(replay_ready_i),
      .fire_o        (replay_fire),
      .fire_mshr_o   (fire_mshr),
      .fire_kind_o   (fire_kind)
  );

  assign pop      = pick && (state_q[pick_mshr] == ST_LIST);
  assign pop_mshr = pick_mshr;

  // RAM reads: the copy walk first, else a list head
  for (genvar b = 0; b < NUM_TAG_BANKS; b++) begin : g_ram_read
    assign ram_read[b] = (walk_read && (walk_bank == bank_t'(b)))
        || (pop && (pick_bank == bank_t'(b)));
    assign ram_read_mshr[b] = walk_read ? fill_idx : pick_mshr;
    assign ram_read_offset[b] = walk_read ? walk_offset : '0;
  end

  // What a re-arm's commit asks of its MSHR. The commit reports every
  // re-arm, so one that failed on a tag error or was written around has
  // simply finished its target.
  logic [NUM_TAG_BANKS-1:0] rearm_fetch;
  logic [NUM_TAG_BANKS-1:0] rearm_fills_way;

  for (genvar b = 0; b < NUM_TAG_BANKS; b++) begin : g_rearm
    logic rearm_ok;
    logic rearm_write;
    assign rearm_ok = (commit_i[b].resp == RESP_OKAY);
    assign rearm_write = (alloc_i[b].primary.op == OP_WRITE);
    assign rearm_fetch[b] = rearm_ok
        && (!rearm_write || (alloc_i[b].alloc && !alloc_i[b].primary.full_line));
    assign rearm_fills_way[b] = rearm_ok && rearm_write && alloc_i[b].alloc
        && alloc_i[b].primary.full_line;
  end

  // Entry updates. Every point at which an entry finishes a step marks it in
  // step, and the last loop moves it on from its updated state.
  logic [NUM_MSHRS-1:0] step;
  logic [NUM_MSHRS-1:0] free;

  always_comb begin
    valid_d        = valid_q;
    reserved_d     = reserved_q;
    alloc_d        = alloc_q;
    fwd_d          = fwd_q;
    err_d          = err_q;
    fetch_pend_d   = fetch_pend_q;
    in_flight_d    = in_flight_q;
    state_d        = state_q;
    fill_targets_d = fill_targets_q;
    serve_d        = serve_q;
    err_left_d     = err_left_q;
    line_d         = line_q;
    way_d          = way_q;
    fwd_idx_d      = fwd_idx_q;
    around_idx_d   = around_idx_q;
    primary_d      = primary_q;
    step           = '0;
    free           = '0;

    // Reservations and new misses
    for (int unsigned b = 0; b < NUM_TAG_BANKS; b++) begin
      if (take_i[b]) begin
        reserved_d[rsv_idx_o[b]] = 1'b1;
      end
      if (unrsv_valid_i[b]) begin
        reserved_d[unrsv_i[b]] = 1'b0;
      end
      if (alloc_valid_i[b] && !alloc_i[b].rearm) begin
        reserved_d[alloc_i[b].idx]     = 1'b0;
        valid_d[alloc_i[b].idx]        = 1'b1;
        alloc_d[alloc_i[b].idx]        = alloc_i[b].alloc;
        fwd_d[alloc_i[b].idx]          = alloc_i[b].fwd;
        err_d[alloc_i[b].idx]          = 1'b0;
        fetch_pend_d[alloc_i[b].idx]   = 1'b1;
        in_flight_d[alloc_i[b].idx]    = 1'b0;
        state_d[alloc_i[b].idx]        = ST_FILL;
        fill_targets_d[alloc_i[b].idx] = '0;
        serve_d[alloc_i[b].idx]        = '0;
        err_left_d[alloc_i[b].idx]     = '0;
        line_d[alloc_i[b].idx]         = alloc_i[b].line;
        way_d[alloc_i[b].idx]          = alloc_i[b].way;
        fwd_idx_d[alloc_i[b].idx]      = alloc_i[b].fwd_idx;
        around_idx_d[alloc_i[b].idx]   = alloc_i[b].wbb;
        primary_d[alloc_i[b].idx]      = alloc_i[b].primary;
      end
    end

    if (fetch_load) begin
      fetch_pend_d[fetch_grant_idx] = 1'b0;
    end

    // Targets of the fill, counted at its first beat
    if (fill_count) begin
      fill_targets_d[fill_idx] = list_count[fill_idx];
      serve_d[fill_idx]        = fill_serve_count;
    end
    if (fill_fail) begin
      err_d[fill_idx]   = 1'b1;
      serve_d[fill_idx] = '0;
    end

    // Fill done, both beats queued to the data array
    if (fill_done) begin
      if (alloc_q[fill_done_mshr] && !err_q[fill_done_mshr]
          && (primary_q[fill_done_mshr].op != OP_READ)) begin
        state_d[fill_done_mshr] = ST_PRIMARY;
      end else begin
        if (err_q[fill_done_mshr]) begin
          err_left_d[fill_done_mshr] = fill_targets_q[fill_done_mshr] - serve_q[fill_done_mshr];
        end
        step[fill_done_mshr] = 1'b1;
      end
    end

    // Replays picked and issued
    if (pick) begin
      in_flight_d[pick_mshr] = 1'b1;
      unique case (pick_kind)
        KIND_SERVED: serve_d[pick_mshr] = serve_q[pick_mshr] - 1'b1;
        KIND_ERROR: err_left_d[pick_mshr] = err_left_q[pick_mshr] - 1'b1;
        KIND_INVAL: state_d[pick_mshr] = ST_INVAL_WAIT;
        KIND_REARM: state_d[pick_mshr] = ST_REARM_WAIT;
        default: ;
      endcase
    end
    if (replay_fire) begin
      in_flight_d[fire_mshr] = 1'b0;
      if ((fire_kind != KIND_INVAL) && (fire_kind != KIND_REARM)) begin
        step[fire_mshr] = 1'b1;
      end
    end

    // Commits of invalidates and re-arms. Served reads and error completions
    // can still be committing when the re-arm behind them leaves, and only a
    // re-arm commits merged and not from the fill in that state. A re-arm
    // that does not allocate (written around, or an error response) has
    // finished its target.
    for (int unsigned b = 0; b < NUM_TAG_BANKS; b++) begin
      if (commit_valid_i[b] && commit_i[b].replay) begin
        if (commit_i[b].op == OP_FILL_INVAL) begin
          alloc_d[commit_i[b].mshr] = 1'b0;
          step[commit_i[b].mshr]    = 1'b1;
        end else if ((state_q[commit_i[b].mshr] == ST_REARM_WAIT) && commit_i[b].merged
                     && !commit_i[b].from_fill) begin
          if (alloc_valid_i[b] && alloc_i[b].rearm && rearm_fetch[b]) begin
            alloc_d[alloc_i[b].idx]      = alloc_i[b].alloc;
            fwd_d[alloc_i[b].idx]        = alloc_i[b].fwd;
            err_d[alloc_i[b].idx]        = 1'b0;
            way_d[alloc_i[b].idx]        = alloc_i[b].way;
            fwd_idx_d[alloc_i[b].idx]    = alloc_i[b].fwd_idx;
            around_idx_d[alloc_i[b].idx] = alloc_i[b].wbb;
            primary_d[alloc_i[b].idx]    = alloc_i[b].primary;
            fetch_pend_d[alloc_i[b].idx] = 1'b1;
            state_d[alloc_i[b].idx]      = ST_FILL;
          end else if (alloc_valid_i[b] && alloc_i[b].rearm && rearm_fills_way[b]) begin
            // A full-line write has written its way at commit and needs no fill
            alloc_d[alloc_i[b].idx]   = 1'b1;
            err_d[alloc_i[b].idx]     = 1'b0;
            way_d[alloc_i[b].idx]     = alloc_i[b].way;
            primary_d[alloc_i[b].idx] = alloc_i[b].primary;
            step[alloc_i[b].idx]      = 1'b1;
          end else begin
            alloc_d[commit_i[b].mshr] = 1'b0;
            err_d[commit_i[b].mshr] = 1'b0;
            step[commit_i[b].mshr] = 1'b1;
          end
        end
      end
    end

    // Next step, or free once no target is left and none arrives
    for (int unsigned m = 0; m < NUM_MSHRS; m++) begin
      if (step[m]) begin
        if ((serve_d[m] != '0) || (err_left_d[m] != '0)) begin
          state_d[m] = ST_LIST;
        end else if (alloc_d[m] && err_d[m]) begin
          state_d[m] = ST_INVAL;
        end else if ((list_count[m] == '0) && !append_now[m]) begin
          free[m]    = 1'b1;
          valid_d[m] = 1'b0;
        end else begin
          state_d[m] = ST_LIST;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q        <= '0;
      reserved_q     <= '0;
      alloc_q        <= '0;
      fwd_q          <= '0;
      err_q          <= '0;
      fetch_pend_q   <= '0;
      in_flight_q    <= '0;
      state_q        <= {NUM_MSHRS{ST_FILL}};
      fill_targets_q <= '0;
      serve_q        <= '0;
      err_left_q     <= '0;
      line_q         <= '0;
      way_q          <= '0;
      fwd_idx_q      <= '0;
      around_idx_q   <= '0;
      primary_q      <= '0;
    end else begin
      valid_q        <= valid_d;
      reserved_q     <= reserved_d;
      alloc_q        <= alloc_d;
      fwd_q          <= fwd_d;
      err_q          <= err_d;
      fetch_pend_q   <= fetch_pend_d;
      in_flight_q    <= in_flight_d;
      state_q        <= state_d;
      fill_targets_q <= fill_targets_d;
      serve_q        <= serve_d;
      err_left_q     <= err_left_d;
      line_q         <= line_d;
      way_q          <= way_d;
      fwd_idx_q      <= fwd_idx_d;
      around_idx_q   <= around_idx_d;
      primary_q      <= primary_d;
    end
  end

  assign mshr_valid_o     = valid_q;
  assign mshr_line_o      = line_q;
  assign mshr_holds_way_o = valid_q & alloc_q;
  assign mshr_way_o       = way_q;

  // Only the invalidate and re-arm commits of this file are read
  logic unused_commit;
  assign unused_commit = ^{commit_i, free};

  // Reservations, allocation and appends
  for (genvar b = 0; b < NUM_TAG_BANKS; b++) begin : g_bank_checks
    `HS_ASSERT(alloc_reserved,
               (alloc_valid_i[b] && !alloc_i[b].rearm) |-> reserved_q[alloc_i[b].idx])
    `HS_ASSERT(rearm_awaited,
               (alloc_valid_i[b] && alloc_i[b].rearm)
               |-> (valid_q[alloc_i[b].idx] && (state_q[alloc_i[b].idx] == ST_REARM_WAIT)
                    && commit_valid_i[b] && commit_i[b].replay
                    && (commit_i[b].mshr == alloc_i[b].idx)))
    `HS_ASSERT(unrsv_reserved, unrsv_valid_i[b] |-> reserved_q[unrsv_i[b]])
    `HS_ASSERT(alloc_or_unrsv, !(alloc_valid_i[b] && unrsv_valid_i[b]))
    `HS_ASSERT(write_allocates,
               (alloc_valid_i[b] && !alloc_i[b].rearm && (alloc_i[b].primary.op == OP_WRITE))
               |-> alloc_i[b].alloc)
    `HS_ASSERT(inval_commit_waits,
               (commit_valid_i[b] && commit_i[b].replay && (commit_i[b].op == OP_FILL_INVAL))
               |-> (state_q[commit_i[b].mshr] == ST_INVAL_WAIT))
    `HS_ASSERT(append_to_live,
               append_valid_i[b] |-> (valid_q[append_i[b].mshr]
                                      && (line_q[append_i[b].mshr][BANK_W-1:0] == bank_t'(b))))
    `HS_ASSERT_KNOWN(alloc_valid_known, alloc_valid_i[b])
    `HS_ASSERT_KNOWN(take_known, take_i[b])
    `HS_ASSERT_KNOWN(append_valid_known, append_valid_i[b])

`ifndef HS_NO_ASSERT
    // No two MSHRs hold one line
    logic [NUM_MSHRS-1:0] line_held;
    always_comb begin
      for (int unsigned m = 0; m < NUM_MSHRS; m++) begin
        line_held[m] = valid_q[m] && (line_q[m] == alloc_i[b].line);
      end
    end
    `HS_ASSERT(line_unique, (alloc_valid_i[b] && !alloc_i[b].rearm) |-> (line_held == '0))
`endif
  end

  `HS_ASSERT(alloc_lines_differ,
             (alloc_valid_i == '1) |-> (alloc_i[0].line != alloc_i[NUM_TAG_BANKS-1].line))
  `HS_ASSERT(appends_differ,
             (append_valid_i == '1) |-> (append_i[0].mshr != append_i[NUM_TAG_BANKS-1].mshr))

  // An entry frees with an empty list and never in a cycle with an append
  for (genvar m = 0; m < NUM_MSHRS; m++) begin : g_entry_checks
    `HS_ASSERT(free_empty, free[m] |-> ((list_count[m] == '0) && !append_now[m]))
    `HS_ASSERT(served_within_fill, serve_q[m] <= list_count[m])
    `HS_ASSERT(one_replay_each, in_flight_q[m] |-> valid_q[m])
  end

  // Fill beats arrive only for entries whose fetch has gone out
  `HS_ASSERT(
      fill_for_fetched,
      fill_valid_i |-> (valid_q[fill_idx] && !fetch_pend_q[fill_idx] && (state_q[fill_idx] == ST_FILL)))

  // Handshakes
  `HS_ASSERT(fetch_held, (fetch_valid_o && !fetch_ready_i) |=> (fetch_valid_o && $stable(fetch_o)))
  `HS_ASSERT_KNOWN(fetch_ready_known, fetch_ready_i)

endmodule
