==========================
Clock Controller Design
==========================

.. sectnum::

Design
======

The clock controller ``wjr_clk_ctrl`` owns every clock that reaches the
partitions. It makes ``clk_shift`` from the core clock, switches each of the
four functional domains between its functional clock and ``clk_shift`` through
one on-chip clock controller (OCC), gives the capture pulse trains, gates each
partition clock, and returns the clocks to functional mode on an abort
without waiting for the shift domain. It also synchronizes the core, shift and
functional resets and holds the core in reset until the shift domain has taken
its own. The behaviour at the ports follows the Wajir-LBIST Interface
Specification, sections Clocks and resets, Clock control and Session end and
abort.

The unit is made of the modules below, listed in ``rtl/clk.f``.

===================== ============================================================
Module                Contents
===================== ============================================================
``wjr_clk_ctrl``      Top level: resets, divider, capture chain routing, the
                      OCCs and the capture done of the shift domain
``wjr_clk_handover``  Hand-over and abort state machine, session flop, take
                      handshake with every OCC, limits of the hand-over and
                      the return, functional reset report
``wjr_clk_part_out``  Shift-gate enables and status, scan enable and its gate,
                      test mode
``wjr_clk_tester``    Tester clock mux, tester clock detector and loss report
                      (camera build)
``wjr_capture_limit`` Core-domain limit of the capture program
``wjr_reset_ctrl``    Core, shift and functional reset synchronizers, shift
                      reset acknowledge, internal core reset
``wjr_shift_div``     Divider by 2, 4 or 8 with stop, clean restart and phase
                      output
``wjr_occ``           One OCC: branch interlock, shift and functional branch
                      gates, one gate per partition
``wjr_pulse_gen``     Capture pulse train of one domain, inside its OCC
===================== ============================================================

Shared primitives are used only through their wrappers: ``wjr_clk_gate``,
``wjr_clk_mux2``, ``wjr_sync_bit`` and ``wjr_rst_sync``.

Ports
=====

``wjr_clk_ctrl`` takes the parameter below.

================ ======= ======================================================
Parameter        Default Meaning
================ ======= ======================================================
``TESTER_CLOCK`` 0       1 builds the tester-clock mux (camera build)
================ ======= ======================================================

The ports of ``wjr_clk_ctrl`` are listed below. ``P`` is ``NUM_PARTITIONS``
and ``D`` is ``NUM_DOMAINS`` (4).

========================== === ====== =======================================================
Port                       Dir Width  Description
========================== === ====== =======================================================
``i_core_clk``             in  1      Core clock
``i_core_rst_n``           in  1      Core reset pin, raw
``i_func_clk``             in  D      Functional clocks
``i_func_rst_n``           in  D      Functional reset pins, raw
``i_tester_clk``           in  1      Tester shift clock, no load unless ``TESTER_CLOCK`` is 1
``i_tester_sel``           in  1      Core level, tester session, no load unless ``TESTER_CLOCK`` is 1
``o_core_rst_n``           out 1      Internal core reset, released after the hold count and the shift acknowledge
``o_clk_shift``            out 1      Shift clock
``o_shift_rst_n``          out 1      Shift-domain reset
``i_shift_div``            in  2      Static, ``SHIFT_CFG.SHIFT_DIV``
``i_part_en``              in  P      Static, ``PART_ENABLE``
``i_clk_take``             in  1      Core level, take the clocks for a session
``o_clk_taken``            out 1      Core level, every OCC on its shift branch and the session flop set
``i_abort``                in  1      Core pulse, abort the session
``o_clk_released``         out 1      Core level, every OCC functional and ``clk_shift`` running
``o_func_reset``           out 1      Core pulse, a functional reset was seen while the clocks are taken
``o_func_reset_domain``    out 2      Domain of ``o_func_reset``
``o_take_late``            out 1      Core pulse, the hand-over missed ``FUNC_CLOCK_LIMIT``
``o_return_late``          out 1      Core pulse, the return missed ``FUNC_CLOCK_LIMIT``, one cycle before the release
``o_func_late_domains``    out D      Domains that missed the limit, held until the next take
``o_tester_clk_lost``      out 1      Core pulse, no tester-clock edge for ``TESTER_CLOCK_LIMIT`` cycles
``o_capture_late``         out 1      Core pulse, the capture program missed ``CAPTURE_CLOCK_LIMIT``
``i_advance``              in  1      Shift, registered advance enable of the sequencer
``i_scan_en``              in  1      Shift, registered scan enable of the sequencer
``o_delivered``            out 1      Shift, shift gates open at the last rising edge of ``clk_shift``
``i_capture_start``        in  1      Shift, capture start toggle
``i_capture_prog``         in  4x5    Static, ``CAPTURE_CFG``
``o_capture_done``         out 1      Shift pulse, done of the last capture slot
``o_part_clk``             out P x D  Partition clocks
``o_scan_en``              out P      Scan enable of each partition
``o_test_mode``            out P      Partition is under test
========================== === ====== =======================================================

The static inputs are locked while a session runs and cross into the shift
and functional domains as quasi-static values, without synchronizers.

Shift Clock
===========

``wjr_shift_div`` toggles a core-domain register. In each phase a two-bit
counter counts up to the half ratio (1, 2 or 4 core cycles), so every phase
lasts at least one core cycle and ``clk_shift`` has a 50% duty cycle. A new
ratio is taken at the end of a phase. It can only change between sessions,
because ``SHIFT_CFG`` is locked while one runs.

The divider holds two registers with the same next state. The clock register
drives ``clk_shift`` and nothing else. The phase register (``o_phase``) holds
the same level and is never used as a clock. Every core-domain use of the
shift clock level reads the phase register: the rising-edge detector of
``ST_SETTLE``, the shift-gate status and the enable of the shift reset copy.
The next state is formed from the phase register alone, so the clock register
has no data load, and the two registers are equal from the first core edge
on, also from unknown start values.

The divider has the behaviour below at reset, stop and restart.

