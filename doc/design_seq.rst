==============================
Pattern Sequencer Design
==============================

.. sectnum::

Design
======

The pattern sequencer ``wjr_seq`` runs in the shift domain and drives every
per-cycle control of a session: the advance enable, scan enable, capture
start, the ring and MISR controls of the slices and the channel interface of
the stream port or pin router. Every output is a register, and every decision
is taken one shift cycle ahead from the inputs of the current cycle. The
sequencer implements the timeline of the Wajir-LBIST Interface Specification,
section Pattern timeline, and this document states how the RTL produces it
cycle by cycle.

The sequencer is split into the modules below.

================== ==========================================================
Module             Contents
================== ==========================================================
``wjr_seq``        Top level, one ``wjr_seq_part`` per partition
``wjr_seq_ctrl``   State machine, step decision, load counter, end and clear
                   steps, registered slice and channel controls
``wjr_seq_cfg``    Mode flags, longest active chain ``L``, ``L - 1`` and
                   ``PATTERN_COUNT - 1``, registered from the configuration
``wjr_seq_window`` Window cycle count, scan-enable settle phases, warm-up
                   count, capture start toggle, window requirements
``wjr_seq_count``  Pattern and unload index, last-pattern flag, reload and
                   snapshot counters, seed pointer
``wjr_seq_stats``  Last and longest window length, advance and cycle counts
``wjr_seq_part``   Pad length, real-load, unload and observation decode,
                   readiness, the registered per-partition controls and the
                   expected-bit stage of a compare session
``wjr_seq_masks``  Mask-table walk and per-partition pattern masks
``wjr_seq_sync``   Core and shift crossings and the status copy
``wjr_seq_pkg``    States, step kinds, widths
================== ==========================================================

``wjr_seq_ctrl`` holds the other four and drives them with single-cycle
step signals from its next-state logic: session start, window open (the last
observation step of a load), load open (the close of a window), pattern end,
warm-up step, first advance after a window and clear. They return their
counts and the window requirements, which the state machine combines with
the readiness of the partitions. A clear takes precedence over a step of the
same cycle in every counter it resets, and the pattern and unload index keep
their values through a clear for the status registers.

Configuration inputs are locked while a session runs, so they are used in the
shift domain as quasi-static values without synchronizers. The derived values
(the load length ``L``, ``L - 1``, ``PATTERN_COUNT - 1`` and each partition's
pad length ``L - L_p``) are registered continuously and settle within three
shift cycles, well before the run request has crossed into the shift domain.

Ports
=====

The ports of ``wjr_seq`` are listed below. ``P`` is ``NUM_PARTITIONS``, and
per-partition ports are packed with the partition outermost.

