==============
Formal proofs
==============

The formal proofs check, on small builds, the properties that random simulation is least likely to break:
one-to-one crossbar matching, grants only to requesting queues, the first-cell lock, the crossbar data path,
output buffer space accounting, FIFO order, the port reset protocol and the gate invariant of transmission
selection. They run under SymbiYosys with the Yosys ``read_slang`` front end. ``make formal`` runs every proof in ``build/formal`` and prints one line per
proof, ``PASS formal/<name>`` or ``FAIL formal/<name> (<reason>)``, and exits non-zero if any proof failed.

Each proof has a wrapper in ``dv/formal`` that instantiates the unit, constrains its inputs to what the
neighbouring units promise and states the properties as immediate assertions, the only form the proof flow
reads. The same properties are written as concurrent assertions for the simulator, either in the unit's bound
checker under ``dv/checkers`` or, where the checker lacked them, in a bound module under ``dv/formal``
(``alk_sched_props.sv``, ``alk_obuf_props.sv``, ``alk_lib_props.sv``, ``alk_tsel_gate_props.sv``).
Lemmas that only strengthen an induction (pointer distance, the tracked FIFO entry in memory, the room kept
after a ready) stay in the wrappers. Every wrapper starts in reset and leaves reset free afterwards, so a
reset in any later cycle is covered as well. Cover statements in every wrapper show that the interesting
states are reachable within the bound.

Proofs
======

.. list-table::
   :header-rows: 1
   :widths: 14 12 44 30

   * - Proof
     - Build
     - Properties
     - Method
   * - ``sched``
     - ``alk_sched``, 4 ports
     - Grants are one-to-one in outputs, crossbar selects are one-to-one in inputs, grants come only at
       slot phase 7 and name only ports of the build, every grant names a VOQ whose corrected request was
       present at the sample of its slot, a first cell to an output follows the previous first cell to
       that output by at least 21 cycles (the lock), the crossbar select of every output equals the grant of
       the previous slot and changes only at slot phase 7.
     - Full proof. k-induction of length 26, base case checked to depth 27 by bounded model checking.
   * - ``xbar``
     - ``alk_xbar``, 4 ports
     - Each output carries the selected input's valid, first, data and header one cycle later, is valid only
       when selected, and is quiet in the cycle after reset.
     - Full proof by k-induction, depth 4.
   * - ``obuf_space``
     - ``alk_obuf_space``, 512 cells
     - A first cell always finds room for its frame in its class minimum and the shared pool, the cells held
       per class equal what the sender reserved less what was released, no class exceeds its minimum in
       guaranteed cells, the shared pool is never overdrawn, the held total never exceeds 512, a release
       never takes more than the class holds, and a class whose ready was seen keeps room for a maximum
       frame until its next first cell.
     - Bounded, 12 cycles from reset.
   * - ``fifo``
     - ``alk_fifo``, 8 bits, 4 entries
     - The count follows pushes and pops and never exceeds the depth, no push when full, no pop when
       empty, and every entry leaves in push order with its data.
     - Full proof by k-induction, depth 8.
   * - ``async_fifo``
     - ``alk_async_fifo``, 8 bits, 4 entries, with ``alk_port_reset``
     - No overflow or underflow of the real occupancy, both pointers gray coded and changing by at most one
       bit per edge, no read from empty, no write to full, and every entry leaves in write order with its
       data, in both directions (write side in the MAC domain and in the core domain).
     - Bounded, 60 steps of the global clock.
   * - ``port_reset``
     - ``alk_port_reset``
     - Each half is in reset while its own input is, the core half follows a MAC reset within 4 core
       cycles, the core half is released only with both inputs low, the MAC half only with the MAC reset
       low, and both halves overlap in reset for at least 2 cycles of each clock before either is released.
     - Full proof by property directed reachability.
   * - ``tsel_gate``
     - ``alk_tsel_gate`` with ``alk_tsel_launch``, one port, MAC domain
     - No frame of a closed class starts (``a_start_open``). A started frame keeps the gate of its class
       open for D = ceil((L + 20) / 8) + 1 MAC cycles from its deciding cycle (``a_span_open``), unless it
       is on the preemptable channel with GUARD_SKIP and preemption enabled and the event that closes its
       gate leaves the MAC held (``a_span_held``), after which the rest of its span is the MAC's. Every
       launch carries the length of the frame fetched for it and a channel never holds more than two
       fetched frames. Task ``model``: in every cycle after the port is ready, the gate states equal those
       of the event in force by the launcher's rule, the last event whose time T has R + 16 >= T.
     - Bounded, 26 cycles from reset for the invariant, 20 for the gate states.

Run time
--------

