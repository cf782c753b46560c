Halstead-LLC interface
======================

The slice has one clock, one reset and three interfaces: an AXI5 subordinate
port for requests from the home node, an AXI4 manager port to the memory
controller and an APB4 port for registers, plus one level interrupt. The
rules that decide hits, victims and predictions are in ``specification.rst``.
This document covers what is seen at the ports.

Ports
-----

.. list-table:: Clock, reset and interrupt
   :header-rows: 1
   :widths: 22 10 10 58

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - the only clock, 384 MHz
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low; release synchronously to ``clk_i``
   * - ``irq_o``
     - out
     - 1
     - level interrupt, high while an enabled ``IRQ_STATUS`` bit is set

.. list-table:: AXI5 subordinate (prefix ``s_``)
   :header-rows: 1
   :widths: 22 10 10 58

   * - Port
     - Dir
     - Width
     - Description
   * - ``awid``, ``arid``
     - in
     - 12
     - transaction ID
   * - ``awaddr``, ``araddr``
     - in
     - 48
     - byte address
   * - ``awlen``, ``arlen``
     - in
     - 8
     - beats minus one
   * - ``awsize``, ``arsize``
     - in
     - 3
     - bytes per beat, up to 32 (size 5)
   * - ``awburst``, ``arburst``
     - in
     - 2
     - FIXED, INCR or WRAP
   * - ``awlock``, ``arlock``
     - in
     - 1
     - exclusive access, answered as a normal access with OKAY
   * - ``awcache``, ``arcache``, ``awprot``, ``arprot``
     - in
     - 4, 3
     - ignored
   * - ``awatop``
     - in
     - 6
     - atomic opcode, see "Atomics" below; 0 for a plain write
   * - ``awuser``, ``aruser``
     - in
     - 20
     - [15:0] PC signature (or source ID), [19:16] partition
   * - ``awvalid``/``awready``, ``arvalid``/``arready``
     - in/out
     - 1
     - address handshakes
   * - ``wdata``, ``wstrb``, ``wlast``
     - in
     - 256, 32, 1
     - write data; AWLEN, not WLAST, ends the burst, and an assertion checks
       that WLAST agrees
   * - ``wvalid``/``wready``
     - in/out
     - 1
     - write data handshake
   * - ``bid``, ``bresp``
     - out
     - 12, 2
     - write response
   * - ``bvalid``/``bready``
     - out/in
     - 1
     - write response handshake
   * - ``rid``, ``rdata``, ``rresp``, ``rlast``
     - out
     - 12, 256, 2, 1
     - read data
   * - ``rvalid``/``rready``
     - out/in
     - 1
     - read data handshake

.. list-table:: AXI4 manager (prefix ``m_``)
   :header-rows: 1
   :widths: 22 10 10 58

   * - Port
     - Dir
     - Width
     - Description
   * - ``awid``, ``arid``
     - out
     - 6
     - AWID is an OWT index, ARID an MSHR index
   * - ``awaddr``, ``araddr``
     - out
     - 48
     - line address, bits 5:0 zero
   * - ``awlen``, ``arlen``
     - out
     - 8
     - always 1 (two beats)
   * - ``awsize``, ``arsize``
     - out
     - 3
     - always 5 (32 bytes)
   * - ``awburst``, ``arburst``
     - out
     - 2
     - always INCR
   * - ``awvalid``/``awready``, ``arvalid``/``arready``
     - out/in
     - 1
     - address handshakes
   * - ``wdata``, ``wstrb``, ``wlast``
     - out
     - 256, 32, 1
     - write data; strobes are low for bytes a write-around did not write
   * - ``wvalid``/``wready``
     - out/in
     - 1
     - write data handshake
   * - ``bid``, ``bresp``, ``bvalid``/``bready``
     - in, in, in/out
     - 6, 2, 1
     - write response
   * - ``rid``, ``rdata``, ``rresp``, ``rlast``, ``rvalid``/``rready``
     - in, in, in, in, in/out
     - 6, 256, 2, 1, 1
     - read data

.. list-table:: APB4
   :header-rows: 1
   :widths: 22 10 10 58

   * - Port
     - Dir
     - Width
     - Description
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1
     - transfer control
   * - ``paddr_i``
     - in
     - 12
     - byte offset into the register window
   * - ``pwdata_i``, ``pstrb_i``
     - in
     - 32, 4
     - write data and byte strobes
   * - ``pprot_i``
     - in
     - 3
     - ignored
   * - ``pready_o``
     - out
     - 1
     - high from the first cycle after reset, low in reset
   * - ``prdata_o``
     - out
     - 32
     - read data, selected from registers in the access phase of a mapped
       read; zero otherwise
   * - ``pslverr_o``
     - out
     - 1
     - error, registered in the setup phase; zero outside an access phase

Port timing
-----------

Every port but ``clk_i`` is timed against ``clk_i`` with the budgets below,
and ``rst_ni`` takes the input budgets for its release. An input must not
change before its minimum delay and must be stable by its maximum. On an
output, the neighbour may need up to the maximum delay before its clock
edge, and its path from the port, less its register's hold time, must be at
least the minimum.

.. list-table:: Port budgets
   :header-rows: 1
   :widths: 30 35 35

   * - Budget
     - Inputs
     - Outputs
   * - Maximum delay
     - 1,041.6 ps (40% of the 2,604 ps period)
     - 1,041.6 ps (40% of the 2,604 ps period)
   * - Minimum delay
     - 50 ps
     - 50 ps
   * - Counted from
     - the clock at the register that the input feeds
     - the clock at the register that drives the output

From clock tree synthesis on, the delays of a port count from the clock at
the slice's register beside it, not from ``clk_i``, so the sign-off assumes
that the neighbour's register is clocked at the same instant. A neighbour
whose register is clocked earlier than the register beside an input, or
later than the one beside an output, takes that skew from the port's hold
slack. The sign-off covers a skew up to the worst hold slack of the port
paths at the fast corner, which is what is left after the clock's 50 ps of
uncertainty. A port with no register beside it stays timed from the ideal
clock edge, and ``make pnr`` reports how many there are.

