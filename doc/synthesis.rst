=========
Synthesis
=========

The whole switch is synthesized for ASAP7 at the slow corner (RVT cells, SS libraries) in two builds of
the same RTL, ``NUM_PORTS`` = 16 and 4. The RAM wrapper is built with ``ALK_ASAP7``, so every array over
4,096 bits becomes a tiling of the PDK's fakeram macros, which are read as black boxes and timed from their
own Liberty files. The libraries are read from the flow's ASAP7 platform, never copied into the repository.
``syn/config.mk`` lists them with the file lists, the builds and the cells that are not used. The tool's
command line is kept in ``tools/synth.mk`` and ``tools/synth.tcl``.

Running
=======

``make synth`` synthesizes both builds one after the other in ``build/synth/<ports>`` and then prints the
summary of ``syn/report.py``. ``BUILD`` selects another build folder and ``SYN_THREADS`` (2) the threads.
The summary fails when a report is missing or holds a line it does not read, so a changed report format
cannot pass unseen. A timing miss does not fail the target, because the misses are listed below as known
issues.

Constraints
===========

``syn/alk_switch.sdc`` holds the constraints for synthesis and layout.

.. list-table::
   :header-rows: 1

   * - Clock
     - Period
     - Ports timed against it
   * - ``clk_core``
     - 1,875 ps
     - ``rst_core``, the AXI4-Lite slave, ``irq``, ``pps``
   * - ``mac_clk_<p>``, one per port
     - 6,400 ps
     - the p-th slice of the receive, transmit, hold, PFC and ``mac_rst`` buses

Inputs and outputs have a maximum delay of a fifth of their clock period and a minimum delay of 0. The
fan-out limit of 24 makes synthesis buffer wide nets itself. ``rst_core`` reaches the first register of its
reset tree and, through the hold of the top, the management handshake outputs, ``irq`` and ``pps``. Each
``mac_rst`` reaches the first register of its reset tree and its port reset. Through the hold of the port
reset it also reaches, combinationally and within the MAC domain, ``tx_hold``, ``pfc_req`` and the port
handshake of the receive and transmit units (``s_rx_tready`` and the write enable of the receive crossing,
the ``tready`` of both transmit channels with their accept, reload, commit and count, and both ``tvalid``
outputs). Both resets are therefore timed as any other input of their clock.

Clock crossings
---------------

Every crossing between the core clock and a MAC clock goes through a wrapper of the common library (see
Crossings on the Common library page), and no path joins two MAC clocks. The clocks are not declared
asynchronous, because ``set_clock_groups`` would take the crossing paths out of timing altogether. Each kind
of crossing has a bound of its own instead, and these and the false paths below are the only timing
exceptions.

.. list-table::
   :header-rows: 1

   * - Crossing
     - From, to
     - Bound
     - Reason
   * - Synchronizer input
     - any register or input of the other clock, to the first stage (``meta_reg``) of ``alk_sync_bit``
     - 1,875 ps on the data path
     - The bits of a gray count (FIFO pointers, pulse crossing) must arrive with less skew than one source
       period, or the far side can see a value that was never sent. The core period is the shorter period
       on every crossing, so it serves every synchronizer.
   * - Bundle words
     - ``hold_reg`` to ``dst_data_reg`` of ``alk_cdc_bundle``
     - one period of the target clock on the data path (1,875 ps or 6,400 ps)
     - The bundle (up to 291 bits) is copied two target edges after its request toggle has passed the
       synchronizer, so it must arrive within about one target period.
   * - FIFO words
     - ``mem`` of ``alk_async_fifo``, to every register and output of the read clock
     - one period of the read clock on the data path
     - The read side takes a word two read edges after the write pointer has passed its synchronizer.
   * - Mark toggle
     - any register of a MAC clock, to the mark synchronizer of the time loop (``u_sync_mark``), which only
       the replica's toggle reaches
     - 250 ps late and 250 ps early, clock trees included
     - The loop takes the arrival of the toggle as the marked MAC edge, so the delay of this path less the
       skew of the two clock trees shifts the replica's time and every stamp taken from it. The bound is a
       quarter of the 1 ns that the step tests of the Time page allow a replica's time.
   * - Reset synchronizer
     - any register or input of the other clock, to the stages of ``alk_sync_reset``
     - false path
     - The stages are set at once by their input and leave reset through themselves, so the input has no
       edge of the target clock to meet.
   * - Drain request of ``alk_port_reset``
     - ``mac_rst`` of the port, to ``req_reg``, which it clears
     - false path
     - The request's next value stays at its reset value until the synchronized copy of ``mac_rst`` falls,
       three core edges after ``mac_rst``, so the release of the clear has no core edge to meet.

