Halstead-LLC specification
==========================

Halstead-LLC is one slice of a last-level cache: 2 MB, 16 ways, 64-byte lines,
64 MSHRs, SECDED on tags and data, and a replacement engine built from
perceptron reuse predictors. Requests arrive on an AXI5 subordinate port,
misses and writebacks leave on an AXI4 manager port, and registers sit on
APB. One clock (384 MHz) and one active-low asynchronous reset drive the whole
slice. The home node upstream owns coherence, so the slice never snoops.

The rule to keep in mind throughout: every replacement decision is taken and
applied when an operation commits in the tag pipeline, in one total commit
order. Fills, evictions and writebacks only move data. A reference model fed
with the commit order, the pending-way mask of each commit and the
configuration epoch can therefore compute every hit, miss, bypass, victim,
y\ :sub:`out`, reuse bit and counter itself. This document gives the rules it
needs. Ports, registers and what a requester sees are in ``interface.rst``.

The predictor follows *Dynamic Set Stealing to Improve Cache Performance*
(sections V and VI). Where that paper leaves a rule as prose, the rule below
is the one we build.

This release builds four policies with set stealing. MSHR merging, atomics
and maintenance operations have their rules written here and are marked as
not yet built.

Parameters
----------

.. list-table::
   :header-rows: 1
   :widths: 34 16 16 16 18

   * - Parameter
     - Full build
     - Layout build
     - Proof build
     - Package name
   * - Sets
     - 2048
     - 256
     - 4
     - ``NUM_SETS``
   * - Ways
     - 16
     - 16
     - 4
     - ``NUM_WAYS``
   * - MSHRs
     - 64
     - 64
     - 4
     - ``NUM_MSHRS``
   * - Targets per MSHR (not yet built)
     - 8
     - 8
     - 2
     - ``MSHR_TARGETS``
   * - Writeback buffer (WBB) entries
     - 16
     - 16
     - 2
     - ``NUM_WBB``
   * - Outstanding-write table (OWT) entries
     - 64
     - 64
     - 2
     - ``NUM_OWT``
   * - Read data buffer rows, 32 bytes each
     - 128
     - 128
     - 4
     - ``NUM_RDB_ROWS``
   * - Write slots, 64 bytes each
     - 32
     - 32
     - 4
     - ``NUM_WSLOTS``
   * - Built policies
     - 4
     - 4
     - 2
     - ``NUM_POLICIES``
   * - Sampler sets
     - 32
     - 32
     - 2
     - ``SAMPLER_SETS``
   * - History depth
     - 16
     - 16
     - 4
     - ``HIST_DEPTH``
   * - Training delay K
     - 16
     - 16
     - 16
     - ``TRAIN_DELAY_K``
   * - Leader sets per policy at reset, minimum
     - 32, 8
     - 32, 8
     - 2, 1
     - ``LEADERS_RESET``, ``LEADERS_MIN``

Sampler ways are 20 for policies 0, 1 and 3 and 32 for policy 2 (4 in the
proof build). The sampler stride is ``NUM_SETS / SAMPLER_SETS`` (64 in the
full build, 8 in the layout build). Counters are 6 bits signed, y\ :sub:`out`
is 13 bits signed, recency positions are 4 bits. In the proof build the two
policies lead two of the four sets each.

Geometry
--------

The byte address is 48 bits. For an address ``addr``:

* ``line = addr[47:6]``, ``set = line[SET_W-1:0]``, ``tag = line[41:SET_W]``;
* the tag bank is ``set[0]`` and the data bank is ``set[1:0]``;
* a line is two 32-byte beats, and beat b holds bytes 32b to 32b + 31;
* the data row of (set, way, beat) is ``{set[SET_W-1:2], way, beat}`` in data
  bank ``set[1:0]``.

Request flow
------------

A read is accepted on AR, takes one RDB row for each line half that it
touches, and waits in its tag bank's request queue (32 requests, ``REQ_QUEUE_DEPTH``). It issues, looks up tags
and replacement state, and commits four cycles later. A hit sends a data
operation to its data bank, and the corrected beats land in its RDB rows. A
miss allocates an MSHR, which fetches the line from memory and passes the
fill beats to the data array and the read's rows. The R channel returns reads
in order per AXI ID and in any order across IDs.

