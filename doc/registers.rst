Registers
=========

Software reaches the block through the AXI4-Lite slave at byte addresses 0x0000 to 0xFFFF. Every register is
32 bits wide and word aligned, and the two low address bits are ignored. Byte strobes are honoured on every
writable register. A read or a write of an address that no register below names is answered with SLVERR,
and a read returns zero with it. Writes to read-only registers are answered with OKAY and change nothing. Bits not named in a table read as zero and
ignore writes. The C header ``sw/alk_regs.h`` carries the same offsets, masks and shifts.

The access codes are:

.. list-table::
   :header-rows: 1

   * - Code
     - Meaning
   * - RW
     - Read and write.
   * - RO
     - Read only.
   * - W1C
     - Read, and a write of one clears the bit. An event in the same cycle as the clear sets it again.
   * - WO
     - A write of one starts an action. The bit reads as zero.
   * - RP
     - Read only. The read removes the entry it returns.

Global registers
----------------

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x414C4B54
     - Block identifier.
   * - 0x0004
     - ``VERSION``
     - RO
     - see fields
     - [7:0] ``PORTS``, the ``NUM_PORTS`` of the build. [15:8] ``CLASSES``, 8. [31:16] ``VERSION``, 0x0001.
   * - 0x0008
     - ``CTRL``
     - RW
     - 0x00000001
     - [0] ``AGE_EN``, aging of learned MAC table entries (``cfg_age_enable``). [1] ``PAUSE_MODE``, the ibufs
       send PAUSE on total occupancy instead of per-class PFC (``cfg_pause_mode``).
   * - 0x000C
     - ``SCRATCH``
     - RW
     - 0x00000000
     - [31:0] free for software.
   * - 0x0010
     - ``AGE_PERIOD``
     - RW
     - 0x04A81800
     - [31:0] aging tick period of the MAC table in core cycles (``cfg_age_period``). The reset value is about
       146 ms.
   * - 0x0014
     - ``MGMT_MASK``
     - RW
     - 0x00000000
     - [15:0] ports that receive link-local frames (``cfg_mgmt_mask``).
   * - 0x0018
     - ``LOSSLESS_MASK``
     - RW
     - 0x00000000
     - [7:0] lossless classes, which are never dropped for space and drive PFC (``cfg_lossless_mask``).
       Before a bit is set, the lossy class maximums are lowered to a safe configuration (Lossless flow
       control).
   * - 0x001C
     - ``IBUF_SHARED``
     - RW
     - 0x00010300
     - [10:0] ``DE_LIMIT``, total ibuf cells above which drop-eligible frames are dropped (``cfg_de_limit``).
       [19:16] ``VOQ_ALPHA``, the dynamic VOQ limit is the free cell count shifted right by this value
       (``cfg_voq_alpha``).
   * - 0x0038
     - ``COUNTER_CTRL``
     - WO
     - 0x00000000
     - [0] ``CLEAR``, starts the sweep that sets every counter to zero (see Counters).

Interrupts
----------

