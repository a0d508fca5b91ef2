=====================
Scheduler (alk_sched)
=====================

The scheduler connects inputs to outputs of the cell crossbar once per slot. A slot is eight core cycles,
the time one 64-byte cell takes to cross. In every slot the scheduler samples the eligibility of all
virtual output queues (VOQs), runs three iterations of iSLIP with eight priority levels, grants at most one
cell to each input and each output, and configures the crossbar for the slot in which the granted cells
cross. It also drives ``slot_phase``, which every fabric unit follows.

The reservation table, its walker and the pre-match of reserved pairs are not built yet. Every port is
matched by iSLIP alone.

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

Slot pipeline
=============

.. list-table::
   :header-rows: 1

   * - Phase
     - Work
   * - 0
     - Sample the four vectors, correct the stale sample, apply the first-cell lock and register the
       requests, already sorted per output and level. The match of the previous slot is cleared at the
       end of this cycle.
   * - 1, 3, 5
     - Grant step of iterations 1, 2 and 3.
   * - 2, 4, 6
     - Accept step of iterations 1, 2 and 3. The pointers move at the end of phase 2 only.
   * - 7
     - ``grant_valid``, ``grant_out`` and ``grant_class`` are driven for the cells that cross in the next
       slot. The first-cell lock and the crossbar delay line are loaded.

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
at N = 16 for the slow corner gave about 59,000 cells and 6,000 registers and met 1.875 ns by the
estimate before layout. That run traded spare time for area, and its estimate for a build sized for speed
left about 0.9 ns. The longest path is the accept step, from the registered grants through the accept pick
to the match registers.

Crossbar configuration
======================

For a grant to input i and output o in cycle G, ``xbar_sel_valid[o]`` is high and ``xbar_sel_in[o]`` is i
for the eight cycles G + ``ALK_L_IBUF`` to G + ``ALK_L_IBUF`` + 7. An output without a grant has
``xbar_sel_valid`` low for those cycles. The select is taken from a delay line with one stage per slot and
changes only in the cycle at phase (``ALK_L_IBUF`` + 7) mod 8, which is phase 7 with the present
definitions. ``ALK_L_IBUF`` must be at least 2.

Reset
=====

Reset clears the slot phase, the match, the grants, every pointer, every lock and the crossbar select.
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

The testbench ``tb_sched`` holds a reference matcher written from this specification and an ibuf
stand-in. The stand-in keeps the frames of every VOQ as cell counts, presents the four vectors with the
two-cycle update latency of the ibuf, takes the cells named by the grants and sends them to the crossbar.
Each slot the matcher runs on the sampled vectors, and every grant, the crossbar select of every cycle and
every cell at the crossbar outputs are compared with it. The stand-in also checks that no grant names an
empty VOQ, that the corrected ``head_first`` matches the real head cell, and that first cells to one output
are spaced as the lock requires. ``tb_sched4`` runs the same bench with four ports.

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

The bound checker ``alk_sched_chk`` asserts that the grants and the crossbar select are one-to-one in every
cycle, that grants occur only at phase 7, that the phase steps by one and starts at 0 after reset, that the
select changes only at its slot edge and is held for eight cycles, and that it repeats the grants
``ALK_L_IBUF`` cycles later. The one-to-one and phase properties are also written as immediate assertions
for the proof tools.

Run under Verilator with line coverage, the random, full, lock, reset, fair and pattern tests reach every
line and branch of ``alk_sched`` and ``alk_xbar``. Random start state of the registers was run by hand only, because the test list has no way yet to ask the
simulator for it.