A write is accepted on AW, gathers its W beats into a write slot, and enters
its bank queue only when every beat is in. Writes are the upstream caches'
writebacks. They are never predicted, never bypassed, never train a sampler
and never push the history. A write hit merges its bytes into the line and
sets the dirty bit. A full-line write miss allocates a way and writes the
line with no fetch. A partial write miss fetches the line like a read and is
replayed as a write hit when the fill is in. A write is answered on B once
its data is in the array, in the writeback buffer, or known to have failed.

Ingress
-------

The ingress has one read tracker per RDB row (``NUM_RDB_ROWS``), and a read
is numbered after its first row. A read becomes ready for R when all of its
rows are written, and it is picked no earlier than two cycles after its
same-ID predecessor. Picked reads stream out in pick order, one beat a cycle,
so everything after the pick is in order and R keeps the order per ID. A row
frees when the last beat of its burst is read from the RDB. Refused reads,
and atomics that owe an R beat, also take one row, which holds only their
SLVERR response.

A write's W beats are merged into its slot on the line's byte lanes. Its B
is sent once the slot's response is in and its same-ID predecessor has sent
B, so B keeps the order per ID. Refused bursts, atomics and writes with no
strobe set are answered by the ingress and never reach the tag pipeline.

A read reaches its bank queue 2 cycles after the AR handshake, and its first
R beat leaves 3 cycles after its last RDB row is written.

Tag pipeline
------------

Each tag bank has five stages:

.. list-table::
   :header-rows: 1
   :widths: 14 10 76

   * - Stage
     - Cycle
     - Work
   * - Issue
     - t
     - hold checks, arbitration, reservations, prediction request
   * - Lookup
     - t + 1
     - tag SRAM, replacement state and ownership map addressed
   * - Check
     - t + 2
     - tag SECDED, tag compare, hit way's state, set owner
   * - Decide
     - t + 3
     - y\ :sub:`out` from the engine's partial sums, bypass, victim,
       insertion or promotion
   * - Commit
     - t + 4
     - tag and state writes, MSHR and WBB allocation, data operation, error
       responses, training request, commit record

The pipeline never stalls after issue, so each bank commits in issue order.
Both banks may commit in one cycle, and bank 0 is then first in commit order.
At most one predicted operation (a read, an atomic, or a replay of one)
issues per cycle across both banks. Which bank gets that slot when both have
one ready is free, and the model takes the order from the commit record.

Hold rules
~~~~~~~~~~

An operation issues only when all of the following hold, so nothing is
refused after issue. Every check reflects every allocation and free up to the
cycle before issue.

#. Initialisation is done and no configuration drain is requested.
#. No operation on the same set is in the lookup, check, decide or commit
   stage of that bank.
#. No MSHR holds its line. A replay is exempt only from its own MSHR.
#. Its line has no write-around WBB entry and no OWT entry.
#. The bank holds a reserved WBB index and a data queue credit for the data
   bank of its set for every read and write, replays included. Reads need
   the WBB index too, because any miss may evict a dirty victim. A read or a
   partial write that is not a replay also holds a reserved MSHR index.
   Replays never take one. A reservation or credit that the commit does not
   use is returned at commit.
#. For a predicted operation, the prediction engine is ready.
#. The lookup slot is free. The tag SRAM has one port, so when the operation
   in check will rewrite its set row at commit, the issue stage leaves empty
   the lookup slot that falls in that commit cycle.

Replays from the MSHR file go ahead of new requests. Each bank takes the
oldest eligible request from its queue, so a held request can be passed by a
younger one to another line, and two requests to one line always issue in
arrival order.

A set row is rewritten at commit whenever a tag, valid or dirty bit changes
or a corrected tag must be scrubbed.

Forwarding pins
~~~~~~~~~~~~~~~

If the line of an issuing operation matches a full (not write-around) WBB
entry that is the newest entry for that line, the bank pins that entry at
issue. At commit, if the operation allocated an MSHR, the MSHR takes the
fill from that entry instead of memory, and the pin is removed when the
forward's second beat is read from the WBB. Otherwise the bank unpins the
entry at commit. A pinned entry is never freed, and a forward waits until
the entry's readout data is complete.

When a WBB entry is allocated for a line, the older entries of that line
lose the newest flag and never get it back, so a forward only ever reads the
youngest copy.

Replacement state
-----------------

Every way of every set has a valid bit, a dirty bit and its tag (in the tag
SRAM), and a recency position, one reuse bit per policy and a lastmiss bit
(in the state array). The positions of a set always form a permutation of 0
to ``NUM_WAYS - 1``. Position 0 is the most protected and the highest
position is the first to go.

