// Round-robin arbiter: the lowest request above the last grant wins, else the lowest request
//
// The requests above the last grant and all requests are laid side by side, the
// masked ones in the lower half, and the first set bit of the pair is found with
// log-depth prefix ORs. A priority loop over the requests would become a ripple
// chain in synthesis, which the 128-entry read pick of the ingress cannot afford.

module hs_rr_arb #(
    parameter  int unsigned NUM_REQ = 64,
    localparam int unsigned IDX_W   = (NUM_REQ > 1) ? $clog2(NUM_REQ) : 1
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic [NUM_REQ-1:0] req_i,
    input  logic               take_i,
    output logic               valid_o,
    output logic [  IDX_W-1:0] idx_o
);

  `include "hs_assert.svh"

  // Requests above the last grant
  logic [  NUM_REQ-1:0] above_q;
  logic [  NUM_REQ-1:0] above_d;
  logic [2*NUM_REQ-1:0] candidates;
  logic [2*NUM_REQ-1:0] below;
  logic [2*NUM_REQ-1:0] beyond;
  logic [2*NUM_REQ-1:0] first;
  logic [  NUM_REQ-1:0] grant;
  logic                 unused_beyond;

  assign candidates = {req_i, req_i & above_q};

  hs_prefix_or #(
      .WIDTH(2 * NUM_REQ)
  ) u_prefix (
      .bits_i (candidates),
      .below_o(below),
      .above_o(beyond)
  );

  assign unused_beyond = ^beyond;

  // One-hot first candidate, folded onto the requests
  assign first = candidates & ~below;
  assign grant = first[NUM_REQ-1:0] | first[2*NUM_REQ-1:NUM_REQ];

  always_comb begin
    idx_o = '0;
    for (int unsigned i = 0; i < NUM_REQ; i++) begin
      idx_o |= grant[i] ? IDX_W'(i) : '0;
    end
  end

  assign valid_o = |req_i;

  // Grant mask update
  always_comb begin
    above_d = above_q;
    if (take_i) begin
      for (int unsigned i = 0; i < NUM_REQ; i++) begin
        above_d[i] = (i > 32'(idx_o));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_q <= '0;
    end else begin
      above_q <= above_d;
    end
  end

  `HS_ASSERT(take_needs_grant, take_i |-> valid_o)
  `HS_ASSERT(grant_is_request, valid_o |-> req_i[idx_o])
  `HS_ASSERT(one_grant, valid_o |-> $onehot(grant))
  `HS_ASSERT(mask_upward, above_q[NUM_REQ-1] || (above_q == '0))

endmodule
