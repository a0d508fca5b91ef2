====================
Crossbar (alk_xbar)
====================

The crossbar is a registered ``NUM_PORTS`` x ``NUM_PORTS`` multiplexer. Every output takes the beat of one
input, chosen by the scheduler for a whole slot, and presents it one cycle later (``ALK_L_XBAR``). A beat
carries 64 data bits, the 32-bit cell header lane, a valid flag and a first flag. The header lane is
meaningful on the first beat of a cell only.

Ports
=====

``N`` is ``NUM_PORTS``. Vectors are packed per port, with port ``p`` at ``[p*W +: W]``.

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
   * - ``s_cell_valid``
     - in
     - N
     - Beat of input ``i`` is valid.
   * - ``s_cell_first``
     - in
     - N
     - First beat of a cell.
   * - ``s_cell_data``
     - in
     - N*64
     - Beat data.
   * - ``s_cell_hdr``
     - in
     - N*32
     - Cell header (``ALK_CH_*`` fields), valid on the first beat.
   * - ``sel_valid``
     - in
     - N
     - Output ``o`` takes a beat in this cycle.
   * - ``sel_in``
     - in
     - N*4
     - Input that output ``o`` takes.
   * - ``m_cell_valid``
     - out
     - N
     - Beat at output ``o`` is valid.
   * - ``m_cell_first``
     - out
     - N
     - First beat of a cell, only with ``m_cell_valid``.
   * - ``m_cell_data``
     - out
     - N*64
     - Beat data.
   * - ``m_cell_hdr``
     - out
     - N*32
     - Cell header.

Operation
=========

In every cycle, for every output o with ``sel_valid[o]`` high and s = ``sel_in[o]``, the next cycle shows
``m_cell_valid[o]`` = ``s_cell_valid[s]``, ``m_cell_first[o]`` = ``s_cell_valid[s]`` and
``s_cell_first[s]``, and the data and header of input s. An output whose ``sel_valid`` is low shows
``m_cell_valid`` and ``m_cell_first`` low in the next cycle. Several outputs may take the same input,
although the scheduler never selects an input twice. The data and header of an idle output are not
specified.

The scheduler must keep ``sel_in`` below ``NUM_PORTS`` and select only inputs that are valid. The bound
checker ``alk_xbar_chk`` asserts both, and that every output repeats its selected input one cycle later.

Each output is an AND-OR multiplexer over the inputs followed by one register stage. The valid and first
registers are reset, the data and header registers are not.

Reset
=====

Reset clears ``m_cell_valid`` and ``m_cell_first``. In the first cycle after reset every output is idle,
and a selection made in that cycle appears one cycle later as usual.

Verification
============

``tb_xbar`` drives random beats on every input, with random first flags also on idle inputs, and random
selections of valid inputs, and compares every output with a model of the multiplexer for 4,000 cycles,
with a reset in the middle. The scheduler testbench also checks the crossbar end to end, beat by beat, for
the cells that the scheduler grants.
