Test plan
=========

The switch is verified at its top level by a cocotb testbench that drives every port, the APB port and both resets, and checks every TLP that leaves against a transaction-level reference model. The model and the tests are written from the interface specification, the register map and the unit specifications, never from the RTL. Where the design and the specification disagree, the specification decides which one is fixed.

Testbench
---------

The harness ``dv/tb/tb_switch.sv`` instantiates ``ins_switch`` with its parameters ``NUM_PORTS`` and ``NUM_PLANES`` and passes every port through unchanged. cocotb reaches the unpacked per-port arrays directly on both simulators, so nothing is flattened. The harness reads the port count from the width of the port arrays and the plane count from ``NUM_PLANES``, and tests choose their ports among the downstream ports that exist. A test that needs sixteen ports or four planes is marked ``full_size_only`` and is left out at 4 ports, with a line in the log.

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

The controller samples the switch's outputs in the read-only phase of each cycle and drives its inputs just after the rising edge, so both simulators see the same cycle-exact stimulus. A link is raised, and the core reset asserted and released, in the drive step itself, which lets a test place a beat in exactly the first cycle after either event. The core takes beats from ``RST_TREE_CYCLES`` + 1 edges after the first edge at which ``i_rst_n`` is sampled high (edge e + 5), so the harness sends the first TLPs after a core reset at that edge, and the controllers sample InitFC from it on. A TLP any of whose beats the core samples in reset, or at edges e to e + 4, is ignored by the core, so the scoreboard withdraws what it expected of it and counts it as ignored in reset. TLPs accepted before a core reset and not yet delivered are lost inside the core and counted as such.

A controller can act as the port of a peer switch on an inter-switch link. It then follows ``o_hot_reset`` as a real link does: it takes its link down when it sees the hot reset, keeps every TLP it has not finished sending (a TLP cut by the fall is sent again in full), and starts flow control again once ``o_hot_reset`` and ``o_fc_hold`` are low.

Running the tests
-----------------

The top-level testbench runs at two sizes. ``make test`` runs every top-level module at 4 ports and 2 planes on Verilator, all from one shared build (``UNIT_ARGS_verilator`` in ``dv/units/top/unit.mk`` passes ``-GNUM_PORTS=4 -GNUM_PLANES=2`` to ``tb_switch``), and ``tb.test_basic``, ``tb.test_traffic``, ``tb.test_errors``, ``tb.test_planes``, ``tb.test_cong`` and ``tb.test_power`` at full size on the simulator. ``make perf`` runs ``tb.test_resets``, ``tb.test_stats``, ``tb.test_events``, ``tb.test_corners``, ``tb.test_enum`` and ``tb.test_perf`` at full size on the simulator, which runs the full-size switch at 30 to 80 cycles a second. To run one module by hand:

.. code-block:: sh

   make build/test/top/verilator/tb.test_resets.ok
   make build/perf/top/tb.test_corners.ok
   TEST_DIR=dv/units/top SEED=1 COCOTB_TEST_FILTER=test_hysteresis_per_queue \
       tools/cocotb_sim.sh sim tb_switch dv/units/top/files.f tb.test_cong \
       build/cong/test_hysteresis_per_queue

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
     - Every forwarded TLP leaves its predicted egress exactly once with identical bytes. The only permitted edits are the Type 1 to Type 0 rewrite and the INTx swizzle. Anything else that leaves is reported as lost, duplicated, misrouted or altered. Completions that the switch itself generates must match an outstanding configuration request or a request predicted to receive UR, and carry the predicted status and the TC of their request. Error messages and congestion notices are accepted as switch traffic and listed, except a notice whose destination ID is one of the switch's bridges, which fails the test.
   * - Ordering
     - Within one ingress, egress and VC, a TLP may leave before an earlier one only where the interface specification's ordering table allows it (RO, IDO with a different requester ID, and posted passing non-posted and completions).
   * - Posted progress
     - Tests that hold non-posted or completion credits at an egress require the posted traffic to that egress to keep leaving.
   * - Exit bound
     - Every TLP leaves within 20,000 cycles of its last beat in (``EXIT_BOUND`` in ``dv/model/scoreboard.py``), plus the cycles in which its egress withheld the credits it needs or ready. A completion that the switch generates, a UR completion or a configuration completion, is timed from its request's last beat in, and one for a request discarded at a link fall also gets the cycles that its first egress withheld from it. The gathered PME_TO_Ack is timed from the downstream acknowledgement that closed its round. The withheld cycles are counted per egress, VC and class. A cycle counts when the egress deasserts ready, or when the link partner lacks the header or data credits of a TLP that may be at the head of that output queue. The ports do not show the switch's head, and the order between ingress ports is free, so every TLP that the model still expects at that egress, VC and class and that may leave first is taken as a possible head: the oldest TLP of each ingress port, and in the posted class each later TLP of that ingress that may pass every earlier one still expected (RO, or IDO with a requester ID that no earlier one has). A cycle counts when any of them lacks its credits, so the checker can allow a TLP more cycles than the switch withheld from it, never fewer. Non-posted requests and completions also count the cycles in which the posted head of their VC is withheld, because they leave only after the posted TLPs queued before them. A credit type that is held but still covers the head TLP withholds nothing. Every test logs the TLP or completion that came closest to the bound, with its wait and allowance.
   * - PME_TO_Ack
     - A PME_Turn_Off that enters the upstream port and is broadcast opens a round, or joins the open one. Its members are the downstream ports that the broadcast is sent to, by the routing rule below. A PME_TO_Ack from a member records the posted TLPs that the same port sent to the upstream port before it and that have not left. One from a port that is not a member, or with no round open, is dropped and not counted, and a second one from a member changes nothing. A member whose link falls leaves the round. The round closes when every member still in it has answered, with one PME_TO_Ack due at the host, or without one when no member is left. The host must receive exactly one PME_TO_Ack for each closed round and none before it closes, after every recorded TLP. A fall of the upstream link ends the open round and clears every closed round whose PME_TO_Ack has not arrived.
   * - Broadcast routing
     - A broadcast reaches the downstream ports whose link is up in the cycle three cycles after its last beat, as the interface specification's Routing section states. The model routes a broadcast as it starts and, when a link rises, gives that port every broadcast of the last few cycles that ends late enough. One whose last beat is driven in the cycle of the rise or later must reach the port, one that ends four or more cycles before the rise must not, and the three cycles between may go either way, which covers the testbench's choice of edge by one cycle. A PME_Turn_Off in those three cycles makes the port a member only if the port answers it.
   * - Link credits
     - The switch never sends a TLP beyond the limits the controller advertised, per VC and type, modulo 256 and 4096. Every TLP is counted against the VC that its own TC maps to, the switch's own completions and messages included.
   * - Link state
     - No port presents a beat (``o_tx_valid`` high) in a cycle in which its ``i_link_up`` is low, whatever ``i_tx_ready`` is.
   * - Watchdog
     - A test fails when TLPs are outstanding and none leaves for 6,000 cycles, except while a test holds credits on purpose. A test can drop a link in strict mode, in which every TLP queued for that port is discarded, and one that still leaves is reported as unexpected.
   * - INTx wires
     - Every INTx message that leaves upstream changes the collapsed wire it names, and at the end each wire equals the OR of its swizzled sources. A link fall deasserts every wire of that port.
   * - Framing
     - Transmit beats start TLPs only at segment starts and never end one that was not started.
   * - Reset outputs
     - In the reset tests, at every edge at which ``i_rst_n`` is sampled low, ``o_hot_reset`` is high on every downstream and inter-switch port and low on the upstream port, and ``o_tx_valid`` is low on every port. ``test_release_every_role`` checks ``o_hot_reset`` in the same way at edges e to e + 4, and ``o_tx_valid`` is low there in every test. At edge e + 5 ``o_tx_valid`` is still low, ``o_hot_reset`` is low on every port and stays low for 16 more edges, and every credit output carries the advertisement that the port made when the core first left reset. During a management reset ``o_pready`` and ``o_irq`` are low and ``o_hot_reset`` stays low.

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
   * - Two TLPs a cycle on one port, at the egress and at the sequencing unit's ready pushes
     - ``test_traffic``
     - ``test_two_tlps_per_cycle``, ``test_two_tlps_per_cycle_ingress``
   * - One-cell writes from one port to one egress in pinned mode, 800 TLPs, at least 0.95 TLPs a cycle over the middle half of the deliveries
     - ``test_traffic``
     - ``test_one_egress_one_tlp_per_cycle``
   * - Core reset under traffic, TLP in the first cycle after
     - ``test_traffic``
     - ``test_core_reset_mid_traffic``
   * - Broadcasts from the root that use every posted header credit the upstream port advertises, with the receivers' posted credits held and one downstream link down: each port whose link is up receives every broadcast once and in order
     - ``test_traffic``
     - ``test_broadcast_every_posted_credit``
   * - Non-posted credits held at zero at one egress, one-cell reads to it from up to six ports until each is out of non-posted credits, then 300 writes of 256 bytes from a port whose floor holds reads: every write delivered while the reads wait, every read completed when credits return
     - ``test_traffic``
     - ``test_np_held_reads_from_many_ports_posted_flood``
   * - Link flap with buffered TLPs, egress link down
     - ``test_traffic``
     - ``test_ingress_link_flap``, ``test_egress_link_down``
   * - PME_TO_Ack after the posted TLPs of every downstream port, one per round, and a port whose link is down not waited for
     - ``test_power``
     - ``test_pme_to_ack_order``, ``test_pme_to_ack_link_down``
   * - PME_TO_Ack round ended by the fall of the last awaited link after the others answered, and a link that comes up after the PME_Turn_Off and before any answer, which is not a member of the round and whose answer is not counted
     - ``test_power``
     - ``test_pme_to_ack_link_down_after_answers``, ``test_pme_to_ack_link_up_during_round``
   * - A PME_TO_Ack with no round open, a second PME_Turn_Off that joins the open round after one member answered, one PME_TO_Ack for both, and second answers after the round has ended, which send nothing
     - ``test_power``
     - ``test_pme_turn_off_joins_open_round``
   * - Upstream link down and up with an INTx wire asserted, the collapsed wire kept across the flap
     - ``test_power``
     - ``test_intx_upstream_link_flap``
   * - INTx wire deasserted when a downstream link falls, with the Assert delivered or still in the ingress buffer, and kept asserted by a second port on the same host pin
     - ``test_power``
     - ``test_intx_link_down``, ``test_intx_link_down_assert_buffered``, ``test_intx_link_down_shared_wire``
   * - Egress link down with writes and reads of several sources and planes in its reorder buffer, pinned and adaptive
     - ``test_corners``
     - ``test_egress_link_down_in_reorder_buffer``, ``test_egress_link_down_adaptive``
   * - Plane disable and enable under traffic, last plane refused
     - ``test_planes``
     - ``test_plane_disable_under_traffic``, ``test_last_plane_refused``, ``test_disable_every_offset``
   * - Adaptive spreading with RO and IDO overtaking
     - ``test_planes``
     - ``test_adaptive_ro_window``
   * - A downstream link that falls or comes up while broadcasts follow each other without a gap: requests to a port whose link is down refused at the ingress and logged, and every broadcast that starts after the rise reaching the port
     - ``test_errors``
     - ``test_link_down_during_broadcasts``, ``test_link_up_during_broadcasts``
   * - A read held in a downstream port's output register by ``i_tx_ready`` low, whose link falls in the cycle in which ready rises, once alone and once as two reads in one beat: ``o_tx_valid`` low in that cycle, every read completed with UR by the port's bridge, ``TX_DROPS`` up by the reads and ``TX_TLPS`` unchanged
     - ``test_errors``
     - ``test_link_fall_under_presented_beat``
   * - TC 4 to 7 on VC1, and the host's VC1 completion header credits held at the limit: the UR completions of two TC 5 reads with no route and of a TC 5 read discarded at a downstream link fall each leave only after one more VC1 credit is given, with TC 5
     - ``test_errors``
     - ``test_switch_completions_on_their_vc``
   * - Each VC1 header type and the VC1 non-posted data run out at an ingress behind a held egress, with the VC0 credits of the same type still free, and completion credits held at an egress
     - ``test_traffic``
     - ``test_vc1_credits_exhausted``
   * - Malformed TLPs and receiver overflow
     - ``test_errors``
     - ``test_malformed``, ``test_receiver_overflow``
   * - No route, I/O, configuration on a downstream port, forwarding disabled, unexpected completion, local vendor message
     - ``test_errors``
     - ``test_unsupported_requests``
   * - A message with gathered routing from the root, and a completion to function 1 of a downstream bridge, both unsupported and logged
     - ``test_errors``
     - ``test_gathered_from_root``, ``test_completion_to_missing_bridge_function``
   * - Poisoned TLP, error log overflow
     - ``test_errors``
     - ``test_poisoned``, ``test_error_log_overflow``
   * - Error log entries of each of the five kinds, with port, kind and header dwords, ``ERROR_LOGGED`` without ``LOG_OVERFLOW``
     - ``test_errors``
     - ``test_error_log_entries``
   * - Two unsupported writes in one beat on every port in the same cycle, and the same for three beats back to back: every error logged or counted in ``ERRLOG_OVERFLOW``, every entry matching an error sent
     - ``test_errors``
     - ``test_error_log_one_beat_every_port``, ``test_error_log_back_to_back_every_port``
   * - Core reset alone under traffic on both VCs: the reset outputs edge by edge, beats in reset and at edges e to e + 4 ignored and nothing counted, the initial credit advertisement and a configuration write and read at edge e + 5, settings kept, 300 TLPs after links return
     - ``test_resets``
     - ``test_core_reset_alone``
   * - Core reset under traffic with an upstream, a downstream and an inter-switch port whose links stay up: the reset outputs edge by edge, a one-beat request on each of the three ports at every edge from e to e + 4, none answered or counted, and a request on each at edge e + 5, answered as the model predicts and counted once
     - ``test_resets``
     - ``test_release_every_role``
   * - Core reset with an inter-switch port under traffic in both directions, its peer taking the link down on ``o_hot_reset``, keeping its backlog and starting flow control again: no receiver overflow, no error logged, nothing lost or duplicated after the restart, the TLPs in flight at the reset counted as lost inside the core or ignored in reset
     - ``test_resets``
     - ``test_core_reset_inter_switch_peer``
   * - Management reset alone, twice, under traffic with adaptive policy, a plane disabled and an event pending: ``o_pready`` and ``o_irq`` low, ``o_hot_reset`` low and TLPs leaving during the reset, a read started before it completes, a write in the release cycle completes with one wait state, defaults restored, ``TC_VC_ACTIVE`` kept, no TLP lost
     - ``test_resets``
     - ``test_mgmt_reset_alone``
   * - All six counters of every port after random TLPs, errors, local requests and messages, a receiver overflow, an egress link down with queued TLPs, the link returning, and a clear
     - ``test_stats``
     - ``test_statistics``
   * - Error messages of five kinds from a downstream and the upstream bridge under ten settings of the reporting enables
     - ``test_events``
     - ``test_error_messages``
   * - MSI of the upstream bridge for ``ERROR_LOGGED`` and ``PLANE_DISABLED``, ``o_irq`` and ``EVENT_PENDING``, and link-change MSI of each downstream bridge with 32- and 64-bit addresses
     - ``test_events``
     - ``test_msi_and_interrupt``
   * - Each plane disabled in turn under an adaptive hot domain with its reads held
     - ``test_corners``
     - ``test_disable_plane_under_spread_hot_domain``
   * - New plans while TLPs of a bucket are crossing
     - ``test_corners``
     - ``test_new_plan_with_tlps_in_flight``
   * - 4,290 posted TLPs of one adaptive domain with RO, IDO, reads and completions over background traffic
     - ``test_corners``
     - ``test_sequence_wrap_in_spread_domain``
   * - Congestion notice from a threshold crossing, every field checked, crossing to first beat against 128 cycles
     - ``test_cong``
     - ``test_threshold_crossing``
   * - Hysteresis per egress and VC, requester and global rate limits, requesters behind several ports on both VCs
     - ``test_cong``
     - ``test_hysteresis_per_queue``, ``test_requester_rate_limit``, ``test_global_rate_limit``, ``test_requesters_and_vcs``
   * - Peer notices terminated by routing and port role, their hold, count and last notice
     - ``test_cong``
     - ``test_peer_notices``, ``test_peer_notice_count_and_latch``
   * - A downstream link that falls while the upstream queue is above the threshold: the Deassert_INTx messages of its bridge are not sampled, and no notice goes to a bridge of the switch
     - ``test_cong``
     - ``test_no_notice_to_own_bridge``
   * - Plane flags steering adaptive lookups
     - ``test_cong`` (full size only, so in ``make test`` on the simulator)
     - ``test_plane_flags``
   * - Management reset and core reset while notices flow
     - ``test_cong``
     - ``test_mgmt_reset_in_notices``, ``test_core_reset_in_notices``
   * - All-to-all line rate, pinned and adaptive, with staggered destinations, and with each plane disabled in turn
     - ``test_perf`` (long)
     - ``test_all_to_all_line_rate``, ``test_all_to_all_adaptive``, ``test_all_to_all_staggered``, ``test_all_to_all_plane0_disabled`` to ``plane3``
   * - One stream alone at line rate: reserved cells, the most held and the hold time from grant to release
     - ``test_perf`` (long)
     - ``test_single_stream_reservations``
   * - Hot domain over a 50% background, adaptive and pinned
     - ``test_perf`` (long)
     - ``test_hot_domain_adaptive``, ``test_hot_domain_pinned``
   * - 64-byte reads at 70% load, p99 latency
     - ``test_perf`` (long)
     - ``test_read_latency_p99``

