# Alkanet-TSN

Alkanet-TSN is a 16-port 10 Gb/s time-sensitive Ethernet switch core for a 533 MHz core clock on ASAP7. Frames
are received in each port's MAC clock domain, time-stamped, parsed, looked up, policed and stored whole as
chains of 64-byte cells in the input buffer of their ingress port. Once per 8-cycle cell time a scheduler
connects inputs to outputs through a registered crossbar: the reservation table pins the pairs of the
window in force, and iSLIP fills the remaining ports. Each output reassembles frames into eight class
queues, and transmission selection starts each frame in the MAC domain against a local replica of the PTP
clock, following the port's 802.1Qbv gate control list.

```
 MAC rx ─► port_rx ─► ibuf[i] ══► xbar ══► obuf[o] ─► port_tx ─► MAC tx (express, preemptable, hold)
              │          ▲   ▲       ▲        │   ▲       ▲
              ▼          │   │grant  │config  │   │fetch  │launch
          fdb ─► psfp ───┘   └ sched ┘ ◄ ready┘   └───── tsel[o]
                              ▲ reservation table       gate lists, CBS, hold
 time: PTP master, timed steps, cycle-start calculator, one replica per MAC domain
 csr:  AXI4-Lite, tables, joint commit, counters, interrupts
```

## Features

| Feature | State |
| --- | --- |
| Store-and-forward path through every unit, 16 ports (4 in the reduced build) | see measured results |
| Parser for two VLAN tags, PTP event detection, receive time stamps in PTP and schedule time | built |
| 8K-entry MAC table in two banks, learning of new and moved stations, aging that keeps entries hit by lookups in flight, static entries, VLAN membership; table commands after the learns that reached the table before them | built |
| Stream identification, 1,024 stream filters, maximum SDU and blocking | built |
| 256 stream gates (802.1Qci) with admin and operational lists that follow timed steps, invalid-receive and octets-exceeded closing | built |
| 256 two-rate three-color color-aware meters, one frame every two cycles; a meter write waits only for its own meter | built |
| Input buffer with 128 VOQs, multicast by reference count, admission on cells and descriptors, PFC and PAUSE requests settled in the MAC domain, reset levels sized for a 15-way flood of 64-byte lossless frames on a 100 m link | built |
| Reservation table of 1,024 windows per bank, walker with a second walk context that reaches a step's landing during the step's lead, pre-match of reserved pairs and lending | built |
| Three-iteration iSLIP with eight priority levels and a per-output first-cell lock | built |
| Output buffer with a reassembly context per input and class, guaranteed space per class, channel flush | built |
| 802.1Qbv gate control lists of 256 entries per port, landing entry found during a step's lead, gate events in the MAC domain, guard band on the MAC's own pacing | built |
| Hold and release of the MAC merge sublayer, two credit-based shapers per port, express and preemptable channels, flush behind a busy channel with the flushed beats discarded at the core side | built |
| Changes of `pfc_req` released by transmission selection where the control frame fits before the next opening and behind decided frames, forced after 150 MAC cycles and counted (`CNT_PFC_FORCED`, interrupt), all ones while a port is held in reset | built |
| Walker view time for the opening test and the guard band (design review case R15) | not built |
| Refresh of a pause held longer than the partner's pause time | not built |
| PTP master clock with rate adjustment, timed steps with epochs, disciplined replicas per MAC domain, PPS | built |
| Cycle-start calculator shared by every schedule engine, joint commit of schedules, step, time set and commit refused in each other's lead, time set refused while a step is pending | built |
| 64-bit counters in RAM per port, port and class, stream filter and meter, with fixed read latencies; interrupts | built |
| Outcome of every software request that meets another on one register, table entry or FIFO, stated in the interface specification (shadow registers refused while a table command runs) | built |
| Pipelined reset trees for the core and every MAC domain, with the outputs that carry transfers held off while a reset is on its way | built |