The bounds are written once, in ``syn/alk_crossings.tcl``, which both constraint files read.

A bound on the data path counts from the clock pin of the launching register and leaves out both clock
latencies (``set_max_delay -ignore_clock_latency``). Hold is not checked on these paths, since the two
clocks have no phase relation to check it against. The mark toggle is bounded with its clock latencies by
``set_max_delay`` and ``set_min_delay``.

The registers are found by the names that the wrappers give them. Synthesis writes a flat netlist whose
register names hold the instance path (``g_port[0].u_mark_cross.hold_reg[5]``), keeps every register that a
constraint names and joins none of them, so the layout finds the same registers. A bundle or FIFO is
recognised by the name of one of its synchronizer instances (``u_sync_req``, ``u_sync_wr_ptr``,
``u_sync_rd_ptr``), and a port reset by ``u_sync_mac_rst_seen``, so that registers of other modules that
share a name such as ``hold_reg`` or ``req_reg`` get neither a bound nor a false path. Every bound applies
only from registers of one clock to registers of the other.

Reports
=======

For each build the summary gives cells, registers, area, the macros by type and, per clock, the worst
static slack and the number of failing endpoints. The failing endpoints are grouped by the units of their
start and end point, from the 1,000 latest endpoints of each clock. The static timing takes wide nets that are left to layout as they stand, so it
overstates the delay of nets with a very large fan-out. The layout estimate of synthesis buffers them as
layout will, and its latest paths are listed last with their module. The estimate is the figure that
decides whether a build meets its clock.

The summary also sorts every path between two clocks by its kind of crossing, by the register names above,
and gives the number of endpoints and the worst slack of each kind. It fails on a path between two clocks
that fits no kind, because such a path is timed against the edges of two unrelated clocks, and on a build
with more than one clock in which no such path reaches a synchronizer, because its bounds then match
nothing.

Measured results
================

Both builds were synthesized in one run of plain ``make synth`` (two threads) from a clean checkout of this
revision, on the eight-core machine while layouts and other runs shared it. The target passed, and its
summary read every report of both builds. Slacks are in ps. Peak memory is the largest resident size seen
while the run went on, not a figure of the tool.

.. list-table::
   :header-rows: 1

   * - Build
     - Cells, registers
     - Area (um2)
     - Macros
     - Core clock, static (failing endpoints)
     - MAC clocks, worst static (failing endpoints)
     - Layout estimate, core clock
     - Synthesis step
     - Whole run, peak memory
   * - 4 ports
     - 982,788, 236,050
     - 465,013
     - 787: 50 of 256x256, 26 of 256x32, 1 of 256x128, 12 of 256x64, 250 of 512x8, 448 register files
       128x64
     - -178 (293)
     - +467 on port 2, none failing
     - met, 8.9 ps to spare
     - 346 s
     - 8 minutes, 3.2 GB
   * - 16 ports
     - 3,803,467, 895,132
     - 1,527,666
     - 1,901: 194 of 256x256, 26 of 256x32, 1 of 256x128, 4 of 256x64, 310 of 512x8, 1,366 register
       files 128x64
     - -110 (126)
     - +444 on port 11, none failing
     - met, 13.7 ps to spare
     - 1,057 s
     - 142 minutes, 12.2 GB

In the 16-port build the report of every path between two clocks, which ``make synth`` writes after the
summary, took about 122 of the 142 minutes of the run and finished, so both builds are listed in full. In
both builds every path between two clocks lies under the bound of its kind and meets it, and no path joins
two MAC clocks.

.. list-table::
   :header-rows: 1

   * - Crossing
     - 4 ports, endpoints
     - 4 ports, worst
     - 16 ports, endpoints
     - 16 ports, worst
   * - Synchronizer inputs
     - 584
     - +1,232
     - 2,336
     - +1,243
   * - Bundle words
     - 3,916
     - +1,685
     - 15,664
     - +1,685
   * - FIFO words
     - 16,056
     - +66
     - 64,224
     - +122
   * - Mark toggles
     - 4
     - +110
     - 16
     - +109

No failing endpoint starts at ``rst_core``, at ``mac_rst`` or at a register of a reset tree, and none ends at
the port handshake of the receive or transmit units. No path from ``mac_rst`` is among the 1,000 latest
endpoints of any MAC clock, which end at +1,731 ps in the 16-port build and at +2,020 ps in the 4-port
build. By the layout estimate the latest path from ``mac_rst`` runs through the port reset's hold and the
``tready`` of a transmit channel to the sequence ID of its parser, with +2,113 ps at 16 ports and +2,977 ps
at 4 ports. The paths from ``mac_rst`` to ``s_rx_tready``, ``m_txe_tvalid`` and ``m_txp_tvalid`` keep
+3,156 ps or more.

