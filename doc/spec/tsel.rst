=====================================
Transmission selection (alk_tsel)
=====================================

Transmission selection decides, for one port, which frame is sent next on each of the two transmit
channels (express and preemptable) and in which MAC cycle it starts. The gate control list walker
(``alk_tsel_walker``) runs in the core domain and sends gate events, each with its absolute schedule time
and time epoch, through an asynchronous FIFO into the MAC domain. There ``alk_tsel_gate`` keeps the events
still ahead in a window of registers and applies each one against the port's time replica, and
``alk_tsel_launch`` holds one launcher per channel, with each channel's fetched frames and the frame on the
wire in ``alk_tsel_queue``. A launcher picks frames by gate state, credit, strict priority and the
length-aware guard band, fetches them ahead from ``alk_obuf`` into the channel's queue in ``alk_port_tx``,
and starts each one in the first MAC cycle in which every check holds. The walker is
described in its own section of this specification. ``alk_tsel_egress`` contains everything but the walker
and is the unit the egress testbench runs.

Ports
=====

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Domain
     - Meaning
   * - ``PORT_ID``
     - parameter
     -
     -
     - Port number, selects the table 7 entries the walker answers.
   * - ``clk_core``, ``rst_core``, ``port_rst_core``
     - in
     - 1
     - core
     - Core clock, core reset (walker only) and core half of the port reset.
   * - ``sched_now``, ``sched_epoch``, ``step_*``, ``commit_valid``, ``commit_time``
     - in
     - 64, 4, ...
     - core
     - Schedule time, epoch and step from ``alk_time``, joint commit from ``alk_csr`` (walker).
   * - ``adm_base``, ``adm_cycle``, ``adm_ext``, ``adm_len``, ``adm_ctrl``
     - in
     - 64, 32, 32, 11, 9
     - core
     - Admin parameters of the port's gate list (walker).
   * - ``calc_req_*``, ``calc_resp_*``
     - out, in
     -
     - core
     - Client port of the cycle-start calculator (walker).
   * - ``tbl_cmd_*``, ``tbl_done``, ``tbl_status``, ``tbl_index``, ``tbl_rdata``
     - in, out
     -
     - core
     - Table 7 access (walker). Outputs are zero outside ``tbl_done``.
   * - ``sch_pending``, ``sch_change_time``, ``sch_oper_*``, ``evt_change_error``
     - out
     -
     - core
     - List state for the schedule status registers (walker).
   * - ``head_valid``, ``head_len``, ``head_count``
     - in
     - 8, 88, 4
     - core
     - Head status of the eight class queues from ``alk_obuf`` and its count of reflected fetches mod 16.
   * - ``m_fetch_valid``, ``m_fetch_ready``, ``m_fetch_class``, ``m_fetch_channel``
     - out, in, out, out
     - 1, 1, 3, 1
     - core
     - Fetch request: stream the next frame of the class into the channel.
   * - ``cfg_tsel``
     - in
     - 384
     - core
     - The port's 12 configuration words (``TSEL_*`` below), word w at ``[w*32 +: 32]``.
   * - ``tsel_status``
     - out
     - 32
     - core
     - Status word (``TSEL_STATUS`` below).
   * - ``tsel_evt_hold``, ``tsel_evt_hold_class``
     - out
     - 1, 3
     - core
     - One pulse per frame that waited for its gate or the guard band, with its class.
   * - ``tsel_evt_forced``
     - out
     - 1
     - core
     - One pulse per forced release of the pause request.
   * - ``mac_clk``, ``port_rst_mac``
     - in
     - 1
     - MAC
     - MAC clock and MAC half of the port reset.
   * - ``mac_sched_ns``, ``mac_epoch``, ``mac_time_valid``
     - in
     - 64, 4, 1
     - MAC
     - Replica schedule time in whole ns, its epoch and its lock flag.
   * - ``mac_step_pending``, ``mac_step_at``
     - in
     - 1, 64
     - MAC
     - A step is pending and takes effect when the replica reaches ``mac_step_at`` (replica time).
   * - ``mac_cfg``
     - in
     - 32
     - MAC
     - MAC-domain configuration (``ALK_MACCFG_*``).
   * - ``mac_pause_req``
     - in
     - 8
     - MAC
     - Settled pause request of the port's input buffer.
   * - ``pfc_req``
     - out
     - 8
     - MAC
     - Pause request to the MAC, released by the launcher (MAC control frames below).
   * - ``launch``, ``launch_len``
     - out
     - 2, 22
     - MAC
     - Start the head frame of a channel (bit 0 express), one-cycle pulse, with its length in bytes.
   * - ``flush``, ``flush_frames``
     - out
     - 2, 4
     - MAC
     - Drop the channel's oldest fetched frames, their number (1 or 2) at ``[ch*2 +: 2]``.
   * - ``chan_head_ready``, ``chan_frame_done``, ``chan_busy``, ``chan_first_waiting``
     - in
     - 2
     - MAC
     - Channel state from ``alk_port_tx``.
   * - ``tx_hold``
     - out
     - 1
     - MAC
     - Hold request to the MAC merge sublayer.

Configuration
=============

``alk_csr`` stores twelve words per port at 0x4800 + 0x40*p and passes them as ``cfg_tsel``. The unit sends
the used fields to the MAC domain as one bundle whenever a field changes and again after every port reset.
Until the first bundle after a reset has arrived, the port starts no frame. Every field resets to 0, which
gives no hold advance, no shaping and the guard band for every frame.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Bits
     - Field
   * - +0x00
     - TSEL_CTRL
     - [0]
     - GUARD_SKIP. A preemptable frame may start though it does not end before its gate closes, when
       preemption is enabled and the MAC is held from the close on.
   * - +0x04
     - TSEL_ADVANCE
     - [15:0], [31:16]
     - HOLD_ADVANCE and RELEASE_ADVANCE in ns.
   * - +0x08, +0x1C
     - CBS_CTRL(s)
     - [0], [6:4]
     - Shaper s: ENABLE and CLASS.
   * - +0x0C, +0x20
     - CBS_IDLE(s)
     - [23:0]
     - idleSlope in kbit/s.
   * - +0x10, +0x24
     - CBS_SEND(s)
     - [23:0]
     - Magnitude of sendSlope in kbit/s (portTransmitRate minus idleSlope).
   * - +0x14, +0x28
     - CBS_HI(s)
     - [19:0]
     - hiCredit in bits.
   * - +0x18, +0x2C
     - CBS_LO(s)
     - [19:0]
     - Magnitude of loCredit in bits.

Unlisted bits are ignored. The two shapers must name different classes.