``irq`` is high while any bit of ``IRQ_STATUS`` is set together with the same bit of ``IRQ_ENABLE``. It follows
the status one cycle later.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0020
     - ``IRQ_STATUS``
     - RO, W1C
     - 0x00000000
     - [0] ``TS_PENDING`` (RO), some time stamp FIFO enabled in ``TS_PENDING_EN`` holds an entry. [1]
       ``TS_OVERFLOW`` (RO), some overflow bit enabled in ``TS_OVERFLOW_EN`` is set. [2] ``TBL_DONE`` (W1C), a
       table command completed. [3] ``TBL_REFUSED`` (W1C), a table command or a table shadow register was
       written while the engine was busy. [4] ``COMMIT_DONE`` (W1C), every schedule of the last accepted
       commit has left pending. [5] ``COMMIT_REFUSED`` (W1C), a commit was refused. [6] ``CHANGE_ERROR``
       (W1C), a schedule engine reported a config change error, the same flag as
       ``COMMIT_STATUS.CHANGE_ERROR``. [7] ``STEP_APPLIED`` (W1C), a
       time step took effect. [8] ``STEP_REFUSED`` (W1C), a step request was refused. [9]
       ``REPLICA_UNLOCKED`` (RO), some bit of ``REPLICA_UNLOCK`` enabled in ``REPLICA_UNLOCK_EN`` is set. [10]
       ``STREAM_BLOCKED`` (W1C), a stream filter became blocked. [11] ``LEARN_DROPPED`` (W1C), the MAC table
       dropped a learn request. [12] ``PPS`` (W1C), a rising edge of the pulse per second. [13]
       ``PFC_FORCED`` (W1C), some port released a pause request change by force (Transmit pacing, interface
       specification), counted in the port's ``CNT_PFC_FORCED``.
   * - 0x0024
     - ``IRQ_ENABLE``
     - RW
     - 0x00000000
     - [13:0] one enable per ``IRQ_STATUS`` bit.
   * - 0x0028
     - ``TS_PENDING``
     - RO
     - 0x00000000
     - Bit 2p+d is set while the time stamp FIFO of port p and direction d (0 receive, 1 transmit) holds an
       entry.
   * - 0x002C
     - ``TS_PENDING_EN``
     - RW
     - 0x00000000
     - One enable per ``TS_PENDING`` bit.
   * - 0x0030
     - ``TS_OVERFLOW``
     - W1C
     - 0x00000000
     - Bit 2p+d is set when a time stamp was lost because that FIFO was full.
   * - 0x0034
     - ``TS_OVERFLOW_EN``
     - RW
     - 0x00000000
     - One enable per ``TS_OVERFLOW`` bit.

Time
----

The time of the block is ``{seconds[47:0], nanoseconds[31:0], fraction[31:0]}``, the fraction in units of
2\ :sup:`-32` ns.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0040
     - ``TIME_INCR_FRAC``
     - RW
     - 0xE0000000
     - [31:0] fraction part of the increment added every core cycle (``cfg_time_incr[31:0]``).
   * - 0x0044
     - ``TIME_INCR_NS``
     - RW
     - 0x00000001
     - [7:0] nanosecond part of the increment (``cfg_time_incr[39:32]``). The reset increment is 1.875 ns.
   * - 0x0048
     - ``TIME_SET_FRAC``
     - RW
     - 0x00000000
     - [31:0] fraction to set.
   * - 0x004C
     - ``TIME_SET_NS``
     - RW
     - 0x00000000
     - [31:0] nanoseconds to set.
   * - 0x0050
     - ``TIME_SET_SEC_LO``
     - RW
     - 0x00000000
     - [31:0] seconds to set, low word.
   * - 0x0054
     - ``TIME_SET_SEC_HI``
     - RW
     - 0x00000000
     - [15:0] seconds to set, high bits.
   * - 0x0058
     - ``TIME_CTRL``
     - WO
     - 0x00000000
     - [0] ``SET``, loads the clock with the four set words together, in one ``time_set_valid`` pulse. A
       step request, a commit and another set are refused from this write until the schedule time reaches
       the set time plus 32,768 ns. The write is refused while ``COMMIT_STATUS.LEAD`` or
       ``STEP_STATUS.PENDING`` is set, in the cycle after a step request, and in an earlier set's lead
       (``STEP_STATUS.SET_REFUSED``).
   * - 0x0060
     - ``TIME_NOW_NS``
     - RO
     - clock
     - [31:0] nanoseconds of the clock. The read also copies seconds and fraction of the same cycle into the
       three registers below.
   * - 0x0064
     - ``TIME_NOW_SEC_LO``
     - RO
     - 0x00000000
     - [31:0] seconds copied by the last read of ``TIME_NOW_NS``, low word.
   * - 0x0068
     - ``TIME_NOW_SEC_HI``
     - RO
     - 0x00000000
     - [15:0] seconds copied by the last read of ``TIME_NOW_NS``, high bits.
   * - 0x006C
     - ``TIME_NOW_FRAC``
     - RO
     - 0x00000000
     - [31:0] fraction copied by the last read of ``TIME_NOW_NS``.

Time stamp FIFOs
----------------

