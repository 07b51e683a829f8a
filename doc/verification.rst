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
one ``PASS`` or ``FAIL`` line. The design assertions are enabled once the
power-up reset has been applied for 20 core cycles, because several
primitives' assertions are not qualified by reset.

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
=========================== ====================================================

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
                          safety manager, partition model and clock monitor
                          (one run)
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
file of its area (``wjr_tests_stream.svh``, ``wjr_tests_lbist.svh`` or
``wjr_tests_cam.svh``) includes it and starts it with one ``WJR_TEST`` line.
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

Measured results
================

The figures below come from the runs of seeds 1 to 4, in which every check
of the tests passed and every seed measured the same figures. The 256-cell
LBIST rows come from seeds 1 and 2, which draw different capture programs.
The eight-partition stream figures are in the Stream mode section.

=================================== ============ ============== ===============================
Figure                              Target       Measured       Make target
=================================== ============ ============== ===============================
Shift cycles per 256-cell pattern,  at most 272  270 (94.8%)    ``test-top-stream``
one partition, 240 MHz shift,       (94%)
60% source valid, four domains of
two pulses at 480 MHz
Shift cycles per 200-cell LBIST     none         212            ``test-lbist-single``
pattern, three domains of 1, 3 and
2 pulses at 480 MHz
Shift cycles per 256-cell LBIST     at most 272  270 (94.8%)    ``test-lbist-keyon-full``, seed 1
pattern, eight partitions, 240 MHz  (94%)
shift, four domains of 2, 4, 1 and
2 pulses at 480 MHz
Same, four domains of 2, 2, 4 and   at most 272  272 (94.1%)    ``test-lbist-keyon-full``, seed 2
4 pulses at 480 MHz                 (94%)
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

======================= ============================ ==================================================
Test                    Make target                  Stimulus and checks
======================= ============================ ==================================================
``lbist_single``        ``test-lbist-single``        One partition, twelve patterns, reloads, fill, a
                                                     mask entry, then a stuck-at defect.
``lbist_keyon``         ``test-lbist-keyon``         Eight partitions at 240 MHz shift, 64 to 72
                                                     patterns, four domains in an order other than the
                                                     numbering with one to four pulses, reloads every 5
                                                     to 13 patterns, twelve mask entries, fill weight 1
                                                     to 7, functional clocks of 250 to 480 MHz. Every
                                                     load, capture, window pulse count and signature
                                                     against the model and the division, ``o_sm_pass``
                                                     and ``RESULT``.
``lbist_defect``        ``test-lbist-defect``        Good run and a run with a stuck-at cell chosen to
                                                     show only after the first snapshot window. Every
                                                     snapshot of both runs, the first snapshot whose
                                                     MISR differs against the window the model
                                                     predicts, the first fail record against the first
                                                     failing checkpoint, the defective partition
                                                     failing alone.
``lbist_restart``       ``test-lbist-restart``       Uninterrupted run, then restarts from the snapshot
                                                     of a reload pattern, from a snapshot in mid-run,
                                                     and from a snapshot whose pattern has a mask
                                                     entry, with entries on both sides. Later
                                                     signatures, snapshots, checkpoint records and
                                                     loads against the uninterrupted run.
``lbist_checkpoints``   ``test-lbist-checkpoints``   Checkpoints of two partitions on the same pattern
                                                     and step, defect in the second. Then sixteen
                                                     failing checkpoints and eight failing goldens in a
                                                     start and two restarts, 72 records, so
                                                     ``FAIL_COUNT`` reads 64 and ``FAIL_LOST`` 8.
``lbist_stream_log``    ``test-lbist-stream-log``    Stream session of three partitions through 2, 4 or
                                                     8 channels with checkpoints of every partition and
                                                     a defect in one. Full stream scoreboard and every
                                                     fail record.
