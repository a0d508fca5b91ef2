======
Layout
======

The 4-port build (``NUM_PORTS`` = 4) is laid out on ASAP7 unit by unit. Each unit is synthesized as its
own top from the same RTL, with the RAM wrapper mapped to the fakeram macros, and is then placed, routed
and written to GDS by the stock OpenROAD flow scripts. The routed netlist of each unit is proved equal to
its RTL by the equivalence checker. The whole 4-port build is not laid out (see `Scope`_).

Every unit of the build is laid out once, whatever the number of its instances in the switch.

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances in the 4-port build
     - Built as
   * - ``alk_xbar``, ``alk_fdb``, ``alk_psfp``, ``alk_sched``, ``alk_time``, ``alk_csr``
     - one
     - ``NUM_PORTS`` = 4
   * - ``alk_ibuf``, ``alk_obuf``
     - one per port
     - ``NUM_PORTS`` = 4, port 0
   * - ``alk_port_rx``, ``alk_tsel``, ``alk_port_tx``, ``alk_port_reset``
     - one per port
     - without ``NUM_PORTS``, one ``mac_clk``

``alk_port_reset`` is a library module that the top instantiates once per port, beside the units. It
is laid out on its own like a unit. The reset stages and the output masks of ``alk_switch`` are not.

Running
=======

``make pnr`` lays out every unit of ``PNR_ALL_UNITS`` in ``syn/pnr.mk``, smallest first, and then prints
the summary of ``syn/layout_report.py``. ``make pnr PNR_UNITS="alk_xbar alk_port_tx"`` runs a subset for
work in progress, and its summary fails and names the units that were not laid out. Each unit runs three
steps, which are also targets of their own and read the results of the step before.

.. list-table::
   :header-rows: 1

   * - Target
     - Step
     - Results in ``build/pnr/<unit>/``
   * - ``pnr-synth/<unit>``
     - synthesis of the unit at the slow corner, with the inner stages kept for the equivalence check
     - ``synth/``
   * - ``pnr-layout/<unit>``
     - floorplan, placement, clock tree, routing, fill and GDS in the stock flow
     - ``flow/`` (``results``, ``reports`` and ``logs`` of the flow)
   * - ``pnr-eq/<unit>``
     - equivalence of the routed netlist (``6_final.v``) with a reference written from the RTL
     - ``eq/``

Every step is a check that prints one PASS or FAIL line. A step deletes its own results before it runs
and exits with an error when it fails, and ``pnr-unit/<unit>`` stops at its first failed step. ``make pnr``
still runs every other unit, always prints the summary and the list of failed checks, and fails if any
step, the sign-off of any layout or the summary fails. ``PNR_CORES`` (3) sets the threads of synthesis and
of the flow.

``make gate-sim`` synthesizes the whole 4-port build as ``make synth`` does and runs one top-level test on
that netlist (see `Netlist simulation`_). ``GATE_KEEP_NETLIST=1`` takes the netlist of an earlier
``make synth`` instead.

Settings
========

``syn/layout.mk`` is the flow's design configuration for every unit. It uses the flow's own variables
only. The make call gives it the top, the netlist and the work folder.

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - Corners
     - ``WC`` (SS, 0.63 V, 100 C) and ``BC`` (FF, 0.77 V, 25 C)
     - both sign-off corners of the platform; the fakeram macros have one library, used at both
   * - Macros
     - the twelve fakeram and fakeregfile shapes of ``syn/config.mk``, LEF and Liberty from the platform
     - the shapes that the RAM wrapper in ``rtl/lib/asap7`` tiles arrays into
   * - Macro halo
     - 10 um left and right, 4 um below and above
     - the macro pins lie on one side edge at every M4 track, and two macros placed pin edge to pin edge
       with 4 um halos left shorts and spacing faults in the channel between them
   * - Core utilization, placement density
     - 35 %, 0.60
     - leaves room for the macro halos and for hold buffers on every input bit
   * - Hold margin
     - 20 ps
     - covers the change from estimated to extracted wires after routing
   * - After the clock tree
     - ``syn/layout_hold.tcl``
     - repeats the hold repair with a larger buffer allowance (see below)
   * - Before global routing
     - ``syn/layout_pin_edges.tcl``
     - blocks M5 over the pin edge of every macro (see below)
   * - After the final report
     - ``syn/layout_signoff.tcl``
     - writes ``signoff.txt`` for the summary

