=================================
Synthesis and Gate-Level Checks
=================================

.. sectnum::

Design
======

``make synth`` runs the synthesis step of the OpenROAD flow on both shipped
builds with the slang frontend and the ASAP7 platform, and times each netlist
at the slow corner with OpenSTA before placement. RAMs of more than 4,096
bits are mapped by the RAM wrapper to ``fakeregfile_128x64`` macros. The same
target then runs ``make synth-units``, which prints a cell table per unit
from a second, hierarchical Yosys run, for both builds and for the reduced
layout build. ``make gls-reset`` simulates the two synthesized netlists in
Icarus from unknown register values through a core reset.

The files involved are listed below.

============================== ===============================================
File                           Contents
============================== ===============================================
``syn/asap7.mk``               Flow settings shared by both builds
``syn/<build>/config.mk``      Flow configuration of one build
``syn/<build>/constraint.sdc`` Clocks, port delays and exceptions of one build
``syn/sta.tcl``                Slow-corner timing and the summary of one build
``syn/unit_cells.tcl``         Hierarchical synthesis and statistics
``syn/unit_cells.py``          Cell table per unit from those statistics
``dv/gls/``                    Gate-level reset testbench, the macro model and
                               the sequential cell models
============================== ===============================================

Flat Netlists
=============

The table below gives the cells and macros of the flat ASAP7 netlists and
their worst setup slack in picoseconds at the slow corner before placement,
measured by ``make synth``. No endpoint fails in either build.

============================= ============== ==============
Item                          wjr_lbist_cc   wjr_lbist_cam
============================= ============== ==============
Cells                         254,936        198,634
``fakeregfile_128x64`` macros 25             9
Core clock                    +427.6         +499.3
Shift clock, divided          +775.2         +825.1
Shift clock, tester           -              +7,459.3
Tester clock                  -              +7,896.9
TCK                           -              +9,674.0
Functional clocks             +738.5         +733.6
============================= ============== ==============

The worst core-clock path of ``wjr_lbist_cc`` runs from ``i_s_axis_tdata``
through the beat-0 checks of the ingress into its owed-word counts, and that
of ``wjr_lbist_cam`` from ``i_apb_psel`` into the lost-record count of the
fail log.

Cell Table per Unit
===================

Method
------

The hierarchical run reads a build with every module kept, maps it to the
generic gates of Yosys (two-input gates, multiplexers and flops) and takes
the statistics before anything is flattened. Each unit is counted with
everything below it. The three builds are listed below.

======================== ============== =======================================
Build                    Top            Defines
======================== ============== =======================================
``wjr_lbist_cc``         wjr_lbist_cc   none (eight partitions, 512 chains)
``wjr_lbist_cam``        wjr_lbist_cam  none (eight partitions, 512 chains)
``wjr_lbist_cc_p2c128``  wjr_lbist_cc   ``WJR_NUM_PARTITIONS=2``,
                                        ``WJR_NUM_CHAINS=128``
======================== ============== =======================================

Generic gates are not ASAP7 cells. The flat netlists of `Flat Netlists`_
have 1.31 (``wjr_lbist_cc``) and 1.28 (``wjr_lbist_cam``) times as many
cells as the generic totals below. ``make synth`` does not synthesize the
reduced build flat.

Estimates
---------

The architecture gives one total for the central-compute build, about 50,000
cells and 25 macros. The per-unit figures below are estimates, worked out
from each unit's storage and data path widths before the measurement: one
cell per flop, one per masked or multiplexed bit and per XOR input beyond the
first, and a few hundred cells of control per unit. They sum to about 64,500
cells for ``wjr_lbist_cc``, above the architecture's total, mainly because of
the 4,096 scan-out flops of the compactors and the configuration tables held
in flops.

These estimates leave out weighted fill and the expected-response compare.
The section Weighted-random fill of the Wajir-LBIST Architecture estimates
the weighted fill at about 3,600 cells and 160 select flops per partition,
or about 29,000 cells in the full build. The architecture gives no cell
estimate for the compare.

Results
-------

The table below gives the estimate (Est.) and the generic cell count of each
unit, measured by ``make synth-units``. The Over column names the builds in
which a unit is more than twice its estimate, and the reason is given in
`Units over Their Estimate`_.

===================== ======= ======= ======= ======= ======= ======= =========
Unit                  Est. cc cc      Est.    cam     Est.    p2c128  Over
                                      cam             p2c128
===================== ======= ======= ======= ======= ======= ======= =========
Partition slices       27,600  72,923  27,600  72,923   2,900   5,797 cc, cam
Stream port            13,000  42,594       -       -   4,700  11,723 cc,
                                                                      p2c128
