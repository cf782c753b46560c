// Proof harness for the selections of one bank queue, with every input free
//
// The lines task of hs_fv_tag cuts the queue's four selections to free values
// and assumes what is proved here: each selection names at most one entry,
// only an entry of its ready mask, and one whenever that mask is not empty
// (the unpredicted lookup that goes ahead of the appends may find none). The
// pushes, pops, table state and credits are free, so the result holds in
// every place that the queue is used.

module hs_fv_queue_order
  import hs_pkg::*;
  import hs_tag_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           open_i,
    input logic                           lookup_open_i,
    input logic                           push_valid_i,
    input hs_req_t                        push_i,
    input logic         [  NUM_MSHRS-1:0] mshr_valid_i,
    input hs_line_t     [  NUM_MSHRS-1:0] mshr_line_i,
    input logic         [    NUM_WBB-1:0] wbb_valid_i,
    input hs_line_t     [    NUM_WBB-1:0] wbb_line_i,
    input logic         [    NUM_WBB-1:0] wbb_around_i,
    input logic         [    NUM_WBB-1:0] wbb_newest_i,
    input logic         [    NUM_OWT-1:0] owt_valid_i,
    input hs_line_t     [    NUM_OWT-1:0] owt_line_i,
    input logic         [  NUM_MSHRS-1:0] mshr_full_i,
    input logic         [  NUM_MSHRS-1:0] append_stop_i,
    input logic                           owt_alloc_valid_i,
    input hs_wbb_idx_t                    owt_alloc_wbb_i,
    input hs_owt_idx_t                    owt_alloc_idx_i,
    input logic         [    NUM_OWT-1:0] owt_retire_i,
    input logic                           mshr_alloc_valid_i,
    input hs_mshr_idx_t                   mshr_alloc_idx_i,
    input hs_line_t                       mshr_alloc_line_i,
    input logic                           wbb_alloc_valid_i,
    input hs_wbb_idx_t                    wbb_alloc_idx_i,
    input hs_line_t                       wbb_alloc_line_i,
    input logic         [HOLD_STAGES-1:0] busy_valid_i,
    input hs_set_t      [HOLD_STAGES-1:0] busy_set_i,
    input logic                           replay_issue_i,
    input hs_line_t                       replay_line_i,
    input logic                           mshr_credit_i,
    input logic                           wbb_credit_i,
    input logic         [    BANK_DQ-1:0] data_credit_i,
    input logic                           pred_credit_i,
    input logic                           pop_any_i,
    input logic                           pop_np_i
);

  logic         any_valid;
  logic         any_pred;
  logic         any_mshr_take;
  logic         any_dq;
  hs_req_t      any_req;
  logic         any_pin_valid;
  hs_wbb_idx_t  any_pin;
  logic         any_append;
  logic         np_valid;
  logic         np_found;
  logic         np_mshr_take;
  logic         np_dq;
  hs_req_t      np_req;
  logic         np_pin_valid;
  hs_wbb_idx_t  np_pin;
  logic         np_append;
  hs_mshr_idx_t append_mshr;
  logic         push_ready;

  hs_tag_queue u_queue (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .open_i            (open_i),
      .lookup_open_i     (lookup_open_i),
      .push_valid_i      (push_valid_i),
      .push_i            (push_i),
      .push_ready_o      (push_ready),
      .mshr_valid_i      (mshr_valid_i),
      .mshr_line_i       (mshr_line_i),
      .wbb_valid_i       (wbb_valid_i),
      .wbb_line_i        (wbb_line_i),
      .wbb_around_i      (wbb_around_i),
      .wbb_newest_i      (wbb_newest_i),
      .owt_valid_i       (owt_valid_i),
      .owt_line_i        (owt_line_i),
      .mshr_full_i       (mshr_full_i),
      .append_stop_i     (append_stop_i),
      .owt_alloc_valid_i (owt_alloc_valid_i),
      .owt_alloc_wbb_i   (owt_alloc_wbb_i),
      .owt_alloc_idx_i   (owt_alloc_idx_i),
      .owt_retire_i      (owt_retire_i),
      .mshr_alloc_valid_i(mshr_alloc_valid_i),
      .mshr_alloc_idx_i  (mshr_alloc_idx_i),
      .mshr_alloc_line_i (mshr_alloc_line_i),
      .wbb_alloc_valid_i (wbb_alloc_valid_i),
      .wbb_alloc_idx_i   (wbb_alloc_idx_i),
      .wbb_alloc_line_i  (wbb_alloc_line_i),
      .busy_valid_i      (busy_valid_i),
      .busy_set_i        (busy_set_i),
      .replay_issue_i    (replay_issue_i),
      .replay_line_i     (replay_line_i),
      .mshr_credit_i     (mshr_credit_i),
      .wbb_credit_i      (wbb_credit_i),
      .data_credit_i     (data_credit_i),
      .pred_credit_i     (pred_credit_i),
      .any_valid_o       (any_valid),
      .any_pred_o        (any_pred),
      .any_mshr_take_o   (any_mshr_take),
      .any_dq_o          (any_dq),
      .any_req_o         (any_req),
      .any_pin_valid_o   (any_pin_valid),
      .any_pin_o         (any_pin),
      .any_append_o      (any_append),
      .np_valid_o        (np_valid),
      .np_found_o        (np_found),
      .np_mshr_take_o    (np_mshr_take),
      .np_dq_o           (np_dq),
      .np_req_o          (np_req),
      .np_pin_valid_o    (np_pin_valid),
      .np_pin_o          (np_pin),
      .np_append_o       (np_append),
      .append_mshr_o     (append_mshr),
      .pop_any_i         (pop_any_i),
      .pop_np_i          (pop_np_i)
  );

  // Reset in the first cycle
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // Queue state and selections
  localparam int unsigned DEPTH = REQ_QUEUE_DEPTH;

  logic [DEPTH-1:0]            valid;
  logic [DEPTH-1:0][DEPTH-1:0] older;
  logic [DEPTH-1:0]            lookup_ready;
  logic [DEPTH-1:0]            lookup_np_ready;
  logic [DEPTH-1:0]            append_ready;
  logic [DEPTH-1:0]            lookup_sel;
  logic [DEPTH-1:0]            lookup_np_sel;
  logic [DEPTH-1:0]            append_sel;
  logic [DEPTH-1:0]            first_np_sel;

  assign valid           = u_queue.valid_q;
  assign older           = u_queue.older_q;
  assign lookup_ready    = u_queue.lookup_ready;
  assign lookup_np_ready = u_queue.lookup_np_ready;
  assign append_ready    = u_queue.append_ready;
  assign lookup_sel      = u_queue.lookup_sel;
  assign lookup_np_sel   = u_queue.lookup_np_sel;
  assign append_sel      = u_queue.append_sel;
  assign first_np_sel    = u_queue.first_np_sel;

  // The age matrix is a strict order over the valid entries. Transitivity is
  // written row by row (an entry older than i has no valid entry older than
  // itself that is not older than i), because with one term per triple the
  // solver took about four times as long over the order alone.
  logic [DEPTH-1:0] order_ok;

  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      order_ok[i] = !older[i][i];
      for (int unsigned j = 0; j < DEPTH; j++) begin
        if (i != j) begin
          order_ok[i] &= !valid[j] || (older[i][j] != older[j][i]);
          order_ok[i] &= !(valid[j] && older[i][j]) || ((older[j] & valid & ~older[i]) == '0);
        end
      end
    end
  end

  // Oldest entry of a mask, found by a scan over the slots. The running
  // candidate of the scan gives the solver the chain of steps by which a
  // mask that is not empty has an oldest entry. Without it the step took
  // about three times as long.
  function automatic logic [DEPTH-1:0] scan_oldest(logic [DEPTH-1:0] ready,
                                                   logic [DEPTH-1:0][DEPTH-1:0] older_rows);
    logic [DEPTH-1:0] cand;
    logic [DEPTH-1:0] column;
    cand = '0;
    for (int unsigned k = 0; k < DEPTH; k++) begin
      for (int unsigned i = 0; i < DEPTH; i++) begin
        column[i] = older_rows[i][k];
      end
      if (ready[k] && ((cand == '0) || ((cand & column) != '0))) begin
        cand = DEPTH'(1) << k;
      end
    end
    return cand;
  endfunction

  function automatic logic picks_one(logic [DEPTH-1:0] sel, logic [DEPTH-1:0] ready);
    return ((sel & (sel - 1'b1)) == '0) && ((sel & ~ready) == '0);
  endfunction

  logic [DEPTH-1:0] lookup_oldest;
  logic [DEPTH-1:0] lookup_np_oldest;
  logic [DEPTH-1:0] append_oldest;

  assign lookup_oldest    = scan_oldest(lookup_ready, older);
  assign lookup_np_oldest = scan_oldest(lookup_np_ready, older);
  assign append_oldest    = scan_oldest(append_ready, older);

  // A selection that holds the scan's entry of a mask that is not empty
  // names an entry, so these give the lines task's assumptions
  always_comb begin
    if (rst_ni) begin
      helper_order : assert ((order_ok | ~valid) == '1);
      lookup_picks_one :
      assert (picks_one(
          lookup_sel, lookup_ready
      ) && ((lookup_sel & lookup_oldest) == lookup_oldest));
      lookup_np_picks_one :
      assert (picks_one(
          lookup_np_sel, lookup_np_ready
      ) && ((lookup_np_sel & lookup_np_oldest) == lookup_np_oldest));
      append_picks_one :
      assert (picks_one(
          append_sel, append_ready
      ) && ((append_sel & append_oldest) == append_oldest));
      first_np_picks_one : assert (picks_one(first_np_sel, lookup_np_ready));
    end
  end

endmodule