The latest path by the layout estimate runs from the egress stage count of the output buffer to the discard
flag of a transmit channel in the 4-port build, with the carry of the master clock's increment 0.8 ps
behind it. In the 16-port build it runs from the class to the fail flag of the input buffer's admission.
The worst static path of every MAC clock, in both builds, ends at the remainder or jump registers of the
port's time replica.

The failing endpoints of the core clock in the 4-port build, by start and end unit:

.. list-table::
   :header-rows: 1

   * - Start and end
     - Worst
     - Endpoints
     - Path
   * - ``alk_time``
     - -178
     - 57
     - seconds of the master clock to the eight sums of a jump (38), and the fraction carry, the
       cycle-start calculator, the step's sums and the high half of the jump (19)
   * - ``alk_tsel``
     - -144
     - 36
     - entry data of the gate list walker to the running sum of its landing search, and that sum to itself
   * - ``alk_tsel`` to ``alk_obuf``
     - -82
     - 22
     - read pointer of the fetch crossing to the unfetched count
   * - ``alk_port_rx``
     - -68
     - 5
     - first-beat flag to the beat's error flag and the long-frame flag
   * - ``alk_psfp``
     - -64
     - 167
     - gate of the walk's visit to the budget valid flags of the tail (163), stage 6 to stage 7 of the meter
       calculation (3), base to limit of the step search (1)
   * - ``alk_sched``
     - -42
     - 4
     - active context of the walker to its due compare and the window end of a context
   * - ``alk_obuf``
     - -39
     - 2
     - released cells to the shared space count

The failing endpoints of the core clock in the 16-port build, by start and end unit:

.. list-table::
   :header-rows: 1

   * - Start and end
     - Worst
     - Endpoints
     - Path
   * - ``alk_tsel``
     - -110
     - 88
     - status of the walker's list timer (6), entry data of the gate list walker to the running sum of its
       landing search (82)
   * - ``alk_obuf``
     - -74
     - 25
     - released class and cells to the shared space count (16), class of the first cell to the guaranteed
       space counts (9)
   * - ``alk_sched``
     - -54
     - 1
     - status of the list timer
   * - ``alk_time``
     - -28
     - 4
     - cycle-start calculator (2), step offset to the high half of the jump (2)
   * - ``alk_tsel`` to ``alk_obuf``
     - -20
     - 6
     - read pointer of the fetch crossing to the unfetched count
   * - ``alk_port_rx``
     - -17
     - 1
     - first-beat flag to the beat's error flag
   * - ``alk_csr``
     - -2
     - 1
     - drop flag of a verdict to the accumulators of the port counter walk

Paths changed in earlier revisions
----------------------------------

Each path below had two attempts in earlier revisions. The figures before and after are those of the runs
of those revisions, of the 4-port build or, where it says so, of a unit synthesized alone. No timing
exception was added.

