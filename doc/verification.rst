============
Verification
============

The top-level testbench drives ``alk_switch`` through its ports only. Frames are built in the testbench,
offered by MAC receive models, captured by MAC transmit models, and compared at the end of each test with the
outcome of a transaction-level reference model. The model and the tests are written from the interface and
unit specifications, not from the RTL. Unit testbenches sit beside their units under ``dv/`` and are
described in the unit specifications.

Testbench
=========

.. list-table::
   :header-rows: 1

   * - Component
     - File
     - Role
   * - Receive MAC model
     - ``dv/top/alk_mac_rx.svh``
     - One per port, on its own MAC clock. Offers frames on the receive channel at up to line rate, with the
       error flag at ``tlast`` and the express marker in ``tuser``. Acts as the PFC link partner and owns the
       port's MAC-domain reset.
   * - Transmit MAC model
     - ``dv/top/alk_mac_tx.svh``
     - One per port. Paces the express and preemptable channels as a 10GBASE-R MAC behind a merge sublayer,
       honors ``tx_hold``, inserts a control frame for every change of ``pfc_req``, can stop accepting
       (paused link) and captures every frame with its channel, the time of its first beat and the ideal
       PTP time of that beat.
   * - AXI4-Lite master
     - ``dv/top/alk_axil_master.svh``
     - Read, write and poll tasks with random delays of 0 to 3 cycles on every channel.
   * - Register names
     - ``dv/top/alk_regs.svh``
     - Offsets of the register map, by the names of ``sw/alk_regs.h``.
   * - Scoreboard
     - ``dv/top/alk_scoreboard.svh``
     - Runs the model over every frame offered and accounts for every frame captured.
   * - Environment and tests
     - ``dv/top/alk_env.svh``, ``dv/top/alk_tests.svh``
     - Resets, table and counter access, time stamp reads, traffic helpers and the test sequences, chosen by
       ``+test=NAME``.
   * - Reference model
     - ``dv/model/``
     - Frames, forwarding (VLAN, MAC table with learning, aging and static entries, link-local trap), the
       ideal PTP clock with timed steps, the schedule timeline (802.1Qbv list config with base time in the
       past and extension, the window of every slot, the gate state of every MAC cycle, the earliest start of
       every frame, credit of the shapers, joint commit) and policing (stream gates across steps, meters,
       maximum SDU, blocking, the per-stream counters and the values a counter read may return while
       records are still on their way).
   * - Top
     - ``dv/top/tb_top.sv``
     - Clocks, the DUT, interfaces, power-up reset and the watchdog.

``dv/top/tb_top.f`` builds the 4-port testbench and ``dv/top/tb_top16.f`` the 16-port one. Tests are
registered in ``dv/top/tests.mk``. Plusargs: ``+test=NAME``, ``+frames=N`` to scale a test, ``+timeout_us=N``
for the watchdog (3,000 us by default) and ``+verbose`` for the congestion, reset and time stamp details.

Clocks and power-up
-------------------

The core clock has a period of 1.875 ns. Every MAC clock has a nominal period of 6.4 ns with its own offset,
drawn between minus and plus 100 ppm, and its own phase, drawn over a whole period. The time precision is
1 fs so that the offsets hold exactly over a run. At power-up the core reset is held for 40 core cycles and
every MAC reset for 8 MAC cycles inside it.

Receive pacing
--------------

A receive model sends one beat per MAC cycle inside a frame. Between frames it counts the line bytes it owes:
eight for each beat, the valid bytes of the last beat plus 20 (preamble and minimum gap) at the end of a
frame, less eight per cycle. A new frame starts once at most four bytes are owed, which stands for a start
in lane 4 under the deficit idle count of IEEE 802.3 clause 46. One frame of L bytes therefore takes exactly
L + 20 byte times in the long run, and 64-byte frames alternate between 10 and 11 MAC cycles. Tests add random
idle cycles after each frame to set a lower load.

The receive model owns its port's ``mac_rst``. A test can have it raise the reset right after the edge that
accepts a given beat of a receive frame, or of a frame that the port's MAC takes on transmit, and ``tready``
must then already be low in the first cycle of that reset. The receive model checks every cycle that
``s_rx_tready`` is known and high outside reset, and low in every cycle after one in which its MAC domain was
in reset. Low ready is allowed for 16 MAC cycles after a MAC reset
ends and for 2,000 MAC cycles (12.8 us) after a core reset, which covers the initialization sweep. A frame
whose ``tready`` falls inside it is abandoned, as a MAC without a receive buffer would do, and the model
expects it to be dropped.

Transmit pacing
---------------

The transmit model accepts beats by the owed-byte rule of the interface specification (Transmit pacing),
cycle by cycle and with no freedom of its own. Express frames take the line first. With preemption enabled
in the model, a preemptable fragment of at least 64 bytes is cut at the next beat boundary for a waiting
express frame or ``tx_hold``, and each continuation fragment pays its own preamble. Because the rule leaves
the MAC no choice, its longest gap between frames, three idle cycles, is reached only through the lengths
of the frames before it. Tests with best-effort frames of every length reach it, and the model counts each
such gap that held back a frame already offered.

Each change of ``pfc_req`` queues a control frame with the new value. It starts once the line is free and no
preempted frame is left to finish, goes ahead of every frame not yet accepted and is paced as a 64-byte
frame. Only the rest of a preempted frame is accepted while a control frame waits. The model logs every
control frame with its value, the cycle of its change and its start, and records for every captured frame
the cycle in which its first beat was first offered. A frame offered before the cycle in which a change
reached ``pfc_req`` was decided before that change was released, and its control frame must not start
between that offer and the frame's first beat. A frame decided after the release allows for the control
frame and may wait behind it.

The model flags a beat on both channels in one cycle, ``tvalid`` falling inside a frame, ``tvalid`` in a
cycle after one in reset, and unknown ``tvalid``, ``tx_hold`` or ``pfc_req`` outside reset.

Egress utilization is the line time used (frame bytes, preamble, gap, preemption overhead and control
frames) divided by eight bytes times the number of MAC cycles of that port in the measuring window.

PFC link partner
----------------

The receive model of each port acts on the control frames that the transmit model of the same port logs.
Each control frame takes effect a number of MAC cycles after its first beat, drawn with the test's seed from
11 to 773 and never ahead of the control frame before it. The upper figure is the worst response of the
interface specification (Lossless flow control): the 64-byte control frame, the MAC, PHY and 100 m of
cable in each direction, and 60 pause quanta at the partner, 4,958.4 ns or 774 cycles, less one cycle
because the two models of a port see the same clock edge in either order. The lower figure is the control
frame itself. A test can fix every response at the worst (``+partner_worst``).

A class whose bit the last applied control frame set starts no new frame, and frames of other classes may
pass it, so order is kept only within a class. A frame already started is finished. Every control frame
that sets a class restarts its pause time of 65,535 quanta (524,280 cycles), and a pause that reaches it
expires, which the model counts. The MAC sends nothing while the port is held in reset, and the partner
takes the value of ``pfc_req`` in the first cycle after the reset even when the MAC logs no change.

Ideal PTP clock
---------------

The ideal clock is zero at the last core edge at which ``rst_core`` is sampled high and runs at the rate set
by ``TIME_INCR`` from then on. A rate change is applied to the ideal clock when the register write completes,
which misplaces it by a few core cycles and the clock by less than 0.01 ns at 200 ppm. A beat accepted at a
MAC edge belongs to the cycle that began at the edge before, and its time stamp is compared with the ideal
time of that earlier edge.

Reference model
===============

The model is given every frame that was offered, with the simulation time of its first and last accepted
beats, and predicts for each frame the set of egress port masks that the specification allows. An empty mask
is a drop and carries its drop reason.

.. list-table::
   :header-rows: 1

   * - Step
     - Rule
   * - Receive checks
     - A frame with the error flag, a frame cut short by a reset, a runt (under 64 bytes) and a frame over the
       port's maximum length are dropped, with this precedence.
   * - VLAN
     - VID and PCP come from the outer tag, or from the port default when the frame is untagged or priority
       tagged. An invalid VLAN drops the frame, and so does an ingress port that is not a member.
   * - Destination
     - A link-local destination (01-80-C2-00-00-0x) goes to the management mask. Any other destination goes
       to its table entry, unicast or group, and floods to the VLAN members on a miss.
   * - Egress mask
     - The mask is limited to the VLAN members and to the existing ports, and the ingress port is removed. An
       empty mask drops the frame.
   * - Learning
     - A frame that is not dropped, in a VLAN with learning enabled and with a unicast source address teaches
       its source address and VID the ingress port, after its last beat. A learn never changes a static entry.
   * - Aging
     - A dynamic entry is removed between 1,024 and 2,048 aging ticks after its last learn or hit, a tick
       being ``AGE_PERIOD / 1024`` core cycles, counted from the later of the last hit and the write of
       ``AGE_PERIOD``.
   * - Class
     - The class is the port's PCP map applied to the frame's PCP.
   * - Octets
     - A verdict adds the frame's length to ``CNT_RX_OCTETS``, and to ``CNT_DROP_OCTETS`` when it drops the
       frame. A frame cut by a reset is as long as the bytes it delivered, a runt adds nothing, and a frame
       longer than 65,535 bytes adds 65,535.

The scoreboard matches captured frames to offered frames by a sequence tag in the eight bytes before the FCS
and compares every byte. The congestion test also predicts input buffer admission exactly (see below).

Allowed freedoms
----------------

Where the specification leaves the outcome to timing, the scoreboard accepts each allowed outcome and nothing
else.

.. list-table::
   :header-rows: 1

   * - Case
     - Accepted outcomes
   * - A learn racing a later lookup of the same key
     - A learn is certain to be seen by frames that start 2 us or more after the learning frame ended, and is
       not seen by a frame that starts more than 1 us before that end. Between the two both the old and the
       new entry are accepted.
   * - A learning frame whose own outcome is uncertain
     - Its learn is treated as both made and not made by later frames.
   * - Learns during the learning storm
     - Learns of frames that end during the storm may be dropped, and ``CNT_LEARN_DROPS`` is not compared in
       that test. Everywhere else it must stay zero.
   * - An entry between its earliest and latest aging time
     - Both the entry and a flood are accepted, with 10% and 5 us of margin on the latest time for the waits
       of the sweep.
   * - Core reset
     - Frames that ended within 20 us before the reset started, or started before it ended, may be lost on
       any port. Tables return to their defaults at the end of the reset. Counters are not compared.
   * - Reset of MAC domain p
     - Frames from port p that ended within 2 us before the reset started, or started before it ended, may
       be lost. Copies for port p of frames that started between 20 us before the reset and 2 us after it may
       be missing, and in ``top_reset_leak``, whose stopped port holds older frames, from 400 us before it.
       Counters are not compared, except where a test names them.
   * - Lossy floods in ``top_pfc``, every frame in ``top_stress``
     - Each frame may be dropped whole by the input buffer, never in part, and every such drop must be
       counted in ``CNT_IBUF_DROPS``.

Checks
======

Every test ends with the same accounting:

* every captured frame carries a known sequence tag and is byte for byte the frame that was offered;
* no frame leaves twice on one port;
* within each input, output and class, frames leave in the order their first beats were accepted, across
  both channels;
* the set of ports each frame left on is one that the model allows, so every admitted frame left on each
  destination port and every dropped frame is one the model drops;
