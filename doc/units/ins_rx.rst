Receive unit (ins_rx)
=====================

Each port has one receive unit. It takes the controller's 1024-bit beats, checks every TLP, decodes its route, writes its cells into the port's ingress buffer as they arrive and hands over a descriptor once the whole TLP is in (store and forward). It also keeps the port's receive flow-control credits and counts traffic for the profiler and the statistics.

Pipeline
--------

A beat passes through four stages. You can rely on the cycle counts below, counted from the cycle in which the beat is on ``i_rx_*``.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Cycle
     - Work
   * - t
     - Beat presented. It is registered only while ``i_link_up`` is high.
   * - t+1
     - Framing of both segments, one header lane per segment, credit check and charge, first routing stage (window and bus-range compares).
   * - t+2
     - Second routing stage (egress choice, action, error), Type 1 to Type 0 rewrite and cell packing.
   * - t+3
     - Cells on ``o_cell``. Final action, end checks and descriptors queued.
   * - t+4
     - Descriptors on ``o_desc``, at the earliest.

The unit copies the settings it routes by (port roles, upstream port, TC-to-VC map, Max_Payload_Size, the enables and ``i_ports_up``) into registers every cycle, so a change takes effect one cycle later than the bridge windows, bus numbers and bridge IDs, which are used directly. These copies are not reset, and a TLP in the first cycle after reset is routed with the real settings.

The copy of ``i_ports_up`` is taken in every cycle, whatever traffic is passing, so a link change reaches routing within one cycle. A change of ``i_ports_up`` in cycle c is used by every routing decision made from cycle c+1 on, and every TLP whose header beat is presented in cycle c or later is routed with it, broadcasts included. A broadcast takes its destination mask from the link states of the cycle in which its end is resolved (t+3 of its last beat), the same states that decide whether it is dropped. A broadcast that waits a cycle in the third place of the descriptor queue takes the copy of that cycle, which is kept for one more cycle.

Two TLPs can start and two can end in one beat. Both header lanes are complete, so two TLPs a cycle are decoded and delivered at any mix of sizes.

Cells
-----

Within a valid beat, a segment without a start that follows a TLP that has not ended belongs to that TLP, whether or not the link partner meant it to. A TLP's cells are written in order on ``o_cell``, packed from lane 0. The first cell carries ``first``, the cell at the TLP's end or cut point carries ``last``. A TLP that is still open at the end of a beat keeps its newest cell back until the next valid beat shows whether the TLP goes on. The held cell is then written with the next beat's cells, with ``last`` set when the TLP turned out to have no end. Because of this a beat can bring five cells and three TLP ends. At most four cells and two ``last`` cells leave in one cycle, oldest first, and the rest waits in a two-cell carry register. A waiting cell always leaves in the next cycle, unless it is the held cell. Two carry cells are enough in every case that the testbench produced, and an assertion checks the bound.

A descriptor is never presented before its TLP's ``last`` cell and at most two cycles after it. A TLP's end is resolved in the cycle its last cell is packed (t+3), the descriptor leaves the queue one or two cycles later, and the last cell leaves at t+3 or, from the carry register, at t+4. Descriptors leave in the order of the TLPs' first cells, at most two a cycle. One beat can end three TLPs (an open TLP that lost its end, plus two short ones), so descriptors pass through a queue of three places. Both of its first two places are presented in every cycle and leave in that cycle. Any k cycles in a row end at most 2k + 1 TLPs, because every end but one needs a start, so three places are enough, and an assertion checks it.

Checks
------

The header lane decodes dword 0 to 3 of the TLP's first segment. The checks below are applied, and the first that fails decides the error.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Check
     - Failing TLP
   * - Fmt and Type form a request, completion or message of the base specification
     - Malformed. A TLP prefix (Fmt 100b) and the reserved Fmt values also fail here.
   * - Configuration and I/O requests have Length 1
     - Malformed.
   * - Payload of a TLP with data is at most Max_Payload_Size
     - Malformed. Length 0 means 1024 dwords and always fails.
   * - INTx messages arrive on a downstream port
     - Malformed.
   * - The TLP fits the credits still available to the link partner
     - Receiver overflow.
   * - Dwords received equal header, payload and digest (TD) dwords
     - Malformed.
   * - The TLP ends within its cell allowance
     - Malformed (overlong, cut).
   * - The TLP ends before the next start of TLP or before the link goes down
     - Malformed (missing end, cut).