============================ ==================================================
Event                        Behaviour
============================ ==================================================
Core reset (synchronized)    The clock toggles every core cycle (ratio 2), so
                             the shift domain samples its reset
Internal reset still active  Ratio 2 regardless of ``i_shift_div``
First cycle out of reset     A fresh low phase starts
Stop (abort)                 Low at the next core edge and held
Release of the stop          A full low phase, then normal toggling
============================ ==================================================

A stop ends a high phase early. At ratio 4 or 8 the last shift pulse of an
aborted session can therefore be one core cycle long. That is the high time
at ratio 2, which every shift-domain flop meets anyway. The first cycle out of
reset also gives the divider a known phase when a simulation starts from
unknown register values.

With ``TESTER_CLOCK`` set (camera build), ``wjr_clk_mux2`` selects
``i_tester_clk`` while ``i_tester_sel`` is high and the controller is between
the take and the release or abort, so the clear step always runs on the
divider. The select register changes only once the previous switch is seen
complete through the synchronized branch status. The raw ``i_core_rst_n`` is
the mux's asynchronous reset, which returns it to the divider without a
tester-clock edge. An abort leaves the tester branch through the glitch-free
switch, so a running tester clock is never cut short. In the
central-compute build ``clk_shift`` is the divider register itself, with no
gate in its path.

Stopped Clocks
==============

A limit counter runs in the core domain during the hand-over (``ST_TAKE`` and
``ST_SETTLE``) and during the return (``ST_RELEASE`` and ``ST_ABORT``). It
restarts at every change of phase. The limits are listed below.

======================= ======= ==================================================
Limit                   Value   Action when reached
======================= ======= ==================================================
``FUNC_CLOCK_LIMIT``    512     Hand-over: ``o_take_late`` pulses once, the
                                domains that have not answered are marked
                                late, and the controller waits for the abort.
                                Return: the
                                domains not yet seen functional with the
                                current take count are marked late,
                                ``o_return_late`` pulses and the controller goes
                                on as if they had returned.
``CAPTURE_CLOCK_LIMIT`` 512     Capture program running for 512 core cycles
                                since its start was seen in the core:
                                ``o_capture_late`` pulses once per session.
``TESTER_CLOCK_LIMIT``  12      No rising edge of the tester clock seen:
                                ``o_tester_clk_lost`` pulses, the tester branch is
                                forced off and the select falls, until
                                ``i_tester_sel`` falls.
======================= ======= ==================================================

``wjr_capture_limit`` takes the capture start toggle of the shift domain and
the done toggle of the last slot, after the static slot routing, into the
core through one two-flop synchronizer. Outside a session it copies both, so
a toggle changed by a reset or by a program change between sessions never
starts it. A start seen in a session starts the count, the done of the last
slot ends it, and at 512 cycles it pulses ``o_capture_late``. The session
control aborts on it with cause ``CAPTURE_CLOCK``. The OCC of the stopped
domain then stays on its shift side with the take withdrawn, so its return
is bounded by ``FUNC_CLOCK_LIMIT`` as any missed return.

A late domain gets no new take and no shift-gate enable, and the withdrawal
of the session steps its count back to even. Its OCC therefore asks for its
functional branch and opens it through its own synchronizers once its clock
runs again. The core counts it neither for the release nor for the next
hand-over until its echo equals its count with shift-ready low, so a session
that starts while the clock is still stopped is reported late at its
hand-over. The rejoin needs no timing assumption, because the echo shows that
every take state sent to the OCC has passed its branch flops.

The tester clock is never sampled as data. A register clocked by
``i_tester_clk`` toggles on each of its rising edges, and the core takes this
register through a two-flop synchronizer. A 100 MHz tester period lasts more
than four core cycles, so every rising edge shows as exactly one change of
the synchronized value. The toggle register is reset through its own reset
synchronizer on the tester clock from the core reset, so it is known after
any core reset during which the tester clock runs. Its value carries no
meaning, only its changes do.

While the tester clock drives ``clk_shift``, the shift-gate status holds until
a rising edge is seen that came after the last open cycle. A shift gate latch
that has been closed by a rising edge with its enable low keeps the low
enable until the enable rises again. The edge counts only when it is seen
four or more core cycles after the last open cycle, because an edge reaches
the status through the synchronizer up to three core cycles after it
happened. A stopped tester clock therefore holds the status until the loss
is detected and the forced release has moved ``clk_shift`` to the divider.

A forced release clears the tester branch of the mux at once, so
``clk_shift`` and every shift-gate output fall without a tester edge, and the
divider branch takes over on its own edges. In ``make test-clk`` the camera
variant stops the tester clock high and low, alone and in the cycle of an
abort, and the functional clocks came back within 48 core cycles of the abort
edge.

OCC
===

Each OCC has two latch-based gates whose outputs are ORed: the shift gate on
``clk_shift`` and the functional gate on ``i_func_clk[d]``. Behind the OR,
each partition has its own gate, open for every partition in functional mode
and only for the active partitions during a session. The gate enables are
listed below.

========================= ============================================================
Gate                      Enable
========================= ============================================================
Shift gate                ``i_advance`` AND session flop AND the OCC's shift-ready
                          status as seen in the core
Functional gate           (``func_branch`` OR capture pulse enable) AND NOT
                          shift-gate status (functional-domain copy)
Partition gate ``p``      ``func_branch`` OR ``i_part_en[p]``
========================= ============================================================

``func_branch`` is a functional-domain register loaded every cycle with
NOT take AND NOT shift-gate status, both taken from the core through one
two-flop synchronizer, where the take is the parity of the Gray take count. ``shift_ready`` follows NOT ``func_branch`` one cycle
later and returns to the core through another two-flop synchronizer. None of
these flops is reset. They only follow the core's take request and shift-gate
status, so neither a functional reset nor a core reset can open the functional
gate while a shift gate may still be enabled. This is the one deliberate
exception to the rule that control state is reset.

The shift-gate status ``shift_busy`` is a core register that models the shift
gate latches. It is set by ``i_advance`` AND the session flop and held while
the divider's phase register is high, and it clears one core cycle after a
low cycle without an enable. Because the phase register equals ``clk_shift``
in every core cycle, the model is exact up to that one cycle, and it is late
only where that is safe.

