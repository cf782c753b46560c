// Data array unit testbench
//
// A reference array model is updated in each bank's arrival order, dop before
// fill within one cycle, and every RDB beat, WBB beat, bresp and error event is
// checked against it. Bits are flipped in the bank SRAMs through hierarchical
// references while the array is idle.

module tb;

  import hs_pkg::*;
  import hs_data_pkg::*;
  import hs_tb_atomic_pkg::*;

  // Rows used by the test: four sets and four ways in every bank
  localparam int unsigned POOL_SETS = 4;
  localparam int unsigned POOL_WAYS = 4;
  localparam int unsigned QUIET_CYCLES = 12;
  localparam int unsigned TIMEOUT_CYCLES = 20000;

  // Row error states of the model
  localparam int unsigned ROW_CLEAN = 0;
  localparam int unsigned ROW_CE = 1;
  localparam int unsigned ROW_CE_MAYBE = 2;  // corrected once, scrub may be pending
  localparam int unsigned ROW_UE = 3;

  // Strobe patterns of a write beat
  localparam int unsigned STRB_FULL = 0;
  localparam int unsigned STRB_NONE = 1;
  localparam int unsigned STRB_RANDOM = 2;
  localparam int unsigned STRB_WORD = 3;
  localparam int unsigned STRB_BYTE = 4;

  typedef struct {
    hs_dact_e      act;
    hs_set_t       set;
    hs_way_t       way;
    bit            readout;
    hs_beat_mask_t beats;
    int unsigned   strb_kind[BEATS_PER_LINE];
    hs_atomic_t    atomic;
    bit            match;  // compare value copied from the row
  } dop_desc_t;

  typedef struct {
    hs_set_t           set;
    hs_way_t           way;
    logic [BEAT_W-1:0] beat;
    bit                write;
    bit                to_rdb;
    hs_resp_e          resp;
    int unsigned       delay;
    // Atomic written around: two beats in order, the first takes the
    // write-around entry, the slot and the RDB row for both
    bit                around;
    bit                alu;
    bit                first;
    bit                match;
    hs_atomic_t        atomic;
  } fill_desc_t;

  typedef struct {
    bit       valid;
    bit       check_data;
    hs_resp_e resp;
    hs_data_t data;
  } rdb_exp_t;

  typedef struct {
    bit        valid;
    bit        check_data;
    hs_words_t poison;
    hs_strb_t  strb;
    hs_data_t  data;
    hs_strb_t  data_bytes;  // bytes whose data is checked
  } wbb_exp_t;

  // Clock, reset and the unit
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic         [ NUM_TAG_BANKS-1:0] dop_valid = '0;
  hs_dop_t      [ NUM_TAG_BANKS-1:0] dop = '0;
  logic         [NUM_DATA_BANKS-1:0] dq_pop;
  logic                              fill_valid = 1'b0;
  hs_fill_op_t                       fill_op = '0;
  logic                              fill_ready;
  logic                              wdb_rd_valid;
  hs_wdb_rd_t                        wdb_rd;
  hs_wdb_data_t                      wdb_rd_data;
  logic                              bresp_valid;
  hs_bresp_t                         bresp;
  logic                              rdb_wr_valid;
  hs_rdb_wr_t                        rdb_wr;
  logic                              wbb_wr_valid;
  hs_wbb_wr_t                        wbb_wr;
  logic                              err_valid;
  hs_err_evt_t                       err;

  hs_data_array dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .dop_valid_i    (dop_valid),
      .dop_i          (dop),
      .dq_pop_o       (dq_pop),
      .fill_op_valid_i(fill_valid),
      .fill_op_i      (fill_op),
      .fill_op_ready_o(fill_ready),
      .wdb_rd_valid_o (wdb_rd_valid),
      .wdb_rd_o       (wdb_rd),
      .wdb_rd_data_i  (wdb_rd_data),
      .bresp_valid_o  (bresp_valid),
      .bresp_o        (bresp),
      .rdb_wr_valid_o (rdb_wr_valid),
      .rdb_wr_o       (rdb_wr),
      .wbb_wr_valid_o (wbb_wr_valid),
      .wbb_wr_o       (wbb_wr),
      .err_valid_o    (err_valid),
      .err_o          (err)
  );

  // Write data buffer of the ingress, read one cycle after the request
  hs_data_t        wdb_data             [    NUM_WSLOTS] [BEATS_PER_LINE];
  hs_strb_t        wdb_strb             [    NUM_WSLOTS] [BEATS_PER_LINE];
  bit              slot_busy            [    NUM_WSLOTS];
  int              errors = 0;

  bit              trace = 1'b0;

  // Reference model
  hs_data_t        ref_mem              [int];
  int unsigned     ref_err              [int];
  hs_words_t   ref_ue_words         [int];
  hs_words_t   inj_ue_words         [int];
  hs_words_t   inj_ce_words         [int];
  int unsigned     ce_min               [int];
  int unsigned     ce_max               [int];
  int unsigned     ce_seen              [int];
  int unsigned     ue_exp               [int];
  int unsigned     ue_seen              [int];

  rdb_exp_t        rdb_exp              [  NUM_RDB_ROWS];
  bit              rdb_busy             [  NUM_RDB_ROWS];
  wbb_exp_t        wbb_exp              [       NUM_WBB] [BEATS_PER_LINE];
  bit              wbb_busy             [       NUM_WBB];
  bit              bresp_exp_valid      [    NUM_WSLOTS];
  hs_resp_e        bresp_exp            [    NUM_WSLOTS];
  int unsigned     credits              [NUM_DATA_BANKS];

  // Test control
  dop_desc_t       dop_script0          [             $];
  dop_desc_t       dop_script1          [             $];
  fill_desc_t      fill_script          [             $];
  bit              random_on = 1'b0;
  int unsigned     random_dop_pct = 60;
  int unsigned     random_fill_pct = 40;
  int unsigned     reset_cycles = 0;
  int unsigned     fill_wait = 0;
  longint unsigned cycle = 0;
  longint unsigned rdb_beats = 0;
  longint unsigned fills_taken = 0;
  longint unsigned dops_sent = 0;
  longint unsigned ce_injected = 0;
  longint unsigned ue_injected = 0;
  longint unsigned ce_logged = 0;
  longint unsigned ue_logged = 0;
  longint unsigned bresp_slverr = 0;

  // Atomics
  int unsigned     random_atomic_pct = 0;
  int unsigned     random_around_pct = 0;
  longint unsigned atomic_hits = 0;
  longint unsigned atomic_arounds = 0;
  longint unsigned compare_equal = 0;
  longint unsigned compare_differ = 0;
  longint unsigned atomic_slverr = 0;
  int              around_wbb = -1;
  int              around_slot = -1;
  int              around_row = -1;

  // Arrival and credit return cycles of each bank's data operations
  bit              timing_on = 1'b0;
  longint unsigned arrival_open         [NUM_DATA_BANKS] [$];
  longint unsigned arrival_done         [NUM_DATA_BANKS] [$];
  longint unsigned pop_done             [NUM_DATA_BANKS] [$];
  longint unsigned rdb_done             [$];
  longint unsigned bresp_done           [$];

  function automatic int key_of(int unsigned bank, hs_data_row_t row);
    return int'(bank * DATA_BANK_ROWS) + int'(row);
  endfunction

  function automatic hs_set_t pool_set(int unsigned bank, int unsigned high);
    return hs_set_t'(high * NUM_DATA_BANKS + bank);
  endfunction

  function automatic int unsigned bank_of(hs_set_t set);
    return int'(set) % NUM_DATA_BANKS;
  endfunction

  // Every dop of a row carries the same tag, so an event's line names the row
  // it came from
  function automatic hs_tag_t row_tag(hs_set_t set, hs_way_t way);
    return hs_tag_t'(32'h5a3c_96e1 ^ (32'(set) * 32'd77) ^ (32'(way) << 20));
  endfunction

  function automatic hs_data_t random_data();
    hs_data_t d;
    for (int i = 0; i < DATA_W / 32; i++) begin
      d[32*i+:32] = $urandom();
    end
    return d;
  endfunction

  function automatic hs_strb_t make_strb(int unsigned kind);
    hs_strb_t s;
    unique case (kind)
      STRB_FULL: s = '1;
      STRB_NONE: s = '0;
      STRB_WORD: begin
        s = '0;
        s[8*$urandom_range(WORDS_PER_BEAT-1, 0)+:8] = 8'hff;
      end
      STRB_BYTE: begin
        s = '0;
        s[$urandom_range(BEAT_BYTES-1, 0)] = 1'b1;
      end
      default: begin
        s = hs_strb_t'($urandom());
        if ((s == '0) || (s == '1)) begin
          s[0] = ~s[0];
        end
      end
    endcase
    return s;
  endfunction

  function automatic int unsigned random_strb_kind();
    int unsigned r = $urandom_range(99, 0);
    if (r < 35) return STRB_FULL;
    if (r < 50) return STRB_NONE;
    if (r < 70) return STRB_RANDOM;
    if (r < 85) return STRB_WORD;
    return STRB_BYTE;
  endfunction

  function automatic bit row_known(hs_set_t set, hs_way_t way, int unsigned beat);
    return ref_mem.exists(key_of(bank_of(set), row_of(set, way, beat[BEAT_W-1:0])));
  endfunction

  function automatic void init_counts(int k);
    if (!ce_min.exists(k)) begin
      ce_min[k]  = 0;
      ce_max[k]  = 0;
      ce_seen[k] = 0;
      ue_exp[k]  = 0;
      ue_seen[k] = 0;
    end
  endfunction

  // Error accounting of one row read
  function automatic void note_read(int k, bit uses_data, output bit ue);
    if (!ref_mem.exists(k)) begin
      $error("tb: read of unknown row key %0d", k);
    end
    init_counts(k);
    ue = (ref_err[k] == ROW_UE);
    if (!uses_data) begin
      return;
    end
    unique case (ref_err[k])
      ROW_CE: begin
        ce_min[k]++;
        ce_max[k]++;
        ref_err[k] = ROW_CE_MAYBE;
      end
      ROW_CE_MAYBE: ce_max[k]++;
      ROW_UE: ue_exp[k]++;
      default: begin
      end
    endcase
  endfunction

  function automatic void expect_rdb(hs_rdb_row_t row, hs_resp_e resp, hs_data_t data,
                                     bit check_data);
    if (rdb_exp[row].valid) begin
      $error("tb: RDB row %0d reused while busy", row);
      errors++;
    end
    rdb_exp[row] = '{valid: 1'b1, check_data: check_data, resp: resp, data: data};
  endfunction

  function automatic bit compare_matches(hs_data_t old_value, hs_data_t operand, hs_atomic_t op);
    for (int unsigned i = 0; i < atomic_value_bytes(op); i++) begin
      int unsigned lane = 32'(op.offset) + i;
      if (old_value[8*lane+:8] != operand[8*lane+:8]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic void count_atomic(hs_data_t old_value, hs_data_t operand, hs_atomic_t op,
                                       bit failed);
    if (failed) begin
      atomic_slverr++;
    end else if (op.kind == ATOMIC_COMPARE) begin
      if (compare_matches(old_value, operand, op)) begin
        compare_equal++;
      end else begin
        compare_differ++;
      end
    end
  endfunction

  // An atomic hit reads its row, returns the old half and writes the result
  // with fresh check bits. A double-bit error anywhere in the row answers
  // SLVERR and leaves the row as it was.
  function automatic void model_atomic_hit(hs_dop_t d, int k, int unsigned beat);
    bit       ue;
    hs_data_t operand = wdb_data[d.wslot][beat];
    hs_data_t result;
    hs_strb_t written;
    note_read(k, 1'b1, ue);
    atomic_hits++;
    count_atomic(ref_mem[k], operand, d.atomic, ue);
    if (atomic_returns(d.atomic.kind)) begin
      expect_rdb(d.rdb_row[beat], ue ? RESP_SLVERR : RESP_OKAY, ref_mem[k], !ue);
    end
    if (!ue) begin
      atomic_model(ref_mem[k], operand, d.atomic, result, written);
      ref_mem[k] = result;
      ref_err[k] = ROW_CLEAN;
    end
    bresp_exp_valid[d.wslot] = 1'b1;
    bresp_exp[d.wslot]       = ue ? RESP_SLVERR : RESP_OKAY;
  endfunction

  // Apply one dop to the model in bank order
  function automatic void model_dop(hs_dop_t d);
    int unsigned bank = bank_of(d.set);
    bit          ue;
    bit          fail = 1'b0;
    if (d.readout) begin
      for (int unsigned b = 0; b < BEATS_PER_LINE; b++) begin
        int k = key_of(bank, row_of(d.set, d.way, b[BEAT_W-1:0]));
        note_read(k, 1'b1, ue);
        wbb_exp[d.wbb][b] = '{
            valid: 1'b1,
            check_data: !ue,
            poison: ue ? ref_ue_words[k] : '0,
            strb: '1,
            data: ref_mem[k],
            data_bytes: '1
        };
      end
    end
    for (int unsigned b = 0; b < BEATS_PER_LINE; b++) begin
      int k = key_of(bank, row_of(d.set, d.way, b[BEAT_W-1:0]));
      unique case (d.act)
        DACT_READ: begin
          if (d.beats[b]) begin
            note_read(k, 1'b1, ue);
            expect_rdb(d.rdb_row[b], ue ? RESP_SLVERR : RESP_OKAY, ref_mem[k], !ue);
          end
        end
        DACT_ERROR: begin
          if (d.beats[b]) begin
            expect_rdb(d.rdb_row[b], RESP_SLVERR, '0, 1'b0);
          end
        end
        DACT_WRITE: begin
          hs_strb_t s = wdb_strb[d.wslot][b];
          hs_data_t n = wdb_data[d.wslot][b];
          if (s == '1) begin
            ref_mem[k] = n;
            ref_err[k] = ROW_CLEAN;
            init_counts(k);
          end else if (s != '0) begin
            note_read(k, 1'b1, ue);
            if (ue) begin
              fail = 1'b1;
            end else begin
              for (int unsigned i = 0; i < BEAT_BYTES; i++) begin
                if (s[i]) begin
                  ref_mem[k][8*i+:8] = n[8*i+:8];
                end
              end
              ref_err[k] = ROW_CLEAN;
            end
          end
        end
        DACT_AROUND: begin
          wbb_exp[d.wbb][b] = '{
              valid: 1'b1,
              check_data: 1'b1,
              poison: '0,
              strb: wdb_strb[d.wslot][b],
              data: wdb_data[d.wslot][b],
              data_bytes: '1
          };
        end
        DACT_ATOMIC: begin
          if (d.beats[b]) begin
            model_atomic_hit(d, k, b);
          end
        end
        default: begin
        end
      endcase
    end
    if (d.act inside {DACT_WRITE, DACT_AROUND}) begin
      bresp_exp_valid[d.wslot] = 1'b1;
      bresp_exp[d.wslot]       = fail ? RESP_SLVERR : RESP_OKAY;
    end
  endfunction

  // A fill beat of an atomic written around goes into its write-around entry,
  // through the ALU on the atomic's half and with no strobes on the other.
  // A failed beat on the atomic's half answers SLVERR and writes no strobes.
  function automatic void model_fill_around(hs_fill_op_t f);
    hs_data_t operand = wdb_data[f.wslot][f.beat];
    hs_data_t result;
    hs_strb_t written;
    bit       ok = (f.resp == RESP_OKAY);
    if (f.beat == 0) begin
      // Holds the entry until the second beat is modelled
      wbb_exp[f.wbb][1] = '{valid: 1'b1, check_data: 1'b0, poison: '0, strb: '0, data: '0,
                            data_bytes: '0};
    end
    if (!f.alu) begin
      wbb_exp[f.wbb][f.beat] = '{valid: 1'b1, check_data: 1'b0, poison: '0, strb: '0, data: '0,
                                 data_bytes: '0};
      return;
    end
    atomic_arounds++;
    count_atomic(f.data, operand, f.atomic, !ok);
    atomic_model(f.data, operand, f.atomic, result, written);
    wbb_exp[f.wbb][f.beat] = '{
        valid: 1'b1,
        check_data: ok,
        poison: '0,
        strb: ok ? written : '0,
        data: result,
        data_bytes: written
    };
    if (f.to_rdb) begin
      expect_rdb(f.rdb_row, f.resp, f.data, ok);
    end
    bresp_exp_valid[f.wslot] = 1'b1;
    bresp_exp[f.wslot]       = f.resp;
  endfunction

  function automatic void model_fill(hs_fill_op_t f);
    int k = key_of(bank_of(f.set), row_of(f.set, f.way, f.beat));
    if (f.around) begin
      model_fill_around(f);
      return;
    end
    if (f.write) begin
      ref_mem[k] = f.data;
      ref_err[k] = ROW_CLEAN;
      init_counts(k);
    end
    if (f.to_rdb) begin
      expect_rdb(f.rdb_row, f.resp, f.data, 1'b1);
    end
  endfunction

  // Resource allocation for a new dop
  function automatic int find_free_rdb(int skip);
    for (int i = 0; i < NUM_RDB_ROWS; i++) begin
      int r = (i + int'(cycle)) % NUM_RDB_ROWS;
      if (!rdb_busy[r] && (r != skip)) begin
        return r;
      end
    end
    return -1;
  endfunction

  function automatic int find_free_wbb();
    for (int i = 0; i < NUM_WBB; i++) begin
      int r = (i + int'(cycle)) % NUM_WBB;
      if (!wbb_busy[r]) begin
        return r;
      end
    end
    return -1;
  endfunction

  function automatic int find_free_slot();
    for (int i = 0; i < NUM_WSLOTS; i++) begin
      int r = (i + int'(cycle)) % NUM_WSLOTS;
      if (!slot_busy[r]) begin
        return r;
      end
    end
    return -1;
  endfunction

  // Puts the row's bytes on the compare lanes, so that the compare matches
  // unless the row changes before the atomic reaches it
  function automatic void copy_compare(hs_data_t row, hs_atomic_t op, inout hs_data_t operand);
    for (int unsigned i = 0; i < atomic_value_bytes(op); i++) begin
      int unsigned lane = 32'(op.offset) + i;
      operand[8*lane+:8] = row[8*lane+:8];
    end
  endfunction

  // Turns a description into a dop with its resources, or fails
  function automatic bit build_dop(dop_desc_t desc, output hs_dop_t d);
    int unsigned bank = bank_of(desc.set);
    int          row0 = -1;
    int          row1 = -1;
    int          wbb = -1;
    int          slot = -1;
    int          atomic_row = -1;
    d = '0;
    if (credits[bank] == 0) begin
      return 1'b0;
    end
    if ((desc.act == DACT_ATOMIC) && atomic_returns(desc.atomic.kind)) begin
      atomic_row = find_free_rdb(-1);
      if (atomic_row < 0) begin
        return 1'b0;
      end
    end
    if (desc.act inside {DACT_READ, DACT_ERROR}) begin
      row0 = find_free_rdb(-1);
      row1 = find_free_rdb(row0);
      if ((row0 < 0) || (row1 < 0)) begin
        return 1'b0;
      end
    end
    if (desc.readout || (desc.act == DACT_AROUND)) begin
      wbb = find_free_wbb();
      if (wbb < 0) begin
        return 1'b0;
      end
    end
    if (desc.act inside {DACT_WRITE, DACT_AROUND, DACT_ATOMIC}) begin
      slot = find_free_slot();
      if (slot < 0) begin
        return 1'b0;
      end
    end

    d.set     = desc.set;
    d.way     = desc.way;
    d.tag     = row_tag(desc.set, desc.way);
    d.readout = desc.readout;
    d.act     = desc.act;
    d.beats   = desc.beats;
    if (desc.act == DACT_ATOMIC) begin
      d.atomic = desc.atomic;
    end
    if (atomic_row >= 0) begin
      d.rdb_row[0]         = hs_rdb_row_t'(atomic_row);
      d.rdb_row[1]         = hs_rdb_row_t'(atomic_row);
      rdb_busy[atomic_row] = 1'b1;
    end
    if (row0 >= 0) begin
      d.rdb_row[0]   = hs_rdb_row_t'(row0);
      d.rdb_row[1]   = hs_rdb_row_t'(row1);
      rdb_busy[row0] = desc.beats[0];
      rdb_busy[row1] = desc.beats[1];
    end
    if (wbb >= 0) begin
      d.wbb         = hs_wbb_idx_t'(wbb);
      wbb_busy[wbb] = 1'b1;
    end
    if (slot >= 0) begin
      d.wslot         = hs_wslot_t'(slot);
      slot_busy[slot] = 1'b1;
      for (int unsigned b = 0; b < BEATS_PER_LINE; b++) begin
        wdb_data[slot][b] = random_data();
        wdb_strb[slot][b] = make_strb(desc.strb_kind[b]);
      end
      if ((desc.act == DACT_ATOMIC) && desc.match) begin
        for (int unsigned b = 0; b < BEATS_PER_LINE; b++) begin
          int k = key_of(bank, row_of(desc.set, desc.way, b[BEAT_W-1:0]));
          if (desc.beats[b] && ref_mem.exists(k)) begin
            copy_compare(ref_mem[k], desc.atomic, wdb_data[slot][b]);
          end
        end
      end
    end
    credits[bank]--;
    return 1'b1;
  endfunction

  function automatic dop_desc_t random_dop(int unsigned tag_bank);
    dop_desc_t   desc;
    int unsigned r = $urandom_range(99, 0);
    int unsigned bank = tag_bank + NUM_TAG_BANKS * $urandom_range(1, 0);
    desc.set     = pool_set(bank, $urandom_range(POOL_SETS - 1, 0));
    desc.way     = hs_way_t'($urandom_range(POOL_WAYS - 1, 0));
    desc.beats   = hs_beat_mask_t'($urandom_range(3, 1));
    desc.readout = 1'b0;
    for (int unsigned b = 0; b < BEATS_PER_LINE; b++) begin
      desc.strb_kind[b] = random_strb_kind();
    end
    if (r < 40) begin
      desc.act = DACT_READ;
    end else if (r < 65) begin
      desc.act = DACT_WRITE;
    end else if (r < 77) begin
      desc.act     = DACT_NONE;
      desc.readout = 1'b1;
    end else if (r < 87) begin
      desc.act = DACT_AROUND;
    end else if (r < 95) begin
      desc.act = DACT_ERROR;
    end else begin
      desc.act = DACT_INVAL;
    end
    if ((desc.act != DACT_AROUND) && ($urandom_range(99, 0) < 15)) begin
      desc.readout = 1'b1;
    end
    desc.atomic = '0;
    desc.match  = 1'b0;
    if ((random_atomic_pct != 0) && ($urandom_range(99, 0) < random_atomic_pct)) begin
      desc.act     = DACT_ATOMIC;
      desc.readout = 1'b0;
      desc.beats   = hs_beat_mask_t'(1 << $urandom_range(BEATS_PER_LINE - 1, 0));
      desc.atomic  = atomic_random_op();
      desc.match   = ($urandom_range(1, 0) == 1);
    end
    return desc;
  endfunction

  function automatic bit desc_rows_known(dop_desc_t desc);
    bit reads_rows = desc.readout || (desc.act inside {DACT_READ, DACT_WRITE, DACT_ATOMIC});
    if (!reads_rows) begin
      return 1'b1;
    end
    return row_known(desc.set, desc.way, 0) && row_known(desc.set, desc.way, 1);
  endfunction

  function automatic fill_desc_t random_fill();
    fill_desc_t  f;
    int unsigned bank = $urandom_range(NUM_DATA_BANKS - 1, 0);
    f.set    = pool_set(bank, $urandom_range(POOL_SETS - 1, 0));
    f.way    = hs_way_t'($urandom_range(POOL_WAYS - 1, 0));
    f.beat   = BEAT_W'($urandom_range(1, 0));
    f.write  = ($urandom_range(99, 0) < 70);
    f.to_rdb = ($urandom_range(99, 0) < 60);
    f.resp   = RESP_OKAY;
    if (!f.write && ($urandom_range(99, 0) < 30)) begin
      f.resp = RESP_SLVERR;
    end
    f.delay  = 0;
    f.around = 1'b0;
    f.alu    = 1'b0;
    f.first  = 1'b0;
    f.match  = 1'b0;
    f.atomic = '0;
    return f;
  endfunction

  // Resources of an atomic written around, taken with its first fill beat
  function automatic bit open_around(fill_desc_t desc);
    int wbb = find_free_wbb();
    int slot = find_free_slot();
    int row = -1;
    if (atomic_returns(desc.atomic.kind)) begin
      row = find_free_rdb(-1);
      if (row < 0) begin
        return 1'b0;
      end
    end
    if ((wbb < 0) || (slot < 0)) begin
      return 1'b0;
    end
    around_wbb  = wbb;
    around_slot = slot;
    around_row  = row;
    wbb_busy[wbb]   = 1'b1;
    slot_busy[slot] = 1'b1;
    if (row >= 0) begin
      rdb_busy[row] = 1'b1;
    end
    for (int unsigned b = 0; b < BEATS_PER_LINE; b++) begin
      wdb_data[slot][b] = random_data();
      wdb_strb[slot][b] = make_strb(random_strb_kind());
    end
    return 1'b1;
  endfunction

  function automatic bit build_fill(fill_desc_t desc, output hs_fill_op_t f);
    int row = -1;
    f = '0;
    if (desc.around) begin
      if (desc.first && !open_around(desc)) begin
        return 1'b0;
      end
      row = desc.to_rdb ? around_row : -1;
    end else if (desc.to_rdb) begin
      row = find_free_rdb(-1);
      if (row < 0) begin
        return 1'b0;
      end
      rdb_busy[row] = 1'b1;
    end
    if (row >= 0) begin
      f.rdb_row = hs_rdb_row_t'(row);
    end
    f.set    = desc.set;
    f.way    = desc.way;
    f.beat   = desc.beat;
    f.write  = desc.write;
    f.to_rdb = desc.to_rdb;
    f.resp   = desc.resp;
    f.data   = random_data();
    if (desc.around) begin
      f.around = 1'b1;
      f.alu    = desc.alu;
      f.wbb    = hs_wbb_idx_t'(around_wbb);
      f.wslot  = hs_wslot_t'(around_slot);
      f.atomic = desc.atomic;
      if (desc.alu && desc.match) begin
        copy_compare(f.data, desc.atomic, wdb_data[around_slot][desc.beat]);
      end
    end
    return 1'b1;
  endfunction

  function automatic hs_data_t byte_bits(hs_strb_t bytes);
    hs_data_t bits;
    for (int unsigned i = 0; i < BEAT_BYTES; i++) begin
      bits[8*i+:8] = {8{bytes[i]}};
    end
    return bits;
  endfunction

  // Output checks
  function automatic void check_outputs();
    if (rdb_wr_valid) begin
      rdb_beats++;
      if (!rdb_exp[rdb_wr.row].valid) begin
        $error("unexpected RDB write to row %0d", rdb_wr.row);
        errors++;
      end else begin
        if (rdb_wr.resp != rdb_exp[rdb_wr.row].resp) begin
          $error("RDB row %0d resp %0d, expected %0d", rdb_wr.row, rdb_wr.resp,
                 rdb_exp[rdb_wr.row].resp);
          errors++;
        end
        if (rdb_exp[rdb_wr.row].check_data && (rdb_wr.data !== rdb_exp[rdb_wr.row].data)) begin
          $error("RDB row %0d data %h, expected %h", rdb_wr.row, rdb_wr.data,
                 rdb_exp[rdb_wr.row].data);
          errors++;
        end
        rdb_exp[rdb_wr.row].valid = 1'b0;
        rdb_busy[rdb_wr.row]      = 1'b0;
      end
    end

    if (wbb_wr_valid) begin
      wbb_exp_t e = wbb_exp[wbb_wr.idx][wbb_wr.beat];
      if (!e.valid) begin
        $error("unexpected WBB write to entry %0d beat %0d", wbb_wr.idx, wbb_wr.beat);
        errors++;
      end else begin
        if ((wbb_wr.poison != e.poison) || (wbb_wr.strb != e.strb)) begin
          $error("WBB entry %0d beat %0d poison %0d strb %h, expected %0d %h", wbb_wr.idx,
                 wbb_wr.beat, wbb_wr.poison, wbb_wr.strb, e.poison, e.strb);
          errors++;
        end
        if (e.check_data && ((wbb_wr.data & byte_bits(e.data_bytes)) !==
                             (e.data & byte_bits(e.data_bytes)))) begin
          $error("WBB entry %0d beat %0d data %h, expected %h", wbb_wr.idx, wbb_wr.beat,
                 wbb_wr.data, e.data);
          errors++;
        end
        wbb_exp[wbb_wr.idx][wbb_wr.beat].valid = 1'b0;
        if (!wbb_exp[wbb_wr.idx][0].valid && !wbb_exp[wbb_wr.idx][1].valid) begin
          wbb_busy[wbb_wr.idx] = 1'b0;
        end
      end
    end

    if (bresp_valid) begin
      if (!bresp_exp_valid[bresp.slot]) begin
        $error("unexpected bresp for slot %0d", bresp.slot);
        errors++;
      end else begin
        if (bresp.resp != bresp_exp[bresp.slot]) begin
          $error("bresp slot %0d resp %0d, expected %0d", bresp.slot, bresp.resp,
                 bresp_exp[bresp.slot]);
          errors++;
        end
        if (bresp.resp == RESP_SLVERR) begin
          bresp_slverr++;
        end
        bresp_exp_valid[bresp.slot] = 1'b0;
        slot_busy[bresp.slot]       = 1'b0;
      end
    end

    if (err_valid) begin
      int k = key_of(bank_of(err.set), row_of(err.set, err.way, err.beat));
      init_counts(k);
      if (err.line != {row_tag(err.set, err.way), err.set}) begin
        $error("error event of set %0d way %0d names line %h", err.set, err.way, err.line);
        errors++;
      end
      if ((err.words == '0) || (err.words & ~((err.kind == ERR_DATA_UE) ?
          inj_ue_words[k] : inj_ce_words[k])) != '0) begin
        $error("error event of set %0d way %0d beat %0d names words %b", err.set, err.way,
               err.beat, err.words);
        errors++;
      end
      if (err.kind == ERR_DATA_CE) begin
        ce_logged++;
        ce_seen[k]++;
        if (ce_seen[k] > ce_max[k]) begin
          $error("unexpected CE log for set %0d way %0d beat %0d", err.set, err.way, err.beat);
          errors++;
        end
      end else if (err.kind == ERR_DATA_UE) begin
        ue_logged++;
        ue_seen[k]++;
        if (ue_seen[k] > ue_exp[k]) begin
          $error("unexpected UE log for set %0d way %0d beat %0d", err.set, err.way, err.beat);
          errors++;
        end
      end else begin
        $error("error event of kind %0d", err.kind);
        errors++;
      end
    end

    if (rdb_wr_valid && timing_on) begin
      rdb_done.push_back(cycle);
    end
    if (bresp_valid && timing_on) begin
      bresp_done.push_back(cycle);
    end

    for (int unsigned b = 0; b < NUM_DATA_BANKS; b++) begin
      if (dq_pop[b] && (arrival_open[b].size() != 0)) begin
        longint unsigned arrived = arrival_open[b].pop_front();
        if (timing_on) begin
          arrival_done[b].push_back(arrived);
          pop_done[b].push_back(cycle);
        end
      end
      if (dq_pop[b]) begin
        credits[b]++;
        if (credits[b] > DATA_QUEUE_DEPTH) begin
          $error("bank %0d returned more credits than it took", b);
          errors++;
        end
      end
    end
  endfunction

  // Clears the model after a reset; rows are unknown until written again.
  function automatic void model_reset();
    ref_mem.delete();
    ref_err.delete();
    ref_ue_words.delete();
    inj_ue_words.delete();
    inj_ce_words.delete();
    ce_min.delete();
    ce_max.delete();
    ce_seen.delete();
    ue_exp.delete();
    ue_seen.delete();
    for (int i = 0; i < NUM_RDB_ROWS; i++) begin
      rdb_exp[i].valid = 1'b0;
      rdb_busy[i]      = 1'b0;
    end
    for (int i = 0; i < NUM_WBB; i++) begin
      wbb_busy[i]         = 1'b0;
      wbb_exp[i][0].valid = 1'b0;
      wbb_exp[i][1].valid = 1'b0;
    end
    for (int i = 0; i < NUM_WSLOTS; i++) begin
      slot_busy[i]       = 1'b0;
      bresp_exp_valid[i] = 1'b0;
    end
    for (int i = 0; i < NUM_DATA_BANKS; i++) begin
      credits[i] = DATA_QUEUE_DEPTH;
      arrival_open[i].delete();
    end
    dop_script0.delete();
    dop_script1.delete();
    fill_script.delete();
    fill_wait   = 0;
    around_wbb  = -1;
    around_slot = -1;
    around_row  = -1;
  endfunction

  // WDB read port and the event trace, sampled before anything is freed
  hs_wdb_data_t wdb_next;

  task automatic serve_wdb();
    if (trace && !rst_n) begin
      $display("%0d in reset", cycle);
    end
    if (trace && wdb_rd_valid) begin
      $display("%0d wdb read slot %0d beat %0d", cycle, wdb_rd.slot, wdb_rd.beat);
    end
    if (trace && bresp_valid) begin
      $display("%0d bresp slot %0d", cycle, bresp.slot);
    end
    if (trace && (dop_valid != '0)) begin
      for (int t = 0; t < NUM_TAG_BANKS; t++) begin
        if (dop_valid[t]) begin
          $display("%0d dop%0d set %0d way %0d act %0d ro %0d slot %0d", cycle, t, dop[t].set,
                   dop[t].way, dop[t].act, dop[t].readout, dop[t].wslot);
        end
      end
    end
    // The data comes two cycles after the request, as from the ingress
    wdb_rd_data <= wdb_next;
    if (wdb_rd_valid && rst_n) begin
      if (!slot_busy[wdb_rd.slot]) begin
        $error("WDB read of free slot %0d", wdb_rd.slot);
        errors++;
      end
      wdb_next = '{
          data: wdb_data[wdb_rd.slot][wdb_rd.beat],
          strb: wdb_strb[wdb_rd.slot][wdb_rd.beat]
      };
    end else begin
      wdb_next = '{data: {8{32'hdead_beef}}, strb: {8{4'h5}}};
    end
  endtask

  // One clock edge: take what the unit accepted, check outputs, drive inputs
  // The reset acts from the first edge on, so a random start state may show
  // valid outputs before it.
  bit in_reset = 1'b0;

  always @(posedge clk) begin
    cycle++;
    serve_wdb();

    if (rst_n) begin
      for (int unsigned t = 0; t < NUM_TAG_BANKS; t++) begin
        if (dop_valid[t]) begin
          model_dop(dop[t]);
          arrival_open[bank_of(dop[t].set)].push_back(cycle);
        end
      end
      if (fill_valid && fill_ready) begin
        fills_taken++;
        model_fill(fill_op);
      end
      check_outputs();
    end else if (in_reset && (rdb_wr_valid || wbb_wr_valid || bresp_valid || err_valid || (dq_pop != '0))) begin
      $error("output valid during reset");
      errors++;
    end

    in_reset = !rst_n || (reset_cycles != 0);
    if (reset_cycles != 0) begin
      reset_cycles--;
      rst_n      <= 1'b0;
      dop_valid  <= '0;
      fill_valid <= 1'b0;
      model_reset();
    end else begin
      rst_n <= 1'b1;
      drive();
    end
  end

  task automatic drive();
    hs_dop_t     d;
    hs_fill_op_t f;
    dop_desc_t   desc;
    fill_desc_t  fdesc;

    for (int unsigned t = 0; t < NUM_TAG_BANKS; t++) begin
      bit sent = 1'b0;
      if ((t == 0) && (dop_script0.size() != 0)) begin
        if (build_dop(dop_script0[0], d)) begin
          void'(dop_script0.pop_front());
          sent = 1'b1;
        end
      end else if ((t == 1) && (dop_script1.size() != 0)) begin
        if (build_dop(dop_script1[0], d)) begin
          void'(dop_script1.pop_front());
          sent = 1'b1;
        end
      end else if (random_on && ($urandom_range(99, 0) < random_dop_pct)) begin
        desc = random_dop(t);
        if (desc_rows_known(desc)) begin
          sent = build_dop(desc, d);
        end
      end
      dop_valid[t] <= sent;
      dop[t]       <= sent ? d : hs_dop_t'('0);
      if (sent) begin
        dops_sent++;
      end
    end

    // A fill stays on the port until it is taken.
    if (!fill_valid || fill_ready) begin
      bit sent = 1'b0;
      if (fill_wait != 0) begin
        fill_wait--;
      end else if (fill_script.size() != 0) begin
        if (fill_script[0].delay != 0) begin
          fill_wait = fill_script[0].delay;
          fill_script[0].delay = 0;
        end else if (build_fill(fill_script[0], f)) begin
          void'(fill_script.pop_front());
          sent = 1'b1;
        end
      end else if (random_on && ($urandom_range(99, 0) < random_fill_pct)) begin
        if ((random_around_pct != 0) && ($urandom_range(99, 0) < random_around_pct)) begin
          random_around();
        end else begin
          fdesc = random_fill();
          sent  = build_fill(fdesc, f);
        end
      end
      fill_valid <= sent;
      if (sent) begin
        fill_op <= f;
      end
    end
  endtask

  // Sequences
  function automatic bit model_idle();
    if ((dop_script0.size() != 0) || (dop_script1.size() != 0) || (fill_script.size() != 0))
      return 1'b0;
    if (fill_valid || (dop_valid != '0) || (fill_wait != 0)) return 1'b0;
    for (int i = 0; i < NUM_RDB_ROWS; i++) if (rdb_busy[i]) return 1'b0;
    for (int i = 0; i < NUM_WBB; i++) if (wbb_busy[i]) return 1'b0;
    for (int i = 0; i < NUM_WSLOTS; i++) if (bresp_exp_valid[i]) return 1'b0;
    for (int i = 0; i < NUM_DATA_BANKS; i++) if (credits[i] != DATA_QUEUE_DEPTH) return 1'b0;
    return 1'b1;
  endfunction

  // Waits for all expected outputs and then for pending scrubs and error
  // events, then closes the error accounting of every row.
  task automatic wait_idle(string what);
    int unsigned quiet = 0;
    int unsigned waited = 0;
    random_on = 1'b0;
    while (quiet < QUIET_CYCLES) begin
      @(negedge clk);
      waited++;
      quiet = model_idle() && !err_valid ? quiet + 1 : 0;
      if (waited > TIMEOUT_CYCLES) begin
        $error("%s: no progress after %0d cycles", what, waited);
        errors++;
        $finish;
      end
    end
    foreach (ref_err[k]) begin
      if (ce_seen[k] < ce_min[k]) begin
        $error("%s: row key %0d logged %0d CE, expected at least %0d", what, k, ce_seen[k],
               ce_min[k]);
        errors++;
      end
      if (ue_seen[k] != ue_exp[k]) begin
        $error("%s: row key %0d logged %0d UE, expected %0d", what, k, ue_seen[k], ue_exp[k]);
        errors++;
      end
      ce_min[k]  = 0;
      ce_max[k]  = 0;
      ce_seen[k] = 0;
      ue_exp[k]  = 0;
      ue_seen[k] = 0;
      if (ref_err[k] == ROW_CE_MAYBE) begin
        ref_err[k] = ROW_CLEAN;
      end
    end
  endtask

  // Flips one bit (correctable) or two bits of one word (uncorrectable) in a
  // bank SRAM row. The array must be idle.
  task automatic inject(hs_set_t set, hs_way_t way, int unsigned beat, bit double);
    int unsigned                   bank = bank_of(set);
    hs_data_row_t                  row = row_of(set, way, beat[BEAT_W-1:0]);
    int                            k = key_of(bank, row);
    int unsigned                   word = $urandom_range(WORDS_PER_BEAT - 1, 0);
    int unsigned                   bit0 = $urandom_range(CODE_W - 1, 0);
    int unsigned                   bit1 = (bit0 + $urandom_range(CODE_W - 1, 1)) % CODE_W;
    logic         [DATA_ROW_W-1:0] flip = '0;
    flip[word*CODE_W+bit0] = 1'b1;
    if (double) begin
      flip[word*CODE_W+bit1] = 1'b1;
    end
    unique case (bank)
      0: dut.g_bank[0].u_bank.u_ram.g_flops.mem_q[row] = dut.g_bank[0].u_bank.u_ram.g_flops.mem_q[row] ^ flip;
      1: dut.g_bank[1].u_bank.u_ram.g_flops.mem_q[row] = dut.g_bank[1].u_bank.u_ram.g_flops.mem_q[row] ^ flip;
      2: dut.g_bank[2].u_bank.u_ram.g_flops.mem_q[row] = dut.g_bank[2].u_bank.u_ram.g_flops.mem_q[row] ^ flip;
      default: dut.g_bank[3].u_bank.u_ram.g_flops.mem_q[row] = dut.g_bank[3].u_bank.u_ram.g_flops.mem_q[row] ^ flip;
    endcase
    // A readout marks the double-bit words that the row holds now, while the
    // log may name any word damaged since the row was last written
    if (double) begin
      if (!ref_err.exists(k) || ref_err[k] != ROW_UE) begin
        ref_ue_words[k] = '0;
      end
      ref_ue_words[k][word] = 1'b1;
      inj_ue_words[k] = (inj_ue_words.exists(k) ? inj_ue_words[k] : '0) | (1 << word);
      ref_err[k] = ROW_UE;
      ue_injected++;
    end else begin
      inj_ce_words[k] = (inj_ce_words.exists(k) ? inj_ce_words[k] : '0) | (1 << word);
      ref_err[k] = ROW_CE;
      ce_injected++;
    end
    init_counts(k);
  endtask

  function automatic dop_desc_t make_dop(hs_dact_e act, hs_set_t set, hs_way_t way, bit readout,
                                         hs_beat_mask_t beats, int unsigned strb0,
                                         int unsigned strb1);
    dop_desc_t d;
    d.act          = act;
    d.set          = set;
    d.way          = way;
    d.readout      = readout;
    d.beats        = beats;
    d.strb_kind[0] = strb0;
    d.strb_kind[1] = strb1;
    d.atomic       = '0;
    d.match        = 1'b0;
    return d;
  endfunction

  function automatic dop_desc_t make_atomic(hs_set_t set, hs_way_t way, int unsigned half,
                                            hs_atomic_t op, bit match);
    dop_desc_t d = make_dop(DACT_ATOMIC, set, way, 1'b0, '0, STRB_RANDOM, STRB_RANDOM);
    d.beats[half] = 1'b1;
    d.atomic      = op;
    d.match       = match;
    return d;
  endfunction

  function automatic hs_atomic_t atomic_op(hs_atomic_kind_e kind, hs_atomic_fn_e fn, bit big_endian,
                                           int unsigned size, int unsigned offset);
    hs_atomic_t op;
    op.kind       = kind;
    op.fn         = fn;
    op.big_endian = big_endian;
    op.size       = 3'(size);
    op.offset     = BEAT_OFFSET_W'(offset);
    return op;
  endfunction

  function automatic fill_desc_t make_fill(hs_set_t set, hs_way_t way, int unsigned beat, bit write,
                                           bit to_rdb, int unsigned delay);
    fill_desc_t f;
    f.set    = set;
    f.way    = way;
    f.beat   = beat[BEAT_W-1:0];
    f.write  = write;
    f.to_rdb = to_rdb;
    f.resp   = RESP_OKAY;
    f.delay  = delay;
    f.around = 1'b0;
    f.alu    = 1'b0;
    f.first  = 1'b0;
    f.match  = 1'b0;
    f.atomic = '0;
    return f;
  endfunction

  // Both fill beats of an atomic without allocation. Once a beat has failed,
  // it and every later beat of the fill carry SLVERR.
  function automatic void push_around(hs_set_t set, hs_atomic_t op, int unsigned half, bit fail0,
                                      bit fail1, bit match);
    for (int unsigned b = 0; b < BEATS_PER_LINE; b++) begin
      fill_desc_t f = make_fill(set, 0, b, 1'b0, atomic_returns(op.kind) && (b == half), 0);
      f.around = 1'b1;
      f.alu    = (b == half);
      f.first  = (b == 0);
      f.match  = match;
      f.atomic = op;
      f.resp   = (fail0 || ((b == 1) && fail1)) ? RESP_SLVERR : RESP_OKAY;
      fill_script.push_back(f);
    end
  endfunction

  function automatic void random_around();
    int unsigned bank = $urandom_range(NUM_DATA_BANKS - 1, 0);
    push_around(pool_set(bank, $urandom_range(POOL_SETS - 1, 0)), atomic_random_op(),
                $urandom_range(BEATS_PER_LINE - 1, 0), ($urandom_range(9, 0) == 0),
                ($urandom_range(9, 0) == 0), ($urandom_range(1, 0) == 1));
  endfunction

  function automatic void push_dop(dop_desc_t d);
    if ((int'(d.set) % NUM_TAG_BANKS) == 0) begin
      dop_script0.push_back(d);
    end else begin
      dop_script1.push_back(d);
    end
  endfunction

  task automatic fill_pool();
    for (int unsigned bank = 0; bank < NUM_DATA_BANKS; bank++) begin
      for (int unsigned high = 0; high < POOL_SETS; high++) begin
        for (int unsigned way = 0; way < POOL_WAYS; way++) begin
          for (int unsigned beat = 0; beat < BEATS_PER_LINE; beat++) begin
            fill_script.push_back(
                make_fill(
                pool_set(bank, high), hs_way_t'(way), beat, 1'b1, ($urandom_range(1, 0) == 1), 0));
          end
        end
      end
    end
  endtask

  task automatic read_pool();
    for (int unsigned bank = 0; bank < NUM_DATA_BANKS; bank++) begin
      for (int unsigned high = 0; high < POOL_SETS; high++) begin
        for (int unsigned way = 0; way < POOL_WAYS; way++) begin
          push_dop(make_dop(DACT_READ, pool_set(bank, high), hs_way_t'(way), 1'b0, 2'b11, 0, 0));
        end
      end
    end
  endtask

  // Directed error cases
  task automatic directed_ecc();
    hs_set_t s0 = pool_set(0, 1);
    hs_set_t s1 = pool_set(1, 2);
    hs_set_t s2 = pool_set(2, 3);
    hs_set_t s3 = pool_set(3, 0);

    // A scrub clears a correctable error, so the second read logs nothing
    inject(s3, 1, 0, 1'b0);
    inject(s2, 0, 1, 1'b0);
    push_dop(make_dop(DACT_READ, s3, 1, 1'b0, 2'b01, 0, 0));
    push_dop(make_dop(DACT_NONE, s2, 0, 1'b1, 2'b00, 0, 0));
    wait_idle("correctable error scrubbed");
    push_dop(make_dop(DACT_READ, s3, 1, 1'b0, 2'b11, 0, 0));
    push_dop(make_dop(DACT_READ, s2, 0, 1'b0, 2'b11, 0, 0));
    wait_idle("read after scrub");

    // Correctable error, then a full write of that row right behind the read
    // that queues the scrub: the write must survive.
    inject(s0, 0, 0, 1'b0);
    push_dop(make_dop(DACT_READ, s0, 0, 1'b0, 2'b01, 0, 0));
    push_dop(make_dop(DACT_WRITE, s0, 0, 1'b0, 2'b11, STRB_FULL, STRB_NONE));
    push_dop(make_dop(DACT_READ, s0, 0, 1'b0, 2'b11, 0, 0));
    // The same with a partial write
    inject(s1, 1, 1, 1'b0);
    push_dop(make_dop(DACT_READ, s1, 1, 1'b0, 2'b10, 0, 0));
    push_dop(make_dop(DACT_WRITE, s1, 1, 1'b0, 2'b11, STRB_NONE, STRB_BYTE));
    push_dop(make_dop(DACT_READ, s1, 1, 1'b0, 2'b11, 0, 0));
    // Correctable error, eviction and refill of the way
    inject(s2, 2, 0, 1'b0);
    push_dop(make_dop(DACT_READ, s2, 2, 1'b0, 2'b11, 0, 0));
    push_dop(make_dop(DACT_NONE, s2, 2, 1'b1, 2'b00, 0, 0));
    fill_script.push_back(make_fill(s2, 2, 0, 1'b1, 1'b1, 6));
    fill_script.push_back(make_fill(s2, 2, 1, 1'b1, 1'b0, 0));
    wait_idle("correctable error then write");
    push_dop(make_dop(DACT_READ, s2, 2, 1'b0, 2'b11, 0, 0));
    wait_idle("read after refill");

    // Uncorrectable error under a partial write, then a read, a full write
    // and a read
    inject(s3, 3, 1, 1'b1);
    push_dop(make_dop(DACT_WRITE, s3, 3, 1'b0, 2'b11, STRB_FULL, STRB_WORD));
    push_dop(make_dop(DACT_READ, s3, 3, 1'b0, 2'b11, 0, 0));
    push_dop(make_dop(DACT_WRITE, s3, 3, 1'b0, 2'b11, STRB_NONE, STRB_FULL));
    push_dop(make_dop(DACT_READ, s3, 3, 1'b0, 2'b11, 0, 0));
    // Uncorrectable error in a victim readout poisons the beat
    inject(s1, 0, 0, 1'b1);
    push_dop(make_dop(DACT_WRITE, s1, 0, 1'b1, 2'b00, STRB_FULL, STRB_FULL));
    push_dop(make_dop(DACT_READ, s1, 0, 1'b0, 2'b11, 0, 0));
    // Correctable error met by a partial write is corrected in place
    inject(s0, 1, 1, 1'b0);
    push_dop(make_dop(DACT_WRITE, s0, 1, 1'b0, 2'b11, STRB_RANDOM, STRB_RANDOM));
    push_dop(make_dop(DACT_READ, s0, 1, 1'b0, 2'b11, 0, 0));
    wait_idle("uncorrectable errors");
  endtask

  // RDB beats or fills taken per cycle over a window, once the stream runs
  task automatic stream_rate(bit fills, int unsigned window, string figure, string unit,
                             string stream, string idle);
    longint unsigned start_cycle;
    longint unsigned start_count;
    real             rate;
    repeat (10) @(negedge clk);
    start_cycle = cycle;
    start_count = fills ? fills_taken : rdb_beats;
    repeat (window) @(negedge clk);
    rate = real'((fills ? fills_taken : rdb_beats) - start_count) / real'(cycle - start_cycle);
    $display("%s: %0.3f %s per cycle", figure, rate, unit);
    if (rate < 0.95) begin
      $error("%s below one beat per cycle", stream);
      errors++;
    end
    wait_idle(idle);
  endtask

  // Streams read hits over all banks and fills into one bank, and measures
  // the RDB beats and fills taken per cycle.
  task automatic throughput();
    for (int unsigned n = 0; n < 160; n++) begin
      int unsigned bank = n % NUM_DATA_BANKS;
      push_dop(make_dop(
               DACT_READ,
               pool_set(
                   bank, (n / 4) % POOL_SETS
               ),
               hs_way_t'(n % POOL_WAYS),
               1'b0,
               2'b11,
               0,
               0
               ));
    end
    stream_rate(1'b0, 128, "read hits", "RDB beats", "read hit stream", "read stream");

    for (int unsigned n = 0; n < 256; n++) begin
      fill_script.push_back(make_fill(
                            pool_set(
                                2, n % POOL_SETS
                            ),
                            hs_way_t'((n / 8) % POOL_WAYS),
                            n % BEATS_PER_LINE,
                            1'b1,
                            1'b1,
                            0
                            ));
    end
    stream_rate(1'b1, 200, "fills", "beats", "fill stream", "fill stream");
  endtask

  function automatic void timing_clear();
    for (int unsigned b = 0; b < NUM_DATA_BANKS; b++) begin
      arrival_done[b].delete();
      pop_done[b].delete();
    end
    rdb_done.delete();
    bresp_done.delete();
  endfunction

  // An operation with nothing to move (an invalidate, or no action, without a
  // readout) takes one issue cycle, and a credit comes back one cycle after the
  // operation's last row access issues. On an idle bank its credit therefore
  // returns as soon after arrival as that of a one-beat read, and a run of
  // them sent back to back leaves the bank as fast as it arrives, so a read
  // queued behind the run starts as it would on an idle bank.
  localparam int unsigned EMPTY_RUN = 6;

  task automatic empty_ops();
    for (int unsigned bank = 0; bank < NUM_DATA_BANKS; bank++) begin
      hs_set_t         set = pool_set(bank, (bank + 3) % POOL_SETS);
      longint unsigned read_credit;
      longint unsigned read_rdb;
      string           what = $sformatf("empty operations, bank %0d", bank);

      // Reference: one one-beat read on the idle bank
      timing_clear();
      timing_on = 1'b1;
      push_dop(make_dop(DACT_READ, set, 0, 1'b0, 2'b01, 0, 0));
      wait_idle({what, ", lone read"});
      timing_on = 1'b0;
      if ((pop_done[bank].size() != 1) || (rdb_done.size() != 1)) begin
        $error("%s: lone read gave %0d credits and %0d RDB beats", what, pop_done[bank].size(),
               rdb_done.size());
        errors++;
        continue;
      end
      read_credit = pop_done[bank][0] - arrival_done[bank][0];
      read_rdb    = rdb_done[0] - arrival_done[bank][0];

      // Each kind alone
      for (int unsigned k = 0; k < 2; k++) begin
        hs_dact_e act = (k == 0) ? DACT_INVAL : DACT_NONE;
        timing_clear();
        timing_on = 1'b1;
        push_dop(make_dop(act, set, 1, 1'b0, 2'b00, 0, 0));
        wait_idle({what, ", lone empty operation"});
        timing_on = 1'b0;
        if (pop_done[bank].size() != 1) begin
          $error("%s: lone %s gave %0d credits", what, act.name(), pop_done[bank].size());
          errors++;
        end else if (pop_done[bank][0] - arrival_done[bank][0] != read_credit) begin
          $error("%s: credit of a lone %s back %0d cycles after arrival, a one-beat read's %0d",
                 what, act.name(), pop_done[bank][0] - arrival_done[bank][0], read_credit);
          errors++;
        end
      end

      // A run back to back with a one-beat read behind it
      timing_clear();
      timing_on = 1'b1;
      for (int unsigned n = 0; n < EMPTY_RUN; n++) begin
        push_dop(make_dop((n % 2 == 0) ? DACT_INVAL : DACT_NONE, set, hs_way_t'(n % POOL_WAYS),
                          1'b0, 2'b00, 0, 0));
      end
      push_dop(make_dop(DACT_READ, set, 2, 1'b0, 2'b01, 0, 0));
      wait_idle({what, ", run"});
      timing_on = 1'b0;
      if ((pop_done[bank].size() != EMPTY_RUN + 1) || (rdb_done.size() != 1)) begin
        $error("%s: run gave %0d credits and %0d RDB beats", what, pop_done[bank].size(),
               rdb_done.size());
        errors++;
        continue;
      end
      if (arrival_done[bank][EMPTY_RUN] - arrival_done[bank][0] != EMPTY_RUN) begin
        $error("%s: run not sent back to back (%0d cycles for %0d operations)", what,
               arrival_done[bank][EMPTY_RUN] - arrival_done[bank][0], EMPTY_RUN + 1);
        errors++;
        continue;
      end
      for (int unsigned n = 0; n <= EMPTY_RUN; n++) begin
        if (pop_done[bank][n] - arrival_done[bank][n] != read_credit) begin
          $error("%s: credit of operation %0d of the run back %0d cycles after arrival, expected %0d",
                 what, n, pop_done[bank][n] - arrival_done[bank][n], read_credit);
          errors++;
        end
      end
      if (rdb_done[0] - arrival_done[bank][EMPTY_RUN] != read_rdb) begin
        $error("%s: read behind the run wrote the RDB %0d cycles after arrival, on an idle bank %0d",
               what, rdb_done[0] - arrival_done[bank][EMPTY_RUN], read_rdb);
        errors++;
      end
      $display("%s: credit %0d and RDB beat %0d cycles after arrival", what, read_credit, read_rdb);
    end
  endtask


  // Raw SRAM row, check bits included
  function automatic logic [DATA_ROW_W-1:0] raw_row(hs_set_t set, hs_way_t way, int unsigned beat);
    hs_data_row_t row = row_of(set, way, beat[BEAT_W-1:0]);
    unique case (bank_of(set))
      0: return dut.g_bank[0].u_bank.u_ram.g_flops.mem_q[row];
      1: return dut.g_bank[1].u_bank.u_ram.g_flops.mem_q[row];
      2: return dut.g_bank[2].u_bank.u_ram.g_flops.mem_q[row];
      default: return dut.g_bank[3].u_bank.u_ram.g_flops.mem_q[row];
    endcase
  endfunction

  // Row of the pool for the n-th directed atomic, every bank and half in turn
  function automatic hs_set_t atomic_set(int unsigned n);
    return pool_set(n % NUM_DATA_BANKS, (n / NUM_DATA_BANKS) % POOL_SETS);
  endfunction

  function automatic hs_way_t atomic_way(int unsigned n);
    return hs_way_t'((n / (NUM_DATA_BANKS * POOL_SETS)) % POOL_WAYS);
  endfunction

  function automatic int unsigned atomic_half(int unsigned n);
    return (n / NUM_DATA_BANKS) % BEATS_PER_LINE;
  endfunction

  function automatic int unsigned random_offset(int unsigned bytes);
    return $urandom_range(BEAT_BYTES / bytes - 1, 0) * bytes;
  endfunction

  // Directed atomics. Each hit is followed by a read of its line in the same
  // bank queue, which must wait for the atomic's write.
  task automatic directed_atomics();
    int unsigned     n = 0;
    hs_atomic_t      op;
    hs_atomic_kind_e kinds[4] = '{ATOMIC_STORE, ATOMIC_LOAD, ATOMIC_SWAP, ATOMIC_COMPARE};
    hs_set_t         set;
    hs_way_t         way;

    // Clean rows first, since the random phases leave errors behind
    fill_pool();
    wait_idle("rows rewritten for atomics");

    // Store and load: every function, both endiannesses, 1 to 8 bytes
    for (int unsigned k = 0; k < 2; k++) begin
      for (int unsigned f = 0; f < 8; f++) begin
        for (int unsigned e = 0; e < 2; e++) begin
          for (int unsigned size = 0; size < 4; size++) begin
            op = atomic_op(kinds[k], hs_atomic_fn_e'(f), e[0], size, random_offset(1 << size));
            push_dop(make_atomic(atomic_set(n), atomic_way(n), atomic_half(n), op, 1'b0));
            push_dop(make_dop(DACT_READ, atomic_set(n), atomic_way(n), 1'b0, 2'b11, 0, 0));
            n++;
          end
        end
      end
    end
    wait_idle("atomic store and load");

    // Swap of 1 to 8 bytes, compare of 2 to 32 bytes at both places in its
    // container, with and without a match
    for (int unsigned size = 0; size < 4; size++) begin
      op = atomic_op(ATOMIC_SWAP, ATOMIC_ADD, 1'b0, size, random_offset(1 << size));
      push_dop(make_atomic(atomic_set(n), atomic_way(n), atomic_half(n), op, 1'b0));
      push_dop(make_dop(DACT_READ, atomic_set(n), atomic_way(n), 1'b0, 2'b11, 0, 0));
      n++;
    end
    for (int unsigned size = 1; size < 6; size++) begin
      int unsigned bytes = 1 << (size - 1);
      for (int unsigned place = 0; place < 4; place++) begin
        int unsigned offset = random_offset(2 * bytes) + ((place % 2) * bytes);
        op = atomic_op(ATOMIC_COMPARE, ATOMIC_ADD, 1'b0, size, offset);
        push_dop(make_atomic(atomic_set(n), atomic_way(n), atomic_half(n), op, place / 2 == 0));
        push_dop(make_dop(DACT_READ, atomic_set(n), atomic_way(n), 1'b0, 2'b11, 0, 0));
        n++;
      end
    end
    wait_idle("atomic swap and compare");

    // Atomics back to back in one bank, on one row and on rows of their own,
    // with other accesses of the bank between them
    for (int unsigned spread = 0; spread < 2; spread++) begin
      timing_clear();
      timing_on = 1'b1;
      for (int unsigned i = 0; i < 8; i++) begin
        set = pool_set(1, spread ? (i % POOL_SETS) : 2);
        way = hs_way_t'(spread ? (i / POOL_SETS) : 1);
        op  = atomic_op(ATOMIC_STORE, ATOMIC_ADD, 1'b0, 3, 8 * (i % 4));
        push_dop(make_atomic(set, way, 0, op, 1'b0));
      end
      wait_idle("atomics back to back");
      timing_on = 1'b0;
      if (bresp_done.size() != 8) begin
        $error("atomics back to back: %0d responses", bresp_done.size());
        errors++;
      end else begin
        $display("atomics back to back in one bank, %s: B every %0.1f cycles",
                 spread ? "rows of their own" : "one row",
                 real'(bresp_done[7] - bresp_done[0]) / 7.0);
      end
      for (int unsigned i = 0; i < 8; i++) begin
        set = pool_set(1, 3);
        op  = atomic_random_op();
        push_dop(make_atomic(set, hs_way_t'(i % 2), i % 2, op, 1'b1));
        push_dop(make_dop((i % 2) ? DACT_WRITE : DACT_READ, set, hs_way_t'(2 + i % 2), 1'b0, 2'b11,
                          STRB_RANDOM, STRB_BYTE));
        push_dop(make_dop(DACT_READ, set, hs_way_t'(i % 2), 1'b0, 2'b11, 0, 0));
      end
      wait_idle("atomics among other accesses");
    end

    // A correctable error is corrected into the result and the row rewritten,
    // so the read behind it logs nothing
    foreach (kinds[k]) begin
      set = atomic_set(k);
      way = atomic_way(k);
      inject(set, way, k % 2, 1'b0);
      op = atomic_random_op();
      op.kind = kinds[k];
      if (kinds[k] == ATOMIC_COMPARE) begin
        op.size   = 3'd3;
        op.offset = BEAT_OFFSET_W'(random_offset(4));
      end else begin
        op.size   = 3'd2;
        op.offset = BEAT_OFFSET_W'(random_offset(4));
      end
      push_dop(make_atomic(set, way, k % 2, op, 1'b1));
      push_dop(make_dop(DACT_READ, set, way, 1'b0, 2'b11, 0, 0));
    end
    wait_idle("atomics on correctable errors");

    // A double-bit error answers SLVERR and leaves the row's bits as they were
    foreach (kinds[k]) begin
      logic [DATA_ROW_W-1:0] stored;
      set = atomic_set(k + 4);
      way = atomic_way(k + 4);
      inject(set, way, k % 2, 1'b1);
      stored = raw_row(set, way, k % 2);
      op = atomic_random_op();
      op.kind = kinds[k];
      op.size = 3'd1;
      op.offset = BEAT_OFFSET_W'(random_offset(2));
      push_dop(make_atomic(set, way, k % 2, op, 1'b1));
      wait_idle("atomic on an uncorrectable error");
      if (raw_row(set, way, k % 2) !== stored) begin
        $error("atomic %s on an uncorrectable error wrote its row", kinds[k].name());
        errors++;
      end
      push_dop(make_dop(DACT_WRITE, set, way, 1'b0, 2'b11, STRB_FULL, STRB_FULL));
      push_dop(make_dop(DACT_READ, set, way, 1'b0, 2'b11, 0, 0));
      wait_idle("row rewritten after an uncorrectable error");
    end

    // Written around: every kind on either half, with good beats, a failed
    // beat of its half, and a failed beat on the other half
    foreach (kinds[k]) begin
      for (int unsigned half = 0; half < BEATS_PER_LINE; half++) begin
        for (int unsigned fail = 0; fail < 3; fail++) begin
          bit own_fails = (fail == 1);
          bit other_fails = (fail == 2);
          op = atomic_random_op();
          op.kind = kinds[k];
          if (kinds[k] != ATOMIC_COMPARE) begin
            op.size = 3'(fail + half);
            op.offset = BEAT_OFFSET_W'(random_offset(1 << op.size));
          end
          push_around(pool_set(k, fail), op, half, (half == 0) ? own_fails : other_fails,
                      (half == 0) ? other_fails : own_fails, !other_fails);
        end
      end
    end
    wait_idle("atomics written around");
  endtask

  task automatic random_phase(int unsigned cycles, bit with_reset);
    int unsigned reset_at = $urandom_range(cycles - 1, cycles / 4);
    // Errors in a few idle rows first
    for (int unsigned i = 0; i < 3; i++) begin
      int unsigned bank = $urandom_range(NUM_DATA_BANKS - 1, 0);
      hs_set_t     set = pool_set(bank, $urandom_range(POOL_SETS - 1, 0));
      hs_way_t     way = hs_way_t'($urandom_range(POOL_WAYS - 1, 0));
      int unsigned beat = $urandom_range(BEATS_PER_LINE - 1, 0);
      int          k = key_of(bank, row_of(set, way, beat[BEAT_W-1:0]));
      if (ref_mem.exists(k) && (!ref_err.exists(k) || (ref_err[k] == ROW_CLEAN))) begin
        inject(set, way, beat, ($urandom_range(2, 0) == 0));
      end
    end
    random_dop_pct  = $urandom_range(90, 20);
    random_fill_pct = $urandom_range(80, 10);
    random_on       = 1'b1;
    for (int unsigned c = 0; c < cycles; c++) begin
      @(negedge clk);
      if (with_reset && (c == reset_at)) begin
        random_on    = 1'b0;
        reset_cycles = 3;
        @(negedge clk);
        while (reset_cycles != 0) begin
          @(negedge clk);
        end
        // Accesses that need no known row go in the first cycle after reset.
        push_dop(make_dop(DACT_AROUND, pool_set(0, 0), 0, 1'b0, 2'b00, STRB_RANDOM, STRB_FULL));
        push_dop(make_dop(DACT_ERROR, pool_set(1, 0), 0, 1'b0, 2'b11, 0, 0));
        fill_pool();
        wait_idle("reset in traffic");
        random_on = 1'b1;
      end
    end
    wait_idle("random traffic");
  endtask

  initial begin
    int unsigned seed;
    int unsigned phases;
    seed   = 1;
    phases = 12;
    // The simulator's seed holds unless +seed is given.
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    void'($value$plusargs("phases=%d", phases));
    trace = $test$plusargs("trace");
    model_reset();
    reset_cycles = 4;
    repeat (6) @(negedge clk);

    fill_pool();
    wait_idle("initial fills");
    read_pool();
    wait_idle("read back");
    directed_ecc();
    throughput();
    empty_ops();
    for (int unsigned p = 0; p < phases; p++) begin
      random_phase(1500, (p % 4) == 3);
    end
    directed_atomics();
    random_atomic_pct = 25;
    random_around_pct = 20;
    for (int unsigned p = 0; p < phases / 2; p++) begin
      random_phase(1500, (p % 4) == 3);
    end

    $display("cycles %0d, dops %0d, fills %0d, RDB beats %0d", cycle, dops_sent, fills_taken,
             rdb_beats);
    $display("injected %0d CE, %0d UE; logged %0d CE, %0d UE; %0d SLVERR bresps", ce_injected,
             ue_injected, ce_logged, ue_logged, bresp_slverr);
    $display("atomics: %0d hits, %0d written around, %0d compares equal, %0d differ, %0d SLVERR",
             atomic_hits, atomic_arounds, compare_equal, compare_differ, atomic_slverr);
    if (errors != 0) begin
      $error("TEST FAILED: %0d errors", errors);
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
