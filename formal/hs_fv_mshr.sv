// Proof harness for hs_mshr_file: one MSHR per line, freed within a bound
//
// The tag pipeline is replaced by its contract: it takes only offered indices,
// allocates or returns each one once, never allocates a line that a live MSHR
// or the other bank's allocation holds, and commits an invalidate replay
// exactly PIPE_STAGES - 1 cycles after taking it. Memory, the data array and
// the replay port answer within READY_BOUND cycles of being able to.

module hs_fv_mshr
  import hs_pkg::*;
  import hs_fv_pkg::*;
#(
    parameter int unsigned READY_BOUND = 3,
    parameter int unsigned FREE_BOUND  = 24
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic           [NUM_TAG_BANKS-1:0] take_i,
    input logic           [NUM_TAG_BANKS-1:0] alloc_valid_i,
    input hs_mshr_alloc_t [NUM_TAG_BANKS-1:0] alloc_i,
    input logic           [NUM_TAG_BANKS-1:0] unrsv_valid_i,
    input hs_mshr_idx_t   [NUM_TAG_BANKS-1:0] unrsv_i,
    input logic                               fetch_ready_i,
    input logic                               fill_valid_i,
    input hs_fill_beat_t                      fill_i,
    input logic                               fill_op_ready_i,
    input logic                               replay_ready_i
);

  localparam int unsigned AGE_W = $clog2(FREE_BOUND + 1);
  localparam int unsigned WAIT_W = $clog2(READY_BOUND + 1) + 1;
  localparam int unsigned INVAL_DELAY = PIPE_STAGES - 1;

  logic         [    NUM_MSHRS-1:0] mshr_valid;
  hs_line_t     [    NUM_MSHRS-1:0] mshr_line;
  logic         [    NUM_MSHRS-1:0] mshr_holds_way;
  hs_way_t      [    NUM_MSHRS-1:0] mshr_way;
  logic         [NUM_TAG_BANKS-1:0] rsv_valid;
  hs_mshr_idx_t [NUM_TAG_BANKS-1:0] rsv_idx;
  logic         [    NUM_MSHRS-1:0] mshr_full;
  logic         [NUM_TAG_BANKS-1:0] commit_valid;
  hs_commit_t   [NUM_TAG_BANKS-1:0] commit;
  logic                             fetch_valid;
  hs_fetch_t                        fetch;
  logic                             fill_ready;
  logic                             fill_op_valid;
  hs_fill_op_t                      fill_op;
  logic                             replay_valid;
  hs_req_t                          replay;
  logic                             bresp_valid;
  hs_bresp_t                        bresp;
  logic                             err_valid;
  hs_err_evt_t                      err;

  hs_mshr_file u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .mshr_valid_o    (mshr_valid),
      .mshr_line_o     (mshr_line),
      .mshr_holds_way_o(mshr_holds_way),
      .mshr_way_o      (mshr_way),
      .mshr_full_o     (mshr_full),
      .rsv_valid_o     (rsv_valid),
      .rsv_idx_o       (rsv_idx),
      .take_i          (take_i),
      .alloc_valid_i   (alloc_valid_i),
      .alloc_i         (alloc_i),
      .unrsv_valid_i   (unrsv_valid_i),
      .unrsv_i         (unrsv_i),
      .append_valid_i  ('0),
      .append_i        ('0),
      .commit_valid_i  (commit_valid),
      .commit_i        (commit),
      .fetch_valid_o   (fetch_valid),
      .fetch_o         (fetch),
      .fetch_ready_i   (fetch_ready_i),
      .fill_valid_i    (fill_valid_i),
      .fill_i          (fill_i),
      .fill_ready_o    (fill_ready),
      .fill_op_valid_o (fill_op_valid),
      .fill_op_o       (fill_op),
      .fill_op_ready_i (fill_op_ready_i),
      .replay_valid_o  (replay_valid),
      .replay_o        (replay),
      .replay_ready_i  (replay_ready_i),
      .bresp_valid_o   (bresp_valid),
      .bresp_o         (bresp),
      .err_valid_o     (err_valid),
      .err_o           (err)
  );

  // Reset in the first cycle
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // Tag pipeline model
  logic         [  NUM_MSHRS-1:0] taken_q;
  logic         [INVAL_DELAY-1:0] inval_q;
  hs_mshr_idx_t [INVAL_DELAY-1:0] inval_idx_q;
  logic                           replay_take;

  assign replay_take = replay_valid && replay_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q     <= '0;
      inval_q     <= '0;
      inval_idx_q <= '0;
    end else begin
      for (int unsigned b = 0; b < NUM_TAG_BANKS; b++) begin
        if (take_i[b]) begin
          taken_q[rsv_idx[b]] <= 1'b1;
        end
        if (unrsv_valid_i[b]) begin
          taken_q[unrsv_i[b]] <= 1'b0;
        end
        if (alloc_valid_i[b]) begin
          taken_q[alloc_i[b].idx] <= 1'b0;
        end
      end
      inval_q     <= {inval_q[INVAL_DELAY-2:0], replay_take && (replay.op == OP_FILL_INVAL)};
      inval_idx_q <= {inval_idx_q[INVAL_DELAY-2:0], replay.mshr};
    end
  end

  always_comb begin
    commit           = '0;
    commit_valid     = '0;
    commit_valid[0]  = inval_q[INVAL_DELAY-1];
    commit[0].op     = OP_FILL_INVAL;
    commit[0].replay = 1'b1;
    commit[0].mshr   = inval_idx_q[INVAL_DELAY-1];
  end

  // Memory model: beats owed to each fetched MSHR, and how long the oldest
  // has waited while the file could take it
  logic [NUM_MSHRS-1:0]             fetched_q;
  logic [NUM_MSHRS-1:0][  BEAT_W:0] beats_q;
  logic [NUM_MSHRS-1:0][WAIT_W-1:0] fill_age_q;
  logic [   WAIT_W-1:0]             fetch_stall_q;
  logic [   WAIT_W-1:0]             op_stall_q;
  logic [   WAIT_W-1:0]             replay_stall_q;
  logic                             fill_take;
  logic                             fetch_take;

  assign fill_take  = fill_valid_i && fill_ready;
  assign fetch_take = fetch_valid && fetch_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetched_q      <= '0;
      beats_q        <= '0;
      fill_age_q     <= '0;
      fetch_stall_q  <= '0;
      op_stall_q     <= '0;
      replay_stall_q <= '0;
    end else begin
      for (int unsigned m = 0; m < NUM_MSHRS; m++) begin
        if (fill_take && (fill_i.mshr == MSHR_IDX_W'(m))) begin
          fill_age_q[m] <= '0;
        end else if (fetched_q[m] && fill_ready) begin
          fill_age_q[m] <= fill_age_q[m] + 1'b1;
        end
      end
      if (fetch_take) begin
        fetched_q[fetch.mshr]  <= 1'b1;
        beats_q[fetch.mshr]    <= '0;
        fill_age_q[fetch.mshr] <= '0;
      end
      if (fill_take) begin
        beats_q[fill_i.mshr] <= beats_q[fill_i.mshr] + 1'b1;
        if (fill_i.beat == BEAT_W'(BEATS_PER_LINE - 1)) begin
          fetched_q[fill_i.mshr] <= 1'b0;
        end
      end
      fetch_stall_q  <= (fetch_valid && !fetch_ready_i) ? fetch_stall_q + 1'b1 : '0;
      op_stall_q     <= (fill_op_valid && !fill_op_ready_i) ? op_stall_q + 1'b1 : '0;
      replay_stall_q <= (replay_valid && !replay_ready_i) ? replay_stall_q + 1'b1 : '0;
    end
  end

  // Environment
  logic          fill_wait_q;
  hs_fill_beat_t fill_q;

  always_ff @(posedge clk_i) begin
    fill_wait_q <= rst_ni && fill_valid_i && !fill_ready;
    fill_q      <= fill_i;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end

    for (int unsigned b = 0; b < NUM_TAG_BANKS; b++) begin
      if (take_i[b]) begin
        assume (rsv_valid[b]);
      end
      if (unrsv_valid_i[b]) begin
        assume (taken_q[unrsv_i[b]] && !alloc_valid_i[b]);
      end
      if (alloc_valid_i[b]) begin
        assume (taken_q[alloc_i[b].idx]);
        assume (alloc_i[b].line[0] == 1'(b));
        assume (!alloc_i[b].rearm);
        assume ((alloc_i[b].primary.op == OP_READ) || (alloc_i[b].primary.op == OP_WRITE) ||
                (alloc_i[b].primary.op == OP_ATOMIC));
        assume ((alloc_i[b].primary.op != OP_WRITE) || alloc_i[b].alloc);
        for (int unsigned m = 0; m < NUM_MSHRS; m++) begin
          assume (!(mshr_valid[m] && (mshr_line[m] == alloc_i[b].line)));
        end
      end
    end
    if (alloc_valid_i[0] && alloc_valid_i[1]) begin
      assume (alloc_i[0].idx != alloc_i[1].idx);
    end
    if (unrsv_valid_i[0] && unrsv_valid_i[1]) begin
      assume (unrsv_i[0] != unrsv_i[1]);
    end
    if (alloc_valid_i[0] && unrsv_valid_i[1]) begin
      assume (alloc_i[0].idx != unrsv_i[1]);
    end
    if (alloc_valid_i[1] && unrsv_valid_i[0]) begin
      assume (alloc_i[1].idx != unrsv_i[0]);
    end

    if (fill_valid_i) begin
      assume (fetched_q[fill_i.mshr]);
      assume (32'(fill_i.beat) == 32'(beats_q[fill_i.mshr]));
    end
    if (fill_wait_q) begin
      assume (fill_valid_i && (fill_i == fill_q));
    end
    for (int unsigned m = 0; m < NUM_MSHRS; m++) begin
      assume (32'(fill_age_q[m]) <= READY_BOUND);
    end
    assume (32'(fetch_stall_q) < READY_BOUND);
    assume (32'(op_stall_q) < READY_BOUND);
    assume (32'(replay_stall_q) < READY_BOUND);
  end

  // Age of every live MSHR
  logic [NUM_MSHRS-1:0][AGE_W-1:0] age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
    end else begin
      for (int unsigned m = 0; m < NUM_MSHRS; m++) begin
        if (!mshr_valid[m]) begin
          age_q[m] <= '0;
        end else if (age_q[m] != '1) begin
          age_q[m] <= age_q[m] + 1'b1;
        end
      end
    end
  end

  // No two MSHRs hold one line
  mshr_line_unique :
  assert property (@(posedge clk_i) !rst_ni || !mshr_line_shared(mshr_valid, mshr_line));

  // Every MSHR frees within FREE_BOUND cycles of its allocation
`ifdef HS_FV_BOUND
  for (genvar m = 0; m < NUM_MSHRS; m++) begin : g_mshr
    mshr_free_bound :
    assert property (@(posedge clk_i) !rst_ni || (32'(age_q[m]) < FREE_BOUND));
  end
`endif

  // Reachability
  all_busy_reached :
  cover property (@(posedge clk_i) rst_ni && (mshr_valid == '1));
  write_replay_reached :
  cover property (@(posedge clk_i) rst_ni && replay_take && (replay.op == OP_WRITE));
  inval_reached :
  cover property (@(posedge clk_i) rst_ni && commit_valid[0]);

endmodule
