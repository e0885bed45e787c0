Congestion unit (ins_cong)
==========================

``ins_cong`` watches the queue depth of every egress port and VC and the
backlog of every plane toward every egress. From the backlog it raises the
plane flags that the balancer uses to steer adaptive traffic away from a busy
plane. From the depth it sends congestion notices, Type 1 vendor-defined
messages routed by ID to the requesters whose traffic fills the queue. It also
terminates the notices that peer switches send to this switch. There is one
instance.

Plane flags
-----------

Plane k is flagged congested toward egress e (``o_congested[k][e]``) from
the number of its inputs waiting for that output, ``i_waiting[k][e]``. The
flag is set when the count reaches ``i_cfg.flag_threshold``. It is cleared
when the count plus ``i_cfg.flag_hysteresis`` falls below the threshold, or
when the count is zero. A threshold of zero keeps every flag clear. The flag
is registered, so it follows ``i_waiting`` by one cycle.

Queue depth
-----------

The depth of egress e and VC v is ``i_reseq_depth[e][v] + i_tx_depth[e][v]``,
the cells held for it in the reorder buffer and in the output queue. Both
inputs are registered as they arrive, because the output queue adds its
counters on the way out, and their sum is registered again, so the queue state
follows the inputs two cycles later. A queue becomes
hot when its depth reaches ``i_cfg.cong_threshold``. It cools when the depth
plus ``i_cfg.cong_hysteresis`` falls below the threshold, or when the depth
is zero. A threshold of zero keeps every queue cool. Choose a hysteresis
smaller than the threshold; otherwise a queue cools only when it empties.

Notices
-------

The reorder buffer of each egress samples requests as they arrive
(``i_sample[e]``: source port, VC and requester ID). A sample whose requester
ID equals the ID of any of the switch's bridges (``i_bridge[p].id`` of any
port p) is dropped as it is registered. Such a request was made by the switch
itself, for example a Deassert_INTx sent at a link fall, and a notice to a
bridge would be routed back to the switch as a peer notice. A dropped sample
never becomes a candidate, takes no turn of the arbiter and never enters the
table of recent requesters. Every other sample becomes a notice
candidate when it arrives at a hot queue of its egress and VC, or at an
egress that a peer notice has marked congested (below). One candidate a cycle
is taken, round robin over the egress ports, and the others are dropped. The
candidate is sent unless one of these holds:

* Its requester ID was notified within the last ``i_cfg.notice_interval``
  cycles. The unit remembers the last eight requesters it notified.
* A notice was sent within the last ``i_cfg.notice_global_interval`` cycles.
* A notice is still waiting at the port the request came in on.

A zero interval switches that limit off. A notice that is sent waits at
``o_local_tlp[p]`` of the port p that the request came in on, until that
port's ``ins_tx`` takes it, and ``ins_tx`` sends it at its next TLP boundary
as a local posted TLP. The sample is registered, the chosen candidate is registered before the
rate checks, and the notice is registered at the port, so a notice is ready
three cycles after its sample reaches the unit when the queue is already hot,
and five cycles after the depth inputs cross the threshold when requests keep
arriving.

The first notice after a crossing leaves within 128 cycles when requests
for the queue arrive in every cycle from the crossing on, no notice is waiting
at their ingress port, their requester was not notified within the requester
interval, and the global interval is at most 100 cycles. The unit itself
takes four of those cycles, and the rest is what remains of the global
interval and the wait in ``ins_tx`` for a TLP boundary. A candidate that is
held back by a limit is dropped, not queued, so with the global interval
running the first notice goes to the first request that arrives after it has
expired.

A notice is a 4-dword message without data (``dwords`` = 4):

===== ======= ===================================================================
Dword Bits    Field
===== ======= ===================================================================
0     31:29   Fmt 001 (4-dword header, no data)
0     28:24   Type 10010 (message routed by ID)
0     23:0    TC 0, no attributes, Length 0
1     31:16   Requester ID: ``i_bridge[p].id`` of the bridge of port p that sends it
1     15:8    Tag, 00h
1     7:0     Message code 7Fh (Vendor_Defined Type 1)
2     31:16   Destination ID: the requester ID of the sampled request
2     15:0    Vendor ID: ``i_cfg.notice_vendor_id``
3     31:28   Notice format, 1h
3     27:24   Egress port whose queue is congested
3     23      VC of that queue
3     22:16   Level: the depth of that queue when the sample was taken, in steps
              of eight cells, 127 for 1,016 cells or more
3     15:0    Hold time in cycles: ``i_cfg.notice_interval``
===== ======= ===================================================================

