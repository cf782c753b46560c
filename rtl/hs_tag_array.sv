// Tag SRAM of one bank with a SECDED code per way

module hs_tag_array
  import hs_pkg::*;
  import hs_tag_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Read in lookup, words in check
    input  logic                           rd_valid_i,
    input  logic          [BANK_SET_W-1:0] rd_row_i,
    output hs_tag_row_t                    rd_words_o,
    output hs_tag_entry_t [  NUM_WAYS-1:0] rd_raw_o,
    output hs_way_mask_t                   rd_ce_o,
    output hs_way_mask_t                   rd_ue_o,

    // Row write. A way marked raw is written with its word as the stored code.
    input logic                          wr_valid_i,
    input logic         [BANK_SET_W-1:0] wr_row_i,
    input hs_tag_row_t                   wr_words_i,
    input hs_way_mask_t                  wr_raw_i
);

  `include "hs_assert.svh"

  localparam int unsigned ROW_W = NUM_WAYS * TAG_CODE_W;

  logic [ROW_W-1:0] ram_wdata;
  logic [ROW_W-1:0] ram_rdata;

  hs_ram_1p #(
      .DEPTH(BANK_SETS),
      .WIDTH(ROW_W)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (rd_valid_i || wr_valid_i),
      .we_i   (wr_valid_i),
      .addr_i (wr_valid_i ? wr_row_i : rd_row_i),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_way
    logic [ TAG_CODE_W-1:0] code_out;
    logic [ TAG_CODE_W-1:0] code_in;
    logic [TAG_ENTRY_W-1:0] entry;
    logic                   ce;
    logic                   ue;

    // Write
    hs_secded_enc #(
        .DATA_W(TAG_ENTRY_W),
        .ECC_W (TAG_ECC_W)
    ) u_enc (
        .data_i(wr_words_i[w][TAG_ENTRY_W-1:0]),
        .code_o(code_out)
    );

    assign ram_wdata[w*TAG_CODE_W+:TAG_CODE_W] = wr_raw_i[w] ? wr_words_i[w] : code_out;

    // Read
    assign code_in = ram_rdata[w*TAG_CODE_W+:TAG_CODE_W];

    hs_secded_dec #(
        .DATA_W(TAG_ENTRY_W),
        .ECC_W (TAG_ECC_W)
    ) u_dec (
        .code_i(code_in),
        .data_o(entry),
        .ce_o  (ce),
        .ue_o  (ue)
    );

    assign rd_words_o[w] = ue ? code_in : hs_tag_word_t'(entry);
    assign rd_raw_o[w]   = code_in[TAG_ENTRY_W-1:0];
    assign rd_ce_o[w]    = ce;
    assign rd_ue_o[w]    = ue;
  end

  `HS_ASSERT(one_access, !(rd_valid_i && wr_valid_i))

endmodule
