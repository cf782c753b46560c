// Round-robin arbiter with a combinational grant

module hs_mshr_arb #(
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

  localparam logic [IDX_W-1:0] LAST_IDX = IDX_W'(NUM_REQ - 1);

  // Lowest request at or above the pointer wins, else the lowest request
  logic [  IDX_W-1:0] start_q;
  logic [NUM_REQ-1:0] upper_req;
  logic               upper_found;
  logic [  IDX_W-1:0] upper_idx;
  logic               any_found;
  logic [  IDX_W-1:0] any_idx;

  always_comb begin
    for (int unsigned i = 0; i < NUM_REQ; i++) begin
      upper_req[i] = req_i[i] && (IDX_W'(i) >= start_q);
    end
  end

  always_comb begin
    upper_found = 1'b0;
    upper_idx   = '0;
    any_found   = 1'b0;
    any_idx     = '0;
    for (int i = NUM_REQ - 1; i >= 0; i--) begin
      if (upper_req[i]) begin
        upper_found = 1'b1;
        upper_idx   = IDX_W'(i);
      end
      if (req_i[i]) begin
        any_found = 1'b1;
        any_idx   = IDX_W'(i);
      end
    end
  end

  assign valid_o = any_found;
  assign idx_o   = upper_found ? upper_idx : any_idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= '0;
    end else if (take_i) begin
      start_q <= (idx_o == LAST_IDX) ? '0 : idx_o + 1'b1;
    end
  end

  `HS_ASSERT(take_needs_grant, take_i |-> valid_o)
  `HS_ASSERT(grant_is_request, valid_o |-> req_i[idx_o])

endmodule
