// Fill path of the MSHR file
//
// Fill beats from the memory port pass through a two-entry FIFO to the data
// array, which writes them into the MSHR's way, sends them to read rows or
// writes them around for an atomic without a way. For a fill that serves the
// reads at the front of its list, we keep the first beat in a small RAM until
// the second is known to be good, then walk the served reads and queue both
// copies of each behind the second beat. The MSHR file sees the fill done when
// its last beat leaves the FIFO, and a failed fill is logged and answers a
// write primary here.

module hs_mshr_fill
  import hs_pkg::*;
#(
    localparam int unsigned COUNT_W = $clog2(MSHR_TARGETS + 1),
    localparam int unsigned SLOT_W  = (MSHR_TARGETS > 1) ? $clog2(MSHR_TARGETS) : 1,
    localparam int unsigned BANK_W  = $clog2(NUM_TAG_BANKS)
) (
    input logic clk_i,
    input logic rst_ni,

    // Fill beats from the memory port
    input  logic          fill_valid_i,
    input  hs_fill_beat_t fill_i,
    output logic          fill_ready_o,

    // State of the MSHR that fill_i names
    input logic                      entry_alloc_i,
    input logic                      entry_err_i,
    input logic        [COUNT_W-1:0] entry_serve_i,
    input hs_line_t                  entry_line_i,
    input hs_way_t                   entry_way_i,
    input hs_wbb_idx_t               entry_around_idx_i,
    input hs_req_t                   entry_primary_i,
    input logic        [COUNT_W-1:0] lead_reads_i,
    input logic        [ SLOT_W-1:0] lead_head_i,

    // Entry updates: targets counted at a first beat, a failed beat taken,
    // and a last beat gone to the data array
    output logic                       count_o,
    output logic         [COUNT_W-1:0] serve_count_o,
    output logic                       fail_o,
    output logic                       done_o,
    output hs_mshr_idx_t               done_mshr_o,

    // Target RAM reads of the served reads, one list slot at a time
    output logic                             walk_read_o,
    output hs_mshr_idx_t                     walk_mshr_o,
    output logic         [       BANK_W-1:0] walk_bank_o,
    output logic         [       SLOT_W-1:0] walk_slot_o,
    output logic                             walk_hold_o,
    input  hs_target_t   [NUM_TAG_BANKS-1:0] target_i,

    // Fill beats and copies into the data array
    output logic        fill_op_valid_o,
    output hs_fill_op_t fill_op_o,
    input  logic        fill_op_ready_i,

    // Write responses for write primaries whose fill failed
    output logic      bresp_valid_o,
    output hs_bresp_t bresp_o,

    output logic        err_valid_o,
    output hs_err_evt_t err_o
);

  `include "hs_assert.svh"

  localparam int unsigned FILL_FIFO_DEPTH = 2;
  localparam int unsigned FILL_OP_W = $bits(hs_fill_op_t);
  localparam int unsigned FILL_ENTRY_W = FILL_OP_W + MSHR_IDX_W + 2 + WSLOT_W;
  localparam int unsigned FILL_CNT_W = $clog2(FILL_FIFO_DEPTH + 1);
  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(BEATS_PER_LINE - 1);

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [BANK_W-1:0] bank_t;

  // Fill beat lookup
  hs_mshr_idx_t fill_idx;
  logic         fill_take;
  logic         fill_first;
  logic         fill_err;
  logic         fill_err_any;
  logic         fill_last;
  logic         fill_write_like;
  logic         fill_atomic;
  logic         fill_around;
  logic         fill_returns;
  logic         fill_serves;
  bank_t        fill_bank;
  count_t       serve_count;
  logic         walk_needed;
  hs_fill_op_t  fill_op_in;
  hs_fill_op_t  copy_op;
  logic         done_bresp_in;
  logic         fill_wait_q;

  assign fill_idx = fill_i.mshr;
  assign fill_first = (fill_i.beat == '0);
  assign fill_err = (fill_i.resp == RESP_SLVERR) || (fill_i.resp == RESP_DECERR);
  assign fill_err_any = entry_err_i || fill_err;
  assign fill_last = (fill_i.beat == LAST_BEAT);
  assign fill_write_like = (entry_primary_i.op != OP_READ);
  assign fill_atomic = (entry_primary_i.op == OP_ATOMIC);
  assign fill_around = fill_atomic && !entry_alloc_i;
  assign fill_returns = fill_atomic && atomic_returns(entry_primary_i.atomic.kind);
  assign fill_bank = entry_line_i[BANK_W-1:0];

  // A fill without a way serves the reads at the front of its list. Their
  // number is fixed when the first beat arrives, and that beat waits in the
  // first-beat store until the second is known to be good. Both copies of a
  // served read then go out behind the second beat, so a failing beat leaves
  // every target of the fill to an error completion.
  assign fill_serves = !entry_alloc_i && !fill_write_like && !fill_err_any;
  assign serve_count = fill_serves ? lead_reads_i : '0;
  assign walk_needed = fill_last && !fill_err_any && (entry_serve_i != '0);

  // Once a beat has failed, it and every later beat of the fill skip the
  // array and answer SLVERR. Earlier beats have already gone out as OKAY.
  // An atomic that allocated gets its SLVERR beat with the last fill beat,
  // and one without a way is computed on its beat and written around.
  always_comb begin
    fill_op_in = '0;
    fill_op_in.set = entry_line_i[SET_W-1:0];
    fill_op_in.way = entry_way_i;
    fill_op_in.beat = fill_i.beat;
    fill_op_in.write = entry_alloc_i && !fill_err_any;
    fill_op_in.to_rdb = ((entry_primary_i.op == OP_READ) || (fill_returns && fill_around))
        && entry_primary_i.beats[fill_i.beat];
    fill_op_in.to_rdb |= fill_returns && !fill_around && fill_last && fill_err_any;
    fill_op_in.rdb_row = entry_primary_i.rdb_row[fill_i.beat];
    fill_op_in.resp = fill_err_any ? RESP_SLVERR : RESP_OKAY;
    fill_op_in.data = fill_i.data;
    fill_op_in.around = fill_around;
    fill_op_in.alu = fill_around && entry_primary_i.beats[fill_i.beat];
    fill_op_in.wbb = entry_around_idx_i;
    fill_op_in.wslot = entry_primary_i.wslot;
    fill_op_in.atomic = entry_primary_i.atomic;
  end

  // A failed write primary gets its SLVERR response here, except an atomic
  // written around, which the data array answers
  assign done_bresp_in = fill_last && fill_err_any && fill_write_like && !fill_around;

  // Copies for served reads
  logic walk_active_q;
  logic walk_data_q;
  count_t walk_next_q;
  count_t walk_total_q;
  logic walk_start;
  hs_mshr_idx_t walk_mshr_q;
  slot_t walk_head_q;
  bank_t walk_bank_q;
  logic walk_push;
  logic walk_stall;
  logic walk_consumed;
  logic walk_read;
  logic walk_finish;
  logic copy_push;
  logic walk_half_q;
  logic push_first;
  hs_target_t walk_target;
  hs_data_t first_beat;

  logic fill_fifo_full;

  // Copy walk
  assign walk_start = fill_valid_i && !walk_active_q && walk_needed;
  assign walk_target = target_i[walk_bank_q];
  assign push_first = !walk_half_q && walk_target.beats[0];
  assign walk_push = walk_active_q && walk_data_q;
  assign walk_stall = walk_push && fill_fifo_full;
  assign walk_consumed = walk_push && !walk_stall && !(push_first && walk_target.beats[1]);
  assign walk_read      = walk_active_q && (!walk_data_q || walk_consumed)
      && (walk_next_q < walk_total_q);
  assign walk_finish = walk_active_q && !walk_data_q && (walk_next_q == walk_total_q);
  assign copy_push = walk_push && !walk_stall;

  // The walk's read data must survive until both copies are queued
  assign walk_hold_o = walk_active_q && (walk_read || (walk_data_q && !walk_consumed));

  assign walk_read_o = walk_read;
  assign walk_mshr_o = walk_mshr_q;
  assign walk_bank_o = walk_bank_q;
  assign walk_slot_o = slot_t'(walk_head_q + slot_t'(walk_next_q));

  // First beats of fills that serve reads
  hs_ram_1r1w #(
      .DEPTH(NUM_MSHRS),
      .WIDTH(DATA_W)
  ) u_first_beat (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (walk_start),
      .raddr_i(fill_idx),
      .rdata_o(first_beat),
      .we_i   (fill_take && fill_first && fill_serves),
      .waddr_i(fill_idx),
      .wdata_i(fill_i.data)
  );

  assign fill_ready_o = !fill_fifo_full
      && (walk_active_q ? walk_finish : (!fill_valid_i || !walk_needed));
  assign fill_take = fill_valid_i && fill_ready_o;

  // A beat that waits keeps the count taken when it arrived
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_wait_q <= 1'b0;
    end else begin
      fill_wait_q <= fill_valid_i && !fill_ready_o;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_active_q <= 1'b0;
      walk_data_q   <= 1'b0;
      walk_half_q   <= 1'b0;
      walk_next_q   <= '0;
      walk_total_q  <= '0;
      walk_mshr_q   <= '0;
      walk_head_q   <= '0;
      walk_bank_q   <= '0;
    end else begin
      if (walk_consumed) begin
        walk_half_q <= 1'b0;
      end else if (copy_push) begin
        walk_half_q <= 1'b1;
      end
      if (fill_take) begin
        walk_active_q <= 1'b0;
      end else if (walk_start) begin
        walk_active_q <= 1'b1;
        walk_data_q   <= 1'b0;
        walk_next_q   <= '0;
        walk_total_q  <= entry_serve_i;
        walk_mshr_q   <= fill_idx;
        walk_head_q   <= lead_head_i;
        walk_bank_q   <= fill_bank;
      end else if (walk_read) begin
        walk_data_q <= 1'b1;
        walk_next_q <= walk_next_q + 1'b1;
      end else if (walk_consumed) begin
        walk_data_q <= 1'b0;
      end
    end
  end

  always_comb begin
    copy_op         = '0;
    copy_op.set     = entry_line_i[SET_W-1:0];
    copy_op.way     = entry_way_i;
    copy_op.beat    = push_first ? '0 : LAST_BEAT;
    copy_op.to_rdb  = 1'b1;
    copy_op.rdb_row = walk_target.rdb_row[copy_op.beat];
    copy_op.resp    = RESP_OKAY;
    copy_op.data    = push_first ? first_beat : fill_i.data;
  end

  // Fill beats to the data array
  logic         [FILL_ENTRY_W-1:0] fill_fifo_in;
  logic         [FILL_ENTRY_W-1:0] fill_fifo_out;
  logic                            fill_fifo_empty;
  logic         [  FILL_CNT_W-1:0] fill_fifo_count;
  logic                            fill_push;
  logic                            fill_pop;
  hs_fill_op_t                     done_op;
  hs_mshr_idx_t                    done_idx;
  logic                            done_last;
  logic                            done_bresp;
  hs_wslot_t                       done_wslot;

  assign fill_push = fill_take || copy_push;
  assign fill_fifo_in = fill_take ?
      {fill_op_in, fill_idx, fill_last, done_bresp_in, entry_primary_i.wslot} :
      {copy_op, fill_idx, 1'b0, 1'b0, entry_primary_i.wslot};

  hs_fifo #(
      .T    (logic [FILL_ENTRY_W-1:0]),
      .DEPTH(FILL_FIFO_DEPTH)
  ) u_fill_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (fill_push),
      .data_i (fill_fifo_in),
      .pop_i  (fill_pop),
      .data_o (fill_fifo_out),
      .empty_o(fill_fifo_empty),
      .full_o (fill_fifo_full),
      .count_o(fill_fifo_count)
  );

  assign {done_op, done_idx, done_last, done_bresp, done_wslot} = fill_fifo_out;

  assign fill_op_valid_o = !fill_fifo_empty;
  assign fill_op_o = done_op;
  assign fill_pop = fill_op_valid_o && fill_op_ready_i;

  // Entry updates
  assign count_o = fill_valid_i && fill_first && !fill_wait_q;
  assign serve_count_o = serve_count;
  assign fail_o = fill_take && fill_err;
  assign done_o = fill_pop && done_last;
  assign done_mshr_o = done_idx;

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

      err_valid_q <= fill_take && fill_err && !entry_err_i;
      if (fill_take && fill_err && !entry_err_i) begin
        err_evt_q.kind <= ERR_FILL;
        err_evt_q.set  <= entry_line_i[SET_W-1:0];
        err_evt_q.way  <= entry_way_i;
        err_evt_q.beat <= fill_i.beat;
        err_evt_q.line <= entry_line_i;
      end
    end
  end

  assign bresp_valid_o = bresp_valid_q;
  assign bresp_o       = bresp_q;
  assign err_valid_o   = err_valid_q;
  assign err_o         = err_evt_q;

  // Only the primary's op, atomic, beats, rows and slot are read here
  logic unused_fill;
  assign unused_fill = ^{entry_primary_i, fill_fifo_count, walk_target};

  `HS_ASSERT(walk_one_fill, walk_active_q |-> fill_valid_i)
  `HS_ASSERT(walk_reads_touch,
             walk_push |-> (walk_target.op == OP_READ) && (walk_target.beats != '0))
  `HS_ASSERT_INIT(two_beats, BEATS_PER_LINE == 2)

  // Handshakes
  `HS_ASSERT(fill_held, (fill_valid_i && !fill_ready_o) |=> (fill_valid_i && $stable(fill_i)))
  `HS_ASSERT(fill_op_held, (fill_op_valid_o && !fill_op_ready_i) |=> (fill_op_valid_o && $stable
                           (fill_op_o)))
  `HS_ASSERT_KNOWN(fill_valid_known, fill_valid_i)
  `HS_ASSERT_KNOWN(fill_op_ready_known, fill_op_ready_i)

  // The walk serves the fill beat that waits at the port
  `HS_ASSERT(walk_on_held_fill, walk_active_q |-> (fill_valid_i && (fill_idx == walk_mshr_q)))

endmodule
