// Read trackers, read data buffer (RDB) and the R channel.
//
// A read takes one RDB row for each line half it touches, and its tracker entry
// is numbered after its first row. Refused reads take one row that only holds
// their SLVERR response, and an atomic that owes an R beat takes one row for
// its original value. An entry is picked once its rows are written
// and its same-ID predecessor has been picked, and picked entries stream out in
// pick order, one beat a cycle, so the R order per ID follows the pick order.
// A read's bank request is built in its AR cycle and waits in a two-place
// push stage, so the bank queues load it from registers.

module hs_ingress_rd
  import hs_pkg::*;
  import hs_ingress_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // AR after its skid buffer
    input  logic   ar_valid_i,
    output logic   ar_ready_o,
    input  hs_ar_t ar_i,

    // Atomics that owe an R beat
    input  logic         atom_valid_i,
    output logic         atom_ready_o,
    output hs_rdb_row_t  atom_row_o,
    input  logic         atom_take_i,
    input  hs_atom_rsp_t atom_i,

    // Read request towards a bank queue
    output logic                     push_valid_o,
    output logic    [TAG_BANK_W-1:0] push_bank_o,
    output hs_req_t                  push_req_o,
    input  logic                     push_grant_i,

    // RDB write port
    input logic       rdb_wr_valid_i,
    input hs_rdb_wr_t rdb_wr_i,

    // R channel
    output logic     [S_ID_W-1:0] s_rid_o,
    output hs_data_t              s_rdata_o,
    output logic     [       1:0] s_rresp_o,
    output logic                  s_rlast_o,
    output logic                  s_rvalid_o,
    input  logic                  s_rready_i
);

  `include "hs_assert.svh"

  localparam int unsigned ROWS = NUM_RDB_ROWS;

  typedef struct packed {
    logic [S_ID_W-1:0] id;
    hs_resp_e          resp;
    logic              last;
    logic              zero;
  } beat_meta_t;

  // Rows
  logic [ROWS-1:0] free_q;
  logic [ROWS-1:0] free_d;
  logic [ROWS-1:0] written_q;
  logic [ROWS-1:0] written_d;
  hs_resp_e [ROWS-1:0] resp_q;
  hs_resp_e [ROWS-1:0] resp_d;
  logic [ROWS-1:0] second_q;
  logic [ROWS-1:0] second_d;
  hs_rdb_row_t [ROWS-1:0] owner_q;
  hs_rdb_row_t [ROWS-1:0] owner_d;

  // Tracker entries, one per first row
  logic [ROWS-1:0] valid_q;
  logic [ROWS-1:0] valid_d;
  logic [ROWS-1:0] tail_q;
  logic [ROWS-1:0] tail_d;
  logic [ROWS-1:0] wait_q;
  logic [ROWS-1:0] wait_d;
  logic [ROWS-1:0] active_q;
  logic [ROWS-1:0] active_d;
  logic [ROWS-1:0] two_q;
  logic [ROWS-1:0] two_d;
  logic [ROWS-1:0] second_done_q;
  logic [ROWS-1:0] second_done_d;
  logic [ROWS-1:0][S_ID_W-1:0] id_q;
  logic [ROWS-1:0][S_ID_W-1:0] id_d;
  hs_rdb_row_t [ROWS-1:0] pred_q;
  hs_rdb_row_t [ROWS-1:0] pred_d;

  // Free rows. The lowest and highest free rows are found with log-depth
  // prefix ORs and kept one-hot for the entry writes, because a search loop
  // over the rows becomes a ripple chain in front of every entry register.
  function automatic hs_rdb_row_t encode_row(logic [ROWS-1:0] onehot);
    hs_rdb_row_t row;
    row = '0;
    for (int unsigned i = 0; i < ROWS; i++) begin
      row |= onehot[i] ? hs_rdb_row_t'(i) : '0;
    end
    return row;
  endfunction

  logic [ROWS-1:0] low_onehot;
  logic [ROWS-1:0] high_onehot;
  hs_rdb_row_t low_row;
  hs_rdb_row_t high_row;
  logic any_free;
  logic two_free;

  logic [ROWS-1:0] free_below;
  logic [ROWS-1:0] free_above;

  hs_prefix_or #(
      .WIDTH(ROWS)
  ) u_free_prefix (
      .bits_i (free_q),
      .below_o(free_below),
      .above_o(free_above)
  );

  assign low_onehot = free_q & ~free_below;
  assign high_onehot = free_q & ~free_above;
  assign low_row = encode_row(low_onehot);
  assign high_row = encode_row(high_onehot);
  assign any_free = |free_q;
  assign two_free = |(free_q & ~low_onehot);

  // AR decode
  hs_rd_push_t stage_in;
  hs_rd_push_t stage_out;
  logic stage_in_valid;
  logic stage_in_ready;
  hs_burst_info_t ar_info;
  logic ar_two;
  logic ar_rows_ok;
  logic ar_fire;
  logic atom_fire;

  // AR carries no atomic opcode
  logic unused_ar_atop;
  assign unused_ar_atop = ^ar_i.ax.atop;

  assign ar_info = ar_i.info;
  assign ar_two = !ar_info.refuse && (&ar_info.beats);
  assign ar_rows_ok = ar_two ? two_free : any_free;

  // An atomic owns the allocation port in its cycle, and AR waits. The write
  // side takes the row only together with its last W beat.
  assign atom_ready_o = any_free;
  assign atom_row_o = low_row;
  assign atom_fire = atom_take_i;
  assign stage_in_valid = ar_valid_i && !atom_valid_i && !ar_info.refuse && ar_rows_ok;
  assign ar_ready_o = !atom_valid_i && ar_rows_ok && (ar_info.refuse || stage_in_ready);
  assign ar_fire = ar_valid_i && ar_ready_o;

  // New entry
  logic alloc_fire;
  hs_rd_desc_t alloc_desc;

  assign alloc_fire = atom_fire || ar_fire;

  always_comb begin
    if (atom_valid_i) begin
      alloc_desc.id = atom_i.id;
      alloc_desc.walk.addr = atom_i.offset;
      alloc_desc.walk.size = atom_i.size;
      alloc_desc.walk.burst = BURST_INCR;
      alloc_desc.walk.wrap_mask = '0;
      alloc_desc.walk.left = '0;
      alloc_desc.rows = {low_row, low_row};
      alloc_desc.two = 1'b0;
      alloc_desc.error = atom_i.error;
    end else begin
      alloc_desc.id = ar_i.ax.id;
      alloc_desc.walk.addr = ar_i.ax.addr[OFFSET_W-1:0];
      alloc_desc.walk.size = ar_i.ax.size;
      alloc_desc.walk.burst = ar_i.ax.burst;
      alloc_desc.walk.wrap_mask = ar_info.wrap_mask;
      alloc_desc.walk.left = ar_i.ax.len;
      alloc_desc.rows[0] = low_row;
      alloc_desc.rows[1] = ar_two ? high_row : low_row;
      alloc_desc.two = ar_two;
      alloc_desc.error = ar_info.refuse;
    end
  end

  // Push stage. The skid takes a read whenever its second place is empty, so
  // AR never waits on the bank grant, and a read can enter in every cycle.
  always_comb begin
    stage_in = '0;
    stage_in.bank = ar_i.ax.addr[OFFSET_W+:TAG_BANK_W];
    stage_in.req.op = OP_READ;
    stage_in.req.line = ar_i.ax.addr[ADDR_W-1:OFFSET_W];
    stage_in.req.offset = ar_i.ax.addr[OFFSET_W-1:0];
    stage_in.req.beats = ar_info.beats;
    stage_in.req.rdb_row = alloc_desc.rows;
    stage_in.req.pc = ar_i.ax.user[PC_W-1:0];
    stage_in.req.part = ar_i.ax.user[PC_W+:PART_W];
  end

  hs_ingress_skid #(
      .WIDTH     ($bits(hs_rd_push_t)),
      .HELD_OFFER(1'b0)
  ) u_push_stage (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .enable_i   (1'b1),
      .in_valid_i (stage_in_valid),
      .in_ready_o (stage_in_ready),
      .in_data_i  (stage_in),
      .out_valid_o(push_valid_o),
      .out_ready_i(push_grant_i),
      .out_data_o (stage_out)
  );

  assign push_req_o  = stage_out.req;
  assign push_bank_o = stage_out.bank;

  // Newest outstanding entry of the same ID. Both requesters are matched
  // side by side and the atomic's valid picks late, because it comes from
  // the write side's walk. At most one entry per ID is the tail, so the index
  // is an OR of the matching rows rather than a priority search.
  logic [ROWS-1:0] ar_tail_match;
  logic [ROWS-1:0] atom_tail_match;
  logic [ROWS-1:0] tail_match;
  logic has_pred;
  hs_rdb_row_t pred_index;
  logic pick_fire;
  logic pick_valid;
  hs_rdb_row_t pick_index;

  always_comb begin
    for (int e = 0; e < ROWS; e++) begin
      ar_tail_match[e]   = valid_q[e] && tail_q[e] && (id_q[e] == ar_i.ax.id);
      atom_tail_match[e] = valid_q[e] && tail_q[e] && (id_q[e] == atom_i.id);
    end
  end

  assign tail_match = atom_valid_i ? atom_tail_match : ar_tail_match;

  always_comb begin
    pred_index = '0;
    for (int e = 0; e < ROWS; e++) begin
      pred_index |= tail_match[e] ? hs_rdb_row_t'(e) : '0;
    end
  end

  // A predecessor already picked is ahead in the R pipeline. One picked in
  // this cycle still counts, and its successors are released next cycle.
  assign has_pred = |(tail_match & ~active_q);

  // Pick
  logic [ROWS-1:0] rows_ready;
  logic [ROWS-1:0] eligible;
  logic pending_valid_q;
  logic pending_valid_d;
  logic picked_q;
  hs_rdb_row_t pending_entry_q;
  hs_rdb_row_t pending_entry_d;
  hs_rd_desc_t pending_desc;
  logic pending_take;

  assign rows_ready = written_q & (~two_q | second_done_q);
  assign eligible   = valid_q & rows_ready & ~wait_q & ~active_q;
  assign pick_fire  = pick_valid && (!pending_valid_q || pending_take);

  logic [ROWS-1:0] pick_onehot;

  hs_rr_arb #(
      .NUM_REQ(ROWS)
  ) u_pick (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (eligible),
      .take_i (pick_fire),
      .valid_o(pick_valid),
      .idx_o  (pick_index)
  );

  always_comb begin
    for (int unsigned e = 0; e < ROWS; e++) begin
      pick_onehot[e] = (pick_index == hs_rdb_row_t'(e));
    end
  end

  // Descriptors, read when the entry is picked
  logic [$bits(hs_rd_desc_t)-1:0] desc_rdata;

  hs_ram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH($bits(hs_rd_desc_t))
  ) u_desc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (pick_fire),
      .raddr_i(pick_index),
      .rdata_o(desc_rdata),
      .we_i   (alloc_fire),
      .waddr_i(low_row),
      .wdata_i(alloc_desc)
  );

  assign pending_desc = hs_rd_desc_t'(desc_rdata);

  // Beat walk. The pending descriptor issues its first beat itself when no
  // burst is in progress, so a burst that is ready starts a cycle earlier.
  logic burst_valid_q;
  logic burst_valid_d;
  hs_rd_desc_t burst_desc_q;
  hs_rd_desc_t burst_desc_d;
  hs_rdb_row_t burst_entry_q;
  hs_rdb_row_t burst_entry_d;
  hs_rd_desc_t source_desc;
  hs_rdb_row_t source_entry;
  logic source_valid;
  logic room;
  logic issue;
  logic beat_half;
  logic beat_last;
  hs_rdb_row_t beat_row;
  logic retire;

  assign source_valid = burst_valid_q || pending_valid_q;
  assign source_desc = burst_valid_q ? burst_desc_q : pending_desc;
  assign source_entry = burst_valid_q ? burst_entry_q : pending_entry_q;
  assign beat_half = source_desc.walk.addr[OFFSET_W-1];
  assign beat_row = source_desc.rows[beat_half];
  assign beat_last = (source_desc.walk.left == '0);
  assign issue = source_valid && room;
  assign pending_take = issue && !burst_valid_q;
  assign retire = issue && beat_last;

  always_comb begin
    burst_valid_d = burst_valid_q;
    burst_desc_d  = burst_desc_q;
    burst_entry_d = burst_entry_q;
    if (issue) begin
      burst_valid_d = !beat_last;
      burst_desc_d = source_desc;
      burst_desc_d.walk.addr = beat_next(
        source_desc.walk.addr,
        source_desc.walk.size,
        source_desc.walk.burst,
        source_desc.walk.wrap_mask
      );
      burst_desc_d.walk.left = source_desc.walk.left - 1'b1;
      burst_entry_d = source_entry;
    end
  end

  always_comb begin
    pending_valid_d = pending_valid_q;
    pending_entry_d = pending_entry_q;
    if (pick_fire) begin
      pending_valid_d = 1'b1;
      pending_entry_d = pick_index;
    end else if (pending_take) begin
      pending_valid_d = 1'b0;
    end
  end

  // Entry and row state
  always_comb begin
    free_d = free_q;
    written_d = written_q;
    resp_d = resp_q;
    second_d = second_q;
    owner_d = owner_q;
    valid_d = valid_q;
    tail_d = tail_q;
    wait_d = wait_q;
    active_d = active_q;
    two_d = two_q;
    second_done_d = second_done_q;
    id_d = id_q;
    pred_d = pred_q;

    if (alloc_fire) begin
      tail_d = tail_q & ~tail_match;
      for (int e = 0; e < ROWS; e++) begin
        if (low_onehot[e]) begin
          free_d[e] = 1'b0;
          valid_d[e] = 1'b1;
          tail_d[e] = 1'b1;
          wait_d[e] = has_pred;
          pred_d[e] = pred_index;
          active_d[e] = 1'b0;
          two_d[e] = alloc_desc.two;
          second_done_d[e] = 1'b0;
          id_d[e] = alloc_desc.id;
        end
        if (alloc_desc.two && high_onehot[e]) begin
          free_d[e]   = 1'b0;
          second_d[e] = 1'b1;
          owner_d[e]  = low_row;
        end
        if (alloc_desc.error && low_onehot[e]) begin
          written_d[e] = 1'b1;
          resp_d[e] = RESP_SLVERR;
        end
      end
    end

    if (rdb_wr_valid_i) begin
      written_d[rdb_wr_i.row] = 1'b1;
      resp_d[rdb_wr_i.row] = rdb_wr_i.resp;
      if (second_q[rdb_wr_i.row]) begin
        second_done_d[owner_q[rdb_wr_i.row]] = 1'b1;
      end
    end

    // Successors may be picked once their predecessor is. They are released
    // in the cycle after the pick, from the pending entry's number, so that
    // the pick does not run on into the 128 compares.
    if (pick_fire) begin
      active_d = active_d | pick_onehot;
    end
    if (picked_q) begin
      for (int e = 0; e < ROWS; e++) begin
        if (wait_q[e] && (pred_q[e] == pending_entry_q)) begin
          wait_d[e] = 1'b0;
        end
      end
    end

    if (retire) begin
      valid_d[source_entry] = 1'b0;
      active_d[source_entry] = 1'b0;
      free_d[source_entry] = 1'b1;
      written_d[source_entry] = 1'b0;
      if (source_desc.two) begin
        free_d[source_desc.rows[1]] = 1'b1;
        written_d[source_desc.rows[1]] = 1'b0;
        second_d[source_desc.rows[1]] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
      written_q <= '0;
      resp_q <= '0;
      second_q <= '0;
      owner_q <= '0;
      valid_q <= '0;
      tail_q <= '0;
      wait_q <= '0;
      active_q <= '0;
      two_q <= '0;
      second_done_q <= '0;
      id_q <= '0;
      pred_q <= '0;
      pending_valid_q <= 1'b0;
      pending_entry_q <= '0;
      picked_q <= 1'b0;
      burst_valid_q <= 1'b0;
      burst_entry_q <= '0;
    end else begin
      free_q <= free_d;
      written_q <= written_d;
      resp_q <= resp_d;
      second_q <= second_d;
      owner_q <= owner_d;
      valid_q <= valid_d;
      tail_q <= tail_d;
      wait_q <= wait_d;
      active_q <= active_d;
      two_q <= two_d;
      second_done_q <= second_done_d;
      id_q <= id_d;
      pred_q <= pred_d;
      pending_valid_q <= pending_valid_d;
      pending_entry_q <= pending_entry_d;
      picked_q <= pick_fire;
      burst_valid_q <= burst_valid_d;
      burst_entry_q <= burst_entry_d;
    end
  end

  always_ff @(posedge clk_i) begin
    burst_desc_q <= burst_desc_d;
  end

  // RDB
  hs_data_t rdb_rdata;

  hs_ram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH(DATA_W)
  ) u_rdb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (issue && !source_desc.error),
      .raddr_i(beat_row),
      .rdata_o(rdb_rdata),
      .we_i   (rdb_wr_valid_i),
      .waddr_i(rdb_wr_i.row),
      .wdata_i(rdb_wr_i.data)
  );

  // Output buffer. The RDB output register is the first place and holds its
  // beat while R stalls. A new read moves that beat to the second place first,
  // so a beat is issued whenever one place is free, without looking at RREADY.
  logic data_valid_q;
  logic data_valid_d;
  beat_meta_t data_meta_q;
  beat_meta_t data_meta_d;
  logic hold_valid_q;
  logic hold_valid_d;
  beat_meta_t hold_meta_q;
  beat_meta_t hold_meta_d;
  hs_data_t hold_data_q;
  hs_data_t hold_data_d;
  beat_meta_t out_meta;
  hs_data_t out_data;
  logic out_fire;

  assign room = !(hold_valid_q && data_valid_q);
  assign s_rvalid_o = hold_valid_q || data_valid_q;
  assign out_fire = s_rvalid_o && s_rready_i;
  assign out_meta = hold_valid_q ? hold_meta_q : data_meta_q;
  assign out_data = hold_valid_q ? hold_data_q : rdb_rdata;

  always_comb begin
    data_valid_d = data_valid_q;
    data_meta_d  = data_meta_q;
    hold_valid_d = hold_valid_q;
    hold_meta_d  = hold_meta_q;
    hold_data_d  = hold_data_q;
    if (hold_valid_q) begin
      if (out_fire) begin
        hold_valid_d = 1'b0;
      end
      if (issue) begin
        data_valid_d = 1'b1;
      end
    end else if (data_valid_q) begin
      if (out_fire) begin
        data_valid_d = issue;
      end else if (issue) begin
        hold_valid_d = 1'b1;
        hold_meta_d  = data_meta_q;
        hold_data_d  = rdb_rdata;
      end
    end else begin
      data_valid_d = issue;
    end
    if (issue) begin
      data_meta_d.id   = source_desc.id;
      data_meta_d.resp = resp_q[beat_row];
      data_meta_d.last = beat_last;
      data_meta_d.zero = source_desc.error;
    end
  end

  // The beat's ID, response and last flag are reset too, so R's control
  // outputs are known from reset on even while RVALID is low.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_valid_q <= 1'b0;
      hold_valid_q <= 1'b0;
      data_meta_q  <= '0;
      hold_meta_q  <= '0;
    end else begin
      data_valid_q <= data_valid_d;
      hold_valid_q <= hold_valid_d;
      data_meta_q  <= data_meta_d;
      hold_meta_q  <= hold_meta_d;
    end
  end

  always_ff @(posedge clk_i) begin
    hold_data_q <= hold_data_d;
  end

  assign s_rid_o   = out_meta.id;
  assign s_rresp_o = out_meta.resp;
  assign s_rlast_o = out_meta.last;
  assign s_rdata_o = out_meta.zero ? '0 : out_data;

`ifndef HS_NO_ASSERT
  // R handshake
  logic [S_ID_W+2+1+DATA_W-1:0] r_payload;
  assign r_payload = {s_rid_o, s_rresp_o, s_rlast_o, s_rdata_o};

  `HS_ASSERT(r_held, s_rvalid_o && !s_rready_i |=> s_rvalid_o && $stable(r_payload))
  `HS_ASSERT_KNOWN(r_valid_known, s_rvalid_o)
  `HS_ASSERT_KNOWN(push_valid_known, push_valid_o)

  // Rows and entries
  `HS_ASSERT(alloc_row_free, alloc_fire |-> free_q[low_row])
  `HS_ASSERT(atom_take_offered, atom_take_i |-> atom_valid_i && any_free)
  `HS_ASSERT(alloc_second_free,
             alloc_fire && alloc_desc.two |-> free_q[high_row] && (high_row != low_row))
  `HS_ASSERT(one_tail_per_id, alloc_fire |-> $onehot0(tail_match))
  `HS_ASSERT(retire_entry_held,
             retire |-> valid_q[source_entry] && active_q[source_entry] && !free_q[source_entry])
  `HS_ASSERT(
      retire_second_held,
      retire && source_desc.two |-> !free_q[source_desc.rows[1]] && second_q[source_desc.rows[1]])
  `HS_ASSERT(rdb_write_held_row,
             rdb_wr_valid_i |-> !free_q[rdb_wr_i.row] && !written_q[rdb_wr_i.row])
  `HS_ASSERT(pick_eligible, pick_fire |-> eligible[pick_index])

  // The burst fields that came with AR agree with its payload
  hs_burst_info_t ar_check;
  assign ar_check = burst_decode(
      ar_i.ax.addr[OFFSET_W-1:0], ar_i.ax.len, ar_i.ax.size, ar_i.ax.burst
  );
  `HS_ASSERT(ar_info_decoded, ar_valid_i |-> (ar_info == ar_check))

  // A read waiting for its bank owns its entry, and none of its rows is
  // written before the tag pipeline has it
  `HS_ASSERT(stage_takes_ar, stage_in_valid && stage_in_ready |-> ar_fire && !ar_info.refuse)
  `HS_ASSERT(stage_entry_held,
             push_valid_o |-> valid_q[push_req_o.rdb_row[0]] && !active_q[push_req_o.rdb_row[0]])
  `HS_ASSERT(
      stage_rows_unwritten,
      push_valid_o |-> !written_q[push_req_o.rdb_row[0]] && !written_q[push_req_o.rdb_row[1]])
  `HS_ASSERT_KNOWN(rdb_write_known, rdb_wr_valid_i)

  // Order chains
  for (genvar e = 0; e < ROWS; e++) begin : g_chain
    logic pred_ok;
    assign pred_ok = valid_q[pred_q[e]] &&
        (!active_q[pred_q[e]] || (picked_q && pending_entry_q == pred_q[e])) &&
        (32'(pred_q[e]) != e) && (id_q[pred_q[e]] == id_q[e]);

    `HS_ASSERT(pred_outstanding, valid_q[e] && wait_q[e] |-> pred_ok)
    `HS_ASSERT(entry_owns_row, valid_q[e] |-> !free_q[e])
    `HS_ASSERT(second_owner_valid, second_q[e] |-> valid_q[owner_q[e]] && two_q[owner_q[e]])
  end
`endif

endmodule
