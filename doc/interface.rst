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
   * - ``rst_core``
     - MAC half of every port
     - The held outputs below from the third or fourth edge of ``mac_clk[p]`` after the second core edge that
       samples ``rst_core`` high, by how the synchronizer resolves (at most 29.4 ns after ``rst_core``
       rises), and the logic 3 cycles of ``mac_clk[p]`` later. A MAC half that is leaving a port reset
       when ``rst_core`` rises leaves it first, and the count starts at the latest at the fourth core edge
       after it left.
   * - ``mac_rst[p]`` alone, entry
     - core half of port p
     - 20 or 21 core cycles, after the drain described under Resets
   * - port reset of port p, release
     - core half, then MAC half of port p
     - The core half runs at least three cycles of ``mac_clk[p]`` before the MAC half. After a ``mac_rst[p]``
       of three cycles, ``s_rx_tready[p]`` rises within 15 cycles of ``mac_clk[p]`` after the first edge
       that samples it low.

The master time is 0 in the core cycle that ends at the second edge after the first edge that samples
``rst_core`` low, and advances at that edge. From the first cycle in which a reset is high until its logic runs again, the
outputs of that domain that carry a transfer or a request are held low, so that no port accepts or offers a
transfer while the reset is still on its way to the logic: ``s_rx_tready``, ``m_txe_tvalid``,
``m_txp_tvalid`` and ``tx_hold`` of port p for ``mac_rst[p]`` and the port reset, and
``s_axil_awready``, ``s_axil_wready``, ``s_axil_bvalid``, ``s_axil_arready``, ``s_axil_rvalid``, ``irq`` and
``pps`` for ``rst_core``. Over the same span ``pfc_req`` of port p is held at all ones, so the partner stays
paused.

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
the FCS, and a too-long frame is counted with its own length as given under Counters. A frame never leaves by
the port it was received on, so a flood or a table entry that names that port leaves it out.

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
       asserted, or a PAUSE frame in PAUSE mode, where all eight bits are equal. Transmission selection
       releases each change as described under Transmit pacing. After every change ``pfc_req`` keeps its new
       value for at least 24 MAC cycles. It is all ones while the port's MAC domain is held in reset.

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
most 254 MAC cycles (1,625.6 ns, D of a 2,000-byte frame) after its change, plus 12 cycles (76.8 ns) for each
control frame still waiting or on the line at the change.

Transmission selection decides when a change of the port's pause request reaches ``pfc_req``. The input
buffer's request Q is synchronized into the MAC domain and taken once it has shown the same value for two
cycles. P is ``pfc_req``. A, the line ahead of a control frame in MAC cycles, is the sum of the rest of the
express frame on the line (D from its decision), the control frames counted and not yet sent, and the
preemptable frame on the line. While ``tx_hold`` is high and preemption is enabled, the preemptable frame
counts at most 11 cycles (its shortest fragment), and a preemptable frame that is decided and not yet
accepted counts 11 cycles. A change is pending while Q differs from P. P takes Q at the end of MAC cycle n
when all of the following hold:

#. P has held its value for at least 24 cycles.
#. No frame was fetched in cycle n - 1, and no express frame is between its decision and its first accepted
   beat. A preemptable frame between its decision and its first beat holds the release too, unless the MAC
   is held and the frame was decided before cycle n - 1, or the release is forced.
#. The release is forced, because the change has been pending for 150 cycles, or in cycle n - 1 it found
   room. Room means that R + 6.4 ns x (A + 14) + 12.2 ns, with R the replica time of that cycle, lies
   before the next opening of every closed class and before the close of every open class, unless the
   class opens again after that close and that opening also lies beyond. While a step is pending every class counts as opening at the step instant. In
   addition every fetched frame not yet decided must pass its final check with 14 more cycles ahead of it,
   except a frame fetched ahead of its opening, which the opening test covers.

While the port is not ready to send (transmission disabled, no valid replica, or the gate state and
configuration not yet received after a reset), rule 3 is taken as met. Changes while pending merge, so the
value of Q in cycle n is sent, and a request that returns to P sends nothing. No frame is decided or fetched
in the cycle of a release, and once a change is forced none is decided or fetched until it is released.
Each release counts a control frame of 12 cycles from the next cycle on, so every frame decided after it
allows for the control frame.

