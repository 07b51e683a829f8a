==========================================
Wajir-LBIST Interface Specification
==========================================

.. sectnum::

Overview
========

Wajir-LBIST is a hybrid logic BIST and scan-compression subsystem for up to
eight test partitions. Each partition has ``NUM_CHAINS`` internal scan chains
(512 in the shipped builds) of up to ``MAX_CHAIN_LEN`` cells (256). Every
partition is served by its own slice, which holds a 64-stage ring-generator
decompressor with a phase shifter, an X-masking XOR compactor from the chains
to 8 outputs and a 64-bit MISR. Shared logic sequences the patterns, owns the
partition clocks through one on-chip clock controller (OCC) per functional
domain, runs key-on LBIST under the safety manager's grant and moves
compressed stimulus and compacted responses in and out.

Two builds ship, and both contain the same core with the full LBIST path, the
APB register file and the safety-manager handshake.

* ``wjr_lbist_cc`` (central-compute build) adds a 64-bit AXI4-Stream ingress
  and egress pair.
* ``wjr_lbist_cam`` (camera build) adds an IEEE 1149.1 TAP with a
  reconfigurable register network and a pin router for 16 scan-in and 16
  scan-out tester pins.

This document states what is seen at the ports and in the registers. It is the
reference for the transaction-level model and for every test.

Terms
-----

The terms below are used throughout.

================= ==========================================================
Term              Meaning
================= ==========================================================
session           Any run in a mode other than functional. A session takes
                  the partition clocks and always hands them back.
active partition  A partition whose bit is set in ``PART_ENABLE`` when the
                  session starts.
``C``             Channels per partition in compression mode (2, 4 or 8).
``W``             Warm-up cycles of the ring generator (``SHIFT_CFG.WARMUP``).
``L_p``           Chain length of partition ``p`` (``CHAIN_LEN[p]``), the
                  longest chain of that partition.
``L``             The longest ``L_p`` among the active partitions.
advance           A shift-clock cycle in which the chains of every active
                  partition shift by one cell.
load ``k``        The ``L`` advances that load pattern ``k`` and unload the
                  response of pattern ``k-1``.
window ``k``      The capture window that follows load ``k``.
================= ==========================================================

Modes
-----

The block runs in one of four modes, chosen by ``CTRL.MODE``.

========== ===== ==========================================================
Mode       Value Behaviour
========== ===== ==========================================================
functional 0     Functional clocks reach the partitions untouched.
LBIST      1     Ring generators run as PRPGs from the seed table, MISRs
                 compact every response, the result is a golden compare.
stream     2     Ring generators are fed from ingress packets, responses
                 leave in egress packets and are also compacted by the MISRs
                 (central-compute build).
tester     3     Ring generators are fed from the tester pins and responses
                 leave on the tester pins (camera build).
========== ===== ==========================================================

Stream and tester mode are together called compression mode. A start in a
mode that the build lacks is refused with ``ERROR.CONFIG``.

A stream session of the central-compute build can compare the compacted
response on chip instead of sending it out, when ``CTRL.COMPARE`` is set (see
`Expected-response compare`_). Such a session is a compare session. It is a
stream session in every respect not stated there.

Ports
=====

Parameters
----------

The sizes below are set once for the whole design in the shared package, and
the macros ``WJR_NUM_PARTITIONS``, ``WJR_NUM_CHAINS`` and ``WJR_MAX_CHAIN_LEN``
override them at build time. The reduced layout build of two partitions of
128 chains is the same RTL with other values.

================== ======= ==================================================
Parameter          Default Meaning
================== ======= ==================================================
``NUM_PARTITIONS`` 8       Number of partitions (2 to 8)
``NUM_CHAINS``     512     Chains per partition, a multiple of 128
``MAX_CHAIN_LEN``  256     Longest chain supported, a power of two
================== ======= ==================================================

Chain groups hold 16 chains each, so a partition has ``NUM_CHAINS/16`` groups
(32 in the shipped builds).

Common ports
------------

Both builds have the ports in the table below. Multi-dimensional ports are
packed, with the partition index outermost (``o_scan_in[p][c]`` is chain ``c``
of partition ``p``).

========================= ===== ============================= ==============================================
Port                      Dir   Width                         Description
========================= ===== ============================= ==============================================
``i_core_clk``            in    1                             Core clock, 480 MHz
``i_core_rst_n``          in    1                             Core reset, active low, synchronous
``i_func_clk``            in    4                             Functional clocks, one per domain
``i_func_rst_n``          in    4                             Functional-domain resets, active low
``i_apb_psel``            in    1                             APB4 select
``i_apb_penable``         in    1                             APB4 enable
``i_apb_pwrite``          in    1                             APB4 write
``i_apb_paddr``           in    12                            APB4 byte address
``i_apb_pwdata``          in    32                            APB4 write data
``i_apb_pstrb``           in    4                             APB4 write strobes
``i_apb_pprot``           in    3                             APB4 protection, ignored
``o_apb_prdata``          out   32                            APB4 read data
``o_apb_pready``          out   1                             APB4 ready
``o_apb_pslverr``         out   1                             APB4 error
``o_sm_req``              out   1                             Request to the safety manager
``i_sm_gnt``              in    1                             Grant from the safety manager
``o_sm_done``             out   1                             Run done
``o_sm_pass``             out   1                             Run passed, valid with ``o_sm_done``
``o_irq``                 out   1                             Interrupt, level, active high
``o_part_clk``            out   ``NUM_PARTITIONS`` x 4        Partition clock of each domain
``o_scan_en``             out   ``NUM_PARTITIONS``            Scan enable of each partition
``o_test_mode``           out   ``NUM_PARTITIONS``            Partition is under test
``o_scan_in``             out   ``NUM_PARTITIONS`` x chains   Scan-in bit of each chain
``i_scan_out``            in    ``NUM_PARTITIONS`` x chains   Scan-out bit of each chain
========================= ===== ============================= ==============================================

``i_func_clk[d]`` and ``i_func_rst_n[d]`` belong to functional domain ``d``.
The APB and safety-manager ports are synchronous to ``i_core_clk``.
``o_part_clk[p][d]`` clocks the cells of domain ``d`` in partition ``p``.
``o_scan_in`` holds its value between the advances of a load and may change
outside loads without a partition clock edge. ``i_scan_out`` is sampled on
the rising edge of each advance. The partition model must therefore present
the bit leaving each chain on ``i_scan_out`` as a registered output of its
last cell.

Central-compute ports
---------------------

``wjr_lbist_cc`` adds the AXI4-Stream ports below, both in the core clock
domain. ``TKEEP``, ``TSTRB``, ``TID``, ``TDEST`` and ``TUSER`` are not used.

========================= ===== ====== ==================================
Port                      Dir   Width  Description
========================= ===== ====== ==================================
``i_s_axis_tvalid``       in    1      Ingress valid
``o_s_axis_tready``       out   1      Ingress ready
``i_s_axis_tdata``        in    64     Ingress data
``i_s_axis_tlast``        in    1      Ingress last beat of a packet
``o_m_axis_tvalid``       out   1      Egress valid
``i_m_axis_tready``       in    1      Egress ready
``o_m_axis_tdata``        out   64     Egress data
``o_m_axis_tlast``        out   1      Egress last beat of a packet
========================= ===== ====== ==================================

Camera ports
------------

``wjr_lbist_cam`` adds the tester ports below.

========================= ===== ====== ==========================================
Port                      Dir   Width  Description
========================= ===== ====== ==========================================
``i_tck``                 in    1      TAP clock, 50 MHz
``i_trst_n``              in    1      TAP reset, active low, asynchronous
``i_tms``                 in    1      TAP mode select, sampled on the rising TCK edge
``i_tdi``                 in    1      TAP data in, sampled on the rising TCK edge
``o_tdo``                 out   1      TAP data out, changes on the falling TCK edge
``o_tdo_en``              out   1      TDO output enable
``i_tester_clk``          in    1      Tester shift clock, 100 MHz
``i_tester_si``           in    16     Scan-in pins, sampled on the rising tester-clock edge
``o_tester_so``           out   16     Scan-out pins, change after the rising tester-clock edge
========================= ===== ====== ==========================================

Clocks and resets
=================

Clock domains
-------------

The block has the clock domains below.

============ =================== ==================================== ==============================================
Domain       Clock               Frequency                            Contents
============ =================== ==================================== ==============================================
core         ``i_core_clk``      480 MHz                              APB registers, AXI4-Stream ports, session
                                                                      control, fail log, shift-clock divider
shift        ``clk_shift``       core/2, /4, /8 or the tester clock   Slices, pattern sequencer, read and write
                                                                      sides of the FIFOs facing the slices
functional   ``i_func_clk[d]``   up to 480 MHz, asynchronous          OCC pulse generator of domain ``d``
TCK          ``i_tck``           50 MHz                               TAP and register network (camera build)
============ =================== ==================================== ==============================================

``clk_shift`` is made inside the block by a divider clocked by
``i_core_clk`` (ratio ``SHIFT_CFG.SHIFT_DIV``). In the camera build a
glitch-free mux selects ``i_tester_clk`` instead for tester mode.
``clk_shift`` runs for the whole of a session, so that a stall never stops
the FIFO pointer synchronizers. The partitions see it only through their
gated shift branches, which open on advances only. The divider keeps toggling
while the core domain is in reset, at ratio 2.

Configuration registers that the shift domain reads are locked while a
session runs (see `Errors`_), so they cross into the shift domain as static
values.

Resets
------

Every reset is synchronous and active low inside its domain. Each reset input
is taken through a reset synchronizer in the domain it resets. The shift
domain reset is the core reset synchronized to ``clk_shift``. The core
domain's internal reset is held until the shift domain has acknowledged its
own reset, so the shift domain never leaves reset before the core domain.
After the synchronized release of ``i_core_rst_n`` the internal reset is also
held for a fixed count of 12 core cycles before the acknowledge is taken. The
count lets the shift domain sample its reset on ``clk_shift`` after the
divider has restarted at a known phase, which also holds when the registers
start from unknown values and ``i_core_rst_n`` is low from power-up.

``i_func_rst_n[d]`` is sampled only on rising edges of ``i_func_clk[d]``,
so it acts only while that clock runs. A low level that lasts at least two
periods of ``i_func_clk[d]`` (40 ns at 50 MHz, 4.17 ns at 480 MHz) is always
taken, and it then has every effect given under `Reset of one domain
alone`_, including the abort of a session with cause ``FUNC_RESET``. A
shorter low level may be taken or missed. A reset that is taken has the same
effects as a longer one, and a reset that is missed has no effect at all. A
session therefore ends either with the result it would have had without the
reset or incomplete with cause ``FUNC_RESET``, and never with a changed
result or without an end.

Two elements use an asynchronous reset, because their clock may not run:

* The clock mux of the camera build returns to the divided clock on
  ``i_core_rst_n`` low or on a forced release (see `Stopped tester clock`_)
  without an edge of the tester clock. While ``i_core_rst_n`` is low the
  clear is reapplied on every second falling edge of the divided clock, so
  the mux also selects the divided clock when the reset has been low since
  power-up.
* The TAP controller, instruction register, network update registers and the
  register-access request are reset asynchronously by ``i_trst_n``, with the
  release synchronized to ``i_tck``, as IEEE 1149.1 requires a reset without
  TCK.

No port accepts a transfer while the logic behind it is in reset. While the
core domain is in reset, ``o_apb_pready``, ``o_s_axis_tready`` and
``o_m_axis_tvalid`` are low and ``o_sm_req`` is low. The internal reset
follows ``i_core_rst_n`` through a two-stage synchronizer and one register.
If ``i_core_rst_n`` is first sampled low at rising edge 0 of ``i_core_clk``,
``o_apb_pready``, ``o_s_axis_tready`` and ``o_m_axis_tvalid`` are sampled
low from edge 3 on, and ``o_sm_req``, ``o_sm_done`` and ``o_sm_pass`` from
edge 4 on. If ``i_core_rst_n`` is first sampled high at rising edge 0 and
stays high, the internal reset ends at edge 14 at the earliest and at edge 16
at the latest. Every port accepts a transfer in the first cycle after its
reset ends, which is the first cycle in which ``o_apb_pready`` (for an access
in its access phase) or ``o_s_axis_tready`` reads high.

Reset of one domain alone
-------------------------

A reset of one domain while the others run has exactly the effects below.

=================== =============================================================================
Reset               Effect
=================== =============================================================================
core                Every register, the session control, the stream port and the fail log
                    return to their reset values. The shift domain follows. A session in
                    progress ends at once with the clocks handed back through the abort path
                    (see `Abort`_): scan enable and every shift-branch gate are qualified by a
                    core-domain session flop that resets to zero, so they fall even before the
                    shift domain has seen its reset. The AXI4-Stream ports accept nothing until
                    both domains are out of reset. ``o_sm_req``, ``o_sm_done`` and
                    ``o_sm_pass`` are low. The status reads idle with result none, because the
                    status registers were reset with the rest. The clocks are taken again only
                    after the heartbeat of every OCC has been seen (see `Branch switching`_).