.. list-table::
   :header-rows: 1

   * - Path
     - Cause
     - Change
     - Before
     - After
   * - ``alk_port_tx_chan`` pending last beat and range crossing to the words of the data crossing
     - ``s_tx_ready`` selects the beat of the output buffer within the cycle, and that beat, the discard
       compare and the crossing's full flag then drive the write data and enables of 32 words
     - the beats pass a queue of two registers, so ``s_tx_ready`` comes from flops, and the discard flag is
       formed a cycle ahead from the range of the cycle before
     - -130 (961) at 16 ports, -20 (249) at 4 ports
     - not failing at 4 ports, 16 ports not rerun. In the 4-port run every beat went through the queue,
       which added a core cycle and made one frame of ``top_uc1_pfc_preempt`` start 8.70 ns after its
       opening. A beat now goes straight on while the queue is empty, which keeps the latency of the
       revision before, and that form was not synthesized
   * - ``alk_tsel_walker_exec`` state to the instant and epoch of the list timer status
     - the walker's hand-over drives the enables of the 68 registers of the change instant, a net that
       static timing leaves unbuffered in the whole build (991 ps to spare in the unit alone)
     - the instant and epoch are written a cycle late from hand-over registers, and the compares take them
       from those registers in the cycle between
     - -164 (87) at 4 ports
     - not failing at 4 ports
   * - ``alk_time_step`` state to the step offset magnitude
     - the two 32-bit increments of the negation behind the state decode
     - the negated halves are formed in every cycle from the magnitude, and the state only selects them
     - -149 (9) at 4 ports
     - not failing at 4 ports, and 772 ps to spare in the unit, from its reset register
   * - ``alk_time_step`` quotient to the seconds of a step
     - a 48-bit increment of the inverted quotient behind the remainder test
     - minus the quotient is shifted in beside the quotient during the division, so the seconds are only
       selected
     - -84 (1) at 16 ports
     - 16 ports not rerun, and 838 ps to spare in the unit, from its reset register
   * - ``alk_psfp_meter_calc`` last update time to the products
     - the 32-bit time difference in front of the first carry-save levels
     - the time halves are formed in the read cycle behind the meter RAM, the high half for both carries
       of the low one, and stage 2 only picks a high half
     - -106 (43) at 4 ports
     - not failing at 4 ports, and 797 ps to spare at the products in the unit
   * - ``alk_obuf_space`` released class to the guaranteed space counts
     - class select of the shared count, a compare and two subtractions behind the class decode on the
       enables of eight counters
     - every class works out its own release, and the released class is registered one-hot
     - -29 (12) at 4 ports
     - release not failing at 4 ports, but the reservation into the same counts misses by 48 ps (see
       above)
   * - ``alk_ibuf_free`` done flag to the free count
     - the done flag, which also drives the link ports and the request queue, on the enable and the add
       of the count
     - the count has a kept copy of the flag and a step that leaves the flag out
     - -77 (1) at 16 ports
     - not failing at 4 ports, as before, and 16 ports not rerun
   * - ``alk_time_replica`` fraction of the count to the seconds of a step (MAC clock)
     - synthesis took the late wrap of the count as the carry into a ripple add of 48 bits
     - the sums of the seconds are kept whole with the keep attribute, and the wrap only picks one
     - -100 (3) on port 5 and -46 (2) on port 13 at 16 ports
     - 16 ports not rerun, and in the unit alone from +399 to +1,884 ps on the same endpoint, with the
       unit's worst MAC path at +525 ps

Paths changed before those
--------------------------

The figures before and after are those of the runs of the revisions in which these paths were changed.


.. list-table::
   :header-rows: 1

   * - Path
     - Cause
     - Change
     - Before, 16 ports
     - After, runs of the revision before
   * - ``rst_core`` to the flops of every unit
     - one input net to about 870,000 registers
     - reset trees of kept registers, one at the top and one per unit or port slice
     - -207 (501) from ``rst_core``
     - none failing in either build
   * - ``alk_ibuf_free`` init flag to the receive stage
     - one flag on the write enables of the stage's flops
     - flag registered, with a kept copy for the receive stage
     - -61 (795) in the 4-port build
     - none failing in either build
   * - ``alk_tsel_walker_exec`` accumulated entry end
     - 34-bit add and saturation in one cycle, in three parts with carry select
     - overflow kept as a flag beside the end, saturated where the end is read
     - -133 (37), and the layout estimate's latest path
     - not failing in the 4-port build, which had -138 (56)
   * - ``alk_port_tx`` commit crossing to the rewind records of the output buffer
     - pointer compare and word select of the crossing in the cycle of the records
     - read side of the crossing registered, commits and flushes a core cycle later
     - -193 (110), not failing in the 16-port run above
     - not failing in the 4-port build, as before
   * - ``alk_time_replica`` fraction to the seconds of a step (MAC clock)
     - fraction add, ns wrap, then a four-term 48-bit add with the wrap as carry
     - seconds of the step added in the cycle before, the wrap picks one of two sums
     - -100 (3) on port 5, -46 (2) on port 13
     - every MAC clock met in the 4-port build, as before

The three changes in the lower rows were not yet in the RTL of the 16-port run above. The time unit's
loop from one port's phase offset to the error stage of the others, which an earlier layout estimate
showed in the 16-port build, was not among the latest paths of that run's estimate and was not changed.

Units alone
-----------

The figures of this section were measured on earlier revisions, except those of the table at its end.

The scheduler, the register block and the time unit are also synthesized each as its own top with
``make synth-units`` (``syn/units.mk``), in the 16-port build with the macro RAMs and the libraries of
``make synth``. ``syn/alk_unit.sdc`` puts the core clock of 1,875 ps on ``clk_core`` (``clk`` on the
scheduler) and a clock of 6,400 ps on every ``mac_clk`` input. The ports of the MAC domains, listed per
unit in ``syn/units.mk``, are timed against the MAC clock of their port (slice p of each bus against
``mac_clk_<p>``). Every other input and output is timed against the core clock, each with a fifth of its
clock's period taken outside the unit.

