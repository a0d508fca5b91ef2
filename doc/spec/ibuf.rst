Input buffer (alk_ibuf)
=======================

Each input port has one input buffer. It stores every received frame as a
chain of 64-byte cells in its own 64 KiB cell RAM, waits for the frame's
lookup verdict, and then either frees the chain or queues one descriptor per
destination in the virtual output queue (VOQ) of that output and class. The
descriptors of a multicast frame share one chain, and a reference count frees
the chain once the last copy has left. The buffer tells the scheduler which
VOQs can send, and on a grant it delivers the head cell of the granted VOQ to
the crossbar a fixed eight cycles later. Admission limits on cells and
descriptors decide which frames are kept, and per-class thresholds drive the
PFC and PAUSE request lines of the port.

The buffer runs in the core clock domain. Only the flow control requests are
in the MAC domain of the port.

Ports
-----

===================== ===== ============================== =====================================================
Port                  Dir   Width                          Description
===================== ===== ============================== =====================================================
``clk``, ``rst``      in    1                              core clock and synchronous core reset
``mac_clk``           in    1                              MAC clock of the port
``port_rst_mac``      in    1                              port reset in the MAC domain
``slot_phase``        in    3                              cycle within the slot, from the scheduler
``s_beat_*``          in    valid, data 64, keep 8,        received beats, one per cycle at most, never
                            last, error                    back-pressured
``s_verdict_valid``   in    1                              one-cycle verdict pulse, one per frame in frame order
``s_verdict_data``    in    ``ALK_VER_W``                  verdict (``ALK_VER_*``)
``obuf_ready``        in    ``NUM_PORTS*8``                ready flag of each (output, class)
``elig``              out   ``NUM_PORTS*8``                VOQ can send its head cell now
``head_first``        out   ``NUM_PORTS*8``                head cell starts a frame
``head_last``         out   ``NUM_PORTS*8``                head cell ends a frame
``elig_after``        out   ``NUM_PORTS*8``                VOQ stays eligible once the head cell is gone
``grant_valid``       in    1                              grant pulse at slot phase 7
``grant_out``         in    4                              granted output
``grant_class``       in    3                              granted class
``m_cell_*``          out   valid, first, data 64, hdr 32  granted cell towards the crossbar
``pause_req``         out   8                              per-class request in the MAC domain
``cfg_*``             in    see below                      admission and flow control settings
``evt_drop``          out   1                              one pulse per frame dropped by admission
``evt_drop_class``    out   3                              class of that frame, valid with ``evt_drop``
``evt_pfc``           out   1                              pulse: a PFC request of some class was raised
``evt_pause``         out   1                              pulse: a PAUSE request was raised
``init_done``         out   1                              high once the reset sweep has finished
===================== ===== ============================== =====================================================

Bit ``o*8+c`` of each VOQ vector belongs to output ``o`` and class ``c``.
The parameter ``PORT_ID`` gives the port number that is written into the
source field of every cell header.

Memories
--------

===================== ============== ==================== ===============================================
Array                 Organization   Wrapper              Contents
===================== ============== ==================== ===============================================
cells                 2,048 x 256    ``alk_ram_sp``       two words per cell, beats 0 to 3 in word 0
cell links            1,024 x 10     ``alk_ram_1r1w``     next cell of a frame, and the free list
descriptors           2,048 x 38     ``alk_ram_1r1w``     first and last cell, cell count, length, DE, PTP
descriptor links      2,048 x 16     ``alk_ram_1r1w``     next descriptor of the VOQ and its cell count
descriptor pool       2,048 x 11     ``alk_ram_1r1w``     free descriptor numbers, as a FIFO
reference counts      1,024 x 5      ``alk_ram_1r1w``     copies still to send, indexed by first cell
===================== ============== ==================== ===============================================

Each VOQ keeps its head and tail descriptor, its head cell number, the
position of that cell in its frame, the first and last flags and a flag for
more than one queued descriptor in flops, so that a grant needs no RAM read
before the cell address is known.

The descriptor and descriptor link arrays are built with the input register
of the RAM wrapper. The descriptor of a grant is chosen among all VOQs in the
grant cycle, and the register lets that choice reach the macros without
driving their pins in the same cycle. Both arrays therefore answer two cycles
after a read.

