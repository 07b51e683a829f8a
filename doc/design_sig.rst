=====================
Signature Unit Design
=====================

.. sectnum::

Structure
=========

The signature unit ``wjr_sig`` keeps the snapshots and compares the
checkpoints of every partition. Its shift-domain side samples the slices and
the sequencer, and its core-domain side serves the ``SNAP_DATA`` window and
loads a snapshot for a restart. The fail collector ``wjr_fail_collect`` takes
the checkpoint and golden mismatches into the core domain. The modules are
listed in the table below.

======================== ========= ============================================================
Module                   Domain    Function
======================== ========= ============================================================
``wjr_sig``              both      Unit top, snapshot RAMs, checkpoint table views and fetch
                                   port, clear and event synchronizers
``wjr_snap_write``       shift     Snapshot sampling, slot pointer, RAM writes
``wjr_snap_read``        core      Count and overflow, ``SNAP_DATA`` window, restart load
``wjr_ckpt_walk``        shift     Checkpoint pointer and compare of one partition
``wjr_fail_collect``     both      Fail record slots and the dual-clock record FIFO
``wjr_fail_group_queue`` shift     Slot groups of one record kind in arrival order
``wjr_sig_pkg``          (package) Slot count, RAM layout, global part type
======================== ========= ============================================================

Snapshots
=========

Snapshot writes
---------------

Each partition has a 128 x 64 RAM (a macro in the ASAP7 build), written on
``clk_shift`` and read on the core clock. Slot ``n`` uses words ``4n`` to
``4n+3``: ring, toggle-control state, MISR and one unused word. The global
parts of all 32 slots sit in one 32 x 121 RAM wrapper instance, which is
built from flops because it is under 4,096 bits.

``wjr_snap_write`` takes a snapshot in three writes, so that the shift never
waits. In the cycle of ``i_snap_start`` the ring word is written straight
from the slice, and the toggle-control state and the global fields are
registered. The toggle word is written in the next cycle. In the cycle of
``i_snap_misr`` the MISR word of every active partition and the global word,
with the checkpoint pointers of that cycle, are written together, and the
stored toggle is flipped. The sequencer spaces the events so that no two
writes meet, and an assertion checks it. A full store drops the snapshot and
flips the dropped toggle instead. ``i_clear`` (synchronized) and the session
start abandon an open snapshot, which is then never counted.

Count and read window
---------------------

``wjr_snap_read`` counts the stored toggles into ``SNAP_STATUS.COUNT`` and
sets ``OVERFLOW`` on a dropped toggle, which it also passes on as the one-cycle
``o_snap_overflow``. Both are cleared at the rise of ``i_run``. Snapshots are
at least one pattern apart, so the toggles never change faster than their
synchronizers. A window read decodes the word address in the cycle of
``i_snap_rd_en``, reads all RAMs at slot ``SNAP_SELECT``, and selects the
32-bit word in the next cycle. A slot at or above the count, and a partition
that is not active in the global part of the slot, read zero.

Restart load
------------

When ``i_restart`` rises, the loader reads the ring, toggle and MISR words and
the global part of slot ``SNAP_SELECT`` into holding registers. The words of
a partition that was not active in the snapshot are loaded as zero.
``o_restart_ready`` is high once all three words are captured, and session
control holds the run until then. The holding registers stay static for the
whole session, so they reach the slices, the sequencer and the checkpoint
walks in the shift domain as static values, like the locked configuration.

The loader shares the RAM read port with the window. It reads in every cycle
without a window read, and also in a cycle whose window read repeats the
address and slot of the window read in the cycle before. That read is then
answered from a 32-bit copy of the word returned one cycle earlier, so the
register file sees the same word in the same cycle. The register file holds
the address of a window transfer through its setup and both access cycles,
so back-to-back transfers leave the loader two cycles of every three. A TAP
read that takes the setup cycle of an APB transfer costs one more cycle. The
cycles from the rise of ``i_restart`` to ``o_restart_ready`` are given in the
table below, and an assertion checks the last row.

=================================================== ======
Window reads during the load                        Cycles
=================================================== ======
None                                                5
Back-to-back APB transfers, worst alignment         7
Back-to-back APB transfers with one TAP read        8
=================================================== ======

