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
  retry-budget rule with its tier skip. While the sequencer's queues have
  room, a new request waits at most 9 cycles for its start, however dense
  the retry traffic of other requests.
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
| `make lint` | Verilator `-Wall` and slang on the five shipped builds (all options, none, and each one left out) at Z = 64 and Z = 512, and on the min-sum core's flat-port top at Z = 8 and at Z = 32, its layout size, side by side, waivers in `lint/waivers.vlt` and `syn/unit_lint.vlt` |
| `make elab` | Yosys reads the five builds at Z = 64 and the min-sum core's layout top at Z = 32 and rejects latches, loops, undriven and multiply driven nets |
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
| `make test-tb_stress_aggressive` | The three stress tests with `+stress_aggressive=1` on seeds 201 to 215, or on `STRESS_SEEDS`, ending with `N passed, N failed` (outside CI) |
| `make test-tb_seeds` | `tb_random` and `tb_random_soft`, or the Z = 64 tests named in `SEED_TESTS`, on seeds 301 to 320, or on `SEEDS`, ending with `N passed, N failed` (outside CI) |
| `make synth` | OpenROAD flow synthesis at Z = 512 and the data-path timing of the netlist at both corners (`syn/timing.tcl`), about 70 minutes and 6 GB |
| `make pnr-block-synth` | The whole block at Z = 64 to synthesis and floorplan timing |
| `make pnr` | OpenROAD flow to the final report, unit by unit from the same `syn/config.mk` and SDC (`UNITS=tvn_llr` lays out one): every unit at Z = 64 but the min-sum core, which is laid out at Z = 32 as two blocks and their parent, because it has 72,388 cells at Z = 64 and its parts 61,483 at Z = 32, its smallest size, against the 40,000 of one layout |
| `make pnr-summary` | One table of the unit layouts already run, failing for any unit without a finished layout |
| `make pnr-ms-floorplan` | Synthesis and floorplan of the three parts of the min-sum core at Z = 32 |
| `make gls` | Reset check in Icarus from unknown state, then `tb clean` and `tb hard` in Verilator, on the Z = 64 netlist of `make pnr-block-synth` (outside CI) |

CI runs `bash .ci/run`, which runs lint, elab, formal, test, coverage and the
mutants one after the other and prints the wall time and processor time of
each stage. Targets that run jobs side by side use `JOBS` cores, by default
every core that `nproc` reports, which honours `taskset` (`make test JOBS=2`).
How the builds and tests are scheduled and cached is described in the
*Microarchitecture*, Build and test flow.

## Results

