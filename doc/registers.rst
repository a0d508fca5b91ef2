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
empty FIFO returns zero and sets the three copies to zero. A frame whose first beat is accepted while the
replica of its port is not locked gets no receive record. The receive stamps of a port become valid 2 to 3
MAC cycles after its ``REPLICA_LOCKED`` bit rises, so a frame whose first beat is accepted within 3 MAC
cycles after the rise may get no receive record.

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
     - Entry bits [31:0] to [127:96], in the layout of the table (Table layouts below). A completed READ or LOOKUP with status OK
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

Table layouts
~~~~~~~~~~~~~

An entry occupies bits [127:0] of ``TBL_DATA0`` to ``TBL_DATA3``, bits [31:0] in ``TBL_DATA0``. A WRITE ignores the bits
not listed below, and a READ returns them as zero. A command that a table refuses ends with ``CODE`` 3 and changes
nothing, and every table refuses an operation that its section does not list.

MAC table (table 0). READ and WRITE take the index ``{bank, set, way}`` in bits [12:0] (bank in [12], set in
[11:2], way in [1:0]). LOOKUP, INSERT and DELETE take the key (``MAC``, ``VID``) and return the index in
``RESULT_INDEX``. An index with bits [15:13] set is refused, and so is a WRITE of a valid entry whose key
another valid way of the set already holds. INSERT answers FULL when all four ways of the set hold other
keys, and LOOKUP and DELETE answer NOTFOUND when the key is absent. A key written by index outside its hash
set is never found by lookups.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [47:0]
     - ``MAC``
     - Station address, the first octet in [47:40].
   * - [59:48]
     - ``VID``
     - VLAN.
   * - [75:60]
     - ``MASK``
     - Port mask. A dynamic entry holds the one learned port.
   * - [76]
     - ``STATIC``
     - Static entry, never aged and never changed by learning.
   * - [77]
     - ``VALID``
     - Entry valid.
   * - [78]
     - ``ACTIVE``
     - Activity bit. A READ or LOOKUP returns it, and WRITE and INSERT set it as given (INSERT always sets it).

VLAN table (table 1). READ and WRITE take the VID as the index. An index above 4,095 is refused.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [15:0]
     - ``MEMBERS``
     - Member ports. Bits of ports at or above ``NUM_PORTS`` are ignored.
   * - [16]
     - ``LEARN``
     - Learning enabled.
   * - [17]
     - ``VALID``
     - Entry valid.

Stream identification (table 2). READ and WRITE take the index ``{set, way}`` below 2,048 (set in [10:2], way
in [1:0]) and do not check keys, so software that writes by index must keep each key in one way. LOOKUP
and DELETE take ``DA`` and ``VID``, INSERT takes ``DA``, ``VID`` and ``HANDLE``, and each returns the index of
the way used. INSERT overwrites the way that holds the key, otherwise it takes the lowest free way, and it
answers FULL when all four ways hold other keys. An index of 2,048 or more is refused.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [47:0]
     - ``DA``
     - Destination address, the first octet in [47:40].
   * - [59:48]
     - ``VID``
     - VLAN.
   * - [69:60]
     - ``HANDLE``
     - Stream handle, the index of the stream filter.
   * - [70]
     - ``VALID``
     - Entry valid.

Stream filters (table 3). READ and WRITE take the filter index below 1,024. An index of 1,024 or more is
refused. A WRITE loads the filter and sets or clears its blocked flag from ``BLOCKED``, and a READ returns
the flag in ``BLOCKED``.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [0]
     - ``VALID``
     - Filter valid.
   * - [1], [4:2]
     - ``PRIO_EN``, ``PRIO``
     - Match only frames of this PCP.
   * - [5], [13:6]
     - ``GATE_EN``, ``GATE``
     - Stream gate of the filter.
   * - [14], [22:15]
     - ``METER_EN``, ``METER``
     - Meter of the filter.
   * - [33:23]
     - ``SDU``
     - Maximum SDU in bytes, the frame length as in ``CNT_RX_OCTETS``. 0 sets no maximum.
   * - [34]
     - ``BLOCK_EN``
     - A frame over ``SDU`` blocks the stream.
   * - [35]
     - ``BLOCKED``
     - The stream is blocked.

