# Wajir-LBIST

Wajir-LBIST is a hybrid at-speed logic BIST and scan-compression subsystem for
up to eight test partitions of 512 scan chains each. Every partition has a
64-stage ring-generator decompressor with a phase shifter, an X-masking XOR
compactor to eight outputs and a 64-bit MISR. Launch-on-capture clock control
covers four functional clock domains. The central-compute build streams
compressed patterns over 64-bit AXI4-Stream, with APB registers and a
safety-manager handshake. The camera build adds an IEEE 1149.1 TAP and 16+16
tester pins.

This is release 1.0 with weighted-random fill per chain group and on-chip
expected-response compare for the stream build added. Both builds carry
every feature listed below, and no corruption of stimulus, responses or
signatures and no hang is known. Everything still unmet is in the known
issues at the end. The later features of the
requirements that are not built yet are staggered per-partition capture,
deterministic in-field patterns streamed from flash and ordered inter-domain
transition capture.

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
- Weighted-random fill in LBIST: a 3-bit code per chain group and partition
  (probability of a one 1/2, 1/4, 3/4, 1/8 or 7/8) from two more XOR
  networks over the ring, enabled per seed-table entry, so a run can
  alternate unweighted and weighted phases at its reloads. Weights never act
  in compression mode.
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
- On-chip expected-response compare in stream mode (central-compute build,
  `CTRL.COMPARE`): the expected compacted response travels in the pattern
  packets and in one unload packet per partition, each partition compares its
  folded compactor output in every observation step, and the egress stays
  idle. Compare fail records (partition, pattern, step, bit difference)
  through the fail log, a first mismatch and a saturating mismatch count per
  partition in `CMP_STATUS` that are never lost, and a strict packet order
  whose violation is a protocol error instead of a hang.
- IEEE 1149.1 TAP with a SIB register network, 16+16 tester pins with run-time
  mapping and per-pin deskew, 100 MHz tester shift clock (camera build).
- Four-phase safety-manager handshake with grant timeout and run watchdog.
- Take and return of the functional clocks on a Gray take count echoed by
  every OCC, a take filter against a two-bit change at a core reset, and an
  OCC heartbeat that must be seen seven times after a core reset before the
  clocks can be taken.

## Build and test

The tools are Verilator 5, slang, Yosys with `read_slang`, Icarus Verilog,
SymbiYosys, eqy and Python 3 with `galois` 0.4.11, `numpy` and `kyupy` 0.0.5
(with `numba` and `lark-parser`). `make mutants` shares compiled objects between its copies through ccache where it is installed. The OpenROAD flow's ASAP7 platform and
OpenSTA are needed only for the targets marked outside CI. `.ci/run` installs what is
missing and then runs the test command:

```
make lint test elab coverage formal mutants
```

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each build (`wjr_lbist_cc`, `wjr_lbist_cam`), the fixture core and the primitives, and Verilator `-Wall` on both top-level testbenches with their tests, models and cover modules, the model self-tests and every unit testbench (waivers with reasons in `dv/lint_waivers.vlt`), and `make format-check`, which checks that every RTL file is in Verible's format |
| `make test` | Unit and top-level tests of both builds, polynomial and model checks, encoding rates, the fixture core behind partition 0, each test and seed as its own job |
| `make elab` | Yosys elaboration with latch, loop and driver checks |
| `make formal` | SymbiYosys proofs of FIFO ordering, of the abort bound, of gate exclusion and whole pulses of one OCC through core resets and of the order of the expected bits of a compare session (all unbounded), and the abort-bound assertions in a random-clock Verilator run |
| `make mutants` | The one-line RTL faults of `dv/mutants/mutants.csv` (deliberate test bugs, each applied to a copy) against their tests, and the eqy proofs of the rows that are equivalent |
| `make synth` | Full-size synthesis of both builds onto ASAP7 with `fakeregfile_128x64` macros, slow-corner timing with OpenSTA, and a cell table per unit for both builds and the reduced build (outside CI) |
| `make gls-reset` | The synthesized netlists in Icarus from an all-X start through reset, with the reset pin low from time zero and with it high first (outside CI) |
| `make synth-gls-top`, `make gls-top` | The reduced build synthesized onto ASAP7, then the top-level test `lbist_single` on its netlist in Verilator with the ASAP7 combinational cell models and the project's models of its flops and clock gate; `make gls-top-rtl` runs the same test on the reduced RTL (outside CI) |
| `make pnr`, `make pnr-<unit>` | Layout of the reduced build unit by unit (eleven units and the camera clock controller `clkcam`) with the OpenROAD flow on ASAP7 from one configuration and one SDC (`syn/pnr/`), and the check of the pass criteria (outside CI) |
| `make formal-abort-deep` | The cover of an abort while a capture pulse is enabled, a deep trace of the abort proof (outside CI) |
| `make faultcov` | Stuck-at and launch-on-capture transition coverage of the fixture core with kyupy after 16,384 LBIST patterns (outside CI) |
| `make coverage` | Line and branch coverage, cover points and covergroup bins over every top-level test of both builds |
| `make encoding` | Encoding-rate table of the cube encoder, 2,000 cubes per figure (outside CI) |

`make test` runs its targets side by side with `TEST_JOBS` jobs (the number of
cores by default). The sizes are set in `rtl/pkg/wjr_lbist_pkg.sv`. A reduced
build of two partitions of 128 chains is made with
`+define+WJR_NUM_PARTITIONS=2` and `+define+WJR_NUM_CHAINS=128`.