.. list-table::
   :header-rows: 1

   * - Bits of TSEL_STATUS (+0x30)
     - Field
   * - [7:0]
     - GATES, the gate states in force.
   * - [8]
     - HOLD, ``tx_hold``.
   * - [9]
     - READY. The gate state, the configuration and a locked replica are present.
   * - [11:10]
     - CREDIT_NEG. Bit 10 (11) is set while the credit of shaper 0 (1) is below zero.
   * - [15:12]
     - EPOCH of the replica.
   * - [23:16]
     - FLUSHES, channel flushes since the port reset, mod 256.
   * - [28:24]
     - EVENTS, gate events in the window.
   * - [31:29]
     - FORCED, forced releases of the pause request since the port reset, mod 8.

The word is copied from the MAC domain through a bundle crossing and is a few cycles old when read.

Gate list walker
================

The walker of each port (``alk_tsel_walker``, core domain) turns the port's 802.1Qbv gate control list into
a stream of gate events for the launcher. It holds the admin and the operational list in one RAM, runs the
Cycle Timer and List Config state machines in the shared list timer (``alk_list_timer``), and executes the
list itself: for every cycle that the list timer hands over it reads the entries in order and sends one
event per entry, tagged with the absolute schedule time at which the entry begins and with the time epoch.
Events are sent 2 us ahead of the master clock. Every event sent is also kept in a ring of 32 entries until
a later event has taken effect, so that the walker can resend the state in force after a reset of the MAC
domain.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``alk_tsel_walker``
     - Table 7 access, list RAM (2 x 256 entries), admin control of the last commit, list timer
   * - ``alk_tsel_walker_exec``
     - List Execute: entry pipeline, view time, truncation, cycle cuts, NOW events
   * - ``alk_tsel_walker_land``
     - Search for the entry in force at the landing of a step, during the step's lead
   * - ``alk_tsel_walker_ring``
     - Ring of events sent, head tracking, sender and resend after a port reset

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``, ``rst``
     - in
     - 1
     - Core clock and core reset. The lists, the schedule and the ring are cleared only by ``rst``.
   * - ``port_rst``
     - in
     - 1
     - Core half of the port reset. While it is high ``m_gev_valid`` is low. On its release the event in
       force and every later event are sent again.
   * - ``sched_now``, ``sched_epoch``
     - in
     - 64, 4
     - Schedule time of the master and its epoch.
   * - ``step_pending``, ``step_at``, ``step_offset``, ``step_epoch``, ``step_apply``
     - in
     - 1, 64, 64, 4, 1
     - Pending timed step. ``step_apply`` is not used, the step is followed through the epochs.
   * - ``commit_valid``, ``commit_time``
     - in
     - 1, 64
     - Commit of this port's list and its CurrentTime.
   * - ``adm_base``, ``adm_cycle``, ``adm_ext``, ``adm_len``, ``adm_ctrl``
     - in
     - 64, 32, 32, 11, 9
     - AdminBaseTime, AdminCycleTime, AdminCycleTimeExtension, AdminControlListLength, and
       {GateEnabled, AdminGateStates}. They are latched at the commit.
   * - ``calc_req_*``, ``calc_resp_*``
     - out, in
     -
     - Client port of the cycle-start calculator, used by the list timer.
   * - ``tbl_cmd_*``, ``tbl_done``, ``tbl_status``, ``tbl_index``, ``tbl_rdata``
     - in, out
     -
     - Table 7 of this port. The answer is zero outside the ``tbl_done`` cycle, so the answers of all
       ports are ORed.
   * - ``m_gev_valid``, ``m_gev_ready``, ``m_gev_data``
     - out, in, out
     - 1, 1, 79
     - Gate events (``ALK_GEV_*``). Data is held while valid is high and ready is low.
   * - ``sch_pending``, ``sch_change_time``, ``sch_oper_*``, ``sch_oper_valid``
     - out
     -
     - ConfigPending, ConfigChangeTime and the operational parameters, from the list timer.
   * - ``evt_change_error``
     - out
     - 1
     - ConfigChangeError pulse.

Gate control lists
------------------

An entry holds the gate states of the eight classes, the operation and the time interval in the layout
``ALK_GCE_*`` (table data bits 7:0, 9:8 and 63:32). The operation is SetGateStates (0), Set-And-Hold-MAC (1)
or Set-And-Release-MAC (2). The two lists of a port share one RAM of 512 words of 42 bits, with the bank in
the top address bit. A flag records which bank is operational. It flips on the list timer's ``bank_swap``,
so the old operational list becomes the admin list, and software writes the whole admin list before each
commit.

Table 7 addresses entry ``index[7:0]`` of port ``index[11:8]``. Only the walker whose ``PORT_ID`` equals
``index[11:8]`` answers. A refusal is answered in the cycle after the command and a write one cycle later.

.. list-table::
   :header-rows: 1

   * - Command
     - Result
   * - WRITE, ``index[15:12]`` zero, interval at least 128 ns, operation 0 to 2, not pending
     - OK. The admin bank entry is written, ``tbl_rdata`` returns the stored entry.
   * - WRITE otherwise
     - REFUSED, nothing is written.
   * - READ, ``index[14:12]`` zero
     - OK with the entry of the admin bank, or of the operational bank when ``index[15]`` is set.
   * - any other operation or index
     - REFUSED.

A read answers three cycles after the command unless the walker is using the RAM read port. The walker has
priority, and while it skips through a list after a late start or a step it reads in every cycle, which can
delay a table read by up to about 270 cycles.

Commit and idle state
---------------------

A commit is passed to the list timer, which computes ConfigChangeTime with the calculator, applies the cycle
timer rule and hands over the cycles. The walker itself refuses an enabled list longer than 256 entries: it
pulses ``evt_change_error`` and does not forward the commit, so the running schedule is unchanged. A
length of zero and a cycle time of zero are refused by the list timer in the same way.

When no list runs (before the first change, or after a change with GateEnabled false) the list timer hands
over idle cycles. An idle cycle gives one event with operation SetGateStates and the idle state: the
AdminGateStates of the last accepted commit if it has GateEnabled set, else all gates open (0xFF). No other
event is sent while GateEnabled is false. When a commit with GateEnabled set is accepted while the walker is
idle, the admin gate states take effect at the commit's CurrentTime and hold until ConfigChangeTime. This
event is left out when the change time equals the CurrentTime.

List Execute
------------

The list timer hands over one cycle at a time: its start, its end, the first instant to execute (``from``),
the bank, the length, the epoch and whether it is idle. The walker computes the offset of ``from`` within
the cycle and then reads the entries with a running sum of the intervals. Every entry gives one event at
the cycle start plus the sum of the intervals before it, so

* entries that begin at or after the cycle end are not sent, which truncates a list longer than its cycle,
* after the last entry nothing is sent until the next cycle, so the last state holds until the cycle ends,
* an entry that began before ``from`` but is still in force there is sent with time ``from`` and the NOW
  flag, and earlier entries are skipped.

