=======
alk_csr
=======

The management unit holds the registers of the block behind an AXI4-Lite slave, drives the configuration
inputs of the other units, carries each port's MAC configuration into its MAC domain, runs the shadowed table
access engine, commits schedules, requests time steps, counts events in 64-bit counters and raises the
interrupt. Everything but the MAC-side half of the configuration
crossings runs on ``clk_core``. The register map is given in the register chapter of the interface
specification.

The unit is built from the modules below, all listed in ``rtl/csr/csr.f``. ``alk_csr`` itself only
assembles the register image, forms from it the words that a partial write leaves, and connects the others.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``alk_csr_axil``
     - AXI4-Lite slave, address decode, read sequencing of counters and time stamp pops, counter window
       selection
   * - ``alk_csr_regs``
     - Global registers, table shadow and status registers, interrupt status and enable
   * - ``alk_csr_time``
     - Time increment and set registers, time and time stamp copies, time stamp enables and overflow flags
   * - ``alk_csr_cfg``
     - Port and class configuration, MAC configuration bundles
   * - ``alk_csr_sched``
     - Commit, steps, schedule time, replica lock, schedule blocks and transmission selection words
   * - ``alk_csr_tbl``
     - Table access engine
   * - ``alk_csr_counters``
     - Event registers and the four counter groups, built from ``alk_csr_cnt_walk`` and
       ``alk_csr_cnt_ram``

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
   * - ``rvalid``, time stamp pops
     - Five cycles after the address handshake.
   * - ``rvalid``, fdb counters
     - Six cycles after the address handshake.
   * - ``rvalid``, stream filter and meter counters
     - Ten cycles after the address handshake.
   * - ``rvalid``, port and class counters
     - Eleven cycles after the address handshake.

A write of an unmapped or reserved address is answered with SLVERR and has no effect. A read of one is
answered with SLVERR and zero data.

A write keeps the bytes that its strobes leave out. Each register takes them from its own word of the
register image, so the write address only decodes which registers are enabled and never selects a word of
the image. A read address is decoded into its image word and its mapped flag as it is taken, and the
sampling cycle only selects that word. The transmission selection words are selected by port before the
word within the port.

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
``time_set_value`` carries the set registers ``{seconds, nanoseconds, fraction}`` throughout. A write sends
no pulse and sets ``STEP_STATUS.SET_REFUSED`` while ``COMMIT_STATUS.LEAD`` is set, while ``step_pending`` is
high, in the cycle of ``step_req``, while ``time_set_busy`` is high and in the two cycles after an accepted
set, before the time unit shows it on ``time_set_busy``. The next accepted set clears the flag. The time unit
therefore never sees a set while a step is pending or while an earlier set converts or is in its lead.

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

The tables of fdb (0 MAC, 1 VLAN), psfp (2 stream identification, 3 stream filters, 4 stream gate list pool,
5 meters, 8 stream gate parameters), sched (6 reservation table) and tsel (7 gate control lists, the sixteen
instances ORed into one answer at the top) are read and written through shadow registers. Software writes the entry or key to ``TBL_DATA0`` to ``TBL_DATA3`` and the index to
``TBL_INDEX``, then writes the table and operation to ``TBL_CMD``. The engine copies them and sends one
``tbl_cmd_valid`` pulse in the next cycle. The owner of the table answers with its done pulse, status, index
and data. The engine ignores done pulses of the unit that does not own the table of the command.

