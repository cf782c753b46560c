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
  every allocation of the cycle before, and the end of a write at most one
  cycle late. The
  prediction slot alternates between the banks, and a queued request that
  younger lookups have passed four times is not passed again.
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
| Streaming misses, 32-byte reads, with merging | 90% | 90.5%, no line fetched twice | `make test` (`fig_stream32`) |
| Eight 8-byte reads merged onto one bypassed fill | none set | one memory read | `make test` (`merge_bypass_once`) |
| Streaming misses, dirty victims | 90% | 100% | `make test` (`fig_stream_dirty`) |
| Scan-and-reuse trace, misses against force-LRU | 25% fewer | 45% fewer | `make test` (`fig_scan`) |
| Full flush of 4,096 dirty lines, against the manager port's write bound of 8,192 cycles | none set | 8,235 cycles (1.01 times the bound) | `make test` (`fig_flush`, 256-set build) |
| Replays of other lines while one re-arm waits 300 cycles for its line's B | none set | done at most 21 cycles after their fills | `make test` (`replay_hol`) |
| Composed completion bound, every checked request of the top-level tests | none over | none over; longest response 5,443 cycles (`atomic_pressure`), against a read's bound of 294,269 | `make test` |
| Synthesis of the full slice at 384 MHz, ideal clocks | 0 ps worst slack | -898 ps worst and -160.9 ns total at seed 0 (539,080 cells), -951 ps and -115.6 ns at seed 1, -948 ps and -185.6 ns at seed 2 | `make synth`, `make synth SYNTH_SEED=1`, `make synth SYNTH_SEED=2` |
| Synthesis of the 256-set build, units kept, ideal clocks | 0 ps worst slack | -435 ps at seed 0 (559,941 cells), -80 ps at seed 1, -234 ps at seed 2 | `make pnr-synth`, with `SYNTH_SEED=1` and `=2` |
| Line coverage of `rtl/` | 90% | 99.8% | `make coverage` |
| Branch coverage of `rtl/` | 90% | 99.4% | `make coverage` |
| Mutants killed | 30 rows, at most two waived | 66 killed, 2 proved equivalent, 2 waived (70 rows) | `make mutants` |

The test figures are from the full 2 MB build in the simulator, seed 1, with
four policies and stealing off, except the flush, which runs on the 256-set
build with a 20-cycle memory write latency. Coverage is measured in
Verilator over the top-level tests of the 256-set build's lists
(`dv/tests_pnr.list` and `dv/regress_pnr.list`, each test once, 75 runs) and every unit
test, with the exclusions and their reasons in `dv/coverage/exclusions.txt`.
The synthesis figures were taken on the tree just before the last change
of the issue path, which took a maintenance hold out of the tag pipeline
again (see the known issues).

### Release checks of the 256-set build

