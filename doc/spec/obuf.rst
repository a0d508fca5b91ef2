========================
Output buffer (alk_obuf)
========================

Each output port has one output buffer. It reassembles the cells that the crossbar delivers into whole
frames, keeps them in eight class queues, tells the scheduler per class whether a maximum-size frame can
still be taken, and streams a class's oldest waiting frame into the express or preemptable channel of
``alk_port_tx`` when transmission selection fetches it. The buffer holds 512 cells of 64 bytes (32 KiB).

Cells of different inputs and classes arrive interleaved. A reassembly context exists for every input and
class (``NUM_PORTS`` x 8, so 128 in the product build), so every class is its own lane and a scheduled
frame never waits behind a best-effort frame of the same input. The first cell of a frame reserves space
for the whole frame in its class. A frame joins its class queue only when its last cell has arrived, so
frames of a class leave in the order in which they completed, and a partial frame can never block the
buffer.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``alk_obuf``
     - Local phase, init sweep, port reset and discard mode, link RAM writes, free list, cell RAM
   * - ``alk_obuf_reasm``
     - Arrival of first beats, reassembly contexts and their RAM, frame completion
   * - ``alk_obuf_queue``
     - Class queues, frame release, fetch records and flush, head refill, link RAM reads, frame RAM,
       discard events, and the space counters (``alk_obuf_space``)
   * - ``alk_obuf_egress``
     - Egress read of the cell RAM into the two channels

Ports
=====

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Core clock.
   * - ``rst``
     - in
     - 1
     - Core reset, synchronous, active high.
   * - ``port_rst``
     - in
     - 1
     - Reset of the port's MAC side (``port_rst_core``), see Port reset.
   * - ``slot_phase``
     - in
     - 3
     - Cycle within the slot, from the scheduler.
   * - ``s_cell_valid``
     - in
     - 1
     - Beat from the crossbar.
   * - ``s_cell_first``
     - in
     - 1
     - First beat of a cell.
   * - ``s_cell_data``
     - in
     - 64
     - Beat data, byte 0 of the beat at bits 7:0.
   * - ``s_cell_hdr``
     - in
     - 32
     - Cell header (``ALK_CH_*``), valid with ``s_cell_first``.
   * - ``ready``
     - out
     - 8
     - Class ``c`` can take a new frame of 32 cells.
   * - ``s_fetch_valid``
     - in
     - 1
     - Fetch request from transmission selection.
   * - ``s_fetch_ready``
     - out
     - 1
     - Fetch accepted when both are high.
   * - ``s_fetch_class``
     - in
     - 3
     - Class to fetch from.
   * - ``s_fetch_channel``
     - in
     - 1
     - Channel to stream into (``ALK_CH_EXPRESS`` or ``ALK_CH_PREEMPT``).
   * - ``s_commit_valid``
     - in
     - 1
     - The MAC accepted the first beat of a frame, one-cycle pulse.
   * - ``s_commit_class``
     - in
     - 3
     - Class of the committed frame.
   * - ``s_commit_channel``
     - in
     - 1
     - Channel of the committed frame.
   * - ``s_flush_valid``
     - in
     - 1
     - The channel's oldest uncommitted frames were flushed, one-cycle pulse, never with a commit.
   * - ``s_flush_channel``, ``s_flush_frames``
     - in
     - 1, 2
     - Channel of the flush and the number of frames it returns (1 or 2).
   * - ``m_tx_valid``
     - out
     - 1
     - Beat offered to ``m_tx_channel``.
   * - ``m_tx_ready``
     - in
     - 2
     - Channel ``ch`` can take a beat.
   * - ``m_tx_channel``
     - out
     - 1
     - Channel of the beat.
   * - ``m_tx_data``
     - out
     - 64
     - Beat data.
   * - ``m_tx_keep``
     - out
     - 8
     - Valid bytes, contiguous from bit 0, all ones except on the last beat.
   * - ``m_tx_last``
     - out
     - 1
     - Last beat of the frame.
   * - ``m_tx_user``
     - out
     - 5
     - ``ALK_TXU_CLASS``, ``ALK_TXU_PTP`` (from the cell header) and ``ALK_TXU_FIRST`` (first beat).
   * - ``head_valid``
     - out
     - 8
     - Class ``c`` has a complete frame that has not been fetched.
   * - ``head_len``
     - out
     - 8*11
     - Length in bytes of that frame, class ``c`` at ``[c*11 +: 11]``.
   * - ``head_count``
     - out
     - 4
     - Fetches accepted, modulo 16, in step with the status.
   * - ``cfg_class_min``
     - in
     - 8*10
     - Guaranteed cells per class, class ``c`` at ``[c*10 +: 10]``.
   * - ``evt_discard``
     - out
     - 1
     - One pulse per frame discarded (see Discard events).
   * - ``evt_discard_class``
     - out
     - 3
     - Class of the discarded frame, valid with ``evt_discard``.
   * - ``init_done``
     - out
     - 1
     - The free list is built.