.. list-table::
   :header-rows: 1

   * - Step
     - Effect
   * - ``TBL_CMD`` written, engine idle
     - ``BUSY`` set, ``DONE`` and ``SHADOW_REFUSED`` cleared. ``tbl_cmd_valid`` in the next cycle with the
       shadow values.
   * - Owner answers
     - ``CODE`` and ``RESULT_INDEX`` loaded, then ``DONE`` set and ``BUSY`` cleared in the same cycle.
       ``IRQ_STATUS.TBL_DONE`` set.
   * - READ or LOOKUP answered with OK
     - The entry replaces ``TBL_DATA0`` to ``TBL_DATA3``. Other operations leave them as written.
   * - ``TBL_CMD`` written while ``BUSY``
     - Ignored. ``IRQ_STATUS.TBL_REFUSED`` set, which ``TBL_STATUS.REFUSED_CMD`` mirrors. The running command
       is not disturbed.
   * - ``TBL_DATA0`` to ``TBL_DATA3`` or ``TBL_INDEX`` written while ``BUSY``
     - Ignored and answered with OKAY. ``TBL_STATUS.SHADOW_REFUSED`` and ``IRQ_STATUS.TBL_REFUSED`` set.
   * - Table 9 to 15
     - Completed by the engine with ``CODE`` refused and no command sent, within two cycles.
   * - No answer within 4,095 cycles
     - Completed with ``CODE`` refused and ``TIMEOUT`` set.

``BUSY`` is high from the cycle after the ``TBL_CMD`` write through the cycle in which the answer is taken,
and the shadow registers take no write in that span. A READ or LOOKUP therefore always leaves the entry it
found, and software polls ``TBL_STATUS`` until ``BUSY`` is clear, or waits for the interrupt, before it writes
the next entry.

Schedules and steps
===================

Commit
------

A write of one to ``COMMIT_CTRL.COMMIT`` with a nonempty ``COMMIT_MASK`` is accepted only while no schedule
is pending, which is the rule for a commit that names a pending schedule and for one that does not. A
schedule is pending while its ``sch_pending`` input is high, and also from its accepted commit until that
input has risen and fallen. A schedule whose input has not risen 16 cycles after the write is taken to have
left pending, so an engine must raise it within 14 cycles of ``sch_commit_valid``. This covers the cycles in
which the engines have not yet seen the commit, so a second commit written right after the first is refused.

The accepted write adds the commit lead (``ALK_COMMIT_LEAD_NS``, 32,768 ns) to ``sched_now`` of the cycle in
which the write takes effect. The low word is added in that cycle and the high word with its registered carry
in the next, and ``sch_commit_valid`` is a one-cycle pulse in the cycle after that, with ``sch_commit_mask``
(bit s for schedule s) and ``sch_commit_time``. Both hold until the next accepted commit. The engines take
``adm_*`` of their schedule at the pulse, so software writes the admin words before the commit.

``IRQ_STATUS.COMMIT_DONE`` is set in the cycle after the last schedule of an accepted commit leaves pending.
A pulse of ``evt_change_error[s]`` from any engine sets the change error flag.

A commit is also refused while ``step_pending`` is high, in the cycle of ``step_req``, while ``time_set_busy``
is high, and in the two cycles after an accepted write of ``TIME_CTRL.SET``, before the time unit shows the
set on ``time_set_busy``. An accepted commit
sets ``COMMIT_STATUS.LEAD`` and keeps the low word of ``sched_now`` from the cycle of the write. The low
word is registered before the compare, so the bit clears two cycles after the first one in which
``sched_now`` less the kept word, a 32-bit difference, reaches the commit lead. A time set is refused while
the bit is set, so the difference never wraps. While the bit is set a step request is refused too, as below.
Without these refusals the engines could need the calculator for a commit and for a step or a set in turn
within one lead, which the lead does not cover for the calculator's worst queue.

Steps
-----

A write of one to ``STEP_CTRL.STEP`` sends a one-cycle ``step_req`` in the next cycle with
``step_req_offset``, the two ``STEP_OFFSET`` words, and clears ``STEP_STATUS.REFUSED``. While
``COMMIT_STATUS.LEAD`` is set the write sends no ``step_req``, sets ``REFUSED`` and, in the next cycle, the
interrupt bit ``STEP_REFUSED``. Otherwise the time unit decides whether the step is taken. ``evt_step_refused`` sets ``REFUSED`` and its interrupt bit, and
``evt_step_applied`` sets its interrupt bit. ``STEP_TIME`` follows ``step_at`` while ``step_pending`` is high
and keeps the last value after it. ``STEP_STATUS`` shows ``step_pending`` and ``sched_epoch`` directly.

