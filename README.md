# Taveuni-LDPC

Taveuni-LDPC is the NAND read-recovery and soft-decoding subsystem of an
enterprise SSD controller. It reads a page through the channel sequencer,
checks and decodes a rate-0.889 quasi-cyclic LDPC codeword (8 x 72 base
matrix, circulant size Z = 512, 36,864 bits), descrambles it, checks its
CRC-32 and streams the 4 KiB information block toward host DMA, followed by
one completion per request. When a decode fails it climbs a ladder of retry
reads. When the ladder fails on a page that belongs to a stripe, it rebuilds
the codeword from the other members of the stripe on other dies. On the write
side it encodes host data into scrambled codewords of the same code and sends
them toward the channel sequencer for programming. The block runs on one
320 MHz clock and targets ASAP7 with its SRAM macros.

Release 1.0 was the read path. The write-path encoder is the first item of
later work and the cross-die XOR parity rebuild the second. The default build has every unit of the diagram, and the three
build options below can leave out the bit-flipping decoder, the read-level
tracker and the statistics counters.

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
              ◀──────── commit, done ───────────────┤ ▲ rebuilt word
              └──> completion      peer reads       ▼ │ peer words
                             seq ◀──────────────────> rbd

 write data ──> enc ──> program data ──> channel sequencer
                 └────> write completion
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
  room, the sequencer takes a new request's start within 9 cycles, however
  dense the retry traffic of other requests. The bound is internal, and the
  ports promise only the cycle budget.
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
- Write-path encoder: header parse and length check, CRC-32 and scrambler at
  128 bits a cycle, row sums through the syndrome unit's own block engine and
  the dual-diagonal parity solve, one program beat a cycle at Z = 512, with a
  start flag on each program header and an abort flag on a packet of the
  wrong length, and write completions in packet order with a four-entry
  queue. The scrambler, the CRC step and the block engine are single modules
  shared with the read path.
- Cross-die XOR parity rebuild: 16 stripe descriptors of 2 to 32 members over
  APB, two rebuild slots, a rebuild tier after the soft tiers for commands
  that name a stripe, peer reads at the peer die's history offsets and then
  the retry table, hard decode and CRC check of every peer, a K-bit
  accumulator per slot written one 128-bit beat a cycle, and the rebuilt word
  CRC checked before it leaves. Write counts guard against a descriptor
  rewritten under a request, and the lost member is matched without a search
  of the descriptor RAM.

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
| `make lint-enc` | Verilator `-Wall` and slang on the encoder alone at Z = 64 and Z = 512 |
| `make lint-rbd` | Verilator `-Wall` and slang on the rebuild unit alone at Z = 64 and Z = 512 |
| `make elab` | Yosys reads the five builds at Z = 64 and the min-sum core's layout top at Z = 32 and rejects latches, loops, undriven and multiply driven nets |
| `make test` | Model, unit and top-level tests and the review-table check; ends with `N passed, N failed` |
| `make test-<name>` | One test of `make test` with its builds (`make list-tests` names them) |
| `make formal` | SymbiYosys proofs in `dv/formal` |
| `make test-formal-<file>` | Every task of one proof file in `dv/formal` (`make test-formal-tvn_stats`) |
| `make coverage` | Line and branch coverage of `rtl/` over the Z = 64 top-level tests, with cover points; it reuses the runs of `make test` when they are there |
| `python3 scripts/mutants.py run` | The mutant table `dv/mutants/table.tsv`, each fault on a copy against its test, side by side |
| `make mutant-proofs` | eqy proofs of the mutants listed as equivalent (outside CI) |
| `make model` | Murphi models of the request protocol with the soft tiers, of the sequencer pipeline and of the rebuild slot (outside CI) |
| `make ber` | C fixed-point model against the floating-point model at the five soft points of the *Decoding specification*; `BER_FLAGS="--hard --unquantized"` runs the five hard-input points (outside CI) |
| `make bf_figures` | Bit-flipping figures at raw BER 1e-3 (outside CI) |
| `make test-tb_latency_z512` | Hard-path latency over 10,000 hard codewords beside soft decodes (outside CI) |
| `make test-tb_rebuild_time_z512` | Rebuild time of stripes of 2 to 32 members at Z = 512 (outside CI) |
| `make test-ms_long` | `ms_z64` and `ms_z512` on a second seed each (outside CI) |
| `make ms-loads` | Loads of every flop of the min-sum core synthesized alone at Z = `MS_LOADS_Z`, 128 by default (outside CI) |
| `make test-tb_stress_aggressive` | The three stress tests with `+stress_aggressive=1` on seeds 201 to 215, or on `STRESS_SEEDS`, ending with `N passed, N failed` (outside CI) |
| `make test-tb_seeds` | `tb_random` and `tb_random_soft`, or the Z = 64 tests named in `SEED_TESTS`, on seeds 301 to 320, or on `SEEDS`, ending with `N passed, N failed` (outside CI) |
| `make synth` | OpenROAD flow synthesis at Z = 512 and the data-path timing of the netlist at both corners (`syn/timing.tcl`), about 70 minutes and 6 GB |
| `make pnr-block-synth` | The whole block at Z = 64 to synthesis and floorplan timing |
| `make pnr` | OpenROAD flow to the final report, unit by unit from the same `syn/config.mk` and SDC (`UNITS=tvn_llr` lays out one), every unit at Z = 64 but the min-sum core, which is laid out at Z = 32 in three parts as `make pnr-ms` does |
| `make pnr-summary` | One table of the unit layouts already run, failing for any unit without a finished layout |
| `make pnr-retime` | The finished unit layouts timed again at both corners under the SDC of the tree, failing on a negative slack or a missing layout |
| `make pnr-ms` | The min-sum core at Z = 32 to the final report, its datapath and slot memory as blocks and then their parent |
| `make pnr-ms-floorplan` | Synthesis and floorplan of the three parts of the min-sum core at Z = 32 |
| `make gls` | Reset check in Icarus from unknown state (`make gls-reset`), then `tb clean`, `tb hard`, `tb write` and `tb rebuild` in Verilator (`make gls-tb`), on the Z = 64 netlist of `make pnr-block-synth` (outside CI) |

