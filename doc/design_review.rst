=====================
Design Review Results
=====================

.. sectnum::

Findings
========

The architecture was reviewed before design work by reviewers who had only
the requirements and the plan, and a second time later from the same
material. Each finding below was checked against the plan and the plan was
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
     - Stream test starting with every ingress FIFO empty, and one holding
       the sink not ready until an egress FIFO is full. Not yet written.
   * - DR-2
     - high
     - A restart from a snapshot restored only PRPG, MISR and pattern index,
       so the next seed reload came at the wrong pattern from the wrong seed
       and a mask entry was never applied.
     - The snapshot holds a global part with the seed pointer, patterns left
       to the next reload, mask-table pointer and checkpoint pointers, sampled
       after any reload at ``k``. A restart restores them and never reloads
       at ``k``.
     - LBIST restart test with reload, snapshot and mask entries straddling
       the restart point. Snapshots are not built yet.
   * - DR-3
     - high
     - Packet ``k`` carried the mask of response ``k-1``. The last response
       leaves in the unload-only pass, which has no packet, so it was
       compacted with a stale mask and an X reached the egress and the MISR.
     - Packet ``k`` carries the mask of its own response, which waits in the
       partition's mask queue until that response is unloaded.
     - Stream test with an X source in the last pattern's response, masked
       by that packet. Not yet written.
   * - DR-4
     - high
     - Warm-up existed only inside capture windows, so load 0 had none and
       every later pattern was offset by ``W`` cycles. The last window waited
       for stimulus that never came.
     - A compression session starts with exactly ``W`` warm-up cycles with
       the chain clocks gated. The window after the last capture clears the
       rings and takes no channel data.
     - ``make test-top-stream`` (``W`` = 8, every loaded bit of every
       pattern checked). Passes.
   * - DR-5
     - medium
     - The registered scan-out stage delayed the unload by one cycle. The
       MISR took the previous unload's last bit in cycle 1 and missed the
       current last bit.
     - The observation side runs exactly one advance behind the chain shift
       and gets its last step in the first cycle of the next window.
     - ``make test-top-stream`` checks every bit of every response packet,
       and ``make test-top-lbist`` the signatures. Both pass.
   * - DR-6
     - high
     - The divider stopped during a core reset, so the shift-domain reset
       synchronizer never sampled the reset. Scan enable and the shift gates
       kept their session values.
     - The divider keeps toggling through a core reset. The core's internal
       reset waits for the shift domain's acknowledge. Scan enable and shift
       gates are qualified by a core-domain session flop that resets to zero.
       The clock mux returns to the divided clock without a tester-clock edge.
     - ``make test-clk`` applies core resets in mid-session and passes.
       Top-level core reset in mid-session is not yet written, and the
       camera build is not built yet.
   * - DR-7
     - high
     - An abort left FIFOs, unpackers and packers mid-packet, so the next
       session loaded stale stimulus and framed stale response beats.
     - Every session ends with a clear step that empties every FIFO side,
       unpacker, packer, mask queue, sequencer state and fail-record path.
       Credits reload after the acknowledge.
     - ``make test-stream`` runs protocol errors, an abort and the clear
       between sessions, and passes. The top-level protocol error and
       restart is not yet written.
   * - DR-8
     - medium
     - A grant arriving one cycle before the grant timeout was stranded, and
       an immediate retry took the clocks from live functional logic.
     - The handshake is four-phase on every exit. After a timeout the
       request falls and a late grant is answered with done and pass low.
     - ``make test-ctrl`` with a grant in the last timeout cycle followed by
       an immediate retry. Passes.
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
     - Tester tests. The camera build is not built yet.
   * - DR-11
     - medium
     - The fail log of 64 records exceeds 4,096 bits and needed a macro the
       budget left out.
     - The fail log sits behind the RAM wrapper as a 128 x 64 macro. The
       budget counts 25, 9 and 7 macros.
     - ``make synth`` macro count. Not yet run.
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
     - Not yet written. The header gating on mask-entry room is in the
       stream port.
   * - DR-13
     - high
     - A camera ECU powers up with TRST low and TCK static. A synchronous TAP
       reset never happens, and a random pending register access can start a
       session after the core reset.
     - The TAP state, instruction, network update registers and access
       request reset asynchronously from ``i_trst_n``, released in step with
       TCK.
     - TAP is not built yet.
   * - DR-14
     - high
     - A functional-domain reset during shift put its OCC in the reset state
       with the functional gate open while the shift branch still ran, so two
       asynchronous clocks were merged for several core cycles.
     - The branch interlock is outside the functional reset. The reset
       requests the normal abort, and the functional gate opens only after
       the shift gate is seen closed.
     - ``make test-clk`` with functional resets during shift, checking that
       the branches never overlap. Passes.
   * - DR-15
     - high
     - A tester that stops its clock after the last cycle leaves the clock
       mux on a dead clock, so the clear never completes and, with the clock
       parked high, the functional clocks never return.
     - A core-domain detector sees the stopped tester clock and aborts, and
       the mux and shift branches are forced off through the asynchronous
       path used for reset.
     - Camera build not built yet.
   * - DR-16
     - high
     - The clear step after an abort emptied the egress FIFO with a packet
       half sent and ``tlast`` never sent. After a normal end it dropped good
       responses still waiting for the sink.
     - After a normal session the clear waits for empty egress and
       fail-record paths. After an abort a started packet is completed
       through ``tlast`` with zero filler.
     - ``make test-stream`` aborts with packets piled up and checks the
       zero-filled completion. Passes. The wait for empty egress at a normal
       end has no top-level test yet.
   * - DR-17
     - medium
     - Checkpoints of two partitions at the same step were served by one
       pointer, so the second was missed and every later checkpoint with it.
     - Each partition has its own checkpoint pointer, saved in the snapshot,
       and fail records of one cycle are queued.
     - Checkpoints are not built yet.

Budgets
=======

The budgets that held on recomputation were the ingress and egress bandwidth
at 60% source valid, the FIFO depth against the packet order, the abort bound
(about 54 core cycles with 50 MHz functional and 60 MHz shift clocks), the
encoding capacity at 8 channels, the snapshot capacity and the timing of the
XOR trees. The capture window fits 16 shift cycles with no margin.
