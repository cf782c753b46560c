Mutation testing
================

We check our tests by planting deliberate bugs in the RTL and seeing whether the
tests notice. Each mutant changes exactly one line of one RTL file. It is applied
to a private copy of the tree under ``build/mutants/``, never to ``rtl/``, and
the test named for it is run there. A mutant that makes the test fail is
killed. One that leaves the test passing has found a hole in our verification.

The mutants live in one table, ``dv/mutants/mutants.tsv``. Its rows were drawn
once by ``dv/mutants/draw.sh`` and the table is committed before any run. A row
leaves the table only if it does not build or its line is gone, and later draws
only add rows (``draw.sh N`` appends N new ones). When a change adds RTL,
``draw.sh N BASE`` appends N rows drawn only from the logic lines that the
work tree added since commit ``BASE``, so new code gets its own share of
faults without redrawing the old lines.

The table
---------

=========  ==================================================================
Column     Meaning
=========  ==================================================================
id         ``m01``, ``m02`` and so on, never reused
file       RTL file, relative to the repository
line       line number at the time of the draw
old        the line as drawn, without its indentation
new        the mutated line
kind       ``control`` or ``data``
test       unit test (``unit_repl``) or top-level test (``random``) that
           should catch it
status     ``drawn``, the last recorded verdict, ``equivalent`` with the
           proof, or ``waived`` with its reason
=========  ==================================================================

How the rows are drawn
----------------------

``draw.sh`` lists the logic lines of every unit. These are the lines of
``rtl/hs_*.sv`` that at least one mutation operator can change, leaving out
packages, the RAM wrappers, comments, declarations, port and parameter lists,
instance connections, loop headers, reset conditions, lint tie-offs,
assertions and the checker logic under ``ifndef HS_NO_ASSERT``. The RAM
wrappers are left out because their simulation body is a plain array and their
macro grid is never simulated.

A line counts as control when it is a condition or case label, when it assigns
a condition, or when the signal it assigns is named as a handshake, enable,
state, pointer or count (``valid``, ``ready``, ``state``, ``ptr``, ``count``
and similar words). Everything else is data.

The 30 rows are split between units in proportion to their logic lines, and
each unit's share is split evenly between control and data lines, so the draw
has 15 of each. ``shuf`` picks the lines with a fixed random source, and the
draw is reproducible for the same RTL. Each drawn line then gets one operator,
picked the same way from those that apply to it:

=========  ==============================================================
Operator   Change
=========  ==============================================================
eq, ne     ``==`` and ``!=`` swapped
and, or    ``&&`` and ``||`` swapped
lt, le     ``<`` to ``<=``, ``<=`` to ``<``
gt, ge     ``>`` to ``>=``, ``>=`` to ``>``
add, sub   ``+`` and ``-`` swapped
band, bor  ``&`` and ``|`` swapped
xor        ``^`` to ``~^``
not        first ``!`` or ``~`` dropped
inv        condition of an ``if``, or select of a ``?:``, inverted
const      ``1'b1`` and ``1'b0`` swapped
drop       one simple term of an OR dropped
index      constant index off by one (``[0]`` to ``[1]``, ``[n]`` to ``[n-1]``)
=========  ==============================================================

Each operator acts on the expression only, never on the assignment, so a
nonblocking ``<=`` is never changed.

Running
-------

``dv/mutants/run.sh`` runs every row, or the rows of the units, tests or ids
given as arguments (``run.sh repl regs`` runs the rows whose test is
``unit_repl`` or ``unit_regs``). ``make mutants`` runs the rows of the units
listed in the Makefile's ``MUTANT_UNITS``. For each row the script:

1. finds the old text on the drawn line, or else on the only line of the file
   that still holds it (the row is stale if there is none);
2. copies the tree to ``build/mutants/<id>/`` and changes that one line;
3. runs the row's test there through the Makefile's own ``test`` target, with
   the seed that ``dv/tests.list`` gives a top-level test.

Every test must first pass once without a mutant, and the rows of a test that
fails on its own are not run. That baseline is the pass that ``make test``
left in the same build folder, unless a file that the test reads has changed
since, in which case the test is run again first. ``make mutants`` runs as
many rows at once as ``JOBS`` (``MUTANT_JOBS`` when the script is called
alone, four by default). Each process of a row may use 300 seconds of
processor time (``MUTANT_TIMEOUT``), a limit that holds alike on an idle and
a loaded machine, and a row still running after 1,800 seconds of wall time
(``MUTANT_WALL``) is stopped as a hang. Both count as time-outs.

