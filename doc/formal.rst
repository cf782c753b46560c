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
     - ``hs_fv_tag`` (``rows`` task, without the MSHR file)
     - smtbmc (Yices), k-induction, depth 2
     - proved for every reachable state, with the MSHR file's outputs free
   * - No two MSHRs hold one line, no allocation is made for a line that an
       MSHR holds, and the two banks never allocate one line in one cycle
     - ``hs_fv_tag``
     - abc bmc3
     - bounded, 15 cycles, with the real MSHR file (see `Not proved`_
       for why the induction below stands in for a deeper run)
   * - A new MSHR is allocated only for a line that no MSHR holds, a re-arm
       commits into its own MSHR while that MSHR still holds its line, the
       two banks never allocate one line in one cycle, and so no two MSHRs
       hold one line, given the MSHR file's guarantees to the pipeline
     - ``hs_fv_tag`` (``lines`` task, without the MSHR file)
     - smtbmc (Bitwuzla), k-induction, depth 2, with helper invariants and
       the queues' selections cut to values that keep their proved rule
     - proved for every reachable state, with the MSHR file's guarantees
       and the queue selection rule assumed
   * - Each selection of a bank queue names at most one entry and only one
       that is ready, and names the oldest ready entry whenever one is
       ready (the unpredicted lookup that goes ahead of the appends may name
       none). The age matrix is a strict order over the valid entries
     - ``hs_fv_queue_order`` (``hs_tag_queue`` alone, every input free)
     - smtbmc (Bitwuzla), k-induction, depth 2
     - proved for every input sequence
   * - No two MSHRs hold one line, given the tag pipeline's allocation rule
     - ``hs_fv_mshr``
     - smtbmc (Bitwuzla), k-induction, depth 8
     - proved
   * - A queued request that waits without a hazard of its line or a
       missing credit reaches issue within 159 cycles of its push
       (``queue_wait_bound``), because within 9 cycles either it or an older
       entry of its queue leaves (``queue_wait_gap``). The budget and its
       conditions are given below, under `Completion bound`_
     - ``hs_fv_tag`` (``queue0`` and ``queue1`` tasks with their
       ``_rules`` and ``_age`` parts, one bank each, without the MSHR file)
     - smtbmc (Bitwuzla), k-induction, depth 2, with helper invariants, in
       three parts that compose, and a directed bounded run of 27 cycles
       (``queue_case`` task, smtbmc with Yices)
     - proved for every reachable state in both banks, with the bank
       holding every reservation and credit (run by hand, not in ``make
       formal``). The directed run reaches the gap of 9
   * - Every operation that issues commits exactly 4 cycles later
       (``PIPE_STAGES - 1``) with the line it issued with, and nothing else
       commits
     - ``hs_fv_tag``
     - abc pdr (``prove`` task, which leaves out the other properties)
     - proved
   * - A merged replay always belongs to a target appended to its MSHR,
       and no MSHR frees while a target is listed or a re-arm is between its
       replay and its commit, with replays giving way
     - ``hs_fv_mshr``
     - smtbmc (Bitwuzla), k-induction, depth 8, with helper invariants
     - proved
   * - Every fetch is owed: a new MSHR fetches once, and a re-arm fetches
       only when its commit is good and it is a read, an atomic or a
       partial write that allocated
     - ``hs_fv_mshr``
     - smtbmc (Bitwuzla), k-induction, depth 8, with helper invariants
     - proved
   * - A followed target is replayed, served, failed or re-armed at most
       once and only from its own MSHR
     - ``hs_fv_mshr``
     - smtbmc (Bitwuzla), k-induction, depth 8, with helper invariants
     - proved
   * - Each step of a followed MSHR keeps its budget: a fetch is taken
       within 11 cycles of being owed, each fill beat comes within 28 cycles
       of the fetch or the beat before, a queued last beat reaches the data
       array within 6, and a pass through the replay port ends within 22
       cycles in which the replay register is not held, whatever the writes
       of the line, with replays held in the register for any number of
       cycles
     - ``hs_fv_mshr``
     - smtbmc (Bitwuzla), k-induction, depth 16 (``steps`` task), with
       helper invariants of the pass, the other helpers taken as proved
     - proved. The earlier pass budget of 20 such cycles, counted only once
       no write of the line is outstanding, is checked to 30 cycles from
       reset with holds of up to W\ :sub:`R` (``holds`` task, abc bmc3)
   * - While a pass runs, at most NUM_MSHRS + 5 = 9 replays of other MSHRs
       leave the replay register (``age_ends_step``), and the register is
       empty in at most 12 of its cycles (``age_bubbles_step``)
     - ``hs_fv_mshr``
     - smtbmc (Bitwuzla), k-induction, depth 16 (``steps`` task), as above
     - proved, with replays held for any number of cycles. The first count
       tried, NUM_MSHRS + 1, failed the bounded run in cycle 24
   * - Every appended target leaves its MSHR within 9,069 cycles
       (``TARGET_BOUND``, T\ :sub:`T`), and every MSHR frees within 13,718
       cycles (``FREE_BOUND``, T\ :sub:`M`) of its allocation or its last
       append, with every replay held in the replay register for up to
       W\ :sub:`R` = 221 cycles
     - ``hs_fv_mshr``
     - smtbmc (Bitwuzla), k-induction, depth 2 (``ages`` task), step budgets
       and helper invariants taken as proved
     - proved on the step budgets above, which are proved by induction
       (see `MSHR and target budgets`_)
   * - Every WBB allocation (dirty victim or write-around) sends at most one
       AW from its entry, and that AW leaves the manager port exactly once,
       with the victim's line, before its B
     - ``hs_fv_evict``
     - smtbmc (Yices), k-induction, depth 3 (``prove`` task)
     - proved
   * - The entry sends its AW before it is released
       (``writeback_issued_before_release``), so every allocation sends
       exactly one
     - ``hs_fv_evict``
     - smtbmc (Yices), k-induction, depth 3 (``prove`` task)
     - proved
   * - The OWT entry that an AW announces to the tag queues
       (``owt_alloc_*``) is free, its WBB entry is live, and from the next
       cycle the OWT entry holds that WBB entry's line
     - ``hs_fv_evict``
     - smtbmc (Yices), k-induction, depth 3 (``prove`` task)
     - proved
   * - Every WBB allocation gets its B within T\ :sub:`WB` = 80 cycles
       (``writeback_bound``). On the way, every OWT entry retires within
       T\ :sub:`OWT` = 16 cycles of its AW issue (``owt_bound``), and an
       entry that has its data and no older write of its line sends its AW
       within T\ :sub:`R` = 16 cycles (``ready_bound``)
     - ``hs_fv_evict``
     - smtbmc (Yices), k-induction, depth 18 (``bound`` task)
     - proved
   * - Every write's B leaves the port within 16 cycles
       (1 + (NUM_WSLOTS + 1) (U + 1), ``b_bound``) of the later of its
       response coming in and its same-ID predecessor's pick
     - ``hs_fv_ingress``
     - smtbmc (Yices), k-induction, depth 19
     - proved
   * - Every read's last R beat leaves the port within 3,844 cycles
       (1 + (U + 1) (1 + 256 (NUM_RDB_ROWS + 1)) with U = 2, ``r_bound``)
       of the later of its last RDB row write and its same-ID predecessor's
       pick
     - ``hs_fv_ingress_rd``
     - smtbmc (Yices), k-induction, depth 4 (``read_prove`` task)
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
four live MSHRs and a full target list in cycle 6, a fetch taken after
waiting a cycle in cycle 7, a fill operation taken after waiting a cycle in
cycle 9, a partial write's replay,
a merged replay into the filled way, an error completion and a replay that
gives way in cycle 13, the release of that MSHR when the write of its line
retires in cycle 14, a replay taken after waiting 2 cycles or more in the
replay register in cycle 15, a served read in cycle 16, and a re-arm's
commit and an invalidate after a failed fill in cycle 17. The eviction harness completes the writeback of a dirty victim and of a
write-around and holds two WBB entries of one line. The read harness
reaches a refused read streaming its SLVERR beats in cycle 5, a read whose
wait clears after its rows are written in cycle 7, and a last beat 12 cycles
or more after its read became ready in cycle 14. The leader harness reaches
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

