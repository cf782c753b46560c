// Damaged 64-bit words of dirty lines and error counting, included in module tb

localparam int unsigned CODE_WORD_W = WORD_W + WORD_ECC_W;
localparam int unsigned LINE_WORDS = BEATS_PER_LINE * WORDS_PER_BEAT;

// Two flipped bits in each given word of one beat of a way's row, and the
// scoreboard told of the damage
task automatic damage_words(hs_line_t line, int unsigned set, int unsigned way, int unsigned beat,
                            bit [WORDS_PER_BEAT-1:0] words);
  @(negedge clk);
  for (int w = 0; w < WORDS_PER_BEAT; w++)
  if (words[w]) begin
    flip_data_now(set, way, beat, w * CODE_WORD_W);
    flip_data_now(set, way, beat, w * CODE_WORD_W + 1);
    sb.damage(line, beat, w);
  end
endtask

// Error counters: the total and one per kind
typedef struct {
  int unsigned total;
  int unsigned kind[8];
} err_counts_t;

task automatic read_err_counts(output err_counts_t counts);
  bit [31:0] value;
  reg_read(REG_ERR_COUNT, value);
  counts.total = value;
  counts.kind[0] = 0;
  for (int k = 1; k < 8; k++) begin
    reg_read(reg_err_kind_count(k), value);
    counts.kind[k] = value;
  end
endtask