With a MAC that follows the pacing rule above, a release that is not forced never puts a control frame
ahead of a decided frame, never delays a frame waiting for its gate beyond 6.4 ns of its opening, and never
makes a fetched frame fail its final check. A forced release can delay the frame at the next opening and
can make fetched frames fail their final check. It is counted in ``CNT_PFC_FORCED`` of the port and sets
``IRQ_STATUS.PFC_FORCED``. No release is forced, and the 6.4 ns start bound holds with PFC active, when
the gate control list has, within every span of 150 MAC cycles (960 ns), a gap of at least 102 ns free of
gate events (openings and closes) after the end of the last frame before it. A list that alternates two
128 ns entries with a frame waiting at every opening has no such gap.

P reads all ones while the port's MAC domain is held in reset, so the partner stays paused. After the
reset the port is not ready, and the first request is released at once.

The worst delay from an XOFF decision in the input buffer to the start of its control frame at the MAC is
the sum below.

.. list-table::
   :header-rows: 1

   * - Part
     - Cycles
     - Time (ns)
   * - XOFF register, core domain
     - 1 core
     - 1.9
   * - Synchronizer, settling and request register
     - 4
     - 25.6
   * - Pending until forced, the hold of the value before included
     - 150
     - 960.0
   * - Frames decided before the release reach their first beat
     - 14
     - 89.6
   * - ``pfc_req`` register
     - 1
     - 6.4
   * - Frame on the line, 2,000 bytes
     - 254
     - 1,625.6
   * - Total
     -
     - 2,709.1

Lossless flow control
=====================

A class is lossless when its bit of ``LOSSLESS_MASK`` is set. Admission never drops a frame of a lossless
class for lack of space. Instead each input asserts the class's bit of ``pfc_req`` when the class holds at
least its XOFF level of cells or of descriptors, and releases it when it holds at most its XON level of
both (``CLASS_CELL_PFC``, ``CLASS_DESC_PFC``). No lossless frame is lost as long as the space above the XOFF
levels covers every frame that can still arrive until the link partner stops. That space is the headroom.

The MAC must put a pause time of 0xFFFF quanta in every PFC or PAUSE frame that stops a class. The block
sends a control frame only when ``pfc_req`` changes and never refreshes a pause. A class held in XOFF for
longer than the pause time of the partner (65,535 quanta, 3.355 ms at 10 Gb/s) is therefore resumed by the
partner, and its frames can then be lost. This is a limit of the block in this revision.

The headroom is counted from the admission decision that reaches XOFF until the last frame that the
partner may still start has arrived. The parts are listed below for a 100 m link, the length that the reset
levels are chosen for.

.. list-table::
   :header-rows: 1

   * - Part
     - Time
     - Basis
   * - Admission decision to the start of the control frame at the MAC
     - 2,709.1 ns
     - One core cycle and four MAC cycles through the synchronizer of the MAC domain (27.5 ns), then
       6.4 ns for each of at most 150 MAC cycles in which transmission selection holds the change (Transmit
       pacing, the 24-cycle hold of the value before included), 15 cycles in which frames already decided
       reach their first beat and ``pfc_req`` is registered, and 254 cycles for a 2,000-byte frame on the
       line.
   * - Own control frame
     - 67.2 ns
     - 64 bytes with preamble and gap.
   * - MAC, PHY and cable, each direction
     - 909.6 ns
     - 409.6 ns (8 pause quanta) allowed for the MAC and PHY connected to the port, and 500 ns for 100 m of
       cable at 5 ns/m.
   * - Response of the link partner
     - 3,072 ns
     - 60 pause quanta of 512 bit times at 10 Gb/s, measured at the partner's MDI (IEEE 802.3, Annex 31B).

The sum T is 7,667.5 ns, in which ``ceil(T / t)`` frames arrive, where t is 67.2 ns for 64-byte frames (115
frames) and 68.0 ns for 65-byte frames (113 frames). Four frames more are counted: the frame being received
when XOFF is reached, the frame the partner starts at the end of its response, and two frames waiting for
their verdict, which hold up to 64 cells between them. A 65-byte frame takes two cells, and a 64-byte frame
flooded to fifteen outputs takes one cell and fifteen descriptors. The frame whose admission reaches XOFF
can leave the count up to one frame's share less one above the level, and the headroom includes that too.

