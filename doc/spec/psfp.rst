=================================================
Per-stream filtering and policing (alk_psfp)
=================================================

The unit decides the fate of every received frame. It works in two phases. In the header phase it takes
each lookup result of ``alk_fdb``, identifies the frame's stream by destination MAC and VID, and reads the
stream filter of that stream once. The filter fields then wait, with the lookup result, in a queue of the
frame's ingress port. In the tail phase it joins each tail report of ``alk_port_rx`` with the queued
result of the same frame, applies the maximum SDU, the blocking rule, the stream gate and the meter, and
sends one verdict to the input buffer of the port. For an error-free frame that is forwarded and may be learned, it also sends a learn
request back to ``alk_fdb``.

The unit holds 2,048 stream identification entries, 1,024 stream filters, 256 stream gates with their lists
in a shared pool of 2,048 entries, and 256 two-rate, three-color meters. A filter can name one gate and one
meter. The gate state used for a frame is the state in force at the frame's ingress time stamp, read in the
header phase from a table that the gate engine fills ahead of time. The maximum SDU, the gate's interval
octet budget and the meter are applied in the tail phase, in the order in which tails are joined.

Structure
=========

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``alk_psfp``
     - Init sweep, table answers, instances
   * - ``alk_psfp_head``
     - Header phase with the stream identification and filter RAMs
   * - ``alk_psfp_join``
     - Port queues and the join of tails with queued results
   * - ``alk_psfp_tail``
     - Blocking, SDU, octet budgets, verdicts, statistics and learn requests
   * - ``alk_psfp_tbl``, ``alk_psfp_hash``
     - Access to tables 2 and 3, set hash
   * - ``alk_psfp_meter``
     - Meter RAM, meter time, table 5
   * - ``alk_psfp_meter_calc``
     - Meter arithmetic from the RAM word to the new buckets and the color
   * - ``alk_psfp_gate``
     - Per-gate flags, visit slot, horizons, calculator access
   * - ``alk_psfp_gate_ram``
     - Stream gate RAMs and the sharing of their ports
   * - ``alk_psfp_gate_walk``
     - Gate engine pipeline
   * - ``alk_psfp_gate_look``
     - Header-side table and its lookup
   * - ``alk_psfp_gate_commit``
     - Commit sequencer
   * - ``alk_psfp_gate_step``, ``alk_psfp_gate_sum``
     - Step sequencer and the interval sums of the pool
   * - ``alk_psfp_gate_tbl``
     - Access to tables 4 and 8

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
     - 1, 283
     - Lookup result (``ALK_RES_*``), one per cycle at most, without ready.
   * - ``s_tail_valid``, ``s_tail_ready``, ``s_tail_data``
     - in, out, in
     - N, N, N*40
     - Tail reports (``ALK_TAIL_*``). Ready is high for at most one port per cycle.
   * - ``m_verdict_valid``, ``m_verdict_data``
     - out
     - N, N*42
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
     - Answer to a command for table 2, 3, 4, 5 or 8, a one-cycle pulse.
   * - ``init_done``
     - out
     - 1
     - High once the init sweep has ended.
   * - ``sched_now``
     - in
     - 64
     - Schedule time of the master clock, ns.
   * - ``step_pending``, ``step_at``, ``step_offset``, ``step_apply``
     - in
     - 1, 64, 64, 1
     - A step is announced, its instant in the old time, the signed step, and the cycle before ``sched_now``
       jumps.
   * - ``sched_epoch``, ``step_epoch``
     - in
     - 4, 4
     - Epoch of ``sched_now``, and the epoch that the announced step starts.
   * - ``commit_valid``, ``commit_mask``, ``commit_time``
     - in
     - 1, N+2, 64
     - Joint commit. Bit ``ALK_SCH_SGATE`` of the mask selects the stream gates.
   * - ``calc_req_valid``, ``calc_req_ready``, ``calc_req_base``, ``calc_req_cycle``, ``calc_req_now``
     - out, in, out, out, out
     - 1, 1, 64, 32, 64
     - Request to the cycle-start calculator, held until ready.
   * - ``calc_resp_valid``, ``calc_resp_future``, ``calc_resp_start``
     - in
     - 1, 1, 64
     - Answer of the calculator.
   * - ``sch_pending``
     - out
     - 1
     - A commit is being prepared or some gate waits for its change time.
   * - ``evt_change_error``
     - out
     - 1
     - Pulse per gate refused at a commit.
   * - ``pst_valid``, ``pst_data``
     - out
     - 1, 24
     - Per-stream statistics record (``ALK_PST_*``), one per frame policed by a filter, in the cycle of its
       verdict.
   * - ``psfp_evt_blocked``
     - out
     - 1
     - Pulse when a filter's blocked flag goes from clear to set.

