// Atomic tests, included in module tb

// Atomic tests use fresh lines in even sets. No policy samples an even set at
// the reset offsets, so nothing trains and every prediction stays at zero.
longint unsigned atomic_next_tag = 3000;

function automatic hs_addr_t atomic_fresh(int unsigned set);
  atomic_next_tag++;
  return make_addr(atomic_next_tag, set);
endfunction

function automatic int unsigned atomic_set(int unsigned k);
  return (2 * (k + 37)) % NUM_SETS;
endfunction

// Partitions of the atomic tests: one uncached, one with way 1 only
localparam int unsigned PART_UNCACHED = 3;
localparam int unsigned PART_ONE_WAY = 6;
localparam int unsigned REFUSED_FORMS = 13;

typedef enum int {
  AT_HIT,
  AT_MISS,
  AT_BYPASS,
  AT_UNCACHED,
  AT_EXCLUDED
} atomic_place_e;

function automatic string place_name(atomic_place_e place);
  case (place)
    AT_HIT:      return "hit";
    AT_MISS:     return "allocating miss";
    AT_BYPASS:   return "bypass";
    AT_UNCACHED: return "uncached partition";
    default:     return "every way excluded";
  endcase
endfunction

function automatic hs_outcome_e place_outcome(atomic_place_e place);
  case (place)
    AT_HIT:    return OUT_HIT;
    AT_MISS:   return OUT_MISS;
    AT_BYPASS: return OUT_BYPASS;
    default:   return OUT_NOALLOC;
  endcase
endfunction

