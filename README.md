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
  answers every target with SLVERR.
* Four data banks of single-port SRAM with SECDED per 64-bit word,
  indivisible read-modify-write below a row, and correct-and-scrub.
  Uncorrectable tags are contained: the way never matches, is never evicted
  and is never written back. Every data error is logged with the address of
  its line. The replacement state has parity per way and a permutation check,
  and a damaged row is reset, written back and logged.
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
  address or by set and way, and a full flush that walks both tag banks at
  one operation per bank per cycle while traffic goes on. Completion waits for
  the B response of every writeback the operation covers, and an invalidate
  by set and way clears a way held by an uncorrectable tag.
* APB registers for every threshold, feature descriptor, partition mask and
  leader count, applied at a configuration drain, plus event counters, an
  error log and an interrupt. The software header is `sw/hs_llc_regs.h`.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Idle read hit, AR handshake to first R beat | 20 cycles | 15 cycles | `make test` (`fig_hit_latency`) |
| Random read hits | 0.5 lines per cycle | 0.500 | `make test` (`fig_hit_rate`) |
| Streaming misses, 64-byte reads, 100-cycle memory | 90% of read bandwidth | 100% | `make test` (`fig_stream`) |
| Streaming misses, 32-byte reads, with merging | 90% | 90.8%, no line fetched twice | `make test` (`fig_stream32`) |
| Eight 8-byte reads merged onto one bypassed fill | none set | one memory read | `make test` (`merge_bypass_once`) |
| Streaming misses, dirty victims | 90% | 100% | `make test` (`fig_stream_dirty`) |
| Scan-and-reuse trace, misses against force-LRU | 25% fewer | 45% fewer | `make test` (`fig_scan`) |
| Full flush of 4,096 dirty lines, against the manager port's write bound of 8,192 cycles | none set | 8,234 cycles (1.01 times the bound) | `make test` (`fig_flush`, 256-set build) |
| Line coverage of `rtl/` | 90% | 99.8% | `make coverage` |
| Branch coverage of `rtl/` | 90% | 99.3% | `make coverage` |
| Mutants killed | 30 rows, at most two waived | 45 killed, 2 proved equivalent, 2 waived (49 rows) | `make mutants` |

The test figures are from the full 2 MB build in the simulator, seed 1, with
four policies and stealing off, except the flush, which runs on the 256-set
build with a 20-cycle memory write latency. Coverage is measured in Verilator over every
top-level and unit test.

## Using it

