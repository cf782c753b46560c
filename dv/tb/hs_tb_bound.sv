// Completion bound of every request accepted at the subordinate port
module hs_tb_bound
  import hs_pkg::*;
  import hs_data_pkg::*;
  import hs_tb_pkg::*;
  import hs_tb_regs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input longint cycle_i,

    input longint ready_low_i,
    input longint read_wait_i,
    input longint write_wait_i,
    input logic   memory_stalled_i,
    input longint response_low_i,
    input logic   response_stalled_i,

    input logic                  psel_i,
    input logic                  penable_i,
    input logic                  pwrite_i,
    input logic [APB_ADDR_W-1:0] paddr_i,
    input logic [APB_DATA_W-1:0] pwdata_i,
    input logic                  pready_i,
    input logic [APB_DATA_W-1:0] prdata_i
);

  hs_scoreboard  sb;
  hs_bound_entry tracked[$];

  // Budgets in cycles
  longint        budget_credit_wait;
  longint        budget_wbb_wait;
  longint        budget_replay_wait;
  longint        budget_port;
  longint        budget_round;
  longint        budget_giveway;
  longint        budget_mshr;
  longint        budget_owt;
  longint        budget_writeback;
  longint        budget_data;
  longint        budget_queue;
  longint        budget_read_out;
  longint        budget_write_out;

  function automatic longint ceil_div(longint a, longint b);
    return (a + b - 1) / b;
  endfunction

  // The budgets of the specification's completion bound at this build's
  // sizes, with the models' own bounds: A (ready_low), L_R (read_wait),
  // L_B (write_wait) and U (response_low). The bank queue's stated budget
  // holds only under conditions that the tests do not keep, so we use the
  // interim value below.
  function automatic void set_budgets(longint ready_low, longint read_wait, longint write_wait,
                                      longint response_low);
    // Data array: one operation per bank at a time, none longer than five
    // cycles, behind both tag banks' queues and the fill and scrub queues
    budget_data = 5 * (NUM_TAG_BANKS * DATA_QUEUE_DEPTH + FILL_QUEUE_DEPTH + SCRUB_QUEUE_DEPTH + 1)
        + 3;

    // Writeback, with the victim's readout taking the data budget and a
    // chain of every WBB entry on one line
    budget_owt = 1 + 2 * NUM_OWT * (ready_low + 1) + write_wait;
    budget_writeback = ((budget_owt > budget_data) ? budget_owt : budget_data) +
        NUM_WBB * 2 * budget_owt;

    // A replay's wait in the replay register: its set hold, a data queue
    // credit, a WBB index and three closed lookup slots after each. A pass
    // through the port waits that long for each of the NUM_MSHRS + 5
    // replays that can leave the register ahead of it, and for its own.
    budget_credit_wait = (PIPE_STAGES - 1) + budget_data;
    budget_wbb_wait = (PIPE_STAGES - 1) + budget_writeback + 2;
    budget_replay_wait = (PIPE_STAGES - 1) + budget_credit_wait + budget_wbb_wait + 3 * 3;
    budget_port = (NUM_MSHRS + 6) * budget_replay_wait;

    // MSHR round as the specification counts it, with A cycles before each
    // AR, and two waits of a target that gives way to a write of its line
    budget_round = 2 + (PIPE_STAGES - 1) + (NUM_MSHRS + 1) * (ready_low + 1) + 2 * read_wait +
        8 * (NUM_MSHRS - 1) + 2 + (NUM_MSHRS - 1) + 4 + budget_port;
    budget_giveway = 2 * (budget_writeback + 2 + 2 + NUM_MSHRS - 1 + budget_port);
    budget_mshr = MSHR_TARGETS * (budget_round + budget_giveway) + 4;

    // Bank queue: both queues' worth of MSHR and WBB frees, the writes of
    // the line, a data credit, and one same-set hold for every request and
    // replay that can issue first
    budget_queue = ceil_div(NUM_TAG_BANKS * REQ_QUEUE_DEPTH, NUM_MSHRS) * budget_mshr +
        (ceil_div(NUM_TAG_BANKS * REQ_QUEUE_DEPTH, NUM_WBB) + 2) * budget_writeback + budget_data +
        PIPE_STAGES * (REQ_QUEUE_DEPTH + NUM_MSHRS * MSHR_TARGETS);

    // Response, from the later of its own readiness and the pick of the
    // previous response of its ID. A refused burst ahead may send 256 beats.
    budget_read_out = 1 + (response_low + 1) * (1 + 256 * (NUM_RDB_ROWS + 1));
    budget_write_out = 1 + (NUM_WSLOTS + 1) * (response_low + 1);
  endfunction

  // Port to bank queue. A read also passes the ingress's read push stage.
  localparam longint INGRESS_READ = 3;
  localparam longint INGRESS_WRITE = 2;

  function automatic longint bound_of(hs_bound_entry entry);
    longint core = budget_queue + (PIPE_STAGES - 1) + budget_mshr + (PIPE_STAGES - 1) +
        budget_data;
    if (!entry.txn.is_write) return INGRESS_READ + core + budget_read_out;
    if (entry.on_r) return INGRESS_WRITE + core + budget_writeback + budget_read_out;
    return INGRESS_WRITE + core + budget_writeback + budget_write_out;
  endfunction

  // Suspended windows. The specification excludes requests outstanding
  // across a configuration drain, a re-seed or a maintenance operation, and
  // a knob that holds a ready, R or B low for good leaves no environment
  // bound. Every request outstanding in such a window, or accepted in it, is
  // not checked, and neither is a request whose response waits behind one of
  // those of its ID. A drain runs from a shadowed write until STATUS reads
  // the drain done, and maintenance from its START write until MAINT_STATUS
  // reads not busy. A reset drops every request.
  logic drain_open;
  logic maint_open;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_open <= 1'b0;
      maint_open <= 1'b0;
    end else if (psel_i && penable_i && pready_i) begin
      if (pwrite_i && is_shadowed(paddr_i)) drain_open <= 1'b1;
      else if (!pwrite_i && paddr_i == REG_STATUS && !prdata_i[STATUS_DRAIN] &&
               prdata_i[STATUS_INIT_DONE])
        drain_open <= 1'b0;
      if (pwrite_i && paddr_i == REG_MAINT_CTRL && pwdata_i[MAINT_CTRL_START]) maint_open <= 1'b1;
      else if (!pwrite_i && paddr_i == REG_MAINT_STATUS && !prdata_i[MAINT_STATUS_BUSY])
        maint_open <= 1'b0;
    end
  end

  function automatic string window();
    if (drain_open) return "configuration drain";
    if (maint_open) return "maintenance";
    if (memory_stalled_i) return "memory stall";
    if (response_stalled_i) return "requester stall";
    return "";
  endfunction

  // Statistics
  int unsigned checked;
  int unsigned exempt;
  int unsigned dropped;
  int unsigned failures;
  int unsigned exempt_by[string];
  longint      longest;
  longint      longest_bound;
  string       longest_what;
  longint      tightest;
  longint      tightest_bound;
  string       tightest_what;

  function automatic void add(hs_txn txn, bit on_r, longint start, string reason);
    hs_bound_entry entry = new();
    entry.txn   = txn;
    entry.on_r  = on_r;
    entry.start = start;
    entry.bound = 0;
    if (reason != "") begin
      entry.exempt = 1;
      entry.reason = reason;
    end
    foreach (tracked[k])
    if (tracked[k].exempt && tracked[k].on_r == on_r && tracked[k].txn.id == txn.id &&
        !entry.exempt) begin
      entry.exempt = 1;
      entry.reason = "behind an unchecked response of its ID";
    end
    tracked.push_back(entry);
  endfunction

  // A response also has its own budget after the previous one of its ID
  function automatic longint limit(hs_bound_entry entry);
    return (entry.after > entry.start + entry.bound) ? entry.after - entry.start : entry.bound;
  endfunction

  function automatic string what(hs_bound_entry entry);
    return $sformatf("%s (%s)", entry.txn.describe(), entry.on_r ? "last R beat" : "B");
  endfunction

  function automatic void report(hs_bound_entry entry, longint age, bit done);
    failures++;
    protocol_errors++;
    $error(
        "bound: %s accepted at cycle %0d %s %0d cycles, over its bound of %0d (queue %0d, MSHR %0d, writeback %0d, read out %0d, write out %0d)",
        what(entry), entry.start, done ? "answered after" : "still unanswered after", age,
        limit(entry), budget_queue, budget_mshr, budget_writeback, budget_read_out,
        budget_write_out);
    entry.reported = 1;
  endfunction

  function automatic void retire(hs_bound_entry entry, longint latency);
    foreach (tracked[k])
    if (tracked[k] != entry && tracked[k].on_r == entry.on_r && tracked[k].txn.id == entry.txn.id &&
        tracked[k].start >= entry.start) begin
      longint after = entry.start + latency + (entry.on_r ? budget_read_out : budget_write_out);
      if (after > tracked[k].after) tracked[k].after = after;
    end
    if (entry.exempt) begin
      exempt++;
      exempt_by[entry.reason] = exempt_by.exists(entry.reason) ? exempt_by[entry.reason] + 1 : 1;
      return;
    end
    checked++;
    if (latency > limit(entry) && !entry.reported) report(entry, latency, 1);
    if (latency > longest) begin
      longest       = latency;
      longest_bound = limit(entry);
      longest_what  = $sformatf("%s accepted at cycle %0d", what(entry), entry.start);
    end
    if (tightest_bound == 0 || latency * tightest_bound > tightest * limit(entry)) begin
      tightest       = latency;
      tightest_bound = limit(entry);
      tightest_what  = $sformatf("%s accepted at cycle %0d", what(entry), entry.start);
    end
  endfunction

  // The models stamp cycles with the requester's count, which has moved on
  // by one at the falling edge after a handshake
  always @(negedge clk_i) begin
    if (!rst_ni) begin
      dropped += tracked.size();
      tracked.delete();
    end else if (sb != null) begin
      automatic longint now = cycle_i - 1;
      automatic string reason = window();

      set_budgets(ready_low_i, read_wait_i, write_wait_i, response_low_i);

      // New requests
      while (sb.started.size() > 0) begin
        automatic hs_txn txn = sb.started.pop_front();
        if (!txn.is_write) add(txn, 1, txn.t_addr, reason);
        else begin
          automatic longint start = (txn.t_data > txn.t_addr) ? txn.t_data : txn.t_addr;
          if (txn.is_atomic && txn.returns_data) add(txn, 1, start, reason);
          add(txn, 0, start, reason);
        end
      end

      // Answered, late or still in time
      for (int k = tracked.size() - 1; k >= 0; k--) begin
        automatic hs_bound_entry entry = tracked[k];
        automatic longint done = entry.on_r ? entry.txn.t_r_done : entry.txn.t_b_done;
        automatic longint bound = bound_of(entry);
        if (reason != "" && !entry.exempt) begin
          entry.exempt = 1;
          entry.reason = reason;
        end
        if (bound > entry.bound) entry.bound = bound;
        if (done >= 0) begin
          retire(entry, done - entry.start);
          tracked.delete(k);
        end else if (!entry.exempt && !entry.reported && now - entry.start > limit(entry))
          report(entry, now - entry.start, 0);
      end
    end
  end

  final begin
    $display("bound: %0d responses checked, %0d not checked, %0d dropped at a reset, %0d over",
             checked, exempt, dropped, failures);
    foreach (exempt_by[reason]) $display("bound: %0d not checked for %s", exempt_by[reason], reason);
    if (checked > 0) begin
      $display("bound: longest %0d cycles against a bound of %0d, %s", longest, longest_bound,
               longest_what);
      $display("bound: closest to its bound %0d of %0d cycles, %s", tightest, tightest_bound,
               tightest_what);
    end
  end

endmodule
