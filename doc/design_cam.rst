==========================
Camera Test Access Design
==========================

.. sectnum::

Design
======

The camera build ``wjr_lbist_cam`` adds an IEEE 1149.1 TAP with a register
network and the tester pin router to the shared core ``wjr_lbist_core``. The
TAP runs on ``i_tck`` and reaches the register map through an access unit that
crosses into the core domain. The pin router runs on ``clk_shift``, which the
clock controller takes from ``i_tester_clk`` during a tester session, and sits
behind the same channel interface of the core that the stream port uses in the
central-compute build. The behaviour at the ports follows the Wajir-LBIST
Interface Specification, sections Test access port, Register network, Pin
router and Tester session.

The modules are listed below. The TAP modules are in ``rtl/tap.f`` and the pin
router modules in ``rtl/pin.f``.

==================== ==========================================================
Module               Contents
==================== ==========================================================
``wjr_lbist_cam``    Top level: core, TAP and pin router
``wjr_tap``          TRST synchronizer, controller, instruction register,
                     IDCODE and bypass registers, TDO stage, status crossings,
                     TAP reset into the core domain
``wjr_tap_fsm``      Sixteen-state controller and its reset level
``wjr_tap_network``  SIB chain, status segment, register-access segment, access
                     request and overrun flag
``wjr_tap_access``   Four-phase handshake from TCK into the core domain, core
                     reset flag and the captured result
``wjr_tap_rst_sync`` Reset synchronizer with asynchronous assertion
``wjr_tap_pkg``      Controller states, instruction codes, segment layouts
``wjr_pin_router``   Routing tables, channel registers, scan-out registers,
                     start marker, channel interface constants
``wjr_pin_deskew``   Scan-in pin registers and per-pin delay lines
==================== ==========================================================

Shared primitives are used through their wrappers: ``wjr_sync_bit`` for every
level crossing and ``wjr_tap_rst_sync`` for the TAP reset.

TAP
===

Resets
------

The TAP is the only logic of the camera build with an asynchronous reset. IEEE
1149.1 requires ``i_trst_n`` to act without TCK, and a tester may hold TCK
stopped for any time. ``wjr_tap_rst_sync`` clears its two stages
asynchronously and releases them on the rising edges of TCK, so every flop
that it resets leaves reset on a clock edge. It resets asynchronously the
controller state, the reset level, the instruction, both SIB update bits, the
last address and overrun flag of the access segment, the state and request of
the access unit, the captured result and the TDO stage. The shift registers of
the data registers are loaded at every Capture-DR before they are read, so
they have no reset.

Test-Logic-Reset has the same effect one edge later, through a synchronous
clear. The reset level of the controller is a flop of its own (``in_reset_r``
in ``wjr_tap_fsm``) so that the core domain samples a flop and never the
decode of the state register.

One Verilator waiver is placed in the RTL, in ``wjr_tap_rst_sync``: the
synchronized reset is an asynchronous reset of the TCK domain and also the
disable condition of the assertions that read it, which Verilator counts as a
synchronous use (SYNCASYNCNET).

TDO
---

The instruction and data registers shift on the rising edge. The TDO stage
registers the selected bit 0 and the enable on the falling edge, so TDO is
valid for half a TCK cycle before the host samples it. While no shift state is
active the stage drives zero.

Register network
================

Each SIB is a shift bit and an update bit. The chain from TDI to TDO is the
access segment, SIB 1, the status segment and SIB 0. A closed SIB feeds its
own shift bit from the chain input, so its segment holds its contents and is
neither captured nor shifted. The network sees Capture-DR, Shift-DR and
Update-DR only while NETWORK is the instruction.

An Update-DR with SIB 1 open and START set raises a request pulse to the
access unit when it is idle and sets the overrun flag otherwise, also in the
guard that follows every access (see `Core reset`_). The
address of every request that is taken is kept for the capture. The overrun
flag is cleared by the capture of the open access segment after it has been
set, so the capture that shows it clears it.

Access unit
===========

The TCK side holds the request level, the write flag, the address and the
write data. The fields are written with the request and do not change until
the request has fallen, so the core side samples them directly once its
synchronized copy of the request is high. This is the bundled-data rule that
the assertion ``a_fields_held`` checks.

The core side runs a four-phase handshake. It raises ``o_tap_req`` in the
cycle after it sees the request, holds it with stable fields until
``i_tap_ack``, stores the error and the read data (zero for a write or an
error) and raises its acknowledge level. The result is stable while the
acknowledge is high. The core side drops the acknowledge when it sees the
request low.

