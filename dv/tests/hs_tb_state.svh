// Replacement state faults, included in module tb

// A stored state row is {one parity bit per way, the row}, and a way's bits
// are numbered as in hs_repl_way_t: lastmiss, the reuse bits, the position.
// Number STATE_WAY_BITS names the way's parity bit.
localparam int unsigned STATE_WAY_BITS = $bits(hs_repl_way_t);
localparam int unsigned STATE_BIT_REUSE = 1;
localparam int unsigned STATE_BIT_POS = STATE_BIT_REUSE + NUM_POLICIES;
localparam int unsigned STATE_BIT_PARITY = STATE_WAY_BITS;

function automatic int unsigned state_position(int unsigned way, int unsigned bit_index);
  if (bit_index == STATE_BIT_PARITY) return NUM_WAYS * STATE_WAY_BITS + way;
  return way * STATE_WAY_BITS + bit_index;
endfunction

// Whether an operation on the set is between lookup and commit in its bank,
// or its state write, a cycle after commit, is still to land
function automatic bit state_set_busy(int unsigned set);
  bit busy = 0;
  int unsigned row = set >> 1;
  if (set % NUM_TAG_BANKS == 0) begin
    for (int s = 0; s < $bits(dut.u_tag_pipe.g_bank[0].u_bank.busy_valid); s++)
    busy |= dut.u_tag_pipe.g_bank[0].u_bank.busy_valid[s] &&
        dut.u_tag_pipe.g_bank[0].u_bank.busy_set[s] == hs_set_t'(set);
    busy |= dut.u_tag_pipe.g_bank[0].u_bank.state_we_q &&
        dut.u_tag_pipe.g_bank[0].u_bank.state_wrow_q == row;
  end else begin
    for (int s = 0; s < $bits(dut.u_tag_pipe.g_bank[0].u_bank.busy_valid); s++)
    busy |= dut.u_tag_pipe.g_bank[1].u_bank.busy_valid[s] &&
        dut.u_tag_pipe.g_bank[1].u_bank.busy_set[s] == hs_set_t'(set);
    busy |= dut.u_tag_pipe.g_bank[1].u_bank.state_we_q &&
        dut.u_tag_pipe.g_bank[1].u_bank.state_wrow_q == row;
  end
  return busy;
endfunction

// Flips the given bits of one way's stored state, all at one falling edge at
// which no operation on the set is in flight, and tells the model. A lookup
// after the edge sees every flip, and no commit in flight can overwrite them.
task automatic flip_state(int unsigned set, int unsigned way, int unsigned bits[$]);
  int unsigned row = set >> 1;
  do @(negedge clk); while (state_set_busy(set));
  foreach (bits[i]) begin
    int unsigned position = state_position(way, bits[i]);
    if (set % NUM_TAG_BANKS == 0)
      dut.u_tag_pipe.g_bank[0].u_bank.u_state.g_flops.mem_q[row][position] =
          ~dut.u_tag_pipe.g_bank[0].u_bank.u_state.g_flops.mem_q[row][position];
    else
      dut.u_tag_pipe.g_bank[1].u_bank.u_state.g_flops.mem_q[row][position] =
          ~dut.u_tag_pipe.g_bank[1].u_bank.u_state.g_flops.mem_q[row][position];
    model.inject_state_flip(set, way, bits[i]);
  end
endtask

// One directed flip: the way, one or two bits, and what the next access logs
typedef struct {
  string       what;
  int unsigned way;
  int unsigned first;
  int          second;      // -1 for a single flip
  bit          detected;
  int          logged_way;
} state_case_t;

function automatic state_case_t state_case(string what, int unsigned way, int unsigned first,
                                           int second, bit detected, int logged_way);
  state_case_t c;
  c.what       = what;
  c.way        = way;
  c.first      = first;
  c.second     = second;
  c.detected   = detected;
  c.logged_way = logged_way;
  return c;
endfunction

