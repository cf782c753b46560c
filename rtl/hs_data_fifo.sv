// Register FIFO for the data bank queues

module hs_data_fifo #(
    parameter  type         T      = logic,
    parameter  int unsigned DEPTH  = 4,
    localparam int unsigned PtrW   = $clog2(DEPTH),
    localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              push_i,
    input  T                  data_i,
    input  logic              pop_i,
    output T                  head_o,
    output logic              empty_o,
    output logic [CountW-1:0] count_o
);

  `include "hs_assert.svh"

  T                  mem_q    [DEPTH];
  logic [  PtrW-1:0] rd_ptr_q;
  logic [  PtrW-1:0] wr_ptr_q;
  logic [CountW-1:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push_i) begin
        wr_ptr_q <= wr_ptr_q + PtrW'(1);
      end
      if (pop_i) begin
        rd_ptr_q <= rd_ptr_q + PtrW'(1);
      end
      count_q <= count_q + CountW'(push_i) - CountW'(pop_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      mem_q[wr_ptr_q] <= data_i;
    end
  end

  assign head_o  = mem_q[rd_ptr_q];
  assign empty_o = (count_q == '0);
  assign count_o = count_q;

  `HS_ASSERT_INIT(depth_pow2, (DEPTH >= 2) && ((DEPTH & (DEPTH - 1)) == 0))
  `HS_ASSERT(no_overflow, push_i |-> (count_q != CountW'(DEPTH)) || pop_i)
  `HS_ASSERT(no_underflow, pop_i |-> !empty_o)

endmodule
