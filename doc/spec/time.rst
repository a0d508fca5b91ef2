===========================
Time base (alk_time)
===========================

The time unit holds the master PTP clock in the core domain, one disciplined replica of it in every MAC
domain, one rx and one tx time stamp queue per port, and the pulse per second output. The master counts
48-bit seconds, 32-bit nanoseconds and a 32-bit fraction of a nanosecond. Every replica adds the MAC
period, measured in master time, once per MAC cycle and is steered by a loop that compares it with the
master, so the replica stays within 1 ns of the master although the two clocks are unrelated.

Ports
=====

``N`` is ``NUM_PORTS``. Per-port vectors hold port ``p`` at ``[p*W +: W]``.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Domain
     - Meaning
   * - ``clk_core``, ``rst_core``
     - in
     - 1
     - core
     - Core clock and synchronous reset.
   * - ``mac_clk``, ``port_rst_mac``
     - in
     - N
     - MAC p
     - MAC clock and port reset of each MAC domain.
   * - ``port_rst_core``
     - in
     - N
     - core
     - Core half of each port reset.
   * - ``cfg_incr``
     - in
     - 40
     - core
     - Master increment per core cycle in ns, 8 integer and 32 fraction bits. Default 1.875 ns.
   * - ``set_valid``, ``set_value``
     - in
     - 1, 112
     - core
     - Time set, ``{seconds, ns, fraction}``.
   * - ``time_now``
     - out
     - 112
     - core
     - Master time ``{seconds[47:0], ns[31:0], fraction[31:0]}``.
   * - ``sched_now``, ``sched_epoch``
     - out
     - 64, 4
     - core
     - Schedule time of the master (ns since the PTP epoch) and its time epoch.
   * - ``step_req``, ``step_req_offset``
     - in
     - 1, 64
     - core
     - Step request and its signed offset in ns.
   * - ``step_pending``, ``step_at``, ``step_offset``, ``step_epoch``
     - out
     - 1, 64, 64, 4
     - core
     - The pending step: the instant in the old schedule time at which it applies, its offset and the
       epoch after it. The values hold after the step until the next request.
   * - ``step_apply``
     - out
     - 1
     - core
     - High in the cycle at whose end the master jumps.
   * - ``evt_step_applied``, ``evt_step_refused``
     - out
     - 1, 1
     - core
     - Pulses: a step was applied, a request was refused.
   * - ``set_busy``
     - out
     - 1
     - core
     - A set is in progress or in its lead, from the cycle after ``set_valid`` until the lead ends.
   * - ``replica_locked``
     - out
     - N
     - core
     - Lock of each replica's loop.
   * - ``calc_req_valid``, ``calc_req_ready``
     - in, out
     - N+2, N+2
     - core
     - Cycle-start calculator requests. Client 0 is the reservation table, 1 the stream gates, 2+p the
       gate list of port p. A client holds valid and its fields until ready.
   * - ``calc_req_base``, ``calc_req_cycle``, ``calc_req_now``
     - in
     - (N+2)*64, (N+2)*32, (N+2)*64
     - core
     - Base time, cycle time (never 0) and the time of the request of each client.
   * - ``calc_resp_valid``, ``calc_resp_future``, ``calc_resp_start``
     - out
     - N+2, 1, 64
     - core
     - One-cycle answer to one client: whether now is before the base, and the start of the cycle in
       progress at now (the base if now is before it).
   * - ``mac_time``, ``mac_time_valid``
     - out
     - N*80, N
     - MAC p
     - Replica ``{seconds, ns}`` and its lock flag.
   * - ``mac_sched_ns``, ``mac_epoch``
     - out
     - N*64, N*4
     - MAC p
     - Replica schedule time, in the same cycle as ``mac_time``, and its epoch.
   * - ``mac_step_pending``, ``mac_step_at``
     - out
     - N, N*64
     - MAC p
     - The replica holds a step that follows its epoch and applies it when its schedule time reaches
       ``mac_step_at`` (in the old schedule time). Low from the cycle in which ``mac_epoch`` changes.
   * - ``s_rxts_valid``, ``s_rxts_data``
     - in
     - N, N*100
     - core
     - Rx time stamp records from ``alk_port_rx`` (``ALK_TSREC_*``).
   * - ``s_txts_valid``, ``s_txts_data``
     - in
     - N, N*100
     - MAC p
     - Tx time stamp records from ``alk_port_tx``.
   * - ``ts_rd_req``, ``ts_rd_port``, ``ts_rd_dir``
     - in
     - 1, 4, 1
     - core
     - Read of one record, ``ts_rd_dir`` 0 for rx and 1 for tx.
   * - ``ts_rd_valid``, ``ts_rd_data``
     - out
     - 1, 128
     - core
     - Read answer, one cycle after the request.
   * - ``ts_pending``
     - out
     - 2N
     - core
     - Bit ``2p`` is high while the rx queue of port ``p`` holds a record, bit ``2p+1`` for the tx queue.
   * - ``ts_overflow``
     - out
     - 2N
     - core
     - One-cycle pulse when a record was dropped at a full queue, same bit order.
   * - ``pps``
     - out
     - 1
     - core
     - Pulse per second.

