// Top-level testbench of the slice; the test is chosen with +TEST=name

module tb;
  import hs_pkg::*;
  import hs_tb_pkg::*;
  import hs_tb_regs_pkg::*;
  import hs_model_pkg::*;

  // The testbench counts cycles, so the clock runs in the default time unit
  localparam int HALF_PERIOD = 1;

  logic                        clk;
  logic                        rst_n;

  // AXI5 subordinate
  logic     [      S_ID_W-1:0] s_awid;
  hs_addr_t                    s_awaddr;
  logic     [             7:0] s_awlen;
  logic     [             2:0] s_awsize;
  logic     [             1:0] s_awburst;
  logic                        s_awlock;
  logic     [             3:0] s_awcache;
  logic     [             2:0] s_awprot;
  logic     [             5:0] s_awatop;
  logic     [    S_USER_W-1:0] s_awuser;
  logic                        s_awvalid;
  logic                        s_awready;
  hs_data_t                    s_wdata;
  hs_strb_t                    s_wstrb;
  logic                        s_wlast;
  logic                        s_wvalid;
  logic                        s_wready;
  logic     [      S_ID_W-1:0] s_bid;
  logic     [             1:0] s_bresp;
  logic                        s_bvalid;
  logic                        s_bready;
  logic     [      S_ID_W-1:0] s_arid;
  hs_addr_t                    s_araddr;
  logic     [             7:0] s_arlen;
  logic     [             2:0] s_arsize;
  logic     [             1:0] s_arburst;
  logic                        s_arlock;
  logic     [             3:0] s_arcache;
  logic     [             2:0] s_arprot;
  logic     [    S_USER_W-1:0] s_aruser;
  logic                        s_arvalid;
  logic                        s_arready;
  logic     [      S_ID_W-1:0] s_rid;
  hs_data_t                    s_rdata;
  logic     [             1:0] s_rresp;
  logic                        s_rlast;
  logic                        s_rvalid;
  logic                        s_rready;

  // AXI4 manager
  logic     [      M_ID_W-1:0] m_awid;
  hs_addr_t                    m_awaddr;
  logic     [             7:0] m_awlen;
  logic     [             2:0] m_awsize;
  logic     [             1:0] m_awburst;
  logic                        m_awvalid;
  logic                        m_awready;
  hs_data_t                    m_wdata;
  hs_strb_t                    m_wstrb;
  logic                        m_wlast;
  logic                        m_wvalid;
  logic                        m_wready;
  logic     [      M_ID_W-1:0] m_bid;
  logic     [             1:0] m_bresp;
  logic                        m_bvalid;
  logic                        m_bready;
  logic     [      M_ID_W-1:0] m_arid;
  hs_addr_t                    m_araddr;
  logic     [             7:0] m_arlen;
  logic     [             2:0] m_arsize;
  logic     [             1:0] m_arburst;
  logic                        m_arvalid;
  logic                        m_arready;
  logic     [      M_ID_W-1:0] m_rid;
  hs_data_t                    m_rdata;
  logic     [             1:0] m_rresp;
  logic                        m_rlast;
  logic                        m_rvalid;
  logic                        m_rready;

  // APB
  logic                        psel;
  logic                        penable;
  logic                        pwrite;
  logic     [  APB_ADDR_W-1:0] paddr;
  logic     [  APB_DATA_W-1:0] pwdata;
  logic     [APB_DATA_W/8-1:0] pstrb;
  logic     [             2:0] pprot;
  logic                        pready;
  logic     [  APB_DATA_W-1:0] prdata;
  logic                        pslverr;
  logic                        irq;

  // Clock
  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  hs_llc dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .s_awid_i   (s_awid),
      .s_awaddr_i (s_awaddr),
      .s_awlen_i  (s_awlen),
      .s_awsize_i (s_awsize),
      .s_awburst_i(s_awburst),
      .s_awlock_i (s_awlock),
      .s_awcache_i(s_awcache),
      .s_awprot_i (s_awprot),
      .s_awatop_i (s_awatop),
      .s_awuser_i (s_awuser),
      .s_awvalid_i(s_awvalid),
      .s_awready_o(s_awready),
      .s_wdata_i  (s_wdata),
      .s_wstrb_i  (s_wstrb),
      .s_wlast_i  (s_wlast),
      .s_wvalid_i (s_wvalid),
      .s_wready_o (s_wready),
      .s_bid_o    (s_bid),
      .s_bresp_o  (s_bresp),
      .s_bvalid_o (s_bvalid),
      .s_bready_i (s_bready),
      .s_arid_i   (s_arid),
      .s_araddr_i (s_araddr),
      .s_arlen_i  (s_arlen),
      .s_arsize_i (s_arsize),
      .s_arburst_i(s_arburst),
      .s_arlock_i (s_arlock),
      .s_arcache_i(s_arcache),
      .s_arprot_i (s_arprot),
      .s_aruser_i (s_aruser),
      .s_arvalid_i(s_arvalid),
      .s_arready_o(s_arready),
      .s_rid_o    (s_rid),
      .s_rdata_o  (s_rdata),
      .s_rresp_o  (s_rresp),
      .s_rlast_o  (s_rlast),
      .s_rvalid_o (s_rvalid),
      .s_rready_i (s_rready),
      .m_awid_o   (m_awid),
      .m_awaddr_o (m_awaddr),
      .m_awlen_o  (m_awlen),
      .m_awsize_o (m_awsize),
      .m_awburst_o(m_awburst),
      .m_awvalid_o(m_awvalid),
      .m_awready_i(m_awready),
      .m_wdata_o  (m_wdata),
      .m_wstrb_o  (m_wstrb),
      .m_wlast_o  (m_wlast),
      .m_wvalid_o (m_wvalid),
      .m_wready_i (m_wready),
      .m_bid_i    (m_bid),
      .m_bresp_i  (m_bresp),
      .m_bvalid_i (m_bvalid),
      .m_bready_o (m_bready),
      .m_arid_o   (m_arid),
      .m_araddr_o (m_araddr),
      .m_arlen_o  (m_arlen),
      .m_arsize_o (m_arsize),
      .m_arburst_o(m_arburst),
      .m_arvalid_o(m_arvalid),
      .m_arready_i(m_arready),
      .m_rid_i    (m_rid),
      .m_rdata_i  (m_rdata),
      .m_rresp_i  (m_rresp),
      .m_rlast_i  (m_rlast),
      .m_rvalid_i (m_rvalid),
      .m_rready_o (m_rready),
      .psel_i     (psel),
      .penable_i  (penable),
      .pwrite_i   (pwrite),
      .paddr_i    (paddr),
      .pwdata_i   (pwdata),
      .pstrb_i    (pstrb),
      .pprot_i    (pprot),
      .pready_o   (pready),
      .prdata_o   (prdata),
      .pslverr_o  (pslverr),
      .irq_o      (irq)
  );

  hs_tb_requester u_req (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .awid_o   (s_awid),
      .awaddr_o (s_awaddr),
      .awlen_o  (s_awlen),
      .awsize_o (s_awsize),
      .awburst_o(s_awburst),
      .awlock_o (s_awlock),
      .awcache_o(s_awcache),
      .awprot_o (s_awprot),
      .awatop_o (s_awatop),
      .awuser_o (s_awuser),
      .awvalid_o(s_awvalid),
      .awready_i(s_awready),
      .wdata_o  (s_wdata),
      .wstrb_o  (s_wstrb),
      .wlast_o  (s_wlast),
      .wvalid_o (s_wvalid),
      .wready_i (s_wready),
      .bid_i    (s_bid),
      .bresp_i  (s_bresp),
      .bvalid_i (s_bvalid),
      .bready_o (s_bready),
      .arid_o   (s_arid),
      .araddr_o (s_araddr),
      .arlen_o  (s_arlen),
      .arsize_o (s_arsize),
      .arburst_o(s_arburst),
      .arlock_o (s_arlock),
      .arcache_o(s_arcache),
      .arprot_o (s_arprot),
      .aruser_o (s_aruser),
      .arvalid_o(s_arvalid),
      .arready_i(s_arready),
      .rid_i    (s_rid),
      .rdata_i  (s_rdata),
      .rresp_i  (s_rresp),
      .rlast_i  (s_rlast),
      .rvalid_i (s_rvalid),
      .rready_o (s_rready)
  );

  hs_tb_memory u_mem (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .awid_i   (m_awid),
      .awaddr_i (m_awaddr),
      .awlen_i  (m_awlen),
      .awsize_i (m_awsize),
      .awburst_i(m_awburst),
      .awvalid_i(m_awvalid),
      .awready_o(m_awready),
      .wdata_i  (m_wdata),
      .wstrb_i  (m_wstrb),
      .wlast_i  (m_wlast),
      .wvalid_i (m_wvalid),
      .wready_o (m_wready),
      .bid_o    (m_bid),
      .bresp_o  (m_bresp),
      .bvalid_o (m_bvalid),
      .bready_i (m_bready),
      .arid_i   (m_arid),
      .araddr_i (m_araddr),
      .arlen_i  (m_arlen),
      .arsize_i (m_arsize),
      .arburst_i(m_arburst),
      .arvalid_i(m_arvalid),
      .arready_o(m_arready),
      .rid_o    (m_rid),
      .rdata_o  (m_rdata),
      .rresp_o  (m_rresp),
      .rlast_o  (m_rlast),
      .rvalid_o (m_rvalid),
      .rready_i (m_rready)
  );

  hs_tb_apb u_apb (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .psel_o   (psel),
      .penable_o(penable),
      .pwrite_o (pwrite),
      .paddr_o  (paddr),
      .pwdata_o (pwdata),
      .pstrb_o  (pstrb),
      .pprot_o  (pprot),
      .pready_i (pready),
      .prdata_i (prdata),
      .pslverr_i(pslverr)
  );

  hs_tb_protocol u_protocol (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .s_awvalid_i(s_awvalid),
      .s_awready_i(s_awready),
      .s_awid_i   (s_awid),
      .s_awaddr_i (s_awaddr),
      .s_awlen_i  (s_awlen),
      .s_wvalid_i (s_wvalid),
      .s_wready_i (s_wready),
      .s_wlast_i  (s_wlast),
      .s_bvalid_i (s_bvalid),
      .s_bready_i (s_bready),
      .s_bid_i    (s_bid),
      .s_bresp_i  (s_bresp),
      .s_arvalid_i(s_arvalid),
      .s_arready_i(s_arready),
      .s_arid_i   (s_arid),
      .s_araddr_i (s_araddr),
      .s_arlen_i  (s_arlen),
      .s_rvalid_i (s_rvalid),
      .s_rready_i (s_rready),
      .s_rid_i    (s_rid),
      .s_rdata_i  (s_rdata),
      .s_rresp_i  (s_rresp),
      .s_rlast_i  (s_rlast),
      .m_awvalid_i(m_awvalid),
      .m_awready_i(m_awready),
      .m_awid_i   (m_awid),
      .m_awaddr_i (m_awaddr),
      .m_awlen_i  (m_awlen),
      .m_awsize_i (m_awsize),
      .m_awburst_i(m_awburst),
      .m_wvalid_i (m_wvalid),
      .m_wready_i (m_wready),
      .m_wdata_i  (m_wdata),
      .m_wstrb_i  (m_wstrb),
      .m_wlast_i  (m_wlast),
      .m_bvalid_i (m_bvalid),
      .m_bready_i (m_bready),
      .m_arvalid_i(m_arvalid),
      .m_arready_i(m_arready),
      .m_arid_i   (m_arid),
      .m_araddr_i (m_araddr),
      .m_arlen_i  (m_arlen),
      .m_arsize_i (m_arsize),
      .m_arburst_i(m_arburst),
      .m_rvalid_i (m_rvalid),
      .m_rready_i (m_rready),
      .psel_i     (psel),
      .penable_i  (penable),
      .pwrite_i   (pwrite),
      .paddr_i    (paddr),
      .pready_i   (pready),
      .prdata_i   (prdata),
      .pslverr_i  (pslverr)
  );

  hs_tb_bound u_bound (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .cycle_i           (u_req.cycle),
      .ready_low_i       (u_mem.ready_low_bound),
      .read_wait_i       (u_mem.read_bound),
      .write_wait_i      (u_mem.write_bound),
      .memory_stalled_i  (u_mem.stalled),
      .response_low_i    (u_req.response_low_bound),
      .response_stalled_i(u_req.response_stalled),
      .psel_i            (psel),
      .penable_i         (penable),
      .pwrite_i          (pwrite),
      .paddr_i           (paddr),
      .pwdata_i          (pwdata),
      .pready_i          (pready),
      .prdata_i          (prdata)
  );

