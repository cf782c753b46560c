// Transaction-level reference model of the slice's replacement decisions
//
// The model is fed the commit record in commit order and keeps its own tags,
// dirty bits, recency positions, reuse and lastmiss bits, ownership map,
// pair scores, history, predictor tables and samplers. From each record it
// takes only the order, the request and merge fields, the pending-way mask
// and the configuration epoch, computes the outcome, victim, set policy, every
// policy's y_out and the new position itself, and reports every field that
// differs.
package hs_model_pkg;
  import hs_pkg::*;
  import hs_tb_regs_pkg::*;

  localparam int unsigned CTR_MAX = (1 << (CTR_W - 1)) - 1;
  localparam int CTR_MIN = -(1 << (CTR_W - 1));

  // Counter update waiting for its visibility point
  typedef struct packed {
    int unsigned commit;
    int unsigned policy;
    bit          per_pc;
    int unsigned row;
    int unsigned feature;
    int unsigned index;
    int          delta;
  } hs_update_t;

  // Configuration that a drain copies in, with the epoch it starts
  typedef struct {
    hs_epoch_t epoch;
    hs_cfg_t   cfg;
    bit        reseed;
    bit        restart;
    bit        min_written;
  } hs_cfg_step_t;

  // Outcome of one commit as the model sees it
  typedef struct packed {
    hs_outcome_e outcome;
    int          way;
    bit          victim_valid;
    bit          victim_dirty;
    hs_line_t    victim_line;
    int unsigned new_pos;
  } hs_result_t;

  // The line a maintenance commit acts on, as the model holds it before the
  // commit
  typedef struct packed {
    int       way;     // -1 when the line is absent
    bit       valid;
    bit       dirty;
    hs_line_t line;
    bit       tag_ue;
  } hs_maint_view_t;

  class hs_model;

    // Cache state
    bit valid[NUM_SETS][NUM_WAYS];
    bit dirty[NUM_SETS][NUM_WAYS];
    hs_line_t line_of[NUM_SETS][NUM_WAYS];
    int unsigned pos[NUM_SETS][NUM_WAYS];
    bit reuse[NUM_SETS][NUM_WAYS][NUM_POLICIES];
    bit lastmiss[NUM_SETS][NUM_WAYS];

    // Ways whose stored tag has an uncorrectable error
    bit tag_ue[NUM_SETS][NUM_WAYS];

    // Ways of a state row whose parity a test has broken, and the repairs
    // that the next commit to each set made
    bit [NUM_WAYS-1:0] state_parity_bad[NUM_SETS];
    int unsigned state_repairs;
    int unsigned state_repair_set;
    int unsigned state_repair_way;

    // Ownership map
    bit leader[NUM_SETS];
    int unsigned owner[NUM_SETS];
    int unsigned live_leaders[NUM_POLICIES];
    int unsigned dominant;

    // Stealing: every commit is numbered, bank 0 first. Scores are kept for
    // pairs p < q.
    longint unsigned commit_number;
    longint score[NUM_POLICIES][NUM_POLICIES];
    bit steal_pending;
    int unsigned steal_loser;
    int unsigned steal_winner;
    longint unsigned steal_scheduled_at;
    bit dominant_waiting;
    int unsigned walk_base;
    int unsigned dominant_next;
    longint unsigned dominant_from;

    // Stealing statistics
    int unsigned steals;
    int unsigned steals_dropped;
    int unsigned steals_scheduled;
    int unsigned steals_by_write;
    int unsigned steals_by_maint;
    int unsigned steals_by_bypass;
    int unsigned steals_by_served;
    int unsigned dominant_changes;
    int unsigned reseeds;
    int unsigned last_steal_set;
    int unsigned walk_placed[NUM_POLICIES];

    // Predictor
    int hashed[NUM_POLICIES][NUM_HASHED][HASHED_ENTRIES];
    int pc_table[NUM_POLICIES][PC_TABLES][NUM_PCFEAT][PCFEAT_ENTRIES];
    bit [15:0] hist_pc[HIST_DEPTH];
    bit [15:0] hist_tag[HIST_DEPTH];
    hs_update_t pending_updates[$];
    int unsigned predicted_commits;

    // Samplers
    bit smp_valid[NUM_POLICIES][SAMPLER_SETS][SAMPLER_MAX_WAYS];
    bit [SAMPLER_TAG_W-1:0] smp_tag[NUM_POLICIES][SAMPLER_SETS][SAMPLER_MAX_WAYS];
    int unsigned smp_pos[NUM_POLICIES][SAMPLER_SETS][SAMPLER_MAX_WAYS];
    int unsigned smp_row[NUM_POLICIES][SAMPLER_SETS][SAMPLER_MAX_WAYS];
    int smp_y[NUM_POLICIES][SAMPLER_SETS][SAMPLER_MAX_WAYS];
    bit [HASHED_IDX_W-1:0] smp_idx[NUM_POLICIES][SAMPLER_SETS][SAMPLER_MAX_WAYS][NUM_HASHED];

    // Configuration: live, and the shadow the register writes go to. Every
    // shadowed write starts one drain, so each is queued with the epoch its
    // copy will start.
    hs_cfg_t cfg;
    hs_cfg_t shadow;
    hs_epoch_t epoch;
    hs_epoch_t queued_epoch;
    hs_cfg_step_t cfg_steps[$];

    // Event counters, indexed as the register map's counter numbers
    longint unsigned counters[CNT_COUNT];

    // Statistics and errors
    int unsigned maint_commits;
    int unsigned maint_writebacks;
    int unsigned commits;
    int unsigned mismatches;
    int unsigned max_reports = 20;
    bit verbose;

    function new();
      reset();
    endfunction

    function void reset();
      cfg          = cfg_reset();
      shadow       = cfg;
      epoch        = '0;
      queued_epoch = '0;
      cfg_steps.delete();
      for (int s = 0; s < NUM_SETS; s++) begin
        for (int w = 0; w < NUM_WAYS; w++) begin
          valid[s][w]    = 0;
          dirty[s][w]    = 0;
          line_of[s][w]  = '0;
          pos[s][w]      = w;
          lastmiss[s][w] = 0;
          tag_ue[s][w]   = 0;
          for (int p = 0; p < NUM_POLICIES; p++) reuse[s][w][p] = 0;
        end
        state_parity_bad[s] = '0;
      end
      state_repairs = 0;
      state_repair_set = 0;
      state_repair_way = 0;
      for (int p = 0; p < NUM_POLICIES; p++) begin
        for (int f = 0; f < NUM_HASHED; f++)
        for (int i = 0; i < HASHED_ENTRIES; i++) hashed[p][f][i] = 0;
        for (int r = 0; r < PC_TABLES; r++)
        for (int f = 0; f < NUM_PCFEAT; f++)
        for (int i = 0; i < PCFEAT_ENTRIES; i++) pc_table[p][r][f][i] = 0;
        for (int s = 0; s < SAMPLER_SETS; s++)
        for (int e = 0; e < SAMPLER_MAX_WAYS; e++) begin
          smp_valid[p][s][e] = 0;
          smp_tag[p][s][e]   = '0;
          smp_pos[p][s][e]   = e;
          smp_row[p][s][e]   = 0;
          smp_y[p][s][e]     = 0;
          for (int f = 0; f < NUM_HASHED; f++) smp_idx[p][s][e][f] = '0;
        end
      end
      for (int h = 0; h < HIST_DEPTH; h++) begin
        hist_pc[h]  = '0;
        hist_tag[h] = '0;
      end
      pending_updates.delete();
      predicted_commits = 0;
      for (int c = 0; c < CNT_COUNT; c++) counters[c] = 0;
      commits = 0;
      maint_commits = 0;
      maint_writebacks = 0;
      commit_number = 0;
      steals = 0;
      steals_dropped = 0;
      steals_scheduled = 0;
      steals_by_write = 0;
      steals_by_maint = 0;
      steals_by_bypass = 0;
      steals_by_served = 0;
      dominant_changes = 0;
      reseeds = 0;
      dominant = 0;
      walk_base = 0;
      dominant_waiting = 0;
      place_leaders();
    endfunction

    // Register write as seen at the APB port
    function void reg_write(bit [11:0] addr, bit [31:0] data);
      cfg_write(shadow, addr, data);
      if (addr == REG_CNT_CLEAR && (data & CNT_CLEAR_ALL) != 0)
        for (int c = 0; c < CNT_COUNT; c++) counters[c] = 0;
      if (is_shadowed(addr)) begin
        hs_cfg_step_t step;
        queued_epoch++;
        step.epoch       = queued_epoch;
        step.cfg         = shadow;
        step.reseed      = addr == REG_CTRL && data[CTRL_RESEED];
        step.restart     = 0;
        step.min_written = addr == REG_LEADERS_MIN;
        cfg_steps.push_back(step);
      end
    endfunction

    // The last re-seed written was copied while the previous walk ran
    function void mark_restart();
      cfg_steps[$].restart = 1;
    endfunction

    // Writes that the testbench saw land in one copy become one step
    function void merge_steps(hs_epoch_t copy_epoch);
      hs_cfg_step_t merged;
      bit found = 0;
      hs_cfg_step_t kept[$];
      foreach (cfg_steps[i]) begin
        if (cfg_steps[i].epoch < copy_epoch) kept.push_back(cfg_steps[i]);
        else if (!found) begin
          merged = cfg_steps[i];
          merged.epoch = copy_epoch;
          found = 1;
        end else begin
          merged.cfg = cfg_steps[i].cfg;
          merged.reseed |= cfg_steps[i].reseed;
          merged.min_written |= cfg_steps[i].min_written;
        end
      end
      if (found) kept.push_back(merged);
      cfg_steps = kept;
      queued_epoch = copy_epoch;
    endfunction

    // Drain copy: pending training first, then the new configuration, then a
    // re-seed walk or the clear that a minimum write asks for
    function void apply_step(hs_cfg_step_t step);
      apply_all();
      cfg   = step.cfg;
      epoch = step.epoch;
      if (step.min_written || step.reseed) clear_scores();
      if (step.reseed) begin
        if (dominant_waiting) dominant = dominant_next;
        dominant_waiting = 0;
        // A walk started again never finished, so the tie rule starts from
        // the dominant policy it started from
        if (step.restart) dominant = walk_base;
        walk_base = dominant;
        place_leaders();
        reseeds++;
      end
    endfunction

    function void clear_scores();
      steal_pending = 0;
      for (int p = 0; p < NUM_POLICIES; p++) for (int q = 0; q < NUM_POLICIES; q++) score[p][q] = 0;
    endfunction

    // Leader placement walk
    function automatic int unsigned bitrev(int unsigned k);
      int unsigned r = 0;
      for (int b = 0; b < SET_W; b++) r[SET_W-1-b] = k[b];
      return r;
    endfunction

    // Most leader sets wins; a tie with the current dominant policy keeps it,
    // and other ties go to the lowest number
    function int unsigned pick_dominant(int unsigned current);
      int unsigned most = 0;
      for (int p = 0; p < NUM_POLICIES; p++) if (live_leaders[p] > most) most = live_leaders[p];
      if (live_leaders[current] == most) return current;
      for (int p = 0; p < NUM_POLICIES; p++) if (live_leaders[p] == most) return p;
      return current;
    endfunction

    function void place_leaders();
      int unsigned k = 0;
      clear_scores();
      for (int s = 0; s < NUM_SETS; s++) begin
        leader[s] = 0;
        owner[s]  = 0;
      end
      for (int p = 0; p < NUM_POLICIES; p++) begin
        int unsigned want = cfg.leader_reset[p];
        if (want < cfg.leader_min) want = cfg.leader_min;
        live_leaders[p] = 0;
        for (int i = 0; i < want && k < NUM_SETS; i++) begin
          leader[bitrev(k)] = 1;
          owner[bitrev(k)]  = p;
          live_leaders[p]++;
          k++;
        end
        walk_placed[p] = live_leaders[p];
      end
      dominant = pick_dominant(dominant);
    endfunction

    function automatic longint saturate_score(longint value, longint delta);
      longint sum = value + delta;
      if (delta > 0 && sum < value) return 64'sh7fff_ffff_ffff_ffff;
      if (delta < 0 && sum > value) return 64'sh8000_0000_0000_0000;
      return sum;
    endfunction

    // Stealing at commit m, after the operation itself: a pending steal
    // executes first, then a demand miss in a leader set scores with the
    // counts that result and may schedule the next steal.
    function void steal_step(hs_commit_t rec, int unsigned set, int unsigned p,
                             hs_outcome_e outcome);
      longint unsigned m = commit_number;
      bit crossed[NUM_POLICIES][NUM_POLICIES];
      bit first_found = 0;
      int unsigned loser = 0;
      int unsigned winner = 0;

      if (steal_pending && m >= steal_scheduled_at + TRAIN_DELAY_K && rec.op != OP_FILL_INVAL &&
          leader[set] && owner[set] == steal_loser) begin
        steal_pending = 0;
        if (live_leaders[steal_loser] > cfg.leader_min) begin
          int unsigned next;
          owner[set] = steal_winner;
          live_leaders[steal_loser]--;
          live_leaders[steal_winner]++;
          steals++;
          if (rec.op == OP_WRITE) steals_by_write++;
          if (rec.op == OP_MAINT) steals_by_maint++;
          if (outcome == OUT_BYPASS) steals_by_bypass++;
          if (rec.from_fill) steals_by_served++;
          last_steal_set = set;
          if (verbose)
            $display(
                "model: commit %0d steals set %0d from policy %0d for %0d",
                m,
                set,
                steal_loser,
                steal_winner
            );
          next = pick_dominant(dominant);
          if (next != dominant) begin
            dominant_waiting = 1;
            dominant_next    = next;
            dominant_from    = m + TRAIN_DELAY_K;
          end
        end else steals_dropped++;
      end

      if (!(rec.op == OP_READ || rec.op == OP_ATOMIC) || outcome == OUT_HIT || !leader[set]) return;

      for (int q = 0; q < NUM_POLICIES; q++) begin
        if (q == p) continue;
        if (p < q) score[p][q] = saturate_score(score[p][q], longint'(live_leaders[q]));
        else score[q][p] = saturate_score(score[q][p], -longint'(live_leaders[q]));
      end
      if (cfg.steal_threshold == 0) return;

      for (int a = 0; a < NUM_POLICIES; a++)
      for (int b = a + 1; b < NUM_POLICIES; b++) begin
        crossed[a][b] = 0;
        if (a != p && b != p) continue;
        if (score[a][b] >= longint'(cfg.steal_threshold)) begin
          crossed[a][b] = 1;
          if (!first_found) begin
            loser  = a;
            winner = b;
          end
          first_found = 1;
        end else if (score[a][b] <= -longint'(cfg.steal_threshold)) begin
          crossed[a][b] = 1;
          if (!first_found) begin
            loser  = b;
            winner = a;
          end
          first_found = 1;
        end
      end
      for (int a = 0; a < NUM_POLICIES; a++)
      for (int b = a + 1; b < NUM_POLICIES; b++) if (crossed[a][b]) score[a][b] = 0;
      if (first_found && !steal_pending && live_leaders[loser] > cfg.leader_min) begin
        steal_pending      = 1;
        steal_loser        = loser;
        steal_winner       = winner;
        steal_scheduled_at = m;
        steals_scheduled++;
        if (verbose)
          $display("model: commit %0d schedules a steal from policy %0d for %0d", m, loser, winner);
      end
    endfunction

    // Leader sets of one policy in the live map
    function void leaders_of(int unsigned p, ref int unsigned sets[$]);
      sets.delete();
      for (int s = 0; s < NUM_SETS; s++) if (leader[s] && owner[s] == p) sets.push_back(s);
    endfunction

    // A test damaged the stored tag of a way beyond correction. The way never
    // matches and is never a victim until reset.
    function void inject_tag_ue(int unsigned set, int unsigned way);
      tag_ue[set][way] = 1;
    endfunction

    // A test flipped one stored bit of a state row. Bits are numbered as in
    // hs_repl_way_t (lastmiss, then the reuse bits, then the position), and
    // the next number is the way's parity bit.
    function void inject_state_flip(int unsigned set, int unsigned way, int unsigned bit_index);
      localparam int unsigned REUSE_AT = 1;
      localparam int unsigned POS_AT = REUSE_AT + NUM_POLICIES;
      localparam int unsigned PARITY_AT = POS_AT + POS_W;
      state_parity_bad[set][way] = !state_parity_bad[set][way];
      if (bit_index == 0) lastmiss[set][way] = !lastmiss[set][way];
      else if (bit_index < POS_AT)
        reuse[set][way][bit_index-REUSE_AT] = !reuse[set][way][bit_index-REUSE_AT];
      else if (bit_index < PARITY_AT) pos[set][way] = pos[set][way] ^ (1 << (bit_index - POS_AT));
    endfunction

    // The state row as the check stage sees it: a row that fails parity in
    // any way, or whose positions are not a permutation, is reset to the
    // identity with reuse and lastmiss clear, and written back by the commit
    function void check_state_row(int unsigned set);
      bit [NUM_WAYS-1:0] seen = '0;
      bit in_range = 1;
      for (int w = 0; w < NUM_WAYS; w++) begin
        if (pos[set][w] >= NUM_WAYS) in_range = 0;
        else seen[pos[set][w]] = 1;
      end
      if (state_parity_bad[set] == '0 && in_range && seen == '1) return;
      state_repairs++;
      state_repair_set = set;
      state_repair_way = 0;
      for (int w = NUM_WAYS - 1; w >= 0; w--) if (state_parity_bad[set][w]) state_repair_way = w;
      for (int w = 0; w < NUM_WAYS; w++) begin
        pos[set][w] = w;
        lastmiss[set][w] = 0;
        for (int p = 0; p < NUM_POLICIES; p++) reuse[set][w][p] = 0;
      end
      state_parity_bad[set] = '0;
    endfunction

    function bit set_has_tag_ue(int unsigned set);
      for (int w = 0; w < NUM_WAYS; w++) if (tag_ue[set][w]) return 1;
      return 0;
    endfunction

    // Way that holds a line, or -1
    function int find_way(hs_line_t line);
      int unsigned set = line[SET_W-1:0];
      for (int w = 0; w < NUM_WAYS; w++)
      if (valid[set][w] && !tag_ue[set][w] && line_of[set][w] == line) return w;
      return -1;
    endfunction

    function bit is_dirty(hs_line_t line);
      int w = find_way(line);
      return w >= 0 && dirty[line[SET_W-1:0]][w];
    endfunction

    function int unsigned set_policy(int unsigned set);
      return leader[set] ? owner[set] : dominant;
    endfunction

    // Hashing
    function automatic bit [7:0] fold8(bit [15:0] value);
      return value[7:0] ^ value[15:8];
    endfunction

    function automatic int unsigned fold5(bit [15:0] pc);
      bit [4:0] row = pc[4:0] ^ pc[9:5] ^ pc[14:10] ^ {4'b0, pc[15]};
      return row;
    endfunction

    function automatic bit [7:0] feature_index(hs_feat_desc_t desc, bit [15:0] pc,
                                               bit [OFFSET_W-1:0] offset, hs_lookup_bits_t bits);
      bit [15:0] value;
      bit [7:0] short_index;
      bit flag;
      case (desc.kind)
        FEAT_PC, FEAT_TAG: begin
          value = (desc.kind == FEAT_PC) ? hist_pc[desc.hist] : hist_tag[desc.hist];
          value = value >> desc.shift;
          if (desc.xor_pc) value ^= pc;
          return fold8(value);
        end
        FEAT_OFFSET: begin
          short_index = {2'b0, offset};
          if (desc.xor_pc) short_index ^= fold8(pc);
          return short_index;
        end
        default: begin
          case (desc.kind)
            FEAT_INSERT:   flag = bits.insert;
            FEAT_BURST:    flag = bits.burst;
            FEAT_LASTMISS: flag = bits.lastmiss;
            default:       flag = 1'b0;
          endcase
          return desc.xor_pc ? {fold8(pc) [7:1], flag} : {7'b0, flag};
        end
      endcase
    endfunction

    function automatic int saturate(int value);
      if (value > int'(CTR_MAX)) return CTR_MAX;
      if (value < CTR_MIN) return CTR_MIN;
      return value;
    endfunction

    function void apply_update(hs_update_t upd);
      if (upd.per_pc)
        pc_table[upd.policy][upd.row][upd.feature][upd.index] = saturate(
            pc_table[upd.policy][upd.row][upd.feature][upd.index] + upd.delta
        );
      else
        hashed[upd.policy][upd.feature][upd.index] = saturate(
            hashed[upd.policy][upd.feature][upd.index] + upd.delta
        );
    endfunction

    // Updates from commit n are visible from predicted commit n + K on
    function void apply_visible(int unsigned commit);
      while (pending_updates.size() > 0 &&
             pending_updates[0].commit + TRAIN_DELAY_K <= commit) begin
        apply_update(pending_updates[0]);
        void'(pending_updates.pop_front());
      end
    endfunction

    function void apply_all();
      while (pending_updates.size() > 0) begin
        apply_update(pending_updates[0]);
        void'(pending_updates.pop_front());
      end
    endfunction

    function void queue_update(int unsigned p, bit per_pc, int unsigned row, int unsigned f,
                               int unsigned index, int delta);
      hs_update_t upd;
      upd.commit  = predicted_commits;
      upd.policy  = p;
      upd.per_pc  = per_pc;
      upd.row     = row;
      upd.feature = f;
      upd.index   = index;
      upd.delta   = delta;
      pending_updates.push_back(upd);
    endfunction

    // Sampler training of policy p at a predicted commit
    function void train(int unsigned p, int unsigned set, hs_line_t line, bit [15:0] pc,
                        bit [HASHED_IDX_W-1:0] idx[NUM_HASHED], int y_new);
      hs_policy_cfg_t pcfg = cfg.policy[p];
      int unsigned sset = set / SAMPLER_STRIDE;
      int unsigned ways = sampler_ways(p);
      bit [SAMPLER_TAG_W-1:0] ptag = SAMPLER_TAG_W'(line >> SET_W);
      int hit_entry = -1;
      int entry;
      int theta = pcfg.theta;
      int revive = pcfg.t_revive;

      if ((set % SAMPLER_STRIDE) != (pcfg.sample_offset % SAMPLER_STRIDE)) return;

      for (int e = 0; e < ways; e++)
      if (smp_valid[p][sset][e] && smp_tag[p][sset][e] == ptag) hit_entry = e;

      if (hit_entry >= 0) begin
        int unsigned q = smp_pos[p][sset][hit_entry];
        int y_old = smp_y[p][sset][hit_entry];
        entry = hit_entry;
        for (int f = 0; f < NUM_HASHED; f++) begin
          bit dec = q < pcfg.feat[f].assoc;
          int delta = dec ? -1 : 1;
          int abs_y = (y_old < 0) ? -y_old : y_old;
          if (abs_y <= theta || (dec && y_old > revive) || (!dec && y_old < revive))
            queue_update(p, 0, 0, f, smp_idx[p][sset][entry][f], delta);
          if (pcfg.pc_tables_en && f < NUM_PCFEAT)
            queue_update(p, 1, smp_row[p][sset][entry], f,
                         smp_idx[p][sset][entry][f][PCFEAT_IDX_W-1:0], delta);
        end
      end else begin
        if (y_new <= int'(pcfg.f_insert)) return;
        entry = 0;
        for (int e = 0; e < ways; e++) if (smp_pos[p][sset][e] == ways - 1) entry = e;
        if (smp_valid[p][sset][entry]) begin
          int y_old = smp_y[p][sset][entry];
          int abs_y = (y_old < 0) ? -y_old : y_old;
          for (int f = 0; f < NUM_HASHED; f++) begin
            if (abs_y <= theta || y_old < revive)
              queue_update(p, 0, 0, f, smp_idx[p][sset][entry][f], 1);
            if (pcfg.pc_tables_en && f < NUM_PCFEAT)
              queue_update(p, 1, smp_row[p][sset][entry], f,
                           smp_idx[p][sset][entry][f][PCFEAT_IDX_W-1:0], 1);
          end
        end
        smp_valid[p][sset][entry] = 1;
        smp_tag[p][sset][entry]   = ptag;
      end

      // Move to MRU and take the new prediction
      for (int e = 0; e < ways; e++)
      if (smp_pos[p][sset][e] < smp_pos[p][sset][entry]) smp_pos[p][sset][e]++;
      smp_pos[p][sset][entry] = 0;
      smp_y[p][sset][entry]   = y_new;
      smp_row[p][sset][entry] = fold5(pc);
      for (int f = 0; f < NUM_HASHED; f++) smp_idx[p][sset][entry][f] = idx[f];
    endfunction

    // Recency move that keeps the permutation
    function void move_to(int unsigned set, int unsigned way, int unsigned target);
      int unsigned from = pos[set][way];
      for (int w = 0; w < NUM_WAYS; w++) begin
        if (w == way) continue;
        if (target < from && pos[set][w] >= target && pos[set][w] < from) pos[set][w]++;
        if (target > from && pos[set][w] > from && pos[set][w] <= target) pos[set][w]--;
      end
      pos[set][way] = target;
    endfunction

    function automatic int unsigned clamp_pos(bit [4:0] tau);
      return (tau > POS_MAX) ? POS_MAX : tau;
    endfunction

    function int victim_way(int unsigned set, hs_way_mask_t candidates, int unsigned p);
      int best = -1;
      if (!cfg.force_lru)
        for (int w = 0; w < NUM_WAYS; w++)
        if (candidates[w] && (!valid[set][w] || !reuse[set][w][p]))
          if (best < 0 || pos[set][w] > pos[set][best]) best = w;
      if (best < 0)
        for (int w = 0; w < NUM_WAYS; w++)
        if (candidates[w]) if (best < 0 || pos[set][w] > pos[set][best]) best = w;
      return best;
    endfunction

    function void count(int unsigned n);
      counters[n]++;
    endfunction

    function void report(hs_commit_t rec, string what);
      mismatches++;
      if (mismatches <= max_reports)
        $error(
            "model: commit %0d op %s line %h set %0d: %s",
            commits,
            rec.op.name(),
            rec.line,
            rec.set,
            what
        );
    endfunction

    // One commit record, in commit order
    function void commit(hs_commit_t rec);
      bit [OFFSET_W-1:0] offset = rec.offset;
      int unsigned set = rec.line[SET_W-1:0];
      int unsigned p;
      bit predicted = (rec.op == OP_READ || rec.op == OP_ATOMIC);
      int hit_way = -1;
      int y[NUM_POLICIES];
      bit [HASHED_IDX_W-1:0] idx[NUM_POLICIES][NUM_HASHED];
      hs_result_t res;
      hs_lookup_bits_t bits;
      hs_way_mask_t candidates;
      hs_resp_e resp = RESP_OKAY;
      bit served;

      // New configuration epoch. A drain that the model was not told about
      // copies the whole shadow.
      while (cfg_steps.size() > 0 && cfg_steps[0].epoch <= rec.epoch)
      apply_step(cfg_steps.pop_front());
      if (rec.epoch != epoch) begin
        apply_all();
        cfg   = shadow;
        epoch = rec.epoch;
      end

      // A dominant policy change waits K commits
      if (dominant_waiting && commit_number >= dominant_from) begin
        dominant = dominant_next;
        dominant_waiting = 0;
        dominant_changes++;
      end
      p = set_policy(set);

      commits++;
      if (rec.set != hs_set_t'(set)) report(rec, $sformatf("set field %0d", rec.set));
      check_state_row(set);

      // An MSHR's own invalidate after a fill error
      // The invalidate is tag checked. The way is found by the line, because
      // the record of a full-line write miss, which allocates no MSHR, may
      // carry the index of a live one.
      if (rec.op == OP_FILL_INVAL) begin
        int w = find_way(rec.line);
        commit_number++;
        count(CNT_FILL_INVAL);
        if (rec.resp != RESP_OKAY) report(rec, $sformatf("resp %s", rec.resp.name()));
        if (rec.merged || rec.from_fill) report(rec, "invalidate has merge fields set");
        if (w >= 0) begin
          valid[set][w] = 0;
          dirty[set][w] = 0;
        end
        return;
      end

      if (rec.op == OP_MAINT) begin
        maint_commit(rec, set, p);
        return;
      end

      // Merge fields
      if (rec.merged && !rec.replay) report(rec, "merged without replay");
      if (rec.from_fill && !rec.merged) report(rec, "from_fill without merged");
      served = rec.from_fill && rec.op == OP_READ && rec.resp == RESP_OKAY;
      if (rec.from_fill && !served) begin
        error_completion(rec);
        return;
      end

      hit_way = find_way(rec.line);
      if (served && hit_way >= 0) begin
        report(rec, $sformatf("served read of a line that way %0d holds", hit_way));
        hit_way = -1;
      end

      if (rec.policy != hs_policy_t'(p))
        report(rec, $sformatf("policy %0d, model %0d", rec.policy, p));
      if (rec.predicted != predicted) report(rec, $sformatf("predicted %0d", rec.predicted));

      res.outcome      = OUT_HIT;
      res.way          = hit_way;
      res.victim_valid = 0;
      res.victim_dirty = 0;
      res.victim_line  = '0;
      res.new_pos      = (hit_way >= 0) ? pos[set][hit_way] : 0;

      bits.insert      = hit_way < 0;
      bits.burst       = hit_way >= 0 && pos[set][hit_way] == 0;
      bits.lastmiss    = hit_way >= 0 && lastmiss[set][hit_way];

      // Prediction with the counters visible to this commit
      if (predicted) begin
        hs_tag_t tag = rec.line >> SET_W;
        apply_visible(predicted_commits);
        hist_pc[0]  = rec.pc;
        hist_tag[0] = tag[15:0];
        for (int q = 0; q < NUM_POLICIES; q++) begin
          int unsigned row = fold5(rec.pc);
          y[q] = 0;
          for (int f = 0; f < NUM_HASHED; f++) begin
            idx[q][f] = feature_index(cfg.policy[q].feat[f], rec.pc, offset, bits);
            y[q] += hashed[q][f][idx[q][f]];
            if (cfg.policy[q].pc_tables_en && f < NUM_PCFEAT)
              y[q] += pc_table[q][row][f][idx[q][f][PCFEAT_IDX_W-1:0]];
          end
          if (rec.yout[q] != hs_yout_t'(y[q]))
            report(rec, $sformatf("policy %0d y_out %0d, model %0d", q, rec.yout[q], y[q]));
        end
        for (int h = HIST_DEPTH - 1; h > 0; h--) begin
          hist_pc[h]  = hist_pc[h-1];
          hist_tag[h] = hist_tag[h-1];
        end
      end

      // Outcome, victim and placement
      candidates = cfg.part_mask[rec.part] & ~rec.pending;
      for (int w = 0; w < NUM_WAYS; w++) if (tag_ue[set][w]) candidates[w] = 1'b0;
      if (served) begin
        // A read served from its MSHR's fill is bypassed whatever its y_out,
        // and an uncorrectable tag in the set does not touch it
        res.outcome = OUT_BYPASS;
        count(CNT_PRED_BYPASS);
      end else if (hit_way < 0 && set_has_tag_ue(set)) begin
        // An uncorrectable tag in the set and no hit elsewhere: the operation
        // is answered SLVERR and allocates nothing, ahead of any bypass.
        res.outcome = OUT_NOALLOC;
        resp = RESP_SLVERR;
        count(CNT_ERROR_RESP);
      end else if (hit_way >= 0) begin
        if (predicted) begin
          hs_policy_cfg_t pcfg = cfg.policy[p];
          int unsigned target;
          if (cfg.force_lru) target = 0;
          else if (y[p] >= pcfg.pi_hit[0]) target = pos[set][hit_way];
          else if (y[p] >= pcfg.pi_hit[1]) target = clamp_pos(pcfg.tau_hit[0]);
          else if (y[p] >= pcfg.pi_hit[2]) target = clamp_pos(pcfg.tau_hit[1]);
          else if (y[p] >= pcfg.pi_hit[3]) target = clamp_pos(pcfg.tau_hit[2]);
          else target = 0;
          move_to(set, hit_way, target);
          for (int q = 0; q < NUM_POLICIES; q++)
          reuse[set][hit_way][q] = y[q] < int'(cfg.policy[q].t_revive);
          lastmiss[set][hit_way] = 0;
          if (rec.op == OP_ATOMIC) dirty[set][hit_way] = 1;
          count(CNT_PRED_HIT);
        end else begin
          dirty[set][hit_way] = 1;
          count(CNT_WRITE_HIT);
        end
        res.new_pos = pos[set][hit_way];
      end else if (predicted && !cfg.force_lru && y[p] > int'(cfg.policy[p].t_bypass)) begin
        res.outcome = OUT_BYPASS;
        count(CNT_PRED_BYPASS);
      end else if (candidates == '0) begin
        res.outcome = OUT_NOALLOC;
        count(predicted ? CNT_PRED_NOALLOC : CNT_WRITE_AROUND);
        if (!predicted) count(CNT_WRITEBACK);
      end else begin
        int v = victim_way(set, candidates, p);
        res.outcome      = OUT_MISS;
        res.way          = v;
        res.victim_valid = valid[set][v];
        res.victim_dirty = valid[set][v] && dirty[set][v];
        res.victim_line  = line_of[set][v];
        if (res.victim_dirty) begin
          count(CNT_DIRTY_VICTIM);
          count(CNT_WRITEBACK);
        end
        valid[set][v]    = 1;
        line_of[set][v]  = rec.line;
        lastmiss[set][v] = 1;
        if (predicted) begin
          hs_policy_cfg_t pcfg = cfg.policy[p];
          int unsigned target;
          if (cfg.force_lru) target = 0;
          else if (y[p] > pcfg.pi_ins[0]) target = clamp_pos(pcfg.tau_ins[0]);
          else if (y[p] > pcfg.pi_ins[1]) target = clamp_pos(pcfg.tau_ins[1]);
          else if (y[p] > pcfg.pi_ins[2]) target = clamp_pos(pcfg.tau_ins[2]);
          else target = 0;
          move_to(set, v, target);
          for (int q = 0; q < NUM_POLICIES; q++)
          reuse[set][v][q] = y[q] < int'(cfg.policy[q].t_revive);
          dirty[set][v] = 0;
          count(CNT_PRED_MISS);
        end else begin
          // A write miss takes the victim's position and is written dirty,
          // at commit or by its replay.
          for (int q = 0; q < NUM_POLICIES; q++) reuse[set][v][q] = 0;
          dirty[set][v] = 1;
          count(CNT_WRITE_MISS);
        end
        res.new_pos = pos[set][v];
      end

      // Samplers
      if (predicted) begin
        for (int q = 0; q < NUM_POLICIES; q++) train(q, set, rec.line, rec.pc, idx[q], y[q]);
        predicted_commits++;
      end

      // An atomic without a way owes its write-around to memory
      if (rec.op == OP_ATOMIC && resp == RESP_OKAY &&
          (res.outcome == OUT_BYPASS || res.outcome == OUT_NOALLOC))
        count(CNT_WRITEBACK);

      steal_step(rec, set, p, res.outcome);
      commit_number++;

      if (rec.resp != resp)
        report(rec, $sformatf("resp %s, model %s", rec.resp.name(), resp.name()));
      compare(rec, res);
    endfunction

    // Merged target of a failed fill, answered SLVERR. It is never
    // predicted, changes nothing, trains and scores nothing and executes no
    // steal, but takes a commit number.
    function void error_completion(hs_commit_t rec);
      commit_number++;
      count(CNT_ERROR_RESP);
      if (rec.resp == RESP_OKAY)
        report(rec, $sformatf("%s from the fill answered OKAY", rec.op.name()));
      if (rec.predicted) report(rec, "error completion is predicted");
      if (rec.outcome != OUT_NOALLOC)
        report(rec, $sformatf("error completion outcome %s", rec.outcome.name()));
    endfunction

    // Way and line state that a maintenance commit acts on. By address the
    // line is looked up like an access, so a way with an uncorrectable tag
    // never matches; by set and way the way is taken as it is. For a way with
    // an uncorrectable tag, line is the line it held before the damage.
    function hs_maint_view_t maint_view(hs_commit_t rec);
      hs_maint_view_t view;
      int unsigned set = rec.line[SET_W-1:0];
      view.way    = rec.maint.by_way ? int'(rec.maint.way) : find_way(rec.line);
      view.valid  = 0;
      view.dirty  = 0;
      view.line   = rec.line;
      view.tag_ue = 0;
      if (view.way < 0) return view;
      view.tag_ue = tag_ue[set][view.way];
      view.valid  = valid[set][view.way] && !view.tag_ue;
      view.dirty  = view.valid && dirty[set][view.way];
      if (valid[set][view.way]) view.line = line_of[set][view.way];
      return view;
    endfunction

    // A dropped line keeps its position and loses its reuse and lastmiss
    // bits
    function void drop_way(int unsigned set, int unsigned way);
      valid[set][way]    = 0;
      dirty[set][way]    = 0;
      tag_ue[set][way]   = 0;
      lastmiss[set][way] = 0;
      for (int q = 0; q < NUM_POLICIES; q++) reuse[set][way][q] = 0;
    endfunction

    // Maintenance commit: a clean drops the dirty bit, an invalidate the
    // line, and an invalidate by set and way also clears an uncorrectable
    // tag. Nothing is predicted, trained, scored or counted, but a pending
    // steal executes as at a write.
    function void maint_commit(hs_commit_t rec, int unsigned set, int unsigned p);
      hs_maint_view_t view = maint_view(rec);
      bit cleans = rec.maint.kind == MAINT_CLEAN || rec.maint.kind == MAINT_CINV;
      bit drops = rec.maint.kind == MAINT_INVAL || rec.maint.kind == MAINT_CINV;

      maint_commits++;
      compare_maint(rec, view);

      if (view.valid) begin
        if (view.dirty && cleans) maint_writebacks++;
        if (cleans) dirty[set][view.way] = 0;
        if (drops) drop_way(set, view.way);
      end else if (view.tag_ue && drops && rec.maint.by_way) drop_way(set, view.way);

      steal_step(rec, set, p, view.valid ? OUT_HIT : OUT_NOALLOC);
      commit_number++;
    endfunction

    // Record fields of a maintenance commit, which describe the line acted
    // on in the victim fields
    function void compare_maint(hs_commit_t rec, hs_maint_view_t view);
      int unsigned set = rec.line[SET_W-1:0];
      hs_outcome_e outcome = view.valid ? OUT_HIT : OUT_NOALLOC;
      int way = rec.maint.by_way ? int'(rec.maint.way) : (view.valid ? view.way : 0);
      if (rec.maint.kind == MAINT_NONE) report(rec, "maintenance commit of kind none");
      if (rec.maint.by_way && rec.line[LINE_W-1:SET_W] != '0)
        report(rec, "tag bits of a maintenance commit by set and way are not zero");
      if (!rec.maint.by_way && rec.maint.way != '0)
        report(rec, $sformatf("maintenance by address names way %0d", rec.maint.way));
      if (rec.maint.by_way && rec.pending[rec.maint.way])
        report(rec, $sformatf("way %0d acted on with a fill pending", rec.maint.way));
      if (rec.predicted || rec.replay || rec.merged || rec.from_fill || rec.mshr != '0 ||
          rec.yout != '0)
        report(rec, "maintenance commit has prediction, replay or MSHR fields set");
      if (rec.pc != '0 || rec.part != '0 || rec.offset != '0)
        report(rec, "maintenance commit has request fields set");
      if (rec.resp != RESP_OKAY) report(rec, $sformatf("resp %s", rec.resp.name()));
      if (rec.policy != hs_policy_t'(set_policy(set)))
        report(rec, $sformatf("policy %0d, model %0d", rec.policy, set_policy(set)));
      if (rec.outcome != outcome)
        report(rec, $sformatf("maintenance outcome %s, model %s", rec.outcome.name(), outcome.name()
               ));
      if (rec.way != hs_way_t'(way))
        report(rec, $sformatf("maintenance way %0d, model %0d", rec.way, way));
      if (rec.new_pos != hs_pos_t'(pos[set][way]))
        report(rec, $sformatf("maintenance new_pos %0d, model %0d", rec.new_pos, pos[set][way]));
      if (rec.victim_valid != view.valid)
        report(rec, $sformatf(
               "maintenance victim_valid %0d, model %0d", rec.victim_valid, view.valid));
      if (rec.victim_dirty != view.dirty)
        report(rec, $sformatf(
               "maintenance victim_dirty %0d, model %0d", rec.victim_dirty, view.dirty));
      if (view.valid && rec.victim_line != view.line)
        report(rec, $sformatf("maintenance victim_line %h, model %h", rec.victim_line, view.line));
    endfunction

    function void compare(hs_commit_t rec, hs_result_t res);
      if (rec.outcome != res.outcome) begin
        report(rec, $sformatf("outcome %s, model %s", rec.outcome.name(), res.outcome.name()));
        return;
      end
      if (res.outcome == OUT_HIT || res.outcome == OUT_MISS) begin
        if (rec.way != hs_way_t'(res.way))
          report(rec, $sformatf("way %0d, model %0d", rec.way, res.way));
        if (rec.new_pos != hs_pos_t'(res.new_pos))
          report(rec, $sformatf("new_pos %0d, model %0d", rec.new_pos, res.new_pos));
      end
      if (res.outcome == OUT_MISS) begin
        if (rec.victim_valid != res.victim_valid)
          report(rec, $sformatf("victim_valid %0d, model %0d", rec.victim_valid, res.victim_valid));
        if (rec.victim_dirty != res.victim_dirty)
          report(rec, $sformatf("victim_dirty %0d, model %0d", rec.victim_dirty, res.victim_dirty));
        if (res.victim_valid && rec.victim_line != res.victim_line)
          report(rec, $sformatf("victim_line %h, model %h", rec.victim_line, res.victim_line));
      end
    endfunction

    // Recency permutation of every set, checked at the end of a test
    function void check_permutations();
      for (int s = 0; s < NUM_SETS; s++) begin
        bit [NUM_WAYS-1:0] seen = '0;
        for (int w = 0; w < NUM_WAYS; w++) seen[pos[s][w]] = 1;
        if (seen != '1) $error("model: set %0d positions are not a permutation", s);
      end
    endfunction

  endclass

endpackage