* every queued frame was offered and the outputs stayed quiet for 40 us before the end (longer than a
  replica takes to lock after a reset), so nothing is left inside;
* ``CNT_RX_FRAMES``, ``CNT_TX_FRAMES``, ``CNT_DROP[1]`` to ``CNT_DROP[6]`` and ``CNT_IBUF_DROPS`` of every port
  equal the scoreboard's counts, and ``CNT_LEARN_DROPS`` is zero;
* no AXI4-Lite response is an error.

A test fails if it checked no frame, and the watchdog fails a test that runs past its limit. ``TEST PASSED``
is printed only after the accounting.

A failing test is kept in the suite and listed in ``dv/known_failures.txt`` with the reason, so that it
still guards everything else it checks. Each such test prints, just before its verdict, one line that
describes its miss by the counts it measured, followed by the total of its errors (for example
``KNOWN-MISS: late=1 worst_ps=6840 lost=0 errors=1``). Any other failure changes the total, so the line
also changes. The file holds, beside each test, the text of that line after ``KNOWN-MISS:``, and the test
counts as a known failure only where its run printed exactly that text and failed in no other way. The
runner's full rule is part of its description on the Tools page. A change that moves the miss fails the test
until the line of a new run replaces the listed one.

.. list-table::
   :header-rows: 1

   * - Tests
     - Fields of the line
   * - ``top_uc1_*``
     - ``late``, the scheduled frames that start more than 6.4 ns from their gate opening, ``worst_ps``, the
       largest start error in picoseconds with its sign, and ``lost``, the scheduled frames never seen
   * - ``top_meet2_age_period``
     - ``trials``, the changes of ``AGE_PERIOD`` or ``AGE_EN`` made, ``missed``, the trials that raised an
       error, and ``intervals``, the three intervals in cycles of the first such trial that measured them
       (``none`` where there is no such trial)
   * - ``top_review_age_flood16``
     - ``aged``, the removals that ``CNT_AGE`` counted during the flood, and ``removed_after_learn_ns`` and
       ``removed_after_flood_ns``, when the untouched key was found gone after its learn and after the
       last flood frame. Both are -1 where the key was aged during the flood or was still present 20 us
       after it.

Tests
=====

All tests run on the 4-port build except those whose names end in 16 and ``top_flood15_lossless``. Seeds are
fixed in ``dv/top/tests.mk``. The status is that of the RTL at the time of writing, run with the bound checkers of
``dv/checkers.f``.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and checks
     - Covers
     - Status
   * - ``top_unicast``
     - Stations are taught by broadcast frames, then random unicast traffic of random sizes, tags, PCPs,
       express markers and PTP frames, one in twenty frames addressed to the sender's own port.
     - Forwarding, order, unmodified frames
     - Passes
   * - ``top_learning``
     - Stations are learned from the traffic itself, then one station moves to another port.
     - Learning, flooding on a miss, station move
     - Passes
   * - ``top_flooding``
     - Broadcast, multicast and unknown unicast from every port.
     - Flooding
     - Passes
   * - ``top_vlan``
     - VLANs 10, 20 (learning off) and 30 with partial membership, port 3 defaulting to VLAN 20, frames in
       these VLANs, VLAN 1 and an unknown VLAN.
     - VLAN filtering, unknown VLAN, not a member, empty mask
     - Passes
   * - ``top_static_link_local``
     - A static unicast entry with two ports, a static multicast entry, link-local frames with a management
       mask, a station that claims the static address from another port, then the delete of the static
       entry.
     - Static entries, link-local trap
     - Passes
   * - ``top_registers``
     - Reset values of the global, port and class registers, byte strobes, a write to a read-only register,
       reads and writes of reserved and unmapped addresses, and 24 writes and reads of one register offered
       0 to 3 cycles apart, each read checked against the order of its handshakes.
     - Register map, concurrent accesses
     - Passes
   * - ``top_register_strobes``
     - Every plain read/write register of the build (global, time, port, class, table shadow, counter
       selection, schedule control, schedule admin and transmission selection words) is given a fill whose
       writable bytes are non-zero and differ from the same bytes of the other fills. Each register then takes
       all 16 strobe patterns, the first with no byte strobed, and is read back after each write against the
       value computed from its writable bits. Each register is read before its own sweep and every register
       after the last sweep, so a write that lands in another register is seen. The clock is set again and
       the replicas must lock before traffic.
     - Byte strobes and write decoding of every writable register
     - Passes
   * - ``top_aging``
     - A 16,384-cycle aging period, active and silent stations, frames to both after 120 us. ``CNT_AGE`` must
       equal the number of silent stations.
     - Aging
     - Passes
   * - ``top_errors``
     - Frames with the error flag, runts, over-length frames and frames of 1,519 to 2,000 bytes among good
       frames. Errored and over-length frames carry new source addresses, and later frames to those addresses
       must flood.
     - Drops, learning only from error-free frames
     - Passes
   * - ``top_stress``
     - Every port near line rate with unicast, floods, errors and runts in all classes. A frame may be
       dropped by the input buffer only whole, and every such drop must be counted.
     - Mixed traffic under load
     - Passes
   * - ``top_learn_storm``, ``top_learn_storm16``
     - 64-byte frames at line rate, each with a new source address whose key falls in MAC table bank 0 (by
       the hash of the table, at most three per set), then each station again at a low rate, then unicast
       to every station. No frame may be lost or delayed into a drop, learns of the storm may be dropped,
       and every station must be reached by unicast at the end. On 16 ports this is 238 Mpps into one bank.
     - Review finding 9
     - Passes (16 ports: 261 learned and 395 dropped in the storm, all 640 learned afterwards)
   * - ``top_line_rate``, ``top_line_rate16``
     - 64-byte frames at line rate on every port of the 4-port and the 16-port build. Each round sends every
       input to a random derangement of the outputs, so that every output is offered exactly line rate. No
       drop is allowed and egress utilization must be at least 99% on every port.
     - Use case 3, first part
     - Passes
   * - ``top_congestion``
     - Output 2 stopped, input 0 sends it 90 spaced frames of class 0, three in ten drop eligible. The test
       computes the output buffer fill (class 0 takes a first cell while it reserves at most 256 cells) and
       the input buffer admission rules with the reset limits, and predicts every drop, which must match
       frame by frame and in ``CNT_IBUF_DROPS``. Output 2 then resumes.
     - Congestion drops
     - Passes
   * - ``top_egress_pause``
     - Output 2 stops accepting while a small backlog builds up, then resumes. Nothing may leave while it is
       stopped and nothing may be lost.
     - Paused link
     - Passes
   * - ``top_pfc``
     - Class 3 lossless, its cell XOFF raised to 1,000. Port 0 floods 64-byte frames at line rate with
       outputs 2 and 3 stopped, so each held frame takes one cell and two descriptors. PFC must be requested
       for class 3 only, the partner must stop within 4 frames before and 9 after frame 369 (257 frames
       taken by the output buffers, then XOFF at the reset level of 224 descriptors), and no frame may be
       lost. Then the same
       flood in lossy class 0.

       for class 3 only, the partner must stop within 4 frames before and 119 after frame 1,025 (257 frames
       taken by the output buffers, then XOFF at 1,536 descriptors). The 119 frames are the headroom of
       64-byte frames in the interface specification (Lossless flow control), which the partner's response
       can use up. No frame may be lost. Then the same flood in lossy class 0.
     - Use case 3, second part, review finding 3
     - Passes
   * - ``top_hotspot16``
     - 16 ports, class 3 lossless with its cell XOFF lowered to 200. Inputs 4 to 15 send class 3 frames of
       512 to 1,518 bytes at line rate to outputs 0 to 3, three inputs to each, while inputs 0 to 3 send light
       lossy traffic to the other outputs. Every hot input must request PFC for class 3 and for no other
       class, and no frame may be lost. The egress utilization of the four hot outputs, which are never
       stopped, is printed for 20 us of the load.
     - Use case 3, second part (four hotspot outputs)
     - Passes (hot outputs at 0.9970 worst and 0.9973 mean utilization)
   * - ``top_flood15_lossless``
     - 16 ports, class 3 lossless at the levels that the interface specification (Lossless flow control)
       gives for reset (cells 256 and 128, descriptors 224 and 96), written by the test, and the other
       classes limited to 67 cells and 3 descriptors each, inside the safe configuration for flooded frames.
       Inputs 1 to 15 broadcast 100 frames of 64 bytes each at line rate, so each frame takes one cell and 15
       descriptors. Every partner answers at its worst. Every input must request PFC for class 3 alone and no
       frame may be lost. The egress utilization of every output, none of them stopped, is printed.
     - Use case 3, second part, review finding 3, descriptor headroom
     - Passes (1,500 frames, 22,500 copies, none lost, all 15 inputs requested PFC, utilization 0.9993 worst
       and 0.9994 mean over 74.1 us)
   * - ``top_ptp_timestamps``
     - PTP event messages over Ethernet and IPv4/UDP at the nominal rate and at plus and minus 200 ppm. Every
       receive and transmit time stamp is read from the FIFOs and compared with the ideal clock.
     - Use case 4 (rate offsets)
     - Passes
   * - ``top_preempt_toggle``
     - Three inputs load port 1 with every class at about 80% while its preemption setting and mask change
       every 8 us. A class moves only once its frames in flight are done, so a frame received 1 us or more
       after a change must leave on the channel of that setting or of a later one in force before it starts.
     - Review finding 11
     - Passes
   * - ``top_reset_core``
     - Core reset in mid-traffic, a register read (``ID``) offered in the first cycle after it ends, traffic
       afterwards.
     - Review finding 1, core reset
     - Passes
   * - ``top_reset_mac``
     - Each MAC domain reset alone while a frame is on the wire in both directions of its port, a frame
       offered on that port in the first cycle after the reset ends.
     - Review finding 1
     - Passes
   * - ``top_reset_leak``
     - Output 2 stopped with a full output buffer and more frames for it waiting in the input buffer when
       its MAC domain is reset. The waiting frames must leave once the port sends again,
       ``CNT_OBUF_DISCARDS`` must count every frame lost, and the exact congestion round then runs into
       port 2 and into port 1, so a cell lost in either buffer shows as a wrong drop.
     - Review finding 1, no leak after a port reset
     - Passes
   * - ``top_random_init``
     - ``top_unicast`` with the switch started from a random two-state value in every register.
     - Control state is reset
     - Passes
   * - ``top_unicast16``
     - ``top_unicast`` on the 16-port build with 6 frames per port.
     - 16-port build
     - Passes
   * - ``top_register_strobes_16``
     - ``top_register_strobes`` on the 16-port build, 423 registers.
     - 16-port register map
     - Passes
   * - ``top_class_lanes``
     - A 1,518 B frame of class 6 and then a 64 B frame of class 7 from one input to one output, six
       rounds. The class 7 frame must leave first, because every class is its own lane and the scheduler
       serves the higher class first.
     - Review case R3, classes interleaved per input
     - Passes
   * - ``top_reset_keeps_config``
     - Preemption is set for classes 0 to 3 of one port, its MAC domain alone is reset, and the same
       traffic is sent again. Every frame must leave on its programmed channel in both rounds and the
       register must read back unchanged.
     - Review case R4, configuration resent after a MAC reset
     - Passes