Stream gate list pool (table 4). READ and WRITE take the pool index below 2,048, and the entries of a gate's
list are ``START`` to ``START + LEN - 1`` of its parameters. A WRITE is refused with bit 15 of the index set,
with an interval below 2,000 ns, while ``SCHED_STATUS.PENDING`` of block 1 is set and while a step is
pending. Software must not rewrite the entries of a running list.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [0]
     - ``OPEN``
     - Gate state of the entry.
   * - [3:1], [4]
     - ``IPV``, ``IPV_EN``
     - Internal priority value that the entry gives its frames.
   * - [63:32]
     - ``INTERVAL``
     - TimeInterval in ns, at least 2,000.
   * - [95:64]
     - ``OCTET_MAX``
     - IntervalOctetMax, 0 for no limit.

Meters (table 5). Index m below 256 holds the configuration of meter m, which READ and WRITE access, and
index 256 + m its state, which only READ accesses. A WRITE of a state index, or with bit 15 set, is refused.
A WRITE fills both buckets and sets ``LAST`` to the meter time of the write. Rates are in units of
2\ :sup:`-24` bytes per ns (10 Gb/s is 20,971,520), and buckets in 1/256 bytes.

.. list-table::
   :header-rows: 1

   * - Bits
     - Configuration (index m)
     - State (index 256 + m)
   * - [31:0]
     - ``CIR``
     - ``C``, committed bucket
   * - [63:32]
     - ``EIR``
     - ``E``, excess bucket
   * - [87:64]
     - ``CBS`` in bytes
     - ``LAST`` [127:64], meter time of the last frame
   * - [111:88]
     - ``EBS`` in bytes
     -
   * - [112], [113], [114]
     - ``CF``, ``COLOR_AWARE``, ``DROP_YELLOW``
     -
   * - [115], [116], [117]
     - ``MAFR_EN``, ``MAFR`` (MarkAllFramesRed), ``VALID``
     -

Reservation table (table 6). The index selects window [9:0]. A READ returns the window of the admin bank, or
of the operational bank when bit 15 is set. A WRITE always goes to the admin bank. The table refuses an index
with bits [14:10] set, a WRITE with bit 15 set, a WRITE while the reservation table's schedule is pending, a
duration below 32 ns, a reserved input at or above ``NUM_PORTS``, a valid field of an output at or above
``NUM_PORTS``, and two outputs that name the same reserved input.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [31:0]
     - ``DURATION``
     - Window length in ns, at least 32.
   * - [39:32]
     - ``CLASSES``
     - Classes that may use the reserved pairs, class c in bit 32 + c.
   * - [40 + 5o + 3 : 40 + 5o]
     - ``INPUT`` of output o
     - Input reserved to output o.
   * - [40 + 5o + 4]
     - ``RESERVED`` of output o
     - Output o has a reserved input in this window.

Gate control lists (table 7). The index holds the entry in [7:0] and the port in [11:8]. A READ returns the
entry of the admin list, or of the operational list when bit 15 is set. A WRITE always goes to the admin list.
The table refuses a READ with bits [14:12] set, a WRITE with bits [15:12] set, with an interval below 128 ns
or an operation of 3, and a WRITE while the port's schedule is pending.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [7:0]
     - ``GATE_STATES``
     - Gate of class c open when bit c is set.
   * - [9:8]
     - ``OP``
     - 0 SetGateStates, 1 Set-And-Hold-MAC, 2 Set-And-Release-MAC.
   * - [63:32]
     - ``INTERVAL``
     - TimeInterval in ns, at least 128.

