==========================
Receive port (alk_port_rx)
==========================

Each port has one receive unit. In the MAC domain it accepts the frame beats of the MAC's AXI4-Stream
channel, stamps each frame with the replica time of its first beat and writes every beat into an
asynchronous FIFO. In the core domain it reads one beat per cycle, passes the beats on to the input buffer,
and parses the start of each frame. For every frame of at least 64 bytes it sends one header request to the
forwarding database, one tail report to ``alk_psfp`` and, for an error-free PTP event message, one rx time
stamp record to ``alk_time``. A shorter frame (runt) ends in the unit with a runt event.

The unit never back-pressures the MAC outside reset. The MAC writes at most one beat per 6.4 ns and the
core reads one beat per 1.875 ns, so the crossing FIFO of eight words never fills.

Ports
=====

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Meaning
   * - ``clk_core``, ``rst_core``
     - in
     - 1
     - Core clock and core reset, synchronous, active high.
   * - ``port_rst_core``
     - in
     - 1
     - Port reset in the core domain, from ``alk_port_reset``.
   * - ``mac_clk``, ``port_rst_mac``
     - in
     - 1
     - MAC clock and the port reset in the MAC domain.
   * - ``mac_reset_busy``
     - in
     - 1
     - A port reset is on its way to the MAC domain or in it (MAC domain, from the top).
   * - ``mac_time``, ``mac_time_valid``
     - in
     - 80, 1
     - Replica time ``{seconds[47:0], nanoseconds[31:0]}`` in the MAC domain, and its lock flag.
   * - ``mac_sched_ns``
     - in
     - 64
     - Replica schedule time in ns, in the MAC domain and the same cycle as ``mac_time``.
   * - ``mac_epoch``
     - in
     - 4
     - Time epoch of the replica, in the same cycle as ``mac_sched_ns``.
   * - ``core_ready``
     - in
     - 1
     - All init sweeps done (core domain).
   * - ``s_rx_tvalid``, ``s_rx_tready``
     - in, out
     - 1
     - Receive handshake (MAC domain).
   * - ``s_rx_tdata``, ``s_rx_tkeep``, ``s_rx_tlast``
     - in
     - 64, 8, 1
     - Frame bytes, byte 0 of the frame in bits 7:0 of its first beat. Keep is contiguous from bit 0.
   * - ``s_rx_tuser``
     - in
     - 2
     - ``ALK_RX_TUSER_ERR`` (frame error, read with ``tlast``) and ``ALK_RX_TUSER_EXP`` (express marker,
       read on the first beat).
   * - ``cfg_default_vid``, ``cfg_default_pcp``
     - in
     - 12, 3
     - Port VID and priority for untagged and priority-tagged frames.
   * - ``cfg_max_len``
     - in
     - 11
     - Largest accepted frame in bytes.
   * - ``m_beat_valid``, ``m_beat_data``, ``m_beat_keep``, ``m_beat_last``, ``m_beat_error``
     - out
     - 1, 64, 8, 1, 1
     - Beat stream to ``alk_ibuf``, without ready.
   * - ``m_hdr_valid``, ``m_hdr_ready``, ``m_hdr_data``
     - out, in, out
     - 1, 1, 275
     - Header request (``ALK_HDR_*``).
   * - ``m_tail_valid``, ``m_tail_ready``, ``m_tail_data``
     - out, in, out
     - 1, 1, 40
     - Tail report (``ALK_TAIL_*``).
   * - ``m_rxts_valid``, ``m_rxts_data``
     - out
     - 1, 100
     - Rx time stamp record (``ALK_TSREC_*``), a one-cycle pulse.
   * - ``evt_runt``, ``evt_runt_error``
     - out
     - 1, 1
     - A runt ended (one-cycle pulse), and whether it had the error flag or was cut by a port reset.

MAC side
========

``s_rx_tready`` is high unless ``mac_reset_busy`` or ``port_rst_mac`` is asserted, ``core_ready`` (through a
two-flop synchronizer) is low, or the crossing FIFO is full. The last condition never occurs once the port is
out of reset, and a bound checker asserts it. Exactly the beats transferred at the port are written into the
FIFO, each together with its keep, last, error and express bits, the current ``mac_time`` and
``mac_time_valid``. The core side takes the time of the first beat of each frame as the frame's ingress time
stamp.