``make formal`` runs every task of every proof as a job of its own, as many at a time as it has cores
(``FORMAL_JOBS``, by default all that ``nproc`` reports). Under ``make ci`` the tasks share one job budget
with the tests and mutants instead. The proofs listed in ``FORMAL_FIRST`` start first, because their tasks
are the longest and each runs on one core. A task that reaches its time limit fails.

The processor time of each task, run one at a time on a machine shared with other jobs:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Proof
     - Tasks and their processor time
   * - ``tsel_gate``
     - ``base`` 13 minutes and ``cover`` 15 minutes (side by side on two cores), ``model`` 23 s
   * - ``sched``
     - ``base`` 125 s, ``step`` 170 s, ``cover`` 93 s
   * - ``port_reset``
     - ``prove`` 3 s, ``cover`` 52 s
   * - ``async_fifo``
     - ``rx_bmc`` 30 s, ``tx_bmc`` 13 s, ``rx_cover`` 19 s
   * - ``obuf_space``
     - ``base`` 26 s, ``cover`` 7 s
   * - ``xbar``
     - ``prove`` 3 s, ``cover`` 1 s
   * - ``fifo``
     - ``prove`` 1 s, ``cover`` 1 s

All tasks together need about 40 minutes of processor time, of which ``tsel_gate`` takes about 28, so its
``base`` and ``cover`` tasks set the shortest possible time of ``make formal`` on any number of cores.

The time limits of the tasks are wall time. In a ``make ci`` on 8 cores of a machine whose load average
from other jobs stayed near 55, every task of ``sched`` reached its limit of 540 s and ``tsel_gate``
``cover`` its limit of 1,500 s, while the other proofs passed (``async_fifo`` ``rx_bmc`` took 160 s of wall
time, ``obuf_space`` ``base`` 188 s). On such a machine these two proofs fail on time alone.

Assumptions
===========

The scheduler proof leaves every eligibility input (``elig``, ``head_first``, ``head_last`` and
``elig_after``) free in every cycle. The properties therefore hold for any input buffer behaviour, and the
proof needs nothing from the input buffer's eligibility rules. The request property is checked against a
model of the stale-sample correction in the wrapper (``elig_after`` and ``head_last`` for the VOQ granted
in the previous slot), not against the scheduler's own sample register. One output, chosen freely by the
solver at the start, is watched for the request and lock properties, which covers every output.

The crossbar proof assumes that a valid select names a port of the build, which the scheduler proof shows.

The output buffer proof covers the space counters only (``alk_obuf_space``). Its environment follows the
output buffer and the scheduler:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Assumption
     - Reason
   * - Class minimums are chosen once after reset and sum to at most 512.
     - The pool size is computed from them. A change while frames are held is outside the proof.
   * - ``enable`` rises at least 4 cycles after reset and then stays high.
     - It is the end of the initialization sweep, 513 cycles after reset in the unit.
   * - A reservation is at most 32 cells.
     - A frame is at most 2,000 bytes.
   * - A reservation of class c comes only after ``ready[c]`` was seen high, without a forced ready, in a
       cycle at least 2 cycles after the previous reservation.
     - The first-cell lock holds every first cell to an output until the scheduler's sample reflects the
       previous one, which the output buffer shows in ``ready`` within 3 cycles.
   * - A reservation never falls in the cycle of a release or in the cycle after it.
     - Reservations and releases fall on different slot phases in the output buffer, and a release reaches
       the counters one cycle late.
   * - A release of class c never exceeds the cells reserved for class c and not yet released.
     - Only frames that reserved their cells are released.

The FIFO proofs leave data, valid and ready free. The asynchronous FIFO proof runs both clocks free, each
input changing only at an edge of its own clock. Its two halves are reset by an ``alk_port_reset`` instance
as in every port crossing, both reset inputs are held for the first 4 edges of each clock, and either can
pulse at any time after. Checks start once both halves have first left reset and hold while both are out
of reset. The port reset proof runs both clocks free with the same rule for its inputs.