// Every AWATOP code of a legal atomic other than AtomicCompare
function automatic void store_load_swap_codes(ref bit [5:0] codes[$]);
  codes.delete();
  for (int kind = 1; kind <= 2; kind++)
  for (int big = 0; big <= 1; big++)
  for (int op = 0; op < 8; op++) codes.push_back(atop_code(2'(kind), 1'(big), 3'(op)));
  codes.push_back(ATOP_SWAP);
endfunction

// Original value and operand pairs at the signed and unsigned limits of n
// bytes, and one random pair
function automatic void limit_pairs(int n, ref bit [63:0] originals[$], ref bit [63:0] operands[$]);
  bit [63:0] mask = (n >= 8) ? '1 : (64'd1 << (8 * n)) - 1;
  bit [63:0] smax = mask >> 1;
  bit [63:0] smin = smax + 1;
  bit [63:0] pairs[$];
  originals.delete();
  operands.delete();
  pairs = '{0, 0, mask, 1, smax, 1, smin, smax, smin, mask, 1, smin, mask, mask, smax, smin, 0, mask};
  for (int i = 0; i < pairs.size(); i += 2) begin
    originals.push_back(pairs[i]);
    operands.push_back(pairs[i+1]);
  end
  originals.push_back({$urandom(), $urandom()} & mask);
  operands.push_back({$urandom(), $urandom()} & mask);
endfunction

function automatic atomic_bytes_t random_bytes();
  atomic_bytes_t bytes;
  for (int i = 0; i < BEAT_BYTES / 4; i++) bytes[i*32+:32] = $urandom();
  return bytes;
endfunction

// Places bytes at an address of a line that no request has touched yet
function automatic void preset_bytes(hs_addr_t addr, atomic_bytes_t bytes, int n);
  hs_line_t line = line_of_addr(addr);
  line_data_t data = mem.read(line);
  int base = addr % LINE_BYTES;
  for (int i = 0; i < n; i++) data[(base+i)*8+:8] = bytes[i*8+:8];
  mem.lines[line] = data;
endfunction

// The current architectural bytes at an address
function automatic atomic_bytes_t image_bytes(hs_addr_t addr, int n);
  line_data_t data = sb.get_image(line_of_addr(addr));
  atomic_bytes_t bytes = '0;
  int base = addr % LINE_BYTES;
  for (int i = 0; i < n && base + i < LINE_BYTES; i++) bytes[i*8+:8] = data[(base+i)*8+:8];
  return bytes;
endfunction

// Register setup of each placement
task automatic atomic_place_setup(atomic_place_e place);
  for (int p = 0; p < NUM_POLICIES; p++)
    reg_write(reg_pol(p, POL_T_BYPASS), (place == AT_BYPASS) ? 32'hffff_ffff : 32'd96);
  reg_write(reg_part(PART_UNCACHED), 32'h0);
  reg_write(reg_part(PART_ONE_WAY), 32'h0000_0002);
  u_mem.read_latency = (place == AT_EXCLUDED) ? 200 : 20;
endtask

// Every atomic of a batch without a way holds a write-around WBB entry until
// its fill, and the pending blocker fills must outlast the whole batch
function automatic int batch_size(int place);
  return (place == AT_EXCLUDED) ? 8 : 16;
endfunction

function automatic int unsigned place_part(atomic_place_e place);
  case (place)
    AT_UNCACHED: return PART_UNCACHED;
    AT_EXCLUDED: return PART_ONE_WAY;
    default:     return 0;
  endcase
endfunction

// One atomic of a batch
typedef struct {
  atomic_place_e place;
  int unsigned   set;
  hs_addr_t      addr;
  int            size;
  bit [5:0]      atop;
  atomic_bytes_t value;
  atomic_bytes_t compare;
  sid_t          id;
} atomic_case_t;

function automatic bit [S_USER_W-1:0] case_user(atomic_case_t c);
  return make_user(16'h7a00 + 16'(c.id % 8), place_part(c.place));
endfunction

// The first commit of an atomic after start, not its replay
function automatic int atomic_commit(int start, hs_line_t line);
  return find_commit(start, OP_ATOMIC, line);
endfunction

// Checks that every atomic of a batch committed with the placement's
// outcome, and that an allocating miss was replayed as a hit
function automatic int unsigned check_outcomes(int start, hs_txn batch[$], atomic_place_e place);
  int unsigned wrong = 0;
  foreach (batch[i]) begin
    int c = atomic_commit(start, batch[i].line);
    if (c < 0 || commit_log[c].outcome != place_outcome(place)) begin
      wrong++;
      if (wrong <= 4)
        $error("check: %s on a %s committed as %s", batch[i].describe(), place_name(place),
               (c < 0) ? "nothing" : commit_log[c].outcome.name());
      continue;
    end
    if (place == AT_MISS) begin
      int replay = -1;
      for (int k = c + 1; k < commit_log.size() && replay < 0; k++)
      if (commit_log[k].op == OP_ATOMIC && commit_log[k].replay && commit_log[k].line == batch[i].line)
        replay = k;
      if (replay < 0 || commit_log[replay].outcome != OUT_HIT) begin
        wrong++;
        if (wrong <= 4) $error("check: %s missed and was not replayed as a hit", batch[i].describe());
      end
    end
  end
  checks_failed += wrong;
  return wrong;
endfunction

// Reads every line of a batch back, so the scoreboard compares the result
// with the cached copy or with memory
task automatic read_back(hs_txn batch[$]);
  foreach (batch[i]) void'(read_line(batch[i].addr, sid_t'(12'h200 + i), batch[i].user));
  wait_idle();
endtask

// A batch of atomics on fresh lines of different sets. The accesses that
// give each its placement go first and commit before it: a read that caches
// the line for a hit, and a read of another line of the set that holds the
// partition's only way pending for an atomic with every way excluded.
task automatic run_atomic_batch(ref atomic_case_t cases[$], ref int unsigned done);
  hs_txn blockers[$];
  hs_txn batch[$];
  int start = commit_log.size();
  if (cases.size() == 0) return;
  foreach (cases[i]) begin
    if (cases[i].place == AT_HIT)
      void'(read_line(cases[i].addr, sid_t'(cases[i].id + 12'h100), case_user(cases[i])));
    if (cases[i].place == AT_EXCLUDED)
      blockers.push_back(read_line(atomic_fresh(cases[i].set), sid_t'(cases[i].id + 12'h100),
                                   make_user(16'h7b00, PART_ONE_WAY)));
  end
  if (cases[0].place == AT_HIT) wait_idle();
  foreach (blockers[i]) while (find_commit(start, OP_READ, blockers[i].line) < 0) @(posedge clk);
  foreach (cases[i])
  batch.push_back(u_req.atomic(cases[i].id, cases[i].addr, cases[i].size, cases[i].atop,
                               case_user(cases[i]), cases[i].value, cases[i].compare));
  wait_idle();
  void'(check_outcomes(start, batch, cases[0].place));
  read_back(batch);
  done += batch.size();
  cases.delete();
endtask

// Every AtomicStore, AtomicLoad and AtomicSwap at every size, both byte
// orders, with operands at the signed and unsigned limits, in one placement
task automatic test_atomic_ops(atomic_place_e place);
  bit [5:0] codes[$];
  atomic_case_t cases[$];
  int unsigned done = 0;
  int unsigned slot = 0;
  store_load_swap_codes(codes);
  max_cycles = 2000000;
  atomic_place_setup(place);
  foreach (codes[c]) begin
    for (int size = 0; size <= 3; size++) begin
      bit [63:0] originals[$];
      bit [63:0] operands[$];
      int n = 1 << size;
      limit_pairs(n, originals, operands);
      // The hit runs every pair; the other placements a rotating three
      for (int k = 0; k < originals.size(); k++) begin
        atomic_case_t one;
        if (place != AT_HIT && (k + c + size) % 3 != 0) continue;
        one.place   = place;
        one.set     = atomic_set(slot);
        one.addr    = atomic_fresh(one.set) + hs_addr_t'($urandom_range(LINE_BYTES / n - 1) * n);
        one.size    = size;
        one.atop    = codes[c];
        one.value   = value_to_bytes(operands[k], n, codes[c][3]);
        one.compare = '0;
        one.id      = sid_t'(slot % 16);
        preset_bytes(one.addr, value_to_bytes(originals[k], n, codes[c][3]), n);
        cases.push_back(one);
        slot++;
        if (cases.size() == batch_size(place)) run_atomic_batch(cases, done);
      end
    end
  end
  run_atomic_batch(cases, done);
  $display("atomic_ops on a %s: %0d atomics, %0d original values checked", place_name(place), done,
           sb.atomic_values_checked);
  check(done >= codes.size() * 4, "every code at every size ran");
  check_counters();
  model.check_permutations();
endtask

// AtomicCompare at every outbound size, with the compare value in the low
// and in the high half, matching and not, in every placement
task automatic test_atomic_compare();
  int unsigned slot = 0;
  int unsigned done = 0;
  int unsigned matched = 0;
  max_cycles = 2000000;
  for (int place = AT_HIT; place <= AT_EXCLUDED; place++) begin
    atomic_case_t cases[$];
    atomic_place_setup(atomic_place_e'(place));
    for (int round = 0; round < 2; round++)
    for (int size = 1; size <= 5; size++)
    for (int upper = 0; upper <= 1; upper++)
    for (int match = 0; match <= 1; match++) begin
      int outbound = 1 << size;
      int n = outbound / 2;
      atomic_case_t one;
      atomic_bytes_t original = random_bytes();
      atomic_bytes_t compare;
      hs_addr_t container;
      one.place = atomic_place_e'(place);
      one.set   = atomic_set(slot);
      container = atomic_fresh(one.set) +
          hs_addr_t'($urandom_range(LINE_BYTES / outbound - 1) * outbound);
      one.addr  = container + hs_addr_t'(upper * n);
      // The first round keeps the original at the signed limits
      if (round == 0) begin
        original = '0;
        original[(n-1)*8+:8] = 8'h80;
      end
      compare = original;
      if (!match) begin
        int which = $urandom_range(n - 1);
        compare[which*8+:8] = compare[which*8+:8] ^ 8'(1 << $urandom_range(7));
      end
      one.size    = size;
      one.atop    = ATOP_COMPARE;
      one.value   = random_bytes();
      one.compare = compare;
      one.id      = sid_t'(slot % 16);
      preset_bytes(one.addr, original, n);
      cases.push_back(one);
      matched += match;
      slot++;
      if (cases.size() == batch_size(place)) run_atomic_batch(cases, done);
    end
    run_atomic_batch(cases, done);
  end
  $display("atomic_compare: %0d compares, %0d matching, %0d original values checked", done,
           matched, sb.atomic_values_checked);
  check(done == 5 * 2 * 2 * 2 * 5, "every compare case ran");
  check_counters();
endtask

// Random traffic keeps to the AXI5 rule that an atomic's ID is used by no
// other outstanding transaction: its atomics take IDs of their own. Only
// atomic_storm and atomic_order share IDs between atomics and reads.
function automatic sid_t atomic_id(sid_t id);
  return sid_t'(12'h800) | id;
endfunction

// A random legal atomic inside a line. A compare takes the current value as
// its compare value half of the time, so that some match.
function automatic hs_txn random_atomic(hs_addr_t line_addr, sid_t id, bit [S_USER_W-1:0] user,
                                        int unsigned illegal_pct = 0, int unsigned max_offset = 63);
  int kind = $urandom_range(9);
  int size;
  int n;
  bit [5:0] atop;
  hs_addr_t base = {line_addr[ADDR_W-1:OFFSET_W], 6'b0};
  hs_addr_t addr;
  atomic_bytes_t compare = '0;
  if (kind == 9) begin
    size = $urandom_range(1, 5);
    n    = (1 << size) / 2;
    addr = base + hs_addr_t'(($urandom_range(max_offset) / (2 * n)) * (2 * n)) +
        hs_addr_t'($urandom_range(1) * n);
    atop = ATOP_COMPARE;
    compare = $urandom_range(1) ? image_bytes(addr, n) : random_bytes();
  end else begin
    size = $urandom_range(3);
    n    = 1 << size;
    addr = base + hs_addr_t'(($urandom_range(max_offset) / n) * n);
    atop = (kind == 8) ? ATOP_SWAP : atop_code(
        (kind < 4) ? ATOP_CLASS_STORE : ATOP_CLASS_LOAD, 1'($urandom_range(1)), 3'($urandom())
    );
  end
  if ($urandom_range(99) < illegal_pct)
    return refused_atomic(addr, id, user, $urandom_range(REFUSED_FORMS - 1));
  // WSTRB is ignored, so some atomics carry random or no strobes
  if ($urandom_range(9) == 0)
    return u_req.atomic(id, addr, size, atop, user, random_bytes(), compare, 0, -1,
                        beat_strb_t'({$urandom()}) & beat_strb_t'({$urandom()}), 1);
  return u_req.atomic(id, addr, size, atop, user, random_bytes(), compare);
endfunction

// Refused forms: misaligned, too large or too small, FIXED and WRAP bursts
// where INCR is required and INCR where WRAP is, two beats, reserved codes

function automatic hs_txn refused_atomic(hs_addr_t addr, sid_t id, bit [S_USER_W-1:0] user,
                                         int form);
  hs_addr_t base = {addr[ADDR_W-1:OFFSET_W], 6'b0};
  bit [5:0] load_add = atop_code(ATOP_CLASS_LOAD, 0, AOP_ADD);
  bit [5:0] store_set = atop_code(ATOP_CLASS_STORE, 0, AOP_SET);
  atomic_bytes_t v = random_bytes();
  atomic_bytes_t c = random_bytes();
  case (form)
    0: return u_req.atomic(id, base + 2, 2, load_add, user, v);
    1: return u_req.atomic(id, base + 32, 4, store_set, user, v);
    2: return u_req.atomic(id, base + 5, 0, ATOP_COMPARE, user, v, c);
    3: return u_req.atomic(id, base + 8, 3, ATOP_SWAP, user, v, '0, 0, BURST_FIXED);
    4: return u_req.atomic(id, base + 16, 3, load_add, user, v, '0, 1);
    5: return u_req.atomic(id, base + 8, 3, 6'h32 + 6'($urandom_range(13)), user, v);
    6: return u_req.atomic(id, base + 16, 4, ATOP_COMPARE, user, v, c, 0, BURST_WRAP);
    7: return u_req.atomic(id, base + 24, 4, ATOP_COMPARE, user, v, c, 0, BURST_INCR);
    8: return u_req.atomic(id, base + 8, 3, store_set, user, v, '0, 0, BURST_WRAP);
    9: return u_req.atomic(id, base + 32, 5, ATOP_COMPARE, user, v, c, 1);
    10: return u_req.atomic(id, base + 1, 2, ATOP_COMPARE, user, v, c);
    11: return u_req.atomic(id, base, 5, ATOP_SWAP, user, v);
    default: return u_req.atomic(id, base, 6, load_add, user, v, '0, 0, -1, '1, 1);
  endcase
endfunction

// Refused atomics on a dirty cached line and on an uncached line: SLVERR on
// B, an SLVERR R beat for the forms that return data, and nothing changes
task automatic test_atomic_refused();
  hs_txn refused[$];
  int unsigned reads0;
  int unsigned writes0;
  int start;
  reg_write(reg_part(PART_UNCACHED), 32'h0);
  for (int round = 0; round < 4; round++) begin
    int unsigned set = atomic_set(round);
    hs_addr_t cached = atomic_fresh(set);
    hs_addr_t uncached = atomic_fresh(set);
    void'(write_line(cached, 12'h400, make_user(16'h7c00)));
    wait_idle();
    reads0  = u_mem.reads_accepted;
    writes0 = u_mem.writes_accepted;
    start   = commit_log.size();
    for (int form = 0; form < REFUSED_FORMS; form++)
    for (int k = 0; k < 2; k++) begin
      bit [S_USER_W-1:0] user = make_user(16'h7c01, k ? PART_UNCACHED : 0);
      refused.push_back(refused_atomic(k ? uncached : cached, sid_t'(12'h401 + form), user, form));
    end
    wait_idle();
    check(u_mem.reads_accepted == reads0 && u_mem.writes_accepted == writes0, $sformatf(
          "round %0d: refused atomics reached memory (%0d reads, %0d writes)",
          round,
          u_mem.reads_accepted - reads0,
          u_mem.writes_accepted - writes0
          ));
    check(find_commit(start, OP_ATOMIC, line_at(cached)) < 0 &&
              find_commit(start, OP_ATOMIC, line_at(uncached)) < 0, $sformatf(
          "round %0d: no refused atomic reached the tag pipeline", round));
    void'(read_line(cached, 12'h40a, make_user(16'h7c00)));
    void'(read_line(uncached, 12'h40b, make_user(16'h7c00)));
    wait_idle();
  end
  foreach (refused[i])
  check(!refused[i].legal, $sformatf("%s is a refused form", refused[i].describe()));
  check_counters();
endtask

// Dispatch
task automatic run_atomic_test(string name, output bit found);
  found = 1;
  case (name)
    "atomic_ops_hit":      test_atomic_ops(AT_HIT);
    "atomic_ops_miss":     test_atomic_ops(AT_MISS);
    "atomic_ops_bypass":   test_atomic_ops(AT_BYPASS);
    "atomic_ops_uncached": test_atomic_ops(AT_UNCACHED);
    "atomic_ops_excluded": test_atomic_ops(AT_EXCLUDED);
    "atomic_compare":      test_atomic_compare();
    "atomic_refused":      test_atomic_refused();
    default:               found = 0;
  endcase
endtask