functional ``d``    The OCC pulse generator of domain ``d`` returns to its idle state. The
                    branch interlock of the OCC is not reset by this reset, so the functional
                    branch never opens while the shift branch is enabled. Outside a session
                    the OCC stays in functional pass-through and the clock keeps running.
                    From the start of the clock hand-over of a session until every OCC has
                    returned to its functional branch, the reset aborts the session with cause
                    ``FUNC_RESET`` through the core domain (see `Abort`_). The functional
                    branch of domain ``d`` opens only after the shift branch has been seen
                    closed, so no two clocks are ever merged. The status then reads
                    incomplete. After the return the session ignores the reset and its result
                    stands, because the partitions already run on their functional clocks.
TCK                 ``i_trst_n`` low, or the TAP entering Test-Logic-Reset, resets the TAP, the
                    network and the TCK side of the register-access handshake. An access
                    whose request has not reached the core domain is never performed, and one
                    that has reached it is performed once and its result is not returned (see
                    `Register-access segment`_). A tester session in progress is aborted with
                    cause ``TAP_RESET``. A session started from APB is not affected.
=================== =============================================================================

Partition slice
===============

Each partition has one slice. All slice state is in the shift domain. The
constant tables that the slice uses (ring taps, injector stages, phase-shifter
taps, MISR polynomial and injection stages, toggle-control polynomial and
partition salts) are given in the last section.

Ring generator
--------------

The ring generator has 64 stages ``r[63:0]``. On every step,

* ``r'[i] = r[(i+63) mod 64]``, XOR ``r[src]`` for every ring tap
  ``(src, i)``, XOR channel bit ``k`` if ``i`` is the injector stage of
  channel ``k`` in the current channel mode.

Channel bits are injected only in compression mode. The characteristic
polynomial of the ring is primitive.

The ring changes only in the cases below, highest priority first.

================= ============================================================
Event             Ring update
================= ============================================================
clear             All stages to zero (compression mode, at the start of a
                  capture window and of the session warm-up).
state load        Ring and toggle-control LFSR from a snapshot (restart).
seed load         Ring and toggle-control LFSR from a seed (see `Seeds`_).
step              One step as above, on a ring advance.
================= ============================================================

A clear leaves the toggle-control LFSR unchanged. A ring advance happens for
partition ``p`` on every warm-up cycle and on
every advance of a load that is a real load cycle of ``p`` (see `Cells and padding`_). On
pad cycles the ring holds.

Phase shifter
-------------

The scan-in bit of chain ``c`` is ``r[a] ^ r[b] ^ r[e]`` of the registered ring
state, where ``(a, b, e)`` is row ``c`` of the phase-shifter table. A build
with fewer chains uses the first ``NUM_CHAINS`` rows. The bit that chain
``c`` takes on an advance is therefore formed from the ring state before that
advance, and the channel bits injected on the same advance affect only later
scan-in bits.

Low-power fill
--------------

