// Replays that wait in the replay register beside a busy prediction engine

// Waits of the replay register, seen from the tag pipeline. A replay waits
// while it is in the register and hold rule 4 does not hold it. We count the
// lookups of its own set that issue in its bank meanwhile, the cycles in
// which a predicted replay waits with the engine not ready, and the longest
// wait.
bit          replay_wait_on = 0;
int unsigned replay_wait_passes = 0;
int unsigned replay_wait_engine = 0;
int unsigned replay_wait_longest = 0;
int unsigned replay_wait_count = 0;
int unsigned replay_wait_now = 0;

always @(posedge clk) begin
  if (replay_wait_on && rst_n === 1'b1) begin
    automatic logic valid = dut.u_mshr_file.u_replay.replay_valid_q;
    automatic hs_req_t replay = dut.u_mshr_file.u_replay.replay_q;
    automatic logic held = dut.u_tag_pipe.replay_hold;
    automatic logic leaves = dut.u_mshr_file.u_replay.fire_o || dut.u_mshr_file.u_replay.wait_o;
    automatic logic waiting = valid === 1'b1 && held !== 1'b1;
    automatic logic bank_issue;
    automatic logic bank_replay;
    automatic logic bank_pred;
    automatic hs_line_t issued;

    if (replay.line[0] == 1'b0) begin
      bank_issue  = dut.u_tag_pipe.g_bank[0].u_bank.u_select.issue_o;
      bank_replay = dut.u_tag_pipe.g_bank[0].u_bank.u_select.replay_issue_o;
      bank_pred   = dut.u_tag_pipe.g_bank[0].u_bank.u_select.replay_pred;
      issued      = dut.u_tag_pipe.g_bank[0].u_bank.u_select.issue_req_o.line;
    end else begin
      bank_issue  = dut.u_tag_pipe.g_bank[1].u_bank.u_select.issue_o;
      bank_replay = dut.u_tag_pipe.g_bank[1].u_bank.u_select.replay_issue_o;
      bank_pred   = dut.u_tag_pipe.g_bank[1].u_bank.u_select.replay_pred;
      issued      = dut.u_tag_pipe.g_bank[1].u_bank.u_select.issue_req_o.line;
    end

    if (waiting && bank_issue === 1'b1 && bank_replay !== 1'b1 &&
        issued[SET_W-1:0] == replay.line[SET_W-1:0]) begin
      replay_wait_passes++;
      $display("replay_wait: cycle %0d, a lookup of set %0d issued while MSHR %0d's replay waited",
               cycle, replay.line[SET_W-1:0], replay.mshr);
    end
    if (waiting && bank_pred === 1'b1 && dut.pred_ready !== 1'b1) replay_wait_engine++;

    if (waiting) replay_wait_now++;
    if (valid === 1'b1 && leaves === 1'b1) begin
      if (replay_wait_now > replay_wait_longest) replay_wait_longest = replay_wait_now;
      replay_wait_count++;
      replay_wait_now = 0;
    end else if (valid !== 1'b1) begin
      replay_wait_now = 0;
    end
  end
end

// Engine busy and the replay's set held. Bank 0's set S holds 16 lines, and
// in each round four reads of new lines of S miss, each followed by a half
// read that merges onto its MSHR, so after each fill the merged read replays
// into S as a predicted replay. While the fill is out, bank 1 reads the sampled sets of
// all four policies back to back (every sampled set is odd at reset), so the
// training delay keeps the engine at its limit, and a stream of full-line
// writes to other lines of S keeps S held. No lookup of S may issue while
// the replay waits, and the engine's waits must have been reached.
localparam int unsigned REPLAY_WAIT_ROUNDS = 16;
localparam int unsigned REPLAY_WAIT_MISSES = 4;
localparam int unsigned REPLAY_WAIT_SET = 20;
localparam int unsigned REPLAY_WAIT_STREAM = 400;

task automatic test_replay_wait_engine();
  hs_addr_t trained[$];
  int unsigned write_next = 0;
  int unsigned read_next = 0;

  // Lines of the sampled sets, read in first so the stream hits
  for (int p = 0; p < NUM_POLICIES; p++)
  for (int j = 0; j < 4; j++)
  for (int t = 0; t < 2; t++)
  trained.push_back(make_addr(900 + t, int'(model.cfg.policy[p].sample_offset) +
                              j * SAMPLER_STRIDE));
  foreach (trained[i]) void'(read_line(trained[i], sid_t'(12'h400 + i % 16), make_user(16'h4000 + i)));
  for (int w = 0; w < NUM_WAYS; w++)
    void'(write_line(make_addr(300 + w, REPLAY_WAIT_SET), sid_t'(12'h500 + w), make_user(16'h5000)));
  wait_idle();

  u_mem.read_latency = 60;
  replay_wait_on = 1;
  for (int round = 0; round < REPLAY_WAIT_ROUNDS; round++) begin
    bit stop = 0;
    hs_txn reads[$];
    hs_txn writes[$];

    fork
      begin : read_stream
        while (!stop) begin
          drop_answered(reads);
          if (pending(reads) < 12) begin
            reads.push_back(read_line(trained[read_next % trained.size()],
                                      sid_t'(12'h600 + read_next % 64),
                                      make_user(16'h6000 + read_next % 7)));
            read_next++;
          end
          @(posedge clk);
        end
      end
      begin : write_stream
        cycles(round % 5);
        while (!stop) begin
          drop_answered(writes);
          if (pending(writes) < 16) begin
            writes.push_back(write_line(make_addr(300 + write_next % NUM_WAYS, REPLAY_WAIT_SET),
                                        sid_t'(12'h680 + write_next % 32), make_user(16'h6800)));
            write_next++;
          end
          @(posedge clk);
        end
      end
      begin : miss
        cycles(20 + round);
        for (int i = 0; i < REPLAY_WAIT_MISSES; i++) begin
          hs_addr_t a = make_addr(700 + REPLAY_WAIT_MISSES * round + i, REPLAY_WAIT_SET);
          void'(read_line(a, sid_t'(12'h700 + i), make_user(16'h7000 + round)));
          cycles(2);
          void'(read_half(a + 32, sid_t'(12'h710 + i), make_user(16'h7100 + round)));
          cycles(3);
        end
        cycles(REPLAY_WAIT_STREAM);
        stop = 1;
      end
    join
    wait_idle();
  end
  replay_wait_on = 0;

  $display("replay_wait_engine: %0d replays left the register, the longest waited %0d cycles",
           replay_wait_count, replay_wait_longest);
  $display("replay_wait_engine: %0d cycles of a predicted replay waiting for the engine, %0d lookups of a waiting replay's set",
           replay_wait_engine, replay_wait_passes);
  check(replay_wait_engine > 0, "a predicted replay waited for the prediction engine");
  check(replay_wait_passes == 0, $sformatf(
        "%0d lookups of a waiting replay's set issued ahead of it", replay_wait_passes));
  check(32'(replay_wait_longest) <= u_bound.budget_replay_wait, $sformatf(
        "longest wait in the replay register %0d cycles, against %0d", replay_wait_longest,
        u_bound.budget_replay_wait));
  check_counters();
endtask

// Dispatch
task automatic run_replay_wait_test(string name, output bit found);
  found = 1;
  case (name)
    "replay_wait_engine": test_replay_wait_engine();
    default:              found = 0;
  endcase
endtask