Each port has a receive and a transmit time stamp FIFO. Slot s = 2p+d names port p and direction d (0
receive, 1 transmit). A read of ``TS_POP`` of a slot removes the oldest entry of that FIFO and returns its
flag, message type and sequence ID, and copies its time stamp into ``TS_NS`` and ``TS_SEC``. A read of an
empty FIFO returns zero and sets the three copies to zero.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0070
     - ``TS_NS``
     - RO
     - 0x00000000
     - [31:0] nanoseconds of the last popped entry.
   * - 0x0074
     - ``TS_SEC_LO``
     - RO
     - 0x00000000
     - [31:0] seconds of the last popped entry, low word.
   * - 0x0078
     - ``TS_SEC_HI``
     - RO
     - 0x00000000
     - [15:0] seconds of the last popped entry, high bits.
   * - 0x0080 + 4s
     - ``TS_POP[s]``
     - RP
     - 0x00000000
     - [15:0] ``SEQID``, PTP sequence ID. [27:24] ``MSGTYPE``, PTP message type. [31] ``VALID``, an entry was
       returned. Slots 0 to 2·``NUM_PORTS``-1 exist.

Port configuration
------------------

Port p has eight words at 0x0100 + 0x20·p. Ports 0 to ``NUM_PORTS``-1 exist.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - +0x00
     - ``PORT_VLAN``
     - RW
     - 0x00000001
     - [11:0] ``DEFAULT_VID``, VID of untagged and priority-tagged frames (``cfg_default_vid``). [14:12]
       ``DEFAULT_PCP``, PCP of untagged frames (``cfg_default_pcp``).
   * - +0x04
     - ``PORT_MAX_LEN``
     - RW
     - 0x000007D0
     - [10:0] longest accepted frame in bytes, FCS included (``cfg_max_len``). The reset value is 2000.
   * - +0x08
     - ``PORT_PCP_MAP``
     - RW
     - 0x00FAC688
     - [3k+2:3k] class of frames with PCP k (``cfg_pcp_map``). The reset map is the identity.
   * - +0x0C
     - ``PORT_MAC_CFG``
     - RW
     - 0x00000200
     - [0] ``PREEMPT_EN``, preemption on. [8:1] ``PREEMPT_MASK``, classes sent on the preemptable channel. [9]
       ``TX_EN``, transmission enabled. The word is carried to the MAC domain of the port (``mac_cfg``) with
       bit 31 set.
   * - +0x10
     - ``PORT_STATUS``
     - RO
     - status
     - [0] ``CFG_BUSY``, ``PORT_MAC_CFG`` has not yet reached the MAC domain. [1] ``IN_RESET``, the core half
       of the port is in reset.

Class configuration
-------------------

Class c has four words at 0x0300 + 0x10·c for the ibuf limits, which every input applies, and one word at
0x0380 + 4·c for the obuf. Cell counts are 64-byte cells of the 1,024 per input and descriptor counts are
descriptors of the 2,048 per input.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0300 + 0x10·c
     - ``CLASS_CELLS``
     - RW
     - 0x04000020
     - [10:0] ``MIN``, guaranteed cells (``cfg_cell_min``). [26:16] ``MAX``, most cells of the class
       (``cfg_cell_max``).
   * - 0x0304 + 0x10·c
     - ``CLASS_CELL_PFC``
     - RW
     - 0x00800100
     - [10:0] ``XOFF``, cell level at which PFC is asserted (``cfg_cell_xoff``). [26:16] ``XON``, cell level at
       which it is released (``cfg_cell_xon``). In PAUSE mode the class 0 levels apply to the total. The
       reset levels, 256 and 128, suit one lossless class on a 100 m link (Lossless flow control).
   * - 0x0308 + 0x10·c
     - ``CLASS_DESCS``
     - RW
     - 0x08000040
     - [11:0] ``MIN``, guaranteed descriptors (``cfg_desc_min``). [27:16] ``MAX``, most descriptors
       (``cfg_desc_max``).
   * - 0x030C + 0x10·c
     - ``CLASS_DESC_PFC``
     - RW
     - 0x006000E0
     - [11:0] ``XOFF`` (``cfg_desc_xoff``). [27:16] ``XON`` (``cfg_desc_xon``), descriptor levels as for cells.
       The reset levels are 224 and 96.
   * - 0x0380 + 4·c
     - ``OBUF_MIN``
     - RW
     - 0x00000020
     - [9:0] cells of each obuf kept for the class (``cfg_obuf_min``).