Every input port has a minimum delay of 0 against the ideal clock edge, while the registers behind it see
the latency of the clock tree. Nearly every input bit of a unit therefore needs delay cells, and the
flow's own hold repair stops at a share of the cell count that the smaller units exceed. The hook after the
clock tree repeats the repair with a larger share.

The pins of the fakeram and fakeregfile macros lie on M4 at every third track along one side edge. Left
to itself, the router reaches them with vias to the M5 track right above that edge, where the wires of
neighbouring pins break the M5 end-of-line rules. An M5 blockage from 0.1 um outside to 0.1 um inside the
pin edge of each macro, over every pin but power and ground, makes the router leave every pin on M4 first.
The blockage covers the clock pins too, which the flow marks as clock terminals, because a via from M5
onto one breaks the M4 spacing to the end of the macro's VDD strap beside it.

Constraints
===========

All layouts use ``syn/alk_unit.sdc``, the constraints of ``make synth-units``.

.. list-table::
   :header-rows: 1

   * - Clock
     - Period
     - Ports timed against it
   * - ``clk_core`` (on ``clk_core``, or on ``clk`` where the unit names its core clock so)
     - 1,875 ps
     - every port outside a MAC domain
   * - ``mac_clk``, units of one port
     - 6,400 ps
     - the ports of its MAC domain, listed per unit in ``syn/pnr.mk`` with the MAC reset
   * - ``mac_clk_<p>``, units with a ``mac_clk`` bus
     - 6,400 ps
     - slice p of every bus of the MAC domains, listed per unit in ``syn/units.mk``, with the MAC reset

Every input and output has a maximum delay of a fifth of its clock's period and a minimum delay of 0.

The clock crossings carry the same bounds as in the whole build (see Clock crossings on the Synthesis
page). Every bus of a MAC domain on the units with a ``mac_clk`` bus (``alk_time``, ``alk_csr``) is
packed port-major, so its bits are split evenly among the MAC clocks and slice p is timed against
``mac_clk_<p>``. The only false paths are those of the crossings on the Synthesis page. On the layout of
``alk_port_reset`` they start at its ``mac_rst`` port, which sets the stages of its reset synchronizer and
clears its drain request in the core domain. Every other path from a port to a register of another clock
passes a crossing wrapper and lies under the bound of its kind.

Sign-off
========

A layout passes when every net but power and ground is routed without an open or a dead end, the router
reports no DRC violation, and the final layout after fill shows none in the router's own check. No path at
either corner may have negative setup, hold, recovery or removal slack. Every clock must be timed at both corners, and the clocks
must be exactly those that the constraints create on the clock ports of the unit (``PNR_CLOCKS_<unit>``),
at 1,875 ps (``clk_core``) and 6,400 ps (``mac_clk``, ``mac_clk_<p>``).

``syn/layout_report.py`` reads for each unit ``signoff.txt``, the router's DRC report ``5_route_drc.rpt``,
the final DRC report ``6_final_drc.rpt`` and the ``Elapsed time`` lines of the flow's logs.
``signoff.txt`` holds the cells without fill and taps, the area, the macros, the unrouted nets, the period
and source port of every clock, the worst setup and hold slack per corner and clock on the extracted
layout, the worst recovery and removal slack per corner, and the result of the final DRC check. The summary
fails on a missing report, on a line it cannot read, on a missing corner and on a layout that does not
pass.

