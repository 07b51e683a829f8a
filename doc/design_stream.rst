==========================================
Wajir-LBIST Stream Port Design
==========================================

.. sectnum::

Design
======

The stream port connects the 64-bit AXI4-Stream ingress and egress of the
central-compute build to the channel interface of the pattern sequencer. The
AXI4-Stream side runs in the core domain and the channel interface in the
shift domain. Every partition has its own ingress FIFO and egress FIFO, both
``wjr_fifo_dc`` instances of 128 x 64, and these FIFOs are the only data path
between the two domains.

The ingress parser checks every header, reserves room for the whole packet in
the partition's ingress FIFO and then writes the mask word and the payload.
On the shift side an unpacker per partition turns the words back into channel
cycles of ``C`` bits and hands the mask word to a mask queue. A packer per
partition collects the response cycles into words for the egress FIFO, and
the egress framer sends complete response packets, round robin between the
partitions.

The modules are listed below.

======================== ======== ===================================================
Module                   Domain   Function
======================== ======== ===================================================
``wjr_stream_port``      both     Wrapper, FIFOs, mask-free synchronizers, clear
                                  handshake
``wjr_stream_ingress``   core     Skid buffer, header checks, credits, FIFO writes,
                                  discard and drop count
``wjr_stream_unpack``    shift    Words to channel cycles, packet tracking,
                                  ``o_stim_ok``, ``o_pair_ok``, ``o_next_ok``,
                                  ``o_last``
``wjr_stream_maskq``     shift    Four-entry pattern mask queue
``wjr_stream_pack``      shift    Response cycles to words, ``o_resp_ok``
``wjr_stream_egress``    core     Complete-packet count, round-robin grant, framing,
                                  output buffer, discard count
``wjr_stream_pkg``       none     Header fields, error codes, sizing functions
======================== ======== ===================================================

The configuration inputs (``i_part_en``, ``i_chan_mode``, ``i_warmup``,
``i_chain_len``) are register values locked during a session. Each module
registers them and derives its packet sizes from them, so they cross into the
shift domain as quasi-static values without a synchronizer. Sizes use shifts
and adds only. A run of ``n`` channel cycles takes
``((n << log2 C) + 63) >> 6`` words.

Ports
=====

The ports of ``wjr_stream_port`` are given in the table below, with ``P`` for
``NUM_PARTITIONS``. Per-partition ports are packed with the partition
outermost. The channel interface is the one between the stream port and
``wjr_seq``.

========================== ===== ===================== ====== ==============================================
Port                       Dir   Width                 Domain Description
========================== ===== ===================== ====== ==============================================
``i_core_clk``             in    1                     core   Core clock
``i_core_rst_n``           in    1                     core   Internal core reset, active low
``i_shift_clk``            in    1                     shift  ``clk_shift``
``i_shift_rst_n``          in    1                     shift  Shift reset, active low
``i_s_axis_tvalid``        in    1                     core   Ingress valid
``o_s_axis_tready``        out   1                     core   Ingress ready, registered
``i_s_axis_tdata``         in    64                    core   Ingress data
``i_s_axis_tlast``         in    1                     core   Ingress last beat
``o_m_axis_tvalid``        out   1                     core   Egress valid, registered
``i_m_axis_tready``        in    1                     core   Egress ready
``o_m_axis_tdata``         out   64                    core   Egress data, registered
``o_m_axis_tlast``         out   1                     core   Egress last beat, registered
``i_stim_pop``             in    P                     shift  Consume one channel cycle
``o_stim_data``            out   P x 8                 shift  Current channel cycle, ``C`` low bits used
``o_stim_ok``              out   P                     shift  A pop in the next cycle finds data
``o_pair_ok``              out   P                     shift  Two pops in the next cycle find data
``i_exp_pop``              in    P                     shift  Consume one expected cycle, ahead of the stimulus
``o_exp_data``             out   P x 8                 shift  Expected bits of the first cycle, ``C`` low bits
``o_next_ok``              out   P                     shift  The next packet is ready for the window
``o_last``                 out   P                     shift  The packet being loaded is the last
``i_resp_push``            in    P                     shift  Push one response cycle
``i_resp_data``            in    P x 8                 shift  Response bits, ``C`` low bits used
``o_resp_ok``              out   P                     shift  A push in the next cycle finds room
``o_mask``                 out   P x 32                shift  Head of the mask queue, registered
``i_mask_pop``             in    P                     shift  Drop the head mask
``i_stream_clear``         in    1                     shift  Clear every shift-side state, level
``o_stream_clear_done``    out   1                     shift  Both sides of every FIFO are empty
``i_part_en``              in    P                     static Active partitions
``i_chan_mode``            in    2                     static Channel mode
``i_warmup``               in    6                     static Warm-up cycles ``W``
``i_chain_len``            in    P x 9                 static Chain length ``L_p``
``i_compare``              in    1                     static Compare session (``CTRL.COMPARE``)
``i_session_open``         in    1                     core   Packets are accepted, level
``i_abort``                in    1                     core   Session aborted, pulse
``i_egress_clear``         in    1                     core   Flush the egress read sides, level
``o_proto_error``          out   1                     core   Protocol error, pulse
``o_proto_code``           out   4                     core   Code of the last error
``o_proto_part``           out   3                     core   Partition of the last error
``o_proto_headers``        out   16                    core   Headers accepted before the last error
``o_end_of_set``           out   1                     core   Consistent end-of-set accepted, pulse
``o_egress_idle``          out   1                     core   Packers, egress FIFOs and framer empty
``o_ingress_idle``         out   1                     core   Ingress FIFOs empty from the write side
``o_ingress_dropped``      out   32                    core   Beats discarded since reset
``o_egress_discarded``     out   32                    core   Response packets discarded since reset
``o_stray``                out   1                     core   A beat taken outside a session was dropped
========================== ===== ===================== ====== ==============================================