These run outside CI. `make pnr` synthesizes the 256-set build with each unit
kept as a module of its own (the tag banks, data banks and policies a level
further down) and lays it out in one command, from synthesis to the flow's
final report and the release check of its reports. It was run whole four
times this round on four cores of a shared machine. The first two runs, on
the netlist of the RTL before the registered ingress read push, stopped in
global routing, which found too few tracks among the tag pipeline's tag and
state macros, first at a core utilization of 40% and then at 30%. The third,
on the RTL with the read push but before the cross-unit changes and the
issue rules, had a 10 um macro halo and cells padded by two sites in global
placement. It routed with no violation and met setup at both corners and hold
at the slow corner, and missed hold at the fast corner by 11.9 ps, so the
release check failed. The fourth run laid out this round's RTL as it stood
just before the maintenance hold was taken out of the issue path again (see
the known issues), with hold repaired to 20 ps of slack before routing
(`HOLD_SLACK_MARGIN`). It routed clean, met setup at both corners with
+304.9 ps at WC, and missed hold at the fast corner by 4.7 ps, so the release
check failed again. A run of the same RTL started before that setting was
stopped by hand in placement and gave no figures. No layout of the present
RTL was run.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Synthesized cells and registers | none set | 555,051 cells, 89,841 registers, 276 macros (third run) | `make pnr-synth` |
| Core area and utilization after routing | none set | 835,601 um2 at 31.8%, 793,295 standard cells with taps, ties and buffers (third run) | `make pnr` |
| Router DRC violations and unrouted nets | 0 and 0 | 0 and 0 (third run) | `make pnr` |
| Setup slack after extraction, WC and BC | 0 ps or better | +85.1 ps and +705.5 ps (third run) | `make pnr` |
| Hold slack after extraction, WC and BC | 0 ps or better | +14.9 ps, and -11.9 ps at BC (total -73.6 ps), into the write data pins of a data bank's macros (third run) | `make pnr` |
| Release check of the flow's reports | passes | fails on BC hold (third run) | `make pnr` |
| Global routing, first and second runs | no overflow | stopped: 163 and then 832 gcell edges short of tracks, worst 147% and 153% of what detailed routing can fill, among the tag pipeline's macros | `make pnr` |
| Setup and hold after the clock tree and its repair | 0 ps or better | +228.6 and +1.6 ps (first run), +21.2 and +2.2 ps (second run) | `make pnr` |
| Hold buffers | none set | 4,160 after the clock tree and 5,156 after global routing (third run), against 79,367 and 6,106 at 50 ps of hold uncertainty before | `make pnr` |
| Flow run time, four cores | none set | 47, 44 and 37 minutes to the stop, the third with 26 minutes of layout | `make pnr` |
| Synthesized netlist equal to the RTL, module by module | proved | 20 of 20 modules proved, the eviction unit from reset only, 1,464 s (netlist of the first two runs) | `make eqcheck-modules` |
| Laid-out netlist equal to the synthesized netlist | proved | proved on the placed netlist (53 s) and the clock-tree netlist (94 s) of the first run | `make eqcheck-routed` |
| Routed netlist equal to the RTL | proved | proved for the routed netlist of the third run against its RTL: every one of its 20 modules (the eviction unit from reset only), then the routed netlist against the synthesized one in 101 s and 2.3 GB, 1,225 s in all | `make eqcheck` |
| Routed netlist of the fourth run equal to its RTL, in its two steps | proved | every one of its 20 modules (the eviction unit from reset only) in 1,176 s, then the routed netlist against the synthesized one in 120 s and 2.3 GB, each step run by its own target | `make eqcheck-modules`, `make eqcheck-routed` |
| `gate_paths` on the synthesized netlist beside the RTL | passes | passes, 829 cycles compared with no mismatch on every handshake, the interrupt and every valid payload (netlist of the first two runs, 647 s) | `make gatesim` |
| Control outputs after reset from unknown registers | all known | all known for 200 cycles (netlist of the first two runs) | `make xstart` |
| Fourth run, RTL with the maintenance hold | as above | routed with no router DRC violation, no unrouted net and no slew violation; setup +304.9 ps at WC and +855.0 ps at BC; hold +25.0 ps at WC and -4.7 ps at BC (total -6.1 ps), into the write data pins of a tag bank's state register file, so the release check fails; 559,941 cells synthesized, 786,087 standard cells and 837,576 um2 after routing, 9,140 and 4,167 hold buffers, 47 minutes with 31 of layout | `make pnr` |

