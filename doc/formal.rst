Formal proofs
=============

The proofs run on the proof build (``HS_CFG_FORMAL``): 4 sets, 4 ways, 4 MSHRs,
2 policies, 2 WBB entries and 2 outstanding writes. Each property is proved on
the smallest part of the slice that owns it. The harness instantiates that
unit, leaves its inputs free and constrains them only by what the neighbouring
units guarantee. The harnesses are in ``formal/`` (``hs_fv_*.sv``, one SymbiYosys
file per harness), and ``make formal`` runs them all. A task passes only when
SymbiYosys reports ``PASS``. A failure, an error, an unknown result or a time-out
fails the target.

Yosys reads the RTL through its slang front end, which accepts only immediate
assertions and a clocked ``assert property`` of one expression. The harnesses
therefore write every property as one Boolean expression over the current
cycle, with small registers where a property looks back in time. The same
properties are written as ordinary concurrent assertions in
``formal/hs_props_bind.sv``, which binds them into the units so that
simulation checks them too (see `Properties in simulation`_).

Every harness starts from reset in its first cycle and may reset again at any
later cycle. The RTL is read with ``HS_NO_ASSERT``, because the units' own
assertions use implications that the front end does not accept.

Results
-------

A proof "by induction" holds for every reachable state. A bounded run holds for
every input sequence of the stated number of cycles from reset, and no
further.

.. list-table::
   :header-rows: 1
   :widths: 30 18 20 32

   * - Property
     - Harness
     - Engine
     - Result
   * - Whatever the stored row and parity bits, ``hs_repl_guard`` passes a
       good row unchanged, replaces any other by the reset row, and so hands
       decide a permutation. The decision of ``hs_repl_decide`` and the row
       rewrite of ``hs_repl_update`` then leave a permutation. The victim is a
       candidate way, the move names the accessed way at its current
       position, the accessed line ends at the decided position, and a row
       that is not written stays as it was. Decide fed the stored row
       directly, without the check, still names only a candidate victim
     - ``hs_fv_repl``
     - smtbmc (Yices), induction
     - proved for every row, configuration and request
   * - Every recency row of both tag banks is a permutation with good parity
       once the bank's walk is done
     - ``hs_fv_tag``
     - abc bmc3
     - bounded, 15 cycles
   * - No two MSHRs hold one line, no allocation is made for a line that an
       MSHR holds, and the two banks never allocate one line in one cycle
     - ``hs_fv_tag``
     - abc bmc3
     - bounded, 15 cycles
   * - No two MSHRs hold one line, given the tag pipeline's allocation rule
     - ``hs_fv_mshr``
     - smtbmc (Yices), induction
     - proved
   * - Every operation that issues commits exactly 4 cycles later
       (``PIPE_STAGES - 1``) with the line it issued with, and nothing else
       commits
     - ``hs_fv_tag``
     - abc pdr (``prove`` task, which leaves out the other properties)
     - proved
   * - A merged replay always belongs to a target appended to its MSHR, a
       followed target is replayed, served, failed or re-armed at most once
       and only from its own MSHR, and no MSHR frees while a target is listed or a
       re-arm is between its replay and its commit
     - ``hs_fv_mshr``
     - abc bmc3
     - bounded, 20 cycles
   * - Every fetch is owed: a new MSHR fetches once, and a re-arm fetches
       only when its commit is good and it is a read, an atomic or a
       partial write that allocated
     - ``hs_fv_mshr``
     - abc bmc3
     - bounded, 20 cycles
   * - Every appended target leaves its MSHR within 50 cycles
       (``TARGET_BOUND``), and every MSHR frees within 100 cycles
       (``FREE_BOUND``) of its allocation or its last append
     - ``hs_fv_mshr``
     - abc bmc3
     - bounded, 20 cycles, which is shorter than either bound
   * - Every WBB allocation (dirty victim or write-around) sends at most one
       AW from its entry, and that AW leaves the manager port exactly once,
       with the victim's line, before its B
     - ``hs_fv_evict``
     - abc pdr (``prove`` task)
     - proved
   * - The entry sends its AW before it is released
       (``writeback_issued_before_release``), so every allocation sends
       exactly one
     - ``hs_fv_evict``
     - abc bmc3
     - bounded, 15 cycles
   * - The OWT entry that an AW announces to the tag queues
       (``owt_alloc_*``) is free, its WBB entry is live, and from the next
       cycle the OWT entry holds that WBB entry's line
     - ``hs_fv_evict``
     - abc pdr (``prove`` task)
     - proved
   * - After every walk (at reset or at a re-seed) each policy holds the
       count that the walk rule gives for the leader registers of the walk's
       first step, and the map holds exactly those leader sets
     - ``hs_fv_steal``
     - abc pdr
     - proved
   * - While ``init_done_o`` stays high the total number of leader sets never
       changes and stays within the sets, the map agrees with the live counts
       once a steal's map write is done, and every policy keeps the minimum
       of its walk (or a lower one written later) when the walk's raised
       counts fit. Re-seeds, minimum writes and copies of the leader
       registers may come at any time the drain allows, including while a
       walk runs or a steal is pending
     - ``hs_fv_steal``
     - abc pdr
     - proved