Recovery and removal checks of the asynchronous sets and clears of registers form a path group of their
own. On the layout of ``alk_port_reset`` they cover the reset synchronizer of its MAC domain and its
acknowledge register. Its core-domain stages and drain request, which ``mac_rst`` sets and clears, lie under
the false paths above and are not checked. A corner may have no such path only where no register has a set
or clear pin that can change.

The final DRC check reads ``6_final.odb`` in a process of its own. It first removes the M5 blockages over
the macro pin edges, which ``syn/layout_pin_edges.tcl`` marks when it makes them. They steer the router and
are no shapes of the layout, but the check would count every supply strap that crosses one as a short. The
layout fails if a marked blockage is missing. The same process checks the wiring of every net for opens
and dead ends, which the DRC check does not report, and the layout fails on any. Both take a few seconds
per unit.

``signoff.txt`` also sorts every path between two clocks by its kind of crossing (synchronizer input, bundle
words, FIFO words, mark toggle), by the register names of the constraints, and gives per corner the number
of endpoints and the worst setup and hold slack of each kind. A layout fails on negative slack there, on a
path between two clocks that lies under no bound or under a bound of no known kind, and on more than one
clock with no path into a synchronizer.

Equivalence
===========

The reference of each unit is its RTL written as one flat module of word-level cells, with the macros as
black boxes. The check is one way: every power-up state of the routed netlist must behave as some power-up
state of the reference from the first cycle on, registers are matched freely rather than one to one, and
an unknown value of the reference must be matched whatever it holds. The inner stages of the unit's
synthesis guide the search, and nothing in them is taken as proved. The stages of a unit with macros
instantiate the macros, so the black boxes of the reference are appended to a copy of each stage before
the check, or the checker would leave the stages out. Without them the check of ``alk_psfp`` found no
relation between the registers and ended with no answer after about 20 minutes in five of nine runs on the
same inputs, and with them it passed in nine of nine within two minutes. A planted difference (one gate
changed, or one output inverted) still fails either way. Only a proof counts: a difference or no answer
within the budget of an hour fails the step. Every clock of the unit is listed, so glitches on clocks and
resets and the crossings between clocks are not checked.

Netlist simulation
==================

``dv/gate/tb_gate.sv`` runs the top-level environment and one of its tests (``unicast``, seed 11) on the
synthesized 4-port netlist, with the platform's cell models without timing and the behavioural models of
the macros in ``rtl/lib/asap7``. Every flop and RAM word starts unknown. From the first edge after the
core and MAC resets end, the control outputs (receive ready, transmit valid, hold, PFC requests, interrupt
and the AXI4-Lite handshakes) must be known in every cycle. The test also fails if a port transmits no
frame. The scoreboard and the reference model check every frame as in ``make test``.

Results
=======