.. list-table::
   :header-rows: 1

   * - Traffic of one lossless class, 100 m
     - Headroom
   * - 65-byte frames, cells
     - 295
   * - 64-byte frames, cells
     - 181
   * - Unicast 64-byte frames, descriptors
     - 119
   * - 64-byte frames flooded to fifteen outputs, descriptors
     - 1,799

Headrooms add up over the lossless classes, because a class that the partner has stopped does not drain
while its outputs are busy. A configuration is safe when, for cells, the XOFF level plus the headroom of
every lossless class, plus the larger of ``MIN`` and ``MAX`` of every lossy class, is at most 1,024, and the
same sum for descriptors is at most 2,048. The reset levels are 256 (XOFF) and 128 (XON) for cells and 224
and 96 for descriptors. One lossless class at these levels, flooded to fifteen outputs, stays 25
descriptors below the pool, and 473 cells are left for the lossy classes. The buffer cannot hold the
headroom of every class at once, so the safe configurations are these.

.. list-table::
   :header-rows: 1

   * - Configuration
     - Levels
     - Limit of the lossy classes together
   * - One lossless class, frames flooded to up to fifteen outputs
     - Reset levels
     - 473 cells and 25 descriptors
   * - One lossless class, unicast frames only
     - Reset levels
     - 473 cells and 1,705 descriptors
   * - Two lossless classes, unicast frames only
     - XOFF 160 and XON 32, cells and descriptors, in both classes
     - 114 cells and 1,490 descriptors
   * - PAUSE mode (``CTRL.PAUSE_MODE``), frames flooded to up to fifteen outputs
     - Class 0 levels, at reset, on the totals of all classes
     - None

The reset maximums of the classes (1,024 cells and 2,048 descriptors) leave no room for any headroom, so
software lowers the lossy maximums before it sets a bit of ``LOSSLESS_MASK``. A longer cable adds 10 ns
for every metre, which is 0.15 frames of 64 bytes, and a partner that answers sooner than 60 pause quanta
needs less.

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
fixed and does not depend on traffic. A read of any other register takes 3 cycles counted this way.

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
   * - Time stamp pops (``TS_POP``)
     - 5 cycles, with an entry or with the FIFO empty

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
       The bound holds for a frame that is in the output buffer when its opening comes. The block ensures
       that only for a frame of a reserved pair and class whose last beat is accepted at least 550 ns before
       a reserved window of its pair with a slot for each of its cells, whose gate opens at least 780 ns
       after that window ends, and whose class meets the rule of the output buffer space: ``OBUF_MIN`` of
       the class at least 32 cells plus the cells its frames occupy while they wait for their gate, plus one
       cell for every one-cell reserved frame that can follow within two slots, and no frame of that class
       sent to that output from another input. A frame that is not reserved this way can start later when
       its input or output is loaded.
       ``tx_hold`` follows Set-And-Hold-MAC and Set-And-Release-MAC. With an advance a (``HOLD_ADVANCE``
       for a hold, ``RELEASE_ADVANCE`` for a release) of 7 ns or more, it changes in the MAC cycle nearest
       T - a, with T the time of its entry's gate events. A smaller advance, zero included, has no effect,
       and ``tx_hold`` then changes one or two MAC cycles before the cycle in which those gate events apply.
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
replica and every schedule at once, and starts a new time epoch. For any landing and any step that is
accepted, every slot of the crossbar whose schedule time is at or after ``step_at`` takes the window in force
at its time in the new epoch, and every slot before it keeps the window in force at its time before the step.
Likewise every gate state from the first MAC cycle after the step is the state that the gate control list
gives in the new epoch, with each gate event applied in the MAC cycle that the rule above gives. This holds for reservation tables of up to 1,024 windows
and gate control lists of up to 256 entries, at any position of ``step_at`` in its cycle and with any change
of schedule before it or jumped over by it.

