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
| `make formal` | Proofs at small sizes: balancer table update (unbounded), release order and the reservation pool (bounded), cell buffer placement, plane claim rules and claim hold |
| `make mutants` | Deliberate one-line test bugs from `dv/mutants/table.csv`, each run against its test |
| `make coverage` | Line, branch and cover point counts that the Verilator runs of `make test` leave, against 90% and every cover point reached or waived |
| `make perf` | The long top-level measurement runs and the full-size runs of the other modules, outside CI (`make build/perf/top/tb.test_perf/<test>.ok` for one) |
| `make synth-unit UNIT=<module>` | Synthesis of one unit alone at full size, slow corner, with flop bits and worst slack |
| `make synth` | Synthesis and timing of the whole full-size design, each unit built once and instanced |
| `make equiv UNIT=<module>` | Equivalence of one unit's netlist with its RTL |
| `make mutant-equiv ID=<row> [MODULE=<module>]` | Equivalence proof of one surviving test bug, of its whole unit or of the parameterless module that holds its line |
| `make netlist-sim UNIT=<module> TEST=<unit>` | A unit test on that unit's netlist, started from X |
| `make pnr` | Synthesis and layout at 4 ports and 2 planes under the OpenROAD flow scripts, each unit as its own top (`make pnr-<module>` for one) |
| `make model` | Murphi models of the reservation and release protocol |

The test command is `make test`. CI runs `.ci/run`, which installs the Python packages in `dv/requirements.txt` and runs `make lint`, `make test`, `make elab`, `make mutants`, `make formal` and `make coverage`. The tools that run each step, and their versions, are listed in `tools/README.rst`.

## Measured results

Figures against the requirements' targets, seed 1, each with the make target that measured it and the commit it came from. Figures from commits before this revision's storage changes (the sequencing unit's banked tables, the ingress buffer's credits, the reorder buffer's list tails and reservation pick stage, and the output unit's cell lists) are marked with their commit.

