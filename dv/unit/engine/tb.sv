// Prediction engine unit testbench with a behavioural predictor model

`timescale 1ns / 1ps

module tb;
  import hs_pkg::*;

  localparam int unsigned STRIDE = SAMPLER_STRIDE;
  localparam int unsigned DECIDE = 3;
  localparam int unsigned COMMIT = 4;

  // Operation in flight through the modelled tag pipeline
  typedef struct {
    longint unsigned  cycle;
    hs_pred_req_t     req;
    hs_lookup_bits_t  bits;
    hs_pred_partial_t partial[NUM_POLICIES];
    hs_yout_t         yout[NUM_POLICIES];
    hs_yout_t         hit_yout[NUM_POLICIES];
    hs_yout_t         miss_yout[NUM_POLICIES];
    logic [7:0]       idx[NUM_POLICIES][2][NUM_HASHED];
  } op_t;

  // One counter update of a commit
  typedef struct {
    longint unsigned commit;
    int unsigned     policy;
    bit              per_pc;
    int unsigned     feature;
    int unsigned     row;
    int unsigned     index;
    int              step;
  } update_t;

  typedef struct {
    bit          valid;
    int unsigned tag;
    int unsigned pos;
    logic [7:0]  idx[NUM_HASHED];
    int          yout;
    int unsigned pc_row;
  } sampler_entry_t;

  logic                                clk;
  logic                                rst_n;
  hs_cfg_t                             cfg;
  logic                                drain;
  logic                                pred_valid;
  hs_pred_req_t                        pred_req;
  logic                                pred_ready;
  hs_pred_partial_t [NUM_POLICIES-1:0] partial;
  logic                                train_valid;
  hs_train_req_t                       train;
  logic                                idle;
  hs_lookup_bits_t                     finish_bits;
  hs_yout_t         [NUM_POLICIES-1:0] finish_yout;
  hs_yout_t         [NUM_POLICIES-1:0] finish_hit_yout;
  hs_yout_t         [NUM_POLICIES-1:0] finish_miss_yout;

  hs_pred_engine dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cfg_i        (cfg),
      .drain_i      (drain),
      .pred_valid_i (pred_valid),
      .pred_req_i   (pred_req),
      .pred_ready_o (pred_ready),
      .partial_o    (partial),
      .train_valid_i(train_valid),
      .train_i      (train),
      .idle_o       (idle)
  );

  hs_pred_finish u_finish (
      .partial_i  (partial),
      .bits_i     (finish_bits),
      .yout_o     (finish_yout),
      .hit_yout_o (finish_hit_yout),
      .miss_yout_o(finish_miss_yout)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Model state
  int hashed[NUM_POLICIES][NUM_HASHED][HASHED_ENTRIES];
  int per_pc[NUM_POLICIES][NUM_PCFEAT][PC_TABLES][PCFEAT_ENTRIES];
  logic [15:0] hist_pc[16];
  logic [15:0] hist_tag[16];
  sampler_entry_t sampler[NUM_POLICIES][SAMPLER_SETS][SAMPLER_MAX_WAYS];
  update_t pending[$];
  longint unsigned predictions;
  longint unsigned commits;

  op_t in_flight[$];
  longint unsigned cycle;
  int unsigned errors;
  int unsigned checks;
  int unsigned updates_applied;
  int unsigned saturated_reads;
  int unsigned drains;
  longint unsigned busy_cycles;

  // Traffic pools, small so that sampler entries and counters are reused
  logic [15:0] pc_pool[8];
  int unsigned tag_pool_size;
  int unsigned issue_percent;

  function automatic logic [7:0] fold8(logic [15:0] value);
    return value[7:0] ^ value[15:8];
  endfunction

  function automatic int unsigned fold5(logic [15:0] pc);
    return int'(pc[4:0] ^ pc[9:5] ^ pc[14:10] ^ {4'b0, pc[15]});
  endfunction

  function automatic int saturate(int value);
    if (value > 31) return 31;
    if (value < -32) return -32;
    return value;
  endfunction

  function automatic bit lookup_kind(hs_feat_kind_e kind);
    return kind == FEAT_INSERT || kind == FEAT_BURST || kind == FEAT_LASTMISS;
  endfunction

  function automatic logic kind_bit(hs_feat_kind_e kind, hs_lookup_bits_t bits);
    case (kind)
      FEAT_INSERT:   return bits.insert;
      FEAT_BURST:    return bits.burst;
      FEAT_LASTMISS: return bits.lastmiss;
      default:       return 1'b0;
    endcase
  endfunction

  // Index of one hashed feature, with b at bit 0 for the bit features
  function automatic logic [7:0] feature_index(hs_feat_desc_t desc, logic [15:0] pc,
                                               logic [5:0] offset, logic b);
    logic [15:0] value;
    logic [ 7:0] small_value;
    case (desc.kind)
      FEAT_PC: begin
        value = hist_pc[desc.hist] >> desc.shift;
        if (desc.xor_pc) value ^= pc;
        return fold8(value);
      end
      FEAT_TAG: begin
        value = hist_tag[desc.hist] >> desc.shift;
        if (desc.xor_pc) value ^= pc;
        return fold8(value);
      end
      FEAT_OFFSET: begin
        small_value = {2'b00, offset};
        if (desc.xor_pc) small_value ^= fold8(pc);
        return small_value;
      end
      FEAT_BIAS: return desc.xor_pc ? {fold8(pc) [7:1], 1'b0} : 8'd0;
      default:   return desc.xor_pc ? {fold8(pc) [7:1], b} : {7'd0, b};
    endcase
  endfunction

  function automatic int counter(int unsigned policy, int unsigned term, logic [7:0] index,
                                 int unsigned pc_row);
    if (term < NUM_HASHED) return hashed[policy][term][index];
    return per_pc[policy][term-NUM_HASHED][pc_row][index[5:0]];
  endfunction

  function automatic void model_reset();
    foreach (hashed[p, f, i]) hashed[p][f][i] = 0;
    foreach (per_pc[p, j, r, i]) per_pc[p][j][r][i] = 0;
    foreach (hist_pc[w]) begin
      hist_pc[w]  = '0;
      hist_tag[w] = '0;
    end
    foreach (sampler[p, s, e]) begin
      sampler[p][s][e].valid = 1'b0;
      sampler[p][s][e].tag   = 0;
      sampler[p][s][e].pos   = e;
    end
    pending.delete();
    predictions = 0;
    commits = 0;
  endfunction

  function automatic void apply(update_t update);
    if (update.per_pc) begin
      per_pc[update.policy][update.feature][update.row][update.index] =
          saturate(per_pc[update.policy][update.feature][update.row][update.index] + update.step);
    end else begin
      hashed[update.policy][update.feature][update.index] =
          saturate(hashed[update.policy][update.feature][update.index] + update.step);
    end
    updates_applied++;
  endfunction

  // Updates of commit n become visible to prediction n + K
  function automatic void apply_visible(longint unsigned prediction);
    while (pending.size() > 0 && pending[0].commit + TRAIN_DELAY_K <= prediction) begin
      apply(pending.pop_front());
    end
  endfunction

  function automatic void apply_all();
    while (pending.size() > 0) apply(pending.pop_front());
  endfunction

  // Prediction: expected indices and partial sums, then the history push
  function automatic void model_predict(ref op_t op);
    logic [15:0] pc;
    int unsigned pc_row;

    apply_visible(predictions);
    pc = op.req.pc;
    pc_row = fold5(pc);
    hist_pc[0] = pc;
    hist_tag[0] = op.req.line[SET_W+15:SET_W];
    for (int unsigned w = HIST_DEPTH; w < 16; w++) begin
      hist_pc[w]  = '0;
      hist_tag[w] = '0;
    end

    for (int unsigned p = 0; p < NUM_POLICIES; p++) begin
      int base;
      int insert_sum[2];
      int burst_sum[2];
      int lastmiss_sum[2];

      base = 0;
      insert_sum = '{0, 0};
      burst_sum = '{0, 0};
      lastmiss_sum = '{0, 0};
      for (int unsigned f = 0; f < NUM_HASHED; f++) begin
        for (int b = 0; b < 2; b++) begin
          op.idx[p][b][f] = feature_index(cfg.policy[p].feat[f], pc, op.req.offset, b[0]);
        end
      end
      for (int unsigned t = 0; t < NUM_TERMS; t++) begin
        int unsigned   f;
        hs_feat_kind_e kind;

        f = (t < NUM_HASHED) ? t : t - NUM_HASHED;
        kind = cfg.policy[p].feat[f].kind;
        if (t >= NUM_HASHED && !cfg.policy[p].pc_tables_en) continue;
        for (int b = 0; b < 2; b++) begin
          int value;
          value = counter(p, t, op.idx[p][b][f], pc_row);
          if (value == 31 || value == -32) saturated_reads++;
          case (kind)
            FEAT_INSERT:   insert_sum[b] += value;
            FEAT_BURST:    burst_sum[b] += value;
            FEAT_LASTMISS: lastmiss_sum[b] += value;
            default:       if (b == 0) base += value;
          endcase
        end
      end
      op.partial[p].base = hs_yout_t'(base);
      for (int b = 0; b < 2; b++) begin
        op.partial[p].insert[b] = hs_yout_t'(insert_sum[b]);
        op.partial[p].burst[b] = hs_yout_t'(burst_sum[b]);
        op.partial[p].lastmiss[b] = hs_yout_t'(lastmiss_sum[b]);
      end
      op.yout[p] = hs_yout_t'(base + insert_sum[op.bits.insert] + burst_sum[op.bits.burst] +
                              lastmiss_sum[op.bits.lastmiss]);
      op.hit_yout[p] = hs_yout_t'(base + insert_sum[0] + burst_sum[op.bits.burst] +
                                  lastmiss_sum[op.bits.lastmiss]);
      op.miss_yout[p] = hs_yout_t'(base + insert_sum[1] + burst_sum[0] + lastmiss_sum[0]);
    end

    for (int w = 15; w >= 2; w--) begin
      hist_pc[w]  = hist_pc[w-1];
      hist_tag[w] = hist_tag[w-1];
    end
    hist_pc[1]  = pc;
    hist_tag[1] = op.req.line[SET_W+15:SET_W];
    predictions++;
  endfunction

  function automatic void push_updates(int unsigned p, sampler_entry_t entry, bit hit,
                                       int unsigned position);
    hs_policy_cfg_t pcfg;
    int             magnitude;
    bit             near;

    pcfg = cfg.policy[p];
    magnitude = (entry.yout < 0) ? -entry.yout : entry.yout;
    near = magnitude <= int'(pcfg.theta);
    for (int unsigned f = 0; f < NUM_HASHED; f++) begin
      bit decrement;
      bit enable;
      update_t update;

      decrement = hit && (position < int'(pcfg.feat[f].assoc));
      enable = near || (decrement && entry.yout > int'(pcfg.t_revive)) ||
          (!decrement && entry.yout < int'(pcfg.t_revive));
      update.commit = commits;
      update.policy = p;
      update.feature = f;
      update.step = decrement ? -1 : 1;
      update.row = entry.pc_row;
      if (enable) begin
        update.per_pc = 1'b0;
        update.index  = entry.idx[f];
        pending.push_back(update);
      end
      if (f < NUM_PCFEAT && pcfg.pc_tables_en) begin
        update.per_pc = 1'b1;
        update.index  = entry.idx[f][5:0];
        pending.push_back(update);
      end
    end
  endfunction

  // Commit: every policy that samples the set runs its sampler
  function automatic void model_commit(op_t op);
    hs_set_t     set;
    int unsigned tag;

    set = op.req.line[SET_W-1:0];
    tag = int'(op.req.line[SET_W+SAMPLER_TAG_W-1:SET_W]);
    for (int unsigned p = 0; p < NUM_POLICIES; p++) begin
      int unsigned    ways;
      int unsigned    sset;
      int             hit_entry;
      int             lru_entry;
      sampler_entry_t fresh;

      if ((set % STRIDE) != (cfg.policy[p].sample_offset % STRIDE)) continue;
      ways = sampler_ways(p);
      sset = set / STRIDE;
      fresh.valid = 1'b1;
      fresh.tag = tag;
      fresh.pos = 0;
      fresh.yout = op.yout[p];
      fresh.pc_row = fold5(op.req.pc);
      for (int unsigned f = 0; f < NUM_HASHED; f++) begin
        hs_feat_kind_e kind;
        kind = cfg.policy[p].feat[f].kind;
        fresh.idx[f] = op.idx[p][lookup_kind(kind)?kind_bit(kind, op.bits) : 0][f];
      end

      hit_entry = -1;
      lru_entry = -1;
      for (int unsigned e = 0; e < ways; e++) begin
        if (sampler[p][sset][e].valid && sampler[p][sset][e].tag == tag) hit_entry = e;
        if (sampler[p][sset][e].pos == ways - 1) lru_entry = e;
      end

      if (hit_entry >= 0) begin
        int unsigned position;
        position = sampler[p][sset][hit_entry].pos;
        push_updates(p, sampler[p][sset][hit_entry], 1'b1, position);
        for (int unsigned e = 0; e < ways; e++) begin
          if (sampler[p][sset][e].pos < position) sampler[p][sset][e].pos++;
        end
        sampler[p][sset][hit_entry] = fresh;
      end else if (op.yout[p] > cfg.policy[p].f_insert) begin
        if (sampler[p][sset][lru_entry].valid) begin
          push_updates(p, sampler[p][sset][lru_entry], 1'b0, ways - 1);
        end
        for (int unsigned e = 0; e < ways; e++) begin
          sampler[p][sset][e].pos++;
        end
        sampler[p][sset][lru_entry] = fresh;
      end
    end
    commits++;
  endfunction

  // Random configuration. Thresholds are chosen so that most sampler events
  // train, which drives the counters into saturation.
  task automatic random_config(int unsigned style);
    hs_cfg_t next;

    next = cfg;
    for (int unsigned p = 0; p < NUM_POLICIES; p++) begin
      for (int unsigned f = 0; f < NUM_HASHED; f++) begin
        next.policy[p].feat[f].kind   = hs_feat_kind_e'($urandom_range(6));
        next.policy[p].feat[f].assoc  = FEAT_ASSOC_W'($urandom_range(sampler_ways(p) + 2));
        next.policy[p].feat[f].shift  = 4'($urandom_range(15));
        next.policy[p].feat[f].hist   = 4'($urandom_range(15));
        next.policy[p].feat[f].xor_pc = 1'($urandom_range(1));
        // All lookup-dependent features in one style
        if (style == 1) begin
          next.policy[p].feat[f].kind = hs_feat_kind_e'(FEAT_INSERT + $urandom_range(2));
        end
      end
      next.policy[p].pc_tables_en = ($urandom_range(3) != 0);
      next.policy[p].theta = hs_yout_t'((style == 2) ? $urandom_range(40) : 600);
      next.policy[p].t_revive = hs_yout_t'(int'($urandom_range(40)) - 20);
      next.policy[p].f_insert = hs_yout_t'(int'($urandom_range(60)) - 200);
      next.policy[p].t_bypass = '0;
      next.policy[p].pi_hit = '0;
      next.policy[p].tau_hit = '0;
      next.policy[p].pi_ins = '0;
      next.policy[p].tau_ins = '0;
      next.policy[p].sample_offset = hs_set_t'($urandom());
    end
    next.force_lru = 1'b0;
    next.part_mask = '1;
    next.leader_reset = '0;
    next.leader_min = '0;

    // One assignment, so the design sees one change
    cfg = next;
  endtask

  function automatic hs_pred_req_t random_request();
    hs_pred_req_t req;
    hs_set_t      set;
    hs_tag_t      tag;
    int unsigned  p;

    p   = $urandom_range(NUM_POLICIES - 1);
    set = hs_set_t'($urandom());
    if ($urandom_range(9) < 8) begin
      set = hs_set_t'((set / STRIDE) * STRIDE + (cfg.policy[p].sample_offset % STRIDE));
    end
    tag = hs_tag_t'($urandom_range(tag_pool_size - 1));
    if ($urandom_range(15) == 0) tag = hs_tag_t'({$urandom(), $urandom()});
    req.line = {tag, set};
    req.pc = pc_pool[$urandom_range(7)];
    req.offset = hs_offset_t'($urandom());
    return req;
  endfunction

  function automatic hs_lookup_bits_t random_bits();
    hs_lookup_bits_t bits;
    bits.insert = 1'($urandom_range(1));
    bits.burst = bits.insert ? 1'b0 : 1'($urandom_range(1));
    bits.lastmiss = bits.insert ? 1'b0 : 1'($urandom_range(1));
    return bits;
  endfunction

  task automatic check_decide(op_t op);
    finish_bits = op.bits;
    #1;
    for (int unsigned p = 0; p < NUM_POLICIES; p++) begin
      checks++;
      if (partial[p] !== op.partial[p]) begin
        errors++;
        $error("policy %0d partial sums %p, expected %p (issued in cycle %0d)", p, partial[p],
               op.partial[p], op.cycle);
      end
      if (finish_yout[p] !== op.yout[p]) begin
        errors++;
        $error("policy %0d y_out %0d, expected %0d", p, finish_yout[p], op.yout[p]);
      end
      if (finish_hit_yout[p] !== op.hit_yout[p]) begin
        errors++;
        $error("policy %0d hit y_out %0d, expected %0d", p, finish_hit_yout[p], op.hit_yout[p]);
      end
      if (finish_miss_yout[p] !== op.miss_yout[p]) begin
        errors++;
        $error("policy %0d miss y_out %0d, expected %0d", p, finish_miss_yout[p], op.miss_yout[p]);
      end
    end
  endtask

  task automatic drive_commit(op_t op);
    train_valid = 1'b1;
    train.set   = op.req.line[SET_W-1:0];
    train.line  = op.req.line;
    train.bits  = op.bits;
    for (int unsigned p = 0; p < NUM_POLICIES; p++) train.yout[p] = op.yout[p];
    model_commit(op);
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    pred_valid = 1'b0;
    train_valid = 1'b0;
    drain = 1'b0;
    in_flight.delete();
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // One cycle, seen at the falling edge: decide, commit, drain, issue
  bit draining;

  task automatic step(bit drain_wanted, bit allow_issue, int unsigned next_style);
    bit issue;

    @(negedge clk);
    cycle++;
    pred_valid  = 1'b0;
    train_valid = 1'b0;

    foreach (in_flight[i]) begin
      if (in_flight[i].cycle + DECIDE == cycle) check_decide(in_flight[i]);
    end
    if (in_flight.size() > 0 && in_flight[0].cycle + COMMIT == cycle) begin
      drive_commit(in_flight.pop_front());
    end

    // A drain stops issue, waits for the engine and may bring a new
    // configuration, which goes live as the drain ends
    if (!draining && drain_wanted) begin
      draining = 1'b1;
      drain = 1'b1;
    end else if (draining && idle && in_flight.size() == 0) begin
      apply_all();
      if (next_style != 0) random_config(next_style - 1);
      drain = 1'b0;
      draining = 1'b0;
      drains++;
    end
    #1;

    issue = allow_issue && !draining && ($urandom_range(99) < issue_percent);
    if (issue || (!draining && $urandom_range(3) == 0)) begin
      pred_valid = 1'b1;
      pred_req   = random_request();
    end
    if (pred_valid && pred_ready) begin
      op_t op;
      op.cycle = cycle;
      op.req   = pred_req;
      op.bits  = random_bits();
      model_predict(op);
      in_flight.push_back(op);
      busy_cycles++;
    end
  endtask

  task automatic run(int unsigned cycles, int unsigned drain_permille, int unsigned reset_at);
    for (int unsigned c = 0; c < cycles; c++) begin
      if (reset_at != 0 && c == reset_at) begin
        @(negedge clk);
        cycle++;
        apply_reset();
        draining = 1'b0;
        continue;
      end
      step($urandom_range(999) < drain_permille, 1'b1, $urandom_range(1) * (1 + $urandom_range(2)));
    end
  endtask

  // Drain to idle, then switch to a configuration of the given style
  task automatic settle(int unsigned style);
    int unsigned waited;

    waited = 0;
    step(1'b1, 1'b0, style + 1);
    while (draining && waited < 3000) begin
      step(1'b0, 1'b0, style + 1);
      waited++;
    end
    if (draining) begin
      errors++;
      $error("engine not idle %0d cycles into a drain", waited);
    end
  endtask

  initial begin
    errors = 0;
    draining = 1'b0;
    checks = 0;
    cycle = 0;
    drains = 0;
    updates_applied = 0;
    saturated_reads = 0;
    busy_cycles = 0;
    finish_bits = '0;
    pred_req = '0;
    train = '0;
    foreach (pc_pool[i]) pc_pool[i] = 16'($urandom());
    tag_pool_size = 24;
    issue_percent = 100;
    random_config(0);
    apply_reset();

    // No prediction is taken during the table clear
    repeat (2) @(negedge clk);
    if (pred_ready) begin
      errors++;
      $error("pred_ready_o high during the table clear");
    end
    wait (pred_ready);

    // Back-to-back predictions on a few counters until they saturate
    run(6000, 0, 0);
    $display("saturation phase: %0d checks, %0d updates, %0d saturated reads", checks,
             updates_applied, saturated_reads);

    // Random gaps, drains and new configurations, all lookup-dependent features
    issue_percent = 60;
    settle(1);
    run(6000, 20, 0);

    // Narrow theta, larger tag pool, reset under traffic
    tag_pool_size = 60;
    settle(2);
    run(8000, 10, 3000);
    issue_percent = 90;
    settle(0);
    run(8000, 10, 0);
    settle(0);
    if (!idle) begin
      errors++;
      $error("engine not idle after the final drain");
    end

    $display("%0d checks, %0d updates applied, %0d saturated counter reads, %0d drains", checks,
             updates_applied, saturated_reads, drains);
    $display("predictions in %0d of %0d cycles", busy_cycles, cycle);
    if (errors == 0 && checks > 1000 && saturated_reads > 0 && drains > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