The policer, transmission selection and the transmit port are synthesized the same way. Transmission
selection and the transmit port exist once per port, so they are built without ``NUM_PORTS``, and each has
a single ``mac_clk`` input. Their ports in the MAC domain, listed per unit in ``syn/units.mk``, are timed
against ``mac_clk``, again with a fifth of its period outside the unit, and the reset inputs of each unit
are named there as well. The policer's run before already kept its octet budgets in a RAM, without which it
does not synthesize.

The runs before took the RTL before the changes below, and the runs after took the RTL with them,
with those paths pipelined or restructured. All ran with four threads on a shared machine, except the
runs after of the time unit, the register block and the policer, which ran with two. The time unit's worst
MAC clock path after them is in the replica of one port, which varies by about 170 ps from run to
run. Slacks are the
worst static slack of the netlist, in ps, with the number of failing endpoints.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells, registers, area (um2), after
     - Core clock, before
     - Core clock, after
     - MAC clocks, before
     - MAC clocks, after
     - Layout estimate, after
   * - ``alk_sched``
     - 93,101, 12,409, 21,197
     - -188 (31)
     - -265 (30), all in the list timer
     - none
     - none
     - missed by 4 ps, in the list timer
   * - ``alk_csr``
     - 139,576, 31,153, 50,804
     - -589 (412)
     - -73 (321), all in the write merge into the configuration registers
     - above +5,900
     - above +5,900
     - met, 37 ps to spare
   * - ``alk_csr``, write merge and read select changed
     - 141,159, 31,162, 50,929
     - -73 (321)
     - +79 (0)
     - above +5,900
     - above +5,900
     - met, 12 ps to spare
   * - ``alk_time``
     - 449,554, 125,019, 66,972
     - -348 (89)
     - +74 (0)
     - -330 (61)
     - +65 (0)
     - met, 76 ps to spare
   * - ``alk_sched``, list timer changed
     - 93,426, 12,701, 21,292
     - -265 (30)
     - +65 (0)
     - none
     - none
     - met, 62 ps to spare
   * - ``alk_psfp``
     - 183,629, 47,021, 66,394
     - -423 (734)
     - +18 (0)
     - none
     - none
     - met, 24 ps to spare
   * - ``alk_tsel``
     - 52,019, 11,045, 8,494
     - -163 (6)
     - +103 (0)
     - +145 (0)
     - +66 (0)
     - met, 46 ps to spare
   * - ``alk_tsel``, times to the next close and opening registered ahead
     - not recorded
     - +103 (0)
     - +125 (0), on the walker's running sum of intervals
     - +66 (0)
     - +555 (0), on the hold advance; launch decisions at least +928
     - not recorded
   * - ``alk_port_tx``
     - 21,684, 5,930, 3,160
     - +517 (0)
     - +517 (0)
     - +3,349 (0)
     - +3,349 (0)
     - met, 259 ps to spare

The paths that missed, the cause and the change. The slack before is that of the first run, or, for a path
that first missed in a later run, of that run. A miss by far makes synthesis relax the whole clock, so the
slacks of later runs differ from the first.