The TCK side runs the states below. ``BUSY`` is high in every state other
than IDLE and GUARD and while the synchronized acknowledge is high. The
access unit takes a request in IDLE only.

=========== ===================================================================
State       Action
=========== ===================================================================
IDLE        An update with START set moves to REQUEST
REQUEST     Request high. The acknowledge, seen with the reset flag low, takes
            the core result into a holding register and moves to RELEASE.
RELEASE     Request low. The acknowledge low moves to HOLD.
HOLD        One TCK edge, then GUARD, which copies the held result to ERROR
            and RDATA
GUARD       Three TCK edges, then IDLE. The reset flag returns to REQUEST with
            the held fields.
=========== ===================================================================

ERROR and RDATA therefore change only at the edge at which ``BUSY`` falls.

The latency from the Update-DR edge ``u`` is given below for a core clock of
480 MHz, with the register file acknowledging 2 to 5 core cycles after the
request as session control states.

========================================== ==============================
Step                                       Latest
========================================== ==============================
Request seen in the core domain            3 core cycles after ``u``
``o_tap_req`` high                         4 core cycles
``i_tap_ack``                              9 core cycles
Acknowledge level high                     10 core cycles (20.8 ns)
Acknowledge seen by TCK, request falls     edge ``u + 4``
Acknowledge low                            4 core cycles later (8.3 ns)
Acknowledge low seen by TCK, HOLD          edge ``u + 7``
``BUSY`` low, result shown, GUARD           edge ``u + 8``
IDLE, next request taken                   edge ``u + 11``
========================================== ==============================

The specification states 8 TCK cycles. The bound is met at every phase of TCK
against the core clock, because the acknowledge is sampled with 19 ns to
spare and its fall with 11.7 ns to spare.

The synchronizer of the acknowledge into TCK has no reset. After a TAP reset
it must still show an acknowledge that the core has not yet withdrawn, so
that ``BUSY`` keeps a new request out until the old handshake has ended. A TAP
reset clears the request, so the core side either never raises
``o_tap_req`` or completes the access it has already raised.

Core reset
----------

A core reset clears the core side of the handshake and its result, and sets
the reset flag (``flag_core_r``). The flag crosses into TCK through a
synchronizer without reset, and its synchronized copy is sent back as the
echo. The core side clears the flag when it sees the echo high and serves
requests again (``ready_core_r``) only after it has seen the echo low, so
TCK has seen the flag of the last core reset before any later acknowledge.
A second core reset before that point is merged with the first. The echo
needs TCK, so with TCK stopped the core side serves no request after a core
reset.

The flag seen in REQUEST keeps the request high and ignores the acknowledge.
The flag seen in RELEASE, HOLD or GUARD drops the held result and returns to
REQUEST. An access that is in flight at a core reset, including one that was
already made and whose acknowledge is falling, is therefore made exactly once
after the core side is ready again, and its result is the one captured.

The synchronizer of the acknowledge can still hold a sample taken before the
reset, which could end the handshake with a result that the reset has
cleared. The reset clears the acknowledge and sets the flag at the same core
edge, so every TCK sample after the one that may be metastable sees the
acknowledge low and the flag high. With both synchronizers two stages deep,
the flag reaches the TCK logic at most one edge after the acknowledge has
fallen there, and it stays high for at least two edges, because only its echo
clears it. HOLD covers that edge. A stale acknowledge can move REQUEST to
RELEASE, but the flag then returns the unit to REQUEST before ``BUSY`` falls,
and the result that it took, which may have been sampled while the core reset
cleared it, is never shown.

A core reset can also begin after the core has dropped its acknowledge in
the normal way, while RELEASE or HOLD still waits for the fall to cross.
The register file is then cleared with the access already made, and the flag
can reach the TCK logic only after ``BUSY`` has fallen. A flag set just before
the edge at which ``BUSY`` falls can miss that sample, reaches the second
stage two edges later and acts on the third, so GUARD watches for it during
the three edges after the fall. The access is then made again after the
reset and its new result replaces the published one, with ``BUSY`` high again
from the edge that sees the flag. A flag set less than one TCK cycle after
the fall can also be caught, and one set later never is. A TAP reset in
GUARD returns to IDLE, so the access is not made again.

GUARD takes no request, because the held fields may still be needed for the
repeated access, so an update in GUARD sets the overrun flag although
``BUSY`` reads low. Taking the request would lose the undone access, and
making both after the reset would not fit the 16 TCK cycles of the
specification. A host that sees ``BUSY`` low in a capture and then shifts a
new request through the whole segment never meets GUARD, because that takes
more than 48 TCK edges.

