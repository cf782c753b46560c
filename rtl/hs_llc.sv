// Halstead-LLC slice top level
//
// Requests enter through the ingress and wait in per-bank queues of the tag
// pipeline. Every replacement decision is taken when an operation commits in
// the tag pipeline, and the other units only move data: the data array, the MSHR
// file with its fills, and the writeback buffer with the manager port.

module hs_llc
  import hs_pkg::*;
(
  input  logic                       clk_i,
  input  logic                       rst_ni,

  // AXI5 subordinate
  input  logic [S_ID_W-1:0]          s_awid_i,
  input  hs_addr_t                   s_awaddr_i,
  input  logic [7:0]                 s_awlen_i,
  input  logic [2:0]                 s_awsize_i,
  input  logic [1:0]                 s_awburst_i,
  input  logic                       s_awlock_i,
  input  logic [3:0]                 s_awcache_i,
  input  logic [2:0]                 s_awprot_i,
  input  logic [5:0]                 s_awatop_i,
  input  logic [S_USER_W-1:0]        s_awuser_i,
  input  logic                       s_awvalid_i,
  output logic                       s_awready_o,
  input  hs_data_t                   s_wdata_i,
  input  hs_strb_t                   s_wstrb_i,
  input  logic                       s_wlast_i,
  input  logic                       s_wvalid_i,
  output logic                       s_wready_o,
  output logic [S_ID_W-1:0]          s_bid_o,
  output logic [1:0]                 s_bresp_o,
  output logic                       s_bvalid_o,
  input  logic                       s_bready_i,
  input  logic [S_ID_W-1:0]          s_arid_i,
  input  hs_addr_t                   s_araddr_i,
  input  logic [7:0]                 s_arlen_i,
  input  logic [2:0]                 s_arsize_i,
  input  logic [1:0]                 s_arburst_i,
  input  logic                       s_arlock_i,
  input  logic [3:0]                 s_arcache_i,
  input  logic [2:0]                 s_arprot_i,
  input  logic [S_USER_W-1:0]        s_aruser_i,
  input  logic                       s_arvalid_i,
  output logic                       s_arready_o,
  output logic [S_ID_W-1:0]          s_rid_o,
  output hs_data_t                   s_rdata_o,
  output logic [1:0]                 s_rresp_o,
  output logic                       s_rlast_o,
  output logic                       s_rvalid_o,
  input  logic                       s_rready_i,

  // AXI4 manager
  output logic [M_ID_W-1:0]          m_awid_o,
  output hs_addr_t                   m_awaddr_o,
  output logic [7:0]                 m_awlen_o,
  output logic [2:0]                 m_awsize_o,
  output logic [1:0]                 m_awburst_o,
  output logic                       m_awvalid_o,
  input  logic                       m_awready_i,
  output hs_data_t                   m_wdata_o,
  output hs_strb_t                   m_wstrb_o,
  output logic                       m_wlast_o,
  output logic                       m_wvalid_o,
  input  logic                       m_wready_i,
  input  logic [M_ID_W-1:0]          m_bid_i,
  input  logic [1:0]                 m_bresp_i,
  input  logic                       m_bvalid_i,
  output logic                       m_bready_o,
  output logic [M_ID_W-1:0]          m_arid_o,
  output hs_addr_t                   m_araddr_o,
  output logic [7:0]                 m_arlen_o,
  output logic [2:0]                 m_arsize_o,
  output logic [1:0]                 m_arburst_o,
  output logic                       m_arvalid_o,
  input  logic                       m_arready_i,
  input  logic [M_ID_W-1:0]          m_rid_i,
  input  hs_data_t                   m_rdata_i,
  input  logic [1:0]                 m_rresp_i,
  input  logic                       m_rlast_i,
  input  logic                       m_rvalid_i,
  output logic                       m_rready_o,

  // APB4
  input  logic                       psel_i,
  input  logic                       penable_i,
  input  logic                       pwrite_i,
  input  logic [APB_ADDR_W-1:0]      paddr_i,
  input  logic [APB_DATA_W-1:0]      pwdata_i,
  input  logic [APB_DATA_W/8-1:0]    pstrb_i,
  input  logic [2:0]                 pprot_i,
  output logic                       pready_o,
  output logic [APB_DATA_W-1:0]      prdata_o,
  output logic                       pslverr_o,

  output logic                       irq_o
);

  `include "hs_assert.svh"

  // Configuration and start-up
  hs_cfg_t                           cfg;
  logic                              cfg_drain_req;
  logic                              cfg_drain_idle;
  logic                              tag_init_done;
  logic                              owner_init_done;
  logic                              pred_init_done;
  logic                              init_done;

  assign init_done = tag_init_done && owner_init_done && pred_init_done;

  // Requests and write responses
  logic [NUM_TAG_BANKS-1:0]          req_valid;
  hs_req_t [NUM_TAG_BANKS-1:0]       req;
  logic [NUM_TAG_BANKS-1:0]          req_ready;
  logic [BRESP_SOURCES-1:0]          bresp_valid;
  hs_bresp_t [BRESP_SOURCES-1:0]     bresp;

  // WDB and RDB ports
  logic                              wdb_rd_valid;
  hs_wdb_rd_t                        wdb_rd;
  hs_wdb_data_t                      wdb_rd_data;
  logic                              rdb_wr_valid;
  hs_rdb_wr_t                        rdb_wr;
  logic                              wbb_wr_valid;
  hs_wbb_wr_t                        wbb_wr;

  // MSHR file
  logic                              replay_valid;
  hs_req_t                           replay;
  logic                              replay_ready;
  logic                              replay_wait;
  logic [NUM_MSHRS-1:0]              mshr_valid;
  hs_line_t [NUM_MSHRS-1:0]          mshr_line;
  logic [NUM_MSHRS-1:0]              mshr_holds_way;
  hs_way_t [NUM_MSHRS-1:0]           mshr_way;
  logic [NUM_TAG_BANKS-1:0]          mshr_rsv_valid;
  hs_mshr_idx_t [NUM_TAG_BANKS-1:0]  mshr_rsv_idx;
  logic [NUM_TAG_BANKS-1:0]          mshr_take;
  logic [NUM_TAG_BANKS-1:0]          mshr_alloc_valid;
  hs_mshr_alloc_t [NUM_TAG_BANKS-1:0] mshr_alloc;
  logic [NUM_TAG_BANKS-1:0]          mshr_unrsv_valid;
  hs_mshr_idx_t [NUM_TAG_BANKS-1:0]  mshr_unrsv;
  logic [NUM_MSHRS-1:0]              mshr_full;
  logic [NUM_TAG_BANKS-1:0]          mshr_append_valid;
  hs_append_t [NUM_TAG_BANKS-1:0]    mshr_append;
  logic                              fetch_valid;
  hs_fetch_t                         fetch;
  logic                              fetch_ready;
  logic                              fill_valid;
  hs_fill_beat_t                     fill;
  logic                              fill_ready;
  logic                              fill_op_valid;
  hs_fill_op_t                       fill_op;
  logic                              fill_op_ready;
  logic [NUM_WBB-1:0]                replay_wbb;
  logic [NUM_OWT-1:0]                replay_owt;

  // Writeback buffer and outstanding writes
  logic [NUM_WBB-1:0]                wbb_valid;
  hs_line_t [NUM_WBB-1:0]            wbb_line;
  logic [NUM_WBB-1:0]                wbb_around;
  logic [NUM_WBB-1:0]                wbb_newest;
  logic [NUM_OWT-1:0]                owt_valid;
  hs_line_t [NUM_OWT-1:0]            owt_line;
  logic                              owt_alloc_valid;
  hs_wbb_idx_t                       owt_alloc_wbb;
  hs_owt_idx_t                       owt_alloc_idx;
  logic [NUM_OWT-1:0]                owt_retire;
  logic [NUM_TAG_BANKS-1:0]          wbb_rsv_valid;
  hs_wbb_idx_t [NUM_TAG_BANKS-1:0]   wbb_rsv_idx;
  logic [NUM_TAG_BANKS-1:0]          wbb_take;
  logic [NUM_TAG_BANKS-1:0]          wbb_alloc_valid;
  hs_wbb_alloc_t [NUM_TAG_BANKS-1:0] wbb_alloc;
  logic [NUM_TAG_BANKS-1:0]          wbb_unrsv_valid;
  hs_wbb_idx_t [NUM_TAG_BANKS-1:0]   wbb_unrsv;
  logic [NUM_TAG_BANKS-1:0]          wbb_pin_valid;
  hs_wbb_idx_t [NUM_TAG_BANKS-1:0]   wbb_pin;
  logic [NUM_TAG_BANKS-1:0]          wbb_unpin_valid;
  hs_wbb_idx_t [NUM_TAG_BANKS-1:0]   wbb_unpin;

  // Data array operations
  logic [NUM_TAG_BANKS-1:0]          dop_valid;
  hs_dop_t [NUM_TAG_BANKS-1:0]       dop;
  logic [NUM_DATA_BANKS-1:0]         dq_pop;

  // Replacement engine
  logic                              pred_valid;
  hs_pred_req_t                      pred_req;
  logic                              pred_ready;
  logic                              pred_idle;
  hs_pred_partial_t [NUM_POLICIES-1:0] pred_partial;
  logic                              train_valid;
  hs_train_req_t                     train;
  logic [NUM_TAG_BANKS-1:0]          owner_rd_valid;
  hs_set_t [NUM_TAG_BANKS-1:0]       owner_rd_set;
  hs_owner_t [NUM_TAG_BANKS-1:0]     owner;
  hs_policy_t [DOMINANT_AHEAD-1:0]   dominant;
  logic                              reseed;
  logic                              score_clear;

  // Maintenance
  logic                              maint_start;
  hs_maint_cmd_t                     maint_cmd;
  logic                              maint_done;
  logic                              maint_error;
  logic [NUM_TAG_BANKS-1:0]          maint_valid;
  hs_req_t [NUM_TAG_BANKS-1:0]       maint_req;
  logic [NUM_TAG_BANKS-1:0]          maint_hold;
  logic [NUM_TAG_BANKS-1:0]          maint_issue;
  logic                              m_b_take;

  // Commit record and errors. The testbench's commit monitor binds to
  // commit_valid and commit_rec.
  logic [NUM_TAG_BANKS-1:0]          commit_valid;
  hs_commit_t [NUM_TAG_BANKS-1:0]    commit_rec;
  logic [ERR_PORTS-1:0]              err_valid;
  hs_err_evt_t [ERR_PORTS-1:0]       err;

  hs_ingress u_ingress (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .open_i              (init_done),
    .s_awid_i            (s_awid_i),
    .s_awaddr_i          (s_awaddr_i),
    .s_awlen_i           (s_awlen_i),
    .s_awsize_i          (s_awsize_i),
    .s_awburst_i         (s_awburst_i),
    .s_awlock_i          (s_awlock_i),
    .s_awcache_i         (s_awcache_i),
    .s_awprot_i          (s_awprot_i),
    .s_awatop_i          (s_awatop_i),
    .s_awuser_i          (s_awuser_i),
    .s_awvalid_i         (s_awvalid_i),
    .s_awready_o         (s_awready_o),
    .s_wdata_i           (s_wdata_i),
    .s_wstrb_i           (s_wstrb_i),
    .s_wlast_i           (s_wlast_i),
    .s_wvalid_i          (s_wvalid_i),
    .s_wready_o          (s_wready_o),
    .s_bid_o             (s_bid_o),
    .s_bresp_o           (s_bresp_o),
    .s_bvalid_o          (s_bvalid_o),
    .s_bready_i          (s_bready_i),
    .s_arid_i            (s_arid_i),
    .s_araddr_i          (s_araddr_i),
    .s_arlen_i           (s_arlen_i),
    .s_arsize_i          (s_arsize_i),
    .s_arburst_i         (s_arburst_i),
    .s_arlock_i          (s_arlock_i),
    .s_arcache_i         (s_arcache_i),
    .s_arprot_i          (s_arprot_i),
    .s_aruser_i          (s_aruser_i),
    .s_arvalid_i         (s_arvalid_i),
    .s_arready_o         (s_arready_o),
    .s_rid_o             (s_rid_o),
    .s_rdata_o           (s_rdata_o),
    .s_rresp_o           (s_rresp_o),
    .s_rlast_o           (s_rlast_o),
    .s_rvalid_o          (s_rvalid_o),
    .s_rready_i          (s_rready_i),
    .req_valid_o         (req_valid),
    .req_o               (req),
    .req_ready_i         (req_ready),
    .bresp_valid_i       (bresp_valid),
    .bresp_i             (bresp),
    .wdb_rd_valid_i      (wdb_rd_valid),
    .wdb_rd_i            (wdb_rd),
    .wdb_rd_data_o       (wdb_rd_data),
    .rdb_wr_valid_i      (rdb_wr_valid),
    .rdb_wr_i            (rdb_wr)
  );

  hs_tag_pipe u_tag_pipe (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .cfg_i               (cfg),
    .init_done_o         (tag_init_done),
    .cfg_drain_req_i     (cfg_drain_req),
    .cfg_drain_idle_o    (cfg_drain_idle),
    .req_valid_i         (req_valid),
    .req_i               (req),
    .req_ready_o         (req_ready),
    .replay_valid_i      (replay_valid),
    .replay_i            (replay),
    .replay_ready_o      (replay_ready),
    .replay_wait_o       (replay_wait),
    .replay_wbb_i        (replay_wbb),
    .replay_owt_i        (replay_owt),
    .maint_valid_i       (maint_valid),
    .maint_i             (maint_req),
    .maint_hold_i        (maint_hold),
    .maint_issue_o       (maint_issue),
    .mshr_valid_i        (mshr_valid),
    .mshr_line_i         (mshr_line),
    .mshr_holds_way_i    (mshr_holds_way),
    .mshr_way_i          (mshr_way),
    .mshr_full_i         (mshr_full),
    .mshr_rsv_valid_i    (mshr_rsv_valid),
    .mshr_rsv_idx_i      (mshr_rsv_idx),
    .mshr_take_o         (mshr_take),
    .mshr_alloc_valid_o  (mshr_alloc_valid),
    .mshr_alloc_o        (mshr_alloc),
    .mshr_unrsv_valid_o  (mshr_unrsv_valid),
    .mshr_unrsv_o        (mshr_unrsv),
    .mshr_append_valid_o (mshr_append_valid),
    .mshr_append_o       (mshr_append),
    .wbb_valid_i         (wbb_valid),
    .wbb_line_i          (wbb_line),
    .wbb_around_i        (wbb_around),
    .wbb_newest_i        (wbb_newest),
    .owt_valid_i         (owt_valid),
    .owt_line_i          (owt_line),
    .owt_alloc_valid_i   (owt_alloc_valid),
    .owt_alloc_wbb_i     (owt_alloc_wbb),
    .owt_alloc_idx_i     (owt_alloc_idx),
    .owt_retire_i        (owt_retire),
    .wbb_rsv_valid_i     (wbb_rsv_valid),
    .wbb_rsv_idx_i       (wbb_rsv_idx),
    .wbb_take_o          (wbb_take),
    .wbb_alloc_valid_o   (wbb_alloc_valid),
    .wbb_alloc_o         (wbb_alloc),
    .wbb_unrsv_valid_o   (wbb_unrsv_valid),
    .wbb_unrsv_o         (wbb_unrsv),
    .wbb_pin_valid_o     (wbb_pin_valid),
    .wbb_pin_o           (wbb_pin),
    .wbb_unpin_valid_o   (wbb_unpin_valid),
    .wbb_unpin_o         (wbb_unpin),
    .dop_valid_o         (dop_valid),
    .dop_o               (dop),
    .dq_pop_i            (dq_pop),
    .bresp_valid_o       (bresp_valid[1:0]),
    .bresp_o             (bresp[1:0]),
    .pred_valid_o        (pred_valid),
    .pred_req_o          (pred_req),
    .pred_ready_i        (pred_ready),
    .pred_idle_i         (pred_idle),
    .pred_partial_i      (pred_partial),
    .train_valid_o       (train_valid),
    .train_o             (train),
    .owner_rd_valid_o    (owner_rd_valid),
    .owner_rd_set_o      (owner_rd_set),
    .owner_i             (owner),
    .dominant_i          (dominant),
    .owner_init_done_i   (owner_init_done),
    .err_valid_o         (err_valid[NUM_TAG_BANKS-1:0]),
    .err_o               (err[NUM_TAG_BANKS-1:0]),
    .commit_valid_o      (commit_valid),
    .commit_o            (commit_rec)
  );

  hs_mshr_file u_mshr_file (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .mshr_valid_o        (mshr_valid),
    .mshr_line_o         (mshr_line),
    .mshr_holds_way_o    (mshr_holds_way),
    .mshr_way_o          (mshr_way),
    .mshr_full_o         (mshr_full),
    .rsv_valid_o         (mshr_rsv_valid),
    .rsv_idx_o           (mshr_rsv_idx),
    .take_i              (mshr_take),
    .alloc_valid_i       (mshr_alloc_valid),
    .alloc_i             (mshr_alloc),
    .unrsv_valid_i       (mshr_unrsv_valid),
    .unrsv_i             (mshr_unrsv),
    .append_valid_i      (mshr_append_valid),
    .append_i            (mshr_append),
    .commit_valid_i      (commit_valid),
    .commit_i            (commit_rec),
    .fetch_valid_o       (fetch_valid),
    .fetch_o             (fetch),
    .fetch_ready_i       (fetch_ready),
    .fill_valid_i        (fill_valid),
    .fill_i              (fill),
    .fill_ready_o        (fill_ready),
    .fill_op_valid_o     (fill_op_valid),
    .fill_op_o           (fill_op),
    .fill_op_ready_i     (fill_op_ready),
    .replay_valid_o      (replay_valid),
    .replay_o            (replay),
    .replay_ready_i      (replay_ready),
    .replay_wait_i       (replay_wait),
    .owt_valid_i         (owt_valid),
    .owt_line_i          (owt_line),
    .wbb_valid_i         (wbb_valid),
    .wbb_line_i          (wbb_line),
    .wbb_alloc_valid_i   (wbb_alloc_valid),
    .wbb_alloc_i         (wbb_alloc),
    .owt_alloc_valid_i   (owt_alloc_valid),
    .owt_alloc_wbb_i     (owt_alloc_wbb),
    .owt_alloc_idx_i     (owt_alloc_idx),
    .replay_wbb_o        (replay_wbb),
    .replay_owt_o        (replay_owt),
    .bresp_valid_o       (bresp_valid[3]),
    .bresp_o             (bresp[3]),
    .err_valid_o         (err_valid[NUM_TAG_BANKS+1]),
    .err_o               (err[NUM_TAG_BANKS+1])
  );

  hs_data_array u_data_array (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .dop_valid_i         (dop_valid),
    .dop_i               (dop),
    .dq_pop_o            (dq_pop),
    .fill_op_valid_i     (fill_op_valid),
    .fill_op_i           (fill_op),
    .fill_op_ready_o     (fill_op_ready),
    .wdb_rd_valid_o      (wdb_rd_valid),
    .wdb_rd_o            (wdb_rd),
    .wdb_rd_data_i       (wdb_rd_data),
    .bresp_valid_o       (bresp_valid[2]),
    .bresp_o             (bresp[2]),
    .rdb_wr_valid_o      (rdb_wr_valid),
    .rdb_wr_o            (rdb_wr),
    .wbb_wr_valid_o      (wbb_wr_valid),
    .wbb_wr_o            (wbb_wr),
    .err_valid_o         (err_valid[NUM_TAG_BANKS]),
    .err_o               (err[NUM_TAG_BANKS])
  );

  hs_evict u_evict (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .m_awid_o            (m_awid_o),
    .m_awaddr_o          (m_awaddr_o),
    .m_awlen_o           (m_awlen_o),
    .m_awsize_o          (m_awsize_o),
    .m_awburst_o         (m_awburst_o),
    .m_awvalid_o         (m_awvalid_o),
    .m_awready_i         (m_awready_i),
    .m_wdata_o           (m_wdata_o),
    .m_wstrb_o           (m_wstrb_o),
    .m_wlast_o           (m_wlast_o),
    .m_wvalid_o          (m_wvalid_o),
    .m_wready_i          (m_wready_i),
    .m_bid_i             (m_bid_i),
    .m_bresp_i           (m_bresp_i),
    .m_bvalid_i          (m_bvalid_i),
    .m_bready_o          (m_bready_o),
    .m_arid_o            (m_arid_o),
    .m_araddr_o          (m_araddr_o),
    .m_arlen_o           (m_arlen_o),
    .m_arsize_o          (m_arsize_o),
    .m_arburst_o         (m_arburst_o),
    .m_arvalid_o         (m_arvalid_o),
    .m_arready_i         (m_arready_i),
    .m_rid_i             (m_rid_i),
    .m_rdata_i           (m_rdata_i),
    .m_rresp_i           (m_rresp_i),
    .m_rlast_i           (m_rlast_i),
    .m_rvalid_i          (m_rvalid_i),
    .m_rready_o          (m_rready_o),
    .wbb_valid_o         (wbb_valid),
    .wbb_line_o          (wbb_line),
    .wbb_around_o        (wbb_around),
    .wbb_newest_o        (wbb_newest),
    .owt_valid_o         (owt_valid),
    .owt_line_o          (owt_line),
    .owt_alloc_valid_o   (owt_alloc_valid),
    .owt_alloc_wbb_o     (owt_alloc_wbb),
    .owt_alloc_idx_o     (owt_alloc_idx),
    .rsv_valid_o         (wbb_rsv_valid),
    .rsv_idx_o           (wbb_rsv_idx),
    .take_i              (wbb_take),
    .alloc_valid_i       (wbb_alloc_valid),
    .alloc_i             (wbb_alloc),
    .unrsv_valid_i       (wbb_unrsv_valid),
    .unrsv_i             (wbb_unrsv),
    .pin_valid_i         (wbb_pin_valid),
    .pin_i               (wbb_pin),
    .unpin_valid_i       (wbb_unpin_valid),
    .unpin_i             (wbb_unpin),
    .wbb_wr_valid_i      (wbb_wr_valid),
    .wbb_wr_i            (wbb_wr),
    .fetch_valid_i       (fetch_valid),
    .fetch_i             (fetch),
    .fetch_ready_o       (fetch_ready),
    .fill_valid_o        (fill_valid),
    .fill_o              (fill),
    .fill_ready_i        (fill_ready),
    .err_valid_o         (err_valid[NUM_TAG_BANKS+2]),
    .err_o               (err[NUM_TAG_BANKS+2])
  );

  hs_pred_engine u_pred_engine (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .cfg_i               (cfg),
    .drain_i             (cfg_drain_req),
    .pred_valid_i        (pred_valid),
    .pred_req_i          (pred_req),
    .pred_ready_o        (pred_ready),
    .partial_o           (pred_partial),
    .train_valid_i       (train_valid),
    .train_i             (train),
    .idle_o              (pred_idle),
    .init_done_o         (pred_init_done)
  );

  hs_steal_ctrl u_steal_ctrl (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .cfg_i               (cfg),
    .reseed_i            (reseed),
    .score_clear_i       (score_clear),
    .init_done_o         (owner_init_done),
    .rd_valid_i          (owner_rd_valid),
    .rd_set_i            (owner_rd_set),
    .owner_o             (owner),
    .dominant_o          (dominant),
    .commit_valid_i      (commit_valid),
    .commit_i            (commit_rec)
  );

  hs_regs u_regs (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .psel_i              (psel_i),
    .penable_i           (penable_i),
    .pwrite_i            (pwrite_i),
    .paddr_i             (paddr_i),
    .pwdata_i            (pwdata_i),
    .pstrb_i             (pstrb_i),
    .pprot_i             (pprot_i),
    .pready_o            (pready_o),
    .prdata_o            (prdata_o),
    .pslverr_o           (pslverr_o),
    .cfg_o               (cfg),
    .cfg_drain_req_o     (cfg_drain_req),
    .cfg_drain_idle_i    (cfg_drain_idle),
    .reseed_o            (reseed),
    .score_clear_o       (score_clear),
    .init_done_i         (init_done),
    .commit_valid_i      (commit_valid),
    .commit_i            (commit_rec),
    .err_valid_i         (err_valid),
    .err_i               (err),
    .maint_start_o       (maint_start),
    .maint_cmd_o         (maint_cmd),
    .maint_done_i        (maint_done),
    .maint_error_i       (maint_error),
    .irq_o               (irq_o)
  );

  // B responses as the OWT retires them. The tag pipeline takes them from the
  // port, so that no path runs through the memory port unit into its queues.
  assign m_b_take = m_bvalid_i && m_bready_o;

  always_comb begin
    owt_retire = '0;
    if (m_b_take) begin
      owt_retire[hs_owt_idx_t'(m_bid_i)] = 1'b1;
    end
  end

  hs_maint u_maint (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .start_i             (maint_start),
    .cmd_i               (maint_cmd),
    .done_o              (maint_done),
    .error_o             (maint_error),
    .req_valid_o         (maint_valid),
    .req_o               (maint_req),
    .req_hold_o          (maint_hold),
    .req_issue_i         (maint_issue),
    .mshr_valid_i        (mshr_valid),
    .mshr_line_i         (mshr_line),
    .mshr_holds_way_i    (mshr_holds_way),
    .mshr_way_i          (mshr_way),
    .wbb_valid_i         (wbb_valid),
    .wbb_line_i          (wbb_line),
    .wbb_around_i        (wbb_around),
    .owt_valid_i         (owt_valid),
    .owt_line_i          (owt_line),
    .owt_alloc_valid_i   (owt_alloc_valid),
    .owt_alloc_wbb_i     (owt_alloc_wbb),
    .owt_alloc_idx_i     (owt_alloc_idx),
    .wbb_alloc_valid_i   (wbb_alloc_valid),
    .wbb_alloc_i         (wbb_alloc),
    .wbb_poison_valid_i  (wbb_wr_valid && (wbb_wr.poison != '0)),
    .wbb_poison_idx_i    (wbb_wr.idx),
    .b_valid_i           (m_b_take),
    .b_idx_i             (hs_owt_idx_t'(m_bid_i)),
    .b_resp_i            (hs_resp_e'(m_bresp_i)),
    .commit_valid_i      (commit_valid),
    .commit_i            (commit_rec)
  );

endmodule