=========  ==============================================================
Result     When
=========  ==============================================================
killed     the test failed on a check, an assertion or its cycle watchdog
survived   the test passed
not-run    build error, time-out, no verdict in the log, no such test, or
           the test fails without the mutant
stale      the old text is no longer in the file
=========  ==============================================================

A build error or a time-out is never a kill. The script prints one line per
row and the summary ``N killed, N survived, N not run`` (stale rows are
counted as not run), and it writes ``build/mutants/results.tsv``. It fails
unless every row it ran was killed or has an ``equivalent`` or ``waived``
status. ``run.sh --record`` copies the verdicts into the status column and
leaves proofs and waivers alone.

Survivors
---------

A survivor gets a new test, or is proved equivalent to the RTL. For a
combinational change, ``dv/mutants/prove.sh ID`` builds the mutated copy and
runs eqy on the file's module, leaving the net that the line assigns unmatched.

A change of a reset value is sequential, so ``dv/mutants/prove_reset.sh ID``
proves it instead, with a miter that drives the original module and the renamed
mutant from the same free inputs and one reset, asserted in the first cycle.
Registers without a reset start equal, and every output and every register but
the mutated one are asserted equal in every cycle, which SymbiYosys proves by
k-induction with bitwuzla at depth 2 on the proof build (``--full`` takes the
full build). A register written on every clock edge needs ``--rewritten``,
which asserts it equal too from the second cycle after a reset on. Rows m52 and
m59 are proved this way on the full build.

Some mutants of the MSHR file differ at its ports only for inputs that the tag
pipeline and the memory never send. We prove those inside the MSHR proof
harness with ``dv/mutants/prove_harness.sh ID [REGISTER CONDITION]``. It
builds the renamed mutant the same way, and the harness, built with
``HS_FV_GATE``, drives it from the inputs of its own ``hs_mshr_file``, so the
harness's assumptions (listed under ``hs_fv_mshr`` in the formal proofs
document) hold for both copies. Registers without a reset and the memories
start equal. Every output, register and memory row is asserted equal, except
that bit ``i`` of REGISTER may differ while CONDITION holds. SymbiYosys proves
this by k-induction with bitwuzla at depth 8 on the proof build, with the
helper invariants of the harness's ``prove`` task.

Row m74 sets ``err_early`` instead of clearing it when a re-arm commits
without a new allocation. With free inputs a fill beat for that MSHR would
show the stale error, but the harness's memory sends beats only to an MSHR
whose fetch it took, and every allocation and every re-arm that fetches clears
the error first. The same commit clears ``alloc_q``, and the replay kinds read
``err_q`` only together with ``alloc_q``. The proof therefore lets the two
error bits differ for an MSHR whose ``alloc_q`` is clear and that owes no
fetch and no fill beat:

.. code-block:: sh

   dv/mutants/prove_harness.sh m74 err_q '!u_dut.alloc_q[i] && !owed_q[i] && !fetched_q[i]'

The prove task is now built with ``HS_FV_FREE_HOLD``, so a replay may wait in
the replay register for any number of cycles, and the proof was run again on
that harness. It passed in 215 s, with 233 s of processor time (228 s user and
5 s system). The same command on the harness before that change, with the
replay wait bounded by W\ :sub:`R` and every fetch and fill operation taken
at once, passed in 228 s, with 253 s. The result holds only under the
harness's assumptions, not for free inputs.

The register and the condition are part of the proof. Run as
``prove_harness.sh m74`` alone, the script asserts ``err_q`` equal in every
cycle as well. Its base case passes at depth 8, but the induction step fails
(297 s, 312 s of processor time), and the difference it shows is a real one.
A re-arm of MSHR 1 commits with SLVERR and no allocation, the entry frees,
and in the next cycle the mutant's ``err_q[1]`` is set while the RTL's is
clear. Every re-arm that commits without an allocation does this, so no
helper invariant can close that induction. Such a commit is reached from
reset. A cover of the mutated line's branch, run on a copy of the harness
like the ``cover`` task, reached a re-arm answered SLVERR in cycle 17, with
16 s of processor time. The bit is never read before the next allocation of the entry
clears it, which is what the run with the condition proves.

