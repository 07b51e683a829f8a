=====================================================
Wajir-LBIST Session Control and Register File Design
=====================================================

.. sectnum::

Modules
=======

Session control runs in the core domain and owns the session from the start
command to the final status. The register file holds the configuration and
serves the APB port. The fail path moves fail records from the shift domain
into a log that software reads through a window. The modules are listed
below.

======================== ========== ===========================================
Module                   Domain     Function
======================== ========== ===========================================
``wjr_regfile``          core       Configuration, sticky errors and events,
                                    interrupt, read mux and window addresses
``wjr_reg_access``       core       APB4 slave and TAP register master,
                                    decode, access checks, window wait
``wjr_lbist_ctrl``       core       Session state machine, safety-manager
                                    handshake, end and clear steps, result,
                                    status and compare results
``wjr_start_check``      core       Configuration checks of a start, one
                                    register stage
``wjr_pin_check``        core       Tester pin-map check in three stages,
                                    inside ``wjr_start_check``
``wjr_session_timers``   core       Grant timeout and run watchdog
``wjr_abort_cause``      core       Abort causes, reported cause, error bits
``wjr_fail_collect``     shift      Golden results, record slots, count of
                                    dropped records, one record per cycle into
                                    an 8-entry dual-clock FIFO of 128-bit
                                    words, clear acknowledge
``wjr_fail_group_queue`` shift      Slot groups of one record kind in
                                    arrival order, two instances
``wjr_fail_log``         core       Log of 64 records in a 128 x 64 RAM,
                                    ``FAIL_COUNT``, ``FAIL_LOST``, read port
======================== ========== ===========================================

The package ``wjr_lbist_regs_pkg`` holds the address map, the field
positions, the configuration struct ``cfg_t``, the status struct, the table
entry types and the fail record type. The C header ``wjr_lbist_regs.h``
mirrors the map for software.

Register File
=============

Access pipeline
---------------

The decode, the error checks and the read data are registered in every
selected cycle that does not complete the transfer, so the access phase works
from flops only and ``PREADY`` is high in the first access cycle. These
capture registers are not reset. A setup phase that falls inside the core
reset is therefore still decoded, and its access completes in the first
cycle after the reset ends. ``PREADY`` is low while the core domain is in
reset.

The two read windows start their storage read in the setup cycle and take one
wait cycle. Window data is selected with the address bits registered in the
cycle of the storage read, so it always belongs to the read of the cycle
before. The fail log window reads the RAM of ``wjr_fail_log`` at word
``2 * FAIL_SELECT + PADDR[3]``. A record at or above ``FAIL_COUNT`` reads
zero. The snapshot window drives ``o_snap_rd_en`` and ``o_snap_rd_addr`` and
returns ``i_snap_rd_data`` of the next cycle.

A write completes with ``PSLVERR`` and changes nothing in the cases below.

* The address is not in the map. This includes every address with
  ``PADDR[1:0]`` not zero, ``PIN_MAP`` and ``DESKEW`` in the
  central-compute build, and ``CMP_STATUS`` in the camera build.
* The register is read-only.
* ``PSTRB`` is not all ones, except for ``WEIGHT``.
* The register is locked and ``STATUS.BUSY`` is high. This also sets
  ``ERROR.LOCKED_WRITE``.
* The write to ``WEIGHT`` would store a reserved code (see `Weight table`_).

A read completes with ``PSLVERR`` only for an address that is not in the map.

Compare control and results
---------------------------

``CTRL.COMPARE`` is stored in ``cfg_t.compare`` in the central-compute build
only. In the camera build the bit is not written, reads zero and never
refuses a start, and ``a_compare_reserved`` checks that it stays zero. The
bit is locked with the rest of ``CTRL``.

The ``CMP_STATUS`` words are not stored in the register file. The session
control holds the compare result of every partition as a ``cmp_status_t``
and drives it on ``o_cmp_status``, and the register file reads it on
``i_cmp_status``, as it reads ``MISR[p]``. The words are formed as below.
Word 3 and the offsets of partitions that the build lacks read zero, and
every write completes with ``PSLVERR`` because the range is read-only.