Ingress
=======

Pipeline
--------

Beats enter a two-entry skid buffer. ``o_s_axis_tready`` is a flop that is
high while the buffer will have a free entry in the next cycle and no header
waits for credit (see `Credits`_). It is low during reset. Each entry also
records whether its beat was taken while ``i_session_open`` was low.

A beat counts as header beat 0 when it is the first beat taken in the
session or follows a beat with ``tlast``, and the second beat of a packet is
header beat 1. Header beat 0 is decoded and checked in the cycle it is taken
at the port, and the result is registered. Every 32-bit compare (index
against the expected index, index against the last index, and the end-of-set
count against each partition) is a single operation between the beat and a
register.

The parser takes the head of the buffer in every cycle in which it holds a
beat, so the buffer never holds more than one beat and the port takes one beat
in every cycle while credit is available. When it takes header beat 0 the
parser moves to the header state, in which it reports a beat-0 error at once,
or waits for beat 1, writes the header word and moves on to the payload. The
next header beat 0 cannot enter the port before beat 1 has reached the
parser, so the registered result is never overwritten while it is in use.

The payload sizes of each partition are registered from the locked
configuration and are given in the table below. ``i_compare`` is the locked
``CTRL.COMPARE`` bit.

========= ================================ ==========================================
Size      Value                            Packet
========= ================================ ==========================================
``nb_p``  ``ceil((W + L_p) * C / 64)``     Pattern packet outside a compare session,
                                           and pattern 0 in one
``nc_p``  ``ceil((W + 2 * L_p) * C / 64)`` Pattern packet ``k >= 1`` in a compare
                                           session
``nu_p``  ``ceil(L_p * C / 64)``           Unload packet
========= ================================ ==========================================

Checks
------

The checks and the beat on which each is found are given below. Within one
beat the lowest code wins.

===== ================================================= ==================
Code  Condition                                         Found on
===== ================================================= ==================
1     Type other than 1, 2 or 3                         beat 0
2     Partition not below ``NUM_PARTITIONS``, or idle   beat 0
3     Pattern index differs from the partition's next   beat 0
      index, or unload index differs from the index of
      the partition's last-pattern packet
4     Beat count differs from the size of the packet    beat 0
      (``nb_p``, ``nc_p`` or ``nu_p``), or is nonzero
      in an end-of-set packet
5     ``tlast`` on beat 0                               beat 0
6     Pattern packet after the partition's              beat 0
      last-pattern packet, last flag on an index other
      than that of the first last flag, or no last
      flag on an index equal to or past it
7     An active partition whose count differs from the  beat 0
      end-of-set count, or that has not had its last
      packet
