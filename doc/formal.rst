==============
Formal proofs
==============

The formal proofs check, on small builds, the properties that random simulation is least likely to break:
one-to-one crossbar matching, the window of every slot, grants only to requesting queues, the first-cell
lock, the crossbar data path, output buffer space accounting, FIFO order, the port reset protocol and the
gate invariant of transmission selection. They run under SymbiYosys with the Yosys ``read_slang`` front
end. ``make formal`` runs every proof in ``build/formal`` and prints one line per proof,
``PASS formal/<name>`` or ``FAIL formal/<name> (<reason>)``, and exits non-zero if any proof failed.

Each proof has a wrapper in ``dv/formal`` that instantiates the unit, constrains its inputs to what the
neighbouring units promise and states the properties as immediate assertions, the only form the proof flow
reads. The same properties are written as concurrent assertions for the simulator, either in the unit's bound
checker under ``dv/checkers`` or, where the checker lacked them, in a bound module under ``dv/formal``
(``alk_sched_props.sv``, ``alk_obuf_props.sv``, ``alk_lib_props.sv``, ``alk_tsel_gate_props.sv``,
``alk_ibuf_voq_props.sv``). The rule that a window reserves every input and every output at most once is
written once, in the small module ``alk_resv_map_chk`` under ``dv/checkers``, which both scheduler checkers
and the ``sched``, ``resv_walk`` and ``resv_fabric`` wrappers instantiate.
Lemmas that only strengthen an induction (pointer distance, the tracked FIFO entry in memory, the room kept
after a ready) stay in the wrappers. Every wrapper except ``resv_walk`` starts in reset and leaves reset
free afterwards, so a reset in any later cycle is covered as well. Cover statements in every wrapper show
that the interesting states are reachable within the bound.

Invariants of the switch
========================

Three invariants carry the correctness of the fabric. The table lists, for each, its proofs on the 4-port
build and the bound checkers that assert it as concurrent SVA in every top-level test, through
``dv/checkers.f``.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Invariant
     - Proofs
     - Simulation
   * - Every crossbar matching is one-to-one, and every reserved pair is connected throughout its window.
     - ``resv_walk``, ``sched``, ``xbar``, and ``resv_fabric`` with all of them together (outside
       ``make formal``, its cover statements not all reached, see Results)
     - ``alk_sched_walk_chk`` (window of every slot), ``alk_sched_chk`` (one-to-one grants and selects,
       reserved pairs connected, select follows grant), ``alk_xbar_chk``
   * - Every admitted frame leaves exactly once, in order within each input, output and class.
     - not proved (see Not proved), ``ibuf_voq`` for one VOQ not yet decided
     - scoreboards of the unit and top-level testbenches, ``alk_ibuf_voq_props`` (order and whole frames
       of every VOQ)
   * - No frame of a closed class starts, and no frame starts that cannot finish before its gate closes,
       unless it is preemptable and held.
     - ``tsel_gate``, and ``tsel_step`` with steps, epochs and configuration changes (not yet decided)
     - ``alk_tsel_gate_props``

The first invariant is proved in three parts whose interfaces meet exactly. ``resv_walk`` shows that in
every slot the window registers of the matcher hold the window in force at the schedule time of the slot's
first beat at the crossbar, and that they reserve every input and output at most once. ``sched`` leaves the
window registers free apart from that one-to-one rule, and shows that every reserved pair whose input has
an eligible cell of the window's class set is granted in its slot, that grants and crossbar selects are
one-to-one, and that each output's select holds the granted input for the eight cycles of the slot.
``xbar`` shows that each output then carries the selected input. Every slot whose first beat falls in a
window therefore connects that window's pairs, which is the invariant per slot as the scheduler
specification states it. ``sched`` and ``xbar`` are full proofs, so the chain is bounded only by
``resv_walk``, at 66 cycles from reset.