Every unit was laid out by one run of plain ``make pnr`` from a clean checkout of this revision, with three
threads, while ``.ci/run`` shared the machine. The run passed in 52 minutes. Every unit passes sign-off with
no DRC violation after routing or in the final layout, no wiring fault and no unrouted net, and every routed
netlist was proved equivalent to its RTL, the policer in 44 s. Cells are those of the layout without fill
and taps, and slacks are the worst of the extracted layout in ps.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells, area (um2), macros
     - WC setup, hold
     - BC setup, hold
     - Flow
   * - ``alk_port_reset``
     - 88, 13, none
     - core +934, +58; MAC +3,582, +63
     - core +1,037, +27; MAC +3,724, +29
     - 0.3 min
   * - ``alk_xbar``
     - 3,825, 426, none
     - core +1,161, +51
     - core +1,339, +20
     - 0.6 min
   * - ``alk_port_rx``
     - 21,539, 3,038, none
     - core +448, +51; MAC +3,707, +57
     - core +1,051, +21; MAC +3,779, +26
     - 1.1 min
   * - ``alk_port_tx``
     - 25,123, 3,735, none
     - core +724, +58; MAC +3,378, +55
     - core +1,145, +26; MAC +3,638, +25
     - 1.3 min
   * - ``alk_obuf``
     - 31,422, 17,447, 4 of 256x256 and 8 register files
     - core +48, +73
     - core +639, +23
     - 2.2 min
   * - ``alk_ibuf``
     - 49,205, 45,711, 8 of 256x256 and 64 register files
     - core +36, +51; MAC +4,952, +66
     - core +898, +13; MAC +5,035, +22
     - 5.4 min
   * - ``alk_tsel``
     - 71,088, 10,606, 4 register files
     - core +122, +50; MAC +1,084, +56
     - core +846, +20; MAC +2,503, +24
     - 4.4 min
   * - ``alk_sched``
     - 53,556, 12,424, 8 of 256x64
     - core +129, +50
     - core +860, +21
     - 1.4 min
   * - ``alk_csr``
     - 100,073, 42,918, 110 register files
     - core +48, +49; MAC +4,933 to +4,964, +58
     - core +864, +11; MAC +5,032 to +5,044, +21
     - 5.2 min
   * - ``alk_fdb``
     - 112,774, 46,037, 180 of 512x8
     - core +352, +49
     - core +885, +9
     - 5.7 min
   * - ``alk_time``
     - 146,553, 20,668, none
     - core +46, +37; MAC +1,386 to +1,434, +63
     - core +211, +20; MAC +3,931 to +3,950, +27
     - 3.5 min
   * - ``alk_psfp``
     - 145,469, 60,175, 103 SRAMs and 34 register files
     - core +121, +42
     - core +859, +14
     - 5.4 min

Every crossing of the units with a MAC clock meets its bound at both corners. The mark toggles of the
time unit, bounded at 250 ps both ways, keep +158 ps of setup and +201 ps of hold slack at the slow
corner. Of the other crossings the synchronizer inputs of the input buffer keep the least, +486 ps against
one core period. Only ``alk_port_reset`` has registers with an asynchronous set or clear, and its worst
recovery and removal slack is +4,977 and +71 ps at the slow corner and +5,058 and +30 ps at the fast one.

The input buffer, the time unit and transmission selection miss the core clock in the static timing of
their own synthesis (by 56, 60 and 9 ps) and meet it after layout, where the flow resizes and buffers their
paths.

``make gate-sim`` was not run again on this revision. It passed on the 4-port netlist of an earlier
revision with the same RTL, taken from ``make synth/ports-4`` with ``GATE_KEEP_NETLIST=1``.
It left reset with every control output known, and the ``unicast`` test on seed 11 passed on it: 168
frames in, 161 forwarded, 7 dropped as the model predicts, 177 copies out, no error, and 36 to 51 frames
sent on each port.

Scope
=====

The whole 4-port build was not laid out. Synthesis of this revision gives it 983,562 cells and 787 macros,
and the policer alone (137 macros) peaked at 3.3 GB in the flow of an earlier revision, so the whole build would
need some 28 GB, more than the 24 GiB of the machine that also runs simulations. The requirements allow
a build past 40,000 cells to be laid out unit by unit.

The paths between units are therefore timed only in the synthesis of the whole build (``make synth``),
never on a layout, and so are the reset stages and output masks of ``alk_switch``, which belong to no unit.
In the synthesis of the whole 4-port build of this revision the core clock misses by 178 ps in static
timing and meets by the layout estimate. The failing endpoints between units run from transmission
selection into the output buffer (-82 ps on 22 endpoints), as the Measured results of the Synthesis page
list. Every MAC clock meets.

Each unit's constraints take a fifth of the period outside every port, so two units joined port to port
may together need more than one period, and a path between two units that each pass can still miss. On
the layouts of both units the fetch interface from transmission selection into the output buffer adds up
to -165 ps. No other interface was added up on the layouts. The Known issues of the overview give the
figures of the others from the synthesis of each unit alone.