``o_delivered`` tells the sequencer whether the last rising edge of
``clk_shift`` passed the shift gates, which it needs to drop the observation
steps of withheld advances. On the divider it is rebuilt in the core domain.
``open_rise`` takes ``i_advance`` AND the session flop in every core cycle
in which the phase register is low, as the gate latch does, so at the core
edge that raises ``clk_shift`` it holds what the latches closed on.
``open_high`` copies it in the high phase. The report therefore changes one
core cycle after a rising edge and never at one. A shift-domain register
sampling the session flop at the rising edge would need a hold margin
against a session change at that same core edge, and in a simulation a
register on the derived clock sees the new value of a core register that
changes at the same edge, while the gate latch keeps the old one.

On the tester clock the session flop is asynchronous, and a
``clk_shift`` register samples the enable at the rising edge instead. It and
the gate latches differ only for a session change that falls between their
clock arrivals, and the register has a whole tester period to settle before
the sequencer uses it. Once a tester session has started, this sample stays
selected until the session flop rises again on the divider, because the
divider can toggle before the mux passes it and every divider edge after a
tester session comes with the session flop low.

The partition gate enables change only together with ``func_branch``, which
moves at a functional clock edge while the shift branch is closed. Each
partition gate latch therefore sees its enable change in step with the clock
that drives it.

Capture Chain
=============

The pulse generator of a domain takes its start toggle through a two-flop
synchronizer. A start is taken when the OCC is armed (take seen and functional
branch closed), the shift-gate status is clear and no train is running. The
first pulse is enabled straight from the synchronizer output, and the others
from a train register and a counter, so a slot of ``n`` pulses holds the gate
enable for exactly ``n`` cycles. The done toggle flips on the rising edge of
the last pulse and leaves the generator through a flop on the following
falling edge. By then the functional gate latch holds its enable low, so a
clock that stops high inside its last pulse never reports done and the
capture limit ends the session, and the shift branch can never open behind
an unfinished pulse. Outside a session the generator copies the synchronized start, so a
stale toggle or a change of the program between sessions never starts a
train. The functional reset leaves the done toggle as it is, because a
cleared toggle would start the train of the next slot's domain. A train stops at a pulse boundary when the take is withdrawn, and its
done then does not toggle.

The routing is a static select from ``CAPTURE_CFG``. The domain of slot 0
takes ``i_capture_start``, the domain of slot ``s`` takes the done toggle of
the domain of slot ``s-1``, and a domain without a slot takes a constant. The
done toggle of the last enabled slot returns through a two-flop synchronizer
in the shift domain. ``o_capture_done`` is the change of that toggle, passed
only while a capture started in this session is outstanding.

One slot of ``n`` pulses takes ``n + 1.5`` functional cycles plus up to one
cycle of phase from its start toggle to its done toggle. For four slots of two
pulses at 480 MHz and a 240 MHz shift clock this gives between 7 and 10 shift
cycles from the cycle in which ``i_capture_start`` toggles to the cycle of
``o_capture_done``. The measured figures are in `Verification`_.

A withdrawal can reach the pulse generator between the two pulses of a
double pulse. With the first pulse rising at functional edge ``e0``, the
generator enables it from ``start_go`` in the cycle before ``e0``, and at
``e0`` sets the train register with no pulses remaining, so the second pulse
is enabled by ``train_r`` AND ``armed`` in the cycle from ``e0`` to ``e1``.
``armed`` is the take from ``code_sync`` AND ``shift_ready_r``. An abort
seen at core edge ``c`` steps the take count at ``c``, the first functional
edge after ``c`` loads it into the first synchronizer stage (or the second
edge, for a metastable sample), and the next edge loads ``code_sync``, after
which ``armed`` is low. If that edge is ``e0``, the second pulse is not
enabled, the train ends at ``e1`` without a done toggle, ``func_branch``
sets at ``e1`` and the functional clock returns from ``e2``. The first pulse
is whole, because its enable was latched before ``e0``. This is the event of
cover point ``c_abort_in_double``, and it needs an abort edge one to two
functional periods before the first pulse rises. In ``make test-clk`` an
abort swept over four functional periods after the capture start of a
50 MHz double pulse withdrew the second pulse in 11 of 40 runs. An abort edge less than
one functional period before the first pulse, as in a sweep that starts 8
core cycles before it at 50 MHz (9.6 core cycles per period), reaches
``armed`` at ``e1`` or later and so after the second pulse has been enabled.

Hand-over
=========

A take runs the steps below. The state names are those of the core state
machine.

1. ``ST_FUNC``: ``i_clk_take`` rises. Every take count that is not late
   steps to an odd value and ``o_clk_released`` falls at the same edge.
2. In every domain the take arrives after two functional cycles and
   ``func_branch`` clears at the next edge. The pulse of that edge is the last
   functional pulse, because the gate latch takes the cleared enable in the
   following low phase. The gates of inactive partitions close at the same
   edge.
3. ``shift_ready`` rises one functional cycle later and reaches the core two
   core cycles after that.
4. ``ST_TAKE`` to ``ST_SETTLE``: when every OCC is seen ready, the controller
   waits for two rising edges of ``clk_shift``, so both branches stay off for
   at least one whole shift period.
5. ``ST_SESSION``: the session flop sets. ``o_clk_taken`` and
   ``o_test_mode[p]`` of every active partition rise. The scan-enable gate
   opens one core cycle later, and ``o_scan_en[p]`` follows the sequencer's
   scan enable through its register stage.

Each OCC gets its own two-bit Gray take count. A take steps the count of
every domain that is not late to an odd value, and a withdrawal steps every
odd count to the next even value, so each step changes one bit and the
parity is the request. The OCC passes the count through its two-flop
synchronizer, a register that holds the previous sample (``code_prev_r``)
and two registers beside ``func_branch`` and ``shift_ready``, and returns it
as its echo. The core takes echo and
``shift_ready`` through one synchronizer and counts a domain as ready when
the echo equals its count and ``shift_ready`` is high, and as functional when
the echo equals its count and ``shift_ready`` is low. ``ST_RELEASE`` and
``ST_ABORT`` end, and ``ST_FUNC`` accepts a take, only when every domain that
is not late is functional in this sense.

