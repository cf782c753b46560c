// Replay hazards and the one-prediction-per-cycle rule across the two banks
//
// The MSHR file keeps the WBB and OWT entries that hold the replay's line.
// The hold takes them as they are, so a write that left its table in the
// cycle before still holds the replay for this cycle, and the WBB's and the
// OWT's valid bits stay off the issue path. The pin needs no valid bit
// either, because a newest flag falls with its entry's valid bit and the
// kept entries drop a freed one before its index is reused. The waiting
// report masks the kept entries with the valid bits, so it is exact.
//
// Each bank offers its best candidate and its best unpredicted one. The bank
// with priority issues its best, and when that is predicted the other bank
// may issue only an unpredicted one. A bank offering a predicted replay gets
// priority, then a bank that was passed over in the cycle before, then a bank
// whose lookup slot is likely to close in the next cycle. Otherwise priority
// alternates every cycle.

module hs_tag_issue
  import hs_pkg::*;
  import hs_tag_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic        [NUM_WBB-1:0] replay_wbb_i,
    input  logic        [NUM_OWT-1:0] replay_owt_i,
    input  logic        [NUM_WBB-1:0] wbb_valid_i,
    input  logic        [NUM_WBB-1:0] wbb_around_i,
    input  logic        [NUM_WBB-1:0] wbb_newest_i,
    input  logic        [NUM_OWT-1:0] owt_valid_i,
    output logic                      replay_hold_o,
    output logic                      replay_wait_o,
    output logic                      replay_pin_valid_o,
    output hs_wbb_idx_t               replay_pin_o,

    input  logic [NUM_TAG_BANKS-1:0] any_valid_i,
    input  logic [NUM_TAG_BANKS-1:0] any_pred_i,
    input  logic [NUM_TAG_BANKS-1:0] any_replay_i,
    input  logic [NUM_TAG_BANKS-1:0] np_valid_i,
    input  logic [NUM_TAG_BANKS-1:0] lookup_closing_i,
    output logic [NUM_TAG_BANKS-1:0] grant_any_o,
    output logic [NUM_TAG_BANKS-1:0] grant_np_o
);

  `include "hs_assert.svh"

  // Replay hazards
  logic [NUM_WBB-1:0] replay_pin_vec;

  always_comb begin
    replay_pin_vec = replay_wbb_i & ~wbb_around_i & wbb_newest_i;
    replay_pin_o   = '0;
    for (int e = 0; e < NUM_WBB; e++) begin
      if (replay_pin_vec[e]) begin
        replay_pin_o |= hs_wbb_idx_t'(e);
      end
    end
  end

  assign replay_hold_o      = ((replay_wbb_i & wbb_around_i) != '0) || (replay_owt_i != '0);
  assign replay_pin_valid_o = replay_pin_vec != '0;

  // The waiting report masks the kept entries with the valid bits, so a
  // replay whose write left its table in the cycle before is neither issued
  // nor reported and issues in the next cycle. The report only reaches the
  // replay port's registers, so the valid bits stay off the issue path.
  logic [NUM_WBB-1:0] replay_wbb;
  logic [NUM_OWT-1:0] replay_owt;

  assign replay_wbb    = replay_wbb_i & wbb_valid_i;
  assign replay_owt    = replay_owt_i & owt_valid_i;
  assign replay_wait_o = ((replay_wbb & wbb_around_i) != '0) || (replay_owt != '0);

  // Prediction slot. A bank whose lookup slot is likely to close in the next
  // cycle goes first, so that the other bank can use the closed cycle. The
  // turn comes from registers alone and stays off the late path.
  logic                     prio_q;
  logic [NUM_TAG_BANKS-1:0] passed_q;
  logic                     turn;
  logic                     first;
  logic                     second;

  always_comb begin
    if (passed_q != '0) begin
      turn = passed_q[1];
    end else if (lookup_closing_i[0] != lookup_closing_i[1]) begin
      turn = lookup_closing_i[1];
    end else begin
      turn = prio_q;
    end
  end

  always_comb begin
    if (any_replay_i[1] && any_pred_i[1]) begin
      first = 1'b1;
    end else if (any_replay_i[0] && any_pred_i[0]) begin
      first = 1'b0;
    end else begin
      first = turn;
    end
  end

  assign second = !first;

  always_comb begin
    grant_any_o        = '0;
    grant_np_o         = '0;
    grant_any_o[first] = any_valid_i[first];
    if (any_valid_i[first] && any_pred_i[first]) begin
      grant_np_o[second] = np_valid_i[second];
    end else begin
      grant_any_o[second] = any_valid_i[second];
    end
  end

  // Banks that offered a predicted candidate and were not granted
  logic [NUM_TAG_BANKS-1:0] passed;

  assign passed = any_valid_i & any_pred_i & ~grant_any_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prio_q <= 1'b0;
    end else begin
      prio_q <= !prio_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q <= '0;
    end else begin
      passed_q <= passed;
    end
  end

  `HS_ASSERT(one_pin, $onehot0(replay_pin_vec))
  `HS_ASSERT(one_passed, $onehot0(passed))

  // At most one predicted operation issues in a cycle
  `HS_ASSERT(one_prediction, !(grant_any_o[0] && any_pred_i[0] && grant_any_o[1] && any_pred_i[1]))

`ifndef HS_NO_ASSERT
  // The hold covers the one of the tables' present state, and the pin is
  // the one of the live entries
  `HS_ASSERT(one_owt, $onehot0(replay_owt))
  `HS_ASSERT(replay_hold_covers, replay_wait_o |-> replay_hold_o)
  `HS_ASSERT(replay_pin_live, replay_pin_vec == (replay_wbb & ~wbb_around_i & wbb_newest_i))

  // A bank that offers a predicted candidate in two cycles running, with no
  // predicted replay in the other bank, is granted in one of them
  logic [NUM_TAG_BANKS-1:0] pred_offer;

  always_comb begin
    for (int b = 0; b < NUM_TAG_BANKS; b++) begin
      pred_offer[b] = any_valid_i[b] && any_pred_i[b] &&
          !(any_replay_i[NUM_TAG_BANKS-1-b] && any_pred_i[NUM_TAG_BANKS-1-b]);
    end
  end

  for (genvar b = 0; b < NUM_TAG_BANKS; b++) begin : g_fair
    `HS_ASSERT(pred_slot_fair,
               (pred_offer[b] && $past(pred_offer[b] && !grant_any_o[b])) |-> grant_any_o[b])
  end
`endif

endmodule