The reduced build synthesizes to 93,403 ASAP7 cells and 7 macros (`make synth-gls-top`),
more than the 40,000 at which layout is done at reduced size or unit by
unit and more than a 24 GB machine can lay out whole, so `make pnr` lays out
each unit of the reduced build as its own top (the Layout section of the
Synthesis document).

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
| Gate-level reset from an all-X start, both builds (254,936 and 198,634 ASAP7 cells), reset pin low from time zero and high first | every control output known after reset | pass | `make gls-reset` |
| Restart from a snapshot while `SNAP_DATA` is read in every cycle | the specification's nine core cycles for the snapshot read | first advance 25 to 26 core cycles after the command with and without reads (the divider phase moves it by a cycle) | `make test-lbist-restart-reads` |
| Functional clocks back after an abort, clock controller alone | within 64 core cycles | at most 39 core cycles, and 49 with the tester clock stopped | `make test-clk` |
| First take after a core reset (pin release to the clocks taken) | at most 147 core cycles with functional clocks of 48 MHz and faster (specification) | at most 141 core cycles at 50 MHz, 20 at 480 MHz | `make test-clk` |
| Take count stepped from 11 to 00 by a core reset with one bit skewed across a 480 MHz functional edge | no functional pulse lost | 16 runs, no pulse lost | `make test-clk` |
| Gate exclusion and whole pulses of one OCC, core reset, take, abort and clock phases free in every cycle | proved, unbounded | proved, unbounded (abc pdr, 80 to 241 s); a copy without the heartbeat count gives a counterexample | `make formal` (`formal-retake`) |
| Abort bound and FIFO ordering | proved, unbounded | proved, unbounded (abc pdr) | `make formal` |
| Encoding rate, 1% care bits, 8 channels | at least 99% | 99.25% (1,985 of 2,000); 99.33% (298 of 300) in `make test` | `make encoding`, `make test-encoding` |
| Encoding rate, 1.5% care bits, 8 channels | reported | 0.70% (14 of 2,000) | `make encoding` |
| Encoding rate, 1% and 1.5% care bits, 4 and 2 channels | reported | 0% (fewer channel variables than care bits) | `make encoding` |
| Stuck-at coverage of the fixture core after 16,384 LBIST patterns, capture program `0:4,1:4,2:4,3:4`, kyupy simulation of capture and shift | at least 95% | 98.63% (capture simulation alone 86.69%); 98.71% with the two-pulse program `0:2,1:2,2:2,3:2` | `make faultcov`, `make faultcov FAULTCOV_PROGRAM=0:2,1:2,2:2,3:2` |
| Launch-on-capture transition coverage of the fixture core, same runs | at least 80% | 89.81% (capture simulation alone 79.29%); 90.05% with the two-pulse program | `make faultcov` |
| Stuck-at and transition coverage of the fixture core, weighted program (patterns 0 to 8,191 unweighted from seed entry 0, 8,192 to 16,383 weighted from entry 1, codes of `dv/tests/cases/fixture_weights.txt`), capture program `0:4,1:4,2:4,3:4` | at least 95% and 80% (no new target) | 98.63% and 89.82% (capture simulation alone 86.69% and 79.31%); the unweighted program on the same files 98.63% and 89.81% | `make faultcov FAULTCOV_WEIGHTS=dv/tests/cases/fixture_weights.txt FAULTCOV_WEIGHT_ENABLE=2 FAULTCOV_RELOAD=8192` |
| Separation of the 1,536 scan-in functions (`a`, `b` and `c` of every chain) in the ring's sequence | at least 256 cycles (specification) | every pair at least 256 cycles apart; phase-shifter rows more than 1,024 apart | `make test-slice-tables` |
| Weighted key-on LBIST, eight partitions, phases alternating at reloads, all five codes, and a run with low-power fill | loads and signatures match the model and the polynomial division; one-density of every group and pair frequency of neighbouring chains within 6 standard deviations | pass on seeds 1 and 2, worst count 4.51 and 4.59 standard deviations | `make test-lbist-weighted` |
| Restart from a snapshot inside a weighted phase and from the reload that switches phases | later signatures bit for bit | pass on seeds 1 and 2 | `make test-lbist-weighted-restart` |
| Stream sessions with every weight code and enable programmed | responses of the model without weights | pass on seeds 1 and 2 (8, 4 and 2 channels) | `make test-stream-weighted` |
| Weights and enables written through the TAP, weighted LBIST run, camera build | signatures and result match the model | pass on seeds 1 and 2 | `make test-cam-weight` |
| Weight-table writes: reserved codes, partial strobes that would join a reserved code (DR-31), locked writes, first cycle after a core reset | `PSLVERR` and no change as specified | pass on seeds 1 and 2 | `make test-top-weight-regs` |
| Compare sessions, eight partitions of unequal chains at 8, 4 and 2 channels, per-pattern masks over X sources, 60% source valid, unload packets held late at 4 channels | good device passes, stimulus in order, egress idle, signatures of the model | pass on seeds 1 and 2 | `make test-top-compare-c8`, `-c4`, `-c2` |
| Compare session, stuck-at cell in one partition, and a dense defect that overflows the log | only that partition fails; `CMP_STATUS` and the fail records as the model predicts, `FAIL_COUNT + FAIL_LOST` equal to the model's mismatches | pass on seeds 1 and 2 (dense defect: 1,323 of 1,332 steps mismatching on seed 1) | `make test-top-compare-defect` |
| Defect seen only in the last step of the final pass, three partitions (DR-29) | each reads fail with its record and first mismatch | pass on seeds 1 and 2 | `make test-top-compare-last` |
| Compare shift efficiency, eight partitions, 4 channels, 256-cell chains, W = 8, 240 MHz, 60% source valid, four domains of two pulses | at least 94% | 271 shift cycles per pattern (94.5%) | `make test-top-compare-eff` |
| The same at 8 channels, W = 16, 240 MHz (DR-32) | reported beside the specification's 56.5% | mean 56.8%, worst pattern 54.6% | `make test-top-compare-eff-c8` |
| The same at 120 MHz | no load stalled on stimulus | 273 shift cycles per pattern, no stall | `make test-top-compare-eff-s120` |
| Compare protocol errors 4, 8, 9 and 10 in mid-traffic and in each session phase, the ordinary packet order in a compare session (DR-28) | abort with the specified `PROTO_INFO`, `tready` high after the error, no hang | pass on seeds 1 and 2 (phases on seed 1) | `make test-top-compare-errors` |
| Compare abort in shift and capture, core reset with an access in the first cycle after, compare and stream sessions in turn, stall on the last expected bits, log overflow, registers | as specified | pass on seeds 1 and 2 | `make test-top-compare-errors` |
| `CTRL.COMPARE` and `CMP_STATUS`, camera build | bit reserved, `CMP_STATUS` refused with `PSLVERR` over APB and the TAP | pass on seeds 1 and 2 | `make test-cam-compare-regs` |
| Expected bits of a compare session, unpacker and per-partition sequencer with a step model | the n-th expected group written is the one compared at the n-th compare, none skipped or repeated | proved, unbounded (k-induction, depth 4), and fails on copies with a dropped or doubled pop | `make formal-compare` |
| Cells and `fakeregfile_128x64` macros, `wjr_lbist_cc` | reported (the design review budgets 25 macros) | 254,936 cells, 25 macros | `make synth` |
| Cells and macros, `wjr_lbist_cam` | reported (9 macros budgeted) | 198,634 cells, 9 macros | `make synth` |
| Worst setup slack before placement, ASAP7 slow corner, `wjr_lbist_cc` | no negative slack | core +427.6 ps (the ingress beat-0 checks into the owed-word counts), shift +775.2 ps, functional +738.5 ps, no failing endpoint | `make synth` |
| Worst setup slack before placement, ASAP7 slow corner, `wjr_lbist_cam` | no negative slack | core +499.3 ps, shift from the divider +825.1 ps, shift from the tester clock +7459.3 ps, tester +7896.9 ps, TCK +9674.0 ps, functional +733.6 ps, no failing endpoint | `make synth` |
| Line and branch coverage of the shipped RTL over every top-level test | at least 90% | 98.9% of lines, 98.0% of branches | `make coverage` |
| Cover points of the corner cases and the checkpoint walk | every point hit | 5 of 5 | `make coverage` |
| Covergroup bins | every bin hit or excluded with a reason | 234 of 247 hit (the 40 compare bins among them), 13 excluded with a reason, none left | `make coverage` |
| TAP line and branch coverage over the camera tests | at least 90% | 226 of 229 lines (98.7%), 80 of 80 branches | `make coverage COVERAGE_TESTS='$(CAM_TARGETS)'` |
| Functional reset of exactly two periods of its clock, 50 MHz domain in each of its four capture pulses, 480 MHz domain in shift and during another train | aborts with `FUNC_RESET` (specification) | 6 of 6 aborted on each of seeds 1 to 6 | `make test-lbist-reset-width` |
| `CMD.ABORT` swept around the rise of `o_sm_done` at the end of an LBIST run | `INCOMPL` while `o_sm_done` is low at the write, no effect after (specification) | as specified on both seeds, 9 write points each | `make test-lbist-abort-phases` |
| TAP register access in flight at a core reset (a write of `PATTERN_COUNT`, a read of `ID` and a `CMD.START`; reset 0 to 24 core cycles after the Update-DR edge, 2 to 30 cycles long, three phases) | performed after the reset, with the result of that access captured (specification) | 0 of 175 points failed on each of seeds 1 and 2 | `make test-cam-access-reset` |
| TAP write or read of `PATTERN_COUNT`, then 0 to 6 TCK cycles in Run-Test/Idle and a scan with START 0, core reset falling 5 to 14 core cycles after TCK edge j + 1 so that it is in the core domain before that scan's Capture-DR, 4 to 30 cycles long | an access captured busy is performed after the reset: the write leaves `WDATA`, the read returns 0, ERROR 0 (specification) | 0 of 210 points failed on each of seeds 1 and 2 (150 captured busy; 55 failed per seed before the access guard) | `make test-cam-access-late-reset` |
| `o_irq` at APB writes to `IRQ_ENABLE`, `ERROR`, `EVENT` and refused `CMD.START`, both builds | changes exactly one core cycle after the access edge (specification) | pass on seeds 1 and 2, 13 writes that move `o_irq` per seed | `make test-top-irq-latency`, `make test-cam-irq-latency` |
| Abort cause in the three core cycles of the tester pin check after a session that ended incomplete | `INCOMPL` before the clocks are taken (specification) | pass on seeds 1 and 2, 16 trials each | `make test-cam-check-abort` |
| Header waiting for room, partition 0 alone (L = 23, W = 0, 4 channels, source always valid), then random sessions of three to four partitions | no payload beat stalled (specification) | pass on seeds 1 and 2, no payload stall, 205 stalled cycles on header beat 1 in the directed session | `make test-top-stream-ingress-stall` |
| Abort with a response packet on the egress port, sink ready about 10% | that packet ends with `tlast` and no packet follows (specification) | held in all 15 runs of each of seeds 1 and 2, `EGRESS_DISCARDED` within its bounds in every run (exact in 5 and 12 of them) | `make test-top-stream-abort-egress` |
| `CMD.ABORT` on each core edge of the three shift cycles that end with the last advance of a response, partitions 2, 6 and 7 at 120 MHz and three drawn sets at 240, 60 and 120 MHz, sink ready about 10% | `EGRESS_DISCARDED` rises by the complete responses (counted from the shift pulses the partitions received) less the packets whose header beat 0 appeared, and no packet leaves for an incomplete response (specification) | pass on seeds 1 and 2, 54 runs each (18 per seed failed before the observation steps were tied to delivered advances) | `make test-top-stream-abort-last` |
| Weight enable written between sessions, core reset after advance 1 to 6 of load 0 | no design assertion fires, later runs match the model | pass on seeds 1 and 2 | `make test-lbist-weight-idle`, `make test-lbist-reset-load` |
| Shortest tester capture window, four 50 MHz pulses and one more slot, `SE_SETTLE_FALL` 7 | the specification's done deadline, judged per window | 30 cycles on seeds 1 to 4, every session of the sweep as the deadline predicts | `make test-cam-capture-phases` |
| Run watchdog against the clock hand-over after a core reset with a clock stopped | reported (reachability of the last covergroup bin) | hand-over ends at core edge 1,026, earliest expiry at edge 1,049 | `make test-top-clock-watchdog` |
| Stream mode at 2 and 4 channels and 240, 120 and 60 MHz shift, 60% source valid, random sink stalls | scoreboard clean, order and exactly-once | pass | `make test-top-stream-modes-c2`, `-c4` |
| Key-on LBIST at 120 and 60 MHz shift | signatures match the model and the polynomial division | pass | `make test-lbist-keyon-s120`, `-s60` |
| TAP reset by TRST and by five TMS-high clocks from six state groups during a tester session | outcome as the specification gives it | pass, access in flight performed in 11 of 12 resets | `make test-cam-tap-groups` |
| Gate-level top-level test, reduced build (93,403 ASAP7 cells, 7 macros), `lbist_single` | passes on the netlist against the reference model and the polynomial division | pass, 164 checks, 11,577 core cycles and 213 shift cycles per 200-cell pattern, the same as the RTL (`make gls-top-rtl`) | `make synth-gls-top`, `make gls-top` |
| Mutants | every row killed or proved equivalent, at most two waived | 66 rows: 59 killed, 5 proved equivalent by eqy (M17, M31, M33, M38, M50), 2 waived with a reason (M71, M72), no other survivor (12 rows drawn on the compare lines, 6 on the lines of the ingress credit and the TAP access flag, 6 on the lines of the delivered-advance qualification and the TAP access guard) | `make mutants` |
| Layout of the reduced build, unit `wjr_regfile` with `CMP_STATUS` (26,419 cells, no macro, 3,794.9 um2, 26% utilization for its pins) | every net routed, no router DRC, no negative setup or hold slack at WC and BC | pass: 0 unrouted, 0 DRC; core setup +283.9 / +822.2 ps, hold +53.2 / +33.3 ps (WC / BC) | `make pnr-regfile` |
| Layout, unit `wjr_stream_port` with compare packets and header credit at beat 0 (15,544 cells, 4 macros, 3,361.8 um2) | as above, and every driven net annotated | pass: 0 unrouted, 0 DRC; shift setup +740.7 / +1238.1 ps, hold +55.5 / +17.9 ps; core setup +308.7 / +1031.0 ps, hold +46.0 / +19.5 ps | `make pnr-stream` |
| Layout, unit `wjr_fail_collect` with compare records and its two group queues (8,223 cells, 1,315.5 um2) | as above | pass: 0 unrouted, 0 DRC; shift setup +725.2 / +1235.2 ps, hold +18.8 / +21.2 ps; core setup +1052.2 / +1201.2 ps, hold +89.1 / +31.7 ps | `make pnr-collect` |
| Layout, unit `wjr_seq` with the expected stages and the delivered-advance qualification (5,800 cells, 814.8 um2) | as above | pass: 0 unrouted, 0 DRC; shift setup +426.0 / +787.5 ps, hold +31.7 / +27.0 ps; core setup +1368.5 / +1535.0 ps, hold +97.2 / +36.1 ps | `make pnr-seq` |
| Layout, unit `wjr_partition_slice` with weighted fill and compare (4,135 cells, 595.3 um2) | as above | pass: 0 unrouted, 0 DRC; shift setup +1853.5 / +2204.5 ps, hold +41.6 / +32.7 ps | `make pnr-slice` |
| Layout, unit `wjr_lbist_ctrl` with the compare result (2,576 cells, 503.5 um2) | as above | pass: 0 unrouted, 0 DRC; core setup +496.3 / +904.8 ps, hold +53.9 / +26.2 ps | `make pnr-ctrl` |
| Layout, unit `wjr_fail_log` (1,155 cells, 1 macro, 446.2 um2) | as above | pass: 0 unrouted, 0 DRC; core setup +865.8 / +1142.1 ps, hold +57.5 / +18.0 ps | `make pnr-log` |
| Layout, unit `wjr_clk_ctrl` with the delivered-advance report (1,127 cells, 208.8 um2) | as above | pass: 0 unrouted, 0 DRC; shift setup +632.8 / +1025.5 ps, hold +34.0 / +16.8 ps; core setup +954.7 / +976.1 ps, hold +42.7 / +34.3 ps; functional setup +738.3 / +910.6 ps, hold +23.3 / +23.9 ps (worst of four) | `make pnr-clk` |
| Layout, unit `wjr_clk_ctrl` with the tester clock and the delivered-advance report, camera build (1,233 cells, 242.6 um2) | as above | pass: 0 unrouted, 0 DRC; shift setup +654.5 / +1029.3 ps, hold +37.0 / +18.5 ps; core setup +764.3 / +910.6 ps, hold +66.0 / +34.5 ps; functional setup +770.6 / +923.4 ps, hold +25.7 / +22.6 ps (worst of four); tester setup +7255.3 / +7667.7 ps, hold +36.9 / +33.4 ps | `make pnr-clkcam` |
| Layout, unit `wjr_pin_router`, camera build (1,272 cells, 205.5 um2) | as above | pass: 0 unrouted, 0 DRC; shift setup +1250.0 / +1472.6 ps, hold +46.2 / +33.5 ps; tester setup +7863.6 / +7938.7 ps, hold +18.6 / +21.3 ps | `make pnr-pin` |
| Layout, unit `wjr_tap` with the core reset flag and the guard after an access, camera build (1,437 cells, 234.9 um2) | as above | pass: 0 unrouted, 0 DRC; core setup +1304.8 / +1504.5 ps, hold +54.0 / +37.1 ps; TCK setup +5837.1 / +5931.3 ps, hold +27.6 / +23.4 ps | `make pnr-tap` |
| Layout, unit `wjr_sig` (24,604 cells, 2 macros), 28% utilization | as above | not routed: first detailed pass 6,697 violations, second pass at 3,659 when stopped by the memory limit (6,993 and 5,178 at 40% in the earlier runs) | `make pnr-sig` |
| Layout, part `wjr_snap_read` of `wjr_sig` (1,901 cells, 345.2 um2) | as above | pass: 0 unrouted, 0 DRC; core setup +785.4 / +1031.2 ps, hold +28.0 / +25.0 ps | `make pnr-sigread` |
| Layout, part `wjr_snap_write` of `wjr_sig` (626 cells, 145.5 um2) | as above | pass: 0 unrouted, 0 DRC; shift setup +2013.5 / +2277.2 ps, hold +62.3 / +37.0 ps | `make pnr-sigwrite` |
| Layout, part `wjr_ckpt_walk` of `wjr_sig` (1,151 cells, 200.1 um2) | as above | pass: 0 unrouted, 0 DRC; shift setup +2140.6 / +2334.3 ps, hold +56.8 / +33.7 ps | `make pnr-sigwalk` |
| Layout, part global snapshot RAM of `wjr_sig`, `wjr_ram_1r1w` of 85 bits by 32 slots in flops (14,671 cells, 2,108.4 um2) | as above | pass: 0 unrouted, 0 DRC; shift setup +2493.4 / +2970.0 ps, hold +72.3 / +45.0 ps; core setup +687.3 / +1169.3 ps, hold +101.3 / +34.2 ps | `make pnr-sigram` |

