=================
Fixture Core
=================

.. sectnum::

Function
========

``wjr_fixture_core`` is a scan-ready test partition used to measure the fault
coverage of the LBIST path. It is not part of either shipped build. It holds
a multiply-accumulate unit shared by eight requesters. Two request ports take
one request each per cycle, port ``p`` for requesters ``4p`` to ``4p + 3``.
Each requester has a queue of two requests and one 40-bit accumulator. A dual
round-robin arbiter issues up to two requests per cycle into two identical
lanes, each with a Booth multiplier and a saturating accumulator update.

A request carries two signed 16-bit operands ``a`` and ``b``, a 6-bit tag and
two operation bits. The product ``p`` is ``a*b``, or ``-(a*b)`` with
``negate`` set. The operations are listed in the table below.

========= ========== ======== =========================================================
Operation ``negate`` ``load`` Accumulator update
========= ========== ======== =========================================================
MAC       0          0        ``acc + a*b``, saturated
MSU       1          0        ``acc - a*b``, saturated
LOAD      0          1        ``a*b``, saturation flag cleared
LOADN     1          1        ``-(a*b)``, saturation flag cleared
========= ========== ======== =========================================================

An accumulator holds a signed value in ``[-2^39, 2^39 - 1]`` and a saturation
flag. When the exact sum of a MAC or MSU falls outside that range, the value
is set to the nearest limit and the flag is set. The flag stays set until the
next LOAD or LOADN of that accumulator. Accumulators and their flags are not
reset, so software must start every accumulator with a LOAD or LOADN.

The core has four clock domains, one per functional clock of a partition. In
functional operation the four clocks are one clock, so the core is a single
synchronous pipeline.

Ports
=====

The ports of the core are listed in the table below. The test ports follow
the partition interface of the Interface Specification, and every functional
output is driven directly by a flop. Every request input has one field per
port, port 0 in the least significant bits.

===================== ===== ======== ======================================================
Port                  Dir   Width    Description
===================== ===== ======== ======================================================
``i_clk``             in    4        Clock of each domain (``o_part_clk[p]``)
``i_rst_n``           in    1        Reset, synchronous, active low, sampled per domain
``i_test_mode``       in    1        Test mode, isolates the core behind its wrapper cells
``i_scan_en``         in    1        Scan enable
``i_scan_in``         in    512      Scan-in bit of each chain
``o_scan_out``        out   512      Scan-out bit of each chain (cell 0)
``i_req_valid``       in    2 x 1    Request valid
``i_req_id``          in    2 x 2    Requester within the port (requester ``4p + id``)
``i_req_negate``      in    2 x 1    Negate the product
``i_req_load``        in    2 x 1    Replace the accumulator instead of adding
``i_req_tag``         in    2 x 6    Tag, returned with the result
``i_req_a``           in    2 x 16   Operand ``a``, signed
``i_req_b``           in    2 x 16   Operand ``b``, signed
``o_req_ready``       out   8        Queue of each requester can take a request
``o_res_valid``       out   2        Result valid, one per lane
``o_res_id``          out   2 x 3    Requester of the result
``o_res_tag``         out   2 x 6    Tag of the request
``o_res_value``       out   2 x 40   Accumulator value after the operation
``o_res_saturated``   out   2 x 1    Saturation flag after the operation
===================== ===== ======== ======================================================

Operation
=========

Requests
--------

Edges are numbered as they sample the request ports. A request is presented
on its port with ``i_req_valid`` high in the cycle before edge ``t``. It may
be presented for requester ``r`` only while ``o_req_ready[r]`` is high, and an
assertion checks this. After every edge, ``o_req_ready[r]`` is high when the
queue of ``r`` holds fewer than two requests, counting a request for ``r``
that the input stage of its port took on that edge. There is no other flow
control, and results leave without backpressure.

Pipeline
--------

A request moves through the registers in the table below, one stage per edge.
A request taken by the input stage on edge ``t`` enters its queue on edge
``t+1``.

================ ====== =================================================================
Stage            Domain Content
================ ====== =================================================================
input            0      The request of each port as presented
queue            0      Two entries per requester, the head in entry 0
slot             1      One request per requester, taken from the queue head
grant            1      The slot request chosen for each lane
operand          1      ``a`` and the radix-4 Booth digits of ``b``, with the digit signs
                        flipped for ``negate``