Each harness also has cover statements, run as their own task, which show
that the interesting states are reached within the depth. The recency
harness reaches a promotion, an insertion at the last position, a
demotion from a position other than 0 and a repair of a row whose parity
holds. In the tag run a
maintenance operation commits in cycle 8, an atomic miss allocates an MSHR
in cycle 9, two MSHRs are live by cycle 10, and a request to a line with a
live MSHR is queued by cycle 10. The MSHR harness reaches
four live MSHRs and a full target list in cycle 6, a partial write's replay,
a merged replay into the filled way and an error completion in cycle 12, a
served read in cycle 15, and a re-arm's commit and an invalidate after a
failed fill in cycle 16. The eviction harness completes the writeback of a dirty victim and of a
write-around and holds two WBB entries of one line. The leader harness reaches
both a fitting and a clamped walk by cycle 6, a re-seed with a steal pending
in cycle 12 and the end of its walk in cycle 17, a copy of new leader
registers while a walk runs, and an executed steal in cycle 29.

Assumptions
-----------

The assumptions are the guarantees of the units around the one under proof.
Anything not listed here is a free input, including the whole configuration
(except where noted), predictor sums, set owners, and data.

``hs_fv_repl`` (``hs_repl_guard``, ``hs_repl_decide`` and ``hs_repl_update``)
   The stored row and its parity bits are free, and the set's policy is one
   that is built. The two modules sit a cycle apart in the tag bank, which
   registers the row and the move between them. The bank writes the row only
   for some of the moves that the decision asks for (never for a bypass, a
   write replay or a tag error), so the harness gates the rewrite with a free
   write enable.

``hs_fv_tag`` (``hs_tag_pipe`` and ``hs_mshr_file`` together)
   The ingress sends reads, writes and atomics, each to its own bank, never
   marked as a replay or with a merge field set, and an atomic touches one
   half of its line. The maintenance engine offers at most one operation
   per bank and holds it until it issues. Its hold input is free but
   covers at least the engine's own holds: by address, while an MSHR, a
   write-around WBB entry or an OWT entry holds the line, or the memory port
   announces an OWT entry for it; by set and way, while an MSHR fills that
   way. To keep the run short, request and maintenance lines use at most 8
   tags per set, which is still more than the 4 ways, and the configuration
   is held constant. A data bank pops only operations that it was given.
   Fill beats arrive only for MSHRs whose fetch was accepted, in beat order,
   and a beat that is not taken is held. WBB and OWT state, the OWT
   allocations that the memory port announces, reservations of WBB entries
   and the fetch and fill-operation handshakes are free. Because the queues
   keep registered OWT flags, free OWT inputs allow every issue order that
   the memory port could cause, and more. The banks append to the MSHR file
   as they do in the slice.

