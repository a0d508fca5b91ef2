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
| Hold and release of the MAC merge sublayer, two credit-based shapers per port, express and preemptable channels, flush behind a busy channel | built |
| Control frames of the MAC counted in the launcher's backlog from each change of `pfc_req` | built |
| PTP master clock with rate adjustment, timed steps with epochs, disciplined replicas per MAC domain, PPS | built |
| Cycle-start calculator shared by every schedule engine, joint commit of schedules, step and commit refused in each other's lead | built |
| 64-bit counters in RAM per port, port and class, stream filter and meter, with fixed read latencies; interrupts | built |

## Use

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the 16-port and 4-port builds |
| `make test` | every unit and top-level test on fixed seeds with assertions on; each testbench is compiled once in the simulator, and the 16-port tests, both use case 1 runs and one 4-port test run in an optimized Verilator build |
| `make test-long` | the two use case 1 acceptance runs in the simulator, over an hour each |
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
Simulation figures come from the `.ci/run` of 2026-12-20 on the landed RTL. Synthesis figures are at the
ASAP7 slow corner.

| Figure | Target | Measured | Make target (test) |
| --- | --- | --- | --- |
| `.ci/run` on a fresh clone with an empty HOME | 30 minutes on 8 cores, 75 on 2 | 28.7 minutes on 6 cores (cores 2 to 7) and 81.8 minutes on 2 cores (cores 0 and 1) of one 8-core machine, both on 2026-12-20 side by side, each with 264 passed, 0 failed and 4 known failures; the two-core run misses its target | `.ci/run` |
| Egress utilization, 64 B frames at line rate, a random derangement of the outputs each round, 4 ports | at least 99%, no drops | 99.95% worst port, no drops | `make test` (`top_line_rate`) |
| The same, 16 ports | at least 99%, no drops | 99.72% worst port, 99.88% mean, no drops | `make test` (`top_line_rate16`) |
| Receive and transmit time stamp error against the ideal clock | at most 1.875 ns | 0.522 ns and 0.524 ns | `make test` (`top_ptp_timestamps`) |
| Replica error across steps of 1 ns to 2 s both ways at plus and minus 200 ppm | at most 1 ns | 0.80 ns (replica schedule time at a MAC edge, three seeds) | `make test` (`time_step`) |
| Start of a frame waiting for its gate, launcher alone | within 6.4 ns of the opening | 3 ns worst over 40 windows | `make test` (`egress_gate_open`) |
| The same at top level, schedules committed with a base time in the past | within 6.4 ns | 3.64 ns and 3.24 ns worst, none late | `make test` (`top_sched_change_bases`, `top_sched_change`) |
| Use case 1 with a guard band, 2,000 scheduled frames on 16 loaded ports | within 6.4 ns, no loss | fails: 8 of 2,000 late (worst 1,601.84 ns, a whole 1.6 us cycle, on ports 3 and 15), none lost; 94 best-effort frames dropped by input buffer admission; utilization not printed | `make test` (`top_uc1_guard16`) |
| Use case 1 with preemption, the same load | within 6.4 ns, no loss | -3.73 ns worst, none late or lost; 12,027 best-effort frames offered, none dropped; utilization not printed | `make test` (`top_uc1_preempt16`) |
| Reserved pairs connected in every slot of their windows, 16 inputs bursting into one output | every slot | every slot (474 reserved output slots, none missed) | `make test` (`top_resv_burst16`) |
| Windows after a step inside an open window, plus and minus 200 ppm | no window lost, doubled or shortened | none; class 7 starts within 3.73 ns | `make test` (`top_resv_step`) |
| Shaped class with a 1.5 Gb/s idle slope at 10 Gb/s | 15% of the line | 15.19% | `make test` (`top_cbs`) |
| Policed 64 B frames at line rate on every port, all metered | no frame lost | none lost | `make test` (`top_psfp_line_rate`, `top_psfp_line_rate16`) |
| Counter read latency with a statistics record in every cycle | bounded | port and class 11 cycles, stream and meter 10 | `make test` (`csr_counter_latency`) |
| Stream and meter counter reads, 16 ports policed at line rate | bounded | 10 cycles in each of 117 reads | `make test` (`top_counter_latency16`) |
| Matched pairs per slot, every VOQ full, 16 ports | close to 16 | 15.95 | `make test` (`sched_full`) |
| MAC table lookups, DA and SA in one bank, 16 ports | 238 Mpps (one frame per 2.24 cycles) | one frame per 2.0 cycles (266 Mpps) | `make test` (`fdb_rate`) |
| Lossless flood with two paused outputs | no lossless loss | no loss, PFC raised | `make test` (`ibuf_pfc_flood`) |
| Mutants killed or shown equivalent | 30 of 30, at most two waived | 26 killed, 4 argued equivalent in writing, none waived | `make mutants` |
| Worst static slack of each unit alone, core clock 1.875 ns | no negative slack | scheduler +65 ps, registers +79 ps, time +74 ps, policer +18 ps, transmission selection +125 ps (MAC clock +555 ps), transmit port +517 ps | `make synth-units` |
| Units of the 4-port build laid out, sign-off at both corners | every net routed, no DRC violation, no negative slack | 10 of 11 units laid out: crossbar, receive port, transmit port, scheduler, MAC table and time pass; output buffer (5), transmission selection (6), registers (41) and policer (19) keep router DRC violations; the input buffer is not closed (7,954). No negative setup or hold slack at either corner in any layout that reached extraction; every routed netlist proved equal to its RTL | `make pnr` |

