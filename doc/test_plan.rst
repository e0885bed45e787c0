Test plan
=========

The switch is verified at its top level by a cocotb testbench that drives all sixteen ports, the APB port and both resets, and checks every TLP that leaves against a transaction-level reference model. The model and the tests are written from the interface specification, the register map and the unit specifications, never from the RTL. Where the design and the specification disagree, the specification decides which one is fixed.

Testbench
---------

The harness ``dv/tb/tb_switch.sv`` instantiates ``ins_switch`` with its parameters and passes every port through unchanged. cocotb reaches the unpacked per-port arrays directly on both simulators, so nothing is flattened.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Component
     - Role
   * - ``dv/tb/harness.py``
     - Clock, both resets, the APB requester (cocotbext-apb), one controller model per port, the reference model and its checkers, the cycle watchdog, and helpers that configure the bridges with configuration requests through the upstream port.
   * - ``dv/tb/controller.py``
     - The PCIe controller of one port. It packs TLPs into beats (two segments, up to two starts a beat, optional idle beats inside a TLP), sends only what the credit-limit test allows against ``o_rx_fc_*``, and brings the link up under the ``o_fc_hold`` rule. On the transmit side it acts as the link partner: it drives ``i_tx_ready`` with random backpressure, advertises cumulative limits on ``i_tx_fc_*_limit``, returns them as it consumes TLPs, can hold any credit type, and checks that the switch never runs past them.
   * - ``dv/tb/pcie_link.py``
     - Joins a cocotbext-pcie port (the root complex's root port or an endpoint's upstream port) to a controller model. Messages have no encoding in cocotbext-pcie's TLP class, so they reach the monitors but not the root complex model.
   * - ``dv/tb/traffic.py``
     - Random writes and reads between ports on both VCs with random RO and IDO attributes. Every port answers the reads it receives with completions that copy the request's attributes.
   * - ``dv/model/``
     - The reference model: TLP fields and builders (``tlp.py``), credit arithmetic (``credits.py``), bridge registers snooped from configuration writes and the routing and error rules (``routing.py``), the ordering rules (``ordering.py``) and the scoreboard (``scoreboard.py``).

The controller samples the switch's outputs in the read-only phase of each cycle and drives its inputs just after the rising edge, so both simulators see the same cycle-exact stimulus. A link is raised, and the core reset released, in the drive step itself, which lets a test place a beat in exactly the first cycle after either event.

Running the tests
-----------------

``dv/units/top/unit.mk`` names the top (``tb_switch``) and the test modules, so ``make test`` runs them on the simulator and on Verilator with the unit tests. The enumeration test and the measurement runs are listed apart in ``UNIT_LONG_TESTS`` and are meant for a separate target, because the simulator runs the full-size switch at roughly 70 cycles a second. To run one module by hand:

.. code-block:: sh

   TEST_DIR=dv/units/top SEED=1 tools/cocotb_sim.sh verilator tb_switch \
       dv/units/top/files.f tb.test_traffic build/tb/verilator/test_traffic

Set ``COCOTB_TEST_FILTER`` to a test name to run one test. The seed sets every random choice of the testbench. To start the design from a random state on the simulator, set ``RANDOM_INIT_MODULE=ins_switch``.

Every test configures the bridges itself through the upstream port: bus numbers (upstream bus 1, internal bus 2, secondary bus 0x10 + p for downstream port p), a 16 MB memory window at 0x4000_0000 + p × 16 MB and a 4 GB prefetchable window at (p + 1) × 2\ :sup:`36` per downstream port, Memory Space and Bus Master enables, and a Max_Payload_Size of 256 bytes. Host memory lies at 0x8000_0000, outside the upstream bridge's windows. The configuration writes are pipelined, and the reference model learns the bridge registers by snooping them, so a test that programs the bridges differently needs no change to the model.

Checkers
--------

The scoreboard routes every TLP as it starts to enter, with the bridge registers that the configuration writes seen so far have set, and predicts what must leave and where.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Checker
     - Rule
   * - Conservation
     - Every forwarded TLP leaves its predicted egress exactly once with identical bytes. The only permitted edits are the Type 1 to Type 0 rewrite and the INTx swizzle. Anything else that leaves is reported as lost, duplicated, misrouted or altered. Completions that the switch itself generates must match an outstanding configuration request or a request predicted to receive UR, and carry the predicted status. Error messages and congestion notices are accepted as switch traffic and listed.
   * - Ordering
     - Within one ingress, egress and VC, a TLP may leave before an earlier one only where the interface specification's ordering table allows it (RO, IDO with a different requester ID, and posted passing non-posted and completions).
   * - Posted progress
     - Tests that hold non-posted or completion credits at an egress require the posted traffic to that egress to keep leaving.
   * - Exit bound
     - Every TLP leaves within 20,000 cycles of its last beat in, plus the cycles in which its egress withheld credits or ready.
   * - Link credits
     - The switch never sends a TLP beyond the limits the controller advertised, per VC and type, modulo 256 and 4096.
   * - Watchdog
     - A test fails when TLPs are outstanding and none leaves for 6,000 cycles, except while a test holds credits on purpose.
   * - INTx wires
     - Every INTx message that leaves upstream changes the collapsed wire it names, and at the end each wire equals the OR of its swizzled sources.
   * - Framing
     - Transmit beats start TLPs only at segment starts and never end one that was not started.