Layout notes. The `fakeregfile_128x64` register file is left out because
the router cannot enter its pins cleanly. Its M4 supply straps end 0.024 um
inside the pin edge, where `fakeregfile_64x64` leaves 0.096 um. When the
router drops a V3 or V4 via onto a pin, the via's M4 pad comes closer to a
strap end than the 0.024 um that M4 spacing needs, so the pins that lie
level with or next to a strap (about three in eight) fail. In a trial outside
the repository, two of these macros with a register on every pin left 236
violations on their pin edges at the settings of `syn/config.mk`, and other
halos, orientations, routing layers, router seeds and power grids left
between 236 and 445. Two `fakeregfile_64x64` in the same trial, as the RAM
wrapper now builds each 128-entry array, routed clean at every halo, seed
and placement tried. Hold takes 20 ps of clock uncertainty from the clock
tree on, where setup keeps 50 ps (`syn/hs_pre_cts.tcl` gives the reason),
which brought the hold buffers down from about 85,000 to about 9,000. The
flow's final report of the third run also lists 41 maximum slew violations
(the worst 447 ps against a limit of 320 ps, mostly in data bank 2) and one
maximum capacitance violation, which the release check does not read.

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
| `make pnr` | synthesis of the 256-set build with every RAM as a macro and each unit kept as a module, the layout flow of `syn/config.mk` to its final report, and the release check of its reports (outside CI) |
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
| Six cores (`taskset -c 2-7`), tree before this round | 28.2 minutes | 134.4 and 6.3 core-minutes | passed |
| Two cores (`taskset -c 0,1`), tree before this round | 61.9 minutes | 118.6 and 4.4 core-minutes | passed |
| Eight cores, present tree | 16.6 minutes | 85.8 and 4.6 core-minutes | passed |

The two runs before this round passed lint, `make test` (158 runs: 28
unit, 121 of the full build and 9 of the 256-set build, none known), elab,
`make mutants`, the 17 proofs of `make formal` and `make coverage`. The run
of the present tree, on a clean clone while the machine's other jobs were
winding down, passed lint, `make test` (170 runs: 28 unit, 132 of the full
build and 10 of the 256-set build, 169 passed and one known), elab, `make
mutants` (70 rows), the 19 proofs of `make formal` and `make coverage`
(99.8% of lines and 99.4% of branches). No two-core run of the present tree
was made. The two runs shared the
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
| Full build, top-level list | `make test` | 27.1 (102 runs, now 132) | |
| 256-set build, top-level list | `make test` | 2.7 (8 runs, now 10) | |
| Mutants | `make mutants` | 14.2 (59 rows, now 70) | 15 |
| Coverage, top-level conversion and compile | `make coverage-build` | 11.6 and 12.3 (74 tests then, 101.2 MB of C++) | 25 |
| Coverage, unit builds | `make coverage-build` | 13.5 | |
| Coverage runs | `make coverage-runs` | 7.7 (102 runs) | |
| Proofs | `make formal` | not measured as a whole, about 23 from the task times in `doc/formal.rst` (19 tasks) | 20 |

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

This tree is not a release. The full slice misses timing in synthesis, the
256-set build's layout has not passed its release check, the routed netlist
of the present RTL is not yet proved equal to its RTL, and no per-request
completion bound is proved. Nothing listed below is a known data
corruption.

* A bank's maintenance yields to its queue after passing an eligible lookup
  eight times, so a read beside a flush walk waits for at most eight walk
  operations (`starve_flush_read`, at most 51 cycles from AR to the first R
  beat, `make test`). This slows flushes under traffic. The first flush of
  `maint_flush_random` and of `maint_flush_drain` took 1.7% to 1.9% longer
  at seeds 1 and 2, timed by a print added to a copy of the testbench, and
  the last flush of `maint_flush_random` now completes at cycle 198,071
  (197,349 before), close to the testbench's limit of 200,000 cycles a
  test (design review row L12).
* `make ci` is at or over its processor budget of about 90 core-minutes.
  The last `.ci/run`, on eight cores, used 90.4 core-minutes; before this
  round the one on six cores used 140.7 and the one held to two cores 123.0
  in 61.9 minutes of wall time, about half of CI's limit (see CI time). The
  largest parts are the full build's top-level list, the coverage build and
  the proofs.
