// Halstead-LLC shared parameters, types and unit interfaces
//
// One package serves every build. HS_CFG_PNR selects the 256-set layout build
// and HS_CFG_FORMAL the 4-set, 4-way proof build; neither define gives the full
// 2 MB slice.

package hs_pkg;

  // Build sizes. The 160 read data buffer rows cover the lines of all 64
  // MSHRs and both bank queues in 32-byte streaming.
`ifdef HS_CFG_FORMAL
  localparam int unsigned NUM_SETS        = 4;
  localparam int unsigned NUM_WAYS        = 4;
  localparam int unsigned NUM_MSHRS       = 4;
  localparam int unsigned MSHR_TARGETS    = 2;
  localparam int unsigned NUM_WBB         = 2;
  localparam int unsigned NUM_OWT         = 2;
  localparam int unsigned NUM_RDB_ROWS    = 4;
  localparam int unsigned NUM_WSLOTS      = 4;
  localparam int unsigned NUM_POLICIES    = 2;
  localparam int unsigned SAMPLER_SETS    = 2;
  localparam int unsigned HIST_DEPTH      = 4;
`elsif HS_CFG_PNR
  localparam int unsigned NUM_SETS        = 256;
  localparam int unsigned NUM_WAYS        = 16;
  localparam int unsigned NUM_MSHRS       = 64;
  localparam int unsigned MSHR_TARGETS    = 8;
  localparam int unsigned NUM_WBB         = 16;
  localparam int unsigned NUM_OWT         = 64;
  localparam int unsigned NUM_RDB_ROWS    = 160;
  localparam int unsigned NUM_WSLOTS      = 32;
  localparam int unsigned NUM_POLICIES    = 4;
  localparam int unsigned SAMPLER_SETS    = 32;
  localparam int unsigned HIST_DEPTH      = 16;
