// Register offsets and reset values of the testbench
package hs_tb_regs_pkg;
  import hs_pkg::*;

  // Offsets and fields generated from the software header
  `include "hs_llc_regs_hdr.svh"

  // Identification and control
  localparam bit [11:0] REG_ID = 12'(H_ID);
  localparam bit [31:0] REG_ID_RESET = H_ID_RESET;
  localparam bit [11:0] REG_VERSION = 12'(H_VERSION);
  localparam bit [31:0] REG_VERSION_RESET = H_VERSION_RESET;
  localparam bit [11:0] REG_BUILD = 12'(H_BUILD);
  localparam bit [11:0] REG_CTRL = 12'(H_CTRL);
  localparam int unsigned CTRL_FORCE_LRU = $clog2(H_CTRL_FORCE_LRU);
  localparam int unsigned CTRL_RESEED = $clog2(H_CTRL_RESEED);
  localparam bit [31:0] BUILD_RESET = H_BUILD_RESET;
  localparam bit [11:0] REG_STATUS = 12'(H_STATUS);
  localparam int unsigned STATUS_INIT_DONE = $clog2(H_STATUS_INIT_DONE);
  localparam int unsigned STATUS_DRAIN = $clog2(H_STATUS_DRAIN);
  localparam bit [11:0] REG_EPOCH = 12'(H_EPOCH);
  localparam bit [11:0] REG_LEADERS_MIN = 12'(H_LEADERS_MIN);
  localparam bit [11:0] REG_LEADERS_BASE = 12'(H_LEADERS_0);
  localparam bit [11:0] REG_STEAL_THRESHOLD = 12'(H_STEAL_THRESHOLD);
  localparam bit [31:0] LEADERS_MIN_RESET = H_LEADERS_MIN_RESET;
  localparam bit [31:0] LEADERS_RESET_VALUE = H_LEADERS_RESET;
  localparam bit [11:0] REG_IRQ_STATUS = 12'(H_IRQ_STATUS);
  localparam bit [11:0] REG_IRQ_ENABLE = 12'(H_IRQ_ENABLE);
  localparam bit [31:0] IRQ_ALL = H_IRQ_ALL;
  localparam bit [31:0] IRQ_ERRORS = H_IRQ_ALL & ~H_IRQ_MAINT_DONE;
  localparam bit [11:0] REG_CNT_CLEAR = 12'(H_CNT_CLEAR);
  localparam bit [31:0] CNT_CLEAR_ALL = H_CNT_CLEAR_ALL;
  localparam bit [11:0] REG_ERR_COUNT = 12'(H_ERR_COUNT);
  localparam bit [11:0] REG_ERR_STATUS = 12'(H_ERR_STATUS);
  localparam bit [31:0] ERR_STATUS_VALID = H_ERR_STATUS_VALID;
  localparam bit [31:0] ERR_STATUS_OVERFLOW = H_ERR_STATUS_OVERFLOW;
  localparam bit [11:0] REG_ERR_INFO = 12'(H_ERR_INFO);
  localparam int unsigned ERR_INFO_KIND = H_ERR_INFO_KIND_SHIFT;
  localparam int unsigned ERR_INFO_SOURCE = H_ERR_INFO_SOURCE_SHIFT;
  localparam int unsigned ERR_INFO_BEAT = H_ERR_INFO_BEAT_SHIFT;
  localparam int unsigned ERR_INFO_WAY = H_ERR_INFO_WAY_SHIFT;
  localparam int unsigned ERR_INFO_SET = H_ERR_INFO_SET_SHIFT;
  localparam int unsigned ERR_INFO_WORDS = H_ERR_INFO_WORDS_SHIFT;
  localparam bit [11:0] REG_ERR_ADDR_LO = 12'(H_ERR_ADDR_LO);
  localparam bit [11:0] REG_ERR_ADDR_HI = 12'(H_ERR_ADDR_HI);
  // ERR_KIND_COUNT[k] is at this offset plus 4k
  localparam bit [11:0] REG_ERR_KIND_COUNT_0 = 12'(H_ERR_KIND_COUNT_0);
  localparam bit [11:0] REG_PART_BASE = 12'(H_PART_MASK_0);
  localparam bit [31:0] PART_MASK_RESET = H_PART_MASK_RESET;

  // Maintenance registers. Their offsets and fields are fixed by the
  // interface, so they are written here rather than taken from the header.
  localparam bit [11:0] REG_MAINT_CTRL = 12'h058;
  localparam bit [11:0] REG_MAINT_ADDR_LO = 12'h05C;
  localparam bit [11:0] REG_MAINT_ADDR_HI = 12'h060;
  localparam bit [11:0] REG_MAINT_SETWAY = 12'h064;
  localparam bit [11:0] REG_MAINT_STATUS = 12'h068;
  localparam int unsigned MAINT_CTRL_KIND = 0;
  localparam int unsigned MAINT_CTRL_MODE = 2;
  localparam int unsigned MAINT_CTRL_START = 31;
  localparam int unsigned MAINT_SETWAY_WAY = 16;
  localparam int unsigned MAINT_STATUS_BUSY = 0;
  localparam int unsigned MAINT_STATUS_DONE = 1;
  localparam int unsigned MAINT_STATUS_ERROR = 2;
  localparam int unsigned MAINT_MODE_ADDR = 0;
  localparam int unsigned MAINT_MODE_SETWAY = 1;
  localparam int unsigned MAINT_MODE_FLUSH = 2;
  localparam int unsigned MAINT_MODE_RESERVED = 3;
  localparam int unsigned IRQ_MAINT_DONE = 8;

  // Error sources of the log
  localparam int unsigned ERR_SRC_TAG = 0;
  localparam int unsigned ERR_SRC_DATA = 1;
  localparam int unsigned ERR_SRC_MSHR = 2;
  localparam int unsigned ERR_SRC_EVICT = 3;

  // Event counters
  localparam bit [11:0] REG_CNT_BASE = 12'(H_CNT_LO_0);
  localparam int unsigned CNT_CYCLES = H_CNT_CYCLES;
  localparam int unsigned CNT_PRED_HIT = H_CNT_PRED_HIT;
  localparam int unsigned CNT_PRED_MISS = H_CNT_PRED_MISS;
  localparam int unsigned CNT_PRED_BYPASS = H_CNT_PRED_BYPASS;
  localparam int unsigned CNT_PRED_NOALLOC = H_CNT_PRED_NOALLOC;
  localparam int unsigned CNT_WRITE_HIT = H_CNT_WRITE_HIT;
  localparam int unsigned CNT_WRITE_MISS = H_CNT_WRITE_MISS;
  localparam int unsigned CNT_WRITE_AROUND = H_CNT_WRITE_AROUND;
  localparam int unsigned CNT_DIRTY_VICTIM = H_CNT_DIRTY_VICTIM;
  localparam int unsigned CNT_WRITEBACK = H_CNT_WRITEBACK;
  localparam int unsigned CNT_ERROR_RESP = H_CNT_ERROR_RESP;
  localparam int unsigned CNT_FILL_INVAL = H_CNT_FILL_INVAL;
  localparam int unsigned CNT_COUNT = H_CNT_COUNT;

  // Policy blocks, offsets within a block
  localparam bit [11:0] REG_POLICY_BASE = 12'(H_POLICY_BASE_0);
  localparam bit [11:0] POLICY_STRIDE = 12'(H_POLICY_STRIDE);
  localparam bit [11:0] POL_FEAT = 12'(H_POL_FEAT_0 - H_POLICY_BASE_0);
  localparam bit [11:0] POL_PC_TABLES = 12'(H_POL_PC_TABLES - H_POLICY_BASE_0);
  localparam bit [11:0] POL_T_BYPASS = 12'(H_POL_T_BYPASS - H_POLICY_BASE_0);
  localparam bit [11:0] POL_T_REVIVE = 12'(H_POL_T_REVIVE - H_POLICY_BASE_0);
  localparam bit [11:0] POL_THETA = 12'(H_POL_THETA - H_POLICY_BASE_0);
  localparam bit [11:0] POL_F_INSERT = 12'(H_POL_F_INSERT - H_POLICY_BASE_0);
  localparam bit [11:0] POL_PI_HIT = 12'(H_POL_PI_HIT_0 - H_POLICY_BASE_0);
  localparam bit [11:0] POL_TAU_HIT = 12'(H_POL_TAU_HIT - H_POLICY_BASE_0);
  localparam bit [11:0] POL_PI_INS = 12'(H_POL_PI_INS_0 - H_POLICY_BASE_0);
  localparam bit [11:0] POL_TAU_INS = 12'(H_POL_TAU_INS - H_POLICY_BASE_0);
  localparam bit [11:0] POL_SAMPLE_OFFSET = 12'(H_POL_SAMPLE_OFFSET - H_POLICY_BASE_0);

  function automatic bit [11:0] reg_part(int unsigned n);
    return REG_PART_BASE + 12'(4 * n);
  endfunction

  function automatic bit [11:0] reg_err_kind_count(int unsigned kind);
    return REG_ERR_KIND_COUNT_0 + 12'(4 * kind);
  endfunction

  function automatic bit [11:0] reg_cnt_lo(int unsigned n);
    return REG_CNT_BASE + 12'(8 * n);
  endfunction

  function automatic bit [11:0] reg_leaders(int unsigned p);
    return REG_LEADERS_BASE + 12'(4 * p);
  endfunction

  function automatic bit [11:0] reg_pol(int unsigned p, bit [11:0] field);
    return REG_POLICY_BASE + 12'(p) * POLICY_STRIDE + field;
  endfunction

  // Feature descriptor word
  function automatic bit [31:0] feat_word(hs_feat_kind_e kind, int assoc, int shift, int hist,
                                          bit xor_pc);
    return {xor_pc, 3'b0, 4'(hist), 4'b0, 4'(shift), 2'b0, 6'(assoc), 5'b0, 3'(kind)};
  endfunction

  function automatic hs_feat_desc_t feat_decode(bit [31:0] word);
    hs_feat_desc_t desc;
    desc.kind   = hs_feat_kind_e'(word[2:0]);
    desc.assoc  = word[13:8];
    desc.shift  = word[19:16];
    desc.hist   = word[27:24];
    desc.xor_pc = word[31];
    return desc;
  endfunction

  // Policy reset values
  function automatic hs_policy_cfg_t policy_reset(int unsigned p);
    hs_policy_cfg_t cfg;
    cfg.feat[0]       = feat_decode(feat_word(FEAT_PC, 16, 0, 0, 0));
    cfg.feat[1]       = feat_decode(feat_word(FEAT_PC, 8, 2, 1, 1));
    cfg.feat[2]       = feat_decode(feat_word(FEAT_PC, 12, 0, 2, 1));
    cfg.feat[3]       = feat_decode(feat_word(FEAT_PC, 20, 1, 4, 1));
    cfg.feat[4]       = feat_decode(feat_word(FEAT_TAG, 16, 4, 0, 1));
    cfg.feat[5]       = feat_decode(feat_word(FEAT_TAG, 6, 0, 1, 0));
    cfg.feat[6]       = feat_decode(feat_word(FEAT_OFFSET, 16, 0, 0, 1));
    cfg.feat[7]       = feat_decode(feat_word(FEAT_INSERT, 20, 0, 0, 1));
    cfg.feat[8]       = feat_decode(feat_word(FEAT_BIAS, 20, 0, 0, 1));
    cfg.feat[9]       = feat_decode(feat_word(FEAT_LASTMISS, 16, 0, 0, 0));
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
    cfg.sample_offset = SET_W'(2 * p + 1);
    return cfg;
  endfunction

  function automatic hs_cfg_t cfg_reset();
    hs_cfg_t cfg;
    cfg.force_lru = 1'b0;
    for (int n = 0; n < NUM_PARTS; n++) cfg.part_mask[n] = '1;
    for (int p = 0; p < NUM_POLICIES; p++) begin
      cfg.policy[p]       = policy_reset(p);
      cfg.leader_reset[p] = LEADER_CNT_W'(LEADERS_RESET);
    end
    cfg.leader_min      = LEADER_CNT_W'(LEADERS_MIN);
    cfg.steal_threshold = '0;
    cfg.epoch           = '0;
    return cfg;
  endfunction

  // BUILD as the package sizes give it
  function automatic bit [31:0] build_value();
    return {1'b0, 7'(NUM_MSHRS), 3'b0, 5'(NUM_WAYS), 4'b0, 4'(SET_W), 4'b0, 4'(NUM_POLICIES)};
  endfunction

  // A leader count or minimum above the number of sets is stored as the
  // number of sets
  function automatic bit [LEADER_CNT_W-1:0] leader_count(bit [31:0] data);
    return (data[11:0] > NUM_SETS) ? LEADER_CNT_W'(NUM_SETS) : LEADER_CNT_W'(data[11:0]);
  endfunction

  // Registers whose write starts a configuration drain
  function automatic bit is_shadowed(bit [11:0] addr);
    if (addr == REG_CTRL || addr == REG_LEADERS_MIN || addr == REG_STEAL_THRESHOLD) return 1;
    if (addr >= REG_LEADERS_BASE && addr < REG_LEADERS_BASE + 12'(4 * NUM_POLICIES)) return 1;
    if (addr >= REG_PART_BASE && addr < REG_PART_BASE + 12'(4 * NUM_PARTS)) return 1;
    return addr >= REG_POLICY_BASE && addr < REG_POLICY_BASE + 12'(NUM_POLICIES) * POLICY_STRIDE;
  endfunction

  // Value a register reads back after a write of data, for the RW registers
  function automatic bit [31:0] readback(bit [11:0] addr, bit [31:0] data);
    bit [11:0] field;
    if (addr == REG_IRQ_ENABLE) return data & (32'h7f | (32'h1 << IRQ_MAINT_DONE));
    if (addr == REG_MAINT_CTRL) return data & 32'h0000_000f;
    if (addr == REG_MAINT_ADDR_LO) return data;
    if (addr == REG_MAINT_ADDR_HI) return data & 32'h0000_ffff;
    if (addr == REG_MAINT_SETWAY) return data & 32'h000f_07ff;
    if (addr == REG_CTRL) return data & 32'(H_CTRL_FORCE_LRU);
    if (addr == REG_LEADERS_MIN) return 32'(leader_count(data));
    if (addr >= REG_LEADERS_BASE && addr < REG_LEADERS_BASE + 12'(4 * NUM_POLICIES))
      return 32'(leader_count(data));
    if (addr == REG_STEAL_THRESHOLD) return data;
    if (addr >= REG_PART_BASE && addr < REG_PART_BASE + 12'(4 * NUM_PARTS))
      return 32'(data[NUM_WAYS-1:0]);
    field = (addr - REG_POLICY_BASE) % POLICY_STRIDE;
    if (field < POL_PC_TABLES) begin
      bit [31:0] word = data & 32'h8f0f_3f07;
      if (word[2:0] == 3'd7) word[2:0] = 3'(FEAT_BIAS);
      return word;
    end
    case (field)
      POL_PC_TABLES: return {31'b0, data[0]};
      POL_TAU_HIT, POL_TAU_INS: return data & 32'h001f_1f1f;
      POL_SAMPLE_OFFSET: return data & ((32'h1 << SET_W) - 1);
      default: return 32'(signed'(data[YOUT_W-1:0]));
    endcase
  endfunction

  // Effect of one APB write on the configuration; unbuilt policy blocks and
  // read-only registers are ignored.
  function automatic void cfg_write(ref hs_cfg_t cfg, input bit [11:0] addr, input bit [31:0] data);
    int unsigned p;
    bit [11:0] field;
    if (addr == REG_CTRL) cfg.force_lru = data[CTRL_FORCE_LRU];
    if (addr == REG_LEADERS_MIN) cfg.leader_min = leader_count(data);
    if (addr >= REG_LEADERS_BASE && addr < REG_LEADERS_BASE + 12'(4 * NUM_POLICIES))
      cfg.leader_reset[(addr-REG_LEADERS_BASE)/4] = leader_count(data);
    if (addr == REG_STEAL_THRESHOLD) cfg.steal_threshold = data;
    if (addr >= REG_PART_BASE && addr < REG_PART_BASE + 12'(4 * NUM_PARTS))
      cfg.part_mask[(addr-REG_PART_BASE)/4] = data[NUM_WAYS-1:0];
    if (addr < REG_POLICY_BASE) return;
    p = (addr - REG_POLICY_BASE) / POLICY_STRIDE;
    field = (addr - REG_POLICY_BASE) % POLICY_STRIDE;
    if (p >= NUM_POLICIES) return;
    if (field < POL_PC_TABLES) begin
      cfg.policy[p].feat[field/4] = feat_decode(data);
      if (data[2:0] == 3'd7) cfg.policy[p].feat[field/4].kind = FEAT_BIAS;
    end
    case (field)
      POL_PC_TABLES:     cfg.policy[p].pc_tables_en = data[0];
      POL_T_BYPASS:      cfg.policy[p].t_bypass = data[YOUT_W-1:0];
      POL_T_REVIVE:      cfg.policy[p].t_revive = data[YOUT_W-1:0];
      POL_THETA:         cfg.policy[p].theta = data[YOUT_W-1:0];
      POL_F_INSERT:      cfg.policy[p].f_insert = data[YOUT_W-1:0];
      POL_PI_HIT + 0:    cfg.policy[p].pi_hit[0] = data[YOUT_W-1:0];
      POL_PI_HIT + 4:    cfg.policy[p].pi_hit[1] = data[YOUT_W-1:0];
      POL_PI_HIT + 8:    cfg.policy[p].pi_hit[2] = data[YOUT_W-1:0];
      POL_PI_HIT + 12:   cfg.policy[p].pi_hit[3] = data[YOUT_W-1:0];
      POL_PI_INS + 0:    cfg.policy[p].pi_ins[0] = data[YOUT_W-1:0];
      POL_PI_INS + 4:    cfg.policy[p].pi_ins[1] = data[YOUT_W-1:0];
      POL_PI_INS + 8:    cfg.policy[p].pi_ins[2] = data[YOUT_W-1:0];
      POL_TAU_HIT: begin
        cfg.policy[p].tau_hit[0] = data[4:0];
        cfg.policy[p].tau_hit[1] = data[12:8];
        cfg.policy[p].tau_hit[2] = data[20:16];
      end
      POL_TAU_INS: begin
        cfg.policy[p].tau_ins[0] = data[4:0];
        cfg.policy[p].tau_ins[1] = data[12:8];
        cfg.policy[p].tau_ins[2] = data[20:16];
      end
      POL_SAMPLE_OFFSET: cfg.policy[p].sample_offset = data[SET_W-1:0];
      default:           ;
    endcase
  endfunction

endpackage
