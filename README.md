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
- Store-and-forward ingress buffers of 32 KB in sixteen banks, with descriptors that hold the address of every cell, virtual output queues, sequence numbers per stream, reservations in a 16 KB reorder buffer per egress, and release in PCIe switch order including Relaxed Ordering and ID-Based Ordering.
- Four crossbar planes with an iterative round-robin matcher, an aging claim that bounds every wait, and credit-based flow control on every plane output. Planes can be disabled under traffic (drain, then disable).
- A balancer with a 256-bucket mapping table, pinned and adaptive modes per VC, a profiler and a greedy planner.
- Reorder buffers and 16 KB output queues whose writers wait for a free bank instead of holding back a margin, the link-credit gate, weighted round-robin between VCs, and INTx collapse on the upstream port.
- Congestion thresholds per egress and VC, plane flags, congestion notices as Type 1 vendor-defined messages from the sending bridge's own requester ID, and termination of notices from peer switches.
- APB4 registers with statistics, an error log that logs or counts every error, and interrupts. The register header is `sw/ins_regs.h`.
- Every table with an entry per cell, TLP, tag or slot sits behind the RAM wrappers, which map arrays over 4 kbit onto the ASAP7 macros.

The ports, registers and behaviour at the boundary are specified in `doc/interface.rst`, the design in `doc/specification.rst` and the unit documents in `doc/units/`. The test plan is `doc/test_plan.rst`, the review findings and their tests are in `doc/design_review.rst`, synthesis is described in `doc/synthesis.rst` and the measurement runs in `doc/performance.rst`.

## Using the repository

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the full-size build and the 4-port, 2-plane build |
| `make test` | Every unit test on the simulator and on Verilator; every top-level module at 4 ports and 2 planes on Verilator, and five of them at full size on the simulator |
| `make elab` | Elaboration check of the whole design: no latch, loop, undriven or multiply driven net |
| `make formal` | Bounded proofs at small sizes (balancer table, release order, cell buffer placement) |
| `make mutants` | Deliberate one-line test bugs from `dv/mutants/table.csv`, each run against its test |
| `make coverage` | Line and branch coverage over the Verilator runs, against 90% |
| `make perf` | The long top-level measurement runs and the full-size runs of the other modules, outside CI |
| `make synth-unit UNIT=<module>` | Synthesis of one unit alone at full size, slow corner, with flop bits and worst slack |
| `make synth` | Synthesis of the whole full-size design |
| `make equiv UNIT=<module>` | Equivalence of one unit's netlist with its RTL |
| `make mutant-equiv ID=<row>` | Equivalence proof of one surviving test bug |
| `make netlist-sim UNIT=<module> TEST=<unit>` | A unit test on that unit's netlist, started from X |
| `make pnr` | Synthesis and layout at 4 ports and 2 planes under the OpenROAD flow scripts |
| `make model` | Murphi models of the reservation and release protocol |

The test command is `make test`. CI runs `.ci/run`, which installs the Python packages in `dv/requirements.txt` and runs `make lint`, `make test`, `make elab`, `make mutants`, `make formal` and `make coverage`. The tools that run each step, and their versions, are listed in `tools/README.rst`.

## Measured results

Figures against the requirements' targets, seed 1. Each names the make target that measured it.

| Figure | Measured | Target | Make target |
| --- | --- | --- | --- |
| 64-byte completion through an idle switch, first beat in to first beat out | 47 cycles (segment 0), 48 (segment 1), at full size and at 4 ports | 48 | `make test` (`test_completion_latency`) |
| First congestion notice after the depth crossing | 16 cycles to its first beat out | 128 | `make test` (`test_cong.test_threshold_crossing`, full size) |
| 1-cell writes from one port spread over the planes | 1.28 TLPs a cycle | 2 | `make test` (`test_two_tlps_per_cycle`, full size) |
| All-to-all 256-byte posted writes at line rate, delivered over 20,000 cycles after 2,000 of warm-up | 48.82% | 97% | `make perf` (`test_all_to_all_line_rate`) |
| One domain at line rate over a 50% background, adaptive mode, from the second profiler window on | 49.3% to 49.5% of line rate | 90% | `make perf` (`test_hot_domain_adaptive`) |
| Line and branch coverage over the Verilator runs | 98.7% of lines, 91.3% of branches | 90% | `make coverage` |
| `ins_bal` alone, full size | +25.7 ps setup slack, 22,970 flop bits | 2.5 ns | `make synth-unit UNIT=ins_bal` |
| `ins_rx` alone, 16 ports | +232 ps, 7,691 flop bits | 2.5 ns | `make synth-unit UNIT=ins_rx` |
| `ins_cong`, `ins_cfg` alone | +582 ps and +363 ps | 2.5 ns | `make synth-unit` |
| `ins_seq` alone, RAMs as black boxes | +82 ps, 15,731 flop bits | 2.5 ns | `make synth-unit UNIT=ins_seq` with `SYNTH_BLACKBOX=ins_ram_2p` |
| `ins_plane` alone | -125 ps, 12,973 flop bits | 2.5 ns | `make synth-unit UNIT=ins_plane` |
| `ins_tx` alone | -140 ps, 20,598 flop bits | 2.5 ns | `make synth-unit UNIT=ins_tx` |
| `ins_ibuf` alone, RAMs as black boxes | -222 ps, 19,585 flop bits | 2.5 ns | `make synth-unit UNIT=ins_ibuf` with `SYNTH_BLACKBOX=ins_ram_2p` |
| `ins_reseq` alone, RAMs as black boxes | -854 ps, 54,308 flop bits | 2.5 ns | `make synth-unit UNIT=ins_reseq` with `SYNTH_BLACKBOX=ins_ram_2p` |

