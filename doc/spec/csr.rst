=======
alk_csr
=======

The management unit holds the registers of the block behind an AXI4-Lite slave, drives the configuration
inputs of the other units, carries each port's MAC configuration into its MAC domain, runs the shadowed table
access engine, counts events and raises the interrupt. Everything but the MAC-side half of the configuration
crossings runs on ``clk_core``. The register map is given in the register chapter of the interface
specification.

AXI4-Lite slave
===============

The slave takes one write and one read at a time, and the two directions are independent. The write address
and the write data are taken in any order and each is held once taken. ``awready`` and ``wready`` stay low
while the other half of the write is awaited, while the response is not yet taken, and before ``init_done``.
``arready`` is low from the read address handshake until the read response is taken, and before
``init_done``. Every response waits as long as the master holds ``bready`` or ``rready`` low.

.. list-table::
   :header-rows: 1

   * - Event
     - Cycle
   * - Write takes effect
     - The cycle after the later of the address and data handshakes.
   * - ``bvalid``
     - The cycle after the write takes effect.
   * - Read samples the registers
     - The cycle after the address handshake.
   * - ``rvalid``, registers
     - Three cycles after the address handshake.
   * - ``rvalid``, counters and time stamp pops
     - Four cycles after the address handshake.

A write of an unmapped or reserved address is answered with SLVERR and has no effect. A read of one is
answered with SLVERR and zero data.

Accesses that meet
------------------

A read and a write of the same register are ordered by their handshakes. A read whose address handshake is
in the same cycle as the later write handshake, or earlier, returns the value before the write. A read whose
address handshake comes one cycle or more after it returns the written value. The same rule holds for the
side effects of reads. A read of ``TS_POP`` removes its entry in the sampling cycle, and a read of
``TIME_NOW_NS`` takes its copy in that cycle.

A write of one to clear a status bit and a new event in the same cycle leave the bit set, so an event is never
lost between the read and the clear. A counter clear and a counted event in the same cycle leave the counter
at zero.

Configuration outputs
=====================

Every configuration output is the register field named in the register map and changes in the cycle after
the write takes effect. The reset values let the switch forward without software: VLAN 1 default on every
port, frames up to 2000 bytes, the identity PCP map, aging on, no lossless class, guaranteed minimums of 32
cells in every ibuf and obuf class and an increment of 1.875 ns per core cycle.

``time_set_valid`` is a one-cycle pulse in the cycle after a write of one to ``TIME_CTRL.SET`` takes effect, and
``time_set_value`` carries the set registers ``{seconds, nanoseconds, fraction}`` throughout.

MAC configuration
=================

``PORT_MAC_CFG`` of port p is carried to ``mac_cfg[p]`` in the MAC domain of the port by a bundle crossing. A
write marks the port's bundle as pending, and a pending bundle is sent as soon as the crossing is free. A
write that arrives while an earlier bundle is in flight is sent after it, so the MAC side always ends with the
last value written. ``PORT_STATUS.CFG_BUSY`` is set from the write until the bundle has been delivered.

Every bundle sent carries the register in bits 9:0 and has bit 31 set. The reset value of ``mac_cfg[p]`` is
0x00000200 (preemption off, transmission enabled) with bit 31 clear, so the MAC side can tell the reset
default from a delivered configuration.

The bundle is marked pending again in the cycle after ``port_rst_core[p]`` falls, whatever reset of the port
caused it. A reset of MAC domain p alone returns ``mac_cfg[p]`` to its reset value, and the value in the
register reaches the MAC side again a few MAC cycles after the port leaves reset. A write that lands in the
first cycle after the port leaves reset is sent after the resend and wins.

Table access
============

The tables of fdb (MAC, VLAN) and psfp (stream identification, stream filters) are read and written through
shadow registers. Software writes the entry or key to ``TBL_DATA0`` to ``TBL_DATA3`` and the index to
``TBL_INDEX``, then writes the table and operation to ``TBL_CMD``. The engine copies them and sends one
``tbl_cmd_valid`` pulse in the next cycle. The owner of the table answers with its done pulse, status, index
and data. The engine ignores done pulses of the unit that does not own the table of the command.

.. list-table::
   :header-rows: 1

   * - Step
     - Effect
   * - ``TBL_CMD`` written, engine idle
     - ``BUSY`` set and ``DONE`` cleared. ``tbl_cmd_valid`` in the next cycle with the shadow values.
   * - Owner answers
     - ``CODE`` and ``RESULT_INDEX`` loaded, then ``DONE`` set and ``BUSY`` cleared in the same cycle.
       ``IRQ_STATUS.TBL_DONE`` set.
   * - READ or LOOKUP answered with OK
     - The entry replaces ``TBL_DATA0`` to ``TBL_DATA3``. Other operations leave them as written.
   * - ``TBL_CMD`` written while ``BUSY``
     - Ignored. ``IRQ_STATUS.TBL_REFUSED`` set, which ``TBL_STATUS.REFUSED_CMD`` mirrors. The running command
       is not disturbed.
   * - Table 4 to 15
     - Completed by the engine with ``CODE`` refused and no command sent, within two cycles.
   * - No answer within 4,095 cycles
     - Completed with ``CODE`` refused and ``TIMEOUT`` set.

The shadow registers may be written while a command runs. The engine copied them when it started, and a
READ or LOOKUP overwrites them when it completes. Software therefore polls ``TBL_STATUS`` until ``BUSY`` is
clear, or waits for the interrupt, before it reads results or writes the next entry.

Counters
========

Each counter is a 32-bit register that adds one per event and wraps. Events are registered once before the
adders, so a read reflects the events up to two cycles before its sampling cycle. Every verdict of port p
counts in ``CNT_RX_FRAMES[p]``, and a verdict with its drop flag counts in ``CNT_DROP[p][reason]`` too. The
other counters count the one-cycle event pulses of ibuf, obuf, port_tx and fdb. Counters are cleared by a
core reset and by ``COUNTER_CTRL.CLEAR``.

The 64-bit counters of the architecture, kept in RAM and updated by increment pipelines, are not part of
this build. Their address window is reserved.

Interrupts
==========

``irq`` is a registered OR of the ``IRQ_STATUS`` bits enabled in ``IRQ_ENABLE``. The time stamp pending bit
follows the FIFOs and clears when the enabled FIFOs are read empty. The overflow bits are set by the
overflow pulses of the time unit and cleared by a write of one.

Time stamp and clock reads
==========================

A read of ``TS_POP[s]`` sends ``ts_rd_req`` with the port and direction of slot s in its sampling cycle. The
time unit removes the oldest entry of that FIFO and answers with ``ts_rd_valid`` and the record, bit 127 set if
an entry was there. The engine waits for the answer, returns the flag, message type and sequence ID, and
copies the time stamp into ``TS_NS`` and ``TS_SEC``.

A read of ``TIME_NOW_NS`` returns the nanoseconds of ``time_now`` in its sampling cycle and copies the seconds
and fraction of the same cycle, so the three words always describe one instant.

Reset
=====

``rst_core`` returns every register to its reset value, clears the counters, the interrupt status and a
running table command, and marks every MAC bundle pending. The slave answers no request until
``init_done`` is high. A request presented while ``init_done`` is low is taken in the first cycle in which
``init_done`` is high and then completes normally.

A port reset (``port_rst_core[p]`` with ``port_rst_mac[p]``) leaves every register, counter and the AXI4-Lite
slave untouched. It only clears the MAC side of the configuration crossing of port p and causes the resend
described above.