Checkpoints
===========

Table views
-----------

The walks never read the checkpoint table by their pointers. ``wjr_sig``
turns the static table into three 16-bit views that all walks share:

* ``own``, registered: the entry lies before the first invalid one and its
  step is below the chain length of its partition. Each walk takes the bits
  whose partition field names it.
* ``here``: the entry's pattern equals ``i_unload_index`` and its step equals
  ``i_obs_step``.
* ``behind``: the entry's pattern is below ``i_unload_index``.

A walk selects single bits of these views by its pointer, so its decisions
cost a 16-to-1 multiplexer of one bit each. The expected signature, the only
wide field that a walk needs, comes through one shared fetch port described
below. The pattern and step of a compared entry are the unload index and
step of its hit, which the walk registers.

Walk
----

The pointer of ``wjr_ckpt_walk`` rests on the next own entry, found by a
priority encoder over ``own`` above the pointer, so the value that a snapshot
stores does not depend on how far a walk has progressed. A hit needs an
absorb of the partition and the ``here`` bit of the pointer. The pointer
moves in the hit cycle, and the compare runs one cycle later against the
MISR, which then holds the absorbed step. The result, the registered pattern
and step and the MISR are shown one cycle after the compare, two cycles after
the hit. An entry whose ``behind`` bit is set, or that is not own, is passed
without a compare, one per cycle.

Expected signature fetch
------------------------

Each walk holds the expected signature of one entry and the index it was
fetched for. The entry it asks for is its landing entry: the lowest own entry
at or above the pointer whose ``behind`` bit is clear, which is where the
pointer stops after a run of skips. Between sessions it asks for the entry it
will start on: the first own entry, or the restart pointer once
``i_restart`` is high. ``wjr_sig`` reads the table once per shift cycle at the
index asked for by the walk whose turn it is, and the turns go round the
partitions in order. The register is rewritten on every turn, so a change of
the table between sessions reaches it within ``NUM_PARTITIONS`` cycles.

A hit entry is always the landing entry, because its pattern is the one
being unloaded. After a compare the next landing entry is known in the next
cycle and fetched at most ``NUM_PARTITIONS`` cycles later, which is less than
the 16 observation steps that the specification puts between two compares of
one partition, also when skipped entries lie between them. Between sessions
the start entry is fetched while the configuration is static, and the first
observation step of a session comes after a whole load and a capture window.
An assertion checks that every hit finds its expected signature fetched.

Fail Collector
==============

``wjr_fail_collect`` has one checkpoint slot and one golden slot per
partition. The slots filled in one cycle form a group, and a small queue of
16 groups keeps them in arrival order. The records of the group at the head
move to the output register lowest slot first, one per shift cycle, so
records keep the order of their compares. Checkpoint slots come before golden
slots, and the golden compare comes after the last checkpoint compare, so
the golden records of a run follow all its checkpoint records. A golden
record takes ``PATTERN_COUNT - 1``, ``L_p - 1`` and the held MISR when it
leaves its slot. A checkpoint mismatch of a partition whose slot is still taken
is dropped and counted as lost, as the Session Control Design states for the
fail path. Checkpoints that keep the spacing of the Interface Specification,
section Checkpoints, never find the slot taken. Every group holds at least one
pending slot, so the group queue cannot overflow, which an assertion checks.

Compare records have one slot per partition and a second group queue with
one entry per partition. The difference of observation step ``i`` reaches
the collector one shift cycle after the sequencer shows ``i`` and its unload
index, so both pass through one register, and a compare slot
takes the partition, the delayed index and step, and the 8-bit difference.
Compare records of one shift cycle therefore leave lowest partition first,
and those of later cycles after them. The output register takes a
checkpoint or golden record whenever one waits and a compare record
otherwise, so a partition that mismatches on every step cannot delay the
checkpoint records. The specification leaves the order of a compare record
and a checkpoint record free. A compare mismatch of a partition whose compare
slot is still taken is dropped and counted as lost.

