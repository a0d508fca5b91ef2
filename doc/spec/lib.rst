===============
Common library
===============

Every RAM, synchronizer and clock crossing of the block is an instance of the modules below. They keep the
units free of macro names and of hand-made crossings, and they carry the reset rules of a port.

Modules
=======

.. list-table::
   :header-rows: 1

   * - Module
     - Purpose
   * - ``alk_ram_sp``
     - Single-port RAM. Read data appears in the cycle after ``en`` with ``we`` low and holds until the next
       read. With ``INPUT_REG`` set, the request is registered first and read data appears two cycles after
       it.
   * - ``alk_ram_1r1w``
     - One read and one write port on one clock. Read data appears in the cycle after ``ren``. A read of the
       address written in the same cycle returns the old word. With ``INPUT_REG`` set, the request is
       registered first and read data appears two cycles after it.
   * - ``alk_sync_bit``
     - Two-flop synchronizer for levels. It has no reset.
   * - ``alk_sync_reset``
     - Reset synchronizer. The output is set at once by ``rst_in``, however short, and released on the third
       rising edge of ``clk`` after ``rst_in`` falls.
   * - ``alk_port_reset``
     - Resets of the two halves of a port (see below).
   * - ``alk_cdc_pulse``
     - Pulse crossing. Every source pulse gives one destination pulse.
   * - ``alk_cdc_bundle``
     - Bundle crossing with a handshake. ``dst_valid`` is a one-cycle pulse and ``dst_data`` holds the last
       bundle. The parameter ``RESET_VALUE`` is the value of the held bundle after reset.
   * - ``alk_async_fifo``
     - Asynchronous FIFO of 2\ :sup:`ADDR_W` words with gray-coded pointers and a first-word-fall-through read
       side. ``ADDR_W`` is at least 2.
   * - ``alk_fifo``
     - Synchronous first-word-fall-through FIFO of 2\ :sup:`ADDR_W` words with an occupancy count.
   * - ``alk_rr_arb``
     - Round-robin arbiter. The grant is combinational and one-hot. The requester at or after the pointer
       wins, and the pointer moves past the grant when ``advance`` is high.
   * - ``alk_list_timer``
     - The 802.1Qbv cycle timer and list config machines of one schedule (see below).

RAM mapping
===========

Without the define ``ALK_ASAP7`` both RAMs are behavioural arrays. With it, an array of more than 4,096 bits
is built from the PDK's fakeram macros and a smaller one stays in flops. The single-port RAM is tiled from
one of the single-port macro shapes (256x256, 64x256, 2048x39, 256x32, 256x34, 256x128, 256x64, 512x8 and
128x64), and the 1R1W RAM from the fakeregfile shapes (128x64, 64x64 and 32x46), which have a read and a
write port. The shape with the smallest total macro area in the PDK's LEF is chosen, and the one with fewer
macros on a tie. Rows are selected by the upper address bits and columns are padded to the macro width. The
simulation models of the macros in ``rtl/lib/asap7`` are written from the pin lists of the LEF files and
follow the behaviour above. The structural check reads port-only declarations of the same macros instead.

With ``INPUT_REG`` set, the address, enables and write data are registered in front of the macros, with one
copy of the address and write enable for every ``GROUP`` (8) macros and one copy of the enable for every
``GROUP`` macros of a row, each kept apart in synthesis, so no register drives the address pins of a whole
tiling. The behavioural array registers the same inputs once.

Examples of the mapping:

.. list-table::
   :header-rows: 1

   * - Array
     - Macros
   * - 2,048 x 256, single port
     - 8 of 256x256
   * - 4,096 x 17, single port
     - 24 of 512x8
   * - 1,024 x 10, 1R1W
     - 8 of the 128x64 register file

Crossings
=========

The pulse crossing counts source pulses in a 4-bit gray counter that the destination follows, so pulses
closer together than a destination period are all delivered, one per destination cycle. At most seven pulses
may be outstanding, which limits bursts from a fast source to a slow destination.

The bundle crossing holds the bundle in the source domain, flips a request, and the destination copies the
bundle once it sees the request. ``src_ready`` is high again once the acknowledge has returned, about two
cycles of each clock later.

