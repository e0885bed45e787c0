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
| `make coverage` | Line, branch and cover point counts that the Verilator runs of `make test` leave, against 90% and every cover point reached or waived |
| `make perf` | The long top-level measurement runs and the full-size runs of the other modules, outside CI |
| `make synth-unit UNIT=<module>` | Synthesis of one unit alone at full size, slow corner, with flop bits and worst slack |
| `make synth` | Synthesis and timing of the whole full-size design, each unit built once and instanced |
| `make equiv UNIT=<module>` | Equivalence of one unit's netlist with its RTL |
| `make mutant-equiv ID=<row>` | Equivalence proof of one surviving test bug |
| `make netlist-sim UNIT=<module> TEST=<unit>` | A unit test on that unit's netlist, started from X |
| `make pnr` | Synthesis and layout at 4 ports and 2 planes under the OpenROAD flow scripts, each unit as its own top (`make pnr-<module>` for one) |
| `make model` | Murphi models of the reservation and release protocol |

The test command is `make test`. CI runs `.ci/run`, which installs the Python packages in `dv/requirements.txt` and runs `make lint`, `make test`, `make elab`, `make mutants`, `make formal` and `make coverage`. The tools that run each step, and their versions, are listed in `tools/README.rst`.

## Measured results

Figures against the requirements' targets, seed 1, each with the make target that measured it and the commit it came from. Figures at d383551 and 415568f are of the current design. The others were measured before the last changes to reservations, release, sequencing, the plane, the ingress local queues and the plane credits were joined, each change on a commit that holds it alone.

| Figure | Measured | Target | Make target | Commit |
| --- | --- | --- | --- | --- |
| 64-byte completion through an idle switch, first beat in to first beat out | 43 cycles (segment 0) and 45 (segment 1) | 48 | `make test` (`test_completion_latency`, full size) | 415568f |
| First congestion notice after the depth crossing | 16 cycles to its first beat out | 128 | `make test` (`test_cong.test_threshold_crossing`, full size) | before 2262041 |
| 1-cell writes from one port over four planes, at the egress | 1.81 TLPs a cycle | 2 | `make test` (`test_two_tlps_per_cycle`, full size) | d383551 |
| The same, bound to planes at the sequencing unit | 1.90 TLPs a cycle | 2 | `make test` (`test_two_tlps_per_cycle_ingress`, full size) | d383551 |
| All-to-all 256-byte posted writes at line rate, delivered over 20,000 cycles after 2,000 of warm-up | 100.09% (adaptive 100.10%, staggered 100.06%) | 97% | `make perf` (`test_all_to_all_line_rate`, `_adaptive`, `_staggered`) | 96ab8d3 |
| The same as the first, plane 0, 1, 2 or 3 disabled | 92.93%, 93.07%, 92.80%, 92.85% | 95% | `make perf` (`test_all_to_all_plane0_disabled` to `plane3`) | 96ab8d3 |
| One domain at line rate over a 50% background, adaptive mode, from the second profiler window on | 75.7% to 77.6% of line rate | 90% | `make perf` (`test_hot_domain_adaptive`) | 415568f |
| The same, pinned mode | 37.8% to 39.1% of line rate | printed | `make perf` (`test_hot_domain_pinned`) | 96ab8d3 |
| 64-byte reads at 70% uniform load, adaptive mode, p99 latency | 222 cycles (p50 58) | 160 | `make perf` (`test_read_latency_p99`) | 4cf1ce2 |
| Line and branch coverage over every unit and top-level run, and the test plan's cover points | 98.6% of lines, 92.1% of branches, 35 of 37 cover points reached and 2 waived | 90%, every point | `make coverage` | 415568f |
| Whole switch at full size, each unit built once | 13,473,159 cells, 2,164,334 flop bits, -301.3 ps setup slack | 2.5 ns | `make synth` | 9f12eb0 |
| Whole switch at 4 ports and 2 planes | 2,074,976 cells, 357,190 flop bits, -300.9 ps | 2.5 ns | `make synth SYNTH_PARAMS="NUM_PORTS=4 NUM_PLANES=2"` | 9f12eb0 |
| Layout at 4 ports of `ins_cong`, `ins_plane`, `ins_mgmt`, `ins_cfg`, `ins_rx` | routed with no DRC violation, setup +389.8 ps and hold +0.1 ps at worst (WC and BC) | no negative slack | `make pnr` (`PNR_UNITS` as listed) | 421e1de |
| `ins_rx` alone, full size | +168.6 ps, 5,066 flop bits | 2.5 ns | `make synth-unit UNIT=ins_rx` | 8a2ecad |
| `ins_ibuf` alone | -1.7 ps, 20,058 flop bits | 2.5 ns | `make synth-unit UNIT=ins_ibuf` | d383551 |
| `ins_seq` alone | +209.8 ps, 17,893 flop bits | 2.5 ns | `make synth-unit UNIT=ins_seq` | e117059 |
| `ins_reseq` alone | -49.5 ps, 54,591 flop bits | 2.5 ns | `make synth-unit UNIT=ins_reseq` | d383551 |
| `ins_tx` alone | +45.7 ps, 19,792 flop bits | 2.5 ns | `make synth-unit UNIT=ins_tx` | d383551 |
| `ins_plane` alone | +107.3 ps, 15,026 flop bits | 2.5 ns | `make synth-unit UNIT=ins_plane` | 16d6889 |
| `ins_cfg`, `ins_cellbuf_wait` alone | +225.1 ps and +155.5 ps | 2.5 ns | `make synth-unit` | 8a2ecad, c8b9223 |
| `ins_bal`, `ins_cong` alone, earlier runs | +25.7 ps and +582.3 ps | 2.5 ns | `make synth-unit` | not recorded, 441bd95 |

