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

Every clock is asynchronous to every other one, since each crossing goes through the library's
synchronizers. Inputs and outputs have a maximum delay of a fifth of their clock period and a minimum delay
of 0. The fan-out limit of 24 makes synthesis buffer wide nets itself.

Reports
=======

For each build the summary gives cells, registers, area, the macros by type and, per clock, the worst
static slack and the number of failing endpoints. The failing endpoints are grouped by the units of their
start and end point. The static timing takes wide nets that are left to layout as they stand, so it
overstates the delay of nets with a very large fan-out. The layout estimate of synthesis buffers them as
layout will, and its latest paths are listed last with their module. The estimate is the figure that
decides whether a build meets its clock.

Measured results
================

Both builds were run with ``make synth`` on a machine of two cores, with two threads, while simulations
shared the machine. The RTL was that of this document's revision, with every unit at its state before the
schedule rework.

.. list-table::
   :header-rows: 1

   * - Build
     - Cells
     - Area (um2)
     - Macros
     - Layout estimate, core clock
     - Wall time, peak memory
   * - 4 ports
     - 536,520
     - 326,786
     - 48 of 256x256, 18 of 256x32, 190 of 512x8, 288 register files 128x64
     - met, 7 ps to spare
     - 1 min 31 s, 1.7 GB
   * - 16 ports
     - 2,524,128
     - 1,243,033
     - 192 of 256x256, 18 of 256x32, 190 of 512x8, 1,152 register files 128x64
     - missed by 201 ps
     - 8 min 41 s, 6.6 GB

Every MAC clock has more than 2,100 ps of slack in both builds. In the 16-port build the paths that miss
the core clock by the estimate all run from the phase offset of port 0's time loop to the error stage of
the other ports' loops in ``alk_time``. The static timing also shows misses on the address nets of the
MAC table, which reach 80 macros per bank, and on the frame size of the input buffer's admission, which
reaches 128 queue counters. The estimate meets both once they are buffered.

Continuous integration
======================

CI does not run ``make synth``. Both builds together take about 10 minutes on two cores, which fits the
120-minute budget beside the other targets (about 15 minutes), so the target can join CI once the core
clock is met. Layout, equivalence checks and the netlist simulations are not run.
