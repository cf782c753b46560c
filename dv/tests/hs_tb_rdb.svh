// Tests that fill the read data buffer, included in module tb

// The spec does not say how many reads the AR skid buffer holds without
// rows. We allow two, each of a whole line, and two rows already freed into
// the two places of the R output buffer.
localparam int unsigned RDB_SKID_READS = 2;
localparam int unsigned RDB_SLACK = RDB_SKID_READS * BEATS_PER_LINE + 2;

// Rows a request takes: one per line half a read touches, one for a refused
// read and one for an atomic that returns data
function automatic int unsigned rdb_rows(hs_txn t);
  bit [BEATS_PER_LINE-1:0] halves = '0;
  if (t.is_atomic || !t.legal) return 1;
  for (int i = 0; i <= t.len; i++) begin
    hs_addr_t a = beat_addr(t.addr, t.len, t.size, t.burst, i);
    halves[a[OFFSET_W-1]] = 1;
  end
  return $countones(halves);
endfunction

// Rows of the reads and atomics that have entered the R order and not yet
// sent their last beat
function automatic int unsigned rdb_rows_outstanding();
  int unsigned rows = 0;
  foreach (sb.read_id_q[id])
  for (int k = 0; k < sb.read_id_q[id].size(); k++) rows += rdb_rows(sb.read_id_q[id][k]);
  return rows;
endfunction

localparam int unsigned RDB_WARM_LINES = 64;

function automatic hs_addr_t rdb_hit_line(int unsigned i);
  return make_addr(i / 8 + 1, (i % 8) * 5 + 2);
endfunction

// Lines that later reads hit
task automatic rdb_warm();
  for (int unsigned i = 0; i < RDB_WARM_LINES; i++)
    void'(read_line(rdb_hit_line(i), sid_t'(12'h300 + i % 4), make_user(16'h7100)));
  wait_idle();
endtask