Consecutive entries with equal states and operation are not merged, so the events are exactly the entry
starts of the model. The first event after a core reset, after a restart and after a port reset carries NOW.

While the list timer moves the end of the cycle in hand (``cut_valid``, at a change or at a step instant),
the walker takes the new end, and an entry at or past it is dropped and ends the cycle.

The entries are read through a four-stage pipeline (read, register, sum, compare). While skipping to
``from`` it reads one entry per cycle, so a whole list of 256 entries is skipped in about 270 cycles
(0.5 us). Once the entry in force is found the walker reads one entry at a time. An entry takes nine core
cycles from its read to its event when the event is already due, against 68 cycles (128 ns) for the shortest
interval. Each port has its own walker, list RAM and ring, and the walkers share only the calculator, which
they use at a commit and a step, never per entry. The 16 walkers therefore keep up with 128 ns intervals on
every port at once, as the tests below show.

Lookahead and steps
-------------------

The walker sends an event once its time is at most the view time, ``sched_now`` + 2,000 ns, so no event is
more than 2 us ahead in flight. The view time is computed over three pipeline stages, and a cycle of the
epoch after a pending step is compared against ``sched_now + step_offset + 2,000`` until the master jumps.
An event of the old epoch at or past ``step_at`` is never sent.

The list timer gets a lookahead of 1,968 ns, 32 ns less than the walker's own. When its view reaches a step
instant it cuts the cycle at ``step_at`` and, 32 ns after the walker has sent the last event before the step,
restarts the walk with the cycle in progress at ``step_at + step_offset`` in the new epoch. The walker then
sends the state in force there as a NOW event and continues in the new epoch.

The entry in force at the landing is found ahead of the restart. As soon as the calculator has given the
position after the step, the list timer offers a copy of the landing cycle (``land_valid``), and a search
unit (``alk_tsel_walker_land``) reads the list from entry 0 with a running sum of the intervals, in the same
read, register, sum and compare stages, until the sum passes the landing. It reads only in cycles that the
list execute and the table leave free, and it is done within about 300 cycles of a free read port, long
before the restart, which comes at least 10 us after the calculator's answer. When the landing cycle
arrives with the restart and matches the search (epoch, start, landing, bank and length), the list execute
starts its walk at the entry found, with the sum of the intervals before it, so it sends the NOW event
about ten cycles after the restart whatever the position of the landing in the list. A landing cycle that
does not match, after a time set for example, is skipped through as described above.

Event ring and port reset
-------------------------

Every event is written into a ring of 32 entries before it is sent. The head of the ring is the event in
force. It moves to the next event once that event has been sent and its time has come in the current epoch,
or once its epoch has passed. The walker stops before the ring is full. In operation the ring holds the
event in force, at most 16 events within the lookahead, and around a step a NOW of the new epoch.

While ``port_rst`` is high, the sender is held at the head and the walker keeps walking, so the head keeps
following the schedule. After the release the sender sends the head event with the NOW flag (its time is in
the past, and the launcher applies it at once) and then every later event in order. The asynchronous FIFO to
the launcher must hold 32 events so that the walker is never held back by the launcher.

Reset
-----

``rst`` clears the operational flag of the banks, the admin control, the list timer, the walk and the ring.
The lists in RAM are not cleared. After ``rst`` the list timer hands over an idle cycle, so the first event
is a NOW with all gates open. ``port_rst`` affects only the sender, as described above.

Verification
------------

Two testbenches check the walker against a timeline model written from 802.1Qbv: a chain of segments, each
either a constant state or a list repeating on its grid, whose last cycle ends at the next change. A cycle
that starts at or after the commit's CurrentTime ends at the change when the change is at most one cycle time
plus extension after its start, and when no such cycle starts before the change, the cycle in progress is
truncated there. The model gives the state in force at any time and the next change point by arithmetic on
the time, not by walking. Every event must be the next change point after the previous one, carry the
model's state and operation, and be at most 2 us ahead. The first event of an epoch or after a port reset
must be NOW, and a resend must start with the event in force. At the end every change point up to the view
time must have been sent. ``dv/walker/tb_walker_exec.sv`` runs List Execute and the ring of 16 ports against
cycles handed over by the testbench. ``dv/walker/tb_walker.sv`` runs 16 complete walkers with a calculator
model (round robin, 5 to 40 cycles per request) and drives table 7 and commits. The bound checker
``alk_tsel_walker_chk.sv`` asserts the ``m_gev`` handshake, no event during a port reset, NOW first in an
epoch and after a reset, time order within an epoch at the ring input and output, and the ring pointers.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
     - Result (seed 1)
   * - ``walker_exec_long``
     - 256 entries, truncated by the cycle on even ports, holding the last state on odd ports
     - pass, events at least 1,970 ns ahead
   * - ``walker_exec_one``
     - one entry: interval equal to, shorter than and longer than the cycle
     - pass, 1,984 ns
   * - ``walker_exec_short16``
     - 16 entries of 128 ns on all 16 ports
     - pass, 1,984 ns
   * - ``walker_exec_late``
     - start in the middle of a 256-entry cycle at the view time
     - pass, the NOW 1,762 ns ahead
   * - ``walker_exec_change``
     - change that truncates (even ports) or extends (odd ports) the last cycle, then gates disabled
     - pass
   * - ``walker_exec_step``
     - steps of +1,000,123, -777, -3,000,000,000 and +64 ns
     - pass, NOW after a step 1,902 ns ahead
   * - ``walker_exec_reset``
     - 24 port resets of 2 to 3,000 cycles, 60 % ready
     - pass
   * - ``walker_past``
     - base time 1 s in the past, write refused while pending, banks swapped and read back
     - pass, 1,924 ns
   * - ``walker_ext``
     - running list, change that extends (odd ports) or truncates (even ports) its last cycle
     - pass, 1,362 ns (see below)
   * - ``walker_len256``
     - 256 entries of 128 to 300 ns on all ports
     - pass, 1,924 ns
   * - ``walker_one``
     - one entry per port with all three cycle cases
     - pass, 1,924 ns
   * - ``walker_short16``
     - 128 ns intervals on all 16 ports
     - pass, 1,924 ns
   * - ``walker_short16_random``
     - the same from a random state of every flop and RAM of the walkers
     - pass
   * - ``walker_step``
     - running lists, steps forward and backward, one back past the base time
     - pass, 1,924 ns
   * - ``walker_step_deep``
     - 256 entries of 128 ns on all ports, steps of about +1.2 ms, -1.1 ms, -38 us and +60 us whose landings
       fall in the last entry, on the first entry, in the last ns of the cycle and elsewhere
     - pass, 1,893 ns (NOW 1,922 ns). Every event matches the model and, when the master jumps, every port
       has sent the events of the next 1,988 ns. Before the landing search, the first events after a landing
       near the cycle end were sent only 1,422 ns ahead.
   * - ``walker_reset``
     - 24 port resets in mid-schedule, 60 % ready
     - pass, first event after a resend at most 16 ns late
   * - ``walker_table``
     - refusals, other tables and ports silent, 257 entries refused as change error, gates disabled
     - pass
   * - ``walker_past_running``
     - running list with extension, then a new list with its base in the past
     - pass
   * - ``walker_calc_queue``
     - commit while every list runs and the calculator queue is at its worst (20.5 us)
     - pass

