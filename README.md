# Halstead-LLC

Halstead-LLC is one slice of a last-level cache: 2 MB, 16 ways, 64-byte lines,
64 MSHRs, an AXI5 subordinate port, an AXI4 manager port and APB registers.
Tags and data carry SECDED. Replacement is decided by four perceptron reuse
predictors with their samplers, which compete for leader sets by set stealing,
following *Dynamic Set Stealing to Improve Cache Performance*. Every
replacement decision is taken when an operation commits in the tag pipeline,
so a transaction-level model fed in commit order agrees with the RTL on every
hit, miss, bypass, victim and counter.

```
             AXI5 subordinate (256-bit, 12-bit ID, AxUSER pc/partition)
                                   |
                            +-------------+
                            |   ingress   |  read trackers, RDB, write slots, WDB,
                            +-------------+  atomic decode, per-ID order of R and B
                        bank 0 |       | bank 1
                  +-----------------------------+      +---------------------+
  APB --> regs -->|  tag pipeline (two banks):  |<---->| prediction engine,  |
     cfg, counters|  issue, lookup, check,      |      | 4 samplers, training|
     maintenance->|  decide, commit             |<---->| set-stealing control|
                  +-----------------------------+      +---------------------+
                     |            |           |
             data ops|  MSHR alloc|  WBB alloc|
                     v            v           v
               +------------+ +-----------+ +---------------------+
               | data array | | MSHR file |-| WBB, outstanding    |--> AXI4 manager
               | 4 banks,   |<| fills     | | writes, fetches     |    (256-bit)
               | atomic ALUs| +-----------+ +---------------------+
               +------------+
```

The design is described in `doc/specification.rst`, its ports and registers
in `doc/interface.rst`, and the review of the plan in `doc/design_review.rst`.
The equivalence check of the layout netlist is described in
`doc/equivalence.rst`.

## Features

* AXI5 subordinate with INCR, WRAP and single-beat FIXED bursts of any size up
  to 256 bits inside one line, per-ID ordering of R and B, exclusives answered
  OKAY, and a refused burst answered SLVERR with no effect.
* AXI5 atomics (AtomicStore and AtomicLoad with all eight functions in both
  endiannesses, AtomicSwap, AtomicCompare up to 32 bytes) executed as one
  indivisible read-modify-write of a row in a three-stage ALU beside each
  data bank. They are predicted like reads, hit, miss and replay after the
  fill, or are computed on the fill data and written around when no way is
  allocated.
* Two tag-pipeline banks of five stages that never stall after issue, with
  exact MSHR, writeback-buffer and outstanding-write checks at issue.
* 64 MSHRs, each holding up to 8 targets. A request to a line with a live
  MSHR is appended to its list at issue, and after the fill the targets
  replay into the filled way in arrival order. Reads merged onto a bypassed
  fill are served from that fill's data, so the line is fetched once, and the
  MSHR re-arms itself for any write or atomic behind them. A failed fill
  answers every target with SLVERR. Targets leave through a replay port of
  registered stages, and a replay held at issue by an outstanding write of
  its line gives way to the other MSHRs until that write retires.
* Four data banks of single-port SRAM with SECDED per 64-bit word,
  indivisible read-modify-write below a row, and correct-and-scrub.
  Uncorrectable tags are contained: the way never matches, is never evicted
  and is never written back. Every data error is logged with the address of
  its line and its words, and a dirty line with an uncorrectable word is
  written back without that word. The replacement state has parity per way
  and a permutation check, and a damaged row is reset, written back and
  logged.
* A 16-entry writeback buffer that forwards to later misses, a 64-entry
  outstanding-write table, and writebacks of one line sent in commit order.
* Four perceptron policies, each with ten hashed tables, seven per-PC tables
  and a sampler (20 ways, 32 for the third policy), a 16-entry history,
  training with exact visibility after 16 predicted commits, bypass,
  insertion and promotion thresholds, and a force-LRU mode.