Stream gate parameters (table 8). Gate g has word 0 at index 2g and word 1 at index 2g + 1. Index bit 15
reads the operational values instead of the admin values: word 0 then holds the base, cycle and extension in
force and word 1 the start, length, ``OPERATIONAL`` and the change time of the last change. A WRITE is refused
with bit 15 set, while ``SCHED_STATUS.PENDING`` of block 1 is set, for a word 0 with ``CYCLE`` below 2,000 ns
and for a word 1 whose list runs past entry 2,047 of the pool. A commit takes the admin values of every gate
whose words were written since its last commit.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Meaning
   * - 0
     - [63:0]
     - ``BASE``
     - AdminBaseTime in schedule time.
   * - 0
     - [95:64]
     - ``CYCLE``
     - AdminCycleTime in ns, at least 2,000.
   * - 0
     - [127:96]
     - ``EXT``
     - AdminCycleTimeExtension in ns.
   * - 1
     - [10:0], [23:12]
     - ``START``, ``LEN``
     - First pool entry and length of the list.
   * - 1
     - [24], [27:25], [28]
     - ``INIT_OPEN``, ``INIT_IPV``, ``INIT_IPV_EN``
     - AdminGateStates and AdminIPV.
   * - 1
     - [29]
     - ``ENABLE``
     - GateEnabled.
   * - 1
     - [30], [31]
     - ``INV_RX_EN``, ``OCTETS_EN``
     - GateClosedDueToInvalidRxEnable and GateClosedDueToOctetsExceededEnable.
   * - 1
     - [32], [33]
     - ``INV_RX``, ``OCTETS``
     - The two closing flags. A WRITE of one clears a flag.
   * - 1
     - [34], [35]
     - ``PENDING``, ``OPERATIONAL``
     - ConfigPending of the gate, and a list runs (read only).
   * - 1
     - [127:64]
     - ``CHANGE``
     - ConfigChangeTime of the pending or last change (read only).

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
       until the next accepted commit. [2] ``CHANGE_ERROR`` (W1C), the flag of ``IRQ_STATUS.CHANGE_ERROR``, set
       when a commit names a schedule that its engine refuses (see below). [3] ``LEAD`` (RO), the last accepted commit is in its lead. It is set in the cycle after the write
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

An engine refuses a schedule of an accepted commit, leaves that schedule unchanged and sets
``CHANGE_ERROR`` when:

* a reservation table or gate control list has ``ADMIN_CYCLE`` 0, enabled or not,
* a reservation table or gate control list is enabled with ``ADMIN_LEN`` 0, or a gate control list with
  ``ADMIN_LEN`` above 256,
* a stream gate written since its last commit is enabled with ``LEN`` 0 or a ``CYCLE`` below 2,000 ns (its
  word 0 never written), which refuses that gate alone,
* the change time of a reservation table or gate control list falls less than 64 ns ahead of the time up to
  which its engine has already prepared the schedule. The commit lead of 32,768 ns keeps this from
  happening for any commit that the register block accepts.

Unlike ConfigChangeError of IEEE 802.1Q, a base time in the past does not set ``CHANGE_ERROR``. A
reservation table length above 1,024 is not refused, and the walker then reads the windows modulo 1,024,
so software must not write one.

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
     - [31:0] ConfigChangeTime of the pending or last change, low word. From an accepted commit until the
       new change time is known, at most 720 core cycles after the ``COMMIT_CTRL`` write takes effect, it
       still reads the change time of the commit before (0 before the first), and it then holds still until
       the next accepted commit. A commit refused for ``ADMIN_CYCLE`` or ``ADMIN_LEN`` leaves it unchanged.
   * - +0x38
     - ``CHANGE_TIME_HI``
     - RO
     - engine
     - [31:0] the same, high word. The two words have no copy, so a read of both that spans the update can
       return one word of each change time.
   * - +0x3C
     - ``SCHED_STATUS``
     - RO
     - engine
     - [0] ``PENDING``, ConfigPending (for block 1, some stream gate is pending). [1] ``OPERATIONAL``, an
       operational schedule is running.