Header phase
============

A result is registered, its key is hashed, and the set of the stream identification table is read in the
next cycle. The four ways are compared in the cycle after, and on a match the filter of the stream handle is
read. One cycle later the header table of the filter's gate is read at the result's ``TSNS``, and three
cycles after that the filter fields, the gate state and the fields of the result that the tail phase needs
are written into the queue of the ingress port. The gate is looked up with the result's ``TSNS`` and
``EPOCH``. The phase takes one result every cycle and a result reaches
its queue nine cycles after ``s_res_valid``.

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

A round-robin arbiter picks one port among those whose tail report and queued result were both present in
the cycle before, takes both, and the verdict, statistics record and learn request leave thirteen cycles
later. The requests are formed a cycle ahead, so a port whose frame was taken asks again two cycles
later. The join takes one frame per cycle in total. A frame whose filter names a meter is joined only in
every second cycle and only while no earlier frame of the same meter is still in the meter pipeline, so
metered frames are taken at up to 266 Mpps in total and one frame of a given meter every 14 cycles. Each port's results and tails arrive in frame order and the queue keeps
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
   * - ``GATE_EN``, and the gate closed at the stamp, closed by one of its status flags, or its interval
       octet budget short of ``len``
     - ``ALK_DROP_GATE``
   * - ``METER_EN``, meter ``VALID``, and the color red, or yellow with ``DROP_YELLOW``
     - ``ALK_DROP_RED``
   * - Otherwise
     - ``ALK_DROP_NONE``

``DROP`` is set when the reason is not ``ALK_DROP_NONE``. ``MASK`` is the result's mask. ``CLASS`` is
``cfg_pcp_map`` of the ingress port at the IPV of the gate state when the filter names a gate and that state
sets an IPV, and at the result's PCP otherwise. ``DE`` is the result's DEI, or set when the meter colored the
frame yellow. ``PTP`` and ``LEN`` come from the tail. A frame reaches the gate only when no earlier reason
applies, and the meter only when no reason up to the gate applies. Only frames that reach the meter take
tokens. For a frame whose header was marked ``ALK_HDR_SHORT``, ``MASK``, ``CLASS`` and ``DE`` are
undefined. Such a frame is always a runt or an errored frame and is dropped for that reason.

``len`` has the 16 bits of the tail, and the SDU check, the gate's octet budget and the verdict take all of
them. The meter takes only the low 11 bits. That is enough because the receive unit marks every frame over
its port's maximum length, which is at most 2,047 bytes, with ``LONG``, and such a frame never reaches the
meter. The bound checker asserts that a tail without ``LONG`` is below 2,048 bytes.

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

The unit owns tables 2, 3, 4, 5 and 8 and answers every command for them with exactly one ``tbl_done``. Commands for other tables are ignored. The lookups have priority on both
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

Stream gates
============

Each gate has admin parameters in table 8 and an operational schedule. A list is a run of ``LEN`` entries
of the pool starting at ``START``. Every entry holds a gate state (open or closed), an optional IPV, an
interval of at least 2,000 ns and an interval octet maximum (0 for none). Cycle times are at least 2,000 ns
too. Both minimums are checked when the entry or word 0 is written, and a write below them is refused.

Commit
------

A commit with bit ``ALK_SCH_SGATE`` set takes every gate whose table 8 words were written since its own last
commit. ``commit_time`` is the CurrentTime of 802.1Qbv for all of them. The unit then works through these
gates in order, one calculator request at a time, and for each one:

.. list-table::
   :header-rows: 1

   * - Admin parameters
     - ConfigChangeTime ``C``
     - Result
   * - ``ENABLE`` and ``LEN`` 0
     - none
     - The gate is not committed and ``evt_change_error`` pulses.
   * - ``ENABLE`` clear
     - CurrentTime
     - At ``C`` the gate stops its list and takes the initial state.
   * - ``ENABLE`` set
     - ``BASE`` if it is at or after CurrentTime, else the first ``BASE + n*CYCLE`` at or after it
     - At ``C`` the new list starts with its entry 0 and ``C`` is its first cycle start.

The gate is pending from the commit until ``C``, and ``sch_pending`` is high while any gate is pending or
the commit is still being worked through. Writes to tables 4 and 8 are refused while ``sch_pending`` is
high. With 256 gates the calculator is asked 256 times, which takes at most about 20 us and ends well
before the commit lead.

Schedule rules
--------------

A running list starts a cycle at ``C`` and then at each cycle end. Entry ``i`` starts at the cycle start
plus the sum of the intervals before it. An entry that would start at or after the cycle end is skipped, and
when the intervals end before the cycle does, the last entry holds until the cycle end. While a change is
pending, a cycle that starts at ``X`` at or after CurrentTime ends at ``C`` when ``C <= X + CYCLE + EXT``,
which extends or truncates it. A cycle already running when its gate becomes pending ends at ``C`` if ``C``
falls inside it. A gate without a running list keeps its state until its change, except that a gate that is
enabled by the commit takes its initial state at CurrentTime when that is before ``C``. After reset every
gate is open with no IPV.

Header table and walk
---------------------

One engine visits the 256 gates in turn, one every two cycles, so it comes back to a gate every 960 ns.
At each visit it writes at most one event of the gate (time, epoch, gate state, IPV, octet maximum) into
the gate's header table, as soon as the event lies no further than 4,096 ns ahead of ``sched_now`` as it
was three cycles before. The header table keeps the last eight events of every gate. The header phase takes the newest event at or
before the frame's stamp (the oldest if all are later). An event of the stamp's epoch is at or before it
when its time is at or before ``TSNS``. An event of the next epoch (stamp epoch plus one, modulo 16) was
written ahead of a step and lies after the stamp, and an event of any other epoch lies before it. A frame must reach the header phase within 1 us of its
stamp for the table to still hold the event in force. Cycle restarts, changes and the initial state at
CurrentTime are events too. Because intervals and cycles are at least 2 us, at most two short intervals can
follow each other (a list cut by its cycle end, then a cycle cut by a change), and the lookahead covers the
visits these need.

Octets and invalid receive
--------------------------

Every event starts a new interval of its gate. A frame that reaches an open gate whose state has a non-zero
octet maximum passes only while the octets of the frames passed in the same interval, its own included, do
not exceed the maximum. A frame that finds the gate closed is dropped and, with ``INV_RX_EN``, sets
``INV_RX``. A frame dropped for the octet budget sets ``OCTETS`` when ``OCTETS_EN`` is set. While either
flag is set every frame that reaches the gate is dropped. A flag is written in the cycle after the frame
that sets it, and the next frame of the gate already finds the gate closed. Software clears a flag by
writing word 1 with the flag's bit set. A clearing write in the cycle of the frame or in the next one loses
to the frame. The enables act from their write, not from a commit. A frame takes the flags and enables of
its gate one cycle before its gate stage, so a write of word 1 in that cycle acts from the next frame of
the gate on. The interval is recognized by an 8-bit
event count kept with the budget. Each event of a gate retires the gate's stored budget when the stored
count equals the event's own, so an interval 256 events later always starts with a full budget.

Time steps
----------

When ``step_pending`` rises, a sequencer derives for every gate where its schedule stands at the landing,
the step's instant in the new time (``L = step_at + step_offset``). A commit taken while a step is pending
has its CurrentTime moved by ``step_offset``, like every schedule, so its change and current times are
already in the new time. The sequencer follows the commit sequencer and never works on a gate that the
commit sequencer has not yet reached. For each gate it picks the list that is in force at ``L``:

.. list-table::
   :header-rows: 1

   * - Gate
     - List at the landing
   * - Pending, with change time ``C`` at or before ``step_at`` or at or before ``L``
     - The admin list, with ``C`` as its first cycle start. A disabled admin list gives the admin initial
       state.
   * - Running otherwise
     - The operational list, with its last change time as its first cycle start
   * - Neither
     - No list

For a list it asks the calculator for the cycle in progress at ``L`` and hands the answer to a search.
The search finds the entry in force with a binary search over the interval sums of the pool and reads
that entry, which gives the state in force, the next event and the cycle end. A list whose first cycle
start lies after ``L`` holds the gate's admin initial state until that time, where the list starts. The
results wait in a separate RAM.

The interval sums hold, for every pool index ``i``, the sum of the intervals of entries 0 to ``i - 1``
(44 bits). The entry in force at offset ``o`` into a cycle of a list starting at ``START`` is the last
``k`` below ``LEN`` with ``sum[START + k] - sum[START]`` at most ``o``, found in at most 11 reads. A pool
write at index ``j`` leaves the sums up to ``j`` valid, and a background walk recomputes the rest in two
cycles per entry, at most 7.7 us. The search waits until the walk has ended, and table 4 writes are
refused while a step is pending.

The calculator is asked once per gate with a list, and the search of one gate runs while the calculator
answers the next. The sequencer needs the calculator's latency plus about 10 cycles per gate with a list,
and at most about 46 cycles per gate for the search, which reads the sums every three cycles.

Every gate then takes its stepped walk at one visit and writes the state in force at ``L`` as an event at
that time, in the new epoch. A gate whose result came from its admin list and that is still pending is
switched at that visit, as at a change time, so a change that the step jumps over starts its list at the
entry in force at ``L``. A pending gate without a list shows the admin initial state when the commit's
CurrentTime is at or before ``L``, and otherwise the state it held before that commit, whose initial state
event is then written again at CurrentTime in the new time. A gate neither pending nor running keeps the
state it holds. While the step is announced the old walk writes
only the events before ``step_at``, and none of a commit taken during the announcement. A gate takes the
stepped walk at the first visit whose horizon reaches ``step_at`` after the old walk has written every
event before it, about 4 us before the step in both directions. From then until ``step_apply`` the gate's
horizon is taken in the new time, and its events carry the new epoch, so frames stamped before the step
still find the old events and frames stamped after it find the new ones, also in the first microsecond
after the step. A gate that has not taken its stepped walk when the step applies takes it at its next
visit. A bound assertion checks that every gate has taken it when an announced step applies.

The rule that results is the one of the interface specification (Schedules). A change made before a
backward step is kept, and a landing before its change time gives the gate's admin initial state until the
change time, as the windows give an idle cycle. A step dropped before it applies (a time set) leaves the
stepped walks in the new time, and the windows around a time set are not guaranteed.

Meters
======

Every meter has a committed and an excess bucket, in 1/256 bytes, with rates in units of 2\ :sup:`-24`
bytes per ns (10 Gb/s is 20,971,520). The meter time follows ``sched_now`` cycle by cycle but leaves out the
jump of every step, so a step neither mints nor destroys tokens. A frame taken by the join in cycle ``j``
uses the meter time of cycle ``j`` as its arrival time ``t``. With ``dt = min(t - LAST, 2^32 - 1)``:

.. code-block:: text

   ec = min(floor(CIR * dt / 2^16), 2^32 - 1)      ee likewise with EIR
   c  = min(C + ec, CBS * 256)                      o = C + ec - c
   e  = min(E + ee + (CF ? o : 0), EBS * 256)
   color = red    if MAFR
           green  if not (COLOR_AWARE and DEI) and c >= len * 256
           yellow if e >= len * 256
           red    otherwise

A frame that reaches the meter writes back ``C = c - len*256`` when green, ``E = e - len*256`` when yellow,
the other bucket unchanged, ``LAST = t``, and sets ``MAFR`` when it is red and ``MAFR_EN`` is set. A meter
without ``VALID`` colors every frame green and keeps no state. A table write fills both buckets. Idle times
over 2\ :sup:`32` ns (4.3 s) count as 2\ :sup:`32` - 1 ns.

