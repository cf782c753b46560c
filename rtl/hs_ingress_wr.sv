// Write slots, write data buffer (WDB) and the B channel.
//
// An AW takes a write slot, and its W beats are merged on the line's byte lanes
// into a 64-byte assembly register. The last beat writes both line halves into
// the WDB and pushes the request. Refused bursts and atomics and writes
// without strobes are answered here. An accepted atomic takes its RDB row, if
// it returns data, in the cycle its request is pushed. B goes out once the
// slot's response is in and its same-ID predecessor has sent B.

module hs_ingress_wr
  import hs_pkg::*;
  import hs_ingress_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // AW and W after their skid buffers
    input  logic   aw_valid_i,
    output logic   aw_ready_o,
    input  hs_ax_t aw_i,
    input  logic   w_valid_i,
    output logic   w_ready_o,
    input  hs_w_t  w_i,

    // Atomics that owe an R beat
    output logic         atom_valid_o,
    input  logic         atom_ready_i,
    input  hs_rdb_row_t  atom_row_i,
    output logic         atom_take_o,
    output hs_atom_rsp_t atom_o,

    // Write request towards a bank queue
    output logic                     push_valid_o,
    output logic    [TAG_BANK_W-1:0] push_bank_o,
    output hs_req_t                  push_req_o,
    input  logic                     push_grant_i,

    // Write responses
    input logic      [BRESP_SOURCES-1:0] bresp_valid_i,
    input hs_bresp_t [BRESP_SOURCES-1:0] bresp_i,

    // WDB read port, data two cycles after the request
    input  logic         wdb_rd_valid_i,
    input  hs_wdb_rd_t   wdb_rd_i,
    output hs_wdb_data_t wdb_rd_data_o,

    // B channel
    output logic [S_ID_W-1:0] s_bid_o,
    output logic [       1:0] s_bresp_o,
    output logic              s_bvalid_o,
    input  logic              s_bready_i
);

  `include "hs_assert.svh"

  localparam int unsigned SLOTS = NUM_WSLOTS;

  // Slots
  logic [SLOTS-1:0] free_q;
  logic [SLOTS-1:0] free_d;
  logic [SLOTS-1:0] tail_q;
  logic [SLOTS-1:0] tail_d;
  logic [SLOTS-1:0] wait_q;
  logic [SLOTS-1:0] wait_d;
  logic [SLOTS-1:0] done_q;
  logic [SLOTS-1:0] done_d;
  logic [SLOTS-1:0] pushed_q;
  logic [SLOTS-1:0] pushed_d;
  hs_resp_e [SLOTS-1:0] resp_q;
  hs_resp_e [SLOTS-1:0] resp_d;
  logic [SLOTS-1:0][S_ID_W-1:0] id_q;
  logic [SLOTS-1:0][S_ID_W-1:0] id_d;
  hs_wslot_t [SLOTS-1:0] pred_q;
  hs_wslot_t [SLOTS-1:0] pred_d;

  // Write being assembled
  logic current_valid_q;
  logic current_valid_d;
  hs_wslot_t current_slot_q;
  hs_wslot_t current_slot_d;
  hs_walk_t current_walk_q;
  hs_walk_t current_walk_d;
  logic current_first_q;
  logic current_first_d;
  logic current_refuse_q;
  logic current_refuse_d;
  hs_atom_t current_atom_q;
  hs_atom_t current_atom_d;
  hs_ax_t current_aw_q;
  hs_ax_t current_aw_d;
  hs_data_t [BEATS_PER_LINE-1:0] assembly_data_q;
  hs_data_t [BEATS_PER_LINE-1:0] assembly_data_d;
  hs_strb_t [BEATS_PER_LINE-1:0] assembly_strb_q;
  hs_strb_t [BEATS_PER_LINE-1:0] assembly_strb_d;
  logic assembly_any_q;
  logic assembly_any_d;

  // Free slot
  hs_wslot_t alloc_slot;

  always_comb begin
    alloc_slot = '0;
    for (int i = SLOTS - 1; i >= 0; i--) begin
      if (free_q[i]) begin
        alloc_slot = hs_wslot_t'(i);
      end
    end
  end

  // W beat merge
  logic beat_half;
  logic beat_last;
  hs_data_t [BEATS_PER_LINE-1:0] merged_data;
  hs_strb_t [BEATS_PER_LINE-1:0] merged_strb;
  logic any_strobe;
  logic full_line;
  logic atomic;
  logic self_answer;
  logic owes_r;
  logic r_ok;
  logic last_ok;
  logic w_fire;
  logic aw_fire;
  logic finish;
  logic wdb_write;

  // The beat count of AW ends the burst, and WLAST is only checked against it
  logic unused_w_last;
  assign unused_w_last = w_i.last;

  assign beat_half = current_walk_q.addr[OFFSET_W-1];
  assign beat_last = (current_walk_q.left == '0);
  assign atomic = (current_atom_q.kind != ATOM_NONE);

  // Bytes without a strobe are left as they were, the strobes mark them. An
  // atomic's operand is taken from its lanes whatever the strobes say.
  always_comb begin
    for (int h = 0; h < BEATS_PER_LINE; h++) begin
      merged_data[h] = assembly_data_q[h];
      merged_strb[h] = current_first_q ? '0 : assembly_strb_q[h];
      if (h == 32'(beat_half)) begin
        for (int b = 0; b < BEAT_BYTES; b++) begin
          if (w_i.strb[b] || atomic) begin
            merged_data[h][8*b+:8] = w_i.data[8*b+:8];
          end
        end
        merged_strb[h] = merged_strb[h] | w_i.strb;
      end
    end
  end

  assign any_strobe = (assembly_any_q && !current_first_q) || (|w_i.strb);
  assign full_line = &merged_strb;

  // Refused bursts and atomics and empty writes never reach the tag pipeline
  assign self_answer = current_refuse_q || (!atomic && !any_strobe);
  assign owes_r = atom_returns_data(current_atom_q.kind);
  assign r_ok = !owes_r || atom_ready_i;
  assign last_ok = r_ok && (self_answer || push_grant_i);
  assign w_ready_o = current_valid_q && (!beat_last || last_ok);
  assign w_fire = w_valid_i && w_ready_o;
  assign finish = w_fire && beat_last;

  // Only a write that goes to the tag pipeline fills the WDB, and its last
  // beat waits for the push grant alone. The enable is built from that
  // directly to keep the atomic's R-side ready out of the macro's write path.
  assign wdb_write = current_valid_q && w_valid_i && beat_last && !self_answer && push_grant_i
      && r_ok;

  assign push_valid_o = current_valid_q && w_valid_i && beat_last && !self_answer && r_ok;
  assign atom_valid_o = current_valid_q && w_valid_i && beat_last && owes_r;
  assign atom_take_o = finish && owes_r;
  assign atom_o.id = current_aw_q.id;
  assign atom_o.offset = current_aw_q.addr[OFFSET_W-1:0];
  assign atom_o.size = current_aw_q.size;
  assign atom_o.error = current_refuse_q;

  // An accepted atomic lies in one line half and owns the RDB row taken with it
  always_comb begin
    push_req_o = '0;
    push_req_o.op = atomic ? OP_ATOMIC : OP_WRITE;
    push_req_o.line = current_aw_q.addr[ADDR_W-1:OFFSET_W];
    push_req_o.offset = current_aw_q.addr[OFFSET_W-1:0];
    for (int h = 0; h < BEATS_PER_LINE; h++) begin
      push_req_o.beats[h] = atomic ? (h == 32'(beat_half)) : (|merged_strb[h]);
    end
    push_req_o.rdb_row = {BEATS_PER_LINE{atom_row_i}};
    push_req_o.wslot = current_slot_q;
    push_req_o.full_line = full_line && !atomic;
    push_req_o.pc = current_aw_q.user[PC_W-1:0];
    push_req_o.part = current_aw_q.user[PC_W+:PART_W];
    push_req_o.atomic =
        atom_operation(current_atom_q, current_aw_q.addr[BEAT_OFFSET_W-1:0], current_aw_q.size);
  end

  assign push_bank_o = current_aw_q.addr[OFFSET_W+:TAG_BANK_W];

  // AW waits for a free slot and for the previous write's last beat
  hs_burst_info_t aw_info;
  logic unused_aw_beats;

  // The halves a write touches follow from its strobes
  assign unused_aw_beats = ^aw_info.beats;

  assign aw_info = burst_decode(aw_i.addr[OFFSET_W-1:0], aw_i.len, aw_i.size, aw_i.burst);
  assign aw_ready_o = (|free_q) && (!current_valid_q || finish);
  assign aw_fire = aw_valid_i && aw_ready_o;

  always_comb begin
    current_valid_d = current_valid_q;
    current_slot_d = current_slot_q;
    current_walk_d = current_walk_q;
    current_first_d = current_first_q;
    current_refuse_d = current_refuse_q;
    current_atom_d = current_atom_q;
    current_aw_d = current_aw_q;
    assembly_data_d = assembly_data_q;
    assembly_strb_d = assembly_strb_q;
    assembly_any_d = assembly_any_q;
    if (w_fire) begin
      current_walk_d.addr = beat_next(current_walk_q.addr, current_walk_q.size,
                                      current_walk_q.burst, current_walk_q.wrap_mask);
      current_walk_d.left = current_walk_q.left - 1'b1;
      current_first_d = 1'b0;
      assembly_data_d = merged_data;
      assembly_strb_d = merged_strb;
      assembly_any_d = any_strobe;
      if (beat_last) begin
        current_valid_d = 1'b0;
      end
    end
    if (aw_fire) begin
      current_valid_d = 1'b1;
      current_slot_d = alloc_slot;
      current_walk_d.addr = aw_i.addr[OFFSET_W-1:0];
      current_walk_d.size = aw_i.size;
      current_walk_d.burst = aw_i.burst;
      current_walk_d.wrap_mask = aw_info.wrap_mask;
      current_walk_d.left = aw_i.len;
      current_first_d = 1'b1;
      current_atom_d = atom_decode(aw_i.atop);
      current_refuse_d = (current_atom_d.kind == ATOM_NONE) ? aw_info.refuse : atom_refuse(
          current_atom_d.kind, aw_i.addr[OFFSET_W-1:0], aw_i.len, aw_i.size, aw_i.burst);
      current_aw_d = aw_i;
    end
  end

  // WDB, one RAM per line half so that the last beat writes both at once. The
  // read request is registered in front of the RAMs, because in the full build
  // the data array's grant logic would otherwise run into the macro selects.
  hs_wdb_data_t [BEATS_PER_LINE-1:0] wdb_rdata;
  logic                              wdb_rd_valid_q;
  hs_wdb_rd_t                        wdb_rd_q;
  logic         [        BEAT_W-1:0] wdb_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wdb_rd_valid_q <= 1'b0;
      wdb_rd_q       <= '0;
    end else begin
      wdb_rd_valid_q <= wdb_rd_valid_i;
      if (wdb_rd_valid_i) begin
        wdb_rd_q <= wdb_rd_i;
      end
    end
  end

  for (genvar h = 0; h < BEATS_PER_LINE; h++) begin : g_wdb
    hs_wdb_data_t wdb_wdata;
    assign wdb_wdata.data = merged_data[h];
    assign wdb_wdata.strb = merged_strb[h];

    hs_ram_1r1w #(
        .DEPTH(SLOTS),
        .WIDTH($bits(hs_wdb_data_t))
    ) u_wdb (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .re_i   (wdb_rd_valid_q && (wdb_rd_q.beat == BEAT_W'(h))),
        .raddr_i(wdb_rd_q.slot),
        .rdata_o(wdb_rdata[h]),
        .we_i   (wdb_write),
        .waddr_i(current_slot_q),
        .wdata_i(wdb_wdata)
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wdb_beat_q <= '0;
    end else if (wdb_rd_valid_q) begin
      wdb_beat_q <= wdb_rd_q.beat;
    end
  end

  assign wdb_rd_data_o = wdb_rdata[wdb_beat_q];

  // Newest outstanding slot of the same ID
  logic [SLOTS-1:0] tail_match;
  hs_wslot_t pred_index;
  logic has_pred;
  logic b_pick_valid;
  hs_wslot_t b_pick_index;
  logic b_fire;

  always_comb begin
    pred_index = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      tail_match[s] = !free_q[s] && tail_q[s] && (id_q[s] == aw_i.id);
      if (tail_match[s]) begin
        pred_index = hs_wslot_t'(s);
      end
    end
  end

  // A predecessor sending B in this cycle is already in the B buffer
  assign has_pred = (|tail_match) && !(b_fire && (b_pick_index == pred_index));

  // B pick
  logic [SLOTS-1:0] b_eligible;
  logic b_in_ready;

  assign b_eligible = ~free_q & done_q & ~wait_q;
  assign b_fire = b_pick_valid && b_in_ready;

  hs_rr_arb #(
      .NUM_REQ(SLOTS)
  ) u_b_pick (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (b_eligible),
      .take_i (b_fire),
      .valid_o(b_pick_valid),
      .idx_o  (b_pick_index)
  );

  // The pick may change while the buffer is full
  hs_ingress_skid #(
      .WIDTH     (S_ID_W + 2),
      .HELD_OFFER(1'b0)
  ) u_b_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .enable_i   (1'b1),
      .in_valid_i (b_pick_valid),
      .in_ready_o (b_in_ready),
      .in_data_i  ({id_q[b_pick_index], resp_q[b_pick_index]}),
      .out_valid_o(s_bvalid_o),
      .out_ready_i(s_bready_i),
      .out_data_o ({s_bid_o, s_bresp_o})
  );

  // Slot state
  always_comb begin
    free_d = free_q;
    tail_d = tail_q;
    wait_d = wait_q;
    done_d = done_q;
    pushed_d = pushed_q;
    resp_d = resp_q;
    id_d = id_q;
    pred_d = pred_q;

    if (aw_fire) begin
      tail_d = tail_q & ~tail_match;
      free_d[alloc_slot] = 1'b0;
      tail_d[alloc_slot] = 1'b1;
      wait_d[alloc_slot] = has_pred;
      pred_d[alloc_slot] = pred_index;
      done_d[alloc_slot] = 1'b0;
      pushed_d[alloc_slot] = 1'b0;
      id_d[alloc_slot] = aw_i.id;
    end

    if (finish) begin
      if (self_answer) begin
        done_d[current_slot_q] = 1'b1;
        resp_d[current_slot_q] = current_refuse_q ? RESP_SLVERR : RESP_OKAY;
      end else begin
        pushed_d[current_slot_q] = 1'b1;
      end
    end

    for (int p = 0; p < BRESP_SOURCES; p++) begin
      if (bresp_valid_i[p]) begin
        done_d[bresp_i[p].slot] = 1'b1;
        resp_d[bresp_i[p].slot] = bresp_i[p].resp;
      end
    end

    if (b_fire) begin
      free_d[b_pick_index] = 1'b1;
      for (int s = 0; s < SLOTS; s++) begin
        if (wait_q[s] && (pred_q[s] == b_pick_index)) begin
          wait_d[s] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
      tail_q <= '0;
      wait_q <= '0;
      done_q <= '0;
      pushed_q <= '0;
      resp_q <= '0;
      id_q <= '0;
      pred_q <= '0;
      current_valid_q <= 1'b0;
      current_slot_q <= '0;
      current_walk_q <= '0;
      current_first_q <= 1'b0;
      current_refuse_q <= 1'b0;
      current_atom_q <= '0;
      current_aw_q <= '0;
      assembly_any_q <= 1'b0;
    end else begin
      free_q <= free_d;
      tail_q <= tail_d;
      wait_q <= wait_d;
      done_q <= done_d;
      pushed_q <= pushed_d;
      resp_q <= resp_d;
      id_q <= id_d;
      pred_q <= pred_d;
      current_valid_q <= current_valid_d;
      current_slot_q <= current_slot_d;
      current_walk_q <= current_walk_d;
      current_first_q <= current_first_d;
      current_refuse_q <= current_refuse_d;
      current_atom_q <= current_atom_d;
      current_aw_q <= current_aw_d;
      assembly_any_q <= assembly_any_d;
    end
  end

  always_ff @(posedge clk_i) begin
    assembly_data_q <= assembly_data_d;
    assembly_strb_q <= assembly_strb_d;
  end

`ifndef HS_NO_ASSERT
  // Handshakes and slots
  `HS_ASSERT(w_last_matches_len, w_fire |-> (w_i.last == beat_last))
  `HS_ASSERT(alloc_slot_free, aw_fire |-> free_q[alloc_slot])
  `HS_ASSERT(b_slot_held, b_fire |-> !free_q[b_pick_index] && done_q[b_pick_index])
  `HS_ASSERT(one_tail_per_id, aw_fire |-> $onehot0(tail_match))
  `HS_ASSERT(wdb_read_pushed_slot,
             wdb_rd_valid_i |-> !free_q[wdb_rd_i.slot] && pushed_q[wdb_rd_i.slot])
  `HS_ASSERT_KNOWN(push_valid_known, push_valid_o)
  `HS_ASSERT_KNOWN(atom_valid_known, atom_valid_o)
  `HS_ASSERT(wdb_write_on_finish, wdb_write == (finish && !self_answer))
  `HS_ASSERT(atom_take_has_row, atom_take_o |-> atom_ready_i)
  `HS_ASSERT(atom_one_beat, current_valid_q && atomic && !current_refuse_q |-> beat_last)

  for (genvar p = 0; p < BRESP_SOURCES; p++) begin : g_bresp
    hs_wslot_t slot;
    logic awaited;
    assign slot = bresp_i[p].slot;
    assign awaited = !free_q[slot] && pushed_q[slot] && !done_q[slot];

    `HS_ASSERT(bresp_for_pushed_slot, bresp_valid_i[p] |-> awaited)
    for (genvar q = p + 1; q < BRESP_SOURCES; q++) begin : g_pair
      `HS_ASSERT(bresp_slots_distinct,
                 bresp_valid_i[p] && bresp_valid_i[q] |-> slot != bresp_i[q].slot)
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_chain
    logic pred_ok;
    logic assembling;
    assign pred_ok = !free_q[pred_q[s]] && (id_q[pred_q[s]] == id_q[s]) && (32'(pred_q[s]) != s);
    assign assembling = current_valid_q && (current_slot_q == hs_wslot_t'(s));

    `HS_ASSERT(pred_outstanding, !free_q[s] && wait_q[s] |-> pred_ok)
    `HS_ASSERT(done_after_last_beat, !free_q[s] && done_q[s] |-> !assembling)
  end
`endif

endmodule
