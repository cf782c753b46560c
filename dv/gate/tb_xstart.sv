// Reset from unknown register contents in the synthesized netlist
//
// Every register of the netlist starts unknown and the inputs are idle. After
// the reset has been held and released, each handshake output, PREADY, PSLVERR
// and the interrupt must be known in every cycle that follows.

module tb_xstart;

  import hs_pkg::*;

  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned CHECK_CYCLES = 200;

  logic clk;
  logic rst_n;

  logic s_awready;
  logic s_wready;
  logic [S_ID_W-1:0] s_bid;
  logic [1:0] s_bresp;
  logic s_bvalid;
  logic s_arready;
  logic [S_ID_W-1:0] s_rid;
  hs_data_t s_rdata;
  logic [1:0] s_rresp;
  logic s_rlast;
  logic s_rvalid;
  logic [M_ID_W-1:0] m_awid;
  hs_addr_t m_awaddr;
  logic [7:0] m_awlen;
  logic [2:0] m_awsize;
  logic [1:0] m_awburst;
  logic m_awvalid;
  hs_data_t m_wdata;
  hs_strb_t m_wstrb;
  logic m_wlast;
  logic m_wvalid;
  logic m_bready;
  logic [M_ID_W-1:0] m_arid;
  hs_addr_t m_araddr;
  logic [7:0] m_arlen;
  logic [2:0] m_arsize;
  logic [1:0] m_arburst;
  logic m_arvalid;
  logic m_rready;
  logic pready;
  logic [APB_DATA_W-1:0] prdata;
  logic pslverr;
  logic irq;

  hs_llc_gates u_gates (
      .clk_i(clk),
      .rst_ni(rst_n),
      .s_awid_i('0),
      .s_awaddr_i('0),
      .s_awlen_i('0),
      .s_awsize_i('0),
      .s_awburst_i('0),
      .s_awlock_i('0),
      .s_awcache_i('0),
      .s_awprot_i('0),
      .s_awatop_i('0),
      .s_awuser_i('0),
      .s_awvalid_i('0),
      .s_awready_o(s_awready),
      .s_wdata_i('0),
      .s_wstrb_i('0),
      .s_wlast_i('0),
      .s_wvalid_i('0),
      .s_wready_o(s_wready),
      .s_bid_o(s_bid),
      .s_bresp_o(s_bresp),
      .s_bvalid_o(s_bvalid),
      .s_bready_i('0),
      .s_arid_i('0),
      .s_araddr_i('0),
      .s_arlen_i('0),
      .s_arsize_i('0),
      .s_arburst_i('0),
      .s_arlock_i('0),
      .s_arcache_i('0),
      .s_arprot_i('0),
      .s_aruser_i('0),
      .s_arvalid_i('0),
      .s_arready_o(s_arready),
      .s_rid_o(s_rid),
      .s_rdata_o(s_rdata),
      .s_rresp_o(s_rresp),
      .s_rlast_o(s_rlast),
      .s_rvalid_o(s_rvalid),
      .s_rready_i('0),
      .m_awid_o(m_awid),
      .m_awaddr_o(m_awaddr),
      .m_awlen_o(m_awlen),
      .m_awsize_o(m_awsize),
      .m_awburst_o(m_awburst),
      .m_awvalid_o(m_awvalid),
      .m_awready_i('0),
      .m_wdata_o(m_wdata),
      .m_wstrb_o(m_wstrb),
      .m_wlast_o(m_wlast),
      .m_wvalid_o(m_wvalid),
      .m_wready_i('0),
      .m_bid_i('0),
      .m_bresp_i('0),
      .m_bvalid_i('0),
      .m_bready_o(m_bready),
      .m_arid_o(m_arid),
      .m_araddr_o(m_araddr),
      .m_arlen_o(m_arlen),
      .m_arsize_o(m_arsize),
      .m_arburst_o(m_arburst),
      .m_arvalid_o(m_arvalid),
      .m_arready_i('0),
      .m_rid_i('0),
      .m_rdata_i('0),
      .m_rresp_i('0),
      .m_rlast_i('0),
      .m_rvalid_i('0),
      .m_rready_o(m_rready),
      .psel_i('0),
      .penable_i('0),
      .pwrite_i('0),
      .paddr_i('0),
      .pwdata_i('0),
      .pstrb_i('0),
      .pprot_i('0),
      .pready_o(pready),
      .prdata_o(prdata),
      .pslverr_o(pslverr),
      .irq_o(irq)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Control outputs
  logic [12:0] controls;

  assign controls = {
    s_awready,
    s_wready,
    s_bvalid,
    s_arready,
    s_rvalid,
    m_awvalid,
    m_wvalid,
    m_bready,
    m_arvalid,
    m_rready,
    pready,
    pslverr,
    irq
  };

  localparam string NAMES[13] = '{
      "s_awready",
      "s_wready",
      "s_bvalid",
      "s_arready",
      "s_rvalid",
      "m_awvalid",
      "m_wvalid",
      "m_bready",
      "m_arvalid",
      "m_rready",
      "pready",
      "pslverr",
      "irq"
  };

  int unsigned unknown;

  initial begin
    unknown = 0;
    rst_n   = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (CHECK_CYCLES) begin
      @(negedge clk);
      for (int i = 0; i < 13; i++) begin
        if ($isunknown(controls[12-i])) begin
          unknown++;
          if (unknown <= 20) $error("xstart: %s is unknown at %0t", NAMES[i], $time);
        end
      end
    end
    if (unknown == 0) begin
      $display("xstart: every control output known for %0d cycles after reset", CHECK_CYCLES);
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d unknown control outputs", unknown);
    end
    $finish;
  end

endmodule
