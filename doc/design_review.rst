Halstead-LLC design review
==========================

The plan was reviewed before design work by reviewers who had no part in it
and who saw only the requirements and the plan. They worked concrete cases
through it (operations meeting on the same state, full queues, errors and
resets in mid-operation) and recomputed its budgets. Every finding below was
shown with a failing case, and the plan was changed as the fix column says.
A second review of the revised plan raised six more cases, listed after the
first table. The registered replay port, which changed the architecture of
the MSHR file, was reviewed the same way before its RTL was written, and
its findings close the document.

"Covered by" names the test or run that covers a finding. A top-level test
is named as in ``dv/tests.list``, a unit test by its folder under
``dv/unit``, a proof by its job and task in ``make formal``, and a release
run by its make target. "Planned" marks a test or run that does not exist
yet. Naming a test here says that it targets the case, not that it passes.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Read Y to line L misses and commits in cycle c. Access X to L, queued
       behind it, issues in cycle c while its registered MSHR and WBB search
       still shows nothing, and hits the new tag before the fill (or a write
       lands before the fill and is overwritten). The same stale search can
       append to an MSHR that has just freed, or let a read pass a fresh
       write-around.
     - high
     - The same-set hold covers lookup to commit, and no issue check lets an
       access issue early: the registered searches are corrected with the
       commit stage's allocations and the tables' frees. The end of a
       write-around or an outstanding write, and the free of an MSHR, are
       seen one cycle late, so such an access can issue a cycle later than a
       full search would allow. An append also needs its MSHR's valid bit of
       the issue cycle, so it never goes to an MSHR that freed in the cycle
       before.
     - ``same_line``, ``seq_fill_write``, ``seq_bypass_write``,
       ``seq_around_read``, ``seq_wb_aw``, ``seq_wb_w``;
       ``dv/unit/tag_pipe`` (issue checks against the tables); pipeline
       model (``model/hs_line_pipe.m``), which also checks every append to a
       target list against the live MSHRs and finds the append to an MSHR
       freeing in the same cycle when the free ignores the append
   * - 2
     - R1 to L is bypassed and R2, R3 merge onto its MSHR. Replaying R2 as a
       new operation either loops onto the same MSHR or allocates a second
       MSHR for L. An error fill's invalidate and set/way maintenance on a
       pending way meet the same loop.
     - high
     - An MSHR never frees while it has targets. After a fill that allocated
       nothing its oldest target becomes the primary and re-arms the same
       MSHR. An error fill completes its targets with SLVERR and issues a
       tag-checked invalidate of its own way. Set/way maintenance on a
       pending way waits at issue.
     - both protocol models (``model/hs_line_msg.m``,
       ``model/hs_line_pipe.m``: bypassed and failed fills with merged
       targets, re-arms, one MSHR per line, no deadlock);
       ``merge_bypass``, ``merge_bypass_once``, ``merge_fill_error``,
       ``merge_error_race``, ``merge_rearm``, ``merge_rearm_race``; the MSHR
       proofs with merged targets (``mshr.prove``, ``mshr.bound``)
   * - 3
     - Dirty V goes to WBB entry 3 (AWID 3), is forwarded back, dirtied and
       evicted again to entry 7 (AWID 7). Memory completes 7 before 3 and
       keeps the older data. A read matching both entries may forward the
       stale one.
     - high
     - An entry sends its AW only when no older write of its line is
       outstanding, and a forward takes the newest matching entry.
     - ``writeback_race``; message model (``model/hs_line_msg.m``)
   * - 4
     - An atomic hit commits in cycle c and a full-line write to the same
       line in c + 4. The atomic's write-back, after read, ECC and ALU, lands
       behind the write and overwrites it. Two partial writes race the same
       way, and an 8-byte write overwrites the rest of its row because the
       macros have no write mask.
     - high
     - Every write smaller than a row, every atomic and every scrub is one
       bank read-modify-write with no other access to the row in between.
     - ``partial_writes``, ``atomic_then_write``
   * - 5
     - A read matches WBB entry E as E's B returns. E retires, is reused for
       victim U, and the forward reads U's data into the line tagged V.
     - high
     - A match at issue pins the entry until the forward has read both
       beats, and a data entry frees only after its W is sent and no forward
       is pending.
     - ``forward_race``, ``seq_wb_w``
   * - 6
     - A correctable data error queues a scrub carrying the corrected row. A
       later write to the row, or a refill of the way, completes first, and
       the scrub then restores the old data with good check bits and no log
       entry.
     - high
     - A scrub is a bank read-modify-write of the row's current contents. A
       read-modify-write that meets a double-bit error writes nothing and
       answers SLVERR.
     - ``dv/unit/data`` (ECC injection)
   * - 7
     - A steal from policy L (9 sets) is pending when software re-seeds with
       L = 8, and the next commit in a leader set of L leaves it at 7. Counts
       that sum above the number of sets leave the map and the counts
       disagreeing, and a steal from a policy with no sets left never
       executes, which stops stealing for good.
     - medium
     - A re-seed or a write of the minimum clears the pending steal and all
       scores. A steal re-checks the minimum when it executes. The walk
       places counts in policy order until the sets run out, and the live
       counts are what it placed. Reset counts and minimum are build
       parameters.
     - ``dv/unit/repl`` (walk clamping); ``steal_reseed`` (re-seeds and
       minimum writes at extreme counts under traffic); ``steal.prove``
       (leader counts and minimum with re-seeds and minimum writes at any
       time)
   * - 8
     - A policy register write drains only the tag pipeline. Training still
       queued for the last K commits then runs with the new θ, t_revive, F or
       A, so counters depend on timing and the model cannot agree.
     - medium
     - The drain also empties the sampler and training queues before the
       write takes effect.
     - ``reprogram``; ``dv/unit/engine`` (drains); ``dv/unit/regs``
       (shadow, drain and epoch)
   * - 9
     - With every hashed feature set to insert, burst or lastmiss, 13 of the
       17 terms depend on the tag compare, so the adder tree starts after
       check and y\ :sub:`out` arrives too late for bypass, insertion and the
       reuse bits.
     - high
     - By the end of check the engine has a base sum and one partial sum per
       value of each lookup-dependent feature. Decide selects and adds three.
       If that does not fit, the pipeline gets one more stage.
     - ``dv/unit/engine`` and ``desc_lookup`` (all lookup-dependent
       descriptors); ``make synth`` for timing at the full size, where the
       tag pipeline meets, and ``make synth-unit UNIT=hs_tag_pipe``, where
       the path from the partial sums into the decide stage misses (README,
       known issues)
   * - 10
     - A WBB entry held from commit to memory's B (about 111 cycles), with
       AWID = WBB index, limits dirty-victim streaming to 16 / 111 = 0.14
       lines per cycle, 29% of the manager port.
     - high
     - The data entry frees once W is sent. The line moves to a 64-entry
       OWT, indexed by AWID, until B, and accesses to it wait at issue.
     - ``fig_stream_dirty``
   * - 11
     - A line read as two 32-byte requests takes two 64-byte read slots, so
       64 slots carry only 0.27 lines per cycle. A FIFO bank queue held by
       the same-set rule adds a five-cycle period per line.
     - medium
     - The RDB has 160 rows of 32 bytes and a read takes one per line half,
       which covers the lines of all 64 MSHRs and both bank queues. The bank
       arbiter issues the oldest eligible request, and the second half of a
       line is appended to its first half's MSHR, so the queues hold 16
       requests each. Every line then takes the prediction slot twice, and
       a bank whose lookup slot closes in the next cycle gets the slot
       first, so that the other bank uses the closed cycle.
     - ``fig_stream32``
   * - 12
     - Hashed tables in flip-flops are 4 x 10 x 256 x 6 = 61,440 flops with
       two 256:1 read ports each, about 200,000 cells, too large for
       ``make pnr`` with the full predictor.
     - medium
     - Each hashed table is one 64 x 25 macro of four counters a row, with
       the lookup-dependent bit at index bit 0. Training read-modify-writes
       share the port with predictions.
     - ``make pnr-synth`` (cell and macro count of the 256-set build)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 12 16

   * - #
     - Failing case
     - Severity
     - Fix
     - Status
     - Covered by
   * - S1
     - A younger write-around of line L reaches memory before an older
       writeback of L, because the two have different AWIDs and memory
       reorders them. Memory ends with the older data.
     - high
     - A WBB entry sends its AW only when no older write of the same line
       remains in the WBB (sent or not) or in the OWT.
     - built
     - ``writearound_order``; the message model in ``make model``, which
       checks that two writes of a line reach memory in commit order, and
       which finds this case with the rule weakened to the OWT alone (a run
       by hand, ``doc/models.rst``)
   * - S2
     - An uncorrectable tag error makes a way match the wrong address, so a
       read returns stale data, and its eviction writes a dirty line to the
       wrong address.
     - high
     - Log it and keep the stored code. The way never matches, is never a
       victim and is never written back until an invalidate by set and way clears it. An
       access to the set that hits no other way gets SLVERR and allocates
       nothing.
     - built
     - ``dv/unit/tag_pipe`` (tag error injection); ``ecc_tag_ue``
   * - S3
     - A request merges onto an MSHR after its fill has failed. The targets
       present at the error complete, the MSHR frees at its invalidate, and
       the late target is never completed.
     - high
     - When the invalidate commits, targets appended since the error are
       replayed as after a fill that allocated nothing, and the MSHR frees
       only if there are none.
     - built
     - ``merge_fill_error``, ``merge_error_race``
   * - S4
     - A clean or flush reports completion while an earlier eviction of a
       covered line is still in the WBB or OWT, so software sees the
       operation done before the data is in memory.
     - high
     - A clean or flush completes only when every writeback it covers,
       earlier evictions in the WBB or OWT included, has its B response.
       The engine tracks each covered writeback by WBB index and, from its
       AW on, by OWT index.
     - built
     - ``maint_backpressure``, ``maint_flush_drain``, ``maint_lines``
   * - S5
     - A configuration drain waits for pending training, but the K delay
       keeps updates pending until K more predicted commits, which the drain
       never lets issue, so the drain hangs or the model applies updates
       under the wrong epoch.
     - medium
     - A drain applies every pending update in commit order before the new
       epoch's first prediction, overriding K. The model does the same.
     - built
     - ``reprogram``; ``dv/unit/engine`` (drains)
   * - S6
     - Reads merged onto a bypassed fill each become the primary in turn and
       fetch the same line again, one memory read per target.
     - medium
     - After a fill that allocated nothing, the merged reads ahead of the
       first write or atomic are served from that fill's data and committed
       in order. Only the remaining targets re-arm the MSHR.
     - built
     - ``merge_bypass``, ``merge_bypass_once``

