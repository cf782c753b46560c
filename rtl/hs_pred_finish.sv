// Final add of each policy's y_out in the decide stage
//
// Besides y_out for the lookup's bits, we form the y_out that the operation
// has if it misses and the one it has if it hits, for the threshold compares.
// A miss always has insert set and burst and lastmiss clear, so its sum needs
// no lookup result. A hit has insert clear, and its sum is formed for every
// value of burst and lastmiss and picked by them afterwards, because the bits
// come from the tag compare and fan out to every sum bit.

module hs_pred_finish
  import hs_pkg::*;
(
    input  hs_pred_partial_t [NUM_POLICIES-1:0] partial_i,
    input  hs_lookup_bits_t                     bits_i,
    output hs_yout_t         [NUM_POLICIES-1:0] yout_o,
    output hs_yout_t         [NUM_POLICIES-1:0] hit_yout_o,
    output hs_yout_t         [NUM_POLICIES-1:0] miss_yout_o
);

  localparam int unsigned FINISH_TERMS = 4;

  typedef logic [FINISH_TERMS-1:0][YOUT_W-1:0] terms_t;

  for (genvar p = 0; p < NUM_POLICIES; p++) begin : g_policy
    hs_yout_t [1:0]      with_insert;
    hs_yout_t [1:0][1:0] burst_lastmiss;
    hs_yout_t [1:0][1:0] hit_sum;
    terms_t              miss_term;

    // Lookup's bits: pair sums first, picked by the bits before the last add
    for (genvar i = 0; i < 2; i++) begin : g_insert
      assign with_insert[i] = partial_i[p].base + partial_i[p].insert[i];
    end

    for (genvar b = 0; b < 2; b++) begin : g_burst
      for (genvar l = 0; l < 2; l++) begin : g_lastmiss
        terms_t hit_term;

        assign burst_lastmiss[b][l] = partial_i[p].burst[b] + partial_i[p].lastmiss[l];

        // Hit with these bits
        assign hit_term[0] = partial_i[p].base;
        assign hit_term[1] = partial_i[p].insert[0];
        assign hit_term[2] = partial_i[p].burst[b];
        assign hit_term[3] = partial_i[p].lastmiss[l];

        hs_pred_adder_tree #(
            .NUM_IN(FINISH_TERMS),
            .IN_W  (YOUT_W),
            .OUT_W (YOUT_W)
        ) u_hit_add (
            .term_i(hit_term),
            .sum_o (hit_sum[b][l])
        );
      end
    end

    assign yout_o[p] = with_insert[bits_i.insert] + burst_lastmiss[bits_i.burst][bits_i.lastmiss];
    assign hit_yout_o[p] = hit_sum[bits_i.burst][bits_i.lastmiss];

    // Miss
    assign miss_term[0] = partial_i[p].base;
    assign miss_term[1] = partial_i[p].insert[1];
    assign miss_term[2] = partial_i[p].burst[0];
    assign miss_term[3] = partial_i[p].lastmiss[0];

    hs_pred_adder_tree #(
        .NUM_IN(FINISH_TERMS),
        .IN_W  (YOUT_W),
        .OUT_W (YOUT_W)
    ) u_miss_add (
        .term_i(miss_term),
        .sum_o (miss_yout_o[p])
    );
  end

endmodule
