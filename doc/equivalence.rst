Equivalence of the layout netlist
=================================

The 256-set build goes to layout as a netlist in which each unit of the
slice stays a module of its own (``PNR_KEEP`` in ``tools/pnr.mk``). The tag
pipeline keeps its two tag banks, the data array its four data banks and the
prediction engine its four policies as modules a level further down. Each
kept module is built where it stands and keeps the ports of its RTL, so that
each can be proved alone. ``make eqcheck`` proves the routed netlist equal to
the RTL in two steps, and passes only if every job of both steps ends in a
proof.

Step one: synthesized netlist against the RTL
---------------------------------------------

``make eqcheck-modules`` reads the synthesized netlist
(``build/pnr/synth/hs_llc.v``) and runs one job for each of its modules, top
down from ``hs_llc``. Each job compares one netlist module with the RTL
module of its place, elaborated with the parameters of that place. The kept
modules below it are black boxes on both sides, and so are the RAM macros,
so they are compared at their pins. A module that synthesis wrote in several
variants (``hs_data_bank__ed16f485``, ``hs_pred_policy$1``) gets one job for
each variant. The job of ``hs_llc`` has the nine units as boxes and proves
the wiring between them, and the jobs of ``hs_tag_pipe``, ``hs_data_array``
and ``hs_pred_engine`` prove their own logic and the wiring of their banks
or policies.

The boxes of a job are named by their parameters, so a bank that was built
for bank 1 cannot stand in a place of bank 0. Each job claims that every
power-up state of the netlist module acts as some power-up state of the RTL
module, for every input sequence. The claim holds for the module alone with
free inputs, whatever its neighbours do.

The eviction unit (``hs_evict``) and the ingress (``hs_ingress``) are the
two exceptions. Synthesis merged some
of its registers that agree only after reset, such as the write pointers of
the AW FIFO and the W queue, and without the reset its job gave no answer in
469 s. Its job therefore starts from one clock with ``rst_ni`` low
(``EQ_FROM_RESET`` in ``tools/pnr.mk``), and its proof holds from reset.

The ingress keeps its per-row state in arrays of ``NUM_RDB_ROWS`` (160)
entries, which are read by 8-bit row numbers. A read past the end is
unknown in the RTL, and synthesis gives it some value. With unknowns taken
as free inputs, its job found no relation between the registers in 250 s.
Its job therefore lets the netlist fill every unknown value of the RTL
freely (``EQ_X_CHOICE``), and its proof holds wherever the RTL's value is
known. The ingress hands out only rows below ``NUM_RDB_ROWS`` and reads
only rows that it has handed out, and its assertions check in simulation
that each row it allocates was free (``alloc_row_free``) and each row
written is held (``rdb_write_held_row``).

A job fails if it finds a difference, gives no answer, runs past its wall
budget (``EQ_BUDGET``, 1,800 s by default), or crashes. A netlist module
that no job reached, or a box found on one side only, fails the step too.
``build/pnr/eqcheck/modules/summary.tsv`` lists every job.

Step two: routed netlist against the synthesized netlist
--------------------------------------------------------

Layout adds and resizes buffers, hold buffers and ties, and puts in taps and
fill. ``make eqcheck-routed`` compares the flow's final netlist
(``6_final.v``) with the netlist that the flow started from (its copy
``1_2_yosys.v``) gate to gate, with the registers paired one to one. Tap,
fill and decoupling cells are left out of a copy of the routed netlist
first, and the step refuses one that has a connection.
``make eqcheck`` also checks that the netlist of step two is byte for byte
the netlist of step one.

The layout also removes registers that nothing reads once the modules are
flattened, such as bits of the configuration that ``hs_regs`` drives and no
unit reads. Every register of the routed netlist must have its namesake in
the synthesized netlist, and every synthesized register without one must be
listed as removed in the layout's own record, which ``make eqcheck-routed``
writes from the ``.odb`` of the same stage (``6_final.odb``).