Replay port review
------------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 12 16

   * - #
     - Failing case
     - Severity
     - Fix
     - Status
     - Covered by
   * - P1
     - MSHR 5 waits on line L, whose write holds OWT entry 9. The B for
       AWID 9 is taken in the cycle that entry 9 is given to a write of line
       K. Its valid bit never falls and its line reads K, so MSHR 5 is never
       released.
     - high
     - An OWT entry is offered no earlier than the second cycle after its
       B, because the offer is registered from the valid bits, so the fall
       and the retired line are always seen. The specification states it,
       and the offer register's free check and the OWT's allocation check
       assert it.
     - built
     - ``dv/unit/mshr`` (give-way phase, and every replay held by a write
       reported waiting in the random phases); ``replay_giveway``,
       ``merge_around``, ``giveway_b_cycle`` (the model's case at the top
       level, which does not reach the collision itself, see the
       models document)
   * - P2
     - After a failed fill with a way, a target appended after the first
       beat is sent ahead of the invalidate and hits the half-written way.
       After a partial-write miss that allocated, an appended read is sent
       ahead of the write's primary replay and misses its bytes.
     - high
     - The specification gives the whole order with the state that makes
       each kind due: primary replay, served reads, error completions,
       invalidate, replays into the way, re-arm.
     - built
     - ``dv/unit/mshr`` (error and merging phases); ``merge_fill_error``,
       ``merge_error_race``, ``fill_error``
   * - P3
     - A re-arm commits a miss and fetches again while a write is still
       listed. With nothing in flight the MSHR looks eligible, and the
       write replays into a way that the fill then overwrites, or sends a
       second AR with the same ID.
     - high
     - The request bit is defined: clear while a fetch or a fill is
       outstanding and while a re-arm or an invalidate is between its pick
       and its commit.
     - built
     - ``dv/unit/mshr`` (re-arms that fetch again); ``merge_rearm``,
       ``merge_rearm_race``
   * - P4
     - A predicted replay of bank 0 loses the prediction slot to bank 1 in
       every cycle and holds every MSHR's replays. With the WBB full and
       bank 0 holding no reserved index, a bank-0 replay holds bank 1's
       replays for the whole stall.
     - medium
     - A predicted replay takes the prediction slot ahead of the other bank,
       as the issue stage already does, and the specification now says so.
       The WBB case is left as it is: during such a stall each bank can
       issue one more access with the index it holds, so the other bank
       loses at most one replay per stall, and the stall ends when memory
       takes writes.
     - built
     - ``fig_stream_dirty``, ``random_pressure``
   * - P5
     - The claim of one replay per cycle across MSHRs ignores the same-set
       hold. Two MSHRs on two sets issue 2 replays in 5 cycles.
     - medium
     - The specification gives about min(k, 5) replays in five cycles for k
       MSHRs on k sets, and the port's own rate with the same-set hold
       lifted, which the unit test measures.
     - built
     - ``dv/unit/mshr`` (port phase)
   * - P6
     - "Each stage holds while the one after it is full" read literally
       halves the port, and one register had two names.
     - low
     - A register takes a new entry when it is empty or its entry moves on;
       the three registers are named once.
     - built
     - ``dv/unit/mshr`` (port phase)
   * - P7
     - The pipeline model issues replays straight from the MSHR, so it
       cannot find faults of the port's pick, drop and release rules.
     - medium
     - The pipeline model has the port's three registers, the counts in
       flight, the registered request bits and giving way with its
       registered release, and checks the order and kind of every replay.
       With the OWT offer taken in the cycle of its B it finds case P1.
       Dropping several targets of a waiting MSHR needs five requests, which
       no run reaches.
     - done
     - pipeline model (``model/hs_line_pipe.m``, ``make model``);
       ``dv/unit/mshr``; ``replay_pick_slot`` and ``giveway_b_cycle`` for
       the model's two cases

