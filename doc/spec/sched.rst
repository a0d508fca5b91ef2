=====================
Scheduler (alk_sched)
=====================

The scheduler connects inputs to outputs of the cell crossbar once per slot. A slot is eight core cycles,
the time one 64-byte cell takes to cross. In every slot the scheduler samples the eligibility of all
virtual output queues (VOQs), connects the reserved pairs of the window in force, runs three iterations of
iSLIP with eight priority levels over the ports that are left, grants at most one cell to each input and
each output, and configures the crossbar for the slot in which the granted cells cross. It also drives
``slot_phase``, which every fabric unit follows.

The unit has four parts: the list timer (``alk_list_timer``, described with the library), which runs the
802.1Qbv cycle timer and list config machines and hands over one cycle at a time; the reservation table
(``alk_sched_table``), two banks of 1,024 windows with the table access; the walker (``alk_sched_walk``),
which turns each cycle into timed window records and picks the window of every slot; and the matcher
(``alk_sched_match``), which pre-matches and runs iSLIP.

Ports
=====

``N`` is ``NUM_PORTS``. The three eligibility vectors and ``head_first`` hold input ``i``, output ``o``
and class ``c`` at bit ``(i*N + o)*8 + c``. Port indices are ``ALK_PORT_W`` (4) bits wide and classes
``ALK_CLASS_W`` (3) bits wide, packed per port.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Core clock.
   * - ``rst``
     - in
     - 1
     - Synchronous reset, active high.
   * - ``slot_phase``
     - out
     - 3
     - Cycle within the slot, 0 in the first cycle after reset, then counting 0 to 7.
   * - ``elig``
     - in
     - N*N*8
     - The VOQ holds a cell that it may send now.
   * - ``head_first``
     - in
     - N*N*8
     - The head cell of the VOQ starts a frame.
   * - ``head_last``
     - in
     - N*N*8
     - The head cell of the VOQ ends its frame.
   * - ``elig_after``
     - in
     - N*N*8
     - The VOQ would still be eligible once its head cell is gone.
   * - ``grant_valid``
     - out
     - N
     - Input ``i`` is granted. A one-cycle pulse at phase 7.
   * - ``grant_out``
     - out
     - N*4
     - Output of the granted VOQ, valid with ``grant_valid``.
   * - ``grant_class``
     - out
     - N*3
     - Class of the granted VOQ, valid with ``grant_valid``.
   * - ``xbar_sel_valid``
     - out
     - N
     - Output ``o`` takes a cell in this cycle.
   * - ``xbar_sel_in``
     - out
     - N*4
     - Input that output ``o`` takes, valid with ``xbar_sel_valid``.
   * - ``tbl_cmd_*``
     - in
     -
     - Shared table bus. Commands for table 6 (``ALK_TBL_RESV``) are answered, all others are ignored.
   * - ``tbl_done``, ``tbl_status``, ``tbl_index``, ``tbl_rdata``
     - out
     - 1, 2, 16, 128
     - Answer, a one-cycle pulse. Status, index and data are zero outside the done cycle.
   * - ``sched_now``, ``sched_epoch``
     - in
     - 64, 4
     - Schedule time of the master and its epoch.
   * - ``step_pending``, ``step_at``, ``step_offset``, ``step_epoch``
     - in
     - 1, 64, 64, 4
     - The pending step, as the time unit gives it.
   * - ``commit_valid``, ``commit_mask``, ``commit_time``
     - in
     - 1, N+2, 64
     - Joint commit. Bit ``ALK_SCH_RESV`` of the mask selects this schedule.
   * - ``adm_base``, ``adm_cycle``, ``adm_ext``, ``adm_len``, ``adm_ctrl``
     - in
     - 64, 32, 32, 11, 9
     - Admin parameters of schedule block 0. Bit 8 of ``adm_ctrl`` enables the reservation table, bits 7
       to 0 are not used.
   * - ``calc_req_*``, ``calc_resp_*``
     - out, in
     -
     - Client ``ALK_SCH_RESV`` of the cycle-start calculator.
   * - ``sch_pending``, ``sch_change_time``, ``sch_oper_base``, ``sch_oper_cycle``, ``sch_oper_ext``,
       ``sch_oper_len``, ``sch_oper_valid``
     - out
     - 1, 64, 64, 32, 32, 11, 1
     - ConfigPending, ConfigChangeTime and the operational parameters, from the list timer.
   * - ``evt_change_error``
     - out
     - 1
     - ConfigChangeError pulse.