.. list-table:: Port timing in the last layout
   :header-rows: 1
   :widths: 45 35 20

   * - Figure
     - Value
     - Source
   * - Largest skew between a neighbour's register and the slice's register
       beside the port
     - 9.1 ps, the worst hold slack of the port paths at BC (an input's)
     - ``make pnr``, the layout whose release checks the README gives
   * - Ports timed from the ideal clock edge
     - 60, each an input that the slice ignores or an output tied to a
       constant, so none has a timed path
     - ``make pnr``, the layout before that one, whose RTL differs at most
       in the prediction slot's turn, the read data buffer's depth and the
       leader count clamp, none on a port's path; the count of the layout
       above was not kept

Subordinate port
----------------

Reads
~~~~~

A read burst is accepted when every byte it names lies in one 64-byte line:
INCR of any length and size up to 32 bytes, WRAP of 2, 4, 8 or 16 beats with
an aligned address and a wrap container of at most 64 bytes, and FIXED of one
beat. Unaligned INCR start addresses are allowed. Every other burst is refused:
one that crosses a line, FIXED with more than one beat, WRAP with another
length, an unaligned start or a container larger than 64 bytes, a size above
32 bytes, and burst type 3. A refused read touches nothing and returns all
of its beats with RRESP SLVERR and zero data.

R beats follow AXI's beat order for the burst. Every beat carries the whole
32-byte half of the line that it comes from, so for a narrow burst the byte
lanes outside the beat hold the other bytes of that half rather than zero.
RRESP is per beat:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Case
     - RRESP
   * - hit or fill with good data, or a corrected single-bit error
     - OKAY
   * - refused burst
     - SLVERR on every beat
   * - double-bit data error in the half that the beat comes from
     - SLVERR on that beat
   * - fill beat answered SLVERR or DECERR by memory
     - SLVERR on the beats that come from that fill beat or a later one;
       beats from an earlier fill beat keep OKAY
   * - uncorrectable tag in the set and no hit in another way
     - SLVERR on every beat, zero data
   * - forward from a WBB entry whose victim readout met a double-bit error
     - SLVERR on every beat
   * - R beat of an atomic that took effect
     - OKAY
   * - R beat of a refused atomic
     - SLVERR, zero data
   * - R beat of an atomic answered SLVERR (see the BRESP table)
     - SLVERR

Exclusive reads and writes are normal accesses answered OKAY, which tells the
requester that the exclusive access failed.

Writes
~~~~~~

Write bursts follow the same acceptance rules as reads. A refused write takes
its W beats, touches nothing and gets BRESP SLVERR. A write whose strobes are
all low is answered OKAY by the ingress and never reaches the cache.

Atomics
~~~~~~~

An atomic (AWATOP nonzero) is a single-beat write burst whose operand is
combined with memory in the slice. ``specification.rst`` gives the AWATOP
decode, the accepted sizes, alignments and bursts, the functions and the
placement of compare and swap values. In short, AWLEN is 0, AtomicStore,
AtomicLoad and AtomicSwap carry 1 to 8 bytes (AWSIZE 0 to 3) aligned to their
size with INCR, and AtomicCompare carries 2 to 32 bytes (AWSIZE 1 to 5)
aligned to half that size, INCR when aligned to the whole size and WRAP
otherwise, with the compare value on the lanes of AWADDR. The operand is
taken from its byte lanes and WSTRB is ignored.

AtomicStore is answered on B only. AtomicLoad, AtomicSwap and AtomicCompare
get exactly one R beat with RID = AWID and RLAST set, and a B. The R beat
carries the 32-byte half of the line that holds the atomic as it was before
the atomic, so the original value is on the byte lanes of AWADDR (n bytes,
where n is the value size, half the outbound size for AtomicCompare). A
refused atomic (any other form, or a reserved AWATOP encoding, AWATOP[5:4] = 3
with AWATOP[3:0] other than 0 and 1) takes its W beats, touches nothing and
gets BRESP SLVERR. A refused AtomicLoad, AtomicSwap or AtomicCompare also gets
its R beat with RRESP SLVERR and zero data, and a reserved encoding gets no R
beat.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Case
     - BRESP
   * - write committed into the array or into a write-around WBB entry
     - OKAY
   * - atomic committed into the array or into a write-around WBB entry
     - OKAY
   * - refused burst or atomic
     - SLVERR
   * - atomic hit (or replay after its fill) whose row has a double-bit error
       in any of its four words
     - SLVERR (nothing written)
   * - allocating atomic miss whose fill fails on either beat
     - SLVERR (no effect)
   * - atomic without allocation whose fill fails on the beat of its half or
       on an earlier beat
     - SLVERR (its write to memory has no strobes)
   * - a line half written with some but not all of its strobes set, whose
       row has a double-bit error in any of its four words
     - SLVERR (that half is not written)
   * - partial write miss whose fill is answered SLVERR or DECERR
     - SLVERR
   * - uncorrectable tag in the set and no hit in another way, write or
       atomic
     - SLVERR

A write's B is sent once its data is in the array or in the WBB, or once its
failure is known. The B of a write-around does not wait for memory's B, and a
later error from memory on that writeback is logged but cannot be reported on
the write's B. The same holds for an atomic, whose RRESP always equals its
BRESP.

Order
~~~~~

Responses are in order per ID on R and per ID on B, and in any order across
IDs. An atomic's B takes its place in the B order of its ID when its AW is
taken, like any write. Its R beat (RID = AWID) is an R burst of its own and
is never interleaved with another burst. Reads, writes and atomics are
ordered only through the rules below.

AXI5 requires the ID of an atomic to be unique among the outstanding
transactions, and the slice does not check it. When a manager breaks the
rule, the B order still follows AW order, but the order of the atomic's R
beat against the R bursts of reads with the same ID that are outstanding at
the same time is free. Every response is still correct and complete.

AxUSER
~~~~~~

AxUSER[15:0] is the PC signature that feeds the predictor. Requesters without
a PC, such as DMA engines, send their source ID there. AxUSER[19:16] selects
one of the 16 partition way masks. A hit may be in any way, and an all-zero
mask makes every miss of its partition uncached (reads are fetched without
allocation, writes are written around).

Manager port
------------

Every read is one line, ARLEN = 1 and ARSIZE = 5 with INCR and ARID equal to
the index of the MSHR that fetches it, so at most one read per ARID is
outstanding. An MSHR that re-arms sends its next AR, with the same ARID, only
after the last beat of its previous fill. Every write is one line with
AWLEN = 1, AWSIZE = 5 and INCR, and AWID is the index of its OWT entry. A
dirty victim, and the writeback of a clean or a clean and invalidate, is
written with all strobes set, except that the eight strobes of each 64-bit
word whose readout met a double-bit error are low, so memory keeps its older
copy of that word and takes the rest of the line (``specification.rst``,
"Damaged words"). A write-around is written with the strobes of the original
write.

The memory may reorder responses across IDs and return R beats of different
IDs interleaved. The slice takes RRESP per beat and BRESP per write.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Response from memory
     - Effect
   * - RRESP SLVERR or DECERR on either beat of a fetch
     - ``FILL`` error logged; the requester sees SLVERR (never DECERR) as
       listed above; an allocated way is invalidated by an ``OP_FILL_INVAL``
       commit
   * - RRESP or BRESP EXOKAY
     - taken as OKAY
   * - BRESP SLVERR or DECERR
     - ``WRITEBACK`` error logged; the OWT entry retires; the data is lost

Two writes of one line are never outstanding together, so their order in
memory is their commit order. A read of a line is never issued while a write
of that line is outstanding.

Commit record
-------------

The testbench monitor binds to two internal signals of ``hs_llc``:
``commit_valid`` [2] and ``commit_rec`` [2] of type ``hs_commit_t``. Entry b
belongs to tag bank b. In a cycle where both are valid, bank 0 comes first in
commit order. Every operation that issues commits exactly once, replays and
``OP_FILL_INVAL`` included. A request appended to an MSHR issues later from
that MSHR, so every accepted request has exactly one commit with ``replay``
clear or ``merged`` set, in arrival order among the requests to its line. A
partial write that allocated, as a primary or as a re-arm, commits once more
when it replays after its fill, with ``replay`` set and ``merged`` clear.

.. list-table::
   :header-rows: 1
   :widths: 22 12 12 54

   * - Commit
     - ``replay``
     - ``merged``
     - Fields
   * - New request
     - 0
     - 0
     - as computed by the pipeline
   * - Replay of a partial write after its own fill
     - 1
     - 0
     - ``OUT_HIT`` (``OUT_NOALLOC`` after a tag error)
   * - Merged target replayed into its filled way
     - 1
     - 1
     - ``OUT_HIT``, predicted if a read or atomic
   * - Re-arm
     - 1
     - 1
     - ``OUT_MISS``, ``OUT_BYPASS`` or ``OUT_NOALLOC``, computed as for a new
       request; ``mshr`` is the MSHR it re-arms
   * - Served read (``from_fill`` set)
     - 1
     - 1
     - ``OUT_BYPASS`` whatever its y\ :sub:`out`, predicted, ``resp`` OKAY,
       nothing allocated
   * - Error completion (``from_fill`` set)
     - 1
     - 1
     - ``OUT_NOALLOC``, not predicted, ``resp`` SLVERR, nothing allocated

A served read's R beats can leave before its commit record, because its RDB
rows are written from the fill. Its data is the line as of its commit all
the same, since every access to the line in between is a target of the same
MSHR and commits after it.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Meaning
   * - ``op``
     - ``OP_READ``, ``OP_WRITE``, ``OP_ATOMIC``, ``OP_FILL_INVAL`` or
       ``OP_MAINT``
   * - ``replay``
     - issued by an MSHR
   * - ``line``, ``set``
     - the operation's line and set
   * - ``pc``, ``part``
     - AxUSER[15:0] and AxUSER[19:16]
   * - ``outcome``
     - ``OUT_HIT``, ``OUT_MISS`` (allocates), ``OUT_BYPASS`` or
       ``OUT_NOALLOC``
   * - ``way``
     - hit way, or victim way of a ``MISS``
   * - ``victim_valid``, ``victim_dirty``, ``victim_line``
     - the victim's state before the commit
   * - ``pending``
     - ways held by an MSHR, as used at decide
   * - ``policy``
     - the set's policy
   * - ``predicted``
     - a read or atomic, whose ``yout`` fields are valid
   * - ``yout``
     - y\ :sub:`out` of every built policy
   * - ``new_pos``
     - the line's position after the commit (for a write hit, its present
       position)
   * - ``mshr``
     - MSHR allocated, or the MSHR of a replay, a re-arm, a served read, an
       error completion or ``OP_FILL_INVAL``
   * - ``wbb``
     - WBB entry allocated for a dirty victim or a write-around
   * - ``resp``
     - SLVERR when the operation is answered with an error at commit (an
       uncorrectable tag), otherwise OKAY
   * - ``epoch``
     - configuration epoch the operation ran under
   * - ``merged``
     - the first commit of a request that was appended to an MSHR: a replay
       into the filled way, a re-arm, a served read or an error completion
   * - ``from_fill``
     - a merged request completed from its MSHR's fill without a lookup: a
       served read (``resp`` OKAY) or an error completion (``resp``
       SLVERR)