``hs_fv_mshr`` (``hs_mshr_file`` alone)
   The tag pipeline takes only offered indices and allocates or returns each
   taken index once. It allocates only lines in its own sets, and never a
   line that a live MSHR holds. This rule is what ``hs_fv_tag`` checks. A
   primary is a read, a write or an atomic, and a partial-write primary
   always allocates a way. Allocated lines use at most 4 tags per set. The
   pipeline appends a read, a write or an atomic only to a live MSHR of its
   own bank whose full flag is clear, never to one MSHR in two cycles in a
   row, and never while a replay of the same set is between issue and commit
   (the same-set hold) or takes its bank's issue slot. Every replay commits
   exactly 4 cycles after it is taken, in the bank of its line. A re-arm's
   commit may carry its MSHR's allocation with ``rearm`` set and the replay
   as primary, and does unless the re-arm is a write or its response is
   SLVERR. Its way, allocation, forward and response are free. A fetch,
   a fill operation and a replay are taken in the cycle they are offered,
   and memory returns each owed fill beat within 2 cycles in which the file
   can take a beat.

   The harness follows one appended target, which the solver picks by giving
   it a PC that no other target or primary carries, and counts the listed
   targets of every MSHR from the appends and the merged replays.

``hs_fv_evict`` (``hs_evict``)
   Banks take only offered WBB entries, allocate or return each one once, and
   allocate lines in their own sets. The data array writes each readout beat of
   an allocated entry once, both within 6 cycles of the allocation. Memory
   raises AWREADY and WREADY within 3 cycles, takes W bursts in AW order,
   and sends B only for an ID whose W burst is complete, within 3 cycles of
   it. Fetches, forwards and pins are tied off, so no entry is ever
   pinned in this proof.

``hs_fv_steal`` (``hs_steal_ctrl``)
   Owner reads and commits follow the tag pipeline: each bank reads only sets
   of its own bank and only while ``init_done_o`` is high, a commit comes
   exactly 3 cycles after its read with the same set, and a set is not read
   again until 2 cycles after its commit. The other commit fields (operation,
   outcome) are free. The leader count, minimum and threshold registers
   change only in the cycle after a drain's copy, and a copy needs an empty
   pipeline with no read in its cycle. A re-seed and a score clear come only
   in the cycle after a copy, and a changed minimum always brings a score
   clear. Copies, re-seeds, register values and the threshold are otherwise
   free, so a re-seed or a copy may land while a walk runs or a steal is
   pending. Helper invariants (nothing in flight during a walk, the walk's
   running sums and written rows, owners carried down the pipeline equal to
   the map, and a steal's map write replacing a leader set of its loser)
   are proved with the properties.

Not proved
----------

* The whole slice is not run through a proof. The ingress, data array,
  prediction engine and register file have no formal harness.
* The recency rows and MSHR uniqueness at the pipeline level are bounded
  at 15 cycles, with atomics, maintenance operations and
  appends to the MSHR file in the run. The 15-cycle run takes six to eight
  minutes of processor time (5.5 without atomics and maintenance), and each
  of its last three cycles takes about three times as long as the one
  before, so a deeper run does not fit in the time that ``make formal`` is
  given. The earliest miss commits in
  cycle 9, and a second request to its line that issues as soon
  as the same-set hold allows commits in cycle 14. The runs therefore cover
  that case and a second request issued while the first is in flight, but
  nothing later, and no MSHR replay reaches the pipeline within the depth.
  A planted fault that drops the MSHR flag from the queue's issue check
  fails ``mshr_alloc_line_free`` here with a 15-cycle trace, so the depth
  must not go below that.
* The unbounded recency argument is only partly formal. The decision and
  rewrite are proved for any row, and the bank writes its state array only
  with the walk's identity rows and the rewrite of the row it read (repaired
  if need be) for that operation. Because a set is held from issue to commit, no other write of
  the set falls between that read and the write. This is seen in the RTL
  rather than proved.