`doc/synthesis.rst` lists every path that was closed, and `doc/layout.rst` the figures of each layout.

## Known issues

Not run or not set up:

1. CI does not run `make coverage`. One run of it on the landed RTL (6 cores, 2026-12-20) measured 96.1% of
   lines and 94.7% of branches over `rtl/`, every unit at or above 90% except the MAC table's branches
   (88.8%), and it fails because two runs wrote no coverage data: `top_gate_flush`, a known failure, and
   `top_psfp_uc5`, which passes in the simulator but reaches the testbench watchdog at 3,000 us in the
   Verilator build (cause not found). Every cover point of the test plan was hit except all 16 inputs
   bursting into one output as its window opens. `tb_csr` and `tb_time` do not build in Verilator 5.052.
2. `make synth` was not rerun on the landed RTL. The whole 4-port build synthesized by `make gate-sim` on an
   earlier revision missed the core clock by 509 ps on 763 endpoints (scheduler matcher to the policer's
   gate-list pool) and MAC clock 2 by 236 ps (time replica to transmission selection).
3. The whole 4-port build (939,087 cells and 733 macros) is not laid out, because it would need about
   28 GB. The units with a `mac_clk` bus (time, registers) time all their ports against the core clock in
   their layouts.
4. `make gate-sim` fails: started from unknown values, the 4-port netlist leaves reset with `tx_hold` and
   `s_rx_tready` unknown, because the core-side state register of `alk_port_reset` has no reset and leaves
   its unknown state in the RTL only through the case default.
5. No clock-crossing check is run. Bypassing a synchronizer (for example on `pfc_req`) is invisible to
   simulation.
6. `make formal` needs about 50 minutes of processor time, over the aim of 15 on two cores. The second
   invariant (every admitted frame leaves once and in order) is not proved, because neither buffer has a
   reduced-size parameter. The gate proof with steps, epochs and configuration changes (`tsel_step`) did not
   finish and is not in `make formal`. The walker proof is bounded at 66 cycles.
7. The four equivalent mutants are argued in writing, not proved with eqy or mcy.
8. CI takes 81.8 minutes on two cores, over its 75-minute budget. On two cores the tests take the whole run
   and the proofs 37 minutes beside them; the largest parts are the two use case 1 runs, the 16-port
   Verilator build, the gate proof and the batch of 4-port top-level tests.

Failing tests kept in the suite (`dv/known_failures.txt`, with their reasons):

9. `top_gate_flush`: a class 1 frame flushed behind a preempted frame already has its beats in the
   preemptable channel, and they are dropped one per MAC cycle after the preempted frame ends, so class 0
   misses its window in 9 of 16 rounds. A faster drop in the transmit port is not built.
10. `top_uc1_guard16`: 8 of 2,000 scheduled frames start late, six of them a whole 1.6 us cycle late
    (worst 1,601.84 ns) and two by about 72 ns, on ports 3 and 15. None is lost. The cause is not yet found.
11. `top_gate_pfc`: a class 7 frame queued behind a best-effort frame that a control frame delayed past its
    close starts 15.5 ns late, a case the three control frame delays of the specification do not cover.
12. `top_commit_step`: the walker checker's window-in-force assertion fires for the slots around a backward
    step of 700 ns made after a commit. The slots and gates that the test checks at the ports match the
    model, and whether the walker or the checker is wrong is not yet found.

Weaknesses found by tests, proofs, review or reasoning:

13. A control frame waits for a preempted frame that is held, for example through a long express window,
    so XOFF can leave far too late and lossless frames can be lost (review case R10). The proposed fix, a
    control frame sent as express traffic between fragments, is not built.
14. A change of `pfc_req` just before a window can still delay a scheduled frame by up to 70.4 ns per
    control frame, as the interface specification states.
15. A reserved class is protected from the per-output first-cell lock by its own guaranteed output buffer
    space. This holds only under the configuration that the scheduler specification states (review case
    R6).
16. A MAC control frame inserted after a launch that the MAC has not yet accepted delays that frame, and a
    launched frame cannot be withdrawn.
17. Windows and stream gates around a time set (as opposed to a step) are not guaranteed. A commit made in
    a time set's lead is not refused, unlike a step.
18. After a port reset, first cells that arrive at the output buffer within 32 cycles of the release are
    discarded and counted, because they may have been granted while the port was held.
19. A receive time stamp record is not produced while the port's replica is not locked.
20. The default descriptor XOFF level (1,536) leaves about 340 ns of headroom after the switch's own share
    of the round trip, too little for the link and partner in a 15-way flood of 64 B lossless frames.
21. The policer meets the core clock alone by 18 ps, and single paths moved by up to 100 ps between runs.
22. Each use case 1 run takes about 800 s of processor time in the Verilator build, over the aim of a few
    minutes on two cores, and the 16-port Verilator build itself about 820 s.

The block is not yet released: the conditions above hold it back.
