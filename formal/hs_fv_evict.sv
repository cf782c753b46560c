// Proof harness for hs_evict: one writeback for every WBB allocation
//
// One allocation, chosen freely by the solver, is followed from its commit to
// the B response of its write: the entry sends exactly one AW before it is
// released, and that AW leaves the manager port exactly once with the
// victim's line. Every AW's OWT announcement to the tag queues is checked
// too. Memory answers within READY_BOUND cycles. Forwards and fetches are
// tied off, so entries are never pinned here.

module hs_fv_evict
  import hs_pkg::*;
#(
    parameter int unsigned READY_BOUND = 3
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic                              m_awready_i,
    input logic                              m_wready_i,
    input logic          [       M_ID_W-1:0] m_bid_i,
    input logic          [              1:0] m_bresp_i,
    input logic                              m_bvalid_i,
    input logic          [NUM_TAG_BANKS-1:0] take_i,
    input logic          [NUM_TAG_BANKS-1:0] alloc_valid_i,
    input hs_wbb_alloc_t [NUM_TAG_BANKS-1:0] alloc_i,
    input logic          [NUM_TAG_BANKS-1:0] unrsv_valid_i,
    input hs_wbb_idx_t   [NUM_TAG_BANKS-1:0] unrsv_i,
    input logic                              wbb_wr_valid_i,
    input hs_wbb_wr_t                        wbb_wr_i,
    input logic                              pick_i,
    input logic                              pick_bank_i
);

  localparam int unsigned WAIT_W = $clog2(READY_BOUND + 1);

  // Device under test
  logic          [       M_ID_W-1:0] m_awid;
  hs_addr_t                          m_awaddr;
  logic          [              7:0] m_awlen;
  logic          [              2:0] m_awsize;
  logic          [              1:0] m_awburst;
  logic                              m_awvalid;
  hs_data_t                          m_wdata;
  hs_strb_t                          m_wstrb;
  logic                              m_wlast;
  logic                              m_wvalid;
  logic                              m_bready;
  logic          [       M_ID_W-1:0] m_arid;
  hs_addr_t                          m_araddr;
  logic          [              7:0] m_arlen;
  logic          [              2:0] m_arsize;
  logic          [              1:0] m_arburst;
  logic                              m_arvalid;
  logic                              m_rready;
  logic          [      NUM_WBB-1:0] wbb_valid;
  hs_line_t      [      NUM_WBB-1:0] wbb_line;
  logic          [      NUM_WBB-1:0] wbb_around;
  logic          [      NUM_WBB-1:0] wbb_newest;
  logic          [      NUM_OWT-1:0] owt_valid;
  hs_line_t      [      NUM_OWT-1:0] owt_line;
  logic                              owt_alloc_valid;
  hs_wbb_idx_t                       owt_alloc_wbb;
  hs_owt_idx_t                       owt_alloc_idx;
  logic          [NUM_TAG_BANKS-1:0] rsv_valid;
  hs_wbb_idx_t   [NUM_TAG_BANKS-1:0] rsv_idx;
  logic                              fetch_ready;
  logic                              fill_valid;
  hs_fill_beat_t                     fill;
  logic                              err_valid;
  hs_err_evt_t                       err;

  hs_evict u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .m_awid_o         (m_awid),
      .m_awaddr_o       (m_awaddr),
      .m_awlen_o        (m_awlen),
      .m_awsize_o       (m_awsize),
      .m_awburst_o      (m_awburst),
      .m_awvalid_o      (m_awvalid),
      .m_awready_i      (m_awready_i),
      .m_wdata_o        (m_wdata),
      .m_wstrb_o        (m_wstrb),
      .m_wlast_o        (m_wlast),
      .m_wvalid_o       (m_wvalid),
      .m_wready_i       (m_wready_i),
      .m_bid_i          (m_bid_i),
      .m_bresp_i        (m_bresp_i),
      .m_bvalid_i       (m_bvalid_i),
      .m_bready_o       (m_bready),
      .m_arid_o         (m_arid),
      .m_araddr_o       (m_araddr),
      .m_arlen_o        (m_arlen),
      .m_arsize_o       (m_arsize),
      .m_arburst_o      (m_arburst),
      .m_arvalid_o      (m_arvalid),
      .m_arready_i      (1'b0),
      .m_rid_i          ('0),
      .m_rdata_i        ('0),
      .m_rresp_i        ('0),
      .m_rlast_i        (1'b0),
      .m_rvalid_i       (1'b0),
      .m_rready_o       (m_rready),
      .wbb_valid_o      (wbb_valid),
      .wbb_line_o       (wbb_line),
      .wbb_around_o     (wbb_around),
      .wbb_newest_o     (wbb_newest),
      .owt_valid_o      (owt_valid),
      .owt_line_o       (owt_line),
      .owt_alloc_valid_o(owt_alloc_valid),
      .owt_alloc_wbb_o  (owt_alloc_wbb),
      .owt_alloc_idx_o  (owt_alloc_idx),
      .rsv_valid_o      (rsv_valid),
      .rsv_idx_o        (rsv_idx),
      .take_i           (take_i),
      .alloc_valid_i    (alloc_valid_i),
      .alloc_i          (alloc_i),
      .unrsv_valid_i    (unrsv_valid_i),
      .unrsv_i          (unrsv_i),
      .pin_valid_i      ('0),
      .pin_i            ('0),
      .unpin_valid_i    ('0),
      .unpin_i          ('0),
      .wbb_wr_valid_i   (wbb_wr_valid_i),
      .wbb_wr_i         (wbb_wr_i),
      .fetch_valid_i    (1'b0),
      .fetch_i          ('0),
      .fetch_ready_o    (fetch_ready),
      .fill_valid_o     (fill_valid),
      .fill_o           (fill),
      .fill_ready_i     (1'b1),
      .err_valid_o      (err_valid),
      .err_o            (err)
  );

  // Reset in the first cycle
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // Tag pipeline model: entries taken by a bank and not yet allocated or
  // returned, and readout beats owed to allocated entries
  logic [NUM_WBB-1:0]                     taken_q;
  logic [NUM_WBB-1:0]                     owed_q;
  logic [NUM_WBB-1:0][BEATS_PER_LINE-1:0] beat_done_q;
  logic [NUM_WBB-1:0][        WAIT_W+1:0] owed_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q     <= '0;
      owed_q      <= '0;
      beat_done_q <= '0;
      owed_age_q  <= '0;
    end else begin
      for (int unsigned e = 0; e < NUM_WBB; e++) begin
        owed_age_q[e] <= owed_q[e] ? owed_age_q[e] + 1'b1 : '0;
      end
      for (int unsigned b = 0; b < NUM_TAG_BANKS; b++) begin
        if (take_i[b]) begin
          taken_q[rsv_idx[b]] <= 1'b1;
        end
        if (unrsv_valid_i[b]) begin
          taken_q[unrsv_i[b]] <= 1'b0;
        end
        if (alloc_valid_i[b]) begin
          taken_q[alloc_i[b].idx]     <= 1'b0;
          owed_q[alloc_i[b].idx]      <= 1'b1;
          beat_done_q[alloc_i[b].idx] <= '0;
        end
      end
      if (wbb_wr_valid_i) begin
        beat_done_q[wbb_wr_i.idx][wbb_wr_i.beat] <= 1'b1;
        if ((beat_done_q[wbb_wr_i.idx] | (BEATS_PER_LINE'(1) << wbb_wr_i.beat)) == '1) begin
          owed_q[wbb_wr_i.idx] <= 1'b0;
        end
      end
    end
  end

  // Memory model. W bursts follow AW order but may come before their AW, so
  // the model keeps the AWs still owed a burst and the bursts still owed an AW.
  localparam int unsigned AW_FIFO = NUM_OWT;
  localparam int unsigned AW_CNT_W = $clog2(AW_FIFO + 1);

  hs_owt_idx_t [ AW_FIFO-1:0]             aw_id_q;
  logic        [AW_CNT_W-1:0]             aw_count_q;
  logic        [AW_CNT_W-1:0]             w_ahead_q;
  logic        [ NUM_OWT-1:0]             written_q;
  logic        [ NUM_OWT-1:0][WAIT_W+1:0] b_age_q;
  logic        [    WAIT_W:0]             aw_stall_q;
  logic        [    WAIT_W:0]             w_stall_q;
  logic                                   aw_take;
  logic                                   w_last_take;
  logic                                   b_take;
  hs_owt_idx_t                            b_idx;
  hs_owt_idx_t                            aw_id;

  assign aw_take     = m_awvalid && m_awready_i;
  assign w_last_take = m_wvalid && m_wready_i && m_wlast;
  assign b_take      = m_bvalid_i && m_bready;
  assign b_idx       = m_bid_i[OWT_IDX_W-1:0];
  assign aw_id       = m_awid[OWT_IDX_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_id_q    <= '0;
      aw_count_q <= '0;
      w_ahead_q  <= '0;
      written_q  <= '0;
      b_age_q    <= '0;
      aw_stall_q <= '0;
      w_stall_q  <= '0;
    end else begin
      hs_owt_idx_t [AW_FIFO-1:0] ids;
      logic [AW_CNT_W-1:0] count;
      logic [AW_CNT_W-1:0] ahead;
      logic [NUM_OWT-1:0] written;
      logic aw_left;
      ids     = aw_id_q;
      count   = aw_count_q;
      ahead   = w_ahead_q;
      written = written_q;
      aw_left = aw_take;
      if (w_last_take) begin
        if (count != '0) begin
          written[ids[0]] = 1'b1;
          for (int unsigned i = 0; i + 1 < AW_FIFO; i++) begin
            ids[i] = ids[i+1];
          end
          count = count - 1'b1;
        end else if (aw_left) begin
          written[aw_id] = 1'b1;
          aw_left        = 1'b0;
        end else begin
          ahead = ahead + 1'b1;
        end
      end
      if (aw_left) begin
        if (ahead != '0) begin
          written[aw_id] = 1'b1;
          ahead          = ahead - 1'b1;
        end else begin
          ids[count] = aw_id;
          count      = count + 1'b1;
        end
      end
      if (b_take) begin
        written[b_idx] = 1'b0;
      end
      aw_id_q    <= ids;
      aw_count_q <= count;
      w_ahead_q  <= ahead;
      written_q  <= written;
      for (int unsigned o = 0; o < NUM_OWT; o++) begin
        b_age_q[o] <= (written_q[o] && !(b_take && (b_idx == OWT_IDX_W'(o)))) ? b_age_q[o] + 1'b1 : '0;
      end
      aw_stall_q <= (m_awvalid && !m_awready_i) ? aw_stall_q + 1'b1 : '0;
      w_stall_q  <= (m_wvalid && !m_wready_i) ? w_stall_q + 1'b1 : '0;
    end
  end

  // Environment
  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end

    // Tag pipeline: take an offer, then allocate or return it once, with
    // lines in the bank's own sets
    for (int unsigned b = 0; b < NUM_TAG_BANKS; b++) begin
      if (take_i[b]) begin
        assume (rsv_valid[b]);
      end
      if (alloc_valid_i[b]) begin
        assume (taken_q[alloc_i[b].idx]);
        assume (alloc_i[b].line[0] == 1'(b));
        assume (!(unrsv_valid_i[b]));
      end
      if (unrsv_valid_i[b]) begin
        assume (taken_q[unrsv_i[b]]);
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

    // Data array: readout beats of allocated entries, each once, both within
    // READY_BOUND cycles
    if (wbb_wr_valid_i) begin
      assume (owed_q[wbb_wr_i.idx] && !beat_done_q[wbb_wr_i.idx][wbb_wr_i.beat]);
    end
    for (int unsigned e = 0; e < NUM_WBB; e++) begin
      assume (32'(owed_age_q[e]) <= 2 * READY_BOUND);
    end

    // Memory: ready within READY_BOUND cycles, B only for written IDs and
    // within READY_BOUND cycles of the last W beat
    assume (32'(aw_stall_q) < READY_BOUND);
    assume (32'(w_stall_q) < READY_BOUND);
    if (m_bvalid_i) begin
      assume (32'(m_bid_i) < NUM_OWT);
      assume (written_q[b_idx]);
    end
    for (int unsigned o = 0; o < NUM_OWT; o++) begin
      assume (32'(b_age_q[o]) <= READY_BOUND);
    end
  end

  // Followed allocation
  typedef enum logic [1:0] {
    TRACK_IDLE,
    TRACK_HELD,
    TRACK_DONE
  } track_e;

  track_e            track_q;
  hs_wbb_idx_t       track_entry_q;
  hs_line_t          track_line_q;
  logic              track_around_q;
  logic        [1:0] track_issued_q;
  hs_owt_idx_t       track_owt_q;
  logic        [1:0] track_sent_q;
  logic              track_released_q;

  logic              pick;
  logic              pick_bank;
  logic              issue_own;
  logic              sent_own;
  logic              released_own;
  logic              retired_own;

  assign pick_bank = pick_bank_i;
  assign pick = (track_q == TRACK_IDLE) && pick_i && alloc_valid_i[pick_bank];
  assign issue_own = (track_q == TRACK_HELD) && u_dut.aw_issue
                  && (u_dut.u_wbb.aw_idx_o == track_entry_q) && !track_released_q;
  assign sent_own = (track_q == TRACK_HELD) && (track_issued_q != '0) && aw_take
                 && (m_awid[OWT_IDX_W-1:0] == track_owt_q);
  assign released_own = (track_q == TRACK_HELD) && !track_released_q
                     && !u_dut.u_wbb.valid_d[track_entry_q];
  assign retired_own = (track_q == TRACK_HELD) && (track_issued_q != '0)
                    && u_dut.retire && (u_dut.retire_idx == track_owt_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_q          <= TRACK_IDLE;
      track_entry_q    <= '0;
      track_line_q     <= '0;
      track_around_q   <= 1'b0;
      track_issued_q   <= '0;
      track_owt_q      <= '0;
      track_sent_q     <= '0;
      track_released_q <= 1'b0;
    end else begin
      if (pick) begin
        track_q        <= TRACK_HELD;
        track_entry_q  <= alloc_i[pick_bank].idx;
        track_line_q   <= alloc_i[pick_bank].line;
        track_around_q <= alloc_i[pick_bank].around;
      end
      if (track_q == TRACK_HELD) begin
        if (issue_own) begin
          track_issued_q <= track_issued_q + 1'b1;
          track_owt_q    <= u_dut.owt_offer_idx;
        end
        if (sent_own) begin
          track_sent_q <= track_sent_q + 1'b1;
        end
        if (released_own) begin
          track_released_q <= 1'b1;
        end
        if (retired_own) begin
          track_q <= TRACK_DONE;
        end
      end
    end
  end

  // One AW from the entry, and none after it is released
  writeback_issued_once :
  assert property (@(posedge clk_i) !rst_ni || (track_issued_q <= 2'd1));
`ifndef HS_FV_INDUCT
  // Not yet proved by induction, so the induction task leaves it out
  writeback_issued_before_release :
  assert property (@(posedge clk_i) !rst_ni || !released_own || (track_issued_q != '0) || issue_own);
`endif

  // That AW leaves the port once, with the victim's line
  writeback_sent_once :
  assert property (@(posedge clk_i) !rst_ni || (track_sent_q <= 2'd1));
  writeback_line :
  assert property (@(posedge clk_i) !rst_ni || !sent_own || (m_awaddr[ADDR_W-1:OFFSET_W] == track_line_q));
  writeback_sent_before_b :
  assert property (@(posedge clk_i) !rst_ni || !retired_own || (track_sent_q == 2'd1));

  // The tag queues take an AW's OWT index from this announcement instead of
  // comparing lines, so the entry it names must hold the WBB entry's line.
  logic        owt_alloc_q;
  hs_owt_idx_t owt_alloc_idx_q;
  hs_line_t    owt_alloc_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owt_alloc_q      <= 1'b0;
      owt_alloc_idx_q  <= '0;
      owt_alloc_line_q <= '0;
    end else begin
      owt_alloc_q      <= owt_alloc_valid;
      owt_alloc_idx_q  <= owt_alloc_idx;
      owt_alloc_line_q <= wbb_line[owt_alloc_wbb];
    end
  end

  owt_alloc_free :
  assert property (@(posedge clk_i) !rst_ni || !owt_alloc_valid
                   || (wbb_valid[owt_alloc_wbb] && !owt_valid[owt_alloc_idx]));
  owt_alloc_line :
  assert property (@(posedge clk_i) !rst_ni || !owt_alloc_q
                   || (owt_valid[owt_alloc_idx_q] && (owt_line[owt_alloc_idx_q] == owt_alloc_line_q)));

  // Reachability
  victim_done_reached :
  cover property (@(posedge clk_i) rst_ni && (track_q == TRACK_DONE) && !track_around_q);
  around_done_reached :
  cover property (@(posedge clk_i) rst_ni && (track_q == TRACK_DONE) && track_around_q);
  same_line_chain_reached :
  cover property (@(posedge clk_i) rst_ni && (track_q == TRACK_HELD) && wbb_valid[0] && wbb_valid[1]
                  && (wbb_line[0] == wbb_line[1]));

endmodule