At most two rows may be waived, each with its reason in the status column.

Results
-------
The table below is the run of ``make mutants`` on the committed tree before
rows m78 to m89 were drawn: 57 rows killed, the two waived rows surviving as
their status says, m52 surviving as proved equivalent by ``prove_reset.sh``
and m74 as proved equivalent by ``prove_harness.sh``. The rows of the files
changed since, and the new rows, come from runs of ``run.sh`` with their ids,
described below. Rows m86 to m89 were drawn on a branch as m78 to m81 and
renumbered when it was merged beside the others.
Rows m04, m08, m11, m19, m20 and m32 left the table because their lines are
gone (the shared FIFO replaced ``hs_data_fifo``, and the pipelining of the tag
pipeline, the WBB release and the ingress read pick rewrote the others), and
rows m35 to m38 were drawn in their place. Before its line went, m20 was
proved equivalent by ``prove.sh m20``. Row m24 left the table later, when the
leader placement walk came to take a policy's leader end as a clamped sum,
and m39 was drawn in its place. Rows m40 to m49 were drawn by
``draw.sh 10 BASE`` from the lines added for atomics, maintenance, the state
parity and the timing work. Their catching tests were named before the first
run where the unit's default test cannot reach the line: the data unit test
drives no atomics (m42) and the tag pipeline unit test no maintenance (m48,
m49). Row m26 left when the maintenance source changed its line, and m50
was drawn in its place. Row m15 left when the MSHR file's replay selection
was rebuilt around the target lists, which removed its line. Line numbers
are those of the draw, and ``run.sh`` follows a row's text when lines above
it move. Row m14 keeps its text but now points at ``hs_mshr_fill.sv``,
because its line left the MSHR file with the fill path. Rows m51 to m60 were
drawn by ``draw.sh 10 BASE`` from the lines added for MSHR merging, the
shared prefix-OR and the delayed state write, and m51 to m53 followed the
walk registers into ``hs_mshr_fill.sv``. Row m60 survived its unit test, which
drives no maintenance, and is now caught by ``maint_flush_random`` through an
assertion that a bank alternates between an eligible maintenance operation
and its queued requests. Rows m55 and m56 left when the replay port was
rebuilt in registered stages, m48 when the maintenance offer came to be
registered a cycle before issue, and m59 (proved equivalent before its line
went) when the queue's append flag became per entry. Rows m61 to m72 were
drawn by ``draw.sh 12 BASE`` from the lines added for the registered replay
port, the issue path, the per-kind error events and the leader walk. Row m71
sets the pin flag of a maintenance candidate, which the tag pipeline unit
test never issues. It survived that test and is caught by ``maint_lines``
through the assertion ``pin_exact``, so the row now names that test. Rows
m73 to m77 were drawn by ``draw.sh 6 BASE`` from the lines added for the
retimed MSHR state, data bank pick, stealing scores and register setup and
for the issue rule of the bank queue, which gave five rows. Row m46 left when
the counter carry hold register went with the register setup change. Rows
m78 and m79 were drawn by ``draw.sh 2 BASE`` from the lines added for the
ingress read push stage, the registered open flag and the grouped read pick.
Both fell on the pick, and they were run after the run above, on their own
(``dv/mutants/run.sh m78 m79``). Both were killed by ``random`` through the
pick's assertions, m78 by ``pick_eligible`` and m79 by ``pick_one_winner``.
No row left with that change, because no drawn line was removed. Both left
when the read pick went back to the shared arbiter ``hs_rr_arb``, whose
search now uses the same prefix ORs, and m84 and m85 were drawn by
``draw.sh 2 BASE`` from the arbiter's new lines, against ``unit_mshr``, whose
MSHR file holds two of the arbiters. Both were killed by the arbiter's own
assertion ``grant_is_request`` (``dv/mutants/run.sh m84 m85``).
Rows m80 to m82 were drawn by ``draw.sh 3 BASE`` from the lines added for
the replay register's kept hazard entries (drawn beside m78 and m79 on
another branch as m78 to m80, and renumbered when the two were merged), and m83 by ``draw.sh 2 BASE`` from
the lines added for the bank queue's OWT flag cleared by the B response,
which gave one row. With those changes the rows of every changed file were
run again (m06, m25, m27, m30, m38, m39, m50, m54, m58, m60 to m64, m69 to
m72, m75, m76 and the new rows). All were killed but m80, which drops the
WBB allocation that the replay register adds when a commit of the same cycle
allocates a WBB entry for the line it loads. In the slice that takes a
write replay into the filled way that finds its line gone and is written
around, with the next target of its MSHR loading in the commit cycle. A
re-arm written around cannot do it, because a re-arm keeps the rest of its
list out of the port until it commits. The MSHR unit test never wrote a
replay into the way around, and the row also survived
``merge_around`` and ``random``. The unit test's tag pipeline stand-in now
writes such replays around, holds each replay by the port's kept WBB and OWT
entries as the tag pipeline does, and fails a replay that issues while its
model holds a write of the replay's line. A last phase of partial write and
read misses with appended targets makes the load and the commit meet 11 to
16 times on each of the six seeds (``unit.mshr`` to ``unit.mshr.6`` of
``make test``). Run again with ``run.sh m80``, the row was killed, first by
the assertion ``replay_wbb_exact`` and then by the testbench's own check,
and a build of the mutant without assertions fails on that check alone. The
rows of ``unit_mshr`` were run again on the
changed testbench (``run.sh mshr``) and all were killed except m52 and m74,
which are proved equivalent.
m86 to m88 were drawn by ``draw.sh 3 BASE`` from the lines added for the pass
limit of the bank queue, the queue's standing turn against maintenance and
the stop of appends to an MSHR that maintenance waits for. All three fell on
the pass limit in ``hs_tag_queue.sv``, so the other two rules have no row.
Row m87 counts a pass in every cycle in which an entry has a younger one
queued, which only makes the limit stricter. It survived the tag pipeline
unit test, whose check of the limit cannot see a stricter one, and the unit
test now also compares the pass count of every queue slot with its own
count, which kills it. Row m89 was drawn by ``draw.sh 1 BASE`` from the lines added later for the
hold of maintenance on the unpredicted grant, and named against
``maint_flush_drain`` before its run, because the unit test drives no
maintenance. It widens the queue's "eligible read" flag to any predicted
entry or eligible lookup, so maintenance is held in more of the cycles in
which the other bank takes the prediction slot. That only slows a walk under
traffic, and the walk of ``maint_flush_drain`` still finished within its
limit, so the row survived its first run. The queue now asserts that the
flag is raised only for a queued read or atomic that could issue in that
cycle (``pred_eligible_ready``), and ``dv/mutants/run.sh m89`` then killed
the row through that assertion in ``maint_flush_drain``. The row left when the hold was
taken out again, because it slowed flushes under traffic past the limit of
``maint_flush_random``, and its line and the assertion went with it.
Rows m05 and m58 left the table because their lines are gone: the data
queue's step search gave way to its head register, and the queue's lookup
check was rewritten when the write-around test lost the WBB's valid bits.
Rows m90 to m97 were drawn by ``draw.sh 8 BASE`` from the lines added for the
data queue's head register, the APB setup registers and the maintenance pass
limit. Three of them survived their first run against the tests they were
drawn with. Row m97 stops the count of maintenance issues that pass an
eligible lookup, so maintenance never yields. The tag pipeline unit test
drives no maintenance, so the row names ``starve_flush_read`` of the
256-set list, the test of that yield (``run.sh`` now takes a test of either
list), where the read waits for the walk and the test fails. Row m90 gives
a data operation with nothing to move (an invalidate, or no action, without a
readout) two empty beat steps, so it holds its bank for two issue cycles
instead of one and everything queued behind it starts later. It changes no
data, and the data unit test checked only data. That test now sends to each
bank a lone one-beat read, a lone invalidate, a lone operation with no action,
and then six such operations back to back with a one-beat read behind them
(``empty_ops``). Because an empty operation takes one issue cycle and a credit
comes back one cycle after the operation's last row access issues, every one of
those credits must come back as soon after its operation arrives as the lone
read's does, and the read behind the run must write its RDB row as soon after
arrival as on an idle bank. Without the row that is 2 and 4 cycles on every
bank. Under the row the lone invalidate's credit comes back after 3 cycles,
the run falls one cycle further behind with each operation, and the read
behind it writes its row after 10, so ``run.sh m90`` kills it.

