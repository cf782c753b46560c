// One counter table of four six-bit counters a row, with its training port

module hs_pred_table
  import hs_pkg::*;
#(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned ROW_W = $clog2(DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic             clear_i,
    input logic [ROW_W-1:0] clear_row_i,

    input  logic                pred_rd_i,
    input  logic    [ROW_W-1:0] pred_row_i,
    input  logic                pred_pair_i,
    output hs_ctr_t [      1:0] pred_ctr_o,

    input logic             train_rd_i,
    input logic [ROW_W-1:0] train_row_i,
    input logic [      1:0] train_slot_i,
    input logic             train_inc_i
);

  `include "hs_assert.svh"

  localparam int unsigned ROW_CTRS = 4;
  localparam int unsigned RAM_W = ROW_CTRS * CTR_W;
  localparam hs_ctr_t CTR_MAX = hs_ctr_t'((1 << (CTR_W - 1)) - 1);
  localparam hs_ctr_t CTR_MIN = hs_ctr_t'(1 << (CTR_W - 1));

  logic                   write_q;
  logic    [   ROW_W-1:0] write_row_q;
  logic    [         1:0] write_slot_q;
  logic                   write_inc_q;
  logic                   pair_q;

  logic                   ram_req;
  logic                   ram_we;
  logic    [   ROW_W-1:0] ram_addr;
  hs_ctr_t [ROW_CTRS-1:0] ram_rdata;
  hs_ctr_t [ROW_CTRS-1:0] ram_wdata;
  hs_ctr_t [ROW_CTRS-1:0] trained_row;
  hs_ctr_t                old_ctr;

  // Training is a read-modify-write over two cycles: the row is read with
  // train_rd_i and written back in the next cycle with one counter moved.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q      <= 1'b0;
      write_row_q  <= '0;
      write_slot_q <= '0;
      write_inc_q  <= 1'b0;
      pair_q       <= 1'b0;
    end else begin
      write_q <= train_rd_i;
      if (train_rd_i) begin
        write_row_q  <= train_row_i;
        write_slot_q <= train_slot_i;
        write_inc_q  <= train_inc_i;
      end
      if (pred_rd_i) begin
        pair_q <= pred_pair_i;
      end
    end
  end

  // Saturating step
  always_comb begin
    trained_row = ram_rdata;
    old_ctr = ram_rdata[write_slot_q];
    if (write_inc_q) begin
      if (old_ctr != CTR_MAX) trained_row[write_slot_q] = old_ctr + hs_ctr_t'(1);
    end else begin
      if (old_ctr != CTR_MIN) trained_row[write_slot_q] = old_ctr - hs_ctr_t'(1);
    end
  end

  // Port
  assign ram_req = clear_i || pred_rd_i || train_rd_i || write_q;
  assign ram_we = clear_i || write_q;
  assign ram_wdata = clear_i ? '0 : trained_row;

  always_comb begin
    if (clear_i) ram_addr = clear_row_i;
    else if (write_q) ram_addr = write_row_q;
    else if (pred_rd_i) ram_addr = pred_row_i;
    else ram_addr = train_row_i;
  end

  hs_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(RAM_W)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // Counter pair of the prediction read
  assign pred_ctr_o[0] = ram_rdata[{pair_q, 1'b0}];
  assign pred_ctr_o[1] = ram_rdata[{pair_q, 1'b1}];

  `HS_ASSERT(one_access, $onehot0({clear_i, pred_rd_i, train_rd_i, write_q}))
  `HS_ASSERT_KNOWN(pred_rd_known, pred_rd_i)
  `HS_ASSERT_KNOWN(train_rd_known, train_rd_i)

endmodule
