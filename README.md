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
design-review findings in `doc/design_review.rst`.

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
SymbiYosys and Python 3 with `galois` 0.4.11 and `numpy`. `.ci/run` installs
what is missing and then runs the test command:

```
make lint test elab mutants
```

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each build (`wjr_lbist_cc`, `wjr_lbist_cam`) and primitive |
| `make test` | Unit and top-level tests of both builds, polynomial and model checks, encoding rates, each test and seed as its own job |
| `make elab` | Yosys elaboration with latch, loop and driver checks |
| `make mutants` | The one-line RTL faults of `dv/mutants/mutants.csv` (deliberate test bugs, each applied to a copy) against their tests |
| `make formal` | SymbiYosys proof of FIFO ordering (outside CI) |
| `make encoding` | Encoding-rate table of the cube encoder |

`make test` runs its targets side by side with `TEST_JOBS` jobs (the number of
cores by default). The sizes are set in `rtl/pkg/wjr_lbist_pkg.sv`. A reduced
build of two partitions of 128 chains is made with
`+define+WJR_NUM_PARTITIONS=2` and `+define+WJR_NUM_CHAINS=128`.

## Measured results

Each figure was measured by the make target beside it.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Shift efficiency, eight partitions, 256-cell pattern, 240 MHz shift, 8 channels, four domains of two pulses at 480 MHz, 60% source valid | at least 94% | 94.8% worst pattern (269 to 270 shift cycles per pattern) | `make test-top-stream-eight` |
| The same at 4 and 2 channels | reported | 95.2% | `make test-top-stream-eight-c4`, `-c2` |
| The same at 120 and 60 MHz shift | reported | 96.2% and 96.6% | `make test-top-stream-eight-s120`, `-s60` |
| Shift efficiency, one partition | at least 94% | 94.8% | `make test-top-stream` |
| LBIST pattern overhead, eight partitions, four domains of 4, 3, 1 and 4 pulses, L = 68 | reported | 89 shift cycles per pattern at worst (21 of overhead) | `make test-lbist-keyon` |
| LBIST pattern overhead, four domains of 2, 3, 1 and 4 pulses, L = 65 | reported | 83 shift cycles per pattern at worst (18 of overhead) | `make test-lbist-keyon` |
| LBIST pattern of 200 cells, one partition | reported | 212 shift cycles | `make test-lbist-single` |
| Low-power fill, scan-in toggle rate at weight 5 and 2 | reported | 15.1% and 31.8% | `make test-lbist-keyon` |
| Functional clocks back after an abort (stream, software abort mid-shift and in a double pulse) | within 64 core cycles | 7 and 16.3 core cycles | `make test-top-stream-abort-shift`, `-abort-pulse` |
| Functional clocks back after a TAP reset | within 64 core cycles | 7.7 core cycles | `make test-cam-tap-reset` |
| Functional clocks back after an abort, clock controller alone | within 64 core cycles | at most 47 core cycles, also with the tester clock stopped | `make test-clk` |
| Encoding rate, 1% care bits, 8 channels | at least 99% | 99.33% (298 of 300) | `make test-encoding` |
| Encoding rate, 1.5% care bits, 8 channels | reported | 1.00% | `make test-encoding` |
| Encoding rate, 1% and 1.5% care bits, 4 and 2 channels | reported | 0% (fewer channel variables than care bits) | `make test-encoding` |
| Stuck-at coverage of the fixture core | at least 95% | not measured | none yet |
| Transition coverage of the fixture core | at least 80% | not measured | none yet |

## Known issues

The list below names every feature not built yet, every missed or unmeasured
target, every test that fails and every known weakness.

