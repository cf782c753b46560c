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
  MSHR, writeback-buffer and outstanding-write checks at issue that see
  every allocation of the cycle before, and the free of an MSHR or the end
  of a write at most one cycle late. The
  prediction slot goes to a predicted replay first, then to a bank passed
  over in the cycle before, then to a bank whose lookup slot is about to
  close for a tag write, and otherwise alternates between the banks. A
  queued request that younger lookups have passed four times is not passed
  again. A replay that
  waits at issue keeps its set from other lookups and from maintenance, and
  while a predicted replay waits for the prediction engine its bank issues
  only appends.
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
  each issuing an operation at most every other cycle, while traffic goes
  on and without holding off a read that could issue for more than eight of
  its bank's walk operations. Completion waits for the B response of every
  writeback the operation covers, an operation stops appends to the MSHR
  that it waits for (by set and way once that MSHR has taken eight during
  the wait), and an invalidate by set and way clears a way held by an
  uncorrectable tag.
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
| Streaming misses, 32-byte reads, with merging, first R beat 100, 101 and 102 cycles after AR | 90% | 93.5%, 93.7% and 93.6%, no line fetched twice | `make test` (`fig_stream32`) |
| Eight 8-byte reads merged onto one bypassed fill | none set | one memory read | `make test` (`merge_bypass_once`) |
| Streaming misses, dirty victims | 90% | 100% | `make test` (`fig_stream_dirty`) |
| Scan-and-reuse trace, misses against force-LRU | 25% fewer | 45% fewer | `make test` (`fig_scan`) |
| Full flush of 4,096 dirty lines, against the manager port's write bound of 8,192 cycles | none set | 8,236 cycles (1.01 times the bound) | `make test` (`fig_flush`, 256-set build) |
| Replays of other lines while one re-arm waits 300 cycles for its line's B | none set | done at most 21 cycles after their fills | `make test` (`replay_hol`) |
| Composed completion bound, every checked request of the top-level tests | none over | none over; longest response 5,945 cycles (`atomic_pressure`), against a read's bound of 23,284,861 in `smoke` | `make test` |
| Synthesis of the full slice at 384 MHz, ideal clocks | 0 ps worst slack | +39.9 ps worst and no negative slack at seed 0 (556,518 cells), -364.6 ps and -221.2 ns total at seed 1, -121.4 ps and -6.99 ns at seed 2 | `make synth`, `make synth SYNTH_SEED=1`, `make synth SYNTH_SEED=2` |
| Synthesis of the 256-set build, units kept, ideal clocks | 0 ps worst slack | -142.4 ps and -46.0 ns at seed 0 (567,639 cells), -188.5 ps and -25.7 ns at seed 1, -31.4 ps and -0.29 ns at seed 2 | `make pnr-synth` (seed 0 as the first step of `make pnr`), with `SYNTH_SEED=1` and `=2` |
| Line coverage of `rtl/` | 90% | 99.8% (4,011 of 4,020) | `make coverage` |
| Branch coverage of `rtl/` | 90% | 99.3% (1,144 of 1,152) | `make coverage` |
| Mutants killed | 30 rows, at most two waived | 83 killed, 3 proved equivalent, 2 waived (88 rows) | `make mutants` |

The targets are for the full build, with no two outstanding reads sharing
an ID. The layout and proof builds have none. The test figures are from the
full 2 MB build in the simulator, seed 1, with four policies and stealing
off, except the flush, which runs on the 256-set build with a 20-cycle
memory write latency. Coverage is measured in
Verilator over the top-level tests of the 256-set build's lists
(`dv/tests_pnr.list` and `dv/regress_pnr.list`, each test once, 75 runs) and every unit
test, with the exclusions and their reasons in `dv/coverage/exclusions.txt`.
Synthesis buffers and sizes every net of four or more data pins before it
reports (`tools/synth.tcl`). The worst path of each synthesis run:

| Run | Worst endpoint, from |
| --- | --- |
| `make synth`, seed 0 | an MSHR's target count, from a bank 0 queue entry's valid bit through the bank's issue decision and the grant (met) |
| `make synth`, seed 1 | an MSHR's state, from a bank 0 queue entry's valid bit through the issue decision and the grant |
| `make synth`, seed 2 | an MSHR's state, from a bank 0 queue entry's valid bit through the issue decision and the grant |
| `make pnr-synth`, seed 0 | a target list's read flag in the MSHR file, from an MSHR's valid bit |
| `make pnr-synth`, seed 1 | an MSHR's state, from a bank 0 queue entry's valid bit through the issue decision and the grant |
| `make pnr-synth`, seed 2 | bank 0's commit register, from its commit stage's valid bit |

### Release checks of the 256-set build

These run outside CI. `make pnr` synthesizes the 256-set build with each unit
kept as a module of its own (the tag banks, data banks and policies a level
further down) and lays it out in one command, from synthesis to the flow's
merged GDS and the release check of its reports and GDS. Synthesis buffers
and sizes every net that reaches four or more data pins before it reports,
as layout will, so its slacks count those trees (`tools/synth.tcl`). Hold
is repaired to 20 ps of slack over the clock's 50 ps of uncertainty on
every endpoint and to 60 ps at the macros' clock pins, and the final check
times hold with the same 50 ps as setup (`syn/hs_pre_cts.tcl`,
`syn/hs_post_grt.tcl`). The fakeram and fakeregfile macros have abstracts
only, so their layouts are empty cells in the merged GDS
(`GDS_ALLOW_EMPTY` in `syn/config.mk`). The port budgets and the skew to a
neighbour's register that the sign-off covers are in `doc/interface.rst`
("Port timing").

`make pnr` was run whole on the present RTL, on four cores of a shared
machine, and passed its release check. Its netlist was then checked by the
equivalence check, the gate-level test and the X-start check, each by its
own make target.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Synthesized cells and registers | none set | 567,639 cells, 94,035 registers, 297 macros | `make pnr-synth` |
| Core area and utilization after routing | none set | 859,362 um2 at 33.2%, 960,762 standard cells with taps, ties and buffers | `make pnr` |
| Router DRC violations and unrouted nets | 0 and 0 | 0 and 0 | `make pnr` |
| Setup slack after extraction, WC and BC | 0 ps or better | +60.0 ps and +781.4 ps | `make pnr` |
| Hold slack after extraction at 50 ps of uncertainty, WC and BC | 0 ps or better | +13.6 ps and +2.0 ps | `make pnr` |
| Hold slack of the port paths, WC and BC | 0 ps or better | +13.6 ps and +9.1 ps (inputs), +113.1 ps and +46.3 ps (outputs) | `make pnr` |
| Merged GDS | written | written, 1,331 MiB, the macros as empty abstracts | `make pnr` |
| Release check of the flow's reports and GDS | passes | passes | `make pnr` |
| Hold buffers | none set | 132,013 after the clock tree and 11,837 after global routing | `make pnr` |
| Maximum slew in the final report | none set | no violation, worst slack +7.6 ps against 320 ps | `make pnr` |
| Flow run time, four cores | none set | 22.5 minutes, 19 of them layout, 10.3 GB at most | `make pnr` |
| Routed netlist equal to the RTL | proved | proved: every one of its 20 modules (the eviction unit from reset only, the ingress where its RTL is known), then the routed netlist against the synthesized one in 29 s and 2.3 GB, 915 s in all | `make eqcheck` |
| `gate_paths` on the synthesized netlist beside the RTL | passes | passes, 831 cycles compared with no mismatch on every handshake, the interrupt and every valid payload | `make gatesim` |
| Control outputs from unknown registers through reset and first traffic | all known | all known for 842 cycles, through `INIT_DONE` at cycle 512, two reads, a full-line write, a clean and nine APB accesses, each within its cycle limit | `make xstart` |

