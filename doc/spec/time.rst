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
   * - ``mac_time``, ``mac_time_valid``
     - out
     - N*80, N
     - MAC p
     - Replica ``{seconds, ns}`` and its lock flag.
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
nanosecond add never waits for the fraction add. Seconds plus one is kept ready in two 24-bit halves with
a registered carry, which is settled two cycles after any change of the seconds. A second wrap within two
cycles of another change cannot occur, because the increment is far below a second and a set loads the
prepared value together with the time.

``cfg_incr`` is registered before use, so a new value applies to the add at the second core edge after it
changes. A rate adjustment of plus or minus 200 ppm is a change of ``cfg_incr`` (1.875 ns times 1 +/- 2e-4).

``set_valid`` loads ``set_value`` whole. ``time_now`` shows the set value in the cycle after
``set_valid`` and counts on from there. The nanosecond field of ``set_value`` must be below 10^9.

``pps`` is high while the master's nanoseconds are below 500,000,000. It is registered from the master, so it
follows ``time_now`` by one core cycle.

MAC increment
=============

A replica adds the MAC period in master time, ``cfg_incr`` times 6.4/1.875 = 256/75. The product is formed
without a divider: ``cfg_incr`` is multiplied by the constant round(256/75 * 2^28) one byte per cycle,
lowest byte first, in a two-stage pipeline. A new result is ready every five cycles and is used by every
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

Discipline loop
===============

The core half of each replica's loop samples the master in the cycle that the synchronized toggle is first
seen. That sample is two to three core periods after the marked edge, so the master at the mark is the
sample less 1.5 increments, within half an increment. The measured error is the replica time less that
estimate less the half ns of rounding, in ns with 16 fraction bits. The MAC and core clocks are unrelated,
so the sampling phase sweeps across the core period from mark to mark, and the mean of many marks resolves
the phase far below one core period.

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
128 MAC increments. The replica loads that value at that edge. A load that arrives after its period has
begun is dropped and its generation is applied, so the next mark finds the error again and the loop
retries. The loop also acquires after reset and after every time set.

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
``port_rst_core`` of port ``p`` clear its replica, both halves of its crossings (marks, corrections and tx
records) and its loop, so the replica acquires again. The queues and the other ports are untouched.

Timing
======

Each core stage holds at most one add of up to 34 bits, a 33-bit compare and subtract, or a 48-bit
increment: the master fraction and ns adds run side by side, the seconds plus one is split in halves, and
the loop's error and load value take four stages. The replica add, a 64-bit add with a wrap at 10^9, runs
in the 6.4 ns MAC cycle.

Not built
=========

* Timed steps: a step written by software taking effect at an absolute time one step lead (about 32 us)
  later in the master, every replica and every schedule engine together, with time epochs, marks that
  straddle a step discarded, and launchers applying only events of their replica's epoch. A set is applied
  at once and the replicas acquire again.
* The cycle-start calculator, a sequential divider shared by the schedule engines, for configuration
  change times and each engine's position after a step.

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
     - 17.3 us
   * - Steady state, 30,000 core cycles
     - replica error at most 1 ns
     - 0.058 ns worst
   * - ``cfg_incr`` +200 ppm, then -200 ppm
     - replica error at most 1 ns
     - 0.059 ns worst
   * - Set by seconds, re-acquire
     - valid falls, relocks, error at most 1 ns
     - 17.2 us, 0.053 ns
   * - MAC reset of one port
     - that replica only falls and relocks
     - passed
   * - Time stamp queues
     - order, overflow on the 17th record, empty read
     - 35 reads checked
   * - PPS and seconds carry
     - match the model every cycle
     - passed

Over seeds 1 to 9 the worst replica error was 0.101 ns and the output (whole ns) error stayed below 0.6 ns.