A read of ``SCHED_TIME_LO`` returns ``sched_now[31:0]`` of its sampling cycle and copies ``sched_now[63:32]``
of the same cycle for ``SCHED_TIME_HI``.

A bit of ``REPLICA_UNLOCK`` is set in the cycle after ``replica_locked[p]`` falls. It is reset low, so a
replica that has never locked sets nothing.

Schedule blocks and transmission selection
------------------------------------------

The admin words of the schedule blocks are registers whose values go straight to ``adm_base``,
``adm_cycle``, ``adm_ext``, ``adm_len`` and ``adm_ctrl``, field s of each for block s. Block 1 has none and
drives zero. The operational words and ``SCHED_STATUS`` show the ``sch_*`` inputs of the read's sampling
cycle. The twelve transmission selection words of port p are registers driven onto ``cfg_tsel`` as written,
and ``TSEL_STATUS`` shows ``tsel_status``.

Counters
========

Counters are 64-bit values in four groups, each in one RAM behind ``alk_ram_1r1w``.

.. list-table::
   :header-rows: 1

   * - Group
     - RAM
     - Counters
     - Updated by
   * - per port
     - 32·``NUM_PORTS`` x 64
     - 32 slots per port, 27 used
     - walk over pending-increment registers
   * - per port and class
     - 32·``NUM_PORTS`` x 64
     - 4 per class
     - walk over pending-increment registers
   * - per stream filter
     - 1,024 x 384
     - 6 per filter, one 64-bit lane each
     - increment pipeline, one ``pst_data`` record per cycle
   * - per meter
     - 256 x 192
     - 3 per meter
     - increment pipeline, one ``pst_data`` record per cycle

Every event input is registered once. A group RAM is changed only by its increment pipeline, which takes
at most one update per cycle and reads, adds and writes back the whole word.

Increment pipeline
------------------

An update enters at stage 0, where the RAM read of its address is issued. The RAM registers its address,
write enable and data at its inputs, so a read returns two cycles after it is issued and a write lands in the
RAM one cycle after it is given. The input register keeps the address nets of the 48 register files of the
stream group off the critical path. Stage 1 registers the read data. Each 64-bit lane is then added in three
parts, each with the registered carry of the part below: stage 2 adds the increment to bits 15:0, stage 3
adds the rest of the increment and the carry to bits 39:16, and stage 4 carries into bits 63:40 and gives the
word to the RAM. Stages 5 to 8 keep the written word. No stage holds a carry chain longer than 24 bits.

A read issued at stage 0 misses the writes of the five updates ahead of it, so each part takes its base from
the youngest of them with the same address, or else from the RAM word. Stage 2 takes the low part from the
update 1 to 5 ahead (in stages 3 to 7). The middle part of the update just ahead is taken in stage 3, when
that update has formed it in stage 4, and the top part of the update just ahead in stage 4, from stage 5.
The other bases of the middle and top parts are taken in stages 2 and 3 from the updates 2 to 5 ahead. The
address compares are made in stage 1 and registered as a one-hot choice for every part. An update with the
clear flag takes zero as its base. The pipeline never stalls, so an update is never lost and back-to-back
updates of one counter each see the result of the one before.

Walked groups
-------------

The per-port and per-class groups see up to 26 and 4 updates per port in one cycle, from all ports at once.
Every counter of these groups has a pending-increment register. A walk visits one counter per cycle in
address order. In the visit the register's value goes into the pipeline as that counter's update and the
register restarts with the event of the same cycle, so no event is missed between the two.