Pattern sequencer       3,000   8,739   3,000   8,733   2,200   4,756 all
Clock controller        1,500   1,025   1,700   1,077     900     933
Register file          10,000  24,351  10,000  24,222   7,500  14,245 cc, cam
Session control         2,500   3,896   2,500   2,695   2,300   1,686
Signature unit          4,000  30,797   4,000  31,112   1,600  17,389 all
Fail collector          2,000   9,052   2,000   9,012     700   4,204 all
Fail log                  400     448     400     448     400     448
TAP and network             -       -   1,500     616       -       -
Pin router                  -       -   2,500   2,565       -       -
Core glue                 500   1,733     500   1,733     300   1,733 all
Total                  64,500 195,558  55,700 155,136  23,500  62,914
Flops                         34,565          27,055          14,459
Macros                     25      25       9       9       7       7
===================== ======= ======= ======= ======= ======= ======= =========

The parts of the larger units are given below in generic cells, with flops
in parentheses, measured by ``make synth-units``.

==================== ==================== =============== =============== ===============
Part                 Module               cc              cam             p2c128
==================== ==================== =============== =============== ===============
Decompressors        wjr_decompressor     10,784 (640)    10,784 (640)    1,160 (160)
Weighted fill        wjr_weight_fill      48,032 (1,024)  48,032 (1,024)  3,120 (64)
Compactors           wjr_compactor        10,920 (4,096)  10,920 (4,096)  714 (256)
MISRs                wjr_misr             1,128 (512)     1,128 (512)     282 (128)
Signature compares   wjr_sig_compare      1,608 (528)     1,608 (528)     402 (132)
Ingress parser       wjr_stream_ingress   6,442 (908)     -               2,403 (428)
Unpackers            wjr_stream_unpack    18,431 (2,304)  -               4,598 (576)
Mask queues          wjr_stream_maskq     2,848 (1,048)   -               712 (262)
Packers              wjr_stream_pack      3,256 (872)     -               816 (218)
Egress               wjr_stream_egress    6,098 (1,004)   -               1,794 (422)
Stream FIFOs         wjr_fifo_dc          5,265 (1,680)   -               1,307 (420)
Sequencer control    wjr_seq_ctrl         2,831 (374)     2,821 (374)     2,415 (374)
Mask table stepping  wjr_seq_masks        4,011 (262)     4,015 (262)     1,650 (22)
Checkpoint walkers   wjr_ckpt_walk        5,632 (1,776)   5,672 (1,776)   1,422 (444)
Snapshot write       wjr_snap_write       2,098 (224)     2,098 (224)     616 (122)
Snapshot read        wjr_snap_read        3,085 (1,345)   2,990 (1,345)   1,173 (443)
Snapshot RAMs        wjr_ram_1r1w         12,463 (3,993)  12,463 (3,993)  8,613 (2,805)
Fail record FIFO     wjr_fifo_dc          2,216 (1,205)   2,216 (1,205)   2,216 (1,205)
==================== ==================== =============== =============== ===============

The partition slices are the largest unit of both full builds, and weighted
fill takes about two thirds of them. Each ``wjr_weight_fill`` counts 6,004
generic cells and 128 select flops, against the architecture's estimate of
about 3,600 cells and 160 flops per partition. Its two networks take 2,048
two-input XORs, and the selection of each chain is a five-term AND-OR of
about seven generic gates.

The stream port is the second largest unit of ``wjr_lbist_cc``, with 7,863
flops and the 16 FIFO macros. The unpackers take 18,431 of its 42,594
cells, the ingress parser 6,442 and the egress 6,098.

The expected-response compare has no unit of its own. In the
central-compute build it places a compare slot, the first mismatch and a
32-bit mismatch count per partition in the fail collector, paired pops in
the unpackers, the expected stages in the sequencer, compare registers in
the slices and the ``CMP_STATUS`` read path in the register file and the
session control.

Of the 30,797 cells of the signature unit in ``wjr_lbist_cc``, the snapshot
RAMs take 12,463, the eight checkpoint walkers 5,632, the snapshot read
3,085 and the snapshot write 2,098. The other 7,519 cells and 27 flops are
the logic of ``wjr_sig`` itself, which includes the checkpoint table views,
the shared fetch port of the expected signatures, the clear synchronizer and
the snapshot count toggles.

Units over Their Estimate
-------------------------

The reasons below come from the statistics and the RTL of each unit.

===================== =========================================================
Unit                  Reason
===================== =========================================================
Partition slices      The slice estimate leaves out weighted fill, which takes
                      48,032 of the 72,923 cells of the full builds. That is
                      under twice the architecture's estimate of about 29,000,
                      and the rest of the slices (24,891 cells) is under the
                      slice estimate.
Stream port           Each unpacker double-buffers a 64-bit word, shifts it
                      by the channel count on every pop and works out its own
                      packet sizes from the configuration. Each of the 16
                      dual-clock FIFOs has its own pointers and synchronizers,
                      and the egress counts waiting packets per partition in
                      both domains.
Pattern sequencer     ``wjr_seq_masks`` reads the 16-entry mask table (68 bits
                      an entry) by pointer and merges the entry into every
                      partition's mask register. The control barely scales
                      with the partitions, so it is the largest part of the
                      reduced build (2,415 of 4,756 cells).
Register file         It holds the seed, golden, mask, checkpoint and weight
                      tables among its 5,977 flops, with a read multiplexer
                      over all of them and one address compare per entry
                      word.