Transmission selection
----------------------

Port p has twelve RW words at 0x4800 + 0x40·p + 4·w, w from 0 to 11, and ``TSEL_STATUS`` at +0x30. The block
stores the words as written and resets them to zero, which gives no hold advance, no shaping and the guard
band for every frame. The port takes the fields below and ignores the other bits. After a change, and again
after every port reset, the fields are sent into the port's MAC domain together, and the port starts no frame
until they have arrived. Offsets +0x34 to +0x3C answer SLVERR.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Fields
   * - +0x00
     - ``TSEL_CTRL``
     - [0] ``GUARD_SKIP``. A preemptable frame may start though it does not end before its gate closes, when
       preemption is enabled and the MAC is held from the close on.
   * - +0x04
     - ``TSEL_ADVANCE``
     - [15:0] ``HOLD_ADVANCE`` and [31:16] ``RELEASE_ADVANCE``, in ns (see Schedules).
   * - +0x08, +0x1C
     - ``CBS_CTRL`` of shaper 0, 1
     - [0] ``ENABLE``. [6:4] ``CLASS``, the class shaped. The two shapers must name different classes.
   * - +0x0C, +0x20
     - ``CBS_IDLE`` of shaper 0, 1
     - [23:0] idleSlope in kbit/s.
   * - +0x10, +0x24
     - ``CBS_SEND`` of shaper 0, 1
     - [23:0] magnitude of sendSlope in kbit/s (portTransmitRate less idleSlope).
   * - +0x14, +0x28
     - ``CBS_HI`` of shaper 0, 1
     - [19:0] hiCredit in bits.
   * - +0x18, +0x2C
     - ``CBS_LO`` of shaper 0, 1
     - [19:0] magnitude of loCredit in bits.
   * - +0x30
     - ``TSEL_STATUS`` (RO)
     - [7:0] ``GATES``, the gate states in force. [8] ``HOLD``, ``tx_hold``. [9] ``READY``, the gate state,
       the configuration and a locked replica are present. [11:10] ``CREDIT_NEG``, bit 10 + s set while the
       credit of shaper s is below zero. [15:12] ``EPOCH`` of the replica. [23:16] ``FLUSHES``, channel
       flushes since the port reset, modulo 256. [28:24] ``EVENTS``, gate events held in the launcher's
       window. [31:29] ``FORCED``, forced releases of the pause request since the port reset, modulo 8. The
       word is copied from the MAC domain and is a few cycles old when read.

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
at once. ``CNT_LEARN`` and ``CNT_LEARN_DROPS`` show an event within 4 core cycles of the MAC table action that
makes it (the write that learns an entry, or the learn refused at a full queue or a full set), and
``CNT_AGE`` shows a removal within 20 core cycles of the write-back of the aging visit that removes it, with
an aging interval I of 20 cycles or more. A learn reaches its bank's action only after it has waited in the
learn queue, which takes 45 core cycles or more when a table command holds the bank and has no bound while
lookups saturate the bank.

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
       3 and 4 by its ``PASS`` and ``SDU_PASS`` bits, and in 5 if ``RED`` is set. Counter 2 also counts the
       frames of the filter dropped for a reason found before the gate (a receive error, a runt or too long
       frame, the VLAN checks, an empty mask, a blocked stream or the maximum SDU), whether or not the filter
       names a gate, unlike NotPassingFramesCount of IEEE 802.1Q. Counters 3 and 4 judge the maximum SDU
       alone, whatever other reason drops the frame, and counter 5 counts only frames that reached an
       enabled meter.
   * - 3, per meter
     - meter, 0 to 255
     - 0 green, 1 yellow, 2 red frames, by the ``COLOR`` of records with ``METER_EN`` set.