``hs_fv_tag`` without the MSHR file (tasks ``rows``, ``lines``, ``queue0`` and ``queue1``)
   The same harness, built with ``HS_FV_BANKS``, leaves out the MSHR file and
   takes its outputs (valid bits, lines, full flags, way holds, reservations
   and the replay port) as free inputs. The request fields that only the
   data path and the predictor read (offset, read rows, write slot, PC) are
   tied to zero, so the queues keep no state for them.

   The ``lines`` task constrains those outputs by what the MSHR file
   guarantees the pipeline, and nothing more:

   * an MSHR becomes valid, or takes a new line, only in the cycle after a
     bank allocates it for a new miss, and then it is valid with that line.
     A re-arm's allocation leaves the line as it was;
   * a re-arm replay comes from a live MSHR and carries that MSHR's line, and
     the MSHR stays valid until the re-arm has committed;
   * an offered reservation is not valid and not held by an operation in
     flight, and the two banks are never offered the same one;
   * replay lines, like request lines, use at most 8 tags per set.

   The first follows from the file's next-state code, which writes the valid
   bit and the line only at an allocation. The reservation rule and the
   re-arm's MSHR staying valid are proved in ``mshr.prove``
   (``helper_offer_free``, ``helper_taken``, ``helper_offers_differ`` and
   ``mshr_free_empty``), and so is the rule that every replay, a re-arm
   among them, carries its MSHR's line (``helper_replay_line``). All four
   are checked in simulation (see `Properties in simulation`_).

   The ``lines`` task also cuts the four selections of each bank queue
   (``lookup_sel``, ``lookup_np_sel``, ``append_sel`` and ``first_np_sel``
   of ``hs_tag_queue``) to free values. It assumes of them only the rule
   that ``order.prove`` proves on a queue whose every input is free: each
   names at most one entry and only a ready one, and the first three name
   one whenever their ready mask is not empty. Whatever the RTL selects is
   among the values allowed, so the proof covers the RTL. With the
   selections cut, the age matrix reaches the properties only through the
   pass counters and the same-line flags, which need no order.

   Every helper of the ``lines`` task states a design rule and is proved
   with the properties. Each reads these signals (the queue's in
   ``u_select.u_queue``, the stages' in the bank, and the MSHR file's
   outputs as the pipeline sees them):

   .. list-table::
      :header-rows: 1
      :widths: 24 42 34

      * - Helper
        - Rule
        - Signals read
      * - ``helper_queue_same``
        - an entry's same-line flags name exactly the older valid entries of
          its line, and its same-set flags the valid entries of its set
        - ``valid_q``, ``older_q``, ``same_q``, ``same_set_q``, ``req_q``
      * - ``helper_queue_held``
        - an entry's stage hold flags name the stages (lookup to commit)
          that hold its set
        - ``held_q``, ``req_q``, ``busy_valid``, ``busy_set``
      * - ``helper_line_queue``
        - a queued request is a new access of its own bank within the run's
          tags, and it flags every live MSHR of its line
        - ``valid_q``, ``req_q``, ``mshr_vec_q``, MSHR valid bits and lines
      * - ``helper_line_stages``
        - an operation in lookup, check or decide is of its own bank within
          the run's tags, holds its own set, is a re-arm only as a replay,
          and took an MSHR reservation exactly when a new miss needs one. A
          commit record allocates with its own line, in its own set
        - ``valid_l_q``, ``valid_c_q``, ``valid_d_q``, ``op_l_q``,
          ``op_c_q``, ``op_d_q``, ``valid_m_q``, ``commit_m_q``
      * - ``helper_line_sets``
        - no two operations in a bank's pipeline hold one set
        - ``busy_valid``, ``busy_set``
      * - ``helper_line_free``
        - a new access in lookup, check or decide has no live MSHR of its
          line
        - the stage registers, MSHR valid bits and lines
      * - ``helper_line_rearm``
        - a re-arm in flight names an MSHR that holds its line
        - the stage registers, MSHR lines
      * - ``helper_maint_offer``
        - the issue stage's registered maintenance offer is the engine's
          current operation
        - ``u_select.maint_valid_q``, ``u_select.maint_q``
      * - ``helper_rsv_free``, ``helper_rsv_once``
        - a reservation held in flight (taken at issue, allocated or
          returned at commit) is held once and never by a valid MSHR
        - the stages' ``mshr_took`` and ``mshr_rsv``, the bank's allocation
          and return outputs, MSHR valid bits
      * - ``helper_alloc_released``
        - the reservation of last cycle's allocation is no longer held in
          flight
        - as above, and the harness's copy of last cycle's allocation

   The helpers that read the MSHR file's outputs (``helper_line_queue``,
   ``helper_line_free``, ``helper_line_rearm`` and ``helper_rsv_free``) and
   the four guarantees above are those that a change in when the file frees
   an MSHR, or announces a free, would change.

   The ``queue0`` and ``queue1`` tasks use 2 tags per set and add the
   conditions of the queue budget (see `Bank queue budget`_), among them
   that no older entry which guards the followed request under the pass
   limit waits for a write-around of its own line. Each follows a
   request of one bank. Its script cuts every output of the other bank to a
   free value, so the other bank may offer any request, predicted or not, in
   any cycle. Two rules of the RTL are kept as assumptions on the cut values:
   the other bank's walk ends in the same cycle as ours, and it offers no
   replay while the replay port is idle. The script also cuts the followed
   bank's commit record and its may-write flag (``commit_d`` and
   ``may_write``), so that the tag and state arrays and the decision drop out
   of the model. Every operation may then close the lookup slot at its
   decide stage and allocate anything at its commit. The real decisions are
   among these, so the budget proved this way holds for them too.
   The ``queue_case`` task builds ``queue0`` with ``HS_FV_QUEUE_CASE``,
   which fixes every push, the MSHR inputs, bank 1's offers and the
   followed bank's MSHR allocations cycle by cycle and ties the rest of the
   cut commit record to zero (see `Bank queue budget`_).