The schedule tests check every crossbar slot against the model's window and every transmitted frame against
the model's gate states and earliest start. The policing tests run the policing model of
``dv/model/alk_psfp_model.svh``.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and checks
     - Covers
     - Status
   * - ``top_sched_tables``
     - Reservation windows and gate control list entries written, read back and refused (duplicate inputs,
       short windows and intervals, writes while pending).
     - Table access of the schedules
     - Passes
   * - ``top_resv_lend``
     - A reserved pair with an empty VOQ while best-effort traffic waits for the same output, then a scheduled
       cell.
     - Lending for one slot, pre-match in the next
     - Passes
   * - ``top_resv_early``
     - A scheduled frame that arrives one cell time before its window.
     - Corner case of the requirements
     - Passes
   * - ``top_resv_before``
     - A best-effort first cell granted to the output in the slot before a window.
     - Review case R6, the lock does not delay the reserved class
     - Passes
   * - ``top_resv_burst16``
     - All 16 inputs burst into one output as its window opens, 16 ports.
     - Reserved input crosses in the first slots
     - Passes
   * - ``top_resv_min``
     - Minimum windows (32 ns) at plus and minus 200 ppm, every slot checked at the crossbar.
     - Review finding 8
     - Passes
   * - ``top_resv_step``
     - Steps of +300 ns, -500 ns, +2,999 ns and +1 s landing inside open windows at plus and minus 200 ppm.
     - Review finding 5, windows follow the stepped time
     - Passes
   * - ``top_step_full_resv_forward``, ``top_step_full_resv_back``
     - A full reservation table of 1,024 windows (32 to 48 ns, then 63 windows of 32 ns before a last window of
       96 ns) and two timed steps, forward (about +1.2 ms and +80 us) or backward (about -42 us each),
       landing about 30 ns into window 1,023 and into window 0. Each step applies in a window that gives
       output 1 another input than its landing window does. Class 5 frames of 1,518 B from inputs 0 and 2
       to output 1 and from inputs 1 and 3 to output 0 end 230 ns before each step and 2 us after its
       landing, so both inputs of each output hold cells across the step, and every slot around them is
       checked against the window of its time. The first slot after the step must check both outputs, and
       the landing window and the seven after it must each have checked slots.
     - Use cases 2 and 4, steps at either end of a full table
     - Passes. Steps of +1,266,556 ns and +80,271 ns forward, -41,621 ns and -41,709 ns backward. The first
       slot after every step (5 to 7 ns after it) took the landing window with both outputs checked, the
       landing window and the seven after it each had checked slots, and of the 800 slots watched in each
       run none gave a reserved output with cells waiting to another input than its window. 41 s (forward)
       and 48 s (backward) of processor time in the Verilator build.
   * - ``top_step_full_gates_forward``, ``top_step_full_gates_back``
     - Full gate control lists of 256 entries on every port (cycle 39,648 ns), with a run of 63 entries of
       128 ns before the last one, and two timed steps, forward or backward, each applied 12 us into the part
       of the cycle where only classes 0 to 3 are open. The first lands in entry 255 and the second in entry
       0. One frame of each class 4 to 7 per port waits across each step. The frame of the class open at the
       landing must start after the step and fit in that entry, each of the others within 6.4 ns of its
       first opening after the step. Best-effort frames of classes 0 to 3 load every port, no frame may be on
       the line across a step unless its class is open at the landing, and every frame is checked against
       its gate.
     - Use cases 2 and 4, steps at either end of full gate lists
     - Passes. Steps of +1,245,782 ns and +56,804 ns forward, -22,954 ns and -62,140 ns backward. The frame
       of the class open at the landing started 76 to 95 ns after it on every port, and every frame waiting
       for an opening after a step started within 6.4 ns of it (worst -3.55 ns forward, -2.69 ns
       backward). 55 s (forward) and 51 s (backward) of processor time in the Verilator build.
   * - ``top_sched_time``
     - Steps forward and backward under traffic at plus and minus 200 ppm, time stamps against the ideal
       clock.
     - Use case 4
     - Passes
   * - ``top_sched_change``
     - Reservation table and gate lists committed together with a base time in the past and extension active,
       checked slot by slot and frame by frame.
     - Use case 2, review finding 2
     - Passes (29 class 7 windows, worst start error -3.24 ns)
   * - ``top_sched_change_bases``
     - Two schedules with different base times committed together.
     - Use case 2
     - Passes
   * - ``top_sched_change_cut``
     - A change that truncates the last old cycle.
     - Use case 2
     - Passes
   * - ``top_uc1_guard16``, ``top_uc1_preempt16``
     - All 16 ports at 100% best-effort load of 64 to 1,518 B frames and 2,000 scheduled frames on eight
       streams, once with the guard band and once with preemption; start error and loss printed. An input
       starts a best-effort frame only where it ends before the next scheduled frame is due, and every
       scheduled frame must start at its input within five MAC cycles of its due time.
     - Use case 1, review finding 6
     - Run in the simulator under ``make test`` and in the 16-port Verilator build under ``make test-long``.
       Both pass: worst start error -3.74 ns with the guard band and -3.73 ns with preemption, none late
       or lost, no scheduled frame offered late at its input
   * - ``top_uc1_pfc_guard``, ``top_uc1_pfc_preempt``
     - Use case 1 on the 4-port build with 400 scheduled frames on two streams, once with the guard band and
       once with preemption. Class 3 of the best-effort load is lossless with XOFF at 8 cells and XON at 4,
       so every input, those of the scheduled outputs included, pauses and releases its partner throughout.
       The lossy classes are limited to 80 cells and 200 descriptors each. Every scheduled frame must start
       within 6.4 ns and none may be lost, no lossless frame may be lost, and each scheduled output must
       pause and release class 3 at least twice. The interrupt must agree with the forced release counters.
     - Use case 1 with PFC on the scheduled ports
     - Both pass: worst start error -3.70 ns with the guard band and -3.71 ns with preemption, none late or
       lost, no forced release.
   * - ``top_gate_guard``
     - A 1,518 B best-effort frame that would overlap a window, held back by the guard band, and with
       preemption started and preempted through hold.
     - Corner case of the requirements
     - Passes
   * - ``top_gate_flush``
     - A preemptable frame whose gate closes while an express frame holds the line. Each class 0 frame must
       start in the first class 0 window, its own or a later one, in which the frames already on the line
       leave it room by the launcher's rules, and no later than the gate rule lets it start in that window
       (R + 6.4 D + 11 < C, with its first beat two MAC cycles after the decision and 2 ns for the replica's
       error).
     - Review case R1
     - Passes (8 channel flushes, every class 0 frame in its own window, none late)
   * - ``top_control_held``
     - Port 1 holds its MAC for 8 us in every 12 us with a 1518-byte class 0 frame cut and held, express
       frames and changes of ``pfc_req`` in the hold. Every control frame must start within 194 MAC cycles
       of its change plus 12 for each control frame ahead.
     - Review case R10
     - Passes (24 control frames, all between fragments, worst 198.4 ns)
   * - ``top_gate_mac_reset``
     - A MAC reset of one port in the middle of a long closed interval.
     - Review case R4, gate part
     - Passes
   * - ``top_gate_preempt_toggle``
     - Preemption switched on and off under traffic with gate lists.
     - Review finding 11
     - Passes
   * - ``top_cbs``
     - Two shaped classes of one port against their idle slopes.
     - Credit-based shapers
     - Passes
   * - ``top_runt_storm``
     - Runts shorter than 64 B back to back at line rate on every port between good frames.
     - Runts dropped and counted, frames around them intact
     - Passes
   * - ``top_psfp_uc5``
     - A camera stream sends oversize frames, frames outside its stream gate's open intervals and frames above
       its rate, beside three good streams.
     - Use case 5
     - Passes
   * - ``top_psfp_gate_edges``, ``top_psfp_gate_edges16``
     - 32 gates on 32 streams, frames stamped 8 to 100 ns either side of opens and closes.
     - Review finding 4
     - Passes (16-port run not finished at the time of writing)
   * - ``top_psfp_line_rate``, ``top_psfp_line_rate16``
     - 64 B frames at line rate on every port, all metered.
     - Review finding 10
     - Passes
   * - ``top_psfp_short_gate``
     - Stream-gate intervals and cycles at the 2,000 ns minimum, and below it refused.
     - Review case R5
     - Passes
   * - ``top_psfp_counters``
     - Random traffic, then every 64-bit counter read atomically and compared with the model, cleared and
       compared again.
     - Counters
     - Passes
   * - ``top_psfp_irq``, ``top_psfp_irq_learn``, ``top_psfp_irq_learn16``
     - Every interrupt source set, enabled, disabled and cleared. The learn storm of ``top_psfp_irq_learn16``
       must drop learns and raise the learn-drop interrupt. On 4 ports a storm frame comes every 8.96 core
       cycles, which leaves room for its three MAC table bank cycles, so ``top_psfp_irq_learn`` must drop no
       learn and leave the interrupt clear.
     - Interrupts
     - Passes