## Use

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the 16-port and 4-port builds, and the clock-domain crossing check on the 4-port build (`make lint/cdc-16` checks the 16-port build) |
| `make test` | every unit and top-level test on fixed seeds with assertions on. The 4-port top-level tests and the unit tests run in Verilator builds, which also write coverage data. The 16-port tests, the tests from a random start state and tests with their own parameters run in the simulator |
| `make test-long` | every Verilator test of `make test` again in the simulator, the 16-port tests of `make test` in the 16-port Verilator build, and `top_counter_latency16`, `top_psfp_gate_edges16`, `top_psfp_line_rate16`, `top_psfp_irq_learn16` and `top_learn_storm16` in both |
| `make elab` | structural check of the whole design for latches, loops, undriven and multiply driven nets |
| `make mutants` | the mutant table against its tests (`dv/mutants/README.rst`) |
| `make formal` | proofs at small sizes (`doc/formal.rst`); `make formal-long` runs the proof of the scheduler and crossbar together, which is too long for CI |
| `make coverage` | line and branch coverage over `rtl/` merged from the Verilator runs of `make test`, with the test plan's cover points (`doc/verification.rst`) |
| `make synth` | synthesis of the 16-port and 4-port builds for ASAP7 at the slow corner, with a summary (`doc/synthesis.rst`) |
| `make synth-units` | synthesis of single units as their own top at 16 ports |
| `make pnr` | layout of the 4-port build unit by unit on ASAP7, each of its 11 units and the port reset synthesized as its own top and laid out from one flow configuration and one constraint file, with the sign-off summary and the equivalence of each routed netlist (`doc/layout.rst`) |
| `make gate-sim` | one top-level test on the synthesized 4-port netlist, started from unknown values |
| `make ci` | lint, elab, test, coverage, mutants and formal side by side under one budget of `nproc` cores, with the wall and CPU seconds of each target, closing with a line `N passed, N failed` |

The test command is `make ci`, which `.ci/run` calls after installing what it needs and printing the number
of cores it has. `.ci/run` prints the processor time of the whole run before its closing line. CI does not
run `make test-long`, `make formal-long`, `make synth`, `make pnr` or `make gate-sim`, to stay inside its
time budget. The coverage figure of CI is measured over the 4-port build and the unit testbenches. The
tools behind these targets and their versions are listed in `tools/README.rst`.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | Verilog-2005 sources, one folder per unit, `rtl/alk_switch.f` for the whole design |
| `dv/` | testbenches, bound checkers, reference model, mutant table, formal proofs, coverage |
| `doc/` | specification (`doc/interface.rst`), unit behaviour (`doc/spec/`), design review, test plan, formal, synthesis and layout pages |
| `syn/` | constraints, synthesis and layout settings, report scripts |
| `sw/alk_regs.h` | register header |
| `tools/` | everything that names the simulator, synthesis, router and equivalence tools |

## Measured results

Every figure below was measured by the named make target, in simulation by the named test on its fixed seed.
Simulation figures come from the `make test` run inside `.ci/run` of 2026-12-22 on the RTL of this revision,
unless the row says otherwise.
Synthesis figures are at the ASAP7 slow corner.

