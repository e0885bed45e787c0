ins_seq
=======

``ins_seq`` is the ingress sequencing unit, one per port. It holds the
virtual output queues of its port, numbers every TLP in its stream, reserves
reorder-buffer space at the egress in sequence order, and binds each reserved
TLP to a plane before handing it to the ready FIFOs of ``ins_ibuf``. A stream
is (egress, VC, class) of this ingress, and a domain is (egress, VC).

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``i_clk``, ``i_rst_n``
     - in
     - logic
     - Clock and synchronous active-low reset
   * - ``i_port_id``
     - in
     - ``logic [PORT_W-1:0]``
     - Own port number, put in ``meta.src``
   * - ``i_enq[2]``
     - in
     - ``voq_desc_t``
     - TLPs to queue, lane 0 first, accepted without backpressure
   * - ``o_resv_req[NUM_PORTS]``
     - out
     - ``resv_req_t``
     - Reservation request to each egress, at most one a cycle each
   * - ``i_resv_rsp[NUM_PORTS]``
     - in
     - ``resv_rsp_t``
     - Answer from each egress, ``RESV_LATENCY`` (3) cycles after the request
   * - ``o_bal_req[2]``
     - out
     - ``bal_req_t``
     - Plane lookups, lane 0 first
   * - ``i_bal_rsp[2]``
     - in
     - ``bal_rsp_t``
     - Lookup answers, ``BAL_LATENCY`` (2) cycles after the lookup
   * - ``o_ready[2]``
     - out
     - ``ready_push_t``
     - Bound TLPs for the ready FIFOs, complete metadata
   * - ``o_bind_pending[NUM_PLANES]``
     - out
     - logic
     - A lookup answer naming the plane is held and not yet pushed, including
       the cycle of the push

Queues and numbering
--------------------

Every enqueued TLP is appended to the linked list of its stream. The list
holds the TLPs that have not been granted yet, in arrival order, so the list
head is always the oldest TLP without a grant. The descriptor fields and the
list pointer are stored per tag, for all 1,024 tags.

At enqueue a TLP takes the next 12-bit sequence number of its stream. Two
TLPs of one stream in one cycle take consecutive numbers, lane 0 first. The
barrier is stored with the TLP:

.. list-table::
   :header-rows: 1

   * - Class
     - Barrier at enqueue
   * - NP, CPL
     - Number of posted TLPs of the domain enqueued before it (the next posted
       sequence number), counting a posted TLP on lane 0 of the same cycle
   * - CPL with RO
     - As above, but it is never waited on
   * - Posted with IDO
     - One past the sequence number of the last earlier posted TLP of the
       domain with the same ``rid_hash``, 0 if there was none since reset
   * - Other posted
     - Not used (0)

Every posted TLP, with or without IDO, updates the ID barrier of its
``rid_hash``.

Met pointers
------------

Each NP and CPL stream has a met pointer that walks its list in order. The
TLP under the pointer is met when the domain's granted posted count has
reached its barrier (a 12-bit half-range compare, safe because fewer than
2,048 posted TLPs of a domain can be live). A CPL with RO is met at once. The
pointer moves at most one TLP a cycle and never moves back, so a result is
latched and a later wrap of the count cannot undo it. An NP or CPL TLP is
requested only after the met pointer has passed it.

The pointer keeps the barrier of the TLP under it in a register. A TLP
enqueued while the pointer waits at the end of its list is loaded from the
enqueue itself. Moving onto a TLP already in the list needs a read of the tag
storage, and two such reads are granted a cycle, round robin over the streams.

Requests
--------

A stream can send its next request when its list has a TLP not yet requested,
fewer than four of its requests are outstanding (stale ones included, less an
answer arriving in the same cycle), its met pointer has passed that TLP (NP and
CPL), and it is not in its retry gap. Two round-robin arbiters choose up to two
such streams a cycle, the second among streams of other egresses than the
first. The chosen requests leave from a register in the next cycle. A posted
stream never waits for an NP or CPL stream.

At request an NP or CPL TLP, other than a CPL with RO, has its barrier
restamped with the domain's granted posted count. The restamped value travels
with the request and is put in ``meta.barrier`` at binding. A posted TLP
carries its ID barrier.