Later changes
-------------

A change to the architecture after the reviews is listed here with the case
that it had to survive. Row L1 was worked through by the designer. Rows L2
to L6 are the findings of a review of the registered maintenance offer by a
reviewer who read only the specification and the change. Row L7 was found by
a bounded run of the bank queue proof. Rows L8 and L9, the replay's kept
hazard entries and the queue's OWT flag cleared by the B response, were
worked through by the designer and have had no review of their own. Rows
L10 to L14 are the findings of a review of the tag pipeline's issue rules,
row L7's among them, and of the registered maintenance offer, by a reviewer
who read only the specification, the interface and this document. Each was
checked against the RTL before it was fixed. L10 was already the RTL's
behaviour, and its fix is the text. L11 to L13 were in the RTL, found by
reading it, and L11 also by the pass check of ``dv/unit/tag_pipe`` run
against the RTL before the fix. L12 and the set and way case of L13 were
fixed later, and L14's fix is in the budgets and the proof, with the wait
at the port counted by hand. Rows L15 to L17 were found by reading the RTL
against the specification and have had no review of their own. L15 was
reproduced by a top-level test before it was fixed.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 12 16

   * - #
     - Failing case
     - Severity
     - Fix
     - Status
     - Covered by
   * - L1
     - The maintenance operation and its MSHR, WBB and OWT searches are
       registered a cycle before issue, to take the engine's line search off
       the issue path. The commit
       of that cycle allocates an MSHR for line L, or the AW of a WBB entry of
       L goes out, and a clean of L issues in the next cycle over the pending
       fill or write because the registered search did not see it.
     - high
     - The registered searches take in the bank's allocations and the
       memory port's AW of the cycle in which they are made, and the issue
       masks them with the tables' valid bits of its own cycle. An assertion
       checks the result against the engine's hold in every cycle.
     - built
     - ``maint_lines``, ``maint_random``, ``maint_turns``,
       ``maint_flush_random``, ``fig_flush``
   * - L2
     - The text registered the offer once. A clean of L waits behind the
       same-set rule while a partial write of L commits a miss and takes an
       MSHR. Registered bits that are never reloaded let the clean issue over
       the pending fill, and a flush operation likewise over a pending way.
     - high
     - The specification now says that the offer and its searches are loaded
       again in every cycle that the operation waits, which is what the RTL
       does. The assertion ``maint_hold_covers`` checks in every cycle that
       the registered hold covers the engine's own, which it may outlast by
       a cycle at a free and which also holds for a dirty victim of the
       line in the WBB.
     - built
     - ``maint_random``, ``maint_turns``, ``maint_flush_random``
   * - L3
     - The flush text claimed that write bandwidth bounds a flush. With few
       dirty lines, one operation every other cycle per bank bounds it
       instead, so a clean 256-set slice takes at least 4,096 cycles.
     - medium
     - The specification gives the bound as the larger of the number of
       lines and twice the number of dirty lines. No figure is set for a
       flush of a clean cache.
     - text fixed
     - ``fig_flush`` (4,096 dirty lines)
   * - L4
     - Registering the same-set, WBB index or drain rule would let an
       operation issue beside a read of its set, on a used reservation, or
       in a drain.
     - high
     - Only the three searches are registered, and the other rules are
       applied at issue. The text and row L1 now say so.
     - built
     - ``maint_offer_read``, ``maint_offer_wbb``, ``maint_offer_drain``;
       ``maint_flush_drain`` and ``maint_backpressure`` run drains and a full
       WBB beside maintenance
   * - L5
     - A re-arm that takes way 3 in the registering cycle is not seen by a
       set and way operation on that way.
     - high
     - Re-arms are MSHR allocations with their way in the fold. The text
       now says so.
     - built
     - ``maint_offer_rearm``; the assertion ``maint_hold_covers`` in every
       top-level test
   * - L6
     - Read as the AW handshake, the folded event misses a write-around that
       takes an OWT entry while AWREADY is low.
     - medium
     - The text names the event: an OWT entry given to a WBB entry of the
       line, when the entry enters the AW queue.
     - built
     - ``maint_offer_around``; the assertion ``maint_hold_covers`` in every
       top-level test
   * - L7
     - Bank 1 takes the prediction slot in every cycle it has priority. Read
       X waits in bank 0, which issues a younger write to X's set (or to
       another set, whose tag write closes the lookup slot) whenever it
       loses the slot. The hold ends in a cycle where bank 1 has priority
       again, so a stream of such writes keeps X out for as long as it lasts.
     - high
     - In a cycle in which the other bank takes the prediction slot, a bank
       issues an unpredicted lookup only when it is the oldest eligible entry
       of its queue, and otherwise its oldest eligible append. The
       specification states the rule, and the queue asserts it
       (``np_no_pass``).
     - built
     - ``queue_starve`` (6 of its 76 rounds over its limit before the fix,
       none after); a bounded run of the ``queue`` task that
       ``formal/tag.sby`` had then, to 16 cycles; the queue budget's
       assertions in every top-level test
   * - L8
     - The replay's WBB and OWT entries are searched when the replay register
       loads, a cycle before the tag pipeline checks them. A write-around of
       the line whose AW goes out in that cycle takes an OWT entry that the
       search does not see, and a dirty victim of the line allocated by a
       commit of that cycle is not valid yet, so the replay would pass the
       write or miss its pin. An OWT entry that retires while the replay
       waits at the port would hold it for a write that is gone.
     - high
     - The kept entries add the OWT entry of an AW given to one of their WBB
       entries and a WBB allocation for their line, as the queue flags do,
       and drop entries whose valid bit has fallen. The tag pipeline masks
       them with the valid bits of the checking cycle. The MSHR file and the
       tag pipeline assert that the masked entries equal a full search
       (``replay_wbb_exact``, ``replay_owt_exact``).
     - built
     - the two assertions in ``dv/unit/mshr`` and every top-level test;
       ``dv/unit/mshr`` (write-around replay phase, where a replay written
       around commits as the next target loads, and the stand-in holds
       replays by the kept entries); ``replay_giveway``,
       ``giveway_b_cycle``, ``merge_around``
   * - L9
     - The queue's OWT flag is cleared by the B that retires its entry rather
       than masked with the OWT's valid bits at issue. A request to line L
       pushed in the cycle of the B of L's only write finds the entry still
       valid, keeps the flag after the entry has gone and waits until that
       OWT index is used and retired again, for good if no other write
       comes.
     - high
     - The search at push leaves out the entry whose B arrives in that
       cycle, as the OWT's own search for new WBB entries does. The queue
       asserts that its flag equals a full search of the OWT
       (``owt_flag_exact``) and that a retired entry was valid
       (``retire_valid_owt``).
     - built
     - the two assertions in ``dv/unit/tag_pipe`` and every top-level test;
       ``writeback_race``, ``seq_around_read``
   * - L10
     - The text left the choice of bank for the one prediction slot free,
       while the queue budget and the argument of row L7 need it fair. A
       choice that favoured one bank, or one made from the unpredicted
       candidates, could give the slot to bank 1 in every cycle.
     - medium
     - None in the RTL, which puts a predicted replay first, then a bank
       passed over in the cycle before, and otherwise decides from registers,
       looking only at the predicted valids and the replay. The
       specification now states that rule, and ``hs_tag_issue``
       asserts that a bank offering a predicted candidate in two cycles
       running, with no predicted replay in the other bank, is granted in one
       of them (``pred_slot_fair``).
     - text fixed
     - ``pred_slot_fair`` in ``dv/unit/tag_pipe`` and every top-level test;
       ``queue_starve``
   * - L11
     - Read X of bank 0 lacks its MSHR reservation while a younger full-line
       write hit to X's set issues and holds the set for 4 cycles. The
       reservation arrives while the set is held, and a younger read of an
       uncached partition to another set takes it. When the set frees, X
       lacks the reservation again. With one MSHR cycling at a latency that
       is a multiple of 5 and a steady supply of such requests, X waits for
       as long as they come. Data queue credits do the same.
     - high
     - A line-free queue entry counts the younger lookups that pass it, and
       after ``QUEUE_PASS_LIMIT`` (4) no younger lookup of its queue issues
       until it has issued. Appends still pass. The queue asserts it
       (``starved_not_passed``). The bank queue budget no longer needs the
       reservations and credits to be held, and adds their wait
       W\ :sub:`Q` to the queue budget, now 159 cycles.
     - built
     - ``dv/unit/tag_pipe`` checks the limit on every lookup against its own
       queue model, and each queue slot's pass count against its own count
       (seeds 1 to 3 fail the limit on the RTL before the fix, with requests
       passed 5 and 6 times); ``starved_not_passed`` in every top-level test;
       the figure tests, whose figures did not change; ``queue_starve``
       (worst round 88 cycles against its limit of 183, 122 before);
       ``starve_set_hold``, the review's case at the top level
   * - L12
     - A full flush walks bank 0 in the cycles in which bank 1 has priority
       for the prediction slot. Each of its invalidates closes bank 0's
       lookup slot three cycles later, when bank 0 has priority, and in the
       other cycles bank 1 takes the slot. Read X of bank 0 is never
       eligible when the alternation gives the queue its turn, so it waits
       for the whole walk, about 32,768 cycles in the full build.
     - medium
     - Each bank counts the maintenance operations that issue while its
       queue has an eligible lookup, and after ``MAINT_PASS_LIMIT`` (8) of
       them with no lookup of the queue in between, no maintenance issues
       until one has. The specification states the rule, and the tag bank
       asserts it (``maint_pass_in_limit``, ``maint_yields``). Two rules
       were tried first and taken out. A hold of maintenance in every cycle
       in which the other bank took the prediction slot and the queue had an
       eligible read or atomic made ``maint_flush_random`` run past its
       200,000 cycles, and a queue's turn that stood from any cycle in which
       it had a candidate and did not issue made the first flush of
       ``maint_flush_drain`` end at cycle 51,495 against 43,500. A limit of
       4 passes gave X at most 37 cycles but slowed the first flush under
       traffic by 2.3% to 3.7%, where 8 slows it by 1.7% to 1.9%.
     - built
     - ``starve_flush_read`` (X answered at most 51 cycles after its AR
       handshake against its limit of 100 at all 8 offsets, where before the
       fix none was answered within 400 cycles); the two assertions in every
       top-level test; ``fig_flush`` (8,235 cycles before and after);
       ``maint_flush_random`` and ``maint_flush_drain``, whose flushes at
       seeds 1 and 2 took 0.4% less to 1.9% more from START to done than
       before, the first flush of each the most (43,572 cycles against
       42,855 and 43,475 against 42,659 at seed 1). The flush times were
       printed by a copy of the testbench with one added line.
   * - L13
     - With partition 1 uncached, read R0 of line L allocates an MSHR with no
       way. The requester keeps 8 partial writes of L outstanding and sends
       a new one whenever one gets its B. Each is appended, re-arms the MSHR
       and is written around, and new ones are appended during every wait,
       so the list never empties. A clean or invalidate by address of L
       waits on hold rule 3 for ever, and ``MAINT_STATUS.BUSY`` never falls.
       A set and way operation on a way whose MSHR keeps taking appends
       waits the same way.
     - medium
     - While a maintenance operation by address waits for its line's MSHR,
       that MSHR takes no appends. Requests of the line wait in the queue
       and issue as lookups once the MSHR frees. The queue asserts that no
       append goes to a stopped MSHR (``append_not_stopped``). The same stop
       at once for an operation by set and way changed the order that
       ``maint_offer_rearm`` checks: in 3 of its 22 rounds a read merged
       behind A waited in the queue and fetched L again after an invalidate,
       and the test's fill check, which takes the last fetch of L, failed.
       The specification allows that order, but the stop now starts only
       once the MSHR holding the way has taken ``MSHR_TARGETS`` appends
       during the wait, so short waits keep their merges and the test passes
       as it was. The tag bank asserts the count's limit
       (``way_appends_in_limit``).
     - built
     - ``append_not_stopped`` in every top-level test; ``maint_lines``,
       ``maint_random`` and ``maint_flush_random``; ``starve_maint_clean``
       and ``starve_maint_inval``, the review's case at the top level;
       ``starve_maint_way``, a clean and invalidate by set and way of the
       way of an MSHR that re-arms after every failed fetch while 8 writes
       of its line stay outstanding (done 66 cycles after its START). That
       test passes without the set and way stop as well, because a failed
       fill frees the way at its ``OP_FILL_INVAL`` and the operation issues
       there, and a list whose fill succeeds replays back to back ahead of
       appends and frees. The stop is needed only while the replays wait
       for a WBB index or a data queue credit and appends refill the list.
       A run of ``starve_maint_way`` with a print added to a copy of the
       RTL counted no append during the wait. ``release_way_stop`` reaches
       the stop: a clean and invalidate by set and way waits while the
       way's MSHR takes appends, and in 3 of its 6 rounds the eighth append
       is followed by 9 to 10 reads of the line that are held back. From the
       ports a read held by the stop cannot be told from one held by a full
       list, so the test checks the limit of 8 appends and the data, and
       ``way_appends_in_limit`` checks the count.
   * - L14
     - The MSHR round budget R counts one cycle for each replay through the
       replay port, and the MSHR proof takes every replay in the cycle it is
       offered. In the slice a replay in the replay register waits for hold
       rules 2, 5 and 7. A partial-write primary whose fill completes in
       cycle f could issue its replay in f+3, but a queued full-line write
       hit to another line of its set issues in f+2 and holds the set, so the
       replay issues in f+7. With the 4-cycle set hold alone R becomes 64
       and T\ :sub:`M` at least 208 cycles on the proof build's old figures.
     - medium
     - The specification now bounds a replay's wait in the replay register
       by W\ :sub:`R` = 221 cycles at the proof build (the set hold, a data
       queue credit, a WBB index and closed lookup slots, with the
       prediction engine ready), lets each pass through the port wait
       P = (NUM_MSHRS + 6) W\ :sub:`R`, and counts P in the round and in
       giving way, and lets the fetch and fill-operation handshakes wait
       A\ :sub:`F` = 1 cycle, so T\ :sub:`M` = 13,718 and T\ :sub:`T` =
       9,069. The MSHR step budgets are proved with replays held for any
       number of cycles, with a pass budget of 22 cycles in which the replay
       register is not held, and the slice testbench's bound uses the new
       budgets. W\ :sub:`R` is counted by hand, and the earlier pass budget
       of 20 cycles is checked only to 30 cycles.
     - text fixed, proved in part
     - ``mshr.ages``, ``mshr.steps`` and ``mshr.prove`` with replays held,
       ``mshr.holds`` (bounded, 30 cycles), ``mshr.cover`` (``held_replay_reached``); the
       composed bound in every top-level test
   * - L15
     - A merged read of set S in bank 0 waits in the replay register while
       bank 1's reads of sampled sets keep the prediction engine at its
       limit. A full-line write to another line of S issues in each cycle in
       which S is free and the engine is not ready, and holds S again, so
       writes in step with the engine's busy cycles can keep the replay
       waiting for as long as they come. An invalidate
       by set and way of S can take S the same way while the replay waits
       for a WBB index or a credit. W\ :sub:`R` had taken the engine as
       ready and missed both.
     - high
     - While a replay of the bank that is not giving way is in the
       register, no maintenance operation of its set issues, and while a
       predicted one waits and the engine is not ready, the bank's queue
       issues appends only. The tag bank asserts both
       (``replay_set_kept``, ``replay_engine_kept``). The specification
       states the rules and what a not-ready engine adds to
       W\ :sub:`R`, which it does not bound.
     - built
     - ``replay_wait_engine`` (56 lookups of a waiting replay's set and a
       longest wait of 55 cycles before the fix, none and 7 cycles after);
       the two assertions in every top-level test
   * - L16
     - The tag pipeline reported a replay as waiting from its kept WBB and
       OWT entries, which hold an entry for one cycle after its valid bit
       falls. A replay whose only write left its table in the cycle before
       was dropped, marked waiting and released again, one more pass
       through the replay port than the MSHR proof counts, because its
       harness reports a replay only while a write of its line is
       outstanding.
     - medium
     - The report masks the kept entries with the tables' valid bits, and
       the issue check still takes them as they are. The replay waits one
       cycle at the port instead, inside W\ :sub:`R`. The tag pipeline
       asserts that the report equals a full search
       (``replay_wait_exact``).
     - built
     - ``replay_wait_exact`` in every top-level test. Added to a copy of
       the RTL before the fix, it failed once in ``giveway_b_cycle``, where
       C gave way in 6 of 16 cases, against 5 after the fix;
       ``replay_giveway``, ``replay_b_edge``
   * - L17
     - An entry that has been passed ``QUEUE_PASS_LIMIT`` times keeps its
       guard on younger lookups while only a write-around holds its line,
       until the write-around's AW goes out. The simulation bind of the
       bank queue budget did not leave that case out, and the
       specification's conditions for T\ :sub:`Q` did not name it.
     - low
     - The specification lists the conditions of T\ :sub:`Q`, that case
       among them, and the bind leaves out the same cases, with the
       entry's own write-around taken from its kept entries.
     - text fixed
     - the queue budget's assertions in every top-level test
