// Prediction slot priority between the two tag banks, included in module tb

// Every cycle in which both banks offer a predicted candidate is a contest,
// and the slot must go to the bank that the first applicable priority rule
// names. An operation in check in cycle t commits in t + 2, so each contest
// is judged two cycles late, once the commits have shown which bank held a
// new read, write or atomic in check. The turn after reset is free, so the
// first contest that the turn decides gives its parity.
typedef enum int unsigned {
  SLOT_REPLAY,
  SLOT_PASSED,
  SLOT_CLOSING,
  SLOT_TURN
} slot_rule_e;

typedef struct {
  longint cycle;
  int     replay_bank;
  int     passed_bank;
  int     winner;
} slot_contest_t;

bit            slot_on = 0;
slot_contest_t slot_pending[$];
bit      [1:0] slot_offer_q = '0;
bit      [1:0] slot_granted_q = '0;
bit            slot_turn_known = 0;
bit            slot_turn_parity;
int unsigned   slot_decided[4];
int unsigned   slot_wrong = 0;

function automatic bit slot_new_access(hs_commit_t rec);
  return (rec.op == OP_READ || rec.op == OP_WRITE || rec.op == OP_ATOMIC) && !rec.replay;
endfunction

always @(posedge clk) begin
  if (rst_n !== 1'b1) begin
    slot_pending.delete();
    slot_offer_q    <= '0;
    slot_granted_q  <= '0;
    slot_turn_known = 0;
  end else begin
    automatic bit [1:0] offer;
    automatic bit [1:0] granted;
    automatic bit [1:0] closing;

    for (int b = 0; b < NUM_TAG_BANKS; b++) begin
      offer[b]   = dut.u_tag_pipe.any_valid[b] === 1'b1 && dut.u_tag_pipe.any_pred[b] === 1'b1;
      granted[b] = dut.u_tag_pipe.grant_any[b] === 1'b1;
      closing[b] = dut.commit_valid[b] === 1'b1 && slot_new_access(dut.commit_rec[b]);
    end

    // New contest
    if (slot_on && offer == 2'b11) begin
      automatic slot_contest_t contest;
      contest.cycle       = cycle;
      contest.replay_bank = -1;
      contest.passed_bank = -1;
      contest.winner      = -1;
      for (int b = 0; b < NUM_TAG_BANKS; b++) begin
        if (dut.u_tag_pipe.any_replay[b] === 1'b1) contest.replay_bank = b;
        if (slot_offer_q[b] && !slot_granted_q[b]) contest.passed_bank = b;
        if (granted[b]) contest.winner = b;
      end
      if (granted == 2'b11) begin
        slot_wrong++;
        $error("slot: cycle %0d, both banks granted with both offering a prediction", cycle);
      end
      slot_pending.push_back(contest);
    end

    // Contest of two cycles ago, with its check stages now committed
    if (slot_pending.size() > 0 && slot_pending[0].cycle + 2 == cycle) begin
      automatic slot_contest_t contest = slot_pending.pop_front();
      automatic slot_rule_e rule;
      automatic int expected;
      if (contest.replay_bank >= 0) begin
        rule     = SLOT_REPLAY;
        expected = contest.replay_bank;
      end else if (contest.passed_bank >= 0) begin
        rule     = SLOT_PASSED;
        expected = contest.passed_bank;
      end else if (closing[0] != closing[1]) begin
        rule     = SLOT_CLOSING;
        expected = closing[1] ? 1 : 0;
      end else begin
        rule = SLOT_TURN;
        if (!slot_turn_known && contest.winner >= 0) begin
          slot_turn_known  = 1;
          slot_turn_parity = 1'(contest.winner) ^ 1'(contest.cycle);
        end
        expected = int'(slot_turn_parity ^ 1'(contest.cycle));
      end
      slot_decided[rule]++;
      if (contest.winner != expected) begin
        slot_wrong++;
        $error("slot: cycle %0d, %s contest went to bank %0d, expected bank %0d", contest.cycle,
               rule.name(), contest.winner, expected);
      end
    end

    slot_offer_q   <= offer;
    slot_granted_q <= granted;
  end
end

// Lines of the random phase: a few sets of each bank, with enough tags that
// some accesses miss
function automatic hs_addr_t slot_random_addr();
  int unsigned set = 2 * $urandom_range(11) + $urandom_range(1);
  int unsigned tag = ($urandom_range(99) < 70) ? $urandom_range(5) : $urandom_range(6, 60);
  return make_addr(100 + tag, 40 + set);
endfunction

localparam int unsigned SLOT_STREAM_LINES = 800;
localparam int unsigned SLOT_RANDOM_COUNT = 3000;

// 32-byte streaming misses over both banks, where the first halves close
// their bank's lookup slot, then random reads, half reads and writes over
// both banks with backpressure. Every contest is judged, and each of the
// four rules must have decided some of them.
task automatic test_slot_priority();
  slot_on = 1;

  u_mem.read_latency = 99;
  u_mem.jitter = 0;
  u_mem.reorder = 0;
  set_backpressure(0);
  for (int i = 0; i < SLOT_STREAM_LINES; i++) begin
    hs_addr_t addr = make_addr(64 + i / NUM_SETS, i % NUM_SETS);
    sid_t id = sid_t'(i % 1024);
    void'(read_half(addr, id, make_user(16'h5000)));
    void'(read_half(addr + 32, sid_t'(id + 1024), make_user(16'h5000)));
  end
  wait_idle();
  $display("slot: stream, %0d replay, %0d passed, %0d closing and %0d turn contests",
           slot_decided[SLOT_REPLAY], slot_decided[SLOT_PASSED], slot_decided[SLOT_CLOSING],
           slot_decided[SLOT_TURN]);

  u_mem.read_latency = 20;
  u_mem.jitter = 20;
  u_mem.reorder = 1;
  set_backpressure(10);
  for (int i = 0; i < SLOT_RANDOM_COUNT; i++) begin
    hs_addr_t addr = slot_random_addr();
    sid_t id = sid_t'($urandom_range(63));
    bit [S_USER_W-1:0] user = make_user(16'h5100 + $urandom_range(7));
    int unsigned kind = $urandom_range(99);
    if (kind < 35) void'(read_line(addr, id, user));
    else if (kind < 60) void'(read_half(addr + hs_addr_t'(32 * $urandom_range(1)), id, user));
    else if (kind < 80) void'(write_line(addr, id, user));
    else void'(random_burst($urandom_range(1), addr, id, user));
    wait_transfers(48);
  end
  wait_idle();
  slot_on = 0;

  $display("slot: in all, %0d replay, %0d passed, %0d closing and %0d turn contests, %0d wrong",
           slot_decided[SLOT_REPLAY], slot_decided[SLOT_PASSED], slot_decided[SLOT_CLOSING],
           slot_decided[SLOT_TURN], slot_wrong);
  check(slot_wrong == 0, $sformatf("%0d prediction slot contests went to the wrong bank",
                                   slot_wrong));
  check(slot_pending.size() == 0, "every contest judged");
  for (int r = SLOT_REPLAY; r <= SLOT_TURN; r++) begin
    slot_rule_e rule = slot_rule_e'(r);
    check(slot_decided[rule] > 0, $sformatf("a contest decided by %s", rule.name()));
  end
  check_counters();
endtask

// Dispatch
task automatic run_slot_test(string name, output bit found);
  found = 1;
  case (name)
    "slot_priority": test_slot_priority();
    default:         found = 0;
  endcase
endtask