``lbist_abort``         ``test-lbist-abort``         Grant revoked mid-shift, between the pulses of a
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
``lbist_handshake``     ``test-lbist-handshake``     Grant seen one cycle before the grant timeout and
                                                     an immediate retry, a grant after the timeout, the
                                                     run watchdog, a reset of each functional domain
                                                     alone in mid-run with an APB access in the first
                                                     cycle after it ends, and a final run that passes.
``lbist_fail_burst``    ``test-lbist-fail-burst``    A stuck-at cell in every partition. All eight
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
``lbist_restart_reads`` ``test-lbist-restart-reads`` A restart with no window reads, then one from the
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
``lbist_keyon_full``    ``test-lbist-keyon-full``    Eight partitions at ``CHAIN_LEN`` 256 and 240
                                                     MHz shift, 8 to 20 patterns, four domains in an
                                                     order other than the numbering with one to four
                                                     pulses at 480 MHz, a snapshot every 2 to 4
                                                     patterns and a reload every one or two snapshot
                                                     intervals, so that a reload and a snapshot fall
                                                     on the same pattern. Loads, captures, pulses,
                                                     snapshots, checkpoints and signatures against the
                                                     model and the division. Its PASS line gives the
                                                     shift cycles per pattern.
``clock_race``          ``test-top-clock-race``      Aborts in the clock hand-over, each followed at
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
``clock_stop``          ``test-top-clock-stop``      One domain's clock stopped mid-shift and on its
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
``clock_double``        ``test-top-clock-double``    A 50 MHz domain with two pulses in slot 0 or 1,
                                                     the others at 480 MHz. Four software aborts in
                                                     stream mode and four revocations in LBIST mode,
                                                     each placed 8 core cycles before to 6 after the
                                                     first pulse of the pair. Every pulse whole, the
                                                     functional clocks back within 64 core cycles of
                                                     the abort edge, result INCOMPL, at least one
                                                     abort edge of each kind between the two pulses,
                                                     and a final session that passes.
``cam_clock_race``      ``test-cam-clock-race``      Camera build. LBIST runs aborted by ``CMD.ABORT``
                                                     or revoked in the hand-over, and tester sessions
                                                     started through the TAP and reset by TRST in the
                                                     hand-over, each followed at once by an LBIST run
                                                     from APB that must pass against the model, at
                                                     480 MHz and at 50 MHz.
======================= ============================ ==================================================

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
============================================ =====================================================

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

Patterns and capture
--------------------

A Verilator harness (``dv/faultcov``) runs ``wjr_ref_lbist`` on partition 0
with the chain lengths of the fixture core and writes the load of every cell
for every pattern, so the patterns are the PRPG, phase shifter and seed
schedule of the specification. The full measurement uses the seed table of
``dv/tests/cases/fixture_lbist.args``, 16,384 patterns and no seed reload,
because 16 entries reloaded every ``R`` patterns repeat after ``16R``
patterns. Low-power fill, static masks and the mask table are off.

The capture program of the full measurement is ``0:4,1:4,2:4,3:4``. Its
slots run in order, and a pulse of domain ``d`` gives every cell of that
domain its functional next state while the other domains hold. During the
capture scan enable is 0, test mode is 1, ``i_rst_n`` is 1 and the
functional inputs are 0. ``i_scan_in`` carries the phase-shifter output of
the ring, which holds through the window after any seed reload, so the
harness also writes for every pattern the scan-in bits of the first advance
of the next load (of the final pass after the last pattern). They matter only
to faults that let a cell take its shift input during the capture. A fault
is detected by a pattern when any cell differs from the good machine after
the whole program. Every cell is unloaded into the MISR, whose aliasing
probability of 2^-64 is neglected.

Fault models
------------

Faults are placed on every kyupy line, stems and fanout branches alike, with
the fault models in the table below. The list is not collapsed.