``test_two_tlps_per_cycle`` and ``test_two_tlps_per_cycle_ingress`` run at full size only. Port 3 sends 4,000 one-dword writes to ports 5, 6, 7 and 8 in turn, from a sender that reads every credit limit in every cycle. The first test counts deliveries at the egresses and the second the sequencing unit's ready pushes (TLPs bound to a plane), each over the TLPs after the first 1,000, and both must reach 2 TLPs a cycle.

The congestion tests check every notice that leaves any port: the header fields, the sending bridge's requester ID, the programmed vendor ID, that the notice left by the port behind which its destination sits, that the destination sent a request to the named egress and VC, that the queue was congested in the 160 cycles before or that a peer notice held the port, that the destination is not one of the switch's bridges, and the hold field. Every notice is also handed to the root complex or endpoint model, and the count received must equal the count sent. The measurement runs print a stage report per window, described in the performance report.

Every row of the architecture's error table is covered: malformed and overflow by ``test_malformed`` and ``test_receiver_overflow``, the unsupported cases and the unexpected completion by ``test_unsupported_requests``, the local vendor message by the same test, poisoned TLPs by ``test_poisoned``, the egress link down by ``test_egress_link_down`` and ``test_egress_link_down_in_reorder_buffer``, and a route to a port whose link is down by ``test_egress_link_down`` as well.

Cover points
------------

Each cover point is a concurrent ``cover property`` in ``dv/tb/tb_cover.sv``, a module that the testbench binds into ``ins_switch``. It reads the switch's ports and the ports of its units only. Points that only the testbench sees are counted by the controller model, the scoreboard and the harness, which pulse one bit of the module's ``python_hit`` vector for a cycle at each hit, and a cover property counts that bit. A point that the top-level tests cannot reach is listed in ``dv/cover_waivers.txt`` with its reason, and in the table below. The last column names the top-level modules whose runs counted the point at seed 1.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Cover point
     - Properties
     - Reached by
   * - Two TLP starts in one beat, and a TLP starting in segment 1
     - ``rx_two_starts_in_beat``, ``rx_start_in_segment1``
     - Every module
   * - Idle beat in the middle of a TLP, followed by a beat that continues it
     - ``rx_idle_beat_inside_tlp``
     - ``test_corners``, ``test_errors``, ``test_resets``, ``test_traffic``
   * - Each credit type of each VC exhausted at the ingress: a TLP held back for lack of the type, or sent past it by an overflow test
     - ``ingress_<type>_vc<vc>_exhausted``, twelve
     - Every type of both VCs (``test_receiver_overflow``, ``test_random_mixed``, ``test_vc1_credits_exhausted``)
   * - Each credit type held at an egress, with less than one header or 16 data credits of it left
     - ``egress_<type>_held``, six
     - Every type (``test_corners``, ``test_cong``, ``test_traffic`` and others, completion headers and data by ``test_vc1_credits_exhausted``)
   * - Sequence numbers wrapping in a stream: a reservation request with sequence number 4,095
     - ``seq_number_wrap``
     - ``test_corners``, ``test_traffic``
   * - RO and IDO TLPs overtaking: a posted RO or IDO TLP leaving ahead of an earlier posted TLP of its domain (the planes are not seen)
     - ``ro_overtakes``, ``ido_overtakes``
     - ``test_corners``, ``test_planes``, ``test_resets``, ``test_traffic``
   * - Plane disabled 0 to 3 cycles after a lookup answered with that plane
     - ``plane_disable_bind_offset0`` to ``3``
     - Offsets 0 to 3 in ``test_planes`` (``test_disable_every_offset``, 24 offsets, the fall passing both lookups at 4 ports)
   * - Core reset and management reset with TLPs in the last cycle before
     - ``core_reset_under_traffic``, ``mgmt_reset_under_traffic``
     - ``test_resets``, ``test_traffic``, ``test_basic``
   * - Reset with TLPs inside the switch (over 500 at 16 ports, over 100 at 4)
     - ``core_reset_tlps_inside``, ``mgmt_reset_tlps_inside``
     - ``test_resets``, ``test_traffic``
   * - A plane disabled while a domain arrived at one reorder buffer over it and over another plane in the last 512 cycles
     - ``plane_disabled_spread``
     - ``test_corners``, ``test_planes``
   * - Two errors in one beat on every port in the same cycle
     - ``two_errors_every_port``
     - ``test_errors``
   * - An egress link that falls with first cells of two or more sources in its reorder buffer that have not left it
     - ``link_down_several_sources``
     - ``test_corners``, ``test_stats``, ``test_traffic``
   * - Reorder buffer writes that wait for a bank, and output queue cell ready low
     - ``reseq_write_waits_for_bank``, ``output_queue_ready_low``
     - Waived, left to the unit tests: no top-level run makes a reorder buffer write wait for a bank, and the output queue's cell ready was never seen low after the first cycle of a reset

The points measure what the ports show, which can be less than the case they name. An RO or IDO overtake is counted when the TLP leaves, and the plane each TLP crossed is not known. A spread domain is any (source, egress, VC) whose first cells reached one reorder buffer over the falling plane and over another plane within 512 cycles. The TLPs of a source in a reorder buffer are counted from their first cell in to their first cell out, and the counts start again at each link fall. The plane offsets compare the enables that the management unit drives with the planes that the balancer answered, not the bind inside the sequencing unit.

Limits of these tests: the statistics counters cannot be driven to their 32-bit wrap or to saturation at the top level, so the test compares differences modulo 2\ :sup:`32` and leaves wrap and saturation to the management unit's own test. Whether a bucket is really spread over several planes, or a TLP really in flight on a plane that left its row, cannot be seen at the ports, so the corner tests make those cases likely (small windows, hot domains, backpressure) and do not prove that they happened. Error messages and MSI are checked at the root port controller model of the harness, because cocotbext-pcie's root complex takes no messages. That TLPs are inside the reorder buffer when an egress link falls cannot be seen at the ports either. The test holds every credit of the target and sends to it only from its sources, one per primary plane, until each source stays out of ingress credits. Such a source holds target TLPs in its ingress buffer, and the reservation rules refuse a stream head only for a full floor or a full window of 64, so each source has TLPs in the target's reorder buffer. In adaptive mode the hot domain may also be spread, which the ports do not show.

Coverage
--------

Line and branch coverage and the cover points are measured on Verilator, because the simulator counts none of them. Every Verilator build of ``make test``, of each unit and of the top, is made with ``--coverage-line --coverage-user`` (``COVERAGE_OPTS`` in the Makefile), so each Verilator run writes ``coverage.dat`` beside its log under ``build/test``. You run the check with ``make coverage``. It reuses the runs that ``make test`` left and runs only the Verilator tests whose results are missing, or whose ``coverage.dat`` is missing or older than a source file in their unit's file list, so after ``make test`` it runs nothing. A change to a test's Python files alone does not make its run stale. It merges the counts of all runs with ``verilator_coverage`` and prints, for every RTL file, the lines and the branches that were reached, and then every cover point with its count. A branch is an arm of an ``if``, a ``case`` or a conditional operator. Toggle coverage is not collected.

