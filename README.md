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

The specification is in `doc/`: the *Interface specification* (ports,
formats, registers, outcome of every meeting of requests), the *Decoding
specification* (bit-exact arithmetic), the *Microarchitecture* (units, their
interfaces, synthesis, layout and the build and test flow) and the design
reviews.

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
with `read_slang`, SymbiYosys, rumur (from Debian), gcc and Python 3 with
NumPy. The model tests use galois from PyPI and the model builds use ccache
from Debian, both of which `.ci/run` installs.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the five shipped builds (all options, none, and each one left out) at Z = 64 and Z = 512, side by side, waivers in `lint/waivers.vlt` |
| `make elab` | Yosys reads the five builds at Z = 64 and rejects latches, loops, undriven and multiply driven nets |
| `make test` | Model, unit and top-level tests and the review-table check; ends with `N passed, N failed` |
| `make test-<name>` | One test of `make test` with its builds (`make list-tests` names them) |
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

CI runs `bash .ci/run`, which runs lint, elab, formal, test, coverage and the
mutants one after the other and prints the wall time and processor time of
each stage. Targets that run jobs side by side use `JOBS` cores, by default
every core that `nproc` reports, which honours `taskset` (`make test JOBS=2`).
How the builds and tests are scheduled and cached is described in the
*Microarchitecture*, Build and test flow.

## Results

Each figure names the target that measured it. Targets at Z = 512 are the
product's, and the conditions are those of the test. Every figure was
measured on an earlier commit, as its last column says.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Hard-path latency, 99.9th percentile, core busy with soft decodes | 1,000 cycles | 777 cycles (median 268) over 10,023 hard codewords at raw BER 1e-3, beside 105 soft decodes of 2-bit soft reads at raw BER 1.3e-2, one soft request in flight at a time | `make test-tb_latency_z512`, of an earlier commit |
| Hard-path latency, short run in CI | 1,000 cycles | 604 cycles (median 268) over 323 hard codewords at raw BER 1e-3, beside 4 soft decodes of 2-bit soft reads at raw BER 1.3e-2, one soft request at a time | `make test-tb_latency_short_z512`, of an earlier commit |
| Sustained throughput | 4.0 GB/s | 4.55 GB/s over 96 back-to-back requests, raw BER 1e-3, read time 2,000 cycles | `make test-tb_throughput_z512`, of an earlier commit |
| Soft-decode failure rate against floating point | within a factor of 2 | at most 1.43 at five raw BER points from 1.90e-2 to 2.10e-2, 2,000 codewords each, Z = 512 (table in the *Decoding specification*) | `make ber`, of an earlier commit |
| Hard-input decode failure rate against floating point | within a factor of 2 | at most 1.18 at five raw BER points from 7.5e-3 to 9.0e-3, 2,000 codewords each, Z = 512, reset hard LLR table (table in the *Decoding specification*) | `make ber BER_FLAGS="--hard --unquantized"`, of an earlier commit |
| Bit-exact with the C model | every decode | min-sum decision, iterations and corrected count at Z = 64 and 512 on hard and soft input, with preemption and kills in the start cycle, the load and the decode, and bit-flipping results likewise | `make test-ms_z64 test-ms_z512 test-bf_z64 test-bf_z512`, of an earlier commit |
| Bounded completion | every request within its budget | held in every top-level test | `make test`, of an earlier commit |
| Codewords leaving the bit-flipping decoder at raw BER 1e-3 | under 1 in 1,000 | 8.0e-4, 99.9th percentile 7 passes, C model at Z = 512 over 20,000 codewords | `make bf_figures`, of an earlier commit |
| Min-sum iteration length | | 314 cycles (273 blocks, 41 idle) | `make test-ms_schedule`, of an earlier commit |
| Flash input rate at Z = 512 | one beat a cycle | 4,608 beats in 4,608 cycles with hard, sweep and soft bursts in turn | `make test-syn_unit`, of an earlier commit |
| Synthesis at Z = 64 | | 222,269 standard cells, 100 macros and 29,259 flops, by unit in the *Microarchitecture*, Synthesis | `make pnr-block-synth`, of an earlier commit |
| Setup slack at Z = 64 after synthesis, slow corner | 0 or more | +340.7 ps with an ideal clock before placement, and -52.3 ps of hold before clock-tree synthesis (*Microarchitecture*, Synthesis) | `make pnr-block-synth`, of an earlier commit |
| Synthesis at Z = 512 | | 1,108,454 standard cells, 540 macros and 132,691 flops in 1 hour 46 minutes of synthesis at 5.7 GB (*Microarchitecture*, Synthesis) | `make synth`, of an earlier commit |
| Setup slack at Z = 512 after synthesis, data paths, slow corner | 0 or more | +293.9 ps with an ideal clock and no buffering, no failing endpoint, and -52.3 ps of hold before clock-tree synthesis (*Microarchitecture*, Synthesis) | `make synth`, of an earlier commit |
| Unit layout at Z = 64 | every net routed, no DRC violation, setup and hold slack 0 or more at both corners | five units pass, the assembler stopped in detailed routing, and the syndrome unit and the context manager were not laid out (slack by unit in the *Microarchitecture*, Synthesis) | `make pnr UNITS=<unit> PNR_CORES=2`, of an earlier commit |
| Gate-level reset from unknown state, Z = 64 netlist | every control output known after reset | known in all 508 cycles after a one-cycle and an eight-cycle reset, and unknown in all 508 without reset. `tb clean` passes on the netlist (48 requests in 14,079 cycles), and so does `tb hard` (48 requests, 45 decodes, 43 finished by the bit-flipping decoder and two passed on to the min-sum core) | `make gls`, `make gls-tb GLS_TB_TEST=hard`, of an earlier commit |
| Line and branch coverage of `rtl/` | 90 % | 96.0 % of lines and 97.6 % of branches after the listed exclusions, over the 51 Z = 64 top-level tests, every cover point hit | `make coverage`, of an earlier commit |
| Formal proofs | all pass | 13 of 13, all by k-induction or cover (FIFO, scheduler buffers, read tracker, context manager and bit-flipping popcount) | `make formal`, of an earlier commit |
| Mutants | every row killed or proved, at most two waived | 31 rows run: 29 killed, m12 and m39 proved equivalent by eqy (`dv/mutants/known_survivors.tsv`, `make mutant-proofs`), none waived. m02, m06, m09, m14, m15, m29 and m38 retired (`dv/mutants/retired.tsv`) | `python3 scripts/mutants.py run`, of an earlier commit |
| CI wall time on this machine (8 cores) | half an hour | 1,515 s and 9,360 s of processor time with 86 tests, in a clean clone beside one synthesis (stages in the *Microarchitecture*, Build and test flow) | `bash .ci/run`, earlier commit 845384c |
| CI wall time on two cores | two hours | 4,056 s and 7,653 s of processor time with 79 tests, every stage passing, in a clean clone under `taskset -c 6,7` on a loaded machine | `bash .ci/run`, earlier commit df48ffa |
| Disk use of one CI run | | 1.7 GB at most in `build/`, the compiler cache included | `bash .ci/run`, of an earlier commit |

