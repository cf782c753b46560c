// Replay port of the MSHR file
//
// Three registers in a row. The round-robin pick over the registered request
// bits loads the pick register with the MSHR, its kind, its bank and the ring
// slot of its target. The next cycle reads the target RAM from that register
// alone, and the read copy takes the MSHR's line and keeps the RAM data while
// it waits. The request is
// then built into the replay register. A replay that the tag pipeline reports
// waiting is dropped here with every later target of its MSHR, which are all
// still on their list, and its MSHR is released when an OWT entry of its line
// retires. The WBB and OWT entries that hold the replay register's line are
// searched when the register loads and then follow the tables' valid bits and
// allocations, so the tag pipeline checks the replay's hazards without a line
// compare.

module hs_mshr_replay
  import hs_pkg::*;
  import hs_mshr_pkg::*;
#(
    localparam int unsigned SLOT_W = (MSHR_TARGETS > 1) ? $clog2(MSHR_TARGETS) : 1,
    localparam int unsigned BANK_W = $clog2(NUM_TAG_BANKS)
) (
    input logic clk_i,
    input logic rst_ni,

    // Registered request bits and what each MSHR would send
    input logic            [NUM_MSHRS-1:0]             req_i,
    input hs_replay_kind_e [NUM_MSHRS-1:0]             kind_i,
    input logic            [NUM_MSHRS-1:0][SLOT_W-1:0] slot_i,
    input hs_line_t        [NUM_MSHRS-1:0]             line_i,
    input hs_req_t         [NUM_MSHRS-1:0]             primary_i,
    input logic                                        walk_hold_i,

    // Pick, and the target RAM read from the pick register
    output logic                             pick_o,
    output hs_mshr_idx_t                     pick_mshr_o,
    output logic                             read_o,
    output hs_mshr_idx_t                     read_mshr_o,
    output logic         [       SLOT_W-1:0] read_slot_o,
    output logic         [       BANK_W-1:0] read_bank_o,
    input  hs_target_t   [NUM_TAG_BANKS-1:0] target_i,

    // Replays into the tag pipeline
    output logic    replay_valid_o,
    output hs_req_t replay_o,
    input  logic    replay_ready_i,
    input  logic    replay_wait_i,

    // Issue of the replay register, or its report as waiting
    output logic            fire_o,
    output hs_mshr_idx_t    fire_mshr_o,
    output hs_replay_kind_e fire_kind_o,
    output logic            wait_o,
    output hs_mshr_idx_t    wait_mshr_o,

    // Outstanding writes, and the waiting MSHRs that a retired one releases
    input  logic     [  NUM_OWT-1:0] owt_valid_i,
    input  hs_line_t [  NUM_OWT-1:0] owt_line_i,
    output logic     [NUM_MSHRS-1:0] release_o,

    // WBB entries and their allocations, the memory port's AW of this cycle,
    // and the entries of both tables that hold the replay register's line
    input  logic          [      NUM_WBB-1:0] wbb_valid_i,
    input  hs_line_t      [      NUM_WBB-1:0] wbb_line_i,
    input  logic          [NUM_TAG_BANKS-1:0] wbb_alloc_valid_i,
    input  hs_wbb_alloc_t [NUM_TAG_BANKS-1:0] wbb_alloc_i,
    input  logic                              owt_alloc_valid_i,
    input  hs_wbb_idx_t                       owt_alloc_wbb_i,
    input  hs_owt_idx_t                       owt_alloc_idx_i,
    output logic          [      NUM_WBB-1:0] replay_wbb_o,
    output logic          [      NUM_OWT-1:0] replay_owt_o
);

  `include "hs_assert.svh"

  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [SLOT_W-1:0] slot_t;

  function automatic logic from_list(hs_replay_kind_e kind);
    return (kind != KIND_PRIMARY) && (kind != KIND_INVAL);
  endfunction

  // Pick register
  logic            pick_valid_q;
  hs_mshr_idx_t    pick_mshr_q;
  hs_replay_kind_e pick_kind_q;
  bank_t           pick_bank_q;
  slot_t           pick_slot_q;

  // Read copy
  logic            copy_valid_q;
  hs_mshr_idx_t    copy_mshr_q;
  hs_replay_kind_e copy_kind_q;
  bank_t           copy_bank_q;
  hs_line_t        copy_line_q;
  logic            copy_fresh_q;
  hs_target_t      copy_target_q;
  hs_target_t      copy_target;

  // Replay register
  logic            replay_valid_q;
  hs_req_t         replay_q;
  hs_replay_kind_e replay_kind_q;
  hs_req_t         replay_next;

  // Moves and drops. A waiting report drops the later targets of its MSHR
  // from every register, and a pick of that MSHR in the same cycle.
  logic            fire;
  logic            wait_now;
  logic            replay_free;
  logic            copy_drop;
  logic            copy_move;
  logic            copy_free;
  logic            pick_drop;
  logic            pick_move;
  logic            pick_free;

  assign fire = replay_valid_q && replay_ready_i;
  assign wait_now = replay_valid_q && replay_wait_i;
  assign replay_free = !replay_valid_q || fire || wait_now;
  assign copy_drop = wait_now && copy_valid_q && (copy_mshr_q == replay_q.mshr);
  assign copy_move = copy_valid_q && !copy_drop && replay_free;
  assign copy_free = !copy_valid_q || copy_move || copy_drop;
  assign pick_drop = wait_now && pick_valid_q && (pick_mshr_q == replay_q.mshr);
  assign pick_move = pick_valid_q && !pick_drop && copy_free && !(from_list(
      pick_kind_q
  ) && walk_hold_i);
  assign pick_free = !pick_valid_q || pick_move || pick_drop;

  // Round-robin pick. The MSHR in the pick register is left out, because its
  // request bit was computed before that pick counted.
  logic         [NUM_MSHRS-1:0] in_pick;
  logic         [NUM_MSHRS-1:0] pick_req;
  logic                         grant_valid;
  hs_mshr_idx_t                 grant_idx;

  always_comb begin
    in_pick = '0;
    if (pick_valid_q) begin
      in_pick[pick_mshr_q] = 1'b1;
    end
  end

  assign pick_req = req_i & ~in_pick;

  hs_rr_arb #(
      .NUM_REQ(NUM_MSHRS)
  ) u_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (pick_req),
      .take_i (pick_o),
      .valid_o(grant_valid),
      .idx_o  (grant_idx)
  );

  assign pick_o      = grant_valid && pick_free && !(wait_now && (grant_idx == replay_q.mshr));
  assign pick_mshr_o = grant_idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      pick_mshr_q  <= '0;
      pick_kind_q  <= KIND_PRIMARY;
      pick_bank_q  <= '0;
      pick_slot_q  <= '0;
    end else begin
      if (pick_o) begin
        pick_valid_q <= 1'b1;
        pick_mshr_q  <= grant_idx;
        pick_kind_q  <= kind_i[grant_idx];
        pick_bank_q  <= line_i[grant_idx][BANK_W-1:0];
        pick_slot_q  <= slot_i[grant_idx];
      end else if (pick_move || pick_drop) begin
        pick_valid_q <= 1'b0;
      end
    end
  end

  // Target RAM read
  assign read_o      = pick_move && from_list(pick_kind_q);
  assign read_mshr_o = pick_mshr_q;
  assign read_slot_o = pick_slot_q;
  assign read_bank_o = pick_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_valid_q <= 1'b0;
      copy_mshr_q  <= '0;
      copy_kind_q  <= KIND_PRIMARY;
      copy_bank_q  <= '0;
      copy_line_q  <= '0;
    end else begin
      if (pick_move) begin
        copy_valid_q <= 1'b1;
        copy_mshr_q  <= pick_mshr_q;
        copy_kind_q  <= pick_kind_q;
        copy_bank_q  <= pick_bank_q;
        copy_line_q  <= line_i[pick_mshr_q];
      end else if (copy_move || copy_drop) begin
        copy_valid_q <= 1'b0;
      end
    end
  end

  // The RAM's data is there in the cycle after the read, and later reads
  // replace it, so a copy that waits keeps it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_fresh_q  <= 1'b0;
      copy_target_q <= '0;
    end else begin
      copy_fresh_q <= read_o;
      if (copy_fresh_q) begin
        copy_target_q <= target_i[copy_bank_q];
      end
    end
  end

  assign copy_target = copy_fresh_q ? target_i[copy_bank_q] : copy_target_q;

  // A failed fill replays as its own invalidate, which moves no data. A
  // list target keeps its own fields on the MSHR's line.
  always_comb begin
    replay_next = primary_i[copy_mshr_q];
    if (from_list(copy_kind_q)) begin
      replay_next           = '0;
      replay_next.op        = copy_target.op;
      replay_next.offset    = copy_target.offset;
      replay_next.beats     = copy_target.beats;
      replay_next.rdb_row   = copy_target.rdb_row;
      replay_next.wslot     = copy_target.wslot;
      replay_next.full_line = copy_target.full_line;
      replay_next.pc        = copy_target.pc;
      replay_next.part      = copy_target.part;
      replay_next.atomic    = copy_target.atomic;
    end
    replay_next.line       = copy_line_q;
    replay_next.replay     = 1'b1;
    replay_next.mshr       = copy_mshr_q;
    replay_next.merged     = from_list(copy_kind_q);
    replay_next.rearm      = (copy_kind_q == KIND_REARM);
    replay_next.from_fill  = (copy_kind_q == KIND_SERVED) || (copy_kind_q == KIND_ERROR);
    replay_next.fill_error = (copy_kind_q == KIND_ERROR);
    if (copy_kind_q == KIND_INVAL) begin
      replay_next.op        = OP_FILL_INVAL;
      replay_next.beats     = '0;
      replay_next.full_line = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_valid_q <= 1'b0;
      replay_q       <= '0;
      replay_kind_q  <= KIND_PRIMARY;
    end else begin
      if (copy_move) begin
        replay_valid_q <= 1'b1;
        replay_q       <= replay_next;
        replay_kind_q  <= copy_kind_q;
      end else if (fire || wait_now) begin
        replay_valid_q <= 1'b0;
      end
    end
  end

  // Hazard entries of the replay register. A line that enters the register
  // is searched in full here, one cycle ahead of its check in the tag
  // pipeline. While it waits there, its entries keep only those still valid
  // and add those allocated for its line, like the request queues' flags.
  // The pipeline masks them with the valid bits of the cycle it checks in.
  logic [NUM_WBB-1:0] replay_wbb_q;
  logic [NUM_OWT-1:0] replay_owt_q;
  logic [NUM_WBB-1:0] fresh_wbb_now;
  logic [NUM_WBB-1:0] fresh_wbb;
  logic [NUM_OWT-1:0] fresh_owt;
  logic [NUM_WBB-1:0] held_wbb_now;
  logic [NUM_WBB-1:0] held_wbb;
  logic [NUM_OWT-1:0] held_owt;

  always_comb begin
    for (int unsigned e = 0; e < NUM_WBB; e++) begin
      fresh_wbb_now[e] = wbb_valid_i[e] && (wbb_line_i[e] == replay_next.line);
    end
    held_wbb_now = replay_wbb_q & wbb_valid_i;
    fresh_wbb    = fresh_wbb_now;
    held_wbb     = held_wbb_now;
    for (int unsigned b = 0; b < NUM_TAG_BANKS; b++) begin
      if (wbb_alloc_valid_i[b] && (wbb_alloc_i[b].line == replay_next.line)) begin
        fresh_wbb[wbb_alloc_i[b].idx] = 1'b1;
      end
      if (wbb_alloc_valid_i[b] && (wbb_alloc_i[b].line == replay_q.line)) begin
        held_wbb[wbb_alloc_i[b].idx] = 1'b1;
      end
    end

    // A WBB entry whose AW goes out now holds its line in the OWT from the
    // next cycle on
    for (int unsigned o = 0; o < NUM_OWT; o++) begin
      fresh_owt[o] = owt_valid_i[o] && (owt_line_i[o] == replay_next.line);
    end
    held_owt = replay_owt_q & owt_valid_i;
    if (owt_alloc_valid_i && fresh_wbb_now[owt_alloc_wbb_i]) begin
      fresh_owt[owt_alloc_idx_i] = 1'b1;
    end
    if (owt_alloc_valid_i && held_wbb_now[owt_alloc_wbb_i]) begin
      held_owt[owt_alloc_idx_i] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_wbb_q <= '0;
      replay_owt_q <= '0;
    end else begin
      if (copy_move) begin
        replay_wbb_q <= fresh_wbb;
        replay_owt_q <= fresh_owt;
      end else if (replay_free) begin
        replay_wbb_q <= '0;
        replay_owt_q <= '0;
      end else begin
        replay_wbb_q <= held_wbb;
        replay_owt_q <= held_owt;
      end
    end
  end

  assign replay_wbb_o   = replay_wbb_q;
  assign replay_owt_o   = replay_owt_q;

  assign replay_valid_o = replay_valid_q;
  assign replay_o       = replay_q;
  assign fire_o         = fire;
  assign fire_mshr_o    = replay_q.mshr;
  assign fire_kind_o    = replay_kind_q;
  assign wait_o         = wait_now;
  assign wait_mshr_o    = replay_q.mshr;

  // Release of waiting MSHRs. An OWT entry is offered again no earlier than
  // the second cycle after its B, so the cycle after the B sees its valid
  // bit low and its line unchanged.
  logic     [NUM_OWT-1:0] owt_valid_q;
  logic     [NUM_OWT-1:0] owt_fallen;
  hs_line_t               owt_fallen_line;
  logic                   retire_valid_q;
  hs_line_t               retire_line_q;

  assign owt_fallen = owt_valid_q & ~owt_valid_i;

  always_comb begin
    owt_fallen_line = '0;
    for (int unsigned o = 0; o < NUM_OWT; o++) begin
      owt_fallen_line |= owt_fallen[o] ? owt_line_i[o] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owt_valid_q    <= '0;
      retire_valid_q <= 1'b0;
      retire_line_q  <= '0;
    end else begin
      owt_valid_q    <= owt_valid_i;
      retire_valid_q <= owt_fallen != '0;
      if (owt_fallen != '0) begin
        retire_line_q <= owt_fallen_line;
      end
    end
  end

  for (genvar m = 0; m < NUM_MSHRS; m++) begin : g_release
    assign release_o[m] = retire_valid_q && (line_i[m] == retire_line_q);
  end

  `HS_ASSERT(one_retire, $onehot0(owt_fallen))
  `HS_ASSERT(replay_owt_one, $onehot0(replay_owt_q & owt_valid_i))
  `HS_ASSERT(replay_flags_clear, !replay_valid_q |-> (replay_wbb_q == '0) && (replay_owt_q == '0))
  `HS_ASSERT(pick_requested, pick_o |-> req_i[grant_idx])
  `HS_ASSERT(fresh_copy_valid, copy_fresh_q |-> copy_valid_q)
  `HS_ASSERT(copy_line_kept, copy_valid_q |-> (copy_line_q == line_i[copy_mshr_q]))
  `HS_ASSERT(issue_or_wait, !(fire && wait_now))
  `HS_ASSERT(read_not_held, read_o |-> !walk_hold_i)
  `HS_ASSERT(replay_held,
             (replay_valid_o && !replay_ready_i && !replay_wait_i) |=> (replay_valid_o && $stable
             (replay_o)))
  `HS_ASSERT_KNOWN(replay_ready_known, replay_ready_i)
  `HS_ASSERT_KNOWN(replay_wait_known, replay_wait_i)

`ifndef HS_NO_ASSERT
  // The kept entries give what a full search in the checking cycle would
  logic [NUM_WBB-1:0] search_wbb;
  logic [NUM_OWT-1:0] search_owt;

  always_comb begin
    for (int unsigned e = 0; e < NUM_WBB; e++) begin
      search_wbb[e] = wbb_valid_i[e] && (wbb_line_i[e] == replay_q.line);
    end
    for (int unsigned o = 0; o < NUM_OWT; o++) begin
      search_owt[o] = owt_valid_i[o] && (owt_line_i[o] == replay_q.line);
    end
  end

  `HS_ASSERT(replay_wbb_exact, replay_valid_q |-> ((replay_wbb_q & wbb_valid_i) == search_wbb))
  `HS_ASSERT(replay_owt_exact, replay_valid_q |-> ((replay_owt_q & owt_valid_i) == search_owt))
`endif

  // A waiting report leaves nothing of its MSHR behind it
  `HS_ASSERT(wait_drops_all, wait_now |=> !(pick_valid_q && (pick_mshr_q == $past(replay_q.mshr)
                             )) && !(copy_valid_q && (copy_mshr_q == $past(replay_q.mshr))))

endmodule
