=================================================
Per-stream filtering and policing (alk_psfp)
=================================================

The unit decides the fate of every received frame. It works in two phases. In the header phase it takes
each lookup result of ``alk_fdb``, identifies the frame's stream by destination MAC and VID, and reads the
stream filter of that stream once. The filter fields then wait, with the lookup result, in a queue of the
frame's ingress port. In the tail phase it joins each tail report of ``alk_port_rx`` with the queued
result of the same frame, applies the maximum SDU and the blocking rule, and sends one verdict to the input
buffer of the port. For an error-free frame that is forwarded and may be learned, it also sends a learn
request back to ``alk_fdb``.

The unit holds 2,048 stream identification entries and 1,024 stream filters, and serves table access for
both. Stream gates and meters are not built yet. Their filter fields exist and are stored, but a filter that
enables a gate or a meter acts as if both were disabled.

Ports
=====

``N`` is ``NUM_PORTS``. Per-port vectors are packed with port ``p`` at ``[p*W +: W]``.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Meaning
   * - ``clk``, ``rst``
     - in
     - 1
     - Core clock and synchronous reset, active high.
   * - ``s_res_valid``, ``s_res_data``
     - in
     - 1, 219
     - Lookup result (``ALK_RES_*``), one per cycle at most, without ready.
   * - ``s_tail_valid``, ``s_tail_ready``, ``s_tail_data``
     - in, out, in
     - N, N, N*35
     - Tail reports (``ALK_TAIL_*``). Ready is high for at most one port per cycle.
   * - ``m_verdict_valid``, ``m_verdict_data``
     - out
     - N, N*37
     - Verdicts (``ALK_VER_*``), a one-cycle pulse on the port's bit. All ports carry the same data.
   * - ``m_learn_valid``, ``m_learn_ready``, ``m_learn_data``
     - out, in, out
     - 1, 1, 64
     - Learn request (``ALK_LEARN_*``).
   * - ``cfg_pcp_map``
     - in
     - N*24
     - Class of each PCP per port, 3 bits per PCP with PCP 0 at the lowest bits.
   * - ``tbl_cmd_valid``, ``tbl_cmd_table``, ``tbl_cmd_op``, ``tbl_cmd_index``, ``tbl_cmd_data``
     - in
     - 1, 4, 3, 16, 128
     - Table access command.
   * - ``tbl_done``, ``tbl_status``, ``tbl_index``, ``tbl_rdata``
     - out
     - 1, 2, 16, 128
     - Answer to a command for table 2 or 3, a one-cycle pulse.
   * - ``init_done``
     - out
     - 1
     - High once the init sweep has ended.

Header phase
============

A result is registered, its key is hashed, and the set of the stream identification table is read in the
next cycle. The four ways are compared in the cycle after, and on a match the filter of the stream handle is
read. One cycle later the filter fields and the fields of the result that the tail phase needs are written
into the queue of the ingress port. The phase takes one result every cycle and a result reaches its queue
five cycles after ``s_res_valid``.

Hash
----

The key is the 60-bit value ``{VID[11:0], DA[47:0]}``, with the first address octet in ``DA[47:40]``. Bit
``i`` of the key is folded onto bit ``i mod 9`` of the set number:

.. code-block:: text

   set = key[8:0] ^ key[17:9] ^ key[26:18] ^ key[35:27] ^ key[44:36] ^ key[53:45] ^ {3'b0, key[59:54]}

The VID is the one in the lookup result, so an untagged or priority-tagged frame uses the port's default
VID. When several ways of a set hold the key, the lowest way wins.

Filter match
------------

A frame is policed by filter ``h`` when its key is found with handle ``h``, the filter's ``VALID`` bit is set,
and either ``PRIO_EN`` is clear or ``PRIO`` equals the frame's PCP. Every other frame passes unpoliced. The
filter fields are read once per frame, at the header phase, so a filter written while a frame is between its
two phases acts on that frame with its old fields. The blocked flag is the exception, see below.

Tail phase
==========

A round-robin arbiter picks one port among those whose tail report and queued result are both present,
takes both in the same cycle, and the verdict and learn request leave two cycles later. The join therefore
takes one frame per cycle in total. Each port's results and tails arrive in frame order and the queue keeps
that order, so the verdicts of each port follow the order of its frames. A verdict can reach the input
buffer before or after the frame's last beat.

The drop reason is the first of these that applies, with ``len`` the tail's ``LEN``:

.. list-table::
   :header-rows: 1

   * - Condition
     - REASON
   * - Tail ``ERR``
     - ``ALK_DROP_RX_ERR``
   * - Tail ``RUNT``
     - ``ALK_DROP_RUNT``
   * - Tail ``LONG``
     - ``ALK_DROP_TOO_LONG``
   * - Result ``DROP``
     - the result's ``REASON``
   * - Policed by filter ``h`` and ``blocked[h]`` set
     - ``ALK_DROP_BLOCKED``
   * - Policed by filter ``h``, its ``SDU`` non-zero and ``len > SDU``
     - ``ALK_DROP_SDU``
   * - Otherwise
     - ``ALK_DROP_NONE``

``DROP`` is set when the reason is not ``ALK_DROP_NONE``. ``MASK`` is the result's mask, ``CLASS`` is
``cfg_pcp_map`` of the ingress port at the result's PCP, ``DE`` is the result's DEI, and ``PTP`` and ``LEN``
come from the tail. For a frame whose header was marked ``ALK_HDR_SHORT``, ``MASK``, ``CLASS`` and ``DE`` are
undefined. Such a frame is always a runt or an errored frame and is dropped for that reason.

Blocking
--------

Each filter has a blocked flag in flops. A frame policed by filter ``h`` with ``BLOCK_EN`` set and
``len > SDU`` (``SDU`` non-zero) sets ``blocked[h]``, unless the tail reports ``ERR``, ``RUNT`` or
``LONG``. A result drop of fdb does not prevent it. Every later frame policed by ``h`` is then dropped with
``ALK_DROP_BLOCKED`` until a table write of the filter clears the flag. The flag is read and set in the same
cycle, so the next frame of the stream already sees it. When a frame sets a flag in the same cycle as a table
write to that filter, the flag ends set.

Learn requests
--------------

A learn request ``{PORT, VID, SA}`` is made for every frame with reason ``ALK_DROP_NONE`` and the result's
``LEARN`` set. It is held until ``m_learn_ready`` takes it. A request made while an earlier one is still
held is dropped, so learning never stalls the verdicts. Nothing counts these drops.

Tables
======

The unit owns table 2 (stream identification) and table 3 (stream filters) and answers every command for
them with exactly one ``tbl_done``. Commands for other tables are ignored. The lookups have priority on both
memories, and a command uses a cycle in which no result reads the memory, so a command is answered after the
minimum latency below plus one cycle for every cycle in which it had to wait. It waits only while results
arrive in consecutive cycles.

.. list-table::
   :header-rows: 1

   * - Table
     - Op
     - Index or key
     - Action
     - Status
     - Minimum latency
   * - 2
     - READ
     - index below 2,048
     - ``tbl_rdata`` is the entry
     - OK
     - 4
   * - 2
     - WRITE
     - index below 2,048
     - The entry is written as given
     - OK
     - 5
   * - 2
     - LOOKUP
     - ``DA``, ``VID`` of the data
     - ``tbl_index`` and ``tbl_rdata`` are those of the entry
     - OK, NOTFOUND
     - 4
   * - 2
     - INSERT
     - ``DA``, ``VID``, ``HANDLE`` of the data
     - Overwrites the way holding the key, else takes the lowest free way
     - OK, FULL
     - 5
   * - 2
     - DELETE
     - ``DA``, ``VID`` of the data
     - Clears the way holding the key
     - OK, NOTFOUND
     - 5
   * - 3
     - READ
     - index below 1,024
     - ``tbl_rdata`` is the filter, with ``BLOCKED`` from its flag
     - OK
     - 3
   * - 3
     - WRITE
     - index below 1,024
     - The filter is written, and ``blocked[index]`` takes ``BLOCKED``
     - OK
     - 2

Latencies count from the cycle of ``tbl_cmd_valid`` to the cycle of ``tbl_done``. Any other op, and an index
out of range, is answered with REFUSED one cycle after the command, with nothing changed. The stream
identification index is ``{set, way}``. INSERT, LOOKUP and a successful DELETE return the index of the way
used. INSERT returns FULL when all four ways hold other keys. WRITE and READ by index do not check keys, so
software that writes by index must keep each key in one way. Entries use the ``ALK_SIDE_*`` and ``ALK_SFE_*``
layouts. The stream identification RAM holds a set in one word of four 71-bit entries, way ``w`` at
``[71*w +: 71]``. The filter RAM keeps the ``BLOCKED`` bit at zero.

Stream gates and meters
=======================

Neither is built. ``GATE_EN``, ``GATE``, ``METER_EN`` and ``METER`` are stored and read back, and have no
effect on verdicts. The reasons ``ALK_DROP_GATE`` and ``ALK_DROP_RED`` are never given.

When stream gates are added, each gate's state at a frame's ingress time stamp must come from a table on
the header side, written by the gate engine. That table must hold the next three events of each gate, and
config changes, cycle restarts and time steps count as events as well as the steps of the gate list. A
stream gate list whose cycle time is below 2 us must be refused when it is written.

Init and reset
==============

After ``rst`` the unit writes zero into every set of the stream identification RAM and every filter, which
takes 1,024 cycles, and then raises ``init_done``. The blocked flags, the port queues and every frame in
flight are cleared by the reset itself. No result may arrive before ``init_done``, and none does, because
the receive ports stay not ready until then. A command issued in the first cycle after ``init_done`` rises is
served normally.

Measured results
================

The ingress testbench drives four ``alk_port_rx`` units on MAC clocks of 156.25 MHz with offsets up to
100 ppm and a random phase, the real ``alk_psfp``, and a behavioural stand-in for ``alk_fdb`` that takes
one header per cycle with random back-pressure and answers each header after 2 to 7 cycles. The stand-in
derives its result from the header it receives by fixed rules. A model in the testbench parses every frame
from its bytes, applies the same rules and the table contents it wrote, and predicts every beat, header,
tail, time stamp record, verdict and learn request. Each test ends with no frame unanswered.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
     - Result
   * - ``ingress_parse``, ``ingress_parse_seed2``
     - Random frames with zero, one or two tags, priority tags, PTP over Ethernet and over IPv4 with IHL 5
       to 7, runts, frames at and over the maximum length (up to 2,100 bytes), MAC errors, one port with an
       unlocked replica
     - 1,000 frames each, all fields as predicted
   * - ``ingress_line_rate``
     - Frames of 64 to 72 bytes with a one-cycle gap, fdb stalls of 20 to 120 cycles
     - 1,600 frames, at most 4 header and 4 tail entries queued, verdicts in up to 9 consecutive cycles
   * - ``ingress_learn_drop``
     - ``m_learn_ready`` high in 10 percent of the cycles
     - 280 learns taken, each predicted and in order per port, 25 dropped while one was held
   * - ``ingress_stream``
     - Insert, lookup, overwrite, delete, full set, read and write by index, refused ops, 120 random
       commands, filters with and without priority match, SDU drops, blocking, a flag cleared and one set by
       software, an errored oversize frame, lookups during traffic
     - 1,204 frames, 670 policed (99 SDU drops, 158 blocked), 389 table answers as predicted
   * - ``ingress_reset_mac``
     - 12 MAC-domain resets, 8 of them in mid-frame
     - Each cut frame ends errored with its prefix intact, ready back within 9 MAC cycles, the beat offered
       during each reset taken in the first ready cycle, other ports undisturbed
   * - ``ingress_reset_core``
     - 3 core resets in mid-traffic, a table command in the first cycle after each sweep
     - Tables empty after each reset, ready back 2 MAC cycles after the sweep, 12 first-cycle accesses,
       traffic checked after each
   * - ``ingress_random_init``
     - ``ingress_parse`` from a random initial state of both units
     - As ``ingress_parse``

The testbench also runs in Verilator, where the six test kinds cover every line of the unit's RTL.