======= ============= ========================================================
Offset  Bits          Content
======= ============= ========================================================
+0      31:0          ``pattern``, first mismatch
+4      7:0           ``step``, first mismatch
+4      31            ``found``
+8      31:0          ``count``
+12     31:0          Zero
======= ============= ========================================================

The read mux selects the word of ``CMP_STATUS`` with address bits 6:2 from
flops, in parallel with the decode of the other ranges, so the range adds
one 2:1 level to the end of the read path. The read data is still registered
in the setup cycle and a read takes no wait state.

TAP master
----------

``wjr_reg_access`` serves the TAP register master of the camera build through
the same decode, checks, write port and read mux as APB. The request is
decoded and its address and data are registered in the cycle after
``i_tap_req`` is seen. The access is performed in the first cycle after that
in which APB is not in an access phase. In that cycle the write port and the
shared read mux follow the TAP, so an APB setup phase in the same cycle is
decoded as usual but its read data is captured again in one inserted wait
state. A window read issues its storage read in the access cycle and takes
one more cycle. ``o_tap_ack`` is high for one cycle after the access, with
``o_tap_rdata`` and ``o_tap_err``. After the acknowledge the master waits for
``i_tap_req`` to read low before it takes another request, so a request that
is still high in the cycle after the acknowledge is never served twice. The
timing seen from the request is given below.

=========================== =====================================================
Case                        Acknowledge, in core cycles after the request rises
=========================== =====================================================
Register, APB idle          2
Window, APB idle            3
APB in an access phase      1 later for every access-phase cycle in the way
=========================== =====================================================

A TAP write and an APB write never fire in the same cycle, and commands from
the two masters in consecutive cycles each reach the controller in the cycle
of their write.

Commands and sticky bits
------------------------

A ``CMD`` write drives ``o_cmd_start``, ``o_cmd_abort`` or ``o_cmd_restart``
in the cycle of its access phase, and the session controller acts on it in
the same cycle. Every access that follows reads the state after the command:
``STATUS.BUSY`` set and ``STATUS.DONE`` cleared by an accepted start, or the
error bit of a refused one. The controller's error bits, ``EVENT.DONE`` and
the fail log clear reach their registers with the same edge as the state
change, so no read sees one without the other.

``ERROR`` and ``EVENT`` are write-one-to-clear. A bit that is set in the cycle
in which it is cleared stays set. ``o_irq`` is registered and follows the
enabled bits one cycle later.

Reset values and field widths
-----------------------------

Every configuration register resets to zero, so a start after reset is
refused with ``ERROR.CONFIG`` until partitions are enabled. The field widths
that the Interface Specification leaves open are given in the table below.

================= ======= =====================================================
Register          Bits    Note
================= ======= =====================================================
``SNAP_SELECT``   4:0     One of 32 snapshots
``FAIL_SELECT``   5:0     One of 64 records, not locked
``CHAIN_LEN[p]``  8:0     Values above ``MAX_CHAIN_LEN`` are stored and refused
                          at the start
``MASK_TABLE``    \+12    Reserved word, reads zero, a write is accepted
``SNAP_STATUS``   31:0    Value of ``i_snap_status``
================= ======= =====================================================

Weight table
------------

``cfg_t.weight`` holds one ``weight_code_e`` per chain group and partition of
the build, and ``cfg_t.weight_enable`` one bit per seed entry. The full build
stores 768 code bits and 16 enable bits. The reduced build of two partitions
of 128 chains stores 8 groups per partition, 48 code bits in all. A ``WEIGHT``
word is assembled from the stored codes with zeros in every field of a group
or partition that the build lacks and in the reserved bits, and this one word
feeds both the read mux and the write check.