A runt ends in ``alk_port_rx`` without a verdict and is reported by a pulse of ``rx_runt`` with
``rx_runt_error``. It counts as one received frame and one dropped frame, and under the drop reason
``RX_ERR`` when ``rx_runt_error`` is set, else under ``RUNT``. Its length is not reported, so it adds no
octets. A runt and a verdict of the same port can arrive in the same cycle, and both count. The received
frames, dropped frames and the two reason counters therefore take an increment of up to two per cycle.

The walk skips a cycle when a register read of its group waits for the RAM read port. A read holds the port
for one cycle and the next read of the slave starts at least four cycles later, so a counter is visited at
least once every 32·``NUM_PORTS``·4/3 + 1 cycles, 684 at 16 ports. With an event in every cycle, a frame
counter gathers at most 684 between visits and its 10-bit register holds 1,023. The four counters that take
two events per cycle gather at most 1,368 and have 11-bit registers, which hold 2,047. An octet counter
(received, transmitted and dropped octets) takes increments of up to 65,535, the largest length a verdict
carries, gathers at most 684·65,535 = 44,825,940 and its 26-bit register holds 67,108,863. No event is lost
at any event rate. An event reaches the RAM word within 684 + 7 cycles.

Register reads
--------------

A read of a counter in RAM sends the group, address and lane to the counters. In the walked groups the
walk leaves the next cycle free, and the read takes the RAM read port in that cycle. The stream and meter
groups cannot do the same, because psfp sends its records without back-pressure and may send one in every
cycle. Each of them therefore keeps a mirror RAM of the same size (1,024 x 384 and 256 x 192 bits), written
with every word the update pipeline writes and read only by register reads, which take its read port at
once. The read returns the RAM word as it was, so updates still in the pipeline are not in it. The low and
high words come from the same RAM read, and the high word is copied into ``CNT_HI``. Neither latency
depends on traffic.

Clear
-----

A clear, and a core reset, starts a sweep. In the walked groups the next 32·``NUM_PORTS`` visits write zero
and drop the pending value. In the stream and meter groups a zeroing update goes into the pipeline in every
cycle that has neither a record nor a waiting read, 1,024 and 256 updates in all. A counter is cleared at the
cycle its zeroing update enters the pipeline, and the clear is ordered with the counter's other updates
there. ``CNT_STATUS.CLEARING`` stays set until the last zeroing update is written. The fdb counters are
registers that a clear zeroes at once, and a clear wins over an event of the same cycle.

After a core reset the RAMs hold unknown values until the sweep, so the AXI4-Lite slave waits for the sweep
as well as for ``init_done``. With no events the sweep ends about 1,030 cycles after the reset is released.

Interrupts
==========

``irq`` is a registered OR of the ``IRQ_STATUS`` bits enabled in ``IRQ_ENABLE``. The time stamp pending bit
follows the FIFOs and clears when the enabled FIFOs are read empty. The overflow bits are set by the overflow
pulses of the time unit and cleared by a write of one. The write-one-to-clear bits of ``IRQ_STATUS`` are set
by one-cycle pulses (``evt_step_applied``, ``evt_step_refused``, ``psfp_evt_blocked``,
``fdb_evt_learn_drop``, any bit of ``evt_change_error``), by the commit and table events of this unit, and by
a rising edge of ``pps``. A pulse in the same cycle as the write of one leaves the bit set.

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

``rst_core`` returns every register to its reset value, starts the counter sweep, clears the interrupt
status and a running table command, and marks every MAC bundle pending. The slave answers no request until
``init_done`` is high and the counter sweep has ended. A request presented while ``init_done`` is low is taken in the first cycle in which
``init_done`` is high and then completes normally.

A port reset (``port_rst_core[p]`` with ``port_rst_mac[p]``) leaves every register, counter and the AXI4-Lite
slave untouched. It only clears the MAC side of the configuration crossing of port p and causes the resend
described above.

