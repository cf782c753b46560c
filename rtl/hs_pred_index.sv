// Hashed feature indices of one policy

module hs_pred_index
  import hs_pkg::*;
(
    input  hs_feat_desc_t [     NUM_HASHED-1:0]             feat_i,
    input  hs_pc_t        [(1<<HIST_IDX_W)-1:0]             hist_pc_i,
    input  logic          [(1<<HIST_IDX_W)-1:0][HIST_W-1:0] hist_tag_i,
    input  hs_pc_t                                          pc_i,
    input  hs_offset_t                                      offset_i,
    output hs_feat_idx_t  [     NUM_HASHED-1:0]             idx_o
);

  function automatic hs_feat_idx_t fold8(logic [HIST_W-1:0] value);
    return value[7:0] ^ value[15:8];
  endfunction

  hs_feat_idx_t pc_fold;

  assign pc_fold = fold8(pc_i);

  // The lookup-dependent kinds leave index bit 0 clear. Both counters of the
  // pair are read and the decide stage picks one.
  always_comb begin
    for (int unsigned f = 0; f < NUM_HASHED; f++) begin
      logic         [HIST_W-1:0] value;
      hs_feat_idx_t              offset_idx;

      value = '0;
      offset_idx = '0;
      idx_o[f] = '0;
      unique case (feat_i[f].kind)
        FEAT_PC: begin
          value = hist_pc_i[feat_i[f].hist] >> feat_i[f].shift;
          if (feat_i[f].xor_pc) value = value ^ pc_i;
          idx_o[f] = fold8(value);
        end
        FEAT_TAG: begin
          value = hist_tag_i[feat_i[f].hist] >> feat_i[f].shift;
          if (feat_i[f].xor_pc) value = value ^ pc_i;
          idx_o[f] = fold8(value);
        end
        FEAT_OFFSET: begin
          offset_idx = HASHED_IDX_W'(offset_i);
          if (feat_i[f].xor_pc) offset_idx = offset_idx ^ pc_fold;
          idx_o[f] = offset_idx;
        end
        default: begin
          if (feat_i[f].xor_pc) idx_o[f] = {pc_fold[HASHED_IDX_W-1:1], 1'b0};
        end
      endcase
    end
  end

endmodule