``hs_fv_queue_order`` (``hs_tag_queue`` alone)
   Every input is free, pushes and pops included, and nothing is assumed
   but the reset in the first cycle. The proof asserts that the age matrix
   is a strict order over the valid entries, with transitivity written row
   by row, and that each selection holds the oldest ready entry that a scan
   over the slots finds. The scan's running candidate gives the solver the
   chain of steps by which a mask that is not empty has an oldest entry.
   The harness has no cover task, because it assumes nothing that could
   rule out a state, and a planted fault in the age matrix fails it from
   reset (see `Not proved`_).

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
   SLVERR. Its way, allocation, forward and response are free. A fetch
   and a fill operation wait at most A\ :sub:`F` = 1 cycle to be taken
   (``HANDSHAKE_WAIT``), the specification's bound on those handshakes, and
   memory returns each owed fill beat within 2 cycles in which the file can
   take a beat. In the ``ages``, ``holds`` and ``cover`` tasks a replay may be
   held in the replay register for up to W\ :sub:`R` = 221 cycles in a
   row (``REPLAY_WAIT``), and is then taken or reported waiting. That is
   the specification's wait at the port for hold rules 2, 5 and 7 with the
   prediction engine ready, which the tag pipeline's side of the port is
   not proved to keep. The ``prove`` and ``steps`` tasks are built with
   ``HS_FV_FREE_HOLD`` and drop that bound, so a replay may be held there
   for any number of cycles. Every run that the bound allows is one of
   theirs, so what they prove holds under it too.

   The give-way inputs are free. The OWT's valid bits and lines stand for
   the writes of a line from the commit that creates one to its B, and
   each write retires within ``WRITE_BOUND`` cycles. That is L\ :sub:`W`
   of the specification, the writeback budget T\ :sub:`WB` = 80 that
   ``hs_fv_evict`` proves, so the MSHR budgets hold wherever the writeback
   budget does. A write of a line starts only while no MSHR holds
   that line, or at a re-arm's commit of that line, which may write around.
   An entry keeps its line until the cycle after its B, and at most one B
   is taken per cycle. The tag pipeline may report the replay in the replay
   register as waiting only while a write of its line is outstanding, and
   then does not take it. The tag pipeline's report is asserted to equal a
   full search of the WBB and the OWT in simulation (``replay_wait_exact``),
   which no proof checks.

   The harness follows one appended target, which the solver picks by giving
   it a PC that no other target or primary carries, and counts the listed
   targets of every MSHR from the appends and the merged replays. For the
   ages it follows one MSHR that the solver picks at reset, and the
   followed target is one appended to that MSHR. Both picks are free, so
   every MSHR and every target is covered.

   The target RAMs are the RTL's own. The front end does not take a row of
   a memory in a property, so the harness copies the operation and PC of
   every row of both RAMs out in an ``always_comb`` block and the helpers
   name those copies. A row whose append is still in the RAM's pending
   register is copied from that register, because the RAM takes the write
   one cycle after the append. Nothing is assumed about what the RAMs return. They
   are not reset, so a row that no append wrote may hold anything, as in
   the slice.

   The induction needs helper invariants (``helper_*``), which are proved
   with the properties. They tie the harness's counts to the file's state:
   the targets in flight in the replay port against ``ahead_q`` and the
   list counts, the kinds in flight against the entry's state and counts,
   re-arms and invalidates in the pipeline against their wait states, owed
   fetches against the fetch request and register, the fill's counted
   targets and its queued last beat, reservations and offers, and the
   waiting marks. The induction needs depth 8, because at depths 6 and 7
   its step fails on states that no reset reaches. The budgets need a few
   more: the copy walk serves the held last beat of one fill, the fill
   queue holds at most one entry, both round-robin masks hold every index
   above the last grant, a waiting MSHR has a write of its line
   outstanding or just retired, and a live MSHR in its fill, list or
   primary step has a fetch or beat owed, a target listed, or a good fill.
   The read copy and the replay register hold their MSHR's line
   (``helper_copy_line`` and ``helper_replay_line``). Without them the
   induction step of ``mshr.ages`` starts from a copy that carries another
   line, whose replay gives way on a write of that line and restarts the
   followed MSHR's pass while no write of its own line is outstanding.

   A replay that waits in the replay register keeps its fields for as long
   as it waits, so an induction step can start from a register whose
   contents no reset reaches. The helpers below close that, and
   ``helper_stall_idle`` keeps the harness's count of held cycles at zero
   while the register is empty, which ``pass_left`` in the ``ages`` task
   needs. Each reads these signals of the RTL:

   .. list-table::
      :header-rows: 1
      :widths: 30 70

      * - Helper
        - RTL signals read
      * - ``helper_replay_kind``
        - ``u_replay.replay_valid_q``, ``u_replay.replay_q`` (``op``,
          ``merged``, ``rearm``, ``from_fill``, ``fill_error``) and
          ``u_replay.replay_kind_q``
      * - ``helper_replay_access``
        - ``u_replay.replay_valid_q`` and ``u_replay.replay_q`` (``op``,
          ``merged``)
      * - ``helper_pipe_access``
        - none, only the harness's model of the pipeline
      * - ``helper_copy_access``
        - ``u_replay.copy_valid_q``, ``u_replay.copy_kind_q`` and
          ``u_replay.copy_target`` (``copy_fresh_q``, ``copy_target_q`` and
          the target RAM's read data)
      * - ``helper_stall_idle``
        - ``u_replay.replay_valid_q``

   The helpers that read the target lists are those that an append
   registered a cycle later would change: ``helper_left`` and
   ``helper_count_bounded`` (``u_targets.count_q``), ``helper_tail``
   (``count_q``, ``head_q`` and ``tail_q``), ``helper_row_access``,
   ``helper_row_watch``, ``helper_copy_row``, ``helper_copy_fresh``,
   ``helper_replay_row`` and ``helper_watch_listed`` (``head_q``,
   ``count_q`` and the rows of both target RAMs), ``helper_pick_slot``
   (``head_q`` and the pick register), and ``helper_idle``,
   ``helper_listed``, ``helper_served_listed``, ``helper_fill_counted``,
   ``helper_waiting_state`` and ``helper_list_due`` (``count_q`` with the
   file's own state). ``helper_left`` compares ``count_q`` with the
   harness's own count, which adds an append in its own cycle.

   The ``steps`` task proves the pass budget with helpers of its own, named
   like the budgets (``age_*_step``) so that ``ages`` takes them as proved.
   Each states a design rule of the replay port, and each reads only the
   port's registers, the request bits and the waiting marks:

   .. list-table::
      :header-rows: 1
      :widths: 24 40 36

      * - Helper
        - Rule
        - RTL signals read
      * - ``age_ahead_step``
        - The port's three registers move in order. Once an MSHR's request
          bit is set, the round-robin pick grants every other MSHR at most
          once before it. While the bit is clear and the MSHR has nothing
          in the port, one other MSHR can be picked in each cycle, and
          ``age_free_step`` bounds those cycles
        - ``u_replay.pick_valid_q``, ``pick_mshr_q``, ``copy_valid_q``,
          ``copy_mshr_q``, ``replay_valid_q``, ``replay_q.mshr``,
          ``u_replay.u_arb.above_q`` and ``replay_req_q``
      * - ``age_free_step``
        - A passing MSHR with nothing in the port has its request bit clear
          for at most 3 cycles: the cycle before the bit is registered, or,
          after giving way, the two cycles to the release and the one after
          it
        - the same port registers, ``replay_req_q``, ``state_q``
          and ``waiting_q``
      * - ``age_bubble_left_step``
        - The empty cycles of the replay register counted so far, and
          those still possible from the MSHR's place in the port, stay
          within 12. From the replay register none are left, from the read
          copy one, from the pick register 2 and 2 for a copy walk that
          holds it there, with the request bit set 3 and 2, and one more
          for each cycle with the bit clear that ``age_free_step`` still
          allows
        - the same port registers and ``replay_req_q``
      * - ``age_waiting_step``
        - A waiting MSHR restarts its pass in every cycle in which a write
          of its line is outstanding, so after the last write retires it
          has counted only cycles with its request bit clear
        - ``waiting_q``, and the OWT inputs through the harness's
          ``write_left``
      * - ``age_split_step``
        - Every cycle of a pass that is not held either ends another
          replay or finds the register empty
        - ``u_replay.replay_valid_q``, through the harness's counts

``hs_fv_evict`` (``hs_evict``)
   Banks take only offered WBB entries, allocate or return each one once, and
   allocate lines in their own sets. The data array writes each readout beat
   of an allocated entry once, the last within D = 6 cycles of the
   allocation. Memory holds AWREADY and WREADY low for at most A = 2 cycles
   in a row, takes W bursts in AW order, and sends B for a write only once it
   has both the AW and the last W beat, within L\ :sub:`B` = 3 cycles of the
   later of the two. The harness matches each W burst to its AW through the
   OWT index that its entry's AW took. Fetches, forwards and pins are tied
   off, so no entry is ever pinned in this proof.

   The harness follows one allocation that the solver picks. The ``prove``
   task proves the writeback properties together with helper invariants of
   the AW queue, the W path, the OWT, the entry flags and the offers (for
   example, every entry that has sent its AW and not finished its burst owns
   exactly one last W beat in the W queue, the read stage or the W output
   FIFO). The ``bound`` task assumes those invariants and proves the ages.
   Each age is tied to the age of what it waits for: an entry waiting on an
   older entry of its line is younger than it and than that entry's own OWT
   predecessor, and after the older entry's AW it is at most
   max(T\ :sub:`OWT`, D) + T\ :sub:`R` cycles older than the OWT entry of
   that AW.

``hs_fv_ingress`` (``hs_ingress_wr``)
   AW, W and the atomic and push handshakes are free. Responses come only
   for a slot whose write was pushed and has no response yet, one source per
   slot. The requester holds BREADY low for at most U = 2 cycles in a row.
   The harness ages every slot from the cycle its response came in or its
   predecessor was picked, whichever is later, and carries the age of each
   picked response through a copy of the B buffer's two places, moved by the
   buffer's own controls.

``hs_fv_ingress_rd`` (``hs_ingress_rd``)
   AR, the atomic handshake and the bank queue's grant are free, and the
   harness decodes each AR burst as the slice does in front of its AR skid
   buffer. The write side takes a row only when it is offered. The data
   array writes only rows that are held and not yet written, each once, at
   any time, so a row may be written while its read still waits in the push
   stage, which the slice never does. The requester
   holds RREADY low for at most U = 2 cycles in a row. The harness ages every
   read tracker entry from the first cycle it can be picked, starting at 1
   (one cycle after its last row write) or at 2 when its wait has just
   cleared (two cycles after its predecessor's pick). The age of a picked
   read moves with it through the pending place, the burst and the two
   places of the output buffer.

   We prove the age with a bound on the cycles still to come. For a read that
   waits, the bound counts every beat ahead of it in the output buffer, the
   burst and the pending place, 256 beats for each row between the arbiter's
   last grant and its own, and 256 of its own. Each beat takes U + 1 cycles,
   less the cycles that the beat at the port has already waited. Once the read
   waits, the R pipeline never runs dry ahead of it, so that bound falls by at
   least one every cycle. Helper invariants tie the arbiter's grant mask to
   the pending or burst entry and the rows of each descriptor to the rows its
   entry holds, so that a retire frees only its own rows. The slang front end
   cannot name a memory inside another module, so the harness keeps a copy of
   the two fields of each stored descriptor that the invariants need and
   assumes that the descriptor RAM returns that copy the cycle after a read,
   which is what its model does. Run by hand on a copy of the RTL whose
   arbiter always grants the lowest request, the proof fails on
   ``entry_in_time``.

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

* The queue budget is proved with the bank holding every reservation and
  credit. The wait W\ :sub:`Q` for them is counted by hand in the
  specification and not proved, and neither is the wait behind a guard
  that waits for a write-around of its own line, which the budget
  excludes. The queue tasks run by hand and are not in ``make formal``
  (see `Running the proofs`_). No bounded run with free stimulus goes past
  the gap. Run by hand on ``queue0``, abc bmc3 had reached 11 cycles after
  92 s, each cycle taking about twice the one before, and a request pushed
  after the walk reaches gap 9 no earlier than cycle 13, so the run was
  stopped. The gap of 9 is reached only in the directed ``queue_case``
  task, whose stimulus is fixed, and there with an MSHR that the cut commit
  record allocates.
* The whole slice is not run through a proof. The data array, prediction
  engine and register file have no formal harness, and the ingress has
  harnesses of its B and R channels only, not of the way in.
* The R budget is an upper bound from the RTL, not shown to be reached. It
  is far above what reads within the rules need, because a refused burst of
  256 beats counts for every read ahead.
* The bounded run of ``tag.bmc`` with the real MSHR file stays at 15
  cycles, with atomics, maintenance operations and appends to the MSHR file
  in the run. The 15-cycle run took 301 s to 415 s of processor time in the
  runs given under `Running the proofs`_, and each of its last three cycles
  takes about three times as long as the one before. At that rate the 21
  cycles derived below would take several hundred times as long, far past
  the time that ``make formal`` is given. Run by hand to 21 cycles with a
  limit of 10 minutes of processor time on a loaded machine, abc bmc3
  finished its 15th cycle after about 3 minutes and not the 16th, and
  smtbmc with Bitwuzla finished 16 cycles, the last two taking about 140 s
  and 255 s of wall time. The
  earliest miss commits in cycle 9, and a second request to its line that
  issues as soon as the same-set hold allows commits in cycle 14. The run
  therefore covers that case and a second request issued while the first is
  in flight, but nothing later, and no MSHR replay reaches the pipeline
  within the depth. A planted fault that drops the MSHR flag from the
  queue's issue check fails ``mshr_alloc_line_free`` here with a 15-cycle
  trace, so the depth must not go below that. The induction of the
  ``lines`` task covers every reachable state instead (see below), and the
  bounded run is kept as the one check of the two harnesses' rules at the
  joint with the real file.
* The recency rows close by induction because of the guard. Whatever the
  array holds, the guard hands a permutation to decide, so we assert as
  helpers that the row registered for decide is a permutation, that the
  rewritten row at commit is one, that a pending state write carries a good
  row, and that every row of a bank is good or has such a write pending
  once the walk has passed it. With these, k-induction closes at depth 2
  with the MSHR file's outputs free, so the proof does not lean on the
  same-set hold or on the order of writes. On a copy of the RTL that
  inverts the parity of every state write, the task ends without a pass,
  because the induction step fails ``state_write_good`` in both banks.
* Two faults of the first merging MSHR file were found by this run and
  are fixed: an error completion's commit was taken for a later re-arm's
  commit, so the MSHR freed with the re-arm in flight
  (``mshr_free_empty``, cycle 16), and a re-arm answered SLVERR fetched its
  line again (``mshr_fetch_owed``, cycle 18).
* The MSHR environment lets a fetch and a fill operation wait
  A\ :sub:`F` = 1 cycle to be taken, and no longer. The step budgets are
  proved with A\ :sub:`F` = 1 and, in earlier runs, with A\ :sub:`F` = 0.
  Run with A\ :sub:`F` = 2 (fetch 16, beats 44, last beat 9), the
  induction step of ``mshr.steps`` failed on ``age_beat_step`` at depth
  16, so longer waits are not covered. A\ :sub:`F` is assumed here, and
  no harness shows that the memory port's AR queue or the data array's
  fill queue keeps it. A
  replay into the filled way that misses on a tag error and is written
  around is not modelled, because the harness commits such replays as
  hits.
* W\ :sub:`R` is counted by hand in the specification and assumed here.
  No harness has the tag pipeline's issue together with the data array's
  credits and the WBB's offers, so nothing proves that a replay leaves the
  register within it. The count takes the prediction engine as ready, as
  T\ :sub:`Q` does. Read from the bank's issue select, an unpredicted
  request of the queue can still issue to the replay's set while a
  predicted replay waits for the engine, and hold the set again. Whether a
  stream of such requests can keep a replay out for good, as row L7 of the
  design review found for a queued read, has not been run.
* The step budgets and the count of other replays that leave the register
  during a pass (``age_ends_step``) are proved by k-induction with replays
  held at the port for any number of cycles. Before, the induction closed
  only with no hold at the port, because a step could start from a pass
  that had waited as many cycles as the depth, and with holds the budgets
  were checked only by the bounded ``holds`` task. PDR had proved the fetch
  and last-beat budgets with holds of up to W\ :sub:`R` and decided neither
  the beat and pass budgets nor the count in 15 minutes. Run alone on a
  pass budget of 20 with the other budgets assumed and holds unbounded, PDR
  had not decided it after about 4 minutes, when it was stopped.
  The earlier pass budget of 20 cycles is still checked only by the bounded
  ``holds`` task, 30 cycles from reset. The first pass starts in cycle 10
  or later, so that run covers only early passes with few held cycles.
* The memory model of the MSHR harness returns each owed beat within 2
  cycles in which the file can take one, for every fetched MSHR at once.
  One beat arrives per cycle, so no run holds more than two MSHRs with
  beats owed for long, and the budgets are not proved for a memory that
  keeps three or four fetches waiting. The specification's L\ :sub:`R` has
  the same shape.
* The MSHR budgets compose with T\ :sub:`WB` only where the writeback
  proof's own environment holds. That proof assumes each entry's data
  within D = 6 cycles of its allocation, but an atomic that allocates no
  way, at its miss or at a re-arm, is written around with data computed on
  its fill, which comes later than that. The write of such an atomic is
  therefore covered only if its fill is that fast.
* T\ :sub:`M` and T\ :sub:`T` are upper bounds, not shown to be reached.
  The count of cycles still to come (see `MSHR and target budgets`_) is
  at most 6,951 for an MSHR and 4,631 for a target, under both budgets.
  Copies of the ``ages`` task with ``FREE_BOUND`` set to 6,900 or
  ``TARGET_BOUND`` to 4,600 (read with ``-G``) end without a pass, their
  induction step failing on ``age_free_left`` and ``age_target_left``,
  with the pass budget at 20 before and at 22 now. A
  cover run that reaches a long life has not been written.
* The writeback budget holds for the harness's environment only. Forwards
  from the WBB are tied off, and in the slice a forward shares the WBB RAM's
  read port with the W bursts, taking every other read when both wait, so it
  can delay W beats. The readout bound D is assumed, because the data array
  has no harness. A cover run by hand reached an OWT entry's B 16 cycles
  after its AW issue, so T\ :sub:`OWT` cannot be lowered. The other
  budgets are sums of worst cases that may not all meet in one run, so
  T\ :sub:`WB` may be loose by a few cycles.
* MSHR uniqueness at the pipeline level is proved by induction in two
  halves that assume each other's rules. The ``lines`` task leaves the MSHR
  file out and proves the allocation rule, and that no two MSHRs hold one
  line, on the file's guarantees listed under `Assumptions`_ and on the
  queue selection rule that ``order.prove`` proves. ``mshr.prove`` proves
  one MSHR per line in the real file on the allocation rule, together with
  the file's guarantees (``helper_offer_free``, ``helper_taken``,
  ``helper_offers_differ``, ``mshr_free_empty`` and
  ``helper_replay_line``). Every guarantee that one half assumes of the
  other is read from registered state (the file's valid bits, lines, offers
  and replay register, and the pipeline's stage and commit registers), so a
  first cycle in which one half broke its rule would need the other to have
  broken its own in an earlier cycle. That argument is ours and is not
  checked by a tool. ``mshr.prove`` also assumes rules of the pipeline that
  no pipeline proof covers, such as where appends may go, which the RTL's
  own assertions check in simulation (``append_live``, ``append_not_full``
  and ``append_not_repeated`` in ``hs_tag_select``), and the commit timing
  that ``tag.prove`` proves.
* The ``lines`` task took 1,854 s of processor time at first and 1,400 s
  with the helpers added later (k-induction at depth 3, clocked
  assertions), nearly all in its last induction step, so it stayed out of
  ``make formal``. With Yices that step had not ended after about 14
  minutes of processor time when it was stopped. Most of the step's time
  went to the age matrix's transitivity, which it needed only so that
  every queue selection names the oldest ready entry. A run that dropped
  transitivity ended its step in about a minute but failed, because a
  cycle in the age matrix lets a bank grant an issue with no entry
  selected, which would issue a read of line 0. We therefore proved the
  selection rule on one queue alone (``order.prove``) and cut the
  selections in ``lines``. Run by hand with the order still asserted in
  ``lines`` (as a count of older entries per entry, immediate assertions,
  depth 2), the step had not ended after 18 minutes of wall time on a
  loaded machine when it was stopped. With the selections cut and no order
  helper, ``make formal-tag.lines`` passed at depth 2 in 108 s of
  processor time (107 s user, 1 s system, timed with ``time``) and 144 s
  of wall time. An earlier version with one more assertion (every ready
  mask within the valid entries) took 191 s, run by hand. Run by hand on
  the present harness with Yices and with Boolector, the step had not
  ended after 9 minutes of processor time when each was stopped, so the
  task keeps Bitwuzla. On a copy of the RTL whose queue leaves the MSHR
  flag out of a lookup's eligibility (the fault that ``tag.bmc`` catches
  above), the task ends without a pass, its step failing on
  ``helper_queue_held`` in bank 1, because the lookup that the fault lets
  through holds a set that no entry's flags record. On the queue alone,
  the order by itself took 26 s of processor time with transitivity
  written row by row and 111 s with one term per triple, and the whole
  order harness took 39 s with the scan candidate and 113 s without it
  (Bitwuzla, run by hand). abc pdr proved the order harness in 155 s, and
  runs with Yices were stopped unfinished after 1 to 11 minutes of wall
  time. On a copy of the RTL whose push leaves the new slot's column of
  the age matrix as it was, ``order.prove`` ends without a pass (its step
  fails ``helper_order``), and a bounded run from reset fails
  ``helper_order`` in step 4. A clocked assertion is checked on the values
  of the cycle before (``queue_case`` also reports its failure one step
  after the cycle of the gap), so a clocked step at depth k assumes the
  properties over k - 1 cycles. The helpers and properties of ``lines``
  are now immediate assertions, which are checked in the cycle of their
  values, so depth 2 gives the step the two cycles that depth 3 gave the
  clocked ones. The helpers cover the queue (same-line and same-set
  matrices, stage holds and MSHR flags), the pipeline stages (bank, set,
  MSHR flag and re-arm of every operation in flight) and the reservations
  in flight (each held once, never by a valid MSHR, and released by an
  allocation). Runs with fewer helpers failed the step within a few
  minutes on states that no reset reaches, and each failure named the
  helper that was missing. At depth 1 the clocked version failed every
  property at once, on a trace whose last cycle is in reset. A copy of the
  older task with the read data of both banks' tag and state arrays cut to
  free values also passed at depth 3, in 1,462 s, so the arrays and their
  decoders were not where the step spent its time, and the present task
  does not cut them. None of these runs found a fault in the RTL. Before
  the ``lines`` task, PDR on the tag harness without the MSHR file was
  stopped after a few minutes without a result, and k-induction with the
  MSHR file failed at depth 6 on ``mshr_alloc_banks_differ`` from a
  pipeline state that no reset reaches. On the eviction harness PDR did
  not decide the release check or the budgets in about ten minutes either,
  and k-induction closed them only once the helper invariants counted the
  last W beat of each open burst.
* A bounded run that covers a whole miss, fill, replay and writeback cycle
  would need these depths. In the tag harness the earliest miss commits in
  cycle 9, its AR is presented 3 cycles later, memory may return both beats
  in the next two cycles, and the replay of a partial-write primary issues
  about 2 cycles after the second beat and commits 4 cycles after that, so
  its commit falls in cycle 21 at the earliest (the victim's writeback is
  outside this harness, and ``hs_fv_evict`` proves it by induction). The
  run stays at 15 cycles, as said above, because the two inductions of one
  MSHR per line cover every reachable state, replays and re-arms included,
  and not only the first 21 cycles.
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
     - 3 for a read, 2 for a write
     - none
     - not proved
   * - Bank queue to issue (T\ :sub:`Q`), under the conditions below
     - 159
     - ``hs_fv_tag`` (``queue_wait_bound``)
     - proved with every reservation and credit held, k-induction at depth 2
       in three parts a bank, run by hand (W\ :sub:`Q` counted by hand)
   * - Issue to commit
     - 4, exactly
     - ``hs_fv_tag`` (``commit_after_issue``)
     - proved (the pipeline never stalls after issue, so no age counter is
       needed)
   * - A replay's wait in the replay register (W\ :sub:`R`)
     - 221
     - none
     - counted by hand, assumed by ``hs_fv_mshr``
   * - MSHR allocation or last append to free
     - 13,718
     - ``hs_fv_mshr`` (``mshr_free_bound``)
     - proved, k-induction at depth 2, with every replay held up to
       W\ :sub:`R` and the writes of the line bounded by T\ :sub:`WB`, over
       step budgets proved by k-induction at depth 16 with holds of any
       length
   * - Appended target to its replay
     - 9,069
     - ``hs_fv_mshr`` (``mshr_target_bound``)
     - proved, as above
   * - WBB allocation to B
     - 80
     - ``hs_fv_evict`` (``writeback_bound``)
     - proved, k-induction at depth 18
   * - Response to the port under the requester's ready bound
     - 16 for B, 3,844 for R
     - ``hs_fv_ingress`` (``b_bound``) for B, ``hs_fv_ingress_rd``
       (``r_bound``) for R
     - B proved, k-induction at depth 19; R proved, k-induction at depth 4

The parts add up along the request's path: the 2 cycles to the queue, the
queue's wait, the fixed 4 cycles to commit, then for a miss the MSHR's
lifetime (which contains the fetch, the fill and every replay of its list,
so an appended target's 224 cycles lie inside it), and last the response's
way out. A write-around adds its writeback's B before the write's own B, and
a dirty victim's writeback adds nothing to the request that evicted it.

The slice testbench checks the composed bound on every request of every
top-level test, at the size of the build under test and with its models' own
bounds (``dv/tb/hs_tb_bound.sv``). The models cap every run of low ready and
every memory wait, and the bank queue, whose stated budget holds only under
conditions that the tests do not keep and whose wait W\ :sub:`Q` for
reservations and credits is counted by hand, takes the interim budget given
in the specification's section "Completion bound of the proof build". A
request that passes its bound fails the test.

MSHR and target budgets
~~~~~~~~~~~~~~~~~~~~~~~

The MSHR harness follows one MSHR and counts the cycles still to come of
its life. The step in progress counts its budget less its own age, and
every later step counts its whole budget along the longest way that the
MSHR's state leaves open. The ``steps`` task proves each step budget with
an age counter of its own:

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Step
     - Budget
     - Age counted from
   * - Fetch owed to fetch taken, (NUM_MSHRS + 1) (A\ :sub:`F` + 1) + 1
     - 11
     - the fetch request
   * - Each fill beat, 12 + 16 A\ :sub:`F`
     - 28
     - the fetch, or the MSHR's beat before
   * - Last beat queued to fill done, 3 + 3 A\ :sub:`F`
     - 6
     - the last beat's handshake
   * - A pass through the replay port, from the MSHR's step to the issue
       or the waiting report of its replay, in cycles in which the replay
       register is not held
     - 22
     - the step, the MSHR's last replay, or the end of the last wait while
       a write of the line was outstanding
   * - Replays of other MSHRs that leave the replay register during a pass
     - NUM_MSHRS + 5 = 9
     - as the pass
   * - Cycles of a pass with the replay register empty
     - 12
     - as the pass
   * - Replay of a re-arm or an invalidate to its commit
     - 4, exactly
     - the replay's issue (from the tag pipeline's contract)

The ``steps`` task lets the tag pipeline hold a replay in the register for
any number of cycles, and none of its budgets counts a held cycle. A cycle
of a pass that is not held either ends a replay of another MSHR (taken or
reported waiting) or finds the register empty, so the pass's 22 cycles are
the 9 ends and the 12 empty cycles, plus one. In a held cycle the port's
three registers do not move, but the rest of the file does (fills, copy
walks, releases, appends), and the proof allows all of it. A run in which
every hold lasts at most W\ :sub:`R` is one of the runs that the task
covers, so the budgets hold with W\ :sub:`R` = 221, or with any other
bound on the holds. Nothing in the proof depends on the value.

The ``ages`` task brings back the bound on holds (``replay_stall_q`` at
most W\ :sub:`R`) and counts the held cycles of a pass. Each stretch of
held cycles belongs to the replay in the register, which then leaves it.
That is one of the 9 other replays or the MSHR's own, so a pass holds at
most 10 stretches of at most W\ :sub:`R` cycles each, and lasts at most
22 + 10 W\ :sub:`R` = 2,232 cycles. A pass that has not started counts
that much. A pass in progress counts what is left of its 22 cycles, a full
wait for each replay still allowed to leave the register and for its own,
less the cycles the register has already held (``pass_left``). While a
write of the line is outstanding, a pass may give way and start again, so
it counts its whole 2,232 cycles, and the writes' remaining cycles (at most
T\ :sub:`WB`) are added. A round is a re-arm's commit and the fill after
it. The commit may start a write of the line, which runs beside the fill,
so a round counts max(73, T\ :sub:`WB`) = 80 cycles, where 73 is the whole
fill. With A\ :sub:`F` = 0 the fill took 33, so waiting handshakes leave
the count as it was. The ``ages`` task proves by k-induction at depth 2 that the age plus
the count stays under T\ :sub:`M`, and that a listed target's age plus its
own count stays under T\ :sub:`T`, for every reachable state.

For example, a target appended just after its MSHR sent a re-arm waits for
the re-arm's commit (4), its round (80), a pass of the re-arm as primary
or of an invalidate after a failed fill (2,232), that invalidate's commit
(4) and its own pass (2,232), and a write of the line outstanding before
the re-arm's commit may add 79 more, so its count is at most 4,631 against
T\ :sub:`T` = 9,069. An MSHR in the same state with a target that re-arms
again counts three passes, three commits and two rounds, with the same
write, at most 6,951 against T\ :sub:`M` = 13,718. The budgets of the
specification, counted by hand from the same latencies, are therefore
larger than the proof needs.

The pass budget was 20 such cycles before, counted only once no write of
the line was outstanding. That figure was proved only with no replay held
and checked by the bounded ``holds`` task with holds, and it stays there
(``age_pass_early``). The induction closes on the split into ends and empty
cycles. Run with an empty-cycle bound of 11 and A\ :sub:`F` = 0, the
induction step failed, and with 12 it passed. The failing step's trace was not read to its end,
so whether 11 or 12 empty cycles are reached is not known.

Three copies were run by hand to see what the pass proof rests on. With the
count of other replays set to NUM_MSHRS + 4, the induction step of
``mshr.steps`` fails on ``age_ahead_step``. A copy of the RTL that never
releases a waiting MSHR passes ``mshr.steps``, which takes the helpers as
proved, but fails the induction step of ``mshr.prove`` on
``helper_waiting_write``, so the two tasks together reject it. A copy whose
round-robin pick always grants the lowest request passes both
``mshr.prove`` and ``mshr.steps``, so these proofs do not show that the
pick rotates. The likely reason is that at 4 MSHRs of 2 targets the other
MSHRs run out of replays before they pass the followed one too often, but
that has not been checked.

Bank queue budget
~~~~~~~~~~~~~~~~~

The ``queue0`` and ``queue1`` tasks follow one request of bank 0 or bank 1
from its push into its bank queue. We count the cycles since the request or
an older entry of its queue last left, or since its push (the gap), and
assert that the gap never passes G = PIPE_STAGES + 4 = 9
(``queue_wait_gap``). Say the last of those events is in cycle e, so that
the gap is 0 in cycle e + 1. The count follows the issue rules of the bank:

* An operation that issued by cycle e holds its set for 4 cycles, so the
  followed request's set is free from gap 4. No younger lookup of that set
  can issue while the request waits. While the set is held it is held for
  the younger one too, and once it is free the followed request, or the
  oldest entry of its line, is eligible unless the lookup slot is closed or
  a starved entry guards it. Both stop the younger lookup as well, and the
  issue select never lets a younger lookup pass an eligible older one.
* Younger lookups of other sets can therefore issue only in gaps 0 to 3.
  Each may close the lookup slot three cycles later, in its decide cycle,
  so the last closed slot falls on gap 6, and each holds its own set until
  gap 7 at the latest. From gap 8 the pipeline is empty.
* An older entry S that has been passed ``QUEUE_PASS_LIMIT`` times guards
  the request from the cycle its own line is free, and then only S and
  entries older than it issue lookups. S may still wait for its own set,
  which a younger lookup that issued in gap 3, while S's line had an MSHR
  or an OWT entry, holds until gap 7.
* At gap 8 the slot is open and the followed request or the oldest entry
  that guards it is eligible. A predicted one may lose the prediction slot
  to the other bank, and a bank that loses the slot has priority in the
  next cycle, so it or an older entry issues at gap 9 at the latest.

The gap therefore reaches 9 in the cycle of that issue and never passes it.
A queue holds at most REQ_QUEUE_DEPTH - 1 older entries and each leaves only
once, so the wait is at most

   T\ :sub:`Q` = REQ_QUEUE_DEPTH (G + 1) - 1 = 16 x 10 - 1 = 159 cycles.

The harness asserts the gap, the age bound (``queue_wait_bound``), and the
relation that carries one to the other (age + older entries x (G + 1) <=
(REQ_QUEUE_DEPTH - 1) (G + 1) + gap, ``queue_wait_progress``), which makes
the age bound follow from the gap by induction.

An earlier count gave G = 8 and T\ :sub:`Q` = 143. It left out the guard in
the third case, which the ``queue_case`` task reaches. There read S waits
for an MSHR reservation while four younger writes pass it, then its line
takes an MSHR that frees while a younger write Q of S's set is in the
pipeline:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Stimulus
     - Expected
     - Seen
   * - Bank 0 is pushed read S (set 2) in cycle 3 and four full-line writes
       to sets 0 and 2 in cycles 4 to 7, which pass S while it has no MSHR
       reservation, so S is starved from cycle 12. The commit of cycle 14
       gives S's line MSHR 0, whose list is full and which frees in cycle
       19. Write X (set 0) is pushed in cycle 8 and issues in cycle 15, in
       which the followed read T (set 0) is pushed. Write Q (set 2) is
       pushed in cycle 18 and issues in cycle 19. From cycle 24 bank 1
       offers a predicted request in every cycle.
     - T or an older entry issues within G cycles of T's push
       (``queue_wait_gap``), and the gap reaches G in cycle 25
       (``queue_case_gap_reached``).
     - Both properties hold. The queue sees the MSHR free in cycle 20, and
       from then on S guards T. S waits for set 2 until Q's commit in
       cycle 23. In cycle 24 bank 1 has priority and takes the prediction
       slot, and S issues in cycle 25 at the gap of 9. With G = 8 an
       earlier harness failed ``queue_wait_gap`` on this gap.

The task fixes its stimulus cycle by cycle and runs the ``queue0``
properties and helpers to 27 cycles (cycles counted from 0, the reset
cycle). It takes S's hazard from an MSHR that the cut commit record
allocates, so the same sequence in the slice would need the line's MSHR or
OWT entry to come and go in the same cycles, which has not been run.

The queue keeps each entry's live MSHR flag in a register and sees a free
one cycle late, so the stimulus frees MSHR 0 in cycle 19. With the free in
cycle 20, S still had its MSHR in that cycle and did not guard T, while set
0 was free again after X, so T issued in cycle 20 at a gap of 4 and the
task failed ``queue_case_gap_reached``. The case therefore depends on the
cycle in which the queue sees the free, and a change of that path by a
cycle needs the stimulus moved with it.

The budget is conditional. While the request waits:

* no configuration drain, re-seed or maintenance operation starts, and no
  replay is offered. Replays go ahead of the queue, so the replays of the
  MSHR lists add to the wait, and they are counted in T\ :sub:`M` and
  T\ :sub:`T`;
* no MSHR, OWT entry or write-around WBB entry holds its line, as hold rules
  3 and 4 see it (``mshr_live``, ``owt_live`` and ``around_held``), for it
  and for every older entry of its line. Otherwise the request appends or
  waits for T\ :sub:`M`, or waits for T\ :sub:`WB`. Hold rule 4 sees a
  write-around for one cycle after its entry leaves the WBB, and the
  harness takes the WBB's write-around bits as free, so the condition is
  stated on the queue's kept flag rather than on the WBB;
* no older entry that guards the request (one that has been passed
  ``QUEUE_PASS_LIMIT`` times and whose line has no MSHR, no OWT entry and
  no older entry queued) waits for a write-around of its own line. Such a
  guard holds the request until the write-around's AW goes out, and the
  harness's WBB and OWT inputs are free, so they could hold it for good;
* the prediction engine is ready;
* its bank holds an MSHR and a WBB reservation and both data queue credits.
  This condition is the harness's only. The specification's budget drops
  it and adds the wait W\ :sub:`Q` for them, which the pass limit bounds
  (specification, "Pass limit" and "Completion bound of the proof build"),
  because no younger lookup takes a reservation or credit once the request
  has been passed ``QUEUE_PASS_LIMIT`` times. W\ :sub:`Q` is counted by
  hand and not proved, so the harness keeps the condition and checks the
  159 cycles.

The simulation bind (``hs_tag_queue_props``) checks the same 159 cycles and
the gap of 9 on every queue entry that has met these conditions in every
cycle since its push, with the entry's own reservations and credits in place
of the bank's. Under the pass limit an older line-free entry that lacks a
reservation, a credit or the engine can hold the entry back, so the bind also
leaves out an entry in any cycle in which such an older entry is queued. It
leaves out an entry as well in any cycle in which an older entry that has
been passed ``QUEUE_PASS_LIMIT`` times waits for a write-around of its line
alone, as the conditions above do. The entry's own write-around is taken
from its kept WBB entries (``around_held``), as the queue's hold takes it.

The induction needs helper invariants. Each is stated as a rule of the
design, so that a change of the RTL that keeps the rule keeps the helper:

.. list-table::
   :header-rows: 1
   :widths: 28 40 32

   * - Helper
     - Rule
     - RTL signals read
   * - ``helper_queue_order``, ``helper_queue_same``, ``helper_queue_held``
       (shared with the ``lines`` task)
     - The age matrix is a strict total order over the valid entries, the
       same-line matrix flags exactly the older entries of the same line,
       the same-set matrix agrees with the sets, and each entry's hold
       flags for lookup, check and decide agree with the sets there
     - ``u_queue.valid_q``, ``older_q``, ``same_q``, ``same_set_q``,
       ``held_q`` and ``req_q``, ``u_bank.busy_valid`` and ``busy_set``
   * - ``helper_queue_span``
     - Every queued line keeps to the tags that the harness pushes
     - ``u_queue.valid_q`` and ``req_q``
   * - ``helper_set_held``
     - Every entry of the followed request's set has the same hold flag as
       the request for each stage in use, the commit stage included
     - ``u_queue.valid_q``, ``held_q`` and ``req_q``, ``u_bank.busy_valid``
   * - ``helper_hold_before_gap``
     - An operation that holds the request's set in stage s issued no later
       than the last reset of the gap (gap <= s)
     - ``u_queue.held_q``, ``u_bank.busy_valid``
   * - ``helper_stage_in_gap``
     - Every operation in stage s issued within the first four cycles of
       the gap (gap <= s + 4), so the pipeline is empty from gap 8
     - ``u_bank.busy_valid`` (``valid_l_q``, ``valid_c_q``, ``valid_d_q``,
       ``valid_m_q``)
   * - ``helper_gap_turn``
     - At gap 9 the followed bank has priority for the prediction slot,
       because it offered a predicted candidate at gap 8 and lost the slot
     - ``u_issue.passed_q``
   * - ``helper_passed_onehot``
     - At most one bank was passed over for the prediction slot in the
       cycle before, so that flag alone gives the priority
     - ``u_issue.passed_q``
   * - ``helper_maint_idle``
     - No maintenance offer is registered in the followed bank while the
       request waits
     - ``u_select.maint_valid_q``
   * - ``helper_track_bank``, ``helper_track_valid``, ``helper_track_open``
     - The followed entry is valid, in its bank and past the walk
     - ``u_queue.valid_q``, ``u_pipe.init_done_o``

The helpers read no MSHR, WBB or OWT state and no pass count. They hold
whenever a younger lookup issues only while the request's set is held, a
set is held for 4 cycles after its operation issues, a closed slot falls 3
cycles after its operation issues and a bank that loses the prediction
slot has it in the next cycle. A change that holds a set or closes a slot a
cycle longer, or lets the guard see its line's hazard end later than its
eligibility does, moves the counts of ``helper_hold_before_gap``,
``helper_stage_in_gap`` and ``helper_gap_turn`` and G with them.

Later pushes to the bank are free. An earlier version of the budget also
needed that no request join the bank queue of a waiting read or atomic,
because the harness had found a real unbounded wait. A predicted request
could lose the prediction slot to the other bank in every cycle in which
that bank had priority, and its own bank then issued its oldest unpredicted
request instead, which could be a younger write. A younger write to the
read's set held the set for 4 cycles, and one to another set that rewrote
its tag row closed the lookup slot 3 cycles later. Either could end in a
cycle in which the other bank had priority again, so a stream of such
writes kept the read waiting for as long as it lasted. A bounded run of 16
cycles without that condition showed it:

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Stimulus
     - Expected
     - Seen before the fix
   * - Bank 1 offers a read in every cycle. Bank 0 holds read X, and
       writes to bank 0 arrive after it.
     - X issues within 9 cycles of the last older entry leaving
       (``queue_wait_gap``), and within T\ :sub:`Q` in all.
     - Step 14 fails ``queue_wait_gap``. X has no older entry, and in cycle
       8, with X eligible, bank 1 takes the prediction slot and bank 0
       issues a younger write to X's set, which holds the set again.

We fixed it in the bank issue select (``hs_tag_queue`` and
``hs_tag_select``). In a cycle in which the other bank takes the prediction
slot, a bank issues an unpredicted lookup only when it is the oldest
eligible entry of its queue, and otherwise its oldest eligible append.
Appends may still pass a read, because they hold neither the set nor the
lookup slot. With this rule no lookup issues ahead of an older eligible
lookup while the engine is ready, so a younger request can delay the
followed one only by issuing while the followed one is held for another
reason, and those holds end. A write was never passed this way, because
its bank issues an unpredicted request whenever it does not take the
prediction slot, and that was the write itself or an older entry.

To keep the age compare off the cross-bank grant, a bank offers the grant
its unpredicted valid without the rule. A grant that then finds no entry
under the rule issues nothing in that bank, which costs nothing, because
under the rule that bank has nothing to issue in that cycle.

The condition is gone from the harness and from the simulation bind. A
bounded run of the ``queue`` task of that time, over both banks with nothing
cut, to 16 cycles (abc bmc3, about 2 minutes)
passed, and the same harness run against the RTL before the fix failed
``queue_wait_gap`` in step 14 as before. A longer bounded run found no
failure in 17 steps and was stopped by its limit of 30 minutes of processor
time in step 18, which counts as a failure at that depth.

The top-level test ``queue_starve`` makes the same case in the slice. Bank 1
is fed predicted read hits, so that it can take the slot in most cycles,
and a read X of a bank-0 set is followed by 250 cycles of write hits to X's
set and to other bank-0 sets. The writes follow eight patterns, at every
phase of each, with half-line and with full-line writes. X must answer
within 183 cycles of its AR handshake. That is T\ :sub:`Q` plus the idle
hit target of 20 cycles, 16 cycles for the operations ahead of X in its data
bank's queue and 4 R beats of reads picked ahead of it. On the RTL before
the fix, 6 of its 76 rounds went over, the worst at 311 cycles. With the
fix the worst is 122, and with the pass limit of the bank queues added
later it is 88.

Properties in simulation
------------------------

``formal/hs_props_bind.sv`` binds one property module into each of
``hs_tag_bank`` (recency decision and rewrite, recency rows and commit
timing), ``hs_tag_select`` (the queue budget), ``hs_tag_queue`` (the age
order and the selection rule), ``hs_mshr_file``,
``hs_evict_wbb``, ``hs_evict`` (including the OWT announcement and the
writeback ages), ``hs_ingress_wr`` (the B ages), ``hs_ingress_rd`` (the R
ages) and ``hs_steal_ctrl``. The modules use the ``HS_ASSERT``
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

The queue budget is checked on every entry of both bank queues. An entry
counts its age from its push and stays under the check while every
condition of the budget has held since then, so an entry that once saw a
hazard, a missing credit or a replay offer is no longer checked. Until the
issue fix a read or an atomic also left the check at a later push. With the
queue bind added, the full build passed ``smoke``, ``random``,
``same_line``, ``fig_stream``, ``fig_stream32``, ``fig_hit_rate``,
``random_pressure``, ``random_state`` and ``reset_traffic``, and the
256-set build passed ``smoke`` (seed 1 each). A copy of the bind with the
bound set to 2 failed ``random`` on an entry of bank 0, which shows that
the check reaches the queues.

With the issue fix and the push condition gone from the bind, the full
build passed ``fig_hit_rate``, ``fig_stream``, ``fig_stream32`` (still
91.4%), ``fig_stream_dirty``, ``fig_hit_latency``, ``random``,
``random_pressure``, ``random_state``, ``same_line``, ``merge_random``,
``maint_random``, ``reset_traffic``, ``atomic_ops_miss`` and ``smoke``,
the 256-set build passed ``smoke``, and the tag pipeline's unit test passed
(seed 1 each).

The queue bind also counts, for every entry, the cycles since its push or
the last issue of an older entry of its queue, and checks that gap against
G = 9 (``queue_wait_gap``, 8 before the count of `Bank queue budget`_ was
corrected) while the entry is clean as above and its bank
holds both reservations, both data credits and the engine's ready, which are
the proof's conditions. A bind into ``hs_tag_pipe`` checks the MSHR file's
guarantees that the ``lines`` task assumes (``mshr_rises_by_alloc``,
``mshr_line_by_alloc``, ``mshr_alloc_takes``, ``mshr_rearm_live``,
``mshr_rearm_replay_live``, ``mshr_offer_free`` and ``mshr_offers_differ``).
With both, the full build passed ``smoke``, ``queue_starve``,
``merge_rearm``, ``merge_rearm_race``, ``replay_giveway``,
``merge_random``, ``merge_fill_error``, ``random``, ``reset_traffic`` and
``random_pressure``, and the 256-set build passed ``smoke`` (seed 1 each). Verilator's lint
(``-Wall``, assertions on) and slang read the bind file with each of the
three builds and report only ``SYNCASYNCNET`` as above.

The bind into ``hs_tag_queue`` checks the age order and the selection rule
that ``lines`` assumes, on both queues of every build. With it the full
build passed ``smoke``, ``random``, ``queue_starve``, ``same_line``,
``random_pressure`` and ``merge_random``, and the 256-set build passed
``smoke`` (seed 1 each). A copy of the bind that also required
``lookup_sel`` to be empty stopped ``smoke`` of the 256-set build on
``lookup_picks_one`` in bank 0, which shows that the check reaches the
queues. Verilator's lint (``-Wall``, assertions on) and slang read the bind
file with each of the three builds and report only ``SYNCASYNCNET`` as
above.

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
in flight, and that a re-arm keeps its own MSHR's line. The step budgets of
the MSHR proof are checked there too (``mshr_fetch_step``,
``mshr_beat_step``, ``mshr_queue_step`` and ``mshr_pass_step``), each
against a parameter of 4,096 cycles by default for the same reason. The
pass is counted only while its MSHR is not waiting, since the slice holds
a replay for a write-around WBB entry as well as for an OWT entry. With
them the full build passed ``smoke``, ``merge_random`` and ``replay_hol``
and the 256-set build passed ``smoke`` (seed 1 each), and a copy of the bind with ``BEAT_BOUND`` set to 2
stopped ``smoke`` on ``mshr_beat_step``. The fetch
property (``mshr_fetch_owed``) is checked there as in the proof, with a
re-arm's commit found from the MSHR's re-arm in flight. With it the full
build passed ``merge_rearm``, ``merge_rearm_race``, ``merge_around``,
``replay_giveway``, ``merge_random``, ``merge_fill_error``,
``merge_bypass_once``, ``replay_hol``, ``merge_atomic``,
``merge_free_race``, ``merge_error_race``, ``merge_full`` and ``smoke``
(seed 1 each), and a planted inversion of the property stopped
``merge_rearm``. The MSHR unit
testbench does not load the bind file, whose other binds name modules that
it leaves out. Run by hand with the MSHR part of the bind added, it passed
seeds 1 and 2 with about 5,200 appends, 140 served reads, 150 error
completions and 200 re-arms each, and no property failed.

The eviction bind also ages every write from its WBB allocation. The age
moves from the entry to its OWT entry with the AW, because the entry may be
released and allocated again before that write's B, and it is checked
against ``WRITEBACK_BOUND`` (4,096 cycles by default, like the MSHR bounds,
since the testbench memory keeps no bound on a run of low ready cycles).
With it, the full build passed ``smoke``, ``writeback_race``,
``seq_wb_aw``, ``writearound_order``, ``maint_flush_random`` and
``merge_around`` (seed 1 each). Run by hand with the bound lowered to 30
cycles, ``writeback_race`` failed on ``writeback_bound``, which shows that
the check reaches the memory port.

A bind into ``hs_ingress_wr`` ages every write slot in the same way as the
ingress harness and checks each B at the port against ``B_BOUND`` (4,096
cycles by default, since the testbench requester keeps no bound on a run of
low BREADY cycles either). With both binds, the full build passed
``smoke``, ``partial_writes``, ``reset_traffic``, ``random_pressure``,
``atomic_ops_miss``, ``writeback_race`` and ``maint_flush_random`` (seed 1
each), and the 256-set build passed ``smoke``. With ``B_BOUND`` lowered to
3 cycles by hand, ``random_pressure`` failed on ``b_bound``.

A bind into ``hs_ingress_rd`` ages every read tracker entry and every
picked read as the read harness does, and checks each last R beat at the
port against ``R_BOUND`` (4,096 cycles by default, for the same reason).
With it, the full build passed ``smoke``, ``random_pressure``,
``reset_traffic``, ``random_errors`` and ``atomic_refused``, and the
256-set build passed ``smoke`` and ``random_errors`` (seed 1 each). With
``R_BOUND`` lowered to 3 cycles by hand, ``random_pressure`` failed on
``r_bound``.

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
28 s user, 24 s system) and 21.6 minutes of wall time. The three eviction
tasks were measured again on their own after the harness was rewritten, as
were the two new ingress tasks (``make formal-evict.bound`` and the like, on
the same shared machine).
They replace ``evict.bmc`` (339 s) and the old ``evict.prove`` (43 s), and
the two ingress tasks add 12 s. The two read tasks of the ingress harness
were measured the same way and add about 2 minutes (``ingress.read_prove``
took 118 s and 128 s, and 107 s in an earlier run of SymbiYosys by hand), so the whole run should now take about 23
minutes of processor time, which has not been measured as a whole. After
the read push stage and a grouped read pick were added, the four ingress
tasks were run again on their own (``make formal-ingress.read_prove`` and the
like, with a load average near 45). ``ingress.read_prove`` took 147 s, which
leaves its limit of 420 s below three times the longest time seen, and the
other three took 3 to 5 s each. PDR's
time varies from run to run (``tag.prove`` took 166 s and 179 s in earlier
runs), so each limit is at least three times the longest time seen and at
least two minutes. The two MSHR tasks were
measured on their own ``make formal-mshr.prove`` and ``make
formal-mshr.cover`` runs on the same machine, with a load average near 28.
They replace the three MSHR tasks of the earlier run (313 s of processor
time, limits of 1,320 s in all) and take 266 s, with limits of 810 s. The
induction takes 241 s with Yices and 67 s with Bitwuzla, while the cover
run is faster with Yices, so each task uses its faster solver.

