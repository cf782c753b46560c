// Synthesized netlist beside the RTL of the top-level testbench
//
// The netlist (module hs_llc_gates) takes the inputs of the testbench's RTL
// instance and starts from unknown register contents. Once reset has been
// released, every cycle its handshake outputs and the interrupt must match the
// RTL and be known, and so must the payload of every valid transfer (written
// bytes only on the manager's W channel). The testbench is bound to this
// module unchanged, so the test passes only if both the RTL and the netlist
// run it.

module hs_gate_shadow;

  import hs_pkg::*;

  // Netlist outputs
  logic gate_s_awready;
  logic gate_s_wready;
  logic [S_ID_W-1:0] gate_s_bid;
  logic [1:0] gate_s_bresp;
  logic gate_s_bvalid;
  logic gate_s_arready;
  logic [S_ID_W-1:0] gate_s_rid;
  hs_data_t gate_s_rdata;
  logic [1:0] gate_s_rresp;
  logic gate_s_rlast;
  logic gate_s_rvalid;
  logic [M_ID_W-1:0] gate_m_awid;
  hs_addr_t gate_m_awaddr;
  logic [7:0] gate_m_awlen;
  logic [2:0] gate_m_awsize;
  logic [1:0] gate_m_awburst;
  logic gate_m_awvalid;
  hs_data_t gate_m_wdata;
  hs_strb_t gate_m_wstrb;
  logic gate_m_wlast;
  logic gate_m_wvalid;
  logic gate_m_bready;
  logic [M_ID_W-1:0] gate_m_arid;
  hs_addr_t gate_m_araddr;
  logic [7:0] gate_m_arlen;
  logic [2:0] gate_m_arsize;
  logic [1:0] gate_m_arburst;
  logic gate_m_arvalid;
  logic gate_m_rready;
  logic gate_pready;
  logic [APB_DATA_W-1:0] gate_prdata;
  logic gate_pslverr;
  logic gate_irq;

  hs_llc_gates u_gates (
      .clk_i(tb.dut.clk_i),
      .rst_ni(tb.dut.rst_ni),
      .s_awid_i(tb.dut.s_awid_i),
      .s_awaddr_i(tb.dut.s_awaddr_i),
      .s_awlen_i(tb.dut.s_awlen_i),
      .s_awsize_i(tb.dut.s_awsize_i),
      .s_awburst_i(tb.dut.s_awburst_i),
      .s_awlock_i(tb.dut.s_awlock_i),
      .s_awcache_i(tb.dut.s_awcache_i),
      .s_awprot_i(tb.dut.s_awprot_i),
      .s_awatop_i(tb.dut.s_awatop_i),
      .s_awuser_i(tb.dut.s_awuser_i),
      .s_awvalid_i(tb.dut.s_awvalid_i),
      .s_awready_o(gate_s_awready),
      .s_wdata_i(tb.dut.s_wdata_i),
      .s_wstrb_i(tb.dut.s_wstrb_i),
      .s_wlast_i(tb.dut.s_wlast_i),
      .s_wvalid_i(tb.dut.s_wvalid_i),
      .s_wready_o(gate_s_wready),
      .s_bid_o(gate_s_bid),
      .s_bresp_o(gate_s_bresp),
      .s_bvalid_o(gate_s_bvalid),
      .s_bready_i(tb.dut.s_bready_i),
      .s_arid_i(tb.dut.s_arid_i),
      .s_araddr_i(tb.dut.s_araddr_i),
      .s_arlen_i(tb.dut.s_arlen_i),
      .s_arsize_i(tb.dut.s_arsize_i),
      .s_arburst_i(tb.dut.s_arburst_i),
      .s_arlock_i(tb.dut.s_arlock_i),
      .s_arcache_i(tb.dut.s_arcache_i),
      .s_arprot_i(tb.dut.s_arprot_i),
      .s_aruser_i(tb.dut.s_aruser_i),
      .s_arvalid_i(tb.dut.s_arvalid_i),
      .s_arready_o(gate_s_arready),
      .s_rid_o(gate_s_rid),
      .s_rdata_o(gate_s_rdata),
      .s_rresp_o(gate_s_rresp),
      .s_rlast_o(gate_s_rlast),
      .s_rvalid_o(gate_s_rvalid),
      .s_rready_i(tb.dut.s_rready_i),
      .m_awid_o(gate_m_awid),
      .m_awaddr_o(gate_m_awaddr),
      .m_awlen_o(gate_m_awlen),
      .m_awsize_o(gate_m_awsize),
      .m_awburst_o(gate_m_awburst),
      .m_awvalid_o(gate_m_awvalid),
      .m_awready_i(tb.dut.m_awready_i),
      .m_wdata_o(gate_m_wdata),
      .m_wstrb_o(gate_m_wstrb),
      .m_wlast_o(gate_m_wlast),
      .m_wvalid_o(gate_m_wvalid),
      .m_wready_i(tb.dut.m_wready_i),
      .m_bid_i(tb.dut.m_bid_i),
      .m_bresp_i(tb.dut.m_bresp_i),
      .m_bvalid_i(tb.dut.m_bvalid_i),
      .m_bready_o(gate_m_bready),
      .m_arid_o(gate_m_arid),
      .m_araddr_o(gate_m_araddr),
      .m_arlen_o(gate_m_arlen),
      .m_arsize_o(gate_m_arsize),
      .m_arburst_o(gate_m_arburst),
      .m_arvalid_o(gate_m_arvalid),
      .m_arready_i(tb.dut.m_arready_i),
      .m_rid_i(tb.dut.m_rid_i),
      .m_rdata_i(tb.dut.m_rdata_i),
      .m_rresp_i(tb.dut.m_rresp_i),
      .m_rlast_i(tb.dut.m_rlast_i),
      .m_rvalid_i(tb.dut.m_rvalid_i),
      .m_rready_o(gate_m_rready),
      .psel_i(tb.dut.psel_i),
      .penable_i(tb.dut.penable_i),
      .pwrite_i(tb.dut.pwrite_i),
      .paddr_i(tb.dut.paddr_i),
      .pwdata_i(tb.dut.pwdata_i),
      .pstrb_i(tb.dut.pstrb_i),
      .pprot_i(tb.dut.pprot_i),
      .pready_o(gate_pready),
      .prdata_o(gate_prdata),
      .pslverr_o(gate_pslverr),
      .irq_o(gate_irq)
  );

  // Comparison at the falling edge, away from input changes
  int unsigned compared;
  int unsigned mismatches;
  bit          started;

  initial begin
    compared   = 0;
    mismatches = 0;
    started    = 1'b0;
  end

  function automatic void compare(string name, logic [DATA_W-1:0] rtl, logic [DATA_W-1:0] gates);
    if (gates !== rtl) begin
      mismatches++;
      if (mismatches <= 20) begin
        $error("gates: %s is %h in the netlist and %h in the RTL", name, gates, rtl);
      end
    end
  endfunction

  function automatic logic [DATA_W-1:0] strobed(hs_data_t data, hs_strb_t strb);
    logic [DATA_W-1:0] bytes;
    for (int unsigned i = 0; i < BEAT_BYTES; i++) begin
      bytes[8*i+:8] = strb[i] ? data[8*i+:8] : 8'h00;
    end
    return bytes;
  endfunction

  always @(negedge tb.clk) begin
    if (tb.rst_n === 1'b1) begin
      started = 1'b1;
    end
    if (started && (tb.rst_n === 1'b1)) begin
      compared++;

      // Handshakes and the interrupt
      compare("s_awready", tb.dut.s_awready_o, gate_s_awready);
      compare("s_wready", tb.dut.s_wready_o, gate_s_wready);
      compare("s_bvalid", tb.dut.s_bvalid_o, gate_s_bvalid);
      compare("s_arready", tb.dut.s_arready_o, gate_s_arready);
      compare("s_rvalid", tb.dut.s_rvalid_o, gate_s_rvalid);
      compare("m_awvalid", tb.dut.m_awvalid_o, gate_m_awvalid);
      compare("m_wvalid", tb.dut.m_wvalid_o, gate_m_wvalid);
      compare("m_bready", tb.dut.m_bready_o, gate_m_bready);
      compare("m_arvalid", tb.dut.m_arvalid_o, gate_m_arvalid);
      compare("m_rready", tb.dut.m_rready_o, gate_m_rready);
      compare("pready", tb.dut.pready_o, gate_pready);
      compare("irq", tb.dut.irq_o, gate_irq);

      // Payloads of valid transfers
      if (tb.dut.s_bvalid_o === 1'b1) begin
        compare("s_bid", tb.dut.s_bid_o, gate_s_bid);
        compare("s_bresp", tb.dut.s_bresp_o, gate_s_bresp);
      end
      if (tb.dut.s_rvalid_o === 1'b1) begin
        compare("s_rid", tb.dut.s_rid_o, gate_s_rid);
        compare("s_rdata", tb.dut.s_rdata_o, gate_s_rdata);
        compare("s_rresp", tb.dut.s_rresp_o, gate_s_rresp);
        compare("s_rlast", tb.dut.s_rlast_o, gate_s_rlast);
      end
      if (tb.dut.m_awvalid_o === 1'b1) begin
        compare("m_awid", tb.dut.m_awid_o, gate_m_awid);
        compare("m_awaddr", tb.dut.m_awaddr_o, gate_m_awaddr);
        compare("m_awlen", tb.dut.m_awlen_o, gate_m_awlen);
        compare("m_awsize", tb.dut.m_awsize_o, gate_m_awsize);
        compare("m_awburst", tb.dut.m_awburst_o, gate_m_awburst);
      end
      if (tb.dut.m_wvalid_o === 1'b1) begin
        compare("m_wstrb", tb.dut.m_wstrb_o, gate_m_wstrb);
        compare("m_wdata", strobed(tb.dut.m_wdata_o, tb.dut.m_wstrb_o), strobed(
                gate_m_wdata, gate_m_wstrb));
        compare("m_wlast", tb.dut.m_wlast_o, gate_m_wlast);
      end
      if (tb.dut.m_arvalid_o === 1'b1) begin
        compare("m_arid", tb.dut.m_arid_o, gate_m_arid);
        compare("m_araddr", tb.dut.m_araddr_o, gate_m_araddr);
        compare("m_arlen", tb.dut.m_arlen_o, gate_m_arlen);
        compare("m_arsize", tb.dut.m_arsize_o, gate_m_arsize);
        compare("m_arburst", tb.dut.m_arburst_o, gate_m_arburst);
      end
      if ((tb.psel === 1'b1) && (tb.penable === 1'b1) && (tb.dut.pready_o === 1'b1)) begin
        compare("pslverr", tb.dut.pslverr_o, gate_pslverr);
        if (tb.pwrite === 1'b0) begin
          compare("prdata", tb.dut.prdata_o, gate_prdata);
        end
      end
    end
  end

  final begin
    $display("gates: %0d cycles compared, %0d mismatches", compared, mismatches);
  end

endmodule

bind tb hs_gate_shadow u_gate_shadow ();
