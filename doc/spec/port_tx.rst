==============================
Transmit port (alk_port_tx)
==============================

The transmit port carries the frames that ``alk_obuf`` streams for one port from the core domain into the
port's MAC domain and drives the two AXI4-Stream masters, express and preemptable, of the MAC merge
sublayer. Each channel has its own asynchronous FIFO. A frame leaves its channel when ``alk_tsel``
launches it, and then without gaps until ``tlast``. The unit reports the start of every frame back to
``alk_obuf`` as a commit, drops the frames that transmission selection flushes and reports the flush behind
the commits, and it time-stamps PTP event frames with the replica time of their first beat.

Ports
=====

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Domain
     - Meaning
   * - ``clk_core``, ``port_rst_core``
     - in
     - 1
     - core
     - Core clock and core half of the port reset.
   * - ``mac_clk``, ``port_rst_mac``
     - in
     - 1
     - MAC
     - MAC clock and MAC half of the port reset.
   * - ``mac_reset_busy``
     - in
     - 1
     - MAC
     - A port reset is on its way to the MAC domain or in it, from the top.
   * - ``mac_time``
     - in
     - 80
     - MAC
     - Replica time ``{seconds, ns}``.
   * - ``s_tx_valid``, ``s_tx_ready``, ``s_tx_channel``
     - in, out, in
     - 1, 2, 1
     - core
     - Beat from ``alk_obuf``. It moves when ``s_tx_valid`` and ``s_tx_ready[s_tx_channel]`` are high.
   * - ``s_tx_data``, ``s_tx_keep``, ``s_tx_last``, ``s_tx_user``
     - in
     - 64, 8, 1, 5
     - core
     - Beat contents and sideband (``ALK_TXU_*``: class, PTP, first).
   * - ``m_commit_valid``, ``m_commit_class``, ``m_commit_channel``, ``m_commit_len``
     - out
     - 1, 3, 1, 11
     - core
     - One pulse per frame whose first beat the MAC accepted, with its class, channel and length in bytes.
   * - ``m_flush_valid``, ``m_flush_channel``, ``m_flush_frames``
     - out
     - 1, 1, 2
     - core
     - The channel's oldest uncommitted frames, this many, were flushed. Never in a commit cycle.
   * - ``launch``, ``launch_len``
     - in
     - 2, 22
     - MAC
     - Start the head frame of the channel, and its length at ``[ch*11 +: 11]``.
   * - ``flush``, ``flush_frames``
     - in
     - 2, 4
     - MAC
     - Drop the channel's oldest frames not launched, 1 or 2 of them at ``[ch*2 +: 2]``.
   * - ``chan_head_ready``
     - out
     - 2
     - MAC
     - The head frame cannot underrun.
   * - ``chan_frame_done``
     - out
     - 2
     - MAC
     - The last beat of a frame is accepted in this cycle.
   * - ``chan_busy``
     - out
     - 2
     - MAC
     - From the launch cycle to the cycle of the last accepted beat.
   * - ``chan_first_waiting``
     - out
     - 2
     - MAC
     - From the launch cycle to the cycle in which the first beat is accepted.
   * - ``m_txe_*``, ``m_txp_*``
     - out, ``tready`` in
     - 1, 64, 8, 1
     - MAC
     - AXI4-Stream masters (``tvalid``, ``tready``, ``tdata``, ``tkeep``, ``tlast``), express and preemptable.
   * - ``m_txts_valid``, ``m_txts_data``
     - out
     - 1, 100
     - MAC
     - Egress time stamp record (``ALK_TSREC_*``), a one-cycle pulse.

Channel FIFOs
=============

Each channel has an asynchronous FIFO of 32 beats that holds data, keep, last and the sideband. Beats from
``alk_obuf`` pass an intake queue of two registers, and ``s_tx_ready[ch]`` is high while it has a free
register, so it comes from registers and does not depend on ``s_tx_valid``, ``s_tx_channel`` or the beat.
The oldest beat moves on to the FIFO in the cycle in which the FIFO has room for it or it is discarded (see
Flush). While the queue is empty a beat moves on in the cycle in which it moves on ``s_tx``, so the queue
adds no latency, and beats wait in it only while the FIFO cannot take them.