The asynchronous FIFO passes gray-coded pointers through two-flop synchronizers. ``wr_ready`` is low when
the FIFO is full and while the write half is in reset. ``rd_valid`` is low when it is empty and while the
read half is in reset.

Every crossing clears a half only while it also sees the other half in reset. A pointer or toggle that
returned to zero while the other half still ran would show that half stale data, free space or a false
request. Both halves of a crossing must therefore be reset by ``alk_port_reset`` (or by resets that overlap
the same way).

Port reset
==========

``alk_port_reset`` derives ``port_rst_core`` and ``port_rst_mac`` of a port from ``rst_core`` and the port's
``mac_rst``. The MAC half enters reset with ``mac_rst``, and the core half drains first: it keeps running
for 16 core cycles, reads every word that the MAC half wrote into the crossings of the port, and then enters
reset. On release the core half leaves reset first and the MAC half follows, so every word that the MAC half
writes finds the core half running.

.. list-table::
   :header-rows: 1

   * - Rule
     - Guarantee
   * - Assertion
     - ``port_rst_core`` is high while ``rst_core`` is high. After ``mac_rst`` alone it is first sampled
       high at the 19th or 20th core edge after the first edge that samples ``mac_rst`` high, by how
       its synchronizer resolves, and not sooner.
       ``port_rst_mac`` is high while ``mac_rst`` is high, and for ``rst_core`` from the third or fourth
       MAC edge after the core edge that follows the core half entering reset.
   * - Drain
     - Every word that the MAC half writes into a crossing towards the core before its logic is reset is
       taken by the core half before ``port_rst_core`` rises, unless ``rst_core`` comes first.
   * - Overlap
     - Both halves are in reset together for at least two cycles of each clock.
   * - Release
     - The core half leaves reset only once both inputs are low. The MAC half leaves once ``mac_rst`` is low
       and the core has withdrawn its request, which it does as its own half leaves reset. The core half
       therefore leaves first, and its logic runs at least three MAC cycles before that of the MAC half.
   * - One pulse
     - A one-cycle pulse on either input resets each half exactly once.

The core half leads a four-phase handshake with the MAC half, and the core half is in reset while its
request is up. ``rst_core`` raises the request at once. ``mac_rst`` is seen through a reset synchronizer with
an asynchronous set, so that a pulse of any length counts, and through two more flops, and it starts the
drain. The request is raised when the drain ends and the synchronized ``mac_rst`` is low. The MAC half enters
reset when it sees the request (after ``mac_rst`` it is in reset already) and raises the acknowledge after two
MAC cycles in which it has seen the request with ``mac_rst`` released. The core leaves reset and withdraws
the request in the same cycle once it has seen the acknowledge with both inputs low. The MAC half then drops
the acknowledge and leaves reset. Because the acknowledge follows the request alone, a request is never
acknowledged twice.

The drain works because a half of a crossing clears its pointers only while it sees the other half in
reset. While the MAC half alone is in reset its write pointers stay where they are, and the core half reads
the words up to them. The length of the drain assumes a MAC clock of 156.25 MHz. The reset reaches the logic
of the MAC half through two register stages, so the MAC half writes up to the second MAC edge after
``mac_rst`` rises, 12.8 ns, and the core half sees that word at most three core cycles later. The drain
starts at most three core cycles after ``mac_rst`` rises, so the last word is seen by its eighth cycle and
the remaining cycles read a full crossing of eight words. A crossing towards the core is read in every
cycle, so in operation it holds one or two words. A MAC clock that stops has written everything it will
write, and the drain reads it. The core half then enters reset and stays there until the clock runs again and
the request is acknowledged.

``mac_rst`` is the only reset that both halves see. It clears the request and the acknowledge at once,
asynchronously, so that neither synchronizer still holds a value from before the pulse when a half leaves
its own reset, however short the pulse and whatever the phase of the handshake. The MAC half stays in reset
until a request raised after the pulse has been acknowledged and withdrawn, so it writes nothing during a
drain. A ``mac_rst`` that comes while the core half is in reset raises a new request when its synchronized
copy falls, with no drain because the MAC half has written nothing since the last one. A ``mac_rst`` that
comes after the core half has left reset but while it still sees the acknowledge starts a new drain once the
acknowledge has fallen, so that the words the MAC half may have written in between are read. ``rst_core``
during a drain puts the core half in reset at once, and the words still in flight are cleared with the rest of
the core. ``rst_core`` while the acknowledge of a withdrawn request is still seen holds the core half in reset
until a new request has been acknowledged. ``rst_core`` only raises or holds the request. Clearing the request
on ``rst_core`` would leave the MAC half with an acknowledge that the core no longer expects.