=========================== ===================================================
Model                       Simulation
=========================== ===================================================
Stuck-at 0 and 1            On every line, in every pulse of the program. A
                            stuck clock pin or clock net holds its flops on the
                            pulses of their domain.
Slow-to-rise, slow-to-fall  On every line except the clock network. The
                            transition is launched by pulse ``i`` and captured
                            by pulse ``i+1`` only where both are consecutive
                            pulses of one slot. The line keeps its launch value
                            in the capture frame in the patterns where it makes
                            the transition, and the later pulses run fault-free
                            on the faulty state. A fault is detected when any
                            launch and capture pair detects it.
=========================== ===================================================

Fault classes
-------------

Every fault that the capture program does not detect falls in one of the
classes below. The classes come from a three-valued analysis of the netlist
in which flop outputs and ``i_scan_in`` are unknown and every other input
takes its session value, with scan enable at 0 (capture) or at 1 (shift). A
line is observable in a mode when some path leads from it to a flop input
(in capture, of a domain in the program) or, in shift, to a flop input or
``o_scan_out``, on which every gate can pass it for some value of its other
inputs. A stuck-at fault is testable in a mode when its line is observable
and is not constant at the stuck value, and a transition fault when its line
is observable and not constant.

=================================== ===========================================
Class                               Rule
=================================== ===========================================
Shift-path class                    Not testable in capture and testable in
                                    shift, or a clock fault that the capture
                                    program misses. This holds the shift leg of
                                    every scan multiplexer, scan enable stuck
                                    at its capture value and the branches to
                                    ``o_scan_out``.
Constant or blocked in both modes   Testable in neither mode: the scan-enable
                                    network for transitions, functional inputs
                                    gated by test mode, and the functional
                                    outputs, which LBIST does not observe.
No same-domain launch and capture   Transition faults on lines that no domain
                                    with two pulses or more both launches (one
                                    of its flops reaches the line) and captures
                                    (the line reaches one of its flop inputs).
                                    These are the paths between domains.
Undetected, structurally testable   Every other undetected fault.
=================================== ===========================================

The headline figures count a fault as detected only where the simulation of
the capture program leaves a scan cell of an unmasked chain group different
from the good machine. The shift-path class is reported on a separate line
and credited by a structural rule: a fault that is blocked or constant in
capture counts there when, in shift mode, it can reach the input of a cell
that has another cell upstream in its chain, or a scan output, because every
unload then carries its effect into the MISR. A fault that only changes the
load of the first cell of a chain is not credited. The shift runs at 240 MHz,
so a credited transition fault of the shift path is tested at the shift
clock and not at the functional clock.

Faults that the analysis finds untestable in capture are not simulated,
because no pulse can carry their effect to a cell.

Simulation
----------

kyupy's two-valued ``LogicSim`` simulates the good machine with every pattern
of a block in its own bit. Faults are simulated one at a time on all patterns
of a block, with the fault injected through ``c_prop`` (``fault_line``,
``fault_mask`` and ``fault_model``) and only the gates of the pulsing domain
that the fault line or a differing flop reaches evaluated. A detected fault is
dropped. The blocks grow from 256 to 2,048 patterns, and the faults are spread
over several processes (``FAULTCOV_JOBS``, 4 by default). Before the run, 300
sampled faults are simulated again on the first block by plain simulation of
the whole netlist through every pulse and must give the same detection, and
300 faults that the analysis skips must stay undetected in that simulation.

The good machine is checked against the RTL. The fixture RTL runs in
Verilator, is loaded through its scan chains from the load file, runs the
capture program and is unloaded through its chains, and every unloaded state
must equal the line of the captures file that kyupy computed on the
netlist. ``make faultcov`` runs this check on the first 256 patterns of the
full set before the fault simulation.

Results
-------

The figures below come from one run of ``make faultcov`` on the fixture core
with its wrapper cells and test points (2,801 cells, 44,383 lines), with the
capture program ``0:4,1:4,2:4,3:4``. The coverage counts every fault of the
list in its denominator. The program of two pulses per domain was not run
again on this version of the core.