The MSHR budgets added ``mshr.steps`` and ``mshr.ages`` and some helpers to
``mshr.prove``. All four MSHR tasks were then run on their own with their
make targets on the same shared machine, with a load average near 40, and
timed with ``time``: ``mshr.prove`` took 63 s and 65 s of processor time
(77 s in an earlier run of the same harness), ``mshr.steps`` 60 s and 61 s,
``mshr.ages`` 14 s and 16 s, and ``mshr.cover`` 110 s, which gives about
the same total as before. The table gives the first of each. The limit of ``mshr.prove`` went up to 240 s, three
times its longest run.

After the read copy took its own line register, ``helper_copy_line`` and
``helper_replay_line`` were added to ``mshr.prove``. The four MSHR tasks
were then run again on the same shared machine, with a load average
between 10 and 30. The first times below are from one ``make -j2 JOBS=2
formal-mshr.prove formal-mshr.steps formal-mshr.ages formal-mshr.cover``,
as each task's log gives them, and the second from each task run on its
own with its make target and timed with ``time``. ``mshr.prove`` took 73 s and 70 s of
processor time, ``mshr.steps`` 73 s and 70 s, ``mshr.ages`` 15 s and 14 s,
and ``mshr.cover`` 121 s and 92 s. The table gives the runs on their own.
Each is within a third of its limit.