Each figure names the target that measured it. Targets at Z = 512 are the
product's, and the conditions are those of the test. The RTL of every figure
marked "this release" is that of commit 1d7fe36, which later commits change
only in tests, scripts and documents. Figures of an earlier commit say so.
Commit 3624b3d differs from the release RTL only in the min-sum datapath's
copy count at Z = 8, which leaves its netlist at Z = 16, 32 and 64 as it is.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Hard-path latency, 99.9th percentile, core busy with soft decodes | 1,000 cycles | 777 cycles (median 268) over 10,023 hard codewords at raw BER 1e-3, beside 105 soft decodes of 2-bit soft reads at raw BER 1.3e-2, one soft request in flight at a time | `make test-tb_latency_z512`, of an earlier commit |
| Hard-path latency, short run in CI | 1,000 cycles | 604 cycles (median 268) over 323 hard codewords at raw BER 1e-3, beside 4 soft decodes of 2-bit soft reads at raw BER 1.3e-2, one soft request at a time | `make test-tb_latency_short_z512`, this release |
| Sustained throughput | 4.0 GB/s | 4.55 GB/s over 96 back-to-back requests, raw BER 1e-3, read time 2,000 to 2,200 cycles | `make test-tb_throughput_z512`, this release |
| Soft-decode failure rate against floating point | within a factor of 2 | at most 1.43 at five raw BER points from 1.90e-2 to 2.10e-2, 2,000 codewords each, Z = 512 (table in the *Decoding specification*) | `make ber`, this release (commit 4e38b0e) |
| Hard-input decode failure rate against floating point | within a factor of 2 | at most 1.18 at five raw BER points from 7.5e-3 to 9.0e-3, 2,000 codewords each, Z = 512, reset hard LLR table (table in the *Decoding specification*) | `make ber BER_FLAGS="--hard --unquantized"`, this release (commit 4e38b0e) |
| Bit-exact with the C model | every decode | min-sum decision, iterations and corrected count at Z = 8, 32, 64 and 512 on hard and soft input, with preemption and kills in the start cycle, the load and the decode, and bit-flipping results likewise | `make test-ms_z8 test-ms_z32 test-ms_z64 test-ms_z512 test-bf_z64 test-bf_z512`, this release |
| Bounded completion | every request within its budget | held in every top-level test | `make test`, this release |
| Start wait behind tier 0 and tier 1 reads | 9 cycles (*Microarchitecture*, Record hold) | 9 cycles over 394 starts, 62 of them beside a tier 0 or 1 read grant and 37 held. 188 of the requests, every held start among them, complete OK and their 188 output pages match the model decode. 1,503 cycles on the RTL before the bound | `make test-tb_start_wait`, this release |
| Sweep-result wait | 13 cycles | 5 cycles over 80 sweep results beside table retries and 887 starts, none held | `make test-tb_sweep_wait`, this release |
| Codewords leaving the bit-flipping decoder at raw BER 1e-3 | under 1 in 1,000 | 8.0e-4, 99.9th percentile 7 passes, C model at Z = 512 over 20,000 codewords | `make bf_figures`, this release (commit 4e38b0e) |
| Min-sum iteration length | | 314 cycles (273 blocks, 41 idle) | `make test-ms_schedule`, this release |
| Flash input rate at Z = 512 | one beat a cycle | 4,608 beats in 4,608 cycles with hard, sweep and soft bursts in turn | `make test-syn_unit`, this release |
| Synthesis at Z = 64 | | 210,733 cells with 100 macros and 28,444 flops, in 27 minutes to the end of the floorplan (by unit in the *Microarchitecture*, Synthesis) | `make pnr-block-synth`, this release (commit 3624b3d) |
| Setup slack at Z = 64 after synthesis, slow corner | 0 or more | +298.2 ps with an ideal clock before placement, from `fdata_tid` to `fdata_tready`, and -52.3 ps of hold before clock-tree synthesis, from a tracker flop into a macro pin | `make pnr-block-synth`, this release (commit 3624b3d) |
| Synthesis at Z = 512 | | 1,105,170 cells with 540 macros and 132,729 flops, in 67 minutes with its timing at 5.7 GB (by unit in the *Microarchitecture*, Synthesis) | `make synth`, this release (commit 4e38b0e) |
| Setup slack at Z = 512 after synthesis, data paths, slow corner | 0 or more | +297.6 ps with an ideal clock and no buffering, from `fdata_tid` to `fdata_tready`, +703.2 ps between flops, no failing endpoint, and -52.3 ps of hold before clock-tree synthesis | `make synth`, this release (commit 4e38b0e) |
| Unit layout | every net routed, no DRC violation, setup and hold slack 0 or more at both corners | ten of eleven units pass at Z = 64: register block, tracker, output unit, LLR mapper, statistics unit, syndrome unit, assembler, context manager, sequencer and scheduler, with fast-corner hold from +1.8 to +18.5 ps. Of the min-sum core's three parts at Z = 32 the datapath passes (hold +13.5 ps at the fast corner) and the slot memory passes (hold +0.7 ps), and the parent has not finished global routing (by unit in the *Microarchitecture*, Synthesis) | `make pnr UNITS=<unit> PNR_CORES=2`, `make pnr-ms`, this release (commits da4adf8, c4d5e6b and 3624b3d for the units, 4e38b0e and 31a8f1e for the min-sum blocks, each with the release RTL of its unit) |
| Gate-level reset from unknown state, Z = 64 netlist | every control output known after reset | known in all 508 cycles after a one-cycle and an eight-cycle reset, and unknown in all 508 without reset, in 5 minutes | `make gls-reset`, this release (netlist of commit 3624b3d) |
| Gate-level top-level tests, Z = 64 netlist | one test passes | `tb clean` (48 requests in 14,079 cycles) and `tb hard` (48 requests, 45 decodes, two of them by the min-sum core) pass, 11 minutes with the model build | `make gls-tb`, this release (netlist of commit 3624b3d) |
| Line and branch coverage of `rtl/` | 90 % | 96.0 % of lines and 97.5 % of branches after 7 exclusion rules (91.4 % and 96.5 % without them), over the 54 Z = 64 top-level tests, every cover point hit | `make coverage`, this release |
| Formal proofs | all pass | 18 of 18, all by k-induction or cover (FIFO, scheduler buffers, read tracker, context manager, bit-flipping popcount, statistics counters, statistics carries and error counters), in 50 s on four cores | formal stage of `bash .ci/run`, this release (commit 779aa32) |
| Mutants | every row killed or proved, at most two waived | 31 rows run: 29 killed, m12 and m39 proved equivalent by eqy on an earlier commit whose lines and files they still match (`dv/mutants/known_survivors.tsv`, `make mutant-proofs`), none waived. m02, m06, m09, m11, m14, m15, m22, m29 and m38 retired (`dv/mutants/retired.tsv`) | `python3 scripts/mutants.py run`, this release |
| CI wall time | half an hour on eight cores | 1,234 s and 4,548 s of processor time with 91 tests, every stage passing, on four cores (`taskset -c 0-3`) in a clean clone with an empty `HOME`, beside a layout and a second CI run (lint 41 s, elab 12 s, formal 50 s, test 1,017 s, coverage 2 s, mutants 112 s) | `bash .ci/run`, commit 779aa32 of this release |
| CI wall time on two cores | two hours | 2,314 s and 4,494 s of processor time with 91 tests, every stage passing, in a clean clone with an empty `HOME` under `taskset -c 6,7`, beside a layout and a second CI run (lint 79 s, elab 26 s, formal 83 s, test 1,912 s, coverage 2 s, mutants 212 s) | `bash .ci/run`, commit 4652fc1 of this release, whose tests are those of 779aa32 |

