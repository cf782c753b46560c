// Data array bank: one single-port SRAM with its work queue, SECDED and scrub
//
// Row accesses leave the queue in order, a pending scrub first, and only once
// the shared port that takes their data is granted for the cycle the data
// comes out. Every SRAM access is registered before it reaches the macros, so
// a read reaches the SRAM in S0, the cycle after issue, and is decoded in S1.
// Every write, including the second half of a read-modify-write, is registered
// in S2 and reaches the SRAM four cycles after issue. A read of a row waits
// while an older write to that row is in flight, which keeps read-modify-writes
// and scrubs indivisible. An atomic leaves the queue with its read into the ALU.
// Its write then waits in the bank and goes first once the result is ready,
// and meanwhile the bank serves other rows but nothing else touches its row.

module hs_data_bank
  import hs_pkg::*;
  import hs_data_pkg::*;
#(
    parameter int unsigned BANK = 0
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic        dop_valid_i,
    input  hs_dop_t     dop_i,
    input  logic        fill_valid_i,
    input  hs_fill_op_t fill_i,
    output logic        fill_ready_o,
    output logic        dq_pop_o,

    output logic           req_o,
    output hs_data_ports_t need_o,
    input  logic           grant_i,
    output hs_wdb_rd_t     wdb_rd_o,
    input  hs_wdb_data_t   wdb_rd_data_i,

    output logic       rdb_wr_valid_o,
    output hs_rdb_wr_t rdb_wr_o,
    output logic       wbb_wr_valid_o,
    output hs_wbb_wr_t wbb_wr_o,
    output logic       bresp_valid_o,
    output hs_bresp_t  bresp_o,

    output logic        err_valid_o,
    output hs_err_evt_t err_o,
    input  logic        err_pop_i
);

  `include "hs_assert.svh"

  localparam int unsigned SCRUB_COUNT_W = $clog2(SCRUB_QUEUE_DEPTH + 1);
  localparam int unsigned ERR_COUNT_W = $clog2(ERR_QUEUE_DEPTH + 1);

  // Work queue
  logic           head_valid;
  hs_data_uop_t   head;
  hs_data_ports_t head_need;
  logic           head_reads;
  hs_data_t       head_data;
  logic           queue_issue;
  logic           dop_done;

  hs_data_queue u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .dop_valid_i (dop_valid_i),
      .dop_i       (dop_i),
      .fill_valid_i(fill_valid_i),
      .fill_i      (fill_i),
      .fill_ready_o(fill_ready_o),
      .head_valid_o(head_valid),
      .head_o      (head),
      .head_need_o (head_need),
      .head_reads_o(head_reads),
      .head_data_o (head_data),
      .issue_i     (queue_issue),
      .dop_done_o  (dop_done)
  );

  // Scrub queue
  logic                                  scrub_push;
  hs_data_line_row_t                     scrub_push_row;
  logic                                  scrub_pop;
  hs_data_line_row_t                     scrub_row;
  logic                                  scrub_empty;
  logic                                  scrub_full;
  logic              [SCRUB_COUNT_W-1:0] scrub_count;

  hs_fifo #(
      .T         (hs_data_line_row_t),
      .DEPTH     (SCRUB_QUEUE_DEPTH),
      .RESET_DATA(1'b0)
  ) u_scrub_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (scrub_push),
      .data_i (scrub_push_row),
      .pop_i  (scrub_pop),
      .data_o (scrub_row),
      .empty_o(scrub_empty),
      .full_o (scrub_full),
      .count_o(scrub_count)
  );

  // Error queue
  logic                           err_push;
  hs_data_err_t                   err_push_evt;
  hs_data_err_t                   err_head;
  logic                           err_empty;
  logic                           err_full;
  logic         [ERR_COUNT_W-1:0] err_count;

  hs_fifo #(
      .T         (hs_data_err_t),
      .DEPTH     (ERR_QUEUE_DEPTH),
      .RESET_DATA(1'b0)
  ) u_err_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (err_push),
      .data_i (err_push_evt),
      .pop_i  (err_pop_i),
      .data_o (err_head),
      .empty_o(err_empty),
      .full_o (err_full),
      .count_o(err_count)
  );

  // Pipeline registers
  logic                          s0_valid_q;
  hs_data_uop_t                  s0_uop_q;
  hs_data_t                      s0_fill_data_q;

  logic                          s1_valid_q;
  hs_data_uop_t                  s1_uop_q;
  hs_data_t                      s1_fill_data_q;

  logic                          s2_valid_q;
  logic                          s2_reads_q;
  logic                          s2_is_write_q;
  logic                          s2_to_rdb_q;
  logic                          s2_to_wbb_q;
  logic                          s2_write_q;
  logic                          s2_bresp_q;
  logic                          s2_fail_q;
  hs_words_t                     s2_poison_q;
  hs_words_t                     s2_words_q;
  logic                          s2_scrub_q;
  logic                          s2_atom_q;
  hs_resp_e                      s2_resp_q;
  hs_err_kind_e                  s2_err_q;
  hs_data_row_t                  s2_row_q;
  hs_tag_t                       s2_tag_q;
  hs_rdb_row_t                   s2_rdb_row_q;
  hs_wbb_idx_t                   s2_wbb_q;
  hs_wslot_t                     s2_wslot_q;
  hs_data_t                      s2_data_q;
  hs_strb_t                      s2_strb_q;
  logic                          wr_fail_q;
  logic                          dq_pop_q;

  // Candidate access
  hs_data_uop_t                  cand;
  logic                          cand_valid;
  logic                          cand_reads;
  logic                          s0_writes;
  logic                          s0_reads;
  logic                          s1_writes;
  logic                          s1_reads;
  logic                          s2_reads;
  logic                          port_busy;
  logic                          row_busy;
  logic                          err_room;
  logic                          scrub_room;
  logic                          issue;

  // Atomic write waiting for the ALU
  logic                          atom_pend_q;
  logic                          atom_pend_d;
  hs_data_uop_t                  atom_uop_q;
  logic                          atom_ready;
  logic         [ALU_WAIT_W-1:0] alu_wait_q;
  logic         [ALU_WAIT_W-1:0] alu_wait_d;

  assign atom_ready = atom_pend_q && (alu_wait_q == '0);

  // Sources of the candidate: the waiting atomic write, a scrub, the queue
  // head. Each source's ports and hazards are formed beside the others and
  // the pick only selects among them, because picking the candidate first
  // would put the pick's fan-out to every field in front of the port arbiter.
  localparam int unsigned SOURCES = 3;

  typedef enum logic [1:0] {
    SOURCE_ATOM  = 2'd0,
    SOURCE_SCRUB = 2'd1,
    SOURCE_HEAD  = 2'd2
  } source_e;

  hs_data_uop_t   [SOURCES-1:0] source;
  hs_data_ports_t [SOURCES-1:0] source_need;
  logic           [SOURCES-1:0] source_reads;
  logic           [SOURCES-1:0] source_row_busy;
  logic           [SOURCES-1:0] source_on_atom_row;
  source_e                      pick;

  always_comb begin
    source[SOURCE_ATOM]       = atom_uop_q;
    source[SOURCE_SCRUB]      = '0;
    source[SOURCE_SCRUB].kind = UOP_SCRUB;
    source[SOURCE_SCRUB].row  = scrub_row.row;
    source[SOURCE_SCRUB].tag  = scrub_row.tag;
    source[SOURCE_HEAD]       = head;
  end

  // The head's ports and read flag come decoded from the queue's head
  // register. The atomic write's are a few gates off its own register, and a
  // scrub needs no shared port.
  always_comb begin
    source_need[SOURCE_ATOM]   = uop_need(atom_uop_q);
    source_need[SOURCE_SCRUB]  = uop_need(source[SOURCE_SCRUB]);
    source_need[SOURCE_HEAD]   = head_need;
    source_reads[SOURCE_ATOM]  = uop_reads(atom_uop_q.kind);
    source_reads[SOURCE_SCRUB] = uop_reads(UOP_SCRUB);
    source_reads[SOURCE_HEAD]  = head_reads;
    for (int unsigned i = 0; i < SOURCES; i++) begin
      source_row_busy[i] = (s0_writes && (s0_uop_q.row == source[i].row))
          || (s1_writes && (s1_uop_q.row == source[i].row));
      source_on_atom_row[i] = source[i].row == atom_uop_q.row;
    end
  end

  always_comb begin
    if (atom_ready) begin
      pick = SOURCE_ATOM;
    end else if (!scrub_empty) begin
      pick = SOURCE_SCRUB;
    end else begin
      pick = SOURCE_HEAD;
    end
  end

  assign cand       = source[pick];
  assign cand_valid = atom_ready || !scrub_empty || head_valid;
  assign cand_reads = source_reads[pick];
  assign need_o     = source_need[pick];

  // Hazards. A read also waits while S0 or S1 holds a write to its row, which
  // would otherwise reach the SRAM after the read and leave it the old
  // contents. A write in S2 takes the SRAM request slot of this cycle.
  function automatic logic uop_writes(hs_uop_kind_e kind, logic fill_write);
    return (kind inside {UOP_WRITE, UOP_SCRUB, UOP_ATOM_WRITE}) || ((kind == UOP_FILL) && fill_write);
  endfunction

  assign s0_reads = s0_valid_q && uop_reads(s0_uop_q.kind);
  assign s0_writes = s0_valid_q && uop_writes(s0_uop_q.kind, s0_uop_q.fill_write);
  assign s1_reads = s1_valid_q && uop_reads(s1_uop_q.kind);
  assign s1_writes = s1_valid_q && uop_writes(s1_uop_q.kind, s1_uop_q.fill_write);
  assign s2_reads = s2_valid_q && s2_reads_q;
  assign port_busy = s2_valid_q && s2_write_q;
  assign row_busy = source_row_busy[pick];

  // Every read may log one error and queue one scrub, so a read goes only
  // while both queues have room for it and for the reads still in flight.
  assign err_room = (32'(err_count) + 32'(s0_reads) + 32'(s1_reads) + 32'(s2_reads))
                  < ERR_QUEUE_DEPTH;
  assign scrub_room = (32'(scrub_count) + 32'(s0_reads) + 32'(s1_reads) + 32'(s2_reads))
                    < SCRUB_QUEUE_DEPTH;

  // While an atomic's write waits, no other access may touch its row and no
  // other atomic may read into the ALU
  logic atom_row_hold;
  logic atom_alu_hold;
  logic atom_read;

  assign atom_read = cand.kind inside {UOP_ATOM_READ, UOP_ATOM_FILL};
  assign atom_row_hold = atom_pend_q && !atom_ready && (atom_uop_q.kind == UOP_ATOM_WRITE) &&
      source_on_atom_row[pick];
  assign atom_alu_hold = atom_pend_q && !atom_ready && atom_read;

  assign req_o = cand_valid && !(cand_reads && (port_busy || row_busy || !err_room || !scrub_room))
      && !atom_row_hold && !atom_alu_hold;
  assign issue = req_o && grant_i;
  assign queue_issue = issue && !atom_ready && scrub_empty;
  assign scrub_pop = issue && !atom_ready && !scrub_empty;
  assign wdb_rd_o = '{slot: cand.wslot, beat: cand.row[BEAT_W-1:0]};

  // SRAM request, registered in front of the macros. The address and data of
  // a bank fan out to every macro of its grid, so no logic sits on those nets.
  logic                          sram_read;
  logic                          sram_req;
  hs_data_row_t                  sram_addr;
  logic         [DATA_ROW_W-1:0] sram_wdata;
  logic                          ram_req_q;
  logic                          ram_we_q;
  hs_data_row_t                  ram_addr_q;
  logic         [DATA_ROW_W-1:0] ram_wdata_q;
  logic         [DATA_ROW_W-1:0] sram_rdata;

  assign sram_read = issue && cand_reads;
  assign sram_req  = sram_read || port_busy;
  assign sram_addr = port_busy ? s2_row_q : cand.row;

  for (genvar w = 0; w < WORDS_PER_BEAT; w++) begin : g_enc
    hs_secded_enc #(
        .DATA_W(WORD_W)
    ) u_enc (
        .data_i(s2_data_q[w*WORD_W+:WORD_W]),
        .code_o(sram_wdata[w*CODE_W+:CODE_W])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_req_q <= 1'b0;
      ram_we_q  <= 1'b0;
    end else begin
      ram_req_q <= sram_req;
      ram_we_q  <= port_busy;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sram_req) begin
      ram_addr_q <= sram_addr;
    end
    if (port_busy) begin
      ram_wdata_q <= sram_wdata;
    end
  end

  hs_ram_1p #(
      .DEPTH(DATA_BANK_ROWS),
      .WIDTH(DATA_ROW_W)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req_q),
      .we_i   (ram_we_q),
      .addr_i (ram_addr_q),
      .wdata_i(ram_wdata_q),
      .rdata_o(sram_rdata)
  );

  // Issue into S0, S0 into S1. Like the SRAM, the WDB registers its read
  // request, so its data arrives in S1.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s0_valid_q <= 1'b0;
      s0_uop_q   <= '0;
      s1_valid_q <= 1'b0;
      s1_uop_q   <= '0;
    end else begin
      s0_valid_q <= issue;
      if (issue) begin
        s0_uop_q <= cand;
      end
      s1_valid_q <= s0_valid_q;
      if (s0_valid_q) begin
        s1_uop_q <= s0_uop_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue && (cand.kind inside {UOP_FILL, UOP_ATOM_FILL})) begin
      s0_fill_data_q <= head_data;
    end
    if (s0_valid_q && (s0_uop_q.kind inside {UOP_FILL, UOP_ATOM_FILL})) begin
      s1_fill_data_q <= s0_fill_data_q;
    end
  end

  always_comb begin
    alu_wait_d  = alu_wait_q;
    atom_pend_d = atom_pend_q;
    if (issue && atom_read) begin
      alu_wait_d  = ALU_WAIT_W'(ALU_WAIT);
      atom_pend_d = 1'b1;
    end else begin
      if (alu_wait_q != '0) begin
        alu_wait_d = alu_wait_q - 1'b1;
      end
      if (issue && atom_ready) begin
        atom_pend_d = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alu_wait_q  <= '0;
      atom_pend_q <= 1'b0;
      atom_uop_q  <= '0;
    end else begin
      alu_wait_q  <= alu_wait_d;
      atom_pend_q <= atom_pend_d;
      // Loaded from every atomic read offered while none waits, so the
      // port grant does not reach the enable. Only the one that issues
      // raises atom_pend_q, and nothing reads atom_uop_q without it.
      if (!atom_pend_q && atom_read) begin
        atom_uop_q      <= cand;
        atom_uop_q.kind <= (cand.kind == UOP_ATOM_READ) ? UOP_ATOM_WRITE : UOP_ATOM_AROUND;
        atom_uop_q.last <= 1'b1;
      end
    end
  end

  // S1: decode, merge and choose the S2 action
  hs_data_t                      old_data;
  logic     [WORDS_PER_BEAT-1:0] word_ce;
  logic     [WORDS_PER_BEAT-1:0] word_ue;

  for (genvar w = 0; w < WORDS_PER_BEAT; w++) begin : g_dec
    hs_secded_dec #(
        .DATA_W(WORD_W)
    ) u_dec (
        .code_i(sram_rdata[w*CODE_W+:CODE_W]),
        .data_o(old_data[w*WORD_W+:WORD_W]),
        .ce_o  (word_ce[w]),
        .ue_o  (word_ue[w])
    );
  end

  hs_data_t     merged;
  logic         any_ce;
  logic         any_ue;
  logic         strb_full;
  logic         strb_none;
  hs_err_kind_e row_err;

  always_comb begin
    for (int unsigned i = 0; i < BEAT_BYTES; i++) begin
      merged[8*i+:8] = wdb_rd_data_i.strb[i] ? wdb_rd_data_i.data[8*i+:8] : old_data[8*i+:8];
    end
  end

  // Near-data ALU, fed in S1 with the corrected row or the fill beat
  logic     alu_in_valid;
  logic     alu_from_fill;
  hs_data_t alu_old;
  logic     alu_in_fail;
  logic     alu_out_valid;
  hs_data_t alu_result;
  hs_strb_t alu_strb;
  logic     alu_fail;

  assign alu_from_fill = (s1_uop_q.kind == UOP_ATOM_FILL);
  assign alu_in_valid = s1_valid_q && (s1_uop_q.kind inside {UOP_ATOM_READ, UOP_ATOM_FILL});
  assign alu_old = alu_from_fill ? s1_fill_data_q : old_data;
  assign alu_in_fail = alu_from_fill ? (s1_uop_q.fill_resp != RESP_OKAY) : (|word_ue);

  // The result's timing is checked by the assertions below
  logic unused_alu_out_valid;
  assign unused_alu_out_valid = alu_out_valid;

  hs_atomic_alu u_alu (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (alu_in_valid),
      .old_i      (alu_old),
      .operand_i  (wdb_rd_data_i.data),
      .atomic_i   (s1_uop_q.atomic),
      .fail_i     (alu_in_fail),
      .out_valid_o(alu_out_valid),
      .result_o   (alu_result),
      .strb_o     (alu_strb),
      .fail_o     (alu_fail)
  );

  assign any_ce    = |word_ce;
  assign any_ue    = |word_ue;
  assign strb_full = &wdb_rd_data_i.strb;
  assign strb_none = ~|wdb_rd_data_i.strb;
  assign row_err   = any_ue ? ERR_DATA_UE : (any_ce ? ERR_DATA_CE : ERR_NONE);

  logic         s2_reads_d;
  logic         s2_to_rdb_d;
  logic         s2_to_wbb_d;
  logic         s2_write_d;
  logic         s2_bresp_d;
  logic         s2_fail_d;
  hs_words_t    s2_poison_d;
  logic         s2_scrub_d;
  hs_resp_e     s2_resp_d;
  hs_err_kind_e s2_err_d;
  hs_data_t     s2_data_d;
  hs_strb_t     s2_strb_d;

  always_comb begin
    s2_reads_d  = 1'b0;
    s2_to_rdb_d = 1'b0;
    s2_to_wbb_d = 1'b0;
    s2_write_d  = 1'b0;
    s2_bresp_d  = 1'b0;
    s2_fail_d   = 1'b0;
    s2_poison_d = '0;
    s2_scrub_d  = 1'b0;
    s2_resp_d   = RESP_OKAY;
    s2_err_d    = ERR_NONE;
    s2_data_d   = old_data;
    s2_strb_d   = '1;

    unique case (s1_uop_q.kind)
      UOP_READ: begin
        s2_reads_d  = 1'b1;
        s2_to_rdb_d = 1'b1;
        s2_resp_d   = any_ue ? RESP_SLVERR : RESP_OKAY;
        s2_err_d    = row_err;
        s2_scrub_d  = any_ce && !any_ue;
      end
      UOP_READOUT: begin
        s2_reads_d  = 1'b1;
        s2_to_wbb_d = 1'b1;
        s2_poison_d = word_ue;
        s2_err_d    = row_err;
        s2_scrub_d  = any_ce && !any_ue;
      end
      UOP_WRITE: begin
        // The old row matters only under a partial strobe, so only then can
        // its errors fail the write or be logged.
        s2_reads_d = 1'b1;
        s2_data_d  = merged;
        s2_bresp_d = s1_uop_q.last;
        if (strb_full) begin
          s2_write_d = 1'b1;
        end else if (!strb_none) begin
          s2_write_d = !any_ue;
          s2_fail_d  = any_ue;
          s2_err_d   = row_err;
        end
      end
      UOP_AROUND: begin
        s2_to_wbb_d = 1'b1;
        s2_data_d   = wdb_rd_data_i.data;
        s2_strb_d   = wdb_rd_data_i.strb;
        s2_bresp_d  = s1_uop_q.last;
      end
      UOP_ERROR: begin
        s2_to_rdb_d = 1'b1;
        s2_resp_d   = RESP_SLVERR;
        s2_data_d   = '0;
      end
      UOP_FILL: begin
        s2_to_rdb_d = s1_uop_q.fill_rdb;
        s2_write_d  = s1_uop_q.fill_write;
        s2_resp_d   = s1_uop_q.fill_resp;
        s2_data_d   = s1_fill_data_q;
        s2_to_wbb_d = s1_uop_q.fill_wbb;
        s2_strb_d   = '0;
      end
      UOP_ATOM_READ: begin
        // The atomic's own write puts back the corrected row, so a
        // correctable error is logged without a scrub.
        s2_reads_d  = 1'b1;
        s2_to_rdb_d = atomic_returns(s1_uop_q.atomic.kind);
        s2_resp_d   = any_ue ? RESP_SLVERR : RESP_OKAY;
        s2_err_d    = row_err;
      end
      UOP_ATOM_FILL: begin
        s2_to_rdb_d = s1_uop_q.fill_rdb;
        s2_resp_d   = s1_uop_q.fill_resp;
        s2_data_d   = s1_fill_data_q;
      end
      UOP_ATOM_WRITE: begin
        s2_write_d = !alu_fail;
        s2_bresp_d = 1'b1;
        s2_fail_d  = alu_fail;
        s2_data_d  = alu_result;
      end
      UOP_ATOM_AROUND: begin
        s2_to_wbb_d = 1'b1;
        s2_bresp_d  = 1'b1;
        s2_fail_d   = alu_fail;
        s2_data_d   = alu_result;
        s2_strb_d   = alu_fail ? '0 : alu_strb;
      end
      UOP_SCRUB: begin
        // The read that queued the scrub has already logged the error.
        s2_reads_d = 1'b1;
        s2_write_d = any_ce && !any_ue;
        s2_err_d   = any_ue ? ERR_DATA_UE : ERR_NONE;
      end
      default: begin
      end
    endcase
  end

  // S1 into S2
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q    <= 1'b0;
      s2_reads_q    <= 1'b0;
      s2_is_write_q <= 1'b0;
      s2_to_rdb_q   <= 1'b0;
      s2_to_wbb_q   <= 1'b0;
      s2_write_q    <= 1'b0;
      s2_bresp_q    <= 1'b0;
      s2_fail_q     <= 1'b0;
      s2_poison_q   <= '0;
      s2_scrub_q    <= 1'b0;
      s2_atom_q     <= 1'b0;
      s2_resp_q     <= RESP_OKAY;
      s2_err_q      <= ERR_NONE;
    end else begin
      s2_valid_q    <= s1_valid_q;
      s2_reads_q    <= s1_valid_q && s2_reads_d;
      s2_is_write_q <= s1_valid_q && (s1_uop_q.kind == UOP_WRITE);
      s2_to_rdb_q   <= s1_valid_q && s2_to_rdb_d;
      s2_to_wbb_q   <= s1_valid_q && s2_to_wbb_d;
      s2_write_q    <= s1_valid_q && s2_write_d;
      s2_bresp_q    <= s1_valid_q && s2_bresp_d;
      s2_fail_q     <= s1_valid_q && s2_fail_d;
      s2_poison_q   <= s1_valid_q ? s2_poison_d : '0;
      s2_scrub_q    <= s1_valid_q && s2_scrub_d;
      s2_atom_q     <= s1_valid_q && (s1_uop_q.kind inside {UOP_ATOM_WRITE, UOP_ATOM_AROUND});
      s2_resp_q     <= s2_resp_d;
      s2_err_q      <= s1_valid_q ? s2_err_d : ERR_NONE;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_row_q     <= s1_uop_q.row;
      s2_tag_q     <= s1_uop_q.tag;
      s2_rdb_row_q <= s1_uop_q.rdb_row;
      s2_wbb_q     <= s1_uop_q.wbb;
      s2_wslot_q   <= s1_uop_q.wslot;
      s2_data_q    <= s2_data_d;
      s2_strb_q    <= s2_strb_d;
      s2_words_q   <= any_ue ? word_ue : word_ce;
    end
  end

  // S2 outputs
  assign rdb_wr_valid_o = s2_valid_q && s2_to_rdb_q;
  assign rdb_wr_o = '{row: s2_rdb_row_q, resp: s2_resp_q, data: s2_data_q};

  assign wbb_wr_valid_o = s2_valid_q && s2_to_wbb_q;
  assign wbb_wr_o = '{
          idx: s2_wbb_q,
          beat: s2_row_q[BEAT_W-1:0],
          strb: s2_strb_q,
          poison: s2_poison_q,
          data: s2_data_q
      };

  // A failed beat of a write is remembered until its last beat sends the
  // bresp. An atomic's write can come between two beats of a write, and its
  // response is its own.
  assign bresp_valid_o = s2_valid_q && s2_bresp_q;
  assign bresp_o = '{
          slot: s2_wslot_q,
          resp: (s2_fail_q || (wr_fail_q && !s2_atom_q)) ? RESP_SLVERR : RESP_OKAY
      };

  // Scrubs and error events name the row and the line it held
  hs_data_line_row_t s2_at;

  assign s2_at = '{row: s2_row_q, tag: s2_tag_q};
  assign scrub_push = s2_valid_q && s2_scrub_q;
  assign scrub_push_row = s2_at;
  assign err_push = s2_valid_q && (s2_err_q != ERR_NONE);
  assign err_push_evt = '{kind: s2_err_q, at: s2_at, words: s2_words_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_fail_q <= 1'b0;
      dq_pop_q  <= 1'b0;
    end else begin
      if (s2_valid_q && s2_is_write_q) begin
        wr_fail_q <= !s2_bresp_q && (wr_fail_q || s2_fail_q);
      end
      dq_pop_q <= dop_done;
    end
  end

  assign dq_pop_o = dq_pop_q;

  // Error events
  assign err_valid_o = !err_empty;

  // Room is checked from the counts, so the full flags go unused
  logic unused_full;
  assign unused_full = ^{scrub_full, err_full};

  always_comb begin
    err_o       = '0;
    err_o.kind  = err_empty ? ERR_NONE : err_head.kind;
    err_o.set   = set_of(err_head.at.row, BANK_W'(BANK));
    err_o.way   = hs_way_t'(err_head.at.row >> BEAT_W);
    err_o.beat  = err_head.at.row[BEAT_W-1:0];
    err_o.line  = {err_head.at.tag, err_o.set};
    err_o.words = err_head.words;
  end

  // Assertions
  `HS_ASSERT(grant_needs_req, grant_i |-> req_o)
  `HS_ASSERT(sram_one_access, !(sram_read && port_busy))
  `HS_ASSERT(
      rmw_atomic_s0,
      s0_valid_q && (s0_uop_q.kind inside {UOP_WRITE, UOP_SCRUB}) |-> !(sram_req && (sram_addr == s0_uop_q.row)))
  `HS_ASSERT(
      rmw_atomic_s1,
      s1_valid_q && (s1_uop_q.kind inside {UOP_WRITE, UOP_SCRUB}) |-> !(sram_req && (sram_addr == s1_uop_q.row)))
  `HS_ASSERT(
      read_after_write,
      sram_read |-> !(s0_writes && (s0_uop_q.row == cand.row)) && !(s1_writes && (s1_uop_q.row == cand.row)))
  `HS_ASSERT(err_pop_valid, err_pop_i |-> !err_empty)
  `HS_ASSERT(write_planned, s1_valid_q && s2_write_d |-> s1_writes)
  `HS_ASSERT_KNOWN(req_known, req_o)
  `HS_ASSERT_KNOWN(issue_known, issue)
  `HS_ASSERT_KNOWN(sram_req_known, sram_req)
  `HS_ASSERT_KNOWN(s2_write_known, s2_valid_q && s2_write_q)
  `HS_ASSERT_KNOWN(outputs_known, {rdb_wr_valid_o, wbb_wr_valid_o, bresp_valid_o, err_valid_o})

`ifndef HS_NO_ASSERT
  // Each ALU result is written exactly once, after it is ready
  logic alu_held_q;
  logic alu_take;
  assign alu_take = s1_valid_q && (s1_uop_q.kind inside {UOP_ATOM_WRITE, UOP_ATOM_AROUND});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alu_held_q <= 1'b0;
    end else begin
      alu_held_q <= (alu_held_q || alu_out_valid) && !alu_take;
    end
  end

  `HS_ASSERT(alu_result_ready, alu_take |-> alu_held_q || alu_out_valid)
  `HS_ASSERT(alu_result_taken, alu_out_valid |-> !alu_held_q)
`endif

  `HS_COVER(cover_row_hazard, cand_valid && cand_reads && row_busy)
  `HS_ASSERT(one_atomic_pending, issue && atom_read |-> !atom_pend_q)
  `HS_ASSERT(
      atomic_row_untouched,
      atom_pend_q && !atom_ready && (atom_uop_q.kind == UOP_ATOM_WRITE) && issue |-> cand.row != atom_uop_q.row)
  `HS_COVER(cover_atomic_passed, issue && atom_pend_q && !atom_ready)
  `HS_COVER(cover_atomic_row_hold, cand_valid && atom_row_hold)
  `HS_COVER(cover_scrub, scrub_pop)
  `HS_COVER(cover_rmw_fail, s2_valid_q && s2_fail_q)
  `HS_COVER(cover_err_stall, cand_valid && cand_reads && !err_room)

endmodule