.. list-table::
   :header-rows: 1

   * - Path
     - Cause
     - Change
     - Before
     - After
   * - ``alk_time`` step request to the offset magnitude
     - 64-bit negation of the request port in the request cycle
     - negated after the request, in two 32-bit halves
     - -348
     - met
   * - ``alk_time`` replica fraction to the shadow seconds (MAC clock)
     - four chained adds in the cycle that adds the offset
     - seconds of the offset added a MAC cycle later, wrap count registered
     - -330
     - met
   * - ``alk_time`` loop phase offset to every port's error stage
     - one offset register, merged across the 16 loops, and a three-term add after its long wires
     - copies of the increments and the offset in every loop, added in stage 2 and held in the loop's own
       mark cycles, so that no two loops' copies can be merged
     - -296 by the estimate, second run
     - met
   * - ``alk_time`` increment to the master ns
     - 33-bit add and 33-bit wrap subtraction in one cycle
     - 8-bit add beside a 24-bit increment, wrap from a compare with the last 1024-ns block of the second
     - -168
     - met
   * - ``alk_time`` increment to the master registers through ``step_apply``
     - reach test of the step after the advance, then a select of every master register
     - reach test made a cycle ahead for both values of the fraction carry
     - -121, fourth run
     - met
   * - ``alk_time`` calculator remainder
     - three 35-bit trial subtractions and a select per radix-4 step
     - trial subtractions split at bit 17, upper half formed for both borrows
     - -116
     - met
   * - ``alk_time`` MAC increment products
     - 4-bit by 30-bit multiply behind the byte select
     - product of each half byte taken from the sixteen multiples
     - -16
     - met
   * - ``alk_time`` loop seconds of the load value
     - 48-bit increment behind the wrap select
     - seconds plus one formed in two halves in stages 2 and 3
     - -82
     - met
   * - ``alk_csr`` stream counter address to its 48 register files
     - read and write address nets of 48 macros driven from the update pipeline
     - RAM input registers with a copy per eight macros, one more forwarding stage
     - -589
     - met
   * - ``alk_csr`` write address to the configuration registers
     - one word of the register image selected by the write address and merged with the write data in
       front of every configuration register
     - each register merges the write data into its own word of the image, so the address only enables
     - -73
     - met
   * - ``alk_csr`` read address to the sampled word
     - region decode of the address and the select of the register image in the sampling cycle
     - image word and mapped flag decoded as the address is taken
     - +37 by the estimate, from read address bit 6, in the run with the mirrors
     - met
   * - ``alk_csr`` transmission selection word of a read
     - port times 12 plus the word as the shift of the 6,144-bit register vector
     - words of the port selected first, then the word
     - +14 by the estimate in runs 1 and 2, on a path from read address bit 3 taken to be this one
     - +68 by the estimate, then not among the four latest
   * - ``alk_csr`` core reset to the sampled word of a read
     - the reset on the enable of all 32 bits, a net that static timing leaves unbuffered
     - the sampled word takes no reset
     - -25, third run
     - met
   * - ``alk_csr`` counter base choice and add
     - five-way forward select, 33-bit add, then a 32-bit increment and the macro data nets
     - one-hot select registered in stage 1, each lane added in parts of 16, 24 and 24 bits
     - -40
     - met
   * - ``alk_sched`` walker step offset
     - 32-bit adds of the step offset in one phase each
     - step offset added in 16-bit quarters over four phases
     - -46
     - met
   * - ``alk_sched`` table bank to the RAM address of a bank
     - bank compare in front of the address net of 30 macros
     - bank decoded into a registered flag per bank in the check cycle
     - -24
     - met
   * - ``alk_sched`` walker window end
     - high half plus carry on an adder shared between walker states
     - high half plus one formed in the read state
     - -2
     - met
   * - List timer view time from ``step_offset`` (scheduler and transmission selection)
     - offset from the input added in the last two stages, behind the select of the step
     - offset registered, stepped view formed beside the plain one in 16-bit parts with and without a
       carry, the last stage only selects
     - -265
     - met
   * - List timer admin span of the change time
     - 33-bit add of cycle time and extension in one cycle
     - two 16-bit halves with a registered carry
     - -71
     - met
   * - List timer adders of the change and sequence stages
     - subtrahend inverted behind the issue register, upper half added with the carry in the result stage
     - subtrahend issued inverted, 16-bit parts with and without a carry, a chain of selects in the
       result stage
     - -42
     - met
   * - ``alk_tsel`` walker view time
     - select by epoch between two upper halves that still add their carry
     - 16-bit parts with and without a carry, the last stage only selects
     - -10
     - met
   * - ``alk_psfp`` octet budgets of the gate stage
     - 256 x 32 array of flops, which synthesis refuses as a memory over 4,096 bits
     - RAM through the wrapper, written from the register behind the gate stage, two writes forwarded
     - no netlist
     - met
   * - ``alk_psfp`` octets left, budget interval counts and gate flags
     - forward select, compare and subtract in series, then the 256 interval counts and flags
     - every source reduced before the select, counts and flags written from the register of the next
       stage and forwarded to the frames behind
     - -85, ninth run
     - met
   * - ``alk_psfp`` meter time from ``sched_now``
     - three-term 16-bit difference, 33-bit add and the word carry behind the input
     - value to subtract formed a cycle ahead, 16-bit add, carry corrected by a compare beside it
     - -253
     - met
   * - ``alk_psfp`` meter products
     - 16 by 16 bit products from registers that feed eight products
     - 8 by 16 bit parts from a copy of the operands per product, joined with the clamp a stage later,
       each part left as a sum and a carry word by four levels of carry-save adders
     - -204
     - met
   * - ``alk_psfp`` step instant from ``step_at`` and ``step_offset``
     - 33-bit add of two inputs
     - inputs registered, 16-bit parts added apart, their carries taken in during the scan
     - -229
     - met
   * - ``alk_psfp`` commit change time from the calculator answer
     - compare and add of the answer in its own cycle
     - answer registered, one more state per gate
     - -211
     - met
   * - ``alk_psfp`` horizons from ``sched_now``
     - input added behind the select of the applied step
     - time registered, both sums formed, the select delayed alike
     - -208
     - met
   * - ``alk_psfp`` header lookup of the slot head
     - 256-way read of the heads by the gate that also drives the slot RAM addresses
     - read in two steps of 16, from four kept copies of the gate
     - -350
     - met
   * - ``alk_psfp`` join of tails and header results
     - head meter looked up among the 256 busy flags, then the arbiter
     - head meter compared with the 12 meters in the meter pipeline
     - -47, sixth run
     - met
   * - ``alk_psfp`` step search limit and compare
     - one ripple chain of 33 bits behind the state decode, shared by the limit add and the compare
     - limit added in 16-bit halves with the upper half formed for both carries, compare in halves
     - -114 by the estimate
     - met
   * - ``alk_psfp`` step search to the address of the interval sums
     - compare result, candidate add and start add in series before the address net of 24 macros
     - candidate, its range check and its address formed for both compare results, picked last
     - -315
     - met
   * - ``alk_psfp`` init sweep flag to the walk RAM address
     - one sweep flag for the whole unit, selecting the address and data of every RAM
     - the gate engine takes its own copy of the flag
     - -339
     - met
   * - ``alk_psfp`` meter time difference
     - 33-bit difference straight behind the meter RAM data
     - difference in 16-bit halves, the upper half formed for both borrows
     - -32 by the estimate, with the three changes above
     - met
   * - ``alk_psfp`` init sweep flag to the address of the gate list pool
     - sweep select in front of the address nets of 36 macros, shared with the walk, the step search,
       the table access and the interval sums
     - RAM wrapper's input registers, the walk reading its entry a stage later in place of its delay
       stage before the write back, every other user waiting a cycle more
     - -344
     - met
   * - ``alk_psfp`` init sweep flag to the write address of the header-side slots
     - sweep select in front of the write address nets of 32 register files
     - writes and the head update registered together, with an address copy per slot RAM
     - -201
     - met
   * - ``alk_psfp`` step search to the address of the interval sums, second round
     - candidate select in front of the address nets of 24 macros
     - RAM wrapper's input registers, a probe every three cycles
     - -146
     - met
   * - ``alk_psfp`` init sweep flag to the stream identification RAM
     - one flag for the selects of the head, the meter and the tail
     - a kept copy of the flag for the head and one for the meter
     - -303
     - met
   * - ``alk_psfp`` walk cycle end candidates
     - cycle plus extension added behind the walk RAM, then 33-bit adds in stage 2
     - cycle plus extension kept in the walk word, candidates joined from 16-bit parts a stage later
     - -70
     - met
   * - ``alk_psfp`` join requests
     - queue head, compare with the meter pipeline and the arbiter in one cycle
     - requests registered for the grant slot and meter pipeline of the next cycle
     - -97
     - met
   * - ``alk_psfp`` stream gate stage of the tail
     - 256-way select of the gate's flags and enables in the gate stage
     - flags and enables picked a stage earlier, the flag on its way taken in
     - -104
     - met
   * - ``alk_psfp`` meter buckets, coupling and middle sums
     - 33-bit adds built as ripple chains, the coupled overflow added after the compare
     - carry-select adds of 8-bit blocks, the coupled overflow formed beside the compare by one level of
       carry-save adders
     - -95
     - met
   * - ``alk_psfp`` meter time difference, second round
     - 32-bit difference behind the meter RAM data
     - RAM word registered, each product forming its own difference from kept copies
     - -70
     - met
   * - ``alk_psfp`` step search limit, entry times, commit change time, stepped horizon, walk flag
     - 32-bit adds in one state each, a 256-way select of the stepped flag before the horizon select
     - 16-bit parts over more states, the flag taken in the visit cycle
     - -61
     - met
   * - ``alk_psfp`` gate flags from ``rst``
     - reset input on the data pins of about 1,500 flag flops
     - reset of the gate unit taken through a register
     - -18
     - met

