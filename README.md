# Alkanet-TSN

Alkanet-TSN is a 16-port 10 Gb/s time-sensitive Ethernet switch core for a 533 MHz core clock on ASAP7. Frames
are received in each port's MAC clock domain, time-stamped, parsed, looked up, policed and stored whole as
chains of 64-byte cells in the input buffer of their ingress port. Once per 8-cycle cell time a scheduler
connects inputs to outputs through a registered crossbar. Each output reassembles frames into eight class
queues, and transmission selection starts each frame in the MAC domain against a local replica of the PTP
clock.

```
 MAC rx ─► port_rx ─► ibuf[i] ══► xbar ══► obuf[o] ─► port_tx ─► MAC tx (express, preemptable, hold)
              │          ▲   ▲       ▲        │   ▲       ▲
              ▼          │   │grant  │config  │   │fetch  │launch
          fdb ─► psfp ───┘   └ sched ┘ ◄ ready┘   └───── tsel[o]
 time: PTP master in the core, one replica per MAC domain      csr: AXI4-Lite, tables, counters
```

## Features

| Feature | State |
| --- | --- |
| Store-and-forward path through every unit, 16 ports (4 in the reduced build) | see measured results |
| Parser for two VLAN tags, PTP event detection, receive time stamps | built |
| 8K-entry MAC table in two banks, learning, aging, static entries, VLAN membership | built |
| Stream identification, 1,024 stream filters, maximum SDU and blocking | built |
| Input buffer with 128 VOQs, multicast by reference count, admission on cells and descriptors, PFC and PAUSE | built |
| Three-iteration iSLIP with eight priority levels and a per-output first-cell lock | built |
| Output buffer with a reassembly context per input and class and guaranteed space per class | built |
| Egress launcher per channel, express and preemptable channels, egress time stamps | built |
| PTP master clock with rate adjustment, disciplined replicas per MAC domain, PPS | built |
| Reservation table, 802.1Qbv gate lists, guard band, hold and release, CBS | not built |
| Stream gates and meters, timed steps, 64-bit counters in RAM, interrupts beyond time stamps | not built |

## Use

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the 16-port and 4-port builds |
| `make test` | every unit and top-level test on fixed seeds with assertions on, and one top-level test built with Verilator |
| `make elab` | structural check of the whole design for latches, loops, undriven and multiply driven nets |
| `make mutants` | the mutant table against its tests |
| `make formal` | proofs at small sizes (`doc/formal.rst`) |
| `make ci` | lint, elab, test, mutants and formal, closing with a line `N passed, N failed` |

The test command is `make ci`, which `.ci/run` calls after installing what it needs. The tools behind these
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
Nothing has been synthesized for timing sign-off or laid out yet.

| Figure | Target | Measured | Make target (test) |
| --- | --- | --- | --- |
| Egress utilization, 64 B frames at line rate, uniform random destinations, 4 ports | at least 99%, no drops | 99.95% worst port, no drops | `make test` (`top_line_rate`) |
| The same, 16 ports | at least 99%, no drops | 99.90% worst port, no drops | `make test` (`top_line_rate16`) |
| Receive and transmit time stamp error against the ideal clock | at most 1.875 ns | 0.501 ns and 0.510 ns | `make test` (`top_ptp_timestamps`) |
| Replica error, MAC clocks at plus and minus 100 ppm, rate at plus and minus 200 ppm | at most 1 ns | 0.059 ns | `make test` (`time_replica`) |
| Back-to-back 64 B frames per egress channel, MAC always ready | 10 Gb/s | 11.67 Gb/s offered on each channel (the launcher is not the limit) | `make test` (`egress_rate`) |
| Matched pairs per slot, every VOQ full, 16 ports | close to 16 | 15.95 | `make test` (`sched_full`) |
| MAC table lookups, DA and SA in one bank, 16 ports | 238 Mpps (one frame per 2.24 cycles) | one frame per 2.0 cycles (266 Mpps) | `make test` (`fdb_rate`) |
| Lossless flood with two paused outputs | no lossless loss | no loss, PFC raised | `make test` (`ibuf_pfc_flood`) |
| Mutants killed or shown equivalent | 30 of 30, at most two waived | 26 killed, 4 equivalent, none waived | `make mutants` |

## Known issues

Features not built yet:

1. The reservation table, its walker and the pre-match of reserved pairs. Every port is matched by iSLIP alone.
2. The 802.1Qbv gate control lists, their walker and gate events, the guard band, hold and release
   (`tx_hold` stays low) and the credit-based shapers. The launcher treats every gate as open.
3. The joint commit register for schedules and the channel flush that returns a fetched frame whose final
   check fails (review case R1). Frames are freed only on commit, and return on port reset.
4. Stream gates and meters. Their filter fields are stored and read back but have no effect, and the gate and
   red drop reasons are never given.
5. Timed steps with epochs and the cycle-start calculator. A time set applies at once and every replica
   re-acquires, which takes about 17 us.
6. The 64-bit counters in RAM with increment pipelines. Counters are 32-bit registers that wrap.
7. Line and branch coverage of the RTL from the top-level testbench (`make coverage`) and synthesis and layout
   (`make synth`, `make pnr`) are not set up.

Weaknesses found by tests, proofs or reasoning:

8. Learning a new station in every frame at 238 Mpps with addresses spread over both banks drops up to 8 of
   600 learns. Each station is learned from a later frame (`fdb_balanced`).
9. Every error-free frame with learning enabled sends a learn request, also for a station already known on its
   port, so learn drops are counted under storms even for known stations.
10. Runts shorter than 64 bytes arriving back to back at line rate on many ports can outrun the header and tail
    FIFOs of the receive path and the verdict queue of the input buffer, which are sized for 64-byte frames.
    Bound assertions flag an overflow. No test drives this case.
11. After a port reset, first cells that arrive at the output buffer within 32 cycles of the release are
    discarded and counted, because they may have been granted while the port was held.
12. A receive time stamp record is not produced while the port's replica is not locked.
13. The formal proofs of the output buffer space and the asynchronous FIFO are bounded (12 and 60 steps).
    The whole output buffer and the input buffer are not proved.
14. Bypassing a synchronizer (for example on `pfc_req`) is invisible to simulation, and no clock-crossing check
    is run.

Failing tests and checks kept in the suite are listed in `dv/known_failures.txt` with their reasons.