The slack figures are the synthesis tool's estimate before layout, with ideal clocks and 500 ps of input and output delay on the unit's ports. `doc/synthesis.rst` gives the commit and the worst path of each.

## Known issues

Each line gives the issue and its reason. Failing tests stay in the suite, marked as expected failures with the same reason.

- Timing is not met in four units: `ins_reseq` misses 2.5 ns by 0.85 ns (the append of an arriving TLP to its list, the release decision and the shared-pool decision each need a pipeline stage), `ins_ibuf` by 0.22 ns (a reader's choice of its prefetch slots into the cell buffer's bank arbitration), `ins_tx` by 0.14 ns (a queue head through the credit check and the VC and class pick) and `ins_plane` by 0.12 ns (a request input through eligibility into the matcher's second round). `ins_seq` meets with its RAMs left as black boxes, but missed by 28 to 120 ps in trial runs with the macros mapped.
- The flop budget is exceeded: `ins_rx`, `ins_ibuf`, `ins_seq`, `ins_reseq` and `ins_tx` hold about 118,000 flop bits a port against 60,000, most of them in the reorder buffer's list heads, pointers, copy window and skid FIFOs (54,308).
- The two-port tables are large: about 650 kbit a port in the reorder buffer (descriptors and links kept per plane and per release lane), 370 kbit in the ingress buffer and 348 kbit in the sequencing unit. The wrapper tiles them onto register-file macros, but their area has not been estimated.
- The whole switch has not been synthesized at full size since the storage rework, so there is no whole-design timing, cell count or flop count, and `make pnr`, the equivalence check of a routed netlist and the netlist simulation of the switch have not been run. Unit synthesis, unit equivalence (`ins_bal`, `ins_rx`) and a unit netlist simulation (`ins_bal`) have.
- 1-cell TLPs from one port reach 1.28 TLPs a cycle against 2, down from 1.74 before the ingress buffer rework (`test_two_tlps_per_cycle`, expected failure). A plane reader takes four cycles to start a TLP and a ready list shows no request for a cycle after each grant, so one plane carries at most one 1-cell TLP every two cycles.
- The idle completion latency is exactly at its 48-cycle limit, so any cycle added on that path fails `test_completion_latency`.
- A plane reader of the ingress buffer supplies 0.81 to 0.86 cells a cycle with three planes and four writes every cycle, against 0.84 (`test_ibuf.reader_supply`, expected failure).
- Throughput targets are missed (figures above). The all-to-all run delivered 80.6% before the storage rework and 48.8% now. In the all-to-all and hot-domain runs on the current design the reorder buffer's release copy moves only 1.1 to 1.3 cells a cycle per egress into the output queue, against the 2.53 that line rate needs, while the output queue stays nearly empty and the link never runs short of credits. Its unit test copies 3.35 cells a cycle for one source, and the cause at the top level has not been isolated (`doc/performance.rst`).
- Not measured on the current design: the all-to-all runs with a plane disabled (68.6% and 68.9% before the rework, against 95%), the pinned hot domain, and the p99 latency of 64-byte reads at 70% load (270 cycles before the rework, against 160).
- The exit bound of 20,000 cycles that the specification states is checked in every test but not proven. The plane's proven worst-case wait at 16 ports is 74,559 cycles, and the sequencing unit's retry back-off adds up to 64 cycles after each deny.
- The switch's PME_TO_Ack can overtake writes and PM_PME messages still queued for the upstream port, and a downstream link that goes down with INTx asserted never deasserts the wire. The fixes are specified in `doc/design_review.rst` but not built.
- `ins_seq.sv` holds about 1,000 lines and is not yet split into modules of under 600 lines of logic.
- `make coverage` counts Verilator's lines and branches only. The test plan's cover points are not collected, and branch coverage (91.3%) is only just above its target.
- The top-level tests at full size on the simulator run in `make test` for five modules only (basic, traffic, errors, planes, congestion). The other modules run at full size in `make perf` and at 4 ports in `make test`.
- Not built: multicast, access control, downstream port containment, non-transparent bridging, flit mode and hot-plug (later work in the requirements), AER, ARI and ASPM.
- Of the 30 deliberate test bugs in `dv/mutants/table.csv`, 25 are caught by their tests. Five survive: two are waived (M06, M21), two were proved equivalent by the equivalence checker (M23, M24, `make mutant-equiv`), and M32 is argued equivalent in `dv/mutants/survivors.csv` but open, because its proof did not finish. Three rows whose lines the storage rework removed left the table, and three were drawn in their place.
- CI takes longer than its aim of half an hour: `.ci/run` took 37 minutes on a clean clone on 8 cores, of which lint, test, elab and the test bugs took about 19, the proofs about 8 and coverage about 11. The full-size top-level tests on the simulator and the Verilator build of the top level are the longest parts of `make test`.