Known limitations
-----------------

* After a step the cycle cut at the step instant is short and the next one is prepared only when it is
  handed over, so events just after a step are sent at least 1.5 us ahead instead of 1.9 us.
* After a port reset the head of the ring can lag the schedule by a few cycles, so the event after the
  resent NOW can already be up to 16 ns in the past. The launcher applies it at once.

Gate events
===========

A gate event carries a schedule time T, the eight gate states, an operation (SetGateStates,
Set-And-Hold-MAC, Set-And-Release-MAC), an epoch and the NOW flag (``ALK_GEV_*``). The walker sends every
event whose time is within 2 us of the master clock. The asynchronous FIFO holds four events and the window
17, so the walker waits when both are full. Events of one epoch arrive in time order.

Each MAC cycle is numbered by its replica time R, the value of ``mac_sched_ns`` during the cycle. A frame
decided in a cycle offers its first beat to the MAC two cycles later (12.8 ns), so the window is evaluated
16 ns ahead. The head event of the window is applied in the first cycle with R + 16 >= T, which is the MAC
cycle of the first beat nearest T (the first whose replica time is at least T minus 3.2 ns). The new states
govern that cycle already. One event is applied or dropped per cycle. In this specification the gate
states of a MAC cycle are the states applied in it this way, and both gate invariants are stated on them.

The head event is applied only if its epoch equals ``mac_epoch``. An event of the next epoch
(``mac_epoch`` + 1) waits, and an event of any other epoch is dropped. A NOW event carries the state in force
at T and is applied at once if T has passed. Its operation sets ``tx_hold`` for a hold, clears it for a
release and leaves it for SetGateStates.

Around a step the window cannot see across the epoch change, so ``mac_step_at`` stands in for it. While a
step is pending, every class that an event of the next epoch in the window closes, or every class while no
such event has arrived, is treated as closing at ``mac_step_at``. No frame of such a class crosses the step.

Readiness
---------

After a port reset the window is empty and the port starts nothing. It becomes ready once a NOW event of
its epoch has been applied and the event FIFO has then been empty for eight MAC cycles, which lets the
events the walker resends after the NOW arrive first. Frames start only while the unit is ready, the
configuration bundle has arrived, ``ALK_MACCFG_TX_EN`` is set and ``mac_time_valid`` is high.

Head status and fetches
=======================

The core half offers ``{head_count, head_valid, head_len}`` to a bundle crossing in every cycle, so a new
snapshot reaches the MAC half every three to four MAC cycles. Fetches go the other way through an
asynchronous FIFO of four entries, whose read side drives ``m_fetch_*``, and ``alk_obuf`` takes them in
order.

The launcher counts its fetches and flushes mod 16. For each class it keeps the number of its latest fetch
and whether that fetch is still unreflected. A fetch is reflected once the status's ``head_count`` has
passed it. A class's head status is used only while every fetch of that class is reflected, because only a
fetch of class ``c`` can remove a frame from class ``c``. At most 14 fetches and flushes may be unreflected.

Channel steering
================

While ``ALK_MACCFG_PREEMPT_EN`` is low, every class uses the express channel. Otherwise the classes set in
``ALK_MACCFG_PREEMPT_MASK`` use the preemptable channel. A class whose wanted channel differs from its
current one is no longer fetched, and it moves once none of its frames is fetched, queued or on the wire in
either channel, so frames of one class never overtake each other.

Duration and guard band
=======================

A frame of L bytes occupies D = ceil(L / 8) + 4 MAC cycles from its deciding cycle. This is the worst case
of the transmit pacing of the interface specification: the first beat is offered two cycles after the
decision and is accepted up to two cycles later when the frame before it left the longest gap, the frame
takes ceil(L / 8) cycles, and after it a first beat is accepted within three cycles, two when the gap
before it was the long one. A 64-byte frame takes 12 cycles and a 1518-byte frame 194.

For each class the window gives the time C of the next event of the epoch that closes it. The time from
the replica time to each window entry saturates at 16,383 ns. ``alk_tsel_gate`` computes it for the
window as it will be in the next cycle, after that cycle's pop and push, from the replica time of the cycle
before, which it has registered, and registers the result per class together with the next opening and the
hold after the close. The launcher then takes off the ns the replica advanced over those two cycles
(``elapsed``), so the subtraction from the replica time and the search of the window stay out of the launch
decision. The result is the same as computing everything in the deciding cycle. In the two cycles after
the epoch changed, in a cycle in which the replica moved by 32 ns or more over those two cycles, and right
after a reset (``time_jump``), the registered times are not valid and the launcher decides nothing. A frame
of class ``c`` fits when it can start in the deciding cycle and end before that close:

    5 * (C - R) > 32 * D + 55, that is C - R > 6.4 D + 11 ns.

The 11 ns cover the 16 ns lead of the window less one cycle, the rounding of R to whole ns and the replica's
drift over a frame. With no close in the window the frame fits, since the window holds every event within
2 us and the longest frame with the fetch backlog takes less. A frame that fits keeps the gate states of
its class open in every MAC cycle from its deciding cycle for D cycles.

With GUARD_SKIP set, a frame on the preemptable channel also passes when preemption is enabled and the
close event leaves the MAC held (its own operation or the last hold or release before it is a hold).

Frame selection
===============

Each launcher looks at the classes on its channel and not waiting to move, from class 7 down. A class is a
candidate when its credit allows it and either its gate is open and its frame fits after the channel's
backlog, or its gate is closed, opens within 256 ns and its frame fits the window it is fetched for (fetch
ahead, below). The first candidate whose status is unknown or shows a frame decides: if it shows a frame,
that frame is fetched, and if the status is unknown the channel waits. A shaped class is fetched only while
its credit is at least zero and none of its frames is fetched or on the wire.

A frame fetched ahead for an opening at O is decided in the cycle in which that opening is applied, the
first with R + 16 >= O, so at an R between O - 16 and O - 10 ns, and it must end before the close C that
follows the opening. It is fetched only when it fits after the channel's backlog as above and also fits
when decided at R = O - 16, that is 5 * (C - O) + 80 > 32 * D + 55. No frame that fits in its deciding
cycle is therefore left out, and a frame that misses its final check by the rounding of R is alone in its
channel. While the head frame of the channel waits for its opening, a frame is fetched behind it only when