The target is 90% of the lines and 90% of the branches of the RTL, in total, and every cover point reached. The target fails when a test fails, when a run leaves no coverage file, when an RTL file of ``rtl/ins_switch.f`` was not compiled by any Verilator run, when either total is below 90%, or when a cover point is not reached and is not listed in ``dv/cover_waivers.txt`` with its reason. A waiver that names no point also fails. ``COVERAGE_UNITS`` narrows the runs to some unit tests (as in ``COVERAGE_UNITS="bal rx"``), and then only the RTL files of those tests are counted, and the cover points only when ``top`` is among them.

Lines and branches that no test can reach are excluded in ``dv/coverage_exclusions.txt``, one range a line with its reason. The file is empty. An exclusion that matches no point of a measured file fails the target.

Coverage costs run time. The Verilator model of ``tb.test_basic`` ran its tests in 43.7 s with coverage and the cover module against 37.1 s without (18% more), and ``test_rx`` in 3.57 s against 3.07 s (16%), both at seed 1 on a shared machine. The top-level Verilator build took about 20 minutes with coverage against about 12 without, on a loaded machine, so the build cost is not measured cleanly. ``make mutants`` builds its copies with the same options.

``make coverage`` with seed 1 at commit 415568f, over every unit and top-level run of ``make test`` (28 Verilator runs, reused from the tests), reached 6,941 of 7,036 lines (98.6%) and 9,533 of 10,352 branches (92.1%) of the RTL, and 35 of the 37 cover points, with the other 2 waived, so the target passes. The ten top-level modules at 4 ports alone (``make coverage COVERAGE_UNITS=top``) reached 97.7% of the lines and 90.8% of the branches.

Unit tests
----------