The flow's run time depends on the load of the shared machine.
The `fakeregfile_128x64` register file is left out because the router
cannot enter its pins cleanly: its M4 supply straps end 0.024 um inside the
pin edge, so a via's M4 pad on a pin level with a strap breaks M4 spacing
(236 to 445 violations in a trial outside the repository at every setting
tried), while the grids of `fakeregfile_64x64` that the RAM wrapper now
builds for the larger arrays (three rows of them for the 160-row read data
buffer) route clean.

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
| `make pnr` | synthesis of the 256-set build with every RAM as a macro and each unit kept as a module, the layout flow of `syn/config.mk` to its merged GDS, and the release check of its reports and GDS (outside CI) |
| `make eqcheck` | proof that the routed netlist of `make pnr` equals the RTL of the 256-set build, in the two steps below (outside CI, `doc/equivalence.rst`) |
| `make eqcheck-modules` | step one: each module of the synthesized netlist against its RTL module, kept modules below it and macros compared at their pins, one job a module |
| `make eqcheck-routed` | step two: the routed netlist against the synthesized netlist it was built from, registers paired |
| `make layout-netlist` | the Verilog netlist of a saved layout stage (`EQ_LAYOUT`), for step two before routing is done |
| `make gatesim` | the top-level test `gate_paths` with the synthesized netlist of the 256-set build running beside the RTL (outside CI) |
| `make xstart` | the synthesized netlist from unknown register contents through reset, the initialisation walk, a read miss, a full-line write, a read of the written line, a clean by address and APB accesses, with every control output known in every cycle and each step within its cycle limit (outside CI) |

`make ci` (lint, test, elab, mutants, coverage and formal) is the test
command, and `.ci/run` runs it on a clean clone. The proofs and the coverage
build run beside lint, test, elab and mutants, which keep their order, and the
coverage runs follow. `JOBS` sets how many runs each stage starts at once and
is the machine's core count unless given. The tools behind each step and their
versions are in `tools/README.rst`.

### CI time

CI allows 120 minutes for one `.ci/run`, and the run must finish on a
two-core machine with a wide margin, so we budget processor time, about 90
core-minutes for the whole of `make ci`. The last `.ci/run` was made on a
clean clone of the present tree, but for this README's figures and a
check added to the module equivalence script, which CI does not run, with an
empty HOME on eight cores of a shared machine. It passed in 18.0 minutes
with 93.7 and 4.6 core-minutes of user and system time. It passed lint, `make test` (199 runs, none failed and none known),
elab, `make mutants` (88 rows: 83 killed, 3 proved equivalent, 2 waived),
the 22 proofs of `make formal` (1,215 s of process time by the proof tool's
own summaries) and `make coverage` (99.8% of lines and 99.3% of branches).
The runs kept here, on the same machine while it was loaded, the first two
held to their cores with `taskset`:

| Run | Wall time | Processor time, user and system | Result |
| --- | --- | --- | --- |
| Six cores (`taskset -c 2-7`), an earlier tree | 28.2 minutes | 134.4 and 6.3 core-minutes | passed |
| Two cores (`taskset -c 0,1`), the same tree | 61.9 minutes | 118.6 and 4.4 core-minutes | passed |
| Eight cores, the present tree | 18.0 minutes | 93.7 and 4.6 core-minutes | passed |

The runs shared the machine's memory and its other work, which raises the
processor time of a job (the same unit build took 1.7 times as long at a
load of 30 as at 12). No two-core run of the present tree was made.

The stage figures below were measured on the same shared machine with our
runs held to two cores, each after the last change to its stage. They add
up to less than the whole runs, because the tests, proofs and mutants have
grown since they were taken.

| Stage | Make target | Core-minutes | Budget |
| --- | --- | --- | --- |
| Lint, three builds | `make lint` | 1.2 | 5 with elab |
| Elaboration | `make elab` | under 0.1 | |
| Unit testbenches, 28 runs | `make test` | 2.2 | 25 |
| Full build, top-level list | `make test` | 27.1 (102 runs, now 149) | |
| 256-set build, top-level list | `make test` | 2.7 (8 runs, now 10) | |
| Mutants | `make mutants` | 14.2 (59 rows, now 82) | 15 |
| Coverage, top-level conversion and compile | `make coverage-build` | 11.6 and 12.3 (74 tests then, 101.2 MB of C++) | 25 |
| Coverage, unit builds | `make coverage-build` | 13.5 | |
| Coverage runs | `make coverage-runs` | 7.7 (102 runs) | |
| Proofs | `make formal` | 24.2 by the proof tool's summaries of the last `.ci/run` (22 tasks, eight cores, on a loaded machine) | 20 |

