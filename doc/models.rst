Protocol models
===============

Two Murphi models check the line protocol at the smallest sizes where
requests meet on one line. The message model (``model/hs_line_msg.m``) takes
every commit as one atomic step and checks what the MSHRs, their target
lists, the writeback buffer and the outstanding writes do with it. The
pipeline model (``model/hs_line_pipe.m``) runs one tag-pipeline bank and the
MSHR file's replay port cycle by cycle. It checks that the issue checks and
the appends to target lists, which read registered copies of those tables,
never act on stale state, and that the port's pick, drop and release rules
send every list in order and never lose or strand a target.
``make model`` generates both verifiers with Rumur, compiles them and runs
them outside CI. Any error, and any run longer than five minutes, fails the
target.

Data is abstract in both. A line starts with a value of its own, each write
stores its own number, and any write sets the whole line.

Message model
-------------

The message model has one set of one way, two lines, two requesters with
three requests between them, two MSHRs of two targets each, two WBB entries,
two OWT entries and one fill error. Memory serves reads and writes in any
order. A request to a line with an MSHR is appended to its list while there
is room. After a fill the MSHR replays its targets into the filled way,
serves the reads ahead of the first write from the fill, answers the fill's
targets with SLVERR and invalidates its way, or re-arms with its first
remaining target, as the specification says. The model checks that a read
returns the last write before it in commit order, that the accesses to one
line commit in arrival order, that no line has two MSHRs or two outstanding
writes, that an MSHR frees only with an empty list, that every waiting
request is on its line's list, that responses leave in order per requester,
and that memory and cache agree with the last write once everything is
idle. A stuck state is an error. It leaves the pipeline timing to the
pipeline model.

Lines and requesters are declared as scalarsets, because nothing in the
model tells two lines or two requesters apart, and the verifier then
explores one state of each symmetric group. Without that the model with
target lists passes five minutes.

Pipeline model
--------------

The state is the bank queue, the four stage registers behind issue, the tags
of one set, the MSHRs with their target lists, the replay port, the WBB, the
OWT, the registered search, memory and the last value written to each line.
One rule is the clock edge. It computes every next-state value from the current
state, and its ruleset parameters are the environment's choices for that
cycle:

* the request that arrives from the ingress, if any (line and kind);
* the predictor's bypass bit and the victim way, for an operation in decide;
* which MSHRs receive their fill or forward, and which one fill fails;
* which WBB entries advance by one step (readout done, AW sent, W burst done);
* which OWT entry, if any, receives its B response.

A set of choices is allowed only when each of them changes the state, so
every rule that fires is a different cycle.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Stage
     - What the model does
   * - Issue
     - The replay register goes first when it passes its holds (below).
       Else the oldest request that passes the checks: no older queued
       request to its line and, with an MSHR on its line in the registered search, room
       in that MSHR's list, where it is appended. Without an MSHR it also
       needs no operation to its set in lookup to commit, no write-around or
       OWT entry of its line, and an MSHR and a WBB entry free beyond those
       that operations in flight have reserved. A request whose line has a
       full WBB entry pins the newest one.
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
       write-around entry, or re-arms the MSHR of a re-arm, returns unused
       credits and releases the pin. A served read checks the data it was
       given against the last write, and an invalidate clears the way.

An append lands before the fills and frees of its cycle, and a fill
completes only the targets held before it. The fill and every MSHR step
follow the specification's table for a fill that allocated, one that
allocated nothing and one that failed.

The registered search holds five results for each line: whether an MSHR
holds it and which, whether a write-around of it is buffered, whether an OWT
entry holds it, and which full WBB entry is its newest. With the bypass, the
register is loaded at each edge from the tables as they will be after that
edge, which adds the commit stage's allocations and drops the frees of the
cycle. The OWT entries that the memory port allocated in the same cycle are
left out unless ``AW_BYPASS`` is set. Without the bypass, the register is
loaded from the tables before the edge. Every issue and append compares
what it used with the live tables and fails on any difference.

The memory side is abstract. A fill, a victim readout, an AW, a W burst and a
B response each come in any later cycle. A fill arrives whole, or with
``TWO_BEATS`` as two beats in two cycles, either of which can fail. Memory
reads the line's value when the fill returns, and a write takes effect at its
B response, which comes after its W burst. One AW is sent per cycle.

