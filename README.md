# Insular-PCIeSW

Insular-PCIeSW is a 16-port PCI Express 5.0 transaction-layer switch in SystemVerilog. It joins sixteen PCIe controllers at their 1024-bit TLP interfaces through four internal crossbar planes that move 32-byte cells at 400 MHz. Ordering domains are bound to planes by a balancer, PCIe order is restored in a reorder buffer per egress, and the switch is managed over APB.

```
              +--------+   +----------+   +-----------+             +-----------+   +--------+
 port RX ---->| ins_rx |-->| ins_ibuf |==>| ins_plane |==(cells)===>| ins_reseq |-->| ins_tx |----> port TX
 (x16)        +--------+   +----------+   +-----------+  x4         +-----------+   +--------+
                |   ^        |     ^                                  ^    |            ^   ^
                v   |        v     |        reservations              |    v            |   |
              +--------+   +----------+ <-----------------------------+ +----------+    |   |
              | ins_cfg|   | ins_seq  |                                 | ins_cong |----+   |
              +--------+   +----------+                                 +----------+        |
                |   ^        | lookups                                       |              |
                |   |      +----------+ <------------ plane flags -----------+              |
                |   |      | ins_bal  |                                                     |
                |   |      +----------+                                                     |
 APB <-----> ins_mgmt (registers, statistics, error log, events) ---> ins_cfg (local TLPs) -+
```

## Features

- Sixteen ports, each a 1024-bit TLP stream with up to two TLP starts a beat, flow-control credits for two virtual channels, and a run-time role (upstream, downstream or inter-switch).
- One virtual PCI-to-PCI bridge per port with a Type 1 header and the PCI Express and MSI capabilities. Address, ID and implicit routing, Type 1 to Type 0 rewrite, UR completions and error messages.
- Store-and-forward ingress buffers of 32 KB with virtual output queues, sequence numbers per stream, reservations in a 16 KB reorder buffer per egress, and release in PCIe switch order including Relaxed Ordering and ID-Based Ordering.
- Four crossbar planes with an iterative round-robin matcher and an aging claim that bounds every wait. Planes can be disabled under traffic (drain, then disable).
- A balancer with a 256-bucket mapping table, pinned and adaptive modes per VC, a profiler and a greedy planner.
- 16 KB output queues with the link-credit gate, weighted round-robin between VCs, and INTx collapse on the upstream port.
- Congestion thresholds per egress and VC, plane flags, and congestion notices as Type 1 vendor-defined messages.
- APB4 registers with statistics, an error log and interrupts. The register header is `sw/ins_regs.h`.

The ports, registers and behaviour at the boundary are specified in `doc/interface.rst`, the design in `doc/specification.rst` and the unit documents in `doc/units/`. The test plan is `doc/test_plan.rst`, and the review findings and their tests are in `doc/design_review.rst`.

## Using the repository

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the full-size build and the 4-port, 2-plane build |
| `make test` | Every unit test and the top-level tests, on the simulator and on Verilator |
| `make elab` | Elaboration check of the whole design: no latch, loop, undriven or multiply driven net |
| `make perf` | The long top-level measurement runs, outside CI |
| `make synth` | Synthesis of the full-size design at the ASAP7 slow corner |
| `make pnr` | Synthesis and layout at 4 ports and 2 planes under the OpenROAD flow scripts, outside CI |
| `make model` | Murphi models of the reservation and release protocol |
| `make formal` | Bounded proofs at 4 ports and 2 planes |
| `make mutants` | Deliberate one-line faults from `dv/mutants/table.csv`, each run against its test |

The test command is `make test`. CI runs `.ci/run`, which installs the Python packages in `dv/requirements.txt` and runs `make lint`, `make test`, `make elab` and `make mutants`. The tools that run each step, and their versions, are listed in `tools/README.rst`.

## Measured results

Figures from the top-level testbench on the simulator, seed 1, against the requirements' targets. Each names the make target that measured it.