A ``WEIGHT`` write is merged bit by bit in the register file. A bit whose byte
strobe is low keeps its stored value, and fields of groups the build lacks
are not written. The write check is made in ``wjr_reg_access`` in the setup
cycle, together with the decode. The setup ``PWDATA`` is merged under
``PSTRB`` with the stored word at ``PADDR``, each stored field is compared
with 4, and the result is registered. The access phase only ORs this flop
into the error, so the merge and the check add no logic between the access
phase and the write enables. The check is registered again in every
selected cycle that does not complete the transfer, like the decode. A TAP
write performed in the APB setup cycle inserts a wait state, and the check
is then made again on the word that the TAP write left. The APB master must
hold ``PWDATA`` and ``PSTRB`` from the setup phase through the access phase,
as APB4 requires, and an assertion checks this. A TAP write has all strobes
set, so its check is made on the request data alone when the request is
registered.

The core drives the slice inputs ``i_weight_on`` and ``i_weight_code`` from
this table. ``i_weight_on`` is high when ``CTRL.MODE`` is LBIST and the
``WEIGHT_ENABLE`` bit of the sequencer's seed pointer is set, so the table
has no effect in stream and tester sessions. The seed pointer changes when
window ``k-1`` opens (with the seed load of a reload at pattern ``k``), when
the session starts (with the seed load, or with the state load of a restart,
which takes the pointer from the snapshot), and in the clear step. A window,
the seed load or the state load lies between every one of these changes and
the next ring advance. The assertion ``a_weight_select_settled`` in
``wjr_lbist_core`` checks that the seed pointer and ``i_weight_on`` held for
one shift cycle before every ring advance, which the slice needs because it
registers its selects.

Session State Machine
=====================

The states of ``wjr_lbist_ctrl`` are listed below in the order a session
passes them. ``STATUS.BUSY`` is high in every state except ``IDLE``.

=============== ====================================================== =====================================
State           Outputs                                                Leaves when
=============== ====================================================== =====================================
``IDLE``        none                                                   a start passes the checks
``GRANT_LOW``   none (LBIST)                                           ``i_sm_gnt`` reads low
``GRANT``       ``o_sm_req``                                           grant seen, timeout, or abort
``TAKE``        ``o_clk_take``, ``o_session_open`` (stream)            ``i_clk_taken``, or abort
``RUN``         ``o_clk_take``, ``o_run``, ``o_session_open``          ``i_run_done`` and, in stream mode,
                                                                       an end-of-set seen, or abort
``RELEASE``     ``o_run``                                              at least 3 cycles passed and
                                                                       ``i_clk_released`` without
                                                                       ``i_clk_taken``
``SETTLE``      ``o_run``                                              fail path settled and log idle,
                                                                       egress idle in stream mode without
                                                                       compare, or abort
``CLEAR``       ``o_clear``, ``o_egress_clear``                        sequencer and fail path acknowledge,
                                                                       and in the central-compute build
                                                                       egress and ingress are idle
``CLEAR_END``   none                                                   both acknowledges are low
``EXIT``        ``o_sm_req``, ``o_sm_done``, ``o_sm_pass`` (LBIST)     ``i_sm_gnt`` reads low
``CHECK``       none (tester)                                          three cycles passed, or abort
=============== ====================================================== =====================================

Stream sessions go from ``IDLE`` straight to ``TAKE`` and tester sessions
through ``CHECK``. Both go from ``CLEAR_END`` straight to ``IDLE``. An
aborted session skips ``SETTLE``. A restart waits in ``TAKE`` for
``i_restart_ready`` of the snapshot store as well as for ``i_clk_taken``, so
the sequencer and the store see ``o_run`` only once the snapshot is loaded.
``o_tester_sel`` is high in ``TAKE``, ``RUN`` and ``RELEASE`` of a tester
session, so it rises with ``o_clk_take`` and falls in the cycle after the
release is accepted.

The ``RELEASE`` state waits three cycles before it trusts
``i_clk_released``. The clock controller must drop ``o_clk_released`` within
two core cycles of a rising ``o_clk_take`` or an ``o_abort`` pulse.

Start Checks
============

