=================================
Forwarding database (alk_fdb)
=================================

The forwarding database turns each frame header into a forwarding decision. It takes one header per cycle
from the ports in round-robin order, reads the VLAN table once and the MAC table twice (destination and
source address), and returns one lookup result per header in the order the headers were taken. It also
learns source addresses, ages dynamic entries, and serves the table access commands for the MAC table
(table 0) and the VLAN table (table 1).

The MAC table holds 8,192 entries in two banks. Each bank is a single-port RAM of 1,024 sets, and one set
word holds all four ways, so one access reads or writes a whole set. Lookups have priority over every
other access to a bank. Learning, aging and table access use the cycles that lookups leave free.

Ports
=====

``N`` is ``NUM_PORTS``. Header vectors are packed per port, with port ``p`` at ``[p*211 +: 211]``.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Meaning
   * - ``clk``, ``rst``
     - in
     - 1
     - Core clock and synchronous reset, active high.
   * - ``s_hdr_valid``, ``s_hdr_ready``
     - in, out
     - N
     - Header handshake per port. Ready is high for at most one port per cycle.
   * - ``s_hdr_data``
     - in
     - N*211
     - Header request (``ALK_HDR_*``).
   * - ``m_res_valid``, ``m_res_data``
     - out
     - 1, 219
     - Lookup result (``ALK_RES_*``). There is no ready, one result can leave every cycle.
   * - ``s_learn_valid``, ``s_learn_ready``, ``s_learn_data``
     - in, out, in
     - 1, 1, 64
     - Learn request (``ALK_LEARN_*``). Ready is high whenever the unit is out of reset and its init sweep
       is done.
   * - ``cfg_age_enable``, ``cfg_age_period``
     - in
     - 1, 32
     - Aging on, and the sweep period in core cycles.
   * - ``cfg_mgmt_mask``
     - in
     - 16
     - Ports that receive link-local frames.
   * - ``tbl_cmd_*``
     - in
     - 1, 4, 3, 16, 128
     - Table access command (valid pulse, table id, op, index, data).
   * - ``tbl_done``, ``tbl_status``, ``tbl_index``, ``tbl_rdata``
     - out
     - 1, 2, 16, 128
     - Answer to a command for table 0 or 1. ``tbl_done`` is a one-cycle pulse.
   * - ``evt_learn``, ``evt_learn_drop``, ``evt_age``
     - out
     - 1 each
     - Event pulses for the counters, one pulse per event.
   * - ``init_done``
     - out
     - 1
     - The init sweep has finished. Stays high until the next reset.

Lookup
======

Intake
------

A round-robin arbiter over the ``N`` header inputs takes at most one header per cycle. The taken header
is registered, its two keys are hashed in the next stage, and the issue stage then reads the banks. When
the destination and source keys fall in different banks, or in the same set of one bank, both are read in
one cycle. When they fall in different sets of the same bank, the destination set is read first and the
source set in the next cycle, and the intake takes no header in that extra cycle. The VLAN table is read
in the last read cycle of the frame.

Both tables answer two cycles after the read, because their address, enables and write data are
registered in front of the RAM macros, with one copy of the address for every eight macros. Their read
data is then registered, the four ways of each set are compared in the next stage, and the result is
formed and registered in the stage after that. When one bank is read twice, the destination word arrives
while the source read is still in flight and is held until the source word joins it.

.. list-table::
   :header-rows: 1

   * - Case
     - Result latency
     - Intake rate
   * - Destination and source in different banks, or in one set
     - 7 cycles
     - One header per cycle (533 Mpps)
   * - Destination and source in different sets of one bank
     - 8 cycles
     - One header per two cycles (266 Mpps)

The latency counts from the cycle in which the header handshake completes to the cycle in which
``m_res_valid`` is high. The worst case, 266 Mpps, is above the 238 Mpps of 64-byte frames on 16 ports.

Hash
----

The key is the 60-bit value ``{VID[11:0], MAC[47:0]}``, with the first address octet in ``MAC[47:40]``.
Bit ``i`` of the key is folded onto bit ``i mod 11`` of an 11-bit hash ``h``:

.. code-block:: text

   h = key[10:0] ^ key[21:11] ^ key[32:22] ^ key[43:33] ^ key[54:44] ^ {6'b0, key[59:55]}
   bank = h[10]
   set  = h[9:0]

The same function places learned and inserted entries and finds them in lookups. A MAC table index is
``{bank, set, way}`` (13 bits), so the index of an entry found by key is ``{h, way}``.

Result
------

The result is computed from the VLAN entry of the frame's VID, the destination entry if one matched,
``cfg_mgmt_mask`` and the ingress port ``p``. The first rule that applies decides the drop reason.

.. list-table::
   :header-rows: 1

   * - Condition
     - DROP
     - REASON
     - MASK
   * - VLAN entry not valid
     - 1
     - ``ALK_DROP_VLAN_UNK``
     - 0
   * - Port ``p`` not a member of the VLAN
     - 1
     - ``ALK_DROP_NOT_MEMBER``
     - 0
   * - Forwarding mask below is empty
     - 1
     - ``ALK_DROP_EMPTY_MASK``
     - 0
   * - Otherwise
     - 0
     - ``ALK_DROP_NONE``
     - forwarding mask

The forwarding mask starts from one of three sources:

* ``cfg_mgmt_mask`` when the destination is link-local (01-80-C2-00-00-00 to 01-80-C2-00-00-0F), whether or
  not the table holds it,
* the mask of the matching entry when the destination key is in the table (the learned port for a dynamic
  entry), for unicast and multicast destinations alike,
* the VLAN members otherwise, which floods unknown unicast, broadcast and multicast without an entry.

It is then limited to the VLAN members and to ports below ``NUM_PORTS``, and the ingress port is removed.
Note that the link-local mask is limited to the members too.

``LEARN`` is set when the VLAN entry is valid, its learning enable is set, the source address is unicast
(``SA[40]`` clear), the header is not marked ``ALK_HDR_SHORT`` and the station is new or has moved: the
source key is not in the table, or its entry is dynamic and holds another port than the ingress port. A
known station on its own port, or one on a static entry, only sets its activity bit, so it costs no learn
queue entry. ``LEARN`` does not depend on the drop decision. ``PORT``, ``DA``, ``SA``, ``VID``, ``PCP``,
``DEI``, ``EXPRESS``, ``TS``, ``TSNS`` and ``EPOCH`` are copied from the header.

A destination or source match sets the activity bit of the entry, except for a header marked
``ALK_HDR_SHORT``. Setting it costs no MAC table access.

Tables
======

VLAN table
----------

4,096 entries of 18 bits, indexed by VID, in one single-port RAM that answers two cycles after a read. The
lookup reads it once per frame. Table access uses the cycles in which no frame reads it.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 15:0
     - ``ALK_VLANE_MEMBERS``
     - Member ports.
   * - 16
     - ``ALK_VLANE_LEARN``
     - Learning enabled.
   * - 17
     - ``ALK_VLANE_VALID``
     - Entry valid.

MAC table
---------

Each bank word holds four entries of 78 bits, way ``w`` at bits ``[78*w +: 78]``, in the layout of the table
access data. The activity bits are kept apart, one per way, in flops.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 47:0
     - ``ALK_MACE_MAC``
     - Address.
   * - 59:48
     - ``ALK_MACE_VID``
     - VLAN.
   * - 75:60
     - ``ALK_MACE_MASK``
     - Port mask. A dynamic entry holds the one learned port.
   * - 76
     - ``ALK_MACE_STATIC``
     - Static entry. It never ages and learning never changes it.
   * - 77
     - ``ALK_MACE_VALID``
     - Entry valid.
   * - 78
     - ``ALK_MACE_ACTIVE``
     - Activity bit, in table access data only.

Within a set no two valid ways hold the same key. Learning and insertion keep this by reading the set
again when they write it, and a write by index that would break it is refused.

Maintenance steps
=================

Each bank has its own engine for the accesses that are not lookups: learns, sweep visits and table access
commands. An op reads its set in a cycle the lookups leave free and gets the data two cycles later. It
compares and decides in the next stage, and in the finish stage writes the set back (in a free cycle) if
it changed it. The activity bits of the set are read when the data arrives, and their writes land a cycle
after the finish stage, still before any later read of that set. The read data cannot wait, so a skid
register beside the compare stage takes it while that stage is held. A read is issued only when at most
one earlier op still needs the compare stage or the skid register, which keeps up to two reads in flight.
An op never reads while an older op of the same set is still in flight, so every op sees the writes of the
ops before it. An op finishes only when the events of the previous op have been sent.
The bound checker asserts that no more than two ops are ever in the read steps, the compare stage and the
skid register together, and that read data never finds the skid register occupied.

When several requests wait, a table access command goes first, then a sweep visit, then the learn queue. A
table access command is first counted in the cycle it reaches the bank, against the learns then in the
bank's learn queue or being pushed into it, and it is picked only once that many learns have been picked.
A learn that reached the bank before a command is therefore carried out before it, and one that arrives
later waits for it. With the queue full and the bank saturated by lookups, the 17 learns ahead of a command
take at most two free bank cycles each, inside the 4,095-cycle time-out of the register block as long as
the sweep visits, which go first, leave free cycles. That holds for I of 19 cycles or more. With a smaller
I a saturated bank can hold the learns and the command back until the time-out. The
bound checker keeps the arrival time of every queued learn and asserts that no command is picked ahead of
a learn that arrived before it.

Learning
--------

A learn request is registered, hashed and put into the learn queue of its bank (16 entries per bank). If
that queue is full, the request is dropped and ``evt_learn_drop`` pulses. A queued learn for port ``p``
then has one of these outcomes:

.. list-table::
   :header-rows: 1

   * - Set contents
     - Action
     - Event
   * - Static entry with the key
     - None
     - None
   * - Dynamic entry with the key, mask ``1 << p``
     - Activity bit set
     - None
   * - Dynamic entry with the key, another mask
     - Mask set to ``1 << p``, activity bit set
     - ``evt_learn``
   * - No entry with the key, a way free
     - Written into the lowest free way, activity bit set
     - ``evt_learn``
   * - No entry with the key, all four ways valid
     - None
     - ``evt_learn_drop``

Two learns of one new station from two ports therefore leave one entry, on the port learned last.

A learn needs one free bank cycle if it only refreshes and two if it writes. Under a storm of new stations that all hash to one bank at 238 Mpps, the lookups
use two of every 2.24 cycles of that bank, so most learns are dropped and counted, and the stations are
learned from their later frames. The lookups keep their full rate in every case.

Aging
-----

The sweep visits set ``k`` of both banks at its ``k``-th tick, counting ``k`` from 0 to 1023 and then
wrapping. Ticks come every ``I = max(1, floor(cfg_age_period / 1024))`` cycles while ``cfg_age_enable`` is
high, so a full sweep takes ``1024 * I`` cycles. The timer holds while aging is disabled. A visit waits
for its bank, and the next one starts once both banks have taken it. Ticks that arrive meanwhile are
counted as owed visits (``visits_owed_reg``), a count that saturates at seven, so the sweep catches up after a
wait of up to seven intervals and falls behind only while a bank stays saturated for longer.

A visit removes every valid dynamic entry of the set whose activity bit is clear, pulsing ``evt_age`` once
for each, and clears the activity bits it found set. An entry learned or last hit at time ``t`` is
therefore removed between ``1024 * I`` and ``2048 * I`` cycles after ``t``, later only by the waits above.
Learning, insertion and a write by index with ``ACTIVE`` set mark the entry active.

A hit counts from the cycle in which its lookup reads the set. The activity read of a visit sees every hit
of a lookup that read the set at least four cycles before the visit was picked. Later hits are kept with the
op as it moves through the read steps, the skid register, the compare stage and the finish stage, one way
mask for each. A lookup that reads the set after them but before the write-back hits the word the visit
read, so in the cycle before the visit can finish, the DA and SA keys of the lookups in stages 2 to 5 of
the same bank and set are compared with the four ways of that word (``alk_fdb_keep``), and the ways they
match are kept as well. The visit removes, and clears the activity bit of, only ways outside that mask, so
an entry hit by any lookup that read the set before the write-back stays with its activity bit set. The
compare takes the word of the op in the finish stage, or of the op in the compare stage when the finish
stage is empty or finishing, which is the only op that can write the set in the next cycle. Nothing waits
for lookups, so a visit to a set that a hot destination hits in every other cycle still finishes. The bound
checker keeps the last hit of every way and asserts that a visit that removes a way saw no hit of it from
the cycle after its pick to four cycles after its write-back.

Table access
============

A command for table 0 or 1 is answered by exactly one ``tbl_done`` pulse. Commands for other tables are
ignored. Only one command is handled at a time, and a command may wait for free bank cycles, so it never
delays a lookup. A command sent while the init sweep runs is answered after it.

.. list-table::
   :header-rows: 1

   * - Table, op
     - Input
     - Status and outputs
   * - 0, READ
     - index ``{bank, set, way}``
     - OK, entry with ``ACTIVE`` in ``rdata``. REFUSED when index bits 15:13 are not zero.
   * - 0, WRITE
     - index, entry in ``data``
     - OK. The way is replaced by the entry, and its activity bit is set to ``ACTIVE``. REFUSED when the
       index is out of range or when the entry is valid and another valid way of the set holds its key.
   * - 0, LOOKUP
     - key in ``data`` (MAC, VID)
     - OK with the index and entry, or NOTFOUND.
   * - 0, INSERT
     - key, ``MASK`` and ``STATIC`` in ``data``
     - OK with the index. An entry with the key is overwritten in its way, otherwise the lowest free way
       is used, and the activity bit is set. FULL when the set has no free way.
   * - 0, DELETE
     - key in ``data``
     - OK with the index and the removed entry, or NOTFOUND.
   * - 1, READ
     - index = VID
     - OK with the entry in ``rdata[17:0]``. REFUSED for an index above 4,095.
   * - 1, WRITE
     - index = VID, entry in ``data[17:0]``
     - OK. REFUSED for an index above 4,095.
   * - any other op
     -
     - REFUSED.

``tbl_index`` returns the index of the entry for table 0 and the command index for table 1. Nothing is
checked about the set in which a write by index places a key, and a key written outside its hash set is
never found by lookups.

An insert and a learn of the same key are handled in the order in which the bank engine takes them, and
the one that writes second wins, except that a learn never changes a static entry. An insert of a static
entry racing a learn therefore always leaves the static entry. An insert of a dynamic entry racing a learn
leaves the mask of whichever came second. The key is stored once in either case.

Init and reset
==============

After reset the unit clears all 1,024 sets of both banks and their activity bits, and writes the 4,096
VLAN entries, VLAN 1 with all ``NUM_PORTS`` ports as members and learning enabled and every other VLAN
invalid. This takes 4,096 cycles, after which ``init_done`` rises. Until then, and while ``rst`` is high,
``s_hdr_ready`` and ``s_learn_ready`` are low. A reset discards the headers and learns in flight without a
result.

Events
======

Every event pulses its output for one cycle, and events that happen in the same cycle are sent in
consecutive cycles. A learn request dropped at a full queue is sent at once, and the bank engines hold
their next op until their own events have been sent.

Measured results
================

.. list-table::
   :header-rows: 1

   * - Case
     - Result
   * - One header per cycle on every port, destination and source in different banks
     - 1,600 headers in 1,600 cycles
   * - One header per cycle on every port, destination and source in one bank
     - 1,600 headers in 3,198 cycles
   * - 238 Mpps, every frame a refresh learn of a known station
     - No learn dropped
   * - 238 Mpps, a new station in every frame, all keys in bank 0, 256 stations
     - No lookup delayed beyond 2 cycles, 57 learned and 199 dropped in the first round, all
       learned from later frames, no key stored twice
   * - 238 Mpps, a new station in every frame, keys in both banks, 600 stations
     - No learn dropped, on the test's seed and on seeds 2 to 7
   * - Aging every 16 cycles, four bursts of lookups in bank 0 that each hold the sweep for 80 cycles
     - At most four visits owed, all 208 planted entries removed, the last 9 cycles after its tick

The last case loads each bank to about 90 percent, so bursts could overflow a learn queue. A station whose
learn is dropped is learned from its next frame.

Synthesis of the 16-port unit for the ASAP7 slow corner gives 73,183 cells, of which 15,218 are registers
(8,192 of them activity bits), and 180 RAM macros. By the layout estimate of synthesis the 1.875 ns clock
is met with 28 ps to spare, and the longest path is the fanout of the init sweep into the activity bits.
