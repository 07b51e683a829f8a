===============================
Wajir-LBIST Verification Plan
===============================

.. sectnum::

Testbench
=========

The top-level testbench ``wjr_lbist_cc_tb`` holds the central-compute build
with its default parameters (eight partitions of 512 chains of up to 256
cells) and behavioural models of every device outside it. A test is a task
of the testbench, chosen with ``+TEST=<name>``. Every run starts from a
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
                      programmable period and phase that can be stopped,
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
                      capture window and checks every pulse width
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

Every test runs once for each seed of ``TOP_SEEDS`` (1 to 4 unless set on
the make command line), with the Verilator runtime options
``+verilator+rand+reset+2`` and ``+verilator+seed+<seed>``, so every run
starts from its own random register state. A run passes only when it prints
its ``PASS`` line and no assertion of the design has failed, including
assertions that fail while reset is applied. The cycle watchdog of the tests
is 60,000 core cycles. The make targets below build under ``build/top``.

========================= ======================================================
Target                    Run
========================= ======================================================
``test-top-selftest``     Standalone check of the source, sink, APB master,
                          safety manager, partition model and clock monitor
                          (one run)
``test-top-stream``       ``stream_single``
``test-top-lbist``        ``lbist_single``, then ``misr_div.py`` on the
                          compactor outputs and signatures of every run
========================= ======================================================

The option ``+FLIP_STIMULUS`` of ``stream_single`` inverts one payload bit of
pattern 2 after the prediction is made. It is a check of the scoreboards,
which must then report the load, the capture and the response of pattern 2
and the signature.

The option ``+VERBOSE`` prints the progress of a run and the safety-manager
handshake, and ``+WATCHDOG=<cycles>`` changes the watchdog.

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
of the tests passed and every seed measured the same figures. Those runs
still fail, because assertions of the design fire in the first three core
cycles while reset is applied, which is listed among the known issues.

=================================== ============ ============== ===================
Figure                              Target       Measured       Make target
=================================== ============ ============== ===================
Shift cycles per 256-cell pattern,  at most 272  270 (94.8%)    ``test-top-stream``
one partition, 240 MHz shift,       (94%)
60% source valid, four domains of
two pulses at 480 MHz
Shift cycles per 200-cell LBIST     none         212            ``test-top-lbist``
pattern, three domains of 1, 3 and
2 pulses at 480 MHz
=================================== ============ ============== ===================

The efficiency target of the requirements applies to eight partitions, which
no test runs yet.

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
1     Key-on LBIST, eight partitions,        ``lbist_single`` covers one partition, the
      signature against model and galois,    model, galois and a stuck-at defect. Eight
      defect in one partition, window        partitions in parallel and the checkpoint
      named by the signature log             log are not covered yet.
2     Streaming with random backpressure,    ``stream_single`` covers one partition.
      every bit in order, every response     Eight partitions and the efficiency target
      once, efficiency at 60% valid          with eight partitions are not covered yet.
3     Tester session on the camera build     None yet (camera build not built)
4     Diagnosis: snapshots, fail log,        None yet
      restart from a snapshot
5     Abort and restore within 64 core       None yet at the top level
      cycles, scan enable low, incomplete
===== ====================================== ===========================================

Invariants
----------

The invariants are covered as follows.

======================================== =========================================
Invariant                                Covering test
======================================== =========================================
No X reaches a MISR or an unmasked       ``stream_single``, ``lbist_single``
compactor output                         (model report on predicted observation)
Stimulus never lost, duplicated or       ``stream_single`` (cell-by-cell load check)
reordered
Exactly the programmed pulses per        ``stream_single``, ``lbist_single`` (pulse
domain                                   count per window)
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
Backpressure on the last shift before    ``stream_single`` meets it only at random.
capture                                  No directed test yet.
Abort during a double pulse              None yet
Seed reload coinciding with a snapshot   None yet
TAP reset mid-session                    None yet (camera build not built)
All-X chain group                        None yet
======================================== =========================================

Resets
------

The requirements ask for each reset alone, in mid-traffic, and an access in
the first cycle after it ends. No top-level test covers this yet. Both tests
start from a core and functional reset with random initial state, and their
first APB access waits for ``PREADY``.

Design review findings
----------------------

The findings of the design reviews are covered as follows.

======= ================================================ ===================================
ID      Case                                             Covering top-level test
======= ================================================ ===================================
DR-1    Stream start with empty ingress FIFOs, egress    ``stream_single`` starts with empty
        FIFO full                                        FIFOs. No test fills an egress
                                                         FIFO yet.
DR-2    Restart from a snapshot with reload and mask     None yet
        state
DR-3    X in the last pattern's response masked by its   ``stream_single``
        own packet