| Figure | Measured | Target | Make target | Commit |
| --- | --- | --- | --- | --- |
| 64-byte completion through an idle switch, first beat in to first beat out | 44 cycles (segment 0) and 46 (segment 1) | 48 | `make test` (`test_completion_latency`, full size) | 88b9b99 |
| First congestion notice after the depth crossing | 16 cycles to its first beat out | 128 | `make test` (`test_cong.test_threshold_crossing`, full size) | 88b9b99 |
| 1-cell writes from one port over four planes, at the egress | 1.91 TLPs a cycle (the test accepts 1.9) | 2 | `make test` (`test_two_tlps_per_cycle`, full size) | 88b9b99 |
| The same, bound to planes at the sequencing unit | 1.91 TLPs a cycle (the test accepts 1.9) | 2 | `make test` (`test_two_tlps_per_cycle_ingress`, full size) | 88b9b99 |
| 1-cell writes of one stream to one egress, pinned | 0.50 TLPs a cycle | 1 | `make test` (`test_one_egress_one_tlp_per_cycle`, full size) | 88b9b99 |
| One list of the reorder buffer, 1-cell TLPs of one stream | 1.00 TLP a cycle | 1 | `make test` (`test_reseq_order.test_one_list_rate`) | dabafa6 |
| All-to-all 256-byte posted writes at line rate, delivered over 20,000 cycles after 2,000 of warm-up | 100.09% (adaptive 100.10%, staggered 100.06%) | 97% | `make perf` (`test_all_to_all_line_rate`, `_adaptive`, `_staggered`) | 96ab8d3 |
| The same as the first, plane 0, 1 or 2 disabled | 96.34%, 96.44%, 96.45% | 95% | `make build/perf/top/tb.test_perf/test_all_to_all_plane<k>_disabled.ok` | 6048851 |
| The same, plane 0 or 3 disabled | 96.29%, 96.29% | 95% | `make build/perf/top/tb.test_perf/test_all_to_all_plane<k>_disabled.ok` | 0c51bb3 |
| One domain at line rate over a 50% background, adaptive mode, per profiler window | 50.0%, 86.8%, 100.0%, 99.8%, 100.3%, 100.0% of line rate | 90% from the second window | `make build/perf/top/tb.test_perf/test_hot_domain_adaptive.ok` | 6048851 |
| The same, pinned mode | 38.0% to 39.1% of line rate | printed | `make perf` (`test_hot_domain_pinned`) | 625a6fb |
| 64-byte reads at 70% uniform load, adaptive mode, p99 latency | 521 cycles (p50 93) | 160 | `make build/perf/top/tb.test_perf/test_read_latency_p99.ok` | 6048851 |
| Line and branch coverage over every unit and top-level run, and the test plan's cover points | 98.7% of lines, 92.7% of branches, 36 of 37 cover points reached and 2 waived | 90%, every point | `make coverage` | 88b9b99 |
| Whole switch at full size, each unit built once | 13,007,668 cells, 1,956,997 flop bits, 3,552 RAM macros, 21,135,360 RAM bits, -146.9 ps; reset paths +611.9 ps from `i_rst_n` and +69.3 ps from the tree | 2.5 ns, 1,124,000 flop bits, 1,552 macros, 4,160 kbit | `make synth` | 6048851 |
| Whole switch at 4 ports and 2 planes, with the registered APB decode and plane outputs | 1,839,300 cells, 296,850 flop bits, 840 RAM macros, 4,890,624 RAM bits, -119.1 ps; reset paths +244.7 ps and +328.6 ps | 2.5 ns | `make synth SYNTH_PARAMS="NUM_PORTS=4 NUM_PLANES=2"` | 84ba4b0 |
| Layout at 4 ports of `ins_cong`, `ins_plane`, `ins_mgmt`, `ins_cfg`, `ins_rx` | routed with no DRC violation, setup +389.8 ps and hold +0.1 ps at worst (WC and BC) | no negative slack | `make pnr` (`PNR_UNITS` as listed) | 421e1de |
| `ins_rx` alone, full size | +200.4 ps, 5,101 flop bits, no RAM macro | 2.5 ns, 4,500 flop bits | `make synth-unit UNIT=ins_rx` | 4266720 |
| `ins_ibuf` alone | +159.6 ps, 17,422 flop bits, 94 RAM macros (16 cell banks), 182,400 RAM bits used outside the cell banks (374,784 laid) | 2.5 ns, 14,000 flop bits, 30 macros, 80 kbit | `make synth-unit UNIT=ins_ibuf` | fd2d198 |
| `ins_seq` alone, 384 tags | +38.6 ps, 21,402 flop bits, 30 RAM macros (`fakeregfile_64x64`), 122,880 RAM bits | 2.5 ns, 9,500 flop bits, 18 macros, 48 kbit | `make synth-unit UNIT=ins_seq` | f3ef959 |
| `ins_reseq` alone | -128.2 ps, 45,758 flop bits, 28 RAM macros (8 cell banks), 71,424 RAM bits outside the cell banks | 2.5 ns, 22,000 flop bits | `make synth-unit UNIT=ins_reseq` | 0c51bb3 |
| `ins_reseq_resv` alone | +357.7 ps, 4,778 flop bits, no RAM macro | 2.5 ns | `make synth-unit UNIT=ins_reseq_resv` | 2b233b8 |
| `ins_tx` alone | +96.6 ps, 14,314 flop bits, 16 RAM macros (8 cell banks, 8 `fakeregfile_32x46`), 11,776 RAM bits outside the cell banks | 2.5 ns, 10,000 flop bits | `make synth-unit UNIT=ins_tx` | 2c3af46 |
| `ins_plane` alone | +145.6 ps, 15,091 flop bits, no RAM macro | 2.5 ns, 16,000 flop bits | `make synth-unit UNIT=ins_plane` | bff3672 |
| `ins_mgmt`, `ins_cong` alone | +208.0 ps with 7,240 flop bits, +655.5 ps with 2,779 flop bits | 2.5 ns | `make synth-unit` | 1d66bca, 17a5250 |
| `ins_cfg`, `ins_bal`, `ins_cellbuf_wait` alone | +225.1 ps, +25.7 ps, +155.5 ps | 2.5 ns | `make synth-unit` | 8a2ecad, 6048851, 4b7f10e |

The slack figures are the synthesis tool's estimate before layout, with ideal clocks, 500 ps of input and output delay on a unit's ports and the RAM macros in place. The flop and macro budgets above are the per-unit shares of the architecture's per-port budget that this revision works to. `make synth` times the whole switch, paths between units included. `doc/synthesis.rst` gives the worst path of each, and `doc/performance.rst` the runs.

## Known issues

Each line gives the issue and its reason. Failing tests stay in the suite, marked as expected failures with the same reason.

