// Final three-term add of each policy's y_out, in the decide stage

module hs_pred_finish
  import hs_pkg::*;
(
    input  hs_pred_partial_t [NUM_POLICIES-1:0] partial_i,
    input  hs_lookup_bits_t                     bits_i,
    output hs_yout_t         [NUM_POLICIES-1:0] yout_o
);

  localparam int unsigned FINISH_TERMS = 4;

  for (genvar p = 0; p < NUM_POLICIES; p++) begin : g_policy
    logic [FINISH_TERMS-1:0][YOUT_W-1:0] term;

    assign term[0] = partial_i[p].base;
    assign term[1] = partial_i[p].insert[bits_i.insert];
    assign term[2] = partial_i[p].burst[bits_i.burst];
    assign term[3] = partial_i[p].lastmiss[bits_i.lastmiss];

    hs_pred_adder_tree #(
        .NUM_IN(FINISH_TERMS),
        .IN_W  (YOUT_W),
        .OUT_W (YOUT_W)
    ) u_add (
        .term_i(term),
        .sum_o (yout_o[p])
    );
  end

endmodule