A maintenance commit (op ``OP_MAINT``) describes the line that it acted on in
the victim fields, so that the model can follow it without a tag lookup of
its own:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Field
     - ``OP_MAINT``
   * - ``maint``
     - ``{kind, by_way, way}``: the kind (``MAINT_CLEAN``, ``MAINT_INVAL``,
       ``MAINT_CINV``), 1 for an operation by set and way, and the named way
       (0 by address). A flush commits one entry per set and way with
       ``MAINT_CINV`` and ``by_way`` = 1.
   * - ``line``, ``set``
     - by address, the requested line and its set; by set and way, the named
       set in the set bits of ``line`` with the tag bits zero
   * - ``outcome``
     - ``OUT_HIT`` when there was a line to act on (by address, a tag match
       in a way without an uncorrectable tag; by set and way, the way valid
       with a correctable tag), otherwise ``OUT_NOALLOC``
   * - ``way``
     - by set and way, the named way; by address, the matching way on
       ``OUT_HIT`` and 0 otherwise
   * - ``victim_valid``
     - 1 exactly when ``outcome`` is ``OUT_HIT``
   * - ``victim_dirty``
     - the line acted on was dirty before the commit; with a clean or a
       clean and invalidate this is exactly when a writeback is allocated
   * - ``victim_line``
     - the line acted on, valid when ``victim_valid`` is set (by address it
       equals ``line``)
   * - ``wbb``
     - the WBB entry of the writeback when ``victim_dirty`` is set and the
       kind is not ``MAINT_INVAL``; otherwise no meaning
   * - ``new_pos``
     - the recency position of the way in ``way``, which maintenance never
       changes
   * - ``pending``, ``policy``, ``epoch``
     - as for every operation
   * - ``predicted``, ``yout``, ``replay``, ``mshr``
     - 0
   * - ``resp``
     - always OKAY
   * - ``pc``, ``part``, ``offset``
     - 0

