=====================
Alkanet-TSN interface
=====================

The block is ``alk_switch``. It connects ``NUM_PORTS`` MAC clients (16 in the product, 4 in the reduced build
used for layout and proofs) to an input-queued cell fabric, and is managed through one AXI4-Lite slave. Every
port vector is flattened: the field of port ``p`` occupies bits ``[p*W +: W]`` of a vector whose per-port
width is ``W``. Per-class vectors hold class ``c`` of port ``p`` at bit ``p*8 + c``.

Clocks and resets
=================

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Domain
     - Meaning
   * - ``clk_core``
     - in
     - 1
     - core
     - Core clock, 533.33 MHz (1.875 ns).
   * - ``rst_core``
     - in
     - 1
     - core
     - Synchronous reset of the core domain, active high.
   * - ``mac_clk``
     - in
     - N
     - MAC p
     - MAC client clock of each port, 156.25 MHz (6.4 ns), asynchronous to the core and to each other.
   * - ``mac_rst``
     - in
     - N
     - MAC p
     - Synchronous reset of each MAC domain, active high.

A reset must be held for at least three cycles of its own clock, and the clocks must run during reset. After
power-up, ``rst_core`` and every ``mac_rst`` must be asserted together before the first release, because the
flops of a MAC domain are otherwise unknown until a reset reaches them. Afterwards each reset may be asserted
alone.

Each reset reaches the logic through a tree of registers, one at the top of the block and one in each unit or
in each port slice of a unit, so the logic follows the reset with a fixed latency. A latency of n cycles means
that the logic is first reset at the n-th edge after the first edge that samples the reset high, and runs
from the n-th edge after the first edge that samples it low. The stream gates of the policer take one more
register, which is why a reset must be held for three cycles: every register of the trees then holds a known
value before the reset is released.

.. list-table::
   :header-rows: 1

   * - Reset
     - Logic
     - Latency
   * - ``rst_core``
     - core domain
     - 2 core cycles, 3 for the stream gates
   * - ``rst_core``
     - core half of every port
     - 2 core cycles
   * - ``mac_rst[p]``
     - MAC domain p, which is also held by the port reset below
     - 2 cycles of ``mac_clk[p]``
   * - port reset of port p
     - core half and MAC half of port p
     - 1 core cycle and 2 cycles of ``mac_clk[p]`` after the port reset changes, as described under Resets

The master time counts from zero from the first core cycle in which the core logic runs, 2 core cycles after
``rst_core`` is released. From the first cycle in which a reset is high until its logic runs again, the
outputs of that domain that carry a transfer or a request are held low, so that no port accepts or offers a
transfer while the reset is still on its way to the logic: ``s_rx_tready``, ``m_txe_tvalid``,
``m_txp_tvalid``, ``tx_hold`` and ``pfc_req`` of port p for ``mac_rst[p]`` and the port reset, and
``s_axil_awready``, ``s_axil_wready``, ``s_axil_bvalid``, ``s_axil_arready``, ``s_axil_rvalid``, ``irq`` and
``pps`` for ``rst_core``.

Receive channels
================

Each port has one AXI4-Stream slave in its MAC domain.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width per port
     - Meaning
   * - ``s_rx_tvalid``
     - in
     - 1
     - Beat valid.
   * - ``s_rx_tready``
     - out
     - 1
     - Beat accepted. Low only while the port or the core is in reset or the core is still initializing.
   * - ``s_rx_tdata``
     - in
     - 64
     - Frame bytes, byte 0 of the frame in bits 7:0 of the first beat.
   * - ``s_rx_tkeep``
     - in
     - 8
     - Valid bytes. All ones except on the last beat, where it is contiguous from bit 0.
   * - ``s_rx_tlast``
     - in
     - 1
     - Last beat of the frame.
   * - ``s_rx_tuser``
     - in
     - 2
     - Bit 0: frame error, valid with ``tlast`` (the MAC saw a bad FCS, a code error or an underrun). Bit 1:
       express marker, valid on the first beat.

The MAC delivers the frame from the destination address to the FCS inclusive, without preamble. Gaps inside a
frame (``tvalid`` low) are allowed. The switch never back-pressures a running port, so the MAC may hold
``tvalid`` high on every cycle. Frames shorter than 64 bytes are runts and frames longer than the port's
maximum length are too long. Both are dropped and counted. Frame lengths count every byte up to and including
the FCS. A frame never leaves by the port it was received on, so a flood or a table entry that names that
port leaves it out.