multiplier input 2      Copy of the operand register
partial          2      Eight partial products and their sign corrections
compress         2      Sum and carry rows of the 3:2 compressor tree
product          2      The 32-bit product
adder input      3      Copy of the product register
sum              3      Accumulator (or zero for a load) plus the product, unsaturated
result           3      Saturated value, written to the accumulator and the result
                        register
================ ====== =================================================================

On every edge, the slot of requester ``r`` takes the head of its queue when the
slot is empty or is granted on that edge, and becomes empty when the queue is
then empty. The queue head leaves the queue on the same edge. A request that
enters its queue on edge ``e`` can reach the slot on edge ``e+1`` at the
earliest. A slot granted on edge ``g`` gives its result in the cycle after
edge ``g+8``. With an idle core the shortest time from request to result is
therefore twelve edges, and a result is visible in the cycle after edge
``t+11``.

An accumulator written on an edge is forwarded to the sum stage of the same
edge, so consecutive operations of one requester see each other's results in
either lane.

Arbitration
-----------

Every edge issues up to two grants from the slots as they were before the
edge. Lane 0 takes the first full slot at or after the round-robin pointer,
in the order ``ptr``, ``ptr+1`` and so on modulo 8. Lane 1 takes the next full
slot after that in the same order. Lane 1 is never granted without lane 0.
When at least one grant is issued, the pointer moves to one past the
requester granted last (lane 1 if it has a grant, otherwise lane 0). The
pointer is zero after reset.

A requester is granted at most once per edge, and both lanes have the same
latency, so the operations of one requester update its accumulator in the
order of its requests. The two lanes never write the same accumulator on one
edge.

Reset
-----

``i_rst_n`` low on an edge with ``i_scan_en`` low empties the input stages,
every queue, slot and pipeline stage, and the result registers, sets every
``o_req_ready`` high and clears the round-robin pointer. Data fields and the
accumulators keep taking their functional next state during reset, so an
operation in the sum stage on the first reset edge still updates its
accumulator.

Test
====

Domains
-------

Every flop of the core is a scan cell. The state of domain ``d`` is one
packed structure of ``wjr_fixture_pkg`` held in the register ``cells_r`` of
the scan bank ``u_bank<d>``. ``wjr_fixture_pkg::DOMAIN_CELLS`` gives the
width of each bank, as listed in the table below. The four domains hold 2,801
cells, of which 196 are wrapper cells and 48 are test points.

====== ======= ==============================================================
Domain Cells   Contents
====== ======= ==============================================================
0      884     Input wrapper, input stages, queues, ``o_req_ready`` and its
               output wrapper, test points
1      529     Slots, round-robin pointer, grant and operand registers, test
               points
2      664     Multiplier input, partial products, compressor rows, products
3      724     Adder input, sums, accumulators, result registers and their
               output wrapper
====== ======= ==============================================================

The first field of a structure is placed in the most significant bits. The
fields occupy the bits in the table below, with element ``i`` of a field of
``n``-bit elements starting at the lowest bit of the field plus ``n*i``.

====== =========== ======= ====================================================
Domain Bits        Element Field
====== =========== ======= ====================================================
0      883 to 798  43      Input wrapper of port ``p``
0      797 to 712  43      Input stage of port ``p``
0      711 to 56   82      Queue of requester ``r``
0      55 to 48    1       ``o_req_ready[r]``
0      47 to 40    1       Output wrapper of ``o_req_ready[r]``
0      39 to 24    2       Count observation point of requester ``r``
0      23 to 16    1       Input-hit observation point of requester ``r``
0      15 to 8     1       Refill observation point of requester ``r``
0      7 to 0      1       Pop control point of requester ``r``
1      528 to 201  41      Slot of requester ``r``
1      200 to 198  3       Round-robin pointer
1      197 to 110  44      Grant register of lane ``l``
1      109 to 8    51      Operand register of lane ``l``
1      7 to 0      1       Refill control point of requester ``r``
2      663 to 562  51      Multiplier input of lane ``l``
2      561 to 236  163     Partial products of lane ``l``
2      235 to 86   75      Compressor rows of lane ``l``
2      85 to 0     43      Product of lane ``l``
3      723 to 638  43      Adder input of lane ``l``
3      637 to 532  53      Sum of lane ``l``
3      531 to 204  41      Accumulator of requester ``r``
3      203 to 102  51      Result register of lane ``l``
3      101 to 0    51      Output wrapper of the result of lane ``l``
====== =========== ======= ====================================================

