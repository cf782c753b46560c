// Target lists of the MSHRs
//
// Each MSHR keeps the head and length of a circular list of merged targets in
// flip-flops, and the targets themselves sit in one RAM per tag bank at row
// {mshr, slot}. Only the bank of an MSHR's line appends to it, so each RAM has
// one writer. An append is written into its RAM one cycle after its count
// moves, from a register. Each RAM has one read port, addressed by a slot
// that the reader holds in a register, and the read data stays on the port
// until the next read of that RAM.

module hs_mshr_targets
  import hs_pkg::*;
#(
    localparam int unsigned SLOT_W  = (MSHR_TARGETS > 1) ? $clog2(MSHR_TARGETS) : 1,
    localparam int unsigned COUNT_W = $clog2(MSHR_TARGETS + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Appends from the tag banks
    input logic       [NUM_TAG_BANKS-1:0] append_valid_i,
    input hs_append_t [NUM_TAG_BANKS-1:0] append_i,

    // One read per RAM, at a ring slot
    input  logic         [NUM_TAG_BANKS-1:0]             read_valid_i,
    input  hs_mshr_idx_t [NUM_TAG_BANKS-1:0]             read_mshr_i,
    input  logic         [NUM_TAG_BANKS-1:0][SLOT_W-1:0] read_slot_i,
    output hs_target_t   [NUM_TAG_BANKS-1:0]             read_data_o,

    // Removal of one list head
    input logic         pop_valid_i,
    input hs_mshr_idx_t pop_mshr_i,

    // Leading reads and head of one list, for a fill that serves reads
    input  hs_mshr_idx_t               lead_mshr_i,
    output logic         [COUNT_W-1:0] lead_reads_o,
    output logic         [ SLOT_W-1:0] lead_head_o,

    output logic [NUM_MSHRS-1:0][ SLOT_W-1:0] head_o,
    output logic [NUM_MSHRS-1:0][COUNT_W-1:0] count_o,
    output logic [NUM_MSHRS-1:0][COUNT_W-1:0] count_next_o,
    output logic [NUM_MSHRS-1:0]              full_o
);

  `include "hs_assert.svh"

  localparam int unsigned ROWS = NUM_MSHRS * MSHR_TARGETS;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned TARGET_W = $bits(hs_target_t);
  // A target is a read, a write or an atomic, so the top bit of its op is
  // always clear and is not stored. That keeps a row at 64 bits in the full
  // build, one macro wide.
  localparam int unsigned STORED_W = TARGET_W - 1;
  // The primary is a target that never enters the list
  localparam int unsigned LIST_MAX = MSHR_TARGETS - 1;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [COUNT_W-1:0] count_t;

  function automatic slot_t slot_at(slot_t head, count_t offset);
    return slot_t'(32'(head) + 32'(offset));
  endfunction

  function automatic logic [ROW_W-1:0] row_of(hs_mshr_idx_t mshr, slot_t slot);
    return ROW_W'(32'(mshr) * MSHR_TARGETS + 32'(slot));
  endfunction

  // List state
  slot_t  [    NUM_MSHRS-1:0]                   head_q;
  slot_t  [    NUM_MSHRS-1:0]                   head_d;
  count_t [    NUM_MSHRS-1:0]                   count_q;
  count_t [    NUM_MSHRS-1:0]                   count_d;
  logic   [    NUM_MSHRS-1:0][MSHR_TARGETS-1:0] is_read_q;
  logic   [    NUM_MSHRS-1:0][MSHR_TARGETS-1:0] is_read_d;
  logic   [    NUM_MSHRS-1:0]                   full_q;
  slot_t  [NUM_TAG_BANKS-1:0]                   tail;

  // The tail is kept beside head and count, so an append needs no add
  slot_t  [    NUM_MSHRS-1:0]                   tail_q;
  slot_t  [    NUM_MSHRS-1:0]                   tail_d;

  for (genvar b = 0; b < NUM_TAG_BANKS; b++) begin : g_tail
    assign tail[b] = tail_q[append_i[b].mshr];
  end

  always_comb begin
    head_d    = head_q;
    tail_d    = tail_q;
    is_read_d = is_read_q;

    for (int unsigned m = 0; m < NUM_MSHRS; m++) begin
      for (int unsigned b = 0; b < NUM_TAG_BANKS; b++) begin
        if (append_valid_i[b] && (append_i[b].mshr == hs_mshr_idx_t'(m))) begin
          tail_d[m] = slot_at(tail_q[m], count_t'(1));
          for (int unsigned t = 0; t < MSHR_TARGETS; t++) begin
            if (tail_q[m] == slot_t'(t)) begin
              is_read_d[m][t] = (append_i[b].target.op == OP_READ);
            end
          end
        end
      end
    end

    if (pop_valid_i) begin
      head_d[pop_mshr_i] = slot_at(head_q[pop_mshr_i], count_t'(1));
    end
  end

  // Counts and full flags. Appends and pops come late, so each count is
  // formed stepped up, stepped down and kept from the registered count, and
  // they only pick at the end.
  logic [NUM_MSHRS-1:0] full_d;

  always_comb begin
    for (int unsigned m = 0; m < NUM_MSHRS; m++) begin
      logic appended;
      logic popped;

      appended = 1'b0;
      for (int unsigned b = 0; b < NUM_TAG_BANKS; b++) begin
        appended |= append_valid_i[b] && (append_i[b].mshr == hs_mshr_idx_t'(m));
      end
      popped = pop_valid_i && (pop_mshr_i == hs_mshr_idx_t'(m));

      if (appended && !popped) begin
        count_d[m] = count_q[m] + 1'b1;
        full_d[m]  = (32'(count_q[m]) + 1) >= LIST_MAX;
      end else if (popped && !appended) begin
        count_d[m] = count_q[m] - 1'b1;
        full_d[m]  = 32'(count_q[m]) >= (LIST_MAX + 1);
      end else begin
        count_d[m] = count_q[m];
        full_d[m]  = 32'(count_q[m]) >= LIST_MAX;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q    <= '0;
      count_q   <= '0;
      tail_q    <= '0;
      is_read_q <= '0;
      full_q    <= '0;
    end else begin
      head_q    <= head_d;
      count_q   <= count_d;
      tail_q    <= tail_d;
      is_read_q <= is_read_d;
      full_q    <= full_d;
    end
  end

  assign head_o       = head_q;
  assign count_o      = count_q;
  assign count_next_o = count_d;
  assign full_o       = full_q;
  assign lead_head_o  = head_q[lead_mshr_i];

  // Leading reads
  always_comb begin
    logic run;
    run          = 1'b1;
    lead_reads_o = '0;
    for (int unsigned i = 0; i < LIST_MAX; i++) begin
      run = run && (i < 32'(count_q[lead_mshr_i])) &&
          is_read_q[lead_mshr_i][slot_at(head_q[lead_mshr_i], count_t'(i))];
      if (run) begin
        lead_reads_o = count_t'(i + 1);
      end
    end
  end

  // Target RAMs. The append choice arrives late in the cycle, so the row,
  // which also needs the list's tail, and the target are registered and
  // written in the next cycle. A read of that row in the write cycle takes
  // the registered target instead of the RAM's old contents. The row and
  // target registers load in every cycle, which keeps the late append valid
  // off their enables.
  for (genvar b = 0; b < NUM_TAG_BANKS; b++) begin : g_ram
    logic [   ROW_W-1:0] read_row;
    logic [   ROW_W-1:0] write_row;
    logic [TARGET_W-1:0] write_target;
    logic [STORED_W-1:0] ram_stored;
    logic [STORED_W-1:0] read_stored;
    logic                unused_op_top;

    logic                pend_valid_q;
    logic [   ROW_W-1:0] pend_row_q;
    logic [STORED_W-1:0] pend_target_q;
    logic                fwd_q;
    logic [STORED_W-1:0] fwd_target_q;
    logic                read_pending;

    assign write_target = append_i[b].target;
    assign unused_op_top = write_target[TARGET_W-1];

    assign read_row = row_of(read_mshr_i[b], read_slot_i[b]);
    assign write_row = row_of(append_i[b].mshr, tail[b]);
    assign read_pending = read_valid_i[b] && pend_valid_q && (read_row == pend_row_q);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pend_valid_q  <= 1'b0;
        pend_row_q    <= '0;
        pend_target_q <= '0;
        fwd_q         <= 1'b0;
        fwd_target_q  <= '0;
      end else begin
        pend_valid_q  <= append_valid_i[b];
        pend_row_q    <= write_row;
        pend_target_q <= write_target[STORED_W-1:0];
        if (read_valid_i[b]) begin
          fwd_q <= read_pending;
        end
        if (read_pending) begin
          fwd_target_q <= pend_target_q;
        end
      end
    end

    assign read_stored = fwd_q ? fwd_target_q : ram_stored;
    assign read_data_o[b] = {1'b0, read_stored};

    hs_ram_1r1w #(
        .DEPTH(ROWS),
        .WIDTH(STORED_W)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .re_i   (read_valid_i[b]),
        .raddr_i(read_row),
        .rdata_o(ram_stored),
        .we_i   (pend_valid_q),
        .waddr_i(pend_row_q),
        .wdata_i(pend_target_q)
    );

    `HS_ASSERT(append_not_full, append_valid_i[b] |-> !full_q[append_i[b].mshr])
    `HS_ASSERT(append_access,
               append_valid_i[b] |-> (append_i[b].target.op inside {OP_READ, OP_WRITE, OP_ATOMIC}))
    `HS_ASSERT(read_in_list,
               read_valid_i[b] |-> (COUNT_W'(slot_t'(read_slot_i[b] - head_q[read_mshr_i[b]]))
                                    < count_q[read_mshr_i[b]]))
    `HS_ASSERT_KNOWN(append_valid_known, append_valid_i[b])
  end

  `HS_ASSERT_INIT(targets_power_of_two, (MSHR_TARGETS & (MSHR_TARGETS - 1)) == 0)
  `HS_ASSERT_INIT(op_top_clear, (OP_READ < 4) && (OP_WRITE < 4) && (OP_ATOMIC < 4))
  `HS_ASSERT(appends_differ,
             (append_valid_i == '1) |-> (append_i[0].mshr != append_i[NUM_TAG_BANKS-1].mshr))
  `HS_ASSERT(pop_nonempty, pop_valid_i |-> (count_q[pop_mshr_i] != '0))

  for (genvar m = 0; m < NUM_MSHRS; m++) begin : g_mshr_checks
    `HS_ASSERT(count_bounded, 32'(count_q[m]) <= LIST_MAX)
    `HS_ASSERT(full_matches, full_q[m] == (32'(count_q[m]) >= LIST_MAX))
    `HS_ASSERT(tail_behind_list, tail_q[m] == slot_at(head_q[m], count_q[m]))
  end

endmodule