========================= === ========== ==================================================================
Port                      Dir Width      Description
========================= === ========== ==================================================================
``i_clk``                 in  1          Shift clock (``clk_shift``)
``i_rst_n``               in  1          Shift-domain reset, active low
``i_core_clk``            in  1          Core clock
``i_core_rst_n``          in  1          Core reset, active low
``i_run``                 in  1          Core level, run the session, rises after the clocks are taken
``o_run_done``            out 1          Core level, final pass, final observation step and compare done
``i_clear``               in  1          Core level, clear request
``o_clear_ack``           out 1          Core level, clear acknowledge
``o_capture_miss``        out 1          Core level, a tester window ended before its capture was done
``o_pattern_index_core``  out 32         Core copy of ``o_pattern_index``
``o_capture_stats``       out 32         Core copy, bits 15:0 last window length, bits 31:16 longest window
``i_mode``                in  2          ``CTRL.MODE``
``i_compare``             in  1          ``CTRL.COMPARE``, a compare session when the mode is stream
``i_part_en``             in  P          ``PART_ENABLE``
``i_chain_len``           in  P x 9      ``CHAIN_LEN[p]``
``i_warmup``              in  6          ``SHIFT_CFG.WARMUP``
``i_settle_fall``         in  3          ``WINDOW_CFG.SE_SETTLE_FALL``
``i_settle_rise``         in  3          ``WINDOW_CFG.SE_SETTLE_RISE``
``i_window_min``          in  6          ``WINDOW_CFG.WINDOW_MIN``
``i_pattern_count``       in  32         ``PATTERN_COUNT`` (LBIST and tester mode)
``i_reload_interval``     in  32         ``RELOAD_INTERVAL``
``i_snapshot_interval``   in  32         ``SNAPSHOT_INTERVAL``
``i_mask_table``          in  16 entries ``MASK_TABLE``, type ``mask_entry_t`` of the register package
``i_restart``             in  1          The session is a restart from a snapshot (LBIST)
``i_restart_pattern``     in  32         Snapshot pattern index ``k``
``i_restart_seed_ptr``    in  4          Snapshot seed-table pointer
``i_restart_reload_left`` in  32         Snapshot patterns left to the next reload
``i_restart_mask_ptr``    in  5          Snapshot mask-table pointer
``o_start_wait``          out 1          A tester-mode run waits before ``s0``
``i_tester_go``           in  1          Pin router has seen the start marker (tester mode)
``o_stim_pop``            out P          Channel cycle consumed in this cycle
``o_resp_push``           out P          Response cycle pushed in this cycle (compression mode)
``o_mask_pop``            out P          Head mask entry released (stream mode)
``o_stream_clear``        out 1          Clear the shift side of the stream path
``i_stim_ok``             in  P          A pop in the next cycle finds data
``o_exp_pop``             out P          Expected cycle consumed in this cycle, ahead of the stimulus cycle
``i_pair_ok``             in  P          Two pops in the next cycle find data
``i_exp_data``            in  P x 8      Expected bits of the cycle popped first, valid with ``o_exp_pop``
``i_next_ok``             in  P          Next packet ready for the last advance of a load
``i_last``                in  P          Packet being loaded has the last-pattern flag
``i_resp_ok``             in  P          A push in the next cycle finds room
``i_mask``                in  P x 32     Head of the mask queue
``i_stream_clear_done``   in  1          Shift side of the stream path is empty
``o_ring_clear``          out 1          Ring clear
``o_seed_load``           out 1          Seed load from entry ``o_seed_ptr``
``o_state_load``          out 1          Load ring, toggle-control LFSR and MISR from the snapshot
``o_seed_ptr``            out 4          Seed-table entry in use
``o_ring_advance``        out P          Ring step of each partition
``o_inject``              out 1          Inject channel data on the ring steps of this cycle
``o_obs_capture``         out 1          Scan-out registers capture, equal to ``o_advance``
``o_misr_absorb``         out P          Observation step absorbed by each MISR
``o_misr_clear``          out 1          MISR clear at session start
``o_mask_all``            out 1          Mask every unload output (first load)
``o_pattern_mask``        out P x 32     Pattern mask of the response being unloaded
``o_compare_strobe``      out 1          Golden compare, one cycle, LBIST only
``o_cmp_en``              out P          Observation step compared by each slice (compare session)
``o_cmp_expected``        out P x 8      Expected bits of that step, ``C`` low bits used
``o_snap_start``          out 1          Snapshot of ring, toggle-control and global state
``o_snap_misr``           out 1          Snapshot of the MISR
``o_advance``             out 1          Chain advance in this cycle
``i_delivered``           in  1          Shift gates open at the last rising edge of ``clk_shift``
``o_scan_en``             out 1          Scan enable before the clock controller's register stage
``o_capture_start``       out 1          Capture program start, toggle
``i_capture_done``        in  1          Done of the last capture slot, one-cycle pulse
``o_pattern_index``       out 32         Pattern being loaded
``o_unload_index``        out 32         Pattern whose response is being unloaded
``o_obs_step``            out 8          Observation step number, valid with ``o_misr_absorb``
``o_load_start``          out 1          First advance of a load
``o_reload_left``         out 32         Patterns left to the next seed reload
``o_mask_ptr``            out 5          Mask-table pointer, 16 when the table is used up
``o_window_len``          out 16         Last window length in shift cycles
``o_advance_count``       out 32         Advances of the session
``o_session_cycles``      out 32         Shift cycles of the session
========================= === ========== ==================================================================

State machine
=============

The control runs the states below. A clear request moves every state to
``SEQ_CLEAR``, and a run request that falls during a session moves it to
``SEQ_HALT``.