CI runs `bash .ci/run`, which runs lint, elab, formal, test, coverage and the
mutants one after the other and prints the wall time and processor time of
each stage. Targets that run jobs side by side use `JOBS` cores, by default
every core that `nproc` reports, which honours `taskset` (`make test JOBS=2`).
How the builds and tests are scheduled and cached is described in the
*Microarchitecture*, Build and test flow.

## Results

The RTL of release 1.0 is that of commit 1d7fe36. Commit 3624b3d differs from
it only in the min-sum datapath's copy count at Z = 8, which leaves its
netlist at Z = 16, 32 and 64 as it is. Commit eb0ee12 moved the block engine,
the scrambler and the CRC step of the syndrome and output units into shared
modules, and commit c639eba added the write-path encoder and its registers.
The commits from c3bca01 to 3700333 added the cross-die parity rebuild, with
the rebuild unit and changes to the sequencer, the context manager, the
scheduler, the min-sum core, the output unit, the registers and the
statistics. Commit 40bae10 resets the valid bit of the min-sum core's
issued block, and commits f6b78c8 and 6236e6b hold the history write of a
request until its output grant. Commit 3bcc0fe takes the unit-busy term of
the idle flag from a register, and commit e7b3cfc wires the read-ID lookup
from the flash port to the context manager. A figure is of the RTL of its commit, the
unit layouts of earlier commits ran on the release RTL of their unit, and a
figure whose commit is not recorded is of the release RTL. The figures of
tests in `make test` were taken from the CI run of 8088be8. Every test of
`make test` passed again in the CI runs of 7bca3d3, e30a94b, eda22be and 8f75921. Targets at Z = 512 are the
product's, and the conditions are those of the test.

