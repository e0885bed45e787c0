Design specification
====================

Insular-PCIeSW moves TLPs between sixteen ports over four crossbar planes. A TLP enters through a port's receive interface, is checked and routed by ``ins_rx`` and stored whole in that port's ingress buffer (``ins_ibuf``). ``ins_seq`` numbers it in its stream and reserves space for it in the egress reorder buffer. ``ins_bal`` binds it to one plane (``ins_plane``), which carries it as 32-byte cells. The egress reorder buffer (``ins_reseq``) puts each stream back in order and hands the TLPs to ``ins_tx``, which gates them on link credits and packs them into 1024-bit beats. ``ins_cfg`` holds the sixteen virtual bridges and generates the switch's own TLPs, ``ins_cong`` watches queue depths and ``ins_mgmt`` is the APB register block.

.. code-block:: text

                 +--------+   +---------+   +-----------+          +-----------+   +--------+
   port RX ----->| ins_rx |-->| ins_ibuf|==>| ins_plane |=(cells)=>| ins_reseq |-->| ins_tx |-----> port TX
   (x16)         +--------+   +---------+   +-----------+ (x4)     +-----------+   +--------+
                   |   ^        |    ^                               ^   |             ^   ^
                   v   |        v    |         reservations          |   v             |   |
                 +--------+   +---------+ <--------------------------+ +----------+    |   |
                 | ins_cfg|   | ins_seq |                              | ins_cong |----+   |
                 +--------+   +---------+                              +----------+        |
                   |   ^        |  lookups                                  |              |
                   |   |      +---------+ <-------- plane flags ------------+              |
                   |   |      | ins_bal |                                                  |
                   |   |      +---------+                                                  |
   APB <------> ins_mgmt (registers, statistics, error log, events) --> ins_cfg (local TLPs)+

The ports, registers and externally visible behaviour are specified in the interface specification. The units are specified in the unit documents listed below.

Terms
-----

A *stream* is the traffic of one ingress port to one egress port in one virtual channel and one class (posted, non-posted or completion). An *ordering domain* is the traffic of one ingress, one egress and one VC. A *bucket* is the unit that the balancer maps to planes. A *cell* is 256 bits of TLP bytes.

=========================== ===================================================
Item                        Value
=========================== ===================================================
Ports, planes               16 and 4 (4 and 2 for layout and proofs)
Virtual channels            2
Port datapath               1024 bits, two segments of 512 bits
Cell                        256 bits (32 bytes), with metadata beside it
Largest TLP                 4-dword header, 256 bytes and digest, 9 cells
Ingress buffer              1024 cells per port in 8 banks
Reorder buffer              512 cells per egress in 8 banks, 16-cell floor per source, 256 cells shared
Output queue                512 cells per egress in 8 banks
Buckets                     256, a group of 256 / NUM_PORTS per ingress
Sequence numbers            12 bits per stream, wrapping
=========================== ===================================================

Data path
---------

Every TLP is stored whole before it moves on, so a malformed TLP never enters a queue. The ingress buffer keeps the cells of each TLP chained and hands a descriptor to ``ins_seq``, which keeps the virtual output queues, one per stream. Posted TLPs pass non-posted requests and completions there because each class has its own queue, its own reservation accounting and its own output queue.

``ins_seq`` numbers each TLP in its stream in arrival order and records, for a non-posted request or completion, the number of posted TLPs of its domain that arrived before it (its barrier). It asks the egress for space in the reorder buffer, in sequence order per stream. Once space is granted, the balancer binds the TLP to a plane and it waits in a ready FIFO of that plane and egress until the plane connects the two ports. A TLP never crosses more than one plane, but the TLPs of one stream may cross different planes and arrive out of order. The reorder buffer releases them in order again, letting through early only what the ordering rules allow (Relaxed Ordering, and ID-Based Ordering from another requester).

Space is held at every hop before a TLP moves there: link credits cover the ingress buffer, a reservation covers the reorder buffer (so a plane never stalls), and release checks room in the output queue. Posted space never depends on non-posted or completion traffic draining, and one VC's space never depends on the other's. Reservations are granted in sequence order, so the oldest unreleased TLP of a stream always holds its space and the reorder buffer cannot deadlock.

Units
-----

================= ============================================================
Unit              Document
================= ============================================================
``ins_rx``        ``doc/units/ins_rx.rst``
``ins_ibuf``      ``doc/units/ins_ibuf.rst``
``ins_cellbuf``   ``doc/units/ins_cellbuf.rst``
``ins_seq``       ``doc/units/ins_seq.rst``
``ins_bal``       ``doc/units/ins_bal.rst``
``ins_plane``     ``doc/units/ins_plane.rst``
``ins_reseq``     ``doc/units/ins_reseq.rst``
``ins_tx``        ``doc/units/ins_tx.rst``
``ins_cfg``       ``doc/units/ins_cfg.rst``
``ins_cong``      ``doc/units/ins_cong.rst``
``ins_mgmt``      ``doc/units/ins_mgmt.rst``
================= ============================================================

The reservation and release protocol was model-checked before its RTL was written. The models, what they leave out and what they found are described in ``doc/ordering_model.rst``.