A beat moves on ``m_tx`` when ``m_tx_valid`` and ``m_tx_ready[m_tx_channel]`` are both high. The offer is
not held: each cycle the buffer offers a beat of a channel whose ready is high, so ``m_tx_valid`` and
``m_tx_channel`` depend on ``m_tx_ready`` within the cycle, and ``m_tx_ready`` must not depend on
``m_tx_valid``.

Storage
=======

.. list-table::
   :header-rows: 1

   * - Array
     - Organization
     - Contents
   * - Cell RAM
     - 1,024 x 256, single port
     - Cell ``n`` is words ``2n`` (bytes 0 to 31) and ``2n+1`` (bytes 32 to 63). Beat ``b`` of a word is at
       bits ``[b*64 +: 64]``.
   * - Link RAM
     - 512 x 9, one read and one write port
     - Next cell of the same frame. For the last cell of a queued frame, the first cell of the next frame of
       the class queue. For a free cell, the next free cell.
   * - Frame RAM
     - 512 x 21, one read and one write port
     - Indexed by the first cell of a queued frame: its last cell, length and PTP flag.
   * - Context RAM
     - ``NUM_PORTS`` x 8 entries of 30 bits, one read and one write port
     - Per input and class: first cell, last stored cell, length and PTP flag of the frame in progress.

Each class queue is a chain of cells through the link RAM, from its oldest allocated frame to the last cell
of its newest frame, so a frame joins a queue with one link write and a queue is released with one. The
class registers hold the oldest allocated frame, the oldest frame not yet fetched with its length, PTP flag
and last cell, the last cell of the queue, and counts of frames, frames not fetched, frames committed,
frames fully read and cells. The free list is a LIFO chain through the link RAM.

Slot schedule
=============

All RAM accesses follow a fixed pattern within the slot, counted from the cycle k = 0 in which the first
beat of a cell reaches the buffer. The scheduler grants at phase 7, the ibuf sends the cell ``ALK_L_IBUF``
cycles later and the crossbar adds ``ALK_L_XBAR``, so k = 0 is ``slot_phase`` (7 + 8 + 1) mod 8 = 0. A
cell starting at any other phase is an error of the sender.

.. list-table::
   :header-rows: 1

   * - k
     - Arrival
     - Queues and release
     - Egress
   * - 0
     - Header taken, context read, free-list head read, drop decision
     - Head refill reads the frame RAM
     - Word 0 of a cell read for one channel
   * - 1
     - Free-list head advances, link from the previous cell written, context written, space reserved
     - Head refill done, ``head_count`` advances
     - Word 1 read, next-cell link read, word 0 staged
   * - 2
     - Last cell: frame RAM written and frame linked onto its class queue
     -
     - Word 1 staged, next cell taken
   * - 3
     - Word 0 written. Last cell in a discard slot: frame freed
     - Release chosen, frame RAM read
     -
   * - 4
     -
     - Link of the released frame's last cell read
     -
   * - 5
     -
     - Frame or whole class queue returned to the free list, space released
     -
   * - 6
     -
     - Fetch accepted
     - Reader loaded
   * - 7
     - Word 1 written
     - Head refill reads the link RAM
     -