A frame may start only when it cannot underrun, which is the case once its last beat or at least eight of
its beats are in the FIFO, because ``alk_obuf`` then delivers at least a cell every two slots to the
channel. The core side counts the beats of the frame being written and, when the frame reaches its last or
its eighth beat, sends a token through a second asynchronous FIFO of eight entries. The token is held back
four core cycles so that it cannot be seen in the MAC domain before the beats it stands for, whatever the
synchronizers of the two FIFOs resolve. ``chan_head_ready`` is high while a token is waiting, and a launch
takes one.

Launch and output
=================

Each master has one output register. From a launch until the last beat, the register is reloaded from the
FIFO whenever it is empty or its beat is accepted. The first beat is offered in the cycle after the launch,
and each further beat in the cycle after the previous one is accepted, so a frame is never interrupted.
``tvalid`` and the payload hold while ``tready`` is low. Beats in the FIFO that have not been launched are
never offered.

``chan_busy`` is high in the launch cycle and until the last beat is accepted, and ``chan_frame_done`` is
high in the cycle that beat is accepted. ``chan_first_waiting`` is high in the launch cycle and until the
first beat is accepted, that cycle included. Transmission selection releases no change of the pause request
while it is high on the express channel, and it comes from registers only, because the release blocks the
launch decision in its own cycle.

Commits and flushes
===================

The first accepted beat of every frame produces a commit with the class from its sideband, its channel and
the length that came with its launch. Each channel keeps its commit in a register until the single write
port of a four-entry asynchronous FIFO into the core takes it, the express channel first, so commits of
both channels in the same MAC cycle are both delivered. A flush is kept the same way and enters the FIFO
only when no commit is waiting and its channel has no launched frame whose first beat the MAC has not yet
accepted, so ``alk_obuf`` sees the commits of every frame launched before the flush first. The core side reads one entry per cycle onto ``m_commit_*`` or ``m_flush_*``. Frames are at least
eight beats long, so a register is always free again before its channel's next frame starts.

Flush
=====

A flush names the channel's oldest frames that were fetched and not launched. Their beats may still be on
their way from ``alk_obuf``, and ``alk_obuf`` sends every beat of a flushed frame that it had started to
read.

Both sides number the frames of the channel in the order ``alk_obuf`` sends them, mod 32. The MAC side
counts every launch and every flushed frame, and keeps the number of the first flushed frame not yet
passed by a launch, but never more than eight frames below the next number. A run of flushes with no launch
between can be of any length, and the limit keeps the range within the numbers. The frames it leaves out
have already passed the core side, because ``alk_obuf`` accepts a fetch only while no frame of the channel
is being read, so at most one flushed frame can still be on its way. The two numbers cross to the core side
through a bundle crossing whenever they change.
There, the beats of a frame whose number lies in that range leave the intake queue at one per core cycle
without entering the FIFO, except the last one, which is written (its data is not used) so that every
flushed frame still ends with one last beat in the FIFO. Such beats move on whatever the room in the FIFO, and
the intake queue holds while the last one waits for room. A range is used from the core cycle after it
arrives, and it is compared with the frame of the oldest beat of the intake queue. A range that arrives late names only frames that were flushed, so the
discard never takes a beat of a launched frame.

The MAC side counts the frames and their tokens to drop, takes their beats from the FIFO until it has seen
as many last beats, and takes as many tokens. ``chan_head_ready`` stays low until both counts are zero,
because the beats of a later frame queue behind the dropped ones. A flushed frame is never offered to the
MAC. A flush can arrive while a frame of the channel is on the wire or launched and waiting for the MAC. Its
beats are ahead of the flushed ones in the FIFO, so the dropping starts once its last beat has left the
FIFO.