The first beat accepted after a port reset starts a frame. The MAC is reset with the port when the reset
comes from ``mac_rst``. A MAC that is not reset with the port (a core reset) must restart at a frame
boundary, because a frame tail it resumes is taken as a new frame.

Beat stream
===========

A beat read from the FIFO reaches ``m_beat_*`` two core cycles later. Let ``offset`` be the number of bytes
before the beat in its frame, ``L`` the frame length and M the value of ``cfg_max_len`` in the cycle in which
the frame's first beat is taken. The beat is forwarded when ``offset`` is below M. A later beat is dropped, except the MAC's last beat, which is replaced by a closing beat
with ``last`` and ``error`` set and its data and keep left undefined. Inside a frame every forwarded beat
has a full keep.

``m_beat_error`` is set on the last beat of a frame when any of these holds:

* the MAC's error flag was set with ``tlast``,
* ``L`` is below 64 bytes (runt),
* ``L`` is above M (too long),
* the frame was cut by a port reset.

A change of ``cfg_max_len`` takes effect at the next frame. The limit must be at most 2,000 so that a frame
fits in 32 cells.

Header request
==============

The parser reads the first four beats of every frame into registers. The outer tag is present when bytes
12 and 13 hold 0x8100 or 0x88A8, and an inner tag is present when the outer tag is followed by 0x8100. The
payload starts at byte ``P``, which is 14 with no tag, 18 with one and 22 with two. The header request is
sent one cycle after the beat that completes byte 63 leaves on ``m_beat_*``. It waits for byte 63 so that a
runt never reaches ``alk_fdb`` or ``alk_psfp``, and runts at line rate on every port cannot outrun the
lookup. The header is always complete by then.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``DA``, ``SA``
     - Bytes 0 to 5 and 6 to 11, the first byte in bits 47:40.
   * - ``TAGGED``
     - The outer tag is present.
   * - ``VID``
     - The outer tag's VID, or ``cfg_default_vid`` when there is no tag or the VID is 0.
   * - ``PCP``, ``DEI``
     - The outer tag's PCP and DEI, or ``cfg_default_pcp`` and 0 without a tag.
   * - ``ETYPE``
     - Bytes ``P - 2`` and ``P - 1``.
   * - ``EXPRESS``
     - The express marker of the first beat.
   * - ``SHORT``
     - Always 0.
   * - ``TS``
     - ``mac_time`` at the first beat.
   * - ``TSNS``
     - ``mac_sched_ns`` at the first beat.
   * - ``EPOCH``
     - ``mac_epoch`` at the first beat, so the policer can tell the two sides of a time step apart.

PTP event detection
===================

A frame is a PTP event message in either of two forms, and in both the whole PTP header up to the sequence
ID must lie inside the frame.

* EtherType 0x88F7, with ``messageType`` (low nibble of byte ``P``) from 0 to 3. The sequence ID is at bytes
  ``P + 30`` and ``P + 31``.
* EtherType 0x0800 with an IPv4 header of version 4 and an IHL of at least 5, protocol 17, fragment offset 0
  and UDP destination port 319 at bytes ``U + 2`` and ``U + 3``, where ``U = P + 4 * IHL``. The PTP header
  starts at ``U + 8``. Its ``messageType`` is reported as it is, because port 319 carries only event
  messages.

The offsets behind the IPv4 header depend on IHL, so they are computed once the third beat is in, and the
fields are captured as their beats pass. No field used by this rule lies below byte 36, which leaves the two
cycles that the offsets need.

Tail report and rx time stamp
=============================