Master clock
============

Every core cycle the master adds ``cfg_incr`` to ``{ns, fraction}``. When the sum reaches 10^9 ns it is
reduced by 10^9 and the seconds advance by one. The carry out of the fraction for the next cycle is worked
out one cycle ahead, from the current fraction and both the current and the next increment, so the
nanosecond add never waits for the fraction add. The whole ns advance by at most 256 per cycle and stay
below 10^9, so only ns in the last 512 before 10^9 can wrap. These form one 1024-aligned block
(999,999,488 to 999,999,999), and the wrap is found from a compare of the upper 22 bits with that block and
the low 10-bit sum, without a full-width subtraction. Seconds plus one is kept ready in two 24-bit halves with
a registered carry, which is settled two cycles after any change of the seconds. A second wrap within two
cycles of another change cannot occur, because the increment is far below a second and a set loads the
prepared value together with the time.

``cfg_incr`` is registered before use, so a new value applies to the add at the second core edge after it
changes. A rate adjustment of plus or minus 200 ppm is a change of ``cfg_incr`` (1.875 ns times 1 +/- 2e-4).

``set_valid`` loads ``set_value`` whole, 62 cycles later. The schedule time of the set value,
seconds times 10^9 plus ns, is formed in the meantime by a shift-and-add over the 30 bits of 10^9, two
cycles per bit, and both forms are loaded together. ``time_now`` shows the set value 62 cycles after the
cycle in which ``set_valid`` is high and counts on from there. A ``set_valid`` during these cycles is
ignored. The nanosecond field of ``set_value`` must be below 10^9.

``pps`` is high while the master's nanoseconds are below 500,000,000. It is registered from the master, so it
follows ``time_now`` by one core cycle.

MAC increment
=============

A replica adds the MAC period in master time, ``cfg_incr`` times 6.4/1.875 = 256/75. The product is formed
without a divider: ``cfg_incr`` is multiplied by the constant round(256/75 * 2^28) one byte per cycle,
lowest byte first, in a two-stage pipeline. Each half byte selects its product from the sixteen multiples of
the constant, so the first stage holds no adder. A new result is ready every five cycles and is used by every
replica. The lowest four fraction bits of the result are zero. Increments above 74 ns are not supported.
Any residual error of the constant, and the real offset of each MAC clock from its nominal rate, is taken
out by the rate term of the loop.

Replica
=======

Each MAC domain holds a replica ``{seconds, ns, fraction}`` that adds, every MAC cycle, the MAC
increment plus the loop's rate trim plus a phase step. Phase corrections are slewed at no more than 2 ns per
MAC cycle, so a locked replica never runs backwards. The replica is held half a nanosecond ahead of the
master, so ``mac_time``, which drops the fraction, is the master time rounded to the nearest ns.

Every eighth MAC cycle the replica marks a cycle. It flips a toggle that crosses into the core through a
two-flop synchronizer, and sends its time at the marked edge, the number of the eight-cycle period and the
generation of the last correction it has applied, through a bundle crossing. A mark is skipped while the
previous bundle is still crossing.

Steps in the replicas
---------------------

Once the offset has been split, the step (``step_at``, the offset, its seconds and ns, and ``step_epoch``) is
sent to every MAC domain through a bundle crossing, more than 32 us before ``step_at``. A time set sends a
cancel the same way, and a port reset sends the current state again when it ends.

A replica holds the step while its epoch is the one before ``step_epoch`` and shows it on
``mac_step_pending`` and ``mac_step_at``. It keeps a shadow count that advances with the same increments as
its own count but carries the offset. The shadow is copied from the count when the step arrives (or after a
load), takes the ns of the offset in the next cycle and its seconds, with the wraps counted in the ns, in
the cycle after that, and is ready one cycle later. Beside it a down-counter
holds ``step_at`` less the replica's schedule time.