Transmit channels
=================

Each port has two AXI4-Stream masters in its MAC domain, express (``m_txe_*``) and preemptable
(``m_txp_*``), into an IEEE 802.3br MAC merge sublayer.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width per port
     - Meaning
   * - ``m_txe_tvalid``, ``m_txp_tvalid``
     - out
     - 1
     - Beat valid.
   * - ``m_txe_tready``, ``m_txp_tready``
     - in
     - 1
     - Beat accepted by the MAC.
   * - ``m_txe_tdata``, ``m_txp_tdata``
     - out
     - 64
     - Frame bytes in receive order.
   * - ``m_txe_tkeep``, ``m_txp_tkeep``
     - out
     - 8
     - Valid bytes, as on receive.
   * - ``m_txe_tlast``, ``m_txp_tlast``
     - out
     - 1
     - Last beat.
   * - ``tx_hold``
     - out
     - 1
     - Hold request to the merge sublayer (IEEE 802.1Q, 8.6.8.2 hold and release).
   * - ``pfc_req``
     - out
     - 8
     - Per-class pause request. The MAC sends PFC frames (IEEE 802.1Q, clause 36) for the classes whose bit is
       asserted, or a PAUSE frame in PAUSE mode, where all eight bits are equal, as described under Transmit
       pacing. After every change outside reset, ``pfc_req`` keeps its new value for at least 24 MAC cycles.

Frames leave unmodified, FCS included. Once a frame's first beat is valid, ``tvalid`` stays high until its last
beat is accepted, so the MAC never sees an underrun. The egress time stamp is the PTP time at the start of the
MAC cycle in which the first beat is accepted, that is at the clock edge before the one that transfers the
beat. The receive time stamp is taken the same way for the first beat of a received frame.

Transmit pacing
---------------

The launch times under Schedules hold for a MAC that accepts beats by the rule below. The MAC keeps a count
of the line bytes it owes, updated in every cycle in this order:

#. At the first beat of a frame, and at the first beat of each continuation fragment of a preempted frame,
   it adds 8 for the preamble and start delimiter.
#. For each accepted beat it adds 8, or for a last beat its valid bytes plus 12, the minimum inter-frame gap.
   The FCS is part of the frame.
#. When it cuts a preemptable fragment it adds 16, the mCRC and the gap.
#. At the end of the cycle the count drops by 8, and never below 0.

The MAC accepts an offered first beat of a frame in exactly those cycles that follow a cycle that ended with
at most 4 bytes owed, no frame in progress on the line and no control frame waiting (see below). This is the
deficit idle count of IEEE 802.3, clause 46, with a frame starting in lane 0 or lane 4. Once the first beat
of an express frame is accepted, every later beat is accepted in the following cycles without a stall. A preemptable frame is accepted in the same way
except while it is preempted. With preemption enabled, a preemptable fragment that has sent at least 64 bytes
is cut at the next beat boundary when an express frame is offered or ``tx_hold`` is high. When both channels
offer a first beat, the express frame is taken.

A frame whose last beat is accepted in cycle n is therefore followed by two or three idle cycles: a first beat
offered by then is accepted in cycle n + 3 or n + 4. Three idle cycles leave nothing owed, so two gaps of three
idle cycles never follow each other. Transmission selection takes a frame of L bytes to occupy
D = ceil(L / 8) + 4 MAC cycles from the cycle in which it decides the frame. The frame's first beat is offered
two cycles after that decision, and under this rule, with no preemption and no control frame, the next first
beat is accepted no later than two cycles after the D cycles have passed, whatever the lengths and order of
the frames before it. A MAC that holds ``tready`` low beyond this rule (for example a stalled line) delays
frames past that prediction. Frames that then no longer fit before their gate closes are returned to their
queues and sent later, and the start times under Schedules are not met while it lasts.

