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
| 256 stream gates (802.1Qci) with admin and operational lists, invalid-receive and octets-exceeded closing | built |
| 256 two-rate three-color color-aware meters, one frame every two cycles | built |
| Input buffer with 128 VOQs, multicast by reference count, admission on cells and descriptors, PFC and PAUSE | built |
| Reservation table of 1,024 windows per bank, walker, pre-match of reserved pairs and lending | built |
| Three-iteration iSLIP with eight priority levels and a per-output first-cell lock | built |
| Output buffer with a reassembly context per input and class, guaranteed space per class, channel flush | built |
| 802.1Qbv gate control lists of 256 entries per port, gate events in the MAC domain, guard band | built |
| Hold and release of the MAC merge sublayer, two credit-based shapers per port, express and preemptable channels | built |
| PTP master clock with rate adjustment, timed steps with epochs, disciplined replicas per MAC domain, PPS | built |
| Cycle-start calculator shared by every schedule engine, joint commit of schedules | built |
| 64-bit counters in RAM per port, port and class, stream filter and meter; interrupts | built |

## Use

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the 16-port and 4-port builds |
| `make test` | every unit and top-level test on fixed seeds with assertions on, and one top-level test built with Verilator |
| `make test-long` | the two use case 1 acceptance runs (2,000 scheduled frames on 16 loaded ports), about 70 minutes each |
| `make elab` | structural check of the whole design for latches, loops, undriven and multiply driven nets |
| `make mutants` | the mutant table against its tests |
| `make synth` | synthesis of the 16-port and 4-port builds for ASAP7 at the slow corner, with a summary (`doc/synthesis.rst`) |
| `make synth-units` | synthesis of single units as their own top at 16 ports |
| `make formal` | proofs at small sizes (`doc/formal.rst`) |
| `make ci` | lint, elab, test, mutants and formal, closing with a line `N passed, N failed` |

The test command is `make ci`, which `.ci/run` calls after installing what it needs. CI does not run
`make test-long` or `make synth`, because either alone would take most of the two-hour budget of a
two-core machine. The tools behind these
targets and their versions are listed in `tools/README.rst`.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | Verilog-2005 sources, one folder per unit, `rtl/alk_switch.f` for the whole design |
| `dv/` | testbenches, bound checkers, reference model, mutant table, formal proofs |
| `doc/` | specification (`doc/interface.rst`), unit behaviour (`doc/spec/`), design review, test plan |
| `sw/alk_regs.h` | register header |
| `tools/` | everything that names the simulator and synthesis tools |

## Measured results

Every figure below was measured by the named make target, in simulation by the named test on its fixed seed.
Synthesis figures are at the ASAP7 slow corner before layout. Nothing has been laid out yet.