The coverage build takes only the 75 tests that the coverage runs use,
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

This tree is not a release. Timing is not closed before layout at five of
the six synthesis runs, and no per-request completion bound is proved.
Nothing listed below is a known data corruption or hang.

* Timing is not closed on ideal clocks. `make synth` of the full slice
  meets the clock at seed 0 (+39.9 ps, 556,518 cells) but gives -364.6 ps
  worst and -221.2 ns total at seed 1 and -121.4 ps and -6.99 ns at seed 2.
  `make pnr-synth` of the 256-set build, units kept, gives -142.4 ps and
  -46.0 ns at seed 0 (567,639 cells), -188.5 ps and -25.7 ns at seed 1 and
  -31.4 ps and -0.29 ns at seed 2. The failing paths run from a bank
  queue's entries through the bank's issue decision and the grant into the
  MSHR file's state, or from an MSHR's valid bit into its target lists, or
  through bank 0's commit stage. The grant's append and replay issue arrive
  late and fan out to every MSHR, so the next step would be to apply them
  in the MSHR file a cycle later, which changes the target counts that the
  MSHR proofs read. Three rounds of RTL changes on these paths have not
  closed them, and each edit of the text draws the gates anew, so a result
  at one seed says little about the next. The layout of the 256-set build
  meets setup with +60.0 ps at WC all the same (`make pnr`), since layout
  repairs what synthesis leaves.
* Hold is signed off with the clock's 50 ps of uncertainty as the only
  allowance for on-chip variation. No derate is applied, and one RC corner
  serves both WC and BC. The largest skew to a neighbour's register that
  the sign-off covers is in `doc/interface.rst` ("Port timing").
* `make eqcheck` proves the eviction unit's netlist equal to its RTL from
  reset only, because synthesis merged registers that agree only after
  reset. It proves the ingress's netlist equal to its RTL only where the RTL
  is known, because the ingress's 160-entry row arrays are read by 8-bit
  row numbers and a read past the end is unknown in the RTL
  (`doc/equivalence.rst`).
* No per-request completion bound is proved. Of the proof build's bound
  (`doc/specification.rst`), issue to commit, the writeback budget (80
  cycles) and both response budgets (16 cycles for B, 3,844 for R) are
  proved by k-induction. The MSHR and target budgets count a replay's wait
  in the replay register (W_R = 221 cycles, counted by hand) and a wait of
  up to A_F = 1 cycle at the MSHR file's fetch and fill-operation
  handshakes, which takes them to 13,718 and 9,069 cycles. They are proved
  by k-induction (`mshr.ages`) on step budgets that are themselves proved by
  k-induction with replays held for any number of cycles (`mshr.steps`).
  The pass budget so proved is 22 cycles in which the replay register is not
  held, and the earlier figure of 20 is checked only by a bounded run of 30
  cycles (`mshr.holds`). W_R and A_F are assumed and not proved, with
  A_F = 2 the induction of the fill-beat budget fails, and the harness's
  memory returns each owed beat within 2 cycles. At 4 MSHRs the proofs also
  pass on a copy whose replay pick does not rotate, so they do not show the
  rotation.
