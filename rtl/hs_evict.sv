// Writeback buffer, outstanding-write table and AXI4 manager port
//
// Dirty victims and write-arounds wait in the WBB until their line has no
// older write outstanding, then go out as one AW and two W beats and move to
// the OWT until B. Fetches from the MSHR file become 2-beat reads with the
// MSHR index as ARID, or forwards read back out of a WBB entry, and both
// return to the MSHR file as fill beats through one registered port.

module hs_evict
  import hs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // AXI4 manager
    output logic     [M_ID_W-1:0] m_awid_o,
    output hs_addr_t              m_awaddr_o,
    output logic     [       7:0] m_awlen_o,
    output logic     [       2:0] m_awsize_o,
    output logic     [       1:0] m_awburst_o,
    output logic                  m_awvalid_o,
    input  logic                  m_awready_i,
    output hs_data_t              m_wdata_o,
    output hs_strb_t              m_wstrb_o,
    output logic                  m_wlast_o,
    output logic                  m_wvalid_o,
    input  logic                  m_wready_i,
    input  logic     [M_ID_W-1:0] m_bid_i,
    input  logic     [       1:0] m_bresp_i,
    input  logic                  m_bvalid_i,
    output logic                  m_bready_o,
    output logic     [M_ID_W-1:0] m_arid_o,
    output hs_addr_t              m_araddr_o,
    output logic     [       7:0] m_arlen_o,
    output logic     [       2:0] m_arsize_o,
    output logic     [       1:0] m_arburst_o,
    output logic                  m_arvalid_o,
    input  logic                  m_arready_i,
    input  logic     [M_ID_W-1:0] m_rid_i,
    input  hs_data_t              m_rdata_i,
    input  logic     [       1:0] m_rresp_i,
    input  logic                  m_rlast_i,
    input  logic                  m_rvalid_i,
    output logic                  m_rready_o,

    // State for the issue checks
    output logic     [NUM_WBB-1:0] wbb_valid_o,
    output hs_line_t [NUM_WBB-1:0] wbb_line_o,
    output logic     [NUM_WBB-1:0] wbb_around_o,
    output logic     [NUM_WBB-1:0] wbb_newest_o,
    output logic     [NUM_OWT-1:0] owt_valid_o,
    output hs_line_t [NUM_OWT-1:0] owt_line_o,

    // AW taken this cycle: its WBB entry and the OWT entry it allocates
    output logic        owt_alloc_valid_o,
    output hs_wbb_idx_t owt_alloc_wbb_o,
    output hs_owt_idx_t owt_alloc_idx_o,

    // Reservation per tag bank, allocation or return at commit, forward pins
    output logic [NUM_TAG_BANKS-1:0] rsv_valid_o,
    output hs_wbb_idx_t [NUM_TAG_BANKS-1:0] rsv_idx_o,
    input logic [NUM_TAG_BANKS-1:0] take_i,
    input logic [NUM_TAG_BANKS-1:0] alloc_valid_i,
    input hs_wbb_alloc_t [NUM_TAG_BANKS-1:0] alloc_i,
    input logic [NUM_TAG_BANKS-1:0] unrsv_valid_i,
    input hs_wbb_idx_t [NUM_TAG_BANKS-1:0] unrsv_i,
    input logic [NUM_TAG_BANKS-1:0] pin_valid_i,
    input hs_wbb_idx_t [NUM_TAG_BANKS-1:0] pin_i,
    input logic [NUM_TAG_BANKS-1:0] unpin_valid_i,
    input hs_wbb_idx_t [NUM_TAG_BANKS-1:0] unpin_i,

    // WBB data from the data array
    input logic       wbb_wr_valid_i,
    input hs_wbb_wr_t wbb_wr_i,

    // Fetches from the MSHR file, fill beats from memory or a forward
    input  logic          fetch_valid_i,
    input  hs_fetch_t     fetch_i,
    output logic          fetch_ready_o,
    output logic          fill_valid_o,
    output hs_fill_beat_t fill_o,
    input  logic          fill_ready_i,

    output logic        err_valid_o,
    output hs_err_evt_t err_o
);

  `include "hs_assert.svh"

  localparam int unsigned CHAN_DEPTH = 2;
  localparam int unsigned AR_ENTRY_W = MSHR_IDX_W + LINE_W;
  localparam int unsigned AW_ENTRY_W = OWT_IDX_W + LINE_W;
  localparam int unsigned R_ENTRY_W = M_ID_W + 2 + 1 + DATA_W;
  localparam int unsigned CHAN_CNT_W = $clog2(CHAN_DEPTH + 1);
  localparam logic [7:0] BURST_LEN = 8'(BEATS_PER_LINE - 1);
  localparam logic [2:0] BURST_SIZE = 3'($clog2(BEAT_BYTES));
  localparam logic [1:0] BURST_INCR = 2'b01;

  // Ports accept nothing until the cycle after reset
  logic alive_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // WBB control
  logic        [      NUM_WBB-1:0] entry_full;
  hs_line_t    [NUM_TAG_BANKS-1:0] search_line;
  logic        [NUM_TAG_BANKS-1:0] search_hit;
  hs_owt_idx_t [NUM_TAG_BANKS-1:0] search_idx;
  logic                            retire;
  hs_owt_idx_t                     retire_idx;
  logic                            aw_valid;
  hs_wbb_idx_t                     aw_idx;
  hs_line_t                        aw_line;
  logic                            aw_ready;
  logic                            aw_issue;
  logic                            owt_offer_valid;
  hs_owt_idx_t                     owt_offer_idx;
  logic                            w_done;
  hs_wbb_idx_t                     w_done_idx;
  logic                            fwd_done;
  hs_wbb_idx_t                     fwd_done_idx;

  hs_evict_wbb u_wbb (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .valid_o       (wbb_valid_o),
      .line_o        (wbb_line_o),
      .around_o      (wbb_around_o),
      .newest_o      (wbb_newest_o),
      .rsv_valid_o   (rsv_valid_o),
      .rsv_idx_o     (rsv_idx_o),
      .take_i        (take_i),
      .alloc_valid_i (alloc_valid_i),
      .alloc_i       (alloc_i),
      .unrsv_valid_i (unrsv_valid_i),
      .unrsv_i       (unrsv_i),
      .pin_valid_i   (pin_valid_i),
      .pin_i         (pin_i),
      .unpin_valid_i (unpin_valid_i),
      .unpin_i       (unpin_i),
      .wr_valid_i    (wbb_wr_valid_i),
      .wr_idx_i      (wbb_wr_i.idx),
      .wr_beat_i     (wbb_wr_i.beat),
      .full_o        (entry_full),
      .search_line_o (search_line),
      .search_hit_i  (search_hit),
      .search_idx_i  (search_idx),
      .retire_i      (retire),
      .retire_idx_i  (retire_idx),
      .aw_valid_o    (aw_valid),
      .aw_idx_o      (aw_idx),
      .aw_line_o     (aw_line),
      .aw_ready_i    (aw_ready),
      .aw_owt_idx_i  (owt_offer_idx),
      .w_done_i      (w_done),
      .w_done_idx_i  (w_done_idx),
      .fwd_done_i    (fwd_done),
      .fwd_done_idx_i(fwd_done_idx)
  );

  // Outstanding writes
  logic        b_take;
  hs_owt_idx_t b_idx;

  assign m_bready_o = alive_q;
  assign b_take     = m_bvalid_i && m_bready_o;
  assign b_idx      = m_bid_i[OWT_IDX_W-1:0];

  hs_evict_owt u_owt (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_o      (owt_valid_o),
      .line_o       (owt_line_o),
      .offer_valid_o(owt_offer_valid),
      .offer_idx_o  (owt_offer_idx),
      .alloc_i      (aw_issue),
      .alloc_line_i (aw_line),
      .search_line_i(search_line),
      .search_hit_o (search_hit),
      .search_idx_o (search_idx),
      .b_valid_i    (b_take),
      .b_idx_i      (b_idx),
      .b_resp_i     (hs_resp_e'(m_bresp_i)),
      .retire_o     (retire),
      .retire_idx_o (retire_idx),
      .err_valid_o  (err_valid_o),
      .err_o        (err_o)
  );

  // AW channel
  logic        [AW_ENTRY_W-1:0] aw_head;
  hs_owt_idx_t                  aw_head_id;
  hs_line_t                     aw_head_line;
  logic                         aw_empty;
  logic                         aw_full;
  logic        [CHAN_CNT_W-1:0] aw_count;

  assign aw_ready = !aw_full && owt_offer_valid;
  assign aw_issue = aw_valid && aw_ready;

  assign owt_alloc_valid_o = aw_issue;
  assign owt_alloc_wbb_o = aw_idx;
  assign owt_alloc_idx_o = owt_offer_idx;

  hs_fifo #(
      .T    (logic [AW_ENTRY_W-1:0]),
      .DEPTH(CHAN_DEPTH)
  ) u_aw_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (aw_issue),
      .data_i ({owt_offer_idx, aw_line}),
      .pop_i  (m_awvalid_o && m_awready_i),
      .data_o (aw_head),
      .empty_o(aw_empty),
      .full_o (aw_full),
      .count_o(aw_count)
  );

  assign {aw_head_id, aw_head_line} = aw_head;
  assign m_awid_o    = M_ID_W'(aw_head_id);
  assign m_awaddr_o  = {aw_head_line, OFFSET_W'(0)};
  assign m_awlen_o   = BURST_LEN;
  assign m_awsize_o  = BURST_SIZE;
  assign m_awburst_o = BURST_INCR;
  assign m_awvalid_o = !aw_empty;

  // W channel and forwards
  logic          fwd_full;
  logic          fwd_push;
  logic          fwd_beat_valid;
  hs_fill_beat_t fwd_beat;
  logic          fwd_beat_ready;

  hs_evict_data u_data (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .wr_valid_i      (wbb_wr_valid_i),
      .wr_i            (wbb_wr_i),
      .w_push_i        (aw_issue),
      .w_push_idx_i    (aw_idx),
      .m_wdata_o       (m_wdata_o),
      .m_wstrb_o       (m_wstrb_o),
      .m_wlast_o       (m_wlast_o),
      .m_wvalid_o      (m_wvalid_o),
      .m_wready_i      (m_wready_i),
      .w_done_o        (w_done),
      .w_done_idx_o    (w_done_idx),
      .fwd_push_i      (fwd_push),
      .fwd_mshr_i      (fetch_i.mshr),
      .fwd_idx_i       (fetch_i.fwd_idx),
      .fwd_full_o      (fwd_full),
      .entry_full_i    (entry_full),
      .fwd_done_o      (fwd_done),
      .fwd_done_idx_o  (fwd_done_idx),
      .fwd_beat_valid_o(fwd_beat_valid),
      .fwd_beat_o      (fwd_beat),
      .fwd_beat_ready_i(fwd_beat_ready)
  );

  // Fetches: reads go to AR, forwards to the WBB reader
  logic         [AR_ENTRY_W-1:0] ar_head;
  hs_mshr_idx_t                  ar_head_id;
  hs_line_t                      ar_head_line;
  logic                          ar_empty;
  logic                          ar_full;
  logic                          ar_push;
  logic         [CHAN_CNT_W-1:0] ar_count;

  assign fetch_ready_o = fetch_i.fwd ? !fwd_full : !ar_full;
  assign fwd_push      = fetch_valid_i && fetch_i.fwd && !fwd_full;
  assign ar_push       = fetch_valid_i && !fetch_i.fwd && !ar_full;

  hs_fifo #(
      .T    (logic [AR_ENTRY_W-1:0]),
      .DEPTH(CHAN_DEPTH)
  ) u_ar_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (ar_push),
      .data_i ({fetch_i.mshr, fetch_i.line}),
      .pop_i  (m_arvalid_o && m_arready_i),
      .data_o (ar_head),
      .empty_o(ar_empty),
      .full_o (ar_full),
      .count_o(ar_count)
  );

  assign {ar_head_id, ar_head_line} = ar_head;
  assign m_arid_o    = M_ID_W'(ar_head_id);
  assign m_araddr_o  = {ar_head_line, OFFSET_W'(0)};
  assign m_arlen_o   = BURST_LEN;
  assign m_arsize_o  = BURST_SIZE;
  assign m_arburst_o = BURST_INCR;
  assign m_arvalid_o = !ar_empty;

  // R channel skid
  logic     [ R_ENTRY_W-1:0] r_head;
  logic     [    M_ID_W-1:0] r_head_id;
  logic     [           1:0] r_head_resp;
  logic                      r_head_last;
  hs_data_t                  r_head_data;
  logic                      r_empty;
  logic                      r_full;
  logic                      r_pop;
  logic     [CHAN_CNT_W-1:0] r_count;

  assign m_rready_o = alive_q && !r_full;

  hs_fifo #(
      .T    (logic [R_ENTRY_W-1:0]),
      .DEPTH(CHAN_DEPTH)
  ) u_r_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (m_rvalid_i && m_rready_o),
      .data_i ({m_rid_i, m_rresp_i, m_rlast_i, m_rdata_i}),
      .pop_i  (r_pop),
      .data_o (r_head),
      .empty_o(r_empty),
      .full_o (r_full),
      .count_o(r_count)
  );

  assign {r_head_id, r_head_resp, r_head_last, r_head_data} = r_head;

  // Beat number of each read burst, counted per ID
  hs_mshr_idx_t                             r_mshr;
  logic         [NUM_MSHRS-1:0][BEAT_W-1:0] r_beat_q;
  logic         [   BEAT_W-1:0]             r_beat;

  assign r_mshr = r_head_id[MSHR_IDX_W-1:0];
  assign r_beat = r_beat_q[r_mshr];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_beat_q <= '0;
    end else if (r_pop) begin
      r_beat_q[r_mshr] <= r_head_last ? '0 : r_beat + 1'b1;
    end
  end

  // Fill beats: memory reads and forwards alternate when both wait
  logic          fill_valid_q;
  hs_fill_beat_t fill_q;
  logic          fill_load;
  logic          pick_fwd;
  logic          fill_prio_fwd_q;

  assign fill_load      = (!fill_valid_q || fill_ready_i) && (!r_empty || fwd_beat_valid);
  assign pick_fwd       = fwd_beat_valid && (r_empty || fill_prio_fwd_q);
  assign r_pop          = fill_load && !pick_fwd;
  assign fwd_beat_ready = fill_load && pick_fwd;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_valid_q    <= 1'b0;
      fill_q          <= '0;
      fill_prio_fwd_q <= 1'b0;
    end else begin
      if (fill_load) begin
        fill_valid_q <= 1'b1;
        if (pick_fwd) begin
          fill_q <= fwd_beat;
        end else begin
          fill_q.mshr <= r_mshr;
          fill_q.beat <= r_beat;
          fill_q.resp <= hs_resp_e'(r_head_resp);
          fill_q.data <= r_head_data;
        end
        if (!r_empty && fwd_beat_valid) begin
          fill_prio_fwd_q <= !fill_prio_fwd_q;
        end
      end else if (fill_ready_i) begin
        fill_valid_q <= 1'b0;
      end
    end
  end

  assign fill_valid_o = fill_valid_q;
  assign fill_o       = fill_q;

  logic unused_ids;
  assign unused_ids = ^{m_bid_i, r_head_id, r_count, aw_count, ar_count};

  // Manager port handshakes
  `HS_ASSERT(aw_held, (m_awvalid_o && !m_awready_i) |=> (m_awvalid_o && $stable
                      ({m_awid_o, m_awaddr_o})))
  `HS_ASSERT(w_held, (m_wvalid_o && !m_wready_i) |=> (m_wvalid_o && $stable
                     ({m_wdata_o, m_wstrb_o, m_wlast_o})))
  `HS_ASSERT(ar_held, (m_arvalid_o && !m_arready_i) |=> (m_arvalid_o && $stable
                      ({m_arid_o, m_araddr_o})))
  `HS_ASSERT(r_held, (m_rvalid_i && !m_rready_o) |=> (m_rvalid_i && $stable
                     ({m_rid_i, m_rdata_i, m_rresp_i, m_rlast_i})))
  `HS_ASSERT(b_held, (m_bvalid_i && !m_bready_o) |=> (m_bvalid_i && $stable({m_bid_i, m_bresp_i})))
  `HS_ASSERT_KNOWN(awvalid_known, m_awvalid_o)
  `HS_ASSERT_KNOWN(wvalid_known, m_wvalid_o)
  `HS_ASSERT_KNOWN(arvalid_known, m_arvalid_o)
  `HS_ASSERT_KNOWN(rvalid_known, m_rvalid_i)
  `HS_ASSERT_KNOWN(bvalid_known, m_bvalid_i)
  `HS_ASSERT_KNOWN(awready_known, m_awready_i)
  `HS_ASSERT_KNOWN(arready_known, m_arready_i)

  // Responses name only our own IDs, and each read burst is two beats
  `HS_ASSERT(b_id_in_range, m_bvalid_i |-> (32'(m_bid_i) < NUM_OWT))
  `HS_ASSERT(r_id_in_range, m_rvalid_i |-> (32'(m_rid_i) < NUM_MSHRS))
  `HS_ASSERT(r_last_on_last_beat,
             r_pop |-> (r_head_last == (r_beat == BEAT_W'(BEATS_PER_LINE - 1))))

`ifndef HS_NO_ASSERT
  // Reads outstanding per ID
  logic [NUM_MSHRS-1:0] ar_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_open_q <= '0;
    end else begin
      if (m_arvalid_o && m_arready_i) begin
        ar_open_q[ar_head_id] <= 1'b1;
      end
      if (m_rvalid_i && m_rready_o && m_rlast_i) begin
        ar_open_q[m_rid_i[MSHR_IDX_W-1:0]] <= 1'b0;
      end
    end
  end

  `HS_ASSERT(ar_id_free, (m_arvalid_o && m_arready_i) |-> !ar_open_q[ar_head_id])
  `HS_ASSERT(r_id_open, m_rvalid_i |-> ar_open_q[m_rid_i[MSHR_IDX_W-1:0]])
`endif

  `HS_ASSERT(fetch_held, (fetch_valid_i && !fetch_ready_o) |=> (fetch_valid_i && $stable(fetch_i)))
  `HS_ASSERT(fill_held, (fill_valid_o && !fill_ready_i) |=> (fill_valid_o && $stable(fill_o)))

endmodule