Table access
------------

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0400 to 0x040C
     - ``TBL_DATA0`` to ``TBL_DATA3``
     - RW
     - 0x00000000
     - Entry bits [31:0] to [127:96], in the layout of the table. A completed READ or LOOKUP with status OK
       replaces them with the entry found. A write while ``TBL_STATUS.BUSY`` is set is refused.
   * - 0x0410
     - ``TBL_INDEX``
     - RW
     - 0x00000000
     - [15:0] entry index for READ and WRITE. A write while ``TBL_STATUS.BUSY`` is set is refused.
   * - 0x0414
     - ``TBL_CMD``
     - RW
     - 0x00000000
     - [3:0] ``TABLE``: 0 MAC, 1 VLAN, 2 stream identification, 3 stream filter, 4 stream gate list pool, 5
       meters, 6 reservation table, 7 gate control lists, 8 stream gate parameters, 9 to 15 unused. [6:4]
       ``OP``:
       0 READ, 1 WRITE, 2 LOOKUP, 3 INSERT, 4 DELETE. A write with byte 0 enabled starts the command. The
       register reads back the last command started.
   * - 0x0418
     - ``TBL_STATUS``
     - RO
     - 0x00000000
     - [0] ``BUSY``, from the cycle after the ``TBL_CMD`` write through the cycle in which the command
       completes. [1] ``DONE``, the last command completed. [3:2] ``CODE``: 0 OK, 1 not found, 2 full, 3
       refused. [4] ``REFUSED_CMD``, a copy of ``IRQ_STATUS.TBL_REFUSED``. [5] ``TIMEOUT``, the owner of the
       table did not answer. [6] ``SHADOW_REFUSED``, a write of ``TBL_DATA0`` to ``TBL_DATA3`` or
       ``TBL_INDEX`` was refused because the engine was busy, cleared by the next command started. [31:16]
       ``RESULT_INDEX``, index returned by the command.

Schedule control
----------------

Schedule s is 0 for the reservation table, 1 for the stream gates and 2+p for the gate control list of
port p. Schedule times are 64-bit counts of nanoseconds since the PTP epoch, split into two words.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0500
     - ``COMMIT_MASK``
     - RW
     - 0x00000000
     - [0] ``RESV``, the reservation table. [1] ``SGATE``, the stream gates. [16+p] ``GCL``, the gate
       control list of port p.
   * - 0x0504
     - ``COMMIT_CTRL``
     - WO
     - 0x00000000
     - [0] ``COMMIT``, commits the schedules of ``COMMIT_MASK`` together (see below).
   * - 0x0508
     - ``COMMIT_STATUS``
     - RO, W1C
     - 0x00000000
     - [0] ``PENDING`` (RO), some schedule is pending. [1] ``REFUSED`` (RO), the last commit was refused,
       until the next accepted commit. [2] ``CHANGE_ERROR`` (W1C), the flag of ``IRQ_STATUS.CHANGE_ERROR``.
       [3] ``LEAD`` (RO), the last accepted commit is in its lead. It is set in the cycle after the write
       takes effect and clears two cycles after the first one whose schedule time is at or past
       ``COMMIT_TIME``. A step request and a time set are refused while it is set.
   * - 0x050C
     - ``COMMIT_TIME_LO``
     - RO
     - 0x00000000
     - [31:0] CurrentTime of the last accepted commit, low word.
   * - 0x0510
     - ``COMMIT_TIME_HI``
     - RO
     - 0x00000000
     - [31:0] CurrentTime of the last accepted commit, high word.
   * - 0x0520
     - ``STEP_OFFSET_LO``
     - RW
     - 0x00000000
     - [31:0] low word of the signed 64-bit step in ns.
   * - 0x0524
     - ``STEP_OFFSET_HI``
     - RW
     - 0x00000000
     - [31:0] high word of the step.
   * - 0x0528
     - ``STEP_CTRL``
     - WO
     - 0x00000000
     - [0] ``STEP``, requests a step by ``STEP_OFFSET`` (``step_req``).
   * - 0x052C
     - ``STEP_STATUS``
     - RO
     - 0x00000000
     - [0] ``PENDING``, a step is pending. A commit is refused while it is set. [7:4] ``EPOCH``, the
       current time epoch. [8] ``REFUSED``, the last request was refused, because a step was pending, a
       commit was in its lead or a time set was in its lead. It is cleared by the next request that is taken.
       [9] ``SET_REFUSED``, the last write of one to ``TIME_CTRL.SET`` was refused because a commit, a step
       or an earlier set was pending or in its lead, and the clock was not set. It is cleared by the next
       set that is taken.
   * - 0x0530
     - ``STEP_TIME_LO``
     - RO
     - 0x00000000
     - [31:0] schedule time at which the pending or last step applies, in pre-step time, low word.
   * - 0x0534
     - ``STEP_TIME_HI``
     - RO
     - 0x00000000
     - [31:0] the same, high word.
   * - 0x0540
     - ``SCHED_TIME_LO``
     - RO
     - time
     - [31:0] schedule time of the master, low word. The read copies the high word of the same cycle into
       ``SCHED_TIME_HI``.
   * - 0x0544
     - ``SCHED_TIME_HI``
     - RO
     - 0x00000000
     - [31:0] high word copied by the last read of ``SCHED_TIME_LO``.
   * - 0x0548
     - ``REPLICA_UNLOCK``
     - W1C
     - 0x00000000
     - Bit p is set when the time replica of port p leaves lock.
   * - 0x054C
     - ``REPLICA_UNLOCK_EN``
     - RW
     - 0x00000000
     - One enable per ``REPLICA_UNLOCK`` bit.
   * - 0x0550
     - ``REPLICA_LOCKED``
     - RO
     - status
     - Bit p is set while the time replica of port p is locked.

