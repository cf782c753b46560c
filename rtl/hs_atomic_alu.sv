// Near-data ALU for the AXI5 atomics of one data bank.
//
// It takes one 32-byte row and the operand row and returns the row with the
// atomic's bytes replaced, three cycles after its inputs are registered. The
// inputs are held until the next atomic, so only the arithmetic word moves down
// the stages, left-aligned in 64 bits with the low bytes cleared so that one
// adder and one pair of comparators serve every size and both endiannesses.

module hs_atomic_alu
  import hs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic       in_valid_i,
    input hs_data_t   old_i,
    input hs_data_t   operand_i,
    input hs_atomic_t atomic_i,
    input logic       fail_i,

    output logic     out_valid_o,
    output hs_data_t result_o,
    output hs_strb_t strb_o,
    output logic     fail_o
);

  `include "hs_assert.svh"

  localparam int unsigned WORD_BYTES = WORD_W / 8;
  localparam int unsigned WORD_SEL_W = $clog2(WORDS_PER_BEAT);
  localparam int unsigned BYTE_SEL_W = $clog2(WORD_BYTES);
  localparam int unsigned LOG_BYTES_W = 3;

  typedef logic [WORD_W-1:0] word_t;

  function automatic word_t byte_reverse(word_t value);
    word_t reversed;
    for (int unsigned i = 0; i < WORD_BYTES; i++) begin
      reversed[8*i+:8] = value[8*(WORD_BYTES-1-i)+:8];
    end
    return reversed;
  endfunction

  // Value of n = 2^log_bytes bytes at byte o of a word, most significant byte
  // at bits 63:56 and the bytes below the value cleared
  function automatic word_t left_align(word_t value, logic big_endian,
                                       logic [BYTE_SEL_W-1:0] offset,
                                       logic [LOG_BYTES_W-1:0] log_bytes);
    logic [BYTE_SEL_W:0] bytes;
    logic [BYTE_SEL_W:0] low_bytes;
    word_t aligned;
    word_t keep;
    bytes = (BYTE_SEL_W + 1)'(1) << log_bytes;
    low_bytes = (BYTE_SEL_W + 1)'(WORD_BYTES) - bytes;
    if (big_endian) begin
      aligned = byte_reverse(value) << (8 * offset);
    end else begin
      aligned = value << (8 * (low_bytes - (BYTE_SEL_W + 1)'(offset)));
    end
    keep = '1;
    keep = keep << (8 * low_bytes);
    return aligned & keep;
  endfunction

  // The inverse: a left-aligned value back to byte o of a word
  function automatic word_t unalign(word_t value, logic big_endian, logic [BYTE_SEL_W-1:0] offset,
                                    logic [LOG_BYTES_W-1:0] log_bytes);
    logic [BYTE_SEL_W:0] bytes;
    logic [BYTE_SEL_W:0] low_bytes;
    bytes = (BYTE_SEL_W + 1)'(1) << log_bytes;
    low_bytes = (BYTE_SEL_W + 1)'(WORD_BYTES) - bytes;
    if (big_endian) begin
      return byte_reverse(value >> (8 * offset));
    end
    return value >> (8 * (low_bytes - (BYTE_SEL_W + 1)'(offset)));
  endfunction

  // Inputs, held until the next atomic
  logic       in_valid_q;
  hs_data_t   old_q;
  hs_data_t   operand_q;
  hs_atomic_t atomic_q;
  logic       fail_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      old_q     <= old_i;
      operand_q <= operand_i;
      atomic_q  <= atomic_i;
      fail_q    <= fail_i;
    end
  end

  // Value bytes and lanes
  logic     [LOG_BYTES_W-1:0] log_bytes;
  logic     [BEAT_OFFSET_W:0] value_bytes;
  logic     [ WORD_SEL_W-1:0] word_sel;
  logic     [ BYTE_SEL_W-1:0] byte_sel;
  hs_strb_t                   lanes;
  logic     [ BEAT_BYTES-1:0] equal;
  hs_data_t                   new_bytes;
  word_t                      old_word;
  word_t                      operand_word;

  // Compare carries two values, and its size field names both
  always_comb begin
    if (atomic_q.kind == ATOMIC_COMPARE) begin
      log_bytes = LOG_BYTES_W'(atomic_q.size) - 1'b1;
    end else begin
      log_bytes = LOG_BYTES_W'(atomic_q.size);
    end
  end

  assign value_bytes = (BEAT_OFFSET_W + 1)'(1) << log_bytes;
  assign word_sel = atomic_q.offset[BEAT_OFFSET_W-1:BYTE_SEL_W];
  assign byte_sel = atomic_q.offset[BYTE_SEL_W-1:0];
  assign old_word = old_q[WORD_W*word_sel+:WORD_W];
  assign operand_word = operand_q[WORD_W*word_sel+:WORD_W];

  always_comb begin
    for (int unsigned j = 0; j < BEAT_BYTES; j++) begin
      lanes[j] = (j >= 32'(atomic_q.offset)) && (j < 32'(atomic_q.offset) + 32'(value_bytes));
      equal[j] = (old_q[8*j+:8] == operand_q[8*j+:8]);
      new_bytes[8*j+:8] = operand_q[8*j+:8];
      if (atomic_q.kind == ATOMIC_COMPARE) begin
        new_bytes[8*j+:8] = operand_q[8*((j^32'(value_bytes))%BEAT_BYTES)+:8];
      end
    end
  end

  // Stage A: alignment
  logic  a_valid_q;
  word_t a_old_q;
  word_t a_operand_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
    end else begin
      a_valid_q <= in_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_q) begin
      a_old_q     <= left_align(old_word, atomic_q.big_endian, byte_sel, log_bytes);
      a_operand_q <= left_align(operand_word, atomic_q.big_endian, byte_sel, log_bytes);
    end
  end

  // Stage B: one add, one signed and one unsigned compare

  // Unsigned a < b from byte compares joined in a tree. Synthesis makes a
  // plain compare of the word into one long chain, which with the select
  // behind it misses the period.
  function automatic logic word_less(word_t a, word_t b);
    logic [WORD_BYTES-1:0] less;
    logic [WORD_BYTES-1:0] same;
    for (int unsigned c = 0; c < WORD_BYTES; c++) begin
      less[c] = a[8*c+:8] < b[8*c+:8];
      same[c] = a[8*c+:8] == b[8*c+:8];
    end
    for (int unsigned span = 1; span < WORD_BYTES; span = span * 2) begin
      for (int unsigned c = 0; c + span < WORD_BYTES; c = c + 2 * span) begin
        less[c] = less[c+span] || (same[c+span] && less[c]);
        same[c] = same[c+span] && same[c];
      end
    end
    return less[0];
  endfunction

  word_t value_sum;
  logic  signed_less;
  logic  unsigned_less;
  word_t value_new;

  assign value_sum = a_old_q + a_operand_q;
  assign unsigned_less = word_less(a_old_q, a_operand_q);
  assign signed_less = (a_old_q[WORD_W-1] != a_operand_q[WORD_W-1]) ? a_old_q[WORD_W-1]
                                                                     : unsigned_less;

  always_comb begin
    unique case (atomic_q.fn)
      ATOMIC_ADD:  value_new = value_sum;
      ATOMIC_CLR:  value_new = a_old_q & ~a_operand_q;
      ATOMIC_EOR:  value_new = a_old_q ^ a_operand_q;
      ATOMIC_SET:  value_new = a_old_q | a_operand_q;
      ATOMIC_SMAX: value_new = signed_less ? a_operand_q : a_old_q;
      ATOMIC_SMIN: value_new = signed_less ? a_old_q : a_operand_q;
      ATOMIC_UMAX: value_new = unsigned_less ? a_operand_q : a_old_q;
      default:     value_new = unsigned_less ? a_old_q : a_operand_q;
    endcase
  end

  logic  b_valid_q;
  word_t b_value_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= a_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_valid_q) begin
      b_value_q <= value_new;
    end
  end

  // Stage C: the value back into its lanes of the held row
  logic  out_valid_q;
  word_t value_word;
  logic  match;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= b_valid_q;
    end
  end

  assign value_word = unalign(b_value_q, atomic_q.big_endian, byte_sel, log_bytes);
  assign match = &(equal | ~lanes);

  always_comb begin
    for (int unsigned j = 0; j < BEAT_BYTES; j++) begin
      result_o[8*j+:8] = old_q[8*j+:8];
      if (lanes[j]) begin
        unique case (atomic_q.kind)
          ATOMIC_SWAP: result_o[8*j+:8] = new_bytes[8*j+:8];
          ATOMIC_COMPARE: begin
            if (match) begin
              result_o[8*j+:8] = new_bytes[8*j+:8];
            end
          end
          default: result_o[8*j+:8] = value_word[8*(j%WORD_BYTES)+:8];
        endcase
      end
    end
  end

  assign strb_o      = lanes;
  assign fail_o      = fail_q;
  assign out_valid_o = out_valid_q;

  // One atomic at a time per bank
  `HS_ASSERT(one_in_flight, in_valid_i |-> !in_valid_q && !a_valid_q && !b_valid_q)
  `HS_ASSERT(value_in_half, in_valid_q |-> (32'(atomic_q.offset) + 32'(value_bytes)) <= BEAT_BYTES)
  `HS_ASSERT(
      value_in_word,
      in_valid_q && (atomic_q.kind != ATOMIC_COMPARE) |-> (32'(byte_sel) + 32'(value_bytes)) <= WORD_BYTES)
  `HS_ASSERT_KNOWN(out_valid_known, out_valid_o)

endmodule
