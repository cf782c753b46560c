// Register offsets and reset values, copied by hand from sw/hs_llc_regs.h
package hs_tb_regs_pkg;
  import hs_pkg::*;

  // Identification and control
  localparam bit [11:0] REG_ID = 12'h000;
  localparam bit [31:0] REG_ID_RESET = 32'h4853_4c43;
  localparam bit [11:0] REG_VERSION = 12'h004;
  localparam bit [31:0] REG_VERSION_RESET = 32'h0001_0000;
  localparam bit [11:0] REG_BUILD = 12'h008;
  localparam bit [11:0] REG_CTRL = 12'h010;
  localparam int unsigned CTRL_FORCE_LRU = 0;
  localparam int unsigned CTRL_CNT_CLEAR = 8;
  localparam bit [11:0] REG_STATUS = 12'h014;
  localparam int unsigned STATUS_INIT_DONE = 0;
  localparam int unsigned STATUS_DRAIN = 1;
  localparam bit [11:0] REG_EPOCH = 12'h018;
  localparam bit [11:0] REG_LEADERS_MIN = 12'h01c;
  localparam bit [11:0] REG_LEADERS_BASE = 12'h020;
  localparam bit [11:0] REG_IRQ_STATUS = 12'h030;
  localparam bit [11:0] REG_IRQ_ENABLE = 12'h034;
  localparam bit [11:0] REG_ERR_COUNT = 12'h040;
  localparam bit [11:0] REG_ERR_STATUS = 12'h044;
  localparam bit [11:0] REG_ERR_INFO = 12'h048;
  localparam bit [11:0] REG_ERR_ADDR_LO = 12'h04c;
  localparam bit [11:0] REG_ERR_ADDR_HI = 12'h050;
  localparam bit [11:0] REG_PART_BASE = 12'h080;
  localparam bit [31:0] PART_MASK_RESET = 32'h0000_ffff;

  // Event counters
  localparam bit [11:0] REG_CNT_BASE = 12'h100;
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
  localparam int unsigned CNT_COUNT = 12;

  // Policy blocks
  localparam bit [11:0] REG_POLICY_BASE = 12'h400;
  localparam bit [11:0] POLICY_STRIDE = 12'h100;
  localparam bit [11:0] POL_FEAT = 12'h000;
  localparam bit [11:0] POL_PC_TABLES = 12'h028;
  localparam bit [11:0] POL_T_BYPASS = 12'h02c;
  localparam bit [11:0] POL_T_REVIVE = 12'h030;
  localparam bit [11:0] POL_THETA = 12'h034;
  localparam bit [11:0] POL_F_INSERT = 12'h038;
  localparam bit [11:0] POL_PI_HIT = 12'h03c;
  localparam bit [11:0] POL_TAU_HIT = 12'h04c;
  localparam bit [11:0] POL_PI_INS = 12'h050;
  localparam bit [11:0] POL_TAU_INS = 12'h05c;
  localparam bit [11:0] POL_SAMPLE_OFFSET = 12'h060;

  function automatic bit [11:0] reg_part(int unsigned n);
    return REG_PART_BASE + 12'(4 * n);
  endfunction

  function automatic bit [11:0] reg_cnt_lo(int unsigned n);
    return REG_CNT_BASE + 12'(8 * n);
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
    cfg.leader_min = LEADER_CNT_W'(LEADERS_MIN);
    cfg.epoch      = '0;
    return cfg;
  endfunction

  // Effect of one APB write on the configuration; unbuilt policy blocks and
  // read-only registers are ignored.
  function automatic void cfg_write(ref hs_cfg_t cfg, input bit [11:0] addr, input bit [31:0] data);
    int unsigned p;
    bit [11:0] field;
    if (addr == REG_CTRL) cfg.force_lru = data[CTRL_FORCE_LRU];
    if (addr >= REG_PART_BASE && addr < REG_PART_BASE + 12'(4 * NUM_PARTS))
      cfg.part_mask[(addr-REG_PART_BASE)/4] = data[NUM_WAYS-1:0];
    if (addr < REG_POLICY_BASE) return;
    p = (addr - REG_POLICY_BASE) / POLICY_STRIDE;
    field = (addr - REG_POLICY_BASE) % POLICY_STRIDE;
    if (p >= NUM_POLICIES) return;
    if (field < POL_PC_TABLES) cfg.policy[p].feat[field/4] = feat_decode(data);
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