Chains
------

Domain ``d`` owns chains ``128d`` to ``128d + 127``. Bit ``b`` of domain
``d`` is cell ``floor(b / 128)`` of chain ``128d + (b mod 128)``, and cell 0 is
the cell nearest the scan-out end. Chain ``128d + m`` therefore has
``ceil((DOMAIN_CELLS[d] - m) / 128)`` cells. The chain lengths are given in the
table below, and the longest chain of the partition has 7 cells.

====== ======================== ========================
Domain Chains of the longer     Chains of the shorter
       length                   length
====== ======================== ========================
0      0 to 115, 7 cells        116 to 127, 6 cells
1      128 to 144, 5 cells      145 to 255, 4 cells
2      256 to 279, 6 cells      280 to 383, 5 cells
3      384 to 467, 6 cells      468 to 511, 5 cells
====== ======================== ========================

Shift and capture
-----------------

Domain ``d`` acts on every rising edge of ``i_clk[d]`` as follows.

* With ``i_scan_en`` high, bit ``b`` takes bit ``b + 128`` when
  ``b + 128 < DOMAIN_CELLS[d]``, and otherwise ``i_scan_in[128d + (b mod 128)]``.
  Scan takes priority over reset.
* With ``i_scan_en`` low, every bit takes its functional next state. The next
  state is a function of the current bits of all four domains and of the
  functional inputs. With ``i_rst_n`` low the control fields take their reset
  values instead.
* With ``i_test_mode`` high, the input stages take the input wrapper cells
  instead of the request ports, and the test points are enabled (see
  `Wrapper`_ and `Test points`_). The next state of every cell other than an
  input wrapper cell then depends on the bits of the four domains alone.

``o_scan_out[128d + m]`` is bit ``m`` of domain ``d``. A clock edge of one
domain changes only that domain, and the bits of the other domains hold. A
capture program that pulses one domain at a time is therefore modelled exactly
by applying the next-state function of one domain per pulse.

In a test session the functional inputs are held at zero and ``i_rst_n`` is
held high. The functional outputs are left open.

Wrapper
-------

The core is wrapped as an LBIST partition. Every functional input feeds one
input wrapper cell and every functional output is captured by one output
wrapper cell, as listed in the table below.

==================== ====== ===== ===========================================================
Wrapper cells        Domain Cells Next state
==================== ====== ===== ===========================================================
Input, port ``p``    0      43    The request port of ``p``, XOR the input wrapper of the
                                  other port in test mode
``o_req_ready``      0      8     ``o_req_ready``
Result, lane ``l``   3      51    The result register of lane ``l`` (``o_res_*``)
==================== ====== ===== ===========================================================

In functional operation the input stages take the request ports and the
wrapper cells have no effect. In test mode the input stage of port ``p``
takes the input wrapper of ``p``. Because the two ports' input wrapper cells
exchange their contents on every capture, a second pulse of domain 0 writes
other data into the input stages than the first, and the port pins stay
observed through the XOR.

At-speed structure
------------------

A transition is launched and captured at speed only by two consecutive pulses
of one domain, because the other domains hold during its slot of the capture
program. The core is therefore built so that almost every gate lies inside
one domain:

* The multiplier and the accumulator lanes start with a plain input register
  in their own domain (multiplier input, adder input), so the paths from
  domain 1 to 2 and from 2 to 3 hold no logic.
* The accumulator update is split into a sum stage and a write-back stage.
  The accumulator written on one pulse is then in general not the one written
  on the next, so the hold path of every accumulator sees launched
  transitions.
* The input stages take the input wrapper cells, which exchange their
  contents on every capture, so a request is still written into a queue on
  the second pulse of the domain 0 slot, with other data than on the first.
* The multiplier negates a product by flipping the signs of the Booth digits
  of ``b`` rather than by negating ``a``, because the carry chain of a
  negation is hard to test with random patterns.

The queue handshake between domains 0 and 1 (the slot refill from the queue
head, and the pop that the slot returns) is the only logic that spans two
domains. The test points below are placed where it and the ready compare
would otherwise hide faults from the capture program.

Test points
-----------

