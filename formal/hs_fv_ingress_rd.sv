// Proof harness for the R channel of hs_ingress_rd: every read's last beat in time

module hs_fv_ingress_rd
  import hs_pkg::*;
  import hs_ingress_pkg::*;
#(
    parameter int unsigned READY_LOW = 2
) (
    input logic         clk_i,
    input logic         rst_ni,
    input logic         ar_valid_i,
    input hs_ax_t       ar_i,
    input logic         atom_valid_i,
    input logic         atom_take_i,
    input hs_atom_rsp_t atom_i,
    input logic         push_grant_i,
    input logic         rdb_wr_valid_i,
    input hs_rdb_row_t  rdb_wr_row_i,
    input hs_resp_e     rdb_wr_resp_i,
    input logic         s_rready_i
);

  // A refused read streams len + 1 SLVERR beats, so any read may be 256 beats
  // long, not only the 64 of a one-byte burst over a line. Up to
  // NUM_RDB_ROWS reads can leave ahead of a ready one, because the arbiter
  // may come back to the row of a read that retires while it waits, and one
  // older beat can still sit in the output buffer.
  localparam int unsigned ROWS = NUM_RDB_ROWS;
  localparam int unsigned MAX_BEATS = 1 << LEN_W;
  localparam int unsigned BEAT_TIME = READY_LOW + 1;
  localparam int unsigned R_BOUND = 1 + BEAT_TIME * (1 + MAX_BEATS * (ROWS + 1));
  localparam int unsigned AGE_W = $clog2(R_BOUND + 2);

  // Device under test
  logic                         ar_ready;
  logic                         atom_ready;
  hs_rdb_row_t                  atom_row;
  logic                         push_valid;
  logic        [TAG_BANK_W-1:0] push_bank;
  hs_req_t                      push_req;
  hs_rdb_wr_t                   rdb_wr;
  logic        [    S_ID_W-1:0] s_rid;
  hs_data_t                     s_rdata;
  logic        [           1:0] s_rresp;
  logic                         s_rlast;
  logic                         s_rvalid;

  // The slice decodes the burst in front of the AR skid buffer
  hs_ar_t                       ar;

  assign ar.ax = ar_i;
  assign ar.info = burst_decode(ar_i.addr[OFFSET_W-1:0], ar_i.len, ar_i.size, ar_i.burst);

  // Row data plays no part in the timing
  assign rdb_wr.row = rdb_wr_row_i;
  assign rdb_wr.resp = rdb_wr_resp_i;
  assign rdb_wr.data = '0;

  hs_ingress_rd u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ar_valid_i    (ar_valid_i),
      .ar_ready_o    (ar_ready),
      .ar_i          (ar),
      .atom_valid_i  (atom_valid_i),
      .atom_ready_o  (atom_ready),
      .atom_row_o    (atom_row),
      .atom_take_i   (atom_take_i),
      .atom_i        (atom_i),
      .push_valid_o  (push_valid),
      .push_bank_o   (push_bank),
      .push_req_o    (push_req),
      .push_grant_i  (push_grant_i),
      .rdb_wr_valid_i(rdb_wr_valid_i),
      .rdb_wr_i      (rdb_wr),
      .s_rid_o       (s_rid),
      .s_rdata_o     (s_rdata),
      .s_rresp_o     (s_rresp),
      .s_rlast_o     (s_rlast),
      .s_rvalid_o    (s_rvalid),
      .s_rready_i    (s_rready_i)
  );

  // Reset in the first cycle
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // Requester: RREADY low for at most READY_LOW cycles in a row
  logic [3:0] r_stall_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_stall_q <= '0;
    end else begin
      r_stall_q <= (s_rvalid && !s_rready_i) ? r_stall_q + 1'b1 : '0;
    end
  end

  // Environment
  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end

    assume (32'(r_stall_q) <= READY_LOW);

    // The write side takes an offered row only, and the data array writes
    // each held row once
    if (atom_take_i) begin
      assume (atom_valid_i && atom_ready);
    end
    if (rdb_wr_valid_i) begin
      assume (!u_dut.free_q[rdb_wr_row_i] && !u_dut.written_q[rdb_wr_row_i]);
    end
  end

  // Pipeline state of the read side
  logic               pending_valid;
  logic               burst_valid;
  logic               data_valid;
  logic               hold_valid;
  logic               source_valid;
  logic        [31:0] buffered;
  logic        [31:0] burst_beats;
  logic        [31:0] pending_beats;
  logic        [31:0] stall;
  logic        [31:0] idle;
  hs_rdb_row_t        last_grant;

  assign pending_valid = u_dut.pending_valid_q;
  assign burst_valid = u_dut.burst_valid_q;
  assign data_valid = u_dut.data_valid_q;
  assign hold_valid = u_dut.hold_valid_q;
  assign source_valid = pending_valid || burst_valid;
  assign buffered = 32'(data_valid) + 32'(hold_valid);
  assign burst_beats = burst_valid ? 32'(u_dut.burst_desc_q.walk.left) + 1 : 0;
  assign pending_beats = pending_valid ? 32'(u_dut.pending_desc.walk.left) + 1 : 0;
  assign stall = s_rvalid ? 32'(r_stall_q) : 0;
  assign idle = 32'(!s_rvalid);
  assign last_grant = hs_rdb_row_t'(ROWS - 1 - $countones(u_dut.u_pick.above_q));

  // Cycles after this one until the given number of beats has left R, with
  // the output never running dry in between
  function automatic logic [31:0] drain(logic [31:0] beats);
    return BEAT_TIME * beats - 1 - stall + idle;
  endfunction

  // Ages. A ready entry starts at 1 in the cycle after its last row write, or
  // at 2 when its wait has just cleared, which is 2 cycles after its
  // predecessor's pick. The age of a picked read moves with it through the
  // pending place, the burst and the output buffer.
  logic [ ROWS-1:0]            eligible;
  logic [ ROWS-1:0]            blocked_q;
  logic [ ROWS-1:0][AGE_W-1:0] entry_age_q;
  logic [AGE_W-1:0]            pending_age_q;
  logic [AGE_W-1:0]            burst_age_q;
  logic [AGE_W-1:0]            data_age_q;
  logic [AGE_W-1:0]            hold_age_q;
  logic [AGE_W-1:0]            source_age;
  logic [AGE_W-1:0]            out_age;

  function automatic logic [AGE_W-1:0] older(logic [AGE_W-1:0] age);
    return age + AGE_W'(age != '1);
  endfunction

  assign eligible = u_dut.eligible;
  assign source_age = burst_valid ? burst_age_q : pending_age_q;
  assign out_age = hold_valid ? hold_age_q : data_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blocked_q     <= '0;
      entry_age_q   <= '0;
      pending_age_q <= '0;
      burst_age_q   <= '0;
      data_age_q    <= '0;
      hold_age_q    <= '0;
    end else begin
      blocked_q <= u_dut.valid_q & u_dut.rows_ready & u_dut.wait_q;
      for (int unsigned e = 0; e < ROWS; e++) begin
        if (eligible[e]) begin
          entry_age_q[e] <= older(entry_age_q[e]);
        end else begin
          entry_age_q[e] <= blocked_q[e] ? AGE_W'(2) : AGE_W'(1);
        end
      end

      if (u_dut.pick_fire) begin
        pending_age_q <= older(entry_age_q[u_dut.pick_index]);
      end else begin
        pending_age_q <= older(pending_age_q);
      end

      burst_age_q <= u_dut.issue ? older(source_age) : older(burst_age_q);

      if (u_dut.issue) begin
        data_age_q <= older(source_age);
      end else begin
        data_age_q <= older(data_age_q);
      end
      if (!hold_valid && data_valid && !u_dut.out_fire && u_dut.issue) begin
        hold_age_q <= older(data_age_q);
      end else begin
        hold_age_q <= older(hold_age_q);
      end
    end
  end

  // Helper invariants
  for (genvar i = 0; i + 1 < ROWS; i++) begin : g_above
    grant_mask_upward :
    assert property (@(posedge clk_i) !rst_ni || !u_dut.u_pick.above_q[i] || u_dut.u_pick.above_q[i+1]);
  end

  pending_is_last_grant :
  assert property (@(posedge clk_i) !rst_ni || !pending_valid
                   || (last_grant == u_dut.pending_entry_q));

  burst_is_last_grant :
  assert property (@(posedge clk_i) !rst_ni || !burst_valid || pending_valid
                   || (last_grant == u_dut.burst_entry_q));

  pending_entry_active :
  assert property (@(posedge clk_i) !rst_ni || !pending_valid
                   || (u_dut.valid_q[u_dut.pending_entry_q]
                       && u_dut.active_q[u_dut.pending_entry_q]));

  burst_entry_active :
  assert property (@(posedge clk_i) !rst_ni || !burst_valid
                   || (u_dut.valid_q[u_dut.burst_entry_q]
                       && u_dut.active_q[u_dut.burst_entry_q]));

  pending_behind_burst :
  assert property (@(posedge clk_i) !rst_ni || !pending_valid || !burst_valid
                   || (u_dut.pending_entry_q != u_dut.burst_entry_q));

  hold_behind_data :
  assert property (@(posedge clk_i) !rst_ni || !hold_valid || data_valid);

  burst_fits_buffer :
  assert property (@(posedge clk_i) !rst_ni || !burst_valid
                   || (buffered + 32'(u_dut.burst_desc_q.walk.left) <= MAX_BEATS));

  // Descriptors in the RAM, in the pending place and in the burst agree with
  // the rows their entries hold, so a retire frees only its own rows. The
  // front end cannot name a memory inside another module, so we keep a copy
  // of the fields we need, and assume the RAM returns a copy's value the cycle
  // after it is read, as its model does.
  typedef struct packed {
    logic        two;
    hs_rdb_row_t second;
  } desc_rows_t;

  desc_rows_t [ROWS-1:0] stored_q;
  desc_rows_t            read_q;
  desc_rows_t            pending_rows;
  desc_rows_t            burst_rows;

  assign pending_rows = '{two: u_dut.pending_desc.two, second: u_dut.pending_desc.rows[1]};
  assign burst_rows   = '{two: u_dut.burst_desc_q.two, second: u_dut.burst_desc_q.rows[1]};

  always_ff @(posedge clk_i) begin
    if (u_dut.alloc_fire) begin
      stored_q[u_dut.low_row] <= '{two: u_dut.alloc_desc.two, second: u_dut.alloc_desc.rows[1]};
    end
    if (u_dut.pick_fire) begin
      read_q <= stored_q[u_dut.pick_index];
    end
  end

  always_comb begin
    if (rst_ni && u_dut.picked_q) begin
      assume (pending_rows == read_q);
    end
  end

  function automatic logic rows_match(desc_rows_t rows, hs_rdb_row_t entry);
    return (rows.two == u_dut.two_q[entry]) && (!rows.two || (u_dut.second_q[rows.second]
        && (u_dut.owner_q[rows.second] == entry)));
  endfunction

  pending_rows_match :
  assert property (@(posedge clk_i) !rst_ni || !pending_valid || rows_match(
      pending_rows, u_dut.pending_entry_q
  ));

  burst_rows_match :
  assert property (@(posedge clk_i) !rst_ni || !burst_valid || rows_match(
      burst_rows, u_dut.burst_entry_q
  ));

  for (genvar e = 0; e < ROWS; e++) begin : g_entry
    hs_rdb_row_t ahead;
    logic [31:0] entry_drain;

    // Other picks the arbiter may make first, one per row between its last
    // grant and this one
    assign ahead = hs_rdb_row_t'(e) - last_grant - 1'b1;
    assign entry_drain = drain(
        buffered + burst_beats + pending_beats + MAX_BEATS * (32'(ahead) + 1)
    ) + 32'(!source_valid);

    entry_owns_row :
    assert property (@(posedge clk_i) !rst_ni || !u_dut.valid_q[e] || !u_dut.free_q[e]);

    second_row_held :
    assert property (@(posedge clk_i) !rst_ni || !u_dut.second_q[e]
                     || (!u_dut.free_q[e] && !u_dut.valid_q[e]
                         && u_dut.valid_q[u_dut.owner_q[e]] && u_dut.two_q[u_dut.owner_q[e]]
                         && (stored_q[u_dut.owner_q[e]].second == e)));

    stored_rows :
    assert property (@(posedge clk_i) !rst_ni || !u_dut.valid_q[e] || rows_match(stored_q[e], e));

    entry_in_time :
    assert property (@(posedge clk_i) !rst_ni || !eligible[e]
                     || (32'(entry_age_q[e]) + entry_drain <= R_BOUND));
  end

  logic [31:0] pending_drain;
  logic [31:0] burst_drain;
  logic [31:0] data_drain;
  logic [31:0] hold_drain;

  assign pending_drain = drain(buffered + burst_beats + pending_beats);
  assign burst_drain = drain(buffered + burst_beats);
  assign data_drain = drain(buffered);
  assign hold_drain = drain(1);

  pending_in_time :
  assert property (@(posedge clk_i) !rst_ni || !pending_valid
                   || (32'(pending_age_q) + pending_drain <= R_BOUND));

  burst_in_time :
  assert property (@(posedge clk_i) !rst_ni || !burst_valid
                   || (32'(burst_age_q) + burst_drain <= R_BOUND));

  data_in_time :
  assert property (@(posedge clk_i) !rst_ni || !data_valid || !u_dut.data_meta_q.last
                   || (32'(data_age_q) + data_drain <= R_BOUND));

  hold_in_time :
  assert property (@(posedge clk_i) !rst_ni || !hold_valid || !u_dut.hold_meta_q.last
                   || (32'(hold_age_q) + hold_drain <= R_BOUND));

  // Every last beat leaves within the budget
  r_bound :
  assert property (@(posedge clk_i) !rst_ni || !s_rvalid || !s_rlast || (32'(out_age) <= R_BOUND));

  // Reachability
  r_wait_cleared :
  cover property (@(posedge clk_i) rst_ni && eligible[0] && blocked_q[0]);

  r_late_reached :
  cover property (@(posedge clk_i) rst_ni && s_rvalid && s_rready_i && s_rlast
                  && (32'(out_age) >= 12));

  r_refused_long :
  cover property (@(posedge clk_i) rst_ni && burst_valid && u_dut.burst_desc_q.error
                  && (32'(u_dut.burst_desc_q.walk.left) >= 8));

endmodule