An ``OP_MAINT`` by set and way whose way holds an uncorrectable tag has
``outcome`` ``OUT_NOALLOC`` and ``victim_valid`` 0. With kind ``MAINT_INVAL``
or ``MAINT_CINV`` it clears that way (``specification.rst``, "Maintenance").

Reset
-----

``rst_ni`` resets the whole slice, because it has one clock and one reset.
Every transfer in flight is abandoned, so the requester, the memory model and
the APB driver must be reset with it. No port accepts a transfer while the
slice is in reset.

After reset AWREADY, WREADY and ARREADY stay low until the initialisation
walk has cleared the tags, replacement state, predictor tables and samplers
and has placed the leader sets (``STATUS.INIT_DONE`` rises then). They can
rise from the cycle after the walk ends, because the ingress registers the
end of the walk before its skid buffers use it. APB transfers are accepted
from the first cycle after reset.

Requests that meet
------------------

Accesses from any IDs take effect in commit order, and the cases below state
the outcome wherever requests meet on one resource.

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Case
     - Outcome
   * - Two accesses to one line, any IDs
     - They issue in arrival order at the tag bank and take effect in commit
       order. Which of a read AR and a write AW that arrive together reaches
       the queue first is free.
   * - Access to a line with an MSHR
     - Appended to the MSHR's targets at issue, in arrival order, while it
       holds fewer than 8. With 8 it waits at issue, and requests to other
       lines pass it. It takes effect at its own commit, in arrival order
       with every other access to the line.
   * - Access held at issue by its set, a reservation or a credit while
       younger accesses of its bank to other lines arrive
     - Younger accesses may issue first, but at most 4 of them while it is
       held this way. After that no younger access of the bank issues as a
       lookup until it has issued.
   * - Access appended in the cycle its MSHR would free
     - The MSHR stays live, and the access is handled as one that arrived
       after the fill.
   * - Accesses merged onto a fill that allocated a way
     - Replayed in arrival order after the fill, and each hits the filled
       line with every earlier merged write applied.
   * - Reads merged onto a fill that allocated nothing (bypass or no
       candidate way)
     - The reads held at the fill's first beat, up to the first merged write
       or atomic, get that fill's data and commit in order as served reads.
       The line is fetched once for all of them.
   * - Write or atomic merged onto a fill that allocated nothing, and every
       access behind it
     - The first of them re-arms the MSHR with a fresh decision (allocation,
       bypass or no candidate way), and the line is fetched again if it is
       needed.
   * - Accesses merged onto a fill that fails
     - Those held at the fill's first beat get SLVERR (every R beat and B)
       and change nothing. Those appended later re-arm the MSHR after its
       ``OP_FILL_INVAL`` commits, or after the last SLVERR completion when
       no way was allocated.
   * - Access to a line with a write-around WBB entry or an OWT entry
     - Waits at issue until the write has its B from memory.
   * - Read miss to a line with a full WBB entry
     - Fill is forwarded from the newest such entry, not memory.
   * - Two accesses to one set in one bank
     - The second issues after the first has committed.
   * - Both banks commit in one cycle
     - Bank 0 first, for counters, scores, training and the model.
   * - A commit that executes a steal and also scores
     - The steal executes first, and the score uses the counts after it.
   * - Re-seed or ``LEADERS_MIN`` write with a steal pending
     - The steal is dropped and every score is cleared.
   * - Partial writes, atomics and scrubs of one row
     - Each read-modify-write completes before the next access to the row.
   * - Atomic and any access to the same line, any IDs
     - Commit order. An access that commits after the atomic sees its
       result, and one that commits before it does not.
   * - Two atomics without allocation to one line, any IDs
     - The second is appended to the first one's MSHR. It re-arms the MSHR
       once memory has answered the first one's write-around, and then
       fetches the first one's result.
   * - Atomic miss and its replay
     - Accesses to the line wait on the MSHR until the replay has issued,
       so the replay is the next commit to the line after the fill.
   * - Victim readout, fill and later reads of one way
     - In that order, through the data bank's in-order queue.
   * - Forward and the WBB entry's writeback completing
     - The pinned entry is kept until the forward has read both beats.
   * - Training write and prediction read of one counter in one cycle
     - The prediction sees the update only if it is from a commit at least
       K = 16 predicted commits earlier.
   * - Two updates of one saturated counter
     - Both apply, each saturating.
   * - APB write and drain copy in one cycle
     - The write goes to the next epoch.
   * - Error event and W1C of its status bit in one cycle
     - The bit stays set.
   * - Commit and counter clear
     - A commit in the clearing write's access phase or later is counted.
   * - Several error sources in one cycle
     - The log keeps the highest source number, the count grows by all.
   * - Maintenance by address and an access to the same line
     - Their order is free. Each takes effect in commit order, as the commit
       record shows.
   * - Maintenance by address on a line with an MSHR (a fill in flight)
     - Waits at issue until the MSHR frees, then acts on the filled line.
   * - Maintenance by address on a line with a write-around WBB entry or an
       OWT entry
     - Waits at issue until that write has its B from memory.
   * - Maintenance by set and way on a way with a fill pending
     - Waits at issue until the MSHR holding the way frees.
   * - Clean of a line, then an access to it
     - The access waits at issue while the clean's writeback is in the OWT
       (as for any writeback of the line), then hits the clean line.
   * - Clean of a dirty line, then a write to it
     - The writeback carries the data as of the clean's commit. The write
       makes the line dirty again and reaches memory only by a later
       writeback.
   * - Invalidate of a dirty line, then a read of it
     - The dirty data is discarded. The read misses and is filled from the
       newest full WBB entry of the line if one exists, else from memory.
   * - Clean and invalidate of a dirty line, then a read of it
     - The read misses and is forwarded from the writeback's WBB entry while
       it is there, or waits for its B while it is in the OWT and then
       fetches from memory.
   * - A clean and an earlier eviction of the same line in the WBB or OWT
     - The writebacks reach memory in commit order, and the clean completes
       only when both have their B.
   * - A writeback covered by a clean or flush answered SLVERR or DECERR
     - Logged as ``WRITEBACK``. The operation completes, with ``ERROR`` set,
       once all its covered writebacks have their B.
   * - A writeback covered by a clean or flush whose readout met a double-bit
       error
     - Sent with every strobe low and logged as ``DATA_UE``. The operation
       completes with ``ERROR`` set.
   * - Maintenance operation and a queued request eligible in one bank
     - The bank alternates between them. Replays go ahead of both. Between
       two lookups of the queue, at most 8 maintenance operations issue
       while the queue has an eligible lookup, so a read beside a flush walk
       is not kept waiting until the walk ends.
   * - Maintenance operation by address waiting for the MSHR of its line
       while accesses to that line keep arriving
     - The MSHR takes no further appends. The accesses wait in the bank
       queue and issue after the MSHR frees, and the operation completes.
   * - Maintenance operation by set and way waiting for the MSHR that holds
       its way while accesses to that MSHR's line keep arriving
     - The MSHR takes at most 8 appends during the wait and then none until
       the operation has issued. Later accesses wait in the bank queue and
       issue after the MSHR frees, and their order with the operation is
       free. An access that follows an invalidate misses and fetches again.
   * - ``START`` while ``BUSY``
     - PSLVERR; the write is ignored and the running operation goes on.
   * - Maintenance and a configuration drain or re-seed walk
     - No maintenance operation issues until the drain or walk is over.
   * - Maintenance commit in a leader set of a pending steal's loser
     - The steal executes at that commit, as for a write. Maintenance never
       changes a score.
   * - Full flush and traffic
     - Both go on. The flush guarantees what the specification lists under
       "Full flush".

