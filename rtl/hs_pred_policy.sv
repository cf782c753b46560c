// Counter tables and adder trees of one policy
//
// Ten hashed tables and seven per-PC tables are read in the lookup cycle. In
// the check cycle every counter is sorted into the base sum or into one value
// of its lookup-dependent feature, the seven sums are reduced by carry-save
// trees and registered, so the partial sums are valid in the decide cycle.

module hs_pred_policy
  import hs_pkg::*;
(
    input logic           clk_i,
    input logic           rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    input hs_policy_cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic                               clear_i,
    input logic [PC_TABLE_W+PCFEAT_IDX_W-3:0] clear_row_i,

    input logic                          rd_i,
    input hs_feat_idx_t [NUM_HASHED-1:0] rd_idx_i,
    input logic         [PC_TABLE_W-1:0] rd_pc_row_i,

    input logic                          train_i,
    input logic         [NUM_HASHED-1:0] train_inc_i,
    input logic         [NUM_HASHED-1:0] train_hashed_en_i,
    input logic         [NUM_PCFEAT-1:0] train_pc_en_i,
    input hs_feat_idx_t [NUM_HASHED-1:0] train_idx_i,
    input logic         [PC_TABLE_W-1:0] train_pc_row_i,

    output hs_pred_partial_t partial_o
);

  `include "hs_assert.svh"

  localparam int unsigned SLOT_W = 2;
  localparam int unsigned HASHED_ROW_W = HASHED_IDX_W - SLOT_W;
  localparam int unsigned PCFEAT_ROW_W = PC_TABLE_W + PCFEAT_IDX_W - SLOT_W;
  localparam int unsigned NUM_SUMS = 7;

  // Sum order: base, insert[0..1], burst[0..1], lastmiss[0..1]
  localparam int unsigned SUM_BASE = 0;
  localparam int unsigned SUM_INSERT = 1;
  localparam int unsigned SUM_BURST = 3;
  localparam int unsigned SUM_LASTMISS = 5;

  typedef enum logic [2:0] {
    SORT_NONE,
    SORT_BASE,
    SORT_INSERT,
    SORT_BURST,
    SORT_LASTMISS
  } sort_e;

  sort_e                                            sort_d       [NUM_TERMS];
  sort_e                                            sort_q       [NUM_TERMS];
  hs_ctr_t          [ NUM_TERMS-1:0][          1:0] pair;
  logic             [NUM_HASHED-1:0]                low_bit_q;
  logic                                             check_q;
  logic             [ NUM_TERMS-1:0]                term_low_bit;
  hs_ctr_t          [  NUM_SUMS-1:0][NUM_TERMS-1:0] sum_term;
  hs_yout_t         [  NUM_SUMS-1:0]                sum;
  hs_pred_partial_t                                 partial_q;

  // Hashed tables
  for (genvar f = 0; f < NUM_HASHED; f++) begin : g_hashed
    logic clear;

    assign clear = clear_i && (clear_row_i[PCFEAT_ROW_W-1:HASHED_ROW_W] == '0);

    hs_pred_table #(
        .DEPTH(1 << HASHED_ROW_W)
    ) u_table (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clear_i     (clear),
        .clear_row_i (clear_row_i[HASHED_ROW_W-1:0]),
        .pred_rd_i   (rd_i),
        .pred_row_i  (rd_idx_i[f][HASHED_IDX_W-1:SLOT_W]),
        .pred_pair_i (rd_idx_i[f][1]),
        .pred_ctr_o  (pair[f]),
        .train_rd_i  (train_i && train_hashed_en_i[f]),
        .train_row_i (train_idx_i[f][HASHED_IDX_W-1:SLOT_W]),
        .train_slot_i(train_idx_i[f][SLOT_W-1:0]),
        .train_inc_i (train_inc_i[f])
    );
  end

  // Per-PC tables, one per feature column, rows {pc row, index[5:2]}
  for (genvar j = 0; j < NUM_PCFEAT; j++) begin : g_pcfeat
    hs_pred_table #(
        .DEPTH(1 << PCFEAT_ROW_W)
    ) u_table (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clear_i     (clear_i),
        .clear_row_i (clear_row_i),
        .pred_rd_i   (rd_i),
        .pred_row_i  ({rd_pc_row_i, rd_idx_i[j][PCFEAT_IDX_W-1:SLOT_W]}),
        .pred_pair_i (rd_idx_i[j][1]),
        .pred_ctr_o  (pair[NUM_HASHED+j]),
        .train_rd_i  (train_i && train_pc_en_i[j]),
        .train_row_i ({train_pc_row_i, train_idx_i[j][PCFEAT_IDX_W-1:SLOT_W]}),
        .train_slot_i(train_idx_i[j][SLOT_W-1:0]),
        .train_inc_i (train_inc_i[j])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_q   <= 1'b0;
      low_bit_q <= '0;
    end else begin
      check_q <= rd_i;
      if (rd_i) begin
        for (int unsigned f = 0; f < NUM_HASHED; f++) begin
          low_bit_q[f] <= rd_idx_i[f][0];
        end
      end
    end
  end

  // Where each term goes, registered from the configuration to keep the
  // configuration registers out of the check-stage path. The configuration
  // changes only at the end of a drain, two cycles before any check stage.
  always_comb begin
    for (int unsigned t = 0; t < NUM_TERMS; t++) begin
      int unsigned f;

      f = (t < NUM_HASHED) ? t : t - NUM_HASHED;
      sort_d[t] = SORT_NONE;
      if ((t < NUM_HASHED) || cfg_i.pc_tables_en) begin
        unique case (cfg_i.feat[f].kind)
          FEAT_INSERT:   sort_d[t] = SORT_INSERT;
          FEAT_BURST:    sort_d[t] = SORT_BURST;
          FEAT_LASTMISS: sort_d[t] = SORT_LASTMISS;
          default:       sort_d[t] = SORT_BASE;
        endcase
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sort_q <= '{default: SORT_NONE};
    end else begin
      sort_q <= sort_d;
    end
  end

  // Index bit 0 of each term, shared by hashed feature j and per-PC term j
  for (genvar t = 0; t < NUM_TERMS; t++) begin : g_low_bit
    assign term_low_bit[t] = low_bit_q[t%NUM_HASHED];
  end

  // Sort the terms
  always_comb begin
    sum_term = '0;
    for (int unsigned t = 0; t < NUM_TERMS; t++) begin
      unique case (sort_q[t])
        SORT_BASE: begin
          sum_term[SUM_BASE][t] = pair[t][term_low_bit[t]];
        end
        SORT_INSERT: begin
          sum_term[SUM_INSERT][t]   = pair[t][0];
          sum_term[SUM_INSERT+1][t] = pair[t][1];
        end
        SORT_BURST: begin
          sum_term[SUM_BURST][t]   = pair[t][0];
          sum_term[SUM_BURST+1][t] = pair[t][1];
        end
        SORT_LASTMISS: begin
          sum_term[SUM_LASTMISS][t]   = pair[t][0];
          sum_term[SUM_LASTMISS+1][t] = pair[t][1];
        end
        default: ;
      endcase
    end
  end

  for (genvar s = 0; s < NUM_SUMS; s++) begin : g_sum
    hs_pred_adder_tree #(
        .NUM_IN(NUM_TERMS),
        .IN_W  (CTR_W),
        .OUT_W (YOUT_W)
    ) u_tree (
        .term_i(sum_term[s]),
        .sum_o (sum[s])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      partial_q <= '0;
    end else if (check_q) begin
      partial_q.base        <= sum[SUM_BASE];
      partial_q.insert[0]   <= sum[SUM_INSERT];
      partial_q.insert[1]   <= sum[SUM_INSERT+1];
      partial_q.burst[0]    <= sum[SUM_BURST];
      partial_q.burst[1]    <= sum[SUM_BURST+1];
      partial_q.lastmiss[0] <= sum[SUM_LASTMISS];
      partial_q.lastmiss[1] <= sum[SUM_LASTMISS+1];
    end
  end

  assign partial_o = partial_q;

  `HS_ASSERT(no_read_in_training, !(rd_i && train_i))

endmodule
