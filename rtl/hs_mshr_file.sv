// MSHR file: miss tracking, merged targets, fetches, fills and replays
//
// An entry is allocated at a miss commit and holds the line, the way it fills
// and the primary request, and every later request to the line is appended
// to its target list. Fill beats stream through to the data array. A fill
// without a way that serves reads keeps its first beat until the second is
// good, then holds the second while both go to the served reads' rows. After
// the fill the entry replays, serves or fails its targets from the list head
// through the replay port, re-arms itself when a target needs another fetch,
// and frees once no target is left. A replay held by a write of its line gives
// way, and its entry waits until an OWT entry of that line retires.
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

    // Replays and invalidates into the tag pipeline, and the report of one
    // that a write of its line holds
    output logic    replay_valid_o,
    output hs_req_t replay_o,
    input  logic    replay_ready_i,
    input  logic    replay_wait_i,

    // Outstanding writes, whose retirement releases waiting entries
    input logic     [NUM_OWT-1:0] owt_valid_i,
    input hs_line_t [NUM_OWT-1:0] owt_line_i,

    // WBB entries, allocations in both tables, and the entries that hold the
    // line of the replay on the port
    input  logic          [      NUM_WBB-1:0] wbb_valid_i,
    input  hs_line_t      [      NUM_WBB-1:0] wbb_line_i,
    input  logic          [NUM_TAG_BANKS-1:0] wbb_alloc_valid_i,
    input  hs_wbb_alloc_t [NUM_TAG_BANKS-1:0] wbb_alloc_i,
    input  logic                              owt_alloc_valid_i,
    input  hs_wbb_idx_t                       owt_alloc_wbb_i,
    input  hs_owt_idx_t                       owt_alloc_idx_i,
    output logic          [      NUM_WBB-1:0] replay_wbb_o,
    output logic          [      NUM_OWT-1:0] replay_owt_o,

    // Write responses for write primaries whose fill failed
    output logic      bresp_valid_o,
    output hs_bresp_t bresp_o,

    output logic        err_valid_o,
    output hs_err_evt_t err_o
);

  `include "hs_assert.svh"

  localparam int unsigned COUNT_W = $clog2(MSHR_TARGETS + 1);
  localparam int unsigned SLOT_W = (MSHR_TARGETS > 1) ? $clog2(MSHR_TARGETS) : 1;
  localparam int unsigned BANK_W = $clog2(NUM_TAG_BANKS);
  // Targets of one entry between pick and issue, one per port register
  localparam int unsigned AHEAD_W = 2;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [AHEAD_W-1:0] ahead_t;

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
  ahead_t         [NUM_MSHRS-1:0] ahead_q;
  ahead_t         [NUM_MSHRS-1:0] ahead_d;
  logic           [NUM_MSHRS-1:0] waiting_q;
  logic           [NUM_MSHRS-1:0] waiting_d;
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

  // Target lists
  logic         [NUM_TAG_BANKS-1:0] ram_read;
  hs_mshr_idx_t [NUM_TAG_BANKS-1:0] ram_read_mshr;
  slot_t        [NUM_TAG_BANKS-1:0] ram_read_slot;
  hs_target_t   [NUM_TAG_BANKS-1:0] target_data;
  logic                             pop;
  hs_mshr_idx_t                     pop_mshr;
  hs_mshr_idx_t                     fill_idx;
  count_t                           fill_lead;
  slot_t                            fill_head;
  slot_t        [    NUM_MSHRS-1:0] list_head;
  count_t       [    NUM_MSHRS-1:0] list_count;
  count_t       [    NUM_MSHRS-1:0] list_next;

  hs_mshr_targets u_targets (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .append_valid_i(append_valid_i),
      .append_i      (append_i),
      .read_valid_i  (ram_read),
      .read_mshr_i   (ram_read_mshr),
      .read_slot_i   (ram_read_slot),
      .read_data_o   (target_data),
      .pop_valid_i   (pop),
      .pop_mshr_i    (pop_mshr),
      .lead_mshr_i   (fill_idx),
      .lead_reads_o  (fill_lead),
      .lead_head_o   (fill_head),
      .head_o        (list_head),
      .count_o       (list_count),
      .count_next_o  (list_next),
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
  logic         fill_count;
  count_t       fill_serve_count;
  logic         fill_fail;
  logic         fill_done;
  hs_mshr_idx_t fill_done_mshr;
  logic         walk_read;
  hs_mshr_idx_t walk_mshr;
  bank_t        walk_bank;
  slot_t        walk_slot;
  logic         walk_hold;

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
      .lead_head_i       (fill_head),
      .count_o           (fill_count),
      .serve_count_o     (fill_serve_count),
      .fail_o            (fill_fail),
      .done_o            (fill_done),
      .done_mshr_o       (fill_done_mshr),
      .walk_read_o       (walk_read),
      .walk_mshr_o       (walk_mshr),
      .walk_bank_o       (walk_bank),
      .walk_slot_o       (walk_slot),
      .walk_hold_o       (walk_hold),
      .target_i          (target_data),
      .fill_op_valid_o   (fill_op_valid_o),
      .fill_op_o         (fill_op_o),
      .fill_op_ready_i   (fill_op_ready_i),
      .bresp_valid_o     (bresp_valid_o),
      .bresp_o           (bresp_o),
      .err_valid_o       (err_valid_o),
      .err_o             (err_o)
  );

  // Replay port. The request bits and kinds are registered from each
  // entry's next state below, and the slot of an entry's next target is its
  // head plus its targets between pick and issue.
  logic            [NUM_MSHRS-1:0] replay_req_q;
  logic            [NUM_MSHRS-1:0] replay_req_d;
  hs_replay_kind_e [NUM_MSHRS-1:0] replay_kind_q;
  hs_replay_kind_e [NUM_MSHRS-1:0] replay_kind_d;
  slot_t           [NUM_MSHRS-1:0] replay_slot;
  logic                            pick;
  hs_mshr_idx_t                    pick_mshr;
  logic                            port_read;
  hs_mshr_idx_t                    port_read_mshr;
  slot_t                           port_read_slot;
  bank_t                           port_read_bank;
  logic                            replay_fire;
  hs_mshr_idx_t                    fire_mshr;
  hs_replay_kind_e                 fire_kind;
  logic                            replay_wait;
  hs_mshr_idx_t                    wait_mshr;
  logic            [NUM_MSHRS-1:0] release_now;

  for (genvar m = 0; m < NUM_MSHRS; m++) begin : g_slot
    assign replay_slot[m] = slot_t'(list_head[m] + slot_t'(ahead_q[m]));
  end

  hs_mshr_replay u_replay (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .req_i            (replay_req_q),
      .kind_i           (replay_kind_q),
      .slot_i           (replay_slot),
      .line_i           (line_q),
      .primary_i        (primary_q),
      .walk_hold_i      (walk_hold),
      .pick_o           (pick),
      .pick_mshr_o      (pick_mshr),
      .read_o           (port_read),
      .read_mshr_o      (port_read_mshr),
      .read_slot_o      (port_read_slot),
      .read_bank_o      (port_read_bank),
      .target_i         (target_data),
      .replay_valid_o   (replay_valid_o),
      .replay_o         (replay_o),
      .replay_ready_i   (replay_ready_i),
      .replay_wait_i    (replay_wait_i),
      .fire_o           (replay_fire),
      .fire_mshr_o      (fire_mshr),
      .fire_kind_o      (fire_kind),
      .wait_o           (replay_wait),
      .wait_mshr_o      (wait_mshr),
      .owt_valid_i      (owt_valid_i),
      .owt_line_i       (owt_line_i),
      .release_o        (release_now),
      .wbb_valid_i      (wbb_valid_i),
      .wbb_line_i       (wbb_line_i),
      .wbb_alloc_valid_i(wbb_alloc_valid_i),
      .wbb_alloc_i      (wbb_alloc_i),
      .owt_alloc_valid_i(owt_alloc_valid_i),
      .owt_alloc_wbb_i  (owt_alloc_wbb_i),
      .owt_alloc_idx_i  (owt_alloc_idx_i),
      .replay_wbb_o     (replay_wbb_o),
      .replay_owt_o     (replay_owt_o)
  );

  // A target leaves its list only when it issues
  assign pop      = replay_fire && (fire_kind != KIND_PRIMARY) && (fire_kind != KIND_INVAL);
  assign pop_mshr = fire_mshr;

  // RAM reads: the copy walk, or the port's pick register. The walk holds
  // the port's reads off while it needs the RAM.
  for (genvar b = 0; b < NUM_TAG_BANKS; b++) begin : g_ram_read
    assign ram_read[b] = (walk_read && (walk_bank == bank_t'(b)))
        || (port_read && (port_read_bank == bank_t'(b)));
    assign ram_read_mshr[b] = walk_read ? walk_mshr : port_read_mshr;
    assign ram_read_slot[b] = walk_read ? walk_slot : port_read_slot;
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
  // step, and the next step is taken below from its updated state.
  logic           [NUM_MSHRS-1:0] step;
  logic           [NUM_MSHRS-1:0] free;
  logic           [NUM_MSHRS-1:0] valid_early;
  hs_mshr_state_e [NUM_MSHRS-1:0] state_early;
  count_t         [NUM_MSHRS-1:0] serve_early;
  count_t         [NUM_MSHRS-1:0] err_left_early;
  logic           [NUM_MSHRS-1:0] err_early;

  always_comb begin
    valid_early    = valid_q;
    reserved_d     = reserved_q;
    alloc_d        = alloc_q;
    fwd_d          = fwd_q;
    err_early      = err_q;
    fetch_pend_d   = fetch_pend_q;
    state_early    = state_q;
    fill_targets_d = fill_targets_q;
    serve_early    = serve_q;
    err_left_early = err_left_q;
    line_d         = line_q;
    way_d          = way_q;
    fwd_idx_d      = fwd_idx_q;
    around_idx_d   = around_idx_q;
    primary_d      = primary_q;
    step           = '0;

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
        valid_early[alloc_i[b].idx]    = 1'b1;
        alloc_d[alloc_i[b].idx]        = alloc_i[b].alloc;
        fwd_d[alloc_i[b].idx]          = alloc_i[b].fwd;
        err_early[alloc_i[b].idx]      = 1'b0;
        fetch_pend_d[alloc_i[b].idx]   = 1'b1;
        state_early[alloc_i[b].idx]    = ST_FILL;
        fill_targets_d[alloc_i[b].idx] = '0;
        serve_early[alloc_i[b].idx]    = '0;
        err_left_early[alloc_i[b].idx] = '0;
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
    end

    // Fill done, both beats queued to the data array
    if (fill_done) begin
      if (alloc_q[fill_done_mshr] && !err_q[fill_done_mshr]
          && (primary_q[fill_done_mshr].op != OP_READ)) begin
        state_early[fill_done_mshr] = ST_PRIMARY;
      end else begin
        if (err_q[fill_done_mshr]) begin
          err_left_early[fill_done_mshr] = fill_targets_q[fill_done_mshr] - serve_q[fill_done_mshr];
        end
        step[fill_done_mshr] = 1'b1;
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
            err_early[alloc_i[b].idx]    = 1'b0;
            way_d[alloc_i[b].idx]        = alloc_i[b].way;
            fwd_idx_d[alloc_i[b].idx]    = alloc_i[b].fwd_idx;
            around_idx_d[alloc_i[b].idx] = alloc_i[b].wbb;
            primary_d[alloc_i[b].idx]    = alloc_i[b].primary;
            fetch_pend_d[alloc_i[b].idx] = 1'b1;
            state_early[alloc_i[b].idx]  = ST_FILL;
          end else if (alloc_valid_i[b] && alloc_i[b].rearm && rearm_fills_way[b]) begin
            // A full-line write has written its way at commit and needs no fill
            alloc_d[alloc_i[b].idx]   = 1'b1;
            err_early[alloc_i[b].idx] = 1'b0;
            way_d[alloc_i[b].idx]     = alloc_i[b].way;
            primary_d[alloc_i[b].idx] = alloc_i[b].primary;
            step[alloc_i[b].idx]      = 1'b1;
          end else begin
            alloc_d[commit_i[b].mshr] = 1'b0;
            err_early[commit_i[b].mshr] = 1'b0;
            step[commit_i[b].mshr] = 1'b1;
          end
        end
      end
    end
  end

  // Targets issued, and the next step. The replay port's ready and the
  // appends come late from the tag pipeline's grant, so each entry works out
  // its next state both with and without an issue of its own replay, and
  // the late signals only pick at the end. Nothing of an entry changes at a
  // pick, so a target dropped by a waiting report is still where it was.
  // The count and error of a fill beat are late as well, and they only
  // reach an entry that is waiting for its fill, so the next step leaves
  // them out.
  logic [NUM_MSHRS-1:0] offered;
  logic [NUM_MSHRS-1:0] fired;
  logic [NUM_MSHRS-1:0] appended;
  logic [NUM_MSHRS-1:0] beat_count;
  logic [NUM_MSHRS-1:0] beat_fail;

  always_comb begin
    for (int unsigned m = 0; m < NUM_MSHRS; m++) begin
      offered[m]    = replay_valid_o && (fire_mshr == hs_mshr_idx_t'(m));
      fired[m]      = offered[m] && replay_ready_i;
      beat_count[m] = fill_count && (fill_idx == hs_mshr_idx_t'(m));
      beat_fail[m]  = fill_fail && (fill_idx == hs_mshr_idx_t'(m));
      appended[m]   = 1'b0;
      for (int unsigned b = 0; b < NUM_TAG_BANKS; b++) begin
        appended[m] |= append_valid_i[b] && (append_i[b].mshr == hs_mshr_idx_t'(m));
      end
    end
  end

  hs_mshr_state_e [NUM_MSHRS-1:0] state_fire;
  hs_mshr_state_e [NUM_MSHRS-1:0] state_busy_quiet;
  hs_mshr_state_e [NUM_MSHRS-1:0] state_busy_fire;
  logic           [NUM_MSHRS-1:0] may_free_quiet;
  logic           [NUM_MSHRS-1:0] may_free_fire;
  logic           [NUM_MSHRS-1:0] empty_quiet;
  logic           [NUM_MSHRS-1:0] empty_fire;
  count_t         [NUM_MSHRS-1:0] serve_fire;
  count_t         [NUM_MSHRS-1:0] err_left_fire;

  always_comb begin
    for (int unsigned m = 0; m < NUM_MSHRS; m++) begin
      logic step_fire;
      logic pops;

      // Issue of this entry's replay
      state_fire[m]    = state_early[m];
      serve_fire[m]    = serve_early[m];
      err_left_fire[m] = err_left_early[m];
      unique case (fire_kind)
        KIND_SERVED: serve_fire[m] = serve_q[m] - 1'b1;
        KIND_ERROR: err_left_fire[m] = err_left_q[m] - 1'b1;
        KIND_INVAL: state_fire[m] = ST_INVAL_WAIT;
        KIND_REARM: state_fire[m] = ST_REARM_WAIT;
        default: ;
      endcase
      step_fire = step[m] || ((fire_kind != KIND_INVAL) && (fire_kind != KIND_REARM));
      pops = (fire_kind != KIND_PRIMARY) && (fire_kind != KIND_INVAL);

      // Next step without the issue
      may_free_quiet[m] = step[m] && (serve_early[m] == '0) && (err_left_early[m] == '0)
          && !(alloc_d[m] && err_early[m]);
      if (!step[m]) begin
        state_busy_quiet[m] = state_early[m];
      end else if ((serve_early[m] != '0) || (err_left_early[m] != '0)) begin
        state_busy_quiet[m] = ST_LIST;
      end else begin
        state_busy_quiet[m] = ST_INVAL;
      end

      // Next step with it
      may_free_fire[m] = step_fire && (serve_fire[m] == '0) && (err_left_fire[m] == '0)
          && !(alloc_d[m] && err_early[m]);
      if (!step_fire) begin
        state_busy_fire[m] = state_fire[m];
      end else if ((serve_fire[m] != '0) || (err_left_fire[m] != '0)) begin
        state_busy_fire[m] = ST_LIST;
      end else begin
        state_busy_fire[m] = ST_INVAL;
      end

      empty_quiet[m] = list_count[m] == '0;
      empty_fire[m]  = list_count[m] == count_t'(pops);
    end
  end

  // Late picks. An entry with nothing left frees unless a target is
  // appended to it in this cycle.
  always_comb begin
    for (int unsigned m = 0; m < NUM_MSHRS; m++) begin
      logic may_free;
      logic empty;

      may_free = fired[m] ? may_free_fire[m] : may_free_quiet[m];
      empty    = !appended[m] && (fired[m] ? empty_fire[m] : empty_quiet[m]);
      free[m]  = may_free && empty;
      if (may_free) begin
        state_d[m] = empty ? (fired[m] ? state_fire[m] : state_early[m]) : ST_LIST;
      end else begin
        state_d[m] = fired[m] ? state_busy_fire[m] : state_busy_quiet[m];
      end
      valid_d[m]    = valid_early[m] && !free[m];
      err_d[m]      = err_early[m] || beat_fail[m];
      err_left_d[m] = fired[m] ? err_left_fire[m] : err_left_early[m];
      if (fired[m]) begin
        serve_d[m] = serve_fire[m];
      end else if (beat_fail[m]) begin
        serve_d[m] = '0;
      end else if (beat_count[m]) begin
        serve_d[m] = fill_serve_count;
      end else begin
        serve_d[m] = serve_early[m];
      end
    end
  end

  // What an entry sends right after its fill is done, from its registered
  // state, as the entry updates above decide it
  hs_mshr_idx_t    done_idx;
  logic            done_due;
  hs_replay_kind_e done_kind;
  count_t          done_err_left;

  assign done_idx = fill_done_mshr;

  always_comb begin
    done_err_left = err_q[done_idx] ? count_t'(fill_targets_q[done_idx] - serve_q[done_idx])
                                    : err_left_q[done_idx];
    done_due = 1'b1;
    done_kind = KIND_REARM;
    if (alloc_q[done_idx] && !err_q[done_idx] && (primary_q[done_idx].op != OP_READ)) begin
      done_kind = KIND_PRIMARY;
    end else if (serve_q[done_idx] != '0) begin
      done_kind = KIND_SERVED;
    end else if (done_err_left != '0) begin
      done_kind = KIND_ERROR;
    end else if (alloc_q[done_idx] && err_q[done_idx]) begin
      done_kind = KIND_INVAL;
    end else if (list_count[done_idx] != '0) begin
      done_kind = (alloc_q[done_idx] && !err_q[done_idx]) ? KIND_MERGED : KIND_REARM;
    end else begin
      done_due = 1'b0;
    end
  end

  // Targets in flight, waiting marks, and the request bits and kinds of the
  // next cycle. The request bits come from the registered state, and only a
  // fill that is done and a waiting report act on them in the same cycle,
  // because appends and issues come late from the tag pipeline. An issue
  // leaves them right, since a list's count and its targets in flight drop
  // together, and an append, a commit or a release reaches them one cycle
  // later, which only ever delays a pick. The request bits also leave out
  // this cycle's pick, because the picked entry sits in the pick register
  // next cycle and is not picked then.
  always_comb begin
    for (int unsigned m = 0; m < NUM_MSHRS; m++) begin
      ahead_t          left;
      logic            due;
      logic            more;
      logic            wait_here;
      hs_replay_kind_e kind;

      wait_here = replay_wait && (wait_mshr == hs_mshr_idx_t'(m));
      left = ahead_q[m] - ahead_t'(replay_fire && (fire_mshr == hs_mshr_idx_t'(m)));
      if (wait_here) begin
        left = '0;
      end
      ahead_d[m]   = left + ahead_t'(pick && (pick_mshr == hs_mshr_idx_t'(m)));

      waiting_d[m] = (waiting_q[m] && !release_now[m]) || wait_here;
      if (!valid_q[m]) begin
        waiting_d[m] = 1'b0;
      end

      if (state_q[m] == ST_PRIMARY) begin
        kind = KIND_PRIMARY;
      end else if (state_q[m] == ST_INVAL) begin
        kind = KIND_INVAL;
      end else if (serve_q[m] != '0) begin
        kind = KIND_SERVED;
      end else if (err_left_q[m] != '0) begin
        kind = KIND_ERROR;
      end else if (alloc_q[m] && !err_q[m]) begin
        kind = KIND_MERGED;
      end else begin
        kind = KIND_REARM;
      end

      due = (state_q[m] == ST_PRIMARY) || (state_q[m] == ST_INVAL)
          || ((state_q[m] == ST_LIST) && (list_count[m] != '0));
      unique case (kind)
        KIND_SERVED: more = serve_q[m] > count_t'(ahead_q[m]);
        KIND_ERROR:  more = err_left_q[m] > count_t'(ahead_q[m]);
        KIND_MERGED: more = list_count[m] > count_t'(ahead_q[m]);
        default:     more = 1'b0;
      endcase

      replay_kind_d[m] = kind;
      replay_req_d[m]  = valid_q[m] && !waiting_q[m] && !wait_here
          && ((ahead_q[m] == '0) ? due : ((state_q[m] == ST_LIST) && more));
      if (fill_done && (done_idx == hs_mshr_idx_t'(m))) begin
        replay_kind_d[m] = done_kind;
        replay_req_d[m]  = done_due && !waiting_q[m];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_q       <= '0;
      waiting_q     <= '0;
      replay_req_q  <= '0;
      replay_kind_q <= {NUM_MSHRS{KIND_PRIMARY}};
    end else begin
      ahead_q       <= ahead_d;
      waiting_q     <= waiting_d;
      replay_req_q  <= replay_req_d;
      replay_kind_q <= replay_kind_d;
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

  // The next list counts are only checked against the frees
  logic unused_list_next;
  assign unused_list_next = ^list_next;

  // The walk and the port never read a RAM in one cycle
  `HS_ASSERT(walk_or_port, !(walk_read && port_read))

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
    `HS_ASSERT(free_empty, free[m] |-> (list_next[m] == '0))
    `HS_ASSERT(served_within_fill, serve_q[m] <= list_count[m])
    `HS_ASSERT(in_flight_live, (ahead_q[m] != '0) |-> valid_q[m])
    `HS_ASSERT(waiting_live, waiting_q[m] |-> valid_q[m])
    `HS_ASSERT(
        in_flight_listed,
        ((ahead_q[m] != '0) && (state_q[m] == ST_LIST)) |-> (32'(ahead_q[m]) <= 32'(list_count[m])))
    `HS_ASSERT(free_none_in_flight, free[m] |-> (ahead_d[m] == '0))
    `HS_ASSERT(
        beat_alone,
        (beat_count[m] || beat_fail[m]) |-> (!step[m] && !fired[m] && (err_early[m] == err_q[m])))
    `HS_ASSERT(fire_alone,
               fired[m] |-> (!step[m] && (state_early[m] == state_q[m])
                             && (serve_early[m] == serve_q[m])
                             && (err_left_early[m] == err_left_q[m])))
    `HS_ASSERT(alloc_not_waiting,
               (valid_d[m] && !valid_q[m]) |-> ((ahead_q[m] == '0) && !waiting_q[m]))
  end

  // Fill beats arrive only for entries whose fetch has gone out
  `HS_ASSERT(
      fill_for_fetched,
      fill_valid_i |-> (valid_q[fill_idx] && !fetch_pend_q[fill_idx] && (state_q[fill_idx] == ST_FILL)))

  // Handshakes
  `HS_ASSERT(fetch_held, (fetch_valid_o && !fetch_ready_i) |=> (fetch_valid_o && $stable(fetch_o)))
  `HS_ASSERT_KNOWN(fetch_ready_known, fetch_ready_i)

endmodule