The test points were chosen from the undetected faults that ``make faultcov``
lists by the scan cells they reach. Each is a scan cell in the domain of the
logic it serves, active only with ``i_test_mode`` high, and holds its value
in functional operation. They are listed in the table below.

===================== ====== ===== ==================================================================
Test point            Domain Cells Fault group served
===================== ====== ===== ==================================================================
Count observation     0      16    Queue push, pop and entry-select logic, whose changes the
                                   ready compare (``count + hit < 2``) hides. Captures the next
                                   count of each queue.
Input-hit observation 0      8     The requester decode of the input stage ahead of the ready
                                   compare. Captures the hit of each requester.
Refill observation    0      8     The slot refill multiplexers, whose queue-head legs only
                                   domain 1 captures. Captures the parity of each next slot in
                                   domain 0, so the head legs are launched and captured by one
                                   domain.
Pop control           0      8     The pop logic, whose take input from domain 1 holds through
                                   the pulses of domain 0. Toggles on every capture and inverts
                                   the take as domain 0 sees it.
Refill control        1      8     The take network of the slots, whose refill data from the
                                   queue head holds through the pulses of domain 1, so a second
                                   refill wrote the same data. Toggles on every capture and
                                   inverts the refill data.
===================== ====== ===== ==================================================================

The control points change the operation only in test mode, where a queue can
pop without a refill and the reverse. The assertions of the core are off
until the first reset after a test session, as for any scan load.

Fault coverage
--------------

``make faultcov`` measures the core after 16,384 LBIST patterns with the
capture program ``0:4,1:4,2:4,3:4``. kyupy simulates each fault of the list
on the gate netlist through the capture program of every pattern. A fault
that the captures leave undetected is then simulated through the shift of a
load, the capture and the shift of the next load, and counts as detected when
an unload bit that enters the MISR differs. Untestable faults stay in the
denominator.

Two pattern programs are measured with the seed table of the top-level test.
The unweighted program is the default and loads every pattern from seed
entry 0 without a reload. The weighted program reloads every 8,192 patterns
(``RELOAD_INTERVAL`` 8,192) and sets bit 1 of ``WEIGHT_ENABLE``, so patterns
0 to 8,191 are loaded unweighted from entry 0 and patterns 8,192 to 16,383
weighted from entry 1, with the group codes of
``dv/tests/cases/fixture_weights.txt``. It is measured by ``make faultcov
FAULTCOV_WEIGHTS=dv/tests/cases/fixture_weights.txt FAULTCOV_WEIGHT_ENABLE=2
FAULTCOV_RELOAD=8192``.

The results of both programs are given in the table below, beside the
targets of the requirements.

========================================= ========== ========== ========== ==========
Figure                                    Stuck-at   Stuck-at   Transition Transition
                                          unweighted weighted   unweighted weighted
========================================= ========== ========== ========== ==========
Faults                                    88,766     88,766     83,156     83,156
Detected by the capture simulation        76,947     76,947     65,937     65,951
Detected by the shift simulation          10,599     10,599     8,742      8,740
Coverage, capture and shift simulation    98.63%     98.63%     89.81%     89.82%
Target                                    95%        95%        80%        80%
Coverage, capture simulation alone        86.69%     86.69%     79.29%     79.31%
========================================= ========== ========== ========== ==========

Both targets are met by both programs. The weighted program detects 14 more
transition faults in capture and 2 fewer in the shift, 12 in all, and leaves
the same stuck-at faults undetected. With either program the transition
coverage of the capture simulation alone stays under 80%. With two processes
on a shared host the fault simulation took 606 s for the unweighted program
and 459 s for the weighted one.

The shift simulation finds most of its faults in the unload of the response
of the pattern before (10,195 stuck-at and 7,748 transition faults in the
unweighted program). The rest (404 and 994) show only in the unload after
the capture, through a faulty load or a faulty capture. The shift simulation
covers the windows of patterns 1 to 1,024, which are unweighted in both
programs, and detects no new fault after pattern 256. The transition faults
of the scan-enable network (6,174) stay undetected, because scan enable is
constant within the shift and within the capture.

With the capture program ``0:2,1:2,2:2,3:2``
(``make faultcov FAULTCOV_PROGRAM=0:2,1:2,2:2,3:2``) the unweighted program
reaches 98.71% stuck-at and 90.05% transition coverage, and 86.84% and
79.47% from the capture simulation alone.

Weights
~~~~~~~