The tests below check the rules for control frames, counter reads and time steps against pending
changes, and the accesses right after each reset. Each status gives the outcome with the RTL changes made
for the test's rule, and the failure seen without them.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and checks
     - Covers
     - Status
   * - ``top_gate_pfc``
     - Port 1 runs a 3 us gate list with a 400 ns class 7 window under best-effort load of every length from
       inputs 2 and 3, and input 0 sends a class 7 frame for every window. Class 3 is lossless with its cell
       XOFF at 1 and XON at 0, so each lossless frame into port 1 raises and lowers ``pfc_req`` of port 1. The
       end of that frame sweeps the window in steps of 45 ns, 30 rounds in PFC mode and 30 in PAUSE mode.
       Every frame on port 1 must start with its gate open and end before its close, and every class 7 frame
       must start within 6.4 ns of its opening, with no allowance for control frames. No control frame may
       start while a frame decided before its release is offered and not yet accepted.
       Each control frame must start within 254 MAC cycles of its change, plus 12 for each one ahead of it.
       Where the next round's frame comes later, ``pfc_req`` must return to zero within 1,000.3 ns of the
       lossless frame's first beat at port 2, which follows the input buffer's XON decision, and its control
       frame must start within 2,715.5 ns of it (the worst delay of the interface and one MAC cycle of
       sampling). Best-effort frames of 1,518 bytes last longer than 150 MAC cycles, so the list does not
       meet the schedule condition of the interface. ``CNT_PFC_FORCED`` is therefore read: it must be zero on
       the other ports and agree with ``IRQ_STATUS.PFC_FORCED``, a class 7 frame may start one control frame
       late only after a control frame changed within 960 ns before its opening, no more such frames than
       forced releases, and the channel flushes in ``TSEL_STATUS`` may number at most two per forced
       release. Control frames must carry
       class 3 alone in PFC mode and all classes in PAUSE mode, at least one must start in the microsecond
       before an opening, and the MAC's three-cycle gap must have held back a waiting frame. In PAUSE mode
       input 0 pauses its own partner while it holds a class 7 frame, so that partner answers within 64 MAC
       cycles. With responses drawn up to the worst, three class 7 frames missed their windows.
     - Control frames against gates, transmit pacing
     - Passes (87 class 7 frames, worst start error -3.63 ns, none late, 2 forced releases, no channel
       flush, no control frame ahead of a frame decided before its release, 52 rounds checked for XON)
   * - ``top_gate_fit``, ``top_gate_fit_preempt``
     - Port 0 runs a gate list of sixteen 128 ns entries that alternate class 7 alone and classes 0 to 6,
       with its base time in the past. Input 1 keeps 16 to 20 class 7 frames of 64 bytes in flight to port 0,
       and inputs 2 and 3 keep 8 to 12 best-effort frames of 64 to 80 bytes each, so a best-effort window
       holds one such frame but never two. Over 600 class 7 openings, every opening at which a class 7 frame
       waits must see a class 7 start within 6.4 ns of it. A frame counts as waiting when its last beat was
       received at least 1 us before the opening and it has not started before it, because the interface
       gives no latency into the output buffer. No frame may start with its gate closed, and every frame
       must be decided (two MAC cycles before its first beat was offered) so that it ends 11 ns before its
       close by the duration rule. The second test makes classes 0 to 6 preemptable.
     - Guard band and start bound with frames fetched ahead into short windows
     - Both pass (599 openings with a frame waiting, none late, worst start error -1.33 ns and -3.73 ns)
   * - ``top_counter_latency``, ``top_counter_latency16``
     - 64 B frames at line rate on all 4 or 16 ports, each on a metered stream of its own, while stream and meter
       counters are read at random through the counter window. Every low-word read is timed from the address
       handshake to the first edge with ``rvalid`` high and must take the 10 cycles of the interface. Every
       value must lie between the model's count of frames whose statistics record reached the counter, by the
       update time of the register map, before the address handshake and its count of frames that may have
       reached the join by the data handshake. Every counter is then compared with the model.
     - Counter read latency under the heaviest statistics load
     - Passes (16 ports: 116 reads, each of 10 cycles; 4 ports in the Verilator build: 117 reads, each of 10
       cycles). Without the register block's changes reads took up to 11
       cycles.
   * - ``top_sgate_step``
     - 16 stream gates, each on one stream, four streams from each port. A forward step jumps over a pending
       change of twelve gates to 7 us after it, and frames stamped from 100 ns after the landing must get the
       new lists' states there, at least one of them where the old list differs. The other four gates are then
       enabled closed by a commit with a far change time, and a backward step requested after the lead lands
       12 us before its CurrentTime. Frames stamped before CurrentTime must find those gates open and frames
       after it closed. Every verdict and counter is compared with the policing model.
     - Stream gates across steps
     - Passes. Without the policer's changes a new list started about 1.5 us late after the forward step,
       and the gates showed their new initial state before CurrentTime after the backward step.
   * - ``top_commit_step``
     - Traffic on a reserved pair and class 7 frames in port 3's windows, checked slot by slot and frame by
       frame, while a step is requested in a commit's lead (twice, ``COMMIT_STATUS.LEAD`` read), a commit is
       made while a step is pending, and a step requested after a commit's lead jumps over its change time.
       The first two must be refused with their interrupts and leave the other request unchanged. The
       schedules must run their new lists from the landing of the third.
     - Concurrent commit and step
     - Passes. It failed, with the bound walker checker reporting the slots around the backward step of
       700 ns, until the walker finished the cut cycle after a step's restart (``sched_walk_step_back``).
   * - ``top_reset_first``
     - Each MAC domain alone and then the core alone are reset in mid-traffic, each MAC reset while a frame
       is on the wire both ways. A frame waits on the receive channel through every reset, and the receive
       model counts the resets after which a beat was offered in the first cycle, which must be every one.
       A register of the port is read in the first core cycle after each MAC reset and must hold its
       written value, and ``ID`` is read in the first cycle after the core reset.
     - Each reset alone, an access in the first cycle after it
     - Passes
   * - ``top_reset_rx_cut``
     - A 200-byte frame on each port in turn has its port reset right after the edge that accepts beat k, for
       k from 1 to 8, held for three cycles, while the other ports exchange frames. The frame must count once
       in ``CNT_RX_FRAMES``, ``CNT_DROP_FRAMES`` and ``CNT_DROP[1]``, add its delivered bytes to both octet
       counters when they are 64 or more, and leave on no port. Once the port is back, a frame out of it and
       one into it must pass, and every other counter of the port must move by those two frames alone.
     - A receive frame cut by a port reset
     - Passes. Before the drain of the port reset a frame cut after its first beat was not counted at
       all, and one cut after 64 bytes added no octets.
   * - ``top_reset_tx_cut``
     - A 400-byte frame into each port in turn has the port reset right after the edge at which its MAC
       accepted beat k, for k from 1 to 8, with a 64-byte frame of the same input and class behind it for
       even k. The cut frame must count in ``CNT_TX_FRAMES``, ``CNT_TX_OCTETS`` (400) and the class's
       transmitted frames and in no discard counter, and must not leave again. The frame behind it must
       either leave once or count in ``CNT_OBUF_DISCARDS`` and the class's discards. Frames both ways must
       pass afterwards, and the other counters of the port must not move beyond them.
     - A transmit frame cut by a port reset, frames waiting in the output buffer
     - Passes. Before the drain of the port reset the frame cut after beat 1 or 2 counted as a discard and
       not as transmitted.
   * - ``top_reset_ts_records``
     - PTP event frames of 100 bytes (13 beats) meet a port reset: on receive on ports 0 and 1 after beats
       2, 6, 8 and 13, on transmit on ports 2 and 3 after beats 1, 4 and 13, and a class 0 frame waiting at
       port 1 for a gate that its list keeps closed 50 us in every 60 us. A frame whose last beat was
       accepted before the reset must be forwarded and counted without a drop and have its receive or
       transmit record, with its own sequence ID, message type and stamp. A cut frame must leave no record
       in the direction it was cut, and a cut transmit frame still counts as transmitted. The waiting frame
       must be discarded and counted, have no transmit record and never leave. A PTP frame after each reset
       must have its records, and every record popped must belong to a frame.
     - Time stamp records at a port reset
     - Passes. Before the drain of the port reset the records of a frame finished at the reset were lost,
       the received one was dropped with 96 of its 100 bytes, and the transmit cut after beat 1 counted as
       a discard.
   * - ``top_reset_rx_offer``
     - A 200-byte broadcast frame on each port in turn has its port reset right after the edge that accepts
       beat k, for k from 0 to 24, held for three cycles, while the partner keeps offering beat k + 1 at the
       first edge of the reset and holds a first beat through it. A frame cut after k beats must count as in
       ``top_reset_rx_cut`` with 8k octets and leave on no port, and a frame whose first beat was offered
       in the first cycle of the reset must be received once, normally, after the reset.
     - A beat offered in the first cycle of a receive port reset
     - Passes
   * - ``top_reset_tx_offer``
     - A 400-byte PTP frame leaves each port in turn on the express and on the preemptable channel with the
       MAC's ``tready`` high, and the port reset rises in the cycle in which the first beat is offered, or
       after beat 1, after beat 49 or after a random beat. A frame whose first beat was not transferred must
       not count as transmitted and must be discarded and counted with the waiting frames. A frame whose
       first beat was transferred counts once with its 400 octets. No cut frame leaves again or leaves a
       transmit record, and frames both ways pass afterwards.
     - A beat offered in the first cycle of a transmit port reset, both channels
     - Passes
   * - ``top_long_octets``
     - Too-long frames of 2,001 to 70,000 bytes (2,047, 2,048, 2,049, 2,100, 4,095 to 4,097, 8,191, 8,192,
       9,000, 9,216 and 65,535 to 65,536 among them) on ports 0 and 2, port 2 with ``PORT_MAX_LEN`` at 2,047,
       among ordinary frames on every port. Each port's frame, drop and octet counters must move by the
       model's verdicts, each frame adding its length up to 65,535, and each port's transmit counters by its
       captured frames.
     - Octet counts of frames longer than 2,047 bytes
     - Passes. Before the receive length grew to 16 bits each frame over 2,047 bytes added 2,047 to
       ``CNT_RX_OCTETS`` and ``CNT_DROP_OCTETS``.

Requests that meet
------------------

The ``top_meet_*``, ``top_meet2_*`` and ``top_meet3_*`` tests place two requests, or a request and a frame, on
chosen core clock edges and judge the outcome by the rule of the interface specification (Concurrent
requests). The AXI4-Lite master numbers the core clock edges, offers a write, a read or both so that their
handshakes can fall on given edges, and returns the edges on which they did fall. A write paired with a read
of a status register on one edge reads the state of the cycle in which the write takes effect, so ``BUSY``,
``PENDING``, ``CFG_BUSY``, ``CLEARING`` and the schedule time decide each trial's expected outcome without a
timing assumption. Where the two requests meet inside the block (a learn at the MAC table, a frame at the
meter, an aging visit), the frame is moved in coarse steps until the outcome changes, then by halving and in
steps of 1 ns or one core cycle around the change, so that trials fall in the cycle of the meeting and on both
sides of it. A time stamp pop is moved one core cycle at a time across the arrival of its record. The MAC
models start a frame only on their own clock edges, so the frame steps reach every core cycle only through the
phase of the MAC clock.