In LBIST mode with ``SHIFT_CFG.LP_WEIGHT`` = ``w`` nonzero, every ring advance
also steps a 16-bit toggle-control LFSR ``t`` in Galois form
(``t' = {t[14:0], 0} ^ (t[15] ? TOGGLE_POLY_LOW : 0)``), and the ring holds
instead of stepping when ``t[2:0] < w`` for the value of ``t`` before the
step. The scan-in bits then repeat, with a hold probability of ``w/8``. With
``w`` = 0 the toggle-control LFSR does not step. Low-power fill has no effect
on an advance that injects channel data, where the ring steps and the
toggle-control LFSR holds, so it never acts in compression mode.

Weighted fill
-------------

In LBIST mode each chain group can bias its scan-in bits toward 0 or 1. Three
bits are formed for chain ``x`` from the registered ring state: ``a`` is the
phase-shifter bit above, ``b`` is ``r[i] ^ r[j] ^ r[l]`` for row ``x`` of the
weight table ``WEIGHT_B_TAPS``, and ``c`` is the same for row ``x`` of
``WEIGHT_C_TAPS``. The weight code of the chain's group in ``WEIGHT[p]``
selects the scan-in bit as below. A build with fewer chains uses the first
``NUM_CHAINS`` rows of both tables.

===== ============= ================ ==========================================
Code  Probability   Scan-in bit      Use
===== ============= ================ ==========================================
0     1/2           ``a``            Plain pseudo-random fill (reset value)
1     1/4           ``a & b``        Toward 0
2     3/4           ``a | b``        Toward 1
3     1/8           ``a & b & c``    Strongly toward 0
4     7/8           ``a | b | c``    Strongly toward 1
5-7   reserved      (never stored)   A write that would store one is refused
===== ============= ================ ==========================================

The codes act on pattern ``k`` when the session is in LBIST mode and bit
``e`` of ``WEIGHT_ENABLE`` is set, where ``e`` is the seed-table entry from
which the rings were last seeded for load ``k`` (see `Seeds`_). Otherwise
every chain takes ``a``. The selection follows the seed pointer, so a restart
from a snapshot weights its patterns exactly as the original run did. The
final pass takes the weighting of pattern ``N-1``. Low-power
fill holds the ring, so a weighted bit repeats on a held advance as a plain one
does. Weighting changes neither the ring, the toggle-control LFSR nor the
timing of any pattern.

In compression mode ``WEIGHT`` and ``WEIGHT_ENABLE`` have no effect, because
the channel-fed ring must stay a linear function of the channel data for the
encoding. A stream or tester session with weights programmed gives the same
responses as one without.

The 1,536 output functions of the phase shifter and the two weight tables
(``a``, ``b`` and ``c`` of every chain) are pairwise at least 256 cycles apart
in the ring's sequence. A function is a fixed XOR of ring stages, and a
function ``g`` is ``d`` cycles from ``f`` when the bit stream of ``g`` is that
of ``f`` delayed by ``d`` ring steps. The rule keeps neighbouring weighted
cells, in one shift cycle and one shift cycle apart, statistically
independent.

Compactor
---------

The scan-out bit of every chain is registered on entry to the slice on every
advance. The compactor works on these registered bits, so the observation
side runs exactly one advance behind the chain shift.

Chain ``c`` belongs to group ``g = c / 16``. A group is masked when its bit is
set in the partition's static mask (``STATIC_MASK[p]``), in the pattern mask
of the response being unloaded (see `Per-pattern masks`_), or when the whole unload is
masked (first load of a session). A masked chain contributes zero. The
compactor output is

* ``o8[j]`` = XOR of the unmasked registered scan-out bits of every chain
  ``c`` with ``c mod 8 = j``, for ``j`` = 0 to 7.

In 4-channel compression mode ``o4[j] = o8[j] ^ o8[j+4]`` for ``j`` = 0 to 3,
and in 2-channel mode ``o2[j] = o4[j] ^ o4[j+2]`` for ``j`` = 0 and 1. The
folded outputs form the response in compression mode. The MISR always takes
the eight unfolded outputs ``o8``.

MISR
----

The MISR has 64 stages ``m[63:0]`` in Galois form. On every observation step
(see `Unload and observation`_),

* ``m' = {m[62:0], 0} ^ (m[63] ? MISR_POLY_LOW : 0) ^ inj``, where
  ``inj[MISR_INJ[j]] = o8[j]`` and every other bit of ``inj`` is zero.

The MISR is cleared at the start of every session except a restart, which
loads it from the snapshot. Of clear, load and observation step in one cycle,
clear wins over load and load over the step. Written as polynomials over GF(2) with ``m[i]``
the coefficient of ``x^i``, the MISR after ``T`` observation steps from state
``M0`` is

* ``M_T(x) = (x^T M0(x) + sum_j x^(MISR_INJ[j]) D_j(x)) mod P(x)``, where
  ``D_j(x) = sum_t o8_t[j] x^(T-1-t)`` and
  ``P(x) = x^64 + MISR_POLY_LOW(x)``.

Pattern timeline
================

Every active partition of a session shifts in lockstep. One advance enable,
one capture sequence and one scan enable serve all of them.

Session phases
--------------

A session runs the phases below in order.

1. Clock hand-over: every OCC leaves its functional branch and passes through
   the state with both branch gates off (see `Branch switching`_). ``o_test_mode[p]`` and
   ``o_scan_en[p]`` rise for every active partition.
2. Seeding: in LBIST mode every ring and toggle-control LFSR is loaded from
   seed entry 0 (see `Seeds`_) and every MISR is cleared. In compression mode
   every ring and MISR is cleared. A restart loads every ring, toggle-control
   LFSR and MISR from the snapshot instead (see `Snapshots`_).
3. Session warm-up (compression mode only): exactly ``W`` ring advances with
   channel data and with the chain clocks gated. In tester mode it is timed
   as a window (see `Tester timeline`_).
4. Load 0, window 0, load 1, window 1, and so on up to load ``N-1`` and
   window ``N-1``, where ``N`` is the number of patterns. A restart from a
   snapshot at pattern ``k`` begins with load ``k``.
5. Final pass: ``L`` advances that unload the response of pattern ``N-1``.
   The rings hold (LBIST) or stay cleared (compression mode) and take no
   channel data.
6. Final observation step, scan enable falls, then the end of the session
   (see `Session end and abort`_).

Advances
--------

An advance shifts every chain of every active partition by one cell. The
sequencer issues an advance only in a cycle in which every active partition
has the channel bits that the advance consumes and room for the response bits
it produces, so a stall stops every partition in the same cycle. A stall
never stops ``clk_shift``, and it never shortens or splits a capture window.

Cells and padding
-----------------

Cell 0 of a chain is the cell nearest its scan-out end. Partition ``p``
shifts on all ``L`` advances of every load. Advance ``i`` of a load
(``i`` = 0 to ``L-1``) is a real load cycle of ``p`` when
``i >= L - L_p`` and a pad cycle otherwise. Real load cycle ``j`` of ``p`` is
advance ``i = L - L_p + j``.

* On a pad cycle the ring of ``p`` holds and takes no channel data.
* On real load cycle ``j`` the ring steps, consuming channel cycle ``W + j``
  of the pattern's stimulus in compression mode.

For a chain of length ``len`` in partition ``p``, the bit that it takes on
real load cycle ``j`` ends in cell ``j - (L_p - len)``. Bits with
``j < L_p - len`` leave the chain again during the load and are never
captured. A chain of length ``L_p`` therefore ends with the bit of real load
cycle ``j`` in cell ``j``.

Unload and observation
----------------------

On advance ``i`` of a load, the bit leaving a chain of length ``len`` is the
captured content of cell ``i`` for ``i < len``, and for ``i >= len`` the bit
that the chain took on advance ``i - len`` of the same load. Advance ``i`` is
an unload cycle of ``p`` when ``i < L_p``.

The observation side (scan-out register, masks, compactor, MISR, response
packer and tester output pins) takes the bit that left on advance ``i`` at the
next advance, or, for the last advance of a load, in the first cycle of the
following window. That step is called observation step ``i``. The MISR
absorbs, and the response packer takes, exactly the observation steps
``i = 0`` to ``L_p - 1`` of partition ``p`` for every load except the first
load of a session. Nothing else enters the MISR.

The first load of a session unloads chain contents that are not a response.
Its observation steps are masked, and no response packet is sent for it.

An advance reaches the partitions when its shift pulse passes the shift
gates, which close at the session-flop edge of an abort (see `Abort`_).
Observation step ``i`` is taken only if advance ``i`` reached the partitions.
After an abort the sequencer can still issue advances that no partition
receives, and their observation steps are never taken, so they change no
MISR, response packet, compare, fail record, snapshot or tester pin. The
observation step of the last advance that reached the partitions is still
taken before the clear step, also when the sequencer was stalled on
stimulus or response room at the abort, as long as the response of that
partition finds room (see `Response packet`_).

Per-pattern masks
-----------------

The response unloaded during load ``k+1`` (or the final pass, for ``k = N-1``)
is the response of pattern ``k``. It is masked with ``STATIC_MASK[p]`` OR the
pattern mask of pattern ``k``. In stream mode the pattern mask comes from the
header of pattern ``k``'s own packet (see `Pattern packet`_). In LBIST mode it comes
from the mask table (see `Mask table`_), and is zero for patterns without an entry.

Capture window
--------------

Window ``k`` starts in the shift cycle after the last advance of load ``k``.
Its cycles are numbered ``w`` = 0, 1, 2 and so on.

1. ``w`` = 0: last observation step of load ``k``. In compression mode every
   ring is cleared. Seed reloads (see `Seeds`_) happen here.
2. Scan enable falls for every active partition at the start of ``w`` = 1,
   then the block waits ``WINDOW_CFG.SE_SETTLE_FALL`` cycles (0 to 7).
3. The capture program (see `Capture program`_) runs. Its start is issued in the next
   shift cycle, and the window waits for the done of its last slot.
4. Scan enable rises in the shift cycle after the done is seen, then the
   block waits ``WINDOW_CFG.SE_SETTLE_RISE`` cycles (0 to 7).
5. In compression mode the rings take ``W`` warm-up advances with channel
   data, from ``w`` = 1 onward, in parallel with the steps above. The chains
   are not clocked.
6. The window closes when all of this is done and at least
   ``WINDOW_CFG.WINDOW_MIN`` cycles (0 to 63) have passed. Load ``k+1`` starts
   with its first advance in the next cycle, or window ``N-1`` is followed by
   the final pass.

In stream mode the last advance of load ``k`` is issued only when every active
partition already holds all ``W`` warm-up cycles of pattern ``k+1`` and the
whole mask word of that packet, so a stall can never fall inside a window. The
window after the last pattern clears the rings, takes no channel data and
waits for no stimulus.

In tester mode the window has exactly ``WINDOW_MIN`` cycles, which must be at
least ``W + 1``, and the warm-up takes the channel pins in its last ``W``
cycles. The done of the capture program must reach the sequencer at the
latest in cycle ``w = WINDOW_MIN - 2 - SE_SETTLE_RISE``, so that scan enable
has risen and settled by the end of the window, and the mask-table walk of
the window (one entry per cycle from ``w`` = 0) may examine at most
``WINDOW_MIN - 1`` entries. Otherwise no advance follows the window, scan
enable falls in cycle ``w = WINDOW_MIN``, and the session ends with cause
``CAPTURE_MISS``. A tester session runs ``PATTERN_COUNT`` patterns, and its
per-pattern masks come from the mask table as in LBIST mode.

The deadline is seen at the ports as follows. The rising edges of
``clk_shift``, which in a tester session are those of ``i_tester_clk``, are
counted from the edge at which ``o_scan_en[p]`` falls. That edge is edge 0,
and edge ``n`` begins cycle ``w = n + 1``. The done of the program is taken
by the first rising edge of ``clk_shift`` after the falling edge of
``o_part_clk[p][d]`` that ends the last pulse, and it reaches the sequencer
in the cycle that the next edge begins. The done therefore meets its
deadline exactly when that first edge is at most edge
``WINDOW_MIN - 4 - SE_SETTLE_RISE``. The shortest window for a program whose
first edge after its last pulse is edge ``m`` is
``WINDOW_MIN = m + 4 + SE_SETTLE_RISE``. A fall within the setup time of the
synchronizer before an edge may be taken one edge later. The functional
clocks are asynchronous to ``clk_shift``, so ``m`` can differ by one edge
from one window to the next, and every window of the session must meet the
deadline.

Tester timeline
---------------

A tester session never stalls, so every event of it falls on a fixed cycle.
``s0`` is the first cycle of the session (see `Tester session`_), in which the
rings and MISRs are cleared and scan enable rises. The session warm-up is
timed as a window of exactly ``WINDOW_MIN`` cycles from ``s0``, in which scan
enable has risen at ``s0`` instead of after a capture, so a ``SE_SETTLE_RISE``
above ``WINDOW_MIN - 1`` ends the session with cause ``CAPTURE_MISS`` before
load 0. With ``P = L + WINDOW_MIN`` and ``A_k = s0 + WINDOW_MIN + k*P``, the
events of partition ``p`` fall on the shift cycles in the table below, for
``k`` = 0 to ``N - 1`` unless stated.

=================================================== ==================================
Event                                               Shift cycle
=================================================== ==================================
First advance of load ``k`` (final pass: ``k = N``) ``A_k`` (``k`` = 0 to ``N``)
Ring takes warm-up cycle ``t < W`` of pattern ``k`` ``A_k - W + t``
Ring takes real load cycle ``j`` of pattern ``k``   ``A_k + L - L_p + j``
Pad cycles of ``p`` in load ``k``                   ``A_k`` to ``A_k + L - L_p - 1``
Window ``k``, ``w`` = 0 to ``WINDOW_MIN - 1``       ``A_k + L + w``
Capture start of window ``k``                       ``A_k + L + 1 + SE_SETTLE_FALL``
Observation step ``i < L_p`` of response ``k``      ``A_(k+1) + i + 1``
=================================================== ==================================

The window after the last pattern also has exactly ``WINDOW_MIN`` cycles and
takes no channel data. The pin latencies of `Deskew and latency`_ turn these
shift cycles into pin cycles.

Snapshot points
---------------

With ``SNAPSHOT_INTERVAL`` = ``S`` nonzero, every pattern ``k`` that is a
nonzero multiple of ``S`` and is loaded in the session (``k <= N - 1``) is a
snapshot pattern, in every mode. A restart from a snapshot at ``k`` takes
its own snapshot at ``k`` again, holding the state that it was loaded from,
and then one every ``S`` patterns. A snapshot at ``k`` samples the state
below, and taking it never delays an advance or lengthens a window.

* The ring and toggle-control state, the pattern index, the seed-table
  pointer, the patterns left to the next reload and the mask-table pointer
  are sampled in the cycle of the first advance of load ``k``, before that
  advance changes them. Any seed reload for pattern ``k`` has happened in
  window ``k-1``, and the mask-table walk of window ``k-1`` has ended.
* The MISR is sampled in cycle ``w`` = 1 of window ``k``, after the last
  observation step of load ``k``, so it holds the signature after the
  response of pattern ``k-1``.

With ``RELOAD_INTERVAL`` = ``R`` nonzero the patterns left to the next reload
are ``R - (k mod R)`` at load ``k``, and with ``R`` = 0 they read zero. The
mask-table pointer is the index of the first entry with a pattern index of at
least ``k``, or 16 when the table is used up (no valid entry ahead of the
first invalid one has such an index). In stream mode the mask table is not
used and the pointer reads zero.

Efficiency
----------

Shift efficiency is ``L`` divided by the shift cycles from the first advance
of one load to the first advance of the next. At ``L`` = 256, 240 MHz shift,
four domains in order with two pulses each at 480 MHz, and a source that keeps
every FIFO supplied, the window must close within 16 shift cycles so that the
efficiency is at least 94%.

Clock control
=============

OCC
---

Each functional domain ``d`` has one OCC. Its output clock is the OR of two
gated branches: ``clk_shift`` through the shift gate, and ``i_func_clk[d]``
through the functional gate. Every gate is a latch-based clock gate, so its
enable changes only in the low phase of its clock. The two gates of an OCC are
never enabled together.

Each of the ``NUM_PARTITIONS`` partitions has its own clock gate on each of
the four OCC outputs, which is open for an active partition and for every
partition in functional mode, so an inactive partition is not clocked during
a session. ``o_part_clk[p][d]`` is the output of that gate.

Branch switching
----------------

A switch from the functional to the shift branch closes the functional gate
first, confirms through a synchronizer that it is closed, and only then allows
the shift gate to open. The reverse switch is symmetric. The state with both
gates off therefore lasts at least one cycle of each clock. In functional mode
and in the reset state of every OCC the functional gate is open.

During a session the shift gate opens on advances only. During a capture the
functional gate opens for exactly the programmed number of functional-clock
cycles, so each pulse is a whole cycle of ``i_func_clk[d]``.

The take request from the core domain to each OCC and the OCC's answer form
a complete four-phase handshake. The core sends each OCC a two-bit Gray count
that steps once when a take is raised and once when it is withdrawn, so the
request is the parity of the count and every step changes one bit. The OCC
synchronizes the count into its domain and returns it beside its shift-ready
answer, delayed by the same two functional cycles as the branch flops, so the
returned count names the take state that the answer belongs to. The core
counts an OCC as ready only when the returned count equals the count it is
sending and shift-ready is high, and as functional only when the returned
count equals the count it is sending and shift-ready is low.

A take withdrawn before its ready came back, by an abort or by the end of the
session, therefore completes all four phases before the next take starts:
the clock controller accepts no new take, and does not report the clocks
released to the session control, until every OCC that is not late has
returned the count of the withdrawal with its functional branch open. A slow
OCC that missed a short take returns the count of the withdrawal directly.
A stale ready from a withdrawn take, or a functional branch with a newer take
still in its synchronizer, never passes. An OCC that has not answered within
``FUNC_CLOCK_LIMIT`` core cycles is late (see `Stopped functional clock`_).

A core reset returns every take count to zero at once, while counts sent
before the reset may still be on their way through an OCC. Each OCC
therefore sends a heartbeat to the core, a signal that changes on every
second rising edge of ``i_func_clk[d]`` and is cleared by the functional
reset of its domain. From a core reset the core counts the changes of each
heartbeat, and it counts the answer of an OCC, ready or functional, only
after seven changes. Until then the domain is not caught up. The return after
the reset waits for it, no take is accepted while it is not caught up and
not late, and a take never switches it to the shift branch. By the sixth
change every register between the take count and the returned answer holds
a count sent after the reset, and the seventh is kept as margin.

A core reset from a take count of ``11`` loads ``00`` and so changes both
bits at once. An OCC switches to its shift branch only after two successive
samples of its synchronized take count agree, so a sample taken between the
two bit changes never removes a functional pulse. This holds only when the
two bits of each take count reach the OCC synchronizer within one period of
the fastest functional clock (2.08 ns at 480 MHz) of each other, which is a
layout requirement of every build.

With every functional clock at 48 MHz or faster, a take is accepted at the
latest at core edge 147 (306 ns) when ``i_core_rst_n`` is first sampled high
at rising edge 0 of ``i_core_clk`` and stays high. The bound is
``7 + 14 T_f`` core cycles, rounded up, for a slowest functional period of
``T_f`` core cycles. A start written earlier is accepted and its take waits.
A domain whose clock is stopped or whose functional reset is held gives no
heartbeat. The return after the reset then ends after ``FUNC_CLOCK_LIMIT``
core cycles with that domain late, and a session started before its clock
runs again ends at its hand-over with cause ``FUNC_CLOCK`` (or, while the
functional reset is held, with cause ``FUNC_RESET``), as under `Stopped
functional clock`_. If the clock runs again within the limit, the count
completes and the take proceeds. A functional reset and a TAP reset leave
the take counts as they are, so the heartbeat count restarts only with a
core reset.

The time from the edge that samples the abort event to the first core edge
at which a new take can be raised is at most 80 core cycles when every
functional clock runs at 50 MHz or faster, and at most ``FUNC_CLOCK_LIMIT``
+ 2 = 514 core cycles when a clock has stopped. A start written before that
is handled as any start during the clear step (``ERROR.START_REFUSED``).

Capture program
---------------

The capture program has four slots in ``CAPTURE_CFG``. Each slot names a
domain and a pulse count of 1 to 4. The enabled slots must be slots 0 to
``n-1`` for some ``n`` of 1 to 4, and a domain may appear in at most one of
them. Otherwise a start is refused with ``ERROR.CONFIG``. The slot order is the
order in which the domains pulse.

The pulse generator of a domain waits for its start toggle through a
two-flop synchronizer in its domain, gives exactly its programmed number of
consecutive pulses and toggles its done on the falling edge of its clock
that ends the last pulse. The start of slot 0 comes from the
sequencer. The start of each later slot is the done toggle of the slot before
it, taken directly into the next domain's synchronizer. The done of the last
slot returns to the sequencer through a two-flop synchronizer in the shift
domain. A domain without a slot gets no pulse in the window.

Scan enable
-----------

``o_scan_en[p]`` is the scan enable of the sequencer, registered once on the
rising edge of ``clk_shift``, and qualified by a core-domain scan-enable gate
and by the partition being active. It is high from the clock hand-over to the
end of the final pass except inside capture windows as stated under `Capture
window`_. The sequencer issues no advance in the shift cycle in which its
scan enable changes, so in a session ``o_scan_en[p]`` changes on a rising
edge of ``clk_shift`` that gives no shift pulse, and the capture start comes
no earlier than that edge.

The scan-enable gate follows the core-domain session flop one core cycle
later. It opens at the first core edge after the session flop rises and
closes at exactly the first core edge after the session flop falls, whether
the flop falls by an abort, by the end of the session or by a core reset.
The gate has no reset of its own, so a core reset also closes it one core
cycle after the session flop. Every shift-gate enable is qualified by the
session flop itself, so the shift gates always close first and
``o_scan_en`` falls one core cycle later.

The rule below holds at all times, in every mode and at every shift ratio.
No rising edge of any ``o_part_clk[p][d]`` occurs less than one core-clock
period (2.083 ns) before or after a change of ``o_scan_en[p]``. An edge
exactly one core-clock period away is allowed, and occurs in every advance at
shift ratio 2.

LBIST
=====

Run
---

An LBIST run is started by writing ``CMD.START`` with ``CTRL.MODE`` = 1. The
run uses ``PATTERN_COUNT`` patterns (1 to 2^32-1). Only the active
partitions are tested.

Seeds
-----

The seed table holds 16 entries ``SEED[0]`` to ``SEED[15]`` of 64 bits. From
the value ``v`` of an entry, partition ``p`` takes the ring seed
``(v XOR PART_SALT[p]) | 1`` and the toggle-control seed
``(v[63:48] XOR PART_SALT[p][63:48]) | 1``. The salts differ between
partitions, so no two partitions run the same sequence from one entry, and
the forced bit 0 keeps every ring out of the all-zero state.

The run starts from entry 0. With ``RELOAD_INTERVAL`` = ``R`` nonzero, every
ring and toggle-control LFSR is reloaded from the next entry (wrapping after
entry 15) in window ``k-1`` for every pattern ``k`` that is a nonzero
multiple of ``R`` and below ``N``, so load ``k`` starts from the new seed. No
reload happens before the final pass, and with ``R`` = 0 none happens at all.

Every entry has a weight-enable bit in ``WEIGHT_ENABLE``. The patterns loaded
from an entry's seed, up to the next reload, are weighted when its bit is set
(see `Weighted fill`_), so a run can alternate unweighted and weighted phases
at its reloads. Pattern ``k`` is loaded from entry ``e(k) = floor(k / R) mod
16`` with ``R`` nonzero and from entry 0 with ``R`` = 0.

Safety-manager handshake
------------------------

The handshake is four-phase on every exit.

1. After a start, ``o_sm_req`` rises in a cycle in which ``i_sm_gnt`` reads
   low. If the grant is high at the start, the request waits for it to fall.
2. When ``i_sm_gnt`` is seen high, the controller takes the clocks and runs.
3. At the end of the run it compares every active partition's MISR with its
   ``GOLDEN[p]``, raises ``o_sm_done`` with ``o_sm_pass`` (high when every
   active partition matches) and holds both.
4. At the core edge that first samples ``i_sm_gnt`` low, ``o_sm_req``,
   ``o_sm_done`` and ``o_sm_pass`` fall together, so they read low in the
   next cycle.

A grant first sampled low at a rising edge of ``i_core_clk`` before the edge
at which ``o_sm_done`` rises is a revocation. A grant first sampled low at
that edge or later is the exit of step 4. On a revocation the run
is aborted with cause ``GRANT_REVOKED`` (see `Abort`_), and ``o_sm_req``
falls once the clocks are back. ``o_sm_done`` and ``o_sm_pass`` stay low.
A revocation during the clear step, when the clocks are already back, ends
the run the same way without a clock abort.

With ``GRANT_TIMEOUT`` nonzero, a grant not seen within that many core cycles
of the request rising ends the run with result ``GRANT_TIMEOUT``. The
request falls and the controller waits for the grant to read low. A grant
that rises before ``STATUS.BUSY`` falls is answered with ``o_sm_done`` high and
``o_sm_pass`` low, without the clocks being taken, and the four-phase exit
above follows. The status reads busy until the grant is low again.

A run aborted by any other cause (see `Abort`_) ends its handshake once the
clocks are back. If the grant is still high then, ``o_sm_done`` rises with
``o_sm_pass`` low and holds, and the four-phase exit of step 4 follows. If
the grant is low then, as after a revocation, the request falls and a grant
that rises before ``STATUS.BUSY`` falls is answered as after a grant
timeout. An abort before the grant is seen drops the request at once, and a
grant that was already high before the request rose is waited out without a
done.

With ``RUN_WATCHDOG`` nonzero, a session (any mode) that lasts longer than
``RUN_WATCHDOG`` x 1024 core cycles from the clock hand-over is aborted with
cause ``RUN_TIMEOUT``.

Mask table
----------

The mask table holds 16 entries, each a pattern index, a partition, a group
mask and a valid bit. Valid entries must be stored from entry 0 in
non-decreasing pattern order, with at most one entry per pattern and
partition, and the first invalid entry ends the table. The sequencer keeps one
pointer into the table and steps it without any search: in window ``k`` it
applies every entry with pattern index ``k`` to the response of pattern ``k``,
one entry per shift cycle. An entry whose pattern index is already behind the
run is skipped without effect. At most eight entries may share a pattern
index.

Snapshots
---------

Every snapshot pattern ``k`` (see `Snapshot points`_) writes one snapshot into
the snapshot store. A snapshot holds, for every active partition, the ring and
toggle-control state with which load ``k`` starts and the MISR after the
response of pattern ``k-1``. Its global part holds ``k``, the seed-table
pointer, the patterns left to the next reload, the mask-table pointer, and
the checkpoint pointer and used-up flag of every partition. Snapshots are
taken in every mode, and taking one never stalls an advance.

The store has 32 slots. The first snapshot of a session goes into slot 0 and
each later one into the next slot. When all 32 are used, later snapshots are
dropped, and each dropped snapshot sets ``SNAP_STATUS.OVERFLOW`` and
``ERROR.SNAP_OVERFLOW``, so the earliest snapshots are kept.
``SNAP_STATUS.COUNT`` is the number of snapshots stored. A snapshot counts
only once every part of it is written. The snapshot at ``k`` is kept when the
last advance of load ``k`` reached the partitions, also if the session is
aborted after that advance, and is left out if the session ends or is aborted
before it. The store is emptied (``COUNT`` and ``OVERFLOW`` zero) when a
session starts its first pattern after the clock hand-over. A start that is
refused, or that ends before the clocks are taken, keeps the store.

``SNAP_DATA`` shows slot ``SNAP_SELECT`` in the layout given under `Fields`_,
at any time, also during a session. The table below gives the value of each
field that the layout leaves open.

========================== ======================================================
Field                      Value
========================== ======================================================
Slot at or above ``COUNT`` Every word reads zero
Partition not active       Its six words, its checkpoint pointer and its used-up
                           flag read zero
Checkpoint pointer of p    The entry that partition ``p`` examines next (see
                           `Checkpoints`_) after every checkpoint of patterns
                           up to ``k-1`` has been compared, sampled with the
                           MISR. It reads zero when the used-up flag is set.
Reserved word (+20)        Zero
0x4D0 to 0x4FF             Zero
========================== ======================================================

A restart (``CMD.RESTART``) first reads slot ``SNAP_SELECT`` into holding
registers, and the first pattern waits for it. The read takes six core
cycles from the accepted command, and at most nine while ``SNAP_DATA`` is
read in every cycle over APB, also with a TAP access among those reads. A
``SNAP_DATA`` read that meets the restart read is not delayed and returns
the word it would return without it. The restart then empties the store.
The run loads every active partition's ring, toggle-control LFSR and MISR, the sequencer's pattern index, seed-table pointer, patterns left to
the next reload and mask-table pointer, and every partition's checkpoint
pointer and used-up flag from that snapshot. It starts at pattern ``k``
without a seed reload at ``k``, does not compact the unload of its first load,
and ends after pattern ``PATTERN_COUNT - 1`` as usual. It takes its snapshot
at ``k`` again into slot 0, equal to the one it was loaded from, and its later
signatures, snapshots, checkpoint compares and fail records match those of
the original run bit for bit. This holds when the configuration is the one
of the original run. A partition that was not active when the snapshot was
taken starts from a zero ring, toggle-control LFSR and MISR.

The snapshots of a run form its intermediate-signature log. To locate the
first failing patterns of a run that fails its golden compare, the MISR words
of its snapshots are compared with those of a good run (or of the reference
model) with the same configuration. When the snapshot at ``k`` matches and
the one at ``k + S`` is the first that differs, the defect first shows in
the responses of patterns ``k`` to ``k + S - 1``. A restart from the snapshot
at ``k`` with ``SNAPSHOT_INTERVAL`` = 1 and checkpoints in that window then
narrows it to one pattern and one observation step.

Checkpoints
-----------

The checkpoint table has 16 entries. An entry names a partition ``p``, a
pattern ``k``, an observation step ``i`` and an expected signature, and the
first entry whose valid bit is clear ends the table. Checkpoints are compared
in every mode. A checkpoint is compared with the MISR of ``p`` just after the
MISR absorbs observation step ``i`` of the unload of pattern ``k``'s response,
which is during load ``k+1`` or, for the last pattern, the final pass. A
mismatch writes a fail record (see `Fail log`_).

Each partition has its own checkpoint pointer. It always rests on the next
entry that the partition examines, which is the lowest entry in the table
above the last one the partition compared or skipped that names ``p`` and
has a step below ``L_p``. When no such entry is left, the partition's used-up
flag is set. At the start of a session the pointer rests on the first such
entry of the table, and a restart loads it and the flag from its snapshot.
The pointer moves on in the cycle of its compare. An entry whose pattern is
below the pattern being unloaded is skipped without a compare, one entry per
shift cycle. An entry whose step is ``L_p`` or more is never compared.

Software must store the entries of one partition in the order of their
pattern and step, and two checkpoints of one partition must be at least 16
observation steps of that partition apart, counted across patterns with
``L_p`` steps per pattern. An entry that breaks these rules may be skipped
without a compare, but is never compared with the expected signature of
another entry. A snapshot may then store a pointer that rests on an
entry that is being skipped, and the snapshot that a restart takes again at
``k`` may then hold a later pointer. Checkpoints of
different partitions may name the same pattern and step, and every one of
them is compared in that step.

A restart at ``k`` never compares a checkpoint of a pattern below ``k``,
because the response of pattern ``k-1`` is unloaded by its first load, which
is not compacted, and the pointers it loads already rest beyond those
entries.

Session end and abort
=====================

Normal end
----------

After the final observation step scan enable falls, every OCC returns to its
functional branch and ``o_test_mode`` falls. In LBIST mode the golden compare
follows. In stream mode the block then waits until every egress FIFO and
packer and the fail-record path are empty and the last egress packet has
left. A compare session waits as given under `Session end`_. Then the clear
step runs (see `Clear step`_), and the status reads done
with its result.

Results
-------

``STATUS.RESULT`` takes the values below.

========= ======== ==============================================================
Value     Name     Meaning
========= ======== ==============================================================
0         NONE     No session has ended since reset
1         PASS     LBIST run with every active partition matching its golden, or
                   compare session with no mismatch
2         FAIL     LBIST run with at least one active partition mismatching, or
                   compare session with a mismatch
3         INCOMPL  Session aborted (cause in ``STATUS.CAUSE``)
4         GNT_TO   LBIST run ended by the grant timeout
5         COMPLETE Compression session without compare ended normally
========= ======== ==============================================================

Clear step
----------

Every session ends with a clear step once every OCC is on its functional
branch. ``clk_shift`` runs from the divider with every shift gate closed. A
clear request crosses into the shift domain and empties both sides of every
dual-clock FIFO, the unpackers, packers, mask queues, the sequencer and the
fail-record path, and an acknowledge returns. Credits are reloaded after the
acknowledge. The status reads busy until then, and a start is refused with
``ERROR.START_REFUSED``. No data of one session is ever seen in the next.

Abort
-----

A session is aborted by any of the causes below. Abort works from the core
domain without waiting for the shift domain.

===== ================= ==================================================
Code  Cause             Event
===== ================= ==================================================
1     SW_ABORT          ``CMD.ABORT`` written
2     GRANT_REVOKED     ``i_sm_gnt`` fell before ``o_sm_done`` (LBIST)
3     PROTOCOL          Ingress protocol error
4     CAPTURE_MISS      Capture not done by the end of a tester window
5     RUN_TIMEOUT       Run watchdog expired
6     FUNC_RESET        ``i_func_rst_n[d]`` asserted while the session
                        holds the clocks (see `Resets`_)
7     TAP_RESET         TAP reset during a tester session
8     TESTER_CLOCK      Tester clock stopped during a tester session
9     FUNC_CLOCK        A functional clock did not answer the clock
                        hand-over or the return within
                        ``FUNC_CLOCK_LIMIT`` core cycles
10    CAPTURE_CLOCK     A capture pulse train did not complete within
                        ``CAPTURE_CLOCK_LIMIT`` core cycles
===== ================= ==================================================

On an abort, in this order and without waiting for the shift domain:

1. The core-domain session flop clears at the first core edge after the
   edge that samples the abort event (for ``CMD.ABORT`` the access edge of
   the write, for a revocation the edge that first samples ``i_sm_gnt``
   low), so every shift-gate enable falls. A last shift pulse can rise at
   that edge. ``o_scan_en`` falls one core edge later (see `Scan enable`_).
2. The divider stops ``clk_shift`` within two core cycles (in tester mode the
   tester-clock branch is gated off, and forced off without a tester-clock
   edge if the tester clock has stopped).
3. A pulse train in progress stops at a pulse boundary within two cycles of
   its functional clock and never produces a shortened pulse.
4. Every OCC switches back to its functional branch.
5. ``clk_shift`` restarts from the divider and the clear step runs.

For functional clocks of 50 MHz and faster the functional clocks are back on
every ``o_part_clk`` within 64 core cycles of the edge that samples the
abort event. The status then reads incomplete with the cause, and never pass.
In stream mode the egress port acts as given under `Response packet`_, and
``STATUS.BUSY`` stays high until the packet on the port has left, which
depends on the sink.

Stopped functional clock
------------------------

A functional clock that stops never hangs the block. The clock hand-over at
the start of a session and the return of every OCC to its functional branch
at its end each have a limit of ``FUNC_CLOCK_LIMIT`` = 512 core cycles, which
is more than 40 cycles of a 50 MHz functional clock. A hand-over that has not
finished within the limit aborts the session with cause ``FUNC_CLOCK``, and
every domain whose OCC had not answered the take by then is late at once, so
the return after that abort does not wait for it. A return that has not
finished within the limit ends the session with result
``INCOMPL``, sets ``ERROR.FUNC_CLOCK`` and sets ``STATUS.CAUSE`` to
``FUNC_CLOCK`` unless an earlier cause was already recorded. The clear step
then runs as usual.

The OCC of a stopped domain keeps its shift gate closed and its functional
branch requested. Its functional gate opens through its own synchronizer on
the edges of its clock once the clock runs again, so the partitions of that
domain get their functional clock back without a shortened pulse. The OCCs
of the other domains are not affected, and their clocks come back within the
abort bound. A late domain takes no part in a later hand-over until its OCC
has returned the current take count with its functional branch open (see
`Branch switching`_), so a session started while that clock is still stopped
ends at its hand-over with cause ``FUNC_CLOCK``. A stopped domain gets no
pulse on any ``o_part_clk``.

Stopped capture clock
---------------------

A functional clock that stops after the clock hand-over never hangs the
session, whatever the value of ``RUN_WATCHDOG``. The capture program of every
window has a limit of ``CAPTURE_CLOCK_LIMIT`` = 512 core cycles, counted in
the core domain from the start of its first slot to the done of its last
slot. The start toggle of slot 0 and the done toggle of the last slot each
reach the core domain through a two-flop synchronizer, and the count runs
from the core cycle in which the start is seen. A program that has not
completed within the limit aborts the session with cause ``CAPTURE_CLOCK``
and sets ``ERROR.FUNC_CLOCK``. The limit is reported at most once per
session. A program of four slots of four pulses at 50 MHz needs about seven
functional cycles per slot, about 270 core cycles in all, so a running clock
of 50 MHz or faster never reaches the limit.

The abort then proceeds as for every other cause. The functional clocks of
the other domains are back within the abort bound (see `Abort`_). The OCC
of the stopped domain keeps its shift gate closed and its functional branch
requested, and its return is bounded by ``FUNC_CLOCK_LIMIT`` as a missed
return (see `Stopped functional clock`_), which sets ``ERROR.FUNC_CLOCK``
again and leaves the domain out of later hand-overs until its OCC has been
seen back on its functional branch. The status reads ``INCOMPL`` with cause
``CAPTURE_CLOCK``. A clock that stops high in the middle of a capture pulse
holds the partition clocks of its domain high until it runs again, because
the functional gate of that pulse stays open. Otherwise they stay low. Either
way no pulse of that domain is shortened, and once the clock runs again its
partitions get the functional clock back through the OCC's own synchronizer.

Together with the limits of the hand-over, the return and the tester clock,
no register setting can make a session wait on a clock without bound.

Stopped tester clock
--------------------

In tester mode the block watches the rising edges of ``i_tester_clk`` from
the clock hand-over until every OCC is back on its functional branch. When no
rising edge of ``i_tester_clk`` is seen for ``TESTER_CLOCK_LIMIT`` = 12 core
cycles (25 ns, two and a half periods of the 100 MHz tester clock), the
tester clock counts as stopped. A running tester clock of 40 MHz or faster
never reaches the limit, and a clock that stops high is treated like one that
stops low.

A stopped tester clock aborts the session with cause ``TESTER_CLOCK``. The
loss is reported at most 17 core cycles after the last rising edge, and the
functional clocks are then back within the abort bound (see `Abort`_). The
tester branch of the clock mux is forced off without a
tester-clock edge, every shift gate sees ``clk_shift`` low, and ``clk_shift``
returns to the divider, so the return and the clear step complete. The same
holds when the tester clock stops together with a TAP reset.

Errors
------

Every error sets its sticky bit in ``ERROR`` and raises ``o_irq`` if its
enable bit is set. Configuration registers are locked while ``STATUS.BUSY``
is high, and a write to one completes with ``PSLVERR`` and changes nothing.

Stream port
===========

Packet structure
----------------

A packet is a header of two beats followed by its payload. Bit 0 of
``tdata`` is the least significant. The header fields are in the table below.

====== ======== ====================================================
Beat   Bits     Field
====== ======== ====================================================
0      3:0      Type: 1 pattern, 2 end of set, 3 unload, 8 response
0      7:4      Reserved, zero
0      10:8     Partition
0      15:11    Reserved, zero
0      27:16    Payload beat count
0      28       Last pattern (pattern packets)
0      31:29    Reserved, zero
0      63:32    Pattern index (end of set: number of patterns,
                unload: index of the last pattern)
1      31:0     Group mask of this pattern's response (pattern)
1      63:32    Reserved, zero
====== ======== ====================================================

Reserved fields are ignored on ingress and zero on egress.

Pattern packet
--------------

A pattern packet carries pattern ``k`` for one partition ``p``. Its payload
holds ``W + L_p`` cycles of ``C`` channel bits. Channel bit ``b`` of cycle
``t`` is payload bit ``t*C + b``, which is bit ``(t*C + b) mod 64`` of
payload beat ``(t*C + b) / 64``. Cycles 0 to ``W-1`` are the warm-up and cycle
``W + j`` is real load cycle ``j``. The payload beat count must be
``ceil((W + L_p) * C / 64)``, and unused bits of the last beat are ignored.
A compare session uses another payload, given under `Compare packets`_.
The group mask in beat 1 is applied to the response of pattern ``k``
(see `Per-pattern masks`_). The last-pattern flag is set on pattern ``N-1`` of every active
partition. ``tlast`` is set on the last payload beat only.

End-of-set packet
-----------------

The end-of-set packet has a header only, with ``tlast`` on beat 1, partition
zero and beat count zero. Its pattern index field holds the number of
patterns ``N`` of the set. It follows the last pattern packet of every active
partition. After it the session runs to its end.

Response packet
---------------

The block sends one response packet per pattern ``k`` = 0 to ``N-1`` and
active partition, with type 8, the partition, the pattern index ``k`` and the
payload beat count ``ceil(L_p * C / 64)`` in beat 0. Beat 1 holds ``L_p`` in
bits 15:0 and ``C`` in bits 19:16. Response bit ``b`` of observation step
``i`` is payload bit ``i*C + b``. Unused bits of the last beat are zero.
Packets of one partition leave in pattern order. Packets of different
partitions are interleaved only between packets, round robin among the
partitions with a complete packet waiting.

A response packet is complete once its last payload word has entered its
partition's egress FIFO. A packet whose header beat 0 appears on the port
(``o_m_axis_tvalid`` high with it) at or before the first core edge after
the edge that samples the abort event is completed through ``tlast``, and no
other header beat 0 appears after that edge. The payload beats of that
packet carry its response while the egress FIFO still holds it, and zeros
from the start of the clear step, also when the sink takes them only after
the clear step has ended. When the clear step ends, ``EGRESS_DISCARDED`` is
increased by the number of complete packets whose header beat 0 never
appeared on the port, including packets completed between the abort and the
clear step. A packet whose last word was never produced is not counted.

Advances of a session are counted from 0 over all loads and the final pass,
``L`` to a load. After an abort, response ``k`` of partition ``p`` is complete
exactly when advance ``(k + 1) * L + L_p - 1`` of the session reached the
partitions, that is, when partition ``p`` received at least
``(k + 1) * L + L_p`` shift pulses with scan enable high in the session. This
holds while partition ``p``'s egress FIFO of 128 words holds at most 125
words when that response's last observation step is due. A last word that
finds the FIFO fuller is not produced, and its response is not complete.

Ordering and flow control
-------------------------

Each partition has an ingress FIFO of 128 words. A pattern packet occupies
one word for its mask plus its payload beats. A header is accepted only when
the partition's FIFO has room for the whole packet and the partition has a
free mask entry. Each partition has four mask entries, counting the one in
use for the response being unloaded, and an entry is freed after the last
observation step of its response. While a header waits for room or a mask
entry, ``o_s_axis_tready`` is low on beat 1 of that header, so no payload
beat is stalled.

The DMA must send the packets of each partition in pattern order, and must
send the packets of pattern ``k`` for every active partition before any
packet of pattern ``k+2``. Under this order the block never deadlocks: during
load ``j`` a partition holds at most the masks of patterns ``j-1`` to
``j+2``, and the packets that the next window needs (pattern ``j+1``) always
find room. A source that breaks the order can stall the stream, and the run
watchdog then ends the session.

Ingress accepts one beat in every core cycle while it has room, and egress
sends one beat in every core cycle while the sink is ready, with no idle
cycle between packets.

Protocol errors
---------------

The parser checks every beat. The errors below abort the session with cause
``PROTOCOL`` and record their code in ``PROTO_INFO``.

===== ========================================================================
Code  Error
===== ========================================================================
1     Unknown packet type
2     Pattern or unload packet for a partition that is not active
3     Pattern index differs from the next index expected for that partition,
      or the index of an unload packet differs from the partition's last
      pattern
4     Payload beat count differs from the size for the session, which is
      ``ceil((W + L_p) * C / 64)`` outside a compare session and is given
      under `Compare packets`_ in one
5     ``tlast`` on a header beat of a pattern or unload packet, before the
      last payload beat, or missing on the last payload beat, or missing on
      beat 1 of an end-of-set packet
6     Pattern packet after a partition's last-pattern packet, or last-pattern
      flags on different pattern indices
7     End-of-set count differs from the patterns received by an active
      partition
8     Unload packet in a session without compare
9     Unload packet before its partition's last-pattern packet or after its
      partition's unload packet, or end-of-set packet before the unload
      packet of every active partition (compare session)
10    Header of pattern ``k+1``, or unload packet after pattern ``k``, before
      the packet of pattern ``k`` of every active partition has been accepted
      (compare session)
===== ========================================================================

A header that breaks several rules reports the lowest code. The checks of
codes 9 and 10 are made on the header beat 0. An unload packet in a session
without compare is checked against the unload packet size for code 4 and
otherwise reports code 8. An unload packet that arrives
before its partition's last-pattern packet reports code 9, because its index
has no last pattern to be compared with yet.

After a protocol error, or whenever no stream session is running, the ingress
keeps ``o_s_axis_tready`` high and discards beats until the next stream
session starts, so the DMA never hangs. Discarded beats are counted in
``INGRESS_DROPPED``. After an error these are the beats that follow the beat
on which it was found, and that beat itself is not counted. Beats discarded outside a session also set
``ERROR.STRAY_DATA``.

Expected-response compare
=========================

Compare session
---------------

A stream session with ``CTRL.COMPARE`` set is a compare session. The
expected compacted response travels in the ingress packets beside the
stimulus, and each active partition compares its folded compactor output with
it in every observation step. The egress port sends nothing in a compare
session, so ``o_m_axis_tvalid`` stays low from the start to the end of the
session. The MISRs compact the unload as in every stream session, and
checkpoints are compared as in every session. ``CTRL.COMPARE`` exists in
the central-compute build only, and a start with it set in a mode other than
stream is refused with ``ERROR.CONFIG``.

The expected bits of an observation step are the response bits that the same
step would send in a response packet outside a compare session: bit ``b``
of the expected cycle of step ``i`` is folded compactor output ``b`` of that
step (see `Compactor`_), with the static mask and the pattern mask of the
response applied. Masks remove every unknown value before the compactor, so
the expected response has no care mask.

Compare packets
---------------

In a compare session the pattern packet of pattern ``k`` carries the stimulus
of load ``k`` and, for ``k`` of 1 or more, the expected response of pattern
``k-1``, which load ``k`` unloads. Its payload is one bit stream in the order
in which the partition consumes it, packed from payload bit 0 as in
`Pattern packet`_:

1. the ``W`` warm-up cycles of ``C`` stimulus bits,
2. then for each advance ``i`` = 0 to ``L-1`` of the load, first the ``C``
   expected bits of observation step ``i`` when ``i < L_p`` and ``k >= 1``,
   then the ``C`` stimulus bits of real load cycle ``i - (L - L_p)`` when
   ``i >= L - L_p``.

A pad cycle that is not an unload cycle carries nothing. The packet of
pattern 0 carries no expected bits, because the first load is not observed,
and has the size of a pattern packet outside a compare session. The header is
that of every pattern packet, and its group mask still applies to the
response of pattern ``k`` itself.

The unload packet (type 3) carries the expected response of the last pattern
``N-1`` of one partition, which the final pass unloads: ``L_p`` cycles of
``C`` expected bits, cycle ``i`` for observation step ``i``, packed from
payload bit 0. Beat 0 holds the type, the partition, the payload beat count
and the pattern index ``N-1``. Bit 28 and beat 1 are reserved and ignored.
``tlast`` is set on the last payload beat only. Every active partition sends
exactly one unload packet, after its last-pattern packet and before the
end-of-set packet.

The payload beat counts are given in the table below. Unused bits of the last
beat are ignored.

========================== ==================================== =======================
Packet                     Payload bits                         Payload beats
========================== ==================================== =======================
Pattern ``k = 0``          ``(W + L_p) * C``                    ``ceil((W + L_p) * C / 64)``
Pattern ``k >= 1``         ``(W + 2 * L_p) * C``                ``ceil((W + 2 * L_p) * C / 64)``
Unload                     ``L_p * C``                          ``ceil(L_p * C / 64)``
========================== ==================================== =======================

The examples below show the payload beat count of each packet, for the
central case and the largest one.

================================ =============== ================ ==========
Configuration                    Pattern ``k=0`` Pattern ``k>=1`` Unload
================================ =============== ================ ==========
``C`` = 8, ``L_p`` = 256, W = 16 34              66               32
``C`` = 8, ``L_p`` = 256, W = 63 40              72               32
``C`` = 4, ``L_p`` = 256, W = 16 17              33               16
``C`` = 2, ``L_p`` = 256, W = 16 9               17               8
``C`` = 2, ``L_p`` = 3, W = 1    1               1                1
================================ =============== ================ ==========

As a bit-level example, take ``L`` = 4, ``L_p`` = 3, ``C`` = 2 and ``W`` = 1,
with ``S_t`` the stimulus of channel cycle ``t`` and ``E_i`` the expected
bits of observation step ``i``. Advance 0 is an unload cycle only, advances 1
and 2 are both, and advance 3 is a real load cycle only. The payload of a
pattern packet with ``k >= 1`` is ``S_0 E_0 E_1 S_1 E_2 S_2 S_3``, 14 bits in
one beat: ``S_0`` in bits 1:0, ``E_0`` in bits 3:2, ``E_1`` in bits 5:4,
``S_1`` in bits 7:6 and so on, where ``S_1`` is the first real load cycle.
The unload packet of the same partition is ``E_0 E_1 E_2`` in bits 5:0.

Each packet occupies one word of its partition's ingress FIFO for its header
plus its payload beats. An unload packet takes no mask entry. The largest
compare packet (``C`` = 8, ``L_p`` = 256, ``W`` = 63) needs 73 of the 128
words, so every compare packet fits an empty FIFO. Two pattern packets of
256-cell chains at 8 channels do not fit together, which is why a compare
session needs the order below.

Packet order
------------

In a compare session the DMA must send the packets of pattern ``k`` for every
active partition before any packet of pattern ``k+1``, and the unload packets
count as the packets of pattern ``N``. The packets of one pattern may come in
any partition order, and the end-of-set packet follows the last unload
packet. The parser counts the active partitions whose packet of the current
pattern has been accepted, and a header of a later pattern before the count
is complete is protocol error 10, so a DMA that keeps the order of
`Ordering and flow control`_ gets an abort instead of a hang.

Under this order the block never deadlocks. A header of pattern ``k+1`` that
waits for room waits only for load ``k`` to consume its partition's packet of
pattern ``k``, and load ``k`` needs only packets that have already been
accepted. With whole-packet credit this holds as long as one packet fits the
FIFO, which the sizes above show.

Compare and mismatches
----------------------

The sequencer issues an advance only when, besides the conditions of
`Advances`_, every active partition that unloads on it holds the expected bits
of that unload cycle. A stall therefore still stops every partition in the
same cycle, and the expected bits meet the compactor output one advance later
at the observation step, in the final pass as in every load.

In every observation step ``i < L_p`` of partition ``p`` that the MISR
absorbs, the ``C`` folded outputs are compared with the expected bits. A step
whose difference (folded output XOR expected bits) is not zero is a mismatch.
Each mismatch writes a compare record (kind 3, see `Fail log`_) with the
partition, the pattern ``k`` whose response is being unloaded, the step ``i``
and the difference.

Each partition also keeps its first mismatch (pattern and step) and a count of
its mismatches, which saturates at ``0xFFFF_FFFF``. Neither is ever lost, also
when compare records are. A partition fails from its first mismatch, and an
active partition with no mismatch passes.

Session end
-----------

A compare session ends only after the last observation step of the final pass
has been compared and every compare record, checkpoint record and
per-partition state that the session produced has reached the core domain.
Then the result is formed, the clear step runs, and ``STATUS.BUSY`` falls.
``STATUS.RESULT`` reads ``PASS`` when no active partition failed and
``FAIL`` otherwise. ``RESULT`` holds the pass and fail bit of every active
partition, and ``CMP_STATUS[p]`` the first mismatch and count of partition
``p`` (see `Fields`_). Checkpoint records do not change the result.

Abort, every reset and the clear step act as in a stream session, and the
clear step also empties the expected bits held in the sequencer and the
slices. After an aborted compare session ``STATUS.RESULT`` reads
``INCOMPL``, ``RESULT`` and ``CMP_STATUS`` read zero, and the fail log keeps
the records that reached it.

Bandwidth
---------

A compare pattern packet carries about twice the bits of a stream packet. At
eight partitions of 4 channels and 256-cell chains, ``W`` = 8 and 240 MHz
shift, a pattern takes 35 beats per partition with its header, 280 beats in a
pattern period of 272 shift cycles (544 core cycles). That is 51.5% of the
port, within the 60% that the DMA offers, so such a session reaches the same
shift efficiency as a stream session (at least 94%). The figure needs ``W``
of 15 or less, because the ``W`` warm-up advances of a window start at
``w`` = 1 and a window of 16 cycles is the efficiency limit (see
`Efficiency`_).

At 8 channels and ``W`` = 16 a pattern takes 68 beats per partition, 544 beats per
544-core-cycle pattern, and the DMA's 60% limits it to about 907 core cycles
per pattern, a shift efficiency of about 56.5% at 240 MHz. At 120 MHz shift
the pattern period is 1,088 core cycles, the packets need 50% of the beats,
and the session does not stall on stimulus.

Test access port
================

The camera build has an IEEE 1149.1 TAP clocked by ``i_tck`` at 50 MHz. The
controller has the sixteen standard states. ``i_tms`` and ``i_tdi`` are
sampled on the rising edge of TCK, and ``o_tdo`` and ``o_tdo_en`` change on
the falling edge. ``o_tdo_en`` is high from the falling edge in Shift-IR or
Shift-DR until the falling edge after the controller has left that state, and
``o_tdo`` reads zero while ``o_tdo_en`` is low.

Instructions
------------

The instruction register has 4 bits. Capture-IR loads 0b0001, and
Test-Logic-Reset selects IDCODE. The instructions are listed below, and every
code not listed selects the bypass register.

=========== ====== =========== ================================================
Instruction Code   DR length   Data register
=========== ====== =========== ================================================
IDCODE      0x1    32          Identification, captures ``IDCODE``
NETWORK     0x8    2 to 58     Register network (see `Register network`_)
BYPASS      0xF    1           Bypass register, captures zero
=========== ====== =========== ================================================

``IDCODE`` is 0x1574_A001: version 1 in bits 31:28, part number 0x574A in bits
27:12, a manufacturer identity of zero in bits 11:1, and bit 0 set.

Every data register shifts towards TDO with bit 0 nearest TDO. In a scan of
exactly the register length, captured bit ``i`` leaves on TDO in shift cycle
``i`` (counted from 0) and the bit presented on TDI in shift cycle ``i``
becomes bit ``i`` of the update. The instruction and every update register of
the network take their new value on the rising TCK edge at which the
controller leaves Update-IR or Update-DR.

TAP reset
---------

``i_trst_n`` low resets the controller to Test-Logic-Reset, the instruction to
IDCODE, both SIB update bits, the access request and the captured results of
the register-access segment, all without a TCK edge. The release is
synchronized to TCK. The controller ignores TMS on the first two rising TCK
edges after ``i_trst_n`` rises and follows it from the third. Entering
Test-Logic-Reset through TMS has the same effect on the next rising edge.

The TAP is in reset while ``i_trst_n`` is low, while its release has not yet
been synchronized, and while the controller is in Test-Logic-Reset. This level
reaches the core domain through a two-flop synchronizer, at most three core
cycles after it changes. A tester session in progress while the TAP is in
reset, including one started while the TAP is already in reset, is aborted
with cause ``TAP_RESET`` (see `Abort`_). Other sessions are not affected.

Register network
================

With NETWORK selected, the data register is a chain of two segment insertion
bits (SIBs). SIB 0 inserts the status segment and SIB 1 the register-access
segment. The pin router has no segment of its own, because it is configured
through the registers ``PIN_MAP`` and ``DESKEW``.

A SIB is one shift bit and one update bit. Capture-DR loads the shift bit from
the update bit, and Update-DR copies the shift bit into the update bit. While
the update bit is one, the segment sits on the TDI side of its SIB. While it
is zero the segment is left out of the chain and keeps its state. A change
takes effect at the next Capture-DR. Both update bits reset to zero, so the
chain is 2 bits long after a TAP reset.

The bit positions of the chain in its four configurations are given below.

====== ====== ====== =========================================================
SIB 0  SIB 1  Length Positions
====== ====== ====== =========================================================
0      0      2      0 SIB 0, 1 SIB 1
1      0      10     0 SIB 0, 8:1 status, 9 SIB 1
0      1      50     0 SIB 0, 1 SIB 1, 49:2 access
1      1      58     0 SIB 0, 8:1 status, 9 SIB 1, 57:10 access
====== ====== ====== =========================================================

Field bit ``b`` of a segment is at chain position ``b`` plus the position of
the segment's bit 0 (1 for the status segment, 2 or 10 for the access
segment).