A write of one to ``COMMIT_CTRL.COMMIT`` with an empty ``COMMIT_MASK`` does nothing. Otherwise the commit is
refused while any schedule is pending or a step is pending, in the cycle after a step request, and from a
write of one to ``TIME_CTRL.SET`` that is taken until the end of the set's lead, which sets ``REFUSED`` and
``IRQ_STATUS.COMMIT_REFUSED`` and sends nothing. A write of one to ``STEP_CTRL`` while
``COMMIT_STATUS.LEAD`` is set is refused in the same way (``STEP_STATUS.REFUSED``,
``IRQ_STATUS.STEP_REFUSED``) and never reaches the time unit. The time unit refuses a step in a time set's
lead (``TIME_CTRL``) with the same status and interrupt. A write of one to ``TIME_CTRL.SET`` while
``COMMIT_STATUS.LEAD`` or ``STEP_STATUS.PENDING`` is set, in the cycle after a step request, or from a taken
set until the end of its lead, is refused, sets ``STEP_STATUS.SET_REFUSED`` and never reaches the time unit.
These rules keep the cycle-start calculator's work for a step from queuing behind that of a commit or a set,
and the work for a commit from queuing behind that of a step or a set, because each lead covers one round trip of the calculator's worst queue and not two. An accepted commit clears ``REFUSED`` and, two cycles after the write takes effect, sends one
``sch_commit_valid`` pulse with the mask and a CurrentTime of the schedule time in the cycle the write took
effect plus 32,768 ns. A schedule counts as pending from its accepted commit until its engine's pending flag
has risen and fallen again. An engine must raise its flag within 14 cycles of the pulse, because a schedule
whose flag has not risen 16 cycles after the write counts as done. ``COMMIT_DONE`` is set in the cycle after
the last schedule of the commit stops counting as pending.

Schedule blocks
---------------

