# Wajir-LBIST

Wajir-LBIST is a hybrid at-speed logic BIST and scan-compression subsystem for
up to eight test partitions of 512 scan chains each. Every partition has a
64-stage ring-generator decompressor with a phase shifter, an X-masking XOR
compactor to eight outputs and a 64-bit MISR. Launch-on-capture clock control
covers four functional clock domains. The central-compute build streams
compressed patterns over 64-bit AXI4-Stream, with APB registers and a
safety-manager handshake. The camera build adds an IEEE 1149.1 TAP and 16+16
tester pins.

The specification is `doc/interface.rst`. The microarchitecture of each unit
is in `doc/design_*.rst`, the test plan in `doc/verification.rst` and the
design-review findings in `doc/design_review.rst`. The fixture core
(`rtl/wjr_fixture_core.f`, `doc/fixture_core.rst`) is a scan-ready test
partition of 2,557 cells, a pipelined 16x16 multiply-accumulate unit with a
request arbiter over the four functional domains, used for fault-coverage
measurement and the top-level LBIST test of partition 0. It is in neither
build.

## Block diagram

```
                 +------------------------------- wjr_lbist_cc -------------------------------+
 AXI4-Stream in  |  +-------------+   ingress FIFO    +-----------+                           |
 --------------->|  | stream port |==== x8 =========> | unpack,   |--channels--+              |
 AXI4-Stream out |  | parser,     |   egress FIFO     | mask queue|            |              |
 <---------------|  | egress arb  |<=== x8 ========== | pack      |<-response-+|              |
                 |  +-------------+                   +-----------+           ||              |
                 |        core clock        |          shift clock            ||              |
                 |  +-------------+  +-------------+   +-----------+   +------vv---------+    |
 APB ----------->|  | register    |  | session     |   | pattern   |-->| partition slice | x8 |
 SM req/gnt <--->|  | file        |  | control     |-->| sequencer |   | ring gen, phase |<---+--- scan out
 IRQ <-----------|  +-------------+  +-------------+   +-----------+   | shifter, masks, |----+--> scan in
                 |                          |               |          | compactor, MISR |    |
                 |  +-------------+  +-------------+  +-------------+  +-----------------+    |
                 |  | fail log    |  | snapshot    |  | checkpoint  |<--------- MISR          |
                 |  | (64 records)|<-| store, x8   |  | compare     |                         |
                 |  +-------------+  +-------------+  +-------------+                         |
 func clk x4 --->|  +----------------------------------------------------+                    |
 core clk ------>|  | clock controller: divider, 4 OCCs, pulse trains,   |-----------------> partition
                 |  | 32 partition clock gates, abort path, clock limits |                    clocks, SE
                 |  +----------------------------------------------------+                    |
                 +----------------------------------------------------------------------------+

 wjr_lbist_cam: the same core, with the stream port replaced by

 TCK, TMS,   +-----+   +-------------------+   register access    +---------------+
 TDI, TRST ->| TAP |-->| SIB network:      |--------------------->| register file |
 TDO <-------|     |   | status, access    |                      +---------------+
             +-----+   +-------------------+
 tester clk ------------> glitch-free mux in the clock controller (100 MHz shift clock)
 16 scan-in pins  -->+------------------+--> channels of the active partitions
 16 scan-out pins <--| pin router,      |<-- folded compactor outputs
                     | per-pin deskew   |
                     +------------------+
```

## Features

- Eight partitions of up to 131,072 scan cells (512 chains of up to 256 cells).
- Ring generator with 2, 4 or 8 channel injectors, phase shifter to 512 chains,
  seed table with reload every R patterns and toggle-limited low-power fill.
- Static, per-pattern and mask-table chain-group X masks, XOR compaction 512
  to 8, fold to 4 or 2 outputs.
- 64-bit MISR with golden compare, per-partition checkpoints and a fail log of
  64 records.
- Snapshots of PRPG, MISR and run pointers every S patterns (32 kept) and
  restart from any snapshot.
- Overlapped load and unload, padding for unequal chains, lockstep stall.
- Launch-on-capture with one to four pulses per domain in programmed order,
  glitch-free switching between shift and functional clocks, limits on a
  stopped functional or tester clock.