``resv_fabric`` checks the same invariant on the table, walker, matcher and crossbar connected as in
``alk_sched``, with nothing assumed at the window registers. It takes the environment of ``resv_walk``
(that wrapper is instantiated whole, with its own assumptions and assertions) and leaves the eligibility
and cell inputs free. Its reference is the window in force that the wrapper computes from the table
writes, not the walker's registers. It asserts that grants and crossbar selects are one-to-one, that the
walker and the matcher agree on the slot phase, and that every pair of that window whose input has a
corrected eligible cell of the window's class set is granted at the highest such class in its slot, is
selected for the eight cycles of the slot, and is carried through the crossbar one cycle later. It runs
under ``make formal-long``, which is not part of ``make ci``, because its depth is that of the walker proof
plus a slot of matching and crossing.

The top-level tests assert the same chain link by link as concurrent SVA: ``a_window_in_force`` and
``a_window_one_to_one`` of ``alk_sched_walk_chk``, ``a_grant_one_to_one``, ``a_sel_one_to_one``,
``a_resv_connected``, ``a_sel_follows_grant`` and ``a_sel_held`` of ``alk_sched_chk``, and the follow
assertions of ``alk_xbar_chk``. In ``alk_sched`` the walker takes its slot phase from the matcher's port, so
the phase agreement needs no assertion there.

Formal parameter set
--------------------

The proofs use the product RTL with these sizes. Each is a parameter whose default is the product's value,
except the event window of transmission selection.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - Parameter
     - Product
     - Proof
     - Reason
   * - ``NUM_PORTS``
     - 16
     - 4
     - The 4-port build.
   * - ``WINDOWS`` of ``alk_sched_table`` (``resv_walk``, ``resv_fabric``)
     - 1,024
     - 2
     - Two windows show a change of window within a cycle, a late start that skips a window, a list cut
       short by the cycle time and the last window held to the cycle end.
   * - ``FIFO_ADDR_W`` of ``alk_sched_walk`` (``resv_walk``, ``resv_fabric``)
     - 3 (8 records)
     - 1 (2 records)
     - The walker keeps its record FIFO full with the 10,240 ns lookahead, so two records show the full
       FIFO as well as eight.
   * - ``DESCS`` and ``CELL_W`` of ``alk_ibuf_voq`` (``ibuf_voq``)
     - 2,048 and 10
     - 8 and 4
     - Eight descriptors hold two frames in the watched VOQ and others beside it. The cell numbers are
       only carried.
   * - ``NUM_CELLS`` of ``alk_obuf_queue`` (mutant M12)
     - 512
     - 64
     - The smallest size whose count width holds a maximum frame of 32 cells.
   * - Events in the gate window of ``alk_tsel_gate`` (``tsel_step``)
     - 17
     - 6
     - An assumption on the event stream, since the window depth is not a parameter of the unit.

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
       that output by at least 21 cycles (the lock), every reserved pair of the window registers whose
       input has a corrected eligible cell in the window's class set is granted at the highest such class,
       the crossbar select of every output equals the grant of the previous slot and changes only at slot
       phase 7.
     - Full proof. k-induction of length 4 with the lemmas below, base case checked to depth 4 by
       bounded model checking.
   * - ``resv_walk``
     - ``alk_sched_table`` and ``alk_sched_walk``, 4 ports, 2 windows, 2 records
     - At every sample the window registers (``resv_valid``, ``resv_classes``, ``resv_map``) equal the
       window in force at the schedule time of the slot's first beat at the crossbar, 15 cycles later
       (``a_window_in_force``), the window reserves every input and output at most once
       (``a_map_one_to_one``), and every table command is answered OK or REFUSED by the table rules
       (``a_table_status``).
     - Bounded, 66 cycles from reset.
   * - ``resv_fabric``
     - ``alk_sched_table``, ``alk_sched_walk``, ``alk_sched_match`` and ``alk_xbar``, 4 ports, 2 windows,
       2 records
     - The properties of ``resv_walk``, the slot phase of the walker equal to the matcher's, grants and
       crossbar selects one-to-one, and every pair of the window in force whose input has a corrected
       eligible cell in the window's class set granted at the highest such class in its slot
       (``a_resv_granted``), selected by its output for the slot's eight cycles (``a_resv_selected``) and
       carried through the crossbar (``a_resv_carried``).
     - Bounded, 72 cycles from reset. Outside ``make formal``.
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
     - Full proof by property directed reachability in each direction.
   * - ``tsel_step``
     - As ``tsel_gate``, with a step, two epochs and configuration changes, and at most six events in the
       window
     - The properties of ``tsel_gate`` and its task ``model``, with the event in force taken within the
       replica's epoch.
     - Bounded, 26 cycles from reset for the invariant, 20 for the gate states.
   * - ``port_reset``
     - ``alk_port_reset``
     - Each half is in reset while its own input is, the core half follows a MAC reset within 24 core
       cycles and, after a MAC reset alone, not before 16 cycles of drain, the core half is released only
       with both inputs low, the MAC half only with the MAC reset low and after the core half unless a core
       reset took part, and both halves overlap in reset for at least 2 cycles of each clock before either
       is released. The core half is released no earlier than its third edge after the MAC half has been
       in reset with it for 3 MAC edges without a break.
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

