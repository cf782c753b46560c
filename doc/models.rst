Protocol models
===============

Two Murphi models check the line protocol at the smallest sizes where
requests meet on one line. The message model (``model/hs_line_msg.m``) takes
every commit as one atomic step and checks what the MSHRs, the writeback
buffer and the outstanding writes do with it. The pipeline model
(``model/hs_line_pipe.m``) runs one tag-pipeline bank cycle by cycle and
checks that the issue checks, which read registered copies of those tables,
never let a request issue against stale state. ``make model`` generates both
verifiers with Rumur, compiles them and runs them outside CI. Any error, and
any run longer than five minutes, fails the target.

Data is abstract in both. A line starts with a value of its own, each write
stores its own number, and any write sets the whole line.

Message model
-------------

The message model has one set of one way, two lines, two requesters with
three requests between them, two MSHRs, two WBB entries, two OWT entries and
one fill error. Memory serves reads and writes in any order. It checks that
a read returns the last write before it in commit order, that no line has
two MSHRs or two outstanding writes, that responses leave in order per
requester, and that memory and cache agree with the last write once
everything is idle. It leaves the pipeline timing to the pipeline model. On
two threads it explores 11.7 million states in 109 s and finds no error.

Pipeline model
--------------

The state is the bank queue, the four stage registers behind issue, the tags
of one set, the MSHRs, the WBB, the OWT, the registered search, memory and
the last value written to each line. One rule is the clock edge. It computes
every next-state value from the current state, and its ruleset parameters
are the environment's choices for that cycle:

* the request that arrives from the ingress, if any (line and kind);
* the predictor's bypass bit and the victim way, for an operation in decide;
* which MSHRs receive their fill or forward;
* which WBB entries advance by one step (readout done, AW sent, W burst done);
* which OWT entries receive their B response.

A set of choices is allowed only when each of them changes the state, so
every rule that fires is a different cycle.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Stage
     - What the model does
   * - Issue
     - A replay goes first, else the oldest request that passes the checks:
       no operation to its set in lookup to commit, no older queued request
       to its line, no MSHR, write-around or OWT entry of its line in the
       registered search, and an MSHR and a WBB entry free beyond those that
       operations in flight have reserved. A request whose line has a full
       WBB entry pins the newest one.
   * - Lookup
     - Reads the tags.
   * - Check
     - Holds the lookup result.
   * - Decide
     - Reads the pending ways of this cycle and takes the outcome: hit,
       bypass (reads only), allocation of the chosen victim, or no
       allocation when every way is pending.
   * - Commit
     - Writes the tag, reads out a dirty victim into a new WBB entry,
       allocates the MSHR (with the pinned entry as its forward) or the
       write-around entry, returns unused credits and releases the pin.

The registered search holds four results for each line: whether an MSHR
holds it, whether a write-around of it is buffered, whether an OWT entry
holds it, and which full WBB entry is its newest. With the bypass, the
register is loaded at each edge from the tables as they will be after that
edge, which adds the commit stage's allocations and drops the frees of the
cycle. The OWT entries that the memory port allocated in the same cycle are
left out unless ``AW_BYPASS`` is set. Without the bypass, the register is
loaded from the tables before the edge. Every issue compares what it used
with the live tables and fails on any difference.

The memory side is abstract. A fill, a victim readout, an AW, a W burst and a
B response each come in any later cycle. Memory reads the line's value when
the fill returns, and a write takes effect at its B response, which comes
after its W burst. One AW is sent per cycle.

Sizes
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Constant
     - Default
     - Also run
   * - ``NUM_SETS``, ``NUM_LINES``
     - 1, 2
     - 2, 3
   * - ``NUM_WAYS``
     - 1
     - 2
   * - ``NUM_OPS`` (requests in total)
     - 3
     - 4
   * - ``QUEUE_DEPTH``
     - 2
     - 3
   * - ``NUM_MSHRS``, ``NUM_WBB``, ``NUM_OWT``
     - 2, 2, 2
     - 

With one set, the same-set hold keeps one operation in flight, so the two-set
runs are the ones in which credits are reserved by more than one operation.

Checks
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Property
     - Checked
   * - No request issues against stale table state
     - at every issue, against the live MSHR, WBB and OWT entries of its line
   * - A line is held by at most one MSHR
     - invariant
   * - A read returns the last write before it in commit order
     - at a read hit's commit and at a read miss's fill
   * - Two writebacks of one line reach memory in commit order
     - at every B response, and as an invariant of one OWT entry per line
   * - No read of a line goes to memory while a write of it is outstanding
     - at the commit of every miss that fetches from memory
   * - A forward reads a live full entry of its line, and a pending way keeps
       its line
     - invariants
   * - Memory and cache agree with the last write when idle
     - invariant
   * - No deadlock
     - stuttering detection: a state in which every allowed choice leads back
       to the same state fails. Once every request has finished the model
       restarts, so the idle end state does not count.

