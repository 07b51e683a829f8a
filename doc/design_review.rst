=====================
Design Review Results
=====================

.. sectnum::

Findings
========

The architecture was reviewed before design work by reviewers who had only
the requirements and the plan, and a second time later from the same
material. Weighted fill and the on-chip expected-response compare were
reviewed in the same way before their design, and DR-28 to DR-32 come from
that review. Each finding below was checked against the plan and the plan was
fixed. The table gives the failing case, its severity, the fix, and the test
or run that covers it with its current status.

.. list-table::
   :header-rows: 1
   :widths: 6 8 30 30 26

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covering test or run, status
   * - DR-1
     - high
     - A stream stall stopped ``clk_shift``. The FIFO pointer synchronizers
       run on it, so a session starting with empty ingress FIFOs, or with a
       full egress FIFO, never saw a pointer move and hung.
     - ``clk_shift`` runs for the whole session. A stall is one registered
       advance enable computed a cycle ahead from the FIFO levels.
     - ``make test-top-stream-empty-start`` (every ingress FIFO empty at
       the start), ``-dry-last`` (one FIFO dry at the last advance of a
       load) and ``-egress-full`` (sink held until an egress FIFO is full),
       eight partitions each, and ``make test-seq``. Pass.
   * - DR-2
     - high
     - A restart from a snapshot restored only PRPG, MISR and pattern index,
       so the next seed reload came at the wrong pattern from the wrong seed
       and a mask entry was never applied.
     - The snapshot holds a global part with the seed pointer, patterns left
       to the next reload, mask-table pointer and checkpoint pointers, sampled
       after any reload at ``k``. A restart restores them and never reloads
       at ``k``.
     - ``make test-lbist-restart`` restarts from a snapshot at a seed
       reload, one in mid-run and one followed by a mask-table entry, and
       compares later signatures, checkpoints and snapshots bit for bit
       with the uninterrupted run. ``make test-seq`` and ``make test-sig``
       cover the unit parts. Pass.
   * - DR-3
     - high
     - Packet ``k`` carried the mask of response ``k-1``. The last response
       leaves in the unload-only pass, which has no packet, so it was
       compacted with a stale mask and an X reached the egress and the MISR.
     - Packet ``k`` carries the mask of its own response, which waits in the
       partition's mask queue until that response is unloaded.
     - ``make test-top-stream-xmask`` puts an X in the last pattern's
       response, masked by its own packet. The X monitor of every top-level
       test checks each compactor and MISR input. Pass.
   * - DR-4
     - high
     - Warm-up existed only inside capture windows, so load 0 had none and
       every later pattern was offset by ``W`` cycles. The last window waited
       for stimulus that never came.
     - A compression session starts with exactly ``W`` warm-up cycles with
       the chain clocks gated. The window after the last capture clears the
       rings and takes no channel data.
     - Every stream test checks every loaded bit of pattern 0 and of the
       last pattern, and ``make test-cam-cubes2``, ``-cubes4`` and
       ``-cubes8`` run tester sessions with warm-ups of 8, 16 and 32
       cycles. Pass.
   * - DR-5
     - medium
     - The registered scan-out stage delayed the unload by one cycle. The
       MISR took the previous unload's last bit in cycle 1 and missed the
       current last bit.
     - The observation side runs exactly one advance behind the chain shift
       and gets its last step in the first cycle of the next window.
     - Every stream and tester test checks every bit of every response,
       ``make test-lbist-single`` and ``make test-lbist-keyon`` the
       signatures, and ``make test-lbist-checkpoints`` the checkpoint
       numbering. Pass.
   * - DR-6
     - high
     - The divider stopped during a core reset, so the shift-domain reset
       synchronizer never sampled the reset. Scan enable and the shift gates
       kept their session values.
     - The divider keeps toggling through a core reset. The core's internal
       reset waits for the shift domain's acknowledge. Scan enable and shift
       gates are qualified by a core-domain session flop that resets to zero.
       The clock mux returns to the divided clock without a tester-clock edge.
       After the pin release the internal reset is held for 12 core cycles
       before the acknowledge counts, so that from unknown register values
       the shift domain takes its reset on a divided clock of known phase.
     - ``make test-clk`` (core resets in mid-session), ``make
       test-clk-prims`` (clock mux held in reset from time zero), ``make
       test-cam-core-reset`` (core reset with the tester clock stopped) and
       ``make test-top-stream-reset-core``. Pass. ``make gls-reset`` runs
       the synthesized netlists of both builds from X in Icarus, with the
       pin low from time zero and with the pin high first. Pass.
   * - DR-7
     - high
     - An abort left FIFOs, unpackers and packers mid-packet, so the next
       session loaded stale stimulus and framed stale response beats.
     - Every session ends with a clear step that empties every FIFO side,
       unpacker, packer, mask queue, sequencer state and fail-record path.
       Credits reload after the acknowledge.
     - ``make test-top-stream-proto1`` to ``-proto7`` raise each protocol
       error in mid-traffic and then run a session that passes bit for bit.
       ``make test-stream`` and ``make test-ctrl`` cover the clear step at
       unit level. Pass.
   * - DR-8
     - medium
     - A grant arriving one cycle before the grant timeout was stranded, and
       an immediate retry took the clocks from live functional logic.
     - The handshake is four-phase on every exit. After a timeout the
       request falls and a late grant is answered with done and pass low.
     - ``make test-ctrl`` (grant in the last timeout cycle, late grant and
       immediate retry) and ``make test-lbist-handshake`` at the top level.
       Pass.
   * - DR-9
     - medium
     - A dense GF(2) solve of each 1,310 by 2,112 cube system made the
       encoding figures take over an hour.
     - The encoder solves forward over the 64-bit ring state and is
       cross-checked against the dense solve on small cubes.
     - ``make test-encoding``: 300 cubes per figure in about 36 s, with 30
       cubes cross-checked against the dense solve. Passes.
   * - DR-10
     - medium
     - One 1% cube set for 8 channels cannot pass through 2 or 4 channels,
       and 16 pins serve at most two partitions at 8 channels.
     - Stream and tester tests share one sparse cube set, encoded separately
       for 2, 4 and 8 channels. Tester sessions run 2, 4 or 8 partitions.
     - ``make test-cam-cubes2``, ``-cubes4`` and ``-cubes8`` run sessions
       of 8, 4 and 2 partitions and compare every scan-out pin with the
       model. Pass. The stream tests draw their own random channel data
       rather than the same cubes.
   * - DR-11
     - medium
     - The fail log of 64 records exceeds 4,096 bits and needed a macro the
       budget left out.
     - The fail log sits behind the RAM wrapper as a 128 x 64 macro. The
       budget counts 25, 9 and 7 macros.
     - ``make synth`` reports 25 ``fakeregfile_128x64`` macros in
       ``wjr_lbist_cc`` and 9 in ``wjr_lbist_cam``. Pass. The 7 of the
       two-partition layout build are not measured by a make target.
   * - DR-12
     - high
     - The DMA sends P0 patterns 2 and 3, then P1 pattern 2, during load 1,
       which the packet order allows. With a two-entry mask queue P0 needs
       four masks, so either the pattern 3 header waits and P1's warm-up data
       is stuck behind it (hang), or a mask is overwritten (X into the MISR).
     - Four mask entries per partition, counting the one in use. A header is
       accepted only when both the FIFO and the mask queue have room. Under
       the stated order a partition holds at most the masks of patterns
       ``j-1`` to ``j+2`` during load ``j``.
     - ``make test-top-stream-mask-queue`` sends P0 patterns 2 and 3 ahead
       of P1 pattern 2 during load 1, and ``make test-top-stream-reorder``
       the most reordered legal order. ``make test-stream`` covers the
       header gating. Pass.
   * - DR-13
     - high
     - A camera ECU powers up with TRST low and TCK static. A synchronous TAP
       reset never happens, and a random pending register access can start a
       session after the core reset.
     - The TAP state, instruction, network update registers and access
       request reset asynchronously from ``i_trst_n``, released in step with
       TCK.
     - ``make test-cam-trst-powerup`` (no access and no session after
       power-up with TCK stopped), the power-up case of ``make
       test-cam-tap`` from random state, and its four-state run in Icarus.
       Pass.
   * - DR-14
     - high
     - A functional-domain reset during shift put its OCC in the reset state
       with the functional gate open while the shift branch still ran, so two
       asynchronous clocks were merged for several core cycles.
     - The branch interlock is outside the functional reset. The reset
       requests the normal abort, and the functional gate opens only after
       the shift gate is seen closed.
     - ``make test-clk`` with functional resets during shift, checking that
       the branches never overlap, and ``make test-top-stream-reset-func``
       at the top level. Pass.
   * - DR-15
     - high
     - A tester that stops its clock after the last cycle leaves the clock
       mux on a dead clock, so the clear never completes and, with the clock
       parked high, the functional clocks never return.
     - A core-domain detector sees the stopped tester clock and aborts, and
       the mux and shift branches are forced off through the asynchronous
       path used for reset.
     - ``make test-cam-tester-clock`` stops the tester clock in a session,
       checks cause ``TESTER_CLOCK``, the clear step and a later session,
       and ``make test-clk`` stops it high and low, alone and with an
       abort. Pass.
   * - DR-16
     - high
     - The clear step after an abort emptied the egress FIFO with a packet
       half sent and ``tlast`` never sent. After a normal end it dropped good
       responses still waiting for the sink.
     - After a normal session the clear waits for empty egress and
       fail-record paths. After an abort a started packet is completed
       through ``tlast`` with zero filler.
     - ``make test-top-stream-abort-discard`` aborts with packets piled up
       and the sink held, and checks the completed packet and
       ``EGRESS_DISCARDED``. ``make test-top-stream-drain-end`` checks that
       a normal end waits for every response. ``make test-stream`` covers
       packets completing during the egress clear. Pass.
   * - DR-17
     - medium
     - Checkpoints of two partitions at the same step were served by one
       pointer, so the second was missed and every later checkpoint with it.
     - Each partition has its own checkpoint pointer, saved in the snapshot,
       and fail records of one cycle are queued.
     - ``make test-lbist-checkpoints`` compares checkpoints of two
       partitions at one step with a defect in the second, and fills the
       log (72 records, ``FAIL_COUNT`` 64, ``FAIL_LOST`` 8). ``make
       test-sig`` covers several mismatches in one cycle. Pass.
   * - DR-18
     - high
     - The fail collector held one checkpoint record per partition and relied
       on the checkpoint spacing and on the log draining about one record per
       shift cycle. Checkpoints of several partitions a few shift cycles
       apart, or records in flight at an abort, were lost without a count.
     - A mismatch whose partition still has a record waiting is dropped and
       counted, and the count reaches ``FAIL_LOST`` with
       ``ERROR.FAIL_OVERFLOW`` like a record beyond the log capacity. The
       clear step drains the path and counts what it drains.
       ``FAIL_COUNT + FAIL_LOST`` equals the mismatches since the start, as
       the Interface Specification, section Fail log, states.
     - ``make test-ctrl`` (fail record bursts: all eight partitions every
       16 shift cycles with nothing lost, and bursts one to three shift
       cycles apart with the sum checked; flush on abort) with assertions
       of the record count in the collector and the log. ``make
       test-lbist-fail-burst`` runs all eight partitions with checkpoints
       on one step across the 64-record limit and checks every record and
       both counts against the reference model. ``make test-sig`` reaches
       three pending compare groups and runs of entries already behind.
       Pass.
   * - DR-19
     - high
     - A take withdrawn during the hand-over and raised again a few core
       cycles later reached the session while a 50 MHz OCC still held the
       old take in its synchronizer. The OCC answered with the old ready,
       then opened its functional gate for the gap between the two takes
       while the new session had its shift gate open, which glitches every
       partition clock of the domain.
     - The take to each OCC is a two-bit Gray count that steps at every take
       and withdrawal, and the OCC returns it beside its ready. The core
       counts an answer only when the returned count equals its own, and
       raises a take only when every OCC has returned the count of the last
       withdrawal with its functional branch open.
     - ``make test-clk`` aborts or withdraws the take 1 to 12 core cycles
       into the hand-over with a 50 MHz domain and raises it again as soon
       as the controller allows. Pass. The gate-exclusion proof (``make
       formal``, task ``retake``, take free in every cycle, exclusion at all
       times) is proved unbounded.
   * - DR-20
     - high
     - A functional clock that stopped in the middle of a session, after the
       hand-over, never completed its capture train, so with
       ``RUN_WATCHDOG`` at 0 the session waited forever.
     - A core-domain limit of 512 core cycles on every capture program, from
       the start of slot 0 to the done of the last slot, aborts with cause
       ``CAPTURE_CLOCK`` and sets ``ERROR.FUNC_CLOCK``. The stopped domain
       then returns as after a missed return.
     - ``make test-clk`` (clock stopped high and low, before and inside the
       train: late report after the limit, other domains back within 64
       cycles, late return, a later capture in that domain). Pass.
   * - DR-21
     - medium
     - At an abort or core reset, scan enable fell at the core edge at which
       ``clk_shift`` could give its last shift pulse, a same-edge race
       between scan enable and the shift clock at every scan cell.
     - Scan enable is qualified by a core flop without reset that follows
       the session flop one core cycle later. The shift-gate enables fall
       with the session flop and scan enable one core cycle after it.
     - ``make test-clk`` checks that no partition clock rises within one
       core period of a scan-enable change in every scenario, and the
       delay of one cycle after aborts, releases and core resets. ``make
       formal`` (task ``bound`` and its Verilator run) checks scan enable low
       from edge ``c + 1``. Pass.
   * - DR-22
     - medium
     - An abort between the two pulses of a 50 MHz double pulse was not
       exercised, so a shortened or partial second pulse would not have been
       seen.
     - None needed in the RTL. The withdrawn take reaches the pulse
       generator through its synchronizer, so the second pulse is whole, and
       a train stops only at a pulse boundary.
     - ``make test-clk`` aborts in the low phase after the first of two
       50 MHz pulses (second pulse whole or absent, functional clocks back
       within 64 core cycles). Pass.
   * - DR-23
     - medium
     - A restart's snapshot read waited while ``SNAP_DATA`` was read in every
       cycle, so back-to-back window reads delayed a restart without bound.
     - The restart loader also reads in the cycles in which the register
       file repeats the window read of the cycle before, answered from a copy
       of the previous word. The read takes at most nine core cycles from
       the accepted command, as the Interface Specification, section
       Snapshots, states.
     - ``make test-sig`` (restart under continuous window reads, assertion
       of the bound) and ``make test-lbist-restart-reads`` (restart while
       APB reads ``SNAP_DATA`` in every cycle, later signatures bit for bit).
       Pass.
   * - DR-24
     - medium
     - Two checkpoints of one partition a few observation steps apart. The
       second came due before the shared port had fetched its expected
       signature, and was compared with the expected signature of the first.
     - An entry that comes due before its fetch is passed over without a
       compare, as the Interface Specification allows for a table that
       breaks the spacing rule, and is never compared with another entry's
       expected signature.
     - ``make test-lbist-fail-burst`` (eight partitions with two entries one
       to four steps apart, every stored record predicted by the reference
       model and every first record stored). Pass.
   * - DR-25
     - high
     - A functional clock stopped high during the only pulse of its capture
       slot. The done toggle left on the rising edge of that pulse, so the
       window ended and the next load opened the shift gate while the
       functional gate latch, which takes a new enable only while its clock
       is low, still held the pulse enable.
     - The done toggle of every slot leaves on the falling edge that ends
       its last pulse, when the functional gate latch already holds its
       enable low. A clock stopped high never reports done, and the capture
       limit ends the session with cause ``CAPTURE_CLOCK``. The cost is half
       a functional period per slot (the stream figure went from 270 to 271
       shift cycles per pattern).
     - ``make test-top-clock-stop`` (clock stopped high and low, mid-shift
       and on the first capture pulse, stream and LBIST mode, gate
       exclusion asserted in the OCC). Pass.
   * - DR-26
     - high
     - A take withdrawn while a slow OCC held it in its synchronizer, then a
       core reset within a few functional cycles and a new take at once.
       The reset set the take count to zero, the core took the OCC's older
       answer (echo ``00``, not ready) as functional and stepped the count
       to ``01``, and the old ``01`` then came back with its ready. The
       shift branch opened, and one functional cycle later the OCC followed
       the zero and opened its functional branch. A functional clock stopped
       within the reset window and restarted while the take waited did the
       same.
     - Each OCC sends a heartbeat that changes on every second functional
       edge and is cleared by the functional reset. After a core reset the
       core counts an OCC's answer only after seven changes. Six cover the
       interlock from the take count to the echo and the synchronizer
       uncertainty on both sides, and one is margin. Until then no take
       steps the domain, and a stopped clock is bounded by
       ``FUNC_CLOCK_LIMIT``. The take counts still reset to zero. First take
       at most 147 core cycles after the pin release with clocks of 48 MHz
       and faster.
     - ``make test-clk`` (core reset at every core cycle of three functional
       periods after a withdrawn take, from both even take counts, new take
       at once, 480 and 50 MHz, and a 50 MHz clock stopped in the reset
       window and restarted while the take waits, before and after the
       return limit). Pass, and the same test fails on the RTL before the
       fix. The case through the ports of both builds (``make
       test-top-clock-race``, ``make test-cam-clock-race``) passes on seeds
       1 and 2 with the take filter of DR-27 and a count of seven. The gate
       exclusion proof (``make formal``, task ``retake``, one OCC with free
       core reset, take, abort and clock phases) is proved unbounded on this
       RTL and gives a counterexample without the heartbeat count. A copy with a count of 3 still passes ``make
       test-clk``, so the unit test does not show that the count is needed.
   * - DR-27
     - medium
     - A core reset from take count ``11`` loads ``00`` and changes both
       bits. With one bit arriving just before a functional edge and the
       other just after it, the OCC synchronizer held ``01`` or ``10`` for
       one sample, which has odd parity and read as a take. The functional
       branch cleared for one edge and one functional pulse was missing on
       every partition clock of the domain while the block was idle.
     - A take clears the functional branch only after two successive equal
       odd samples of the synchronized count, and the echo is delayed by
       the same edge. Withdrawals are not filtered, so the abort bound is
       unchanged. The two bits of a take count must reach the OCC
       synchronizer within one 480 MHz period of each other. The OpenROAD
       timer does not check this, and the SDC of both builds states it.
     - ``make test-clk`` (second OCC whose take code steps from ``11`` to
       ``00`` with one bit 30 to 900 ps before a 480 MHz functional edge and
       the other after it, both bit orders, every functional edge must give
       a pulse on every partition clock). Pass, and the same test fails on
       the RTL before the fix (13 pulses for 14 functional edges). ``make
       test-top-clock-stop`` and ``make test-top-clock-double`` pass on
       seeds 1 and 2.
   * - DR-30
     - medium
     - Weight bits ``b`` and ``c`` planned as XORs of two ring stages. With
       ``s10^s30`` for chain x and ``s11^s31`` for chain y the bits pass an
       independence check at one instant, but the ring shift makes y's ``b``
       at t+1 equal x's at t. Neighbouring cells then share bits, so two
       1/4 cells are both one with probability 1/8 instead of 1/16, and a
       pair across a feedback stage can equal a chain's ``a`` a cycle later.
     - ``b`` and ``c`` are XORs of three ring stages, chosen under the phase
       shifter's separation rule. All 1,536 functions (``a``, ``b`` and
       ``c`` of every chain) are at least 256 ring cycles apart, and the
       constant-table generator checks it.
     - ``make test-slice-tables`` (the generator's check of the committed
       tables, which fails on a table with two functions closer than 256
       cycles). The one-density and pair checks of ``make
       test-lbist-weighted`` (every weighted group within its binomial bound,
       and the joint frequency of neighbouring weighted chains in one shift
       cycle and one apart within its bound of the product). Pass.
   * - DR-31
     - medium
     - Three-bit codes packed across byte lanes. A legal ``100`` at bits
       8:6, then an APB write with ``PSTRB`` 0001 that sets bits 7:6 to
       ``01``. The stored code becomes the reserved ``101`` while the field
       in the write data is legal, so a check of the write data alone raises
       no ``PSLVERR`` and the model and the RTL disagree.
     - The reserved-code check is made on the word that the write would
       store after its byte strobes are merged with the old contents. A
       write that fails it completes with ``PSLVERR`` and changes nothing.
     - ``make test-top-weight-regs`` (the case above, every single byte lane,
       and random partial writes against a shadow of the specification's
       rules) and ``make test-ctrl`` (the same case at unit level, also over
       the TAP). Pass.
   * - DR-28
     - high
     - Compare session at 8 channels, 256-cell chains and 67-word packets,
       with the DMA in the ordinary order (P0/k, P0/k+1, P1/k). P0's FIFO
       holds packet k and 61 free words, so the P0/k+1 header waits for
       credit, window k-1 waits for P1/k's warm-up, and P1/k waits behind
       that header on the port. The ingress hangs with no error.
     - A compare session requires the strict order, in which every active
       partition's packet of pattern k comes before any packet of pattern
       k+1, and the unload packets count as pattern ``N``. The parser counts
       the active partitions whose packet of the current pattern has been
       accepted, and a header of a later pattern before the count is
       complete is protocol error 10, found on beat 0 before any credit
       wait.
     - ``make test-top-compare-order`` (the same set in the ordinary order
       ends in error 10 and an abort within a cycle limit, and in the strict
       order it passes), ``make test-top-compare-proto-*`` (error 10 in
       every phase) and ``make test-stream`` (the DR-28 case with the full
       size and the sequencer model).
       Pass on seeds 1 and 2.
   * - DR-29
     - high
     - A defect that shows only in the last observation steps of the final
       pass, in several partitions. With no egress to drain, the session
       ended at the sequencer's last advance, and the records of the last
       compared cycles were still in the expected stage or the record FIFO
       when the clear step flushed them, so a partition could read pass.
     - A compare session ends only after the last observation step of the
       final pass has been compared and every record and per-partition
       compare state has reached the core domain. The collector's settled
       flag covers the compare slots, the lost count and the compare state,
       and the result is formed before the clear step.
     - ``make test-top-compare-last`` (a stuck cell seen only in step
       ``L_p - 1`` of the final pass in three partitions, each reads fail
       with its record and first mismatch) and ``make test-sig`` (collector
       testbench, settled never high over an unaccounted mismatch).
       Pass on seeds 1 and 2.
   * - DR-32
     - medium
     - The compare budget gave 67 beats and "more than the port can carry"
       at 8 channels. With ``W`` = 16 a packet is 68 beats, 544 beats per
       544-core-cycle pattern, so the port can carry it and the DMA's 60% is
       the limit.
     - The Interface Specification (Expected-response compare, Bandwidth)
       gives the recomputed figures: about 56.5% shift efficiency at 8
       channels and 240 MHz, no stall at 120 MHz, and the stream target at
       4 channels. It sizes the largest packet with the largest ``W`` (73
       of 128 words).
     - ``make test-top-compare-eff`` (4 channels, at least 94% asserted),
       ``make test-top-compare-eff-c8`` (8 channels, 240 MHz, measured beside
       the prediction) and ``make test-top-compare-eff-s120`` (8 channels,
       120 MHz, no load stalled).
       Pass: 271 shift cycles per pattern (94.5%) at 4 channels, a mean of
       56.8% (worst pattern 54.6%) at 8 channels against the predicted
       56.5%, and no stalled load at 120 MHz.

Budgets
=======

The budgets that held on recomputation were the ingress and egress bandwidth
at 60% source valid, the FIFO depth against the packet order, the abort bound
(about 54 core cycles with 50 MHz functional and 60 MHz shift clocks), the
encoding capacity at 8 channels, the snapshot capacity and the timing of the
XOR trees. The capture window fits 16 shift cycles with no margin.