Slot pipeline
=============

.. list-table::
   :header-rows: 1

   * - Phase
     - Work
   * - 0
     - Sample the four vectors, correct the stale sample, pre-match the reserved pairs, apply the
       first-cell lock and register the requests, already sorted per output and level. The match
       registers are loaded with the pre-match at the end of this cycle.
   * - 1, 3, 5
     - Grant step of iterations 1, 2 and 3.
   * - 2, 4, 6
     - Accept step of iterations 1, 2 and 3. The pointers move at the end of phase 2 only.
   * - 7
     - ``grant_valid``, ``grant_out`` and ``grant_class`` are driven for the cells that cross in the next
       slot. The first-cell lock and the crossbar delay line are loaded, and the walker loads the window
       of the next sample.

A grant issued in cycle G names a cell that the ibuf delivers to the crossbar from cycle
G + ``ALK_L_IBUF``. The scheduler therefore decides each slot one slot ahead of the cells.

Requests
========

The ibufs update their eligibility bits within ``ALK_L_ELIG`` (2) cycles of a grant, and the scheduler
samples one cycle after it issued the grants. For every VOQ (i, o, c) granted in the previous slot it
therefore uses ``elig_after`` in place of ``elig`` and ``head_last`` in place of ``head_first``. All other
VOQs are taken as presented. The corrected bits are written e and f below.

A VOQ requests at level c when e is set, unless f is set and output o is locked. A request therefore never
names a VOQ that is not eligible, and neither does a grant.

Pre-match and lending
---------------------

The window of the slot is held in registers that the walker loads at phase 7: a valid flag, the class set
and, per output, a one-hot reserved input. In phase 0 every output o whose reserved input r has a corrected
e set for some class in the window's class set is connected to r, at the highest such class. These pairs
are loaded into the match registers at the end of phase 0, so iSLIP sees their ports as matched and runs on
the remaining ports only. A pre-matched pair moves no pointer.

A reserved pair with no such cell is not connected. Its input and output take part in iSLIP for that slot
like any other port, at every class, and the next slot is pre-matched again. This is lending.

The reserved inputs of one window are distinct, which the table write checks, so the pre-match is
one-to-one by construction and needs no arbitration.

First-cell lock
---------------

A granted cell whose corrected f is set locks its output. While an output is locked it receives no
further first cell, so at most one first cell per output is not yet reflected in the ready flags of obuf.
The lock holds for every sample taken fewer than L cycles after the grant, where

    L = ``ALK_L_IBUF`` + ``ALK_L_XBAR`` + ``ALK_L_OBUF_READY`` + ``ALK_L_ELIG``

Samples fall 1, 9, 17 ... cycles after a grant, so the lock covers ceil((L - 1)/8) samples. With the present
definitions L is 14 cycles, the lock covers two samples, and an output accepts at most one first cell in
every three slots. Continuing cells are never held back by the lock. The count is derived from the
definitions at elaboration and is kept in a 4-bit counter per output.

The lock applies to iSLIP requests only. The pre-match ignores it, so a reserved class on its reserved
pair is never delayed by a first cell granted to its output in the slot before (a best-effort frame just
ahead of the window). A pre-matched first cell still sets the lock, so the first cells that iSLIP grants
keep the old spacing.