The cell RAM thus sees two writes and two reads per slot, and the link RAM at most four reads and four
writes. Link RAM writes are registered and reach the RAM one cycle after the step that makes them, which
the pattern allows for: no read of that address falls in the cycle between. No two steps touch the same
register in the same cycle, so no bypass is needed. The unit keeps its own registered copy of the phase,
which must equal ``slot_phase`` in every cycle.

Reassembly
==========

A cell whose header has ``ALK_CH_FIRST`` set opens the context of its input and class and takes the head of
the free list. Every further cell of the frame takes the next free cell and is linked behind the previous
one. A cell with ``ALK_CH_LAST`` closes the context and the frame joins the tail of its class queue. The
frame's cell count is ceil(``ALK_CH_LEN`` / 64), and the sender must send exactly that many cells, in
order, one frame at a time per input and class.

Space and ready
===============

The first cell of a frame reserves r = ceil(len / 64) cells for its class. Let res(c) be the cells reserved
by class ``c`` (frames in progress, queued, fetched and not yet freed), min(c) = ``cfg_class_min[c]`` and
S = max(0, 512 - sum of min(c)), the shared pool. Then

.. code-block:: text

   avail(c)    = max(0, min(c) - res(c))
   shared_free = max(0, S - sum over d of max(0, res(d) - min(d)))
   ready[c]    = avail(c) + shared_free >= 32

A reservation is taken from the class's guaranteed part first and then from the shared pool, and a release
returns shared cells first, so the formula holds with the counters kept per class. ``ready`` is a register
and reflects a first cell in the third cycle after its first beat (``ALK_L_OBUF_READY``). A release shows in
``ready`` two cycles after it is made. ``ready`` is low until ``init_done`` and high while the port is in
reset (see Port reset).

The scheduler's first-cell lock allows at most one first cell per output that ``ready`` does not yet
reflect, and every first cell was granted while its class could take 32 cells, so a first cell always finds
room for its frame and a started frame always completes. A class that is not being served (a closed gate)
can fill its guaranteed part and the whole shared pool, and every other class still accepts frames within
its own guarantee.

``cfg_class_min`` is static configuration. Its sum must not exceed 512 (512 leaves no shared pool), and a
class's minimum may only be changed while the unit holds no cells of that class.

Head status and fetch
=====================

``head_valid[c]`` is high while class ``c`` has a complete frame that has not been fetched, and
``head_len[c]`` gives the length of the oldest such frame. A completed frame shows in the status in the
third cycle after the first beat of its last cell. ``head_count`` counts accepted fetches and completed flushes modulo 16. After a
fetch, the status of the fetched class and ``head_count`` change together in the same cycle: in the next
cycle if the fetched frame was the last of its class, otherwise in the fourth cycle after the fetch. The status of
other classes can change at any time without a change of ``head_count``. Transmission selection ignores the
status until ``head_count`` equals its own fetch count.

A fetch is accepted at k = 6 of a slot, so at most one per slot, when the unit is initialized, not in
reset or in a discard slot, the requested channel has no frame being read, the fetched class is not being
read on the other channel, ``head_valid[s_fetch_class]`` is high, the channel has fewer than four fetched
frames not yet committed and no flush is being returned. A fetch of a class whose
``head_valid`` is low is never accepted.

Egress
======

Each channel has a reader that follows the fetched frame's chain, and a staging buffer of four words. One
cell per slot is read, both words at k = 0 and k = 1. When both channels have a frame and room for a cell,
the cells alternate between them, so each channel gets at least half of the read bandwidth. The output bus
carries one beat per cycle and alternates between the channels beat by beat when both can move one. The
first beat of a fetched frame can leave four cycles after the fetch.

A fetched frame stays allocated until it has been read completely and committed. ``s_commit_valid`` with a
class and channel commits the oldest uncommitted fetched frame of the channel, which is also the oldest of
its class. The oldest fetched frame of a class is
freed once it is both read and committed: its chain is linked onto the free list with one write at k = 5 and
its reservation is released. One frame is freed per slot, the classes taking turns.

A class is read on one channel at a time, so its frames are read and committed in fetch order.
Transmission selection must move a class to the other channel only once none of its frames is in flight.

Port reset
==========