The steps that follow the release of a short core reset are given below. A
crossing into TCK takes up to three TCK edges (one possibly metastable sample,
the second stage and the state update). The flag is set at the first core edge
of the reset, so it is seen within three TCK edges of the release also when it
arrives in GUARD, and the same steps follow.

================================================ ==========================
Step                                             Worst case of the step
================================================ ==========================
Flag seen by TCK, echo high                      3 TCK edges
Echo seen in the core, flag cleared              3 core cycles
Flag low seen by TCK, echo low                   3 TCK edges
Echo low seen in the core, core ready            3 core cycles
Request served, acknowledge high                 7 core cycles
Acknowledge seen by TCK, request low             3 TCK edges
Acknowledge low seen by TCK, then HOLD           3 core cycles and 3 TCK edges
``BUSY`` low                                     1 TCK edge
================================================ ==========================

The sum is about 14.7 TCK cycles, inside the 16 of the specification, and
``make test-cam-tap`` measured at most 12 over both of its sweeps of reset
starts and lengths. The core side is ready again at most about 6.6 TCK cycles after the
release, so the specification bounds ``BUSY`` of an ordinary access by 8 TCK
cycles only for an Update-DR edge at least 8 TCK cycles after the end of a
core reset. An access requested earlier waits for the flag handshake.

Crossings
=========

Every crossing of the camera logic is listed below.

======================== ============== ============== ===============================
Signal                   From           To             Method
======================== ============== ============== ===============================
Access request           TCK            core           Two-flop synchronizer
Request fields           TCK            core           Held while the request is high
Access acknowledge       core           TCK            Two-flop synchronizer, no reset
Read data and error      core           TCK            Held while the acknowledge is
                                                       high
Core reset flag          core           TCK            Two-flop synchronizer, no reset
Reset flag echo          TCK            core           Two-flop synchronizer
TAP reset level          TCK            core           Two-flop synchronizer, reset
                                                       value one
``STATUS.BUSY``          core           TCK            Core register, then two flops
Core out of reset        core           TCK            Two-flop synchronizer
Start ready, started     shift          TCK            Two-flop synchronizer
Pin configuration        core           shift          Static during a session
======================== ============== ============== ===============================

Pin router
==========

Scan-in path
------------

Every scan-in pin is registered on every edge of ``clk_shift``. A delay line
of seven flops follows each pin, and a multiplexer picks the tap given by the
pin's ``DESKEW`` field, tap 0 being the pin register. A table registered from
``PIN_MAP`` and the channel mode gives, for each partition and channel, the
pin and whether the channel is used, and the channel register of each
partition takes its bits from the aligned pins. The channel registers run on
every cycle without flow control, so ``i_stim_ok`` and ``i_resp_ok`` are
constant one and the sequencer never stalls in tester mode.

Scan-out path
-------------

A second table gives, for each scan-out pin, the partition that owns it and
the folded output that it carries. In a cycle with ``o_resp_push[p]`` the
owned pins of partition ``p`` take its folded outputs, and every other pin
takes zero. The scan-out pins are driven directly by these registers.

The routing tables have no reset. They are registered from the configuration
on every edge, also during a reset, because the shift clock runs through a
reset, and so they are valid in the first cycle after it.

Start marker
------------

The marker detector watches the pin register of scan-in pin 0, before the
delay line, while the sequencer raises ``o_start_wait`` in tester mode. The
first cycle in which both are high is the marker cycle ``m``. A counter then
raises ``o_tester_go`` in cycle ``m + 7``, which the sequencer answers with
its first session cycle ``s0 = m + 8``. The gap of seven cycles makes the
earliest stimulus bit, on a pin with deskew 7 in a session with
``WINDOW_MIN = W + 1``, fall one cycle after the marker. The clear step of the
session resets the detector and ``o_tester_go``, and acknowledges one cycle
after the request.

Timing
------

``clk_shift`` is one clock net for every mode, so the pin router is timed at
240 MHz, although it only works at 100 MHz. By construction its longest path
is the compactor output through the owner multiplexer into a scan-out
register, one level of AND-OR after the XOR tree that the MISR also uses.
The pin router has not been through synthesis timing on its own.

Verification
============

Two unit testbenches check the units against values typed in from the
specification. ``make test-cam-tap`` and ``make test-cam-pin`` build them
with Verilator and run them for three seeds, each seed with a random initial
value in every register.