Moving a line from position c to position t keeps the permutation: if
t < c the lines at t to c - 1 move up by one (their positions grow by one),
and if t > c the lines at c + 1 to t move down by one. An allocation replaces
the victim at its position c and then moves the new line to t.

For example, with positions A=0, B=1, C=2, D=3, moving D to 1 gives A=0, D=1,
B=2, C=3, and moving A to 2 gives B=0, C=1, A=2, D=3.

The state array has no parity in this build.

Set policy
~~~~~~~~~~

The policy of a set is its owner if it is a leader set and the dominant
policy otherwise. Both can change under stealing, as described in "Leader
sets and stealing".

Outcomes
~~~~~~~~

Let p be the set's policy and y\ :sub:`p` policy p's y\ :sub:`out` for the
operation. A predicted operation (read or atomic) that hits has outcome
``HIT``. One that misses has outcome:

#. ``BYPASS`` if y\ :sub:`p` > ``t_bypass``\ :sub:`p` and ``force_lru`` is
   clear;
#. else ``NOALLOC`` if there is no candidate way;
#. else ``MISS``, which allocates the victim way.

A write that hits has outcome ``HIT``, and a write that misses has ``MISS`` if
there is a candidate way and ``NOALLOC`` otherwise. Writes are never
bypassed.

Candidates and victim
~~~~~~~~~~~~~~~~~~~~~

The candidate ways are the ways in the partition mask of the request's
partition (AxUSER[19:16]), minus the ways an MSHR holds (the pending mask in
the commit record), minus ways with an uncorrectable tag. A candidate is dead
if it is invalid or its reuse bit for policy p is 0. The victim is the dead
candidate with the highest position, or if none is dead the candidate with
the highest position. Under ``force_lru`` the victim is the candidate with the
highest position. Two ways never share a position, and assertions check the
permutation. If a row ever repeated a position, the lowest-numbered way would
win the tie.

A hit may be in any way, whatever the partition mask. An all-zero mask makes
every miss of that partition a ``NOALLOC``.

Placement of predicted operations
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The π thresholds are compared as signed 13-bit values. A τ value above the
highest position (15) acts as the highest position.

On a ``MISS`` the new line is inserted at:

* τ\ :sup:`i`\ :sub:`1` if y\ :sub:`p` > π\ :sup:`i`\ :sub:`0`;
* else τ\ :sup:`i`\ :sub:`2` if y\ :sub:`p` > π\ :sup:`i`\ :sub:`1`;
* else τ\ :sup:`i`\ :sub:`3` if y\ :sub:`p` > π\ :sup:`i`\ :sub:`2`;
* else position 0.

On a ``HIT`` the line moves to:

* its present position (no move) if y\ :sub:`p` >= π\ :sub:`0`;
* else τ\ :sub:`1` if y\ :sub:`p` >= π\ :sub:`1`;
* else τ\ :sub:`2` if y\ :sub:`p` >= π\ :sub:`2`;
* else τ\ :sub:`3` if y\ :sub:`p` >= π\ :sub:`3`;
* else position 0.

A target may lie below the present position, so a hit can demote a line.
Under ``force_lru`` every insertion and promotion of a predicted operation
goes to position 0. The mode does not touch writes, so a write allocation
keeps the victim's position in this mode too.

At the commit of a predicted ``HIT`` or ``MISS``, every built policy q sets
the line's reuse bit q to (y\ :sub:`q` < ``t_revive``\ :sub:`q`). The lastmiss
bit is set by every allocation (read, atomic or write) and cleared by a
predicted hit. ``BYPASS`` and ``NOALLOC`` change nothing in the set.

Writes
~~~~~~

* A write hit sets the dirty bit and changes no position, reuse or lastmiss
  bit.
* A full-line write miss takes the victim's position (no move), clears the
  line's reuse bits, sets lastmiss, and writes the line dirty at commit.
* A partial write miss allocates the way like a full-line one (same position
  and bits) and an MSHR with the write as its primary. The tag is written at
  commit and the way stays pending until the MSHR frees. After the fill the
  MSHR replays the write, which hits.
* A write with no candidate way is written around: it takes a write-around
  WBB entry, and the data array copies its slot and strobes there.

A full-line write is one whose strobes cover all 64 bytes of the line.

