// Atomic tests under contention, errors, stealing, drains and reset, included
// in module tb

// Storms of atomics from several IDs on one line, among reads and writes of
// it and evictions through a one-way partition. The scoreboard checks every
// returned value and the line's data, and the line ends in memory.
task automatic test_atomic_storm(int unsigned count = 1500);
  int unsigned set = atomic_set(20 + $urandom_range(50));
  hs_addr_t hot = atomic_fresh(set);
  hs_addr_t others[4];
  int unsigned atomics = 0;
  u_mem.reorder = 1;
  u_mem.jitter = 30;
  set_backpressure(10);
  reg_write(reg_part(1), 32'h0000_0001);
  foreach (others[i]) others[i] = atomic_fresh(set);
  for (int i = 0; i < count; i++) begin
    sid_t id = sid_t'($urandom_range(7));
    int unsigned part = ($urandom_range(3) == 0) ? 0 : 1;
    bit [S_USER_W-1:0] user = make_user(16'h7d00 + $urandom_range(3), part);
    int kind = $urandom_range(99);
    if (kind < 55) begin
      void'(random_atomic(hot, id, user, 0, 15));
      atomics++;
    end else if (kind < 70) void'(random_burst(0, hot, id, user, 0));
    else if (kind < 80) void'(random_burst(1, hot, id, user, 0));
    else if (kind < 90) void'(read_line(others[$urandom_range(3)], id, user));
    else void'(random_burst(1, others[$urandom_range(3)], id, user, 0));
    wait_transfers(24);
  end
  wait_idle();
  // Evict everything in the set, then compare memory with the image
  for (int i = 0; i < NUM_WAYS + 2; i++) void'(read_line(atomic_fresh(set), 12'h7e, make_user(16'h7d10)));
  wait_idle();
  check(mem.read(line_at(hot)) == sb.get_image(line_at(hot)),
        "memory holds the storm line's final data");
  void'(read_line(hot, 12'h7f, make_user(16'h7d11)));
  wait_idle();
  $display("atomic_storm: %0d atomics, %0d original values checked, %0d writebacks checked",
           atomics, sb.atomic_values_checked, sb.writebacks_checked);
  check(sb.atomic_values_checked > atomics / 3, "returned values were checked");
  check_counters();
  model.check_permutations();
endtask

// One ID shared by an atomic and older and younger reads and writes, with the
// older transfers slow to complete. B keeps the ID's order. The atomic's R
// beat may pass the reads or not, and every response must be right.
task automatic test_atomic_order();
  u_mem.read_latency = 150;
  for (int round = 0; round < 12; round++) begin
    int unsigned set = atomic_set(100 + round);
    hs_addr_t slow = atomic_fresh(set);
    hs_addr_t cached = atomic_fresh(set + 2);
    hs_addr_t later = atomic_fresh(set + 4);
    sid_t id = sid_t'(12'h500 + round);
    void'(read_line(cached, 12'h5ff, make_user(16'h7e00)));
    void'(read_line(later, 12'h5ff, make_user(16'h7e00)));
    wait_idle();
    // A read miss, an atomic hit, a read hit; a partial write miss, an
    // atomic hit, a write hit
    if (round % 2 == 0) void'(read_line(slow, id, make_user(16'h7e01)));
    else void'(write_bytes(slow + 8, 3, id, make_user(16'h7e01)));
    cycles(round);
    void'(random_atomic(cached, id, make_user(16'h7e02)));
    if (round % 2 == 0) void'(read_line(later, id, make_user(16'h7e03)));
    else void'(write_bytes(later + 16, 2, id, make_user(16'h7e03)));
    void'(random_atomic(later, id, make_user(16'h7e04)));
    wait_idle();
  end
  check_counters();
endtask

