// Writeback data: the WBB RAM with its W burst and forward readers
//
// Both readers share the RAM's read port, one beat a cycle, and a read is
// issued only when its output FIFO has room for the beat, so nothing stalls
// after the RAM. W bursts go out in AW order. A forward waits until its
// entry's readout is complete, and its pin is removed when the second beat
// has been read.

module hs_evict_data
  import hs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Readout and write-around beats from the data array
    input logic       wr_valid_i,
    input hs_wbb_wr_t wr_i,

    // W bursts in AW order
    input  logic        w_push_i,
    input  hs_wbb_idx_t w_push_idx_i,
    output hs_data_t    m_wdata_o,
    output hs_strb_t    m_wstrb_o,
    output logic        m_wlast_o,
    output logic        m_wvalid_o,
    input  logic        m_wready_i,
    output logic        w_done_o,
    output hs_wbb_idx_t w_done_idx_o,

    // Forwards
    input  logic                        fwd_push_i,
    input  hs_mshr_idx_t                fwd_mshr_i,
    input  hs_wbb_idx_t                 fwd_idx_i,
    output logic                        fwd_full_o,
    input  logic          [NUM_WBB-1:0] entry_full_i,
    output logic                        fwd_done_o,
    output hs_wbb_idx_t                 fwd_done_idx_o,
    output logic                        fwd_beat_valid_o,
    output hs_fill_beat_t               fwd_beat_o,
    input  logic                        fwd_beat_ready_i
);

  `include "hs_assert.svh"

  localparam int unsigned RAM_DEPTH = NUM_WBB * BEATS_PER_LINE;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int unsigned RAM_W = BEAT_BYTES + DATA_W;
  localparam int unsigned W_DEPTH = 3;
  localparam int unsigned W_CNT_W = $clog2(W_DEPTH + 1);
  localparam int unsigned W_ENTRY_W = 1 + WBB_IDX_W + RAM_W;
  localparam int unsigned FWD_DEPTH = 2;
  localparam int unsigned FWD_CNT_W = $clog2(FWD_DEPTH + 1);
  localparam int unsigned FWD_REQ_W = MSHR_IDX_W + WBB_IDX_W;
  localparam int unsigned FILL_BEAT_W = $bits(hs_fill_beat_t);
  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(BEATS_PER_LINE - 1);

  // WBB RAM: strobes above data, one row per beat. A damaged word of a
  // readout is stored with its strobes low, so its writeback leaves memory's
  // copy of that word alone. Only readouts fill forwardable entries, and
  // their strobes are otherwise all set, so a forwarded beat with any strobe
  // low holds a damaged word and answers SLVERR.
  hs_strb_t wr_strb;

  always_comb begin
    for (int unsigned i = 0; i < BEAT_BYTES; i++) begin
      wr_strb[i] = wr_i.strb[i] && !wr_i.poison[i/(WORD_W/8)];
    end
  end

  logic                  ram_re;
  logic [RAM_ADDR_W-1:0] ram_raddr;
  logic [     RAM_W-1:0] ram_rdata;

  hs_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(RAM_W)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata),
      .we_i   (wr_valid_i),
      .waddr_i({wr_i.idx, wr_i.beat}),
      .wdata_i({wr_strb, wr_i.data})
  );

  // W order queue, one entry per AW
  hs_wbb_idx_t                         w_head;
  logic                                w_queue_empty;
  logic                                w_queue_full;
  logic                                w_queue_pop;
  logic        [$clog2(NUM_WBB+1)-1:0] w_queue_count;

  hs_fifo #(
      .T    (logic [WBB_IDX_W-1:0]),
      .DEPTH(NUM_WBB)
  ) u_w_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (w_push_i),
      .data_i (w_push_idx_i),
      .pop_i  (w_queue_pop),
      .data_o (w_head),
      .empty_o(w_queue_empty),
      .full_o (w_queue_full),
      .count_o(w_queue_count)
  );

  // Forward queue
  logic         [FWD_REQ_W-1:0] fwd_head;
  hs_mshr_idx_t                 fwd_head_mshr;
  hs_wbb_idx_t                  fwd_head_idx;
  logic                         fwd_queue_empty;
  logic                         fwd_queue_pop;
  logic         [FWD_CNT_W-1:0] fwd_queue_count;

  hs_fifo #(
      .T    (logic [FWD_REQ_W-1:0]),
      .DEPTH(FWD_DEPTH)
  ) u_fwd_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (fwd_push_i),
      .data_i ({fwd_mshr_i, fwd_idx_i}),
      .pop_i  (fwd_queue_pop),
      .data_o (fwd_head),
      .empty_o(fwd_queue_empty),
      .full_o (fwd_full_o),
      .count_o(fwd_queue_count)
  );

  assign {fwd_head_mshr, fwd_head_idx} = fwd_head;

  // Output FIFOs, filled one cycle after each read
  logic         [  W_ENTRY_W-1:0] w_out_in;
  logic         [  W_ENTRY_W-1:0] w_out_head;
  logic                           w_out_push;
  logic                           w_out_pop;
  logic                           w_out_empty;
  logic                           w_out_full;
  logic         [    W_CNT_W-1:0] w_out_count;
  logic         [FILL_BEAT_W-1:0] fwd_out_in;
  logic         [FILL_BEAT_W-1:0] fwd_out_head;
  logic                           fwd_out_push;
  logic                           fwd_out_empty;
  logic                           fwd_out_full;
  logic         [  FWD_CNT_W-1:0] fwd_out_count;

  // Read in flight
  logic                           rd_valid_q;
  logic                           rd_to_w_q;
  logic                           rd_last_q;
  hs_wbb_idx_t                    rd_idx_q;
  hs_mshr_idx_t                   rd_mshr_q;
  logic         [     BEAT_W-1:0] rd_beat_q;

  // Read arbitration. Room is counted against the FIFO and the beat in
  // flight, and the two readers alternate when both are ready.
  logic                           w_room;
  logic                           fwd_room;
  logic                           w_want;
  logic                           fwd_want;
  logic                           grant_w;
  logic                           grant_fwd;
  logic                           prio_fwd_q;
  logic         [     BEAT_W-1:0] w_beat_q;
  logic         [     BEAT_W-1:0] fwd_beat_q;

  assign w_room         = (32'(w_out_count) + 32'(rd_valid_q && rd_to_w_q)) < W_DEPTH;
  assign fwd_room       = (32'(fwd_out_count) + 32'(rd_valid_q && !rd_to_w_q)) < FWD_DEPTH;
  assign w_want         = !w_queue_empty && w_room;
  assign fwd_want       = !fwd_queue_empty && entry_full_i[fwd_head_idx] && fwd_room;

  assign grant_fwd      = fwd_want && (!w_want || prio_fwd_q);
  assign grant_w        = w_want && !grant_fwd;

  assign ram_re         = grant_w || grant_fwd;
  assign ram_raddr      = grant_fwd ? {fwd_head_idx, fwd_beat_q} : {w_head, w_beat_q};
  assign w_queue_pop    = grant_w && (w_beat_q == LAST_BEAT);
  assign fwd_queue_pop  = grant_fwd && (fwd_beat_q == LAST_BEAT);

  assign fwd_done_o     = fwd_queue_pop;
  assign fwd_done_idx_o = fwd_head_idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prio_fwd_q <= 1'b0;
      w_beat_q   <= '0;
      fwd_beat_q <= '0;
      rd_valid_q <= 1'b0;
      rd_to_w_q  <= 1'b0;
      rd_last_q  <= 1'b0;
      rd_idx_q   <= '0;
      rd_mshr_q  <= '0;
      rd_beat_q  <= '0;
    end else begin
      if (w_want && fwd_want) begin
        prio_fwd_q <= !prio_fwd_q;
      end
      if (grant_w) begin
        w_beat_q <= w_beat_q + 1'b1;
      end
      if (grant_fwd) begin
        fwd_beat_q <= fwd_beat_q + 1'b1;
      end

      rd_valid_q <= ram_re;
      if (ram_re) begin
        rd_to_w_q <= grant_w;
        rd_last_q <= grant_w ? (w_beat_q == LAST_BEAT) : (fwd_beat_q == LAST_BEAT);
        rd_idx_q  <= grant_w ? w_head : fwd_head_idx;
        rd_mshr_q <= fwd_head_mshr;
        rd_beat_q <= fwd_beat_q;
      end
    end
  end

  // W beats
  hs_fill_beat_t fwd_out_beat;

  assign w_out_push = rd_valid_q && rd_to_w_q;
  assign w_out_in   = {rd_last_q, rd_idx_q, ram_rdata};

  hs_fifo #(
      .T    (logic [W_ENTRY_W-1:0]),
      .DEPTH(W_DEPTH)
  ) u_w_out (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (w_out_push),
      .data_i (w_out_in),
      .pop_i  (w_out_pop),
      .data_o (w_out_head),
      .empty_o(w_out_empty),
      .full_o (w_out_full),
      .count_o(w_out_count)
  );

  assign {m_wlast_o, w_done_idx_o, m_wstrb_o, m_wdata_o} = w_out_head;
  assign m_wvalid_o = !w_out_empty;
  assign w_out_pop = m_wvalid_o && m_wready_i;
  assign w_done_o = w_out_pop && m_wlast_o;

  // Forward beats
  always_comb begin
    fwd_out_beat      = '0;
    fwd_out_beat.mshr = rd_mshr_q;
    fwd_out_beat.beat = rd_beat_q;
    fwd_out_beat.resp = (&ram_rdata[DATA_W+:BEAT_BYTES]) ? RESP_OKAY : RESP_SLVERR;
    fwd_out_beat.data = ram_rdata[DATA_W-1:0];
  end

  assign fwd_out_push = rd_valid_q && !rd_to_w_q;
  assign fwd_out_in   = fwd_out_beat;

  hs_fifo #(
      .T    (logic [FILL_BEAT_W-1:0]),
      .DEPTH(FWD_DEPTH)
  ) u_fwd_out (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (fwd_out_push),
      .data_i (fwd_out_in),
      .pop_i  (fwd_beat_valid_o && fwd_beat_ready_i),
      .data_o (fwd_out_head),
      .empty_o(fwd_out_empty),
      .full_o (fwd_out_full),
      .count_o(fwd_out_count)
  );

  assign fwd_beat_valid_o = !fwd_out_empty;
  assign fwd_beat_o       = fwd_out_head;

  logic unused_flags;
  assign unused_flags = ^{w_out_full, fwd_out_full, w_queue_full, w_queue_count, fwd_queue_count};

  `HS_ASSERT(w_queue_no_overflow, w_push_i |-> !w_queue_full)
  `HS_ASSERT(w_out_no_overflow, w_out_push |-> !w_out_full)
  `HS_ASSERT(fwd_out_no_overflow, fwd_out_push |-> !fwd_out_full)
  `HS_ASSERT(one_reader, !(grant_w && grant_fwd))
  `HS_ASSERT(w_burst_held, (m_wvalid_o && !m_wready_i) |=> (m_wvalid_o && $stable(w_out_head)))
  `HS_ASSERT(fwd_beat_held,
             (fwd_beat_valid_o && !fwd_beat_ready_i) |=> (fwd_beat_valid_o && $stable(fwd_beat_o)))
  `HS_ASSERT_KNOWN(wr_valid_known, wr_valid_i)
  `HS_ASSERT_KNOWN(w_ready_known, m_wready_i)

endmodule