Schedule s has 16 words at 0x4000 + 0x40·s, for s from 0 to ``NUM_PORTS``\ +1. The admin words are carried
to the engines (``adm_base``, ``adm_cycle``, ``adm_ext``, ``adm_len``, ``adm_ctrl``), which take them when a
commit names their schedule. The operational words show the engine's outputs. Block 1, the stream gates,
has only ``SCHED_STATUS``, whose ``OPERATIONAL`` bit reads zero. The per-gate values are in table 8. Offsets
0x18 and 0x1C, and every offset of block 1 but 0x3C, answer SLVERR.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - +0x00
     - ``ADMIN_BASE_LO``
     - RW
     - 0x00000000
     - [31:0] AdminBaseTime, low word.
   * - +0x04
     - ``ADMIN_BASE_HI``
     - RW
     - 0x00000000
     - [31:0] AdminBaseTime, high word.
   * - +0x08
     - ``ADMIN_CYCLE``
     - RW
     - 0x00000000
     - [31:0] AdminCycleTime in ns.
   * - +0x0C
     - ``ADMIN_CYCLE_EXT``
     - RW
     - 0x00000000
     - [31:0] AdminCycleTimeExtension in ns.
   * - +0x10
     - ``ADMIN_LEN``
     - RW
     - 0x00000000
     - [10:0] AdminControlListLength.
   * - +0x14
     - ``ADMIN_CTRL``
     - RW
     - 0x00000000
     - [7:0] ``GATE_STATES``, AdminGateStates of a gate control list. [8] ``ENABLE``, GateEnabled of a gate
       control list, or the enable of the reservation table.
   * - +0x20
     - ``OPER_BASE_LO``
     - RO
     - engine
     - [31:0] OperBaseTime, low word.
   * - +0x24
     - ``OPER_BASE_HI``
     - RO
     - engine
     - [31:0] OperBaseTime, high word.
   * - +0x28
     - ``OPER_CYCLE``
     - RO
     - engine
     - [31:0] OperCycleTime in ns.
   * - +0x2C
     - ``OPER_CYCLE_EXT``
     - RO
     - engine
     - [31:0] OperCycleTimeExtension in ns.
   * - +0x30
     - ``OPER_LEN``
     - RO
     - engine
     - [10:0] OperControlListLength.
   * - +0x34
     - ``CHANGE_TIME_LO``
     - RO
     - engine
     - [31:0] ConfigChangeTime of the pending or last change, low word.
   * - +0x38
     - ``CHANGE_TIME_HI``
     - RO
     - engine
     - [31:0] the same, high word.
   * - +0x3C
     - ``SCHED_STATUS``
     - RO
     - engine
     - [0] ``PENDING``, ConfigPending (for block 1, some stream gate is pending). [1] ``OPERATIONAL``, an
       operational schedule is running.

Transmission selection
----------------------

Port p has twelve RW words at 0x4800 + 0x40·p + 4·w, w from 0 to 11, and ``TSEL_STATUS`` at +0x30. The block
stores the words as written, resets them to zero and carries them to the port's transmission selection as
``cfg_tsel`` word p·12+w. ``TSEL_STATUS`` shows ``tsel_status`` word p. The fields of both are those of the
transmission selection registers in the transmission selection specification. Offsets +0x34 to +0x3C answer
SLVERR.

Counters
--------

Every counter is 64 bits wide, counts up and never wraps in practice. Counters live in RAM and are updated by
the pipelines described in the specification of alk_csr. A read of a low word returns bits [31:0] and copies
bits [63:32] of the same value into ``CNT_HI``, so reading the low word and then ``CNT_HI`` gives one
consistent value. A read does not clear a counter. An update reaches a counter's RAM word within 700 core
cycles of its event.

``COUNTER_CTRL.CLEAR`` starts a sweep that clears each counter in turn. A counter is cleared at the cycle the
sweep reaches it. Events it counted before that cycle are lost with the old value, and later events count.
``CNT_STATUS.CLEARING`` is set until every counter has been cleared, which takes at least 1,024 cycles, and
reads of a counter during the sweep can return its value from before the clear. A core reset runs the same
sweep, and the AXI4-Lite slave accepts its first request once the sweep has ended and ``init_done`` is high.

Port p has a window of 32 words at 0x1000 + 0x80·p, word k holding the low word of per-port counter k. Words
11 to 15 answer SLVERR. The fdb counters at 0x1800 are 32-bit registers that wrap, and ``CLEAR`` zeroes them
at once.

