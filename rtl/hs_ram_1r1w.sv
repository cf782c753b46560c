// Two-port RAM wrapper, one read port and one write port

module hs_ram_1r1w #(
  parameter int unsigned DEPTH = 64,
  parameter int unsigned WIDTH = 32
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic                     re_i,
  input  logic [$clog2(DEPTH)-1:0] raddr_i,
  output logic [WIDTH-1:0]         rdata_o,
  input  logic                     we_i,
  input  logic [$clog2(DEPTH)-1:0] waddr_i,
  input  logic [WIDTH-1:0]         wdata_i
);

  `include "hs_assert.svh"

  // A read and a write of one address in one cycle return the old contents,
  // as the register-file macros do.
  logic [WIDTH-1:0] mem_q [DEPTH];
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (re_i) begin
      rdata_q <= mem_q[raddr_i];
    end
  end

  assign rdata_o = rdata_q;

  `HS_ASSERT(raddr_in_range, re_i |-> (32'(raddr_i) < DEPTH))
  `HS_ASSERT(waddr_in_range, we_i |-> (32'(waddr_i) < DEPTH))
  `HS_ASSERT_KNOWN(we_known, we_i)

endmodule