| Figure | Measured | Target | Make target |
| --- | --- | --- | --- |
| 64-byte completion through an idle switch, first beat in to first beat out | 46 cycles (segment 0), 47 (segment 1) | 48 | `make test` (`test_completion_latency`) |
| All-to-all 256-byte posted writes at line rate, delivered over 20,000 cycles after 2,000 of warm-up | 80.6% | 97% | `make perf` (`test_all_to_all_line_rate`) |
| The same with plane 0 disabled | 68.6% | 95% | `make perf` (`test_all_to_all_plane0_disabled`) |
| One domain at line rate over a 50% background, adaptive mode | about 17% of line rate in every window | 90% | `make perf` (`test_hot_domain_adaptive`) |
| 1-cell writes from one port spread over four planes | 1.74 TLPs a cycle | 2 | `make test` (`test_two_tlps_per_cycle`) |

Not measured yet: the pinned-mode hot-domain figure, the runs with planes 1 to 3 disabled, the p99 latency of 64-byte reads at 70% load, and the congestion-notice latency at the top level (the congestion unit's own test gives 4 cycles from crossing to a ready notice). Synthesis of the full-size design did not finish (see `doc/synthesis.rst`), so there are no timing or area figures for it.

## Known issues

Each line gives the issue and its reason. Failing tests stay in the suite, marked as expected failures with the same reason.

- Throughput targets are missed (figures above). The ingress buffer's bank-placement margin holds back 390 of its 1,024 cells and the reorder and output buffers 198 of 512, which leaves the shared reorder pool 58 cells and limits what is in flight. The cause of the hot-domain figure has not been isolated.
- Release in the reorder buffer reaches 1.75 TLPs a cycle against 2, and a 1-cell stream reaches 1.74 against 2 (`test_two_tlps_per_cycle`, expected failure).
- Timing is not met. A reduced synthesis (4 ports, 2 planes, sequencing unit left out) missed 2.5 ns by 8.7 ns in the reorder buffer's copy window, by 0.48 ns in the ingress buffer and by 0.06 ns in the receive unit. The sequencing unit alone misses by 0.64 ns at 4 ports in its request choice. A registered choice met the clock but added a cycle that put the idle completion at 49 cycles, so it was not kept.
- The sequencing unit keeps its 1,024-tag tables in flops (53 and 10 kbit) rather than RAMs behind the wrapper, and reads them for every stream. Synthesis needs its array limit raised to read them and cannot build the full design in reasonable time and memory, so `make synth` does not finish.
- The design is too large for the layout flow: the reduced build is about 5 million cells, so `make pnr` has not been run, and neither has equivalence checking or a netlist simulation.
- The top-level tests run on the simulator only. Verilator's C++ build of the full-size switch does not finish in CI time, and the tests address all sixteen ports, so they do not run at 4 ports.
- The specification's exit bound of 20,000 cycles is met in every test, but the plane's proven worst-case wait at 16 ports (74,559 cycles) is longer, so the bound is not proven.
- The switch's PME_TO_Ack can overtake writes and PM_PME messages still queued for the upstream port, and a downstream link that goes down with INTx asserted never deasserts the wire. The fixes are specified in `doc/design_review.rst` but not built.
- The error log holds one pending entry per port and lane, so a second error in the same beat is not logged (`test_error_log_overflow`, expected failure).
- Congestion notices carry requester ID 0, because the congestion unit has no bus number for the bridge it sends from.
- The bounded proofs are shallow: the balancer to depth 12, the release order to depth 8 without sequence wrap, the cell buffer placement to depth 16 at 4 banks of 4 cells. Nothing of the sequencing unit is proved.
- Not built: multicast, access control, downstream port containment, non-transparent bridging, flit mode and hot-plug (later work in the requirements), AER, ARI and ASPM.
- Of the 30 deliberate test bugs in `dv/mutants/table.csv`, 26 are caught. Four survive, each argued equivalent in `dv/mutants/survivors.csv`: two are waived and two (out-of-range loop passes in the output stage and the receive unit) are open, because their equivalence was not proved.
- Coverage is not measured, and the formal and coverage targets are not part of CI yet.
- CI takes longer than its ten-minute aim: about 13 minutes on 8 cores, mainly the full-size Verilator lint (three minutes), the top-level tests on the simulator and the deliberate test bugs.
