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

This release builds four policies with set stealing, MSHR merging, the AXI5
atomics and the maintenance operations.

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
   * - Targets per MSHR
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
     - 160
     - 160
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
policies lead two of the four sets each. The misses of one tag bank hold at
most 63 of the MSHRs at once (2 of 4 in the proof build).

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
touches, and waits in its tag bank's request queue (``REQ_QUEUE_DEPTH``
requests, sized in "MSHR merging"). It issues, looks up tags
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
frees when the last beat of its burst is read from the RDB. A read takes its
rows as it leaves the two-place AR skid buffer and waits there while they
are not free. With every row taken, AR can therefore still take two reads. Refused reads
take one row, which holds only their SLVERR response. An atomic that owes an
R beat takes one row when its last W beat is taken, which receives the
original value (or only the SLVERR response, when the atomic is refused).

A write's W beats are merged into its slot on the line's byte lanes. Its B
is sent once the slot's response is in and its same-ID predecessor has sent
B, so B keeps the order per ID. Refused bursts, refused atomics and writes
with no strobe set are answered by the ingress and never reach the tag
pipeline. An accepted atomic enters its bank queue when its W beat is taken.

The read side is built so that the bank queues load from registers. The AR
burst is decoded (refusal, line halves and wrap mask) on its way into the AR
skid buffer. In the next cycle the read takes its tracker entry and rows, and
its bank request, with the bank, line, halves and rows filled in, is written
into a two-place push stage. Each bank's register slice then loads from the
stage's registers through the grant and a two-way choice between the read
and the write request. The stage takes a read whenever its second place is
empty, so AR never waits on a grant, and reads still enter at one per cycle
while their banks keep up.

A read reaches its bank queue 3 cycles after the AR handshake, and a write 2
cycles after its last W beat. The first R beat of a read leaves 3 cycles
after its last RDB row is written. An idle 64-byte read hit takes 16 cycles
from the AR handshake to its first R beat, and a read of one half 15.

AWREADY, WREADY and ARREADY each come from a skid buffer's register and a
register of the slice's open flag, which is set while neither the
initialisation walk nor a re-seed walk runs. The readies therefore rise and
fall one cycle after that flag, and a transfer accepted in the first cycle
of a re-seed walk waits in the ingress until the walk ends.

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
     - hold checks, arbitration, appends, reservations, prediction request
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
issues per cycle across both banks. When both banks offer a predicted
candidate, the slot goes to the bank with priority, which is the first of
these that applies:

#. the bank that offers a predicted replay (there is one replay port, so at
   most one bank offers a replay);
#. the bank that offered a predicted candidate in the cycle before and was
   not granted the slot;
#. the bank whose operation in check is a read, write or atomic that is not
   a replay, when the other bank has no such operation in check;
#. the bank whose turn it is, where turns alternate in every cycle and the
   turn in the first cycle after reset is free.

Rule 3 is there because such an operation may miss and rewrite its set row,
which closes its bank's lookup slot in the next cycle. Granting that bank now
leaves the closed cycle to the other bank ("32-byte streaming"). The rule
reads only the operation's kind, so the tag compare stays off the grant.
Besides these registered facts, the choice looks only at whether each
bank's best candidate is predicted and whether it is a replay, never at the
unpredicted candidates. A bank that offers a predicted candidate in two
cycles running is therefore granted in one of them, unless the other bank
offers a predicted replay, and ``hs_tag_issue`` asserts this
(``pred_slot_fair``). The bank that loses the slot may still issue an
unpredicted operation in the same cycle ("Appends"). The model takes the
order of the two banks' commits from the commit record.

Hold rules
~~~~~~~~~~

An operation issues only when all of the following hold, so nothing is
refused after issue. Every check reflects every allocation and free up to
the cycle before issue, except that rule 3 sees the free of an MSHR one
cycle late for queued requests and maintenance, and rule 4 sees the end of
a write one cycle late in three places (below).

#. Initialisation is done and no configuration drain is requested.
#. No operation on the same set is in the lookup, check, decide or commit
   stage of that bank.
#. No MSHR holds its line. A replay is exempt only from its own MSHR. A
   queued request whose line has an MSHR is appended to that MSHR instead
   (below).
#. Its line has no write-around WBB entry and no OWT entry.
#. The bank holds a reserved WBB index and a data queue credit for the data
   bank of its set for every read, write and atomic, replays included. Reads
   need the WBB index too, because any miss may evict a dirty victim, and an
   atomic without allocation takes it for its write-around. A read, an atomic
   or a partial write that is not a replay also holds a reserved MSHR index.
   Replays never take one. A reservation or credit that the commit does not
   use is returned at commit.
#. For a predicted operation, the prediction engine is ready.
#. The lookup slot is free. The tag SRAM has one port, so when the operation
   in check will rewrite its set row at commit, the issue stage leaves empty
   the lookup slot that falls in that commit cycle.

Each queue entry keeps the MSHR, WBB and OWT entries that hold its line,
found by a full search when the entry is pushed and then updated, so that
rules 3 and 4 need no line compare at issue. A WBB entry is added when a
commit of the bank allocates it for the line and counts only while its valid
bit is set. An OWT entry is added when the memory port sends the AW of one
of the kept WBB entries, and it is dropped in the cycle of the B response
that retires it, because its valid bit falls in the next cycle. For the same
reason the search at push leaves out an OWT entry whose B arrives in that
cycle.

Rule 4 is checked without the WBB's and the OWT's valid bits in three
places. A queued lookup takes the write-around flags of its kept WBB entries
as they are, a maintenance operation by address waits for every entry of its
registered WBB search ("Maintenance"), and a replay takes its kept WBB and
OWT entries as the replay register holds them ("Replay port"). The kept
entries drop every entry whose valid bit has fallen, so a write-around that
leaves the WBB, or for a replay an OWT entry that retires, still holds its
line for one more cycle, and the operation issues one cycle later than a
full search would let it. Nothing issues earlier. The valid bits are left
out because otherwise they would run through both banks' choice into the
MSHR file and the queues' pass counts within one cycle. For example, when
the WBB entry of a write-around frees in cycle c and its B has come by then,
a read of the line queued behind it could issue in cycle c + 1 by a full
search and issues in cycle c + 2 at the earliest.

Rule 3 is checked the same way for the same reason. Each queue entry keeps
a registered flag that its line has a live MSHR, and a maintenance operation
keeps its registered MSHR search. Both are loaded from the MSHR valid bits
of the cycle before and the bank's own allocations, so an MSHR that frees in
cycle c still holds its line in cycle c + 1, and a request of the line,
queued or maintenance, issues in cycle c + 2 at the earliest. Replays are
exempt from their own MSHR and never wait for this. The forward pin of a
queued lookup or a replay reads no WBB valid bit either, because an entry's
newest flag falls with its valid bit and a freed entry has left the kept
entries before its index can be allocated again.

Maintenance operations follow these rules with the differences given in
"Maintenance".

