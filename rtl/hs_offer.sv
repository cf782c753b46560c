// Free-index offers, one registered offer per port (at most two ports)

module hs_offer #(
    parameter int unsigned NUM_ENTRIES = 64,
    parameter int unsigned NUM_PORTS = 2,
    localparam int unsigned IDX_W = (NUM_ENTRIES > 1) ? $clog2(NUM_ENTRIES) : 1
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic [NUM_ENTRIES-1:0]            busy_i,
    input  logic [  NUM_PORTS-1:0]            take_i,
    output logic [  NUM_PORTS-1:0]            valid_o,
    output logic [  NUM_PORTS-1:0][IDX_W-1:0] idx_o
);

  `include "hs_assert.svh"

  logic [  NUM_PORTS-1:0]            valid_q;
  logic [  NUM_PORTS-1:0]            valid_d;
  logic [  NUM_PORTS-1:0][IDX_W-1:0] idx_q;
  logic [  NUM_PORTS-1:0][IDX_W-1:0] idx_d;
  logic                              prio_q;
  logic                              prio_d;

  // Candidates exclude the standing offers, so a taken index is never offered
  // again before the owner marks it busy.
  logic [NUM_ENTRIES-1:0]            offered;
  logic [NUM_ENTRIES-1:0]            candidate;
  logic                              found;
  logic [      IDX_W-1:0]            first_idx;
  logic [      IDX_W-1:0]            last_idx;
  logic [  NUM_PORTS-1:0]            need;

  always_comb begin
    offered = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (valid_q[p]) begin
        offered[idx_q[p]] = 1'b1;
      end
    end
    candidate = ~busy_i & ~offered;
  end

  // The lowest and highest candidates are found with log-depth prefix ORs,
  // because a priority loop over the entries becomes a ripple chain.
  logic [NUM_ENTRIES-1:0] cand_below;
  logic [NUM_ENTRIES-1:0] cand_above;
  logic [NUM_ENTRIES-1:0] first_onehot;
  logic [NUM_ENTRIES-1:0] last_onehot;
  logic                   several;

  hs_prefix_or #(
      .WIDTH(NUM_ENTRIES)
  ) u_prefix (
      .bits_i (candidate),
      .below_o(cand_below),
      .above_o(cand_above)
  );

  assign first_onehot = candidate & ~cand_below;
  assign last_onehot  = candidate & ~cand_above;
  assign found        = |candidate;
  assign several      = |(candidate & cand_below);

  always_comb begin
    first_idx = '0;
    last_idx  = '0;
    for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
      first_idx |= first_onehot[i] ? IDX_W'(i) : '0;
      last_idx |= last_onehot[i] ? IDX_W'(i) : '0;
    end
  end

  assign need = ~valid_q | take_i;

  if (NUM_PORTS == 1) begin : g_one_port
    always_comb begin
      valid_d = valid_q;
      idx_d   = idx_q;
      prio_d  = 1'b0;
      if (need[0]) begin
        valid_d[0] = found;
        idx_d[0]   = first_idx;
      end
    end

    logic unused_prio;
    assign unused_prio = ^{prio_q, last_idx, several};
  end else begin : g_two_ports
    // Port 0 takes the lowest candidate and port 1 the highest. A single
    // candidate wanted by both alternates between them.
    always_comb begin
      valid_d = valid_q;
      idx_d   = idx_q;
      prio_d  = prio_q;
      if (need[0] && need[1] && found && !several) begin
        valid_d[prio_q]  = 1'b1;
        idx_d[prio_q]    = first_idx;
        valid_d[!prio_q] = 1'b0;
        prio_d           = !prio_q;
      end else begin
        if (need[0]) begin
          valid_d[0] = found;
          idx_d[0]   = first_idx;
        end
        if (need[1]) begin
          valid_d[1] = found;
          idx_d[1]   = last_idx;
        end
      end
    end

    `HS_ASSERT(offers_distinct, (valid_q[0] && valid_q[1]) |-> (idx_q[0] != idx_q[1]))
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      idx_q   <= '0;
      prio_q  <= 1'b0;
    end else begin
      valid_q <= valid_d;
      idx_q   <= idx_d;
      prio_q  <= prio_d;
    end
  end

  assign valid_o = valid_q;
  assign idx_o   = idx_q;

  `HS_ASSERT_INIT(two_ports_at_most, (NUM_PORTS == 1) || (NUM_PORTS == 2))

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_checks
    `HS_ASSERT(take_needs_offer, take_i[p] |-> valid_q[p])
    `HS_ASSERT(offer_is_free, valid_q[p] |-> !busy_i[idx_q[p]])
  end

endmodule