Beats are dropped from the FIFO at one per MAC cycle. The range reaches the core side within one round
trip of the bundle crossing after the flush, a few MAC cycles, and from then on each flushed frame adds
only its last beat. A flush therefore delays the next frame of the channel by one MAC cycle for each beat
of the flushed frames written before the range arrived and one for each of their last beats, counted from
the end of the frame on the wire when the flush came behind one (a preemptable frame preempted by an
express frame, for example). While that frame is held, no more than the 32 beats the FIFO holds can be
written, and two more wait in the intake queue.

Egress time stamps
==================

The replica time in the cycle of the first accepted beat is the frame's egress time stamp. A frame whose
sideband has the PTP flag set is parsed as it passes, with the rule of ``alk_port_rx``: up to two tags,
EtherType 0x88F7 with the PTP header right after it, or IPv4 with UDP, where the PTP header follows the
IPv4 header (of ``4 * IHL`` bytes) and the 8-byte UDP header. The message type is the low nibble of the
first byte of the PTP header and the sequence ID is in its bytes 30 and 31. The parser looks at the current
and the previous beat, and the offsets are known at the third beat. A field counts only if all its bytes are
inside the frame.

One cycle after the last beat, a frame with the PTP flag and both fields found gives a record
``{SEQID, MSGTYPE, TIME}``. Records of the two channels are held one each and leave one per cycle, express
first, on ``m_txts_*``. ``alk_time`` queues them per port.

Reset
=====

``port_rst_core`` and ``port_rst_mac`` reset both halves of every crossing (data, token, commit) together, and
the drop counts. After ``mac_rst`` the MAC half is reset first, and the core side keeps reading the commit
FIFO until ``alk_port_reset`` ends its drain, so the commit of every frame whose first beat the MAC accepted,
and every flush written before the reset, reaches ``alk_obuf``. Both ``tvalid`` outputs are low while
``mac_reset_busy`` is high, from the cycle in which ``mac_rst`` is high, and the channels take a beat as
accepted only where the port transferred it. The MAC accepts one first beat per cycle, so every commit is
written in the cycle after its first beat, before the reset reaches the logic. A flush can still be held in
its register then and is lost, which changes no count, because the flushed frames still wait in ``alk_obuf``
and are discarded and counted with the others. In the MAC domain the output registers clear, so a frame on the
wire ends without ``tlast``. Its time stamp record is made only when its last beat was accepted, and then
leaves on ``m_txts_*`` within two cycles, before the reset reaches the logic. No beat is offered during the
reset, and after it only frames written after the reset and then launched are sent. ``s_tx_ready`` is low
while ``port_rst_core`` is high.

Verification
============

``alk_port_tx`` is tested with ``alk_tsel`` in ``dv/egress/tb_egress.sv`` (see the transmission selection
specification for the list of tests). The MAC model compares every byte of every frame and the length, and
takes the replica time at each first accepted beat to check the time stamp, the message type and the
sequence ID of every PTP frame (0x88F7 with and without a tag, IPv4 with options and UDP, with and without a
tag). The bound checker asserts on each master that ``tvalid`` holds until ``tready``, that the payload
is stable while it waits, that there is no gap inside a frame, that keep is full except on the last beat
and contiguous on it, and that nothing is offered in reset. On the core side it checks that ``s_tx_ready`` is
low while both intake registers are full and that a held beat stays until it moves on. It also checks that the first beat after a
launch carries the sideband's first flag, that no token is lost, that no commit, flush or record is
overwritten before it leaves, that a flush crosses only after the commit of every launched frame of its
channel, that no beat is dropped before the frame on the wire has left the FIFO, that nothing launches
while flushed frames remain, and that the core side discards the beats of exactly the frames in the range
it uses and keeps their last beat. The flush is tested in ``egress_flush_express``, ``egress_flush_closed``,
``egress_flush_nopreempt``, ``egress_flush_busy`` and ``egress_flush_long``, where the MAC model would
report any beat of a flushed frame. In ``egress_flush_long`` the returned frame is long and mostly still in
``alk_obuf`` when it is flushed behind a preempted frame, and the class 0 frame behind it must be decided
in its window.