Each unit test runs under ``make test`` on the simulator and on Verilator. You run the tests of one module with ``make build/test/UNIT/sim/MODULE.ok``, or ``verilator`` in place of ``sim``, where MODULE is the part of the test name before the dot and UNIT the folder under ``dv/units`` that holds it (``make build/test/reseq/sim/test_copy_rate.ok``, for example). The proofs run under ``make formal``, and one proof alone with ``make build/formal/NAME.ok`` (``make build/formal/plane.ok``, for example). The tests below were added or rebuilt with the storage revision, the plane credit gate, the congestion notices, the two-lane error log, the release copy fix, the plane's frame claims, the fixes of the PME_TO_Ack order and of INTx at a downstream link fall, and the fixes of the output unit at a link fall and for local TLPs of VC1 and of the congestion unit for requests of its own bridges. The other unit tests are described in the unit documents.

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Test
     - Unit
     - What it covers
   * - ``test_cellbuf_wait.random_traffic``
     - ``ins_cellbuf_wait``
     - Random writes held until taken, reads and frees against a model of the bank rules, a core reset in mid-traffic and a write in the first cycle after it, then a drain that checks every cell comes back.
   * - ``test_cellbuf_wait.near_full``
     - ``ins_cellbuf_wait``
     - Occupancy within a few cells of full, four lanes offering nearly every cycle, the buffer full and over 1,000 write stalls.
   * - ``test_cellbuf_wait.reads_meet_writes``
     - ``ins_cellbuf_wait``
     - Reads aimed at the banks that still have free cells, so writes wait, turn urgent and take banks from readers, over 100 of each.
   * - ``test_cellbuf_wait.lanes_take_turns``
     - ``ins_cellbuf_wait``
     - A full buffer gets one cell back a cycle while all four lanes offer, and every lane gets at least 100 writes.
   * - ``test_ram.tiling``
     - ``ins_ram_sp``, ``ins_ram_2p``
     - Seven one-port and seven two-port shapes, each on the expected macro kind and count, or on flops at or below 4,096 bits.
   * - ``test_ram.random_access``
     - ``ins_ram_sp``, ``ins_ram_2p``
     - 4,000 cycles of random reads and writes on all fourteen shapes against a model of a RAM, with read data held across writes and two-port reads of the word written in the same cycle.
   * - ``test_ibuf.near_full_few_banks``
     - ``ins_ibuf``
     - The credit budget of 764 cells filled, then only TLPs held wholly in one bank granted (banks 0, 5 and 11 in turn) while four cells are written a cycle. The free count never falls below 206 and every write finds a bank.
   * - ``test_ibuf.reader_supply``
     - ``ins_ibuf``
     - Three planes at full rate and four writes every cycle. Prints reads asked, lost and the supply of each reader against 0.84 cells a cycle. The readers supply 0.864 to 0.868.
   * - ``test_ibuf.credit_pause``
     - ``ins_ibuf``
     - Cell ready held low for 20 to 200 cycles at random. No cell lost, duplicated or reordered.
   * - ``test_ibuf.broadcast_burst``
     - ``ins_ibuf``
     - 72 one-cell broadcasts to every other port back to back, one for each posted header credit of both VCs, with the planes stopped. Exactly the 120 copies that the eight broadcast slots hold are enqueued, the rest wait at the head of the pending queue, and after the planes start every copy is enqueued in arrival order and destination order and delivered once, and every credit returns. It also checks that the tag space covers the header credits, the Deassert_INTx messages and the broadcast copies.
   * - ``test_ibuf.tags_near_full``
     - ``ins_ibuf``
     - With the planes stopped, 248 short TLPs and then eight broadcasts to every other port fill the bound of 256 TLPs, so 368 of the 384 tags are held at once and lane 0 has to take odd tags. No enqueue finds no tag (``a_tag_for_head``), the two descriptor writes of a cycle always go to different banks, and every copy is delivered after the drain.
   * - ``test_ibuf.held_link_reads``
     - ``ins_ibuf``
     - One-cell TLPs granted at full rate on two planes, so that ready-list links are read in the cycle after their write is held. Counts the links taken from the held write, which must be more than zero, and checks every cell.
   * - ``dv/units/cellbuf/cellbuf.sby``
     - ``ins_cellbuf``
     - Bounded proof of the placement margin, depth 16, 4 banks of 4 cells, 2 writes, with packed placement (task ``packed``) and with write lanes fixed to their ranked banks (task ``lanes``).
   * - ``test_seq.test_sequence_wrap``
     - ``ins_seq``
     - One stream at one request a cycle on its two parity lists, past the 12-bit wrap (4,396 TLPs in 4,400 cycles).
   * - ``test_seq.test_go_back``
     - ``ins_seq``
     - Go-back after a deny restores both request lists from the request's own tag and the next request in flight. Retry at once, then back-off with one request outstanding.
   * - ``test_seq.test_deny_stall``
     - ``ins_seq``
     - A posted stream of 300 one-cell TLPs with one request denied once. The retry follows the deny answer within 3 cycles and the stream loses at most 6 cycles of grants.
   * - ``test_seq.test_deny_backoff``
     - ``ins_seq``
     - The same request denied three times in a row. The retries follow the deny answers after at most 3, then 8 to 11 and 16 to 19 cycles.
   * - ``test_seq.test_met_pointer_walk``
     - ``ins_seq``
     - The met pointer walks stored links while posted grants are held.
   * - ``test_seq.test_two_a_cycle``
     - ``ins_seq``
     - Two enqueues, two requests and two binds a cycle on one port (2.00 binds a cycle over 600 cycles).
   * - ``test_seq.test_idle_timing``
     - ``ins_seq``
     - 48 lone TLPs of all three classes and 1 to 9 cells, each to its own idle stream, 12 cycles apart, every request granted. Each is requested 2 cycles after its enqueue and pushed 8 cycles after it.
   * - ``test_seq.test_posted_not_held``
     - ``ins_seq``
     - Posted streams drain while non-posted and completion streams are denied, with retry back-off.
   * - Every ``test_seq`` test
     - ``ins_seq``
     - The scoreboard checks the push in the cycle of the lookup answer and ``o_bind_pending`` in that cycle. The model takes forced denies per request and logs every request and answer with its cycle.
   * - ``test_plane.credit_pause``
     - ``ins_plane``
     - Credits returned at random on every output, back-to-back 1- and 9-cell TLPs, half the outputs without credits for 400 cycles. Fails any cut, interleaved, lost or duplicated TLP, a ready without a credit and a skid FIFO past its 5 cells.
   * - ``test_plane.review_starvation_case``, ``credit_starvation_case``
     - ``ins_plane``
     - The aging claim at nine phase offsets (bound 89 cycles), and the same with one output returning a credit every third cycle (bound 125).
   * - ``test_plane.saturated_throughput``
     - ``ins_plane``
     - Sixteen inputs with 9-cell TLPs to random outputs, 2, 4 and 8 TLPs queued per input, credits returned with a chance of 0.85 to 1 per output. Prints the cells a cycle of the plane and the share of inputs and outputs idle while a request waits, against the 10.5 and 12.8 cells a cycle that four and three planes need. Fails only below 0.4 cells a cycle per output.
   * - ``test_plane.small_tlp_throughput``
     - ``ins_plane``
     - Sixteen inputs with 1- and 3-cell TLPs to random outputs, 4 queued per input, credits returned with a chance of 0.85 to 1 per output. Prints grants and cells a cycle and the number of outputs served out of grant order, against the 5.3 grants a cycle that the 64-byte read run needs. Fails below 0.2 grants a cycle per input, or if no output was served out of grant order. The assertion ``a_swap_unstarted`` (an output swaps only a head that has sent no cell) runs in every plane test.
   * - ``dv/formal/plane/plane.sby``, task ``claim``
     - ``ins_plane``
     - Claim rules, proved for all depths (PDR) at 4 ports with an age limit of 3, free requests and grants.
   * - ``dv/formal/plane/plane.sby``, tasks ``hold`` and ``hold4``
     - ``ins_plane``
     - The whole plane with TLPs of 1 or 2 cells, a reader without gaps and credits returned at once. Every claim is granted within 2 x N x 2 + 3 cycles, grants respect claims, and the reader's queue matches the plane's. Bounded, depth 24, at 2 and 4 ports.
   * - ``test_reseq.test_writers_wait_near_full``
     - ``ins_reseq``
     - Every source floor is filled with 1-cell reads on VC 1, and the shared caps of CPL VC 1, CPL VC 0, P VC 1 and P VC 0 with 1-cell TLPs, 508 cells, sent in alternate batches of one cell per plane so that the floors fill one half of the banks. Then 9-cell posted writes on VC 0 run with the output queue taking cells in bursts. The buffer must come within 16 free cells, a write must wait for a bank, and no cell may be lost or written twice.
   * - ``test_reseq.test_reads_meet_writes_on_bank``
     - ``ins_reseq``
     - The buffer parked the same way, then posted VC 0 flooded with 1- and 9-cell writes on all four planes, the output always ready. It must see a write wait for a bank and a read lose its bank to a waiting write (637 waits and 134 lost reads at seed 1). A lost, doubled or misordered TLP or a design assertion fails it.
   * - ``test_copy_rate.test_copy_rate_pinned_sources``, ``test_copy_rate_spread_sources``
     - ``ins_reseq``
     - 15 sources send 9-cell posted writes over four planes, on pinned planes and on random planes, into a model of the output queue's room (caps, 20 descriptors per queue of which the room counts 16, the 12-TLP rule) and a transmitter of one beat a cycle. The copy must carry at least 2.53 cells a cycle over 1,500 cycles after 300 of warm-up, and the model's descriptor count never exceeds 20.
   * - ``test_copy_rate.test_copy_keeps_descriptors``
     - ``ins_reseq``
     - Mixed 1-cell and 9-cell posted writes from 15 sources into an output queue model that drains 0.3 cells a cycle, so that a queue reaches the 16 descriptors that its room counts. No queue is ever given more than its 20 TLPs.
   * - ``test_reseq_order.test_one_list_rate``
     - ``ins_reseq``
     - 160 one-cell posted writes of one stream on plane 0, held with the output queue closed, then released. The rate over the middle half of the release times must reach 1.00 TLP a cycle, because a list releases in consecutive cycles. The same stream on VC 1 with room open is then reported.
   * - ``test_reseq_order.test_four_plane_rate``
     - ``ins_reseq``
     - The same stream spread over four planes in turn must reach 1.00 TLP a cycle, the most one output queue takes.
   * - ``test_reseq_order.test_four_lists_two_a_cycle``
     - ``ins_reseq``
     - Four one-cell posted streams, each on its own plane and so in one list, two on each VC, held with the output queues closed, then released. The rate over the middle half must reach 2.00 TLPs a cycle. Marked as an expected failure at 1.88, because two releases of a cycle must read different banks of the slot table and the copy queue fills now and then.
   * - ``test_reseq_order.test_slot_table_waits``
     - ``ins_reseq``
     - One one-cell posted stream pinned to each plane, 120 TLPs a plane, with room open, so that four descriptors and four links a cycle meet on the banks of the slot table. Links must wait for their banks, some releases must read a link that still waits, and some must read a word whose write lands in the cycle of the read. Every TLP must leave intact and in order.
   * - ``test_reseq_order.test_tail_table_back_to_back``
     - ``ins_reseq``
     - One one-cell posted stream pinned to each plane, 100 TLPs a plane held behind closed queues and then 100 more sent with gaps. Some tail reads must take the tail written in the cycle of the read, and some TLP must join a list whose lone entry leaves in that cycle. Every TLP must leave intact and in order, and every tail read must match a copy of the tails in flops.
   * - ``test_reseq_order.test_tail_table_near_full``
     - ``ins_reseq``
     - The buffer parked at 16 free cells as in ``test_writers_wait_near_full``, then 200 one-cell posted writes a plane on VC 0 with only that queue open. The buffer must come within 16 free cells, some tail reads must take the tail written in the cycle of the read, and every TLP must leave intact and in order.
   * - ``test_reseq_order.test_chained_read_barrier_met_late``
     - ``ins_reseq``
     - A posted write held on plane 1 while 16 reads of the same domain arrive on plane 0, so no read's barrier is met at arrival. No read may leave before the write. Once the write is out, the reads must leave in order one a cycle.
   * - ``test_reseq_resv.test_threshold_rules``
     - ``ins_reseq``
     - One source at a time with the output queues closed: a floor of 1-cell writes, then 9-cell posted writes on VC 0, 2-cell reads on VC 0 and 8-cell completions on VC 1, each (VC, class) in turn. Every answer (grant and pool, or deny) must match a model of the dynamic threshold (held + n at most the free cells left after the grant), and the cells held must match it when each (VC, class) stops. The denied posted write must be granted once the queues open.
   * - ``test_reseq_resv.test_lone_class_holds_half_the_pool``
     - ``ins_reseq``
     - Every source sends 1-cell posted writes on VC 0 into a closed queue. The class must fill every floor and then hold exactly half the shared pool (128 cells).
   * - ``test_reseq_resv.test_six_pools_keep_a_seventh_free``
     - ``ins_reseq``
     - Four sources per class send 1-cell TLPs on both VCs into closed queues, so all six (VC, class) pairs ask at the same rate. Every pair must hold shared cells, and at least S / 8 (32) must stay free, against about S / 7 (36) when the pairs grow alike. Seed 1 left 35 free on Verilator.
   * - ``test_reseq_resv.test_held_reads_leave_room_for_others``
     - ``ins_reseq``
     - Non-posted credits held at zero on VC 0 while six sources send 1-cell reads, which fill their floors and half the pool. 9-cell posted writes on VC 0, from a source whose floor is full of reads and from four others, and completions on VC 1 must all be granted and released while the reads stay.
   * - ``test_reseq_resv.test_claimants_among_small_requests``
     - ``ins_reseq``
     - Three sources with floors full of held reads send 9-cell writes while thirteen others flood 1-cell posted writes on VC 0 and completions on VC 1. Every large write must be granted within the reservation wait bound below.
   * - ``test_reseq_resv.test_large_write_wait_bounded``
     - ``ins_reseq``
     - One source's 9-cell writes against fifteen sources of 1-cell writes that take every freed cell, with its floor full of held reads. Every large write must be granted, and the worst wait for a reservation must be within T_rel + T_try + N x U + 2N - 1 with U = 12 T_rel + T_try + 6, with T_rel and T_try measured in the same run (design specification, Exit bound).
   * - ``dv/formal/resv/resv.sby``
     - ``ins_reseq``
     - The reservation accounting alone at 4 ports with free requests, frontiers, returns and releases: shared cells held plus free equal the pool, the free count never goes negative, each room matches the pool counts, and no floor exceeds 16 cells. Bounded, depth 8.
   * - ``test_reseq.test_paused_plane_connection``
     - ``ins_reseq``
     - One plane gets no credit back for 300 cycles in the middle of its TLPs, then credits come back late on two planes. Every cell gets through and every credit comes back.
   * - ``test_reseq.test_output_not_ready``
     - ``ins_reseq``
     - Random traffic while the output queue takes cells in half the cycles.
   * - ``test_tx.bank_waits_keep_release_order``
     - ``ins_tx``
     - 600 TLPs of one domain, 9-cell posted writes and 1-cell completions, with store writes held back at random and in bursts of 2 to 7 cycles. No completion leaves before the posted TLPs released before it, every TLP leaves once and unaltered, and ``o_cell_ready`` went low at least once. While it is low the harness offers a TLP that the model does not know, which would leave if a cell were taken.
   * - ``test_tx.bank_waits_mixed_traffic``
     - ``ins_tx``
     - Random classes, VCs and sizes, held writes, slow credits and 40% backpressure, drained and checked by the model.
   * - ``test_tx.intx_deassert_without_change``
     - ``ins_tx``
     - On the upstream port, ports 3 and 7 (pin A) and port 2 (pin B) share INTD. Deasserts for a pin never asserted, already deasserted, or for a wire another port holds are dropped. Exactly Assert_INTD and then Deassert_INTD leave, and no drop is counted.
   * - ``test_tx.intx_link_down_deasserts``
     - ``ins_tx``
     - Port 6 holds pins A and C (INTC, INTA), port 2 holds pin A (INTC). Port 6 sends ten writes under throttled posted credits, then a Deassert for each of its four pins, as ``ins_rx`` queues them at a link fall. Only Deassert_INTA leaves, after every write. Port 2's later Deassert then lowers INTC.
   * - ``test_tx.pme_to_ack_gathered``
     - ``ins_tx``
     - Upstream port, a PME_Turn_Off to downstream ports 1, 2 and 5. Each sends writes, a PM_PME and its PME_TO_Ack under throttled posted credits. Exactly one PME_TO_Ack leaves, last, with the upstream bridge's requester ID and the fields of the interface specification. In a second round port 5 does not answer, and nothing is sent until its link goes down, then exactly one more. No drop is counted.
   * - ``test_tx.pme_to_ack_link_up_during_round``
     - ``ins_tx``
     - Upstream port, a PME_Turn_Off to downstream ports 1 and 2, then the links of ports 6 and 9 come up before any answer. Ports 9 and 1 answer and nothing leaves until port 2 answers, and then exactly one PME_TO_Ack. The next PME_Turn_Off goes to ports 1, 2, 6 and 9. Ports 1 and 6 answer, port 9's link falls and comes back before it answers, and port 2's answer ends the round.
   * - ``test_tx.pme_turn_off_joins_open_round``
     - ``ins_tx``
     - An answer with no round open sends nothing. After a PME_Turn_Off to ports 1 and 2 and port 1's answer, a second one to ports 1, 2 and 3 joins the round. Exactly one PME_TO_Ack leaves after ports 2 and 3 answer, and later second answers of ports 1 and 2 send nothing.
   * - ``test_tx.pme_to_ack_passes_downstream``
     - ``ins_tx``
     - On a port that is not upstream, PME_TO_Ack messages pass unchanged.
   * - ``test_tx.local_beside_dropped_message``
     - ``ins_tx``
     - On the upstream port, 40 local TLPs are offered while the head of the VC0 posted queue is a Deassert that changes nothing, and then a forwarded PME_TO_Ack, both of which are dropped silently. Every local TLP must leave once and unaltered with no drop counted, the INTx messages that change the wire leave, and one PME_TO_Ack leaves last once every downstream port has answered.
   * - ``test_tx.flight_refill_after_room_seen``
     - ``ins_tx``
     - 1,200 posted TLPs of 1, 3 and 9 cells on VC 0, from a model of the reorder buffer that keeps up to 12 TLPs in flight, hands cells over 14 cycles after release and releases against the room it saw a cycle before, less the cells it released since. The host takes beats with a chance of 0, 0.25 or 1, chosen every 24 cycles. Every TLP leaves once and unaltered, no design assertion fires (``a_tlps_kept``, ``a_desc_no_overflow``), and a posted queue must have held more than 16 TLPs at least once.
   * - ``test_tx.cell_lists_meet_on_a_bank``
     - ``ins_tx``
     - 1,200 one-cell TLPs on four queues of both VCs, up to four a cycle, with 30% of store writes held back. Cell lists of different queues meet on a list bank, are parked a cycle and read in the cycle after they land, and last cells wait in the write skid for a bank. Every TLP leaves unaltered and in order, and no list is read in the cycle it is written.
   * - ``test_tx.cell_lists_near_full``
     - ``ins_tx``
     - Posted header credits at zero while the reorder buffer model fills the VC0 posted queue past the 16 descriptors of the room (17 at seed 1), with 30% of store writes held back. Credits then return one every two cycles, so every list place is popped and written again while the queue stays nearly full. Every TLP leaves in order, and no picked list place is written in the cycle of its read.
   * - ``test_rx.link_down_deasserts``
     - ``ins_rx``
     - On a downstream port, an Assert_INTx kept in the buffer (credits held) behind a write, then a TLP cut by the link going down. The four Deassert_INTx follow the cut TLP in pin order, forwarded to the upstream port with the bridge's ID. The same with every posted header credit in use at the fall (the messages still go, the free count reaches -4 and the hold lasts until their credits come back), with the upstream link down (dropped, no error, credits returned by the unit), and with a link that falls inside a core reset (nothing made after it). Every cell, descriptor and credit output is checked by the unit's model.
   * - ``test_rx.upstream_link_down``
     - ``ins_rx``
     - A fall of the upstream port's own link makes no Deassert_INTx.
   * - ``test_rx.link_change_in_broadcasts``
     - ``ins_rx``
     - Links of three downstream ports fall and rise six times while 600 broadcasts arrive back to back. Every destination mask follows the link states within the bound of the receive unit's specification. The version that held the link states while broadcasts were queued fails it.
   * - ``test_rx.pme_turn_off_report``
     - ``ins_rx``
     - PME_Turn_Off broadcasts under three sets of downstream links, two back to back, another broadcast message, a malformed PME_Turn_Off and one with no downstream link up. In every cycle of every ``test_rx`` test, the PME_Turn_Off pulse must match the descriptors presented and its mask the model's destination masks.
   * - ``test_rx.routing_upstream``, ``routing_downstream``
     - ``ins_rx``
     - Among their routing cases, PME_TO_Ack forwarded from a downstream port to the upstream port, no route when the upstream link is down, and no route on the upstream port. ``routing_upstream`` measures the 64-byte completion through the idle unit at 3 cycles to the first cell and 4 to the descriptor.
   * - ``test_cfg_err.terminated_messages``
     - ``ins_cfg``
     - PME_TO_Ack from every port, some links down, is consumed and makes no output.
   * - ``test_tx.beat_held_at_link_fall``
     - ``ins_tx``
     - A beat that carries two reads is held by ``i_tx_ready`` low, and the link falls in the cycle in which ready rises. Neither read leaves in that cycle or later, both are discarded, counted as drops and returned for UR, and only the write before them is counted as sent.
   * - ``test_tx.local_tlps_on_own_vc``
     - ``ins_tx``
     - With TC 4 to 7 mapped to VC1, local TLPs of TC 0 and 3 leave on VC0 credits, and local TLPs of TC 5 and 6 wait for VC1 header credits while VC0 writes leave. One VC1 credit of a type lets exactly one TLP of that type out, and a VC0 completion credit is never taken by a TLP of another VC.
   * - ``test_cong.own_requests_not_sampled``
     - ``ins_cong``
     - Requests that carry a bridge ID of the switch, among them a Deassert_INTx toward a hot upstream queue, start no notice, take no turn of the sampler and fill no table slot, so an outside requester's notice is ready within 3 cycles.
   * - ``test_cong.notice_contents``
     - ``ins_cong``
     - Requester ID of the sending bridge, destination, vendor ID, level and hold of every notice, with the cycle model of every test.
   * - ``test_cong.peer_routing``
     - ``ins_cong``
     - Peer notice termination by routing and port role.
   * - ``test_mgmt.statistics``
     - ``ins_mgmt``
     - The counters, and the peer notice count and last notice registers.
   * - ``test_mgmt.error_log_lanes``
     - ``ins_mgmt``
     - Two error log entries a cycle and the lost counts.
   * - ``test_cfg_err.error_reporting``
     - ``ins_cfg``
     - Errors on every port in four cycles in a row, each logged or counted.