A reset of the port's MAC domain raises ``port_rst``. While it is high the unit offers no beat and accepts
no fetch, abandons the frames being read, clears both staging buffers, holds ``head_count`` at 0 and
ignores ``s_commit_valid``. Every uncommitted fetched frame is returned to the head of its class queue in
fetch order and then discarded with the rest of the queue, so the return itself is never seen at the ports.

The reset also starts discard mode, which is decided per slot from the state at k = 7 of the slot before.
Discard mode lasts from the rise of ``port_rst`` while ``port_rst`` is high or any class queue still holds
frames, and for 32 cycles after that. In a discard slot:

* One class queue, the lowest that holds frames, is freed whole at k = 5. Its frames that were never
  committed are counted on ``evt_discard``. Committed frames are freed without a count.
* A frame whose last cell arrives is freed at once and counted.
* A first cell opens a discarded frame. None of its cells are stored and nothing is reserved, and the frame
  is counted when its last cell arrives, even if that is after the reset.
* No fetch is accepted.

``ready`` is held high while ``port_rst`` is high and until every class queue is empty, so that the fabric
does not hold traffic for a dead port. The 32 cycles that follow cover the first cells that were granted on
that forced ready and are still in the ibuf and crossbar. A flush that has started always finishes, also
after ``port_rst`` falls, so every frame that was queued or fetched and uncommitted at the reset is
discarded. Frames whose first cell arrived before the reset and whose last cell arrives after discard mode
are kept. A frame whose first cell arrives after discard mode is stored as usual, so frames that were
still waiting in an input buffer when discard mode ended are delivered once the port transmits again.

Discard events
--------------

Every discarded frame gives exactly one ``evt_discard`` pulse with its class on ``evt_discard_class``.
Discards are counted per class as they are made (a whole class queue at k = 5, a frame completed in a
discard slot at k = 3, a frame that was never stored at k = 2) and reported one per cycle, lowest pending
class first, so the pulses lag the discards they report.

The lag is bounded because the drain is faster than any source of discards. The frames held in the
buffer, together with the discards still pending, never exceed 513, since a first cell or an unstored
last cell adds at most one per slot and the drain takes one per cycle. A discard therefore waits for at
most 513 others plus one per slot that arrive while it waits, which is at most 587 cycles. The class
queues of a port reset are released within 72 cycles of the rise of ``port_rst`` (the next discard slot,
then one queue per slot), so every frame that a port reset discards has been reported within 660 cycles
of the rise.

Channel flush
=============

Each channel keeps a record of every fetched frame not yet committed, in fetch order, with its class, first
and last cell, length and PTP flag. A fetch adds one and a commit removes the oldest. When the launcher's
final check refuses a fetched frame, it flushes the channel's oldest uncommitted frames, one or two, and
every fetched uncommitted frame of their classes is among them. The flush leaves the launcher only once
every earlier fetch is reflected in ``head_count``, and it reaches the unit behind every commit of the
frames launched before it.

On ``s_flush_valid`` the flushed records leave the channel's record queue at once, so the commits that
follow find their own frames. Then, at k = 4 of the following slots, one record per slot, each class gets
its frames back: the oldest returned frame of the class becomes its head again (fetch pointer, last cell,
length and PTP flag), and its unfetched count grows by one per returned frame. The returned frames are
still linked in their class queue, so they become unfetched again in their original order ahead of every
later frame. At the first k = 4 with no record left, ``head_count`` advances by one. No fetch is accepted
from the flush until then.

A returned frame that has been read completely is taken out of the class's read count. A frame can still be
being read only if it is the newest fetched frame of the channel. Then its read does not count when it ends,
and its remaining beats still go to ``alk_port_tx``, which drops them. A port reset clears the records and a
pending flush.

Core reset and initialization
=============================

``rst`` clears all control state. After it, the unit writes the free list into the link RAM, one cell per
cycle, and raises ``init_done`` 513 cycles after ``rst`` falls. Until then ``ready`` is low and no fetch is
accepted, and no cell may arrive. The cell, frame and context RAMs need no initialization.

Performance
===========

.. list-table::
   :header-rows: 1

   * - Item
     - Figure
   * - Cells in
     - One per slot, every slot
   * - Cells out
     - One per slot over both channels, one beat per cycle on the output bus
   * - Fetches, releases
     - One per slot each
   * - ``ready`` after a first cell
     - 3 cycles
   * - Frame in head status after its last cell
     - 3 cycles
   * - First beat after a fetch
     - 4 cycles