The slack figures are the synthesis tool's estimate before layout, with ideal clocks, 500 ps of input and output delay on a unit's ports and the RAM macros in place. `make synth` times the whole switch, paths between units included. `doc/synthesis.rst` gives the worst path of each, and `doc/performance.rst` the runs.

## Known issues

Each line gives the issue and its reason. Failing tests stay in the suite, marked as expected failures with the same reason.

- `make perf` (but for the adaptive hot-domain run), `make synth` and the unit syntheses of `ins_rx`, `ins_seq`, `ins_plane`, `ins_cfg`, `ins_bal` and `ins_cong` have not been run on the current design, because its last changes were each measured alone. `make test`, `make mutants`, `make formal` and `make coverage` pass on it (the CI rehearsal at 415568f).
- `ins_reseq` misses 2.5 ns alone by 49.5 ps (-131.3 to -387.1 ps in runs of its separate changes), where the reservation decision from the picks' cell register through the free-space shift, the copy's read choice and the release's RAM read addresses each missed. Its worst slack moves by up to 0.2 ns between runs on paths that a change did not touch.
- `ins_ibuf` misses 2.5 ns alone by 1.7 ps, from the `i_cell` input with its 500 ps input delay through the cell buffer's write placement to a bank address. Runs of nearly the same RTL spread over more than 150 ps.
- The whole switch misses 2.5 ns by 301 ps in `make synth`, on the reorder buffer's shared-pool decision (-301.3 ps) and two paths between units, a plane's grant into the ingress buffer's issue registers (-188.5 ps) and a reader's slot head into the plane (-176.0 ps). Each unit meets its 500 ps port budget alone, so one side needs a register. The run predates the last unit changes.
- The synchronous core reset misses by up to 208.4 ps from `i_rst_n`, because it reaches about 2.1 million flop bits in one cycle. A registered reset tree in `ins_switch` is not built.
- The flop budget is exceeded: `ins_rx` 5,066, `ins_ibuf` 20,058, `ins_seq` 17,893, `ins_reseq` 54,591 and `ins_tx` 19,792 flop bits, 117,400 a port against 60,000. The reorder buffer's list heads and cached head fields (about 20,000 bits) and copy window (about 11,500) are read whole every cycle, and `ins_seq` gained a second request list per stream. Each plane adds 15,026.
- The two-port tables are large (about 655 kbit a port in the reorder buffer, 370 kbit in the ingress buffer, 385 kbit in the sequencing unit), and their macro area has not been added up.
- Only five units are laid out (`ins_cong`, `ins_plane`, `ins_mgmt`, `ins_cfg`, `ins_rx` at 4 ports), because the other units are too large or congested for the runs made so far. `ins_seq` stopped after global routing with 468 tracks of overflow, `ins_bal`, `ins_tx`, `ins_reseq` and `ins_ibuf` were not run, no routed netlist was checked for equivalence, no top-level test ran on a netlist, and `ins_cfg` meets hold by only 0.1 ps.
- A one-cell stream over four planes leaves at 1.81 TLPs a cycle against 2 (`test_two_tlps_per_cycle`, expected failure), because one list of the reorder buffer releases a TLP every second cycle and the ingress side binds only 1.90. Releasing every cycle needs the entry after the successor at hand as well.
- The sequencing unit binds one-cell writes at 1.90 TLPs a cycle against the 1.9 that `test_two_tlps_per_cycle_ingress` requires (expected failure), where 1.93 was measured before its input register and parity lists were added. The sender waited 11 cycles for ingress credits in that run, more than the shortfall of about 5 cycles, but whether those waits cause it is not yet known.
- A chained commit of an NP or CPL TLP whose barrier was not met at arrival fails its check, and a lane given to a failed chained commit releases nothing that cycle. This likely explains the 1.83 TLPs a cycle of `test_reseq.test_latency_and_rate`.
- The hot domain reaches 75.7% to 77.6% of line rate against 90% (71% before the sequencing unit's immediate retry). Its denies are all at its egress, where the static class cap lets one stream hold only 72 cells, 89.8% of line rate at the measured 31.7 cycles from grant to return, and dynamic sharing of the pool is not built.
- With one plane disabled the switch delivers 92.80% to 93.07% against 95%, because the ingress shows each plane about 1.2 ready TLPs and only 13.3 to 15.2 of 16 inputs request. The output swap and five plane credits were not run at the top level.
- The p99 of 64-byte reads is 222 cycles against 160, because the planes grant 4.1 to 4.4 TLPs a cycle against the 5.3 needed. An input takes its granted TLPs in order, and reading out of order at the ingress reader is not built.
- The exit bound of 20,000 cycles is checked on every TLP but not proven. The reservation wait is bounded by (N + 1)(T_rel + T_try) + 2N - 1 only given a release time T_rel, which has no figure, and the plane wait of 19,643 cycles at 16 ports, multiplied by the TLPs ahead in a ready FIFO, already exceeds it (`doc/specification.rst`, Exit bound).
- The receive unit holds its copy of the link states while a broadcast is queued, so a link change during back-to-back broadcasts reaches routing late, and the specification gives no bound for it. `test_errors.test_link_up_during_broadcasts` missed about 76 cycles of broadcasts at 4 ports before the last changes, and passes on the current design because its stimulus no longer shows the delay.
- Two cover points are waived at the top level (reorder buffer writes waiting for a bank, output queue cell ready low), because only the unit tests reach them.
- A downstream port whose link comes up during a PME_TO_Ack round joins it, and the round hangs because that port never received PME_Turn_Off (`test_pme_to_ack_link_up_during_round` checks the specified behaviour).
- The upstream port keeps its collapsed INTx wires across an upstream link flap, as specified, so a root port that forgets its wires at the fall sees no Assert after the rise (`test_intx_upstream_link_flap`).
- Every downstream link fall sends four Deassert_INTx messages through the switch, also when the port never asserted a pin, because the receive unit does not track the pins.
- The round-robin claimant and its wait bound are covered by the reorder buffer's testbench only, because no proof covers the reservation accounting.
- `ins_reseq_order.sv` holds 655 lines of logic, over the 600 at which a module is split.
- The release copy's rate tests model the output queue rather than running `ins_tx`. The top-level runs cover the real pair, through the output unit's descriptor assertion.
- The exit-bound checker counts cycles in which the link partner lacks one header credit or 16 data credits as withheld, which widens the bound of every TLP to a port whose partner runs near its credit limit.
- The top-level tests at full size on the simulator run in `make test` for six modules only (basic, traffic, errors, planes, congestion, power). The other modules run at full size in `make perf` and at 4 ports in `make test`.
- Not built: multicast, access control, downstream port containment, non-transparent bridging, flit mode and hot-plug (later work in the requirements), AER, ARI and ASPM.
- Of the 30 deliberate test bugs in `dv/mutants/table.csv`, 25 are caught by their tests. Five survive: two are waived (M06, M21), two were proved equivalent by the equivalence checker (M23, M24, `make mutant-equiv`, M23 again on the current design), and M32 is argued equivalent in `dv/mutants/survivors.csv` but open, because its proof did not finish. M29 left the table with its line, and M35 was drawn in its place.
- CI takes about its aim of half an hour, not the ten minutes aimed at for lint, test and elab: `.ci/run` took 32 minutes in a rehearsal on a clean clone with an empty home folder at 415568f, of which `make test` took about 25. The full-size top-level tests on the simulator and the Verilator build of the top level with coverage on are the longest parts.
