Registers
=========

Software reaches the block through the AXI4-Lite slave at byte addresses 0x0000 to 0xFFFF. Every register is
32 bits wide and word aligned, and the two low address bits are ignored. Byte strobes are honoured on every
writable register. A read or a write of an address that no register or reserved range below names is
answered with SLVERR, and a read returns zero with it. Reserved ranges are answered the same way. Writes to
read-only registers are answered with OKAY and change nothing. Bits not named in a table read as zero and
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
     - [0] ``CLEAR``, sets every counter to zero.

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
       table command completed. [3] ``TBL_REFUSED`` (W1C), a table command was written while the engine was
       busy.
   * - 0x0024
     - ``IRQ_ENABLE``
     - RW
     - 0x00000000
     - [3:0] one enable per ``IRQ_STATUS`` bit.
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
     - [0] ``SET``, loads the clock with the four set words together, in one ``time_set_valid`` pulse.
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
     - 0x02800300
     - [10:0] ``XOFF``, cell level at which PFC is asserted (``cfg_cell_xoff``). [26:16] ``XON``, cell level at
       which it is released (``cfg_cell_xon``). In PAUSE mode the class 0 levels apply to the total.
   * - 0x0308 + 0x10·c
     - ``CLASS_DESCS``
     - RW
     - 0x08000040
     - [11:0] ``MIN``, guaranteed descriptors (``cfg_desc_min``). [27:16] ``MAX``, most descriptors
       (``cfg_desc_max``).
   * - 0x030C + 0x10·c
     - ``CLASS_DESC_PFC``
     - RW
     - 0x05000600
     - [11:0] ``XOFF`` (``cfg_desc_xoff``). [27:16] ``XON`` (``cfg_desc_xon``), descriptor levels as for cells.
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
       replaces them with the entry found.
   * - 0x0410
     - ``TBL_INDEX``
     - RW
     - 0x00000000
     - [15:0] entry index for READ and WRITE.
   * - 0x0414
     - ``TBL_CMD``
     - RW
     - 0x00000000
     - [3:0] ``TABLE``: 0 MAC, 1 VLAN, 2 stream identification, 3 stream filter, 4 to 7 reserved, 8 to 15
       unused. [6:4] ``OP``:
       0 READ, 1 WRITE, 2 LOOKUP, 3 INSERT, 4 DELETE. A write with byte 0 enabled starts the command. The
       register reads back the last command started.
   * - 0x0418
     - ``TBL_STATUS``
     - RO
     - 0x00000000
     - [0] ``BUSY``. [1] ``DONE``, the last command completed. [3:2] ``CODE``: 0 OK, 1 not found, 2 full, 3
       refused. [4] ``REFUSED_CMD``, a copy of ``IRQ_STATUS.TBL_REFUSED``. [5] ``TIMEOUT``, the owner of the
       table did not answer. [31:16] ``RESULT_INDEX``, index returned by the command.

Counters
--------

Counters are 32 bits wide, count up by one per event and wrap. A read does not clear them, and
``COUNTER_CTRL.CLEAR`` clears all of them. Port p has its counters at 0x1000 + 0x80·p.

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
     - Verdicts for frames received on the port, whatever their outcome.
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
   * - +0x40 + 4·r
     - ``CNT_DROP[r]``
     - RO
     - 0x00000000
     - Verdicts of the port with the drop flag set and reason r, for r from 0 to 15: 1 receive error, 2 runt,
       3 too long, 4 unknown VLAN, 5 not a member, 6 empty mask, 7 maximum SDU, 8 stream blocked, 9 stream gate
       closed, 10 red. The others count nothing in this build.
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

Reserved ranges
---------------

The following ranges are kept for features that are not built yet. They answer SLVERR like unmapped
addresses.

.. list-table::
   :header-rows: 1

   * - Range
     - Kept for
   * - 0x0500 to 0x05FF
     - Schedule commit, base times, cycle times and cycle time extensions of the gate control lists, the
       reservation table and the stream gates.
   * - 0x0600 to 0x06FF
     - Credit-based shapers, per port and class.
   * - 0x0700 to 0x07FF
     - Hold advance, guard band and timed time steps.
   * - 0x0800 to 0x0FFF
     - Meters and stream gate status.
   * - 0x2000 to 0x3FFF
     - Per-stream counters and the 64-bit counter window.
   * - Tables 4 to 7
     - Stream gate lists, meters, reservation table and gate control lists, through the table access
       registers. Commands to them, and to tables 8 to 15, are refused.