Both group queues are instances of ``wjr_fail_group_queue``, whose ports are
listed in the table below. ``S`` is the slot count and ``D`` the queue depth,
which must be a power of two. For checkpoint and golden records both are
twice ``NUM_PARTITIONS``. For compare records ``S`` is ``NUM_PARTITIONS`` and
``D`` is that count rounded up to a power of two.

=============== === ========= ======================================================
Port            Dir Width     Description
=============== === ========= ======================================================
``i_arrive``    in  S         Slots filled in this cycle, which form one group
``i_taken``     in  1         The selected slot moves to the output register
``o_valid``     out 1         The group at the head has a slot left
``o_select``    out log2(S)   Lowest slot left in the group at the head
``o_empty``     out 1         No group is held, at the head or behind it
=============== === ========= ======================================================

When no group waits, a group that arrives while the head group is empty, or
in the cycle its last slot is taken, becomes the head group at once.
Otherwise it waits in the queue. The assertions of the module check that no group is pushed into a
full queue, that a slot is taken only while one is selected, that the
selected slot is the lowest one of the head group, and that no slot arrives
while it is still held. The collector checks that the queue holds exactly
its pending slots.

Ports
=====

``wjr_sig`` has the ports below. ``P`` is ``NUM_PARTITIONS``.

========================== === ========= ====== ===============================================
Port                       Dir Width     Domain Description
========================== === ========= ====== ===============================================
``i_clk``, ``i_rst_n``     in  1         shift  ``clk_shift`` and its reset
``i_core_clk``             in  1         core   Core clock
``i_core_rst_n``           in  1         core   Core reset
``i_part_en``              in  P         static ``PART_ENABLE``
``i_chain_len``            in  P x 9     static ``CHAIN_LEN``
``i_snap_select``          in  5         static ``SNAP_SELECT``
``i_checkpoint``           in  16 entry  static Checkpoint table
``i_run``                  in  1         core   Run request seen by the sequencer
``i_restart``              in  1         core   The session is a restart
``i_clear``                in  1         core   Clear step
``o_restart_ready``        out 1         core   Restart snapshot loaded, or no restart
``o_snap_count``           out 6         core   Snapshots stored
``i_misr_clear``           in  1         shift  Session start (new run)
``i_state_load``           in  1         shift  Session start (restart)
``i_snap_start``           in  1         shift  First advance of a snapshot load
``i_snap_misr``            in  1         shift  MISR sample point of that snapshot
``i_pattern_index``        in  32        shift  Pattern being loaded
``i_seed_ptr``             in  4         shift  Seed-table pointer
``i_reload_left``          in  32        shift  Patterns left to the next reload
``i_mask_ptr``             in  5         shift  Mask-table pointer
``i_unload_index``         in  32        shift  Pattern whose response is unloaded
``i_obs_step``             in  8         shift  Observation step of the absorb
``i_misr_absorb``          in  P         shift  Absorb of each MISR
``i_ring_state``           in  P x 64    shift  Ring state of each slice
``i_toggle_state``         in  P x 16    shift  Toggle-control state of each slice
``i_misr``                 in  P x 64    shift  MISR of each slice
``o_restart_*``            out           core   Loaded snapshot for sequencer and slices
``o_ckpt_valid``           out P         shift  Checkpoint compared
``o_ckpt_match``           out P         shift  Checkpoint matched
``o_ckpt_pattern``         out P x 32    shift  Pattern of the compared entry
``o_ckpt_step``            out P x 8     shift  Step of the compared entry
``o_ckpt_signature``       out P x 64    shift  MISR after the step
``i_snap_rd_en``           in  1         core   Window read
``i_snap_rd_addr``         in  6         core   Window word address
``o_snap_rd_data``         out 32        core   Word, one cycle after the read
``o_snap_status``          out 32        core   ``SNAP_STATUS``
``o_snap_overflow``        out 1         core   Snapshot dropped
========================== === ========= ====== ===============================================

``o_ckpt_match``, ``o_ckpt_pattern``, ``o_ckpt_step`` and
``o_ckpt_signature`` are registers that hold the last compare until the next
one.

Verification
============

