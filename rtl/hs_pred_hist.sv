// Global history of predicted accesses

module hs_pred_hist
  import hs_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     push_i,
    input  hs_pc_t                                   pc_i,
    input  logic   [         HIST_W-1:0]             tag_i,
    output hs_pc_t [(1<<HIST_IDX_W)-1:0]             hist_pc_o,
    output logic   [(1<<HIST_IDX_W)-1:0][HIST_W-1:0] hist_tag_o
);

  `include "hs_assert.svh"

  localparam int unsigned HIST_SLOTS = 1 << HIST_IDX_W;

  hs_pc_t [HIST_DEPTH-1:1]             pc_q;
  logic   [HIST_DEPTH-1:1][HIST_W-1:0] tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pc_q  <= '0;
      tag_q <= '0;
    end else if (push_i) begin
      pc_q[1]  <= pc_i;
      tag_q[1] <= tag_i;
      for (int unsigned w = 2; w < HIST_DEPTH; w++) begin
        pc_q[w]  <= pc_q[w-1];
        tag_q[w] <= tag_q[w-1];
      end
    end
  end

  // Slot 0 is the current access. Slots past the built depth read as zero.
  always_comb begin
    hist_pc_o = '0;
    hist_tag_o = '0;
    hist_pc_o[0] = pc_i;
    hist_tag_o[0] = tag_i;
    for (int unsigned w = 1; w < HIST_SLOTS; w++) begin
      if (w < HIST_DEPTH) begin
        hist_pc_o[w]  = pc_q[w];
        hist_tag_o[w] = tag_q[w];
      end
    end
  end

  `HS_ASSERT_INIT(depth_ok, HIST_DEPTH >= 2 && HIST_DEPTH <= HIST_SLOTS)

endmodule
