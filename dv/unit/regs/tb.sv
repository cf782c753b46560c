// Register file unit test, checked against the C register header

module tb;
  timeunit 1ns; timeprecision 1ps;
  import hs_pkg::*;

  `include "hs_llc_regs_hdr.svh"

  localparam realtime CLK_PERIOD = 2.6ns;

  logic                            clk;
  logic                            rst_n;
  logic                            psel;
  logic                            penable;
  logic                            pwrite;
  logic        [   APB_ADDR_W-1:0] paddr;
  logic        [   APB_DATA_W-1:0] pwdata;
  logic        [ APB_DATA_W/8-1:0] pstrb;
  logic                            pready;
  logic        [   APB_DATA_W-1:0] prdata;
  logic                            pslverr;
  hs_cfg_t                         cfg;
  logic                            drain_req;
  logic                            drain_idle;
  logic                            reseed;
  logic                            score_clear;
  int unsigned                     reseed_pulses;
  int unsigned                     clear_pulses;
  logic                            idle_enable;
  logic                            init_done;
  logic        [NUM_TAG_BANKS-1:0] commit_valid;
  hs_commit_t  [NUM_TAG_BANKS-1:0] commit;
  logic        [    ERR_PORTS-1:0] err_valid;
  hs_err_evt_t [    ERR_PORTS-1:0] err;
  logic                            irq;
  logic                            maint_start;
  hs_maint_cmd_t                   maint_cmd;
  logic                            maint_done;
  logic                            maint_error;
  int unsigned                     maint_starts;

  int                              failures;

  hs_regs u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .psel_i          (psel),
      .penable_i       (penable),
      .pwrite_i        (pwrite),
      .paddr_i         (paddr),
      .pwdata_i        (pwdata),
      .pstrb_i         (pstrb),
      .pprot_i         (3'b000),
      .pready_o        (pready),
      .prdata_o        (prdata),
      .pslverr_o       (pslverr),
      .cfg_o           (cfg),
      .cfg_drain_req_o (drain_req),
      .cfg_drain_idle_i(drain_idle),
      .reseed_o        (reseed),
      .score_clear_o   (score_clear),
      .init_done_i     (init_done),
      .commit_valid_i  (commit_valid),
      .commit_i        (commit),
      .err_valid_i     (err_valid),
      .err_i           (err),
      .maint_start_o   (maint_start),
      .maint_cmd_o     (maint_cmd),
      .maint_done_i    (maint_done),
      .maint_error_i   (maint_error),
      .irq_o           (irq)
  );

  // The pipeline stand-in reports idle whenever the test allows it
  assign drain_idle = drain_req && idle_enable;

  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD / 2) clk = ~clk;
  end

  // Re-seed and score-clear requests, each one cycle long
  always @(posedge clk) begin
    if (rst_n && maint_start === 1'b1) maint_starts++;
    if (rst_n && reseed === 1'b1) reseed_pulses++;
    if (rst_n && score_clear === 1'b1) clear_pulses++;
  end

  // Checking
  task automatic check(string what, logic [31:0] got, logic [31:0] expected);
    if (got !== expected) begin
      $error("%s: got 0x%08h, expected 0x%08h", what, got, expected);
      failures++;
    end
  endtask

  // APB transfers, driven on the falling edge
  task automatic apb_setup(input logic write, input logic [APB_ADDR_W-1:0] addr,
                           input logic [31:0] data, input logic [3:0] strb);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    pstrb   = write ? strb : 4'b0;
  endtask

  task automatic apb_access(input logic write, input logic [APB_ADDR_W-1:0] addr,
                            input logic [31:0] data, input logic [3:0] strb,
                            output logic [31:0] rdata, output logic slverr);
    apb_setup(write, addr, data, strb);
    @(negedge clk);
    penable = 1'b1;
    if (pready !== 1'b1) begin
      $error("PREADY low in the access phase");
      failures++;
    end
    rdata  = prdata;
    slverr = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  task automatic write_reg(logic [APB_ADDR_W-1:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    logic [31:0] unused_data;
    logic        slverr;
    apb_access(1'b1, addr, data, strb, unused_data, slverr);
    check($sformatf("PSLVERR of write 0x%03h", addr), 32'(slverr), 32'd0);
  endtask

  task automatic read_reg(logic [APB_ADDR_W-1:0] addr, output logic [31:0] data);
    logic slverr;
    apb_access(1'b0, addr, '0, '0, data, slverr);
    check($sformatf("PSLVERR of read 0x%03h", addr), 32'(slverr), 32'd0);
  endtask

  task automatic expect_reg(logic [APB_ADDR_W-1:0] addr, logic [31:0] expected);
    logic [31:0] data;
    read_reg(addr, data);
    check($sformatf("register 0x%03h", addr), data, expected);
  endtask

  task automatic expect_slverr(logic write, logic [APB_ADDR_W-1:0] addr);
    logic [31:0] data;
    logic        slverr;
    apb_access(write, addr, 32'hFFFF_FFFF, 4'hF, data, slverr);
    check($sformatf("PSLVERR at 0x%03h", addr), 32'(slverr), 32'd1);
    check($sformatf("read data at 0x%03h", addr), data, 32'd0);
  endtask

  task automatic wait_drain();
    @(negedge clk);
    idle_enable = 1'b1;
    do @(negedge clk); while (drain_req);
    @(negedge clk);
    idle_enable = 1'b0;
  endtask

  task automatic do_reset();
    #(CLK_PERIOD / 3);
    rst_n = 1'b0;
    #(CLK_PERIOD * 2);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Commit record stimulus
  function automatic hs_commit_t make_commit(hs_op_e op, logic predicted, hs_outcome_e outcome,
                                             logic victim_dirty, hs_resp_e resp);
    hs_commit_t rec;
    rec              = '0;
    rec.op           = op;
    rec.predicted    = predicted;
    rec.outcome      = outcome;
    rec.victim_valid = victim_dirty;
    rec.victim_dirty = victim_dirty;
    rec.resp         = resp;
    return rec;
  endfunction

  task automatic drive_commit(hs_commit_t bank0, logic valid0, hs_commit_t bank1, logic valid1);
    @(negedge clk);
    commit_valid = {valid1, valid0};
    commit[0]    = bank0;
    commit[1]    = bank1;
    @(negedge clk);
    commit_valid = '0;
  endtask

  function automatic logic [APB_ADDR_W-1:0] policy_reg(int unsigned policy, logic [31:0] offset);
    return APB_ADDR_W'(offset + policy * H_POLICY_STRIDE);
  endfunction

  function automatic logic [31:0] sext13(hs_yout_t value);
    return 32'(signed'(value));
  endfunction

  // Leader count fields, and their reset values in each build
  function automatic logic [31:0] leader_field(logic [31:0] data);
    return (data[11:0] > NUM_SETS) ? NUM_SETS : 32'(data[11:0]);
  endfunction

`ifdef HS_CFG_FORMAL
  localparam logic [31:0] LEADERS_RESET_VALUE = 32'd2;
  localparam logic [31:0] LEADERS_MIN_RESET_VALUE = 32'd1;