Row m69 left the table when the queue's append check came to read one mask
of closed MSHRs (full, not valid or stopped), which rewrote its line. Rows
m98 to m104 were drawn by ``draw.sh 8 BASE`` from the lines added for the
registered MSHR flags of the queue entries, the writeback buffer's AW pick a
cycle ahead and the replay's waiting report. It gave seven rows, because
one unit had fewer new lines of one kind than its share of the eight. All seven were killed in their first run by the tests they
were drawn with (``run.sh --record``). The data unit test now sends atomics,
and on a copy with row m42 it stops on its own progress limit, although the
row still names ``atomic_ops_hit``.

Row m96 inverts the queue's eligibility of the cycle before in maintenance's
choice of the unpredicted slot. On the queue's turn maintenance then takes that
slot when the queue could have used it, and leaves it when the queue had
nothing. No RTL assertion covers either half, because ``maint_alternates``
only keeps a second queued request from passing an eligible maintenance
operation, and the row survived the tag pipeline unit test,
which drives no maintenance, and ``maint_turns``, which still passes under
the row with the checker below bound in. The top-level testbench now binds a checker of the
turn into each bank's issue stage (``hs_maint_turn_props`` in
``formal/hs_props_bind.sv``). It keeps the turn as the specification gives it,
passing to maintenance when the queue issues and back to the queue when
maintenance issues, and fails when maintenance issues in either slot on the
queue's turn while the queue offered a request for that slot in the cycle
before. The turn after reset is free, so the check starts at the first issue
of either. The queue's offer is read from the queue's own outputs, so the
checker trusts the queue's eligibility, and it does not check the other half
of the fault, because whether maintenance could have issued depends on its
own hold rules. The row now names ``maint_flush_random``, and ``run.sh m96``
kills it there through ``maint_turn_np`` in both banks. The same run also
reached the test's cycle limit, because the flushes under traffic took longer.