Without the echo, a slow OCC could still hold a withdrawn take in its
synchronizer when the next take arrived, answer the new take with the old
ready, and open its functional gate again once the gap between the two takes
passed its synchronizer, while the new session had its shift gate open. The
gate-exclusion proof covers this case. With the echo, a ready or a
functional branch that belongs to an older count never passes. A take is
raised only when every OCC has caught up, so an OCC lags the core by at most
two steps and an echo is never taken for one four steps older. A slow OCC
that misses a take shorter than its clock period sees the two steps as one
and returns the count of the withdrawal directly, so the release does not
wait for it. The core reset returns every count to zero in one step, which
the echo alone cannot tell apart from an old answer, so after a core reset an
answer counts only once the OCC's heartbeat has been seen (see `Heartbeat`_).

A take clears ``func_branch`` only when two successive samples of the
synchronized count are equal and odd. The core reset is the one step that
changes both bits (from ``11``, where every domain idles after an
odd-numbered session, to ``00``), and a first synchronizer stage that
samples between the two bit changes, or whose two flops resolve a
metastable sample differently, holds ``01`` or ``10`` for one edge. Without
the filter that sample read as a take and cleared ``func_branch`` for one
edge, so one functional pulse was missing on every partition clock of the
domain. Even counts are not filtered, so a withdrawal sets ``func_branch`` as
early as before and the abort bound is unchanged. The echo is taken from
``code_prev_r``, one edge later than the synchronizer output, so it still
names the count that ``func_branch`` and ``shift_ready`` answer. A take
reaches ``func_branch`` one functional cycle later than without the filter.

The filter holds only if the two bits of a take count reach the first
synchronizer stage within one period of the fastest functional clock
(2.08 ns at 480 MHz) of each other, so that the mixed value lasts one sample
at most. Both bits leave flops of the same core edge, so the rule bounds the
difference of the two path delays. The timer of the OpenROAD flow cuts every
path between asynchronous clock groups and has no skew check, so the rule is
stated in the SDC of both builds but not checked there.

A release (``i_clk_take`` low) steps every odd take count, clears the session
flop at the next edge and enters ``ST_RELEASE``. The shift gates close at the end
of any high phase in progress, ``shift_busy`` clears, and in every domain
``func_branch`` sets three functional edges after the later of the two
changes. ``o_clk_released`` rises when the core sees every OCC functional
with the count of the withdrawal.

Heartbeat
=========

The failing case without the heartbeat is a take withdrawn while a slow OCC
holds it in its synchronizer, followed within a few functional cycles by a
core reset and a new take. The reset sets every take count to zero, so that
OCC's interlock holds, in order, the old odd code (``01``) and the zero
sampled during the reset. Right after the reset the core sees the OCC's
older answer (echo ``00``, not ready), counts the domain as functional and
steps its count to ``01``. The old ``01`` then reaches the echo with its
ready, the core takes it as the answer to the new take and opens the shift
branch, and one functional cycle later the OCC follows the zero and opens its
functional branch. A functional clock that stops within a cycle or two of the
reset and runs again while the new take waits gives the same sequence.

Each OCC therefore sends a heartbeat. A phase flop toggles on every edge of
``i_func_clk[d]`` and the heartbeat flop toggles when the phase flop is one,
so the heartbeat changes on every second edge and each level lasts two
functional cycles. The core samples every level even with the functional
clock at 480 MHz. The synchronized functional reset clears both flops, so
the heartbeat is known after a functional reset in a four-state simulation.
The hand-over takes the heartbeats through a two-flop synchronizer and a
compare register, all reset by the core reset to zero, and counts the
changes of each domain in a three-bit counter that holds at
``HEARTBEAT_COUNT`` (7). Until the count of a domain is reached its echo is
not taken as caught up, so the domain is neither ready nor functional for
the core. ``ST_RELEASE`` after the reset waits for it, ``ST_FUNC`` accepts
no take, and a take never steps its count.

The count follows from the stages between the take count and the core's copy
of the echo. Edge ``R`` is the core edge at which the reset loads the take
counts with zero, and ``f1``, ``f2``, ... are the edges of ``i_func_clk[d]`` after
it. No count changes again before the heartbeat count is reached, because no
take is accepted before then. The stages take a count sent after the reset
at the edges below.

================================== ======================================== ================
Stage                              Registers                                Post-reset from
================================== ======================================== ================
OCC synchronizer, first stage      ``u_core_sync`` stage 0                  ``f2``
OCC synchronizer, second stage     ``code_sync`` (take)                     ``f3``
Previous sample                    ``code_prev_r``                          ``f4``
Branch flops                       ``code_branch_r``, ``func_branch_r``     ``f5``
Answer flops                       ``code_ready_r``, ``shift_ready_r``      ``f6``
================================== ======================================== ================

``f1`` can still sample the count from before the reset, which is the
synchronizer uncertainty on the functional side. The echo and the
heartbeat reach the core through synchronizers of equal depth. A heartbeat
change made at ``f7`` or later is sampled by a core edge at which the answer
flops have held their post-reset value for at least one functional cycle,
so when the core counts that change its own copy of echo and ready holds a
post-reset answer. This one edge of separation is the uncertainty on the
core side. The counted change must therefore have been made at ``f7`` or
later, which is the interlock depth of five plus one edge on each side.