============== =================================================================
State          Activity
============== =================================================================
``SEQ_IDLE``   Waits for a rising run request, and in tester mode then
               holds ``o_start_wait`` until ``i_tester_go``. Scan enable is
               low.
``SEQ_PREP``   Session warm-up. Seeding in the first cycle, scan enable high,
               ``W`` warm-up ring advances in compression mode, rise settling.
``SEQ_LOAD``   Advances ``0`` to ``L-1`` of a load or of the final pass, then
               the last observation step, which may wait for response room.
``SEQ_WINDOW`` Capture window from ``w = 0`` until the first advance of the
               next load or of the final pass is issued.
``SEQ_END``    Final observation step, compare strobe and mask pop, then
               ``COMPARE_WAIT`` cycles for the slice compare to settle.
``SEQ_DONE``   ``o_run_done`` high until the clear.
``SEQ_HALT``   Every output quiet after a withdrawn run or a capture miss,
               except a pending observation step taken on the way in.
``SEQ_CLEAR``  ``o_stream_clear`` high. The acknowledge rises when the stream
               side reports empty and falls with the request.
============== =================================================================

Step decision
=============

In every cycle the control proposes one step for the next cycle: an advance
with its index ``i``, an observation step alone (after the last advance), or a
warm-up ring advance. Each ``wjr_seq_part`` decodes the proposal for its
partition from registered state only:

* real load cycle when the step is an advance of a load and ``i >= L - L_p``,
* ring advance on a real load cycle or a warm-up step,
* channel pop on a ring advance in compression mode,
* observation step ``i - 1`` (or ``L - 1`` for the step alone) when the load
  is observed and the step number is below ``L_p``,
* response push on an observation step in compression mode outside a compare
  session,
* expected pop on an unload cycle of a compare session, which is an advance
  with ``i < L_p`` of an observed load or of the final pass.

A partition is ready when ``i_stim_ok`` is high if it takes one channel cycle
(a pop or an expected pop alone), ``i_pair_ok`` is high if it takes both, and
``i_resp_ok`` is high if it pushes. The control issues the step when every active partition
is ready and, for the last advance of a stream load whose packet is not the
last, every active ``i_next_ok`` is high. The issue signal loads every
per-partition control register in the same edge, so all partitions step in
lockstep. The only path from the channel interface inputs is this AND into
register enables, and the ``i_*_ok`` inputs are themselves computed by the
stream port from its own registers and the registered pops and pushes.

The last-pattern flag in stream mode is taken from ``i_last`` of the active
partitions with ``L_p = L``, because only they pop on every advance of the
load. It is sampled when the last advance of the load is issued. In LBIST and
tester mode the last pattern is ``PATTERN_COUNT - 1``.

In a compare session the sequencer pushes no response, so ``i_resp_ok`` is
never waited for, and the compare flag of ``wjr_seq_cfg`` is the AND of
``i_compare`` and stream mode.

The observation step after the last advance carries a response push for the
partitions with ``L_p = L``. It waits for ``i_resp_ok`` like any other push.
While it waits, scan enable stays high and no window cycle has started, so a
full egress FIFO adds stall cycles but never lengthens or splits a window.

Timeline
========

Session start
-------------

The run request is seen in cycle ``r`` and the session starts in cycle
``s0 = r + 1``. In tester mode ``o_start_wait`` rises in ``r + 1`` instead,
and the session starts in the cycle after the first cycle in which both
``o_start_wait`` and ``i_tester_go`` are high. Scan enable is the
sequencer's register, and the clock controller adds one register stage
before the partitions.

================================ =====================================================
Cycle                            Event
================================ =====================================================
``s0``                           Seed load from entry 0 (LBIST), state load (restart)
                                 or ring clear (compression). MISR clear except in a
                                 restart. Scan enable high, ``o_mask_all`` high.
``s0+1`` to ``s0+W``             Warm-up ring advances with channel data, all active
                                 partitions together, each one waiting for
                                 ``i_stim_ok`` (compression mode only)
``max(s0+1+S_r, s0+W+1)``        First advance of load 0 when every full-length
                                 partition has stimulus
================================ =====================================================