The weights were chosen from the 760 faults that the unweighted program
leaves undetected in capture although they are testable there, or detects in
capture only after pattern 2,048. Most of them lie in the final adder of the
multiplier (product bits 1 to 31 of both lanes), the accumulate adder and
its write-back, the Booth partial products, and the queue, slot and grant
control between domains 0 and 1. Chain group ``8d + j`` of domain ``d`` holds
the bits ``b`` of that domain with ``floor((b mod 128) / 16) = j``, so every
group holds a stripe of every field of its domain, and a code biases the
control bits of its stripe together with data bits. The codes of each group
were compared by a kyupy fault simulation of these faults under independent
biased random bits, and a code other than 1/2 was kept only where it
detected more of them. That comparison did not use the patterns of the
reference model and is not part of ``make faultcov``. The codes are listed
in the table below.

============== ====== ======== ============================================ ================================
Groups         Domain Code     Cells                                        Faults served
============== ====== ======== ============================================ ================================
0 to 7         0      0 (1/2)  Queues, input stages and wrapper cells       None. In the comparison, the
                                                                            biased codes tried here lowered
                                                                            the count when combined with
                                                                            those below.
8              1      3 (1/8)  The eight refill control cells, which at 0   As group 9
                               let the first pulse refill the slots with
                               the queue head itself
9              1      3 (1/8)  Valid bits of slots 1, 4 and 7 and of the    Queue pop, counts and ready,
                               lane 0 grant. An empty slot takes the queue  slot refill and the round-robin
                               head on the next pulse.                      pointer, between domains 0 and 1
10 to 13, 15   1      0 (1/2)  Slot and operand data                        None
14             1      1 (1/4)  Valid bits of slots 3 and 6                  As group 9
16 to 23       2      0 (1/2)  None. The four pulses of domain 2 replace    None
                               its whole pipeline, so its load never
                               reaches a captured cell.
24, 25, 28, 29 3      0 (1/2)  Result registers and lower accumulator bits  None
26, 27         3      4 (7/8)  Bits 11 to 40 of the lane 0 sum, bits 1 to   Accumulate adder and write-back
                               32 of accumulator 2 and 6 to 37 of           of the accumulators
                               accumulator 5
30, 31         3      1 (1/4)  Bits 22 to 40 and the valid bit of the lane  As groups 26 and 27
                               1 sum, bits 19 to 39 of accumulator 0, 24 to
                               39 of accumulator 3 and 29 to 39 of
                               accumulator 6
============== ====== ======== ============================================ ================================

The final adder of the multiplier cannot be reached through the weights.
Under this capture program it adds sum and carry rows that the compressor
forms from the operands captured by domain 1, and its carry-chain faults
stay undetected with either program.

Assertions
----------

The core checks that a request is presented only while its requester is
ready, that no request enters a full queue, that lane 1 is granted only with
lane 0 and never to the same requester, that every grant comes from a full
slot, and that the two lanes never write the same accumulator on one edge.
These checks start at the first reset that follows power-up or the end of a
test session, because a scan load leaves arbitrary state behind. The scan
bank checks the shift and the reset of its control bits in every state.

Verification
============

``make test-fixture`` runs the unit testbench with seeds 1 and 2, each from a
random state of every register. The testbench checks the items below, with
the expected values taken from the chain map and from a cycle model of the
pipeline, the arbitration and the accumulator rules of this document.

* Every cell after a load of six shifts, once with ``i_rst_n`` high and once
  with it low, against the chain map.
* Every scan-out bit during 40 further shifts, against the bit that entered
  its chain one chain length earlier.
* A capture pulse of each domain alone in test mode, which must leave the
  other three domains unchanged. In domain 0 the input stages must take the
  input wrapper cells, each input wrapper cell its port XOR the other port's
  wrapper cell, and the ``o_req_ready`` wrapper cells the ready bits, while
  the request ports carry random values. In domain 3 the result wrapper cells
  must take the result registers.
* ``o_req_ready`` and every result port on every cycle of 30,000 cycles of
  random requests on both ports, including a reset in mid-traffic and a
  request in the first cycle after it.
* Two accumulators driven to the positive and the negative limit, followed by
  a step back from the limit with the flag still set.

The test fails when fewer than 1,000 cycles issue on both lanes, when a limit
is never reached, or when a requester is granted fewer than 100 times.