Lemmas of the scheduler proof
-----------------------------

The induction of ``sched`` closes at length 4 because the wrapper asserts the lemmas below in every
cycle after the first. Each ties the wrapper's own record of a slot to the matcher's registers, so that a
state reached only after many slots is still seen to be consistent within one. The base case checks
them from reset like every property, so they hold in every reachable state. Without them the induction
needed a length of 27.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Lemma
     - Statement
   * - ``l_first``
     - In the first cycle after the start, the slot phase is 0 and no input is matched.
   * - ``l_match``
     - A matched input names a port of the build whose output is matched back to it at the same class,
       and a matched output names a port of the build whose input is matched to it.
   * - ``l_grant``
     - A registered grant is seen only at phases 2, 4 and 6, comes from an unmatched output, is one-hot
       at its index, and names an unmatched input whose request at the granted class was sampled.
   * - ``l_prev``
     - At phase 0 the last grant recorded by the wrapper equals the match registers, and at phase 7 the
       grants equal the matched inputs.
   * - ``l_stage``
     - The grant map recorded at phase 7 is one-to-one and names ports of the build, and the select stage
       holds it in every other phase.
   * - ``l_request``
     - The sampled first flags of the watched output equal the matcher's, every sampled request of it is a
       corrected request, no first cell requests while the output was locked at the sample, and every
       input matched to it had a corrected request at its class.
   * - ``l_lock``
     - The watched output's lock counter and the cycles since its last first cell agree with the slot
       phase (lock 2 only at phase 0 one cycle after the grant, lock 1 for the next eight cycles, lock 0
       at least 17 cycles after it at phase 0), and an input matched to it with a first cell outside the
       reservation was sampled unlocked.
   * - ``l_resv``
     - A reserved pair that must be granted is matched from phase 1 on, at its class.

Equivalent mutants
------------------

``make formal`` also proves the four rows of the mutant table that survive their tests
(``formal/mutant-M07``, ``formal/mutant-M12``, ``formal/mutant-M15`` and ``formal/mutant-M32``). Each is a
miter of the product module against a mutated copy made in the build folder, described with the table in
``dv/mutants/README.rst``.

Run time
--------

``make formal`` runs every task of every proof as a job of its own, as many at a time as it has cores
(``FORMAL_JOBS``, by default all that ``nproc`` reports). Under ``make ci`` the tasks share one job budget
with the tests and mutants instead. The proofs listed in ``FORMAL_FIRST`` start first, because their tasks
are the longest and each runs on one core. A task that reaches its time limit fails.

Each task writes its processor time, the user and system time of SymbiYosys and of every solver that it
waited for, to ``build/formal/<proof>_<task>.cpu``, and the summary line of the proof shows it after the
wall time. A task stopped at its time limit records too little, because its solver is not waited for.

The aim is about 900 s of processor time for the whole of ``make formal``, and no task longer than
15 minutes of wall time, so that CI stays within its share of 6,000 s and finishes in 30 minutes on 8
cores. The last CI run of ``make formal`` used 4,021 s, so the target is not met.