| Figure | Target | Measured | Make target (test) |
| --- | --- | --- | --- |
| Egress utilization, 64 B frames at line rate, uniform random destinations, 4 ports | at least 99%, no drops | 100.0% worst port, no drops | `make test` (`top_line_rate`) |
| The same, 16 ports | at least 99%, no drops | 99.80% worst port, no drops | `make test` (`top_line_rate16`) |
| Receive and transmit time stamp error against the ideal clock | at most 1.875 ns | 0.522 ns and 0.524 ns | `make test` (`top_ptp_timestamps`) |
| Replica error across steps of 1 ns to 2 s both ways at plus and minus 200 ppm | at most 1 ns | 0.56 ns (replica schedule time at a MAC edge) | `make test` (`time_step`) |
| Start of a frame waiting for its gate, launcher alone | within 6.4 ns of the opening | 4 ns worst over 40 windows | `make test` (`egress_gate_open`) |
| The same at top level, schedules committed with a base time in the past | within 6.4 ns | 3.6 ns worst; one frame of 29 at 14.6 ns in `top_sched_change` | `make test` (`top_sched_change_bases`, `top_sched_change`) |
| Use case 1, 2,000 scheduled frames on 16 loaded ports | within 6.4 ns, no loss | not completed; 80 frames gave 3.7 ns with no loss except one frame at 7.6 ns | `make test-long` (`top_uc1_guard16`) |
| Reserved pairs connected in every slot of their windows, 16 inputs bursting into one output | every slot | every slot | `make test` (`top_resv_burst16`) |
| Windows after a step inside an open window, plus and minus 200 ppm | no window lost, doubled or shortened | none; class 7 starts within 3.5 ns | `make test` (`top_resv_step`) |
| Shaped class with a 1.5 Gb/s idle slope at 10 Gb/s | 15% of the line | 15.19% | `make test` (`top_cbs`) |
| Policed 64 B frames at line rate on every port, all metered | no frame lost | none lost | `make test` (`top_psfp_line_rate`) |
| Matched pairs per slot, every VOQ full, 16 ports | close to 16 | 15.95 | `make test` (`sched_full`) |
| MAC table lookups, DA and SA in one bank, 16 ports | 238 Mpps (one frame per 2.24 cycles) | one frame per 2.0 cycles (266 Mpps) | `make test` (`fdb_rate`) |
| Lossless flood with two paused outputs | no lossless loss | no loss, PFC raised | `make test` (`ibuf_pfc_flood`) |
| Mutants killed or shown equivalent | 30 of 30, at most two waived | 26 killed, 4 equivalent, none waived | `make mutants` |
| Worst static slack of each unit alone, core clock 1.875 ns | no negative slack | scheduler +65 ps, registers +58 ps, time +60 ps, transmission selection +103 ps, transmit port +517 ps, policer -344 ps | `make synth-units` |

`doc/synthesis.rst` lists every path that was closed and the policer paths that still miss.

## Known issues

Not set up or not run:

1. `make pnr` (layout of the 4-port build) and `make coverage` (line and branch coverage from the top-level
   testbench in Verilator) are not set up. CI does not run `make synth` (see `doc/synthesis.rst`).
2. No clock-crossing check is run. Bypassing a synchronizer (for example on `pfc_req`) is invisible to
   simulation.

Failing tests kept in the suite (`dv/known_failures.txt`):

3. `top_gate_flush`: a preemptable frame fetched just before an express frame arrives waits behind the frame
   the express frame preempted, because a flush is taken only while its channel is free. The class behind it
   misses its window and later rounds follow.
4. `top_sched_change`, `top_sched_time`, `top_uc1_guard16` and `top_uc1_preempt16`, each with the reason given
   in that file.

Weaknesses found by tests, proofs or reasoning:

5. A reserved class is protected from the per-output first-cell lock by its own guaranteed output buffer
   space. This holds only under the configuration that the scheduler specification states (review case R6).
6. A MAC control frame inserted after a launch delays that frame past its gate close, because a launched
   frame cannot be withdrawn.
7. A forward time step that jumps over a stream gate's pending change starts the gate's new list late, and a
   backward step that lands inside a commit's lead can show a stream gate's new initial state early. Windows
   and gates around a time set (as opposed to a step) are not guaranteed.
8. A commit and a step whose leads overlap take two calculator round trips in turn, which the leads cover
   only while the calculator queue is under half its worst.
9. After a port reset, first cells that arrive at the output buffer within 32 cycles of the release are
   discarded and counted, because they may have been granted while the port was held.
10. A receive time stamp record is not produced while the port's replica is not locked.
11. The formal proofs of the output buffer space, the asynchronous FIFO and the transmission selection gate
    invariant are bounded (12, 60, and 26 and 20 steps). The whole output and input buffers are not proved,
    and the gate proof leaves out steps, epochs and configuration changes.
12. Reads of stream and meter counters wait while the policer sends a statistics record in every cycle, so
    their read latency is not bounded.
13. The policer still misses the core clock at the slow corner after two attempts: -344 ps static slack on the
    address nets of its gate-list pool RAM and 11 ps short in the layout estimate of synthesis. The fix, the
    RAM wrapper's registered inputs with the extra cycle taken into the gate walk, is not built. The
    launcher's guard band arithmetic in the MAC domain varies between -68 and +274 ps of static slack from
    run to run.

Failing tests and checks kept in the suite are listed in `dv/known_failures.txt` with their reasons.
