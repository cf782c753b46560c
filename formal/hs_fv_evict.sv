// Proof harness for hs_evict: one writeback per WBB allocation, and its B in time

module hs_fv_evict
  import hs_pkg::*;
#(
    parameter int unsigned READY_LOW = 2,
    parameter int unsigned B_LATENCY = 3,
    parameter int unsigned READOUT   = 6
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

  localparam int unsigned WAIT_W = 4;
  localparam int unsigned AGE_W = 8;

  // Budgets in cycles. An AW waits behind the bursts of every other
  // outstanding write, each beat held for up to READY_LOW cycles.
  localparam int unsigned OWT_BOUND = 1 + NUM_OWT * BEATS_PER_LINE * (READY_LOW + 1) + B_LATENCY;
  // A ready entry waits at most for the B of an OWT entry allocated before
  // it became ready.
  localparam int unsigned READY_WAIT = OWT_BOUND;
  localparam int unsigned PRE_READY = (OWT_BOUND > READOUT) ? OWT_BOUND : READOUT;
  localparam int unsigned HANDOVER = PRE_READY + READY_WAIT;
  localparam int unsigned BEFORE_READY = OWT_BOUND + HANDOVER;
  localparam int unsigned ISSUE_BOUND = BEFORE_READY + READY_WAIT;
  localparam int unsigned WRITEBACK_BOUND = ISSUE_BOUND + OWT_BOUND;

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
  logic [NUM_WBB-1:0][        WAIT_W-1:0] owed_age_q;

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

  // Memory model. Memory answers B for an OWT entry once it has taken both
  // its AW and the last beat of its W burst. W bursts follow AW order, so we
  // match each burst to its AW through the OWT index that the entry's AW
  // took, rather than keeping the port's AW order in a queue.
  hs_owt_idx_t [NUM_WBB-1:0]             entry_owt_q;
  logic        [NUM_OWT-1:0]             aw_in_q;
  logic        [NUM_OWT-1:0]             w_in_q;
  logic        [NUM_OWT-1:0][WAIT_W-1:0] b_age_q;
  logic        [ WAIT_W-1:0]             aw_stall_q;
  logic        [ WAIT_W-1:0]             w_stall_q;
  logic                                  aw_take;
  logic                                  w_last_take;
  logic                                  b_take;
  hs_owt_idx_t                           b_idx;
  hs_owt_idx_t                           aw_id;
  hs_owt_idx_t                           w_owt;

  assign aw_take     = m_awvalid && m_awready_i;
  assign w_last_take = m_wvalid && m_wready_i && m_wlast;
  assign b_take      = m_bvalid_i && m_bready;
  assign b_idx       = m_bid_i[OWT_IDX_W-1:0];
  assign aw_id       = m_awid[OWT_IDX_W-1:0];
  assign w_owt       = entry_owt_q[u_dut.w_done_idx];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_owt_q <= '0;
      aw_in_q     <= '0;
      w_in_q      <= '0;
      b_age_q     <= '0;
      aw_stall_q  <= '0;
      w_stall_q   <= '0;
    end else begin
      if (u_dut.aw_issue) begin
        entry_owt_q[u_dut.aw_idx] <= u_dut.owt_offer_idx;
      end
      for (int unsigned o = 0; o < NUM_OWT; o++) begin
        if (b_take && (b_idx == OWT_IDX_W'(o))) begin
          aw_in_q[o] <= 1'b0;
          w_in_q[o]  <= 1'b0;
        end else begin
          if (aw_take && (aw_id == OWT_IDX_W'(o))) begin
            aw_in_q[o] <= 1'b1;
          end
          if (w_last_take && (w_owt == OWT_IDX_W'(o))) begin
            w_in_q[o] <= 1'b1;
          end
        end
        b_age_q[o] <= (aw_in_q[o] && w_in_q[o] && !(b_take && (b_idx == OWT_IDX_W'(o))))
            ? b_age_q[o] + 1'b1 : '0;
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

    // Data array: readout beats of allocated entries, each once, the last
    // within READOUT cycles of the allocation
    if (wbb_wr_valid_i) begin
      assume (owed_q[wbb_wr_i.idx] && !beat_done_q[wbb_wr_i.idx][wbb_wr_i.beat]);
    end
    for (int unsigned e = 0; e < NUM_WBB; e++) begin
      assume (!owed_q[e] || (32'(owed_age_q[e]) < READOUT));
    end

    // Memory: AWREADY and WREADY low for at most READY_LOW cycles in a row,
    // and B for a write whose AW and W burst are in, within B_LATENCY cycles
    assume (32'(aw_stall_q) <= READY_LOW);
    assume (32'(w_stall_q) <= READY_LOW);
    if (m_bvalid_i) begin
      assume (32'(m_bid_i) < NUM_OWT);
      assume (aw_in_q[b_idx] && w_in_q[b_idx]);
    end
    for (int unsigned o = 0; o < NUM_OWT; o++) begin
      assume (32'(b_age_q[o]) < B_LATENCY);
    end
  end

  // Ages of every entry waiting for its AW, of its wait once it is ready to
  // send, and of every OWT entry, each counted from the cycle it began
  logic        [NUM_WBB-1:0]            waiting;
  logic        [NUM_WBB-1:0]            ready;
  logic        [NUM_WBB-1:0]            dep_entry;
  logic        [NUM_WBB-1:0]            dep_write;
  hs_wbb_idx_t [NUM_WBB-1:0]            dep_entry_idx;
  hs_owt_idx_t [NUM_WBB-1:0]            dep_write_idx;
  logic        [NUM_WBB-1:0][AGE_W-1:0] issue_age_q;
  logic        [NUM_WBB-1:0][AGE_W-1:0] ready_age_q;
  logic        [NUM_OWT-1:0][AGE_W-1:0] owt_age_q;

  function automatic logic [AGE_W-1:0] older(logic [AGE_W-1:0] age);
    return age + AGE_W'(age != '1);
  endfunction

  always_comb begin
    for (int unsigned e = 0; e < NUM_WBB; e++) begin
      waiting[e] = wbb_valid[e] && !u_dut.u_wbb.aw_sent_q[e];
      ready[e] = waiting[e] && !u_dut.u_wbb.dep_valid_q[e] && (u_dut.u_wbb.written_q[e] == '1);
      dep_entry[e] = u_dut.u_wbb.dep_valid_q[e] && !u_dut.u_wbb.dep_owt_q[e];
      dep_write[e] = u_dut.u_wbb.dep_valid_q[e] && u_dut.u_wbb.dep_owt_q[e];
      dep_entry_idx[e] = u_dut.u_wbb.dep_idx_q[e][WBB_IDX_W-1:0];
      dep_write_idx[e] = u_dut.u_wbb.dep_idx_q[e][OWT_IDX_W-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_age_q <= '0;
      ready_age_q <= '0;
      owt_age_q   <= '0;
    end else begin
      for (int unsigned e = 0; e < NUM_WBB; e++) begin
        issue_age_q[e] <= waiting[e] ? older(issue_age_q[e]) : AGE_W'(1);
        ready_age_q[e] <= ready[e] ? older(ready_age_q[e]) : AGE_W'(1);
      end
      for (int unsigned o = 0; o < NUM_OWT; o++) begin
        owt_age_q[o] <= owt_valid[o] ? older(owt_age_q[o]) : AGE_W'(1);
      end
    end
  end

`ifdef HS_FV_BOUND
  // Each entry's wait is tied to the age of what it waits for. An entry
  // waits on an older entry of its line, which itself waits only on an OWT
  // entry older than both, and then on the OWT entry of that older entry's
  // AW. A ready entry waits for a free OWT entry and the arbiter.
  for (genvar e = 0; e < NUM_WBB; e++) begin : g_issue_bound
    logic [AGE_W-1:0] other_age;
    logic [AGE_W-1:0] write_age;
    assign other_age = issue_age_q[dep_entry_idx[e]];
    assign write_age = owt_age_q[dep_write_idx[e]];

    readout_age :
    assert property (@(posedge clk_i) !rst_ni || !owed_q[e]
                     || (waiting[e] && (32'(issue_age_q[e]) == 32'(owed_age_q[e]) + 1)));
    entry_dep_age :
    assert property (@(posedge clk_i) !rst_ni || !waiting[e] || !dep_entry[e]
                     || ((dep_entry_idx[e] != WBB_IDX_W'(e)) && waiting[dep_entry_idx[e]]
                     && !dep_entry[dep_entry_idx[e]] && (other_age > issue_age_q[e])
                     && (!dep_write[dep_entry_idx[e]]
                     || (owt_age_q[dep_write_idx[dep_entry_idx[e]]] > issue_age_q[e]))
                     && (!ready[dep_entry_idx[e]]
                     || (32'(issue_age_q[e]) <= 32'(ready_age_q[dep_entry_idx[e]]) + PRE_READY))));
    write_dep_age :
    assert property (@(posedge clk_i) !rst_ni || !waiting[e] || !dep_write[e]
                     || (owt_valid[dep_write_idx[e]] && (32'(issue_age_q[e]) <= 32'(write_age) + HANDOVER)));
    ready_age :
    assert property (@(posedge clk_i) !rst_ni || !ready[e]
                     || (32'(issue_age_q[e]) <= 32'(ready_age_q[e]) + BEFORE_READY));
    ready_bound :
    assert property (@(posedge clk_i) !rst_ni || !ready[e] || (32'(ready_age_q[e]) <= READY_WAIT));
    issue_bound :
    assert property (@(posedge clk_i) !rst_ni || !waiting[e] || (32'(issue_age_q[e]) <= ISSUE_BOUND));
  end

  for (genvar o = 0; o < NUM_OWT; o++) begin : g_owt_bound
    owt_bound :
    assert property (@(posedge clk_i) !rst_ni || !owt_valid[o] || (32'(owt_age_q[o]) <= OWT_BOUND));
  end
`endif

  // Helper invariants are proved in the prove task and assumed in the bound
  // task, which only proves the ages.
`ifdef HS_FV_BOUND
  `define HS_FV_HELPER(name) name``_holds : assume property (@(posedge clk_i) !rst_ni || name)
`else
  `define HS_FV_HELPER(name) name``_holds : assert property (@(posedge clk_i) !rst_ni || name)
`endif

  // Helper invariant of the FIFOs: the write pointer sits count entries past
  // the read pointer
  function automatic logic fifo_pointers(int unsigned depth, int unsigned rd_ptr,
                                         int unsigned wr_ptr, int unsigned count);
    return (count <= depth) && (rd_ptr < depth) && (wr_ptr == (rd_ptr + count) % depth);
  endfunction

  logic fifo_consistent;
  assign fifo_consistent = (fifo_pointers(
      2, 32'(u_dut.u_aw_fifo.rd_ptr_q), 32'(u_dut.u_aw_fifo.wr_ptr_q), 32'(u_dut.u_aw_fifo.count_q)
  ) && fifo_pointers(
      NUM_WBB,
      32'(u_dut.u_data.u_w_queue.rd_ptr_q),
      32'(u_dut.u_data.u_w_queue.wr_ptr_q),
      32'(u_dut.u_data.u_w_queue.count_q)
  ) && fifo_pointers(
      3,
      32'(u_dut.u_data.u_w_out.rd_ptr_q),
      32'(u_dut.u_data.u_w_out.wr_ptr_q),
      32'(u_dut.u_data.u_w_out.count_q)
  ));
  `HS_FV_HELPER(fifo_consistent);

  // Helper invariants of the W path. Every entry that has sent its AW and
  // not finished its burst owns exactly one last beat in the W queue, the
  // read stage or the W output FIFO, and a first beat is always followed by
  // the last beat of its own entry.
  localparam int unsigned RAM_W = BEAT_BYTES + DATA_W;
  localparam int unsigned W_OUT_DEPTH = 3;

  logic        [    NUM_WBB-1:0] queue_live;
  hs_wbb_idx_t [    NUM_WBB-1:0] queue_idx;
  logic        [W_OUT_DEPTH-1:0] out_live;
  logic        [W_OUT_DEPTH-1:0] out_last;
  hs_wbb_idx_t [W_OUT_DEPTH-1:0] out_idx;
  logic                          stage_live;
  logic                          stage_last;
  hs_wbb_idx_t                   stage_idx;
  logic                          beat_one;
  logic        [    NUM_WBB-1:0] burst_open;
  logic        [    NUM_WBB-1:0] tokens_match;
  logic        [    NUM_WBB-1:0] items_open;
  logic        [W_OUT_DEPTH-1:0] out_followed;

  always_comb begin
    for (int unsigned k = 0; k < NUM_WBB; k++) begin
      queue_live[k] = 32'(u_dut.u_data.u_w_queue.count_q) > k;
      queue_idx[k] = u_dut.u_data.u_w_queue.mem_q[(32'(u_dut.u_data.u_w_queue.rd_ptr_q)+k)%NUM_WBB];
    end
    for (int unsigned k = 0; k < W_OUT_DEPTH; k++) begin
      logic [RAM_W+WBB_IDX_W:0] item;
      item        = u_dut.u_data.u_w_out.mem_q[(32'(u_dut.u_data.u_w_out.rd_ptr_q)+k)%W_OUT_DEPTH];
      out_live[k] = 32'(u_dut.u_data.u_w_out.count_q) > k;
      out_last[k] = item[RAM_W+WBB_IDX_W];
      out_idx[k]  = item[RAM_W+:WBB_IDX_W];
    end
    stage_live = u_dut.u_data.rd_valid_q && u_dut.u_data.rd_to_w_q;
    stage_last = u_dut.u_data.rd_last_q;
    stage_idx  = u_dut.u_data.rd_idx_q;
    beat_one   = u_dut.u_data.w_beat_q != '0;

    for (int unsigned e = 0; e < NUM_WBB; e++) begin
      int unsigned tokens;
      burst_open[e] = wbb_valid[e] && u_dut.u_wbb.aw_sent_q[e] && !u_dut.u_wbb.w_done_q[e];
      tokens = 0;
      for (int unsigned k = 0; k < NUM_WBB; k++) begin
        tokens += 32'(queue_live[k] && (queue_idx[k] == WBB_IDX_W'(e)));
      end
      for (int unsigned k = 0; k < W_OUT_DEPTH; k++) begin
        tokens += 32'(out_live[k] && out_last[k] && (out_idx[k] == WBB_IDX_W'(e)));
      end
      tokens += 32'(stage_live && stage_last && (stage_idx == WBB_IDX_W'(e)));
      tokens_match[e] = tokens == 32'(burst_open[e]);
    end

    items_open = '1;
    for (int unsigned k = 0; k < NUM_WBB; k++) begin
      if (queue_live[k] && !burst_open[queue_idx[k]]) begin
        items_open = '0;
      end
    end
    for (int unsigned k = 0; k < W_OUT_DEPTH; k++) begin
      if (out_live[k] && !burst_open[out_idx[k]]) begin
        items_open = '0;
      end
    end
    if (stage_live && !burst_open[stage_idx]) begin
      items_open = '0;
    end

    for (int unsigned k = 0; k < W_OUT_DEPTH; k++) begin
      if (!out_live[k] || out_last[k]) begin
        out_followed[k] = 1'b1;
      end else if ((k + 1 < W_OUT_DEPTH) && out_live[k+1]) begin
        out_followed[k] = out_last[k+1] && (out_idx[k+1] == out_idx[k]);
      end else if (stage_live) begin
        out_followed[k] = stage_last && (stage_idx == out_idx[k]);
      end else begin
        out_followed[k] = beat_one && queue_live[0] && (queue_idx[0] == out_idx[k]);
      end
    end
  end

  // Forwards are tied off, so their queues stay empty
  logic forwards_idle;
  assign forwards_idle = (u_dut.u_data.u_fwd_queue.count_q == '0)
      && (u_dut.u_data.u_fwd_out.count_q == '0)
      && (!u_dut.u_data.rd_valid_q || u_dut.u_data.rd_to_w_q);
  `HS_FV_HELPER(forwards_idle);

  logic w_tokens;
  assign w_tokens = (tokens_match == '1);
  `HS_FV_HELPER(w_tokens);

  logic w_items_open;
  assign w_items_open = items_open;
  `HS_FV_HELPER(w_items_open);

  logic w_out_followed;
  assign w_out_followed = (out_followed == '1);
  `HS_FV_HELPER(w_out_followed);

  logic w_stage_followed;
  assign w_stage_followed = !stage_live || stage_last
      || (beat_one && queue_live[0] && (queue_idx[0] == stage_idx));
  `HS_FV_HELPER(w_stage_followed);

  logic        w_beat_started;
  hs_wbb_idx_t w_out_tail;
  logic        w_out_tail_last;

  assign w_out_tail = out_idx[32'(u_dut.u_data.u_w_out.count_q)-1];
  assign w_out_tail_last = out_last[32'(u_dut.u_data.u_w_out.count_q)-1];
  assign w_beat_started = !beat_one || (queue_live[0]
      && ((stage_live && !stage_last && (stage_idx == queue_idx[0]))
      || (!stage_live && (u_dut.u_data.u_w_out.count_q != '0) && !w_out_tail_last
      && (w_out_tail == queue_idx[0]))));
  `HS_FV_HELPER(w_beat_started);

  // Helper invariants of the AW queue, the OWT and the memory model. Every
  // live OWT entry has its AW either in the AW queue or taken by memory, and
  // its W burst either open in its WBB entry or taken.
  localparam int unsigned AW_DEPTH = 2;

  logic        [AW_DEPTH-1:0] aw_live;
  hs_owt_idx_t [AW_DEPTH-1:0] aw_queue_id;
  hs_line_t    [AW_DEPTH-1:0] aw_queue_line;
  logic        [ NUM_OWT-1:0] owt_consistent;
  logic        [ NUM_WBB-1:0] burst_consistent;

  always_comb begin
    for (int unsigned k = 0; k < AW_DEPTH; k++) begin
      logic [OWT_IDX_W+LINE_W-1:0] item;
      item             = u_dut.u_aw_fifo.mem_q[(32'(u_dut.u_aw_fifo.rd_ptr_q)+k)%AW_DEPTH];
      aw_live[k]       = 32'(u_dut.u_aw_fifo.count_q) > k;
      aw_queue_id[k]   = item[LINE_W+:OWT_IDX_W];
      aw_queue_line[k] = item[LINE_W-1:0];
    end

    for (int unsigned o = 0; o < NUM_OWT; o++) begin
      int unsigned queued;
      int unsigned bursts;
      queued = 0;
      bursts = 0;
      for (int unsigned k = 0; k < AW_DEPTH; k++) begin
        queued += 32'(aw_live[k] && (aw_queue_id[k] == OWT_IDX_W'(o)));
      end
      for (int unsigned e = 0; e < NUM_WBB; e++) begin
        bursts += 32'(burst_open[e] && (entry_owt_q[e] == OWT_IDX_W'(o)));
      end
      if (owt_valid[o]) begin
        owt_consistent[o] = (queued == 32'(!aw_in_q[o])) && (bursts == 32'(!w_in_q[o]));
      end else begin
        owt_consistent[o] = (queued == 0) && (bursts == 0) && !aw_in_q[o] && !w_in_q[o];
      end
    end

    for (int unsigned k = 0; k < AW_DEPTH; k++) begin
      if (aw_live[k] && (owt_line[aw_queue_id[k]] != aw_queue_line[k])) begin
        owt_consistent = '0;
      end
    end
  end

  logic owt_tables;
  assign owt_tables = (owt_consistent == '1);
  `HS_FV_HELPER(owt_tables);

  logic owt_offer_free;
  assign owt_offer_free = !u_dut.owt_offer_valid || !owt_valid[u_dut.owt_offer_idx];
  `HS_FV_HELPER(owt_offer_free);

  // Helper invariants of the entry flags and the tag pipeline model
  logic wbb_offers_free;
  assign wbb_offers_free = (!rsv_valid[0] || !(wbb_valid[rsv_idx[0]] || u_dut.u_wbb.reserved_q[rsv_idx[0]]))
      && (!rsv_valid[1] || !(wbb_valid[rsv_idx[1]] || u_dut.u_wbb.reserved_q[rsv_idx[1]]))
      && (!(rsv_valid[0] && rsv_valid[1]) || (rsv_idx[0] != rsv_idx[1]));
  `HS_FV_HELPER(wbb_offers_free);

  for (genvar e = 0; e < NUM_WBB; e++) begin : g_entry_helpers
    logic entry_flags;
    assign entry_flags = (!u_dut.u_wbb.w_done_q[e] || u_dut.u_wbb.aw_sent_q[e])
        && (!u_dut.u_wbb.aw_sent_q[e] || (wbb_valid[e] && !u_dut.u_wbb.dep_valid_q[e]
        && (u_dut.u_wbb.written_q[e] == '1)));
    `HS_FV_HELPER(entry_flags);

    logic entry_busy;
    assign entry_busy = !(wbb_valid[e] && u_dut.u_wbb.reserved_q[e]);
    `HS_FV_HELPER(entry_busy);

    logic entry_model;
    assign entry_model = (taken_q[e] == u_dut.u_wbb.reserved_q[e])
        && (owed_q[e] == (wbb_valid[e] && (u_dut.u_wbb.written_q[e] != '1)))
        && (wbb_valid[e] ? (beat_done_q[e] == u_dut.u_wbb.written_q[e])
        : (u_dut.u_wbb.written_q[e] == '0));
    `HS_FV_HELPER(entry_model);
  end

  // Followed allocation
  typedef enum logic [1:0] {
    TRACK_IDLE,
    TRACK_HELD,
    TRACK_DONE
  } track_e;

  track_e                  track_q;
  hs_wbb_idx_t             track_entry_q;
  hs_line_t                track_line_q;
  logic                    track_around_q;
  logic        [      1:0] track_issued_q;
  hs_owt_idx_t             track_owt_q;
  logic        [      1:0] track_sent_q;
  logic                    track_released_q;
  logic        [AGE_W-1:0] track_age_q;

  logic                    pick;
  logic                    pick_bank;
  logic                    issue_own;
  logic                    sent_own;
  logic                    released_own;
  logic                    retired_own;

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
      track_age_q      <= '0;
    end else begin
      if (track_q == TRACK_HELD) begin
        track_age_q <= older(track_age_q);
      end
      if (pick) begin
        track_age_q    <= AGE_W'(1);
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

  // Helper invariants of the followed allocation
  logic track_state;
  always_comb begin
    case (track_q)
      TRACK_IDLE: track_state = (track_issued_q == '0) && (track_sent_q == '0) && !track_released_q;
      TRACK_HELD: begin
        if (track_issued_q == '0) begin
          track_state = waiting[track_entry_q] && (wbb_line[track_entry_q] == track_line_q)
              && !track_released_q && (track_sent_q == '0);
        end else begin
          track_state = (track_issued_q == 2'd1) && owt_valid[track_owt_q]
              && (owt_line[track_owt_q] == track_line_q)
              && (track_sent_q == 2'(aw_in_q[track_owt_q]))
              && (track_released_q || (wbb_valid[track_entry_q]
              && u_dut.u_wbb.aw_sent_q[track_entry_q]
              && (entry_owt_q[track_entry_q] == track_owt_q)));
        end
      end
      default: track_state = 1'b1;
    endcase
  end
  `HS_FV_HELPER(track_state);

  // One AW from the entry, and none after it is released
  writeback_issued_once :
  assert property (@(posedge clk_i) !rst_ni || (track_issued_q <= 2'd1));
  writeback_issued_before_release :
  assert property (@(posedge clk_i) !rst_ni || !released_own || (track_issued_q != '0) || issue_own);

`ifdef HS_FV_BOUND
  // Its B within the budget, counted from the allocation cycle
  track_age :
  assert property (@(posedge clk_i) !rst_ni || (track_q != TRACK_HELD)
                   || ((track_issued_q == '0) ? (track_age_q == issue_age_q[track_entry_q])
                   : (32'(track_age_q) <= 32'(owt_age_q[track_owt_q]) + ISSUE_BOUND)));
  writeback_bound :
  assert property (@(posedge clk_i) !rst_ni || (track_q != TRACK_HELD)
                   || (32'(track_age_q) <= WRITEBACK_BOUND));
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
