// Proof harness for hs_repl_guard, hs_repl_decide and hs_repl_update: any stored row is used as a
// permutation and stays one

module hs_fv_repl
  import hs_pkg::*;
  import hs_fv_pkg::*;
  import hs_tag_pkg::*;
(
    input logic                            clk_i,
    input hs_cfg_t                         cfg_i,
    input hs_repl_row_t                    stored_i,
    input hs_way_mask_t                    parity_i,
    input hs_way_mask_t                    valid_i,
    input hs_way_mask_t                    cand_i,
    input logic                            hit_i,
    input hs_way_t                         hit_way_i,
    input logic                            predicted_i,
    input hs_policy_t                      policy_i,
    input hs_yout_t     [NUM_POLICIES-1:0] yout_i,
    input logic                            write_i
);

  // Check: any stored value, faults included
  hs_repl_row_t row_i;
  logic         state_error;
  hs_way_t      state_error_way;

  hs_repl_guard u_guard (
      .row_i      (stored_i),
      .parity_i   (parity_i),
      .row_o      (row_i),
      .error_o    (state_error),
      .error_way_o(state_error_way)
  );

  // Decide
  logic                       bypass;
  logic                       victim_valid;
  hs_way_t                    victim_way;
  hs_pos_t                    new_pos;
  logic                       update;
  hs_way_t                    access_way;
  hs_pos_t                    access_pos;
  logic    [NUM_POLICIES-1:0] reuse;
  logic                       lastmiss;

  hs_repl_decide u_decide (
      .cfg_i         (cfg_i),
      .row_i         (row_i),
      .valid_i       (valid_i),
      .cand_i        (cand_i),
      .hit_i         (hit_i),
      .hit_way_i     (hit_way_i),
      .predicted_i   (predicted_i),
      .policy_i      (policy_i),
      .yout_i        (yout_i),
      .hit_yout_i    (yout_i),
      .miss_yout_i   (yout_i),
      .bypass_o      (bypass),
      .victim_valid_o(victim_valid),
      .victim_way_o  (victim_way),
      .new_pos_o     (new_pos),
      .update_o      (update),
      .access_way_o  (access_way),
      .access_pos_o  (access_pos),
      .reuse_o       (reuse),
      .lastmiss_o    (lastmiss)
  );

  // Decide on the stored row as it is, as if the check were missing: a row
  // that is not a permutation can still only ever name a candidate victim
  logic    raw_victim_valid;
  hs_way_t raw_victim_way;

  hs_repl_decide u_decide_raw (
      .cfg_i         (cfg_i),
      .row_i         (stored_i),
      .valid_i       (valid_i),
      .cand_i        (cand_i),
      .hit_i         (hit_i),
      .hit_way_i     (hit_way_i),
      .predicted_i   (predicted_i),
      .policy_i      (policy_i),
      .yout_i        (yout_i),
      .hit_yout_i    (yout_i),
      .miss_yout_i   (yout_i),
      .bypass_o      (),
      .victim_valid_o(raw_victim_valid),
      .victim_way_o  (raw_victim_way),
      .new_pos_o     (),
      .update_o      (),
      .access_way_o  (),
      .access_pos_o  (),
      .reuse_o       (),
      .lastmiss_o    ()
  );

  // Commit. The tag bank writes the row for only some of the decisions that
  // ask for a move (never for a bypass, a write replay or a tag error), so
  // the write enable is a free subset of the decision's own flag.
  logic         state_write;
  hs_repl_row_t row;

  assign state_write = update && write_i;

  hs_repl_update u_update (
      .row_i     (row_i),
      .update_i  (state_write),
      .way_i     (access_way),
      .from_i    (access_pos),
      .to_i      (new_pos),
      .reuse_i   (reuse),
      .lastmiss_i(lastmiss),
      .row_o     (row)
  );


  // The tag pipeline names a policy that is built
  always_comb begin
    assume (32'(policy_i) < NUM_POLICIES);
  end

  logic         stored_good;
  hs_way_mask_t parity_bad;

  assign parity_bad  = repl_parity(stored_i) ^ parity_i;
  assign stored_good = is_permutation(stored_i) && (parity_bad == '0);

  logic    changed;
  hs_way_t expected_way;

  assign expected_way = hit_i ? hit_way_i : victim_way;
  assign changed      = row != row_i;

  checked_permutation :
  assert property (@(posedge clk_i) is_permutation(row_i));
  good_row_kept :
  assert property (@(posedge clk_i) stored_good == !state_error);
  good_row_used :
  assert property (@(posedge clk_i) !stored_good || (row_i == stored_i));
  bad_row_reset :
  assert property (@(posedge clk_i) stored_good || (row_i == repl_reset_row()));
  error_way_fails :
  assert property (@(posedge clk_i) (parity_bad == '0) || parity_bad[state_error_way]);
  row_permutation :
  assert property (@(posedge clk_i) is_permutation(row));
  raw_victim_is_candidate :
  assert property (@(posedge clk_i) !raw_victim_valid || (cand_i[raw_victim_way] && !hit_i));
  victim_is_candidate :
  assert property (@(posedge clk_i) !victim_valid || cand_i[victim_way]);
  victim_only_on_miss :
  assert property (@(posedge clk_i) !victim_valid || !hit_i);
  move_when_accessed :
  assert property (@(posedge clk_i) update == (victim_valid || (hit_i && predicted_i)));
  move_names_accessed_way :
  assert property (@(posedge clk_i) !update
                   || ((access_way == expected_way) && (access_pos == row_i[expected_way].pos)));
  new_pos_written :
  assert property (@(posedge clk_i) !state_write || (row[access_way].pos == new_pos));
  row_kept_otherwise :
  assert property (@(posedge clk_i) state_write || !changed);

  move_reached :
  cover property (@(posedge clk_i) state_write && hit_i && (new_pos != row_i[hit_way_i].pos));
  victim_reached :
  cover property (@(posedge clk_i) state_write && victim_valid && (new_pos == hs_pos_t'(POS_MAX)));
  repair_reached :
  cover property (@(posedge clk_i) state_error && (parity_bad == '0));
  demote_reached :
  cover property (@(posedge clk_i) state_write && (new_pos > access_pos) && (access_pos != '0));

endmodule