Letting replays wait at the port changed the environment of every MSHR
task, gave ``mshr.prove`` four helpers and added ``mshr.holds``. The five
MSHR tasks were then run one after another with their make targets
(``make formal-mshr.prove`` and the like) on the same kind of shared
machine, with a load average near 30, and the table gives the processor
time that each task's log reports: ``mshr.prove`` 42 s, ``mshr.steps``
64 s, ``mshr.holds`` 159 s, ``mshr.ages`` 17 s and ``mshr.cover`` 100 s.
The limit of ``mshr.holds`` is 600 s, nearly four times its time, because
each further cycle of its run costs about 1.6 times the one before (a
longer run had spent 241 s when it finished its 31st cycle). The other MSHR tasks keep their
limits. The whole ``make formal`` run has not been measured again.

With the bound on holds dropped from ``mshr.prove`` and ``mshr.steps``,
the pass helpers added and the fetch and fill-operation handshakes allowed
to wait A\ :sub:`F` = 1 cycle, the five MSHR tasks were run on the
committed harness with their make targets (``make formal-mshr.prove`` and
the like), one or two at a time, on the same kind of shared machine with a
load average between 7 and 28. The table gives the processor time that
each task's log reports: ``mshr.prove`` 29 s, ``mshr.steps`` 74 s,
``mshr.holds`` 112 s, ``mshr.ages`` 10 s and ``mshr.cover`` 80 s. Timed
with ``time``, they took 30 s, 75 s, 112 s, 11 s and 81 s of user and
system time. Earlier runs of the same tasks during this work, on the
harness without the two covers of waiting handshakes, took 37 s, 69 s,
143 s and 15 s for the first four, and with A\ :sub:`F` = 0 35 s, 32 s,
102 s and 11 s. Every limit stays as it was and is more than three times
the longest of these. The whole ``make formal`` run has not been measured again.