`ifndef HS_NO_ASSERT
  // The bound properties' writeback ages skip writes alive while a model
  // holds a ready low or a response back without limit
  always @(u_mem.stalled or u_req.response_stalled) begin
    hs_props_env_pkg::bounded = !(u_mem.stalled || u_req.response_stalled);
  end
`endif

  // Shared objects
  hs_mem_store  mem;
  hs_scoreboard sb;
  hs_model      model;

  initial begin
    mem   = new();
    sb    = new(mem);
    model = new();
    sb.verbose = $test$plusargs("VERBOSE");
    u_req.sb = sb;
    u_mem.sb = sb;
    u_mem.mem = mem;
    u_bound.sb = sb;
  end

  // Cycle count, and outcome statistics from the commit record
  longint      cycle;
  int unsigned stat_outcome  [4];
  int unsigned stat_predicted[4];
  int unsigned stat_commits;
  hs_commit_t  last_commit;

  // Every commit with its cycle, for tests that check an order
  hs_commit_t  commit_log    [$];
  longint      commit_cycle  [$];

  always_ff @(posedge clk) cycle <= cycle + 1;

  bit verbose;

  initial verbose = $test$plusargs("VERBOSE");

  // Commit monitor: bank 0 first in a shared cycle
  hs_maint_view_t maint_view;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int b = 0; b < NUM_TAG_BANKS; b++) begin
        if (dut.commit_valid[b] === 1'b1) begin
          automatic hs_commit_t rec = dut.commit_rec[b];
          if ($isunknown(rec)) begin
            hs_tb_pkg::protocol_errors++;
            $error("monitor: bank %0d commit record has unknown bits", b);
          end
          if (verbose)
            $display(
                "%0d commit bank %0d op %s replay %0d merged %0d from_fill %0d line %h outcome %s way %0d mshr %0d resp %s",
                cycle,
                b,
                rec.op.name(),
                rec.replay,
                rec.merged,
                rec.from_fill,
                rec.line,
                rec.outcome.name(),
                rec.way,
                rec.mshr,
                rec.resp.name()
            );
          // Maintenance moves data as the model's state before the commit
          // says
          if (rec.op == OP_MAINT) begin
            maint_view = model.maint_view(rec);
            sb.maint(rec.maint.kind, maint_view.valid, maint_view.dirty, maint_view.line);
            if (maint_view.tag_ue && rec.maint.by_way && rec.maint.kind != MAINT_CLEAN)
              sb.drop_line(maint_view.line);
          end
          sb.commit(rec);
          model.commit(rec);
          maint_monitor(rec, maint_view);
          commit_log.push_back(rec);
          commit_cycle.push_back(cycle);
          stat_commits++;
          stat_outcome[rec.outcome]++;
          if (rec.predicted) stat_predicted[rec.outcome]++;
          last_commit = rec;
        end else if (dut.commit_valid[b] !== 1'b0) begin
          hs_tb_pkg::protocol_errors++;
          $error("monitor: bank %0d commit_valid is unknown", b);
        end
      end
    end
  end

  // First cycle of each address channel's readiness after a reset, in the
  // requester's cycle count
  longint first_arready;
  longint first_awready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_arready = -1;
      first_awready = -1;
    end else begin
      if (s_arready === 1'b1 && first_arready < 0) first_arready = u_req.cycle;
      if (s_awready === 1'b1 && first_awready < 0) first_awready = u_req.cycle;
    end
  end

  // Cycle watchdog: a hard limit per test and a progress limit while
  // transfers are outstanding
  longint max_cycles = 200000;
  longint stall_limit = 20000;

  always @(posedge clk) begin
    if (cycle > max_cycles) begin
      hs_tb_pkg::protocol_errors++;
      $error("watchdog: test ran past %0d cycles", max_cycles);
      finish_test();
    end
    if (rst_n && sb != null && sb.outstanding() > 0 && cycle - u_req.last_progress > stall_limit) begin
      hs_tb_pkg::protocol_errors++;
      $error("watchdog: %0d transfers outstanding and no response for %0d cycles",
             sb.outstanding(), stall_limit);
      finish_test();
    end
  end

  `include "hs_tb_tests.svh"

endmodule
