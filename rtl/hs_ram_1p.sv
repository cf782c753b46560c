// Single-port RAM wrapper

module hs_ram_1p #(
  parameter int unsigned DEPTH = 64,
  parameter int unsigned WIDTH = 32
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic                     req_i,
  input  logic                     we_i,
  input  logic [$clog2(DEPTH)-1:0] addr_i,
  input  logic [WIDTH-1:0]         wdata_i,
  output logic [WIDTH-1:0]         rdata_o
);

  `include "hs_assert.svh"

  // Behavioural model of the macro: read data is registered and held until the
  // next read. Layout builds replace this body with the macro instances listed
  // in hs_ram_map.
  logic [WIDTH-1:0] mem_q [DEPTH];
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (req_i && we_i) begin
      mem_q[addr_i] <= wdata_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_i && !we_i) begin
      rdata_q <= mem_q[addr_i];
    end
  end

  assign rdata_o = rdata_q;

  `HS_ASSERT(addr_in_range, req_i |-> (32'(addr_i) < DEPTH))
  `HS_ASSERT_KNOWN(req_known, req_i)

endmodule