The lock exists so that a first cell finds room for its whole frame in obuf. A reserved first cell gets
that guarantee from its class's own space instead. Every class has a guaranteed part of at least 32 cells,
one maximum frame, and obuf takes a frame's cells from its own class's guaranteed part before the shared
pool. A first cell that is not reserved, whose frame may be in flight while the ready flags do not yet
show it, takes only from its own class's guaranteed part and the shared pool. It can therefore never use
the cells that the reserved class holds free. The argument needs the reserved class's guaranteed part to
have room for the reserved frame at its first cell: software must give each reserved class a guaranteed
minimum of 32 cells plus the cells its frames may occupy while they wait for their gate, plus one cell
per one-cell reserved frame that can follow within two slots, and must not send that class from other
inputs to the same output. Where this is not met the reserved frame may depend on the shared pool, and
obuf's bound checker reports a first cell that finds no room.

Matching
========

Each iteration has a grant step and an accept step. Only ports that are still unmatched take part, so later
iterations only add pairs.

In the grant step every unmatched output looks at the requests of unmatched inputs. It picks the highest
level at which it has a request and, at that level, the first requesting input at or after its grant
pointer for that level, counting upwards and wrapping at N.

In the accept step every input looks at the grants it received. It picks the grant of the highest level
and, at that level, the first granting output at or after its accept pointer for that level.

Every port has one grant pointer and one accept pointer per level. They move only on an accept in the first
iteration, to one past the matched partner, and only the pointer of the matched level moves. Pointers reset
to 0.

The eight levels are searched in parallel. Each level has its own round-robin pick, a thermometer mask from
the pointer followed by a priority pick, and the highest level with any request selects the result. The
requests are regrouped per output and level in the sample cycle, so the grant step starts from registered
vectors. No path needs more than one cycle, and there is no timing exception. Synthesis of the unit alone
at N = 16 for the slow corner, with the table RAMs as macros (``make synth-unit/alk_sched``), gives about
105,500 cells and 15,600 registers and meets 1.875 ns with 14 ps of static slack (10 ps by the layout
estimate). The longest path is the walker's add of a window's duration read from the table, and the
skip's running sum is not among the 1,000 latest endpoints.

Reservation table
=================

The table has two banks of 1,024 windows, each a single-port RAM through the library wrapper, 40 + 5N
bits wide. One bank is the admin bank and the other the operational bank. After reset the admin bank is
bank 1, and every ``bank_swap`` of the list timer (the admin list became operational) exchanges the roles,
so software writes the whole admin list before each commit. Reset clears both banks in 1,024 cycles, and
table commands wait until that is done.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 31:0
     - Duration in ns (``ALK_RSV_DURATION``)
   * - 39:32
     - Class set (``ALK_RSV_CLASSES``)
   * - 40 + 5o + 4
     - Output o has a reserved input
   * - 40 + 5o + 3 : 40 + 5o
     - Reserved input of output o

Index bits 9:0 select the window, bit 15 selects the operational bank for a read, and bits 14:10 must be
zero. A READ returns the window, zero-extended. A WRITE always goes to the admin bank. The answer is
REFUSED, and nothing is written, for any other operation, nonzero bits 14:10, a write with bit 15 set, a
write while the schedule is pending, a duration below ``ALK_RSV_MIN_NS`` (32 ns), a valid reserved input
or output not below N, or two valid outputs with the same reserved input. A command takes 5 cycles
(reads 6) from ``tbl_cmd_valid`` to ``tbl_done``. When it meets a walker read of the same bank, the table
goes first and the walker waits one cycle. The bank of a table access is decoded into a flag per bank in
the check cycle, so the enable and address of each bank, which reach all of its macros, are formed from
registers only.

Walker
======

The list timer hands over one cycle at a time: its start, end, the time from which it is in force
(``cycle_from``, later than the start after a late start or a step), its bank and length, or an idle cycle
with no operational schedule. The walker reads the windows of the cycle in order and turns each into a
record: the start time, the class set, the reserved pairs and the epoch of the cycle. Window k starts at
the cycle start plus the durations of windows 0 to k-1. Windows that end at or before ``cycle_from`` are
skipped, the window in force at ``cycle_from`` starts there, and windows that would start at or after the
cycle end are not sent. A record is in force until the next one starts, so the last window of a list
holds to the end of its cycle, which also covers an extended last cycle, and a cycle cut short by a change
or a step (``cut_valid``, ``cut_end``) simply ends where the next cycle's first record starts. An idle
cycle gives one record without a reservation.

