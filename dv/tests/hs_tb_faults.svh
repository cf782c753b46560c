// Fault, fill-error, ordering and reset tests, included in module tb

// Fault injection into the behavioural RAM models. A data row is four SECDED
// words and the low bits of the row belong to word 0, so bit 0 alone is a
// correctable error and bits 0 and 1 together an uncorrectable one.
function automatic int unsigned data_row(int unsigned set, int unsigned way, int unsigned beat);
  return ((set >> 2) * NUM_WAYS + way) * BEATS_PER_LINE + beat;
endfunction

task automatic flip_data_now(int unsigned set, int unsigned way, int unsigned beat,
                             int unsigned bit_index);
  int unsigned row = data_row(set, way, beat);
  case (set % NUM_DATA_BANKS)
    0:
    dut.u_data_array.g_bank[0].u_bank.u_ram.g_flops.mem_q[row][bit_index] =
        ~dut.u_data_array.g_bank[0].u_bank.u_ram.g_flops.mem_q[row][bit_index];
    1:
    dut.u_data_array.g_bank[1].u_bank.u_ram.g_flops.mem_q[row][bit_index] =
        ~dut.u_data_array.g_bank[1].u_bank.u_ram.g_flops.mem_q[row][bit_index];
    2:
    dut.u_data_array.g_bank[2].u_bank.u_ram.g_flops.mem_q[row][bit_index] =
        ~dut.u_data_array.g_bank[2].u_bank.u_ram.g_flops.mem_q[row][bit_index];
    default:
    dut.u_data_array.g_bank[3].u_bank.u_ram.g_flops.mem_q[row][bit_index] =
        ~dut.u_data_array.g_bank[3].u_bank.u_ram.g_flops.mem_q[row][bit_index];
  endcase
endtask

task automatic flip_data(int unsigned set, int unsigned way, int unsigned beat,
                         int unsigned bit_index);
  @(negedge clk);
  flip_data_now(set, way, beat, bit_index);
endtask

// Waits for the falling edge at which the data bank of the set queues a scrub.
// The scrub's read of the row is at least a cycle later.
task automatic wait_scrub_queued(int unsigned set);
  bit queued;
  do begin
    @(negedge clk);
    case (set % NUM_DATA_BANKS)
      0: queued = dut.u_data_array.g_bank[0].u_bank.scrub_push;
      1: queued = dut.u_data_array.g_bank[1].u_bank.scrub_push;
      2: queued = dut.u_data_array.g_bank[2].u_bank.scrub_push;
      default: queued = dut.u_data_array.g_bank[3].u_bank.scrub_push;
    endcase
  end while (!queued);
endtask

// A tag code is {overall parity, check bits, tag, valid, dirty}, way 0 in the
// low bits of the set row
localparam int unsigned TAG_BIT_DIRTY = 0;
localparam int unsigned TAG_BIT_VALID = 1;
localparam int unsigned TAG_BIT_TAG = 2;
localparam int unsigned TAG_BIT_PARITY = TAG_CODE_W - 1;

task automatic flip_tag(int unsigned set, int unsigned way, int unsigned bit_index);
  int unsigned row = set >> 1;
  int unsigned position = way * TAG_CODE_W + bit_index;
  @(negedge clk);
  if (set % NUM_TAG_BANKS == 0)
    dut.u_tag_pipe.g_bank[0].u_bank.u_tags.u_ram.g_flops.mem_q[row][position] =
        ~dut.u_tag_pipe.g_bank[0].u_bank.u_tags.u_ram.g_flops.mem_q[row][position];
  else
    dut.u_tag_pipe.g_bank[1].u_bank.u_tags.u_ram.g_flops.mem_q[row][position] =
        ~dut.u_tag_pipe.g_bank[1].u_bank.u_tags.u_ram.g_flops.mem_q[row][position];
endtask

// Single-bit faults in the data rows and tag codes of the given sets while
// traffic runs. Each row and each tag code is hit at most once, so no word
// ever holds two errors and every fault must stay invisible at the ports.
task automatic inject_random_faults(int unsigned sets[8], ref bit done);
  bit data_hit[int unsigned];
  bit tag_hit[int unsigned];
  int unsigned injected = 0;
  while (!done) begin
    int unsigned set = sets[$urandom_range(7)];
    int unsigned way = $urandom_range(NUM_WAYS - 1);
    cycles(20 + $urandom_range(60));
    if (done) break;
    if ($urandom_range(1)) begin
      int unsigned beat = $urandom_range(BEATS_PER_LINE - 1);
      int unsigned key = data_row(set, way, beat) * NUM_DATA_BANKS + set % NUM_DATA_BANKS;
      if (data_hit.exists(key)) continue;
      data_hit[key] = 1;
      flip_data(set, way, beat, $urandom_range(DATA_ROW_W - 1));
    end else begin
      int unsigned key = set * NUM_WAYS + way;
      if (tag_hit.exists(key)) continue;
      tag_hit[key] = 1;
      flip_tag(set, way, $urandom_range(TAG_CODE_W - 1));
    end
    injected++;
  end
  $display("random faults: %0d single-bit faults injected", injected);
  check(injected > 10, "faults were injected");
endtask

// Error log
function automatic bit [31:0] irq_bit(hs_err_kind_e kind);
  return 32'h1 << (int'(kind) - 1);
endfunction

// A line as memory holds it after a writeback that left out its damaged
// words: the newer data, with the older copy in word w of beat b
function automatic line_data_t with_older_word(line_data_t newer, line_data_t older, int unsigned b,
                                               int unsigned w);
  int unsigned byte0 = b * BEAT_BYTES + w * 8;
  newer[byte0*8+:64] = older[byte0*8+:64];
  return newer;
endfunction