The replica applies the step in the first MAC cycle whose advance takes its schedule time to ``step_at`` or
beyond. In that cycle ``{seconds, ns}`` and ``mac_sched_ns`` take the shadow's values instead of their own and
``mac_epoch`` takes ``step_epoch``, so ``mac_sched_ns`` never shows ``step_at`` or later in the old epoch and
the stepped value appears together with the new epoch. The fraction, the rate trim and the slew in progress
are kept, and ``mac_time_valid`` stays high. Because the replica's whole ns are its time rounded to the
nearest ns, the switch falls up to half a ns before the ideal instant, plus the replica's error.

A step found already due when the shadow becomes ready is applied in that cycle, late. This happens only if
the replica was loaded after its step instant, which the loop avoids (see below).

Discipline loop
===============

The core half of each replica's loop samples the master in the cycle that the synchronized toggle is first
seen. That sample is two to three core periods after the marked edge, so the master at the mark is the
sample less 1.5 increments, within half an increment. The measured error is the replica time less that
estimate less the half ns of rounding, in ns with 16 fraction bits. The MAC and core clocks are unrelated,
so the sampling phase sweeps across the core period from mark to mark, and the mean of many marks resolves
the phase far below one core period.

Every mark also carries the replica's epoch at the marked edge, and the loop keeps the master's epoch of its
sample. A mark whose two epochs differ straddles a step, because the replica or the master switched between
the marked edge and the sample, and it is dropped without any effect on the loop. At most one mark in a row
can straddle a step. A second mismatching mark in a row means the replica has missed a step, and it starts an
acquisition, whose load carries the master's epoch.

The loop averages 64 marks whose generation matches its own (a window of about 3.3 us) and then applies a
correction with a new generation:

* phase: minus the window mean, slewed in the replica,
* rate: the trim is reduced by half the window mean spread over the 512 MAC cycles of the window, and
  limited to +/- 2^26 units of 2^-32 ns per cycle.

Marks taken before the replica applied the correction carry the old generation and are ignored. These gains
halve the remaining phase and rate error every window.

A mark whose error is outside +/- 1024 ns, or whose seconds differ from the master's by more than one,
starts an acquisition. The loop then sends the absolute time that the replica must take at the start of the
period 16 periods (128 MAC cycles) after the mark: the master sample less 1.5 increments plus half a ns plus
128 MAC increments. The replica loads that value at that edge, together with the master's epoch of the
sample. A load that arrives after its period has begun is dropped and its generation is applied, so the next
mark finds the error again and the loop retries. The loop also acquires after reset and after every time set.

A load is not started from a sample taken while a step is pending less than 2,048 ns
(``ALK_TM_STEP_NEAR_NS``) before ``step_at``. The load would land up to 819 ns later, possibly after the step
instant but in the old epoch. The mark is dropped and acquisition goes on with the first mark after the step.
A replica that is loaded before the step arms its held step from the loaded count and applies it itself.

``mac_time_valid`` rises within three MAC cycles of the loop's lock, which is taken when two consecutive
window means are within 0.25 ns, provided the replica has been loaded since its last reset. It falls when a window mean exceeds 1 ns, at an
acquisition, at a time set, and on a port reset.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Mark interval
     - 8 MAC cycles (51.2 ns)
   * - Window
     - 64 marks, 512 MAC cycles
   * - Phase slew
     - at most 2 ns per MAC cycle
   * - Acquisition range
     - errors of 1024 ns and more
   * - Load lead
     - 16 periods (128 MAC cycles)
   * - Lock
     - two window means within 0.25 ns
   * - Loss of lock
     - a window mean above 1 ns
   * - No load before a step
     - samples within 2,048 ns before ``step_at``

Schedule time
=============

The master keeps ``sched_now``, seconds times 10^9 plus ns, beside ``{seconds, ns}``. It adds the same whole
ns as the ns field in every cycle. The high half follows the low half one cycle later through a registered
carry, with the high half plus one held ready, so ``sched_now`` always equals the ``{seconds, ns}`` of the same
cycle. A set and a step start a new epoch, and ``sched_epoch`` counts them modulo 16.

Steps
-----