A window takes five cycles to walk, seven if it is sent, and a record is sent only when its start is within
the list timer's view time (``sched_now`` plus 10,240 ns, ``ALK_SCHED_LOOKAHEAD_NS``) or belongs to another
epoch than the view. Records wait in an 8-entry FIFO.

Walk contexts
-------------

The walker has two walk contexts (``alk_sched_walk_ctx``), each with its own cycle registers, skip pipeline
and record FIFO. The active context takes the cycles of the epoch in force, and its FIFO feeds the slots.
The other context is free and holds nothing. The list timer hands the landing cycle of a step to the free
context on a handover of its own (``land_valid``, ``land_ready`` and the ``land_*`` fields, as for a cycle)
as soon as its view passes ``step_at``, whatever cycles before the step the active context has still to
take. The skip into the landing cycle therefore runs during the step's lead, beside the walk of the cycles
before the step. The list timer hands the later cycles of the step's epoch over in order, after the cut
cycle, and each goes to the context that holds that epoch.

At phase 7 of the slot whose time T is the first to carry the step's epoch, the free context becomes
active. The old context holds only records before ``step_at``, never in force again, and is flushed, so
it is free from the next cycle on. The slots up to the step keep the windows of the old context, and every
slot from the first with T at or after ``step_at`` takes the records of the new one.

.. list-table::
   :header-rows: 1

   * - Event
     - Active context
     - Free context
   * - Cycle of the active epoch
     - Takes it
     - Unchanged
   * - Landing cycle of a step
     - Unchanged
     - Takes it
   * - Cycle of the free context's epoch
     - Unchanged
     - Takes it once the landing cycle is walked
   * - Cut (``cut_valid``, ``cut_end``, ``cut_epoch``)
     - Applied if it holds ``cut_epoch``
     - Applied if it holds ``cut_epoch``
   * - Slot epoch reaches the free context's epoch
     - Flushed, becomes free
     - Becomes active
   * - Time set (``restart`` without a cycle)
     - Abandons its cycle and takes the set's cycle, its records wait to be dropped as stale
     - Flushed

A change with a change time before ``step_at`` gives cycles of the old epoch that the active context takes
before the step, and a change that the step jumps over gives a landing cycle of the admin bank, which the
free context reads while the schedule is pending, so writes to that bank are refused. A cut of the step's
epoch reaches the landing cycle in the free context, also before the step.

The two contexts share the walker port of the table, one read per cycle. A table command goes first, then
the active context, then the free one. The context that may read is chosen a cycle ahead, so the address
and enable of the table's macros come from registers through one select, and the active context waits at
most one cycle behind a read of the free one. The active context then reads at most once in six cycles,
and a table command takes the port of its bank for at most two cycles in five, so a skipping context gets
at least 11 of every 20 cycles.

Skip
----

A context reaches the window in force at ``cycle_from`` by a skip. It forms ``cycle_from`` minus
``cycle_start`` in 32-bit halves over two cycles, then reads windows 0, 1, 2 and on, one for each granted
cycle. Each duration is registered and added to a running sum of 34 bits with a sticky overflow, and the
sum is compared with the offset in the next cycle. The first window whose sum passes the offset, or the
last window of the list, is the one in force. At most three reads past it are dropped. The context then
walks on from that window as above. The running sum is the one recurrence of the walker, a 34-bit add in
a cycle. Since an offset inside a cycle is below 2\ :sup:`33` and the sum stops at the first window past
it, the overflow is never reached before the window is found.

The skip of a full table takes 1,024 reads plus about 80 cycles of pipeline and walk, 2.07 us in the
tests from the hand-over to the landing record. With the read port shared as above it ends within
(N + 1) x 20/11 + 10 cycles for N windows skipped, 3.51 us for 1,024 windows. The landing cycle is handed
over one lookahead (10,240 ns) before the step, and the calculator's answer is known by then because its
worst queue (20.5 us) is shorter than the step lead less the lookahead (22,528 ns). The record of the
landing window is therefore in the free context's FIFO well before the first slot after the step needs
it, for any table of up to 1,024 windows of at least 32 ns, any position of ``step_at`` in its cycle and
any change before it.