Slot schedule
-------------

The cell RAM is single-ported and is shared on a fixed pattern within the
eight-cycle slot. Two word writes and two word reads per slot match the
largest input rate (one beat per cycle) and the one cell per slot that the
crossbar can take.

===== ================================ ==================================================
Phase Cell RAM                         Other fixed uses
===== ================================ ==================================================
0                                      VOQ update after the grant, descriptor release
1     read word 1 of the cell in send  VOQ head moves on to its next frame
2                                      end of copy, reference count read, descriptor
                                       read for the next frame of the VOQ
3     write one staged word            reference count write back
5     read word 0 of the next cell
7     write one staged word            grant, cell link, descriptor and descriptor
                                       link read, no descriptor enqueue
===== ================================ ==================================================

Descriptors are not enqueued at phases 7 and 0, the cycles in which a grant
reads and updates the VOQ state. An enqueue at phase 1 can meet the move of
the head to the next frame of the same VOQ. It changes only the tail, the
link behind it and the flag for more than one descriptor, so both take
effect.

Receive path
------------

Beats are packed four to a 256-bit word in an assembly register. A word is
passed to a four-entry staging FIFO when its fourth beat or the frame's last
beat arrives, and the staging FIFO writes one word at each of phases 3 and 7.
A new cell is taken from the free list at the first beat of the frame and at
every eighth beat after it, and the link from the previous cell is written in
the next cycle.

The staging FIFO cannot fill as long as every frame of ``b`` beats, together
with the idle cycles up to the next frame, spans at least ``4*ceil(b/4)``
cycles, which is at most three cycles more than its beats. Input at the MAC
rate of one beat per 3.4 cycles always meets this.

A frame is truncated when one of the following occurs while it is received.
Its remaining beats are ignored, the cells it already holds stay in its chain,
and the frame is dropped at its verdict.

* No free cell is available when a cell is needed.
* The staging FIFO is full when a word must be stored.
* The frame needs a 33rd cell.

At the last beat a frame record (first and last cell, cell count, byte count,
error flag, truncation flag) enters a 16-entry FIFO of frames that wait for
their verdict. The byte count is taken from the beats, not from the verdict.

Verdicts
--------

Verdicts enter a 16-entry FIFO and are matched with frame records in order.
A frame shorter than 64 bytes (a runt) gets no verdict, because the receive
unit sends no header for it. Its record is marked as a runt, it is taken
without a verdict and its chain is freed, with ``evt_drop`` low, so runts at
line rate leave the verdict FIFO untouched.
A frame is processed once its verdict has arrived and its last word has left
the staging FIFO, so a cell is never granted before it is in the RAM. The
engine takes the frame in cycle ``s``, evaluates the admission rules on the
counts of cycle ``s+1``, and in cycle ``s+2`` either frees the chain or
accepts the frame. An accepted frame then enqueues one descriptor per cycle,
lowest output first, skipping phases 7 and 0. The next frame can be taken
once the last descriptor is enqueued.

A frame to all fifteen other outputs is finished within 26 cycles. At 64 B
frames and line rate a verdict arrives every 35.8 cycles, so the engine keeps
up and the verdict FIFO only holds verdicts that arrive before their frames
have been written. The frame FIFO holds frames whose verdict is late, so the
verdict latency must stay below 16 frame times (1.07 us at 64 B frames).

Admission
---------

The rules use the following quantities. All counts cover accepted frames only.
The cells of a frame that waits for its verdict leave the free list but are
counted in none of them.

=================== ====================================================================
Symbol              Meaning
=================== ====================================================================
``n``               cells of the frame, ``ceil(length/64)``
``k``               destinations, the bits of ``MASK`` below ``NUM_PORTS``
``c``               ``CLASS`` of the verdict
``C[c]``, ``C``     cells held by class ``c``, and by all classes
``D[c]``, ``D``     descriptors held by class ``c``, and by all classes
``Q[o][c]``         cells of VOQ ``(o, c)`` not yet granted
``L``               VOQ limit, ``(1024 - C) >> cfg_voq_alpha``
=================== ====================================================================

The frame's outcome is the first of these that applies.