Replay port
~~~~~~~~~~~

Every replay into the filled way, primary replay, served read, error
completion, invalidate and re-arm leaves its MSHR through the port's three
registers, as the specification describes them:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Register
     - What the model does
   * - Pick register
     - Round-robin pick over the registered request bits, leaving out the
       MSHR already in the register. It loads the MSHR, its registered kind
       and the ring slot of its target, the list head plus the MSHR's
       targets in flight.
   * - Read copy
     - Reads the target at that slot from the list as it is in the cycle the
       pick register moves on, and keeps it.
   * - Replay register
     - Holds the replay for issue, ahead of the queue, until the same-set
       hold passes. A re-arm also needs a WBB credit. When a write-around or
       OWT entry of its line is live, the replay gives way instead.

A register takes a new entry when it is empty or its own entry moves on.
Each MSHR keeps its count of targets in flight, a waiting mark, and a request
bit and kind computed from its state of the cycle before. Only a fill that is
done sets them from the new state, leaving out the append of its cycle. A
list changes only when a target issues. A target that gives way is dropped
with every other target of its MSHR in the port and a pick of that MSHR in
the same cycle, its count in flight drops to zero and the MSHR is marked
waiting. The OWT's valid bits are registered, and an entry whose bit falls
loads its line into a retirement register. In the next cycle this releases
a waiting MSHR of that line, which can be picked from the cycle after. An
OWT entry is offered for a new write only when its valid bit was low in the
cycle before as well, so its line still reads the retired line in the cycle
after the B.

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
     -
   * - ``NUM_WAYS``
     - 1
     - 2
   * - ``NUM_OPS`` (requests in total)
     - 3
     - 4
   * - ``QUEUE_DEPTH``
     - 2
     - 3
   * - ``NUM_MSHRS``, ``NUM_TARGETS``
     - 2, 2
     - 2, 3 (message model)
   * - ``NUM_WBB``, ``NUM_OWT``, fill errors
     - 2, 2, 1
     -
   * - ``TWO_BEATS`` (a fill in two beats, in two cycles)
     - 0
     - 1

Two targets are the proof build's size and the smallest at which a list
fills: with three requests to one line the third waits at issue.

Checks
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Property
     - Checked
   * - No request issues or is appended against stale table state
     - at every issue and append, against the live MSHR, WBB and OWT
       entries of its line
   * - A line is held by at most one MSHR
     - invariant
   * - Every waiting request is on its line's target list, and an MSHR
       frees only with an empty list
     - invariant, and at every free
   * - The accesses to one line commit in arrival order
     - at every commit
   * - A read returns the last write before it in commit order
     - at a read hit's commit, a read miss's fill and a served read's commit
   * - Two writebacks of one line reach memory in commit order
     - at every B response, and as an invariant of one OWT entry per line
   * - No read of a line goes to memory while a write of it is outstanding
     - at the commit of every miss that fetches from memory
   * - A forward reads a live full entry of its line, and a pending way keeps
       its line
     - invariants
   * - A replay hits its filled way, and a re-arm never hits
     - at decide and at commit
   * - A replay leaves its MSHR in list order, of the kind the MSHR sends
       now, and never while the MSHR waits
     - at every issue from the replay register
   * - A target is read inside its list, never from a row written in the
       same cycle, and only a live MSHR is picked
     - at every pick and read
   * - The targets in flight of an MSHR are exactly those in the port, and
       a waiting MSHR has none
     - invariants, and at every free
   * - At most one OWT entry retires per cycle
     - at every clock edge
   * - Memory and cache agree with the last write when idle
     - invariant
   * - No deadlock
     - stuttering detection: a state in which every allowed choice leads back
       to the same state fails, such as an MSHR that waits with no write of
       its line left to release it. Once every request has finished the
       model restarts, so the idle end state does not count.

The default run must also reach eight cover points: a served read commits, a
re-arm commits, a merged target replays into its filled way, a merged target
completes with a fill's error, an invalidate commits with a target appended
after the error, a request waits on a full list, a replay gives way, and an
OWT retirement releases a waiting MSHR.