The assertions of the reorder buffer (``a_reserved_cells_fit``, ``a_one_write_proceeds``, ``a_skid_head_wait_bounded``, ``a_cell_written_once``, ``a_free_only_held`` and ``a_skid_never_overflows``), of the output queue (``a_queue_contiguous`` among them) and of the waiting cell buffer (held offers, writes to free cells only, no read or free of a free cell, distinct banks and the wait bound) run in every test of their units. The reorder buffer's testbench also keeps its own map of held cells from probes of every cell written and freed. A cell written while held or freed while not held fails the test, and after every drain no cell may be held and 512 cells must be free. Each reorder buffer test module has its own make target (``make build/test/reseq/sim/test_reseq_order.ok``, for example), and every reorder buffer test has a cycle watchdog. The release-order proof reads the split release modules (``ins_reseq_lists``, ``ins_reseq_front`` and ``ins_reseq_elig``), and the assertion ``a_step_not_marked`` of ``ins_reseq_front`` fails an in-order posted release whose frontier number is marked released early.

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
     - ``test_posted_credits_throttled``, and the output queue's unit test ``bank_waits_keep_release_order``
   * - DR-2
     - Bank conflicts starve a plane connection
     - ``test_all_to_all_line_rate`` under the conservation checker, and ``test_ibuf.bank_conflicts`` and ``reader_supply``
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
     - ``test_disable_every_offset``, ``test_disable_plane_under_spread_hot_domain``
   * - DR-7
     - INTx collapsed at the ingress reaches the root out of order
     - ``test_intx_collapse``
   * - DR-8
     - Credits not re-based on core reset or link retrain
     - ``test_core_reset_alone``, ``test_release_every_role``, ``test_core_reset_mid_traffic``, ``test_ingress_link_flap``, ``test_egress_link_down`` (strict mode), ``test_egress_link_down_in_reorder_buffer``, ``test_egress_link_down_adaptive``
   * - DR-9
     - Shared pool starves a large request
     - ``test_shared_pool_claimant``, and the unit tests ``test_reseq.test_claimant_keeps_large_write_moving``, ``test_reseq_resv.test_large_write_wait_bounded`` and ``test_reseq_resv.test_claimants_among_small_requests``
   * - DR-10
     - An overlong TLP runs past its credits
     - ``test_malformed`` (overlong, missing end)
   * - DR-11
     - One plane disabled overloads a plane port
     - ``test_all_to_all_plane0_disabled`` to ``plane3``
   * - DR-12
     - One TLP a cycle caps small-TLP traffic
     - ``test_two_tlps_per_cycle``, ``test_two_tlps_per_cycle_ingress``, ``test_read_latency_p99``, and the unit tests ``test_plane.small_tlp_throughput`` and ``test_reseq_order.test_one_list_rate``
   * - DR-13
     - The hot egress was oversubscribed by the background
     - ``test_hot_domain_adaptive`` (background on every port but the hot ingress, to every port but the hot egress)
   * - DR-14
     - Bank writes are not guaranteed by credit counts
     - The ingress buffer: unit tests and the formal property of the cell buffer. The reorder buffer and output queue: writes wait, checked by the assertions of their unit tests (``test_writers_wait_near_full``, ``test_reads_meet_writes_on_bank``, ``test_near_full_banks``) and by the waiting cell buffer's own test. Not this testbench.
   * - DR-15
     - Planner step timing
     - ``test_hot_domain_adaptive``, which prints the first cycle at which the hot domain runs above 90% over 256 cycles. The balancer's table is not visible at the ports, so this stands in for the cycle at which the hot row is full.
   * - DR-16
     - A paused plane connection overflows a skid FIFO or interleaves two TLPs
     - Unit tests ``test_plane.credit_pause``, ``test_plane.saturated_throughput``, ``test_reseq.test_paused_plane_connection`` and ``test_ibuf.credit_pause``, ``test_reseq.test_reads_meet_writes_on_bank`` (plane connections paused while writes wait), and the claim hold check of ``plane.sby`` with the credit gate in place. The top-level run with near-full reorder buffers does not exist yet.
   * - DR-17
     - Bank losses starve plane readers with one plane disabled
     - ``test_all_to_all_plane0_disabled`` to ``plane3``, and ``test_ibuf.reader_supply``
   * - DR-18
     - Out-of-phase streams starve a request in the matcher
     - ``test_plane.review_starvation_case`` and ``credit_starvation_case``, the claim proofs of ``plane.sby``, and the exit-bound checker
   * - DR-19
     - A waiting write in the output queue reorders TLPs
     - ``test_tx.bank_waits_keep_release_order``
   * - DR-20
     - Dynamic sharing holds posted writes behind blocked reads
     - ``test_np_held_reads_from_many_ports_posted_flood`` and ``test_reseq_resv.test_held_reads_leave_room_for_others``, and the hot-domain runs. ``test_np_credits_zero_posted_flood`` holds reads from the host alone and does not fill a floor with them
   * - DR-21
     - Broadcast copies need more tags than the header credits
     - ``test_broadcast_every_posted_credit``
   * - DR-22
     - Two releases from one list are neither needed nor affordable
     - ``test_one_egress_one_tlp_per_cycle`` (one stream, one egress, one TLP a cycle), ``test_two_tlps_per_cycle`` (one port over four egresses, two TLPs a cycle), and the unit tests ``test_reseq_order.test_one_list_rate`` and ``test_four_lists_two_a_cycle``
   * - DR-23
     - Inter-switch ports keep their credit state across a core reset
     - ``test_core_reset_inter_switch_peer``, and ``o_hot_reset`` on the inter-switch port edge by edge in ``test_release_every_role``
   * - R2-4
     - The switch's PME_TO_Ack overtakes posted TLPs queued for the upstream port
     - ``test_power.test_pme_to_ack_order``, ``test_pme_to_ack_link_down``, and the unit tests ``test_tx.pme_to_ack_gathered``, ``test_rx.routing_downstream`` and ``test_cfg_err.terminated_messages``
   * - R2-5
     - No Deassert_INTx after a downstream link falls with a wire asserted
     - ``test_power.test_intx_link_down``, ``test_intx_link_down_assert_buffered``, ``test_intx_link_down_shared_wire``, and the unit tests ``test_rx.link_down_deasserts`` and ``test_tx.intx_link_down_deasserts``