* Two faults of the first merging MSHR file were found by this run and
  are fixed: an error completion's commit was taken for a later re-arm's
  commit, so the MSHR freed with the re-arm in flight
  (``mshr_free_empty``, cycle 16), and a re-arm answered SLVERR fetched its
  line again (``mshr_fetch_owed``, cycle 18).
* The merged-target properties of ``hs_fv_mshr`` are bounded at 20 cycles.
  The first re-arm commits in cycle 16, so the run covers one round of a
  list and the first fetch of a re-arm, but not a second round. An
  induction run of these properties fails on unreachable states of the
  target lists, and a PDR run did not converge, so only the line uniqueness
  is proved for every state.
* The target and MSHR bounds (50 and 100 cycles) are counted by hand in the
  harness from the file's latencies and the environment above, one round of
  a list taking at most 48 cycles. The 20-cycle run is shorter than either
  bound, so it never follows a target or an MSHR for a whole bound and does
  not check the bounds at all. The 20-cycle run takes about four minutes
  of processor time, and each cycle takes about 1.4 times as long as the
  one before, so a run of 55 cycles does not fit.
* The MSHR environment takes every fetch, fill operation and replay in the
  cycle it is offered. The earlier harness allowed 3 cycles, but with
  merging its cover run had reached no re-arm by cycle 16, and a bounded
  run that deep does not fit. The stall paths of the file are therefore
  exercised only in simulation. In the
  slice the tag pipeline can also hold a replay behind its hazards for
  longer.
* No bound is proved for writebacks, because a 40-cycle run with a bound
  had not finished its seventeenth cycle after ten minutes, and neither PDR
  run (writebacks, MSHR bound) finished within five minutes. Forwards from
  the WBB are not exercised.
* The recency rows and MSHR uniqueness of the tag harness, and the release
  check of the eviction harness, do not close by induction yet. On the tag
  harness, k-induction at depth 6 (smtbmc, Yices) fails after six minutes
  on ``mshr_alloc_banks_differ`` from a pipeline state that no reset
  reaches, and PDR over all its properties had proved 2 outputs when it was
  stopped after five minutes. On the eviction harness, PDR had not decided
  ``writeback_issued_before_release`` after twelve minutes, nor after nine
  with helper invariants on the entry flags, and k-induction at depth 24
  fails on it from a W burst left over from an earlier life of the entry.
  With first helper invariants over the FIFOs, the W path and the AW queue, the
  induction step still failed on two of the helpers after five minutes, and
  its base case (a 24-cycle bounded run with smtbmc) had reached only cycle
  11 after two and a half minutes, so induction at that depth would not fit
  in the time either. These helpers are not kept.
* A bounded run that covers a whole miss, fill, replay and writeback cycle
  would need these depths. In the tag harness the earliest miss commits in
  cycle 9, its AR is presented 3 cycles later, memory may return both beats
  in the next two cycles, and the replay of a partial-write primary issues
  about 2 cycles after the second beat and commits 4 cycles after that, so
  its commit falls in cycle 21 at the earliest (the victim's writeback is
  outside this harness). In the eviction harness one writeback takes up to
  6 cycles for its readout, 1 to issue its AW, 1 in the AW queue, 2 of
  AWREADY low, 2 beats with up to 2 cycles of WREADY low each and 3 more
  until B, about 19 cycles, and a second write of the same line waits for
  the first one's B, so two chained writebacks need about 38. With each
  cycle past 12 costing about three times the one before, neither depth
  fits in the processor time ``make formal`` is given, so both runs stay at
  15 cycles.
* Two faults of the leader walk were found by the re-seed proof and are
  fixed in ``hs_steal_ctrl``. A re-seed whose copy landed while a walk ran
  was dropped, and a copy of new leader registers during a walk changed the
  counts of the policies not yet placed. The walk now starts again at every
  re-seed and takes the leader registers at its first step.
* A policy whose minimum is raised by a ``LEADERS_MIN`` write without a
  re-seed may hold fewer sets than the new minimum until the next re-seed,
  as the specification allows. The minimum property therefore holds from a
  walk whose raised counts fit until the minimum is next raised.