A start or restart is handled in the cycle of its ``CMD`` write. It is
refused with ``ERROR.START_REFUSED`` while busy or with ``CTRL.MODE`` = 0.
Otherwise it is refused with ``ERROR.CONFIG`` when any of the conditions
below holds. ``wjr_start_check`` registers the conditions once from the
configuration, which is enough because a ``CMD`` write is performed at least
one cycle after any configuration write of either master.

* No partition is enabled.
* An enabled partition has ``CHAIN_LEN`` of 0 or above ``MAX_CHAIN_LEN``.
* Slot 0 of the capture program is disabled, an enabled slot follows a
  disabled one, or two enabled slots name the same domain.
* ``SHIFT_DIV`` or ``CHAN_MODE`` is 3, in every mode.
* The mode is stream in the camera build or tester in the central-compute
  build.
* ``CTRL.COMPARE`` is set in a mode other than stream. This covers a restart,
  which runs in LBIST mode only.
* LBIST or tester mode with ``PATTERN_COUNT`` of 0.
* Tester mode with ``WINDOW_MIN`` of ``W`` or less.
* A restart with ``CTRL.MODE`` other than LBIST, or with ``SNAP_SELECT`` at or
  above the snapshot count.

The tester pin map is checked by ``wjr_pin_check`` in three register stages,
with no adder or comparator. The first stage shifts the channel mask of each
active partition (2, 4 or 8 ones) to its pin base in a 24-bit span, so a pin
past 15 shows as a bit above 15. The second stage merges the spans in pairs
and quads into a pin-used-once and a pin-used-twice vector, and the third
merges the quads and registers the result. The check is read in ``CHECK``,
three cycles after the start, when the locked configuration has passed every
stage. A refused start goes back to ``IDLE`` without the bookkeeping of an
accepted one, so ``STATUS``, ``RESULT`` and the fail log keep their values.
The outcome of the previous session is dropped on entry to ``CHECK``, so an
abort cause in any of the three cycles counts, also after a session that
ended incomplete. An abort cause in ``CHECK`` accepts the session with its
outcome fixed and goes to ``CLEAR``, as an abort in the grant wait does. This
holds at the edge at which the check ends as well, where the abort wins over
both the accept and a refusal of the pin map.

``START`` and ``ABORT`` written together act as an abort. ``START`` and
``RESTART`` written together start a restart.

Safety-Manager Handshake
========================

Cycles below are core cycles and are counted from the first cycle in which
``o_sm_req`` is high.

* The request rises in the cycle after ``i_sm_gnt`` is sampled low in
  ``GRANT_LOW``.
* A grant sampled high in any of cycles 0 to ``GRANT_TIMEOUT - 1`` is taken,
  and ``o_clk_take`` rises in the next cycle. With ``GRANT_TIMEOUT`` = 0 the
  request waits without limit.
* If the grant is still low in cycle ``GRANT_TIMEOUT - 1``, the request is
  low from cycle ``GRANT_TIMEOUT`` on and the result is ``GNT_TO``.
* After a normal LBIST end, ``o_sm_done`` and ``o_sm_pass`` rise in
  ``EXIT``, after the clear step. When the grant is sampled low, request,
  done and pass are low in the next cycle and busy falls with them.
* A grant sampled low between the grant and ``o_sm_done`` is a revocation.
  ``o_abort`` is high in the next cycle. The request stays high until the
  cycle after ``i_clk_released`` is accepted, and done stays low.
* Once the outcome of a run is fixed without a result (grant timeout or
  abort) and the clocks are back, a grant that is high keeps the request
  high and is answered with ``o_sm_done`` high and ``o_sm_pass`` low from the
  next cycle. With the grant low the request falls, and a grant that rises
  later is answered with done until the cycle after it is sampled low. A
  flag that the request rose in this session keeps a grant that was high
  before the start from being answered. Busy stays high until the grant
  reads low.

Run Watchdog and Aborts
=======================