The tail report is written one cycle after the last beat leaves on ``m_beat_*``.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``LEN``
     - Frame length in bytes as received from the MAC, in 16 bits (``ALK_RX_LEN_W``). A longer frame reports
       65,535 and keeps ``LONG`` set.
   * - ``ERR``
     - The MAC's error flag, or the frame was cut by a port reset.
   * - ``RUNT``
     - The length is below 64 bytes.
   * - ``LONG``
     - The length is above ``cfg_max_len``.
   * - ``PTP``, ``MSGTYPE``, ``SEQID``
     - The frame is a PTP event message by the rule above, with its message type and sequence ID. The flag
       does not depend on ``ERR``, ``RUNT`` or ``LONG``. Both fields are 0 when ``PTP`` is clear.

An rx time stamp record ``{SEQID, MSGTYPE, TS}`` is sent in the same cycle for a PTP event frame with
``ERR``, ``RUNT`` and ``LONG`` clear, when ``mac_time_valid`` was high at its first beat. A time stamp taken
from a replica that is not locked carries no usable time, so none is sent.

Runts
=====

A frame whose length at its last beat is below 64 bytes is a runt. Its beats still go to ``alk_ibuf`` with
the error flag on the last one, and the input buffer frees it without a verdict. No header request, tail
report or time stamp record is sent. ``evt_runt`` pulses one cycle after the tail report would have been
written, with ``evt_runt_error`` set when the MAC's error flag was set or the frame was cut by a port reset.
The counters count a runt as a received frame dropped for ``RX_ERR`` when ``evt_runt_error`` is set and
for ``RUNT`` otherwise, the order in which a verdict gives the reasons. ``cfg_max_len`` must be at least
64.

Queues and rates
================

Header requests and tail reports wait in their own FIFOs of eight entries, so back-pressure from
``alk_fdb`` and ``alk_psfp`` loses nothing. A bound checker asserts that neither FIFO is written while
full. A 64-byte frame with its preamble and the minimum inter-frame gap takes 36 core cycles at line rate,
so the depth covers bursts as long as fdb and psfp each serve the port at least once every 32 cycles on
average. Runts take no entry, so no run of them can fill either FIFO.

.. list-table::
   :header-rows: 1

   * - Item
     - Cycles
   * - FIFO output to ``m_beat_valid``
     - 2 core cycles
   * - Beat with byte 63 on ``m_beat_*`` to ``m_hdr_valid``
     - 1 core cycle, when the header FIFO is empty
   * - Last beat on ``m_beat_*`` to ``m_tail_valid`` and ``m_rxts_valid``
     - 1 core cycle, when the tail FIFO is empty
   * - Reset end to ``s_rx_tready``
     - The MAC cycle in which ``mac_reset_busy`` has fallen and the unit's own stage of ``port_rst_mac`` has
       seen it low (the cycle after ``port_rst_mac`` falls), or 2 MAC cycles after ``core_ready`` rises,
       whichever is later. The core side is out of reset by then.

Reset
=====

``rst_core`` clears the core side, both frame FIFOs and every frame in flight, with no header or tail.

``port_rst_core`` and ``port_rst_mac`` reset the two halves of the crossing FIFO together. ``s_rx_tready``
stays low while ``port_rst_mac`` is asserted. After ``mac_rst`` the MAC half is reset first and the core
side keeps reading until ``alk_port_reset`` ends its drain, so every beat accepted before the reset is taken.
A frame whose last beat was among them ends normally. When ``port_rst_core`` rises, the core side stops
reading and closes a frame that has started on ``m_beat_*`` and not ended with one beat that has ``last`` and
``error`` set and a keep of zero. When 64 bytes had been accepted it writes the tail report with ``ERR`` set
and ``LEN`` equal to the bytes accepted, and a shorter frame ends as a runt with ``evt_runt_error`` set. A
frame cut this way sends no time stamp record. The closing beat leaves within three core cycles of
``port_rst_core``, and the port is then silent until both halves are out of reset. The core side leaves reset
before the MAC side, so the first beat accepted after the reset finds it running.

Verification
============

The ingress testbench (``dv/ingress``) runs four receive units on their own MAC clocks (156.25 MHz with
offsets up to 100 ppm and a random phase) with ``alk_psfp`` and a behavioural stand-in for ``alk_fdb``.
Every frame is checked against a model of the parser written in the testbench: each beat, the header
fields, the tail report, the rx time stamp record and the verdict. The results are listed in the
specification of ``alk_psfp``.