Features and tests
------------------

.. list-table::
   :header-rows: 1
   :widths: 35 25 40

   * - Feature
     - Module
     - Tests
   * - Enumeration by the root complex model, endpoint BAR access
     - ``test_enum`` (long)
     - ``test_enumeration``
   * - Host writes, reads and completions to every downstream port
     - ``test_basic``
     - ``test_host_to_endpoint``
   * - Peer-to-peer and upstream writes and reads from every port
     - ``test_basic``
     - ``test_peer_to_peer``
   * - Type 1 to Type 0 rewrite, forwarding below a secondary bus
     - ``test_basic``
     - ``test_config_forwarding``
   * - Broadcast, messages to the root, ID-routed vendor messages
     - ``test_basic``
     - ``test_messages``
   * - INTx swizzle and collapse
     - ``test_basic``
     - ``test_intx_collapse``
   * - Idle 64-byte completion latency
     - ``test_basic``
     - ``test_completion_latency``
   * - Registers, strobes, error responses, statistics
     - ``test_basic``
     - ``test_registers``
   * - Management reset under traffic, access in the first cycle after
     - ``test_basic``
     - ``test_mgmt_reset_mid_traffic``
   * - Random mixed traffic on both VCs with RO, IDO and backpressure
     - ``test_traffic``
     - ``test_random_mixed``, ``test_backpressure``
   * - Credit throttling and ordering between classes
     - ``test_traffic``
     - ``test_posted_credits_throttled``, ``test_np_credits_zero_posted_flood``
   * - Fan-in at a full output queue, shared pool claimant
     - ``test_traffic``
     - ``test_fan_in_mixed_sizes``, ``test_shared_pool_claimant``
   * - Two TLPs a cycle on one port
     - ``test_traffic``
     - ``test_two_tlps_per_cycle``
   * - Core reset under traffic, TLP in the first cycle after
     - ``test_traffic``
     - ``test_core_reset_mid_traffic``
   * - Link flap with buffered TLPs, egress link down
     - ``test_traffic``
     - ``test_ingress_link_flap``, ``test_egress_link_down``
   * - Plane disable and enable under traffic, last plane refused
     - ``test_planes``
     - ``test_plane_disable_under_traffic``, ``test_last_plane_refused``, ``test_disable_every_offset``
   * - Adaptive spreading with RO and IDO overtaking
     - ``test_planes``
     - ``test_adaptive_ro_window``
   * - Malformed TLPs and receiver overflow
     - ``test_errors``
     - ``test_malformed``, ``test_receiver_overflow``
   * - No route, I/O, configuration on a downstream port, forwarding disabled, unexpected completion, local vendor message
     - ``test_errors``
     - ``test_unsupported_requests``
   * - Poisoned TLP, error log overflow
     - ``test_errors``
     - ``test_poisoned``, ``test_error_log_overflow``
   * - All-to-all line rate, with each plane disabled in turn
     - ``test_perf`` (long)
     - ``test_all_to_all_line_rate``, ``test_all_to_all_plane0_disabled`` to ``plane3``
   * - Hot domain over a 50% background, adaptive and pinned
     - ``test_perf`` (long)
     - ``test_hot_domain_adaptive``, ``test_hot_domain_pinned``
   * - 64-byte reads at 70% load, p99 latency
     - ``test_perf`` (long)
     - ``test_read_latency_p99``

Every row of the architecture's error table is covered: malformed and overflow by ``test_malformed`` and ``test_receiver_overflow``, the unsupported cases and the unexpected completion by ``test_unsupported_requests``, the local vendor message by the same test, poisoned TLPs by ``test_poisoned``, the egress link down by ``test_egress_link_down``, and a route to a port whose link is down by ``test_egress_link_down`` as well.

Cover points
------------

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Cover point
     - Reached by
   * - Two TLP starts in one beat, and a TLP starting in segment 1
     - Every test with small TLPs, ``test_two_tlps_per_cycle``, ``test_completion_latency``
   * - Idle beat in the middle of a TLP
     - ``test_random_mixed`` (gap chance 0.1 on some ports)
   * - Each credit type of each VC exhausted at the ingress
     - ``test_receiver_overflow``, ``test_random_mixed``
   * - Each credit type held at an egress
     - ``test_posted_credits_throttled``, ``test_np_credits_zero_posted_flood``, ``test_egress_link_down``
   * - Sequence numbers wrapping in a stream (over 4,096 TLPs)
     - ``test_np_credits_zero_posted_flood``
   * - RO and IDO TLPs overtaking on different planes
     - ``test_adaptive_ro_window``
   * - Plane disabled at each cycle offset across a bind
     - ``test_disable_every_offset``
   * - Core reset and management reset under traffic
     - ``test_core_reset_mid_traffic``, ``test_mgmt_reset_mid_traffic``