While ``rst_core`` is high and the synchronized acknowledge is low, the core half is set to the request
state, which is the state that every other state moves to under ``rst_core``. A netlist that starts from
unknown values therefore knows the core half's state from the first core edge after the acknowledge is known.
While the acknowledge is high the state is left to the handshake, because a withdrawn request that is raised
again before its acknowledge has fallen would take the old acknowledge as its answer. The exit from the
request state also looks at the asynchronous copy of ``mac_rst``, so that the core half never leaves reset
after ``mac_rst`` has risen. That decision changes one state bit only.

The module has no reset besides its two inputs. When only ``rst_core`` is asserted at power-up, from a random
state of every flop, the port leaves reset and every later reset follows the rules, but the first release of
either half can come with less overlap. Asserting ``mac_rst`` at power-up as well gives the rules from the
first reset.

List timer
==========

``alk_list_timer`` runs the cycle timer and list config state machines of 802.1Qbv (IEEE 802.1Q-2018,
clause 8.6.9) for one schedule and hands its walker one cycle at a time. The reservation table and the gate
list walker of every port have one each. All times are schedule time (``ALK_STIME_W`` ns since the PTP
epoch), tagged with the time epoch in which they hold.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``sched_now``, ``sched_epoch``, ``step_pending``, ``step_at``, ``step_offset``, ``step_epoch``
     - in
     - Schedule time and the pending step, from ``alk_time``.
   * - ``lookahead``
     - in
     - How far ahead of ``sched_now`` the walker works, in ns.
   * - ``view_time``, ``view_epoch``
     - out
     - The walker's time, ``sched_now`` plus ``lookahead`` six cycles late. Once it passes ``step_at`` of
       a pending step it continues in the step's epoch, moved by the step.
   * - ``commit_valid``, ``commit_time``
     - in
     - Commit of this schedule and its CurrentTime.
   * - ``adm_base``, ``adm_cycle``, ``adm_ext``, ``adm_len``, ``adm_enable``
     - in
     - Admin parameters, taken at ``commit_valid``.
   * - ``calc_req_*``, ``calc_resp_*``
     - in, out
     - Client port of the cycle-start calculator. One request is outstanding at a time.
   * - ``cycle_valid``, ``cycle_ready``
     - out, in
     - Handshake of the next cycle. Its fields hold until it is taken.
   * - ``cycle_start``, ``cycle_end``
     - out
     - Start of the list and the exclusive end of the cycle. All ones means no end.
   * - ``cycle_from``
     - out
     - First instant the walker is responsible for. Equal to ``cycle_start`` except after a step, a time
       set or a late start.
   * - ``cycle_bank``, ``cycle_len``, ``cycle_idle``, ``cycle_epoch``
     - out
     - List bank and length, no list to walk, epoch of every time of the cycle.
   * - ``cut_valid``, ``cut_end``, ``cut_epoch``
     - out
     - The cycle taken last in ``cut_epoch`` now ends at ``cut_end``.
   * - ``restart``
     - out
     - Pulse before the first cycle of a new epoch.
   * - ``land_valid``, ``land_ready``, ``land_start``, ``land_end``, ``land_from``, ``land_bank``,
       ``land_len``, ``land_idle``, ``land_epoch``
     - out, in
     - Landing cycle of a step, handed over on its own when ``LAND`` is 1. Its fields hold until it is
       taken.
   * - ``pending``, ``change_time``
     - out
     - ConfigPending and ConfigChangeTime.
   * - ``oper_base``, ``oper_cycle``, ``oper_ext``, ``oper_len``, ``oper_valid``
     - out
     - Operational parameters and whether an enabled schedule is operational.
   * - ``evt_change_error``, ``bank_swap``
     - out
     - Pulses: ConfigChangeError, and the admin bank became operational.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``alk_list_timer_view``
     - The view time pipeline. It forms the stepped view beside the plain one in 16-bit parts, each with
       and without a carry in, and takes ``step_offset`` through a register, so the offset must hold from
       the cycle after the step request until the step applies, as ``alk_time`` keeps it.
   * - ``alk_list_timer_change``
     - Admin parameters taken at a commit, the change time, the position after a step or a time set, and
       the calculator client.
   * - ``alk_list_timer_seq``
     - The cycle sequencer. It prepares the next cycle, offers it to the walker and keeps the schedule of
       the cycles handed out.
   * - ``alk_list_timer_status``
     - ``pending`` and the operational parameters seen by software.
   * - ``alk_list_timer_add``
     - Two-stage 64-bit adder. The first stage adds 16-bit parts, each upper one with and without a carry
       in, and the second joins them by a chain of selects. A subtraction is issued with the subtrahend
       already inverted. The change unit and the sequencer have one each.