task automatic kind_count(hs_err_kind_e kind, output int unsigned count);
  bit [31:0] value;
  reg_read(reg_err_kind_count(int'(kind)), value);
  count = value;
endtask

task automatic err_count(output int unsigned count);
  bit [31:0] value;
  reg_read(REG_ERR_COUNT, value);
  count = value;
endtask

// Checks the logged event and that the count grew by the given number, then
// clears the status bits. A negative way, beat, count, word mask or overflow
// flag is not checked.
task automatic check_error_log(string what, hs_err_kind_e kind, int unsigned source,
                               int unsigned set, int way, int beat, hs_line_t line,
                               int unsigned count_before, int events, bit check_line = 1,
                               int words = -1, int overflow = -1);
  bit [31:0] status;
  bit [31:0] info;
  bit [31:0] addr_lo;
  bit [31:0] addr_hi;
  bit [31:0] irq_status;
  int unsigned count;
  hs_addr_t addr = hs_addr_t'(line) << OFFSET_W;
  reg_read(REG_ERR_STATUS, status);
  reg_read(REG_ERR_INFO, info);
  reg_read(REG_ERR_ADDR_LO, addr_lo);
  reg_read(REG_ERR_ADDR_HI, addr_hi);
  reg_read(REG_IRQ_STATUS, irq_status);
  err_count(count);
  $display("%s: ERR_STATUS %h ERR_INFO %h ERR_ADDR %h_%h IRQ_STATUS %h ERR_COUNT %0d", what,
           status, info, addr_hi[15:0], addr_lo, irq_status, count);
  check((status & ERR_STATUS_VALID) != 0, $sformatf("%s: ERR_STATUS.VALID is set", what));
  check(info[ERR_INFO_KIND+:3] == 3'(kind), $sformatf(
        "%s: logged kind %0d, expected %0d", what, info[ERR_INFO_KIND+:3], kind));
  check(info[ERR_INFO_SOURCE+:2] == 2'(source), $sformatf(
        "%s: logged source %0d, expected %0d", what, info[ERR_INFO_SOURCE+:2], source));
  check(info[ERR_INFO_SET+:SET_W] == SET_W'(set), $sformatf(
        "%s: logged set %0d, expected %0d", what, info[ERR_INFO_SET+:SET_W], set));
  if (way >= 0)
    check(info[ERR_INFO_WAY+:WAY_W] == WAY_W'(way), $sformatf(
          "%s: logged way %0d, expected %0d", what, info[ERR_INFO_WAY+:WAY_W], way));
  if (beat >= 0)
    check(info[ERR_INFO_BEAT] == 1'(beat), $sformatf(
          "%s: logged beat %0d, expected %0d", what, info[ERR_INFO_BEAT], beat));
  if (overflow >= 0)
    check(((status & ERR_STATUS_OVERFLOW) != 0) == overflow, $sformatf(
          "%s: ERR_STATUS.OVERFLOW is %0d, expected %0d", what, (status & ERR_STATUS_OVERFLOW) != 0,
          overflow));
  if (words >= 0)
    check(info[ERR_INFO_WORDS+:WORDS_PER_BEAT] == WORDS_PER_BEAT'(words), $sformatf(
          "%s: logged words %b, expected %b", what, info[ERR_INFO_WORDS+:WORDS_PER_BEAT],
          WORDS_PER_BEAT'(words)));
  if (check_line)
    check({addr_hi[15:0], addr_lo} == addr, $sformatf(
          "%s: logged address %h, expected %h", what, {addr_hi[15:0], addr_lo}, addr));
  check((irq_status & irq_bit(kind)) != 0, $sformatf("%s: IRQ_STATUS bit of kind %0d", what, kind));
  if (events >= 0)
    check(count == count_before + events, $sformatf(
          "%s: ERR_COUNT grew by %0d, expected %0d", what, count - count_before, events));
  u_apb.write(REG_ERR_STATUS, ERR_STATUS_VALID | ERR_STATUS_OVERFLOW);
  u_apb.write(REG_IRQ_STATUS, IRQ_ERRORS);
endtask

// No event logged since count_before
task automatic check_no_error(string what, int unsigned count_before);
  bit [31:0] status;
  bit [31:0] info;
  int unsigned count;
  reg_read(REG_ERR_STATUS, status);
  reg_read(REG_ERR_INFO, info);
  err_count(count);
  check((status & ERR_STATUS_VALID) == 0 && count == count_before, $sformatf(
        "%s: nothing logged (ERR_STATUS %h, ERR_INFO %h, %0d new events)",
        what,
        status,
        info,
        count - count_before
        ));
endtask

// Position of the first commit at or after start that matches. A request
// matches at its own first commit, which for a request appended to an MSHR is
// a merged replay, and an invalidate matches whatever its replay bit.
function automatic int find_commit(int start, hs_op_e op, hs_line_t line);
  if (start < 0) return -1;
  for (int i = start; i < commit_log.size(); i++)
  if (commit_log[i].op == op && commit_log[i].line == line &&
      (op == OP_FILL_INVAL || !commit_log[i].replay || commit_log[i].merged))
    return i;
  return -1;
endfunction

function automatic hs_line_t line_at(hs_addr_t addr);
  return line_of_addr(addr);
endfunction

// Write of one whole line half with every strobe set
function automatic hs_txn write_half(hs_addr_t addr, sid_t id, bit [S_USER_W-1:0] user);
  beat_data_t data[$];
  beat_strb_t strb[$];
  data.push_back({8{$urandom()}});
  strb.push_back('1);
  return u_req.write(id, {addr[ADDR_W-1:5], 5'b0}, 0, 5, BURST_INCR, user, data, strb);
endfunction

// 64-byte write with some strobes of each half low
function automatic hs_txn write_sparse(hs_addr_t addr, sid_t id, bit [S_USER_W-1:0] user);
  beat_data_t data[$];
  beat_strb_t strb[$];
  for (int b = 0; b < BEATS_PER_LINE; b++) begin
    data.push_back({8{$urandom()}});
    strb.push_back(beat_strb_t'({8{$urandom()}}) & ~beat_strb_t'(1 << b) | beat_strb_t'(2 << b));
  end
  return u_req.write(id, {addr[ADDR_W-1:OFFSET_W], 6'b0}, 1, 5, BURST_INCR, user, data, strb);
endfunction

// A single-bit data error on a read hit is corrected and logged, and its
// scrub leaves nothing for the next read to log
task automatic test_ecc_data_ce();
  int unsigned set = 120;
  hs_addr_t line_addr = make_addr(7, set);
  hs_line_t line = line_at(line_addr);
  int way;
  int unsigned count;
  void'(read_line(line_addr, 12'h70, make_user(16'hd000)));
  wait_idle();
  way = model.find_way(line);
  check(way >= 0, "line is cached before the injection");
  for (int beat = 0; beat < BEATS_PER_LINE; beat++) begin
    err_count(count);
    flip_data(set, way, beat, (beat == 0) ? 0 : 70);
    void'(read_line(line_addr, 12'h71, make_user(16'hd000)));
    wait_idle();
    check_error_log($sformatf("data CE beat %0d", beat), ERR_DATA_CE, ERR_SRC_DATA, set, way, beat,
                    line, count, 1);
    err_count(count);
    void'(read_line(line_addr, 12'h72, make_user(16'hd000)));
    wait_idle();
    check_no_error($sformatf("read after the scrub of beat %0d", beat), count);
  end
  check_counters();
endtask

// A data array event gives the address of the line that its row held, from
// every source: a read hit, a partial write's read-modify-write, a scrub that
// finds the row worse than its read did, and a victim readout, which names the
// victim's line and not the line that replaces it
task automatic test_ecc_data_log();
  int unsigned set = 125;
  hs_addr_t line_addr = make_addr(17, set);
  hs_addr_t other_addr = make_addr(18, set);
  hs_line_t line = line_at(line_addr);
  int way;
  int unsigned count;
  int unsigned ue_count;
  int unsigned ue_after;
  bit [31:0] status;
  reg_write(reg_part(1), 32'h0000_0001);
  void'(write_line(line_addr, 12'h79, make_user(16'hd010, 1)));
  wait_idle();
  way = model.find_way(line);
  check(way == 0, "line is in way 0 for the error log test");

  // Read hit
  err_count(count);
  flip_data(set, way, 1, 9);
  void'(read_line(line_addr, 12'h7a, make_user(16'hd010)));
  wait_idle();
  check_error_log("data CE on a read hit", ERR_DATA_CE, ERR_SRC_DATA, set, way, 1, line, count, 1);

  // Partial write, corrected in the merge
  err_count(count);
  flip_data(set, way, 0, 100);
  void'(write_bytes(line_addr + 8, 3, 12'h7c, make_user(16'hd010)));
  wait_idle();
  check_error_log("data CE under a partial write", ERR_DATA_CE, ERR_SRC_DATA, set, way, 0, line,
                  count, 1);

  // Scrub: the read logs the single-bit error, a second flip in the same word
  // lands before the scrub's read, and the scrub reports the double-bit
  // error. The log keeps the read's event, so the scrub's shows in its
  // kind's count, its interrupt bit and OVERFLOW.
  err_count(count);
  kind_count(ERR_DATA_UE, ue_count);
  flip_data(set, way, 1, 0);
  void'(read_line(line_addr, 12'h7d, make_user(16'hd010)));
  wait_scrub_queued(set);
  flip_data_now(set, way, 1, 1);
  sb.damage(line, 1, 0);
  wait_idle();
  cycles(20);
  reg_read(REG_ERR_STATUS, status);
  check((status & ERR_STATUS_OVERFLOW) != 0, "data UE found by a scrub: OVERFLOW is set");
  reg_read(REG_IRQ_STATUS, status);
  check((status & irq_bit(ERR_DATA_UE)) != 0, "data UE found by a scrub: its IRQ_STATUS bit");
  kind_count(ERR_DATA_UE, ue_after);
  check(ue_after == ue_count + 1, "data UE found by a scrub: counted as DATA_UE");
  check_error_log("data UE found by a scrub", ERR_DATA_CE, ERR_SRC_DATA, set, way, 1, line, count,
                  2, 1, 1);
  void'(write_half(line_addr + 32, 12'h7e, make_user(16'hd010)));
  wait_idle();
  check(sb.poison[line] == '0, "the full-row write replaced the row the scrub left");

  // Victim readouts, correctable and then uncorrectable
  err_count(count);
  flip_data(set, way, 0, 5);
  void'(read_line(other_addr, 12'h7b, make_user(16'hd011, 1)));
  wait_idle();
  check_error_log("data CE on a victim readout", ERR_DATA_CE, ERR_SRC_DATA, set, way, 0, line,
                  count, 1);
  void'(write_line(line_addr, 12'h79, make_user(16'hd010, 1)));
  wait_idle();
  check(model.find_way(line) == way, "line is back in its way");
  err_count(count);
  flip_data(set, way, 0, 0);
  flip_data(set, way, 0, 1);
  sb.damage(line, 0, 0);
  void'(read_line(other_addr, 12'h7f, make_user(16'hd011, 1)));
  wait_idle();
  check_error_log("data UE on a victim readout", ERR_DATA_UE, ERR_SRC_DATA, set, way, 0, line,
                  count, 1);
  check_counters();
endtask

// A single-bit error followed at once by a write of the same row, and by an
// eviction and refill of the way; the newer data must survive the scrub
task automatic test_ecc_ce_write();
  reg_write(reg_part(1), 32'h0000_0001);
  for (int round = 0; round < 6; round++) begin
    int unsigned set = 130 + round;
    hs_addr_t line_addr = make_addr(3, set);
    hs_line_t line = line_at(line_addr);
    int way;
    void'(write_line(line_addr, 12'h73, make_user(16'hd100, 1)));
    wait_idle();
    way = model.find_way(line);
    flip_data(set, way, round % 2, 3 + round);
    void'(read_line(line_addr, 12'h74, make_user(16'hd100, 1)));
    case (round / 2)
      0: void'(write_line(line_addr, 12'h75, make_user(16'hd100, 1)));
      1: void'(write_bytes(line_addr + 32 * (round % 2) + 8, 3, 12'h75, make_user(16'hd100, 1)));
      default: begin
        // Evict the dirty line through the one-way partition and refill it
        void'(read_line(make_addr(4, set), 12'h75, make_user(16'hd101, 1)));
        void'(read_line(make_addr(4, set), 12'h76, make_user(16'hd101, 1)));
      end
    endcase
    cycles(round);
    void'(read_line(line_addr, 12'h77, make_user(16'hd100, 1)));
    wait_idle();
    void'(read_line(line_addr, 12'h78, make_user(16'hd100, 1)));
    wait_idle();
  end
  u_apb.write(REG_ERR_STATUS, ERR_STATUS_VALID | ERR_STATUS_OVERFLOW);
  check_counters();
endtask

// Double-bit data errors: SLVERR on the read beat, a partial write of the
// row refused, and a whole-row write that replaces it
task automatic test_ecc_data_ue();
  int unsigned set = 140;
  hs_addr_t line_addr = make_addr(9, set);
  hs_line_t line = line_at(line_addr);
  int way;
  int unsigned count;
  hs_txn t;
  void'(read_line(line_addr, 12'h80, make_user(16'hd200)));
  wait_idle();
  way = model.find_way(line);
  flip_data(set, way, 0, 0);
  flip_data(set, way, 0, 1);
  sb.damage(line, 0, 0);

  // Read: SLVERR on the beat from the damaged half only
  err_count(count);
  t = read_line(line_addr, 12'h81, make_user(16'hd200));
  wait_idle();
  check_error_log("data UE on a read", ERR_DATA_UE, ERR_SRC_DATA, set, way, 0, line, count, 1);

  // Partial write of the damaged half: SLVERR, nothing written
  err_count(count);
  t = write_bytes(line_addr + 8, 3, 12'h82, make_user(16'hd200));
  wait_idle();
  check(t.expect_error, "the partial write of the damaged row expects SLVERR");
  check_error_log("data UE under a partial write", ERR_DATA_UE, ERR_SRC_DATA, set, way, 0, line,
                  count, 1);

  // Partial write of both halves: the good half is written
  err_count(count);
  t = write_sparse(line_addr, 12'h83, make_user(16'hd200));
  void'(read_half(line_addr + 32, 12'h84, make_user(16'hd200)));
  wait_idle();
  check_error_log("data UE under a two-half write", ERR_DATA_UE, ERR_SRC_DATA, set, way, 0, line,
                  count, 1);

  // Every strobe of the damaged half: the row is replaced
  err_count(count);
  void'(write_half(line_addr, 12'h85, make_user(16'hd200)));
  wait_idle();
  void'(read_line(line_addr, 12'h86, make_user(16'hd200)));
  wait_idle();
  check(sb.poison[line] == '0, "the full-row write replaced the damaged row");
  check_no_error("read after the damaged row was replaced", count);
  check_counters();
endtask

// A dirty victim with a double-bit error in one word is written back with
// that word's strobes low, and a forward from its WBB entry answers SLVERR on
// the damaged beat
task automatic test_ecc_poison_victim();
  reg_write(reg_part(1), 32'h0000_0001);
  for (int round = 0; round < 2; round++) begin
    int unsigned set = 150 + round;
    hs_addr_t line_addr = make_addr(5, set);
    hs_line_t line = line_at(line_addr);
    int unsigned count;
    int unsigned writebacks = sb.writebacks_checked;
    int way;
    line_data_t newer;
    void'(write_line(line_addr, 12'h90, make_user(16'hd300, 1)));
    wait_idle();
    newer = sb.get_image(line);
    way = model.find_way(line);
    check(way == 0 && model.is_dirty(line), "line is dirty in way 0");
    flip_data(set, way, 1, 0);
    flip_data(set, way, 1, 1);
    sb.damage(line, 1, 0);
    err_count(count);
    // The second round keeps the writeback's AW waiting so that the read of
    // the victim finds its WBB entry and is forwarded
    if (round == 1) u_mem.awready_pct = 0;
    void'(read_line(make_addr(6, set), 12'h91, make_user(16'hd301, 1)));
    if (round == 1) begin
      while (find_commit(0, OP_READ, line_at(make_addr(6, set))) < 0) @(posedge clk);
      void'(read_line(line_addr, 12'h92, make_user(16'hd300)));
      while (find_commit(0, OP_READ, line) < 0) @(posedge clk);
      cycles(30);
      u_mem.awready_pct = 100;
    end
    wait_idle();
    check(sb.writebacks_checked == writebacks + 1, "the poisoned victim was written back once");
    check(mem.read(line) == with_older_word(newer, init_line(line), 1, 0),
          "memory takes the good words and keeps its older copy of the damaged one");
    // A forward that fails also logs the failed fill, after the data error
    // that the log keeps
    check_error_log($sformatf("poisoned victim, round %0d", round), ERR_DATA_UE, ERR_SRC_DATA, set,
                    way, 1, line, count, (round == 0) ? 1 : 2, 1, 1);
    void'(read_line(line_addr, 12'h93, make_user(16'hd300)));
    wait_idle();
  end
  check_counters();
endtask

// Tag errors: a correctable one is corrected, logged and scrubbed; on the
// valid, dirty and parity bits as well
task automatic test_ecc_tag_ce();
  int unsigned set = 160;
  hs_addr_t dirty_addr = make_addr(11, set);
  hs_addr_t clean_addr = make_addr(12, set);
  hs_line_t dirty_line = line_at(dirty_addr);
  hs_line_t clean_line = line_at(clean_addr);
  int dirty_way;
  int clean_way;
  int unsigned count;
  int unsigned writebacks;
  int unsigned bits[4] = '{TAG_BIT_TAG, TAG_BIT_TAG + 5, TAG_BIT_VALID, TAG_BIT_PARITY};
  reg_write(reg_part(1), 32'h0000_0001);
  void'(write_line(dirty_addr, 12'ha0, make_user(16'hd400, 1)));
  void'(read_line(clean_addr, 12'ha1, make_user(16'hd400, 2)));
  wait_idle();
  dirty_way = model.find_way(dirty_line);
  clean_way = model.find_way(clean_line);
  check(dirty_way == 0 && clean_way > 0, "lines placed for the tag test");

  foreach (bits[i]) begin
    int way = (i % 2) ? clean_way : dirty_way;
    hs_line_t line = (i % 2) ? clean_line : dirty_line;
    err_count(count);
    flip_tag(set, way, bits[i]);
    void'(read_line((i % 2) ? clean_addr : dirty_addr, 12'ha2, make_user(16'hd400)));
    wait_idle();
    check(last_commit.outcome == OUT_HIT, $sformatf("read hits through tag bit %0d", bits[i]));
    check_error_log($sformatf("tag CE bit %0d", bits[i]), ERR_TAG_CE, ERR_SRC_TAG, set, way, -1,
                    line, count, 1);
    err_count(count);
    void'(read_line(clean_addr, 12'ha3, make_user(16'hd400)));
    void'(read_line(dirty_addr, 12'ha3, make_user(16'hd400)));
    wait_idle();
    check_no_error($sformatf("reads after the tag scrub of bit %0d", bits[i]), count);
  end

  // The dirty bit: corrected, so the eviction still writes the line back
  writebacks = sb.writebacks_checked;
  err_count(count);
  flip_tag(set, dirty_way, TAG_BIT_DIRTY);
  void'(read_line(make_addr(13, set), 12'ha4, make_user(16'hd401, 1)));
  wait_idle();
  check(sb.writebacks_checked == writebacks + 1, "the dirty victim was written back");
  check(mem.read(dirty_line) == sb.get_image(dirty_line), "memory holds the dirty line's data");
  check_error_log("tag CE on the dirty bit", ERR_TAG_CE, ERR_SRC_TAG, set, dirty_way, -1,
                  dirty_line, count, 1, 0);
  check_counters();
endtask

// An uncorrectable tag on a dirty line: the way never matches, is never a
// victim and is never written back, and a miss in its set gets SLVERR
task automatic test_ecc_tag_ue();
  int unsigned set = 170;
  hs_addr_t damaged_addr = make_addr(21, set);
  hs_addr_t other_addr = make_addr(22, set);
  hs_line_t damaged_line = line_at(damaged_addr);
  int damaged_way;
  int unsigned count;
  int unsigned writes0;
  hs_txn t[$];
  void'(read_line(other_addr, 12'hb0, make_user(16'hd500)));
  void'(write_line(damaged_addr, 12'hb1, make_user(16'hd500)));
  wait_idle();
  damaged_way = model.find_way(damaged_line);
  check(damaged_way >= 0 && model.is_dirty(damaged_line), "damaged line is dirty in the cache");
  flip_tag(set, damaged_way, TAG_BIT_TAG);
  flip_tag(set, damaged_way, TAG_BIT_TAG + 1);
  model.inject_tag_ue(set, damaged_way);
  writes0 = u_mem.writes_accepted;

  err_count(count);
  t.push_back(read_line(damaged_addr, 12'hb2, make_user(16'hd500)));
  wait_idle();
  check(last_commit.outcome == OUT_NOALLOC && last_commit.resp == RESP_SLVERR,
        "read of the damaged line: NOALLOC with SLVERR");
  check_error_log("tag UE", ERR_TAG_UE, ERR_SRC_TAG, set, damaged_way, -1, damaged_line, count, 1,
                  0);

  // Misses of other lines in the set, reads and writes, with and without a
  // predicted bypass; and hits of the good way
  t.push_back(read_line(make_addr(23, set), 12'hb3, make_user(16'hd500)));
  t.push_back(write_line(make_addr(24, set), 12'hb4, make_user(16'hd500)));
  t.push_back(write_bytes(make_addr(25, set, 16), 3, 12'hb5, make_user(16'hd500)));
  t.push_back(read_line(other_addr, 12'hb6, make_user(16'hd500)));
  t.push_back(write_bytes(other_addr + 40, 2, 12'hb7, make_user(16'hd500)));
  wait_idle();
  reg_write(reg_pol(0, POL_T_BYPASS), 32'hffff_f000);
  t.push_back(read_line(make_addr(26, set), 12'hb8, make_user(16'hd500)));
  t.push_back(read_line(make_addr(26, set + 2), 12'hb8, make_user(16'hd500)));
  wait_idle();
  for (int i = 0; i < 4; i++)
    void'(read_line(make_addr(30 + i, set), 12'hb9, make_user(16'hd500, $urandom_range(3))));
  wait_idle();

  check(u_mem.writes_accepted == writes0, $sformatf(
        "no write reached memory after the damage (%0d did)", u_mem.writes_accepted - writes0));
  check(!mem.lines.exists(damaged_line), "the damaged line was never written back");
  check(t[1].expect_error && t[2].expect_error && t[3].expect_error,
        "misses in the damaged set were answered SLVERR");
  check(!t[4].expect_error && !t[5].expect_error, "the good way of the damaged set still hits");
  check_counters();
endtask

// Fill errors on the first beat and on the second beat only, for a read that
// allocates, a bypassed read, half-line reads and a partial write, each
// followed a few cycles later by a read of the same line. That read waits for
// the MSHR and misses after the invalidate, or is merged and shares the
// error.
task automatic test_fill_error();
  typedef enum int {
    FILL_READ,
    FILL_HALF0,
    FILL_HALF1,
    FILL_WRITE,
    FILL_BYPASS
  } fill_case_e;
  int unsigned count;
  for (int k = 0; k < 10; k++) begin
    fill_case_e kind = fill_case_e'(k / 2);
    int unsigned failing_beat = k % 2;
    int unsigned set = 200 + k;
    hs_addr_t line_addr = make_addr(40 + k, set);
    hs_line_t line = line_at(line_addr);
    int start = commit_log.size();
    int primary;
    int follow;
    int inval;
    hs_txn t;
    hs_txn second;
    if (kind == FILL_BYPASS && failing_beat == 0)
      for (int p = 0; p < NUM_POLICIES; p++) reg_write(reg_pol(p, POL_T_BYPASS), 32'hffff_f000);
    u_mem.fail_resp = (k % 3 == 0) ? RESP_DECERR : RESP_SLVERR;
    u_mem.fail_next_read[line] = BEATS_PER_LINE'(1 << failing_beat);
    err_count(count);
    case (kind)
      FILL_HALF0: t = read_half(line_addr, 12'hc0, make_user(16'hd600));
      FILL_HALF1: t = read_half(line_addr + 32, 12'hc0, make_user(16'hd600));
      FILL_WRITE: t = write_bytes(line_addr + 8, 3, 12'hc0, make_user(16'hd600));
      default: t = read_line(line_addr, 12'hc0, make_user(16'hd600));
    endcase
    cycles(1 + k % 4);
    second = read_line(line_addr, 12'hc1, make_user(16'hd600));
    wait_idle();
    check(!u_mem.fail_next_read.exists(line), $sformatf("case %0d: the fetch was failed", k));
    check(t.expect_error || t.error_half != '0, $sformatf("case %0d: an error is expected", k));
    primary = find_commit(start, t.is_write ? OP_WRITE : OP_READ, line);
    follow  = find_commit(primary + 1, OP_READ, line);
    inval   = find_commit(start, OP_FILL_INVAL, line);
    check(primary >= 0 && follow > primary, $sformatf("case %0d: both accesses committed", k));
    if (kind == FILL_BYPASS) begin
      check(primary >= 0 && commit_log[primary].outcome == OUT_BYPASS, $sformatf(
            "case %0d: the read was bypassed", k));
      check(inval < 0, $sformatf("case %0d: no invalidate after a bypassed fill", k));
    end else if (follow >= 0 && commit_log[follow].from_fill) begin
      // Appended to the MSHR before the fill, the second read is one of the
      // fill's targets and completes with SLVERR ahead of the invalidate
      check(commit_log[follow].resp == RESP_SLVERR && commit_log[follow].outcome == OUT_NOALLOC &&
            inval > follow, $sformatf(
            "case %0d: the second read is an error completion before the invalidate (%0d, %0d, %0d)",
            k,
            primary,
            follow,
            inval
            ));
    end else begin
      check(inval > primary && follow > inval, $sformatf(
            "case %0d: the second read commits after the invalidate (%0d, %0d, %0d)",
            k,
            primary,
            inval,
            follow
            ));
      check(follow >= 0 && commit_log[follow].outcome != OUT_HIT, $sformatf(
            "case %0d: the second read misses", k));
      check(inval >= 0 && second.t_addr < commit_cycle[inval], $sformatf(
            "case %0d: the second read arrived before the invalidate", k));
    end
    check_error_log($sformatf("fill error case %0d", k), ERR_FILL, ERR_SRC_MSHR, set, -1, -1, line,
                    count, 1);
    if (kind == FILL_BYPASS && failing_beat == 1) reg_write(reg_pol(0, POL_T_BYPASS), 32'd96);
  end
  check_counters();
endtask

// Write-around of L0 behind the writeback of its dirty copy: the older
// writeback must reach memory first, whatever order B comes back in
task automatic test_writearound_order();
  reg_write(reg_part(1), 32'h0000_0001);
  reg_write(reg_part(4), 32'h0000_0000);
  u_mem.reorder = 1;
  for (int round = 0; round < 8; round++) begin
    int unsigned set = 220 + round;
    hs_addr_t l0 = make_addr(1, set);
    hs_addr_t l1 = make_addr(2, set);
    int start;
    int evict;
    int around;
    void'(write_line(l0, 12'he0, make_user(16'hd700, 1)));
    wait_idle();
    start = commit_log.size();
    u_mem.slow_writes = 1;
    u_mem.slow_write_latency = 200;
    void'(write_line(l1, 12'he1, make_user(16'hd700, 1)));
    cycles(round % 4);
    if (round < 4) void'(write_bytes(l0 + 8 * round, 3, 12'he2, make_user(16'hd700, 4)));
    else void'(write_line(l0, 12'he2, make_user(16'hd700, 4)));
    wait_idle();
    evict  = find_commit(start, OP_WRITE, line_at(l1));
    around = find_commit(start, OP_WRITE, line_at(l0));
    check(
        evict >= 0 && commit_log[evict].outcome == OUT_MISS &&
              commit_log[evict].victim_dirty && commit_log[evict].victim_line == line_at(
        l0), $sformatf("round %0d: L1 evicts dirty L0", round));
    check(around > evict && commit_log[around].outcome == OUT_NOALLOC, $sformatf(
          "round %0d: L0 is written around after the eviction", round));
    check(mem.read(line_at(l0)) == sb.get_image(line_at(l0)), $sformatf(
          "round %0d: memory holds the write-around's data for L0", round));
    begin
      longint older_b = -1;
      longint newer_aw = -1;
      foreach (u_mem.write_log[i])
      if (u_mem.write_log[i].line == line_at(
              l0
          ) && u_mem.write_log[i].aw_cycle > commit_cycle[evict]) begin
        if (older_b < 0) older_b = u_mem.write_log[i].b_cycle;
        else if (newer_aw < 0) newer_aw = u_mem.write_log[i].aw_cycle;
      end
      $display("writearound_order round %0d: older B at %0d, write-around AW at %0d", round,
               older_b, newer_aw);
      check(older_b >= 0 && newer_aw > older_b, $sformatf(
            "round %0d: the write-around's AW waits for the older writeback's B", round));
    end
  end
  check(sb.writebacks_checked >= 16, $sformatf("%0d writebacks checked", sb.writebacks_checked));
endtask

// The first read and write after a reset are each taken in the first cycle
// that their address channel is ready
task automatic check_first_ready(int round, hs_txn read, hs_txn write);
  check(first_arready >= 0 && read.t_addr == first_arready, $sformatf(
        "round %0d: AR accepted in the first ready cycle (%0d, ready at %0d)", round, read.t_addr,
        first_arready));
  check(first_awready >= 0 && write.t_addr == first_awready, $sformatf(
        "round %0d: AW accepted in the first ready cycle (%0d, ready at %0d)", round,
        write.t_addr, first_awready));
endtask

// An access in the first cycle after the initialisation walk, with AR and AW
// offered all through the walk; once after a plain reset and once after a
// reset that cut a walk short
task automatic test_reset_first_access();
  set_backpressure(0);
  for (int round = 0; round < 4; round++) begin
    hs_txn reads [$];
    hs_txn writes[$];
    for (int i = 0; i < 200; i++)
    void'(random_burst(
        $urandom_range(
            1
        ),
        make_addr(
            $urandom_range(20), $urandom_range(15)
        ),
        sid_t'($urandom_range(
            7
        )),
        make_user(
            16'hd800
        ),
        0
    ));
    cycles(100 + $urandom_range(300));
    u_req.flush();
    apply_reset($urandom_range(1, 10));
    if (round % 2 == 1) begin
      bit [31:0] status;
      cycles(20 + $urandom_range(200));
      reg_read(REG_STATUS, status);
      check(!status[STATUS_INIT_DONE], "the second reset lands inside the walk");
      apply_reset($urandom_range(1, 10));
    end
    check(!s_arready && !s_awready, "address channels are not ready after reset");
    reads.push_back(read_line(make_addr(1, round), 12'h60, make_user(16'hd801)));
    writes.push_back(write_line(make_addr(2, NUM_SETS - 1 - round), 12'h61, make_user(16'hd801)));
    reads.push_back(read_line(make_addr(2, NUM_SETS - 1 - round), 12'h62, make_user(16'hd801)));
    writes.push_back(write_bytes(make_addr(1, round, 8), 3, 12'h63, make_user(16'hd801)));
    wait_init();
    wait_idle();
    check_first_ready(round, reads[0], writes[0]);
  end
  check_counters();
endtask

// Reprogramming under traffic, each drain started while fills and
// writebacks are in flight at the memory
task automatic test_reprogram_inflight();
  int unsigned drains = 0;
  int unsigned in_flight = 0;
  bit [31:0] epoch0;
  bit [31:0] epoch;
  bit done = 0;
  u_mem.read_latency = 120;
  u_mem.write_latency = 120;
  u_mem.jitter = 40;
  u_mem.reorder = 1;
  u_mem.read_error_pct = 3;
  set_backpressure(5);
  reg_write(reg_part(1), 32'h0000_0003);
  reg_write(reg_part(2), 32'h0000_0100);
  reg_read(REG_EPOCH, epoch0);
  fork
    begin
      for (int i = 0; i < 1500; i++) begin
        hs_addr_t addr = make_addr(
            $urandom_range(24), $urandom_range(15) * (SAMPLER_STRIDE / 2) + $urandom_range(1)
        );
        void'(random_burst(
            $urandom_range(
                99
            ) < 45,
            addr,
            sid_t'($urandom_range(
                15
            )),
            make_user(
                16'he000 + $urandom_range(7), $urandom_range(3)
            ),
            0
        ));
        wait_transfers(40);
      end
      done = 1;
    end
    while (!done) begin
      int waited = 0;
      cycles(150 + $urandom_range(150));
      while (!(u_mem.reads.size() > 0 && (u_mem.writes.size() + u_mem.responses.size()) > 0) &&
             waited < 2000 && !done) begin
        @(posedge clk);
        waited++;
      end
      if (done) break;
      if (u_mem.reads.size() > 0 && (u_mem.writes.size() + u_mem.responses.size()) > 0) in_flight++;
      case (drains % 6)
        0: reg_write(reg_part($urandom_range(3)), 32'($urandom_range(16'hffff)) & 32'hfff0);
        1: reg_write(REG_CTRL, 32'($urandom_range(1)));
        2: reg_write(reg_pol(0, POL_T_BYPASS), 32'($urandom_range(60)) - 32'd20);
        3: write_random_feature();
        4: reg_write(reg_pol(0, POL_TAU_INS), 32'($urandom()) & 32'h001f_1f1f);
        default: reg_write(reg_pol(0, POL_SAMPLE_OFFSET), 32'($urandom_range(NUM_SETS - 1)));
      endcase
      drains++;
    end
  join
  wait_idle();
  reg_read(REG_EPOCH, epoch);
  $display("reprogram_inflight: %0d drains, %0d with fills and writebacks at memory", drains,
           in_flight);
  check(epoch - epoch0 == drains, $sformatf(
        "EPOCH advanced by %0d for %0d drains", epoch - epoch0, drains));
  check(in_flight * 4 >= drains * 3 && drains >= 8, "drains started with traffic in flight");
  check_counters();
  model.check_permutations();
endtask

// Random traffic with tag errors and fill errors while the data banks' queues
// run full. Each tag bank sends all its work to one of its two data banks, the
// requester keeps many transfers outstanding, and memory answers slowly, out
// of order and with read and write errors. Between phases one set at a time
// takes an uncorrectable tag, so its misses answer SLVERR from then on, and
// the other sets take single-bit faults in mid-traffic. R is back-pressured
// only lightly, because a held R channel holds RDB rows and so takes work
// away from the data banks.
task automatic test_random_pressure(int unsigned count = 2400, int unsigned phases = 4);
  localparam int unsigned HOT_SETS = 12;
  int unsigned sets[HOT_SETS];
  int unsigned fault_sets[8];
  int unsigned ue_sets[$];
  int unsigned full_cycles = 0;
  int unsigned busy_cycles = 0;
  int unsigned start = commit_log.size();
  int unsigned invals = 0;
  int unsigned tag_errors = 0;

  // Set 4i+2 is tag bank 0's data bank 2, and 4i+1 tag bank 1's data bank 1
  for (int i = 0; i < HOT_SETS; i++)
    sets[i] = 4 * ((i * 53 + 7) % (NUM_SETS / 4)) + ((i % 2) ? 1 : 2);
  for (int i = 0; i < HOT_SETS; i++) begin
    if (i % 4 == 0 && ue_sets.size() < phases - 1) ue_sets.push_back(sets[i]);
    else if (i - ue_sets.size() < 8) fault_sets[i-ue_sets.size()] = sets[i];
  end

  u_mem.reorder = 1;
  u_mem.jitter = 40;
  u_mem.read_error_pct = 5;
  u_mem.write_error_pct = 5;
  set_backpressure(10);
  u_req.addr_gap_pct = 0;
  u_req.data_gap_pct = 0;
  u_req.rready_pct = 90;
  u_mem.rgap_pct = 30;
  reg_write(reg_part(1), 32'h0000_00f0);
  reg_write(reg_part(2), 32'h0000_0001);
  reg_write(reg_part(3), 32'h0000_0000);

  for (int phase = 0; phase < phases; phase++) begin
    bit done = 0;

    // Uncorrectable tag in a quiet set, once the invalidates of failed fills
    // have committed
    if (phase > 0) begin
      int unsigned set = ue_sets[phase-1];
      int unsigned way = $urandom_range(NUM_WAYS - 1);
      wait_idle();
      cycles(20);
      flip_tag(set, way, TAG_BIT_TAG);
      flip_tag(set, way, TAG_BIT_TAG + 1);
      model.inject_tag_ue(set, way);
      $display("random_pressure: uncorrectable tag in set %0d way %0d", set, way);
    end

    fork
      begin
        for (int i = 0; i < count / phases; i++) begin
          hs_addr_t addr = make_addr($urandom_range(20), sets[$urandom_range(HOT_SETS - 1)]);
          sid_t id = sid_t'($urandom_range(15));
          bit [S_USER_W-1:0] user = make_user(
              16'h6000 + $urandom_range(7) * 16'h0111,
              ($urandom_range(9) < 8) ? 0 : $urandom_range(3)
          );
          int unsigned kind = $urandom_range(99);
          if (kind < 50) void'(read_line(addr, id, user));
          else if (kind < 70) void'(write_line(addr, id, user));
          else void'(random_burst(kind < 85, addr, id, user, 2));
          wait_transfers(96);
        end
        done = 1;
      end
      inject_random_faults(fault_sets, done);

      // Cycles in which a tag bank had no credit left for its busy data bank
      while (!done) begin
        @(posedge clk);
        busy_cycles++;
        if (dut.u_tag_pipe.g_bank[0].u_bank.credit_q[1] == '0 ||
            dut.u_tag_pipe.g_bank[1].u_bank.credit_q[0] == '0)
          full_cycles++;
      end
    join
  end
  wait_idle();
  cycles(20);

  for (int i = start; i < commit_log.size(); i++) begin
    if (commit_log[i].op == OP_FILL_INVAL) invals++;
    else if (commit_log[i].outcome == OUT_NOALLOC && commit_log[i].resp == RESP_SLVERR)
      tag_errors++;
  end
  $display(
      "random_pressure: %0d of %0d cycles with a data queue out of credits, %0d tag-error commits, %0d invalidates",
      full_cycles, busy_cycles, tag_errors, invals);
  check(full_cycles * 4 >= busy_cycles, "a data queue was out of credits for a quarter of the run");
  check(tag_errors > 0, "accesses met an uncorrectable tag");
  check(invals > 0, "failed fills invalidated their ways");
  check_counters();
  model.check_permutations();
endtask

// Dispatch
task automatic run_fault_test(string name, output bit found);
  found = 1;
  case (name)
    "random_pressure":    test_random_pressure();
    "reprogram_inflight": test_reprogram_inflight();
    "reset_first_access": test_reset_first_access();
    "ecc_data_ce":        test_ecc_data_ce();
    "ecc_data_log":       test_ecc_data_log();
    "ecc_ce_write":       test_ecc_ce_write();
    "ecc_data_ue":        test_ecc_data_ue();
    "ecc_poison_victim":  test_ecc_poison_victim();
    "ecc_tag_ce":         test_ecc_tag_ce();
    "ecc_tag_ue":         test_ecc_tag_ue();
    "fill_error":         test_fill_error();
    "writearound_order":  test_writearound_order();
    default:              found = 0;
  endcase
endtask