Status segment
--------------

The status segment has 8 bits, which are captured at Capture-DR and need no
core access. Data shifted into it is ignored. The fields are listed below.

===== ============== ==========================================================
Bits  Field          Meaning
===== ============== ==========================================================
0     CORE_READY     The core domain is out of reset
1     BUSY           ``STATUS.BUSY``
2     START_READY    A tester session waits for its start marker (see
                     `Tester session`_)
3     STARTED        The start marker has been seen, until the clear step of
                     the session
4     ACCESS_BUSY    Equal to ``BUSY`` of the register-access segment
7:5   Reserved       Zero
===== ============== ==========================================================

Bits 0 to 3 each cross into the TCK domain through their own two-flop
synchronizer, so each lags its source by at most three TCK cycles and the
bits are not sampled in the same instant.

Register-access segment
-----------------------

The register-access segment has 48 bits and performs at most one access of
the register map per Update-DR. The values captured at Capture-DR and the
values taken at Update-DR are given below.

===== ============== ===================================================
Bits  Captured       Meaning
===== ============== ===================================================
0     BUSY           An access is in flight
1     ERROR          The last access completed with an error
2     OVERRUN        A request was ignored because BUSY was high or had
                     just fallen
3     Reserved       Zero
35:4  RDATA          Read data of the last access, zero after a write or error
47:36 ADDR           Address of the last access requested
===== ============== ===================================================