The two steps compose. Step two makes the routed netlist equal to the
synthesized netlist, register for register. Step one makes each module of
that netlist equal to its RTL module with its kept modules as boxes, and the
boxes stand for the same modules on both sides, so by induction from the
banks and policies up to ``hs_llc`` the synthesized netlist equals the RTL.
Because the eviction unit is proved from reset, the whole claim holds for
the slice after ``rst_ni`` has been low for one clock, which the slice
needs anyway, and for the ingress wherever its RTL reads a known value.

``make layout-netlist`` writes a Verilog netlist of an earlier stage of the
layout (``EQ_LAYOUT``, by default ``3_place.odb``), so that step two can be
tried before routing is done.

Results
-------

Step one ran in ``make eqcheck`` on the netlist of ``make pnr-synth`` at
seed 0 (551,073 cells, 89,650 registers), with two threads a job. The run
time is the wall time of a job, and the memory is the peak of the summed
resident memory of its processes, sampled each second. The cells of a
module do not include those of the kept modules below it.

.. list-table::
   :header-rows: 1

   * - Netlist module
     - RTL module and parameters
     - Cells
     - Result
     - Run time
     - Memory
   * - ``hs_llc``
     - ``hs_llc``
     - 12
     - equivalent
     - 2 s
     - 143 MB
   * - ``hs_regs``
     - ``hs_regs``
     - 19,298
     - equivalent
     - 13 s
     - 298 MB
   * - ``hs_steal_ctrl``
     - ``hs_steal_ctrl``
     - 10,234
     - equivalent
     - 20 s
     - 227 MB
   * - ``hs_maint``
     - ``hs_maint``
     - 21,006
     - equivalent
     - 24 s
     - 482 MB
   * - ``hs_pred_engine``
     - ``hs_pred_engine``
     - 85,017
     - equivalent
     - 447 s
     - 1,180 MB
   * - ``hs_ingress``
     - ``hs_ingress``
     - 41,373
     - equivalent
     - 89 s
     - 722 MB
   * - ``hs_mshr_file``
     - ``hs_mshr_file``
     - 71,983
     - equivalent
     - 558 s
     - 1,553 MB
   * - ``hs_tag_pipe``
     - ``hs_tag_pipe``
     - 5,285
     - equivalent
     - 2 s
     - 149 MB
   * - ``hs_data_array``
     - ``hs_data_array``
     - 1,767
     - equivalent
     - 2 s
     - 129 MB
   * - ``hs_evict``
     - ``hs_evict``
     - 34,203
     - equivalent from reset
     - 100 s
     - 779 MB
   * - ``hs_pred_policy``
     - ``hs_pred_policy``
     - 6,196
     - equivalent
     - 4 s
     - 218 MB
   * - ``hs_pred_policy$1``
     - ``hs_pred_policy``
     - 6,182
     - equivalent
     - 3 s
     - 183 MB
   * - ``hs_pred_policy$2``
     - ``hs_pred_policy``
     - 6,211
     - equivalent
     - 3 s
     - 187 MB
   * - ``hs_pred_policy$3``
     - ``hs_pred_policy``
     - 6,198
     - equivalent
     - 3 s
     - 199 MB
   * - ``hs_tag_bank__2eb8d551``
     - ``hs_tag_bank`` (``BANK`` 1)
     - 80,084
     - equivalent
     - 45 s
     - 645 MB
   * - ``hs_tag_bank__3c317907``
     - ``hs_tag_bank`` (``BANK`` 0)
     - 77,931
     - equivalent
     - 49 s
     - 685 MB
   * - ``hs_data_bank__ed16f485``
     - ``hs_data_bank`` (``BANK`` 0)
     - 19,401
     - equivalent
     - 23 s
     - 402 MB
   * - ``hs_data_bank__c5c32478``
     - ``hs_data_bank`` (``BANK`` 1)
     - 19,644
     - equivalent
     - 22 s
     - 372 MB
   * - ``hs_data_bank__14be3903``
     - ``hs_data_bank`` (``BANK`` 2)
     - 19,491
     - equivalent
     - 22 s
     - 415 MB
   * - ``hs_data_bank__e4358443``
     - ``hs_data_bank`` (``BANK`` 3)
     - 19,557
     - equivalent
     - 19 s
     - 428 MB