Signature unit        The global snapshot RAM (32 slots) is under 4,096 bits,
                      so the RAM wrapper builds it from flops with a 32-way
                      read multiplexer. The snapshot read holds a restart copy
                      of the ring, toggle and MISR state of every partition
                      (1,152 flops at full size). Every entry of the
                      checkpoint table has its own observability, pattern and
                      step compares, shared by the walkers, which see the
                      table through one bit per entry and the shared fetch
                      port.
Fail collector        The record FIFO is a 128-bit dual-clock FIFO built from
                      flops, carrying the reserved fields of the log record.
                      The per-partition checkpoint slots hold pattern, step and
                      signature (104 bits each), though pattern and step are
                      fields of the checkpoint table, and every partition
                      also has its compare slot and mismatch count.
Core glue             ``wjr_lbist_core`` reads the 16-entry seed table (64
                      bits an entry) through one pointer multiplexer. It does
                      not scale with the partitions, so it is a larger share
                      of the reduced build.
===================== =========================================================

Gate-Level Reset
================

The testbench ``wjr_gls_reset_tb`` instantiates the synthesized netlist of one
build with the ASAP7 cell models and the project's own model of
``fakeregfile_128x64``. Every register starts unknown. Each build is run
twice. In the first start the core reset pin is low from time zero, and in
the second it is sampled high for 8 core cycles first. The pin is then held
low for 64 core cycles, and the functional and TAP resets are low from time
zero until its release. From the fourth core edge of the pin reset on,
``o_apb_pready``, ``o_sm_req`` and, in the central-compute build,
``o_s_axis_tready`` and ``o_m_axis_tvalid`` must read low. After the
release, STATUS and CTRL are read over APB in the first cycle the port
accepts an access, and the read data must be known. The control outputs are
then checked in every one of 400 core cycles, and an unknown one is an
error. For 17 core cycles after the release the internal reset may still
hold, so an unknown output that the reset does not hold low is only reported
there.

The outputs checked are listed below. The testbench prints the same list.

==================== ====== ===================================================
Output               Build  Checked
==================== ====== ===================================================
``o_apb_pready``     both   Every cycle
``o_apb_pslverr``    both   Every cycle
``o_sm_req``         both   Every cycle
``o_sm_done``        both   Every cycle
``o_sm_pass``        both   Every cycle
``o_irq``            both   Every cycle
``o_part_clk``       both   Every cycle, all 32 bits
``o_scan_en``        both   Every cycle, all 8 bits
``o_test_mode``      both   Every cycle, all 8 bits
``o_s_axis_tready``  cc     Every cycle
``o_m_axis_tvalid``  cc     Every cycle
``o_m_axis_tlast``   cc     While ``o_m_axis_tvalid`` is high
``o_tdo_en``         cam    Every cycle
``o_tdo``            cam    While ``o_tdo_en`` is high
==================== ====== ===================================================

The shift clock divider keeps toggling through a core reset, because the
shift domain takes its reset from ``clk_shift``. At the first core edge with
the synchronized reset low it starts a low phase, and it then toggles at
ratio 2 from that known phase. The shift domain therefore sees its reset on
a known clock, and the acknowledge and the internal core reset become known
before the release. A four-state simulation can tell that first reset edge
only if the pin was sampled high before it. With the pin low from time zero
the phase becomes known only at the restart after the release, and the
internal core reset then holds for 12 more core cycles, so it samples a known
acknowledge. The partition clocks are unknown in that start until about 7
core cycles after the release, while the internal reset still holds.

The results below are from ``make gls-reset`` on the netlists of
`Flat Netlists`_, written by ``make synth`` from the present files.

================= ============= ============================================
Build             Start         Result
================= ============= ============================================
``wjr_lbist_cc``  Pin low       Pass, every listed output known over 400
                                core cycles, ``o_part_clk`` unknown in 5
                                checked cycles of the hold
``wjr_lbist_cc``  Pin high      Pass, every listed output known over 400
                                core cycles
``wjr_lbist_cam`` Pin low       Pass, as ``wjr_lbist_cc``
``wjr_lbist_cam`` Pin high      Pass, as ``wjr_lbist_cc``
================= ============= ============================================

Gate-Level Top-Level Test
=========================

Method
------

``make synth-gls-top`` runs the synthesis step of the flow on the reduced
build, ``wjr_lbist_cc`` with ``WJR_NUM_PARTITIONS=2`` and
``WJR_NUM_CHAINS=128``, from the build's own flow configuration and in a work
folder of its own. ``make gls-top`` then compiles the central-compute
testbench at the same size in Verilator with the flat netlist in place of the
RTL top, together with the platform's models of the combinational cells, the
project's models of the sequential cells (see `Sequential Cell Models`_) and
of ``fakeregfile_128x64``, and runs one LBIST test on it. ``make gls-top-rtl``
runs the same test on the reduced RTL. The netlist is not a prerequisite of
``make gls-top``, so ``make synth-gls-top`` must be run first.

