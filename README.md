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
| 8K-entry MAC table in two banks, learning of new and moved stations, aging, static entries, VLAN membership | built |
| Stream identification, 1,024 stream filters, maximum SDU and blocking | built |
| 256 stream gates (802.1Qci) with admin and operational lists that follow timed steps, invalid-receive and octets-exceeded closing | built |
| 256 two-rate three-color color-aware meters, one frame every two cycles | built |
| Input buffer with 128 VOQs, multicast by reference count, admission on cells and descriptors, PFC and PAUSE with a 24-cycle hold of each request value | built |
| Reservation table of 1,024 windows per bank, walker, pre-match of reserved pairs and lending | built |
| Three-iteration iSLIP with eight priority levels and a per-output first-cell lock | built |
| Output buffer with a reassembly context per input and class, guaranteed space per class, channel flush | built |
| 802.1Qbv gate control lists of 256 entries per port, gate events in the MAC domain, guard band on the MAC's own pacing | built |
| Hold and release of the MAC merge sublayer, two credit-based shapers per port, express and preemptable channels, flush behind a busy channel with the flushed beats discarded at the core side | built |
| Control frames of the MAC counted in the launcher's backlog from each change of `pfc_req`, and sent between the fragments of a held preempted frame | built |
| PTP master clock with rate adjustment, timed steps with epochs, disciplined replicas per MAC domain, PPS | built |
| Cycle-start calculator shared by every schedule engine, joint commit of schedules, step, time set and commit refused in each other's lead | built |
| 64-bit counters in RAM per port, port and class, stream filter and meter, with fixed read latencies; interrupts | built |

## Use

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the 16-port and 4-port builds |
| `make test` | every unit and top-level test on fixed seeds with assertions on; each testbench is compiled once in the simulator, and one 4-port test also runs in the Verilator build |
| `make test-long` | the two use case 1 acceptance runs in the 16-port Verilator build |
| `make elab` | structural check of the whole design for latches, loops, undriven and multiply driven nets |
| `make mutants` | the mutant table against its tests (`dv/mutants/README.rst`) |
| `make formal` | proofs at small sizes (`doc/formal.rst`) |
| `make coverage` | line and branch coverage over `rtl/` from the Verilator runs, with the test plan's cover points (`doc/verification.rst`) |
| `make synth` | synthesis of the 16-port and 4-port builds for ASAP7 at the slow corner, with a summary (`doc/synthesis.rst`) |
| `make synth-units` | synthesis of single units as their own top at 16 ports |
| `make pnr` | layout of the units of the 4-port build on ASAP7, with sign-off summary and equivalence of each routed netlist (`doc/layout.rst`) |
| `make gate-sim` | one top-level test on the synthesized 4-port netlist, started from unknown values |
| `make ci` | lint, elab, test, mutants and formal side by side under one budget of `nproc` cores, closing with a line `N passed, N failed` |

The test command is `make ci`, which `.ci/run` calls after installing what it needs and printing the number
of cores it has. CI does not run `make test-long`, `make coverage`, `make synth`, `make pnr` or
`make gate-sim`, to stay inside its time budget. The tools behind these targets and their versions are
listed in `tools/README.rst`.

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
Simulation figures come from the `.ci/run` of 2026-12-21 on the landed RTL. Synthesis figures are at the
ASAP7 slow corner.