Ports for schedules and counters
================================

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Meaning
   * - ``ibuf_evt_class``, ``obuf_evt_class``, ``commit_class``, ``tsel_evt_hold_class``
     - in
     - 3·N
     - Class of the drop, discard, transmitted frame or held frame of the same cycle's pulse.
   * - ``ibuf_evt_pfc``, ``ibuf_evt_pause``, ``tsel_evt_hold``
     - in
     - N
     - One-cycle pulses counted per port or per port and class.
   * - ``rx_runt``
     - in
     - N
     - One-cycle pulse per runt ended in ``alk_port_rx`` (its ``evt_runt``).
   * - ``rx_runt_error``
     - in
     - N
     - Qualifies ``rx_runt``: the MAC flagged an error or a port reset cut the runt. Ignored without
       ``rx_runt``.
   * - ``commit_len``
     - in
     - 11·N
     - Length of the frame of ``commit_valid``.
   * - ``pst_valid``, ``pst_data``
     - in
     - 1, ``ALK_PST_W``
     - Per-stream record of a frame that matched a filter.
   * - ``psfp_evt_blocked``, ``pps``
     - in
     - 1
     - Interrupt sources.
   * - ``sched_tbl_*``, ``tsel_tbl_*``
     - in
     - as ``fdb_tbl_*``
     - Table answers of sched (table 6) and tsel (table 7).
   * - ``sched_now``, ``sched_epoch``, ``step_pending``, ``step_at``
     - in
     - 64, 4, 1, 64
     - Schedule time and step state of the time unit.
   * - ``evt_step_applied``, ``evt_step_refused``
     - in
     - 1
     - Step outcome pulses.
   * - ``time_set_busy``
     - in
     - 1
     - A time set is being converted, applied or is in its lead.
   * - ``replica_locked``
     - in
     - N
     - Lock of each time replica, core domain.
   * - ``step_req``, ``step_req_offset``
     - out
     - 1, 64
     - Step request pulse and signed offset.
   * - ``sch_commit_valid``, ``sch_commit_mask``, ``sch_commit_time``
     - out
     - 1, N+2, 64
     - Joint commit.
   * - ``sch_pending``, ``sch_oper_valid``, ``evt_change_error``
     - in
     - N+2
     - Per schedule s. Bit 1 of ``sch_oper_valid`` is not used.
   * - ``sch_change_time``, ``sch_oper_base``
     - in
     - 64·(N+2)
     - Per schedule s. Field 1 of ``sch_oper_base`` is not used.
   * - ``sch_oper_cycle``, ``sch_oper_ext``
     - in
     - 32·(N+2)
     - Per schedule s. Field 1 is not used.
   * - ``sch_oper_len``
     - in
     - 11·(N+2)
     - Per schedule s. Field 1 is not used.
   * - ``adm_base``, ``adm_cycle``, ``adm_ext``, ``adm_len``, ``adm_ctrl``
     - out
     - 64, 32, 32, 11 and 9 per schedule
     - Admin parameters of schedule s. Field 1 is zero.
   * - ``cfg_tsel``
     - out
     - 12·32·N
     - Transmission selection words, word w of port p at bits (12·p + w)·32.
   * - ``tsel_status``
     - in
     - 32·N
     - Transmission selection status of each port.

Verification
============

