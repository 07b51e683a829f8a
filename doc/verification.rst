===============================
Wajir-LBIST Verification Plan
===============================

.. sectnum::

Testbench
=========

The top-level testbench ``wjr_lbist_cc_tb`` holds the central-compute build
with its default parameters (eight partitions of 512 chains of up to 256
cells) and behavioural models of every device outside it. A test is a task
of the testbench that runs in a process of its own, chosen with
``+TEST=<name>``. Every run starts from a
random initial state and a cycle watchdog on the core clock, and ends with
one ``PASS`` or ``FAIL`` line. The design assertions are on from time zero.
A module qualifies its assertions by one ``wjr_assert_off`` per clock
domain, which holds them off until the first edge after a reset edge of
that domain and while the reset is asserted. No power-up value is therefore
checked, and every property is active from the first edge after the
module's first reset. A module with a property that looks one edge back
(``$past``, ``$rose``, ``$stable``) starts one edge later if its first reset
lasts a single edge. ``wjr_reset_ctrl`` and ``wjr_clk_part_out`` keep their
checks on through later resets, because they check the reset sequence
itself. The assertions that check the response to a reset, and those of the
reset synchronizers, the divider and the RAM wrapper, hold from time zero.
The clock gate, the clock mux and the OCC interlock start their checks from
their own clock or reset history, and the fixture core from its first reset
after a test session. A core reset clears the configuration registers while
the shift and functional domains run on until their own resets arrive. The
sequencer's three checks that read the configuration therefore also pause
while the internal core reset is low, and ``a_pulse_count`` compares with
the pulse count taken at the start of its train.

Expected values come from three sources, none of them the design: the
transaction-level reference model ``wjr_ref_pkg``, the capture function of
the testbench package, and a polynomial division over GF(2) in Python for
signatures. Both the model and the tests are written from the Interface
Specification without reference to the RTL.

Models
------

The models below surround the design.

===================== =========================================================
Model                 Behaviour
===================== =========================================================
``wjr_tb_clk_src``    Core clock at 480 MHz, four functional clocks of
                      programmable period and phase that can be stopped
                      high or low,
                      tester clock at 100 MHz and TCK at 50 MHz
``wjr_tb_dma_src``    AXI4-Stream source with a packet queue. Valid is offered
                      at a programmable rate and held with its beat until
                      accepted.
``wjr_tb_dma_sink``   AXI4-Stream sink with random ready. It collects packets
                      and flags an offered beat that changes or is withdrawn.
``wjr_tb_safety_mgr`` Grants after a programmable delay, revokes after a
                      programmable time or never, releases a programmable
                      time after done, and checks the four-phase handshake
``wjr_tb_partition``  Scan partition with configurable chains, capture
                      function, unknown flag per cell, X sources and stuck-at
                      defects
``wjr_tb_clk_mon``    Counts the pulses of every partition clock in every
                      capture window, checks every pulse width and checks
                      that no partition clock rises within one core period
                      of a change of that partition's scan enable
``wjr_tb_apb_master`` APB4 reads and writes with an expected ``PSLVERR``
===================== =========================================================

Partition model
---------------

A partition model has ``NUM_CHAINS`` chains, each with its own length of at
most ``CHAIN_LEN``. Cell 0 is at the scan-out end, and ``i_scan_out`` is the
output of the flop of cell 0, so the design samples the bit leaving a chain
on the same edge that shifts it. Chain ``c`` belongs to domain
``(c ^ c>>2 ^ c>>5) mod 4``, so every chain group and every compactor output
sees all four domains. The chains of a domain shift on the rising edge of
that domain's partition clock while scan enable is high and ``o_test_mode``
is high, and capture on it while scan enable is low.