Max_Payload_Size comes from ``i_bridge[i_port_id].mps``. Code 000b means 128 bytes, and every other code is taken as 256 bytes, the largest payload the switch supports. The digest is counted but its ECRC is not checked.

Every TLP has a cell allowance. It is one cell for a TLP that fails a header check (the first four rows) or overflows its credits. Otherwise it is the cells that its data credits can fill with a 4-dword header and a digest, ``(d + 1) / 2 + 1`` for d data credits (integer division), and never more than 9. A TLP that reaches its allowance without ending is cut there. Its cell at the allowance carries ``last``, the descriptor is issued, and the rest of the TLP is discarded up to its end or the next start. A TLP that loses its end is cut at the cell written last, which is found when the next TLP starts or the link goes down. A well-formed TLP ends at or before its allowance, so a cut is always an error.

A TLP that fails a check gets ``ACT_DROP`` and one entry on ``o_err``. The unit returns its credits itself in the cycle its descriptor is presented.

Routing
-------

The first routing stage compares the TLP's address against every bridge's memory window (address bits 31:20, only for addresses below 4 GB) and prefetchable window (bits 63:20), and its target bus against every bridge's secondary and subordinate bus numbers. The second stage applies the rules below. The upstream port is ``i_cfg.upstream_port``, and the own port is ``i_port_id``. An inter-switch port routes as a downstream port. Where several downstream bridges match, the lowest port number wins.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - TLP
     - Route
   * - Memory request (read, write, locked read, AtomicOp) on the upstream port
     - Outside the upstream bridge's windows: no route. Inside a downstream bridge's window: that port. Else no route.
   * - Memory request on a downstream port
     - Inside the own bridge's windows: no route. Inside another downstream bridge's window: that port. Inside the upstream bridge's windows: no route. Else the upstream port.
   * - Completion, ID-routed message
     - Target on the upstream bridge (bus ``pri_bus``, device 0, function 0) or on a downstream bridge (bus ``sec_bus`` of the upstream bridge, device d of a downstream port d, function 0): ``ACT_LOCAL``. Other targets on that secondary bus: no route. Target bus in a downstream bridge's range: that port, or no route if it is the own port. From a downstream port, a target bus outside the upstream bridge's range goes to the upstream port. Anything else has no route.
   * - Type 0 configuration request on the upstream port
     - ``ACT_LOCAL``.
   * - Type 1 configuration request on the upstream port
     - Bus equal to the upstream bridge's secondary bus: ``ACT_LOCAL`` for device d of a downstream port d, otherwise ``ACT_UR``. Bus outside the upstream bridge's range: ``ACT_UR``. Bus equal to a downstream bridge's secondary bus: rewritten to Type 0 and forwarded to that port. Bus inside a downstream bridge's range: forwarded unchanged. Otherwise ``ACT_UR``.
   * - Configuration request on a downstream port, I/O request
     - ``ACT_UR``.
   * - Message routed to the root complex or gathered to it (PME_TO_Ack)
     - The upstream port, class posted, unchanged. No route on the upstream port.
   * - Address-routed message
     - As a memory request, without the enable checks.
   * - Broadcast from the root complex
     - On the upstream port, ``ACT_BCAST`` to every other port whose link is up, or a silent ``ACT_DROP`` when no such port exists. The link state is read again at the TLP's end, and a broadcast whose targets have all gone down by then is dropped silently too. No route on a downstream port.
   * - INTx message from a downstream port
     - ``ACT_FWD`` to the upstream port, class posted, unchanged.
   * - Type 1 vendor-defined message with local routing
     - ``ACT_LOCAL`` on an inter-switch port, else a silent ``ACT_DROP``.
   * - Other local and reserved-routing messages
     - ``ACT_LOCAL``.

A forward to the own port or to a port whose link is down (``i_ports_up``) counts as no route. A memory request is forwarded only when the bridge on each side allows it. On the ingress side that is the upstream bridge's Memory Space Enable for a request from the upstream port and the own bridge's Bus Master Enable otherwise. On the egress side it is the upstream bridge's Bus Master Enable toward the upstream port and the target bridge's Memory Space Enable otherwise. A disabled forward counts as no route.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - No route for
     - Action
     - Error
   * - Non-posted request
     - ``ACT_UR``
     - ``ERR_UR``
   * - Posted request
     - ``ACT_DROP``
     - ``ERR_UR``
   * - Completion
     - ``ACT_DROP``
     - ``ERR_UNEXP_CPL``