.. list-table::
   :header-rows: 1

   * - Test
     - Step
     - Result
   * - ``sched_walk_step_deep_forward``, ``sched_walk_step_deep_back``
     - 1,024 windows of 32 ns, +1.2 ms and -49 us, landing 5 ns into window 1,023
     - Every slot on both sides of the step has its window. The landing window's record is ready
       8,168 ns before the step.
   * - ``sched_walk_step_early_forward``, ``sched_walk_step_early_back``
     - The same with ``step_at`` 100 ns after a cycle start
     - Every slot has its window, the landing record is ready 8,167 ns before the step.
   * - ``sched_walk_step_twice``
     - A second step 32 cycles after the first, both landing in window 1,023
     - Every slot has its window, the landing record of each step is ready 8,168 ns before it.
   * - ``walker_step_deep``
     - 256 gate entries of 128 ns on every port, landings in the last entry, on the first entry and in the
       last ns of the cycle
     - Every event matches the list. The NOW event is sent at least 1,922 ns and every later event
       1,893 ns ahead, and when the master jumps every port has sent the events of the next 1,988 ns.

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

A write takes effect in the core cycle after the later of its address and data handshakes, and a read
samples the registers in the cycle after its address handshake. The outcomes below are stated in those
cycles where the order matters.

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - AXI4-Lite read and write to one address in the same cycle
     - The read returns the value before the write.
   * - A table command while the previous one is busy
     - Refused and flagged in the table status register. The running command is not disturbed.
   * - A write of ``TBL_DATA0`` to ``TBL_DATA3`` or ``TBL_INDEX`` while a table command is busy
     - Refused. The register keeps its value, the write is answered with OKAY, and it sets
       ``TBL_STATUS.SHADOW_REFUSED`` and ``IRQ_STATUS.TBL_REFUSED``. ``BUSY`` is set from the cycle after
       the ``TBL_CMD`` write through the cycle in which the command completes, so a READ or LOOKUP always
       leaves the entry it found in the data registers, and the command always runs on the values written
       before it.
   * - A MAC table command (table 0) and a learn of the same MAC and VID
     - Carried out in the order in which they reach the MAC table. The command waits for every learn that
       reached the table before it, and a later learn waits for the command. A frame is learned with its
       verdict, which also counts it in ``CNT_RX_FRAMES``, so a frame that a completed read of that counter
       already counted before the ``TBL_CMD`` write is learned before the command, and a frame whose first
       beat is accepted after the write is learned after it. A DELETE therefore leaves the key absent
       until a later frame learns it again. A learn never changes a static entry, and a key is never stored
       twice. A WRITE by index of a valid entry whose key an earlier learn has placed in another way of the
       set is refused (``CODE`` 3) and changes nothing.
   * - A learn and the lookups of later frames to the learned address
     - A lookup that reads the set before the learn writes it finds the entry as it was, so its frame is
       flooded or sent to the port learned before. With the MAC table otherwise idle and the learning
       frame not metered, a frame whose 64th byte is accepted 71.3 ns or more after the last beat of the
       learning frame uses the learned entry, and one whose 64th byte comes less than 63.7 ns after that
       beat does not. Otherwise the learn waits in its bank's queue of 16 behind the learns, the table
       command and the aging visits that are ahead of it, for bank cycles that lookups leave free. With the
       bank saturated by lookups at 238 Mpps, the entry is in use within 1.3 us of the last beat when
       aging is off or ``AGE_PERIOD`` is at least 19,456 cycles. With a shorter period the visits, which go
       first, can hold the learn back for as long as the bank stays saturated. A learn that finds its queue full is dropped and counted in
       ``CNT_LEARN_DROPS``.
   * - An aging visit and a learn of the same entry
     - Carried out in turn. The entry exists afterwards in either order, kept with its activity bit cleared
       when the learn came first and learned again when the visit removed it.
   * - An aging visit and a lookup that hits the same entry
     - The hit counts from the cycle in which its lookup reads the set. A dynamic entry is removed between
       1,024·I and 2,048·I core cycles after its last learn or hit, with I = max(1, floor(``AGE_PERIOD`` /
       1,024)), and later only while its bank is saturated by lookups. A lookup that reads the set before the
       visit writes it back keeps the entry and its activity bit, also when it reads the set after the visit
       did. A visit that waits for its bank keeps the ticks that arrive meanwhile as owed visits, up to
       seven, and a tick that comes while seven are owed is lost. Owed visits start as soon as both banks
       have taken the one before, at most one every two core cycles, so with I of three cycles or more the
       sweep regains its position after the wait.
   * - A MAC table command (table 0) and an aging visit of the same set
     - Carried out in turn, in the order in which they reach the bank, and the command goes first when both
       wait for it. Each works on the set as the other left it. A DELETE of an entry that the visit removed
       first answers NOTFOUND. A WRITE by index with ``ACTIVE`` set leaves its entry in either order, with
       ``ACTIVE`` still set when the visit came first and cleared by the visit when the command came first.
       ``CNT_AGE`` counts the removal only when the visit came first.
   * - A write of ``AGE_PERIOD`` or ``CTRL.AGE_EN`` while aging runs
     - The sweep keeps its position, and a visit already picked is completed. The interval running at a
       write of ``AGE_PERIOD`` ends no earlier than the shorter and no later than the longer of the old and
       the new I after it began, and every later interval is the new I. While ``AGE_EN`` is clear the
       interval timer holds, so once it is set again every later visit comes as many cycles late as aging
       was off.
   * - A table write racing a lookup of the same entry
     - The lookup sees either the old or the new entry, never a mix of the two. This holds for the MAC,
       VLAN, stream identification and stream filter tables, and each frame uses one whole entry.
   * - A meter write (table 5) and frames of that meter
     - Frames taken by the meter before the write are colored with the old parameters and buckets and write
       their buckets back first. The write then loads the parameters, fills both buckets and sets ``LAST``
       to the meter time of the write, and frames taken after it use the new meter. The write waits at most
       15 core cycles for this. Meanwhile only frames of that meter wait, and other metered frames lose at
       most one grant slot of two cycles to the write. No frame is dropped or colored twice. A read of the
       meter state returns the word after the last write-back before it.
   * - A clear of a stream's blocked flag and an oversize frame of that stream
     - Order is free. The flag ends either cleared or set again by the frame.
   * - A commit while a schedule of any earlier commit is still pending
     - Refused (``COMMIT_STATUS.REFUSED``, ``IRQ_STATUS.COMMIT_REFUSED``). The pending change goes ahead
       unchanged.
   * - A write of ``COMMIT_MASK`` after an accepted commit, while that commit is pending
     - The commit keeps the mask of the cycle in which its own write took effect, also when the mask is
       written again before the schedules have received the commit. The new mask reads back at once and
       is used by the next commit.
   * - A table write to a schedule list (tables 4, 6 and 7) or to the stream gate parameters (table 8)
       while that schedule is pending, or to the stream gate list pool (table 4) while a step is pending
     - Refused with status REFUSED. The list that will become operational is not disturbed.
   * - A schedule list write still running when a commit of that schedule is accepted
     - The write reaches the owner after the commit and is refused as above. Software waits for
       ``TBL_STATUS.DONE`` before it commits.
   * - A write of the admin words of a schedule block while that schedule is pending
     - The pending change keeps the values taken at its commit. The write applies to the next commit.
   * - A step request while a step is pending, or in the cycle after a request
     - Refused (``STEP_STATUS.REFUSED``, ``IRQ_STATUS.STEP_REFUSED``). The pending step applies unchanged.
   * - A write of ``STEP_OFFSET`` while a step is pending
     - The pending step keeps the offset of its request. The new offset is used by the next request.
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
   * - A time set while a step is pending (``STEP_STATUS.PENDING``), or in the cycle after a step request
     - Refused (``STEP_STATUS.SET_REFUSED``). The clock is not set and the step applies unchanged, so
       software sets the clock after ``IRQ_STATUS.STEP_APPLIED``.
   * - A time set from an earlier taken set until the schedule time reaches that set time plus 32,768 ns
     - Refused (``STEP_STATUS.SET_REFUSED``). The earlier set applies unchanged.
   * - A write of a set word (``TIME_SET_FRAC`` to ``TIME_SET_SEC_HI``) while a taken set converts or is in
       its lead
     - The set loads the words as they were in the cycle in which its ``TIME_CTRL`` write took effect. The
       new word reads back at once and is used by the next set.
   * - The two words of the clock increment (``TIME_INCR_NS``, ``TIME_INCR_FRAC``) written one after the
       other
     - Each word is used alone, with the value that the other word holds. A read of ``TIME_NOW_NS`` whose
       address handshake comes n cycles after the later handshake of a write (n at least 2) includes n - 2
       adds of the new word. Between the two writes the clock therefore advances by a mixed increment.
       Every increment from 1 to 2 ns, which covers any rate adjustment of the nominal 1.875 ns, has
       ``TIME_INCR_NS`` at 1, so such a change is a write of ``TIME_INCR_FRAC`` alone.
   * - A commit from a ``TIME_CTRL.SET`` write until the schedule time reaches the set time plus 32,768 ns
     - Refused (``COMMIT_STATUS.REFUSED``, ``IRQ_STATUS.COMMIT_REFUSED``). The set applies unchanged.
   * - A step requested after a commit's lead, while a changed schedule waits for its change time
     - Both take effect. A change time that the step jumps over takes effect at the step.
   * - A counter event and ``COUNTER_CTRL.CLEAR`` on the same counter
     - The counter is cleared when the sweep reaches it. An event before that instant is lost with the clear,
       and an event after it is counted.
   * - ``COUNTER_CTRL.CLEAR`` while a clear is running (``CNT_STATUS.CLEARING``)
     - The sweep starts again. Every counter is cleared once more at a cycle after the second write, with
       the rule of the row above, and ``CLEARING`` stays set until the new sweep ends. The fdb counters are
       zeroed in the cycle after each write.
   * - A write of ``CNT_SEL`` and a read of ``CNT_LO``
     - The read takes the selection of its sampling cycle, by the rule of the first row. A write whose later
       handshake is in the same cycle as the read's address handshake, or later, leaves the read on the
       counter selected before, with that counter's value, latency and high word in ``CNT_HI``, and with
       SLVERR only when that selection names no counter.
   * - A ``TS_POP`` read and a new record of the same FIFO
     - The read returns the oldest record held at the start of its sampling cycle. A record that enters the
       FIFO in that cycle is not returned, even by a read that finds the FIFO empty, and is kept for the
       next read. A record that arrives while the FIFO holds 16 is dropped and sets its ``TS_OVERFLOW`` bit,
       also in the sampling cycle of a read that frees an entry.
   * - A write of ``PORT_MAC_CFG`` while ``PORT_STATUS.CFG_BUSY`` is set
     - Taken, and the register reads back the new value at once. The value is sent to the MAC domain once
       the value in flight has been delivered. A value that is overwritten before it is sent is never seen
       there, but the MAC domain always ends with the last value written, and ``CFG_BUSY`` stays set until
       it has arrived.
   * - A write of ``PORT_MAC_CFG`` while the port is in reset (``PORT_STATUS.IN_RESET``)
     - Taken, and the register reads back the new value at once. The MAC domain gets the last value written
       once the port has left reset, also for a write in the first cycle after the reset ends, and
       ``CFG_BUSY`` stays set until it has arrived. Frames sent after that use the new value.
   * - A ``PORT_MAC_CFG`` value that reaches the MAC domain while a frame of the port is transmitted
     - The frame ends on the channel it started on. A class whose channel changes is no longer fetched, and
       it moves once none of its frames is fetched, queued or on the line, so frames of one class never
       overtake each other and a class moves only once. Frames already fetched therefore keep the old
       channel, also when their first beat is accepted after ``CFG_BUSY`` has been read clear. A frame
       whose first beat was accepted before the write took effect keeps the old value, and a frame sent
       once the earlier frames of its class have left uses the new one.
   * - A write of ``PORT_VLAN``, ``PORT_MAX_LEN`` or ``PORT_PCP_MAP`` while a frame of the port is received,
       or of ``MGMT_MASK`` while a link-local frame is received
     - Each frame is parsed, checked and forwarded with one value of each word, the old or the new, never a
       mix of the two. A frame whose first beat is accepted after the write takes effect gets the new
       value, and a frame whose last beat was accepted 200 ns or more before it gets the old one.
   * - A write of ``CLASS_CELLS``, ``CLASS_DESCS`` or ``IBUF_SHARED`` while frames are admitted
     - Each admission decision uses one value of each word. A frame whose last beat is accepted after the
       write takes effect is admitted by the new limits, and a frame whose last beat was accepted 2 us or
       more before it by the old ones. Cells and descriptors already admitted are kept, so a class above a
       lowered maximum loses new frames until it has drained below it. The flow control levels follow the
       next row.
   * - A write of ``LOSSLESS_MASK``, ``CTRL.PAUSE_MODE`` or a class's flow control levels while frames are
       admitted or ``pfc_req`` is asserted
     - Applied from the next flow control evaluation. A class that leaves the lossless mask, or whose counts
       are now at or below its new XON levels, is released, and the change waits for the 24-cycle hold like
       any other. The counts after a frame's admission are evaluated against the new levels when its last
       beat is accepted after the write takes effect, and against the old ones when its last beat was
       accepted 2 us or more before it.
   * - An interrupt event and a write of one to its ``IRQ_STATUS`` bit in the same cycle
     - The bit stays set.