A capture pulse of domain ``d`` replaces every cell ``i`` of every chain
``c`` of that domain, all from the state before the pulse, with

    ``v(c,i) ^ (v(c,i+1) & v(c',i)) ^ ~v(c'',i)``

where ``c'`` and ``c''`` are the chains ``5c+1`` and ``c+3`` counted modulo 16
inside the group of ``c``, and cells beyond a chain's length read as known
zero. The AND term makes the function nonlinear, the own term makes a second
pulse differ from the first, and the terms from other chains make the result
depend on the order of the domains. The terms stay inside the chain group, so
an X stays in the group of its source and a group mask covers it. The
function lives in the testbench package, so a test can compute the expected
capture of a programmed capture sequence from a predicted load.

Verilator is two-state, so every cell carries an unknown flag next to its
value. The content at power-up is unknown. An AND with a known zero is
known, and every other operation with an unknown operand is unknown. An X
source cell captures unknown (with its value bit flipped) on every pulse. A
stuck-at defect forces the captured value of one cell to a known level.

Scoreboards
-----------

The checks below are made by every stream and LBIST test.

=========================== ====================================================
Check                       Method
=========================== ====================================================
Stimulus in order           At every capture window the content of every cell
                            is compared with the load that the model predicts
                            for that pattern. A lost, repeated or reordered
                            stimulus bit changes a cell.
Capture pulses              The pulses counted per domain in every window equal
                            the programmed count, and the captured content
                            equals the capture function applied to the loaded
                            content in the programmed domain order.
Responses exactly once      Every response packet is predicted from the
                            captured content, the next load and the masks by
                            the model's unload and observe steps. The packets
                            received must equal the predicted ones, in order
                            and in number.
No unknown observed         The model reports every unknown bit that reaches
                            an unmasked compactor input. Any such bit fails the
                            test, because the masks of the test are chosen to
                            cover every X source.
Signatures                  ``MISR[p]`` is compared with the model, and the
                            compactor outputs of every observation step are
                            written to a file from which ``misr_div.py``
                            computes the signature by polynomial division.
Clock pulses                Every pulse of every partition clock has the high
                            time of its source clock, every low phase is at
                            least as long as the shorter source low phase,
                            and no inactive partition is clocked while the
                            session shifts or captures.
Stream rules                An offered egress beat stays unchanged until taken.
Safety-manager handshake    The request rises only with the grant low, done and
                            pass fall together with the request, and pass does
                            not change while done is held.
Interrupt                   ``o_irq`` agrees with the values read from
                            ``ERROR``, ``EVENT`` and ``IRQ_ENABLE`` (see
                            `Interrupt monitor`_). This check is made by every
                            test of both top-level testbenches.
=========================== ====================================================

Interrupt monitor
-----------------

``wjr_tb_irq_mon`` checks ``o_irq`` against the register reads seen on the
APB port, in both top-level testbenches. It keeps a copy of the latest read
of ``ERROR``, ``EVENT`` and ``IRQ_ENABLE``, each with the setup cycle whose
value the read returned. An interval starts at the access cycle of every
write to one of these registers and at every core reset cycle. Within an
interval an ``ERROR`` or ``EVENT`` bit can only be set and ``IRQ_ENABLE``
does not change, so a bit seen set stays set to the end of the interval, and
a bit seen clear was clear in every earlier cycle of it. ``o_irq`` follows
the bits one core cycle late, so from the second cycle of an interval it
reflects only the bits of that interval. A new interval drops all three
copies, and a read with wait states gives no copy.

In the camera testbench the TAP reaches the same registers at an edge that
the ports do not show. A TAP write to one of the three registers opens a
window before its request scan, which closes 16 TCK cycles after the scan,
or 32 TCK cycles after the end of a core reset that falls inside it. These
are twice the bounds that the specification gives for the access, and every
cycle of the window starts a new interval. A TAP read gives no copy for the
same reason. Most camera tests read these registers through the TAP, so
their monitor checks come from the reads at the end of the test.

A bit is pending when it is set in the copy of ``ERROR`` (bits 15:0) or
``EVENT`` (bits 1:0) and its enable is set in the copy of ``IRQ_ENABLE``
(bits 15:0 and 17:16). Once all three copies are held, every completed read
of one of the registers is checked by the rules in the table below, where
``s`` is a setup cycle.

=================== ==========================================================
Copies              Rule
=================== ==========================================================
A pending bit       ``o_irq`` is high from cycle ``s + 1`` of the copy that
                    holds the bit to the end of the interval. After a write,
                    which changes the bits at its access edge, it stays high
                    in the first cycle of the next interval as well.
No pending bit      ``o_irq`` is low from the second cycle of the interval to
                    cycle ``m + 1``, where ``m`` is the older of the setup
                    cycles of the ``ERROR`` and ``EVENT`` copies.
=================== ==========================================================

At a write that clears the only pending bit, the rules fail a latency of
zero, and of two cycles or more when the three registers are read
back-to-back after the write. A rise, and a bit set by an internal event
whose edge the ports do not show, is bounded only by the setup cycles of the
reads around it. ``irq_latency`` checks the latency exactly at writes (see
`irq_latency`_).

The rules need reads, so ``finish_test`` reads the three registers
back-to-back with the enables of the test, writes ``IRQ_ENABLE`` with every
enable set (0x3FFFF), reads the three again and restores ``IRQ_ENABLE``. The
camera testbench first waits for an open TAP window to close. A test in
which the monitor made no check fails. The reads are left out, with a note
in the log, when the APB has hung or the core reset is asserted at the end
of the test. The log line of the monitor gives the number of reads checked
with and without a pending bit and the cycles held high.

Running
=======

Every make target runs its test once per seed, each seed as its own job
through the ``sim_test`` macro, with ``+TEST=<name>``, ``+SEED=<seed>`` and
the Verilator runtime options ``+verilator+rand+reset+2`` and
``+verilator+seed+<seed>``. Every run therefore starts from its own random
register state, and every generator of the test (stimulus, masks, chain
lengths, source valid and sink ready) draws from its own sequence seeded by
``+SEED``. A run passes only when it prints its ``PASS`` line, exits cleanly
and no assertion of the design has failed. Each test arms the cycle watchdog
of the testbench, which ends a hung run with a ``FAIL`` line. All tests of
the central-compute testbench run on one simulation binary under
``build/top``, and the runs write their logs to ``build/runs``.

========================= ======================================================
Target                    Run
========================= ======================================================
``test-top-selftest``     Standalone check of the source, sink, APB master,
                          safety manager, partition model, clock monitor and
                          interrupt monitor, which must report an interrupt
                          tied low, one that ignores its enables and one that
                          follows a cleared bit in the same cycle or two
                          cycles late (one run)
``test-top-stream``       ``stream_single``, seeds 1 to 4
========================= ======================================================

The stream targets are listed in the Stream mode section and the LBIST
targets in the LBIST section.

The option ``+FLIP_STIMULUS`` of ``stream_single`` inverts one payload bit of
pattern 2 after the prediction is made. It is a check of the scoreboards,
which must then report the load, the capture and the response of pattern 2
and the signature.

The option ``+VERBOSE`` prints the progress of a run and the safety-manager
handshake, and ``+WATCHDOG=<cycles>`` changes the watchdog.

Test dispatch and build
-----------------------

Each test is a task in a file ``dv/tests/wjr_test_<area>_<name>.svh``. The
file of its area (``wjr_tests_stream.svh``, ``wjr_tests_lbist.svh``,
``wjr_tests_regs.svh`` or ``wjr_tests_cam.svh``) includes it and starts it
with one ``WJR_TEST`` line.
That line is an ``initial`` process which waits one time step and runs the
task when its name is the one given by ``+TEST``. A name that no process
claims ends the run with a ``FAIL`` line.

Verilator inlines every task into the process that calls it, so each test
and the steps it calls become one C++ function of their own. Verilator
writes the model in files of at most 20,000 statements (``--output-split``
and ``--output-split-cfuncs``), 80 to 100 for each testbench, and each file
is compiled on its own (``--output-groups 0``). The generated Makefile runs
as a sub-make of the make target, so these files compile side by side in the
job slots of ``make -j``. The build log is ``build.log`` in the model
folder.

A new top-level test needs its file and the three lines in the table below.

============= =================================================================
File          Line
============= =================================================================
Area file     ```include "wjr_test_stream_foo.svh"``
Area file     ```WJR_TEST("stream_foo", test_stream_foo())``
Make file     ``$(eval $(call top_test,test-top-stream-foo,stream_foo,$(TOP_STREAM_SEEDS)))``
============= =================================================================

The make line calls one of the macros below. Each defines the target with one
job per seed and adds it to ``TEST_TARGETS``. A target that is also named in
``TEST_KNOWN_ISSUES`` runs as a known issue of ``make test``. ``make
coverage`` finds every target of both testbenches by its binary, so a new
test joins the coverage runs without a further line.

============== ==================== ===========================================
Macro          Make file            Arguments
============== ==================== ===========================================
``top_test``   ``mk/top.mk``        Target, test, seeds, optional plusargs
``lbist_test`` ``mk/top_lbist.mk``  Target, test, names of the runs whose
                                    signatures go to the polynomial division,
                                    optional plusargs (seeds ``LBIST_SEEDS``)
``cam_test``   ``mk/top_cam.mk``    Target, test, optional plusargs (seeds
                                    ``CAM_SEEDS``)
============== ==================== ===========================================

Tests
=====

stream_single
-------------

One partition is active and the others are inactive. The test sends six
patterns of 256-cell chains at 240 MHz shift with ``W`` = 8, eight channels,
a capture program of four domains in the order 2, 0, 3, 1 with two pulses
each, and functional clocks at 480 MHz. The DMA source offers valid in 60% of
cycles and the sink is ready in 70% of cycles at random. Chains of several lengths, an X source in a statically
masked group and an X source that appears only in the last pattern's
response and is masked by that pattern's packet are present. The test checks
every cell of every load (pattern 0 and the last pattern included), every
capture, every response packet, the pulses of every window and
``MISR[p]``, and that the session ends with result COMPLETE. Its PASS line
gives the shift cycles per pattern and the shift efficiency measured between
the first advances of consecutive loads.

lbist_single
------------

One partition runs twelve LBIST patterns of 200-cell chains under the
safety-manager handshake, with a seed reload every five patterns, low-power
fill of weight 2, a mask-table entry and an X source under a static mask. The
expected signature is computed before the run from the model's PRPG loads
and the capture function, written as ``GOLDEN[p]``, and checked against
``MISR[p]``, against ``misr_div.py`` and through ``o_sm_done`` with
``o_sm_pass`` high. A second run injects a stuck-at defect into the partition
model and must end with ``o_sm_pass`` low, result FAIL and one golden fail
record. Its PASS line gives the shift cycles per pattern in LBIST mode.

weight_regs
-----------

The register test of weighted fill runs on the central-compute testbench
(``make test-top-weight-regs``, seeds 1 and 2). It keeps a shadow of
``WEIGHT_ENABLE`` and of every ``WEIGHT[p]`` word, computed from the access
rules of the Interface Specification (Registers, Access and Fields), and
compares every completion and read with it. The shadow merges the bytes whose
strobe is high into the old word, drops the reserved bits and the fields of
groups that the build lacks, and refuses the write when a stored field of the
merged word holds a code of 5 to 7. The steps are listed below.

1. Every word reads zero after reset.
2. Full writes of legal codes to all 32 words and to ``WEIGHT_ENABLE``, with
   random data in the reserved bits, read back without those bits. A reserved
   code in an unused field of word 3 is dropped without ``PSLVERR``.
3. A full write holding each reserved code (5, 6 and 7) gives ``PSLVERR`` and
   leaves the word unchanged.
4. The DR-31 case: with 100 in bits 8:6, a write with ``PSTRB`` 0001 and
   bits 7:6 = 01 gives ``PSLVERR`` and no change, and the same write with
   bits 7:6 = 00 is merged. Each single byte lane is written once, and
   ``WEIGHT_ENABLE`` refuses all 15 partial strobe patterns.
5. 400 random accesses: legal words, words with one reserved code, random
   data, ``WEIGHT_ENABLE`` writes and reads, half of the writes with a random
   strobe.
6. An unweighted LBIST run with codes programmed is started, and while
   ``STATUS.BUSY`` reads high a full, a partial and a reserved-code write to
   one ``WEIGHT`` word and a full and a partial write to ``WEIGHT_ENABLE``
   must each give ``PSLVERR`` and set ``ERROR.LOCKED_WRITE``. The run must
   then pass with the model's signatures, so a locked ``WEIGHT_ENABLE`` write
   that took effect would also show there. The run is unweighted, so a locked
   ``WEIGHT`` write that took effect shows only in the read-back.
7. Core resets with an APB transfer held in its access phase across the
   release, so that it completes in the first cycle in which ``PREADY`` reads
   high. A partial write there is merged with the reset value zero (bits 8:6
   held 100 before the reset, and byte 0 with bits 7:6 = 01 must now store
   001), a read there returns zero, and a ``WEIGHT_ENABLE`` write there is
   stored. The transfer must complete at least 12 core cycles after the
   release.

irq_regs
--------

The interrupt test runs on the central-compute testbench (``make
test-top-irq-regs``, seeds 1 and 2). After every step it reads ``ERROR``,
``EVENT`` and ``IRQ_ENABLE`` back-to-back, compares them with the contents
that the steps give, and requires ``o_irq`` to hold for 16 core cycles the
level that these contents give, from the third cycle after the last read.
Refused starts raise the error bits (``START_REFUSED`` in functional mode,
``CONFIG`` in stream mode with no active partition). A short LBIST run of one
partition raises the event bits, with the model's signature as golden
(``DONE``) or with a golden signature that differs in bit 0 (``DONE`` and
``FAIL``). The steps are listed below.

1. Every register reads zero and ``o_irq`` is low after reset.
2. With only the ``START_REFUSED`` enable set, ``o_irq`` is low until the bit
   is raised, high while it is set and low after it is cleared.
3. With every enable clear, and then with every enable but its own set, the
   raised bit leaves ``o_irq`` low. Its enable written while the bit is set
   raises ``o_irq``, and clearing the enable lowers it.
4. With ``START_REFUSED`` and ``CONFIG`` set and only ``CONFIG`` enabled,
   ``o_irq`` falls when ``CONFIG`` is cleared.
5. ``DONE`` is raised with its enable set and cleared. ``FAIL`` is raised
   with its enable set and cleared while ``DONE`` stays set, then ``DONE`` is
   enabled and cleared.
6. ``DONE`` and ``FAIL`` raised with only the ``ERROR`` enables set leave
   ``o_irq`` low.

The interrupt monitor must have checked at least one read with a pending bit
and one without.

irq_latency
-----------

The latency test runs on both top-level testbenches (``make
test-top-irq-latency`` and ``make test-cam-irq-latency``, seeds 1 and 2) and
samples ``o_irq`` in every core cycle around each APB write. A write changes
its register at its access edge, and a refused start sets
``ERROR.START_REFUSED`` or ``ERROR.CONFIG`` at that edge. ``o_irq`` must
keep its old level up to the cycle after the access edge and take the level
that the test's register contents give from the second cycle after it, for
8 cycles. The writes that move ``o_irq`` are listed below.

* ``IRQ_ENABLE`` written to set and to clear the enable of a set
  ``ERROR.START_REFUSED``, and to set the enable of a set ``EVENT.DONE``.
* A start refused in functional mode, while busy (an LBIST session whose
  grant never comes) and with no active partition.
* ``START_REFUSED``, ``CONFIG``, ``SW_ABORT`` and ``DONE`` cleared by a
  write of one.

``EVENT.DONE`` is raised by an abort of that session. ``STATUS`` is polled
with back-to-back reads, and ``o_irq`` must be low up to one cycle after the
setup cycle of the last read with ``STATUS.BUSY`` high and high from one
cycle after that of the first read with it low. Writes that leave the level
alone must leave ``o_irq`` steady.

Measured results
================

The figures below come from the runs of seeds 1 to 4, in which every check
of the tests passed and every seed measured the same figures. The 256-cell
LBIST rows come from seeds 1 and 2, which draw different capture programs.
The eight-partition stream figures are in the Stream mode section.

=================================== ============ ============== ===============================
Figure                              Target       Measured       Make target
=================================== ============ ============== ===============================
Shift cycles per 256-cell pattern,  at most 272  271 (94.5%)    ``test-top-stream``
one partition, 240 MHz shift,       (94%)
60% source valid, four domains of
two pulses at 480 MHz
Shift cycles per 200-cell LBIST     none         212            ``test-lbist-single``
pattern, three domains of 1, 3 and
2 pulses at 480 MHz
Shift cycles per 256-cell LBIST     at most 272  271 (94.5%)    ``test-lbist-keyon-full``, seed 1
pattern, eight partitions, 240 MHz  (94%)
shift, four domains of 2, 4, 1 and
2 pulses at 480 MHz
Same, four domains of 2, 2, 4 and   at most 272  273 (93.8%),   ``test-lbist-keyon-full``, seed 2
4 pulses at 480 MHz                 (94%)        missed
=================================== ============ ============== ===============================

Coverage of the requirements
============================

The tables below list every item that the requirements and the design
reviews ask to verify, with the test that covers it. An item without a test
is stated as such.

Use cases
---------

The use cases are covered as follows.

===== ====================================== ===========================================
No.   Use case                               Covering test
===== ====================================== ===========================================
1     Key-on LBIST, eight partitions,        ``lbist_keyon`` (eight partitions),
      signature against model and galois,    ``lbist_keyon_full`` (eight partitions
      defect in one partition, window        of 256-cell chains), ``lbist_single``
      named by the signature log             and ``lbist_defect`` (defect, window
                                             from the snapshot log),
                                             ``lbist_fixture`` (fixture core)
2     Streaming with random backpressure,    ``stream_eight`` with eight partitions and
      every bit in order, every response     the 94% target per pattern, and the other
      once, efficiency at 60% valid          tests of the Stream mode section
3     Tester session on the camera build     ``cam_cubes8``, ``cam_cubes4`` and
                                             ``cam_cubes2`` (Camera build section)
4     Diagnosis: snapshots, fail log,        ``lbist_restart``, ``lbist_checkpoints``,
      restart from a snapshot                ``lbist_fail_burst``,
                                             ``lbist_restart_reads`` and
                                             ``lbist_stream_log``
5     Abort and restore within 64 core       ``stream_abort_shift``,
      cycles, scan enable low, incomplete    ``stream_abort_pulse``, ``lbist_abort``
                                             and the abort proof (``make formal``)
===== ====================================== ===========================================

Invariants
----------

The invariants are covered as follows.

======================================== =========================================
Invariant                                Covering test
======================================== =========================================
No X reaches a MISR or an unmasked       X monitor in every top-level test, model
compactor output                         report on the predicted observation
Stimulus never lost, duplicated or       Every stream test (cell-by-cell load
reordered                                check of every pattern)
Exactly the programmed pulses per        Clock monitor in every top-level test
domain                                   (pulse count per window and domain)
No clock-enable change outside the       Pulse width checks in both tests. The
clock's low phase                        enable timing itself is not observed at
                                         the top level.
Decompressor output linear in the        Decompressor unit test
channel input                            (``test-decomp``). No top-level test.
======================================== =========================================

Corner cases
------------

The corner cases of the requirements are covered as follows.

======================================== =========================================
Corner case                              Covering test
======================================== =========================================
Backpressure on the last shift before    ``stream_dry_last``
capture
Abort during a double pulse              ``clock_double``, ``make
                                         formal-abort-sva`` (unit level)
Seed reload coinciding with a snapshot   ``lbist_restart``
TAP reset mid-session                    ``cam_tap_reset``
All-X chain group                        ``stream_xmask``
======================================== =========================================

Resets
------

The requirements ask for each reset alone, in mid-traffic, and an access in
the first cycle after it ends. In stream mode ``stream_reset_core`` and
``stream_reset_func`` cover the core reset and each functional-domain reset,
and ``stream_func_clock_stop`` a stopped functional clock. The LBIST
section lists the resets in LBIST mode.

Design review findings
----------------------

The findings of the design reviews are covered as follows.

======= ================================================ ===================================
ID      Case                                             Covering top-level test
======= ================================================ ===================================
DR-1    Stream start with empty ingress FIFOs, egress    ``stream_empty_start``,
        FIFO full                                        ``stream_egress_full``,
                                                         ``stream_dry_last``
DR-2    Restart from a snapshot with reload and mask     ``lbist_restart``
        state
DR-3    X in the last pattern's response masked by its   ``stream_xmask``, ``stream_single``
        own packet
DR-4    Session warm-up, every bit of pattern 0 and of   Every stream test
        the last pattern
DR-5    First and last bit of every response, final      Every stream test, ``lbist_single``
        signature
DR-6    Core reset mid-session, access right after       ``stream_reset_core``, and
                                                         ``cam_core_reset`` with the tester
                                                         clock stopped
DR-7    Protocol error and restart                       ``stream_proto``
DR-8    Grant one cycle before the timeout, retry        ``lbist_handshake``
DR-9    Encoder run time                                 Not a top-level item
DR-10   Tester tests at 2, 4 and 8 channels              ``cam_cubes2``, ``cam_cubes4``,
                                                         ``cam_cubes8``
DR-11   Macro count                                      Not a top-level item
DR-12   Mask queue of four entries                       ``stream_mask_queue``
DR-13   TAP reset without TCK                            ``cam_trst_powerup``
DR-14   Functional reset during shift                    ``stream_reset_func``
DR-15   Stopped tester clock                             ``cam_tester_clock``
DR-16   Clear step against a half-sent egress packet     ``stream_abort_discard``
DR-17   Checkpoints of two partitions at one step        ``lbist_checkpoints``
======= ================================================ ===================================

LBIST, diagnosis and abort
==========================

Session model
-------------

The LBIST tests take their expected values from the session model
``wjr_ref_lbist`` of the reference model package. It runs every active
partition from the seed table, with the reload every ``R`` patterns and the
per-partition seed derivation, low-power fill, the mask table stepped in
pattern order, the snapshots every ``S`` patterns, the checkpoint pointer of
each partition, the fail records in the order of the Fail log section and the
golden compare. A restart loads a snapshot and continues from its pattern.
The capture of each load is supplied by the test, which applies the
testbench capture function to the configured partition model, so the model
predicts every load, capture, snapshot, fail record and signature.

``make test-model`` checks the session model against an independent Python
implementation (``check_model.py``) on three partitions with reloads,
snapshots, mask entries, checkpoints of two partitions on one step, a
stuck-at defect and a restart from a snapshot that coincides with a reload.
It also restarts the model from every snapshot and requires the later
snapshots, fail records and signatures of the uninterrupted run. The model
and the Python check were written by the same engineers from the
specification, so a misreading shared by both is not caught there.

Every signature that an LBIST test reads from ``MISR[p]`` is also written,
with the compactor outputs the model predicts for every observation step, to
a file under ``build/runs``. The make target then recomputes each signature as
a polynomial division over GF(2) with galois (``misr_div.py``) and fails on
any difference or on a missing file.

Tests
-----

Each test draws its configuration and data from ``+SEED``, and each make
target runs seeds 1 and 2 (``LBIST_SEEDS``) as separate jobs.

========================= ============================== ==================================================
Test                      Make target                    Stimulus and checks
========================= ============================== ==================================================
``lbist_single``          ``test-lbist-single``          One partition, twelve patterns, reloads, fill, a
                                                         mask entry, then a stuck-at defect.
``lbist_keyon``           ``test-lbist-keyon``           Eight partitions at 240 MHz shift, 64 to 72
                                                         patterns, four domains in an order other than the
                                                         numbering with one to four pulses, reloads every 5
                                                         to 13 patterns, twelve mask entries, fill weight 1
                                                         to 7, functional clocks of 250 to 480 MHz. Every
                                                         load, capture, window pulse count and signature
                                                         against the model and the division, ``o_sm_pass``
                                                         and ``RESULT``.
``lbist_defect``          ``test-lbist-defect``          Good run and a run with a stuck-at cell chosen to
                                                         show only after the first snapshot window. Every
                                                         snapshot of both runs, the first snapshot whose
                                                         MISR differs against the window the model
                                                         predicts, the first fail record against the first
                                                         failing checkpoint, the defective partition
                                                         failing alone.
``lbist_restart``         ``test-lbist-restart``         Uninterrupted run, then restarts from the snapshot
                                                         of a reload pattern, from a snapshot in mid-run,
                                                         and from a snapshot whose pattern has a mask
                                                         entry, with entries on both sides. Later
                                                         signatures, snapshots, checkpoint records and
                                                         loads against the uninterrupted run.
``lbist_checkpoints``     ``test-lbist-checkpoints``     Checkpoints of two partitions on the same pattern
                                                         and step, defect in the second. Then sixteen
                                                         failing checkpoints and eight failing goldens in a
                                                         start and two restarts, 72 records, so
                                                         ``FAIL_COUNT`` reads 64 and ``FAIL_LOST`` 8.
``lbist_stream_log``      ``test-lbist-stream-log``      Stream session of three partitions through 2, 4 or
                                                         8 channels with checkpoints of every partition and
                                                         a defect in one. Full stream scoreboard and every
                                                         fail record.
``lbist_abort``           ``test-lbist-abort``           Grant revoked mid-shift, between the pulses of a
                                                         double pulse on a 50 to 100 MHz domain, and in
                                                         each of twelve cycles around the end of the run.
                                                         Every partition clock carries exactly the edges of
                                                         its functional clock from 64 core cycles after the
                                                         revoking edge, scan enable and test mode are low,
                                                         and the result is incomplete with cause
                                                         GRANT_REVOKED and ``o_sm_pass`` low, or a normal
                                                         end when the grant was first sampled low at the
                                                         edge at which done rose or later. A new run then
                                                         passes.
``lbist_handshake``       ``test-lbist-handshake``       Grant seen one cycle before the grant timeout and
                                                         an immediate retry, a grant after the timeout, the
                                                         run watchdog, a reset of each functional domain
                                                         alone in mid-run with an APB access in the first
                                                         cycle after it ends, and a final run that passes.
``lbist_abort_phases``    ``test-lbist-abort-phases``    Two partitions and a first slot of four pulses of
                                                         a 50 MHz domain. ``CMD.ABORT``, a revocation and a
                                                         functional reset are each applied in the
                                                         hand-over, in shift, in settle, after pulses 1 to
                                                         4 of that slot, when scan enable falls at the end
                                                         of the final pass and after test mode has fallen.
                                                         Every run up to the fall of scan enable must read
                                                         incomplete with its cause and ``ERROR`` bit, and
                                                         the ports must show the clear phase at the abort
                                                         after the final pass. After test mode has fallen
                                                         a functional reset is ignored, so that run must
                                                         pass with the signatures of the model, and a
                                                         revocation must end it incomplete. A software
                                                         abort is judged by ``o_sm_done`` at the core
                                                         edge that performs the ``CMD`` write (access
                                                         phase with ``PREADY`` high). With ``o_sm_done``
                                                         low the run must read incomplete with cause
                                                         SW_ABORT and give one ``o_sm_done`` with
                                                         ``o_sm_pass`` low, and with it high the write
                                                         must have no effect and the run must pass against
                                                         the model. A clean run measures the core edges
                                                         from the fall of test mode to the rise of
                                                         ``o_sm_done``, and the write is then placed on
                                                         every edge from 6 before that rise to 2 after
                                                         it, where both outcomes must occur, and once
                                                         while ``o_sm_done`` is high. On seeds 1 and 2 a
                                                         write at the edge at which ``o_sm_done`` rose in
                                                         the clean run ended the run incomplete. A full
                                                         run then passes.
``lbist_fail_burst``      ``test-lbist-fail-burst``      A stuck-at cell in every partition. All eight
                                                         partitions have checkpoints on one pattern and
                                                         step and again 16 steps later, with expected
                                                         values of the good run, so the model decides
                                                         which compares mismatch. A start and restarts
                                                         until the log has overflowed inside a burst:
                                                         every record, ``FAIL_COUNT``, ``FAIL_LOST`` and
                                                         ``ERROR.FAIL_OVERFLOW`` after each run. Then a
                                                         table of all eight partitions with two entries 1
                                                         to 4 steps apart, below the spacing rule, so a
                                                         second entry may be skipped: ``FAIL_COUNT`` plus
                                                         ``FAIL_LOST`` at most the mismatches the model
                                                         predicts, every stored record one of them in the
                                                         model's order, the first record of every
                                                         partition and every golden record stored, and
                                                         ``FAIL_OVERFLOW`` set exactly when a record was
                                                         lost.
``lbist_restart_reads``   ``test-lbist-restart-reads``   A restart with no window reads, then one from the
                                                         same snapshot while the nonzero words of
                                                         ``SNAP_DATA`` are read back to back (``PSEL``
                                                         never low) from before the command to 1,500 core
                                                         cycles after it. Functional clocks
                                                         at 480 MHz and a grant one cycle after the
                                                         request keep the hand-over short. The first
                                                         advance may come at most the read bound of the
                                                         Snapshots section less the six free cycles (plus
                                                         four cycles of divider phase) later than without
                                                         reads. A read that ends within the hand-over is
                                                         not visible at the ports, so a bound shorter than
                                                         the hand-over is not checked. Every window read
                                                         keeps its one wait state and shows the snapshot,
                                                         zero once the store is emptied, then the snapshot
                                                         taken anew. Signatures, snapshots, loads and fail
                                                         records against the uninterrupted run.
``lbist_keyon_full``      ``test-lbist-keyon-full``      Eight partitions at ``CHAIN_LEN`` 256 and 240
                                                         MHz shift, 8 to 20 patterns, four domains in an
                                                         order other than the numbering with one to four
                                                         pulses at 480 MHz, a snapshot every 2 to 4
                                                         patterns and a reload every one or two snapshot
                                                         intervals, so that a reload and a snapshot fall
                                                         on the same pattern. Loads, captures, pulses,
                                                         snapshots, checkpoints and signatures against the
                                                         model and the division. Its PASS line gives the
                                                         shift cycles per pattern.
``clock_race``            ``test-top-clock-race``        Aborts in the clock hand-over, each followed at
                                                         once by a start that is retried while
                                                         ``START_REFUSED`` is set: one to three stream
                                                         sessions aborted in a row by ``CMD.ABORT``, and
                                                         one or two LBIST runs ended in a row by
                                                         ``CMD.ABORT`` or by a revocation, with the next
                                                         grant in the cycle after the request. All
                                                         functional clocks at 480 MHz, then at 50 MHz.
                                                         Every following session passes against the
                                                         model, and at least one software abort and one
                                                         revocation must fall after a functional edge was
                                                         held back and before test mode rose.
``clock_stop``            ``test-top-clock-stop``        One domain's clock stopped mid-shift and on its
                                                         first capture pulse, in stream and LBIST mode,
                                                         held high on odd seeds and low on even ones, with
                                                         ``RUN_WATCHDOG`` at 0. Result INCOMPL with cause
                                                         CAPTURE_CLOCK and ``ERROR.FUNC_CLOCK``, test mode
                                                         high for at least ``CAPTURE_CLOCK_LIMIT`` core
                                                         cycles after the window opened, the other domains
                                                         back within 64 core cycles of the latest abort
                                                         edge that the limit allows (three shift cycles to
                                                         the start of slot 0 and four core cycles for its
                                                         synchronizer), no pulse of the stopped domain
                                                         while stopped, and a following session that passes
                                                         once the clock runs again.
``clock_double``          ``test-top-clock-double``      A 50 MHz domain with two pulses in slot 0 or 1,
                                                         the others at 480 MHz. Six software aborts in
                                                         stream mode and six revocations in LBIST mode,
                                                         one drawn in each sixth of the range from 29
                                                         core cycles (three functional periods) before
                                                         to 6 after the first pulse of the pair, so that
                                                         some withdrawals reach the pulse generator
                                                         between the two pulses. Every pulse of that
                                                         domain from the window opening on is exactly
                                                         one high phase of its clock, the functional
                                                         clocks are back within 64 core cycles of the
                                                         abort edge, the result is INCOMPL, at least one
                                                         abort edge of each kind falls between the two
                                                         pulses, and a final session passes.
``clock_reset``           ``test-top-clock-reset``       Sessions aborted in the clock hand-over, zero or
                                                         one core cycle after a functional gate of the
                                                         slow domain was seen closed, then
                                                         ``i_core_rst_n`` low for four to six core
                                                         cycles, then a new session started as soon as
                                                         the register port answers, with only the
                                                         registers written that differ from their reset
                                                         value. The start must be accepted at its first
                                                         write. The reset follows the abort edge by 0 to
                                                         5 core cycles with every functional clock at
                                                         480 MHz, and by 0 to 29 core cycles with one
                                                         domain at 50 MHz and with all four at 50 MHz,
                                                         each seed taking every second offset
                                                         (``+RESET_STEP``). LBIST runs are aborted by
                                                         ``CMD.ABORT`` and by a revocation, stream
                                                         sessions by ``CMD.ABORT``. In three more sweeps
                                                         one domain (50 MHz, or 480 MHz with 0 to 5
                                                         cycles) stops low 0 to 29 core cycles after
                                                         the take is raised (the ``CMD.START`` write of a
                                                         stream session, the grant of an LBIST run), so
                                                         that its OCC holds the take anywhere between its
                                                         input and its answer. The abort follows within a
                                                         cycle, the reset one to four cycles later, and
                                                         the clock runs again 20 to 160 core cycles after
                                                         the new start. Every following session passes
                                                         against the model, and the clock monitor sees no
                                                         pulse or low phase that no source clock
                                                         explains. Neither sweep recreates in an OCC a
                                                         take sampled before the reset followed by the
                                                         zero of the reset, the order that the heartbeat
                                                         count guards against. With a running clock the
                                                         new take comes after the internal reset hold and
                                                         the register writes, when the OCC has long
                                                         flushed, and the stopped clock stops before the
                                                         OCC samples the zero.
``clock_watchdog``        ``test-top-clock-watchdog``    One functional clock stopped low, or its
                                                         functional reset held, across a core reset. A
                                                         stream session is then programmed with the six
                                                         writes that make a valid start (``CTRL``,
                                                         ``PART_ENABLE``, ``CHAIN_LEN``, ``CAPTURE_CFG``,
                                                         ``RUN_WATCHDOG`` = 1 and ``CMD.START``), back to
                                                         back from the first cycle in which the register
                                                         port answers, with 0 to 3 idle cycles before the
                                                         start. Every domain is stopped in turn with the
                                                         others at 480 MHz and at 50 MHz, and every
                                                         domain has its reset held once. ``ERROR`` is
                                                         read from the start until the abort shows. A
                                                         stopped clock must end the session incomplete
                                                         with cause FUNC_CLOCK and without
                                                         ``ERROR.RUN_TIMEOUT``, a held reset with cause
                                                         FUNC_RESET. Scan enable and test mode must be
                                                         low, the other domains must be back on every
                                                         partition clock, and the chosen one must be back
                                                         once it runs again. The test runs on seed 1 and
                                                         reports the core edge of the FUNC_CLOCK abort
                                                         and how far the earliest watchdog expiry lies
                                                         beyond it.
``cam_clock_race``        ``test-cam-clock-race``        Camera build. LBIST runs aborted by ``CMD.ABORT``
                                                         or revoked in the hand-over, and tester sessions
                                                         started through the TAP and reset by TRST in the
                                                         hand-over, each followed at once by an LBIST run
                                                         from APB that must pass against the model, at
                                                         480 MHz and at 50 MHz.
``cam_clock_reset``       ``test-cam-clock-reset``       Camera build, as ``clock_reset``. LBIST runs
                                                         from APB, and tester sessions started through the
                                                         TAP from its reset state, are aborted by
                                                         ``CMD.ABORT`` in the hand-over. The core reset
                                                         follows the abort edge by 0 to 5 core cycles at
                                                         480 MHz and by 0 to 29 at 50 MHz (every second
                                                         offset per seed, every fourth for tester
                                                         sessions), and one sweep stops a 50 MHz domain 0
                                                         to 29 core cycles after the grant of the aborted
                                                         run. Each is followed at once by an LBIST run
                                                         from APB whose start must be accepted at its
                                                         first write and which must pass against the
                                                         model.
``lbist_weight_idle``     ``test-lbist-weight-idle``     An unweighted LBIST run of all partitions. Then,
                                                         idle with CTRL.MODE at LBIST, nonzero WEIGHT codes
                                                         are written and WEIGHT_ENABLE is set to 0xFFFF and
                                                         cleared nine times on both core-edge parities, 300
                                                         cycles apart, and a fully weighted run follows.
                                                         Both runs must match the model and the polynomial
                                                         division, and any design assertion fails the run.
``lbist_reset_load``      ``test-lbist-reset-load``      Six LBIST runs, some with a fill weight or
                                                         weighted phases, each cut by a 20-cycle core reset
                                                         after advance 1 to 6 of load 0. PREADY, tready,
                                                         egress tvalid and the safety-manager outputs must
                                                         be low from reset edge 3 or 4 and scan enable from
                                                         edge 5, a write in the first cycle after the reset
                                                         must complete, the functional clocks must be back
                                                         within 64 core cycles with test mode low, STATUS
                                                         must read idle with result NONE and the
                                                         configuration registers zero, and a following run
                                                         must match the model and the division. Any design
                                                         assertion fails the run.
``lbist_reset_width``     ``test-lbist-reset-width``     Two partitions, a first capture slot of four
                                                         pulses of a 50 MHz domain and a second slot of a
                                                         480 MHz domain. A functional reset of exactly
                                                         two periods of its own clock, starting at a
                                                         drawn phase of that clock, must abort the run
                                                         with ``FUNC_RESET``: on the 50 MHz domain in
                                                         each of its four pulses, and on the 480 MHz
                                                         domain in shift and during the 50 MHz train.
                                                         Four resets shorter than one 50 MHz period
                                                         (12.5 ns and three drawn widths) may abort the
                                                         run or let it pass, and a run that passes must
                                                         match the model in every load, capture and
                                                         signature. A full run follows.
``cam_network_reset``     ``test-cam-network-reset``     Camera build. After TRST, six LBIST runs from
                                                         APB, each ended by a core reset at a drawn
                                                         point, then a network scan without a TAP reset
                                                         that must capture both SIB update bits as zero.
                                                         The same follows with the SIBs set to 11, 10 and
                                                         01 by the host and a register read through the
                                                         TAP before the resets. After them the captured
                                                         ADDR and RDATA must still be those of that read,
                                                         and the status segment must show
                                                         ``CORE_READY`` alone. Six tester sessions started
                                                         through the TAP and ended by core resets follow.
                                                         A read through the TAP and an LBIST run checked
                                                         against the model end the test. No design
                                                         assertion may fire in the cycles between each
                                                         core reset and the shift reset that follows it.
``cam_access_reset``      ``test-cam-access-reset``      Camera build, NETWORK with SIB 1 open. A write of
                                                         PATTERN_COUNT, a read of ID and a write of
                                                         CMD.START are requested through the access
                                                         segment, and the core reset falls 0 to 24 core
                                                         cycles after the Update-DR edge for 2 to 30
                                                         cycles, at three phases of that edge in the core
                                                         period. Each point is classed as in flight or not
                                                         from BUSY captured in a run without a reset. After
                                                         16 TCK cycles BUSY, ERROR and OVERRUN must read
                                                         clear with the requested ADDR. PATTERN_COUNT must
                                                         read WDATA over APB and the TAP for an access in
                                                         flight and zero for one made before the reset, the
                                                         read must return ID, and a start must set
                                                         START_REFUSED alone.
``cam_access_late_reset`` ``test-cam-access-late-reset`` Camera build, NETWORK with SIB 1 open. A write of
                                                         PATTERN_COUNT, or a read of it after an APB write,
                                                         is requested, the host idles j = 0 to 6 TCK cycles
                                                         and scans the segment with START clear, and the
                                                         core reset falls 5 to 14 core cycles after TCK
                                                         edge j + 1 from the Update-DR edge for 4 to 30
                                                         cycles, so that the core domain is in reset before
                                                         that Capture-DR edge. Every j and fall is run
                                                         twice as a write and once as a read. Where that
                                                         scan shows BUSY, it must also show the ERROR and
                                                         RDATA of the previous access, and the access must
                                                         be performed after the reset. At least 16 TCK
                                                         cycles after the release BUSY, ERROR and OVERRUN
                                                         must read clear with the requested ADDR,
                                                         PATTERN_COUNT must read WDATA over APB after a
                                                         write, and a read must return zero. Where the scan
                                                         shows BUSY low, only those flags and a value from
                                                         before or after the reset are required.
``cam_check_abort``       ``test-cam-check-abort``       Camera build, two partitions at two channels, run
                                                         watchdog off. After a tester session ended by
                                                         CMD.ABORT, CMD.START is written with access edge A
                                                         and CMD.ABORT follows at A + 1 (through the TAP),
                                                         A + 2, A + 3 and A + 4, and TRST or
                                                         Test-Logic-Reset is placed around A. Each must end
                                                         INCOMPL with its cause and only its ERROR bit,
                                                         with STATUS.BUSY low within 4,000 core cycles, and
                                                         inside the check no functional edge may be missing
                                                         and test mode and scan enable stay low. A start
                                                         with the tester clock stopped and the first start
                                                         after a core reset are controls.
``cam_capture_phases``    ``test-cam-capture-phases``    Camera build, tester sessions of two partitions at
                                                         8 channels with every functional clock at 50 MHz,
                                                         four pulses of one domain and one pulse of
                                                         another, and ``SE_SETTLE_FALL`` at 7.
                                                         ``WINDOW_MIN`` is swept up from ``W + 1`` to the
                                                         first length at which the session completes.
                                                         Tester-clock edges are counted from the fall of
                                                         scan enable at the port, and in every window the
                                                         test takes the count of the first edge after the
                                                         fall that ends the last pulse. Every session must
                                                         complete exactly when that count is at most
                                                         ``WINDOW_MIN - 4 - SE_SETTLE_RISE`` in each of
                                                         its capture windows (Interface Specification,
                                                         Capture window). A fall at the time of an edge
                                                         may be taken at that edge or the next, so a
                                                         session whose only doubtful window falls on the
                                                         deadline edge may end either way. The first
                                                         session that completes must match the model.
                                                         With an odd window period ``L + WINDOW_MIN`` the
                                                         50 MHz pulses shift by one tester cycle from one
                                                         window to the next, so the count alternates by
                                                         one edge, and the deadline is judged in every
                                                         window rather than once per session. The first
                                                         session that completes has 30-cycle windows on
                                                         seeds 1 and 2 of ``make test-cam-capture-phases``
                                                         and on seeds 3 and 4 (``CAM_SEEDS="1 2 3 4"``).
                                                         Before it, a capture miss must have landed before
                                                         the first pulse, in each of the four pulses and
                                                         between the slots, with the phase taken at the
                                                         ports as the session cover module takes it. Every
                                                         other session of the sweep must end incomplete
                                                         with ``CAPTURE_MISS`` after load 0, with test mode,
                                                         scan enable and the scan-out pins low and the
                                                         functional clocks back within 68 core cycles of
                                                         the end of the window (64 plus 4 for the crossing
                                                         into the core domain). The tester clock then stops
                                                         on the first tester-clock edge after the second
                                                         pulse of window 1, so that the loss is seen in the
                                                         third pulse, and the clocks must be back within 81
                                                         core cycles of that edge. Both bounds allow two
                                                         functional periods more for the first pulse to
                                                         show at the port. A following session at 480 MHz
                                                         must match the model.
``cam_capture_clock``     ``test-cam-capture-clock``     Camera build. LBIST runs at 480 MHz with four
                                                         pulses in slot 0 and one to four in slot 1. One
                                                         clock stops, high on odd seeds and low on even
                                                         ones, so that the program of window 1 never
                                                         completes: the slot 0 clock during load 1, the
                                                         slot 0 clock on its third pulse, and the slot 1
                                                         clock during load 1. The aborts must land in
                                                         settle, pulse 3 and pulse 4 and end incomplete
                                                         with ``CAPTURE_CLOCK`` and ``ERROR.FUNC_CLOCK``,
                                                         no sooner than 512 core cycles after the window
                                                         opened. The other clocks must be back within 64
                                                         core cycles and two functional periods of the
                                                         latest abort edge that the limit allows, and the
                                                         stopped domain must give no pulse. After each, the
                                                         clock runs again and a following run must pass
                                                         against the model.
``cam_weight``            ``test-cam-weight``            Camera build. Three partitions, twelve patterns,
                                                         a reload every ``R`` = 2 or 3 patterns, and the
                                                         enable bits of seed entries 0 to 3 set to a, not
                                                         a, a and a, so the run switches both ways. Groups
                                                         0 to 4 of each active partition hold all five
                                                         codes. The codes and enables are written through
                                                         the TAP and read
                                                         back through the TAP and over APB, and a TAP
                                                         write of a reserved code must set the segment's
                                                         ERROR and change nothing. Every load, capture and
                                                         signature must match the model with the weights
                                                         set on its slices, odd seeds must pass and even
                                                         seeds fail on one wrong golden. The share of ones
                                                         in the observed loads of each code must lie
                                                         within 0.06 of the probability in the weight
                                                         table, an expectation taken from the
                                                         specification rather than from the model. With
                                                         ``SNAPSHOT_INTERVAL`` = 5 - ``R`` one snapshot
                                                         pattern is always weighted, and a restart from
                                                         the first such snapshot must end with the same
                                                         signatures and result and load every later
                                                         pattern as the model does.
========================= ============================== ==================================================

Coverage of review findings and corner cases
--------------------------------------------

The LBIST items of the requirements and of the design review are covered as
follows.

============================================ =====================================================
Item                                         Covering test
============================================ =====================================================
DR-2, restart with reload and mask entries   ``lbist_restart``
DR-8, grant one cycle before the timeout     ``lbist_handshake``
DR-17, checkpoints of two partitions at one  ``lbist_checkpoints``
step
Seed reload coinciding with a snapshot       ``lbist_restart`` (restart from it),
                                             ``lbist_keyon_full`` (at 256 cells), ``make
                                             test-model``
Abort written in a double pulse              ``lbist_abort`` (takes effect after the
                                             second pulse)
Stuck-at defect located by the snapshot log  ``lbist_defect``
Fail log in compression mode                 ``lbist_stream_log``
Checkpoints of eight partitions failing      ``lbist_fail_burst``
together, below the minimum spacing
Restart under back-to-back window reads      ``lbist_restart_reads``
Each functional reset alone in mid-run       ``lbist_handshake``
Functional reset of the minimum low time     ``lbist_reset_width``
Register network kept through core resets    ``cam_network_reset``
============================================ =====================================================

Weighted fill
=============

Reference model
---------------

``wjr_ref_pkg::weight_shift`` forms the scan-in bits of one advance from the
ring state. Bit ``a`` comes from ``PS_TAPS``, ``b`` and ``c`` from
``WEIGHT_B_TAPS`` and ``WEIGHT_C_TAPS``, and the code of the chain's group
selects ``a``, ``a & b``, ``a | b``, ``a & b & c`` or ``a | b | c``. With the
enable low it returns ``phase_shift``. A reserved code stops the simulation,
because the register file never stores one. The slice model holds the codes
of its partition and the 16 enable bits, and weights a load when the bit of
its seed pointer is set, so the enable follows reloads (entry
``floor(k / R) mod 16``) and restarts. The final pass keeps the weighting of
pattern ``N-1``, because no reload moves the seed pointer before it.
Compression loads never use the codes.

``make test-model`` compares the model with ``check_model.py``, which forms
``a``, ``b`` and ``c`` itself from ``doc/gen/tables.json``. The trace holds
three LBIST slices with weights (enable ``A5A5`` with a reload every two
patterns, ``0006`` with low-power fill, and ``0001`` without reloads) and the
session of three partitions with enable ``9696`` and drawn codes. Groups 0
to 4 of every weighted slice hold the five codes. The self-test restarts the
weighted session from every snapshot and requires the later results of the
uninterrupted run, and the Python check recomputes one of these restarts.
The self-test also requires ``weight_shift`` with the enable low to equal
``phase_shift`` for 200 random states and codes.

Scan-in statistics
------------------

With ``fill_enable`` set, the partition model records for every load the
bits that its chains took on the last ``L_p`` advances, which are the real
load cycles. From these the test counts the ones of every chain group and,
for every pair of neighbouring chains ``c`` and ``c+1``, the cycles in which
both take a one in the same shift cycle, with ``c`` one cycle ahead, and with
``c+1`` one cycle ahead. Loads of patterns whose seed entry has its enable
bit set are summed apart from the others. A group count must lie within six
standard deviations of ``n p`` for the probability ``p`` of its code (1/2 on
plain loads), and a pair count within six standard deviations of ``n p1 p2``
(DR-30). The bound and sizes are given in the table below.

=============================== ==============================================
Item                            Value
=============================== ==============================================
Bound                           6 standard deviations of the binomial count
Weighted loads per run          64 of 128 (phases of 8 patterns, enable
                                ``AAAA`` on odd seeds and ``5555`` on even)
Cells per chain, weighted loads 4,096 to 4,608 (``L_p`` of 64 to 72)
Cells per group, weighted loads 65,536 to 73,728
Pairs of one cycle apart        4,032 or more per pair
Counts compared per run         25,040 (8 partitions, 2 load classes,
                                32 groups and 511 pairs of 3 kinds)
Chance of a false failure       below 6e-4 per run, from the exact binomial
                                tail of the least probable pair (p = 1/64),
                                about 2e-8 per count
=============================== ==============================================

A two-stage network in which the ring shift copies ``b`` of one chain into
its neighbour a cycle later gives the joint probabilities of the table
below. The distances, in standard deviations, are for 4,032 pairs of one
cycle apart.

====== ===================== ==================== ==========
Code   Joint probability     Expected             Distance
====== ===================== ==================== ==========
1/4    1/8                   1/16                 16.4
1/8    1/16                  1/64                 24.0
3/4    5/8                   9/16                 8.0
7/8    13/16                 49/64                7.0
====== ===================== ==================== ==========

Note that the statistics assume independent cells. The low-power run is not
counted, because a held advance repeats every bit.

Tests
-----

The three tests run on the central-compute testbench, on seeds 1 and 2. The
table below gives their stimulus and checks.

============================== ================================= ==================================================
Test                           Make target                       Stimulus and checks
============================== ================================= ==================================================
``lbist_weighted``             ``test-lbist-weighted``           Eight partitions, chains of 64 to 72 cells with
                                                                 every fifth chain shorter, 128 patterns, a reload
                                                                 every 8 patterns, alternating enable bits, groups
                                                                 0 to 4 of every partition holding all five codes
                                                                 and the others drawn, eight mask entries. Every
                                                                 load, capture, signature and the fail log against
                                                                 the model, the signatures through the polynomial
                                                                 division, and the scan-in statistics above. A
                                                                 second run with the same weights and low-power
                                                                 fill weight 2 to 6 is checked the same way
                                                                 without the statistics. The ``WEIGHT`` words and
                                                                 ``WEIGHT_ENABLE`` are read back after the writes.
``lbist_weighted_restart``     ``test-lbist-weighted-restart``   Partitions 0 and 7 and drawn others, chains of 40
                                                                 to 56 cells, snapshots every S = 3 to 5 patterns
                                                                 and reloads every 2S, alternating enable bits,
                                                                 checkpoints. After the uninterrupted run, a
                                                                 restart from the snapshot S patterns into the
                                                                 first weighted phase and one from the reload that
                                                                 ends that phase. Loads, snapshots, fail log and
                                                                 signatures against the model, the signatures
                                                                 through the division, and the design's MISR of
                                                                 each restart against that of the uninterrupted
                                                                 run.
``stream_weighted``            ``test-stream-weighted``          Every enable bit set and all five codes
                                                                 programmed, then two stream sessions of three
                                                                 partitions (8 channels, then 4 or 2), four
                                                                 patterns each. Loads, captures, responses and
                                                                 signatures must be those of the model, which
                                                                 does not weight compression loads.
============================== ================================= ==================================================

Results
-------

The runs below were made on the central-compute testbench built from the
present files. ``make test-model`` passed with 19 records and 2,279 checks
against the matrix model. The results of the three tests are given in the
table below.

================================= ===== ====== =========================================================
Make target                       Seed  Result Figures
================================= ===== ====== =========================================================
``test-lbist-weighted``           1     pass   Enable ``AAAA``, fill weight 2, worst count 4.51 standard
                                               deviations, 4,288 weighted cycles per chain at least
``test-lbist-weighted``           2     pass   Enable ``5555``, fill weight 4, worst count 4.59 standard
                                               deviations, 4,096 weighted cycles per chain at least
``test-lbist-weighted``           both  pass   32 signatures match the polynomial division
``test-lbist-weighted-restart``   1     pass   S = 5, R = 10, restarts from patterns 15 and 20
``test-lbist-weighted-restart``   2     pass   S = 3, R = 6, restarts from patterns 15 and 18
``test-lbist-weighted-restart``   both  pass   33 signatures match the polynomial division
``test-stream-weighted``          1, 2  pass   8 and 4 channels on both seeds
================================= ===== ====== =========================================================

Each test was also run on seed 1 against a copy of the model, outside the
repository, that carried one deliberate test bug. These faults were never
part of the model. The outcomes are given in the table below.

=============================================== ================================= =======================
Deliberate fault in the copy                    Test                              Outcome
=============================================== ================================= =======================
Codes ignored, every chain takes ``a``          ``test-lbist-weighted``           fail, 2,072 of 13,430
                                                                                  checks
Enable of entry 0 used for the whole run        ``test-lbist-weighted``           fail, 2,072 of 13,430
                                                                                  checks
Plain fill after a restart until the next       ``test-lbist-weighted-restart``   fail, 71 of 2,998
reload                                                                            checks
Compression loads weighted with code 1          ``test-stream-weighted``          fail, 78 of 209 checks
Shifted-copy weight tables in the RTL and the   ``test-lbist-weighted``           fail, 8 of 13,430
model (the row of chain x+1 is that of chain x                                    checks
moved by one stage)
=============================================== ================================= =======================

On seed 1 the enable of entry 0 is clear, so the second fault leaves every
load plain, as the first does. With the shifted-copy tables every load,
capture and signature still matched the model, because both read the same
tables, and only the scan-in statistics failed, in every partition. The
worst pair of two 1/4 chains lay 18.7 standard deviations from its
expectation and the worst count 32.1.

Tests against broken copies
---------------------------

Each weighted-fill test was also run against copies of the tracked tree in
which one small edit breaks the part of the feature that the test covers.
These are deliberate test bugs, applied to copies outside the repository,
and none of them is a switch in the design. Each copy was built on its own,
and only the named test was run in it with ``make -j2``, on the seeds of its
make target. A build error or a wall-clock time-out would have counted as no
result. The copies for ``test-top-weight-regs`` and ``test-cam-weight`` were
compiled without C++ optimization (``OPT_FAST``, ``OPT_SLOW`` and
``OPT_GLOBAL`` set to ``-O0``) to shorten the build, which changes only the
speed of the simulation. The edits and outcomes are given in the table
below.

.. list-table::
   :header-rows: 1
   :widths: 14 40 16 30

   * - Copy
     - Edit
     - Test
     - Outcome
   * - No weighting
     - ``rtl/top/wjr_lbist_core.sv``, old ``assign weight_on  = (cfg.mode ==
       MODE_LBIST) & cfg.weight_enable[seed_ptr];``, new ``assign weight_on  =
       1'b0;``
     - ``test-lbist-weighted``
     - Fail on seeds 1 and 2, 2,080 of 13,430 checks each (loads, captures,
       signatures, result and the one-density counts, worst 311.7 standard
       deviations). No assertion.
   * - Neighbour ``b``
     - ``rtl/pkg/wjr_lbist_tables_pkg.sv`` and ``doc/gen/tables.json``, row
       ``x`` of ``WEIGHT_B_TAPS`` replaced by row ``x+1`` of ``PS_TAPS`` (row
       511 by row 0), so ``b`` of chain ``x`` is ``a`` of chain ``x+1``. Row
       0, for example, old ``'{20, 35, 48}``, new ``'{5, 59, 62}``.
     - ``test-lbist-weighted``
     - Fail on seeds 1 and 2, 8 of 13,430 checks each, one pair count per
       partition (pairs in the same shift cycle, worst 26.6 and 25.8 standard
       deviations). Every load, capture and signature matched the model, which
       reads the same table. No assertion.
   * - Neighbour ``b``
     - As above.
     - ``test-slice-tables``
     - Fail, 512 function pairs closer than 256 cycles (``a[x+1]`` and
       ``b[x]`` 0 cycles apart).
   * - Codes 1 and 2 swapped
     - ``rtl/slice/wjr_weight_fill.sv``, two lines. Old ``WEIGHT_QUARTER:
       select_nxt[group][SEL_AND_B] = 1'b1;``, new ``... [SEL_OR_B] ...``, and
       old ``WEIGHT_THREE_QUARTER: select_nxt[group][SEL_OR_B] = 1'b1;``, new
       ``... [SEL_AND_B] ...``.
     - ``test-lbist-weighted``
     - Fail on seeds 1 and 2, 2,080 of 13,430 checks each (loads, captures,
       signatures, result and one-density counts, worst 315.6 standard
       deviations). No assertion.
   * - Enable of entry 0 after a restart
     - ``rtl/top/wjr_lbist_core.sv``, old ``cfg.weight_enable[seed_ptr]``, new
       ``cfg.weight_enable[seq_restart ? '0 : seed_ptr]`` in the ``weight_on``
       line.
     - ``test-lbist-weighted-restart``
     - Fail on seeds 1 and 2. The uninterrupted run passed, and both restarts
       failed on loads, captures, snapshots, fail records, signatures and
       result, 268 of 2,998 checks on seed 1 and 270 of 2,806 on seed 2. No
       assertion.
   * - Weights in compression mode
     - ``rtl/top/wjr_lbist_core.sv``, old ``assign weight_on  = (cfg.mode ==
       MODE_LBIST) & cfg.weight_enable[seed_ptr];``, new ``assign weight_on  =
       cfg.weight_enable[seed_ptr];``
     - ``test-stream-weighted``
     - Fail on seeds 1 and 2 through the slice assertion
       ``a_no_weight_with_channels``, which stopped each run at the error
       limit of 1,000. The same binary run again with the limit raised failed
       78 of 209 checks of the test on both seeds (loads, captures,
       responses and signatures).
   * - Reserved check on the write data
     - ``rtl/ctrl/wjr_reg_access.sv``, old ``reserved_r  <=
       weight_refused(i_apb_paddr, setup_merged);``, new ``reserved_r  <=
       weight_refused(i_apb_paddr, i_apb_pwdata);``
     - ``test-top-weight-regs``
     - Fail on seeds 1 and 2. The DR-31 write of byte 0 completed without
       ``PSLVERR`` and stored code 101, then random partial writes were
       refused for codes in lanes whose strobe was low. The register-file
       assertion ``a_weight_legal`` followed and stopped seed 1 at the error
       limit, and seed 2 ended with 27 of 761 checks failed.
   * - Locked write stored
     - ``rtl/ctrl/wjr_reg_access.sv``, old ``assign apb_write_fire =
       access_done & write_r & ~access_error;``, new ``assign apb_write_fire =
       access_done & write_r & (~access_error | (locked_write &
       is_weight(addr_r) & ~reserved_r));``, so a locked ``WEIGHT`` write
       still gives ``PSLVERR`` and ``LOCKED_WRITE`` but is stored.
     - ``test-top-weight-regs``
     - Fail on seeds 1 and 2, 2 of 761 checks each (the read-back of the word
       during and after the session) and the register-file assertion
       ``a_locked_stable``. The signatures of the unweighted run still
       matched.
   * - First write after a core reset lost
     - ``rtl/ctrl/wjr_regfile.sv``, the configuration flops take a reset
       delayed by one cycle. Old ``if (!i_rst_n) begin`` in the
       configuration-write block, new ``if (!cfg_rst_n_r) begin``, with
       ``logic cfg_rst_n_r;`` and ``always_ff @(posedge i_clk) cfg_rst_n_r <=
       i_rst_n;`` added above it.
     - ``test-top-weight-regs``
     - Fail on seeds 1 and 2, 2 of 761 checks each. The ``WEIGHT`` word and
       ``WEIGHT_ENABLE`` written in the first cycle after a core reset read
       zero. No assertion.
   * - TAP writes to ``WEIGHT`` dropped
     - ``rtl/ctrl/wjr_reg_access.sv``, old ``assign o_wr_fire        =
       apb_write_fire | (tap_go & tap_write_r & ~tap_error);``, new ``assign
       o_wr_fire        = apb_write_fire | (tap_go & tap_write_r & ~tap_error
       & ~is_weight(tap_addr_r));``
     - ``test-cam-weight``
     - Fail on seeds 1 and 2, 59 of 309 checks on seed 1 and 104 of 315 on
       seed 2. Every nonzero ``WEIGHT`` word read zero through the TAP and
       over APB, and the weighted loads, captures, signatures, result and
       code densities differed from the model. No assertion.
   * - Code 3 decoded as code 1
     - ``rtl/slice/wjr_weight_fill.sv``, old ``WEIGHT_EIGHTH:
       select_nxt[group][SEL_AND_BC] = 1'b1;``, new ``WEIGHT_EIGHTH:
       select_nxt[group][SEL_AND_B] = 1'b1;``
     - ``test-slice``
     - Fail. ``test-slice-tables`` and ``test-slice-lint`` passed and
       ``test-slice-512`` failed 2,149 of 51,654 checks. Make stopped there,
       and ``test-slice-128`` run on its own failed 1,994 of 51,635. The first
       20 errors of each, which the testbench prints, are weighted scan-in
       bits of code-3 chains against the model.

The neighbour-``b`` copy passes every comparison with the model in
``test-lbist-weighted``, because the model and the RTL read the same
constant table, and only the pair counts of the scan-in statistics catch it.
``make test-slice-tables`` catches the same table before any simulation.
The copy that weights compression loads is caught first by a design
assertion of the partition slice, and the raised error limit shows that the
checks of ``test-stream-weighted`` catch it as well. In the locked-write copy
the signatures of the session still match, because that run is unweighted
and a code acts only through its enable bit. The read-back of the word
during the session is the check of ``test-top-weight-regs`` that catches
this fault. No test passed on its broken copy.

Stream mode
===========

The stream-mode tests run on the top-level testbench binary with every
active partition streaming through the ingress and egress ports. They share
one session model, ``wjr_tb_stream_set`` of the prediction package, which
holds the stimulus, pattern masks, X sources, chain lengths and capture
program of a set and predicts from the reference model every load, capture,
response packet and signature of every active partition. Partitions with
``L_p`` below ``L`` are predicted with their pad cycles, so a set of unequal
chains checks padding bit for bit.

Each seed draws its own set. The chain lengths (``L_p`` from 180 to 256 with
one partition at each end, and about one chain in five shorter inside each
partition), the stimulus, the pattern masks, the X source cells, the domain
order of the capture program, the valid pattern of the DMA source and the
ready pattern of the sink all come from generators seeded by ``+SEED``.

Monitors
--------

Two monitors check every top-level test of the central-compute testbench,
including the LBIST tests, and their errors fail the test. Both learn the
configuration from completed register writes and accepted ingress headers,
so a test does not set them up.

===================== =========================================================
Monitor               Check
===================== =========================================================
``wjr_tb_x_mon``      On every advance of an active partition, the unknown
                      flags of the bits leaving the chains (the partition
                      models' shadow bits) are masked with ``STATIC_MASK[p]``
                      and the pattern mask of the response being unloaded, the
                      packet mask in stream mode and the mask table in LBIST
                      and tester mode. An unknown bit at an unmasked compactor
                      input, and therefore at a compactor output, a folded
                      output or a MISR input, is an error. Observation steps
                      at or beyond ``L_p`` and the first load of a session are
                      not observed, as the specification states.
``wjr_tb_clk_mon``    Every capture window that closes must hold exactly the
                      pulses of ``CAPTURE_CFG`` in every domain, and every
                      pulse has the width of its source clock. No rising
                      edge of any ``o_part_clk[p][d]`` falls within one
                      core period before or after a change of
                      ``o_scan_en[p]``. A test that stops a functional
                      clock high names the held phase, whose pulse lasts
                      until the clock runs again.
===================== =========================================================

The option ``+UNMASK_X`` of ``stream_xmask`` clears one pattern-mask bit of
an all-X group in one packet after the prediction is made. It is a check of
the X monitor, which must then fail the run.

Tests
-----

The tests below use functional clocks of 480 MHz, ``W`` = 8, a capture
program of the four domains with two pulses each, 60% source valid and a
random sink, unless the table says otherwise. Every test that ends a session
normally checks every cell of every load and capture, every response packet
word for word in order and exactly once, ``MISR[p]`` of every active
partition, that every active partition shifted the same number of times,
and that no inactive partition was clocked.

========================== ======================================================
Test                       Stimulus and checks
========================== ======================================================
``stream_eight``           Eight partitions of unequal chains, eight channels, ten
                           patterns with masks, 240 MHz shift, sink ready 85% with
                           long stalls of 20 to 200 cycles. ``+CHANNELS`` and
                           ``+SHIFT_DIV`` select 4 or 2 channels and 120 or
                           60 MHz. At 240 MHz every pattern must reach 94% shift
                           efficiency.
``stream_reorder``         One group of partitions sends each pattern one pattern
                           ahead of the others (A0 A1 B0 A2 B1 and so on), the
                           furthest that the packet order allows.
``stream_mask_queue``      Partitions 0 and 1 hold patterns 0 and 1. Once load 1
                           runs, the DMA sends P0 pattern 2, P0 pattern 3 and
                           then P1 pattern 2, so P0 holds four masks.
``stream_dry_last``        One partition's packet of pattern 4 is held back until
                           every partition has made ``L-1`` advances of load 3.
                           Every partition must wait at the last advance.
``stream_egress_full``     The sink is held off until the session has stopped on
                           full egress FIFOs, then released.
``stream_empty_start``     The session starts with every ingress FIFO empty and
                           must wait 1,500 core cycles without an advance.
``stream_drain_end``       The sink stops when the final pass starts and stays
                           off 3,000 core cycles after it. The session must stay
                           busy and then deliver every response.
``stream_xmask``           An all-X group under the static mask, an all-X group
                           under every pattern mask only, a group whose X sources
                           appear only in the patterns whose mask covers it, and
                           an X only in the last pattern's response, masked by
                           the last packet.
``stream_proto``           ``+CODE`` selects protocol error 1 to 7, sent after
                           window 1 with the rest of the set behind it. The
                           session must read incomplete with cause PROTOCOL and
                           the code in ``PROTO_INFO``, scan enable and test mode
                           must be low, the ingress must take every remaining
                           beat, every egress packet must end with ``tlast`` at
                           its length with each word expected or zero, the
                           functional clocks must run, and a following session
                           must pass bit for bit.
``stream_abort_shift``     ``CMD.ABORT`` at a random advance of load 2. The
                           functional clock of every active partition must be
                           back within 64 core cycles of the abort edge, with the
                           checks of ``stream_proto`` after it.
``stream_abort_pulse``     ``CMD.ABORT`` right after the first of the two pulses
                           of a randomly chosen slot, with functional clocks of
                           100 MHz so that the write lands inside the pair. The
                           checks of ``stream_abort_shift`` apply, and the pulse
                           monitor rejects a shortened pulse.
``stream_abort_discard``   An abort in window 2 with the sink held off, then an
                           abort in window 3 with the sink ready 30% of cycles.
                           Packets that leave plus the growth of
                           ``EGRESS_DISCARDED`` must equal the completed
                           responses.
``stream_reset_core``      Core reset of 12 cycles at a random advance of load 2.
                           The ports must be closed, the clocks back within 64
                           core cycles, the registers at their reset values, and
                           an APB read and an ingress beat offered in the first
                           cycle after the reset must complete within 16 cycles.
``stream_reset_func``      Each functional-domain reset alone, first outside a
                           session (the domain keeps its clock), then in a session
                           during shift (domains 0 and 2) or in a capture window
                           (domains 1 and 3). The session must abort with cause
                           FUNC_RESET and an APB read and an ingress beat must be
                           served at once after the reset.
``stream_func_clock_stop`` A stopped functional clock at the hand-over (cause
                           FUNC_CLOCK), and a clock stopped in the final pass so
                           that the return cannot finish (result INCOMPL and
                           ``ERROR.FUNC_CLOCK``). After each, the clock runs
                           again and a following session passes.
``stream_proto_phases``    Two partitions (``L`` = 32 and 16 to 32), four
                           patterns, source always valid and sink always
                           ready, and a capture program whose first slot gives
                           four pulses of a 50 MHz domain. Protocol errors of
                           codes 1, 3, 4 and 5 in turn are sent right after
                           ``CMD.START`` and 0 to 111 core cycles after window 1
                           opens in steps of three, and code 6 is sent twice
                           after the final pass with the sink held off. Each
                           session must end as in ``stream_proto`` and match the
                           model in every load and capture that it completed.
                           The phase in which each abort lands is taken at the
                           partition ports as the coverage model takes it, and
                           every phase from the hand-over to the clear must get
                           at least one abort.
``stream_timeout_phases``  The setup of ``stream_proto_phases`` with
                           ``RUN_WATCHDOG`` = 1. Patterns 0 and 1 are sent at the
                           start and pattern 2 is sent 0 to 150 core cycles ahead
                           of the expiry in steps of three, so that window 1
                           moves across it. A last session sends the whole set
                           with the sink held off and ``RUN_WATCHDOG`` = 2. Each
                           session must read incomplete with cause
                           ``RUN_TIMEOUT``, test mode must stay high for the
                           watchdog time, and the functional clocks must be back
                           within 64 core cycles of the earliest expiry, taken
                           as ``RUN_WATCHDOG`` x 1024 core cycles less two after
                           the start write. Every phase but the hand-over must
                           get an abort.
``stream_egress_step``     One partition with ``L`` = 60 to 67, 20 patterns and
                           the source always valid. The sink is held off until
                           the session stops, then takes one beat at a time
                           until the stop falls on the last advance of a load
                           that a capture follows. At least one length must
                           stop there, and every session must then complete.
                           On seed 1 a stop inside a load
                           fell three advances after an advance that completed a
                           response word (advances 8, 16 and so on at 8
                           channels), and a word completed by the last
                           observation step of a load stopped the next load at
                           its advance 1, so only ``L`` = 60 stopped at the last
                           advance. ``stream_egress_last`` fills the FIFO once
                           from empty and never stops there.
``stream_abort_egress``    Fifteen sessions of three to five partitions (L_p =
                           20, N = 6, source valid 80%, sink ready about 10%),
                           each aborted while beat 0 to 4 of a response packet is
                           offered, and every third run stops the sink after that
                           packet's tlast. The offered packet must complete
                           through tlast with tvalid never rising after it, no
                           advance may come after the edge that follows the abort
                           edge, the result must be INCOMPL with cause SW_ABORT
                           and BUSY must fall, also with the sink stopped. Every
                           packet that left carries its exact header and each
                           payload word is the expected one or zero, and
                           EGRESS_DISCARDED must lie within the bounds taken from
                           the partition models. At least one run must have a
                           later packet complete when the abort comes.
``stream_ingress_stall``   Partition 0 alone at 4 channels (W = 0, L_0 = 23,
                           valid every cycle, sink always ready), then 2 and 8
                           channels, a warm-up, and three to four partitions with
                           random valid and ready. Cycles with tvalid high and
                           tready low are counted by beat position. No payload
                           beat may stall, header stalls must occur in the
                           directed session, and every response must match the
                           model.
``stream_abort_last``      Partitions 2, 6 and 7 (L_p = 8, 14 and 17) at 120 MHz,
                           then three drawn sets of two to four partitions (L_p
                           = 5 to 32) at 240, 60 and 120 MHz, each with N = 4,
                           source valid 80% and sink ready about 10%.
                           ``CMD.ABORT`` is written with its access edge on each
                           core edge of the three shift cycles that end with the
                           last advance of a chosen response, as predicted from
                           an advance three earlier. The rising edges at every
                           partition clock input with scan enable high give the
                           complete responses (response ``k`` of ``p`` needs
                           ``(k+1)*L + L_p`` of them). They must agree across
                           partitions and domains and with the edges that the
                           models shifted on, apart from a last pulse at which
                           test mode falls. No packet may leave for an incomplete
                           response, packets that left before the abort must
                           match the model word for word, and EGRESS_DISCARDED
                           must grow by exactly the complete responses less the
                           header beats 0 that appeared. At least one abort must
                           fall on the shift edge of the chosen last advance and
                           at least one must leave the response short of that
                           advance only. A shift pulse still high after the
                           abort edge may end early when the divider stops, but
                           must last at least one core period, because the
                           specification gives no width for it and does not
                           order the fall of test mode against it.
========================== ======================================================

Targets
-------

Every stream target runs its test once per seed as its own job, through the
``sim_test`` macro, on seeds 1 and 2 (``TOP_STREAM_SEEDS``) unless noted.
``make test-top-stream-all`` runs them side by side.

================================ ===============================================
Target                           Run
================================ ===============================================
``test-top-stream``              ``stream_single``, seeds 1 to 4
``test-top-stream-eight``        ``stream_eight``, seeds 1 to 4
``test-top-stream-eight-c4``     ``stream_eight +CHANNELS=4``
``test-top-stream-eight-c2``     ``stream_eight +CHANNELS=2``
``test-top-stream-eight-s120``   ``stream_eight +SHIFT_DIV=1``
``test-top-stream-eight-s60``    ``stream_eight +SHIFT_DIV=2``
``test-top-stream-<name>``       ``stream_<name>`` of the directed tests above
                                 (seed 1 only for ``proto-phases``,
                                 ``timeout-phases``, ``egress-last`` and
                                 ``egress-step``)
``test-top-stream-proto<n>``     ``stream_proto +CODE=<n>`` for codes 1 to 7
================================ ===============================================

Design-review findings
----------------------

The stream tests cover the findings of the design review below.

======= ====================================== ================================
ID      Case                                   Covering test
======= ====================================== ================================
DR-1    Advance-enable stall, empty ingress    ``stream_dry_last``,
        FIFOs at the start, full egress FIFOs  ``stream_empty_start``,
                                               ``stream_egress_full``
DR-3    X in the last pattern's response,      ``stream_xmask``,
        masked by its own packet               ``stream_single``
DR-4    Session warm-up, every bit of pattern  Every stream test (load check
        0 and of the last pattern              of every pattern)
DR-5    Observation one advance behind, first  Every stream test (response
        and last bit of every response         packets word for word, MISR)
DR-7    Protocol error and restart, clear      ``stream_proto`` (codes 1 to 7),
        step                                   ``stream_abort_shift``
DR-12   Mask queue of four entries             ``stream_mask_queue``
DR-14   Functional reset during shift          ``stream_reset_func``
DR-16   Clear step against a half-sent egress  ``stream_abort_discard``,
        packet                                 ``stream_drain_end``
======= ====================================== ================================

Measured results
----------------

The shift efficiency of the eight-partition test is given below. It is
measured on every pattern from the first advance of one load to the first
advance of the next, with ``L`` = 256, four domains in programmed order with
two pulses each at 480 MHz, 60% source valid and a sink with long stalls.
The figure is the worst pattern over the seeds of the target.

==================================== ============ ================ ================================
Configuration                        Target       Measured         Make target
==================================== ============ ================ ================================
Eight partitions, 8 channels,        at most 272  269 to 270       ``test-top-stream-eight``
240 MHz shift                        (94%)        (94.8%)
Eight partitions, 4 channels,        at most 272  269 (95.2%)      ``test-top-stream-eight-c4``
240 MHz shift                        (94%)
Eight partitions, 2 channels,        at most 272  269 (95.2%)      ``test-top-stream-eight-c2``
240 MHz shift                        (94%)
Eight partitions, 8 channels,        none         266 (96.2%)      ``test-top-stream-eight-s120``
120 MHz shift
Eight partitions, 8 channels,        none         265 (96.6%)      ``test-top-stream-eight-s60``
60 MHz shift
==================================== ============ ================ ================================

At 120 and 60 MHz shift the capture window takes fewer shift cycles, because
the functional pulses and their synchronizers run at the same absolute rate.

Open failures
-------------

None. ``stream_reset_core`` reads ``ERROR`` two edges after the beats that
it offers right after the core reset, as the specification states, and
passes.

Expected-response compare
=========================

The compare tests run on the top-level testbench binary with every active
partition in a compare session. They share ``wjr_tb_compare_set``, which
extends the stream set of the prediction package. From one set of stimulus,
pattern masks, X sources and chain lengths it predicts the good device, whose
folded and masked compactor output of every observation step is the expected
response, and builds the pattern packets in the order in which the partition
consumes them and the unload packets. Stuck-at cells that a test adds to a
partition model are defects of the device. The set predicts the device with
them (loads, captures and signatures) and, through ``wjr_ref_compare`` of the
reference model, every mismatch with its partition, pattern, step and
difference, ordered by pattern, step and partition as the log takes them,
and the first mismatch and count of every partition.

The tests send the packets of each pattern for every active partition in an
order drawn per pattern, then the unload packets in a drawn order and the
end-of-set packet. The DMA source keeps the header of every packet it
delivered, and every compare test checks that the delivered order is the
strict order of a compare session. A packet can be held at the head of the
source's queue, with everything behind it, until the test releases it.

Checks
------

Every compare test that ends a session normally makes the checks below.

=========================== ====================================================
Check                       Method
=========================== ====================================================
Result                      ``STATUS`` reads done with ``PASS`` when the model
                            predicts no mismatch and ``FAIL`` otherwise.
                            ``RESULT`` holds the pass and fail bit of every
                            active partition, and the four words of
                            ``CMP_STATUS[p]`` of all eight partitions equal the
                            model's first mismatch, FOUND, count and zero.
Fail log                    ``FAIL_COUNT + FAIL_LOST`` equals the model's
                            mismatches. Where the mismatches of a partition are
                            at least 16 observation steps apart, every one must
                            be in the log in the model's order, word for word,
                            with ``FAIL_LOST`` zero. Otherwise the log holds
                            the first 64 or all, every stored record is a
                            mismatch of the model with its difference, in log
                            order, and record 0 is the first mismatch of the
                            session. The record above ``FAIL_COUNT`` reads zero.
Sticky registers            ``ERROR`` reads zero, or ``FAIL_OVERFLOW`` alone
                            when records were lost. ``EVENT`` reads DONE, and
                            FAIL when a record was stored. ``INGRESS_DROPPED``
                            and ``EGRESS_DISCARDED`` read zero.
Idle egress                 ``o_m_axis_tvalid`` is never high from the start
                            write to the end of the session, and the sink
                            receives nothing.
Stimulus and signatures     Every load and capture cell by cell, the windows,
                            ``MISR[p]``, lockstep and the inactive partitions,
                            as in the stream tests. The captures and signatures
                            are those of the device with its defects.
=========================== ====================================================

Tests
-----

The tests below use eight partitions, functional clocks of 480 MHz, a
capture program of the four domains with two pulses each in an order drawn
per seed, 240 MHz shift and 60% source valid, unless the table says
otherwise. Each partition holds X sources in a statically masked group and
in a group that the mask of every pattern in which they appear covers, so
the expected response is known.

========================== ======================================================
Test                       Stimulus and checks
========================== ======================================================
``compare_session``        Six patterns, ``L_p`` from 180 to 256 with about one
                           chain in five shorter, ``W`` = 8. ``+CHANNELS``
                           selects 8, 4 or 2 channels. The good device must
                           pass. With ``+LATE_UNLOAD`` the unload packets are
                           held until window ``N-1`` has been open for 400 core
                           cycles, and the final pass must not have advanced by
                           then. ``+FLIP_EXPECTED`` inverts one expected bit in
                           one packet after the prediction. It is a check of
                           the checks, which must then fail the run.
``compare_defect``         Two sessions of six patterns at 8 channels. In the
                           first, one stuck-at cell of a drawn partition, drawn
                           until the model gives it 2 to 48 mismatches at least
                           16 observation steps apart, so every record is
                           logged. In the second, every cell of the chains of
                           four groups of a partition with ``L_p`` = 256 is
                           stuck at a level of its own, which mismatches in
                           nearly every observation step, the last step of the
                           final pass among them, and the log overflows. Only
                           the defective partition may fail.
``compare_last``           Five patterns at 8 channels. Three partitions (the
                           longest at 256 cells, the shortest at 180 and one
                           drawn) each get a stuck-at cell in the last cell of
                           a chain of length ``L_p``. Its group is masked in
                           every pattern but the last and its level is the
                           opposite of the good capture, so the model predicts
                           one mismatch in observation step ``L_p - 1`` of the
                           final pass. Each of the three must read fail with
                           its record and first mismatch, and the others pass.
``compare_eff``            Six patterns, every ``L_p`` 256. ``+CHANNELS``,
                           ``+SHIFT_DIV`` and ``+WARMUP`` select the case. At
                           4 channels ``W`` = 8, which gives the 35 beats per
                           packet of the specification's case with ``W`` = 16
                           and leaves the window its capture time, and every
                           pattern must reach 94%. At 8 channels ``W`` = 16. At
                           240 MHz the mean over the patterns is reported
                           beside the predicted 56.5% and must lie within
                           three points of it, between 53.5% and 59.5%. The
                           three points allow for the random valid pattern of
                           the DMA over five patterns (about 4.5 standard
                           deviations of the mean), so a sequencer that loses
                           shift cycles of its own while the DMA is the limit
                           still fails. At
                           120 MHz no load and no final pass may stall on
                           stimulus, that is every one must give its ``L``
                           advances in ``L`` consecutive shift cycles.
========================== ======================================================

Targets
-------

Every compare target runs its test once per seed on seeds 1 and 2
(``TOP_COMPARE_SEEDS``) unless noted. ``make test-top-compare-all`` runs
them side by side.

================================ ===============================================
Target                           Run
================================ ===============================================
``test-top-compare-c8``          ``compare_session +CHANNELS=8``
``test-top-compare-c4``          ``compare_session +CHANNELS=4 +LATE_UNLOAD``
``test-top-compare-c2``          ``compare_session +CHANNELS=2``
``test-top-compare-defect``      ``compare_defect``
``test-top-compare-last``        ``compare_last``
``test-top-compare-eff``         ``compare_eff +CHANNELS=4``, seed 1
``test-top-compare-eff-c8``      ``compare_eff +CHANNELS=8``, seed 1
``test-top-compare-eff-s120``    ``compare_eff +CHANNELS=8 +SHIFT_DIV=1``,
                                 seed 1
================================ ===============================================

Design-review findings
----------------------

The compare tests cover the findings of the design review below.

======= ====================================== ================================
ID      Case                                   Covering test
======= ====================================== ================================
DR-28   A compare session in the strict order  Every compare test (the order
        completes                              is checked at the source)
DR-29   Defect in the last cycle of the final  ``compare_last``
        unload pass in three partitions
DR-32   Efficiency at 8 channels reported      ``compare_eff``
        beside 56.5%, the stream target at
        4 channels
======= ====================================== ================================

Measured results
----------------

The shift cycles per pattern are measured as in the stream tests, from the
first advance of one load to the first advance of the next, over the five
spans of six patterns on seed 1. The figures are given in the table below,
and every check of the runs passed.

=================================== ============ ===================== ==============================
Configuration                       Target       Measured              Make target
=================================== ============ ===================== ==============================
4 channels, ``W`` = 8, 240 MHz      at most 272  271 (94.5%)           ``test-top-compare-eff``
shift                               (94%)
8 channels, ``W`` = 16, 240 MHz     none,        429 to 469, mean      ``test-top-compare-eff-c8``
shift                               predicted    450.8 (mean 56.8%,
                                    56.5%        worst 54.6%)
8 channels, ``W`` = 16, 120 MHz     no stall     273 (93.8%), no load  ``test-top-compare-eff-s120``
shift                                            stalled
8 channels, ``W`` = 8, unequal      none         355 to 406            ``test-top-compare-c8``
chains, 240 MHz shift
4 and 2 channels, ``W`` = 8,        none         271 (94.5%)           ``test-top-compare-c4``,
unequal chains, 240 MHz shift                                          ``test-top-compare-c2``
=================================== ============ ===================== ==============================

At 120 MHz a pattern takes 273 shift cycles because the window holds the 16
warm-up advances after its first cycle. At 8 channels and 240 MHz five of
the seven loads, counting the final pass, stalled on stimulus, as the DMA
rate predicts. The dense defect of ``compare_defect`` mismatched in 1,323 of
1,332 observation steps on seed 1 and in 1,157 of 1,164 on seed 2, and the
log kept the first 64 records that reached it.

Tests against broken copies
---------------------------

Each compare target was also run against a copy of the tracked tree in
which one small edit of the RTL breaks the part of the compare that the
target covers. These are deliberate test bugs, applied to copies outside the
repository, and none of them is a switch in the design. Each copy was built
once, with its C++ compiled at ``-O0`` (``OPT_FAST``, ``OPT_SLOW`` and
``OPT_GLOBAL``) to shorten the build, which changes only the speed of the
simulation, and only the named targets were run in it on the seeds of their
make targets. A build error or a wall-clock time-out would have counted as
no result, and none occurred. An intact copy built the same way passed every
target first. The copies were taken before the group queue of the fail
collector became a module of its own, which no edit touches, and before the
three test changes given after the table. The edits and outcomes are given
in the table below.

.. list-table::
   :header-rows: 1
   :widths: 14 40 16 30

   * - Copy
     - Edit
     - Test
     - Outcome
   * - Strict order not counted
     - ``rtl/stream/wjr_stream_ingress.sv``, old ``round_nxt = round_r |
       part_onehot;``, new ``round_nxt = round_r;``, so the set of
       partitions whose packet of the current pattern was accepted never
       grows and error 10 is never raised.
     - ``test-top-compare-order``
     - Fail on seeds 1 and 2, 43 of 268 checks each. In the case ahead from
       pattern 0 the header of the leading partition's pattern 1 was
       accepted and the session deadlocked. ``tready`` was low in 139,710
       and 139,712 core cycles after that header, the session was still busy
       20,000 core cycles later with 848 beats left in the source, ``ERROR``
       and ``PROTO_INFO`` read zero and the 32 functional clock checks
       failed. The case ahead from pattern 3 then read code 1 instead of 10,
       with ``INGRESS_DROPPED`` 1,876 against 443. No assertion (the strict
       order assertion ``a_strict_order`` reads the same set). No cycle
       watchdog.
   * - Expected bits ignored in the advance rule
     - ``rtl/seq/wjr_seq_part.sv``, old ``data_ok   = (pop_need && exp_need)
       ? i_pair_ok : (!(pop_need || exp_need) || i_stim_ok);``, new
       ``data_ok   = !pop_need || i_stim_ok;``
     - ``test-top-compare-stall``
     - Fail on seeds 1 and 2 through the sequencer assertion
       ``a_exp_pop_needs_data`` and the unpacker assertions ``a_pop_data``,
       ``a_pop_packet`` and ``a_pop_announced`` in partitions 1, 4 and 7,
       which stopped each run at the error limit of 1,000. The same binary
       run again with the limit raised failed 78 of 161 checks on both seeds.
       The final pass ran without the unload packets (5,391 partition cycles
       away from advance 0 while they were held back), advance 248 of load 4
       was never reached, the last-beat hold failed with 1,800 partition
       cycles, ``CMP_STATUS`` of all three partitions was wrong (first
       mismatch at step 0 and 248 or 249 mismatches instead of one at step 248) and
       the log held 64 records with 681 (seed 2: 680) lost, against 3
       mismatches.
   * - Compare packet only into an empty FIFO
     - ``rtl/stream/wjr_stream_ingress.sv``, old ``compare_room_r[p] <=
       room_t'(FIFO_DEPTH) - room_t'(compare_beats_r[p]) - room_t'(1);``,
       new ``compare_room_r[p] <= '0;``, so a pattern packet with expected
       bits gets credit only when its FIFO is empty and the DMA can no longer
       run ahead.
     - ``test-top-compare-eff``
     - Fail on seed 1, 1 of 178 checks. 461 to 483 shift cycles per pattern
       (worst 53.0%, mean 54.5%) against the limit of 272, and 5 of 7 loads
       stalled. No assertion.
   * - Compare packet only into an empty FIFO
     - As above.
     - ``test-top-compare-eff-c8``
     - Fail on seed 1, 1 of 178 checks. Mean efficiency 38.1% (659 to 686
       shift cycles per pattern), outside 45% to 59.5%. No assertion.
   * - Bubble after an expected pop
     - ``rtl/seq/wjr_seq_part.sv``, old ``assign o_ready = !i_active ||
       (data_ok && (!push_need || i_resp_ok));``, new ``assign o_ready =
       !i_active || (data_ok && (!push_need || i_resp_ok) && !o_exp_pop);``,
       so no advance is issued in the shift cycle after an expected pop.
     - ``test-top-compare-eff-s120``
     - Fail on seed 1, 1 of 178 checks. 6 of 7 loads stalled, with 273 to
       529 shift cycles per pattern (mean 477.8) against 273. No assertion.
   * - Bubble after an expected pop
     - As above.
     - ``test-top-compare-eff-c8``
     - Pass on seed 1 with the former bound of 45%, 178 checks, 0 failed.
       429 to 529 shift cycles per pattern, mean 509.0 (mean 50.3%, worst
       48.4%) against 450.8 (56.8%) on the intact copy, and 7 of 7 loads
       stalled. Taken again after the test changes, the copy fails on seed
       1, 1 of 179 checks (mean 50.3% outside 53.5% to 59.5%). No assertion.
   * - Expected stage of four channels
     - ``rtl/seq/wjr_seq_part.sv``, old ``expected_r <=
       COMPACT_WIDTH'(i_exp_data);``, new ``expected_r <=
       COMPACT_WIDTH'(i_exp_data[MAX_CHANNELS/2-1:0]);``, so at 8 channels
       folded outputs 7:4 are compared with zero.
     - ``test-top-compare-c8``
     - Fail on seeds 1 and 2, 76 of 241 checks each. ``STATUS`` read FAIL,
       ``RESULT`` 0xFF00, and the ``CMP_STATUS`` of every partition showed
       1,016 to 1,439 mismatches against none. ``FAIL_COUNT`` read 64 and
       ``FAIL_LOST`` 9,476 (seed 2: 9,930) against zero, and none of the 64
       records is a mismatch of the model. Loads, captures and signatures
       matched. No assertion.
   * - Pair pop shifts C bits
     - ``rtl/stream/wjr_stream_unpack.sv``, old ``current_word_r <=
       current_word_r >> (pops << chan_shift_r);``, new ``current_word_r <=
       current_word_r >> (1 << chan_shift_r);``, so a pair of expected and
       stimulus bits taken from within one word drops only ``C`` bits.
     - ``test-top-compare-c4``
     - Fail on seeds 1 and 2, 164 of 244 checks each. Loads 1 to 5 and
       their captures differed in all eight partitions (61,527 cells in load
       1 of partition 0 on seed 1, for example), and so did all eight
       signatures. ``STATUS`` read FAIL,
       ``RESULT`` 0xFF00, ``CMP_STATUS`` of all eight partitions was
       non-zero, and ``FAIL_LOST`` read 9,595 (seed 2: 9,707), with 64
       records that the model does not predict. The held unload packets were
       still waited for. No assertion.
   * - Responses pushed in a compare session
     - ``rtl/seq/wjr_seq_part.sv``, old ``push_need = observe && i_compress
       && !i_compare;``, new ``push_need = observe && i_compress;``
     - ``test-top-compare-c2``
     - Fail on seeds 1 and 2 through the sequencer assertion
       ``a_no_push_in_compare`` and the stream port assertion
       ``a_no_response_in_compare``, which stopped each run at the error
       limit of 1,000. The same binary run again with the limit raised
       failed 2 of 178 checks on both seeds. ``o_m_axis_tvalid`` was high in
       617 (seed 2: 625) core cycles of the session and the sink received 48
       packets. Result, ``CMP_STATUS``, loads, captures and signatures
       matched.
   * - No compare-result clear at start
     - ``rtl/ctrl/wjr_lbist_ctrl.sv``, old ``if (accept || (session_end &&
       ended_nxt)) begin``, new ``if (session_end && ended_nxt) begin``, so
       an accepted start no longer clears ``CMP_STATUS``.
     - ``test-top-compare-seq-modes``
     - Fail on seeds 1 and 2 through the controller assertion
       ``a_compare_only``, which stopped each run at the error limit of
       1,000. The same binary run again with the limit raised failed 11 of
       364 checks on both seeds. After the stream session that follows the
       failing 2-channel compare session, ``CMP_STATUS[4]`` to ``[7]`` still
       held the first mismatch and count of the earlier session. The third
       session passed its checks.
   * - Pattern size unchecked
     - ``rtl/stream/wjr_stream_ingress.sv``, pattern branch of the beat 0
       code, old ``end else if (beat_beats != part_pattern_beats) begin``,
       new ``end else if (1'b0) begin``
     - ``test-top-compare-proto-phases4``
     - Fail on seed 1, 117 of 266 checks. In the hand-over, the load and the
       capture window the wrongly sized pattern packet was taken without a
       protocol error (``ERROR`` without ``PROTOCOL``, ``PROTO_INFO`` zero,
       ``INGRESS_DROPPED`` zero), the session was still busy 20,000 core
       cycles later, and the functional clocks were not given back (32 clock
       checks per phase). No assertion.
   * - First pattern size unchecked
     - ``rtl/stream/wjr_stream_ingress.sv``, old ``end else if (beat_beats
       != part_pattern_beats) begin``, new ``end else if ((beat_beats !=
       part_pattern_beats) && part_started) begin``, so the size of the first
       pattern packet of a partition is never checked
     - ``test-top-compare-proto-beats-first``
     - Fail on seeds 1 and 2 through the cycle watchdog, which expired after
       250,000 core cycles (556 s and 553 s of wall time). Before it each
       seed logged 64 errors: pattern 0 with the size of a later pattern was
       taken, ``PROTO_INFO`` read zero, ``tready`` stayed low for 139,617
       (seed 2: 139,634) cycles after the faulty header with the DMA source
       still holding beats, the session stayed busy, and the writes that
       program the following session got ``PSLVERR``. No assertion.
   * - Stimulus-only size taken for a later pattern
     - ``rtl/stream/wjr_stream_ingress.sv``, old ``end else if (beat_beats
       != part_pattern_beats) begin``, new ``end else if ((beat_beats !=
       part_pattern_beats) && (beat_beats != part_beats)) begin``, so a
       compare session also takes a pattern packet of the size outside
       compare
     - ``test-top-compare-proto-beats-pattern``
     - Fail on seeds 1 and 2, 131 and 132 of 225 checks. Pattern 3 was taken
       at the size outside compare, ``PROTO_INFO`` read zero, the session
       was still busy 20,000 core cycles later, the programming of the
       following session was refused with ``PSLVERR``, and the following
       session failed its loads, fail records and ``CMP_STATUS``. Seed 2
       also fired ``a_expected_packet`` of ``u_unpack`` of partition 5 (32
       times); seed 1 fired no assertion.
   * - Unload packet taken in a stream session
     - ``rtl/stream/wjr_stream_ingress.sv``, unload branch, old ``end else
       if (!i_compare) begin``, new ``end else if (1'b0) begin``
     - ``test-top-compare-proto-phases8``
     - Fail on seed 1, 114 of 290 checks. In all three phases the unload
       packet was taken, ``a_unload_compare`` fired (once per phase), no
       protocol error was recorded, and the session was still busy 20,000
       core cycles later with test mode high and the functional clocks not
       given back.
   * - Unload packet taken in a stream session
     - As above.
     - ``test-top-compare-proto-unload-stream``
     - Fail on seeds 1 and 2, 5 of 240 checks each, and
       ``a_unload_compare`` (once). The session ran to its end with result
       ``COMPLETE`` (``STATUS`` 0x54) instead of incomplete with cause
       ``PROTOCOL``, ``PROTO_INFO`` read zero, ``INGRESS_DROPPED`` read 0
       instead of the 35 beats behind the faulty header, and ``tready`` was
       low in 308 (seed 2: 285) cycles after it.
   * - Unload before the last pattern taken
     - ``rtl/stream/wjr_stream_ingress.sv``, unload branch, old ``end else
       if (!part_done || part_unloaded) begin``, new ``end else if
       (part_unloaded) begin``
     - ``test-top-compare-proto-phases9``
     - Fail on seed 1, 117 of 266 checks, and ``a_unload_after_last`` (once
       per phase). In all three phases the early unload packet was taken, no
       protocol error was recorded, and the session was still busy 20,000
       core cycles later.
   * - Unload before the last pattern taken
     - As above.
     - ``test-top-compare-proto-unload-early``
     - Fail on seeds 1 and 2, 3 of 192 checks each, and
       ``a_unload_after_last`` (once). The early unload packet was taken and
       the session was aborted only later with code 10 (``PROTO_INFO``
       0x0016020a, seed 2 0x0017050a, that is after 22 and 23 headers
       instead of code 9 after 20), ``tready`` was low in 37 (54) cycles
       after the faulty header, and ``INGRESS_DROPPED`` read 69 (60) instead
       of 95 (100).
   * - Second unload packet taken
     - ``rtl/stream/wjr_stream_ingress.sv``, unload branch, old ``end else
       if (!part_done || part_unloaded) begin``, new ``end else if
       (!part_done) begin``
     - ``test-top-compare-proto-unload-repeat``
     - Fail on seeds 1 and 2, 5 of 192 checks each, and
       ``a_unload_after_last`` (once). The repeated unload packet was taken
       and the session ended with ``PASS`` (``STATUS`` 0x14, ``RESULT``
       0xa6), ``ERROR`` without ``PROTOCOL``, ``PROTO_INFO`` zero and
       ``INGRESS_DROPPED`` 0 instead of 8 (seed 2: 9).
   * - Pattern header ahead of the strict order taken
     - ``rtl/stream/wjr_stream_ingress.sv``, pattern branch, old ``end else
       if (i_compare && part_round) begin``, new ``end else if (1'b0)
       begin``
     - ``test-top-compare-proto-phases10``
     - Fail on seed 1, 117 of 266 checks, and ``a_strict_order`` (once per
       phase). In all three phases the early pattern header was taken, no
       protocol error was recorded, and the session was still busy 20,000
       core cycles later.
   * - Pattern header ahead of the strict order taken
     - As above.
     - ``test-top-compare-proto-order-ahead``
     - Fail on seeds 1 and 2, 6 of 192 checks each, and ``a_strict_order``
       (twice on seed 1, three times on seed 2). The FIFOs had room, so the
       session ran to its end with ``PASS`` (``STATUS`` 0x14, ``RESULT``
       0xa6), ``PROTO_INFO`` read zero, ``INGRESS_DROPPED`` 0 instead of 204
       (214), and ``tready`` was low in 70 (102) cycles after the faulty
       header.
   * - Unload size unchecked
     - ``rtl/stream/wjr_stream_ingress.sv``, unload branch, old ``end else
       if (beat_beats != part_unload_beats) begin``, new ``end else if
       (1'b0) begin``
     - ``test-top-compare-proto-beats-unload``
     - Fail on seeds 1 and 2, 5 of 192 checks each. The unload packet one
       beat too long was taken, and the session ended with ``PASS``
       (``STATUS`` 0x14, ``RESULT`` 0xa6), ``ERROR`` without ``PROTOCOL``,
       ``PROTO_INFO`` zero and ``INGRESS_DROPPED`` 0 instead of 25 (seed 2:
       20). No assertion.
   * - End of set without every unload taken
     - ``rtl/stream/wjr_stream_ingress.sv``, end-of-set branch, old ``end
       else if (i_compare && (|unload_missing)) begin``, new ``end else if
       (1'b0) begin``
     - ``test-top-compare-proto-unload-missing``
     - Fail on seeds 1 and 2, 63 and 64 of 158 checks, and
       ``a_end_unloaded`` (once). The end-of-set packet was taken without the
       target's unload packet, no protocol error was recorded, and the
       session was still busy 20,000 core cycles later with scan enable and
       test mode high. The programming of the following session was refused
       with ``PSLVERR``, and that session failed its loads, signatures,
       result, fail log and ``CMP_STATUS``.
   * - Unload packet ahead of the strict order taken
     - ``rtl/stream/wjr_stream_ingress.sv``, unload branch, old ``end else
       if (part_round) begin``, new ``end else if (1'b0) begin``
     - ``test-top-compare-proto-order-unload``
     - Fail on seeds 1 and 2, 5 of 192 checks each, and ``a_strict_order``
       (once). The unload packet ahead of the other partitions' last
       pattern was taken and the session ended with ``PASS`` (``STATUS``
       0x14, ``RESULT`` 0xa6), ``ERROR`` without ``PROTOCOL``,
       ``PROTO_INFO`` zero and ``INGRESS_DROPPED`` 0 instead of 82 (seed 2:
       86).
   * - Bit 7 of the difference dropped
     - ``rtl/slice/wjr_partition_slice.sv``, old ``localparam logic
       [COMPACT_WIDTH-1:0] USED_8 = '1;``, new ``localparam logic
       [COMPACT_WIDTH-1:0] USED_8 = 8'h7F;``
     - ``test-top-compare-last``
     - Pass on seed 1, 166 of 166 checks. Fail on seed 2, 4 of 165 checks
       (``RESULT``, ``CMP_STATUS[0]`` zero and ``FAIL_COUNT`` 2 of 3, because
       the defect of partition 0 in chain 159 shows on compactor output 7 only).
       No assertion.
   * - Bit 7 of the difference dropped
     - As above.
     - ``test-top-compare-defect``
     - Fail on seeds 1 and 2, 37 and 32 of 419 checks. All of them are in the dense-defect
       session. The ``CMP_STATUS`` count is 3 short (seed 1) and 8 short
       (seed 2), ``FAIL_COUNT + FAIL_LOST`` is short by the same number, and
       stored records lack bit 7 of the difference. No assertion.
   * - Last compare of the final pass skipped
     - ``rtl/seq/wjr_seq_part.sv``, old ``cmp_en_r  <= fire && observe &&
       i_compare;``, new ``cmp_en_r  <= fire && observe && i_compare &&
       !(i_step.final_pass && (i_step.kind == STEP_OBSERVE));``
     - ``test-top-compare-last``
     - Fail on seeds 1 and 2, 4 of 165 checks each. The 256-cell partition
       read pass (``RESULT``, ``CMP_STATUS[0]`` zero where the model has
       pattern 4 step 255 count 1, and ``FAIL_COUNT`` 2 of 3). No assertion.
   * - Last compare of the final pass skipped
     - As above.
     - ``test-top-compare-defect``
     - Pass on seeds 1 and 2, 419 of 419 checks each, because the dense
       defect lay in partitions of 222 and 194 cells, whose last observation
       step comes before the skipped one. Taken again after the test
       changes, with the dense defect in a partition of 256-cell chains, the
       copy fails on seeds 1 and 2, 2 of 420 checks each (the ``CMP_STATUS``
       count and ``FAIL_COUNT + FAIL_LOST`` one short of the model's 1,532
       and 1,530). No assertion.
   * - ``COMPARE`` allowed outside stream mode
     - ``rtl/ctrl/wjr_start_check.sv``, the line ``| (i_cfg.compare &
       (i_cfg.mode != MODE_STREAM))`` removed from ``config_bad_r``.
     - ``test-top-compare-regs``
     - Fail on seeds 1 and 2, 7 of 357 checks each. The LBIST start with
       ``COMPARE`` was taken (request and test mode high, ``STATUS`` busy,
       no ``ERROR.CONFIG``), and the following checks failed because that
       session was running. The start-check assertion
       ``a_compare_stream`` fired 593 times in each run.
   * - Aborted session forms its compare result
     - ``rtl/ctrl/wjr_lbist_ctrl.sv``, two lines. Old ``state_nxt        =
       ended_nxt ? S_CLEAR : S_SETTLE;``, new ``state_nxt        =
       S_SETTLE;`` in ``S_RELEASE``, and old ``if (accept || (session_end &&
       ended_nxt)) begin``, new ``if (accept) begin`` before ``cmp_status_r
       <= '0;``.
     - ``test-top-compare-abort-shift``
     - Fail on seeds 1 and 2, 8 of 210 and 2 of 207 checks. ``CMP_STATUS``
       of the partitions that had mismatched before the abort read their
       first mismatch and count. The assertion ``a_compare_abort`` fired
       once in each run.
   * - Aborted session forms its compare result
     - As above.
     - ``test-top-compare-abort-capture``
     - Fail on seeds 1 and 2, 8 and 7 of 211 checks (``CMP_STATUS`` as
       above). The assertion ``a_compare_abort`` fired once in each run.
   * - Fail log cleared at an abort
     - ``rtl/ctrl/wjr_lbist_ctrl.sv``, in the abort outcome, old ``if
       (abort_hit) begin ended_nxt      = 1'b1;``, new ``if (abort_hit)
       begin log_clear_nxt  = 1'b1; ended_nxt      = 1'b1;`` (one line
       added).
     - ``test-top-compare-abort-shift``
     - Fail on seeds 1 and 2, 1 of 206 checks each. No record was kept, but
       4 (seed 1) and 1 (seed 2) corrupted cycles of pattern 0 had been
       compared a load earlier. No assertion.
   * - Fail log cleared at an abort
     - As above.
     - ``test-top-compare-abort-capture``
     - Fail on seeds 1 and 2, 1 of 207 checks each. No record was kept
       where 1 (seed 1) and 2 (seed 2) were due. No assertion.
   * - Compare state without reset
     - ``rtl/ctrl/wjr_fail_collect.sv``, compare-state block, old ``if
       (!i_rst_n || clear) begin``, new ``if (clear) begin`` before
       ``cmp_status_r <= '0;``
     - ``test-top-compare-reset-core``
     - Fail on seeds 1 and 2. On seed 1 the assertion ``a_cmp_count_found``
       fired on the random power-up state and stopped the run at the error
       limit of 1,000. The same binary run again with the limit raised
       failed 13 of 198 checks. On seed 2, 12 of 198 checks failed and no
       assertion fired. In both, ``RESULT`` and ``CMP_STATUS`` of the session
       after the core reset held the state of the aborted session (and on seed 1
       the power-up garbage in the counts).
   * - Count only recorded mismatches
     - ``rtl/ctrl/wjr_fail_collect.sv``, compare-state block, old ``if
       (cmp_mismatch[p]) begin``, new ``if (cmp_arrive[p]) begin``
     - ``test-top-compare-overflow``
     - Fail on seeds 1 and 2, 4 of 425 checks each. In the collector-busy
       session ``CMP_STATUS`` counted 4, 4, 4 and 3 mismatches where each
       partition had 12. The log-full session passed its checks. The
       assertion ``a_cmp_count_step`` fired 33 times in each run.
   * - Records beyond a full log not counted
     - ``rtl/ctrl/wjr_fail_log.sv``, old ``assign lost_add    = (pop &
       ~store) ? (lost_count ? 32'(i_rec_data.pattern) : 32'd1) :
       32'd0;``, new ``assign lost_add    = (pop & ~store) ? (lost_count ?
       32'(i_rec_data.pattern) : (full ? 32'd0 : 32'd1)) : 32'd0;``
     - ``test-top-compare-overflow``
     - Fail on seeds 1 and 2 through the fail-log assertion
       ``a_records_accounted``, which stopped each run at the error limit of
       1,000. The same binary run again with the limit raised failed 3 of
       425 checks on both seeds (log full: ``FAIL_COUNT`` 64 +
       ``FAIL_LOST`` 0 of 80 mismatches, ``FAIL_LOST`` 0 where 16 were
       due, and ``ERROR.FAIL_OVERFLOW`` set with no loss counted).
   * - Camera ``CTRL.COMPARE`` stored
     - ``rtl/ctrl/wjr_regfile.sv``, old ``if (!CAMERA) begin``, new ``if
       (1'b1) begin`` above ``cfg_r.compare <= wr_data[CTRL_COMPARE_BIT];``
     - ``test-cam-compare-regs``
     - Fail on seeds 1 and 2. Two checks failed (``CTRL`` read 0x7 and 0x6),
       then the register-file assertion ``a_compare_reserved`` stopped each
       run at the error limit. The same binary run again with the limit raised
       failed 5 of 120 checks on both seeds (``CTRL`` also read 0x5 through the TAP, the LBIST
       start with bit 2 was refused with ``ERROR.CONFIG``, and so the abort
       found no session).
   * - ``CTRL`` not locked in a session
     - ``rtl/ctrl/wjr_reg_access.sv``, ``ADDR_CTRL`` moved from the locked
       group to the unlocked one. Old ``ADDR_CMD, ADDR_ERROR, ADDR_EVENT,
       ADDR_IRQ_ENABLE, ADDR_FAIL_SELECT: begin``, new ``ADDR_CMD,
       ADDR_ERROR, ADDR_EVENT, ADDR_IRQ_ENABLE, ADDR_FAIL_SELECT, ADDR_CTRL:
       begin``, and old ``ADDR_CTRL, ADDR_PART_ENABLE, ADDR_SHIFT_CFG,
       ...``, new ``ADDR_PART_ENABLE, ADDR_SHIFT_CFG, ...``.
     - ``test-top-compare-regs``
     - Fail on seeds 1 and 2, 6 of 357 checks each. Both ``CTRL`` writes
       completed without ``PSLVERR`` and without ``LOCKED_WRITE``, in the
       compare session and in the stream session. The register-file
       assertion ``a_locked_stable`` fired 4 times in each run.
   * - Locked ``CTRL`` write stored
     - ``rtl/ctrl/wjr_reg_access.sv``, old ``assign apb_write_fire =
       access_done & write_r & ~access_error;``, new ``assign apb_write_fire
       = access_done & write_r & (~access_error | (locked_write & (addr_r ==
       ADDR_CTRL)));``, so a locked ``CTRL`` write still gives ``PSLVERR``
       and ``LOCKED_WRITE`` but is stored. Taken after the test changes.
     - ``test-top-compare-regs``
     - Fail on seeds 1 and 2, 2 of 362 checks each (``CTRL`` read back after
       the write that toggles ``COMPARE``, in the compare and the stream
       session), and the register-file assertion ``a_locked_stable``.

Every target failed on at least one copy. Three runs passed on a copy
that breaks their part of the feature, and two of them led to the test
changes below, after which those copies were taken again from the changed
tree and built and run the same way.

- A bubble after every expected pop slows the final pass and each compare
  load by about a tenth at 8 channels and 240 MHz, which the former lower
  bound of ``compare_eff`` (a fifth below the prediction) let pass. The
  bound is now three points below the prediction, as the upper bound is
  three points above it.
- The copy that skips the last compare of the final pass passed
  ``compare_defect``, whose dense defect lay in a partition of shorter
  chains. The dense defect is now placed in a partition of 256-cell chains.
  ``compare_last``, the test of this case, failed on the copy from the
  start.
- The copy that drops bit 7 of the difference passed ``compare_last`` on
  seed 1. At 8 channels a single stuck cell of chain ``x`` mismatches on
  compactor output ``x`` mod 8 only, and the three chains of seed 1 map to
  outputs 3, 0 and 1. Seed 2 and ``compare_defect``, whose dense defect
  covers every output, catch the copy. This test was not changed.

The third change adds a read-back of ``CTRL`` after the locked write that
toggles ``COMPARE``, because the test wrote the old value back before it
read, so a locked write that is refused but stored was seen by the
register-file assertion only. The copy with that fault was built after the
change.

Four copies of the protocol checks (the unload size, a repeated unload, and
a pattern or unload header ahead of the strict order) ran their sessions to
the end with ``PASS``, and only the checks of the error path (abort cause,
``ERROR.PROTOCOL``, ``PROTO_INFO`` and ``INGRESS_DROPPED``) caught them. No
design assertion checks the size of an accepted packet against its mode, so
three of the four copies of code 4 fired none. In the copy that freezes the
count of the strict order the assertion ``a_strict_order`` cannot fire,
because it reads the same count.

Open failures
-------------

None.

Fault coverage
==============

The fault coverage of the LBIST path is measured on the fixture core (Fixture
Core document) by ``make faultcov``, which runs outside CI. The stuck-at and
launch-on-capture transition faults of the core's gate netlist are simulated
with kyupy 0.0.5 under the patterns that the reference model produces for
partition 0.

Netlist
-------

Yosys reads the fixture file list with ``read_slang``, flattens the core and
synthesizes it without the mapper. Every flop is then named after the bank
bit that it drives (``u_bank<d>.cells_r[<b>]_reg``), abc maps the logic to
two-input gates and a multiplexer, and the gates are mapped to the cells in
the table below (``syn/fixture``). The netlist is written to
``build/faultcov/fixture_gates.v`` and is never committed.

======= ================ =========================================
Cell    Pins             Function
======= ================ =========================================
BUF     A, Y             ``Y = A``
INV     A, Y             ``Y = ~A``
AND2    A, B, Y          ``Y = A & B``
NAND2   A, B, Y          ``Y = ~(A & B)``
OR2     A, B, Y          ``Y = A | B``
NOR2    A, B, Y          ``Y = ~(A | B)``
XOR2    A, B, Y          ``Y = A ^ B``
XNOR2   A, B, Y          ``Y = ~(A ^ B)``
MUX21   A, B, S, Y       ``Y = S ? B : A``
DFF     D, CK, Q         ``Q`` takes ``D`` on the rising edge of ``CK``
======= ================ =========================================

``scripts/faultcov.py`` reads the netlist with a kyupy technology library of
these cells. It stops with a ``FAIL`` line when a flop maps to no bank bit, a
bank bit has no flop or two, the cell count of a domain differs from
``wjr_fixture_pkg::DOMAIN_CELLS``, a flop is not clocked by ``i_clk`` of its
own domain, or a gate reads a line that kyupy never computes. Nets that only
alias a port bit end in forks without readers, and these are removed first,
because kyupy never schedules a stem with an unread branch.

Patterns
--------

A Verilator harness (``dv/faultcov``) runs ``wjr_ref_lbist`` on partition 0
with the chain lengths of the fixture core and writes the load of every cell
for every pattern, so the patterns are the PRPG, phase shifter and seed
schedule of the specification. The full measurement uses the seed table of
``dv/tests/cases/fixture_lbist.args``, 16,384 patterns and no seed reload,
because 16 entries reloaded every ``R`` patterns repeat after ``16R``
patterns. Low-power fill, static masks and the mask table are off. The
weighted program of the Fixture Core document reloads once, after 8,192
patterns, and the harness then weights the loads with the group codes of
``dv/tests/cases/fixture_weights.txt`` through the model's ``weight_shift``.

The harness writes two further files. The first holds, for every pattern,
the scan inputs of the capture window, which are the phase-shifter output of
the ring holding for the first advance of the next load (of the final pass
after the last pattern). The second holds the scan inputs of every advance of
loads 1 to ``FAULTCOV_SHIFT_PATTERNS + 1``, pad advances of the shorter chains
included. The ring steps once per advance as in the model's own load, which
holds only with low-power fill off, and the harness stops otherwise.

Capture simulation
------------------

The capture program of the full measurement is ``0:4,1:4,2:4,3:4``. Its
slots run in order, and a pulse of domain ``d`` gives every cell of that
domain its functional next state while the other domains hold. During the
capture scan enable is 0, test mode is 1, ``i_rst_n`` is 1 and the
functional inputs are 0. Every pattern starts from its load, and a fault is
detected by a pattern when a cell of an unmasked chain group differs from the
good machine after the whole program. All 16,384 patterns are simulated.

Shift simulation
----------------

Every fault that the capture simulation leaves undetected, whatever its
class, is then simulated over whole pattern windows. The window of pattern
``k`` starts from the good machine's response of pattern ``k-1`` and runs, on
the same netlist, the ``L`` advances of load ``k`` with the session's scan
inputs, the capture program, and the ``L`` advances of load ``k+1``
(``L = 7``). During the advances scan enable is 1, test mode is 1,
``i_rst_n`` is 1 and the functional inputs are 0, and every domain is
clocked. The fault is present in every cycle of the window, so a fault that
changes only the load of a chain's first cell, or a fault of the scan-enable
network, reaches the capture with its faulty load. A fault is detected by a
pattern when an ``o_scan_out`` bit of an unmasked chain differs from the
good machine on an advance of either shift, because the scan-out register
takes every such bit into the compactor and the MISR. MISR aliasing (2^-64)
is neglected.

The windows of patterns 1 to ``FAULTCOV_SHIFT_PATTERNS`` (1,024 by default)
are simulated, each pattern in its own bit. Pattern 0 has no window, because
its unload is masked. The report counts the faults that the shift simulation
first detects in each doubling range of window patterns, so that the last
ranges show whether the detection has saturated. A fault is counted at the
first detecting pattern of the first shift that detects it.

Fault models
------------

Faults are placed on every kyupy line, stems and fanout branches alike, with
the fault models in the table below. The list is not collapsed.

=========================== ===================================================
Model                       Simulation
=========================== ===================================================
Stuck-at 0 and 1            On every line, in every cycle. A stuck clock pin or
                            clock net holds its flops on every edge of their
                            domain.
Slow-to-rise, slow-to-fall  On every line except the clock network. The line
                            keeps its launch value in a cycle in the patterns
                            where the good machine makes the transition. In
                            capture the launch and capture cycles are
                            consecutive pulses of one slot. In the shift they
                            are consecutive advances of one load, so the
                            transition is tested at the shift clock. The
                            capture simulation runs each launch and capture
                            pair on its own, with the later pulses fault-free,
                            and the window applies every pair in one run.
=========================== ===================================================

Fault classes
-------------

Every fault that neither simulation detects is given one of the classes below
in the report. The classes come from a three-valued analysis of the netlist
in which flop outputs and ``i_scan_in`` are unknown and every other input
takes its session value, with scan enable at 0 (capture) or at 1 (shift). A
line is observable in a mode when some path leads from it to a flop input
(in capture, of a domain in the program) or, in shift, to a flop input or
``o_scan_out``, on which every gate can pass it for some value of its other
inputs. A stuck-at fault is testable in a mode when its line is observable
and is not constant at the stuck value, and a transition fault when its line
is observable and not constant. The classes name the undetected faults and
change no figure, because every fault of the list stays in the denominator.

=================================== ===========================================
Class                               Rule
=================================== ===========================================
Testable in capture                 Testable in capture, and for a transition
                                    fault launched and captured by one domain
                                    with two pulses or more. Clock faults are
                                    counted here.
Testable in shift only              Not in the class above, and testable in
                                    shift at a cell input or scan output, or
                                    at the load of a chain's first cell.
Untestable                          Testable in neither mode. The report gives
                                    the constant that holds it: the
                                    scan-enable network (constant within the
                                    shift and within the capture, so none of
                                    its transitions is launched and captured
                                    at speed), the test-mode and reset
                                    networks, the functional inputs held at
                                    zero, the functional outputs, another
                                    constant, a blocking side input, or
                                    launch and capture in two domains.
=================================== ===========================================

Simulation
----------

One simulator serves the capture and the shift simulation. kyupy's
two-valued ``LogicSim`` simulates the good machine with every pattern of a
block in its own bit and keeps the value of every line in every cycle.
Faults are simulated one at a time on all patterns of a block, with the fault
injected by ``c_prop`` (``fault_line``, ``fault_mask`` and ``fault_model``).
Each cycle propagates only the gates of the clocked domains that the fault
line or a differing flop reaches, on top of the good values of that cycle,
because a whole-netlist ``c_prop`` takes about 9 ms per cycle at 256
patterns on this netlist and the list has 171,922 faults. A fault that leaves
the good machine unchanged in every cycle of a window (a stuck-at fault whose
line always carries the stuck value, a transition fault whose line never
makes its transition in a launch and capture pair) is not propagated, since
its faulty machine equals the good one. The capture simulation drops a
detected fault and runs blocks that grow from 256 to 2,048 patterns. The
shift simulation runs its windows in blocks of 1,024 patterns. Both spread
the faults over ``FAULTCOV_JOBS`` processes (2 by default), and the capture
results are kept in ``build/faultcov/cache`` for a later run with the same
inputs and simulation code.

The checks below run before the fault simulation, and each stops the run
with a ``FAIL`` line when it fails. The last one takes its expected values
from the good machine alone.

* On the first capture block, 300 sampled faults are simulated again by
  whole-netlist propagation through every pulse and must give the same
  detection, and 300 faults that the capture simulation skips as untestable
  in capture must stay undetected.
* On the first window block, the good shift must load exactly the cells of
  the load file, and the good capture must equal that of the capture
  simulation.
* On the same block, 100 sampled stuck-at faults that are testable in
  capture and in no shift mode must be detected by exactly the patterns that
  detect them in whole-netlist capture simulation.
* On the same block, the four faults of 100 sampled branches that feed only
  ``o_scan_out`` must be detected by exactly the patterns in which the good
  scan output carries the other value on an advance (stuck-at) or makes the
  transition between two advances of one shift (slow-to-rise and
  slow-to-fall).

The good machine is checked against the RTL. The fixture RTL runs in
Verilator, is loaded through its scan chains from the load file, runs the
capture program and is unloaded through its chains, and every unloaded state
must equal the line of the captures file that kyupy computed on the
netlist. ``make faultcov`` runs this check on the first and the last 256
patterns of the full set before the fault simulation, so the weighted
patterns of the weighted program are checked too.

Results
-------

The figures below come from ``make faultcov`` on the fixture core with its
wrapper cells and test points (2,801 cells, 44,383 lines), with the default
capture program ``0:4,1:4,2:4,3:4`` and with
``make faultcov FAULTCOV_PROGRAM=0:2,1:2,2:2,3:2``. The coverage counts every
fault of the list in its denominator, and both runs simulate the shift
windows of patterns 1 to 1,024.

========================================= ======== ============ ============
Figure                                    Target   Four pulses  Two pulses
========================================= ======== ============ ============
Stuck-at, capture and shift simulation    95%      98.63%       98.71%
Stuck-at, capture simulation alone        none     86.69%       86.84%
Transition, capture and shift simulation  80%      89.81%       90.05%
Transition, capture simulation alone      none     79.29%       79.47%
Run time, two processes on a shared host  none     594 s        275 s
========================================= ======== ============ ============

Both targets are met with either program. The weighted program
(unweighted patterns 0 to 8,191, weighted 8,192 to 16,383) gives 98.63%
stuck-at and 89.82% transition coverage with the four-pulse program, 79.31%
of transition faults from the capture simulation alone. Its weights and the
reason for them are in the Fixture Core document. The faults of the four-pulse run
are counted in the table below. A fault found by the shift simulation is
counted under the first unload that shows it.

======================================= ========== ============
Class                                   Stuck-at   Transition
======================================= ========== ============
Faults                                  88,766     83,156
Detected by the capture simulation      76,947     65,937
Shift, unload of the response before    10,195     7,748
Shift, unload after the capture         404        994
Undetected, testable in capture         149        286
Undetected, testable in shift only      0          99
Scan-enable network                     4          6,174
Test-mode network                       358        556
Reset network                           1          2
Input pins held at zero, and fanout     344        516
Output pins                             220        220
Constant for another reason             80         160
Blocked by a constant side input        64         64
Launch and capture in two domains       0          400
======================================= ========== ============

The shift simulation has saturated. Of its 10,599 stuck-at detections,
10,586 come first in patterns 1 to 32, 8 in patterns 33 to 64 and 5 in
patterns 129 to 256, and all 8,742 transition detections come in patterns 1
to 32. No fault is first detected after pattern 256. In the two-pulse run
one stuck-at fault is first detected in patterns 257 to 512 and none later.
The capture coverage of the four-pulse run after 256, 1,024, 4,096 and
16,384 patterns is 86.64%, 86.67%, 86.69% and 86.69% for stuck-at faults
and 77.49%, 78.71%, 79.22% and 79.29% for transition faults.

The report (``build/faultcov/report.txt``) also groups the undetected faults
that are testable in some mode by the cells that they reach, and
``build/faultcov/undetected.txt`` lists every undetected fault with its
class.

Files for the top-level test
----------------------------

``make faultcov-case`` builds the loads (``FAULTCOV_CASE_LOADS``) and the
good-machine captures (``FAULTCOV_CASE_CAPTURES``) of the configuration in
``dv/tests/cases/fixture_lbist.args`` under ``build/faultcov/lbist_case``,
from the same netlist and capture model, and the same for the weighted
case ``dv/tests/cases/fixture_lbist_weighted.args``. Both files hold one line per
pattern with the bit of every cell, bit 0 of domain 0 in the least
significant position, as hexadecimal digits. The top-level fixture test
depends on them, so this path runs in CI. ``test-faultcov-rtl`` runs the RTL
check above on every pattern of both configurations.

Code coverage
=============

``make coverage`` measures the line and branch coverage of the shipped RTL,
which is every file of the two build lists except the fixture core, and the
cover points and covergroups of the test plan. It runs in CI after ``make
test``. It builds the central-compute and the camera testbench once each
with Verilator line and user coverage under ``build/coverage``, split and
compiled side by side as in ``make test``. The model code is compiled at
``-O1`` and the code that runs once at start-up at ``-O0``. It then runs
every target of ``make test`` whose binary is one of the two testbenches
once on seed 1, each as its own job (``COVERAGE_JOBS``, by default
``TEST_JOBS``), and merges the data files of the passing runs with
``verilator_coverage``. The runs keep their own options and checks, and
they read the fault-coverage case and the camera cube sets from the build
folder of ``make test``.

The targets are started longest first, in the order of the run times that
``make test`` and the previous coverage run left in the build folder (the
longest seed of each target). Targets without a time follow by name. The
testbench of the longest run is therefore built first, and no long run is
left to start at the end.

The testbench, the reference model and the fixture core are compiled
without coverage points. The cover modules of ``dv/coverage`` are compiled
without line and branch points, because the report reads those of the
shipped RTL alone. Their cover statements and covergroup bins are still
counted.

Measures
--------

Verilator's line coverage places two kinds of point. A block point is placed
on every block of statements, every case item and every else-if arm. A
branch point is placed on each arm of every if statement, including the empty
arm of an if without an else, and on each arm of every conditional operator.
The points of every instance of a module are merged, so a point counts as hit
when any instance hit it. The two figures are defined in the table below.

========== ===================================================================
Figure     Definition
========== ===================================================================
Lines      Source lines spanned by a block or branch point. A line is covered
           when every point that spans it was hit.
Branches   Branch points hit at least once, over all branch points.
========== ===================================================================

A case item is a block point, so an item that is never selected lowers the
line figure and not the branch figure. No expression, toggle or
state-transition coverage is measured.

The goal is 90% for each figure over the whole shipped RTL. The target fails
when either figure is below the goal, when a cover point or a covergroup bin
is neither hit nor excluded, when a run fails (unless its target is a known
issue of ``make test``), or when an exclusion matches no point. The data of a
failed run is left out of the merge. A cover point or bin that is named in
``COVERAGE_KNOWN_ISSUES`` (``mk/coverage.mk``) is still measured, and when it
is not hit the target prints a ``KNOWN ISSUE`` line instead of failing, as
``make test`` does for ``TEST_KNOWN_ISSUES``. Each such name is also a line
of the known issues in the README. The report, with every file, every
exclusion, every cover point and bin and the largest uncovered areas, is
written to ``build/coverage/report.txt``.

Exclusions
----------

Exclusions are listed in ``dv/coverage/exclusions.txt``. Each entry gives the
file, the lines, an anchor text that must stand on the first of them, and the
reason. An entry that begins with ``bin`` gives a pattern of covergroup bin
names and the reason. Code and bins are never excluded because they are not
hit. The list holds the entries below.

=============================== ==============================================
Code or bins                    Reason
=============================== ==============================================
Every ``ifndef SYNTHESIS``      Assertions and the counters and flags that
region (57 regions, 121 points) only the assertions read. Synthesis never
                                sees this code.
``cg_abort`` crosses of         The specification defines the cause as a
``CAPTURE_MISS`` with the       capture not done by the end of a tester
hand-over, shift and clear      window, so it lands only in a capture window.
``cg_abort`` crosses of         The specification defines the cause as a
``CAPTURE_CLOCK`` with the      capture pulse train that did not complete
hand-over, shift and clear      within ``CAPTURE_CLOCK_LIMIT``, so it lands
                                only in a capture window.
``cg_abort`` crosses of         The specification defines the cause as a
``FUNC_CLOCK`` with shift,      functional clock that did not answer the
settle and pulse 1 to 4         hand-over or the return, so it lands only in
                                the hand-over or the clear.
``cg_abort`` cross of           The earliest watchdog expiry (core edge 1,049
``RUN_TIMEOUT`` with the        after a core reset) comes after the latest
hand-over                       end of a hand-over (edge 1,026), as worked out
                                under the measured results below.
=============================== ==============================================

Cover points
------------

The cover points are listed in the table below, one for each corner case of
the requirements that the RTL can observe. They are cover statements in
modules of ``dv/coverage`` that are bound into the sequencer, the pulse
generators and the session control in the coverage build only, and a point
counts as hit when any instance hit it. A cover point that no passing run
hits fails the target.

========================== ===================================== ======================
Cover point                Condition                             Test that aims at it
========================== ===================================== ======================
``c_last_shift_stall``     In stream mode the sequencer holds    ``stream_dry_last``
                           the last advance of a load for want
                           of stimulus or response space.
``c_abort_in_double``      The take request of a domain falls    ``clock_double``,
                           between the two pulses of a double    ``stream_abort_pulse``,
                           pulse.                                ``lbist_abort``
``c_reload_with_snapshot`` A seed reload falls on a pattern      ``lbist_restart``
                           whose snapshot is due.
``c_tap_reset_in_session`` The TAP is reset while a tester       ``cam_tap_reset``
                           session runs.
========================== ===================================== ======================

The all-X chain group has no cover point in the RTL, because unknown values
exist only in the partition models of the testbench. The covergroup
``cg_mask_step`` below covers it at the X monitor.

Covergroups
-----------

The covergroups below form the functional coverage model. Those of the
register file (``wjr_cov_regfile``) and the TAP controller
(``wjr_cov_tap_fsm``) are bound into those units and sample their ports, so
they see the configuration and status that the design holds rather than what
a test meant to program. The others sample the ports of the block and the
monitors of the testbench: ``wjr_cov_session`` follows the phase of a session
at the partition ports, ``wjr_cov_stream`` watches the stream port and the
APB reads, ``wjr_cov_tester`` the TAP and tester-clock pins, and
``wjr_cov_mask`` the observation steps of the X monitor. Every cover module is
compiled into the coverage build only. A bin counts as hit when any instance
hit it, and every bin must be hit or be excluded with its reason.

=================== =============================== ===========================
Covergroup          Sampled                         Bins
=================== =============================== ===========================
``cg_stream_start`` ``CMD.START`` in stream mode    Channel mode (2, 4, 8) by
                                                    shift ratio (240, 120,
                                                    60 MHz), 9 crosses
``cg_tester_start`` ``CMD.START`` in tester mode    Channel mode 2, 4 and 8
``cg_lbist_start``  ``CMD.START`` in LBIST mode     Shift ratio, low-power fill
                                                    off or weighted
``cg_slot``         ``CMD.START``, every enabled    Slot 0 to 3 by 1 to 4
                    slot of the capture program     pulses, 16 crosses
``cg_mask``         ``CMD.START``                   Static mask used in each
                                                    mode, mask table used in
                                                    LBIST mode
``cg_end``          Rise of ``STATUS.DONE``         Every cause of the
                                                    specification, ``NONE``
                                                    included
``cg_abort``        Rise of ``STATUS.DONE`` with    Every abort cause by the
                    result ``INCOMPL``              phase it landed in
                                                    (hand-over, shift, settle,
                                                    pulse 1 to 4, clear), 80
                                                    crosses
``cg_reset``        Reset of the TAP controller     TRST or TMS by the state
                                                    group it left (idle, DR
                                                    scan, DR pause, IR scan,
                                                    IR pause), 10 crosses
``cg_proto``        APB read of ``PROTO_INFO``      Protocol error codes 1
                    after ``STATUS`` showed the     to 7
                    end with cause ``PROTOCOL``,
                    once per session
``cg_last_stall``   A stall of 16 core cycles at    Ingress empty, egress full
                    the final advance of a load
                    before a capture (stream mode)
``cg_mask_step``    Every observation step of the   Static mask and pattern
                    X monitor                       mask in use in each mode,
                                                    an all-X chain group held
                                                    by the static mask and one
                                                    held by the pattern mask
                                                    alone
``cg_weight_code``  ``CMD.START`` in LBIST mode     Each of the five codes held
                    when a seed entry that the run  by an active partition
                    uses is weighted
``cg_weight_phase`` The end of every full load      Switch to weighted and to
                                                    plain at a reload, snapshot
                                                    pattern loaded weighted,
                                                    restart whose first load is
                                                    weighted
=================== =============================== ===========================

``cg_proto`` is bound into the central-compute testbench only. The camera
build has no stream port, so its ``PROTO_INFO`` never holds a code, and a
session that ended with another cause leaves the code of an earlier one.
``cg_last_stall`` counts a stall as egress full when the sink held back a
response beat in every cycle of it, and as ingress empty when the sink took a
beat or had none offered in some cycle, so that the response side was moving.
``c_last_shift_stall`` still covers both together inside the sequencer. An
all-X chain group is a group whose 16 chains all present an unknown bit at
the same observation step.

``cg_weight_code`` is bound into the register file and takes the entries
that a run uses from ``PATTERN_COUNT`` and ``RELOAD_INTERVAL`` (entry
``floor(k / R) mod 16`` for every pattern ``k``). ``cg_weight_phase`` takes
the weighting of each load from the ``i_weight_on`` input of the partition
slices (``wjr_cov_weight_slice``), read on the advances of the load, and
counts loads from the last ``CMD.START`` or ``CMD.RESTART`` accepted over
APB. A snapshot pattern is load ``k`` with ``k`` a nonzero multiple of
``SNAPSHOT_INTERVAL`` below ``PATTERN_COUNT``, and the first load of a
restart. A start or restart written through the TAP is not seen, so the
camera tests hit these bins only from runs started over APB.

The run ``make coverage COVERAGE_TESTS='test-top-weight-regs test-cam-weight
test-lbist-weighted test-lbist-weighted-restart'`` (seed 1 of each) hit the
bins as given in the table below. Its line, branch and other covergroup
figures cover these four tests only and are not results of the plan.

=============================== ======= =========== ======== ==========
Test                            Codes   Switches    Snapshot Restart
=============================== ======= =========== ======== ==========
``test-cam-weight``             all 5   both ways   hit      hit
``test-lbist-weighted``         all 5   both ways   not hit  not hit
``test-lbist-weighted-restart`` all 5   both ways   hit      hit
``test-top-weight-regs``        none    none        not hit  not hit
=============================== ======= =========== ======== ==========

``test-top-weight-regs`` hits none of them, because its only run has every
enable bit clear.

Session phase
-------------

``wjr_cov_session`` follows the lowest partition in test mode. A session is
in the hand-over from ``CMD.START`` until scan enable first rises, in shift
while scan enable is high, and in settle from the end of a load of ``L``
advances until its first capture pulse. Pulse ``k`` means that the latest
capture pulse was the ``k``-th of its train. The pulses are matched against
the capture program in ``CAPTURE_CFG``, slot by slot, and each pulse of a
train must come on the functional edge after the one before. After the last
train the window is in settle again, and the window after the final pass is
clear.

An abort that the ports show is counted in the phase of that moment. These
events are ``CMD.ABORT`` written over APB, the grant falling before
``o_sm_done``, a functional reset, ``i_trst_n`` falling or the TAP entering
Test-Logic-Reset on TMS, no tester-clock edge for ``TESTER_CLOCK_LIMIT`` (12)
core cycles in test mode, a capture program still running
``CAPTURE_CLOCK_LIMIT`` (512) core cycles after its window opened, and a
tester window of ``WINDOW_MIN`` cycles that ended with the program still
running. Other aborts (a protocol error, the run watchdog) are counted in the
phase in which the activity stopped: a load shorter than ``L``, or a pulse
that does not fit the program. A functional clock that misses its limit
after the hand-over has missed the return, which counts as clear. The
functional clocks that come back after an abort can look like the first
pulse of a train, so a train of one pulse that is followed by a pulse out of
order counts as not started, and the abort is then counted in the phase
before that pulse.

Measured results
----------------

The figures below were measured by ``make coverage-report`` over the 63
passing runs of the coverage build (every top-level target of ``make test``
on one seed, ``TEST_JOBS=3`` on the shared machine). The target passed with
the known issues below.

=============================== ================= =================
Unit (folder)                   Lines             Branches
=============================== ================= =================
Clock controller (``clk``)      307/307 (100%)    91/92 (98.9%)
Primitives (``common``)         97/97 (100%)      30/30 (100%)
Registers, LBIST control and    782/813 (96.2%)   203/216 (94.0%)
fail log (``ctrl``)
Pin router (``pin``)            69/69 (100%)      10/10 (100%)
Pattern sequencer (``seq``)     481/486 (99.0%)   118/122 (96.7%)
Signature unit (``sig``)        289/295 (98.0%)   75/76 (98.7%)
Partition slice (``slice``)     82/82 (100%)      20/20 (100%)
Stream port (``stream``)        489/501 (97.6%)   151/152 (99.3%)
TAP (``tap``)                   226/229 (98.7%)   80/80 (100%)
Top level (``top``)             7/7 (100%)        0/0
Total                           2829/2886 (98.0%) 778/798 (97.5%)
=============================== ================= =================

The cover points were hit as listed below. ``c_abort_in_double`` is in
``COVERAGE_KNOWN_ISSUES``, so the target reports it and passes.

========================== ======== ==========================================
Cover point                Hits     Note
========================== ======== ==========================================
``c_last_shift_stall``     210
``c_abort_in_double``      0        The point needs the take withdrawn at the
                                    pulse generator inside a double pulse.
                                    ``clock_double`` puts the abort edge
                                    between the two pulses at the ports on
                                    every seed, but the withdrawn take reaches
                                    the generator through its synchronizer
                                    only after the second pulse, which is
                                    then whole.
``c_reload_with_snapshot`` 24
``c_tap_reset_in_session`` 22
``c_late_entry``           7        Checkpoint entry due before its fetch
========================== ======== ==========================================

A later full run of ``make coverage`` on a clean clone of the final files
passed with 98.3% of lines and 97.8% of branches, every cover point hit
(``c_abort_in_double`` 10 times) and 185 of the 198 covergroup bins hit,
the other 13 excluded with the reasons above. With weighted fill, the run
of ``make coverage`` in ``.ci/run`` on a clean clone passed with 98.3% of
lines and 97.7% of branches, every cover point hit (``c_abort_in_double``
9 times) and 194 of the 207 covergroup bins hit, the nine weighted-fill bins
among them, and the same 13 excluded. The unit table and the hit
counts in this section come from the earlier full run and from the runs
of the added targets described below.

Of the 198 covergroup bins, 162 were hit in that run and 12 were excluded
with the reasons above. Of the 24 bins that it did not hit, 23 were hit
afterwards by the targets added for them. They were measured by coverage
runs of those targets alone on seed 1 (``make coverage
COVERAGE_TESTS='test-top-stream-proto-phases test-top-stream-timeout-phases
test-top-stream-egress-step test-lbist-abort-phases'`` and ``make coverage
COVERAGE_TESTS='test-cam-capture-phases test-cam-capture-clock'``), whose
reports listed each of them as hit.

=================================== ===== ====================================
Bins hit by the added targets       Count Test
=================================== ===== ====================================
``cg_abort`` ``PROTOCOL`` in the    7     ``stream_proto_phases``
hand-over, settle, pulse 1 to 4
and clear
``cg_abort`` ``RUN_TIMEOUT`` in     6     ``stream_timeout_phases``
shift, settle, pulse 1 to 3 and
clear
``cg_abort`` ``FUNC_RESET`` in      1     ``lbist_abort_phases``, reset as
clear                                     scan enable falls at the end of the
                                          final pass
``cg_last_stall`` egress full       1     ``stream_egress_step``
=================================== ===== ====================================

=================================== ===== ====================================
Bin of ``cg_abort``                 Hits  Test
=================================== ===== ====================================
``CAPTURE_MISS`` in settle          9     ``cam_capture_phases``
``CAPTURE_MISS`` in pulse 1         2     ``cam_capture_phases``
``CAPTURE_MISS`` in pulse 3         2     ``cam_capture_phases``
``CAPTURE_MISS`` in pulse 4         6     ``cam_capture_phases``
``CAPTURE_CLOCK`` in settle         1     ``cam_capture_clock``
``CAPTURE_CLOCK`` in pulse 3        1     ``cam_capture_clock``
``CAPTURE_CLOCK`` in pulse 4        1     ``cam_capture_clock``
``TESTER_CLOCK`` in pulse 3         1     ``cam_capture_phases``
=================================== ===== ====================================

Six of the nine misses in settle are windows in which the last pulse has
reached the ports but its done reaches the sequencer too late. The line
and branch figures of that run cover two tests only and are not used.

The last of the 24 bins, ``cg_abort`` ``RUN_TIMEOUT`` in the hand-over,
cannot be hit and is excluded (see `Exclusions`_). The run watchdog
expires 1,024 core cycles after the accepted start at the earliest, while a
hand-over ends within ``FUNC_CLOCK_LIMIT`` (512) core cycles of its take.
The take waits after the start only following a core reset, for the return
that the reset starts, and with a clock stopped that return ends 512 core
cycles after the reset. A valid start needs six register writes after the
internal reset, which ends at core edge 14 at the earliest. ``make
test-top-clock-watchdog`` writes them back to back from the first cycle in
which the register port answers, which places the start at core edge 25 and
the earliest expiry at edge 1,049. The ``ERROR`` reads of its 32
stopped-clock points together place the ``FUNC_CLOCK`` abort that ends the
hand-over at edge 1,026, 23 core cycles before that expiry.

The TAP is instantiated in the camera build only, so its figures come from
the camera tests alone. They were measured again with ``make coverage
COVERAGE_TESTS='$(CAM_TARGETS)'``, which builds the camera testbench with
coverage and runs its 14 targets on seed 1. All 14 runs passed, and the TAP
figures are in the table below. The totals of that run cover the camera
tests only and are not a figure of the target.

=============================== ================= =================
Module                          Lines             Branches
=============================== ================= =================
``wjr_tap``                     49/49 (100%)      10/10 (100%)
``wjr_tap_access``              42/42 (100%)      14/14 (100%)
``wjr_tap_fsm``                 89/90 (98.9%)     34/34 (100%)
``wjr_tap_network``             39/41 (95.1%)     20/20 (100%)
``wjr_tap_rst_sync``            7/7 (100%)        2/2 (100%)
TAP (``tap``)                   226/229 (98.7%)   80/80 (100%)
=============================== ================= =================

The line of ``wjr_tap_fsm`` not reached is the default arm of the next-state
case, which no state reaches because the case names all 16 states. The two
lines of ``wjr_tap_network`` set ``OVERRUN`` when an access is started while
the previous one is still busy, which no camera test does.

Uncovered behaviour
-------------------

The code that no passing run reaches falls into the groups below, each with
the test that would reach it.

=========================================== ==================================
Behaviour not reached                       Test that would reach it
=========================================== ==================================
A TAP access started while the previous     A camera test that starts a TAP
one is still busy (``OVERRUN`` set)         access before the last one ends
Abort while the start waits for the grant   ``lbist_abort`` and
to fall, in the pin-map check, in the       ``stream_abort_shift`` with an
release of the clocks and in the end        abort placed in each of these
settle, and an abort pending at the start   states
A train of two pulses cut short by an       ``stream_abort_pulse`` with the
abort                                       abort written at least two
                                            functional cycles before the
                                            second pulse
Capture program that names one domain in    A register test that programs it
two slots                                   and expects the start refused
``tlast`` on the second header beat or      A ``stream_proto`` code for each
inside a payload, and a beat offered when
no session is open that is still waiting
when one opens
Snapshot overflow beyond 32 snapshots, and  An LBIST run with more than 32
APB reads of the ring words of the          snapshots that reads every
``SNAP_DATA`` window                        ``SNAP_DATA`` word
Chains of one cell, and a stall at the      A stream session with ``L`` = 1,
first advance after a capture window        and ``stream_egress_full`` with
                                            the sink stopped at a window close
=========================================== ==================================

Run time
--------

The two instrumented builds take most of the time of ``make coverage``, and
the runs are short. The figures in the table below were measured with
``COVERAGE_JOBS=2`` on the shared machine, whose other jobs held the load
average at 11 to 16 on eight cores, so the CPU times are the figures to
compare. Each build was made alone, and the runs, merge and report were
then timed by ``make coverage`` with both binaries in place. These figures
were taken before the changes described in this section.

================================ ========== ==========
Step                             Wall time  CPU time
================================ ========== ==========
Central-compute build, Verilator 129 s      131 s
Central-compute build, C++       453 s      783 s
Camera build, Verilator          61 s       62 s
Camera build, C++                251 s      445 s
78 runs (longest 47 s)           412 s      705 s
Merge                            0.9 s      0.8 s
Report                           0.3 s      0.2 s
================================ ========== ==========

The C++ of each build is compiled in the job slots of the calling make, one
file per job. The changes in the table below were measured against this
state. The merge and the report take about a second, so they were left as
they are.

================================== =========================================== ==========
Change                             Measured                                    Outcome
================================== =========================================== ==========
All C++ at ``-O0``                 Central-compute C++ 783 s to 453 s of CPU   Not taken
                                   time, but six runs took 7 to 13 times as
                                   long (``lbist_abort_phases`` 14 s to 116 s)
Model code at ``-O2``              The first 39 central-compute files took     Not taken
                                   1.95 times the CPU time of ``-O1`` (743 s
                                   against 381 s). The runs were not timed.
Cover modules without line and     Central-compute C++ source 141.4 MB to      Taken
branch points                      134.8 MB, CPU time of the eight longest
                                   central-compute runs 236.8 s to 228.7 s
                                   (the same runs on both binaries, side by
                                   side), reports of those runs identical
Longest runs first                 Not timed alone, because it changes only    Taken
                                   the order of the goals
================================== =========================================== ==========

With cover-module points off, the central-compute build took 937 s of CPU
time against 914 s, which is within the spread of the shared machine. The
time that Verilator alone took for the same work rose from 131 s to 147 s
over the same period.

After these changes, ``make coverage COVERAGE_JOBS=4`` was run whole, with
the build folders of both testbenches removed. It passed in 1,549 s of wall
time and 2,681 s of CPU time, under a load average of 8 to 22 (15.6 on
average) on eight cores from other jobs. Verilator took 572 s of wall time
and 217 s of CPU time for the central-compute testbench, against 129 s and
131 s before, so this run measures the load of the machine rather than the
target. Its report equals that of the run before the changes in every
figure. The table below gives both. The time of ``make coverage`` in
``.ci/run``, which merges the runs of ``make test``, is given in the
Continuous Integration section.

==================== ========================= =========================
Figure               Before                    After
==================== ========================= =========================
Lines                2909/2959 (98.3%)         2909/2959 (98.3%)
Branches             799/818 (97.7%)           799/818 (97.7%)
Cover points         5 of 5 hit                5 of 5 hit
Covergroup bins      194 hit, 13 excluded      194 hit, 13 excluded
                     of 207                    of 207
==================== ========================= =========================

Fixture core at the top level
=============================

The test ``lbist_fixture`` runs LBIST on the fixture core (see the Fixture
Core datasheet) behind partition 0 of the central-compute testbench. It
checks the LBIST path against a real scan design, whose captures come from
the gate-level netlist of the fault-coverage flow instead of the capture
function of the testbench package.

Connection
----------

The testbench holds one ``wjr_fixture_core`` in every test. The connections
are given in the table below.

=============================== =================================================
Fixture port                    Connection
=============================== =================================================
``i_clk``                       ``o_part_clk[0]`` with ``+FIXTURE``, low otherwise
``i_scan_en``, ``i_test_mode``  ``o_scan_en[0]``, ``o_test_mode[0]``
``i_scan_in``                   ``o_scan_in[0]``
``i_rst_n``                     Low with the core reset of every ``apply_reset``,
                                then held high
Functional inputs               Tied to zero, outputs left open
``o_scan_out``                  ``i_scan_out[0]`` with ``+FIXTURE``, with every
                                unknown flag of partition 0 low
=============================== =================================================

Without ``+FIXTURE`` the scan-out of partition 0 and its unknown flags come
from the partition model as before, and the fixture core gets no clock edge.
An abort can change scan enable on a shift edge in zero-delay simulation,
and the shift assertion of the scan bank would then fail in tests that do
not use the core. Every test of the testbench runs on the same binary.

Configuration
-------------

The configuration is written once, as plusargs, in
``dv/tests/cases/fixture_lbist.args``. The fault-coverage rules read the same
file to build the loads and captures, and ``test-lbist-fixture`` passes it to
the simulation. Its values are listed below.

============== ===================== ===========================================
Plusarg        Value                 Meaning
============== ===================== ===========================================
``+PATTERNS``  48                    LBIST patterns
``+SEEDS``     16 entries            Seed table, 64-bit hex, comma separated
``+RELOAD``    16                    Reload interval (reloads at patterns 16, 32)
``+PROGRAM``   ``1:2,3:3,0:2,2:2``   Capture program, ``domain:pulses`` in slot
                                     order
============== ===================== ===========================================

Partition 0 is the only active partition. Its ``CHAIN_LEN[0]`` is the
longest fixture chain, and the other chain lengths follow from the fixture's
chain map. No static mask, mask-table entry, snapshot or checkpoint is used,
and low-power fill is off. Each seed draws the functional clock periods (250
to 480 MHz) and phases, the shift ratio (240 or 120 MHz), both settle counts
and the safety-manager delays.

Expected values
---------------

The fault-coverage rules write ``loads.hex``, the load of every bank cell for
every pattern from the reference model, and ``captures.hex``, the bank state
after the capture program of every pattern, simulated on the Yosys netlist of
the fixture core. The test runs ``wjr_ref_lbist`` on partition 0 with a
capture hook that compares the model's load of pattern ``k`` with line ``k``
of ``loads.hex`` and returns line ``k`` of ``captures.hex``. The model's
signature is programmed as ``GOLDEN[0]``.

Checks
------

The test makes two LBIST runs under the safety-manager handshake, with the X
monitor and the clock monitor on. Their checks are listed below.

=========== ===================================================================
Run         Checks
=========== ===================================================================
Good        Result PASS, ``o_sm_pass`` high, ``RESULT`` 0x0001, ``MISR[0]``
            equal to the model's signature and to the polynomial division of
            ``misr_div.py``, an empty fail log. The bank state at the end of
            every load equals the line of ``loads.hex``, and the bank state
            after every capture equals the line of ``captures.hex``, so the
            RTL and the gate-level netlist capture alike. Every window gives
            each domain its programmed pulses.
Stuck       One bank cell (``cells_r`` bit) is held at a level that differs
            from its good capture in at least one pattern. The testbench
            writes the level into the cell when the run starts and again 1 ps
            after every edge of the cell's clock, so every reader samples it
            at the next edge. The cell is one of
            16 candidates per domain, spread over chains and cell positions,
            and the seed chooses the domain, the candidate and the pattern
            whose capture sets the level. The cell holds the level at every
            fall of scan enable. Result FAIL, ``o_sm_pass`` low, ``RESULT``
            0x0100, ``MISR[0]`` different from the good signature, and exactly
            one golden fail record of partition 0 that holds the ``MISR[0]``
            read.
=========== ===================================================================

Results
-------

``make test-lbist-fixture`` passes on seeds 1 and 2 with the results below.
Both seeds read the same good signature, because the configuration file
fixes the patterns, and each run of the binary takes about 4 s.

====== ===================== ============================== =====================
Seed   Good signature        Stuck cell and level           Good captures that
                                                            differ from the level
====== ===================== ============================== =====================
1      0x1D993A3620A64103    ``u_bank2.cells_r[465]``, 1    22 of 48
2      0x1D993A3620A64103    ``u_bank0.cells_r[205]``, 1    24 of 48
====== ===================== ============================== =====================

Limits
------

The signature of the stuck run is not predicted. A stuck cell also sets
every cell between it and the scan-out end during the load, and the
gate-level capture of that state is not computed, so the stuck run checks
the failing result and the fail record but no signature. The design
assertions are off during the stuck run, because Verilator applies
``$assertoff`` to every assertion rather than to the fixture core alone, and
the shift assertion of the scan bank reports the stuck cell. The X monitor
and the clock monitor stay on. Only partition 0 is active in both runs, so
the check that the defective partition fails alone rests on ``RESULT``.
Isolation between active partitions is covered by ``lbist_defect`` with the
partition model.

Formal proofs
=============

``make formal`` runs four SymbiYosys proofs at small sizes. The dual-clock
FIFO ordering proof (``formal-fifo-dc``) is described in the Wajir-LBIST
Shared Primitives document. The abort bound proof (``formal-abort``), the
gate-exclusion proof (``formal-retake``) and the expected-bit order proof
(``formal-compare``) are described here. Every property of these is written
twice, as a one-expression assertion for the proof and as a concurrent
assertion that a Verilator run of the same harness checks with random clocks
or random stimulus.

Abort harness
-------------

The harness ``wjr_abort_formal`` holds ``wjr_clk_ctrl`` of the
central-compute build (divider, no tester-clock mux) with two partitions
(``WJR_NUM_PARTITIONS`` = 2) and all four functional domains, each on its own
free clock. A proof step is half a core cycle, so the core clock toggles on
every step. A functional phase lasts 1 to 10 steps. This covers every
functional clock from 480 MHz down to 48 MHz against the 480 MHz core clock,
with its edges on a grid of half a core cycle, at any phase on that grid and
with a new length in every phase. Edge ``c`` is the core
edge that samples ``i_abort`` while the controller is in the hand-over or in
a session, and the checker ``wjr_abort_check`` counts core edges from it to
the end of an 80-edge window.

The harness drives the controller as listed below.

================== ============================================================
Input              Behaviour
================== ============================================================
Core reset         Held for the first 12 edges of every clock, then released
                   for good, so that the unreset interlock flops have settled
Functional resets  Free on every step
Configuration      ``SHIFT_DIV`` of 2, 4 or 8, any partition enables and any
                   valid capture program, changed only while the clocks are
                   released and no take is pending
Take and abort     ``i_abort`` free on every step. Once sampled, the take is
                   withdrawn only in a session, after the release or together
                   with an abort, and it does not rise again inside the window.
Sequencer          Advances, scan enable and capture starts free on every
                   ``clk_shift`` edge, except that no advance is issued from a
                   capture start until the edge after its done is seen, and a
                   start is issued only in a session
================== ============================================================

Properties
----------

The properties are listed below with the name of their concurrent form. A
functional pulse passes when the OCC's functional branch register was set in
the low phase before it, so a pulse of a capture train cut short by the abort
never counts as a return.

=================================================== ============================
Property                                            Concurrent assertion
=================================================== ============================
``o_scan_en``, ``o_test_mode`` and ``o_clk_taken``  ``a_abort_outputs_low``
low from edge ``c`` to the end of the window
``clk_shift`` low from edge ``c + 2`` until         ``a_abort_divider``
``o_clk_released``
Shift gate of every OCC closed from edge ``c + 2``  ``a_abort_shift_closed``
The last functional pulse before edge ``c + 64``    ``a_abort_bound``
passed on every ``o_part_clk``
Every functional pulse from edge ``c + 64`` to the  ``a_abort_stays_functional``
end of the window passes
Shift and functional gates of an OCC never enabled  ``a_gates_exclusive``
together
Every pulse of ``o_part_clk`` is one whole high     ``a_pulse_rise``,
phase of the functional clock or of ``clk_shift``   ``a_pulse_fall``
=================================================== ============================

The last two rows are checked here by the assertion run only. The
gate-exclusion proof below proves both for one OCC at all times.

The bound is proved in two steps. Task ``timing`` proves on the checker alone
that every domain has at least four functional rising edges after edge
``c + 2`` and before edge ``c + 64`` (``a_abort_edge_count``). Task ``bound``
assumes this and proves that from the fourth of these edges on every
functional pulse passes (``a_abort_return_edge``), which gives the bound,
together with the other properties of the return. After edge
``c + 2`` the shift gate is closed, so the gates cannot overlap from then on.

The environment leaves out three cases on purpose. A functional clock that
stops, the tester-clock mux of the camera build and a core reset as the
abort event are not part of the harness, and the abort bound is proved for
running functional clocks only, as the specification states it. A take that
is withdrawn during the hand-over and raised again within a few functional
cycles is also left out of task ``bound``. The gate-exclusion proof below
covers it.

Results
-------

The tasks of ``formal-abort`` gave the results below. They run two at a time
(``sby -j 2``), and the times come from one run of ``make formal`` on the
shared machine, with a load average of 12 to 14 on eight cores. That run
passed in 373 s: 201 s for these tasks, 21 s for their assertion run, 80 s for
``formal-retake`` and 70 s for the FIFO proof. Task ``cover`` shortens the
power-up reset to 4 edges of every clock so that its traces stay short. The
clocks are released only once every OCC's heartbeat has changed seven times
after the reset, so the checks begin at step 37. The cover of an abort while
a capture pulse is enabled is then reached only at step 46, so it runs in its
own task ``cover_capture`` (``make formal-abort-deep``) outside ``make
formal``. Its time comes from one run of that target on the same machine.
The cover tasks use bitwuzla, which reaches these covers sooner than yices,
and write a witness file but no VCD, because writing a VCD of a trace takes
bitwuzla longer than the search.

================= ============================== ================================ ========
Task              Engine                         Result                           Time
================= ============================== ================================ ========
``timing``        ``abc pdr``                    Proved, unbounded                28 s
``bound``         ``abc pdr``                    Proved, unbounded                161 s
``cover``         ``smtbmc bitwuzla``, depth 42  Checks enabled at step 37, an    201 s
                                                 abort at step 40
``cover_capture`` ``smtbmc bitwuzla``, depth 80  An abort while a capture pulse   110 s
                                                 is enabled at step 46
================= ============================== ================================ ========

A task of this harness that asserted whole pulses from edge ``c + 2`` on was
left undecided by ``abc pdr`` after 15 minutes. It was dropped, because the
gate-exclusion proof below proves whole pulses at all times, before and after
an abort.

Assertion run
-------------

``formal-abort-sva`` builds the harness with the testbench ``wjr_abort_tb``
and runs it on seeds 1 to 4. Every clock edge falls on an 80 ps grid, the
core clock has a period of 2,080 ps and each functional phase takes its own
length between 1,040 and 10,400 ps, from a fast, a slow or a wide range
chosen per domain and session. The sample clock samples between grid points.
Each seed runs 240 sessions, which cycle through five endings: an abort in
the hand-over, during shift, during a capture or at a random point, and a
release. A run fails unless it aborts at least once in each of the three
phases. In ``formal-abort-sva`` functional resets are applied only while the
clocks are released. ``formal-abort-sva-reset`` runs seeds 5 to 8 with
``+FUNC_RESET_ANYTIME``, which also resets functional domains inside
sessions, and the testbench then aborts the session one core cycle after
``o_func_reset``. It runs in ``make test``. The two targets gave the results
below.

========================== ====== ============================ ==============
Target                     Seeds  Aborts (hand-over, shift,    Functional
                                  capture)                     clocks back
========================== ====== ============================ ==============
``formal-abort-sva``       1 to 4 189 to 194 (44 to 51, 61 to  41 core cycles
                                  70, 62 to 71)                at most
``formal-abort-sva-reset`` 5 to 8 201 to 209 (53 to 55, 68 to  41 core cycles
                                  73, 63 to 67)                at most
========================== ====== ============================ ==============

Gate-exclusion harness
----------------------

The shift and functional gates of an OCC must never be enabled together,
which means that the latches of ``u_shift_gate`` and ``u_func_gate``
(``enable_latched``) never both hold a one. This is a property of one OCC.
The harness ``wjr_retake_formal`` therefore holds the hand-over
``wjr_clk_handover``, one ``wjr_occ`` as domain 0 with its interlock,
heartbeat, pulse generator and gates, the divider ``wjr_shift_div`` and
``wjr_clk_part_out``, which forms the shift-gate enable and the shift-gate
status from the session flop. The answers of domains 1 to 3 (shift-ready,
echo and heartbeat) are free inputs. The reset controller and the capture
routing of ``wjr_clk_ctrl`` are not in the harness, and their outputs are
free inputs or models, as listed below.

A proof step is half a core cycle, so the core clock toggles on every step.
The functional clock may toggle or hold on every step, so a functional phase
lasts one step or longer without limit. This covers every functional clock
from 480 MHz down to a stopped clock, with a new phase length in every
phase. A functional edge falls on a step with a rising or a falling core
edge, and the flops of each side take the other side's values from before
the step, so every order of functional edges and rising core edges is
covered. ``clk_shift`` comes from the divider.

The inputs of the harness behave as listed below. The last column names the
behaviour of the block's real environment that an input leaves out.

================== ====================================== =====================
Input              Behaviour                              Left out
================== ====================================== =====================
Core reset         Low on the first three core edges,     A first reset after
                   then free on every step. It drives     power-up shorter
                   the hand-over, the divider and         than three core
                   ``wjr_clk_part_out`` directly, so it   edges
                   stands for any output of the core
                   reset synchronizer.
Take and abort     Free on every step                     None
Shift clock        The divider of the central-compute     The tester clock of
                   build, with its ratio and the ratio-2  the camera build and
                   force of the internal reset free on    its mux
                   every step                             (``wjr_clk_tester``)
Functional reset   Reset of the pulse generator and the   None
                   heartbeat free on every step
Domains 1 to 3     Shift-ready, echo, heartbeat and       None
                   functional reset report free on
                   every step
Partition enables, Free on every step                     None
pulse count
Stopped-clock      The limit counter of the hand-over is  None
limit              a free value on every step (a Yosys
                   ``cutpoint``), so the limit may
                   expire in any cycle
Sequencer          Advances free on every ``clk_shift``   None
                   edge, except from a capture start
                   until its window closes. A start is
                   issued only in a session. The window
                   closes outside a session, by a free
                   choice from the ``clk_shift`` edge
                   that sees the OCC's done through a
                   two-flop synchronizer, or at any time
                   if the OCC took no start in it.
Start of the OCC   Free on every step while the           A late done toggle
                   hand-over is in ``ST_RELEASE``,        of the previous
                   ``ST_FUNC``, ``ST_ABORT`` or           slot's domain in
                   ``ST_DONE``, and at most once in each  ``ST_TAKE`` or
                   capture window of a session            ``ST_SETTLE``
================== ====================================== =====================

Four of these need a word. The reset of the first row is only where the
checks begin, because before it the interlock, the gate latches and the
divider hold power-up values. With the tester clock the shift-gate status
follows the mux's own hold signal instead of the divider's phase, and the
exclusion with that clock rests on ``make test-clk`` (tester variant) and the
camera top-level tests. The sequencer leaves its capture window at the edge
that sees the done of the last slot and then raises scan enable and waits
its settle cycles before the next advance, which the model allows.
The start of the OCC is the sequencer's toggle in slot 0 and the done toggle
of the previous slot's domain in a later slot. A done toggle of another
domain after an abort or a release comes before that domain returns its even
echo, and so before the next take. The one exception is a domain that was
left late with its clock stopped inside a pulse train and whose clock runs
again during the next hand-over. Its done toggle can then start a train in
the OCC during ``ST_TAKE`` or ``ST_SETTLE``. That case is left out, because a
late domain keeps ``all_ready`` low, so no session and no shift gate can
follow until the next abort, and with the other domains free the harness
cannot show this.

Properties
----------

The proof takes the exclusion, whole pulses and the strengthening invariants
together as one assertion, so that each strengthens the others in the
induction, and checks them from the third core edge of the first reset on.
The Verilator run checks each as its own concurrent assertion. The
hand-over's own ``a_take_heartbeat`` (no take steps a domain whose heartbeat
count is short) is proved in the same task.

=================================================== ===========================
Property                                            Concurrent assertion
=================================================== ===========================
Shift and functional gate latches of the OCC never  ``a_retake_exclusive``
enabled together
Every pulse of each partition clock of the OCC      ``a_retake_pulse_rise``,
rises with the functional clock or ``clk_shift``    ``a_retake_pulse_fall``
and falls with the clock that it rose with
37 strengthening invariants, listed below           ``a_retake_invariant``,
                                                    one per invariant
=================================================== ===========================

The invariants number the stages of domain 0's take count as listed below.

===== ================================== =====================================
Stage Register                           Clock
===== ================================== =====================================
0     ``u_core_sync`` stage 0            Functional
1     ``code_sync``                      Functional
2     ``code_prev_r``                    Functional
3     ``code_branch_r``                  Functional
4     ``code_ready_r``                   Functional
5     ``u_ready_sync`` stage 0           Core
6     ``u_ready_sync`` stage 1 (echo)    Core
===== ================================== =====================================

The invariants fall into the groups below.

* Once the heartbeat count of domain 0 is reached, every stage holds a take
  count that lags the core's count by at most two Gray steps, and later
  stages are never ahead of earlier ones. A lag of two occurs only with an
  even core count, after a withdrawal.
* Once the count is reached, an open functional branch never goes with equal
  odd counts in stages 2 and 3, and a low shift-ready never with equal odd
  counts in stages 3 and 4. In stages 5 and 6 a low ready never goes with an
  odd echo that equals the core's count. A withdrawal opens the functional
  branch one edge before the echo names it, so a low ready can travel with
  an odd echo that the core has already left behind.
* Until the count is reached the core's count is zero. Once ``n`` heartbeat
  changes have been made since the reset (counted, on their way through the
  core's synchronizer, or not yet sampled), a zero count has reached stage
  ``n - 2`` or further, for ``n`` from 2 to 6. Seven changes in the core's
  synchronizer mean that it has reached stage 5, and seven counted changes
  that it has reached stage 6.
* The session and stop flags follow the state of the hand-over, the core's
  count is odd only in the hand-over or a session, and in ``ST_SETTLE`` and
  ``ST_SESSION`` domain 0 is not late, holds an odd count, has reached its
  heartbeat count and is counted ready.
* The phase register of the divider equals ``clk_shift``. A shift gate latch
  that holds an enable goes with a set shift-gate status or enable. Stage 0
  then carries a set status or the same odd count as stage 1, stage 1 a set
  status or the same odd count as stage 2 (``take_held``), the functional
  branch is closed, shift-ready is high and the heartbeat count is reached.
* In a session outside a capture window the OCC's pulse generator is idle.
  No train is running, its start synchronizer and start flag agree, and its
  done toggle agrees with the first two flops of the sequencer model's done
  synchronizer.

Results
-------

The tasks of ``formal-retake`` gave the results below. ``make formal`` runs
all three, two at a time (``sby -j 2``), and the times come from the run of
``make formal`` given under the abort results. Each cover task stops at the
first step that reaches its last cover.

============== ============================== ================================ ========
Task           Engine                         Result                           Time
============== ============================== ================================ ========
``retake``     ``abc pdr``                    Proved, unbounded                80 s
``cover``      ``smtbmc bitwuzla``, depth 60  Shift gate enabled in a session  11 s
                                              at step 52
``cover_deep`` ``smtbmc bitwuzla``, depth 90  A capture pulse in a session at  50 s
                                              step 58, a shift gate enabled
                                              in a session after a core reset
                                              that met a take in the interlock
                                              at step 84
============== ============================== ================================ ========

The lag-of-two rule and the idle pulse generator were added with the take
filter. On a copy of the harness without them, ``abc pdr`` still proved
``retake``, but in 198 s of process time against 93 s with them, each task
run alone with ``sby -j 1`` on the shared machine. Before the take filter,
and without the cut point of the limit counter, ``abc pdr`` had not decided
a version of ``retake`` without the whole-pulse property when its run was
stopped after 6 minutes.

The same harness with the exclusion alone finds the failing case on a copy
of the hand-over without the heartbeat count, where an echo counts as soon
as it equals the core's count. With six functional edges during the first
reset, so that no power-up value is left in the interlock, ``abc pdr`` gave a
counterexample at step 50 in 8 s. In it the OCC samples a take, and core
resets return the core's count to zero while that count is still in the
interlock. After a new take the core accepts the stale echo, with its ready,
as the answer, opens the shift gate, and the functional branch opens when
the zero count reaches it.

Assertion run
-------------

``formal-retake-sva`` builds the harness with the testbench ``wjr_retake_tb``
and runs it on seeds 1 to 4, 400,000 core cycles each, in ``make test``.
Every clock edge falls on an 80 ps grid and the core clock has a period of
2,080 ps. Each functional phase takes its own length between 1,040 and
10,400 ps, from a fast, a slow or a wide range that changes now and then, and
one phase in 200 lasts up to 320 ns, so the clock stops for up to 150 core
cycles. The take, the abort, the advances, the capture starts and window
closes and the functional reset change at random, and the start of the OCC
follows the rule of the proof. The core reset comes as a pulse of one to four
core cycles, ten times as often in the hand-over or in a session as outside
them, and the take rises again at once after it more often than not. Domains
1 to 3 answer one core cycle behind their counts, and now and then later. The
assertions of the RTL run as well. A seed passes with no failed assertion
and at least 500 sessions, 100 retakes (sessions that follow a core reset
taken while the OCC's interlock held an odd count), 200 capture starts of the
OCC and 50 stopped phases. The results are listed below.

====== ========== ========= ========== ===============
Seed   Sessions   Retakes   Captures   Stopped phases
====== ========== ========= ========== ===============
1      1,287      911       1,847      1,018
2      1,221      886       2,077      1,118
3      1,180      842       1,583      899
4      1,189      834       1,734      993
====== ========== ========= ========== ===============

Against a copy of the hand-over without the heartbeat count, the same run
without the invariants (which rest on the count) failed
``a_retake_exclusive`` on seeds 1 and 2 and the hand-over's
``a_released_caught_up`` on seeds 3 and 4.

Expected-bit order harness
--------------------------

The harness ``wjr_compare_check`` holds, for one partition of a compare
session, the shift-side unpacker ``wjr_stream_unpack`` and the per-partition
decode and expected stage ``wjr_seq_part``, with both RTL files as they are.
A packet source stands for the read side of the ingress FIFO. It offers the
words of pattern packets 0 to ``N-1`` and of the unload packet, in the format
of the ingress FIFO words given in the Wajir-LBIST Stream Port Design
document and with the sizes and order of Compare packets in the
specification. Each word is offered in any cycle or withheld, the mask room
is free, and every payload bit outside the tracked cycle below is free. The
sequencer control is not included. A model written from the specification
(Pattern timeline, Compare and mismatches) proposes the steps to
``wjr_seq_part``: ``W`` warm-up steps, loads 0 to ``N-1`` of ``L`` advances
and the observation step after the last advance, ``W`` warm-up steps in
every window but the last, and the final pass. A step is issued when
``wjr_seq_part`` is ready, which it derives from the unpacker's ``o_ok`` and
``o_pair_ok``, and a free stall input is low. Stalls can therefore fall
anywhere, also between an expected pop and its compare. The model does not
wait for ``o_next_ok``, so it issues every order that the sequencer issues
and more.

One expected cycle is tracked. A free choice, held from the first cycle,
names packet ``k`` (1 to ``N``, where ``N`` is the unload packet), step
``i < L_p`` and a value of ``C`` bits. The source writes the value into that
cycle of the payload, which is cycle ``W + i + max(0, i - (L - L_p))`` of a
pattern packet and cycle ``i`` of the unload packet. The properties are
listed below, each as an immediate assertion for the proof and as a
concurrent assertion for Verilator.

============================== ==============================================
Assertion                      Property
============================== ==============================================
``a_compare_on_observed_step`` ``o_cmp_en`` is high exactly in the cycle after
                               the issue of an observation step ``i < L_p``
                               of an observed load
``a_tracked_at_its_step``      The compare of step ``i`` of response ``k-1``
                               shows the tracked value in the low ``C`` bits
                               of ``o_cmp_expected``
``a_tracked_at_its_count``     The compare whose count since the session start
                               is ``(k-1) * L_p + i`` shows the tracked value
``a_all_compared``             After the final observation step the partition
                               has made ``N * L_p`` compares
============================== ==============================================

Because the choice and the value are free and every other cycle holds free
data, the last three hold only if the ``n``-th compare of the partition shows
the ``n``-th expected cycle written for it, with none skipped or repeated.

The proof is a k-induction, and the harness adds the invariants that make
the properties inductive. The position of the next channel cycle to be
consumed follows from the model's advance count. Expected pops take expected
cycles, and stimulus pops take stimulus cycles. The unpacker's fetch count,
held cycles, next-word size and two packet slots agree with the source and
the consumed position. The tracked cycle sits in the word registers at its
distance from that position and then in the expected stage until its
compare. These invariants name registers inside both RTL files, so a change
of their internals can make the induction fail until the invariants are
revised. The four properties read only ports.

Results
-------

``formal-compare`` runs the two tasks below with ``sby -j 2``. Both take
every ``C`` of 2, 4 and 8, ``1 <= L_p <= L <= 15``, ``W <= 3`` and
``N <= 3`` as free values held from the first cycle, so a packet spans up to
five words. ``WJR_MAX_CHAIN_LEN`` = 31 narrows the counters. At 15 the
unpacker's cycle counts, one bit wider than a chain length, cannot hold
``W + 2 * L_p`` = 33, so that size was not used. The times come from one run
of ``make formal-compare`` on the shared machine with a load average of
about 27 on eight cores, which took 103 s.

========= ============================== ================================== ========
Task      Engine                         Result                             Time
========= ============================== ================================== ========
``order`` ``smtbmc bitwuzla``,           Proved, unbounded                  101 s
          k-induction depth 4
``cover`` ``smtbmc bitwuzla``, depth 40  The tracked cycle in the unload    71 s
                                         packet at step 10, a tracked
                                         compare after a stall at step 11,
                                         a pair split over two words that
                                         pops the tracked cycle at step
                                         16, and a session of three
                                         patterns with pad and warm-up
                                         cycles at step 21
========= ============================== ================================== ========

``abc pdr`` left the properties without invariants undecided, on a fixed
configuration and on free ones, when its runs were stopped after 10 to 12
minutes. With ``L <= 6`` the induction failed at depths 2 and 3, so depth 4
is used. For that smaller task ``smtbmc yices`` took 96 s and bitwuzla
19 s, in separate runs on the same loaded machine.

The harness leaves out the following, each covered elsewhere or not at all.

* One partition only. A stall caused by another partition is one more stall.
* No clear step, abort or reset during a session.
* The ingress parser and the FIFO itself. FIFO order is the FIFO proof's.
* The sequencer control (``wjr_seq_ctrl``), including its wait for
  ``o_next_ok`` and its last-pattern flag from ``o_last``. Its steps are
  modelled.
* The slice compare of ``o_cmp_expected`` with the compactor output, and the
  fail path.
* ``o_last``, ``o_next_ok`` and the mask words, which are not checked.

Assertion run
-------------

``formal-compare-sva`` builds the same harness with the testbench
``wjr_compare_tb`` and runs it on seeds 1 to 4 in ``make test``. Each seed
runs 3,000 sessions with the full package sizes, a random ``C``,
``1 <= L_p <= L <= 40``, ``W <= 8`` and ``N <= 6``, a random tracked cycle,
and per session a word offer rate of 20 to 100%, a stall rate of 0 to 60%
and a mask room rate of 30 to 100%. The assertions of both RTL files and
the invariants of the proof run as well. A seed passes with no failed
assertion, every session done within 20,000 cycles with ``N * L_p``
compares, and at least one pair split over two words, one tracked compare
after a stall, one tracked cycle in an unload packet and one session with
pad cycles. The results are listed below. The run took 11 s with its build.

====== ========== ========== ============== =========================
Seed   Sessions   Compares   Split pairs    Tracked after a stall
====== ========== ========== ============== =========================
1      3,000      159,906    5,539          70
2      3,000      165,543    5,814          61
3      3,000      164,486    6,248          54
4      3,000      164,452    6,059          61
====== ========== ========== ============== =========================

The faults below are deliberate test bugs, each applied to a copy of the
tree and never to the product. On both copies task ``order`` ended with an
induction failure (an undecided proof, so the target fails). A bounded run
of the properties alone, with the invariants left out by
``WJR_COMPARE_NO_INVARIANTS`` and depth 40, found a counterexample in which
``a_tracked_at_its_step`` and ``a_tracked_at_its_count`` fail at step 11.
In the assertion run on seed 1 ``a_invariants`` failed first. With the
invariants left out, the assertion of the RTL named below failed first, and
with those assertions left out as well (``SYNTHESIS`` defined for the copy)
``a_tracked_at_its_count`` failed.

===================== ==================================== ===========================
File                  Fault                                RTL assertion, seed 1
===================== ==================================== ===========================
``wjr_seq_part``      No expected pop on unload cycle 1    ``a_compare_has_expected``
                      (``exp_need`` also requires
                      ``i_step.index != 1``)
``wjr_stream_unpack`` An expected pop consumes two         ``a_pair_in_packet``
                      channel cycles (``pops`` counts
                      ``2 * i_exp_pop``)
===================== ==================================== ===========================

Mutants
=======

``make mutants`` runs the rows of ``dv/mutants/mutants.csv``. Every row is a
deliberate test bug, a one-line fault of the RTL given by its file, line, old
text and new text, and names the test that must catch it. The script
``scripts/mutants.py`` copies the tracked tree for each row, applies the row
to the copy and runs the row's full test there with ``make``. The line is
the present line of the old text. When an edit above it moves that text, the
script still finds it through the diff from the file as it stood when the
row last changed, and the row is then given its new line. The draw can
be limited to the lines changed since a git revision (``--since``), which is
how the rows of weighted fill were drawn. The options ``--ids`` and
``--units`` of ``scripts/mutants.py run`` select rows.

Each test named by a selected row first runs once on an unmutated copy of
the tree. A row is judged only against a test that passes there. The verdicts
of a row are listed in the table below.

========================= ==================================================
Verdict                   Meaning
========================= ==================================================
``killed``                The test failed through one of its checks, an
                          assertion or its cycle watchdog
``equivalent``            eqy proved the copy equivalent (see below)
``survived``              The test passed. This fails the target unless the
                          row is waived
``build error``           The copy did not build. This is no kill
``timeout``               The row ran past the wall-clock limit of 1,800 s,
                          which covers the three builds of ``test-ctrl``
                          beside seven other rows on a loaded host. This is
                          no kill
``host error``            The ``make`` was stopped by a signal, or its log
                          shows a failure of the host, such as a full disk,
                          a file over the size limit or a compiler out of
                          memory. This is no kill
``unmutated test failed`` The test failed on the unmutated copy, so the row
                          was not run
``line gone``             The old text is no longer in its file
========================= ==================================================

Every verdict but ``killed``, ``equivalent`` and a waived ``survived`` fails
the target unless the row is listed as a known issue. A run past the limit
is stopped with all of its processes. A failed unmutated run and a host
error print the last 30 lines of their log.

Every process of a run may write files of at most 2 GiB, so a fault that
makes a testbench report without end cannot fill the disk under the other
runs. Every testbench also prints only its first 100 errors and counts the
rest. The build folder of a copy is removed once its unmutated run has
passed or its row is killed, which keeps the disk in use to the rows that
are running. The free space of the work folder is printed at the start and
the end.

Rows and unmutated runs share the ``--jobs`` slots (all cores for ``make
mutants``). The longest test starts first, by a table of the CPU time of
each test in the script, and a row starts once its unmutated run has ended.
Each ``make`` gets ``-j`` of half the number of slots and a load limit
``-l`` of the number of slots, so that the testbench builds of the last rows
spread over the cores that the slots leave free without loading a full host
further, and the compilers started before the load average rises stay
bounded. The five longest runs
are printed, and the wall and CPU time of every run is written to
``build/mutants/times.txt``.

When ccache is installed, every compile of the runner goes through one cache
in ``build/mutants/ccache`` (Verilator's ``OBJCACHE``, with the folder of the
copies as ``CCACHE_BASEDIR``). The unmutated runs fill it, so a row only
recompiles the C++ files that its fault changes and takes the rest, with the
Verilator runtime, from the cache. Verilator still converts every build in
full. The cache is keyed by the contents of each C++ file and its headers,
so an object of the unmutated tree is never used for a changed file. The
object files and binaries of ``test-ctrl`` for M01, built through a cache
filled from the unmutated tree, were byte for byte the same as those of a
build of the same copy without ccache. Without ccache the runner compiles
every row in full and prints a note. ``.ci/run`` installs ccache.

A row that has a setup ``dv/mutants/eqy/<id>.eqy`` is proved instead of run.
The script writes the setup with the tracked tree as the gold design and the
mutated copy as the gate design and runs eqy on it with two jobs, in a slot
of its own beside the test runs. The row passes only when eqy reports the
two designs equivalent. Its reason stands in the waiver column of the table.

Rows M21 (the functional-branch line of ``wjr_occ``), M56 (a default of the
ingress parser's beat-1 step) and M57 (the per-partition credit loop of the
ingress) left the table because their lines are gone. A row whose old text is no longer in its file is reported as
``line gone`` and fails the target.

Four-state run of the ingress parser
------------------------------------

Verilator reads a bit outside a vector as a defined value, so no two-state
run shows a fault that reads past the end of an array, while Yosys leaves
the value undefined and a synthesized netlist may take either value.
``test-stream-x``, which ``test-stream`` runs before its Verilator runs,
elaborates ``wjr_stream_ingress`` at the shipped size with ``read_slang`` and
``proc`` only, writes it as a Verilog netlist and runs it in Icarus. The
unknown value of an out-of-range read therefore stays unknown in the
simulation. The testbench starts the parser from unknown state, sends three
pattern packets to each of the eight partitions in pattern order with random
gaps between beats, and ends the set. It checks the items below, on seeds 1
and 2.

=========================== ===================================================
Check                       Expected
=========================== ===================================================
Outputs known               ``tready``, every FIFO valid, the protocol error,
                            the end of set and the stray flag are known in
                            every cycle from the start of reset
FIFO words                  Each partition's FIFO receives, per packet, its
                            mask word (mask and last-pattern flag) and then
                            its payload beats unchanged and in order
Protocol                    No protocol error, and the end of set once
Progress                    Every word written within 4,000 cycles
=========================== ===================================================

Equivalence proofs
------------------

Five rows change a value that no output can show, so no test can kill them.
Each is proved equivalent by eqy's ``sby`` strategy with the ``abc pdr``
engine, which gives an unbounded proof. eqy starts the gold design in an
unknown state and accepts any gate value where the gold value is unknown, so
a register without reset is compared only from its first load. Nets that
eqy matches by name between the two designs become cut points with shared
values. The register that the row changes, and every net that decides
whether its value reaches an output, are therefore left unmatched, so that
the difference can only be hidden by the logic itself. The setups are listed
in the table below.

====== ================================ =========================================
Row    Fault                            Setup
====== ================================ =========================================
M17    The capture-chain loop of        ``wjr_clk_ctrl`` with every submodule a
       ``wjr_clk_ctrl`` runs to slot 4  black box, one partition. The extra
       of four                          iteration writes outside the array of
                                        previous domains, which changes nothing.
M33    Reset value of ``stored_r`` in   ``wjr_snap_read``, with ``stored_r`` and
       ``wjr_snap_read`` inverted       ``sel_r`` unmatched. Every use of
                                        ``stored_r`` is gated by a hit flag of
                                        ``sel_r``, which resets to no hit, and a
                                        read loads both.
M38    Reset value of ``overrun_r`` in  Harness ``wjr_tap_network_eqy``: the
       ``wjr_tap_network`` inverted     network under the TAP's own reset
                                        synchronizer and controller, every other
                                        input free, no internal net matched, one
                                        partition. The controller leaves reset
                                        in Test-Logic-Reset, whose first TCK edge
                                        clears ``overrun_r`` before any capture.
M50    Reset and clear of the packet    ``wjr_stream_unpack``, with the three
       size and kind registers of       registers and the valid flags of both
       ``wjr_stream_unpack`` taken      packets unmatched, default partitions.
       only when both are active        The registers are read only while their
                                        valid flag is set, and each flag rises
                                        only in a cycle that also loads them.
M31    The header partition decode of   ``wjr_stream_ingress``, default name
       ``wjr_stream_ingress`` runs one  matching and partitions. The extra
       partition past the end           iteration compares the 3-bit partition
                                        with 8, which truncates to zero, and
                                        writes outside ``part_onehot``, which
                                        changes nothing.
====== ================================ =========================================

Each setup was also run once against a change that an output does show, and
eqy reported each not equivalent: slot ``s`` in place of ``s-1`` on the next
line of M17, ``stored_r`` loaded with one on every read for M33, and
``overrun_r`` set instead of cleared in Test-Logic-Reset for M38, the
fault of M58 and the reset condition of the packet-tracking block changed
to ``&&`` for M50, and the partition compare of the same loop inverted for
M31.
These controls are not rows of the table. eqy's ``sat`` strategy reported the
partition of ``overrun_r`` equivalent although its two reset values differ,
so no setup uses that strategy.

Results
-------

The rows changed for the results above were run with ``scripts/mutants.py
run --ids M17 M31 M33 M38`` on a shared host, and every stream row with
``--units stream``, because ``test-stream`` starts with ``test-stream-x``.
The outcomes are in the table below. The other rows were not run for this
table.

====== ================ =================================================
Row    Test or proof    Result
====== ================ =================================================
M06    ``test-stream``  Killed by the stimulus check (stall inside a
                        window) and the watchdog
M10    ``test-stream``  Killed by assertion ``a_follow_needs_packet``
M11    ``test-stream``  Killed by assertion ``a_no_valid_in_reset``
M15    ``test-stream``  Killed by assertion ``a_out_bound``
M17    eqy              Equivalent
M19    ``test-stream``  Killed by ``test-stream-x`` (end of set seen six
                        times)
M24    ``test-stream``  Killed by assertion ``a_payload_present``
M25    ``test-stream``  Killed by ``test-stream-x`` (no FIFO word for
                        partition 0)
M31    eqy              Equivalent
M33    eqy              Equivalent
M38    eqy              Equivalent
====== ================ =================================================

The proofs took 4 s (M17), 106 s (M33) and 111 s (M38), and the eight
stream rows 11 minutes with two rows at a time. M31 reads no register past
the end, survives ``test-stream``, and ``scripts/mutants.py run --ids M31``
proves it equivalent in 120 s.

Run time
--------

``make mutants MUTANT_JOBS=2`` ran the whole table in one run on the shared
host while a layout run used six of its eight cores (load average 12 to
14). It killed 41 rows and proved 3 equivalent, in 2,173 s of wall time and
4,183 s of CPU time, of which 1,158 s went to the ten unmutated runs. ccache
reported 1,141 hits and 348 misses. With two slots on that host each
``make`` mostly ran one job at a time, so a row's wall time is close to its
CPU time. The time of ``make mutants`` in ``.ci/run`` is given in the
Continuous Integration section.

The table below compares ten rows, one of each test, with the previous
runner, which ran each row serially with no cache. Those rows were run one
at a time with ``scripts/mutants.py run --jobs 1 --ids <row>`` on the same
loaded host. CPU time is user and system time of the row's ``make`` and
everything it started.

====== ================== ============ =========== ============ ===========
Row    Test               Before wall  Before CPU  After wall   After CPU
====== ================== ============ =========== ============ ===========
M01    ``test-ctrl``      191 s        287 s       156 s        153 s
M05    ``test-clk``       220 s        316 s       189 s        188 s
M41    ``test-slice``     99 s         110 s       135 s        137 s
M06    ``test-stream``    90 s         131 s       27 s         23 s
M02    ``test-seq``       32 s         56 s        10 s         9 s
M35    ``test-cam-tap``   0.5 s        0.5 s       0.6 s        0.4 s
M32    ``test-sig``       21 s         34 s        10 s         9 s
M36    ``test-cam-pin``   16 s         26 s        9 s          8 s
M39    ``test-fixture``   17 s         29 s        10 s         9 s
M22    ``test-clk-prims`` 7 s          12 s        4 s          4 s
====== ================== ============ =========== ============ ===========

The 14 rows of ``test-ctrl`` took 133 s to 153 s of CPU time each. Verilator
joins the C++ of each ``test-ctrl`` and ``test-clk`` build into two files
(one per build job), so a fault there still recompiles about half of each
model. M41 took more CPU time than before because ``make -j`` builds both
testbenches of ``test-slice`` before the failing run of the first ends the
target, while a serial ``make`` stops before the second build.

Faults planted for single checks
--------------------------------

The zero-bit DR scans of ``test-cam-tap-states`` (Capture-DR, Exit1-DR and
Update-DR with no Shift-DR) check that such a scan starts no register access
and keeps every SIB setting. To see whether these checks catch a fault,
``wjr_tap_network`` was changed on a copy so that Capture-DR loads zeros into
the SIB shift cells instead of the SIB settings. A scan that shifts the whole
chain replaces the captured zeros, so only a scan without shift takes them
into the SIB settings. ``make test-cam-tap-states`` on the camera testbench
built from the copy failed on seeds 1 and 2, each with 77 of 301 checks
failed. Both checks of the access segment after the empty scans failed (both
SIBs open, and every SIB setting). The check of the captured SIB bits that
every network scan makes failed first, from the first network scan of the
test, so the empty scans are not the only check that catches this fault.

Continuous integration
======================

``.ci/run`` installs the tools and Python packages that are missing, then
runs the make targets of the table below in order and stops at the first
that fails. It prints the time of each step as it ends, and a table of every
step time and the total at the end, also after a failure.

============ ==================================================================
Step         Checks
============ ==================================================================
``lint``     Verilator ``-Wall`` and slang on each shipped build, and Verilator
             ``-Wall`` on the top-level testbenches with their tests, models
             and cover modules and on every unit testbench
``test``     Unit and top-level tests, every seed, known issues apart
``elab``     Yosys elaboration of each shipped build
``coverage`` Line, branch and functional coverage over the top-level tests
``formal``   SymbiYosys proofs
``mutants``  Planted one-line RTL faults against the tests that must catch
             them
============ ==================================================================

The figures below give the time of each step in one run of ``.ci/run``
on a clean clone with an empty HOME, on an eight-core host that also ran a
synthesis and gate-level run of the reduced build for the first ten minutes.
The run passed every step. ``make test`` builds the two top-level
testbenches once, with coverage, and every seed that it runs writes the
coverage data that ``make coverage`` merges, so the coverage step runs only
the targets whose data is missing or older than their binary. Elaboration of
each top and the formal proofs run side by side in sub-makes.

============ ========= ==================================================
Step         Time      Note
============ ========= ==================================================
``test``     816 s     140 targets and no known issue, ``TEST_JOBS=8``
``mutants``  597 s     66 rows
``formal``   132 s
``lint``     112 s     RTL and testbench lint and the RTL format side by
                       side
``elab``     25 s
``coverage`` 9 s       Merge of the runs of ``make test``
Total        1,691 s   Against the aim of about 1,800 s
============ ========= ==================================================

The run used 10,960 CPU seconds (user and system), so on a two-core host it
would take about 95 minutes, mostly in ``test`` and ``mutants``. Its largest
process held 3.7 GB. The longest simulation runs were
``test-cam-access-reset`` (50 s on each of its two seeds),
``test-cam-access-late-reset`` (43 and 42 s) and ``test-lbist-weighted``
(36 s).

Test time
---------

``make test`` hands its goals to one ``make -j`` in a fixed order. The
central-compute and camera testbenches come first, because they gate 111
and 42 of the 156 simulation runs, then the targets of the longest runs
(``TEST_LONG`` in the Makefile, longest first), then the rest. The unit
testbenches are verilated with ``--cc --exe --main`` and compiled by the
same sub-make as the top-level ones, so every C++ file of every build takes
a job slot of ``make -j``. With ``--binary`` Verilator would run a make of
its own with two to eight jobs outside the slots and compile each unit model
as one or two joined files (about 70 s each for the clock controller).

Every testbench of ``make test`` was built once from a clean folder, one
build at a time with ``make -j2``, on the shared machine (load average 12 to
14 on eight cores from other jobs). The largest builds are given in the
table below.

=============================== ====== ======= =====================================
Build                           Wall   CPU     Note
=============================== ====== ======= =====================================
Central-compute testbench       564 s  946 s   Verilator 125 s, then 153 C++ files
Camera testbench                322 s  506 s
Clock controller, two variants  190 s  339 s   C++ at ``-O0``
Register file and control,      190 s  320 s
three variants
Slice, two sizes                71 s   126 s
Fault-coverage case files       61 s   107 s   Loads and gate-level captures
All 20 build steps                     2,872 s
=============================== ====== ======= =====================================

Every target was then run once, one run at a time while one other job of
this work ran beside it. The 156 simulation runs took 2,190 s and the unit targets
171 s. The central-compute runs took 1,779 s of it and the camera runs
409 s. The longest runs are given in the table below.

=================================== ====== =================================
Run                                 Time   Core cycles
=================================== ====== =================================
``test-top-clock-reset``, seed 1    95 s   124,069
``test-top-clock-reset``, seed 2    85 s   124,217
``test-lbist-weighted``, seed 1     85 s   48,746
``test-lbist-weighted``, seed 2     83 s   49,698
``test-top-stream-egress-step``     45 s   49,299
``test-top-stream-timeout-phases``  44 s   81,147
=================================== ====== =================================

On eight cores ``make test`` is therefore bound by its total CPU time of
about 5,200 s rather than by one run. The central-compute build takes
about four minutes before its runs can start. The longest runs take 0.5 to
1.7 ms of wall time per core cycle. Their waits are those that the checks
need (the expiry of the run watchdog in ``stream_timeout_phases``, for
example), and the low-power run of ``lbist_weighted`` is a check of its own
beside the sample of the scan-in statistics, so no stimulus was shortened.
In a ``stream_eight`` run 47% of the samples of
``perf`` fell in one combinational block of the fixture core, which
Verilator evaluated at every core-clock edge of every top-level test,
because the testbench forced bank cells for the stuck-at of
``lbist_fixture``. A copy of the testbench without these forces ran
``stream_eight`` seed 1 in 5.3 s instead of 12 s and ``lbist_weighted`` seed
1 in 57 s instead of 85 s, with the same checks. The testbench therefore
writes the stuck cell after every edge of its clock instead of forcing it
(see `Fixture core at the top level`_).

With this order and the stuck cell of ``lbist_fixture`` written instead of
forced, ``make test`` took 693 s in the ``.ci/run`` of the table above,
against 885 s on eight cores before, and its longest runs were
``lbist_weighted`` (68 s per seed) and ``clock_reset`` (39 and 38 s).
