// Round-robin arbiter: the lowest request above the last grant wins, else the lowest request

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
  logic [NUM_REQ-1:0] above_q;
  logic [NUM_REQ-1:0] above_d;
  logic [NUM_REQ-1:0] upper_req;
  logic [  IDX_W-1:0] upper_idx;
  logic [  IDX_W-1:0] any_idx;

  assign upper_req = req_i & above_q;

  always_comb begin
    upper_idx = '0;
    any_idx   = '0;
    for (int i = NUM_REQ - 1; i >= 0; i--) begin
      if (upper_req[i]) begin
        upper_idx = IDX_W'(i);
      end
      if (req_i[i]) begin
        any_idx = IDX_W'(i);
      end
    end
  end

  assign valid_o = |req_i;
  assign idx_o   = (|upper_req) ? upper_idx : any_idx;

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

endmodule