* the head frame fits even when decided at R = O - 10, that is 5 * (C - O) + 50 > 32 * D + 55 with the
  head frame's own C, O and D, and
* the candidate fits when decided D + 1 cycles after O - 10, the extra cycle kept in hand as behind any
  backlog, with its own C and D and the head frame's O and D.

A frame fetched ahead is never returned, so no flush delays the frame fetched behind it for the next
opening. A GUARD_SKIP frame on the preemptable channel is exempt from the fit tests of its own window, as
from the guard band. A class that a closing event before its opening closes again (a closed entry between
two windows of other classes) is fetched ahead only once that event has been applied, because its next
close then lies before its opening.

A channel fetches when, in addition:

* the unit is ready and transmission is enabled,
* fewer than two of its fetched frames have not been launched,
* its backlog is at most 32 MAC cycles,
* no flush is pending, the fetch FIFO has room and the status window allows it.

The fit at the fetch is judged after at least 16 MAC cycles (102.4 ns), even when the channel is idle,
because the first beats of a fetched frame reach the channel 8 to 10 cycles after the fetch. A frame
fetched with less margin would no longer fit when its beats arrive. It would be flushed, and the beats still
coming from ``alk_obuf`` would hold back the next frame of the channel while they are dropped. Behind a
backlog of 16 cycles or more the fit is judged after the backlog plus one cycle. R is rounded to whole ns,
so C - R moves by up to 1 ns against the cycles counted, and a frame that fitted by less at its fetch could
fail its final check, or the check behind a busy channel, and be flushed with nothing holding the line.

The backlog is the predicted time until the channel is free: what remains of the frame on the wire, counted
in D, plus D of each fetched frame not yet launched, and on the express channel the MAC control frames still
ahead (see below). The backlog limit keeps a blocked fetch from holding
back the other channel's, and still fetches the next frame 32 cycles before a long frame ends. When both
channels can fetch in the same cycle they take turns.

Express frames preempt a preemptable frame on the wire. While the preemptable channel is busy, the fit of a
candidate on it is therefore judged after the sum of both channels' backlogs. A class that is flushed from
the preemptable channel while the express channel has a frame on the wire or fetched is no candidate there
until the express channel is idle with nothing fetched, because a new fetch would only be flushed again.

Launch
======

A launcher starts its head frame, pulsing ``launch`` for one cycle with ``launch_len``, in the first MAC
cycle in which:

* the channel has a fetched frame and ``chan_head_ready`` is high,
* the channel is free: ``chan_busy`` is low, or ``chan_frame_done`` is high in this cycle,
* the unit is ready and transmission is enabled,
* the frame's gate is open and the frame fits (final check),
* its class's credit is at least zero.

The final check of an express frame counts the MAC control frames still ahead of it. The MAC sends express
frames first. A preemptable frame therefore must also fit after the express channel's backlog (the frame on
the wire, the fetched express frames and the control frames), it waits while the express channel is busy
beyond its duration, and it waits while ``tx_hold`` is high and preemption is enabled. Fetched express
frames are left out of that backlog while the express head frame's gate is closed and its next opening is
at or after the preemptable frame's close, because they cannot preempt it. This also holds for the check
behind a busy channel (Channel flush).

The launch is registered, and the first beat leaves ``alk_port_tx`` in the cycle after the launch. Back to
back 64-byte frames take nine MAC cycles each with a MAC that is always ready. A frame waiting for its gate
is decided in the cycle in which the opening event is applied, so its first beat is offered in the MAC cycle
nearest the opening time.

MAC control frames
==================

``alk_tsel_control`` owns ``pfc_req``. It applies the release rule of the interface specification (Transmit
pacing) to ``mac_pause_req``, the input buffer's settled request, in two stages:

* In cycle n - 1 it registers the room test (``room_reg``). The opening test takes, per class, the registered
  time to the next opening or close less the elapsed ns, as the guard band does, and requires
  5 x (O - R) > 32 x (A + 14) + 61 in 1/5 ns. ``alk_tsel_gate`` supplies the time to a pending step in the
  same form (``step_valid``, ``step_in``). The fetched-frame test checks the head frame and the frame
  behind it on each channel with 14 cycles added to what is ahead of them.
* In cycle n the release is an AND of registers and ``chan_first_waiting`` from ``alk_port_tx``: a change
  pending, the 24-cycle hold over (``hold_count_reg``), no fetch in cycle n - 1 (``fetch_seen_reg``), no
  express frame waiting for its first beat, and no preemptable one unless the MAC is held and its launch
  pulse is not in this cycle, or the release is forced. It needs ``room_reg``, the forced age
  (``pending_age_reg`` at 149) or a port that is not ready.

A release loads ``pfc_req_reg`` and blocks ``start`` and the fetch in its cycle. While a forced release
waits, every start and fetch is blocked. ``pfc_req`` reads all ones in reset. The reset sets the hold to
expired and clears the age and ``forced_count_reg``, which counts forced releases made while the port is
ready.

Each release adds 12 cycles (D of a 64-byte frame) to the control count on its edge, at most 127 cycles.
The count is part of the express backlog. The next frame that starts on either channel goes after the
control frames counted so far, so they are added to that frame's time on the line (the express frame takes
them when both start in one cycle) and the count clears. With no frame started, the count goes down by one
in each cycle in which neither channel has a frame on the line by its prediction and the preemptable channel
is not busy, or once the MAC has been held for 11 cycles with the express line idle, because the MAC then
sends the control frames between the fragments of the held frame. The time a frame of a shaped class counts
as sending does not include the control frames.

The core half keeps the last FORCED field of the status word and pulses ``tsel_evt_forced`` when it changes
between two reports with READY set. A port reset clears the field together with READY, so it gives no pulse.

Channel flush
=============

The final check of the head frame fails when the channel is free and its gate is closed and does not open
within 256 ns, or its gate is open and it no longer fits. On the preemptable channel it also fails when the
frame would not end before its close after the express channel's backlog. Such a frame is flushed at once,
while the express channel is still busy, because a frame of another class queued behind it may have a window
that opens before the express frames end.

The head frame is also flushed while its channel is still busy, when it could not end before its close even
if it started right after what is ahead of it on the line: the rest of the frame on the wire, and the
express backlog (express frames and control frames) for the preemptable channel or the control frames for
the express channel. This covers a preemptable frame fetched behind a frame that an express frame then
preempts. The class behind it can then be fetched for its own window without waiting for the preempted
frame to end. Such a flush waits until ``chan_head_ready`` shows the frame's first beats in the channel.
A frame of the same class behind it is flushed with it, since it cannot end before the same close either.
``alk_obuf`` has then started to read both frames, because the flush waits until every earlier fetch is
reflected and a fetch is accepted only once the frame before it on the channel has been read. A final check fails when an express frame, a stall of the MAC or a
MAC control frame held the channel longer than predicted, when a new schedule keeps the class closed, when
preemption is switched off after a frame was fetched under GUARD_SKIP, or when a frame fetched ahead alone in
its channel misses its deciding cycle by less than a cycle (Frame selection). The head frame is then flushed,
together with the frame behind it if that is of the same class, because a class queue can take back only its
newest fetched frames. The launcher stops fetching while any final check fails, issues the flush once every
earlier fetch is reflected, counts the flush like a fetch and fetches again once ``alk_obuf`` reflects it. The
channel's queue keeps any frame of another class behind the flushed one.