A cycle that starts at ``cycle_from`` (every cycle except the first after a late start, a step or a time set)
needs no skip and is walked from window 0 at once.

Slot time
---------

The cells granted at phase 7 of the slot sampled in cycle S reach the crossbar ``ALK_L_IBUF`` cycles
later, so their first beat is at the crossbar inputs, with its select, in cycle S + 7 + ``ALK_L_IBUF``
(S + 15). Every slot takes the window in force at the schedule time of that cycle. The walker cannot wait
for it, so it takes ``sched_now`` in cycle S - 17 (phase 7, two slots before) and adds the 32 cycles to the
beat as a constant:

    T = ``sched_now``\ (S - 17) + 60 ns

The slot carries ``sched_epoch`` of the same cycle S - 17, so a time set in the cycles after the capture
leaves the slot in the epoch of its time. 60 ns is exactly 32 core periods of 1.875 ns. T differs from ``sched_now`` in cycle S + 15 only by the rate
offset over 32 cycles (12 ps at 200 ppm) and by the integer rounding of ``sched_now``, so by at most 1 ns.
Because every slot's T is taken the same number of cycles before its beat, the slot times are spaced
exactly by the true slot length, 15 ns times the rate, and rounding down to whole nanoseconds does not
change which window a slot time falls in. A window of duration d therefore gets floor or ceil of d over
the slot length in slots, and a window of 32 ns never fewer than two at plus or minus 200 ppm. The lead
of 32 cycles requires ``ALK_L_IBUF`` to be a multiple of 8, which the bound checker asserts.

If a step is pending when T is taken and T is at or after ``step_at``, T is moved by ``step_offset`` and
carries the epoch after the step, so the slots after a step follow the stepped schedule from the first
one. The pipeline spends phases 0 to 6 of the next slot on the 64-bit additions and the compare with
``step_at``. The lead is added in 32-bit halves with a registered carry in phases 0 and 1, and the step
offset in 16-bit quarters, one per phase from 1 to 4, so no phase holds a carry chain of more than 32 bits.

Window selection
----------------

During the slot before the sample the walker compares T with the start of the oldest record, one compare
in each even phase and one decision in each odd phase, so it can pass up to four record starts in a slot.
A record of T's epoch is taken once T has reached its start. A record of the next epoch waits, and a
record of an older epoch is dropped. At phase 7 the record in force is loaded into the window registers,
with its pairs decoded to one-hot, and the window is valid only if the record carries reservations and
has T's epoch. Before the first record after reset there is no window.

Windows shorter than 32 ns occur only where a cycle end cuts one. A slot passes at most four record starts,
which covers a cut window followed by the next cycle's first window.

Crossbar configuration
======================

For a grant to input i and output o in cycle G, ``xbar_sel_valid[o]`` is high and ``xbar_sel_in[o]`` is i
for the eight cycles G + ``ALK_L_IBUF`` to G + ``ALK_L_IBUF`` + 7. An output without a grant has
``xbar_sel_valid`` low for those cycles. The select is taken from a delay line with one stage per slot and
changes only in the cycle at phase (``ALK_L_IBUF`` + 7) mod 8, which is phase 7 with the present
definitions. ``ALK_L_IBUF`` must be at least 2.

Reset
=====

Reset clears the slot phase, the match, the grants, every pointer, every lock, the crossbar select, the
window registers, the record FIFO and both table banks (in 1,024 cycles), and returns the admin role to
bank 1.
In the first cycle after reset ``slot_phase`` is 0 and the scheduler samples the ibufs, so the first grants
leave at phase 7 of that slot. Nothing in the request registers is used before it is written in a sample
cycle.

Throughput and fairness
=======================

The figures below come from the unit testbench with every VOQ kept full and all obuf ready flags high.
A gap counts from the start of the measurement, so a VOQ that is never served fails the bound.