========================================= ======== ============
Figure                                    Target   Four pulses
========================================= ======== ============
Stuck-at coverage from the captures       95%      86.69%
Stuck-at, most the captures can reach     95%      86.94%
Stuck-at coverage with shift credit       none     96.69%
Transition coverage from the captures     80%      79.29%
Transition, most the captures can reach   80%      79.70%
Transition coverage with shift credit     none     87.60%
========================================= ======== ============

Both targets are missed from the captures. The stuck-at figure is capped by
the shift legs of the scan multiplexers, which only the shift exercises, and
the transition figure by the scan-enable network and by the wires between
domains, which only inter-domain capture could test. The fault counts are
listed in the table below.

===================================== ========== ============
Class                                 Stuck-at   Transition
===================================== ========== ============
Faults                                88,766     83,156
Detected by the captures              76,947     65,937
Shift path, unload                    8,885      6,904
Shift path, chain load only           1,641      1,130
Scan-enable network                   4          6,174
Test-mode network                     358        556
Reset network                         1          2
Input pins held at zero, and fanout   344        516
Output pins                           220        220
Constant for another reason           80         160
Blocked by a constant side input      64         64
Launch and capture in two domains     0          1,152
Undetected, structurally testable     222        341
===================================== ========== ============

The report (``build/faultcov/report.txt``) groups the undetected, structurally
testable faults by the cells that they reach, and
``build/faultcov/undetected.txt`` lists every undetected fault with its
class.

Files for the top-level test
----------------------------

``make faultcov-case`` builds the loads (``FAULTCOV_CASE_LOADS``) and the
good-machine captures (``FAULTCOV_CASE_CAPTURES``) of the configuration in
``dv/tests/cases/fixture_lbist.args`` under ``build/faultcov/lbist_case``,
from the same netlist and capture model. Both files hold one line per
pattern with the bit of every cell, bit 0 of domain 0 in the least
significant position, as hexadecimal digits. The top-level fixture test
depends on them, so this path runs in CI. ``test-faultcov-rtl`` runs the RTL
check above on every pattern of that configuration.

Code coverage
=============

``make coverage`` measures the line and branch coverage of the shipped RTL,
which is every file of the two build lists except the fixture core, and the
cover points and covergroups of the test plan. It runs in CI after ``make
test``. It builds the central-compute and the camera testbench once each
with Verilator line and user coverage under ``build/coverage``, split and
compiled side by side as in ``make test``, and at C++ optimization ``-O1``.
It then runs every target of ``make test`` whose binary is one of the two
testbenches once on seed 1, each as its own job (``COVERAGE_JOBS``, by
default ``TEST_JOBS``), and merges the data files of the passing runs with
``verilator_coverage``. The runs keep their own options and checks, and
they read the fault-coverage case and the camera cube sets from the build
folder of ``make test``. The testbench, the reference model and the fixture
core are compiled without coverage points.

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
hit. The list holds the entry below.

=============================== ==============================================
Code                            Reason
=============================== ==============================================
Every ``ifndef SYNTHESIS``      Assertions and the counters and flags that
region (46 regions, 87 points)  only the assertions read. Synthesis never
                                sees this code.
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

The all-X chain group has no cover point, because unknown values exist only
in the partition models of the testbench. ``stream_xmask`` and the X monitor
cover it.

Covergroups
-----------

The covergroups below form the functional coverage model. They are bound
into the register file (``wjr_cov_regfile``) and the TAP controller
(``wjr_cov_tap_fsm``) of the coverage build only and sample the ports of
those units, so they see the configuration and status that the design holds
rather than what a test meant to program. A bin counts as hit when any
instance hit it, and every bin must be hit or be excluded with its reason.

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
``cg_reset``        Reset of the TAP controller     TRST or TMS by the state
                                                    group it left (idle, DR
                                                    scan, DR pause, IR scan,
                                                    IR pause), 10 crosses
