// Replacement state row check in the check stage of a tag bank
//
// Each way of a stored row has one even parity bit over its position, reuse
// and lastmiss bits. A row that fails parity in any way, or whose positions
// are not a permutation, is replaced by the reset row (way w at position w,
// reuse and lastmiss clear), so decide and commit only ever see a
// permutation. The permutation check also catches two flips in one way's
// position, which parity alone would miss.

module hs_repl_guard
  import hs_pkg::*;
  import hs_tag_pkg::*;
(
    input  hs_repl_row_t row_i,
    input  hs_way_mask_t parity_i,
    output hs_repl_row_t row_o,
    output logic         error_o,
    output hs_way_t      error_way_o
);

  `include "hs_assert.svh"

  // Parity per way
  hs_way_mask_t parity_bad;

  assign parity_bad = repl_parity(row_i) ^ parity_i;

  // Positions: every position held, and none out of range (only possible
  // in builds with fewer than 16 ways)
  logic [NUM_WAYS-1:0] held;
  logic                out_of_range;

  always_comb begin
    held         = '0;
    out_of_range = 1'b0;
    for (int unsigned w = 0; w < NUM_WAYS; w++) begin
      if (32'(row_i[w].pos) >= NUM_WAYS) begin
        out_of_range = 1'b1;
      end
      for (int unsigned k = 0; k < NUM_WAYS; k++) begin
        held[k] |= row_i[w].pos == hs_pos_t'(k);
      end
    end
  end

  // Lowest way that fails parity, or way 0 when only the positions are wrong
  always_comb begin
    error_way_o = '0;
    for (int w = NUM_WAYS - 1; w >= 0; w--) begin
      if (parity_bad[w]) begin
        error_way_o = hs_way_t'(w);
      end
    end
  end

  assign error_o = (parity_bad != '0) || out_of_range || (held != '1);
  assign row_o   = error_o ? repl_reset_row() : row_i;

  `HS_ASSERT_INIT(positions_fit, NUM_WAYS <= (1 << POS_W))

endmodule