The unit testbench ``dv/csr/tb_csr.sv`` drives every input from its own models: table owners for the four
owning units, schedule engines that raise and drop pending after random delays, a time unit that takes or
refuses steps, and event sources. Expected counter values come from a count of the events the testbench
drove, expected registers from a register model written from the register map.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``csr_regs``, ``csr_regs_16``
     - Reset values, SLVERR of unmapped addresses, same-cycle access order, random writes and reads of every
       RW register against the model, configuration outputs including ``adm_*`` and ``cfg_tsel``.
   * - ``csr_strobes``, ``csr_strobes_16``
     - Every RW register filled with a value of its own, non-zero in every writable byte, then written with
       each of the 16 strobe patterns and read back after each write, every unstrobed byte keeping the
       register's own value. Configuration outputs after each register, no interrupt, table command,
       commit, step or time set started by a write, and every register read back at the end.
   * - ``csr_table``
     - Dispatch of tables 0 to 8 to their owners, stray answers ignored, tables 9 to 15 refused, busy
       refusal, done interrupt, time-out.
   * - ``csr_counters``, ``csr_counters_16``
     - Every counter of every group against the model after random traffic, runts included, and after
       every event in every cycle on every port, with one stream filter and one meter hit in every cycle.
       Refused selections.
       Clear with and without traffic. Carries of the low word in the stream and meter pipelines, in bursts
       of 1 to 5 updates with the carry at every position and in two updates 2 to 5 cycles apart. A 64-bit
       read of a walked counter taken while its low word carries, preloaded once a whole walk has taken the
       earlier increments into the RAM.
   * - ``csr_runt``, ``csr_runt_16``
     - Runts with and without the error flag, alone and in the same cycle as a verdict that passes or is
       dropped for a receive error, as a runt or for another reason, each checked against its expected
       change of the receive counters. The same cases back to back on every port. A runt and a verdict on
       every port in every cycle while counter reads stretch the walk, which overflows a 10-bit pending
       register at 16 ports.
   * - ``csr_long``, ``csr_long_16``
     - A passed and a too-long verdict of each of 2,048, 2,100, 4,096, 9,000, 20,000 and 65,535 bytes, each
       checked against its expected change of the receive counters. Verdicts of 65,535 bytes on every port in
       every cycle while counter reads stretch the walk, each port's received octets checked against the
       count of its verdicts.
   * - ``csr_commit``
     - Empty mask ignored, accepted commit with its mask and time across a carry of the low word, refusal
       while a schedule of the mask or another one is pending and right after a commit, done, a schedule that
       never raises pending, change error cleared from either register.
   * - ``csr_counter_latency``
     - Read latency of every counter group, the fdb counters and a register, with every event in every
       cycle on every port and a policer record in every cycle, spread over all filters and meters and then
       on one filter and meter. Every counter against the model afterwards.
   * - ``csr_commit_step``
     - A step request in a commit's lead refused with its status and interrupt bits and kept from the time
       unit, the lead bit against the schedule time around the commit time, a step after the lead taken, a
       commit while the step is pending refused, the step applied unchanged and a commit after it taken.
   * - ``csr_commit_set``
     - A time set in a commit's lead kept from the time unit and flagged in ``STEP_STATUS.SET_REFUSED``, a
       set after the lead taken and the flag cleared, commits in the set's lead and right after a set
       refused with their status and interrupt bits, and a commit after the lead taken. The time unit's
       ``time_set_busy`` is a stand-in, high for 400 cycles from the cycle after the set pulse. Before the
       commit and the set refused each other, the set in the lead reached the time unit and the commit in
       the set's lead was taken.
   * - ``csr_step``
     - Step request and offset, refusal while pending, applied step and epoch, step time, atomic schedule
       time read across a carry, replica unlock bits with their enable and interrupt.
   * - ``csr_sched``
     - Operational words and status of every schedule block, block 1, transmission selection status.
   * - ``csr_irq``
     - Every write-one-to-clear interrupt source set, masked, enabled, kept by a write to the other bits and
       cleared. The pulse per second counts its rising edge only.
   * - ``csr_cnt_ram``
     - The increment pipeline of one group alone (``dv/csr/tb_csr_cnt_ram.sv``), 16 counters of two lanes
       with 21-bit increments, against a plain model. 20,000 cycles of updates in 80% of the cycles, most on
       four counters so that every forwarding distance occurs, clears, reads while updates are in flight (each
       must equal the model after one of the seven most recent updates), preloads next to the carries out of bits 15,
       31 and 43, and a final read of every counter.
   * - ``csr_mac``, ``csr_time``, ``csr_reset``, ``csr_status``, ``csr_all``
     - MAC configuration crossing, time registers and time stamp pops, core reset with an access in the first
       cycle, status after reset, everything in one run.