=================== =============================== ===========================

The model does not yet hold the abort source against the phase it lands in,
the ingress FIFO empty and the egress FIFO full as two separate cases of the
stalled last shift (``c_last_shift_stall`` covers both together), or the
per-pattern mask of a stream packet. Each needs signals inside the sequencer
and the clock controller. The protocol error codes have no bins, and each
code has its own target (``test-top-stream-proto1`` to ``proto7``).

Measured results
----------------

The figures below were measured by the coverage step of one run of
``.ci/run`` on a clean clone, in which all 55 runs passed and the target
passed with the known issues below.

=============================== ================= =================
Unit (folder)                   Lines             Branches
=============================== ================= =================
Clock controller (``clk``)      307/307 (100%)    91/92 (98.9%)
Primitives (``common``)         97/97 (100%)      30/30 (100%)
Registers, LBIST control and    777/813 (95.6%)   202/216 (93.5%)
fail log (``ctrl``)
Pin router (``pin``)            69/69 (100%)      10/10 (100%)
Pattern sequencer (``seq``)     481/486 (99.0%)   118/122 (96.7%)
Signature unit (``sig``)        289/295 (98.0%)   75/76 (98.7%)
Partition slice (``slice``)     82/82 (100%)      20/20 (100%)
Stream port (``stream``)        489/501 (97.6%)   151/152 (99.3%)
TAP (``tap``)                   226/229 (98.7%)   80/80 (100%)
Top level (``top``)             7/7 (100%)        0/0
Total                           2824/2886 (97.9%) 777/798 (97.4%)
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
``c_tap_reset_in_session`` 3
``c_late_entry``           7        Checkpoint entry due before its fetch
========================== ======== ==========================================

Of the 83 covergroup bins, the 17 in the table below were not hit. Each is in
``COVERAGE_KNOWN_ISSUES`` and the known issues of the README, with the test
that would hit it.

=================================== ===== ====================================
Bins not hit                        Count Test that would hit them
=================================== ===== ====================================
``cg_lbist_start`` 60 MHz shift     1     An LBIST test at ``SHIFT_DIV`` 2
``cg_stream_start`` 2 and 4         4     ``stream_eight`` with
channels at 120 and 60 MHz                ``+CHANNELS`` and ``+SHIFT_DIV``
                                          together
``cg_reset`` every group but idle,  12    A camera test that resets the TAP
by TRST and by TMS, and the group         by TRST and by TMS from inside DR
points                                    and IR scans and their pause states
=================================== ===== ====================================

The target took 748 s of wall time on the shared machine (load average 11
to 13 on eight cores) and 1,299 s of CPU time for both coverage builds, the
48 runs and the report. Verilator took 76 s of CPU time on the
central-compute testbench and 39 s on the camera testbench.

Uncovered behaviour
-------------------

The code that no passing run reaches falls into the groups below, each with
the test that would reach it.

=========================================== ==================================
Behaviour not reached                       Test that would reach it
=========================================== ==================================
Pause-DR, Pause-IR and both Exit2 states,   A camera test whose TAP host
a DR scan of zero bits, and Select-IR-Scan  pauses inside DR and IR scans,
to Test-Logic-Reset                         scans zero bits and resets by TMS
                                            from Select-IR-Scan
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
Stuck       One bank cell (``cells_r`` bit) is forced to a level that differs
            from its good capture in at least one pattern. The cell is one of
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
fixes the patterns, and each run of the binary takes about 7 s.

====== ===================== ============================== =====================
Seed   Good signature        Stuck cell and level           Good captures that
                                                            differ from the level
====== ===================== ============================== =====================
1      0xF92235DAFB0E2B09    ``u_bank2.cells_r[465]``, 1    29 of 48
2      0xF92235DAFB0E2B09    ``u_bank0.cells_r[205]``, 0    27 of 48
====== ===================== ============================== =====================