## Known issues

The list below names every missed or unmeasured target, every test that
fails and every known weakness. No feature of the release is missing.

- `.ci/run` took 1,691 s (28 minutes) on eight cores, on a clean clone with an empty HOME, while a synthesis and gate-level run of the reduced build shared the host for its first ten minutes: test 816 s (140 targets, no known issue), mutants 597 s (66 rows), formal 132 s, lint 112 s, elab 25 s and coverage 9 s. It used 10,960 CPU seconds (user and system), so on a two-core host it would take about 95 minutes, mostly in test and mutants. `make test` builds the top-level testbenches once, with coverage, and the runs of every seed write the coverage data that `make coverage` merges (`make coverage` alone runs what is missing or stale). Elab and the formal proofs run side by side. The longest simulation runs were `test-cam-access-reset` (50 and 50 s), `test-cam-access-late-reset` (43 and 42 s) and `test-lbist-weighted` (36 s).
- `.ci/run` installs Verilator, Yosys, make, python3 and ccache from the distribution only when they are missing, and the distribution's versions do not run the project (Verilator 5.032 refuses a cycle delay range of the pin testbench, and its Yosys has no `read_slang`, which the run then reports). The tools are checked for presence, not for version. The Python packages go into the `python3` on PATH, which must accept `pip install`.
- `make elab` runs the Yosys reads of both builds side by side, about 3.7 GB each, and `make mutants` can start up to half a slot count of compilers per slot before the load limit acts. The job counts all come from `nproc`, which in a container limited by a CPU quota may report the host's cores. The unit runs of the Python model checks (`make test-polys` and the other `model_pass` targets) are judged by their PASS line only, not also by their exit status.
- The Verilator `--binary` builds of the formal assertion runs and the fault-coverage harness run Verilator's own `make -j2` outside the job slots of make, and a mutant row has a fixed wall-clock limit of 1,800 s rather than one scaled from its unmutated run.
- The TAP access bound for an Update-DR edge inside a core reset or less than 8 TCK cycles after its release rests on the step analysis of the Camera Design. `make test-cam-access-reset` places the Update-DR edge before the reset only.
- The fixture transition figure (89.81%, `make faultcov`) counts 8,742 faults that only the shift detects, at the 240 MHz shift clock, as the coverage rule of the fixture requires. From launch-on-capture pairs alone it is 79.29%, under the 80% target. The 6,174 transition faults of the scan-enable network stay undetected in the denominator, because scan enable never changes between two at-speed edges.
- The fixture fault list is not collapsed, has no clock-network transition faults, and MISR aliasing is neglected. The shift simulation runs the windows of patterns 1 to 1,024 of 16,384 (no new detection after pattern 256 with four pulses, one stuck-at fault between 257 and 512 with two), each window starts from the good response of the pattern before, and a transition fault acts where the good machine makes the transition.
- `scripts/faultcov*.py` (1,512 lines) keeps its own three-valued observability pass for the fault classes and limits each kyupy `c_prop` to the gates that the fault or a differing cell reaches, because a whole-netlist `c_prop` takes about 9 ms per cycle at 256 patterns and the list has 171,922 faults.
- The fixture core has 2,801 cells (the requirements give about 3,000) and no synthesis or timing target of its own. Its 512 chains do not fit the 128-chain ports of the reduced build, so `make gls-top` does not use it.
- In `test-lbist-fixture` the signature of the stuck-cell run is not predicted, only its FAIL result and fail record, and the design assertions are off during that run because the fixture's shift assertion reports the stuck cell.
- `make pnr` has not passed as a whole. The signature unit `wjr_sig` (24,604 cells, two macros) is not routed after three attempts. In the third, at 28% utilization instead of 40%, global routing again ended with no overflow and the first detailed pass with 6,697 violations (6,993 at 40%), 5,950 of them on M2 and M3, so the density was not their cause; the second pass was at 3,659 when the router, at 11 GB, was stopped by the machine's memory limit beside other runs, and a restart from the saved global route was stopped the same way (the Signature Unit section of the Synthesis document). Its parts were then laid out as units of their own from the same configuration and SDC (`make pnr-sig-parts`): `sigread` (snapshot read), `sigwrite` (snapshot write), `sigwalk` (one checkpoint walker) and `sigram` (the global snapshot RAM in flops, 14,671 cells) pass every criterion, and the two partition snapshot RAMs are macros. The logic of `wjr_sig` outside its parts (checkpoint table views, the expected-signature fetch port, the clear synchronizer and the snapshot count toggles) is not laid out, and the paths between the parts are timed only by their port budgets. Of the other units, `wjr_stream_port`, `wjr_seq`, `wjr_fail_collect`, `wjr_regfile`, `wjr_lbist_ctrl` and `wjr_tap` pass on the present files, `wjr_partition_slice` on files that differ from the present ones only in assertions, and `wjr_fail_log`, `wjr_clk_ctrl` in both variants and `wjr_pin_router` on files that neither weighted fill nor the compare changed. The logic of `wjr_lbist_core` outside its units is not laid out, because it has no module of its own (the Layout section of the Synthesis document).
- The unit layouts give each port 20% of the period outside the unit, so a path between two units may take up to 80% of the period in each of them. No run adds the two parts, so `make pnr` does not show that the paths between units meet timing.
- Units with both a core and a shift clock port (`wjr_seq`, `wjr_sig`, `wjr_fail_collect`, `wjr_stream_port`) time the shift clock as rising with the core clock. In the build it starts at the divider flop, and in the `clkcam` layout its latency at the registers is 223 to 646 ps against 47 to 115 ps for the core clock, so the core-to-shift and shift-to-core paths inside those units are timed without that offset.
- Both clock controller layouts build their clock trees without insertion delay (`-no_insertion_delay`), and `clkcam` repairs hold after clock tree synthesis with a buffer cap of 50% of its cells instead of the flow's 20%, because its partition gate enables need about 350 ps of hold buffers each. With the flow's cap that repair stopped at 70 ps of hold left.
- `make synth` times the full netlists before placement with ideal clocks and no wire parasitics. Its port delays (20% of the period as maximum, 5% as minimum) are assumed, since no document states them; `make pnr` uses a hold budget of 25 ps instead, stated in the Synthesis document.
- The two bits of each OCC take count must reach its synchronizer within one 480 MHz period of each other. OpenSTA has no skew check and the asynchronous clock groups cut these paths, so neither `make synth` nor `make pnr` checks the rule; both SDC files state it.
- `wjr_lbist_cc` synthesizes to 254,936 ASAP7 cells (`make synth`) against the architecture's estimate of about 50,000. The largest parts are the stream port, the signature unit (snapshot RAMs built from flops), the partition slices and the register file. Each unit over twice its estimate has its reason in the Synthesis document.
- `make gls-top` runs the netlist's flops and clock gate on the project's own models (`dv/gls/cells`), because Verilator runs the platform's UDP tables in blocking order, so a flop wired straight to another flop's output can take that flop's new value on the same edge. With the platform's models the netlist ran each LBIST pattern 4 core cycles shorter than the RTL (211 against 213 shift cycles). No target compares the project's models with the platform's tables, and which flops took the early value was not traced cell by cell.
- `make lint` does not lint the Icarus, gate-level, fault-coverage and formal testbenches, and it runs no slang on any testbench. `make format-check` covers the RTL only, and about twenty testbench and formal files are not in Verible's format, because Verible joins covergroup bins and splits long calls in them. The testbench lint relies on waivers for class members, reads through instance paths and `ref` arguments, which Verilator does not see, so an undriven net of that kind still passes.
- The interrupt monitor of both top-level testbenches bounds a rise of `o_irq`, and any bit set by an internal event, only by the setup cycles of the register reads around it, and the camera testbench's monitor learns nothing from TAP reads, which most camera tests use, so there its checks come mostly from the probe at the end of each test. `irq_latency` and `cam_irq_latency` pin the one-cycle latency at APB write edges only: refused starts (`START_REFUSED`, `CONFIG`), write-one-to-clear of `ERROR` and `EVENT` bits and `IRQ_ENABLE` writes. `LOCKED_WRITE` and `SW_ABORT` are not checked at the edge that sets them, and the end of an aborted session is bounded by back-to-back `STATUS` reads.
- `make gls-top` is a two-state run without the design assertions, which the netlist does not contain; unknown values are checked by `make gls-reset` only. `make gls-top-rtl gls-top` took 338 s on a shared host after the 149 s synthesis.
- In `make gls-reset` with the core reset pin low from time zero, `o_part_clk` is unknown for about 7 core cycles after the pin release, while the internal reset still holds, because in a four-state simulation the divider phase becomes known only at its restart after the release. The check therefore counts outputs other than those the reset holds low only from 17 core cycles after the release. Silicon is not affected.
- `make test-clk` does not show that the heartbeat count of seven is needed: a copy with a count of 3 passes and only a count of 2 fails. A two-state simulation has no metastable sample or path delay, so the count rests on its derivation in the Clock Controller Design and on the gate-exclusion proof.
- `test-top-clock-reset` and `test-cam-clock-reset` pass, but they do not recreate the sequence that the heartbeat count guards against: with a running clock the new take comes only after the internal reset hold and the register writes, and the stopped-clock sweeps stop the clock before the OCC samples the zero of the reset. The camera test also passed on the clock controller without the heartbeat count. `make test-clk` and the `retake` proof cover the case.
- After a core reset, a stopped functional clock or a held functional reset delays a session start before it ends with `FUNC_CLOCK` (at core edge 1,026 after the reset) or `FUNC_RESET` (edges 516 to 518), because the hand-over waits for the OCC heartbeat (`make test-top-clock-watchdog`). The stated bound from an abort to the next take (80 core cycles) was worked out, not measured.
- The gate-exclusion proof models one OCC with the divided shift clock. The tester-clock mux of the camera build rests on `make test-clk` (tester variant) and the camera top-level tests, and the proof starts checking at the third core edge of the first reset, so a shorter first reset after power-up is not covered. A late done toggle of the previous slot's domain during the hand-over is left free in the harness; it keeps `all_ready` low, so no session can start with it.
- The cover of an abort during a capture pulse (`make formal-abort-deep`, 110 s) runs outside `make formal` to keep the formal step short.
- The abort proof covers running functional clocks of 48 MHz and faster on a half-core-cycle grid in the central-compute build, not the tester mux, a stopped functional clock or a core reset as the abort event.
- `make coverage` counts Verilator's block and branch points only, with no expression, toggle or state coverage, and code that no test can reach (default arms of fully decoded cases) is counted as uncovered. The coverage data comes from every seed of `make test`.
- `COVERAGE_KNOWN_ISSUES` is empty. The run watchdog expiring in the clock hand-over is excluded as unreachable: after a core reset with a functional clock stopped the hand-over ends with `FUNC_CLOCK` at core edge 1,026, and the earliest watchdog expiry of a valid start is edge 1,049 (`make test-top-clock-watchdog`). The margin of 23 core cycles rests on the fewest register writes that make a valid start.
- The minimum functional reset of two periods of its clock rests on the synchronizer argument in the Clock Controller Design. A two-state simulation has no metastable sample, so `test-lbist-reset-width` shows that the minimum aborts a run, but not that a shorter reset can be missed in silicon. It places the 480 MHz minimum reset in shift and during another domain's train, not inside its own pulse train.
- The abort phase of the coverage model is taken at the ports. For a protocol error or the run watchdog it is the phase where activity stopped, and an abort just before a first pulse can count as the phase before.
- A module whose assertions look one edge back (`LOOK_BACK` of `wjr_assert_off`) starts checking one edge late when its first reset lasts a single edge of its clock, because that edge's `$past` value is still the power-up state.
- `cam_trst_powerup` fails on seed 3, which is not a seed of `make test`: `o_tdo` and `o_tdo_en` are high in every core cycle without TCK when TRST is released before the core reset. The cause is the two-state start of Verilator, not the TAP, and runs confirm it. On that seed the random initial value of the TAP's internal reset is already low, so TRST gives it no falling edge and the flops that it resets asynchronously keep their random values. With only that value set high (a probe on a copy), seed 3 passes, and `make test-cam-tap-x` runs the same sequence four-state in Icarus and sees every control output of the TAP known and inactive without TCK. The test stays listed until it passes on seed 3.
- On seeds where the TAP's internal reset starts low in Verilator (1 and 3 of seeds 1 to 4), the camera testbench can also keep a random pending register access. The core serves no TAP request after its reset until the reset flag of the access unit has crossed to TCK and back, and the TAP reset clears the request before TCK runs, so no such access is expected. That is reasoned from the access unit and was not measured. `cam_trst_powerup` checks registers and session outputs, not `o_tap_req`, and `make test-cam-tap-x` checks the request directly.
- Mutants M17, M31, M33, M38 and M50 are equivalent to the design, proved by eqy in `make mutants`; the table counts them apart from the waivers. M56 and M57 left the table because their lines are gone. Rows M61 to M66 lie on the ingress credit and the TAP access flag, and no row lies on the changed lines of the egress or the session control. No camera test sets `OVERRUN` (an access started while the previous one is busy or just after it), so those two lines of the TAP network are not covered at the top level; the TAP unit testbench sets it. M71 and M72 survive `make test-seq` and are the two waivers the requirements allow: each sets the reset value of a new sequencer flop to one, which no output can show (the reasons are in the table), and neither is proved by eqy.
- The four-cycle guard on the tester-clock shift-gate status rests on analysis only, since `test-clk` also passes with a guard of two. A tester clock stopped low holds that status until the loss is detected, which brings the return after an abort at the moment of the stop to an estimated 60 core cycles at 50 MHz (51 measured at worst by `make test-clk`).
- The ASAP7 branches of the clock gate, clock mux and RAM wrappers are checked by `make synth`, `make gls-reset`, `make gls-top` and `make pnr` only, not by `make lint`, and the `fakeregfile_128x64` enable polarities are assumed. The simulation models of the macro and of the three sequential cells (`dv/gls`) are the project's own, so `make gls-top` checks how the clock-gate cell is wired but not the platform's model of it.
- After an abort, a sink that never takes the egress packet already offered keeps the clear step, and `STATUS.BUSY`, waiting. Only a core reset recovers, because AXI4-Stream does not allow the offered beat to be withdrawn.
- After an abort, a response is complete exactly when the last advance of its load reached the partitions only while its partition's egress FIFO holds at most 125 words when its last observation step is due (specification); a fuller FIFO drops that step. `test-top-stream-abort-last` places the abort by predicting the advance edge from the advance three before, which assumes no stall in the last three advances (every run checks the landing), runs seeds 1 and 2 only, 3 or 4 partitions at 4 channels, and checks `EGRESS_DISCARDED` as one total, so errors that cancel across partitions would pass. At 60 MHz the divider stopping at an abort cuts the last shift pulse to two core cycles, which the specification does not bound; the clock monitor accepts such a cut pulse (at least one core period wide) after an abort in this test only. A last pulse that comes with `o_test_mode` already low is counted as received.
- On the tester clock the delivered-advance report samples the asynchronous session flop on `clk_shift`, beside the gate latches that sample it too, so a session change inside the skew between their clock pins can give one observation step more or less at the abort edge. In the divided-clock mode the report is launched by a core flop and reaches the slice enables through the clock controller and the sequencer in one core cycle, which each unit layout times only as a port budget.
- The TAP access unit refuses a request whose Update-DR edge comes 1 to 3 TCK cycles after BUSY fell, with OVERRUN, while BUSY already reads low (specification), because the held fields may still be needed if a core reset flag arrives. A host that captures BUSY low and then shifts the 48-bit segment cannot reach that window. In simulation the flag of a reset less than one TCK cycle after BUSY fell always repeats the access, so the branch in which a metastable sample misses it is reasoned only, and no test places a TAP reset in those three cycles. `test-cam-access-late-reset` classes its points by the BUSY that the design captures, checks the 16-TCK bound only as a capture at least 16 TCK cycles after the release (its next capture comes about 50 TCK cycles later), uses `PATTERN_COUNT` only, so a write performed twice looks the same as once, and draws the reset length per point rather than crossing it with j and the fall position.
- The lower bound of `EGRESS_DISCARDED` in `test-top-stream-abort-egress` assumes that a response's last word enters the egress FIFO within 32 core cycles of the window opening, which the specification does not fix, and a packet whose beat 0 is first seen at the edge after the abort edge is counted as offered. The bounds were exact in 5 and 12 of the 15 runs of seeds 1 and 2.
- The ingress takes header credit from beat 0 at the port, so the beat-0 checks sit on the input path from `i_s_axis_tdata` to the owed-word counts, the worst core-clock path of the stream layout (+308.7 ps at WC, `make pnr-stream`). The second entry of the input skid buffer never fills. It is kept, and the assertion `a_skid_drains` checks that it stays empty. The stream unit testbench does not check that a header failing a beat-0 check never stalls the port. The top-level compare tests do.
- A TAP register access ends at TCK edge `u + 8` after its Update-DR edge, the specification's bound of 8 TCK cycles with no whole cycle of margin (`make test-cam-tap`, where the sweep of core-clock phases measured 8 at worst). An access in flight at a core reset ends at most 12 TCK cycles after the reset in that sweep, inside the specification's 16, which rests on the step analysis of the Camera Design and not on a proof. With TCK stopped, the core serves no TAP access after a core reset.
- `cam_access_reset` classes each sweep point as in flight from `BUSY` captured in a run without a reset, and a write performed twice is not visible at the ports for `PATTERN_COUNT` or a refused `CMD.START`. Its reset lengths rotate through seven values, one per start and phase, and the TAP read-back of `PATTERN_COUNT` is made at five of the starts.
- In `cam_check_abort` the TAP-reset cases cannot fail on a design that masks abort causes in the check, because the TAP stays in reset past the three check cycles. The stopped tester clock is a control only, because the tester-clock watch starts at the clock hand-over, so that cause cannot occur in the check at the top level. It is tested by `make test-ctrl` alone, which drives the TAP reset and the tester-clock loss as one-cycle pulses. The abort one cycle after the start is placed through the TAP by the wait state of the APB write behind the start, and a change of that rule makes the test fail, not pass.
- `cam_clock_reset` programs the run after a tester-session point only once the access segment reads idle, because the `CMD.START` of the aborted session can still be in flight on the TAP at the core reset and is then performed again, where functional mode refuses it.
- Shift-domain assertions that compare a register with a value from a core register copy that value into a checker flop on the shift clock, so they hold whichever of the two updates a simulator makes first at a shared edge. No run has fired `a_valid_follows_strobe`, `a_zero_stays_zero` or `a_cmp_diff_in_used`, which take their core values in the same way. The slice's `a_weight_select_settled` reports a mismatch four shift edges late and drops it if the shift reset comes first, so a fault in the last four shift edges before a shift reset or the end of a run is missed, and the same check of the session core pauses from a core reset until the shift reset. `a_ptr_on_own` of `wjr_ckpt_walk` reads the checkpoint table directly. By reasoning, a table cleared by a core reset sends the pointer to its used state, so it cannot fire, and no run fired it.
- `lbist_weight_idle` cannot see the shift clock at the ports, so it writes `WEIGHT_ENABLE` on both parities of the core edge, 300 cycles apart, relative to the last advance of the session before.
- The specification has one low-power fill weight for every partition, so low-power fill on some partitions only cannot be programmed or tested.
- `test-lbist-keyon` runs chains of 40 to 72 cells to stay within the test budget; the full-length run (`test-lbist-keyon-full`, 256 cells) runs 8 to 20 patterns.
- The stream tests draw random channel data rather than the cube set of the tester tests. The camera cube tests compare their pin responses with the stream prediction of the same stimulus, not with a run of the central-compute build. A tester session always runs on the tester clock, as the specification gives it, so no camera test runs a tester session on the divided clock.
- The end-of-run revocation sweep of `test-lbist-abort` takes its timing from a reference run, so the exact boundary edge is not hit on every seed.
- For aborts by a functional reset and by a protocol error the top-level tests check that the functional clocks run again, not the 64-cycle bound, because no edge of the abort event is visible at the ports.
- The camera tests check the abort bounds with 480 MHz functional clocks only, except `cam_capture_phases`, which checks capture misses and a tester-clock loss in a capture at 50 MHz (the hand-over tests also run at 50 MHz), and `cam_regs` reads back 16 of about 150 read-write words per seed. Its APB and TAP ordering sweep reads one internal signal to find the cycle in which the TAP request arrives.
- After a capture miss, `cam_capture_phases` counts the 64-cycle return from the end of the tester window plus 4 core cycles, because no port shows the abort edge. `cam_capture_clock` measures the return from the latest abort edge that the capture-clock limit allows, not from the abort edge itself, and runs at 480 MHz only.
- The landing phases of the phase sweeps (`cam_capture_phases`, `cam_capture_clock`, `stream_proto_phases`, `stream_timeout_phases`) come from a tracker in the tests that repeats the rules of the session cover module, so a misreading shared by both would not be caught. In the coverage runs the two agreed on every hit.
- After a core reset in a session, the capture program reads as cleared at once, so the start toggle of a domain whose start level was high changes on the same core edge as the take withdrawal. If its start synchronizer settles one functional edge before the take synchronizer, the OCC can give one whole functional pulse before it returns to its functional branch. This was found by reading `wjr_clk_ctrl`, and a zero-delay simulation cannot show it. The pulse is never shortened and it ends a session that the reset has already ended.
- Verilator is two-state, so TRST must fall after time zero in a simulation. The four-state power-up of the TAP runs in Icarus at unit level only.
- A register access in flight when the TAP is reset is performed once or not at all, as the specification allows, so the tests can check only that it is not performed twice.
- The scan-out pins have no deskew; the specification gives deskew for the scan-in pins only.
- The partition model's capture function mixes chains only within one group of 16, and each chain lies in one domain. Cross-domain capture is exercised only by the fixture core on partition 0 (`test-lbist-fixture`).
- The reference model and its Python checks were written together, so a misreading of the specification shared by both would not be caught.
- The encoding rate at 1% care bits and 8 channels is 99.25% on 2,000 cubes (`make encoding`), which meets 99% with a 95% confidence interval reaching down to about 98.9%.
- An LBIST pattern of 256 cells with a capture program of 2, 2, 4 and 4 pulses (12 pulses at 480 MHz) takes 273 shift cycles (17 of overhead, 93.8%, `make test-lbist-keyon-full`, seed 2), over the 94% target of at most 272. The program of 2, 4, 1 and 2 pulses takes 271 (94.5%). The capture time grows with the pulse count, and no change was made to meet the target with 12 pulses.
- The 16-cycle capture window has no margin: every synchronizer hand-over that loses a destination cycle costs 0.35 points of shift efficiency. The done toggle of each slot leaves on the falling edge that ends its last pulse, so that a clock stopped high can never let the shift branch open behind it, and this half functional period per slot took the stream figure from 270 to 271 shift cycles per pattern (94.5%).
- The dual-clock FIFO does not support a reset of one side alone, and `wjr_sync_pulse` needs its source pulses spaced by at least three destination periods plus one source period.
- A checkpoint table whose entries of one partition are closer than the specified 16 observation steps may have entries skipped without a compare, as the specification allows, and such a skip is not counted anywhere.
- The one-density and pair checks of `test-lbist-weighted` count only the run without low-power fill, because a held advance repeats every bit. The pair check covers neighbouring chains in the same shift cycle and one cycle apart; correlation across wider chain distances or more cycles is not measured.
- The weighted fixture program (`make faultcov FAULTCOV_WEIGHTS=dv/tests/cases/fixture_weights.txt FAULTCOV_WEIGHT_ENABLE=2 FAULTCOV_RELOAD=8192`) adds 12 transition faults (89.82% against 89.81%) and no stuck-at fault, and its transition figure from capture simulation alone (79.31%) stays under 80%. Most of the random-pattern-resistant faults left are in the multiplier's final adder, whose inputs no scan load reaches under the capture program `0:4,1:4,2:4,3:4`.
- The fixture weight codes were chosen by a kyupy comparison with independent biased random bits that is not in the repository, so the choice cannot be rerun from a clone. Only the measurement of the chosen codes is a make target. Its shift simulation covers the windows of patterns 1 to 1,024, which are unweighted, so no weighted pattern is shift-simulated.
- No test compares the weighted loads of the slice RTL with the model on the fixture core. `test-faultcov-rtl` checks the fixture RTL's captures of the model's weighted loads against kyupy, and `test-lbist-fixture` runs the unweighted case only. The slice's weighted loads are checked against the model by `test-slice`, `test-lbist-weighted`, `test-lbist-weighted-restart` and `test-cam-weight`.
- The weighted-phase covergroup bins sample starts and restarts written over APB only, so sessions started through the TAP are not counted, and the bins of codes in use count a start that the configuration check later refuses, as the existing LBIST-start bins do.
- The weight registers of groups and partitions that the reduced build lacks are checked by `make test-ctrl` (reduced register configuration) only, not by a top-level test.
- The weighted fill takes 48,032 generic cells and 1,024 flops in its eight instances (`make synth-units`), against the architecture's estimate of about 29,000 cells for the networks and the selection, and its weight table takes 768 bits of the register file.
- Each compare target fails on a copy of the RTL with its part of the compare broken (the Verification document, Expected-response compare, Tests against broken copies), but some checks rest on the tests alone: no design assertion checks the size of an accepted packet against its mode, so three of the four copies without a code-4 check fired none, the assertion `a_strict_order` reads the count that it guards, and four copies of the protocol checks ended their sessions with `PASS`, caught only by the checks of the error path. `test-top-compare-last` passed on seed 1 on a copy that drops bit 7 of the difference, because its stuck cells show on other compactor outputs; seed 2 and `test-top-compare-defect` catch that copy.
- With dense mismatches the specification leaves open which compare records the collector loses, so `test-top-compare-defect` checks that every stored record is a mismatch of the model in log order, that record 0 is the first mismatch and that `FAIL_COUNT + FAIL_LOST` equals the model's count, not an exact list. The saturation of the collector's 32-bit lost count is never simulated, and the saturating mismatch count is reached only from a forced preset in the collector testbench.
- The expected-bit proof (`make formal-compare`) holds the unpacker and one partition's sequencer slice with a model of the step rule instead of `wjr_seq_ctrl`, and leaves out the lockstep of several partitions, clear, abort, reset, the ingress parser and the slice compare. Its invariants name registers inside the unpacker and the sequencer slice, so a change of those internals needs the invariants updated.
- The compare efficiency targets run on seed 1 only, and the 53.5% to 59.5% band of the 8-channel figure at 240 MHz is the testbench's own bound of three points around the specification's prediction, checked on that seed only.
- `CMP_STATUS` of partitions that the reduced build lacks is checked by `make test-ctrl` only, not by a top-level test.
- `make pnr-stream`, `make pnr-ctrl`, `make pnr-tap`, `make pnr-seq`, `make pnr-clk`, `make pnr-clkcam` and the two build targets of `make synth` (`make synth-wjr_lbist_cc synth-wjr_lbist_cam`) ran on the present RTL. The cell tables per unit (`make synth-units`) were not rerun after the sequencer, clock controller and TAP changes. The Layout section of the Synthesis document gives the files of every other layout run. `make synth-gls-top`, `make gls-top` and `make gls-reset` ran on the present files.