With ``RUN_WATCHDOG`` = ``N`` nonzero, the watchdog starts when
``o_clk_take`` rises and runs until the clear step begins. If it has not been
stopped, ``o_abort`` rises exactly ``N x 1024`` cycles after ``o_clk_take``
rose (or only ``o_stream_abort`` when the clocks are already back). A 10-bit
prescaler and a 32-bit down counter in ``wjr_session_timers`` implement it,
each with its end flag registered one step ahead, so no 32-bit decrement
feeds a compare in the same cycle. The grant timeout counter sits in the same
module and works the same way. The state machine drives their load, step and
start inputs and keeps the watchdog running while the next state is
``TAKE``, ``RUN``, ``RELEASE`` or ``SETTLE``.

An abort cause counts while the session is live, which is from the accepted
start (in tester mode from the entry to ``CHECK``) until the outcome is fixed
and the controller reaches ``EXIT``. The assertion ``a_check_live`` checks
that the whole of ``CHECK`` is live.
``wjr_abort_cause`` forms the causes from the session phase that the state
machine gives it. Causes that arrive in the same cycle all set their
``ERROR`` bits, and the lowest cause code is reported in ``STATUS.CAUSE``. Causes that arrive after the
outcome is fixed are ignored. ``ERROR.PROTOCOL`` and ``ERROR.STRAY_DATA`` are
set by their inputs at any time. The action depends on the state, as listed
below.

=================================== ===============================================================
State at the abort                  Action
=================================== ===============================================================
``GRANT_LOW``, ``GRANT``            Request falls, no clock abort, go to ``CLEAR``
``TAKE``, ``RUN``, ``RELEASE``      ``o_abort`` and, in stream mode, ``o_stream_abort`` pulse in
                                    the next cycle, take and session open fall, wait for the release
``SETTLE``                          ``o_stream_abort`` in stream mode, go to ``CLEAR``
``CLEAR``, ``CLEAR_END``            Outcome only
``CHECK``                           Accept with the outcome fixed, go to ``CLEAR``
=================================== ===============================================================

The clock controller reports a stopped functional clock with three pulses.
``i_take_late`` during ``TAKE``, ``RUN`` or ``RELEASE`` is abort cause
``FUNC_CLOCK``, and ``i_capture_late`` in the same states is abort cause
``CAPTURE_CLOCK``. Both set ``ERROR.FUNC_CLOCK``.
``i_return_late`` in ``RELEASE`` sets ``ERROR.FUNC_CLOCK`` and fixes the
outcome as ``INCOMPL`` with cause ``FUNC_CLOCK`` unless a cause was already
recorded or arrives in the same cycle. The release that follows it in the
next cycle then leads to ``CLEAR`` as after an abort.

Normal End and Clear Step
=========================

A normal session ends in the order below.

1. ``i_run_done`` is seen, and in stream mode an end-of-set has been seen
   during the session. ``o_clk_take`` falls.
2. The clock controller reports its release. ``STATUS.CLOCKS`` falls.
3. The fail path reports settled: in LBIST mode every active partition has
   its golden result, every record has reached the core side and the log is
   idle. In a compare session the settled flag also covers the compare state
   of every partition. In stream mode without compare the egress is idle as
   well. The golden results and, in a compare session, the compare results
   are sampled here.
4. ``o_clear`` and ``o_egress_clear`` rise and the session stops accepting
   packets. The fail path drains into the log, which counts every record
   that reaches it during the clear step as lost. After a normal end the
   path is already empty.
5. The sequencer and the fail path acknowledge, and the stream port reports
   egress and ingress idle. The MISR values are sampled for ``MISR[p]``
   and ``o_clear`` falls.
6. Both acknowledges fall. A stream or tester session then ends. An LBIST
   session raises ``o_sm_done`` and ``o_sm_pass`` and ends when the grant
   falls.

``STATUS.DONE``, ``STATUS.RESULT``, ``STATUS.CAUSE``, ``RESULT`` and
``EVENT.DONE`` change in the cycle in which ``STATUS.BUSY`` falls. Until then
they hold the values of the previous session, except ``STATUS.DONE``, which
an accepted start clears. An accepted start also clears the fail log, and an
accepted restart keeps it. ``RESULT`` holds pass and fail bits only after an
LBIST session or a compare session that was not aborted.