Without a functional reset the heartbeat changes every second edge. A
functional reset clears it, and a reset that follows a toggle by one edge
gives two changes one edge apart, but after every change made by a reset the
next change needs at least two edges. The first five changes after ``R``
therefore come no earlier than ``f1``, ``f2``, ``f4``, ``f5`` and ``f7``,
and the fifth is always at ``f7`` or later. The synchronizer and compare
register of the core restart from zero, so the first change that the core
counts may be only the synchronizer taking up a heartbeat of one, made before
the reset. Five changes of the OCC plus that one give six, the least count
that meets the rule, and the fifth change then has no edge to spare.
``HEARTBEAT_COUNT`` is 7, which keeps one change of margin as the count of
six did before the filter added ``code_prev_r``.
Each change the core counts after the first is a distinct change of the
heartbeat after ``R``, because the synchronizer is in reset at ``R``, and a
change that the core misses at a fast clock only delays the count.

With every functional clock at 48 MHz or faster (``T_f`` at most 10 core
cycles) the first take after a core reset is accepted at the latest at core
edge 147, counted from edge 0 that first samples ``i_core_rst_n`` high. The
hand-over leaves its reset at edge 2 and samples the heartbeat first there.
If the heartbeat changed just before that sample, the seventh counted change
comes up to ``7 x 2 T_f`` = 140 cycles later. It is sampled by edge 142, or
by edge 143 if that sample is metastable, passes the second synchronizer
stage and the compare register and reaches the count at edge 145.
``ST_FUNC`` follows at edge 146 with ``o_clk_released`` high, and a take
sampled at edge 147 steps the take counts. In general the bound is
``7 + 14 T_f`` core cycles, rounded up. By then every OCC has also returned
to its functional branch, which takes at most ``4 T_f`` plus 4 core cycles
after the reset (see `Abort`_). ``make test-clk`` measured the first core
edge with ``o_clk_released`` high at most 141 core cycles after edge 0 with
every clock at 50 MHz, and 20 with every clock at 480 MHz.

A domain whose clock is stopped, or whose functional reset is held, gives no
heartbeat. ``ST_RELEASE`` then waits ``FUNC_CLOCK_LIMIT`` cycles, pulses
``o_return_late`` and marks the domain late, and a take then passes over it,
so the hand-over is reported late after another ``FUNC_CLOCK_LIMIT`` cycles
(or, with a functional reset held, reports the functional reset as soon as
the take is raised). If the clock runs again within the first limit, the
count completes and the take proceeds. No setting makes the hand-over wait
for a heartbeat without bound. The count restarts only with a core reset.

The hazard does not arise after a functional reset of one domain, because
that reset clears the pulse generator and the heartbeat but neither the
interlock nor the take counts, so the count still moves in single Gray
steps. A TAP reset reaches the clock controller only as an abort through
the session control, which also steps the counts. The camera build's clock
mux takes the raw ``i_core_rst_n`` as its asynchronous reset, which is a
core reset and so covered by the count.

Abort
=====

An abort in ``ST_TAKE``, ``ST_SETTLE`` or ``ST_SESSION`` runs as follows.
Edge ``c`` is the core edge that samples ``i_abort``.

=============== ==============================================================
Core edge       Event
=============== ==============================================================
``c``           Session flop and test mode clear, take counts step, stop sets.
                Every shift-gate enable falls, and every shift gate closes
                at the end of any high phase in progress.
``c + 1``       ``clk_shift`` is low and held. The scan-enable gate closes
                and ``o_scan_en`` falls.
``c + 2``       ``shift_busy`` clears.
``c + 2`` on    In every domain, edge ``f1`` after ``c + 2`` loads the
                synchronizer, ``f2`` its second stage, ``f3`` sets
                ``func_branch`` and opens every partition gate, and ``f4`` is
                the first functional pulse. A train in progress stops at a
                pulse boundary by ``f3``.
later           ``shift_ready`` falls at ``f4`` and the echo names the
                withdrawal from ``f5``. Both reach the core two core cycles
                later. When every OCC is seen functional, the stop
                clears (``ST_DONE``), ``clk_shift`` restarts with a full low
                phase and ``o_clk_released`` rises.
=============== ==============================================================

With ``T_f`` the functional clock period, ``f1`` comes at most ``T_f`` after
``c + 2``, so the first functional pulse comes at most 2 core cycles plus
``4 T_f`` after ``c``. At 50 MHz ``T_f`` is 9.6 core cycles, which gives
40.4 core cycles against the limit of 64. At 480 MHz it gives 6 core cycles.
The functional clocks are therefore back within 64 core cycles for every
functional clock of 50 MHz and faster. An abort in ``ST_DONE``,
``ST_FUNC`` or ``ST_RELEASE`` has no effect, and after an abort the
controller waits in ``ST_DONE`` until ``i_clk_take`` is low.

A core reset takes the same return path. The session flop, take counts and
stop are reset two core edges after the pin is sampled low, and the divider
keeps toggling, so the first functional pulse comes at most 4 core cycles plus
``4 T_f`` after that sample. The scan-enable gate has no reset and follows the
session flop one core cycle later, so ``o_scan_en`` falls three core edges
after the pin is sampled low.

Scan enable changes at three places, each at least one core period from every
rising edge of a partition clock. In a session its register changes on a
rising edge of ``clk_shift`` that gives no shift pulse, because the sequencer
issues no advance in the cycle in which its own scan enable changes. A
capture pulse never comes near it, because the capture start is issued no
earlier than the shift edge at which scan enable falls and passes two
functional synchronizer stages, and scan enable rises only after the done
has passed its synchronizer.
The gate opens one core cycle after the session flop, while every OCC is on
its shift side and the sequencer has not yet seen the session. The gate
closes one core edge after the session flop falls. The last shift pulse can
rise at the edge at which the session flop falls, one core period before.
The first functional pulse of a returning OCC comes three functional edges
after its synchronizer has taken the withdrawn take, more than three core
cycles after the session flop even at 480 MHz.

Resets
======

Each reset has the effects below.

===================== =========================================================
Reset                 Effect in the clock controller
===================== =========================================================
``i_core_rst_n``      Synchronized in two stages. The state machine, session
                      flop, take counts, heartbeat counts, stop, test mode
                      and functional reset report reset. The divider runs at
                      ratio 2 and the OCCs return to functional as on an
                      abort.
                      ``o_core_rst_n`` falls one cycle later and rises at
                      least 12 cycles after the synchronized release.