| Figure | Required | Measured | Measured by | Commit |
|---|---|---|---|---|
| Hard-path latency, 99.9th percentile, core busy with soft decodes | 1,000 cycles | 777 cycles (median 268) over 10,023 hard codewords at raw BER 1e-3, beside 105 soft decodes (2-bit, raw BER 1.3e-2, one at a time) | `make test-tb_latency_z512` | fd0112d |
| Hard-path latency, short run in CI | 1,000 cycles | 604 cycles (median 268) over 323 hard codewords, beside 4 soft decodes, conditions as above, and beside 339 write packets at 4.39 GB/s | `make test-tb_latency_short_z512` | 8088be8 |
| Hard-path latency beside rebuilds | reported, no target | 739 cycles at most (median 268) over 322 hard codewords at raw BER 1e-3, beside 9 rebuilds of 8-member stripes with 63 peer transfers and beside write packets; the 52 codewords whose decode met a peer transfer also have median 268 and at most 739 | `make test-tb_rebuild_latency_z512` | 1e019a1 |
| Rebuild time at a read time of 2,000 cycles | reported, no target | from slot take to completion 3,180 cycles for 2 members, 7,556 for 16 and 12,852 for 32, clean peers, no other traffic (*Microarchitecture*, Rebuild time) | `make test-tb_rebuild_time_z512` | f9290ad |
| Sustained throughput | 4.0 GB/s | 4.55 GB/s over 96 requests at raw BER 1e-3, read time 2,000 to 2,200 cycles, beside 101 write packets at 4.39 GB/s | `make test-tb_throughput_z512` | 8088be8 |
| Write throughput, user data | 4.0 GB/s | 4.39 GB/s over 32 back-to-back packets with a ready sink, 298 cycles a packet, every program beat and completion equal to the C model | `make test-tb_write_throughput_z512` | 8088be8 |
| Soft-decode failure rate against floating point | within a factor of 2 | at most 1.43 (*Decoding specification*, Failure rate against the floating-point model) | `make ber` | 4e38b0e |
| Hard-input decode failure rate against floating point | within a factor of 2 | at most 1.18 (*Decoding specification*, Hard input) | `make ber BER_FLAGS="--hard --unquantized"` | 4e38b0e |
| Bit-exact with the C model | every decode | every min-sum decode at Z = 8, 32, 64 and 512 and every bit-flipping decode at Z = 64 and 512, with preemption and kills | `make test-ms_z8 test-ms_z32 test-ms_z64 test-ms_z512 test-bf_z64 test-bf_z512` | fc34f08 |
| Bounded completion | every request within its budget | held in every top-level test | `make test` | 8088be8 |
| Start wait inside the sequencer behind tier 0 and tier 1 reads, not seen at the ports | 9 cycles (*Microarchitecture*, Record hold) | 9 cycles over 394 starts with 37 held, every held request completing OK with its page matching the model, against 1,503 cycles before the record hold | `make test-tb_start_wait` | 8088be8 |
| Sweep-result wait | 13 cycles | 5 cycles over 80 sweep results (*Microarchitecture*, Record hold) | `make test-tb_sweep_wait` | 8088be8 |
| Codewords leaving the bit-flipping decoder at raw BER 1e-3 | under 1 in 1,000 | 8.0e-4 in the C model (*Decoding specification*, Measured figures) | `make bf_figures` | 4e38b0e |
| Min-sum iteration length | | 314 cycles, 41 of them idle (*Microarchitecture*, Min-sum core) | `make test-ms_schedule` | fc34f08 |
| Flash input rate at Z = 512 | one beat a cycle | 4,608 beats in 4,608 cycles, hard, sweep and soft bursts in turn | `make test-syn_unit` | fc34f08 |
| Synthesis at Z = 64 | | 264,041 cells (15,255 in the encoder, 32,420 in the rebuild unit, 26,147 in the sequencer against its budget of 30,000) and 110 macros, 17 min at 1.7 GB (*Microarchitecture*, Cells and timing after synthesis) | `make pnr-block-synth` | e7e8087 |
| Setup slack at Z = 64 after synthesis, slow corner | 0 or more | +246.8 ps at the floorplan with an ideal clock, from `fdata_tid` to `fdata_tready` through the read-ID lookup, with the driving cell and load of the SDC, and -52.3 ps of hold before clock-tree synthesis | `make pnr-block-synth` | e7e8087 |
| Synthesis at Z = 512 | | 1,217,190 cells (26,603 in the sequencer) and 552 macros, 72 min at 5.9 GB on a loaded machine (*Microarchitecture*, Cells and timing after synthesis) | `make synth` | dc598a9 |
| Setup slack at Z = 512 after synthesis, data paths, slow corner | 0 or more | +255.6 ps with an ideal clock on `fdata_tready`, no failing endpoint, +511.4 ps on `prdata`, +346.4 ps on the reset paths, and -52.3 ps of hold before clock-tree synthesis | `make synth` | dc598a9 |
| Unit layout with the port budgets | every unit passes (*Microarchitecture*, Flow) | the register block, the tracker, the output unit, the statistics unit, the assembler, the encoder, the context manager, the sequencer, the rebuild unit, the scheduler and the three parts of the min-sum core (datapath, slot memory and parent) pass at both corners, every net routed and no DRC violation, the assembler when timed again under the final budgets. The syndrome unit and the LLR mapper have no finished layout after two runs each (*Microarchitecture*, Unit layouts) | `make pnr UNITS=<unit>`, `make pnr-ms`, `make pnr-retime` | 09ba247 to 96cb094 by unit |
| Layout of the rebuild unit at Z = 64 | routed, no DRC violation, setup and hold 0 or more | 42,199 cells and 8 macros, every net routed, no DRC violation, setup +6.0 / +186.0 ps and hold +99.9 / +1.8 ps at the slow / fast corner, 79 min at 13.7 GB (*Microarchitecture*, Unit layouts) | `make pnr UNITS=tvn_rbd PNR_CORES=3` | e7e8087 |
| Gate-level reset from unknown state, Z = 64 netlist | every control output known after reset | known after a one-cycle and an eight-cycle reset, unknown without reset (*Microarchitecture*, Gate-level simulation) | `make gls-reset` | netlist of e7e8087 |
| Gate-level top-level tests, Z = 64 netlist | one test passes | `tb clean`, `tb hard`, `tb write` and `tb rebuild` pass, 38 min at 7.0 GB with the reset check, beside layouts and a CI run (*Microarchitecture*, Gate-level simulation) | `make gls-tb` | netlist of e7e8087 |
| Line and branch coverage of `rtl/` | 90 % | 97.2 % of lines and 97.8 % of branches over the Z = 64 top-level tests with 13 exclusion rules (92.1 % and 96.7 % without), 100 % of lines and 99.3 % of branches of `rtl/rbd`, every one of the 54 cover points hit | `make coverage` | eda22be |
| Formal proofs | all pass | 22 of 22, the slot ownership proof of the rebuild unit among them (*Microarchitecture*, Formal proofs) | `make formal` in `bash .ci/run` | eda22be |
| Mutants | every row killed or proved, at most two waived | 45 of 48 rows killed, the two directed rows of the rebuild unit among them (killed by `tb_rebuild` through the rebuilt word's CRC), m12 and m39 proved equivalent on an earlier commit, m55 waived with its reason (`dv/mutants/known_survivors.tsv`), twelve retired (`dv/mutants/retired.tsv`), 10.5 min with eight jobs | `python3 scripts/mutants.py run` in `bash .ci/run` | eda22be |
| CI wall time | half an hour on eight cores | 1,719 s on eight cores with the machine to itself, 125 tests, every stage passed. At eda22be it took 1,850 s, 50 s over, beside the layouts of two min-sum blocks (*Microarchitecture*, Continuous integration) | `bash .ci/run` | 8f75921, eda22be |
| CI wall time on two cores | two hours | 4,507 s under `taskset -c 6,7`, 120 tests, every stage passed, beside a layout and the eight-core run | `bash .ci/run` | c05f476 |
| CI stages on the final RTL | every stage passes | lint 34 s, elab 11 s, formal 123 s, test 986 s (125 passed, 0 failed), coverage 5 s, mutants 560 s, 1,719 s in all, on a clean clone with an empty HOME | `bash .ci/run` | 8f75921 |

## Known issues

Each line is a missed target, a gap in the tests or a weakness, and its reason.

- Hold at the pins of the min-sum blocks is checked only in the parent's
  layout, against each block's timing model, because the core is too large to
  lay out as one netlist.
- Fast-corner hold after routing is thin in some units (+0.4 ps in the
  context manager, +1.8 ps in the rebuild unit, +2.2 ps in the min-sum
  parent, +3.4 ps in the output unit and the min-sum slot memory), because
  the stock flow repairs no hold after detailed routing (*Microarchitecture*,
  Hold after routing).
- The whole block is not laid out, so its -52.3 ps of hold before clock-tree
  synthesis is repaired only within the unit layouts. A path between units is
  timed in each unit's layout against the port budgets, which add up to one
  cycle at every boundary (*Microarchitecture*, Port budgets), but the wires
  between units, the OR of the event flags in `tvn_top` and the skew of one
  clock tree across the block are not timed.
- `tb_start_wait`, `tb_sweep_wait` and `tb_min_sum_reset` cannot run at gate
  level, because their monitors probe interfaces inside `tvn_top` that the
  netlist does not have.
- The flop loads of the min-sum core were counted at Z = 128 only, and the
  Z = 512 figures are worked out from the copies.
- The write traffic beside the reads in `tb_throughput_z512` and
  `tb_latency_short_z512` uses page type 7, which the block passes through,
  so the channel model checks and drops those packets without storing cells,
  to keep the runs short. The long run `make test-tb_latency_z512` has not
  been repeated with write traffic.
- The encoder and the rebuild unit have no cell budget, because they were
  added after the budgets were set.
- The encoder alone (`make lint-enc`) is not part of `make lint`, which lints
  it inside every shipped build of `tvn_top`.
- A budget of G + 1 cycles cannot be tested, because budgets come in units of
  64 cycles, so the tests take the nearest budgets on either side of G.
- A stale burst after a reset is checked only by `tb_reset` and
  `tb_meet_reset`, because the stress tests reset their channel model with the
  block, as the *Interface specification*, Reset, requires.
- The syndrome unit and the LLR mapper have no finished layout with the port
  budgets. Both runs of the syndrome unit were stopped to make room in
  memory, and the second gave -67.3 ps of setup on its global route, on a
  net that had no budget of its own then. Both runs of the LLR mapper ran out of
  memory in detailed routing, after +33.8 ps of setup on the global route.
  In the floorplan report of `make pnr UNITS=tvn_syn`, after synthesis, the
  syndrome unit has +61.4 ps under the final budgets.
- The min-sum parent's detailed routing takes 24.2 GB, nearly all the
  memory of the 24 GB machine, so it must run alone (*Microarchitecture*, Unit
  layouts).
- The assembler's layout missed setup by 13.3 ps under its SDC, in which the
  soft-read reservation's tag and generation and the soft-read request's
  buffer arrived at 1,250 ps. They leave flops of their senders, and the
  final SDC gives them 930 ps, under which the same layout passes
  (`make pnr-retime`). A second run ran out of memory in detailed routing.
- The layouts of the sequencer and the assembler (e47c0df) and of the
  context manager and the register block (97f4785) ran before the last
  edits of the port budgets, and they are shown under the final SDC by
  `make pnr-retime`, with the same figures but for the assembler.
- `make synth` at Z = 512 has not been run on the RTL with the idle flag's
  register and the read-ID lookup wired from the port, and its row is of
  dc598a9.
- The scheduler unit test's minimum counts depend on its random traffic.
  `sched_unit_512` falls short of its minimum of jobs killed in their
  submission cycle at seed 4 (2 against 5), and `make test` runs it on
  seed 14. Hard jobs killed as the hard slot frees come mostly from a
  directed phase, because random traffic rarely reaches them.
- The rebuilt word's CRC cannot fail at the ports with a working block,
  because the CRC is affine. `REBUILD_CRC_COUNT` is exercised only by the
  two directed mutant rows of the rebuild unit.
- A rebuild slot counts a peer read as outstanding until its outcome
  returns, after the decode, so past eight peers the flash input of a
  rebuild waits about 344 cycles for each group of eight reads
  (*Microarchitecture*, Rebuild time).
- A peer job already queued when its rebuild fails is still decoded, and its
  word is dropped by the rebuild unit's owner check.
- A host word that passes its CRC behind a peer word can wait one transfer
  (K/128 + 3 cycles) before asking for its grant, which counts against its
  watchdog.
- The formal proof of the rebuild unit reaches a release after a kill during
  a transfer and after a failure, but not after a rebuilt word (about 85
  steps). That every peer request belongs to its slot's owner is checked in
  simulation only, and the withdrawal of a killed owner's request is proved.
- The cover points of stripe mismatches count a mismatch against every
  rebuild still open, because the mismatch event names no slot, and count it
  as found at entry when no peer read was sent. The kill phases of
  `tb_rebuild_kill` sweep the cancel around cycles measured in a run without
  a cancel, so a timing change of more than about two cycles makes them miss
  their cases and fail.
- The 32-bit counter wrap and the statistics saturation are proved at the unit
  level only (*Microarchitecture*, Formal proofs), because a top-level test
  would take 2^32 counted events.
- A kill in the cycle in which the output unit takes a rebuilt word's header
  sends the rebuild slot to release while the word may still be read from
  its accumulator. Whether the output unit's own kill drop always covers
  that word has not been checked by a test or a proof.
- With the owed history writes in its random stream, the sequencer unit test
  on seed 12, which `make test` does not run, holds no sweep result in the
  rebuild run of its sweep-result flood and fails that check.
- Layouts started side by side each write the port list of the unit tops, so
  a later `make pnr` of a unit can find its top stale and synthesize it again.