The results of a session that ends normally are given below.

================= ================================= ==============================
Session           ``STATUS.RESULT``                 ``RESULT``
================= ================================= ==============================
LBIST             ``PASS`` when every active        Golden pass and fail bits of
                  partition matches, else ``FAIL``  the active partitions
Compare           ``PASS`` when no active partition ``found`` clear and set of the
                  has ``found`` set, else ``FAIL``  active partitions
Stream, tester    ``COMPLETE``                      Zero
================= ================================= ==============================

The compare results are written in step 3, from ``i_cmp_status`` of the
active partitions and zero for the others, and an accepted start or restart
clears them. They can therefore be read during the clear step of a compare
session, before ``STATUS.RESULT`` changes. An abort that arrives in the clear
step, after they were written, clears them again in the cycle in which
``STATUS.BUSY`` falls, so they read zero after every aborted session. The
clear step then resets the compare state of the collector. The assertions of
``wjr_lbist_ctrl`` check that the results are sampled only in ``SETTLE`` with
the fail path settled and the log idle, that they change only at one of the
three events above, that they are zero outside a compare session, and that a
compare session never ends as ``COMPLETE``.

Fail Path
=========

Record collection
-----------------

``wjr_fail_collect`` has one checkpoint slot, one golden slot and one
compare slot per partition, and two queues of slot groups that keep the
records of each kind in the order of the log. Both queues are instances of
``wjr_fail_group_queue``. The Signature Unit Design, section Fail Collector,
describes the slots and the group queues. A mismatch
is kept when its slot is free, or when the slot hands its record to the
output register in the same cycle. Otherwise it is dropped and added to a
count of lost records, which is never silent. The count leaves through the
FIFO as a record of kind 0 (``FAIL_KIND_NONE``) whose pattern field holds the
number of dropped records. It is loaded into the output register in a cycle
in which no slot record waits, so records keep their priority.

The collector passes on one record per shift cycle. When every partition of
a compare session mismatches on every observation step, most compare records
are dropped and the count can pass millions in one session, so it is 32 bits
wide and saturates at ``0xFFFF_FFFF``. The log adds it into ``FAIL_LOST``,
which saturates at the same value, so ``FAIL_COUNT + FAIL_LOST`` stays exact
up to the saturation of ``FAIL_LOST``. Because the count travels with the
records, no second crossing is needed and the settled flag covers it.

Each partition also keeps its compare state, of type ``cmp_status_t``: the
found bit, the pattern and step of the first mismatch, and a 32-bit count of
all its compare mismatches that saturates. Every compare mismatch updates it,
also one whose record is dropped. The clear step resets it, after the
session control has sampled ``o_cmp_status`` when it formed the result.

``o_settled`` is a single synchronized bit, high when no slot, output record
or lost count is pending, the FIFO write side is empty, no mismatch or golden
result arrives in the present shift cycle, and, in LBIST mode, every active
partition has its golden result. The golden results and ``o_cmp_status`` do
not change in a shift cycle in which the flag is high, and they are sampled
in the core domain as quasi-static values once the flag is seen. A compare
difference reaches the collector one shift cycle after its observation step,
and the shift-side flag falls in the cycle after the difference arrives, so
the session control samples the flag only after the sequencer has reported
the end of the run. The clear stops new compares and drains the slots, the
count and the FIFO, and ``o_clear_ack`` rises once the write side sees all of
it empty. The FIFO read side is never flushed.

The collector ports of the expected-response compare are given below. The
difference and the compare state are shift-domain signals.

==================== === ========== =================================================
Port                 Dir Width      Description
==================== === ========== =================================================
``i_compare``        in  1          The session is a compare session (``CTRL.COMPARE``)
``i_unload_index``   in  32         Pattern whose response is unloaded
``i_obs_step``       in  8          Observation step of the absorb
``i_cmp_valid``      in  P          Difference valid, from each slice
``i_cmp_diff``       in  P x 8      Difference of each slice, zero above ``C``
``o_cmp_status``     out P x 73     Compare state of each partition (``cmp_status_t``)
``o_cmp_fail``       out P          Found bit of each partition
==================== === ========== =================================================

