// Writeback buffer control: reservations, per-line write order, pins and AW
//
// Each entry holds one dirty victim or write-around from its commit until its
// W burst has gone out and no forward pins it. At allocation an entry records
// the previous write of its line, either an older WBB entry or an OWT entry,
// and it sends no AW until that write has retired from both tables. An older
// entry that sends its AW hands its OWT index to the entry waiting on it.
// The entry that sends the next AW is picked a cycle ahead into a register.

module hs_evict_wbb
  import hs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // State for the issue checks
    output logic     [NUM_WBB-1:0] valid_o,
    output hs_line_t [NUM_WBB-1:0] line_o,
    output logic     [NUM_WBB-1:0] around_o,
    output logic     [NUM_WBB-1:0] newest_o,

    // Reservation per tag bank, allocation or return at commit, forward pins
    output logic          [NUM_TAG_BANKS-1:0] rsv_valid_o,
    output hs_wbb_idx_t   [NUM_TAG_BANKS-1:0] rsv_idx_o,
    input  logic          [NUM_TAG_BANKS-1:0] take_i,
    input  logic          [NUM_TAG_BANKS-1:0] alloc_valid_i,
    input  hs_wbb_alloc_t [NUM_TAG_BANKS-1:0] alloc_i,
    input  logic          [NUM_TAG_BANKS-1:0] unrsv_valid_i,
    input  hs_wbb_idx_t   [NUM_TAG_BANKS-1:0] unrsv_i,
    input  logic          [NUM_TAG_BANKS-1:0] pin_valid_i,
    input  hs_wbb_idx_t   [NUM_TAG_BANKS-1:0] pin_i,
    input  logic          [NUM_TAG_BANKS-1:0] unpin_valid_i,
    input  hs_wbb_idx_t   [NUM_TAG_BANKS-1:0] unpin_i,

    // Beats written by the data array
    input  logic                      wr_valid_i,
    input  hs_wbb_idx_t               wr_idx_i,
    input  logic        [ BEAT_W-1:0] wr_beat_i,
    output logic        [NUM_WBB-1:0] full_o,

    // Outstanding writes of the allocated lines
    output hs_line_t    [NUM_TAG_BANKS-1:0] search_line_o,
    input  logic        [NUM_TAG_BANKS-1:0] search_hit_i,
    input  hs_owt_idx_t [NUM_TAG_BANKS-1:0] search_idx_i,
    input  logic                            retire_i,
    input  hs_owt_idx_t                     retire_idx_i,

    // AW issue
    output logic        aw_valid_o,
    output hs_wbb_idx_t aw_idx_o,
    output hs_line_t    aw_line_o,
    input  logic        aw_ready_i,
    input  hs_owt_idx_t aw_owt_idx_i,

    // W burst sent, forward read out
    input logic        w_done_i,
    input hs_wbb_idx_t w_done_idx_i,
    input logic        fwd_done_i,
    input hs_wbb_idx_t fwd_done_idx_i
);

  `include "hs_assert.svh"

  // Pins come from at most one operation per bank between issue and commit
  // and one forward per line, so four bits leave ample room.
  localparam int unsigned PIN_W = 4;
  localparam int unsigned DEP_W = (OWT_IDX_W > WBB_IDX_W) ? OWT_IDX_W : WBB_IDX_W;

  logic     [NUM_WBB-1:0]                     valid_q;
  logic     [NUM_WBB-1:0]                     valid_d;
  logic     [NUM_WBB-1:0]                     reserved_q;
  logic     [NUM_WBB-1:0]                     reserved_d;
  hs_line_t [NUM_WBB-1:0]                     line_q;
  hs_line_t [NUM_WBB-1:0]                     line_d;
  logic     [NUM_WBB-1:0]                     around_q;
  logic     [NUM_WBB-1:0]                     around_d;
  logic     [NUM_WBB-1:0]                     newest_q;
  logic     [NUM_WBB-1:0]                     newest_d;
  logic     [NUM_WBB-1:0][BEATS_PER_LINE-1:0] written_q;
  logic     [NUM_WBB-1:0][BEATS_PER_LINE-1:0] written_d;
  logic     [NUM_WBB-1:0]                     aw_sent_q;
  logic     [NUM_WBB-1:0]                     aw_sent_d;
  logic     [NUM_WBB-1:0]                     w_done_q;
  logic     [NUM_WBB-1:0]                     w_done_d;
  logic     [NUM_WBB-1:0][         PIN_W-1:0] pins_q;
  logic     [NUM_WBB-1:0][         PIN_W-1:0] pins_d;

  // Previous write of the same line: an OWT index when dep_owt is set, else a
  // WBB index
  logic     [NUM_WBB-1:0]                     dep_valid_q;
  logic     [NUM_WBB-1:0]                     dep_valid_d;
  logic     [NUM_WBB-1:0]                     dep_owt_q;
  logic     [NUM_WBB-1:0]                     dep_owt_d;
  logic     [NUM_WBB-1:0][         DEP_W-1:0] dep_idx_q;
  logic     [NUM_WBB-1:0][         DEP_W-1:0] dep_idx_d;

  // Reservations
  logic     [NUM_WBB-1:0]                     busy;

  assign busy = valid_q | reserved_q;

  hs_offer #(
      .NUM_ENTRIES(NUM_WBB),
      .NUM_PORTS  (NUM_TAG_BANKS)
  ) u_rsv (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .busy_i (busy),
      .take_i (take_i),
      .valid_o(rsv_valid_o),
      .idx_o  (rsv_idx_o)
  );

  // AW selection. The entry whose AW goes next is picked a cycle ahead into
  // a register, because the AW index reaches every queue entry's kept flags
  // and the replay register. The pick is checked against its entry's state
  // again when it is used, and the arbiter picks the next one among the other
  // entries meanwhile, so an AW can go out in every cycle.
  logic        [NUM_WBB-1:0] aw_ready;
  logic        [NUM_WBB-1:0] aw_req;
  logic                      aw_issue;
  logic                      aw_pick_valid_q;
  hs_wbb_idx_t               aw_pick_idx_q;
  logic                      aw_pick_live;
  logic                      aw_load;
  logic                      aw_arb_valid;
  hs_wbb_idx_t               aw_arb_idx;

  always_comb begin
    for (int unsigned e = 0; e < NUM_WBB; e++) begin
      aw_ready[e] = valid_q[e] && (written_q[e] == '1) && !aw_sent_q[e] && !dep_valid_q[e];
    end
  end

  assign aw_pick_live = aw_pick_valid_q && aw_ready[aw_pick_idx_q];

  always_comb begin
    for (int unsigned e = 0; e < NUM_WBB; e++) begin
      aw_req[e] = aw_ready[e] && !(aw_pick_live && (aw_pick_idx_q == WBB_IDX_W'(e)));
    end
  end

  hs_rr_arb #(
      .NUM_REQ(NUM_WBB)
  ) u_aw_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (aw_req),
      .take_i (aw_load && aw_arb_valid),
      .valid_o(aw_arb_valid),
      .idx_o  (aw_arb_idx)
  );

  assign aw_load = !aw_pick_live || aw_issue;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_pick_valid_q <= 1'b0;
      aw_pick_idx_q   <= '0;
    end else if (aw_load) begin
      aw_pick_valid_q <= aw_arb_valid;
      aw_pick_idx_q   <= aw_arb_idx;
    end
  end

  assign aw_valid_o = aw_pick_live;
  assign aw_idx_o   = aw_pick_idx_q;
  assign aw_line_o  = line_q[aw_idx_o];
  assign aw_issue   = aw_valid_o && aw_ready_i;

  // Same-line entries and the previous write of each allocated line. The
  // youngest entry of the line is its predecessor while that entry has not
  // sent its AW. After that the OWT holds the line, and an AW issuing this
  // cycle is taken directly.
  logic        [NUM_TAG_BANKS-1:0][NUM_WBB-1:0] same_line;
  logic        [NUM_TAG_BANKS-1:0]              pred_wbb;
  hs_wbb_idx_t [NUM_TAG_BANKS-1:0]              pred_idx;
  logic        [NUM_TAG_BANKS-1:0]              alloc_dep_valid;
  logic        [NUM_TAG_BANKS-1:0]              alloc_dep_owt;
  logic        [NUM_TAG_BANKS-1:0][  DEP_W-1:0] alloc_dep_idx;

  always_comb begin
    for (int unsigned b = 0; b < NUM_TAG_BANKS; b++) begin
      search_line_o[b] = alloc_i[b].line;
      pred_wbb[b]      = 1'b0;
      pred_idx[b]      = '0;
      for (int unsigned e = 0; e < NUM_WBB; e++) begin
        same_line[b][e] = valid_q[e] && (line_q[e] == alloc_i[b].line);
        if (same_line[b][e] && newest_q[e] && !aw_sent_q[e]) begin
          pred_wbb[b] = 1'b1;
          pred_idx[b] = pred_idx[b] | WBB_IDX_W'(e);
        end
      end

      if (pred_wbb[b] && aw_issue && (aw_idx_o == pred_idx[b])) begin
        alloc_dep_valid[b] = 1'b1;
        alloc_dep_owt[b]   = 1'b1;
        alloc_dep_idx[b]   = DEP_W'(aw_owt_idx_i);
      end else if (pred_wbb[b]) begin
        alloc_dep_valid[b] = 1'b1;
        alloc_dep_owt[b]   = 1'b0;
        alloc_dep_idx[b]   = DEP_W'(pred_idx[b]);
      end else begin
        alloc_dep_valid[b] = search_hit_i[b];
        alloc_dep_owt[b]   = 1'b1;
        alloc_dep_idx[b]   = DEP_W'(search_idx_i[b]);
      end
    end
  end

  // Pin counts. The pins taken at issue arrive late in the cycle, so they are
  // added to the count one cycle later. The release is decided from the
  // registered counts alone, one cycle after the last unpin, and an entry
  // that releases shows no newest flag to the tag banks in that cycle, so no
  // pin lands on it and the release needs none of this cycle's pins.
  logic [NUM_WBB-1:0][PIN_W-1:0] pins_left;
  logic [NUM_WBB-1:0][      1:0] pins_new;
  logic [NUM_WBB-1:0][      1:0] pins_late_q;
  logic [NUM_WBB-1:0]            release_now;

  always_comb begin
    for (int unsigned e = 0; e < NUM_WBB; e++) begin
      pins_left[e] = pins_q[e] + PIN_W'(pins_late_q[e]);
      pins_new[e]  = '0;
      for (int unsigned b = 0; b < NUM_TAG_BANKS; b++) begin
        if (unpin_valid_i[b] && (unpin_i[b] == WBB_IDX_W'(e))) begin
          pins_left[e] = pins_left[e] - 1'b1;
        end
        if (pin_valid_i[b] && (pin_i[b] == WBB_IDX_W'(e))) begin
          pins_new[e] = pins_new[e] + 1'b1;
        end
      end
      if (fwd_done_i && (fwd_done_idx_i == WBB_IDX_W'(e))) begin
        pins_left[e] = pins_left[e] - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pins_late_q <= '0;
    end else begin
      pins_late_q <= pins_new;
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < NUM_WBB; e++) begin
      release_now[e] = valid_q[e] && w_done_q[e] && (pins_q[e] == '0) && (pins_late_q[e] == '0);
    end
  end

  // Newest flags. An allocation takes the flag from the older entries of its
  // line, bank 1 after bank 0, and a release clears it.
  logic [NUM_WBB-1:0] newest_set;
  logic [NUM_WBB-1:0] newest_keep;

  always_comb begin
    newest_set  = '0;
    newest_keep = '1;
    for (int unsigned b = 0; b < NUM_TAG_BANKS; b++) begin
      if (alloc_valid_i[b]) begin
        newest_set                  = newest_set & ~same_line[b];
        newest_keep                 = newest_keep & ~same_line[b];
        newest_set[alloc_i[b].idx]  = 1'b1;
        newest_keep[alloc_i[b].idx] = 1'b0;
      end
    end
    newest_d = newest_set | (newest_q & newest_keep & ~release_now);
  end

  // Entry updates
  always_comb begin
    valid_d     = valid_q;
    reserved_d  = reserved_q;
    line_d      = line_q;
    around_d    = around_q;
    written_d   = written_q;
    aw_sent_d   = aw_sent_q;
    w_done_d    = w_done_q;
    dep_valid_d = dep_valid_q;
    dep_owt_d   = dep_owt_q;
    dep_idx_d   = dep_idx_q;

    // Pins
    for (int unsigned e = 0; e < NUM_WBB; e++) begin
      pins_d[e] = pins_left[e];
    end

    // Readout beats
    if (wr_valid_i) begin
      written_d[wr_idx_i][wr_beat_i] = 1'b1;
    end

    // Write order: an AW hands its OWT index to the entry waiting on it, and a
    // B response releases the entry waiting on that OWT index.
    for (int unsigned e = 0; e < NUM_WBB; e++) begin
      if (dep_valid_q[e] && !dep_owt_q[e] && aw_issue && (dep_idx_q[e] == DEP_W'(aw_idx_o))) begin
        dep_owt_d[e] = 1'b1;
        dep_idx_d[e] = DEP_W'(aw_owt_idx_i);
      end
      if (dep_valid_q[e] && dep_owt_q[e] && retire_i
          && (dep_idx_q[e] == DEP_W'(retire_idx_i))) begin
        dep_valid_d[e] = 1'b0;
      end
    end

    if (aw_issue) begin
      aw_sent_d[aw_idx_o] = 1'b1;
    end
    if (w_done_i) begin
      w_done_d[w_done_idx_i] = 1'b1;
    end

    // Release once the burst is out and no pin is left
    for (int unsigned e = 0; e < NUM_WBB; e++) begin
      if (release_now[e]) begin
        valid_d[e]   = 1'b0;
        written_d[e] = '0;
        aw_sent_d[e] = 1'b0;
        w_done_d[e]  = 1'b0;
      end
    end

    // Reservations and allocation
    for (int unsigned b = 0; b < NUM_TAG_BANKS; b++) begin
      if (take_i[b]) begin
        reserved_d[rsv_idx_o[b]] = 1'b1;
      end
      if (unrsv_valid_i[b]) begin
        reserved_d[unrsv_i[b]] = 1'b0;
      end
      if (alloc_valid_i[b]) begin
        reserved_d[alloc_i[b].idx]  = 1'b0;
        valid_d[alloc_i[b].idx]     = 1'b1;
        line_d[alloc_i[b].idx]      = alloc_i[b].line;
        around_d[alloc_i[b].idx]    = alloc_i[b].around;
        aw_sent_d[alloc_i[b].idx]   = 1'b0;
        w_done_d[alloc_i[b].idx]    = 1'b0;
        dep_valid_d[alloc_i[b].idx] = alloc_dep_valid[b];
        dep_owt_d[alloc_i[b].idx]   = alloc_dep_owt[b];
        dep_idx_d[alloc_i[b].idx]   = alloc_dep_idx[b];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q     <= '0;
      reserved_q  <= '0;
      line_q      <= '0;
      around_q    <= '0;
      newest_q    <= '0;
      written_q   <= '0;
      aw_sent_q   <= '0;
      w_done_q    <= '0;
      pins_q      <= '0;
      dep_valid_q <= '0;
      dep_owt_q   <= '0;
      dep_idx_q   <= '0;
    end else begin
      valid_q     <= valid_d;
      reserved_q  <= reserved_d;
      line_q      <= line_d;
      around_q    <= around_d;
      newest_q    <= newest_d;
      written_q   <= written_d;
      aw_sent_q   <= aw_sent_d;
      w_done_q    <= w_done_d;
      pins_q      <= pins_d;
      dep_valid_q <= dep_valid_d;
      dep_owt_q   <= dep_owt_d;
      dep_idx_q   <= dep_idx_d;
    end
  end

  assign valid_o  = valid_q;
  assign line_o   = line_q;
  assign around_o = around_q;
  assign newest_o = newest_q & ~release_now;

  always_comb begin
    for (int unsigned e = 0; e < NUM_WBB; e++) begin
      full_o[e] = (written_q[e] == '1);
    end
  end

  for (genvar b = 0; b < NUM_TAG_BANKS; b++) begin : g_bank_checks
    `HS_ASSERT(alloc_reserved, alloc_valid_i[b] |-> reserved_q[alloc_i[b].idx])
    `HS_ASSERT(unrsv_reserved, unrsv_valid_i[b] |-> reserved_q[unrsv_i[b]])
    `HS_ASSERT(pin_valid_entry, pin_valid_i[b] |-> (valid_q[pin_i[b]] && !around_q[pin_i[b]]))
    `HS_ASSERT(pin_not_released, pin_valid_i[b] |-> !release_now[pin_i[b]])
    `HS_ASSERT(unpin_pinned,
               unpin_valid_i[b] |-> (pins_q[unpin_i[b]] + PIN_W'(pins_late_q[unpin_i[b]]) != '0))
    `HS_ASSERT(one_newest_per_line, alloc_valid_i[b] |-> $onehot0(same_line[b] & newest_q))
    `HS_ASSERT_KNOWN(alloc_valid_known, alloc_valid_i[b])
    `HS_ASSERT_KNOWN(pin_valid_known, pin_valid_i[b])
  end

  for (genvar e = 0; e < NUM_WBB; e++) begin : g_entry_checks
    `HS_ASSERT(pins_no_wrap,
               (PIN_W + 2)'(pins_left[e]) + (PIN_W + 2)'(pins_new[e]) < (PIN_W + 2)'(1 << PIN_W))
    `HS_ASSERT(free_entry_unpinned, !valid_q[e] |-> (pins_q[e] == '0) && (pins_late_q[e] == '0))
    `HS_ASSERT(written_after_alloc, !(valid_q[e] || reserved_q[e]) |-> (written_q[e] == '0))
  end

  `HS_ASSERT(alloc_lines_differ,
             (alloc_valid_i == '1) |-> (alloc_i[0].line != alloc_i[NUM_TAG_BANKS-1].line))
  `HS_ASSERT(wr_to_held_entry, wr_valid_i |-> (valid_q[wr_idx_i] || reserved_q[wr_idx_i]))
  `HS_ASSERT(w_done_after_aw, w_done_i |-> (valid_q[w_done_idx_i] && aw_sent_q[w_done_idx_i]))
  `HS_ASSERT(fwd_from_pinned, fwd_done_i |-> (valid_q[fwd_done_idx_i] && full_o[fwd_done_idx_i]))
  `HS_ASSERT(aw_pick_ready, aw_pick_valid_q |-> aw_ready[aw_pick_idx_q])

endmodule