Registers
---------

Software reaches the slice through a 4 KB APB4 window with 32-bit registers at
word-aligned byte offsets. ``sw/hs_llc_regs.h`` holds the same offsets, field
positions and reset values for C code. Every access completes in one access
phase (PREADY is high from the first cycle after reset and low while the
slice is in reset). PPROT is ignored. PSTRB is honoured on writes,
so a byte lane whose strobe is low keeps its old value. This also holds for
the write-one-to-clear registers and for ``CNT_CLEAR``.

The slice registers PADDR, PWRITE, PWDATA and PSTRB in the setup phase,
together with the address decode, and the access phase works from those
copies. The requester must therefore hold them until the end of the access
phase, as the APB protocol requires. PSLVERR is decided in the setup phase.
A read of a ``CNT_LO`` register returns the counter as it stood in the setup
phase, and a read of any other register returns its value in the access
phase. A write takes effect at the end of its access phase.

An access to an offset that is not in the table below, or whose two low
address bits are not zero, gets PSLVERR. Its write is ignored and its read
data is zero. Writes to read-only registers and to read-only fields are
ignored and answered with OKAY. Reserved bits read as zero.

.. list-table:: Register map
   :header-rows: 1
   :widths: 10 18 10 62

   * - Offset
     - Name
     - Access
     - Contents
   * - 0x000
     - ``ID``
     - RO
     - 0x48534C43 (ASCII "HSLC")
   * - 0x004
     - ``VERSION``
     - RO
     - [31:16] major = 1, [15:0] minor = 0
   * - 0x008
     - ``BUILD``
     - RO
     - [3:0] built policies, [11:8] log2 of the number of sets, [20:16] ways,
       [30:24] MSHRs
   * - 0x010
     - ``CTRL``
     - RW
     - [0] ``FORCE_LRU`` (shadowed), [1] ``RESEED`` (write 1 to repeat the
       leader walk at the next drain, reads 0)
   * - 0x014
     - ``STATUS``
     - RO
     - [0] ``INIT_DONE`` (low during the initialisation walk and a re-seed
       walk), [1] ``DRAIN`` (a configuration drain is pending)
   * - 0x018
     - ``EPOCH``
     - RO
     - configuration epoch, 32 bits
   * - 0x01C
     - ``LEADERS_MIN``
     - RW
     - [11:0] minimum leader sets per policy (shadowed); a value above the
       number of sets is stored as the number of sets
   * - 0x020 + 4p
     - ``LEADERS[p]``
     - RW
     - [11:0] leader sets of policy p for the next walk, p = 0 to 3
       (shadowed), clamped like ``LEADERS_MIN``
   * - 0x030
     - ``IRQ_STATUS``
     - W1C
     - one bit per error kind and [8] ``MAINT_DONE``, see below
   * - 0x034
     - ``IRQ_ENABLE``
     - RW
     - same bits as ``IRQ_STATUS``
   * - 0x038
     - ``STEAL_THRESHOLD``
     - RW
     - steal threshold T, unsigned 32 bits (shadowed); 0 turns stealing off
   * - 0x03C
     - ``CNT_CLEAR``
     - WO
     - [0] write 1 to clear every event counter, ``ERR_COUNT`` and every
       ``ERR_KIND_COUNT[k]``, reads 0
   * - 0x040
     - ``ERR_COUNT``
     - RO
     - number of error events of every kind, saturating at 0xFFFFFFFF
   * - 0x044
     - ``ERR_STATUS``
     - W1C
     - [0] ``VALID`` (the log holds an event), [1] ``OVERFLOW`` (an event
       arrived that the log did not keep)
   * - 0x048
     - ``ERR_INFO``
     - RO
     - [2:0] kind, [5:4] source, [8] beat, [15:12] way, [26:16] set,
       [31:28] ``WORDS`` (data events: the words of the beat with that
       kind's error, bit i for word i)
   * - 0x04C
     - ``ERR_ADDR_LO``
     - RO
     - byte address of the line, bits 31:0 (bits 5:0 read 0)
   * - 0x050
     - ``ERR_ADDR_HI``
     - RO
     - [15:0] byte address of the line, bits 47:32
   * - 0x058
     - ``MAINT_CTRL``
     - RW
     - [1:0] ``KIND`` (1 clean, 2 invalidate, 3 clean and invalidate, 0
       none), [3:2] ``MODE`` (0 by address, 1 by set and way, 2 full flush, 3
       reserved), [31] ``START`` (write 1 to start the operation, reads 0)
   * - 0x05C
     - ``MAINT_ADDR_LO``
     - RW
     - byte address bits 31:0 of a maintenance operation by address (bits
       5:0 are stored but ignored)
   * - 0x060
     - ``MAINT_ADDR_HI``
     - RW
     - [15:0] byte address bits 47:32
   * - 0x064
     - ``MAINT_SETWAY``
     - RW
     - [10:0] set, [19:16] way of a maintenance operation by set and way
   * - 0x068
     - ``MAINT_STATUS``
     - RO, W1C
     - [0] ``BUSY`` (RO), [1] ``DONE`` (W1C), [2] ``ERROR`` (W1C)
   * - 0x080 + 4n
     - ``PART_MASK[n]``
     - RW
     - [NUM_WAYS-1:0] way mask of partition n, n = 0 to 15 (shadowed); bits
       of ways that the build lacks read 0
   * - 0x0BC + 4k
     - ``ERR_KIND_COUNT[k]``
     - RO
     - number of error events of kind k, k = 1 to 7, saturating at
       0xFFFFFFFF
   * - 0x100 + 8n
     - ``CNT_LO[n]``
     - RO
     - event counter n, bits 31:0, n = 0 to 11
   * - 0x104 + 8n
     - ``CNT_HI[n]``
     - RO
     - event counter n, bits 63:32
   * - 0x400 + 0x100p
     - policy block p
     - RW
     - configuration of policy p, p = 0 to 3 (shadowed)

Reset values
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - Register
     - Reset value
     - Note
   * - ``ID``
     - 0x48534C43
     -
   * - ``VERSION``
     - 0x00010000
     -
   * - ``BUILD``
     - 0x40100B04
     - full build (4 policies, 2048 sets, 16 ways, 64 MSHRs); the 256-set
       build reads 0x40100804
   * - ``CTRL``
     - 0
     -
   * - ``STATUS``
     - 0
     - ``INIT_DONE`` rises when the initialisation walk ends
   * - ``EPOCH``
     - 0
     -
   * - ``LEADERS_MIN``
     - 8 (1 in the proof build)
     -
   * - ``LEADERS[p]``
     - 32 for a built policy (2 in the proof build), 0 otherwise
     -
   * - ``STEAL_THRESHOLD``
     - 0
     - stealing is off until software sets a threshold
   * - ``IRQ_STATUS``, ``IRQ_ENABLE``
     - 0
     -
   * - ``ERR_*``, ``ERR_KIND_COUNT[k]``
     - 0
     -
   * - ``MAINT_CTRL``, ``MAINT_ADDR_LO``, ``MAINT_ADDR_HI``,
       ``MAINT_SETWAY``, ``MAINT_STATUS``
     - 0
     -
   * - ``PART_MASK[n]``
     - all ways set (0xFFFF, 0xF in the proof build)
     -
   * - counters
     - 0
     -

Shadowed registers and the configuration epoch
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``CTRL.FORCE_LRU``, the partition masks, ``LEADERS_MIN``, ``LEADERS[p]`` of a
built policy, ``STEAL_THRESHOLD`` and every register of a built policy block
are shadowed. A write changes the shadow copy, and a read returns the
shadow copy, so software reads back what it wrote at once. The units keep
working with the live copy until a configuration drain copies the shadow
copies into the live ones. Any write to a shadowed register starts a drain,
even one that leaves the value unchanged, and ``STATUS.DRAIN`` stays set
until the copy.

During a drain the tag pipeline issues nothing new, the training updates
still pending are applied, and when the pipeline is empty and the prediction
engine is idle the live copies are loaded from the shadow copies and
``EPOCH`` increments, both in the same cycle. Operations that commit after
that cycle carry the new epoch in the commit record and use the new values.
Several writes before the copy are applied together in one epoch. A write
that lands in the same cycle as the copy is not part of it, and it starts the
next drain at once.

A write of 1 to ``CTRL.RESEED`` starts a drain like any ``CTRL`` write. In
the cycle after its copy the leader walk runs again with the live counts,
clears the pending steal and the scores, and holds AWREADY, ARREADY and
issue low for its length (about half the number of sets in cycles). The
readies follow the walk one cycle late, so in its first cycle AR, AW and W
can each still take one transfer, which waits in the ingress until the walk
ends.
``STATUS`` reads ``INIT_DONE`` = 1 and ``DRAIN`` = 0 once the re-seed is
complete. A ``LEADERS_MIN`` write clears the pending steal and the scores at
its copy. ``LEADERS[p]`` writes take effect only at the next re-seed.

Policy blocks
~~~~~~~~~~~~~

Policy p has its block at 0x400 + 0x100p. The layout is the same for all four
blocks. The full and layout builds have all four policies. In the proof build
only policies 0 and 1 exist: the blocks of policies 2 and 3, and their
``LEADERS[p]``, read as zero, ignore writes, answer OKAY and start no drain.
Offsets in the table are from the start of the block. The fields follow the
predictor rules in the specification.

.. list-table:: Policy block
   :header-rows: 1
   :widths: 12 16 40 32

   * - Offset
     - Name
     - Fields
     - Out-of-range values
   * - 0x00 + 4f
     - ``FEAT[f]``
     - descriptor of feature f = 0 to 9: [2:0] ``KIND``, [13:8] ``ASSOC``
       (A), [19:16] ``SHIFT`` (S), [27:24] ``HIST`` (W), [31] ``XOR`` (X)
     - ``KIND`` 7 is stored as 5 (bias). ``ASSOC`` above the sampler's ways
       acts as the number of ways.
   * - 0x28
     - ``PC_TABLES``
     - [0] ``EN``, add the seven per-PC terms
     -
   * - 0x2C
     - ``T_BYPASS``
     - [12:0] signed
     - bits 31:13 of a write are ignored
   * - 0x30
     - ``T_REVIVE``
     - [12:0] signed
     - as ``T_BYPASS``
   * - 0x34
     - ``THETA``
     - [12:0] signed
     - as ``T_BYPASS``; a negative value turns off the θ clause
   * - 0x38
     - ``F_INSERT``
     - [12:0] signed, the sampler's insertion threshold F
     - as ``T_BYPASS``
   * - 0x3C + 4i
     - ``PI_HIT[i]``
     - [12:0] signed, π\ :sub:`i` for i = 0 to 3
     - as ``T_BYPASS``
   * - 0x4C
     - ``TAU_HIT``
     - [4:0] τ\ :sub:`1`, [12:8] τ\ :sub:`2`, [20:16] τ\ :sub:`3`
     - values above the highest position (15, or 3 in the proof build) act
       as the highest position
   * - 0x50 + 4i
     - ``PI_INS[i]``
     - [12:0] signed, π\ :sup:`i`\ :sub:`i` for i = 0 to 2
     - as ``T_BYPASS``
   * - 0x5C
     - ``TAU_INS``
     - [4:0] τ\ :sup:`i`\ :sub:`1`, [12:8] τ\ :sup:`i`\ :sub:`2`, [20:16]
       τ\ :sup:`i`\ :sub:`3`
     - values above the highest position (15, or 3 in the proof build) act
       as the highest position
   * - 0x60
     - ``SAMPLE_OFFSET``
     - [10:0] set offset of the policy's sampled sets
     - bits above the set index width are not stored and read as zero; the
       value is used modulo the sampler stride

The signed fields read back sign-extended to 32 bits, so C code can write and
read them as ``int32_t``. ``SHIFT`` and ``HIST`` are valid over their whole
range (0 to 15), as are ``ASSOC`` from 0 to the sampler's ways, every
threshold from -4096 to 4095 and every position from 0 to 15.

The reset values give a working predictor from the first access. The features
are the current PC, three older PCs with different shifts and reaches, the
current and previous tag, the block offset, insert, a per-PC bias and
lastmiss. With all counters at zero every y\ :sub:`out` is 0, which inserts
and promotes to position 0, sets every reuse bit and bypasses nothing, so a
cold cache behaves as LRU until training moves the sums. ``F_INSERT`` is the
lowest value, so every sampler miss inserts.

.. list-table:: Policy reset values
   :header-rows: 1
   :widths: 20 20 60

   * - Register
     - Reset
     - Meaning
   * - ``FEAT[0]``
     - 0x00001000
     - pc(A=16, S=0, W=0, X=0)
   * - ``FEAT[1]``
     - 0x81020800
     - pc(A=8, S=2, W=1, X=1)
   * - ``FEAT[2]``
     - 0x82000C00
     - pc(A=12, S=0, W=2, X=1)
   * - ``FEAT[3]``
     - 0x84011400
     - pc(A=20, S=1, W=4, X=1)
   * - ``FEAT[4]``
     - 0x80041001
     - tag(A=16, S=4, W=0, X=1)
   * - ``FEAT[5]``
     - 0x01000601
     - tag(A=6, S=0, W=1, X=0)
   * - ``FEAT[6]``
     - 0x80001006
     - offset(A=16, X=1)
   * - ``FEAT[7]``
     - 0x80001402
     - insert(A=20, X=1)
   * - ``FEAT[8]``
     - 0x80001405
     - bias(A=20, X=1)
   * - ``FEAT[9]``
     - 0x00001004
     - lastmiss(A=16, X=0)
   * - ``PC_TABLES``
     - 1
     -
   * - ``T_BYPASS``
     - 96
     -
   * - ``T_REVIVE``
     - 16
     -
   * - ``THETA``
     - 64
     -
   * - ``F_INSERT``
     - -4096 (0xFFFFF000)
     -
   * - ``PI_HIT[0..3]``
     - 96, 64, 32, 16
     -
   * - ``TAU_HIT``
     - 0x0004080C
     - τ\ :sub:`1` = 12, τ\ :sub:`2` = 8, τ\ :sub:`3` = 4
   * - ``PI_INS[0..2]``
     - 64, 32, 8
     -
   * - ``TAU_INS``
     - 0x00080C0F
     - τ\ :sup:`i`\ :sub:`1` = 15, τ\ :sup:`i`\ :sub:`2` = 12,
       τ\ :sup:`i`\ :sub:`3` = 8
   * - ``SAMPLE_OFFSET``
     - 2p + 1
     - odd offsets, which no leader set of the reset walk uses

Maintenance registers
~~~~~~~~~~~~~~~~~~~~~

The maintenance registers are not shadowed and act at once, without a
configuration drain. Software writes the address or the set and way first,
then writes ``MAINT_CTRL`` with ``KIND``, ``MODE`` and ``START`` = 1, and
waits for ``DONE`` (by polling ``MAINT_STATUS`` or through ``IRQ_STATUS``
bit 8). The operations are described in the specification under
"Maintenance".

* ``KIND``, ``MODE``, ``MAINT_ADDR_*`` and ``MAINT_SETWAY`` are sampled when
  the write that sets ``START`` is applied, after its own byte strobes. A
  later write of them changes only the next operation.
* By address, the line is bits 47:6 of ``{MAINT_ADDR_HI[15:0],
  MAINT_ADDR_LO}``. By set and way, set bits at or above the build's set
  width and way bits at or above its way width are ignored. Every field reads
  back as written.
* ``MODE`` = 2 is a full flush, a clean and invalidate of every line, whatever
  ``KIND`` holds.
* ``BUSY`` is high from the access phase of the ``START`` write until
  completion. At completion ``BUSY`` falls and ``DONE`` and
  ``IRQ_STATUS.MAINT_DONE`` are set in the same cycle, and ``ERROR`` with
  them when a writeback that the operation covers was answered SLVERR or
  DECERR or holds a word damaged by a double-bit error in its readout (sent
  with that word's strobes low).
* A ``START`` with ``KIND`` = 0 in mode 0 or 1, or with ``MODE`` = 3, does
  nothing and completes at once: ``DONE``, ``ERROR`` and ``MAINT_DONE`` are set
  from the cycle after the access phase, and ``BUSY`` never reads 1.
* A write of ``MAINT_CTRL`` with ``START`` = 1 while ``BUSY`` is set (as it
  stands in the transfer's setup phase) is ignored as a whole, including ``KIND`` and ``MODE``, and answered with
  PSLVERR. The running operation is not affected. A write with ``START`` =
  0 is applied normally, busy or not. A ``START`` bit whose byte strobe
  (PSTRB[3]) is low is not written.
* ``DONE`` and ``ERROR`` stay set until software clears them, also across
  later operations. A completion and a write-one-to-clear of the same bit in
  one cycle leave the bit set.
* Reset clears every maintenance register and abandons an operation in
  progress. Writebacks that it had already started are abandoned with the
  rest of the slice.

Interrupt and error log
~~~~~~~~~~~~~~~~~~~~~~~

Every error event sets its kind's bit in ``IRQ_STATUS``, adds one to
``ERR_COUNT`` and to its kind's ``ERR_KIND_COUNT[k]``, and the completion of
every maintenance operation sets bit 8 (``MAINT_DONE``). ``irq_o`` is high
while any bit is set in both ``IRQ_STATUS`` and ``IRQ_ENABLE``. No event is
dropped. In one cycle each tag bank can report up to three events, one for
each kind that its commit met, and the data array, the MSHR file and the
eviction unit one each, and every one of them counts.

.. list-table:: Error kinds
   :header-rows: 1
   :widths: 12 14 74

   * - Kind
     - ``IRQ`` bit
     - Event
   * - 1
     - 0
     - correctable data error (``DATA_CE``)
   * - 2
     - 1
     - uncorrectable data error (``DATA_UE``)
   * - 3
     - 2
     - correctable tag error (``TAG_CE``)
   * - 4
     - 3
     - uncorrectable tag error (``TAG_UE``)
   * - 5
     - 4
     - fill answered SLVERR or DECERR by memory (``FILL``)
   * - 6
     - 5
     - writeback answered SLVERR or DECERR by memory (``WRITEBACK``)
   * - 7
     - 6
     - replacement state row repaired after a parity or permutation error
       (``STATE``)

The error log keeps the first event that arrives while ``VALID`` is clear.
``ERR_INFO`` and ``ERR_ADDR_*`` describe it, and ``ERR_STATUS.VALID`` says
that they hold an event. The log then keeps that event until software
clears ``VALID``. Every later event sets ``ERR_STATUS.OVERFLOW`` and leaves
``ERR_INFO`` and ``ERR_ADDR_*`` unchanged, and ``OVERFLOW`` stays set until
software clears it. When several events arrive in a cycle in which the log
takes one, it takes the one with the highest source number, from tag bank 0
before tag bank 1, and from one commit the uncorrectable tag, else the state
row, else the correctable tag. Each of the others sets ``OVERFLOW``. Software
that clears ``VALID`` empties the log from the next cycle, so an event that
arrives in the cycle of the clearing write's access phase is not kept and
sets ``OVERFLOW``. A new event and a write-one-to-clear of ``OVERFLOW`` or of
an ``IRQ_STATUS`` bit in one cycle leave the bit set.

Fields that do not apply to an event (the beat of a tag error, the way of a
fill) hold whatever the reporting unit sent, except ``WORDS``, which is zero
for every event but a data event. The sources are the tag pipeline (0), the data array
(1), the MSHR file (2) and the eviction unit (3).

The line in ``ERR_ADDR_*`` depends on the source:

.. list-table:: Line of an event
   :header-rows: 1
   :widths: 30 70

   * - Event
     - Line in ``ERR_ADDR_*``
   * - Tag error or state error
     - the line of the operation whose lookup found it
   * - Data error on a read hit or under a partial write
     - the line that was read or written
   * - Data error on a victim readout
     - the line read out: the evicted line, not the line that replaces it,
       or the line that a clean or a clean and invalidate writes back, also
       by set and way or in a flush
   * - Data error found by a scrub
     - the line of the read or readout that queued the scrub
   * - Fill error
     - the line of the MSHR
   * - Writeback error
     - the line written back

A data event names its row by set, way and beat in ``ERR_INFO``, and in
``WORDS`` the 64-bit words of that beat that hold an error of the event's
kind. Each read of a row gives at most one event: ``DATA_UE`` when any of
its four words has a double-bit error, with ``WORDS`` naming each such word,
else ``DATA_CE`` with ``WORDS`` naming each corrected word. Several damaged
words of one line are therefore seen as one event for each damaged beat that
is read, so a readout of a line with damaged words in both beats adds two to
``ERR_COUNT`` and to ``ERR_KIND_COUNT[2]``, and the log keeps the first
beat's event and sets ``OVERFLOW`` for the second. For example, a double-bit
error in word 1 of beat 0 met by the readout of the dirty line at 0x221F40,
held in way 0 of set 125 and evicted by a miss to another line, logs kind 2,
source 1, set 125, way 0, beat 0, ``WORDS`` = 0x2 and address 0x221F40. A
state error gives the lowest way whose parity failed, or way 0 when only the
positions were wrong (``specification.rst``, "State faults"). A ``FILL`` event
gives the line's set and its first failing beat, and a ``WRITEBACK`` event
the line's set. Their other fields are free.

Event counters
~~~~~~~~~~~~~~

The counters are 64 bits wide and wrap. A read of ``CNT_LO[n]`` copies bits
63:32 of that counter into a holding register, and a read of any ``CNT_HI``
returns the holding register. Software therefore reads ``CNT_LO[n]`` and then
``CNT_HI[n]`` to get one consistent value.

Every counter except ``CYCLES`` counts entries of the commit record, so each
grows by at most two per cycle. A commit is counted two cycles after it
appears in the record. Writing 1 to ``CNT_CLEAR`` clears the counters,
``ERR_COUNT`` and every ``ERR_KIND_COUNT[k]``. Commits that appear in the
record in the cycle of the write's access phase or later are counted after
the clear, and earlier ones are not, and so are error events that reach the
register file in that cycle or later. ``CYCLES`` is 0 in the cycle after the
clearing write's access phase.

.. list-table:: Event counters
   :header-rows: 1
   :widths: 8 20 72

   * - n
     - Name
     - Counts
   * - 0
     - ``CYCLES``
     - clock cycles
   * - 1
     - ``PRED_HIT``
     - predicted operations (reads and atomics) that hit
   * - 2
     - ``PRED_MISS``
     - predicted operations that missed and allocated a way
   * - 3
     - ``PRED_BYPASS``
     - predicted operations that missed and were bypassed
   * - 4
     - ``PRED_NOALLOC``
     - predicted operations that missed with no candidate way
   * - 5
     - ``WRITE_HIT``
     - writes that hit, partial write misses replayed after their fill
       included
   * - 6
     - ``WRITE_MISS``
     - writes that missed and allocated a way
   * - 7
     - ``WRITE_AROUND``
     - writes that missed with no candidate way and went to memory
   * - 8
     - ``DIRTY_VICTIM``
     - allocations whose victim was valid and dirty
   * - 9
     - ``WRITEBACK``
     - write bursts to memory other than those of maintenance: every
       ``DIRTY_VICTIM``, every ``WRITE_AROUND`` and every atomic without
       allocation
   * - 10
     - ``ERROR_RESP``
     - operations answered with an error at commit (an uncorrectable tag,
       or a merged target of a failed fill)
   * - 11
     - ``FILL_INVAL``
     - invalidations of a way after a failed fill

A commit record entry with op ``OP_MAINT`` counts in no counter, and the
writebacks of maintenance are not counted in ``WRITEBACK``. One with op
``OP_FILL_INVAL`` counts only in ``FILL_INVAL``,
and one whose ``resp`` is not OKAY counts only in ``ERROR_RESP``. The others
count by outcome, in the ``PRED_*`` counters when ``predicted`` is set and in
the ``WRITE_*`` counters when the op is a write, and an allocation also counts
in ``DIRTY_VICTIM`` when ``victim_valid`` and ``victim_dirty`` are set. An
entry with op ``OP_ATOMIC`` and outcome ``OUT_BYPASS`` or ``OUT_NOALLOC``
also counts in ``WRITEBACK``, because it owes its write-around to memory, even
when its fill later fails and the write goes out with no strobes. A served
read therefore counts in ``PRED_BYPASS``, and a merged target's replay into
its filled way in ``PRED_HIT`` or ``WRITE_HIT``.
