// Recency row rewrite for one access: the accessed way moves, the ways between shift by one

module hs_repl_update
  import hs_pkg::*;
(
    input  hs_repl_row_t                    row_i,
    input  logic                            update_i,
    input  hs_way_t                         way_i,
    input  hs_pos_t                         from_i,
    input  hs_pos_t                         to_i,
    input  logic         [NUM_POLICIES-1:0] reuse_i,
    input  logic                            lastmiss_i,
    output hs_repl_row_t                    row_o
);

  logic move_down;
  logic move_up;

  assign move_down = to_i < from_i;
  assign move_up   = to_i > from_i;

  always_comb begin
    row_o = row_i;
    if (update_i) begin
      for (int unsigned w = 0; w < NUM_WAYS; w++) begin
        if (hs_way_t'(w) == way_i) begin
          row_o[w].pos      = to_i;
          row_o[w].reuse    = reuse_i;
          row_o[w].lastmiss = lastmiss_i;
        end else if (move_down && row_i[w].pos >= to_i && row_i[w].pos < from_i) begin
          row_o[w].pos = row_i[w].pos + hs_pos_t'(1);
        end else if (move_up && row_i[w].pos > from_i && row_i[w].pos <= to_i) begin
          row_o[w].pos = row_i[w].pos - hs_pos_t'(1);
        end
      end
    end
  end

endmodule