Resets
======

A core reset (``rst_core``) clears every table, queue and counter, except VID 1 of the VLAN table, which is
valid with every port a member, and re-initializes the RAM-held state by a
hardware sweep that ends at most 5,000 core cycles after the reset is released. Until it ends, every ``s_rx_tready`` is low and the AXI4-Lite
slave accepts nothing. Every port is also held in reset while ``rst_core`` is asserted, as below.

A reset of MAC domain p alone (``mac_rst[p]``) holds port p in reset on both sides of every clock crossing of
that port, until both the core and MAC domain p are out of reset. The MAC side of port p is held from the
cycle in which ``mac_rst[p]`` is high. The core side first takes every beat and record that the MAC side had
already accepted, and enters reset 20 or 21 core cycles (up to 39.4 ns) after ``mac_rst[p]``. While port p
is held:

* ``s_rx_tready[p]`` is low. Every beat accepted before the reset reaches the core. A frame whose last beat
  was accepted is forwarded normally. A frame that was being received is ended after its last accepted beat
  and dropped as errored (``CNT_DROP[1]``). When 64 bytes or more were accepted, they are its length in
  ``CNT_RX_OCTETS`` and ``CNT_DROP_OCTETS``, and a shorter frame counts as a runt, with no octets. It leaves
  no receive time stamp record.