1. The verdict has ``DROP`` set, the last beat carried ``error``, or ``k`` is
   zero. The chain is freed and ``evt_drop`` stays low.
2. The frame was truncated. It is dropped.
3. ``D + k > 2048``. It is dropped, whatever its class.
4. The class is lossy (its bit in ``cfg_lossless_mask`` is clear) and the
   cell rule or the descriptor rule fails. It is dropped.
5. Otherwise the frame is accepted.

The cell rule fails when ``C[c] + n > cfg_cell_min[c]`` and at least one of
the following holds.

* ``C[c] + n > cfg_cell_max[c]``
* the frame is drop eligible (``DE``) and ``C + n > cfg_de_limit``
* ``Q[o][c] + n > L`` for some destination ``o``

The descriptor rule fails when ``D[c] + k > cfg_desc_min[c]`` and
``D[c] + k > cfg_desc_max[c]``.

A frame that keeps its class within the cell minimum is therefore exempt from
the maximum, the DE limit and the VOQ limit. Lossless classes are only
dropped by rules 2 and 3, which the flow control thresholds must keep from
happening. A dropped frame is dropped whole, and ``evt_drop`` pulses once for
it in the cycle after the decision.

On acceptance ``C[c]`` and ``C`` grow by ``n`` and ``D[c]`` and ``D`` by ``k``,
visible from the cycle after the decision. ``Q[o][c]`` grows by ``n`` for
every destination, visible from the second cycle after the decision, because
the 128 VOQ counters are updated from registers. The next frame is checked
three cycles after a decision at the earliest, so it always sees all of them.
The counts shrink as follows.

* ``Q[o][c]`` drops by one from the second cycle after each grant of the VOQ.
* ``D[c]`` and ``D`` drop by one from the second cycle after the grant of a
  copy's last cell.
* ``C[c]`` and ``C`` drop by ``n`` from the 14th cycle after the grant of the
  last cell of the last copy, once its second word has been read and its
  reference count has reached zero.

The guarantees hold only for a consistent configuration. The cell maximums of
the lossy classes and the cells that lossless classes can reach before their
XOFF takes effect must together stay below 1,024, and likewise for
descriptors against 2,048. Frames waiting for their verdict also hold cells,
normally those of the one or two frames within the verdict latency, and the
same margin must cover them.

Queues and reference counts
---------------------------

An accepted frame sets its reference count to ``k`` in the decision cycle. A
descriptor is taken from the pool for each destination and written with the
chain's first and last cell, cell count, byte count, DE and PTP bits. If the
VOQ is empty the descriptor becomes its head and the head cache is loaded,
otherwise it is linked behind the tail.

When the last cell of a copy has been read from the cell RAM (phase 2 of the
slot in which it is sent), the reference count is read and written back one
lower in the next cycle. A count that reaches zero frees the whole chain. The
chain joins the tail of the free list with one link write, so freeing takes
one cycle whatever the frame length. The descriptor itself returns to the
pool in the cycle after the grant of the copy's last cell.

The free list is a linked list through the cell link RAM. Up to four popped
cells wait in flops for the receive path, and a pop needs one link read, so
cells are popped at most every other cycle and never at phase 7.

Eligibility
-----------

For every VOQ the four outputs are combinational functions of flops.

* ``elig`` is set when the VOQ holds a cell and either the head cell continues
  a frame or ``obuf_ready`` of that output and class is high.
* ``head_first`` and ``head_last`` give the head cell's position in its frame.
* ``elig_after`` is set when the head cell does not end its frame, or when it
  does and the VOQ holds another frame and ``obuf_ready`` is high.

``obuf_ready`` is registered once, and a change of it in cycle ``t`` is
reflected in the outputs from cycle ``t+2``. A grant in cycle ``G`` is
reflected from ``G+2``, or from ``G+3`` when the granted cell ends its frame
and the VOQ holds another frame, because the head of that frame comes from
the descriptor link. The scheduler samples the outputs only at phase 0, so
both are in place by its next sample. Every class is its own lane, so the cells of one VOQ
leave in order and one frame at a time, while VOQs of one output interleave
freely.

Grant and delivery
------------------

A grant at phase 7 in cycle ``G`` must name an eligible VOQ. The head cell
leaves on ``m_cell_*`` in cycles ``G+8`` to ``G+15``.

