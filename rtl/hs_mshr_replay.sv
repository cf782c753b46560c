// Replay port of the MSHR file
//
// Picks one MSHR with a target to send per cycle, round-robin, and reads a
// list head from its bank's target RAM in the same cycle. The next stage
// builds the request from the RAM's read port, or from the primary for a
// primary replay or an invalidate, into the registered replay port. The
// arbiter's candidate is read whether or not the stage can take it, and the
// stage keeps its own copy of the target, so the RAM's address never waits
// for the tag pipeline's ready.

module hs_mshr_replay
  import hs_pkg::*;
  import hs_mshr_pkg::*;
#(
    localparam int unsigned BANK_W = $clog2(NUM_TAG_BANKS)
) (
    input logic clk_i,
    input logic rst_ni,

    // Candidates and what each would send
    input logic            [NUM_MSHRS-1:0] req_i,
    input hs_replay_kind_e [NUM_MSHRS-1:0] kind_i,
    input hs_line_t        [NUM_MSHRS-1:0] line_i,
    input hs_req_t         [NUM_MSHRS-1:0] primary_i,
    input logic                            hold_i,

    // Pick, and the list head read that goes with it
    output logic                                offer_o,
    output logic                                pick_o,
    output hs_mshr_idx_t                        pick_mshr_o,
    output hs_replay_kind_e                     pick_kind_o,
    output logic            [       BANK_W-1:0] pick_bank_o,
    input  hs_target_t      [NUM_TAG_BANKS-1:0] target_i,

    // Replays into the tag pipeline
    output logic    replay_valid_o,
    output hs_req_t replay_o,
    input  logic    replay_ready_i,

    output logic            fire_o,
    output hs_mshr_idx_t    fire_mshr_o,
    output hs_replay_kind_e fire_kind_o
);

  `include "hs_assert.svh"

  typedef logic [BANK_W-1:0] bank_t;

  logic            replay_valid_q;
  hs_req_t         replay_q;
  hs_replay_kind_e replay_kind_q;
  logic            grant_valid;
  hs_mshr_idx_t    grant_idx;
  logic            replay_free;
  logic            stage_valid_q;
  hs_mshr_idx_t    stage_mshr_q;
  hs_replay_kind_e stage_kind_q;
  bank_t           stage_bank_q;
  logic            stage_load;
  logic            stage_fresh_q;
  hs_target_t      stage_target_q;
  hs_req_t         replay_next;
  hs_target_t      stage_target;

  hs_rr_arb #(
      .NUM_REQ(NUM_MSHRS)
  ) u_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (req_i),
      .take_i (pick_o),
      .valid_o(grant_valid),
      .idx_o  (grant_idx)
  );

  assign replay_free = !replay_valid_q || replay_ready_i;
  assign stage_load  = stage_valid_q && replay_free;
  assign offer_o     = grant_valid && !hold_i;
  assign pick_o      = offer_o && (!stage_valid_q || stage_load);
  assign pick_mshr_o = grant_idx;
  assign pick_kind_o = kind_i[grant_idx];
  assign pick_bank_o = line_i[grant_idx][BANK_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      stage_mshr_q  <= '0;
      stage_kind_q  <= KIND_PRIMARY;
      stage_bank_q  <= '0;
    end else begin
      if (pick_o) begin
        stage_valid_q <= 1'b1;
        stage_mshr_q  <= grant_idx;
        stage_kind_q  <= pick_kind_o;
        stage_bank_q  <= pick_bank_o;
      end else if (stage_load) begin
        stage_valid_q <= 1'b0;
      end
    end
  end

  // The RAM's data is there in the cycle after the pick, and later reads
  // replace it, so a stage that waits keeps a copy
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_fresh_q  <= 1'b0;
      stage_target_q <= '0;
    end else begin
      stage_fresh_q <= pick_o;
      if (stage_fresh_q) begin
        stage_target_q <= target_i[stage_bank_q];
      end
    end
  end

  assign stage_target = stage_fresh_q ? target_i[stage_bank_q] : stage_target_q;

  // A failed fill replays as its own invalidate, which moves no data. A
  // list target keeps its own fields on the MSHR's line.
  always_comb begin
    replay_next = primary_i[stage_mshr_q];
    if ((stage_kind_q != KIND_PRIMARY) && (stage_kind_q != KIND_INVAL)) begin
      replay_next           = '0;
      replay_next.op        = stage_target.op;
      replay_next.offset    = stage_target.offset;
      replay_next.beats     = stage_target.beats;
      replay_next.rdb_row   = stage_target.rdb_row;
      replay_next.wslot     = stage_target.wslot;
      replay_next.full_line = stage_target.full_line;
      replay_next.pc        = stage_target.pc;
      replay_next.part      = stage_target.part;
      replay_next.atomic    = stage_target.atomic;
    end
    replay_next.line       = line_i[stage_mshr_q];
    replay_next.replay     = 1'b1;
    replay_next.mshr       = stage_mshr_q;
    replay_next.merged     = (stage_kind_q != KIND_PRIMARY) && (stage_kind_q != KIND_INVAL);
    replay_next.rearm      = (stage_kind_q == KIND_REARM);
    replay_next.from_fill  = (stage_kind_q == KIND_SERVED) || (stage_kind_q == KIND_ERROR);
    replay_next.fill_error = (stage_kind_q == KIND_ERROR);
    if (stage_kind_q == KIND_INVAL) begin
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
      if (stage_load) begin
        replay_valid_q <= 1'b1;
        replay_q       <= replay_next;
        replay_kind_q  <= stage_kind_q;
      end else if (replay_ready_i) begin
        replay_valid_q <= 1'b0;
      end
    end
  end

  assign replay_valid_o = replay_valid_q;
  assign replay_o       = replay_q;
  assign fire_o         = replay_valid_q && replay_ready_i;
  assign fire_mshr_o    = replay_q.mshr;
  assign fire_kind_o    = replay_kind_q;

  `HS_ASSERT(pick_requested, pick_o |-> req_i[grant_idx])
  `HS_ASSERT(fresh_stage_valid, stage_fresh_q |-> stage_valid_q)
  `HS_ASSERT(replay_held, (replay_valid_o && !replay_ready_i) |=> (replay_valid_o && $stable
                          (replay_o)))
  `HS_ASSERT_KNOWN(replay_ready_known, replay_ready_i)

endmodule