In tester mode the session warm-up runs as a window with ``w = 0`` at ``s0``
and scan enable already risen: the warm-up steps fall in cycles
``s0 + WINDOW_MIN - W`` to ``s0 + WINDOW_MIN - 1`` and load 0 starts at
``s0 + WINDOW_MIN``, so every load of a tester session starts a whole number
of periods ``L + WINDOW_MIN`` after the first.

Load
----

Advance ``i`` of a load shifts every active partition. The observation side
takes step ``i - 1`` on the same edge, so the unload of response ``k - 1``
ends with step ``L - 1`` in the first cycle of window ``k``. No step of the
first load of a session is absorbed or pushed, and ``o_mask_all`` is high
until the first advance of load 1. ``o_pattern_index`` increments when a
window closes, so it holds ``k`` from the first advance of load ``k``.

Compare session
---------------

The expected bits of unload cycle ``i`` are popped with advance ``i``, in the
same cycle as the stimulus pop of that advance, and the stream port delivers
them on ``i_exp_data`` as the first of the two channel cycles. The
partition's expected stage (``expected_r`` of ``wjr_seq_part``) is loaded on
that edge, with the registered pop as its enable, and nothing else writes it.
Observation step ``i`` is taken with advance ``i + 1``, or in ``w = 0`` (in
``f0`` after the final pass) for ``i = L - 1``, so the stage holds exactly
one step and is read one advance after its pop. A stall or a capture window
between the two leaves it unchanged.

=================================== =================================================
Cycle                               Event
=================================== =================================================
Advance ``i < L_p``                 ``o_exp_pop`` and, on a real load cycle,
                                    ``o_stim_pop``. Stage loaded at the end of the
                                    cycle.
Advance ``i + 1``, or ``w = 0``     ``o_misr_absorb``, ``o_cmp_en`` high, and
or ``f0`` for ``i = L - 1``         ``o_cmp_expected`` holds the bits of step ``i``.
                                    ``o_obs_step = i``.
=================================== =================================================

``o_cmp_en`` is a register loaded with the absorb decode of the step AND the
compare flag, so it is high in exactly the cycles of ``o_misr_absorb`` in a
compare session. Load 0 pops no expected bits and enables no compare, because
its observation steps are not absorbed. The final pass pops the expected bits
of response ``N - 1``, which the stream port takes from the unload packet.

Capture window
--------------

Window cycles are numbered from ``w = 0``, the cycle after the last advance in
which the last observation step is taken. ``S_f`` and ``S_r`` are
``SE_SETTLE_FALL`` and ``SE_SETTLE_RISE``, and ``d`` is the cycle in which
``i_capture_done`` is high.

================================== ===================================================
Cycle                              Event
================================== ===================================================
``w = 0``                          Last observation step. Ring clear (compression),
                                   seed reload when due (LBIST). ``o_scan_en`` low,
                                   mask-table walk starts.
``w = 1``                          Scan enable low at the partitions. Mask pop of
                                   every active partition (stream, observed load).
                                   First warm-up ring advance.
``w = 1`` to ``S_f``               Settle after the fall
``w = 1 + S_f``                    ``o_capture_start`` toggles
``d``                              Done pulse from the clock controller
``d + 1``                          ``o_scan_en`` high
``d + 2`` to ``d + 1 + S_r``       Scan enable high at the partitions, settle
``F``                              First advance of the next load, where ``F`` is the
                                   latest of ``d + 2 + S_r``, ``WINDOW_MIN``,
                                   ``W + 1`` (compression, not after the last pattern)
                                   and ``n + 1`` for a mask-table walk of ``n``
                                   entries (LBIST and tester)
================================== ===================================================

The window length reported in ``o_window_len`` is ``F`` (cycles ``w = 0`` to
``F - 1``), and it includes any cycles in which the first advance waits for
stimulus. The window after the last pattern clears the rings, takes no warm-up
and is followed by the final pass.

In tester mode the window is ``WINDOW_MIN`` cycles (at least ``W + 1``, as
the start check guarantees), and the W warm-up steps take the last W cycles
of it. When the window reaches that length and the scan-enable rise and
settle (``d + 2 + S_r > WINDOW_MIN``), or the mask-table walk, are not
finished, the sequencer stops in ``SEQ_HALT`` and raises ``o_capture_miss``.
The same check closes the session warm-up of a tester session.