The table gives the processor time of each task from the ``.cpu`` files, all taken on machines shared
with other jobs. Processor time grows with the load, by about a factor of two between a load average
of 18 and one of 28 on 8 cores for the same task. The first column is from the last CI run and from
runs with a load average between 13 and 28, except where noted. The second column was taken with a load average between 36 and
67, with each task held to one core, and only for the tasks that changed.

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - Proof
     - Before
     - After
   * - ``tsel_gate``
     - ``base`` 1,353 s (2,331 s of wall time), ``model`` 70 s, ``cover`` 83 s
     - unchanged, not run again
   * - ``resv_walk``
     - ``base`` 891 s, ``cover`` 371 s
     - unchanged, not run again
   * - ``sched``
     - ``base`` 299 s, ``step`` 277 s, ``cover`` 40 s
     - ``base`` 22 s, ``step`` 29 s, ``cover`` 50 s (induction of length 4)
   * - ``port_reset``
     - ``prove`` 17 s, ``cover`` 630 s of wall time at a load near 30
     - ``prove`` 11 s, ``cover`` 12 s at a load near 7
   * - ``async_fifo``
     - ``rx_bmc`` 78 s, ``tx_bmc`` 22 s, ``rx_cover`` 45 s
     - unchanged
   * - ``obuf_space``
     - ``base`` 30 s at a load near 18, once stopped at its limit of 420 s of wall time, ``cover`` 14 s
     - unchanged, ``base`` run again in 61 s (371 s of wall time, near its limit)
   * - ``xbar``, ``fifo``
     - ``prove`` 9 s and 2 s, ``cover`` 1 s each
     - unchanged
   * - ``mutant-M07`` to ``mutant-M32``
     - M07 145 s, M12 64 s, M15 3 s, M32 5 s at a load near 18
     - unchanged

The scheduler's three tasks now take about 100 s where they took 616 s. The other tasks took about
3,400 s of the last CI run, and ``tsel_gate`` ``base`` with the two tasks of ``resv_walk`` make up about
2,600 s of it. These three tasks unroll the design from reset, to 26 cycles for the gate and to 60 and
66 for the walker, and the solver time of each step grows with the event window and the walker's 64-bit
times. ``make formal`` therefore stays over its aim until these two proofs are restructured, for
example with an induction on the gate window and the walker contexts, or with the launcher proved
against a separately proved contract of the gate window.

Other engines and options were tried on the long tasks and were no faster:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Attempt
     - Outcome
   * - Yices and Boolector on ``tsel_gate`` ``base``
     - Yices had not finished step 18 after 5 minutes and Boolector step 16 after 10.
   * - Property directed reachability (``abc pdr``) in place of ``tsel_gate`` ``base``, for a proof
       without bound.
     - No property proved. After 356 s of processor time every assertion had timed out in its pass at
       least once and the deepest frame was 13, when it was stopped.
   * - The word-level model checker ``btormc`` (engine ``btor btormc``) on ``tsel_gate`` ``base``.
     - Bound 17 reached in 178 s of processor time, about as fast as Bitwuzla, when it was stopped.
   * - The epoch, the first-event flag and the high 38 time bits of the events driven by the wrapper
       instead of assumed in ``tsel_gate``.
     - Step 19 reached after 1,500 s of wall time with a load average near 28. No gain could be shown.
   * - ``tsel_gate`` ``base`` and ``resv_walk`` ``base`` without the check that the assumptions can be
       met at each step (``smtbmc --nopresat``).
     - No gain could be shown at a load average near 58 (step 20 of ``tsel_gate`` after 18 minutes of
       wall time, step 43 of ``resv_walk`` after 10), and the check guards against an empty proof, so
       it was kept.
   * - ``abc bmc3`` and Yices on ``resv_walk`` ``base``, Boolector on the same task.
     - ``abc bmc3`` passed frame 49 in 136 s and had not finished frame 50, the first after a window
       sample, 4 minutes later. Yices was at step 36 after 10 minutes of wall time where Bitwuzla had
       passed step 37 after 3 at the same load. Boolector reached step 50 after 10 minutes.
   * - Yices on the cover task of ``resv_walk``.
     - Step 50 undecided after 5 minutes, where Bitwuzla passes in 181 s at a load near 18.
   * - Yices and ``btormc`` on the cover task of ``port_reset``, with the two clocks free and with both
       toggled at every step.
     - None was shown to be faster than Boolector. With a load average near 45, Yices with free clocks
       was at step 79 after 4 minutes of wall time, ``btormc`` at bound 67 after 3, and Yices with fixed
       clocks reached the limit of 900 s at step 103.
   * - Property directed reachability in place of the two tasks of ``sched``.
     - Frame 17 after 5 minutes. The lemmas above closed the induction instead.