- The storage budgets of the architecture are not met. A port holds about 104,000 flop bits against 60,000 (`ins_rx` 5,101, `ins_ibuf` 17,422, `ins_seq` 21,402, `ins_reseq` 45,758, `ins_tx` 14,314, each alone). The whole switch at full size was last synthesized before this revision's storage changes, with 1,956,997 flop bits, 3,552 RAM macros and 21.1 Mbit of RAM against 1,124,000, 1,552 and 4,160 kbit.
- `ins_ibuf` lays 94 RAM macros and uses 182,400 RAM bits outside its cell banks against 30 and 80 kbit, because its metadata and ready-list links are one bank per push lane, the links again per plane, and its pending queue holds whole cell lists. One copy of those tables needs the sequencing unit to push at most one tag of each parity a cycle. A ready-list link store shared by all planes (76 macros) was built but not kept, because it missed 2.5 ns by 156.2 ps alone on a path it did not touch.
- The sequencing unit lays 30 macros and 122,880 RAM bits against 18 and 48 kbit, because its links two ahead and its fields keep a copy per request and bind lane. A link write that can't take its bank waits in a slot of its stream (64 in order, 192 two ahead, 6,464 flop bits), one link a slot by construction. A held link is dropped a cycle after its TLP is granted, so that a reused tag is never overwritten, and only the tests check that no reader needs a dropped link.
- `ins_reseq` misses 2.5 ns alone by 128.2 ps on the release copy's read choice (`u_copy.unread_r` to `issue_addr_r`), which picks the oldest unread cell of every bank and ranks them in one cycle. Its slack moved between -42.5 ps and -128.2 ps over runs of nearly the same RTL. The reservation part inside it meets with +201.7 ps. The list heads (12,160 bits), copy window (10,368) and skid FIFOs (5,976) hold most of its flops. Its list tails are one table of 128 x 36 bits, banked by plane, on four `fakeregfile_32x46`.
- `ins_tx` keeps its descriptor lists (below the macro size), its 12-cell output window and 8-cell write skid in flops. 256-byte writes leave it alone at 0.300 TLPs a cycle against the 0.281 of line rate (`test_tx.throughput`), and one-cell TLPs of several queues that wait for a cell-list bank took 914 cycles for 1,200 TLPs against 860 before (`test_tx.cell_lists_meet_on_a_bank`). The idle completion latency rose by one cycle with the new pick stage.
- `make synth` of the whole switch was not run on this revision. The last full-size run (6048851) missed by 146.9 ps, inside the reorder buffer, the management block's APB decode (now registered), the output unit and the receive unit, and on one path from a plane's grant map to an ingress buffer's descriptor macro (-109.9 ps), whose plane side now leaves a register.
- A cell's valid bit from an ingress reader into a plane, a plane's grant (an AND-OR of flops of both units), the ingress buffer's `o_plane_empty` and the sequencing unit's `o_bind_pending` into the balancer are still combinational on both sides. Registering the cell at the plane with two reader contexts cuts one-cell TLPs of one input to two grants in three cycles, so it was not kept.
- Only control state should be reset, but the units still reset many data and metadata registers. Taking the reset off the plane's slot registers failed the plane bench from random state, so no reset was removed in this revision.
- The top-level testbench turns assertions off for the first three clock edges of a run, because the reset tree's registers start from any value until the first edge that samples `i_rst_n` low.
- One pinned stream of one-cell TLPs leaves at 0.50 TLPs a cycle against 1 (`test_traffic.test_one_egress_one_tlp_per_cycle`, expected failure, at 4 ports and at full size). A plane input holds two granted TLPs until their last cells are taken, and the ingress reader presents the first cell three cycles after a grant, because the metadata of its fetch ahead is never ready in time, so one input and output pair carries at most 2 / (3 + 1) TLPs a cycle. The plane carries one a cycle with four granted TLPs an input (`test_plane.one_pair_rate`; `one_pair_reader_delay` is an expected failure with two), which needs four reader contexts (about 1,340 more flop bits a port) and, at four, missed 2.5 ns by 32.3 ps alone.
- One-cell writes from one port over four planes leave at 1.91 TLPs a cycle against 2, and are bound at 1.91 (`test_two_tlps_per_cycle` and `test_two_tlps_per_cycle_ingress`, full size), which pass because they accept 1.9. The sender still waits for ingress credits in 25 and 7 cycles of those runs.
- Four one-list streams on two output queues release 1.88 TLPs a cycle against 2 (`test_reseq_order.test_four_lists_two_a_cycle`, expected failure), because two releases in one cycle must read different banks of the slot table. The reorder buffer bench drains held one-cell writes at 1.73 TLPs a cycle, 1.78 before the lane choice stopped waiting for a chained TLP's successor check.
- The hot domain reaches 86.8% of line rate in the second profiler window against 90% (first above 90% 1,461 cycles into it), and 99.8% to 100.3% after it (`test_hot_domain_adaptive`, expected failure, 6048851). The hot stream is denied in half its sampled answers in the first two windows, likely because reserved TLPs stay bound to the primary plane after the plan spreads the bucket.
- The p99 of 64-byte reads at 70% load is 521 cycles (p50 93) against 160 (`test_read_latency_p99`, expected failure, 6048851). The queues of (plane, ingress, egress) pairs saturate, because a plane input sustains about 0.27 TLPs a cycle (two granted TLPs, 4.3 cycles from grant to first cell) and uniform traffic stays on the primary planes. The switch accepts 16.1 of the 21 TLPs a cycle offered. The VC0 completion data budget fell from 256 to 184 credits in this revision, and the run was not repeated.
- The all-to-all runs with one plane disabled now deliver 96.29% to 96.45% against 95% and pass, but `make perf` was not run whole on this revision: the all-to-all runs with every plane enabled, the hot-domain runs and the read-latency run were last made at 6048851 or earlier, before the output window shrank to 12 places and the completion data credits to 184.
- With all six (VC, class) pools holding, the dynamic threshold guarantees only the ceiling of S / 64 (4) free shared cells, when the pools fill one after another (`test_reseq_resv.test_six_pools_filled_in_turn`), not the architecture's S / 7 (36), which holds only when they grow alike. At 4 free cells no pool can take a 9-cell TLP until others return cells.
- The exit bound of 20,000 cycles is checked on every TLP but not proven. The reservation wait that the design specification derives (Exit bound) reaches about 5.3 million cycles for the release time alone at full size, before two terms that have no figure, so the stated bound does not follow from it.
- The pool proof (`dv/formal/resv`) is bounded at depth 8 at 4 ports, short of one TLP's passage from grant to release (about 21 cycles). Deeper bounded runs and k-induction were not decided. The release-order proof (`dv/formal/reseq`) is bounded at depth 10.
- The exit-bound checker cannot see which TLP heads an output queue, so it counts a cycle as withheld when any TLP that may be at the head lacks its link credits, and can allow a TLP more time than the switch withheld from it.
- The scoreboard closes a PME_TO_Ack round when the last member's answer enters its port, while the switch closes it when that answer reaches the upstream queue's head, so "no PME_TO_Ack before the round closes" is checked against the earlier point.
- Only five units are laid out (`ins_cong`, `ins_plane`, `ins_mgmt`, `ins_cfg`, `ins_rx` at 4 ports, on earlier commits). No routed netlist was checked for equivalence, and no top-level test ran on a netlist.
- Two cover points are waived at the top level (reorder buffer writes waiting for a bank, output queue cell ready low), because only the unit tests reach them.
- The upstream port keeps its collapsed INTx wires across an upstream link flap, as specified, so a root port that forgets its wires at the fall sees no Assert after the rise (`test_intx_upstream_link_flap`).
- Every downstream link fall sends four Deassert_INTx messages through the switch, also when the port never asserted a pin, because the receive unit does not track the pins.
- The release copy's rate tests model the output queue (20 descriptors a queue, 16 counted in its room) rather than running `ins_tx`. The top-level runs cover the real pair.
- The top-level tests at full size on the simulator run in `make test` for six modules only (basic, traffic, errors, planes, congestion, power). The other modules run at full size in `make perf` and at 4 ports in `make test`.
- Not built: multicast, access control, downstream port containment, non-transparent bridging, flit mode and hot-plug (later work in the requirements), AER, ARI and ASPM.
- Of the 30 deliberate test bugs in `dv/mutants/table.csv`, 25 are caught by their tests. Five survive: two are waived (M06, M21), and M24 and M32 were proved equivalent (`make mutant-equiv`, M32 with `MODULE=ins_ibuf_local`). M23 was proved equivalent with the output window of 16 places. With 12 places its proof ended without an answer, because the reference holds unknown values (reads past the end of the 12-place window), and a proof that lets the netlist take any value there (`EQUIV_GOLDEN_X=dont_care make mutant-equiv ID=M23`) proved it equal, which says less. No row left the table in this revision, and rows whose statements moved were re-pointed at their new lines.
- CI takes about 21 minutes on this 8-core machine, not the ten minutes aimed at for lint, test and elab. In a rehearsal of `.ci/run` on a clean clone with an empty home folder at 88b9b99, lint (596 s) and elab (48 s) ran beside `make test` (836 s, 54 of 54 runs), the deliberate test bugs took 230 s, the proofs 1,226 s at low priority beside everything else, and the whole run 1,228 s.
