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
   * - ``alk_port_rx``, ``alk_tsel``, ``alk_port_tx``
     - one per port
     - without ``NUM_PORTS``, one ``mac_clk``

The small library modules that the top instantiates directly (``alk_port_reset``) are not laid out on
their own.

Running
=======

``make pnr`` runs every unit of ``PNR_UNITS`` in ``syn/pnr.mk``, smallest first, and then prints the
summary of ``syn/layout_report.py``. ``make pnr PNR_UNITS="alk_xbar alk_port_tx"`` runs a subset. Each unit
runs three steps, which are also targets of their own and read the results of the step before.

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

Every step is a check that prints one PASS or FAIL line, and ``make pnr`` fails if any step, the sign-off
of any layout or the summary fails. A step redoes its work on every call, so the target can be rerun on
changed RTL as it is. ``PNR_CORES`` (3) sets the threads of synthesis and of the flow.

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
neighbouring pins break the M5 end-of-line rules. Transmission selection left 614 violations that way,
the input buffer 7,954 and the policer 3,350. An M5 blockage from 0.1 um outside to 0.1 um inside the pin
edge of each macro, over every pin but power and ground, makes the router leave every pin on M4 first. The
clock pins must be covered as well. The flow marks them as clock terminals, and a blockage over the signal
pins alone left them open to a via from M5, whose M4 enclosure broke the spacing to the end of the macro's
VDD strap beside the pin and to the macro's obstruction. The output buffer left 4 such violations with the
clock pins open and none with them covered.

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
     - none; see below

Every input and output has a maximum delay of a fifth of its clock's period and a minimum delay of 0.

The clock crossings carry the same bounds as in the whole build (see Clock crossings on the Synthesis
page). The units with a ``mac_clk`` bus (``alk_time``, ``alk_csr``) time all their ports against the core
clock, as in ``make synth-units``. Paths between their MAC clocks and their ports are false paths, because
the ports of a MAC domain would otherwise be timed against the edges of an unrelated clock. They are timed in
the synthesis of the whole build, where they join registers of their own MAC clock. The registers inside
these units are timed against their own clocks.

Sign-off
========

A layout passes when every net is routed, the router reports no DRC violation and no path of either
corner has negative setup or hold slack on any clock. ``syn/layout_report.py`` reads, for each unit,
``signoff.txt`` (cells without fill and taps, area, macros, nets without wires, and the worst setup and
hold slack per corner and clock on the extracted layout), the router's DRC report
``5_route_drc.rpt`` and the ``Elapsed time`` lines of the flow's logs. It fails on a missing report, on a
line it cannot read, on a missing corner and on a layout that does not pass.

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
synthesis guide the search. The checker does not read the stages of a unit with macros, whose stages
instantiate them, and proves those units without that guide. Only a proof counts: a difference or no answer within the budget of an hour fails the
step. Every clock of the unit is listed, so glitches on clocks and resets and the crossings between
clocks are not checked.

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

The runs below took the RTL of this revision on a shared machine, with three threads or fewer. Cells are
those of the layout without fill and taps, and slacks are the worst of the extracted layout in ps. Every
routed netlist listed was proved equivalent to its RTL.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells, area (um2), macros
     - DRC, unrouted
     - WC setup, hold
     - BC setup, hold
     - Flow
     - Sign-off
   * - ``alk_xbar``
     - 3,956, 431, none
     - 0, 0
     - core +1,136, +52
     - core +1,327, +22
     - 0.3 min
     - pass
   * - ``alk_port_rx``
     - 21,814, 3,015, none
     - 0, 0
     - core +513, +59; MAC +3,542, +60
     - core +1,072, +26; MAC +3,702, +26
     - 0.6 min
     - pass
   * - ``alk_port_tx``
     - 24,516, 3,420, none
     - 0, 0
     - core +696, +51; MAC +3,400, +52
     - core +912, +21; MAC +3,621, +22
     - 0.7 min
     - pass
   * - ``alk_obuf``
     - 31,778, 17,458, 4 of 256x256 and 8 register files
     - 5, 0
     - core +81, +78
     - core +718, +20
     - 7.3 min
     - fails on DRC
   * - ``alk_tsel``
     - 66,870, 9,927, 4 register files
     - 6, 0
     - core +36, +50; MAC +785, +53
     - core +743, +19; MAC +2,368, +22
     - 8.5 min
     - fails on DRC
   * - ``alk_csr``
     - 96,485, 27,285, 56 register files
     - 41, 0
     - core +84, +48; MAC above +6,000, +63
     - core +868, +13; MAC above +6,000, +28
     - 16.8 min
     - fails on DRC
   * - ``alk_fdb``
     - 109,597, 45,557, 180 of 512x8
     - 0, 0
     - core +241, +43
     - core +715, +13
     - 34.9 min
     - pass
   * - ``alk_psfp``
     - 143,514, 59,686, 103 SRAMs and 34 register files
     - 19, 0
     - core +33, +44
     - core +736, +18
     - 16.5 min
     - fails on DRC
   * - ``alk_sched``
     - 40,418, 10,701, 8 of 256x64
     - 0, 0
     - core +193, +52
     - core +872, +22
     - 9.3 min
     - pass
   * - ``alk_time``
     - 145,748, 19,932, none
     - 0, 0
     - core +49, +40; MAC +1,201 to +1,404, +57
     - core +850, +19; MAC +3,887, +22
     - 21.9 min
     - pass

The violations left in the output buffer, the register block, the policer and transmission selection all
lie between a clock net and the VDD pin or the body of a macro beside its clock pins.

The policer meets the core clock after layout, although the static timing of its synthesis missed it by
645 ps. That miss lies on the address nets of the gate-list pool, which synthesis leaves unbuffered and
layout buffers.

The input buffer was laid out once, before the pin edge blockage, and left 7,954 violations, after which
the flow stopped at the extraction. It was not laid out again. A variant of the blockage that left M5 open at the clock pins gave more
of them in the output buffer (10 against 5), so it was not kept.

``make gate-sim`` passes. The 4-port netlist of this revision (943,986 cells) leaves reset with every
control output known, and the ``unicast`` test on seed 11 passes on it: 168 frames in, 161 forwarded, 7
dropped as the model predicts, 177 copies out, no error, and 36 to 51 frames sent on each port. With the
netlist of ``make synth`` kept (``GATE_KEEP_NETLIST=1``) the simulation took 5 minutes and 2.1 GB on a
shared machine. Before, the core half of ``alk_port_reset`` had no reset on its state register, so
``port_rst_core`` and ``port_rst_mac`` stayed unknown in the netlist and ``tx_hold`` and ``s_rx_tready``
with them. ``rst_core`` now sets that state, as the Port reset section of the Common library page describes.

Scope
=====

The whole 4-port build was not laid out. Synthesis of this revision gives it 943,986 cells and 787 macros,
and the policer alone (110,558 cells, 137 macros) peaked at 3.3 GB in the flow, so the whole build would
need some 28 GB, more than the 24 GiB of the machine that also runs simulations. The requirements allow
a build past 40,000 cells to be laid out unit by unit.

The paths between units are therefore timed only in the synthesis of the whole build (``make synth``),
never on a layout. So are ``alk_port_reset`` and the glue of ``alk_switch``, which belong to no unit.
In the synthesis of the whole 4-port build of this revision the core clock misses by 138 ps in static
timing and meets by the layout estimate, and no failing endpoint runs between units except from the core
reset input, as the Measured results of the Synthesis page list. Every MAC clock meets.