Each change of ``pfc_req``, that is a cycle in which its value differs from the cycle before, makes the MAC
send one control frame of 64 bytes with the new value (PFC frames, or a PAUSE frame in PAUSE mode). Control
frames are sent in the order of their changes. A control frame never preempts a frame, but it is express
traffic, so it can go between the fragments of a preempted frame. It starts in the first cycle in which a
first beat could be accepted by the rule above with no fragment on the line, and it goes ahead of every frame
whose first beat the MAC has not yet accepted and of the rest of a preempted frame. On the line it is paced
as a 64-byte frame, eight cycles of data followed by the gap. A preempted frame that ``tx_hold`` keeps
waiting, through a long express window for example, therefore never holds back a control frame.

A control frame waits only for the fragment on the line and for the control frames ahead of it. It starts at
most 194 MAC cycles (1,241.6 ns, D of a 1518-byte frame) after its change, plus 12 cycles (76.8 ns) for each
control frame still waiting or on the line at the change. Because ``pfc_req`` holds every value for at least
24 cycles, at most eight control frames can be ahead, and an XOFF leaves the MAC at most 1,856 ns after its
change.

Transmission selection counts each control frame as 12 MAC cycles (D of a 64-byte frame) of the line, from
the cycle after the change on, so a frame decided after the change never overruns its close because of it.
A frame can still be delayed by up to 11 cycles (70.4 ns) for each control frame that goes ahead of it and
was not counted at its decision, that is for each change from its decision to the acceptance of its first
beat. These are two to four cycles when nothing is ahead of the frame on the line, but a frame decided while
control frames are still ahead of it waits longer, and more than one change can then fall in that time.
Such a frame can end up to 70.4 ns after its gate closes for each of these changes. The delays cannot be
avoided by transmission selection, because a control frame goes ahead of every frame not yet accepted, a
launched frame cannot be withdrawn (AXI4-Stream), and ``pfc_req`` is never held back, so that an XOFF leaves
as early as possible. The cases are these:

* A frame waiting for its gate starts within 6.4 ns of the opening plus 70.4 ns for each change from the
  decision of the last frame before the opening to its own first accepted beat. A change before that
  decision was counted for that frame, which therefore ended before the opening together with its control
  frames. A later change delays either that frame past its close or, once it has started, the waiting
  frame at the opening.
* A change after a frame was fetched ahead and before it is decided can leave the frame too little time
  before its close. The frame is returned to its queue and sent later, and its beats, which still reach the
  transmit channel, are dropped there at 8 bytes per MAC cycle ahead of the next frame of the channel. Only
  the beats already in the channel (at most 32) and those that arrive in the few MAC cycles the flush takes
  to reach its core side are dropped this way, and the rest never enter it. A scheduled frame queued behind
  it starts late by up to 70.4 ns plus 6.4 ns for every 8 bytes so dropped.

Management
==========

The AXI4-Lite slave has a 16-bit byte address, 32-bit data and byte strobes. ``awprot`` and ``arprot`` are
ignored. Read and write channels are independent and each takes one transaction at a time. No request is
accepted while the core initializes after ``rst_core``. An address that maps no register answers SLVERR (read
data zero). The registers are listed under Registers below. ``irq`` is a level, high while any enabled
interrupt status bit is set. ``pps`` is high while the nanoseconds field of the PTP clock is below
500,000,000, so its rising edge marks each second.

A 64-bit counter is read through ``CNT_LO`` (after ``CNT_SEL``) or a per-port counter window, and its high
word is then read from ``CNT_HI``. The read latency of a counter, counted in core cycles from the rising
edge that completes the read address handshake to the first rising edge at which ``rvalid`` is high, is
fixed and does not depend on traffic. A register read takes 3 cycles counted this way.

.. list-table::
   :header-rows: 1

   * - Counter read
     - ``rvalid`` after the address handshake
   * - Port and class counters (``CNT_LO``, per-port counter windows)
     - 11 cycles
   * - Stream filter and meter counters (``CNT_LO``)
     - 10 cycles
   * - MAC table counters
     - 6 cycles

These latencies hold with every counter group updated in every cycle, including a statistics record of the
policer in every cycle. Events that are still in a counter's update pipeline when it is read are not in the
value returned.

Schedules
=========