Left out
~~~~~~~~

The second bank and the one-prediction-per-cycle rule, the tag SRAM's single
port, the data-queue credits, the WBB credits of replays other than re-arms,
the fill beats' way through the data array and the copy walk that holds the
target RAM's read port for served reads, partition masks, tag ECC, write
errors, atomics (which merge and order like a partial write), response order
per ID (the message model checks it, and the pipeline model checks the order
of commits per line) and the replacement policy. The victim and the bypass
bit are free choices, which covers every decision the policy can take. The default run brings a fill in as one beat, and only the
``TWO_BEATS`` run checks appends between the two beats and a failure of the
second beat after a good first one.

What we had to decide
~~~~~~~~~~~~~~~~~~~~~

An MSHR frees only with an empty list, and an append lands before the frees
of its cycle. With the free computed without the append of the same cycle
(``FREE_SEES_APPEND`` = 0), the model finds a read appended to an MSHR that
frees in that cycle, and the read is lost. The first counterexample below is
that case. The bank cannot see the free in time to hold the append, because
the free comes from the fill path in the same cycle, so the MSHR file keeps
the entry instead.

Every merged target commits once, in list order, through the tag pipeline,
whether it replays, is served from the fill, is answered with the fill's
error or re-arms the MSHR. The commits of one line then stay in arrival
order, which the model checks at every commit. Serving every read of a fill
that allocated nothing, also those behind a merged write
(``SERVE_PAST_WRITE`` = 1 in the message model), commits a read before an
older write of its line, so served reads stop at the first write.

A re-arm is a full decision, and it keeps the write holds and takes a WBB
credit, because a re-armed write can be written around and a re-armed read
fetches from memory. The model checks at every issue of a re-arm that no
write-around or OWT entry of its line is live.

Appends keep the same-set hold. The model also passes with appends exempt
from it (``MERGE_SET_HOLD`` = 0), so the hold costs only throughput and can
be dropped later.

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
forwards from it, so no data goes wrong. The issue rule says the checks are
exact, so the model corrects the OWT search with the previous cycle's AW as
well (``AW_BYPASS``), as the tag queue does.

For the replay port we keep a list's primary at its head, in a ring of
``NUM_TARGETS`` slots, where the RTL keeps the primary in a register beside
a ring of appended targets. A primary replay is then read from the list like
any other target. With two targets the ring wraps as soon as the primary
leaves, so a slot fixed at a pick is read after the head has moved, and a
later append reuses the slot behind it. A re-arm also stays at the head of
its list until its commit, where the RTL takes it off at issue and records
it as the primary at commit. Nothing else of that MSHR is picked between the
two, so the port sees no difference.

Every kind that the port sends obeys hold rule 4, the served reads, error
completions and invalidates included, which the model used to let through.
The tag pipeline applies the rule to the replay register from the live
tables, as the RTL does, so giving way needs no registered search.

The pick follows the RTL's round-robin pointer rather than a free choice.
With two MSHRs either one goes first, depending on the last grant, so both
orders are explored.

The write response channel carries one B per cycle, and the retirement
register takes one line per cycle, which the RTL asserts. The model used to
allow several B responses in one cycle and now allows one.

The request bits are one cycle late for appends, commits and releases, as
the specification allows. The model computes them from the state before each
edge, and for a fill that is done from the state the fill leaves, without the
append of its cycle, as the RTL does. A fill is done in the model in the
cycle it arrives (or its second beat does), so the cycles the RTL spends
queueing both beats to the data array are left out.

With the slot taken at the list head alone (``SLOT_AHEAD`` = 0), the model
finds a read outside the list, the last case but one below. ``make model``
runs that variant and requires the failure.

An OWT entry is offered only from the valid bits of the cycle before, and a
B retires its entry before the AW of the same cycle takes one. With the
entry offered in the cycle of its B (``OFFER_REGISTERED`` = 0), the model
finds the design review's case P1, the last case below, and ``make model``
requires that deadlock too.

Results
~~~~~~~

The table gives the runs of ``make model`` on the present models. The whole
target took 8 minutes of wall time on two threads, while other jobs kept
the machine's load at about 33 on 8 cores.

