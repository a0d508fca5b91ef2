=====================================
Transmission selection (alk_tsel)
=====================================

Transmission selection decides, for one port, which frame is sent next on each of the two transmit
channels (express and preemptable) and in which MAC cycle it starts. Its core half passes the output
buffer's head status into the MAC domain and carries fetch requests back to ``alk_obuf``. Its MAC half holds
one launcher per channel. A launcher picks frames by strict priority among the classes steered to its
channel, fetches them ahead into the channel's queue in ``alk_port_tx``, and starts each one in the MAC
cycle in which every check holds.

Ports
=====

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Domain
     - Meaning
   * - ``clk_core``, ``rst_core``, ``port_rst_core``
     - in
     - 1
     - core
     - Core clock, core reset (reaches the unit through ``port_rst_core``), core half of the port reset.
   * - ``mac_clk``, ``port_rst_mac``
     - in
     - 1
     - MAC
     - MAC clock and MAC half of the port reset.
   * - ``mac_time``, ``mac_time_valid``
     - in
     - 80, 1
     - MAC
     - Replica time and lock flag.
   * - ``mac_cfg``
     - in
     - 32
     - MAC
     - MAC-domain configuration (``ALK_MACCFG_*``).
   * - ``head_valid``, ``head_len``, ``head_count``
     - in
     - 8, 88, 4
     - core
     - Head status of the eight class queues from ``alk_obuf``, and its count of accepted fetches mod 16.
   * - ``m_fetch_valid``, ``m_fetch_ready``, ``m_fetch_class``, ``m_fetch_channel``
     - out, in, out, out
     - 1, 1, 3, 1
     - core
     - Fetch request: stream the next frame of the class into the channel.
   * - ``launch``
     - out
     - 2
     - MAC
     - One-cycle pulse per channel (bit 0 express, bit 1 preemptable): start the head frame.
   * - ``chan_head_ready``, ``chan_frame_done``, ``chan_busy``
     - in
     - 2
     - MAC
     - Channel state from ``alk_port_tx``.
   * - ``tx_hold``
     - out
     - 1
     - MAC
     - Hold request to the MAC merge sublayer, low.

Head status and fetches
=======================

The core half offers ``{head_count, head_valid, head_len}`` to a bundle crossing in every cycle, so a new
snapshot reaches the MAC half every three to four MAC cycles. Fetches go the other way through an
asynchronous FIFO of four entries, whose read side drives ``m_fetch_*``. A fetch waits there until
``alk_obuf`` takes it, and fetches are taken in the order they were issued.

The launcher counts its own fetches mod 16. For each class it keeps the number of its latest fetch and
whether that fetch is still unreflected. A fetch is reflected once the status's ``head_count`` has passed
it. A class's head status is used only while every fetch of that class is reflected, because only a fetch
of class ``c`` can remove a frame from class ``c``. So a stale status never leads to a fetch of a frame that
was already fetched, while other classes keep their status. At most 14 fetches may be unreflected.

Channel steering
================

While ``ALK_MACCFG_PREEMPT_EN`` is low, every class uses the express channel. Otherwise the classes set in
``ALK_MACCFG_PREEMPT_MASK`` use the preemptable channel. A class whose wanted channel differs from its
current one is no longer fetched, and it moves once none of its frames is fetched, queued or on the wire in
either channel. Frames of one class therefore never overtake each other, whatever the order of
configuration changes.

Frame selection
===============

Each launcher looks at the classes currently on its channel and not waiting to move, from class 7 down. The
first class whose status is unknown or shows a frame decides: if its status shows a frame, that frame is
fetched, and if its status is unknown the channel waits. A lower class is never fetched while a higher one
of the channel may still have a frame.

A channel fetches when all of these hold:

* a MAC configuration has arrived and ``ALK_MACCFG_TX_EN`` and ``mac_time_valid`` are high,
* fewer than two of its fetched frames have not been launched,
* its backlog is at most 32 MAC cycles,
* the gate of the class is open at the predicted start and the frame ends before the gate closes,
* the fetch FIFO has room and the status window allows it.

