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
the cells held for it in the reorder buffer and in the output queue. It is
registered, and the queue state follows it one cycle later. A queue becomes
hot when its depth reaches ``i_cfg.cong_threshold``. It cools when the depth
plus ``i_cfg.cong_hysteresis`` falls below the threshold, or when the depth
is zero. A threshold of zero keeps every queue cool. Choose a hysteresis
smaller than the threshold; otherwise a queue cools only when it empties.

Notices
-------

The reorder buffer of each egress samples requests as they arrive
(``i_sample[e]``: source port, VC and requester ID). A sample becomes a notice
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
and four cycles after the depth inputs cross the threshold when requests keep
arriving.

A notice is a 4-dword message without data (``dwords`` = 4):

===== ======= ===================================================================
Dword Bits    Field
===== ======= ===================================================================
0     31:29   Fmt 001 (4-dword header, no data)
0     28:24   Type 10010 (message routed by ID)
0     23:0    TC 0, no attributes, Length 0
1     31:16   Requester ID, 0000h (see limitations)
1     15:8    Tag, 00h
1     7:0     Message code 7Fh (Vendor_Defined Type 1)
2     31:16   Destination ID: the requester ID of the sampled request
2     15:0    Vendor ID: ``i_cfg.notice_vendor_id``
3     31:24   Notice format, 01h
3     23:20   Egress port whose queue is congested
3     19      VC of that queue
3     18:16   Zero
3     15:0    Hold time in cycles: ``i_cfg.notice_interval``
===== ======= ===================================================================

A requester that receives a notice should slow its traffic toward the
reported egress for the hold time. A Type 1 message is silently discarded by
a receiver that does not know the vendor ID.

Peer notices
------------

``ins_cfg`` passes every Type 1 vendor-defined message that is addressed to
the switch to ``i_notice`` with the port it came in on and its first cell. A
notice of this format (vendor ID equal to ``i_cfg.notice_vendor_id`` and
format 01h) raises ``o_notice_event[p]`` for one cycle, and port p counts as
congested for the hold time in its dword 3. Requests sampled at egress p then
become notice candidates as if the queue were hot, so that their requesters
are told in turn. A newer notice from the same port restarts the hold time.
Other messages on ``i_notice`` are ignored.

Ports
-----

======================== ===== ==================================================
Port                     Dir   Description
======================== ===== ==================================================
``i_cfg``                in    Thresholds, hysteresis, intervals and vendor ID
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
Verilator at seed 1, and all five tests pass on both.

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
============================= =====================================================

Limitations
-----------

* The Requester ID of a notice is zero, because the unit does not see the bus
  number of the bridge that the notice leaves by.
* Peer notices are not counted and their payload is not latched here. The
  register block sees only ``o_notice_event``.
* Samples beyond one a cycle are dropped, and so is a notice for a port whose
  previous notice is still waiting.