The write channel takes one write at a time, and two writes of the master take effect at least three cycles
apart. Two writes in one cycle, or a write in the cycle after another, cannot be placed at the ports.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and checks
     - Status
   * - ``top_meet_shadow``
     - A READ or a WRITE of VLAN 100, then a write of ``TBL_DATA0`` or ``TBL_INDEX`` one cycle later in
       each trial, from the first reachable cycle until three writes in a row are taken, each paired with a
       ``TBL_STATUS`` read. A write in a cycle that reads ``BUSY`` must be answered OKAY and refused, the
       register unchanged, with ``SHADOW_REFUSED`` and ``IRQ_STATUS.TBL_REFUSED``. A write in a cycle that
       reads idle must be taken. The WRITE must store the values written before it, the READ must leave the
       entry it found, and the next command must clear ``SHADOW_REFUSED``.
     - Fails (known failure). The first reachable write is 3 cycles after the command, and a VLAN command
       reads ``BUSY`` up to 5 to 7 cycles after it. Writes while busy are taken without ``SHADOW_REFUSED``.
   * - ``top_meet_learn_delete``
     - Six DELETEs of a key whose learn frame a completed ``CNT_RX_FRAMES`` read has counted, which must
       leave the key absent. Then the first beat of a learn frame from 2 us before the DELETE to 24 ns after
       it. The key must be held at most once, dynamic on the frame's port, and present exactly when the DELETE
       answered not found. A frame begun after the write must be learned after the DELETE.
     - Passes. The order changes with the first beat 111 to 109 ns before the command.
   * - ``top_meet_learn_write``
     - As above with a static WRITE by index into a way of the key's set other than the one a first insert
       takes. The WRITE must be refused (``CODE`` 3) and change nothing when the learn came first, and be
       taken and stay static when the learn came later. The key is never held twice.
     - Passes. The order changes with the first beat 111 to 106 ns before the command.
   * - ``top_meet_meter``
     - Meter 7 colors every frame red (``MAFR``) until a write gives it buckets of 3,000 and 1,000 bytes
       with no refill, and a 500-byte frame of its stream ends from 400 ns before the write to 100 ns after
       it. A red frame must be followed by full buckets and ``LAST`` between schedule time reads taken
       before and after the write, a green frame by 2,500 committed bytes. Each frame must count once, and
       ``MAFR`` must read clear.
     - Passes. The color changes with the frame's end 9 to 8 ns before the write.
   * - ``top_meet_counter_clear``
     - Random unicast on every port. The length of one sweep is found to the cycle, then a second clear is
       written 2 to 4 cycles after a first, 500 cycles after it, and in each cycle from two before to three
       after the sweep's last, each paired with a ``CNT_STATUS`` read. ``CLEARING`` must read set 1,000
       cycles after the second write, and every port counter must then hold only events after it. The fdb
       counters must read zero two cycles after a clear, also one written while a sweep runs.
     - Passes. A sweep reads ``CLEARING`` up to 1,030 cycles after its write. Seven second writes met a
       running sweep and three came after it.
   * - ``top_meet_ts_pop``
     - An empty receive time stamp FIFO of port 0 and a PTP frame, with a pop one cycle later in each trial
       across the arrival of the record. The record must be returned exactly once, by that pop or the next,
       and an empty pop must return zero and zero the copies.
     - Passes. The pop returns the record from 105 ns after its first beat.
   * - ``top_meet_ts_full``
     - Sixteen records fill the FIFO and a seventeenth arrives as a pop frees an entry, the pop one cycle
       later in each trial. The pop must return the oldest record, the others must follow in order, and the
       new record must be kept exactly when ``TS_OVERFLOW`` stays clear.
     - Passes. The new record is kept when the pop comes 103 ns or less after its first beat.
   * - ``top_meet_set_step``
     - Sets in the first reachable cycles after a step request, and in each cycle from five before to one
       after the end of the step's ``PENDING``, each paired with a ``STEP_STATUS`` read. A set in a cycle that
       reads ``PENDING`` must be refused (``SET_REFUSED``), leave the clock alone and let the step apply. A
       set after it must be taken.
     - Fails (known failure). ``PENDING`` reads set up to the cycle after the step time's edge. Sets in
       cycles that read it are taken, and the epoch moves by two.
   * - ``top_meet_set_set``
     - A taken set, then sets every 8 cycles from the second to the 130th cycle after it, in three phases,
       and one in the middle of its lead, which must be refused without a new epoch. Around the end of the
       lead each set is paired with a ``SCHED_TIME_LO`` read and must be refused exactly while that time is
       short of the set time plus 32,768 ns.
     - Fails (known failure). A set 3 or 4 cycles after a taken set, the first reachable cycles, is taken,
       and so are sets 8 to 1 ns short of the end of the lead.
   * - ``top_meet_mac_cfg``
     - Two writes of ``PORT_MAC_CFG`` of port 2, the second one cycle later in each trial until it comes
       after ``CFG_BUSY`` has cleared, each paired with a ``PORT_STATUS`` read. The second value must read
       back in the next cycle, ``CFG_BUSY`` must read set right after it, and class 5 frames sent once it
       clears must take the channel of the second value.
     - Passes. ``CFG_BUSY`` reads set for 11 cycles after a write, and second writes landed in each cycle up
       to it and after it.
   * - ``top_meet_age_learn``
     - The test key is the only dynamic entry, with ``AGE_PERIOD`` 2,048. Its removals give the visits of
       its set. After each learn, a second learn frame is moved across the visit that would remove the key.
       The key must exist afterwards, once, and be removed no earlier than 1,024 intervals after that learn.
     - Fails (known failure). A learn frame whose first beat is 32 to 39 cycles ahead of the observed removal
       leaves the key absent.
   * - ``top_meet_age_hit``
     - As above with a frame to the key from port 2. A frame forwarded by the entry must find it present
       afterwards and ``CNT_AGE`` unchanged, a flooded frame must find it removed and counted, and a kept
       entry must be removed no earlier than 1,024 intervals after the hit.
     - Fails (known failure). A frame whose first beat is 33 to 38 cycles ahead of the observed removal is
       forwarded by the entry, which the visit then removes.
   * - ``top_meet2_cnt_sel``
     - Ports 0 and 1 have received one and five frames. ``CNT_SEL`` holds one selection and is written with
       another from six cycles before the address handshake of a ``CNT_LO`` read to twelve cycles after it,
       between the two counters, from a counter to a selection that names none (counter 12 of group 0) and
       back. The read must return the counter of the old selection, or SLVERR for none, exactly when the
       write came in the same cycle or later, and ``CNT_SEL`` must read back the written value.
     - Passes.
   * - ``top_meet2_incr``
     - From 1.875 ns, ``TIME_INCR_NS`` is raised by one and ``TIME_INCR_FRAC`` by 2\ :sup:`-12` ns, in
       either order, 3 to 8 cycles apart and once 40 apart, and ``TIME_NOW_NS`` is read from one cycle before
       to three after the second write. The two steps differ in size, so the advance of the clock between two
       reads gives the adds of each new word, which must be n - 2 for a read n cycles after its write.
     - Passes. 62 trials, most of them with adds of a half-written increment.
   * - ``top_meet2_commit_mask``
     - The gate lists of ports 0 and 1 take turns. Each trial commits the mask held in ``COMMIT_MASK`` and
       writes the other schedule's mask 4 or 3 cycles before the commit, 2 to 4 cycles after it (3 is the
       first reachable) or 2,000 cycles after it. The schedule named by the earlier write must take the
       commit alone, with the change time and operational words of the reference model, the other must keep
       its own, and the mask must read back as written.
     - Passes.
   * - ``top_meet2_mac_cfg_reset``
     - Port 2 is held in reset for 12 of its MAC cycles. ``PORT_MAC_CFG`` is written in the reset, and a
       second value from 20 to 84 cycles after the MAC reset ends, by halving and then in each cycle around
       the fall of ``IN_RESET``, each write paired with a ``PORT_STATUS`` read. Each value must read back at
       once, ``CFG_BUSY`` must read set right after the write, and class 5 frames sent once it clears must
       all leave port 2 on the channel of the second value.
     - Passes. ``IN_RESET`` falls about 45 cycles after the MAC reset ends.
   * - ``top_meet2_age_write``, ``top_meet2_age_delete``
     - ``AGE_PERIOD`` 2,048. An inactive dynamic entry is written by index and its removal seen in
       ``CNT_AGE``, which gives the visits of its set. It is written again, and a WRITE by index with
       ``ACTIVE`` set and a new mask, or a DELETE of the key from its own set, is placed from 60 cycles before
       the next visit to 20 after it, by halving and then in each cycle around the change. The WRITE must
       leave the new entry, with ``ACTIVE`` set exactly when ``CNT_AGE`` counted the removal. The DELETE
       must answer NOTFOUND exactly then, and the key must be absent afterwards.
     - Passes. The order changes about 10 cycles ahead of the observed removal.
   * - ``top_meet2_age_period``
     - Inactive entries in four sets ahead of the sweep show its visits. With an interval I of 64 cycles,
       ``AGE_PERIOD`` is written for 32 within four cycles of a visit, and likewise from 32 to 64, and
       ``AGE_EN`` is cleared for 100 cycles near a visit. The interval running at the write must last 32 to
       64 cycles and the later ones the new I, and the hold must add 100 cycles, each within 10 cycles for
       the reads that see the removals.
     - Fails (known failure). A write in the cycle of a tick or up to four cycles after it loses the tick,
       and the next visit comes 97 or about 435 cycles after the one before.
   * - ``top_meet2_class_limits``
     - A 128-byte class 0 frame from port 0 to port 2 while ``CLASS_CELLS`` of class 0 is written between a
       maximum of one cell and of 1,024 cells with no minimum, from 300 ns before the frame's last beat to
       2.7 us after it, in each core cycle from 8 ns before to 8 ns after it, and in 1-ns steps around the
       change. A frame whose last beat comes after the write must be admitted by the new value, one that
       ended 2 us before it by the old, and ``CNT_IBUF_DROPS`` must count the drops.
     - Passes. The new value also decides frames that ended up to 39 ns before the write.
   * - ``top_meet2_max_len``
     - A 1,500-byte frame from port 0 to port 2 while ``PORT_MAX_LEN`` of port 0 is written between 1,000 and
       2,000, from 400 ns before its first beat to 1.8 us after it and in each core cycle from 8 ns before
       to 8 ns after it. The frame must leave whole or be dropped as too long, by the lengths that the
       reference model allows it (the one in force at its first beat, or one written up to 200 ns after its
       last beat).
     - Passes. The receive port takes the limit at a frame's first beat. Before that change the frame left
       without its bytes from offset 1,000 to the write when the limit was raised while it was received.
   * - ``top_meet2_default_vid``
     - An untagged 512-byte frame from port 0 to a station of port 2 learned in VLAN 1, while ``PORT_VLAN``
       of port 0 is written between VID 1 and VID 100 (ports 0 and 3), placed as above. The frame must leave
       on port 2 or on port 3 alone, by the VIDs that the reference model allows it.
     - Passes. A frame that begins up to 8 ns before the write already takes the new VID.
   * - ``top_meet3_pcp_map``
     - A 512-byte frame with PCP 3 from port 0 to port 2, whose MAC takes class 5 on the preemptable
       channel, while ``PORT_PCP_MAP`` of port 0 maps PCP 3 to class 3 or class 5. The write is placed from
       400 ns before the frame's first beat to 1 us after it in steps of 350 ns, and in each core cycle from
       8 ns before to 8 ns after it. The frame must leave on the channel of a class that the reference model
       allows it.
     - Passes. Frames that began 300 ns before the write took the new class, and frames that began 650 ns
       before it the old one.
   * - ``top_meet3_class_descs``, ``top_meet3_ibuf_shared``
     - The frame of ``top_meet2_class_limits`` with a class 0 cell maximum of 1,024 and no minimum, while
       ``CLASS_DESCS`` of class 0 is written between a maximum of 0 and of 2,048 descriptors, or
       ``IBUF_SHARED`` between a ``VOQ_ALPHA`` of 15 (a VOQ limit of 0) and of 1. The write is placed from
       300 ns before the frame's last beat to 2.7 us after it, in each core cycle from 8 ns before to 8 ns
       after it, and by halving and in core cycle steps around the change. The rule of
       ``top_meet2_class_limits`` decides.
     - Passes. The new value also decides frames that ended up to 39 ns before the write took effect.
   * - ``top_meet3_pfc_levels``
     - Lossless class 0 gets no output buffer space, so that its frames stay in the input buffer. Four
       64-byte frames are held under XOFF 5 and XON 2 of descriptors, or of cells, and a fifth frame meets
       a write that raises XOFF to 8, placed as in ``top_meet3_class_descs``. Port 0 must assert
       ``pfc_req`` for class 0 exactly when the fifth frame was evaluated with the old levels, by the rule of
       ``top_meet2_class_limits``, never for another class and never with four frames held.
     - Passes. With descriptor levels the new levels also decide frames that ended up to 74 ns before the
       write took effect. With cell levels one frame that ended about 1.5 us before the write was judged by
       the new levels, which the 2 us bound allows. The cause of that delay is not known.
   * - ``top_meet3_set_words``
     - ``TIME_SET_NS`` or ``TIME_SET_SEC_LO`` is written with a value 0.5 s or 1 s away, three cycles
       before a taken ``TIME_CTRL.SET`` and 3, 40, 70 and 8,000 cycles after it, which covers the set's
       conversion and its lead. The clock must take the words of the set's cycle, the word must read back as
       written, and the next set after the lead must be taken.
     - Passes.
   * - ``top_meet3_mgmt_mask``
     - A 512-byte frame to 01-80-C2-00-00-0E from port 0 while ``MGMT_MASK`` is written between port 2 and
       port 3, placed as in ``top_meet3_pcp_map``. The frame must leave on the ports of one mask that the
       reference model allows it.
     - Passes. A frame that begins up to 11 ns before the write already takes the new mask.
   * - ``top_meet3_mac_cfg_tx``
     - Six 800-byte class 5 frames leave port 2 back to back, and ``PORT_MAC_CFG`` of port 2 is written
       between the express channel and the preemptable channel for class 5 in twelve trials, 4 to 345 core
       cycles after the second frame has started. A frame whose first beat came before the write took effect
       must leave on the old channel, the class must move at most once, every frame must leave whole, and a
       frame sent after the train must take the new channel.
     - Passes. Frames that started up to 42 ns after the write took effect kept the old channel. Frames
       already fetched were seen on the old channel up to 66 ns after ``CFG_BUSY`` was read clear, as the
       specification allows.