Replays from the MSHR file go ahead of new requests, and a replay that
hold rule 4 holds gives way at the port and returns to its MSHR ("Giving
way"). Each bank takes the
oldest eligible request from its queue, with appends after lookups as given
in "Appends", so a held request can be passed by a younger one to another
line, at most ``QUEUE_PASS_LIMIT`` times while only its bank holds it ("Pass
limit"), and two requests to one line always issue or append in arrival
order.

A set row is rewritten at commit whenever a tag, valid or dirty bit changes
or a corrected tag must be scrubbed.

Appends
~~~~~~~

Each queue entry carries the index of the MSHR that holds its line. It is
found by a full search when the entry is pushed, set when this bank's commit
allocates an MSHR for the line, and dropped one cycle after that MSHR's
valid bit falls, together with the entry's live flag (hold rules). An entry
with a live flag is eligible to append when hold rule 2 passes, no older
entry of its line is still queued, the MSHR's valid bit is set in the issue
cycle and its full flag is clear. In the cycle after its MSHR frees, the
entry therefore neither appends nor issues as a lookup. It needs no
reservation, no credit and no prediction, and it does not need the lookup
slot, so it can issue in a cycle whose lookup slot is kept empty (hold rule
7). An append takes the bank's issue slot, leaves the lookup slot empty and
does not hold its set.

Only a lookup can use the prediction slot, so a bank offers its oldest
eligible lookup as its best candidate and an append only when no lookup is
eligible. In a cycle in which the other bank takes the prediction slot, a
bank issues an unpredicted lookup only when it is the oldest eligible entry
of its queue, and otherwise its oldest eligible append. A younger lookup
never passes an eligible read or atomic this way, because it could hold the
read's set or close the lookup slot in the read's next turn, and a stream of
them could keep the read waiting for good. An append holds neither, so it
may pass. An append that is passed over waits at most until its MSHR frees,
and then issues as a lookup like any other request. In 32-byte streaming
the second halves are mostly appended in the cycles whose lookup slot is
kept empty for the tag writes of misses.

While a maintenance operation by address of the bank waits for the MSHR of
its line, that MSHR takes no appends ("Maintenance", "Issue"). An operation
by set and way that waits for the MSHR holding its way lets that MSHR take
``MSHR_TARGETS`` appends during the wait and then stops its appends in the
same way. Requests of the line then wait in the queue and issue as lookups
once the MSHR frees.

A bank never appends to one MSHR in two cycles running. The MSHR file's full
flag includes every append up to the cycle before, and skipping a cycle
keeps the bank safe even if the flag lagged one append more. An MSHR that is
live in the cycle of an append stays live for it, whatever else happens to
it in that cycle. Maintenance operations never append, and replays come
from the MSHR file and are never appended either.

The MSHR file sends the merged targets back through the replay port. The
tag pipeline tells them apart by the request's ``merged``, ``rearm`` and
``from_fill`` bits and treats them as follows. Every one of them needs the
same-set hold, hold rule 4, a WBB index and a data queue credit, and none
takes an MSHR index.

.. list-table::
   :header-rows: 1
   :widths: 24 18 58

   * - Replay
     - Prediction slot
     - Decision at commit
   * - Into the filled way (``merged``, or a primary write or atomic)
     - reads and atomics
     - a hit in the way, as any hit. A miss can only come from an
       uncorrectable tag and answers SLVERR (a write is written around).
   * - Re-arm (``rearm``)
     - reads and atomics
     - a full decision as for a new request. It always misses. When it
       allocates a way or fetches, its commit sends the MSHR allocation
       with ``rearm`` set and the MSHR's own index, and when it is written
       around or answers SLVERR it sends none, and the MSHR file knows it
       from its commit record.
   * - Served read (``from_fill``)
     - yes
     - ``BYPASS``, OKAY, no data operation, nothing written in the set but
       a repaired state row or a scrubbed tag
   * - Error completion (``from_fill`` and ``fill_error``)
     - no
     - ``NOALLOC``, SLVERR through a ``DACT_ERROR`` data operation for a
       read or an atomic that returns data and through B for a write or an
       atomic

Pass limit
~~~~~~~~~~

A queue entry is line-free when no MSHR, write-around WBB entry or OWT entry
holds its line and no older entry of its line is queued, with the MSHRs as
the hold rules see them, one cycle late at a free. A line-free entry
waits only for its bank: the same-set hold, the lookup slot, a reservation,
a data queue credit, the engine or the prediction slot. Each line-free entry
counts the younger lookups of its queue that issue ahead of it while it is
line-free. Once ``QUEUE_PASS_LIMIT`` (4) have passed it, no younger entry of
its queue issues as a lookup until it has issued itself. Younger appends
still go, because they take no set hold, reservation or credit, and older
entries are not held back. The count starts at zero when the entry is pushed
and stops at the limit. Lookups that pass an entry while its line is held
are not counted, so an entry that has waited for its MSHR is not held
against the requests behind it. For the same reason the hold on younger
lookups lapses while an older entry of its line is queued or an MSHR or an
OWT entry holds its line. It stays while only a write-around WBB entry
holds the line, which lasts until the write-around's AW goes out, because
the WBB's valid bits would otherwise reach the issue decision. The queue
asserts the rule (``starved_not_passed``).

Without the limit a read can wait for good. For example, bank 0's queue
holds read X to set 0 and, behind it, a steady supply of full-line write hits
F to set 0, which need no MSHR reservation, and of reads P to other sets of
an uncached partition, each of which takes an MSHR. Every MSHR but one is
held by a slow fetch, and the last one frees every few cycles. X lacks the
MSHR reservation, so an F issues and holds set 0 for 4 cycles. The
reservation arrives while the set is held, X is not eligible, and the
oldest eligible entry, a P, takes it. When the set frees X lacks the
reservation again and the next F issues. If every reservation arrives while
set 0 is held, X waits for as long as the stream lasts, and data queue
credits can take the place of the reservation. With the limit, the fourth
entry that passes X is the last one. The set hold ends within 4 cycles, and
the next reservation and credit of the bank can only go to X or to an older
entry.

The limit costs no throughput in the figures. An entry is seldom passed
more than once: in 32-byte streaming, for example, the second half of a line
is passed while the first half holds its set, and it appends once the first
half's MSHR is allocated.

Data queue credits
~~~~~~~~~~~~~~~~~~

Each tag bank keeps one credit count for each of the two data banks it
feeds, starting at the depth of a data bank's queue (8 operations). Every
read, write and atomic takes one credit at issue, and its commit does exactly
one of two things with it. Either it sends one data operation to the bank (a
hit's beats, a victim readout, a full-line write, a write-around copy, or the
SLVERR beats of a read that misses beside an uncorrectable tag), or it
returns the credit at once (a miss that only fetches, a bypass, or a write
that misses beside an uncorrectable tag, whose B carries the SLVERR). A data
operation's credit comes back one cycle after the bank takes it off the
queue, and the bank reports nothing else as a pop, fills included. An MSHR's
invalidate after a failed fill takes no credit and sends no data operation.
The credits out of a count therefore always equal the accesses between issue
and commit plus the data operations still queued, and an assertion checks
that every cycle.

Forwarding pins
~~~~~~~~~~~~~~~

If the line of an issuing operation matches a full (not write-around) WBB
entry that is the newest entry for that line, the bank pins that entry at
issue. At commit, if the operation allocated an MSHR, the MSHR takes the
fill from that entry instead of memory, and the pin is removed when the
forward's second beat is read from the WBB. Otherwise the bank unpins the
entry at commit. A pinned entry is never freed, and a forward waits until
the entry's readout data is complete. An entry shows no newest flag in the
cycle in which it is freed, so no bank pins it then, and the free does not
wait for the pins taken in its own cycle.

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

State faults
~~~~~~~~~~~~

The state array has one even parity bit per way, over that way's position,
reuse and lastmiss bits. The check stage tests every way's parity and that
the row's positions form a permutation. A row that fails either test is
replaced, before anything uses it, by the reset row: way w at position w and
every reuse and lastmiss bit clear. The operation then decides from the
repaired row exactly as from a stored one, and its commit writes the repaired
row back, with its own move applied if it makes one. Every operation that
commits in the set does this, whether it moves a line or not (a write hit, a
bypass, an invalidate after a failed fill). The repair is logged as a state
error (kind 7).

.. list-table:: What flipped bits in one row do
   :header-rows: 1
   :widths: 40 60

   * - Flipped bits
     - Effect
   * - One bit of a way (position, a reuse bit, lastmiss or the parity bit)
     - Repaired and logged at the next commit in the set, with the way in the
       log. The set loses its recency order and reuse history.
   * - Two bits of one way's position, or one position bit and that way's
       parity bit
     - Parity holds but two ways share a position, so the permutation test
       repairs the row. The log names way 0.
   * - Two bits among one way's reuse and lastmiss bits
     - Not detected. The row is still a permutation and is used as stored, so
       a victim choice or the lastmiss feature can differ from the undamaged
       row's.
   * - Bits of several ways
     - Each way with an odd number of flips fails parity, and the row is
       repaired if any does.

For example, if bit 0 of way 3's position flips while way 3 is at position
12, the next read of that set logs kind 7 with way 3, finds every way at the
position equal to its number with no reuse bit set, and inserts or promotes
its line from there.

No row value can corrupt data or hang the slice. A victim is only ever
chosen among the candidate ways, which the partition mask, the pending ways
and the uncorrectable tags define without the row. The row only orders the
candidates, and because decide only sees permutations, a miss that is not
bypassed and has a candidate always allocates one.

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
highest position. Two ways never share a position, because the check stage
repairs any row in which they would (see "State faults"), and assertions
check the permutation.

A hit may be in any way, whatever the partition mask. An all-zero mask makes
every miss of that partition a ``NOALLOC``.

Placement of predicted operations
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The π thresholds are compared as signed 13-bit values. τ values above the
highest position (15, or 3 in the proof build) act as the highest position.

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

The threshold compares in decide do not wait for the tag compare. A miss
always has ins = 1 and bst = lm = 0, so its sum is formed from the partial
sums alone and decides bypass and insertion. A hit has ins = 0, and its sum
is formed for all four values of bst and lm and picked by the lookup's bits,
and decides promotion. Each sum equals y\ :sub:`out` in its own case, so the
decisions are those of the rules above.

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

An MSHR is allocated at the commit of a miss that needs one: every miss of a
read or an atomic (``MISS``, ``BYPASS`` or ``NOALLOC``), and a ``MISS`` of a
partial write.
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

An MSHR frees only when no target is left. With its primary as its only
target it frees:

* for a read primary, or when it allocated no way, once the data array has
  accepted both fill beats;
* for a partial-write or atomic primary that allocated, in the cycle its
  replay issues, after both fill beats are accepted;
* after a fill error with an allocated way, when its invalidate commits (see
  below).

The replay of a partial write hits, because its way holds the filled line.
If it missed, which only a tag error can cause, it would be written around.
A request to a line with a live MSHR is appended to that MSHR's targets, as
"MSHR merging" describes, and the MSHR then frees after its last target.

Fill errors
~~~~~~~~~~~

A fill beat answered SLVERR or DECERR is logged, and EXOKAY counts as OKAY.
The failing beat and every later beat of that fill skip the array and are
passed on with SLVERR, so the primary read gets SLVERR on the beats that come
from them. A beat that arrived before the failure has already been written,
and copied to its RDB row, as OKAY. When only the second beat fails, the
read therefore sees its first half with OKAY and its second half with
SLVERR. A write primary, or an atomic primary that allocated, gets BRESP
SLVERR (and an atomic its R beat with SLVERR). If the MSHR had allocated a way,
it then issues ``OP_FILL_INVAL`` for its line, which is exempt from its own
MSHR hold. That operation invalidates the way if it still holds the line
(tag checked), and the MSHR frees when the commit record shows it. Until
then the way stays pending and accesses to the line are appended to the
MSHR, so none of them sees the half-written line. What the fill's other
targets get is in "MSHR merging".

Writeback buffer and memory port
--------------------------------

The WBB has 16 entries, each holding a dirty victim (full) or a write-around
(partial, with strobes). An entry is allocated at commit. Its AW uses an OWT
index as AWID, AWLEN = 1, AWSIZE = 5 and INCR, followed by both W beats with
the entry's strobes. The data entry frees one cycle after its last W beat
if it has no pins, and otherwise one cycle after its last pin is removed,
because the free reads only the registered pin counts. The entry whose AW
goes next is picked into a register one cycle ahead, and its AW enters the
manager port's AW queue from there, so an entry's AW enters the queue at
the earliest one cycle after the entry is ready, and AWs of different
entries still enter in consecutive cycles. The OWT entry is allocated when
the entry's AW enters the AW queue, in the cycle before AWVALID can first
be high for it, and holds the line until its B response. From that allocation on,
an access to the line waits at issue for the B (hold rule 4) instead of
being forwarded from the WBB entry, even while memory holds AWREADY low.

An entry sends its AW only when no older write of the same line remains in
the WBB (sent or not) or in the OWT. Two writes of one line therefore reach
memory in commit order, whatever order memory completes them in. A B error
is logged and the OWT entry is retired.

A fetch becomes AR with ARID = MSHR index, ARLEN = 1, ARSIZE = 5, INCR and
ARADDR = line << 6. R beats become fill beats in arrival order per ID. A
forward becomes two fill beats read from the WBB entry, with RESP OKAY.

Damaged words
~~~~~~~~~~~~~

A word of a victim readout (the readout of a dirty victim, a clean or a
clean and invalidate) that has a double-bit error is damaged. The data
array marks the damaged words of each readout beat, and the WBB entry keeps
the mark per 64-bit word. The entry's writeback goes out with the eight
strobes of each damaged word low and every other strobe set, so memory takes
every good word of the line and keeps its older copy of each damaged word.
Word i of a beat holds bytes 8i to 8i + 7 of that beat, so a damaged word 1
of beat 1 is written as WSTRB 0xFFFF00FF on the second W beat and 0xFFFFFFFF
on the first.

A forward from an entry with damaged words answers SLVERR on each beat that
holds one and OKAY, with the entry's data, on the other beat. The MSHR takes
a forwarded SLVERR beat like one from memory (see "Fill errors"): it logs a
``FILL`` event and passes that beat and every later beat of the fill on as
SLVERR. A damaged word in beat 0 therefore fails both beats of the fill, and
one in beat 1 only the second.

A damaged word is logged by the readout that finds it, as a ``DATA_UE`` event
of the data array for its beat (``interface.rst``, "Interrupt and error
log"). The writeback itself completes normally, and memory's B response is
handled as for any writeback.

.. list-table:: What a read of a line with a damaged word returns
   :header-rows: 1
   :widths: 34 66

   * - Where the line is
     - Read result
   * - In the cache, dirty or clean
     - Every R beat taken from the damaged half answers SLVERR (its data is
       not specified), and the other half returns its data with OKAY. A
       partial write to the damaged half is refused with SLVERR, and a write
       with every strobe of that half set replaces the row and repairs it.
   * - Evicted, or cleaned and invalidated, with its writeback still in the
       WBB and its AW not yet queued
     - The read is forwarded from the entry, so it gets SLVERR from the
       damaged beat on and OKAY before it, by the rule above. An allocated
       way is then invalidated.
   * - Written back (its writeback sent or done), or dropped clean after a
       clean wrote it back
     - The read issues only once the writeback has its B, and it fetches
       the line from memory. Good words return the data the cache held, a
       damaged word returns memory's older copy, and every beat answers
       OKAY.

For example, a dirty line with a double-bit error in word 2 of beat 0 is
evicted. The readout logs ``DATA_UE`` for beat 0 with ``WORDS`` = 0x4, the
writeback carries WSTRB 0xFF00FFFF on beat 0 and 0xFFFFFFFF on beat 1, and a
read of the line after the write's B returns the newer data except bytes 16
to 23, which hold what memory held before.

Data array
----------

Each of the four banks serves one in-order queue of data operations from
the tag pipeline, which is what orders a victim readout ahead of the fill of
the same way and ahead of later reads. Fills from the MSHR file arrive on a
port of their own. A fill waits until every data operation that arrived
before it has left the bank's queue, and when a data operation and a fill
arrive in the same cycle the data operation goes first. A data operation
runs its two victim-readout beats, if it has them, and then its action
beats, one row access a cycle at most. An operation with nothing to move
(an invalidate with no readout) still takes one issue cycle. The tag
pipeline's credit for the operation comes back one cycle after its last
row access issues.

The RDB write port, the WBB write port, the WDB read port and the B
response are shared by the four banks. Every row access uses its ports at
a fixed offset from its issue, so a bank issues an access only in a cycle
in which it is granted every port that the access needs, and nothing waits
after the SRAM. Each cycle the banks are visited in round-robin order, and
a bank is granted when none of its ports went to a bank visited before it.
When the first bank granted takes the RDB port, it keeps first place in
the next cycle, unless it already had it for that reason, so the two RDB
beats of a line are written back to back.

We keep each bank's next access in a head register, with the ports it
needs already decoded, so the grant is computed from registers. In the
cycle an access issues the register takes the next row of the same data
operation, or else the next operation or fill from the queue. When the
queue is empty it loads straight from an arriving data operation or fill,
so an access can still issue in the cycle after it reaches the bank. A
fill in the head register still counts against the bank's fill room of
``FILL_QUEUE_DEPTH`` beats.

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

The data array sends the write's response with its last beat. Scrubs and
atomics are read-modify-writes too, and the bank does nothing else to a row
between the read and the write.

A bank read issues only when its destination (RDB row, WBB entry or the ALU)
can take the beat. A single-bit error is corrected in the returned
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
until an invalidate by set and way clears it, or reset. An operation to
that set that hits another way proceeds normally. One that hits no other way
gets SLVERR and allocates nothing: a read returns SLVERR beats, a write gets
BRESP SLVERR. Such a commit has outcome ``NOALLOC`` and resp SLVERR.
Maintenance is the exception: it is never answered with an error at commit. A read of
this kind is still a predicted operation (insert = 1), so it pushes the
history and trains the samplers like any other.

A commit reports one event for each kind of error that its lookup met: an
uncorrectable tag, a repaired state row and a correctable tag, so up to three
events. A tag event names the lowest-numbered way with that kind, and several
ways with the same kind in one row give one event. Both tag banks report
the events of every commit to the register file, and none is dropped. Each
event counts and raises its interrupt bit, and the log keeps the first
(``interface.rst``, "Interrupt and error log").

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

Steals and dominant changes are timed in commit numbers. Every commit of every
operation gets the next number, ``OP_FILL_INVAL``, replays, served reads and
error completions included, and when both banks commit in one cycle bank 0
takes the lower number. "Commit n + K" below means the K-th commit after
commit n, with K = ``TRAIN_DELAY_K`` = 16.

Scores
~~~~~~

Six signed 64-bit scores D\ :sub:`pq` are kept, one for each pair p < q. A
read or atomic (a re-arm and a served read included, an error completion
not) that commits with outcome ``MISS``, ``BYPASS`` or ``NOALLOC`` in a
leader set changes the scores. Let p be the set's policy in its commit
record, which is the owner it looked up. For
every other policy q it changes D\ :sub:`pq` by +N\ :sub:`q` (when p < q) or
D\ :sub:`qp` by -N\ :sub:`q` (when q < p), where N\ :sub:`q` is q's live leader
count at that commit. With constant counts D\ :sub:`pq` = M\ :sub:`p`
N\ :sub:`q` - M\ :sub:`q` N\ :sub:`p`, so its sign compares the two per-set
miss rates without a divider. Writes, hits, error completions and
``OP_FILL_INVAL`` do not change the scores. Scores saturate at the 64-bit
limits.

For example, with counts 40, 32, 32 and 24, a read miss in a leader set of
policy 1 adds -40 to D\ :sub:`01`, +32 to D\ :sub:`12` and +24 to D\ :sub:`13`.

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

A steal scheduled by commit n is pending until the first commit m >= n + K of
any operation other than ``OP_FILL_INVAL`` or an error completion in a leader
set of the loser. At that commit the steal executes: if the loser still holds
more than the minimum, the set becomes a leader of the winner and the counts
change by one each. Otherwise the steal is dropped. Either way no steal is
pending after commit m. The set's policy changes for the commits after m, and
commit m itself ran and is scored under the loser.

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

A re-seed whose copy lands while a walk still runs starts the walk again from
its first set, with the values of that copy. The restarted walk's tie rule
starts from the dominant policy that the interrupted walk started from, since
the interrupted walk never chose one. Writes of ``LEADERS[p]`` or
``LEADERS_MIN`` copied during a walk without a re-seed leave it unchanged.

A leader set stolen while a fill or writeback to it is in flight keeps that
data movement unchanged: the fill completes into its way and the writeback
goes to memory, because neither looks at the owner. Only decisions taken at
later commits use the new owner.

MSHR merging
------------

An MSHR holds up to 8 targets (``MSHR_TARGETS``, 2 in the proof build): the
request whose miss allocated it, which is its first target and its primary,
and the requests to its line that arrived while it was live. A request whose
line has a live MSHR is appended to that MSHR's target list in the issue
stage and does not enter the lookup stage. The append uses the same exact
MSHR search as the hold rules, takes the bank's issue slot for that cycle,
keeps the same-set hold and the arrival order of its line, and needs no
credit and no prediction. A request that finds 8 targets waits at issue and
is never dropped. Requests to other lines pass it. Because the append is
the issue of its line, one line never gets a second MSHR, and every access
to a line commits in arrival order.

An MSHR frees only when its list is empty, and never in a cycle in which a
target is appended to it. When a fill or a commit would free it in that
cycle, it stays and treats the new target as one that arrived after its
fill. Only the bank of the line's set appends to an MSHR, and the two banks
can append to two MSHRs in one cycle.

Targets of a fill
~~~~~~~~~~~~~~~~~

The targets of a fill are the targets held when its first beat (or the first
beat of its forward) arrives, not counting one appended in that cycle. What
happens to them depends on the fill:

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Fill
     - Targets
   * - Allocated a way, no error
     - A primary read takes the fill beats into its RDB rows as before.
       Every other target, and a write primary, replays through the tag
       pipeline in list order, after both beats are queued to the data bank,
       and hits the filled way. Targets appended after the first beat replay
       behind them. The way stays pending until the last replay has issued,
       when the MSHR frees.
   * - Allocated nothing (``BYPASS`` or ``NOALLOC``), no error
     - The primary read takes the fill beats. The fill's targets that are
       reads, up to the first write or atomic, are served from the same
       beats: the data bank copies each beat into their RDB rows, and each
       then commits in list order as a served read. If targets remain, the
       first of them re-arms the MSHR (below). Otherwise the MSHR frees after
       the last served read has issued.
   * - Failed (SLVERR or DECERR on a beat)
     - The primary gets SLVERR as described in "Fill errors". Every other
       target of the fill commits in list order as an error completion and
       gets SLVERR on every R beat and on B. Then an allocating MSHR issues
       its ``OP_FILL_INVAL``. Targets appended after the fill's first beat
       re-arm the MSHR after the invalidate commits, or after the last error
       completion when nothing was allocated. With no target left the MSHR
       frees at that point.

Re-arming
~~~~~~~~~

The first remaining target issues from the MSHR as a replay that
takes a full decision: prediction, lookup, bypass, victim and insertion, as a
new request would, and the write holds of its line (write-around and OWT
entries). It holds a WBB index and a data queue credit but no MSHR credit,
because its commit re-arms the same MSHR. It always misses, because no
other operation can bring in a line that an MSHR holds. A read or partial
write then makes the MSHR fetch again with the new way or with no way,
forwarded from the line's newest full WBB entry if there is one. A full-line
write that allocates writes the line at commit, and the MSHR holds the new
way and replays the rest of its list into it. A write that is written
around completes, and the next target re-arms once the write-around has
retired. Until then that target waits in its MSHR while other MSHRs' replays
pass it ("Giving way"). Every round completes at least one target, so a target waits for
at most 8 rounds.

Commits of merged requests
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each merged request commits exactly once in its own right, as a replay, a
re-arm, a served read or an error completion. A partial write whose re-arm
allocates commits once more when it replays after its fill, like a primary.
The rules of the replacement state for each of them are:

.. list-table::
   :header-rows: 1
   :widths: 22 26 52

   * - Commit
     - Outcome
     - Prediction, sampler, training and scores
   * - Replay into the filled way
     - ``HIT``, in the way the fill wrote
     - A read or atomic is predicted like any request: it takes the
       one-prediction slot, pushes the history, promotes the line, sets the
       reuse bits, clears lastmiss and trains a sampler that covers the set.
       It is a predicted commit for the training delay. A hit never scores.
   * - Re-arm
     - ``MISS``, ``BYPASS`` or ``NOALLOC``
     - As a new request of its kind. A read or atomic in a leader set scores
       a miss.
   * - Served read
     - ``BYPASS``, whatever y\ :sub:`out`, ``force_lru`` or the candidates
     - Predicted like a bypassed read: it takes the one-prediction slot,
       pushes the history, sets no reuse bit, trains a sampler of its set, is
       a predicted commit, scores a miss in a leader set and can execute a
       pending steal. It changes nothing in the set, allocates nothing and
       fetches nothing. An uncorrectable tag in the set does not make it
       SLVERR, because its line cannot be in the set.
   * - Error completion
     - ``NOALLOC``, ``resp`` SLVERR
     - Not predicted. It changes nothing, trains nothing, never scores and
       never executes a steal, like ``OP_FILL_INVAL``. It takes a commit
       number.

A served read trains and scores because the reference document's sampler
sees every access to a sampled set: the second access to a line that was
bypassed is a miss under that policy, and the predictor should learn it.
The data of a served read is the line as of its primary's commit, which no
commit changes before its own, because every access to the line in between
is one of the MSHR's targets. Its R beats can therefore leave before its
commit record.

An atomic merges and orders like a write: served reads stop at it, it
replays into a filled way, and after a fill that allocated nothing it
re-arms the MSHR.

Target storage
~~~~~~~~~~~~~~

Each MSHR keeps the head and the count of its list in flip-flops. The
targets themselves, 64 x 8 of them with the request fields that a replay
needs, are too many for flip-flops and sit in two 1R1W RAMs of 512 rows,
one per tag bank, at row ``{mshr, slot}``. Only the bank of an MSHR's line
appends to it, so each RAM has one writer, and both banks can append in one
cycle. Each MSHR also keeps its list's tail in flip-flops, so an append
writes its row without an add. Each RAM gives one target per cycle, at a
ring slot that the reader holds in a register (the replay port's pick
register, or the head and offset of the copy walk below), so no RAM is ever
searched and no read address passes through a choice among the MSHRs.

The reads that a fill serves are fixed when its first beat arrives. The
file keeps that beat in a RAM with one beat per MSHR until the second beat
has arrived, because a failing second beat turns every target of the fill
into an error completion and no served read may have its R data by then.
When the second beat is good, the file holds it at its port while it reads
the served targets in list order, and queues one copy of a beat for each
half that a served read touches, ahead of the second beat itself. Fill beats
behind it wait. The served reads then leave the list as replays, so a
served target is read twice from its RAM.

The primary counts as one of the 8 targets for as long as its MSHR is live,
so a list holds at most 7 appended targets. The MSHR file gives each tag
bank a registered full flag per MSHR that includes every append up to the
cycle before. An MSHR that re-arms keeps its list, and the re-arming target
takes the primary's place in the count.

Replay port
~~~~~~~~~~~

Replays, served reads, error completions, re-arms, primary replays and
invalidates all leave the file through one replay port into the tag
pipeline. The port has three registers in a row, so that no 64-way choice
sits in front of the target RAMs' addresses:

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Register
     - Loaded in
     - Work in that cycle
   * - Pick register
     - t
     - round-robin choice over the registered request bits of the 64 MSHRs;
       the MSHR index, its registered kind, its bank and the slot of its
       target are loaded
   * - Read copy
     - t + 1
     - the bank's target RAM is read at row ``{mshr, slot}`` from the pick
       register alone, for the kinds that come from the list, and the MSHR's
       line is loaded
   * - Replay register
     - t + 2
     - the request is formed from the RAM data on the port, or from the
       primary for a primary replay or an invalidate, and loaded; the tag
       pipeline sees it from t + 3

A register takes a new entry when it is empty, or when its own entry moves
on in that cycle, so with every replay taken the port moves one replay per
cycle. The pick register does not move on while the copy walk of a fill
that serves reads holds the RAM's read port, if its kind needs the RAM. The
read copy keeps the RAM data of its first cycle, because a later read
replaces it on the port.

The replay register also keeps the WBB and OWT entries that hold its line,
for hold rule 4 and the WBB pin, so the tag pipeline checks a replay without
a line compare. When a request is loaded, its line is searched against both
tables in that cycle, from the line in the read copy. A WBB entry allocated
for the line by a commit of that cycle is added, and so is the OWT entry
given to a WBB entry of the line whose AW goes out in that cycle, because
neither is valid until the next cycle. While the replay waits in the
register, the kept entries follow the same two rules and drop every entry
whose valid bit has fallen. The tag pipeline takes the pin from the kept WBB
entries whose newest flag is set, which names a live entry, because the
newest flag falls with the valid bit. For hold rule 4 it takes them as they
are, so the check is the one a full search would give with every allocation
up to the cycle before and every free up to the cycle before that ("Hold
rules"). The waiting report masks them with the valid bits ("Giving way").
For example, a replay loaded in the cycle in which the AW of its line's
write-around goes out waits for that write in its first cycle at the port,
although the OWT shows the entry only from then on.

An append arrives late in the cycle from the tag pipeline's grant, and its
row needs the list's tail, so the target RAM takes the row and the target
from registers and writes them in the next cycle. A read of that row in the
write cycle gets the registered target instead of the RAM's old contents,
so every read sees the appends that its list's count includes. The request
bits see an append one cycle after its count does, so the target is picked
two cycles after the append and read three cycles after it at the earliest.

Request bits and kinds
~~~~~~~~~~~~~~~~~~~~~~

Each MSHR has a request bit and a kind in flip-flops. They are computed
from the MSHR's registered state, and in the same cycle only a fill that is
done and a waiting report act on them, because appends and issues arrive
late in the cycle from the tag pipeline. An issue leaves them right, since a
list's count and its count in flight drop together. An append, a commit or
a release reaches them one cycle later, which can only delay a pick, never
make a wrong one. What an MSHR sends follows its state, and within its list
the kind comes from its counts:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Kind
     - Due when
   * - Primary replay
     - a write or atomic primary has allocated, and both fill beats have
       been queued to the data array without error; nothing else of the
       MSHR is sent before it
   * - Served read
     - the list holds served reads of a fill that allocated nothing, after
       both beats are queued
   * - Error completion
     - the list holds targets of a failed fill, after both beats are queued
   * - Invalidate
     - a failed fill had allocated a way, and its error completions have all
       issued
   * - Replay into the filled way
     - the MSHR holds a way, its fill was good and its primary is done, and
       the list is not empty
   * - Re-arm
     - anything else with a non-empty list: after a fill that allocated
       nothing once the served reads have issued, after the invalidate
       commits, after a failed fill without a way once the error
       completions have issued, or after a re-arm that did not allocate
       commits

The request bit is clear while a fetch or a fill is outstanding, while a
re-arm or an invalidate is between its pick and its commit, while a
primary replay is between pick and issue, and while the MSHR waits (below).
It does not count a pick of its own cycle either, so an MSHR in the pick
register is never picked, whatever its bit. Otherwise the bit is set when a kind is
due and either

* nothing of the MSHR is between pick and issue; or
* every target of it between pick and issue has the kind due now, that kind
  is a served read, an error completion or a replay into the filled way,
  and the MSHR holds at least one more target of that kind than it has in
  flight.

A re-arm, a primary replay and an invalidate are therefore picked alone, and
a change of kind waits until the targets before it have issued.

The round-robin pointer moves past an MSHR when it is picked. A cycle with
no pick, because the pick register holds or the pick is dropped (below),
leaves the pointer where it is.

The list, its head, its counts and the MSHR's state change only when a
target issues, never at the pick. A target's slot is the list head plus the
number of its MSHR's targets between pick and issue, fixed at the pick. When
an earlier target of the same MSHR issues, the head moves up by one and the
count in flight drops by one, so the slot held in the pick register stays
right without a look back through the 64 heads. An append writes behind the
tail and changes no slot in flight. Each list therefore leaves in order.
A re-arming target leaves the list when it issues, its fields travel with
it, and its commit records them as the MSHR's primary, so its slot can be
reused by a later append at once. Between that issue and the commit the
list can take appends up to 7 again, so with the re-arm as its new primary
the MSHR still holds at most 8 targets.

Throughput
~~~~~~~~~~

With every replay taken, the port sends one replay per cycle across MSHRs,
and one MSHR's list reaches the replay register at one target every two
cycles. A replay into a filled way, a served read and an error completion
of one line then still wait in the replay register for the same-set hold,
which spaces the issues of one line five cycles apart. With k MSHRs sending
such targets on k different sets, the port therefore issues about min(k, 5)
replays in five cycles. The MSHR unit test (``make test``, ``unit.mshr``)
measures the port's own rate with the same-set hold lifted. The first
target after a fill issues 3 cycles after the MSHR's state changes, one
cycle later than with a combinational pick, and the first target after the
commit of an invalidate or a re-arm 4 cycles after.

A replay in the replay register issues ahead of new requests in its bank,
and a predicted replay takes the one-prediction slot ahead of the other
bank. While it waits for a hold, its bank's queue issues as usual, with two
exceptions that keep the replay's set and resources from being taken from
it. No maintenance operation on the replay's set issues while the replay
is in the register and hold rule 4 does not hold it. While a predicted
replay waits in the register and the prediction engine is not ready, the
bank's queue issues appends only. A lookup of the replay's set could
otherwise issue in every cycle in which its set is free and the engine is
busy, and hold the set again each time. So no lookup of the replay's set
issues while the replay waits, and ``hs_tag_select`` asserts both rules
(``replay_set_kept``, ``replay_engine_kept``). The holds it can wait for at
the port (the same-set hold, a reserved WBB index, a data queue credit, the
prediction engine, the lookup slot and a configuration drain) end without
any action of the MSHR file.

Giving way
~~~~~~~~~~

A replay that hold rule 4 holds (a write-around WBB entry or an OWT entry for
its line) can wait for a memory write response, hundreds of cycles, so it
does not wait at the port. Every kind that the port sends obeys hold rule 4,
the invalidate included. The tag pipeline reports the replay as waiting in
any cycle in which it is in the replay register and a write of its line is
in its table, that is, while its kept entries masked with the valid bits of
that cycle give a write-around WBB entry or an OWT entry. In the cycle after
the last such write leaves its table, the kept entries still hold the
replay ("Hold rules"), but it is not reported, and it issues in a later
cycle as any other replay. The tag pipeline asserts that the report equals
a full search of both tables (``replay_wait_exact``). In a cycle with a
report the file drops the replay from the replay register, drops every other
target of the same MSHR in the read copy and the pick register, drops a
pick of that MSHR made in the same cycle, and marks the MSHR waiting.
Because nothing of the MSHR changed at their picks, the dropped targets are
still at the head of its list in the same order, and a primary replay or an
invalidate is still due from its state. The port goes on with other MSHRs
in the next cycle. A reported replay never issues in its cycle, and an
append to its MSHR in that cycle goes to the list as usual.

A waiting MSHR is never picked. Hold rule 4 for a line ends only when an
OWT entry of that line retires, because a write-around WBB entry always
passes through the OWT. The file therefore keeps the OWT's valid bits of
the cycle before, and when one falls, it registers that entry's line and
compares it with the line of every waiting MSHR. An OWT entry is offered for
a new write no earlier than the second cycle after its B, because its
offer is registered from the valid bits, so its valid bit is low for at
least one cycle and its line still reads the retired line in the cycle
after the B. (The offer register's free check and the OWT's allocation
check assert this.) A match clears the waiting mark in the second cycle
after the B handshake, and the MSHR can be picked from the third. A report
in the same cycle as a release sets the mark again, because the report
already sees the OWT of that cycle.

If another write of the line is still outstanding, its first target is
reported again and waits again. While an MSHR waits, no new write of its
line can start, because every access to the line is one of its targets and
maintenance by address waits for the MSHR, so it is offered at most once
more per write of the line that was outstanding when it first waited. A
release can also come from a write of the line that retired in the cycle
before the report, which costs one more pass through the port. A report
is made only while a write of the line is outstanding, which is what the
MSHR proof takes of the tag pipeline. An MSHR is never waiting when it is
allocated.

Giving way adds the wait for every write of the line outstanding when a
target is first offered to the time that target leaves its MSHR. The
target and MSHR budgets of "Completion bound of the proof build" count it
through the write bound L\ :sub:`W`.

Errors and reset at the port
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A fill arrives only for an MSHR that waits for it, and such an MSHR has no
target between pick and issue: its replays start after both fill beats are
queued to the data array, and a re-arm, the last target it sends before the
next fetch, is picked alone. A fill error therefore never meets a picked
target of its own MSHR, and the targets it counts at its first beat are
exactly its list. A fill error of another MSHR changes nothing in the
port's registers.

The slice has one reset, so the port's registers, the waiting marks and the
counts in flight reset with the MSHRs, the tag pipeline and the tables. No
replay is half issued across a reset or sent again after it.

Request queue depth
~~~~~~~~~~~~~~~~~~~

The request queues hold 16 requests per bank (``REQ_QUEUE_DEPTH``). Without
merging, the second half of every line in 32-byte streaming waited in the
queue for the line's MSHR, about 120 cycles, so the queues needed 32 entries
to keep feeding new lines. With merging it waits for the same-set hold of
its primary, 5 cycles after the primary issues, and then for a cycle in
which its bank has no lookup ready or keeps the lookup slot empty
("Appends"). The rest covers bursts from the ingress and the cycles when
the one-prediction slot goes to the other bank. A requester that offers
more than the slice can take fills the queues whatever their depth, and
the prediction slot, the MSHRs or the manager port is then the limit.

32-byte streaming
~~~~~~~~~~~~~~~~~

When a stream of lines is read as two 32-byte reads, every line takes the
prediction slot twice. The first half's lookup misses, and the second half,
appended to that MSHR, replays into the filled way. Half a line per cycle
therefore needs the slot in every cycle, and the streaming figure is about
the share of cycles in which the slot is used. At a memory latency of 100
cycles the slot is used in 94% of them. In most of the rest the engine
holds its tables' one port for a training step whose window has opened
("Training delay"). The step takes two cycles of the port and cannot be
moved earlier, because the predictions before its window must not see it.

Each first half closes its bank's lookup slot three cycles after it issues.
Because AR is taken in order, the bank whose queue is full sets the pace,
and the other bank's queue holds only the line or two that the ingress lets
past. With turns alone, that bank's candidate was often granted in the
cycle before the full bank's closed cycle, and the closed cycle was lost
(about 4% of all cycles). The third rule of the prediction slot gives the
full bank the cycle before, so the other bank takes the closed one.

A read holds its RDB rows from AR to its last R beat, which takes about 150
cycles for a first half and 160 for a second half, so the stream keeps
about 140 rows in use. With 128 rows the ingress ran out of rows, which held
the figure at 90% under turns alone and at 92% with the third rule. The 160
rows cover the lines of all 64 MSHRs (128 rows) and both request queues (32
rows). With 192 or 256 rows the figure is the same, because the prediction
slot is then the limit, and more rows would only let more reads wait on a
slow R channel. At full rate about 55 MSHRs are live, each from its miss's
commit to its replay's issue (about 120 cycles).

Atomics
-------

The four AXI5 atomic classes run in a small ALU beside each data bank, as one
read-modify-write of the 32-byte row that holds the atomic's data. Nothing
else touches that row between the read and the write. An atomic arrives on AW
and W like a write, takes a write slot for its operand and, if it returns
data, one RDB row for the original value. In the tag pipeline it is a
predicted operation (``OP_ATOMIC``) and is treated like a read for
prediction, history, sampler training, placement and steal scores. Its data
effect is that of a write: the line ends dirty.

Decode
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - AWATOP[5:4]
     - AWATOP[3:0]
     - Operation
   * - 0
     - any
     - not an atomic
   * - 1
     - {e, f}
     - AtomicStore with function f, endianness e; B only
   * - 2
     - {e, f}
     - AtomicLoad with function f, endianness e; R beat and B
   * - 3
     - 0
     - AtomicSwap; R beat and B
   * - 3
     - 1
     - AtomicCompare; R beat and B
   * - 3
     - 2 to 15
     - reserved; refused, B only

Here e = 0 is little-endian and e = 1 big-endian, and the function f is one
of ADD (0), CLR (1), EOR (2), SET (3), SMAX (4), SMIN (5), UMAX (6) and
UMIN (7).

Accepted forms
~~~~~~~~~~~~~~

Every atomic fits one 256-bit beat, so AWLEN must be 0 and AWSIZE gives the
outbound data size of 2\ :sup:`AWSIZE` bytes:

* AtomicStore, AtomicLoad and AtomicSwap: AWSIZE 0 to 3 (1 to 8 bytes),
  AWADDR aligned to the data size, AWBURST INCR. The value is n =
  2\ :sup:`AWSIZE` bytes at AWADDR.
* AtomicCompare: AWSIZE 1 to 5 (2 to 32 bytes) holding a compare value and a
  swap value of n = 2\ :sup:`AWSIZE-1` bytes each. AWADDR is aligned to n.
  When AWADDR is aligned to 2n the burst is INCR, and when it is not the
  burst is WRAP. The compare value sits on the byte lanes of AWADDR and the
  swap value on the other half of the 2n-byte container (AWADDR with bit
  log2(n) inverted), as AXI5 places them.

Any other AWLEN, AWSIZE, alignment or burst type, and a reserved encoding,
is refused. A refused atomic takes all of its W beats, touches nothing and
gets BRESP SLVERR. A refused AtomicLoad, AtomicSwap or AtomicCompare also
gets its one R beat with RRESP SLVERR and zero data. AWLOCK, AWCACHE and
AWPROT are ignored. The operand bytes are taken from the byte lanes of the
value (and, for AtomicCompare, of the whole container) whatever WSTRB says.

Because the container of every accepted atomic is aligned to its own size
and at most 32 bytes, the atomic touches exactly one half of its line.

Functions
~~~~~~~~~

For AtomicStore and AtomicLoad, let m be the n-byte value in memory and d the
n-byte operand, each read from its lanes as an unsigned integer in the
atomic's endianness: little-endian puts the least significant byte at
AWADDR, big-endian the most significant. The new value is:

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Function
     - New value
   * - ADD
     - (m + d) mod 2\ :sup:`8n`
   * - CLR
     - m AND NOT d
   * - EOR
     - m XOR d
   * - SET
     - m OR d
   * - SMAX, SMIN
     - the larger or smaller of m and d as n-byte two's complement values
   * - UMAX, UMIN
     - the larger or smaller as unsigned values

The new value is written back in the same endianness. AtomicSwap writes d.
AtomicCompare compares the n bytes at AWADDR with the compare value, byte for
byte, and if every byte is equal writes the swap value there. Otherwise
memory is left as it was.

For example, a 4-byte little-endian AtomicLoad ADD of 1 at 0x1004, with
bytes FF FF 00 00 at 0x1004 to 0x1007, reads m = 0x0000FFFF and leaves
00 00 01 00. With AWATOP[3] set the same bytes read as m = 0xFFFF0000 and
become FF FF 00 01. An 8-byte AtomicCompare at 0x1004 is a WRAP burst whose
compare value is in lanes 4 to 7 and whose swap value is in lanes 0 to 3 of
the container 0x1000 to 0x1007. It writes only 0x1004 to 0x1007.

Responses
~~~~~~~~~

AtomicStore gets only a B. AtomicLoad, AtomicSwap and AtomicCompare get one R
beat (RID = AWID, RLAST set) and one B. The R beat carries the whole 32-byte
half of the line that holds the atomic, as it was before the atomic, so the
original value is on the byte lanes of its address: n bytes at AWADDR (for
AtomicCompare, the n bytes of the compare value). Its RRESP and the BRESP are
both OKAY or both SLVERR. The data of an SLVERR beat is not specified, except
that a refused atomic returns zero.

The B takes its place in the B order of ID AWID when AW is taken, as for any
write. AXI5 requires the ID of an atomic to be unique among the outstanding
transactions, and the slice does not check it. If a manager breaks the rule,
the order of the atomic's R beat against reads of the same ID outstanding at
the same time is free (``interface.rst``, "Order"), and every response is
still correct. Internally the R beat takes its place among the reads of its
ID when the write side accepts the atomic's last W beat, which can be later
than the W handshake at the port.

Hit
~~~

A hit is a predicted ``HIT``: it promotes the line, updates its reuse and
lastmiss bits and trains like a read hit. The commit sets the line's dirty bit
and sends one atomic data operation to the data bank. The bank reads the row,
corrects it, hands the old half to the RDB row, runs the ALU in three stages
and writes the row back with fresh check bits. Other rows of the bank are
served meanwhile, and a later access to the same row waits until the write is
in. The B is sent when the write is queued to the SRAM.

A single-bit error in any word of the row is corrected in the computation
and logged as ``DATA_CE``, and the write rewrites the row with corrected data,
so no scrub is queued. A double-bit error in any word answers SLVERR on R and
B, writes nothing and is logged as ``DATA_UE``. The line stays dirty.

Miss
~~~~

A ``MISS`` allocates the victim way like a read miss (same position, reuse
and lastmiss bits, dirty victim readout) and an MSHR. The new tag is written
clean. The fill is written into the way and is not copied to the RDB. After
both fill beats the MSHR replays the atomic, which is a predicted operation
like any other: it pushes the history, trains, commits as a ``HIT`` (counted
in ``PRED_HIT``) and then runs as a hit. The MSHR frees when the replay
issues. A replay that does not hit, which only an uncorrectable tag can
cause, is answered SLVERR.

If either fill beat fails, the MSHR invalidates its way (``OP_FILL_INVAL``)
and the atomic gets SLVERR on R and B and has no effect.

No allocation
~~~~~~~~~~~~~

An atomic with outcome ``BYPASS`` or ``NOALLOC`` (a predicted bypass, an
all-zero partition mask, or every way excluded) is computed on the fill data
and written around. Its commit allocates an MSHR that fetches the line
without a way, and a write-around WBB entry for the line. When the fill beat
of the atomic's half arrives, the data bank runs the ALU on it, puts the old
half into the RDB row, writes the result into that beat of the WBB entry with
strobes on the n bytes the atomic writes, and sends the B. For AtomicCompare
those strobes are set whether or not the compare matched, so memory gets
back the value it had. The other fill beat goes into the entry with no
strobes. The entry then goes to memory as a write-around, by the rules of
the writeback buffer.

A fill beat that fails, on the atomic's half or on an earlier beat, makes the
atomic answer SLVERR on R and B, and its WBB beat is written with no strobes,
so the write to memory changes nothing. A failure of the second beat alone,
when the atomic is in the first half, is logged and leaves the atomic done.
If the line is in a full WBB entry when the atomic issues, the fill is
forwarded from it as for a read.

Uncached atomics to one line are serialized through the hold rules, from any
IDs. The second one waits at issue while the first one's MSHR is live, then
while its write-around WBB entry or OWT entry is, so it issues only after
memory has answered the first one's write, and its own fetch returns the
first one's result.

Tag errors
~~~~~~~~~~

An atomic that hits no other way of a set with an uncorrectable tag gets
SLVERR on R and B, changes nothing and commits as ``NOALLOC`` with resp
SLVERR, as a read does.

Commit record
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Case
     - Record
   * - Hit, replay or not
     - ``OP_ATOMIC``, ``OUT_HIT``, ``way`` the hit way; a replay shows its
       MSHR in ``mshr``
   * - Allocating miss
     - ``OUT_MISS``, ``way`` the victim way, ``mshr`` the MSHR allocated,
       ``wbb`` the entry of a dirty victim
   * - No allocation
     - ``OUT_BYPASS`` or ``OUT_NOALLOC``, ``mshr`` the MSHR that fetches,
       ``wbb`` the write-around entry
   * - Uncorrectable tag, no hit
     - ``OUT_NOALLOC``, resp SLVERR

In every case ``predicted`` is set and ``yout`` holds the predictions, as for
a read.

Maintenance
-----------

Software starts a maintenance operation through the ``MAINT_*`` registers
(``interface.rst``). A small engine beside the tag pipeline turns it into
``OP_MAINT`` operations, which issue and commit in the tag banks like any other
operation and appear in the commit record. There are three kinds:

* clean: a valid dirty line is written back to memory and stays valid and
  clean, and a clean line is left alone;
* invalidate: the line is dropped, and dirty data is discarded;
* clean and invalidate: a valid dirty line is written back, and the line is
  dropped.

Each kind can name its line by address (one ``OP_MAINT`` on that line) or by
set and way (one ``OP_MAINT`` on whatever that way holds). A full flush is a
clean and invalidate of every line: one ``OP_MAINT`` by set and way with kind
``MAINT_CINV`` for every set and way of the slice. Only one operation runs at
a time.

What a commit does
~~~~~~~~~~~~~~~~~~

A maintenance commit acts on at most one line, the line acted on:

* by address, the way whose tag matches the line, found like the hit of an
  access (a way with an uncorrectable tag never matches);
* by set and way, the named way if it is valid and its tag is correctable.

When there is such a line, a clean of it writes it back if it is dirty: a
WBB entry is allocated at the commit, the line's two beats are read out of
the data array into it before any later operation can touch the way, and it
becomes one writeback with every strobe set, exactly like a dirty victim. The
tag is rewritten clean and stays valid. An invalidate rewrites the tag invalid
and allocates nothing. A clean and invalidate does both: a dirty line is read
out into a WBB entry and the tag is rewritten invalid. When there is no line
to act on, the commit changes nothing in the set apart from the scrub of a
corrected tag.

A clean's writeback is read out after its commit, so a double-bit data error
in that readout is found only once the tag has been rewritten. The damaged
words are then written back with their strobes low and every good word with
its strobes set, as for a dirty victim ("Damaged words"), and the line stays
valid and clean. Memory then holds the line's newer data in every good word
and its older copy in each damaged word. While the line stays in the cache,
the R beats of its damaged half answer SLVERR and the other half reads
normally. When the line later leaves the cache it is dropped with no
writeback and no further event, and later reads return memory's copy: the
newer data of the good words and the older copy of each damaged word, all
with OKAY. Each damaged readout beat is logged as ``DATA_UE``, and the
operation completes with ``MAINT_STATUS.ERROR`` set (see "Completion"). A
clean and invalidate of such a line writes it back in the same way and drops
it at once.

An invalidate or clean and invalidate by set and way of a way whose tag is
uncorrectable clears that way: its tag word is rewritten invalid with fresh
check bits, and its data is discarded, because it cannot be trusted. From then
on the way is an ordinary invalid way. A clean by set and way of such a way
does nothing. An uncorrectable tag in the row is logged at every maintenance
commit that reads it, as for any other operation.

Maintenance is never predicted. It takes no prediction, pushes nothing into
the history, never reaches a sampler and never changes a score. It keeps
every recency position. A line that is dropped (an invalidate, or a clean and
invalidate, that finds a line, or the clearing of an uncorrectable way) keeps
its position, and its reuse bits for every policy and its lastmiss bit are
cleared. A clean changes no position, reuse or lastmiss bit. A maintenance
commit takes a commit number like every other commit, and, being an operation
other than ``OP_FILL_INVAL``, it executes a pending steal when it commits in a
leader set of the loser, exactly as a write does.

For example, a set holds A at position 3 (dirty, reuse bits 1 for every
policy) and B at position 7. A clean and invalidate by address of A writes A
back, leaves the way invalid at position 3 with all its reuse bits and its
lastmiss bit clear, and leaves B alone. The next miss to the set that has
that way among its candidates finds it dead, because it is invalid, so it is
the victim if no dead candidate sits above position 3.

Issue
~~~~~

An ``OP_MAINT`` issues from the engine, beside MSHR replays and the bank's
request queue, and obeys the same hold rules as an access, with these
differences:

* A maintenance operation by address waits while its line has an MSHR, a
  WBB entry of any kind or an OWT entry (rules 3 and 4). A line with a fill
  in flight therefore waits until its MSHR frees, and the operation then sees
  the filled line. A line whose dirty victim sits in the WBB waits until that
  entry leaves the WBB. Rule 4 alone would let the operation issue before the
  entry's AW, and from the AW on the OWT entry holds the line anyway.
* A maintenance operation by set and way waits while an MSHR holds that set
  and way (a fill is pending to it). It does not look at the line the way
  holds, because that line has no MSHR.
* A clean or a clean and invalidate holds a reserved WBB index and a data
  queue credit at issue, which the commit returns if it allocates nothing. An
  invalidate needs neither. No maintenance operation takes an MSHR.
* The same-set rule, the configuration drain and the tag port rule apply
  unchanged, so nothing issues during the initialisation walk, a re-seed walk
  or a drain.

Replays go first. When a maintenance operation and a queued request of one
bank are both eligible, the bank alternates between them. The choice uses
the queue's eligibility of the cycle before. The turn passes to maintenance
when the queue issues and back to the queue when maintenance issues, and
maintenance issues on the queue's turn only while the queue had nothing to
issue in the cycle before.

The alternation alone does not keep a read from waiting for a whole walk.
Bank 0's walk can issue in every cycle in which bank 1 has the priority for
the prediction slot. Each of its operations that rewrites its set row closes
bank 0's lookup slot three cycles later, in a cycle in which bank 0 has
priority, so read X of bank 0 is closed out in the cycles of one parity and
loses the prediction slot in the others. X is never eligible in the cycle
before a walk operation, so the alternation never gives it a turn.

Each bank therefore counts the maintenance operations that it issues while
its queue has an eligible lookup. After ``MAINT_PASS_LIMIT`` (8) of them with
no lookup of the queue in between, the bank issues no maintenance until its
queue has issued a lookup, and each lookup of the queue sets the count back
to zero. An append of the queue does not reset it, because a stream of
appends, each handing the turn back to maintenance, would keep X out in the
same way. In the case above the walk passes X 8 times and stops, and X issues
in the next cycle in which bank 0 has priority and an open lookup slot.

While an operation by address waits for the MSHR of its line, that MSHR takes
no appends. Requests of the line wait in the queue and issue as lookups after
the MSHR has freed, so the list drains even when a requester keeps accesses to
the line outstanding. For example, with partition 1 uncached, a read of line L
allocates an MSHR with no way, and a requester keeps 8 partial writes of L
outstanding, sending a new one whenever one gets its B. Each write would be
appended, re-arm the MSHR and be written around, and a clean of L would wait
on hold rule 3 for as long as the writes come. With appends stopped, the MSHR
frees once the targets it holds are done. If an access of L then takes a new
MSHR before the operation's turn comes, that MSHR takes no appends either, and
the operation issues in its turn once it frees.

An operation by set and way waits for the MSHR that holds its way. Such a
list usually empties soon, because after a good fill its targets replay back
to back ahead of any append, and a failed fill releases the way at its
``OP_FILL_INVAL``, where the operation can issue. While the replays wait for
a WBB index or a data queue credit, though, appends can refill the list, and
a requester that keeps accesses to the line outstanding could keep the MSHR
live, and a clean and invalidate of that way or a flush that reaches it
waiting, for as long as such waits recur. The bank therefore counts the
appends that the MSHR takes while such an operation waits for it, and after
``MSHR_TARGETS`` (8) the MSHR takes no more until the operation has issued,
when the count starts again. A short wait, such as one for a fill with a
few merged reads, is left as it was, so those reads are still served from
the fill.

An access to the line whose append is stopped waits in the queue and issues
as a lookup after the MSHR has freed. Its order with the operation is then
free, as for an operation by address. If the operation goes first and
invalidates the line, the access misses and fetches the line again.

Each bank registers the engine's operation one cycle before it can issue,
together with the operation's searches of the MSHRs, the WBB and the OWT, and
loads them again in every cycle that the operation waits. Only these three
searches are registered. The drain, same-set, WBB index and credit rules are
applied at issue as for any other operation. A registered search takes in
the bank's own allocations of its cycle, re-arms included with their way, and
an OWT entry given to a WBB entry of the line in that cycle, when the entry
enters the AW queue. An OWT entry whose B response retires it in that cycle
is left out. At issue the line searches are applied without the tables'
valid bits, and the way search is masked with the MSHRs' way flags of the
issue cycle. The OWT search is exact for the issue cycle, because it has
taken in the retirements. The MSHR and WBB searches see a free one cycle
late, as for a queued request (hold rules), so the operation can issue a
cycle later than a full search would let it, and never earlier. Waiting for
every WBB entry of the line, rather than for a write-around or an entry whose
AW goes out in the issue cycle, keeps the WBB's AW choice out of the issue
decision. An operation that issues leaves the register, and the
engine's next one is loaded in the cycle after, so a bank issues maintenance
at most every other cycle.

Completion
~~~~~~~~~~

An invalidate is complete once its commit has been made. A clean or a clean
and invalidate (by address or by set and way) is complete once it has
committed and every writeback that it covers has its B response from memory.
It covers the writeback that its own commit allocates and every earlier
writeback of the same line that is still in the WBB or the OWT at its commit,
such as an eviction of the line that has not yet reached memory. A full
flush covers every writeback that is in the WBB or the OWT when it starts and
every writeback allocated by any commit from its start up to its last
``OP_MAINT`` commit, its own and those of other traffic.

If any covered writeback is answered SLVERR or DECERR, or holds a damaged
word (its readout met a double-bit error, so that word is sent with its
strobes low), the operation still completes when all its covered writebacks have their B,
and it completes with ``MAINT_STATUS.ERROR`` set, because some of that line's
data did not reach memory. The failing writeback is logged in the error log
as kind ``WRITEBACK``, and the damaged readout as ``DATA_UE``, like any
other. A
writeback that the operation does not cover never sets ``ERROR``.

Full flush
~~~~~~~~~~

The engine walks the slice way by way: for way 0, every set, then way 1, and
so on. Each tag bank takes the sets of its own half in increasing order, so
the two banks run side by side and a bank never issues two flush operations
to one set in a row. A flush operation can issue at most every other cycle
in each bank, and it waits only for a free WBB index
and data queue credit, the same-set rule, a pending fill in its way, the tag
port and its turn against queued requests. It never waits for an earlier
writeback to complete. The walk's writebacks leave at the manager port's
write bandwidth, two W beats per dirty line. A flush therefore takes at least
the larger of the number of lines in the slice (each bank walks half of them
at one every two cycles) and twice the number of dirty lines, in cycles.

Traffic may go on during a flush. Lines can then be allocated into ways that
the walk has already passed, and they stay in the cache. When a flush
completes, the following hold:

* every write whose B response was given before the write of
  ``MAINT_CTRL.START`` is in memory, or has been overwritten in memory by a
  later write of the same bytes, unless its writeback was answered SLVERR or
  DECERR or a word that it wrote was damaged on readout (that word is then
  sent with its strobes low, so memory keeps its older copy of the word), in
  which cases ``ERROR`` is set, or its line sits in a way with an
  uncorrectable tag;
* a line is valid in the cache only if its allocation committed after the
  walk's operation on its set and way;
* with no traffic during the flush, the cache holds no valid line and the
  WBB and the OWT are empty.

For example, a dirty line L in set 5, way 9 that a read miss evicts while the
walk is at way 3 goes to memory through its eviction, which the flush covers.
If a later read brings L back into way 2 of set 5, which the walk has already
passed, L stays in the cache, clean, after the flush.

Protocol models
---------------

The line protocol (MSHRs with merged targets, replays, served reads, re-arms
and fill errors, victim readout, WBB forwarding, write-arounds and the
writeback order) is model-checked in Murphi outside CI by ``make model``.
``models.rst`` describes the models, their results and what they leave out.

The message-level model (``model/hs_line_msg.m``) has one set of one way, two
lines, two requesters issuing three requests between them, two MSHRs of two
targets, two WBB entries, two OWT entries and one fill error, against a
memory that serves reads and writes in any order. Every commit is one step
in commit order.

The model settled the writeback order rule. With the rule weakened to look
at the OWT only, it finds the second review's case S1: a write of L0, then a
write of L1 that evicts dirty L0 into the WBB with its readout still pending,
then a write-around of L0 that reaches memory first and is overwritten by
the older writeback. The rule therefore checks the WBB as well, sent or not.

The pipeline model (``model/hs_line_pipe.m``) runs one tag bank cycle by
cycle with its queue, the MSHR and its target lists, the WBB and OWT tables,
the registered search and its bypass. Without the bypass it finds the design
review's first case. It also settled two rules that the plan does not name.
An OWT entry allocated when the memory port sends an AW reaches the
registered search one cycle late, so the bypass corrects for new OWT entries
as well as for the commit stage's allocations and the tables' frees. A pin
taken at issue wins over the free of its WBB entry in the same cycle, so a
forward never reads a freed entry.

For merging the models settled four rules. An MSHR that would free in the
cycle a target is appended to it stays live, because otherwise the appended
request is lost. The served reads stop at the first merged write, because
serving a read behind it commits the read out of arrival order. A re-arm
keeps the write holds of its line and takes a WBB credit. Every merged
target commits through the tag pipeline in list order, so the commits of one
line stay in arrival order.

The pipeline model also runs the replay port cycle by cycle, with the pick
register, the target read from it, the replay register, the counts in
flight, the request bits and giving way with its registered release. It
finds no fault in the port's rules. With a pick's slot taken at the list
head alone, it finds an MSHR picked again in the cycle its previous target
issues, whose pick names the slot that target is leaving, so the slot counts
the targets in flight. With an OWT entry offered in the cycle of its B, it
finds the design review's case P1, a waiting MSHR that is never released,
so the offer is registered from the valid bits.

Reset and initialisation
------------------------

The slice has one clock and one reset, so a reset always resets all of it.
Reset clears all control state and abandons every transfer in flight. As
AXI requires, requesters and memory must be reset with it.

After reset the slice walks its arrays: every tag is invalidated, every set
gets the identity permutation (way w at position w) with reuse, lastmiss and
dirty bits clear, every predictor counter is cleared, every sampler entry is
invalidated and the leader sets are placed. AWREADY, WREADY and ARREADY stay
low until the cycle after every walk is done ("Ingress"). APB works from the
first cycle after reset.

Completion bound of the proof build
-----------------------------------

Every accepted request completes within a bound that is the sum of the
budgets of the steps it passes through. The bound is stated for the proof
build, where the proofs check its parts, and it holds only while the
environment keeps its own bounds:

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Symbol
     - Environment bound
   * - A
     - AWREADY, WREADY and ARREADY are low for at most A cycles in a row
       while the slice holds the matching valid high
   * - L\ :sub:`R`
     - each R beat of a fetch arrives within L\ :sub:`R` cycles of the AR
       handshake or of the fetch's previous beat
   * - L\ :sub:`B`
     - B arrives within L\ :sub:`B` cycles of the last W beat of its burst
   * - U
     - the requester holds RREADY and BREADY low for at most U cycles in a
       row while the slice holds the matching valid high
   * - L\ :sub:`W`
     - a write of a line (a writeback or a write-around) has its B taken
       within L\ :sub:`W` cycles of the commit that creates its WBB entry
   * - A\ :sub:`F`
     - the MSHR file's fetch and fill-operation handshakes (``fetch_ready``
       from the memory port, ``fill_op_ready`` from the data array) are low
       for at most A\ :sub:`F` cycles in a row while the file holds the
       matching valid high

No configuration drain, re-seed or maintenance operation is started while
the request is outstanding, because software may start them at any rate.

A read that misses passes through the steps below, and its bound is their
sum, T = 3 + T\ :sub:`Q` + 4 + T\ :sub:`M` + T\ :sub:`O`. A read hit
replaces T\ :sub:`M` by the data array's read, a merged request adds
T\ :sub:`T`, and a write-around adds T\ :sub:`WB` before its B.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Step
     - Budget in cycles
   * - AR handshake to the bank queue, or last W beat to the bank queue
     - 3 for a read, 2 for a write
   * - Bank queue to issue (T\ :sub:`Q`), under the conditions given with
       its count below
     - REQ_QUEUE_DEPTH (PIPE_STAGES + 5) - 1 + W\ :sub:`Q` = 159 +
       W\ :sub:`Q`, where W\ :sub:`Q` is the wait for reservations and
       credits given below, 0 while the bank holds an MSHR and a WBB
       reservation and both data queue credits
   * - Issue to commit
     - PIPE_STAGES - 1 = 4, exactly
   * - A replay's wait in the replay register (W\ :sub:`R`), with
       T\ :sub:`D` = 118 and T\ :sub:`WB` = 80
     - (PIPE_STAGES - 1) + W\ :sub:`C` + W\ :sub:`W` + 9 = 221, where
       W\ :sub:`C` = (PIPE_STAGES - 1) + T\ :sub:`D` = 122 is the wait for a
       data queue credit and W\ :sub:`W` = (PIPE_STAGES - 1) + T\ :sub:`WB`
       + 2 = 86 the wait for a WBB index
   * - MSHR allocation or last append to its free (T\ :sub:`M`), with
       A\ :sub:`F` = 1, L\ :sub:`R` = 2 and L\ :sub:`W` = T\ :sub:`WB` = 80
     - 2 (R + G) + 4 = 13,718, where one pass through the replay port waits
       P = (NUM_MSHRS + 6) W\ :sub:`R` = 2,210 cycles at most, one round
       R = 2 + 4 + (NUM_MSHRS + 1) (A\ :sub:`F` + 1) + 2 L\ :sub:`R` +
       8 (NUM_MSHRS - 1) + 2 + (NUM_MSHRS - 1) + 4 + P = 2,263 and giving way
       G = 2 (L\ :sub:`W` + 2 + 2 + NUM_MSHRS - 1 + P) = 4,594
   * - An appended target's wait in its list (T\ :sub:`T`), with the same
       bounds
     - R + G + 2 + P = 9,069
   * - Writeback buffer allocation to B (T\ :sub:`WB`), with the readout
       in the WBB within D = 6 cycles, A = 2 and L\ :sub:`B` = 3
     - 2 T\ :sub:`OWT` + max(T\ :sub:`OWT`, D) + 2 T\ :sub:`R` = 80,
       where T\ :sub:`OWT` = 1 + 2 NUM_OWT (A + 1) + L\ :sub:`B` = 16 and
       T\ :sub:`R` = T\ :sub:`OWT` = 16
   * - Last RDB row written, or a write slot's response in, to the last R
       beat or to B (T\ :sub:`O`)
     - 1 + (U + 1) (1 + 256 (NUM_RDB_ROWS + 1)) = 3,844 for R, and
       1 + (NUM_WSLOTS + 1) (U + 1) = 16 for B, both with U = 2 and counted
       from the later of that event and the pick of the same ID's previous
       read or B

The round R counts the replay stage and register (2), the pipeline to a
re-arm's commit (4), the fetch behind the other MSHRs' fetches, each of
which may wait A\ :sub:`F` cycles to be taken ((NUM_MSHRS + 1)
(A\ :sub:`F` + 1)), its two fill beats, each passed by the two beats of every
other MSHR's fill holding the port for 4 cycles, the fill queue and entry update (2), the
other MSHRs' replays picked first (NUM_MSHRS - 1), a walk holding the
target RAM's port (4) and the waits of its pass in the replay register (P).

A replay in the replay register issues ahead of its bank's queue in the
first cycle in which hold rules 2, 5, 6 and 7 let it, and a predicted replay
takes the prediction slot ahead of the other bank. A replay that rule 4
holds gives way ("Giving way"), so rule 4 keeps it in the register only in
its first cycle, when the only write of its line left its table in the
cycle before and is still in the kept entries. W\ :sub:`R` takes the
prediction engine as ready while the replay waits, and it adds up the other
holds one after the other:

* The same-set hold lasts at most PIPE_STAGES - 1 = 4 cycles, and so does
  the first cycle's wait for rule 4 with it. Only operations that issued
  before the replay reached the register can hold its set, since no
  operation on a held set issues, no lookup or maintenance operation of its
  set issues while it waits ("Throughput"), and the replay goes first once
  the set is free.
* A data queue credit comes back within W\ :sub:`C` = 122 cycles, the
  commit of the operation that took it and the data array's budget
  T\ :sub:`D`. Once the replay's data bank has a credit, no other operation
  of the bank takes it first, because every such operation also needs a
  WBB index and the lookup slot, the replay goes first while the engine is
  ready, and the queue issues appends only while it is not.
* A WBB index comes within W\ :sub:`W` = 86 cycles. While the bank holds
  none, none of its reads, writes or atomics issues. A taken index is
  allocated or returned at its commit, an allocated entry is released
  within T\ :sub:`WB`, and a released one is offered 2 cycles later. The
  other bank holds at most one offer, so the bank gets the second entry to
  be released at the latest.
* Lookups of the bank to other sets may issue while the replay is held,
  and each closes the lookup slot that falls on its commit, so each of the
  three waits above can be followed by 3 closed slots.

A lookup of the other data bank may take the WBB index while the replay
waits for its credit, but once the credit is back the replay waits for the
index at most once more, which gives W\ :sub:`R` = 4 + 122 + 86 + 9 = 221.

T\ :sub:`D` = 5 (2 DATA_QUEUE_DEPTH + FILL_QUEUE_DEPTH + SCRUB_QUEUE_DEPTH
+ 1) + 3 = 118 is the data array's budget as the testbench counts it (see
`Full and 256-set builds`_), with queue depths that are the same in every
build.

The engine's own wait is not counted, because this specification does not
bound it. The training delay rule ("Training delay") says which updates a
prediction must see, but not how soon they are written. If no run of cycles
in which the engine is not ready lasts more than E cycles outside
configuration drains, a predicted replay waits at most 4E cycles more than
W\ :sub:`R`. Once it has its set, its credit and its WBB index, no lookup of
its bank issues before it, so only the other bank can take the engine, and
only in the at most 3 cycles whose lookup slot is closed. Each of those
predictions, and the run in progress when the other holds end, can keep the
engine busy for E cycles. The engine of the RTL is ready again in the second
cycle after it reaches its limit of K outstanding predictions, since the
commit whose updates it waits for issued at least K cycles before and has
been through its sampler. That would give E = 2 and 8 cycles more, but it
is read from ``hs_pred_engine`` and neither stated as a rule nor proved, so
the budgets below keep W\ :sub:`R` = 221 with the engine taken as ready.

A pass through the port waits W\ :sub:`R` at most for each replay that
leaves the replay register before its own, and for its own. At most
NUM_MSHRS + 5 leave before it: the three that the port's registers can hold
when the pass starts, one of each other MSHR that the round-robin pick
reaches first while the MSHR's request bit is set, and one pick in each
cycle in which that bit is still clear. There are at most three such
cycles, all at the start of a pass: the cycle before its request bit is
registered, or, after giving way, the two cycles of the release and the one
after it. So P = (NUM_MSHRS + 6) W\ :sub:`R`.

A fill operation that waits for the data array also delays the fill beats
behind it, which R does not count. The MSHR proof budgets a fill with
A\ :sub:`F` = 1 at 73 cycles (11 for the fetch, 28 for each beat and 6 for
the queued last beat), and it counts every round as at least
T\ :sub:`WB` = 80 cycles, because a write of the line may run beside the
fill, so the wait is covered there. A\ :sub:`F` is an environment bound of
the MSHR file. Neither the memory port's AR queue nor the data array's
fill queue is proved to keep it.

G covers the wait of a target that gives way. A write of its line that is
outstanding when the target reaches the replay register started no later
than the commit that ended the round before, so it retires within
L\ :sub:`W` cycles of that commit. The MSHR is released 2 cycles after the
B, and its target is picked again behind the other MSHRs and reaches the
replay register 2 cycles later, and it may then wait P in the port. It can
be reported once more for a second write of the line that the port had
already passed, which G counts as a second wait of the same length. A list
of the proof build holds one appended target, so after its append the MSHR
finishes the round in progress and the target's own round, each with its G,
and frees. The target itself waits for the round in progress with its G and
then for its own stage, register and pass (2 + P).

L\ :sub:`W` is the writeback budget T\ :sub:`WB`, because every write that
holds a replay is a writeback or a write-around with its own WBB entry, so
the MSHR budgets hold wherever the writeback budget does. An earlier
version took L\ :sub:`W` = 12, a figure that no budget of the slice gives.

T\ :sub:`OWT` is one write's time from its AW issue to its B. Its two W beats
may queue behind the beats of every other outstanding write, and each beat
may wait A cycles for WREADY. T\ :sub:`R` is the wait of an entry that has
its data and no older write of its line, for a free OWT entry and the AW
arbiter, which is at most the B of an OWT entry that was already allocated.
An entry may wait on an older entry of its line, which waits at most
max(T\ :sub:`OWT`, D) for its own data and for an older write already in the
OWT, then T\ :sub:`R` to send its AW and T\ :sub:`OWT` for its B. The entry
itself then takes T\ :sub:`R` and T\ :sub:`OWT`. With two WBB entries no chain
of one line is longer than that, because the older entry's own predecessor
has left the WBB before the entry was allocated. Here L\ :sub:`B` is counted
from the later of the AW handshake and the last W beat, because memory may
take the burst first.

For R, T\ :sub:`O` counts the reads that may leave ahead of the read and
its own beats, each beat held up to U cycles. A read can be picked one cycle
after its last row write and two after its predecessor's pick. Up to
NUM_RDB_ROWS reads leave ahead of it: the one in the burst, the pending one,
and one pick for each row between the arbiter's last grant and the read's
own row. One of those rows may be the row of the burst, which retires and
takes a new read while ours waits. A read may have 256 beats, not only the
64 of a one-byte burst over a line, because a refused burst answers each of
its len + 1 beats with SLVERR. One beat of an older read may still sit in
the output buffer. That gives 1 + 256 (NUM_RDB_ROWS + 1) beats, and the
last of them leaves within (U + 1) times that many cycles of the read
becoming ready, less one. For B it counts
NUM_WSLOTS + 1 turns of the port of up to U + 1 cycles, one for the response
already at the port and one for each slot that the pick may serve up to and
including the write's own, plus the cycle of the pick.

T\ :sub:`Q` holds while the request waits in its queue under all of these
conditions:

* no replay is offered at the replay port, no maintenance operation is
  offered to the bank, and the bank's issue is enabled (hold rule 1);
* no MSHR, OWT entry or write-around WBB entry holds its line, as the
  request's kept entries give them ("Hold rules");
* the prediction engine is ready whenever the request, or a line-free
  entry older than it in its queue, is predicted;
* no older entry of its queue that has been passed ``QUEUE_PASS_LIMIT``
  times waits for a write-around of its line alone. Such an entry holds the
  younger lookups until the write-around's AW goes out ("Pass limit"),
  which this budget does not count.

Under them T\ :sub:`Q` counts the lookups that can issue from the
request's queue before it: the older entries, at most REQ_QUEUE_DEPTH - 1 of
them, and at most QUEUE_PASS_LIMIT younger ones ("Pass limit"). While the
bank holds every reservation and credit, the request or an older entry
leaves within G = PIPE_STAGES + 4 = 9 cycles of the last one to leave (the
gap), and each
leaves once, so the request waits at most REQ_QUEUE_DEPTH (G + 1) - 1 = 159
cycles. We call the cycle after that last issue, or after the push, gap 0:

* An operation of the request's set that issued by then holds the set
  until gap 3. No younger lookup of the set issues while the request waits.
  While the set is held it is held for them too, and otherwise the request,
  or the oldest entry of its line, is eligible unless the lookup slot is
  closed or a starved entry guards it, which stops the younger lookup as
  well.
* Younger lookups of other sets can therefore issue only in gaps 0 to 3.
  Each may close the lookup slot three cycles later, the last on gap 6,
  and each holds its own set until gap 7 at the latest.
* An older entry that has been passed QUEUE_PASS_LIMIT times guards the
  request from the cycle its own line is free, and until it has issued only
  it and older entries issue lookups. Its line may come free while a
  younger lookup of its set, which issued ahead of it in gap 3 while an
  MSHR or an OWT entry held its line, still holds the set until gap 7.
* At gap 8 the pipeline is empty and the slot open, so the request or the
  oldest entry that guards it is eligible. A predicted one may still lose
  the prediction slot to the other bank, and a bank that loses the slot has
  priority in the next cycle, so it or an older entry issues at gap 9 at the
  latest.

An earlier count gave 8 cycles (143 in all) and left out the guard in the
third case, which a bounded run in the formal proof document reaches with a
gap of 9.

Each lookup ahead of the request can also take a reservation or a credit
that the request then waits for, and so can those that issued before it
arrived. Once the limit is reached no younger lookup takes one, and
maintenance is excluded, so the
bank needs at most REQ_QUEUE_DEPTH + QUEUE_PASS_LIMIT of each kind. Every
MSHR that is busy in some cycle frees within T\ :sub:`M` of it, and a free
MSHR wanted by both banks is offered to them in turn, so the bank gets at
least NUM_MSHRS / 2 reservations in every T\ :sub:`M` cycles while it waits
for them, and the same holds for WBB entries with T\ :sub:`WB`. A data
bank's queue empties within the data array's budget T\ :sub:`D`, which gives
back DATA_QUEUE_DEPTH credits. Counted by hand, with N = REQ_QUEUE_DEPTH +
QUEUE_PASS_LIMIT = 20,

   W\ :sub:`Q` = ⌈2 N / NUM_MSHRS⌉ T\ :sub:`M` + ⌈2 N / NUM_WBB⌉ T\ :sub:`WB` +
   2 ⌈N / DATA_QUEUE_DEPTH⌉ T\ :sub:`D`,

with one term of T\ :sub:`D` for each of the two data banks that the
request's tag bank feeds. No proof checks W\ :sub:`Q`.

Which budgets the proofs have checked, and how, is listed in the formal
proof document.

Full and 256-set builds
~~~~~~~~~~~~~~~~~~~~~~~

The same sum holds at the full and 256-set sizes, and the slice testbench
checks it for every request of every top-level test. We take each request
along the longest of its paths, because the testbench does not know at
acceptance whether it will hit, miss or merge. An MSHR's lifetime T\ :sub:`M`
contains every replay of its list, so it covers a primary miss, a merged
target and a re-arm, and a replay then needs its commit and a data operation
(4 + T\ :sub:`D`). The bound of each kind is then:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Request
     - Bound in cycles, from the AR handshake, or from the later of the AW
       handshake and the last W beat
   * - Read
     - 3 + T\ :sub:`Q` + 4 + T\ :sub:`M` + 4 + T\ :sub:`D` + T\ :sub:`O,R`
   * - Write, to B
     - 2 + T\ :sub:`Q` + 4 + T\ :sub:`M` + 4 + T\ :sub:`D` + T\ :sub:`WB` +
       T\ :sub:`O,B`
   * - Atomic, to its R beat and to B
     - as a write, with T\ :sub:`O,R` for the R beat

The testbench evaluates the budgets below at the build's sizes. The writeback
and response budgets follow the table above, with a chain of every WBB entry
on one line, and the data array's budget T\ :sub:`D` for the readout D. The
bank queue's budget above is not proved and holds only under its conditions,
which the tests do not keep, so the testbench uses the interim T\ :sub:`Q`
below. It counts both
queues' worth of frees, the writes of the line and the replays, and at the
full build's sizes it is above the stated T\ :sub:`Q`, so the pass limit left
it as it was. Each budget counts every item that the rules of this document
let go first, so the bound is far above what a test sees.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Budget
     - Value in the testbench
   * - T\ :sub:`D`
     - 5 (2 DATA_QUEUE_DEPTH + FILL_QUEUE_DEPTH + SCRUB_QUEUE_DEPTH + 1) + 3,
       since a data bank holds no operation for more than five cycles
   * - T\ :sub:`WB`
     - max(T\ :sub:`OWT`, T\ :sub:`D`) + 2 NUM_WBB T\ :sub:`OWT`, with
       T\ :sub:`OWT` = 1 + 2 NUM_OWT (A + 1) + L\ :sub:`B`
   * - W\ :sub:`R`
     - (PIPE_STAGES - 1) + W\ :sub:`C` + W\ :sub:`W` + 9, with
       W\ :sub:`C` = (PIPE_STAGES - 1) + T\ :sub:`D` and W\ :sub:`W` =
       (PIPE_STAGES - 1) + T\ :sub:`WB` + 2
   * - P
     - (NUM_MSHRS + 6) W\ :sub:`R`
   * - R
     - the round above, with the models' A in place of A\ :sub:`F` in the
       fetch term (NUM_MSHRS + 1)(A + 1) and P for its pass through the
       replay port
   * - G
     - 2 (T\ :sub:`WB` + 2 + 2 + NUM_MSHRS - 1 + P), two waits of a target
       that gives way to a write of its line
   * - T\ :sub:`M`
     - MSHR_TARGETS (R + G) + 4, one round for each target that the list can
       hold
   * - T\ :sub:`Q`
     - ⌈2 REQ_QUEUE_DEPTH / NUM_MSHRS⌉ T\ :sub:`M` + (⌈2 REQ_QUEUE_DEPTH /
       NUM_WBB⌉ + 2) T\ :sub:`WB` + T\ :sub:`D` + PIPE_STAGES
       (REQ_QUEUE_DEPTH + NUM_MSHRS MSHR_TARGETS), enough frees of MSHRs and
       WBB entries for both queues, the writes of the line, a data credit and
       a same-set hold for every request and replay that may issue first,
       with the one-prediction slot shared fairly between the banks
   * - T\ :sub:`O,R`
     - 1 + (U + 1) (1 + 256 (NUM_RDB_ROWS + 1)), as in the table above
   * - T\ :sub:`O,B`
     - 1 + (NUM_WSLOTS + 1) (U + 1)

The environment bounds are those of the testbench models at the time. Each
model draws a low ready or a gap with a percentage, and forces the signal
high after a run that the percentage reaches with a chance below
10\ :sup:`-12` (⌈-27.7 / ln p⌉ cycles for a chance p of low). In practice
the cap changes no test, but it bounds every run. A is the longest such run
of ARREADY, AWREADY and WREADY, and U that of RREADY and BREADY.
L\ :sub:`R` is the read latency and jitter, or the latest due time of a
fetch in flight, plus NUM_MSHRS (2 (g + 1) + beat gap) for the fetches ahead
of it on R, with g the cap on a run of R gaps. L\ :sub:`B` is the write
latency and jitter, or the latest due time of a B in flight (a deliberately
slow write included), plus NUM_OWT (g + 1) for the B responses ahead of it,
with g the cap on a run of B gaps. A memory that reorders adds 16 NUM_MSHRS
cycles to both, after which it sends an overdue beat or B ahead of its
random choice.

The testbench evaluates the bound every cycle, and a request keeps the
largest value it has seen while outstanding, so a test that raises a latency
raises the bound of the requests that can wait for it. Since T\ :sub:`O`
counts from the later of the response's readiness and the pick of the
previous response of its ID, a response may also take T\ :sub:`O` after that
previous response has left. With the testbench's default models (20-cycle
reads, 10-cycle writes, every ready high) a read's bound in the full build
is 23,284,861 cycles, as the ``smoke`` test of ``make test`` prints it.

A request is not checked when it is outstanding during, or accepted in, a
configuration drain, a re-seed or a maintenance operation, which this
section excludes, or while a model holds a ready low, or R or B back, for
good, which leaves no environment bound. The testbench sees a drain from the
write of a shadowed register until ``STATUS`` reads it done, and maintenance
from its ``START`` write until ``MAINT_STATUS`` reads it not busy. A request
whose R or B must wait for an unchecked one of its ID is not checked either,
and a reset drops every request. Each test reports how many responses it
checked and skipped and the longest latency against its bound.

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

These are targets. Measured results go in the README. The targets are for
the full build, with no two outstanding reads sharing an ID. The layout and
proof builds have none.