Completion bound
----------------

The specification states the completion bound of the proof build as a sum
of step budgets (see its section "Completion bound of the proof build"). A
step's budget is proved when a harness follows one item through the step
with an age counter and asserts that the age never passes the budget, for
every reachable state. The parts stand as follows:

.. list-table::
   :header-rows: 1
   :widths: 34 14 22 30

   * - Step
     - Budget
     - Harness
     - Status
   * - AR handshake or last W beat to the bank queue
     - 2
     - none
     - not proved
   * - Bank queue to issue
     - not yet bounded
     - none
     - not proved
   * - Issue to commit
     - 4, exactly
     - ``hs_fv_tag`` (``commit_after_issue``)
     - proved (the pipeline never stalls after issue, so no age counter is
       needed)
   * - MSHR allocation or last append to free
     - 100
     - ``hs_fv_mshr`` (``mshr_free_bound``)
     - stated, not checked (the 20-cycle run is shorter)
   * - Appended target to its replay
     - 50
     - ``hs_fv_mshr`` (``mshr_target_bound``)
     - stated, not checked (the 20-cycle run is shorter)
   * - WBB allocation to B
     - not yet bounded
     - ``hs_fv_evict`` follows the item, with no age
     - not proved
   * - Response to the port under the requester's ready bound
     - not yet bounded
     - none
     - not proved

The parts add up along the request's path: the 2 cycles to the queue, the
queue's wait, the fixed 4 cycles to commit, then for a miss the MSHR's
lifetime (which contains the fetch, the fill and every replay of its list,
so an appended target's 50 cycles lie inside it), and last the response's
way out. A write-around adds its writeback's B before the write's own B, and
a dirty victim's writeback adds nothing to the request that evicted it.

The slice testbench checks the composed bound on every request of every
top-level test, at the size of the build under test and with its models' own
bounds (``dv/tb/hs_tb_bound.sv``). The models cap every run of low ready and
every memory wait, and the bank queue, which is not yet bounded above, takes
the interim budget given in the specification's section "Completion bound of
the proof build". A request that passes its bound fails the test.

Properties in simulation
------------------------

``formal/hs_props_bind.sv`` binds one property module into each of
``hs_tag_bank`` (recency decision and rewrite, recency rows and commit
timing), ``hs_mshr_file``, ``hs_evict_wbb``, ``hs_evict`` (including the OWT
announcement) and ``hs_steal_ctrl``. The modules use the ``HS_ASSERT``
macros, so they are checked in every build that keeps assertions on. The
recency decision is checked in the decide cycle and the rewrite in the commit
cycle, on the row and move that the bank registered between them.

The file is in the testbench's file list (``dv/tb.f``), so every top-level
test of ``make test`` and ``make coverage`` checks these properties. With the
bind added, the full build passed ``smoke``, ``random``,
``steal_reseed``, ``steal_inflight``, ``steal_random``, ``fill_error``,
``writeback_race``, ``partial_writes``, ``seq_wb_aw``,
``reprogram_inflight`` and ``reset_traffic`` (seed 1 each, four policies).
With the re-seed proof's floors in the leader bind and the walk fix, the
full build passed ``steal_reseed`` (seeds 1 and 2), ``steal_inflight``,
``steal_random`` (seeds 1 and 2), ``steal_sampled``, ``desc_extremes``,
``reprogram``, ``reprogram_inflight``, ``smoke``, ``maint_flush_steal`` and
``merge_steal``, the 256-set build passed ``steal_reseed`` and ``smoke``, and
the recency unit test passed.
A planted assertion that fails on every recency write stopped ``smoke``,
which shows that the binds reach the banks. Slang and Verilator's lint
(``-Wall``, assertions on) read the file with each of the three builds.
Verilator reports only ``SYNCASYNCNET`` on ``rst_ni``, which the RTL's own
assertions already give in any build with assertions on.

A few checks are phrased for a live slice rather than a free environment. The
recency rows are checked at every state write and, after the check stage's
repair, at every state read, which covers every row that is used. The row as
stored is not checked, because the fault tests change it. The leader checks
leave out the map, which is too large to count every cycle in the full
build. They keep the same per-policy floor as the proof, taken at each walk
step and lowered with the live minimum, and they check the minimum itself
only until a ``LEADERS_MIN`` write raises it without a re-seed. The MSHR
lifetime and the wait of every listed target use the parameters
``FREE_BOUND`` and ``TARGET_BOUND`` (4,096 cycles each by default), because
the proof's bounds hold only under its environment. A testbench with a
100-cycle memory should set them from its own latencies. In simulation the
bind keeps the whole list of every MSHR, so it checks that each merged
replay is the head of its MSHR's list (operation, PC, write slot, read rows,
offset and partition), that no MSHR frees with a listed target or a re-arm
in flight, and that a re-arm keeps its own MSHR's line. The MSHR unit
testbench does not load the bind file, whose other binds name modules that
it leaves out. Run by hand with the MSHR part of the bind added, it passed
seeds 1 and 2 with about 5,200 appends, 140 served reads, 150 error
completions and 200 re-arms each, and no property failed.