`else
  localparam int unsigned NUM_SETS        = 2048;
  localparam int unsigned NUM_WAYS        = 16;
  localparam int unsigned NUM_MSHRS       = 64;
  localparam int unsigned MSHR_TARGETS    = 8;
  localparam int unsigned NUM_WBB         = 16;
  localparam int unsigned NUM_OWT         = 64;
  localparam int unsigned NUM_RDB_ROWS    = 160;
  localparam int unsigned NUM_WSLOTS      = 32;
  localparam int unsigned NUM_POLICIES    = 4;
  localparam int unsigned SAMPLER_SETS    = 32;
  localparam int unsigned HIST_DEPTH      = 16;
`endif

  // Architectural policy count. Registers and the C header are laid out for
  // this many policies; NUM_POLICIES of them are built.
  localparam int unsigned MAX_POLICIES    = 4;

  // Address and line geometry
  localparam int unsigned ADDR_W          = 48;
  localparam int unsigned LINE_BYTES      = 64;
  localparam int unsigned OFFSET_W        = 6;
  localparam int unsigned DATA_W          = 256;
  localparam int unsigned BEAT_BYTES      = DATA_W / 8;
  localparam int unsigned BEATS_PER_LINE  = LINE_BYTES / BEAT_BYTES;
  localparam int unsigned BEAT_W          = $clog2(BEATS_PER_LINE);
  localparam int unsigned SET_W           = $clog2(NUM_SETS);
  localparam int unsigned WAY_W           = $clog2(NUM_WAYS);
  localparam int unsigned LINE_W          = ADDR_W - OFFSET_W;
  localparam int unsigned TAG_W           = LINE_W - SET_W;

  // Tag pipeline banks (set bit 0) and data banks (set bits 1:0)
  localparam int unsigned NUM_TAG_BANKS   = 2;
  localparam int unsigned NUM_DATA_BANKS  = 4;
  localparam int unsigned BANK_SETS       = NUM_SETS / NUM_TAG_BANKS;
  localparam int unsigned BANK_SET_W      = $clog2(BANK_SETS);

  // Tag entry: tag, valid, dirty, then SECDED check bits
  localparam int unsigned TAG_ENTRY_W     = TAG_W + 2;
  localparam int unsigned TAG_ECC_W       = $clog2(TAG_ENTRY_W + $clog2(TAG_ENTRY_W) + 1) + 1;
  localparam int unsigned TAG_CODE_W      = TAG_ENTRY_W + TAG_ECC_W;

  // Data rows: four 64-bit words, each with eight SECDED check bits
  localparam int unsigned WORD_W          = 64;
  localparam int unsigned WORD_ECC_W      = 8;
  localparam int unsigned WORDS_PER_BEAT  = DATA_W / WORD_W;
  localparam int unsigned DATA_ROW_W      = WORDS_PER_BEAT * (WORD_W + WORD_ECC_W);
  localparam int unsigned DATA_BANK_ROWS  = NUM_SETS / NUM_DATA_BANKS * NUM_WAYS * BEATS_PER_LINE;

  // AXI5 subordinate, AXI4 manager, APB
  localparam int unsigned S_ID_W          = 12;
  localparam int unsigned S_USER_W        = 20;
  localparam int unsigned PC_W            = 16;
  localparam int unsigned PART_W          = 4;
  localparam int unsigned NUM_PARTS       = 1 << PART_W;
  localparam int unsigned M_ID_W          = 6;
  localparam int unsigned APB_ADDR_W      = 12;
  localparam int unsigned APB_DATA_W      = 32;

  // Index widths
  localparam int unsigned MSHR_IDX_W      = $clog2(NUM_MSHRS);
  localparam int unsigned WBB_IDX_W       = $clog2(NUM_WBB);
  localparam int unsigned OWT_IDX_W       = $clog2(NUM_OWT);
  localparam int unsigned RDB_ROW_W       = $clog2(NUM_RDB_ROWS);
  localparam int unsigned WSLOT_W         = $clog2(NUM_WSLOTS);
  localparam int unsigned POLICY_W        = (MAX_POLICIES > 1) ? $clog2(MAX_POLICIES) : 1;

  // Replacement engine
  localparam int unsigned POS_W           = 4;
  localparam int unsigned POS_MAX         = NUM_WAYS - 1;
  localparam int unsigned CTR_W           = 6;
  localparam int unsigned YOUT_W          = 13;
  localparam int unsigned NUM_HASHED      = 10;
  localparam int unsigned NUM_PCFEAT      = 7;
  localparam int unsigned NUM_TERMS       = NUM_HASHED + NUM_PCFEAT;
  localparam int unsigned HASHED_ENTRIES  = 256;
  localparam int unsigned HASHED_IDX_W    = 8;
  localparam int unsigned PC_TABLES       = 32;
  localparam int unsigned PC_TABLE_W      = $clog2(PC_TABLES);
  localparam int unsigned PCFEAT_ENTRIES  = 64;
  localparam int unsigned PCFEAT_IDX_W    = 6;
  localparam int unsigned HIST_W          = 16;
  localparam int unsigned HIST_IDX_W      = 4;
  localparam int unsigned SAMPLER_TAG_W   = 18;
  localparam int unsigned SAMPLER_STRIDE  = NUM_SETS / SAMPLER_SETS;
  localparam int unsigned SAMPLER_SET_W   = $clog2(SAMPLER_SETS);
  localparam int unsigned SAMPLER_MAX_WAYS = 32;
  localparam int unsigned SAMPLER_WAY_W   = $clog2(SAMPLER_MAX_WAYS);
  localparam int unsigned FEAT_ASSOC_W    = 6;

  // Predicted commits between a training update and its first reader
  localparam int unsigned TRAIN_DELAY_K   = 16;

  // Leader sets