The misses left in the scheduler build are in the list timer of the library, which the scheduler
instantiates: the view time from ``step_offset`` (-265 static, -4 by the estimate), the admin span of the
change time (-71) and the adds of the change and sequence stages (-42 to -10). The iSLIP matcher has 137 ps
of static slack, the walker 165 ps and the reservation table 100 ps. Two paths that missed in the first run
met later without a change once the clock was no longer relaxed: the fraction carry of the master clock
(-125) and the write address of the register block to its configuration registers (-22). The latter missed
by 43 ps in one intermediate run of the register block, whose estimate meets by 2 ps, so its static slack
moves by some tens of ps with any change of the netlist.

The register block's mirror RAMs for the stream and meter counters add 54 register files of 128x64 (116
in all) and about 15,300 um2. With that area the write path from the write address through the merge of
the register image into the configuration registers missed by 73 ps in static timing, at 321 endpoints,
where the same run without the mirrors gave +58 ps. The layout estimate, which buffers the wide nets that
static timing leaves as they stand, met the clock with 37 ps to spare, against 2 ps without the mirrors.

The write merge was then restructured, and the read side after it, in the four runs below, each with the
changes of the runs above it. The write and read latencies at the ports are unchanged. The last RTL was
synthesized a second time and gave the same netlist figures and the same endpoints. By the estimate the
latest path moved between runs to paths that none of these changes touched, so its slack varies by some
tens of ps with any change of the netlist.