Final pass and end
------------------

The final pass issues ``L`` advances with no ring step and no channel data
and observes response ``N - 1`` as usual. In the cycle after the last advance
(``f0``) the final observation step is taken and ``o_scan_en`` falls. In
``f0 + 1`` the compare strobe (LBIST) and the last mask pop (stream) are
issued. ``COMPARE_WAIT`` cycles later (parameter, default 4) the run-done level
rises and reaches the core through a two-flop synchronizer.

In a compare session ``o_cmp_en`` of the last step is high in ``f0``, and the
slices register its difference in ``f0 + 1``. The run-done level rises in
``f0 + 1 + COMPARE_WAIT``, so with the default it follows the registered
difference by four shift cycles. The session controller then waits for the
fail path to settle before it forms the result.

Masks and reloads
=================

The mask-table walk keeps one pointer of five bits (16 means used up).
In each cycle of window ``k`` from ``w = 0`` it reads the entry at the pointer
and applies it to the mask of its partition when its pattern is ``k``, skips
it when its pattern is below ``k``, and stops at a later pattern or the end
of the table. An invalid entry ends the table, so the pointer then moves to
16. The masks are cleared at the end of ``w = 0``
and hold response ``k``'s masks through load ``k + 1``. In stream mode the
pattern mask is ``i_mask`` registered once. The mask pop in ``w = 1`` changes
the queue head, and the new head reaches ``o_pattern_mask`` in ``w = 3``,
before the first observation step of the next load.

The reload counter starts at ``RELOAD_INTERVAL`` (or the restart value) and is
stepped at ``w = 0`` of every window but the last. When it reads one, the seed
pointer advances modulo 16, ``o_seed_load`` is asserted with the new pointer,
and the counter is reloaded. Pattern ``k`` is therefore loaded from entry
``(k / R) mod 16`` without a divider.

Snapshots and restart
=====================

The snapshot counter starts at ``SNAPSHOT_INTERVAL`` and steps next to the
reload counter, in the cycle that issues the last observation step of every
load but the last. When it reads one, the next load is a snapshot load and the
counter is reloaded, so no divide is needed. ``o_snap_start`` is issued with
the first advance of a snapshot load, when the ring registers of the slices
still hold the state that the load starts from and ``o_pattern_index``,
``o_seed_ptr``, ``o_reload_left`` and ``o_mask_ptr`` hold the global part.
``o_snap_misr`` follows at ``w = 1`` of the window after that load, once the
last observation step has entered the MISR. Neither waits for the snapshot
store.

A restart loads the pattern index, seed pointer, reload counter and
mask-table pointer from the ``i_restart_*`` inputs and issues
``o_state_load`` instead of ``o_seed_load`` and ``o_misr_clear`` at ``s0``.
The first load of a restart is a snapshot load when the interval is
nonzero, so the snapshot that the restart came from is taken again, and the
snapshot counter starts at the interval as in any session. Nothing is derived
from the pattern index, and the first load of the restart is masked as the
first load of any session.

Clear and abort
===============

An abort stops ``clk_shift`` with the sequencer in any state. When the clock
restarts, the withdrawn run request moves the sequencer to ``SEQ_HALT`` within
three shift cycles, and the clear request then moves it to ``SEQ_CLEAR``.
Until then the sequencer can issue advances that the closed shift gates
withhold.

Every observation output (``o_misr_absorb``, ``o_resp_push``, ``o_cmp_en``,
``o_snap_misr`` and ``o_compare_strobe``) is qualified with the delivery of
the advance it observes. The clock controller reports on ``i_delivered``
whether the shift gates were open at the last rising edge of ``clk_shift``.
A register that remembers whether the previous cycle issued an advance
selects that report, and otherwise the held delivery of the last advance,
because an observation step can follow its advance after a stall. The
qualifying AND sits behind the step registers, so a step of an advance that
no partition received reaches no MISR, packer, compare, fail record,
snapshot or tester pin.