| Figure | Target | Measured | Make target (test) |
| --- | --- | --- | --- |
| `.ci/run` on a fresh clone with an empty HOME | 30 minutes on 8 cores and 75 on 2, under 100 minutes of processor time | 30.9 minutes on 8 cores while `make pnr` ran beside it on three, 187.0 minutes of processor time (test 6,962 s, formal 3,970 s, mutants 137 s, lint 132 s, coverage 10 s, elab 5 s), 371 passed, 0 failed, 2 known failures, on 2027-01-04. Alone it took 24.4 minutes on the run before (2026-12-23). Two cores not measured | `.ci/run` |
| Line and branch coverage of `rtl/`, 4-port build and unit testbenches in Verilator | 90% of lines and of branches, every test plan cover point | 98.9% of Verilator's line points and 97.8% of its branch points, every test plan cover point hit; of the checkers' other cover points, a cut flush range was not hit | `make coverage` in `make ci` |
| Egress utilization, 64 B frames at line rate, a random derangement of the outputs each round, 4 ports | at least 99%, no drops | 99.96% worst port, no drops | `make test` (`top_line_rate`) |
| The same, 16 ports | at least 99%, no drops | 99.81% worst port, 99.92% mean, no drops | `make test` (`top_line_rate16`) |
| Hotspot: four outputs overloaded, lossless class, partners answering within the worst response, 16 ports | no lossless loss | none lost, 12 of 12 hot inputs raised PFC, hot outputs 99.72% worst and 99.74% mean | `make test` (`top_hotspot16`) |
| 15 inputs flooding 64 B lossless frames to every port, partners at the worst response, 16 ports | no lossless loss | none of 1,500 frames (22,500 copies) lost, PFC raised on every input, utilization 99.93% worst | `make test` (`top_flood15_lossless`) |
| Receive and transmit time stamp error against the ideal clock | at most 1.875 ns | 0.527 ns receive and 0.521 ns transmit | `make test` (`top_ptp_timestamps`) |
| Replica error across steps of 1 ns to 2 s both ways at plus and minus 200 ppm | at most 1 ns | 0.78 ns (three seeds) | `make test` (`time_step`) |
| Start of a frame waiting for its gate, `pfc_req` changing at every MAC cycle from 60 before to 6 after the opening, launcher alone, both modes | within 6.4 ns, no flush | 4 ns worst, no flush | `make test` (`egress_control_sweep`, `egress_control_sweep_preempt`) |
| The same at top level with PFC traffic, no control-frame allowance | within 6.4 ns | -3.69 ns worst over 92 frames, none late, no forced release | `make test` (`top_gate_pfc`) |
| Start of a frame waiting for its gate, 128 ns entries alternating class 7 alone and classes 0 to 6, best-effort frames always waiting that two at a time overrun their window, launcher alone, both modes | within 6.4 ns, no flush | 2 ns worst over 792 openings in each mode, no flush | `make test` (`egress_fetch_window`, `egress_fetch_window_preempt`) |
| Control frame start after a change of the pause request, 2,000 B frames on both channels, releases forced | within 419 MAC cycles (2,709.1 ns, interface specification) | 399 cycles, 15 of 16 releases forced | `make test` (`egress_control_forced`) |
| Forced releases on a list that meets the schedule condition | none | none, none late | `make test` (`egress_control_conforming`) |
| Use case 1 with a guard band, 2,000 scheduled frames on 16 loaded ports | within 6.4 ns, no loss | -3.74 ns worst, none late or lost, every scheduled frame offered at its input within five MAC cycles of its due time | `make test` (`top_uc1_guard16`), `make test-long` |
| Use case 1 with preemption, the same load | within 6.4 ns, no loss | -3.73 ns worst, none late or lost | `make test` (`top_uc1_preempt16`), `make test-long` |
| Use case 1 at 4 ports, 400 scheduled frames, a lossless class paused and released by the partner throughout | within 6.4 ns, no loss | -3.70 ns worst with the guard band and -3.71 ns with preemption, none late or lost, no forced release | `make test` (`top_uc1_pfc_guard`, `top_uc1_pfc_preempt`) |
| All 15 other inputs bursting into one output as its reserved window opens, 16 ports | every slot, within 6.4 ns | every slot, class 7 worst -2.84 ns, none late or lost | `make test` (`top_burst_open16`) |
| XOFF behind a preempted frame held through an express window | within 254 MAC cycles (1,625.6 ns) of the change | 140.8 ns worst of 25 control frames, 24 of them behind a held frame | `make test` (`top_control_held`) |
| Slots after a step landing in window 1,023 of a full table of 1,024 windows of 32 ns, forward and backward | every slot in its window | every slot, landing window ready 8,168 ns before the step | `make test` (`sched_walk_step_deep_forward`, `sched_walk_step_deep_back`) |
| Gate events after a step landing at either end of full 256-entry lists, 16 ports | at least 1.5 us ahead | first event 1,922 ns, later events 1,893 ns ahead, none lost | `make test` (`walker_step_deep`) |
| The same at top level, 4 ports: steps landing in window 1,023 and window 0 of a full table, and on entry 255 and entry 0 of full gate lists, forward and backward | every slot in its window, every frame within 6.4 ns of its opening | no slot of 800 watched each way in a wrong window; worst frame start -3.55 ns forward and -2.69 ns backward | `make test` (`top_step_full_resv_*`, `top_step_full_gates_*`) |
| Windows after a step inside an open window, plus and minus 200 ppm | no window lost, doubled or shortened | none | `make test` (`top_resv_step`) |
| Shaped class with a 1.5 Gb/s idle slope at 10 Gb/s | 15% of the line | 15.19% | `make test` (`top_cbs`) |
| Policed 64 B frames at line rate on every port, all metered | no frame lost | none lost | `make test` (`top_psfp_line_rate`), `make test-long` (`top_psfp_line_rate16`) |
| Counter read latency with a statistics record in every cycle | bounded | port and class 11 cycles, stream and meter 10 | `make test` (`csr_counter_latency`) |
| Stream and meter counter reads with policing at line rate on every port | bounded | 10 cycles in each of 119 reads (4 ports) | `make test` (`top_counter_latency`), `make test-long` (`top_counter_latency16`) |
| Requests that meet on one register, table entry or FIFO, in the same and neighbouring cycles | the outcome of the interface specification | every outcome as stated in 28 of 29 tests; `top_meet2_age_period` fails on one trial of 23 (known issue 6) | `make test` (`top_meet_*`, `top_meet2_*`, `top_meet3_*`) |
| Matched pairs per slot, every VOQ full, 16 ports | close to 16 | 15.95 | `make test` (`sched_full`) |
| MAC table lookups, DA and SA in one bank, 16 ports | 238 Mpps (one frame per 2.24 cycles) | one frame per 2.0 cycles (266 Mpps) | `make test` (`fdb_rate`) |
| Lossless headroom of one class, 64 B frames flooded to 15 outputs, 100 m link | no loss at the reset levels | 25 descriptors and 473 cells to spare (calculation in the interface specification) | `make test` (`top_pfc` checks XOFF at 224 descriptors) |
| Mutants killed or shown equivalent | 30 of 30, at most two waived | 26 killed, 4 proved equivalent, none waived; the one fault kept outside the draw is killed too | `make mutants`, `make formal` (`formal/mutant-*`) |
| Worst static slack of units alone, core clock 1.875 ns | no negative slack | scheduler +88 ps, register block +106 ps (MAC clocks +1,712 ps), policer +21 ps, transmit port +99.5 ps (MAC clock +1,544 ps). Transmission selection misses by 9 ps on 20 endpoints of the gate list walker's landing search (MAC clock +273 ps) and the time unit by 34 ps on 9 endpoints of the master clock and the cycle-start calculator (MAC clocks +341 ps), both paths of known issue 2. The register block and the time unit were run again after their MAC-domain ports were timed against the MAC clock of their port. Every crossing within its bound | `make synth-units` |
| Whole builds, core clock 1.875 ns and MAC clocks 6.4 ns | no negative slack | 4 ports: static -178 ps on 293 endpoints, layout estimate +8.9 ps, MAC clocks met with +467 ps, every clock crossing within its bound (982,788 cells, 787 macros); 16 ports: static -110 ps on 126 endpoints, layout estimate +13.7 ps, every MAC clock met with +444 ps or more, every clock crossing within its bound (3,803,467 cells, 1,901 macros). Plain `make synth` (two threads) on a clean checkout of this revision passed in 150 minutes on a shared machine | `make synth` (`synth/ports-4`, `synth/ports-16`) |
| 4-port netlist started from unknown values | every control output known after reset, frames forwarded | every control output known; 168 frames in, 161 forwarded and 7 dropped as the model predicts, on the netlist of an earlier revision with the same RTL (not run again on this one) | `make gate-sim` |
| Units of the 4-port build laid out, sign-off at both corners | every net routed, no DRC violation, no negative slack | plain `make pnr` passes in 52 minutes on this revision: all 11 units and the port reset, each with every clock at its required period, no DRC violation after routing or in the final layout, no wiring fault or unrouted net, no negative setup, hold, recovery or removal slack at either corner, every clock crossing within its bound, every routed netlist proved equivalent to its RTL; worst core setup slack +36 ps (input buffer, slow corner). The whole build is not laid out (known issue 3), and paths between units can miss where each unit passes (known issue 22) | `make pnr` |