* The bank queue budget is proved with its bank holding every reservation
  and credit. A waiting request or an older entry issues within 9 cycles
  (PIPE_STAGES + 4), so the request waits at most T_Q = REQ_QUEUE_DEPTH
  (PIPE_STAGES + 5) - 1 = 159 cycles. This is proved by k-induction in three
  parts for each bank (`make formal-tag.queue0_rules`, `make
  formal-tag.queue0` and `make formal-tag.queue0_age`, and the same for
  queue1). They pass on the present RTL, run by hand (times in
  `doc/formal.rst`), and run outside `make formal`, which they would more
  than double. The earlier gap of 8 (143 cycles) left out an older
  entry that has been passed four times and guards the request once its own
  line is free while a younger request holds its set, which `make
  formal-tag.queue_case` reaches with a fixed stimulus (it passed on the
  present RTL). Whether the slice reaches that sequence has not been run. The wait W_Q for
  reservations and credits is counted by hand, and the budget excludes a
  guard that waits for a write-around of its own line, which holds the
  request until that write-around's AW goes out. The simulation bind checks
  the gap of 9 and the 159 cycles on every queue entry outside those cases.
  `queue_starve` keeps its limit of 143 cycles for the queue, which it has
  always met. In the cycle after an MSHR frees, the queue still sees the
  line held, so one younger lookup can pass an entry then without being
  counted by its pass limit. This was found by reading and is not in the
  count.
* One MSHR per line at the pipeline level is proved by k-induction in two
  halves that assume each other's rules. `tag.lines` proves the tag
  pipeline's allocation rule without the MSHR file, on the file's
  guarantees and on the queue selection rule that `order.prove` proves on
  one queue alone, and `mshr.prove` proves those guarantees and one MSHR per
  line in the file. That the halves compose is argued in `doc/formal.rst`,
  not checked by a tool, and the append rules that `mshr.prove` assumes are
  checked only in simulation. With the real MSHR file connected, the
  property is bounded at 15 cycles (`tag.bmc`), short of the 21 cycles of a
  whole miss, fill and replay. Both inductions run in `make formal`.
* The slice testbench checks the composed bound on every request
  (`dv/tb/hs_tb_bound.sv`), but a read's bound is 23,284,861 cycles in both
  builds against a longest response of 5,945 cycles in the tests
  (`atomic_pressure`), so it catches hangs only. Requests outstanding across
  maintenance, configuration drains, resets or stalled models are not
  checked (220,636 responses in the runs of `make test`, against 180,114
  checked).
* W_R still takes the prediction engine as ready, because the
  specification does not bound how long the engine stays not ready. A
  replay waiting in the replay register keeps its set and, while it waits
  for the engine, its bank's lookups (`replay_wait_engine`, which reads the
  bank's issue inside the slice and saw 56 lookups of the replay's set
  while it waited before the change). If no run of cycles in which the
  engine is not ready lasts more than E cycles, a predicted replay waits at
  most 4E cycles more than W_R. The engine of the RTL gives E = 2, read from
  the RTL and not proved. `release_replay_engine` drives the same case from
  the ports only and sees the replay's commit at most 14 cycles after its
  fill, but it cannot tell from outside that the engine was busy.
* A bank's maintenance yields to its queue after passing an eligible lookup
  eight times, so a read beside a flush walk waits for at most eight walk
  operations (`starve_flush_read`, at most 51 cycles from AR to the first R
  beat, `make test`). This slows flushes under traffic: in
  `maint_flush_random` a flush of the full build under traffic takes 43,000
  to 46,000 cycles against its floor of 32,768 (one line every two cycles in
  each bank; design review row L12).
* Three tests of the full build end close to the testbench's limit of
  200,000 cycles a test, each test's log giving its last cycle:
  `ecc_words_flush` at cycle 199,334 (six flushes of a nearly empty slice,
  each at the floor of 32,768 cycles), `maint_flush_random` at 195,770 at
  seed 1 (196,868 to 197,527 at seeds 2 to 4, run by hand) and
  `maint_flush_drain` at 183,212 (`make test` in the last `.ci/run`). A
  change that slows a flush walk by half a percent would fail
  `ecc_words_flush` by the watchdog, and one of a few percent
  `maint_flush_random`. The limit is the testbench's and is not raised.
* An access whose append a waiting maintenance operation has stopped waits
  in the queue until the MSHR frees, and after an invalidate it fetches its
  line again. `release_way_stop` reaches the stop for an operation by set
  and way, which starts after eight appends during the wait, in 3 of its 6
  rounds. From the ports a read held by the stop cannot be told from one
  held by a full list, so the test checks the limit of eight appends and
  the data, and the tag bank's assertion checks the count (design review
  row L13).