The test is ``lbist_single`` on seed 1, with every flop of the netlist
starting from a random value. One partition (partition 1 in the reduced
build) runs 12 LBIST patterns on chains of up to 200 cells, with a seed
reload every 5 patterns, low-power fill, one statically masked chain group, a
mask-table entry and a capture program of three domains. A good run is
followed by a run with one stuck-at cell in an unmasked chain. At the reduced
size the partition and the two masked chain groups move into range
(partition 1, groups 5 and 6), and the full build keeps partition 5 and
groups 9 and 17.

The checks of the test are listed below. Each one reads the ports of the
design or the partition models behind them.

=============================================== ==============================
Check                                           Expected value from
=============================================== ==============================
Chain load and capture of every pattern         Reference model and the
                                                testbench capture function
MISR, STATUS, RESULT, ERROR and FAIL_COUNT      Reference model
``o_sm_pass`` with ``o_sm_done``                Reference model
Fail record of the defective run                Reference model
Pulses per domain in every capture window       Capture program
Partition clock pulse widths and edges          Clock monitor
No unknown cell into an unmasked compactor      X monitor
input or the MISR
Both signatures                                 Polynomial division over
                                                GF(2) (``misr_div.py``)
=============================================== ==============================

Sequential Cell Models
----------------------

The platform describes its flops and clock gates as UDP tables. Verilator
evaluates the tables of every flop on one clock edge as blocking assignments
in a single sequence, so a flop whose D input is wired to the Q output of
another flop on the same clock can take the value that this flop gets on the
same edge. Whether it does depends on the order of the two cells in the
netlist. A two-flop synchronizer of two ``DFFHQx4_ASAP7_75t_R`` cells, D of
stage 1 wired to Q of stage 0, had a latency of two edges with stage 0 listed
first and of one edge with stage 1 listed first. Icarus gave two edges in
both orders. The netlist has such direct connections in every synchronizer
and shift register without a reset, for example the start synchronizer
(``u_start_sync``) of each pulse generator.

``make gls-top`` therefore compiles the netlist with the project's models of
the sequential cells that synthesis uses, listed below, and with the
platform's models of all other cells. A netlist with any other sequential
cell fails to build. ``make gls-reset`` runs in Icarus and keeps the
platform's models.

======================== ===================================================
Cell                     Model in ``dv/gls/cells/``
======================== ===================================================
``DFFHQx4_ASAP7_75t_R``  Flop on the rising edge, nonblocking update
``DFFLQx4_ASAP7_75t_R``  Flop on the falling edge, nonblocking update
``ICGx1_ASAP7_75t_R``    Latch transparent while the clock is low, enable
                         ORed with the test enable, output ANDed with the
                         clock (the same function as the simulation branch
                         of ``wjr_clk_gate``)
======================== ===================================================

Checks Not Run
--------------

The design's own concurrent assertions are written in the RTL and are not
part of the netlist, so they do not run on it. Verilator is two-state, so
this run cannot see an unknown value inside the netlist. The four-state start
is checked by ``make gls-reset`` in Icarus. The testbench reads no signal
inside the design in this test. The fixture core behind partition 0 is not
used, because its 512 chains do not fit the 128 scan ports of a reduced
partition. No target compares the project's sequential cell models with the
platform's tables.

Results
-------

The results below are from ``make synth-gls-top``, ``make gls-top`` and
``make gls-top-rtl`` on the present files, run with ``SYNTH_CORES=2`` and
``make -j3`` beside other jobs on a shared eight-core host. The run with the
platform's sequential models used files without weighted fill and without
the expected-response compare, and a ``make gls-top`` that compiled the
netlist with the platform's models of every cell.

================================ ============================================
Item                             Result
================================ ============================================
Netlist                          93,403 ASAP7 cells, of which 13,982 flops
                                 (4 on the falling edge), 16 clock gates and
                                 7 ``fakeregfile_128x64`` macros
Synthesis                        145 s with ``SYNTH_CORES=4``
Gate-level run                   Pass, 164 checks and no failure, both
                                 signatures equal to the polynomial division,
                                 11,577 core cycles, 213 shift cycles per
                                 200-cell pattern
Gate-level run with the          Pass, 163 checks and no failure, both
platform's sequential models     signatures equal to the polynomial division,
                                 11,450 core cycles, 211 shift cycles per
                                 200-cell pattern, 91 minutes of which 30 to
                                 simulate, on the netlist before the last
                                 sequencer and clock controller changes (not
                                 rerun)
RTL run                          Pass, 164 checks and no failure, both
                                 signatures equal to the polynomial division,
                                 11,577 core cycles, 213 shift cycles per
                                 200-cell pattern
``make gls-top-rtl gls-top``     338 s with ``make -j3``, both testbench
time                             builds included, measured on the earlier
                                 files (the present run was not timed)
================================ ============================================

With the project's models the netlist runs the test in exactly as many core
cycles as the RTL. With the platform's models the netlist of the older files
took 103 core cycles fewer than the RTL of the same files (11,553 core
cycles) and 4 core cycles fewer per pattern, while every load,
capture, pulse count and signature stayed the same. The shorter capture
windows therefore come from the order in which Verilator runs the tables, not
from the netlist or from the ASAP7 branches of the wrappers, which both runs
contain. Which flops took an early value was not traced cell by cell. Every
pulse generator has a start synchronizer without a reset, wired Q to D, and
the capture program of the test passes through three of them in every window.

