// Checks shared by the proof harnesses and the simulation binds

package hs_fv_pkg;
  import hs_pkg::*;

  // Every position of the row held by exactly one way
  function automatic logic is_permutation(hs_repl_row_t state);
    logic [NUM_WAYS-1:0] seen;
    logic                out_of_range;
    seen         = '0;
    out_of_range = 1'b0;
    for (int unsigned w = 0; w < NUM_WAYS; w++) begin
      if (32'(state[w].pos) >= NUM_WAYS) begin
        out_of_range = 1'b1;
      end else begin
        seen[state[w].pos[WAY_W-1:0]] = 1'b1;
      end
    end
    return !out_of_range && (seen == '1);
  endfunction

  // Two valid MSHRs holding one line
  function automatic logic mshr_line_shared(logic [NUM_MSHRS-1:0] valid,
                                            hs_line_t [NUM_MSHRS-1:0] line);
    logic shared;
    shared = 1'b0;
    for (int unsigned i = 0; i < NUM_MSHRS; i++) begin
      for (int unsigned j = i + 1; j < NUM_MSHRS; j++) begin
        shared |= valid[i] && valid[j] && (line[i] == line[j]);
      end
    end
    return shared;
  endfunction

endpackage
