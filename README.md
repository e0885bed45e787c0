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
- Reorder buffers and 16 KB output queues whose writers wait for a free bank instead of holding back a margin, the link-credit gate, weighted round-robin between VCs, INTx collapse and PME_TO_Ack gathering on the upstream port, and a Deassert_INTx for every pin behind the last TLP of a downstream port whose link goes down.
- Congestion thresholds per egress and VC, plane flags, congestion notices as Type 1 vendor-defined messages from the sending bridge's own requester ID, and termination of notices from peer switches.
- APB4 registers with statistics, an error log that logs or counts every error, and interrupts. The register header is `sw/ins_regs.h`.
- Every table with an entry per cell, TLP, tag or slot sits behind the RAM wrappers, which map arrays over 4 kbit onto the ASAP7 macros.

The ports, registers and behaviour at the boundary are specified in `doc/interface.rst`, the design in `doc/specification.rst` and the unit documents in `doc/units/`. The test plan is `doc/test_plan.rst`, the review findings and their tests are in `doc/design_review.rst`, synthesis is described in `doc/synthesis.rst` and the measurement runs in `doc/performance.rst`.

## Using the repository

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the full-size build and the 4-port, 2-plane build |
| `make test` | Every unit test on the simulator and on Verilator; every top-level module at 4 ports and 2 planes on Verilator, and six of them at full size on the simulator |
| `make elab` | Elaboration check of the whole design: no latch, loop, undriven or multiply driven net |
| `make formal` | Proofs at small sizes (balancer table, release order, cell buffer placement, plane claim rules and claim hold) |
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

Figures against the requirements' targets, seed 1. Each names the make target that measured it. The `make perf` runs were made at commit 96ab8d3 and the unit syntheses at 8a2ecad.

| Figure | Measured | Target | Make target |
| --- | --- | --- | --- |
| 64-byte completion through an idle switch, first beat in to first beat out | 42 cycles (segment 0), 44 (segment 1), at full size and at 4 ports | 48 | `make test` (`test_completion_latency`) |
| First congestion notice after the depth crossing | 16 cycles to its first beat out | 128 | `make test` (`test_cong.test_threshold_crossing`, full size) |
| 1-cell writes from one port spread over the planes | 1.33 TLPs a cycle | 2 | `make test` (`test_two_tlps_per_cycle`, full size) |
| All-to-all 256-byte posted writes at line rate, delivered over 20,000 cycles after 2,000 of warm-up | 100.09% | 97% | `make perf` (`test_all_to_all_line_rate`) |
| The same, adaptive mode | 100.10% | 97% | `make perf` (`test_all_to_all_adaptive`) |
| The same, each port starting at its own destination, 8,000 cycles | 100.06% | 97% | `make perf` (`test_all_to_all_staggered`) |
| The same as the first, plane 0, 1, 2 or 3 disabled | 92.93%, 93.07%, 92.80%, 92.85% | 95% | `make perf` (`test_all_to_all_plane0_disabled` to `plane3`) |
| One domain at line rate over a 50% background, adaptive mode, from the second profiler window on | 69.8% to 71.2% of line rate | 90% | `make perf` (`test_hot_domain_adaptive`) |
| The same, pinned mode | 37.8% to 39.1% of line rate | printed | `make perf` (`test_hot_domain_pinned`) |
| 64-byte reads at 70% uniform load, adaptive mode, p99 latency | 230 cycles (p50 58) | 160 | `make perf` (`test_read_latency_p99`) |
| Line and branch coverage over the Verilator runs | 98.6% of lines, 91.8% of branches | 90% | `make coverage` |
| `ins_rx` alone, full size | +168.6 ps setup slack, 5,066 flop bits | 2.5 ns | `make synth-unit UNIT=ins_rx` |
| `ins_ibuf` alone | -150.9 ps, 34,331 flop bits | 2.5 ns | `make synth-unit UNIT=ins_ibuf` |
| `ins_seq` alone | -19.2 ps, 14,007 flop bits | 2.5 ns | `make synth-unit UNIT=ins_seq` |
| `ins_reseq` alone | -276.3 ps, 55,590 flop bits | 2.5 ns | `make synth-unit UNIT=ins_reseq` |
| `ins_tx` alone | +101.7 ps, 19,792 flop bits | 2.5 ns | `make synth-unit UNIT=ins_tx` |
| `ins_plane` alone | +180.1 ps, 14,962 flop bits | 2.5 ns | `make synth-unit UNIT=ins_plane` |
| `ins_cfg`, `ins_cellbuf_wait` alone | +225.1 ps and +155.5 ps | 2.5 ns | `make synth-unit` |
| `ins_bal`, `ins_cong` alone, earlier runs | +25.7 ps and +582.3 ps | 2.5 ns | `make synth-unit` |

The slack figures are the synthesis tool's estimate before layout, with ideal clocks and 500 ps of input and output delay on the unit's ports, with the RAM macros in place. `doc/synthesis.rst` gives the worst path of each.

## Known issues

Each line gives the issue and its reason. Failing tests stay in the suite, marked as expected failures with the same reason.