.. list-table::
   :header-rows: 1
   :widths: 44 18 12 26

   * - Run
     - States
     - Time
     - Result
   * - Message model, default
     - 3,031,717
     - 96 s
     - no error
   * - Pipeline model with the replay port, default
     - 58,214
     - 102 s
     - no error, every cover point reached
   * - Pipeline model without the bypass
     - 606
     - under 1 s
     - stale MSHR check (below)
   * - Pipeline model, free without the append
     - 2,385
     - 3 s
     - lost append (below)
   * - Pipeline model, pick slot at the list head
     - 10,358
     - 13 s
     - read outside the list (below)
   * - Pipeline model, OWT entry offered in the cycle of its B
     - 57,836
     - 92 s
     - waiting MSHR never released (below)

We also ran the pipeline model with the port by hand with four requests and
a queue of 2, under a load of 26 to 43. It found no error in 916,564 states
(2,126 s) and reached every cover point. That run was made before the OWT
offer could be weakened, which left the default run's 58,214 states as they
were. The runs below were made before the replay port was added to the
pipeline model, with the machine under a load of 60 to 100.

.. list-table::
   :header-rows: 1
   :widths: 44 18 12 26

   * - Run
     - States
     - Time
     - Result
   * - Message model, three targets
     - 3,032,722
     - 202 s
     - no error
   * - Pipeline model, default
     - 24,097
     - 75 s
     - no error, every cover point reached
   * - Pipeline model, fills in two beats
     - 38,511
     - 655 s
     - no error, every cover point reached
   * - Pipeline model, two ways
     - 52,417
     - 1,172 s
     - no error, every cover point reached
   * - Pipeline model, four requests, queue of 3
     - 292,565
     - 1,099 s
     - no error, every cover point reached
   * - Pipeline model, appends exempt from the same-set hold
     - 25,451
     - 249 s
     - no error
   * - Pipeline model with the plan's bypass only
     - about 14,000
     - 187 s
     - stale OWT check (below)
   * - Message model with three targets, reads served past a write
     - about 130,000
     - 6 s
     - commit out of arrival order (below)

Times are on two threads, and an idle machine runs them several times
faster. The earlier rows are runs by hand with the constants changed, and
the runs with two ways, with four requests and with two-beat fills take
longer than ``make model`` allows. They have not been repeated with the
replay port. A run that stops at an error explores a slightly different
number of states each time, because the threads race.

To check that the checks can fail, we also ran the default with one change
each. All of these fail as listed. The first five were run before merging
was added to the models, the next two with it, and the last five with the
replay port.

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
   * - An MSHR frees without counting the append of its cycle
     - a request is appended to an MSHR that frees in the same cycle
   * - Reads behind a write are served from the fill (message model with
       three targets)
     - two accesses to one line commit out of arrival order
   * - A pick's slot leaves out the targets in flight (``SLOT_AHEAD`` = 0)
     - a target is read outside its list
   * - The request bit of the MSHR in the pick register is not left out
     - a target is read outside its list
   * - The request bit for another replay into the way counts the list but
       not the targets in flight
     - a target is read outside its list
   * - An OWT retirement never clears the waiting mark
     - deadlock
   * - An OWT entry is offered in the cycle of its B (``OFFER_REGISTERED``
       = 0)
     - deadlock, a waiting MSHR never released

Three more changes pass at the default size: a report that keeps the other
targets of its MSHR in the port (``WAIT_DROPS_LATER`` = 0), a report that
keeps the count in flight, and a request bit that ignores the report of its
own cycle. They need a waiting MSHR with two targets in the port. With two
targets per list that takes two targets of one kind behind a primary that
has left, on an MSHR that forwards from a WBB entry of its line while that
entry's write is outstanding, so five requests at least. A four-request
run with the first change was stopped after 450,000 states without an error,
and no run so far reaches these cases. The MSHR unit test (``dv/unit/mshr``) covers them.

Counterexamples
~~~~~~~~~~~~~~~