Left out
~~~~~~~~

The second bank and the one-prediction-per-cycle rule, the tag SRAM's single
port, the data-queue credits, partition masks, tag ECC, fill and write errors
with the fill invalidate, MSHR merging (not built), response order per ID and
the replacement policy. The victim and the bypass bit are free choices, which
covers every decision the policy can take. Replays take no credit and no pin,
because they always hit.

What we had to decide
~~~~~~~~~~~~~~~~~~~~~

A pin taken at issue holds its WBB entry from that same cycle. Our first
version freed an entry whose W burst finished in the cycle a read pinned it,
and the read's forward then read a freed entry. The tag pipeline's pin and
the eviction unit's release are therefore compared in the same cycle.

A WBB entry frees in the cycle its W burst is done and no pin is left. The B
response may come before that, but never before the W burst.

The plan corrects the registered search with the commit stage's allocations
and the tables' frees only. An OWT entry is allocated by the memory port
instead, when the AW is sent, and the search shows it one cycle late. With
the plan's bypass alone the model finds a read that issues in the cycle after
its line's AW. That read still finds the line's full WBB entry, pins it and
forwards from it, so no data goes wrong: with the OWT check of the issue
assertion removed, the model finds no other error at the sizes below. The
issue rule says the checks are exact, so the model corrects the OWT search
with the previous cycle's AW as well (``AW_BYPASS``), as the tag queue does.

Results
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 38 24 14 24

   * - Run
     - States
     - Time
     - Result
   * - Default
     - 10,984
     - 5 s
     - no error
   * - Two ways
     - 22,886
     - 18 s
     - no error
   * - Two sets, three lines
     - 54,087
     - 38 s
     - no error
   * - Four requests, queue of 3
     - 114,713
     - 61 s
     - no error
   * - Four requests, queue of 3, two ways
     - 248,549
     - 168 s
     - no error
   * - Default without the bypass
     - about 200
     - under 1 s
     - stale MSHR check (below)
   * - Default with the plan's bypass only
     - about 6,000
     - 3 s
     - stale OWT check (below)
   * - As above, OWT check removed, four requests, two ways
     - 276,953
     - 208 s
     - no error

Times are on two threads. A run that stops at an error explores a slightly
different number of states each time, because the threads race. To check that the checks can fail, we also ran the
default with one change each. All of these fail as listed.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Change
     - Failure found
   * - Same-set hold leaves out the commit stage
     - a read hit returns data other than the last write
   * - A WBB entry sends its AW behind an older entry of its line
     - two writebacks of one line reach memory out of order
   * - The release of a WBB entry ignores pins
     - a forward reads a freed entry
   * - A replay is held by its own MSHR
     - deadlock
   * - A fill is not written into its way
     - memory and cache disagree when idle

Counterexamples
~~~~~~~~~~~~~~~

Each case below is the shortest that the model found, in bank cycles. A
request "arrives" when the ingress presents it, and it can issue in the next
cycle. L0 and L1 are two lines of one set with one way. Each is a directed
top-level test that sweeps the second request around the first one's commit:
the first case is ``same_line`` (pattern 0), and the others are, in order,
``seq_fill_write``, ``seq_bypass_write``, ``seq_around_read``, ``seq_wb_aw``
and ``seq_wb_w``.

.. list-table::
   :header-rows: 1
   :widths: 18 50 32

   * - Found by
     - Sequence
     - Failure without the fix
   * - No bypass
     - Read A of L0 arrives in cycle 0, issues in 1, misses and commits in
       5 with an allocation. Read B of L0 arrives in any cycle from 1 to 5,
       waits on the same-set hold and issues in 6.
     - B passes the MSHR check and hits the new tag before the fill.
   * - No bypass
     - As above with a full-line write B of L0.
     - B hits the pending way, and the fill then overwrites its data.
   * - No bypass
     - Read A of L0 arrives in 0 and is bypassed at its commit in 5. A
       partial write B of L0 arrives in 1 and issues in 6.
     - B misses and takes a second MSHR for L0.
   * - No bypass
     - Read A of L0 allocates the way (commit in 5). A full-line write B of
       L1 issues in 6 and is written around at its commit in 10. Read C of
       L1 arrives in 10 and issues in 11.
     - C fetches L1 from memory before the write-around reaches it.
   * - Plan's bypass only
     - A full-line write of L0 arrives in 0 and allocates at its commit in 5.
       A full-line write of L1 arrives in 5, issues in 6 and evicts dirty L0
       into the WBB at its commit in 10. The readout ends in 11 and the AW
       is sent in 12, when read C of L0 arrives. C issues in 13.
     - C passes the OWT check and forwards from the WBB entry.
   * - First version
     - As above, but C issues in the cycle in which the W burst of L0 is
       done.
     - The entry is released under C's pin, and C forwards from a freed
       entry.