// An atomic hit followed by a write of its line at every cycle offset
task automatic test_atomic_then_write();
  for (int gap = 0; gap < 12; gap++) begin
    int unsigned set = atomic_set(200 + gap);
    hs_addr_t addr = atomic_fresh(set);
    void'(read_line(addr, 12'h600, make_user(16'h7f00)));
    wait_idle();
    void'(random_atomic(addr, 12'h601, make_user(16'h7f01), 0, 31));
    cycles(gap);
    case (gap % 3)
      0: void'(write_line(addr, 12'h602, make_user(16'h7f02)));
      1: void'(write_bytes(addr + 8 * (gap % 4), 3, 12'h602, make_user(16'h7f02)));
      default: void'(random_atomic(addr, 12'h602, make_user(16'h7f02), 0, 31));
    endcase
    void'(read_line(addr, 12'h603, make_user(16'h7f03)));
    wait_idle();
  end
  check_counters();
endtask

// An atomic hit that returns data followed by a read or another atomic of
// the same half at every cycle offset, from other IDs. Each R beat must show
// the half as it was at its own commit.
task automatic test_atomic_then_read();
  for (int gap = 0; gap < 24; gap++) begin
    int unsigned set = atomic_set(250 + gap);
    hs_addr_t addr = atomic_fresh(set);
    void'(read_line(addr, 12'h610, make_user(16'h7f04)));
    wait_idle();
    void'(u_req.atomic(12'h611, addr + 8, 3, atop_code(ATOP_CLASS_LOAD, 0, AOP_ADD), make_user(
                       16'h7f05), random_bytes()));
    cycles(gap % 12);
    if (gap < 12) void'(read_half(addr, 12'h612, make_user(16'h7f06)));
    else
      void'(u_req.atomic(12'h612, addr, 3, atop_code(ATOP_CLASS_LOAD, 0, AOP_EOR), make_user(
                         16'h7f06), random_bytes()));
    void'(read_line(addr, 12'h613, make_user(16'h7f07)));
    wait_idle();
  end
  check_counters();
endtask

// Atomics that miss on a line whose dirty copy waits in the WBB take their
// fill from it, allocating and uncached, and fail when the copy is poisoned
task automatic test_atomic_forward();
  reg_write(reg_part(1), 32'h0000_0001);
  reg_write(reg_part(PART_UNCACHED), 32'h0);
  for (int variant = 0; variant < 8; variant++) begin
    bit uncached = variant % 2;
    bit poisoned = (variant / 2) % 2;
    int unsigned set = atomic_set(500 + variant);
    hs_addr_t x_addr = atomic_fresh(set);
    hs_line_t x_line = line_at(x_addr);
    int unsigned fetches0;
    int start;
    hs_txn t;
    void'(write_line(x_addr, 12'h900, make_user(16'h7f30, 1)));
    wait_idle();
    if (poisoned) begin
      flip_data(set, 0, 0, 0);
      flip_data(set, 0, 0, 1);
      sb.damage(x_line, 0, 0);
    end
    // Memory holds AWREADY low, and two writebacks of other lines wait at the
    // manager port ahead of X's. Then Y evicts X into the WBB, where it stays.
    u_mem.awready_pct = 0;
    for (int k = 0; k < 2; k++) begin
      int unsigned other = atomic_set(520 + 2 * variant + k);
      void'(write_line(atomic_fresh(other), 12'h904, make_user(16'h7f34, 1)));
      wait_responses();
      void'(read_line(atomic_fresh(other), 12'h905, make_user(16'h7f34, 1)));
      wait_responses();
    end
    start = commit_log.size();
    void'(read_line(atomic_fresh(set), 12'h901, make_user(16'h7f31, 1)));
    while (commit_log.size() == start) @(posedge clk);
    cycles(10);
    fetches0 = u_mem.reads_accepted;
    t = u_req.atomic(12'h902, x_addr + 32 * (variant / 4) + 8, 3, atop_code(ATOP_CLASS_LOAD, 0,
                     AOP_ADD), make_user(16'h7f32, uncached ? PART_UNCACHED : 1), random_bytes());
    for (int i = 0; i < 1000 && find_commit(start, OP_ATOMIC, x_line) < 0; i++) @(posedge clk);
    check(find_commit(start, OP_ATOMIC, x_line) >= 0, $sformatf(
          "variant %0d: the atomic committed while the writeback of its line waited", variant));
    cycles(20 + 10 * variant);
    u_mem.awready_pct = 100;
    wait_idle();
    check(t.expect_error == poisoned, $sformatf(
          "variant %0d: the forwarded atomic %s", variant, poisoned ? "fails" : "is done"));
    check(u_mem.reads_accepted == fetches0, $sformatf(
          "variant %0d: the atomic's fill came from the WBB (%0d fetches)", variant,
          u_mem.reads_accepted - fetches0));
    void'(read_line(x_addr, 12'h903, make_user(16'h7f33, uncached ? PART_UNCACHED : 1)));
    wait_idle();
    u_apb.write(REG_ERR_STATUS, ERR_STATUS_VALID | ERR_STATUS_OVERFLOW);
  end
  check_counters();
endtask

// An atomic hit on a line in the only way of a partition, followed at every
// cycle offset by a miss that evicts the line and fills the same way. The
// victim must be written back with the atomic's result, and the new line
// must not be overwritten by the atomic's late write.
task automatic test_atomic_then_evict();
  reg_write(reg_part(1), 32'h0000_0001);
  for (int k = 0; k < 32; k++) begin
    int unsigned set = atomic_set(900 + k);
    hs_addr_t x_addr = atomic_fresh(set);
    hs_addr_t y_addr = atomic_fresh(set);
    int unsigned gap = k % 16;
    if (k % 4 < 2) void'(write_line(x_addr, 12'hc00, make_user(16'h7f80, 1)));
    else void'(read_line(x_addr, 12'hc00, make_user(16'h7f80, 1)));
    wait_idle();
    void'(u_req.atomic(12'hc01, x_addr + 32 * (k % 2) + 16, 3, atop_code(ATOP_CLASS_LOAD, 0,
                       AOP_ADD), make_user(16'h7f81, 1), random_bytes()));
    cycles(gap);
    if (k % 3 == 0) void'(write_line(y_addr, 12'hc02, make_user(16'h7f82, 1)));
    else void'(read_line(y_addr, 12'hc02, make_user(16'h7f82, 1)));
    wait_idle();
    void'(read_line(y_addr, 12'hc03, make_user(16'h7f83, 1)));
    wait_idle();
    check(mem.read(line_at(x_addr)) == sb.get_image(line_at(x_addr)), $sformatf(
          "round %0d: memory holds the evicted line with the atomic's result", k));
  end
  check(sb.writebacks_checked >= 32, $sformatf("%0d writebacks checked", sb.writebacks_checked));
  check_counters();
endtask

// WSTRB is ignored: atomics with no strobes, with strobes off their lanes and
// with random strobes all take full effect
task automatic test_atomic_strobes();
  for (int i = 0; i < 96; i++) begin
    int unsigned set = atomic_set(600 + i % 24);
    hs_addr_t addr = atomic_fresh(set);
    int size = (i % 3 == 0) ? 1 + $urandom_range(4) : $urandom_range(3);
    bit [5:0] atop = (i % 3 == 0) ? ATOP_COMPARE : atop_code(
        ATOP_CLASS_LOAD + 2'($urandom_range(1)) - 2'd1, 1'($urandom_range(1)), 3'($urandom())
    );
    int n = (atop == ATOP_COMPARE) ? (1 << size) / 2 : 1 << size;
    beat_strb_t strb;
    case (i % 4)
      0: strb = '0;
      1: strb = beat_strb_t'({$urandom()});
      2: strb = ~beat_strb_t'(0);
      default: strb = beat_strb_t'(1) << 31;
    endcase
    addr += hs_addr_t'($urandom_range(LINE_BYTES / n - 1) * n);
    if (atop == ATOP_COMPARE && $urandom_range(1)) preset_bytes(addr, random_bytes(), n);
    if (i % 2) void'(read_line(addr, 12'ha10, make_user(16'h7f40)));
    void'(u_req.atomic(sid_t'(12'ha11 + i % 4), addr, size, atop, make_user(16'h7f41, (i % 6 == 5) ?
                       PART_UNCACHED : 0), random_bytes(), (i % 2) ? image_bytes(addr, n) :
                       random_bytes(), 0, -1, strb, 1));
    void'(read_line(addr, 12'ha15, make_user(16'h7f42)));
    if (i % 8 == 7) wait_idle();
  end
  wait_idle();
  check_counters();
endtask

// Many atomics that return data under heavy R and B backpressure, so that
// RDB rows and write slots run out while fills and write-arounds are in
// flight
task automatic test_atomic_pressure();
  int unsigned sets[8];
  for (int i = 0; i < 8; i++) sets[i] = atomic_set(700 + 3 * i);
  reg_write(reg_part(1), 32'h0000_0000);
  reg_write(reg_part(2), 32'h0000_0003);
  u_mem.read_latency = 60;
  u_mem.jitter = 40;
  u_mem.reorder = 1;
  for (int phase = 0; phase < 3; phase++) begin
    u_req.rready_pct = (phase == 1) ? 50 : 5;
    u_req.bready_pct = (phase == 2) ? 50 : 5;
    for (int i = 0; i < 400; i++) begin
      hs_addr_t addr = make_addr($urandom_range(12), sets[$urandom_range(7)]);
      sid_t id = sid_t'($urandom_range(63));
      bit [S_USER_W-1:0] user = make_user(16'h7f50 + $urandom_range(3), $urandom_range(2));
      if ($urandom_range(3) == 0) void'(read_line(addr, id, user));
      else void'(random_atomic(addr, atomic_id(id), user));
      wait_transfers(160);
    end
    wait_idle(200000);
  end
  $display("atomic_pressure: %0d original values checked", sb.atomic_values_checked);
  check_counters();
  model.check_permutations();
endtask

// A shared counter: many AtomicLoad ADDs of one to the same eight bytes from
// several IDs, all queued at once, cached, bypassed and uncached. The image
// must count every one, and the read-back is checked against it.
task automatic test_atomic_counter();
  for (int place = AT_HIT; place <= AT_UNCACHED; place++) begin
    int unsigned set = atomic_set(800 + place);
    hs_addr_t addr = atomic_fresh(set) + 24;
    bit [S_USER_W-1:0] user = make_user(16'h7f60, place_part(atomic_place_e'(place)));
    int count = (place == AT_HIT || place == AT_MISS) ? 96 : 32;
    bit [63:0] start_value = 64'hffff_ffff_ffff_fff0 - 64'(place);
    bit [63:0] final_value;
    hs_txn last;
    atomic_place_setup(atomic_place_e'(place));
    preset_bytes(addr, value_to_bytes(start_value, 8, 0), 8);
    if (place == AT_HIT) begin
      void'(read_line(addr, 12'hb00, user));
      wait_idle();
    end
    for (int i = 0; i < count; i++)
    void'(u_req.atomic(sid_t'(12'hb10 + i % 8), addr, 3, atop_code(ATOP_CLASS_LOAD, 0, AOP_ADD),
                       user, value_to_bytes(1, 8, 0)));
    wait_idle();
    last = read_line(addr, 12'hb20, user);
    wait_idle();
    final_value = bytes_to_value(image_bytes(addr, 8), 8, 0);
    check(final_value == start_value + 64'(count), $sformatf(
          "%s counter ends at %h, expected %h", place_name(atomic_place_e'(place)), final_value,
          start_value + 64'(count)));
  end
  check_counters();
endtask

// A corrected read of a row queues a scrub, and an atomic on the same row
// follows at every cycle offset. The atomic's result must survive the scrub.
task automatic test_atomic_scrub_race();
  for (int gap = 0; gap < 16; gap++) begin
    int unsigned set = atomic_set(820 + gap);
    hs_addr_t addr = atomic_fresh(set) + hs_addr_t'(32 * (gap % 2) + 8);
    hs_line_t line = line_at(addr);
    int way;
    void'(read_line(addr, 12'hb30, make_user(16'h7f70)));
    wait_idle();
    way = model.find_way(line);
    flip_data(set, way, gap % 2, 3 + gap);
    void'(read_half(addr, 12'hb31, make_user(16'h7f70)));
    cycles(gap);
    void'(u_req.atomic(12'hb32, addr, 3, atop_code(ATOP_CLASS_LOAD, gap % 2, AOP_EOR), make_user(
                       16'h7f71), random_bytes()));
    cycles(gap % 5);
    void'(u_req.atomic(12'hb33, addr - 8, 3, ATOP_SWAP, make_user(16'h7f71), random_bytes()));
    wait_idle();
    void'(read_line(addr, 12'hb34, make_user(16'h7f72)));
    wait_idle();
    void'(read_line(addr, 12'hb35, make_user(16'h7f72)));
    wait_idle();
  end
  u_apb.write(REG_ERR_STATUS, ERR_STATUS_VALID | ERR_STATUS_OVERFLOW);
  check_counters();
endtask

// Data errors under atomic hits: a single-bit error in the row is corrected
// and logged and the result is right, a double-bit error answers SLVERR and
// writes nothing, and a whole-row write clears it
task automatic test_atomic_ecc();
  int unsigned count;
  for (int beat = 0; beat < BEATS_PER_LINE; beat++) begin
    int unsigned set = atomic_set(300 + beat);
    hs_addr_t addr = atomic_fresh(set) + hs_addr_t'(32 * beat + 8);
    hs_line_t line = line_at(addr);
    int way;
    hs_txn t;
    void'(read_line(addr, 12'h700, make_user(16'h7f10)));
    wait_idle();
    way = model.find_way(line);
    check(way >= 0, "line is cached before the injection");

    // Correctable: corrected, logged, scrubbed
    err_count(count);
    flip_data(set, way, beat, 64 + beat);
    t = u_req.atomic(12'h701, addr, 3, atop_code(ATOP_CLASS_LOAD, 0, AOP_ADD), make_user(16'h7f10),
                     random_bytes());
    wait_idle();
    check(!t.expect_error, "an atomic over a correctable error succeeds");
    check_error_log($sformatf("atomic over a data CE, beat %0d", beat), ERR_DATA_CE, ERR_SRC_DATA,
                    set, way, beat, line, count, 1, 0);
    err_count(count);
    void'(read_line(addr, 12'h702, make_user(16'h7f10)));
    wait_idle();
    check_no_error($sformatf("read after the atomic over a CE, beat %0d", beat), count);

    // Uncorrectable in the atomic's row: SLVERR, nothing written
    flip_data(set, way, beat, 0);
    flip_data(set, way, beat, 1);
    sb.damage(line, beat, 0);
    err_count(count);
    t = u_req.atomic(12'h703, addr, 2, atop_code(ATOP_CLASS_STORE, 0, AOP_EOR), make_user(16'h7f10),
                     random_bytes());
    wait_idle();
    check(t.expect_error, "an atomic over an uncorrectable error expects SLVERR");
    check_error_log($sformatf("atomic over a data UE, beat %0d", beat), ERR_DATA_UE, ERR_SRC_DATA,
                    set, way, beat, line, count, -1, 0);
    t = u_req.atomic(12'h704, addr, 3, ATOP_SWAP, make_user(16'h7f10), random_bytes());
    wait_idle();
    check(t.expect_error, "a swap over an uncorrectable error expects SLVERR");
    u_apb.write(REG_ERR_STATUS, ERR_STATUS_VALID | ERR_STATUS_OVERFLOW);

    // An atomic in the other half is not affected
    void'(u_req.atomic(12'h705, addr ^ hs_addr_t'(32), 3, atop_code(ATOP_CLASS_LOAD, 1, AOP_UMAX),
                       make_user(16'h7f10), random_bytes()));
    wait_idle();

    // A whole-row write replaces the damaged row, then atomics work again
    void'(write_half(addr, 12'h706, make_user(16'h7f10)));
    wait_idle();
    check(sb.poison[line] == '0, "the whole-row write replaced the damaged row");
    err_count(count);
    t = u_req.atomic(12'h707, addr, 3, atop_code(ATOP_CLASS_LOAD, 0, AOP_SMIN), make_user(16'h7f10),
                     random_bytes());
    void'(read_line(addr, 12'h708, make_user(16'h7f10)));
    wait_idle();
    check(!t.expect_error, "an atomic after the repair succeeds");
    check_no_error($sformatf("atomic after the repair, beat %0d", beat), count);
  end

  // An allocating atomic whose dirty victim has an uncorrectable word: the
  // victim goes to memory without that word and the atomic is done
  begin
    int unsigned set = atomic_set(312);
    hs_addr_t victim = atomic_fresh(set);
    hs_txn t;
    line_data_t newer;
    reg_write(reg_part(1), 32'h0000_0001);
    void'(write_line(victim, 12'h720, make_user(16'h7f12, 1)));
    wait_idle();
    newer = sb.get_image(line_at(victim));
    check(model.find_way(line_at(victim)) == 0, "the victim is in way 0");
    flip_data(set, 0, 1, 0);
    flip_data(set, 0, 1, 1);
    sb.damage(line_at(victim), 1, 0);
    err_count(count);
    t = u_req.atomic(12'h721, atomic_fresh(set) + 40, 3, atop_code(ATOP_CLASS_LOAD, 1, AOP_SMAX),
                     make_user(16'h7f12, 1), random_bytes());
    wait_idle();
    check(!t.expect_error, "the atomic that evicts a poisoned victim is done");
    check(mem.read(line_at(victim)) == with_older_word(newer, init_line(line_at(victim)), 1, 0),
          "memory keeps its copy of the damaged word of the poisoned victim");
    check_error_log("atomic evicts a poisoned victim", ERR_DATA_UE, ERR_SRC_DATA, set, 0, 1,
                    line_at(victim), count, 1, 0, 1);
    void'(read_line(t.addr, 12'h722, make_user(16'h7f12, 1)));
    wait_idle();
  end

  // An uncorrectable tag in the set and no hit: SLVERR, nothing allocated
  begin
    int unsigned set = atomic_set(310);
    hs_addr_t damaged = atomic_fresh(set);
    int way;
    hs_txn t;
    void'(write_line(damaged, 12'h710, make_user(16'h7f11)));
    wait_idle();
    way = model.find_way(line_at(damaged));
    flip_tag(set, way, TAG_BIT_TAG);
    flip_tag(set, way, TAG_BIT_TAG + 1);
    model.inject_tag_ue(set, way);
    err_count(count);
    t = u_req.atomic(12'h711, atomic_fresh(set), 3, ATOP_SWAP, make_user(16'h7f11),
                     random_bytes());
    wait_idle();
    check(t.expect_error && last_commit.outcome == OUT_NOALLOC && last_commit.resp == RESP_SLVERR,
          "an atomic in a set with an uncorrectable tag gets SLVERR");
    check_error_log("atomic meets a tag UE", ERR_TAG_UE, ERR_SRC_TAG, set, way, -1, line_at(damaged
                    ), count, 1, 0);
  end
  check_counters();
endtask

// Fill errors under atomics that allocate, are bypassed or find no way. An
// allocating atomic fails on either beat. One without a way fails when the
// beat of its half or an earlier one fails, and its write to memory then has
// no strobes; a failure of the second beat alone leaves a first-half atomic
// done.
task automatic test_atomic_fill_error();
  int unsigned count;
  for (int k = 0; k < 12; k++) begin
    atomic_place_e place = (k < 4) ? AT_MISS : (k < 8) ? AT_BYPASS : AT_UNCACHED;
    int unsigned failing = k % 2;
    int unsigned half = (k / 2) % 2;
    bit fails = (place == AT_MISS) || failing <= half;
    int unsigned set = atomic_set(400 + k);
    hs_addr_t addr = atomic_fresh(set) + hs_addr_t'(32 * half + 4);
    hs_line_t line = line_at(addr);
    int unsigned writebacks0;
    int start = commit_log.size();
    hs_txn t;
    atomic_place_setup(place);
    u_mem.fail_resp = (k % 3 == 0) ? RESP_DECERR : RESP_SLVERR;
    u_mem.fail_next_read[line] = BEATS_PER_LINE'(1 << failing);
    err_count(count);
    writebacks0 = sb.writebacks_checked;
    t = u_req.atomic(12'h800, addr, 2, atop_code(ATOP_CLASS_LOAD, 0, AOP_ADD), make_user(
                     16'h7f20, place_part(place)), value_to_bytes(32'h0101_0101, 4, 0));
    // The read follows the atomic's commit by a few cycles
    while (find_commit(start, OP_ATOMIC, line) < 0) @(posedge clk);
    cycles(k % 4);
    void'(read_line(addr, 12'h801, make_user(16'h7f21)));
    wait_idle();
    check(!u_mem.fail_next_read.exists(line), $sformatf("case %0d: the fetch was failed", k));
    check(t.expect_error == fails, $sformatf(
          "case %0d (%s, beat %0d fails, atomic in half %0d): the atomic %s", k, place_name(place),
          failing, half, fails ? "fails" : "is done"));
    if (place != AT_MISS)
      check(sb.writebacks_checked == writebacks0 + 1, $sformatf(
            "case %0d: the write-around went to memory", k));
    check((mem.read(line) == init_line(line)) == fails, $sformatf(
          "case %0d: memory is %s", k, fails ? "unchanged" : "written"));
    if (place == AT_MISS)
      check(find_commit(start, OP_FILL_INVAL, line) >= 0, $sformatf(
            "case %0d: the allocated way was invalidated", k));
    check_error_log($sformatf("atomic fill error case %0d", k), ERR_FILL, ERR_SRC_MSHR, set, -1, -1,
                    line, count, 1);
  end
  check_counters();
endtask

// A leader set stolen around atomics: an atomic miss scores and schedules the
// steal, the fill of another atomic miss to the set is in flight when it
// executes, and the commit that executes it is an atomic hit, an allocating
// atomic miss or an uncached atomic
task automatic test_atomic_steal();
  reg_write(reg_part(PART_UNCACHED), 32'h0000_0000);
  reg_write(reg_part(1), 32'h0000_0001);
  reg_write(REG_STEAL_THRESHOLD, 32);
  for (int variant = 0; variant < 6; variant++) begin
    int unsigned sets[$];
    int unsigned set;
    int unsigned second;
    hs_addr_t x_addr;
    hs_addr_t y_addr;
    hs_addr_t z_addr;
    int start;
    int z_commit;
    longint unsigned scheduled;
    int unsigned steals_before;
    bit fill_in_flight;
    hs_txn t;

    reg_write(REG_LEADERS_MIN, 32'(model.shadow.leader_min));
    model.leaders_of(0, sets);
    check(sets.size() > 8 && model.live_leaders[0] > model.cfg.leader_min,
          "policy 0 has leader sets to lose");
    set    = sets[variant];
    second = sets[sets.size()-1-variant];
    x_addr = make_addr(next_tag(), set);
    y_addr = make_addr(next_tag(), set);
    z_addr = make_addr(next_tag(), set);

    // X cached for the hit variants, then Y's atomic miss held at memory
    void'(read_line(x_addr, 12'h900, make_user(16'h6400)));
    wait_idle();
    u_mem.read_latency = 500;
    start = commit_log.size();
    void'(u_req.atomic(12'h901, y_addr + 8, 3, atop_code(ATOP_CLASS_LOAD, 0, AOP_ADD), make_user(
                       16'h6401, 1), random_bytes()));
    // An atomic miss in another leader set of policy 0 schedules the steal
    void'(u_req.atomic(12'h902, make_addr(next_tag(), second), 2, ATOP_SWAP, make_user(16'h6402),
                       random_bytes()));
    while (!model.steal_pending) @(posedge clk);
    scheduled = model.steal_scheduled_at;
    check(model.steal_loser == 0, "the steal is from policy 0");

    for (int i = 0; i < TRAIN_DELAY_K + 2; i++)
    void'(read_line(
        make_addr(next_tag(), random_follower()), sid_t'(12'h910 + i), make_user(16'h6403)
    ));
    while (model.commit_number < scheduled + TRAIN_DELAY_K + 2) @(posedge clk);
    check(model.steal_pending, "the steal is still pending after K commits");

    steals_before = model.steals;
    case (variant / 2)
      0: t = u_req.atomic(12'h904, x_addr + 16, 3, atop_code(ATOP_CLASS_STORE, 0, AOP_SET),
                          make_user(16'h6404), random_bytes());
      1: t = u_req.atomic(12'h904, z_addr + 16, 3, atop_code(ATOP_CLASS_LOAD, 1, AOP_SMAX),
                          make_user(16'h6404), random_bytes());
      default:
      t = u_req.atomic(12'h904, z_addr + 16, 2, ATOP_COMPARE, make_user(16'h6404, PART_UNCACHED),
                       random_bytes(), image_bytes(z_addr + 16, 2));
    endcase
    while (find_commit(start, OP_ATOMIC, t.line) < 0) @(posedge clk);
    z_commit = find_commit(start, OP_ATOMIC, t.line);
    fill_in_flight = 0;
    foreach (u_mem.reads[i]) if (u_mem.reads[i].line == line_at(y_addr)) fill_in_flight = 1;
    check(model.steals == steals_before + 1 && model.last_steal_set == set, $sformatf(
          "variant %0d: the atomic's commit steals set %0d", variant, set));
    check(commit_log[z_commit].policy == 0, $sformatf(
          "variant %0d: the atomic ran under the losing policy", variant));
    check(fill_in_flight, $sformatf("variant %0d: the atomic fill is in flight at the steal", variant));
    u_mem.read_latency = 20;
    wait_idle();
    void'(read_line(y_addr, 12'h905, make_user(16'h6405)));
    void'(read_line(t.addr, 12'h906, make_user(16'h6405)));
    wait_idle();
  end
  show_leaders("atomic_steal");
  check_counters();
endtask

// Traffic of random bursts and atomics over a few sets
function automatic hs_txn atomic_traffic(int unsigned sets[8], int unsigned atomic_pct,
                                         int unsigned parts = 4);
  hs_addr_t addr = make_addr($urandom_range(24), sets[$urandom_range(7)]);
  sid_t id = sid_t'($urandom_range(15));
  bit [S_USER_W-1:0] user = make_user(16'h4800 + $urandom_range(7) * 16'h0111,
                                      $urandom_range(parts - 1));
  if ($urandom_range(99) < atomic_pct) return random_atomic(addr, atomic_id(id), user, 3);
  return random_burst($urandom_range(99) < 40, addr, id, user, 2);
endfunction

// Configuration drains under atomic traffic, with fills in flight
task automatic test_atomic_drain();
  int unsigned sets[8];
  int unsigned drains = 0;
  bit done = 0;
  for (int i = 0; i < 8; i++) sets[i] = (i * 41 + 2) % NUM_SETS;
  sets[0] = model.cfg.policy[1].sample_offset;
  u_mem.read_latency = 100;
  u_mem.jitter = 40;
  u_mem.reorder = 1;
  set_backpressure(5);
  reg_write(reg_part(1), 32'h0000_0003);
  reg_write(reg_part(2), 32'h0000_0000);
  fork
    begin
      for (int i = 0; i < 1500; i++) begin
        void'(atomic_traffic(sets, 40));
        wait_transfers(40);
      end
      done = 1;
    end
    while (!done) begin
      cycles(200 + $urandom_range(200));
      if (done) break;
      case (drains % 5)
        0: reg_write(reg_part($urandom_range(3)), 32'($urandom_range(16'hffff)));
        1: reg_write(REG_CTRL, 32'($urandom_range(1)));
        2: reg_write(reg_pol($urandom_range(NUM_POLICIES - 1), POL_T_BYPASS),
                     32'($urandom_range(60)) - 32'd30);
        3: reg_write(reg_pol(0, POL_TAU_INS), 32'($urandom()) & 32'h001f_1f1f);
        default: reg_write(reg_pol(1, POL_SAMPLE_OFFSET), 32'($urandom_range(NUM_SETS - 1)));
      endcase
      drains++;
    end
  join
  wait_idle();
  $display("atomic_drain: %0d drains, %0d original values checked", drains,
           sb.atomic_values_checked);
  check(drains >= 8, "drains ran under traffic");
  check_counters();
  model.check_permutations();
endtask

// Reset in mid-traffic with atomics outstanding, and atomics waiting for the
// first cycle after the walk
task automatic test_atomic_reset();
  int unsigned sets[8];
  for (int i = 0; i < 8; i++) sets[i] = (i * 5 + 4) % NUM_SETS;
  u_mem.reorder = 1;
  u_mem.jitter  = 30;
  set_backpressure(10);
  for (int round = 0; round < 3; round++) begin
    hs_txn first;
    reg_write(reg_part(1), 32'h0000_0000);
    for (int i = 0; i < 300; i++) void'(atomic_traffic(sets, 50, 2));
    cycles(200 + $urandom_range(400));
    check(sb.outstanding() > 0, "transfers outstanding when reset is asserted");
    u_req.flush();
    apply_reset($urandom_range(1, 20));
    first = u_req.atomic(12'ha00, make_addr(1, 6, 8), 3, atop_code(ATOP_CLASS_LOAD, 0, AOP_ADD),
                         make_user(16'h4900), random_bytes());
    void'(read_line(make_addr(1, 6), 12'ha01, make_user(16'h4900)));
    wait_init();
    wait_idle();
    check(first.t_addr == first_awready, $sformatf(
          "round %0d: the atomic's AW was accepted in the first ready cycle", round));
  end
  check_counters();
endtask

// The testbench's atomic functions against worked examples, bytes in
// address order
function automatic atomic_bytes_t byte_list(byte unsigned values[$]);
  atomic_bytes_t bytes = '0;
  foreach (values[i]) bytes[i*8+:8] = values[i];
  return bytes;
endfunction

task automatic atomic_example(string what, bit [5:0] atop, int n, byte unsigned original[$],
                              byte unsigned operand[$], byte unsigned expected[$],
                              byte unsigned compare[$] = '{0});
  atomic_bytes_t result = atomic_result(atop, n, byte_list(original), byte_list(operand),
                                        byte_list(compare));
  atomic_bytes_t want = byte_list(expected);
  for (int i = n; i < BEAT_BYTES; i++) result[i*8+:8] = 8'h00;
  check(result == want, $sformatf("%s: %s of %0d bytes gives %h, expected %h", what, atop_name(
        atop), n, result[63:0], want[63:0]));
endtask

task automatic test_model_atomics();
  bit [5:0] add_le = atop_code(ATOP_CLASS_LOAD, 0, AOP_ADD);
  bit [5:0] add_be = atop_code(ATOP_CLASS_LOAD, 1, AOP_ADD);
  atomic_example("little-endian ADD", add_le, 4, '{8'hff, 8'hff, 0, 0}, '{1, 0, 0, 0},
                 '{0, 0, 8'h01, 0});
  atomic_example("big-endian ADD", add_be, 4, '{8'hff, 8'hff, 0, 0}, '{0, 0, 0, 1},
                 '{8'hff, 8'hff, 0, 8'h01});
  atomic_example("byte ADD wraps", add_le, 1, '{8'hff}, '{1}, '{0});
  atomic_example("8-byte ADD carries", add_le, 8, '{8'hff, 8'hff, 8'hff, 8'hff, 0, 0, 0, 0},
                 '{1, 0, 0, 0, 0, 0, 0, 0}, '{0, 0, 0, 0, 1, 0, 0, 0});
  atomic_example("8-byte big-endian ADD carries", add_be, 8,
                 '{0, 0, 0, 0, 8'hff, 8'hff, 8'hff, 8'hff}, '{0, 0, 0, 0, 0, 0, 0, 1},
                 '{0, 0, 0, 1, 0, 0, 0, 0});
  atomic_example("8-byte ADD wraps", atop_code(ATOP_CLASS_STORE, 0, AOP_ADD), 8,
                 '{8'hff, 8'hff, 8'hff, 8'hff, 8'hff, 8'hff, 8'hff, 8'hff},
                 '{2, 0, 0, 0, 0, 0, 0, 0}, '{1, 0, 0, 0, 0, 0, 0, 0});
  atomic_example("CLR", atop_code(ATOP_CLASS_STORE, 0, AOP_CLR), 4,
                 '{8'hf0, 8'hf0, 8'hf0, 8'hf0}, '{0, 8'hff, 0, 8'hff}, '{8'hf0, 0, 8'hf0, 0});
  atomic_example("EOR", atop_code(ATOP_CLASS_LOAD, 1, AOP_EOR), 2, '{8'h5a, 8'h0f},
                 '{8'hff, 8'h0f}, '{8'ha5, 0});
  atomic_example("SET", atop_code(ATOP_CLASS_LOAD, 0, AOP_SET), 2, '{8'h50, 8'h01},
                 '{8'h05, 8'h80}, '{8'h55, 8'h81});
  atomic_example("little-endian SMAX", atop_code(ATOP_CLASS_LOAD, 0, AOP_SMAX), 2, '{0, 8'h80},
                 '{8'hff, 8'h7f}, '{8'hff, 8'h7f});
  atomic_example("big-endian SMAX", atop_code(ATOP_CLASS_LOAD, 1, AOP_SMAX), 2, '{8'h80, 0},
                 '{0, 1}, '{0, 1});
  atomic_example("little-endian UMAX", atop_code(ATOP_CLASS_LOAD, 0, AOP_UMAX), 2, '{0, 8'h80},
                 '{8'hff, 8'h7f}, '{0, 8'h80});
  atomic_example("big-endian UMAX reads the first byte as high", atop_code(ATOP_CLASS_LOAD, 1,
                 AOP_UMAX), 2, '{8'h01, 8'h00}, '{8'h00, 8'hff}, '{8'h01, 8'h00});
  atomic_example("little-endian UMAX reads the first byte as low", atop_code(ATOP_CLASS_LOAD, 0,
                 AOP_UMAX), 2, '{8'h01, 8'h00}, '{8'h00, 8'hff}, '{8'h00, 8'hff});
  atomic_example("SMIN", atop_code(ATOP_CLASS_STORE, 0, AOP_SMIN), 8,
                 '{0, 0, 0, 0, 0, 0, 0, 8'h80}, '{1, 0, 0, 0, 0, 0, 0, 0},
                 '{0, 0, 0, 0, 0, 0, 0, 8'h80});
  atomic_example("byte SMIN", atop_code(ATOP_CLASS_STORE, 1, AOP_SMIN), 1, '{8'h7f}, '{8'hff},
                 '{8'hff});
  atomic_example("UMIN", atop_code(ATOP_CLASS_STORE, 1, AOP_UMIN), 8,
                 '{8'hff, 8'hff, 8'hff, 8'hff, 8'hff, 8'hff, 8'hff, 8'hff}, '{0, 0, 0, 0, 0, 0, 0, 0},
                 '{0, 0, 0, 0, 0, 0, 0, 0});
  atomic_example("Swap", ATOP_SWAP, 2, '{1, 2}, '{3, 4}, '{3, 4});
  atomic_example("Compare that matches", ATOP_COMPARE, 2, '{1, 2}, '{3, 4}, '{3, 4}, '{1, 2});
  atomic_example("Compare that does not", ATOP_COMPARE, 2, '{1, 2}, '{3, 4}, '{1, 2}, '{1, 3});
  check(atop_reserved(6'h32) && atop_reserved(6'h3f) && !atop_reserved(ATOP_SWAP) &&
            !atop_reserved(ATOP_COMPARE), "reserved encodings");
  check(atop_returns(6'h20) && !atop_returns(6'h1f) && atop_returns(ATOP_SWAP) &&
            !atop_returns(6'h33), "classes that return data");
endtask

// Dispatch
task automatic run_atomic_traffic_test(string name, output bit found);
  found = 1;
  case (name)
    "atomic_storm":      test_atomic_storm();
    "atomic_order":      test_atomic_order();
    "atomic_then_write": test_atomic_then_write();
    "atomic_then_read":  test_atomic_then_read();
    "atomic_then_evict": test_atomic_then_evict();
    "atomic_forward":    test_atomic_forward();
    "atomic_strobes":    test_atomic_strobes();
    "atomic_pressure":   test_atomic_pressure();
    "atomic_counter":    test_atomic_counter();
    "atomic_scrub_race": test_atomic_scrub_race();
    "atomic_ecc":        test_atomic_ecc();
    "atomic_fill_error": test_atomic_fill_error();
    "atomic_steal":      test_atomic_steal();
    "atomic_drain":      test_atomic_drain();
    "atomic_reset":      test_atomic_reset();
    default:             found = 0;
  endcase
endtask