.. list-table::
   :header-rows: 1

   * - Case
     - Required
     - Measured
   * - Matched pairs per slot, N = 16, every VOQ full
     - at least 0.95 N
     - 15.95
   * - Matched pairs per slot, N = 4, every VOQ full
     - at least 0.95 N
     - 3.98
   * - Longest gap between services of one input at one level, N = 16
     - at most N slots
     - 3 slots
   * - Longest gap between services of one VOQ at one level, N = 16
     - at most N*N slots
     - 58 slots

Verification
============

The testbench ``tb_sched`` drives the matcher (``alk_sched_match``) with a reference matcher written from
this specification and an ibuf stand-in. The stand-in keeps the frames of every VOQ as cell counts,
presents the four vectors with the two-cycle update latency of the ibuf, takes the cells named by the
grants and sends them to the crossbar. The testbench also drives the window registers. Each slot the
reference runs the pre-match and iSLIP on the sampled vectors, and every grant, the crossbar select of
every cycle and every cell at the crossbar outputs are compared with it. The stand-in also checks that no
grant names an empty VOQ, that the corrected ``head_first`` matches the real head cell, that first cells
to one output are spaced as the lock requires unless they were pre-matched, and that every reserved pair
with an eligible cell in the class set is connected at its highest class. ``tb_sched4`` runs the same
bench with four ports.