8     Unload packet with ``i_compare`` low              beat 0
9     Unload packet before the partition's              beat 0
      last-pattern packet or after its unload packet,
      or end-of-set packet while an active partition
      has sent no unload packet (compare session)
10    Pattern or unload packet whose partition's        beat 0
      packet of the current pattern is already in
      (compare session)
5     ``tlast`` on beat 1 of a pattern or unload        beat 1
      packet, or missing on beat 1 of an end-of-set
      packet
5     ``tlast`` before the last payload beat, or        payload beat
      missing on it
===== ================================================= ==================

``o_proto_part`` is the header's partition, and for code 7 the lowest
partition that fails the count. For code 9 on an end-of-set packet it is the
lowest active partition with no unload packet. ``o_proto_headers`` counts the
pattern, unload and end-of-set headers accepted in the session before the
error. It includes the header of a packet whose payload fails, and it
saturates at 65535.

An unload packet is checked against the index of its partition's last-pattern
packet only once that packet is in. Before it, the unload packet fails with
code 9. Outside a compare session an unload packet is checked for codes 2 to
5 with the size ``nu_p`` and then fails with code 8.

Strict order
------------

In a compare session the parser keeps one round flag per partition. The flag
is set when a pattern or unload packet of the partition is accepted. In the
cycle in which the flags of every active partition are set they are all
cleared, which starts the next pattern. The flags are never set for an idle
partition, so the number of flags set is the count of the active partitions
whose packet of the current pattern has been accepted.

A header that passes code 3 is of the current pattern or of the next one,
because the packets of the current pattern have all been accepted before any
of the next. It is of the next pattern exactly when its partition's flag is
set, and it then fails with code 10. The unload packets count as pattern
``N``. The check is made on beat 0, before the header waits for credit, so a
DMA that sends a partition's packet of pattern ``k+1`` ahead of another
partition's packet of pattern ``k`` gets the error and never waits on a
credit that only load ``k`` could free. Outside a compare session the flags
are kept but not checked.

After an error the parser discards every beat that follows the beat on which
the error was found, with ``tready`` high, until the session closes and
reopens. Every discarded beat adds one to ``o_ingress_dropped``. While
``i_session_open`` is low every beat is discarded, and a beat that was also
taken while the session was closed raises ``o_stray``.

Credits
-------

Credit is taken at the port, in the cycle in which header beat 0 of a pattern
or unload packet that passes every beat-0 check is taken. The partition and
the payload beat count ``n`` are read from beat 0 itself. The packet has
credit when both conditions below hold:

* room: ``level + owed + n + 1 <= 128``, where ``level`` is the write-side
  level of the partition's FIFO and ``owed`` the words of packets whose credit
  has been taken but which are not yet written,
* mask entry (pattern packet only): fewer than four pattern packets whose
  credit has been taken and whose masks have not been freed.

With credit, ``owed`` grows by ``n + 1`` and, for a pattern packet, the mask
count by one, in the same cycle. Without credit the header waits,
``o_s_axis_tready`` is low for header beat 1, and the conditions are checked
again in every cycle from registered values until they hold. Header beat 1 is
the only beat on which the port stalls, and no payload beat of an accepted
packet is ever stalled. The stall decision is a registered function of the
``tdata`` of beat 0, so there is no combinational path from
``i_s_axis_tdata`` to ``o_s_axis_tready``.

Because beat 0 has passed its checks, ``n`` is the size of the packet
(``nb_p``, ``nc_p`` or ``nu_p``), so an unload packet needs ``nu_p + 1`` free
words and never waits for a mask entry. A header that fails a beat-0 check
takes no credit and never stalls the port. After an error, and while no
session is open, no credit is taken and ``o_s_axis_tready`` stays high. The
parser accepts a header when its beat 1 arrives, because beat 1 is taken only
after the credit. An error found on beat 1 ends the session with the credit
of its packet taken, and the credits return at the clear step.

The mask count falls on a pulse from the shift side, sent through
``wjr_sync_pulse`` when the sequencer pops a mask. While no session is open
the counts are held at zero, so they reload only after the clear step.

Ingress FIFO words
------------------