The cover tasks of ``tsel_gate`` and ``sched`` run Yices, which took 38 s and 22 s where Bitwuzla took about
16 minutes and Boolector 93 s.

The time limits of the tasks are wall time, so on a loaded machine a task can fail on time alone. In a
``make ci`` on 8 cores of a machine whose load average from other jobs stayed near 55, every task of
``sched`` reached its limit of 540 s and ``tsel_gate`` ``cover`` its limit of 1,500 s, both since raised,
while the other proofs passed (``async_fifo`` ``rx_bmc`` took 160 s of wall
time, ``obuf_space`` ``base`` 188 s). The limits are 3,600 s for ``tsel_gate`` and ``resv_walk``, 1,800 s
for ``sched`` and ``async_fifo``, 900 s for ``port_reset`` and ``ibuf_voq``, 420 s for ``obuf_space`` and 120 s
for ``xbar`` and ``fifo``. The limits above 900 s exceed the 15 minutes allowed to one task. ``tsel_gate``
``base`` needs an hour on a loaded machine, and each proof of ``async_fifo`` took about 10 minutes of wall
time with other runs on the machine.

Assumptions
===========

The scheduler proof leaves every eligibility input (``elig``, ``head_first``, ``head_last`` and
``elig_after``) free in every cycle. The properties therefore hold for any input buffer behaviour, and the
proof needs nothing from the input buffer's eligibility rules. The request property is checked against a
model of the stale-sample correction in the wrapper (``elig_after`` and ``head_last`` for the VOQ granted
in the previous slot), not against the scheduler's own sample register. One output, chosen freely by the
solver at the start, is watched for the request and lock properties, which covers every output.

The crossbar proof assumes that a valid select names a port of the build, which the scheduler proof shows.

The walker proof drives the table bus and the walker's list timer side from the wrapper. Reset is held in
the first cycle only, and the schedule time starts at a fixed value and advances by exactly 1.875 ns per
cycle, so the time of the first beat of the slot sampled in cycle S is the schedule time in cycle S + 15,
which the wrapper takes as the slot's time. The window in force at that time is computed in the wrapper
from its own copy of the two banks, written by every table write that the table rules accept.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Assumption
     - Reason
   * - The schedule time starts 64 ns below 2^32 ns.
     - Every compare in the walker is between two times, so one start stands for all. This start makes the
       low halves of the split 64-bit sums and compares wrap within the bound.
   * - One table command at a time, to the reservation table, with window index below 2 and a duration
       below 4,096 ns. Other index bits, the operation and the data are free.
     - The command bus carries one command until its answer. Windows longer than the bound add nothing
       within it.
   * - The admin bank is swapped at most once, with no command outstanding, before the first cycle.
     - The list timer swaps the banks at a configuration change, when table writes are refused.
   * - The first cycle is handed over 12 cycles after reset, after the swap, with a start up to 4,095 ns
       ahead, a cycle time of 32 to 4,095 ns, a length of 1 or 2 windows whose durations are at least
       32 ns, and a point of force inside the cycle at least 96 ns after the schedule time. Every later
       cycle follows back to back as soon as the walker is ready.
     - The list timer hands over the first cycle of a schedule at least its lookahead (10,240 ns) before
       it is in force. 96 ns covers the walker's skip of one window, its record and the pipeline to the
       window registers. The fixed cycle of the hand-over leaves its phase within the slot to the start.
   * - No step, no epoch change, no cut and no restart. The view time is the schedule time plus 10,240 ns.
     - Steps and changes of the list are the list timer's, verified with the library. The walker's step
       arithmetic is exercised in simulation by ``alk_sched_walk_chk``.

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
of reset. The port reset proof runs both clocks free and takes each reset input from a register of its own
clock, so that it changes only at an edge of that clock. The MAC side of that proof takes a core half in
reset with ``rst_core`` high as part of a core reset, because ``port_rst_core`` follows ``rst_core`` before
any core edge has sampled it.

