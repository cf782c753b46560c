// AXI5 requester model: queued bursts, random valid timing, R and B backpressure
module hs_tb_requester
  import hs_pkg::*;
  import hs_tb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    output logic     [  S_ID_W-1:0] awid_o,
    output hs_addr_t                awaddr_o,
    output logic     [         7:0] awlen_o,
    output logic     [         2:0] awsize_o,
    output logic     [         1:0] awburst_o,
    output logic                    awlock_o,
    output logic     [         3:0] awcache_o,
    output logic     [         2:0] awprot_o,
    output logic     [         5:0] awatop_o,
    output logic     [S_USER_W-1:0] awuser_o,
    output logic                    awvalid_o,
    input  logic                    awready_i,
    output hs_data_t                wdata_o,
    output hs_strb_t                wstrb_o,
    output logic                    wlast_o,
    output logic                    wvalid_o,
    input  logic                    wready_i,
    input  logic     [  S_ID_W-1:0] bid_i,
    input  logic     [         1:0] bresp_i,
    input  logic                    bvalid_i,
    output logic                    bready_o,
    output logic     [  S_ID_W-1:0] arid_o,
    output hs_addr_t                araddr_o,
    output logic     [         7:0] arlen_o,
    output logic     [         2:0] arsize_o,
    output logic     [         1:0] arburst_o,
    output logic                    arlock_o,
    output logic     [         3:0] arcache_o,
    output logic     [         2:0] arprot_o,
    output logic     [S_USER_W-1:0] aruser_o,
    output logic                    arvalid_o,
    input  logic                    arready_i,
    input  logic     [  S_ID_W-1:0] rid_i,
    input  hs_data_t                rdata_i,
    input  logic     [         1:0] rresp_i,
    input  logic                    rlast_i,
    input  logic                    rvalid_i,
    output logic                    rready_o
);

  // Knobs, in percent
  int unsigned  addr_gap_pct = 0;
  int unsigned  data_gap_pct = 0;
  int unsigned  rready_pct = 100;
  int unsigned  bready_pct = 100;

  // Environment bounds for the completion check: the longest run of RREADY
  // or BREADY low while valid is high, and whether either is held low for
  // good
  longint       response_low_bound;
  bit           response_stalled;
  int unsigned  rready_low_run;
  int unsigned  bready_low_run;

  hs_scoreboard sb;
  hs_txn        ar_queue         [$];
  hs_txn        aw_queue         [$];
  hs_txn        w_queue          [$];
  hs_txn        ar_current;
  hs_txn        aw_current;
  hs_txn        w_current;
  int           w_beat;
  longint       cycle;
  longint       last_progress;
  int unsigned  created;

  function automatic bit chance(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  // Queue a burst; the scoreboard sees it at its address handshake
  function automatic hs_txn read(sid_t id, hs_addr_t addr, int len, int size, bit [1:0] burst,
                                 bit [S_USER_W-1:0] user);
    hs_txn t = new();
    t.is_write = 0;
    t.id       = id;
    t.addr     = addr;
    t.len      = len;
    t.size     = size;
    t.burst    = burst;
    t.user     = user;
    t.atop     = '0;
    t.t_create = cycle;
    t.number   = created++;
    t.prepare();
    ar_queue.push_back(t);
    return t;
  endfunction

  function automatic hs_txn write(sid_t id, hs_addr_t addr, int len, int size, bit [1:0] burst,
                                  bit [S_USER_W-1:0] user, beat_data_t data[$], beat_strb_t strb[$],
                                  bit [5:0] atop = '0);
    hs_txn t = new();
    t.is_write = 1;
    t.id       = id;
    t.addr     = addr;
    t.len      = len;
    t.size     = size;
    t.burst    = burst;
    t.user     = user;
    t.atop     = atop;
    t.wdata    = data;
    t.wstrb    = strb;
    t.t_create = cycle;
    t.number   = created++;
    t.prepare();
    aw_queue.push_back(t);
    w_queue.push_back(t);
    return t;
  endfunction

  // An atomic of one beat. For AtomicCompare, value is the swap value and
  // compare the compare value, each placed in its half by the address, and
  // the burst is INCR or WRAP as the address requires unless one is given.
  // The strobes cover the container unless given.
  function automatic hs_txn atomic(sid_t id, hs_addr_t addr, int size, bit [5:0] atop,
                                   bit [S_USER_W-1:0] user, atomic_bytes_t value,
                                   atomic_bytes_t compare = '0, int len = 0, int burst = -1,
                                   beat_strb_t strb = '0, bit strb_given = 0);
    beat_data_t data[$];
    beat_strb_t strobes[$];
    beat_data_t beat = '0;
    beat_strb_t lanes = '0;
    int bytes = 1 << size;
    int lane = addr % BEAT_BYTES;
    int half = (atop == ATOP_COMPARE) ? bytes / 2 : bytes;
    int base = (bytes <= BEAT_BYTES) ? (lane / bytes) * bytes : 0;
    for (int i = 0; i < half && lane + i < BEAT_BYTES; i++)
      beat[(lane+i)*8+:8] = (atop == ATOP_COMPARE) ? compare[i*8+:8] : value[i*8+:8];
    if (atop == ATOP_COMPARE && half > 0)
      for (int i = 0; i < half && (lane ^ half) + i < BEAT_BYTES; i++)
        beat[((lane^half)+i)*8+:8] = value[i*8+:8];
    for (int j = base; j < base + bytes && j < BEAT_BYTES; j++) lanes[j] = 1;
    if (burst < 0)
      burst = (atop == ATOP_COMPARE && (addr % bytes) != 0) ? BURST_WRAP : BURST_INCR;
    for (int b = 0; b <= len; b++) begin
      data.push_back(beat);
      strobes.push_back(strb_given ? strb : lanes);
    end
    return write(id, addr, len, size, 2'(burst), user, data, strobes, atop);
  endfunction

  function automatic void flush();
    ar_queue.delete();
    aw_queue.delete();
    w_queue.delete();
  endfunction

  function automatic int unsigned queued();
    return ar_queue.size() + aw_queue.size() + w_queue.size() + (arvalid_o ? 1 : 0) +
        (awvalid_o ? 1 : 0) + (w_current != null ? 1 : 0);
  endfunction

  always_ff @(posedge clk_i) cycle <= cycle + 1;

  // Read address
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arvalid_o <= 1'b0;
      ar_current = null;
    end else begin
      if (arvalid_o && arready_i) begin
        ar_current.t_addr = cycle;
        last_progress = cycle;
        sb.read_accepted(ar_current);
        arvalid_o <= 1'b0;
        ar_current = null;
      end
      if (ar_current == null && ar_queue.size() > 0 && !chance(addr_gap_pct)) begin
        ar_current = ar_queue.pop_front();
        arid_o    <= ar_current.id;
        araddr_o  <= ar_current.addr;
        arlen_o   <= 8'(ar_current.len);
        arsize_o  <= 3'(ar_current.size);
        arburst_o <= ar_current.burst;
        aruser_o  <= ar_current.user;
        arvalid_o <= 1'b1;
      end
    end
  end

  // Write address
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awvalid_o <= 1'b0;
      aw_current = null;
    end else begin
      if (awvalid_o && awready_i) begin
        aw_current.t_addr = cycle;
        last_progress = cycle;
        aw_current.addr_done = 1;
        sb.write_accepted(aw_current);
        if (aw_current.data_done) sb.write_started(aw_current);
        awvalid_o <= 1'b0;
        aw_current = null;
      end
      if (aw_current == null && aw_queue.size() > 0 && !chance(addr_gap_pct)) begin
        aw_current = aw_queue.pop_front();
        awid_o    <= aw_current.id;
        awaddr_o  <= aw_current.addr;
        awlen_o   <= 8'(aw_current.len);
        awsize_o  <= 3'(aw_current.size);
        awburst_o <= aw_current.burst;
        awuser_o  <= aw_current.user;
        awatop_o  <= aw_current.atop;
        awvalid_o <= 1'b1;
      end
    end
  end

  // Write data, in address order
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wvalid_o <= 1'b0;
      w_current = null;
      w_beat    = 0;
    end else begin
      if (wvalid_o && wready_i) begin
        wvalid_o <= 1'b0;
        w_beat++;
        if (w_beat > w_current.len) begin
          w_current.t_data = cycle;
          w_current.data_done = 1;
          if (w_current.is_atomic) sb.atomic_data_accepted(w_current);
          if (w_current.addr_done) sb.write_started(w_current);
          w_current = null;
          w_beat    = 0;
        end
      end
      if (w_current == null && w_queue.size() > 0) w_current = w_queue.pop_front();
      if (w_current != null && (!wvalid_o || wready_i) && !chance(data_gap_pct)) begin
        wdata_o  <= w_current.wdata[w_beat];
        wstrb_o  <= w_current.wstrb[w_beat];
        wlast_o  <= (w_beat == w_current.len);
        wvalid_o <= 1'b1;
      end
    end
  end

  // Responses
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rready_o <= 1'b0;
      bready_o <= 1'b0;
      rready_low_run = 0;
      bready_low_run = 0;
    end else begin
      automatic int unsigned rready_cap = low_run_cap(100 - rready_pct);
      automatic int unsigned bready_cap = low_run_cap(100 - bready_pct);
      rready_low_run = (rvalid_i && !rready_o) ? rready_low_run + 1 : 0;
      bready_low_run = (bvalid_i && !bready_o) ? bready_low_run + 1 : 0;
      response_low_bound = (rready_cap > bready_cap) ? rready_cap : bready_cap;
      response_stalled = rready_pct == 0 || bready_pct == 0;

      if (rvalid_i && rready_o) begin
        sb.read_beat(cycle, rid_i, rdata_i, hs_resp_e'(rresp_i), rlast_i);
        last_progress = cycle;
      end
      if (bvalid_i && bready_o) begin
        sb.write_resp(cycle, bid_i, hs_resp_e'(bresp_i));
        last_progress = cycle;
      end
      rready_o <= chance(rready_pct) || (rready_pct > 0 && rready_low_run >= rready_cap);
      bready_o <= chance(bready_pct) || (bready_pct > 0 && bready_low_run >= bready_cap);
    end
  end

  assign awlock_o  = 1'b0;
  assign awcache_o = 4'b0011;
  assign awprot_o  = 3'b000;
  assign arlock_o  = 1'b0;
  assign arcache_o = 4'b0011;
  assign arprot_o  = 3'b000;

endmodule