Status
------

The table gives the runs of ``make test`` in a rehearsal of ``.ci/run`` on a clean clone at commit 647829b, seed 1, in which every run passed. A test marked as an expected failure counts as passed when it fails, and the Known issues below list each one.

.. list-table::
   :header-rows: 1
   :widths: 50 15 35

   * - Run
     - Tests passed
     - Expected failures among them
   * - Unit tests, on the simulator and on Verilator: ``bal``, ``cellbuf``, ``cellbuf_wait``, ``cfg``, ``cong``, ``fifo``, ``ibuf``, ``mgmt``, ``ram``, ``rr_arb``, ``rx``, ``seq``, ``tx``
     - 8, 4, 4, 10, 8, 1, 12, 11, 2, 1, 13, 16 and 27 on each
     - none
   * - ``plane`` unit tests, on each simulator
     - 16 of 16
     - ``one_pair_reader_delay``
   * - ``reseq`` unit tests (``test_reseq``, ``test_reseq_order``, ``test_reseq_resv``, ``test_copy_rate``), on each simulator
     - 16, 7, 7 and 3
     - ``test_four_lists_two_a_cycle``
   * - Top level, full size, simulator: ``tb.test_basic``, ``tb.test_errors``, ``tb.test_planes``, ``tb.test_power``, ``tb.test_cong``, ``tb.test_traffic``
     - 8, 14, 4, 9, 11 and 15
     - ``test_two_tlps_per_cycle``, ``test_two_tlps_per_cycle_ingress``, ``test_one_egress_one_tlp_per_cycle``
   * - Top level, 4 ports and 2 planes, Verilator: ``tb.test_basic``, ``tb.test_errors``, ``tb.test_planes``, ``tb.test_power``, ``tb.test_cong``, ``tb.test_traffic``, ``tb.test_resets``, ``tb.test_stats``, ``tb.test_events``, ``tb.test_corners``
     - 8, 14, 4, 9, 10, 13, 4, 1, 2 and 5
     - ``test_one_egress_one_tlp_per_cycle``