DR-4    Session warm-up, every bit of pattern 0 and of   ``stream_single``
        the last pattern
DR-5    First and last bit of every response, final      ``stream_single``, ``lbist_single``
        signature
DR-6    Core reset mid-session, access right after       None yet
DR-7    Protocol error and restart                       None yet
DR-8    Grant one cycle before the timeout, retry        None yet at the top level
DR-9    Encoder run time                                 Not a top-level item
DR-10   Tester tests at 2, 4 and 8 channels              None yet (camera build not built)
DR-11   Macro count                                      Not a top-level item
DR-12   Mask queue of four entries                       None yet
DR-13   TAP reset without TCK                            None yet (camera build not built)
DR-14   Functional reset during shift                    None yet
DR-15   Stopped tester clock                             None yet (camera build not built)
DR-16   Clear step against a half-sent egress packet     None yet
DR-17   Checkpoints of two partitions at one step        None yet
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

===================== ========================== ==================================================
Test                  Make target                Stimulus and checks
===================== ========================== ==================================================
``lbist_single``      ``test-lbist-single``      One partition, twelve patterns, reloads, fill, a
                                                 mask entry, then a stuck-at defect.
``lbist_keyon``       ``test-lbist-keyon``       Eight partitions at 240 MHz shift, 64 to 72
                                                 patterns, four domains in an order other than the
                                                 numbering with one to four pulses, reloads every 5
                                                 to 13 patterns, twelve mask entries, fill weight 1
                                                 to 7, functional clocks of 250 to 480 MHz. Every
                                                 load, capture, window pulse count and signature
                                                 against the model and the division, ``o_sm_pass``
                                                 and ``RESULT``.
``lbist_defect``      ``test-lbist-defect``      Good run and a run with a stuck-at cell chosen to
                                                 show only after the first snapshot window. Every
                                                 snapshot of both runs, the first snapshot whose
                                                 MISR differs against the window the model
                                                 predicts, the first fail record against the first
                                                 failing checkpoint, the defective partition
                                                 failing alone.
``lbist_restart``     ``test-lbist-restart``     Uninterrupted run, then restarts from the snapshot
                                                 of a reload pattern, from a snapshot in mid-run,
                                                 and from a snapshot whose pattern has a mask
                                                 entry, with entries on both sides. Later
                                                 signatures, snapshots, checkpoint records and
                                                 loads against the uninterrupted run.
``lbist_checkpoints`` ``test-lbist-checkpoints`` Checkpoints of two partitions on the same pattern
                                                 and step, defect in the second. Then sixteen
                                                 failing checkpoints and eight failing goldens in a
                                                 start and two restarts, 72 records, so
                                                 ``FAIL_COUNT`` reads 64 and ``FAIL_LOST`` 8.
``lbist_stream_log``  ``test-lbist-stream-log``  Stream session of three partitions through 2, 4 or
                                                 8 channels with checkpoints of every partition and
                                                 a defect in one. Full stream scoreboard and every
                                                 fail record.
``lbist_abort``       ``test-lbist-abort``       Grant revoked mid-shift, between the pulses of a
                                                 double pulse on a 50 to 100 MHz domain, and in
                                                 each of twelve cycles around the end of the run.
                                                 Every partition clock carries exactly the edges of
                                                 its functional clock from 64 core cycles after the
                                                 revoking edge, scan enable and test mode are low,
                                                 and the result is incomplete with cause
                                                 GRANT_REVOKED and ``o_sm_pass`` low, or a normal
                                                 end when the grant fell in or after the first
                                                 cycle of done. A new run then passes.
``lbist_handshake``   ``test-lbist-handshake``   Grant seen one cycle before the grant timeout and
                                                 an immediate retry, a grant after the timeout, the
                                                 run watchdog, a reset of each functional domain
                                                 alone in mid-run with an APB access in the first
                                                 cycle after it ends, and a final run that passes.
===================== ========================== ==================================================

Coverage of review findings and corner cases
--------------------------------------------

The LBIST items of the requirements and of the design review are covered as
follows.

============================================ =====================================================
Item                                         Covering test
============================================ =====================================================
DR-2, restart with reload and mask entries   ``lbist_restart``
DR-8, grant one cycle before the timeout     ``lbist_handshake``
DR-17, checkpoints of two partitions at one  ``lbist_checkpoints``, ``lbist_stream_log``
step
Seed reload coinciding with a snapshot       ``lbist_restart`` (restart from it), ``make
                                             test-model``
Abort during a double pulse                  ``lbist_abort``
Stuck-at defect located by the snapshot log  ``lbist_defect``
Fail log in compression mode                 ``lbist_stream_log``
Each functional reset alone in mid-run       ``lbist_handshake``
============================================ =====================================================
