// Synthesized netlist from unknown register contents, through reset and the first traffic

module tb_xstart;

  import hs_pkg::*;

  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned INIT_LIMIT = 1024;
  localparam int unsigned MARGIN_CYCLES = 100;
  localparam int unsigned STEP_LIMIT = 300;
  localparam int unsigned TAIL_CYCLES = 100;
  localparam int unsigned READ_LATENCY = 20;

  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h030;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h034;
  localparam logic [APB_ADDR_W-1:0] ADDR_MAINT_CTRL = 12'h058;
  localparam logic [APB_ADDR_W-1:0] ADDR_MAINT_ADDR_LO = 12'h05C;
  localparam logic [APB_ADDR_W-1:0] ADDR_MAINT_ADDR_HI = 12'h060;
  localparam logic [APB_ADDR_W-1:0] ADDR_MAINT_STATUS = 12'h068;
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h48534C43;
  localparam logic [APB_DATA_W-1:0] MAINT_DONE_BIT = 32'h0000_0100;
  localparam logic [APB_DATA_W-1:0] CLEAN_BY_ADDRESS = 32'h8000_0001;

  localparam hs_addr_t READ_ADDRESS = 48'h0000_1234_5640;
  localparam hs_addr_t WRITE_ADDRESS = 48'h0000_0ABC_D080;
  localparam logic [S_ID_W-1:0] READ_ID = 12'h123;
  localparam logic [S_ID_W-1:0] WRITE_ID = 12'h456;
  localparam logic [S_USER_W-1:0] USER = 20'h0_BEEF;
  localparam logic [31:0] MEMORY_SEED = 32'h6D65_6D00;
  localparam logic [31:0] WRITE_SEED = 32'h7772_0000;

  logic clk;
  logic rst_n;

  // Subordinate inputs
  logic [S_ID_W-1:0] s_awid;
  hs_addr_t s_awaddr;
  logic [7:0] s_awlen;
  logic [2:0] s_awsize;
  logic [1:0] s_awburst;
  logic [S_USER_W-1:0] s_awuser;
  logic s_awvalid;
  hs_data_t s_wdata;
  hs_strb_t s_wstrb;
  logic s_wlast;
  logic s_wvalid;
  logic s_bready;
  logic [S_ID_W-1:0] s_arid;
  hs_addr_t s_araddr;
  logic [7:0] s_arlen;
  logic [2:0] s_arsize;
  logic [1:0] s_arburst;
  logic [S_USER_W-1:0] s_aruser;
  logic s_arvalid;
  logic s_rready;

  // Subordinate outputs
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

  // Manager port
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
  logic [M_ID_W-1:0] m_bid;
  logic [1:0] m_bresp;
  logic m_bvalid;
  logic m_bready;
  logic [M_ID_W-1:0] m_arid;
  hs_addr_t m_araddr;
  logic [7:0] m_arlen;
  logic [2:0] m_arsize;
  logic [1:0] m_arburst;
  logic m_arvalid;
  logic [M_ID_W-1:0] m_rid;
  hs_data_t m_rdata;
  logic [1:0] m_rresp;
  logic m_rlast;
  logic m_rvalid;
  logic m_rready;

  // APB
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [APB_DATA_W/8-1:0] pstrb;
  logic pready;
  logic [APB_DATA_W-1:0] prdata;
  logic pslverr;
  logic irq;

  hs_llc_gates u_gates (
      .clk_i(clk),
      .rst_ni(rst_n),
      .s_awid_i(s_awid),
      .s_awaddr_i(s_awaddr),
      .s_awlen_i(s_awlen),
      .s_awsize_i(s_awsize),
      .s_awburst_i(s_awburst),
      .s_awlock_i(1'b0),
      .s_awcache_i(4'b0),
      .s_awprot_i(3'b0),
      .s_awatop_i(6'b0),
      .s_awuser_i(s_awuser),
      .s_awvalid_i(s_awvalid),
      .s_awready_o(s_awready),
      .s_wdata_i(s_wdata),
      .s_wstrb_i(s_wstrb),
      .s_wlast_i(s_wlast),
      .s_wvalid_i(s_wvalid),
      .s_wready_o(s_wready),
      .s_bid_o(s_bid),
      .s_bresp_o(s_bresp),
      .s_bvalid_o(s_bvalid),
      .s_bready_i(s_bready),
      .s_arid_i(s_arid),
      .s_araddr_i(s_araddr),
      .s_arlen_i(s_arlen),
      .s_arsize_i(s_arsize),
      .s_arburst_i(s_arburst),
      .s_arlock_i(1'b0),
      .s_arcache_i(4'b0),
      .s_arprot_i(3'b0),
      .s_aruser_i(s_aruser),
      .s_arvalid_i(s_arvalid),
      .s_arready_o(s_arready),
      .s_rid_o(s_rid),
      .s_rdata_o(s_rdata),
      .s_rresp_o(s_rresp),
      .s_rlast_o(s_rlast),
      .s_rvalid_o(s_rvalid),
      .s_rready_i(s_rready),
      .m_awid_o(m_awid),
      .m_awaddr_o(m_awaddr),
      .m_awlen_o(m_awlen),
      .m_awsize_o(m_awsize),
      .m_awburst_o(m_awburst),
      .m_awvalid_o(m_awvalid),
      .m_awready_i(1'b1),
      .m_wdata_o(m_wdata),
      .m_wstrb_o(m_wstrb),
      .m_wlast_o(m_wlast),
      .m_wvalid_o(m_wvalid),
      .m_wready_i(1'b1),
      .m_bid_i(m_bid),
      .m_bresp_i(m_bresp),
      .m_bvalid_i(m_bvalid),
      .m_bready_o(m_bready),
      .m_arid_o(m_arid),
      .m_araddr_o(m_araddr),
      .m_arlen_o(m_arlen),
      .m_arsize_o(m_arsize),
      .m_arburst_o(m_arburst),
      .m_arvalid_o(m_arvalid),
      .m_arready_i(1'b1),
      .m_rid_i(m_rid),
      .m_rdata_i(m_rdata),
      .m_rresp_i(m_rresp),
      .m_rlast_i(m_rlast),
      .m_rvalid_i(m_rvalid),
      .m_rready_o(m_rready),
      .psel_i(psel),
      .penable_i(penable),
      .pwrite_i(pwrite),
      .paddr_i(paddr),
      .pwdata_i(pwdata),
      .pstrb_i(pstrb),
      .pprot_i(3'b0),
      .pready_o(pready),
      .prdata_o(prdata),
      .pslverr_o(pslverr),
      .irq_o(irq)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // The cells update on the rising edge, so we drive inputs with nonblocking
  // assignments there and read outputs at the falling edge, where they have
  // settled. A handshake seen at the falling edge completes at the next
  // rising edge.

  longint unsigned cycle;
  bit checking;
  int unsigned unknowns;
  int unsigned unknown_cycles[string];
  int unsigned failures;
  int unsigned reads_done;
  int unsigned writes_done;
  int unsigned apb_done;
  longint unsigned init_cycles;
  int unsigned polls;
  longint unsigned open_cycle;

  always @(posedge clk) begin
    if (checking) cycle <= cycle + 1;
  end

  always @(negedge clk) begin
    if (checking && open_cycle == 0 && s_arready === 1'b1) open_cycle = cycle;
  end

  function automatic hs_data_t pattern(hs_addr_t address, logic [31:0] seed);
    hs_data_t data;
    for (int i = 0; i < DATA_W / 32; i++) begin
      data[i*32+:32] = seed ^ address[31:0] ^ i;
    end
    return data;
  endfunction

  function automatic void fail(string message);
    failures++;
    $error("xstart: %s at cycle %0d", message, cycle);
  endfunction

  function automatic void finish_test();
    $display("xstart: %0d cycles checked after reset, %0d unknown control outputs", cycle,
             unknowns);
    foreach (unknown_cycles[name]) begin
      $display("xstart: %s unknown in %0d cycles", name, unknown_cycles[name]);
    end
    if (unknowns == 0 && failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d failures, %0d unknown control outputs", failures, unknowns);
    end
    $finish;
  endfunction

  // Step limits
  string step;
  longint unsigned deadline;

  task automatic begin_step(string name, int unsigned limit);
    step = name;
    deadline = cycle + limit;
  endtask

  always @(negedge clk) begin
    if (checking && deadline != 0 && cycle > deadline) begin
      fail($sformatf("%s did not finish in time", step));
      finish_test();
    end
  end

  // Known control outputs
  function automatic void check_known(logic value, string name);
    if ($isunknown(value)) begin
      unknowns++;
      if (!unknown_cycles.exists(name)) begin
        unknown_cycles[name] = 0;
        $error("xstart: %s is unknown from cycle %0d", name, cycle);
      end
      unknown_cycles[name]++;
    end
  endfunction

  always @(negedge clk) begin
    if (checking) begin
      check_known(s_awready, "s_awready");
      check_known(s_wready, "s_wready");
      check_known(s_bvalid, "s_bvalid");
      check_known(s_arready, "s_arready");
      check_known(s_rvalid, "s_rvalid");
      if (s_rvalid === 1'b1) check_known(s_rlast, "s_rlast");
      check_known(m_awvalid, "m_awvalid");
      check_known(m_wvalid, "m_wvalid");
      if (m_wvalid === 1'b1) check_known(m_wlast, "m_wlast");
      check_known(m_bready, "m_bready");
      check_known(m_arvalid, "m_arvalid");
      check_known(m_rready, "m_rready");
      check_known(pready, "pready");
      check_known(pslverr, "pslverr");
      check_known(irq, "irq");
    end
  end

  // Memory model
  typedef struct {
    logic [M_ID_W-1:0] id;
    hs_addr_t address;
    longint unsigned due;
  } read_request_t;

  typedef struct {
    hs_data_t data;
    hs_strb_t strb;
    logic last;
  } write_beat_t;

  hs_data_t memory[hs_addr_t];
  read_request_t read_requests[$];
  logic [M_ID_W-1:0] write_ids[$];
  hs_addr_t write_addresses[$];
  write_beat_t write_beats[$];
  logic [M_ID_W-1:0] write_responses[$];
  int unsigned read_beat;
  int unsigned manager_reads;
  int unsigned manager_writes;

  function automatic hs_data_t memory_beat(hs_addr_t address);
    if (memory.exists(address)) return memory[address];
    return pattern(address, MEMORY_SEED);
  endfunction

  // One write is complete once its AW and its last W beat are in
  function automatic void retire_writes();
    int last_index;
    hs_addr_t address;
    hs_data_t data;
    forever begin
      last_index = -1;
      foreach (write_beats[i]) begin
        if (last_index < 0 && write_beats[i].last === 1'b1) last_index = i;
      end
      if (write_ids.size() == 0 || last_index < 0) return;
      address = write_addresses.pop_front();
      for (int i = 0; i <= last_index; i++) begin
        data = memory_beat(address);
        for (int b = 0; b < BEAT_BYTES; b++) begin
          if (write_beats[0].strb[b]) data[b*8+:8] = write_beats[0].data[b*8+:8];
        end
        memory[address] = data;
        void'(write_beats.pop_front());
        address += BEAT_BYTES;
      end
      write_responses.push_back(write_ids.pop_front());
      manager_writes++;
    end
  endfunction

  initial begin
    bit ar_taken;
    bit aw_taken;
    bit w_taken;
    bit r_taken;
    bit b_taken;
    read_request_t request;
    write_beat_t beat;
    hs_addr_t write_address;
    hs_addr_t address;

    m_bid = '0;
    m_bresp = '0;
    m_bvalid = 1'b0;
    m_rid = '0;
    m_rdata = '0;
    m_rresp = '0;
    m_rlast = 1'b0;
    m_rvalid = 1'b0;
    read_beat = 0;

    forever begin
      @(negedge clk);
      ar_taken = checking && m_arvalid === 1'b1;
      aw_taken = checking && m_awvalid === 1'b1;
      w_taken  = checking && m_wvalid === 1'b1;
      r_taken  = m_rvalid && m_rready === 1'b1;
      b_taken  = m_bvalid && m_bready === 1'b1;
      if (ar_taken) begin
        request.id = m_arid;
        request.address = m_araddr;
        request.due = cycle + READ_LATENCY;
        if ($isunknown({m_arid, m_araddr}) || m_arlen !== 8'd1 || m_arsize !== 3'd5) begin
          fail($sformatf("manager AR of %h is not a known one-line read", m_araddr));
        end
      end
      if (aw_taken) write_address = m_awaddr;
      if (w_taken) begin
        beat.data = m_wdata;
        beat.strb = m_wstrb;
        beat.last = m_wlast;
      end

      @(posedge clk);
      if (ar_taken) begin
        read_requests.push_back(request);
        manager_reads++;
      end
      if (aw_taken) begin
        write_ids.push_back(m_awid);
        write_addresses.push_back(write_address);
      end
      if (w_taken) write_beats.push_back(beat);
      retire_writes();

      // Read beats in request order
      if (r_taken) begin
        read_beat++;
        if (read_beat == BEATS_PER_LINE) begin
          void'(read_requests.pop_front());
          read_beat = 0;
        end
      end
      if (read_requests.size() > 0 && read_requests[0].due <= cycle) begin
        address = read_requests[0].address + hs_addr_t'(read_beat * BEAT_BYTES);
        m_rvalid <= 1'b1;
        m_rid <= read_requests[0].id;
        m_rdata <= memory_beat(address);
        m_rresp <= RESP_OKAY;
        m_rlast <= read_beat == BEATS_PER_LINE - 1;
      end else begin
        m_rvalid <= 1'b0;
        m_rlast  <= 1'b0;
      end

      // Write responses
      if (b_taken) void'(write_responses.pop_front());
      if (write_responses.size() > 0) begin
        m_bvalid <= 1'b1;
        m_bid <= write_responses[0];
        m_bresp <= RESP_OKAY;
      end else begin
        m_bvalid <= 1'b0;
      end
    end
  end

  // APB requester
  task automatic apb_transfer(input logic write, input logic [APB_ADDR_W-1:0] address,
                              input logic [APB_DATA_W-1:0] write_data,
                              output logic [APB_DATA_W-1:0] read_data);
    @(posedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= address;
    pwdata <= write_data;
    pstrb <= write ? '1 : '0;

    @(posedge clk);
    penable <= 1'b1;
    do @(negedge clk); while (pready !== 1'b1);
    read_data = prdata;
    if (pslverr !== 1'b0) fail($sformatf("APB access to %h answered PSLVERR %b", address, pslverr));

    @(posedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic apb_read(input logic [APB_ADDR_W-1:0] address,
                          input logic [APB_DATA_W-1:0] expected);
    logic [APB_DATA_W-1:0] data;
    begin_step($sformatf("APB read of %h", address), STEP_LIMIT);
    apb_transfer(1'b0, address, '0, data);
    if (data !== expected) begin
      fail($sformatf("APB read of %h gave %h, not %h", address, data, expected));
    end
    apb_done++;
  endtask

  task automatic apb_write(input logic [APB_ADDR_W-1:0] address, input logic [APB_DATA_W-1:0] data);
    logic [APB_DATA_W-1:0] unused;
    begin_step($sformatf("APB write of %h", address), STEP_LIMIT);
    apb_transfer(1'b1, address, data, unused);
    apb_done++;
  endtask

  // Subordinate requests
  task automatic axi_read(input hs_addr_t address, input logic [S_ID_W-1:0] id,
                          input logic [31:0] seed, output longint unsigned cycles);
    int unsigned beat;
    longint unsigned start;

    begin_step($sformatf("read of %h", address), STEP_LIMIT);
    start = cycle;
    @(posedge clk);
    s_arvalid <= 1'b1;
    s_arid <= id;
    s_araddr <= address;
    s_arlen <= 8'd1;
    s_arsize <= 3'd5;
    s_arburst <= 2'd1;
    s_aruser <= USER;
    do @(negedge clk); while (s_arready !== 1'b1);

    @(posedge clk);
    s_arvalid <= 1'b0;
    s_rready  <= 1'b1;
    beat = 0;
    while (beat < BEATS_PER_LINE) begin
      @(negedge clk);
      if (s_rvalid === 1'b1) begin
        if (s_rid !== id || s_rresp !== RESP_OKAY) begin
          fail($sformatf("read of %h beat %0d has RID %h RRESP %b", address, beat, s_rid, s_rresp));
        end
        if (s_rlast !== (beat == BEATS_PER_LINE - 1)) begin
          fail($sformatf("read of %h beat %0d has RLAST %b", address, beat, s_rlast));
        end
        if (s_rdata !== pattern(address + hs_addr_t'(beat * BEAT_BYTES), seed)) begin
          fail($sformatf("read of %h beat %0d returned %h", address, beat, s_rdata));
        end
        beat++;
      end
    end

    @(posedge clk);
    s_rready <= 1'b0;
    cycles = cycle - start;
    reads_done++;
  endtask

  task automatic axi_write(input hs_addr_t address, input logic [S_ID_W-1:0] id,
                           output longint unsigned cycles);
    bit address_sent;
    bit aw_now;
    bit w_now;
    int unsigned beat;
    longint unsigned start;

    begin_step($sformatf("write of %h", address), STEP_LIMIT);
    start = cycle;
    @(posedge clk);
    s_awvalid <= 1'b1;
    s_awid <= id;
    s_awaddr <= address;
    s_awlen <= 8'd1;
    s_awsize <= 3'd5;
    s_awburst <= 2'd1;
    s_awuser <= USER;
    s_wvalid <= 1'b1;
    s_wdata <= pattern(address, WRITE_SEED);
    s_wstrb <= '1;
    s_wlast <= 1'b0;

    address_sent = 1'b0;
    beat = 0;
    while (!address_sent || beat < BEATS_PER_LINE) begin
      @(negedge clk);
      aw_now = s_awvalid && s_awready === 1'b1;
      w_now  = s_wvalid && s_wready === 1'b1;
      @(posedge clk);
      if (aw_now) begin
        address_sent = 1'b1;
        s_awvalid <= 1'b0;
      end
      if (w_now) begin
        beat++;
        if (beat < BEATS_PER_LINE) begin
          s_wdata <= pattern(address + hs_addr_t'(beat * BEAT_BYTES), WRITE_SEED);
          s_wlast <= beat == BEATS_PER_LINE - 1;
        end else begin
          s_wvalid <= 1'b0;
          s_wlast  <= 1'b0;
        end
      end
    end

    s_bready <= 1'b1;
    do @(negedge clk); while (s_bvalid !== 1'b1);
    if (s_bid !== id || s_bresp !== RESP_OKAY) begin
      fail($sformatf("write of %h has BID %h BRESP %b", address, s_bid, s_bresp));
    end

    @(posedge clk);
    s_bready <= 1'b0;
    cycles = cycle - start;
    writes_done++;
  endtask

  initial begin
    logic [APB_DATA_W-1:0] status;
    longint unsigned read_cycles;
    longint unsigned write_cycles;
    longint unsigned reread_cycles;
    longint unsigned clean_cycles;
    longint unsigned start;

    {s_awid, s_awaddr, s_awlen, s_awsize, s_awburst, s_awuser, s_awvalid} = '0;
    {s_wdata, s_wstrb, s_wlast, s_wvalid, s_bready} = '0;
    {s_arid, s_araddr, s_arlen, s_arsize, s_arburst, s_aruser, s_arvalid, s_rready} = '0;
    {psel, penable, pwrite, paddr, pwdata, pstrb} = '0;
    cycle = 0;
    open_cycle = 0;
    checking = 1'b0;
    deadline = 0;

    // Reset
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    checking = 1'b1;

    // Initialisation walk
    begin_step("initialisation walk", INIT_LIMIT);
    status = '0;
    polls  = 0;
    while (status[0] !== 1'b1) begin
      apb_transfer(1'b0, ADDR_STATUS, '0, status);
      polls++;
    end
    init_cycles = cycle;
    $display("xstart: STATUS.INIT_DONE read as set %0d cycles after reset, after %0d polls",
             init_cycles, polls);
    begin_step("margin after the walk", MARGIN_CYCLES + 1);
    repeat (MARGIN_CYCLES) @(posedge clk);

    // Registers
    apb_read(ADDR_ID, ID_VALUE);
    apb_write(ADDR_MAINT_ADDR_LO, WRITE_ADDRESS[31:0]);
    apb_read(ADDR_MAINT_ADDR_LO, WRITE_ADDRESS[31:0]);
    apb_write(ADDR_MAINT_ADDR_HI, 32'(WRITE_ADDRESS[47:32]));
    apb_write(ADDR_IRQ_ENABLE, MAINT_DONE_BIT);
    apb_read(ADDR_IRQ_ENABLE, MAINT_DONE_BIT);

    // Traffic
    axi_read(READ_ADDRESS, READ_ID, MEMORY_SEED, read_cycles);
    $display("xstart: read miss of %h done in %0d cycles", READ_ADDRESS, read_cycles);
    axi_write(WRITE_ADDRESS, WRITE_ID, write_cycles);
    $display("xstart: full-line write of %h done in %0d cycles", WRITE_ADDRESS, write_cycles);
    axi_read(WRITE_ADDRESS, READ_ID, WRITE_SEED, reread_cycles);
    $display("xstart: read of the written line done in %0d cycles", reread_cycles);

    // Clean of the written line
    apb_write(ADDR_MAINT_CTRL, CLEAN_BY_ADDRESS);
    begin_step("clean of the written line", STEP_LIMIT);
    start  = cycle;
    status = '0;
    while (status[1] !== 1'b1) begin
      apb_transfer(1'b0, ADDR_MAINT_STATUS, '0, status);
    end
    clean_cycles = cycle - start;
    apb_done++;
    if (status[2] !== 1'b0) fail("clean of the written line reported an error");
    if (memory_beat(
            WRITE_ADDRESS
        ) !== pattern(
            WRITE_ADDRESS, WRITE_SEED
        ) || memory_beat(
            WRITE_ADDRESS + BEAT_BYTES
        ) !== pattern(
            WRITE_ADDRESS + BEAT_BYTES, WRITE_SEED
        )) begin
      fail("memory does not hold the cleaned line");
    end
    @(negedge clk);
    if (irq !== 1'b1) fail("no interrupt after the clean");
    apb_write(ADDR_IRQ_STATUS, MAINT_DONE_BIT);
    repeat (2) @(negedge clk);
    if (irq !== 1'b0) fail("interrupt still high after IRQ_STATUS was cleared");
    $display("xstart: clean of the written line done in %0d cycles", clean_cycles);

    begin_step("idle tail", TAIL_CYCLES + 1);
    repeat (TAIL_CYCLES) @(posedge clk);
    @(negedge clk);

    $display("xstart: ARREADY first high %0d cycles after reset", open_cycle);
    $display("xstart: AXI reads %0d, AXI writes %0d, APB accesses %0d", reads_done, writes_done,
             apb_done);
    $display("xstart: manager reads %0d, manager writes %0d", manager_reads, manager_writes);
    if (read_requests.size() != 0 || write_ids.size() != 0 || write_responses.size() != 0) begin
      fail("manager requests left unanswered");
    end
    finish_test();
  end

endmodule