A load that is left with the run withdrawn or the clear request seen still
owes the observation step of its last issued advance (``cnt - 1``). The
control takes it as a lone observation step without an advance, for each
partition as its own response room allows, and holds off the clear for one
more cycle so that the packer still writes the word into its FIFO before
``o_stream_clear`` rises. The step is qualified like any other, so it acts
only if its advance was received.

The capture start toggle is reset only by the shift-domain reset, because the
clock controller detects a start as a change of the toggle. A stale done pulse
is ignored outside a capture wait. The clear state also resets every
expected stage, so no expected bits of one session reach a compare of the
next. Status outputs (pattern index, window
lengths, counts) survive the clear step so that software can read them after
the session, and they are reset when the next session starts.

The status copy uses a request toggle and a returned acknowledge level. The
held word changes only while the two agree, so the core side always samples
a stable word.

Efficiency budget
=================

The window length is ``F = (1 + S_f) + T_c + (2 + S_r)``, where ``T_c`` is the
number of cycles from the cycle in which ``o_capture_start`` toggles to the
cycle of the done pulse. With one settle cycle each way the sequencer's own
share is five cycles: ``w = 0``, the fall settle cycle, the cycle of the done
pulse, the cycle in which the sequencer's scan enable is high but the clock
controller's stage is not, and the rise settle cycle. A window of 16 shift
cycles therefore leaves ``T_c = 11`` to the clock controller. The table below breaks that share down for four
domains of two pulses at 480 MHz and a 240 MHz shift clock.

======================================================= ============== ===========
Item                                                    480 MHz cycles Shift cycles
======================================================= ============== ===========
Eight pulses                                            8              4
Four two-flop synchronizers in the functional domains   8              4
Two-flop synchronizer and pulse detect in the shift                    2
domain
Phase alignment                                                        1
Total ``T_c``                                                          11
======================================================= ============== ===========

Each asynchronous crossing can add up to one destination cycle of phase, so
the share holds only when the phase losses add up to at most one shift cycle.
The window length against the spec target is measured in the top-level
streaming test. ``make test-seq`` models the capture as exactly 11 cycles and
measures a window of 16 shift cycles, an efficiency of 94.1% at ``L = 256``.

Verification
============

The unit testbench ``dv/unit/seq/wjr_seq_tb.sv`` runs ``wjr_seq`` alone with a
stream-side model written from the channel interface contract (FIFO with
headers, four mask entries and random arrival, egress room with a random
sink, random withdrawal of each ``ok`` input) and a capture model that returns
the done pulse a fixed or random number of cycles after the start. A checker
derives every expected step from the specified timeline and the previous
cycle's inputs: each advance, pop, ring step, observation step and push, the
window events and their cycles, the seed reloads and seed pointers, the mask
pops and the pattern mask of every observed step, and the snapshot events
with their global part, computed by division in the testbench. At the end of each session
it checks the totals (``W + L_p`` pops and ``L_p`` observation steps per
pattern and partition, ``L`` advances per load, one mask pop per response,
and in a compare session ``L_p`` expected pops and compares per response).

For a compare session the model lays out each partition's bit stream in the
order of the specification's compare packets, with the unload packet after
the last pattern, and gives every expected cycle a value derived from its
partition, response and step. The checker then requires each expected pop to
take an expected cycle and each stimulus pop a stimulus cycle, and each
``o_cmp_en`` to carry, on ``o_cmp_expected``, the value of the step named by
``o_unload_index`` and ``o_obs_step``, popped exactly once and in order. The
run-done level must stay low in the cycle of the last compare and the cycle
after it.
The scenarios are listed below.

=========================== ====================================================
Scenario                    Purpose
=========================== ====================================================
``lbist_basic``             Mask table, reload every third pattern, unequal
                            chains, an inactive partition, random capture time
``lbist_reload_1``, ``_2``, Seed reload schedule for several intervals,
``_5``, ``_7``, ``_0``      including a wrap past entry 15 and no reload
``lbist_table_walk``        Eight entries on one pattern and a table that is
                            walked to its end, walk bounding the window
``lbist_restart``,          Restart from pattern 6 with a reload and mask
``lbist_restart_skip``      entries straddling it, with the pointer at the next
                            entry or at entry 0 (entries skipped)
