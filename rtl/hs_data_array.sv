// Data array: four banks of single-port SRAM with SECDED per 64-bit word
//
// Data bank set[1:0] takes the dops of tag bank set[0] and the fill beats of
// its sets, and serves them in arrival order. The RDB, WBB, WDB and bresp
// ports are shared. Each cycle a round-robin arbiter grants the banks whose
// next access needs only ports still free, and a granted access owns its ports
// at a fixed offset from issue, so it never waits after the SRAM.

module hs_data_array
  import hs_pkg::*;
  import hs_data_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Commit operations from the tag banks, one credit each
    input logic [NUM_TAG_BANKS-1:0] dop_valid_i,
    input hs_dop_t [NUM_TAG_BANKS-1:0] dop_i,
    output logic [NUM_DATA_BANKS-1:0] dq_pop_o,

    // Fill beats from the MSHR file
    input  logic        fill_op_valid_i,
    input  hs_fill_op_t fill_op_i,
    output logic        fill_op_ready_o,

    // WDB read port in the ingress, data two cycles after the request
    output logic         wdb_rd_valid_o,
    output hs_wdb_rd_t   wdb_rd_o,
    input  hs_wdb_data_t wdb_rd_data_i,

    // Write responses once a write's data is in the array or the WBB
    output logic      bresp_valid_o,
    output hs_bresp_t bresp_o,

    // RDB and WBB write ports
    output logic       rdb_wr_valid_o,
    output hs_rdb_wr_t rdb_wr_o,
    output logic       wbb_wr_valid_o,
    output hs_wbb_wr_t wbb_wr_o,

    output logic        err_valid_o,
    output hs_err_evt_t err_o
);

  `include "hs_assert.svh"

  logic           [NUM_DATA_BANKS-1:0] bank_dop_valid;
  logic           [NUM_DATA_BANKS-1:0] bank_fill_valid;
  logic           [NUM_DATA_BANKS-1:0] bank_fill_ready;
  logic           [NUM_DATA_BANKS-1:0] bank_req;
  hs_data_ports_t                      bank_need        [NUM_DATA_BANKS];
  logic           [NUM_DATA_BANKS-1:0] bank_grant;
  hs_wdb_rd_t                          bank_wdb_rd      [NUM_DATA_BANKS];
  logic           [NUM_DATA_BANKS-1:0] bank_rdb_valid;
  hs_rdb_wr_t                          bank_rdb         [NUM_DATA_BANKS];
  logic           [NUM_DATA_BANKS-1:0] bank_wbb_valid;
  hs_wbb_wr_t                          bank_wbb         [NUM_DATA_BANKS];
  logic           [NUM_DATA_BANKS-1:0] bank_bresp_valid;
  hs_bresp_t                           bank_bresp       [NUM_DATA_BANKS];
  logic           [NUM_DATA_BANKS-1:0] bank_err_valid;
  hs_err_evt_t                         bank_err         [NUM_DATA_BANKS];
  logic           [NUM_DATA_BANKS-1:0] bank_err_pop;

  logic           [NUM_DATA_BANKS-1:0] bank_wdb_grant;
  logic           [        BANK_W-1:0] fill_bank;

  assign fill_bank       = BANK_W'(fill_op_i.set);
  assign fill_op_ready_o = fill_op_valid_i && bank_fill_ready[fill_bank];

  // Banks
  for (genvar b = 0; b < NUM_DATA_BANKS; b++) begin : g_bank
    localparam int unsigned TagBank = b % NUM_TAG_BANKS;

    assign bank_dop_valid[b]  = dop_valid_i[TagBank] && (BANK_W'(dop_i[TagBank].set) == BANK_W'(b));
    assign bank_fill_valid[b] = fill_op_valid_i && (fill_bank == BANK_W'(b));
    assign bank_wdb_grant[b]  = bank_grant[b] && bank_need[b][PORT_WDB];

    hs_data_bank #(
        .BANK(b)
    ) u_bank (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .dop_valid_i   (bank_dop_valid[b]),
        .dop_i         (dop_i[TagBank]),
        .fill_valid_i  (bank_fill_valid[b]),
        .fill_i        (fill_op_i),
        .fill_ready_o  (bank_fill_ready[b]),
        .dq_pop_o      (dq_pop_o[b]),
        .req_o         (bank_req[b]),
        .need_o        (bank_need[b]),
        .grant_i       (bank_grant[b]),
        .wdb_rd_o      (bank_wdb_rd[b]),
        .wdb_rd_data_i (wdb_rd_data_i),
        .rdb_wr_valid_o(bank_rdb_valid[b]),
        .rdb_wr_o      (bank_rdb[b]),
        .wbb_wr_valid_o(bank_wbb_valid[b]),
        .wbb_wr_o      (bank_wbb[b]),
        .bresp_valid_o (bank_bresp_valid[b]),
        .bresp_o       (bank_bresp[b]),
        .err_valid_o   (bank_err_valid[b]),
        .err_o         (bank_err[b]),
        .err_pop_i     (bank_err_pop[b])
    );
  end

  // Port arbitration. Banks are visited from the round-robin pointer, and a
  // bank is granted when none of the ports it needs went to an earlier one.
  // A bank that wins the RDB port keeps first place for one more cycle, so
  // both beats of a line reach the RDB back to back. The RDB port and the R
  // channel run at the same rate under read hits, and beats of two lines
  // written interleaved would leave R a cycle with no finished read.
  logic [        BANK_W-1:0]                     rr_q;
  logic [        BANK_W-1:0]                     rr_d;
  logic                                          pair_q;
  logic                                          pair_d;

  // Each start bank has its own walk with constant indices, and the pointer
  // only picks one of the results, so no bank's request passes through a
  // variable-index mux at each step of the walk.
  logic [NUM_DATA_BANKS-1:0][NUM_DATA_BANKS-1:0] start_grant;
  logic [NUM_DATA_BANKS-1:0][        BANK_W-1:0] start_rr;
  logic [NUM_DATA_BANKS-1:0]                     start_pair;
  logic [NUM_DATA_BANKS-1:0]                     start_granted;

  always_comb begin
    for (int unsigned r = 0; r < NUM_DATA_BANKS; r++) begin
      logic           [        BANK_W-1:0] bank;
      logic           [NUM_DATA_BANKS-1:0] walk_grant;
      hs_data_ports_t                      used;
      used             = '0;
      walk_grant       = '0;
      start_granted[r] = 1'b0;
      start_rr[r]      = BANK_W'(r);
      start_pair[r]    = 1'b0;
      for (int unsigned i = 0; i < NUM_DATA_BANKS; i++) begin
        bank = BANK_W'(r + i);
        if (bank_req[bank] && ((bank_need[bank] & used) == '0)) begin
          walk_grant[bank] = 1'b1;
          used             = used | bank_need[bank];
          if (!start_granted[r]) begin
            start_rr[r] = bank + BANK_W'(1);
            if (bank_need[bank][PORT_RDB] && !pair_q) begin
              start_rr[r]   = bank;
              start_pair[r] = 1'b1;
            end
          end
          start_granted[r] = 1'b1;
        end
      end
      start_grant[r] = walk_grant;
    end
  end

  assign bank_grant = start_grant[rr_q];
  assign rr_d       = start_rr[rr_q];
  assign pair_d     = start_pair[rr_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_q   <= '0;
      pair_q <= 1'b0;
    end else begin
      rr_q   <= rr_d;
      pair_q <= pair_d;
    end
  end

  // Shared ports
  always_comb begin
    wdb_rd_valid_o = 1'b0;
    wdb_rd_o       = '0;
    rdb_wr_valid_o = 1'b0;
    rdb_wr_o       = '0;
    wbb_wr_valid_o = 1'b0;
    wbb_wr_o       = '0;
    bresp_valid_o  = 1'b0;
    bresp_o        = '0;
    for (int unsigned b = 0; b < NUM_DATA_BANKS; b++) begin
      if (bank_wdb_grant[b]) begin
        wdb_rd_valid_o = 1'b1;
        wdb_rd_o       = bank_wdb_rd[b];
      end
      if (bank_rdb_valid[b]) begin
        rdb_wr_valid_o = 1'b1;
        rdb_wr_o       = bank_rdb[b];
      end
      if (bank_wbb_valid[b]) begin
        wbb_wr_valid_o = 1'b1;
        wbb_wr_o       = bank_wbb[b];
      end
      if (bank_bresp_valid[b]) begin
        bresp_valid_o = 1'b1;
        bresp_o       = bank_bresp[b];
      end
    end
  end

  // Error events, one per cycle from a round-robin pick of the banks
  logic        [BANK_W-1:0] err_rr_q;
  logic        [BANK_W-1:0] err_rr_d;
  logic                     err_valid_q;
  hs_err_evt_t              err_q;

  always_comb begin
    logic [BANK_W-1:0] bank;
    bank_err_pop = '0;
    err_rr_d     = err_rr_q;
    for (int unsigned i = 0; i < NUM_DATA_BANKS; i++) begin
      bank = err_rr_q + BANK_W'(i);
      if (bank_err_valid[bank] && (bank_err_pop == '0)) begin
        bank_err_pop[bank] = 1'b1;
        err_rr_d           = bank + BANK_W'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_rr_q    <= '0;
      err_valid_q <= 1'b0;
    end else begin
      err_rr_q    <= err_rr_d;
      err_valid_q <= |bank_err_pop;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < NUM_DATA_BANKS; b++) begin
      if (bank_err_pop[b]) begin
        err_q <= bank_err[b];
      end
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o       = err_q;

  // Assertions
  for (genvar t = 0; t < NUM_TAG_BANKS; t++) begin : g_dop_check
    `HS_ASSERT(dop_from_own_tag_bank, dop_valid_i[t] |-> (32'(dop_i[t].set[0]) == t))
  end

  `HS_ASSERT(one_rdb_writer, $onehot0(bank_rdb_valid))
  `HS_ASSERT(one_wbb_writer, $onehot0(bank_wbb_valid))
  `HS_ASSERT(one_bresp_writer, $onehot0(bank_bresp_valid))
  `HS_ASSERT(one_wdb_reader, $onehot0(bank_wdb_grant))
  // verilog_format: off
  `HS_ASSERT(fill_held, fill_op_valid_i && !fill_op_ready_o |=> fill_op_valid_i && $stable(fill_op_i))
  // verilog_format: on
  `HS_ASSERT_KNOWN(fill_valid_known, fill_op_valid_i)
  `HS_ASSERT_KNOWN(dop_valid_known, dop_valid_i)
  `HS_ASSERT_KNOWN(fill_ready_known, fill_op_ready_o)
  `HS_ASSERT_KNOWN(wdb_rd_valid_known, wdb_rd_valid_o)
  `HS_ASSERT_KNOWN(err_valid_known, err_valid_o)

endmodule