The testbench ``tb_sched_walk`` drives the reservation table and the walker. It writes random lists
through the table bus and reads them back, hands over cycles built from its own model of the 802.1Qbv
cycle timer (normal cycles, then the last old cycle extended or truncated to the change time, then the
new list), and drives ``sched_now`` at a chosen rate. For a step it also drives the pending step and the
view time across it, and applies the step to the slot times as the walker must. In every slot it computes T from its own record of
``sched_now`` and checks the window registers against the window that its model puts at T. It also checks
that T is within 1 ns of ``sched_now`` in the cycle of the first beat, and counts the slots of every whole
window against floor and ceil of its duration over the slot length. The list timer itself is verified
with the library.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``sched_random``, ``sched_random_4``
     - Random frames of 1 to 32 cells on random VOQs and classes, ready flags that drop and recover.
   * - ``sched_full``, ``sched_full_4``
     - Every VOQ full at every class, throughput measured.
   * - ``sched_fair``
     - Levels 0 to 7 in turn under full load, service gaps measured per level.
   * - ``sched_lock``, ``sched_lock_4``
     - Single-cell frames into a few hot outputs, so that nearly every grant is a first cell.
   * - ``sched_pattern``, ``sched_pattern_4``
     - Free random vectors each slot, at densities from 6 to 94 percent, without the stand-in. Only the
       comparison with the matcher and the crossbar checks apply.
   * - ``sched_reset``
     - Random traffic with resets of 1 to 5 cycles at random points, eligible cells present in the first
       cycle after each reset.
   * - ``sched_prematch``, ``sched_prematch_4``
     - Random traffic with a random window in 85% of the slots (random class set, half of the outputs
       reserved to distinct inputs). Pre-matched and lent pairs are counted and both must occur.
   * - ``sched_prematch_pattern``
     - Free random vectors and random windows.
   * - ``sched_window``, ``sched_window_4``
     - A best-effort single-cell frame is granted to an output in the slot before a two-slot window that
       reserves the output for class 7, and a class 7 frame arrives for the reserved input one slot
       before the window. The class 7 first cell must be granted in the first slot of the window, 100
       times.
   * - ``sched_walk_bounds``
     - 40 windows of 32 to 160 ns, cycle time 70 ns longer than the list, six cycles, slots before the
       schedule starts.
   * - ``sched_walk_ppm_plus``, ``sched_walk_ppm_minus``
     - 40 windows of 32 to 47 ns at plus and minus 200 ppm. Every window gets floor or ceil of its
       duration in slots, and at least two.
   * - ``sched_walk_past``
     - A schedule whose base time lies 50 cycles in the past, joined in the middle of a cycle
       (``cycle_from``).
   * - ``sched_walk_extend``, ``sched_walk_truncate``
     - A change with cycle time extension, where the last old cycle is extended or truncated (the latter
       at minus 200 ppm), then the new list from the other bank.
   * - ``sched_walk_one``
     - A list of one 32 ns window in a 64 ns cycle.
   * - ``sched_walk_1024``
     - 1,024 windows of 32 to 64 ns, two cycles.
   * - ``sched_walk_step_back``, ``sched_walk_step_forward``
     - 12 windows of 100 to 300 ns, so the record FIFO is full when the view passes the step instant, and
       a step of -700 ns or +1,900 ns inside the seventh cycle. The cycle is cut at the step, the cycle in
       progress at the landing follows in the next epoch with a ``restart``, and every slot on both sides
       of the step is checked. Before the walker kept the cut cycle across the ``restart``, the windows
       still to come before the step were lost and their slots showed the window before them.
   * - ``sched_walk_step_deep_forward``, ``sched_walk_step_deep_back``
     - 1,024 windows of 32 ns, a step of about +1.2 ms or -49 us that lands 5 ns into window 1,023, and
       every slot on both sides of the step checked. The free context takes the landing cycle 10,240 ns
       before the step and has the landing record ready 8,168 ns before it, and every slot gets its window.
       With one walk context the skip started only after the cut cycle, and 624 slots after the step had no
       window and the next 433 took a window that had already ended.
   * - ``sched_walk_step_first``
     - The same table and a step back that lands on the start of window 0. Every slot gets its window.
   * - ``sched_walk_step_early_forward``, ``sched_walk_step_early_back``
     - As the deep steps, with ``step_at`` 100 ns after a cycle start, so the cut cycle is taken by the
       active context only about 200 cycles before the step. The landing record is ready 8,167 ns before the
       step.
   * - ``sched_walk_step_change``
     - As the early forward step, with a change to a second table of 1,024 windows 1 us before ``step_at``,
       and the landing in window 1,023 of the second table.
   * - ``sched_walk_step_commands``
     - As the early forward step, with table reads of both banks back to back during the whole lead (5,230
       reads). The landing record is ready 7,998 ns before the step.
   * - ``sched_walk_step_admin``
     - A step back that lands in window 1,023 of a table in the other bank, as when the step jumps over a
       change.
   * - ``sched_walk_step_cut``
     - A step that lands 7 ns into window 0, whose landing cycle is cut 15 us after the landing once the
       free context holds it. The cycles after the cut start from the cut.
   * - ``sched_walk_step_twice``
     - Two steps of about +1.2 ms, the second requested 32 cycles after the first step's instant, both landing
       in window 1,023. The second step's instant falls 33 ns after a cycle start.
   * - ``sched_walk_step_set``
     - A time set of 5 ms forward while the free context still skips into the landing cycle of a pending
       step. The set drops the step, the free context is flushed, and the list continues in the set time.
   * - ``sched_walk_set``
     - The same list, then a time set of 5 ms forward that lands one cycle after a slot's time is taken.
       The cycles of the old epoch are dropped, a ``restart`` comes alone, and the list continues from the
       view time of the set in the new epoch. The slots between the set and that point must have no
       window. Before the epoch was taken in the same cycle as the time, the slot whose time was taken
       just before the set lost its window.
   * - ``sched_table_refuse``, ``sched_table_refuse_4``
     - Every refusal of the table write, reads of both banks across a swap, and no change by a refused
       write.

The bound checker ``alk_sched_chk``, bound to ``alk_sched_match``, asserts that the grants and the
crossbar select are one-to-one in every cycle, that grants occur only at phase 7, that every reserved
pair whose input has an eligible cell in the window's class set is connected at its highest such class,
that a window reserves no input or output twice, that the phase steps by one and starts at 0 after reset,
that the select changes only at its slot edge and is held for eight cycles, and that it repeats the grants
``ALK_L_IBUF`` cycles later. ``alk_sched_props`` asserts that every grant was requested and that first
cells that were not pre-matched keep the lock spacing. The proof ``sched`` runs the same properties, as
immediate assertions, on a 4-port matcher with the window as a free input (distinct inputs and outputs
assumed).

The unit as a whole, with the list timer, is checked by lint only. Random start state of the registers
was run by hand only, because the test list has no way yet to ask the simulator for it.