A request is taken when no step is pending, no set is in progress or in its lead, and the last step applied at
least 32 cycles before. Otherwise ``evt_step_refused`` pulses. The lead of a set runs from the cycle of
``set_valid`` through the cycle in which the set applies and ends at the first cycle whose ``sched_now`` is at
or past the set's schedule time plus the step lead. A later set starts a new lead. A taken request sets
``step_at`` to the ``sched_now`` of its cycle plus the step lead of 32,768 ns (``ALK_STEP_LEAD_NS``) and
``step_epoch`` to ``sched_epoch`` plus one. ``step_pending``, ``step_at``, ``step_offset`` and ``step_epoch``
show the step from the cycle after the request, so there is no cycle in which a step has been taken but is not
shown. A second request in that cycle is refused like any request while a step is pending. A commit in the
cycle of the request itself is taken before the step exists, exactly as a commit one cycle earlier would be,
and a commit in any later cycle sees ``step_pending`` high. The offset is split into whole seconds (rounded
down) and ns by a shift-and-subtract over its 64 bits, which ends 69 cycles after the request. A negative
offset is first negated, in two 32-bit halves.

``step_apply`` is high in the cycle whose advance takes the schedule time to ``step_at`` or beyond. At the end
of that cycle the master adds the offset to ``{seconds, ns}`` and ``sched_now`` besides the increment, so no
value at or after ``step_at`` is ever shown in the old epoch. Whether the advance of a cycle reaches
``step_at`` is worked out one cycle ahead, from the next increment, for both values of the fraction carry,
and the carry of the cycle picks the answer, because ``step_apply`` steers every register of the master.
From the next cycle ``sched_epoch`` equals
``step_epoch``, ``step_pending`` is low and ``evt_step_applied`` pulses. Steps of any size and either sign are
applied this way, 1 ns to whole seconds. The jump is exact because the sums it needs (the ns with up to two
wraps, the seconds and the high half for every carry) are formed in the cycles before it.

The register block sends no set while a step is pending or in the cycle of its request, so at the ports of
the switch a pending step always applies. A set that reaches the unit while a step is pending anyway drops
the step. The set then takes ``step_epoch`` plus one, so every epoch number is used once.

The replicas apply the same step on their own, as described under Steps in the replicas.

What a set does to schedules
----------------------------

A set changes the master at once, without a lead, and starts a new epoch. Every schedule engine sees an epoch
that no step announced and places itself again from the calculator at the time it first sees the new epoch,
so the gate and window states around a set are not guaranteed. Replicas acquire again after a set, and a
step that the set dropped is cancelled in every replica.

``set_busy`` is high from the cycle after ``set_valid`` through the conversion, the apply and the set's lead,
the same span in which a step request is refused. The register block refuses a commit and another set while
it is high, and refuses a set during a commit's lead, so the calculator never has the work of a set and of a
commit, or of two sets, in one lead. The unit still ignores a ``set_valid`` that arrives during a conversion.

Cycle-start calculator
======================

The calculator answers, for base B, cycle T and time t, whether t is before B, and the start of the cycle in
progress at t: B if t is before B, else B plus the largest multiple of T not above t minus B. It computes
t minus B over two cycles and then only the remainder of that difference by T, two bits per cycle from the top
(radix 4, comparing against T, 2T and 3T), and gives t minus the remainder. Each of the three trial
subtractions is split at bit 17, with the upper half formed for both borrows of the lower one. A round-robin
arbiter over the N+2 clients takes one request at a time. A request is answered 36 cycles after the cycle in
which the client sees ``calc_req_ready``, within ``ALK_CALC_LATENCY`` (40).

A client waits at most for one request of every other client, 18 times 37 cycles (1.25 us) at 16 ports,
counting the cycle in which each is taken. The
worst queue, every client at once while the stream gate engine asks for all 256 gates, is (256 + 16 + 1)
requests of at most 40 cycles, 20.5 us, which is below the step lead and the commit lead of 32,768 ns, so
every engine knows its position after a step or a commit before it is needed. Two such queues in turn would
not fit in one lead, so the register block refuses a step request during a commit's lead and a commit while
a step is pending. A set makes every engine ask again, so the master refuses a step request during a set's
lead in the same way.

Time stamp queues
=================

Each port has an rx queue and a tx queue of 16 records. Rx records arrive in the core domain. Tx records
arrive in the port's MAC domain, cross through an asynchronous FIFO of four entries and enter the tx queue
in the first core cycle they are visible. A record that arrives while its queue holds 16 entries is dropped
and pulses the queue's ``ts_overflow`` bit, also in a cycle in which a read frees an entry.