Design review cases
-------------------

These tests run a case of the design review at full load, where the unit tests and the tests of requests
that meet cover only its edges.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and checks
     - Status
   * - ``top_review_age_flood16``
     - Ports 1 to 15 send 250 frames of 64 bytes each at line rate to the station of port 0, whose entry is
       dynamic and kept only by the hits. ``AGE_PERIOD`` is 2,048 and class 0 is limited to 8 cells per
       input. Two other keys of the station's set are learned from port 5 just before the flood. The first
       is deleted 2 us into it, and the DELETE must answer OK with the key's index, well inside the 4,095
       cycles of the time-out. The second must be present after the DELETE and absent at the model's latest
       aging time, still inside the flood, with ``CNT_AGE`` counting exactly one removal and the hot station
       present on port 0. A frame may be dropped by the input buffer but may leave only on port 0.
     - Fails (known failure). The DELETE answered OK after 15 cycles, and every frame that left did so on
       port 0. The untouched key stayed in the table for the whole flood and was removed 17.5 us after its
       learn, 0.7 us after the last frame of the flood, where 2,048 intervals are 7.7 us.
   * - ``top_review_mac_reset_xoff``
     - Port 0 sends lossless class 3 frames of 64 bytes to port 2, whose MAC takes nothing, until the
       partner is paused. The output buffer takes 257 frames, XOFF comes at 224 descriptors and the
       headroom allows 119 more frames, so the partner must stop after 477 to 600 frames. The MAC of port 0
       alone is then reset for 24 cycles. ``pfc_req`` must read all ones from the fourth cycle of the reset
       to its end, change to 08 within 21 MAC cycles after it (16 to leave reset, 4 through the
       synchronizer and 1 for the register) and keep class 3 requested. The partner must stay paused, and
       every frame must leave once port 2 takes frames again.
     - Passes. The partner stopped after 486 frames, and the first request came 14 cycles after the reset.
   * - ``top_review_meter_writes``
     - Every port sends 300 frames of 64 bytes at line rate. A quarter of them belong to a stream of meter
       200, one per port, and the rest to streams of 26 meters with random rates that are never written.
       Meter 200 is written back to back while the frames run, all green and all yellow in turns of 32
       writes. The other meters must color every frame as the model does, with the join window widened by
       the one grant slot that a write may take, and every counter must match. Meter 200 must count each of
       its frames once and none red, and its green count must lie within the range that the times of the
       color changes allow.
     - Passes. 741 writes ran during the frames. Meter 200 counted 150 of its 289 frames green and 139
       yellow, where the times of the color changes allow 131 to 174 green.

Cover points
------------

Each corner case of the requirements is reached by at least one test.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Tests
   * - A time step that lands inside an open window
     - ``top_resv_step``, ``top_commit_step``, ``top_step_full_resv_forward``, ``top_step_full_resv_back``
   * - A 1518 B best-effort frame that would overlap a window
     - ``top_gate_guard``
   * - A scheduled frame that arrives one cell time before its window
     - ``top_resv_early``
   * - An empty reserved pair that is lent out
     - ``top_resv_lend``
   * - All 16 inputs bursting into one output just as its window opens
     - ``top_resv_burst16``, ``top_burst_open16``, and ``top_burst_open`` with the three other inputs of the
       4-port build
   * - Each reset alone in mid-traffic (the core, each MAC domain)
     - ``top_reset_core``, ``top_reset_mac``, ``top_reset_first``
   * - An access in the first cycle after each reset ends
     - ``top_reset_first``, and ``top_reset_core`` for the core

Not covered
-----------

The stream identification and filter tables (maximum SDU, blocking) are covered at the top level only
through the policing tests. Strict priority between classes at an output is not checked at the top level,
only the order within each class. A backward step across a schedule change time is not modelled, for
the windows, the gate lists and the stream gates alike.

Results
=======

.. list-table::
   :header-rows: 1

   * - Figure
     - Result
   * - Egress utilization, 64-byte frames at line rate, 4 ports
     - 0.9995 worst port, 0.9998 mean, no drop
   * - Time stamp error against the ideal clock, nominal and plus and minus 200 ppm
     - 0.501 ns worst receive, 0.510 ns worst transmit, 68 of each (limit 1.875 ns)
   * - Receive ready after the end of a MAC reset
     - 10 MAC cycles
   * - First transmitted frame after the end of a MAC reset, frames waiting
     - 7.5 to 10.8 us (replica lock)
   * - Egress utilization, 64-byte frames at line rate, 16 ports
     - 0.9990 worst port, 0.9993 mean, no drop
   * - Learning storm, 238 Mpps of new stations into one MAC table bank
     - 261 learned and 395 dropped during the storm, all 656 stations learned afterwards, no frame lost
   * - PFC partner stop in ``top_pfc``
     - after frame 1,030, XOFF predicted at frame 1,025, partner responses drawn up to 772 MAC cycles (limit
       119 frames after XOFF)
   * - Drops in ``top_congestion`` (seeds 16, 1, 2, 3)
     - 45, 43, 36 and 47, each frame as predicted
   * - All tests with seeds 1 to 3 besides their own, run before the control frame, counter read, step and
       first access tests were added
     - every test passes
   * - Read latency of stream and meter counters, 16 ports policed at line rate (``top_counter_latency16``)
     - 10 cycles in each of 116 reads, with the register block's changes for the fixed latency
   * - Egress utilization, 15 inputs flooding lossless 64-byte frames, 16 ports (``top_flood15_lossless``)
     - 0.9993 worst port, 0.9994 mean, no frame lost, partners at the worst response
   * - Egress utilization of the four hot outputs in ``top_hotspot16``
     - 0.9970 worst, 0.9973 mean over 20 us, no frame lost
   * - MAC gaps of three idle cycles that held back a waiting frame (``top_gate_pfc``)
     - 41 on port 1

Verilator builds
================

The top-level testbench, bound checkers included, also builds with Verilator. ``dv/top/verilator_build.sh
PORTS DIR`` builds it for 4 or 16 ports into ``DIR/tb_top``, with assertions, line, branch and user
coverage, and ``verilator_build.sh unit DIR FILES TOP`` builds a unit testbench the same way. A test is run
in its build as::

   build/vltN/tb_top +test=NAME ... +verilator+seed+SEED +verilator+coverage+file+build/coverage/NAME.dat

The Makefile decides where each test of ``make test`` runs:

.. list-table::
   :header-rows: 1

   * - Tests
     - ``make test``
     - ``make test-long``
   * - 4-port top-level tests
     - 4-port Verilator build (``vlt4``)
     - simulator
   * - Unit tests
     - Verilator build of the unit testbench (``build/vlt/FILES-TOP``)
     - simulator
   * - 16-port top-level tests
     - simulator
     - 16-port Verilator build (``vlt16``)
   * - Tests with a random start state (``NAME_RANDOM_INIT``)
     - simulator
     - not run
   * - Tests that set a parameter at elaboration (``-G NUM_PORTS=16`` in five register block tests)
     - simulator
     - not run
   * - ``TESTS_LONG`` (five 16-port tests)
     - not run
     - simulator, and the 16-port build as ``NAME_vlt``

Every test therefore runs in both simulators before a release, except the random start states and the tests
with elaboration options. A Verilator build fixes its parameters when it is built, and
no second build of the register block testbench was added for 16 ports. Verilator can draw the initial value of every variable of the model (``+verilator+rand+reset+2``)
but not of the named design modules alone, which is what a random start state test asks for, so these stay in
the simulator. The tests of
``TESTS_LONG`` (``top_counter_latency16``, ``top_psfp_gate_edges16``, ``top_psfp_line_rate16``,
``top_psfp_irq_learn16`` and ``top_learn_storm16``) each have a 4-port test of the same code in ``make test``.
A test can be kept in the simulator by setting ``NAME_BUILD`` to ``sim`` in its ``tests.mk``, and a unit
testbench by listing it in ``VLT_REFUSED`` in the Makefile, which lists none at present.

A test must not depend on the differences between the two simulators listed below.

.. list-table::
   :header-rows: 1

   * - Construct
     - Event simulator
     - Verilator
     - Rule for the testbench
   * - A register before its first reset (such as a reset stage)
     - unknown
     - 0
     - A check that is disabled while the reset is not 0 also waits until the reset has been seen.
   * - A design register compared before it is first written
     - unknown, so a condition on it is not taken
     - 0, so equal compares can hold
     - The design clears or qualifies the register (the gate list walker clears its injection compares on
       a commit).
   * - ``disable iff`` on a signal that changes in the step of the sample
     - current value
     - sampled value
     - The disable condition covers the cycle before the unit's own reset copy rises.
   * - A task's local variable used by a process of ``fork ... join_none``
     - shared with the task
     - copied when the process starts
     - A flag that stops forked processes is a class member.
   * - A part select written past the top of a variable
     - bits dropped
     - bits kept above the width
     - Random words are drawn in a vector of whole 32-bit lanes and cut to their width.

The executable has its own main loop (``dv/top/tb_main.cpp``). An error or a failed assertion ends the run
at the end of its time step, and the run then writes its coverage data and exits with status 1, so a failing
test still counts its lines. A test whose plusargs raise the error limit (``+verilator+error+limit+N``) runs
on past its errors to its own end, which a known failure needs for its ``KNOWN-MISS`` line, and still exits
with status 1. Line and branch counters are placed on ``rtl/`` only
(``dv/coverage/tb_coverage.vlt``), while the cover properties of the testbench and the checkers stay.

Where a run spends its time
---------------------------

``perf`` was recorded over ``top_unicast_vlt`` in the 4-port build and ``top_line_rate16`` in the 16-port
build, both as built before the changes below. The two profiles agree.