===== ============== ===================================================
Bits  Updated        Meaning
===== ============== ===================================================
0     START          Request an access
1     WRITE          Write when set, read when clear
3:2   Reserved       Ignored
35:4  WDATA          Write data
47:36 ADDR           Byte address in the register map
===== ============== ===================================================

An Update-DR with the segment in the chain and START set requests one access
at ``ADDR``. An Update-DR with START clear requests nothing, so the segment
can be scanned to read a result or to close SIB 1. The request crosses into
the core domain and is served by the register file under the rules of
`Access`_, as an APB access with ``PSTRB`` all ones would be, and ERROR is set
where APB would return ``PSLVERR``. When an APB and a TAP access arrive in the
same core cycle, the APB access is served first.

BUSY is high from the Update-DR edge that requests an access until the
handshake with the core domain has returned to idle. While BUSY is high, the
captured ERROR and RDATA still belong to the previous access. With the core
clock at 480 MHz and ``i_core_rst_n`` released at least 8 TCK cycles
before that edge, BUSY falls within 8 TCK cycles of it, so a host that
spends 8 TCK cycles in Run-Test/Idle after the update captures the result in
its next scan. A request while BUSY is high, or whose Update-DR edge comes 1
to 3 TCK cycles after the edge at which BUSY fell, is ignored and sets
OVERRUN. OVERRUN is cleared by the Capture-DR that shows it.