Review findings
---------------

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - Finding
     - Case
     - Test
   * - DR-1
     - Class queues in the output queue undo ordering
     - ``test_posted_credits_throttled``
   * - DR-2
     - Bank conflicts starve a plane connection
     - ``test_all_to_all_line_rate`` under the conservation checker, and the ingress buffer's unit test
   * - DR-3
     - Posted barriers alias after 2,048 posted TLPs
     - ``test_np_credits_zero_posted_flood`` (4,200 posted writes)
   * - DR-4
     - Release on room starves large TLPs
     - ``test_fan_in_mixed_sizes``
   * - DR-5
     - Early releases overflow the 64-entry window
     - ``test_adaptive_ro_window`` (RO, then IDO from two requesters)
   * - DR-6
     - Plane drain misses binds in flight
     - ``test_disable_every_offset``
   * - DR-7
     - INTx collapsed at the ingress reaches the root out of order
     - ``test_intx_collapse``
   * - DR-8
     - Credits not re-based on core reset or link retrain
     - ``test_core_reset_mid_traffic``, ``test_ingress_link_flap``
   * - DR-9
     - Shared pool starves a large request
     - ``test_shared_pool_claimant``
   * - DR-10
     - An overlong TLP runs past its credits
     - ``test_malformed`` (overlong, missing end)
   * - DR-11
     - One plane disabled overloads a plane port
     - ``test_all_to_all_plane0_disabled`` to ``plane3``
   * - DR-12
     - One TLP a cycle caps small-TLP traffic
     - ``test_two_tlps_per_cycle``, ``test_read_latency_p99``
   * - DR-13
     - The hot egress was oversubscribed by the background
     - ``test_hot_domain_adaptive`` (background on every port but the hot ingress, to every port but the hot egress)
   * - DR-14
     - Bank writes are not guaranteed by credit counts
     - Unit tests and the formal property of the cell buffer, not this testbench
   * - DR-15
     - Planner step timing
     - ``test_hot_domain_adaptive``, which prints the first cycle at which the hot domain runs above 90% over 256 cycles. The balancer's table is not visible at the ports, so this stands in for the cycle at which the hot row is full.

Status
------

The results below were taken on the simulator with seed 1 against the design as integrated on the day. The four default modules ran as one simulation of 27 tests and 149,000 cycles, which took 1,132 seconds, so the top level alone exceeds the ten minutes that ``make test`` aims at. Each module was run by ``tools/cocotb_sim.sh`` as shown above, which is the command that ``make test`` runs for the default modules. The long modules have no make target yet. No top-level run on Verilator has finished: its C++ build of the full-size switch did not complete within 25 minutes on the shared machine, so every Verilator result is missing and counts as a failure until it is run.

.. list-table::
   :header-rows: 1
   :widths: 40 15 45

   * - Test
     - Result
     - Note
   * - ``test_basic``: all eight tests
     - pass
     - Idle 64-byte completion latency 46 cycles from segment 0 and 47 from segment 1, against 48
   * - ``test_traffic``: nine of ten tests
     - pass
     -
   * - ``test_traffic.test_two_tlps_per_cycle``
     - fail
     - 1.74 TLPs a cycle against 2, sender stalled on posted header credits in 91 cycles
   * - ``test_planes``: all four tests
     - pass
     -
   * - ``test_errors``: four of five tests
     - pass
     -
   * - ``test_errors.test_error_log_overflow``
     - fail
     - 11 entries held and none counted as lost, against 16 and 4
   * - ``test_enum.test_enumeration``
     - pass
     - After the routing rule was settled: a bus outside the upstream bridge's range goes upstream first
   * - ``test_perf.test_all_to_all_line_rate``
     - fail
     - 80.61% of the offered load delivered, against 97%
   * - ``test_perf.test_all_to_all_plane0_disabled``
     - fail
     - 68.58% delivered, against 95%. Senders waited for ingress credits in 59.4% of port cycles
   * - ``test_perf.test_hot_domain_adaptive``
     - fail
     - About 17% of line rate in every profiler window, against 90%
   * - The other ``test_perf`` runs
     - not run
     - Each takes over ten minutes on the simulator

Known issues
------------

Each failing test stays in the suite with ``expect_fail`` and a comment that gives its reason, so that it does not fail CI while the issue is open.

* ``test_two_tlps_per_cycle`` fails because a stream of one-cell writes spread over four planes reaches 1.74 TLPs a cycle. A stream pinned to one plane cannot exceed one TLP a cycle, because a plane connection carries one cell a cycle.
* ``test_error_log_overflow`` fails because errors of two TLPs in one beat appear to be logged once.
* ``test_all_to_all_line_rate`` and ``test_all_to_all_plane0_disabled`` fail because the delivered fraction is below the target. With plane 0 disabled the senders wait for ingress credits in most cycles.
* ``test_hot_domain_adaptive`` fails because the hot domain stays near 17% of line rate. The pinned run for contrast was not made, so it is not known whether the limit lies in the spreading or in the ingress credits.
* On the simulator, a failed assertion in the design is printed to the log but does not fail the cocotb test. The run script therefore fails every run whose log shows one.

