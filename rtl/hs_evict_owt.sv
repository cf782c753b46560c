// Outstanding-write table: one entry per write burst in flight, indexed by AWID

module hs_evict_owt
  import hs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    output logic     [NUM_OWT-1:0] valid_o,
    output hs_line_t [NUM_OWT-1:0] line_o,

    // Allocation at AW issue
    output logic        offer_valid_o,
    output hs_owt_idx_t offer_idx_o,
    input  logic        alloc_i,
    input  hs_line_t    alloc_line_i,

    // Line search for new WBB entries
    input  hs_line_t    [NUM_TAG_BANKS-1:0] search_line_i,
    output logic        [NUM_TAG_BANKS-1:0] search_hit_o,
    output hs_owt_idx_t [NUM_TAG_BANKS-1:0] search_idx_o,

    // Write responses
    input  logic        b_valid_i,
    input  hs_owt_idx_t b_idx_i,
    input  hs_resp_e    b_resp_i,
    output logic        retire_o,
    output hs_owt_idx_t retire_idx_o,

    output logic        err_valid_o,
    output hs_err_evt_t err_o
);

  `include "hs_assert.svh"

  logic     [NUM_OWT-1:0] valid_q;
  hs_line_t [NUM_OWT-1:0] line_q;
  logic     [NUM_OWT-1:0] retire_onehot;

  // Allocation offer
  hs_offer #(
      .NUM_ENTRIES(NUM_OWT),
      .NUM_PORTS  (1)
  ) u_rsv (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .busy_i (valid_q),
      .take_i (alloc_i),
      .valid_o(offer_valid_o),
      .idx_o  (offer_idx_o)
  );

  always_comb begin
    retire_onehot = '0;
    if (b_valid_i) begin
      retire_onehot[b_idx_i] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      line_q  <= '0;
    end else begin
      valid_q <= valid_q & ~retire_onehot;
      if (alloc_i) begin
        valid_q[offer_idx_o] <= 1'b1;
        line_q[offer_idx_o]  <= alloc_line_i;
      end
    end
  end

  assign valid_o      = valid_q;
  assign line_o       = line_q;
  assign retire_o     = b_valid_i;
  assign retire_idx_o = b_idx_i;

  // Line search, without the entry that retires this cycle. A line has at
  // most one write outstanding, so at most one entry matches.
  for (genvar b = 0; b < NUM_TAG_BANKS; b++) begin : g_search
    logic [NUM_OWT-1:0] match;
    always_comb begin
      search_idx_o[b] = '0;
      for (int unsigned o = 0; o < NUM_OWT; o++) begin
        match[o] = valid_q[o] && !retire_onehot[o] && (line_q[o] == search_line_i[b]);
        if (match[o]) begin
          search_idx_o[b] = search_idx_o[b] | OWT_IDX_W'(o);
        end
      end
    end
    assign search_hit_o[b] = |match;

    `HS_ASSERT(one_write_per_line, $onehot0(match))
  end

  // Failed writebacks are logged and retired
  logic        err_valid_q;
  hs_err_evt_t err_evt_q;
  logic        b_error;

  assign b_error = (b_resp_i == RESP_SLVERR) || (b_resp_i == RESP_DECERR);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_evt_q   <= '0;
    end else begin
      err_valid_q <= b_valid_i && b_error;
      if (b_valid_i && b_error) begin
        err_evt_q.kind <= ERR_WRITEBACK;
        err_evt_q.set  <= line_q[b_idx_i][SET_W-1:0];
        err_evt_q.way  <= '0;
        err_evt_q.beat <= '0;
        err_evt_q.line <= line_q[b_idx_i];
      end
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o       = err_evt_q;

  `HS_ASSERT(b_outstanding, b_valid_i |-> valid_q[b_idx_i])
  `HS_ASSERT(alloc_needs_offer, alloc_i |-> offer_valid_o)
  `HS_ASSERT(alloc_line_free, alloc_i |-> !(|(valid_q & ~retire_onehot & line_match(alloc_line_i))))

  function automatic logic [NUM_OWT-1:0] line_match(hs_line_t line);
    for (int unsigned o = 0; o < NUM_OWT; o++) begin
      line_match[o] = (line_q[o] == line);
    end
  endfunction

endmodule