The bridge IDs come from ``ins_cfg``. The upstream bridge's ID is its
captured bus and device number with function 0, and downstream bridge d is
(secondary bus of the upstream bridge, d, 0). The IDs are compared with each
sample in the cycle it is registered, and the requester ID of a notice is
read when ``ins_tx`` takes it.

A requester that receives a notice should slow its traffic toward the
reported egress for the hold time. A Type 1 message is silently discarded by
a receiver that does not know the vendor ID.

Peer notices
------------

``ins_cfg`` passes every Type 1 vendor-defined message that the switch
consumes to ``i_notice`` with the port it came in on and its first cell. These
are the messages routed by ID to one of the switch's bridges and the messages
with local routing. The unit terminates a message as a peer notice when all of
these hold:

* It is a 4-dword message without data (Fmt 001), routed by ID, or with local
  routing on a port whose active role is inter-switch.
* Its vendor ID equals ``i_cfg.notice_vendor_id`` and its format is 1h.

A terminated notice raises ``o_notice_event[p]`` in the next cycle, and port
p counts as congested for the hold time in its dword 3. Requests sampled at
egress p then become notice candidates as if the queue were hot, so that
their requesters are told in turn. A newer notice from the same port restarts
the hold time. ``ins_mgmt`` counts the events per port and latches dword 3 of
the notice on the event, so the management port shows the count and the last
notice of every port. Every other message on ``i_notice`` is dropped without
an event or a count, in particular a notice with local routing on a port that
is not inter-switch.

Ports
-----

======================== ===== ==================================================
Port                     Dir   Description
======================== ===== ==================================================
``i_cfg``                in    Thresholds, hysteresis, intervals, vendor ID, active roles
``i_bridge[p].id``       in    ID of the bridge of port p, sent and matched
``i_reseq_depth[e][v]``  in    Cells held in the reorder buffer
``i_tx_depth[e][v]``     in    Cells held in the output queue
``i_sample[e]``          in    Request sampled at egress e
``i_waiting[k][e]``      in    Inputs of plane k waiting for output e
``o_congested[k]``       out   Plane k flags, one bit per egress
``o_local_tlp[p]``       out   Notice to send on port p, valid/ready
``i_local_tlp_ready[p]`` in    Port p's ``ins_tx`` takes the notice
``i_notice``             in    Peer notice terminated by the switch
``o_notice_event[p]``    out   A peer notice arrived on port p
======================== ===== ==================================================

Assertions
----------

===================== ==================================================
Label                 Property
===================== ==================================================
a_choice_is_candidate The arbiter only chooses a candidate sample
a_notice_held         A waiting notice stays valid until it is taken
===================== ==================================================

Verification
------------

The unit test is in ``dv/units/cong``. A cycle model of the registers
described here predicts every flag, every notice and every event, and the test
compares them in every cycle. ``make test`` runs it on the simulator and on
Verilator at seed 1. The test draws the port roles and bridge IDs at random,
so every notice checks its requester ID against the bridge of its port, and
every notice seen at a port is checked to be addressed to no bridge.

============================= =====================================================
Test                          What it covers
============================= =====================================================
``thresholds_and_hysteresis`` Depths and backlogs wander across their thresholds,
                              random samples and backpressure, a reset in
                              mid-traffic, then zero hysteresis
``threshold_zero_disables``   Zero thresholds with full queues and backlogs
``rate_limits``               A 40-cycle requester interval and a 6-cycle global
                              interval over twelve requesters
``crossing_to_notice``        Cycles from a threshold crossing to a ready notice
``peer_notice``               A peer notice, and one with a foreign vendor ID
``peer_routing``              ID-routed notice on a downstream port and local notice
                              on an inter-switch port terminated, and local notices
                              on downstream and upstream ports, a foreign vendor ID
                              and routing to the root dropped without event or
                              notices in turn
``notice_contents``           Requester ID, destination, level at four depths
                              (saturating at 127) and hold of sent notices
``own_requests_not_sampled``  Bridge IDs from the identity rule. Requests from
                              bridge 1 to a hot queue, every bridge ID on eight
                              hot egresses beside an outside requester under a
                              20-cycle global interval (its notice is ready in 3
                              cycles), eight bridge IDs between two requests of
                              one requester within its interval, a bridge ID at
                              a port marked by a peer notice, and a change of the
                              secondary bus
============================= =====================================================

Limitations
-----------

* Samples beyond one a cycle are dropped, and so is a notice for a port whose
  previous notice is still waiting.
* The reorder buffer samples one request a cycle per egress, and a request
  made by the switch can take that sample. Another request that arrives for
  the same egress in that cycle is then not sampled.