- `.ci/run` takes about 30 minutes on eight cores (lint 42 s, test 984 s, elab 22 s, mutants 716 s), against the aim of ten minutes for lint, test and elab. Most of `make test` is the C++ compile of the central-compute testbench, whose test dispatch becomes one coroutine of about 10 MB.
- The fixture core and the kyupy fault-coverage measurement are not built, so the stuck-at and transition coverage targets are not measured.
- The coverage, formal (in CI), `make synth` and `make pnr` targets do not exist yet. `make formal` proves FIFO ordering to a bounded depth of 40 steps at a 2-entry size only, and the abort bound has no proof. The macro count of each build (DR-11) is therefore not reported.
- No synthesis or static timing has been run, so the 480 MHz core and 240 MHz shift paths (pipelined pin-map check, snapshot read path, pin router, checkpoint compare) are argued from their structure, not measured.
- The ASAP7 branches of the clock gate and RAM wrappers are not linted, and the `fakeregfile_128x64` enable polarities are assumed.
- The top-level testbenches keep the design assertions off for the first 20 core cycles of the power-up reset, because assertions in `wjr_fifo_dc`, `wjr_fail_collect` and `wjr_ckpt_walk` still fire on random power-up state at the first core edge.
- A functional clock that stops in the middle of a session (after the hand-over, before the return) stalls the captures of its domain. The session then ends only by the run watchdog or a software abort, and hangs with `RUN_WATCHDOG` at 0.
- After an abort, a sink that never takes the egress packet already offered keeps the clear step, and `STATUS.BUSY`, waiting. Only a core reset recovers, because AXI4-Stream does not allow the offered beat to be withdrawn.
- The specification has one low-power fill weight for every partition, so low-power fill on some partitions only cannot be programmed or tested.
- The key-on LBIST test runs chains of 40 to 72 cells rather than 256 to stay within the test budget, so the LBIST overhead figures are for that length.
- The stream tests draw random channel data rather than the cube set of the tester tests. The camera cube tests compare their pin responses with the stream prediction of the same stimulus, not with a run of the central-compute build.
- The end-of-run revocation sweep of `test-lbist-abort` takes its timing from a reference run, so the exact boundary edge is not hit on every seed.
- For aborts by a functional reset and by a protocol error the top-level tests check that the functional clocks run again, not the 64-cycle bound, because no edge of the abort event is visible at the ports.
- The camera tests check the abort bounds with 480 MHz functional clocks only, `cam_capture_miss` misses its window clearly rather than by one cycle, and `cam_regs` reads back 16 of about 150 read-write words per seed. Its APB and TAP ordering sweep reads one internal signal to find the cycle in which the TAP request arrives.
- Verilator is two-state, so TRST must fall after time zero in a simulation. The four-state power-up of the TAP runs in Icarus at unit level only.
- A register access in flight when the TAP is reset is performed once or not at all, as the specification allows, so the tests can check only that it is not performed twice.
- The scan-out pins have no deskew; the specification gives deskew for the scan-in pins only.
- A restart's snapshot read waits while `SNAP_DATA` is read in every cycle, so back-to-back window reads delay a restart without a bound.
- The fail collector holds one checkpoint slot per partition and relies on the 16-step spacing of checkpoints and on the log draining about one record per shift cycle. Only an assertion checks this.
- The `test-sig` testbench reaches at most two pending compare groups, and conforming checkpoint tables never exercise the skip of entries whose pattern is already behind, so two deliberate faults in those paths (run by hand, outside the mutant table) survived it.
- The partition model's capture function mixes chains only within one group of 16, and each chain lies in one domain, so cross-group and cross-domain capture paths are not exercised.
- The reference model and its Python checks were written together, so a misreading of the specification shared by both would not be caught.
- The encoding rate of 99.33% at 1% care bits meets the 99% target by two cubes of 300.
- The 16-cycle capture window has no margin: every synchronizer hand-over that loses a destination cycle costs 0.35 points of shift efficiency.
- The dual-clock FIFO does not support a reset of one side alone, and `wjr_sync_pulse` needs its source pulses spaced by at least three destination periods plus one source period.
- Mutant M31 survives `test-stream` because Verilator folds its out-of-range index onto bit 0, and eqy finds it not equivalent. Mutant M38 survives `test-cam-tap` because Test-Logic-Reset clears the flag before any capture. Both stay in the table as known issues. M17 and M33 are waived with their reasons in the table.