* Set stealing between the four policies: six 64-bit pair scores weighted by
  each policy's leader count, a steal threshold (0, stealing off, at reset),
  one pending steal, a minimum of leader sets, and re-seeding under traffic.
* Way partitioning by AxUSER partition ID, with an all-zero mask making a
  partition uncached.
* Maintenance through registers: clean, invalidate and clean-and-invalidate by
  address or by set and way, and a full flush that walks both tag banks,
  each issuing an operation at most every other cycle, while traffic goes on. Completion waits for
  the B response of every writeback the operation covers, and an invalidate
  by set and way clears a way held by an uncorrectable tag.
* APB registers for every threshold, feature descriptor, partition mask and
  leader count, applied at a configuration drain, plus event counters, error
  counts per kind, an error log that keeps the first event, and an interrupt.
  The software header is `sw/hs_llc_regs.h`.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Idle read hit, AR handshake to first R beat | 20 cycles | 16 cycles | `make test` (`fig_hit_latency`) |
| Random read hits | 0.5 lines per cycle | 0.500 | `make test` (`fig_hit_rate`) |
| Streaming misses, 64-byte reads, 100-cycle memory | 90% of read bandwidth | 100% | `make test` (`fig_stream`) |
| Streaming misses, 32-byte reads, with merging | 90% | 90.5%, no line fetched twice | `make test` (`fig_stream32`) |
| Eight 8-byte reads merged onto one bypassed fill | none set | one memory read | `make test` (`merge_bypass_once`) |
| Streaming misses, dirty victims | 90% | 100% | `make test` (`fig_stream_dirty`) |
| Scan-and-reuse trace, misses against force-LRU | 25% fewer | 45% fewer | `make test` (`fig_scan`) |
| Full flush of 4,096 dirty lines, against the manager port's write bound of 8,192 cycles | none set | 8,235 cycles (1.01 times the bound) | `make test` (`fig_flush`, 256-set build) |
| Replays of other lines while one re-arm waits 300 cycles for its line's B | none set | done at most 21 cycles after their fills | `make test` (`replay_hol`) |
| Composed completion bound, every checked request of the top-level tests | none over | none over; longest response 5,168 cycles (`atomic_pressure`), against a read's bound of 294,269 | `make test` |
| Synthesis of the full slice at 384 MHz, ideal clocks | 0 ps worst slack | -392 ps worst and -47.4 ns total at seed 0 (532,476 cells, 93,587 registers), -86 ps and -3.03 ns at seed 1 (535,378 cells) | `make synth`, `make synth SYNTH_SEED=1` |
| Line coverage of `rtl/` | 90% | 99.8% | `make coverage` |
| Branch coverage of `rtl/` | 90% | 99.4% | `make coverage` |
| Mutants killed | 30 rows, at most two waived | 57 killed, 2 proved equivalent, 2 waived (61 rows), and of the 4 rows added since, run alone, m78 to m80 killed and m81 survived | `make mutants`, `dv/mutants/run.sh m78 m79 m80 m81` |

The test figures are from the full 2 MB build in the simulator, seed 1, with
four policies and stealing off, except the flush, which runs on the 256-set
build with a 20-cycle memory write latency. Coverage is measured in
Verilator over the top-level tests of the 256-set build's lists
(`dv/tests_pnr.list` and `dv/regress_pnr.list`, each test once, 74 runs) and every unit
test, with the exclusions and their reasons in `dv/coverage/exclusions.txt`.

### Release checks of the 256-set build