Each accepted pattern or unload packet writes one header word and then its
payload beats into its partition's FIFO, with the fields below. An unload
packet takes no mask entry, and the unpacker pushes no mask for it.

========== ========= =================================================
Word       Bits      Content
========== ========= =================================================
header     31:0      Group mask from header beat 1 (pattern packet),
                     zero (unload packet)
header     32        Last-pattern flag from header beat 0 (pattern
                     packet)
header     33        Pattern packet with expected bits (compare
                     session, ``k >= 1``)
header     34        Unload packet
header     63:35     Zero
payload    63:0      Payload beat as received
========== ========= =================================================

Unpacker and mask queue
=======================

The unpacker pops the FIFO read side into two word registers. The current
word is a shift register that presents the next channel cycle of the bit
stream and shifts by ``C`` bits for each cycle popped. The next word waits
behind it. Each word carries its number of channel cycles, which is
``64 / C`` except in the last word of a packet, where the unused bits are
dropped. The next word moves into the current register in the cycle the
current word runs out, so a pop in every cycle is sustained.

In a compare session an advance can take two consecutive channel cycles of
the stream, the expected bits of its unload cycle (``i_exp_pop``) and then its
stimulus (``i_stim_pop``). ``o_exp_data`` presents the first cycle, with the
bits above ``C`` zero, and ``o_stim_data`` presents the second cycle while
``i_exp_pop`` is high and the first otherwise. When the current word holds a
single cycle, the second one is bit 0 upward of the next word, and the next
word then moves into the current register shifted by ``C``. At 8 channels an
advance with both pops takes 16 bits, so a word lasts four advances and one
FIFO read in four cycles keeps the advance rate at one per cycle.

The header word of a packet goes to the mask queue, except for an unload
packet, which takes no entry and is accepted without mask room. Its flags
select the packet size: ``W + L_p`` cycles for a pattern packet without
expected bits, ``W + 2 * L_p`` with them (bit 33) and ``L_p`` for an unload
packet (bit 34). The flags are read only while ``i_compare`` is high. The
unpacker tracks at most two packets, the one being popped and the one after
it, and takes a further header word only when the second slot is free. The
two pops of one advance always fall in one packet. The outputs are defined
as follows, each from registered state and the registered pops.

* ``o_stim_ok``: at least one channel cycle is held after this cycle's pops.
* ``o_pair_ok``: at least two channel cycles are held after this cycle's
  pops.
* ``o_next_ok``: the cycles of the current packet left after this cycle's
  pops are those of one advance (one cycle, or two in a packet with expected
  bits), the next packet's header word has been taken, and the FIFO and word
  registers hold the first ``ceil(W * C / 64)`` words of the next packet. The
  warm-up leads the bit stream of a compare packet as of any other, so the
  same count of words applies. The last condition is registered. It can only
  become true while the next packet waits, so the registered copy is at most
  one cycle late and never early.
* ``o_last``: the last-pattern flag of the packet being popped. It stays set
  after the last packet has been consumed and through the unload packet that
  follows it in a compare session.

The next packet's warm-up words are all present when ``o_next_ok`` is high,
so the ``W`` warm-up pops of the window that follows never stall.

The mask queue holds four entries. The head is a register, so ``o_mask`` is
registered. A pop outside the clear step sends the mask-free pulse to the
core.

Packer
======

The packer writes response bit ``b`` of cycle ``i`` of a packet to word bit
``(i * C + b) mod 64``. A word is written to the egress FIFO in the cycle after
its last slot is filled, or after the packet's ``L_p``-th cycle, in which case
the rest of the word is zero. ``o_resp_ok`` is high while the write-side level
is at most 125, which leaves room for the word being written and the words of
two more pushes. The sequencer pushes nothing in a compare session, so the
packers, the egress FIFOs and the framer stay empty and ``o_m_axis_tvalid``
stays low.

Egress
======

Complete packets
----------------

A partition is granted only when a whole response packet of
``eb_p = ceil(L_p * C / 64)`` words is in its FIFO. The framer keeps, per
partition, the number of words already counted as part of a packet and the
number of packets waiting. When the read-side level exceeds the counted words
by at least ``eb_p``, one packet is added, so no divide is needed. A pop
removes one counted word and a grant removes one waiting packet.

Framing
-------