A poisoned TLP (EP set) that is forwarded, broadcast or consumed keeps its action and is reported with ``ERR_POISONED``. A TLP has at most one error. The order is malformed, overflow, then the routing error, then poisoned.

Descriptor fields
-----------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Value
   * - ``egress``
     - The target port for ``ACT_FWD``, the own port otherwise.
   * - ``dest_mask``
     - The broadcast targets for ``ACT_BCAST``, zero otherwise.
   * - ``vc``
     - ``i_cfg.tc_vc[TC]``.
   * - ``cls``
     - Completion types are CPL. Memory writes and messages are P. Everything else is NP, also a malformed TLP whose type is unknown.
   * - ``rid``
     - Header bits 63:48 (requester ID, or the completer ID of a completion).
   * - ``bucket``
     - ``i_port_id * G + h`` as below, computed with ``egress``.
   * - ``ncells``, ``dwords``
     - Cells written, dwords received. For a cut TLP ``dwords`` is eight times ``ncells``.
   * - ``data_credits``
     - Data credits charged, ``(Length + 3) / 4`` for a TLP with data. Only dropped TLPs can exceed 31, and those show the value modulo 32.

With G = 256 / NUM_PORTS and base = (egress - i_port_id - 1) mod NUM_PORTS, h is base when IDO is clear and (base + rid_hash(rid)) mod G when it is set. Broadcast, local, UR and dropped TLPs use egress equal to the own port, so their bucket is one that no forwarded stream uses. NUM_PORTS must be a power of two.

``o_err`` carries the error kind and header bits 127:0 (dword 0 in bits 31:0, in cell layout) with the descriptor. ``o_prof`` carries the bucket and the TLP's bytes (4 times ``dwords``) for every ``ACT_FWD`` descriptor. ``o_stat`` counts per cycle the descriptors presented (``tlps``), their ``dwords`` and the ones with ``ACT_DROP`` (``drops``), leaving out the Deassert_INTx messages of a link fall.

Flow-control credits
--------------------

Credit budgets
~~~~~~~~~~~~~~

The receive unit covers all 764 cells that the ingress buffer allows (Ingress buffer specification, Credit budget for ins_rx). The rest of the buffer is its bank-placement margin and the slack for dropped TLPs whose credits return before their cells are freed. Of the 764 cells, 22 are kept for the header cells of TLPs that overflow their credits. Such a cell is covered by no credit. Its descriptor follows within 2 cycles and the buffer frees it at most 2 cycles later, and at most two TLPs start per cycle, so no more than 10 of these cells exist at once. The reserve of 22 would also cover a descriptor delay of eight cycles. The other 742 cells are split into fixed budgets per VC and class.

Each budget is translated into header credits H and data credits D such that any set of TLPs within the credits fits in the budget's cells. A TLP with d data credits fills at most ``ceil(d/2) + 1`` cells, so the condition is ``H + min(D, floor((D + H) / 2)) <= cells``.

.. list-table::
   :header-rows: 1
   :widths: 15 15 20 25 25

   * - VC
     - Class
     - Cells
     - Header credits
     - Data credits
   * - 0
     - P
     - 280
     - 80
     - 320
   * - 0
     - NP
     - 80
     - 64
     - 16
   * - 0
     - CPL
     - 188
     - 64
     - 184
   * - 1
     - P
     - 152
     - 16
     - 256
   * - 1
     - NP
     - 14
     - 10
     - 4
   * - 1
     - CPL
     - 28
     - 8
     - 32

Each posted class holds at least 4 KB of payload, which is what line rate (78.75 bytes a cycle) brings in over the 50 cycles that a TLP spends in the buffer, 16 TLPs of 256 bytes. VC 1 has the 16 headers that those TLPs need. VC 0 posted headers are sized for short writes at two TLPs a cycle, the rate at which the ingress enqueues and binds them. With the switch otherwise idle, a posted header credit returns about 28 cycles after its TLP is charged (48 credits carried 1.72 one-cell writes a cycle in ``test_two_tlps_per_cycle_ingress``), so two TLPs a cycle need 56 credits. The 80 credits cover a credit round trip of 40 cycles at that rate. The non-posted budget of VC 0 holds 64 reads, which covers 64-byte reads at 1.3 TLPs a cycle for 49 cycles. The completion budget of VC 0 holds 64 completions, and its data credits hold 46 completions of 64 bytes at once (2,944 bytes). The header credits of all six types add up to 242.