Victims
~~~~~~~

At the commit of a ``MISS`` the new tag is written into the victim way, valid
and clean (dirty for a full-line write). A valid dirty victim is read out of
the data array into a WBB entry that is allocated at the same commit, before
any later operation can touch that way, and becomes one writeback. A clean
victim is dropped.

Prediction engine
-----------------

Each policy has ten hashed tables of 256 counters, one per feature, and 32
per-PC tables of 7 features by 64 counters. Counters are 6-bit signed and
saturate at -32 and 31. A higher y\ :sub:`out` means "less likely to be
reused".

y\ :sub:`out` of policy p is the sum of the ten hashed counters selected by
the operation's feature indices, plus the seven per-PC counters when
``pc_tables_en``\ :sub:`p` is set. The sum always fits in 13 bits signed
(-544 to 527).

History
~~~~~~~

The global history has 16 entries of {pc16, tag16}, where pc16 is the
operation's AxUSER[15:0] and tag16 is ``tag[15:0]``. Entry w = 1 to 15 is
the w-th previous predicted operation in issue order, and w = 0 is the
current operation. Only predicted operations (reads, atomics and their
replays) push the history, and they push after their own indices are
formed. Reset clears every entry to zero. In a build with a shorter history,
entries at or beyond its depth read as zero.

Feature indices
~~~~~~~~~~~~~~~

