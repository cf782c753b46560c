// AXI4 memory model: latency, reordering across IDs, backpressure, error injection
module hs_tb_memory
  import hs_pkg::*;
  import hs_tb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic     [M_ID_W-1:0] awid_i,
    input  hs_addr_t              awaddr_i,
    input  logic     [       7:0] awlen_i,
    input  logic     [       2:0] awsize_i,
    input  logic     [       1:0] awburst_i,
    input  logic                  awvalid_i,
    output logic                  awready_o,
    input  hs_data_t              wdata_i,
    input  hs_strb_t              wstrb_i,
    input  logic                  wlast_i,
    input  logic                  wvalid_i,
    output logic                  wready_o,
    output logic     [M_ID_W-1:0] bid_o,
    output logic     [       1:0] bresp_o,
    output logic                  bvalid_o,
    input  logic                  bready_i,
    input  logic     [M_ID_W-1:0] arid_i,
    input  hs_addr_t              araddr_i,
    input  logic     [       7:0] arlen_i,
    input  logic     [       2:0] arsize_i,
    input  logic     [       1:0] arburst_i,
    input  logic                  arvalid_i,
    output logic                  arready_o,
    output logic     [M_ID_W-1:0] rid_o,
    output hs_data_t              rdata_o,
    output logic     [       1:0] rresp_o,
    output logic                  rlast_o,
    output logic                  rvalid_o,
    input  logic                  rready_i
);

  // Knobs: latencies in cycles, rates in percent. A fetch's first R beat is
  // offered read_latency cycles after its AR handshake, so with RREADY high
  // it is taken a cycle later.
  int unsigned                      read_latency = 20;
  int unsigned                      write_latency = 10;
  int unsigned                      jitter = 0;
  int unsigned                      beat_gap = 0;
  bit                               reorder = 0;
  int unsigned                      arready_pct = 100;
  int unsigned                      awready_pct = 100;
  int unsigned                      wready_pct = 100;
  int unsigned                      rgap_pct = 0;
  int unsigned                      bgap_pct = 0;
  int unsigned                      read_error_pct = 0;
  int unsigned                      write_error_pct = 0;

  // With reordering, a read beat or B that has been due this long is sent
  // ahead of the random choice, so none waits without limit
  int unsigned                      reorder_wait = 16 * NUM_MSHRS;

  // Environment bounds for the completion check, from the knobs and the
  // transfers in flight: the longest run of ARREADY, AWREADY or WREADY low,
  // the longest wait of an R beat after its AR or the previous beat, the
  // longest wait of B after the last W beat, and whether a knob stalls a
  // channel for good
  longint                           ready_low_bound;
  longint                           read_bound;
  longint                           write_bound;
  bit                               stalled;
  int unsigned                      arready_low_run;
  int unsigned                      awready_low_run;
  int unsigned                      wready_low_run;
  int unsigned                      r_gap_run;
  int unsigned                      b_gap_run;

  // Directed faults: the next fetch of a line fails on the given beats, and
  // the next few writes complete late
  bit          [BEATS_PER_LINE-1:0] fail_next_read          [hs_line_t];
  hs_resp_e                         fail_resp = RESP_SLVERR;
  int unsigned                      slow_writes = 0;

  // The next write of a line is answered this many cycles after its last W
  // beat, and with pass_late_b set a B not yet due lets later ones pass
  int unsigned                      slow_write_line         [hs_line_t];
  bit                               pass_late_b = 0;
  int unsigned                      slow_write_latency = 0;

  // B responses are held back while hold_b is set, and the next write of a
  // line in fail_next_write is answered with the given response
  bit                               hold_b = 0;
  hs_resp_e                         fail_next_write         [hs_line_t];

  typedef struct {
    int unsigned id;
    hs_line_t    line;
    longint      due;
    line_data_t  data;
    hs_resp_e    resp[BEATS_PER_LINE];
    int          beat;
  } read_t;

  typedef struct {
    int unsigned id;
    hs_line_t    line;
    line_data_t  data;
    line_strb_t  strb;
    int          beats;
    longint      due;
    hs_resp_e    resp;
  } write_t;

  hs_scoreboard sb;
  hs_mem_store  mem;
  read_t        reads           [$];
  write_t       writes          [$];
  write_t       responses       [$];
  int           r_sel;
  int           b_sel;
  longint       cycle;
  int unsigned  reads_accepted;
  int unsigned  read_beats;
  int unsigned  writes_accepted;

  // Address, last W beat and response cycles of every write, and address,
  // first R beat and last R beat cycles of every read, for order checks
  typedef struct {
    hs_line_t line;
    longint   aw_cycle;
    longint   w_cycle;
    longint   b_cycle;
  } write_event_t;
  write_event_t write_log      [$];
  int           write_log_index[int unsigned];

  typedef struct {
    hs_line_t line;
    longint   ar_cycle;
    longint   r_first_cycle;
    longint   r_cycle;
  } read_event_t;
  read_event_t read_log      [$];
  int          read_log_index[int unsigned];

  // A read of a line never goes out while a read or write of it is
  // outstanding, and a write never while another write of it is
  function automatic void check_line_free(string kind, hs_line_t line, bit check_reads);
    if (check_reads)
      foreach (reads[i])
      if (reads[i].line == line)
        protocol_error($sformatf("%s of line %h while a read of it is outstanding", kind, line));
    foreach (writes[i])
    if (writes[i].line == line)
      protocol_error($sformatf("%s of line %h while a write of it is outstanding", kind, line));
    foreach (responses[i])
    if (responses[i].line == line)
      protocol_error($sformatf("%s of line %h while a write of it awaits B", kind, line));
  endfunction

  function automatic bit chance(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  function automatic void protocol_error(string what);
    protocol_errors++;
    $error("memory: %s", what);
  endfunction

  function automatic longint due_time(int unsigned latency);
    return cycle + latency + ((jitter > 0) ? $urandom_range(jitter) : 0);
  endfunction

  function automatic void check_burst(string kind, hs_addr_t addr, logic [7:0] len,
                                      logic [2:0] size, logic [1:0] burst);
    if (len != 8'(BEATS_PER_LINE - 1) || size != 3'($clog2(
            BEAT_BYTES
        )) || burst != BURST_INCR || addr[OFFSET_W-1:0] != '0)
      protocol_error($sformatf(
                     "%s burst addr %h len %0d size %0d burst %0d is not one aligned line",
                     kind,
                     addr,
                     len,
                     size,
                     burst
                     ));
  endfunction

  // A test holds fetches with a long read latency and lets them go here
  function automatic void release_reads();
    foreach (reads[i]) if (reads[i].due > cycle) reads[i].due = cycle;
  endfunction

  function automatic bit idle();
    return reads.size() == 0 && writes.size() == 0 && responses.size() == 0;
  endfunction

  // Oldest due entry per ID is eligible; with reordering any of them is taken
  function automatic int pick_read();
    int chosen = -1;
    int eligible[$];
    for (int i = 0; i < reads.size(); i++) begin
      bit older_same_id = 0;
      for (int j = 0; j < i; j++) if (reads[j].id == reads[i].id) older_same_id = 1;
      if (!older_same_id && reads[i].due <= cycle) eligible.push_back(i);
      if (!reorder) break;
    end
    if (eligible.size() == 0) return -1;
    chosen = reorder ? eligible[$urandom_range(eligible.size()-1)] : eligible[0];
    foreach (eligible[k])
    if (reads[eligible[k]].due + reorder_wait <= cycle && reads[eligible[k]].due < reads[chosen].due)
      chosen = eligible[k];
    return chosen;
  endfunction

  function automatic int pick_response();
    int chosen;
    int eligible[$];
    for (int i = 0; i < responses.size(); i++) begin
      bit older_same_id = 0;
      for (int j = 0; j < i; j++) if (responses[j].id == responses[i].id) older_same_id = 1;
      if (!older_same_id && responses[i].due <= cycle) eligible.push_back(i);
      if (!reorder && (!pass_late_b || eligible.size() > 0)) break;
    end
    if (eligible.size() == 0) return -1;
    chosen = reorder ? eligible[$urandom_range(eligible.size()-1)] : eligible[0];
    foreach (eligible[k])
    if (responses[eligible[k]].due + reorder_wait <= cycle &&
        responses[eligible[k]].due < responses[chosen].due)
      chosen = eligible[k];
    return chosen;
  endfunction

  always_ff @(posedge clk_i) cycle <= cycle + 1;

  // Read address and data
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arready_o <= 1'b0;
      rvalid_o  <= 1'b0;
      reads.delete();
      r_sel = -1;
      arready_low_run = 0;
      r_gap_run = 0;
    end else begin
      if (arvalid_i && arready_o) begin
        read_t rd;
        check_burst("read", araddr_i, arlen_i, arsize_i, arburst_i);
        rd.id   = arid_i;
        rd.line = line_of_addr(araddr_i);
        rd.due  = due_time(read_latency);
        rd.data = mem.read(rd.line);
        rd.beat = 0;
        check_line_free("read", rd.line, 1);
        read_log_index[rd.id] = read_log.size();
        read_log.push_back('{rd.line, cycle, -1, -1});
        for (int b = 0; b < BEATS_PER_LINE; b++) rd.resp[b] = RESP_OKAY;
        if (fail_next_read.exists(rd.line)) begin
          automatic bit [BEATS_PER_LINE-1:0] halves = fail_next_read[rd.line];
          fail_next_read.delete(rd.line);
          for (int b = 0; b < BEATS_PER_LINE; b++) if (halves[b]) rd.resp[b] = fail_resp;
          if (halves[0]) halves = '1;
          sb.fill_error(rd.id, rd.line, halves);
        end else if (chance(read_error_pct)) begin
          automatic int unsigned half = $urandom_range(BEATS_PER_LINE - 1);
          automatic bit [BEATS_PER_LINE-1:0] halves = chance(30) ? '1 : BEATS_PER_LINE'(1 << half);
          for (int b = 0; b < BEATS_PER_LINE; b++)
          if (halves[b]) rd.resp[b] = chance(50) ? RESP_SLVERR : RESP_DECERR;
          // Fill beats arrive in order, so an error on beat 0 spoils both halves
          if (halves[0]) halves = '1;
          sb.fill_error(rd.id, rd.line, halves);
        end
        reads.push_back(rd);
        reads_accepted++;
      end
      arready_low_run = (arvalid_i && !arready_o) ? arready_low_run + 1 : 0;
      arready_o <= chance(arready_pct) ||
          (arready_pct > 0 && arready_low_run >= low_run_cap(100 - arready_pct));

      if (rvalid_o && rready_i) begin
        read_beats++;
        if (reads[r_sel].beat == 0) read_log[read_log_index[reads[r_sel].id]].r_first_cycle = cycle;
        reads[r_sel].beat++;
        if (reads[r_sel].beat == BEATS_PER_LINE) begin
          read_log[read_log_index[reads[r_sel].id]].r_cycle = cycle;
          reads.delete(r_sel);
        end else if (beat_gap > 0) reads[r_sel].due = cycle + beat_gap;
        rvalid_o <= 1'b0;
        r_sel = -1;
      end
      if (!rvalid_o || rready_i) begin
        automatic bit gap = chance(rgap_pct) && r_gap_run < low_run_cap(rgap_pct);
        automatic int i;
        r_gap_run = gap ? r_gap_run + 1 : 0;
        i = gap ? -1 : pick_read();
        if (i >= 0) begin
          r_sel = i;
          rid_o    <= M_ID_W'(reads[i].id);
          rdata_o  <= reads[i].data[reads[i].beat*DATA_W+:DATA_W];
          rresp_o  <= reads[i].resp[reads[i].beat];
          rlast_o  <= reads[i].beat == BEATS_PER_LINE - 1;
          rvalid_o <= 1'b1;
        end
      end
    end
  end

  // Write address, data and response
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awready_o <= 1'b0;
      wready_o  <= 1'b0;
      bvalid_o  <= 1'b0;
      writes.delete();
      responses.delete();
      b_sel = -1;
      awready_low_run = 0;
      wready_low_run = 0;
      b_gap_run = 0;
    end else begin
      if (awvalid_i && awready_o) begin
        write_t wr;
        check_burst("write", awaddr_i, awlen_i, awsize_i, awburst_i);
        wr.id    = awid_i;
        wr.line  = line_of_addr(awaddr_i);
        wr.data  = '0;
        wr.strb  = '0;
        wr.beats = 0;
        wr.resp  = chance(write_error_pct) ? RESP_SLVERR : RESP_OKAY;
        if (fail_next_write.exists(wr.line)) begin
          wr.resp = fail_next_write[wr.line];
          fail_next_write.delete(wr.line);
        end
        check_line_free("write", wr.line, 0);
        writes.push_back(wr);
        write_log_index[wr.id] = write_log.size();
        write_log.push_back('{wr.line, cycle, -1, -1});
        writes_accepted++;
      end

      // Data beats go to the oldest write still missing data
      if (wvalid_i && wready_o) begin
        automatic int i = -1;
        for (int k = 0; k < writes.size(); k++)
        if (i < 0 && writes[k].beats < BEATS_PER_LINE) i = k;
        // Bytes whose strobe is low may carry anything, even unknown bits
        for (int j = 0; j < BEAT_BYTES; j++)
        if (wstrb_i[j] && $isunknown(wdata_i[j*8+:8]))
          protocol_error($sformatf("W byte %0d is strobed and unknown", j));
        if (i < 0) protocol_error("W beat with no write address");
        else begin
          writes[i].data[writes[i].beats*DATA_W+:DATA_W] = wdata_i;
          writes[i].strb[writes[i].beats*BEAT_BYTES+:BEAT_BYTES] = wstrb_i;
          writes[i].beats++;
          if (wlast_i != (writes[i].beats == BEATS_PER_LINE))
            protocol_error($sformatf("WLAST %0d at beat %0d", wlast_i, writes[i].beats - 1));
          if (writes[i].beats == BEATS_PER_LINE) begin
            automatic write_t done = writes[i];
            writes.delete(i);
            write_log[write_log_index[done.id]].w_cycle = cycle;
            if (done.resp == RESP_OKAY) mem.write(done.line, done.data, done.strb);
            sb.mem_write(done.line, done.data, done.strb);
            if (done.resp != RESP_OKAY) sb.writeback_lost(done.line);
            done.due = due_time(write_latency);
            if (slow_writes > 0) begin
              done.due = cycle + slow_write_latency;
              slow_writes--;
            end
            if (slow_write_line.exists(done.line)) begin
              done.due = cycle + slow_write_line[done.line];
              slow_write_line.delete(done.line);
            end
            responses.push_back(done);
          end
        end
      end
      awready_low_run = (awvalid_i && !awready_o) ? awready_low_run + 1 : 0;
      awready_o <= chance(awready_pct) ||
          (awready_pct > 0 && awready_low_run >= low_run_cap(100 - awready_pct));
      begin
        automatic bit missing = 0;
        foreach (writes[k]) if (writes[k].beats < BEATS_PER_LINE) missing = 1;
        wready_low_run = (wvalid_i && !wready_o && missing) ? wready_low_run + 1 : 0;
        wready_o <= missing && (chance(wready_pct) ||
            (wready_pct > 0 && wready_low_run >= low_run_cap(100 - wready_pct)));
      end

      if (bvalid_o && bready_i) begin
        write_log[write_log_index[responses[b_sel].id]].b_cycle = cycle;
        sb.mem_b(responses[b_sel].line, responses[b_sel].resp, cycle);
        responses.delete(b_sel);
        bvalid_o <= 1'b0;
        b_sel = -1;
      end
      if (!bvalid_o || bready_i) begin
        automatic bit gap = hold_b || (chance(bgap_pct) && b_gap_run < low_run_cap(bgap_pct));
        automatic int i;
        b_gap_run = gap ? b_gap_run + 1 : 0;
        i = gap ? -1 : pick_response();
        if (i >= 0) begin
          b_sel = i;
          bid_o    <= M_ID_W'(responses[i].id);
          bresp_o  <= responses[i].resp;
          bvalid_o <= 1'b1;
        end
      end
    end
  end

  // Environment bounds. This stays the last process of the module, because
  // a process placed above the others would change their random seeds.
  always @(posedge clk_i) begin
    automatic longint read_wait = read_latency + jitter;
    automatic longint write_wait = write_latency + jitter;
    automatic longint ready_caps[3] = '{
        low_run_cap(100 - arready_pct),
        low_run_cap(100 - awready_pct),
        low_run_cap(100 - wready_pct)
    };

    foreach (reads[i]) if (reads[i].due - cycle > read_wait) read_wait = reads[i].due - cycle;
    if (slow_writes > 0 && slow_write_latency > write_wait) write_wait = slow_write_latency;
    foreach (slow_write_line[line])
    if (slow_write_line[line] > write_wait) write_wait = slow_write_line[line];
    foreach (responses[i])
    if (responses[i].due - cycle > write_wait) write_wait = responses[i].due - cycle;

    // Every other fetch or write can be ahead on R or B, each beat after a
    // run of gaps
    read_bound = read_wait + (reorder ? reorder_wait : 0) +
        NUM_MSHRS * (BEATS_PER_LINE * (longint'(low_run_cap(rgap_pct)) + 1) + beat_gap);
    write_bound = write_wait + (reorder ? reorder_wait : 0) +
        NUM_OWT * (longint'(low_run_cap(bgap_pct)) + 1);

    ready_low_bound = 0;
    foreach (ready_caps[i]) if (ready_caps[i] > ready_low_bound) ready_low_bound = ready_caps[i];
    stalled = arready_pct == 0 || awready_pct == 0 || wready_pct == 0 || rgap_pct >= 100 ||
        bgap_pct >= 100 || hold_b;
  end

endmodule