``alk_port_tx`` discards the flushed frames' beats that have not yet entered the channel FIFO, drops those
that have, with their tokens, and passes the flush behind every earlier commit to ``alk_obuf``, which
returns the frames to the head of their class queues and advances ``head_count`` once. A flushed frame is
never offered to the MAC, so it is sent once, later, in class order. Beats in the FIFO are dropped at one
per MAC cycle, and only the beats written before the flush reaches the core side are there (transmit port
specification, Flush).

Hold and release
================

``tx_hold`` is registered. A Set-And-Hold-MAC event at T raises it and a Set-And-Release-MAC event lowers it
in the cycle after the first cycle with R + 9 + A >= T, where A is HOLD_ADVANCE or RELEASE_ADVANCE. This is
the MAC cycle nearest T minus A. An advance below 7 ns acts in the cycle in which the event is applied.
SetGateStates leaves ``tx_hold`` unchanged, and after a port reset it is low until an event sets it.

Credit-based shapers
====================

Two shapers (802.1Qav) can each be assigned to one class. The credit is kept in steps of 1/625,000 bit, in
which a MAC cycle of 6.4 ns at s kbit/s is exactly 4s steps, and hiCredit and loCredit are scaled by
625,000. In every MAC cycle:

.. list-table::
   :header-rows: 1

   * - Condition, first that holds
     - Credit
   * - The class is sending
     - decreases by 4 * sendSlope, not below -loCredit
   * - Its gate is closed
     - holds
   * - A frame of the class is waiting (status or channel queue)
     - increases by 4 * idleSlope, not above hiCredit
   * - The credit is positive
     - becomes 0
   * - Otherwise
     - increases by 4 * idleSlope, not above 0

A class is sending from the cycle after its launch decision for D cycles, or until the next launch on the
same channel. Frames of the class start only while the credit is at least zero. Disabling a shaper clears
its credit.

Hold events
===========

A frame at the head of its class queue that cannot be fetched because its gate is closed or the guard band
holds it gives one ``tsel_evt_hold`` pulse with its class, once per frame. The pulses cross through an
asynchronous FIFO, one per cycle, highest class first when several are pending.

Reset
=====

``port_rst_core`` and ``port_rst_mac`` reset both halves of every crossing together, the window, the gate
states, ``tx_hold``, the credits, the fetch count, the class bookkeeping, the channel queues and the launch
state. ``alk_obuf`` holds ``head_count`` at 0 during the port reset. Frames fetched and not started are
discarded by ``alk_obuf``, and a frame on the wire is cut by ``alk_port_tx``. After the reset the walker
resends the state in force and the events ahead, and the unit starts nothing before it is ready (see
Readiness). ``rst_core`` resets the walker, and the core domain reaches the rest through ``port_rst_core``.

After ``mac_rst`` the core half drains the hold FIFO and the status word before it enters reset, so every
hold event written into the FIFO is counted. Hold events still pending in the launcher when the MAC half's
logic is reset are lost, and so is a forced release made within one round trip of the status word (about
four MAC cycles) before it.

Limits
======

* A forced release of the pause request can delay the frame at the next opening, make fetched frames fail
  their final check, and put a control frame ahead of a preemptable frame that is decided and waits behind
  an express frame.
* The opening test and the guard band see only the events in the window. An opening or a close further
  ahead than the walker has sent is not seen, so a change released just before it can delay a frame at
  that opening, and a frame decided before its close is sent can overrun it. The walker does not yet send
  the time up to which it has sent every event, which would close both cases.
* An express frame that is fetched after a preemptable frame has started preempts it, so that frame can end
  after its close. A frame fetched behind it is flushed at once, but beats of it that had already entered
  the channel FIFO are dropped only after the preempted frame ends, one per MAC cycle, and the next frame of
  the channel waits for them. Beats that ``alk_obuf`` sends after the flush has reached the core side of
  ``alk_port_tx`` never enter the FIFO.
* The guard band relies on the replica drifting less than 0.4 ns over a frame against the nominal 6.4 ns per
  cycle.

Verification
============

