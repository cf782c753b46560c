// Miss path unit testbench: MSHR file and eviction unit against a model of their contract

module tb;

  import hs_pkg::*;

  // Run limits and service bounds
  localparam int TIMEOUT_CYCLES = 400000;
  localparam int STALL_CYCLES = 3000;
  localparam int DRAIN_CYCLES = 20000;
  localparam int MAX_ERRORS = 20;
  localparam int OFFER_BOUND = 4;
  localparam int RELEASE_BOUND = 16;
  localparam int LOG_BOUND = 8;

  // A fill source that waits is served within this many cycles while the other
  // source keeps coming and the data array takes every fill beat. Each source
  // queues at most two beats ahead of it and the two sources share one beat a
  // cycle, so the register stages add up to well under this.
  localparam int FILL_SERVICE_BOUND = 32;

  localparam int LINE_DATA_W = BEATS_PER_LINE * DATA_W;
  localparam int LINE_STRB_W = BEATS_PER_LINE * BEAT_BYTES;

  typedef enum int {
    K_READ_MISS,
    K_READ_BYPASS,
    K_WRITE_PARTIAL,
    K_WRITE_FULL,
    K_WRITE_AROUND,
    K_HIT,
    K_REPLAY
  } kind_e;

  typedef enum int {
    ST_FILL,
    ST_REPLAY,
    ST_INVAL,
    ST_LIST,
    ST_REARM
  } mshr_state_e;

  // One operation of the tag pipeline stand-in, from issue to commit
  typedef struct {
    bit                     valid;
    kind_e                  kind;
    hs_req_t                req;
    bit                     take_mshr;
    hs_mshr_idx_t           mshr_idx;
    bit                     take_wbb;
    hs_wbb_idx_t            wbb_idx;
    bit                     mshr_alloc;
    bit                     alloc;
    hs_way_t                way;
    bit                     wbb_alloc;
    hs_line_t               wbb_line;
    bit                     around;
    logic [LINE_STRB_W-1:0] strb;
    int                     readout_delay;
    bit                     pin;
    hs_wbb_idx_t            pin_idx;
    bit                     fwd;
    bit                     failed;
  } op_t;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // MSHR file ports
  logic           [    NUM_MSHRS-1:0] mshr_valid;
  hs_line_t       [    NUM_MSHRS-1:0] mshr_line;
  logic           [    NUM_MSHRS-1:0] mshr_holds_way;
  hs_way_t        [    NUM_MSHRS-1:0] mshr_way;
  logic           [NUM_TAG_BANKS-1:0] mshr_rsv_valid;
  hs_mshr_idx_t   [NUM_TAG_BANKS-1:0] mshr_rsv_idx;
  logic           [NUM_TAG_BANKS-1:0] mshr_take = '0;
  logic           [NUM_TAG_BANKS-1:0] mshr_alloc_valid = '0;
  hs_mshr_alloc_t [NUM_TAG_BANKS-1:0] mshr_alloc = '0;
  logic           [NUM_TAG_BANKS-1:0] mshr_unrsv_valid = '0;
  hs_mshr_idx_t   [NUM_TAG_BANKS-1:0] mshr_unrsv = '0;
  logic           [    NUM_MSHRS-1:0] mshr_full;
  logic           [NUM_TAG_BANKS-1:0] append_valid = '0;
  hs_append_t     [NUM_TAG_BANKS-1:0] append = '0;
  logic           [NUM_TAG_BANKS-1:0] commit_valid = '0;
  hs_commit_t     [NUM_TAG_BANKS-1:0] commit_rec = '0;
  logic                               fetch_valid;
  hs_fetch_t                          fetch;
  logic                               fetch_ready;
  logic                               fill_valid;
  hs_fill_beat_t                      fill;
  logic                               fill_ready;
  logic                               fill_op_valid;
  hs_fill_op_t                        fill_op;
  logic                               fill_op_ready = 1'b0;
  logic                               replay_valid;
  hs_req_t                            replay;
  logic                               replay_ready = 1'b0;
  logic                               replay_wait = 1'b0;
  logic           [      NUM_WBB-1:0] replay_wbb;
  logic           [      NUM_OWT-1:0] replay_owt;
  logic                               bresp_valid;
  hs_bresp_t                          bresp;
  logic                               mshr_err_valid;
  hs_err_evt_t                        mshr_err;

  // Eviction unit ports
  logic           [       M_ID_W-1:0] m_awid;
  hs_addr_t                           m_awaddr;
  logic           [              7:0] m_awlen;
  logic           [              2:0] m_awsize;
  logic           [              1:0] m_awburst;
  logic                               m_awvalid;
  logic                               m_awready = 1'b0;
  hs_data_t                           m_wdata;
  hs_strb_t                           m_wstrb;
  logic                               m_wlast;
  logic                               m_wvalid;
  logic                               m_wready = 1'b0;
  logic           [       M_ID_W-1:0] m_bid = '0;
  logic           [              1:0] m_bresp = '0;
  logic                               m_bvalid = 1'b0;
  logic                               m_bready;
  logic           [       M_ID_W-1:0] m_arid;
  hs_addr_t                           m_araddr;
  logic           [              7:0] m_arlen;
  logic           [              2:0] m_arsize;
  logic           [              1:0] m_arburst;
  logic                               m_arvalid;
  logic                               m_arready = 1'b0;
  logic           [       M_ID_W-1:0] m_rid = '0;
  hs_data_t                           m_rdata = '0;
  logic           [              1:0] m_rresp = '0;
  logic                               m_rlast = 1'b0;
  logic                               m_rvalid = 1'b0;
  logic                               m_rready;
  logic           [      NUM_WBB-1:0] wbb_valid;
  hs_line_t       [      NUM_WBB-1:0] wbb_line;
  logic           [      NUM_WBB-1:0] wbb_around;
  logic           [      NUM_WBB-1:0] wbb_newest;
  logic           [      NUM_OWT-1:0] owt_valid;
  hs_line_t       [      NUM_OWT-1:0] owt_line;
  logic                               owt_alloc_valid;
  hs_wbb_idx_t                        owt_alloc_wbb;
  hs_owt_idx_t                        owt_alloc_idx;
  logic           [NUM_TAG_BANKS-1:0] wbb_rsv_valid;
  hs_wbb_idx_t    [NUM_TAG_BANKS-1:0] wbb_rsv_idx;
  logic           [NUM_TAG_BANKS-1:0] wbb_take = '0;
  logic           [NUM_TAG_BANKS-1:0] wbb_alloc_valid = '0;
  hs_wbb_alloc_t  [NUM_TAG_BANKS-1:0] wbb_alloc = '0;
  logic           [NUM_TAG_BANKS-1:0] wbb_unrsv_valid = '0;
  hs_wbb_idx_t    [NUM_TAG_BANKS-1:0] wbb_unrsv = '0;
  logic           [NUM_TAG_BANKS-1:0] wbb_pin_valid = '0;
  hs_wbb_idx_t    [NUM_TAG_BANKS-1:0] wbb_pin = '0;
  logic           [NUM_TAG_BANKS-1:0] wbb_unpin_valid = '0;
  hs_wbb_idx_t    [NUM_TAG_BANKS-1:0] wbb_unpin = '0;
  logic                               wbb_wr_valid = 1'b0;
  hs_wbb_wr_t                         wbb_wr = '0;
  logic                               evict_err_valid;
  hs_err_evt_t                        evict_err;

  hs_mshr_file u_mshr_file (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .mshr_valid_o    (mshr_valid),
      .mshr_line_o     (mshr_line),
      .mshr_holds_way_o(mshr_holds_way),
      .mshr_way_o      (mshr_way),
      .mshr_full_o     (mshr_full),
      .rsv_valid_o     (mshr_rsv_valid),
      .rsv_idx_o       (mshr_rsv_idx),
      .take_i          (mshr_take),
      .alloc_valid_i   (mshr_alloc_valid),
      .alloc_i         (mshr_alloc),
      .unrsv_valid_i   (mshr_unrsv_valid),
      .unrsv_i         (mshr_unrsv),
      .append_valid_i  (append_valid),
      .append_i        (append),
      .commit_valid_i  (commit_valid),
      .commit_i        (commit_rec),
      .fetch_valid_o   (fetch_valid),
      .fetch_o         (fetch),
      .fetch_ready_i   (fetch_ready),
      .fill_valid_i    (fill_valid),
      .fill_i          (fill),
      .fill_ready_o    (fill_ready),
      .fill_op_valid_o (fill_op_valid),
      .fill_op_o       (fill_op),
      .fill_op_ready_i (fill_op_ready),
      .replay_valid_o  (replay_valid),
      .replay_o        (replay),
      .replay_ready_i  (replay_ready),
      .replay_wait_i   (replay_wait),
      .owt_valid_i     (owt_valid),
      .owt_line_i      (owt_line),
      .wbb_valid_i      (wbb_valid),
      .wbb_line_i       (wbb_line),
      .wbb_alloc_valid_i(wbb_alloc_valid),
      .wbb_alloc_i      (wbb_alloc),
      .owt_alloc_valid_i(owt_alloc_valid),
      .owt_alloc_wbb_i  (owt_alloc_wbb),
      .owt_alloc_idx_i  (owt_alloc_idx),
      .replay_wbb_o     (replay_wbb),
      .replay_owt_o     (replay_owt),
      .bresp_valid_o   (bresp_valid),
      .bresp_o         (bresp),
      .err_valid_o     (mshr_err_valid),
      .err_o           (mshr_err)
  );

  hs_evict u_evict (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .m_awid_o      (m_awid),
      .m_awaddr_o    (m_awaddr),
      .m_awlen_o     (m_awlen),
      .m_awsize_o    (m_awsize),
      .m_awburst_o   (m_awburst),
      .m_awvalid_o   (m_awvalid),
      .m_awready_i   (m_awready),
      .m_wdata_o     (m_wdata),
      .m_wstrb_o     (m_wstrb),
      .m_wlast_o     (m_wlast),
      .m_wvalid_o    (m_wvalid),
      .m_wready_i    (m_wready),
      .m_bid_i       (m_bid),
      .m_bresp_i     (m_bresp),
      .m_bvalid_i    (m_bvalid),
      .m_bready_o    (m_bready),
      .m_arid_o      (m_arid),
      .m_araddr_o    (m_araddr),
      .m_arlen_o     (m_arlen),
      .m_arsize_o    (m_arsize),
      .m_arburst_o   (m_arburst),
      .m_arvalid_o   (m_arvalid),
      .m_arready_i   (m_arready),
      .m_rid_i       (m_rid),
      .m_rdata_i     (m_rdata),
      .m_rresp_i     (m_rresp),
      .m_rlast_i     (m_rlast),
      .m_rvalid_i    (m_rvalid),
      .m_rready_o    (m_rready),
      .wbb_valid_o   (wbb_valid),
      .wbb_line_o    (wbb_line),
      .wbb_around_o  (wbb_around),
      .wbb_newest_o  (wbb_newest),
      .owt_valid_o   (owt_valid),
      .owt_line_o    (owt_line),
      .owt_alloc_valid_o(owt_alloc_valid),
      .owt_alloc_wbb_o  (owt_alloc_wbb),
      .owt_alloc_idx_o  (owt_alloc_idx),
      .rsv_valid_o   (wbb_rsv_valid),
      .rsv_idx_o     (wbb_rsv_idx),
      .take_i        (wbb_take),
      .alloc_valid_i (wbb_alloc_valid),
      .alloc_i       (wbb_alloc),
      .unrsv_valid_i (wbb_unrsv_valid),
      .unrsv_i       (wbb_unrsv),
      .pin_valid_i   (wbb_pin_valid),
      .pin_i         (wbb_pin),
      .unpin_valid_i (wbb_unpin_valid),
      .unpin_i       (wbb_unpin),
      .wbb_wr_valid_i(wbb_wr_valid),
      .wbb_wr_i      (wbb_wr),
      .fetch_valid_i (fetch_valid),
      .fetch_i       (fetch),
      .fetch_ready_o (fetch_ready),
      .fill_valid_o  (fill_valid),
      .fill_o        (fill),
      .fill_ready_i  (fill_ready),
      .err_valid_o   (evict_err_valid),
      .err_o         (evict_err)
  );

  // Knobs, set per phase
  int                            p_issue = 60;
  int                            p_fill_ready = 70;
  int                            p_replay_ready = 60;
  int                            p_arready = 70;
  int                            p_rvalid = 70;
  int                            p_awready = 70;
  int                            p_wready = 70;
  int                            p_bvalid = 70;
  int                            mem_lat_min = 4;
  int                            mem_lat_max = 40;
  int                            p_rerr = 5;
  int                            p_berr = 5;
  int                            p_exokay = 10;
  int                            p_poison = 5;
  int                            p_victim = 50;
  int                            readout_max = 30;
  bit                            aw_stall = 1'b0;
  bit                            issue_en = 1'b0;
  bit                            stream_mode = 1'b0;
  bit                            bounded = 1'b0;
  bit                            probe = 1'b0;
  int                            take_all_mode = 0;
  int                            p_append = 0;
  int                            p_rearm_alloc = 70;
  int                            w_read_miss = 30;
  int                            w_read_bypass = 15;
  int                            w_write_partial = 15;
  int                            w_write_full = 15;
  int                            w_write_around = 15;
  int                            w_hit = 10;
  int                            set_base = 0;
  int                            set_count = 8;
  int                            tag_base = 1;
  int                            tag_count = 4;
  int                            stream_set_base = 256;
  int                            stream_set_count = 64;
  // Replay port phases: the same-set hold of replays can be lifted, so that
  // the port's own rate shows, and memory can hold the B of one line
  bit                            replay_set_hold = 1'b1;
  bit                            port_mode = 1'b0;
  hs_line_t                      hold_b_line = '0;
  int                            hold_b_until = 0;
  int                            p_app_dir = 50;
  int                            p_rearm_fail = 5;
  // Write replays into the filled way that find their line gone and are
  // written around, which allocates a WBB entry for the line of a live MSHR
  int                            p_replay_around = 0;
  int                            force_rerr_kind = -1;
  int                            app_left                    [    NUM_MSHRS];
  int                            app_last                    [    NUM_MSHRS];
  int                            dir_app_mshr                [            $];
  hs_op_e                        dir_app_op                  [            $];

  // Bookkeeping
  int                            cycle = 0;
  int                            errors = 0;
  int                            last_progress = 0;

  // MSHR model
  bit                            m_valid                     [    NUM_MSHRS];
  bit                            m_rsv                       [    NUM_MSHRS];
  bit                            m_alloc                     [    NUM_MSHRS];
  bit                            m_fwd                       [    NUM_MSHRS];
  hs_wbb_idx_t                   m_fwd_idx                   [    NUM_MSHRS];
  int                            m_fwd_uid                   [    NUM_MSHRS];
  hs_line_t                      m_line                      [    NUM_MSHRS];
  hs_way_t                       m_way                       [    NUM_MSHRS];
  hs_req_t                       m_primary                   [    NUM_MSHRS];
  mshr_state_e                   m_state                     [    NUM_MSHRS];
  hs_op_e                        m_replay_op                 [    NUM_MSHRS];
  bit                            m_fetched                   [    NUM_MSHRS];
  int                            m_fetch_cycle               [    NUM_MSHRS];
  int                            m_ar_count                  [    NUM_MSHRS];
  int                            m_fill_in                   [    NUM_MSHRS];
  int                            m_fill_out                  [    NUM_MSHRS];
  bit                            m_in_err                    [    NUM_MSHRS];
  bit                            m_out_err                   [    NUM_MSHRS];
  hs_resp_e                      m_exp_resp                  [    NUM_MSHRS] [BEATS_PER_LINE];
  hs_data_t                      m_exp_data                  [    NUM_MSHRS] [BEATS_PER_LINE];
  int                            m_r_present                 [    NUM_MSHRS] [BEATS_PER_LINE];
  bit                            m_bounded                   [    NUM_MSHRS];
  bit                            m_late                      [    NUM_MSHRS];
  bit                            m_probe                     [    NUM_MSHRS];
  int                            m_alloc_cycle               [    NUM_MSHRS];
  // Merged targets, in list order, until their replay issues
  hs_target_t                    m_list                      [    NUM_MSHRS] [             $];
  int                            m_appended_now              [    NUM_MSHRS];
  int                            m_fill_seen                 [    NUM_MSHRS];
  int                            m_fill_targets              [    NUM_MSHRS];
  int                            m_serve                     [    NUM_MSHRS];
  int                            m_err_left                  [    NUM_MSHRS];
  // Append cycle of each listed target, the MSHR's last replay and last step,
  // and whether its last offer was reported waiting
  int                            m_list_cycle                [    NUM_MSHRS] [             $];
  int                            m_last_fire                 [    NUM_MSHRS];
  int                            m_step_cycle                [    NUM_MSHRS];
  bit                            m_waiting                   [    NUM_MSHRS];
  int                            m_append_cycle              [    NUM_MSHRS];

  // Fill beats between the two units, in arrival order
  int                            fq_mshr                     [            $];
  int                            fq_beat                     [            $];
  bit                            fq_copy                     [            $];
  hs_rdb_row_t                   fq_row                      [            $];

  // WBB model. Entries are released when the unit releases them, and the
  // model checks that the release was allowed and timely.
  bit                            w_valid                     [      NUM_WBB];
  bit                            w_rsv                       [      NUM_WBB];
  int                            w_uid                       [      NUM_WBB];
  bit                            w_newest                    [      NUM_WBB];
  int                            w_free_since                [      NUM_WBB];

  // Writes by allocation number: dirty victims and write-arounds
  hs_line_t                      u_line                      [int];
  bit                            u_around                    [int];
  logic        [LINE_DATA_W-1:0] u_data                      [int];
  logic        [LINE_STRB_W-1:0] u_strb                      [int];
  bit                            u_poison                    [int];
  hs_words_t                     u_poison_words              [int];
  int                            u_written                   [int];
  int                            u_done_cycle                [int];
  int                            u_state                     [int];
  bit                            u_wdone                     [int];
  int                            u_wdone_cycle               [int];
  bit                            u_pinned_ever               [int];
  int                            u_pins                      [int];
  int                            u_fwd_open                  [int];
  int                            u_fwd_fill                  [int];
  int                            u_fwd_last                  [int];
  bit                            u_presumed                  [int];
  bit                            u_dep_unsent                [int];
  int                            pend_writes                 [            $];
  int                            uid_next = 0;
  int                            presumed_count = 0;

  // Outstanding-write model, by AWID
  bit                            o_busy                      [      NUM_OWT];
  int                            o_uid                       [      NUM_OWT];
  int                            o_seq                       [      NUM_OWT];
  int                            aw_seq = 0;

  // Memory: line image, reads by ARID, writes by AWID
  logic        [LINE_DATA_W-1:0] mem_img                     [    hs_line_t];
  bit                            rd_active                   [    NUM_MSHRS];
  hs_line_t                      rd_line                     [    NUM_MSHRS];
  int                            rd_ready                    [    NUM_MSHRS];
  int                            rd_next                     [    NUM_MSHRS];
  int                            rd_seq                      [    NUM_MSHRS];
  logic        [            1:0] rd_resp                     [    NUM_MSHRS] [BEATS_PER_LINE];
  hs_data_t                      rd_data                     [    NUM_MSHRS] [BEATS_PER_LINE];
  int                            ar_seq = 0;
  bit                            r_pres = 1'b0;
  int                            r_pres_id = 0;
  int                            r_pres_beat = 0;
  int                            aw_q_uid                    [            $];
  int                            aw_q_id                     [            $];
  hs_data_t                      wq_data                     [            $];
  hs_strb_t                      wq_strb                     [            $];
  bit                            wq_last                     [            $];
  bit                            wr_pend                     [      NUM_OWT];
  int                            wr_ready                    [      NUM_OWT];
  logic        [            1:0] wr_bresp                    [      NUM_OWT];
  bit                            b_pres = 1'b0;
  int                            b_pres_id = 0;

  // Data array stand-in: readout and write-around beats waiting to go
  int                            ro_uid                      [            $];
  int                            ro_idx                      [            $];
  int                            ro_beat                     [            $];
  int                            ro_time                     [            $];

  // Expected responses and error events
  hs_wslot_t                     exp_bresp                   [            $];
  hs_line_t                      fill_log_line               [            $];
  bit                            fill_log_must               [            $];
  int                            fill_log_cycle              [            $];
  hs_line_t                      wb_log_line                 [            $];
  int                            wb_log_cycle                [            $];

  // Tag pipeline stand-in: four stages after issue per bank, and the operation
  // committing this cycle
  op_t                           pipe                        [NUM_TAG_BANKS] [             4];
  op_t                           issue_now                   [NUM_TAG_BANKS];
  op_t                           commit_now                  [NUM_TAG_BANKS];
  op_t                           directed                    [            $];
  hs_line_t                      fwd_lines                   [            $];
  int                            offer_miss_mshr             [NUM_TAG_BANKS];
  int                            offer_miss_wbb              [NUM_TAG_BANKS];

  // Reservation sweep
  bit                            swept                       [int];
  int                            swept_q                     [            $];

  // Coverage of the cases the checks need to have seen
  int                            cov_fetch_mem = 0;
  int                            cov_fwd = 0;
  int                            cov_fwd_wait = 0;
  int                            cov_fwd_poison = 0;
  int                            cov_fill_err_first = 0;
  int                            cov_fill_err_second = 0;
  int                            cov_fill_err_write = 0;
  int                            cov_fill_err_bypass = 0;
  int                            cov_replay_write = 0;
  int                            cov_inval = 0;
  int                            cov_wb_victim = 0;
  int                            cov_wb_around = 0;
  int                            cov_wb_poison = 0;
  int                            cov_dep_unsent = 0;
  int                            cov_dep_owt = 0;
  int                            cov_around_after_victim = 0;
  int                            cov_b_err = 0;
  int                            cov_r_reorder = 0;
  int                            cov_b_reorder = 0;
  int                            cov_pin_unpin = 0;
  int                            cov_probe = 0;
  int                            cov_append = 0;
  int                            cov_append_full = 0;
  int                            cov_merged = 0;
  int                            cov_served = 0;
  int                            cov_copy = 0;
  int                            cov_error_done = 0;
  int                            cov_rearm = 0;
  int                            cov_rearm_fetch = 0;
  int                            cov_rearm_full = 0;
  int                            cov_rearm_around = 0;
  int                            cov_append_at_step = 0;
  int                            cov_rearm_failed = 0;
  int                            cov_serve_cancel = 0;
  int                            cov_atomic_target = 0;
  int                            cov_declined = 0;
  int                            cov_decline_list = 0;
  int                            cov_reoffered = 0;
  int                            cov_decline_streaming = 0;
  int                            cov_back_to_back = 0;
  int                            cov_alternate = 0;
  int                            cov_append_at_pick = 0;
  int                            cov_append_at_pop = 0;
  int                            cov_around_replay = 0;
  int                            cov_around_at_load = 0;
  int                            cov_around_held = 0;
  int                            cov_replay_hold = 0;
  bit                            around_last = 1'b0;
  hs_line_t                      around_last_line = '0;
  bit                            load_free_last = 1'b0;
  bit                            load_held_last = 1'b0;
  int                            last_fire_cycle = -10;
  int                            busy_since = 0;
  int                            last_fire_mshr = -1;
  int                            prev_fire_mshr = -1;
  int                            cov_replay_atomic = 0;
  int                            max_fwd_wait = 0;
  int                            max_r_wait = 0;

  // Helpers

  function automatic void fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
    if (errors >= MAX_ERRORS) begin
      $display("TEST FAILED: %0d errors, stopping", errors);
      $finish;
    end
  endfunction

  function automatic bit chance(int pct);
    return $urandom_range(99) < pct;
  endfunction

  function automatic hs_data_t rand_data();
    hs_data_t d;
    for (int i = 0; i < DATA_W / 32; i++) begin
      d[i*32+:32] = $urandom;
    end
    return d;
  endfunction

  function automatic logic [LINE_DATA_W-1:0] line_init(hs_line_t line);
    logic [LINE_DATA_W-1:0] d;
    for (int i = 0; i < LINE_DATA_W / 64; i++) begin
      d[i*64+:64] = 64'(line) * 64'h9E37_79B9_7F4A_7C15 + 64'(i);
    end
    return d;
  endfunction

  function automatic logic [LINE_DATA_W-1:0] mem_read(hs_line_t line);
    if (mem_img.exists(line)) begin
      return mem_img[line];
    end
    return line_init(line);
  endfunction

  function automatic hs_line_t make_line(int tag, int set);
    return {TAG_W'(tag), SET_W'(set)};
  endfunction

  function automatic bit is_err(logic [1:0] resp);
    return (resp == RESP_SLVERR) || (resp == RESP_DECERR);
  endfunction

  function automatic op_t empty_op();
    op_t op;
    op.valid         = 1'b0;
    op.kind          = K_HIT;
    op.req           = '0;
    op.take_mshr     = 1'b0;
    op.mshr_idx      = '0;
    op.take_wbb      = 1'b0;
    op.wbb_idx       = '0;
    op.mshr_alloc    = 1'b0;
    op.alloc         = 1'b0;
    op.way           = '0;
    op.wbb_alloc     = 1'b0;
    op.wbb_line      = '0;
    op.around        = 1'b0;
    op.strb          = '0;
    op.readout_delay = -1;
    op.pin           = 1'b0;
    op.pin_idx       = '0;
    op.fwd           = 1'b0;
    op.failed        = 1'b0;
    return op;
  endfunction

  function automatic bit model_busy();
    for (int i = 0; i < NUM_MSHRS; i++) begin
      if (m_valid[i] || m_rsv[i]) return 1'b1;
    end
    for (int e = 0; e < NUM_WBB; e++) begin
      if (w_valid[e] || w_rsv[e]) return 1'b1;
    end
    for (int b = 0; b < NUM_TAG_BANKS; b++) begin
      for (int s = 0; s < 4; s++) begin
        if (pipe[b][s].valid) return 1'b1;
      end
      if (commit_now[b].valid) return 1'b1;
    end
    return (pend_writes.size() != 0) || (ro_uid.size() != 0) || (directed.size() != 0)
        || (fq_mshr.size() != 0) || (exp_bresp.size() != 0);
  endfunction

  function automatic void model_reset();
    for (int i = 0; i < NUM_MSHRS; i++) begin
      m_valid[i]       = 1'b0;
      m_rsv[i]         = 1'b0;
      m_alloc[i]       = 1'b0;
      m_fwd[i]         = 1'b0;
      m_fwd_idx[i]     = '0;
      m_fwd_uid[i]     = -1;
      m_line[i]        = '0;
      m_way[i]         = '0;
      m_primary[i]     = '0;
      m_state[i]       = ST_FILL;
      m_replay_op[i]   = OP_READ;
      m_fetched[i]     = 1'b0;
      m_fetch_cycle[i] = 0;
      m_ar_count[i]    = 0;
      m_fill_in[i]     = 0;
      m_fill_out[i]    = 0;
      m_in_err[i]      = 1'b0;
      m_out_err[i]     = 1'b0;
      m_bounded[i]     = 1'b0;
      m_late[i]        = 1'b0;
      m_probe[i]       = 1'b0;
      rd_active[i]     = 1'b0;
      m_list[i].delete();
      m_list_cycle[i].delete();
      m_last_fire[i]    = -10;
      m_step_cycle[i]   = 0;
      m_waiting[i]      = 1'b0;
      m_append_cycle[i] = -10;
      app_left[i]       = 0;
      app_last[i]       = -10;
      m_appended_now[i] = 0;
      m_fill_seen[i]    = 0;
      m_fill_targets[i] = 0;
      m_serve[i]        = 0;
      m_err_left[i]     = 0;
      for (int b = 0; b < BEATS_PER_LINE; b++) begin
        m_r_present[i][b] = -1;
      end
    end
    for (int e = 0; e < NUM_WBB; e++) begin
      w_valid[e]      = 1'b0;
      w_rsv[e]        = 1'b0;
      w_uid[e]        = -1;
      w_newest[e]     = 1'b0;
      w_free_since[e] = -1;
    end
    for (int o = 0; o < NUM_OWT; o++) begin
      o_busy[o]  = 1'b0;
      wr_pend[o] = 1'b0;
    end
    for (int b = 0; b < NUM_TAG_BANKS; b++) begin
      for (int s = 0; s < 4; s++) begin
        pipe[b][s] = empty_op();
      end
      issue_now[b]       = empty_op();
      commit_now[b]      = empty_op();
      offer_miss_mshr[b] = 0;
      offer_miss_wbb[b]  = 0;
    end
    fq_mshr.delete();
    fq_beat.delete();
    fq_copy.delete();
    fq_row.delete();
    pend_writes.delete();
    aw_q_uid.delete();
    aw_q_id.delete();
    wq_data.delete();
    wq_strb.delete();
    wq_last.delete();
    ro_uid.delete();
    ro_idx.delete();
    ro_beat.delete();
    ro_time.delete();
    exp_bresp.delete();
    fill_log_line.delete();
    fill_log_must.delete();
    fill_log_cycle.delete();
    wb_log_line.delete();
    wb_log_cycle.delete();
    directed.delete();
    presumed_count = 0;
    r_pres         = 1'b0;
    b_pres         = 1'b0;
  endfunction

  // Queries for the tag pipeline stand-in's hold rules

  function automatic bit mshr_any();
    for (int i = 0; i < NUM_MSHRS; i++) begin
      if (m_valid[i]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit mshr_has_line(hs_line_t line);
    for (int i = 0; i < NUM_MSHRS; i++) begin
      if (m_valid[i] && (m_line[i] == line)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit around_pending(hs_line_t line);
    foreach (pend_writes[k]) begin
      if (u_around[pend_writes[k]] && (u_line[pend_writes[k]] == line)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit owt_has_line(hs_line_t line);
    for (int o = 0; o < NUM_OWT; o++) begin
      if (owt_valid[o] && (owt_line[o] == line)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A write of the line that memory has not answered, from the model alone:
  // a write-around from its commit on, or any write from its AW on
  function automatic bit write_pending(hs_line_t line);
    if (around_pending(line)) return 1'b1;
    for (int o = 0; o < NUM_OWT; o++) begin
      if (o_busy[o] && (u_line[o_uid[o]] == line)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Hold rule 4 as the tag pipeline applies it to a replay: the kept WBB and
  // OWT entries of the replay register, masked with this cycle's valid bits
  function automatic bit replay_held();
    return ((replay_wbb & wbb_valid & wbb_around) != '0) || ((replay_owt & owt_valid) != '0);
  endfunction

  function automatic bit set_busy(int b, hs_set_t set);
    for (int s = 0; s < 4; s++) begin
      if (pipe[b][s].valid && (pipe[b][s].req.line[SET_W-1:0] == set)) return 1'b1;
    end
    return commit_now[b].valid && (commit_now[b].req.line[SET_W-1:0] == set);
  endfunction

  // Newest full entry of a line, -1 if none. An entry that the WBB releases
  // in this cycle takes no pin, and the WBB decides that from its registers.
  function automatic int newest_entry(hs_line_t line);
    for (int e = 0; e < NUM_WBB; e++) begin
      if (w_valid[e] && wbb_valid[e] && w_newest[e] && !u_around[w_uid[e]]
          && !u_evict.u_wbb.release_now[e]
          && (u_line[w_uid[e]] == line)) begin
        return e;
      end
    end
    return -1;
  endfunction

  function automatic bit line_free(int b, hs_line_t line);
    return !set_busy(b, line[SET_W-1:0]) && !mshr_has_line(line) && !around_pending(line) &&
        !owt_has_line(line);
  endfunction

  function automatic bit victim_ok(hs_line_t line, hs_line_t victim);
    return (victim != line) && !mshr_has_line(victim) && !around_pending(victim);
  endfunction

  function automatic hs_req_t make_req(hs_op_e op, hs_line_t line);
    hs_req_t req;
    req            = '0;
    req.op         = op;
    req.line       = line;
    req.offset     = hs_offset_t'($urandom);
    req.beats      = hs_beat_mask_t'($urandom_range(3, 1));
    req.rdb_row[0] = hs_rdb_row_t'($urandom);
    req.rdb_row[1] = hs_rdb_row_t'($urandom);
    req.wslot      = hs_wslot_t'($urandom);
    req.full_line  = 1'b0;
    req.pc         = hs_pc_t'($urandom);
    req.part       = hs_part_t'($urandom);
    return req;
  endfunction

  function automatic logic [LINE_STRB_W-1:0] around_strobes();
    logic [LINE_STRB_W-1:0] s;
    case ($urandom_range(
        3
    ))
      0: s = '1;
      1: s = {{BEAT_BYTES{1'b0}}, {BEAT_BYTES{1'b1}}};
      default: begin
        for (int i = 0; i < LINE_STRB_W / 32; i++) begin
          s[i*32+:32] = $urandom & $urandom;
        end
      end
    endcase
    if (s == '0) s[0] = 1'b1;
    return s;
  endfunction

  // Fill in reservations, pins and the forward for a planned operation. Returns
  // 0 when the bank cannot issue it this cycle.
  function automatic bit complete_op(int b, ref op_t op);
    int e;
    bit needs_mshr;
    needs_mshr = (op.kind == K_READ_MISS) || (op.kind == K_READ_BYPASS)
        || (op.kind == K_WRITE_PARTIAL) || ((op.kind == K_HIT) && (op.req.op == OP_READ));
    if (!line_free(b, op.req.line)) return 1'b0;
    if (needs_mshr && !mshr_rsv_valid[b]) return 1'b0;
    if (!wbb_rsv_valid[b]) return 1'b0;
    if (op.wbb_alloc && !op.around && !victim_ok(op.req.line, op.wbb_line)) return 1'b0;
    op.valid = 1'b1;
    op.take_mshr = needs_mshr;
    op.mshr_idx = mshr_rsv_idx[b];
    op.take_wbb = 1'b1;
    op.wbb_idx = wbb_rsv_idx[b];
    op.mshr_alloc = (op.kind == K_READ_MISS) || (op.kind == K_READ_BYPASS)
        || (op.kind == K_WRITE_PARTIAL);
    op.alloc = (op.kind == K_READ_MISS) || (op.kind == K_WRITE_PARTIAL);
    op.way = hs_way_t'($urandom);
    e = newest_entry(op.req.line);
    if (e >= 0) begin
      op.pin     = 1'b1;
      op.pin_idx = hs_wbb_idx_t'(e);
      op.fwd     = op.mshr_alloc;
    end
    return 1'b1;
  endfunction

  function automatic int pick_set(int b, int base, int count);
    return base + 2 * $urandom_range(count / 2 - 1) + b;
  endfunction

  function automatic bit plan_random(int b, output op_t op);
    int       total;
    int       r;
    int       set;
    hs_line_t line;
    hs_line_t victim;
    op    = empty_op();
    total = w_read_miss + w_read_bypass + w_write_partial + w_write_full + w_write_around + w_hit;
    r     = $urandom_range(total - 1);
    if (r < w_read_miss) op.kind = K_READ_MISS;
    else if (r < w_read_miss + w_read_bypass) op.kind = K_READ_BYPASS;
    else if (r < w_read_miss + w_read_bypass + w_write_partial) op.kind = K_WRITE_PARTIAL;
    else if (r < total - w_write_around - w_hit) op.kind = K_WRITE_FULL;
    else if (r < total - w_hit) op.kind = K_WRITE_AROUND;
    else op.kind = K_HIT;

    set    = pick_set(b, set_base, set_count);
    line   = make_line(tag_base + $urandom_range(tag_count - 1), set);
    victim = make_line(tag_base + $urandom_range(tag_count - 1), set);
    case (op.kind)
      K_READ_MISS, K_READ_BYPASS: op.req = make_req(OP_READ, line);
      K_HIT: op.req = make_req(chance(50) ? OP_READ : OP_WRITE, line);
      default: op.req = make_req(OP_WRITE, line);
    endcase
    if ((op.kind == K_READ_MISS) || (op.kind == K_WRITE_PARTIAL)) begin
      if (chance(p_victim) && victim_ok(line, victim)) begin
        op.wbb_alloc = 1'b1;
        op.wbb_line  = victim;
      end
    end
    if (op.kind == K_WRITE_FULL) begin
      op.req.full_line = 1'b1;
      op.wbb_alloc     = 1'b1;
      op.wbb_line      = victim;
    end
    if (op.kind == K_WRITE_AROUND) begin
      op.wbb_alloc = 1'b1;
      op.wbb_line  = line;
      op.around    = 1'b1;
      op.strb      = around_strobes();
    end
    return complete_op(b, op);
  endfunction

  // Stream phase: forwards from the held entries and memory reads of fresh lines
  function automatic bit plan_stream(int b, output op_t op);
    hs_line_t line;
    op = empty_op();
    if (chance(50) && (fwd_lines.size() != 0)) begin
      line = fwd_lines[$urandom_range(fwd_lines.size()-1)];
      if ((line[0] == b[0]) && (newest_entry(line) >= 0)) begin
        op.kind = K_READ_BYPASS;
        op.req  = make_req(OP_READ, line);
        if (complete_op(b, op)) return 1'b1;
      end
      op = empty_op();
    end
    line = make_line(1000 + $urandom_range(4000), pick_set(b, stream_set_base, stream_set_count));
    op.kind = chance(50) ? K_READ_MISS : K_READ_BYPASS;
    op.req = make_req(OP_READ, line);
    return complete_op(b, op);
  endfunction

  function automatic bit plan_directed(int b, output op_t op);
    op = empty_op();
    if ((directed.size() == 0) || (directed[0].req.line[0] != b[0])) return 1'b0;
    op = directed[0];
    if (!complete_op(b, op)) return 1'b0;
    void'(directed.pop_front());
    return 1'b1;
  endfunction

  // Tag pipeline stand-in, driven in the second half of each cycle from the
  // outputs of that cycle

  task automatic drive_tag_pipe();
    bit  used[NUM_TAG_BANKS];
    op_t op;
    int  b;

    for (int k = 0; k < NUM_TAG_BANKS; k++) begin
      commit_now[k] = pipe[k][3];
      pipe[k][3]    = pipe[k][2];
      pipe[k][2]    = pipe[k][1];
      pipe[k][1]    = pipe[k][0];
      pipe[k][0]    = empty_op();
      used[k]       = 1'b0;
    end

    // Replays go ahead of new requests in their bank. Every replay waits for
    // the write-arounds and outstanding writes of its line, which it finds
    // through the port's kept entries like the tag pipeline, and is reported
    // waiting instead of being held. The model checks both answers.
    replay_ready = 1'b0;
    replay_wait = replay_valid && (take_all_mode == 0) && replay_held();
    if (replay_wait && !around_pending(replay.line) && !owt_has_line(replay.line)) begin
      fail($sformatf("replay of line %h held with no write of its line in the WBB or OWT",
                     replay.line));
    end
    if (replay_wait) cov_replay_hold++;
    append_valid = '0;
    if (replay_valid && !replay_wait && (take_all_mode == 0) && chance(p_replay_ready)) begin
      b = int'(replay.line[0]);
      if (!(replay_set_hold && set_busy(b, replay.line[SET_W-1:0])) && wbb_rsv_valid[b]) begin
        op          = empty_op();
        op.valid    = 1'b1;
        op.kind     = K_REPLAY;
        op.req      = replay;
        op.take_wbb = 1'b1;
        op.wbb_idx  = wbb_rsv_idx[b];
        if (replay.rearm) plan_rearm(op);
        if ((replay.op == OP_WRITE) && !replay.rearm && !replay.from_fill
            && (p_replay_around != 0) && chance(p_replay_around)) begin
          op.wbb_alloc = 1'b1;
          op.wbb_line  = replay.line;
          op.around    = 1'b1;
          op.strb      = around_strobes();
        end
        if (write_pending(replay.line)) begin
          fail($sformatf("replay of line %h issued while a write of its line is outstanding",
                         replay.line));
        end
        pipe[b][0]   = op;
        used[b]      = 1'b1;
        replay_ready = 1'b1;
      end
    end

    // The port phase also lets an append share its bank's cycle with a
    // replay, which the tag pipeline never does, so that an append and a pop
    // of one list meet in the file
    for (int k = 0; k < NUM_TAG_BANKS; k++) begin
      if ((!used[k] || port_mode) && (take_all_mode == 0) && plan_append_directed(k))
        used[k] = 1'b1;
    end

    for (int k = 0; k < NUM_TAG_BANKS; k++) begin
      if (!used[k] && (take_all_mode == 0)) begin
        if (issue_en && (p_append != 0) && chance(p_append) && plan_append(k)) begin
          used[k] = 1'b1;
        end else if (plan_directed(k, op)) begin
          pipe[k][0] = op;
        end else if (issue_en && chance(p_issue)) begin
          if (stream_mode) begin
            if (plan_stream(k, op)) pipe[k][0] = op;
          end else if (plan_random(k, op)) begin
            pipe[k][0] = op;
          end
        end
      end
      issue_now[k] = pipe[k][0];
    end

    // Issue: reservations and pins
    for (int k = 0; k < NUM_TAG_BANKS; k++) begin
      mshr_take[k]     = issue_now[k].valid && issue_now[k].take_mshr;
      wbb_take[k]      = issue_now[k].valid && issue_now[k].take_wbb;
      wbb_pin_valid[k] = issue_now[k].valid && issue_now[k].pin;
      wbb_pin[k]       = issue_now[k].pin_idx;
    end

    // Commit: allocations, returns, unpins and the commit record
    for (int k = 0; k < NUM_TAG_BANKS; k++) begin
      op                      = commit_now[k];
      // A re-arm reports every outcome to its MSHR
      mshr_alloc_valid[k]     = op.valid && (op.mshr_alloc || op.req.rearm);
      mshr_alloc[k]           = '0;
      mshr_alloc[k].idx       = op.mshr_idx;
      mshr_alloc[k].line      = op.req.line;
      mshr_alloc[k].way       = op.way;
      mshr_alloc[k].alloc     = op.alloc;
      mshr_alloc[k].fwd       = op.fwd;
      mshr_alloc[k].fwd_idx   = op.fwd ? op.pin_idx : hs_wbb_idx_t'($urandom);
      mshr_alloc[k].primary   = op.req;
      mshr_alloc[k].rearm     = op.req.rearm;
      mshr_unrsv_valid[k]     = op.valid && op.take_mshr && !op.mshr_alloc;
      mshr_unrsv[k]           = op.mshr_idx;
      wbb_alloc_valid[k]      = op.valid && op.wbb_alloc;
      wbb_alloc[k].idx        = op.wbb_idx;
      wbb_alloc[k].line       = op.wbb_line;
      wbb_alloc[k].around     = op.around;
      wbb_unrsv_valid[k]      = op.valid && op.take_wbb && !op.wbb_alloc;
      wbb_unrsv[k]            = op.wbb_idx;
      wbb_unpin_valid[k]      = op.valid && op.pin && !op.fwd;
      wbb_unpin[k]            = op.pin_idx;
      commit_valid[k]         = op.valid;
      commit_rec[k]           = random_commit();
      commit_rec[k].op        = op.req.op;
      commit_rec[k].replay    = (op.kind == K_REPLAY);
      commit_rec[k].line      = op.req.line;
      commit_rec[k].set       = op.req.line[SET_W-1:0];
      commit_rec[k].pc        = op.req.pc;
      commit_rec[k].part      = op.req.part;
      commit_rec[k].resp      = op.failed ? RESP_SLVERR : RESP_OKAY;
      commit_rec[k].merged    = op.req.merged;
      commit_rec[k].from_fill = op.req.from_fill;
      if (op.kind == K_REPLAY) begin
        commit_rec[k].mshr = op.req.mshr;
      end
    end

    // Reservation sweep: take every offer, then give them all back
    if (take_all_mode == 1) begin
      for (int k = 0; k < NUM_TAG_BANKS; k++) mshr_take[k] = mshr_rsv_valid[k];
    end else if (take_all_mode == 2) begin
      for (int k = 0; k < NUM_TAG_BANKS; k++) wbb_take[k] = wbb_rsv_valid[k];
    end else if (take_all_mode == 3) begin
      for (int k = 0; k < NUM_TAG_BANKS; k++) begin
        mshr_unrsv_valid[k] = swept_q.size() != 0;
        if (swept_q.size() != 0) mshr_unrsv[k] = hs_mshr_idx_t'(swept_q.pop_front());
      end
    end else if (take_all_mode == 4) begin
      for (int k = 0; k < NUM_TAG_BANKS; k++) begin
        wbb_unrsv_valid[k] = swept_q.size() != 0;
        if (swept_q.size() != 0) wbb_unrsv[k] = hs_wbb_idx_t'(swept_q.pop_front());
      end
    end
  endtask

  // Data array stand-in: random fill backpressure and WBB beats, one a cycle
  task automatic drive_data_array();
    int uid;
    int e;
    int beat;
    fill_op_ready = chance(p_fill_ready);
    wbb_wr_valid  = 1'b0;
    foreach (ro_time[k]) begin
      if (ro_time[k] <= cycle) begin
        uid  = ro_uid[k];
        e    = ro_idx[k];
        beat = ro_beat[k];
        wbb_wr_valid = 1'b1;
        wbb_wr.idx   = hs_wbb_idx_t'(e);
        wbb_wr.beat  = BEAT_W'(beat);
        wbb_wr.strb  = u_strb[uid][beat*BEAT_BYTES+:BEAT_BYTES];
        wbb_wr.data  = u_data[uid][beat*DATA_W+:DATA_W];
        wbb_wr.poison = poison_beat(uid, beat) ? u_poison_words[uid] : '0;
        ro_uid.delete(k);
        ro_idx.delete(k);
        ro_beat.delete(k);
        ro_time.delete(k);
        break;
      end
    end
  endtask

  // AXI4 memory: random ready and valid on every channel, reads and write
  // responses returned in any order across IDs
  task automatic drive_memory();
    int cand[$];
    int id;
    m_arready = chance(p_arready);
    m_awready = !aw_stall && chance(p_awready);
    m_wready  = chance(p_wready);

    if (!r_pres && chance(p_rvalid)) begin
      cand.delete();
      for (int i = 0; i < NUM_MSHRS; i++) begin
        if (rd_active[i] && (rd_ready[i] <= cycle) && (rd_next[i] < BEATS_PER_LINE))
          cand.push_back(i);
      end
      if (cand.size() != 0) begin
        id          = cand[$urandom_range(cand.size()-1)];
        r_pres      = 1'b1;
        r_pres_id   = id;
        r_pres_beat = rd_next[id];
        if (m_r_present[id][r_pres_beat] < 0) m_r_present[id][r_pres_beat] = cycle;
      end
    end
    m_rvalid = r_pres;
    m_rid    = M_ID_W'(r_pres_id);
    m_rdata  = rd_data[r_pres_id][r_pres_beat];
    m_rresp  = rd_resp[r_pres_id][r_pres_beat];
    m_rlast  = (r_pres_beat == BEATS_PER_LINE - 1);

    if (!b_pres && chance(p_bvalid)) begin
      cand.delete();
      for (int o = 0; o < NUM_OWT; o++) begin
        if (wr_pend[o] && (wr_ready[o] <= cycle)
            && !((hold_b_until > cycle) && (u_line[o_uid[o]] == hold_b_line)))
          cand.push_back(o);
      end
      if (cand.size() != 0) begin
        b_pres    = 1'b1;
        b_pres_id = cand[$urandom_range(cand.size() - 1)];
      end
    end
    m_bvalid = b_pres;
    m_bid    = M_ID_W'(b_pres_id);
    m_bresp  = wr_bresp[b_pres_id];
  endtask

  task automatic drive_idle();
    mshr_take        = '0;
    mshr_alloc_valid = '0;
    mshr_unrsv_valid = '0;
    commit_valid     = '0;
    wbb_take         = '0;
    wbb_alloc_valid  = '0;
    wbb_unrsv_valid  = '0;
    wbb_pin_valid    = '0;
    wbb_unpin_valid  = '0;
    wbb_wr_valid     = 1'b0;
    replay_ready     = 1'b0;
    replay_wait      = 1'b0;
    fill_op_ready    = 1'b0;
    m_arready        = 1'b0;
    m_awready        = 1'b0;
    m_wready         = 1'b0;
    m_rvalid         = 1'b0;
    m_bvalid         = 1'b0;
  endtask

  always @(negedge clk) begin
    if (!rst_n) begin
      drive_idle();
    end else begin
      drive_memory();
      drive_data_array();
      drive_tag_pipe();
    end
  end

  // Monitor: compares the state outputs with the model, then applies the
  // handshakes of this edge to it

  function automatic void free_mshr(int x);
    if (!m_fetched[x]) fail($sformatf("MSHR %0d freed without a fetch", x));
    if (m_ar_count[x] != (m_fwd[x] ? 0 : 1)) begin
      fail($sformatf(
           "MSHR %0d freed after %0d reads on AR (forward %0d)", x, m_ar_count[x], m_fwd[x]));
    end
    if ((m_fill_in[x] != BEATS_PER_LINE) || (m_fill_out[x] != BEATS_PER_LINE)) begin
      fail($sformatf("MSHR %0d freed after %0d/%0d fill beats", x, m_fill_in[x], m_fill_out[x]));
    end
    if (m_list[x].size() != 0)
      fail($sformatf("MSHR %0d freed with %0d targets left", x, m_list[x].size()));
    m_valid[x]  = 1'b0;
    app_left[x] = 0;
  endfunction

  function automatic hs_target_t target_of(hs_req_t req);
    hs_target_t t;
    t.op        = req.op;
    t.offset    = req.offset;
    t.beats     = req.beats;
    t.rdb_row   = req.rdb_row;
    t.wslot     = req.wslot;
    t.full_line = req.full_line;
    t.pc        = req.pc;
    t.part      = req.part;
    t.atomic    = req.atomic;
    return t;
  endfunction

  // After a fill, a replay or an invalidate or re-arm commit: served reads and
  // error completions leave first, a failed allocating fill then invalidates,
  // and an MSHR whose list is empty (appends of this cycle included) frees
  function automatic void mshr_step(int x);
    mshr_state_e earlier;
    if ((m_appended_now[x] != 0) && (m_list[x].size() == m_appended_now[x])) cov_append_at_step++;
    earlier = m_state[x];
    if ((m_serve[x] != 0) || (m_err_left[x] != 0)) begin
      m_state[x] = ST_LIST;
    end else if (m_alloc[x] && m_out_err[x]) begin
      m_state[x]     = ST_REPLAY;
      m_replay_op[x] = OP_FILL_INVAL;
    end else if (m_list[x].size() == 0) begin
      free_mshr(x);
    end else begin
      m_state[x] = ST_LIST;
    end
    if ((earlier != ST_LIST) && (m_state[x] == ST_LIST)) m_step_cycle[x] = cycle;
  endfunction

  // A poisoned readout damages some words of one beat, picked by the entry's
  // number, and a forward answers SLVERR on that beat alone
  function automatic bit poison_beat(int uid, int beat);
    return u_poison[uid] && (beat == (uid % BEATS_PER_LINE));
  endfunction

  // The copies of both fill beats for the served reads, queued ahead of the
  // second beat once it is known to be good
  function automatic void fill_arrive(int x);
    int       beat;
    int       held;
    hs_resp_e raw;
    beat = m_fill_in[x];
    held = m_list[x].size() - m_appended_now[x];
    if (m_fwd[x]) raw = poison_beat(m_fwd_uid[x], beat) ? RESP_SLVERR : RESP_OKAY;
    else raw = m_exp_resp[x][beat];
    if (beat == 0) begin
      m_fill_targets[x] = held;
      m_serve[x]        = 0;
      if (!m_alloc[x] && (m_primary[x].op == OP_READ) && !is_err(raw)) begin
        while ((m_serve[x] < held) && (m_list[x][m_serve[x]].op == OP_READ)) m_serve[x]++;
      end
    end
    if ((beat == BEATS_PER_LINE - 1) && is_err(raw)) begin
      if (m_serve[x] != 0) cov_serve_cancel++;
      m_serve[x] = 0;
    end
    if (beat == BEATS_PER_LINE - 1) begin
      for (int i = 0; i < m_serve[x]; i++) begin
        for (int k = 0; k < BEATS_PER_LINE; k++) begin
          if (m_list[x][i].beats[k]) begin
            fq_mshr.push_back(x);
            fq_beat.push_back(k);
            fq_copy.push_back(1'b1);
            fq_row.push_back(m_list[x][i].rdb_row[k]);
          end
        end
      end
    end
  endfunction

  // Re-arm outcome at issue: a read always takes an MSHR, a write allocates or
  // is written around
  function automatic void plan_rearm(ref op_t op);
    int e;
    op.mshr_idx = op.req.mshr;
    if (chance(p_rearm_fail)) begin
      op.failed = 1'b1;
    end else if ((op.req.op != OP_WRITE) || chance(p_rearm_alloc)) begin
      op.mshr_alloc = 1'b1;
      op.alloc      = (op.req.op != OP_READ) || chance(50);
      if (op.req.op == OP_ATOMIC) op.alloc = 1'b1;
      op.way = hs_way_t'($urandom);
      e      = newest_entry(op.req.line);
      if (!op.req.full_line && (e >= 0)) begin
        op.pin     = 1'b1;
        op.pin_idx = hs_wbb_idx_t'(e);
        op.fwd     = 1'b1;
      end
    end else begin
      op.wbb_alloc = 1'b1;
      op.wbb_line  = op.req.line;
      op.around    = 1'b1;
      op.strb      = around_strobes();
    end
  endfunction

  // Append one target to MSHR x from bank b, never in two cycles running
  function automatic bit append_to(int b, int x, hs_op_e op);
    hs_req_t req;
    if (!m_valid[x] || !mshr_valid[x] || mshr_full[x] || (int'(m_line[x][0]) != b)
        || (app_last[x] == cycle - 1)) begin
      return 1'b0;
    end
    req = make_req(op, m_line[x]);
    if ((op == OP_WRITE) && chance(30)) begin
      req.full_line = 1'b1;
      req.beats     = '1;
    end
    append_valid[b]  = 1'b1;
    append[b].mshr   = hs_mshr_idx_t'(x);
    append[b].target = target_of(req);
    app_last[x]      = cycle;
    return 1'b1;
  endfunction

  // Directed appends: first the queue of given operations, then a count of
  // random reads and writes per MSHR
  function automatic bit plan_append_directed(int b);
    if ((dir_app_mshr.size() != 0) && (int'(m_line[dir_app_mshr[0]][0]) == b)) begin
      if (!append_to(b, dir_app_mshr[0], dir_app_op[0])) return 1'b0;
      void'(dir_app_mshr.pop_front());
      void'(dir_app_op.pop_front());
      return 1'b1;
    end
    for (int x = 0; x < NUM_MSHRS; x++) begin
      if ((app_left[x] > 0) && chance(
              p_app_dir
          ) && append_to(
              b, x, chance(60) ? OP_READ : OP_WRITE
          )) begin
        app_left[x]--;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Append to a live MSHR of this bank whose list has room
  function automatic bit plan_append(int b);
    int      cand[$];
    int      x;
    hs_req_t req;
    for (int i = 0; i < NUM_MSHRS; i++) begin
      if (mshr_valid[i] && m_valid[i] && (int'(m_line[i][0]) == b)) begin
        if (mshr_full[i]) cov_append_full++;
        else cand.push_back(i);
      end
    end
    if (cand.size() == 0) return 1'b0;
    x   = cand[$urandom_range(cand.size()-1)];
    req = make_req(chance(60) ? OP_READ : OP_WRITE, m_line[x]);
    if ((req.op == OP_WRITE) && chance(30)) begin
      req.full_line = 1'b1;
      req.beats     = '1;
    end else if ((req.op == OP_WRITE) && chance(25)) begin
      // An atomic touches one half of its line
      req.op          = OP_ATOMIC;
      req.beats       = chance(50) ? 2'b01 : 2'b10;
      req.atomic.kind = hs_atomic_kind_e'($urandom_range(3));
      req.atomic.fn   = hs_atomic_fn_e'($urandom_range(7));
      req.atomic.size = 3'($urandom_range(3));
    end
    append_valid[b]  = 1'b1;
    append[b].mshr   = hs_mshr_idx_t'(x);
    append[b].target = target_of(req);
    return 1'b1;
  endfunction

  // W bursts that memory has taken ahead of their AW
  function automatic int w_bursts_ahead();
    int n;
    n = 0;
    foreach (wq_last[k]) n += int'(wq_last[k]);
    return n;
  endfunction

  function automatic hs_commit_t random_commit();
    logic [$bits(hs_commit_t)-1:0] bits;
    for (int i = 0; i < $bits(hs_commit_t); i++) bits[i] = 1'($urandom);
    return hs_commit_t'(bits);
  endfunction

  function automatic void check_release(int e);
    int uid;
    bit may;
    uid = w_uid[e];
    if (w_valid[e] && !wbb_valid[e]) begin
      may = u_wdone[uid];
      if (!may && (u_state[uid] == 0) && (w_bursts_ahead() > presumed_count)) begin
        // Its W burst may be the one already sent ahead of its AW; checked when
        // the AW arrives
        may = 1'b1;
        u_presumed[uid] = 1'b1;
        presumed_count++;
      end
      if (!may) fail($sformatf("WBB entry %0d released before its W burst was sent", e));
      if ((u_pins[uid] != 0) || (u_fwd_open[uid] != 0)) begin
        fail($sformatf(
             "WBB entry %0d released while pinned (%0d pins, %0d forwards)",
             e,
             u_pins[uid],
             u_fwd_open[uid]
             ));
      end
      if (u_wdone[uid] && !u_pinned_ever[uid] && (u_wdone_cycle[uid] >= 0)
          && (cycle != u_wdone_cycle[uid] + 2)) begin
        fail($sformatf(
             "WBB entry %0d released %0d cycles after its last W beat",
             e,
             cycle - u_wdone_cycle[uid] - 1
             ));
      end
      w_valid[e]      = 1'b0;
      w_newest[e]     = 1'b0;
      w_free_since[e] = -1;
    end else if (w_valid[e]) begin
      if (u_wdone[uid] && (u_pins[uid] == 0) && (u_fwd_open[uid] == 0)
          && (u_fwd_fill[uid] == 0)) begin
        if (w_free_since[e] < 0) begin
          w_free_since[e] = (u_fwd_last[uid] > cycle - 1) ? u_fwd_last[uid] : cycle - 1;
        end
        if (!u_pinned_ever[uid] && (u_wdone_cycle[uid] >= 0)
            && (cycle >= u_wdone_cycle[uid] + 2)) begin
          fail($sformatf("WBB entry %0d not released one cycle after its last W beat", e));
          u_pinned_ever[uid] = 1'b1;
        end else if (cycle - w_free_since[e] == RELEASE_BOUND) begin
          fail($sformatf(
               "WBB entry %0d not released %0d cycles after its last use", e, RELEASE_BOUND));
        end
      end
    end
  endfunction

  task automatic check_state();
    int free_mshr_count;
    int free_wbb_count;

    // MSHR state outputs
    for (int i = 0; i < NUM_MSHRS; i++) begin
      if (mshr_valid[i] !== m_valid[i]) begin
        fail($sformatf("mshr_valid[%0d] is %b, model %b", i, mshr_valid[i], m_valid[i]));
        m_valid[i] = mshr_valid[i];
      end else if (m_valid[i]) begin
        if (mshr_line[i] !== m_line[i])
          fail($sformatf("mshr_line[%0d] %h, model %h", i, mshr_line[i], m_line[i]));
        if (mshr_holds_way[i] !== m_alloc[i])
          fail($sformatf("mshr_holds_way[%0d] is %b, model %b", i, mshr_holds_way[i], m_alloc[i]));
        if (m_alloc[i] && (mshr_way[i] !== m_way[i]))
          fail($sformatf("mshr_way[%0d] %0d, model %0d", i, mshr_way[i], m_way[i]));
        // The model keeps a target until its replay issues, the file until it is read
        if (mshr_full[i] && (m_list[i].size() < MSHR_TARGETS - 1))
          fail($sformatf("mshr_full[%0d] set with %0d targets listed", i, m_list[i].size()));
        if (m_list[i].size() > MSHR_TARGETS)
          fail($sformatf("MSHR %0d holds %0d targets", i, m_list[i].size()));
      end else if (mshr_holds_way[i] !== 1'b0) begin
        fail($sformatf("mshr_holds_way[%0d] set on a free entry", i));
      end
    end

    // WBB releases and state outputs
    for (int e = 0; e < NUM_WBB; e++) begin
      check_release(e);
      if (!w_valid[e] && wbb_valid[e]) fail($sformatf("wbb_valid[%0d] set on a free entry", e));
      if (w_valid[e]) begin
        if (wbb_line[e] !== u_line[w_uid[e]])
          fail($sformatf("wbb_line[%0d] %h, model %h", e, wbb_line[e], u_line[w_uid[e]]));
        if (wbb_around[e] !== u_around[w_uid[e]])
          fail($sformatf("wbb_around[%0d] is %b, model %b", e, wbb_around[e], u_around[w_uid[e]]));
      end
      if (wbb_newest[e] !== (w_newest[e] && !u_evict.u_wbb.release_now[e]))
        fail($sformatf("wbb_newest[%0d] is %b, model %b", e, wbb_newest[e], w_newest[e]));
    end

    // Outstanding writes the memory has seen
    for (int o = 0; o < NUM_OWT; o++) begin
      if (o_busy[o] && (!owt_valid[o] || (owt_line[o] !== u_line[o_uid[o]]))) begin
        fail($sformatf(
             "OWT entry %0d does not hold line %h while its write is outstanding",
             o,
             u_line[o_uid[o]]
             ));
      end
    end

    // Reservation offers: free, distinct, and present while two entries are free
    free_mshr_count = 0;
    for (int i = 0; i < NUM_MSHRS; i++) free_mshr_count += int'(!m_valid[i] && !m_rsv[i]);
    free_wbb_count = 0;
    for (int e = 0; e < NUM_WBB; e++) free_wbb_count += int'(!w_valid[e] && !w_rsv[e]);
    for (int b = 0; b < NUM_TAG_BANKS; b++) begin
      if (mshr_rsv_valid[b] && (m_valid[mshr_rsv_idx[b]] || m_rsv[mshr_rsv_idx[b]])) begin
        fail($sformatf("bank %0d offered MSHR %0d, which is busy", b, mshr_rsv_idx[b]));
      end
      if (wbb_rsv_valid[b] && (w_valid[wbb_rsv_idx[b]] || w_rsv[wbb_rsv_idx[b]])) begin
        fail($sformatf("bank %0d offered WBB entry %0d, which is busy", b, wbb_rsv_idx[b]));
      end
      offer_miss_mshr[b] = (!mshr_rsv_valid[b] && (free_mshr_count >= 2)) ?
          offer_miss_mshr[b] + 1 : 0;
      offer_miss_wbb[b] = (!wbb_rsv_valid[b] && (free_wbb_count >= 2)) ? offer_miss_wbb[b] + 1 : 0;
      if (offer_miss_mshr[b] == OFFER_BOUND)
        fail($sformatf("bank %0d has no MSHR offer with %0d free", b, free_mshr_count));
      if (offer_miss_wbb[b] == OFFER_BOUND)
        fail($sformatf("bank %0d has no WBB offer with %0d free", b, free_wbb_count));
    end
    if ((mshr_rsv_valid == '1) && (mshr_rsv_idx[0] == mshr_rsv_idx[1]))
      fail("both banks offered one MSHR");
    if ((wbb_rsv_valid == '1) && (wbb_rsv_idx[0] == wbb_rsv_idx[1]))
      fail("both banks offered one WBB entry");
  endtask

  task automatic mon_tag_pipe();
    op_t op;
    int  uid;
    int  x;
    int  e;
    int  delay;

    // Reservations taken at issue
    for (int b = 0; b < NUM_TAG_BANKS; b++) begin
      if (mshr_take[b]) begin
        if (!mshr_rsv_valid[b]) fail($sformatf("test bug: bank %0d took no MSHR offer", b));
        if (take_all_mode == 1) begin
          if (swept.exists(int'(mshr_rsv_idx[b])))
            fail($sformatf("MSHR %0d offered twice", mshr_rsv_idx[b]));
          swept[int'(mshr_rsv_idx[b])] = 1'b1;
          swept_q.push_back(int'(mshr_rsv_idx[b]));
        end
        m_rsv[mshr_rsv_idx[b]] = 1'b1;
      end
      if (wbb_take[b]) begin
        if (!wbb_rsv_valid[b]) fail($sformatf("test bug: bank %0d took no WBB offer", b));
        if (take_all_mode == 2) begin
          if (swept.exists(int'(wbb_rsv_idx[b])))
            fail($sformatf("WBB entry %0d offered twice", wbb_rsv_idx[b]));
          swept[int'(wbb_rsv_idx[b])] = 1'b1;
          swept_q.push_back(int'(wbb_rsv_idx[b]));
        end
        w_rsv[wbb_rsv_idx[b]] = 1'b1;
      end
      if (wbb_pin_valid[b]) begin
        uid = w_uid[wbb_pin[b]];
        u_pins[uid]++;
        u_pinned_ever[uid] = 1'b1;
      end
    end

    // Commits
    for (int b = 0; b < NUM_TAG_BANKS; b++) begin
      if (mshr_unrsv_valid[b]) m_rsv[mshr_unrsv[b]] = 1'b0;
      if (wbb_unrsv_valid[b]) w_rsv[wbb_unrsv[b]] = 1'b0;
      if (!commit_valid[b]) continue;
      op = commit_now[b];

      if (op.pin) begin
        uid = w_uid[op.pin_idx];
        u_pins[uid]--;
        if (op.fwd) begin
          u_fwd_open[uid]++;
          u_fwd_fill[uid]++;
        end else begin
          cov_pin_unpin++;
        end
      end

      if ((op.kind == K_REPLAY) && op.req.rearm) begin
        x = int'(op.req.mshr);
        if (!m_valid[x] || (m_state[x] != ST_REARM)) begin
          fail($sformatf("re-arm commit for MSHR %0d in state %0d", x, m_state[x]));
        end else if (!op.mshr_alloc) begin
          if (op.failed) cov_rearm_failed++;
          else cov_rearm_around++;
          m_alloc[x] = 1'b0;
          mshr_step(x);
        end else if ((op.req.op == OP_WRITE) && op.req.full_line) begin
          cov_rearm_full++;
          m_alloc[x]   = op.alloc;
          m_way[x]     = op.way;
          m_primary[x] = op.req;
          m_out_err[x] = 1'b0;
          mshr_step(x);
        end else begin
          cov_rearm_fetch++;
          m_alloc[x]        = op.alloc;
          m_fwd[x]          = op.fwd;
          m_fwd_idx[x]      = op.pin_idx;
          m_fwd_uid[x]      = op.fwd ? w_uid[op.pin_idx] : -1;
          m_way[x]          = op.way;
          m_primary[x]      = op.req;
          m_state[x]        = ST_FILL;
          m_fetched[x]      = 1'b0;
          m_ar_count[x]     = 0;
          m_fill_in[x]      = 0;
          m_fill_out[x]     = 0;
          m_fill_seen[x]    = 0;
          m_fill_targets[x] = 0;
          m_serve[x]        = 0;
          m_err_left[x]     = 0;
          m_in_err[x]       = 1'b0;
          m_out_err[x]      = 1'b0;
          m_bounded[x]      = bounded;
          m_late[x]         = 1'b0;
          m_probe[x]        = 1'b0;
          m_alloc_cycle[x]  = cycle;
          for (int k = 0; k < BEATS_PER_LINE; k++) m_r_present[x][k] = -1;
        end
      end else if (op.mshr_alloc) begin
        x                 = int'(op.mshr_idx);
        m_rsv[x]          = 1'b0;
        m_valid[x]        = 1'b1;
        m_alloc[x]        = op.alloc;
        m_fwd[x]          = op.fwd;
        m_fwd_idx[x]      = op.pin_idx;
        m_fwd_uid[x]      = op.fwd ? w_uid[op.pin_idx] : -1;
        m_line[x]         = op.req.line;
        m_way[x]          = op.way;
        m_primary[x]      = op.req;
        m_state[x]        = ST_FILL;
        m_fetched[x]      = 1'b0;
        m_ar_count[x]     = 0;
        m_fill_in[x]      = 0;
        m_fill_out[x]     = 0;
        m_in_err[x]       = 1'b0;
        m_out_err[x]      = 1'b0;
        m_bounded[x]      = bounded;
        m_late[x]         = 1'b0;
        m_probe[x]        = probe;
        m_alloc_cycle[x]  = cycle;
        m_fill_seen[x]    = 0;
        m_fill_targets[x] = 0;
        m_serve[x]        = 0;
        m_err_left[x]     = 0;
        for (int k = 0; k < BEATS_PER_LINE; k++) m_r_present[x][k] = -1;
      end

      if (op.wbb_alloc) begin
        e   = int'(op.wbb_idx);
        uid = uid_next++;
        // Older writes of the line lose the newest flag
        for (int k = 0; k < NUM_WBB; k++) begin
          if (w_valid[k] && (u_line[w_uid[k]] == op.wbb_line)) w_newest[k] = 1'b0;
        end
        foreach (pend_writes[k]) begin
          if (u_line[pend_writes[k]] == op.wbb_line) begin
            if (u_state[pend_writes[k]] == 0) begin
              u_dep_unsent[uid] = 1'b1;
              cov_dep_unsent++;
              if (op.around && !u_around[pend_writes[k]]) cov_around_after_victim++;
            end else begin
              cov_dep_owt++;
            end
          end
        end
        w_rsv[e]           = 1'b0;
        w_valid[e]         = 1'b1;
        w_uid[e]           = uid;
        w_newest[e]        = 1'b1;
        w_free_since[e]    = -1;
        u_line[uid]        = op.wbb_line;
        u_around[uid]      = op.around;
        u_data[uid]        = {rand_data(), rand_data()};
        u_strb[uid]        = op.around ? op.strb : '1;
        u_poison[uid]      = !op.around && chance(p_poison);
        u_poison_words[uid] = hs_words_t'($urandom_range((1 << WORDS_PER_BEAT) - 1, 1));
        u_written[uid]     = 0;
        u_done_cycle[uid]  = -1;
        u_state[uid]       = 0;
        u_wdone[uid]       = 1'b0;
        u_wdone_cycle[uid] = -1;
        u_pinned_ever[uid] = 1'b0;
        u_pins[uid]        = 0;
        u_fwd_open[uid]    = 0;
        u_fwd_fill[uid]    = 0;
        u_fwd_last[uid]    = -1;
        u_presumed[uid]    = 1'b0;
        if (!u_dep_unsent.exists(uid)) u_dep_unsent[uid] = 1'b0;
        pend_writes.push_back(uid);
        delay = (op.readout_delay >= 0) ? op.readout_delay : $urandom_range(readout_max);
        for (int k = 0; k < BEATS_PER_LINE; k++) begin
          ro_uid.push_back(uid);
          ro_idx.push_back(e);
          ro_beat.push_back(k);
          ro_time.push_back(cycle + delay + k);
        end
      end

      // An invalidate's commit frees its MSHR
      if ((op.kind == K_REPLAY) && (op.req.op == OP_FILL_INVAL)) begin
        x = int'(op.req.mshr);
        if (!m_valid[x] || (m_state[x] != ST_INVAL)) begin
          fail($sformatf("test bug: invalidate commit for MSHR %0d in state %0d", x, m_state[x]));
        end else begin
          m_alloc[x] = 1'b0;
          mshr_step(x);
        end
      end
    end
  endtask

  // A replay written around in the cycle that the replay register loads the
  // next target of its line, or while such a target waits in the register
  task automatic mon_around_load();
    if (around_last && replay_valid && (replay.line == around_last_line)) begin
      if (load_free_last) cov_around_at_load++;
      else if (load_held_last) cov_around_held++;
    end
    around_last = 1'b0;
    for (int b = 0; b < NUM_TAG_BANKS; b++) begin
      if (commit_valid[b] && (commit_now[b].kind == K_REPLAY) && commit_now[b].around) begin
        around_last      = 1'b1;
        around_last_line = commit_now[b].req.line;
        if (!commit_now[b].req.rearm) cov_around_replay++;
      end
    end
    load_free_last = !replay_valid || replay_ready || replay_wait;
    load_held_last = replay_valid && !replay_ready && !replay_wait;
  endtask

  task automatic mon_append();
    int x;
    for (int i = 0; i < NUM_MSHRS; i++) m_appended_now[i] = 0;
    for (int b = 0; b < NUM_TAG_BANKS; b++) begin
      if (!append_valid[b]) continue;
      x = int'(append[b].mshr);
      if (!m_valid[x]) fail($sformatf("test bug: append to free MSHR %0d", x));
      m_list[x].push_back(append[b].target);
      m_list_cycle[x].push_back(cycle);
      m_append_cycle[x] = cycle;
      m_appended_now[x]++;
      cov_append++;
      last_progress = cycle;
    end
  endtask

  task automatic mon_fetch();
    int x;
    int uid;
    if (!(fetch_valid && fetch_ready)) return;
    x = int'(fetch.mshr);
    last_progress = cycle;
    if (!m_valid[x] || m_fetched[x]) begin
      fail($sformatf("fetch for MSHR %0d, which is %s", x, m_valid[x] ? "fetched already" : "free"
           ));
      return;
    end
    if (fetch.line !== m_line[x])
      fail($sformatf("fetch for MSHR %0d line %h, model %h", x, fetch.line, m_line[x]));
    if (fetch.fwd !== m_fwd[x])
      fail($sformatf("fetch for MSHR %0d forward %b, model %b", x, fetch.fwd, m_fwd[x]));
    if (m_fwd[x] && (fetch.fwd_idx !== m_fwd_idx[x]))
      fail($sformatf(
           "fetch for MSHR %0d forwards from %0d, model %0d", x, fetch.fwd_idx, m_fwd_idx[x]));
    m_fetched[x]     = 1'b1;
    m_fetch_cycle[x] = cycle;
    if (m_fwd[x]) begin
      uid = m_fwd_uid[x];
      u_fwd_open[uid]--;
      cov_fwd++;
      if (u_written[uid] < BEATS_PER_LINE) cov_fwd_wait++;
      if (u_poison[uid]) cov_fwd_poison++;
    end else begin
      cov_fetch_mem++;
    end
  endtask

  task automatic mon_ar();
    int                     x;
    int                     kind;
    logic [LINE_DATA_W-1:0] d;
    logic [            1:0] code;

    // With nothing else waiting, AR is presented 3 cycles after the allocating commit
    if (m_arvalid && (int'(m_arid) < NUM_MSHRS) && m_probe[m_arid]) begin
      if (cycle != m_alloc_cycle[m_arid] + 3) begin
        fail($sformatf(
             "idle fetch of MSHR %0d presented on AR %0d cycles after its commit",
             m_arid,
             cycle - m_alloc_cycle[m_arid]
             ));
      end
      m_probe[m_arid] = 1'b0;
      cov_probe++;
    end
    if (!(m_arvalid && m_arready)) return;
    last_progress = cycle;
    x = int'(m_arid);
    if (x >= NUM_MSHRS) begin
      fail($sformatf("ARID %0d is no MSHR", x));
      return;
    end
    if (!m_valid[x] || !m_fetched[x] || m_fwd[x] || (m_ar_count[x] != 0)) begin
      fail($sformatf("AR with ARID %0d, which has no fetch waiting for memory", x));
    end
    if (m_araddr !== {m_line[x], OFFSET_W'(0)})
      fail($sformatf("ARID %0d ARADDR %h, expected %h", x, m_araddr, {m_line[x], OFFSET_W'(0)}));
    if ((m_arlen !== 8'd1) || (m_arsize !== 3'd5) || (m_arburst !== 2'b01)) begin
      fail($sformatf("ARID %0d ARLEN %0d ARSIZE %0d ARBURST %0d", x, m_arlen, m_arsize, m_arburst));
    end
    if (rd_active[x]) fail($sformatf("second read outstanding on ARID %0d", x));
    foreach (pend_writes[k]) begin
      if ((u_state[pend_writes[k]] == 1) && (u_line[pend_writes[k]] == m_line[x])) begin
        fail($sformatf("read of line %h while its write is outstanding", m_line[x]));
      end
    end
    m_ar_count[x]++;

    // The memory decides data and response now
    d = mem_read(m_line[x]);
    kind = (force_rerr_kind >= 0) ? force_rerr_kind : (chance(p_rerr) ? $urandom_range(3, 1) : 0);
    code = chance(50) ? RESP_SLVERR : RESP_DECERR;
    rd_active[x] = 1'b1;
    rd_line[x] = m_line[x];
    rd_ready[x] = cycle + $urandom_range(mem_lat_max, mem_lat_min);
    rd_next[x] = 0;
    rd_seq[x] = ar_seq++;
    for (int b = 0; b < BEATS_PER_LINE; b++) begin
      rd_data[x][b] = d[b*DATA_W+:DATA_W];
      if (kind[b]) rd_resp[x][b] = code;
      else rd_resp[x][b] = chance(p_exokay) ? RESP_EXOKAY : RESP_OKAY;
      m_exp_data[x][b] = rd_data[x][b];
      m_exp_resp[x][b] = hs_resp_e'(rd_resp[x][b]);
    end
  endtask

  task automatic mon_r();
    int x;
    if (!(m_rvalid && m_rready)) return;
    last_progress = cycle;
    x = r_pres_id;
    rd_next[x]++;
    if (rd_next[x] == BEATS_PER_LINE) begin
      rd_active[x] = 1'b0;
      for (int i = 0; i < NUM_MSHRS; i++) begin
        if (rd_active[i] && (rd_seq[i] < rd_seq[x])) begin
          cov_r_reorder++;
          break;
        end
      end
    end
    r_pres = 1'b0;
  endtask

  task automatic mon_fill_in();
    int       x;
    int       uid;
    hs_resp_e raw;
    if (!fill_valid) return;
    x = int'(fill.mshr);
    if (m_valid[x] && m_fetched[x] && (m_fill_seen[x] == m_fill_in[x])
        && (m_fill_in[x] < BEATS_PER_LINE)) begin
      fill_arrive(x);
      m_fill_seen[x]++;
    end
    if (!fill_ready) return;
    last_progress = cycle;
    if (!m_valid[x] || !m_fetched[x] || (m_fill_in[x] >= BEATS_PER_LINE)) begin
      fail($sformatf("fill beat for MSHR %0d, which expects none", x));
      return;
    end
    if (int'(fill.beat) != m_fill_in[x])
      fail($sformatf("MSHR %0d fill beat %0d arrived as beat %0d", x, fill.beat, m_fill_in[x]));
    if (m_fwd[x]) begin
      uid = m_fwd_uid[x];
      if ((u_written[uid] < BEATS_PER_LINE) || (u_done_cycle[uid] >= cycle)) begin
        fail($sformatf(
             "forward to MSHR %0d before WBB entry %0d's readout was complete", x, m_fwd_idx[x]));
      end
      if (m_fill_in[x] == BEATS_PER_LINE - 1) begin
        u_fwd_fill[uid]--;
        u_fwd_last[uid] = cycle;
      end
    end else if (rd_next[x] <= m_fill_in[x] && rd_active[x]) begin
      fail($sformatf("fill beat for MSHR %0d before memory returned it", x));
    end
    if (m_fwd[x]) raw = poison_beat(m_fwd_uid[x], m_fill_in[x]) ? RESP_SLVERR : RESP_OKAY;
    else raw = m_exp_resp[x][m_fill_in[x]];
    if (is_err(raw)) begin
      fill_log_line.push_back(m_line[x]);
      fill_log_must.push_back(!m_in_err[x]);
      fill_log_cycle.push_back(cycle);
      m_in_err[x] = 1'b1;
    end
    fq_mshr.push_back(x);
    fq_beat.push_back(m_fill_in[x]);
    fq_copy.push_back(1'b0);
    fq_row.push_back('0);
    m_fill_in[x]++;
  endtask

  task automatic mon_fill_op();
    int          x;
    int          beat;
    int          uid;
    hs_resp_e    raw;
    hs_data_t    data;
    bit          err;
    bit          copy;
    hs_rdb_row_t row;
    if (!(fill_op_valid && fill_op_ready)) return;
    last_progress = cycle;
    if (fq_mshr.size() == 0) begin
      fail("fill op with no fill beat behind it");
      return;
    end
    x    = fq_mshr.pop_front();
    beat = fq_beat.pop_front();
    copy = fq_copy.pop_front();
    row  = fq_row.pop_front();
    if (m_fwd[x]) begin
      uid  = m_fwd_uid[x];
      raw  = poison_beat(uid, beat) ? RESP_SLVERR : RESP_OKAY;
      data = u_data[uid][beat*DATA_W+:DATA_W];
    end else begin
      raw  = m_exp_resp[x][beat];
      data = m_exp_data[x][beat];
    end
    err = m_out_err[x] || is_err(raw);

    // A copy for a served read carries the beat to that read's row only
    if (copy) begin
      if ((int'(fill_op.beat) != beat) || (fill_op.write !== 1'b0) || (fill_op.to_rdb !== 1'b1)
          || (fill_op.rdb_row !== row) || (fill_op.around !== 1'b0) || (fill_op.alu !== 1'b0)) begin
        fail($sformatf(
             "MSHR %0d beat %0d copy: beat %0d write %b to_rdb %b row %0d, expected row %0d",
             x,
             beat,
             fill_op.beat,
             fill_op.write,
             fill_op.to_rdb,
             fill_op.rdb_row,
             row
             ));
      end
      if (fill_op.resp !== (err ? RESP_SLVERR : RESP_OKAY))
        fail($sformatf("MSHR %0d beat %0d copy resp %0d", x, beat, fill_op.resp));
      if (!err && (fill_op.data !== data))
        fail($sformatf("MSHR %0d beat %0d copy data %h, expected %h", x, beat, fill_op.data, data));
      cov_copy++;
      if (err) fail($sformatf("MSHR %0d copied a failed beat %0d to a served read", x, beat));
      return;
    end

    if (int'(fill_op.beat) != beat)
      fail($sformatf("MSHR %0d fill op beat %0d, expected %0d", x, fill_op.beat, beat));
    if (fill_op.set !== m_line[x][SET_W-1:0])
      fail($sformatf("MSHR %0d fill op set %0d, expected %0d", x, fill_op.set, m_line[x][SET_W-1:0]
           ));
    if (m_alloc[x] && (fill_op.way !== m_way[x]))
      fail($sformatf("MSHR %0d fill op way %0d, expected %0d", x, fill_op.way, m_way[x]));
    if (fill_op.write !== (m_alloc[x] && !err))
      fail($sformatf(
           "MSHR %0d beat %0d fill op write %b, expected %b",
           x,
           beat,
           fill_op.write,
           m_alloc[x] && !err
           ));
    // An atomic that allocated gets its SLVERR R beat with the last fill beat
    if (fill_op.to_rdb !== (((m_primary[x].op == OP_READ) && m_primary[x].beats[beat])
        || ((m_primary[x].op == OP_ATOMIC) && atomic_returns(
            m_primary[x].atomic.kind
        ) && (beat == BEATS_PER_LINE - 1) && err))) begin
      fail($sformatf("MSHR %0d beat %0d fill op to_rdb %b", x, beat, fill_op.to_rdb));
    end
    if (fill_op.to_rdb && (fill_op.rdb_row !== m_primary[x].rdb_row[beat]))
      fail($sformatf(
           "MSHR %0d beat %0d fill op row %0d, expected %0d",
           x,
           beat,
           fill_op.rdb_row,
           m_primary[x].rdb_row[beat]
           ));
    if (fill_op.resp !== (err ? RESP_SLVERR : RESP_OKAY))
      fail($sformatf(
           "MSHR %0d beat %0d fill op resp %0d, expected %0d",
           x,
           beat,
           fill_op.resp,
           err ? RESP_SLVERR : RESP_OKAY
           ));
    if (!err && (fill_op.data !== data))
      fail($sformatf("MSHR %0d beat %0d fill data %h, expected %h", x, beat, fill_op.data, data));

    if (is_err(raw) && !m_out_err[x]) begin
      if (beat == 0) cov_fill_err_first++;
      else cov_fill_err_second++;
      if (m_primary[x].op == OP_WRITE) cov_fill_err_write++;
      if (!m_alloc[x]) cov_fill_err_bypass++;
    end
    m_out_err[x] = err;
    m_fill_out[x]++;

    // The last beat finishes the fill
    if (m_fill_out[x] == BEATS_PER_LINE) begin
      if (err && (m_primary[x].op != OP_READ)) exp_bresp.push_back(m_primary[x].wslot);
      if (m_alloc[x] && !err && (m_primary[x].op != OP_READ)) begin
        if (m_primary[x].op == OP_ATOMIC) cov_replay_atomic++;
        m_state[x]     = ST_REPLAY;
        m_replay_op[x] = m_primary[x].op;
      end else begin
        m_err_left[x] = err ? (m_fill_targets[x] - m_serve[x]) : 0;
        mshr_step(x);
      end
    end
  endtask

  // Replay port rate: with the same-set hold lifted and every replay taken,
  // a list target appended in cycle a issues by a + 5, the first target after
  // a step by the step + 4, and the next target of a list two cycles after
  // the one before
  function automatic void check_port_rate(int x);
    int bound;
    int appended;
    appended = m_list_cycle[x][0];
    bound = (m_last_fire[x] > m_step_cycle[x]) ? m_last_fire[x] + 2 : m_step_cycle[x] + 4;
    if (appended + 5 > bound) bound = appended + 5;
    // Another list may take the cycle, as long as the port is never idle
    if ((cycle > bound) && !((last_fire_cycle == cycle - 1) && (busy_since <= bound + 1))) begin
      fail($sformatf(
           "MSHR %0d list target issued in cycle %0d, expected by %0d (step %0d, last %0d, appended %0d)",
           x,
           cycle,
           bound,
           m_step_cycle[x],
           m_last_fire[x],
           appended
           ));
    end
    if (m_last_fire[x] == cycle - 2) cov_back_to_back++;
    if ((last_fire_cycle == cycle - 1) && (prev_fire_mshr == x) && (last_fire_mshr != x))
      cov_alternate++;
    if (m_append_cycle[x] == cycle - 3) cov_append_at_pick++;
    if (m_appended_now[x] != 0) cov_append_at_pop++;
  endfunction

  task automatic mon_replay();
    int         x;
    hs_target_t t;
    bit         served;
    bit         error;
    bit         merged;
    bit         rearm;
    bit         waiting;
    if (!replay_valid) return;
    waiting = replay_wait;
    if (waiting && replay_ready) fail("replay both taken and reported waiting");
    if (!waiting && !replay_ready) return;
    last_progress = cycle;
    x = int'(replay.mshr);
    if (!m_valid[x] || ((m_state[x] != ST_REPLAY) && (m_state[x] != ST_LIST))) begin
      fail($sformatf("replay from MSHR %0d, which owes none", x));
      return;
    end

    // A replay reported waiting stays at the head of its MSHR, so the model
    // checks it like one that issues and leaves the list alone
    if (waiting) begin
      cov_declined++;
      if (m_state[x] == ST_LIST) cov_decline_list++;
      if (!m_waiting[x] && (m_last_fire[x] >= cycle - 6)) cov_decline_streaming++;
      m_waiting[x] = 1'b1;
    end else if (m_waiting[x]) begin
      cov_reoffered++;
      m_waiting[x] = 1'b0;
    end

    // Targets leave in list order: served reads, error completions, then
    // replays into the filled way or one re-arm
    if (m_state[x] == ST_LIST) begin
      if (m_list[x].size() == 0) begin
        fail($sformatf("replay from MSHR %0d with an empty list", x));
        return;
      end
      t      = m_list[x][0];
      served = (m_serve[x] != 0);
      error  = !served && (m_err_left[x] != 0);
      merged = !served && !error && m_alloc[x] && !m_out_err[x];
      rearm  = !served && !error && !merged;
      if ((replay.atomic !== t.atomic) || (replay.op !== t.op) || (replay.line !== m_line[x]) || (replay.offset !== t.offset)
          || (replay.beats !== t.beats) || (replay.rdb_row !== t.rdb_row)
          || (replay.wslot !== t.wslot) || (replay.full_line !== t.full_line)
          || (replay.pc !== t.pc) || (replay.part !== t.part)) begin
        fail($sformatf("MSHR %0d replay does not carry the target at its list head", x));
      end
      if (!replay.replay || !replay.merged || (replay.rearm !== rearm)
          || (replay.from_fill !== (served || error)) || (replay.fill_error !== error)) begin
        fail($sformatf(
             "MSHR %0d replay merged %b rearm %b from_fill %b fill_error %b, expected rearm %b served %b error %b",
             x,
             replay.merged,
             replay.rearm,
             replay.from_fill,
             replay.fill_error,
             rearm,
             served,
             error
             ));
      end
      if (waiting) return;
      if (port_mode && !rearm) check_port_rate(x);
      if (last_fire_cycle != cycle - 1) busy_since = cycle;
      prev_fire_mshr  = last_fire_mshr;
      last_fire_mshr  = x;
      last_fire_cycle = cycle;
      m_last_fire[x]  = cycle;
      void'(m_list[x].pop_front());
      void'(m_list_cycle[x].pop_front());
      if (t.op == OP_ATOMIC) cov_atomic_target++;
      if (served) begin
        m_serve[x]--;
        cov_served++;
        mshr_step(x);
      end else if (error) begin
        m_err_left[x]--;
        cov_error_done++;
        mshr_step(x);
      end else if (merged) begin
        cov_merged++;
        mshr_step(x);
      end else begin
        cov_rearm++;
        m_state[x] = ST_REARM;
      end
      return;
    end

    if (replay.merged || replay.rearm || replay.from_fill || replay.fill_error)
      fail($sformatf("MSHR %0d primary replay or invalidate carries merge flags", x));
    if ((replay.op !== m_replay_op[x]) || !replay.replay || (replay.line !== m_line[x])) begin
      fail($sformatf(
           "MSHR %0d replay op %0d replay %b line %h, expected op %0d line %h",
           x,
           replay.op,
           replay.replay,
           replay.line,
           m_replay_op[x],
           m_line[x]
           ));
    end
    if ((m_replay_op[x] != OP_FILL_INVAL)
        && ((replay.wslot !== m_primary[x].wslot) || (replay.beats !== m_primary[x].beats)
            || (replay.pc !== m_primary[x].pc) || (replay.part !== m_primary[x].part)
            || (replay.atomic !== m_primary[x].atomic))) begin
      fail($sformatf("MSHR %0d write replay does not carry its primary request", x));
    end
    if (waiting) return;
    if (last_fire_cycle != cycle - 1) busy_since = cycle;
    prev_fire_mshr  = last_fire_mshr;
    last_fire_mshr  = x;
    last_fire_cycle = cycle;
    m_last_fire[x]  = cycle;
    if (m_replay_op[x] != OP_FILL_INVAL) begin
      cov_replay_write++;
      mshr_step(x);
    end else begin
      cov_inval++;
      m_state[x] = ST_INVAL;
    end
  endtask

  task automatic mon_responses();
    int k;
    if (bresp_valid) begin
      if (exp_bresp.size() == 0) begin
        fail($sformatf("unexpected write response for slot %0d", bresp.slot));
      end else begin
        if ((bresp.slot !== exp_bresp[0]) || (bresp.resp !== RESP_SLVERR)) begin
          fail($sformatf(
               "write response slot %0d resp %0d, expected slot %0d SLVERR",
               bresp.slot,
               bresp.resp,
               exp_bresp[0]
               ));
        end
        void'(exp_bresp.pop_front());
      end
    end

    if (mshr_err_valid) begin
      k = -1;
      foreach (fill_log_line[i]) begin
        if (fill_log_line[i] == mshr_err.line) begin
          k = i;
          break;
        end
      end
      if ((mshr_err.kind != ERR_FILL) || (k < 0) || (mshr_err.set !== mshr_err.line[SET_W-1:0])) begin
        fail($sformatf(
             "MSHR file error event kind %0d line %h matches no failed fill",
             mshr_err.kind,
             mshr_err.line
             ));
      end else begin
        fill_log_line.delete(k);
        fill_log_must.delete(k);
        fill_log_cycle.delete(k);
      end
    end
    // Every failed fill is logged; later failing beats of it may be too
    for (int i = fill_log_line.size() - 1; i >= 0; i--) begin
      if (cycle - fill_log_cycle[i] > LOG_BOUND) begin
        if (fill_log_must[i])
          fail($sformatf("fill error on line %h was not logged", fill_log_line[i]));
        fill_log_line.delete(i);
        fill_log_must.delete(i);
        fill_log_cycle.delete(i);
      end
    end

    if (evict_err_valid) begin
      if ((wb_log_line.size() == 0) || (evict_err.kind != ERR_WRITEBACK)
          || (evict_err.set !== evict_err.line[SET_W-1:0])
          || (evict_err.line !== wb_log_line[0])) begin
        fail($sformatf(
             "eviction error event kind %0d line %h matches no failed writeback",
             evict_err.kind,
             evict_err.line
             ));
      end
      if (wb_log_line.size() != 0) begin
        void'(wb_log_line.pop_front());
        void'(wb_log_cycle.pop_front());
      end
    end
    if ((wb_log_line.size() != 0) && (cycle - wb_log_cycle[0] > LOG_BOUND)) begin
      fail($sformatf("writeback error on line %h was not logged", wb_log_line[0]));
      void'(wb_log_line.pop_front());
      void'(wb_log_cycle.pop_front());
    end
  endtask

  task automatic mon_wbb_wr();
    int e;
    int uid;
    if (!wbb_wr_valid) return;
    last_progress = cycle;
    e = int'(wbb_wr.idx);
    uid = w_uid[e];
    u_written[uid]++;
    if (u_written[uid] == BEATS_PER_LINE) u_done_cycle[uid] = cycle;
  endtask

  // A write burst that has its AW and both W beats reaches memory
  function automatic void complete_writes();
    int                         uid;
    int                         id;
    hs_data_t                   data;
    hs_strb_t                   strb;
    hs_strb_t                   exp_strb;
    logic     [LINE_DATA_W-1:0] img;
    while ((aw_q_uid.size() != 0) && (wq_last.size() >= BEATS_PER_LINE)) begin
      uid = aw_q_uid.pop_front();
      id  = aw_q_id.pop_front();
      img = mem_read(u_line[uid]);
      for (int b = 0; b < BEATS_PER_LINE; b++) begin
        data = wq_data.pop_front();
        strb = wq_strb.pop_front();
        if (wq_last.pop_front() != (b == BEATS_PER_LINE - 1))
          fail($sformatf("WLAST wrong on beat %0d of AWID %0d", b, id));
        exp_strb = u_strb[uid][b*BEAT_BYTES+:BEAT_BYTES];
        if (poison_beat(uid, b)) begin
          for (int i = 0; i < BEAT_BYTES; i++) begin
            if (u_poison_words[uid][i/8]) exp_strb[i] = 1'b0;
          end
        end
        if (strb !== exp_strb)
          fail($sformatf(
               "AWID %0d line %h beat %0d WSTRB %h, expected %h", id, u_line[uid], b, strb, exp_strb
               ));
        for (int i = 0; i < BEAT_BYTES; i++) begin
          if (exp_strb[i] && (data[i*8+:8] !== u_data[uid][b*DATA_W+i*8+:8])) begin
            fail($sformatf(
                 "AWID %0d line %h beat %0d byte %0d is %h, expected %h",
                 id,
                 u_line[uid],
                 b,
                 i,
                 data[i*8+:8],
                 u_data[uid][b*DATA_W+i*8+:8]
                 ));
            break;
          end
          if (strb[i]) img[b*DATA_W+i*8+:8] = data[i*8+:8];
        end
      end
      mem_img[u_line[uid]] = img;
      u_wdone[uid]         = 1'b1;
      if (u_presumed[uid]) begin
        u_presumed[uid] = 1'b0;
        presumed_count--;
      end
      wr_pend[id]  = 1'b1;
      wr_ready[id] = cycle + $urandom_range(mem_lat_max, mem_lat_min);
      if (chance(p_berr)) wr_bresp[id] = chance(50) ? RESP_SLVERR : RESP_DECERR;
      else wr_bresp[id] = chance(p_exokay) ? RESP_EXOKAY : RESP_OKAY;
      if (u_around[uid]) cov_wb_around++;
      else cov_wb_victim++;
      if (u_poison[uid]) cov_wb_poison++;
    end
  endfunction

  task automatic mon_write_channels();
    int       id;
    int       uid;
    hs_line_t line;
    bit       w_first;

    // W beats can reach memory before their AW
    w_first = 1'b0;
    if (m_wvalid && m_wready) begin
      last_progress = cycle;
      wq_data.push_back(m_wdata);
      wq_strb.push_back(m_wstrb);
      wq_last.push_back(m_wlast);
      w_first = 1'b1;
    end

    if (m_awvalid && m_awready) begin
      last_progress = cycle;
      id = int'(m_awid);
      line = m_awaddr[ADDR_W-1:OFFSET_W];
      if ((id >= NUM_OWT) || o_busy[id]) begin
        fail($sformatf("AWID %0d is already outstanding", id));
      end else begin
        if ((m_awaddr[OFFSET_W-1:0] !== '0) || (m_awlen !== 8'd1) || (m_awsize !== 3'd5)
            || (m_awburst !== 2'b01)) begin
          fail($sformatf(
               "AWID %0d AWADDR %h AWLEN %0d AWSIZE %0d AWBURST %0d",
               id,
               m_awaddr,
               m_awlen,
               m_awsize,
               m_awburst
               ));
        end
        if (!owt_valid[id] || (owt_line[id] !== line))
          fail($sformatf("AWID %0d sent while its OWT entry does not hold line %h", id, line));
        for (int i = 0; i < NUM_MSHRS; i++) begin
          if (rd_active[i] && (rd_line[i] == line))
            fail($sformatf("write of line %h while a read of it is outstanding", line));
        end
        // The oldest write of the line that memory has not answered must be this one
        uid = -1;
        foreach (pend_writes[k]) begin
          if (u_line[pend_writes[k]] == line) begin
            uid = pend_writes[k];
            break;
          end
        end
        if (uid < 0) begin
          fail($sformatf("AW for line %h, which has no write", line));
        end else if (u_state[uid] != 0) begin
          fail($sformatf("second write of line %h sent while the first is outstanding", line));
        end else begin
          if (u_written[uid] < BEATS_PER_LINE)
            fail($sformatf("AW for line %h before its data is in the WBB", line));
          u_state[uid] = 1;
          o_busy[id]   = 1'b1;
          o_uid[id]    = uid;
          o_seq[id]    = aw_seq++;
          aw_q_uid.push_back(uid);
          aw_q_id.push_back(id);
          if (u_presumed[uid] && (wq_last.size() < BEATS_PER_LINE))
            fail($sformatf("WBB entry of line %h was released before its W burst", line));
        end
      end
    end

    if (w_first && m_wlast && (aw_q_uid.size() != 0) && (wq_last.size() == BEATS_PER_LINE)) begin
      // The W burst finishes after its AW, so the release timing is known
      u_wdone_cycle[aw_q_uid[0]] = cycle;
    end
    complete_writes();

    if (m_bvalid && m_bready) begin
      last_progress = cycle;
      id = int'(m_bid);
      if (!o_busy[id] || !wr_pend[id]) begin
        fail($sformatf("test bug: B for idle AWID %0d", id));
      end else begin
        uid = o_uid[id];
        for (int o = 0; o < NUM_OWT; o++) begin
          if (o_busy[o] && wr_pend[o] && (o_seq[o] < o_seq[id])) begin
            cov_b_reorder++;
            break;
          end
        end
        if (is_err(m_bresp)) begin
          cov_b_err++;
          wb_log_line.push_back(u_line[uid]);
          wb_log_cycle.push_back(cycle);
        end
        u_state[uid] = 2;
        foreach (pend_writes[k]) begin
          if (pend_writes[k] == uid) begin
            pend_writes.delete(k);
            break;
          end
        end
        o_busy[id]  = 1'b0;
        wr_pend[id] = 1'b0;
      end
      b_pres = 1'b0;
    end
  endtask

  // Bounded service of the two fill sources while the stream phase runs
  task automatic check_service();
    int start;
    int uid;
    for (int x = 0; x < NUM_MSHRS; x++) begin
      if (!m_valid[x] || !m_bounded[x] || m_late[x] || (m_fill_out[x] == BEATS_PER_LINE)) continue;
      if (m_fwd[x]) begin
        uid = m_fwd_uid[x];
        if (!m_fetched[x] || (u_done_cycle[uid] < 0)) continue;
        start = (m_fetch_cycle[x] > u_done_cycle[uid]) ? m_fetch_cycle[x] : u_done_cycle[uid];
        if (cycle - start > max_fwd_wait) max_fwd_wait = cycle - start;
        if (cycle - start > FILL_SERVICE_BOUND) begin
          fail($sformatf("forward to MSHR %0d waited %0d cycles for the fill port", x, cycle - start
               ));
          m_late[x] = 1'b1;
        end
      end else begin
        for (int b = m_fill_out[x]; b < BEATS_PER_LINE; b++) begin
          if (m_r_present[x][b] < 0) continue;
          start = m_r_present[x][b];
          if (cycle - start > max_r_wait) max_r_wait = cycle - start;
          if (cycle - start > FILL_SERVICE_BOUND) begin
            fail($sformatf(
                 "memory beat %0d of MSHR %0d waited %0d cycles for the fill port",
                 b,
                 x,
                 cycle - start
                 ));
            m_late[x] = 1'b1;
          end
        end
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      check_state();
      mon_around_load();
      mon_append();
      mon_tag_pipe();
      mon_fetch();
      mon_ar();
      mon_r();
      mon_fill_in();
      mon_fill_op();
      mon_replay();
      mon_responses();
      mon_wbb_wr();
      mon_write_channels();
      if (bounded) check_service();
      if (model_busy() && (cycle - last_progress > STALL_CYCLES)) begin
        fail($sformatf("no progress for %0d cycles: %s", STALL_CYCLES, outstanding()));
        last_progress = cycle;
      end
      if (cycle > TIMEOUT_CYCLES) begin
        fail("cycle limit reached");
        $finish;
      end
    end
  end

  // Test sequence

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  function automatic string outstanding();
    string text;
    int    n;
    n = 0;
    for (int i = 0; i < NUM_MSHRS; i++) n += int'(m_valid[i]);
    text = $sformatf("%0d MSHRs, %0d writes, %0d directed operations", n, pend_writes.size(),
                     directed.size());
    if (pend_writes.size() != 0) begin
      text = {
        text,
        $sformatf(
            "; oldest write is line %h in state %0d with %0d of %0d beats read out",
            u_line[pend_writes[0]],
            u_state[pend_writes[0]],
            u_written[pend_writes[0]],
            BEATS_PER_LINE
        )
      };
    end
    return text;
  endfunction

  task automatic drain(string what);
    int start;
    issue_en = 1'b0;
    start    = cycle;
    while (model_busy() && (cycle - start < DRAIN_CYCLES)) @(posedge clk);
    if (model_busy()) begin
      fail($sformatf("%s: work outstanding after %0d cycles: %s", what, DRAIN_CYCLES, outstanding()
           ));
    end
    wait_cycles(4);
    if ((mshr_valid != '0) || (wbb_valid != '0) || (owt_valid != '0)) begin
      fail($sformatf(
           "%s: entries left after the drain (MSHR %h, WBB %h, OWT %h)",
           what,
           mshr_valid,
           wbb_valid,
           owt_valid
           ));
    end
    last_progress = cycle;
  endtask

  task automatic set_defaults();
    p_issue        = 60;
    p_fill_ready   = 70;
    p_replay_ready = 60;
    p_arready      = 70;
    p_rvalid       = 70;
    p_awready      = 70;
    p_wready       = 70;
    p_bvalid       = 70;
    mem_lat_min    = 4;
    mem_lat_max    = 40;
    p_rerr         = 5;
    p_berr         = 5;
    p_exokay       = 10;
    p_poison       = 5;
    p_victim       = 50;
    readout_max    = 30;
    aw_stall       = 1'b0;
    stream_mode    = 1'b0;
    bounded        = 1'b0;
    set_base       = 0;
    set_count      = 8;
    tag_base       = 1;
    tag_count      = 4;
    p_append       = 0;
    p_rearm_alloc  = 70;
    w_read_miss    = 30;
    w_read_bypass  = 15;
    p_replay_around = 0;
  endtask

  task automatic random_phase(string name, int cycles);
    int start;
    issue_en = 1'b1;
    start    = cycle;
    while (cycle - start < cycles) begin
      // Long AW stalls now and then, so writes of one line pile up behind each other
      if (!aw_stall && chance(1)) aw_stall = 1'b1;
      else if (aw_stall && ($urandom_range(39) == 0)) aw_stall = 1'b0;
      @(posedge clk);
    end
    aw_stall = 1'b0;
    drain(name);
  endtask

  function automatic void push_op(kind_e kind, hs_line_t line, hs_line_t victim, int readout_delay);
    op_t op;
    op = empty_op();
    op.kind = kind;
    op.req = make_req((kind == K_READ_MISS) || (kind == K_READ_BYPASS) ? OP_READ : OP_WRITE, line);
    op.readout_delay = readout_delay;
    if (kind == K_WRITE_FULL) begin
      op.req.full_line = 1'b1;
      op.wbb_alloc     = 1'b1;
      op.wbb_line      = victim;
    end else if (kind == K_WRITE_AROUND) begin
      op.wbb_alloc = 1'b1;
      op.wbb_line  = line;
      op.around    = 1'b1;
      op.strb      = around_strobes();
    end else if (victim != line) begin
      op.wbb_alloc = 1'b1;
      op.wbb_line  = victim;
    end
    directed.push_back(op);
  endfunction

  task automatic wait_directed(int limit = 2000);
    int start;
    start = cycle;
    while ((directed.size() != 0) && (cycle - start < limit)) @(posedge clk);
    wait_cycles(6);
  endtask

  // Two writes of one line: the second may be a write-around or another
  // victim, and the first may be waiting for its readout, for room in the AW
  // queue, or for AWREADY
  task automatic order_phase();
    hs_line_t x;
    hs_line_t other;
    for (int round = 0; round < 8; round++) begin
      x        = make_line(50 + round, 16 + 2 * round);
      other    = make_line(60 + round, 16 + 2 * round);
      aw_stall = 1'b1;
      case (round % 4)
        0: begin
          // First waits in the WBB behind two AWs held by AWREADY, second is a write-around
          push_op(K_WRITE_FULL, make_line(70, 16 + 2 * round), make_line(71, 16 + 2 * round), 0);
          push_op(K_WRITE_FULL, make_line(72, 17 + 2 * round), make_line(73, 17 + 2 * round), 0);
          wait_directed();
          wait_cycles(10);
          push_op(K_WRITE_FULL, other, x, 0);
          wait_directed();
          wait_cycles(10);
          push_op(K_WRITE_AROUND, x, x, 0);
          wait_directed();
        end
        1: begin
          // First's readout is still pending when the write-around commits
          push_op(K_WRITE_FULL, other, x, 40);
          push_op(K_WRITE_AROUND, x, x, 0);
          wait_directed();
        end
        2: begin
          // First's AW has gone to the AW queue, held by AWREADY; second is a victim
          push_op(K_WRITE_FULL, other, x, 0);
          wait_directed();
          wait_cycles(10);
          push_op(K_WRITE_FULL, make_line(74, 16 + 2 * round), x, 0);
          wait_directed();
        end
        default: begin
          // Second victim while the first's readout is pending, then a forward of it
          push_op(K_WRITE_FULL, other, x, 30);
          push_op(K_WRITE_FULL, make_line(75, 16 + 2 * round), x, 5);
          wait_directed();
          push_op(K_READ_MISS, x, x, 0);
          wait_directed();
        end
      endcase
      wait_cycles(60);
      aw_stall = 1'b0;
      drain("order");
    end
  endtask

  // Memory R beats and forwards compete for the fill port with the data array
  // taking every beat
  task automatic stream_phase(int round);
    hs_line_t line;
    set_defaults();
    p_fill_ready = 100;
    p_arready    = 100;
    p_rvalid     = 100;
    p_wready     = 100;
    p_rerr       = 0;
    p_poison     = 0;
    p_issue      = 100;
    mem_lat_min  = 6;
    mem_lat_max  = 10;
    readout_max  = 0;
    aw_stall     = 1'b1;
    fwd_lines.delete();
    for (int i = 0; i < 12; i++) begin
      line = make_line(300 + round, 64 + i);
      fwd_lines.push_back(line);
      push_op(K_WRITE_FULL, make_line(400 + round, 64 + i), line, 0);
    end
    wait_directed();
    wait_cycles(20);
    stream_mode = 1'b1;
    bounded     = 1'b1;
    issue_en    = 1'b1;
    wait_cycles(500);
    issue_en = 1'b0;
    while (mshr_any()) @(posedge clk);
    bounded     = 1'b0;
    stream_mode = 1'b0;
    aw_stall    = 1'b0;
    drain("stream");
  endtask

  // Every index is offered exactly once until all are reserved, then offers
  // return when they are given back
  task automatic sweep_reservations();
    swept.delete();
    swept_q.delete();
    take_all_mode = 1;
    wait_cycles(3 * NUM_MSHRS);
    take_all_mode = 0;
    wait_cycles(4);
    if (swept_q.size() != NUM_MSHRS)
      fail($sformatf("%0d MSHRs offered, expected %0d", swept_q.size(), NUM_MSHRS));
    if (mshr_rsv_valid != '0) fail("MSHR offered with every entry reserved");
    take_all_mode = 3;
    while (swept_q.size() != 0) @(posedge clk);
    take_all_mode = 0;
    wait_cycles(4);
    if (mshr_rsv_valid != '1) fail("MSHR offers missing after every entry was returned");

    swept.delete();
    take_all_mode = 2;
    wait_cycles(3 * NUM_WBB);
    take_all_mode = 0;
    wait_cycles(4);
    if (swept_q.size() != NUM_WBB)
      fail($sformatf("%0d WBB entries offered, expected %0d", swept_q.size(), NUM_WBB));
    if (wbb_rsv_valid != '0) fail("WBB entry offered with every entry reserved");
    take_all_mode = 4;
    while (swept_q.size() != 0) @(posedge clk);
    take_all_mode = 0;
    wait_cycles(4);
    if (wbb_rsv_valid != '1) fail("WBB offers missing after every entry was returned");
  endtask

  task automatic reset_mid_traffic();
    set_defaults();
    issue_en = 1'b1;
    wait_cycles(700);
    @(negedge clk);
    rst_n    = 1'b0;
    issue_en = 1'b0;
    wait_cycles(3);
    model_reset();
    @(negedge clk);
    rst_n = 1'b1;
    last_progress = cycle;
    random_phase("after reset", 1500);
  endtask

  function automatic int mshr_of(hs_line_t line);
    for (int i = 0; i < NUM_MSHRS; i++) begin
      if (m_valid[i] && (m_line[i] == line)) return i;
    end
    return -1;
  endfunction

  task automatic wait_free(int x, int limit);
    int start;
    start = cycle;
    while (m_valid[x] && (cycle - start < limit)) @(posedge clk);
  endtask

  // Replay port: one list alone, then two lists side by side, while
  // appends keep landing on them. Every replay is taken and the same-set
  // hold is lifted, so each list must keep the port's own rate.
  task automatic port_phase();
    hs_line_t line  [2];
    int       x     [2];
    int       lists;
    set_defaults();
    p_replay_ready  = 100;
    replay_set_hold = 1'b0;
    p_rerr          = 0;
    p_poison        = 0;
    p_fill_ready    = 100;
    mem_lat_min     = 30;
    mem_lat_max     = 40;
    for (int round = 0; round < 24; round++) begin
      lists     = 1 + (round % 2);
      p_app_dir = 30 + 10 * (round % 6);
      port_mode = 1'b1;
      for (int i = 0; i < lists; i++) begin
        line[i] = make_line(90 + round, 32 + 2 * i + (round % 4) / 2);
        push_op(K_READ_MISS, line[i], line[i], 0);
      end
      wait_directed();
      for (int i = 0; i < lists; i++) begin
        x[i] = mshr_of(line[i]);
        if (x[i] < 0) fail($sformatf("port phase: no MSHR for line %h", line[i]));
        else app_left[x[i]] = 8 + $urandom_range(12);
      end
      for (int i = 0; i < lists; i++) begin
        if (x[i] >= 0) wait_free(x[i], 2000);
      end
      port_mode = 1'b0;
      drain("replay port");
    end
    replay_set_hold = 1'b1;
    p_app_dir       = 50;
  endtask

  // A replay held by a write of its line gives way. MSHR A waits for a B
  // response that memory holds back, while the lists of three other MSHRs
  // must replay completely. Even rounds hold a re-arm behind A's own
  // write-around, odd rounds hold replays into the way behind the writeback
  // of a dirty victim that A's fill was forwarded from. In rounds 5 and 7
  // that writeback's AW waits behind two others until A's list is
  // replaying, so the hold starts while later targets of A are in the port.
  task automatic giveway_phase();
    hs_line_t held;
    hs_line_t other;
    int       a;
    int       x        [3];
    int       start;
    int       declined;
    bit       pending;
    for (int round = 0; round < 8; round++) begin
      set_defaults();
      p_rerr         = 0;
      p_berr         = 0;
      p_poison       = 0;
      p_rearm_alloc  = 0;
      p_rearm_fail   = 0;
      p_replay_ready = 100;
      mem_lat_min    = 40;
      mem_lat_max    = 60;
      held           = make_line(120 + round, 40 + 2 * (round % 4));
      hold_b_line    = held;
      hold_b_until   = cycle + 100000;
      declined       = cov_declined;
      if (round % 2 == 0) begin
        push_op(K_READ_BYPASS, held, held, 0);
        wait_directed();
        a = mshr_of(held);
        if (a < 0) begin
          fail("give-way phase: no MSHR for the held line");
          continue;
        end
        dir_app_mshr.push_back(a);
        dir_app_op.push_back(OP_WRITE);
        for (int i = 0; i < 3; i++) begin
          dir_app_mshr.push_back(a);
          dir_app_op.push_back(OP_READ);
        end
      end else begin
        other = make_line(130 + round, 40 + 2 * (round % 4));
        if (round >= 4) begin
          aw_stall = 1'b1;
          push_op(K_WRITE_FULL, make_line(160 + round, 50), make_line(161 + round, 50), 0);
          push_op(K_WRITE_FULL, make_line(162 + round, 53), make_line(163 + round, 53), 0);
          wait_directed();
          wait_cycles(10);
        end
        push_op(K_WRITE_FULL, other, held, (round >= 4) ? 0 : 40);
        push_op(K_READ_MISS, held, held, 0);
        wait_directed();
        a = mshr_of(held);
        if (a < 0) begin
          fail("give-way phase: no MSHR for the held line");
          aw_stall = 1'b0;
          continue;
        end
        app_left[a] = 30;
        if (round >= 4) begin
          // Let the writeback go once A has replayed a few targets
          start = cov_merged;
          while (m_valid[a] && (cov_merged < start + 3 + $urandom_range(
              3
          )) && (cycle - m_alloc_cycle[a] < 400))
          @(posedge clk);
          aw_stall = 1'b0;
        end
      end

      wait_cycles(40 + $urandom_range(40));
      for (int i = 0; i < 3; i++) begin
        push_op(K_READ_MISS, make_line(140 + round, 44 + 2 * i + (round % 2)), make_line(
                140 + round, 44 + 2 * i + (round % 2)), 0);
      end
      wait_directed();
      for (int i = 0; i < 3; i++) begin
        x[i] = mshr_of(make_line(140 + round, 44 + 2 * i + (round % 2)));
        if (x[i] >= 0) app_left[x[i]] = 6;
      end

      // The other lists finish while the held line's write is outstanding
      start = cycle;
      for (int i = 0; i < 3; i++) begin
        if (x[i] >= 0) wait_free(x[i], 1500);
      end
      // A round that delays the writeback checks A only when the hold began
      // while A still had targets, which the phase's coverage requires overall
      pending = m_valid[a] && (hold_b_until > cycle);
      if ((round >= 4) && (cov_declined == declined)) pending = 1'b1;
      for (int i = 0; i < 3; i++) begin
        if ((x[i] >= 0) && m_valid[x[i]])
          fail($sformatf(
               "give-way round %0d: MSHR %0d still has targets after %0d cycles",
               round,
               x[i],
               cycle - start
               ));
      end
      if (!pending) fail($sformatf("give-way round %0d: held MSHR %0d finished early", round, a));
      if ((cov_declined == declined) && (round < 4))
        fail($sformatf("give-way round %0d: no replay was reported waiting", round));

      // Memory answers, and the held MSHR finishes its list in order
      hold_b_until = cycle;
      wait_free(a, 3000);
      drain("give way");
    end
    p_rearm_fail = 5;
  endtask

  // Reads served from a bypassed fill whose second beat fails
  task automatic serve_cancel_phase();
    hs_line_t line;
    int       x;
    set_defaults();
    mem_lat_min = 40;
    mem_lat_max = 60;
    for (int round = 0; round < 4; round++) begin
      line            = make_line(150 + round, 48 + round);
      force_rerr_kind = 2;
      push_op(K_READ_BYPASS, line, line, 0);
      wait_directed();
      x = mshr_of(line);
      if (x < 0) begin
        fail("serve-cancel phase: no MSHR for the line");
      end else begin
        for (int i = 0; i < 2; i++) begin
          dir_app_mshr.push_back(x);
          dir_app_op.push_back(OP_READ);
        end
        wait_free(x, 2000);
      end
      force_rerr_kind = -1;
      drain("serve cancel");
    end
  endtask

  // Write replays into the way written around while the MSHR's list is
  // still replaying. A partial write miss replays its primary first, and the
  // first target behind it can load into the replay register in the cycle
  // the primary commits, unless the other list takes the port first. Read misses take write appends whose replays are written around.
  // The append rate and the number of lists move the load against the commit.
  task automatic around_replay_phase();
    hs_line_t line [2];
    int       x    [2];
    int       lists;
    for (int round = 0; round < 24; round++) begin
      set_defaults();
      p_rerr          = 0;
      p_poison        = 0;
      p_replay_around = 30 + 10 * (round % 5);
      p_replay_ready  = (round % 3 == 0) ? 100 : 70;
      p_app_dir       = 30 + 10 * (round % 6);
      mem_lat_min     = 30;
      mem_lat_max     = 60;
      lists           = 1 + (round % 2);
      for (int i = 0; i < lists; i++) begin
        line[i] = make_line(170 + round, 60 + i + 2 * ((round / 2) % 2));
        push_op((round % 4 == 3) ? K_READ_MISS : K_WRITE_PARTIAL, line[i], line[i], 0);
      end
      wait_directed();
      for (int i = 0; i < lists; i++) begin
        x[i] = mshr_of(line[i]);
        if (x[i] < 0) begin
          fail($sformatf("write-around replay phase: no MSHR for line %h", line[i]));
        end else begin
          app_left[x[i]] = 3 + $urandom_range(6);
          for (int k = 0; k < 2; k++) begin
            dir_app_mshr.push_back(x[i]);
            dir_app_op.push_back(OP_WRITE);
          end
        end
      end
      for (int i = 0; i < lists; i++) begin
        if (x[i] >= 0) wait_free(x[i], 4000);
      end
      dir_app_mshr.delete();
      dir_app_op.delete();
      drain("write-around replays");
    end
  endtask

  function automatic void require(string what, int count);
    if (count == 0) fail($sformatf("never seen: %s", what));
  endfunction

  initial begin
    int unsigned seed;
    seed = 1;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    model_reset();
    set_defaults();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(4);

    random_phase("random", 6000);

    set_defaults();
    p_rerr   = 30;
    p_berr   = 25;
    p_poison = 25;
    random_phase("errors", 4000);

    // Merging: appends to live MSHRs, with fills that serve reads, fail and re-arm
    set_defaults();
    p_append      = 40;
    w_read_bypass = 40;
    random_phase("merging", 6000);

    set_defaults();
    p_append      = 50;
    w_read_bypass = 80;
    p_rerr        = 30;
    p_poison      = 25;
    mem_lat_min   = 30;
    mem_lat_max   = 90;
    random_phase("merging with errors", 4000);

    // Rare appends, so that some land in the cycle their MSHR would free
    set_defaults();
    p_append      = 4;
    w_read_bypass = 40;
    mem_lat_max   = 12;
    random_phase("late appends", 4000);

    set_defaults();
    p_append       = 70;
    p_replay_ready = 25;
    p_rearm_alloc  = 40;
    mem_lat_min    = 60;
    mem_lat_max    = 150;
    random_phase("full target lists", 4000);

    port_phase();
    giveway_phase();
    serve_cancel_phase();

    set_defaults();
    p_arready = 100;
    probe     = 1'b1;
    for (int i = 0; i < 4; i++) begin
      push_op(K_READ_MISS, make_line(40 + i, 8 + i), make_line(40 + i, 8 + i), 0);
      wait_directed();
      drain("idle fetch");
    end
    probe = 1'b0;

    set_defaults();
    order_phase();

    for (int round = 0; round < 6; round++) stream_phase(round);

    set_defaults();
    p_fill_ready = 30;
    p_arready    = 30;
    p_rvalid     = 30;
    p_awready    = 30;
    p_wready     = 30;
    p_bvalid     = 30;
    readout_max  = 80;
    tag_count    = 3;
    set_count    = 4;
    random_phase("backpressure", 5000);

    set_defaults();
    sweep_reservations();
    reset_mid_traffic();
    sweep_reservations();

    around_replay_phase();

    require("memory fetch", cov_fetch_mem);
    require("forward", cov_fwd);
    require("forward waiting for its readout", cov_fwd_wait);
    require("forward of a poisoned entry", cov_fwd_poison);
    require("fill error on the first beat", cov_fill_err_first);
    require("fill error on the second beat only", cov_fill_err_second);
    require("fill error of a partial write", cov_fill_err_write);
    require("fill error of a bypass", cov_fill_err_bypass);
    require("write replay", cov_replay_write);
    require("invalidate after a fill error", cov_inval);
    require("dirty victim writeback", cov_wb_victim);
    require("write-around", cov_wb_around);
    require("poisoned writeback", cov_wb_poison);
    require("second write of a line behind an unsent one", cov_dep_unsent);
    require("second write of a line behind an outstanding one", cov_dep_owt);
    require("write-around behind a dirty victim", cov_around_after_victim);
    require("writeback error", cov_b_err);
    require("R reordered across IDs", cov_r_reorder);
    require("B reordered across IDs", cov_b_reorder);
    require("pin returned at commit", cov_pin_unpin);
    require("idle fetch", cov_probe);
    require("append", cov_append);
    require("append refused by a full list", cov_append_full);
    require("append that keeps an MSHR from freeing", cov_append_at_step);
    require("replay into the filled way", cov_merged);
    require("served read", cov_served);
    require("copy of a fill beat for a served read", cov_copy);
    require("served reads cancelled by a failing second beat", cov_serve_cancel);
    require("error completion", cov_error_done);
    require("re-arm", cov_rearm);
    require("re-arm that fetches again", cov_rearm_fetch);
    require("re-arm by a full-line write", cov_rearm_full);
    require("re-arm written around", cov_rearm_around);
    require("re-arm that fails on a tag error", cov_rearm_failed);
    require("atomic target", cov_atomic_target);
    require("atomic replay after its re-arm's fill", cov_replay_atomic);
    require("replay reported waiting", cov_declined);
    require("list target reported waiting", cov_decline_list);
    require("replay offered again after waiting", cov_reoffered);
    require("list reported waiting while it was replaying", cov_decline_streaming);
    require("one list's targets two cycles apart", cov_back_to_back);
    require("two lists alternating", cov_alternate);
    require("append in the pick cycle of its MSHR", cov_append_at_pick);
    require("append in the issue cycle of its MSHR", cov_append_at_pop);
    require("replay held by its kept WBB or OWT entries", cov_replay_hold);
    require("write replay into the way written around", cov_around_replay);
    require("target loaded in the commit cycle of its line's write-around", cov_around_at_load);
    require("target waiting in the port while its line is written around", cov_around_held);

    $display("cycles %0d, memory fetches %0d, forwards %0d (%0d waited for readout)", cycle,
             cov_fetch_mem, cov_fwd, cov_fwd_wait);
    $display("write replays %0d, invalidates %0d", cov_replay_write, cov_inval);
    $display(
        "merging: %0d appends, %0d replays into the way, %0d served (%0d copies), %0d error completions",
        cov_append, cov_merged, cov_served, cov_copy, cov_error_done);
    $display(
        "replay port: %0d reported waiting (%0d list targets, %0d while replaying), %0d offered again",
        cov_declined, cov_decline_list, cov_decline_streaming, cov_reoffered);
    $display(
        "replay port: %0d list targets two cycles apart, %0d alternating, appends %0d at pick, %0d at issue",
        cov_back_to_back, cov_alternate, cov_append_at_pick, cov_append_at_pop);
    $display("re-arms: %0d, %0d fetching, %0d full-line, %0d written around", cov_rearm,
             cov_rearm_fetch, cov_rearm_full, cov_rearm_around);
    $display(
        "write replays written around: %0d, %0d in the load cycle of a target, %0d over a waiting one",
        cov_around_replay, cov_around_at_load, cov_around_held);
    $display("writebacks: %0d victims, %0d write-arounds, %0d poisoned", cov_wb_victim,
             cov_wb_around, cov_wb_poison);
    $display("second writes of a line: %0d behind the WBB, %0d behind the OWT", cov_dep_unsent,
             cov_dep_owt);
    $display("fill errors: %0d on the first beat, %0d on the second only", cov_fill_err_first,
             cov_fill_err_second);
    $display("longest fill port wait: forward %0d, memory %0d cycles (bound %0d)", max_fwd_wait,
             max_r_wait, FILL_SERVICE_BOUND);
    if (errors != 0) begin
      $error("TEST FAILED: %0d errors", errors);
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