`doc/synthesis.rst` lists the paths that were closed and those still failing, and `doc/layout.rst` the
figures of each layout.

## Known issues

Not run, not set up, or missed:

1. CI misses its processor time target: 187.0 minutes against 100 on the last run (184.9 and 137.3 on the
   runs before, the same proofs taking from 2,469 s to 3,970 s), so two cores would need about 93 minutes or
   more against 75 (not measured). The last run took 30.9 minutes on eight cores, over its 30, while a
   layout run used three of them; alone, the run before took 24.4. The largest parts are the
   tests of the 4-port Verilator build (a third of a short test is the 40 us of quiet at its end, in which a
   late or repeated frame would be caught), the 16-port tests in the simulator (about half of each is the
   bound checkers), the base cases of the gate and reservation walker proofs, the proofs of the
   asynchronous FIFO (about 17 minutes of processor time together) and the unit Verilator builds.
2. `make synth` misses the core clock in static timing: -178 ps on 293 endpoints in the 4-port build and
   -110 ps on 126 endpoints in the 16-port build, while both meet it by the layout estimate and every MAC
   clock meets. The failing paths, listed for both builds on the Synthesis page, are in the master clock's
   jump sums and the cycle-start calculator, the landing search and list timer status of the gate list
   walker, the fetch crossing's unfetched count, the receive beat's error flag, the policer's budget flags
   and meter calculation, the scheduler walker's due compare and list timer status, the output buffer's
   shared and guaranteed space counts and the port counter walk. The Synthesis page lists the paths that
   had two attempts.