Caller errors
=============

The bound checker ``alk_obuf_chk`` asserts the caller's side as well: cells start only at k = 0, last eight
beats and arrive only after ``init_done``, a frame brings exactly its cell count, a pending fetch is held
with its class and channel, and a commit always has a fetched uncommitted frame. A commit without one
would let a frame be freed before the MAC started it. The unit does not guard against it.

Assertions
==========

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``a_reserve_fits``
     - A first cell finds room for its whole frame.
   * - ``a_pop_nonempty``
     - A cell is never taken from an empty free list.
   * - ``a_cells_conserved``
     - Free cells, queued cells and cells of frames in progress add up to 512 in every cycle.
   * - ``a_space_conserved``
     - Reserved cells equal queued cells plus reservations of frames in progress.
   * - ``a_stored_within_reserved``
     - Frames in progress never store more cells than they reserved.
   * - ``a_shared_sum``, ``a_space_bound``
     - The shared count matches the per-class counts, and reservations never exceed 512.
   * - ``a_fetch_has_frame``, ``a_commit_has_frame``
     - A fetch is accepted only with a frame, and a commit only with a fetched frame.
   * - ``a_head_count_step``
     - ``head_count`` moves by at most one per cycle outside reset.
   * - ``a_tx_ready``, ``a_tx_keep``
     - A beat is offered only to a ready channel, with contiguous keep.
   * - ``a_quiet_in_reset``, ``a_ready_in_reset``, ``a_quiet_in_init``
     - No beat and no fetch in reset, ``ready`` high in port reset and low before ``init_done``.
   * - ``a_discard_pending``, ``a_discard_reported``
     - Discards not yet reported never exceed 513, and one is reported in every cycle while any is
       pending.
   * - ``a_record_room``, ``a_commit_record``
     - A fetch finds room for its record, and a commit matches the class of its channel's oldest record.
   * - ``a_flush_records``, ``a_flush_alone``, ``a_no_fetch_in_flush``
     - A flush returns at most the channel's uncommitted frames, never comes with a commit or during
       another flush, and no fetch is accepted while it is returned.

Verification
============