A request that is in flight when the core domain is reset waits for the
reset to end and is then performed, also if it had already been performed
before the reset, and the host sees the result of the access after the
reset. With TCK running, BUSY then falls within 16 TCK cycles of the
release of ``i_core_rst_n``. A core reset that begins less than 1 TCK cycle
after BUSY has fallen can still cause the access to be performed again.
BUSY then reads high again until it has been, within the same bound, and
ERROR and RDATA meanwhile show the result of that access before the reset. A
request whose Update-DR edge falls in a core reset, or less than 8 TCK cycles
after its release, ends within 16 TCK cycles of the release or 8 TCK cycles
after its Update-DR edge, whichever is later. A request that is in flight
when the TAP is reset is performed either once or not at all, within 8 TCK
cycles of its Update-DR edge, and its result is never captured. After a TAP
reset, ERROR, OVERRUN, RDATA and ADDR read zero and BUSY can read one for up
to 8 TCK cycles.

Pin router
==========

In a tester session the pin router connects the scan-in pins to the channels
of the active partitions and their folded compactor outputs to the scan-out
pins. It runs on ``clk_shift``, which the clock controller takes from
``i_tester_clk`` for the whole of a tester session.

Pin mapping
-----------

Partition ``p`` uses the scan-in pins ``PIN_MAP[p]`` to ``PIN_MAP[p] + C - 1``
for its channels 0 to ``C - 1``, and the scan-out pins with the same numbers
for its folded compactor outputs 0 to ``C - 1`` (``o2``, ``o4`` or ``o8``, see
`Compactor`_). Sixteen pins serve two partitions at 8 channels, four at 4 and
eight at 2. A start with mappings that overlap or exceed 16 pins is refused
(see `Fields`_). Scan-in pins outside every active range are ignored, and
scan-out pins outside every active range read zero. Outside a tester session
every scan-out pin reads zero.

Deskew and latency
------------------

Tester-clock cycles are numbered by their rising edges. Every scan-in pin is
sampled on every rising edge, and the bit on a scan-in pin in cycle ``c`` is
the value sampled at edge ``c``. Every scan-out pin changes only just after a
rising edge, and the bit on a scan-out pin in cycle ``c`` is the value it
holds from just after edge ``c`` to edge ``c + 1``.

Scan-in pin ``n`` is delayed by ``D_n`` cycles, the value of its field in
``DESKEW`` (0 to 7), so a tester can present the bits of a pin ``D_n`` cycles
early. Scan-out pins have no deskew. The latencies are given below for every
deskew setting.

======= ========================= ==========================================
``D_n`` Pin to ring               Compactor to pin
======= ========================= ==========================================
0       2                         1
1       3                         1
2       4                         1
3       5                         1
4       6                         1
5       7                         1
6       8                         1
7       9                         1
======= ========================= ==========================================

Pin to ring is the number of cycles from the edge at which a channel bit is
sampled on pin ``n`` to the edge at which the ring generator takes it, so a
bit sampled at edge ``c`` enters the ring at edge ``c + 2 + D_n``. Compactor
to pin is the number of cycles from the cycle of an observation step to the
cycle in which its folded outputs are on the scan-out pins. The outputs of the
observation step that the MISR absorbs at edge ``c`` are on the pins in cycle
``c``.