* `make ci` used 98.3 core-minutes in the last `.ci/run` (18.0 minutes of
  wall time on eight cores), above its processor budget of about 90, and
  `make formal` used 20.3 core-minutes by the proof tool's summaries
  against its 20. No two-core run of this tree was made. An earlier tree took 123.0
  core-minutes in 61.9 minutes when held to two cores on a loaded machine,
  within CI's 120 minutes (see CI time).
* In 32-byte streaming every line takes the prediction slot twice, and the
  prediction engine holds its tables' one port for training steps in about
  6% of cycles, so that figure cannot pass about 94% (93.5% to 93.7% at
  100 to 102 cycles of memory latency). With the read data buffer at 160
  rows, `atomic_pressure`'s oldest R response waits up to 3,793 cycles,
  against 4,096 in the simulation bind's fixed R age check. At 192 rows it
  reached 4,451 and failed that check, so a larger buffer needs the check's
  bound restated first.
* `slot_priority` judges every contest for the prediction slot from the
  tag pipeline's offers and grant, which the testbench reads inside the
  slice, because neither shows at a port. A rename there stops the
  testbench from compiling.
* Mutant row m105 is proved equivalent by the equivalence tool on the file
  that `dv/mutants/prove.sh` writes, run by hand without the script's
  600 s limit, which stopped the script twice in a partition that the row
  does not touch. The hand run took 658 s.
* The register unit test checks the leader count clamp on the proof build's
  four sets only when run by hand with `+define+HS_CFG_FORMAL`, because
  `make test` runs the unit testbenches on the full build alone.
* After a clean, accesses to the line wait at issue while its writeback is in
  the outstanding-write table, about one memory write latency. The end of a
  write-around or an outstanding write, and the free of an MSHR, are seen at
  issue one cycle late. A maintenance operation by address also waits while
  a dirty victim of its line is in the writeback buffer, a wait that no test
  measures. During a flush maintenance and queued requests take turns in
  each bank.
* A bank issues maintenance at most every other cycle, so a flush takes at
  least as many cycles as the slice has lines, even when few of them are
  dirty (4,096 cycles on the 256-set build, 32,768 on the full build).
* A full flush covers every writeback in flight while it runs, including
  evictions of other traffic, so a writeback error or a damaged word in any of
  them sets `MAINT_STATUS.ERROR`.
* Each data bank has one ALU result register, so a second atomic in a bank
  waits until the first one's write has issued. Atomics to one bank run at
  one per five cycles at best, while other accesses of the bank pass them.
  The data unit testbench measures this (`make test`, `unit_data`): eight
  atomics to rows of their own in one bank get a B every 5.0 cycles, and
  eight to one row a B every 8.0 cycles. It does not check that no scrub
  follows an atomic that corrected a single-bit error, only that no second
  error is logged.
* Two flipped bits among one way's reuse and lastmiss bits are not
  detected. The row is still a permutation, so only predictions are affected.
* The scan-and-reuse figure is set for the full build. On the 256-set build
  the same trace gives 15% fewer misses than force-LRU.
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
* `meet_append_gap` times appends from the MSHR file's append inputs, which
  the testbench probes inside the slice, because the cycle of an append
  shows at no port, so a rename there stops the testbench from compiling.
  `meet_banks` now counts a data bank as busy from the commit record and the
  data array's rules, a lower bound of the old measure, which gives 12.2% to
  13.7% of cycles with all four banks busy at seeds 1 to 4 against its
  floor of 10%.
  `meet_apb` and `meet_clear` accept a `PRED_HIT` count from two or three
  cycles before the access phase.
* The specification gives the ingress's times into the bank queue (3 cycles
  after AR, 2 after the last W beat) as budgets, so a read and a one-beat
  write taken in one cycle can reach the bank in either order, an order
  that `doc/interface.rst` leaves free. `release_list_full` saw the read
  appended first and accepts either order.
