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

- Sixteen ports, each a 1024-bit TLP stream with up to two TLP starts a beat, flow-control credits for two virtual channels, and a run-time role (upstream, downstream or inter-switch). A registered reset tree releases every unit in the same cycle, four cycles after the core reset pin, and holds hot reset on the downstream and inter-switch links until then.
- One virtual PCI-to-PCI bridge per port with a Type 1 header and the PCI Express and MSI capabilities. Address, ID and implicit routing, Type 1 to Type 0 rewrite, UR completions and error messages.
- Store-and-forward ingress buffers of 32 KB in sixteen banks, with 384 tags that cover every header credit and every broadcast copy, descriptors that hold the address of every cell, virtual output queues, sequence numbers per stream, reservations in a 16 KB reorder buffer per egress with a shared pool under a dynamic threshold per VC and class, and release in PCIe switch order including Relaxed Ordering and ID-Based Ordering. One list of the reorder buffer releases a TLP every cycle.
- Four crossbar planes with an iterative round-robin matcher, an aging claim that bounds every wait, and credit-based flow control on every plane output. Planes can be disabled under traffic (drain, then disable).
- A balancer with a 256-bucket mapping table, pinned and adaptive modes per VC, a profiler and a greedy planner.
- Reorder buffers and 16 KB output queues whose writers wait for a free bank instead of holding back a margin, the link-credit gate, weighted round-robin between VCs, INTx collapse and PME_TO_Ack gathering on the upstream port (rounds opened by PME_Turn_Off), and a Deassert_INTx for every pin behind the last TLP of a downstream port whose link goes down.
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
| `make formal` | Proofs at small sizes: balancer table update and plane claim rules (unbounded), and bounded proofs of release order, the reservation pool, cell buffer placement and plane claim hold |
| `make mutants` | Deliberate one-line test bugs from `dv/mutants/table.csv`, each run against its test |
| `make coverage` | Line, branch and cover point counts that the Verilator runs of `make test` leave, against 90% and every cover point reached or waived |
| `make perf` | The long top-level measurement runs and the full-size runs of the other modules, outside CI (`make build/perf/top/tb.test_perf/<test>.ok` for one) |
| `make synth-unit UNIT=<module>` | Synthesis of one unit alone at full size, slow corner, with flop bits and worst slack. It fails on negative slack |
| `make synth` | Synthesis and timing of the whole full-size design, each unit built once and instanced. It fails on negative slack |
| `make equiv UNIT=<module>` | Equivalence of one unit's netlist with its RTL |
| `make equiv-routed UNIT=<module>` | Equivalence of one unit's routed netlist from `make pnr` with its RTL at the layout size |
| `make mutant-equiv ID=<row> [MODULE=<module>]` | Equivalence proof of one surviving test bug, of its whole unit or of the parameterless module that holds its line |
| `make netlist-sim UNIT=<module> TEST=<unit>` | A unit test on that unit's netlist, started from X |
| `make pnr` | Synthesis, layout, sign-off check and routed-netlist proof of every unit at 4 ports and 2 planes under the OpenROAD flow scripts, each unit as its own top and three at a time, then the top-level netlist test and a table of every unit's figures. It fails when any unit misses a figure or fails one (`make pnr-<module>` for one unit) |
| `make signoff UNIT=<module>` | The sign-off check alone on one unit's finished layout: every net routed, no router DRC violation, and no negative setup or hold slack at WC and at BC |
| `make model` | Murphi models of the reservation and release protocol |

The test command is `make test`. CI runs `.ci/run`, which installs the Python packages in `dv/requirements.txt` and runs `make lint`, `make test`, `make elab`, `make mutants`, `make formal` and `make coverage`. The tools that run each step, and their versions, are listed in `tools/README.rst`.

## Measured results

Figures against the requirements' targets, seed 1, each with the make target that measured it and the commit it came from. Where a later commit changed no RTL or test that the figure depends on, the older commit is given.