``dv/egress/tb_egress.sv`` runs ``alk_tsel_egress`` and ``alk_port_tx`` of one port with a stand-in walker
that sends planned events ahead of the replica, a stand-in ``alk_obuf`` (class queues, head status with its
count, one fetch per slot, a flush returning the channel's oldest uncommitted frames), and a MAC model per
channel that checks every byte, the per-class order, the channel and the time stamps. The MAC clock runs at
a random offset of up to 100 ppm and a random phase. The replica advances exactly 6.4 ns per cycle, so the
testbench knows R for every cycle. In every cycle a model applies the events by the rules above and compares
the gate states and ``tx_hold``, and every launched frame is checked to keep its class's gate open in the
model for D cycles from its deciding cycle. The bound checker ``alk_tsel_launch_chk`` asserts the two gate
invariants on the unit's own gate states in every simulation, ``alk_tsel_gate_chk`` the window and the
time order of the events of one epoch, and ``alk_tsel_cbs_chk`` the credit rules (frozen while the gate is
closed, reset to zero with nothing waiting, within hiCredit and loCredit).

.. list-table::
   :header-rows: 1

   * - Test
     - Case
     - Result (seed in the manifest)
   * - ``egress_rate``
     - 300 back-to-back 64 B frames per channel, gates open
     - 116.7 % of line rate on each channel
   * - ``egress_mixed``
     - 1518 B frames on express and 64 B frames on preemptable
     - 100.7 % and 116.7 %
   * - ``egress_priority``
     - 48 frames of all classes queued with transmit disabled, then enabled
     - strict priority order
   * - ``egress_preempt``
     - 600 frames, preemption and mask changed 12 times, MAC and fetch stalls
     - per-class order kept over 12 moves
   * - ``egress_stall``
     - 400 frames up to 1518 B, 60 % tready and 50 % fetch ready
     - all frames intact, one commit each
   * - ``egress_reset``, ``egress_reset_seed2``
     - MAC reset in mid-frame, twice, the state in force resent 300 cycles later
     - nothing starts before it, recovery, a frame in the first cycle after reset
   * - ``egress_turns``
     - both channels fetch in one cycle after single fetches
     - turns alternate in 12 rounds
   * - ``egress_gate_open``, ``egress_gate_open_seed2``
     - class 7 alone in 40 windows at random phases, other classes with guard band
     - every frame decided in the cycle its gate opens, worst first-beat error 4 ns (limit 6.4 ns)
   * - ``egress_guard``
     - windows sized so that a frame of D cycles just fits, 12 of that length and 12 one byte longer
     - 12 started at the opening, 12 kept for the next window
   * - ``egress_hold``
     - 30 hold and release pairs with advances of 100 to 300 ns and 50 to 150 ns, then 3 and 0 ns
     - ``tx_hold`` equal to the model in every cycle (19,142 cycles)
   * - ``egress_cbs``
     - class 3 shaped at 2.5 Gb/s (hi 12,000, lo 20,000 bits) and always waiting, against class 1 at
       line rate, then gates closing on class 3 and gaps in its traffic
     - credit equal to the model in every cycle of the first part (19,602), 25.87 % charged against
       25.00 % +- 2.55 %, the bound credit rules hold in the second part
   * - ``egress_cbs_second``
     - both shapers, class 2 at 2.5 Gb/s and class 5 at 1.5 Gb/s (hi and lo 12,000 bits), both always
       waiting, against class 0 at line rate
     - credit of shaper 1 equal to the model in every cycle (24,794), 16.07 % charged against
       15.00 % +- 1.51 %, no class 5 frame started with negative credit
   * - ``egress_window``
     - 150 events 128 ns apart (the shortest interval) with traffic
     - the window full in 2,580 cycles, gate states equal to the model in every cycle
   * - ``egress_flush_express``
     - preemptable class 2 frame held back by a 1518 B express frame past its close, six rounds
     - six flushes, the frame sent in its next window, class 1 sent in between
   * - ``egress_flush_closed``
     - the MAC stalls the express line past the close of class 4, which stays closed
     - one flush, all 60 frames of open classes sent, no class 4 frame started
   * - ``egress_flush_nopreempt``
     - frame fetched under GUARD_SKIP, preemption switched off before its launch, four rounds
     - four flushes, each frame sent in its next window on the express channel
   * - ``egress_flush_behind``
     - cycles of 4,000 ns with class 1 open for 1,000 ns and then class 0 for 1,000 ns, both preemptable,
       a 1518 B express frame from 400 ns before each cycle, 40 ns later in every round, 16 rounds
     - 16 flushes, every class 0 frame decided in its own window
   * - ``egress_epoch``
     - four steps of 5 to 35 us forward and 7 to 37 us backward with traffic, events of the next epoch
       sent ahead, an event of another epoch
     - gate states equal to the model in every cycle, no frame crosses a step into a closed gate
   * - ``egress_pacing``
     - paced line, class 7 alone in 40 windows with classes 0 to 2 back to back up to the close, half of
       the lengths 1 to 4 bytes past a beat boundary; then 12 trials of two 64-byte frames and one of 65
       to 68 bytes back to back, the close placed where the last one would fit the duration used before
     - worst start error 4 ns, 741 frame ends within their duration, none of the 12 frames started, class 7
       within 2 ns
   * - ``egress_fetch_lead``
     - 40 windows, each with a 900 to 1100-byte frame that arrives up to 117 ns before the last instant
       at which it fits before class 7 opens
     - worst start error 3 ns, no flush
   * - ``egress_fetch_margin``
     - 30 rounds of a 1518-byte frame on the line and a 624-byte frame behind it, the close swept over
       15 ns around the last instant at which the second one fits when its backlog reaches 32 cycles
     - no flush, 4 of the 30 sent ahead of their close
   * - ``egress_fetch_window``
     - 100 cycles of a list of 16 entries of 128 ns alternating class 7 alone and classes 0 to 6, a
       64-byte class 7 frame waiting for every class 7 opening and best-effort frames of 64 to 80 bytes
       always waiting, ``alk_obuf`` taking fetches while it still reads the frame before
     - every class 7 frame of 792 openings started within 2 ns of its opening, no flush
   * - ``egress_fetch_window_preempt``
     - the same with preemption and classes 0 to 6 preemptable
     - every class 7 frame within 2 ns, no flush
   * - ``port_tx_reset_commit``
     - A 400-byte frame out of ``alk_port_tx`` cut by a three-cycle ``mac_rst`` right after the MAC
       accepts beat 1 to 10, three rounds
     - 30 cuts, each leaving exactly one commit with the frame's length of 400 bytes and no flush
   * - ``port_tx_reset_offer``
     - An 80-byte PTP frame with ``tready`` always high, cut by a three-cycle ``mac_rst`` in the cycle of
       its first offered beat or right after the MAC accepts beat 1 to 10, three rounds
     - 33 cuts, no ``tvalid`` during any reset, one commit of 80 bytes exactly when the first beat was
       transferred, an egress time stamp record only when the last beat was, no flush
   * - ``egress_flush_busy``
     - paced line with preemption, a class 1 frame of 300 to 360 bytes preempted by a 1518-byte express
       frame and a second class 1 frame queued behind it, class 0 waiting for the next window, 16 rounds,
       ``alk_obuf`` taking fetches while it still reads the frame before
     - 16 flushes, 15 of them behind the preempted frame on the wire, every class 0 frame decided in its
       window
   * - ``egress_flush_long``
     - as ``egress_flush_busy``, with a first class 1 frame of 280 to 320 bytes, a second one of 300 to
       400 bytes and the express frame 30 to 60 ns after the class 1 opening, so the preempted frame ends
       late in the class 0 window
     - 11 flushes, all behind the preempted frame on the wire, every class 0 frame decided in its window
   * - ``egress_control``
     - paced line, 228 changes of the pause request while frames run up to 60 class 7 openings: for the
       first 30 inside express frames and not in the microsecond before an opening, for the last 30 at any
       time and at most one per microsecond
     - worst start error 4 ns in both parts (limit 6.4 ns), no flush
   * - ``egress_control_held``
     - paced line with preemption, 1518-byte class 0 frames cut by a Set-And-Hold-MAC event and held for
       8 us in each of 6 rounds, class 7 express frames and 5 changes of the request in every hold
     - all 30 control frames between the fragments of the held frame, worst 18 cycles from the change of
       ``pfc_req`` (limit 254 cycles plus 12 for each control frame ahead)
   * - ``egress_control_sweep``
     - guard band, one change of the request in each MAC cycle from 60 before to 6 after a class 7 opening,
       a 1518-byte class 1 frame ending near the opening and the class 7 frame fetched ahead, 67 openings
     - worst start error 4 ns, no flush, 67 control frames, worst 84 cycles from the request
   * - ``egress_control_sweep_preempt``
     - the same with class 1 preemptable under GUARD_SKIP and a Set-And-Hold-MAC event at the opening
     - worst start error 4 ns, no flush, worst 79 cycles from the request
   * - ``egress_control_hold_edge``
     - preemption, HOLD_ADVANCE 100, 120 and 300 ns, a 1518-byte class 0 frame decided 3, 2 and 1 cycles
       before the rise of ``tx_hold`` and a change of the request in the cycle after its decision, with a MAC
       that takes a preemptable first beat while held
     - every offset reached for each advance, no preemptable decision in the hold, worst class 7 start
       error 4 ns, no express flush
   * - ``egress_control_packed``
     - entries of 128 ns opening classes 4 to 7 in turn with a 64-byte frame at every opening, a change
       every 1.5 us
     - all 16 releases forced and 16 reported, 16 of 197 frames late (up to one rotation, 513 ns)
   * - ``egress_control_conforming``
     - the same list with every fourth entry 512 ns long
     - no forced release, no late frame (worst 2 ns)
   * - ``egress_control_forced``
     - preemption, the packed list on classes 6 and 7, 2,000-byte preemptable class 1 frames back to back
       and 2,000-byte express class 2 frames
     - 8 of 17 releases forced and 8 reported, worst 376 cycles from the request to its control frame
       (limit 419)
   * - ``egress_control_reset``
     - MAC reset with a change pending behind a decided frame that the MAC does not take, and with a
       change in the hold of the one before
     - ``pfc_req`` all ones in reset, the request released 2 cycles after the reset in both cases

Every test also checks the gate states against the model and the occupancy of every launched frame. The
``alk_obuf`` flush is tested with the real buffer in ``obuf_flush``.

The tests from ``egress_pacing`` on run the MAC as one line shared by both channels, paced by the transmit
pacing of the interface specification, with preemption and a control frame for each change of ``pfc_req``.
After every express frame it checks that the next first beat is possible no later than two cycles after the
frame's duration from its deciding cycle, and for every control frame that it starts within 254 cycles of
the change of ``pfc_req`` plus 12 for each control frame ahead. For every change of ``pfc_req`` it also
checks that the value before held 24 cycles, that every frame decided up to the release had its first beat
taken (a preemptable frame in a hold or behind a forced release aside), and that the control frame starts
within 419 cycles (150 + 14 + 1 + 254) of the cycle in which the request first differed from ``pfc_req``.
It counts the forced releases by the rule and compares them with the FORCED field of the status word. Each of these tests fails on a copy of the unit with its fix taken out:
``egress_pacing`` with the duration ceil((L + 20) / 8) + 1 (a class 7 frame 8 ns late),
``egress_fetch_lead`` without the 16-cycle lead (19 flushes, class 7 up to 38 ns late),
``egress_fetch_margin`` without the cycle in hand behind a backlog (2 flushes),
``egress_fetch_window`` without the fit tests of a frame fetched ahead (167 of 792 class 7 frames late by up
to 15 ns, 1,183 flushes), ``egress_fetch_window_preempt`` without them (1,330 flushes) or with fetched express frames counted
ahead of a preemptable frame whose close comes before their opening (1 flush),
``egress_control`` without counting the control frames (class 7 up to 30 ns late), ``egress_flush_busy``
without the flush behind a busy channel (no flush behind the preempted frame) and ``egress_flush_long``
without the discard of flushed beats at the core side of ``alk_port_tx`` (16 class 0 frames outside their
window). ``egress_control_held`` fails with a line that keeps control frames behind a preempted frame until
it ends (control frames up to 1,285 cycles after their change). ``egress_control_hold_edge`` fails when a
preemptable frame in a hold no longer holds the release in the cycle of its launch pulse (class 7 up to 50 ns
late).
The gate timing registered ahead was checked by running every ``tb_egress`` test with and without it and
comparing the launch log (frame, channel and cycle of every launch). Of 7,504 launches in 24 tests, two
differ, both in ``egress_epoch``: a frame due in the cycle after a step is decided one cycle later, because
decisions wait two cycles at a step, and the frame behind it follows one cycle later too.

``dv/egress/tb_tsel.sv`` runs the whole unit, walker included, with a calculator model and a replica that
reads the same ideal time as the master. A list of 6 to 12 entries of 200 to 900 ns is written through
table 7 and committed with its base time in the past. In every MAC cycle in which the unit is ready, the
gate states must equal the list's state at the replica time plus 16 ns (open before the commit, the
initial states until the change time). The MAC domain is reset twice, so the walker's resend is checked
too. Steps, holds and frames are not part of this test.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
   * - ``egress_walker``
     - 6 entries, 37,230 MAC cycles and 362 state changes compared, no mismatch
   * - ``egress_walker_seed2``
     - 11 entries, 60,779 MAC cycles and 662 state changes compared, no mismatch

