# Taveuni-LDPC

Taveuni-LDPC is the NAND read-recovery and soft-decoding subsystem of an
enterprise SSD controller. It reads a page through the channel sequencer,
checks and decodes a rate-0.889 quasi-cyclic LDPC codeword (8 x 72 base
matrix, circulant size Z = 512, 36,864 bits), descrambles it, checks its
CRC-32 and streams the 4 KiB information block toward host DMA, followed by
one completion per request. When a decode fails it climbs a ladder of retry
reads. The block runs on one 320 MHz clock and targets ASAP7 with its SRAM
macros.

```
 command ──> ctx ──start──> seq ──flash cmd──> channel sequencer
              │ ▲  read IDs  │ ▲                     │ flash data
              │ └────────────┘ │ read done           ▼
              │  kill           └──────────────── syn ──> hard buffers
              │                  job                        │
              │               seq ──> sched ────────────────┘
              │                        │ map      \ bypass
              │                        ▼           ▼
              │                       llr ──> ms ──> out ──> output data
              ◀──────── commit, done ───────────────┘
              └──> completion
```

## Features

As built and tested in this release:

- Command intake of read and cancel, 32 contexts with generations, tagged
  out-of-order completion, per-context cycle watchdogs and exactly one
  completion per accepted read.
- Recovery ladder as a pipelined event engine over a 32-entry context table:
  hard read, table retry over a programmable read-retry table, valley
  search, 2-bit and 3-bit soft reads, uncorrectable report, and the
  retry-budget rule with its tier skip.
- Soft-read assembler with two buffers, merging the three or seven reads of a
  soft tier into 3-bit counts per cell in any arrival order, one flash beat a
  cycle.
- Read-level tracker: ones-count and syndrome-weight figures of every sweep
  read, valley search for each read level, and a per-die offset history used
  by later hard and soft reads.
- Statistics counters by tier, status, die, bit-flipping passes and min-sum
  iterations, readable and clearable over APB.
- Syndrome unit at line rate (one 128-bit beat a cycle at Z = 512) with the
  zero-syndrome bypass and erased-page detection.
- Programmable LLR tables by page type, wordline group and soft depth.
- Layered offset min-sum core with Z lanes, a generated schedule ROM free of
  read-after-write and bank hazards, three-bank Q buffer, exact layer-by-layer
  stop, a hard and a soft slot, with the soft decode preempted at iteration
  boundaries so that a hard codeword never waits behind it.
- Output unit with descrambler, CRC-32 at Z bits a cycle, two output buffers
  and the commit handshake. Data that fails its CRC never leaves.
- APB registers, counters and interrupt, with a C header in
  `include/tvn_regs.h`.
- Weighted bit-flipping front decoder with the dual-diagonal parity solve and
  a programmable pass cap, ahead of the min-sum core for every hard decode.

The specification is in `doc/`: `interface.rst` (ports, formats, registers,
outcome of every meeting of requests), `decoding.rst` (bit-exact arithmetic),
`architecture.rst` (units and their interfaces) and `design_review.rst`.

## Build options

`tvn_top` has the parameter `Z` (512 for the product, 64 for layout and most
tests) and three options, all set in the default build.

| Option | What leaving it out removes |
|---|---|
| `EnableBitFlip` | The bit-flipping decoder. Every hard decode that is not bypassed goes to the min-sum core, and `BF_CONFIG` has no effect. |
| `EnableTracker` | The read-level tracker. Tier 2 is skipped, the offset history reads as zero, and `SWEEP_CONFIG` has no effect. |
| `EnableStats` | The statistics counters. The window at 0x800 reads as zero and ignores writes. |

`BUILD` reports which options a build has.

## Running

The tools are those of the `rtl-flow` machine: Verilator 5.052, slang, Yosys
with `read_slang`, SymbiYosys, rumur, gcc and Python 3 with NumPy. The model
tests use galois from PyPI and the model builds use ccache from Debian, both
of which `.ci/run` installs.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the five shipped builds (all options, none, and each one left out) at Z = 64 and Z = 512, side by side, waivers in `lint/waivers.vlt` |
| `make elab` | Yosys reads the five builds at Z = 64 and rejects latches, loops, undriven and multiply driven nets |
| `make test` | Model, unit and top-level tests and the review-table check; ends with `N passed, N failed` |
| `make formal` | SymbiYosys proofs in `dv/formal` |
| `make coverage` | Line and branch coverage of `rtl/` over the Z = 64 top-level tests, with cover points; it reuses the runs of `make test` when they are there |
| `python3 scripts/mutants.py run` | The mutant table `dv/mutants/table.tsv`, each fault on a copy against its test, side by side |
| `make mutant-proofs` | eqy proofs of the mutants listed as equivalent (outside CI) |
| `make model` | Murphi models of the request protocol with the soft tiers and of the sequencer pipeline (outside CI) |
| `make ber` | C fixed-point model against the floating-point model at the five soft points of the *Decoding specification*; `BER_FLAGS="--hard --unquantized"` runs the five hard-input points (outside CI) |
| `make bf_figures` | Bit-flipping figures at raw BER 1e-3 (outside CI) |
| `make test-tb_latency_z512` | Hard-path latency over 10,000 hard codewords beside soft decodes (outside CI) |
| `make synth` | OpenROAD flow synthesis at Z = 512 and the data-path timing of the netlist at both corners (`syn/timing.tcl`), about four hours and 11 GB |
| `make pnr-block-synth` | The whole block at Z = 64 to synthesis and floorplan timing |
| `make pnr` | OpenROAD flow to the final report at Z = 64, unit by unit (`UNITS=tvn_llr` lays out one), from the same `syn/config.mk` and SDC |
| `make gls` | Reset check in Icarus from unknown state and `tb clean` in Verilator on the Z = 64 netlist of `make pnr-block-synth` (outside CI, about two hours on a shared machine) |

