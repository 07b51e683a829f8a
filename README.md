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
                 |  +-------------+  +--------------------------------+-----------------+    |
 func clk x4 --->|  | fail log    |  | clock controller: divider, 4 OCCs, pulse trains,   |---+--> partition
 core clk ------>|  +-------------+  | 32 partition clock gates, abort path               |   |    clocks, SE
                 |                   +----------------------------------------------------+   |
                 +----------------------------------------------------------------------------+
```

## Features

- Eight partitions of up to 131,072 scan cells (512 chains of up to 256 cells).
- Ring generator with 2, 4 or 8 channel injectors, phase shifter to 512 chains,
  seed reload and toggle-limited low-power fill.
- Static and per-pattern chain-group X masks, XOR compaction 512 to 8, fold to
  4 or 2 outputs.
- 64-bit MISR with golden compare per partition.
- Overlapped load and unload, padding for unequal chains, lockstep stall.
- Launch-on-capture with one to four pulses per domain in programmed order,
  glitch-free switching between shift and functional clocks.
- AXI4-Stream ingress and egress with whole-packet credit, one beat per core
  cycle.
- Four-phase safety-manager handshake with grant timeout and run watchdog.

## Build and test

The tools are Verilator 5, slang, Yosys with `read_slang`, Icarus Verilog,
SymbiYosys and Python 3 with `galois` 0.4.11. `.ci/run` installs what is
missing and then runs the test command:

```
make lint test elab
```

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each shipped build |
| `make test` | Unit and top-level tests, polynomial checks |
| `make elab` | Yosys elaboration with latch, loop and driver checks |
| `make formal` | SymbiYosys proofs (outside CI for now) |
| `make encoding` | Encoding-rate figures of the cube encoder |

## Measured results

Results are filled in from the make target named beside each figure.

| Figure | Target | Measured | Make target |
|---|---|---|---|

## Known issues