.. list-table::
   :header-rows: 1

   * - Run
     - Change
     - Static slack (failing endpoints)
     - Layout estimate
     - Latest path by the estimate
   * - 1
     - each register merges the write data into its own word
     - +38 (0), core reset to the sampled word of a read
     - met, 14 ps to spare
     - read address bit 3 to the sampled word
   * - 2
     - read word and mapped flag decoded as the address is taken
     - +64 (0), read address to the sampled word
     - met, 6 ps to spare
     - core reset to the MAC table counters, then read address bit 3 at 14 ps
   * - 3
     - transmission selection words selected by port before the word
     - -25 (1), core reset to the sampled word of a read
     - met, 68 ps to spare
     - read address to the sampled word
   * - 4
     - sampled word without reset
     - +79 (0), core reset to the commit time registers
     - met, 12 ps to spare
     - stream counter RAM, middle part of the add behind the select of the update just ahead

The best static figure is that of run 4 and the best estimate that of run 3, whose single static miss run 4
removed. The RTL of run 4 was kept.

The list timer paths were then restructured as listed above, and the scheduler meets the core clock with
65 ps of static slack. Transmission selection meets both clocks. Its guard band first ran from the
replica time through the distance to the next close to the launch decision, in about 3.8 ns, and its static
slack moved between -68 and +274 ps across runs with small changes elsewhere in the unit, with a fifth of
the 6,400 ps period taken on each side. The gate window now registers the times to the next close and
opening ahead of the decision. In that run the worst MAC path of the unit has +538 ps, from the epoch
input to the hold marks of the window, the launcher's registers have +938 ps, from the replica time through
the due comparison of the window's head event. Paths that start at the registered times to the next close
have +3,335 ps or more, and paths from the launcher's own registers +2,661 ps or more. Five runs, with one
and two threads, gave the same figures. The credit-based shapers are
not among the 400 latest MAC paths, which end at +1,220 ps.

The policer meets the core clock alone, with 18 ps of static slack and 24 ps by the layout estimate,
in ``make synth-units`` with two threads. Synthesis builds every add as a ripple chain of full adders,
about 57 ps a bit at the slow corner, so a 32-bit add takes about 1.8 ns. The policer's adds that share a
cycle with other logic are therefore carry-select adds of 8-bit blocks or are spread over cycles in
16-bit parts. The slack of a single path moved by up to 100 ps between runs whose RTL differed elsewhere,
because a path that misses by far makes synthesis relax the whole clock, so every change above was checked
in a run of the whole unit. The latest paths by the estimate run from the gate list pool into the
interval sums and the walk's next event time.

The six units of ``make synth-units`` on the RTL of this revision, each with two threads on the shared
machine. Slacks are the worst static slack of the netlist in ps, with the number of failing endpoints, and
every path between two clocks of each unit lies under the bound of its kind and meets it. The rows of the
register block and the time unit come from runs after their MAC-domain ports were timed against the MAC
clock of their port. Before that change the time unit missed by 79 ps on 15 endpoints.

.. list-table::
   :header-rows: 1

   * - Unit
     - Core clock
     - MAC clocks
     - Failing paths
   * - ``alk_sched``
     - +88 (0)
     - none
     -
   * - ``alk_csr``
     - +106 (0)
     - +1,712 or more
     -
   * - ``alk_time``
     - -34 (9)
     - +341 or more
     - the master clock's sums and carry, the cycle-start calculator's remainder
   * - ``alk_psfp``
     - +21 (0)
     - none
     -
   * - ``alk_tsel``
     - -9 (20)
     - +273
     - the running sum of the gate list walker's landing search
   * - ``alk_port_tx``
     - +147 (0)
     - +1,587
     -

Continuous integration
======================

CI does not run ``make synth``. In the run of Measured results, on two threads of a shared machine, the
4-port build took 8 minutes in about 3.2 GB and the 16-port build 142 minutes in about 12.2 GB, so the
target can join CI once the core clock is met, on a machine that has that memory free. Layout, the equivalence checks
of routed netlists and the netlist simulation are run by ``make pnr`` and ``make gate-sim`` outside CI, as
the Layout page describes.