Layout
======

Method
------

``make pnr`` runs the whole OpenROAD flow on ASAP7, from synthesis to the
final database, on the reduced build: ``wjr_lbist_cc`` with two partitions of
128 chains (``WJR_NUM_PARTITIONS=2``, ``WJR_NUM_CHAINS=128``). The flat ASAP7
netlist of that build has 93,403 cells and 7 macros (``make synth-gls-top``). That is over the 40,000 cells
above which the build is laid out unit by unit, and over the size that a
layout on a 24 GB machine can hold, so every unit module is laid out as its
own top. The TAP, the pin router and the tester-clock variant of the clock
controller (``clkcam``, with ``TESTER_CLOCK`` set as the camera top sets it)
come from the camera build and are laid out the same way, with the sizes of
the reduced build.

One flow configuration and one SDC serve every unit. The make variable
``WJR_PNR_UNIT`` selects the unit, and the configuration takes the top
module, its parameters, its die size and its clock tree options from that
name. The files are listed below.

============================== ===============================================
File                           Contents
============================== ===============================================
``syn/pnr/config.mk``          Flow configuration of every unit
``syn/pnr/constraint.sdc``     Clocks, port delays and exceptions of every unit
``syn/pnr/signoff.tcl``        Unrouted nets and worst slack per clock and
                               corner on the final database
``syn/pnr/check.py``           Pass criteria and the result table
============================== ===============================================

The targets are listed below. Each unit has its own work folder under
``build/pnr``.

======================= ======================================================
Target                  Run
======================= ======================================================
``make pnr``            Every unit one after another, then the check of all
``make pnr-<unit>``     One unit, then its check
======================= ======================================================

The units are listed below, biggest first, with the flat cell count of the
flow's synthesis step.

========== ======================== ========= ======= ============ ==============
Unit       Top                      Cells     Macros  Port bits    Utilization
========== ======================== ========= ======= ============ ==============
regfile    ``wjr_regfile``          26,419    0       4,767        26%
sig        ``wjr_sig``              24,604    2       2,819        40%
stream     ``wjr_stream_port``      12,247    4       373          40%
collect    ``wjr_fail_collect``     8,204     0       539          40%
seq        ``wjr_seq``              5,497     0       1,249        40%
slice      ``wjr_partition_slice``  3,989     0       821          40%
ctrl       ``wjr_lbist_ctrl``       1,913     0       4,288        2%
log        ``wjr_fail_log``         1,155     1       248          25%
clk        ``wjr_clk_ctrl``         1,119     0       70           40%
clkcam     ``wjr_clk_ctrl``         1,227     0       70           40%
pin        ``wjr_pin_router``       1,272     0       164          40%
tap        ``wjr_tap``              1,377     0       92           40%
========== ======================== ========= ======= ============ ==============

The register file drives the whole configuration out of its ports and the
session control takes all of it in, so the pins set the size of their dies.
With the compare status inputs the register file has 4,767 port bits, more
than the pin positions of the die at 28%, so it is laid out at 26%. The
counts of stream, seq, slice, ctrl and tap in this table are of files without
the expected-response compare, and the results below give the counts of the
files that were laid out. The die of the fail log is sized for its macro,
which is 33.6 um tall and does not fit the die that 40% would give. The
reduced build has two partition slices, and one is laid out.

The logic of ``wjr_lbist_core`` outside its units is not laid out. It is the
seed-table read (one 16-to-1 selection of 64 bits from register-file flops
into the slices), two OR terms of the error and event sets, and the wiring
between the units. It has no module of its own, so the flow can take it as
a top only with the whole core, which is the build that does not fit, or in
a hierarchical layout that places every laid-out unit as an abstract macro
and plans the pins of all of them together. Neither is part of
``make pnr``.

Constraints
-----------

The clocks are those of the specification, each on the unit's own clock
port. The table below gives them.

============== ============ ======================================================
Clock          Period (ps)  Source in the unit
============== ============ ======================================================
``core_clk``   2,083        Core clock port (480 MHz)
``clk_shift``  4,166        Shift clock port, rising with every second core edge
                            (240 MHz). In the clock controller, the divider
                            register as a clock generated from the core clock.
``func_clk0``  2,083        Functional clock ports of the clock controller
to ``3``                    (480 MHz)
``tester_clk`` 10,000       Pin router clock port, beside ``clk_shift``, and the
                            tester clock port of ``clkcam`` (100 MHz)
``tck``        20,000       TAP clock port (50 MHz)
============== ============ ======================================================

The shift clock is made from the core clock in the build, so the paths
between the two are timed in every unit that has both. Every data port has
a maximum and a minimum delay from the clock that launches or captures it
on the other side. The static configuration comes from register-file flops,
so it is given the core clock in every unit that has one. The pin router
has no core clock, and its configuration inputs are given the shift clock
with the latest core edge inside the shift period added to their maximum
delay. The shift-domain status inputs of the TAP are given the core clock
with the shift period.