- AXI4-Stream ingress and egress with whole-packet credit, four mask entries
  per partition, one beat per core cycle.
- IEEE 1149.1 TAP with a SIB register network, 16+16 tester pins with run-time
  mapping and per-pin deskew, 100 MHz tester shift clock (camera build).
- Four-phase safety-manager handshake with grant timeout and run watchdog.

## Build and test

The tools are Verilator 5, slang, Yosys with `read_slang`, Icarus Verilog,
SymbiYosys and Python 3 with `galois` 0.4.11, `numpy` and `kyupy` 0.0.5 (with
`numba` and `lark-parser`). The OpenROAD flow's ASAP7 platform and OpenSTA are
needed for `make synth` and `make gls-reset` only. `.ci/run` installs what is
missing and then runs the test command:

```
make lint test elab coverage formal mutants
```

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each build (`wjr_lbist_cc`, `wjr_lbist_cam`), the fixture core and the primitives |
| `make test` | Unit and top-level tests of both builds, polynomial and model checks, encoding rates, the fixture core behind partition 0, each test and seed as its own job |
| `make elab` | Yosys elaboration with latch, loop and driver checks |
| `make formal` | SymbiYosys proofs of FIFO ordering (unbounded) and of the abort bound, and the abort-bound assertions in a random-clock Verilator run |
| `make mutants` | The one-line RTL faults of `dv/mutants/mutants.csv` (deliberate test bugs, each applied to a copy) against their tests |
| `make synth` | Full-size synthesis of both builds onto ASAP7 with `fakeregfile_128x64` macros, slow-corner timing with OpenSTA, and a cell table per unit for both builds and the reduced build (outside CI) |
| `make gls-reset` | The synthesized netlists in Icarus from an all-X start through reset, with the reset pin low from time zero and with it high first (outside CI) |
| `make faultcov` | Stuck-at and launch-on-capture transition coverage of the fixture core with kyupy after 16,384 LBIST patterns (outside CI) |
| `make coverage` | Line and branch coverage, cover points and covergroup bins over every top-level test of both builds |
| `make encoding` | Encoding-rate table of the cube encoder, 2,000 cubes per figure (outside CI) |

`make test` runs its targets side by side with `TEST_JOBS` jobs (the number of
cores by default). The sizes are set in `rtl/pkg/wjr_lbist_pkg.sv`. A reduced
build of two partitions of 128 chains is made with
`+define+WJR_NUM_PARTITIONS=2` and `+define+WJR_NUM_CHAINS=128`.

## Measured results