These run outside CI. The layout figures are from two runs of the flow with
the commands of `make pnr`, run by hand stage by stage on a shared machine,
both on the netlist of an older RTL, from before the atomic ALUs stopped
carrying copies of the row down their stages (494,136 cells). The first run,
on four cores, made the floorplan and the placement and was stopped in the
hold repair after clock tree synthesis. The second, on six cores, started from
that placement with the present `syn/` constraints, which time each port from
a register beside it once the tree is built. It met setup and hold through
global routing, but detailed routing left violations at the pin edges of one
macro kind, and the final report stopped at extraction, so the slack of the
routed design at each corner was not measured and the release check fails.
The synthesis figures below (476,648 cells) are of the RTL after the ALU
change but before the registered replay port and the issue-path changes,
and `make gatesim` and `make xstart` ran on that netlist too. The present RTL
has not been synthesized at 256 sets nor laid out.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Synthesized cells and registers | none set | 476,648 cells, 84,549 registers (494,136 and 90,285 before the ALU change) | `make pnr-synth` |
| Registers of the four data banks | none set | 16,681 (22,417 before) | `make pnr-synth` |
| Macros | none set | 257 | `make pnr-synth` |
| Core area and utilization | none set | 604,830 um2 at 41.4% (standard cells 18.7%) after placement | `make pnr` (by hand, first run) |
| Cells after placement, with taps, ties and buffers | none set | 676,262 standard cells | `make pnr` (by hand, first run) |
| Setup slack after placement, worst corner | 0 ps or better | worst -154 ps, total -22.1 ns | `make pnr` (by hand, first run) |
| Hold slack after the clock tree, before repair, ports from the ideal edge | 0 ps or better | worst -778 ps at 53,896 endpoints | `make pnr` (by hand, first run) |
| Hold slack after the clock tree, before repair, ports from registers beside them | 0 ps or better | worst -35 ps at 43,108 endpoints | `make pnr` (by hand, second run) |
| Setup slack after the clock tree and its repair, both corners | 0 ps or better | +97 ps (first run, ports from the ideal edge: -293 ps at 360 endpoints) | `make pnr` (by hand, second run) |
| Hold slack after the clock tree and its repair, both corners | 0 ps or better | +3.3 ps, with 79,367 hold buffers (2.6% more cell area) | `make pnr` (by hand, second run) |
| Setup and hold slack after global routing and its repair | 0 ps or better | setup +166 ps, hold +0.02 ps, with 6,106 more hold buffers | `make pnr` (by hand, second run) |
| Router DRC violations | 0 | 1,797, all but 9 within 1 um of the 19 `fakeregfile_128x64` macros, 1,579 of them on M4 (1,791 in a second try with wires allowed off the tracks) | `make pnr` (by hand, second run) |
| Unrouted nets, and setup and hold at each corner after extraction | 0, and 0 ps or better | not measured: extraction refused the 258 shorts among the violations, so `syn/hs_corner_report.tcl` did not run | `make pnr` (by hand, second run) |
| Release check of the flow's reports | passes | fails (no per-corner report) | `make pnr` (by hand, second run) |
| Flow run time | none set | floorplan 4 and placement 49 minutes (first run, four cores); clock tree 5, global routing 2, detailed routing 3.4 (4.5 in the second try), fill and the final report up to its stop 1.3 (second run, six cores) | `make pnr` (by hand) |
| Routed netlist equal to the RTL | proved | no answer: the job, run on the routed netlist against the RTL it was synthesized from, was stopped by hand after 29 minutes, which counts as a failure | `make eqcheck` (by hand, second run) |
| Control outputs after reset from unknown registers | all known | all known for 200 cycles | `make xstart` |
| `gate_paths` on the synthesized netlist beside the RTL | passes | passes, and the netlist matches the RTL in all 828 cycles after reset on every handshake, the interrupt and every valid payload | `make gatesim` |

Hold before repair was split on a tree built from the same placement, timed
both ways. With the ports counted from the ideal clock edge, 6,691 endpoints
failed at the slow corner, all fed by ports (worst -778 ps), and at the fast
corner 9,245 port-fed endpoints (worst -489 ps) and 41,769 between registers
(worst -30 ps). Counted from registers beside them, the ports left 76 and 174
endpoints (worst -10 ps), and 42,710 endpoints behind registers still failed
at the fast corner (worst -30 ps). The 62 ports with no register beside them
are unused inputs and tied outputs, which keep the ideal edge. The registers
fail by the 50 ps clock uncertainty, which hold also pays, on paths of one or
two gates between neighbouring registers, mostly in the predictor engine and
the data array. The reset's recovery checks, timed from clock tree synthesis
on, began about 1.4 ns short at the slow corner, since placement had buffered
the reset as a chain about 2.9 ns long, and the setup repair after the tree
closed them.