``tag.rows`` was added later. With the recency rows moved there,
``tag.bmc`` checks only the MSHR lines and the commit timing. Each of the
four tag tasks was then run alone with its make target on the same loaded
machine: ``tag.bmc`` took 415 s, ``tag.prove`` 148 s, ``tag.cover`` 160 s
and ``tag.rows`` 34 s, 757 s together against 786 s for the three tag
tasks in the run above. The table gives these times for ``tag.bmc`` and
``tag.rows``. With the new tasks in ``tag.sby`` the harness was changed
again, but only inside their own defines. Afterwards ``make
formal-tag.rows`` passed (23 s and 15 s of processor time in two runs), as
did ``tag.prove`` (89 s), ``tag.cover`` (97 s) and ``tag.bmc`` (301 s),
each run alone with its make target.

Each bank's queue proof is split in three tasks that compose, as the MSHR
tasks do. ``queue0_rules`` proves the queue's own rules
(``helper_queue_order``, ``helper_queue_same``, ``helper_queue_held`` and
``helper_queue_span``). ``queue0`` takes them as proved and proves the gap
with the other helpers of `Bank queue budget`_, and ``queue0_age`` takes all
of those as proved and proves the age relation and the bound. The
``queue1`` tasks do the same for bank 1. Each of the six cuts the bank's
commit register (``commit_m_q``) and the harness's copies of the
configuration and of the maintenance offer to free values, and the gap and
age tasks also cut the registers of the lookup, check and decide stages
(``op_l_q``, ``op_c_q`` and ``op_d_q``), whose sets the rules task ties to
the queue's hold flags with those registers in place. A cut value is free,
so each model holds every behaviour of the harness and what it proves holds
for the harness too. Each script then deletes the cells outside the cone of
its properties and assumptions, because the cut bank's registers still feed
one another and would otherwise stay in the solver's problem, which took
the register bits of the model from 9,004 to 5,099, before the stage cuts.

