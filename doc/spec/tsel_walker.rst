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
     - pass, 1,728 ns
   * - ``walker_reset``
     - 24 port resets in mid-schedule, 60 % ready
     - pass, first event after a resend at most 16 ns late
   * - ``walker_table``
     - refusals, other tables and ports silent, 257 entries refused as change error, gates disabled
     - pass
   * - ``walker_past_running``
     - running list with extension, then a new list with its base in the past
     - fails, see below
   * - ``walker_calc_queue``
     - commit while every list runs and the calculator queue is at its worst (20.5 us)
     - fails, see below

Known limitations
-----------------

* The list timer misses a change when the cycle in progress at the commit's CurrentTime also contains
  ConfigChangeTime. That cycle is not cut, the next one starts after the change time, and the old list runs
  on (``walker_past_running``).
* The list timer hands over no cycle while it waits for the calculator after a commit or a step. With
  a short queue the events of a running list are then sent later than 2 us ahead (1,362 ns in
  ``walker_ext``). With the worst queue of 20.5 us the walk falls behind by about 18 us and events are sent
  after their time (``walker_calc_queue``).
* After a step the cycle cut at the step instant is short and the next one is prepared only when it is
  handed over, so events just after a step are sent at least 1.5 us ahead instead of 1.9 us.
* After a port reset the head of the ring can lag the schedule by a few cycles, so the event after the
  resent NOW can already be up to 16 ns in the past. The launcher applies it at once.
* The full-chip lint and structural check were not run with the walker, because ``rtl/tsel/tsel.f`` does not
  yet list ``alk_tsel_walker_exec.v`` and ``alk_tsel_walker_ring.v``. Verilator ``-Wall``, slang and the
  structural check pass on the walker and the list timer alone.