Each case below is the shortest that the model found, in bank cycles. A
request "arrives" when the ingress presents it, and it can issue in the next
cycle. L0 and L1 are two lines of one set with one way. Each is a directed
top-level test that sweeps the second request around the first one's commit
or fill. The first four cases are ``same_line`` (pattern 0),
``seq_fill_write``, ``seq_bypass_write`` and ``seq_around_read``, and the
next two ``seq_wb_aw`` and ``seq_wb_w``. The two merging cases are
``merge_free_race`` (with ``merge_rearm_race`` and ``merge_free_write``
sweeping the same free for re-arms, partial writes and atomics) and
``merge_bypass``, whose later rounds append a write and then a read behind a
bypassed read. The last two cases, from the replay port, are
``replay_pick_slot`` and ``giveway_b_cycle`` (below the table).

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
   * - Free without the append
     - Read A of L1 arrives in 0, issues in 1 and allocates at its commit in
       5. Read B of L1 arrives in 5 and is appended in 6, the cycle in which
       A's fill arrives and A's MSHR would free.
     - B is appended to a freed MSHR and never completes. With the fix the
       MSHR stays, B replays after the fill and hits.
   * - Serving past a write (message model, three targets)
     - Read A of L1 is bypassed and fetches. A full-line write B and a read
       C of L1 are appended to its MSHR in that order before the fill.
     - C is served from the fill and commits before B, out of arrival order
       and without B's data. With the fix only reads ahead of B are served,
       B re-arms the MSHR and writes the line, and C replays into it.
   * - Slot at the list head
     - Read A of L0 arrives in 0, issues in 1 and allocates at its commit in
       5. Read B of L0 arrives in 5 and is appended in 6. A's fill arrives
       in 7, and B is picked in 8. Read C of L0 arrives in 8 and is
       appended in 9, the cycle in which B's target is read. B issues from
       the replay register in 11, the cycle in which the MSHR is picked
       again for C.
     - The pick names B's slot, which has left the list when it is read in
       12. With the fix the slot is the head plus B in flight, C's slot, and
       C replays into the way after B.
   * - OWT entry offered in the cycle of its B
     - A full-line write A of L1 arrives in 0 and allocates at its commit
       in 4. A full-line write B of L0 arrives in 5 and evicts dirty L1 into
       WBB entry 0 at its commit in 9. A partial write C of L1 arrives in
       10, pins entry 0, and at its commit in 14 allocates the way, evicts
       dirty L0 into WBB entry 1 and forwards from entry 0. The forward
       arrives in 16 and the AW of L1 takes OWT entry 1 in 18. In 20 C's
       primary replay gives way to OWT entry 1, whose B comes in the same
       cycle as the AW of L0, which takes entry 1 again.
     - Entry 1's valid bit never falls, and the B of L0 in 22 retires line
       L0, so C's MSHR waits for ever. This is the design review's case P1.
       With the registered offer, the AW of L0 takes entry 0, entry 1's
       valid bit falls, and its retirement releases C's MSHR in 22.

``replay_pick_slot`` runs the slot case with C arriving at 27 cycles around
A's fill. Its append lands before B's pick, after B's issue, and once in each
of the three cycles that B spends in the port (0, 1 and 2 cycles after the
pick). In every case B and then C replay into the filled way, the line is
fetched once and both return the fill.

``giveway_b_cycle`` runs the OWT case with way 0 as the partition's only way.
In the RTL, L0's write takes its OWT entry when it enters the manager port's
AW queue, which holds two writes. That happens about 7 cycles after C's
commit, while C's primary replay gives way about 12 cycles after it. A B of
L1 in the cycle of L0's allocation therefore comes before C waits, and
holding AWREADY moves only L0's handshake, not its allocation. The test
runs two sweeps, and the exact collision of case P1 (a waiting MSHR and an
allocation in the cycle of the B) is reached by neither:

* Memory holds L1's AW until C has given way, then holds L1's B. L1's B is
  released from 4 cycles before L0's AW handshake to 4 after it.
* With no AW held, the B latency of L1 alone puts its B from 6 cycles before
  L0's allocation to 9 after it. C gives way in 5 of the 16 cases.

In every case C completes OKAY after L1's B, and the cache and then memory
hold C's bytes over A's. L0's write took the other OWT entry in every case,
so the two-cycle offer rule is not exercised at the top level, and the MSHR
unit test's give-way phase stays its direct check.