The change unit alters the sequencer's state only under a lock. It raises the lock request, the sequencer
grants it while waiting and neither prepares nor offers a cycle until the request falls. Under the lock the
change unit reads the cycle taken last, cuts it, drops a prepared cycle or abandons the epoch after a time
set. The calculator round trip of a commit or a step runs outside the lock, so the walker keeps receiving
cycles of the schedule in force while the calculator answers, up to its worst queue of 20.5 us.

Walking a cycle
---------------

A cycle is offered once ``view_time`` has reached ``cycle_from`` in ``cycle_epoch``, so about ``lookahead``
before it begins. Entry i begins at ``cycle_start`` plus the intervals of the entries before it. Entries that
begin at or after ``cycle_end`` are not executed, and the last executed entry holds until ``cycle_end``, which
covers both a list shorter than the cycle and an extended cycle. When ``cycle_from`` is later than
``cycle_start`` the walker skips the entries that end at or before it and sends the state in force at
``cycle_from`` as a NOW event. An idle cycle carries no list, and the initial state holds from ``cycle_from``
to ``cycle_end``.

A cut shortens the cycle taken last. It arrives at least 12 us before its new end, which is the commit or
step lead less the calculator's worst queue, and never in a cycle in which a cycle is offered. ``restart``
precedes the first cycle of a new epoch. After a step the old cycle has already been cut at ``step_at``. After
a time set the cycle in progress is abandoned.

With ``LAND`` set to 1 (the reservation table), the landing cycle of a step does not wait for the cycles
before the step. As soon as the position after the step is known, the sequencer prepares the landing
cycle in a detour, also while a cycle of the old epoch waits to be taken, keeps it in handover registers of
its own and offers it on ``land_valid`` once ``view_time`` passes ``step_at``. The cycles before the step
are still handed out in order on ``cycle_valid``. When the last of them has been taken, the landing cycle
is booked as taken, with the change it makes, and the cycles after it follow on ``cycle_valid``. A change of
the step's epoch that falls inside a landing cycle already offered cuts that cycle, with ``cut_epoch`` the
step's epoch. A time set drops the landing cycle.

With ``LAND`` at 2 (the gate lists) the landing cycle still comes in order on ``cycle_valid`` with
``restart``, as above. A copy of it is offered on ``land_valid`` as soon as it is prepared, so that the
walker can find the entry in force at the landing during the step's lead. With ``LAND`` at 0 there is no
copy.

Bank 0 is operational after reset, and every change makes the other bank operational. The first cycle of a
new schedule carries the new bank, lookahead before the change. ``pending`` falls, ``oper_*`` change and
``bank_swap`` pulses when ``sched_now`` reaches the instant of the change in its epoch.

Rules
-----

At a commit the change time T is AdminBaseTime if that is not before the commit's CurrentTime, else the
first AdminBaseTime plus a multiple of AdminCycleTime that is not before it, from the calculator. A commit
with AdminCycleTime 0, or enabled with length 0, pulses ``evt_change_error`` and sets nothing. So does a
change time less than 64 ns ahead of ``view_time``, because the walker may already be past it. A commit
while ``pending`` is high is ignored.