A read (``ts_rd_req`` for one cycle with ``ts_rd_port`` and ``ts_rd_dir``) takes the oldest record of the
queue. In the next cycle ``ts_rd_valid`` is high and ``ts_rd_data`` holds:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 99:0
     - The record (``ALK_TSREC_TIME``, ``ALK_TSREC_MSGTYPE``, ``ALK_TSREC_SEQID``), 0 when empty.
   * - 126:100
     - 0.
   * - 127
     - 1 if a record was read, 0 if the queue was empty or the port does not exist.

A read and a write of the same queue in one cycle are both carried out.

Resets
======

``rst_core`` clears the master to zero, the time stamp queues and every loop. ``port_rst_mac`` and
``port_rst_core`` of port ``p`` clear its replica, both halves of its crossings (marks, corrections, steps and
tx records) and its loop, so the replica acquires again. After ``mac_rst`` the core half takes every tx
record written before the reset into its queue before it enters reset. The queues and the other ports are untouched. In the
first MAC cycle after the reset ``mac_time_valid`` is low. When the reset ends, the core sends the pending
step again, if any, so a replica that is loaded before the step instant applies the step itself, and one that
is loaded after it takes the new epoch from its load.

Timing
======

Every core stage holds at most one carry chain of 34 bits, a 24-bit increment beside a 9-bit add, or a
48-bit increment split in two 24-bit halves with a registered carry. The master ns wrap is found from a
block compare instead of a subtraction (see Master clock), and ``step_apply`` comes from registers and the
fraction carry. Each loop holds its own copies of the quasi-static terms (the core and MAC increments and the
detection offset) and adds the offset in stage 2. The copies hold their value in the loop's own mark
detection cycles, so the copies of two loops are never the same register and synthesis cannot merge them
into one register that would reach every port. ``step_at`` is formed in the request cycle from a 32-bit add
of the low half, with the high half plus one formed beside it. The replica add, a 64-bit add with a wrap at
10^9, runs in the 6.4 ns MAC cycle. The shadow count has the same depth. The cycle that adds the offset to the
shadow adds its ns with two wrap candidates and registers the wrap count, and the seconds of the offset are
added in the next cycle, so no MAC cycle holds more than three chained adds.

Verification
============

The testbench ``dv/time/tb_time.sv`` runs three ports, the first two MAC clocks at +100 and -100 ppm and the
third at a random offset, with the core clock off by up to 40 ppm and every clock at a random phase. A model
in the testbench advances the master by the same increments and compares ``time_now`` and ``pps`` in every
core cycle. At every MAC edge the replica, read to its fraction, is compared with the model master
interpolated to that instant.

.. list-table::
   :header-rows: 1

   * - Case
     - Check
     - Result (seed 1)
   * - Lock from reset
     - all replicas valid
     - 14.1 us
   * - Steady state, 30,000 core cycles
     - replica error at most 1 ns
     - 0.078 ns worst
   * - ``cfg_incr`` +200 ppm, then -200 ppm
     - replica error at most 1 ns
     - 0.065 ns worst
   * - Set by seconds, re-acquire
     - valid falls, relocks, error at most 1 ns
     - 10.8 us, 0.051 ns
   * - MAC reset of one port
     - that replica only falls and relocks, error at most 1 ns
     - 17.3 us, 0.045 ns
   * - Time stamp queues
     - order, overflow on the 17th record, empty read
     - 35 reads checked
   * - PPS and seconds carry
     - match the model every cycle
     - passed
   * - Schedule time and epoch
     - ``sched_now`` equals seconds times 10^9 plus ns of the model every cycle
     - passed
   * - Eight steps of 1 ns to 2 s, both signs, and a request while each is pending
     - the master jumps in exactly the model's cycle, ``step_pending``, ``step_at`` and ``step_epoch`` as the
       model in every cycle, eight applied and eight refused, replicas stay valid and take the epoch
     - passed
   * - Replica schedule time
     - ``mac_sched_ns`` equals the replica's seconds times 10^9 plus ns
     - passed

Over seeds 1 to 9 the worst replica error was 0.101 ns and the output (whole ns) error stayed below 0.6 ns.
That figure was measured before the schedule time was added. ``time_replica`` and ``time_replica_seed2``
ran after it.

Step tests
----------