## Known issues

Each line is a missed target, a gap in the tests or a weakness, and its reason.

- `make pnr` passes five units only, because a small unit takes one to
  three hours on this machine. The assembler stopped in detailed routing,
  and the units near or over 40,000 cells would take many hours each.
- The LLR mapper (+4.0 ps), the statistics unit (+4.5 ps) and the tracker
  (+11.1 ps) keep little fast-corner hold slack, because nothing repairs hold
  after detailed routing.
- The whole block is not laid out, so its -52.3 ps of hold before clock-tree
  synthesis is repaired only within the unit layouts.
- The Z = 64 block run has the min-sum core before its reduction, 82,348
  cells against a budget of 80,000, and has not been repeated since.
- The flop loads of the min-sum core were counted at Z = 128 only, and the
  Z = 512 figures are worked out from the copies.
- `make gls` has not been run since the min-sum core's reduction, because
  one run took 1 hour 53 minutes. Its `tb clean` takes the zero-syndrome
  bypass on every page, so the decoders need `tb hard`, run by hand.
- CI has not been run on two cores since the commit with 79 tests. With
  86 tests it would take about 83 minutes there.
- In a clean CI clone the first mutant rows of a unit miss the compiler
  cache and rebuild most of their model. The cause has not been found.
- A budget of G + 1 cannot be encoded, because budgets are multiples of 64
  cycles. The tests use the nearest budgets on either side of G.
- A stale burst after a reset is checked only by `tb_reset` and
  `tb_meet_reset`, because the stress tests reset their channel model with
  the block, as the *Interface specification*, Reset, requires.
- Most seeds of the aggressive stress mode, which is outside `make test`,
  were run before the scheduler checker's fix for seed 203 and not since.
- The 32-bit counter wrap and the statistics saturation are not tested at
  the top level, because they take 2^32 counted events.
