# Halstead-LLC

Halstead-LLC is one slice of a last-level cache: 2 MB, 16 ways, 64-byte lines,
64 MSHRs, an AXI5 subordinate port, an AXI4 manager port and APB registers.
Tags and data carry SECDED. Replacement is decided by a perceptron reuse
predictor with its sampler, following *Dynamic Set Stealing to Improve Cache
Performance*. Every replacement decision is taken when an operation commits in
the tag pipeline, so a transaction-level model fed in commit order agrees with
the RTL on every hit, miss, bypass, victim and counter.

```
             AXI5 subordinate (256-bit, 12-bit ID, AxUSER pc/partition)
                                   |
                            +-------------+
                            |   ingress   |  read trackers, RDB, write slots, WDB,
                            +-------------+  per-ID order of R and B
                        bank 0 |       | bank 1
                  +-----------------------------+      +---------------------+
  APB --> regs -->|  tag pipeline (two banks):  |<---->| prediction engine,  |
     cfg, counters|  issue, lookup, check,      |      | samplers, training  |
                  |  decide, commit             |<---->| set ownership map   |
                  +-----------------------------+      +---------------------+
                     |            |           |
              data ops|   MSHR alloc|    WBB alloc|
                     v            v           v
               +------------+ +-----------+ +---------------------+
               | data array | | MSHR file |-| WBB, outstanding    |--> AXI4 manager
               | 4 banks    |<| fills     | | writes, fetches     |    (256-bit)
               +------------+ +-----------+ +---------------------+
```

## Features

The slice as built:

* AXI5 subordinate with INCR, WRAP and single-beat FIXED bursts of any size up
  to 256 bits inside one line, per-ID ordering of R and B, exclusives answered
  OKAY, and a refused burst answered SLVERR with no effect.
* Two tag-pipeline banks of five stages that never stall after issue, with
  exact MSHR, writeback-buffer and outstanding-write checks at issue.
* 64 MSHRs with bypassed and no-allocation fills, fill-error handling and
  write replays after a fill. A second request to a line with an MSHR waits
  at issue (no merging yet).
* Four data banks of single-port SRAM with SECDED per 64-bit word,
  indivisible read-modify-write below a row, and correct-and-scrub.
* A 16-entry writeback buffer that forwards to later misses, a 64-entry
  outstanding-write table, and writebacks of one line sent in commit order.
* One perceptron policy: ten hashed tables and seven per-PC tables, a
  16-entry history, a 20-way sampler, training with exact visibility after
  16 predicted commits, bypass, insertion and promotion thresholds, and a
  force-LRU mode.
* Way partitioning by AxUSER partition ID, with an all-zero mask making a
  partition uncached.
* APB registers for every threshold, feature descriptor and partition mask,
  applied at a configuration drain, plus event counters, an error log and an
  interrupt. The software header is `sw/hs_llc_regs.h`.

Not built yet: the other three policies with set stealing, MSHR merging,
atomics (answered SLVERR with no effect), maintenance operations and
replacement-state parity.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Idle read hit, AR handshake to first R beat | 20 cycles | 14 cycles | `make test` (`fig_hit_latency`) |
| Random read hits | 0.5 lines per cycle | 0.500 | `make test` (`fig_hit_rate`) |
| Streaming misses, 64-byte reads, 100-cycle memory | 90% of read bandwidth | 100% | `make test` (`fig_stream`) |
| Streaming misses, 32-byte reads | 90% | 98% | `make test` (`fig_stream32`) |
| Streaming misses, dirty victims | 90% | 100% | `make test` (`fig_stream_dirty`) |
| Scan-and-reuse trace, misses against force-LRU | 25% fewer | 45% fewer | `make test` (`fig_scan`) |

All figures are from the full 2 MB build in the simulator, seed 1.

## Using it

| Command | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the full, 256-set and proof builds |
| `make test` | unit testbenches, the top-level list `dv/tests.list` on the full build and `dv/tests_pnr.list` on the 256-set build |
| `make elab` | synthesis reads the whole slice and refuses latches, loops and undriven or multiply driven nets |
| `make mutants` | the planted test bugs of `dv/mutants/mutants.tsv`, each in a copy of the RTL against its catching test |
| `make synth` | synthesis of the full slice at the slow corner, with a timing report (outside CI) |
| `make model` | the Murphi models of the line protocol (outside CI) |

`make ci` (lint, test, elab and mutants) is the test command, and `.ci/run` runs it on a clean
clone. The tools behind each step and their versions are in
`tools/README.rst`.

| Folder | Contents |
| --- | --- |
| `rtl/` | the RTL and its file list `hs_llc.f` |
| `dv/` | reference model, testbench, top-level tests, unit testbenches |
| `doc/` | specification, interface, design review |
| `model/` | Murphi models of the line protocol |
| `sw/` | register header |
| `syn/` | constraints |
| `tools/` | tool commands and versions |

## Known issues

* Three policies, set stealing, MSHR merging, atomics and maintenance
  operations are not built.
* Line and branch coverage, formal proofs and mutants are not yet part of CI.
* Timing at 384 MHz has not been closed for the whole slice.