The measurement runs of ``tb.test_perf`` and the full-size runs of the other top-level modules are outside ``make test``. The performance report gives the runs of ``tb.test_perf`` made for this revision. ``tb.test_enum``, and ``tb.test_resets``, ``tb.test_stats``, ``tb.test_events`` and ``tb.test_corners`` at full size, were not run on this revision.

The proofs were timed with SymbiYosys on a loaded machine, each run by ``make build/formal/NAME.ok`` with its work folder under ``build/formal/``. The balancer and release-order proofs ran side by side at 726b036 and the pool proof after them. The cell buffer and plane proofs were timed earlier, one after another, and were not run again.

================================ ============ ======================== ======== =========
Proof                            Depth        Engine                   Outcome  Wall time
================================ ============ ======================== ======== =========
``dv/formal/bal/bal.sby``        all          abc pdr                  pass     153 s
``dv/formal/reseq/reseq.sby``    10           abc bmc3                 pass     88 s
``dv/units/cellbuf/cellbuf.sby`` 16           smtbmc bitwuzla          pass     724 s
``dv/formal/plane/plane.sby``    all, 24      PDR, bmc                 pass     about 25 s
``dv/formal/resv/resv.sby``      8            smtbmc bitwuzla          pass     45 s
================================ ============ ======================== ======== =========

The balancer proof runs in prove mode, and most of its time goes to PDR, which proves every assertion with no depth bound. The cell buffer proof spends most of its time in its last three steps. The reorder buffer proof offers each TLP a cycle before it completes, as the cell buffer does, so it is bounded at depth 10, and most of its time goes to converting its model to AIGER. The pool proof is bounded at depth 8, two cycles of reset and six after it, which does not reach one TLP's passage from grant to release, and most of its time goes to its last step. The plane proof holds three tasks: ``claim`` is proved for all depths by PDR, and ``hold`` and ``hold4`` are bounded at depth 24. It runs them at once, so its job uses three cores for about 25 seconds. ``make formal`` runs all five, each as its own make job, so ``make -j4 formal`` runs them side by side.

The top level's share of ``make test`` was measured at about five minutes of wall clock and 13 CPU minutes when the 4-port modules ran in two groups with a build each, of which half was the two builds. The Verilator build compiles with ``-Og``, which halves its compile time against ``-O1`` and runs as fast.

Known issues
------------

Each failing test stays in the suite with ``expect_fail`` and a comment that gives its reason, so that it does not fail CI while the issue is open.

* ``test_two_tlps_per_cycle`` and ``test_two_tlps_per_cycle_ingress`` are expected failures at 1.55 and 1.57 TLPs a cycle against 2, measured at full size at e2f124a (``make TEST_SPLIT=top/sim/tb.test_traffic build/test/top/sim/tb.test_traffic/<test>.ok``). A plane reader fetches a granted TLP's descriptor from the bank of its tag's parity and its metadata from the bank of its push lane, one fetch a bank and cycle. With the ingress buffer full, credits return one at a time, most beats carry one TLP, and those take even tags and push lane 0, so the lane-0 banks hold the port back (performance report, One-cell writes).
* ``test_one_egress_one_tlp_per_cycle`` is an expected failure at 0.50 TLPs a cycle against 1 at 4 ports in pinned mode, where the stream crosses one plane. The sender waited for ingress credits in 1,503 of the 1,652 cycles of the run, and the sequencing unit bound the first 100 TLPs at 0.78 a cycle. Two such streams from two ports pinned to the two planes left the same egress at 1.00 TLPs a cycle together, so the reorder buffer and output queue carry the rate over two lists, and the limit of one stream lies ahead of the reorder buffer, in the plane or its ingress reader. The full-size run on the simulator gave the same figures, and 1.00 for two streams pinned to two planes.
* ``test_reseq_order.test_four_lists_two_a_cycle`` is an expected failure at 1.88 TLPs a cycle against 2, because two releases of a cycle must read different banks of the slot table and the release copy's queue fills now and then.
* ``test_plane.one_pair_reader_delay`` is an expected failure while an input holds two granted TLPs (``PLANE_GRANTS``). The ingress reader presents the first cell of a one-cell stream three cycles after its grant, so one pair carries at most half a TLP a cycle.
* The disable sweep of ``test_disable_every_offset`` is sized from the lookup latency at 4 ports (16 and 17 cycles after queueing). If that latency grows by more than about 6 cycles, plane-disable offsets 1 to 3 are no longer reached, which ``make coverage`` shows.
* The FetchAdd requests of ``test_vc1_credits_exhausted`` are never completed by the testbench's endpoints, which do not answer AtomicOps. The switch does not track completions, so the test needs none.
* The all-to-all runs with one plane disabled (``test_all_to_all_plane0_disabled`` to ``plane3_disabled``) are expected failures at 87.42%, 87.54%, 87.48% and 87.33% against 95%, measured at 2db08a9 (``make build/perf/top/tb.test_perf/<test>.ok``). A plane port carries about 0.74 cells a cycle of random 9-cell TLPs where 0.84 is needed, because a plane holds a connection for a whole TLP and the TLPs of several inputs meet on one output (performance report, All-to-all with one plane disabled).
* ``test_read_latency_p99`` is an expected failure at p99 425 cycles (p50 81) against 160, measured at e2f124a (``make build/perf/top/tb.test_perf/test_read_latency_p99.ok``). The tail is the queue of one (plane, ingress, egress) pair at the ingress, whose plane inputs are saturated (performance report, 64-byte reads).
* The idle 64-byte completion takes 44 and 46 cycles against 48 at full size, so two cycles of margin remain.
* The exit bound of 20,000 cycles is checked in every test but not proven (see the design specification, Exit bound). On the design before the last changes, the closest any top-level test came was 1,475 cycles of 21,168 allowed, a UR completion of a read discarded at a link fall in ``test_egress_link_down_in_reorder_buffer`` at 4 ports.
* ``test_copy_rate`` models the output queue instead of running ``ins_tx``. The 12-TLP rule is checked from the reorder buffer side only by the assertion ``a_tlps_kept`` of ``ins_tx`` at the top level.
* ``test_power.test_intx_upstream_link_flap`` checks the specification as written, in which the upstream port's collapsed wires are kept across an upstream link fall. A root port that forgets its virtual wires at its own link fall would see no Assert after the rise while the wire is asserted. The test shows that behaviour and does not judge it.
* At the top level the output queue's ``o_cell_ready`` is never low after the first cycle of a reset, and no reorder buffer write waits for a bank, so those paths are covered by the unit tests only (two waived cover points).
* The near-full reorder buffer tests depend on the placement rule (most free cells first, ties to the lower bank, counts two cycles old) to make writes wait. If the placement changes, ``test_writers_wait_near_full`` fails on its assertion that a write waited, which shows it.
* The round-robin claimant is covered by the reorder buffer's testbench only. The reservation accounting is proven only to depth 8 (see the proof table), and ``test_large_write_wait_bounded`` was not run on the design before it.
* At full size on the simulator with seed 1, the output unit's assertion ``a_tlps_kept`` failed on port 0 during ``test_fan_in_mixed_sizes``, because a queue could hold more TLPs than its 16 descriptors when the reorder buffer refilled its flight places against a room one cycle old. The output queue now has 20 descriptors a queue and counts 16 in its room. ``test_tx.flight_refill_after_room_seen`` reproduces the case in the unit bench, and ``test_fan_in_mixed_sizes`` passes at seeds 1 to 3 with the fix.
* The exit-bound checker cannot see the head of an output queue, so it counts a cycle as withheld when any TLP that may be at the head lacks its credits (Checkers, Exit bound). A large TLP that lacks data credits behind a head that has them therefore lengthens the allowance of every TLP of that egress, VC and class, and the check is looser than the bound there.
* The peer of ``test_core_reset_inter_switch_peer`` holds its backlog after the restart until the bridges are configured again, so its first TLPs after the reset do not enter at edge e + 5. ``test_release_every_role`` sends one there on an inter-switch port whose link stays up.
* ``test_traffic.test_core_reset_mid_traffic`` resets after a fixed 100 cycles and does not check that TLPs are inside the switch, unlike ``test_resets``.
* The statistics counters' wrap and saturation are checked only in the management unit's test.
* The output queue's DR-19 test was not run against a design with the fault, so it is not shown to catch it.
* On the simulator, a failed assertion in the design is printed to the log but does not fail the cocotb test. The run script therefore fails every run whose log shows one.