The ingress buffer's pending queue and local queues hold only TLPs that were charged a header credit and the four Deassert_INTx messages of a link fall, at most 246 at once, within their bound of 256. TLPs that overflow their credits are dropped at their end and never reach those queues. The ingress tag space is sized from the same total (Ingress buffer specification, Enqueue and tags).

A posted TLP never waits for NP or CPL space and one VC never waits for the other, because the budgets do not overlap.

Counting
~~~~~~~~

For every VC and credit type the unit keeps two counters, the credits allocated A (the value on ``o_rx_fc_*``, 8 bits for headers and 12 bits for data) and the credits received R. Both wrap. The credits free are A - R, taken as a signed number of the counter's width.

* After core reset A equals the budget's credits and R is 0. These values are on the outputs from the first cycle after reset.
* Every TLP is charged when its header is decoded, one header credit and its data credits, to the type of its class. R grows by the charge.
* A TLP overflows when its charge is more than the credits free in the cycle it is decoded, counting the charge of a TLP that started earlier in the same beat. An overflowing TLP is still charged.
* Every charge is returned to A exactly once. ``i_credit_ret`` returns forwarded, broadcast, local and UR TLPs when ``ins_ibuf`` frees them. The unit returns dropped TLPs itself when it presents their descriptors. A return reaches A one cycle after it is presented.

Link down and up
~~~~~~~~~~~~~~~~