The meter RAM is read by a frame in an even cycle and written back eleven cycles later, in an odd one. A
table write to a meter that a frame has read waits for that frame's write-back, at most 15 cycles from the
command, and meanwhile holds off only the joins of its own meter (``hold_next``, ``hold_meter``), so that
frames taken before the write color with the old state and frames taken after it see the new one. Once the
access can go, it holds off every metered join for one grant to find a free even cycle. A read does not
wait for a write-back. The bound checker asserts that no frame of the meter is read while the write waits,
and that no table access to the meters waits more than 16 cycles outside the init sweep.

Per-stream statistics
=====================

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``FILTER``
     - Stream handle
   * - ``PASS``
     - The frame had no drop reason before the gate and passed the gate (always set without a gate)
   * - ``SDU_PASS``
     - The frame was not over the filter's maximum SDU
   * - ``RED``, ``COLOR``
     - Color of the meter, green for a frame that did not reach a meter
   * - ``METER``, ``METER_EN``
     - The filter's meter fields

RAM accesses
============

.. list-table::
   :header-rows: 1

   * - RAM
     - Ports
     - Accesses per frame
     - Peak rate (M/s, limit 533)
   * - Stream identification, 512 x 284
     - single
     - 1 read
     - 266 at the fdb's rate, 533 in bursts
   * - Filters, 1,024 x 36
     - single
     - 1 read
     - as above
   * - Header table, 8 x 256 x 113
     - one read, one write
     - 1 read of each
     - read port 533, write port 267 (engine)
   * - Meters, 256 x 246
     - single
     - 1 read and 1 write per metered frame
     - 533 at one metered frame every two cycles
   * - Gate admin, change time, walk, operational, pool, stepped walk
     - single
     - none
     - engine 267 reads and up to 267 writes, table, commit and step sequencers and the sum walk use
       the other cycles
   * - Interval sums, 2,048 x 44
     - single
     - none
     - sum walk 267 writes, step search 267 reads, never together
   * - Octets left of the interval budgets, 256 x 32
     - one read, one write
     - 1 read and 1 write per frame at a gate with an octet maximum
     - 533 on each port

The octets left and the interval counts of the budgets are written a cycle after the gate stage, from its
output register, and the gate stage takes both from the two writes that its read missed. An event that
retires a budget still on its way keeps it from being stored. The interval counts, status flags and blocked
flags are flops.

Tables 4, 5 and 8
=================

A table 4 or 8 write while ``sch_pending`` is high, a table 4 write while ``step_pending`` is high, a table
4 interval or table 8 cycle below 2,000 ns, a table 8 word 1 whose list runs past the pool, any write with
index bit 15 set, and a write of a meter state index are refused. Reads are always served. Software must not rewrite pool entries of a running list.

.. list-table:: Table 4, stream gate list pool, index 0 to 2,047
   :header-rows: 1

   * - Bits
     - Field
   * - 0
     - ``OPEN``
   * - 3:1, 4
     - ``IPV``, ``IPV_EN``
   * - 63:32
     - ``INTERVAL``, ns
   * - 95:64
     - ``OCTET_MAX``, 0 for no limit

.. list-table:: Table 5, meters, index m (configuration) and 256 + m (state, read only)
   :header-rows: 1

   * - Bits
     - Configuration
     - State
   * - 31:0
     - ``CIR``
     - ``C``
   * - 63:32
     - ``EIR``
     - ``E``
   * - 87:64, 111:88
     - ``CBS``, ``EBS``, bytes
     - ``LAST`` (127:64)
   * - 112 to 117
     - ``CF``, ``COLOR_AWARE``, ``DROP_YELLOW``, ``MAFR_EN``, ``MAFR``, ``VALID``
     -