Rows m105 to m110 were drawn by ``draw.sh 6 BASE`` from the lines added for
the 12-bit field of the leader count clamp and for rules 2 and 3 of the
prediction slot in ``hs_tag_issue.sv``. The tag pipeline unit test killed
m106 and m107 through ``pred_slot_fair`` and m110 through ``one_passed`` in
their first run. Rows m108 and m109 survived it. Both break rule 3, m108 by
applying it only when both banks or neither hold a new access in check, and
m109 by giving the slot to the bank that does not. That changes no data and
keeps the slot fair, so no assertion sees it. Only the cycle that a closed
lookup slot leaves is lost.

The top-level test ``slot_priority`` was written for them. It judges every
cycle in which both banks offer a predicted candidate. It reads each bank's
offer and grant at the issue arbiter, takes the operation in check from the
bank's commit two cycles later, and checks the winner against the four rules
in the specification's order. The turn after reset is free, so the first
contest that the turn decides gives its parity. The traffic is 800 lines of
32-byte streaming against a 100-cycle memory, then 3,000 random reads, half
reads and writes over both banks with backpressure. The test fails unless
each rule has decided some contests. Seed 1 of the full build judged 505
contests by the replay, 247 by the bank passed over, 200 by the closing slot
and 88 by the turn. The two rows now name this test, and ``run.sh m108
m109`` killed both through its check. On copies built without assertions
the test also catches m106, m107 and m110.

Row m105 sends a written count equal to ``NUM_SETS`` through the clamping
branch, which gives ``NUM_SETS`` as well. It survived ``unit_regs`` and is
proved equivalent by eqy with the two shadow registers that the clamp
writes left unmatched (``prove.sh m105 leader_min_shadow_d
leaders_shadow_d``).
The script stopped twice at its limit of 600 s while the partition of
``policy_shadow_d``, which the row does not touch, was still running, so
neither run was a proof. The ``.eqy`` file that the script wrote, run by hand
without a limit, then proved all 2,835 partitions in 658 s, with 915 s of
processor time.

The table now holds 88 rows. Of these, 83 are killed, three (m52, m74 and
m105) are proved equivalent and two (m23 and m29) are waived.