The assertions of the collector check that the mismatches since reset,
checkpoint, golden and compare, equal the records passed to the FIFO (a
count record for as many as it holds) plus the records still queued and the
count still held, until the count first saturates. They check that the lost
count grows until it leaves and saturates instead of wrapping, that a
partition's compare state changes only on its own compare mismatch or the
clear, keeps its first mismatch and counts up by one or stays saturated, that
the found bit equals a nonzero count, that a compare record is nonzero and
zero above bit 7, and that nothing the core samples changes under the
settled flag. The assertions of the log check that every record taken since
the last log clear is stored, being written, or counted in ``FAIL_LOST``,
with 64-bit sums so that large counts cannot wrap, that each one not stored
raises the overflow, and that a stored compare record is zero above bit 7.

Log
---

``wjr_fail_log`` writes a record in two cycles, the low word first, and
counts it on the second word, so the read window never shows half a record.
A record that arrives with 64 records stored or during the clear step is
counted in ``FAIL_LOST``, and a count record adds its count. Each of these
sets ``ERROR.FAIL_OVERFLOW``. ``FAIL_LOST`` is a 32-bit saturating counter
with one adder in front of it. Every stored record sets ``EVENT.FAIL``. An
accepted start clears the count and ``FAIL_LOST``. The record format is
given below.

======= ======== =============================================================
Word    Bits     Field
======= ======== =============================================================
0       2:0      Partition
0       5:4      Kind: 1 checkpoint, 2 golden, 3 compare (0 is a lost count,
                 never stored)
0       23:16    Observation step (golden: ``CHAIN_LEN[p] - 1``)
0       63:32    Pattern index (golden: ``PATTERN_COUNT - 1``, compare: pattern
                 of the response)
1       63:0     Observed signature (compare: difference in bits 7:0, zero above)
======= ======== =============================================================

Verification
============

``make test-ctrl`` builds the testbench ``wjr_ctrl_tb`` in both builds and in
the reduced central-compute build, and runs it from a random initial state
with assertions on. The reduced build runs the register tests (reset values,
access rules, weight table and TAP access) and the compare tests only,
because the other session tests place failures on partitions above 1. The
compare tests run there too, so that the offsets of partitions the build
lacks are read after a compare session. The testbench holds the modules above
with behavioural stand-ins for the clock controller (including its late-clock
reports), the sequencer, the stream port, the safety manager and a TAP
register master, written from the interfaces of those units. The compare
side of the collector is a stand-in as well: it holds the settled flag low
and drives random compare state while the run lasts and for a programmed
number of cycles after its end, and then drives a planned state with the
flag high, so a result sampled too early reads wrong. The register
expectations come from a map model of the Interface Specification in the
testbench, and the ``WEIGHT`` expectations from a model of its merge and
reserved-code rules. The tests are listed below.

======================= =======================================================
Test                    Checks
======================= =======================================================
reset values            Every mapped address after reset, wait cycles, every
                        unmapped and unaligned address with ``PSLVERR``,
                        ``CMP_STATUS`` in the camera build
access rules            Every RW field written and read back, no aliasing,
                        RO and partial writes refused and without effect
weight table            ``WEIGHT_ENABLE`` with its strobe rule, a reserved
                        code in each stored field, the merged 101 of a
                        ``PSTRB`` 0001 write over a stored 100 refused, legal
                        merged partial writes, 400 random writes, reserved
                        codes in fields the build lacks accepted and read as
                        zero, the configuration port, writes while locked
W1C and interrupt       Clear of one bit, set winning over clear, enables
start checks            Every refusal cause, a refused start right after the
                        write that makes the configuration invalid
LBIST pass, fail        Handshake order and timing, result, ``RESULT``,
                        ``MISR``, fail records through the window
grant revoked           Abort one cycle after the grant falls, request after
                        the release, no done
