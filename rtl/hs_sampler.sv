// Sampler of one policy
//
// A request reads the sampler set's tags and LRU positions, the next cycle
// matches the partial tag, writes the updated row back and reads the payload of
// the hit entry or of the LRU entry it replaces. In the third cycle the stored
// indices and y_out of that entry give the counter updates of the training
// rule, and the new payload is written. Requests must be two cycles apart.

module hs_sampler
  import hs_pkg::*;
#(
    parameter int unsigned WAYS = 20
) (
    input logic           clk_i,
    input logic           rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    input hs_policy_cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic                     clear_i,
    input logic [SAMPLER_SET_W-1:0] clear_set_i,

    input logic                             req_i,
    input logic         [SAMPLER_SET_W-1:0] req_set_i,
    input logic         [SAMPLER_TAG_W-1:0] req_tag_i,
    input hs_yout_t                         req_yout_i,
    input hs_feat_idx_t [   NUM_HASHED-1:0] req_idx_i,
    input logic         [   PC_TABLE_W-1:0] req_pc_row_i,

    output logic                          upd_valid_o,
    output logic         [NUM_HASHED-1:0] upd_inc_o,
    output logic         [NUM_HASHED-1:0] upd_hashed_en_o,
    output logic         [NUM_PCFEAT-1:0] upd_pc_en_o,
    output hs_feat_idx_t [NUM_HASHED-1:0] upd_idx_o,
    output logic         [PC_TABLE_W-1:0] upd_pc_row_o
);

  `include "hs_assert.svh"

  localparam int unsigned WAY_IDX_W = $clog2(WAYS);
  localparam int unsigned SLOTS = SAMPLER_SETS * WAYS;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned MAG_W = YOUT_W + 1;
  localparam logic [SAMPLER_WAY_W-1:0] POS_LRU = SAMPLER_WAY_W'(WAYS - 1);

  typedef struct packed {
    logic                     valid;
    logic [SAMPLER_TAG_W-1:0] tag;
    logic [SAMPLER_WAY_W-1:0] pos;
  } entry_t;

  typedef struct packed {
    logic [PC_TABLE_W-1:0]         pc_row;
    hs_yout_t                      yout;
    hs_feat_idx_t [NUM_HASHED-1:0] idx;
  } payload_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);
  localparam int unsigned PAYLOAD_W = $bits(payload_t);

  // Match stage registers
  logic                         match_q;
  logic     [SAMPLER_SET_W-1:0] match_set_q;
  logic     [SAMPLER_TAG_W-1:0] match_tag_q;
  logic                         match_insert_q;
  payload_t                     match_new_q;

  // Train stage registers
  logic                         train_q;
  logic                         train_hit_q;
  logic     [SAMPLER_WAY_W-1:0] train_pos_q;
  logic                         fill_q;
  logic     [       SLOT_W-1:0] fill_slot_q;
  payload_t                     fill_payload_q;

  entry_t   [         WAYS-1:0] tag_rdata;
  entry_t   [         WAYS-1:0] tag_wdata;
  entry_t   [         WAYS-1:0] clear_row;
  logic                         tag_req;
  logic                         tag_we;
  logic     [SAMPLER_SET_W-1:0] tag_addr;

  logic     [         WAYS-1:0] hit_vec;
  logic     [         WAYS-1:0] lru_vec;
  logic                         hit;
  logic                         insert;
  logic                         victim_valid;
  logic     [SAMPLER_WAY_W-1:0] hit_pos;
  logic     [    WAY_IDX_W-1:0] hit_way;
  logic     [    WAY_IDX_W-1:0] lru_way;
  logic     [    WAY_IDX_W-1:0] move_way;
  logic     [       SLOT_W-1:0] move_slot;
  logic                         tag_write;
  logic                         payload_rd;

  logic                         payload_req;
  logic     [       SLOT_W-1:0] payload_addr;
  payload_t                     payload_rdata;

  // Tag and LRU row per sampler set
  for (genvar w = 0; w < WAYS; w++) begin : g_clear
    assign clear_row[w] = '{valid: 1'b0, tag: '0, pos: SAMPLER_WAY_W'(w)};
  end

  // The row is written back in every match cycle, unchanged when the request
  // neither hits nor inserts, so the macro enable and address do not wait for
  // the tag compare.
  assign tag_req = clear_i || req_i || match_q;
  assign tag_we  = clear_i || match_q;

  always_comb begin
    if (clear_i) tag_addr = clear_set_i;
    else if (match_q) tag_addr = match_set_q;
    else tag_addr = req_set_i;
  end

  hs_ram_1p #(
      .DEPTH(SAMPLER_SETS),
      .WIDTH(WAYS * ENTRY_W)
  ) u_tags (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (tag_req),
      .we_i   (tag_we),
      .addr_i (tag_addr),
      .wdata_i(clear_i ? clear_row : tag_wdata),
      .rdata_o(tag_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_q        <= 1'b0;
      match_set_q    <= '0;
      match_tag_q    <= '0;
      match_insert_q <= 1'b0;
      match_new_q    <= '0;
    end else begin
      match_q <= req_i;
      if (req_i) begin
        match_set_q    <= req_set_i;
        match_tag_q    <= req_tag_i;
        match_insert_q <= req_yout_i > cfg_i.f_insert;
        match_new_q    <= '{pc_row: req_pc_row_i, yout: req_yout_i, idx: req_idx_i};
      end
    end
  end

  // Match
  always_comb begin
    hit_pos = '0;
    hit_way = '0;
    lru_way = '0;
    victim_valid = 1'b0;
    for (int unsigned w = 0; w < WAYS; w++) begin
      hit_vec[w] = tag_rdata[w].valid && (tag_rdata[w].tag == match_tag_q);
      lru_vec[w] = tag_rdata[w].pos == POS_LRU;
      if (hit_vec[w]) begin
        hit_pos = hit_pos | tag_rdata[w].pos;
        hit_way = hit_way | WAY_IDX_W'(w);
      end
      if (lru_vec[w]) begin
        lru_way = lru_way | WAY_IDX_W'(w);
        victim_valid = victim_valid | tag_rdata[w].valid;
      end
    end
  end

  assign hit = |hit_vec;
  assign insert = !hit && match_insert_q;
  assign tag_write = match_q && (hit || insert);
  assign payload_rd = match_q && (hit || (insert && victim_valid));
  assign move_way = hit ? hit_way : lru_way;
  assign move_slot = SLOT_W'(match_set_q) * SLOT_W'(WAYS) + SLOT_W'(move_way);

  // New LRU stack: the touched entry goes to 0 and the entries above it move
  // down one. An insertion takes the LRU entry, so every other entry moves.
  always_comb begin
    tag_wdata = tag_rdata;
    for (int unsigned w = 0; w < WAYS; w++) begin
      if (hit) begin
        if (hit_vec[w]) tag_wdata[w].pos = '0;
        else if (tag_rdata[w].pos < hit_pos) tag_wdata[w].pos = tag_rdata[w].pos + 1'b1;
      end else if (!match_insert_q) begin
        tag_wdata[w] = tag_rdata[w];
      end else if (lru_vec[w]) begin
        tag_wdata[w] = '{valid: 1'b1, tag: match_tag_q, pos: '0};
      end else begin
        tag_wdata[w].pos = tag_rdata[w].pos + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      train_q        <= 1'b0;
      train_hit_q    <= 1'b0;
      train_pos_q    <= '0;
      fill_q         <= 1'b0;
      fill_slot_q    <= '0;
      fill_payload_q <= '0;
    end else begin
      train_q <= payload_rd;
      fill_q  <= tag_write;
      if (tag_write) begin
        train_hit_q    <= hit;
        train_pos_q    <= hit_pos;
        fill_slot_q    <= move_slot;
        fill_payload_q <= match_new_q;
      end
    end
  end

  // Payload per entry. The read of the old entry and the write of the new one
  // fall in consecutive cycles.
  assign payload_req  = payload_rd || fill_q;
  assign payload_addr = fill_q ? fill_slot_q : move_slot;

  hs_ram_1p #(
      .DEPTH(SLOTS),
      .WIDTH(PAYLOAD_W)
  ) u_payload (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (payload_req),
      .we_i   (fill_q),
      .addr_i (payload_addr),
      .wdata_i(fill_payload_q),
      .rdata_o(payload_rdata)
  );

  // Training rule
  always_comb begin
    logic signed [MAG_W-1:0] yout;
    logic signed [MAG_W-1:0] magnitude;
    logic                    near;
    logic                    above;
    logic                    below;

    yout = MAG_W'(payload_rdata.yout);
    magnitude = (yout < 0) ? -yout : yout;
    near = magnitude <= MAG_W'(cfg_i.theta);
    above = payload_rdata.yout > cfg_i.t_revive;
    below = payload_rdata.yout < cfg_i.t_revive;

    for (int unsigned f = 0; f < NUM_HASHED; f++) begin
      logic decrement;

      decrement = train_hit_q && ({1'b0, train_pos_q} < cfg_i.feat[f].assoc);
      upd_inc_o[f] = !decrement;
      upd_hashed_en_o[f] = train_q && (near || (decrement && above) || (!decrement && below));
    end
    upd_pc_en_o = {NUM_PCFEAT{train_q && cfg_i.pc_tables_en}};
    upd_idx_o = train_q ? payload_rdata.idx : '0;
    upd_pc_row_o = train_q ? payload_rdata.pc_row : '0;
  end

  assign upd_valid_o = |upd_hashed_en_o || |upd_pc_en_o;

  `HS_ASSERT(request_spacing, match_q |-> !req_i)
  `HS_ASSERT(one_hit, match_q |-> $onehot0(hit_vec))
  `HS_ASSERT(one_lru, match_q |-> $onehot(lru_vec))
  `HS_ASSERT(payload_one_access, !(payload_rd && fill_q))
  `HS_ASSERT(tag_one_access, $onehot0({clear_i, req_i, tag_write}))
  `HS_ASSERT_INIT(ways_ok, WAYS >= 2 && WAYS <= SAMPLER_MAX_WAYS)

endmodule