The backlog is the predicted time until the channel is free: what remains of the frame on the wire plus
the duration of each fetched frame not yet launched. ``alk_obuf`` reads one frame per channel at a time and
takes fetches in order, so a fetch issued while the channel's earlier frames do not yet fit in its 32-beat
queue would hold back the other channel's fetches. The backlog limit avoids that, and it still fetches the
next frame 32 cycles before a long frame ends. When both channels can fetch in the same cycle they take
turns.

Duration rule
=============

A frame of ``L`` bytes occupies ceil((L + 20) / 8) + 1 MAC cycles: the frame with its 8-byte preamble and
12-byte inter-frame gap, eight bytes per 6.4 ns cycle, and one cycle for the MAC's worst alignment. A 64-byte
frame takes 12 cycles by this rule. The rule gives the predicted start of a fetched frame and, once the gate
lists exist, the guard band check.

Launch
======

A launcher starts its head frame, pulsing ``launch`` for one cycle, in the first MAC cycle in which:

* the channel has a fetched frame and ``chan_head_ready`` is high,
* the channel is free: ``chan_busy`` is low, or ``chan_frame_done`` is high in this cycle,
* ``ALK_MACCFG_TX_EN`` and ``mac_time_valid`` are high,
* the gate of the class is open and the frame ends before the gate closes.

The launch is registered, so it follows the deciding cycle. The first beat leaves ``alk_port_tx`` in the
cycle after the launch. When the last beat of a frame is accepted in cycle t, the next frame of the channel
can be launched in t+1 and its first beat offered in t+2, so back-to-back 64-byte frames take nine MAC
cycles each with a MAC that is always ready.

Until the gate lists exist, every gate is open and none ever closes. The checks already sit in the fetch and
launch decisions and will take the gate state and the time to the next close from the gate events.

The MAC configuration counts as arrived once ``ALK_MACCFG_TX_EN`` reads 1. Its MAC-domain copy clears on a
port reset, so no frame starts after a port reset until the configuration has been sent again.

Reset
=====

``port_rst_core`` and ``port_rst_mac`` reset both halves of both crossings together, the fetch count, the
class bookkeeping, the channel queues and the launch state. ``alk_obuf`` holds ``head_count`` at 0 during
the port reset, in step with the launcher's fetch count. Frames fetched and not started are dropped by
``alk_obuf``, and a frame on the wire is cut by ``alk_port_tx``.

Not built
=========

* The gate control lists (admin and operational, 256 entries), the walker with base time, cycle time and
  cycle time extension, and the gate events sent to the MAC domain.
* The guard band, the credit-based shapers and the hold and release operations. ``tx_hold`` is low.
* Flushing a channel whose head frame fails its final check. The rule is fixed: when the final check of
  a fetched frame fails, the launcher flushes that channel, the output buffer returns every uncommitted
  frame of the channel to the head of its class queue in order, and the launcher chooses again.
* Resending the gate state after a port reset. When the port leaves reset, the walker sends the gate state
  in force and every event still ahead, and the launcher starts no frame before they have arrived.

Verification
============

The testbench ``dv/egress/tb_egress.sv`` runs ``alk_tsel`` and ``alk_port_tx`` of one port with a model of
``alk_obuf`` (class queues, head status with its fetch count, one fetch per slot and only for a channel
whose reader is idle, one beat per core cycle shared by the channels, commits checked against its fetched
frames) and a MAC model per channel that checks every byte, the per-class order and the channel of each
frame. The MAC clock runs at a random offset of up to 100 ppm and a random phase.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
     - Result (seed 1)
   * - ``egress_rate``
     - 300 back-to-back 64 B frames per channel, MAC always ready
     - 116.7 % of line rate on each channel
   * - ``egress_mixed``
     - 1518 B frames on express and 64 B frames on preemptable
     - 100.7 % and 116.7 %
   * - ``egress_priority``
     - 48 frames of all classes queued with transmit disabled, then enabled
     - strict priority order, no error
   * - ``egress_preempt``
     - 600 frames, preemption and mask changed 12 times, MAC and fetch stalls
     - per-class order kept over 14 moves between channels
   * - ``egress_stall``
     - 400 frames up to 1518 B, 60 % tready and 50 % fetch ready
     - all frames intact, one commit each
   * - ``egress_reset``
     - MAC reset in the middle of a frame, twice
     - no stray beat, recovery, a frame in the first cycle after reset

No frame starts while ``mac_time_valid`` is low, which every test checks before enabling the replica.