// Single flips of every field, each seen by the next access to its set: the
// row is repaired, logged and written back, and the model makes the same
// decision from the repaired row. Two flips in one way's position fool the
// parity but not the permutation check, and two flips in one way's reuse
// bits leave a valid row that is used as it is.
task automatic test_state_parity();
  int unsigned set = 180;
  hs_line_t lines[6];
  int unsigned count;
  int unsigned repairs;
  int unsigned bits[$];
  state_case_t cases[$];

  // Fill the set with read misses and hits, so positions, reuse and lastmiss
  // bits all vary
  for (int i = 0; i < 6; i++) lines[i] = line_at(make_addr(40 + i, set));
  for (int round = 0; round < 3; round++)
  for (int i = 0; i < 6; i++) begin
    void'(read_line(make_addr(40 + i, set), 12'hc0, make_user(16'he000 + 16'(i))));
    wait_idle();
  end

  cases.push_back(state_case("position bit", 3, STATE_BIT_POS + 1, -1, 1, 3));
  cases.push_back(state_case("reuse bit", 5, STATE_BIT_REUSE, -1, 1, 5));
  cases.push_back(state_case("lastmiss bit", 0, 0, -1, 1, 0));
  cases.push_back(state_case("parity bit", 9, STATE_BIT_PARITY, -1, 1, 9));
  cases.push_back(state_case("last reuse bit", 15, STATE_BIT_POS - 1, -1, 1, 15));
  cases.push_back(state_case("two position bits", 4, STATE_BIT_POS, STATE_BIT_POS + 2, 1, 0));
  cases.push_back(state_case("two reuse bits", 2, STATE_BIT_REUSE, STATE_BIT_POS - 1, 0, -1));
  cases.push_back(state_case("position and parity bits", 7, STATE_BIT_POS + 3, STATE_BIT_PARITY,
                             1, 0));

  foreach (cases[c]) begin
    hs_line_t line = lines[c % 6];
    err_count(count);
    repairs = model.state_repairs;
    bits.delete();
    bits.push_back(cases[c].first);
    if (cases[c].second >= 0) bits.push_back(cases[c].second);
    flip_state(set, cases[c].way, bits);
    void'(read_line(hs_addr_t'(line) << OFFSET_W, 12'hc1, make_user(16'he100)));
    wait_idle();
    cycles(10);
    check(model.state_repairs == repairs + int'(cases[c].detected), $sformatf(
          "%s: the model made %0d repairs, expected %0d", cases[c].what,
          model.state_repairs - repairs, cases[c].detected));
    if (cases[c].detected)
      check_error_log(cases[c].what, ERR_STATE, ERR_SRC_TAG, set, cases[c].logged_way, -1, line,
                      count, 1);
    else check_no_error(cases[c].what, count);

    // A miss, a write miss and a few hits after the repair, which the model
    // checks
    void'(read_line(make_addr(50 + c, set), 12'hc2, make_user(16'he200)));
    void'(write_line(make_addr(60 + c, set), 12'hc3, make_user(16'he300)));
    for (int i = 0; i < 3; i++)
      void'(read_line(hs_addr_t'(lines[(c + i) % 6]) << OFFSET_W, 12'hc4, make_user(16'he400)));
    wait_idle();
  end

  // A write, which never moves a line, also repairs and writes back the row
  err_count(count);
  repairs = model.state_repairs;
  bits.delete();
  bits.push_back(STATE_BIT_POS);
  flip_state(set, 1, bits);
  void'(write_bytes(hs_addr_t'(lines[0]) << OFFSET_W, 2, 12'hc5, make_user(16'he500)));
  wait_idle();
  cycles(10);
  check(model.state_repairs == repairs + 1, "a write repairs the row");
  check_error_log("write", ERR_STATE, ERR_SRC_TAG, set, 1, -1, lines[0], count, 1);
  err_count(count);
  for (int i = 0; i < 6; i++)
    void'(read_line(hs_addr_t'(lines[i]) << OFFSET_W, 12'hc6, make_user(16'he600)));
  wait_idle();
  check_no_error("reads after the write's repair", count);

  check(model.state_repairs == 8, $sformatf("%0d repairs, expected 8", model.state_repairs));
  check_counters();
  model.check_permutations();
endtask

// Random single and double flips of the state rows of the traffic's sets,
// each set touched once more at the end so that every pending repair is made
task automatic inject_state_faults(int unsigned sets[8], ref bit done);
  int unsigned injected = 0;
  int unsigned doubles = 0;
  while (!done) begin
    int unsigned set = sets[$urandom_range(7)];
    int unsigned way = $urandom_range(NUM_WAYS - 1);
    int unsigned first = $urandom_range(STATE_BIT_PARITY);
    int unsigned bits[$];
    cycles(40 + $urandom_range(120));
    if (done) break;
    bits.push_back(first);
    if ($urandom_range(3) == 0) begin
      bits.push_back((first + 1 + $urandom_range(STATE_BIT_PARITY - 1)) % (STATE_BIT_PARITY + 1));
      doubles++;
    end
    flip_state(set, way, bits);
    injected++;
  end
  $display("state faults: %0d injections, %0d of them double, %0d repairs", injected, doubles,
           model.state_repairs);
  check(injected > 10 && doubles > 0, "state faults were injected");
endtask

task automatic finish_state_faults(int unsigned sets[8]);
  bit [31:0] status;
  int unsigned count;
  foreach (sets[i]) void'(read_line(make_addr(41, sets[i]), 12'hc6, make_user(16'he600)));
  wait_idle();
  cycles(10);
  err_count(count);
  reg_read(REG_ERR_STATUS, status);
  check(model.state_repairs > 0, "some flips were detected");
  // Both tag banks reporting at once can drop an event, which the overflow
  // flag then shows
  check(count == model.state_repairs || (count < model.state_repairs &&
                                         (status & ERR_STATUS_OVERFLOW) != 0), $sformatf(
        "ERR_COUNT %0d for %0d repairs", count, model.state_repairs));
endtask

// Dispatch
task automatic run_state_test(string name, output bit found);
  found = 1;
  case (name)
    "state_parity": test_state_parity();
    default:        found = 0;
  endcase
endtask