.. list-table:: Table 8, stream gate parameters, index 2g (word 0) and 2g + 1 (word 1), bit 15 set for the operational values
   :header-rows: 1

   * - Bits
     - Word 0
     - Word 1
   * - 10:0, 23:12
     - ``BASE`` (63:0)
     - ``START``, ``LEN``
   * - 24, 27:25, 28
     - ``CYCLE`` (95:64)
     - ``INIT_OPEN``, ``INIT_IPV``, ``INIT_IPV_EN``
   * - 29, 30, 31
     - ``EXT`` (127:96)
     - ``ENABLE``, ``INV_RX_EN``, ``OCTETS_EN``
   * - 32, 33
     -
     - ``INV_RX``, ``OCTETS`` (W1C)
   * - 34, 35, 127:64
     -
     - ``PENDING``, ``OPERATIONAL`` (read only), ``CHANGE`` (read only)

An operational read returns the base, cycle and extension in word 0 and the start, length, ``OPERATIONAL``
and the change time of the last change in word 1. The ``CHANGE`` of an admin read is that of the pending or
last change.

Init and reset
==============

After ``rst`` the unit writes zero into every set of the stream identification RAM, every filter, every
meter and every gate's parameters, opens every gate's header table, fills every pool entry with an open
state of 2,000 ns without IPV or octet limit and writes the matching interval sums. This takes 2,048 cycles,
and then the unit raises ``init_done``. A list that names entries never written therefore runs as open
intervals of 2,000 ns. The blocked flags, the port queues and every frame in flight are cleared by the
reset itself. No result may arrive before ``init_done``, and none does, because
the receive ports stay not ready until then. A command issued in the first cycle after ``init_done`` rises is
served normally.

Measured results
================

The ingress testbench drives four ``alk_port_rx`` units on MAC clocks of 156.25 MHz with offsets up to
100 ppm and a random phase, the real ``alk_psfp``, and a behavioural stand-in for ``alk_fdb`` that takes
one header per cycle with random back-pressure and answers each header after 2 to 7 cycles. The stand-in
derives its result from the header it receives by fixed rules. A model in the testbench parses every frame
from its bytes, applies the same rules and the table contents it wrote, and predicts every beat, header,
tail, time stamp record, verdict and learn request. The stamp's epoch advances every 4,096 ns of each
port's replica time and is checked in every header. Each test ends with no frame unanswered.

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
   * - ``ingress_long``
     - Frames of 2,048, 2,100, 4,096 and 9,000 bytes on every port, on streams with a maximum SDU (one
       with blocking) and off them, two of them errored, frames of 65,535, 65,536 and 70,000 bytes, and 60
       random frames per port
     - 249 frames, every tail and verdict length as predicted (19 frames over 2,047 bytes, 3 reported as
       65,535), no stream blocked by a too-long frame
   * - ``port_rx_reset_cut``
     - A 200-byte PTP event frame into ``alk_port_rx`` cut by a three-cycle ``mac_rst`` after each of its
       25 beats, three rounds at a random MAC phase
     - 75 cuts, each frame ended once, errored and without a time stamp record when cut, as a runt below
       64 bytes and with the bytes handed over above, and whole with its record when its last beat was in
   * - ``port_rx_reset_offer``
     - The same frame cut after 0 to 25 beats, with the MAC still offering the next beat, the last beat or
       the first beat of the next frame through the reset, the last held until it is taken, two rounds
     - 152 cuts, ``s_rx_tready`` low from the first cycle of each reset until the cycle after
       ``port_rst_mac`` falls, exactly the transferred beats written, each cut frame ended as above, the
       next frame received once and whole with its first beat taken in the first ready cycle, at most 11
       MAC cycles after the release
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

The testbench also runs in Verilator, where the six test kinds cover every line of the unit's RTL. That coverage figure predates the gates and meters and was not measured again.