The credit state restarts when ``i_link_up`` falls, not when it rises. In the first cycle with ``i_link_up`` low after it was high, A is set to the credits free (A - R, including that cycle's charges and returns) and R to 0. On a port that is not the upstream port, 4 posted header credits of the VC that TC 0 maps to are charged in the same cycle for the Deassert_INTx messages below. TLPs that were received before the fall stay in the buffer, and their returns keep adding to A.

``o_fc_hold`` rises in the cycle after the fall. It stays high until every credit type has at least its minimum free: 1 header credit, and for data credits the port's Max_Payload_Size divided by 16 for P and CPL (8 or 16) and 1 for NP. On a port that is not the upstream port it also stays high for at least the three cycles after the fall in which the Deassert_INTx messages are made. When ``o_fc_hold`` falls, the values on ``o_rx_fc_*`` are frozen and do not change until ``i_link_up`` is high again. The controller can take them for InitFC at any point in that time, and none of them is 0. From the cycle after ``i_link_up`` rises the outputs follow A again, which by then has grown by the returns that arrived meanwhile. While ``o_fc_hold`` is high the outputs follow A, from the cycle after the fall on, but the controller must not use them, and it must not raise the link.

While the values are frozen, returns are subtracted from R instead of added to A, so A - R stays the credits free. When the link rises, A takes them in and R returns to 0.

Beats presented while ``i_link_up`` is low are ignored. A TLP that is open when the link falls is cut as a missing end.

Deassert_INTx on link down
--------------------------

When the link of a port that is not the upstream port falls, the unit makes one Deassert_INTx message for each pin, INTA to INTD in that order, and hands them to the ingress buffer behind the last TLP that the port received. If a TLP was open at the fall, it is cut in the cycle after the fall, and the messages follow in the next two cycles as two beats of two messages. They take the path of any INTx message from the port, so they stay behind every earlier posted TLP of the port to the upstream port, also an Assert_INTx that is still waiting in the ingress buffer. The upstream ``ins_tx`` drops those that do not change its collapsed wire.

The messages are made after the beat input, so the rule that beats are ignored while the link is down does not touch them, and they are not discarded. They are made only when the fall is seen outside the core reset. The link state register is cleared by the reset, so a link that goes down during the reset, or is down when it ends, makes none.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Value
   * - Fmt, Type
     - 001b, 10100b (4-dword header, no data, local routing)
   * - TC, attributes, TD, EP, Length
     - 0
   * - Requester ID
     - ``i_bridge[i_port_id].id``, the ID of the port's own bridge as ``ins_cfg`` gives it
   * - Tag
     - 0
   * - Message Code
     - 0x24, 0x25, 0x26 and 0x27 (Deassert_INTA to Deassert_INTD)
   * - Header dwords 2 and 3, rest of the cell
     - 0

Each message is one cell and one descriptor. It is routed like an INTx message from the port, so it gets ``ACT_FWD`` to the upstream port in the VC that TC 0 maps to. When the upstream port's link is down it gets ``ACT_DROP``, and no error is reported, because the port sent nothing wrong. Its credits were charged at the fall, so the overflow check does not apply to it, and its credit returns to A like that of any TLP. It is counted in ``o_prof`` when forwarded, but not in ``o_stat``.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Port
     - Dir
     - Description
   * - ``i_rx_valid``, ``i_rx_data``, ``i_rx_sop``, ``i_rx_eop``, ``i_rx_eop_dw``
     - in
     - Receive beat from the controller.
   * - ``i_link_up``
     - in
     - DL_Up of the port's link.
   * - ``o_rx_fc_ph`` to ``o_rx_fc_cpld``
     - out
     - Credits allocated per VC, registered.
   * - ``o_fc_hold``
     - out
     - Credit restart in progress, flow-control initialization must wait.
   * - ``i_bridge``, ``i_cfg``, ``i_ports_up``
     - in
     - Bridge windows, bus numbers, enables and IDs, roles and TC-to-VC map, link state of every port.
   * - ``o_cell``
     - out
     - Cells to the ingress buffer, registered.
   * - ``o_desc``
     - out
     - Descriptors to the ingress buffer, registered.
   * - ``i_credit_ret``
     - in
     - Credits freed by the ingress buffer.
   * - ``o_prof``, ``o_err``, ``o_stat``
     - out
     - Profiler samples, errors and statistics, registered, in the cycle of their descriptors.
   * - ``o_pme_turn_off``
     - out
     - High for one cycle with the descriptor of a PME_Turn_Off broadcast (``ACT_BCAST``, message code 0x19), registered.
   * - ``o_pme_turn_off_mask``
     - out
     - Destination mask of that broadcast, bit p for port p, registered. Valid only with ``o_pme_turn_off``.

The switch takes ``o_pme_turn_off`` and ``o_pme_turn_off_mask`` from the upstream port's unit and hands them to every ``ins_tx``, where the upstream one opens a PME_TO_Ack round with them. Only the upstream port routes a broadcast from the root, so the outputs of the other units stay low. If both descriptors of a cycle are PME_Turn_Off broadcasts, one pulse is given with the union of their masks. A PME_Turn_Off that is dropped, because it is malformed or no downstream link is up, raises no pulse.

Reset
-----

``i_rst_n`` clears the framing state, the pipeline valid bits, the carry register, the descriptor queue, the Deassert_INTx counter and the credit counters. Beats presented while it is low are ignored, nothing is presented on ``o_cell`` or ``o_desc``, and a beat presented in the first cycle after it rises is taken.

Size and timing
---------------

Synthesized alone at 16 ports for the slow corner (``make synth-unit UNIT=ins_rx``), the unit holds 5,099 flop bits in 21,914 cells and meets the 2.5 ns clock with 168.8 ps of setup slack before layout. That is over the architecture's budget of 4,500 flop bits for the unit. The 16 bits of the link-state copy of the cycle before were added for the broadcast masks, and 17 bits for the PME_Turn_Off report, whose mask register has 235.3 ps of slack. The tightest paths run from the header bits of the beat register through the header lanes into the framing state (``s1_ctl_r``). Most of the flops are the beat register and the beat copy of the first routing stage (2,048 bits), the four output cells and the two carry cells (1,556 bits), the descriptor queue (3 x 150 bits) and the open TLP's route and header (140 bits).

The queue keeps only what the header does not hold. The class, VC, cell count, data credits and broadcast mask of the two descriptors to be presented are decoded from the next queue state into output registers, together with the valid bits of ``o_desc``, ``o_err`` and ``o_prof`` and the sums of ``o_stat``. These registers take 73 flop bits after synthesis, and every bit of ``o_desc``, ``o_err``, ``o_prof`` and ``o_stat`` comes from a flop, apart from the port number in the bucket. In a synthesis run of this version with extra reports on the output ports, the latest of these outputs that starts at a flop arrived 0.21 ns after the clock edge (an ``o_prof`` bucket bit, through an inverter and a buffer), the latest ``o_desc`` bit 0.17 ns and ``o_cell`` 0.10 ns. The port number comes from ``i_port_id``, which is a tie-off in the switch, through a buffer. The whole switch has not been timed with this version.

Limitations
-----------

* The ECRC of a digest is forwarded but not checked, and the operand length of an AtomicOp is checked only against Max_Payload_Size.
* A TLP with a prefix is charged as its first dword decodes, one header credit of the type its Type field names and no data credit. The switch never advertises prefix support, so only a faulty link partner sends one, and its credit counts can then drift.
* Function numbers of configuration requests to a bridge are not checked here. The bridges answer a function other than 0 with UR.
* The bound of two carry cells is checked by an assertion in every test, but it has not been proved on the RTL. The same holds for the three places of the descriptor queue.
* A TLP routed before a link change reaches the egress as routed. A TLP forwarded to a port whose link then goes down is discarded at that egress, and a broadcast resolved before a link comes up does not reach that port.
* Every link fall of a port that is not the upstream port makes four Deassert_INTx messages, also when the port never asserted a pin. They cost four cells of the ingress buffer and four crossings of a plane, and the upstream ``ins_tx`` drops them.

Verification
------------

The unit has its own testbench (``dv/units/rx``). A harness flattens the ports, and a Python model written from this specification predicts every cell, descriptor, error, profiler sample, statistic and credit output. A link-partner model sends TLPs under the credits it sees on ``o_rx_fc_*``, two starts per beat where it can, with optional idle beats and idle segments. A buffer model returns credits in random order or in order. The credit outputs and ``o_fc_hold`` are compared with the model in every cycle.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it covers
   * - ``routing_upstream``
     - Every routing row for a TLP on the upstream port, disabled memory space, a target link down, a broadcast with no downstream link up, the Type 1 to Type 0 rewrite, and a payload that looks like a Type 1 header at a segment start.
   * - ``routing_downstream``
     - Every routing row for a TLP on a downstream port, the inter-switch role, Bus Master Enable cleared and the upstream link down.
   * - ``routing_upstream_port5``
     - The upstream role on a port other than 0, seen from both sides.
   * - ``malformed``
     - Fmt and Type, prefixes, Length of configuration and I/O requests, Max_Payload_Size at 128 and 256 bytes, Length 0, short and long TLPs, TD with and without a digest.
   * - ``cut_and_missing_end``
     - Overlong TLPs cut at 1, 2 and 9 cells, lost ends found in either segment, three ends and five cells in one beat, three ends in three cells, and a TLP cut by the link going down. The monitor checks that no cycle carries more than two ``last`` cells.
   * - ``back_to_back_random``
     - 600 random TLPs, dense and with gaps, with malformed, unended and overlong ones mixed in, and slow credit returns.
   * - ``receiver_overflow``
     - 4 posted writes past the VC 0 posted data credits and 22 reads past the VC 1 non-posted header credits, then recovery.
   * - ``link_fall_and_rise``
     - The hold with no credit free, the hold lasting until exactly the minimum is free at 128 and 256 bytes Max_Payload_Size, the frozen advertisement, a TLP in the first cycle after the link rises, and flaps with TLPs in flight.
   * - ``reset_mid_traffic``
     - Three core resets under random traffic, each followed by a TLP in the first cycle after reset.
   * - ``link_down_deasserts``
     - On a downstream port, an Assert_INTx held in the buffer behind a write, then a TLP cut by the link and the four Deassert_INTx after it in pin order. The same with every posted header credit in use at the fall, the messages forwarded and the hold lasting until their credits return. The same with the upstream link down, the messages dropped without an error. A link that falls inside a core reset, with no messages after it.
   * - ``upstream_link_down``
     - A fall of the upstream port's own link makes no messages.
   * - ``link_change_in_broadcasts``
     - 600 one-cell broadcasts from the root back to back while the links of ports 5, 9 and 2 fall and rise six times, 18 cycles apart. The model takes each change in the cycle after it is presented, and every destination mask must match it. The version that held the link states during broadcasts fails this test.
   * - ``pme_turn_off_report``
     - PME_Turn_Off broadcasts under three sets of downstream links, another broadcast message, two PME_Turn_Off messages back to back (given as one pulse), one with a stray dword and one with no downstream link up, which raise no pulse.

``routing_upstream`` also measures a 64-byte completion through the idle unit. Its first cell is on ``o_cell`` 3 cycles after its beat and its descriptor 4 cycles after it.

Every link fall of a downstream port in these tests expects the four messages, and the credit model charges them. In every cycle of every test, ``o_pme_turn_off`` must be high exactly when a presented descriptor is a forwarded PME_Turn_Off, and ``o_pme_turn_off_mask`` must then equal the union of the model's masks.

All thirteen tests pass at 16 ports on the simulator with seeds 1 to 5 and on Verilator with seed 1. At seed 1 on the simulator a descriptor followed its last cell by at most one cycle in every test. The runs on seeds 6 to 12 and the hand run at 4 ports that earlier versions of this unit passed have not been repeated for the current design. At 4 ports the unit is linted.