The grant goes round robin, starting after the partition granted last. A
granted packet is sent as header beat 0 (type 8, partition, beat count
``eb_p``, and the partition's response index counted from zero), header beat
1 (``L_p`` in bits 15:0, ``C`` in bits 19:16) and ``eb_p`` payload words with
``tlast`` on the last. The beats pass through a two-entry output buffer. The
framer writes one beat per cycle while the buffer has room. It starts a
packet (grants a partition and writes header beat 0) only when the header
beat goes straight into the port-facing entry, which is when the buffer is
empty or its only beat is taken in the same cycle. A header is therefore
never queued behind the last beat of the packet before it, and every header
beat 0 in the buffer is offered on the port in the next cycle. With the sink
ready in every cycle there is no idle cycle between packets, and under
backpressure the next header is offered in the cycle after the last beat of
the previous packet is taken. The grant depends on ``i_m_axis_tready``
through two gates and feeds only the framer's own registers, the output
buffer and the per-partition counts.

Session end, clear and abort
============================

Clear step
----------

The clear step uses both clear inputs together. ``i_stream_clear`` resets the
unpackers, mask queues and packers, stops every egress FIFO write and flushes
every ingress FIFO read side. ``i_egress_clear`` flushes every egress FIFO read
side and resets the response indices. Its end adds the discarded packets to
``o_egress_discarded``. ``o_stream_clear_done`` rises when every ingress FIFO is empty on its
read side, every egress FIFO is empty on its write side, and a core-side flag
(both FIFO sides empty as seen from the core) has arrived through a
synchronizer, all held for four shift cycles. It falls with
``i_stream_clear``. The session controller must therefore hold both clear
inputs until ``o_stream_clear_done`` is seen, and it must keep
``i_session_open`` low for the whole step.

Abort
-----

``i_abort`` stops the egress from starting any further packet in the cycle
in which it is seen. A packet whose header beat 0 is already in the output
buffer has been offered on the port and is finished through ``tlast``.
Its words come from the FIFO while the FIFO holds them, and once
``i_egress_clear`` has started the rest of the packet is sent as zero beats.
Such a packet is never completed with data of a later session, also when
the sink takes its last beats after the clear has ended.

Each packer counts the packets whose last word it has written into its FIFO,
as an 8-bit Gray count that the egress takes through a synchronizer. The
egress counts the packets it has granted. When ``i_egress_clear`` falls, the
difference of the two counts of every partition is added to
``o_egress_discarded`` and the granted count is set to the completed one. The
shift side has then been quiet through the whole clear step, so a packet
completed in the cycles just before the clear is counted as well. The counts
wrap at 256, far above the 128 packets that one egress FIFO can hold.

Idle
----

``o_egress_idle`` is high only while every packer holds no part of a packet
and no finished word, every egress FIFO is empty on its write side, and the
framer is idle with its output buffer and every egress FIFO read side empty.
The write side shows a word until the core has read it, so the shift-side
part, which crosses through a two-stage synchronizer, has no gap within a
packet. A first push into an empty packer reaches the core up to one shift
cycle and three core cycles later, so the flag rises only after both parts
have read idle for 12 core cycles, more than that delay at ratio 8. The
session controller waits on this signal at a normal end before the clear
step.

Reset
-----

The ingress FIFO write side, the parser and the egress reset with the core
domain, and the FIFO read sides, unpackers, mask queues and packers with the
shift domain. The port relies on the reset order of the clock controller, in
which both domains are in reset together before either leaves it. While the
core domain is in reset ``o_s_axis_tready`` and ``o_m_axis_tvalid`` are low.
The first beat is taken in the cycle after the first clock edge at which the
reset reads high.

Verification
============

The unit testbench ``dv/unit/stream/wjr_stream_port_tb.sv`` drives the port
alone, with a core clock of 480 MHz and a shift clock divided from it. Its DMA
source builds packets from the packet format of the Interface Specification,
and its sequencer model pops channel cycles in lockstep across partitions as
the channel interface allows. The cases are listed below.

================================ =============================================================
Case                             Conditions
================================ =============================================================
Full-size set at full rate       8 partitions, ``C`` = 8, ``L`` = 256. Patterns 0 and 1 are
                                 taken with no stall cycle while the sequencer model waits.
Full-size set at 60% valid       Random egress backpressure, interleaved packet order
Egress FIFO full                 Sink held until the model stalls on ``o_resp_ok``
Starved source                   Source valid 10% to 25% with ``W`` = 63, so the next packet
                                 arrives during the load
Random sessions                  ``C``, ``W``, ``L_p``, active partitions, pattern count and
                                 source and sink rates drawn at random
Protocol errors                  Codes 1 to 7 with every ``tlast`` case, against a
                                 reference parser written from the specification
Compare protocol errors          Codes 3, 4, 8, 9 and 10 on pattern, unload and end-of-set
                                 headers, without the sequencer model. The ordinary order
                                 at full size (partition 0 a pattern ahead) must end with
                                 code 10 and never wait
Compare sets at the parser       ``C`` = 2, 4 and 8, four patterns and the unload packets in
                                 the strict order, without the sequencer model, so every
                                 mask entry is in use when the unload packets arrive
Compare sessions                 Full-size sets at full rate and at 60% valid, a set of
                                 two partitions at 2% valid in which advances wait on
                                 ``o_pair_ok`` in mid-load, and random sets, all through
                                 the sequencer model with its expected pops
Abort                            Sink stalled inside a packet, abort, clear, then drain. Also
                                 with the sink held until the clear has ended, with
                                 responses that go on after the abort until a packet
                                 completes one shift cycle before the clear, and with the
                                 sink at 10% ready held on the last beat of a packet while
                                 another complete packet waits
Header credit                    Partitions 0 and 1, partition 0 two patterns ahead as the
                                 packet order allows, sequencer waiting. Short packets run
                                 out of mask entries at pattern 4, long ones out of FIFO
                                 room at pattern 3, and exactly header beat 0 of that
                                 packet must be taken
Header wait                      Partition 0 alone, ``C`` = 4, ``W`` = 0, ``L`` = 23 (two
                                 payload beats), source and sink always ready, sequencer
                                 waiting. The port must stop on beat 1 of pattern 4
Core reset                       Reset in mid-traffic, the next session's first beat offered
                                 during reset and taken in the first cycle after it
Stray beats                      Beats outside a session dropped and flagged
================================ =============================================================

In every session a monitor compares each word written into an ingress FIFO
with the words of the reference parser, which are the header word of every
accepted packet and its payload beats up to the first error. In every session
the scoreboard checks each channel cycle in order and
exactly once per partition, the ``o_last`` flag at every last advance, the
mask at every response push, every response packet header and payload word,
and the stimulus and response totals at the end. In a compare session the
model pops the expected cycle of every unload cycle ahead of the stimulus
cycle of the same advance, and the scoreboard checks every expected cycle in
order and exactly once against the values the source packed, the mask at
every mask pop, that nothing is left over and that no egress beat is sent. A
stall of a warm-up pop inside a window is an error. The egress must stay busy while a packet that
completed more than ``2 * div + 24`` core cycles earlier is waiting, and a
partition that had a complete packet waiting when another partition was
granted must be served before that partition is granted again. A monitor
places every ingress beat in its packet and fails the run when ``tready`` is
low on a header beat 0 or a payload beat in a session before any protocol
error. The protocol cases check the code, partition and header count,
``tready`` after the error,
the number of dropped beats and the stray flags. The abort case checks that
the open packet ends with ``tlast``, that no packet starts after the abort and
that ``o_egress_discarded`` grows by the complete packets never sent. A
monitor fails the run when ``o_egress_idle`` is high while response data has
been in the port for more than ``4 + 2 * div`` core cycles.
Assertions in the RTL are on.

``make test-stream`` builds the testbench with Verilator from random initial
state, once at the shipped sizes and once at the reduced layout sizes (two
partitions, chains of up to 128 cells), and runs each at shift ratios 2 and 8
with two fixed seeds.

``make test-stream-x`` runs the ingress alone in Icarus, on the netlist that
Yosys elaborates from it, from unknown state with four-state values. Its FIFO
level follows the words written, with no reads. It runs a stream set, a
compare set of four patterns with the unload packets, and a compare set in
which partition 0 fills its FIFO to the last word with its unload packet while
the unload header of partition 1, one word short, must wait with ``tready``
low. Every output must be known after reset and every FIFO word must match.