.. list-table::
   :header-rows: 1

   * - Share of the run
     - 4 ports
     - 16 ports
   * - Sequential and combinational logic of the design and the checkers (Verilator's active and NBA regions)
     - 76%
     - 73%
   * - Sampled values and assertion control lookups of the concurrent assertions
     - 8%
     - 10%
   * - Copies of the FIFO checker's whole queue into its sampled value, every cycle
     - 5%
     - 7%
   * - Testbench classes and the scheduling of their coroutines
     - 5%
     - 5%
   * - Library, allocation and the kernel
     - 6%
     - 5%

Within the logic, about a quarter belongs to the checkers, most of it the state of the concurrent
assertions with delays. The largest single item of the 16-port build, about 3%, was the pair of loops over
every output, input and third port that the scheduler checkers used to find a doubly reserved port. Note
that Verilator evaluates the register updates of a clocked block in the active region whenever the testbench
has timing, so the active region is not a sign of combinational loops.

Two checker changes follow from this and leave every assertion as it was. The FIFO order checkers read
their queue, their array and the FIFO's read data through signals of their own, kept public so that
Verilator samples those signals and not the whole queue and arrays behind them. The scheduler checkers find
a doubly reserved port from a row and a column summary of the reservation map, in one pass over the
outputs. The C++ optimization level was left at ``-Os``, because the logic is spread over thousands of small
functions and no one file dominates the profile. The testbench classes take too small a share to repay
changes. The share of the coverage counters, which sit inside the logic, was not measured apart from it.

Build time
----------

Verilator orders the sequential logic of the whole switch into a few functions of 7,000 to 15,000
statements. The C++ compiler is far worse than linear on functions of that size. One of them took 301 s
of CPU time at ``-Os``, 18 s at ``-O1`` and 4 s at ``-O0``. The build script splits every function at 1,000
statements (``--output-split-cfuncs 1000``) and keeps the default optimization (``-Os`` for the evaluation
code). Hierarchical Verilation of the per-port units was tried and is refused by Verilator 5.052 whenever
the testbench has delays (``--lib-create with --timing``). Keeping every module apart (``-fno-inline``) was
tried as well. The code of a per-port unit is then compiled once and shared by its instances, which took the
16-port build from 236 MB of C++ to 130 MB and over a quarter off its CPU time, but the runs grew slower by
about a fifth in the 4-port build and 5% in the 16-port build, which costs more than it saves in ``make
test``. Modules are therefore inlined as before.

The figures below were measured with ``/usr/bin/time -v`` on a shared machine whose load stayed far above its
core count (load average 13 to 37 on 8 cores), so CPU time is given, and it is higher than on a quiet machine.
Figures in one row were measured under the same load. The build script as it stands (modules inlined, with
the checker changes and the counters on ``rtl/`` only) was measured for 4 ports only.

.. list-table::
   :header-rows: 1

   * - Build
     - CPU before
     - CPU now
     - CPU without inlining
   * - ``vlt4`` (``-j 1``)
     - 371 s
     - 334 s
     - 339 s and 342 s
   * - ``vlt16`` (``-j 2``)
     - 1,137 s
     - not measured
     - 824 s

On a quieter machine the 16-port build took 823 s of CPU time before these changes. The aim of 400 s is not
met. Of the 130 MB of C++ of the 16-port build without inlining, 41 MB is initialization code compiled
without optimization, and the largest parts of the evaluation code are the logic outside the modules kept
apart (14 MB), the gate control list engine (12 MB) and the matcher (7 MB).

Most unit testbenches cost far more CPU time to build than to run. The build script therefore compiles the
evaluation code of nine of them without optimization (``-O0`` in place of ``-Os``), which takes between a third
and three quarters of the CPU time, while their runs grow three to seven times longer. The Verilator runtime
stays at ``-Os`` and comes from the compiler cache. The tests of ``tb_egress``, ``tb_sched`` and ``tb_time``
run too long for the trade, so those builds stay optimized. The figures are CPU seconds, and every test passed
in both builds. The ``-Os`` column comes from a run of ``make ci`` and the ``-O0`` column from separate runs,
both on an 8-core machine with a load average of 30 to 60, so each pair shows the scale of the saving rather
than its exact size. The two builds of ``tb_egress`` were made side by side without the compiler cache, and
only eight of its tests were run in each.

.. list-table::
   :header-rows: 1

   * - Unit testbench
     - Build, ``-Os``
     - Runs, ``-Os``
     - Build, ``-O0``
     - Runs, ``-O0``
   * - ``tb_csr`` (15 tests)
     - 326
     - 15
     - 109
     - 63
   * - ``tb_fdb`` (7)
     - 141
     - 14
     - 52
     - 44
   * - ``tb_ibuf`` (7)
     - 140
     - 10
     - 45
     - 53
   * - ``tb_obuf`` (7)
     - 84
     - 5
     - 31
     - 26
   * - ``tb_obuf4`` (1)
     - 67
     - 1
     - 27
     - 3
   * - ``tb_model`` (1)
     - 68
     - 0
     - 20
     - 0
   * - ``tb_sched4`` (6)
     - 64
     - 2
     - 34
     - 16
   * - ``tb_sched_walk4`` (1)
     - 54
     - 0
     - 26
     - 0
   * - ``tb_xbar`` (1)
     - 34
     - 0
     - 24
     - 0
   * - ``tb_egress`` (8 of 34), for comparison
     - 236
     - 11
     - 99
     - 52

Checkers in the 16-port runs
----------------------------

The 16-port tests run in the simulator. Its bound checkers were timed by leaving groups of the files of
``dv/checkers.f`` out of a private copy of the file list, for the measurement only. A run with the
simulator's profile output was stopped unfinished after 466 s of CPU time, four times the plain run.

Every run below is ``top_line_rate16`` with its seed of 31, and each printed the same lines: the utilization
of every port, ``2576 frames in, 2576 forwarded, 0 dropped, 2800 copies out, 0 errors``, the counter
comparison and ``TEST PASSED``. The runs were made on the shared 8-core machine in three sets, at load
averages of about 25, 8 and 5, and runs were started two at a time. The CPU time includes the compilation
and every thread of the simulator.

.. list-table::
   :header-rows: 1

   * - Checkers
     - First set
     - Second set
     - Third set
   * - All
     - 322.7 s
     - 294.8 s
     - 264.7 s
   * - None
     - 154.6 s
     - not run
     - 123.5 s
   * - Unit checkers only
     - not run
     - not run
     - 86.3 s
   * - Library checkers and the proved properties only
     - not run
     - not run
     - 116.5 s
   * - All, input buffer checker rewritten
     - not run
     - 289.4 s
     - not run
   * - All, crossbar checker rewritten
     - not run
     - 283.8 s
     - not run
   * - All, both rewritten
     - 270.3 s
     - 298.0 s
     - 277.9 s

The checkers take about half of a 16-port run, in the first and the third set alike. How that half divides
between the unit checkers and the library checkers is not settled by these runs, because the run with the
unit checkers only took less CPU time than the run with none. Runs of one file list spread by 10% or more
on this machine.

Two rewrites that give the same verdicts in the same cycles were tried. The input buffer checker copies its
1,024-bit map of held cells in every core cycle and counts its ones, and the rewrite copied it only in a
cycle that allocates or frees a cell and kept the count in a counter. The crossbar checker compares the
select of each output with every input at each change of the cell data, and the rewrite indexed the input by
the select. Neither saved more than the spread, so both checkers are kept as they were.

The 4-port Verilator build was not profiled again. A build for ``gprof`` (``--prof-cfuncs`` with ``-pg``)
compiled too slowly on the loaded machine to be run, and ``perf`` has no access to the hardware counters
there, so the profile in the section on where a run spends its time stands.

The 4-port testbench leaves its power-up wait in the first core cycle in which ``s_rx_tready`` rises, 7.7 us
after time zero (``top_registers`` in the simulator), so it waits no longer than the initialization of the
design. A test that ends with the scoreboard check then waits until the outputs have been quiet for 40 us,
which is 40 of the 62 us that ``top_registers`` simulates. That wait is the window in which a late or
repeated frame would be seen, and it is kept.

Run time
--------

CPU time of single runs, each on one core, with coverage on. The runs of one row were made side by side under
the same load, the 4-port ones twice.

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - Simulated
     - CPU before
     - CPU now
     - CPU without inlining
   * - ``top_unicast_vlt``
     - ``vlt4``
     - 122 us
     - 28.6 s, 29.3 s
     - 24.8 s
     - 30.0 s, 30.9 s
   * - ``top_line_rate16``
     - ``vlt16``
     - 81 us
     - 150.0 s
     - not measured
     - 152.7 s
   * - ``top_uc1_preempt16`` with ``+frames=200``
     - ``vlt16``
     - 220 us
     - 301.8 s
     - not measured
     - 316.0 s

The checker changes and the counters on ``rtl/`` only together took about 15% off the 4-port run. The aim of
halving the 16-port runs is not met, and a run of the 4-port build still takes longer than the same test in
the simulator (``top_unicast`` took 15 s there, against 23 s for ``top_unicast_vlt`` on a quieter machine
before these changes). Earlier figures from a quieter machine give the scale of the other runs:
``top_unicast16`` 72 s, ``top_hotspot16`` 200 s and each use case 1 run of 2,000 scheduled frames (about 690
us) about 860 s, so a whole run of use case 1 takes about 15 minutes of one core.

Coverage
========

``make coverage`` merges the coverage data of every Verilator run of ``make test``, each kept in
``build/coverage/NAME.dat``: the 4-port top-level tests in the 4-port build and the unit tests in the builds
of their testbenches. Lines and branches are counted over ``rtl/`` only, merged over instances, runs and
builds, and reported per unit and in total in ``build/coverage/report.txt``, with the largest runs of missed
lines, every cover point of the test plan with the tests that hit it, and the cover points of the checkers
and testbenches. Every exclusion is listed with its reason in ``dv/coverage/exclusions.txt``. A line is one
of the source lines that Verilator gives a coverage point, and a branch is one arm of an ``if`` or of a
conditional operator. The 16-port tests run in the simulator under ``make test``, so the figures of ``make
ci`` are measured over the 4-port build and the unit testbenches.

Under ``make ci`` the target runs after ``make test`` and only merges, so no test runs twice. Run alone, it
first runs the tests of the Verilator builds of ``make test``. A test that fails still writes its data. The
target fails when lines or branches are below 90% in total, when a test of a Verilator build wrote no data
after its build, or when a cover point of the test plan is missed or is in no measured build.

Cover points
------------

The corner cases of the requirements are cover properties in ``dv/coverage/alk_cover.sv``, bound into the
Verilator builds only.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Bound to
     - Hit when
   * - ``c_step_in_window``
     - ``alk_switch``
     - A time step takes effect while a reservation window with at least one reserved pair is in force.
   * - ``c_long_frame_guard``
     - ``alk_tsel_launch``
     - A best-effort frame of 1,518 B or more heads an open class and is held because it would not end before
       the gate closes.
   * - ``c_resv_early_arrival``
     - ``alk_sched_match``
     - A pair's window opens and its cell became eligible in the slot just before.
   * - ``c_resv_lent``
     - ``alk_sched_match``
     - The input or output of a reserved pair with no eligible cell is granted to other traffic.
   * - ``c_burst_all_inputs_at_open``
     - ``alk_sched_match``
     - A window opens for an output while every input but the output's own has an eligible cell for it.
   * - ``c_core_reset_in_traffic``
     - ``alk_switch``
     - The core reset rises with a receive or transmit channel valid and every MAC domain out of reset.
   * - ``c_mac_reset_in_traffic``
     - ``alk_switch``, per port
     - A MAC reset rises alone with a channel of its port valid.
   * - ``c_core_access_first_cycle``
     - ``alk_switch``
     - An AXI4-Lite request is valid in the first core cycle after the core reset.
   * - ``c_mac_access_first_cycle``
     - ``alk_switch``, per port
     - A receive frame is offered in the first MAC cycle after the port's MAC reset.

Coverage results
----------------

The table below was measured on earlier RTL, before ``make ci`` ran the target, by one ``make coverage``
over a set of runs that differs from the present one: every 4-port top-level test in the 4-port build, the
unit testbenches of the policer, the list timer, the cycle-start calculator, the counter RAM, the register
block and the time unit, and the 16-port tests in the 16-port build. The figures of ``make ci`` over the
4-port build and every unit testbench are not yet measured. Lines and branches are the coverage points that
Verilator counts, so they are fewer than the lines of the source. The target fails
although both totals are above 90%, because two runs wrote no data: ``top_gate_flush`` stopped at its first
error, before a failing run wrote its data, and ``top_psfp_uc5``, which passes in the simulator, reaches the
testbench watchdog in the Verilator build. The table was measured before the register block and time unit
testbenches joined the runs. The MAC table's branches are the only unit figure below 90%.

``top_psfp_uc5`` stalled in the 4-port Verilator build after committing its stream gates, because one
wait of the testbench resumed on the rising core edge and started a register access in the same time step.
The wait now resumes on the falling edge, and the test runs in the Verilator build.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Line coverage
     - Branches
     - Branch coverage
   * - csr
     - 514
     - 92.0%
     - 208
     - 97.1%
   * - fdb
     - 237
     - 93.2%
     - 170
     - 88.8%
   * - ibuf
     - 163
     - 98.8%
     - 158
     - 98.7%
   * - lib
     - 318
     - 98.1%
     - 182
     - 98.4%
   * - obuf
     - 149
     - 95.3%
     - 196
     - 98.5%
   * - port_rx
     - 68
     - 94.1%
     - 74
     - 94.6%
   * - port_tx
     - 27
     - 100.0%
     - 74
     - 97.3%
   * - psfp
     - 912
     - 97.5%
     - 538
     - 91.4%
   * - sched
     - 265
     - 99.2%
     - 136
     - 92.6%
   * - time
     - 343
     - 98.0%
     - 204
     - 95.6%
   * - top level
     - 10
     - 100.0%
     - 0
     - 0.0%
   * - tsel
     - 335
     - 93.4%
     - 228
     - 95.2%
   * - xbar
     - 17
     - 100.0%
     - 2
     - 100.0%
   * - total
     - 3358
     - 96.1%
     - 2170
     - 94.7%

.. list-table::
   :header-rows: 1

   * - Cover point
     - Hit by
   * - ``c_burst_all_inputs_at_open``
     - missed
   * - ``c_core_access_first_cycle``
     - ``top_reset_core``
   * - ``c_core_reset_in_traffic``
     - ``top_reset_core``
   * - ``c_long_frame_guard``
     - ``top_gate_guard``, ``top_gate_preempt_toggle``, ``top_resv_step``, ``top_uc1_guard16``
   * - ``c_mac_access_first_cycle``
     - ``top_reset_mac``
   * - ``c_mac_reset_in_traffic``
     - ``top_reset_leak``, ``top_reset_mac``
   * - ``c_offer_during_calc``
     - ``list_timer``, ``list_timer_seed2``
   * - ``c_resv_early_arrival``
     - ``top_resv_min``
   * - ``c_resv_lent``
     - ``top_resv_lend`` and ten other schedule tests
   * - ``c_step_in_window``
     - ``top_resv_step``
   * - ``c_straddle``
     - ``top_sched_time``

Test run time
=============

In the simulator the tests of one testbench share a compile, and each test is a process forked from the
compiled design. A test of the 4-port top-level testbench then costs about 20 s of CPU (``top_unicast``)
instead of about 56 s as a run of its own, compile included. The compile of the 4-port testbench itself takes
about 3 s of CPU with one build thread, and that of the 16-port testbench about 10 s.

The runner treats every compile with its tests, every Verilator build and every Verilator run as a job on one
budget of cores, and gives each free core to the waiting job with the most expected work on its path to the
end of the run. The expected CPU seconds of each test, compile and build are kept in ``dv/test_times.txt``,
which ``make test-times`` updates from the last runs. Tests of the simulator that share a compile are packed
into chains of about 300 s, so each long 16-port test runs alone on a core of its own and starts first.

The time of a simulator test after the compile splits as follows. The figures are the CPU seconds of the
test's own process, read at the boundaries of each phase, for one run of each test on the 4-port build.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Phase
     - ``top_unicast``
     - ``top_line_rate``
     - ``top_sched_time``
   * - Reset and power-up, until every port is ready after the initialization sweep (7.8 us)
     - 7.1 s
     - 6.9 s
     - 8.0 s
   * - Learning, one frame from every station until every port has transmitted
     - 2.7 s (16.3 us)
     - 1.7 s (9.6 us)
     - 2.5 s (12.8 us)
   * - Traffic and the test's own checks, table loads and waits for PTP time included
     - 8.9 s (60.8 us)
     - 4.5 s (25.6 us)
     - 37.3 s (616.8 us)
   * - Quiet time at the end (40 us)
     - 1.4 s
     - 9.9 s
     - 0.8 s
   * - Total
     - 20.2 s (125.9 us)
     - 23.0 s (83.9 us)
     - 48.7 s (678.4 us)

The CPU does not follow the simulated activity closely. Each run spends a burst of 2 to 6 s within its
first few microseconds of simulated time, at a point that moves between runs of the same test, and one such
burst fell into the quiet time of ``top_line_rate``. With the bound checkers left out, in a build made only
for this comparison, ``top_unicast`` took 10.2 s, of which 0.7 s for its traffic, so the concurrent
assertions carry most of the cost of the traffic.

The learning phase cannot end before the time replica of every port has locked, which takes 7.5 to 10.8 us
after a reset, and the quiet time is what the final check needs to see a late or duplicated frame, so
neither was shortened.

CI run time
-----------

``make ci`` prints the wall and CPU seconds of each of its targets, and ``.ci/run`` prints the processor time
of every process it waited for, user and system, before its closing count. The aims are 100 minutes of
processor time with coverage included, and 30 minutes of wall time on eight cores and 75 on two.

The arrangement of this page was run once, by ``.ci/run`` on a fresh clone with an empty ``HOME``, on four
cores (``taskset -c 4-7``) of a shared 8-core machine whose load average stayed between 22 and 45, and was
stopped after 69 minutes, unfinished. Its 16-port tests ran in three chains, before the runner gave each long
16-port test a chain of its own. By then ``lint``, ``elab`` and ``mutants`` had passed, ``make test`` had
passed six of the seven 16-port tests and made the 4-port build and the unit builds of the register block and
the egress path, and ``make formal`` had failed three proofs on their wall-time limits (``tsel_gate`` base
case, ``sched`` base case and step), as the load left each task a fraction of a core. No 4-port or unit test
had run. The processor time of the whole run was 7,404 s at that point.

Flushed frame numbers
=====================

The transmit channel discards at the core side the beats of frames that the MAC side flushed. Both sides
number the frames of a channel in 5 bits, and the MAC side keeps only the newest eight frames of the flushed
range (transmit port specification, Flush), so the range stays within the numbers however many frames are
flushed in a row. The channel checker keeps the same numbers without wrap, both for the range as the channel
keeps it and for the whole range, and loads and clears its copies on the conditions of the crossing that
carries them.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``a_range_numbers``
     - The low 5 bits of the checker's copies equal the channel's own numbers.
   * - ``a_range_window``
     - The range holds fewer than 32 frames, and the frame being taken lies less than 32 frames past its
       start and at most 32 before its end.
   * - ``a_discard_exact``
     - A beat that leaves the intake queue at the core side is discarded exactly when its frame lies in
       the whole range received up to the cycle before. It fails if a frame left out of the range had not
       passed the core side.
   * - ``c_range_discard``, ``c_range_cut``
     - Cover a discard inside a range, and a range shorter than the whole range.
   * - ``a_intake_full_not_ready``, ``a_held_beat_stays``
     - ``s_tx_ready`` is low while both registers of the intake queue are full, and a beat that the
       queue holds stays until it moves on.
   * - ``c_intake_full``
     - Covers a beat offered while the intake queue is full.

In ``egress_window`` the preemptable channel flushes 16 frames with no launch between them. With 4-bit
numbers and no limit, as the channel was first built, that range wrapped to an empty one at the core side,
which then discarded nothing of the last of them, and only the drop at the MAC side kept the test's own
checks passing.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - The 29 tests of ``dv/egress/tb_egress.f`` in the simulator
     - all pass, ``egress_window`` included
   * - ``top_egress_pause``, ``top_preempt_toggle``, ``top_gate_flush``, ``top_gate_preempt_toggle``,
       ``top_gate_pfc`` and ``top_control_held`` in the simulator
     - all pass
   * - ``make lint``, ``make elab`` and mutant M25, whose line moved
     - both pass, and M25 is killed by ``egress_rate``
   * - ``egress_window`` with a temporary assertion that the range is never cut
     - it fires in 697 core cycles, so the limit is reached
   * - ``egress_window`` with the limit set to zero in the channel and the checker
     - ``a_discard_exact`` fires 1,067 times and the run exits with status 1

Clock-domain crossings
======================

``make lint`` runs a structural check of the elaborated 4-port build (``lint/cdc-4``), and ``make lint/cdc-16``
runs it on the 16-port build. ``dv/cdc/cdc.tcl`` is a Yosys script and ``dv/cdc/cdc_check.py`` runs it and
reads its log. The design is elaborated and flattened with these modules left as black boxes:

* the crossing wrappers ``alk_sync_bit``, ``alk_sync_reset``, ``alk_cdc_pulse``, ``alk_cdc_bundle``,
  ``alk_async_fifo`` and ``alk_port_reset``;
* the units of one clock that contain no synchronizer, as listed in the script (``alk_fdb``, ``alk_psfp``,
  ``alk_sched``, ``alk_xbar``, ``alk_obuf``, the single-clock parts of the other units, and the RAM and FIFO
  wrappers).

Each input of a black box belongs to the domain of its clock port and each output starts a path in that
domain. The inputs of the synchronizers themselves (``d``, ``rst_in`` and ``mac_rst``) belong to no domain.
The rest of the netlist is cut into single-bit wires and bitwise cells, so that the per-port vectors of the
top level do not join the ports. For ``clk_core`` and every ``mac_clk[p]``, the script follows every path
from the flops and box outputs of that domain through logic alone and reports every flop, register array or
box input of another domain that it reaches. It also reports every ``alk_sync_bit`` wider than one bit,
because a value of several bits must cross through a bundle or a FIFO. A flop or box on no domain clock, a
domain clock on a data port of a box, a domain without flops, a Yosys error or a log that ends early fails
the check.

Waivers sit in ``dv/cdc/waivers.txt``, one line each with its kind, a name pattern and its reason. The only
waiver covers ``u_pfc_sync`` in each ``alk_ibuf``, whose eight XOFF levels are independent and are taken on
the MAC side only after holding for two cycles.

.. list-table::
   :header-rows: 1

   * - Build
     - Domains
     - Flop cells
     - Findings
     - CPU time
   * - 4 ports
     - 5
     - 1,343
     - 4, all waived
     - 26 s
   * - 16 ports
     - 17
     - 4,991
     - 16, all waived
     - 196 s

The figures count the flops left outside the black boxes. CPU time was measured on a machine whose load
stayed far above its core count, where the 4-port check took 46 to 71 s of wall time.

The check was shown to fail once on a copy of ``rtl/`` outside the repository in which the PFC levels of
``alk_ibuf`` bypass ``u_pfc_sync`` (``xoff`` in place of ``xoff_mac`` on the MAC side). The check was run in
the folder of that copy with the repository's script and waivers::

   python3 REPO/dv/cdc/cdc_check.py --ports 4 --waivers REPO/dv/cdc/waivers.txt --log cdc-4.log

it reported ``xoff_prev_reg``, ``pfc_req_reg`` and ``pfc_hold_reg`` of every port as flops of ``mac_clk[p]``
reached from ``clk_core`` (12 errors) and exited with status 1.