Tester session
==============

A tester session runs the timeline of `Pattern timeline`_ with the channel
bits taken from the pins and exactly ``WINDOW_MIN`` cycles in every window.
Its stimulus and responses are fixed to tester-clock cycles counted from a
start marker that the tester drives on scan-in pin 0. The sequencer holds the
session before its first cycle ``s0`` until the marker has been seen.

Start
-----

A tester session is started as follows.

1. The tester runs ``i_tester_clk`` at 100 MHz from before the start to the
   end of the session, and holds scan-in pin 0 low.
2. Through the register-access segment it writes the configuration, with
   ``CTRL.MODE`` = 3, ``PATTERN_COUNT``, ``PIN_MAP`` and ``DESKEW``, and then
   ``CMD.START``. A refused start sets ``ERROR.CONFIG`` or
   ``ERROR.START_REFUSED`` as for APB.
3. The block hands the clocks over and switches ``clk_shift`` to the tester
   clock. The sequencer then waits before ``s0``, with ``START_READY`` high in
   the status segment.
4. The tester polls the status segment until ``START_READY`` reads one, and
   then drives scan-in pin 0 high. The marker cycle ``m`` is the first cycle
   in which pin 0 is sampled high while the sequencer waits. The session
   starts with ``s0 = m + 8``. ``START_READY`` falls and ``STARTED`` rises.
   From then on pin 0 is an ordinary scan-in pin.

A one on pin 0 outside the wait is ignored. Pin 0 must therefore be low from
the start until ``START_READY`` has been read as one, because a marker taken
earlier than the tester intended shifts every later cycle. The tester may
wait any number of cycles before the marker. ``RUN_WATCHDOG``, when nonzero,
counts them as part of the session.

Stimulus cycles
---------------

The sequencer's cycles from ``s0`` on are those of `Tester timeline`_, and
the pin latencies above turn them into pin cycles.
With ``N`` = ``PATTERN_COUNT`` and the period ``P = L + WINDOW_MIN``, the tester
presents stimulus cycle ``t`` of pattern ``k`` (the ``W + L_p`` cycles of a
pattern as in `Pattern packet`_) for partition ``p`` as follows. Channel bit
``b`` goes on scan-in pin ``n = PIN_MAP[p] + b`` in cycle

* ``m + 7 + WINDOW_MIN - W - D_n + k*P + t`` for a warm-up cycle
  (``t < W``), and
* ``m + 7 + WINDOW_MIN - W - D_n + k*P + t + L - L_p`` for real load cycle
  ``t - W``,

for ``k`` = 0 to ``N - 1``. The bits of every other cycle, including the pad
cycles of a partition with ``L_p < L``, are ignored. Every stimulus bit is
sampled after the marker cycle.

Response cycles
---------------

Observation step ``i`` (``i`` = 0 to ``L_p - 1``) of the response of pattern
``k`` is taken during load ``k + 1`` or the final pass. Its folded output
``b`` is on scan-out pin ``PIN_MAP[p] + b`` in cycle

* ``m + 10 + WINDOW_MIN + (k+1)*P + i``

for ``k`` = 0 to ``N - 1``. Every mapped scan-out pin reads zero in every other
cycle, and no response is driven for the first load. The last response bit of
the session is on the pins in cycle ``m + 9 + WINDOW_MIN + N*P + L``.

Worked example
--------------

With ``W`` = 2, ``L`` = ``L_p`` = 4, ``WINDOW_MIN`` = 6 (``P`` = 10),
``D_n`` = 0 and the marker in cycle 100, the session starts in cycle 108.
The tester drives the two warm-up cycles of pattern 0 in cycles 111 and 112
and its load cycles in 113 to 116. Pattern 1 follows in cycles 121 to 126.
The response of pattern 0 is on the scan-out pins in cycles 126 to 129.

End and abort
-------------

After the final pass the session ends as in `Normal end`_. The tester polls
``BUSY`` in the status segment until it reads zero and then reads ``STATUS``,
which shows result ``COMPLETE``, and ``MISR`` and the fail log through the
register-access segment.

A TAP reset, a tester clock that stops, or a capture that misses its window
aborts the session with cause ``TAP_RESET``, ``TESTER_CLOCK`` or
``CAPTURE_MISS`` (see `Abort`_). After an abort the scan-out pins show no
response bits other than those of the observation step of the last advance
that reached the partitions, up to the second tester-clock edge after the edge
that samples the abort event, and read zero once the clear step has run, and
``STARTED`` falls with the clear step.

Fail log
========

A fail record is written for every checkpoint mismatch, for every active
partition whose MISR differs from its ``GOLDEN[p]`` at the end of an LBIST
run, and for every mismatch of a compare session. The record fields are
given below.

========== ========================== =========================== ===========================
Field      Checkpoint record (kind 1) Golden record (kind 2)      Compare record (kind 3)
========== ========================== =========================== ===========================
Partition  ``p`` of the entry         The partition               The partition
Pattern    ``k`` of the entry         ``PATTERN_COUNT - 1``       Pattern of the response
Step       ``i`` of the entry         ``L_p - 1``                 Observation step ``i``
Signature  MISR just after step ``i`` MISR at the end of the run  Difference in bits
                                                                  ``C-1:0``, zero above
========== ========================== =========================== ===========================

Mismatches of several partitions in one shift cycle are queued, and each one
writes its own record. Records of one kind enter the log in the order of their
compares, and records of one kind and one cycle in the order of their
partitions. The golden records of a run come after all its checkpoint
records. The order of a compare record and a checkpoint record of nearby
steps is free. The log stores 64 records.
``FAIL_COUNT`` holds the number of records stored, and each stored record
raises ``EVENT.FAIL``. The log is read through ``FAIL_SELECT`` and the window
at ``FAIL_DATA``. ``CMD.START`` clears the log, ``FAIL_COUNT`` and
``FAIL_LOST``. A restart keeps them, so the records of a restarted run follow
those of the runs before it.

Every record that the fail-record path cannot keep is not stored, is counted
in ``FAIL_LOST`` and sets ``ERROR.FAIL_OVERFLOW``, the same as a record beyond
the log's 64-record capacity. Nothing is dropped silently. Once a session has
ended, ``FAIL_COUNT + FAIL_LOST`` equals the number of mismatches, checkpoint,
golden and compare, since the last accepted ``CMD.START``. ``FAIL_LOST`` saturates at
``0xFFFFFFFF``. A record is lost in the cases below and in no other.

============================================ ===============================================
Case                                         Record lost
============================================ ===============================================
The log already holds 64 records             Every further record
A checkpoint mismatch of partition ``p``     The new record. The waiting record is kept.
while the previous checkpoint record of
``p`` still waits in the collector
A compare mismatch of partition ``p`` while  The new record. The waiting record is kept.
the previous compare record of ``p`` still
waits in the collector
The clear step of an aborted session         Every record that is still on its way to the
                                             log when the clear step begins
============================================ ===============================================

A partition that mismatches in consecutive observation steps therefore keeps
only some of its compare records, and the rest are counted in
``FAIL_LOST``. Without checkpoint records, compare mismatches of each
partition that are at least 16 observation steps apart lose no record while
the log has room. Its first mismatch and its count in ``CMP_STATUS[p]`` are kept
in full.

A record waits in the collector from the shift cycle of its compare until it
moves on towards the core domain. The collector passes on at most one record
per shift cycle, in the order of the log, while the record FIFO into the core
domain has room, and the log takes one record every two core cycles. A
checkpoint record of partition ``p`` therefore waits one shift cycle for each
record queued ahead of it (earlier compares, and lower partitions of the same
cycle), and longer while the FIFO is full. Checkpoints that keep the spacing
of `Checkpoints`_ give a partition at most one record in 16 observation
steps, and every partition's record has moved on before its next compare, so
no record is lost this way. Checkpoints of several partitions spaced more
closely can lose records. The golden compare comes once per run and never
finds its partition's golden record waiting. After a normal end the session
waits until every record has reached the log, so the clear step loses none.

Registers
=========

Access
------

The APB slave serves one access per core cycle with ``PREADY`` high in the
access phase, except for the snapshot and fail-log windows, which take one
extra cycle (a misaligned address in a window completes with ``PSLVERR``
without the extra cycle), and a transfer that gives its setup cycle to a TAP access, which
takes one more (see below). Accesses must be 32-bit and word aligned (``PSTRB`` all ones on
writes). The accesses below complete with ``PSLVERR`` and change nothing:

* an address that is not in the map,
* a write to a read-only register,
* a write with ``PSTRB`` other than all ones, except to ``WEIGHT``,
* a write to a locked register while ``STATUS.BUSY`` is high,
* a write to ``WEIGHT`` whose stored result would hold a reserved code.

A write to ``WEIGHT`` takes any ``PSTRB``. The bytes whose strobe is low keep
their old contents, and the reserved-code check is made on the word that the
write would store after this merge, so a partial write that would join the
bits of two byte lanes into a reserved code is refused as well. A write that
is refused for more than one reason completes with one ``PSLVERR``. Of these
refusals only a write to a locked register sets an ``ERROR`` bit
(``LOCKED_WRITE``).

Reads of write-only bits return zero. Every configuration register resets to
zero. An address that is not word aligned completes with ``PSLVERR``.

In the camera build the TAP's register-access segment reaches the same map as
a second master in the core domain, with the rules above and ``PSTRB`` all
ones. The TAP access is performed in the first cycle, from the cycle after
its request is first seen high, in which no APB transfer is in its access
phase. An APB transfer whose setup phase is in or before the cycle in which
the TAP request arrives is therefore served first, and a TAP read then
returns the value after that APB write. A TAP request that arrives in the
cycle before an APB setup phase is performed in that setup cycle, ahead of
the APB transfer, which then takes one wait state. The result
returns to the segment in the cycle after the access, or two cycles after it
for a window read. A write to ``CMD`` from either master acts in the cycle of
its access, so commands from the two masters in consecutive cycles are each
handled as stated under `Fields`_.

Map
---

Access types are RW (read/write), RO (read-only), WO (write-only, reads zero),
W1C (write one to clear) and L (locked during a session).

========= ====================== ======= =====================================
Offset    Register               Access  Purpose
========= ====================== ======= =====================================
0x000     ``ID``                 RO      Block identifier, 0x574A_4C42
0x004     ``BUILD``              RO      Build parameters
0x008     ``CTRL``               RW, L   Mode
0x00C     ``CMD``                WO      Start, abort, restart
0x010     ``STATUS``             RO      Busy, result, cause
0x014     ``ERROR``              W1C     Sticky error causes
0x018     ``EVENT``              W1C     Session done, fail record
0x01C     ``IRQ_ENABLE``         RW      Interrupt enables
0x020     ``PART_ENABLE``        RW, L   Active partitions
0x024     ``SHIFT_CFG``          RW, L   Shift ratio, channels, fill, warm-up
0x028     ``WINDOW_CFG``         RW, L   Settle cycles and minimum window
0x02C     ``CAPTURE_CFG``        RW, L   Capture program
0x030     ``PATTERN_COUNT``      RW, L   LBIST patterns
0x034     ``RELOAD_INTERVAL``    RW, L   Patterns between seed reloads
0x038     ``SNAPSHOT_INTERVAL``  RW, L   Patterns between snapshots
0x03C     ``GRANT_TIMEOUT``      RW, L   Grant timeout in core cycles
0x040     ``RUN_WATCHDOG``       RW, L   Session limit in 1024 core cycles
0x044     ``PATTERN_INDEX``      RO      Pattern being loaded
0x048     ``RESULT``             RO      Per-partition pass and fail
0x04C     ``PROTO_INFO``         RO      Last protocol error
0x050     ``INGRESS_DROPPED``    RO      Ingress beats discarded
0x054     ``EGRESS_DISCARDED``   RO      Response packets discarded
0x058     ``FAIL_COUNT``         RO      Fail records stored
0x05C     ``FAIL_LOST``          RO      Fail records not stored
0x060     ``SNAP_SELECT``        RW, L   Snapshot to read or restart from
0x064     ``SNAP_STATUS``        RO      Snapshots stored, overflow
0x068     ``FAIL_SELECT``        RW      Fail record to read
0x06C     ``CAPTURE_STATS``      RO      Last and longest window length
0x070     ``PIN_MAP``            RW, L   Tester pin base of each partition
0x074     ``WEIGHT_ENABLE``      RW, L   Weighted fill of each seed entry
0x080     ``CHAIN_LEN[p]``       RW, L   Chain length of partition p, at 0x080 + 4p
0x0A0     ``STATIC_MASK[p]``     RW, L   Static group mask, at 0x0A0 + 4p
0x0C0     ``DESKEW[i]``          RW, L   Tester pin deskew, at 0x0C0 + 4i (i = 0, 1)
0x100     ``SEED[e]``            RW, L   Seed entry e, low word at 0x100 + 8e
0x180     ``GOLDEN[p]``          RW, L   Golden signature, low word at 0x180 + 8p
0x1C0     ``MISR[p]``            RO      Signature, low word at 0x1C0 + 8p
0x200     ``MASK_TABLE[e]``      RW, L   Mask table entry e at 0x200 + 16e
0x300     ``CHECKPOINT[e]``      RW, L   Checkpoint e at 0x300 + 16e
0x400     ``SNAP_DATA``          RO      Snapshot read window, 0x400 to 0x4FF
0x500     ``FAIL_DATA``          RO      Fail record read window, 0x500 to 0x50F
0x600     ``WEIGHT[p]``          RW, L   Weight codes of partition p, four words at 0x600 + 16p
0x680     ``CMP_STATUS[p]``      RO      Compare result of partition p, four words at 0x680 + 16p
========= ====================== ======= =====================================