Limits
------

The signature of the stuck run is not predicted. A stuck cell also sets
every cell between it and the scan-out end during the load, and the
gate-level capture of that state is not computed, so the stuck run checks
the failing result and the fail record but no signature. The design
assertions are off during the stuck run, because Verilator applies
``$assertoff`` to every assertion rather than to the fixture core alone, and
the shift assertion of the scan bank reports the forced cell. The X monitor
and the clock monitor stay on. Only partition 0 is active in both runs, so
the check that the defective partition fails alone rests on ``RESULT``.
Isolation between active partitions is covered by ``lbist_defect`` with the
partition model.

Formal proofs
=============

``make formal`` runs three SymbiYosys proofs at small sizes. The dual-clock
FIFO ordering proof (``formal-fifo-dc``) is described in the Wajir-LBIST
Shared Primitives document. The abort bound proof (``formal-abort``) and the
gate-exclusion proof (``formal-retake``) are described here. Every property
of both is written twice, as a one-expression assertion for the proof and as
a concurrent assertion that a Verilator run of the same harness checks with
random clocks.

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

Continuous integration
======================

``.ci/run`` installs the tools and Python packages that are missing, then
runs the make targets of the table below in order and stops at the first
that fails. It prints the time of each step as it ends, and a table of every
step time and the total at the end, also after a failure.

============ ==================================================================
Step         Checks
============ ==================================================================
``lint``     Verilator ``-Wall`` and slang on each shipped build
``test``     Unit and top-level tests, every seed, known issues apart
``elab``     Yosys elaboration of each shipped build
``coverage`` Line, branch and functional coverage over the top-level tests
``formal``   SymbiYosys proofs
``mutants``  Planted one-line RTL faults against the tests that must catch
             them
============ ==================================================================

The figures below give the time of each step. ``lint``, ``elab``,
``formal`` and ``mutants`` were measured by one run of ``.ci/run`` on eight
cores before ``coverage`` joined it and before the testbenches were split,
and the split does not change them. ``test`` and ``coverage`` are estimates
for eight idle cores from the build and run times measured on the shared
machine, given in the next section. No complete run of the present
``.ci/run`` has been timed.

============ ========= ===========================================
Step         Time      Source
============ ========= ===========================================
``lint``     51 s      Measured
``test``     about     Estimate, the measured 1,835 s less the
             640 s     central-compute build saved (about 1,200 s)
``elab``     22 s      Measured
``coverage`` about     Estimate, coverage builds and 48 runs
             330 s
``formal``   96 s      Measured
``mutants``  about     Measured
             670 s
Total        about     Estimate, against the aim of 1,800 s
             1,810 s
============ ========= ===========================================

Testbench build time
--------------------

The three binaries of ``make test`` that the split concerns (the
central-compute and camera testbenches and the model self-test) were built
from a clean folder with ``taskset -c 0,1 make -j2``. The two cores were
shared with other jobs (load average 10 to 17 on eight cores), so the wall
time is close to the CPU time rather than half of it. The results are in the
table below.

=========================== =============== ===============================
Figure                      Value           Note
=========================== =============== ===============================
Wall time, two cores        1,053 s         Shared cores
CPU time, all three         1,119 s         User and system
Verilator, central-compute  124 s CPU       244 s of wall time
Verilator, camera           36 s CPU        73 s of wall time
=========================== =============== ===============================

On two idle cores the build therefore takes about 600 s. On eight idle cores
it is bound by Verilator on the central-compute testbench and the largest
C++ files, each under 100 s of CPU time, so about 3.5 minutes. With every
test in the one dispatch process the central-compute testbench alone took
1,701 s of CPU time, of which one compiler job took about 1,330 s for the
file that held the two dispatch coroutines (20.7 MB), and that job bounded
``make test``.