| Figure | Target | Measured | Make target (test) |
| --- | --- | --- | --- |
| `.ci/run` on a fresh clone with an empty HOME | 30 minutes on 8 cores, 75 on 2 | 15.6 minutes on 6 cores (cores 2 to 7) and 43.4 minutes on 2 cores (cores 0 and 1) of one 8-core machine, both on 2026-12-21 side by side, each with 290 passed and 0 failed (246 tests, no known failure) | `.ci/run` |
| Egress utilization, 64 B frames at line rate, a random derangement of the outputs each round, 4 ports | at least 99%, no drops | 99.95% worst port, no drops | `make test` (`top_line_rate`) |
| The same, 16 ports | at least 99%, no drops | 99.80% worst port, 99.91% mean, no drops | `make test` (`top_line_rate16`) |
| Receive and transmit time stamp error against the ideal clock | at most 1.875 ns | 0.522 ns and 0.524 ns | `make test` (`top_ptp_timestamps`) |
| Replica error across steps of 1 ns to 2 s both ways at plus and minus 200 ppm | at most 1 ns | 0.80 ns (replica schedule time at a MAC edge, three seeds) | `make test` (`time_step`) |
| Start of a frame waiting for its gate, launcher alone | within 6.4 ns of the opening | 3 ns worst over 40 windows | `make test` (`egress_gate_open`) |
| The same at top level, schedules committed with a base time in the past | within 6.4 ns | 3.64 ns and 3.24 ns worst, none late | `make test` (`top_sched_change_bases`, `top_sched_change`) |
| Use case 1 with a guard band, 2,000 scheduled frames on 16 loaded ports | within 6.4 ns, no loss | -3.76 ns worst, none late or lost; best-effort utilization 83.50% mean (67.90% to 70.33% on the ports with scheduled traffic, 95.33% to 99.89% on the others); 39 best-effort frames dropped by input buffer admission. In the 16-port Verilator build: -3.71 ns, none late or lost, 83.06% mean, 99 dropped by admission | `make test` (`top_uc1_guard16`), `make test-long` |
| Use case 1 with preemption, the same load | within 6.4 ns, no loss | -3.75 ns worst, none late or lost; best-effort utilization 86.02% mean (74.69% to 75.64% on the ports with scheduled traffic, 91.20% to 99.91% on the others); none dropped. In the 16-port Verilator build: -3.73 ns, none late or lost, 86.85% mean, none dropped | `make test` (`top_uc1_preempt16`), `make test-long` |
| All 15 other inputs bursting into one output as its reserved window opens, 16 ports | every slot, within 6.4 ns | every slot (869 reserved output slots, none missed), class 7 worst -3.60 ns, none late or lost, no best-effort frame dropped | `make test` (`top_burst_open16`) |
| XOFF behind a preempted frame held through an express window | within 1,856 ns (interface specification) | 198.4 ns worst of 24 control frames, each sent between fragments | `make test` (`top_control_held`) |
| Reserved pairs connected in every slot of their windows, 16 inputs bursting into one output | every slot | every slot (474 reserved output slots, none missed) | `make test` (`top_resv_burst16`) |
| Windows after a step inside an open window, plus and minus 200 ppm | no window lost, doubled or shortened | none; class 7 starts within 3.73 ns | `make test` (`top_resv_step`) |
| Shaped class with a 1.5 Gb/s idle slope at 10 Gb/s | 15% of the line | 15.19% | `make test` (`top_cbs`) |
| Policed 64 B frames at line rate on every port, all metered | no frame lost | none lost | `make test` (`top_psfp_line_rate`, `top_psfp_line_rate16`) |
| Counter read latency with a statistics record in every cycle | bounded | port and class 11 cycles, stream and meter 10 | `make test` (`csr_counter_latency`) |
| Stream and meter counter reads, 16 ports policed at line rate | bounded | 10 cycles in each of 116 reads | `make test` (`top_counter_latency16`) |
| Matched pairs per slot, every VOQ full, 16 ports | close to 16 | 15.95 | `make test` (`sched_full`) |
| MAC table lookups, DA and SA in one bank, 16 ports | 238 Mpps (one frame per 2.24 cycles) | one frame per 2.0 cycles (266 Mpps) | `make test` (`fdb_rate`) |
| Lossless flood with two paused outputs | no lossless loss | no loss, PFC raised | `make test` (`ibuf_pfc_flood`) |
| Mutants killed or shown equivalent | 30 of 30, at most two waived | 26 killed, 4 proved equivalent, none waived | `make mutants`, `make formal` (`formal/mutant-*`) |
| Worst static slack of each unit alone, core clock 1.875 ns | no negative slack | scheduler +65 ps, registers +79 ps, time +74 ps, policer +18 ps, transmission selection +125 ps (MAC clock +555 ps), transmit port +121 ps (rerun after its flush discard); the other units were not rerun after the paths closed for the whole builds | `make synth-units` |
| Whole builds, core clock 1.875 ns and MAC clocks 6.4 ns | no negative slack | 4 ports: static -138 ps on 976 endpoints, layout estimate +52 ps, MAC clocks met; 16 ports: static -207 ps on 1,143 endpoints, layout estimate -25 ps, MAC clocks 5 and 12 -61 and -100 ps (run on a shared machine, 5 min and 20 min wall, 3.0 GB and 10.3 GB) | `make synth` |
| 4-port netlist started from unknown values | every control output known after reset, frames forwarded | every control output known; 168 frames in, 161 forwarded and 7 dropped as the model predicts, no error | `make gate-sim` |
| Units of the 4-port build laid out, sign-off at both corners | every net routed, no DRC violation, no negative slack | 10 of 11 units laid out: crossbar, receive port, transmit port, scheduler, MAC table and time pass; output buffer (5), transmission selection (6), registers (41) and policer (19) keep router DRC violations; the input buffer is not closed (7,954). No negative setup or hold slack at either corner in any layout that reached extraction; every routed netlist proved equal to its RTL. Laid out on the RTL of 2026-12-20, not rerun since | `make pnr` |

`doc/synthesis.rst` lists every path that was closed, and `doc/layout.rst` the figures of each layout.

## Known issues

Not run or not set up:

1. CI does not run `make coverage`: its two Verilator builds and about 70 runs, estimated from their single
   times at about 50 minutes more on two cores, would take CI past its two-core budget. The last full run (6 cores, 2026-12-20, on earlier RTL) measured 96.1% of lines and 94.7% of
   branches over `rtl/`, every unit at or above 90% except the MAC table's branches (88.8%). `top_psfp_uc5`
   passes in the simulator but stalls after its stream gate commit at 79.8 us in the 4-port Verilator build
   and reaches the testbench watchdog (cause not found), so `make coverage` fails on it. The cover point of
   all inputs bursting into one output as its window opens now leaves out the output's own input, which
   never holds a frame for it; it has not been measured since.