============ =======================================================================
Cycle        Action
============ =======================================================================
``G``        head cache read, next cell link or next descriptor link read,
             descriptor read for the cell header
``G+1``      VOQ head updated or VOQ emptied, descriptor released if the cell
             ends the copy
``G+2``      descriptor fields taken for the cell header, VOQ head moved on to
             the next frame if the cell ends its frame
``G+5``      first cell number of the VOQ's next frame loaded
``G+6``      word 0 read
``G+8``      beat 0 with ``m_cell_first`` and ``m_cell_hdr``
``G+10``     word 1 read
``G+11``     end of copy, reference count read if the cell ends the copy
``G+15``     beat 7
============ =======================================================================

The cell header carries ``ALK_CH_FIRST``, ``ALK_CH_LAST``, ``ALK_CH_SRC``
(``PORT_ID``), ``ALK_CH_CLASS``, ``ALK_CH_LEN`` (the byte count), ``ALK_CH_PTP``
and ``ALK_CH_DE``. The other header bits are zero, and the header is zero on
beats 1 to 7. Bytes of a last cell beyond the frame's end are undefined.

Flow control
------------

In PFC mode (``cfg_pause_mode`` low) each lossless class ``c`` has an XOFF
state. It is set when ``C[c] >= cfg_cell_xoff[c]`` or
``D[c] >= cfg_desc_xoff[c]`` and cleared when ``C[c] <= cfg_cell_xon[c]`` and
``D[c] <= cfg_desc_xon[c]``. Lossy classes never request. In PAUSE mode a
single state is computed the same way from ``C`` and ``D`` against the class 0
thresholds, and all eight bits follow it whatever the lossless mask.

The states are registered in the core domain and pass a two-flop
synchronizer in the MAC domain. ``pause_req`` is a register in the MAC
domain that takes the synchronized request at the end of a MAC cycle in
which it has the same value as in the cycle before. This keeps the bits of
one change together when their synchronizers resolve a cycle apart, as the
eight equal bits of PAUSE mode must be. A change reaches ``pause_req`` one
core cycle and three to four MAC cycles after the counts cross.

``pause_req`` goes to transmission selection, which decides when each change
reaches the port's ``pfc_req`` and holds every value of ``pfc_req`` for 24
MAC cycles (Transmit pacing, interface specification). ``pause_req`` itself
has no hold.

For the counters, ``evt_pfc`` pulses one core cycle after a cycle in which
some bit of the core-side request rose in PFC mode, and ``evt_pause`` after
one in which the request rose in PAUSE mode. A switch of the mode that raises
bits counts as a raise in the new mode.

The XOFF levels must leave room, in cells and in descriptors, for every
frame that can arrive between the counts crossing XOFF and the link partner
stopping. The interface specification (Lossless flow control) gives that
round trip part by part, 7,667.5 ns on a 100 m link, with the headroom it
needs and the configurations in which it fits. The reset levels of every
class, XOFF 256 and XON 128 in cells and XOFF 224 and XON 96 in descriptors,
are those of one lossless class whose 64 B frames are flooded to fifteen
outputs. Such a frame takes one cell and fifteen descriptors, so the
descriptor level is usually the one that fires first.

Configuration
-------------

==================================== ======= ==========================================
Input                                Width   Meaning
==================================== ======= ==========================================
``cfg_lossless_mask``                8       classes that admission never drops
``cfg_pause_mode``                   1       PAUSE instead of PFC
``cfg_cell_min``, ``cfg_cell_max``   8 x 11  cell minimum and maximum per class
``cfg_cell_xoff``, ``cfg_cell_xon``  8 x 11  cell flow control levels per class
``cfg_desc_min``, ``cfg_desc_max``   8 x 12  descriptor minimum and maximum per class
``cfg_desc_xoff``, ``cfg_desc_xon``  8 x 12  descriptor flow control levels per class
``cfg_de_limit``                     11      limit on ``C`` for drop-eligible frames
``cfg_voq_alpha``                    4       shift of the VOQ limit
==================================== ======= ==========================================

Settings are used as they are in each cycle, except ``cfg_voq_alpha``, which
is registered once because it reaches sixteen compares. A change takes effect
for the next frame that is checked and at the next flow control evaluation.