// Each kind's counter grew by its number of events, the total by their sum,
// and every kind with an event has its interrupt bit
task automatic check_err_counts(string what, err_counts_t earlier, int unsigned events[8]);
  err_counts_t later;
  bit [31:0] irq_status;
  int unsigned sum = 0;
  read_err_counts(later);
  reg_read(REG_IRQ_STATUS, irq_status);
  for (int k = 1; k < 8; k++) begin
    sum += events[k];
    check(later.kind[k] - earlier.kind[k] == events[k], $sformatf(
          "%s: ERR_KIND_COUNT[%0d] grew by %0d, expected %0d", what, k,
          later.kind[k] - earlier.kind[k], events[k]));
    if (events[k] > 0)
      check((irq_status & irq_bit(hs_err_kind_e'(k))) != 0, $sformatf(
            "%s: IRQ_STATUS bit of kind %0d is set", what, k));
  end
  check(later.total - earlier.total == sum, $sformatf(
        "%s: ERR_COUNT grew by %0d, expected %0d", what, later.total - earlier.total, sum));
endtask

// Memory's copy of a line, word by word: each damaged word as memory held
// it before, every other word as the cache held it
task automatic check_memory_words(string what, hs_line_t line, line_data_t newer,
                                  line_data_t older, bit [LINE_WORDS-1:0] damaged);
  line_data_t now = mem.read(line);
  for (int w = 0; w < LINE_WORDS; w++) begin
    bit [WORD_W-1:0] expected = damaged[w] ? older[w*WORD_W+:WORD_W] : newer[w*WORD_W+:WORD_W];
    check(now[w*WORD_W+:WORD_W] == expected, $sformatf(
          "%s: memory word %0d is %h, expected %h (%s)", what, w, now[w*WORD_W+:WORD_W], expected,
          damaged[w] ? "damaged, older copy" : "good, the cache's data"));
  end
endtask

// Damage patterns: words of beat 0 and of beat 1
typedef struct {
  bit [WORDS_PER_BEAT-1:0] beat0;
  bit [WORDS_PER_BEAT-1:0] beat1;
} damage_t;

function automatic void damage_patterns(ref damage_t patterns[$]);
  patterns.delete();
  patterns.push_back('{4'b0100, 4'b0000});
  patterns.push_back('{4'b0000, 4'b0010});
  patterns.push_back('{4'b1001, 4'b0000});
  patterns.push_back('{4'b0010, 4'b0100});
  patterns.push_back('{4'b0000, 4'b1111});
  patterns.push_back('{4'b1111, 4'b1000});
endfunction

typedef enum int {
  WORDS_EVICT,
  WORDS_CLEAN,
  WORDS_CINV,
  WORDS_FLUSH,
  WORDS_FORWARD
} words_op_e;

// One dirty line in way 0 of a one-way partition, damaged in the pattern's
// words, then evicted, cleaned, cleaned and invalidated, flushed, or evicted
// with its AW held so that a read of it is forwarded from its WBB entry.
// Memory is checked word by word, the readout logs one DATA_UE per damaged
// beat, and the line reads back as the specification's table says.
task automatic words_case(words_op_e op, int unsigned set, damage_t pattern);
  hs_addr_t addr = make_addr(60, set);
  hs_addr_t other = make_addr(61, set);
  hs_line_t line = line_at(addr);
  bit [LINE_WORDS-1:0] words = {pattern.beat1, pattern.beat0};
  int unsigned damaged_beats = int'(pattern.beat0 != 0) + int'(pattern.beat1 != 0);
  int unsigned events[8] = '{default: 0};
  int first_beat = (pattern.beat0 != 0) ? 0 : 1;
  string what = $sformatf("%s of set %0d, damaged words %h", op.name(), set, words);
  line_data_t newer;
  line_data_t older;
  err_counts_t earlier;
  int unsigned writebacks;
  bit error;
  bit [31:0] status;
  hs_txn forwarded;

  void'(write_line(addr, 12'h3a0, make_user(16'hfa00, 1)));
  wait_idle();
  check(model.find_way(line) == 0 && model.is_dirty(line), $sformatf(
        "%s: the line is dirty in way 0", what));
  newer = sb.get_image(line);
  older = mem.read(line);
  if (pattern.beat0 != 0) damage_words(line, set, 0, 0, pattern.beat0);
  if (pattern.beat1 != 0) damage_words(line, set, 0, 1, pattern.beat1);
  read_err_counts(earlier);
  writebacks = sb.writebacks_checked;
  events[ERR_DATA_UE] = damaged_beats;

  case (op)
    WORDS_EVICT: void'(read_line(other, 12'h3a1, make_user(16'hfa01, 1)));
    WORDS_FORWARD: begin
      u_mem.awready_pct = 0;
      void'(read_line(other, 12'h3a1, make_user(16'hfa01, 1)));
      while (find_commit(0, OP_READ, line_at(other)) < 0) @(posedge clk);
      forwarded = read_line(addr, 12'h3a2, make_user(16'hfa02, 1));
      while (find_commit(0, OP_READ, line) < 0) @(posedge clk);
      cycles(30);
      u_mem.awready_pct = 100;
      events[ERR_FILL] = 1;
    end
    WORDS_CLEAN: maint_start(MAINT_CLEAN, MAINT_MODE_ADDR, addr, 0, 0, error);
    WORDS_CINV: maint_start(MAINT_CINV, MAINT_MODE_SETWAY, '0, set, 0, error);
    default: maint_start(0, MAINT_MODE_FLUSH, '0, 0, 0, error);
  endcase
  if (op == WORDS_CLEAN || op == WORDS_CINV || op == WORDS_FLUSH) begin
    check(!error, $sformatf("%s: started", what));
    maint_wait(0, status, what);
    check(status[MAINT_STATUS_ERROR], $sformatf("%s: MAINT_STATUS.ERROR is set", what));
    maint_clear(what);
  end
  wait_idle();

  check(sb.writebacks_checked == writebacks + 1, $sformatf(
        "%s: %0d writebacks of the line, expected one", what, sb.writebacks_checked - writebacks));
  check_memory_words(what, line, newer, older, words);
  check_err_counts(what, earlier, events);
  check_error_log(what, ERR_DATA_UE, ERR_SRC_DATA, set, 0, first_beat, line, 0, -1, 1,
                  first_beat == 0 ? pattern.beat0 : pattern.beat1,
                  damaged_beats + events[ERR_FILL] > 1);
  if (op == WORDS_FORWARD) begin
    check(forwarded.error_half == (pattern.beat0 != 0 ? 2'b11 : 2'b10), $sformatf(
          "%s: the forwarded read expects SLVERR on halves %b", what, forwarded.error_half));
  end

  // A cleaned line stays valid and clean: its damaged half answers SLVERR
  // and logs again, and it leaves the cache with no writeback and no event
  if (op == WORDS_CLEAN) begin
    int unsigned read_events[8] = '{default: 0};
    check(model.find_way(line) == 0 && !model.is_dirty(line), $sformatf(
          "%s: the line stays valid and clean", what));
    read_errors_case(what, addr, damaged_beats);
    writebacks = sb.writebacks_checked;
    read_err_counts(earlier);
    void'(read_line(other, 12'h3a3, make_user(16'hfa01, 1)));
    wait_idle();
    check(sb.writebacks_checked == writebacks, $sformatf(
          "%s: the clean line leaves with no writeback", what));
    check_err_counts($sformatf("%s, eviction of the clean line", what), earlier, read_events);
  end

  // The line now comes from memory: good words new, damaged words old, OKAY
  read_err_counts(earlier);
  begin
    int unsigned none[8] = '{default: 0};
    hs_txn t = read_line(addr, 12'h3a4, make_user(16'hfa03, 1));
    wait_idle();
    check(t.error_half == '0 && !t.expect_error, $sformatf(
          "%s: the read from memory expects OKAY", what));
    check_err_counts($sformatf("%s, read from memory", what), earlier, none);
  end
  void'(read_line(other, 12'h3a5, make_user(16'hfa01, 1)));
  wait_idle();
endtask

// A read of the damaged line while it is in the cache: one DATA_UE per
// damaged beat
task automatic read_errors_case(string what, hs_addr_t addr, int unsigned damaged_beats);
  err_counts_t earlier;
  int unsigned events[8] = '{default: 0};
  read_err_counts(earlier);
  events[ERR_DATA_UE] = damaged_beats;
  void'(read_line(addr, 12'h3a6, make_user(16'hfa04, 1)));
  wait_idle();
  check_err_counts($sformatf("%s, read of the cached line", what), earlier, events);
  u_apb.write(REG_ERR_STATUS, ERR_STATUS_VALID | ERR_STATUS_OVERFLOW);
  u_apb.write(REG_IRQ_STATUS, IRQ_ERRORS);
endtask

task automatic test_words(words_op_e op);
  damage_t patterns[$];
  damage_patterns(patterns);
  reg_write(reg_part(1), 32'h0000_0001);
  foreach (patterns[i]) words_case(op, 200 + 4 * i + int'(op) * 32, patterns[i]);
  reg_write(reg_part(1), 32'hffff);
  check_counters();
endtask

// Events of one commit: an uncorrectable tag, a state repair and a
// correctable tag in one lookup each count and raise their bits, and the log
// keeps the uncorrectable tag, else the state repair. Each case uses a set of
// its own, so an uncorrectable tag left behind meets no later case.
task automatic tag_state_case(string what, int unsigned set, bit tag_ue, bit state, bit tag_ce);
  int unsigned events[8] = '{default: 0};
  err_counts_t earlier;
  hs_err_kind_e first_kind;
  int first_way;
  int unsigned bits[$];
  for (int i = 0; i < 4; i++)
  void'(read_line(make_addr(70 + i, set), 12'h3b0, make_user(16'hfb00 + 16'(i))));
  wait_idle();
  if (tag_ue) begin
    int way = model.find_way(line_at(make_addr(71, set)));
    flip_tag(set, way, TAG_BIT_TAG);
    flip_tag(set, way, TAG_BIT_TAG + 1);
    model.inject_tag_ue(set, way);
    events[ERR_TAG_UE] = 1;
  end
  if (tag_ce) begin
    int way = model.find_way(line_at(make_addr(72, set)));
    flip_tag(set, way, TAG_BIT_TAG + 2);
    events[ERR_TAG_CE] = 1;
  end
  if (state) begin
    bits.push_back(STATE_BIT_POS + 1);
    flip_state(set, model.find_way(line_at(make_addr(73, set))), bits);
    events[ERR_STATE] = 1;
  end
  read_err_counts(earlier);
  void'(read_line(make_addr(70, set), 12'h3b1, make_user(16'hfb10)));
  wait_idle();
  cycles(10);
  check_err_counts(what, earlier, events);
  if (tag_ue) begin
    first_kind = ERR_TAG_UE;
    first_way  = model.find_way(line_at(make_addr(71, set)));
  end else if (state) begin
    first_kind = ERR_STATE;
    first_way  = model.find_way(line_at(make_addr(73, set)));
  end else begin
    first_kind = ERR_TAG_CE;
    first_way  = model.find_way(line_at(make_addr(72, set)));
  end
  check_error_log(what, first_kind, ERR_SRC_TAG, set, first_way, -1, '0, 0, -1, 0, 0,
                  int'(tag_ue) + int'(state) + int'(tag_ce) > 1);
endtask

// Error counting: events of one commit, events of both tag banks in one
// cycle, the first event kept against later ones, WORDS of a corrected
// beat, the write-around of an atomic in WRITEBACK, and the clear
task automatic test_ecc_counts();
  err_counts_t earlier;
  int unsigned events[8];
  bit [31:0] lo;
  bit [31:0] value;
  longint unsigned writebacks;
  int unsigned same_cycle = 0;

  tag_state_case("tag UE and state repair", 300, 1, 1, 0);
  tag_state_case("tag CE and state repair", 302, 0, 1, 1);
  tag_state_case("tag UE and tag CE", 304, 1, 0, 1);
  tag_state_case("tag UE, state repair and tag CE", 306, 1, 1, 1);
  tag_state_case("state repair alone", 308, 0, 1, 0);

  // A correctable tag in each bank, looked up together by a write hit in
  // bank 1 and a read hit in bank 0 sent a few cycles apart. Both count, and
  // when they commit in one cycle the log keeps bank 0's.
  for (int round = 0; round < 12; round++) begin
    int unsigned set0 = 320 + 2 * round;
    int unsigned set1 = set0 + 1;
    int commit0;
    int commit1;
    int start;
    hs_addr_t a0 = make_addr(80, set0);
    hs_addr_t a1 = make_addr(80, set1);
    string what = $sformatf("tag CE in both banks, round %0d", round);
    void'(read_line(a0, 12'h3c0, make_user(16'hfc00)));
    void'(read_line(a1, 12'h3c1, make_user(16'hfc01)));
    wait_idle();
    flip_tag(set0, model.find_way(line_at(a0)), TAG_BIT_TAG + round % 4);
    flip_tag(set1, model.find_way(line_at(a1)), TAG_BIT_TAG + round % 4);
    read_err_counts(earlier);
    start = commit_log.size();
    void'(write_bytes(a1 + 8, 3, 12'h3c3, make_user(16'hfc03)));
    cycles(round % 6);
    void'(read_line(a0, 12'h3c2, make_user(16'hfc02)));
    wait_idle();
    cycles(10);
    events = '{default: 0};
    events[ERR_TAG_CE] = 2;
    check_err_counts(what, earlier, events);
    commit0 = find_commit(start, OP_READ, line_at(a0));
    commit1 = find_commit(start, OP_WRITE, line_at(a1));
    check(commit0 >= 0 && commit1 >= 0, $sformatf("%s: both committed", what));
    if (commit0 < 0 || commit1 < 0) continue;
    if (commit_cycle[commit0] == commit_cycle[commit1]) begin
      same_cycle++;
      check_error_log(what, ERR_TAG_CE, ERR_SRC_TAG, set0, model.find_way(line_at(a0)), -1,
                      line_at(a0), 0, -1, 1, 0, 1);
    end else if (commit_cycle[commit0] < commit_cycle[commit1])
      check_error_log(what, ERR_TAG_CE, ERR_SRC_TAG, set0, model.find_way(line_at(a0)), -1,
                      line_at(a0), 0, -1, 1, 0, 1);
    else
      check_error_log(what, ERR_TAG_CE, ERR_SRC_TAG, set1, model.find_way(line_at(a1)), -1,
                      line_at(a1), 0, -1, 1, 0, 1);
  end
  $display("tag CE in both banks: %0d of 12 rounds committed both in one cycle", same_cycle);
  check(same_cycle > 0, "both banks reported in one cycle at least once");

  // The first of two events far apart stays in the log
  begin
    int unsigned set = 340;
    hs_addr_t addr = make_addr(90, set);
    hs_line_t line = line_at(addr);
    int way;
    void'(write_line(addr, 12'h3d0, make_user(16'hfd00)));
    wait_idle();
    way = model.find_way(line);
    @(negedge clk);
    flip_data_now(set, way, 0, CODE_WORD_W + 5);
    flip_data_now(set, way, 0, 3 * CODE_WORD_W + 7);
    read_err_counts(earlier);
    void'(read_half(addr, 12'h3d1, make_user(16'hfd01)));
    wait_idle();
    cycles(200);
    flip_tag(342, 0, TAG_BIT_TAG);
    void'(read_line(make_addr(91, 342), 12'h3d2, make_user(16'hfd02)));
    wait_idle();
    cycles(20);
    events = '{default: 0};
    events[ERR_DATA_CE] = 1;
    events[ERR_TAG_CE] = 1;
    check_err_counts("corrected beat, then a tag CE", earlier, events);
    check_error_log("corrected words 1 and 3, then a later event", ERR_DATA_CE, ERR_SRC_DATA, set,
                    way, 0, line, 0, -1, 1, 4'b1010, 1);
  end

  // An atomic without allocation counts in WRITEBACK, also when its fill
  // fails
  reg_write(reg_part(PART_UNCACHED), 32'h0);
  for (int round = 0; round < 2; round++) begin
    hs_addr_t addr = make_addr(100 + round, 350);
    hs_txn t;
    reg_read(reg_cnt_lo(CNT_WRITEBACK), lo);
    reg_read(reg_cnt_lo(CNT_WRITEBACK) + 12'h4, value);
    writebacks = {value, lo};
    if (round == 1) u_mem.fail_next_read[line_at(addr)] = 2'b11;
    t = u_req.atomic(atomic_id(12'h3e0), addr + 8, 3, atop_code(ATOP_CLASS_LOAD, 0, AOP_ADD),
                     make_user(16'hfe00, PART_UNCACHED), random_bytes());
    wait_idle();
    reg_read(reg_cnt_lo(CNT_WRITEBACK), lo);
    reg_read(reg_cnt_lo(CNT_WRITEBACK) + 12'h4, value);
    check({value, lo} == writebacks + 1, $sformatf(
          "uncached atomic, round %0d: WRITEBACK grew by %0d, expected 1", round,
          {value, lo} - writebacks));
    check(t.expect_error == (round == 1), $sformatf(
          "uncached atomic, round %0d: %s expected", round, round == 1 ? "SLVERR" : "OKAY"));
  end
  reg_write(reg_part(PART_UNCACHED), 32'hffff);
  u_apb.write(REG_ERR_STATUS, ERR_STATUS_VALID | ERR_STATUS_OVERFLOW);
  u_apb.write(REG_IRQ_STATUS, IRQ_ERRORS);
  check_counters();

  // The clear empties every error counter
  reg_write(REG_CNT_CLEAR, CNT_CLEAR_ALL);
  read_err_counts(earlier);
  check(earlier.total == 0, $sformatf("ERR_COUNT is %0d after the clear", earlier.total));
  for (int k = 1; k < 8; k++)
  check(earlier.kind[k] == 0, $sformatf(
        "ERR_KIND_COUNT[%0d] is %0d after the clear", k, earlier.kind[k]));
endtask

// Dispatch
task automatic run_ecc_test(string name, output bit found);
  found = 1;
  case (name)
    "ecc_words_evict":   test_words(WORDS_EVICT);
    "ecc_words_clean":   test_words(WORDS_CLEAN);
    "ecc_words_cinv":    test_words(WORDS_CINV);
    "ecc_words_flush":   test_words(WORDS_FLUSH);
    "ecc_words_forward": test_words(WORDS_FORWARD);
    "ecc_counts":        test_ecc_counts();
    default:             found = 0;
  endcase
endtask
