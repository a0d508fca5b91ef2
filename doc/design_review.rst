=============
Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and worked from the
requirements and the plan alone. They traced concrete cases by hand (operations meeting on one state, full
queues, errors and resets in mid-operation) and recomputed the budgets. A second reading of the plan added
cases R1 to R5. The later changes of the architecture were reviewed in the same way, which added cases R7 to
R11: the refusal of a time step and a commit during each other's lead, the fixed read latencies of the
counters with the mirror RAMs of the stream and meter groups, the stream gates across a time step, and the
transmit pacing of the MAC with its control frames and the launcher's frame duration. The release of
``pfc_req`` by the launcher, the second walk context of the reservation walker and the outcomes of requests
that meet were reviewed the same way, which added cases R12 to R23, and so was the drain of the crossings at
a port reset, which added cases R24 to R27, and the port handshake formed inside the port units, which
added cases R28 to R30. Every fix below is
part of the architecture. The last column names the test or run that covers the case, or says that it does
not exist yet.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - Case
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - MAC domain p is reset alone in mid-frame. Its half of each crossing restarts while the core half keeps
       its pointers and counts, so the launcher waits for a status that never changes, stale beats leave
       without a start, and the partial receive frame never gets its tail report.
     - critical
     - A port reset holds both halves of every crossing of the port in reset together. After ``mac_rst``
       the core half first reads every word the MAC half wrote, then ends the partial receive frame as
       errored, the output buffer gives up its fetch, and the port accepts nothing until both halves are
       out of reset. The core half leaves reset before the MAC half.
     - ``top_reset_mac``, ``top_reset_core``, ``top_reset_leak``, ``ingress_reset_mac``, ``egress_reset``,
       ``obuf_reset``, ``lib_port_reset``, ``csr_reset``, ``top_gate_mac_reset`` (reset in a long closed
       interval), ``lib_port_drain``, ``port_rx_reset_cut``, ``port_tx_reset_commit``.
   * - 2
     - Gate lists and the reservation table are committed with a base time in the past just before a cycle
       boundary. The walkers run at different lookaheads, so one takes the boundary and another the next one,
       and for a whole cycle windows and gates follow different lists.
     - major
     - One commit register commits any set of schedules. The commit time plus a fixed commit lead is the
       current time of the 802.1Qbv rules for all of them. A commit while one is pending is refused.
     - ``top_sched_change`` and ``top_sched_change_cut`` (reservation table and gate lists committed
       together with a base time in the past and extension active, checked slot by slot and frame by frame),
       ``top_sched_change_bases`` (two base times), ``list_timer``, ``walker_past_running``,
       ``walker_calc_queue``, ``csr_commit``.
   * - 3
     - A lossless class floods 64-byte frames to all ports while two outputs are paused. Each frame takes one
       cell and up to 15 descriptors, so descriptors run out with few cells used, no PFC is sent, and the next
       frame is lost.
     - major
     - Descriptors are a second admission and PFC resource. XOFF fires on whichever of cells and descriptors
       crosses its level first. Running out of descriptors drops only lossy frames.
     - ``ibuf_pfc_flood``, ``ibuf_lossy_flood``, ``top_pfc``.
   * - 4
     - A stream gate closes at E. A frame stamped just before E reaches the policer after the gate engine has
       moved on, so it is dropped although it arrived while the gate was open. An opening gives the reverse
       error.
     - major
     - A header-side gate table holds the previous state, last event time, current state, next event time and
       next state of each gate, and the policer picks the state in force at the frame's time stamp.
     - ``psfp_gate_change`` (frames within 100 ns of every event), ``top_psfp_gate_edges``,
       ``top_psfp_gate_edges16``.
   * - 5
     - The master clock is stepped by 1 ms. Replicas see the step later, a loop mark in between trims them by
       the step before it is applied again, frames in the gap are stamped wrong, and hundreds of schedule
       engines queue on one divider.
     - major
     - A step takes effect at an absolute time one step lead after the write, where master, replicas and
       engines switch together. Each step starts an epoch, marks across it are discarded, and the lead covers
       the divider queue.
     - ``time_step`` (steps of 1 ns to 2 s both ways at plus and minus 200 ppm, replica and time stamps
       against the ideal), ``top_resv_step`` (a step inside an open window), ``psfp_step``,
       ``psfp_step_long``, ``egress_epoch``, ``walker_step``, ``time_calc`` (calculator queue).
   * - 6
     - The replica runs 1.5 ns slow and MAC edges fall 1.0 ns and 7.4 ns after the gate opens. The first edge
       reads a time before the gate, so the frame starts 7.4 ns late.
     - critical
     - A gate event applies at the MAC cycle nearest its time, the first whose replica time is at least the
       event time less 3.2 ns. With the replica within 1 ns a frame starts within 4.2 ns.
     - ``egress_gate_open`` (worst start error against 6.4 ns), ``top_uc1_guard16`` and
       ``top_uc1_preempt16`` (use case 1 at 16 ports), ``time_step`` (replica error).
   * - 7
     - One synchronized mark carries a whole core period (1.875 ns) of uncertainty, the entire time stamp
       tolerance.
     - major
     - The loop averages many marks whose sampling phase sweeps the core period, and the replica error budget
       is 1 ns.
     - ``time_replica`` (replica error at plus and minus 100 ppm MAC offsets and plus and minus 200 ppm
       rate), ``top_ptp_timestamps`` (time stamp error).
   * - 8
     - At plus 200 ppm a 15 ns window can hold no slot start and its pair is never connected. At minus
       200 ppm it can hold two.
     - major
     - Windows are defined in slot terms, each slot taking the window in force at its first beat, and windows
       are at least 32 ns.
     - ``sched_walk_ppm_plus``, ``sched_walk_ppm_minus``, ``sched_walk_bounds`` (slots per window at 0 and
       plus and minus 200 ppm), ``top_resv_min`` (minimum windows at the crossbar).
   * - 9
     - A learning storm where every frame carries a new source address and every address hashes to one bank
       needs three bank accesses per frame against 2.24 available.
     - major
     - Lookups have priority and keep full rate. Learns use free bank cycles and are otherwise dropped and
       counted. A learn re-reads its set when it writes, so a key is never stored twice.
     - ``fdb_storm``, ``fdb_balanced``, ``top_learn_storm``.
   * - 10
     - The policer as first planned needs about 714 million filter accesses and 750 million gate accesses per
       second on single-port RAMs at 533 MHz.
     - major
     - Filter fields travel from header to tail, blocked flags are flops, gate reads use the header-side
       table, and meters take one frame every two cycles.
     - ``ingress_line_rate``, ``ingress_stream`` (filters), ``psfp_line_rate`` and
       ``top_psfp_line_rate`` (every frame metered at line rate, none lost), ``top_psfp_line_rate16``.
   * - 11
     - Preemption is switched while a class has frames in one channel, and its next frames overtake them on
       the other channel.
     - major
     - A class changes channel only once none of its frames is in flight in either channel.
     - ``egress_preempt``, ``top_preempt_toggle``, ``top_gate_preempt_toggle`` (with gate lists).
   * - 12
     - Two frames from one new station arrive on two ports close together, both miss and both learn, storing
       the key twice.
     - minor
     - Covered by the fix of case 9.
     - Covered by the test of case 9.
   * - R1
     - A fetched frame whose gate closes before it can start stays at the head of its channel FIFO and blocks
       every other class of that channel, forever if the class stays closed.
     - major
     - The output buffer keeps a fetched frame until the MAC accepts its first beat. A channel flush returns
       the uncommitted frames to the heads of their class queues.
     - ``egress_flush_express``, ``egress_flush_closed``, ``egress_flush_nopreempt``, ``obuf_flush``,
       ``top_gate_flush``, ``obuf_reset``.
   * - R2
     - A closed best-effort class fills the shared output space, so another class with an open gate loses its
       ready flag and stops.
     - major
     - Every class has a guaranteed minimum of 32 cells, and the scheduler starts at most one unreflected
       frame per output, so a ready flag needs room for one maximum frame only.
     - ``obuf_limits``, ``sched_lock``.
   * - R3
     - Two scheduled classes share one lane. A long frame of one holds the lane through a window reserved for
       the other, which then misses its gate.
     - major
     - Every class is its own lane, with one reassembly context per input and class in the output buffer.
     - ``top_class_lanes`` (a short class 7 frame overtakes a long class 6 frame of the same input and
       output), ``sched_random``, ``obuf_random``, ``sched_window`` and ``top_resv_before`` (a best-effort
       first cell granted just before a window does not delay the scheduled frame).
   * - R4
     - A reset of one MAC domain clears its gate states and configuration, and nothing restores them until
       the next event or register write.
     - major
     - The configuration is sent again into the MAC domain whenever the port leaves reset, and the launcher
       starts nothing until it has arrived and the replica is locked. The gate walker also resends the gate
       state in force and the events still ahead.
     - ``top_reset_keeps_config``, ``csr_mac`` (configuration resent after every port reset),
       ``egress_reset``, ``walker_reset``, ``egress_walker``, ``top_gate_mac_reset``.
   * - R5
     - A schedule change, a short cycle or a time step just after an event leaves two events of one stream
       gate between visits of the gate engine, which the header table cannot represent.
     - major
     - The header table holds the last eight events of each gate with their epochs, including config
       changes, cycle restarts and steps, and stream-gate intervals and cycle times below 2 us are refused.
     - ``psfp_short_cycle``, ``psfp_many_gates``, ``psfp_step``, ``top_psfp_short_gate``.
   * - R6
     - The pre-match ignores the per-output first-cell lock, so a reserved first cell can reach an output in
       the slot after a best-effort first cell whose frame the ready flags do not yet show. If both take
       from the shared pool, the later one can find no room.
     - major
     - A reserved first cell takes from its own class's guaranteed part, which other first cells never use.
       The specification sets the condition under which that part always holds the reserved frame (a
       guaranteed minimum of 32 cells plus the frames waiting for their gate, and the reserved class sent
       to that output from its reserved input only). Outside that condition the guarantee does not hold, and
       obuf's bound checker reports it.
     - ``sched_window``, ``top_resv_before``, ``top_resv_burst16``. A configuration outside the condition is
       listed as a known issue, no test drives it.
   * - R7
     - A commit of all 256 stream gates is followed within its lead by a time set, which ends the lead, and
       a step is requested 32 cycles after the set, which both the register block and the time unit take.
       The stream gate client then asks the calculator 256 times for the commit and 256 times for the step,
       one at a time, at least 35.5 us against a step lead of 32.8 us. Gates still lack their stepped walk
       when the step applies, and the bound assertion on the stepped walks fires.
     - minor
     - A step request is refused for one step lead after a set, as during a commit's lead, so the set's
       placements have drained before a step's requests begin. The time unit refuses it from the set's write
       until the schedule time reaches the set time plus 32,768 ns, with the status and interrupt of the other
       refusals.
     - ``time_set_step`` (requests from the set's write through its lead and in every cycle around its end),
       ``csr_commit_step`` (the lead without a set).
   * - R8
     - Frames of 64, 64 and 65 bytes leave back to back. The second 64-byte frame needs three idle cycles
       after it, so the 65-byte frame, decided in that frame's last beat cycle, is accepted four cycles after
       its decision and its ninth beat falls 12 cycles after the decision. The transmission selection
       specification gives it D = ceil((L + 20) / 8) + 1 = 12 cycles, one fewer than the interface's
       ceil(L / 8) + 4, so the fit check passes a frame that ends one MAC cycle later than it assumed. Every
       frame whose last beat holds one to four bytes is affected.
     - major
     - The unit takes the interface's D = ceil(L / 8) + 4, which holds for every order of lengths (worked for
       all runs of 64 to 68 bytes and of mixed lengths up to 1,518 bytes).
     - ``egress_pacing`` (fails with the old duration), ``top_uc1_guard16`` and ``top_sched_change`` with the
       transmit model's pacing.
   * - R9
     - ``pfc_req`` changes in MAC cycles x and x + 1 (class 3 raised, class 4 released, each through its own
       synchronizer). A class 7 frame decided at its gate opening in cycle x is offered in x + 2, and both
       control frames go ahead of it. Its first beat is accepted in x + 22, 128 ns late, where the interface
       allows 70.4 ns. With a hysteresis of one or two cells on a lossless class, changes arrive as fast as
       control frames can leave or faster, and the port sends no data frame at all.
     - major
     - ``pfc_req`` keeps each value for at least 24 MAC cycles, so at most one change falls between a
       decision and its first beat and control frames take at most half the line. A change of the
       synchronized request is taken once it has shown for two cycles, so the bits of one change stay
       together. The XOFF headroom includes the extra delay, at most 147.2 ns (one cycle of agreement and 22
       of hold).
     - ``ibuf_pfc_hold`` (every frame changes the request, in PFC and PAUSE mode), the bound assertion on
       the hold, now in the launcher's checker and run in every test with transmission selection,
       ``top_pfc``, ``top_congestion``.
   * - R10
     - Preemption is on and a Set-And-Hold-MAC opens a 100 us express window. A 1,518-byte preemptable frame
       is cut after 64 bytes and stays in progress until the release. Class 3 crosses XOFF 1 us into the
       window, and its control frame waits for the rest of the held frame, about 100 us. The link partner sends
       some 125 KB meanwhile, more than the 1,024 cells of the input buffer, so lossless frames are lost.
     - major
     - A control frame is sent as express traffic between the fragments of a preempted frame and is counted
       in the express channel's backlog, so its wait is bounded by one express frame.
     - Built as proposed. The transmit pacing rule of the interface specification sends a control frame
       between the fragments of a preempted frame and bounds its wait at 254 MAC cycles plus 12 for each
       control frame ahead. ``egress_control_held`` and ``top_control_held`` hold a cut frame for 8 us with
       changes of ``pfc_req`` in the hold and check every control frame against that bound.
   * - R11
     - The transmit pacing rule says that at the end of a cycle the MAC subtracts 8 and a count of 8 or less
       becomes 0. Read in that order, a 64-byte frame sent with nothing owed leaves 12 bytes owed after its last
       beat, 0 after the next cycle, and the next frame starts after one idle cycle, not two or three.
     - minor
     - The rule says that the count drops by 8 and never below 0.
     - The wording of the interface specification is changed as proposed. The transmit model of the
       testbench, whose utilization in ``top_line_rate`` would exceed the line with the short gap.
   * - R12
     - Guard band, a list of two 128 ns entries alternating between classes 6 and 7, a 64-byte frame waiting
       at every opening and a change of the pause request pending. Every cycle is too close before an
       opening, so the change is released only by force and the frame at the next opening starts late. The
       specification allows the list.
     - critical
     - The interface specification states the schedule condition under which the 6.4 ns bound holds with
       PFC active: within every 150 MAC cycles, a gap of at least 102 ns free of gate events after the last
       frame. Forced releases are counted per port (``CNT_PFC_FORCED``) with an interrupt. The conflict with
       the requirements remains open.
     - ``egress_control_packed`` (every release forced and counted, frames late) and
       ``egress_control_conforming`` (none forced, none late).
   * - R13
     - Preemption, HOLD_ADVANCE 120 ns, a 1,518-byte preemptable frame decided in the last cycle before
       ``tx_hold`` rises and a change pending. The room test of that cycle does not see the frame, the next
       cycle exempts it because the MAC is held, and the control frame goes ahead of it, so the express
       frame at the opening starts 19.2 ns late.
     - major
     - While ``tx_hold`` is high, a decided preemptable frame whose first beat is not accepted counts 11
       cycles in A, and it holds the release in the cycle of its launch pulse.
     - ``egress_control_hold_edge`` at HOLD_ADVANCE 100, 120 and 300 ns, with a MAC that takes a preemptable
       first beat while held. Without the fix it measures class 7 up to 50 ns late.
   * - R14
     - Preemption, a 2,000-byte preemptable frame and then a 2,000-byte express frame decided just before a
       change is forced. The preemptable frame waits behind the express frame, and its first beat would hold
       the release for up to 255 cycles.
     - major
     - Behind a forced release a waiting preemptable frame holds nothing. The worst delay from XOFF to the
       control frame start is 27.5 ns + 6.4 ns x (150 + 15 + 254) = 2,709.1 ns.
     - ``egress_control_forced`` runs 2,000-byte frames on both channels under a list that forces every
       release and checks each control frame against 419 cycles from the request. The exact directed
       case is not written.
   * - R15
     - The opening test and the guard band look only at the events in the window. An opening 1,450 ns ahead
       that the walker has not yet sent is not seen, so a control frame can delay the frame there, and in
       guard band mode a 2,000-byte frame can be decided before its close is sent and overrun it.
     - major
     - The walker is to send the time up to which it has sent every event (its horizon), and the launcher is
       to treat every class as closing and opening there. A review of that plan found four faults that must
       be closed first. The horizon stops during a step's lead when the next event lies past the step
       instant, and after the admin state injected at a commit while no list runs, so the port starts
       nothing for up to a cycle time. A cut taken while the list execution is idle is lost, so the horizon
       passes a change and an express frame can overrun its new close. Under a dense legal list (two 128 ns
       entries in a 160 ns cycle) the event ring never drains, so a horizon sent only on a drained ring
       never arrives and the port hangs after a reset.
     - Not built. No test.
   * - R16
     - A MAC reset of port p alone while its input buffer is above XOFF. ``pfc_req`` went to 0 in reset, so
       the MAC sent XON and the partner resumed, and the new XOFF waited up to the forced release.
     - minor
     - ``pfc_req`` and the input buffer's request are all ones while the port is held in reset, and while
       the launcher is not ready a pending change is released at once.
     - ``egress_control_reset`` (a change pending and one in its hold at the reset) and
       ``top_review_mac_reset_xoff`` (a MAC reset of a port whose lossless class lies between XOFF and the
       end of its headroom, with the partner paused and no frame lost).
   * - R17
     - The 15-way 64-byte lossless flood needs more descriptors than the pool holds with a forced release
       age of 320 cycles.
     - critical
     - The forced release age is 150 MAC cycles, which gives the 2,709.1 ns above. The XOFF levels follow
       from it.
     - ``top_flood15_lossless`` (15 inputs flooding 64-byte lossless frames at 16 ports, partners at the
       worst response, no frame lost, PFC raised on every input) and ``top_pfc`` (XOFF at the reset level of
       224 descriptors).
   * - R18
     - A lossless class is kept in XOFF for 5 ms by a closed gate at a hot output. A standard partner resumes
       after its pause time (at most 3.355 ms at 10 Gb/s) and floods a buffer that holds only its headroom.
     - major
     - Not built. The interface specification states the pause time the MAC must send and that the block
       does not refresh a held XOFF, so a class may not be held longer than the partner's pause time.
     - None. Listed in the known issues.
   * - R19
     - The partner model answers 819.2 ns each way, while the budget allows 909.6 ns for link and PHY, so the
       flood test runs inside the budget.
     - minor
     - The partner model uses the budget's figures.
     - ``top_flood15_lossless`` and every top-level test with PFC, whose partner answers within 773 MAC cycles
       of the control frame, drawn below that bound with the seed.
   * - R20
     - A full table of 1,024 windows of 32 ns, ``step_at`` 100 ns after a cycle start, and a step landing in
       window 1,023. The landing cycle reaches the second walk context only after the first context has
       taken the cut cycle, so the first 210 slots after the step get no window.
     - major
     - The next epoch's landing cycle is handed to the free context through a register of its own as soon
       as it exists.
     - ``sched_walk_step_early_forward`` and ``_back`` (``step_at`` 100 ns after a cycle start),
       ``sched_walk_step_change`` (a change 1 us before ``step_at``), ``sched_walk_step_deep_forward`` and
       ``_back`` (landing in window 1,023 of a full table), every slot checked.
   * - R21
     - A step lands on entry 255 of a full gate list of 128 ns entries. The events sent during the lead are
       1,422 ns ahead, below the 1.5 us that the transmission selection specification gives.
     - minor
     - The gate list walker finds its landing entry during the lead, in spare read cycles, and starts its walk
       there.
     - ``walker_step_deep`` (full lists on 16 ports, landings at both ends, every event at least 1,893 ns
       ahead).
   * - R22
     - Fifteen ports send 64-byte frames at line rate to one station. An aging visit of its set that waits for
       lookups in flight never finishes, and a DELETE of that set times out.
     - major
     - The visit does not wait. It compares the lookups of its set in flight with the ways it read and keeps
       the ways they hit.
     - ``top_meet_age_hit`` and ``top_meet_age_learn``, the bound checker of the aging visit in every test
       with a MAC table, and ``top_review_age_flood16`` (fifteen ports flood one dynamic station while a key
       of its set is deleted and another ages out). That test fails and is listed in the known issues,
       because the key that should age out stays until the flood ends.
   * - R23
     - A meter table write waits for the write-back of its meter and holds off every metered frame meanwhile,
       so a stream of such writes makes the metered backlog grow.
     - minor
     - While the write waits only the frames of that meter are held off.
     - ``top_meet_meter``, the bound checker of the meter wait, and ``top_review_meter_writes`` (back-to-back
       writes of one meter while every port sends 64-byte metered frames at line rate).
   * - R24
     - A second ``mac_rst`` rises just after the MAC half raised its acknowledge. The state machine sees the
       acknowledge before its synchronized copy of ``mac_rst``, takes the stale acknowledge and lets the
       core half out of reset for about 34 ns while ``mac_rst`` is high.
     - minor
     - The exit from the request state also needs the asynchronously set copy of ``mac_rst`` low. Only that
       decision reads it, and it changes one state bit.
     - ``lib_port_reset`` (a second ``mac_rst`` of a glitch to three MAC cycles, 0 to 2 MAC cycles after each
       acknowledge, at core phases 0.1 ns apart).
   * - R25
     - ``rst_core`` of 3 to 5 core cycles comes after the core half has left a ``mac_rst`` sequence and ends
       before the acknowledge falls. The MAC half leaves reset and is never reset for that core reset.
     - minor
     - A core reset seen while the acknowledge of a withdrawn request is still high keeps the core half in
       reset and starts a new request once the acknowledge has fallen.
     - ``lib_port_reset`` (core resets of 3 to 12 cycles, 0 to 10 core cycles after the core half left
       reset).
   * - R26
     - A PTP frame is cut by a port reset after its first beat on transmit, or after beat 6 on receive. The
       specification does not say whether it leaves a time stamp record or which octets it counts.
     - minor
     - The interface specification states that a cut frame leaves no time stamp record, that a transmit
       frame counts once its first beat was accepted, and that a receive frame cut after 64 bytes or more
       counts the bytes accepted.
     - ``port_rx_reset_cut`` (a PTP frame cut after every beat, with its length, error flag and record).
   * - R27
     - Every synchronizer on the path of a 3-cycle ``mac_rst`` resolves late. The core half enters reset one
       cycle later and ``s_rx_tready`` rises 15 MAC cycles after the release, where simulation with ideal
       synchronizers measures 19 core and 12 MAC cycles.
     - minor
     - The documents give the analysed bounds. The interface specification keeps its bound of 16 MAC
       cycles.
     - The reset tests, with ideal synchronizers only. A run with random synchronizer delays does not exist.
   * - R28
     - The port handshake is formed inside the receive and transmit port units with ``mac_reset_busy``. A
       ``mac_rst`` lands mid-frame. If the transmit channel masks its own ``tvalid``, the channel's bound
       checker sees ``tvalid`` fall in the first cycle of the reset, a cycle before the unit's reset stage
       disables it, and reports a gap inside the frame.
     - major
     - The mask is applied to ``tready`` on its way into the channels and to ``tvalid`` at the unit's
       outputs, so a channel keeps its beat and accepts, reloads and counts only where the port transferred
       a beat.
     - ``port_tx_reset_commit`` and ``egress_reset`` with the channel checker bound.
   * - R29
     - Neither unit reset testbench offers a transfer in the first cycle of a reset (the partner drops
       ``tvalid`` or ``tready`` with ``mac_rst``), so a handshake formed without ``mac_reset_busy`` passes.
     - minor
     - The partners keep offering through the reset: the next beat, the last beat and a held first beat on
       receive, and ``tready`` high with a reset in the cycle of the first offered beat on transmit.
     - ``port_rx_reset_offer``, ``port_tx_reset_offer``, and at top level ``top_reset_rx_offer`` and
       ``top_reset_tx_offer``.
   * - R30
     - The receive port page gives ``s_rx_tready`` rising in the MAC cycle in which ``port_rst_mac`` falls,
       where the unit's own reset stage holds it one cycle longer.
     - minor
     - The page gives the cycle after ``port_rst_mac`` falls, with ``mac_reset_busy`` low.
     - ``port_rx_reset_offer`` measures the first accepted beat after the release.
