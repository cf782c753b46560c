// Carry-save adder tree with one carry-propagate add at the end

module hs_pred_adder_tree #(
    parameter int unsigned NUM_IN = 17,
    parameter int unsigned IN_W   = 6,
    parameter int unsigned OUT_W  = 13
) (
    input  logic [NUM_IN-1:0][IN_W-1:0] term_i,
    output logic [ OUT_W-1:0]           sum_o
);

  `include "hs_assert.svh"

  localparam int unsigned WIDTH_IN = (NUM_IN < 2) ? 2 : NUM_IN;

  // Operand count after a number of 3:2 levels
  function automatic int unsigned operands(int unsigned level);
    int unsigned count;
    count = WIDTH_IN;
    for (int unsigned l = 0; l < level; l++) begin
      count = (count / 3) * 2 + (count % 3);
    end
    return count;
  endfunction

  function automatic int unsigned levels();
    int unsigned count;
    int unsigned depth;
    count = WIDTH_IN;
    depth = 0;
    while (count > 2) begin
      count = (count / 3) * 2 + (count % 3);
      depth++;
    end
    return depth;
  endfunction

  localparam int unsigned LEVELS = levels();

  logic [OUT_W-1:0] operand[LEVELS+1][WIDTH_IN]  /* verilator split_var */;

  // Sign extension
  for (genvar i = 0; i < WIDTH_IN; i++) begin : g_input
    if (i < NUM_IN) begin : g_term
      logic signed [IN_W-1:0] term;
      assign term = term_i[i];
      assign operand[0][i] = OUT_W'(term);
    end else begin : g_pad
      assign operand[0][i] = '0;
    end
  end

  // 3:2 compressor levels
  for (genvar l = 0; l < LEVELS; l++) begin : g_level
    localparam int unsigned COUNT = operands(l);
    localparam int unsigned GROUPS = COUNT / 3;
    localparam int unsigned NEXT = operands(l + 1);

    for (genvar g = 0; g < GROUPS; g++) begin : g_csa
      logic [OUT_W-1:0] a;
      logic [OUT_W-1:0] b;
      logic [OUT_W-1:0] c;
      logic [OUT_W-2:0] carry;

      assign a = operand[l][3*g];
      assign b = operand[l][3*g+1];
      assign c = operand[l][3*g+2];
      // The carry out of the top bit is dropped, the sum is modulo 2^OUT_W
      assign carry = (a[OUT_W-2:0] & b[OUT_W-2:0]) | (a[OUT_W-2:0] & c[OUT_W-2:0]) |
          (b[OUT_W-2:0] & c[OUT_W-2:0]);
      assign operand[l+1][2*g] = a ^ b ^ c;
      assign operand[l+1][2*g+1] = {carry, 1'b0};
    end

    for (genvar r = 3 * GROUPS; r < COUNT; r++) begin : g_pass
      assign operand[l+1][r-GROUPS] = operand[l][r];
    end

    for (genvar z = NEXT; z < WIDTH_IN; z++) begin : g_unused
      assign operand[l+1][z] = '0;
    end
  end

  assign sum_o = operand[LEVELS][0] + operand[LEVELS][1];

  `HS_ASSERT_INIT(widths_ok, OUT_W >= IN_W && IN_W >= 2)

endmodule