* A frame that was being transmitted is cut off at the MAC client. A frame whose first beat the MAC accepted
  is counted in ``CNT_TX_FRAMES`` and ``CNT_TX_OCTETS``, whether or not it was cut, and its egress time stamp
  record is queued when its last beat was accepted too. A frame cut before its last beat leaves no egress
  record. Frames of port p
  that were waiting in the output buffer are discarded and counted, and frames that arrive for port p are
  discarded and counted too.
* The local time replica of port p is re-acquired. The port starts transmitting again only after the replica
  is locked and its configuration has been sent again into its MAC domain.
* Tables, registers, counters and every other port continue undisturbed.

The replica of a port is locked (``REPLICA_LOCKED``) at most 28 us after the port leaves reset, and at most
28 us after a time set takes effect, unless a time step is pending in that span. The port transmits again
within 3 MAC cycles of the lock. The longest lock seen in the runs of the time unit, with MAC clocks at up
to 200 ppm from nominal, took 20.6 us.

The core side of port p leaves reset before the MAC side. Port p leaves reset no later than 16 cycles of
``mac_clk[p]`` after the later of ``rst_core`` and ``mac_rst[p]`` is released (plus the sweep after a core
reset). A beat offered on ``s_rx_tvalid[p]`` from the first cycle after the reset is held until
``s_rx_tready[p]`` rises and is then accepted normally. An AXI4-Lite request presented in the first cycle after
``rst_core`` is released waits for the sweep and then completes normally.

Under a core reset the core side enters reset first. Beats and records that a MAC side accepts before its
port's MAC half follows, within the latency of the reset table, are discarded and not counted.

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