``tb_obuf`` drives the unit with its own model. The crossbar side interleaves frames from all 16 inputs and
all classes cell by cell. It starts a frame only when the ``ready`` sample that the scheduler would use
(two cycles before phase 0) was high and the first-cell lock allows it. The egress side fetches by strict
priority (class 7 first) on a random channel, keeping a class on one channel while it has frames in flight,
applies random back-pressure per channel, and commits each frame a random delay after its first beat.
Every beat is checked against the model for data, keep, last, class, PTP and first, and frames are checked
in order within each class and within each input and class. Whenever ``head_count`` equals the model's
fetch count, ``head_valid`` and ``head_len`` are checked against the model's class queues. ``ready`` is
checked in every cycle against two bounds computed with the formula above: it must be low three cycles
after the reservations, with releases at the earliest time the unit may make them, say there is too little
room, and high when the reservations, with releases at the latest time, say there is room. At the end every
cell must be free, every ``ready`` high, no ``head_valid`` set and the ``evt_discard`` count equal to the
model's. Every discard of the model waits in a queue of its class for its event: a pulse whose class
has no discard waiting fails, as does a pulse that comes more than 662 cycles after the model's discard
or a discard never reported. The model makes its discards at the reset and at the last cell, never after
the unit.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
     - Frames delivered, discarded, cut off
     - Status and ready checks
   * - ``obuf_random``
     - 400 frames of 64 to 2,000 bytes, all classes, 70% ready per channel.
     - 400, 0, 0
     - 244,978 and 261,304
   * - ``obuf_small``
     - 1,200 frames of 64 to 80 bytes with 20% ready per channel, so the buffer fills with one- and
       two-cell frames.
     - 1,200, 0, 0
     - 289,657 and 396,675
   * - ``obuf_limits``
     - Class 0 is not served and fills its minimum and the shared pool while class 5 keeps flowing within
       its guarantee. Then class 5 is closed at its minimum with the shared pool full, and both must show
       ``ready`` low. Then all classes drain.
     - 700, 0, 0
     - 188,365 and 258,603
   * - ``obuf_noshared``
     - Minimums of 64 cells for every class, so there is no shared pool, 50% ready per channel.
     - 400, 0, 0
     - 432,845 and 432,159
   * - ``obuf_reset``
     - A long port reset in mid-stream with a committed frame still being read, uncommitted fetched
       frames and frames in progress, with traffic arriving during the reset. Then a two-cycle reset with
       at least six classes queued.
     - 236, 63, 1
     - 233,245 and 232,954
   * - ``obuf_reset_full``
     - The MAC stops. Commits are withheld and each channel takes 48 beats, so the buffer fills until the
       shared pool is used up, with uncommitted fetched frames of which at least one has been read
       completely. No new frame starts, and once every frame in progress has completed the port is reset
       for 41 cycles (12 MAC cycles). 300 cycles later the free cells, every class's reserved cells and
       room for a new frame, ``ready``, ``head_valid``, ``head_count`` and the discard count must equal
       the model's idle values. The same fill then runs again before the MAC resumes.
     - 256, 44, 0
     - 126,056 and 133,665
   * - ``obuf_random_init``
     - ``obuf_reset`` from a random initial state of the unit's registers and RAMs.
     - 216, 82, 2
     - 173,881 and 211,675
   * - ``obuf_random4``
     - ``obuf_random`` on the 4-port build.
     - 400, 0, 0
     - 279,852 and 271,829
   * - ``obuf_flush``
     - 600 frames with 30% ready per channel and commits up to 120 cycles late. In about one cycle in five
       in which the launcher could, the testbench flushes the oldest one or two uncommitted frames of a
       channel, as the launcher would (every fetched uncommitted frame of their classes among them). The
       model returns them to the head of their class queues, and each must be sent again in order.
     - 600, 0, 0; 157 flushes of 168 frames, 160 of them still being read
     - 1,191,152 and 1,248,482
   * - ``obuf_drain``
     - 300 one-cell frames are queued, then drained with both channels ready, except that channel 1 is
       stalled for the first 800 cycles. The drain must take at most 8 cycles per frame plus the stall, and
       channel 0 must carry at least 90 frames during the stall. Measured: 2,433 cycles, 95 frames.
     - 300, 0, 0
     - 63,896 and 81,944
   * - ``obuf_reset_burst``
     - With no class minimums and the egress stopped, one-cell frames of all classes fill the buffer until
       ``ready`` falls. A port reset of 41 cycles then discards all of them at once, and 219 more frames
       are delivered after it. Every discard event must match a model discard of its class. Measured: the
       longest lag 492 cycles (69 in ``obuf_reset``, 71 in ``obuf_reset_full``).
     - 219, 481, 0
     - 91,444 and 139,120

A frame that is cut off was committed and then abandoned by a port reset, and is neither delivered nor
counted. The whole set takes about 25 seconds of simulation. Before the channel flush was added, the
testbench also ran under Verilator with assertions on, where the six tests on ``tb_obuf`` together reached
every line of the three RTL files and every branch but one, the clamp of the free shared count, which only
a minimum changed under traffic can reach. With the flush, Verilator's line coverage of ``obuf_random``,
``obuf_small``, ``obuf_limits``, ``obuf_noshared``, ``obuf_drain``, ``obuf_init``, ``obuf_reset_full`` and
``obuf_flush`` reaches every line of ``alk_obuf_egress`` and ``alk_obuf_space`` and 321 of the 328 lines
of ``alk_obuf`` with coverage points, every flush line among them. These figures were taken before the
reassembly and the class queues moved out of ``alk_obuf`` into modules of their own. The seven others free a frame that
completes in discard mode. ``obuf_reset`` reaches them in the simulator, but under Verilator its random
stream differs and it stops at its own check that six classes are queued before the short reset.

Synthesis of the unit alone at the ASAP7 slow corner, with the RAMs as macros and before the flush was
added, gave about 26,000 cells and estimated the 1.875 ns clock met with almost no margin. The latest paths
are the combinational ``m_tx`` output and the space counters.