`ifdef HS_CFG_FORMAL
  localparam int unsigned LEADERS_RESET   = 2;
  localparam int unsigned LEADERS_MIN     = 1;
`else
  localparam int unsigned LEADERS_RESET   = 32;
  localparam int unsigned LEADERS_MIN     = 8;
`endif
  localparam int unsigned LEADER_CNT_W    = SET_W + 1;

  // Set stealing: pair scores, steal threshold register, and the number of
  // commits ahead for which the dominant policy is given to the tag pipeline
  localparam int unsigned SCORE_W         = 64;
  localparam int unsigned STEAL_THR_W     = 32;
  localparam int unsigned DOMINANT_AHEAD  = 2;

  // Tag pipeline: issue, lookup, check, decide, commit
  localparam int unsigned PIPE_STAGES     = 5;
  // Deep enough that the second half of each streaming line can wait for its
  // MSHR while the queue keeps feeding new lines
  localparam int unsigned REQ_QUEUE_DEPTH = 16;
  localparam int unsigned DATA_QUEUE_DEPTH = 8;

  // Error log sources: tag pipeline, data array, MSHR file, eviction
  localparam int unsigned ERR_SOURCES     = 4;
  // Error ports of the register file: one per tag bank, then the data
  // array, the MSHR file and the eviction unit
  localparam int unsigned ERR_PORTS       = NUM_TAG_BANKS + ERR_SOURCES - 1;

  // Write response sources: tag banks 0 and 1, data array, MSHR file
  localparam int unsigned BRESP_SOURCES   = 4;

  // Sampler ways of each policy: the third policy's sampler is the wide one
`ifdef HS_CFG_FORMAL
  localparam int unsigned SAMPLER_WAYS_NARROW = 4;
  localparam int unsigned SAMPLER_WAYS_WIDE   = 4;
