======================
Partition Slice Design
======================

.. sectnum::

Structure
=========

Each partition has one slice, ``wjr_partition_slice``. It holds the
decompressor, the compactor, the MISR, the signature compare and the
expected-response compare of that partition. Every register of the slice is clocked by ``clk_shift`` and reset
by the synchronous shift-domain reset, and the slice contains no RAM, clock
gate or synchronizer. The control inputs are meant to come from registers of
the sequencer, and the slice adds no cycle of its own between a control input
and the register it acts on.

The slice is built from the modules in the table below.

======================= =================== ====================================================
Module                  Parent              Function
======================= =================== ====================================================
``wjr_partition_slice`` top level of slice  Seed salting, expected-response compare, wiring
``wjr_decompressor``    partition slice     Ring generator, toggle control and phase shifter
``wjr_ring_gen``        decompressor        64-stage ring with feedback taps and injectors
``wjr_toggle_ctl``      decompressor        16-bit toggle-control LFSR and ring hold decision
``wjr_phase_shifter``   decompressor        XOR of three ring stages per chain
``wjr_weight_fill``     partition slice     Weight networks, group select, scan-in selection
``wjr_compactor``       partition slice     Scan-out register, group masks, XOR trees, fold
``wjr_misr``            partition slice     64-bit Galois MISR
``wjr_sig_compare``     partition slice     Registered 64-bit compare
======================= =================== ====================================================

The modules take their constants from ``wjr_lbist_tables_pkg``, which
``scripts/gen_tables.py`` generates together with the constant tables of the
Interface Specification. ``rtl/slice.f`` lists the slice with both packages.

Parameters
----------

The slice has the parameters below.

=================== ======= ====================================================
Parameter           Default Meaning
=================== ======= ====================================================
``NUM_CHAINS``      512     Chains of the partition, a multiple of 128, at most 512
``PARTITION_INDEX`` 0       Partition number ``p``, selects ``PART_SALT[p]``
=================== ======= ====================================================

Decompressor
============

Ring generator
--------------

The ring register updates in the order of priority below. Every event acts on
the edge that samples it, so the new state is visible on ``o_ring_state`` and
on ``o_scan_in`` in the next cycle.

================== ====================================================
Input              Ring update
================== ====================================================
``i_ring_clear``   All stages to zero
``i_state_load``   ``i_ring_state_in``
``i_seed_load``    ``(i_seed_entry ^ PART_SALT[p]) | 1``
``i_ring_advance`` One step, or no change when the fill holds the ring
none               No change
================== ====================================================

A step shifts every stage to the next, XORs the source stage of each feedback
tap into its destination, and with ``i_inject`` high XORs channel ``k`` into
the injector stage of channel ``k`` for the channel mode. The generator places
no tap destination on an injector stage, so every stage input is at most a
three-input XOR ahead of the load multiplexer. The reserved channel mode value
3 injects and folds as 2 channels, and an assertion flags it while
``i_inject`` is high.

Toggle control
--------------

The toggle-control LFSR is loaded by ``i_state_load`` (from
``i_toggle_state_in``) ahead of ``i_seed_load`` (from
``(i_seed_entry[63:48] ^ PART_SALT[p][63:48]) | 1``). ``i_ring_clear`` leaves
it unchanged. The fill is enabled when ``i_lp_weight`` is nonzero and
``i_inject`` is low. On every ring advance with the fill enabled the LFSR
steps, and the ring holds when ``t[2:0] < i_lp_weight`` for the state ``t``
before the step. Because every advance of compression mode injects, the fill
has no effect there even if the weight input is not zeroed outside LBIST.

Phase shifter
-------------

``o_scan_in[c]`` is the XOR of the three ring stages in row ``c`` of the
phase-shifter table, taken straight from the ring flops. Each ring stage
drives 23 to 25 of the 512 XOR gates, and exactly 6 in a 128-chain build,
because the generator balances the stage use within every block of 128 rows.

Weighted fill
=============

``wjr_weight_fill`` sits between the phase shifter and ``o_scan_in``. It forms
two more bits for every chain from the registered ring state, ``b`` from row
``x`` of ``WEIGHT_B_TAPS`` and ``c`` from row ``x`` of ``WEIGHT_C_TAPS``, each
the XOR of three ring stages like the phase-shifter bit ``a``. The scan-in bit
of chain ``x`` is then chosen by the select of its group ``x/16``.

Group select
------------

Every group has a 4-bit select register, reset to zero. On every edge it takes
the decode of ``i_weight_on`` and the group's code in ``i_weight_code``, as
shown in the table below. With ``i_weight_on`` low every select is zero.