The transmission selection proof takes the event window and the launchers of one port and leaves every
input of the MAC domain free in every cycle, except as listed below. The gate states that the invariant
is stated on are the unit's own (``gate_state``). Task ``model`` ties them to the events, so together the
invariant holds for the events themselves. One pushed event, chosen freely by the solver, is watched
with the event after it, which covers every event. D is computed in the wrapper from the length that the
status showed when the frame was fetched. The bounded tasks run Bitwuzla through ``smtbmc``, which reached these
depths where the bit-level ``abc bmc3`` stalled at step 16, Yices had not finished step 18 of ``base`` after
5 minutes and Boolector step 16 after 10. The cover task runs Yices, which reaches four of the cover statements
at the same steps as Bitwuzla in about 40 s instead of 16 minutes. Reads of the 17-entry register arrays beyond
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

The proof ``tsel_step`` runs the same units and properties with a step, two epochs and a configuration
that may change in any cycle. One event of either epoch is watched with the event of its own epoch after
it, and it is in force only while the replica is in its epoch. Its environment differs from that of
``tsel_gate`` as follows.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Assumption
     - Reason
   * - At most one step is announced, at any point up to 65,535 ns ahead and with an offset of less than
       2^19 ns either way, and only while the port is not ready and before any event at or past the step
       instant has been sent. It applies in the cycle whose advance takes the replica to the step instant
       or beyond: that cycle reads the advanced time plus the offset, the epoch moves on by one, and the
       pending step clears.
     - The replica applies a step this way. The step lead (32,768 ns) is longer than the walker's
       lookahead and than any frame, so a step is known before any frame that it can meet is decided and
       before the walker sends anything past it. Within the bound that is before the port is ready.
   * - After a reset the first event is the state in force (NOW) with a time at most 64 ns old. The
       events that follow it are in time order, at least 128 ns apart, of the replica's epoch, never of
       operation 3, and below 2^26 ns. While a step is pending they lie before the step instant.
     - The walker sends the state in force at the master's time, then the events ahead. The list's
       shortest interval is 128 ns. An event of the old epoch at or past the step instant is never sent.
   * - While a step is pending, the next epoch may follow: first its NOW, at a time no later than the
       step instant in the new time, then its events in time order, at least 128 ns apart, after the step
       instant and at least 1,500 ns ahead of the replica's time plus the offset. No event of the old
       epoch follows the next epoch's NOW, and the step applies only once that NOW has been sent.
     - The walker cuts its walk at the step instant and restarts in the new epoch with the state in force
       there, 2 us ahead of the master.
   * - Once eight cycles have passed without an event after the first, or the port is ready, every new
       event lies at least 1,500 ns ahead of the replica.
     - The walker keeps 2 us of events in flight, less the crossing, and the first events after a step
       at least 1.5 us.
   * - At most six events are held in the window at a time.
     - Proof time. The window holds 17 in the unit. Six cover the state in force, the events of the
       burst that fall due within the bound, and the next epoch's NOW with an event after it.
   * - Configuration (GUARD_SKIP, preemption and its mask, transmit enable, the hold and release
       advances) is free in every cycle. Both shapers are off.
     - The configuration bundle may arrive at any MAC cycle. Credit only delays a start, which the free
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
       grant index, the select loaded in the wrong phase. These faults were placed before the lemmas
       were added. Of them, the lock of one slot was run again against the induction of length 4, which
       fails at ``l_lock``.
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
       An induction of length 4 with lemmas on the held counts, the available registers and the pool
       size passed its base case, but its step was undecided after 7 minutes of wall time with Yices, 19
       with Bitwuzla and 7 with property directed reachability, at a load average near 45.
   * - ``fifo``
     - proved
     - Fails with the read pointer replaced by the write pointer, ``wr_ready`` tied high, ``rd_valid``
       tied high or the count raised on a push that meets a pop.
   * - ``async_fifo``
     - proved
     - The cover statements reach a read after a second reset at step 39, and a full FIFO and a tracked
       entry leaving at step 42. The bounded check that this proof replaced failed with the full compare on
       one gray bit, a binary write pointer, or the head read at the gray read pointer.
   * - ``resv_walk``
     - bounded, 66 cycles
     - The first cycle is handed over at cycle 13 and is in force 96 ns later at the earliest, so the first
       slot with a window is sampled at cycle 49. The cover statements reach a table write refused by the
       table rules at step 5, the second window of a list in force at step 50 (a late start that skipped
       the first), and the next cycle's first window at step 58. A change of window between two samples
       is possible from cycle 57 on (a first window in force at cycle 49 that ends within 15 ns), so the
       bound of 66 checks the samples of cycles 49, 57 and 65. Fails at step 50 with the
       walker's lead of 32 cycles cut to 28 (slot times 8 ns early).
   * - ``resv_fabric``
     - bounded, 72 cycles
     - The first slot with a window is sampled at cycle 49 at the earliest (see ``resv_walk``), granted at
       cycle 56, selected at cycles 63 to 70 and carried at cycles 64 to 71, so the bound of 72 follows that
       slot through the crossbar. Task ``base`` passed in 1,307 s of processor time with a load average
       near 25, before the crossbar took its own reset stage. The proof now reads that stage as well, and
       ``base`` has not been run again since. Task ``cover`` was run with a load average near 45. It
       reached the refused table write at step 5 and a window whose pairs are all lent (``c_lent``) at
       step 50, and had not reached a reserved cell carried through the crossbar (``c_resv_carried``)
       after 99 minutes of wall time and 19 minutes of solver time, when it was stopped. No slot can be
       carried before step 64, so two more runs skipped the cover checks of steps 0 to 61. With Bitwuzla
       the refused table write was reached at step 62 and nothing else after 46 minutes of wall time and
       16 of solver time, and with Yices nothing after 35 minutes and 13 of solver time. The cover
       statements of the fabric are therefore not yet shown reachable.
   * - ``tsel_gate``
     - bounded, 26 and 20 cycles
     - After a reset the port is ready at cycle 12 at the earliest (the state in force, then eight quiet
       cycles), so the first frame can start at cycle 13. The bound of 26 cycles covers the whole span
       of a 64-byte frame (12 cycles) started then, and the first 13 cycles of any longer frame. Every
       event due within the bound must come from the burst after the reset, since later events lie
       1,900 ns ahead. The cover statements reach a launch on each channel, a flush, a start whose gate
       closes within 40 ns after its span and a preemptable frame across a close that holds the MAC. All
       but the tight start are reached by step 15. A frame must fit at its fetch after a lead of 16
       cycles (5 * (C - R) > 32 * (D + 16) + 55), so a tight start waits at least 10 cycles after its
       fetch. Task ``tight`` covers it alone, checks only steps 24 and 25, and pins the inputs that it
       does not need (one 64-byte class 7 frame, express only, the state in force and one more event).
       It reaches the start at step 25, 12 cycles after the fetch, in about 60 s, and steps 22 to 24
       are unreachable with those inputs. The full cover task had not passed step 19 after 50 minutes.
       The invariant fails at step 24 with the guard band of the fit check set to zero, and the gate state check fails at step 13 with the window's lead set to
       10 ns.
   * - ``tsel_step``
     - not decided
     - Not part of ``make formal``. On a machine shared with other jobs the task ``base`` checked steps 0
       to 16 in about 5 minutes of processor time and had not decided step 17 after 10 more minutes of
       clock time, when it was stopped. The task ``model`` checked steps 0 to 17 in 36 minutes of clock
       time and was stopped in step 18. Two runs before the present environment failed on traces that
       the walker cannot send: an event of the old epoch past the step instant left in the window, which
       the window drops in the cycle of the step and so shows the old states for that cycle, and a step
       announced after a frame had started. The cover statement ``c_step_in_span`` (a step inside a
       started frame's span) has not been run.
   * - ``ibuf_voq``
     - not decided
     - Not part of ``make formal`` (see Not proved). The bounded task checked steps 0 to 32.
   * - ``port_reset``
     - proved
     - An earlier handshake let the MAC half raise a second acknowledge for one request after a local MAC
       reset, and the next episode then ended without the overlap. The proof found it with counterexamples
       of 57 to 70 steps from power-up. The acknowledge now follows the request alone and both handshake
       flops are cleared by the MAC reset, which both halves see. A later harness held its reset inputs
       through a global clock that the front end does not build, so they changed between clock edges, and
       it failed on a ``rst_core`` that changed between two core edges.

Not proved
==========

* The second invariant, that every admitted frame leaves exactly once and in order within each input,
  output and class, through the input buffer, scheduler, crossbar and output buffer together. Both buffers
  now take their sizes as parameters (``CELLS`` and ``DESCS`` of ``alk_ibuf``, ``NUM_CELLS`` of
  ``alk_obuf``, every width derived from them, the product's sizes as defaults), so the chain can be built
  small. The output buffer cannot go below 64 cells, because the count width of ``alk_obuf_space`` must
  hold a maximum frame of 32 cells. No proof of the chain was run. The first link, the VOQ lists of the
  input buffer, has the proof ``ibuf_voq``, which is not decided and is not part of ``make formal``. It
  builds ``alk_ibuf_voq`` with 4 ports, 8 descriptors and 16 cells, grants only at slot phase 7 to a VOQ
  that holds a frame, and watches one VOQ, chosen freely, and one frame of it, chosen freely at its
  enqueue. It asserts that no more frames leave the VOQ than entered it, that the watched frame leaves in
  its turn with its own descriptor, and that its cells follow its first cell up to its last with no other
  frame of the VOQ in between. The cover statements reach the second frame of the VOQ leaving in its turn
  at step 27 and a two-cell second frame ending at step 34. The bounded task (``abc bmc3``, and the same
  with Yices) checked steps 0 to 32 in a few seconds and had not decided step 33 after 3 minutes, and
  property directed reachability had not converged after 90 s, when each was stopped. The scoreboards of
  the unit and top-level testbenches check the invariant in simulation. ``alk_ibuf_voq_props`` states the
  properties of ``ibuf_voq`` as concurrent assertions for every VOQ of every input buffer, against a
  queue of the descriptors enqueued to each, and is bound in every top-level test. It fired on a copy of
  the RTL with the length of the sent descriptor changed.
* The output buffer as a whole. Cell conservation through the link RAM and the frame order of the class
  queues depend on the free list held in a 512-entry RAM that is built by a 513-cycle sweep, which the
  bounded search cannot reach. The space counters are proved alone, and the cell-count assertions of the
  unit's checker run in simulation only.
* The other library crossings (``alk_cdc_pulse``, ``alk_cdc_bundle``) and the round-robin arbiter.
* The list timer inside the walker proof. ``resv_walk`` and ``resv_fabric`` hand the walker its cycles
  from the wrapper, so configuration changes, cuts, restarts, idle cycles and steps of the reservation
  schedule are checked in simulation only, by ``alk_sched_walk_chk`` in every top-level test and in the
  walker's own testbench. The walker proof is bounded at 66 cycles, which checks three samples with a
  window, and no induction was tried.
* Transmission selection beyond 26 cycles from a port reset, so the end of a long frame's span and the
  events that the walker sends after the burst, replica drift and the shapers. No induction was tried for
  it. Steps, epochs and configuration changes are in ``tsel_step``, which is not yet decided and is not
  part of ``make formal`` (see Results). In simulation ``alk_tsel_gate_props`` asserts the same invariant
  in every MAC cycle, with the hold state after the closing event taken from the window. It is listed in
  ``dv/checkers.f``, so the top-level tests bind it (``top_gate_guard`` and ``top_reset_mac`` were run
  with it and pass), and the seventeen ``tb_egress`` tests and ``egress_walker`` also pass with it bound.