In ``clkcam`` the divided clock and the tester clock both reach the shift
domain through the output gate of the shift clock mux, and the shift ports
carry delays from both clocks. The synthesis constraints of the camera build
declare one generated clock per source on that gate instead. Clock tree
synthesis refuses two clocks on one net, so the layout leaves the two source
clocks to propagate through the gate, which times the same paths. For the
same reason the pin router, whose two clocks share its clock port, gives
clock tree synthesis that net by name.

The maximum delays are 20% of the period on inputs and outputs. The
minimum delays are one hold budget of 25 ps for every clock: a unit keeps
each output for 25 ps after the clock edge and counts on the same from each
input. A share of the period, as in ``make synth``, would ask for 100 to
200 ps of hold buffers on every port. Every delay is taken from the clock
edge at one register of the unit (``-reference_pin``), so it moves with the
unit's clock tree. In the build one balanced tree of each clock feeds the
registers on both sides of a port, and a delay taken from the clock port would leave the
whole insertion delay of the tree as hold to repair. The clock outputs of
the clock controller carry no data delay.

The exceptions are listed below. None of them covers a path that the
design relies on, because every crossing they cut passes a synchronizer or a
handshake, or carries configuration that is locked while a session runs.

============ ============================================= ==================================
Unit         Exception                                     Reason
============ ============================================= ==================================
clk,         Functional clocks asynchronous to the core     Own sources, every crossing
clkcam       and shift clocks and to one another            synchronized
clkcam       Tester clock asynchronous to the core and      Own source, every crossing
             functional clocks                              synchronized
tap          TCK asynchronous to the core clock             Access handshake and
                                                            synchronizers
pin          ``clk_shift`` and ``tester_clk`` logically     The clock mux passes one of them,
             exclusive                                      and the configuration is locked
                                                            in a session
============ ============================================= ==================================

The partition enables reach the partition clock gates of every OCC
through a timed path. A core reset in a session changes them while the
shift branch is still open, and the specification allows no shortened
pulse then, so the path is not cut. Its hold need is about 350 ps on each
gate enable, because the shift clock reaches the gates later than the core
clock reaches the registers that drive the enables.

The flow repairs setup and hold with a margin of 20 ps, at both corners
(``WC`` and ``BC``). Clock tree synthesis runs with its defaults, except in
the pin router (above) and the clock controller units. The gates of the
clock controller drive the partition clock ports with no register of the
unit behind them. With insertion delay counted, the tree of ``clkcam`` put
about 400 ps of delay buffers ahead of the OCC shift gates, after which
their enables needed more hold buffers than the repair may insert. Both
clock controller units therefore build their trees without insertion delay
(``-no_insertion_delay``). In ``clkcam`` the hold repair that follows
clock tree synthesis still reached its cap on inserted buffers (20% of the
cells) with 70 ps of hold left, so that unit runs the same repair in its
own step (``syn/pnr/cts_repair.tcl``) with a cap of 50%.

Pass Criteria
-------------

A unit passes when every signal net is routed, the detailed router reports
no DRC violation, and no clock has negative setup or hold slack at ``WC`` or
``BC`` after routing, with the parasitics extracted from the routed
database. ``syn/pnr/signoff.tcl`` writes the count of drivers whose loads
have no parasitics, the net count, the unrouted nets and the worst slack of
every clock, corner and check. ``syn/pnr/check.py`` reads that report and
the flow's metrics of synthesis, routing and the final step. It fails on a
missing report or metric, on a line it does not understand, on a driver
without parasitics and on any violation, and ``make pnr`` fails with it. A
clock that captures no path is printed as such and does not fail.

Clock tree synthesis names the buffers and nets of a bus-bit clock (the
functional clocks of the clock controller) with plain brackets, and the
SPEF reader of OpenSTA finds none of them. The sign-off script escapes
those names in memory before it reads the parasitics, and the count of
drivers without parasitics shows that every net with loads is annotated.

Results
-------

The table below gives the figures that ``make pnr-<unit>`` prints for each
unit: the synthesized cells, the macros, the final area (cells and macros),
the signal nets, the unrouted nets and the router DRC count. The layout of
sig is not routed, and its parts are laid out instead (see `Signature
Unit`_).

The stream, ctrl, tap, seq, clk and clkcam layouts ran on the present files.
The collect, regfile and slice layouts ran on files that differ from the
present ones only in assertions of the slice and of the session core, which
synthesis does not read. The log, clk, clkcam and pin layouts ran on files without weighted fill
and the compare, which change none of their RTL. The worst core-clock path of
the stream port runs from ``i_s_axis_tdata`` through the beat-0 checks into
the owed-word counts.