All 20 jobs passed, in 1,450 s of job time, and the step took 1,464 s in
all. The largest job took 1,553 MB. The first run of the eviction unit's
job, without the reset, gave no answer after 469 s and 1,069 MB.

No routed netlist of the present RTL existed yet, so step two of
``make eqcheck`` failed for want of ``6_final.odb`` and ``6_final.v``, as it
must, and so ``make eqcheck`` failed. Step two was tried instead on a
layout of the same synthesized netlist, whose copy ``1_2_yosys.v`` is byte
for byte the netlist of step one, and which stopped in global routing with
congestion. ``make layout-netlist`` wrote the netlists of its
``3_place.odb`` and ``4_cts.odb`` (5 s each), and ``make eqcheck-routed``
with ``EQ_ROUTED``, ``EQ_ROUTED_DB`` and ``EQ_GOLDEN`` naming the netlist,
the ``.odb`` of the same stage and that ``1_2_yosys.v`` compared each with
the synthesized netlist. The ``.odb`` that the failed global routing left
holds the same netlist as ``4_cts.odb``.

.. list-table::
   :header-rows: 1

   * - Netlist read
     - Cells, taps left out
     - Registers
     - Result
     - Run time
     - Memory
   * - After placement (``3_place.odb``)
     - 636,995, of which 52,739 buffers, 14,586 ties and 276 macros
     - 89,409 paired, 241 removed by the layout and listed in its record
     - equivalent
     - 37 s (53 s for the target)
     - 1,880 MB
   * - After the clock tree and its repair (``4_cts.odb``)
     - 635,792, of which 53,304 buffers, 258 clock inverters, 14,586 ties
       and 276 macros
     - as after placement
     - equivalent
     - 76 s (94 s for the target)
     - 2,153 MB

Both were proved with every register paired, and each
left out 114,485 tap cells.

Two later layout runs reached a routed netlist. On the third, on the RTL
with the registered ingress read push, ``make eqcheck`` ran whole and passed
in 1,225 s: step one proved all 20 modules, the eviction unit from reset,
and step two proved the routed netlist against the synthesized one in 101 s
and 2,298 MB. On the fourth, on the RTL with a maintenance hold that was
taken out again afterwards, ``make eqcheck-modules`` proved all 20 modules
in 1,176 s
and ``make eqcheck-routed`` the routed netlist in 120 s and 2,308 MB, each
run on its own. On the present RTL, with the 160-row read data buffer,
``make eqcheck`` ran whole and passed in 915 s: step one proved all 20
modules, the eviction unit from reset and the ingress where its RTL is
known, and step two proved the routed netlist in 29 s and 2,285 MB. Before
the ingress's job took the RTL's unknown values as free choices, it gave no
answer in 250 s.

Planted differences
-------------------

Each step was run once on a copy of a netlist with one gate changed from
``AND2x2_ASAP7_75t_R`` to ``NAND2x1_ASAP7_75t_R``, which has the same
pins. Both checks reported the difference.

.. list-table::
   :header-rows: 1

   * - Step
     - Copy and change
     - Command
     - Result
   * - One
     - the synthesized netlist, instance ``_18393_`` of ``hs_regs``
     - ``make eqcheck-modules PNR_NETLIST=COPY EQ_ONLY=hs_regs``
     - difference found in 8 s and 320 MB, at output ``prdata_o[0]``
   * - Two
     - the netlist after placement, instance ``u_evict/_30078_``
     - ``make eqcheck-routed EQ_ROUTED=COPY`` and the other two variables
       as above
     - difference found in 36 s and 1,924 MB, at the data pin of
       ``u_evict.u_wbb.u_rsv.idx_q[4]``