Reset
-----

``rst`` clears all control state and discards every stored frame. The buffer
registers ``rst`` once and resets itself from that copy, so that the core
reset drives one flop per buffer, and every reset action takes place a cycle
after ``rst``. After the release a sweep links all 1,024 cells into the free
list and writes all 2,048 descriptor numbers into the pool. ``init_done``
rises 2,049 cycles after the release. Beats and verdicts are ignored until then, and the first beat can
arrive in the first cycle in which ``init_done`` is high.

``port_rst_mac`` sets ``pause_req`` to all ones while it is asserted, so the
partner is never released by a reset, and the synchronized request is taken
in the first cycles after it. It touches nothing else. A frame cut short by a port reset reaches the buffer as a frame whose
last beat carries ``error`` and is freed at its verdict.

Verification
------------

The bound checker asserts that the free list, the spare cells and the used
count always add up to 1,024, that descriptors in the pool and in use add up
to 2,048, and that every cell is allocated once and freed once (a shadow of
the chain links walks each chain as it is freed). It also checks that no
FIFO overflows, that grants come at phase 7 and name an eligible VOQ, and
that every granted cell leaves exactly eight cycles later for eight cycles.
It checks that the flag for more than one descriptor equals the comparison
of head and tail in every valid VOQ, and that the free cell count kept for
the VOQ limit is always ``1024 - C``. In the MAC domain it checks that
``pause_req`` is all ones in reset and takes only a value that the
synchronizers showed in two cycles in a row.

The unit testbench drives random frames and verdicts, grants eligible VOQs at
random as a scheduler would, and checks every delivered cell against its own
model: order within each VOQ, header fields and every valid byte. Its model
applies the admission rules above and predicts every drop. Each test ends by
draining the buffer and requires all cells and descriptors to be free and
the number of ``evt_drop`` pulses to equal the model's drops.

============== ==========================================================================
Test           Purpose
============== ==========================================================================
random         mixed frame lengths, classes, unicast and multicast, verdict drops and
               errors, ready flags toggling
mcast          mostly multicast short frames, reference counts and chain freeing
hotspot        single-cell frames into one or two VOQs granted every slot, enqueues
               meeting grants
limits         six rounds of small random limits with grants held, every rule reached at
               least once, minimums above maximums, then cells running out for a
               lossless class
lossy_flood    64 B frames to fifteen outputs with grants held, descriptors run out at
               frame 137, then exactly the last descriptor is used
pfc_flood      a lossless class floods 64 B frames to fifteen outputs while two are
               never granted, the sender obeys ``pause_req`` after 64 MAC cycles, and no
               frame may be lost
burst          back-to-back frames of 64 B to 260 B that fill the staging FIFO, with
               the model predicting every truncation from the slot schedule
pause          PFC levels per class, on cells and on descriptors, and PAUSE mode on the
               totals, compared exactly with the model at quiet points while filling and
               draining in steps
reset          core reset in mid-traffic, a beat in the first cycle of ``init_done``,
               MAC reset with ``pause_req`` asserted, all ones in the reset
pfc_hold       two lossless classes at XOFF 1 and XON 0, so that every frame raises
               and lowers its class, first at random gaps, then one frame at a time
               with the drain in steps, then PAUSE mode at random gaps. More than ten
               changes of ``pause_req`` must come within 24 MAC cycles of the one
               before, since the hold is transmission selection's, the eight bits
               must be equal in PAUSE mode, and ``pause_req`` must equal the model at
               every quiet point
============== ==========================================================================

Wherever the testbench compares ``pfc_req`` with the model, it first waits 28
MAC cycles, more than the longest time a change takes to reach ``pfc_req``
(one core cycle and 26 MAC cycles). Before
the hold, ``pfc_hold`` failed with changes one MAC cycle apart.

All ten tests pass with the seeds they are registered with and with seeds 11
to 25. The random, burst and reset tests start from a random state of every
flop in the buffer.

Implementation
--------------

Synthesis of the 16-port build at the slow corner, before layout, gives the
following figures.

==================== ====================================
Item                 Result
==================== ====================================
standard cells       46,700
registers            10,000
core clock 1.875 ns  met by the estimate
==================== ====================================