``make test-sig`` lints ``wjr_sig`` and ``wjr_fail_collect`` at 8 and 2
partitions, runs ``wjr_sig_tb`` with two seeds, and runs
``wjr_fail_collect_tb`` with the same seeds. The testbench stands in for the sequencer and
the slices, with random ring and toggle states in every cycle and a MISR
stand-in that depends only on the step it absorbed, and drives the core side
with the register-file read timing. A model written from the Snapshots and
Checkpoints sections of the Interface Specification predicts every snapshot
word, every checkpoint compare and every fail record. It steps each
partition's walk once per shift cycle, so the pointers that snapshots store
are checked exactly, also in a run of skips.

Each round runs the sessions in the table below. The selected slot is read
at random times during each session and every word of every slot after it.

======================= ==========================================================
Session                 What it exercises
======================= ==========================================================
Overflow run            More snapshots than slots, random table with out-of-order
                        entries and entries past the chain end
Original run            Snapshots every 2 to 4 patterns, the origin of the restart
Restart                 Restart from one of its snapshots under back-to-back
                        window reads, once at the worst alignment with a TAP read
Cut short               A session that ends inside a snapshot load
Checkpoint burst        All partitions mismatch in two waves, half of them on one
                        step and the rest one step apart, so the fail collector
                        queues more than two groups
Entries behind          One partition compares near the end of an unload and then
                        meets runs of entries whose patterns are already behind,
                        each followed by an entry 16 to 19 steps after the compare
======================= ==========================================================

During the restart every window read is checked one cycle after it, and the
cycles from the rise of ``i_restart`` to ``o_restart_ready`` must stay within
8. The testbench checks the restart values, that the restarted snapshots
repeat the MISR words and checkpoint pointers of the original run (a pointer
that the original run sampled on an entry being skipped is left out), and
that the fail records of each partition arrive in order with the golden
records last. Checkpoint tables put two active partitions on one step, both
mismatching, so several records are queued in one cycle. A reset in the
middle of a session is followed by a window read in the first access after
the reset. The run fails unless it has seen more than two queued groups at
once, behind skips, a snapshot pointer sampled in a run of skips, a window
read met by the restart load and a restart at the worst alignment.

``wjr_fail_collect_tb`` holds the collector and the fail log, with the shift
and core clocks at 100 MHz and about 238 MHz. It stands in for the sequencer,
which shows each observation step one cycle ahead of the slices' registered
difference, and for the checkpoint compare. A model written from the Fail
log and Expected-response compare sections of the Interface Specification
lists every mismatch in the order of its compares and keeps each partition's
first mismatch and count. A monitor takes every record between the collector
and the log, and the log sink stalls at random in half of the sessions, which
fills the record FIFO. Each round runs the sessions in the table below.

======================= ==========================================================
Session                 What it exercises
======================= ==========================================================
Sparse                  At most one compare mismatch per cycle, each partition
                        8 cycles apart: no record may be lost
Burst                   Every partition mismatches on nearly every step of 400 to
                        700 steps, so most compare records are lost and the lost
                        count leaves with more than 255
Mixed                   Compare and checkpoint mismatches on random partitions,
                        with some partitions disabled
Last step               Three partitions mismatch on the first step of each
                        pattern and on the last step of the run, none lost
Abort                   The clear step begins while records are still queued
Reset                   Both resets in mid-traffic, then a difference in the
                        first shift cycle after them
Saturate                Compare counts forced to within 3 of ``0xFFFF_FFFF``,
                        then 40 steps of mismatches: the counts stop at the limit
======================= ==========================================================

For every session the testbench checks that the records taken plus the lost
counts equal the mismatches, that the records of each kind are the driven
mismatches in compare order with only lost ones missing (none in the sparse
and last-step sessions), that ``FAIL_COUNT + FAIL_LOST`` equals the
mismatches, also after the aborted clear, and that the stored records read
back from the log with their fields. In every core cycle with ``o_settled``
high, every mismatch sampled 15 ns or more before must have reached the log,
and the compare state must equal the model once the last mismatch is that
old. After each clear step the compare state must read zero. The run fails
unless the FIFO was full at some time and a lost count above 255 left the
collector. The saturating session forces the compare state with the
assertions off for the two cycles of the force, because four billion steps
cannot be simulated. The saturation of the lost count is not reached in
simulation, so its assertion states the rule without being exercised.
