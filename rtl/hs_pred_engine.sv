// Prediction engine with samplers and training for NUM_POLICIES policies
//
// A prediction is registered at issue, hashes its features against the global
// history and reads every policy's tables in the lookup cycle, and delivers
// partial sums in the decide cycle. Each prediction keeps an entry in a tracking buffer of K
// entries, which takes the commit's training request, runs the samplers and
// holds the resulting counter updates until commit n's window opens, that is
// until prediction n + K - 1 has read its tables. Prediction n + K waits until
// every update of commit n has been written, so the updates of commit n are
// seen by exactly the predictions from n + K on.

module hs_pred_engine
  import hs_pkg::*;
(
    input logic    clk_i,
    input logic    rst_ni,
    // The whole configuration comes in, of which this unit reads a few fields
    /* verilator lint_off UNUSEDSIGNAL */
    input hs_cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic    drain_i,

    input  logic                                pred_valid_i,
    input  hs_pred_req_t                        pred_req_i,
    output logic                                pred_ready_o,
    output hs_pred_partial_t [NUM_POLICIES-1:0] partial_o,

    input  logic          train_valid_i,
    input  hs_train_req_t train_i,
    output logic          idle_o,
    output logic          init_done_o
);

  `include "hs_assert.svh"

  localparam int unsigned TRACK_DEPTH = TRAIN_DELAY_K;
  localparam int unsigned TRACK_W = $clog2(TRACK_DEPTH);
  localparam int unsigned PTR_W = TRACK_W + 1;
  localparam int unsigned HIST_SLOTS = 1 << HIST_IDX_W;
  localparam int unsigned STRIDE_W = $clog2(SAMPLER_STRIDE);
  localparam int unsigned CLEAR_W = PC_TABLE_W + PCFEAT_IDX_W - 2;
  localparam int unsigned CLEAR_ROWS = 1 << CLEAR_W;
  localparam hs_set_t STRIDE_MASK = hs_set_t'(SAMPLER_STRIDE - 1);

  typedef logic [PTR_W-1:0] ptr_t;

  // Written at prediction
  typedef struct packed {
    logic [PC_TABLE_W-1:0]                           pc_row;
    hs_feat_idx_t [NUM_POLICIES-1:0][NUM_HASHED-1:0] idx;
  } pred_rec_t;

  // Written at commit
  typedef struct packed {
    hs_set_t                     set;
    logic [SAMPLER_TAG_W-1:0]    tag;
    hs_lookup_bits_t             bits;
    hs_yout_t [NUM_POLICIES-1:0] yout;
  } train_rec_t;

  // Written by the samplers, one per policy
  typedef struct packed {
    logic [NUM_HASHED-1:0]         inc;
    logic [NUM_HASHED-1:0]         hashed_en;
    logic [NUM_PCFEAT-1:0]         pc_en;
    hs_feat_idx_t [NUM_HASHED-1:0] idx;
    logic [PC_TABLE_W-1:0]         pc_row;
  } upd_rec_t;

  // Table clearing after reset
  logic                                               clear_q;
  logic         [      CLEAR_W-1:0]                   clear_row_q;
  logic                                               init_done_q;

  // Prediction and lookup stage
  logic                                               pred_fire;
  hs_pc_t       [   HIST_SLOTS-1:0]                   hist_pc;
  logic         [   HIST_SLOTS-1:0][      HIST_W-1:0] hist_tag;
  logic                                               read_q;
  hs_pc_t                                             read_pc_q;
  logic         [       HIST_W-1:0]                   read_tag_q;
  hs_offset_t                                         read_offset_q;
  logic         [      TRACK_W-1:0]                   read_slot_q;
  logic         [   PC_TABLE_W-1:0]                   read_pc_row;
  hs_feat_idx_t [ NUM_POLICIES-1:0][  NUM_HASHED-1:0] read_idx;

  // Tracking buffer
  pred_rec_t    [  TRACK_DEPTH-1:0]                   pred_buf_q;
  train_rec_t                                         train_buf_q      [TRACK_DEPTH];
  upd_rec_t     [  TRACK_DEPTH-1:0][NUM_POLICIES-1:0] upd_buf_q;
  logic         [  TRACK_DEPTH-1:0]                   upd_any_q;
  ptr_t                                               pred_ptr_q;
  ptr_t                                               train_ptr_q;
  ptr_t                                               sample_ptr_q;
  ptr_t                                               done_ptr_q;
  ptr_t                                               head_ptr_q;
  ptr_t                                               track_count;

  // Sampler issue
  pred_rec_t                                          sample_pred;
  train_rec_t                                         sample_train;
  logic                                               sample_issue;
  logic         [ NUM_POLICIES-1:0]                   sample_req;
  logic         [SAMPLER_SET_W-1:0]                   sample_set;
  hs_feat_idx_t [ NUM_POLICIES-1:0][  NUM_HASHED-1:0] sample_idx;
  logic                                               sample_hold_q;
  logic                                               sample_match_q;
  logic                                               sample_train_q;
  upd_rec_t     [ NUM_POLICIES-1:0]                   sample_upd;
  logic         [ NUM_POLICIES-1:0]                   sample_upd_valid;

  // Training writes
  logic                                               head_valid;
  logic                                               head_any;
  logic                                               head_retire;
  logic                                               window_open;
  logic                                               step_start;
  logic                                               step_write_q;
  upd_rec_t     [ NUM_POLICIES-1:0]                   head_upd;

  // Table clearing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q     <= 1'b1;
      clear_row_q <= '0;
      init_done_q <= 1'b0;
    end else if (clear_q) begin
      clear_row_q <= clear_row_q + 1'b1;
      if (clear_row_q == CLEAR_W'(CLEAR_ROWS - 1)) begin
        clear_q     <= 1'b0;
        init_done_q <= 1'b1;
      end
    end
  end

  // Request at issue, indices in the lookup cycle. The history is read and
  // pushed in the lookup cycle as well, so it keeps predictor issue order.
  assign pred_ready_o = init_done_q && (track_count < ptr_t'(TRACK_DEPTH)) && !drain_i;
  assign pred_fire = pred_valid_i && pred_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q        <= 1'b0;
      read_pc_q     <= '0;
      read_tag_q    <= '0;
      read_offset_q <= '0;
      read_slot_q   <= '0;
    end else begin
      read_q <= pred_fire;
      if (pred_fire) begin
        read_pc_q     <= pred_req_i.pc;
        read_tag_q    <= pred_req_i.line[SET_W+HIST_W-1:SET_W];
        read_offset_q <= pred_req_i.offset;
        read_slot_q   <= pred_ptr_q[TRACK_W-1:0];
      end
    end
  end

  hs_pred_hist u_hist (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .push_i    (read_q),
      .pc_i      (read_pc_q),
      .tag_i     (read_tag_q),
      .hist_pc_o (hist_pc),
      .hist_tag_o(hist_tag)
  );

  // Indices
  assign read_pc_row = read_pc_q[4:0] ^ read_pc_q[9:5] ^ read_pc_q[14:10] ^
      PC_TABLE_W'(read_pc_q[15]);

  for (genvar p = 0; p < NUM_POLICIES; p++) begin : g_index
    hs_pred_index u_index (
        .feat_i    (cfg_i.policy[p].feat),
        .hist_pc_i (hist_pc),
        .hist_tag_i(hist_tag),
        .pc_i      (read_pc_q),
        .offset_i  (read_offset_q),
        .idx_o     (read_idx[p])
    );
  end

  // Tracking buffer. An entry lives from its prediction until its updates
  // have been written, so the buffer holds every commit that a future
  // prediction may still have to wait for.
  always_ff @(posedge clk_i) begin
    if (train_valid_i) begin
      train_buf_q[train_ptr_q[TRACK_W-1:0]] <= '{
          set: train_i.set,
          tag: train_i.line[SET_W+SAMPLER_TAG_W-1:SET_W],
          bits: train_i.bits,
          yout: train_i.yout
      };
    end
  end

  // Prediction and update records stay in flip-flops with one enable per
  // entry, because with four policies they are too wide for an array that
  // synthesis infers.
  for (genvar e = 0; e < TRACK_DEPTH; e++) begin : g_entry
    always_ff @(posedge clk_i) begin
      if (read_q && (read_slot_q == TRACK_W'(e))) begin
        pred_buf_q[e] <= '{pc_row: read_pc_row, idx: read_idx};
      end
      if (sample_train_q && (done_ptr_q[TRACK_W-1:0] == TRACK_W'(e))) begin
        upd_buf_q[e] <= sample_upd;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pred_ptr_q   <= '0;
      train_ptr_q  <= '0;
      sample_ptr_q <= '0;
      done_ptr_q   <= '0;
      head_ptr_q   <= '0;
      upd_any_q    <= '0;
    end else begin
      if (pred_fire) pred_ptr_q <= pred_ptr_q + 1'b1;
      if (train_valid_i) train_ptr_q <= train_ptr_q + 1'b1;
      if (sample_issue) sample_ptr_q <= sample_ptr_q + 1'b1;
      if (sample_train_q) begin
        done_ptr_q <= done_ptr_q + 1'b1;
        upd_any_q[done_ptr_q[TRACK_W-1:0]] <= |sample_upd_valid;
      end
      if (head_retire) head_ptr_q <= head_ptr_q + 1'b1;
    end
  end

  assign track_count  = pred_ptr_q - head_ptr_q;

  // Sampler issue, one commit a cycle, or every other cycle when a sampler
  // takes it because its tag row is written back in the next cycle
  assign sample_pred  = pred_buf_q[sample_ptr_q[TRACK_W-1:0]];
  assign sample_train = train_buf_q[sample_ptr_q[TRACK_W-1:0]];
  assign sample_issue = (sample_ptr_q != train_ptr_q) && !sample_hold_q;
  assign sample_set   = SAMPLER_SET_W'(sample_train.set >> STRIDE_W);

  always_comb begin
    for (int unsigned p = 0; p < NUM_POLICIES; p++) begin
      sample_req[p] = sample_issue &&
          ((sample_train.set & STRIDE_MASK) == (cfg_i.policy[p].sample_offset & STRIDE_MASK));

      // Lookup bits go into index bit 0
      for (int unsigned f = 0; f < NUM_HASHED; f++) begin
        sample_idx[p][f] = sample_pred.idx[p][f];
        unique case (cfg_i.policy[p].feat[f].kind)
          FEAT_INSERT:   sample_idx[p][f][0] = sample_train.bits.insert;
          FEAT_BURST:    sample_idx[p][f][0] = sample_train.bits.burst;
          FEAT_LASTMISS: sample_idx[p][f][0] = sample_train.bits.lastmiss;
          default:       ;
        endcase
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_hold_q  <= 1'b0;
      sample_match_q <= 1'b0;
      sample_train_q <= 1'b0;
    end else begin
      sample_hold_q  <= |sample_req;
      sample_match_q <= sample_issue;
      sample_train_q <= sample_match_q;
    end
  end

  for (genvar p = 0; p < NUM_POLICIES; p++) begin : g_sampler
    hs_sampler #(
        .WAYS(sampler_ways(p))
    ) u_sampler (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .cfg_i          (cfg_i.policy[p]),
        .clear_i        (clear_q && (clear_row_q[CLEAR_W-1:SAMPLER_SET_W] == '0)),
        .clear_set_i    (clear_row_q[SAMPLER_SET_W-1:0]),
        .req_i          (sample_req[p]),
        .req_set_i      (sample_set),
        .req_tag_i      (sample_train.tag),
        .req_yout_i     (sample_train.yout[p]),
        .req_idx_i      (sample_idx[p]),
        .req_pc_row_i   (sample_pred.pc_row),
        .upd_valid_o    (sample_upd_valid[p]),
        .upd_inc_o      (sample_upd[p].inc),
        .upd_hashed_en_o(sample_upd[p].hashed_en),
        .upd_pc_en_o    (sample_upd[p].pc_en),
        .upd_idx_o      (sample_upd[p].idx),
        .upd_pc_row_o   (sample_upd[p].pc_row)
    );
  end

  // Training writes. The head commit's window opens once K predictions
  // after it have been taken, which is exactly when the next one must wait.
  // A drain opens every window. The step reads the rows here and writes them
  // in the next cycle, and the prediction port is left free for both.
  assign head_valid = head_ptr_q != done_ptr_q;
  assign head_any = upd_any_q[head_ptr_q[TRACK_W-1:0]];
  assign head_upd = upd_buf_q[head_ptr_q[TRACK_W-1:0]];
  assign window_open = (track_count == ptr_t'(TRACK_DEPTH)) || drain_i;
  assign step_start = head_valid && head_any && window_open && !read_q && !step_write_q;
  assign head_retire = (head_valid && !head_any) || step_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_write_q <= 1'b0;
    end else begin
      step_write_q <= step_start;
    end
  end

  for (genvar p = 0; p < NUM_POLICIES; p++) begin : g_policy
    hs_pred_policy u_policy (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .cfg_i            (cfg_i.policy[p]),
        .clear_i          (clear_q),
        .clear_row_i      (clear_row_q),
        .rd_i             (read_q),
        .rd_idx_i         (read_idx[p]),
        .rd_pc_row_i      (read_pc_row),
        .train_i          (step_start),
        .train_inc_i      (head_upd[p].inc),
        .train_hashed_en_i(head_upd[p].hashed_en),
        .train_pc_en_i    (head_upd[p].pc_en),
        .train_idx_i      (head_upd[p].idx),
        .train_pc_row_i   (head_upd[p].pc_row),
        .partial_o        (partial_o[p])
    );
  end

  assign idle_o = init_done_q && (track_count == '0) && !step_write_q;
  assign init_done_o = init_done_q;

  `HS_ASSERT_KNOWN(pred_valid_known, pred_valid_i)
  `HS_ASSERT_KNOWN(train_valid_known, train_valid_i)
  `HS_ASSERT_KNOWN(drain_known, drain_i)
  `HS_ASSERT(track_bound, track_count <= ptr_t'(TRACK_DEPTH))
  `HS_ASSERT(train_after_prediction, train_valid_i |-> (train_ptr_q != pred_ptr_q))
  `HS_ASSERT(sample_after_train, sample_issue |-> (sample_ptr_q != train_ptr_q))
  `HS_ASSERT(nothing_during_clear, clear_q |-> !pred_fire && !train_valid_i)
  `HS_ASSERT(update_in_window, step_start |-> (track_count == ptr_t'(TRACK_DEPTH)) || drain_i)
  `HS_ASSERT(prediction_sees_updates, pred_fire |-> track_count < ptr_t'(TRACK_DEPTH))
  `HS_ASSERT(port_free_for_write, step_write_q |-> !read_q)
  `HS_ASSERT_INIT(track_depth_pow2, (1 << TRACK_W) == TRACK_DEPTH)
  `HS_ASSERT_INIT(clear_covers_tables, CLEAR_W >= HASHED_IDX_W - 2 && CLEAR_W > SAMPLER_SET_W)
  `HS_COVER(window_step, step_start && !drain_i)
  `HS_COVER(drain_step, step_start && drain_i)

endmodule