========== ======== ====== ========== ======= ========= ===== =================
Unit       Cells    Macros Area (um2) Nets    Unrouted  DRC   Result
========== ======== ====== ========== ======= ========= ===== =================
regfile    26,419   0      3,794.9    26,348  0         0     pass
sig        24,604   2      -          -       -         -     not routed
stream     15,544   4      3,361.8    15,384  0         0     pass
collect    8,223    0      1,315.5    8,948   0         0     pass
seq        5,800    0      814.8      7,718   0         0     pass
slice      4,135    0      595.3      4,923   0         0     pass
ctrl       2,576    0      503.5      3,706   0         0     pass
log        1,155    1      446.2      1,542   0         0     pass
clk        1,127    0      208.8      1,353   0         0     pass
clkcam     1,233    0      242.6      1,580   0         0     pass
pin        1,272    0      205.5      1,425   0         0     pass
tap        1,437    0      234.9      1,462   0         0     pass
========== ======== ====== ========== ======= ========= ===== =================

The worst setup and hold slack of every clock of a unit at each corner
follows, in picoseconds, one table per unit.

``regfile`` (``wjr_regfile``), measured by ``make pnr-regfile``:

=============== ========== ========== ========== ==========
Clock           Setup WC   Hold WC    Setup BC   Hold BC
=============== ========== ========== ========== ==========
``core_clk``    +283.9     +53.2      +822.2     +33.3
=============== ========== ========== ========== ==========

``stream`` (``wjr_stream_port``), measured by ``make pnr-stream``:

=============== ========== ========== ========== ==========
Clock           Setup WC   Hold WC    Setup BC   Hold BC
=============== ========== ========== ========== ==========
``clk_shift``   +740.7     +55.5      +1,238.1   +17.9
``core_clk``    +308.7     +46.0      +1,031.0   +19.5
=============== ========== ========== ========== ==========

``collect`` (``wjr_fail_collect``), measured by ``make pnr-collect``:

=============== ========== ========== ========== ==========
Clock           Setup WC   Hold WC    Setup BC   Hold BC
=============== ========== ========== ========== ==========
``clk_shift``   +725.2     +18.8      +1,235.2   +21.2
``core_clk``    +1,052.2   +89.1      +1,201.2   +31.7
=============== ========== ========== ========== ==========

``seq`` (``wjr_seq``), measured by ``make pnr-seq``:

=============== ========== ========== ========== ==========
Clock           Setup WC   Hold WC    Setup BC   Hold BC
=============== ========== ========== ========== ==========
``clk_shift``   +426.0     +31.7      +787.5     +27.0
``core_clk``    +1,368.5   +97.2      +1,535.0   +36.1
=============== ========== ========== ========== ==========

``slice`` (``wjr_partition_slice``), measured by ``make pnr-slice``:

=============== ========== ========== ========== ==========
Clock           Setup WC   Hold WC    Setup BC   Hold BC
=============== ========== ========== ========== ==========
``clk_shift``   +1,853.5   +41.6      +2,204.5   +32.7
=============== ========== ========== ========== ==========

``ctrl`` (``wjr_lbist_ctrl``), measured by ``make pnr-ctrl``:

=============== ========== ========== ========== ==========
Clock           Setup WC   Hold WC    Setup BC   Hold BC
=============== ========== ========== ========== ==========
``core_clk``    +496.3     +53.9      +904.8     +26.2
=============== ========== ========== ========== ==========

``log`` (``wjr_fail_log``), measured by ``make pnr-log``:

=============== ========== ========== ========== ==========
Clock           Setup WC   Hold WC    Setup BC   Hold BC
=============== ========== ========== ========== ==========
``core_clk``    +865.8     +57.5      +1,142.1   +18.0
=============== ========== ========== ========== ==========

``clk`` (``wjr_clk_ctrl``), measured by ``make pnr-clk``:

=============== ========== ========== ========== ==========
Clock           Setup WC   Hold WC    Setup BC   Hold BC
=============== ========== ========== ========== ==========
``clk_shift``   +632.8     +34.0      +1,025.5   +16.8
``core_clk``    +954.7     +42.7      +976.1     +34.3
``func_clk0``   +738.3     +24.9      +910.6     +25.7
``func_clk1``   +772.5     +24.4      +922.4     +23.9
``func_clk2``   +781.2     +25.1      +929.1     +25.7
``func_clk3``   +799.2     +23.3      +935.3     +24.9
=============== ========== ========== ========== ==========

``clkcam`` (``wjr_clk_ctrl``), measured by ``make pnr-clkcam``:

=============== ========== ========== ========== ==========
Clock           Setup WC   Hold WC    Setup BC   Hold BC
=============== ========== ========== ========== ==========
``clk_shift``   +654.5     +37.0      +1,029.3   +18.5
``core_clk``    +764.3     +66.0      +910.6     +34.5
``func_clk0``   +788.7     +30.9      +930.7     +25.0
``func_clk1``   +801.9     +25.7      +934.8     +24.8
``func_clk2``   +805.9     +27.6      +935.9     +26.1
``func_clk3``   +770.6     +27.0      +923.4     +22.6
``tester_clk``  +7,255.3   +36.9      +7,667.7   +33.4
=============== ========== ========== ========== ==========

``pin`` (``wjr_pin_router``), measured by ``make pnr-pin``:

=============== ========== ========== ========== ==========
Clock           Setup WC   Hold WC    Setup BC   Hold BC
=============== ========== ========== ========== ==========
``clk_shift``   +1,250.0   +46.2      +1,472.6   +33.5
``tester_clk``  +7,863.6   +18.6      +7,938.7   +21.3
=============== ========== ========== ========== ==========

``tap`` (``wjr_tap``), measured by ``make pnr-tap``:

=============== ========== ========== ========== ==========
Clock           Setup WC   Hold WC    Setup BC   Hold BC
=============== ========== ========== ========== ==========
``core_clk``    +1,304.8   +54.0      +1,504.5   +37.1
``tck``         +5,837.1   +27.6      +5,931.3   +23.4
=============== ========== ========== ========== ==========

Signature Unit
--------------

The signature unit (24,604 cells, two macros) was first laid out whole at
40% utilization. The reports of those runs were not kept, so the same
configuration was run again through global routing to read its congestion
report. Its global routing finished with no overflow on any layer,
with M2 and M3 at 40.8% and 37.1% of their derated tracks and M4 to M7
under 15%. The overflow of its fifth congestion iteration was 9 gcells, 8 of
them horizontal, in the lower left of the die, where the ports of
``i_checkpoint``, ``i_ring_state``, ``i_toggle_state``, ``i_misr`` and
``o_ckpt_signature`` and the read data of the two macros meet. In the
earlier runs the detailed router then could not clear its violations. Its
first pass ended with 6,993 violations after 76 minutes and its second pass
still held 5,178 midway, when the run was stopped.

At 28% utilization, the figure at which the register file routes, the
global router again ended with no overflow (M2 32.3%, M3 28.6%), and the
first detailed pass still ended with 6,697 violations. Of these, 5,950 are
on M2 and M3, mostly end-of-line keep-out (2,997 on M2), shorts and spacing,
so a lower density did not remove them. The second pass had brought the
count down to 3,659 when the router, at 11 GB, was stopped by the machine's
memory limit beside other runs. A restart of the detailed routing from the
saved global route was stopped in the same way. The whole unit is therefore
not routed.

The unit was then laid out as its parts, each as a unit of its own from the
same configuration and SDC: the snapshot read (``sigread``), the snapshot
write (``sigwrite``), one checkpoint walker (``sigwalk``, the same module as
the other) and the global snapshot RAM of 85 bits by 32 slots built from
flops (``sigram``). The two partition snapshot RAMs are the
``fakeregfile_128x64`` macros. The logic of ``wjr_sig`` outside these modules
is not laid out. It holds the checkpoint table views (the valid chain,
the observability and pattern compares of the 16 entries), the shared fetch
port of the expected signatures, the clear synchronizer and the snapshot
count toggles. The paths between the parts and from that logic are timed
only by the port budgets of the parts. The parts give the results below,
measured by ``make pnr-sigread``, ``make pnr-sigwrite``, ``make pnr-sigwalk``
and ``make pnr-sigram`` (``make pnr-sig-parts`` runs all four). Every part
has no unrouted net and no router DRC violation.

========== ================== ====== ========== ====================== ======================
Part       Top                Cells  Area (um2) Setup WC / BC (ps)     Hold WC / BC (ps)
========== ================== ====== ========== ====================== ======================
sigread    ``wjr_snap_read``  1,901  345.2      core +785.4 / +1,031.2 core +28.0 / +25.0
sigwrite   ``wjr_snap_write`` 626    145.5      shift +2,013.5 /       shift +62.3 / +37.0
                                                +2,277.2
sigwalk    ``wjr_ckpt_walk``  1,151  200.1      shift +2,140.6 /       shift +56.8 / +33.7
                                                +2,334.3
sigram     ``wjr_ram_1r1w``   14,671 2,108.4    shift +2,493.4 /       shift +72.3 / +45.0,
                                                +2,970.0, core +687.3  core +101.3 / +34.2
                                                / +1,169.3
========== ================== ====== ========== ====================== ======================

The global snapshot RAM of 85 bits by 32 slots takes 14,671 of the unit's
cells, because it is built from flops with a 32-to-1 read selection.

Limits of the Unit Layout
-------------------------

The unit layouts check each unit against its port budgets, not the paths
between units. The results therefore do not cover the items below.

* A path between two units is budgeted 20% of the period outside each end,
  so each unit may use up to 80% of the period for its own part. The two
  parts together can exceed the period, and no run of ``make pnr`` adds
  them up.
* A unit with a shift clock port takes the shift clock as rising with the
  core clock. In the build the shift clock starts at the output of the
  divider flop, which the core clock tree drives, and in the camera build
  it also passes the mux gate. In the layout of ``clkcam`` its latency at
  the registers is 223 to 646 ps over both corners, against 47 to 115 ps
  for the core clock. The core-to-shift hold paths and the shift-to-core setup
  paths inside the other units are timed without that offset. The clock
  controller units lay it out, and the hold repair of ``clkcam`` inserted
  258 buffers.
* The logic of ``wjr_lbist_core`` outside its units is not laid out (see
  Method).