Shift reset           The internal core reset synchronized to ``clk_shift``.
                      Scan enable register and capture done detection reset.
Tester-clock reset    The core reset synchronized to ``i_tester_clk`` (camera
                      build). Clears the toggle register of the tester clock
                      detector.
``i_func_rst_n[d]``   Synchronized in domain ``d``. The pulse generator
                      returns to idle and the heartbeat clears. The
                      interlock flops are not reset, so the functional
                      branch does not open during a session.
                      During ``ST_TAKE``, ``ST_SETTLE`` and ``ST_SESSION`` the
                      reset is reported once on ``o_func_reset`` with the
                      lowest domain in reset, and the session controller
                      aborts.
===================== =========================================================

The internal core reset is released only while the core sees the shift reset
asserted, and only after a hold counter has run for ``RELEASE_HOLD`` (12) core
cycles since the synchronized pin release. The counter is cleared by the
synchronized pin reset. The copy of the internal reset that feeds the shift
synchronizer is moved only on core edges where ``clk_shift`` falls, which are
the edges at which the phase register reads high. ``clk_shift`` is itself a
core register, so this copy never changes on the edge that samples it.

The hold exists for a start from unknown register values with the pin low
from power-up. The divider then has no known phase during the pin reset,
because its reset edge needs a sample of the pin high first. Its phase
becomes known only at the restart in the first cycle after the pin release.
Without the hold, the internal reset would sample an unknown acknowledge at
that point, and the gate-level simulation would keep ``o_apb_pready``,
``o_apb_pslverr`` and ``o_s_axis_tready`` unknown. Counted from the edge that
samples the pin high, the divider restarts low at edge 2, the copy takes the
reset at edge 4, ``clk_shift`` rises at edges 5 and 7, the acknowledge
synchronizer passes it at edge 9, and the hold runs out at edge 13. The
internal reset rises at edge 14.

After a pin reset of one sample the shift domain has not seen the reset
before the release either, and its acknowledge arrives at edge 9 as above.
``o_core_rst_n`` therefore rises 14 core cycles after the pin is first
sampled high whenever the acknowledge arrives within the hold. The
specification allows 16. In the gate-level start with the pin low from
power-up, the partition clocks stay unknown for a few core cycles after the
pin release, while the internal reset still holds, because the shift-gate
latches see their first known ``clk_shift`` level only after the restart.

The functional reset seen by the core is stretched by three functional cycles
before its two-flop core synchronizer, so even a reset of one 480 MHz cycle is
reported. The pin itself is sampled only on rising edges of its own clock. A
low level of two periods spans at least one edge outside the setup and hold
window of the first synchronizer flop, which is why the specification gives
two periods of ``i_func_clk[d]`` as the minimum low time. A shorter level is
either sampled, with the full effect, or missed.

Timing Notes
============

The notes below concern paths that need care in synthesis and timing.

* ``clk_shift`` is a generated clock, the register output of the divider
  (through the clock mux in the camera build). Paths between core registers
  and shift registers are synchronous to it. The session flop and
  ``i_advance`` reach the shift gate latches in the same edge relation as a
  core-to-shift data path, and ``i_advance`` reaches ``shift_busy`` as a
  shift-to-core path of one core cycle.
* The divider's clock register drives clock pins only, and the core-domain
  logic reads the phase register instead. Both registers carry the ``keep``
  attribute, because synthesis would otherwise merge them and put the
  core-domain data loads on the root of the shift clock tree.
* The synthesized logic of either build uses no clock as data. In the camera
  build the tester clock reaches the core only through its toggle register, a
  crossing from the asynchronous tester clock into a two-flop synchronizer.
* The capture routing selects from ``CAPTURE_CFG`` ahead of each start
  synchronizer. The select is static during a session.
* Each heartbeat is a functional-domain register that reaches the core only
  through its two-flop synchronizer, an asynchronous crossing like the
  echo.
* The interlock synchronizers and ``func_branch`` carry no reset. In a
  simulation that starts from unknown values they become known two to three
  cycles after their sources, which are reset.

Verification
============

The unit testbench ``dv/unit/clk/wjr_clk_ctrl_tb.sv`` runs with ``make
test-clk`` (Verilator, random initial state, fixed seed), built once for
the divider and once for the camera build with the tester mux. Assertions are
on from time zero, because every assertion of the unit and of the wrappers is
qualified by its own reset. The first failed check ends the run, and a cycle
watchdog of 400,000 core cycles (a passing run takes about 112,000) ends a
hang.
The testbench drives the controller with a model of the sequencer in the shift
domain and of the session controller in the core domain. The core clock runs
at 480 MHz, and the functional clocks at 480, 200, 50 and 480 MHz, with their
phases moved at random before sessions and captures.

A monitor on all 32 partition clocks checks that every pulse is one whole high
phase of one source clock, rising and falling with it, and that no low phase
is shorter than a 480 MHz half period. It counts shift and capture pulses per
partition and domain. The expected counts come from the advances the model
issued and from the capture program. The testbench covers the cases below.

============================== ==================================================
Case                           Checks
============================== ==================================================
Sessions at ratios 2, 4, 8     Shift pulses per load equal the advances on active
                               partitions and zero elsewhere, with no functional
                               pulse. Capture pulses per window equal the program
                               (1 to 4 slots, 1 to 4 pulses, random order).
                               ``clk_shift`` period.
Retake                         A take aborted or withdrawn 1 to 12 core cycles
                               after it rose, at 480, 200 and 50 MHz, and raised
                               again in the cycle after the release (abort) or
                               in the next cycle (withdrawal): the new session
                               shifts and captures exactly its program with
                               every pulse whole and the gate assertions on
Early capture start            Start issued on the edge of the last advance, so
                               the shift-gate status has to hold the train back
Release during shift           Take withdrawn while advances run, also on the
                               edge where ``clk_shift`` rises at ratio 8
Abort                          During shift, during a train of 2 to 4 pulses at
                               50 MHz, in the low phase between the two pulses
                               of a 50 MHz double pulse (second pulse whole or
                               absent), between slots and during the take. Scan
                               enable low exactly one core edge after the abort
                               edge, functional runs on every partition clock
                               within 64 core cycles