grant timeout           Request high for exactly ``GRANT_TIMEOUT`` cycles
grant at the timeout    Grant in the last cycle taken, grant one cycle later
                        answered with done and pass low, retry refused while
                        busy, retry after the grant fell, grant high at start
run watchdog            Abort exactly ``2 x 1024`` cycles after the take, and
                        a stuck egress ended without a clock abort
software abort          In the grant wait, in the run, in the clear step
locking                 Locked writes refused, unlocked writes taken, a
                        locked write right behind the start
stream session          Wait for end-of-set and egress, protocol error
functional reset        Cause, and simultaneous causes
fail log                64 records stored, the rest lost, same-cycle records
                        in partition order, clear by a start
fail record bursts      All eight partitions mismatching every 16 shift
                        cycles with nothing lost, then four sessions of
                        bursts one to three shift cycles apart (the last
                        three with random matches): ``FAIL_COUNT`` plus
                        ``FAIL_LOST`` equals the mismatches driven,
                        ``FAIL_LOST`` is nonzero with ``ERROR.FAIL_OVERFLOW``,
                        stored records are the driven ones in compare order,
                        and every partition's first record is stored
flush on abort          Abort with records held on both sides of the FIFO,
                        clear held until the drain ends, every one of them
                        counted in ``FAIL_LOST``, none seen by the next
                        session
core reset              Mid-session reset, accesses in the first cycle after
                        reset, a window access across a reset
tester pins (camera)    Pin range and overlap checks, tester abort causes
TAP access              Both masters on one map, ``WEIGHT`` and
                        ``WEIGHT_ENABLE`` with a reserved code refused,
                        errors, acknowledge timing,
                        order against APB at request offsets -2 to 2 around
                        the setup cycle, windows, APB load, TAP commands
pin-map check (camera)  Overlaps and pins past 15 refused within three cycles
                        with the status kept, tester-only refusals, eight
                        partitions at two channels, TAP reset in the check
abort in check (camera) Each start follows a session that ended incomplete.
                        ``CMD.ABORT``, TAP reset and a lost tester clock at
                        each of the three check edges and the edge after:
                        ``INCOMPL`` with the cause, the ``ERROR`` bit, and no
                        clock take before the check ends. A refused pin map
                        then keeps the ``INCOMPL`` status, and
                        ``CMD.ABORT`` at each check edge with a refused pin
                        map ends the session with ``SW_ABORT`` alone, without
                        ``CONFIG``
functional clock        Late hand-over aborts, late return after a run and
                        after a software abort, interrupt of bit 15
restart                 Refusal by the snapshot count, run held for the
                        store, fail log kept by a restart, cleared by a start
aborts at each step     Grant revoked during the hand-over, mid-run and in
                        the clear step, stream end waiting for the egress
random                  40 sessions of random kind and timing
compare bit             ``CTRL.COMPARE`` read back and on ``cfg.compare``,
                        reserved bits (central-compute build)
compare pass, fail      Random active partitions, collector settling 300
                        cycles after the release, egress busy through the
                        clear step: ``STATUS.RESULT``, ``RESULT`` and every
                        ``CMP_STATUS`` word against the model, the planned
                        state of an inactive partition not shown
compare refused         Compare in LBIST and functional mode and a restart
                        refused, the results kept
compare locked, abort   Results cleared by the start, ``RESULT`` of the last
                        session kept while busy, ``CTRL.COMPARE`` locked,
                        abort in the run and in the clear step after the
                        results were written, protocol error 10
stream after compare    A stream and an LBIST session clear the results
compare random          16 compare sessions with random partitions, plans,
                        settle and clear delays, ended normally or by an
                        abort at a random time
compare core reset      ``CMP_STATUS`` read in the first cycle after a core
                        reset reads zero
compare bit reserved    ``CTRL.COMPARE`` reads zero in the camera build, and a
                        start with it written is accepted
======================= =======================================================

Monitors in the testbench check on every cycle that the request rises only
with the grant low, the clocks are taken only after a grant, the clear runs
only with the clocks released and ends only after every acknowledge, and no
session step runs while busy is low.