The bank 0 task was first run whole, with every property in one task, at
depth 2. Its step had not ended with Yices after more than 18 minutes of
processor time, with Bitwuzla after 9 minutes, or with Yices and the cone
cut after 7 minutes of wall time, and PDR had proved 3 of its outputs after
a minute with the others timing out, when each run was stopped. Split and with Bitwuzla, the
parts ran by hand on the shared machine (load average between 10 and 25),
the bank 1 tasks with their make targets (``make formal-tag.queue1_rules``
and the like), timed with ``time``, and the bank 0 tasks from a copy of
``tag.sby`` that differed only in its file paths and in selecting the cone
in two commands, with the times that SymbiYosys reports. ``make
formal-tag.queue0`` was then run as well and passed in 1,845 s of user and
3 s of system time:

.. list-table::
   :header-rows: 1
   :widths: 16 20 30 14 20

   * - Task
     - Engine
     - Mode
     - Processor time
     - Limit
   * - ``tag.queue0_rules``
     - smtbmc (Bitwuzla)
     - k-induction, depth 2, the queue's rules
     - 422 s
     - 1,800 s
   * - ``tag.queue0``
     - smtbmc (Bitwuzla)
     - k-induction, depth 2, the gap and its helpers, rules taken as proved
     - 1,853 s
     - 5,600 s
   * - ``tag.queue0_age``
     - smtbmc (Bitwuzla)
     - k-induction, depth 2, the age relation and the bound, the rest taken
       as proved
     - 44 s
     - 300 s
   * - ``tag.queue1_rules``
     - smtbmc (Bitwuzla)
     - as ``queue0_rules``, bank 1
     - 515 s
     - 1,800 s
   * - ``tag.queue1``
     - smtbmc (Bitwuzla)
     - as ``queue0``, bank 1
     - 730 s
     - 5,600 s
   * - ``tag.queue1_age``
     - smtbmc (Bitwuzla)
     - as ``queue0_age``, bank 1
     - 44 s
     - 300 s