Abort before a double pulse    Abort edge at every core cycle of four
                               functional periods after the capture start of a
                               50 MHz double pulse. The pulses of one partition
                               clock are sorted by their first gap: second
                               pulse withdrawn, both pulses given, or abort
                               before the train. The first outcome must occur.
Functional reset               During shift, reported with its domain, then
                               aborted. Two domains held in reset across a take,
                               reported once with the lower domain. While idle,
                               not reported, the clock keeps running, and a
                               capture in that domain works in the next session.
Core reset                     In a load and in a window, with the pin low for
                               1 to 20 samples. Test mode low two and scan
                               enable low three cycles after the pin is sampled, ``clk_shift``
                               toggling, release within 16 cycles, shift after
                               core, functional runs within 64 cycles, and a take
                               in the first cycle after the internal reset ends
Core reset after a withdrawn   Every domain at 480 MHz, then at 50 MHz. A take
take                           withdrawn 1.5 functional periods after it rose,
                               and the pin sampled low for one cycle at every
                               core cycle of the next three functional periods,
                               each offset once from each of the two even take
                               counts. The take rises again in the cycle of the
                               pin release while the sequencer model already
                               asks to shift. The new session shifts and
                               captures exactly its program with every pulse
                               whole and the gate assertions on. The time from
                               the pin release to ``o_clk_released`` is
                               recorded.
Skewed take code in a core     A second OCC of domain 0 at 480 MHz, whose take
reset                          code steps from ``11`` to ``00`` with one bit 30,
                               200, 500 or 900 ps before a functional edge and
                               the other 30 ps or the same time after it, in
                               both bit orders. Every partition clock of that
                               OCC must pulse on every functional edge.
Stopped clock in a core reset  The 50 MHz clock of domain 2 stopped high or low
                               between the withdrawn take and the reset, and the
                               take raised again at once. The clocks are not
                               taken while it is stopped. Restarted after 100
                               to 300 core cycles: the take completes and the
                               session captures in that domain. Restarted after
                               the late return: late return after 512 cycles,
                               late hand-over 512 cycles later, abort, then a
                               session that captures in the domain.
Capture budget                 Four slots of two pulses at 480 MHz, ratio 2, 240
                               captures
Stopped functional clock       A clock stopped high or low before the take: the
                               late hand-over after 512 cycles and not before,
                               the other domains back within 64 cycles of the
                               abort. A clock stopped in a session, ended by a
                               release or an abort: late return after 512
                               cycles, a second take reported late while it is
                               still stopped, no pulse on that domain, then the
                               clock restarted, functional again and captured
                               in the next session. A clock stopped high or low
                               before or inside the train of slot 0: late
                               capture program after 512 cycles and not before,
                               the other domains back within 64 cycles of the
                               abort, late return, then a capture in that
                               domain with the clock running again. No late
                               report with every clock running.
Scan enable monitor            In every scenario, no partition clock rises less
                               than one core period before or after a change of
                               the scan enable of its partition. Windows with
                               an early capture start are left out, because that
                               start comes ahead of the sequencer's scan enable
                               on purpose.
Delivered report               At every rising edge of ``clk_shift`` that
                               follows an edge with an advance,
                               ``o_delivered`` equals the state of the shift
                               gate latch of domain 0 at that edge, through
                               every session, abort, core reset and tester
                               clock stop. The run must see withheld advances.
Tester clock (camera variant)  Sessions on the 100 MHz tester clock, then
                               ``clk_shift`` back on the divider. The tester
                               clock stopped high or low, alone or in the cycle
                               of an abort: loss reported within 17 core cycles
                               of its last rising edge, functional clocks back
                               within 64 cycles of the abort edge, ``clk_shift``
                               on the divider afterwards.
============================== ==================================================

The results of ``make test-clk`` (divider variant) with its default seed are
listed below, with one figure of the camera variant. Both variants also
passed with seeds 1 and 2.

================================================== ===================================
Measurement                                        Result
================================================== ===================================
Capture start to done, 4 slots of 2 pulses         9 to 10 shift cycles, mean 9.09
at 480 MHz, 240 MHz shift
Capture start to done, random programs at          3 to 33 shift cycles
480/200/50/480 MHz
Functional clocks back after an abort              at most 39 core cycles
Functional clocks back after a core reset,         at most 41 core cycles
from the pin sampled low
Functional clocks back after a release during      at most 43 core cycles
shift
Functional clocks back after an abort, camera      at most 47 core cycles
variant with tester-clock stops
Scan enable low after the abort or release edge    exactly 1 core edge
Abort between the two pulses of a 50 MHz double    4 aborts, second pulse whole in
pulse                                              all 4
Abort swept over four functional periods after     40 aborts: second pulse withdrawn
the capture start of a 50 MHz double pulse         in 11, both pulses in 28, abort
                                                   before the train in 1
Take aborted or withdrawn in the hand-over and     18 sessions, each capturing its
raised again at once                               program
Core reset after a withdrawn take, new take at     68 runs (34 offsets) and 6 runs
once                                               with a stopped clock, each new
                                                   session capturing its program
Take count stepped from ``11`` to ``00`` with one    16 runs, no functional pulse lost
bit skewed across a 480 MHz functional edge
Core reset pin release to the first                at most 141 core cycles at 50 MHz,
``o_clk_released``                                 20 at 480 MHz
Internal core reset after the pin is sampled high  at most 14 core cycles
Delivered report checked after an advance          11,435 edges, 5,039 of them
                                                   withheld (camera variant 11,559
                                                   and 5,044)
================================================== ===================================

The sweep of a core reset after a withdrawn take and the stopped clock in a
core reset were also run on a copy of the RTL before the heartbeat count.
The 50 MHz sweep failed ``a_exclusive_shift`` (both gates of one OCC
enabled), the 480 MHz sweep failed ``a_released_caught_up``, and a clock
stopped high failed ``a_exclusive_shift``. The skewed take code case was run
on a copy of the RTL before the take filter and failed in its first run,
with 13 pulses for 14 functional edges on partition clock 0 (bit 0 leading
by 30 ps).