CI runs `bash .ci/run`, which installs galois and ccache and runs lint,
elab, formal, test, coverage and the mutants, one after the other. It prints
the wall time and the processor time (user and system) of each stage.
Targets that run jobs side by side use `JOBS` cores, by default every core
that `nproc` reports, which honours `taskset` (`make test JOBS=2`). `make lint`
and `make elab` run all their builds at once.
`make test` makes every build first under one job server of `JOBS` jobs, from
which each Verilator build takes its compile jobs, and then runs the tests
`JOBS` at a time, the longest first. The mutant runner works on one row a
core, and each row builds with one job. Both runners print the wall time and
the processor time of every test or row, the build and the test of a row
apart.

Every simulation model is compiled through ccache, with its cache in
`build/ccache`. The mutant copies share that cache, so a mutant recompiles
only the compile units that its fault changes. Verilator groups the C++ files
of a model into eight compile units on any machine, and the objects and
precompiled headers of a model are removed once its binary is linked. The
fast path of every model is compiled at `-Og` (Verilator's `OPT_FAST`), the
cold path without optimization and Verilator's own library at `-Os`. In a
clean clone with three jobs, the 30 model builds of `make test` took 2,856 s
of processor time at `-Og` against 4,390 s at `-O1` (and `-Os` for the units
that named no level). The runs are slower at `-Og`: the 79 tests took
2,103 s on two cores against 1,553 s at `-O1` on three, and the Z = 512
runs lost most (`tb_throughput_z512` 51 s against 28 s). A run
of the instrumented Z = 64 build (`build/cov_z64/Vtvn_tb_top`) that names no
coverage file writes `coverage.dat` beside the binary.

`make pnr` lays out the units of `tvn_top` one at a time at Z = 64, because
the whole block at Z = 64 is far over the 40,000 cells that one layout can
take. `make synth` runs at Z = 512. Both use `syn/config.mk` and
`syn/constraint.sdc`. Where this README names a package that the
requirements name, it is the package used (galois from PyPI, rumur from
Debian).

## Results

Each figure names the target that measured it. Targets at Z = 512 are the
product's, and the conditions are those of the test.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Hard-path latency, 99.9th percentile, core busy with soft decodes | 1,000 cycles | 777 cycles (median 268) over 10,023 hard codewords at raw BER 1e-3, beside 105 soft decodes of 2-bit soft reads at raw BER 1.3e-2, one soft request in flight at a time | `make test-tb_latency_z512` |
| Hard-path latency, short run in CI | 1,000 cycles | 604 cycles (median 268) over 323 hard codewords at raw BER 1e-3, beside 4 soft decodes of 2-bit soft reads at raw BER 1.3e-2, one soft request at a time | `make test-tb_latency_short_z512` |
| Sustained throughput | 4.0 GB/s | 4.55 GB/s over 96 back-to-back requests, raw BER 1e-3, read time 2,000 cycles | `make test-tb_throughput_z512` |
| Soft-decode failure rate against floating point | within a factor of 2 | at most 1.43 at five raw BER points from 1.90e-2 to 2.10e-2, 2,000 codewords each, Z = 512 (table in the *Decoding specification*) | `make ber` |
| Hard-input decode failure rate against floating point | within a factor of 2 | at most 1.18 at five raw BER points from 7.5e-3 to 9.0e-3, 2,000 codewords each, Z = 512, reset hard LLR table (table in the *Decoding specification*) | `make ber BER_FLAGS="--hard --unquantized"` |
| Bit-exact with the C model | every decode | min-sum decision, iterations and corrected count at Z = 64 and 512 on hard and soft input, with preemption and kills in the start cycle, the load and the decode; bit-flipping results likewise | `make test-ms_z64 test-ms_z512 test-bf_z64 test-bf_z512` |
| Bounded completion | every request within its budget | held in every top-level test | `make test` |
| Codewords leaving the bit-flipping decoder at raw BER 1e-3 | under 1 in 1,000 | 8.0e-4, 99.9th percentile 7 passes, C model at Z = 512 over 20,000 codewords | `make bf_figures` |
| Min-sum iteration length | | 314 cycles (273 blocks, 41 idle) | `make test-ms_schedule` |
| Flash input rate at Z = 512 | one beat a cycle | 4,608 beats in 4,608 cycles with hard, sweep and soft bursts in turn | `make test-syn_unit` |
| Synthesis at Z = 64 | | 222,269 standard cells, 100 macros and 29,259 flops, by unit in the *Microarchitecture*, Synthesis | `make pnr-block-synth` |
| Setup slack at Z = 64 after synthesis, slow corner | 0 or more | +340.7 ps with an ideal clock before placement, worst path from `fdata_tid` through the read-ID lookup to `fdata_tready`; worst hold before clock-tree synthesis -52.3 ps, from a flop into a macro pin; the floorplan runs to the end of its power grid | `make pnr-block-synth` |
| Synthesis at Z = 512 | | 1,108,454 standard cells, 540 macros and 132,691 flops, by unit in the *Microarchitecture*, Synthesis, for this release before the output unit's split and the sequencer's shared lowest-set-bit search; 1 hour 46 minutes of synthesis at 5.7 GB on a shared machine | `make synth` |
| Setup slack at Z = 512 after synthesis, data paths, slow corner | 0 or more | same design: +293.9 ps with an ideal clock and no buffering, before placement, worst path from `fdata_tid` through the read-ID lookup to `fdata_tready`; the worst path between flops +714.0 ps, in the syndrome engine; no failing endpoint, and none of the worst 3,000 (down to +1,433 ps) in the min-sum core; the reset paths, reported apart, have +807.9 ps; worst hold before clock-tree synthesis -52.3 ps, from a tracker flop into a macro pin | `make synth` |
| Unit layout at Z = 64 | every net routed, no DRC violation, setup and hold slack 0 or more at both corners | five units pass, all routed with no DRC violation, with hold repair aimed at 20 ps (setup / hold, slow / fast): register block +473.2 / +846.5 ps, +58.3 / +18.3 ps; tracker +870.9 / +1,051.2 ps, +77.5 / +11.1 ps; output unit, laid out before its split, +731.3 / +991.6 ps, +79.4 / +14.7 ps; LLR mapper +1,005.5 / +1,109.3 ps, +55.3 / +4.0 ps; statistics unit +1,121.9 / +1,604.4 ps, +80.7 / +4.5 ps; assembler stopped in detailed routing; syndrome unit and context manager not laid out | `make pnr UNITS=tvn_regs PNR_CORES=2`, `make pnr UNITS=tvn_trk PNR_CORES=2`, `make pnr UNITS=tvn_out PNR_CORES=2`, `make pnr UNITS=tvn_llr PNR_CORES=2`, `make pnr UNITS=tvn_stats PNR_CORES=2` |
| Gate-level reset from unknown state, Z = 64 netlist | every control output known after reset | known in all 508 cycles after a one-cycle and an eight-cycle reset, and unknown in all 508 without reset; `tb clean` passes on the netlist (48 requests in 14,079 cycles), and so does `tb hard` (48 requests, 45 decodes, 43 finished by the bit-flipping decoder and two passed on to the min-sum core) | `make gls`, `make gls-tb GLS_TB_TEST=hard` |
| Line and branch coverage of `rtl/` | 90 % | 96.0 % of lines and 97.6 % of branches after the listed exclusions, over the 51 Z = 64 top-level tests, every cover point hit | `make coverage` |
| Formal proofs | all pass | 13 of 13, all by k-induction or cover (FIFO, scheduler buffers, read tracker, context manager and bit-flipping popcount) | `make formal` |
| Mutants | every row killed or proved, at most two waived | 31 rows run: 29 killed, m12 and m39 proved equivalent by eqy (`dv/mutants/known_survivors.tsv`, `make mutant-proofs`), none waived; m02, m06, m09, m14, m15, m29 and m38 retired (`dv/mutants/retired.tsv`) | `python3 scripts/mutants.py run` |
| CI wall time on this machine (8 cores) | half an hour | 1,515 s (lint 55 s, elab 22 s, formal 49 s, test 963 s with 86 tests, coverage 4 s, mutants 422 s) and 9,360 s of processor time (test 6,016 s, mutants 2,756 s), in a clean clone with an empty HOME, for commit 845384c, while one synthesis ran beside it | `bash .ci/run` |
| CI wall time on two cores | two hours | 4,056 s (lint 137 s, elab 45 s, formal 129 s, test 2,498 s with 79 tests, coverage 4 s, mutants 1,243 s) and 7,653 s of processor time (lint 254 s, elab 85 s, formal 216 s, test 4,778 s, coverage 2 s, mutants 2,318 s), every stage passing, in a clean clone of commit df48ffa with an empty HOME under `taskset -c 6,7`, while other builds held the load average of the eight cores between 25 and 28 | `bash .ci/run` |
| Disk use of one CI run | | 1.7 GB at most in `build/`, the compiler cache included, and 374 MB of it in the mutant copies on two cores; under the old rules each model folder kept its objects and precompiled headers, 163 to 289 MB for the eight models measured, against 2 to 49 MB now | `bash .ci/run` |

## Known issues

Each line is a failing target, a missed target, a feature not yet built or a
weakness found in review or by a test.

- `make pnr` passes five units only: the register block, the tracker, the
  output unit (as one module, before its split), the LLR mapper and the
  statistics unit. Some keep little hold slack at the fast corner (LLR
  mapper +4.0 ps, statistics unit +4.5 ps, tracker +11.1 ps), because the
  extracted wires take 2 to 16 ps of the 20 ps that hold repair aims for,
  and nothing repairs hold after detailed routing. The assembler was
  stopped in detailed routing, and the syndrome unit and the context
  manager were not laid out. Each small unit
  takes one to three hours on this machine, most of it in detailed routing.
  The min-sum core, the scheduler and the recovery sequencer are near or
  over 40,000 cells and would take many hours each. Before clock-tree
  synthesis the whole block at Z = 64 has -52.3 ps of hold from a flop into
  a macro pin, which only the layouts of the units repair.
- The block run at Z = 64 (`make pnr-block-synth`) is of the min-sum core
  before its reduction, with 82,348 cells against its budget of 80,000. The
  core of this release has 71,663 cells synthesized alone by the synthesis
  step of `make pnr UNITS=tvn_ms` (82,085 before), and the block run has not
  been repeated (*Microarchitecture*, Synthesis).
- The flop loads of the min-sum core were counted at Z = 128 by
  `make ms-loads`, and the figures at Z = 512 are worked out from the copies
  (*Microarchitecture*, Min-sum core).
- `make gls` passes on the Z = 64 netlist of the design before the min-sum
  core's reduction, but took 1 hour 53 minutes on the shared machine, 27
  minutes of it in the Yosys flattening and 48 minutes in the Verilator
  build. Every page of its `tb clean` takes the zero-syndrome bypass, so
  neither decoder is simulated at gate level unless `tb hard` is run by hand
  (`make gls-tb GLS_TB_TEST=hard`, which passed on the same netlist).
- CI on two cores passed in 68 minutes with 7,653 s of processor time, on a
  loaded machine, for a commit with 79 tests. The release has 86 tests and
  took 9,360 s of processor time on eight cores, which at the same share of
  two cores would be about 83 minutes; it has not been run on two cores. The `-Og` builds take a third less processor time than at
  `-O1` and run about a third slower. In the mutant stage the first rows of
  a unit rebuild most of their model (m23 192 s, m03 181 s, m27 176 s of
  processor time), while a run from a built tree finds 95 % of its compiles
  in the compiler cache. Why the CI copies miss has not been found.
- A budget of G + 1 cannot be encoded, because budgets are multiples of 64
  cycles. The tests use the nearest budgets on either side of G.
- The stress tests return no stale burst after a reset. Seed 109 of
  `tb_stress_reset` failed because its channel model returned bursts of reads
  issued before a reset, which the *Interface specification*, Reset, forbids
  of the channel sequencer. The test now resets its channel model with the
  block and passes on that seed. What the block does with a stale burst when
  the channel breaks the rule is checked only by `tb_reset` and
  `tb_meet_reset`.
- Outside `make test`, at Z = 64 on `build/cov_z64/Vtvn_tb_top`,
  `tb_stress`, `tb_stress_soft` and `tb_stress_reset` passed on seeds 111 to
  140 (90 runs), and `tb_stress_reset` on seed 109. With
  `+stress_aggressive=1` (cancels at completions, faulted and late soft reads,
  resets aimed at soft decodes) `tb_stress` and `tb_stress_soft` passed on
  seed 201 and `tb_stress_reset` on 10 of seeds 201 to 211. Seed 203 stopped
  on the scheduler checker's soft response latency just after a short reset,
  a checker fault that is now fixed and that `tb_stress_reset_pulse` covers.
  These runs were made before that fix. After it, `tb_stress_reset` passed on
  seeds 203, 212 and 213 in that mode, `tb_stress_soft` on seed 202 with
  `+stress_requests=20` and `tb_stress` on seed 202 with `+stress_waves=6`.
  The other seeds were not run again.
- The 32-bit counter wrap and the statistics saturation are not tested at
  the top level.