A descriptor holds a kind and the parameters A (``assoc``), S (``shift``),
W (``hist``) and X (``xor_pc``). With pc the current AxUSER[15:0] and
``fold8(v) = v[7:0] ^ v[15:8]``, the 8-bit index of a hashed feature is:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Kind
     - Index
   * - pc
     - ``v = hist_pc[W] >> S``, then ``v ^= pc`` if X, index ``fold8(v)``
   * - tag
     - ``v = hist_tag[W] >> S``, then ``v ^= pc`` if X, index ``fold8(v)``
   * - insert, burst, lastmiss, bias
     - ``{fold8(pc)[7:1], b}`` if X, else ``{7'b0, b}``
   * - offset
     - ``v = {2'b0, addr[5:0]}``, then ``v ^= fold8(pc)`` if X, index ``v``

Here b is the feature's bit: insert is 1 when the operation missed, burst is
1 when it hit a line at position 0, lastmiss is 1 when it hit a line whose
lastmiss bit is set, and bias is always 0. On a miss burst and lastmiss are
0. S and W apply to pc and tag only. ``addr[5:0]`` is the first byte of the
request within its line. Feature f indexes hashed table f.

Because b sits at index bit 0, one table row holds the counters for both
values, and the engine reads them before the tag compare is known. It
reduces the lookup-independent terms to one base sum and each
lookup-dependent kind to one partial sum per value of its bit. Decide adds
``base + insert[ins] + burst[bst] + lastmiss[lm]``.

Per-PC terms
~~~~~~~~~~~~

The per-PC table row is ``c = fold5(pc) = pc[4:0] ^ pc[9:5] ^ pc[14:10] ^
{4'b0, pc[15]}``. Per-PC term j (j = 0 to 6) uses hashed feature j's
descriptor and index, and reads counter ``idx[5:0]`` of column j of row c.

Sampler and training
--------------------

Each policy p has a sampler of 32 sets with W\ :sub:`p` ways. Set s is
sampled by policy p when ``s mod STRIDE == sample_offset_p mod STRIDE``, and
its sampler set is ``s / STRIDE``. An entry holds a valid bit, the partial tag
``tag[17:0]``, its LRU stack position (0 is MRU, W\ :sub:`p` - 1 is LRU), the
ten feature indices, the 5-bit per-PC row and the y\ :sub:`out` it was last
predicted with. Reset makes every entry invalid with position equal to its
entry number.

One set can be sampled by several policies and be a leader set as well. Each
sampler works on its own.

At the commit of every predicted operation to a set that policy p samples,
whatever the outcome, policy p's sampler set is updated with the new
prediction y\ :sub:`new` (policy p's y\ :sub:`out` for this operation), the new
indices and the operation's per-PC row.

Sampler hit on entry e at stack position q (before the update). For every
feature f: if q < A\ :sub:`f`, e's counter in hashed table f is decremented,
otherwise it is incremented. The hashed-table update is made only if
\|e.y\| <= θ, or it is a decrement and e.y > ``t_revive``, or it is an
increment and e.y < ``t_revive``. When ``pc_tables_en`` is set, per-PC term f
(f < 7) is updated the same way in e's stored row, ignoring θ and
``t_revive``. Then e moves to position 0, the entries above it move down by
one, and e takes the new indices, row and y\ :sub:`new`.

Sampler miss with y\ :sub:`new` > F. The entry at position W\ :sub:`p` - 1 is
evicted. If it is valid, each of its hashed counters is incremented when
\|v.y\| <= θ or v.y < ``t_revive``, and, when ``pc_tables_en`` is set, each
of its per-PC counters is incremented. The new block takes that entry at
position 0 with the new partial tag, indices, row and y\ :sub:`new`, and every
other entry moves down by one. With y\ :sub:`new` <= F nothing changes.

The updates of one commit are applied together as one step, in commit order.
Training uses the θ, ``t_revive``, F, A and ``pc_tables_en`` values that are
live at that commit. Writes never reach a sampler.

Training delay
~~~~~~~~~~~~~~

Number the predicted commits n = 0, 1, 2 and so on in commit order. The
counter updates of commit n are seen by the predictions of predicted commits
n + K (K = 16) and later, and by none before. Updates apply in commit order,
and two updates of one counter both apply, each one saturating. Issue waits
if an update that commit n + K must see is not yet written. This fixes the
outcome when a training write and a prediction read meet on one counter in
one cycle.

The one exception is a configuration drain. When a drain starts, every
pending update is applied in commit order before the first prediction of the
new epoch, whatever K says.

Misses and MSHRs
----------------

An MSHR is allocated at the commit of a miss that needs one: a ``MISS`` of a
read, a ``BYPASS`` or ``NOALLOC`` of a read, and a ``MISS`` of a partial write.
It records the line, the way (when it allocates) and the primary request. It
sends one fetch: a 2-beat AR with ARID = MSHR index, or a forward from a
pinned WBB entry. Fill beats go to the data array, which writes them into the
way when the MSHR allocated one and copies them to the primary read's RDB
rows for each half it touches. While an allocating MSHR is live it holds its
way, which is therefore in the pending mask of every commit to that set and
is never a candidate.

Fetches and replays are picked round-robin over the MSHRs that have one
ready, not in allocation order. With nothing else waiting, the first AR is
presented 3 cycles after the allocating commit.

An MSHR frees:

* for a read primary, or when it allocated no way, once the data array has
  accepted both fill beats;
* for a partial-write primary that allocated, in the cycle its replay of the
  write issues, after both fill beats are accepted;
* after a fill error with an allocated way, when its invalidate commits (see
  below).

The replay of a partial write hits, because its way holds the filled line.
If it missed, which only a tag error can cause, it would be written around.
In this release a request to a line with a live MSHR waits at issue.

Fill errors
~~~~~~~~~~~

A fill beat answered SLVERR or DECERR is logged, and EXOKAY counts as OKAY.
The failing beat and every later beat of that fill skip the array and are
passed on with SLVERR, so the primary read gets SLVERR on the beats that come
from them. A beat that arrived before the failure has already been written,
and copied to its RDB row, as OKAY. When only the second beat fails, the
read therefore sees its first half with OKAY and its second half with
SLVERR. A write primary gets BRESP SLVERR. If the MSHR had allocated a way,
it then issues ``OP_FILL_INVAL`` for its line, which is exempt from its own
MSHR hold. That operation invalidates the way if it still holds the line
(tag checked), and the MSHR frees when the commit record shows it. Until
then the way stays pending and accesses to the line wait on the MSHR, so
none of them sees the half-written line.

Writeback buffer and memory port
--------------------------------

The WBB has 16 entries, each holding a dirty victim (full) or a write-around
(partial, with strobes). An entry is allocated at commit. Its AW uses an OWT
index as AWID, AWLEN = 1, AWSIZE = 5 and INCR, followed by both W beats with
the entry's strobes. The data entry frees one cycle after its last W beat,
once it has no pins. The OWT entry holds the line until its B response.

An entry sends its AW only when no older write of the same line remains in
the WBB (sent or not) or in the OWT. Two writes of one line therefore reach
memory in commit order, whatever order memory completes them in. A B error
is logged and the OWT entry is retired.

A fetch becomes AR with ARID = MSHR index, ARLEN = 1, ARSIZE = 5, INCR and
ARADDR = line << 6. R beats become fill beats in arrival order per ID. A
forward becomes two fill beats read from the WBB entry, with RESP OKAY.

A victim readout beat with a double-bit error poisons the whole WBB entry.
Its writeback goes out with all strobes low, so memory keeps its older copy
of the line, and a forward from it answers SLVERR on both beats, which the
MSHR handles as a failed fill.

Data array
----------

Each of the four banks serves one in-order queue of data operations from
the tag pipeline, which is what orders a victim readout ahead of the fill of
the same way and ahead of later reads. Fills from the MSHR file arrive on a
port of their own. A fill waits until every data operation that arrived
before it has left the bank's queue, and when a data operation and a fill
arrive in the same cycle the data operation goes first. A data operation
runs its two victim-readout beats, if it has them, and then its action
beats. The tag pipeline's credit for the operation comes back one cycle
after it leaves the queue.

A row is one beat of one way, four 64-bit words each with 8 check bits. The
macros have no write mask, so the unit of write is the row. Each beat of a
write is handled by its strobes:

* with every strobe set, the new data is written whatever errors the old row
  holds;
* with no strobe set, the row is not touched;
* otherwise the bank reads the row, merges the new bytes and writes it back.
  A single-bit error in the old row is corrected in the merge and logged. If
  any of the row's four words has a double-bit error, nothing is written, the
  write answers SLVERR and the error is logged, so fresh check bits never
  cover bad data.

The data array sends the write's response with its last beat. Scrubs (and,
when built, atomics) are read-modify-writes too, and the bank does nothing
else to a row between the read and the write.

A bank read issues only when its destination (RDB row, WBB entry or, later,
the ALU) can take the beat. A single-bit error is corrected in the returned
data and logged, and the bank queues a scrub. The scrub rereads the row and
writes it back corrected only if it is still correctable, so a row that a
later write has replaced is left alone. A double-bit error returns SLVERR on
that beat and is logged.

Tag errors
----------

A correctable tag error is corrected in flight, logged, and scrubbed by the
commit's row rewrite.

An uncorrectable tag error makes its way unusable. That way never matches, is
never chosen as victim and is never written back, and its stored code is kept:
the row rewrite writes the old code back unchanged for that way. It stays so
until maintenance invalidates it (not yet built) or reset. An operation to
that set that hits another way proceeds normally. One that hits no other way
gets SLVERR and allocates nothing: a read returns SLVERR beats, a write gets
BRESP SLVERR. Such a commit has outcome ``NOALLOC`` and resp SLVERR. A read of
this kind is still a predicted operation (insert = 1), so it pushes the
history and trains the samplers like any other.

Each commit reports at most one tag error event: the worst kind it met
(uncorrectable before correctable) at the lowest-numbered way with that kind.
Each bank buffers one event on its way to the error log, and the two banks
take turns. An event that a bank raises while its buffer is still full is
dropped. That can only happen while the other bank's event is being logged,
and the buffered event follows in the next cycle, so the error log's
overflow flag covers the loss.

Configuration drain and epoch
-----------------------------

Policy, partition, ``force_lru``, leader-count, leader-minimum and
steal-threshold registers are shadowed. A write to any of
them raises the drain request. The tag pipeline then issues nothing, the
engine applies every pending training update, and when the pipeline is empty
and the engine idle the drain reports idle. In that cycle the register file
copies every shadow register to the live configuration and increments the
epoch, and the request drops unless another shadowed write arrived in that
same cycle. Every commit carries the epoch it ran under. A reprogramming
under traffic may therefore cost hit rate but never changes a decision
halfway through an operation.

Leader sets and stealing
------------------------

Each set is a follower or a leader of one policy. At reset, and at every
re-seed, leader k (k = 0, 1, 2 ... in policy order, policy 0 taking the first
n\ :sub:`0` values of k, policy 1 the next n\ :sub:`1` and so on) is placed at
set ``bitrev(k)``, the SET_W-bit reversal of k. Each requested count is first
raised to at least the minimum, and the walk stops when the sets run out. The
live counts are what the walk placed, and they feed the scores and the
minimum check.

For example, in the full build (SET_W = 11) with counts 32 each, policy 0
leads the sets that are multiples of 64, policy 1 the sets 32 mod 64, policy
2 the sets 16 mod 64 and policy 3 the sets 48 mod 64. In the layout build
the same counts give 0, 4, 2 and 6 mod 8. The reset sample offsets are odd,
so no sampled set of the reset configuration is a leader set.

A follower set is stored in the ownership map with its leader bit clear and
owner 0. The dominant policy is the one with the most leader sets. A tie
with the current dominant policy keeps it, and a tie among the others goes to
the lowest-numbered one. The dominant policy is 0 at reset before the walk.

Commit numbers
~~~~~~~~~~~~~~

Steals and dominant changes are timed in commit numbers. Every commit of
every operation gets the next number, ``OP_FILL_INVAL`` and replays
included, and when both banks commit in one cycle bank 0 takes the lower
number. "Commit n + K" below means the K-th commit after commit n, with
K = ``TRAIN_DELAY_K`` = 16.

Scores
~~~~~~

Six signed 64-bit scores D\ :sub:`pq` are kept, one for each pair p < q. A
read or atomic (a replay included) that commits with outcome ``MISS``,
``BYPASS`` or ``NOALLOC`` in a leader set changes the scores. Let p be the
set's policy in its commit record, which is the owner it looked up. For
every other policy q it changes D\ :sub:`pq` by +N\ :sub:`q` (when p < q) or
D\ :sub:`qp` by -N\ :sub:`q` (when q < p), where N\ :sub:`q` is q's live leader
count at that commit. With constant counts D\ :sub:`pq` = M\ :sub:`p`
N\ :sub:`q` - M\ :sub:`q` N\ :sub:`p`, so its sign compares the two per-set
miss rates without a divider. Writes, hits and ``OP_FILL_INVAL`` do not
change the scores. Scores saturate at the 64-bit limits.

For example, with counts 40, 32, 32 and 24, a read miss in a leader set of
policy 1 adds -32 to D\ :sub:`01`, +32 to D\ :sub:`12` and +24 to D\ :sub:`13`.

Threshold and scheduling
~~~~~~~~~~~~~~~~~~~~~~~~

T is the ``STEAL_THRESHOLD`` register, an unsigned 32-bit value. T = 0 turns
stealing off: scores still change, but none is ever compared. Otherwise
the three scores that a commit changed are compared after the change. When
D\ :sub:`pq` is at least +T the loser is p and the winner q, and at -T or
below the loser is q and the winner p. Every score that crosses is cleared.
Of the crossing scores, only the first in the order (0,1), (0,2), (0,3),
(1,2), (1,3), (2,3) can schedule a steal. It does so if no steal is pending
and its loser holds more than the minimum. Otherwise nothing is scheduled,
and the crossing scores are still cleared.

Steals
~~~~~~

A steal scheduled by commit n is pending until the first commit m >= n + K
of any operation other than ``OP_FILL_INVAL`` in a leader set of the loser.
At that commit the steal executes: if the loser still holds more than the
minimum, the set becomes a leader of the winner and the counts change by one
each. Otherwise the steal is dropped. Either way no steal is pending after
commit m. The set's policy changes for the commits after m, and commit m
itself ran and is scored under the loser.

Within one commit the pending steal is executed first and the scores are
changed second, with the counts that result. A commit that executes a steal
can therefore also schedule the next one, and a commit that schedules a
steal never executes it.

This follows section VI.B of the reference document: writes and bypassed
accesses execute steals and the dominant policy update, but only demand
misses score.

Dominant policy
~~~~~~~~~~~~~~~

An executed steal recomputes the dominant policy from the new counts, with
the tie rule above. The change caused by commit m takes effect from commit
m + K: commits m + 1 to m + K - 1 still use the old dominant policy for
their follower sets. Steals execute at least K commits apart, so at most one
change is waiting at a time.

Re-seed and minimum writes
~~~~~~~~~~~~~~~~~~~~~~~~~~

A re-seed (``CTRL.RESEED``) takes effect through a configuration drain. In
the cycle after the drain's copy the leader walk starts again with the live
``LEADERS[p]`` and ``LEADERS_MIN`` values, while ``STATUS.INIT_DONE`` is low
and nothing issues. The walk clears the pending steal and all six scores,
and its new dominant policy (by the tie rule, from the dominant policy
including any change still waiting) applies from the first commit after it.
A write of ``LEADERS_MIN`` also clears the pending steal and all six scores,
at its drain's copy, without a walk. Writes of ``LEADERS[p]`` change nothing
until the next re-seed. A steal therefore never finds the minimum raised
under it, but the check at execution is kept for robustness.

A leader set stolen while a fill or writeback to it is in flight keeps that
data movement unchanged: the fill completes into its way and the writeback
goes to memory, because neither looks at the owner. Only decisions taken at
later commits use the new owner.

MSHR merging (not yet built)
----------------------------

A request to a line with a live MSHR is appended to that MSHR's target list
at issue and never enters the pipeline. A full list (8 targets) makes it wait.
An MSHR never frees while it has targets.

* After an allocating fill the MSHR replays its targets in arrival order, and
  they hit.
* After a fill that allocated nothing (bypass or no candidate), the merged
  reads ahead of the first write or atomic are served from that same fill
  data and committed in order. The first remaining target then becomes the
  primary and is replayed. It misses, and its commit re-arms the same MSHR
  with a fresh prediction, a new way or bypass and a new read to memory. One
  line never has two MSHRs, and every round completes at least one target.
* After a failed fill every target present at the error completes with
  SLVERR. When the MSHR's invalidate commits, targets appended since the
  error are replayed as after a fill that allocated nothing, and the MSHR
  frees only if there are none.

Atomics (not yet built)
-----------------------

In this release the ingress answers every atomic with SLVERR and no effect.
When built, an atomic takes a write slot and, if it returns data, RDB rows.
It is predicted like a read. On a hit the near-data ALU reads the line in one
bank read-modify-write, computes AtomicStore, AtomicLoad, AtomicSwap or
AtomicCompare, writes the line back dirty and returns the old value. On a
miss it allocates, fetches and is replayed as a hit. With no candidate way it
is fetched, computed on the fill data and written around.

Maintenance (not yet built)
---------------------------

Clean, invalidate and clean-and-invalidate by address and by set and way, and
a full flush, are operations of the tag pipeline. Maintenance by set and way
on a way with a fill pending waits at issue. A clean or flush is reported
complete only when every writeback it covers has received its B response,
including earlier evictions of the covered lines still in the WBB or OWT.

Protocol models
---------------

The line protocol (MSHRs, victim readout, WBB forwarding, write-arounds and
the writeback order) is model-checked in Murphi outside CI by ``make model``.
``models.rst`` describes the models and what they leave out.

The message-level model (``model/hs_line_msg.m``) has one set of one way, two
lines, two requesters issuing three requests between them, two MSHRs, two WBB
entries, two OWT entries and one fill error, against a memory that serves
reads and writes in any order. Every commit is one step in commit order. It
explores 11.7 million states in under two minutes on two threads and finds
no error.

The model settled the writeback order rule. With the rule weakened to look
at the OWT only, it finds the second review's case S1: a write of L0, then a
write of L1 that evicts dirty L0 into the WBB with its readout still pending,
then a write-around of L0 that reaches memory first and is overwritten by
the older writeback. The rule therefore checks the WBB as well, sent or not.

The pipeline model (``model/hs_line_pipe.m``) runs one tag bank cycle by
cycle with its queue, the MSHR, WBB and OWT tables, the registered search and
its bypass. Without the bypass it finds the design review's first case. It
also settled two rules that the plan does not name. An OWT entry allocated
when the memory port sends an AW reaches the registered search one cycle
late, so the bypass corrects for new OWT entries as well as for the commit
stage's allocations and the tables' frees. A pin taken at issue wins over the
free of its WBB entry in the same cycle, so a forward never reads a freed
entry.

Reset and initialisation
------------------------

The slice has one clock and one reset, so a reset always resets all of it.
Reset clears all control state and abandons every transfer in flight. As
AXI requires, requesters and memory must be reset with it.

After reset the slice walks its arrays: every tag is invalidated, every set
gets the identity permutation (way w at position w) with reuse, lastmiss and
dirty bits clear, every predictor counter is cleared, every sampler entry is
invalidated and the leader sets are placed. AWREADY and ARREADY stay low until
every walk is done. APB works from the first cycle after reset.

Performance targets
-------------------

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Figure
     - Target
   * - Idle read hit, AR handshake to first R beat
     - 20 cycles or fewer
   * - Random read hits
     - one 64-byte line every 2 cycles
   * - Streaming misses, 100-cycle memory
     - 90% of the manager port's read bandwidth
   * - Cyclic scan larger than a set, interleaved with short reuse
     - at least 25% fewer misses than the same slice with ``force_lru``

These are targets. Measured results go in the README.