``lbist_snap_reload``       Snapshots every fourth pattern, each coinciding
                            with a seed reload, then a restart from each one
                            with the values recorded at its snapshot event
``lbist_snap_mask``         Snapshots every third pattern with reloads every
                            fifth, each followed by a mask-table entry of its
                            own pattern, restarts from each including the
                            last pattern
``stream_random``           Random supply and backpressure, ``W = 5``
``stream_last_shift``       Backpressure on the last shift before capture, and
                            on the last observation step
``stream_single_cell``,     ``L = 1`` without warm-up, and mixed lengths with a
``stream_mixed_one``        one-cell partition
``stream_budget``           ``L = 256``, ``W = 8``, one settle cycle each way,
                            capture of 11 cycles, window length against 16
``stream_budget_unequal``   The same with eight partitions of 200 to 256
                            cells, same window and session length
``compare_random``          Compare session with random supply, withdrawn
                            ``ok`` and ``i_pair_ok``, snapshots, and response
                            backpressure that must be ignored
``compare_last_shift``      Advances held on expected bits, including the last
                            shift before capture, and held by ``i_next_ok``
``compare_pads``,           Short chains beside a long one (advances with no
``compare_single_cell``     pop), and ``L = 1``
``compare_one_pattern``     ``N = 1``: no expected bits in load 0, the final
                            pass from the unload packet
``compare_budget``          The budget session in compare mode: same window and
                            session length as ``stream_budget``
``tester_exact``,           Exact tester windows, and a capture miss
``tester_miss``
``tester_timeline``,        Start on ``i_tester_go``, load starts at
``tester_min_window``       ``s0 + WINDOW_MIN + k(L + WINDOW_MIN)``, snapshots
                            and table masks, and ``WINDOW_MIN = W + 1``
``tester_miss_prep``,       Capture miss in the session warm-up (rise settle
``tester_miss_walk``        too long) and from a mask-table walk longer than
                            the window
``abort_in_capture``,       Shift clock stopped inside a capture, clear, then a
``after_abort``             clean session
``abort_in_load``           Run withdrawn in mid-load with the source starved,
                            no advance issued on the way to the halt, and the
                            observation step of the last received advance
                            taken
``gates_closed_0`` to       Shift gates closed at a random advance of load 2,
``gates_closed_5``          run withdrawn 0 to 6 cycles later, every second
                            run with the stimulus starved three cycles before
                            the close, so that the step of the last received
                            advance is pending: each partition absorbs,
                            pushes or compares exactly the observation steps
                            of the received advances
``compare_gates_closed_0``  The same in compare sessions
to ``_5``
``compare_abort_in_load``,  Compare session withdrawn in mid-load with expected
``compare_after_abort``     bits in the stages, the clear step empties them,
                            then a clean compare session
``reset_mid_load``,         Reset in mid-load, then a run request in the first
``first_cycle_after_reset`` core cycle after reset
=========================== ====================================================

Every register starts from a random value (Verilator ``--x-initial unique``),
and ``make test-seq`` runs the test with three initialization seeds. The
concurrent assertions at the end of each module check the load length, the
warm-up count, scan enable low during a capture, pops and pushes only after
their ``ok`` inputs, and the quiet outputs of inactive partitions. For a
compare session they check that expected bits are popped only with an advance
on an unload cycle, only after ``i_stim_ok`` (``i_pair_ok`` with a stimulus
pop), exactly ``L_p`` times in an observed load, that every compare reads a
loaded stage and no stage is loaded before it is read, that no response is
pushed, and that run done stays low during a compare and the cycle after it.

A core reset clears the configuration registers at once, while the shift
domain runs on until its own reset arrives through the reset synchronizer.
The sequencer then reads the reset values for a few shift cycles, which no
port shows because scan enable and the shift gates are already closed by the
core-domain session flop. The three checks that read the configuration
(``a_load_length``, ``a_window_warmup``, ``a_start_wait_before_session``,
``a_exp_pops_per_load`` and ``a_no_expected_outside_compare``) are therefore
also held off while the internal core reset is low. That
reset is held until the shift reset has been seen, so it covers exactly the
cycles between the core reset and the shift reset. Outside a core reset
the configuration is locked during a session, and the checks run as before.