## Using it

| Command | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the full, 256-set and proof builds |
| `make test` | unit testbenches (seed 1 and the seeds in a unit's own `seeds` file), the top-level list `dv/tests.list` on the full build and `dv/tests_pnr.list` on the 256-set build: every figure test, every directed test and one seed of each random test |
| `make regress` | all of `make test`, and the further seeds and repeats of `dv/regress.list` (full build) and `dv/regress_pnr.list` (256-set build), outside CI |
| `make elab` | synthesis reads the whole slice and refuses latches, loops and undriven or multiply driven nets |
| `make mutants` | the planted test bugs of `dv/mutants/mutants.tsv`, each in a copy of the RTL against its catching test |
| `make coverage` | line and branch coverage of `rtl/` in Verilator over the 256-set build's list and the unit testbenches, and the test plan's cover points |
| `make formal` | SymbiYosys proofs on the proof build (`doc/formal.rst`) |
| `make model` | the Murphi models of the line protocol (`doc/models.rst`, outside CI) |
| `make synth` | synthesis of the full slice at the slow corner, with a timing report (outside CI) |
| `make pnr` | synthesis of the 256-set build with every RAM as a macro, the layout flow of `syn/config.mk` to its final report, and the release check of its reports (outside CI) |
| `make eqcheck` | proof that the routed netlist of `make pnr` equals the RTL of the 256-set build, in the two steps below (outside CI, `doc/equivalence.rst`) |
| `make eqcheck-modules` | step one: each module of the synthesized netlist against its RTL module, kept modules below it and macros compared at their pins, one job a module |
| `make eqcheck-routed` | step two: the routed netlist against the synthesized netlist it was built from, registers paired |
| `make layout-netlist` | the Verilog netlist of a saved layout stage (`EQ_LAYOUT`), for step two before routing is done |
| `make gatesim` | the top-level test `gate_paths` with the synthesized netlist of the 256-set build running beside the RTL (outside CI) |
| `make xstart` | the synthesized netlist from unknown register contents through reset, with every control output known afterwards (outside CI) |

`make ci` (lint, test, elab, mutants, coverage and formal) is the test
command, and `.ci/run` runs it on a clean clone. The proofs and the coverage
build run beside lint, test, elab and mutants, which keep their order, and the
coverage runs follow. `JOBS` sets how many runs each stage starts at once and
is the machine's core count unless given. The tools behind each step and their
versions are in `tools/README.rst`.

### CI time

CI allows 120 minutes for one `.ci/run`, and the run must finish on a
two-core machine with a wide margin, so we budget processor time, about 90
core-minutes for the whole of `make ci`. Two `.ci/run` on clean clones of
the same tree ran side by side on one 8-core machine, each held to its own
cores with `taskset`, so `JOBS` followed the cores each was given:

| Run | Wall time | Processor time, user and system | Result |
| --- | --- | --- | --- |
| Six cores (`taskset -c 2-7`) | 28.2 minutes | 134.4 and 6.3 core-minutes | passed |
| Two cores (`taskset -c 0,1`) | 61.9 minutes | 118.6 and 4.4 core-minutes | passed |

Both passed lint, `make test` (158 runs: 28 unit, 121 of the full build
and 9 of the 256-set build, none known), elab, `make mutants`, the 17
proofs of `make formal` and `make coverage`. The two runs shared the
machine's memory and its other work, which raises the processor time of a
job (the same unit build took 1.7 times as long at a load of 30 as at 12),
and the six-core run, with more jobs at once, used more processor time than
the two-core one. An earlier run on eight cores, before this round's
proofs, tests and bound checks, took 37 minutes and 158 core-minutes.

The stage figures below were measured on the same shared machine with our
runs held to two cores, each after the last change to its stage. They add
up to less than the whole runs, because the tests, proofs and mutants have
grown since they were taken.

| Stage | Make target | Core-minutes | Budget |
| --- | --- | --- | --- |
| Lint, three builds | `make lint` | 1.2 | 5 with elab |
| Elaboration | `make elab` | under 0.1 | |
| Unit testbenches, 28 runs | `make test` | 2.2 | 25 |
| Full build, top-level list | `make test` | 27.1 (102 runs, now 129) | |
| 256-set build, top-level list | `make test` | 2.7 (8 runs, now 9) | |
| Mutants | `make mutants` | 14.2 (59 rows, now 61) | 15 |
| Coverage, top-level conversion and compile | `make coverage-build` | 11.6 and 12.3 (74 tests, 101.2 MB of C++) | 25 |
| Coverage, unit builds | `make coverage-build` | 13.5 | |
| Coverage runs | `make coverage-runs` | 7.7 (102 runs) | |
| Proofs | `make formal` | not measured as a whole, about 23 from the task times in `doc/formal.rst` (19 tasks) | 20 |

The coverage build takes only the 74 tests that the coverage runs use,
compiles the testbench's processes at `-O0`, the design at `-O1` and the unit
testbenches at `-O0` or `-Og`, and shares one compiled runtime among the unit
builds (`dv/coverage/README.rst`). Before that it held all the tests in
115.5 MB of C++, and its compile alone was estimated at 55 core-minutes. A
top-level run in the simulator spends little time compiling (three runs of `smoke` took 8.2 s in
all), and the simulator's batch mode, which would share one compile,
refuses the random two-state start that every top-level test uses. Each
mutant run and each proof is limited by the processor time of its
processes (`MUTANT_TIMEOUT`, and each task's limit in the Makefile), with a
wall-clock limit that only catches a hang. The further seeds and repeats in
`make regress` account for about 53 core-minutes, and `make regress` has
not been run as a whole.

| Folder | Contents |
| --- | --- |
| `rtl/` | the RTL and its file lists (`hs_llc.f`, `hs_llc_pnr.f`, `hs_llc_formal.f`) |
| `dv/` | reference model, testbench, top-level tests, unit testbenches, coverage, mutants, gate-level harnesses |
| `formal/` | proof harnesses and the bind module of the proved properties |
| `model/` | Murphi models of the line protocol |
| `doc/` | specification, interface, design review, models, formal, mutants |
| `sw/` | register header |
| `syn/` | constraints and the layout configuration |
| `tools/` | tool commands and versions |

## Known issues

This tree is not a release. The full slice misses timing in synthesis, the
layout of the 256-set build and its equivalence check fail, and no
per-request completion bound is proved. Nothing listed below is a known
data corruption. Three starvation cases are known, in which a request waits
for as long as a competing stream lasts, and their tests are listed as
known issues (the first three entries below).

* `starve_set_hold` (full build): with one MSHR left to bank 0, read X to a
  set that a stream of full-line write hits holds every 5 cycles loses each
  freed MSHR to younger partition-1 reads of other sets. X waited the whole
  2,500-cycle window at memory latencies 41, 42 and 44 against a limit of
  2,000 cycles, and was answered at 40 and 43.
* `starve_flush_read` (256-set build): during a full flush whose bank-0 walk
  issues every other cycle on valid lines, a read hit to bank 0 was not
  answered within 100 cycles at any of eight arrival offsets, and each
  waited at least 400 cycles while the walk went on.
* `starve_maint_clean` and `starve_maint_inval` (full build): a clean or an
  invalidate by address of an uncached line with a stream of partial writes
  appended to its MSHR did not complete within the 3,615 cycles derived for
  it, nor in the 7,233 cycles that the stream ran, and completed only after
  the stream stopped.

* `make ci` is over its processor budget of about 90 core-minutes. The last
  `.ci/run` on six cores used 140.7 core-minutes and the one held to two
  cores 123.0 in 61.9 minutes of wall time, about half of CI's limit (see
  CI time). The largest parts are the full build's top-level list, the
  coverage build and the proofs.
* Timing is not closed on ideal clocks. The last `make synth` of the full
  slice at seed 0 (532,476 cells, 93,587 registers) gives a worst slack of
  -392 ps and a total negative slack of -47.4 ns at 2,604 ps, and at seed 1
  (`make synth SYNTH_SEED=1`, 535,378 cells) -86 ps and -3.03 ns. At seed 0
  the worst endpoint is the maintenance unit's error register, reached from
  the WBB valid bits (-392 ps), and the next are the MSHR target counts from
  the same bits (-114 ps). At seed 1 the worst are the MSHR target list's
  read flags, reached from the OWT valid bits (-86 ps). The ingress meets
  at both seeds, with +274 ps and +310 ps at its worst endpoint (the WDB
  read register, from a data bank's queue), since its read push loads the
  bank queues from a registered stage and its read pick searches in groups.
  On the RTL before that change the same two seeds gave -381 ps and
  -111 ps, with the ingress's bank request skid buffers failing at seed 0.
  Each edit of the text draws the gates anew, and paths near zero move by
  up to about 300 ps between draws, so a result at one seed says little
  about the next.
* The layout of the 256-set build (`make pnr`) misses. Its best run so
  far, from the first run's placement of the older netlist, met setup and
  hold after the clock tree (+97 ps and +3.3 ps) and after global routing
  (+166 ps and +0.02 ps), both on estimated wires, but detailed routing left
  1,791 violations. All but 9 lie on the pin edges of the 19
  `fakeregfile_128x64` macros (the ingress read descriptors and read data
  buffer, the MSHR target lists and the tag pipeline's state), whose signal
  pins sit three M4 tracks apart between the ends of the macro's own M4
  supply straps, so the router finds no clean way into some of them. The
  final report then stopped at extraction, which refuses a layout with
  shorts, so no routed slack, unrouted net count or per-corner report
  exists. Before repair the worst paths were the reset's recovery checks
  (-1,409 ps at the slow corner, through a chain of buffers about 2.9 ns
  long that placement built while the reset was untimed) and, between
  registers, the predictor's partial sums and the tag pipeline's commit
  registers. The repair after the tree closed them all. Hold took 85,473
  buffers, since about 42,700 registers one or two gates from a neighbouring
  register fail hold at the fast corner by up to 30 ps under the 50 ps clock
  uncertainty. The netlist of the present RTL has not been placed.
* Equivalence of the routed netlist has not been proved. The job of `make
  eqcheck`, run by hand on the routed netlist of the run above against the RTL
  that it was synthesized from, with two threads, gave no answer in 29 minutes
  and was stopped by hand, which counts as a failure. `make eqcheck` itself
  needs a layout of the present RTL. Earlier trials of the same job on the
  synthesized netlist gave no answer either: two beside the layout were
  stopped after 19 and 12 minutes because they held 7 to 8 GB on a shared
  machine, and one on the current RTL was stopped after 39 of its 60 minutes.
* A unit synthesis of the tag pipeline (`make synth-unit UNIT=hs_tag_pipe`)
  gives -67 ps on ideal clocks, into the commit register from the
  `mshr_holds_way_i` port with 15% of the period at the port. Its issue
  ports meet with +45 ps (`wbb_take_o`). Seeds 1 and 2 give -75 ps and
  -230 ps, both from `pred_partial_i` into the commit register, a path that
  moves by the draw alone.
* 32-byte streaming reaches 90.5% of the read bandwidth against 90%, with
  the one-prediction slot about 90% busy, so the figure has little margin.
* After a clean, accesses to the line wait at issue while its writeback is in
  the outstanding-write table, about one memory write latency. During a flush
  maintenance and queued requests take turns in each bank.
* Mutant row m81, which holds maintenance in more of the cycles in which the
  other bank takes the prediction slot, survives `maint_flush_drain`. It
  only slows a walk under traffic, and no test measures that closely enough.
* A maintenance operation by set and way waits while an MSHR holds its way,
  and that MSHR keeps taking appends. A requester that keeps accesses to the
  line in that way outstanding, sending a new one whenever one completes,
  can keep the MSHR live and the operation, a flush included, waiting for as
  long as it does. Operations by address stop the appends of their MSHR and
  do not wait this way.
* A bank issues maintenance at most every other cycle, so a flush takes at
  least as many cycles as the slice has lines, even when few of them are
  dirty (4,096 cycles on the 256-set build, 32,768 on the full build).
* A full flush covers every writeback in flight while it runs, including
  evictions of other traffic, so a writeback error or a damaged word in any of
  them sets `MAINT_STATUS.ERROR`.
* Each data bank has one ALU result register, so a second atomic in a bank
  waits until the first one's write has issued. Atomics to one bank run at
  one per five cycles at best, while other accesses of the bank pass them.
* Two flipped bits among one way's reuse and lastmiss bits are not
  detected. The row is still a permutation, so only predictions are affected.
* The scan-and-reuse figure is set for the full build. On the 256-set build
  the same trace gives 15% fewer misses than force-LRU.
* No per-request completion bound is proved. Of the proof build's bound
  (`doc/specification.rst`), issue to commit, the writeback budget (80
  cycles), the MSHR and target budgets (448 and 224 cycles, with each write
  of a line bounded by the writeback budget) and both response budgets (16
  cycles for B, 3,844 for R) are proved by k-induction. The bank queue
  budget (143 cycles, and the wait for reservations and credits that the
  pass limit bounds, which is counted by hand) holds only under conditions
  stated beside it. Its k-induction with helper invariants (`make
  formal-tag.queue0` and `make formal-tag.queue1`, outside `make formal`)
  passes its base case of 8 cycles for bank 0, but the induction step did
  not end within 30 minutes of processor time, so the budget is not proved.
  The MSHR proof takes every fetch, fill operation and replay in the cycle it
  is offered unless the replay gives way, and its memory returns each owed
  beat within 2 cycles, so the MSHR budgets are proved for that environment
  only.
* The one-MSHR-per-line property at the pipeline level is bounded at 15
  cycles (`tag.bmc`), short of the 21 cycles of a whole miss, fill and
  replay, so the first merged replay and re-arm lie beyond it. The tag
  pipeline's allocation rule, and one MSHR per line, are proved by
  k-induction without the MSHR file, on the file's guarantees to the
  pipeline (`make formal-tag.lines`), but that run takes 31 minutes of
  processor time and stays outside `make formal`. One of those guarantees,
  that a re-arm replay carries its MSHR's line, is checked in simulation
  only. The recency
  rows of both banks, the MSHR file's merged-target and fetch properties,
  and every writeback property are proved by induction (`doc/formal.rst`).
* The slice testbench checks the composed bound on every request
  (`dv/tb/hs_tb_bound.sv`), but with the bank queue's interim budget a read's
  bound is 294,269 cycles in both builds against a longest response of 5,168
  cycles seen in the tests, so it catches hangs and starvation only.
  Requests outstanding across maintenance, configuration drains, resets or
  stalled models are not checked (218,026 of the full list's responses).
* The R response budget counts a refused burst of 256 beats for every read
  ahead, so it is far above what reads within the rules need.
* The Murphi pipeline model checks the registered replay port and giving
  way at three requests. A waiting MSHR with two or more targets in the port
  needs five requests, which no run reaches, so only `dv/unit/mshr` covers
  the drop of later targets.
* `giveway_b_cycle` does not reach the exact collision of design review row
  P1 at the top level, because the evicted line's write is given its OWT
  entry before the waiting write gives way. The MSHR unit test checks the
  fix directly.
* `make formal` takes about 23 minutes of processor time by the task times
  in `doc/formal.rst` (not measured as a whole), over the 20 aimed at for a
  two-core CI machine.