``time_step`` (seeds 1, 2 and 3, so three sets of MAC clock phases and a different third port) runs the same
testbench with ``+test=steps``. Once the lead of the initial set has ended, it applies steps of +1, -1,
+1,000, -1,000, +10^6, -10^6, +2*10^9 and -2*10^9 ns with the master rate at +200 ppm and again at -200 ppm,
each requested at a random cycle with a second request in the cycle after it. It then places six steps of -1
ns so that the cycle in which some replica adds the offset is the one in which its ns pass a second, where the
ns wrap twice, with a positioning step before each. In every MAC cycle of every valid replica the testbench
compares ``mac_sched_ns``, ``mac_time`` and the internal replica time with the ideal line of the epoch the
replica shows. The ideal is discontinuous at the step, so the epoch shown is accepted when the ideal old time
at that edge lies from 1.5 ns before to 0.5 ns after ``step_at`` (half a ns of rounding and the 1 ns budget).
It also records time stamps from MAC edges within 20 ns of every step instant into the rx and tx queues and
checks them when they are read back.

.. list-table::
   :header-rows: 1

   * - Check
     - Bound
     - Seed 1
     - Seed 2
     - Seed 3
   * - ``mac_sched_ns`` and ``mac_time`` against the ideal, every MAC cycle before and after each step
     - 1 ns
     - 0.609 ns
     - 0.671 ns
     - 0.764 ns
   * - Replica time with its fraction against the ideal
     - 1 ns
     - 0.118 ns
     - 0.286 ns
     - 0.336 ns
   * - Time stamps read back from both queues
     - 1.875 ns
     - 0.530 ns
     - 0.536 ns
     - 0.528 ns
   * - Offset cycles with a double ns wrap
     - at least one
     - 9
     - 11
     - 13
   * - Marks dropped as straddling a step, per port
     - none needed
     - 2, 2, 3
     - 1, 1, 1
     - 1, 1, 2

Every seed also passed these checks, each in every case:

* the switch cycle is exact: the last old ``mac_sched_ns`` is below ``step_at``, and the first new one less
  the offset is at or above it,
* every port switches once per step, and ``mac_epoch`` equals ``sched_epoch`` after it,
* ``mac_step_pending`` is high from 1 us after the request until the switch, with ``mac_step_at`` equal to
  ``step_at``, and low from the switch on,
* no replica loses ``mac_time_valid`` or is loaded during the 28 steps (no acquisition),
* 28 steps are applied, and the request in the cycle after each one and a request while it is pending are
  refused,
* port 2 is reset 1 us after a request, locks again 14 to 21 us before the step instant and applies the step
  itself,
* port 2 is reset 31.5 us after a request, its loads are held back 23 times close before the step, and it is
  valid again with the new epoch 7.4 us after the step instant, within 1 ns of the ideal.

The worst errors of seeds 2 and 3 fall on port 2 in the two steps during which it was reset, right after it
locks again. The bound
checkers also assert, in every MAC cycle, that a valid replica changes epoch only by its own step with the
offset, that it never shows ``step_at`` or later in the old epoch, that ``mac_sched_ns`` equals its seconds
times 10^9 plus ns, and that the loop takes no straddling mark and starts no load close before a step. In the
core they assert that ``step_apply``, decided a cycle ahead, equals the direct test of whether the cycle's
advance reaches ``step_at``.

``time_set_step`` sets the time and requests steps in the cycle of the set, while it is converted, in the
cycle it applies, 40 cycles after it and at six random points of its lead, then in every cycle from 10 ns
before the end of the lead until one is taken. The testbench model of the master refuses every request up to
the end of the lead and the first one at or past it is taken, at most 2 ns after the end. Before the set lead
existed, the request 40 cycles after the set was taken and the one in the cycle of the apply was dropped
without a refusal, and the test failed.

The same test checks ``set_busy`` in the cycle after ``set_valid``, while the set is converted, at the six
random points of the lead, and low once the step after the lead has been taken.

The master's set model applies a set 62 cycles after ``set_valid``, because the conversion to schedule time
was added. Before, it applied in the next cycle.

``time_calc`` drives the calculator alone with 18 clients. Ten corner requests (now at the base, one before
it, exactly and just under a multiple of the cycle after it, a 1 s difference with a 32 ns cycle, cycles of
4 s and of 2^32 - 1 ns, the largest differences) and 200 rounds in which every client asks at once with random
operands are compared with a plain 64-bit division. Every answer was exact, the longest service took
36 cycles and the longest wait with all 18 clients asking was 668 cycles (1.25 us).