A cycle that starts at S while a change is pending, with the commit's CurrentTime at or before S, ends at T
if T is at most S plus OperCycleTime plus OperCycleTimeExtension (the last cycle is extended or truncated),
and otherwise after OperCycleTime. A change whose T falls inside a cycle that started before the commit ends
that cycle at T, whether the walker has already taken that cycle (it is cut) or not. The new schedule's first
cycle starts at T. Without an operational schedule the initial state holds until T.

Until the calculator has answered, cycles of the schedule in force are handed out as long as they begin
before the commit's CurrentTime, and a cycle handed out meanwhile that runs past T is cut once T is known.
With the commit lead and the worst queue the walker never reaches CurrentTime before the answer. A commit and
a step that arrive within one lead of each other are worked out one after the other, so the leads cover the
pair only while the calculator's queue stays below half its worst.

A step ends the cycle in progress at ``step_at``. From there the walker continues at the landing time
``step_at`` plus the offset in the new epoch, in the cycle in progress at that time (from the calculator),
with ``cycle_from`` at the landing time. A pending change stays pending across a step, and at every later
cycle start counts as pending since before it. A change with T at or before ``step_at`` is made at T, before
the step, and the step keeps the new schedule. A change with T after ``step_at`` and at or before the landing
time is made at the step, and ``pending`` falls when the step is applied. A landing before the
operational base time gives an idle cycle up to the base time. A commit made while a step is pending has its
CurrentTime moved by the step, because it falls after ``step_at``. A time set is handled like a step that
lands at the view time in which it is first seen.

Each cycle takes about 14 cycles to prepare, so cycles down to 32 ns are kept up with.

Tests
=====

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``lib_fifo``
     - Synchronous FIFO against a queue model with fill, drain and random phases.
   * - ``lib_async_fifo_fast_to_slow``, ``lib_async_fifo_slow_to_fast``
     - Asynchronous FIFO between unrelated clocks with random valid and ready, and one-cycle port resets of
       either side in mid-traffic. Nothing is left or delivered after a reset.
   * - ``lib_cdc``
     - Bundle and pulse crossings in both directions, bursts of pulses, and port resets in mid-traffic.
   * - ``lib_port_reset``, ``lib_port_reset_fast_mac``
     - One-cycle and long pulses on each side, random mixtures, and a MAC clock faster than the core. A
       ``mac_rst`` shorter than a MAC cycle lands just after each MAC edge of a core-led reset, and a
       one-cycle ``rst_core`` follows the release after 0 to 8 core cycles.
   * - ``lib_port_drain``
     - A MAC-side writer feeds a beat crossing and a record crossing through ``alk_port_reset`` with the
       reset trees of the top, under ``mac_rst`` pulses at random phases, second pulses inside the drain
       and core resets. Every word written before a ``mac_rst`` reaches the core half, 300 resets in all.
   * - ``lib_port_reset_random_init``
     - The same checks from a random state of every flop of the module, with only ``rst_core`` asserted at
       power-up.
   * - ``lib_rr_arb``
     - Grants against a pointer model for 5 and 16 requesters, exact fairness under full load and a bound on
       the wait under random load.
   * - ``lib_ram``, ``lib_ram_asap7``
     - Both RAMs against an array model, behavioural and mapped to macros, including same-address reads and
       writes.
   * - ``list_timer``, ``list_timer_seed2``
     - Cycles handed out and cut against a reference model of the 802.1Qbv machines: a change with no
       old schedule and base time in the past, an extended and a truncated last cycle, steps forward and
       backward by 1 ns to 1 s landing inside cycles, a step past a pending change time, a commit while
       a step is pending, a landing before the base time, 32 ns cycles, refused commits, a disabled
       schedule, a change shortly before a step, and time sets forward and backward. A running schedule is
       changed with the base time in the past and T inside the old cycle in progress at CurrentTime, once
       in a cycle already taken (cut), once in one not yet taken and once at the end of a taken cycle. The
       changes and two steps are repeated with every calculator answer 20.5 us late. Every cycle arrives at
       least 1,600 ns ahead and every cut 12 us ahead, ``pending`` falls within 8 ns of the change, and
       after a time set the walker resumes within 500 ns after the set time plus ``lookahead``.
   * - ``list_timer_random_init``
     - The same from a random state of every flop of the list timer.