- Timing is not met in three units alone at full size (figures above, `make synth-unit`): `ins_reseq` misses 2.5 ns by 276 ps (the shared-pool decision from the claimed cells to the grant, the posted frontier and early window, and the commit stage of the release), `ins_ibuf` by 151 ps (a grant into the reader's issue registers, and the pending queue's front into the descriptor write address) and `ins_seq` by 19 ps with its RAM macros mapped (a stream chosen two cycles running reads its next link from link data that arrives in the same cycle, which needs the stream's list split by sequence parity or a request every other cycle). `ins_tx` meets with +102 ps, which is within the spread between runs of nearly the same RTL (about 0.18 ns).
- The flop budget is exceeded: `ins_rx`, `ins_ibuf`, `ins_seq`, `ins_reseq` and `ins_tx` hold 128,786 flop bits a port against 60,000. The largest parts are the reorder buffer's list heads, tails and cached head fields (the release's commit stage looks at every list head), its copy window and skid FIFOs, the ingress buffer's local queues (four 128 x 26 tables under the wrapper's 4 kbit threshold, so built from flops), and the output unit's class-queue rings and output window. The plane units add 14,962 flop bits each.
- The two-port tables are large: about 655 kbit a port in the reorder buffer (descriptors and links kept per plane and per release lane), 370 kbit in the ingress buffer and 385 kbit of link tables in the sequencing unit. The wrapper tiles them onto register-file macros, but their area has not been estimated.
- The whole switch has not been synthesized at full size since the storage rework, so there is no whole-design timing, cell count or flop count, and `make pnr`, the equivalence check of a routed netlist and the netlist simulation of the switch have not been run. Paths between units have not been timed.
- 1-cell TLPs from one port reach 1.33 TLPs a cycle against 2 (`test_two_tlps_per_cycle`, expected failure). With the ingress buffer's reworked readers and the reorder buffer's earlier single-stage release the same test reached 1.90. The two-stage release pipeline that brought the reorder buffer close to 2.5 ns costs the rest, and it was kept for its timing. `test_reseq.test_latency_and_rate` drains 1-cell TLPs from a full reorder buffer at 1.83 TLPs a cycle, because the copy holds at most 12 released TLPs before their first cell reaches the output queue.
- Throughput targets that are missed, measured at commit 96ab8d3 with `make perf` (figures in `doc/performance.rst`): the all-to-all runs with one plane disabled deliver 92.80% to 93.07% against 95%, the hot domain reaches 69.8% to 71.2% of line rate against 90%, and 64-byte reads at 70% load see a p99 latency of 230 cycles against 160. In the hot-domain run the release copy is no longer the limit, and about half of the hot stream's sampled reservation answers are denies while the reorder buffer of its egress holds 24 cells on average and at most 43, for a reason not yet isolated. With plane 0 disabled the three other planes carry 12.5 cells a cycle each against the 12.8 that 95% needs, with 15% to 17% of their inputs idle while a request waits.
- The exit bound of 20,000 cycles is checked on every TLP in every test but not proven. The plane's wait at the head of a ready FIFO is argued to be at most 19,643 cycles at 16 ports (the claim rules are proven at 4 ports, the claim hold only to depth 24), a TLP with K TLPs ahead of it can wait (K + 1) times that, and the wait for a reservation is not bounded with the present reorder buffer, because its two shared-pool picks give a claimant no priority (`doc/specification.rst`, Exit bound).
- The reorder buffer's own testbench has no run in which a write waits for a bank or a read loses its bank to a write (`test_reseq.test_reads_meet_writes_on_bank`, expected failure). Bank meetings are covered by the cell buffer's testbench only. The worst wait of a 9-cell TLP in `test_reseq.test_large_tlp_not_starved` is 196 cycles against the test's 199.
- A downstream port whose link comes up during a PME_TO_Ack round joins the round, and the round waits for its acknowledgement although the port never received the PME_Turn_Off. The upstream port's INTx wire state is not cleared when the upstream link falls. No test covers a downstream link falling in the middle of a round after the others have answered.
- The receive unit holds its copy of the link states while a broadcast is queued, so back-to-back broadcasts delay a link change for as long as they last. A TLP routed meanwhile to a port whose link just fell is discarded at that egress (a request is completed with UR) instead of refused at the ingress. No test covers a link change during a broadcast burst. Every downstream link fall sends four Deassert_INTx messages through the switch, also when the port never asserted a pin.
- The release copy's rate tests model the output queue rather than running `ins_tx`. The top-level runs cover the real pair, through the output unit's descriptor assertion.
- The exit-bound checker counts cycles in which the link partner lacks one header credit or 16 data credits as withheld, which widens the bound of every TLP to a port whose partner runs near its credit limit. Error messages, MSI writes and congestion notices are not timed against it, because no accepted TLP starts them.
- `make coverage` counts Verilator's lines and branches only. The test plan's cover points are not collected.
- The top-level tests at full size on the simulator run in `make test` for six modules only (basic, traffic, errors, planes, congestion, power). The other modules run at full size in `make perf` and at 4 ports in `make test`.
- Not built: multicast, access control, downstream port containment, non-transparent bridging, flit mode and hot-plug (later work in the requirements), AER, ARI and ASPM.
- Of the 30 deliberate test bugs in `dv/mutants/table.csv`, 25 are caught by their tests. Five survive: two are waived (M06, M21), two were proved equivalent by the equivalence checker on the current RTL (M23, M24, `make mutant-equiv`), and M32 is argued equivalent in `dv/mutants/survivors.csv` but open, because its proof did not finish. The row whose line the release pipeline removed (M29) left the table, and M35 was drawn in its place.
- CI takes longer than its aim of half an hour: `.ci/run` took 58 minutes in a rehearsal on a clean clone on 8 cores while measurement runs and syntheses shared the machine (37 minutes on the previous design on a quieter machine). The full-size top-level tests on the simulator, the Verilator build of the top level and the test bug M35, whose tests run to the reorder buffer testbench's cycle watchdog with the design's assertions failing, are the longest parts.