| Figure | Measured | Target | Make target | Commit |
| --- | --- | --- | --- | --- |
| 64-byte completion through an idle switch, first beat in to first beat out | 44 cycles (segment 0) and 46 (segment 1) | 48 | `make test` (`test_completion_latency`, full size) | 9e119f4 |
| First congestion notice after the depth crossing | 16 cycles to its first beat out | 128 | `make test` (`test_cong.test_threshold_crossing`, full size) | 9e119f4 |
| 1-cell writes from one port over four planes, at the egress, over the writes after the first 1,000 of 4,000 | 1.55 TLPs a cycle | 2 | `make test` (`test_two_tlps_per_cycle`, full size) | e2f124a |
| The same, bound to planes at the sequencing unit | 1.57 TLPs a cycle | 2 | `make test` (`test_two_tlps_per_cycle_ingress`, full size) | e2f124a |
| 1-cell writes of one stream to one egress, pinned | 0.50 TLPs a cycle | 1 | `make test` (`test_one_egress_one_tlp_per_cycle`, full size) | 88b9b99 |
| One list of the reorder buffer, 1-cell TLPs of one stream | 1.00 TLP a cycle | 1 | `make test` (`test_reseq_order.test_one_list_rate`) | dabafa6 |
| All-to-all 256-byte posted writes at line rate, each write's egress drawn at random from the other ports, delivered over 20,000 cycles after 2,000 of warm-up | 99.47% pinned, 99.52% adaptive, 100.00% with the destinations drawn as a permutation each step | 97% | `make perf` (`test_all_to_all_line_rate`, `_adaptive`, `_staggered`) | 2db08a9, e2f124a (adaptive) |
| The same, pinned, with plane 0, 1, 2 or 3 disabled | 87.42%, 87.54%, 87.48%, 87.33% | 95% | `make build/perf/top/tb.test_perf/test_all_to_all_plane<k>_disabled.ok` | 2db08a9 |
| One domain at line rate over a 50% background, adaptive mode, per profiler window counted from a restart of the window count | 37.8%, 98.4%, 100.2%, 100.0%, 100.0%, 99.8% of line rate | 90% from the second window | `make build/perf/top/tb.test_perf/test_hot_domain_adaptive.ok` | e2f124a |
| The same, pinned mode | 37.8%, 39.1%, 38.7%, 38.7%, 38.4%, 38.7% of line rate | printed | `make build/perf/top/tb.test_perf/test_hot_domain_pinned.ok` | e2f124a |
| 64-byte reads at 70% uniform load, adaptive mode, p99 latency | 425 cycles (p50 81) | 160 | `make build/perf/top/tb.test_perf/test_read_latency_p99.ok` | e2f124a |
| Line and branch coverage over every unit and top-level run, and the test plan's cover points | 98.8% of lines, 93.0% of branches, 36 of 37 cover points reached and 2 waived | 90%, every point | `make coverage` | 8c3b217 |
| Whole switch at full size, each unit built once | 12,058,387 cells, 1,775,834 flop bits, 2,688 RAM macros, 17,682,432 RAM bits, -198.5 ps (`ins_tx` -198.5, `ins_reseq` -68.5, every other unit met); reset paths +522.1 ps from `i_rst_n` and +291.6 ps from the tree | 2.5 ns, 1,124,000 flop bits, 1,552 macros, 4,160 kbit | `make synth` | 8c3b217 |
| Whole switch at 4 ports and 2 planes, with the registered APB decode and plane outputs | 1,839,300 cells, 296,850 flop bits, 840 RAM macros, 4,890,624 RAM bits, -119.1 ps; reset paths +244.7 ps and +328.6 ps | 2.5 ns | `make synth SYNTH_PARAMS="NUM_PORTS=4 NUM_PLANES=2"` | 84ba4b0 |
| Layout at 4 ports of `ins_cong`, `ins_mgmt`, `ins_rx`, `ins_cfg`, `ins_seq`, `ins_plane`, `ins_bal`, `ins_tx`, each alone | every net routed, no DRC violation, setup at least +371.3 ps at WC, hold at least +52.0 ps at WC and +2.2 ps at BC, each corner timed alone; every routed netlist proved equal to the RTL | no negative slack at WC or BC | `make pnr-<module>` | ba1d8dd, 8c3b217, a49f1c6, 4cc4bab, 16879c9 |
| `ins_rx` alone, full size | +99.4 ps, 5,102 flop bits, no RAM macro | 2.5 ns, 4,500 flop bits | `make synth-unit UNIT=ins_rx` | ba1d8dd |
| `ins_ibuf` alone | +159.6 ps, 17,422 flop bits, 94 RAM macros (16 cell banks), 182,400 RAM bits used outside the cell banks (374,784 laid) | 2.5 ns, 14,000 flop bits, 30 macros, 80 kbit | `make synth-unit UNIT=ins_ibuf` | fd2d198 |
| `ins_seq` alone, 384 tags | +38.6 ps, 21,402 flop bits, 30 RAM macros (`fakeregfile_64x64`), 122,880 RAM bits | 2.5 ns, 9,500 flop bits, 18 macros, 48 kbit | `make synth-unit UNIT=ins_seq` | f3ef959 |
| `ins_reseq` alone | -128.2 ps, 45,758 flop bits, 28 RAM macros (8 cell banks), 71,424 RAM bits outside the cell banks | 2.5 ns, 22,000 flop bits | `make synth-unit UNIT=ins_reseq` | 0c51bb3 |
| `ins_reseq_resv` alone | +357.7 ps, 4,778 flop bits, no RAM macro | 2.5 ns | `make synth-unit UNIT=ins_reseq_resv` | 2b233b8 |
| `ins_tx` alone | +179.3 ps, 14,453 flop bits, 16 RAM macros (8 cell banks, 8 `fakeregfile_32x46`), 11,776 RAM bits outside the cell banks | 2.5 ns, 10,000 flop bits | `make synth-unit UNIT=ins_tx` | c4b6259 |
| `ins_plane` alone | +213.7 ps, 15,251 flop bits, no RAM macro | 2.5 ns, 16,000 flop bits | `make synth-unit UNIT=ins_plane` | a38cf4f |
| `ins_mgmt`, `ins_cong` alone | +95.0 ps with 7,240 flop bits, +434.1 ps with 2,779 flop bits | 2.5 ns | `make synth-unit` | ba1d8dd, 2c22e08 |
| `ins_cfg`, `ins_bal`, `ins_cellbuf_wait` alone | +225.1 ps, +363.6 ps (23,570 flop bits), +155.5 ps | 2.5 ns | `make synth-unit` | 8a2ecad, 4cc4bab, 4b7f10e |