## Known issues

Each line is a missed target, a gap in the tests or a weakness, and its reason.
The block is not released as 1.0, because `make pnr` has not yet passed on
every unit.

- `make pnr` passes ten of eleven units and two of the min-sum core's three
  parts. The core's parent has passed placement and clock-tree synthesis, but
  its global routing had not cleared the overflow in the 9.5 um channels
  between its blocks when these figures were taken, so the min-sum core has
  no finished layout. Its blocks fill the width of a core at 30 %
  utilization, and a core at 20 % failed setup by 334 ps on `load_ready`.
- The parent times its blocks with one slow-corner model at both corners,
  because the stock flow's block abstract gives one timing model, so hold at
  the block pins is not checked at the fast corner.
- Fast-corner hold after routing is thin in some units (min-sum slot memory
  +0.7 ps, context manager +1.8 ps, scheduler +6.4 ps, output unit +10.1 ps,
  tracker +11.5 ps, each at register-file pins), because nothing in the stock
  flow repairs hold after detailed routing, which took 19.4 ps in the slot
  memory. It lies on top of the SDC's 50 ps clock uncertainty. A repair
  margin of 40 ps stops at the buffer limit in the output unit, and a layout
  at 30 ps has not finished (*Microarchitecture*, Synthesis).
- The whole block is not laid out, so its -52.3 ps of hold before clock-tree
  synthesis is repaired only within the unit layouts.
- `tb_start_wait` and `tb_sweep_wait` cannot run at gate level, because
  their monitors probe interfaces inside `tvn_top`, which the gate-level build
  leaves out.
- The flop loads of the min-sum core were counted at Z = 128 only, and the
  Z = 512 figures are worked out from the copies.
- In an earlier two-core CI run (commit df48ffa) the first mutant rows of a
  unit rebuilt most of their model (m23 192 s, m03 181 s of processor time).
  A small clean clone did not reproduce it. A precompiled header compiled
  again made every object of its model miss, so objects are now keyed on a
  checksum of the header, and in this release's CI run (commit 779aa32) m03
  built in 12 s and m23 in 13 s. The first trigger was not
  found, and a fault that changes a generated header still rebuilds its
  whole model.
- A budget of G + 1 cannot be encoded, because budgets are multiples of 64
  cycles. The tests use the nearest budgets on either side of G.
- A stale burst after a reset is checked only by `tb_reset` and
  `tb_meet_reset`, because the stress tests reset their channel model with
  the block, as the *Interface specification*, Reset, requires.
- The 32-bit counter wrap and the statistics saturation are not tested at
  the top level, because they take 2^32 counted events. Both are proved at
  the unit level from any count (*Microarchitecture*, Formal proofs), under
  register reads at most every second cycle, which the register block proof
  shows.