Each figure was measured by the make target beside it.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Shift efficiency, eight partitions, 256-cell pattern, 240 MHz shift, 8 channels, four domains of two pulses at 480 MHz, 60% source valid | at least 94% | 94.5% worst pattern (271 shift cycles per pattern) | `make test-top-stream-eight` |
| The same at 4 and 2 channels | reported | 94.5% | `make test-top-stream-eight-c4`, `-c2` |
| The same at 120 and 60 MHz shift | reported | 95.9% and 96.6% | `make test-top-stream-eight-s120`, `-s60` |
| Shift efficiency, one partition | at least 94% | 94.5% | `make test-top-stream` |
| LBIST pattern overhead, eight partitions, 256-cell chains, 240 MHz shift, four domains of 2, 4, 1 and 2 pulses at 480 MHz | reported | 271 shift cycles per pattern (15 of overhead, 94.5%) | `make test-lbist-keyon-full` |
| The same with 2, 2, 4 and 4 pulses | reported | 273 shift cycles per pattern (17 of overhead, 93.8%) | `make test-lbist-keyon-full` |
| LBIST pattern overhead, eight partitions, four domains of 4, 3, 1 and 4 pulses, L = 68 | reported | 90 shift cycles per pattern at worst (22 of overhead) | `make test-lbist-keyon` |
| LBIST pattern overhead, four domains of 2, 3, 1 and 4 pulses, L = 65 | reported | 84 shift cycles per pattern at worst (19 of overhead) | `make test-lbist-keyon` |
| LBIST pattern of 200 cells, one partition | reported | 213 shift cycles | `make test-lbist-single` |
| Low-power fill, scan-in toggle rate at weight 5 and 2 | reported | 15.1% and 31.8% | `make test-lbist-keyon` |
| Functional clocks back after an abort (stream, software abort mid-shift, and cutting a four-pulse capture train of a 50 MHz domain) | within 64 core cycles | 7.0 and 36.1 core cycles | `make test-top-stream-abort-shift`, `-abort-pulse` |
| Functional clocks back after a TAP reset | within 64 core cycles | 7.7 core cycles | `make test-cam-tap-reset` |
| Gate-level reset from an all-X start, both builds, reset pin low from time zero and high first | every control output known after reset | pass | `make gls-reset` |
| Restart from a snapshot while `SNAP_DATA` is read in every cycle | the specification's nine core cycles for the snapshot read | first advance 25 core cycles after the command, as without reads | `make test-lbist-restart-reads` |
| Functional clocks back after an abort, clock controller alone | within 64 core cycles | at most 39 core cycles, and 49 with the tester clock stopped | `make test-clk` |
| Encoding rate, 1% care bits, 8 channels | at least 99% | 99.25% (1,985 of 2,000); 99.33% (298 of 300) in `make test` | `make encoding`, `make test-encoding` |
| Encoding rate, 1.5% care bits, 8 channels | reported | 0.70% (14 of 2,000) | `make encoding` |
| Encoding rate, 1% and 1.5% care bits, 4 and 2 channels | reported | 0% (fewer channel variables than care bits) | `make encoding` |
| Stuck-at coverage of the fixture core after 16,384 LBIST patterns, capture program `0:4,1:4,2:4,3:4` | at least 95% | 86.69% from the captures (missed); 96.69% with the shift path credited | `make faultcov` |
| Launch-on-capture transition coverage of the fixture core, same run | at least 80% | 79.29% from the captures (missed); 87.60% with the shift path credited | `make faultcov` |
| Cells and `fakeregfile_128x64` macros, `wjr_lbist_cc` | reported (the design review budgets 25 macros) | 194,161 cells, 25 macros | `make synth` |
| Cells and macros, `wjr_lbist_cam` | reported (9 macros budgeted) | 157,269 cells, 9 macros | `make synth` |
| Worst setup slack before placement, ASAP7 slow corner, `wjr_lbist_cc` | no negative slack | core +614.8 ps, shift +861.7 ps, functional +1638.5 ps, no failing endpoint | `make synth` |
| Worst setup slack before placement, ASAP7 slow corner, `wjr_lbist_cam` | no negative slack | core +485.6 ps, shift from the divider +847.6 ps, shift from the tester clock +7646.8 ps, tester +7896.9 ps, TCK +9674.0 ps, functional +1646.0 ps, no failing endpoint | `make synth` |
| Line and branch coverage of the shipped RTL over every top-level test | at least 90% | 97.9% of lines, 97.4% of branches | `make coverage` |
| Cover points of the corner cases and the checkpoint walk | every point hit | 4 of 5 (`c_abort_in_double` not hit) | `make coverage` |

## Known issues

The list below names every feature not built yet, every missed or unmeasured
target, every test that fails and every known weakness.