Answers and go-back
-------------------

An answer is matched with its request by its egress and arrival time. A grant
pops the stream head, adds one to the granted posted count for a posted TLP,
and sends the TLP to binding with ``meta.pool`` from the answer. A deny makes
every later request of the stream that is still outstanding stale, including
one sent in the same cycle, and moves the request pointer back to the head.
The next request of the stream carries ``retry``. The stream then waits
``RETRY_GAP`` (8) cycles before it requests again, so that streams without
space do not take the request slots of streams that have it. Stale answers
must be denies; a grant among them is an assertion failure.

Binding
-------

Granted TLPs enter a small queue in grant order, lane 0 first, and leave it two
a cycle as lookups. Because the queue is in grant order, one stream's TLPs are
pushed to every plane in sequence order. The TLP is pushed to ``o_ready``, with
the plane of the answer, one cycle after the answer.

Timing
------

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
   * - Enqueue to earliest request on ``o_resv_req``
     - 2
   * - Request to answer
     - 3 (``RESV_LATENCY``)
   * - Answer to lookup on ``o_bal_req``
     - 2
   * - Lookup to answer
     - 2 (``BAL_LATENCY``)
   * - Lookup answer to push on ``o_ready``
     - 1

A posted TLP on an idle port is therefore pushed 10 cycles after its enqueue.
One stream reaches one request a cycle, and the unit makes two requests and
two binds a cycle.

Reset
-----

``i_rst_n`` clears every list, counter, pointer, barrier register and pipeline
valid bit. Tag storage is not reset. No request, lookup or push is made while
reset is asserted, and an enqueue in the first cycle after reset is accepted.

Assertions
----------

The unit asserts that answers arrive exactly when requests are due and name
the requested sequence number, that a grant is for the stream head, that no
grant arrives while stale answers are due, that the two chosen requests go to
different egresses, that the two met-pointer reads are for different streams,
that at most two grants arrive in a cycle, that the
request and met counts stay within the list, that no more than four requests
of a stream are outstanding, that the bind queue does not overflow, and that
lookup answers arrive exactly when due.

Verification
------------

The unit testbench (``dv/units/seq``) runs at 4 ports and 2 planes on the
simulator and on Verilator. It drives enqueues, answers requests from a fake
egress that enforces sequence order, the window deny at 64, the deny state and
retries, and denies at random for lack of space, and answers lookups from a
fake balancer with random planes. The scoreboard checks numbering, barriers,
restamps, lookups, pushes, per-stream push order, ``o_bind_pending`` and that
every TLP is pushed exactly once.

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
   * - ``test_numbering_and_binds``
     - Random traffic, every request granted, two binds in one cycle
   * - ``test_go_back``
     - Space denies and window denies, retries and stale answers
   * - ``test_posted_not_held``
     - NP and CPL denied for ever while posted TLPs keep binding
   * - ``test_np_waits_for_posted``
     - A read behind 200 posted writes whose grants are held back, and a CPL
       with RO that passes them
   * - ``test_sequence_wrap``
     - One posted stream of 4,396 TLPs, past the 12-bit wrap
   * - ``test_reset_mid_traffic``
     - Reset under traffic and an enqueue in the first cycle after it
   * - ``test_met_pointer_walk``
     - Reads and completions interleaved with posted writes on two egresses,
       the writes denied for 300 cycles, so the met pointers walk their lists

All seven pass on both simulators at 4 ports. They were also run once by hand on
Verilator at 16 ports and 4 planes, where they pass, by adding
``-GNUM_PORTS=16 -GNUM_PLANES=4`` to the test command.

Limitations
-----------

The descriptor fields and list pointers are flop arrays, not RAMs behind the
RAM wrapper. They are written by two enqueues and read by two requests, two
answers, two met-pointer steps and two list pops a cycle, which a single-port
RAM cannot serve without banking. The two request arbiters over 128 streams
sit in series in one cycle. The unit has not been synthesized for timing. The fake egress
does not model the floor, the shared pool or the claimant, only their effect
as random denies.