The unit testbench drives ``alk_psfp`` alone with results, tails, schedule time, commits, steps and a
behavioural calculator that answers after 5 to 40 cycles, or in exactly 40 cycles with the first request
after a step announcement waiting 680 cycles more (one request of each of the 17 other clients). Its
model computes the gate state at a stamp in closed form from the committed parameters (cycle of the time,
extension by the next commit), counts interval octets by interval start time, and runs the meter
arithmetic above with 64-bit integers. Every verdict and statistics record is compared with the model.
Frames carry the epoch of their stamps and reach the header phase 100 to 800 ns after them, and a gated
frame that arrives later than 1 us fails the test.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
     - Result
   * - ``psfp_gate_change``
     - A change that cuts an open interval short, a change that extends the last cycle by 3 us, an initial
       state before a change in the future, frames stamped from 100 ns before to 100 ns after every event
     - 693 frames, 335 gate drops, all as predicted
   * - ``psfp_short_cycle``
     - A 7 us cycle over 9 us of intervals, IPVs
     - 275 frames as predicted
   * - ``psfp_many_gates``
     - 256 gates with the shortest cycle (4 us of two 2 us intervals), one commit, frames within 100 ns of
       opens and closes
     - 640 frames, 306 gate drops, all as predicted
   * - ``psfp_octets``
     - Interval octet budgets with and without closing, all 16 ports into one budget in consecutive
       cycles, invalid receive, flags read and cleared
     - 86 frames, 49 gate drops, all as predicted, flags as predicted
   * - ``psfp_long``
     - Tails flagged too long from 2,047 to 65,535 bytes next to frames of 1,500 to 2,000 bytes, on filters
       with a maximum SDU of 0, 100, 1,500 and 2,047 and on no filter
     - 40 frames, every verdict length and statistics record's SDU outcome as predicted
   * - ``psfp_tables``
     - Refused writes, pool read back, an empty enabled list at a commit, pending and operational reads
     - 18 answers as predicted, an entry never written read as the reset fills it, one change error
   * - ``psfp_meters``
     - Eight meters (coupling, color-aware, drop on yellow, mark all red, low and high rates), bursts of
       every port into one meter, a step of +5 ms and one of -7 ms
     - 536 frames, 308 red, 43 yellow, all as predicted, state read back
   * - ``psfp_line_rate``
     - 64 B frames every 67.2 ns on all 16 ports, every frame metered, from a random initial state
     - 4,800 frames, no frame lost, 224 red and 848 yellow as predicted, at most 2 frames of a port
       between header and verdict
   * - ``psfp_step``
     - Steps of +1 ms, -2 ms, -3,100 ns and +7,777 ns, each 100 ns after a gate event, frames stamped in
       the last 100 ns before every step, in its first microsecond after it and around the events after
       it on two gates
     - 624 frames, 371 gate drops, all as predicted
   * - ``psfp_step_long``
     - All 2,048 pool entries written, 256 running gates with lists of 312 to 2,048 entries (a quarter
       with a cycle shorter than the list), steps of +3.3 ms, -2.1 ms, -1,230 ns and +4,567 ns with the
       slowest calculator, frames stamped before and after every step
     - 640 frames, 327 gate drops, all as predicted, every gate ready at most 13,828 cycles (25.9 us)
       after the announcement, 6.9 us before the step
   * - ``psfp_step_deep``
     - All 256 gates run the whole pool as one list of 2,048 intervals of 2 us, steps of +8.05 ms, -4.15 ms,
       -54 us and +4.04 ms that land in the last entry, on the first and last entry starts and in the last ns
       of the cycle, with the slowest calculator, frames stamped before every step, in its first
       microsecond and around the next two events of each landing gate
     - 652 frames, 290 gate drops, all as predicted, every gate ready 14,044 cycles (26.3 us) after the
       announcement
   * - ``psfp_budget_wrap``
     - A gate of two 2,000 ns intervals with a 300-octet budget, frames 256 events apart
     - 12 frames, 3 gate drops, all as predicted
   * - ``psfp_step_change``
     - A step requested after a commit's lead jumps over the change times of two gates and lands 43 us
       and 38.3 us after them, frames stamped before the step, in its first microsecond and around the
       events of the new lists after it
     - 150 frames, 66 gate drops, all as predicted
   * - ``psfp_step_init``
     - A gate enabled with a closed initial state and a step back, requested after the commit's lead, that
       lands 6 us before its CurrentTime, then a commit taken while a step back is pending, frames around
       both CurrentTimes and change times
     - 84 frames, 47 gate drops, all as predicted