3. The whole 4-port build (about 983,000 cells and 787 macros) is not laid out, because it would need about
   28 GB. Its units and the port reset are laid out one by one, so the paths between units and the reset
   stages and output masks of the top are timed only in synthesis (see known issue 22). The release is not
   made.
4. `make formal` needs more than its share of processor time. The asynchronous FIFO is now proved in full by
   property directed reachability, about 10 minutes for each direction, where its bounded check of 70 steps no
   longer finished within its limit once the port reset drain lengthened the resets it includes. The base case
   of the gate proof (`tsel_gate`) took 1,353 s of processor time and 2,331 s of wall time, so its limit is
   one hour, and the walker proof (`resv_walk`) grew with the second walk context (base case 891 s of
   processor time, limit one hour). The scheduler proof now closes by induction of length 4 (about 100 s in
   all, from about 600). The second invariant is not proved (`ibuf_voq` is not in `make formal`), the proof of
   the scheduler with its walker and the crossbar (`resv_fabric`) is bounded at 72 cycles and runs only in
   `make formal-long`, and its cover task reached two of its three cover statements (a reserved cell carried
   through the crossbar was not reached in 99 minutes). The gate proof with steps (`tsel_step`) does not
   finish.
5. Tests from a random start state and tests with their own parameters run in the simulator only, so
   their lines count in no coverage figure.

Failing tests kept in the suite (`dv/known_failures.txt`, with their reasons):

6. `top_meet2_age_period` fails in one of its 23 trials. With `AGE_PERIOD` written from 64 to 32 cycles 68
   cycles after a removal was seen, it measures intervals of 70, 21 and 35 cycles, where the interface
   specification gives 32 to 64 for the first and 32 for the others, and its slack for the delay of the
   `CNT_AGE` reads that see the removals is 10 cycles. Whether that delay or the visit is late is not yet
   found.
7. `top_review_age_flood16`: while fifteen ports flood one station at line rate, an untouched dynamic key
   of that station's set is not aged out. It goes 0.7 us after the flood ends, 17.5 us after its learn,
   where the interface specification allows 7.7 us at the test's aging interval. The specification allows
   late removal only while a bank is saturated by lookups, and the flood takes about 61% of that bank's
   cycles by the specification's hash. The cause is not yet found.

Weaknesses found by tests, proofs, review or reasoning:

8. A schedule without a gap of at least 102 ns free of gate events after the last frame in every 150 MAC
   cycles (960 ns) leaves no room for a control frame, so a change of `pfc_req` is released by force and the
   frame at the next opening can start late (`egress_control_packed`: 16 of 197 frames late, up to 513 ns).
   The use case 1 runs with PFC force no release, so no top-level test reaches such a schedule. Forced
   releases are counted with an interrupt. Such a schedule cannot
   meet both the 6.4 ns start and a bounded XOFF delay, and the choice between them is open (design review
   case R12).