Every schedule is written in schedule time, a 64-bit count of nanoseconds since the PTP epoch (seconds times
10\ :sup:`9` plus nanoseconds). Base times are written in that form, and cycle times, cycle time extensions,
window durations and intervals are whole nanoseconds of 32 bits. The reservation table, the gate control list
of each port and the 256 stream gates follow the cycle timer and list config rules of IEEE 802.1Q, 8.6.9,
with a base time in the past and cycle time extension. A commit (``COMMIT_CTRL``) takes the master time at
the write plus 32,768 ns as the current time of those rules for every schedule in ``COMMIT_MASK``, so
schedules with different base times and cycle times change at the boundaries their own rules give.

.. list-table::
   :header-rows: 1

   * - Schedule
     - Seen at the ports
   * - Reservation table
     - Each slot of the crossbar takes the window in force at the schedule time of its first beat at the
       crossbar. In that slot every reserved pair whose input holds an eligible cell of the window's class set
       is connected, with the highest such class. A reserved pair with no such cell is lent to the other
       traffic for that slot only.
   * - Gate control list
     - A gate event applies in the MAC cycle whose first beat is nearest its time, the first cycle whose
       replica time is at least the event time less 3.2 ns. A frame is decided two MAC cycles before its first
       beat is offered and is taken to end D cycles (Transmit pacing) after the cycle of its decision. A frame
       of a closed class does not start, and a frame starts only if it ends more than 11 ns before its class
       closes (R + 6.4 D + 11 < C, with R the replica time of the deciding cycle and C the close in ns),
       unless it is preemptable, preemption is on and the MAC is held. A frame waiting for its gate starts
       within 6.4 ns of the programmed opening.
       ``tx_hold`` follows Set-And-Hold-MAC and Set-And-Release-MAC with the advances of the port's
       transmission selection registers.
   * - Stream gates
     - A frame gets the state of its stream gate in force at its receive time stamp, in the time epoch of that
       stamp. Across a time step every gate follows its schedule in the stepped time: a frame stamped after
       the step gets the state that the gate's commits give at the schedule time of its stamp, counted from
       their own base, change and current times. In particular, a change whose change time lies after the
       step's instant (``step_at``, old time) and at or before its landing (``step_at`` plus the offset) is
       made at the step, and from the landing the new list runs at the entry and cycle in force there. A
       change still pending after the step is made at its change time in the new time, and until the
       commit's CurrentTime a gate without a running list shows the state it held before that commit, also
       when a backward step lands before a CurrentTime that the old time had already reached. The one
       exception is a change made before a backward step: it is kept, as in the windows, and a landing
       before its change time gives the gate's new initial state up to the change time.

A time step (``STEP_CTRL``) takes effect at the master time at the write plus 32,768 ns, in the master, every
replica and every schedule at once, and starts a new time epoch. Windows and gate events after the step fall
where the stepped time puts them. The slots before the step keep the windows in force before it, up to the
step's instant.

A time set (``TIME_CTRL.SET``) takes effect about 64 core cycles after the write, without a lead, and starts a
new time epoch. The engines learn of it only when it has happened, and each places itself again in the set
time from the cycle-start calculator. Until an engine has done so, its windows and gates are not
guaranteed: a slot of the crossbar gets no window, and gate lists and stream gates may show any state of
their schedules. Every engine has placed itself again within the set's lead, which ends when the schedule
time reaches the set time plus 32,768 ns, because the calculator's worst queue (20.5 us) and the skip of a
walker into its cycle fit in it. From then on windows, gate events and stream gates follow their schedules
in the set time, as after a step. A commit is refused from the set's write to the end of its lead, and a
set is refused in a commit's lead, so no change of schedule falls into the span in which windows and gates
are not guaranteed, and no set lands between a commit and its CurrentTime.

