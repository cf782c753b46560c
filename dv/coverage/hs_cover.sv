// Test plan cover points of the slice, bound into hs_llc
//
// Each cover point watches the commit record, the slice's ports or the ports
// of a unit inside hs_llc, and rebuilds the little state it needs (lines
// with a writeback outstanding, recently freed MSHRs, leader sets seen at
// lookup) from those alone. The coverage flow reports the hit counts.

module hs_cover
  import hs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Subordinate handshakes
    input logic s_awvalid_i,
    input logic s_awready_i,
    input logic s_bvalid_i,
    input logic s_bready_i,
    input logic s_arvalid_i,
    input logic s_arready_i,
    input logic s_rvalid_i,
    input logic s_rready_i,
    input logic s_rlast_i,

    // Manager writes
    input logic                  m_awvalid_i,
    input logic                  m_awready_i,
    input logic     [M_ID_W-1:0] m_awid_i,
    input hs_addr_t              m_awaddr_i,
    input logic                  m_bvalid_i,
    input logic                  m_bready_i,
    input logic     [M_ID_W-1:0] m_bid_i,

    // Commit record and configuration
    input logic       [NUM_TAG_BANKS-1:0] commit_valid_i,
    input hs_commit_t [NUM_TAG_BANKS-1:0] commit_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input hs_cfg_t                        cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                           cfg_drain_req_i,

    // MSHR file
    input logic     [NUM_MSHRS-1:0] mshr_valid_i,
    input hs_line_t [NUM_MSHRS-1:0] mshr_line_i,

    // Ownership map reads
    input logic      [NUM_TAG_BANKS-1:0] owner_rd_valid_i,
    input hs_set_t   [NUM_TAG_BANKS-1:0] owner_rd_set_i,
    input hs_owner_t [NUM_TAG_BANKS-1:0] owner_i,

    // Steals: executed at a commit of the given bank, pending, and re-seeds
    input logic steal_exec_i,
    input logic steal_bank_i,
    input logic steal_pending_i,
    input logic reseed_i,

    // Errors to the error log
    input logic        [ERR_SOURCES-1:0] err_valid_i,
    input hs_err_evt_t [ERR_SOURCES-1:0] err_i,

    // Prediction engine, and the table ports of policy 0
    input logic                               pred_idle_i,
    input logic                               table_rd_i,
    input hs_feat_idx_t [NUM_HASHED-1:0]      table_rd_idx_i,
    input logic                               table_train_i,
    input logic         [NUM_HASHED-1:0]      table_train_inc_i,
    input logic         [NUM_HASHED-1:0]      table_train_en_i,
    input hs_feat_idx_t [NUM_HASHED-1:0]      table_train_idx_i,
    input hs_ctr_t      [NUM_HASHED-1:0][1:0] table_ctr_i
);

  `include "hs_assert.svh"

  localparam longint unsigned NEAR = 8;
  localparam longint unsigned FORWARD_WINDOW = 32;
  localparam longint unsigned SCRUB_WINDOW = 64;
  localparam int unsigned RECENT = 4;
  localparam hs_ctr_t CTR_MAX = hs_ctr_t'((1 << (CTR_W - 1)) - 1);
  localparam hs_ctr_t CTR_MIN = hs_ctr_t'(1 << (CTR_W - 1));
  localparam hs_set_t STRIDE_MASK = hs_set_t'(SAMPLER_STRIDE - 1);

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic hs_line_t addr_line(hs_addr_t addr);
    return addr[ADDR_W-1:OFFSET_W];
  endfunction

  function automatic hs_set_t line_set(hs_line_t line);
    return line[SET_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic lookup_dependent(hs_feat_kind_e kind);
    return (kind == FEAT_INSERT) || (kind == FEAT_BURST) || (kind == FEAT_LASTMISS);
  endfunction

  // Cycle count and handshakes
  longint unsigned cycle;
  logic            aw_fire;
  logic            b_fire;
  logic            ar_fire;
  logic            r_last_fire;
  logic            m_aw_fire;
  logic            m_b_fire;

  assign aw_fire     = s_awvalid_i && s_awready_i;
  assign b_fire      = s_bvalid_i && s_bready_i;
  assign ar_fire     = s_arvalid_i && s_arready_i;
  assign r_last_fire = s_rvalid_i && s_rready_i && s_rlast_i;
  assign m_aw_fire   = m_awvalid_i && m_awready_i;
  assign m_b_fire    = m_bvalid_i && m_bready_i;

  always_ff @(posedge clk_i) cycle <= cycle + 1;

  // Subordinate transfers outstanding. These count across a reset, to see
  // the reset land on traffic, and restart one cycle after it.
  int unsigned outstanding_q;
  logic        rst_seen_q;

  always_ff @(posedge clk_i) begin
    rst_seen_q <= !rst_ni;
    if (rst_seen_q) begin
      outstanding_q <= 0;
    end else begin
      outstanding_q <= outstanding_q + 32'(aw_fire) + 32'(ar_fire) - 32'(b_fire) - 32'(r_last_fire);
    end
  end

  // First cycle the ports are open after a reset
  logic ar_opened_q;
  logic aw_opened_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_opened_q <= 1'b0;
      aw_opened_q <= 1'b0;
    end else begin
      if (s_arready_i) ar_opened_q <= 1'b1;
      if (s_awready_i) aw_opened_q <= 1'b1;
    end
  end

  // Writebacks outstanding per line, from the commit that makes them to
  // the manager's B, and the line of each write ID on the manager port
  int unsigned     wb_count        [hs_line_t];
  int unsigned     wb_set_count    [hs_set_t];
  longint unsigned forward_cycle   [hs_line_t];
  hs_line_t        m_aw_line       [1<<M_ID_W];
  int unsigned     m_outstanding_q;
  logic            rewrite_victim;
  logic            rewrite_around;
  logic            forward_read;
  logic            forward_near_b;

  always_comb begin
    rewrite_victim = 1'b0;
    rewrite_around = 1'b0;
    forward_read   = 1'b0;
    for (int b = 0; b < NUM_TAG_BANKS; b++) begin
      if (commit_valid_i[b]) begin
        if (commit_i[b].victim_valid && commit_i[b].victim_dirty && wb_count.exists(
                commit_i[b].victim_line
            ) && wb_count[commit_i[b].victim_line] != 0) begin
          rewrite_victim = 1'b1;
        end
        if (commit_i[b].op == OP_WRITE && commit_i[b].outcome == OUT_NOALLOC &&
            commit_i[b].resp == RESP_OKAY && wb_count.exists(
                commit_i[b].line
            ) && wb_count[commit_i[b].line] != 0) begin
          rewrite_around = 1'b1;
        end
        if (commit_i[b].op == OP_READ && commit_i[b].outcome != OUT_HIT && wb_count.exists(
                commit_i[b].line
            ) && wb_count[commit_i[b].line] != 0) begin
          forward_read = 1'b1;
        end
      end
    end
  end

  always_comb begin
    hs_line_t line;
    line = m_aw_line[m_bid_i];
    forward_near_b = m_b_fire && forward_cycle.exists(line) &&
        (cycle - forward_cycle[line] <= FORWARD_WINDOW);
  end

  // Two updates of one line can land in one cycle, so the counts are
  // updated in place.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_count.delete();
      wb_set_count.delete();
      forward_cycle.delete();
      m_outstanding_q <= 0;
    end else begin
      for (int b = 0; b < NUM_TAG_BANKS; b++) begin
        if (commit_valid_i[b]) begin
          if (commit_i[b].victim_valid && commit_i[b].victim_dirty) begin
            wb_count[commit_i[b].victim_line] = wb_count.exists(commit_i[b].victim_line) ?
                wb_count[commit_i[b].victim_line] + 1 : 1;
            wb_set_count[commit_i[b].set] = wb_set_count.exists(commit_i[b].set) ?
                wb_set_count[commit_i[b].set] + 1 : 1;
          end
          if (commit_i[b].op == OP_WRITE && commit_i[b].outcome == OUT_NOALLOC &&
              commit_i[b].resp == RESP_OKAY) begin
            wb_count[commit_i[b].line] = wb_count.exists(commit_i[b].line) ?
                wb_count[commit_i[b].line] + 1 : 1;
            wb_set_count[commit_i[b].set] = wb_set_count.exists(commit_i[b].set) ?
                wb_set_count[commit_i[b].set] + 1 : 1;
          end
          if (commit_i[b].op == OP_READ && commit_i[b].outcome != OUT_HIT && wb_count.exists(
                  commit_i[b].line
              ) && wb_count[commit_i[b].line] != 0) begin
            forward_cycle[commit_i[b].line] = cycle;
          end
        end
      end
      if (m_aw_fire) m_aw_line[m_awid_i] <= addr_line(m_awaddr_i);
      if (m_b_fire) begin
        hs_line_t line;
        line = m_aw_line[m_bid_i];
        if (wb_count.exists(line) && wb_count[line] != 0) begin
          wb_count[line] = wb_count[line] - 1;
          wb_set_count[line_set(line)] = wb_set_count[line_set(line)] - 1;
        end
      end
      m_outstanding_q <= m_outstanding_q + 32'(m_aw_fire) - 32'(m_b_fire);
    end
  end
  /* verilator lint_on BLKSEQ */

  // Recent commits per bank, and write hits
  hs_line_t        recent_line      [NUM_TAG_BANKS] [RECENT];
  longint unsigned recent_cycle     [NUM_TAG_BANKS] [RECENT];
  hs_line_t        write_hit_line   [NUM_TAG_BANKS];
  longint unsigned write_hit_cycle  [NUM_TAG_BANKS];
  logic            write_hit_seen   [NUM_TAG_BANKS];
  hs_line_t        atomic_hit_line  [NUM_TAG_BANKS];
  longint unsigned atomic_hit_cycle [NUM_TAG_BANKS];
  logic            atomic_hit_seen  [NUM_TAG_BANKS];
  logic            same_line_close;
  logic            write_hits_close;
  logic            atomic_then_write;

  always_comb begin
    same_line_close  = 1'b0;
    write_hits_close = 1'b0;
    atomic_then_write = 1'b0;
    for (int b = 0; b < NUM_TAG_BANKS; b++) begin
      if (commit_valid_i[b]) begin
        for (int r = 0; r < RECENT; r++) begin
          if (recent_line[b][r] == commit_i[b].line && cycle - recent_cycle[b][r] < NEAR &&
              recent_cycle[b][r] != 0) begin
            same_line_close = 1'b1;
          end
        end
        if (commit_i[b].op == OP_WRITE && commit_i[b].outcome == OUT_HIT && write_hit_seen[b] &&
            write_hit_line[b] == commit_i[b].line && cycle - write_hit_cycle[b] < NEAR) begin
          write_hits_close = 1'b1;
        end
        if (commit_i[b].op == OP_WRITE && atomic_hit_seen[b] &&
            atomic_hit_line[b] == commit_i[b].line && cycle - atomic_hit_cycle[b] < NEAR) begin
          atomic_then_write = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int b = 0; b < NUM_TAG_BANKS; b++) begin
        write_hit_seen[b] <= 1'b0;
        atomic_hit_seen[b] <= 1'b0;
        for (int r = 0; r < RECENT; r++) begin
          recent_line[b][r]  <= '0;
          recent_cycle[b][r] <= 0;
        end
      end
    end else begin
      for (int b = 0; b < NUM_TAG_BANKS; b++) begin
        if (commit_valid_i[b]) begin
          for (int r = 1; r < RECENT; r++) begin
            recent_line[b][r]  <= recent_line[b][r-1];
            recent_cycle[b][r] <= recent_cycle[b][r-1];
          end
          recent_line[b][0]  <= commit_i[b].line;
          recent_cycle[b][0] <= cycle;
          if (commit_i[b].op == OP_WRITE && commit_i[b].outcome == OUT_HIT) begin
            write_hit_seen[b]  <= 1'b1;
            write_hit_line[b]  <= commit_i[b].line;
            write_hit_cycle[b] <= cycle;
          end
          if (commit_i[b].op == OP_ATOMIC && commit_i[b].outcome == OUT_HIT) begin
            atomic_hit_seen[b]  <= 1'b1;
            atomic_hit_line[b]  <= commit_i[b].line;
            atomic_hit_cycle[b] <= cycle;
          end
        end
      end
    end
  end

  // Commits shortly after the MSHR of their line freed
  logic            [NUM_MSHRS-1:0] mshr_valid_q;
  hs_line_t        [NUM_MSHRS-1:0] mshr_line_q;
  hs_line_t        [NUM_MSHRS-1:0] freed_line_q;
  longint unsigned                 freed_cycle_q   [NUM_MSHRS];
  logic            [NUM_MSHRS-1:0] freed_q;
  logic                            after_mshr_free;

  always_comb begin
    after_mshr_free = 1'b0;
    for (int b = 0; b < NUM_TAG_BANKS; b++) begin
      for (int m = 0; m < NUM_MSHRS; m++) begin
        if (commit_valid_i[b] && !commit_i[b].replay && freed_q[m] &&
            freed_line_q[m] == commit_i[b].line && cycle - freed_cycle_q[m] < NEAR) begin
          after_mshr_free = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mshr_valid_q <= '0;
      freed_q      <= '0;
    end else begin
      mshr_valid_q <= mshr_valid_i;
      mshr_line_q  <= mshr_line_i;
      for (int m = 0; m < NUM_MSHRS; m++) begin
        if (mshr_valid_q[m] && !mshr_valid_i[m]) begin
          freed_q[m]       <= 1'b1;
          freed_line_q[m]  <= mshr_line_q[m];
          freed_cycle_q[m] <= cycle;
        end
      end
    end
  end

  // MSHRs allocated by a bypassed read, and replays onto them
  logic [NUM_MSHRS-1:0] bypass_mshr_q;
  logic                 merge_on_bypass;

  always_comb begin
    merge_on_bypass = 1'b0;
    for (int b = 0; b < NUM_TAG_BANKS; b++) begin
      if (commit_valid_i[b] && commit_i[b].merged && bypass_mshr_q[commit_i[b].mshr]) begin
        merge_on_bypass = 1'b1;
      end
    end
  end

  // Error completions of merged targets
  logic fill_error_merged;

  always_comb begin
    fill_error_merged = 1'b0;
    for (int b = 0; b < NUM_TAG_BANKS; b++) begin
      if (commit_valid_i[b] && commit_i[b].from_fill && commit_i[b].resp != RESP_OKAY) begin
        fill_error_merged = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bypass_mshr_q <= '0;
    end else begin
      for (int b = 0; b < NUM_TAG_BANKS; b++) begin
        if (commit_valid_i[b] && !commit_i[b].replay && commit_i[b].outcome != OUT_HIT) begin
          bypass_mshr_q[commit_i[b].mshr] <= commit_i[b].outcome == OUT_BYPASS;
        end
      end
    end
  end

  // Leader sets as the ownership map answers lookups
  logic    [     NUM_SETS-1:0] leader_q;
  logic    [NUM_TAG_BANKS-1:0] owner_rd_q;
  hs_set_t [NUM_TAG_BANKS-1:0] owner_set_q;
  logic                        sampled_leader;
  logic                        shared_sampled_leader;
  logic                        leader_commit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leader_q   <= '0;
      owner_rd_q <= '0;
    end else begin
      owner_rd_q  <= owner_rd_valid_i;
      owner_set_q <= owner_rd_set_i;
      for (int b = 0; b < NUM_TAG_BANKS; b++) begin
        if (owner_rd_q[b]) leader_q[owner_set_q[b]] <= owner_i[b].leader;
      end
    end
  end

  always_comb begin
    sampled_leader        = 1'b0;
    shared_sampled_leader = 1'b0;
    leader_commit         = 1'b0;
    for (int b = 0; b < NUM_TAG_BANKS; b++) begin
      int unsigned samplers;
      samplers = 0;
      for (int p = 0; p < NUM_POLICIES; p++) begin
        if ((commit_i[b].set & STRIDE_MASK) == (cfg_i.policy[p].sample_offset & STRIDE_MASK)) begin
          samplers++;
        end
      end
      if (commit_valid_i[b] && commit_i[b].predicted && leader_q[commit_i[b].set]) begin
        leader_commit = 1'b1;
        if (samplers >= 1) sampled_leader = 1'b1;
        if (samplers >= 2) shared_sampled_leader = 1'b1;
      end
    end
  end

  // Allocation refused: the partition mask is empty, or every way it
  // allows has a fill pending
  logic noalloc_mask_empty;
  logic noalloc_pending;

  always_comb begin
    noalloc_mask_empty = 1'b0;
    noalloc_pending    = 1'b0;
    for (int b = 0; b < NUM_TAG_BANKS; b++) begin
      hs_way_mask_t mask;
      mask = cfg_i.part_mask[commit_i[b].part];
      if (commit_valid_i[b] && commit_i[b].outcome == OUT_NOALLOC) begin
        if (mask == '0) noalloc_mask_empty = 1'b1;
        else if ((mask & ~commit_i[b].pending) == '0) noalloc_pending = 1'b1;
      end
    end
  end

  // Every hashed feature of policy 0 depends on the lookup
  logic all_lookup_dependent;

  always_comb begin
    logic all_dependent;
    all_dependent = 1'b1;
    for (int f = 0; f < NUM_HASHED; f++) begin
      if (!lookup_dependent(cfg_i.policy[0].feat[f].kind)) all_dependent = 1'b0;
    end
    all_lookup_dependent = 1'b0;
    for (int b = 0; b < NUM_TAG_BANKS; b++) begin
      if (commit_valid_i[b] && commit_i[b].predicted && all_dependent) all_lookup_dependent = 1'b1;
    end
  end

  // A training step and the first prediction read of the same counter
  // after it. The table has one port, so the two never share a cycle there:
  // the step reads the row, writes it in the next cycle, and the read that
  // was held for it comes in the cycle after. That back-to-back read of a
  // counter the step left at its limit is the saturated collision.
  logic         [NUM_HASHED-1:0] step_pending_q;
  hs_feat_idx_t [NUM_HASHED-1:0] step_idx_q;
  logic         [NUM_HASHED-1:0] step_inc_q;
  int unsigned                   step_age_q;
  logic         [NUM_HASHED-1:0] read_match_q;
  logic         [NUM_HASHED-1:0] read_inc_q;
  logic                          read_next_q;
  hs_feat_idx_t [NUM_HASHED-1:0] read_idx_q;
  logic                          train_then_read;
  logic                          train_read_saturated;

  always_comb begin
    train_then_read      = 1'b0;
    train_read_saturated = 1'b0;
    for (int f = 0; f < NUM_HASHED; f++) begin
      hs_ctr_t value;
      value = table_ctr_i[f][read_idx_q[f][0]];
      if (read_match_q[f]) begin
        train_then_read = 1'b1;
        if (read_next_q && value == (read_inc_q[f] ? CTR_MAX : CTR_MIN)) begin
          train_read_saturated = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_pending_q <= '0;
      step_age_q     <= 0;
      read_match_q   <= '0;
      read_next_q    <= 1'b0;
    end else begin
      read_match_q <= '0;
      step_age_q   <= step_age_q + 1;
      if (table_train_i) begin
        step_pending_q <= table_train_en_i;
        step_idx_q     <= table_train_idx_i;
        step_inc_q     <= table_train_inc_i;
        step_age_q     <= 0;
      end else if (table_rd_i) begin
        for (int f = 0; f < NUM_HASHED; f++) begin
          read_match_q[f] <= step_pending_q[f] && table_rd_idx_i[f] == step_idx_q[f];
        end
        read_idx_q     <= table_rd_idx_i;
        read_inc_q     <= step_inc_q;
        read_next_q    <= step_age_q == 1;
        step_pending_q <= '0;
      end
    end
  end

  // Data errors logged, and a write or refill of the corrected way soon after
  hs_set_t         ce_set_q;
  hs_way_t         ce_way_q;
  longint unsigned ce_cycle_q;
  logic            ce_seen_q;
  logic            ce_then_write;
  logic            data_ue;

  always_comb begin
    ce_then_write = 1'b0;
    data_ue       = 1'b0;
    for (int b = 0; b < NUM_TAG_BANKS; b++) begin
      if (commit_valid_i[b] && ce_seen_q && commit_i[b].set == ce_set_q &&
          commit_i[b].way == ce_way_q && cycle - ce_cycle_q < SCRUB_WINDOW &&
          ((commit_i[b].op == OP_WRITE && commit_i[b].outcome == OUT_HIT) ||
           commit_i[b].outcome == OUT_MISS)) begin
        ce_then_write = 1'b1;
      end
    end
    for (int s = 0; s < ERR_SOURCES; s++) begin
      if (err_valid_i[s] && err_i[s].kind == ERR_DATA_UE) data_ue = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ce_seen_q <= 1'b0;
    end else begin
      for (int s = 0; s < ERR_SOURCES; s++) begin
        if (err_valid_i[s] && err_i[s].kind == ERR_DATA_CE) begin
          ce_seen_q  <= 1'b1;
          ce_set_q   <= err_i[s].set;
          ce_way_q   <= err_i[s].way;
          ce_cycle_q <= cycle;
        end
      end
    end
  end

  // Steals of a set with a fill (an MSHR of one of its lines) or a writeback
  // (a dirty victim or write-around without its B) in flight, made before
  // the stealing commit
  hs_set_t steal_set;
  logic    steal_fill_in_flight;
  logic    steal_wb_in_flight;

  assign steal_set = commit_i[steal_bank_i].set;

  always_comb begin
    steal_fill_in_flight = 1'b0;
    for (int m = 0; m < NUM_MSHRS; m++) begin
      if (mshr_valid_i[m] && line_set(mshr_line_i[m]) == steal_set) steal_fill_in_flight = 1'b1;
    end
    steal_wb_in_flight = wb_set_count.exists(steal_set) && wb_set_count[steal_set] != 0;
  end

  // Tag errors answered at commit
  logic tag_ue_slverr;

  always_comb begin
    tag_ue_slverr = 1'b0;
    for (int b = 0; b < NUM_TAG_BANKS; b++) begin
      if (commit_valid_i[b] && commit_i[b].resp == RESP_SLVERR) tag_ue_slverr = 1'b1;
    end
  end

  // Flush walk steps with a manager write waiting for B. A clean and
  // invalidate by set and way looks the same in the record, and counts too.
  logic flush_pending;

  always_comb begin
    flush_pending = 1'b0;
    for (int b = 0; b < NUM_TAG_BANKS; b++) begin
      if (commit_valid_i[b] && commit_i[b].op == OP_MAINT && commit_i[b].maint.by_way &&
          commit_i[b].maint.kind == MAINT_CINV && m_outstanding_q != 0) begin
        flush_pending = 1'b1;
      end
    end
  end

  // Required cases
  `HS_COVER(cov_leader_commit, leader_commit)
  `HS_COVER(cov_sampled_leader, sampled_leader)
  `HS_COVER(cov_shared_sampled_leader, shared_sampled_leader)
  `HS_COVER(cov_merge_on_bypass, merge_on_bypass)
  `HS_COVER(cov_noalloc_mask_empty, noalloc_mask_empty)
  `HS_COVER(cov_noalloc_pending, noalloc_pending)
  `HS_COVER(cov_train_then_read, train_then_read)
  `HS_COVER(cov_train_read_saturated, train_read_saturated)
  `HS_COVER(cov_steal_in_flight, steal_exec_i && (steal_fill_in_flight || steal_wb_in_flight))

  // Design review cases
  `HS_COVER(cov_same_line_close, same_line_close)
  `HS_COVER(cov_after_mshr_free, after_mshr_free)
  `HS_COVER(cov_fill_error_merged, fill_error_merged)
  `HS_COVER(cov_rewrite_victim, rewrite_victim)
  `HS_COVER(cov_rewrite_around, rewrite_around)
  `HS_COVER(cov_write_hits_close, write_hits_close)
  `HS_COVER(cov_atomic_then_write, atomic_then_write)
  `HS_COVER(cov_forward_read, forward_read)
  `HS_COVER(cov_forward_near_b, forward_near_b)
  `HS_COVER(cov_ce_then_write, ce_then_write)
  `HS_COVER(cov_data_ue, data_ue)
  `HS_COVER(cov_drain_with_training, cfg_drain_req_i && !pred_idle_i)
  `HS_COVER(cov_all_lookup_dependent, all_lookup_dependent)
  `HS_COVER(cov_writes_beyond_wbb, m_outstanding_q > NUM_WBB)
  `HS_COVER(cov_tag_ue_slverr, tag_ue_slverr)
  `HS_COVER(cov_reseed_with_steal, reseed_i && steal_pending_i)
  `HS_COVER(cov_flush_pending, flush_pending)

  // Resets. The reset cover is sampled with the reset itself, so it is not
  // disabled by it.
  `HS_COVER(cov_reset_on_traffic, $fell(rst_ni) && outstanding_q != 0, clk_i, 1'b1)
  `HS_COVER(cov_ar_first_cycle, s_arready_i && !ar_opened_q && s_arvalid_i)
  `HS_COVER(cov_aw_first_cycle, s_awready_i && !aw_opened_q && s_awvalid_i)

endmodule

bind hs_llc hs_cover u_cover (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .s_awvalid_i(s_awvalid_i),
    .s_awready_i(s_awready_o),
    .s_bvalid_i(s_bvalid_o),
    .s_bready_i(s_bready_i),
    .s_arvalid_i(s_arvalid_i),
    .s_arready_i(s_arready_o),
    .s_rvalid_i(s_rvalid_o),
    .s_rready_i(s_rready_i),
    .s_rlast_i(s_rlast_o),
    .m_awvalid_i(m_awvalid_o),
    .m_awready_i(m_awready_i),
    .m_awid_i(m_awid_o),
    .m_awaddr_i(m_awaddr_o),
    .m_bvalid_i(m_bvalid_i),
    .m_bready_i(m_bready_o),
    .m_bid_i(m_bid_i),
    .commit_valid_i(commit_valid),
    .commit_i(commit_rec),
    .cfg_i(cfg),
    .cfg_drain_req_i(cfg_drain_req),
    .mshr_valid_i(mshr_valid),
    .mshr_line_i(mshr_line),
    .owner_rd_valid_i(owner_rd_valid),
    .owner_rd_set_i(owner_rd_set),
    .owner_i(owner),
    .steal_exec_i(u_steal_ctrl.exec_move),
    .steal_bank_i(u_steal_ctrl.exec_bank),
    .steal_pending_i(u_steal_ctrl.pending_q),
    .reseed_i(reseed),
    .err_valid_i(err_valid),
    .err_i(err),
    .pred_idle_i(pred_idle),
    .table_rd_i(u_pred_engine.g_policy[0].u_policy.rd_i),
    .table_rd_idx_i(u_pred_engine.g_policy[0].u_policy.rd_idx_i),
    .table_train_i(u_pred_engine.g_policy[0].u_policy.train_i),
    .table_train_inc_i(u_pred_engine.g_policy[0].u_policy.train_inc_i),
    .table_train_en_i(u_pred_engine.g_policy[0].u_policy.train_hashed_en_i),
    .table_train_idx_i(u_pred_engine.g_policy[0].u_policy.train_idx_i),
    .table_ctr_i({
      u_pred_engine.g_policy[0].u_policy.g_hashed[9].u_table.pred_ctr_o,
      u_pred_engine.g_policy[0].u_policy.g_hashed[8].u_table.pred_ctr_o,
      u_pred_engine.g_policy[0].u_policy.g_hashed[7].u_table.pred_ctr_o,
      u_pred_engine.g_policy[0].u_policy.g_hashed[6].u_table.pred_ctr_o,
      u_pred_engine.g_policy[0].u_policy.g_hashed[5].u_table.pred_ctr_o,
      u_pred_engine.g_policy[0].u_policy.g_hashed[4].u_table.pred_ctr_o,
      u_pred_engine.g_policy[0].u_policy.g_hashed[3].u_table.pred_ctr_o,
      u_pred_engine.g_policy[0].u_policy.g_hashed[2].u_table.pred_ctr_o,
      u_pred_engine.g_policy[0].u_policy.g_hashed[1].u_table.pred_ctr_o,
      u_pred_engine.g_policy[0].u_policy.g_hashed[0].u_table.pred_ctr_o
    })
);