The six tasks took about 60 minutes of processor time together, and each
gap task alone more than the 10 minutes that a task of ``make formal`` may
take, so they stay outside it and run by hand. The two gap tasks differ
only in the bank they follow, and the solver's time for them differed by a
factor of 2.5, so their limits are three times the longer one. The proofs
of ``make formal`` have a budget of about 20 core-minutes in all (see the
README's CI time), which these tasks would more than double.

On the present RTL, where a bank passed over for the prediction slot has it
in the next cycle, the six tasks were run by hand with their make targets
beside other work and passed with 468 s, 1,095 s and 60 s of processor time
for bank 0 (``queue0_rules``, ``queue0``, ``queue0_age``) and 525 s, 991 s
and 48 s for bank 1. ``queue_case`` passed too.

The ``lines`` runs and the other runs reported above were made by hand
from ``formal/`` with a limit of 30 minutes of processor time for each
process, except the runs of ``lines`` and of the order harness in their cut
form, which had 15 minutes.

``tag.lines`` and ``order.prove`` joined ``make formal`` once the queue
selections were cut. Each was run alone with its make target on the shared
machine, with a load average near 28, and timed with ``time``: ``make
formal-tag.lines`` took 108 s of processor time (107 s user, 1 s system)
and 144 s of wall time, and ``make formal-order.prove`` 45 s (44 s user,
1 s system) and 80 s of wall time. Run again on the final harnesses, with
less load, they took 102 s and 35 s. The table gives the first runs. Their
limits are 600 s, three times the 191 s of the earlier version run by hand,
and 150 s. The whole ``make formal`` run has not been measured again.

``queue_case`` is run by hand too (``make formal-tag.queue_case``, limit
600 s), because it fixes every cycle of its stimulus and a change of the
RTL by one cycle would move the case rather than break the budget. With the
gap of 8 it failed ``queue_wait_gap`` after 138 s of processor time,
reporting the failure in its step 26 on the gap of 9 in cycle 25. On the
present RTL, whose queue sees an MSHR free a cycle late, the stimulus with
the free in cycle 20 failed ``queue_case_gap_reached`` in step 26 after
106 s of processor time (96 s user, 10 s system). With the free in cycle
19 the task passed in 88 s of processor time (82 s user, 6 s system) and
72 s of wall time, helpers included. Both runs were made with ``make
formal-tag.queue_case`` and timed with ``time``. Because
``queue_case_gap_reached`` asserts a gap of exactly 9 in cycle 25, the pass
shows that gap. A copy of the harness whose ``queue_case_gap_reached``
fails whenever cycle 25 is reached, run by hand with the task's script,
failed in step 26, so the fixed stimulus meets every assumption up to that
cycle and the pass is not vacuous. Its trace shows S guarding T from cycle
20 and issuing in cycle 25.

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
     - bounded, 15 cycles, MSHR lines and commit timing
     - 415 s
     - 1,500 s
   * - ``tag.lines``
     - smtbmc (Bitwuzla)
     - k-induction, depth 2, MSHR lines without the file, queue selections
       cut
     - 108 s
     - 600 s
   * - ``order.prove``
     - smtbmc (Bitwuzla)
     - k-induction, depth 2, queue order and selections
     - 45 s
     - 150 s
   * - ``tag.prove``
     - abc pdr
     - induction (PDR), commit timing only
     - 190 s
     - 600 s
   * - ``tag.rows``
     - smtbmc (Yices)
     - k-induction, depth 2, recency rows
     - 34 s
     - 120 s
   * - ``tag.cover``
     - smtbmc (Yices)
     - cover, up to 12 cycles
     - 141 s
     - 450 s
   * - ``evict.bound``
     - smtbmc (Yices)
     - k-induction, depth 18, writeback budgets
     - 85 s
     - 300 s
   * - ``evict.prove``
     - smtbmc (Yices)
     - k-induction, depth 3, seven properties and their helpers
     - 7 s
     - 120 s
   * - ``evict.cover``
     - smtbmc (Yices)
     - cover, up to 40 cycles
     - 9 s
     - 120 s
   * - ``mshr.prove``
     - smtbmc (Bitwuzla)
     - k-induction, depth 8, with helper invariants, replays held for any
       number of cycles
     - 29 s
     - 240 s
   * - ``mshr.steps``
     - smtbmc (Bitwuzla)
     - k-induction, depth 16, step budgets, the count of other replays and
       the pass helpers, replays held for any number of cycles, other
       helpers taken as proved
     - 74 s
     - 240 s
   * - ``mshr.holds``
     - abc bmc3
     - bounded, 30 cycles, step budgets, the earlier pass figure of 20
       and the count of other replays with replays held up to
       W\ :sub:`R`, helpers taken as proved
     - 112 s
     - 600 s
   * - ``mshr.ages``
     - smtbmc (Bitwuzla)
     - k-induction, depth 2, T\ :sub:`M` and T\ :sub:`T` with replays held
       up to W\ :sub:`R`, steps and helpers taken as proved
     - 10 s
     - 120 s
   * - ``mshr.cover``
     - smtbmc (Yices)
     - cover, up to 24 cycles (all reached by 17)
     - 80 s
     - 600 s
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
   * - ``ingress.prove``
     - smtbmc (Yices)
     - k-induction, depth 19
     - 5 s
     - 120 s
   * - ``ingress.cover``
     - smtbmc (Yices)
     - cover, up to 24 cycles
     - 8 s
     - 120 s
   * - ``ingress.read_prove``
     - smtbmc (Yices)
     - k-induction, depth 4, R budget and its helpers
     - 147 s
     - 420 s
   * - ``ingress.read_cover``
     - smtbmc (Yices)
     - cover, up to 20 cycles
     - 5 s
     - 120 s