====  ======================  ====  =======  ==================  ==========
id    file                    line  kind     test                result
====  ======================  ====  =======  ==================  ==========
m01   rtl/hs_data_array.sv    123   data     unit_data           killed
m02   rtl/hs_data_array.sv    152   control  unit_data           killed
m03   rtl/hs_data_bank.sv     384   control  unit_data           killed
m06   rtl/hs_evict.sv         372   control  unit_mshr           killed
m07   rtl/hs_evict_wbb.sv     222   data     unit_mshr           killed
m09   rtl/hs_ingress_rd.sv    210   data     random              killed
m10   rtl/hs_ingress_rd.sv    264   data     random              killed
m12   rtl/hs_ingress_rd.sv    387   control  random              killed
m13   rtl/hs_ingress_wr.sv    355   control  random              killed
m14   rtl/hs_mshr_fill.sv     130   data     unit_mshr           killed
m16   rtl/hs_offer.sv         93    control  unit_mshr           killed
m17   rtl/hs_regs.sv          211   data     unit_regs           killed
m18   rtl/hs_regs.sv          281   control  unit_regs           killed
m21   rtl/hs_sampler.sv       137   control  unit_engine         killed
m22   rtl/hs_sampler.sv       160   data     unit_engine         killed
m23   rtl/hs_sampler.sv       191   data     unit_engine         survived
m25   rtl/hs_tag_bank.sv      133   data     unit_tag_pipe       killed
m27   rtl/hs_tag_bank.sv      455   data     unit_tag_pipe       killed
m28   rtl/hs_tag_decide.sv    211   control  unit_tag_pipe       killed
m29   rtl/hs_tag_issue.sv     91    control  unit_tag_pipe       survived
m30   rtl/hs_tag_queue.sv     198   control  unit_tag_pipe       killed
m31   rtl/hs_data_array.sv    195   control  unit_data           killed
m35   rtl/hs_data_bank.sv     253   control  unit_data           killed
m36   rtl/hs_steal_ctrl.sv    638   data     unit_repl           killed
m37   rtl/hs_tag_decide.sv    230   control  unit_tag_pipe       killed
m38   rtl/hs_tag_queue.sv     199   control  unit_tag_pipe       killed
m39   rtl/hs_tag_select.sv    182   control  random              killed
m40   rtl/hs_atomic_alu.sv    72    control  unit_alu            killed
m41   rtl/hs_data_bank.sv     243   control  unit_data           killed
m42   rtl/hs_data_bank.sv     525   data     atomic_ops_hit      killed
m43   rtl/hs_ingress_rd.sv    232   data     random              killed
m44   rtl/hs_maint.sv         230   data     maint_lines         killed
m45   rtl/hs_maint.sv         324   control  maint_lines         killed
m47   rtl/hs_steal_ctrl.sv    656   data     unit_repl           killed
m49   rtl/hs_tag_decide.sv    210   data     maint_random        killed
m50   rtl/hs_tag_bank.sv      646   control  unit_tag_pipe       killed
m51   rtl/hs_mshr_fill.sv     218   data     unit_mshr           killed
m52   rtl/hs_mshr_fill.sv     219   data     unit_mshr           equivalent
m53   rtl/hs_mshr_fill.sv     233   data     unit_mshr           killed
m54   rtl/hs_mshr_file.sv     626   control  unit_mshr           killed
m57   rtl/hs_tag_decide.sv    367   data     unit_tag_pipe       killed
m60   rtl/hs_tag_select.sv    270   control  maint_flush_random  killed
m61   rtl/hs_mshr_file.sv     560   data     unit_mshr           killed
m62   rtl/hs_mshr_replay.sv   157   control  unit_mshr           killed
m63   rtl/hs_mshr_replay.sv   191   data     unit_mshr           killed
m64   rtl/hs_mshr_replay.sv   243   control  unit_mshr           killed
m65   rtl/hs_mshr_targets.sv  98    control  unit_mshr           killed
m66   rtl/hs_regs.sv          217   data     unit_regs           killed
m67   rtl/hs_regs.sv          891   control  unit_regs           killed
m68   rtl/hs_repl_decide.sv   119   data     unit_repl           killed
m70   rtl/hs_tag_queue.sv     281   control  unit_tag_pipe       killed
m71   rtl/hs_tag_select.sv    343   data     maint_lines         killed
m72   rtl/hs_tag_select.sv    376   data     unit_tag_pipe       killed
m73   rtl/hs_data_bank.sv     225   control  unit_data           killed
m74   rtl/hs_mshr_file.sv     465   data     unit_mshr           equivalent
m75   rtl/hs_mshr_file.sv     551   control  unit_mshr           killed
m76   rtl/hs_mshr_file.sv     800   control  unit_mshr           killed
m77   rtl/hs_mshr_targets.sv  118   data     unit_mshr           killed
m80   rtl/hs_mshr_replay.sv   287   control  unit_mshr           killed
m81   rtl/hs_mshr_replay.sv   299   data     unit_mshr           killed
m82   rtl/hs_mshr_replay.sv   301   control  unit_mshr           killed
m83   rtl/hs_tag_queue.sv     165   control  unit_tag_pipe       killed
m84   rtl/hs_rr_arb.sv        32    data     unit_mshr           killed
m85   rtl/hs_rr_arb.sv        45    control  unit_mshr           killed
m86   rtl/hs_tag_queue.sv     271   control  unit_tag_pipe       killed
m87   rtl/hs_tag_queue.sv     460   control  unit_tag_pipe       killed
m88   rtl/hs_tag_queue.sv     497   data     unit_tag_pipe       killed
m90   rtl/hs_data_queue.sv    98    data     unit_data           killed
m91   rtl/hs_data_queue.sv    110   control  unit_data           killed
m92   rtl/hs_data_queue.sv    220   control  unit_data           killed
m93   rtl/hs_regs.sv          593   data     unit_regs           killed
m94   rtl/hs_regs.sv          620   data     unit_regs           killed
m95   rtl/hs_regs.sv          873   control  unit_regs           killed
m96   rtl/hs_tag_select.sv    362   control  maint_flush_random  killed
m97   rtl/hs_tag_select.sv    481   data     starve_flush_read   killed
m98   rtl/hs_evict_wbb.sv     169   control  random              killed
m99   rtl/hs_evict_wbb.sv     380   data     random              killed
m100  rtl/hs_tag_issue.sv     67    control  unit_tag_pipe       killed
m101  rtl/hs_tag_queue.sv     229   data     unit_tag_pipe       killed
m102  rtl/hs_tag_queue.sv     255   control  unit_tag_pipe       killed
m103  rtl/hs_tag_queue.sv     501   data     unit_tag_pipe       killed
m104  rtl/hs_tag_queue.sv     502   control  unit_tag_pipe       killed
m105  rtl/hs_regs.sv          125   control  unit_regs           equivalent
m106  rtl/hs_tag_issue.sv     84    control  unit_tag_pipe       killed
m107  rtl/hs_tag_issue.sv     85    data     unit_tag_pipe       killed
m108  rtl/hs_tag_issue.sv     86    control  slot_priority       killed
m109  rtl/hs_tag_issue.sv     87    data     slot_priority       killed
m110  rtl/hs_tag_issue.sv     119   data     unit_tag_pipe       killed
====  ======================  ====  =======  ==================  ==========