The unit inside the switch is not covered by these tests.

Synthesis of ``alk_tsel`` alone (``make synth-unit/alk_tsel``) at the ASAP7 slow corner, with a 1.875 ns
core clock and a 6.4 ns MAC clock, gives 55,927 cells, 12,271 of them registers. A fifth of each period is
taken outside the unit on every port. The results are in ps, from one run, the same with one and with two
threads.

.. list-table::
   :header-rows: 1

   * - MAC clock paths
     - Worst static slack
   * - Whole MAC domain, from ``mac_epoch`` to the hold marks of the window
     - +384
   * - ``flush`` outputs
     - +627
   * - Launcher registers, from the replica time through the head event of the window (the gate states)
       to the fetch and hold decisions
     - +891
   * - Pause request release (``alk_tsel_control``) and the launch and fetch blocks it drives
     - +1,436 and above

The guard band takes the times to the next close and opening from registers, as described under Duration and
guard band, so the replica time reaches a launch decision only through the due comparison of the head event
and through ``elapsed``. The fit tests of a frame fetched ahead compare the registered times to the close and
to the opening with each other, without ``elapsed``. The check of a preemptable frame computes its result
both with and without the fetched express frames, and the gate state of the express head frame picks one
at the end. The release stage is an AND of registers and ``chan_first_waiting``, which comes from registers
of ``alk_port_tx``. The subtraction of the replica time from each window entry works on the low 36 bits,
because an event of the current epoch is at most 2 us ahead and at most a cycle time and its extension old.
The core clock is met with +17 ps, on the sum of the walker's landing search. That path and the hold marks
do not pass through the launcher, and their slack moves by some 60 ps with changes elsewhere in the unit.

The egress testbench also runs under Verilator with assertions on. Its line coverage over the seventeen
``tb_egress`` tests reaches every line with coverage points of ``alk_tsel_launch``, ``alk_tsel_cbs``,
``alk_tsel_egress`` and ``alk_port_tx``, 105 of the 106 of ``alk_tsel_gate`` (a hold acting ahead in the
last window entry) and 46 of the 49 of ``alk_port_tx_chan`` (a launch before the first beat is in the
FIFO, which the token rules out). The walker is not included.