The heartbeat count was also lowered on a copy of the RTL with the take
filter, as a deliberate test fault. With ``HEARTBEAT_COUNT`` 3 the
central-compute variant of ``make test-clk`` passed (seed 7), so the unit
test does not show that the count is needed. With the filter a stale ready
can leave the answer flops only up to ``f3`` and a stale functional answer
only up to ``f2``, because a ready needs two equal odd samples and the echo
comes from ``code_prev_r``. A two-state simulation has no path delay and
no metastable sample, so ``f1`` takes the post-reset count and the two
synchronizers of the core never resolve a cycle apart. By the timing above
no functional-reset pattern then lets the core complete a count of 3 or more
while it still sees a stale answer.
The count of seven rests on the derivation, which also covers those two
effects. On a copy with ``HEARTBEAT_COUNT`` 2 the same variant stopped
after about 79,200 core cycles on ``a_session_ready``, because the session
flop set while the core did not see every OCC ready.

The abort proof (``make formal``, tasks ``timing``, ``bound`` and ``cover``)
and its assertion run in Verilator pass with the take filter and the
heartbeat count of seven. The gate-exclusion proof (``make formal``, target
``formal-retake``, task ``retake``) takes the hand-over with one OCC, its
heartbeat, take filter and interlock, and the shift-enable path of its
gate, leaves the core reset, the take, the abort and the clock phases free
in every cycle, and is proved unbounded by ``abc pdr`` with 37 invariants of
the take-count stages and the heartbeat count. Against a copy of the
hand-over without the heartbeat count it gives a counterexample, the case
described under Heartbeat. The Verification Plan describes its harness and
assumptions. The RTL gives ``a_take_heartbeat``
in a one-expression form under ``FORMAL`` for the proof. That assertion
follows directly from the RTL, because a take needs every domain that is
not late to be caught up, which includes its heartbeat count, so it cannot
fail without an edit of those signals and is no evidence for the count. The
evidence is the gate exclusion assertions in the sweeps above and the
``retake`` proof.

The assertions below are in the RTL. Those qualified by reset are checked
from the first reset of their domain on, with the qualifier of the shared
``wjr_assert_off``. ``wjr_reset_ctrl`` and ``wjr_clk_part_out`` keep these
checks on through later core resets, and the OCC interlock checks start at
the first release of the core reset. The gate wrapper also asserts that
each latch enable changes only while its clock is low. A core reset clears
``CAPTURE_CFG`` while a pulse train may still run in its functional domain,
so ``a_pulse_count`` compares the enabled cycles with the count sampled at
the start of the train, which is the count that the train uses.

=========================== ======================= ================================================
Assertion                   Module                  Property
=========================== ======================= ================================================
``a_exclusive_func``        ``wjr_occ``             Shift and functional gate latches never both
``a_exclusive_shift``                               enabled, from the first core reset release on
``a_pulse_count``           ``wjr_pulse_gen``       Done toggles after exactly the programmed
                                                    number of enabled cycles, with the count taken
                                                    at the start of the train
``a_no_pulse_when_busy``    ``wjr_pulse_gen``       No capture enable while the shift gate may be
                                                    open
``a_abort_session``         ``wjr_clk_handover``    Session flop clear and stop set after an abort
``a_abort_divider``         ``wjr_clk_ctrl``        ``clk_shift`` low two edges after an abort
``a_abort_stopped``         ``wjr_clk_ctrl``        ``clk_shift`` held low during the abort
``a_abort_bound``           ``wjr_clk_handover``    Every OCC seen functional, or reported late,
                                                    within ``FUNC_CLOCK_LIMIT`` core cycles of an
                                                    abort. The 64-cycle bound is measured above.
``a_take_caught_up``        ``wjr_clk_handover``    A take only with every OCC caught up and
                                                    functional
``a_released_caught_up``    ``wjr_clk_handover``    Released only with every OCC caught up and
                                                    functional, or late
``a_late_no_take``          ``wjr_clk_handover``    A late domain holds a withdrawn take count
``a_session_ready``         ``wjr_clk_handover``    No session with a functional branch open
``a_take_heartbeat``        ``wjr_clk_handover``    A take never steps a domain whose heartbeat
                                                    count is short. A one-expression form is
                                                    asserted under ``FORMAL``.
``a_late_shift_closed``     ``wjr_clk_part_out``    No shift-gate status on a late domain
``a_scan_gate_after_shift`` ``wjr_clk_part_out``    Scan enable closes one cycle after the session
                                                    flop and the shift-gate enables
``a_shift_late``            ``wjr_clk_ctrl``        No shift-gate enable on a late domain
``a_capture_late_limit``    ``wjr_capture_limit``   Late capture reported once, at the limit
``a_lost_divider``          ``wjr_clk_tester``      Tester branch deselected once the clock is lost
``a_core_after_shift``      ``wjr_reset_ctrl``      Core released only while the shift reset is
                                                    seen
``a_hold_first``            ``wjr_reset_ctrl``      Internal reset not released before the hold count
``a_release_bound``         ``wjr_reset_ctrl``      Internal reset ends within 16 cycles of the pin
``a_toggle_in_reset``       ``wjr_shift_div``       Divider toggles through reset
``a_stop_low``              ``wjr_shift_div``       Low one edge after a stop
``a_phase_copy``            ``wjr_shift_div``       Phase register equal to the clock register
                                                    after the first edge
=========================== ======================= ================================================

Limitations
===========

* After a core reset, a domain whose clock is stopped or whose functional
  reset is held for ``FUNC_CLOCK_LIMIT`` cycles pulses ``o_return_late``
  outside a session, because it gives no heartbeat. The session control
  ignores the pulse outside its release step, so no error is recorded.
* After an abort a capture train continues for up to two functional cycles
  until the withdrawn take reaches its domain, and it stops at a pulse
  boundary. The functional clock follows within two more cycles.