The kills of m11 (before it left) and m38 came from the testbenches' own
progress checks, which count as kills. Two of the new rows survived their
first run. m39 stops a write replay from taking the issue slot left beside
the other bank's prediction, so a queued request passes it there, which
breaks the rule that replays go ahead of new requests but changes no data.
The tag bank now asserts that rule (``write_replay_first``), and the row now
names the random test, which catches it through that assertion. m49 leaves a cleaned line dirty. The
line-by-line maintenance test never evicts a line after cleaning it, so the
row now names ``maint_random``, where the model sees the stale dirty bit at a
later eviction. The miss-path unit test
(``unit_mshr``) was written for the survivors of the first run: it kills m06,
the fill arbiter that stops alternating, by bounding how long a waiting fill
source can be passed over, and m07, the writeback that is never released, by
holding AWREADY low while a line is evicted twice.

The two waived rows:

* m23 changes the reset value of ``train_q`` in ``hs_sampler`` from 0 to 1.
  The register loads ``payload_rd`` on the first clock edge after reset, so
  the sampler's update outputs differ only before that edge. The prediction
  engine, the sampler's only user, takes those outputs only when its own
  ``sample_train_q`` is set, and that register is reset, so the change is
  invisible at the engine's ports. This has not been proved with a tool.
* m29 changes the reset value of the bank priority in ``hs_tag_issue``. It
  only picks which bank takes the first contest after reset that the turn
  decides, an order the specification leaves free, and every later contest
  that the turn decides alternates.