`else
  localparam int unsigned SAMPLER_WAYS_NARROW = 20;
  localparam int unsigned SAMPLER_WAYS_WIDE   = 32;
`endif

  function automatic int unsigned sampler_ways(int unsigned policy);
    return (policy == 2) ? SAMPLER_WAYS_WIDE : SAMPLER_WAYS_NARROW;
  endfunction

  // Scalar types
  typedef logic [ADDR_W-1:0]       hs_addr_t;
  typedef logic [LINE_W-1:0]       hs_line_t;
  typedef logic [TAG_W-1:0]        hs_tag_t;
  typedef logic [SET_W-1:0]        hs_set_t;
  typedef logic [WAY_W-1:0]        hs_way_t;
  typedef logic [NUM_WAYS-1:0]     hs_way_mask_t;
  typedef logic [OFFSET_W-1:0]     hs_offset_t;
  typedef logic [BEATS_PER_LINE-1:0] hs_beat_mask_t;
  typedef logic [DATA_W-1:0]       hs_data_t;
  typedef logic [BEAT_BYTES-1:0]   hs_strb_t;
  typedef logic [WORDS_PER_BEAT-1:0] hs_words_t;
  typedef logic [MSHR_IDX_W-1:0]   hs_mshr_idx_t;
  typedef logic [WBB_IDX_W-1:0]    hs_wbb_idx_t;
  typedef logic [OWT_IDX_W-1:0]    hs_owt_idx_t;
  typedef logic [RDB_ROW_W-1:0]    hs_rdb_row_t;
  typedef logic [WSLOT_W-1:0]      hs_wslot_t;
  typedef logic [POS_W-1:0]        hs_pos_t;
  typedef logic [POLICY_W-1:0]     hs_policy_t;
  typedef logic signed [YOUT_W-1:0] hs_yout_t;
  typedef logic signed [CTR_W-1:0] hs_ctr_t;
  typedef logic [PC_W-1:0]         hs_pc_t;
  typedef logic [PART_W-1:0]       hs_part_t;
  typedef logic [HASHED_IDX_W-1:0] hs_feat_idx_t;
  typedef logic [31:0]             hs_epoch_t;

  // AXI response codes
  typedef enum logic [1:0] {
    RESP_OKAY   = 2'b00,
    RESP_EXOKAY = 2'b01,
    RESP_SLVERR = 2'b10,
    RESP_DECERR = 2'b11
  } hs_resp_e;

  // Operations seen by the tag pipeline
  typedef enum logic [2:0] {
    OP_READ       = 3'd0,
    OP_WRITE      = 3'd1,
    OP_ATOMIC     = 3'd2,
    OP_FILL_INVAL = 3'd3,  // an MSHR's own invalidate after a fill error
    OP_MAINT      = 3'd4
  } hs_op_e;

  // Feature kinds of a predictor descriptor
  typedef enum logic [2:0] {
    FEAT_PC       = 3'd0,
    FEAT_TAG      = 3'd1,
    FEAT_INSERT   = 3'd2,
    FEAT_BURST    = 3'd3,
    FEAT_LASTMISS = 3'd4,
    FEAT_BIAS     = 3'd5,
    FEAT_OFFSET   = 3'd6
  } hs_feat_kind_e;

  // Configuration (register file to the units)
  typedef struct packed {
    hs_feat_kind_e             kind;
    logic [FEAT_ASSOC_W-1:0]   assoc;     // A, 0 to sampler ways
    logic [3:0]                shift;     // S
    logic [HIST_IDX_W-1:0]     hist;      // W, 0 is the current access
    logic                      xor_pc;    // X
  } hs_feat_desc_t;

  typedef struct packed {
    hs_feat_desc_t [NUM_HASHED-1:0] feat;
    logic                      pc_tables_en;
    hs_yout_t                  t_bypass;
    hs_yout_t                  t_revive;
    hs_yout_t                  theta;
    hs_yout_t                  f_insert;
    hs_yout_t [3:0]            pi_hit;    // pi 0..3
    logic [2:0][4:0]           tau_hit;   // tau 1..3, 16 clamps to 15
    hs_yout_t [2:0]            pi_ins;    // pi^i 0..2
    logic [2:0][4:0]           tau_ins;   // tau^i 1..3
    hs_set_t                   sample_offset;
  } hs_policy_cfg_t;

  typedef struct packed {
    logic                      force_lru;
    hs_way_mask_t [NUM_PARTS-1:0] part_mask;
    hs_policy_cfg_t [NUM_POLICIES-1:0] policy;
    logic [NUM_POLICIES-1:0][LEADER_CNT_W-1:0] leader_reset;
    logic [LEADER_CNT_W-1:0]   leader_min;
    logic [STEAL_THR_W-1:0]    steal_threshold;  // 0 turns stealing off
    hs_epoch_t                 epoch;
  } hs_cfg_t;

  // Maintenance operations. By address, the request's line names the line.
  // By set and way, its set bits name the set and way the way.
  typedef enum logic [1:0] {
    MAINT_NONE  = 2'd0,
    MAINT_CLEAN = 2'd1,
    MAINT_INVAL = 2'd2,
    MAINT_CINV  = 2'd3   // clean and invalidate
  } hs_maint_kind_e;

  typedef struct packed {
    hs_maint_kind_e            kind;
    logic                      by_way;
    hs_way_t                   way;
  } hs_maint_t;

  typedef enum logic [1:0] {
    MAINT_BY_ADDR  = 2'd0,
    MAINT_BY_WAY   = 2'd1,
    MAINT_FLUSH    = 2'd2,
    MAINT_RESERVED = 2'd3
  } hs_maint_mode_e;

  // Maintenance command from the registers, sampled at START
  typedef struct packed {
    hs_maint_kind_e            kind;
    hs_maint_mode_e            mode;
    hs_line_t                  line;
    hs_set_t                   set;
    hs_way_t                   way;
  } hs_maint_cmd_t;

  // Atomic operation of an OP_ATOMIC request, decoded from AWATOP. The value
  // lies in one line half, at offset within that half.
  localparam int unsigned BEAT_OFFSET_W   = $clog2(BEAT_BYTES);

  typedef enum logic [1:0] {
    ATOMIC_STORE   = 2'd0,
    ATOMIC_LOAD    = 2'd1,
    ATOMIC_SWAP    = 2'd2,
    ATOMIC_COMPARE = 2'd3
  } hs_atomic_kind_e;

  typedef enum logic [2:0] {
    ATOMIC_ADD  = 3'd0,
    ATOMIC_CLR  = 3'd1,
    ATOMIC_EOR  = 3'd2,
    ATOMIC_SET  = 3'd3,
    ATOMIC_SMAX = 3'd4,
    ATOMIC_SMIN = 3'd5,
    ATOMIC_UMAX = 3'd6,
    ATOMIC_UMIN = 3'd7
  } hs_atomic_fn_e;

  typedef struct packed {
    hs_atomic_kind_e           kind;
    hs_atomic_fn_e             fn;
    logic                      big_endian;
    logic [2:0]                size;      // AWSIZE
    logic [BEAT_OFFSET_W-1:0]  offset;    // AWADDR within its line half
  } hs_atomic_t;

  function automatic logic atomic_returns(hs_atomic_kind_e kind);
    return kind != ATOMIC_STORE;
  endfunction

  // Ingress to the tag pipeline, one entry of a bank's request queue. Replays
  // from the MSHR file use the same type.
  typedef struct packed {
    hs_op_e                    op;
    hs_line_t                  line;
    hs_offset_t                offset;    // first byte, for the offset feature
    hs_beat_mask_t             beats;     // line halves touched
    logic [BEATS_PER_LINE-1:0][RDB_ROW_W-1:0] rdb_row;  // read rows per half
    hs_wslot_t                 wslot;     // write or atomic slot
    logic                      full_line; // write covers all 64 bytes
    hs_pc_t                    pc;
    hs_part_t                  part;
    logic                      replay;    // issued by its MSHR
    hs_mshr_idx_t              mshr;      // MSHR of a replay
    logic                      merged;    // first issue of a request appended to an MSHR
    logic                      rearm;     // merged target that re-arms its MSHR
    logic                      from_fill; // served read or error completion, no lookup effect
    logic                      fill_error; // error completion of a failed fill
    hs_maint_t                 maint;     // OP_MAINT only
    hs_atomic_t                atomic;    // OP_ATOMIC only
  } hs_req_t;

  // Merged target: the request fields that its replay needs besides the
  // MSHR's own line. Both banks can append in one cycle, each to an MSHR of
  // its own sets.
  typedef struct packed {
    hs_op_e                    op;
    hs_offset_t                offset;
    hs_beat_mask_t             beats;
    logic [BEATS_PER_LINE-1:0][RDB_ROW_W-1:0] rdb_row;
    hs_wslot_t                 wslot;
    logic                      full_line;
    hs_pc_t                    pc;
    hs_part_t                  part;
    hs_atomic_t                atomic;
  } hs_target_t;

  typedef struct packed {
    hs_mshr_idx_t              mshr;
    hs_target_t                target;
  } hs_append_t;

  // Data array operation from a commit. A victim readout, when present, is
  // carried out before the action.
  typedef enum logic [2:0] {
    DACT_NONE     = 3'd0,
    DACT_READ     = 3'd1,  // beats to RDB rows
    DACT_WRITE    = 3'd2,  // WDB slot into the line, read-modify-write below a row
    DACT_AROUND   = 3'd3,  // WDB slot copied into a write-around WBB entry
    DACT_INVAL    = 3'd4,  // nothing to move; keeps bank order for maintenance
    DACT_ERROR    = 3'd5,  // SLVERR beats to the RDB rows, no array access
    DACT_ATOMIC   = 3'd6   // read-modify-write through the near-data ALU
  } hs_dact_e;

  // The tag is the victim's when there is a readout, since the action then
  // never reads the old row, and the request's otherwise.
  typedef struct packed {
    hs_set_t                   set;
    hs_way_t                   way;
    hs_tag_t                   tag;       // line of the rows read, for the error log
    logic                      readout;   // dirty victim beats to WBB first
    hs_wbb_idx_t               wbb;
    hs_dact_e                  act;
    hs_beat_mask_t             beats;
    logic [BEATS_PER_LINE-1:0][RDB_ROW_W-1:0] rdb_row;
    hs_wslot_t                 wslot;
    hs_atomic_t                atomic;    // DACT_ATOMIC only
  } hs_dop_t;

  // Fill beat into a data bank, from the MSHR file. write=0 passes the beat to
  // its RDB row without touching the array (bypass or no candidate).
  typedef struct packed {
    hs_set_t                   set;
    hs_way_t                   way;
    logic [BEAT_W-1:0]         beat;
    logic                      write;
    logic                      to_rdb;
    hs_rdb_row_t               rdb_row;
    hs_resp_e                  resp;
    hs_data_t                  data;
    // Atomic without allocation: both beats go to its write-around entry,
    // and the beat of its half goes through the ALU first
    logic                      around;
    logic                      alu;
    hs_wbb_idx_t               wbb;
    hs_wslot_t                 wslot;
    hs_atomic_t                atomic;
  } hs_fill_op_t;

  // Data array outputs
  typedef struct packed {
    hs_rdb_row_t               row;
    hs_resp_e                  resp;
    hs_data_t                  data;
  } hs_rdb_wr_t;

  typedef struct packed {
    hs_wslot_t                 slot;
    logic [BEAT_W-1:0]         beat;
  } hs_wdb_rd_t;

  typedef struct packed {
    hs_data_t                  data;
    hs_strb_t                  strb;
  } hs_wdb_data_t;

  typedef struct packed {
    hs_wbb_idx_t               idx;
    logic [BEAT_W-1:0]         beat;
    hs_strb_t                  strb;
    hs_words_t             poison;    // readout words with an uncorrectable error
    hs_data_t                  data;
  } hs_wbb_wr_t;

  // MSHR allocation at a miss commit
  typedef struct packed {
    hs_mshr_idx_t              idx;
    hs_line_t                  line;
    hs_way_t                   way;
    logic                      alloc;     // the fill is written into the way
    logic                      fwd;       // fill comes from a WBB entry
    hs_wbb_idx_t               fwd_idx;
    hs_req_t                   primary;
    hs_wbb_idx_t               wbb;       // write-around entry of an atomic
    logic                      rearm;     // idx is the MSHR of a re-arm, its list kept
  } hs_mshr_alloc_t;

  // MSHR file to the memory port, and fill beats back
  typedef struct packed {
    hs_mshr_idx_t              mshr;
    hs_line_t                  line;
    logic                      fwd;
    hs_wbb_idx_t               fwd_idx;
  } hs_fetch_t;

  typedef struct packed {
    hs_mshr_idx_t              mshr;
    logic [BEAT_W-1:0]         beat;
    hs_resp_e                  resp;
    hs_data_t                  data;
  } hs_fill_beat_t;

  // WBB allocation at a commit: dirty victim or write-around
  typedef struct packed {
    hs_wbb_idx_t               idx;
    hs_line_t                  line;
    logic                      around;
  } hs_wbb_alloc_t;

  // Write response to the ingress. The slot's data is no longer needed once
  // its response is given.
  typedef struct packed {
    hs_wslot_t                 slot;
    hs_resp_e                  resp;
  } hs_bresp_t;

  // Replacement state of one way, and of a set
  typedef struct packed {
    hs_pos_t                   pos;
    logic [NUM_POLICIES-1:0]   reuse;
    logic                      lastmiss;
  } hs_repl_way_t;

  typedef hs_repl_way_t [NUM_WAYS-1:0] hs_repl_row_t;

  // Set ownership from the set-stealing controller
  typedef struct packed {
    logic                      leader;
    hs_policy_t                owner;
  } hs_owner_t;

  // Prediction engine interface
  typedef struct packed {
    hs_pc_t                    pc;
    hs_line_t                  line;
    hs_offset_t                offset;
  } hs_pred_req_t;

  // Partial sums of one policy, ready at the end of check. Index [v] is the
  // sum of the terms whose lookup-dependent feature has value v.
  typedef struct packed {
    hs_yout_t                  base;
    hs_yout_t [1:0]            insert;
    hs_yout_t [1:0]            burst;
    hs_yout_t [1:0]            lastmiss;
  } hs_pred_partial_t;

  typedef struct packed {
    logic                      insert;    // access missed
    logic                      burst;     // hit at position 0
    logic                      lastmiss;  // hit line's lastmiss bit
  } hs_lookup_bits_t;

  // Sampler request at the commit of a predicted operation
  typedef struct packed {
    hs_set_t                   set;
    hs_line_t                  line;
    hs_lookup_bits_t           bits;
    hs_yout_t [NUM_POLICIES-1:0] yout;
  } hs_train_req_t;

  // Error events to the error log
  typedef enum logic [2:0] {
    ERR_NONE        = 3'd0,
    ERR_DATA_CE     = 3'd1,
    ERR_DATA_UE     = 3'd2,
    ERR_TAG_CE      = 3'd3,
    ERR_TAG_UE      = 3'd4,
    ERR_FILL        = 3'd5,
    ERR_WRITEBACK   = 3'd6,
    ERR_STATE       = 3'd7   // replacement state row repaired
  } hs_err_kind_e;

  localparam int unsigned ERR_KINDS = 7;

  typedef logic [ERR_KINDS-1:0] hs_err_kinds_t;

  // An event names one kind. A tag commit that met several kinds reports its
  // worst in kind and the others in others, bit k-1 for kind k.
  typedef struct packed {
    hs_err_kind_e              kind;
    hs_set_t                   set;
    hs_way_t                   way;
    logic [BEAT_W-1:0]         beat;
    hs_line_t                  line;
    hs_words_t             words;     // data errors: the beat's words of that kind
    hs_err_kinds_t             others;
  } hs_err_evt_t;

  // Commit record, one per bank per cycle, in commit order (bank 0 first)
  typedef enum logic [1:0] {
    OUT_HIT       = 2'd0,
    OUT_MISS      = 2'd1,  // allocates a victim way
    OUT_BYPASS    = 2'd2,  // predicted bypass, no allocation
    OUT_NOALLOC   = 2'd3   // no candidate way (partition or pending fills)
  } hs_outcome_e;

  typedef struct packed {
    hs_op_e                    op;
    logic                      replay;
    hs_line_t                  line;
    hs_offset_t                offset;
    hs_set_t                   set;
    hs_pc_t                    pc;
    hs_part_t                  part;
    hs_outcome_e               outcome;
    hs_way_t                   way;       // hit way or victim way
    logic                      victim_valid;
    logic                      victim_dirty;
    hs_line_t                  victim_line;
    hs_way_mask_t              pending;   // ways with a fill pending at decide
    hs_policy_t                policy;    // the set's policy
    logic                      predicted;
    hs_yout_t [NUM_POLICIES-1:0] yout;
    hs_pos_t                   new_pos;
    hs_mshr_idx_t              mshr;
    hs_wbb_idx_t               wbb;
    hs_resp_e                  resp;
    hs_maint_t                 maint;     // OP_MAINT only
    hs_epoch_t                 epoch;
    logic                      merged;    // first commit of an appended request
    logic                      from_fill; // served read or error completion
  } hs_commit_t;

endpackage