The slack figures are the synthesis tool's estimate before layout, with ideal clocks, 500 ps of input and output delay on a unit's ports and the RAM macros in place. The flop and macro budgets above are the per-unit shares of the architecture's per-port budget that this revision works to. `make synth` times the whole switch, paths between units included. `doc/synthesis.rst` gives the worst path of each and the layouts, and `doc/performance.rst` the runs.

## Known issues

Each line gives the issue and its reason. Failing tests stay in the suite, marked as expected failures with the same reason.

- The storage budgets of the architecture are not met. The five port units hold 104,137 flop bits a port against 60,000, added from their runs alone (`ins_rx` 5,102, `ins_ibuf` 17,422, `ins_seq` 21,402, `ins_reseq` 45,758, `ins_tx` 14,453), and the whole switch holds more flop bits, RAM macros and RAM bits than its budgets (`make synth`, in the table above).
- `ins_ibuf` lays 94 RAM macros and uses 182,400 RAM bits outside its cell banks against 30 and 80 kbit, because its metadata and ready-list links are one bank per push lane, the links again per plane, and its pending queue holds whole cell lists. One copy of those tables needs the sequencing unit to push at most one tag of each parity a cycle. A ready-list link store shared by all planes (76 macros) was built but not kept, because it missed 2.5 ns by 156.2 ps alone on a path it did not touch.
- The sequencing unit lays 30 macros and 122,880 RAM bits against 18 and 48 kbit, because its links two ahead and its fields keep a copy per request and bind lane. A link write that can't take its bank waits in a slot of its stream (64 in order, 192 two ahead, 6,464 flop bits), one link a slot by construction. A held link is dropped a cycle after its TLP is granted, so that a reused tag is never overwritten, and only the tests check that no reader needs a dropped link.
- `ins_reseq` missed 2.5 ns alone by 128.2 ps at 0c51bb3 (not run alone since) on the release copy's read choice (`u_copy.unread_r` to `issue_addr_r`), which picks the oldest unread cell of every bank and ranks them in one cycle. Its slack moved between -42.5 ps and -128.2 ps over runs of nearly the same RTL. The reservation part inside it meets with +201.7 ps. The list heads (12,160 bits), copy window (10,368) and skid FIFOs (5,976) hold most of its flops. Its list tails are one table of 128 x 36 bits, banked by plane, on four `fakeregfile_32x46`.
- `ins_tx` meets 2.5 ns alone with +179.3 ps (at c4b6259), but misses by 198.5 ps in the whole switch at full size, from its scheduler's link-credit charge (`u_sched.charge_data_r`) into the class queues' heads and the INTx wire state (3,664 ends). Its later commits were not synthesized alone again. It keeps its descriptor lists (below the macro size), its 12-place output window and 8-cell write skid in flops.
- `make synth` fails: the whole switch at full size misses 2.5 ns by 198.5 ps at 8c3b217, in `ins_tx` (above) and in `ins_reseq` (-68.5 ps, 576 ends, release copy read pointer into the copy window, and release lanes), whose figure moves by about 0.07 ns between runs of the same RTL. A unit's slack in the whole switch lies up to 0.4 ns below its slack alone. Every other unit meets there. `doc/synthesis.rst` gives the run.
- A cell's valid bit from an ingress reader into a plane, a plane's grant (an AND-OR of flops of both units), the ingress buffer's `o_plane_empty` and the sequencing unit's `o_bind_pending` into the balancer are still combinational on both sides. Registering the cell at the plane with two reader contexts cuts one-cell TLPs of one input to two grants in three cycles, so it was not kept.
- Only control state should be reset, but the units still reset many data and metadata registers. Taking the reset off the plane's slot registers failed the plane bench from random state, so no reset was removed.
- The top-level testbench turns assertions off for the first three clock edges of a run, because the reset tree's registers start from any value until the first edge that samples `i_rst_n` low.
- With one plane disabled and each write's egress drawn at random, the switch delivers 87.33% to 87.54% of offered load against 95% (`test_all_to_all_plane<k>_disabled`, expected failures, `make perf`). Each of the three planes left must carry 0.84 cells a cycle on every port but carries about 0.74 of this traffic. A plane holds a connection for a whole 9-cell TLP and matches the next pair five cells ahead, so a plane input spends about 8.5% of its cycles waiting for the output it was matched to, 8% requesting only outputs that are busy or already matched, and 5% connected with no cell from its reader. Adaptive mode does not spread this traffic, because no domain reaches the planner's tolerance (86.9% and 87.5% in shortened runs). More ingress credits, a larger reorder pool and other look-ahead depths did not reach 95% in shortened runs. The architecture's figure of 0.84 of a plane port's capacity assumes that a port runs near full rate.
- A plane input that holds two granted TLPs starts them in grant order, where the architecture lets it start whichever can start first.
- One-cell writes from one port over four egresses leave at 1.55 TLPs a cycle against 2, and are bound to planes at 1.57 (`test_two_tlps_per_cycle` and `test_two_tlps_per_cycle_ingress`, expected failures, full size), with a sender that sends as soon as a credit returns. A plane reader fetches a granted TLP's descriptor from the bank of its tag's parity and its metadata from the bank of its push lane, one fetch a bank and cycle. Once the ingress buffer is full, credits return one at a time, most beats carry one TLP, and those take even tags and push lane 0, so the lane-0 banks cap the port at about 1.5 to 1.6 TLPs a cycle. A fix needs more fetch bandwidth (a second read port or copy of the banks, or list heads in flops) and balanced lone enqueues and binds.
- One pinned stream of one-cell TLPs leaves at 0.50 TLPs a cycle against 1 (`test_traffic.test_one_egress_one_tlp_per_cycle`, expected failure, at 4 ports and at full size). A plane input holds two granted TLPs until their last cells are taken, and the ingress reader presents the first cell three cycles after a grant, because the metadata of its fetch ahead is never ready in time, so one input and output pair carries at most 2 / (3 + 1) TLPs a cycle. The plane carries one a cycle with four granted TLPs an input (`test_plane.one_pair_rate`; `one_pair_reader_delay` is an expected failure with two), which needs four reader contexts (about 1,340 more flop bits a port) and, at four, missed 2.5 ns by 43.1 ps alone (at a38cf4f).
- Four one-list streams on two output queues release 1.88 TLPs a cycle against 2 (`test_reseq_order.test_four_lists_two_a_cycle`, expected failure), because two releases in one cycle must read different banks of the slot table.
- The p99 of 64-byte reads at 70% load is 425 cycles (p50 81) against 160 (`test_read_latency_p99`, expected failure). The queues of (plane, ingress, egress) pairs saturate, because a plane input sustains about 0.27 TLPs a cycle (two granted TLPs, 4.3 cycles from grant to first cell) and uniform traffic stays on the primary planes.
- A hot stream that starts in about the last 1,000 cycles of a profiler window counts fewer bytes than the tolerance needs for three planes, so it runs on fewer planes through the next window. The hot-domain figure above starts the stream with the window count.
- With all six (VC, class) pools holding, the dynamic threshold guarantees only the ceiling of S / 64 (4) free shared cells, when the pools fill one after another (`test_reseq_resv.test_six_pools_filled_in_turn`), not the architecture's S / 7 (36), which holds only when they grow alike. At 4 free cells no pool can take a 9-cell TLP until others return cells.
- The exit bound of 20,000 cycles is checked on every TLP but not proven. The reservation wait that the design specification derives (Exit bound) reaches about 5.3 million cycles for the release time alone at full size, before two terms that have no figure, so the stated bound does not follow from it.
- The pool proof (`dv/formal/resv`) is bounded at depth 8 at 4 ports, short of one TLP's passage from grant to release (about 21 cycles). Deeper bounded runs and k-induction were not decided. The release-order proof (`dv/formal/reseq`) is bounded at depth 10.
- The exit-bound checker cannot see which TLP heads an output queue, so it counts a cycle as withheld when any TLP that may be at the head lacks its link credits, and can allow a TLP more time than the switch withheld from it.
- The scoreboard closes a PME_TO_Ack round when the last member's answer enters its port, while the switch closes it when that answer reaches the upstream queue's head, so "no PME_TO_Ack before the round closes" is checked against the earlier point.
- A forwarded PME_TO_Ack taken at the upstream port in the cycle in which the upstream link falls still marks its source port as answered. The fall clears the round's members, so this matters only when a PME_Turn_Off follows at once, and no test covers it. The output unit's gates at a link fall on link-credit charges and on the collapsed INTx wires have no test of their own.
- The reorder buffer samples one request per egress a cycle for congestion notices, and may pick a TLP that the switch made itself, which the congestion unit then drops, so another request arriving for that egress in that cycle is not sampled. A switch-made TLP is compared with the bridge IDs at the time it is sampled, so one in flight while bus numbers are reprogrammed can still be sampled.
- The receive unit consumes an ID-routed TLP as addressed to the upstream bridge only at device 0, while the bridge's own ID uses its captured device number. Standard enumeration captures device 0, so only a Type 0 write with another device number exposes this.
- `make pnr` fails. Each unit is laid out alone at 4 ports and 2 planes (the whole switch is far past 40,000 cells), then judged by the sign-off check and the routed netlist's proof. Eight units pass on their current RTL (`ins_cong`, `ins_mgmt`, `ins_rx`, `ins_cfg`, `ins_seq`, `ins_plane`, `ins_bal`, `ins_tx`, each with `make pnr-<module>`). `ins_ibuf` routes with 53 DRC violations near its register-file macros' pins (2,562 and unrouted nets before its macros were placed by script). `ins_reseq` passes the sign-off check on its current RTL (hold +0.8 ps at BC), but the proof of its routed netlist ends with no answer (exit 2), with unknown values in the reference from reads past the end of three-entry arrays in its release lanes and reservation part. The top-level netlist test that `make pnr` runs last (`netlist-top`) is not built yet, so that step fails too. One `make pnr` over every unit has not been run on this revision.
- `make perf` was not run whole on this revision. Of its runs, the full-size modules `test_enum`, `test_resets`, `test_stats`, `test_events` and `test_corners` were not run at full size, and run at 4 ports in `make test`.
- Two cover points are waived at the top level (reorder buffer writes waiting for a bank, output queue cell ready low), because only the unit tests reach them.
- The upstream port keeps its collapsed INTx wires across an upstream link flap, as specified, so a root port that forgets its wires at the fall sees no Assert after the rise (`test_intx_upstream_link_flap`).
- Every downstream link fall sends four Deassert_INTx messages through the switch, also when the port never asserted a pin, because the receive unit does not track the pins.
- The release copy's rate tests model the output queue (20 descriptors a queue, 16 counted in its room) rather than running `ins_tx`. The top-level runs cover the real pair.
- The top-level tests at full size on the simulator run in `make test` for six modules only (basic, traffic, errors, planes, congestion, power). The other modules run at full size in `make perf` and at 4 ports in `make test`.
- Not built: multicast, access control, downstream port containment, non-transparent bridging, flit mode and hot-plug (later work in the requirements), AER, ARI and ASPM.
- Of the 30 deliberate test bugs in `dv/mutants/table.csv`, 25 are caught by their tests. Five survive: two are waived (M06, M21), and M23, M24 and M32 were proved equivalent (`make mutant-equiv`, M32 with `MODULE=ins_ibuf_local`). `dv/mutants/survivors.csv` gives the reasons.
- CI takes longer than the ten minutes aimed at for lint, test and elab. A rehearsal of `.ci/run` on a clean clone with an empty home folder at 8c3b217 passed every step in 2,172 s, on a machine that was also running a full-size synthesis and a layout: `make test` 54 of 54 runs (1,983 s), lint (736 s) and elab (43 s) beside it, the deliberate test bugs 188 s (25 caught, 5 survivors as listed above) and the proofs 1,201 s at low priority. The rehearsal before, at 647829b on an idle machine, took 806 s.