`else
  localparam logic [31:0] LEADERS_RESET_VALUE = H_LEADERS_RESET;
  localparam logic [31:0] LEADERS_MIN_RESET_VALUE = H_LEADERS_MIN_RESET;
`endif

  // Reset values of every register
  task automatic check_reset_values();
    logic [31:0] feat_reset[H_POL_FEATURES];
    logic [31:0] pi_hit_reset[4];
    logic [31:0] pi_ins_reset[3];
    logic [31:0] sample_reset[H_MAX_POLICIES];
    feat_reset = '{
        H_FEAT0_RESET,
        H_FEAT1_RESET,
        H_FEAT2_RESET,
        H_FEAT3_RESET,
        H_FEAT4_RESET,
        H_FEAT5_RESET,
        H_FEAT6_RESET,
        H_FEAT7_RESET,
        H_FEAT8_RESET,
        H_FEAT9_RESET
    };
    pi_hit_reset = '{H_PI_HIT0_RESET, H_PI_HIT1_RESET, H_PI_HIT2_RESET, H_PI_HIT3_RESET};
    pi_ins_reset = '{H_PI_INS0_RESET, H_PI_INS1_RESET, H_PI_INS2_RESET};
    sample_reset = '{
        H_SAMPLE_OFFSET0_RESET,
        H_SAMPLE_OFFSET1_RESET,
        H_SAMPLE_OFFSET2_RESET,
        H_SAMPLE_OFFSET3_RESET
    };

    expect_reg(APB_ADDR_W'(H_ID), H_ID_RESET);
    expect_reg(APB_ADDR_W'(H_VERSION), H_VERSION_RESET);
`ifndef HS_CFG_PNR
`ifndef HS_CFG_FORMAL
    expect_reg(APB_ADDR_W'(H_BUILD), H_BUILD_RESET);
    for (int p = 0; p < H_MAX_POLICIES; p++) begin
      expect_reg(APB_ADDR_W'(H_LEADERS_0 + 4 * p), p < NUM_POLICIES ? H_LEADERS_RESET : 0);
    end
    expect_reg(APB_ADDR_W'(H_LEADERS_MIN), H_LEADERS_MIN_RESET);
`endif
`endif
    expect_reg(APB_ADDR_W'(H_CTRL), H_CTRL_RESET);
    expect_reg(APB_ADDR_W'(H_STEAL_THRESHOLD), H_STEAL_THRESHOLD_RESET);
    expect_reg(APB_ADDR_W'(H_STATUS), init_done ? H_STATUS_INIT_DONE : 0);
    expect_reg(APB_ADDR_W'(H_EPOCH), H_EPOCH_RESET);
    expect_reg(APB_ADDR_W'(H_IRQ_STATUS), H_IRQ_STATUS_RESET);
    expect_reg(APB_ADDR_W'(H_IRQ_ENABLE), H_IRQ_ENABLE_RESET);
    expect_reg(APB_ADDR_W'(H_CNT_CLEAR), 0);
    expect_reg(APB_ADDR_W'(H_ERR_COUNT), 0);
    expect_reg(APB_ADDR_W'(H_ERR_STATUS), 0);
    expect_reg(APB_ADDR_W'(H_ERR_INFO), 0);
    expect_reg(APB_ADDR_W'(H_ERR_ADDR_LO), 0);
    expect_reg(APB_ADDR_W'(H_ERR_ADDR_HI), 0);
    for (int unsigned k = 1; k <= ERR_KINDS; k++) begin
      expect_reg(APB_ADDR_W'(H_ERR_KIND_COUNT_0 + 4 * k), 0);
    end
    expect_reg(APB_ADDR_W'(H_MAINT_CTRL), H_MAINT_RESET);
    expect_reg(APB_ADDR_W'(H_MAINT_ADDR_LO), H_MAINT_RESET);
    expect_reg(APB_ADDR_W'(H_MAINT_ADDR_HI), H_MAINT_RESET);
    expect_reg(APB_ADDR_W'(H_MAINT_SETWAY), H_MAINT_RESET);
    expect_reg(APB_ADDR_W'(H_MAINT_STATUS), H_MAINT_RESET);
    for (int n = 0; n < H_PART_COUNT; n++) begin
      expect_reg(APB_ADDR_W'(H_PART_MASK_0 + n * H_PART_MASK_STRIDE),
                 H_PART_MASK_RESET & ((32'd1 << NUM_WAYS) - 1));
    end
    for (int n = 1; n < H_CNT_COUNT; n++) begin
      expect_reg(APB_ADDR_W'(H_CNT_LO_0 + n * H_CNT_STRIDE), 0);
      expect_reg(APB_ADDR_W'(H_CNT_HI_0 + n * H_CNT_STRIDE), 0);
    end

    for (int p = 0; p < H_MAX_POLICIES; p++) begin
      bit built;
      built = (p < NUM_POLICIES);
      for (int f = 0; f < H_POL_FEATURES; f++) begin
        expect_reg(policy_reg(p, H_POL_FEAT_0 + 4 * f), built ? feat_reset[f] : 0);
      end
      expect_reg(policy_reg(p, H_POL_PC_TABLES), built ? H_PC_TABLES_RESET : 0);
      expect_reg(policy_reg(p, H_POL_T_BYPASS), built ? H_T_BYPASS_RESET : 0);
      expect_reg(policy_reg(p, H_POL_T_REVIVE), built ? H_T_REVIVE_RESET : 0);
      expect_reg(policy_reg(p, H_POL_THETA), built ? H_THETA_RESET : 0);
      expect_reg(policy_reg(p, H_POL_F_INSERT), built ? H_F_INSERT_RESET : 0);
      for (int i = 0; i < 4; i++) begin
        expect_reg(policy_reg(p, H_POL_PI_HIT_0 + 4 * i), built ? pi_hit_reset[i] : 0);
      end
      expect_reg(policy_reg(p, H_POL_TAU_HIT), built ? H_TAU_HIT_RESET : 0);
      for (int i = 0; i < 3; i++) begin
        expect_reg(policy_reg(p, H_POL_PI_INS_0 + 4 * i), built ? pi_ins_reset[i] : 0);
      end
      expect_reg(policy_reg(p, H_POL_TAU_INS), built ? H_TAU_INS_RESET : 0);
      expect_reg(policy_reg(p, H_POL_SAMPLE_OFFSET), built ? sample_reset[p] : 0);
    end

    // Live copy after reset, decoded field by field
    check("live force_lru", 32'(cfg.force_lru), H_CTRL_RESET & H_CTRL_FORCE_LRU);
    check("live steal threshold", 32'(cfg.steal_threshold), H_STEAL_THRESHOLD_RESET);
`ifndef HS_CFG_FORMAL
    check("live leader minimum", 32'(cfg.leader_min), H_LEADERS_MIN_RESET);
    for (int p = 0; p < NUM_POLICIES; p++) begin
      check("live leader count", 32'(cfg.leader_reset[p]), H_LEADERS_RESET);
    end
`endif
    check("re-seed after reset", 32'(reseed), 0);
    check("score clear after reset", 32'(score_clear), 0);
    check("live epoch", cfg.epoch, H_EPOCH_RESET);
    for (int n = 0; n < NUM_PARTS; n++) begin
      check("live partition mask", 32'(cfg.part_mask[n]),
            H_PART_MASK_RESET & ((32'd1 << NUM_WAYS) - 1));
    end
    for (int p = 0; p < NUM_POLICIES; p++) begin
      for (int f = 0; f < H_POL_FEATURES; f++) begin
        check("live kind", 32'(cfg.policy[p].feat[f].kind),
              (feat_reset[f] >> H_FEAT_KIND_SHIFT) & 32'h7);
        check("live assoc", 32'(cfg.policy[p].feat[f].assoc),
              (feat_reset[f] >> H_FEAT_ASSOC_SHIFT) & 32'h3F);
        check("live shift", 32'(cfg.policy[p].feat[f].shift),
              (feat_reset[f] >> H_FEAT_SHIFT_SHIFT) & 32'hF);
        check("live hist", 32'(cfg.policy[p].feat[f].hist),
              (feat_reset[f] >> H_FEAT_HIST_SHIFT) & 32'hF);
        check("live xor", 32'(cfg.policy[p].feat[f].xor_pc),
              (feat_reset[f] >> H_FEAT_XOR_SHIFT) & 32'h1);
      end
      check("live pc_tables_en", 32'(cfg.policy[p].pc_tables_en), H_PC_TABLES_RESET);
      check("live t_bypass", sext13(cfg.policy[p].t_bypass), H_T_BYPASS_RESET);
      check("live t_revive", sext13(cfg.policy[p].t_revive), H_T_REVIVE_RESET);
      check("live theta", sext13(cfg.policy[p].theta), H_THETA_RESET);
      check("live f_insert", sext13(cfg.policy[p].f_insert), H_F_INSERT_RESET);
      for (int i = 0; i < 4; i++) begin
        check("live pi_hit", sext13(cfg.policy[p].pi_hit[i]), pi_hit_reset[i]);
      end
      for (int i = 0; i < 3; i++) begin
        check("live pi_ins", sext13(cfg.policy[p].pi_ins[i]), pi_ins_reset[i]);
        check("live tau_hit", 32'(cfg.policy[p].tau_hit[i]),
              (H_TAU_HIT_RESET >> (8 * i)) & H_TAU_MASK);
        check("live tau_ins", 32'(cfg.policy[p].tau_ins[i]),
              (H_TAU_INS_RESET >> (8 * i)) & H_TAU_MASK);
      end
      check("live sample_offset", 32'(cfg.policy[p].sample_offset), sample_reset[p]);
    end
  endtask

  // Shadow registers, drains and the epoch
  task automatic check_drain();
    logic        slverr;
    logic [31:0] epoch;

    read_reg(APB_ADDR_W'(H_EPOCH), epoch);

    // One write, held until the pipeline reports idle
    write_reg(policy_reg(0, H_POL_T_BYPASS), 32'hFFFF_FFFB);
    expect_reg(policy_reg(0, H_POL_T_BYPASS), 32'hFFFF_FFFB);
    expect_reg(APB_ADDR_W'(H_STATUS), H_STATUS_INIT_DONE | H_STATUS_DRAIN);
    repeat (5) @(negedge clk);
    check("drain request", 32'(drain_req), 1);
    check("live t_bypass before the drain", sext13(cfg.policy[0].t_bypass), H_T_BYPASS_RESET);
    wait_drain();
    check("live t_bypass after the drain", sext13(cfg.policy[0].t_bypass), 32'hFFFF_FFFB);
    expect_reg(APB_ADDR_W'(H_EPOCH), epoch + 1);
    expect_reg(APB_ADDR_W'(H_STATUS), H_STATUS_INIT_DONE);

    // Several writes go live together in one epoch
    write_reg(APB_ADDR_W'(H_PART_MASK_0 + 3 * H_PART_MASK_STRIDE), 32'h0000_00F0);
    write_reg(APB_ADDR_W'(H_CTRL), H_CTRL_FORCE_LRU);
    write_reg(policy_reg(0, H_POL_TAU_HIT), 32'h001F_1410);
    check("live force_lru before the drain", 32'(cfg.force_lru), 0);
    wait_drain();
    check("live force_lru", 32'(cfg.force_lru), 1);
    check("live partition mask 3", 32'(cfg.part_mask[3]),
          32'h0000_00F0 & ((32'd1 << NUM_WAYS) - 1));
    check("live tau_hit 1", 32'(cfg.policy[0].tau_hit[0]), 32'd16);
    check("live tau_hit 2", 32'(cfg.policy[0].tau_hit[1]), 32'd20);
    check("live tau_hit 3", 32'(cfg.policy[0].tau_hit[2]), 32'd31);
    expect_reg(APB_ADDR_W'(H_EPOCH), epoch + 2);
    expect_reg(policy_reg(0, H_POL_TAU_HIT), 32'h001F_1410);

    // A write in the cycle of the copy waits for the next drain
    write_reg(policy_reg(0, H_POL_THETA), 32'd10);
    apb_setup(1'b1, policy_reg(0, H_POL_F_INSERT), 32'd5, 4'hF);
    @(negedge clk);
    penable     = 1'b1;
    idle_enable = 1'b1;
    slverr      = pslverr;
    @(negedge clk);
    psel        = 1'b0;
    penable     = 1'b0;
    idle_enable = 1'b0;
    check("PSLVERR of the write in the copy cycle", 32'(slverr), 0);
    check("live theta after the first copy", sext13(cfg.policy[0].theta), 32'd10);
    check("live f_insert after the first copy", sext13(cfg.policy[0].f_insert), H_F_INSERT_RESET);
    check("drain after the first copy", 32'(drain_req), 1);
    expect_reg(APB_ADDR_W'(H_EPOCH), epoch + 3);
    wait_drain();
    check("live f_insert after the second copy", sext13(cfg.policy[0].f_insert), 32'd5);
    expect_reg(APB_ADDR_W'(H_EPOCH), epoch + 4);

    // Byte strobes and the unused feature kind
    write_reg(policy_reg(0, H_POL_FEAT_0), 32'hFFFF_FFFF, 4'b0001);
    expect_reg(policy_reg(0, H_POL_FEAT_0), (H_FEAT0_RESET & 32'hFFFF_FF00) | 32'd5);
    write_reg(policy_reg(0, H_POL_SAMPLE_OFFSET), 32'hFFFF_FFFF);
    expect_reg(policy_reg(0, H_POL_SAMPLE_OFFSET), (32'd1 << SET_W) - 1);
    write_reg(policy_reg(0, H_POL_PI_INS_0 + 8), 32'h0000_1000);
    expect_reg(policy_reg(0, H_POL_PI_INS_0 + 8), 32'hFFFF_F000);
    wait_drain();
    check("live kind 7", 32'(cfg.policy[0].feat[0].kind), 32'(FEAT_BIAS));
    check("live pi_ins 2", sext13(cfg.policy[0].pi_ins[2]), 32'hFFFF_F000);

    // Unbuilt policy blocks ignore writes and start no drain
    for (int p = NUM_POLICIES; p < H_MAX_POLICIES; p++) begin
      write_reg(policy_reg(p, H_POL_THETA), 32'd7);
      expect_reg(policy_reg(p, H_POL_THETA), 0);
      check("drain after an unbuilt policy write", 32'(drain_req), 0);
    end

    // Unmapped and misaligned addresses
    expect_slverr(1'b0, 12'h00C);
    expect_slverr(1'b0, 12'h06C);
    expect_slverr(1'b0, 12'h054);
    expect_slverr(1'b0, APB_ADDR_W'(H_ERR_KIND_COUNT_0 + 4 * (ERR_KINDS + 1)));
    expect_slverr(1'b0, 12'h0E0);
    expect_slverr(1'b0, APB_ADDR_W'(H_CNT_LO_0 + H_CNT_COUNT * H_CNT_STRIDE));
    expect_slverr(1'b0, 12'h200);
    expect_slverr(1'b0, policy_reg(0, H_POL_SAMPLE_OFFSET + 4));
    expect_slverr(1'b0, APB_ADDR_W'(H_CTRL + 1));
    expect_slverr(1'b0, 12'h800);
    expect_slverr(1'b1, policy_reg(0, H_POL_SAMPLE_OFFSET + 4));
    expect_slverr(1'b1, APB_ADDR_W'(policy_reg(0, H_POL_THETA) + 2));
    check("drain after unmapped writes", 32'(drain_req), 0);
    expect_reg(policy_reg(0, H_POL_THETA), 32'd10);

    // Read-only registers ignore writes
    write_reg(APB_ADDR_W'(H_ID), 32'h0);
    expect_reg(APB_ADDR_W'(H_ID), H_ID_RESET);
    write_reg(APB_ADDR_W'(H_EPOCH), 32'h0);
    expect_reg(APB_ADDR_W'(H_EPOCH), epoch + 5);
  endtask

  // Leader counts, minimum, steal threshold and the re-seed request
  task automatic check_leaders();
    int unsigned reseeds;
    int unsigned clears;
    logic [31:0] epoch;
    logic [31:0] saved_min;
    logic [31:0] saved_count;

    reseeds = reseed_pulses;
    clears  = clear_pulses;
    read_reg(APB_ADDR_W'(H_EPOCH), epoch);

    // Counts go live at a drain and ask for no re-seed by themselves
    write_reg(APB_ADDR_W'(H_LEADERS_0 + 4), 32'd100);
    write_reg(APB_ADDR_W'(H_LEADERS_0 + 8), 32'hFFFF_FFFF);
    write_reg(APB_ADDR_W'(H_LEADERS_0 + 12), 32'h0000_0155, 4'b0001);
    expect_reg(APB_ADDR_W'(H_LEADERS_0 + 4), leader_field(32'd100));
    expect_reg(APB_ADDR_W'(H_LEADERS_0 + 8), (NUM_POLICIES > 2) ? NUM_SETS : 0);
    expect_reg(APB_ADDR_W'(H_LEADERS_0 + 12), (NUM_POLICIES > 3) ? leader_field(32'h55) : 0);
    expect_reg(APB_ADDR_W'(H_STATUS), H_STATUS_INIT_DONE | H_STATUS_DRAIN);
    check("live count before the drain", 32'(cfg.leader_reset[1]), LEADERS_RESET_VALUE);
    wait_drain();
    check("live count 1", 32'(cfg.leader_reset[1]), leader_field(32'd100));
    if (NUM_POLICIES > 2) check("live count 2", 32'(cfg.leader_reset[2]), NUM_SETS);
    check("live count 0 kept", 32'(cfg.leader_reset[0]), LEADERS_RESET_VALUE);
    check("re-seeds after count writes", reseed_pulses - reseeds, 0);
    check("clears after count writes", clear_pulses - clears, 0);

    // A minimum write clears the scores once, in the cycle after the copy
    write_reg(APB_ADDR_W'(H_LEADERS_MIN), 32'd12);
    expect_reg(APB_ADDR_W'(H_LEADERS_MIN), leader_field(32'd12));
    check("live minimum before the drain", 32'(cfg.leader_min), LEADERS_MIN_RESET_VALUE);
    check("clear before the drain", clear_pulses - clears, 0);
    wait_drain();
    check("live minimum", 32'(cfg.leader_min), leader_field(32'd12));
    check("clears after a minimum write", clear_pulses - clears, 1);
    check("re-seeds after a minimum write", reseed_pulses - reseeds, 0);
    write_reg(APB_ADDR_W'(H_LEADERS_MIN), 32'h0001_0000);
    expect_reg(APB_ADDR_W'(H_LEADERS_MIN), 0);
    wait_drain();
    check("clears after a second minimum write", clear_pulses - clears, 2);

    // Steal threshold, all 32 bits
    write_reg(APB_ADDR_W'(H_STEAL_THRESHOLD), 32'hDEAD_BEEF);
    expect_reg(APB_ADDR_W'(H_STEAL_THRESHOLD), 32'hDEAD_BEEF);
    check("live threshold before the drain", 32'(cfg.steal_threshold), H_STEAL_THRESHOLD_RESET);
    wait_drain();
    check("live threshold", 32'(cfg.steal_threshold), 32'hDEAD_BEEF);
    check("clears after a threshold write", clear_pulses - clears, 2);

    // Re-seed rides on a drain; the bit reads 0
    write_reg(APB_ADDR_W'(H_CTRL), H_CTRL_RESEED);
    expect_reg(APB_ADDR_W'(H_CTRL), 0);
    expect_reg(APB_ADDR_W'(H_STATUS), H_STATUS_INIT_DONE | H_STATUS_DRAIN);
    repeat (4) @(negedge clk);
    check("re-seed before the drain", reseed_pulses - reseeds, 0);
    wait_drain();
    check("re-seeds", reseed_pulses - reseeds, 1);
    check("clears with a re-seed alone", clear_pulses - clears, 2);

    // Re-seed and minimum together, and a byte write that misses the bit
    write_reg(APB_ADDR_W'(H_LEADERS_MIN), 32'd8);
    write_reg(APB_ADDR_W'(H_CTRL), H_CTRL_RESEED | H_CTRL_FORCE_LRU);
    write_reg(APB_ADDR_W'(H_CTRL), H_CTRL_RESEED, 4'b0010);
    wait_drain();
    check("re-seeds after the pair", reseed_pulses - reseeds, 2);
    check("clears after the pair", clear_pulses - clears, 3);
    check("force_lru kept by the byte write", 32'(cfg.force_lru), 1);
    write_reg(APB_ADDR_W'(H_CTRL), 0);
    wait_drain();
    check("re-seeds after a plain control write", reseed_pulses - reseeds, 2);
    expect_reg(APB_ADDR_W'(H_EPOCH), epoch + 7);

    // Restore the reset values for the later checks
    write_reg(APB_ADDR_W'(H_STEAL_THRESHOLD), H_STEAL_THRESHOLD_RESET);
    for (int p = 1; p < NUM_POLICIES; p++) begin
      write_reg(APB_ADDR_W'(H_LEADERS_0 + 4 * p), H_LEADERS_RESET);
    end
    wait_drain();

    // The clamp looks at the 12-bit field alone
    read_reg(APB_ADDR_W'(H_LEADERS_MIN), saved_min);
    read_reg(APB_ADDR_W'(H_LEADERS_0), saved_count);
    write_reg(APB_ADDR_W'(H_LEADERS_MIN), 32'h0000_1003);
    write_reg(APB_ADDR_W'(H_LEADERS_0), 32'hFFFF_F005);
    expect_reg(APB_ADDR_W'(H_LEADERS_MIN), leader_field(32'h0000_1003));
    expect_reg(APB_ADDR_W'(H_LEADERS_0), leader_field(32'hFFFF_F005));
    write_reg(APB_ADDR_W'(H_LEADERS_MIN), saved_min);
    write_reg(APB_ADDR_W'(H_LEADERS_0), saved_count);
    wait_drain();

    // Unbuilt policies' counts read zero and start no drain
    for (int p = NUM_POLICIES; p < H_MAX_POLICIES; p++) begin
      write_reg(APB_ADDR_W'(H_LEADERS_0 + 4 * p), 32'd5);
      expect_reg(APB_ADDR_W'(H_LEADERS_0 + 4 * p), 0);
      check("drain after an unbuilt count write", 32'(drain_req), 0);
    end
  endtask

  // Event counters
  task automatic expect_counter(int unsigned index, logic [31:0] expected);
    expect_reg(APB_ADDR_W'(H_CNT_LO_0 + index * H_CNT_STRIDE), expected);
    expect_reg(APB_ADDR_W'(H_CNT_HI_0 + index * H_CNT_STRIDE), 0);
  endtask

  task automatic check_counters();
    hs_commit_t pred_hit;
    hs_commit_t pred_miss_dirty;
    hs_commit_t pred_bypass;
    hs_commit_t pred_noalloc;
    hs_commit_t pred_error;
    hs_commit_t write_hit;
    hs_commit_t write_miss_dirty;
    hs_commit_t write_around;
    hs_commit_t fill_inval;
    hs_commit_t atomic_bypass;
    hs_commit_t atomic_noalloc;
    hs_commit_t atomic_hit;
    logic [31:0] first;
    logic [31:0] second;

    pred_hit         = make_commit(OP_READ, 1'b1, OUT_HIT, 1'b0, RESP_OKAY);
    pred_miss_dirty  = make_commit(OP_READ, 1'b1, OUT_MISS, 1'b1, RESP_OKAY);
    pred_bypass      = make_commit(OP_READ, 1'b1, OUT_BYPASS, 1'b0, RESP_OKAY);
    pred_noalloc     = make_commit(OP_READ, 1'b1, OUT_NOALLOC, 1'b0, RESP_OKAY);
    pred_error       = make_commit(OP_READ, 1'b1, OUT_NOALLOC, 1'b0, RESP_SLVERR);
    write_hit        = make_commit(OP_WRITE, 1'b0, OUT_HIT, 1'b0, RESP_OKAY);
    write_miss_dirty = make_commit(OP_WRITE, 1'b0, OUT_MISS, 1'b1, RESP_OKAY);
    write_around     = make_commit(OP_WRITE, 1'b0, OUT_NOALLOC, 1'b0, RESP_OKAY);
    fill_inval       = make_commit(OP_FILL_INVAL, 1'b0, OUT_MISS, 1'b1, RESP_OKAY);
    atomic_bypass    = make_commit(OP_ATOMIC, 1'b1, OUT_BYPASS, 1'b0, RESP_OKAY);
    atomic_noalloc   = make_commit(OP_ATOMIC, 1'b1, OUT_NOALLOC, 1'b0, RESP_OKAY);
    atomic_hit       = make_commit(OP_ATOMIC, 1'b1, OUT_HIT, 1'b0, RESP_OKAY);

    write_reg(APB_ADDR_W'(H_CNT_CLEAR), H_CNT_CLEAR_ALL);
    drive_commit(pred_hit, 1'b1, write_miss_dirty, 1'b1);
    drive_commit(pred_hit, 1'b1, write_miss_dirty, 1'b1);
    drive_commit(pred_hit, 1'b1, pred_miss_dirty, 1'b1);
    drive_commit(write_around, 1'b1, pred_error, 1'b1);
    drive_commit(pred_bypass, 1'b1, write_hit, 1'b1);
    drive_commit(pred_noalloc, 1'b1, write_hit, 1'b0);
    drive_commit(fill_inval, 1'b1, write_hit, 1'b1);
    drive_commit(atomic_bypass, 1'b1, atomic_noalloc, 1'b1);
    drive_commit(atomic_hit, 1'b1, pred_error, 1'b0);
    repeat (3) @(negedge clk);

    expect_counter(H_CNT_PRED_HIT, 4);
    expect_counter(H_CNT_PRED_MISS, 1);
    expect_counter(H_CNT_PRED_BYPASS, 2);
    expect_counter(H_CNT_PRED_NOALLOC, 2);
    expect_counter(H_CNT_WRITE_HIT, 2);
    expect_counter(H_CNT_WRITE_MISS, 2);
    expect_counter(H_CNT_WRITE_AROUND, 1);
    expect_counter(H_CNT_DIRTY_VICTIM, 3);
    expect_counter(H_CNT_WRITEBACK, 6);
    expect_counter(H_CNT_ERROR_RESP, 1);
    expect_counter(H_CNT_FILL_INVAL, 1);

    read_reg(APB_ADDR_W'(H_CNT_LO_0 + H_CNT_CYCLES * H_CNT_STRIDE), first);
    read_reg(APB_ADDR_W'(H_CNT_LO_0 + H_CNT_CYCLES * H_CNT_STRIDE), second);
    check("cycles between two reads", second - first, 3);

    // A commit in the clearing write's access phase counts, one in its
    // setup phase does not
    apb_setup(1'b1, APB_ADDR_W'(H_CNT_CLEAR), H_CNT_CLEAR_ALL, 4'hF);
    commit_valid = 2'b01;
    commit[0]    = pred_hit;
    @(negedge clk);
    penable      = 1'b1;
    commit_valid = 2'b10;
    commit[1]    = write_hit;
    @(negedge clk);
    psel         = 1'b0;
    penable      = 1'b0;
    commit_valid = 2'b00;
    repeat (3) @(negedge clk);
    expect_counter(H_CNT_PRED_HIT, 0);
    expect_counter(H_CNT_WRITE_HIT, 1);
    expect_counter(H_CNT_WRITEBACK, 0);
  endtask

  // Carry into the high word. The low words are preset just short of the
  // wrap, so every read pair sees the carry at a different distance, and the
  // pair must read exactly the 64-bit count.
  task automatic expect_count64(int unsigned index, logic [63:0] expected);
    logic [63:0] value;
    read_reg(APB_ADDR_W'(H_CNT_LO_0 + index * H_CNT_STRIDE), value[31:0]);
    read_reg(APB_ADDR_W'(H_CNT_HI_0 + index * H_CNT_STRIDE), value[63:32]);
    check($sformatf("counter %0d low word", index), value[31:0], expected[31:0]);
    check($sformatf("counter %0d high word", index), value[63:32], expected[63:32]);
  endtask

  task automatic check_counter_carry();
    logic [63:0] start;
    hs_commit_t  pred_hit;

    pred_hit = make_commit(OP_READ, 1'b1, OUT_HIT, 1'b0, RESP_OKAY);
    for (int k = 0; k < 6; k++) begin
      start = {32'h1234_5677, 32'hFFFF_FFFF - 32'(k)};
      @(negedge clk);
      u_dut.count_lo_q[H_CNT_CYCLES] = start[31:0];
      u_dut.count_hi_q[H_CNT_CYCLES] = start[63:32];
      u_dut.carry_q[H_CNT_CYCLES]    = 1'b0;
      expect_count64(H_CNT_CYCLES, start + 64'd1);
    end

    for (int k = 0; k < 4; k++) begin
      start = {32'h0000_0007, 32'hFFFF_FFFF - 32'(k)};
      @(negedge clk);
      u_dut.count_lo_q[H_CNT_PRED_HIT] = start[31:0];
      u_dut.count_hi_q[H_CNT_PRED_HIT] = start[63:32];
      u_dut.carry_q[H_CNT_PRED_HIT]    = 1'b0;
      drive_commit(pred_hit, 1'b1, pred_hit, 1'b1);
      expect_count64(H_CNT_PRED_HIT, start + 64'd2);
      expect_count64(H_CNT_PRED_HIT, start + 64'd2);
    end

    write_reg(APB_ADDR_W'(H_CNT_CLEAR), H_CNT_CLEAR_ALL);
    expect_counter(H_CNT_PRED_HIT, 0);
  endtask

  // Error log and interrupt. The register file's error ports are the two
  // tag banks, then sources 1 to 3.
  localparam int unsigned P_TAG0 = 0;
  localparam int unsigned P_TAG1 = 1;
  localparam int unsigned P_DATA = NUM_TAG_BANKS;
  localparam int unsigned P_MSHR = NUM_TAG_BANKS + 1;
  localparam int unsigned P_EVICT = NUM_TAG_BANKS + 2;

  function automatic hs_err_evt_t event_of(hs_err_kind_e kind, int unsigned n);
    hs_err_evt_t e;
    e      = '0;
    e.kind = kind;
    e.set  = SET_W'(n * 3 + 1);
    e.way  = WAY_W'(n);
    e.beat = BEAT_W'(n);
    e.line = LINE_W'(42'h155_0000_0000 + 42'(n));
    return e;
  endfunction

  function automatic logic [31:0] info_of(hs_err_evt_t e, int unsigned source);
    return (32'(e.kind) << H_ERR_INFO_KIND_SHIFT) | (32'(source) << H_ERR_INFO_SOURCE_SHIFT)
        | (32'(e.beat) << H_ERR_INFO_BEAT_SHIFT) | (32'(e.way) << H_ERR_INFO_WAY_SHIFT)
        | (32'(e.set) << H_ERR_INFO_SET_SHIFT) | (32'(e.words) << H_ERR_INFO_WORDS_SHIFT);
  endfunction

  task automatic expect_logged(string what, hs_err_evt_t e, int unsigned source);
    logic [ADDR_W-1:0] addr;
    addr = {e.line, 6'b0};
    expect_reg(APB_ADDR_W'(H_ERR_INFO), info_of(e, source));
    expect_reg(APB_ADDR_W'(H_ERR_ADDR_LO), addr[31:0]);
    expect_reg(APB_ADDR_W'(H_ERR_ADDR_HI), 32'(addr[47:32]));
  endtask

  task automatic expect_kind_counts(logic [31:0] expected[ERR_KINDS]);
    for (int unsigned k = 0; k < ERR_KINDS; k++) begin
      expect_reg(APB_ADDR_W'(H_ERR_KIND_COUNT_0 + 4 * (k + 1)), expected[k]);
    end
  endtask

  task automatic pulse_errors(logic [ERR_PORTS-1:0] valid, hs_err_evt_t events[ERR_PORTS]);
    @(negedge clk);
    err_valid = valid;
    for (int unsigned p = 0; p < ERR_PORTS; p++) begin
      err[p] = events[p];
    end
    @(negedge clk);
    err_valid = '0;
  endtask

  task automatic clear_log();
    write_reg(APB_ADDR_W'(H_ERR_STATUS), H_ERR_STATUS_VALID | H_ERR_STATUS_OVERFLOW);
    expect_reg(APB_ADDR_W'(H_ERR_STATUS), 0);
  endtask

  task automatic check_errors();
    hs_err_evt_t events[ERR_PORTS];
    hs_err_evt_t data_ce;
    hs_err_evt_t data_ue;
    hs_err_evt_t writeback;
    hs_err_evt_t tag_ue;
    hs_err_evt_t tag_ce;
    logic [31:0] info;
    logic [31:0] counts[ERR_KINDS];
    hs_err_kind_e kinds[7] = '{
        ERR_DATA_CE, ERR_DATA_UE, ERR_TAG_CE, ERR_TAG_UE, ERR_FILL, ERR_WRITEBACK, ERR_STATE
    };
    logic [31:0] irq_bits[7] = '{
        H_IRQ_DATA_CE, H_IRQ_DATA_UE, H_IRQ_TAG_CE, H_IRQ_TAG_UE, H_IRQ_FILL, H_IRQ_WRITEBACK,
        H_IRQ_STATE
    };
    logic [31:0] kind_numbers[7] = '{
        H_ERR_KIND_DATA_CE,
        H_ERR_KIND_DATA_UE,
        H_ERR_KIND_TAG_CE,
        H_ERR_KIND_TAG_UE,
        H_ERR_KIND_FILL,
        H_ERR_KIND_WRITEBACK,
        H_ERR_KIND_STATE
    };

    data_ce         = event_of(ERR_DATA_CE, 5);
    data_ce.words   = 4'b0101;
    data_ue         = event_of(ERR_DATA_UE, 6);
    data_ue.words   = 4'b1010;
    writeback       = event_of(ERR_WRITEBACK, 2);
    tag_ue          = event_of(ERR_TAG_UE, 7);
    tag_ue.others   = '0;
    tag_ue.others[int'(ERR_STATE)-1] = 1'b1;
    tag_ue.others[int'(ERR_TAG_CE)-1] = 1'b1;
    tag_ce          = event_of(ERR_TAG_CE, 1);
    foreach (events[p]) events[p] = '0;
    foreach (counts[k]) counts[k] = 0;

    write_reg(APB_ADDR_W'(H_CNT_CLEAR), H_CNT_CLEAR_ALL);
    expect_kind_counts(counts);

    // Two sources in one cycle: the higher source is logged and both count
    events[P_DATA]  = data_ce;
    events[P_EVICT] = writeback;
    pulse_errors(ERR_PORTS'(1 << P_DATA) | ERR_PORTS'(1 << P_EVICT), events);
    expect_reg(APB_ADDR_W'(H_ERR_COUNT), 2);
    expect_reg(APB_ADDR_W'(H_ERR_STATUS), H_ERR_STATUS_VALID | H_ERR_STATUS_OVERFLOW);
    expect_logged("writeback over a data error", writeback, 3);
    expect_reg(APB_ADDR_W'(H_IRQ_STATUS), H_IRQ_DATA_CE | H_IRQ_WRITEBACK);
    counts[H_ERR_KIND_DATA_CE-1]++;
    counts[H_ERR_KIND_WRITEBACK-1]++;
    expect_kind_counts(counts);
    check("irq with nothing enabled", 32'(irq), 0);

    write_reg(APB_ADDR_W'(H_IRQ_ENABLE), H_IRQ_WRITEBACK);
    @(negedge clk);
    check("irq enabled", 32'(irq), 1);
    write_reg(APB_ADDR_W'(H_IRQ_STATUS), H_IRQ_WRITEBACK);
    @(negedge clk);
    check("irq after clear", 32'(irq), 0);
    expect_reg(APB_ADDR_W'(H_IRQ_STATUS), H_IRQ_DATA_CE);

    // The log keeps its first event: a later one only sets OVERFLOW
    write_reg(APB_ADDR_W'(H_ERR_STATUS), H_ERR_STATUS_OVERFLOW);
    expect_reg(APB_ADDR_W'(H_ERR_STATUS), H_ERR_STATUS_VALID);
    foreach (events[p]) events[p] = '0;
    events[P_DATA] = data_ue;
    pulse_errors(ERR_PORTS'(1 << P_DATA), events);
    expect_reg(APB_ADDR_W'(H_ERR_STATUS), H_ERR_STATUS_VALID | H_ERR_STATUS_OVERFLOW);
    expect_logged("first event kept", writeback, 3);
    expect_reg(APB_ADDR_W'(H_ERR_COUNT), 3);
    counts[H_ERR_KIND_DATA_UE-1]++;
    expect_kind_counts(counts);

    // A data event names its words
    clear_log();
    pulse_errors(ERR_PORTS'(1 << P_DATA), events);
    expect_reg(APB_ADDR_W'(H_ERR_STATUS), H_ERR_STATUS_VALID);
    expect_logged("data event with its words", data_ue, 1);
    read_reg(APB_ADDR_W'(H_ERR_INFO), info);
    check("WORDS of a data event", (info & H_ERR_INFO_WORDS_MASK) >> H_ERR_INFO_WORDS_SHIFT, 4'b1010);
    counts[H_ERR_KIND_DATA_UE-1]++;

    // A tag commit with three kinds beside a bank 1 event: bank 0's worst kind
    // is logged and every kind counts
    clear_log();
    write_reg(APB_ADDR_W'(H_IRQ_STATUS), H_IRQ_ALL);
    foreach (events[p]) events[p] = '0;
    events[P_TAG0] = tag_ue;
    events[P_TAG1] = tag_ce;
    pulse_errors(ERR_PORTS'(1 << P_TAG0) | ERR_PORTS'(1 << P_TAG1), events);
    expect_reg(APB_ADDR_W'(H_ERR_STATUS), H_ERR_STATUS_VALID | H_ERR_STATUS_OVERFLOW);
    expect_logged("bank 0 ahead of bank 1", tag_ue, 0);
    expect_reg(APB_ADDR_W'(H_ERR_COUNT), 8);
    expect_reg(APB_ADDR_W'(H_IRQ_STATUS), H_IRQ_TAG_UE | H_IRQ_TAG_CE | H_IRQ_STATE);
    counts[H_ERR_KIND_TAG_UE-1]++;
    counts[H_ERR_KIND_STATE-1]++;
    counts[H_ERR_KIND_TAG_CE-1] += 2;
    expect_kind_counts(counts);

    // Bank 1 alone is logged too, and from an empty log a commit's lesser
    // kinds set OVERFLOW
    clear_log();
    foreach (events[p]) events[p] = '0;
    events[P_TAG1] = tag_ue;
    pulse_errors(ERR_PORTS'(1 << P_TAG1), events);
    expect_reg(APB_ADDR_W'(H_ERR_STATUS), H_ERR_STATUS_VALID | H_ERR_STATUS_OVERFLOW);
    expect_logged("bank 1", tag_ue, 0);
    expect_reg(APB_ADDR_W'(H_ERR_COUNT), 11);
    counts[H_ERR_KIND_TAG_UE-1]++;
    counts[H_ERR_KIND_STATE-1]++;
    counts[H_ERR_KIND_TAG_CE-1]++;
    expect_kind_counts(counts);

    // An event in the access phase of a VALID clear is not kept, and one in
    // the access phase of an IRQ_STATUS clear leaves its bit set
    foreach (events[p]) events[p] = '0;
    events[P_MSHR] = event_of(ERR_FILL, 3);
    apb_setup(1'b1, APB_ADDR_W'(H_ERR_STATUS), H_ERR_STATUS_VALID | H_ERR_STATUS_OVERFLOW, 4'hF);
    @(negedge clk);
    penable   = 1'b1;
    err_valid = ERR_PORTS'(1 << P_MSHR);
    err       = '0;
    err[P_MSHR] = events[P_MSHR];
    @(negedge clk);
    psel      = 1'b0;
    penable   = 1'b0;
    err_valid = '0;
    expect_reg(APB_ADDR_W'(H_ERR_STATUS), H_ERR_STATUS_OVERFLOW);
    counts[H_ERR_KIND_FILL-1]++;
    expect_kind_counts(counts);

    write_reg(APB_ADDR_W'(H_IRQ_STATUS), H_IRQ_ALL);
    apb_setup(1'b1, APB_ADDR_W'(H_IRQ_STATUS), H_IRQ_ALL, 4'hF);
    @(negedge clk);
    penable   = 1'b1;
    err_valid = ERR_PORTS'(1 << P_MSHR);
    @(negedge clk);
    psel      = 1'b0;
    penable   = 1'b0;
    err_valid = '0;
    expect_reg(APB_ADDR_W'(H_IRQ_STATUS), H_IRQ_FILL);
    expect_reg(APB_ADDR_W'(H_ERR_STATUS), H_ERR_STATUS_VALID | H_ERR_STATUS_OVERFLOW);
    expect_logged("fill after the clear", events[P_MSHR], 2);
    counts[H_ERR_KIND_FILL-1]++;
    expect_kind_counts(counts);

    // Every kind sets the header's IRQ bit, counts in its own register and
    // reads back as the header's kind number
    write_reg(APB_ADDR_W'(H_IRQ_STATUS), H_IRQ_ALL);
    foreach (kinds[i]) begin
      clear_log();
      foreach (events[p]) events[p] = '0;
      events[P_TAG0] = event_of(kinds[i], i);
      pulse_errors(ERR_PORTS'(1 << P_TAG0), events);
      expect_reg(APB_ADDR_W'(H_IRQ_STATUS), irq_bits[i]);
      read_reg(APB_ADDR_W'(H_ERR_INFO), info);
      check($sformatf("kind %0d in ERR_INFO", kind_numbers[i]),
            (info & H_ERR_INFO_KIND_MASK) >> H_ERR_INFO_KIND_SHIFT, kind_numbers[i]);
      counts[kind_numbers[i]-1]++;
      expect_kind_counts(counts);
      write_reg(APB_ADDR_W'(H_IRQ_STATUS), H_IRQ_ALL);
    end
    write_reg(APB_ADDR_W'(H_IRQ_ENABLE), H_IRQ_STATE);
    foreach (events[p]) events[p] = '0;
    events[P_DATA] = event_of(ERR_STATE, 0);
    pulse_errors(ERR_PORTS'(1 << P_DATA), events);
    @(negedge clk);
    check("irq from a state error", 32'(irq), 1);

    // Saturation, from counts preset just short of it
    @(negedge clk);
    u_dut.err_count_q = 32'hFFFF_FFFE;
    u_dut.err_kind_count_q[H_ERR_KIND_TAG_CE-1] = 32'hFFFF_FFFE;
    foreach (events[p]) events[p] = '0;
    events[P_TAG0] = tag_ue;
    events[P_TAG1] = tag_ce;
    pulse_errors(ERR_PORTS'(1 << P_TAG0) | ERR_PORTS'(1 << P_TAG1), events);
    expect_reg(APB_ADDR_W'(H_ERR_COUNT), 32'hFFFF_FFFF);
    expect_reg(APB_ADDR_W'(H_ERR_KIND_COUNT_0 + 4 * H_ERR_KIND_TAG_CE), 32'hFFFF_FFFF);

    write_reg(APB_ADDR_W'(H_CNT_CLEAR), H_CNT_CLEAR_ALL);
    expect_reg(APB_ADDR_W'(H_ERR_COUNT), 0);
    foreach (counts[k]) counts[k] = 0;
    expect_kind_counts(counts);
    clear_log();
    write_reg(APB_ADDR_W'(H_IRQ_STATUS), H_IRQ_ALL);
    write_reg(APB_ADDR_W'(H_IRQ_ENABLE), 0);
  endtask

  // Maintenance registers against an engine stand-in that the test drives
  task automatic finish_maint(logic error);
    @(negedge clk);
    maint_done  = 1'b1;
    maint_error = error;
    @(negedge clk);
    maint_done  = 1'b0;
    maint_error = 1'b0;
  endtask

  task automatic check_maint();
    logic [31:0] data;
    logic        slverr;
    logic [47:0] addr;

    addr = 48'hA5C3_1234_5678;
    write_reg(APB_ADDR_W'(H_MAINT_ADDR_LO), addr[31:0]);
    write_reg(APB_ADDR_W'(H_MAINT_ADDR_HI), 32'hFFFF_0000 | 32'(addr[47:32]));
    write_reg(APB_ADDR_W'(H_MAINT_SETWAY), H_MAINT_SETWAY_VALUE | 32'hFFF0_F800);
    expect_reg(APB_ADDR_W'(H_MAINT_ADDR_LO), addr[31:0]);
    expect_reg(APB_ADDR_W'(H_MAINT_ADDR_HI), 32'(addr[47:32]));
    expect_reg(APB_ADDR_W'(H_MAINT_SETWAY), H_MAINT_SETWAY_VALUE);

    // Clean by address: one start pulse with the sampled command
    maint_starts = 0;
    write_reg(APB_ADDR_W'(H_MAINT_CTRL), H_MAINT_CTRL_CLEAN_ADDR | H_MAINT_CTRL_START);
    expect_reg(APB_ADDR_W'(H_MAINT_STATUS), H_MAINT_BUSY);
    expect_reg(APB_ADDR_W'(H_MAINT_CTRL), H_MAINT_CTRL_CLEAN_ADDR);
    check("maintenance start pulses", maint_starts, 1);
    check("command kind", 32'(maint_cmd.kind), 32'(MAINT_CLEAN));
    check("command mode", 32'(maint_cmd.mode), 32'(MAINT_BY_ADDR));
    check("command line", 32'(maint_cmd.line), 32'(addr[47:6]));
    check("command set", 32'(maint_cmd.set), 32'(11'h5A5 & (NUM_SETS - 1)));
    check("command way", 32'(maint_cmd.way), 32'(4'hB & (NUM_WAYS - 1)));

    // A START while busy is refused whole, and a write without START is not
    apb_access(1'b1, APB_ADDR_W'(H_MAINT_CTRL), H_MAINT_CTRL_FLUSH | H_MAINT_CTRL_START, 4'hF,
               data, slverr);
    check("START while busy, PSLVERR", 32'(slverr), 1);
    expect_reg(APB_ADDR_W'(H_MAINT_CTRL), H_MAINT_CTRL_CLEAN_ADDR);
    write_reg(APB_ADDR_W'(H_MAINT_CTRL), H_MAINT_CTRL_INVAL_SETWAY);
    expect_reg(APB_ADDR_W'(H_MAINT_CTRL), H_MAINT_CTRL_INVAL_SETWAY);
    check("no start while busy", maint_starts, 1);

    write_reg(APB_ADDR_W'(H_IRQ_ENABLE), H_IRQ_MAINT_DONE);
    check("no interrupt while busy", 32'(irq), 0);
    finish_maint(1'b0);
    expect_reg(APB_ADDR_W'(H_MAINT_STATUS), H_MAINT_DONE);
    expect_reg(APB_ADDR_W'(H_IRQ_STATUS), H_IRQ_MAINT_DONE);
    check("interrupt at completion", 32'(irq), 1);
    write_reg(APB_ADDR_W'(H_IRQ_STATUS), H_IRQ_MAINT_DONE);
    write_reg(APB_ADDR_W'(H_MAINT_STATUS), H_MAINT_DONE, 4'h0);
    expect_reg(APB_ADDR_W'(H_MAINT_STATUS), H_MAINT_DONE);
    write_reg(APB_ADDR_W'(H_MAINT_STATUS), H_MAINT_DONE | H_MAINT_BUSY);
    expect_reg(APB_ADDR_W'(H_MAINT_STATUS), 0);

    // A flush ending with a writeback error
    write_reg(APB_ADDR_W'(H_MAINT_CTRL), H_MAINT_CTRL_FLUSH | H_MAINT_CTRL_START);
    @(negedge clk);
    check("flush start", maint_starts, 2);
    check("flush mode", 32'(maint_cmd.mode), 32'(MAINT_FLUSH));
    finish_maint(1'b1);
    expect_reg(APB_ADDR_W'(H_MAINT_STATUS), H_MAINT_DONE | H_MAINT_ERROR);
    write_reg(APB_ADDR_W'(H_MAINT_STATUS), H_MAINT_DONE | H_MAINT_ERROR);

    // START with its byte strobe low starts nothing
    write_reg(APB_ADDR_W'(H_MAINT_CTRL), H_MAINT_CTRL_CLEAN_ADDR | H_MAINT_CTRL_START, 4'h7);
    expect_reg(APB_ADDR_W'(H_MAINT_STATUS), 0);

    // Malformed requests complete at once with an error and no start
    write_reg(APB_ADDR_W'(H_MAINT_CTRL), H_MAINT_CTRL_RESERVED | H_MAINT_CTRL_START);
    expect_reg(APB_ADDR_W'(H_MAINT_STATUS), H_MAINT_DONE | H_MAINT_ERROR);
    write_reg(APB_ADDR_W'(H_MAINT_STATUS), H_MAINT_DONE | H_MAINT_ERROR);
    write_reg(APB_ADDR_W'(H_MAINT_CTRL), H_MAINT_CTRL_START);
    expect_reg(APB_ADDR_W'(H_MAINT_STATUS), H_MAINT_DONE | H_MAINT_ERROR);
    check("no start for malformed requests", maint_starts, 2);
    expect_reg(APB_ADDR_W'(H_IRQ_STATUS), H_IRQ_MAINT_DONE);
    write_reg(APB_ADDR_W'(H_MAINT_STATUS), H_MAINT_DONE | H_MAINT_ERROR);
    write_reg(APB_ADDR_W'(H_IRQ_STATUS), H_IRQ_ALL);

    // Reserved interrupt bits stay zero
    write_reg(APB_ADDR_W'(H_IRQ_ENABLE), 32'hFFFF_FFFF);
    expect_reg(APB_ADDR_W'(H_IRQ_ENABLE), H_IRQ_ALL);
    write_reg(APB_ADDR_W'(H_IRQ_ENABLE), 0);

    // Reset abandons a running operation
    write_reg(APB_ADDR_W'(H_MAINT_CTRL), H_MAINT_CTRL_INVAL_SETWAY | H_MAINT_CTRL_START);
    expect_reg(APB_ADDR_W'(H_MAINT_STATUS), H_MAINT_BUSY);
    do_reset();
    expect_reg(APB_ADDR_W'(H_MAINT_STATUS), H_MAINT_RESET);
    expect_reg(APB_ADDR_W'(H_MAINT_CTRL), H_MAINT_RESET);
  endtask

  // Reset in the middle of a drain, and an access in the first cycle after it
  task automatic check_reset_mid_drain();
    logic [31:0] data;
    logic        slverr;
    write_reg(policy_reg(0, H_POL_T_REVIVE), 32'd3);
    write_reg(APB_ADDR_W'(H_CTRL), H_CTRL_RESEED);
    write_reg(APB_ADDR_W'(H_LEADERS_MIN), 32'd3);
    check("drain pending before reset", 32'(drain_req), 1);
    fork
      do_reset();
      begin
        @(negedge clk);
        err_valid         = '0;
        err_valid[P_TAG0] = 1'b1;
        err[P_TAG0]       = event_of(ERR_TAG_CE, 0);
      end
    join
    err_valid = '0;
    check("drain after reset", 32'(drain_req), 0);
    reseed_pulses = 0;
    clear_pulses  = 0;

    // rst_n rose on this falling edge, so the setup phase is the first cycle
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = policy_reg(0, H_POL_T_REVIVE);
    @(negedge clk);
    penable = 1'b1;
    data    = prdata;
    slverr  = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    check("first read after reset", data, H_T_REVIVE_RESET);
    check("first read after reset, PSLVERR", 32'(slverr), 0);
    check_reset_values();
    repeat (4) @(negedge clk);
    check("no re-seed left from before the reset", reseed_pulses, 0);
    check("no clear left from before the reset", clear_pulses, 0);
  endtask

  initial begin
    failures      = 0;
    rst_n         = 1'b0;
    psel          = 1'b0;
    penable       = 1'b0;
    pwrite        = 1'b0;
    paddr         = '0;
    pwdata        = '0;
    pstrb         = '0;
    idle_enable   = 1'b0;
    init_done     = 1'b0;
    commit_valid  = '0;
    commit        = '0;
    err_valid     = '0;
    err           = '0;
    reseed_pulses = 0;
    clear_pulses  = 0;
    maint_done    = 1'b0;
    maint_error   = 1'b0;
    maint_starts  = 0;

    #(CLK_PERIOD * 3);
    @(negedge clk);
    rst_n = 1'b1;

    check_reset_values();
    init_done = 1'b1;
    expect_reg(APB_ADDR_W'(H_STATUS), H_STATUS_INIT_DONE);
    check_drain();
    check_leaders();
    check_counters();
    check_counter_carry();
    check_errors();
    check_maint();
    check_reset_mid_drain();

    if (failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d checks failed", failures);
    end
    $finish;
  end

endmodule
