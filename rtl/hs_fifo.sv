// Flip-flop FIFO of any type and depth with a combinational head

module hs_fifo #(
    parameter  type         T          = logic,
    parameter  int unsigned DEPTH      = 2,
    parameter  bit          RESET_DATA = 1'b1,
    localparam int unsigned PTR_W      = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W    = $clog2(DEPTH + 1)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               push_i,
    input  T                   data_i,
    input  logic               pop_i,
    output T                   data_o,
    output logic               empty_o,
    output logic               full_o,
    output logic [COUNT_W-1:0] count_o
);

  `include "hs_assert.svh"

  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);

  T     [  DEPTH-1:0] mem_q;
  logic [  PTR_W-1:0] rd_ptr_q;
  logic [  PTR_W-1:0] wr_ptr_q;
  logic [COUNT_W-1:0] count_q;

  // Pointers and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push_i) begin
        wr_ptr_q <= (wr_ptr_q == LAST_PTR) ? '0 : wr_ptr_q + 1'b1;
      end

      if (pop_i) begin
        rd_ptr_q <= (rd_ptr_q == LAST_PTR) ? '0 : rd_ptr_q + 1'b1;
      end

      if (push_i && !pop_i) begin
        count_q <= count_q + 1'b1;
      end else if (pop_i && !push_i) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // Storage
  // Wide data queues leave their storage out of reset to save area. Their
  // users must not look at data_o while the FIFO is empty.
  if (RESET_DATA) begin : g_reset_data
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mem_q <= '0;
      end else if (push_i) begin
        mem_q[wr_ptr_q] <= data_i;
      end
    end
  end else begin : g_plain_data
    always_ff @(posedge clk_i) begin
      if (push_i) begin
        mem_q[wr_ptr_q] <= data_i;
      end
    end
  end

  assign data_o  = mem_q[rd_ptr_q];
  assign empty_o = (count_q == '0);
  assign full_o  = (count_q == COUNT_W'(DEPTH));
  assign count_o = count_q;

  // A push to a full FIFO is allowed only together with a pop, which frees
  // the head entry in the same cycle.
  `HS_ASSERT_INIT(depth_nonzero, DEPTH >= 1)
  `HS_ASSERT(no_overflow, push_i |-> !full_o || pop_i)
  `HS_ASSERT(no_underflow, pop_i |-> !empty_o)
  `HS_ASSERT_KNOWN(push_known, push_i)
  `HS_ASSERT_KNOWN(pop_known, pop_i)

endmodule