Running the proofs
------------------

``make formal`` runs every task in order and writes each run to
``build/formal/<harness>_<task>/``. SymbiYosys puts its verdict in the
``status`` file of that folder and a counterexample trace, if any, under
``engine_0/``. One task is run by hand from ``formal/``, for example
``sby -f tag.sby -d ../build/formal/tag_bmc bmc``.

Every task has its own limit in the Makefile, in seconds of processor time
for each of its processes, and a task that reaches it fails, as does a task
still running after ``FORMAL_WALL`` seconds of wall time (an hour), which only
catches a hang. The processor times below are from one ``make formal
JOBS=2`` of all 13 tasks on a shared 8-core machine with a load average near
40 from other work. The whole run took 25.9 minutes of processor time (25 m
28 s user, 24 s system) and 21.6 minutes of wall time. PDR's time varies
from run to run (``evict.prove`` took 104 s in an earlier run and
``tag.prove`` 166 s and 179 s), so each limit is at least three times the
longest time seen and at least two minutes.

.. list-table::
   :header-rows: 1
   :widths: 16 20 24 20 20

   * - Task
     - Engine
     - Mode
     - Processor time
     - Wall-time limit
   * - ``tag.bmc``
     - abc bmc3
     - bounded, 15 cycles
     - 455 s
     - 1,500 s
   * - ``tag.prove``
     - abc pdr
     - induction (PDR), commit timing only
     - 190 s
     - 600 s
   * - ``tag.cover``
     - smtbmc (Yices)
     - cover, up to 12 cycles
     - 141 s
     - 450 s
   * - ``evict.bmc``
     - abc bmc3
     - bounded, 15 cycles
     - 339 s
     - 1,050 s
   * - ``evict.prove``
     - abc pdr
     - induction (PDR), six properties
     - 43 s
     - 360 s
   * - ``evict.cover``
     - smtbmc (Yices)
     - cover, up to 40 cycles
     - 9 s
     - 120 s
   * - ``mshr.prove``
     - smtbmc (Yices)
     - k-induction, depth 4
     - 8 s
     - 120 s
   * - ``mshr.bound``
     - abc bmc3
     - bounded, 20 cycles
     - 228 s
     - 900 s
   * - ``mshr.cover``
     - smtbmc (Yices)
     - cover, up to 24 cycles
     - 77 s
     - 300 s
   * - ``steal.prove``
     - abc pdr
     - induction (PDR)
     - 16 s
     - 120 s
   * - ``steal.cover``
     - smtbmc (Yices)
     - cover, up to 40 cycles
     - 27 s
     - 120 s
   * - ``repl.prove``
     - smtbmc (Yices)
     - k-induction, depth 2
     - 1 s
     - 120 s
   * - ``repl.cover``
     - smtbmc (Yices)
     - cover, up to 2 cycles
     - 1 s
     - 120 s