- `.ci/run` took 1,972 s (33 minutes) on eight cores from a clean clone with an empty HOME (lint 48 s, test 606 s, elab 29 s, coverage 281 s, formal 214 s, mutants 794 s), just over the aim of half an hour. The mutant step is the longest, because every mutant builds its unit testbench anew. On two cores the run has not been timed.
- The fixture-core coverage targets are missed from the captures: stuck-at 86.69% against 95% and launch-on-capture transition 79.29% against 80% (`make faultcov`). The most the captures can reach with this fault list is 86.94% and 79.70%, because the shift legs of the scan multiplexers (8,885 stuck-at faults) and the first-cell loads (1,641) are exercised only by the shift, and the scan-enable network (6,174 transition faults) and 1,152 wires between domains need a shift launch or inter-domain capture. With the shift path credited by its structural rule the figures are 96.69% and 87.60%, reported on a separate line. One design attempt (wrapper cells and 48 test points) was made on top of the two earlier ones, and no further test point can pass the ceiling.
- The fixture fault list is not collapsed, has no clock-network transition faults, and MISR aliasing is neglected. The two-pulse capture program was not measured again on the wrapped core. `scripts/faultcov*.py` keeps its own observability pass and fault-site pruning (1,175 lines in three files), because a whole-netlist `c_prop` per fault would take about 10^5 s for this fault list.
- The fixture core has 2,801 cells (the requirements give about 3,000). It has no synthesis or timing target of its own.
- In `test-lbist-fixture` the signature of the stuck-cell run is not predicted, only its FAIL result and fail record, and the design assertions are off during that run because the fixture's shift assertion reports the forced cell.
- `make pnr` does not exist. `make synth` times the netlists before placement with ideal clocks and no wire parasitics, so the margins will shrink after placement, and hold is reported for information only. The port delays (20% of the period as maximum, 5% as minimum) are assumed, since no document states them. The two-partition reduced build is 55,824 generic cells after the checkpoint-walker rework (`make synth`, unit table), more than the 40,000 at which the requirements ask for layout at reduced size or unit by unit.
- `wjr_lbist_cc` synthesizes to 194,161 ASAP7 cells (`make synth`) against the architecture's estimate of about 50,000. After the checkpoint-walker rework the largest parts are the stream port (32,349 generic cells, of which the unpackers 10,075), the signature unit (30,630, of which snapshot RAMs built from flops 12,463), the partition slices and the register file (19,462). Each unit over twice its estimate has its reason in the Synthesis document; the fixes listed there (snapshot global part in macro rows, shared unpacker sizes, fail-collector slots holding an entry index, tables of the register file in RAM) are not made yet.
- In `make gls-reset` with the core reset pin low from time zero, `o_part_clk` is unknown for about 7 core cycles after the pin release, while the internal reset still holds, because in a four-state simulation the divider phase becomes known only at its restart after the release. The check therefore counts outputs other than those the reset holds low only from 17 core cycles after the release. Silicon is not affected.
- The formal task `retake` (gate exclusion at all times with the take free in every cycle) is undecided: abc pdr proved 19 of 52 properties in 57 minutes and left the exclusion properties open, so it is not in `make formal`. The hand-over race it found is closed by the take count of each OCC and is covered in simulation by `make test-clk`, `make test-top-clock-race` and `make test-cam-clock-race`.
- The formal task `pulse` (whole pulses from two edges after the abort) is undecided after 15 minutes of abc pdr, so whole pulses and gate exclusion in the first two edges are checked in simulation only. The abort proof covers running functional clocks of 48 MHz and faster on a half-core-cycle grid in the central-compute build, not the tester mux, a stopped functional clock or a core reset as the abort event.
- `make coverage` counts Verilator's block and branch points only, with no expression, toggle or state coverage, and code that no test can reach (default arms of fully decoded cases) is counted as uncovered. The coverage runs use seed 1 only.
- `make coverage` does not hit the cover point `c_abort_in_double`, which needs the take withdrawn at the pulse generator inside a double pulse: `test-top-clock-double` puts the abort edge between the two pulses at the ports on every seed, but the withdrawn take reaches the generator only after the second pulse, which is then whole. Nor does it hit 16 covergroup bins: LBIST at 60 MHz shift, stream mode at 2 or 4 channels at 120 or 60 MHz (4 bins), and a TAP reset from any state group other than idle (12 bins, counting the group points). All are listed in `COVERAGE_KNOWN_ISSUES`, reported, and do not fail CI. The functional coverage model has no bins yet for abort source against the phase it lands in, for ingress FIFO empty and egress FIFO full at the last shift as separate cases, or for the mask of a stream packet, and a covergroup of protocol error codes was removed because it reported impossible counts in the camera build.
- The zero-bit scan checks of `test-cam-tap-states` have not been tried against a planted fault.
- The four-cycle guard on the tester-clock shift-gate status rests on analysis only, since `test-clk` also passes with a guard of two. A tester clock stopped low now holds that status until the loss is detected, which brings the return after an abort at the moment of the stop to an estimated 60 core cycles at 50 MHz (51 measured at worst by `make test-clk`).
- The ASAP7 branches of the clock gate, clock mux and RAM wrappers are checked by `make synth` and `make gls-reset` only, not by `make lint`, and the `fakeregfile_128x64` enable polarities are assumed. The macro's simulation model (`dv/gls`) is the project's own.
- The top-level testbenches keep the design assertions off for the first 20 core cycles of the power-up reset, because assertions in `wjr_fifo_dc`, `wjr_fail_collect` and `wjr_ckpt_walk` still fire on random power-up state at the first core edge.
- After an abort, a sink that never takes the egress packet already offered keeps the clear step, and `STATUS.BUSY`, waiting. Only a core reset recovers, because AXI4-Stream does not allow the offered beat to be withdrawn.
- The specification has one low-power fill weight for every partition, so low-power fill on some partitions only cannot be programmed or tested.
- `test-lbist-keyon` runs chains of 40 to 72 cells to stay within the test budget; the full-length run (`test-lbist-keyon-full`, 256 cells) runs 8 to 20 patterns.
- The stream tests draw random channel data rather than the cube set of the tester tests. The camera cube tests compare their pin responses with the stream prediction of the same stimulus, not with a run of the central-compute build.
- The end-of-run revocation sweep of `test-lbist-abort` takes its timing from a reference run, so the exact boundary edge is not hit on every seed.
- For aborts by a functional reset and by a protocol error the top-level tests check that the functional clocks run again, not the 64-cycle bound, because no edge of the abort event is visible at the ports.
- The camera tests check the abort bounds with 480 MHz functional clocks only (the hand-over race test `cam_clock_race` also runs at 50 MHz), `cam_capture_miss` misses its window clearly rather than by one cycle, and `cam_regs` reads back 16 of about 150 read-write words per seed. Its APB and TAP ordering sweep reads one internal signal to find the cycle in which the TAP request arrives.
- Verilator is two-state, so TRST must fall after time zero in a simulation. The four-state power-up of the TAP runs in Icarus at unit level only.
- A register access in flight when the TAP is reset is performed once or not at all, as the specification allows, so the tests can check only that it is not performed twice.
- The scan-out pins have no deskew; the specification gives deskew for the scan-in pins only.
- The partition model's capture function mixes chains only within one group of 16, and each chain lies in one domain. Cross-domain capture is exercised only by the fixture core on partition 0 (`test-lbist-fixture`).
- The reference model and its Python checks were written together, so a misreading of the specification shared by both would not be caught.
- The encoding rate at 1% care bits and 8 channels is 99.25% on 2,000 cubes (`make encoding`), which meets 99% with a 95% confidence interval reaching down to about 98.9%.
- The 16-cycle capture window has no margin: every synchronizer hand-over that loses a destination cycle costs 0.35 points of shift efficiency. The done toggle of each slot leaves on the falling edge that ends its last pulse, so that a clock stopped high can never let the shift branch open behind it, and this half functional period per slot took the stream figure from 270 to 271 shift cycles per pattern (94.5%).
- The dual-clock FIFO does not support a reset of one side alone, and `wjr_sync_pulse` needs its source pulses spaced by at least three destination periods plus one source period.
- A checkpoint table whose entries of one partition are closer than the specified 16 observation steps may have entries skipped without a compare, as the specification allows, and such a skip is not counted anywhere.
- A core reset within about three functional cycles of a withdrawn take that a slow OCC has not yet followed, followed at once by a new take, could still see a stale ready and open that domain's shift gate while its functional gate is enabled, a clock glitch, because the core reset sets every take count to zero in one step. No test covers it, and it is a release blocker.
- Mutant M31 survives `test-stream` because Verilator folds its out-of-range index onto bit 0, and eqy finds it not equivalent. Mutant M38 survives `test-cam-tap` because Test-Logic-Reset clears the flag before any capture. Both stay in the table as known issues. M17 and M33 are waived with their reasons in the table.