The received and dropped octets, and the maximum SDU check behind the per-stream SDU counters, take the length
of a received frame whatever the port's maximum length. Lengths are measured up to 65,535 bytes, and a longer
frame counts as 65,535 bytes. A transmitted frame is never longer than the maximum length of its ingress port.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Counts
   * - +0x00
     - ``CNT_RX_FRAMES``
     - RO
     - 0x00000000
     - Frames received on the port, whatever their outcome. Every verdict and every runt counts.
   * - +0x04
     - ``CNT_TX_FRAMES``
     - RO
     - 0x00000000
     - Frames whose first beat the MAC of the port accepted (``commit_valid``).
   * - +0x08
     - ``CNT_IBUF_DROPS``
     - RO
     - 0x00000000
     - Frames of the port dropped by ibuf admission (``ibuf_evt_drop``).
   * - +0x0C
     - ``CNT_OBUF_DISCARDS``
     - RO
     - 0x00000000
     - Frames for the port discarded by its obuf (``obuf_evt_discard``).
   * - +0x10
     - ``CNT_RX_OCTETS``
     - RO
     - 0x00000000
     - Sum of the frame lengths of the received verdicts (``ALK_VER_LEN``). The length of a runt is not
       reported, so runts add nothing.
   * - +0x14
     - ``CNT_TX_OCTETS``
     - RO
     - 0x00000000
     - Sum of the lengths of the transmitted frames (``commit_len``).
   * - +0x18
     - ``CNT_DROP_FRAMES``
     - RO
     - 0x00000000
     - Verdicts of the port with the drop flag set, and runts.
   * - +0x1C
     - ``CNT_DROP_OCTETS``
     - RO
     - 0x00000000
     - Sum of the frame lengths of those verdicts. Runts add nothing.
   * - +0x20
     - ``CNT_PFC``
     - RO
     - 0x00000000
     - PFC requests raised by the ibuf of the port (``ibuf_evt_pfc``).
   * - +0x24
     - ``CNT_PAUSE``
     - RO
     - 0x00000000
     - PAUSE requests raised by the ibuf of the port (``ibuf_evt_pause``).
   * - +0x28
     - ``CNT_PFC_FORCED``
     - RO
     - 0x00000000
     - Changes of the port's ``pfc_req`` that transmission selection released by force, after 150 MAC cycles
       pending without room before the next opening (``tsel_evt_forced``).
   * - +0x40 + 4·r
     - ``CNT_DROP[r]``
     - RO
     - 0x00000000
     - Verdicts of the port with the drop flag set and reason r, for r from 0 to 15: 1 receive error, 2 runt,
       3 too long, 4 unknown VLAN, 5 not a member, 6 empty mask, 7 maximum SDU, 8 stream blocked, 9 stream gate
       closed, 10 red. The others count nothing in this build. A runt counts under 1 when the MAC flagged
       an error or a port reset cut it, and under 2 otherwise.
   * - 0x1800
     - ``CNT_LEARN``
     - RO
     - 0x00000000
     - Addresses learned by the MAC table.
   * - 0x1804
     - ``CNT_LEARN_DROPS``
     - RO
     - 0x00000000
     - Learn requests dropped.
   * - 0x1808
     - ``CNT_AGE``
     - RO
     - 0x00000000
     - Entries removed by aging.

Every counter is also reached through a window. ``CNT_SEL`` names a group, an index and a counter.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x2000
     - ``CNT_SEL``
     - RW
     - 0x00000000
     - [9:0] ``INDEX``. [20:16] ``COUNTER``. [26:24] ``GROUP``.
   * - 0x2004
     - ``CNT_LO``
     - RO
     - counter
     - [31:0] low word of the selected counter, with the high word copied into ``CNT_HI``. A selection that
       names no counter answers SLVERR.
   * - 0x2008
     - ``CNT_HI``
     - RO
     - 0x00000000
     - [31:0] high word copied by the last read of a counter's low word, through this window or a per-port
       window. Zero after a read of an fdb counter.
   * - 0x200C
     - ``CNT_STATUS``
     - RO
     - 0x00000000
     - [0] ``CLEARING``, the clear sweep is running.

.. list-table::
   :header-rows: 1

   * - Group
     - Index
     - Counters
   * - 0, per port
     - port, 0 to ``NUM_PORTS``-1
     - 0 to 10 and 16 to 31, as in the per-port window above.
   * - 1, per port and class
     - 8·port + class
     - 0 transmitted frames (``commit_class``), 1 ibuf drops (``ibuf_evt_class``), 2 obuf discards
       (``obuf_evt_class``), 3 frames held by a closed gate or the guard band (``tsel_evt_hold``).
   * - 2, per stream filter
     - filter, 0 to 1,023
     - 0 matching frames, 1 passing the stream gate, 2 not passing it, 3 passing the maximum SDU, 4 not
       passing it, 5 red frames. One record of ``pst_data`` counts in counter 0 and in one of 1 and 2 and of
       3 and 4 by its ``PASS`` and ``SDU_PASS`` bits, and in 5 if ``RED`` is set.
   * - 3, per meter
     - meter, 0 to 255
     - 0 green, 1 yellow, 2 red frames, by the ``COLOR`` of records with ``METER_EN`` set.
