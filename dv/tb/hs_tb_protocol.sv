// Protocol assertions on the slice's three interfaces
module hs_tb_protocol
  import hs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // AXI5 subordinate
    input logic                  s_awvalid_i,
    input logic                  s_awready_i,
    input logic     [S_ID_W-1:0] s_awid_i,
    input hs_addr_t              s_awaddr_i,
    input logic     [       7:0] s_awlen_i,
    input logic                  s_wvalid_i,
    input logic                  s_wready_i,
    input logic                  s_wlast_i,
    input logic                  s_bvalid_i,
    input logic                  s_bready_i,
    input logic     [S_ID_W-1:0] s_bid_i,
    input logic     [       1:0] s_bresp_i,
    input logic                  s_arvalid_i,
    input logic                  s_arready_i,
    input logic     [S_ID_W-1:0] s_arid_i,
    input hs_addr_t              s_araddr_i,
    input logic     [       7:0] s_arlen_i,
    input logic                  s_rvalid_i,
    input logic                  s_rready_i,
    input logic     [S_ID_W-1:0] s_rid_i,
    input hs_data_t              s_rdata_i,
    input logic     [       1:0] s_rresp_i,
    input logic                  s_rlast_i,

    // AXI4 manager
    input logic                  m_awvalid_i,
    input logic                  m_awready_i,
    input logic     [M_ID_W-1:0] m_awid_i,
    input hs_addr_t              m_awaddr_i,
    input logic     [       7:0] m_awlen_i,
    input logic     [       2:0] m_awsize_i,
    input logic     [       1:0] m_awburst_i,
    input logic                  m_wvalid_i,
    input logic                  m_wready_i,
    input hs_data_t              m_wdata_i,
    input hs_strb_t              m_wstrb_i,
    input logic                  m_wlast_i,
    input logic                  m_bvalid_i,
    input logic                  m_bready_i,
    input logic                  m_arvalid_i,
    input logic                  m_arready_i,
    input logic     [M_ID_W-1:0] m_arid_i,
    input hs_addr_t              m_araddr_i,
    input logic     [       7:0] m_arlen_i,
    input logic     [       2:0] m_arsize_i,
    input logic     [       1:0] m_arburst_i,
    input logic                  m_rvalid_i,
    input logic                  m_rready_i,

    // APB
    input logic                  psel_i,
    input logic                  penable_i,
    input logic                  pwrite_i,
    input logic [APB_ADDR_W-1:0] paddr_i,
    input logic                  pready_i,
    input logic [APB_DATA_W-1:0] prdata_i,
    input logic                  pslverr_i
);

  // Failures are counted so that the test's verdict includes them
  `define TB_ASSERT(name, prop) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else begin \
      hs_tb_pkg::protocol_errors++; \
      $error("protocol: %s", `"name`"); \
    end

  // Subordinate port outputs
  `TB_ASSERT(s_ready_known, !$isunknown({s_awready_i, s_wready_i, s_arready_i, s_bvalid_i,
                                         s_rvalid_i}))
  `TB_ASSERT(s_b_known, s_bvalid_i |-> !$isunknown({s_bid_i, s_bresp_i}))
  `TB_ASSERT(s_r_known, s_rvalid_i |-> !$isunknown({s_rid_i, s_rresp_i, s_rlast_i}))
  `TB_ASSERT(s_b_stable, s_bvalid_i && !s_bready_i |=> s_bvalid_i && $stable({s_bid_i, s_bresp_i}))
  `TB_ASSERT(s_r_stable, s_rvalid_i && !s_rready_i |=> s_rvalid_i && $stable
                         ({s_rid_i, s_rdata_i, s_rresp_i, s_rlast_i}))

  // Requester model outputs
  `TB_ASSERT(s_aw_stable, s_awvalid_i && !s_awready_i |=> s_awvalid_i && $stable
                          ({s_awid_i, s_awaddr_i, s_awlen_i}))
  `TB_ASSERT(s_ar_stable, s_arvalid_i && !s_arready_i |=> s_arvalid_i && $stable
                          ({s_arid_i, s_araddr_i, s_arlen_i}))
  `TB_ASSERT(s_w_stable, s_wvalid_i && !s_wready_i |=> s_wvalid_i && $stable(s_wlast_i))

  // Manager port outputs
  `TB_ASSERT(m_valid_known, !$isunknown({m_awvalid_i, m_wvalid_i, m_arvalid_i, m_bready_i,
                                         m_rready_i}))
  `TB_ASSERT(m_aw_known, m_awvalid_i |-> !$isunknown({m_awid_i, m_awaddr_i, m_awlen_i, m_awsize_i,
                                                      m_awburst_i}))
  `TB_ASSERT(m_ar_known, m_arvalid_i |-> !$isunknown({m_arid_i, m_araddr_i, m_arlen_i, m_arsize_i,
                                                      m_arburst_i}))
  `TB_ASSERT(m_w_known, m_wvalid_i |-> !$isunknown({m_wstrb_i, m_wlast_i}))
  `TB_ASSERT(m_aw_stable, m_awvalid_i && !m_awready_i |=> m_awvalid_i && $stable
                          ({m_awid_i, m_awaddr_i, m_awlen_i, m_awsize_i, m_awburst_i}))
  `TB_ASSERT(m_ar_stable, m_arvalid_i && !m_arready_i |=> m_arvalid_i && $stable
                          ({m_arid_i, m_araddr_i, m_arlen_i, m_arsize_i, m_arburst_i}))
  `TB_ASSERT(m_w_stable, m_wvalid_i && !m_wready_i |=> m_wvalid_i && $stable
                         ({m_wdata_i, m_wstrb_i, m_wlast_i}))
  `TB_ASSERT(m_ar_line,
             m_arvalid_i |-> m_arlen_i == 8'd1 && m_arsize_i == 3'd5 && m_arburst_i == 2'd1)
  `TB_ASSERT(m_aw_line,
             m_awvalid_i |-> m_awlen_i == 8'd1 && m_awsize_i == 3'd5 && m_awburst_i == 2'd1)

  // APB
  `TB_ASSERT(apb_known, psel_i && penable_i |-> !$isunknown({pready_i, pslverr_i}))
  `TB_ASSERT(apb_rdata_known, psel_i && penable_i && pready_i && !pwrite_i |-> !$isunknown(prdata_i
                                                                                              ))
  `TB_ASSERT(apb_setup, psel_i && !penable_i |=> psel_i && penable_i && $stable({pwrite_i, paddr_i}
                                                                                   ))

  // No port accepts a transfer while the slice is in reset. The first edge
  // of a reset is skipped because at time zero the flops may not have seen
  // the reset yet.
  logic in_reset_q = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni && in_reset_q) begin
      reset_quiet :
      assert (!s_awready_i && !s_wready_i && !s_arready_i && !s_bvalid_i && !s_rvalid_i &&
              !m_awvalid_i && !m_wvalid_i && !m_arvalid_i)
      else begin
        hs_tb_pkg::protocol_errors++;
        $error("protocol: a port is active during reset: %b", {
               s_awready_i, s_wready_i, s_arready_i, s_bvalid_i, s_rvalid_i, m_awvalid_i,
               m_wvalid_i, m_arvalid_i});
      end
    end
    in_reset_q <= !rst_ni;
  end

  `undef TB_ASSERT

endmodule