9. The launcher's opening test and guard band see only the events in its window, which the gate walker fills
   about 1.4 us ahead after a list change with extension. A frame of up to 2,000 bytes whose close is not yet
   in the window can be decided and overrun its close, and a control frame can delay a frame at an opening not
   yet seen (design review case R15, not built). The proposed fix, a horizon sent by the walker below which
   every event has been sent, was reviewed and stalls or hangs a port in four cases that the design review
   lists, so it is not built until they are closed.
10. The block never refreshes a pause. A lossless class held in XOFF longer than the partner's pause time
    (65,535 quanta, 3.355 ms at 10 Gb/s) is resumed by the partner and can lose frames.
11. A reserved class is protected from the per-output first-cell lock by its own guaranteed output buffer
    space. This holds only under the configuration that the scheduler specification states (review case R6).
12. Within a time set's lead, windows and gates are not guaranteed. Commits, steps and sets refuse each other,
    so no change falls in that span.
13. The gate list walker restarts at a step by time, so a walker held behind (its ring full while its sender
    is held) could drop events before the step. `walker_step_deep` shows none lost in normal operation.
14. After a port reset, first cells that arrive at the output buffer within 32 cycles of the release are
    discarded and counted, because they may have been granted while the port was held.
15. A receive time stamp record is not produced while the port's replica is not locked.
16. These meetings have no stated outcome and no test yet: the transmission selection words written while the
    port transmits, and `OBUF_MIN` written while the output buffer reserves space for a frame (the output
    buffer specification asks that a class's minimum change only while the class holds no cells).
17. The Verilator build is slower than the simulator for the 16-port tests, so `make test` runs them in the
    simulator and `make test-long` runs them again in the 16-port Verilator build.
18. Aging visits go before learns and table commands in a bank. With `AGE_PERIOD` below 19,456 cycles and a
    bank saturated by lookups, the visits can hold the learns back for as long as the saturation lasts, and a
    MAC table command behind them can end in its time-out. This was found by reading and by runs of the MAC
    table testbench in which, with the aging interval I at 1 and 8 cycles, the last queued learn was not
    written within 3,000 cycles. No test of the suite covers it.
19. The proof of the asynchronous FIFO takes its global clock from an attribute that the formal reader
    ignores, so the rule that each input changes only at an edge of its own clock is not enforced there (the
    port reset proof now clocks its inputs itself). The port reset proof asks for a drain of 16 core cycles,
    where the design drains 19, so a drain shortened by up to three cycles would still prove, and its cover of
    a MAC reset alone is reached by a trace in which a core reset follows.
20. A core reset that comes while the core half of a port reset withdraws its request might, with a MAC clock
    faster than the core, let the core half clear its FIFO pointers after the MAC half has left reset. This
    was found by reasoning while the FIFO proof's reset model was examined, and is neither confirmed nor
    excluded by a run.
21. The scheduled cells of the use case 1 runs cross by iSLIP at class 7 before their reserved windows, so
    those runs never serve a cell through a reservation (none of about 22,000 reserved output slots of a
    16-port run is served with cells waiting). The reservation serves cells in `top_burst_open16`,
    `top_resv_early`, `top_resv_lend`, `top_resv_min`, `top_resv_step` and `top_sched_change*`. The runs offer a scheduled frame's first beat 550 ns before its window, so its last beat arrives
    435 to 545 ns before it, where the interface specification asks 550 ns for the guarantee.
22. The constraints of a unit laid out alone take a fifth of the core period outside each port, so a unit
    may spend four fifths of it between a port and its registers, and two units joined port to port may
    need up to 160% of the period together. The fetch interface from transmission selection into the output
    buffer adds up to -165 ps on the layouts of both units, although each passes. With half the period
    outside each port, the receiving side of about 15 interfaces fails in the synthesis of each unit alone
    (the worst in transmission selection at -332 ps, the input buffer at -310 ps and the output buffer at
    -288 ps), and no output path fails. In the unit netlists, before layout, no joined pair exceeds one
    period, but four pairs have less than 220 ps to spare: the fetch and the transmit handshake between the
    output buffer and its neighbours, the lossless mask into the input buffer and the slot phase from the
    scheduler. These figures come from `make pnr-synth/<unit>` with a copy of the unit constraints, not from
    a target of the repository.

The block is not yet released: the conditions above hold it back.