Concurrent requests
===================

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - AXI4-Lite read and write to one address in the same cycle
     - The read returns the value before the write.
   * - A table command while the previous one is busy
     - Refused and flagged in the table status register. The running command is not disturbed.
   * - A table insert from software and a learn of the same MAC and VID
     - The later write wins. A learn never replaces a static entry, and a key is never stored twice.
   * - A table write racing a lookup of the same entry
     - The lookup sees either the old or the new entry, never a mix of the two.
   * - A clear of a stream's blocked flag and an oversize frame of that stream
     - Order is free. The flag ends either cleared or set again by the frame.
   * - A commit while a schedule of any earlier commit is still pending
     - Refused (``COMMIT_STATUS.REFUSED``, ``IRQ_STATUS.COMMIT_REFUSED``). The pending change goes ahead
       unchanged.
   * - A table write to a schedule list (tables 4, 6 and 7) while that schedule is pending
     - Refused with status REFUSED. The list that will become operational is not disturbed.
   * - A step request while a step is pending, or in the cycle after a request
     - Refused (``STEP_STATUS.REFUSED``, ``IRQ_STATUS.STEP_REFUSED``). The pending step applies unchanged.
   * - A step request while a commit is in its lead (``COMMIT_STATUS.LEAD``, from the accepted commit
       until the schedule time reaches ``COMMIT_TIME``)
     - Refused (``STEP_STATUS.REFUSED``, ``IRQ_STATUS.STEP_REFUSED``). The commit goes ahead unchanged.
   * - A step request from a ``TIME_CTRL.SET`` write until the schedule time reaches the set time plus
       32,768 ns
     - Refused (``STEP_STATUS.REFUSED``, ``IRQ_STATUS.STEP_REFUSED``). The set applies unchanged.
   * - A commit while a step is pending (``STEP_STATUS.PENDING``)
     - Refused (``COMMIT_STATUS.REFUSED``, ``IRQ_STATUS.COMMIT_REFUSED``). The step applies unchanged.
   * - A time set (``TIME_CTRL.SET``) while a commit is in its lead (``COMMIT_STATUS.LEAD``)
     - Refused (``STEP_STATUS.SET_REFUSED``). The clock is not set and the commit goes ahead unchanged.
   * - A commit from a ``TIME_CTRL.SET`` write until the schedule time reaches the set time plus 32,768 ns
     - Refused (``COMMIT_STATUS.REFUSED``, ``IRQ_STATUS.COMMIT_REFUSED``). The set applies unchanged.
   * - A step requested after a commit's lead, while a changed schedule waits for its change time
     - Both take effect. A change time that the step jumps over takes effect at the step.
   * - A counter event and ``COUNTER_CTRL.CLEAR`` on the same counter
     - The counter is cleared when the sweep reaches it. An event before that instant is lost with the clear,
       and an event after it is counted.
   * - An interrupt event and a write of one to its ``IRQ_STATUS`` bit in the same cycle
     - The bit stays set.

Resets
======

A core reset (``rst_core``) clears every table, queue and counter and re-initializes the RAM-held state by a
hardware sweep that ends at most 5,000 core cycles after the reset is released. Until it ends, every ``s_rx_tready`` is low and the AXI4-Lite
slave accepts nothing. Every port is also held in reset while ``rst_core`` is asserted, as below.

A reset of MAC domain p alone (``mac_rst[p]``) holds port p in reset on both sides of every clock crossing of
that port, until both the core and MAC domain p are out of reset. While port p is held:

* ``s_rx_tready[p]`` is low. A frame that was being received is ended and dropped as errored.
* Frames of port p that were waiting in the output buffer are discarded and counted, and frames that arrive
  for port p are discarded and counted too. A frame that was being transmitted is cut off at the MAC client.
* The local time replica of port p is re-acquired. The port starts transmitting again only after the replica
  is locked and its configuration has been sent again into its MAC domain.
* Tables, registers, counters and every other port continue undisturbed.

Port p leaves reset no later than 16 cycles of ``mac_clk[p]`` after the later of ``rst_core`` and
``mac_rst[p]`` is released (plus the sweep after a core reset). A beat offered on ``s_rx_tvalid[p]`` from the
first cycle after the reset is held until ``s_rx_tready[p]`` rises and is then accepted normally. An AXI4-Lite
request presented in the first cycle after ``rst_core`` is released waits for the sweep and then completes
normally.

Internal cell format
====================

The fabric moves 64-byte cells as eight 64-bit beats with a 32-bit header lane on the first beat. The header
is visible only inside the block but is fixed here because several units share it.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 0
     - first
     - First cell of its frame.
   * - 1
     - last
     - Last cell of its frame.
   * - 5:2
     - source
     - Input port.
   * - 8:6
     - class
     - Traffic class, which is also the lane.
   * - 19:9
     - length
     - Frame length in bytes.
   * - 20
     - ptp
     - PTP event message.
   * - 21
     - de
     - Drop eligible.
   * - 31:22
     - reserved
     - Zero.

.. include:: registers.rst