======================== ============== ===============
Code                     Select bit     Scan-in bit
======================== ============== ===============
``WEIGHT_HALF``          none           ``a``
``WEIGHT_QUARTER``       ``SEL_AND_B``  ``a & b``
``WEIGHT_THREE_QUARTER`` ``SEL_OR_B``   ``a | b``
``WEIGHT_EIGHTH``        ``SEL_AND_BC`` ``a & b & c``
``WEIGHT_SEVEN_EIGHTH``  ``SEL_OR_BC``  ``a | b | c``
5 to 7                   none           ``a``
======================== ============== ===============

The register file never stores codes 5 to 7, so their decode to plain fill is
never used. Because the select is registered, the core must hold
``i_weight_on`` and ``i_weight_code`` for one cycle before every ring advance.
The core derives ``i_weight_on`` from LBIST mode and the ``WEIGHT_ENABLE`` bit
of the seed pointer.

Selection
---------

Four terms of each group are decoded from its select flops, as listed in the
table below.

=========== =================================
Term        Value
=========== =================================
``keep_a``  ``!(SEL_AND_B | SEL_AND_BC)``
``keep_ab`` ``!SEL_AND_BC``
``pass_b``  ``SEL_OR_B | SEL_OR_BC``
``pass_c``  ``SEL_OR_BC``
=========== =================================

Each chain then computes

``o_scan_in = a & b & c | a & b & keep_ab | a & keep_a | b & pass_b | c & pass_c``

which gives ``a`` for an all-zero select and the bit of the code for each
one-hot select. The group terms settle from flops well before the ring bits
arrive, so the path from a ring flop to the scan-in
port is two XOR levels for ``a``, ``b`` and ``c`` and one AND-OR level,
against two XOR levels for plain fill, in the 4.17 ns period of the 240 MHz
shift clock. No flop is added to the path, so the scan-in bits keep their
timing relative to the ring advance. The path has not been timed with the
weight networks in place. Low-power fill needs no change, because a held ring holds
``a``, ``b`` and ``c`` and the weighted bit repeats with them.

Size
----

The resources of ``wjr_weight_fill`` are estimated in the table below from its
gate count. They are not taken from a synthesis run.

====================================== ========== ==========
Item                                   512 chains 128 chains
====================================== ========== ==========
Two-input XOR gates of ``b`` and ``c`` 2,048      512
Selection gates, about 3 a chain       1,536      384
Select flops, 4 a group                128        32
Total cells, about                     3,700      930
====================================== ========== ==========

Each ring stage drives 71 to 73 of the 4,608 XOR inputs of the three networks
at 512 chains, against 23 to 25 for the phase shifter alone, because the
generator balances the stage use of every network within each block of 128
rows. Each select flop drives the gates of 16 chains.

Table separation
----------------

``scripts/gen_tables.py`` draws the two weight tables after every other table
from the same fixed random source, so the ring, injector, phase-shifter, MISR,
toggle and salt tables are unchanged by them. A row is taken only if its
function and each of its delays by 1 to 255 ring steps differ from every
function already placed and each of their delays. In its check mode the
generator repeats this test on the three tables of the committed package: all
1,536 functions and their delays of 0 to 255 steps must be distinct 64-bit
vectors, and the first offending pairs are named on failure. Since every row
has three distinct stages, ``a``, ``b`` and ``c`` of one chain are always
linearly independent, which the probabilities 1/8 and 7/8 require.

Compactor
=========

The scan-out register takes ``i_scan_out`` on every ``i_obs_capture`` and
resets to zero. Group ``g`` covers chains ``16g`` to ``16g+15`` and is masked
by ``i_static_mask[g]``, ``i_pattern_mask[g]`` or ``i_mask_all``. Output
``j`` is the XOR of the unmasked registered bits of chains ``c`` with
``c mod 8 = j``. Each output is a balanced tree of 64 inputs for 512 chains
(16 for 128 chains). The path from the scan-out register through the mask
gate, six XOR levels and the MISR injection XOR to the MISR flop is a
single-cycle path of the shift domain. ``o_compact`` and ``o_fold`` are
combinational from the scan-out register and the mask inputs.

The folded output is given in the table below.