| Command | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the full, 256-set and proof builds |
| `make test` | unit testbenches (seed 1 and the seeds in a unit's own `seeds` file), the top-level list `dv/tests.list` on the full build and `dv/tests_pnr.list` on the 256-set build |
| `make elab` | synthesis reads the whole slice and refuses latches, loops and undriven or multiply driven nets |
| `make mutants` | the planted test bugs of `dv/mutants/mutants.tsv`, each in a copy of the RTL against its catching test |
| `make coverage` | line and branch coverage of `rtl/` in Verilator, and the test plan's cover points |
| `make formal` | SymbiYosys proofs on the proof build (`doc/formal.rst`) |
| `make model` | the Murphi models of the line protocol (`doc/models.rst`, outside CI) |
| `make synth` | synthesis of the full slice at the slow corner, with a timing report (outside CI) |

`make ci` (lint, test, elab, mutants, coverage and formal) is the test
command, and `.ci/run` runs it on a clean clone. The tools behind each step
and their versions are in `tools/README.rst`.

| Folder | Contents |
| --- | --- |
| `rtl/` | the RTL and its file lists (`hs_llc.f`, `hs_llc_pnr.f`, `hs_llc_formal.f`) |
| `dv/` | reference model, testbench, top-level tests, unit testbenches, coverage, mutants |
| `formal/` | proof harnesses and the bind module of the proved properties |
| `model/` | Murphi models of the line protocol |
| `doc/` | specification, interface, design review, models, formal, mutants |
| `sw/` | register header |
| `syn/` | constraints and the layout configuration |
| `tools/` | tool commands and versions |

## Known issues

* `make ci` runs past the half hour aimed at. In one `.ci/run` on an 8-core
  machine, lint, test, elab, mutants and the proofs were done 24 minutes
  after the start, while Verilator's conversion of the top-level coverage
  testbench took 30 minutes of wall time beside them. Its compile and the
  coverage runs took about ten minutes more when finished by hand; a whole
  `make ci` with the coverage build's job-pool change has not been run. A
  second `.ci/run` lost `tag.bmc` to the proofs' former 15-minute wall-time
  limit at depth 13 of 15 while the tests ran beside it, so the limit per
  task is now 30 minutes; `tag.bmc` took 9 minutes in the first run.
* The MSHR file has one replay port for all 64 MSHRs. A re-arm that waits
  at issue for a write-around of its line to retire holds the replays of
  every other MSHR behind it until that write's B response.
* 32-byte streaming reaches 90.8% of the read bandwidth against 90%, with
  the one-prediction slot about 90% busy, so the figure has little margin.
* The scoreboard can pair a one-beat served read with the wrong transaction
  when a read and an atomic of the same ID are outstanding and the read's
  beat leaves before its commit. No test combines replacement-state flips
  with merged targets.
* Timing is not closed on ideal clocks. The last `make synth` of the full
  slice (530,335 cells, 95,625 registers) meets 2,604 ps by synthesis's
  estimate of the layout with 16 ps to spare, but on ideal clocks before any
  repair its worst slack is -1,050 ps and its total negative slack -193 ns.
  The worst endpoints are the read addresses of the MSHR target RAMs: the
  round-robin choice among 64 lists, the list-head multiplexer and the
  address reach the eight macros in one cycle. A registered offer in front of
  the RAM was tried and withdrawn, because it broke the replay order in the
  MSHR unit test and at the top level. Next come the target-list flags of the
  MSHR file, reached from a maintenance command through issue and append
  (-330 ps), and an ALU register of data bank 0 (-7 ps). Every other unit
  meets on ideal clocks, and the synthesis folder's `units/` lists the worst
  endpoints of each. By the estimate of the layout, the latest path is the
  corrected tag compare of the check stage. Two runs of one text give the
  same netlist, but any edit of the text draws the gates anew, so a path that
  did not change can move: the MSHR target RAM address went from -948 to
  -1,050 ps when only the decide stage changed (`tools/README.rst`). Layout
  (`make pnr`), equivalence of the routed netlist and gate-level simulation
  have not been run.
* A unit synthesis of the tag pipeline (`make synth-unit UNIT=hs_tag_pipe`)
  meets on ideal clocks between registers, with 135 ps to spare in the
  decide stage. Its worst slack, -194 ps, is a path from the `wbb_valid_i`
  port through the issue checks to the `mshr_take_o` port, with 15% of the
  period at each port. In the slice that path runs from the writeback buffer
  to the MSHR reservation.
* A clean of a dirty line whose readout meets a double-bit data error leaves
  the line valid and clean while its writeback goes out with no strobes. The
  clean completes with `MAINT_STATUS.ERROR`, but the line's newer good half
  is later dropped without a further error when the line is evicted.
* After a clean, accesses to the line wait at issue while its writeback is in
  the outstanding-write table, about one memory write latency. During a flush
  maintenance and queued requests take turns in each bank, so traffic gets
  about half of the issue slots.
* A full flush covers every writeback in flight while it runs, including
  evictions of other traffic, so a writeback error or a poisoned writeback on
  any of them sets `MAINT_STATUS.ERROR`.
* Each data bank has one ALU result register, so a second atomic in a bank
  waits until the first one's write has issued. Atomics to one bank run at
  one per five cycles at best, while other accesses of the bank pass them.
* The write to memory of an atomic without allocation is not counted by the
  `WRITEBACK` event counter, which counts from the commit record.
* A tag error and a state repair in the same commit give one error event, the
  worse one, and the other is neither counted nor raised. Two flipped bits
  among one way's reuse and lastmiss bits are not detected; the row is still
  a permutation, so only predictions are affected.
* The scan-and-reuse figure is set for the full build. On the 256-set build
  the same trace gives 15% fewer misses than force-LRU.
* Formal proofs of the tag pipeline and the writeback path are bounded at
  15 cycles, and re-seeds are assumed off in the stealing proof
  (`doc/formal.rst`). The tag pipeline proof lets atomics and maintenance
  operations in, but the first merged replay and re-arm lie beyond its
  depth.
* The merged-target properties of the MSHR file are bounded at 20 cycles,
  which covers one round of a list, and their environment takes every
  handshake at once. The target bound (50 cycles) and the MSHR bound (100
  cycles) are longer than the run, so they are stated but not proved.