* Timing is not closed on ideal clocks. On the RTL before the maintenance
  hold was taken out again (its last change of the issue path), `make
  synth` of the full slice gives a worst slack of -898 ps and a total of
  -160.9 ns at seed 0 (539,080 cells), -951 ps and -115.6 ns at seed 1 and
  -948 ps and -185.6 ns at seed 2 (`make synth SYNTH_SEED=1` and `=2`). At
  every seed the worst endpoints are the stealing controller's ownership map
  read registers, reached from the tag pipeline's lookup row register, whose
  output drives about 55 loads (268 fF) from a register of the smallest
  size, since the report is taken before any repair. At seed 2 the next are
  the tag pipeline (-484 ps, the tag RAM's address from the same row) and
  the MSHR target lists (-198 ps). The ingress meets at +343 ps.
  Synthesis's own estimate of the layout (wires, clock tree and port
  buffers) meets the clock with 14 ps to spare at seed 2. `make pnr-synth`
  of the 256-set build gives -435 ps at seed 0 (559,941 cells), -80 ps at
  seed 1 and -234 ps at seed 2. At seeds 0 and 2 the worst is the MSHR target RAMs' write address, a path
  from the MSHR valid bits through the tag pipeline's append choice and back
  into the MSHR file, and at seed 1 a data bank's RAM address from another
  bank's queue. On the RTL before this round's changes the full slice gave
  -381 ps at seed 0 and -111 ps at seed 1. The registered ingress read push
  and the cross-unit changes moved the ingress and the OWT retirement off
  the worst paths, but these nets and the MSHR-tag-MSHR append path remain.
  Each edit of the text draws the gates anew, so a result at one seed says
  little about the next.
* The layout of the 256-set build (`make pnr`) has not passed its release
  check. Of this round's four runs that reached their end, the first two
  stopped in global routing among the tag pipeline's macros, and the third
  (RTL before the cross-unit changes and the issue rules) routed with no
  violation and met setup at both corners, but missed hold at the fast
  corner by 11.9 ps (total -73.6 ps), at the write data pins of a data
  bank's macros. Its final report also lists 41 maximum slew violations.
  The fourth run, of the RTL just before the maintenance hold was taken out
  again, repaired hold to 20 ps of slack before routing, routed clean and
  met setup at both corners, and missed hold at the fast corner by 4.7 ps
  (total -6.1 ps), at the write data pins of a tag bank's state register
  file, so the routed wires still take more than 20 ps of hold slack at a
  few macro pins. No layout of the present RTL was run.
* `make eqcheck` proved the routed netlist of the third run equal to its
  RTL, but the eviction unit's netlist only from reset, because synthesis
  merged registers that agree only after reset. Its two steps, each run by
  its own target, proved the fourth run's routed netlist the same way. No
  routed netlist of the present RTL exists.
* Before this round, a unit synthesis of the tag pipeline (`make synth-unit
  UNIT=hs_tag_pipe`) gave -67 ps on ideal clocks, into the commit register
  from the `mshr_holds_way_i` port with 15% of the period at the port. Its
  issue ports met with +45 ps (`wbb_take_o`). Seeds 1 and 2 gave -75 ps and
  -230 ps, both from `pred_partial_i` into the commit register, a path that
  moves by the draw alone. It has not been run on the present RTL.
* 32-byte streaming reaches 90.5% of the read bandwidth against 90%, with
  the one-prediction slot about 90% busy, so the figure has little margin.
* After a clean, accesses to the line wait at issue while its writeback is in
  the outstanding-write table, about one memory write latency. During a flush
  maintenance and queued requests take turns in each bank.
* An access whose append a waiting maintenance operation has stopped waits
  in the queue until the MSHR frees, and after an invalidate it fetches its
  line again. The stop for an operation by set and way, which starts after
  eight appends during the wait, is reached by no test, because the cases
  tried let the operation issue first (design review row L13).
* The MSHR budgets of the completion bound count one cycle for each replay
  through the replay port, and the MSHR proof takes every replay in the
  cycle it is offered. In the slice a replay can wait at the port for a set
  hold and for a WBB entry, so the stated budgets do not yet cover that wait
  (design review row L14).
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
  bound is 294,269 cycles in both builds against a longest response of 5,443
  cycles seen in the tests, so it catches hangs and starvation only.
  Requests outstanding across maintenance, configuration drains, resets or
  stalled models are not checked (218,131 of the full list's responses).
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