The TAP testbench drives ``wjr_tap`` through a host model, follows IEEE
1149.1 with a reference controller of its own, and answers core accesses
from a register file model with a programmable delay. The cases are listed
below.

========================== ===================================================
Case                       Checks
========================== ===================================================
Power-up                   TRST falls 1 ns after power-up with TCK stopped,
                           the core leaves reset during TRST. No access
                           request reaches the core, ``o_tap_reset`` stays
                           high also after the release until TCK runs, and the
                           controller follows TMS from the third edge.
IDCODE and bypass          IDCODE value, Capture-IR value, bypass for every
                           code other than IDCODE and NETWORK
TDO                        ``o_tdo_en`` against the reference state on every
                           edge, ``o_tdo`` zero while disabled
Network layout             Chain length and SIB positions in all four
                           configurations, status segment fields
Random accesses            60 reads and writes, with errors for unaligned
                           and out-of-map addresses, each checked against the
                           model after 8 TCK cycles in Run-Test/Idle, one core
                           access per request, ``BUSY`` low 8 TCK edges after
                           the update
Overrun                    A request while busy is ignored, OVERRUN is shown
                           once and then clears
Core reset                 During an access and in its acknowledge cycle: the
                           access is made again after the reset and its new
                           result is captured 24 TCK cycles after the release
Core reset sweep           A reset of 2 to 30 core cycles starting 0 to 20
                           core cycles after the update, at four TCK phases,
                           for a read and a write: exactly one access after
                           the reset, its result captured, ``BUSY`` low
Late core reset sweep      A reset of 2 or 9 core cycles starting 40 to 100
                           core cycles after the acknowledge, at four TCK
                           phases, for a read and a write: exactly one access
                           after a reset that began before ``BUSY`` fell, none
                           after one that began 1 TCK cycle or more after it,
                           ``BUSY`` high again for a repeated access
Guard request              Update-DR edges 3 before to 5 after the fall of
                           ``BUSY`` of a slow access: OVERRUN and no access
                           up to 3 edges after the fall, the access taken
                           later
TAP reset                  TRST just after the update and after the core has
                           raised its request: at most one access, within 8
                           TCK cycles, no result captured, and an access in
                           the first scans after the reset
Test-Logic-Reset           Through TMS during a slow read: reset level within
                           three core cycles, IDCODE selected, chain closed,
                           result of the read never captured
========================== ===================================================

A second TAP testbench runs the power-up case in Icarus, four-state, with
TRST, TCK, TMS and TDI unknown until 1 ns, TRST then low and TCK static. It
checks that ``o_tap_req`` and the request arriving in the core domain stay a
known zero, that ``o_tap_reset`` is one and TDO quiet, also after TRST is
released with TCK still static, and that the first scan after TCK starts
reads IDCODE. It runs in both orders, with TRST released before and after the
core reset, and with TMS and TDI changing while TCK is static. Any change of
TDO with TCK static is an error. It runs without the concurrent assertions,
which Icarus does not take.

The pin router testbench runs 40 sessions with a random channel mode, random
non-overlapping pin bases, random active partitions and a random deskew on
every pin. Every fifth session runs in LBIST mode. It checks, on every cycle,
the channel bits of every active partition against the pin history and the
specified pin-to-ring latency, every scan-out pin against the pushes of the
previous cycle, and the start ready, started and go outputs against the
marker cycle. The sessions include a pin 0 pulse before the wait, pin 0 held
high when the wait starts, a shift reset in mid-session followed by a wait in
the first cycle after it, and the clear step.

Concurrent assertions at the end of each module check the TRST release, the
controller reset level, the access handshake and its stable fields, the core
reset flag handshake, one request at a time, the SIB update rule, pops and
pushes only after go, no mask pop in the camera, and the go delay.

The tester session at the top level, with the core, is covered by the camera
top-level tests (``make test-cam``), which are written from the specification
alone.

Limitations
===========

A two-state simulator sees no falling edge of a TRST that is already low at
time zero, so no asynchronous reset of the TAP runs and the TAP keeps its
random power-up state until TCK and TMS reset it. A testbench must therefore
let TRST fall after time zero, as the power-up ramp of a tester does. The RTL
does not pulse the TAP reset from another clock to cover this, because the
TAP must stay in reset while TRST is low even with TCK running.

The scan-out pins have no deskew. The status segment samples each bit with
its own synchronizer, so the bits of one capture may come from cycles up to
one TCK cycle apart. A register access in flight at a TAP reset may be made
or not, as the specification allows.