========== ==========================================
Mode       ``o_fold``
========== ==========================================
8 channels ``o8``
4 channels ``{4'b0, o8[3:0] ^ o8[7:4]}``
2 channels ``{6'b0, o4[1:0] ^ o4[3:2]}``
========== ==========================================

MISR and compare
================

The MISR follows the Galois step of the Interface Specification with the
eight compactor outputs ``o_compact`` as input. It updates in the order
``i_misr_clear``, ``i_misr_load``, ``i_misr_absorb``, and holds otherwise.

``wjr_sig_compare`` registers ``o_misr == i_expected`` and ``o_misr`` on the
edge that samples ``i_compare_strobe``. ``o_compare_valid`` is high for the
one cycle after each strobe, and ``o_compare_match`` and
``o_compare_signature`` hold their values until the next strobe. The 64-bit
equality is an XOR and a six-level AND tree between two flops, which fits the
4.17 ns period of the 240 MHz shift clock, so it is not pipelined further.

Expected-response compare
=========================

In a compare session the sequencer raises ``i_cmp_en`` in exactly the
observation steps that the MISR absorbs, with the expected bits of that step
on ``i_cmp_expected``. In that cycle the slice forms the difference of the
folded outputs and the expected bits, keeps bits ``C-1:0`` and clears the
bits above, and registers it as ``o_cmp_diff`` with ``o_cmp_valid`` one
cycle later. Bits of ``i_cmp_expected`` above ``C`` are ignored. Channel-mode
encoding 3 folds like 2 channels and compares 2 bits.

The difference takes the same compactor path as the MISR input and ends in
its own register, with one fold level, an XOR and an AND added after the XOR
trees. It is a single-cycle path of the shift domain like the MISR input,
and the collector takes the registered difference in the next cycle. Both
registers are loaded in every cycle, with zero when ``i_cmp_en`` is low, so
they are empty one cycle after the last observation step. The clear step
issues no observation step and therefore needs no clear input in the slice.

Ports
=====

Partition slice
---------------

``wjr_partition_slice`` has the ports below. ``G`` is ``NUM_CHAINS/16``.

======================= === ============== ===================================================
Port                    Dir Width          Description
======================= === ============== ===================================================
``i_clk``               in  1              Shift clock
``i_rst_n``             in  1              Shift-domain reset, active low, synchronous
``i_ring_clear``        in  1              Clear the ring
``i_state_load``        in  1              Load ring and toggle-control LFSR from a snapshot
``i_ring_state_in``     in  64             Ring state to load
``i_toggle_state_in``   in  16             Toggle-control state to load
``i_seed_load``         in  1              Load ring and toggle-control LFSR from a seed
``i_seed_entry``        in  64             Seed-table entry, salted inside the slice
``i_ring_advance``      in  1              Ring advance of this partition
``i_inject``            in  1              Inject the channel bits on this advance
``i_chan_mode``         in  2              Channel mode (``chan_mode_e``)
``i_channel``           in  8              Channel bits, bits ``C-1:0`` used
``i_lp_weight``         in  3              Low-power fill weight
``i_weight_on``         in  1              The current pattern is weighted
``i_weight_code``       in  3 x ``G``      Weight code of each group (``weight_code_e``)
``o_scan_in``           out ``NUM_CHAINS`` Scan-in bit of each chain
``o_ring_state``        out 64             Ring state, for snapshots
``o_toggle_state``      out 16             Toggle-control state, for snapshots
``i_obs_capture``       in  1              Capture the scan-out bits
``i_scan_out``          in  ``NUM_CHAINS`` Scan-out bit of each chain
``i_static_mask``       in  ``G``          Static group mask
``i_pattern_mask``      in  ``G``          Pattern group mask of the response in unload
``i_mask_all``          in  1              Mask every group
``o_compact``           out 8              Compactor outputs ``o8``
``o_fold``              out 8              Response bits folded to ``C`` outputs
``i_misr_clear``        in  1              Clear the MISR
``i_misr_load``         in  1              Load the MISR
``i_misr_value``        in  64             MISR value to load
``i_misr_absorb``       in  1              Absorb ``o_compact`` (observation step)
``o_misr``              out 64             MISR state
``i_compare_strobe``    in  1              Compare ``o_misr`` with ``i_expected``
``i_expected``          in  64             Expected signature
``o_compare_valid``     out 1              Compare result valid
``o_compare_match``     out 1              Signature matched at the strobe
``o_compare_signature`` out 64             Signature at the strobe
``i_cmp_en``            in  1              Compare the folded outputs in this observation step
``i_cmp_expected``      in  8              Expected bits, bits ``C-1:0`` used
``o_cmp_valid``         out 1              Difference valid, one cycle after ``i_cmp_en``
``o_cmp_diff``          out 8              Folded outputs XOR expected, zero above ``C``
======================= === ============== ===================================================

Decompressor
------------

``wjr_decompressor`` has the ports below. The seeds arrive already salted.

===================== === ============== ============================================
Port                  Dir Width          Description
===================== === ============== ============================================
``i_clk``             in  1              Shift clock
``i_rst_n``           in  1              Reset, active low, synchronous
``i_ring_clear``      in  1              Clear the ring
``i_state_load``      in  1              Load both registers from a snapshot
``i_ring_state_in``   in  64             Ring state to load
``i_toggle_state_in`` in  16             Toggle-control state to load
``i_seed_load``       in  1              Load both registers from the seeds
``i_seed``            in  64             Ring seed
``i_toggle_seed``     in  16             Toggle-control seed
``i_ring_advance``    in  1              Ring advance
``i_inject``          in  1              Inject the channel bits
``i_chan_mode``       in  2              Channel mode
``i_channel``         in  8              Channel bits
``i_lp_weight``       in  3              Low-power fill weight
``o_scan_in``         out ``NUM_CHAINS`` Scan-in bit of each chain
``o_ring_state``      out 64             Ring state
``o_toggle_state``    out 16             Toggle-control state
===================== === ============== ============================================

Ring generator
--------------

``wjr_ring_gen`` has the ports below.

================ === ===== ============================================
Port             Dir Width Description
================ === ===== ============================================
``i_clk``        in  1     Shift clock
``i_rst_n``      in  1     Reset, active low, synchronous
``i_ring_clear`` in  1     Clear the ring
``i_state_load`` in  1     Load ``i_state``
``i_state``      in  64    Ring state to load
``i_seed_load``  in  1     Load ``i_seed``
``i_seed``       in  64    Ring seed
``i_advance``    in  1     Ring advance
``i_hold``       in  1     Hold instead of stepping on this advance
``i_inject``     in  1     Inject the channel bits
``i_chan_mode``  in  2     Channel mode
``i_channel``    in  8     Channel bits
``o_ring_state`` out 64    Ring state
================ === ===== ============================================

Toggle control
--------------

``wjr_toggle_ctl`` has the ports below.

================== === ===== ============================================
Port               Dir Width Description
================== === ===== ============================================
``i_clk``          in  1     Shift clock
``i_rst_n``        in  1     Reset, active low, synchronous
``i_state_load``   in  1     Load ``i_state``
``i_state``        in  16    Toggle-control state to load
``i_seed_load``    in  1     Load ``i_seed``
``i_seed``         in  16    Toggle-control seed
``i_advance``      in  1     Ring advance
``i_inject``       in  1     Advance injects, fill disabled
``i_lp_weight``    in  3     Low-power fill weight
``o_hold``         out 1     Ring holds on an advance in this cycle
``o_toggle_state`` out 16    Toggle-control state
================== === ===== ============================================

Phase shifter
-------------

``wjr_phase_shifter`` has the ports below and no clock.

================ === ============== ============================
Port             Dir Width          Description
================ === ============== ============================
``i_ring_state`` in  64             Registered ring state
``o_scan_in``    out ``NUM_CHAINS`` Scan-in bit of each chain
================ === ============== ============================

Weighted fill
-------------

``wjr_weight_fill`` has the ports below.

=================== === ============== ============================================
Port                Dir Width          Description
=================== === ============== ============================================
``i_clk``           in  1              Shift clock
``i_rst_n``         in  1              Reset, active low, synchronous
``i_ring_state``    in  64             Registered ring state
``i_plain_scan_in`` in  ``NUM_CHAINS`` Phase-shifter bit ``a`` of each chain
``i_weight_on``     in  1              The current pattern is weighted
``i_weight_code``   in  3 x ``G``      Weight code of each group
``o_scan_in``       out ``NUM_CHAINS`` Scan-in bit of each chain
=================== === ============== ============================================

Compactor
---------

``wjr_compactor`` has the ports below.

================== === ============== =========================================
Port               Dir Width          Description
================== === ============== =========================================
``i_clk``          in  1              Shift clock
``i_rst_n``        in  1              Reset, active low, synchronous
``i_obs_capture``  in  1              Capture the scan-out bits
``i_scan_out``     in  ``NUM_CHAINS`` Scan-out bit of each chain
``i_static_mask``  in  ``G``          Static group mask
``i_pattern_mask`` in  ``G``          Pattern group mask
``i_mask_all``     in  1              Mask every group
``i_chan_mode``    in  2              Channel mode, selects the fold
``o_compact``      out 8              Compactor outputs ``o8``
``o_fold``         out 8              Folded outputs
================== === ============== =========================================

MISR
----

``wjr_misr`` has the ports below.

================ === ===== ==================================
Port             Dir Width Description
================ === ===== ==================================
``i_clk``        in  1     Shift clock
``i_rst_n``      in  1     Reset, active low, synchronous
``i_clear``      in  1     Clear
``i_load``       in  1     Load ``i_load_value``
``i_load_value`` in  64    Value to load
``i_absorb``     in  1     Absorb ``i_data``
``i_data``       in  8     Compactor outputs
``o_signature``  out 64    MISR state
================ === ===== ==================================

Signature compare
-----------------

``wjr_sig_compare`` has the ports below.

=============== === ===== ==========================================
Port            Dir Width Description
=============== === ===== ==========================================
``i_clk``       in  1     Shift clock
``i_rst_n``     in  1     Reset, active low, synchronous
``i_strobe``    in  1     Compare in this cycle
``i_signature`` in  64    MISR state
``i_expected``  in  64    Expected signature
``o_valid``     out 1     Result valid, one cycle after the strobe
``o_match``     out 1     Signature matched, held to the next strobe
``o_signature`` out 64    Signature at the strobe, held likewise
=============== === ===== ==========================================

Verification
============

``make test-slice`` runs four steps. The table generator is run in its check
mode, which repeats every table check and fails if a committed output
differs from what it generates. Verilator ``-Wall`` and slang lint the slice
at 512 and 128 chains. The smoke testbench ``wjr_slice_tb`` then runs at 512
and at 128 chains from a fixed seed.

The testbench checks the compactor outputs against a loop over the chains,
the folded outputs, and the MISR against a polynomial division of everything
absorbed since the last clear or load. It checks the compare result and its
hold, a reset in mid-traffic, and in the decompressor the seed salting, the
load priority, the injector stages of every channel mode, the linearity of a
step, the phase-shifter rows, and the hold decision and rate of the
low-power fill. The ring step itself is only checked for linearity here,
because the reference check of the decompressor against the constant tables
belongs to the decompressor unit test.

The weighted-fill checks compile the reference model ``wjr_ref_pkg`` into the
testbench and compare ``o_scan_in`` in every cycle with its ``weight_shift``
of a ring state that the testbench steps with the model's own functions from
the seed. Each of the five codes is placed in every group position, with
``i_weight_on`` low and high and with low-power fill off and at weight 6, and
held advances must repeat the weighted bits. A longer run measures the share
of ones under each code, which must lie within 0.02 of the code's probability.
The checks end with a reset while weighted fill is enabled and a state load in
the first cycle after it.

The expected-response compare is checked in whole unloads at 2, 4 and 8
channels, with random group masks, a difference on the first and the last
step only, and random bits above ``C`` in the expected bits. The expected
bits come from the testbench's own compactor and fold functions. After each
unload a cycle without ``i_cmp_en`` must leave both compare registers empty,
as the clear step does. In the random traffic every absorbing cycle may also
compare, against the folded model with a random error, and the reset in
mid-traffic must empty the compare registers.

The slice asserts its input contract in ``a_weight_select_settled`` (the
select registers equal the decode of the present inputs on every ring
advance), ``a_no_weight_with_channels`` (``i_weight_on`` is low on every
advance that injects) and ``a_cmp_on_absorb`` (``i_cmp_en`` only with
``i_misr_absorb``). Further assertions check that ``o_cmp_valid`` follows
``i_cmp_en`` by one cycle, that both compare registers are empty after a
cycle without it, and that the difference is zero above ``C``. ``wjr_weight_fill`` asserts that each group select is
one-hot or zero and that ``o_scan_in`` equals the phase-shifter output in
every cycle after one with ``i_weight_on`` low.

Several inputs of the slice come from core registers (``i_weight_on``,
``i_weight_code``, ``i_lp_weight``, ``i_seed_entry``, ``i_expected``,
``i_chan_mode`` and ``i_static_mask``), and ``clk_shift`` is itself a flop
of the core clock. A register that changes at a core edge raising
``clk_shift`` can therefore reach the slice flops at that edge or one edge
later. Every assertion that compares a slice register with such an input one
edge back takes the input through its own flop on ``clk_shift``, so it sees
the value that the design took under either order. A core reset clears these
registers while the slice still advances until its own reset arrives, within
three shift edges. ``a_weight_select_settled`` therefore reports a difference
four shift edges after the advance, and drops it when the shift reset comes
first. ``make test-slice-race`` drives the slice from a divided clock with
such register changes and core resets at every phase, at ratios 2, 4 and 8.