2. `make synth` misses the core clock in static timing: -138 ps on 976 endpoints in the 4-port build, most of
   them behind the input buffer's unbuffered initialization flag, and -207 ps on 1,143 endpoints in the
   16-port build. By the layout estimate the 4-port build meets (+52 ps) and the 16-port build misses by
   25 ps, on the walker's accumulated end in transmission selection. In the 16-port build the transmit
   port's commit crossing to the output buffer's rewind records misses by 193 ps, and MAC clocks 5 and 12
   miss by 61 and 100 ps in the time replica. The core reset input reaches the units at about 1,000 ps.
   The runs shared the machine with other jobs.
3. The whole 4-port build (about 944,000 cells and 787 macros) is not laid out, because it would need about
   28 GB. The units with a `mac_clk` bus (time, registers) time all their ports against the core clock in
   their layouts. `make pnr` was not rerun on this revision.
4. No clock-crossing check is run. Bypassing a synchronizer (for example on `pfc_req`) is invisible to
   simulation.
5. `make formal` needs about 29 minutes of processor time for the unit proofs (1,748 s in one run) and about
   4 minutes for the mutant equivalence proofs, over the aim of 15 on two cores; the gate proof's base case
   alone takes about 10. The second invariant (every admitted frame leaves once and in order) is not proved:
   both buffers have size parameters, and the proof of one input buffer VOQ (`ibuf_voq`) has checked 32
   steps, not decided step 33 and is not in `make formal`; the same properties run as bound assertions in
   the top-level tests. The gate proof with steps, epochs and configuration changes (`tsel_step`) did not
   finish and is not in `make formal`. The walker proof is bounded at 66 cycles, because k-induction at
   depth 40 fails on an unreachable table state. The reader's rule beyond each equivalent mutant's module is
   argued in writing.

Failing tests kept in the suite (`dv/known_failures.txt`, with their reasons):

None. `top_gate_flush`, `top_uc1_guard16`, `top_gate_pfc` and `top_commit_step` pass since the fixes of
their causes.

Weaknesses found by tests, proofs, review or reasoning:

6. A scheduled frame waiting for its gate is delayed by up to 70.4 ns for each change of `pfc_req` between
   the decision of the last frame before its opening and its own first beat, because a control frame goes
   ahead of every frame the MAC has not accepted and a launched frame cannot be withdrawn. `top_gate_pfc`
   measures a class 7 frame 98.32 ns late at seed 81 under this rule, over the 6.4 ns of the requirements.
   The launcher does not reserve room for control frames still counted ahead of a decided frame.
7. A reserved class is protected from the per-output first-cell lock by its own guaranteed output buffer
   space. This holds only under the configuration that the scheduler specification states (review case
   R6).
8. Within a time set's lead, windows and gates are not guaranteed, and a slot of the new epoch has no window
   until its engine has placed itself again. Commits and time sets refuse each other, so no change falls in
   that span. Exact windows after the lead are argued from the calculator's worst queue and checked only at
   walker level (`sched_walk_set`).
9. After a step the reservation walker finishes the cut cycle before it skips into the new one. With eight
   32 ns windows before the step the skip has 256 ns (about 25 windows), so a landing that needs more
   leaves the first slots after the step without a window.
10. The walker of transmission selection also drops its state on a restart. Whether it can lose events
    before a step, as the reservation walker did, has not been checked.
11. After a port reset, first cells that arrive at the output buffer within 32 cycles of the release are
    discarded and counted, because they may have been granted while the port was held.
12. A receive time stamp record is not produced while the port's replica is not locked.
13. The default descriptor XOFF level (1,536) leaves about 340 ns of headroom after the switch's own share
    of the round trip, too little for the link and partner in a 15-way flood of 64 B lossless frames.
14. The policer met the core clock alone by 18 ps before its gate lookup changed, and single paths moved by
    up to 100 ps between runs. The transmit port now meets it alone by 121 ps.
15. The interface specification states no outcome for these meetings that software can cause: a write to
    the table data or index registers while a command is busy, a MAC table delete or write by index against
    a learn of the same key, a meter write during that meter's update, a counter clear while a clear runs,
    a time stamp FIFO pop as an entry is pushed, a time set while a step is pending, a port MAC
    configuration write while it is busy, and aging against a hit or learn of the same entry.
16. The Verilator build is slower than the simulator. The use case 1 runs take about 600 s each in the
    16-port Verilator build (`make test-long`), after a build of about 780 s, against 190 s to 250 s each in
    the simulator, and the 4-port runs about 20 s against 15 s for `top_unicast`. About three quarters of a
    Verilator run is the design and checker logic. `make test` therefore runs the 16-port tests in the
    simulator, and `make coverage` runs them again in the Verilator build.

The block is not yet released: the conditions above hold it back.
