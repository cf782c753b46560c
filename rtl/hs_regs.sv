// APB register file, event counters, error log and interrupt
//
// Policy, partition, leader, threshold and force-LRU writes land in shadow
// registers and raise a configuration drain; once the tag pipeline and
// prediction engine report idle, the shadow copies move to the live
// configuration and the epoch increments in the same cycle. A re-seed rides on
// the same drain and starts the leader walk in the cycle after the copy. The
// APB setup phase registers the transfer and its address decode, and the
// access phase reads and writes from those registers, so the read mux runs
// from registers to PRDATA and every access still completes without wait
// states.

module hs_regs
  import hs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB4
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [  APB_ADDR_W-1:0] paddr_i,
    input  logic [  APB_DATA_W-1:0] pwdata_i,
    input  logic [APB_DATA_W/8-1:0] pstrb_i,
    input  logic [             2:0] pprot_i,
    output logic                    pready_o,
    output logic [  APB_DATA_W-1:0] prdata_o,
    output logic                    pslverr_o,

    output hs_cfg_t cfg_o,
    output logic    cfg_drain_req_o,
    input  logic    cfg_drain_idle_i,
    output logic    reseed_o,
    output logic    score_clear_o,
    input  logic    init_done_i,

    input logic       [NUM_TAG_BANKS-1:0] commit_valid_i,
    input hs_commit_t [NUM_TAG_BANKS-1:0] commit_i,

    input logic        [ERR_PORTS-1:0] err_valid_i,
    input hs_err_evt_t [ERR_PORTS-1:0] err_i,

    // Maintenance engine
    output logic          maint_start_o,
    output hs_maint_cmd_t maint_cmd_o,
    input  logic          maint_done_i,
    input  logic          maint_error_i,

    output logic irq_o
);

  `include "hs_assert.svh"

  // Register offsets
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_VERSION = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_BUILD = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_EPOCH = 12'h018;
  localparam logic [APB_ADDR_W-1:0] ADDR_LEADERS_MIN = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] ADDR_LEADERS_0 = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_LEADERS_1 = 12'h024;
  localparam logic [APB_ADDR_W-1:0] ADDR_LEADERS_2 = 12'h028;
  localparam logic [APB_ADDR_W-1:0] ADDR_LEADERS_3 = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h030;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h034;
  localparam logic [APB_ADDR_W-1:0] ADDR_STEAL_THRESHOLD = 12'h038;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_CLEAR = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERR_COUNT = 12'h040;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERR_STATUS = 12'h044;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERR_INFO = 12'h048;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERR_ADDR_LO = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERR_ADDR_HI = 12'h050;
  localparam logic [APB_ADDR_W-1:0] ADDR_MAINT_CTRL = 12'h058;
  localparam logic [APB_ADDR_W-1:0] ADDR_MAINT_ADDR_LO = 12'h05C;
  localparam logic [APB_ADDR_W-1:0] ADDR_MAINT_ADDR_HI = 12'h060;
  localparam logic [APB_ADDR_W-1:0] ADDR_MAINT_SETWAY = 12'h064;
  localparam logic [APB_ADDR_W-1:0] ADDR_MAINT_STATUS = 12'h068;

  // Address regions: partition masks, counters and policy blocks
  localparam logic [5:0] PART_REGION = 6'h02;  // 0x080 to 0x0BF
  localparam logic [6:0] ERR_KIND_REGION = 7'h06;  // 0x0C0 to 0x0DF
  localparam logic [3:0] CNT_REGION = 4'h1;  // 0x100 to 0x1FF
  localparam logic [1:0] POLICY_REGION = 2'b01;  // 0x400 to 0x7FF

  // Words of a policy block
  localparam int unsigned WORD_PC_TABLES = 10;
  localparam int unsigned WORD_T_BYPASS = 11;
  localparam int unsigned WORD_T_REVIVE = 12;
  localparam int unsigned WORD_THETA = 13;
  localparam int unsigned WORD_F_INSERT = 14;
  localparam int unsigned WORD_PI_HIT_0 = 15;
  localparam int unsigned WORD_PI_HIT_3 = 18;
  localparam int unsigned WORD_TAU_HIT = 19;
  localparam int unsigned WORD_PI_INS_0 = 20;
  localparam int unsigned WORD_PI_INS_2 = 22;
  localparam int unsigned WORD_TAU_INS = 23;
  localparam int unsigned WORD_SAMPLE_OFFSET = 24;
  localparam int unsigned POLICY_WORD_W = 6;

  // Identification
  localparam logic [31:0] ID_VALUE = 32'h4853_4C43;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [31:0] BUILD_VALUE = {
    1'b0, 7'(NUM_MSHRS), 3'b0, 5'(NUM_WAYS), 4'b0, 4'(SET_W), 4'b0, 4'(NUM_POLICIES)
  };

  // Leader counts, clamped to what the build's sets can hold
  localparam int unsigned LEADERS_BUILD = (LEADERS_RESET > NUM_SETS) ? NUM_SETS : LEADERS_RESET;
  localparam int unsigned LEADERS_MIN_BUILD = (LEADERS_MIN > NUM_SETS) ? NUM_SETS : LEADERS_MIN;

  // Control bits
  localparam int unsigned CTRL_FORCE_LRU = 0;
  localparam int unsigned CTRL_RESEED = 1;

  // Leader count fields are [11:0] of their word
  localparam int unsigned LEADERS_FIELD_W = 12;

  typedef logic [LEADER_CNT_W-1:0] count_t;
  typedef logic [LEADERS_FIELD_W-1:0] count_field_t;

  function automatic count_t clamp_count(count_field_t value);
    return (value > count_field_t'(NUM_SETS)) ? count_t'(NUM_SETS) : count_t'(value);
  endfunction

  // Event counters
  localparam int unsigned CNT_CYCLES = 0;
  localparam int unsigned CNT_PRED_HIT = 1;
  localparam int unsigned CNT_PRED_MISS = 2;
  localparam int unsigned CNT_PRED_BYPASS = 3;
  localparam int unsigned CNT_PRED_NOALLOC = 4;
  localparam int unsigned CNT_WRITE_HIT = 5;
  localparam int unsigned CNT_WRITE_MISS = 6;
  localparam int unsigned CNT_WRITE_AROUND = 7;
  localparam int unsigned CNT_DIRTY_VICTIM = 8;
  localparam int unsigned CNT_WRITEBACK = 9;
  localparam int unsigned CNT_ERROR_RESP = 10;
  localparam int unsigned CNT_FILL_INVAL = 11;
  localparam int unsigned NUM_COUNTERS = 12;
  localparam int unsigned COUNTER_W = 64;
  localparam int unsigned CNT_INDEX_W = 5;

  // Maintenance fields
  localparam int unsigned MAINT_START = 31;
  localparam int unsigned MAINT_SET_FIELD_W = 11;
  localparam int unsigned MAINT_WAY_LSB = 16;
  localparam int unsigned MAINT_WAY_FIELD_W = 4;
  localparam int unsigned MAINT_ADDR_HI_W = ADDR_W - 32;
  localparam int unsigned STATUS_DONE = 1;
  localparam int unsigned STATUS_ERROR = 2;

  // Error log and interrupt. Bits 0 to 6 follow the error kinds, bit 8 is the
  // maintenance completion and the bits between are reserved.
  localparam int unsigned IRQ_W = 9;
  localparam int unsigned IRQ_MAINT_DONE = 8;
  localparam logic [IRQ_W-1:0] IRQ_MASK = 9'h17F;
  localparam int unsigned ERR_SRC_W = 2;
  localparam int unsigned ERR_COUNT_W = 32;
  localparam int unsigned ERR_KIND_W = 3;
  localparam int unsigned ERR_ADD_W = $clog2(ERR_PORTS * ERR_KINDS + 1);
  localparam int unsigned ERR_KIND_ADD_W = $clog2(ERR_PORTS + 1);

  localparam int unsigned HALF_W = COUNTER_W / 2;

  typedef logic [HALF_W-1:0] half_t;

  // Field packing
  function automatic logic [31:0] yout_word(hs_yout_t value);
    return {{(32 - YOUT_W) {value[YOUT_W-1]}}, value};
  endfunction

  function automatic logic [31:0] feat_word(hs_feat_desc_t desc);
    logic [31:0] word;
    word        = '0;
    word[2:0]   = desc.kind;
    word[13:8]  = desc.assoc;
    word[19:16] = desc.shift;
    word[27:24] = desc.hist;
    word[31]    = desc.xor_pc;
    return word;
  endfunction

  // Kind 7 is no feature and is kept as bias
  function automatic hs_feat_desc_t feat(logic [2:0] kind, logic [FEAT_ASSOC_W-1:0] assoc,
                                         logic [3:0] shift, logic [HIST_IDX_W-1:0] hist,
                                         logic xor_pc);
    hs_feat_desc_t desc;
    desc.kind   = (kind == 3'd7) ? FEAT_BIAS : hs_feat_kind_e'(kind);
    desc.assoc  = assoc;
    desc.shift  = shift;
    desc.hist   = hist;
    desc.xor_pc = xor_pc;
    return desc;
  endfunction

  function automatic logic [31:0] tau_word(logic [2:0][4:0] tau);
    return {11'b0, tau[2], 3'b0, tau[1], 3'b0, tau[0]};
  endfunction

  // Policy block read and write
  function automatic logic [31:0] policy_read(hs_policy_cfg_t cfg, logic [POLICY_WORD_W-1:0] word);
    logic [31:0] value;
    value = '0;
    for (int unsigned f = 0; f < NUM_HASHED; f++) begin
      if (int'(word) == f) begin
        value = feat_word(cfg.feat[f]);
      end
    end
    for (int unsigned i = 0; i <= WORD_PI_HIT_3 - WORD_PI_HIT_0; i++) begin
      if (int'(word) == WORD_PI_HIT_0 + i) begin
        value = yout_word(cfg.pi_hit[i]);
      end
    end
    for (int unsigned i = 0; i <= WORD_PI_INS_2 - WORD_PI_INS_0; i++) begin
      if (int'(word) == WORD_PI_INS_0 + i) begin
        value = yout_word(cfg.pi_ins[i]);
      end
    end
    case (int'(word))
      WORD_PC_TABLES:     value = {31'b0, cfg.pc_tables_en};
      WORD_T_BYPASS:      value = yout_word(cfg.t_bypass);
      WORD_T_REVIVE:      value = yout_word(cfg.t_revive);
      WORD_THETA:         value = yout_word(cfg.theta);
      WORD_F_INSERT:      value = yout_word(cfg.f_insert);
      WORD_TAU_HIT:       value = tau_word(cfg.tau_hit);
      WORD_TAU_INS:       value = tau_word(cfg.tau_ins);
      WORD_SAMPLE_OFFSET: value = 32'(cfg.sample_offset);
      default:            ;
    endcase
    return value;
  endfunction

  // Reserved bits of a written word are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic hs_policy_cfg_t policy_write(
      hs_policy_cfg_t cfg, logic [POLICY_WORD_W-1:0] word, logic [31:0] value);
    hs_policy_cfg_t next;
    next = cfg;
    for (int unsigned f = 0; f < NUM_HASHED; f++) begin
      if (int'(word) == f) begin
        next.feat[f] = feat(value[2:0], value[13:8], value[19:16], value[27:24], value[31]);
      end
    end
    for (int unsigned i = 0; i <= WORD_PI_HIT_3 - WORD_PI_HIT_0; i++) begin
      if (int'(word) == WORD_PI_HIT_0 + i) begin
        next.pi_hit[i] = value[YOUT_W-1:0];
      end
    end
    for (int unsigned i = 0; i <= WORD_PI_INS_2 - WORD_PI_INS_0; i++) begin
      if (int'(word) == WORD_PI_INS_0 + i) begin
        next.pi_ins[i] = value[YOUT_W-1:0];
      end
    end
    case (int'(word))
      WORD_PC_TABLES:     next.pc_tables_en = value[0];
      WORD_T_BYPASS:      next.t_bypass = value[YOUT_W-1:0];
      WORD_T_REVIVE:      next.t_revive = value[YOUT_W-1:0];
      WORD_THETA:         next.theta = value[YOUT_W-1:0];
      WORD_F_INSERT:      next.f_insert = value[YOUT_W-1:0];
      WORD_TAU_HIT:       next.tau_hit = {value[20:16], value[12:8], value[4:0]};
      WORD_TAU_INS:       next.tau_ins = {value[20:16], value[12:8], value[4:0]};
      WORD_SAMPLE_OFFSET: next.sample_offset = value[SET_W-1:0];
      default:            ;
    endcase
    return next;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Policy reset values
  function automatic hs_policy_cfg_t policy_reset(int unsigned policy);
    hs_policy_cfg_t cfg;
    cfg.feat[0]       = feat(FEAT_PC, 6'd16, 4'd0, 4'd0, 1'b0);
    cfg.feat[1]       = feat(FEAT_PC, 6'd8, 4'd2, 4'd1, 1'b1);
    cfg.feat[2]       = feat(FEAT_PC, 6'd12, 4'd0, 4'd2, 1'b1);
    cfg.feat[3]       = feat(FEAT_PC, 6'd20, 4'd1, 4'd4, 1'b1);
    cfg.feat[4]       = feat(FEAT_TAG, 6'd16, 4'd4, 4'd0, 1'b1);
    cfg.feat[5]       = feat(FEAT_TAG, 6'd6, 4'd0, 4'd1, 1'b0);
    cfg.feat[6]       = feat(FEAT_OFFSET, 6'd16, 4'd0, 4'd0, 1'b1);
    cfg.feat[7]       = feat(FEAT_INSERT, 6'd20, 4'd0, 4'd0, 1'b1);
    cfg.feat[8]       = feat(FEAT_BIAS, 6'd20, 4'd0, 4'd0, 1'b1);
    cfg.feat[9]       = feat(FEAT_LASTMISS, 6'd16, 4'd0, 4'd0, 1'b0);
    cfg.pc_tables_en  = 1'b1;
    cfg.t_bypass      = 13'sd96;
    cfg.t_revive      = 13'sd16;
    cfg.theta         = 13'sd64;
    cfg.f_insert      = -13'sd4096;
    cfg.pi_hit[0]     = 13'sd96;
    cfg.pi_hit[1]     = 13'sd64;
    cfg.pi_hit[2]     = 13'sd32;
    cfg.pi_hit[3]     = 13'sd16;
    cfg.tau_hit[0]    = 5'd12;
    cfg.tau_hit[1]    = 5'd8;
    cfg.tau_hit[2]    = 5'd4;
    cfg.pi_ins[0]     = 13'sd64;
    cfg.pi_ins[1]     = 13'sd32;
    cfg.pi_ins[2]     = 13'sd8;
    cfg.tau_ins[0]    = 5'd15;
    cfg.tau_ins[1]    = 5'd12;
    cfg.tau_ins[2]    = 5'd8;
    cfg.sample_offset = SET_W'(2 * policy + 1);
    return cfg;
  endfunction

  // Counter events of one commit record entry. Only the fields that classify
  // an entry are read, so the rest of the record is waived.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [NUM_COUNTERS-1:0] commit_events(hs_commit_t rec);
    logic [NUM_COUNTERS-1:0] events;
    logic                    around;
    events = '0;
    around = 1'b0;
    if (rec.op == OP_FILL_INVAL) begin
      events[CNT_FILL_INVAL] = 1'b1;
    end else if (rec.resp != RESP_OKAY) begin
      events[CNT_ERROR_RESP] = 1'b1;
    end else if (rec.predicted) begin
      around = (rec.op == OP_ATOMIC) && !rec.from_fill &&
          (rec.outcome inside {OUT_BYPASS, OUT_NOALLOC});
      events[CNT_PRED_HIT] = (rec.outcome == OUT_HIT);
      events[CNT_PRED_MISS] = (rec.outcome == OUT_MISS);
      events[CNT_PRED_BYPASS] = (rec.outcome == OUT_BYPASS);
      events[CNT_PRED_NOALLOC] = (rec.outcome == OUT_NOALLOC);
    end else if (rec.op == OP_WRITE) begin
      around                   = (rec.outcome == OUT_NOALLOC);
      events[CNT_WRITE_HIT]    = (rec.outcome == OUT_HIT);
      events[CNT_WRITE_MISS]   = (rec.outcome == OUT_MISS);
      events[CNT_WRITE_AROUND] = around;
    end
    if (rec.op != OP_FILL_INVAL && rec.resp == RESP_OKAY && rec.outcome == OUT_MISS &&
        rec.victim_valid && rec.victim_dirty) begin
      events[CNT_DIRTY_VICTIM] = 1'b1;
    end
    events[CNT_WRITEBACK] = events[CNT_DIRTY_VICTIM] || around;
    return events;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // APB phases
  logic setup;
  logic access;
  logic write;

  assign setup  = psel_i && !penable_i;
  assign access = psel_i && penable_i;

  // Setup phase decode, from the ports
  logic                     aligned;
  logic                     setup_part;
  logic                     setup_cnt;
  logic                     setup_err_kind;
  logic                     setup_policy;
  logic                     mapped;
  logic [  CNT_INDEX_W-1:0] setup_cnt_index;
  logic [   ERR_KIND_W-1:0] setup_err_kind_index;
  logic [POLICY_WORD_W-1:0] setup_policy_word;

  assign aligned = (paddr_i[1:0] == 2'b00);
  assign setup_cnt_index = paddr_i[7:3];
  assign setup_err_kind_index = paddr_i[4:2];
  assign setup_policy_word = paddr_i[7:2];
  assign setup_part = aligned && (paddr_i[11:6] == PART_REGION);
  assign setup_cnt = aligned && (paddr_i[11:8] == CNT_REGION) &&
      (32'(setup_cnt_index) < NUM_COUNTERS);
  assign setup_err_kind = aligned && (paddr_i[11:5] == ERR_KIND_REGION) &&
      (32'(setup_err_kind_index) < ERR_KINDS);
  assign setup_policy = aligned && (paddr_i[11:10] == POLICY_REGION) &&
      (setup_policy_word <= POLICY_WORD_W'(WORD_SAMPLE_OFFSET));

  always_comb begin
    unique case (paddr_i)
      ADDR_ID, ADDR_VERSION, ADDR_BUILD, ADDR_CTRL, ADDR_STATUS, ADDR_EPOCH,
      ADDR_LEADERS_MIN, ADDR_LEADERS_0, ADDR_LEADERS_1, ADDR_LEADERS_2,
      ADDR_LEADERS_3, ADDR_IRQ_STATUS, ADDR_IRQ_ENABLE, ADDR_STEAL_THRESHOLD, ADDR_CNT_CLEAR,
      ADDR_ERR_COUNT, ADDR_ERR_STATUS, ADDR_ERR_INFO, ADDR_ERR_ADDR_LO,
      ADDR_ERR_ADDR_HI, ADDR_MAINT_CTRL, ADDR_MAINT_ADDR_LO, ADDR_MAINT_ADDR_HI,
      ADDR_MAINT_SETWAY, ADDR_MAINT_STATUS:
      mapped = 1'b1;
      default: mapped = setup_part || setup_cnt || setup_err_kind || setup_policy;
    endcase
  end

  // Transfer registers. The APB protocol keeps PADDR, PWRITE, PWDATA and
  // PSTRB stable from the setup phase through the access phase, so the access
  // phase takes them from here and the ports only reach registers in the
  // setup phase.
  logic [  APB_ADDR_W-1:0] addr_q;
  logic                    write_q;
  logic [  APB_DATA_W-1:0] wdata_q;
  logic [APB_DATA_W/8-1:0] strb_q;
  logic                    mapped_q;
  logic                    in_part_q;
  logic                    in_cnt_q;
  logic                    in_err_kind_q;
  logic                    in_policy_q;
  logic                    read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addr_q        <= '0;
      write_q       <= 1'b0;
      wdata_q       <= '0;
      strb_q        <= '0;
      mapped_q      <= 1'b0;
      in_part_q     <= 1'b0;
      in_cnt_q      <= 1'b0;
      in_err_kind_q <= 1'b0;
      in_policy_q   <= 1'b0;
    end else if (setup) begin
      addr_q        <= paddr_i;
      write_q       <= pwrite_i;
      wdata_q       <= pwdata_i;
      strb_q        <= pstrb_i;
      mapped_q      <= mapped;
      in_part_q     <= setup_part;
      in_cnt_q      <= setup_cnt;
      in_err_kind_q <= setup_err_kind;
      in_policy_q   <= setup_policy;
    end
  end

  // Read data is driven only in the access phase of a mapped read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
    end else begin
      read_q <= setup && !pwrite_i && mapped;
    end
  end

  assign write = access && write_q;

  // Access phase fields, from the transfer registers
  logic [   APB_DATA_W-1:0] byte_mask;
  logic [       PART_W-1:0] part_index;
  logic [  CNT_INDEX_W-1:0] cnt_index;
  logic                     cnt_hi;
  logic [   ERR_KIND_W-1:0] err_kind_index;
  logic [              1:0] policy_index;
  logic [POLICY_WORD_W-1:0] policy_word;
  logic                     policy_built;

  always_comb begin
    for (int b = 0; b < APB_DATA_W / 8; b++) begin
      byte_mask[8*b+:8] = {8{strb_q[b]}};
    end
  end

  assign part_index = addr_q[5:2];
  assign cnt_index = addr_q[7:3];
  assign cnt_hi = addr_q[2];
  assign err_kind_index = addr_q[4:2];
  assign policy_index = addr_q[9:8];
  assign policy_word = addr_q[7:2];
  assign policy_built = (32'(policy_index) < NUM_POLICIES);

  // State
  logic                                                 force_lru_shadow_q;
  logic                                                 force_lru_shadow_d;
  hs_way_mask_t   [    NUM_PARTS-1:0]                   part_mask_shadow_q;
  hs_way_mask_t   [    NUM_PARTS-1:0]                   part_mask_shadow_d;
  hs_policy_cfg_t [ NUM_POLICIES-1:0]                   policy_shadow_q;
  hs_policy_cfg_t [ NUM_POLICIES-1:0]                   policy_shadow_d;
  logic                                                 force_lru_q;
  count_t         [ NUM_POLICIES-1:0]                   leaders_shadow_q;
  count_t         [ NUM_POLICIES-1:0]                   leaders_shadow_d;
  count_t         [ NUM_POLICIES-1:0]                   leaders_q;
  count_t                                               leader_min_shadow_q;
  count_t                                               leader_min_shadow_d;
  count_t                                               leader_min_q;
  logic           [  STEAL_THR_W-1:0]                   threshold_shadow_q;
  logic           [  STEAL_THR_W-1:0]                   threshold_shadow_d;
  logic           [  STEAL_THR_W-1:0]                   threshold_q;
  logic                                                 reseed_req_q;
  logic                                                 reseed_req_d;
  logic                                                 min_written_q;
  logic                                                 min_written_d;
  logic                                                 reseed_q;
  logic                                                 score_clear_q;
  hs_way_mask_t   [    NUM_PARTS-1:0]                   part_mask_q;
  hs_policy_cfg_t [ NUM_POLICIES-1:0]                   policy_q;
  hs_epoch_t                                            epoch_q;
  logic                                                 drain_q;
  logic                                                 drain_d;
  logic                                                 copy;
  logic                                                 shadow_write;

  logic           [NUM_TAG_BANKS-1:0][NUM_COUNTERS-1:0] event_q;
  half_t          [ NUM_COUNTERS-1:0]                   count_lo_q;
  half_t          [ NUM_COUNTERS-1:0]                   count_hi_q;
  logic           [ NUM_COUNTERS-1:0]                   carry_q;
  half_t                                                cnt_hold_q;
  half_t                                                cnt_lo_sample_q;
  logic                                                 cnt_clear;

  logic           [        IRQ_W-1:0]                   irq_status_q;
  logic           [        IRQ_W-1:0]                   irq_status_d;
  logic           [        IRQ_W-1:0]                   irq_enable_q;
  logic           [  ERR_COUNT_W-1:0]                   err_count_q;
  logic           [    ERR_KINDS-1:0][ ERR_COUNT_W-1:0] err_kind_count_q;
  logic                                                 err_valid_q;
  logic                                                 err_overflow_q;
  hs_err_evt_t                                          err_evt_q;
  logic           [    ERR_SRC_W-1:0]                   err_source_q;

  logic                                                 slverr_q;

  // Read mux
  logic           [             31:0]                   read_value;

  function automatic logic [31:0] leaders_read(int unsigned policy);
    logic [31:0] value;
    value = '0;
    for (int unsigned p = 0; p < NUM_POLICIES; p++) begin
      if (p == policy) begin
        value = 32'(leaders_shadow_q[p]);
      end
    end
    return value;
  endfunction

  // Counter selects by address. The loops keep every index inside its array,
  // because an offset past the last entry decodes as unmapped.
  function automatic half_t count_lo_read(logic [CNT_INDEX_W-1:0] index);
    half_t value;
    value = '0;
    for (int unsigned n = 0; n < NUM_COUNTERS; n++) begin
      if (32'(index) == n) begin
        value = count_lo_q[n];
      end
    end
    return value;
  endfunction

  function automatic half_t count_hi_read(logic [CNT_INDEX_W-1:0] index);
    half_t value;
    value = '0;
    for (int unsigned n = 0; n < NUM_COUNTERS; n++) begin
      if (32'(index) == n) begin
        value = count_hi_q[n];
      end
    end
    return value;
  endfunction

  function automatic logic [31:0] err_kind_read(logic [ERR_KIND_W-1:0] index);
    logic [31:0] value;
    value = '0;
    for (int unsigned k = 0; k < ERR_KINDS; k++) begin
      if (32'(index) == k) begin
        value = err_kind_count_q[k];
      end
    end
    return value;
  endfunction

  logic [      31:0] err_info;
  logic [ADDR_W-1:0] err_addr;

  always_comb begin
    err_info        = '0;
    err_info[2:0]   = err_evt_q.kind;
    err_info[5:4]   = err_source_q;
    err_info[8]     = err_evt_q.beat;
    err_info[15:12] = 4'(err_evt_q.way);
    err_info[26:16] = 11'(err_evt_q.set);
    err_info[31:28] = 4'(err_evt_q.words);
    err_addr        = {err_evt_q.line, {OFFSET_W{1'b0}}};
  end

  // Maintenance registers
  hs_maint_kind_e                         maint_kind_q;
  hs_maint_mode_e                         maint_mode_q;
  logic           [                 31:0] maint_addr_lo_q;
  logic           [  MAINT_ADDR_HI_W-1:0] maint_addr_hi_q;
  logic           [MAINT_SET_FIELD_W-1:0] maint_set_q;
  logic           [MAINT_WAY_FIELD_W-1:0] maint_way_q;
  logic                                   maint_busy_q;
  logic                                   maint_done_q;
  logic                                   maint_error_q;
  logic                                   maint_start_q;

  // Read mux. The regions and the named registers never overlap, so their
  // values are ORed rather than chained.
  logic           [                 31:0] named_value;
  logic           [                 31:0] part_value;
  logic           [                 31:0] cnt_value;
  logic           [                 31:0] err_kind_value;
  logic           [                 31:0] policy_value;

  always_comb begin
    case (addr_q)
      ADDR_ID:              named_value = ID_VALUE;
      ADDR_VERSION:         named_value = VERSION_VALUE;
      ADDR_BUILD:           named_value = BUILD_VALUE;
      ADDR_CTRL:            named_value = {31'b0, force_lru_shadow_q};  // RESEED reads 0
      ADDR_STATUS:          named_value = {30'b0, drain_q, init_done_i};
      ADDR_EPOCH:           named_value = epoch_q;
      ADDR_LEADERS_MIN:     named_value = 32'(leader_min_shadow_q);
      ADDR_LEADERS_0:       named_value = leaders_read(0);
      ADDR_LEADERS_1:       named_value = leaders_read(1);
      ADDR_LEADERS_2:       named_value = leaders_read(2);
      ADDR_LEADERS_3:       named_value = leaders_read(3);
      ADDR_STEAL_THRESHOLD: named_value = 32'(threshold_shadow_q);
      ADDR_IRQ_STATUS:      named_value = 32'(irq_status_q);
      ADDR_IRQ_ENABLE:      named_value = 32'(irq_enable_q);
      ADDR_ERR_COUNT:       named_value = err_count_q;
      ADDR_ERR_STATUS:      named_value = {30'b0, err_overflow_q, err_valid_q};
      ADDR_ERR_INFO:        named_value = err_info;
      ADDR_ERR_ADDR_LO:     named_value = err_addr[31:0];
      ADDR_ERR_ADDR_HI:     named_value = 32'(err_addr[ADDR_W-1:32]);
      ADDR_MAINT_CTRL:      named_value = {28'b0, maint_mode_q, maint_kind_q};
      ADDR_MAINT_ADDR_LO:   named_value = maint_addr_lo_q;
      ADDR_MAINT_ADDR_HI:   named_value = 32'(maint_addr_hi_q);
      ADDR_MAINT_SETWAY:    named_value = {12'b0, maint_way_q, 5'b0, maint_set_q};
      ADDR_MAINT_STATUS:    named_value = {29'b0, maint_error_q, maint_done_q, maint_busy_q};
      default:              named_value = '0;
    endcase
  end

  assign part_value = in_part_q ? 32'(part_mask_shadow_q[part_index]) : '0;
  assign cnt_value = !in_cnt_q ? '0 : cnt_hi ? cnt_hold_q : cnt_lo_sample_q;
  assign err_kind_value = in_err_kind_q ? err_kind_read(err_kind_index) : '0;
  assign policy_value = (in_policy_q && policy_built) ? policy_read(
      policy_shadow_q[policy_index[POLICY_W-1:0]], policy_word
  ) : '0;
  assign read_value = named_value | part_value | cnt_value | err_kind_value | policy_value;

  // Write decode. A write keeps the bytes its strobes leave out, taking
  // their old value from the read mux in the access phase.
  logic [31:0] merged;
  logic [IRQ_W-1:0] clear_bits;

  assign merged     = (read_value & ~byte_mask) | (wdata_q & byte_mask);
  // The clear registers are all mapped, so their decode skips the map check
  assign clear_bits = write ? wdata_q[IRQ_W-1:0] & byte_mask[IRQ_W-1:0] : '0;
  assign cnt_clear  = write && (addr_q == ADDR_CNT_CLEAR) && clear_bits[0];

  always_comb begin
    force_lru_shadow_d  = force_lru_shadow_q;
    part_mask_shadow_d  = part_mask_shadow_q;
    policy_shadow_d     = policy_shadow_q;
    leaders_shadow_d    = leaders_shadow_q;
    leader_min_shadow_d = leader_min_shadow_q;
    threshold_shadow_d  = threshold_shadow_q;
    reseed_req_d        = reseed_req_q && !copy;
    min_written_d       = min_written_q && !copy;
    shadow_write        = 1'b0;
    if (write && mapped_q) begin
      if (addr_q == ADDR_CTRL) begin
        force_lru_shadow_d = merged[CTRL_FORCE_LRU];
        shadow_write       = 1'b1;
        if (merged[CTRL_RESEED]) begin
          reseed_req_d = 1'b1;
        end
      end else if (addr_q == ADDR_LEADERS_MIN) begin
        leader_min_shadow_d = clamp_count(merged[LEADERS_FIELD_W-1:0]);
        min_written_d       = 1'b1;
        shadow_write        = 1'b1;
      end else if (addr_q == ADDR_STEAL_THRESHOLD) begin
        threshold_shadow_d = merged;
        shadow_write       = 1'b1;
      end else if (addr_q inside {ADDR_LEADERS_0, ADDR_LEADERS_1, ADDR_LEADERS_2, ADDR_LEADERS_3})
      begin
        for (int unsigned p = 0; p < NUM_POLICIES; p++) begin
          if (addr_q[3:2] == 2'(p)) begin
            leaders_shadow_d[p] = clamp_count(merged[LEADERS_FIELD_W-1:0]);
            shadow_write        = 1'b1;
          end
        end
      end else if (in_part_q) begin
        part_mask_shadow_d[part_index] = merged[NUM_WAYS-1:0];
        shadow_write                   = 1'b1;
      end else if (in_policy_q && policy_built) begin
        policy_shadow_d[policy_index[POLICY_W-1:0]] =
            policy_write(policy_shadow_q[policy_index[POLICY_W-1:0]], policy_word, merged);
        shadow_write = 1'b1;
      end
    end
  end

  // Configuration drain. A write in the cycle of the copy is not part of it
  // and keeps the request up for the next drain.
  assign copy    = drain_q && cfg_drain_idle_i;
  assign drain_d = shadow_write || (drain_q && !copy);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leaders_shadow_q    <= {NUM_POLICIES{count_t'(LEADERS_BUILD)}};
      leaders_q           <= {NUM_POLICIES{count_t'(LEADERS_BUILD)}};
      leader_min_shadow_q <= count_t'(LEADERS_MIN_BUILD);
      leader_min_q        <= count_t'(LEADERS_MIN_BUILD);
      threshold_shadow_q  <= '0;
      threshold_q         <= '0;
      reseed_req_q        <= 1'b0;
      min_written_q       <= 1'b0;
      reseed_q            <= 1'b0;
      score_clear_q       <= 1'b0;
    end else begin
      leaders_shadow_q    <= leaders_shadow_d;
      leader_min_shadow_q <= leader_min_shadow_d;
      threshold_shadow_q  <= threshold_shadow_d;
      reseed_req_q        <= reseed_req_d;
      min_written_q       <= min_written_d;
      reseed_q            <= copy && reseed_req_q;
      score_clear_q       <= copy && min_written_q;
      if (copy) begin
        leaders_q    <= leaders_shadow_q;
        leader_min_q <= leader_min_shadow_q;
        threshold_q  <= threshold_shadow_q;
      end
    end
  end

  // Re-seed and minimum writes act in the cycle after the copy, when the
  // tag pipeline has issued nothing since it drained
  assign reseed_o      = reseed_q;
  assign score_clear_o = score_clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      force_lru_shadow_q <= 1'b0;
      part_mask_shadow_q <= {NUM_PARTS{{NUM_WAYS{1'b1}}}};
      for (int p = 0; p < NUM_POLICIES; p++) begin
        policy_shadow_q[p] <= policy_reset(p);
      end
      force_lru_q <= 1'b0;
      part_mask_q <= {NUM_PARTS{{NUM_WAYS{1'b1}}}};
      for (int p = 0; p < NUM_POLICIES; p++) begin
        policy_q[p] <= policy_reset(p);
      end
      epoch_q <= '0;
      drain_q <= 1'b0;
    end else begin
      force_lru_shadow_q <= force_lru_shadow_d;
      part_mask_shadow_q <= part_mask_shadow_d;
      policy_shadow_q    <= policy_shadow_d;
      drain_q            <= drain_d;
      if (copy) begin
        force_lru_q <= force_lru_shadow_q;
        part_mask_q <= part_mask_shadow_q;
        policy_q    <= policy_shadow_q;
        epoch_q     <= epoch_q + 1'b1;
      end
    end
  end

  always_comb begin
    cfg_o.force_lru       = force_lru_q;
    cfg_o.part_mask       = part_mask_q;
    cfg_o.policy          = policy_q;
    cfg_o.leader_min      = leader_min_q;
    cfg_o.leader_reset    = leaders_q;
    cfg_o.steal_threshold = threshold_q;
    cfg_o.epoch           = epoch_q;
  end

  assign cfg_drain_req_o = drain_q;

  // Event counters. Commit events are registered once before the adders.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
    end else begin
      for (int b = 0; b < NUM_TAG_BANKS; b++) begin
        event_q[b] <= commit_valid_i[b] ? commit_events(commit_i[b]) : '0;
      end
    end
  end

  // Each counter is a low and a high word. The carry out of the low word is
  // registered and added to the high word in the next cycle, because a 64-bit
  // add does not fit in the period. The carry is never set in two cycles in a
  // row, since the low word grows by at most two.
  logic [NUM_COUNTERS-1:0][HALF_W:0] lo_sum;

  always_comb begin
    lo_sum[CNT_CYCLES] = {1'b0, count_lo_q[CNT_CYCLES]} + 1'b1;
    for (int n = 1; n < NUM_COUNTERS; n++) begin
      lo_sum[n] = {1'b0, count_lo_q[n]} + (HALF_W + 1)'(event_q[0][n]) +
          (HALF_W + 1)'(event_q[1][n]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_lo_q <= '0;
      count_hi_q <= '0;
      carry_q    <= '0;
    end else if (cnt_clear) begin
      count_lo_q <= '0;
      count_hi_q <= '0;
      carry_q    <= '0;
    end else begin
      for (int n = 0; n < NUM_COUNTERS; n++) begin
        count_lo_q[n] <= lo_sum[n][HALF_W-1:0];
        carry_q[n]    <= lo_sum[n][HALF_W];
        count_hi_q[n] <= count_hi_q[n] + HALF_W'(carry_q[n]);
      end
    end
  end

  // Low words are sampled in the setup phase, so a read of CYCLES gives its
  // value in that cycle. This mux takes only the five index bits of the port,
  // and the access phase adds the region check.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_lo_sample_q <= '0;
    end else if (setup) begin
      cnt_lo_sample_q <= count_lo_read(setup_cnt_index);
    end
  end

  // A read of a low word keeps the high word for the following read. The
  // high word is taken in the access phase, from the index in the transfer
  // register. A carry in flight at setup has reached the high word by then,
  // and later carries belong to later low words. The access phase of a read
  // never clears the counters, and the next read's setup comes a cycle after
  // it.
  logic hold_load_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_load_q <= 1'b0;
    end else begin
      hold_load_q <= setup && !pwrite_i && setup_cnt && !paddr_i[2];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_hold_q <= '0;
    end else if (hold_load_q) begin
      cnt_hold_q <= count_hi_read(cnt_index);
    end
  end

  // Maintenance. A START while busy is refused in the setup phase, and the
  // access phase then leaves the whole write out.
  logic       maint_refuse;
  logic       maint_ctrl_write;
  logic       maint_start;
  logic       maint_malformed;
  logic       maint_complete;
  logic [1:0] maint_clear;

  assign maint_refuse = setup && pwrite_i && (paddr_i == ADDR_MAINT_CTRL) && pwdata_i[MAINT_START]
      && pstrb_i[MAINT_START/8] && maint_busy_q;
  assign maint_ctrl_write = write && (addr_q == ADDR_MAINT_CTRL) && !slverr_q;
  assign maint_start = maint_ctrl_write && merged[MAINT_START];
  assign maint_malformed = (hs_maint_mode_e'(merged[3:2]) == MAINT_RESERVED) ||
      ((hs_maint_mode_e'(merged[3:2]) != MAINT_FLUSH) && (hs_maint_kind_e'(merged[1:0]) == MAINT_NONE));
  assign maint_complete = (maint_start && maint_malformed) || (maint_busy_q && maint_done_i);
  assign maint_clear = (addr_q == ADDR_MAINT_STATUS) ? clear_bits[STATUS_ERROR:STATUS_DONE] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_kind_q    <= MAINT_NONE;
      maint_mode_q    <= MAINT_BY_ADDR;
      maint_addr_lo_q <= '0;
      maint_addr_hi_q <= '0;
      maint_set_q     <= '0;
      maint_way_q     <= '0;
      maint_busy_q    <= 1'b0;
      maint_done_q    <= 1'b0;
      maint_error_q   <= 1'b0;
      maint_start_q   <= 1'b0;
    end else begin
      if (maint_ctrl_write) begin
        maint_kind_q <= hs_maint_kind_e'(merged[1:0]);
        maint_mode_q <= hs_maint_mode_e'(merged[3:2]);
      end
      if (write && addr_q == ADDR_MAINT_ADDR_LO) begin
        maint_addr_lo_q <= merged;
      end
      if (write && addr_q == ADDR_MAINT_ADDR_HI) begin
        maint_addr_hi_q <= merged[MAINT_ADDR_HI_W-1:0];
      end
      if (write && addr_q == ADDR_MAINT_SETWAY) begin
        maint_set_q <= merged[MAINT_SET_FIELD_W-1:0];
        maint_way_q <= merged[MAINT_WAY_LSB+:MAINT_WAY_FIELD_W];
      end
      maint_start_q <= maint_start && !maint_malformed;
      if (maint_start && !maint_malformed) begin
        maint_busy_q <= 1'b1;
      end else if (maint_done_i) begin
        maint_busy_q <= 1'b0;
      end
      maint_done_q <= (maint_done_q && !maint_clear[0]) || maint_complete;
      maint_error_q <= (maint_error_q && !maint_clear[1]) ||
          (maint_start && maint_malformed) || (maint_busy_q && maint_done_i && maint_error_i);
    end
  end

  // The engine reads the command in the cycle after the START write
  always_comb begin
    maint_cmd_o      = '0;
    maint_cmd_o.kind = maint_kind_q;
    maint_cmd_o.mode = maint_mode_q;
    maint_cmd_o.line = hs_line_t'({maint_addr_hi_q, maint_addr_lo_q} >> OFFSET_W);
    maint_cmd_o.set  = maint_set_q[SET_W-1:0];
    maint_cmd_o.way  = maint_way_q[WAY_W-1:0];
  end

  assign maint_start_o = maint_start_q;

  // Error log. Every kind of every event counts and raises its interrupt
  // bit, and the log keeps the first event until software clears VALID.
  logic                                                err_any;
  logic                                                err_tag_seen;
  logic          [  ERR_PORTS-1:0]                     err_pick_mask;
  logic          [  ERR_ADD_W-1:0]                     err_events;
  logic          [  ERR_KINDS-1:0]                     err_kinds;
  logic          [  ERR_KINDS-1:0][ERR_KIND_ADD_W-1:0] err_kind_add;
  hs_err_kinds_t [  ERR_PORTS-1:0]                     port_kinds;
  hs_err_evt_t                                         err_pick_evt;
  logic          [  ERR_SRC_W-1:0]                     err_pick_source;
  logic                                                err_take;
  logic          [      IRQ_W-1:0]                     irq_set;
  logic          [      IRQ_W-1:0]                     irq_clear;
  logic          [            1:0]                     err_clear;
  logic                                                err_overflow;
  logic          [ERR_COUNT_W-1:0]                     err_count_next;
  logic          [  ERR_KINDS-1:0][   ERR_COUNT_W-1:0] err_kind_count_next;

  function automatic logic [ERR_COUNT_W-1:0] saturate_add(logic [ERR_COUNT_W-1:0] count,
                                                          logic [ERR_ADD_W-1:0] add);
    logic [ERR_COUNT_W:0] sum;
    sum = {1'b0, count} + (ERR_COUNT_W + 1)'(add);
    return sum[ERR_COUNT_W] ? '1 : sum[ERR_COUNT_W-1:0];
  endfunction

  // Kinds of each port. The tag banks report lesser kinds of a commit beside
  // the logged one.
  always_comb begin
    for (int unsigned p = 0; p < ERR_PORTS; p++) begin
      port_kinds[p] = '0;
      if (err_valid_i[p]) begin
        port_kinds[p] = err_i[p].others;
        if (err_i[p].kind != ERR_NONE) begin
          port_kinds[p][int'(err_i[p].kind)-1] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    err_events   = '0;
    err_kinds    = '0;
    err_kind_add = '0;
    for (int unsigned p = 0; p < ERR_PORTS; p++) begin
      err_kinds = err_kinds | port_kinds[p];
      for (int unsigned k = 0; k < ERR_KINDS; k++) begin
        err_kind_add[k] = err_kind_add[k] + ERR_KIND_ADD_W'(port_kinds[p][k]);
        err_events      = err_events + ERR_ADD_W'(port_kinds[p][k]);
      end
    end
  end

  // Pick for the log: the highest source, and tag bank 0 ahead of bank 1
  always_comb begin
    err_tag_seen  = 1'b0;
    err_pick_mask = '0;
    for (int unsigned p = 0; p < ERR_PORTS; p++) begin
      if (err_valid_i[p] && ((p >= NUM_TAG_BANKS) || !err_tag_seen)) begin
        err_pick_mask    = '0;
        err_pick_mask[p] = 1'b1;
      end
      if (p < NUM_TAG_BANKS) begin
        err_tag_seen = err_tag_seen || err_valid_i[p];
      end
    end
  end

  always_comb begin
    err_pick_evt    = '0;
    err_pick_source = '0;
    for (int unsigned p = 0; p < ERR_PORTS; p++) begin
      if (err_pick_mask[p]) begin
        err_pick_evt    = err_i[p];
        err_pick_source = (p < NUM_TAG_BANKS) ? '0 : ERR_SRC_W'(p - NUM_TAG_BANKS + 1);
      end
    end
  end

  assign err_any  = |err_valid_i;
  assign err_take = err_any && !err_valid_q;

  // Count and clear are worked out side by side so that the register
  // decode meets only the final select
  always_comb begin
    err_count_next = cnt_clear ? ERR_COUNT_W'(err_events) : saturate_add(err_count_q, err_events);
    for (int unsigned k = 0; k < ERR_KINDS; k++) begin
      err_kind_count_next[k] = cnt_clear ? ERR_COUNT_W'(err_kind_add[k]) :
          saturate_add(err_kind_count_q[k], ERR_ADD_W'(err_kind_add[k]));
    end
  end

  assign irq_set = IRQ_W'(err_kinds);
  assign irq_clear = (addr_q == ADDR_IRQ_STATUS) ? clear_bits : '0;
  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_set | (IRQ_W'(maint_complete) << IRQ_MAINT_DONE);
  assign err_clear = (addr_q == ADDR_ERR_STATUS) ? clear_bits[1:0] : '0;
  assign err_overflow = err_any && (err_valid_q || (err_events > ERR_ADD_W'(1)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q     <= '0;
      irq_enable_q     <= '0;
      err_count_q      <= '0;
      err_kind_count_q <= '0;
      err_valid_q      <= 1'b0;
      err_overflow_q   <= 1'b0;
      err_evt_q        <= '0;
      err_source_q     <= '0;
    end else begin
      irq_status_q <= irq_status_d;
      if (write && addr_q == ADDR_IRQ_ENABLE) begin
        irq_enable_q <= merged[IRQ_W-1:0] & IRQ_MASK;
      end
      err_count_q      <= err_count_next;
      err_kind_count_q <= err_kind_count_next;
      if (err_take) begin
        err_evt_q    <= err_pick_evt;
        err_source_q <= err_pick_source;
      end
      err_valid_q    <= (err_valid_q && !err_clear[0]) || err_take;
      err_overflow_q <= (err_overflow_q && !err_clear[1]) || err_overflow;
    end
  end

  assign irq_o = |(irq_status_q & irq_enable_q);

  // PSLVERR is taken in the setup phase
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slverr_q <= 1'b0;
    end else begin
      slverr_q <= setup && (!mapped || maint_refuse);
    end
  end

  // PREADY is held low in reset so that no transfer completes then
  logic alive_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  assign pready_o  = alive_q;
  assign prdata_o  = read_q ? read_value : '0;
  assign pslverr_o = slverr_q;

  // Protocol checks
  `HS_ASSERT(apb_access_after_setup, access |-> $past(setup))
  `HS_ASSERT(apb_stable_in_access, access |-> $stable(paddr_i) && $stable(pwrite_i))
  `HS_ASSERT(apb_write_stable_in_access, access && pwrite_i |-> $stable(pwdata_i) && $stable
                                         (pstrb_i))
  `HS_ASSERT(apb_enable_needs_select, penable_i |-> psel_i)
  `HS_ASSERT_KNOWN(apb_select_known, psel_i)
  `HS_ASSERT_KNOWN(irq_known, irq_o)
  `HS_ASSERT_KNOWN(drain_req_known, cfg_drain_req_o)
  `HS_ASSERT(live_changes_at_copy, !$past(copy) |-> $stable(cfg_o))
  `HS_ASSERT(epoch_steps_at_copy, $past(copy) |-> epoch_q == $past(epoch_q) + 1'b1)
  `HS_ASSERT(drain_holds_until_copy, drain_q && !copy |=> drain_q)
  `HS_ASSERT(reseed_needs_drain, reseed_req_q |-> drain_q)
  `HS_ASSERT(reseed_after_copy, reseed_o |-> $past(copy))
  `HS_ASSERT(maint_done_when_busy, maint_done_i |-> maint_busy_q)
  `HS_ASSERT(maint_start_when_idle, maint_start && !maint_malformed |-> !maint_busy_q)
  `HS_ASSERT(maint_busy_until_done, maint_busy_q && !maint_done_i |=> maint_busy_q)

  for (genvar n = 0; n < NUM_COUNTERS; n++) begin : g_count_check
    `HS_ASSERT(carry_not_twice, carry_q[n] |-> !lo_sum[n][HALF_W])
  end

  `HS_ASSERT(log_kept, err_valid_q && $past(err_valid_q) |-> $stable(err_evt_q))
  `HS_ASSERT(events_counted, err_any |-> err_events != '0)

  for (genvar s = 0; s < ERR_PORTS; s++) begin : g_err_check
    `HS_ASSERT(err_kind_valid,
               err_valid_i[s] |-> err_i[s].kind inside {
                                 ERR_DATA_CE, ERR_DATA_UE, ERR_TAG_CE, ERR_TAG_UE,
                                 ERR_FILL, ERR_WRITEBACK, ERR_STATE})
  end

  // PPROT carries no meaning here, and the logged event's other kinds have
  // been counted on arrival
  logic unused_pprot;
  assign unused_pprot = ^{pprot_i, err_evt_q.others};

endmodule