// A 64-byte read or a 32-byte read of either half. Every fourth of the first
// 160 reads misses, so the misses stay within the MSHRs whatever the size of
// the RDB, and the rest hit warmed lines.
function automatic hs_txn rdb_read(int unsigned n, int unsigned round);
  sid_t id = sid_t'(12'h310 + $urandom_range(5));
  bit [S_USER_W-1:0] user = make_user(16'h7200 + $urandom_range(3));
  hs_addr_t addr = rdb_hit_line($urandom_range(RDB_WARM_LINES - 1));
  if (n % 4 == 0 && n < 160) addr = make_addr(64 + 64 * round + n / 16, 100 + n % 16);
  if ($urandom_range(1) == 0) return read_line(addr, id, user);
  return read_half(addr + hs_addr_t'(32 * $urandom_range(1)), id, user);
endfunction

// Offers reads with RREADY low until their rows exceed the RDB, and waits
// until AR has taken nothing for the given number of cycles
task automatic rdb_fill(int unsigned round, int unsigned quiet_cycles, output hs_txn reads[$],
                        output int unsigned accepted);
  int unsigned offered = 0;
  int unsigned quiet = 0;
  int unsigned taken;
  u_req.rready_pct = 0;
  while (offered < NUM_RDB_ROWS + 64) begin
    reads.push_back(rdb_read(reads.size(), round));
    offered += rdb_rows(reads[$]);
  end

  accepted = 0;
  while (quiet < quiet_cycles) begin
    @(posedge clk);
    taken = 0;
    foreach (reads[i]) if (reads[i].t_addr != 0) taken += rdb_rows(reads[i]);
    quiet = (taken == accepted) ? quiet + 1 : 0;
    accepted = taken;
  end
  $display("rdb: round %0d, %0d of %0d offered rows accepted with RREADY low (%0d rows)", round,
           accepted, offered, NUM_RDB_ROWS);
  check(accepted >= NUM_RDB_ROWS, $sformatf(
        "round %0d: AR stalls with %0d rows accepted", round, accepted));
  check(accepted <= NUM_RDB_ROWS + RDB_SLACK, $sformatf(
        "round %0d: %0d rows accepted with no R beat taken", round, accepted));
endtask

// With RREADY held low no row frees, so ARREADY stays low
task automatic rdb_hold(int unsigned round, int unsigned hold);
  int unsigned ready_cycles = 0;
  int unsigned r_beats = 0;
  repeat (hold) begin
    @(posedge clk);
    if (s_arvalid && s_arready) ready_cycles++;
    if (s_rvalid && s_rready) r_beats++;
  end
  check(s_arvalid, $sformatf("round %0d: a read still waits at AR", round));
  check(ready_cycles == 0, $sformatf(
        "round %0d: %0d ARs taken while the RDB is full", round, ready_cycles));
  check(r_beats == 0, $sformatf("round %0d: %0d R beats taken with RREADY low", round, r_beats));
endtask

// Every row taken by 32- and 64-byte reads, hits and misses, with RREADY
// low, then drained; the second round shows that every row came back
task automatic test_rdb_full();
  int unsigned hits;
  int unsigned misses;
  set_backpressure(0);
  rdb_warm();
  hits   = stat_outcome[OUT_HIT];
  misses = stat_outcome[OUT_MISS];
  for (int unsigned round = 0; round < 2; round++) begin
    hs_txn reads[$];
    int unsigned accepted;
    int unsigned done = sb.reads_done;
    rdb_fill(round, 300, reads, accepted);
    rdb_hold(round, 1000);
    u_req.rready_pct = 100;
    wait_idle();
    check(sb.reads_done - done == reads.size(), $sformatf(
          "round %0d: %0d of %0d reads answered", round, sb.reads_done - done, reads.size()));
  end
  check(stat_outcome[OUT_HIT] > hits && stat_outcome[OUT_MISS] > misses,
        "the filling reads hit and miss");
  check_counters();
endtask

// An atomic that returns data: AtomicLoad, AtomicSwap or AtomicCompare
function automatic hs_txn rdb_atomic(hs_addr_t line_addr, sid_t id, bit [S_USER_W-1:0] user);
  hs_addr_t base = {line_addr[ADDR_W-1:OFFSET_W], 6'b0};
  int kind = $urandom_range(2);
  int size = $urandom_range(3);
  int n;
  hs_addr_t addr;
  bit [5:0] atop;
  atomic_bytes_t compare = random_bytes();
  if (kind == 2) begin
    size = $urandom_range(1, 5);
    n    = (1 << size) / 2;
    addr = base + hs_addr_t'(($urandom_range(63) / (2 * n)) * (2 * n) + $urandom_range(1) * n);
    if ($urandom_range(1)) compare = image_bytes(addr, n);
    return u_req.atomic(id, addr, size, ATOP_COMPARE, user, random_bytes(), compare);
  end
  addr = base + hs_addr_t'(($urandom_range(63) >> size) << size);
  atop = (kind == 1) ? ATOP_SWAP :
      atop_code(ATOP_CLASS_LOAD, 1'($urandom_range(1)), 3'($urandom()));
  return u_req.atomic(id, addr, size, atop, user, random_bytes());
endfunction

// Reads with repeated IDs, a few of them refused, and atomics that return
// data, under random R backpressure, until the rows have been taken four
// times over
task automatic test_rdb_reuse();
  int unsigned rows = 0;
  int unsigned peak = 0;
  int unsigned stalls = 0;
  int unsigned atomics = 0;
  bit done = 0;
  set_backpressure(0);
  u_req.rready_pct = 30 + $urandom_range(30);
  rdb_warm();
  fork
    begin
      int unsigned n = 0;
      while (rows < 4 * NUM_RDB_ROWS) begin
        hs_addr_t line = rdb_hit_line($urandom_range(RDB_WARM_LINES - 1));
        sid_t id = sid_t'(12'h320 + $urandom_range(3));
        hs_txn t;
        if ($urandom_range(99) < 20) begin
          t = rdb_atomic(line, atomic_id(id), make_user(16'h7300));
          atomics++;
        end else if ($urandom_range(9) == 0) t = random_burst(0, line, id, make_user(16'h7301), 10);
        else t = rdb_read(n, 0);
        rows += rdb_rows(t);
        n++;
        wait_transfers(NUM_RDB_ROWS + 16);
      end
      done = 1;
    end
    while (!done) begin
      int unsigned now;
      @(posedge clk);
      now = rdb_rows_outstanding();
      if (now > peak) peak = now;
      if (s_arvalid && !s_arready) stalls++;
    end
  join
  wait_idle();
  $display(
      "rdb_reuse: %0d rows taken by reads and %0d atomics, at most %0d outstanding, AR held in %0d cycles",
      rows, atomics, peak, stalls);
  check(peak >= NUM_RDB_ROWS, $sformatf(
        "the outstanding reads reach %0d rows of %0d", peak, NUM_RDB_ROWS));
  check(stalls > 0, "AR waits for rows");
  check(sb.atomic_values_checked > 0, "atomic original values checked");
  check_counters();
endtask

// Reset with every row taken and fills in flight, an access in the first
// cycle after the walk, and a full RDB once more after the last reset
task automatic test_rdb_reset();
  set_backpressure(0);
  u_mem.read_latency = 600;
  u_mem.jitter = 50;
  for (int unsigned round = 0; round < 3; round++) begin
    hs_txn reads[$];
    hs_txn first_read;
    hs_txn first_write;
    int unsigned accepted;
    rdb_warm();
    rdb_fill(round, 100, reads, accepted);
    check(!u_mem.idle(), $sformatf("round %0d: fills in flight at reset", round));
    u_req.flush();
    apply_reset($urandom_range(1, 20));
    check(!s_arready && !s_awready, "address channels are not ready after reset");
    u_req.rready_pct = 100;
    first_read = read_line(make_addr(9, round), 12'h330, make_user(16'h7400));
    first_write = write_line(make_addr(9, NUM_SETS - 1 - round), 12'h331, make_user(16'h7400));
    wait_init();
    wait_idle();
    check_first_ready(round, first_read, first_write);
  end

  begin
    hs_txn reads[$];
    int unsigned accepted;
    int unsigned done;
    rdb_warm();
    done = sb.reads_done;
    rdb_fill(3, 300, reads, accepted);
    rdb_hold(3, 500);
    u_req.rready_pct = 100;
    wait_idle();
    check(sb.reads_done - done == reads.size(), $sformatf(
          "after the resets: %0d of %0d reads answered", sb.reads_done - done, reads.size()));
  end
  check_counters();
endtask

// Dispatch
task automatic run_rdb_test(string name, output bit found);
  found = 1;
  case (name)
    "rdb_full":  test_rdb_full();
    "rdb_reuse": test_rdb_reuse();
    "rdb_reset": test_rdb_reset();
    default:     found = 0;
  endcase
endtask