Offsets of ``CHAIN_LEN``, ``STATIC_MASK``, ``GOLDEN``, ``MISR``, ``WEIGHT`` and
``CMP_STATUS`` for partitions that the build lacks read zero and ignore
writes. Every address not listed, and every register of a unit that the build
lacks (``PIN_MAP`` and ``DESKEW`` in the central-compute build,
``CMP_STATUS`` in the camera build), completes with ``PSLVERR``. A write to
the offsets of a read-only register (``MISR``, ``CMP_STATUS``) completes with
``PSLVERR`` also for a partition that the build lacks.

Fields
------

The fields of each register are given below. Bits not listed are reserved,
read zero and ignore writes.

``BUILD`` holds the build parameters.

======= ============== ================================================
Bits    Field          Value
======= ============== ================================================
7:0     PARTITIONS     ``NUM_PARTITIONS``
19:8    CHAINS         ``NUM_CHAINS``
28:20   MAX_LEN        ``MAX_CHAIN_LEN`` (256 reads 0x100)
31      CAMERA         1 in the camera build
======= ============== ================================================

``CTRL`` selects the mode of the next session.

======= ============== ================================================
Bits    Field          Meaning
======= ============== ================================================
1:0     MODE           Mode of the next session (see `Modes`_)
2       COMPARE        The next stream session is a compare session
                       (central-compute build, reserved in the camera
                       build)
======= ============== ================================================

``CMD`` starts and stops sessions. A write of one to a bit acts once.

======= ============== ================================================
Bits    Field          Action
======= ============== ================================================
0       START          Start a session in ``CTRL.MODE``
1       ABORT          Abort the running session
2       RESTART        Start LBIST from snapshot ``SNAP_SELECT``
======= ============== ================================================

A start or restart while ``STATUS.BUSY`` is high, or with ``CTRL.MODE`` = 0,
is refused and sets ``ERROR.START_REFUSED``, and its configuration is not
checked, so it never sets ``ERROR.CONFIG``. A restart with ``CTRL.MODE``
other than LBIST, or with ``SNAP_SELECT`` at or above ``SNAP_STATUS.COUNT``,
is refused with ``ERROR.CONFIG``, and START and RESTART written together run
a restart. A start with an invalid configuration is refused and sets
``ERROR.CONFIG``. The configuration is invalid with no active partition, a
``CHAIN_LEN`` of an active partition of 0 or above ``MAX_CHAIN_LEN``, a
``PATTERN_COUNT`` of 0 in LBIST or tester mode, an invalid capture program, a
``SHIFT_CFG.SHIFT_DIV`` or ``SHIFT_CFG.CHAN_MODE`` of 3, a ``WINDOW_MIN``
below ``W + 1`` in tester mode, a mode the build lacks, ``CTRL.COMPARE``
set in a mode other than stream (for a restart as well), or, in tester mode,
pins of an active partition that overlap those of another active partition
or lie past pin 15. Fields of inactive partitions are not checked. Every
check except the pin mapping is made in the cycle of
the ``CMD`` write. In tester mode the pin mapping is checked in the three
core cycles that follow it, with ``STATUS.BUSY`` high. A start refused by
that check sets ``ERROR.CONFIG`` before any clock is taken and leaves
``STATUS``, ``RESULT``, the fail log and the snapshot store as they were. An
abort cause seen at any of the three core edges that follow the access edge
of the start ends the session before the clocks are taken, with result
``INCOMPL``. The abort also wins over a refusal of the pin mapping, and
``ERROR.CONFIG`` is not set. Abort while idle has no effect. A session
can be aborted by software until its result is fixed: ``CMD.ABORT`` seen at
a core edge at which ``o_sm_done`` is still low (LBIST) or ``STATUS.BUSY``
is still high (stream and tester mode) ends it with result ``INCOMPL``, also
after the clocks have returned, and ``CMD.ABORT`` written later has no effect. START and
ABORT written together abort. When several abort causes arrive in one cycle, every one sets
its ``ERROR`` bit and ``STATUS.CAUSE`` takes the lowest code. ``STATUS``,
``RESULT`` and ``EVENT.DONE`` change in the cycle in which ``STATUS.BUSY``
falls, which for LBIST is after the grant has fallen.

``STATUS`` reports the session.

======= ============== ================================================
Bits    Field          Meaning
======= ============== ================================================
0       BUSY           Session or clear step in progress
1       CLOCKS         Partition clocks are taken
2       DONE           A session has ended since the last start
6:4     RESULT         Result of the last session (see `Results`_)
11:8    CAUSE          Abort cause of the last session (see `Abort`_)
======= ============== ================================================

``ERROR`` holds sticky error bits, cleared by writing one.

======= ================ ================================================
Bits    Field            Set by
======= ================ ================================================
0       PROTOCOL         Ingress protocol error
1       GRANT_REVOKED    Grant revoked during a run
2       GRANT_TIMEOUT    Grant timeout
3       RUN_TIMEOUT      Run watchdog
4       SW_ABORT         Software abort
5       FUNC_RESET       Functional-domain reset during a session
6       TAP_RESET        TAP reset during a tester session
7       CAPTURE_MISS     Capture missed a tester window
8       STRAY_DATA       Ingress beats outside a stream session
9       LOCKED_WRITE     Write to a locked register
10      FAIL_OVERFLOW    Fail record not stored
11      SNAP_OVERFLOW    Snapshot not stored
12      START_REFUSED    Start while busy or in functional mode
13      CONFIG           Start with an invalid configuration
14      TESTER_CLOCK     Tester clock stopped during a tester session
15      FUNC_CLOCK       Functional clock stopped during a hand-over, capture or return
======= ================ ================================================

For an ingress beat discarded outside a session, ``INGRESS_DROPPED`` counts
the beat from the first rising edge of ``i_core_clk`` after the edge that
transfers it, and ``STRAY_DATA`` reads set from the second. An APB read
returns the register as it was in its setup cycle. ``INGRESS_DROPPED`` and
``EGRESS_DISCARDED`` count from reset, and a start does not clear them.

``CAPTURE_STATS`` holds the length of the last capture window of the last
session in bits 15:0 and the longest window of that session in bits 31:16,
each counted in shift cycles without an advance between the last advance of
a load and the next advance. Both are cleared when a session starts.

``EVENT`` holds sticky events, cleared by writing one: bit 0 DONE (a session
ended), bit 1 FAIL (a fail record was written).

``IRQ_ENABLE`` bits 15:0 enable the ``ERROR`` bits and bits 17:16 the
``EVENT`` bits. ``o_irq`` is high while any enabled bit is set. It is
registered, so it changes one ``i_core_clk`` cycle after the ``ERROR``,
``EVENT`` or ``IRQ_ENABLE`` bit that causes the change.

``PART_ENABLE`` bits ``NUM_PARTITIONS-1:0`` select the active partitions.

``SHIFT_CFG`` sets the shift path.

======= ============== ================================================
Bits    Field          Meaning
======= ============== ================================================
1:0     SHIFT_DIV      0: core/2, 1: core/4, 2: core/8 (3 is invalid)
5:4     CHAN_MODE      0: 2, 1: 4, 2: 8 channels (3 is invalid)
10:8    LP_WEIGHT      Low-power fill weight ``w`` (LBIST)
21:16   WARMUP         ``W``, 0 to 63
======= ============== ================================================

``WINDOW_CFG`` sets the capture window.

======= ================ ================================================
Bits    Field            Meaning
======= ================ ================================================
2:0     SE_SETTLE_FALL   Cycles after scan enable falls
6:4     SE_SETTLE_RISE   Cycles after scan enable rises
13:8    WINDOW_MIN       Minimum window length (exact length in tester mode)
======= ================ ================================================

``CAPTURE_CFG`` holds the four slots, slot ``s`` in bits ``8s+7:8s``.

======= ============== ================================================
Bits    Field          Meaning
======= ============== ================================================
1:0     DOMAIN         Domain of the slot
3:2     PULSES         Pulse count minus one
4       ENABLE         Slot is used
======= ============== ================================================

``PATTERN_COUNT``, ``RELOAD_INTERVAL``, ``SNAPSHOT_INTERVAL``,
``GRANT_TIMEOUT``, ``RUN_WATCHDOG`` and ``PATTERN_INDEX`` are 32-bit values.
``RESULT`` bits 7:0 are set for partitions that passed the golden compare
(LBIST) or had no mismatch (compare session) and bits 15:8 for partitions
that failed it. It reads zero after any other session. ``PROTO_INFO`` holds the error code in
bits 3:0, the partition in bits 10:8 and the number of headers accepted
before the error in the session in bits 31:16. The partition is that of the header, and for
codes 7 and 9 found on an end-of-set packet it is the lowest active partition
that fails the check. ``CHAIN_LEN[p]`` bits 8:0 hold ``L_p``.
``STATIC_MASK[p]`` bit ``g`` masks group ``g``. ``SEED[e]``, ``GOLDEN[p]`` and
``MISR[p]`` are 64-bit values, low word first. ``MISR[p]`` reads the
signature captured when the clear step of the last session was acknowledged.
After an aborted session the value of ``MISR[p]`` is not specified.
``PROTO_INFO`` holds the last protocol error since reset. ``SNAP_SELECT``
uses bits 4:0 and ``FAIL_SELECT`` bits 5:0. ``SNAP_STATUS`` holds the
number of snapshots stored (0 to 32) in bits 5:0 and ``OVERFLOW`` in bit 8. A fail record at or above
``FAIL_COUNT`` reads zero.

A ``MASK_TABLE`` entry has four words: +0 pattern index, +4 partition in bits
2:0 and valid in bit 31, +8 group mask, +12 reserved. A ``CHECKPOINT``
entry has four words: +0 pattern index, +4 observation step in bits 7:0,
partition in bits 10:8 and valid in bit 31, +8 expected signature low, +12
expected signature high.

``WEIGHT_ENABLE`` bit ``e`` is the weight-enable bit of seed entry ``e``
(bits 15:0).

``WEIGHT[p]`` holds the 32 group codes of partition ``p`` in four words. Word
``w`` (at 0x600 + 16p + 4w) holds the code of group ``10w + i`` in bits
``3i+2:3i``, for ``i`` = 0 to 9 in words 0 to 2 and ``i`` = 0 and 1 in word 3.
Bits 31:30 of every word and bits 31:6 of word 3 are reserved. Fields of
groups that the build lacks (group ``NUM_CHAINS/16`` and above) read zero and
ignore writes, so a reserved code written to such a field is not stored and
does not refuse the write. The same holds for every field of the ``WEIGHT``
words of partitions that the build lacks.

``PIN_MAP`` bits ``4p+3:4p`` hold the first tester pin of partition ``p``.
Partition ``p`` uses scan-in pins and scan-out pins ``base`` to ``base+C-1``
for channels and folded outputs 0 to ``C-1``. ``DESKEW[i]`` holds a delay of 0
to 7 tester-clock cycles for each scan-in pin, pin ``8i+n`` in bits
``4n+2:4n``.

``SNAP_DATA`` shows snapshot ``SNAP_SELECT``. Its global part is at 0x400:
+0 pattern index ``k``, +4 seed-table pointer in bits 3:0, mask-table
pointer in bits 12:8 (16 when the table is used up) and, in bit ``16+p``, a
flag that partition ``p`` has used up the checkpoint table, +8 patterns left
to the next reload, +12 checkpoint pointer of partition ``p`` in bits
``4p+3:4p`` (the next entry that partition ``p`` examines). The part of partition ``p`` is
at 0x410 + 24p: +0 and +4 ring state, +8 toggle-control state in bits 15:0,
+12 and +16 MISR, +20 reserved.

``FAIL_DATA`` shows fail record ``FAIL_SELECT``: +0 partition in bits 2:0, kind
in bits 5:4 and observation step in bits 23:16, +4 pattern index, +8 and +12
observed signature (compare record: the difference in bits 7:0 of +8, and
zero above).

``CMP_STATUS[p]`` holds the compare result of partition ``p`` in four words:
+0 pattern of the first mismatch, +4 observation step of the first mismatch
in bits 7:0 and FOUND in bit 31, +8 mismatch count, +12 reserved. FOUND is
set when the partition had a mismatch, and the first two words read zero
otherwise. The words are written when the result of a compare session is
formed, and every accepted start or restart clears them, so they read zero after
every session other than a compare session that ended normally. They can be
read during the clear step, and an abort that ends the session while the
clear step runs (see ``CMD``) clears them again when ``STATUS.BUSY`` falls.

Stimulus and response bandwidth
===============================

At 240 MHz shift with eight partitions of 8 channels and 256-cell chains the
stream carries 15.36 Gbit/s each way. The 64-bit ingress at 480 MHz carries
30.72 Gbit/s, so the ingress uses about 53% of its beats including headers,
mask words and warm-up, within the 60% that the DMA offers, and the egress
about 50%.

.. include:: gen/tables.rst
