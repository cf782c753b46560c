// Round-robin pick of one request, lowest index after the last grant first

module hs_ingress_rr_arb #(
    parameter int unsigned N = 4,
    parameter int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [    N-1:0] request_i,
    input  logic             take_i,
    output logic             valid_o,
    output logic [IDX_W-1:0] index_o
);

  `include "hs_assert.svh"

  logic [N-1:0] above_q;
  logic [N-1:0] above_d;
  logic [N-1:0] masked;
  logic [IDX_W-1:0] masked_index;
  logic [IDX_W-1:0] plain_index;

  assign masked = request_i & above_q;

  always_comb begin
    masked_index = '0;
    plain_index  = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (masked[i]) begin
        masked_index = IDX_W'(i);
      end
      if (request_i[i]) begin
        plain_index = IDX_W'(i);
      end
    end
  end

  assign valid_o = |request_i;
  assign index_o = (|masked) ? masked_index : plain_index;

  // Requests above the granted index go first next time
  always_comb begin
    above_d = above_q;
    if (take_i && valid_o) begin
      for (int i = 0; i < N; i++) begin
        above_d[i] = (i > 32'(index_o));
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

  `HS_ASSERT(take_needs_request, take_i |-> valid_o)
  `HS_ASSERT(grant_requested, valid_o |-> request_i[index_o])

endmodule