The transmission selection proof takes the event window and the launchers of one port and leaves every
input of the MAC domain free in every cycle, except as listed below. The gate states that the invariant
is stated on are the unit's own (``gate_state``). Task ``model`` ties them to the events, so together the
invariant holds for the events themselves. One pushed event, chosen freely by the solver, is watched
with the event after it, which covers every event. D is computed in the wrapper from the length that the
status showed when the frame was fetched. The solver is Bitwuzla through ``smtbmc``, which reached these
depths where the bit-level ``abc bmc3`` stalled at step 16. Reads of the 17-entry register arrays beyond
their end, which the units never make, read as zero.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Assumption
     - Reason
   * - The replica advances 6, 7, 6, 7, 6 ns in turn from a free phase, starting at 2^20 ns.
     - It is 6.4 ns per cycle in whole ns. Every comparison in the units is between two times, so one
       start stands for all, and the guard band covers drift below 0.4 ns per frame, which the proof
       leaves out.
   * - After a reset the first event is the state in force (NOW) with a time at most 64 ns old. The
       events that follow it are in time order, at least 128 ns apart, of the replica's epoch, never of
       operation 3, and below 2^26 ns.
     - The walker sends the state in force at the master's time, then the events ahead. The list's
       shortest interval is 128 ns. Steps and epochs are outside the proof.
   * - Once eight cycles have passed without an event after the first, or the port is ready, every new
       event lies at least 1,900 ns ahead of the replica.
     - The walker keeps 2 us of events in flight, less the crossing. Readiness waits for the same eight
       quiet cycles.
   * - A class that shows a frame in the status shows a length of 64 to 2,000 bytes.
     - Frame sizes of the switch.
   * - Configuration (GUARD_SKIP, preemption and its mask, transmit enable, the hold and release
       advances) is chosen once after reset. Both shapers are off.
     - A frame's checks use the values of its deciding cycle. Credit only delays a start, which the free
       channel inputs (``chan_busy``, ``chan_frame_done``, ``chan_head_ready``) already do.

Results
=======

.. list-table::
   :header-rows: 1
   :widths: 16 14 70

   * - Proof
     - Result
     - Note
   * - ``sched``
     - proved
     - Every property fails on a copy of the RTL with one deliberate change: correction dropped, lock of
       one slot, matched inputs or outputs offered again to later iterations, grants at phase 6, a wrong
       grant index, the select loaded in the wrong phase.
   * - ``xbar``
     - proved
     - Fails with the select ignored, data taken from input 0, first taken without valid, or valid left
       out of reset.
   * - ``obuf_space``
     - bounded, 12 cycles
     - The induction did not close within the time tried, so the result holds only to the bound, which
       allows two or three reservations after the earliest one (cycle 7). Free class minimums make a
       reservation that exactly fills the room reachable at cycle 9. Fails with every release taken from the
       shared pool, or with ready raised at 16 free cells.
   * - ``fifo``
     - proved
     - Fails with the read pointer replaced by the write pointer, ``wr_ready`` tied high, ``rd_valid``
       tied high or the count raised on a push that meets a pop.
   * - ``async_fifo``
     - bounded, 60 steps
     - With the port reset handshake as it is now, the cover statements reach a full FIFO at step 48, a
       read after a second reset at step 49 and a tracked entry leaving at step 53, so the bound covers
       them with a margin of 7 steps. Fails with the full compare on one gray bit, a binary
       write pointer, or the head read at the gray read pointer.
   * - ``tsel_gate``
     - bounded, 26 and 20 cycles
     - After a reset the port is ready at cycle 12 at the earliest (the state in force, then eight quiet
       cycles), so the first frame can start at cycle 13. The bound of 26 cycles covers the whole span
       of a 64-byte frame (12 cycles) started then, and the first 13 cycles of any longer frame. Every
       event due within the bound must come from the burst after the reset, since later events lie
       1,900 ns ahead. The cover statements reach a launch on each channel, a flush, a start whose gate
       closes within 40 ns after its span and a preemptable frame across a close that holds the MAC, all
       by step 15. The invariant fails at step 24 with the guard band of
       the fit check set to zero, and the gate state check fails at step 13 with the window's lead set to
       10 ns.
   * - ``port_reset``
     - proved
     - An earlier handshake let the MAC half raise a second acknowledge for one request after a local MAC
       reset, and the next episode then ended without the overlap. The proof found it with counterexamples
       of 57 to 70 steps from power-up. The acknowledge now follows the request alone and both handshake
       flops are cleared by the MAC reset, which both halves see.

Not proved
==========

* The output buffer as a whole. Cell conservation through the link RAM and the frame order of the class
  queues depend on the free list held in a 512-entry RAM that is built by a 513-cycle sweep, which the
  bounded search cannot reach. The space counters are proved alone, and the cell-count assertions of the
  unit's checker run in simulation only.
* The input buffer. Its free list, reference counts and 1,024 cells have no reduced-size parameter.
* The other library crossings (``alk_cdc_pulse``, ``alk_cdc_bundle``) and the round-robin arbiter.
* The reservation table, which the scheduler does not yet contain.
* Transmission selection beyond 26 cycles from a port reset, so the end of a long frame's span and the
  events that the walker sends after the burst. Steps and epochs, configuration changes while frames
  are in flight, replica drift and the shapers are left out of the proof. No induction was tried for
  it. In simulation ``alk_tsel_gate_props`` asserts the same invariant in every MAC cycle, with the
  hold state after the closing event taken from the window. It is listed in ``dv/checkers.f``, so the
  top-level tests bind it (``top_gate_guard`` and ``top_reset_mac`` were run with it and pass), and
  the seventeen ``tb_egress`` tests and ``egress_walker`` also pass with it bound.
